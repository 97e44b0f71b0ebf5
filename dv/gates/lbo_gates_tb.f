+incdir+../tb
+incdir+../model
../tb/lbo_tb_sys_if.sv
../tb/lbo_tb_syn_if.sv
../tb/lbo_tb_cor_if.sv
../tb/lbo_tb_ctl_if.sv
../tb/lbo_tb_tbl_if.sv
../tb/lbo_tb_mon_if.sv
../tb/lbo_tb_pkg.sv
../tb/lbo_tb.sv
../tb/lbo_tb_cover.sv
