  // PARAM ALPHA ABOVE 16
  // Bank 1 decodes while PARAM words of bank 0 with alpha 17 to 31 are offered. Each must get
  // SLVERR and leave bank 0 as loaded, which the decodes on bank 0 check through the model.
  task test_param_alpha_range();
    lbo_tb_case        c;
    lbo_tb_case        c0;
    bit         [63:0] param;
    bit         [63:0] words [$];
    logic       [ 1:0] resp;
    int                full;
    int                bad   [3] = '{17, 24, 31};
    bring_up_full(c, full);
    if (aborted) return;
    load_case(0, default_case(), c0);
    if (aborted) return;

    foreach (bad[k]) begin
      param = c0.tbl_word[0];
      param[44:40] = 5'(bad[k]);
      words = '{param};
      tbl.burst(20'(lbo_pkg::TBL_PARAM_BASE), words, resp);
      expect_count($sformatf("BRESP of a PARAM word with alpha %0d", bad[k]), resp, SLVERR);
    end

    // Bank 0 keeps its own alpha
    use_bank(0);
    wr(REG_DELAY, full, OKAY);
    for (int k = 0; k < 3; k++) begin
      send(make_frame(c0, c0.syndrome_of(c0.random_error(1 + k))));
      drain();
    end
    for (int k = 0; k < 2; k++) begin
      send(make_frame(c0, hard_syndrome(0, c0)));
      drain();
    end
    measure("refused_words", $size(bad));
  endtask
