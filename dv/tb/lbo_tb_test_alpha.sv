  // SCALING SCHEDULE
  // Included in the test class, after the erasure tests whose helpers it uses.

  // A constant table on bank 0 against the PARAM alpha on bank 1, the same code in both.
  // The frames are alike in length, so the cut-off jobs must agree too.
  task test_alpha_constant();
    lbo_tb_case          c;
    lbo_tb_case          c0;
    lbo_tb_frame         plain [$];
    bit          [255:0] syndromes[$];
    int                  delays[$];
    int                  full;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    load_case(0, default_case(), c0);
    if (aborted) return;
    write_alpha(0, alpha_constant(c.alpha));
    write_params2(0, 0, 0, 1);
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    full = delay_full(c);

    for (int k = 0; k < 4; k++) begin
      syndromes.push_back(c.syndrome_of(c.random_error(1 + k)));
      delays.push_back(full);
    end
    for (int k = 0; k < 3; k++) begin
      syndromes.push_back(hard_syndrome(1, c));
      delays.push_back(full);
    end
    syndromes.push_back(hard_syndrome(1, c));
    delays.push_back(delay_for_cutoff(c, rel_check_pass(c, c.iters / 2)));
    syndromes.push_back(hard_syndrome(1, c));
    delays.push_back(delay_for_cutoff(c, rel_osd0(c) + 14));

    foreach (syndromes[k]) begin
      send_d(c, syndromes[k], delays[k]);
      plain.push_back(last_frame);
      drain();
    end
    use_bank(0);
    foreach (syndromes[k]) begin
      send_d(c0, syndromes[k], delays[k]);
      drain();
      expect_same_result(plain[k], last_frame, $sformatf("syndrome %0d, PARAM alpha and the table", k
                         ));
    end
    measure("alpha", c.alpha);
    measure("compared_pairs", syndromes.size());
  endtask

  // A table that changes every pass, 0 and 16 side by side. A lane that rebuilt the message
  // of pass k with alpha_k+1 would subtract a zero or a full message that was never added.
  task test_alpha_schedule();
    lbo_tb_case         c;
    bit         [255:0] alphas;
    int                 full;
    bring_up_params2(default_case(), c, 0, 0, 1, alpha_random());
    if (aborted) return;
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    for (int pattern = 0; pattern < 5; pattern++) begin
      case (pattern)
        0: for (int k = 0; k < 32; k++) alphas[8*k+:8] = (k % 2 == 0) ? 8'd0 : 8'd16;
        1: for (int k = 0; k < 32; k++) alphas[8*k+:8] = (k % 2 == 0) ? 8'd16 : 8'd0;
        2: for (int k = 0; k < 32; k++) alphas[8*k+:8] = 8'(4 + k * 12 / 31);
        3: for (int k = 0; k < 32; k++) alphas[8*k+:8] = (k % 3 == 1) ? 8'd0 : 8'(16 - k % 3);
        default: begin
          alphas = alpha_random();
          alphas[8*1+:8] = 8'd0;
          alphas[8*2+:8] = 8'd16;
        end
      endcase
      configure_bank(1, 0, 0, 1, alphas, 1);
      for (int k = 0; k < 6; k++) begin
        if (k < 3) send_d(c, hard_syndrome(1, c), full);
        else if (k < 5) send_d(c, c.syndrome_of(c.random_error(k)), full);
        else send_d(c, hard_syndrome(1, c), delay_for_cutoff(c, rel_check_pass(c, c.iters / 2)));
        drain();
      end
    end
    measure("tables", 5);
  endtask

  // BP converging on check pass I with a schedule
  task test_alpha_last_iteration();
    lbo_tb_case         c;
    bit         [255:0] alphas;
    load_case(1, default_case(), c, -1, -1, 0);
    if (aborted) return;
    alphas = alpha_random();
    for (int j = 0; j < 32; j++) if (alphas[8*j+:8] < 6) alphas[8*j+:8] = 8'd6;
    write_alpha(1, alphas);
    write_params2(1, 0, 0, 1);
    converge_on_last_pass(c, " with the alphas");
  endtask

  // REFUSED ALPHA AND PARAM2 WRITES
  task test_alpha_table_errors();
    lbo_tb_case          c;
    lbo_tb_case          c0;
    bit          [255:0] first;
    bit          [255:0] second;
    bit          [ 63:0] words [$];
    bit          [ 63:0] param;
    logic        [  1:0] resp;
    longint unsigned     b;
    int                  full;
    load_case(1, default_case(), c);
    if (aborted) return;
    tbl.delay_max    = 2;
    tbl.beat_gap_max = 1;

    // A burst with one unit out of range: SLVERR, that unit kept, the others written
    first  = alpha_constant(3);
    second = alpha_random();
    second[8*9+:8] = 8'd17;
    write_alpha(1, first);
    write_alpha(1, second, SLVERR);

    // Every byte position out of range once, a byte of 255, and 16 itself
    for (int k = 0; k < 8; k++) begin
      bit [255:0] bad;
      bad = second;
      bad[8*(8*(k%4)+k)+:8] = 8'(17 + 30 * k);
      write_alpha(1, bad, SLVERR, k % 4, 1);
    end
    write_alpha(1, alpha_constant(255), SLVERR, 2, 1);
    write_alpha(1, alpha_constant(16), OKAY, 3, 1);

    // A unit with a partial strobe, and bursts of the wrong shape
    write_alpha(1, alpha_constant(1), SLVERR, 0, 2, 1);
    write_alpha(1, alpha_constant(2), SLVERR, 2, 3);
    first = alpha_constant(4);
    words = '{first[63:0]};
    tbl.burst(table_addr(1, lbo_pkg::TBL_ALPHA_BASE + 'h4), words, resp);
    expect_count("BRESP of an ALPHA burst off a word boundary", resp, SLVERR);

    // PARAM and PARAM2 in one burst, the ignored bits of PARAM2 set, and a bad PARAM word
    // with a good PARAM2 in the same burst
    words = '{c.tbl_word[0], 64'hffff_ffff_ffff_00fc | params2_word(0, 0, 1)};
    tbl.burst(table_addr(1, lbo_pkg::TBL_PARAM_BASE), words, resp);
    expect_count("BRESP of PARAM with PARAM2", resp, OKAY);
    param = c.tbl_word[0];
    param[38:32] = 7'(lbo_pkg::L_MAX + 1);
    words = '{param, params2_word(0, 0, 1)};
    tbl.burst(table_addr(1, lbo_pkg::TBL_PARAM_BASE), words, resp);
    expect_count("BRESP of a bad PARAM word with PARAM2", resp, SLVERR);

    // Decode with the table as stored
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    wr(REG_CTRL, 1, OKAY);
    for (int k = 0; k < 4; k++) begin
      send_d(c, (k < 2) ? hard_syndrome(1, c) : c.syndrome_of(c.random_error(k)), full);
      drain();
    end

    // Writes to the active bank change nothing, so frames without a map still decode
    write_alpha(1, alpha_constant(0), SLVERR);
    write_params2(1, 1, 0, 0, SLVERR);
    send_d(c, hard_syndrome(1, c), full);
    drain();

    // Both banks locked while a switch is pending
    load_case(0, default_case(), c0);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    b = now() + 2000;
    wr(REG_SWITCH_LO, b[31:0], OKAY);
    wr(REG_SWITCH_HI, b[63:32], OKAY);
    wr(REG_SWITCH_ARM, 1, OKAY);
    write_alpha(0, alpha_constant(0), SLVERR);
    write_params2(0, 1, 5, 1, SLVERR);
    write_params2(1, 1, 5, 1, SLVERR);
    wait_until(b + full + 4);
    send_d(c0, c0.syndrome_of(c0.random_error(2)), full);
    send_d(c0, hard_syndrome(0, c0), full);
    drain();
    if (sb.alpha_refused < 10) sb.fail($sformatf("%0d ALPHA units refused", sb.alpha_refused));
    measure("alpha_units_refused", sb.alpha_refused);
    measure("locked_refusals", sb.locked_refusals);
  endtask

  // RESET CLEARS PARAM2 AND KEEPS ALPHA
  task test_params2_reset();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [255:0] alphas;
    bit          [4095:0] map;
    bit          [ 63:0] words [$];
    logic        [  1:0] resp;
    int                  full;
    alphas = alpha_random();
    bring_up_params2(default_case(), c, 1, 0, 1, alphas);
    if (aborted) return;
    full = delay_full_map(c);
    map  = c.random_error(3);
    send_map(c, hard_syndrome_map(1, c, map), map, full, f);
    drain();

    // Reset with a map frame in its erasure beats
    f = map_frame(c, hard_syndrome_map(1, c, map), map);
    f.beat_gap_max = 3;
    send(f, 0);
    while (!f.sent && f.t_header == 0) cycles(1);
    cycles(c.syndrome_beats() + 1);
    reset();
    cycles(2);
    expect_reg(REG_BANK_STATUS, 32'h0, 32'h7);

    // PARAM2 is clear after reset: bank 1 decodes plain frames with the PARAM alpha
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_DELAY, delay_full(c), OKAY);
    wr(REG_CTRL, 1, OKAY);
    send(make_frame(c, hard_syndrome(1, c)));
    send_map(c, c.syndrome_of(c.random_error(2)), map, delay_full(c), f);
    drain();
    send_d(c, c.syndrome_of(c.random_error(2)), delay_full(c));
    drain();
    expect_count("framing rejections after reset", sb.rejected[3], 1);

    // ASCHED again without rewriting ALPHA, which reset kept, then ERASE too
    configure_bank(1, 0, 0, 1);
    send_d(c, hard_syndrome(1, c), delay_full(c));
    drain();
    configure_bank(1, 1, -20, 1);
    send_map(c, hard_syndrome_map(1, c, map), map, full, f);
    drain();

    // A PARAM2 write in the first cycle after reset
    ctl.delay_max    = 0;
    tbl.delay_max    = 0;
    tbl.beat_gap_max = 0;
    sys.rst_n <= 1'b0;
    cycles(4);
    words = '{params2_word(1, 7, 1)};
    sys.rst_n <= 1'b1;
    tbl.burst(table_addr(1, lbo_pkg::TBL_PARAM_BASE + 'h8), words, resp);
    expect_count("BRESP of PARAM2 offered in the first cycle after reset", resp, OKAY);
    if (sys.first_take[4] != 2)
      sb.fail($sformatf("alphas AW taken in cycle %0d after reset, expected 2", sys.first_take[4]));
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_DELAY, full, OKAY);
    wr(REG_CTRL, 1, OKAY);
    send_map(c, c.syndrome_of(c.random_error(2)), map, full, f);
    drain();
    expect_headers(f, 1, "ERASE frame after PARAM2 written at reset");

    // A one-cycle reset inside check pass 1 of an ASCHED job, then decoding again
    send_map(c, hard_syndrome_map(1, c, map), map, full, f);
    wait_until(f.t_last + longint'(rel_check_pass(c, 1)) - 4);
    reset(1);
    cycles(2);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_DELAY, delay_full(c), OKAY);
    wr(REG_CTRL, 1, OKAY);
    send_d(c, hard_syndrome(1, c), delay_full(c));
    drain();
    expect_headers(last_frame, 1, "plain frame after a reset in BP");
  endtask
