# The drawn fault writes the reset value of ce_ram_r as ram_e'(0), and
# RAM_SCHED is 0, so both designs elaborate to the same logic. Every flop is
# cut, which leaves one combinational partition. The proof reads the capture
# unit alone, which holds the line.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_mem_regs.sv --top lbo_mem_regs
prep -top lbo_mem_regs
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv mutant/rtl/lbo_mem_regs.sv --top lbo_mem_regs
prep -top lbo_mem_regs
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
group o_inject *

[strategy pdr]
use sby
engine abc pdr
xprop off
