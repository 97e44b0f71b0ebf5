lbo_ecc_ref_pkg.sv
../../formal/lbo_ecc_formal.sv
tb_lbo_ecc_code.sv
tb_lbo_ecc_ram.sv
tb_lbo_ecc.sv
