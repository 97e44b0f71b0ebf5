# The fault leaves fan_bit[N_OSD-1] undriven, so the pending row operation
# can change the column that enters position N_OSD-2. That column is never
# retired, because the OSD engine shifts in N_OSD columns after every start
# and then takes at most N_OSD steps. The proof reads the array through
# lbo_gf2_elim_drive.sv, which drives it in that way, at N_OSD 8, N_MAX 16
# and M_MAX 4.
# The undriven bit takes any value in every cycle, and every flop stays
# sequential.
[gold]
read_slang -D SYNTHESIS dv/mutants/eqy/M148/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_gf2_elim.sv dv/mutants/eqy/M148/lbo_gf2_elim_drive.sv --top lbo_gf2_elim_drive
hierarchy -top lbo_gf2_elim_drive
flatten
prep -top lbo_gf2_elim_drive
dffunmap
setundef -undriven -anyseq
setundef -zero -init

[gate]
read_slang -D SYNTHESIS dv/mutants/eqy/M148/lbo_cfg_pkg.sv rtl/lbo_pkg.sv mutant/rtl/lbo_gf2_elim.sv dv/mutants/eqy/M148/lbo_gf2_elim_drive.sv --top lbo_gf2_elim_drive
hierarchy -top lbo_gf2_elim_drive
flatten
prep -top lbo_gf2_elim_drive
dffunmap
setundef -undriven -anyseq
setundef -zero -init

[match *]
nodefault
gold-match i_*
gold-match o_*

[collect *]
group o_retire_valid *

[strategy pdr]
use sby
engine abc pdr
xprop off
