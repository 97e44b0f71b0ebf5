+incdir+.
+incdir+../model
lbo_tb_sys_if.sv
lbo_tb_syn_if.sv
lbo_tb_cor_if.sv
lbo_tb_ctl_if.sv
lbo_tb_tbl_if.sv
lbo_tb_mon_if.sv
lbo_tb_pkg.sv
lbo_tb.sv
lbo_tb_cover.sv
lbo_tb_cover_mixed.sv
lbo_tb_backdoor.sv
../formal/lbo_job_checker.sv
../formal/lbo_job_bind.sv
