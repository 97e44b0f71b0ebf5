  // SPARED PACKETS
  // Included in the test class. A flush or a step after the header of a 32-beat packet spares
  // that packet, and a frame decided after it must not have its header leave inside it.

  task run_spared(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "spared_flush":         test_spared_flush();
      "spared_flush_beat":    test_spared_flush_beat();
      "spared_step_header":   test_spared_step_header();
      "spared_step_beat":     test_spared_step_beat();
      "spared_window_gather": test_spared_window_gather();
      "spared_same_cycle":    test_spared_same_cycle();
      default:                handled = 0;
    endcase
  endtask

  // BANK AND JOBS
  // The build's smallest code padded to N = 2,048 and M = 64, so that a frame is a header and
  // one syndrome beat and a packet has 32 data beats. A window bank commits 64 columns and
  // sends one data beat, while its gather still takes 32 words.
  task spared_bank(string test_name, bit window, output lbo_tb_case c);
    c = null;
    if (not_full_build(test_name)) return;
    padded_case("surface3", 2048, 64, c);
    if (aborted) return;
    load_padded(1, c);
    if (window) write_window(1, 64, 0);
    use_bank(1);
  endtask

  function lbo_tb_frame spared_frame(lbo_tb_case c, bit start);
    lbo_tb_frame f;
    f       = make_frame(c, c.syndrome_of(c.random_error(3)));
    f.lag   = 0;  // T_c is the time base of the header beat
    f.start = start;
    return f;
  endfunction

  // Job A with D = 41, so R = T_L + 40. Lead is the number of cycles from a send to the
  // decision beat.
  task spared_job(lbo_tb_case c, bit start, output lbo_tb_frame a, output longint unsigned r,
                  output int lead);
    longint unsigned sent_at;
    wr(REG_DELAY, 41, OKAY);
    a       = spared_frame(c, start);
    sent_at = now();
    send(a);
    lead = int'(a.t_last - sent_at);
    r    = a.capture + 41;
  endtask

  // Counts cycles from 20 before the header cycle h, so that a step on the way changes
  // nothing. The frame is sent so that its decision beat falls in cycle h + beat.
  task decide_in_beat(longint unsigned r, int lead, int beat, lbo_tb_frame f);
    if (now() >= r - 20) sb.fail("the frame after job A comes too late to aim");
    wait_until(r - 20);
    cycles(20 + beat - lead);
    send(f);
  endtask

  // The CTRL write with FLUSH is offered two cycles ahead and taken at once
  task flush_in_beat(longint unsigned r, int beat);
    logic [1:0] resp;
    wait_until(r - 20);
    cycles(20 + beat - 2);
    ctl.write(REG_CTRL, 32'h3, resp, 1);
  endtask

  // Frame B, decided in h + beat with R = T_L + 16, is rejected as a collision when its
  // header would leave before h + 33, and is otherwise sent after A's last beat.
  task spared_outcome(lbo_tb_frame a, lbo_tb_frame b, int beat, string label);
    logic [83:0] none[$];
    drain();
    expect_headers(a, 1, label);
    if (beat + 16 < 33) begin
      expect_records('{record_of(7, b, b.t_last)}, label);
      expect_headers(b, 0, label);
    end else begin
      expect_records(none, label);
      expect_headers(b, 1, label);
    end
  endtask

  // TESTS
  // Flush in h + 1 with B decided there, as the flush spares A. Job X, admitted behind A,
  // is flushed, and its reference goes with it: frame C, released at h + 40, is admitted.
  task test_spared_flush();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     x;
    lbo_tb_frame     b;
    lbo_tb_frame     c_frame;
    longint unsigned r;
    int              lead;
    spared_bank("spared_flush", 0, c);
    if (aborted) return;
    for (int k = 0; k < 2; k++) begin
      spared_job(c, 0, a, r, lead);
      wr(REG_DELAY, 300, OKAY);
      x = spared_frame(c, 0);
      send(x);
      wr(REG_DELAY, 17, OKAY);
      b = spared_frame(c, 0);
      fork
        decide_in_beat(r, lead, 1, b);
        flush_in_beat(r, 1);
      join
      expect_time("flush cycle", sb.last_flush_cycle_time, r + 1);
      expect_time("decision beat of B", b.t_last, r + 1);

      wr(REG_DELAY, 21, OKAY);
      c_frame = spared_frame(c, 0);
      wait_until(r + 20 - longint'(lead));
      send(c_frame);
      expect_time("release of C", c_frame.capture + 21, r + 40);
      drain();
      expect_records('{record_of(9, x, r), record_of(7, b, b.t_last)}, "flush in h + 1");
      expect_headers(a, 1, "flush in h + 1");
      expect_headers(x, 0, "flush in h + 1");
      expect_headers(b, 0, "flush in h + 1");
      expect_headers(c_frame, 1, "flush in h + 1");
    end
    expect_count("collision rejections", sb.rejected[7], 2);
  endtask

  // Flush in a later beat of A's packet, with B decided in the flush cycle. B released in
  // h + 33, the cycle after A's last beat, is apart.
  task test_spared_flush_beat();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    longint unsigned r;
    int              lead;
    int              beats [4] = '{8, 16, 17, 32};
    string           label;
    spared_bank("spared_flush_beat", 0, c);
    if (aborted) return;
    foreach (beats[k]) begin
      label = $sformatf("flush in h + %0d", beats[k]);
      spared_job(c, 0, a, r, lead);
      wr(REG_DELAY, 17, OKAY);
      b = spared_frame(c, 0);
      fork
        decide_in_beat(r, lead, beats[k], b);
        flush_in_beat(r, beats[k]);
      join
      expect_time("flush cycle", sb.last_flush_cycle_time, r + longint'(beats[k]));
      expect_time("decision beat of B", b.t_last, r + longint'(beats[k]));
      spared_outcome(a, b, beats[k], label);
    end
  endtask

  // Step in A's header cycle, forward and back, with B's header in the flush cycle after it
  task test_spared_step_header();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    longint unsigned r;
    int              lead;
    longint signed   jump[2] = '{5000, -2000};
    spared_bank("spared_step_header", 0, c);
    if (aborted) return;
    foreach (jump[k]) begin
      spared_job(c, 0, a, r, lead);
      wr(REG_DELAY, 17, OKAY);
      b = spared_frame(c, 0);
      arm_step(r - 1, r + jump[k]);
      decide_in_beat(r, lead, 2, b);
      expect_time("decision beat of B", b.t_last, r + jump[k] + 2);
      spared_outcome(a, b, 2, "step in h");
    end
    expect_count("time steps", sb.time_steps, 2);
  endtask

  // Step in data beat 1, 14 and 15 of A's packet, with B's header in the flush cycle. After
  // the step in beat 15, B is released in h + 33 and is apart.
  task test_spared_step_beat();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    longint unsigned r;
    int              lead;
    int              beats [3] = '{1, 14, 15};
    longint signed   jump  [3] = '{5000, -2000, 5000};
    spared_bank("spared_step_beat", 0, c);
    if (aborted) return;
    foreach (beats[k]) begin
      spared_job(c, 0, a, r, lead);
      wr(REG_DELAY, 17, OKAY);
      b = spared_frame(c, 0);
      arm_step(r + longint'(beats[k]) - 1, r + longint'(beats[k]) + jump[k]);
      decide_in_beat(r, lead, beats[k] + 2, b);
      expect_time("decision beat of B", b.t_last, r + longint'(beats[k]) + jump[k] + 2);
      spared_outcome(a, b, beats[k] + 2, $sformatf("step in data beat %0d", beats[k]));
    end
    expect_count("time steps", sb.time_steps, 3);
  endtask

  // A window job sends one data beat, and its gather of 32 words runs to h + 32. A flush in
  // h + 5, after the packet, still keeps B (R = T_L + 16) out, and B decided in h + 17 is
  // apart. Both frames have START, because the flush breaks the chain.
  task test_spared_window_gather();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    longint unsigned r;
    int              lead;
    int              beats [2] = '{5, 17};
    spared_bank("spared_window_gather", 1, c);
    if (aborted) return;
    foreach (beats[k]) begin
      spared_job(c, 1, a, r, lead);
      wr(REG_DELAY, 17, OKAY);
      b = spared_frame(c, 1);
      fork
        decide_in_beat(r, lead, beats[k], b);
        flush_in_beat(r, beats[k]);
      join
      expect_time("flush cycle", sb.last_flush_cycle_time, r + longint'(beats[k]));
      expect_time("decision beat of B", b.t_last, r + longint'(beats[k]));
      spared_outcome(a, b, beats[k], $sformatf("window, flush in h + %0d", beats[k]));
    end
    expect_count("window packets", sb.window_packets, 3);
  endtask

  // B decided in the cycle before the flush cycle, so that it is compared in the flush cycle
  // itself, after the flush: a software flush in h + 1 with B decided in h, and steps in h
  // and in data beat 3 with B decided in the step cycle. B's header beat comes before the
  // step, so its D is 5,017 for R = T_L + 16 on the new time base.
  task test_spared_same_cycle();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    longint unsigned r;
    int              lead;
    int              beats [3] = '{0, 0, 3};
    string           label;
    spared_bank("spared_same_cycle", 0, c);
    if (aborted) return;
    foreach (beats[k]) begin
      spared_job(c, 0, a, r, lead);
      wr(REG_DELAY, (k == 0) ? 17 : 5017, OKAY);
      b = spared_frame(c, 0);
      if (k == 0) begin
        label = "flush in h + 1, B decided in h";
        fork
          decide_in_beat(r, lead, 0, b);
          flush_in_beat(r, 1);
        join
        expect_time("flush cycle", sb.last_flush_cycle_time, r + 1);
        expect_time("decision beat of B", b.t_last, r);
      end else begin
        label = $sformatf("step in h + %0d, B decided in the step cycle", beats[k]);
        arm_step(r + longint'(beats[k]) - 1, r + longint'(beats[k]) + 5000);
        decide_in_beat(r, lead, beats[k], b);
        expect_time("decision beat of B", b.t_last, r + longint'(beats[k]) + 5000);
      end
      spared_outcome(a, b, beats[k], label);
    end
    expect_count("collision rejections", sb.rejected[7], 3);
  endtask
