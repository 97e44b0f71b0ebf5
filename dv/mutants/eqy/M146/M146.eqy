# The port slot is loaded in every cycle outside reset and read only with the
# port valid or the released valid, and the sequencer reads o_released_slot
# only with o_released_valid. The proof reads the egress through the wrapper
# of M72, which zeroes the slot while the valid is low, and keeps the same
# send and port flops sequential, with every other flop cut.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_he_check.sv rtl/lbo_egress.sv dv/mutants/eqy/M72/lbo_egress_release.sv --top lbo_egress_release
hierarchy -top lbo_egress_release
flatten
prep -top lbo_egress_release
dffunmap
expose -evert-dff t:$dff w:u_egress.send_active_r w:u_egress.send_slot_r w:u_egress.cor_valid_r w:u_egress.cor_header_r w:u_egress.cor_slot_r %u %u %u %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_he_check.sv mutant/rtl/lbo_egress.sv dv/mutants/eqy/M72/lbo_egress_release.sv --top lbo_egress_release
hierarchy -top lbo_egress_release
flatten
prep -top lbo_egress_release
dffunmap
expose -evert-dff t:$dff w:u_egress.send_active_r w:u_egress.send_slot_r w:u_egress.cor_valid_r w:u_egress.cor_header_r w:u_egress.cor_slot_r %u %u %u %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every other flop is a shared input (Q) and a compared output (D). The five
# send and port flops start at zero in both designs.
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *.q
gold-match *.d
gold-match *.c

[collect *]
group o_cor_tvalid *

[strategy pdr]
use sby
engine abc pdr
xprop off
