  // WINDOW BANKS, CUTOFFS, SWITCHES, FEATURES AND TARGETS
  // Included in the test class after the first window tests, whose helpers it uses.

  task run_window2(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "window_pred_cutoff":  test_window_pred_cutoff();
      "window_large_delay":  test_window_large_delay();
      "window_switch":       test_window_switch();
      "window_features":     test_window_features();
      "full_latency_window": test_full_latency_window();
      "rate_window":         test_rate_window();
      default:               handled = 0;
    endcase
  endtask

  // Raw syndrome of a frame that decodes s, with K as the last window packet left it. It holds
  // only while no window job is in flight.
  function bit [255:0] raw_for(lbo_tb_case c, bit [255:0] s);
    bit [255:0] raw;
    raw = s ^ sb.carry;
    for (int i = c.m; i < 256; i++) raw[i] = 0;
    return raw;
  endfunction

  function lbo_tb_frame window_raw_frame(lbo_tb_case c, bit [255:0] raw, bit start);
    lbo_tb_frame f;
    f = make_frame(c, raw);
    f.start = start;
    return f;
  endfunction

  // Window period over several codes: the longest compute time behind the longest check
  function int wait_period_of(lbo_tb_case codes[$], int commits[$]);
    int compute;
    int check;
    compute = 0;
    check   = 0;
    foreach (codes[k]) begin
      if (rel_complete(codes[k]) > compute) compute = rel_complete(codes[k]);
      if ((commits[k] + 63) / 64 + (codes[k].n + 7) / 8 > check)
        check = (commits[k] + 63) / 64 + (codes[k].n + 7) / 8;
    end
    return compute + check + 24;
  endfunction

  function int rejections();
    return sb.rejected[14] + frame_rejections();
  endfunction

  task wait_unlocked(int bank);
    logic [31:0] status;
    forever begin
      rd(REG_BANK_STATUS, status);
      if ((!status[3] && !status[4+bank]) || sb.watchdog_fired) break;
      cycles(20);
    end
  endtask

  // PREDECESSOR CUT OFF
  // Each predecessor decodes a syndrome on which BP fails, cut off in BP, on OSD-0, after the
  // first merge and after the third. Its successor takes K after the commit of what it
  // released, once sent after the predecessor's check and once right behind it, waiting for
  // that check.
  task test_window_pred_cutoff();
    lbo_tb_case  c;
    lbo_tb_frame pred;
    int          nc;
    int          full;
    int          cuts      [4];
    int          statuses  [4];
    bring_up_window(default_case(), c, 75, 25);
    if (aborted) return;
    nc       = commit_for(c, 75);
    full     = delay_full(c);
    cuts     = '{rel_check_pass(c, 2) + 1, rel_osd0(c) + 1, rel_osd0(c) + 14, rel_osd0(c) + 16};
    statuses = '{4, 3, 2, 2};
    for (int r = 0; r < 8; r++) begin
      bit [255:0] s;
      int         cut_delay;
      s = hard_syndrome(1, c);
      cut_delay = delay_for_cutoff(c, cuts[r%4]);
      wr(REG_DELAY, cut_delay, OKAY);
      pred = window_raw_frame(c, (r == 0) ? s : raw_for(c, s), r == 0);
      send(pred);
      if (r < 4) begin
        drain();
        wr(REG_DELAY, full, OKAY);
      end else begin
        wr(REG_DELAY, full + cut_delay + (nc + 63) / 64 + (c.n + 7) / 8 + 16, OKAY);
      end
      send_window(c, 0);
      expect_reason(0, "successor");
      drain();
      expect_status(pred, statuses[r%4], $sformatf("predecessor cut off in round %0d", r));
      check_records();
    end
    expect_windows(16, "predecessors cut off");
    if (sb.carry_nonzero == 0) sb.fail("no successor took a nonzero carry");
    measure("windows_with_carry", sb.carry_nonzero);
  endtask

  // D TOO LARGE FOR THE PERIOD
  // With D = 2 P + 64 the third window of a stream finds both slots held, which breaks the
  // chain, and the windows after it are refused with reason 14 until a START. The stream then
  // goes on at the period that the slot rule asks for, with no rejection.
  task test_window_large_delay();
    lbo_tb_case      c;
    int              nc;
    int              period;
    int              slot_period;
    int              big;
    int              refused;
    longint unsigned at;
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;
    nc          = commit_for(c, 50);
    period      = wait_period(c, nc);
    big         = 2 * period + 64;
    slot_period = (big + (nc + 63) / 64 + (c.n + 7) / 8 + 6) / 2 + 8;
    wr(REG_DELAY, big, OKAY);
    at = now() + 10;
    for (int k = 0; k < 10; k++) begin
      send_window(c, k == 0 || k == 6, at);
      at += period;
    end
    drain();
    check_records();
    if (sb.rejected[5] == 0) sb.fail("no window found both slots busy");
    if (sb.rejected[14] == 0) sb.fail("no window was refused with reason 14");
    measure("busy_rejections", sb.rejected[5]);
    measure("reason14", sb.rejected[14]);

    refused = rejections();
    at = now() + 10;
    for (int k = 0; k < 8; k++) begin
      send_window(c, k == 0, at);
      at += slot_period;
    end
    drain();
    expect_count("rejections at the period of the slot rule", rejections() - refused, 0);
    expect_count("window syndromes against raw xor K", sb.carry_checks, sb.accepted);
    measure("delay", big);
    measure("period_rejected", period);
    measure("period_slots", slot_period);
  endtask

  // BANK SWITCHES IN A CHAIN
  // Bank 1 holds the first windows and bank 0 the steady ones, each with its own code, NC and
  // SH. Bank 1 is loaded with the last code once the first switch has retired, and takes the
  // last windows. Then bank 0 turns plain and decodes two frames in mid-chain, and the chain
  // goes on on bank 1 without a START.
  task test_window_switch();
    lbo_tb_case      first;
    lbo_tb_case      steady;
    lbo_tb_case      last;
    lbo_tb_case      codes  [$];
    int              commits[$];
    int              period;
    int              delay;
    int              windows;
    longint unsigned at;
    load_case(1, "hgp", first);
    if (aborted) return;
    write_window(1, commit_for(first, 75), shift_for(first, 50));
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    load_case(0, default_case(), steady);
    if (aborted) return;
    write_window(0, commit_for(steady, 50), shift_for(steady, 25));
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    codes   = '{first, steady};
    commits = '{commit_for(first, 75), commit_for(steady, 50)};
    delay = (delay_full(first) > delay_full(steady)) ? delay_full(first) : delay_full(steady);
    wr(REG_DELAY, delay, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    period  = wait_period_of(codes, commits);
    windows = 0;

    // First windows, and the switch to bank 0 with the second in flight
    at = now() + 10;
    for (int k = 0; k < 2; k++) begin
      send_window(first, k == 0, at);
      at += period;
    end
    arm_switch(at - period / 2);

    // Steady windows, the first waiting for the check of a bank 1 window
    for (int k = 0; k < 4; k++) begin
      if (at < now() + 10) at = now() + 10;
      send_window(steady, 0, at);
      at += period;
      if (k == 1) begin
        wait_unlocked(1);
        load_case(1, "surface3", last);
        if (aborted) return;
        commits.push_back(commit_for(last, 100));
        codes.push_back(last);
        write_window(1, commits[2], shift_for(last, 50));
        wr(REG_BANK_CTRL, 32'h2, OKAY);
        if (delay_full(last) > delay) begin
          delay = delay_full(last);
          wr(REG_DELAY, delay, OKAY);
        end
        period = wait_period_of(codes, commits);
      end
    end
    windows += 6;

    // Last windows on bank 1
    if (at < now() + period) at = now() + period;
    arm_switch(at - period / 2);
    for (int k = 0; k < 2; k++) begin
      send_window(last, 0, at);
      at += period;
    end
    windows += 2;

    // Plain bank 0 in mid-chain, then back to bank 1
    wait_unlocked(0);
    write_param_word(0, 16, 64'h0, OKAY, "PARAM3 plain");
    if (at < now() + period) at = now() + period;
    arm_switch(at - period / 2);
    for (int k = 0; k < 2; k++) begin
      wait_until(at);
      send(make_frame(steady, steady.syndrome_of(steady.random_error($urandom_range(1, 3)))));
      expect_reason(0, "plain frame in mid-chain");
      at += period;
    end
    wait_unlocked(1);
    if (at < now() + period) at = now() + period;
    arm_switch(at - period / 2);
    for (int k = 0; k < 3; k++) begin
      send_window(last, 0, at);
      expect_reason(0, "window after the plain frames");
      at += period;
    end
    windows += 3;
    drain();
    expect_count("rejections", rejections(), 0);
    expect_windows(windows, "through bank switches");
    expect_count("plain packets", sb.packets - sb.window_packets, 2);
    measure("window_period_cycles", period);
  endtask

  // FEATURES ON WINDOW BANKS
  // Each feature is set with WINDOW, a random NC and SH in the bank that is not selected, which
  // then decodes four windows. The chain goes on across the features.
  function int feature_period(lbo_tb_case c, int nc);
    return rel_e0(c) + 15 + lbo_pkg::E_GROUPS_MAX + (nc + 63) / 64 + (c.n + 7) / 8 + 24;
  endfunction

  task window_feature_bank(lbo_tb_case c, int bank, int feature, output int nc,
                           output bit erase);
    bit asched;
    bit osd_e;
    bit cluster;
    int layer_count;
    int order;
    erase       = feature == 0 || feature == 6;
    asched      = feature == 1 || feature == 5;
    layer_count = (feature == 2) ? 4 : (feature == 6) ? 2 : 1;
    cluster     = feature == 3 || feature == 6;
    osd_e       = feature == 4 || feature == 5;
    order       = (feature == 4) ? 4 : 2;
    nc          = $urandom_range(1, c.n);
    if (asched) write_alpha(bank, alpha_random());
    write_params2(bank, erase, erase ? $urandom_range(255) - 128 : 0, asched);
    if (layer_count > 1) write_params4(bank, c.even_bounds(layer_count));
    write_param5(bank, nc, $urandom_range(c.m));
    write_param_word(bank, 16, params3_fields(0, osd_e, order, cluster, layer_count) | 64'h8,
                     OKAY, "PARAM3");
  endtask

  task test_window_features();
    lbo_tb_case      c;
    int              nc;
    bit              erase;
    longint unsigned at;
    string           names[7] = '{
        "erasure map",
        "ASCHED",
        "four layers",
        "cluster",
        "order 4",
        "order 2 with ASCHED",
        "map, two layers and cluster"
    };
    load_case(1, default_case(), c);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    load_padded(0, c);
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    wr(REG_DELAY, large_delay(c, c.correction_beats()), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    foreach (names[feature]) begin
      int bank;
      bank = 1 - sb.active_bank;
      window_feature_bank(c, bank, feature, nc, erase);
      use_bank(bank);
      at = now() + 10;
      for (int k = 0; k < 4; k++) begin
        lbo_tb_frame f;
        string       what;
        wait_until(at);
        f = window_frame(c, feature == 0 && k == 0);
        if (erase) f = add_map(f, c, c.random_error($urandom_range(1, c.n / 4)));
        send(f);

        // An array element passed straight into a timed task became a conditional
        // temporary in the compiled coroutine, which the C++ compiler freed twice.
        what = names[feature];
        expect_reason(0, what);
        at += (k == 2) ? sb.delay + (nc + 63) / 64 + (c.n + 7) / 8 + 24 : feature_period(c, nc);
      end
      drain();
      check_records();
    end
    expect_windows(4 * 7, "features");
    if (sb.carry_nonzero == 0) sb.fail("no window took a nonzero carry");
    measure("windows_with_carry", sb.carry_nonzero);
  endtask

  // WORST CASE AT N = 4,096
  // The code of full_latency_large as a window bank with NC = N. A START job and two windows
  // behind it decode a syndrome whose sweep completes, the windows by a raw syndrome that K
  // turns into it. Complete with the cutoff one cycle after the last merge, partial on it,
  // complete at D = 9,216.
  task test_full_latency_window();
    lbo_tb_case c;
    bit [255:0] s;
    int         bank;
    int         k_nonpivot;
    int         last_merge;
    int         bound;
    int         delays[3];
    latency_code("full_latency_window", c);
    if (aborted) return;
    bank = 1 - sb.active_bank;
    load_padded(bank, c);
    write_window(bank, c.n, c.m / 2);
    use_bank(bank);
    s          = sweep_syndrome(bank, c, k_nonpivot);
    last_merge = rel_last_merge(c, k_nonpivot);
    bound      = rel_last_merge(c, lbo_pkg::N_OSD);
    delays     = '{delay_for_cutoff(c, last_merge + 1), delay_for_cutoff(c, last_merge), 9216};
    foreach (delays[k]) begin
      wr(REG_DELAY, delays[k], OKAY);
      send(window_raw_frame(c, (k == 0) ? s : raw_for(c, s), k == 0));
      drain();
    end
    expect_count("complete sweeps", sb.status_seen[1], 2);
    expect_count("partial sweeps", sb.status_seen[2], 1);
    expect_count("release error", sb.max_release_error, 0);
    expect_windows(3, "latency");
    latency_figures(c, k_nonpivot, last_merge, bound);
  endtask

  // ONE WINDOW PER 10,240 CYCLES AT N = 4,096
  // D = 9,216 and NC = N, with the code written into the other bank throughout. Every window
  // is made to decode a syndrome on which BP fails. +JOBS sets the number of windows.
  task test_rate_window();
    lbo_tb_case c;
    int         jobs;
    full_build_case("rate_window", "circ_w6", c);
    if (aborted) return;
    load_padded(1, c);
    write_window(1, c.n, c.m / 4);
    enable_bank1(9216);
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 6;
    tables_start(c, 0);
    for (int k = 0; k < jobs; k++) begin
      longint unsigned start;
      bit [255:0]      s;
      start = now();
      s = hard_syndrome(1, c);
      send(window_raw_frame(c, (k == 0) ? s : raw_for(c, s), k == 0));
      wait_until(start + 10240);
    end
    tables_stop();
    drain();
    expect_count("windows accepted at one per 10,240 cycles", sb.accepted, jobs);
    expect_count("rejections", rejections(), 0);
    expect_count("windows cut off", sb.status_seen[2] + sb.status_seen[3] + sb.status_seen[4], 0);
    expect_count("release error", sb.max_release_error, 0);
    expect_windows(jobs, "rate");
    measure("interval_cycles", 10240);
    measure("windows", jobs);
  endtask
