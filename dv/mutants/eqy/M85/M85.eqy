# The OSD owner is read only while the OSD engine is busy, and the start that
# sets the busy flag loads the owner, so those two flops stay sequential and
# every other flop is cut.
[gold]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_slot_rec.sv rtl/lbo_carry.sv rtl/lbo_job_seq.sv --top lbo_job_seq
hierarchy -top lbo_job_seq
flatten
prep -top lbo_job_seq
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:osd_busy_r w:osd_owner_r %u %ci1:+[Q] %d
setundef -zero -init

[gate]
read_slang -D SYNTHESIS rtl/cfg/small/lbo_cfg_pkg.sv rtl/lbo_pkg.sv rtl/lbo_slot_rec.sv rtl/lbo_carry.sv mutant/rtl/lbo_job_seq.sv --top lbo_job_seq
hierarchy -top lbo_job_seq
flatten
prep -top lbo_job_seq
memory_map
opt_clean
dffunmap
expose -evert-dff t:$dff w:osd_busy_r w:osd_owner_r %u %ci1:+[Q] %d
setundef -zero -init

# CUT POINTS
# Every other flop is a shared input (Q) and a compared output (D). The busy
# flag and the owner start at zero in both designs.
[match *]
nodefault
gold-match i_*
gold-match o_*
gold-match *.q
gold-match *.d
gold-match *.c

[collect *]
group o_osd_start *

[strategy pdr]
use sby
engine abc pdr
xprop off
