tb_lbo_gf2_elim.sv
