  // SCALING OF THE LAST EIGHT PASSES
  // The top ALPHA word holds alpha_24 to alpha_31, which act only with more than 24
  // iterations. The bank runs 32, and each round rewrites the whole table with a new top
  // word, so a word that was never stored shows in the hard decision of some round.
  task test_alpha_late_passes();
    lbo_tb_case         c;
    bit         [255:0] alphas;
    int                 full;
    int                 cut;
    int                 tails  [3] = '{0, 16, 7};
    load_case(1, default_case(), c, lbo_pkg::ITER_MAX);
    if (aborted) return;
    full = delay_full(c);
    cut  = delay_for_cutoff(c, rel_check_pass(c, c.iters));
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_DELAY, full, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);

    foreach (tails[round]) begin
      alphas = alpha_constant(c.alpha);
      for (int k = 24; k < 32; k++) alphas[8*k+:8] = 8'(tails[round]);
      configure_bank(1, 0, 0, 1, alphas, 1);

      // Cut off at check pass I, then a complete decode
      for (int k = 0; k < 3; k++) begin
        send_d(c, hard_syndrome(1, c), cut);
        drain();
      end
      send_d(c, hard_syndrome(1, c), full);
      drain();
    end
    measure("iterations", c.iters);
    measure("rounds", $size(tails));
  endtask
