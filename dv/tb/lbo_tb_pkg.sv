// Testbench classes and the reference model imports.
package lbo_tb_pkg;

  `include "lbo_model_dpi.svh"

  // OSD TIMING OF A BANK
  function automatic int osd_cols(int n);
    return (n < lbo_pkg::N_OSD) ? n : lbo_pkg::N_OSD;
  endfunction

  function automatic int sort_span(int n);
    int span;
    span = (n > lbo_pkg::N_OSD) ? n : lbo_pkg::N_OSD;
    return (span + 7) / 8 * 8;
  endfunction

  // Cycles from the handover to E0
  function automatic int e0_lead(int n);
    return sort_span(n) / 4 + lbo_pkg::N_OSD + osd_cols(n) + 40;
  endfunction

  // TABLE MAP
  function automatic int unsigned table_base(int unsigned offset);
    int unsigned bases[6];
    int unsigned base;
    bases = '{lbo_pkg::TBL_PARAM_BASE, lbo_pkg::TBL_ALPHA_BASE, lbo_pkg::TBL_PRIOR_BASE,
              lbo_pkg::TBL_ADJ_BASE, lbo_pkg::TBL_SCHED_BASE, lbo_pkg::TBL_DENSE_BASE};
    base = 0;
    foreach (bases[k]) if (bases[k] <= offset && bases[k] > base) base = bases[k];
    return base;
  endfunction

  function automatic int table_words(int unsigned base);
    if (base == lbo_pkg::TBL_ALPHA_BASE) return lbo_pkg::ALPHA_WORDS;
    if (base == lbo_pkg::TBL_PRIOR_BASE) return lbo_pkg::PRIOR_WORDS;
    if (base == lbo_pkg::TBL_ADJ_BASE) return lbo_pkg::ADJ_WORDS;
    if (base == lbo_pkg::TBL_SCHED_BASE) return lbo_pkg::SCHED_WORDS;
    if (base == lbo_pkg::TBL_DENSE_BASE) return lbo_pkg::DENSE_WORDS;
    return lbo_pkg::PARAM_WORDS;
  endfunction

  function automatic int table_unit(int unsigned base);
    if (base == lbo_pkg::TBL_ADJ_BASE) return lbo_pkg::ADJ_UNIT;
    if (base == lbo_pkg::TBL_SCHED_BASE) return lbo_pkg::SCHED_UNIT;
    if (base == lbo_pkg::TBL_DENSE_BASE) return lbo_pkg::DENSE_UNIT;
    return 1;
  endfunction

  // Port address of a byte offset in a bank
  function automatic logic [lbo_pkg::TBL_ADDR_W-1:0] table_addr(int bank, int unsigned offset);
    return lbo_pkg::TBL_ADDR_W'(offset) | (lbo_pkg::TBL_ADDR_W'(bank) << lbo_pkg::TBL_BANK_BIT);
  endfunction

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
