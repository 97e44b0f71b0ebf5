# A read master samples RDATA only while RVALID is high, so the proof reads
# the register block through lbo_regs_read.sv, which masks RDATA with RVALID.
# The read data and read valid flops stay sequential and every other flop is
# cut.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_err_fifo.sv rtl/lbo_mem_regs.sv rtl/lbo_regs.sv dv/mutants/eqy/M96/lbo_regs_read.sv --top lbo_regs_read
hierarchy -top lbo_regs_read
flatten
prep -top lbo_regs_read
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:u_regs.rdata_r w:u_regs.rvalid_r %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_err_fifo.sv mutant/rtl/lbo_mem_regs.sv mutant/rtl/lbo_regs.sv dv/mutants/eqy/M96/lbo_regs_read.sv --top lbo_regs_read
hierarchy -top lbo_regs_read
flatten
prep -top lbo_regs_read
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:u_regs.rdata_r w:u_regs.rvalid_r %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every other flop is a shared input (Q) and a compared output (D). The read
# data and read valid flops start at zero in both designs.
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
