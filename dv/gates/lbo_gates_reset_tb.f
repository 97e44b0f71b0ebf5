lbo_gates_reset_tb.sv
