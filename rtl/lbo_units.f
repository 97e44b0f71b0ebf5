lbo_pkg.sv
lbo_ram_1p.sv
lbo_ecc_enc.sv
lbo_ecc_dec.sv
lbo_ram_ecc.sv
lbo_time_ref.sv
lbo_ingress.sv
lbo_slot_rec.sv
lbo_carry.sv
lbo_job_seq.sv
lbo_benes.sv
lbo_cnp.sv
lbo_vnp.sv
lbo_bp_router.sv
lbo_bp_engine.sv
lbo_cs_eval.sv
lbo_cs_gen.sv
lbo_cluster_best.sv
lbo_cs_lookup.sv
lbo_cs_score.sv
lbo_osd_cs.sv
lbo_sorter.sv
lbo_gf2_elim.sv
lbo_cluster_label.sv
lbo_osd0.sv
lbo_osd_engine.sv
lbo_he_check.sv
lbo_egress.sv
lbo_tbl_axi.sv
lbo_bank_switch.sv
lbo_code_store.sv
lbo_err_fifo.sv
lbo_mem_regs.sv
lbo_regs.sv
lbo_top.sv
