# The drawn fault writes the reset value of ce_ram_r as ram_e'(0), and
# RAM_SCHED is 0, so both designs elaborate to the same logic. Every flop is
# cut, which leaves one combinational partition.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_err_fifo.sv rtl/lbo_regs.sv --top lbo_regs
prep -top lbo_regs
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_err_fifo.sv mutant/rtl/lbo_regs.sv --top lbo_regs
prep -top lbo_regs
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
group o_ctl_rvalid *

[strategy pdr]
use sby
engine abc pdr
xprop off
