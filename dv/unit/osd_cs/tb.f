tb_lbo_osd_cs.sv
