# The adaptive-schedule flag is read only in a variable pass, the router
# leaves its idle phase only at a start, and every start loads the flag, so
# the phase and the flag stay sequential and every other flop is cut.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_bp_router.sv --top lbo_bp_router
prep -top lbo_bp_router
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:phase_r w:asched_r %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv mutant/rtl/lbo_bp_router.sv --top lbo_bp_router
prep -top lbo_bp_router
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:phase_r w:asched_r %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every other flop is a shared input (Q) and a compared output (D). The phase
# and the flag start at zero in both designs.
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
