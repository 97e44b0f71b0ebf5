  // WINDOW EDGES: VOIDED CHECKS AND THE COLLISION RULE
  // Included in the test class after the other window tests, whose helpers it uses.

  task run_window_edges(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "window_void_header": test_window_void_header();
      "window_void_behind": test_window_void_behind();
      "window_collision":   test_window_collision();
      "window_start_clear": test_window_start_clear();
      default:              handled = 0;
    endcase
  endtask

  // Check end of a job with header h behind a check that ends in prev_end, which is also
  // the end its K is taken after
  function longint unsigned window_check_end(lbo_tb_mem_setup m, longint unsigned h, int pb,
                                             longint unsigned prev_end = 0);
    longint unsigned start;
    start = h + longint'(pb) + 1;
    if (prev_end + 2 > start) start = prev_end + 2;
    return start + longint'(m.check_len);
  endfunction

  // A window frame admitted in the cycle after_end + 8, which must lie before before_end
  task send_between(lbo_tb_case c, bit start, longint unsigned after_end,
                    longint unsigned before_end, string what);
    lbo_tb_frame     f;
    longint unsigned admit;
    f = window_frame(c, start);
    wait_until(after_end + 8 - longint'(f.beats) - 3);
    send(f);
    admit = f.t_last + 2;
    if (admit <= after_end || admit > before_end)
      sb.fail($sformatf("%s: admitted at %0d, outside %0d to %0d", what, admit, after_end + 1,
                        before_end));
  endtask

  // Bank 1 as a window bank with NC = N/2 and a UE in its column adjacency, which voids every
  // check of the bank
  task bring_up_void(output lbo_tb_mem_setup m, output int pb);
    int nc;
    mem_setup(m);
    if (aborted) return;
    nc = commit_for(m.c, 50);
    pb = (nc + 63) / 64;
    write_window(1, nc, shift_for(m.c, 25));
    inject_aside(m.c, RAM_ADJ, m.column / 8, m.column % 8, 11, 12);
  endtask

  // TESTS
  // The successor of a START whose check is void takes K in E + 1. Its header is placed from
  // E + 1 to E + 8, and carries the memory flag from E + 3 on.
  task test_window_void_header();
    lbo_tb_mem_setup m;
    lbo_tb_frame     f;
    int              pb;
    longint unsigned start_end;
    bring_up_void(m, pb);
    if (aborted) return;
    for (int j = -2; j <= 5; j++) begin
      send_window(m.c, 1);
      expect_reason(0, "START");
      start_end = window_check_end(m, sb.last_job.release_time, pb);

      f = window_frame(m.c, 0);
      f.capture_fixed = 1;
      f.capture = start_end + 3 + longint'(j) - longint'(sb.delay);
      wait_until(f.capture);
      send(f);
      expect_reason(0, $sformatf("successor with its header at E + %0d", 3 + j));
      if (f.t_last + 2 > start_end)
        sb.fail($sformatf("successor admitted at %0d, after the check end %0d", f.t_last + 2,
                          start_end));
      drain();
      check_records();
    end
    expect_count("voided window checks", sb.carry_voids, 16);
    expect_count("window headers with the memory flag", sb.window_mem_flags, 6);
  endtask

  // A voided check breaks the chain unless a START was admitted after its job. A window frame
  // admitted between two check ends sees the chain as the first one left it.
  task test_window_void_behind();
    lbo_tb_mem_setup m;
    int              pb;
    longint unsigned first_end;
    longint unsigned second_end;
    longint unsigned third_end;
    bring_up_void(m, pb);
    if (aborted) return;
    for (int k = 0; k < 2; k++) begin
      // START, a window behind it, and a window frame after the START's voided check
      send_window(m.c, 1);
      expect_reason(0, "START");
      first_end = window_check_end(m, sb.last_job.release_time, pb);
      send_window(m.c, 0, now() + 4);
      expect_reason(0, "window behind the START");
      second_end = window_check_end(m, sb.last_job.release_time, pb, first_end);
      send_between(m.c, 0, first_end, second_end, "window after the voided START check");
      expect_reason(14, "window after the voided check of a START with a window behind it");
      drain();
      check_records();

      // START, a window behind it, a START after the first voided check and a window frame
      // after the second, which the START behind it keeps from breaking the chain
      send_window(m.c, 1);
      expect_reason(0, "START");
      first_end = window_check_end(m, sb.last_job.release_time, pb);
      send_window(m.c, 0, now() + 4);
      expect_reason(0, "window behind the START");
      second_end = window_check_end(m, sb.last_job.release_time, pb, first_end);
      send_between(m.c, 1, first_end, second_end, "START after the voided START check");
      expect_reason(0, "START after the voided check of the first START");
      third_end = window_check_end(m, sb.last_job.release_time, pb, second_end);
      send_between(m.c, 0, second_end, third_end, "window after the second voided check");
      expect_reason(0, "window after a voided check with a START behind it");
      drain();
      check_records();
    end
    measure("reason14", sb.rejected[14]);
  endtask

  // A frame whose release R falls PB cycles after the previous window job's collides, and one
  // at PB + 1 is admitted, with PB = ceil(NC'/64) data beats of that job.
  task test_window_collision();
    lbo_tb_case  c;
    lbo_tb_frame f;
    int          commit [$];
    int          pb;
    bring_up_window(default_case(), c, 100, 25);
    if (aborted) return;
    commit = '{1, 63, 64, 65, c.n / 2, c.n, lbo_pkg::N_MAX};
    foreach (commit[k]) begin
      repark_window(commit[k], shift_for(c, 25));
      pb = (c.n + 63) / 64;  // the collision counts the gathered words, not NC'
      for (int gap = pb; gap <= pb + 1; gap++) begin
        send_window(c, 1);
        expect_reason(0, "START");
        f = window_frame(c, 1);
        f.capture_fixed = 1;
        f.capture = sb.last_job.capture + longint'(gap);
        send(f);
        expect_reason((gap == pb) ? 7 : 0, $sformatf("NC %0d, release %0d after the START's",
                                                      commit[k], gap));
        drain();
      end
      check_records();
    end
    measure("reason7", sb.rejected[7]);
  endtask

  // START ON A NONZERO CARRY
  // A START drops K, so a START that took K with no row at or above SH' would look the same
  // if K were never cleared, because the START's own update shifts those rows out.
  function bit carry_past_shift(lbo_tb_case c, bit [255:0] k, int sh);
    for (int i = sh; i < c.m; i++) if (k[i]) return 1;
    return 0;
  endfunction

  // A window frame admitted in the given cycle
  task send_admitted(lbo_tb_case c, bit start, longint unsigned admit, string what);
    lbo_tb_frame f;
    f = window_frame(c, start);
    wait_until(admit - longint'(f.beats) - 3);
    send(f);
    if (f.t_last + 2 != admit)
      sb.fail($sformatf("%s: admitted at %0d, aimed at %0d", what, f.t_last + 2, admit));
  endtask

  // Each round runs windows until K has a row at or above SH', then sends a START, after the
  // chain has drained or admitted in the check of a window in flight: two cycles into it, in
  // its check end E and in E + 1. Two windows follow the START. A round whose START took a K
  // with no such row is sent again, up to four times.
  task test_window_start_clear();
    lbo_tb_case      c;
    int              nc;
    int              sh;
    int              pb;
    int              check_len;
    int              windows;
    int              starts;
    int              on_carry;
    bit              hit;
    bit [255:0]      taken;
    longint unsigned pred_release;
    longint unsigned pred_end;
    longint unsigned admit;
    string           names[4] = '{
        "START after the chain drained",
        "START two cycles into the predecessor's check",
        "START in the predecessor's check end",
        "START one cycle after the predecessor's check end"
    };
    bring_up_window(default_case(), c, 50, 25);
    if (aborted) return;
    nc        = commit_for(c, 50);
    sh        = shift_for(c, 25);
    pb        = (nc + 63) / 64;
    check_len = (c.n + 7) / 8 + 6;
    send_window(c, 1);
    expect_reason(0, "first START");
    drain();
    windows  = 1;
    starts   = 1;
    on_carry = 0;
    foreach (names[round]) begin
      hit = 0;
      for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
        string what;
        what = names[round];

        // Windows until K has a row that survives the shift
        for (int k = 0; k < 6 && !carry_past_shift(c, sb.carry, sh); k++) begin
          send_window(c, 0);
          expect_reason(0, {what, ", window before it"});
          drain();
          windows++;
        end

        // START, behind a drained chain or in the check of the window before it
        if (round == 0) begin
          send_window(c, 1);
        end else begin
          send_window(c, 0);
          expect_reason(0, {what, ", predecessor"});
          windows++;
          pred_release = sb.last_job.release_time;
          pred_end     = pred_release + longint'(pb) + 1 + longint'(check_len);
          admit        = (round == 1) ? pred_release + longint'(pb) + 3 :
                         (round == 2) ? pred_end : pred_end + 1;
          send_admitted(c, 1, admit, what);
        end
        expect_reason(0, what);
        windows++;
        starts++;

        // K as the START takes it, from the packets before its own
        wait_until(sb.last_job.release_time - 1);
        taken = sb.carry;
        for (int i = c.m; i < 256; i++) taken[i] = 0;
        if (taken != '0) on_carry++;
        hit = carry_past_shift(c, taken, sh);
        drain();

        for (int k = 0; k < 2; k++) begin
          send_window(c, 0);
          expect_reason(0, {what, ", window after it"});
          drain();
          windows++;
        end
        check_records();
      end
      if (!hit) sb.fail({names[round], ": no START took a K with a row at or above SH'"});
    end
    expect_windows(windows, "START on a nonzero carry");
    expect_count("START packets", sb.start_packets, starts);
    expect_count("rejections", rejections(), 0);
    measure("starts_on_carry", on_carry);
    measure("window_jobs", windows);
  endtask
