# The fault only widens the range test of the data flips onto indices past
# the word, and a write past the end of a vector does nothing, so the stored
# word is the same. The proof compares the RAM pins of the small build's four
# shapes, with the RAM read data shared by both designs.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_ecc_dec.sv rtl/lbo_ram_ecc.sv dv/mutants/eqy/lbo_ram_1p_pins.sv dv/mutants/eqy/M37/lbo_ram_ecc_shapes.sv --top lbo_ram_ecc_shapes
hierarchy -top lbo_ram_ecc_shapes
flatten
expose -input w:*.o_rdata
expose w:*_seen
prep -top lbo_ram_ecc_shapes

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_ecc_dec.sv mutant/rtl/lbo_ram_ecc.sv dv/mutants/eqy/lbo_ram_1p_pins.sv dv/mutants/eqy/M37/lbo_ram_ecc_shapes.sv --top lbo_ram_ecc_shapes
hierarchy -top lbo_ram_ecc_shapes
flatten
expose -input w:*.o_rdata
expose w:*_seen
prep -top lbo_ram_ecc_shapes

# One partition, because a proof per output bit takes an hour.
[collect *]
group o_flag *

[strategy sby]
use sby
depth 2
engine smtbmc yices
