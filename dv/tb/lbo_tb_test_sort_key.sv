  // SORT KEY OVER THE WHOLE POSTERIOR RANGE
  // Included in the test class, after the large-matrix tests whose helpers it uses.
  task run_sort_key(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "large_key_spread": test_large_key_spread();
      default: handled = 0;
    endcase
  endtask

  function int sort_bin(int post);
    int q;
    q = (post >= 0) ? post / 4 : -((-post + 3) / 4);
    if (q < -32) q = -32;
    if (q > 31) q = 31;
    return q + 32;
  endfunction

  // Rank of the OSD columns of a job and whether s lies in their span, by the testbench's
  // own elimination.
  function int osd_rank(lbo_tb_case c, bit [4095:0] members, bit [255:0] s, output bit in_span);
    bit [255:0] basis[256];
    int         lead [256];
    int         count;
    count = 0;
    for (int j = 0; j < c.n; j++) if (members[j]) void'(c.reduce_column(j, basis, lead, count));
    for (int b = 0; b < count; b++) if (s[lead[b]]) s ^= basis[b];
    in_span = s == '0;
    return count;
  endfunction

  // The model's OSD columns from its probe, which are the first N' sorted positions. Returns 0
  // when the decode does not reach the sweep.
  function bit model_osd_columns(int bank, lbo_tb_case c, bit [255:0] s,
                                 output bit [4095:0] members);
    int kstar, kstar_np, clusters, improved, combined, comb_weight, delta_cs, delta_comb;
    int situations;
    members = '0;
    lbo_model_set_erase('0);
    void'(lbo_model_probe_cluster(bank, s, kstar, kstar_np, clusters, improved, combined,
                                  comb_weight, delta_cs, delta_comb, situations));
    if (kstar < 0) return 0;
    for (int j = 0; j < c.n; j++) begin
      int position;
      position = lbo_model_probe_position(j);
      if (position >= 0 && position < osd_width(c)) members[j] = 1'b1;
    end
    return 1;
  endfunction

  // The hypergraph product of the case folder, I = 32. Frames are drawn from random errors of
  // weight 2 to 41 whose decode reaches OSD, and a frame is kept when its posteriors after the
  // last pass fill a bin that no kept frame filled, or when it is the first whose OSD columns
  // reach into the top bin (fewer than N' columns below the clamp, so columns above it enter
  // by index) or hold a column below -128. Every bin from 0 to 63 must be filled.
  task test_large_key_spread();
    lbo_tb_case  c;
    lbo_tb_frame f;
    bit  [255:0] kept  [$];
    bit          filled[64];
    bit          top_seen;
    bit          bottom_seen;
    int          bank;
    int          covered;
    int          tries;
    int          post  [4096];
    bank = 1 - sb.active_bank;
    load_case(bank, "hgp4096", c);
    if (aborted) return;
    use_bank(bank);
    wr(REG_DELAY, large_delay(c), OKAY);

    // Frames from the model
    foreach (filled[b]) filled[b] = 0;
    top_seen    = 0;
    bottom_seen = 0;
    covered     = 0;
    for (tries = 0; tries < 600 && covered < 64 && kept.size() < 40; tries++) begin
      bit [255:0] s;
      bit         hit[64];
      int         fresh;
      int         below_clamp;
      bit         top;
      bit         bottom;
      int         index, weight, k_nonpivot, candidates, tie;
      s = c.syndrome_of(c.random_error(2 + tries % 40));
      lbo_model_set_erase('0);
      if (s == '0 || lbo_model_probe(bank, s, index, weight, k_nonpivot, candidates, tie) == 0)
        continue;
      void'(sb.posteriors(bank, s, c.iters, post));
      foreach (hit[b]) hit[b] = 0;
      fresh       = 0;
      below_clamp = 0;
      bottom      = 0;
      for (int j = 0; j < c.n; j++) begin
        hit[sort_bin(post[j])] = 1;
        if (post[j] < 124) below_clamp++;
        if (post[j] < -128) bottom = 1;
      end
      top = below_clamp < osd_width(c);
      foreach (hit[b]) if (hit[b] && !filled[b]) fresh++;
      if (fresh == 0 && !(top && !top_seen) && !(bottom && !bottom_seen)) continue;
      foreach (hit[b]) if (hit[b] && !filled[b]) begin
        filled[b] = 1;
        covered++;
      end
      top_seen    |= top;
      bottom_seen |= bottom;
      kept.push_back(s);
      $display("KEY frame %0d: try %0d, %0d new bins, %0d columns below the clamp%s%s",
               kept.size() - 1, tries, fresh, below_clamp,
               top ? ", OSD columns in the top bin" : "", bottom ? ", columns below -128" : "");
    end
    $display("KEY %0d frames from %0d tries fill %0d of 64 bins", kept.size(), tries, covered);
    if (covered < 64) sb.fail($sformatf("the frames fill only %0d of the 64 bins", covered));
    if (!top_seen) sb.fail("no frame takes OSD columns from above the clamp");
    if (!bottom_seen) sb.fail("no frame has a posterior below -128");

    // Each frame alone, then the checks of its OSD columns
    foreach (kept[k]) begin
      bit [4095:0] rule_members;
      bit [4095:0] model_members;
      bit          reached;
      bit          in_span;
      int          rank;
      int          status;
      string       label;
      label = $sformatf("large_key_spread frame %0d", k);
      f = make_frame(c, kept[k]);
      send(f);
      drain();
      expect_headers(f, 1, label);
      expect_inside_osd(bank, c, f, label);

      // The model's sorted order against the sort rule on its own posteriors
      rule_members = osd_columns(bank, c, kept[k]);
      reached = model_osd_columns(bank, c, kept[k], model_members);
      if (reached && model_members != rule_members)
        sb.fail($sformatf("%s: %0d columns differ between the model's OSD columns and the rule",
                          label, $countones(model_members ^ rule_members)));

      // Rank and span of the OSD columns against the packet
      if (!sb.header_of.exists(f.job_id)) continue;
      status = hdr_status(sb.header_of[f.job_id]);
      if (!(status inside {1, 2, 3, 5})) begin
        sb.fail($sformatf("%s: status %0d, expected an OSD status", label, status));
        continue;
      end
      rank = osd_rank(c, rule_members, kept[k], in_span);
      if (hdr_rank(sb.header_of[f.job_id]) != rank)
        sb.fail($sformatf("%s: rank %0d, the OSD columns have rank %0d", label,
                          hdr_rank(sb.header_of[f.job_id]), rank));
      if (in_span != (status != 5))
        sb.fail($sformatf("%s: status %0d, but s is %s the span of the OSD columns", label, status,
                          in_span ? "inside" : "outside"));
    end
  endtask
