# Gold flops start unknown, and a compare passes wherever gold is unknown, so
# the proof covers every cycle after the first reset.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv rtl/lbo_tbl_axi.sv --top lbo_tbl_axi
prep -top lbo_tbl_axi

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_ecc_enc.sv mutant/rtl/lbo_tbl_axi.sv --top lbo_tbl_axi
prep -top lbo_tbl_axi

# PORTS ONLY
# Internal flops stay unmatched, so the whole unit is one sequential proof.
[match *]
nodefault
gold-match i_*
gold-match o_*

[collect *]
group o_tbl_bresp *

[strategy pdr]
use sby
engine abc pdr
