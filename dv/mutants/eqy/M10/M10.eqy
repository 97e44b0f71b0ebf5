# The check queue's slot field is observed only through the queue valid bit,
# so those two flops stay sequential and every other flop is cut.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_he_check.sv --top lbo_he_check
prep -top lbo_he_check
dffunmap
expose -evert-dff t:$dff w:queue_valid_r w:queue_slot_r %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv mutant/rtl/lbo_he_check.sv --top lbo_he_check
prep -top lbo_he_check
dffunmap
expose -evert-dff t:$dff w:queue_valid_r w:queue_slot_r %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Each cut flop is a shared input (Q) and a compared output (D). The two queue
# flops start at zero in both designs.
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *.q
gold-match *.d
gold-match *.c

[collect *]
group o_free_valid *

[strategy pdr]
use sby
engine abc pdr
xprop off
