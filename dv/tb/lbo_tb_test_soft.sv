  // SOFT SYNDROMES AND FRAME KINDS
  // Included in the test class, after the erasure-map tests whose tasks it uses.

  // PARAM3
  function bit [63:0] params3_word(bit with_soft, bit osd_e, int order);
    bit [63:0] word;
    word       = '0;
    word[0]    = with_soft;
    word[1]    = osd_e;
    word[10:8] = 3'(order);
    return word;
  endfunction

  task write_params3(int bank, bit with_soft, bit osd_e = 0, int order = 0,
                     int expect_resp = OKAY);
    write_param_word(bank, 'h10, params3_word(with_soft, osd_e, order), expect_resp, "PARAM3");
  endtask

  // PARAM2, PARAM3 and ALPHA of a bank that is not active and has no job
  task write_kind(int bank, bit with_soft, bit erase, int erase_llr = 0, bit asched = 0,
                  bit [255:0] alphas = '0);
    if (asched) write_alpha(bank, alphas);
    write_params2(bank, erase, erase_llr, asched);
    write_params3(bank, with_soft);
  endtask

  // New kind of the active bank: bank 0 is selected without a change to its valid bit while
  // the words are written, then the bank is selected again.
  task rekind_bank(int bank, bit with_soft, bit erase, int erase_llr = 0, bit asched = 0,
                   bit [255:0] alphas = '0);
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h10 | (32'(1 - bank) << 5), OKAY);
    write_kind(bank, with_soft, erase, erase_llr, asched, alphas);
    wr(REG_BANK_CTRL, (32'h1 << bank) | 32'h10 | (32'(bank) << 5), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // Bank 1 with the case and kind given, valid, active and enabled, D for a complete decode
  task bring_up_soft(string case_name, output lbo_tb_case c, input bit erase = 0,
                     input int erase_llr = 0, input bit asched = 0, input bit [255:0] alphas = '0);
    load_case(1, case_name, c);
    if (aborted) return;
    write_kind(1, 1, erase, erase_llr, asched, alphas);
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_DELAY, delay_full_soft(c, erase), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // BEATS AND DELAYS
  function int frame_beats(lbo_tb_case c, bit with_soft, bit map);
    return (with_soft ? c.soft_beats() : c.syndrome_beats()) + (map ? c.correction_beats() : 0);
  endfunction

  function int delay_soft(lbo_tb_case c, int rel_cutoff, bit map = 0);
    return rel_cutoff + 8 + 4 + frame_beats(c, 1, map);
  endfunction

  function int delay_full_soft(lbo_tb_case c, bit map = 0);
    return delay_soft(c, rel_complete(c) + 1, map) + 16;
  endfunction

  // SOFT VALUES
  // Check i reads v = mu for syndrome bit 0 and -mu for 1, with mu from low to high. The
  // checks in wrong read the other sign, as a measurement error does. Bytes of checks at or
  // above M are random, because the block ignores them.
  function bit [2047:0] soft_values(lbo_tb_case c, bit [255:0] s_true, bit [255:0] wrong,
                                    int low, int high, int wrong_low = -1, int wrong_high = -1);
    bit [2047:0] values;
    for (int k = 0; k < 64; k++) values[32*k+:32] = $urandom();
    for (int i = 0; i < c.m; i++) begin
      int mag;
      bit sign;
      sign = s_true[i] ^ wrong[i];
      mag  = (wrong[i] && wrong_low >= 0) ? $urandom_range(wrong_low, wrong_high) :
          $urandom_range(low, high);
      if (!sign && mag > 127) mag = 127;
      if (sign && mag == 0) mag = 1;
      values[8*i+:8] = sign ? 8'(-mag) : 8'(mag);
    end
    return values;
  endfunction

  function bit [255:0] random_checks(lbo_tb_case c, int count);
    bit [255:0] checks;
    checks = '0;
    for (int k = 0; k < count && k < c.m; k++) checks[$urandom_range(c.m - 1)] = 1'b1;
    return checks;
  endfunction

  // A data error of up to four columns and up to two measurement errors of low reliability
  function bit [2047:0] soft_random(lbo_tb_case c);
    bit [255:0] s_true;
    s_true = c.syndrome_of(c.random_error($urandom_range(4)));
    return soft_values(c, s_true, random_checks(c, $urandom_range(2)), 8, 128, 0, 20);
  endfunction

  // The same signs with every reliability at 63
  function bit [2047:0] soft_saturated(lbo_tb_case c, bit [2047:0] values);
    for (int i = 0; i < c.m; i++) values[8*i+:8] = values[8*i+7] ? -8'sd63 : 8'sd63;
    return values;
  endfunction

  function lbo_tb_frame soft_frame(lbo_tb_case c, bit [2047:0] values);
    lbo_tb_frame f;
    f = make_frame(c, sb.soft_signs(values, c.m));
    f.soft_frame  = 1;
    f.soft_values = values;
    f.beats       = c.soft_beats();
    return f;
  endfunction

  function lbo_tb_frame soft_map_frame(lbo_tb_case c, bit [2047:0] values, bit [4095:0] map);
    return add_map(soft_frame(c, values), c, map);
  endfunction

  task send_soft(lbo_tb_case c, bit [2047:0] values, int delay, output lbo_tb_frame f,
                 input bit [4095:0] map = '0, input bit with_map = 0);
    wr(REG_DELAY, delay, OKAY);
    f = with_map ? soft_map_frame(c, values, map) : soft_frame(c, values);
    send(f);
  endtask

  // BP SEARCH THROUGH THE MODEL
  // Check pass at which BP converges on the soft values, or -1, with the flips it pairs with.
  function int conv_iter_soft(int bank, lbo_tb_case c, bit [2047:0] values,
                              output bit [255:0] flips, input bit [4095:0] map = '0);
    bit [4095:0] hd;
    bit [40959:0] post;
    bit [ 255:0] s;
    s = sb.soft_signs(values, c.m);
    for (int k = 0; k <= c.iters; k++) begin
      lbo_model_set_erase(map);
      lbo_model_set_soft(values);
      void'(lbo_model_bp_trace(bank, s, k, hd, post));
      lbo_model_trace_flips(flips);
      if ((c.syndrome_of(hd) ^ flips) == s) return k;
    end
    return -1;
  endfunction

  // Flips f_k of the soft values
  function bit [255:0] flips_at(int bank, lbo_tb_case c, bit [2047:0] values, int k,
                                bit [4095:0] map = '0);
    bit [4095:0] hd;
    bit [40959:0] post;
    bit [ 255:0] flips;
    lbo_model_set_erase(map);
    lbo_model_set_soft(values);
    void'(lbo_model_bp_trace(bank, sb.soft_signs(values, c.m), k, hd, post));
    lbo_model_trace_flips(flips);
    return flips;
  endfunction

  // Soft values on which BP does not converge and the sweep completes, preferring ones with
  // flips in the middle of BP
  function bit [2047:0] hard_soft(int bank, lbo_tb_case c, bit [4095:0] map = '0);
    bit [2047:0] values;
    bit [2047:0] fallback;
    bit [ 255:0] flips;
    bit          found;
    found = 0;
    for (int tries = 0; tries < 300; tries++) begin
      bit [255:0] s_true;
      int         index;
      int         weight;
      int         k_nonpivot;
      int         candidates;
      int         tie;
      s_true = c.syndrome_of(c.random_error(2 + tries % (c.n / 4 + 1)));
      values = soft_values(c, s_true, random_checks(c, 1 + tries % 3), 4, 80, 0, 30);
      if (conv_iter_soft(bank, c, values, flips, map) >= 0) continue;
      lbo_model_set_erase(map);
      lbo_model_set_soft(values);
      if (lbo_model_probe(bank, sb.soft_signs(values, c.m), index, weight, k_nonpivot,
                          candidates, tie) != 1)
        continue;
      if (flips_at(bank, c, values, c.iters / 2, map) != '0) return values;
      if (!found) fallback = values;
      found = 1;
    end
    if (!found) sb.fail("no soft values found on which BP fails to converge");
    return fallback;
  endfunction

  // CASE WITH EMPTY CHECKS AND COLUMNS, BUILT FOR THE TEST
  // The folder for the reference model goes under +WORK, /tmp by default, and is removed
  // when the test ends.
  task padded_case(string case_name, int new_n, int new_m, output lbo_tb_case c);
    string err;
    string work;
    c   = new();
    err = c.load({cases_dir, "/", case_name});
    if (err == "") begin
      c.pad(new_n, new_m, 20);
      if (!$value$plusargs("WORK=%s", work)) work = "/tmp";
      err = c.write_files($sformatf("%s/lbo_tb_%s_%0dx%0d_%08h", work, case_name, new_n, new_m,
                                    $urandom()));
      if (err == "") scratch_dirs.push_back(c.dir);
    end
    if (err != "") begin
      sb.fail({"padded case: ", err});
      aborted = 1;
      return;
    end
    $display("CASE %s padded in %s: N %0d M %0d rank %0d", case_name, c.dir, c.n, c.m, c.rank);
  endtask

  task load_padded(int bank, lbo_tb_case c);
    int errors;
    sb.bind_case(bank, c);
    tbl.load(c, bank, errors);
    if (errors > 0) sb.fail($sformatf("%0d table bursts refused loading %s", errors, c.dir));
  endtask

  // Sizes of the padded code of each build, so that a hard frame with a map is as long as a
  // soft frame without one
  function void padded_size(output int n, output int m);
    case (lbo_pkg::N_OSD)
      64: begin
        n = 40;
        m = 16;
      end
      128: begin
        n = 100;
        m = 24;
      end
      default: begin
        n = 448;
        m = 64;
      end
    endcase
  endfunction

  // SOFT FRAMES AGAINST THE MODEL
  // Reliabilities of 0 and 63, values above 63 and -128, bytes above M, cutoffs, and the
  // padded code, whose checks from the case's M up have no edge.
  task test_soft_frames();
    lbo_tb_case          c;
    lbo_tb_case          c0;
    lbo_tb_frame         f;
    lbo_tb_frame         plain;
    bit          [2047:0] values;
    bit          [ 255:0] s;
    bit          [ 255:0] none;
    int                   full;
    int                   cut [4];
    bring_up_soft(default_case(), c);
    if (aborted) return;
    load_case(0, default_case(), c0);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    full = delay_full_soft(c);
    if (delay_full(c0) > full) full = delay_full(c0);
    none = '0;

    // Every value 0, so every check is satisfied and sends zero messages
    values = '0;
    send_soft(c, values, full, f);
    drain();
    expect_result(f, 0, 0, '0, "every soft value 0");

    // mu = 0 on the satisfied checks of a data error, mu = 1 on the others
    s = c.syndrome_of(c.random_error(2));
    for (int k = 0; k < 3; k++) begin
      values = soft_values(c, s, none, 0, 0);
      for (int i = 0; i < c.m; i++) if (s[i]) values[8*i+:8] = (k == 0) ? -8'sd1 : -8'sd40;
      send_soft(c, values, full, f);
      drain();
      s = c.syndrome_of(c.random_error(1 + k));
    end

    // mu = 63, from 63, from values above it and from -128, against the hard bank
    for (int k = 0; k < 6; k++) begin
      bit [255:0] hard;
      hard   = (k < 3) ? c.syndrome_of(c.random_error(1 + k)) : hard_syndrome(0, c0);
      values = soft_values(c, hard, none, 63, 63);
      if (k % 3 == 1) values = soft_values(c, hard, none, 64, 128);
      if (k % 3 == 2) for (int i = 0; i < c.m; i++) values[8*i+:8] = hard[i] ? 8'h80 : 8'h7f;
      send_soft(c, values, full, f);
      drain();
      use_bank(0);
      send_d(c0, hard, full);
      plain = last_frame;
      drain();
      use_bank(1);
      expect_same_result(plain, f, $sformatf("reliability 63, values %0d, against the hard bank",
                                             k));
      if (sb.flips_of.exists(f.job_id) && sb.flips_of[f.job_id] != '0)
        sb.fail($sformatf("job %0d: flips with every reliability at 63", f.job_id));
    end

    // Random values, with -128 on a few checks
    for (int k = 0; k < 10; k++) begin
      values = soft_random(c);
      if (k % 2 == 1) values[8*$urandom_range(c.m-1)+:8] = 8'h80;
      send_soft(c, values, full, f);
      drain();
    end

    // Cut off in BP, at OSD-0 and in the sweep
    values = hard_soft(1, c);
    cut = '{40, rel_check_pass(c, 2), rel_osd0(c) + 2, rel_osd0(c) + 14};
    foreach (cut[k]) begin
      send_soft(c, values, delay_soft(c, cut[k]), f);
      drain();
    end
    measure("soft_frames", sb.soft_frames);

    // Checks with no edge: a low reliability flips the check, a high one leaves s outside the
    // column space
    check_no_edge();
  endtask

  task check_no_edge();
    lbo_tb_case          p;
    lbo_tb_frame         f;
    bit          [2047:0] values;
    bit          [ 255:0] s_true;
    bit          [ 255:0] wrong;
    int                   n;
    int                   m;
    int                   full;
    int                   base_m;
    int                   flips_on_empty;
    padded_size(n, m);
    padded_case("surface3", n, m, p);
    if (aborted) return;
    base_m = 6;
    use_bank(1);
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h10, OKAY);
    load_padded(1, p);
    write_kind(1, 1, 0);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    full = delay_full_soft(p);
    flips_on_empty = 0;
    for (int k = 0; k < 8; k++) begin
      s_true = p.syndrome_of(p.random_error(k % 3));
      wrong  = '0;
      wrong[base_m+$urandom_range(m-base_m-1)] = 1'b1;
      if (k % 4 == 3) wrong[$urandom_range(base_m - 1)] = 1'b1;
      values = soft_values(p, s_true, wrong, 40, 63, (k < 4) ? 1 : 50, (k < 4) ? 20 : 63);
      send_soft(p, values, full, f);
      drain();
      if (sb.flips_of.exists(f.job_id))
        for (int i = base_m; i < m; i++) if (sb.flips_of[f.job_id][i]) flips_on_empty++;
    end
    measure("flips_on_checks_without_edges", flips_on_empty);
    if (flips_on_empty == 0) sb.fail("no flip on a check without edges");
  endtask

  // CONVERGENCE THROUGH A FLIP
  // Soft values whose BP converges at k >= 1 with flips, where the same signs with every
  // reliability at 63 do not converge. Each is sent complete, with the cutoff on its
  // convergence pass and one cycle after it.
  task test_soft_flip_converge();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [2047:0] values;
    bit          [2047:0] found_values[$];
    int                   found_k     [$];
    bit          [ 255:0] flips;
    int                   full;
    int                   tries;
    bring_up_soft(default_case(), c);
    if (aborted) return;
    full = delay_full_soft(c);
    for (tries = 0; tries < 400 && found_values.size() < 3; tries++) begin
      bit [255:0] s_true;
      int         k;
      int         status;
      int         index;
      int         weight;
      int         k_nonpivot;
      int         candidates;
      int         tie;
      s_true = c.syndrome_of(c.random_error(tries % 3));
      values = soft_values(c, s_true, random_checks(c, 1 + tries % 2), 20, 63, 1, 12);
      k      = conv_iter_soft(1, c, values, flips);
      if (k < 1 || flips == '0) continue;
      lbo_model_set_erase('0);
      lbo_model_set_soft(soft_saturated(c, values));
      status = lbo_model_probe(1, sb.soft_signs(values, c.m), index, weight, k_nonpivot,
                               candidates, tie);
      if (status == 0) continue;
      found_values.push_back(values);
      found_k.push_back(k);
    end
    measure("search_tries", tries);
    if (found_values.size() == 0) begin
      sb.fail("no soft values converge only through a flip");
      return;
    end
    foreach (found_values[x]) begin
      int count_before;
      measure("convergence_pass", found_k[x]);
      count_before = sb.status_seen[0];
      send_soft(c, found_values[x], full, f);
      drain();
      if (!sb.flips_of.exists(f.job_id) || sb.flips_of[f.job_id] == '0)
        sb.fail($sformatf("job %0d: no flip sent", f.job_id));
      send_soft(c, found_values[x], delay_soft(c, rel_check_pass(c, found_k[x])), f);
      drain();
      send_soft(c, found_values[x], delay_soft(c, rel_check_pass(c, found_k[x]) + 1), f);
      drain();
      expect_count("converged packets", sb.status_seen[0] - count_before, 2);
    end
  endtask

  // CUTOFF AND SCHEDULE UE IN THE MIDDLE OF BP
  // The cutoff falls on the end of variable pass k and one cycle after it, so the flips of
  // iterations k and k + 1 leave. A double upset in a schedule slot then stops BP at the end
  // of a check pass and of a variable pass.
  task test_soft_cutoff();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [2047:0] values;
    int                   full;
    int                   passes[3];
    int                   used_words;
    int                   nonzero;
    bring_up_soft(default_case(), c);
    if (aborted) return;
    full   = delay_full_soft(c);
    values = hard_soft(1, c);
    passes = '{0, 1, c.iters / 2};
    nonzero = 0;
    foreach (passes[x]) begin
      int v_end;
      v_end = 3 + (passes[x] + 1) * (2 * c.sched_len + 16) - 1;
      send_soft(c, values, delay_soft(c, v_end), f);
      drain();
      send_soft(c, values, delay_soft(c, v_end + 1), f);
      drain();
      if (sb.flips_of.exists(f.job_id) && sb.flips_of[f.job_id] != '0) nonzero++;
    end
    send_soft(c, values, delay_soft(c, rel_check_pass(c, 1) + 5), f);
    drain();
    measure("cutoffs_with_flips", nonzero);
    if (flips_at(1, c, values, c.iters / 2 + 1) != '0 && nonzero == 0)
      sb.fail("no cut-off packet carried a flip");

    // Double upsets in schedule slots during check pass 2 and variable pass 1
    used_words = lbo_pkg::SCHED_USED_WORDS;
    for (int k = 0; k < 2; k++) begin
      longint unsigned start;
      int              pass;
      int              slot;
      int              chunk;
      int              bit0;
      pass  = (k == 0) ? 4 : 3;
      slot  = $urandom_range(c.sched_len - 1);
      chunk = $urandom_range(used_words - 1);
      bit0  = $urandom_range(70);
      send_soft(c, values, full, f);
      start = f.t_last + 3;
      sched_upset(sched_read(c, start, pass, slot) - 1, 1, slot, chunk, bit0, bit0 + 1);
      drain();
      mem_compare($sformatf("soft job, schedule UE in pass %0d", pass));

      // The next job sees the upset from check pass 0, then the unit is written clean
      send_soft(c, soft_random(c), full, f);
      drain();
      rekind_clean(c, slot, chunk);
    end
  endtask

  task rekind_clean(lbo_tb_case c, int slot, int chunk);
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h10, OKAY);
    rewrite_unit(c, 1, RAM_SCHED, slot, chunk);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // FRAME KINDS AGAINST THE BOUND BANK (finding T4)
  // Bank 1 takes each of the four kinds in turn. Every kind of frame is sent at its own
  // length and, with the kind bits forced, at the bank's length, so a frame that differs in
  // kind alone must be rejected too. The code with M up to 8 has one syndrome beat either way,
  // and the padded code has a hard frame with a map as long as a soft frame without one.
  task test_frame_kind();
    lbo_tb_case c;
    lbo_tb_case p;
    int         n;
    int         m;
    load_case(1, "surface3", c);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    load_case(0, "surface3", p);
    if (aborted) return;
    if (c.soft_beats() != c.syndrome_beats())
      sb.fail("surface3 has more than one soft beat");
    wr(REG_DELAY, delay_full_soft(c, 1), OKAY);
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    kind_rounds(c, 1);
    expect_kind_pairs("M up to 8");

    // A hard frame 0x03 to a soft bank reads as v[0] = 3 and would converge at once
    t4_case(c);

    // Equal lengths
    padded_size(n, m);
    padded_case("surface3", n, m, p);
    if (aborted) return;
    if (frame_beats(p, 1, 0) != frame_beats(p, 0, 1))
      sb.fail($sformatf("padded code: soft frame %0d beats, hard frame with a map %0d",
                        frame_beats(p, 1, 0), frame_beats(p, 0, 1)));
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h10, OKAY);
    load_padded(1, p);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_DELAY, delay_full_soft(p, 1), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    sb.kind_pairs = '{default: 0};
    kind_rounds(p, 1);
    expect_kind_pairs("padded code");
    measure("padded_n", p.n);
    measure("padded_m", p.m);
    measure("soft_frame_beats", frame_beats(p, 1, 0));
  endtask

  // Sends every kind of frame to each kind of bank 1, and a frame of the bank's own kind
  // after each, which must decode.
  task kind_rounds(lbo_tb_case c, int bank);
    for (int bank_kind = 0; bank_kind < 4; bank_kind++) begin
      rekind_bank(bank, bank_kind[0], bank_kind[1]);
      for (int frame_kind = 0; frame_kind < 4; frame_kind++) begin
        lbo_tb_frame f;
        f = kind_frame(c, frame_kind[0], frame_kind[1]);
        send(f);
        drain();
        expect_headers(f, (frame_kind == bank_kind) ? 1 : 0,
                       $sformatf("frame kind %0d to bank kind %0d", frame_kind, bank_kind));
        if (frame_kind != bank_kind) begin
          f = kind_frame(c, bank_kind[0], bank_kind[1]);
          f.kind_forced = 1;
          f.kind_soft   = frame_kind[0];
          f.kind_map    = frame_kind[1];
          send(f);
          drain();
          expect_headers(f, 0, $sformatf("kind bits %0d at the length of bank kind %0d",
                                         frame_kind, bank_kind));
        end
      end
      check_records();
    end
    rekind_bank(bank, 0, 0);
  endtask

  // A frame of the kind given, with a data error and, for a soft frame, a measurement error
  function lbo_tb_frame kind_frame(lbo_tb_case c, bit with_soft, bit map);
    lbo_tb_frame f;
    bit [255:0] s;
    bit [4095:0] erased;
    s      = c.syndrome_of(c.random_error($urandom_range(1, 2)));
    erased = c.random_error($urandom_range(1, 3));
    if (with_soft) f = soft_frame(c, soft_values(c, s, random_checks(c, 1), 10, 100, 1, 10));
    else f = make_frame(c, s);
    if (map) f = add_map(f, c, erased);
    return f;
  endfunction

  task expect_kind_pairs(string what);
    for (int bank_kind = 0; bank_kind < 4; bank_kind++)
      for (int frame_kind = 0; frame_kind < 4; frame_kind++) begin
        int expected;
        expected = (bank_kind == frame_kind) ? 1 : 2;
        if (sb.kind_pairs[bank_kind][frame_kind] != expected)
          sb.fail($sformatf("%s: %0d frames of kind %0d to bank kind %0d, expected %0d", what,
                            sb.kind_pairs[bank_kind][frame_kind], frame_kind, bank_kind, expected));
        if (bank_kind != frame_kind && sb.kind_pair_reason[bank_kind][frame_kind] != 3)
          sb.fail($sformatf("%s: frame kind %0d to bank kind %0d has reason %0d, expected 3",
                            what, frame_kind, bank_kind,
                            sb.kind_pair_reason[bank_kind][frame_kind]));
      end
  endtask

  task t4_case(lbo_tb_case c);
    lbo_tb_frame f;
    int          count_before;
    rekind_bank(1, 1, 0);
    count_before = sb.rejected[3];
    f = make_frame(c, 256'h3);
    send(f);
    drain();
    expect_headers(f, 0, "hard frame 0x03 to a soft bank");
    expect_count("framing rejections of the hard frame 0x03", sb.rejected[3] - count_before, 1);

    // The same beat as a soft frame decodes
    f = soft_frame(c, 2048'h3);
    send(f);
    drain();
    expect_headers(f, 1, "soft frame 0x03");
    check_records();
    rekind_bank(1, 0, 0);
  endtask

  // BANK SWITCH BETWEEN A SOFT AND A HARD BANK
  // As the switch between an erasure bank and a plain one: frames on both sides of B with a
  // job of the old bank in flight, and each job keeps its own frame and packet length.
  task test_soft_switch();
    lbo_tb_case             c1;
    lbo_tb_case             c0;
    lbo_tb_case             code [2];
    lbo_tb_frame            sent [$];
    int                     bound[$];
    int                     full;
    bring_up_soft(default_case(), c1);
    if (aborted) return;
    load_bank0(c0);
    if (aborted) return;
    code = '{c0, c1};
    full = delay_full_soft(c1);
    if (delay_full(c0) > full) full = delay_full(c0);
    wr(REG_DELAY, full, OKAY);

    switch_rounds("soft", code, 2, full, sent, bound);
    check_bound(sent, bound);
    measure("flip_beats_seen", sb.flip_beats_seen);
  endtask

  // A frame of the bank's kind, captured at the time given (0 for now minus the usual lag),
  // on which BP does not converge when hard is set
  function lbo_tb_frame soft_switch_frame(lbo_tb_case c, int bank, bit hard,
                                          longint unsigned capture);
    lbo_tb_frame f;
    if (sb.soft_on[bank]) f = soft_frame(c, hard ? hard_soft(bank, c) : soft_random(c));
    else f = make_frame(c, hard ? hard_syndrome(bank, c) : c.syndrome_of(c.random_error(3)));
    if (capture != 0) begin
      f.capture_fixed = 1;
      f.capture       = capture;
    end
    return f;
  endfunction

  // RATE AND LATENCY OF SOFT FRAMES
  task test_rate_2048_soft();
    lbo_tb_case c;
    int         jobs;
    bring_up_soft(default_case(), c);
    if (aborted) return;
    wr(REG_DELAY, 3072, OKAY);
    frames_at_rate(c, 0, jobs, 1);
    expect_count("soft frames", sb.soft_frames, jobs);
    measure("soft_beats", c.soft_beats());
  endtask

  // Complete with the cutoff one cycle after the last merge, partial on it, then D = 3,072,
  // first soft alone and then with ERASE and ASCHED.
  task test_full_latency_soft();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [2047:0] values;
    bit          [4095:0] map;
    bit          [ 255:0] alphas;
    int                   last_merge;
    int                   budget;
    if (not_full_build("full_latency_soft")) return;
    bring_up_soft("qc256", c);
    if (aborted) return;
    if (c.iters != 32 || c.lambda != 16) sb.fail("qc256 is not set to 32 iterations and lambda 16");
    last_merge = rel_complete(c);
    for (int with_map = 0; with_map < 2; with_map++) begin
      if (with_map) begin
        for (int k = 0; k < 32; k++) alphas[8*k+:8] = 8'((k < 8) ? 8 + k : 16);
        rekind_bank(1, 1, 1, 0, 1, alphas);
      end
      map    = with_map ? c.random_error(24) : '0;
      values = hard_soft(1, c, map);
      send_soft(c, values, delay_soft(c, last_merge + 1, with_map), f, map, with_map);
      drain();
      send_soft(c, values, delay_soft(c, last_merge, with_map), f, map, with_map);
      drain();
      send_soft(c, values, 3072, f, map, with_map);
      drain();
      budget = 3072 - 4 - frame_beats(c, 1, with_map);
      if (last_merge + 9 > budget)
        sb.fail($sformatf("worst-case latency %0d does not fit D = 3072 with %0d frame beats",
                          last_merge + 9, frame_beats(c, 1, with_map)));
      measure(with_map ? "frame_beats_with_map" : "frame_beats", frame_beats(c, 1, with_map));
    end
    expect_count("complete sweeps", sb.status_seen[1], 4);
    expect_count("partial sweeps", sb.status_seen[2], 2);
    measure("nonpivot_columns", c.n - c.rank);
    measure("last_beat_to_ready_cycles", last_merge);
    measure("min_r_minus_tl_complete", last_merge + 9);
    measure("capture_to_ready_cycles_with_map", last_merge + 9 + 4 + frame_beats(c, 1, 1));
  endtask

  // SOFT FRAMES WITH ERASURE MAPS AND A SCALING SCHEDULE
  task test_soft_erase_alpha();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [2047:0] values;
    bit          [4095:0] map;
    bit          [ 255:0] alphas;
    int                   full;
    int                   cut [3];
    alphas = alpha_random();
    bring_up_soft(default_case(), c, 1, $urandom_range(255) - 128, 1, alphas);
    if (aborted) return;
    full = delay_full_soft(c, 1);
    for (int k = 0; k < 14; k++) begin
      map = c.random_error($urandom_range(0, c.n / 4));
      if (k % 3 == 0) values = soft_values(c, c.syndrome_of(error_in(c, map, 2)),
                                           random_checks(c, 1), 10, 90, 1, 15);
      else values = soft_random(c);
      send_soft(c, values, full, f, map, 1);
      drain();
    end

    // A new ERASE_LLR and schedule, then cutoffs
    rekind_bank(1, 1, 1, -20, 1, alpha_random());
    map    = c.random_error(c.n / 8 + 1);
    values = hard_soft(1, c, map);
    cut    = '{rel_check_pass(c, 1) + 3, rel_osd0(c) + 2, rel_osd0(c) + 14};
    foreach (cut[k]) begin
      send_soft(c, values, delay_soft(c, cut[k], 1), f, map, 1);
      drain();
    end
    send_soft(c, values, full, f, map, 1);
    drain();
    measure("soft_map_frames", sb.soft_frames);
  endtask

  // RESET CLEARS PARAM3
  // A reset inside the soft beats of a frame, then frames of both kinds to bank 1, whose
  // PARAM3 is clear again, and a soft job once PARAM3 is written anew.
  task test_soft_reset();
    lbo_tb_case  c;
    lbo_tb_frame f;
    int          full;
    bring_up_soft(default_case(), c);
    if (aborted) return;
    full = delay_full_soft(c);
    send_soft(c, soft_random(c), full, f);
    drain();

    f = soft_frame(c, soft_random(c));
    f.beat_gap_max = 1;
    send(f, 0);
    wait_until(now() + 2 + c.soft_beats() / 2);
    reset();
    if (!f.aborted) sb.fail("the soft frame was not cut by the reset");
    enable_bank1(full);
    if (sb.soft_on[1]) sb.fail("the scoreboard keeps SOFT over reset");

    f = make_frame(c, hard_syndrome(1, c));
    send(f);
    drain();
    expect_headers(f, 1, "hard frame after reset");
    f = soft_frame(c, soft_random(c));
    send(f);
    drain();
    expect_headers(f, 0, "soft frame after reset");

    rekind_bank(1, 1, 0);
    f = soft_frame(c, soft_random(c));
    send(f);
    drain();
    expect_headers(f, 1, "soft frame with PARAM3 written again");
    expect_count("framing rejections", sb.rejected[3], 1);
  endtask
