tb_lbo_bp.sv
