# The drawn fault writes the idle phase of the router as phase_e'(0), and
# PH_IDLE is the first value of the enum, so both designs elaborate to the
# same logic. Every flop is cut, which leaves one combinational partition.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_bp_router.sv --top lbo_bp_router
prep -top lbo_bp_router
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv mutant/rtl/lbo_bp_router.sv --top lbo_bp_router
prep -top lbo_bp_router
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff
setundef -zero -init

# CUT POINTS
# Each flop is a shared input (Q) and a compared output (D).
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *.q
gold-match *.d
gold-match *.c

[collect *]
group o_busy *

[strategy pdr]
use sby
engine abc pdr
xprop off
