# The bank of an adjacency read is taken into adj_bank_r only in the cycle
# after the read, and the read itself loads adj_bank_rd_r, so those two flops
# and the read flag stay sequential and every other flop is cut.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_ecc_dec.sv rtl/lbo_ram_ecc.sv rtl/lbo_tbl_axi.sv rtl/lbo_bank_switch.sv rtl/lbo_code_store.sv dv/mutants/eqy/lbo_ram_1p_pins.sv --top lbo_code_store
hierarchy -top lbo_code_store
flatten
expose -input w:*.o_rdata
expose w:*.i_ce w:*_seen
prep -top lbo_code_store
dffunmap
expose -evert-dff t:$dff w:adj_rd_r w:adj_bank_rd_r %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_ecc_dec.sv rtl/lbo_ram_ecc.sv rtl/lbo_tbl_axi.sv rtl/lbo_bank_switch.sv mutant/rtl/lbo_code_store.sv dv/mutants/eqy/lbo_ram_1p_pins.sv --top lbo_code_store
hierarchy -top lbo_code_store
flatten
expose -input w:*.o_rdata
expose w:*.i_ce w:*_seen
prep -top lbo_code_store
dffunmap
expose -evert-dff t:$dff w:adj_rd_r w:adj_bank_rd_r %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every other flop is a shared input (Q) and a compared output (D). The two
# read flops start at zero in both designs, and the RAM read data are shared
# inputs.
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *.q
gold-match *.d
gold-match *.c
gold-match *.o_rdata
gold-match *.i_ce
gold-match *_seen

[collect *]
group o_tbl_bresp *

[strategy pdr]
use sby
engine abc pdr
xprop off
