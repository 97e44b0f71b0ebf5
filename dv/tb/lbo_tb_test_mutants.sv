  // CAPTURE TIMES ACROSS A CARRY
  // The time base is stepped to just below a multiple of 2^16 (the width of the DELAY field)
  // or of 2^32, and each frame is captured before that boundary and sent after it. Frames
  // of small age must be admitted, and frames older than D or than 2^16 cycles rejected as
  // late, as the model decides.
  task send_across(lbo_tb_case c, longint unsigned boundary, longint unsigned age);
    lbo_tb_frame f;
    step_time(now() + 5, boundary - 60);
    wait_until(boundary + 2);
    f = make_frame(c, hard_syndrome(1, c));
    f.capture_fixed = 1;
    f.capture = boundary - age;
    send(f);
    drain();
  endtask

  task test_capture_carry();
    lbo_tb_case      c;
    int              full;
    int              accepted;
    longint unsigned edges    [3];
    bring_up_full(c, full);
    if (aborted) return;
    edges = '{((now() >> 16) + 1) << 16, ((now() >> 16) + 3) << 16, 64'd1 << 32};

    foreach (edges[k]) begin
      accepted = sb.accepted;
      for (int age = 10; age <= 40; age += 15) send_across(c, edges[k], age);
      expect_count($sformatf("frames admitted across carry %0d", k), sb.accepted - accepted, 3);

      // Late frames, older than D and older than 2^16 cycles
      send_across(c, edges[k], full);
      send_across(c, edges[k], (64'd1 << 16) + 30);
      check_records();
    end
    measure("accepted", sb.accepted);
  endtask
