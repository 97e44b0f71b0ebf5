  // ERASURE MAP, AND THE TABLE WRITES OF PARAM2 AND ALPHA
  // Included in the test class.

  // TABLE WRITES
  function bit [63:0] params2_word(bit erase, int erase_llr, bit asched);
    bit [63:0] word;
    word       = '0;
    word[0]    = erase;
    word[1]    = asched;
    word[15:8] = 8'(erase_llr);
    return word;
  endfunction

  task write_params2(int bank, bit erase, int erase_llr, bit asched, int expect_resp = OKAY);
    write_param_word(bank, 'h8, params2_word(erase, erase_llr, asched), expect_resp, "PARAM2");
  endtask

  task write_alpha(int bank, bit [255:0] alphas, int expect_resp = OKAY, int first = 0,
                   int count = lbo_pkg::ALPHA_WORDS, int bad_strb_beat = -1);
    bit   [63:0] words[$];
    logic [ 1:0] resp;
    for (int w = first; w < first + count; w++) words.push_back(alphas[64*(w%4)+:64]);
    tbl.burst(table_addr(bank, lbo_pkg::TBL_ALPHA_BASE + 8 * first), words, resp,
              2'd1, 3'd3, bad_strb_beat);
    cycles(1);
    if (resp != 2'(expect_resp))
      sb.fail($sformatf("ALPHA write to bank %0d, words %0d to %0d: BRESP %0d, expected %0d",
                        bank, first, first + count - 1, resp, expect_resp));
  endtask

  function bit [255:0] alpha_constant(int alpha);
    bit [255:0] alphas;
    for (int k = 0; k < 32; k++) alphas[8*k+:8] = 8'(alpha);
    return alphas;
  endfunction

  function bit [255:0] alpha_random();
    bit [255:0] alphas;
    for (int k = 0; k < 32; k++) alphas[8*k+:8] = 8'($urandom_range(16));
    return alphas;
  endfunction

  // New PARAM2 and ALPHA of a bank, written while the other bank is active. Both slots must
  // be free, and the bank is active again afterwards.
  task configure_bank(int bank, bit erase, int erase_llr, bit asched, bit [255:0] alphas = '0,
                      bit with_table = 0);
    use_bank(1 - bank);
    if (with_table) write_alpha(bank, alphas);
    write_params2(bank, erase, erase_llr, asched);
    use_bank(bank);
  endtask

  // Bank 1 with the case given, its PARAM2 and ALPHA table, valid, active and enabled
  task bring_up_params2(string case_name, output lbo_tb_case c, input bit erase,
                        input int erase_llr, input bit asched, input bit [255:0] alphas = '0);
    load_case(1, case_name, c);
    if (aborted) return;
    if (asched) write_alpha(1, alphas);
    write_params2(1, erase, erase_llr, asched);
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_DELAY, delay_full(c) + c.correction_beats(), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // FRAMES WITH A MAP
  function lbo_tb_frame map_frame(lbo_tb_case c, bit [255:0] syndrome, bit [4095:0] map);
    return add_map(make_frame(c, syndrome), c, map);
  endfunction

  function lbo_tb_frame add_map(lbo_tb_frame f, lbo_tb_case c, bit [4095:0] map);
    f.erase_map = map;
    f.map_beats = c.correction_beats();
    return f;
  endfunction

  function bit [4095:0] all_columns(lbo_tb_case c);
    bit [4095:0] map;
    map = '0;
    for (int j = 0; j < c.n; j++) map[j] = 1'b1;
    return map;
  endfunction

  // Bits of the last erasure beat above N, which the block ignores
  function bit [4095:0] above_n(lbo_tb_case c);
    bit [4095:0] map;
    map = '0;
    for (int j = c.n; j < 64 * c.correction_beats(); j++) map[j] = 1'($urandom_range(1));
    if (c.n < 64 * c.correction_beats()) map[64*c.correction_beats()-1] = 1'b1;
    return map;
  endfunction

  // D for a map frame whose cutoff falls rel_cutoff after the decision beat
  function int delay_map(lbo_tb_case c, int rel_cutoff);
    return delay_for_cutoff(c, rel_cutoff) + c.correction_beats();
  endfunction

  function int delay_full_map(lbo_tb_case c);
    return delay_full(c) + c.correction_beats();
  endfunction

  task send_map(lbo_tb_case c, bit [255:0] syndrome, bit [4095:0] map, int delay,
                output lbo_tb_frame f);
    wr(REG_DELAY, delay, OKAY);
    f = map_frame(c, syndrome, map);
    send(f);
  endtask

  // A hard syndrome for a job with the map given
  function bit [255:0] hard_syndrome_map(int bank, lbo_tb_case c, bit [4095:0] map);
    bit [255:0] s;
    for (int tries = 0; tries < 400; tries++) begin
      s = c.syndrome_of(c.random_error(2 + tries % (c.n / 4 + 1)));
      if (s != '0 && conv_iter(bank, c, s, map) < 0) return s;
    end
    sb.fail("no syndrome found on which BP fails to converge with the map");
    return s;
  endfunction

  // An error of the weight given, drawn from the map's columns
  function bit [4095:0] error_in(lbo_tb_case c, bit [4095:0] map, int weight);
    int         columns[$];
    bit [4095:0] e;
    e = '0;
    for (int j = 0; j < c.n; j++) if (map[j]) columns.push_back(j);
    columns.shuffle();
    for (int k = 0; k < weight && k < columns.size(); k++) e[columns[k]] = 1'b1;
    return e;
  endfunction

  // RESULTS SIDE BY SIDE
  // Status, bank-free header fields and correction of two jobs must agree.
  task expect_same_result(lbo_tb_frame a, lbo_tb_frame b, string what);
    logic [63:0] ha;
    logic [63:0] hb;
    if (!sb.header_of.exists(a.job_id) || !sb.header_of.exists(b.job_id) ||
        !sb.correction_of.exists(a.job_id) || !sb.correction_of.exists(b.job_id)) begin
      sb.fail($sformatf("%s: job %0d or %0d has no packet", what, a.job_id, b.job_id));
      return;
    end
    ha = sb.header_of[a.job_id];
    hb = sb.header_of[b.job_id];
    if (hdr_result(ha) != hdr_result(hb) ||
        sb.correction_of[a.job_id] != sb.correction_of[b.job_id])
      sb.fail($sformatf(
              "%s: job %0d status %0d iter %0d rank %0d scored %0d, job %0d status %0d iter %0d rank %0d scored %0d, corrections %s",
              what,
              a.job_id,
              hdr_status(ha),
              hdr_iters(ha),
              hdr_rank(ha),
              hdr_scored(ha),
              b.job_id,
              hdr_status(hb),
              hdr_iters(hb),
              hdr_rank(hb),
              hdr_scored(hb),
              (sb.correction_of[a.job_id] == sb.correction_of[b.job_id]) ? "equal" : "differ"
              ));
  endtask

  task expect_result(lbo_tb_frame f, int status, int iters, bit [4095:0] correction, string what);
    logic [63:0] h;
    if (!sb.header_of.exists(f.job_id) || !sb.correction_of.exists(f.job_id)) begin
      sb.fail($sformatf("%s: job %0d has no packet", what, f.job_id));
      return;
    end
    h = sb.header_of[f.job_id];
    if (hdr_status(h) != status || hdr_iters(h) != iters ||
        sb.correction_of[f.job_id] != correction)
      sb.fail($sformatf(
              "%s: job %0d status %0d iter %0d, the specification gives status %0d iter %0d%s",
              what,
              f.job_id,
              hdr_status(h),
              hdr_iters(h),
              status,
              iters,
              (sb.correction_of[f.job_id] == correction) ? "" : ", correction differs"
              ));
  endtask

  // ERASURE FRAMES AGAINST THE MODEL
  task test_erase_map();
    lbo_tb_case          c;
    lbo_tb_case          c0;
    lbo_tb_frame         f;
    bit          [4095:0] map;
    bit          [255:0] s;
    int                  full;
    int                  cut  [4];
    bring_up_params2(default_case(), c, 1, 0, 0);
    if (aborted) return;
    full = delay_full_map(c);

    // No column erased, every column erased, one column erased
    send_map(c, hard_syndrome_map(1, c, '0), '0, full, f);
    drain();
    send_map(c, c.syndrome_of(c.random_error(1)), '0, full, f);
    drain();
    send_map(c, c.syndrome_of(c.random_error(3)), all_columns(c), full, f);
    drain();
    send_map(c, c.random_syndrome(), all_columns(c), full, f);
    drain();
    for (int k = 0; k < 4; k++) begin
      map = '0;
      map[$urandom_range(c.n - 1)] = 1'b1;
      s = c.syndrome_of(error_in(c, map, 1) | c.random_error(k));
      send_map(c, s, map, full, f);
      drain();
    end

    // Random maps, errors inside and around them
    for (int k = 0; k < 10; k++) begin
      map = c.random_error($urandom_range(2, c.n / 4));
      if (k % 3 == 2) s = c.random_syndrome();
      else s = c.syndrome_of(error_in(c, map, $urandom_range(1, 6)) | c.random_error(k % 3));
      send_map(c, s, map, full, f);
      drain();
    end

    // Cut off in BP, in OSD and in the sweep
    map = c.random_error(c.n / 8 + 1);
    s   = hard_syndrome_map(1, c, map);
    cut = '{40, rel_check_pass(c, 2), rel_osd0(c) - 3, rel_osd0(c) + 14};
    foreach (cut[k]) begin
      send_map(c, s, map, delay_map(c, cut[k]), f);
      drain();
    end

    // Map bits at or above N, on the hypergraph product whose N is not a multiple of 64
    load_case(0, "hgp", c0);
    if (aborted) return;
    configure_bank(0, 1, 0, 0);
    if (c0.n % 64 == 0) sb.fail("case hgp has N a multiple of 64");
    full = delay_full_map(c0);
    for (int k = 0; k < 4; k++) begin
      map = c0.random_error($urandom_range(1, c0.n / 4)) | above_n(c0);
      s   = c0.syndrome_of(error_in(c0, map, $urandom_range(1, 4)));
      send_map(c0, s, map, full, f);
      drain();
    end
    send_map(c0, c0.random_syndrome(), above_n(c0), full, f);
    drain();
    measure("erase_frames", sb.erase_frames);
    expect_count("maps with bits at or above N", sb.map_above_n, 5);
  endtask

  // ALL-ZERO MAP AGAINST A PLAIN BANK (finding A3)
  // Bank 1 is plain and bank 0 holds the same code with ERASE set. At a D that completes
  // every job the results must agree, and below it only the model decides.
  task test_erase_zero_map();
    lbo_tb_case          c;
    lbo_tb_case          c0;
    lbo_tb_frame         plain [$];
    lbo_tb_frame         f;
    bit          [255:0] syndromes[$];
    bit          [255:0] odd;
    int                  full;
    int                  cut      [3];
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    load_case(0, default_case(), c0);
    if (aborted) return;
    write_params2(0, 1, -128, 0);
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    full = delay_full_map(c);

    syndromes.push_back('0);
    for (int k = 1; k <= 4; k++) syndromes.push_back(c.syndrome_of(c.random_error(k)));
    for (int k = 0; k < 3; k++) syndromes.push_back(hard_syndrome(1, c));
    odd = inconsistent_syndrome(c);
    if (odd != '0) syndromes.push_back(odd);

    // Plain bank
    foreach (syndromes[k]) begin
      send_d(c, syndromes[k], full);
      plain.push_back(last_frame);
      drain();
    end

    // The same syndromes with an all-zero map
    use_bank(0);
    foreach (syndromes[k]) begin
      send_map(c0, syndromes[k], '0, full, f);
      drain();
      expect_same_result(plain[k], f, $sformatf("syndrome %0d, plain bank and zero map", k));
    end

    // Below the worst case the extra beats move BP, so only the model applies
    cut = '{40, rel_check_pass(c, 1), rel_osd0(c) + 13};
    foreach (cut[k]) begin
      send_map(c0, syndromes[5], '0, delay_map(c0, cut[k]), f);
      drain();
    end
    measure("compared_pairs", syndromes.size());
  endtask

  // ERASE_LLR AT ITS LIMITS
  task test_erase_llr();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [4095:0] map;
    bit          [255:0] s;
    int                  full;
    int                  values[4];
    int                  column;
    bring_up_params2(default_case(), c, 1, -128, 0);
    if (aborted) return;
    full   = delay_full_map(c);
    column = $urandom_range(c.n - 1);
    values = '{-128, 0, 127, c.prior[column]};
    foreach (values[v]) begin
      if (v > 0) configure_bank(1, 1, values[v], 0);
      for (int k = 0; k < 5; k++) begin
        map = c.random_error($urandom_range(1, c.n / 4));
        if (v == 3) map[column] = 1'b1;
        case (k)
          0: s = c.syndrome_of(error_in(c, map, 1));
          1: s = c.syndrome_of(error_in(c, map, 3) | c.random_error(1));
          2: s = c.random_syndrome();
          3: s = hard_syndrome_map(1, c, map);
          default: s = c.syndrome_of(c.random_error(2));
        endcase
        send_map(c, s, map, full, f);
        drain();
      end
    end
    measure("erase_llr_prior_column", column);
    measure("erase_llr_prior_value", c.prior[column]);
  endtask

  // ITERATION-0 HARD DECISION OF EP (finding A1)
  // Every bank prior is positive and ERASE_LLR is negative, so the hard decision of ep is
  // the map itself. Convergence at check pass 0, a cutoff before check pass 0 ends and a
  // schedule UE at iteration 0 must each send it.
  // A cutoff before BP starts cannot be reached: the engine is free from the cutoff of the
  // job ahead plus one, and the collision rule puts the next cutoff at least one packet
  // later. The nearest case is a job that waits for the engine and is cut off NB cycles
  // after its BP starts.
  task test_erase_iter0();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    lbo_tb_frame         first;
    bit          [4095:0] map;
    int                  full;
    int                  llr;
    int                  cut  [3];
    bring_up_params2(default_case(), c, 1, -100, 0);
    if (aborted) return;
    for (int j = 0; j < c.n; j++)
      if (c.prior[j] <= 0) begin
        sb.fail($sformatf("column %0d has prior %0d, not positive", j, c.prior[j]));
        return;
      end
    full = delay_full_map(c);

    // Convergence at check pass 0
    for (int k = 1; k <= 4; k++) begin
      map = c.random_error(k);
      send_map(c, c.syndrome_of(map), map, full, f);
      drain();
      expect_result(f, 0, 0, map, $sformatf("converged at iteration 0, %0d erased", k));
    end

    // Cut off before check pass 0 ends, alone and after waiting for the BP engine
    cut = '{8, rel_check_pass(c, 0) - 1, rel_check_pass(c, 0)};
    foreach (cut[k]) begin
      map = c.random_error(k + 1);
      send_map(c, c.syndrome_of(map), map, delay_map(c, cut[k]), f);
      drain();
      expect_result(f, 4, 0, map, $sformatf("cut off %0d cycles after the decision", cut[k]));
    end
    for (int k = 1; k <= 2; k++) begin
      map = c.random_error(k);
      send_map(c, hard_syndrome_map(1, c, '0), '0, delay_map(c, rel_check_pass(c, 2)), first);
      f = map_frame(c, c.syndrome_of(map), map);
      f.capture_fixed = 1;
      f.capture       = first.capture + 1 + c.correction_beats();
      send(f);
      drain();
      expect_result(f, 4, 0, map, $sformatf("cut off after waiting for BP, %0d erased", k));
    end

    // Schedule UE acting at C_0, then the slot rewritten clean
    use_bank(0);
    inject_word(c, 1, RAM_SCHED, 0, 0, 5, 66);
    use_bank(1);
    for (int k = 1; k <= 2; k++) begin
      map = c.random_error(k);
      send_map(c, c.syndrome_of(map), map, full, f);
      drain();
      expect_result(f, 4, 0, map, $sformatf("schedule UE at iteration 0, %0d erased", k));
    end
    use_bank(0);
    rewrite_unit(c, 1, RAM_SCHED, 0, 0);
    use_bank(1);
    map = c.random_error(2);
    send_map(c, c.syndrome_of(map), map, full, f);
    drain();
    expect_result(f, 0, 0, map, "converged at iteration 0 after the rewrite");
    llr = -100;
    measure("erase_llr", llr);
  endtask

  // FRAMING, BUSY AND LATE WITH MAPS
  task test_erase_framing();
    lbo_tb_case          c;
    lbo_tb_case          c0;
    lbo_tb_frame         f;
    bit          [4095:0] map;
    bit          [255:0] hard;
    int                  full;
    int                  reasons_before;
    bring_up_params2(default_case(), c, 1, 0, 0);
    if (aborted) return;
    load_bank0(c0);
    if (aborted) return;
    full = delay_full_map(c);
    if (delay_full_map(c0) > full) full = delay_full_map(c0);
    wr(REG_DELAY, full, OKAY);
    map  = c.random_error(c.n / 8 + 1);
    hard = hard_syndrome_map(1, c, map);

    // No map to the ERASE bank, TLAST early and missing around the map
    send(make_frame(c, hard));
    f = map_frame(c, hard, map);
    f.fault = lbo_tb_frame::TLAST_EARLY;
    send(f);
    f = map_frame(c, hard, map);
    f.fault = lbo_tb_frame::TLAST_MISSING;
    send(f);
    send(map_frame(c, hard, map));
    drain();

    // A map to the plain bank
    use_bank(0);
    send(map_frame(c0, c0.syndrome_of(c0.random_error(2)), c0.random_error(3)));
    send(make_frame(c0, c0.syndrome_of(c0.random_error(2))));
    drain();

    // Right lengths with the other MAP_FRAME bit, which the kind check alone rejects
    f = make_frame(c0, c0.syndrome_of(c0.random_error(2)));
    f.kind_forced = 1;
    f.kind_map    = 1;
    send(f);
    use_bank(1);
    f = map_frame(c, hard, map);
    f.kind_forced = 1;
    f.kind_map    = 0;
    send(f);
    drain();
    use_bank(0);
    expect_count("framing rejections", sb.rejected[3], 6);
    expect_count("kind mismatches", sb.kind_mismatch, 4);
    expect_count("maps sent to a plain bank", sb.map_on_plain, 1);
    expect_count("ERASE frames with TLAST on the last syndrome beat", sb.map_missing,
                 (c.correction_beats() == 1) ? 2 : 1);

    // Busy and late, with maps
    use_bank(1);
    reasons_before = sb.rejected[5];
    for (int k = 0; k < 3; k++) send(map_frame(c, hard, map));
    drain();
    expect_count("busy rejections", sb.rejected[5] - reasons_before, 1);
    f = map_frame(c, hard, map);
    f.capture_fixed = 1;
    f.capture = now() - full + 10;
    send(f);
    f = map_frame(c, hard, map);
    f.capture_fixed = 1;
    f.capture = now() + 100;
    send(f);
    drain();
    send(map_frame(c, hard, map));
    drain();
    expect_count("busy rejections of ERASE frames", sb.erase_rejected[5], 1);
    expect_count("late rejections of ERASE frames", sb.erase_rejected[6], 1);
    expect_count("future rejections of ERASE frames", sb.erase_rejected[4], 1);
  endtask

  // BANK SWITCH BETWEEN AN ERASE BANK AND A PLAIN BANK
  // Frames are captured on both sides of B with jobs of both banks in flight, so the frame
  // length changes at the boundary.
  task test_erase_switch();
    lbo_tb_case             c1;
    lbo_tb_case             c0;
    lbo_tb_case             code [2];
    lbo_tb_frame            sent [$];
    int                     bound[$];
    int                     full;
    bring_up_params2(default_case(), c1, 1, 0, 0);
    if (aborted) return;
    load_bank0(c0);
    if (aborted) return;
    code = '{c0, c1};
    full = delay_full_map(c1);
    if (delay_full_map(c0) > full) full = delay_full_map(c0);
    wr(REG_DELAY, full, OKAY);

    // ERASE bank to plain bank, then back. The capture times before and at B are further
    // apart than the collision rule's packet length.
    switch_rounds("erase", code, 2, full, sent, bound);
    check_bound(sent, bound);
  endtask

  // A frame for a bank, with a map when the bank has ERASE set, captured at the time given
  // (0 for now minus the usual lag)
  function lbo_tb_frame switch_frame(lbo_tb_case c, int bank, bit [255:0] s,
                                     longint unsigned capture);
    lbo_tb_frame f;
    if (sb.erase_on[bank]) f = map_frame(c, s, c.random_error($urandom_range(1, c.n / 8 + 1)));
    else f = make_frame(c, s);
    if (capture != 0) begin
      f.capture_fixed = 1;
      f.capture       = capture;
    end
    return f;
  endfunction

  // PRIOR RELOAD OF EVERY VARIABLE PASS (finding A2)
  // ERASE_LLR is far from every bank prior, and each job runs past check pass 0 with erased
  // columns, so a prior taken from the bank after BP start changes its posteriors.
  task test_erase_prior_reload();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [4095:0] map;
    bit          [4095:0] e;
    bit          [255:0] s;
    int                  full;
    int                  chosen;
    int                  changed;
    bring_up_params2(default_case(), c, 1, -30, 0);
    if (aborted) return;
    full    = delay_full_map(c);
    chosen  = 0;
    changed = 0;
    for (int tries = 0; tries < 400 && chosen < 10; tries++) begin
      int k_map;
      int k_plain;
      map = c.random_error($urandom_range(2, c.n / 6 + 2));
      e   = error_in(c, map, $urandom_range(1, 3)) | c.random_error($urandom_range(1, 3));
      s   = c.syndrome_of(e);
      k_map = conv_iter(1, c, s, map);
      if (k_map == 0) continue;
      k_plain = conv_iter(1, c, s, '0);
      if (k_map != k_plain) changed++;
      send_map(c, s, map, full, f);
      drain();
      chosen++;
    end
    expect_count("jobs that run past check pass 0 with erased columns", chosen, 10);
    measure("jobs_past_pass0", chosen);
    measure("jobs_where_the_map_changes_convergence", changed);
    if (changed == 0) sb.fail("no job where the map changes the convergence");
  endtask

  // RATE AND LATENCY WITH A MAP ON EVERY FRAME
  task test_rate_2048_erase();
    lbo_tb_case c;
    int         jobs;
    bring_up_params2(default_case(), c, 1, 0, 0);
    if (aborted) return;
    wr(REG_DELAY, 3072, OKAY);
    frames_at_rate(c, 1, jobs);
    expect_count("ERASE frames", sb.erase_frames, jobs);
    measure("erasure_beats", c.correction_beats());
  endtask

  task test_full_latency_erase();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [255:0] hard;
    bit          [4095:0] map;
    int                  last_merge;
    int                  budget;
    if (not_full_build("full_latency_erase")) return;
    bring_up_params2("qc256", c, 1, 0, 0);
    if (aborted) return;
    if (c.iters != 32 || c.lambda != 16) sb.fail("qc256 is not set to 32 iterations and lambda 16");
    map  = c.random_error(24);
    hard = hard_syndrome_map(1, c, map);
    last_merge = rel_complete(c);

    // Complete with the cutoff one cycle after the last merge, partial on it, then D = 3,072
    send_map(c, hard, map, delay_map(c, last_merge + 1), f);
    drain();
    send_map(c, hard, map, delay_map(c, last_merge), f);
    drain();
    send_map(c, hard, map, 3072, f);
    drain();
    expect_count("complete sweeps", sb.status_seen[1], 2);
    expect_count("partial sweeps", sb.status_seen[2], 1);
    budget = 3072 - 4 - c.syndrome_beats() - c.correction_beats();
    measure("erasure_beats", c.correction_beats());
    measure("nonpivot_columns", c.n - c.rank);
    measure("last_beat_to_ready_cycles", last_merge);
    measure("min_r_minus_tl_complete", last_merge + 9);
    measure("capture_to_ready_cycles", last_merge + 9 + 4 + c.syndrome_beats() +
            c.correction_beats());
    if (last_merge + 9 > budget)
      sb.fail($sformatf("worst-case latency %0d with the map does not fit D = 3072", last_merge + 9
              ));
  endtask
