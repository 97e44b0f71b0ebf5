# The PARAM write carries an address that only the code store can ignore, so
# the proof runs on the code store with its table port inside.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_ecc_dec.sv rtl/lbo_ram_ecc.sv rtl/lbo_tbl_axi.sv rtl/lbo_bank_switch.sv rtl/lbo_code_store.sv dv/mutants/eqy/lbo_ram_1p_pins.sv --top lbo_code_store
hierarchy -top lbo_code_store
flatten
expose -input w:*.o_rdata
expose w:*.i_ce w:*_seen
prep -top lbo_code_store
dffunmap
expose -evert-dff t:$dff w:u_tbl_axi.unit_addr_r w:u_tbl_axi.wr_addr_r w:u_tbl_axi.table_r w:u_tbl_axi.wr_r %u %u %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_ecc_dec.sv rtl/lbo_ram_ecc.sv mutant/rtl/lbo_tbl_axi.sv rtl/lbo_bank_switch.sv rtl/lbo_code_store.sv dv/mutants/eqy/lbo_ram_1p_pins.sv --top lbo_code_store
hierarchy -top lbo_code_store
flatten
expose -input w:*.o_rdata
expose w:*.i_ce w:*_seen
prep -top lbo_code_store
dffunmap
expose -evert-dff t:$dff w:u_tbl_axi.unit_addr_r w:u_tbl_axi.wr_addr_r w:u_tbl_axi.table_r w:u_tbl_axi.wr_r %u %u %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every flop but the four that hold, capture or qualify the unit address is
# turned into a shared input (Q) and a compared output (D). Those four start
# at zero in both designs, and the RAM read data are shared inputs.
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
