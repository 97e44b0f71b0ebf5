[tasks]
release bmc split_rel aig
ownership bmc split_own aig
release_step bmc step aig
fallback bmc fixed aig
record bmc steady smt
memory bmc split_mem aig
reach cover split_reach smt
carry bmc split_carry aig
carry_cover cover deep_carry smt

[options]
bmc: mode bmc
release: depth 47
ownership: depth 47
release_step: depth 22
fallback: depth 22
record: depth 20
memory: depth 47
carry: depth 34
cover: mode cover
reach: depth 47
carry_cover: depth 34
multiclock off

[engines]
aig: abc bmc3
smt: smtbmc yices

[script]
split_rel: read_slang -D FORMAL -D SYNTHESIS -G WINDOW_FREE=1 -G SPLIT=24 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
step: read_slang -D FORMAL -D SYNTHESIS -G WINDOW_FREE=1 -G TIME_STEPS=1 -G DATA_FIXED=1 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
fixed: read_slang -D FORMAL -D SYNTHESIS -G WINDOW_FREE=1 -G DATA_FIXED=1 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
steady: read_slang -D FORMAL -D SYNTHESIS -G WINDOW_FREE=1 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
split_own: read_slang -D FORMAL -D SYNTHESIS -G WINDOW_FREE=1 -G SPLIT=20 -G DATA_FIXED=1 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
split_mem: read_slang -D FORMAL -D SYNTHESIS -G WINDOW_FREE=1 -G SPLIT=20 -G DATA_FIXED=1 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
split_carry: read_slang -D FORMAL -D SYNTHESIS -G SPLIT=20 -G DATA_FIXED=1 -G DEEP_FLUSH=1 -G WINDOW_FREE=1 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
deep_carry: read_slang -D FORMAL -D SYNTHESIS -G REUSE=1 -G DATA_FIXED=1 -G DEEP_FLUSH=1 -G WINDOW_FREE=1 -G QUIET=1 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
split_reach: read_slang -D FORMAL -D SYNTHESIS -G SPLIT=24 -G QUIET=1 lbo_cfg_pkg.sv lbo_pkg.sv lbo_time_ref.sv lbo_ingress.sv lbo_slot_rec.sv lbo_carry.sv lbo_job_seq.sv lbo_he_check.sv lbo_egress.sv lbo_job_checker.sv lbo_job_formal.sv --top lbo_job_formal
prep -top lbo_job_formal
flatten
release: chformal -remove c:*a_header_fields c:*a_stale_write c:*a_slot_* c:*a_bp_* c:*a_osd_* c:*a_mem_* c:*a_carry_bp
ownership: chformal -remove c:*a_release_* c:*a_in_order c:*a_no_overfill c:*a_header_fields c:*a_stale_write c:*a_mem_* c:*a_carry_bp
release_step: chformal -remove c:*a_header_fields c:*a_stale_write c:*a_slot_* c:*a_bp_* c:*a_osd_* c:*a_mem_* c:*a_carry_bp
fallback: chformal -remove c:*a_release_* c:*a_in_order c:*a_no_overfill c:*a_stale_write c:*a_slot_* c:*a_bp_* c:*a_osd_* c:*a_mem_no_handover c:*a_mem_bp_held c:*a_mem_*_free c:*a_mem_egress_end c:*a_carry_bp
record: chformal -remove c:*a_release_* c:*a_in_order c:*a_no_overfill c:*a_header_fields c:*a_slot_* c:*a_bp_* c:*a_osd_* c:*a_mem_* c:*a_carry_bp
memory: chformal -remove c:*a_release_* c:*a_in_order c:*a_no_overfill c:*a_header_fields c:*a_stale_write c:*a_slot_* c:*a_bp_* c:*a_osd_* c:*a_carry_bp
reach: chformal -assert -remove
carry_cover: chformal -assert -remove
carry_cover: chformal -cover -remove c:* c:*c_window_* %d
carry: chformal -remove c:*a_release_* c:*a_in_order c:*a_no_overfill c:*a_header_fields c:*a_stale_write c:*a_slot_* c:*a_bp_* c:*a_osd_* c:*a_mem_*
# The AIGER writer takes no undefined bits, so those that the mapping leaves
# become free inputs, which covers every value they could take.
aig: opt -full
aig: techmap
aig: opt -fast
aig: setundef -anyseq
aig: opt_clean

[files]
../../rtl/cfg/small/lbo_cfg_pkg.sv
../../rtl/lbo_pkg.sv
../../rtl/lbo_time_ref.sv
../../rtl/lbo_ingress.sv
../../rtl/lbo_slot_rec.sv
../../rtl/lbo_carry.sv
../../rtl/lbo_job_seq.sv
../../rtl/lbo_he_check.sv
../../rtl/lbo_egress.sv
lbo_job_checker.sv
lbo_job_formal.sv
