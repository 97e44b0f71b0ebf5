  // FRAMES PAST THE LONGEST FRAME
  // A frame that is disabled or bound to a bank that is not valid has no expected last beat,
  // so it runs to its TLAST however long it is. Each one must be rejected at its TLAST and
  // leave the next frame framed from its own header.
  task send_long(lbo_tb_case c, bit [255:0] syndrome, int body_beats, int beat_gap_max);
    lbo_tb_frame f;
    f = make_frame(c, syndrome);
    f.beats = body_beats;
    f.beat_gap_max = beat_gap_max;
    send(f);
  endtask

  task test_long_frames();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [4095:0] map;
    bit          [255:0] hard;
    int                  longest;
    int                  full;
    longest = lbo_pkg::SYN_BEATS_MAX + lbo_pkg::ERASE_BEATS_MAX;
    load_case(1, default_case(), c);
    if (aborted) return;
    write_params2(1, 1, 0, 0);
    full = delay_full_map(c);
    wr(REG_DELAY, full, OKAY);
    map  = c.random_error(2);
    hard = hard_syndrome_map(1, c, map);

    // Disabled
    for (int beats = 1; beats <= longest + 4; beats++) send_long(c, hard, beats, beats % 3);
    cycles(20);
    expect_count("disabled rejections", sb.rejected[1], longest + 4);
    check_records();

    // Enabled, bank 0 active and not valid
    wr(REG_CTRL, 1, OKAY);
    for (int beats = longest + 4; beats >= 1; beats--) send_long(c, hard, beats, beats % 2);
    cycles(20);
    expect_count("bank invalid rejections", sb.rejected[2], longest + 4);
    check_records();

    // Bank 1 with ERASE: the frame is decided at its expected last beat and the rest dropped
    wr(REG_CTRL, 0, OKAY);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 1, OKAY);
    for (int extra = 1; extra <= 4; extra++) begin
      send_long(c, hard, c.syndrome_beats() + c.correction_beats() + extra, extra % 2);
      f = map_frame(c, hard, map);
      send(f);
      drain();
      expect_headers(f, 1, $sformatf("map frame after a frame %0d beats too long", extra));
    end
    expect_count("framing rejections", sb.rejected[3], 4);

    // Disabled again after decoding, then a frame at once on enable
    wr(REG_CTRL, 0, OKAY);
    send_long(c, hard, longest + 3, 0);
    wr(REG_CTRL, 1, OKAY);
    f = map_frame(c, hard, map);
    send(f);
    drain();
    expect_headers(f, 1, "map frame after a disabled frame");
    measure("longest_frame_beats", longest + 4);
  endtask
