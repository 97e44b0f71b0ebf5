// Testbench classes and the reference model imports.
package lbo_tb_pkg;

  `include "lbo_model_dpi.svh"
  `include "lbo_tb_header.sv"
  `include "lbo_tb_case.sv"
  `include "lbo_tb_mem_setup.sv"
  `include "lbo_tb_frame.sv"
  `include "lbo_tb_syn_source.sv"
  `include "lbo_tb_cor_sink.sv"
  `include "lbo_tb_ctl_master.sv"
  `include "lbo_tb_tbl_master.sv"
  `include "lbo_tb_scoreboard.sv"
  `include "lbo_tb_test_mixed.sv"
  `include "lbo_tb_test.sv"

endpackage
