# The lanes read the rounding flag only with i_finish, so the proof reads the
# router through lbo_bp_router_round.sv, which masks o_round with o_finish.
# The finish needs a check pass, the router leaves its idle phase only at a
# start, and every start loads the flag, so the phase and the flag stay
# sequential and every other flop is cut.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_bp_router.sv dv/mutants/eqy/M227/lbo_bp_router_round.sv --top lbo_bp_router_round
hierarchy -top lbo_bp_router_round
flatten
prep -top lbo_bp_router_round
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:u_router.phase_r w:u_router.round_r %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv mutant/rtl/lbo_bp_router.sv dv/mutants/eqy/M227/lbo_bp_router_round.sv --top lbo_bp_router_round
hierarchy -top lbo_bp_router_round
flatten
prep -top lbo_bp_router_round
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:u_router.phase_r w:u_router.round_r %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every other flop is a shared input (Q) and a compared output (D). The phase
# and the flag start at zero in both designs. The first rule that fits a name
# decides, and the patterns below would also take the unmasked flag, under
# the wrapper's name and the router's, so both are excluded first.
[match *]
nodefault
gold-nomatch round
gold-nomatch u_router.o_round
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
