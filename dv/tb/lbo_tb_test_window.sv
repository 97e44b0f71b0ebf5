  // WINDOW BANKS
  // Included in the test class. Every window packet is checked by the scoreboard against raw
  // xor K, with K kept from the packets seen.

  task run_window(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "window_stream":         test_window_stream();
      "window_start_mid":      test_window_start_mid();
      "window_chain_break":    test_window_chain_break();
      "window_param5_reset":   test_window_param5_reset();
      "window_limits":         test_window_limits();
      "window_soft_refused":   test_window_soft_refused();
      "window_reset":          test_window_reset();
      "window_flush_survivor": test_window_flush_survivor();
      "window_flush_admit":    test_window_flush_admit();
      "window_succ_cutoff":    test_window_succ_cutoff();
      "window_check_ue":       test_window_check_ue();
      default:                 run_window2(test_name, handled);
    endcase
  endtask

  // PARAMETER WORDS
  function bit [63:0] param5_of(int nc, int sh);
    return (64'(sh) << 16) | 64'(nc);
  endfunction

  task write_param5(int bank, int nc, int sh, int expect_resp = OKAY);
    write_param_word(bank, 32, param5_of(nc, sh), expect_resp, "PARAM5");
  endtask

  task write_window(int bank, int nc, int sh);
    write_param5(bank, nc, sh);
    write_param_word(bank, 16, 64'h8, OKAY, "PARAM3");
  endtask

  // Bank 1 as a window bank with the case, valid, active and enabled, D for a complete decode
  task bring_up_window(string case_name, output lbo_tb_case c, input int nc_percent,
                       input int sh_percent);
    load_case(1, case_name, c);
    if (aborted) return;
    write_window(1, commit_for(c, nc_percent), shift_for(c, sh_percent));
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_DELAY, delay_full(c), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  function int commit_for(lbo_tb_case c, int percent);
    int nc;
    nc = c.n * percent / 100;
    return (nc < 1) ? 1 : nc;
  endfunction

  function int shift_for(lbo_tb_case c, int percent);
    return c.m * percent / 100;
  endfunction

  // New PARAM5 of the active bank 1, selected away while it is written
  task repark_window(int nc, int sh);
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h10, OKAY);
    write_param5(1, nc, sh);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // FRAMES AND PERIODS
  function lbo_tb_frame window_frame(lbo_tb_case c, bit start);
    lbo_tb_frame f;
    f = make_frame(c, c.syndrome_of(c.random_error($urandom_range(1, 3))));
    f.start = start;
    return f;
  endfunction

  // Period at which a window waits for its predecessor's check and still completes
  function int wait_period(lbo_tb_case c, int nc);
    return rel_complete(c) + (nc + 63) / 64 + (c.n + 7) / 8 + 24;
  endfunction

  // Period at which a window finds its predecessor's check done at admission
  function int free_period(lbo_tb_case c, int nc);
    return sb.delay + (nc + 63) / 64 + (c.n + 7) / 8 + 24;
  endfunction

  task send_window(lbo_tb_case c, bit start, longint unsigned at = 0);
    if (at > 0) wait_until(at);
    send(window_frame(c, start));
  endtask

  task settle();
    cycles(4);
  endtask

  task expect_reason(int reason, string what);
    settle();
    if (sb.last_reason != reason)
      sb.fail($sformatf("%s: job %0d reason %0d, the specification gives %0d", what,
                        sb.last_job.job_id, sb.last_reason, reason));
  endtask

  // A window frame without START is refused with reason 14 while the chain is broken, twice,
  // and a START mends it.
  task expect_mend(lbo_tb_case c, string what);
    drain();
    for (int k = 0; k < 2; k++) begin
      send_window(c, 0);
      expect_reason(14, {what, ", no START"});
    end
    send_window(c, 1);
    expect_reason(0, {what, ", START"});
    drain();
    send_window(c, 0);
    expect_reason(0, {what, ", the chain mended"});
    drain();

    // The record FIFO holds 16, so the records of each break are read as they come
    check_records();
  endtask

  function int stream_length();
    return (lbo_pkg::N_MAX > 512) ? 4 : 10;
  endfunction

  task expect_windows(int count, string what);
    expect_count({what, ": window syndromes against raw xor K"}, sb.carry_checks, count);
  endtask

  // TESTS
  task test_window_stream();
    lbo_tb_case      c;
    int              nc;
    int              period;
    longint unsigned at;
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;
    nc     = commit_for(c, 50);
    period = wait_period(c, nc);
    at     = now() + 10;
    for (int k = 0; k < stream_length(); k++) begin
      send_window(c, k == 0, at);
      at += (k % 4 == 3) ? free_period(c, nc) : period;
    end
    drain();
    expect_windows(stream_length(), "stream");
    if (sb.carry_nonzero == 0) sb.fail("no window took a nonzero carry");
    measure("window_period_cycles", period);
    measure("windows_with_carry", sb.carry_nonzero);
  endtask

  // START in mid-chain, once with its predecessor still pending and once after it
  task test_window_start_mid();
    lbo_tb_case      c;
    int              nc;
    longint unsigned at;
    bring_up_window(default_case(), c, 75, 50);
    if (aborted) return;
    nc = commit_for(c, 75);
    at = now() + 10;
    for (int k = 0; k < 9; k++) begin
      send_window(c, k == 0 || k == 3 || k == 6, at);
      at += (k == 5) ? free_period(c, nc) : wait_period(c, nc);
    end
    drain();
    expect_windows(9, "START in mid-chain");
    expect_count("START packets", sb.start_packets, 3);
  endtask

  task test_window_chain_break();
    lbo_tb_case  c;
    lbo_tb_frame f;
    int          full;
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;
    full = delay_full(c);
    send_window(c, 1);
    expect_reason(0, "first START");
    drain();

    // Disabled
    wr(REG_CTRL, 32'h0, OKAY);
    send_window(c, 0);
    expect_reason(1, "disabled");
    wr(REG_CTRL, 32'h1, OKAY);
    expect_mend(c, "after a disabled frame");

    // Bank invalid
    wr(REG_BANK_CTRL, 32'h8, OKAY);
    send_window(c, 1);
    expect_reason(2, "bank invalid");
    wr(REG_BANK_CTRL, 32'h2, OKAY);
    expect_mend(c, "after an invalid bank");

    // Framing, by the kind and by START on a frame that is too short
    f = window_frame(c, 0);
    f.kind_forced = 1;
    f.kind_soft   = 1;
    send(f);
    expect_reason(3, "framing by the kind");
    expect_mend(c, "after a framing error");
    f = window_frame(c, 1);
    f.fault = lbo_tb_frame::TLAST_ON_HEADER;
    send(f);
    expect_reason(3, "framing by TLAST");
    expect_mend(c, "after a START frame cut short");

    // Future
    f = window_frame(c, 0);
    f.capture_fixed = 1;
    f.capture = now() + 1000;
    send(f);
    expect_reason(4, "future");
    expect_mend(c, "after a frame from the future");

    // Busy: two jobs hold the slots, the third is refused
    send_window(c, 1);
    expect_reason(0, "busy, first");
    send_window(c, 0, now() + 4);
    expect_reason(0, "busy, second");
    send_window(c, 0);
    expect_reason(5, "busy");
    expect_mend(c, "after a busy frame");

    // Late
    wr(REG_DELAY, 10, OKAY);
    send_window(c, 0);
    expect_reason(6, "late");
    wr(REG_DELAY, full, OKAY);
    expect_mend(c, "after a late frame");

    // Collision
    send_window(c, 1);
    expect_reason(0, "collision, first");
    f = window_frame(c, 0);
    f.capture_fixed = 1;
    f.capture = sb.last_job.capture;
    send(f);
    expect_reason(7, "collision");
    expect_mend(c, "after a collision");

    // Software flush with no job in a slot
    wr(REG_CTRL, 32'h3, OKAY);
    expect_mend(c, "after an empty flush");

    // Software flush of a window job in BP
    send_window(c, 0);
    expect_reason(0, "job to flush");
    cycles(6);
    wr(REG_CTRL, 32'h3, OKAY);
    expect_mend(c, "after a flush of a window job");

    // Voided check, of a window job in mid-chain and of a START job. The word is written clean
    // again before the chain is mended, because every later check would read it too.
    for (int k = 0; k < 2; k++) begin
      int column;
      column = $urandom_range(c.n - 1);
      inject_aside(c, RAM_ADJ, column / 8, column % 8, 11, 12);
      send_window(c, k == 1);
      expect_reason(0, "window job whose check is void");
      drain();
      rewrite_aside(c, RAM_ADJ, column / 8, column % 8);
      expect_mend(c, (k == 0) ? "after a voided check in mid-chain" :
                  "after the voided check of a START job");
    end
    expect_count("voided window checks", sb.carry_voids, 2);
    measure("reason14", sb.rejected[14]);
  endtask

  // PARAM5 at its reset value: NC = N_MAX, SH = 0, every column sent and K unshifted
  task test_window_param5_reset();
    lbo_tb_case      c;
    longint unsigned at;
    for (int round = 0; round < 2; round++) begin
      if (round == 0) begin
        load_case(1, default_case(), c);
        if (aborted) return;
      end else begin
        reset();
      end
      write_param_word(1, 16, 64'h8, OKAY, "PARAM3");
      wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
      wr(REG_DELAY, delay_full(c), OKAY);
      wr(REG_CTRL, 32'h1, OKAY);
      at = now() + 10;
      for (int k = 0; k < 5; k++) begin
        send_window(c, k == 0, at);
        at += wait_period(c, c.n);
      end
      drain();
      expect_count("PARAM5 at reset, commit columns", sb.commit_of(1), c.n);
    end
    expect_windows(10, "PARAM5 at reset, both rounds");
  endtask

  task test_window_limits();
    lbo_tb_case      c;
    int              nc    [$];
    int              sh    [$];
    longint unsigned at;
    bring_up_window(default_case(), c, 100, 0);
    if (aborted) return;
    nc = '{1, c.n, c.n, c.n / 2, c.n / 3};
    sh = '{0, 0, c.m, c.m / 2, 1};
    if (c.n < lbo_pkg::N_MAX) nc.push_back(lbo_pkg::N_MAX);
    else $display("NOTE window_limits: N = N_MAX, so NC above N cannot be written");
    if (c.m < lbo_pkg::M_MAX) sh.push_back(lbo_pkg::M_MAX);
    else sh.push_back(c.m);
    while (nc.size() < sh.size()) nc.push_back(c.n - 1);
    foreach (sh[k]) begin
      repark_window(nc[k], sh[k]);
      at = now() + 10;
      for (int w = 0; w < 4; w++) begin
        send_window(c, w == 0, at);
        at += wait_period(c, nc[k]);
      end
      drain();
    end
    expect_windows(4 * sh.size(), "limits");
  endtask

  task test_window_soft_refused();
    lbo_tb_case  c;
    lbo_tb_frame f;
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;

    // Refused words while bank 1 is parked: the bank keeps PARAM3 and PARAM5
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h10, OKAY);
    write_param_word(1, 16, 64'h9, SLVERR, "PARAM3 SOFT and WINDOW");
    write_param5(1, 0, 0, SLVERR);
    write_param5(1, lbo_pkg::N_MAX + 1, 0, SLVERR);
    write_param5(1, 1, lbo_pkg::M_MAX + 1, SLVERR);
    write_param5(1, 13'h1fff, 9'h1ff, SLVERR);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    expect_count("commit columns kept", sb.commit_of(1), commit_for(c, 50));
    send_window(c, 1);
    expect_reason(0, "START after the refused words");
    drain();
    send_window(c, 0);
    expect_reason(0, "window after the refused words");
    drain();

    // A soft frame does not match the window bank, and START does not match a plain bank
    f = window_frame(c, 0);
    f.kind_forced = 1;
    f.kind_soft   = 1;
    send(f);
    expect_reason(3, "soft kind on a window bank");
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h10, OKAY);
    write_param_word(1, 16, 64'h0, OKAY, "PARAM3 plain");
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    send_window(c, 1);
    expect_reason(3, "START on a plain bank");
    send_window(c, 0);
    expect_reason(0, "plain frame");
    drain();
    expect_count("PARAM3 refusals", sb.window_refused, 1);
    expect_count("PARAM5 refusals", sb.params5_refused, 4);
  endtask

  // Reset in mid-chain, a frame in the first cycle after it, and the chain broken until START
  task test_window_reset();
    lbo_tb_case      c;
    lbo_tb_frame     f;
    longint unsigned at;
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;
    for (int round = 0; round < 3; round++) begin
      at = now() + 10;
      for (int k = 0; k < 3; k++) begin
        send_window(c, k == 0, at);
        at += wait_period(c, commit_for(c, 50));
      end
      cycles(20 + 30 * round);
      f = window_frame(c, 0);
      f.at_once = 1;
      sys.rst_n <= 1'b0;
      cycles(4);
      sys.rst_n <= 1'b1;
      src.send(f);
      cycles(1);
      wait (f.sent);
      expect_reason(1, "frame in the first cycle after reset");
      write_window(1, commit_for(c, 50), shift_for(c, 25));
      wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
      wr(REG_DELAY, delay_full(c), OKAY);
      wr(REG_CTRL, 32'h1, OKAY);
      send_window(c, 0);
      expect_reason(14, "window without START after reset");
      drain();
    end
  endtask

  // A flush that leaves a released predecessor in its check, and a START admitted at once,
  // which waits for that check.
  task test_window_flush_survivor();
    lbo_tb_case      c;
    logic     [ 1:0] resp;
    longint unsigned r;
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;
    for (int k = 0; k < 3; k++) begin
      send_window(c, 1);
      r = sb.last_job.release_time;
      send_window(c, 0, now() + 4);
      wait_until(r + longint'(k));
      ctl.write(REG_CTRL, 32'h3, resp, 1);
      send_window(c, 1);
      expect_reason(0, "START right after the flush");
      drain();
      send_window(c, 0);
      expect_reason(0, "window after the START");
      drain();
    end
    expect_count("flushed successors", sb.flushed, 3);
  endtask

  // A software flush in the admission cycle of a window frame
  task test_window_flush_admit();
    lbo_tb_case      c;
    lbo_tb_frame     f;
    logic     [ 1:0] resp;
    longint unsigned admit;
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;
    for (int k = 0; k < 4; k++) begin
      send_window(c, 1);
      expect_reason(0, "START");
      cycles((k < 2) ? sb.delay + 2 : 20);
      f = window_frame(c, k % 2 == 1);
      send(f);
      admit = f.t_last + 2;
      wait_until(admit - 2);
      ctl.write(REG_CTRL, 32'h3, resp, 1);
      if (sb.last_flush_cycle_time != admit)
        sb.fail($sformatf("flush cycle at %0d, aimed at the admission cycle %0d",
                          sb.last_flush_cycle_time, admit));
      expect_reason(f.start ? 0 : 14, f.start ? "START in the flush cycle" :
                    "window in the flush cycle");
      drain();
    end
  endtask

  // Successors admitted so close behind a predecessor that their cutoff comes before T_K + 1
  task test_window_succ_cutoff();
    lbo_tb_case c;
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;
    for (int k = 0; k < 3; k++) begin
      send_window(c, 1);
      send_window(c, 0, now() + 2 + k);
      drain();
      send_window(c, 0);
      drain();
    end
    if (sb.window_cut_before_bp == 0) sb.fail("no window was cut off before its BP");
    measure("cut_before_bp", sb.window_cut_before_bp);
  endtask

  // A UE in the column adjacency voids every check of the bank, so K becomes 0 at each check
  // end. A successor admitted before it has the memory bit when its header is committed after
  // E + 1, and a window frame admitted after it is refused with reason 14.
  task test_window_check_ue();
    lbo_tb_mem_setup m;
    mem_setup(m);
    if (aborted) return;
    write_window(1, commit_for(m.c, 50), shift_for(m.c, 25));
    inject_aside(m.c, RAM_ADJ, m.column / 8, m.column % 8, 11, 12);
    for (int k = 0; k < 2; k++) begin
      send_window(m.c, 1);
      expect_reason(0, "START");
      send_window(m.c, 0, now() + ((k == 0) ? 4 : m.full / 2));
      expect_reason(0, "successor before the void");
      drain();
      send_window(m.c, 0);
      expect_reason(14, "window after the void");
      drain();
    end
    expect_count("voided window checks", sb.carry_voids, 4);
    measure("window_mem_flags", sb.window_mem_flags);
  endtask
