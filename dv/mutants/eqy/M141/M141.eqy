# A write master samples BRESP only while BVALID is high, so the proof reads
# the table port through lbo_tbl_axi_resp.sv, which masks BRESP with BVALID.
# The error, state and BVALID flops stay sequential and every other flop is
# cut.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_tbl_axi.sv dv/mutants/eqy/M141/lbo_tbl_axi_resp.sv --top lbo_tbl_axi_resp
hierarchy -top lbo_tbl_axi_resp
flatten
prep -top lbo_tbl_axi_resp
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:u_axi.err_r w:u_axi.state_r w:u_axi.bvalid_r %u %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv mutant/rtl/lbo_tbl_axi.sv dv/mutants/eqy/M141/lbo_tbl_axi_resp.sv --top lbo_tbl_axi_resp
hierarchy -top lbo_tbl_axi_resp
flatten
prep -top lbo_tbl_axi_resp
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:u_axi.err_r w:u_axi.state_r w:u_axi.bvalid_r %u %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every other flop is a shared input (Q) and a compared output (D). The three
# kept flops start at zero in both designs.
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *.q
gold-match *.d
gold-match *.c

[collect *]
group o_tbl_bvalid *

[strategy pdr]
use sby
engine abc pdr
xprop off
