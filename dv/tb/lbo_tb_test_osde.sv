  // EXHAUSTIVE SWEEP
  // Included in the test class.

  // Bank 1 with the case, its PARAM3, valid, active and enabled, D for a complete sweep
  task bring_up_sweep(string case_name, output lbo_tb_case c, input int order,
                      input int lambda = -1, input int iters = -1);
    load_case(1, case_name, c, iters, lambda);
    if (aborted) return;
    write_params3(1, 0, 1, order);
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_DELAY, delay_sweep(c, order), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // The same code in bank 0 with its own PARAM3, valid and inactive
  task second_sweep_bank(string case_name, output lbo_tb_case c, input bit osd_e,
                         input int order, input int lambda = -1, input int iters = -1);
    load_case(0, case_name, c, iters, lambda);
    if (aborted) return;
    write_params3(0, 0, osd_e, order);
    wr(REG_BANK_CTRL, 32'h1, OKAY);
  endtask

  // GROUPS OF THE EXHAUSTIVE SWEEP
  function int binomial(int n, int k);
    int value;
    if (k < 0 || k > n) return 0;
    value = 1;
    for (int i = 1; i <= k; i++) value = value * (n - k + i) / i;
    return value;
  endfunction

  // lambda' = min(lambda, K); K is N - rank for every consistent syndrome
  function int sweep_lambda(lbo_tb_case c);
    return (c.lambda < c.n - c.rank) ? c.lambda : c.n - c.rank;
  endfunction

  function int entries_of_weight(lbo_tb_case c, int weight);
    return binomial(sweep_lambda(c), weight);
  endfunction

  function int groups_of_weight(lbo_tb_case c, int weight);
    return (entries_of_weight(c, weight) + 7) / 8;
  endfunction

  function int first_group(lbo_tb_case c, int weight);
    int group;
    group = 0;
    for (int k = 1; k < weight; k++) group += groups_of_weight(c, k);
    return group;
  endfunction

  function int sweep_groups(lbo_tb_case c, int order);
    return first_group(c, order + 1);
  endfunction

  function int sweep_candidates(lbo_tb_case c, int order);
    int count;
    count = 1;
    for (int k = 1; k <= order; k++) count += entries_of_weight(c, k);
    return count;
  endfunction

  // Candidates scored once groups 0 to x have merged (x = -1 for none)
  function int scored_after(lbo_tb_case c, int order, int x);
    int scored;
    int group;
    scored = 1;
    group  = 0;
    for (int k = 1; k <= order; k++)
    for (int y = 0; y < groups_of_weight(c, k); y++) begin
      if (group > x) return scored;
      scored += (entries_of_weight(c, k) - 8 * y < 8) ? entries_of_weight(c, k) - 8 * y : 8;
      group++;
    end
    return scored;
  endfunction

  // Group and weight of a candidate, by its index in the fixed order
  function int group_of(lbo_tb_case c, int index, output int weight);
    int base;
    base   = 1;
    weight = 0;
    for (int k = 1; k <= lbo_pkg::ORDER_MAX; k++) begin
      if (index < base + entries_of_weight(c, k)) begin
        weight = k;
        return first_group(c, k) + (index - base) / 8;
      end
      base += entries_of_weight(c, k);
    end
    return -1;
  endfunction

  // Candidates of OSD-CS, for a bank without OSD_E
  function int cs_candidates(lbo_tb_case c);
    return 1 + (c.n - c.rank) + sweep_lambda(c) * (sweep_lambda(c) - 1) / 2;
  endfunction

  // TIMES FROM THE DECISION BEAT, BOTH ENGINES FREE
  // Merge of group x, which for x = 0 is also the end of an empty sweep
  function int rel_merge(lbo_tb_case c, int group);
    return rel_osd0(c) + 13 + group;
  endfunction

  function int rel_sweep_end(lbo_tb_case c, int order);
    int count;
    count = sweep_groups(c, order);
    return (count == 0) ? rel_merge(c, 0) : rel_merge(c, count - 1);
  endfunction

  function int delay_sweep(lbo_tb_case c, int order);
    return delay_for_cutoff(c, rel_sweep_end(c, order) + 1) + 16;
  endfunction

  // RESULTS
  task expect_sweep(lbo_tb_frame f, int status, int scored, string what);
    logic [63:0] h;
    if (!sb.header_of.exists(f.job_id)) begin
      sb.fail($sformatf("%s: job %0d has no packet", what, f.job_id));
      return;
    end
    h = sb.header_of[f.job_id];
    if (hdr_status(h) != status || hdr_scored(h) != scored)
      sb.fail($sformatf(
              "%s: job %0d status %0d scored %0d, the specification gives status %0d scored %0d",
              what, f.job_id, hdr_status(h), hdr_scored(h), status, scored));
  endtask

  // Non-pivot columns set in a correction, which is the weight of the candidate it came from.
  // The testbench sorts and eliminates on the model's posteriors of the last iteration.
  function int flipped_columns(int bank, lbo_tb_case c, bit [255:0] s, bit [4095:0] e);
    int         post[4096];
    bit [4095:0] e0;
    int         r;
    int         count;
    lbo_model_set_erase('0);
    if (!sb.posteriors(bank, s, c.iters, post)) return -1;
    if (!c.osd0(post, s, e0, r)) return -1;
    count = 0;
    foreach (c.nonpivot[k]) if (e[c.nonpivot[k]]) count++;
    return count;
  endfunction

  function bit [4095:0] correction_sent(lbo_tb_frame f);
    if (!sb.correction_of.exists(f.job_id)) return '0;
    return sb.correction_of[f.job_id];
  endfunction

  // SEARCH THROUGH THE MODEL'S PROBE
  // A syndrome whose complete sweep on the bank, as it is set now, is won by a candidate of
  // the weight given, and with tie_wanted one that a later candidate of equal cost follows.
  function bit find_winner(int bank, lbo_tb_case c, int weight, bit tie_wanted,
                           output bit [255:0] s, output int index);
    int status;
    int winner_weight;
    int k_nonpivot;
    int candidates;
    int tie;
    index = 0;
    for (int tries = 0; tries < 6000; tries++) begin
      s = c.syndrome_of(c.random_error(2 + tries % (c.n / 4 + 1)));
      if (s == '0) continue;
      lbo_model_set_erase('0);
      status = lbo_model_probe(bank, s, index, winner_weight, k_nonpivot, candidates, tie);
      if (status == 1 && winner_weight == weight && (!tie_wanted || tie != 0)) return 1;
    end
    return 0;
  endfunction

  // Full D, then the cutoff on group x's merge and one cycle after it
  task send_around_merge(lbo_tb_case c, bit [255:0] s, int order, int group,
                         output lbo_tb_frame whole, output lbo_tb_frame on_merge,
                         output lbo_tb_frame after_merge);
    wr(REG_DELAY, delay_sweep(c, order), OKAY);
    whole = make_frame(c, s);
    send(whole);
    drain();
    send_cut(c, s, rel_merge(c, group));
    on_merge = last_frame;
    drain();
    send_cut(c, s, rel_merge(c, group) + 1);
    after_merge = last_frame;
    drain();
  endtask

  // EVERY ORDER
  // Both banks hold the build's case. Each order is written into the inactive bank, which
  // then becomes active. Three frames decode in full, one is cut off on the first merge and
  // one a cycle later.
  task test_osde_orders();
    lbo_tb_case  c;
    lbo_tb_case  c0;
    lbo_tb_frame f;
    int          active;
    bring_up_sweep(default_case(), c, lbo_pkg::ORDER_MAX);
    if (aborted) return;
    second_sweep_bank(default_case(), c0, 1, 0);
    if (aborted) return;
    active = 1;
    measure("sweep_lambda", sweep_lambda(c));
    for (int order = 0; order <= lbo_pkg::ORDER_MAX; order++) begin
      lbo_tb_frame sent[$];
      int          count;
      int          bank;
      bank = 1 - active;
      write_params3(bank, 0, 1, order);
      use_bank(bank);
      active = bank;
      count  = sweep_groups(c, order);
      measure($sformatf("groups_order%0d", order), count);
      measure($sformatf("candidates_order%0d", order), sweep_candidates(c, order));

      wr(REG_DELAY, delay_sweep(c, order), OKAY);
      for (int k = 0; k < 3; k++) begin
        f = make_frame(c, hard_syndrome(bank, c));
        send(f);
        sent.push_back(f);
        drain();
      end
      foreach (sent[k])
        expect_sweep(sent[k], 1, sweep_candidates(c, order), $sformatf("order %0d, full D", order));

      // On the first merge nothing is merged yet; an empty sweep completes in that cycle
      send_cut(c, hard_syndrome(bank, c), rel_merge(c, 0));
      drain();
      expect_sweep(last_frame, 3, 1, $sformatf("order %0d, cut on the first merge", order));
      send_cut(c, hard_syndrome(bank, c), rel_merge(c, 0) + 1);
      drain();
      expect_sweep(last_frame, (count > 1) ? 2 : 1, scored_after(c, order, 0),
                   $sformatf("order %0d, cut after the first merge", order));
    end
  endtask

  // EMPTY AND SHORT SWEEPS (finding T6)
  // An empty sweep completes at E0 + 13 with status 1 and scored 1, and the OSD engine is
  // free from E0 + 14. A second job is placed so that its handover falls around that cycle,
  // and is cut off on and one cycle after its own OSD-0, so that an engine held one cycle
  // too long or freed one cycle early changes its status. The bank runs few enough
  // iterations that the second job waits for the OSD engine and not for BP.
  function int iters_behind_osd(lbo_tb_case c);
    int osd_len;
    int iters;
    osd_len = e0_lead(c.n);
    iters   = (osd_len + 12 - c.sched_len - 8) / (2 * c.sched_len + 16);
    return (iters < c.iters) ? iters : c.iters;
  endfunction

  task empty_sweep_pair(int bank, lbo_tb_case c, int order, string what);
    for (int offset = -1; offset <= 1; offset++)
    for (int after = 0; after <= 1; after++) begin
      lbo_tb_frame     first;
      lbo_tb_frame     second;
      longint unsigned sent_at;
      longint unsigned e0_first;
      longint unsigned handover_first;
      longint unsigned decision;
      longint unsigned bp_start;
      longint unsigned handover;
      longint unsigned e0_second;
      int              lead;
      int              rel_cut;
      wr(REG_DELAY, delay_sweep(c, order), OKAY);
      first   = make_frame(c, hard_syndrome(bank, c));
      sent_at = now();
      send(first);
      lead           = int'(first.t_last - sent_at);
      handover_first = first.t_last + longint'(rel_check_pass(c, c.iters) + 1);
      e0_first       = first.t_last + longint'(rel_osd0(c));

      // Handover of the second job at E0 + 14 + offset if the OSD engine were free
      decision = e0_first + 14 + longint'(offset) - longint'(rel_check_pass(c, c.iters) + 1);
      bp_start = decision + 3;
      if (bp_start < handover_first + 1) begin
        sb.fail($sformatf("%s: the second job would wait for the BP engine", what));
        bp_start = handover_first + 1;
      end
      handover = bp_start + longint'(rel_check_pass(c, c.iters) + 1 - 3);
      if (handover < e0_first + 14) handover = e0_first + 14;
      e0_second = handover + longint'(rel_osd0(c) - rel_check_pass(c, c.iters) - 1);
      rel_cut = int'(e0_second - decision) + after;
      wr(REG_DELAY, delay_for_cutoff(c, rel_cut), OKAY);
      second = make_frame(c, hard_syndrome(bank, c));
      send_decided_at(second, decision, lead);
      drain();
      if (second.t_last != decision)
        sb.fail($sformatf("%s: second frame decided at %0d, aimed at %0d", what, second.t_last,
                          decision));
      expect_sweep(first, 1, 1, {what, ", first job"});
      expect_sweep(second, after ? 3 : 4, after ? 1 : 0,
                   $sformatf("%s, second job aimed at a handover at E0 + %0d, cut %0s its OSD-0",
                             what, 14 + offset, after ? "after" : "on"));
    end
  endtask

  task empty_sweep_edges(int bank, lbo_tb_case c, int order, string what);
    send_cut(c, hard_syndrome(bank, c), rel_merge(c, 0));
    drain();
    expect_sweep(last_frame, 3, 1, {what, ", cut on E0 + 13"});
    send_cut(c, hard_syndrome(bank, c), rel_merge(c, 0) + 1);
    drain();
    expect_sweep(last_frame, 1, 1, {what, ", cut on E0 + 14"});
    empty_sweep_pair(bank, c, order, what);
  endtask

  task test_osde_short();
    lbo_tb_case c;
    lbo_tb_case c0;
    int         iters;
    int         full;

    // ORDER 0 with the case's lambda, then lambda 0 at ORDER 4 in bank 0
    load_case(1, default_case(), c, -1, -1, 0);
    if (aborted) return;
    iters = iters_behind_osd(c);
    measure("iterations", iters);
    if (iters < 1) begin
      sb.fail("no iteration count keeps BP shorter than the OSD engine");
      return;
    end
    bring_up_sweep(default_case(), c, 0, -1, iters);
    if (aborted) return;
    if (sweep_groups(c, 0) != 0) sb.fail("ORDER 0 gives groups");
    empty_sweep_edges(1, c, 0, "ORDER 0");
    second_sweep_bank(default_case(), c0, 1, lbo_pkg::ORDER_MAX, 0, iters);
    if (aborted) return;
    use_bank(0);
    if (sweep_groups(c0, lbo_pkg::ORDER_MAX) != 0) sb.fail("lambda 0 gives groups");
    empty_sweep_edges(0, c0, lbo_pkg::ORDER_MAX, "lambda 0");

    // lambda' below lambda needs a code with fewer than 16 non-pivot columns, which only the
    // small build's tiny case has
    if (lbo_pkg::N_OSD != 64) begin
      measure("short_lambda_run", 0);
      return;
    end
    load_case(1, "tiny", c, -1, lbo_pkg::LAMBDA_MAX);
    if (aborted) return;
    write_params3(1, 0, 1, lbo_pkg::ORDER_MAX);
    use_bank(1);
    measure("short_lambda_run", 1);
    measure("short_lambda", sweep_lambda(c));
    if (sweep_lambda(c) >= c.lambda) sb.fail("tiny does not cut lambda short");
    full = delay_sweep(c, lbo_pkg::ORDER_MAX);
    for (int k = 0; k < 3; k++) begin
      wr(REG_DELAY, full, OKAY);
      send(make_frame(c, hard_syndrome(1, c)));
      drain();
      expect_sweep(last_frame, 1, sweep_candidates(c, lbo_pkg::ORDER_MAX),
                   "lambda' below lambda, full D");
    end
    for (int weight = 2; weight <= lbo_pkg::ORDER_MAX; weight++) begin
      int group;
      group = first_group(c, weight) + groups_of_weight(c, weight) / 2;
      send_cut(c, hard_syndrome(1, c), rel_merge(c, group) + 1);
      drain();
      expect_sweep(last_frame, 2, scored_after(c, lbo_pkg::ORDER_MAX, group),
                   $sformatf("lambda' below lambda, cut inside weight %0d", weight));

      // A second job right behind the cut one
      wr(REG_DELAY, full, OKAY);
      send(make_frame(c, hard_syndrome(1, c)));
      drain();
      expect_sweep(last_frame, 1, sweep_candidates(c, lbo_pkg::ORDER_MAX),
                   "lambda' below lambda, the job after a cutoff");
    end
  endtask

  // TIES ACROSS WEIGHTS
  // The probe reports a later candidate of the winner's cost. The winner is the earlier one,
  // so the correction must flip as many non-pivot columns as the probe's winner.
  task ties_on_bank(int bank, lbo_tb_case c, int rounds, string what);
    bit [255:0] s;
    int         index;
    int         found;
    found = 0;
    for (int k = 0; k < rounds; k++) begin
      int weight;
      int seen;
      weight = k % (lbo_pkg::ORDER_MAX + 1);
      if (!find_winner(bank, c, weight, 1, s, index)) continue;
      found++;
      wr(REG_DELAY, delay_sweep(c, lbo_pkg::ORDER_MAX), OKAY);
      send(make_frame(c, s));
      drain();
      expect_sweep(last_frame, 1, sweep_candidates(c, lbo_pkg::ORDER_MAX), what);
      seen = flipped_columns(bank, c, s, correction_sent(last_frame));
      if (seen != weight)
        sb.fail($sformatf("%s: job %0d flips %0d non-pivot columns, the earliest winner %0d",
                          what, last_frame.job_id, seen, weight));
    end
    measure({what, "_ties"}, found);
    if (found == 0) sb.fail({what, ": no syndrome with a tie was found"});
  endtask

  task test_osde_ties();
    lbo_tb_case c;
    lbo_tb_case flat;
    bring_up_sweep(default_case(), c, lbo_pkg::ORDER_MAX);
    if (aborted) return;
    ties_on_bank(1, c, 10, "default_case");

    // All priors equal on the small build, so every candidate's cost is its flip count
    if (lbo_pkg::N_OSD == 64) begin
      second_sweep_bank("qc32_flat", flat, 1, lbo_pkg::ORDER_MAX);
      if (aborted) return;
      use_bank(0);
      ties_on_bank(0, flat, 10, "flat_priors");
    end
  endtask

  // WEIGHT-3 AND WEIGHT-4 WINNERS (finding T1)
  // ORDER 3 in bank 1 for a weight-3 winner, ORDER 4 in bank 0 for a weight-4 winner. The
  // winner must leave whole: in full, cut off one cycle after the merge of its group with
  // the same correction, and on that merge with another one.
  task wide_winner(int bank, lbo_tb_case c, int order, int weight);
    bit          [255:0] s;
    int                  index;
    int                  group;
    int                  group_weight;
    int                  count;
    lbo_tb_frame         whole;
    lbo_tb_frame         on_merge;
    lbo_tb_frame         after_merge;
    string               what;
    what = $sformatf("weight-%0d winner at ORDER %0d", weight, order);
    if (!find_winner(bank, c, weight, 0, s, index)) begin
      sb.fail({what, ": no syndrome found"});
      return;
    end
    group = group_of(c, index, group_weight);
    count = sweep_groups(c, order);
    measure($sformatf("winner%0d_index", weight), index);
    measure($sformatf("winner%0d_group", weight), group);
    if (group_weight != weight)
      sb.fail($sformatf("%s: candidate %0d lies in a group of weight %0d", what, index,
                        group_weight));
    send_around_merge(c, s, order, group, whole, on_merge, after_merge);
    expect_sweep(whole, 1, sweep_candidates(c, order), {what, ", full D"});
    expect_sweep(after_merge, (group == count - 1) ? 1 : 2, scored_after(c, order, group),
                 {what, ", cut after its merge"});
    expect_sweep(on_merge, (group == 0) ? 3 : 2, scored_after(c, order, group - 1),
                 {what, ", cut on its merge"});
    if (flipped_columns(bank, c, s, correction_sent(whole)) != weight)
      sb.fail($sformatf("%s: the full decode flips %0d non-pivot columns", what,
                        flipped_columns(bank, c, s, correction_sent(whole))));
    if (correction_sent(after_merge) != correction_sent(whole))
      sb.fail({what, ": cut after its merge, the correction is not the winner's"});
    if (correction_sent(on_merge) == correction_sent(whole))
      sb.fail({what, ": cut on its merge, the correction is already the winner's"});
  endtask

  task test_osde_wide_winner();
    lbo_tb_case c;
    lbo_tb_case c0;
    bring_up_sweep(default_case(), c, 3);
    if (aborted) return;
    second_sweep_bank(default_case(), c0, 1, lbo_pkg::ORDER_MAX);
    if (aborted) return;
    wide_winner(1, c, 3, 3);
    use_bank(0);
    wide_winner(0, c0, lbo_pkg::ORDER_MAX, 4);
    wide_winner(0, c0, lbo_pkg::ORDER_MAX, 3);
  endtask

  // CUTOFFS INSIDE THE WEIGHT-3 AND WEIGHT-4 GROUPS
  // Cutoffs one cycle after the last merge of the weight before, after the first merge of
  // the weight, in the middle, and on and after its last merge. At ORDER 4 the last is a
  // complete sweep. Bank 0 then repeats the weight-3 edges at ORDER 3, where those groups
  // end the sweep.
  task cut_after_merges(lbo_tb_case c, bit [255:0] s, int order, int weight);
    int first;
    int last;
    int count;
    int cuts  [$];
    first = first_group(c, weight);
    last  = first + groups_of_weight(c, weight) - 1;
    count = sweep_groups(c, order);
    cuts  = '{first - 1, first, (first + last) / 2, last - 1, last};
    foreach (cuts[k]) begin
      send_cut(c, s, rel_merge(c, cuts[k]) + 1);
      drain();
      expect_sweep(last_frame, (cuts[k] == count - 1) ? 1 : (cuts[k] < 0) ? 3 : 2,
                   scored_after(c, order, cuts[k]),
                   $sformatf("ORDER %0d, cut after the merge of group %0d of %0d", order, cuts[k],
                             count));
    end
  endtask

  task test_osde_cutoff();
    lbo_tb_case c;
    lbo_tb_case c0;
    bit [255:0] s;
    int         index;
    bring_up_sweep(default_case(), c, lbo_pkg::ORDER_MAX);
    if (aborted) return;
    second_sweep_bank(default_case(), c0, 1, 3);
    if (aborted) return;
    if (!find_winner(1, c, 4, 0, s, index)) begin
      sb.note("no weight-4 winner found, the cutoffs take a syndrome on which BP fails");
      s = hard_syndrome(1, c);
    end
    measure("groups_order4", sweep_groups(c, lbo_pkg::ORDER_MAX));
    cut_after_merges(c, s, lbo_pkg::ORDER_MAX, 3);
    cut_after_merges(c, s, lbo_pkg::ORDER_MAX, 4);
    use_bank(0);
    cut_after_merges(c0, s, 3, 3);
  endtask

  // LAMBDA FROM 1 TO 16
  // Each lambda is loaded with the case into the inactive bank at ORDER 4, which then
  // becomes active. Where C(lambda', k) is not a multiple of 8 the last group of weight k is
  // partly empty. A complete sweep, then cutoffs on and one cycle after the last merge of
  // each weight.
  task test_osde_lambdas();
    lbo_tb_case c;
    bit [255:0] s;
    int         lambdas[$];
    int         active;
    int         order;
    order   = lbo_pkg::ORDER_MAX;
    lambdas = (lbo_pkg::N_OSD == 512) ? '{1, 3, 7, 13} : '{1, 2, 3, 5, 6, 7, 9, 11, 13, 16};
    load_case(1, default_case(), c);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    active = 1;
    s      = hard_syndrome(1, c);
    foreach (lambdas[k]) begin
      int bank;
      int count;
      bank = 1 - active;
      load_case(bank, default_case(), c, -1, lambdas[k]);
      if (aborted) return;
      write_params3(bank, 0, 1, order);
      use_bank(bank);
      active = bank;
      count  = sweep_groups(c, order);
      wr(REG_DELAY, delay_sweep(c, order), OKAY);
      send(make_frame(c, s));
      drain();
      expect_sweep(last_frame, 1, sweep_candidates(c, order),
                   $sformatf("lambda %0d, full D", lambdas[k]));
      for (int weight = 1; weight <= order; weight++) begin
        int last;
        last = first_group(c, weight + 1) - 1;
        if (groups_of_weight(c, weight) == 0) continue;
        for (int after = 0; after <= 1; after++) begin
          send_cut(c, s, rel_merge(c, last) + after);
          drain();
          expect_sweep(last_frame, (after && last == count - 1) ? 1 : (!after && last == 0) ? 3 : 2,
                       scored_after(c, order, last - 1 + after),
                       $sformatf("lambda %0d, cut %0s the last merge of weight %0d", lambdas[k],
                                 after ? "after" : "on", weight));
        end
      end
    end
  endtask

  // SOFT FRAMES IN THE EXHAUSTIVE SWEEP
  // OSD decodes s xor f, and the flip beats carry the flips of the sweep's result. Both
  // banks hold the case with SOFT set, and ORDER 4 down to 0 is written into each in turn.
  // The frames carry up to two measurement errors of reliability 1 to 12 and are found with
  // the probe, so that BP does not converge on them.
  task test_osde_soft();
    lbo_tb_case  c;
    lbo_tb_case  c0;
    lbo_tb_frame f;
    int          active;
    int          flipped;
    load_case(1, default_case(), c);
    if (aborted) return;
    write_params3(1, 1, 1, lbo_pkg::ORDER_MAX);
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    load_case(0, default_case(), c0);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    active  = 1;
    flipped = 0;
    for (int order = lbo_pkg::ORDER_MAX; order >= 0; order--) begin
      bit [ 255:0] s;
      bit [2047:0] values;
      int          full;
      int          middle;
      if (order < lbo_pkg::ORDER_MAX) begin
        write_params3(1 - active, 1, 1, order);
        use_bank(1 - active);
        active = 1 - active;
      end
      full   = delay_sweep(c, order) + c.soft_beats() - c.syndrome_beats();
      middle = sweep_groups(c, order) / 2;
      for (int k = 0; k < 4; k++) begin
        if (!find_soft_sweep(active, c, s, values, 2)) begin
          sb.fail($sformatf("ORDER %0d: no soft frame found on which BP fails", order));
          return;
        end
        if (k < 3) begin
          send_soft(c, values, full, f);
          drain();
          expect_sweep(f, 1, sweep_candidates(c, order),
                       $sformatf("soft, ORDER %0d, full D", order));
        end else begin
          send_soft(c, values, delay_soft(c, rel_merge(c, middle) + 1), f);
          drain();
          expect_sweep(f, (middle >= sweep_groups(c, order) - 1) ? 1 : 2,
                       scored_after(c, order, middle),
                       $sformatf("soft, ORDER %0d, cut after the merge of group %0d", order,
                                 middle));
        end
        if (sb.flips_of.exists(f.job_id) && sb.flips_of[f.job_id] != '0) flipped++;
      end
    end
    measure("jobs_with_flips", flipped);
  endtask

  // ERASURE MAP IN THE EXHAUSTIVE SWEEP
  // Candidate costs take the effective priors, so an erased column costs ERASE_LLR. Bank 1
  // has ERASE set with ERASE_LLR of 0, then of -20, at ORDER 4. Map frames decode in full
  // and are cut off after the middle merge of weight 3 and of weight 4.
  task test_osde_erase();
    lbo_tb_case c;
    lbo_tb_case c0;
    int         order;
    int         active;
    order = lbo_pkg::ORDER_MAX;
    load_case(1, default_case(), c);
    if (aborted) return;
    write_params2(1, 1, 0, 0);
    write_params3(1, 0, 1, order);
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    load_case(0, default_case(), c0);
    if (aborted) return;
    write_params2(0, 1, -20, 0);
    write_params3(0, 0, 1, order);
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    active = 1;
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        use_bank(0);
        active = 0;
      end
      for (int k = 0; k < 6; k++) begin
        bit          [4095:0] map;
        bit          [255:0] s;
        lbo_tb_frame         f;
        map = c.random_error($urandom_range(1, c.n / 4));
        s   = (k == 0) ? c.syndrome_of(error_in(c, map, $urandom_range(1, 6))) :
            hard_syndrome_map(active, c, map);
        if (k < 4) begin
          send_map(c, s, map, delay_sweep(c, order) + c.correction_beats(), f);
          drain();
          if (sb.header_of.exists(f.job_id) && hdr_status(sb.header_of[f.job_id]) != 0)
            expect_sweep(f, 1, sweep_candidates(c, order),
                         $sformatf("ERASE bank %0d, map frame %0d, full D", active, k));
        end else begin
          int group;
          group = first_group(c, k - 1) + groups_of_weight(c, k - 1) / 2;
          send_map(c, s, map, delay_map(c, rel_merge(c, group) + 1), f);
          drain();
          if (sb.header_of.exists(f.job_id) && hdr_status(sb.header_of[f.job_id]) != 0)
            expect_sweep(f, 2, scored_after(c, order, group),
                         $sformatf("ERASE bank %0d, cut inside weight %0d", active, k - 1));
        end
      end
    end
  endtask

  // PARAM3 OUT OF RANGE
  // ORDER 5 to 7 is refused with SLVERR whatever SOFT and OSD_E say, alone and as the last
  // unit of a PARAM burst, and the bank keeps its ORDER 2 and stays hard.
  task test_param3_errors();
    lbo_tb_case  c;
    lbo_tb_case  c0;
    bit   [63:0] words[$];
    logic [ 1:0] resp;
    bring_up_sweep(default_case(), c, 1);
    if (aborted) return;
    second_sweep_bank(default_case(), c0, 1, 2);
    if (aborted) return;
    for (int order = lbo_pkg::ORDER_MAX + 1; order < 8; order++)
      write_params3(0, 0, 1, order, SLVERR);
    write_params3(0, 0, 0, 6, SLVERR);
    write_params3(0, 1, 1, 7, SLVERR);
    words = '{c0.tbl_word[0], params2_word(0, 0, 0), params3_word(1, 1, 5)};
    tbl.burst(20'(lbo_pkg::TBL_PARAM_BASE), words, resp);
    cycles(1);
    if (resp != 2'(SLVERR))
      sb.fail($sformatf("PARAM burst with ORDER 5 in PARAM3: BRESP %0d, expected 2", resp));

    // The active bank is locked, so even a good word is refused there
    write_params3(1, 0, 1, 3, SLVERR);
    measure("params3_refused", sb.params3_refused);

    // Bank 0 decodes at ORDER 2 with hard frames
    use_bank(0);
    wr(REG_DELAY, delay_sweep(c0, 2), OKAY);
    for (int k = 0; k < 3; k++) begin
      send(make_frame(c0, hard_syndrome(0, c0)));
      drain();
      expect_sweep(last_frame, 1, sweep_candidates(c0, 2), "bank 0 after refused PARAM3 words");
    end
    expect_count("framing rejections", sb.rejected[3], 0);

    // A good word still takes effect afterwards
    write_params3(1, 0, 1, lbo_pkg::ORDER_MAX);
    use_bank(1);
    wr(REG_DELAY, delay_sweep(c, lbo_pkg::ORDER_MAX), OKAY);
    send(make_frame(c, hard_syndrome(1, c)));
    drain();
    expect_sweep(last_frame, 1, sweep_candidates(c, lbo_pkg::ORDER_MAX),
                 "ORDER 4 after the errors");
  endtask

  // SWITCH BETWEEN THE SWEEP MODES
  // Bank 1 sweeps exhaustively at ORDER 4 and bank 0 with OSD-CS, on the same code. Each
  // round arms a switch, sends a frame captured before B and one at B, both in flight
  // together, then one more on the new bank. D covers a job that waits for the other's
  // OSD, so every job completes its sweep.
  task test_osde_switch();
    lbo_tb_case      c;
    lbo_tb_case      c0;
    lbo_tb_case      code[2];
    lbo_tb_frame     sent[$];
    int              bound[$];
    int              full;
    bring_up_sweep(default_case(), c, lbo_pkg::ORDER_MAX);
    if (aborted) return;
    second_sweep_bank(default_case(), c0, 0, 0);
    if (aborted) return;
    code = '{c0, c};
    full = delay_sweep(c, lbo_pkg::ORDER_MAX);
    if (delay_full(c0) > full) full = delay_full(c0);
    full = 2 * full;
    wr(REG_DELAY, full, OKAY);

    switch_rounds("hard", code, 4, full, sent, bound);
    check_bound(sent, bound);
    foreach (sent[k])
      expect_sweep(sent[k], 1, (bound[k] == 1) ? sweep_candidates(c, lbo_pkg::ORDER_MAX) :
                   cs_candidates(c0), $sformatf("switch frame %0d on bank %0d", k, bound[k]));
  endtask

  // WORST CASE AT FULL SIZE
  // 32 iterations, lambda 16 and ORDER 4: 315 groups. Complete with the cutoff one cycle
  // after the last merge, partial on it, and complete at D = 3,072. With SOFT set the frame
  // has ceil(M/8) syndrome beats, which come before the decision beat.
  task latency_round(lbo_tb_case c, bit soft_syn, bit [255:0] s, bit [2047:0] values);
    int last_merge;
    int beats;
    last_merge = rel_sweep_end(c, lbo_pkg::ORDER_MAX);
    beats      = soft_syn ? c.soft_beats() : c.syndrome_beats();
    for (int k = 0; k < 3; k++) begin
      lbo_tb_frame f;
      int          delay;
      case (k)
        0: delay = delay_for_cutoff(c, last_merge + 1);
        1: delay = delay_for_cutoff(c, last_merge);
        default: delay = 3072;
      endcase
      if (soft_syn && k < 2) delay += c.soft_beats() - c.syndrome_beats();
      wr(REG_DELAY, delay, OKAY);
      f = soft_syn ? soft_frame(c, values) : make_frame(c, s);
      send(f);
      drain();
      if (k == 1)
        expect_sweep(f, 2,
                     scored_after(c, lbo_pkg::ORDER_MAX, sweep_groups(c, lbo_pkg::ORDER_MAX) - 2),
                     $sformatf("%s, cut on the last merge", soft_syn ? "soft" : "hard"));
      else
        expect_sweep(f, 1, sweep_candidates(c, lbo_pkg::ORDER_MAX),
                     $sformatf("%s, round %0d", soft_syn ? "soft" : "hard", k));
    end
    measure(soft_syn ? "soft_syndrome_beats" : "syndrome_beats", beats);
    measure(soft_syn ? "soft_last_beat_to_ready_cycles" : "last_beat_to_ready_cycles", last_merge);
    measure(soft_syn ? "soft_capture_to_ready_cycles" : "capture_to_ready_cycles",
            last_merge + 9 + 4 + beats);
    if (last_merge + 9 > 3072 - 4 - beats)
      sb.fail($sformatf("worst-case latency %0d with %0d syndrome beats does not fit D = 3072",
                        last_merge, beats));
  endtask

  // A soft frame on which the bank's BP does not converge, found through the probe
  function bit find_soft_sweep(int bank, lbo_tb_case c, output bit [255:0] s,
                               output bit [2047:0] values, input int wrong = 0);
    int index;
    int weight;
    int k_nonpivot;
    int candidates;
    int tie;
    for (int tries = 0; tries < 400; tries++) begin
      s = c.syndrome_of(c.random_error(2 + tries % (c.n / 4 + 1)));
      values = soft_values(c, s, random_checks(c, wrong), 1, 128, 1, 12);
      lbo_model_set_erase('0);
      lbo_model_set_soft(values);
      if (lbo_model_probe(bank, s, index, weight, k_nonpivot, candidates, tie) == 1) return 1;
    end
    return 0;
  endfunction

  task test_full_latency_osde();
    lbo_tb_case          c;
    lbo_tb_case          c0;
    bit          [255:0] s;
    bit          [2047:0] values;
    if (not_full_build("full_latency_osde")) return;
    bring_up_sweep("qc256", c, lbo_pkg::ORDER_MAX);
    if (aborted) return;
    if (c.iters != 32 || c.lambda != 16) sb.fail("qc256 is not set to 32 iterations and lambda 16");
    measure("groups", sweep_groups(c, lbo_pkg::ORDER_MAX));
    measure("candidates", sweep_candidates(c, lbo_pkg::ORDER_MAX));
    if (sweep_groups(c, lbo_pkg::ORDER_MAX) != lbo_pkg::E_GROUPS_MAX)
      sb.fail($sformatf("%0d groups, the worst case has %0d", sweep_groups(c, lbo_pkg::ORDER_MAX),
                        lbo_pkg::E_GROUPS_MAX));
    latency_round(c, 0, hard_syndrome(1, c), '0);

    // The same code in bank 0 with SOFT and OSD_E set
    load_case(0, "qc256", c0);
    if (aborted) return;
    write_params3(0, 1, 1, lbo_pkg::ORDER_MAX);
    use_bank(0);
    if (!find_soft_sweep(0, c0, s, values)) begin
      sb.fail("no soft frame found on which BP fails to converge");
      return;
    end
    latency_round(c0, 1, s, values);
  endtask

  // ONE FRAME PER 2,048 CYCLES AT ORDER 4
  // Hard frames with table writes into bank 0, then soft frames on bank 0 with table writes
  // into bank 1.
  task test_rate_2048_osde();
    lbo_tb_case c;
    lbo_tb_case c0;
    int         jobs;
    bring_up_sweep(default_case(), c, lbo_pkg::ORDER_MAX);
    if (aborted) return;
    wr(REG_DELAY, 3072, OKAY);
    frames_at_rate(c, 0, jobs);
    measure("hard_jobs", jobs);
    drain();

    load_case(0, default_case(), c0);
    if (aborted) return;
    write_params3(0, 1, 1, lbo_pkg::ORDER_MAX);
    use_bank(0);
    tables_start(c, 1);
    for (int k = 0; k < jobs; k++) begin
      lbo_tb_frame         f;
      longint unsigned     start;
      bit          [255:0] s;
      bit          [2047:0] values;
      start = now();
      if (!find_soft_sweep(0, c0, s, values)) sb.fail("no soft frame found on which BP fails");
      f = soft_frame(c0, values);
      send(f);
      wait_until(start + 2048);
    end
    tables_stop();
    expect_count("rejections at one frame per 2,048 cycles, hard then soft", frame_rejections(), 0);
    measure("soft_jobs", jobs);
  endtask
