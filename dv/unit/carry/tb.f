tb_lbo_carry.sv
