  // LARGE MATRICES
  // Included in the test class, after the cluster tests whose helpers it uses.
  task run_large(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "large_basic":         test_large_basic();
      "large_sort_boundary": test_large_sort_boundary();
      "large_span":          test_large_span();
      "large_long_schedule": test_large_long_schedule();
      "large_cutoff":        test_large_cutoff();
      "large_features":      test_large_features();
      "large_table_map":     test_large_table_map();
      "delay_limit":         test_delay_limit();
      "large_packets":       test_large_packets();
      "full_latency_large":  test_full_latency_large();
      "rate_8192_large":     test_rate_8192_large();
      default: handled = 0;
    endcase
  endtask

  // OSD TIMES OF ANY N, FROM THE DECISION BEAT WITH BOTH ENGINES FREE
  function int osd_width(lbo_tb_case c);
    return (c.n < lbo_pkg::N_OSD) ? c.n : lbo_pkg::N_OSD;
  endfunction

  function int rel_handover(lbo_tb_case c);
    return rel_check_pass(c, c.iters) + 1;
  endfunction

  // S / 4 + 16, with S = max(N, N_OSD) rounded up to a multiple of 8
  function int sort_cycles(lbo_tb_case c);
    int span;
    span = (c.n > lbo_pkg::N_OSD) ? c.n : lbo_pkg::N_OSD;
    return 2 * ((span + 7) / 8) + 16;
  endfunction

  function int rel_e0(lbo_tb_case c);
    return rel_handover(c) + sort_cycles(c) + lbo_pkg::N_OSD + osd_width(c) + 24;
  endfunction

  // Last merge of an OSD-CS sweep over K non-pivot columns
  function int rel_last_merge(lbo_tb_case c, int k_nonpivot);
    return rel_e0(c) + 13 + (k_nonpivot + 7) / 8 + 14;
  endfunction

  // D for a complete decode in every sweep mode, with the frame's beats past the hard syndrome
  function int large_delay(lbo_tb_case c, int extra_beats = 0);
    return delay_for_cutoff(c, rel_e0(c) + 15 + lbo_pkg::E_GROUPS_MAX) + 16 + extra_beats;
  endfunction

  // CODES OF THE LARGE-MATRIX TESTS
  // Read from large/ in the build's case folder. The sizes follow the build: circ_w2 and
  // circ_w6 have N_MAX / M_MAX circulant blocks of weight 2 and 6, the boundary codes
  // min(N_MAX, 2 N_OSD) columns, seven fewer for rounded.
  task large_case(string code_name, output lbo_tb_case c, input int iters = -1);
    string err;
    c   = new();
    err = c.load({cases_dir, "/large/", code_name});
    if (err != "") begin
      sb.fail({"case not readable: ", err});
      aborted = 1;
      return;
    end
    if (iters >= 0) c.set_params(c.alpha, iters, c.lambda);
    $display("CASE large/%s: N %0d M %0d rank %0d L %0d alpha %0d I %0d lambda %0d", code_name,
             c.n, c.m, c.rank, c.sched_len, c.alpha, c.iters, c.lambda);
  endtask

  // A code of the full build, or a failure on a smaller one
  task full_build_case(string what, string code_name, output lbo_tb_case c);
    c = null;
    if (lbo_pkg::N_MAX < 4096) begin
      sb.fail({what, " needs the full build"});
      aborted = 1;
      return;
    end
    large_case(code_name, c);
  endtask

  // Code of the worst case, on the full build only
  task latency_code(string what, output lbo_tb_case c);
    full_build_case(what, "circ_w6", c);
    if (aborted) return;
    if (c.n != 4096 || c.m != 256 || c.sched_len != 96)
      sb.fail($sformatf("latency code is %0d x %0d with L = %0d", c.n, c.m, c.sched_len));
  endtask

  // The bound takes K = N_OSD and must fit D = 9,216
  task latency_figures(lbo_tb_case c, int k_nonpivot, int last_merge, int bound);
    measure("nonpivot_columns", k_nonpivot);
    measure("last_beat_to_ready_cycles", last_merge);
    measure("bound_last_beat_to_ready_cycles", bound);
    expect_count("cycles from the last beat to a complete sweep at K = N_OSD", bound, 8942);
    if (bound + 9 > 9216 - 4 - c.syndrome_beats())
      sb.fail($sformatf("worst-case latency %0d does not fit D = 9216", bound + 9));
  endtask

  // Tie t of a boundary code covers inner check t and outer check M/2 + t
  function void tie_columns(lbo_tb_case c, output int tie[16]);
    foreach (tie[t]) tie[t] = (t + 1) * (c.n / 16) - 1;
  endfunction

  // The code into the bank that is not selected, which then becomes the active bank. Both
  // slots must be free.
  task large_use(lbo_tb_case c, int extra_beats = 0);
    int bank;
    bank = 1 - sb.active_bank;
    load_padded(bank, c);
    use_bank(bank);
    wr(REG_DELAY, large_delay(c, extra_beats), OKAY);
  endtask

  // The code into both banks, bank 1 active
  task large_both(lbo_tb_case c);
    load_padded(1, c);
    use_bank(1);
    load_padded(0, c);
    wr(REG_DELAY, large_delay(c), OKAY);
  endtask

  // SPANS AND OSD COLUMNS
  function bit spans(lbo_tb_case c, int columns[$], bit [255:0] s);
    bit [255:0] basis[256];
    int         lead [256];
    int         count;
    count = 0;
    foreach (columns[k]) void'(c.reduce_column(columns[k], basis, lead, count));
    for (int b = 0; b < count; b++) if (s[lead[b]]) s ^= basis[b];
    return s == '0;
  endfunction

  function void all_columns_of(lbo_tb_case c, output int columns[$]);
    columns.delete();
    for (int j = 0; j < c.n; j++) columns.push_back(j);
  endfunction

  // The OSD columns of a job, from the model's posteriors after the last pass: the first N'
  // columns by bin, ties by column index.
  function bit [4095:0] osd_columns(int bank, lbo_tb_case c, bit [255:0] s);
    int          post[4096];
    int          key [$];
    bit [4095:0] members;
    lbo_model_set_erase('0);
    void'(sb.posteriors(bank, s, c.iters, post));
    for (int j = 0; j < c.n; j++) begin
      int q;
      q = (post[j] >= 0) ? post[j] / 4 : -((-post[j] + 3) / 4);
      if (q < -32) q = -32;
      if (q > 31) q = 31;
      key.push_back((q + 32) * 4096 + j);
    end
    key.sort();
    members = '0;
    for (int k = 0; k < osd_width(c); k++) members[key[k]%4096] = 1'b1;
    return members;
  endfunction

  // Bits of a released OSD result outside the job's OSD columns
  task expect_inside_osd(int bank, lbo_tb_case c, lbo_tb_frame f, string what);
    bit [4095:0] outside;
    if (!sb.header_of.exists(f.job_id) || !(hdr_status(sb.header_of[f.job_id]) inside {1, 2, 3}))
      return;
    outside = correction_sent(f) & ~osd_columns(bank, c, f.syndrome);
    if (outside != '0)
      sb.fail($sformatf("%s: %0d corrected columns are not OSD columns", what,
                        $countones(outside)));
  endtask

  // SYNDROMES FROM THE MODEL
  // A syndrome of H whose decode on the bank ends in a complete OSD-CS sweep, with its K
  function bit [255:0] sweep_syndrome(int bank, lbo_tb_case c, output int k_nonpivot);
    bit [255:0] s;
    int         index;
    int         weight;
    int         candidates;
    int         tie;
    for (int tries = 0; tries < 400; tries++) begin
      s = c.syndrome_of(c.random_error(2 + tries % 12));
      lbo_model_set_erase('0);
      if (s != '0 && lbo_model_probe(bank, s, index, weight, k_nonpivot, candidates, tie) == 1)
        return s;
    end
    sb.fail("no syndrome found whose decode ends in a complete sweep");
    k_nonpivot = osd_width(c);
    return s;
  endfunction

  function bit [255:0] odd_syndrome(lbo_tb_case c);
    bit [255:0] s;
    do s = c.random_syndrome(); while (!(^s));
    return s;
  endfunction

  function bit [4095:0] unit_column(int j);
    bit [4095:0] e;
    e    = '0;
    e[j] = 1'b1;
    return e;
  endfunction

  task expect_packet(lbo_tb_frame f, int status, string what);
    expect_headers(f, 1, what);
    expect_status(f, status, what);
  endtask

  // N = N_MAX WITH OSD ON N_OSD COLUMNS, EVERY STATUS
  task test_large_basic();
    lbo_tb_case  c;
    lbo_tb_frame f;
    lbo_tb_frame sent[$];
    int          want[$];
    bit  [255:0] s;
    int          k_nonpivot;
    large_case("circ_w2", c);
    if (aborted) return;
    large_use(c);

    // Converged BP
    for (int tries = 0; tries < 50; tries++) begin
      s = c.syndrome_of(c.random_error(1 + tries % 2));
      if (conv_iter(sb.active_bank, c, s) >= 0) break;
    end
    send_d(c, s, large_delay(c));
    sent.push_back(last_frame);
    want.push_back(0);
    drain();

    // Complete, partial, OSD-0 and the BP hard decision on one syndrome
    s = sweep_syndrome(sb.active_bank, c, k_nonpivot);
    measure("nonpivot_columns", k_nonpivot);
    send_d(c, s, large_delay(c));
    sent.push_back(last_frame);
    want.push_back(1);
    drain();
    send_cut(c, s, rel_e0(c) + 14);
    sent.push_back(last_frame);
    want.push_back(2);
    drain();
    send_cut(c, s, rel_e0(c) + 1);
    sent.push_back(last_frame);
    want.push_back(3);
    drain();
    send_cut(c, s, rel_handover(c) + sort_cycles(c) / 2);
    sent.push_back(last_frame);
    want.push_back(4);
    drain();

    // Outside the span of H, so outside that of the OSD columns
    send_d(c, odd_syndrome(c), large_delay(c));
    sent.push_back(last_frame);
    want.push_back(5);
    drain();

    foreach (sent[k]) begin
      expect_packet(sent[k], want[k], $sformatf("large_basic frame %0d", k));
      expect_inside_osd(sb.active_bank, c, sent[k], $sformatf("large_basic frame %0d", k));
    end

    // Random errors with full D
    wr(REG_DELAY, large_delay(c), OKAY);
    for (int k = 0; k < 6; k++) begin
      f = make_frame(c, c.syndrome_of(c.random_error(1 + 3 * k)));
      send(f);
      drain();
      expect_inside_osd(sb.active_bank, c, f, $sformatf("random frame %0d", k));
    end
    for (int st = 0; st < 6; st++)
    if (sb.status_seen[st] == 0) sb.fail($sformatf("no packet with status %0d", st));
    measure("n", c.n);
    measure("osd_columns", osd_width(c));

    // The hypergraph product of the case folders
    load_case(1 - sb.active_bank, (lbo_pkg::N_MAX > 512) ? "hgp4096" : "hgp128", c);
    if (aborted) return;
    use_bank(1 - sb.active_bank);
    wr(REG_DELAY, large_delay(c), OKAY);
    for (int k = 0; k < 4; k++) begin
      f = make_frame(c, c.syndrome_of(c.random_error(2 + 4 * k)));
      send(f);
      drain();
      expect_headers(f, 1, $sformatf("%s frame %0d", c.dir, k));
      expect_inside_osd(sb.active_bank, c, f, $sformatf("%s frame %0d", c.dir, k));
    end
  endtask

  // BOUNDARY CODES
  // One syndrome per tie column, h of that column. An OSD column gives the unit correction
  // with status 1, and another gives status 5, because no OSD column covers its outer row.
  task tie_frames(lbo_tb_case c, int tie[16], bit member[16], int picks[$], string what);
    foreach (picks[k]) begin
      lbo_tb_frame f;
      int          t;
      string       label;
      t = picks[k];
      label = $sformatf("%s, tie column %0d (%0d)", what, t, tie[t]);
      f = make_frame(c, c.syndrome_of(unit_column(tie[t])));
      send(f);
      drain();
      expect_packet(f, member[t] ? 1 : 5, label);
      if (sb.header_of.exists(f.job_id) && member[t] && correction_sent(f) != unit_column(tie[t]))
        sb.fail({label, ": the correction is not the column itself"});
    end
  endtask

  // EQUAL BINS ACROSS SORTED POSITION N_OSD
  // The tie columns are spread over the column range, so their indices and their banks
  // disagree on the order.
  task test_large_sort_boundary();
    int memberships[3] = '{1, 8, 15};
    foreach (memberships[r]) begin
      lbo_tb_case c;
      int         tie   [16];
      bit         member[16];
      int         picks [$];
      int         members;
      members = memberships[r];
      large_case($sformatf("ties%0d", members), c);
      if (aborted) return;
      tie_columns(c, tie);
      large_use(c);
      foreach (member[t]) member[t] = t < members;
      if (lbo_pkg::N_MAX > 512) picks = '{0, members - 1, members, 15};
      else for (int t = 0; t < 16; t++) picks.push_back(t);
      tie_frames(c, tie, member, picks, $sformatf("%0d tie columns in", members));
      measure($sformatf("rank_with_%0d_in", members), c.m / 2 + members);
    end
  endtask

  // S' OUTSIDE THE SPAN OF THE OSD COLUMNS, INSIDE THAT OF H
  // The tie bins decide the order here, so tie columns 8 to 15 are OSD columns and tie 8 is
  // the last of them. h of tie 8 just fits (k* = N'), h of tie 7 is one position past N'.
  // Each syndrome runs on OSD-CS, cluster and exhaustive banks.
  task test_large_span();
    lbo_tb_case  c;
    int          tie    [16];
    int          members[$];
    int          columns[$];
    bit  [255:0] s      [$];
    int          want   [$];
    string       labels [$];
    int          osd_e  [3] = '{0, 0, 1};
    int          cluster[3] = '{0, 1, 0};
    bit [4095:0] fix    [$];
    int          high;
    large_case("span", c);
    if (aborted) return;
    tie_columns(c, tie);

    // The construction's OSD columns, checked against the testbench's own elimination
    for (int j = 0; j < c.n; j++) if (c.prior[j] == 4) members.push_back(j);
    for (int t = 8; t < 16; t++) members.push_back(tie[t]);
    all_columns_of(c, columns);
    high = c.n - 1;
    while (c.prior[high] != 100 || spans(c, members, c.syndrome_of(unit_column(high)))) high--;
    s = '{
        c.syndrome_of(unit_column(tie[8])),
        c.syndrome_of(unit_column(tie[7])),
        c.syndrome_of(unit_column(tie[8]) | unit_column(tie[15])),
        c.syndrome_of(unit_column(tie[8]) | unit_column(tie[7])),
        c.syndrome_of(unit_column(high))
    };
    want = '{1, 5, 1, 5, 5};
    fix = '{unit_column(tie[8]), '0, unit_column(tie[8]) | unit_column(tie[15]), '0, '0};
    labels = '{"fits on the last OSD column", "one position past N'", "two OSD tie columns",
               "an OSD and a later tie column", "a high column past the OSD span"};
    foreach (s[k]) begin
      if (!spans(c, columns, s[k])) sb.fail({labels[k], ": outside the span of H"});
      if (spans(c, members, s[k]) != (want[k] == 1))
        sb.fail({labels[k], ": the OSD columns do not give the expected span"});
    end
    if (c.rank != c.m) sb.fail($sformatf("span code has rank %0d, below M", c.rank));

    // OSD-CS, CLUSTER, then OSD_E of order 2
    for (int mode = 0; mode < 3; mode++) begin
      int bank;
      bank = 1 - sb.active_bank;
      load_padded(bank, c);
      write_params3_fields(bank, 0, osd_e[mode], 2 * osd_e[mode], cluster[mode], 1);
      use_bank(bank);
      wr(REG_DELAY, large_delay(c), OKAY);
      if (cluster[mode]) expect_kstar(bank, s[0], osd_width(c), labels[0]);
      foreach (s[k]) begin
        lbo_tb_frame f;
        string       what;
        what = $sformatf("%s, mode %0d", labels[k], mode);
        f = make_frame(c, s[k]);
        send(f);
        drain();
        expect_packet(f, want[k], what);
        if (sb.header_of.exists(f.job_id) && hdr_rank(sb.header_of[f.job_id]) != c.m / 2 + 8)
          sb.fail($sformatf("%s: rank %0d, the OSD columns have rank %0d", what,
                            hdr_rank(sb.header_of[f.job_id]), c.m / 2 + 8));
        if (sb.header_of.exists(f.job_id) && correction_sent(f) != fix[k])
          sb.fail({what, want[k] == 1 ? ": the correction is not the tie columns of s" :
                   ": status 5 without the zero hard decision"});
      end
    end
  endtask

  // The region of a cluster bank, from the model's probe
  task expect_kstar(int bank, bit [255:0] s, int kstar_wanted, string what);
    int probe[9];  // k* first
    lbo_model_set_erase('0);
    void'(lbo_model_probe_cluster(bank, s, probe[0], probe[1], probe[2], probe[3], probe[4],
                                  probe[5], probe[6], probe[7], probe[8]));
    measure("kstar", probe[0]);
    if (probe[0] != kstar_wanted)
      sb.fail($sformatf("%s: the model's probe gives k* = %0d, the code gives %0d", what,
                        probe[0], kstar_wanted));
  endtask

  // L = L_MAX, BP CONVERGING ON PASS I
  task test_large_long_schedule();
    lbo_tb_case c;
    large_case("circ_w6", c, 8);
    if (aborted) return;
    measure("schedule_length", c.sched_len);
    if (c.sched_len != lbo_pkg::L_MAX)
      sb.fail($sformatf("the code has L = %0d, not L_MAX", c.sched_len));
    sb.bind_case(1, c);
    converge_on_last_pass(c, " at L = L_MAX");
    wr(REG_DELAY, large_delay(c), OKAY);
    decode_one(c, "sweep at L = L_MAX");
  endtask

  // CUTOFFS IN THE SORT AND THE LOAD
  // On the first cycles, the middle and the last cycles of the sort and of the load, then
  // around E0. A second job waits for the OSD engine when the first job's sort and load
  // outlast its BP, and takes the engine in the cycle after the cutoff. Last, the cutoffs
  // around E0 and the first merges of a code whose N is no multiple of 8.
  task test_large_cutoff();
    lbo_tb_case c;
    bit [255:0] s;
    int         k_nonpivot;
    int         h;
    int         load;
    int         e0;
    int         cut[$];
    int         want[$];
    int         tie[16];
    large_case("circ_w2", c);
    if (aborted) return;
    large_use(c);
    s    = sweep_syndrome(sb.active_bank, c, k_nonpivot);
    h    = rel_handover(c);
    load = h + sort_cycles(c);
    e0   = rel_e0(c);
    cut  = '{h - 1, h, h + 1, h + sort_cycles(c) / 2, load - 1, load, load + 1,
             load + lbo_pkg::N_OSD / 2, load + lbo_pkg::N_OSD + 4, load + lbo_pkg::N_OSD + 5,
             e0 - 1, e0, e0 + 1};
    foreach (cut[k]) begin
      send_cut(c, s, cut[k]);
      drain();
      expect_packet(last_frame, (cut[k] <= e0) ? 4 : 3, $sformatf("cutoff %0d after T_L",
                                                                   cut[k]));
    end
    measure("sort_cycles", sort_cycles(c));
    measure("load_cycles", lbo_pkg::N_OSD + 5);

    // A second job behind one cut off in its sort, and behind one cut off in its load
    foreach (cut[k]) begin
      lbo_tb_frame first;
      lbo_tb_frame second;
      if (!(k inside {3, 7})) continue;
      send_cut(c, s, cut[k]);
      first = last_frame;
      send_d(c, s, large_delay(c) + rel_e0(c));
      second = last_frame;
      drain();
      expect_packet(first, 4, "first job, cut off");
      expect_packet(second, 1, "second job behind the cutoff");
    end
    measure("bp_cycles", h);

    // N of 1 to 4 past a multiple of 8, where S / 4 differs from N / 4 rounded either way
    large_case("rounded", c);
    if (aborted) return;
    tie_columns(c, tie);
    large_use(c);
    s    = c.syndrome_of(unit_column(tie[0]));
    e0   = rel_e0(c);
    cut  = '{e0, e0 + 1, e0 + 13, e0 + 14};
    want = '{4, 3, 3, 2};
    foreach (cut[k]) begin
      send_cut(c, s, cut[k]);
      drain();
      expect_packet(last_frame, want[k], $sformatf("N = %0d, cutoff at E0 + %0d", c.n,
                                                    cut[k] - e0));
    end
    measure("rounded_n", c.n);
    measure("rounded_sort_cycles", sort_cycles(c));
  endtask

  // BANK FEATURES WITH N > N_OSD
  // The code sits in both banks. Each feature is set in the bank that is not selected, which
  // then decodes three frames, and is cleared again afterwards.
  task feature_frames(lbo_tb_case c, bit with_soft, bit erase, string what);
    int extra;
    extra = (with_soft ? c.soft_beats() - c.syndrome_beats() : 0) +
        (erase ? c.correction_beats() : 0);
    wr(REG_DELAY, large_delay(c, extra), OKAY);
    for (int k = 0; k < 3; k++) begin
      lbo_tb_frame         f;
      bit          [4095:0] map;
      map = erase ? c.random_error($urandom_range(1, c.n / 8)) : '0;
      if (with_soft) begin
        f = soft_frame(c, hard_soft(sb.active_bank, c, map));
        if (erase) f = add_map(f, c, map);
      end else if (erase) begin
        f = map_frame(c, hard_syndrome_map(sb.active_bank, c, map), map);
      end else begin
        f = make_frame(c, hard_syndrome(sb.active_bank, c));
      end
      send(f);
      drain();
      expect_headers(f, 1, $sformatf("%s frame %0d", what, k));
    end
  endtask

  // Selects the bank set aside, decodes three frames on it and, where asked, clears the
  // features of the bank it took over from
  task feature_step(lbo_tb_case c, bit with_soft, bit erase, string what, bit clear = 1);
    use_bank(1 - sb.active_bank);
    feature_frames(c, with_soft, erase, what);
    if (!clear) return;
    write_params2(1 - sb.active_bank, 0, 0, 0);
    write_params3_fields(1 - sb.active_bank, 0, 0, 0, 0, 1);
  endtask

  task test_large_features();
    lbo_tb_case c;
    int         bank;
    large_case("circ_w2", c);
    if (aborted) return;
    large_both(c);
    measure("erasure_beats", c.correction_beats());
    measure("soft_beats", c.soft_beats());

    // Erasure map of EB = ceil(N/64) beats
    write_params2(1 - sb.active_bank, 1, 0, 0);
    feature_step(c, 0, 1, "erasure map", 0);

    // Soft frames
    write_params3_fields(1 - sb.active_bank, 1, 0, 0, 0, 1);
    feature_step(c, 1, 0, "soft");

    // Scaling schedule
    bank = 1 - sb.active_bank;
    write_alpha(bank, alpha_random());
    write_params2(bank, 0, 0, 1);
    feature_step(c, 0, 0, "ASCHED");

    // Layers
    write_layers(1 - sb.active_bank, 4, c.even_bounds(4));
    feature_step(c, 0, 0, "four layers");

    // Cluster-local OSD
    write_params3_fields(1 - sb.active_bank, 0, 0, 0, 1, 1);
    feature_step(c, 0, 0, "cluster");

    // Exhaustive sweep of order 4
    write_params3_fields(1 - sb.active_bank, 0, 1, 4, 0, 1);
    feature_step(c, 0, 0, "order 4");

    // Soft frames with a map on a layered cluster bank
    bank = 1 - sb.active_bank;
    write_params2(bank, 1, 0, 0);
    write_params4(bank, c.even_bounds(2));
    write_params3_fields(bank, 1, 0, 0, 1, 2);
    feature_step(c, 1, 1, "soft, map, layers and cluster", 0);
  endtask

  // TABLE MAP EDGES
  function int table_end(int unsigned base);
    return int'(base) + 8 * table_words(base);
  endfunction

  // Words of the case at an offset, or zeros
  function void case_words(lbo_tb_case c, int unsigned offset, int count,
                            output bit [63:0] words[$]);
    words.delete();
    for (int w = 0; w < count; w++) begin
      bit [63:0] word;
      void'(c.table_word(offset + 8 * w, word));
      words.push_back(word);
    end
  endfunction

  task edge_burst(int bank, lbo_tb_case c, int unsigned offset, int count, int expect_resp,
                  string what, logic [19:0] high_bits = '0);
    bit   [63:0] words[$];
    logic [ 1:0] resp;
    case_words(c, offset, count, words);
    tbl.burst(table_addr(bank, offset) | high_bits, words, resp);
    cycles(1);
    if (resp != 2'(expect_resp))
      sb.fail($sformatf("%s, bank %0d offset %h, %0d words: BRESP %0d, the interface gives %0d",
                        what, bank, offset, count, resp, expect_resp));
  endtask

  // The first and last units of every table take the case's own words again, so the model
  // keeps the bank, while a write that lands elsewhere can change the decode. PARAM4 and
  // ALPHA have no words in the case and get words that leave the decode as it is.
  task table_edges(int bank, lbo_tb_case c);
    int unsigned bases[4] = '{lbo_pkg::TBL_PRIOR_BASE, lbo_pkg::TBL_ADJ_BASE,
                               lbo_pkg::TBL_SCHED_BASE, lbo_pkg::TBL_DENSE_BASE};
    edge_burst(bank, c, lbo_pkg::TBL_PARAM_BASE, 1, OKAY, "first PARAM word");
    write_params4(bank, c.even_bounds(1));
    write_alpha(bank, alpha_constant(c.alpha), OKAY, 0, 1);
    write_alpha(bank, alpha_constant(c.alpha), OKAY, lbo_pkg::ALPHA_WORDS - 1, 1);
    foreach (bases[k]) begin
      int unit;
      unit = table_unit(bases[k]);
      edge_burst(bank, c, bases[k], unit, OKAY, "first unit");
      edge_burst(bank, c, table_end(bases[k]) - 8 * unit, unit, OKAY, "last unit");
      edge_burst(bank, c, table_end(bases[k]) - 8 * unit, 2 * unit, SLVERR, "across the end");
    end
    edge_burst(bank, c, lbo_pkg::TBL_PARAM_BASE + 8 * (lbo_pkg::PARAM_WORDS - 1), 2, SLVERR,
               "across the end of PARAM");
    edge_burst(bank, c, lbo_pkg::TBL_ALPHA_BASE + 8 * (lbo_pkg::ALPHA_WORDS - 1), 2, SLVERR,
               "across the end of ALPHA");

    // Units that start past the end of a table
    edge_burst(bank, c, table_end(lbo_pkg::TBL_PARAM_BASE), 1, SLVERR, "after PARAM");
    edge_burst(bank, c, table_end(lbo_pkg::TBL_ALPHA_BASE), 1, SLVERR, "after ALPHA");
    edge_burst(bank, c, table_end(lbo_pkg::TBL_PRIOR_BASE), 1, SLVERR, "after PRIOR");
    edge_burst(bank, c, table_end(lbo_pkg::TBL_SCHED_BASE), 4, SLVERR, "after SCHED");
    if (table_end(lbo_pkg::TBL_DENSE_BASE) < (1 << lbo_pkg::TBL_BANK_BIT))
      edge_burst(bank, c, table_end(lbo_pkg::TBL_DENSE_BASE), table_unit(lbo_pkg::TBL_DENSE_BASE),
                 SLVERR, "after DENSE");

    // The selected bank is locked, so the bank bit must reach the lock
    edge_burst(1 - bank, c, lbo_pkg::TBL_PRIOR_BASE, 1, SLVERR, "into the selected bank");

    // Address bits above the bank bit
    for (int b = lbo_pkg::TBL_BANK_BIT + 1; b < lbo_pkg::TBL_ADDR_W; b++)
      edge_burst(bank, c, lbo_pkg::TBL_PRIOR_BASE, 1, SLVERR, $sformatf("address bit %0d set", b),
                 20'(1) << b);
  endtask

  task test_large_table_map();
    lbo_tb_case c;
    large_case("circ_w2", c);
    if (aborted) return;
    large_both(c);
    measure("bank_bit", lbo_pkg::TBL_BANK_BIT);
    measure("dense_end", table_end(lbo_pkg::TBL_DENSE_BASE));
    for (int round = 0; round < 2; round++) begin
      int bank;
      bank = 1 - sb.active_bank;
      table_edges(bank, c);
      use_bank(bank);
      wr(REG_DELAY, large_delay(c), OKAY);
      for (int k = 0; k < 2; k++) decode_one_on(c, $sformatf("bank %0d after its edges", bank));
    end
  endtask

  task decode_one_on(lbo_tb_case c, string what);
    lbo_tb_frame f;
    f = make_frame(c, hard_syndrome(sb.active_bank, c));
    send(f);
    drain();
    expect_headers(f, 1, what);
  endtask

  // DELAY ABOVE 8,191
  // Each D is read back and used by a frame. Then a frame at D = 65,535 is followed by one
  // whose release would come first, which collides, and by one at D = 65,535 again.
  // The watchdog limit goes above the largest D, because such a frame leaves every port
  // idle for that long.
  task test_delay_limit();
    lbo_tb_case  c;
    int          delays[5] = '{8191, 8192, 9216, 32768, 65535};
    lbo_tb_frame first;
    lbo_tb_frame early;
    lbo_tb_frame last;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    sb.watchdog_limit = 70000;
    foreach (delays[k]) begin
      lbo_tb_frame f;
      wr(REG_DELAY, delays[k], OKAY);
      expect_reg(REG_DELAY, delays[k], 32'hffff);
      f = make_frame(c, hard_syndrome(1, c));
      send(f);
      drain();
      expect_headers(f, 1, $sformatf("D = %0d", delays[k]));
    end

    send_d(c, hard_syndrome(1, c), 65535);
    first = last_frame;
    send_d(c, hard_syndrome(1, c), 9216);
    early = last_frame;
    send_d(c, hard_syndrome(1, c), 65535);
    last = last_frame;
    drain();
    expect_headers(first, 1, "first frame at D = 65,535");
    expect_headers(early, 0, "frame released before the one ahead of it");
    expect_headers(last, 1, "second frame at D = 65,535");
    expect_count("collision rejections", sb.rejected[7], 1);
    expect_count("release error", sb.max_release_error, 0);
    measure("largest_delay", 65535);
  endtask

  // 64-BEAT PACKETS WITH TREADY LOW
  // TREADY drops on the header, the first, a middle and the last data beat, three times in
  // one packet, and on the last flip beat of a soft packet. Each damaged packet counts one
  // overflow.
  task test_large_packets();
    lbo_tb_case c;
    int         nb;
    full_build_case("large_packets", "circ_w2", c);
    if (aborted) return;
    large_use(c);
    nb = c.correction_beats();
    measure("data_beats", nb);
    for (int k = 0; k < 5; k++) begin
      lbo_tb_frame     f;
      longint unsigned r;
      f = make_frame(c, c.syndrome_of(c.random_error(2 + k)));
      send(f);
      r = f.capture + large_delay(c);
      case (k)
        0: sink.drop_at(r);
        1: sink.drop_at(r + 1);
        2: sink.drop_at(r + nb / 2);
        3: sink.drop_at(r + nb);
        default: begin
          sink.drop_at(r + 5);
          sink.drop_at(r + 6);
          sink.drop_at(r + nb - 3);
        end
      endcase
      drain();
    end
    decode_one_on(c, "clean packet");

    // Soft packets carry the flip beats after the data beats, up to beat index 68
    load_padded(1 - sb.active_bank, c);
    write_params3_fields(1 - sb.active_bank, 1, 0, 0, 0, 1);
    use_bank(1 - sb.active_bank);
    wr(REG_DELAY, large_delay(c, c.soft_beats() - c.syndrome_beats()), OKAY);
    for (int k = 0; k < 2; k++) begin
      lbo_tb_frame f;
      f = soft_frame(c, hard_soft(sb.active_bank, c));
      send(f);
      if (k == 0) sink.drop_at(f.capture + large_delay(c, c.soft_beats() - c.syndrome_beats()) +
                               nb + c.syndrome_beats());
      drain();
      expect_headers(f, 1, $sformatf("soft packet %0d", k));
    end
    measure("soft_packet_beats", nb + c.syndrome_beats());
    expect_count("overflowed packets", sb.overflows, 6);
    expect_count("packets the consumer discards", sb.damaged_seen, 6);
  endtask

  // WORST CASE AT N = 4,096
  // M 256, L 96, I 32, lambda 16 with OSD-CS. The job's sweep completes with the cutoff one
  // cycle after its last merge and is partial on it. The formula's bound takes K = N_OSD.
  task test_full_latency_large();
    lbo_tb_case c;
    bit [255:0] s;
    int         k_nonpivot;
    int         last_merge;
    int         bound;
    latency_code("full_latency_large", c);
    if (aborted) return;
    large_use(c);
    s          = sweep_syndrome(sb.active_bank, c, k_nonpivot);
    last_merge = rel_last_merge(c, k_nonpivot);
    bound      = rel_last_merge(c, lbo_pkg::N_OSD);

    last_merge_frames(c, s, last_merge, 9216);
    measure("schedule_length", c.sched_len);
    latency_figures(c, k_nonpivot, last_merge, bound);
    measure("min_r_minus_tl_complete", bound + 9);
  endtask

  // ONE FRAME PER 8,192 CYCLES AT N = 4,096
  // D = 9,216 on bank 1, with the code written again and again into bank 0.
  task test_rate_8192_large();
    lbo_tb_case c;
    int         jobs;
    full_build_case("rate_8192_large", "circ_w6", c);
    if (aborted) return;
    load_padded(1, c);
    enable_bank1(9216);
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 6;
    tables_start(c, 0);
    for (int k = 0; k < jobs; k++) begin
      longint unsigned start;
      start = now();
      send(make_frame(c, hard_syndrome(1, c)));
      wait_until(start + 8192);
    end
    tables_stop();
    drain();
    expect_count("frames accepted at one per 8,192 cycles", sb.accepted, jobs);
    expect_count("jobs cut off", sb.status_seen[2] + sb.status_seen[3] + sb.status_seen[4], 0);
    expect_count("release error", sb.max_release_error, 0);
    measure("interval_cycles", 8192);
    measure("jobs", jobs);
  endtask
