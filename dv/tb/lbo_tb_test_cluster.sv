  // CLUSTER-LOCAL OSD
  // Included in the test class.
  localparam int CL_SHARED = 1 << 0;
  localparam int CL_MERGE = 1 << 1;
  localparam int CL_PAST_JOIN = 1 << 2;
  localparam int CL_CS_OUTSIDE = 1 << 3;
  localparam int CL_CS_KEPT = 1 << 4;
  localparam int CL_TIE = 1 << 5;
  localparam int CL_CROSS_PAIR = 1 << 6;
  localparam int CL_CROSS_BELOW = 1 << 7;
  localparam int CL_MULTI = 1 << 8;
  localparam int CL_EMPTY = 1 << 9;

  task run_cluster(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "cluster_two":          test_cluster_two();
      "cluster_many":         test_cluster_many();
      "cluster_merge":        test_cluster_merge();
      "cluster_past_kstar":   test_cluster_past_kstar();
      "cluster_split_pairs":  test_cluster_split_pairs();
      "cluster_vs_cs":        test_cluster_vs_cs();
      "cluster_ties":         test_cluster_ties();
      "cluster_cutoff":       test_cluster_cutoff();
      "cluster_edges":        test_cluster_edges();
      "cluster_soft":         test_cluster_soft();
      "cluster_layered":      test_cluster_layered();
      "cluster_erase":        test_cluster_erase();
      "cluster_ue":           test_cluster_ue();
      "cluster_switch":       test_cluster_switch();
      "rate_2048_cluster":    test_rate_2048_cluster();
      "full_latency_cluster": test_full_latency_cluster();
      "frame_overlong":       test_frame_overlong();
      default: handled = 0;
    endcase
  endtask

  // HAND-BUILT CASES
  // Folders in cluster/ of the build's case folder, each with its syndromes and the outcome
  // that the generator's own reference decode gives after every merge.
  int          hand_bank = -1;  // bank that holds the last hand case, active
  bit  [255:0] hand_s;
  bit  [4095:0] hand_map;
  bit          hand_consistent;
  int          hand_kstar;
  int          hand_kstar_np;
  int          hand_clusters;
  int          hand_improved;
  int          hand_comb_weight;
  int          hand_groups;
  int          hand_cost0;
  bit          hand_comb[$];  // per merge, the combination is the result
  int          hand_cost[$];
  int          hand_scored[$];
  bit  [4095:0] hand_e[$];
  lbo_tb_case  hand_code;
  string       hand_name;

  function string build_name();
    case (lbo_pkg::N_OSD)
      64:      return "small";
      128:     return "layout";
      default: return "full";
    endcase
  endfunction

  // MODEL PROBE OF A CLUSTER BANK
  typedef struct {
    int kstar;
    int kstar_np;
    int clusters;
    int improved;
    int combined;
    int comb_weight;
    int delta_cs;
    int delta_comb;
    int situations;
  } cluster_probe_t;

  function int probe_cluster(int bank, bit [255:0] s, output cluster_probe_t p);
    return lbo_model_probe_cluster(bank, s, p.kstar, p.kstar_np, p.clusters, p.improved,
                                   p.combined, p.comb_weight, p.delta_cs, p.delta_comb,
                                   p.situations);
  endfunction

  // Reads one syndrome of a case and its outcome merge by merge
  task hand_read(string case_name, string syn_name);
    int    fd;
    string line;
    string token;
    int    fields[9];
    int    erase_llr;
    bit    found;
    fd = $fopen({cases_dir, "/cluster/", case_name, "/syndromes.txt"}, "r");
    if (fd == 0) begin
      sb.fail({"cannot read the syndromes of ", case_name});
      aborted = 1;
      return;
    end
    hand_comb.delete();
    hand_cost.delete();
    hand_scored.delete();
    hand_e.delete();
    found = 0;
    while (!$feof(fd)) begin
      line = "";
      if ($fgets(line, fd) == 0 || line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%s", token) != 1) continue;
      if (token == "merge") begin
        int          merge;
        int          comb;
        int          cost;
        int          scored;
        bit  [4095:0] e;
        if (!found) continue;
        void'($sscanf(line, "%s %d %d %d %d %h", token, merge, comb, cost, scored, e));
        hand_comb.push_back(comb[0]);
        hand_cost.push_back(cost);
        hand_scored.push_back(scored);
        hand_e.push_back(e);
      end else if (found) begin
        break;
      end else if (token == syn_name) begin
        void'($sscanf(line, "%s %h %d %d %d %d %d %d %d %d %h %d %d %d", token, hand_s,
                      fields[0], fields[1], fields[2], fields[3], fields[4], fields[5], fields[6],
                      fields[7], hand_map, erase_llr, hand_improved, hand_comb_weight));
        if (hand_map != '0 && (hand_bank < 0 || !sb.erase_on[hand_bank] ||
                               sb.erase_llr[hand_bank] != erase_llr))
          sb.fail({syn_name, ": the bank does not have the case's ERASE_LLR"});
        hand_consistent = fields[0][0];
        hand_kstar      = fields[1];
        hand_kstar_np   = fields[2];
        hand_clusters   = fields[3];
        hand_groups     = fields[6];
        hand_cost0      = fields[7];
        found           = 1;
      end
    end
    $fclose(fd);
    if (!found) begin
      sb.fail({"no syndrome ", syn_name, " in case ", case_name});
      aborted = 1;
    end
  endtask

  // PARAM3, or PARAM3 and PARAM4 with the checks in even layers
  task cluster_modes(int bank, lbo_tb_case c, bit cluster, int layer_count, bit with_soft);
    if (layer_count > 1)
      write_layers(bank, layer_count, c.even_bounds(layer_count), with_soft, cluster);
    else write_params3_fields(bank, with_soft, 0, 0, cluster, 1);
  endtask

  // Frame beats past the hard syndrome on a bank with these modes
  function int extra_beats(lbo_tb_case c, bit with_soft, bit erase);
    return (with_soft ? c.soft_beats() - c.syndrome_beats() : 0) +
        (erase ? c.correction_beats() : 0);
  endfunction

  // Loads a hand case into the inactive bank with CLUSTER set, or clear, and makes it active
  task hand_use(string case_name, output lbo_tb_case c, input bit cluster = 1,
                input int layer_count = 1, input bit with_soft = 0, input bit erase = 0,
                input int erase_llr = 0);
    int bank;
    bank = (hand_bank == 1) ? 0 : 1;
    load_case(bank, {"cluster/", case_name}, c);
    if (aborted) return;
    write_params2(bank, erase, erase_llr, 0);
    cluster_modes(bank, c, cluster, layer_count, with_soft);
    use_bank(bank);
    wr(REG_DELAY, delay_full_bank(c, bank) + extra_beats(c, with_soft, erase), OKAY);
    hand_bank = bank;
    hand_code = c;
    hand_name = case_name;
  endtask

  // A hand case on a cluster bank and one complete decode of a syndrome
  task hand_run(string case_name, string syn_name, int want = 0, int layer_count = 1,
                bit with_soft = 0, bit erase = 0, int erase_llr = 0);
    lbo_tb_case c;
    hand_use(case_name, c, 1, layer_count, with_soft, erase, erase_llr);
    hand_decode(syn_name, want);
  endtask

  // The model's probe against the case file, and the situations it found
  function int hand_probe(int bank, string what, int want = 0);
    cluster_probe_t p;
    int             status;
    lbo_model_set_erase(hand_map);
    status = probe_cluster(bank, hand_s, p);
    $display("PROBE %s: status %0d k* %0d K* %0d clusters %0d improved %0d combined %0d weight %0d",
             what, status, p.kstar, p.kstar_np, p.clusters, p.improved, p.combined,
             p.comb_weight);
    $display("PROBE %s: cs delta %0d combination delta %0d situations %h", what, p.delta_cs,
             p.delta_comb, p.situations);
    if (!hand_consistent) begin
      if (status != 5 || p.kstar != -1)
        sb.fail($sformatf("%s: probe status %0d k* %0d, the syndrome is inconsistent", what,
                          status, p.kstar));
      return p.situations;
    end
    if (status != 1 || p.kstar != hand_kstar || p.kstar_np != hand_kstar_np ||
        p.clusters != hand_clusters || p.combined != int'(hand_comb[hand_groups-1]) ||
        p.improved != hand_improved || p.comb_weight != hand_comb_weight)
      sb.fail({
              $sformatf("%s: probe status %0d k* %0d K* %0d clusters %0d combined %0d", what,
                        status, p.kstar, p.kstar_np, p.clusters, p.combined),
              $sformatf(" improved %0d weight %0d, the case gives 1 %0d %0d %0d %0d %0d %0d",
                        p.improved, p.comb_weight, hand_kstar, hand_kstar_np, hand_clusters,
                        hand_comb[hand_groups-1], hand_improved, hand_comb_weight)
              });
    for (int x = 0; x < hand_groups; x++) begin
      int combined;
      int delta;
      int mask;
      combined = lbo_model_probe_merge(x, delta, mask);
      if (combined != int'(hand_comb[x]) || delta != hand_cost[x] - hand_cost0)
        sb.fail($sformatf("%s: after merge %0d the probe gives combined %0d delta %0d, %s %0d %0d",
                          what, x, combined, delta, "the case", hand_comb[x],
                          hand_cost[x] - hand_cost0));
    end
    if ((p.situations & want) != want)
      sb.fail($sformatf("%s: situations %h lack %h", what, p.situations, want));
    return p.situations;
  endfunction

  // Status, scored and correction of a packet against the case's outcome after a merge, or
  // OSD-0 for merge -1
  task hand_expect(lbo_tb_frame f, int merge, string what);
    logic [63:0] h;
    int          status;
    if (!sb.header_of.exists(f.job_id)) begin
      sb.fail($sformatf("%s: job %0d has no packet", what, f.job_id));
      return;
    end
    h = sb.header_of[f.job_id];
    if (!hand_consistent) status = 5;
    else if (merge < 0) status = 3;
    else if (merge == hand_groups - 1) status = 1;
    else status = 2;
    if (hdr_status(h) != status)
      sb.fail($sformatf("%s: status %0d, the specification gives %0d", what, hdr_status(h),
                        status));
    if (!hand_consistent || merge < 0) return;
    if (hdr_scored(h) != hand_scored[merge])
      sb.fail($sformatf("%s: scored %0d, the specification gives %0d", what, hdr_scored(h),
                        hand_scored[merge]));
    if (correction_sent(f) != hand_e[merge])
      sb.fail($sformatf("%s: correction %h, the specification gives %h", what,
                        correction_sent(f), hand_e[merge]));
  endtask

  // One complete decode of a named syndrome of the hand case on the active hand bank
  task hand_decode(string syn_name, int want = 0);
    lbo_tb_frame         f;
    bit          [2047:0] values;
    string               what;
    if (aborted) return;
    what = {hand_name, " ", syn_name};
    hand_read(hand_name, syn_name);
    if (aborted) return;
    values = soft_values(hand_code, hand_s, '0, 1, 127);
    f = cluster_frame(hand_bank, hand_code, hand_s, values, hand_map);
    lbo_model_set_soft(values);
    void'(hand_probe(hand_bank, what, want));
    send(f);
    drain();
    expect_headers(f, 1, what);
    hand_expect(f, hand_groups - 1, what);
  endtask

  // Merge x of a cluster bank, from the decision beat with both engines free
  function int rel_cluster_merge(lbo_tb_case c, int group);
    return rel_osd0(c) + 15 + group;
  endfunction

  // SEARCH ON THE BUILD'S CODES
  // A syndrome, with soft values on a soft bank, whose sweep on the bank improves a cluster
  // and ends with the result wanted (1 the combination, 0 the OSD-CS best, -1 either) and the
  // situations given. The map, when not zero, is the frame's erasure map.
  function bit find_cluster(int bank, lbo_tb_case c, int want_combined, int want,
                            output bit [255:0] s, output bit [2047:0] values,
                            input bit [4095:0] map = '0, input int tries_max = 600);
    cluster_probe_t p;
    values = '0;
    for (int tries = 0; tries < tries_max; tries++) begin
      s = c.syndrome_of(c.random_error(2 + tries % (c.n / 3 + 1)));
      if (s == '0) continue;
      if (sb.soft_on[bank]) begin
        values = soft_values(c, s, random_checks(c, tries % 3), 1, 128, 1, 12);
        lbo_model_set_soft(values);
      end
      lbo_model_set_erase(map);
      if (probe_cluster(bank, s, p) != 1) continue;
      if ((want_combined >= 0 && p.combined != want_combined) || (p.situations & want) != want ||
          p.improved == 0)
        continue;
      $display("FOUND bank %0d: k* %0d K* %0d clusters %0d improved %0d combined %0d",
               bank, p.kstar, p.kstar_np, p.clusters, p.improved, p.combined);
      $display("FOUND bank %0d: weight %0d deltas %0d %0d situations %h", bank, p.comb_weight,
               p.delta_cs, p.delta_comb, p.situations);
      return 1;
    end
    return 0;
  endfunction

  function lbo_tb_frame cluster_frame(int bank, lbo_tb_case c, bit [255:0] s,
                                      bit [2047:0] values, bit [4095:0] map);
    lbo_tb_frame f;
    f = sb.soft_on[bank] ? soft_frame(c, values) : make_frame(c, s);
    if (sb.erase_on[bank]) begin
      f.erase_map = map;
      f.map_beats = c.correction_beats();
    end
    return f;
  endfunction

  // Frames that improve a cluster on the bank, each decoded in full and then cut one cycle
  // after its first merge. The regions of the build's codes are rarely split, so the
  // combination itself is left to the hand cases.
  task decode_found(int bank, lbo_tb_case c, int frames, string what, bit with_map = 0);
    cluster_probe_t p;
    int             combined_seen;
    int             extra;
    extra = extra_beats(c, sb.soft_on[bank], sb.erase_on[bank]);
    combined_seen = 0;
    for (int k = 0; k < frames; k++) begin
      bit          [255:0] s;
      bit          [2047:0] values;
      bit          [4095:0] map;
      lbo_tb_frame         f;
      int                  want;
      want = (k % 2 == 0) ? -1 : 0;
      map  = with_map ? c.random_error($urandom_range(1, c.n / 8 + 1)) : '0;
      if (!find_cluster(bank, c, want, 0, s, values, map)) begin
        sb.fail($sformatf("%s: no frame found that improves a cluster%s", what,
                          want == 0 ? " and releases the OSD-CS best" : ""));
        continue;
      end
      lbo_model_set_erase(map);
      if (sb.soft_on[bank]) lbo_model_set_soft(values);
      combined_seen += (probe_cluster(bank, s, p) == 1 && p.combined == 1);
      wr(REG_DELAY, delay_full_bank(c, bank) + extra, OKAY);
      f = cluster_frame(bank, c, s, values, map);
      send(f);
      drain();
      expect_headers(f, 1, what);
      expect_sweep(f, 1, cs_candidates(c), what);

      wr(REG_DELAY, delay_for_cutoff(c, rel_cluster_merge(c, 0) + 1) + extra, OKAY);
      f = cluster_frame(bank, c, s, values, map);
      send(f);
      drain();
      expect_sweep(f, 2, 1 + ((c.n - c.rank < 8) ? c.n - c.rank : 8),
                   {what, ", cut after the first merge"});
    end
    measure({what, "_combination_frames"}, combined_seen);
  endtask

  // TWO CLUSTERS
  task test_cluster_two();
    hand_run("cl_two", "two_chains", CL_MULTI);
    hand_decode("one_chain");
    hand_run("cl_two_single", "two_triangles", CL_MULTI);
    expect_count("packets", sb.packets, 3);
  endtask

  // MORE THAN EIGHT COMPONENTS, AND IDS FREED BY MERGES
  task test_cluster_many();
    hand_run("cl_many", "eleven_components", CL_SHARED | CL_MULTI);
    hand_decode("last_three", CL_SHARED);
    hand_run("cl_reuse", "freed_ids", CL_MERGE | CL_MULTI);
    hand_run("cl_free_next", "freed_then_taken", CL_MERGE | CL_SHARED | CL_MULTI);

    // Eight clusters of two flips each fill the record's 16 columns
    hand_run("cl_sixteen", "sixteen_flips", CL_SHARED | CL_MULTI);
    if (aborted) return;
    if (hand_comb_weight != lbo_pkg::REC_FLIPS_MAX)
      sb.fail("sixteen_flips: the combination no longer fills the record");
  endtask

  // A LATER REGION COLUMN MERGES TWO CLUSTERS
  task test_cluster_merge();
    hand_run("cl_merge", "joined", CL_MERGE | CL_MULTI);
    hand_decode("joined_bridge", CL_MERGE | CL_MULTI);
  endtask

  // COLUMNS AFTER K* THAT WOULD JOIN TWO CLUSTERS
  task test_cluster_past_kstar();
    hand_run("cl_past_kstar", "six_checks", CL_PAST_JOIN | CL_MULTI);
  endtask

  // WEIGHT-2 PAIRS ACROSS CLUSTERS
  task test_cluster_split_pairs();
    hand_run("cl_split", "three_and_copy", CL_CROSS_PAIR | CL_CROSS_BELOW | CL_MULTI);
    hand_decode("two_and_copy", CL_CROSS_PAIR | CL_CROSS_BELOW);
  endtask

  // A FLIP PAST THE REGION
  task test_cluster_vs_cs();
    hand_run("cl_vs_cs", "past_region", CL_CS_OUTSIDE | CL_CS_KEPT);
  endtask

  // TIES INSIDE A CLUSTER, AND BETWEEN THE COMBINATION AND THE OSD-CS BEST
  task test_cluster_ties();
    hand_run("cl_tie_cluster", "tie_in_cluster", CL_TIE | CL_MULTI);
    hand_run("cl_tie_groups", "tie_across_groups", CL_TIE | CL_MULTI);
    hand_run("cl_tie_cs", "tie_with_cs", CL_CS_OUTSIDE | CL_CS_KEPT);
    if (aborted) return;
    if (hand_cost[hand_groups-1] - hand_cost0 != -6)
      sb.fail("tie_with_cs: the case no longer ties at a cost change of -6");
  endtask

  // CUTOFFS BETWEEN MERGES
  // Group 0 improves cluster 0, group 1 cluster 2, so the result changes from the OSD-CS
  // best to the combination and back to an equal OSD-CS best at group 2.
  task test_cluster_cutoff();
    lbo_tb_case  c;
    lbo_tb_frame f;
    int          full;
    hand_use("cl_cutoff", c);
    if (aborted) return;
    full = delay_full_bank(c, hand_bank);
    hand_read("cl_cutoff", "staggered");
    if (aborted) return;
    void'(hand_probe(hand_bank, "staggered", 0));
    if (hand_comb[0] || !hand_comb[1] || hand_comb[2])
      sb.fail("staggered: the case no longer changes result at merges 1 and 2");
    for (int x = 0; x < 4; x++) begin
      send_cut(c, hand_s, rel_cluster_merge(c, x));
      f = last_frame;
      drain();
      hand_expect(f, x - 1, $sformatf("cutoff on merge %0d", x));
      send_cut(c, hand_s, rel_cluster_merge(c, x) + 1);
      f = last_frame;
      drain();
      hand_expect(f, x, $sformatf("cutoff after merge %0d", x));
    end

    // The last merge, on it and after it
    send_cut(c, hand_s, rel_cluster_merge(c, hand_groups - 1));
    f = last_frame;
    drain();
    hand_expect(f, hand_groups - 2, "cutoff on the last merge");
    send_cut(c, hand_s, rel_cluster_merge(c, hand_groups - 1) + 1);
    f = last_frame;
    drain();
    hand_expect(f, hand_groups - 1, "cutoff after the last merge");
    wr(REG_DELAY, full, OKAY);
    waiting_sweep(c, full);
    abort_sweep();
  endtask

  // A job cut off while its elimination and labelling run, with a second job right behind it
  // whose OSD starts in the cycle after the cutoff. The second job must label its own region
  // from its first column.
  task abort_sweep();
    lbo_tb_case  c;
    lbo_tb_frame first;
    lbo_tb_frame second;
    int          full;
    int          depths[$];
    hand_use("cl_sixteen", c);
    if (aborted) return;
    full = delay_full_bank(c, hand_bank);
    hand_read("cl_sixteen", "sixteen_flips");
    if (aborted) return;
    depths = '{0, 1, 2, 3, 5, 8, 13, 21, 30, c.n + 4};
    foreach (depths[k]) begin
      send_cut(c, hand_s, rel_osd0(c) - 16 - depths[k]);
      first = last_frame;
      wr(REG_DELAY, 2 * full, OKAY);
      second = make_frame(c, hand_s);
      send(second);
      drain();
      expect_status(first, 4, $sformatf("cut %0d cycles before the end of elimination",
                                        depths[k]));
      hand_expect(second, hand_groups - 1, $sformatf("job after one cut %0d cycles early",
                                                     depths[k]));
    end

    // The same with a software flush in the elimination instead of a cutoff
    foreach (depths[k]) begin
      wr(REG_DELAY, full, OKAY);
      first = make_frame(c, hand_s);
      send(first);
      wait_until(first.t_last + longint'(rel_osd0(c) - 16 - depths[k]));
      wr(REG_CTRL, 32'h3, OKAY);
      second = make_frame(c, hand_s);
      send(second);
      drain();
      expect_headers(first, 0, "flushed in its elimination");
      hand_expect(second, hand_groups - 1, $sformatf("job after a flush %0d cycles early",
                                                     depths[k]));
      check_records();
    end
    expect_count("flushed jobs", sb.flushed, depths.size());
  endtask

  // A second job whose OSD waits for the engine, which the first job's cluster sweep holds
  // until E0 + 15 + G. The second job's cutoff is swept across its own first merges, so an
  // engine freed two cycles early or late changes its result.
  task waiting_sweep(lbo_tb_case c, int full);
    lbo_tb_frame first;
    lbo_tb_frame second;
    int          gap;
    int          wait_rel;
    int          statuses[6];
    wr(REG_DELAY, full, OKAY);
    first = make_frame(c, hand_s);
    send(first);
    wr(REG_DELAY, full, OKAY);
    second = make_frame(c, hand_s);
    send(second);
    drain();
    gap = int'(second.t_last - first.t_last);
    measure("second_frame_gap", gap);

    // First merge of the second job, relative to its decision beat, when it waits
    wait_rel = rel_osd0(c) + 15 + hand_groups + e0_lead(c.n) + 15 - gap;
    if (wait_rel < rel_cluster_merge(c, 0))
      sb.fail($sformatf("the second job does not wait for the OSD engine (gap %0d)", gap));
    foreach (statuses[k]) statuses[k] = 0;
    for (int offset = -4; offset <= 12; offset++) begin
      int delay;
      wr(REG_DELAY, full, OKAY);
      first = make_frame(c, hand_s);
      send(first);
      delay = delay_for_cutoff(c, wait_rel + offset);
      wr(REG_DELAY, delay, OKAY);
      second = make_frame(c, hand_s);
      send(second);
      drain();
      if (int'(second.t_last - first.t_last) != gap)
        sb.note($sformatf("frame gap %0d instead of %0d", second.t_last - first.t_last, gap));
      if (sb.header_of.exists(second.job_id))
        statuses[hdr_status(sb.header_of[second.job_id])]++;
    end
    wr(REG_DELAY, full, OKAY);
    measure("waiting_osd0_results", statuses[3]);
    measure("waiting_partial_results", statuses[2]);
    if (statuses[3] == 0 || statuses[2] == 0)
      sb.fail($sformatf("waiting job: %0d OSD-0 and %0d partial results, both expected",
                        statuses[3], statuses[2]));
  endtask

  // EMPTY REGION, INCONSISTENT SYNDROME, LAMBDA ABOVE K*, CLUSTER WITH OSD_E
  task test_cluster_edges();
    lbo_tb_frame f;
    hand_run("cl_edges", "zero", CL_EMPTY);
    if (aborted) return;
    if (hand_kstar != 0) sb.fail("zero: the case no longer has an empty region");
    hand_decode("one_np");
    if (hand_code.lambda <= hand_kstar_np) sb.fail("one_np: lambda is not above K*");
    hand_decode("inconsistent");
    hand_decode("all_region");

    // BP converges at check pass 0 on the syndrome of the negative prior, as without CLUSTER
    f = make_frame(hand_code, 256'h3);
    send(f);
    drain();
    expect_status(f, 0, "syndrome of the prior's hard decision");

    // CLUSTER with OSD_E is refused and the bank keeps its PARAM3
    write_params3_fields(1 - hand_bank, 0, 1, 2, 1, 1, SLVERR);
    write_params3_fields(1 - hand_bank, 0, 0, 0, 1, 1, OKAY);
    write_params3_fields(1 - hand_bank, 0, 1, 0, 1, 1, SLVERR);
    if (!sb.cluster_on[1-hand_bank] || sb.osd_e_on[1-hand_bank])
      sb.fail("PARAM3 changed after a refused write");
    expect_count("PARAM3 refusals", sb.params3_refused, 2);
  endtask

  // The build's code in bank 1 with CLUSTER and the modes given, active and enabled
  task cluster_bank_up(string case_name, output lbo_tb_case c, input bit with_soft = 0,
                       input bit erase = 0, input int layer_count = 1);
    load_case(1, case_name, c);
    if (aborted) return;
    if (erase) write_params2(1, 1, 0, 0);
    cluster_modes(1, c, 1, layer_count, with_soft);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 1, OKAY);
  endtask

  // Four frames found through the probe on the build's code
  task found_frames(string what, bit with_soft = 0, bit erase = 0, int layer_count = 1);
    lbo_tb_case c;
    cluster_bank_up(default_case(), c, with_soft, erase, layer_count);
    if (aborted) return;
    hand_bank = 1;
    decode_found(1, c, 4, what, erase);
  endtask

  // SOFT FRAMES
  // The build's code with SOFT and CLUSTER set, frames found through the probe, then hand
  // cases. Their messages are zero, so their soft frames take no flips.
  task test_cluster_soft();
    found_frames("soft", 1);
    if (aborted) return;
    hand_run("cl_two", "two_chains", CL_MULTI, 1, 1);
    hand_run("cl_many", "eleven_components", CL_SHARED | CL_MULTI, 1, 1);
  endtask

  // A LAYERED BANK IN CLUSTER MODE
  // Frames found through the probe, then a hand case on three layers, whose messages are
  // zero, so it decodes as when flooding.
  task test_cluster_layered();
    found_frames("layered", 0, 0, 4);
    if (aborted) return;
    hand_run("cl_two", "two_chains", CL_MULTI, 3);
  endtask

  // ERASURE MAPS
  // Frames found through the probe on the build's code, then a hand case whose map moves a
  // column from the front of the sorted order to its end, and so lengthens the region.
  task test_cluster_erase();
    found_frames("erase", 0, 1);
    if (aborted) return;
    hand_run("cl_erase", "tail_first", CL_CS_KEPT, 1, 0, 1, 100);
    hand_decode("tail_erased", CL_MULTI);
    hand_decode("pivot_erased", CL_CS_KEPT);
  endtask

  // UNCORRECTABLE ERRORS IN THE DENSE IMAGE OF A CLUSTER BANK
  // An injected error is stored before the job, so the load sees it ahead of the labelling
  // and the job takes the act of the load. A single error in a region column is read by
  // both and counts once.
  task test_cluster_ue();
    lbo_tb_case  c;
    lbo_tb_frame f;
    int          region_column;
    int          past_column;
    hand_use("cl_split", c);
    if (aborted) return;
    hand_read("cl_split", "three_and_copy");
    if (aborted) return;
    void'(hand_probe(hand_bank, "three_and_copy", CL_MULTI));
    region_column = 4;  // the second pivot of the second triangle
    past_column   = 10;  // the cheaper copy of the tail, after the region

    // Double error in a region column
    inject_aside_bank(c, RAM_DENSE, region_column, 0, 3, 20);
    f = make_frame(c, hand_s);
    send(f);
    drain();
    expect_mem("double error in a region column", 1, 0, 1);
    expect_headers(f, 1, "double error in a region column");
    expect_status(f, 4, "double error in a region column");

    // The same job cut off at E0, where the act would be: dropped, so nothing is counted
    send_cut(c, hand_s, rel_osd0(c));
    f = last_frame;
    drain();
    expect_mem("double error, cut off at E0", 1, 0, 1);
    expect_status(f, 4, "double error, cut off at E0");
    wr(REG_DELAY, delay_full_bank(c, hand_bank), OKAY);

    // Single error in the same column, corrected
    rewrite_aside_bank(c, RAM_DENSE, region_column, 0);
    inject_aside_bank(c, RAM_DENSE, region_column, 0, 7);
    f = make_frame(c, hand_s);
    send(f);
    drain();
    expect_mem("single error in a region column", 1, 1, 1);
    hand_expect(f, hand_groups - 1, "single error in a region column");
    check_mem_regs();

    // Double error past the region
    rewrite_aside_bank(c, RAM_DENSE, region_column, 0);
    inject_aside_bank(c, RAM_DENSE, past_column, 0, 1, 2);
    f = make_frame(c, hand_s);
    send(f);
    drain();
    expect_mem("double error past the region", 2, 1, 2);
    expect_status(f, 4, "double error past the region");
    rewrite_aside_bank(c, RAM_DENSE, past_column, 0);
    f = make_frame(c, hand_s);
    send(f);
    drain();
    hand_expect(f, hand_groups - 1, "after the rewrite");
    check_mem_regs();
    cluster_cstore_ue();
  endtask

  // A column-store UE on word 1 stops the sweep before merge 1, and the record keeps the
  // result of merge 0, which on this case is the combination of eight clusters.
  task cluster_cstore_ue();
    lbo_tb_case      c;
    lbo_tb_frame     f;
    int              lag;
    longint unsigned w0;
    longint unsigned w1;
    hand_use("cl_sixteen", c);
    if (aborted) return;
    hand_read("cl_sixteen", "sixteen_flips");
    if (aborted) return;
    if (!hand_comb[0]) sb.fail("sixteen_flips: merge 0 no longer gives the combination");
    measure_write_lag(lag);
    f = make_frame(c, hand_s);
    send(f);
    w0 = lbo_model_cstore_write(0);
    w1 = lbo_model_cstore_write(1);
    if (w0 == 0 || w1 <= w0) sb.fail("no window between the column-store writes");
    else inject_at(w1 - 1, lag, inject_value(RAM_CSTORE, 0, 0, 0, 1));
    drain();
    expect_headers(f, 1, "column-store UE on word 1");
    hand_expect(f, 0, "column-store UE on word 1");
    if (sb.header_of.exists(f.job_id) && !hdr_mem(sb.header_of[f.job_id]))
      sb.fail("column-store UE on word 1: the header's memory flag is clear");
    check_mem_regs();
  endtask

  task expect_status(lbo_tb_frame f, int status, string what);
    if (sb.header_of.exists(f.job_id) && hdr_status(sb.header_of[f.job_id]) != status)
      sb.fail($sformatf("%s: status %0d, the specification gives %0d", what,
                        hdr_status(sb.header_of[f.job_id]), status));
  endtask

  // Injects into the active hand bank with the other bank selected for the write
  task inject_aside_bank(lbo_tb_case c, int ram, int word, int chunk, int bit0, int bit1 = -1);
    use_bank(1 - hand_bank);
    inject_word(c, hand_bank, ram, word, chunk, bit0, bit1);
    use_bank(hand_bank);
  endtask

  task rewrite_aside_bank(lbo_tb_case c, int ram, int word, int chunk);
    use_bank(1 - hand_bank);
    rewrite_unit(c, hand_bank, ram, word, chunk);
    use_bank(hand_bank);
  endtask

  // BANK SWITCH BETWEEN AN OSD-CS BANK AND A CLUSTER BANK, WITH A JOB IN FLIGHT
  // Both banks hold the same hand case, on which the combination and the OSD-CS best
  // differ, so each packet shows the mode of the bank it was bound to.
  task test_cluster_switch();
    lbo_tb_case  code[2];
    lbo_tb_frame sent[$];
    int          bound[$];
    int          full;
    int          from;
    lbo_tb_case  c;
    hand_use("cl_two", c, 0);
    if (aborted) return;
    code[hand_bank] = c;
    hand_use("cl_two", c, 1);
    if (aborted) return;
    code[hand_bank] = c;
    hand_read("cl_two", "two_chains");
    if (aborted) return;
    full = 2 * delay_full_bank(c, hand_bank);
    from = hand_bank;
    for (int round = 0; round < 4; round++) begin
      lbo_tb_frame first;
      lbo_tb_frame second;
      switch_round(code, from, full, 0, first, second, 1);
      sent.push_back(first);
      bound.push_back(from);
      sent.push_back(second);
      bound.push_back(1 - from);
      from = 1 - from;
    end
    foreach (sent[k]) begin
      bit [4095:0] e;
      expect_headers(sent[k], 1, $sformatf("switch frame %0d", k));
      if (sb.bank_of.exists(sent[k].job_id) && sb.bank_of[sent[k].job_id] != bound[k])
        sb.fail($sformatf("job %0d left with bank %0d, bound to %0d", sent[k].job_id,
                          sb.bank_of[sent[k].job_id], bound[k]));
      e = correction_sent(sent[k]);
      if (sb.cluster_on[bound[k]] != (e == hand_e[hand_groups-1]))
        sb.fail($sformatf("switch frame %0d on bank %0d: the correction is %s the combination",
                          k, bound[k], sb.cluster_on[bound[k]] ? "not" : ""));
    end
    expect_count("rejections", sb.rejected[3] + sb.rejected[5] + sb.rejected[6], 0);
    switch_waits(code);
  endtask

  // One switch with boundary b: a frame captured at b - 12 for the active bank, then one
  // captured at b + tc_offset for the other bank, sent send_after cycles after b. D cannot
  // change while a switch is pending, so each round writes it before its arm.
  task switch_round(lbo_tb_case code[2], int from, int delay, int tc_offset,
                    output lbo_tb_frame first, output lbo_tb_frame second,
                    input int send_after = 30);
    longint unsigned b;
    wr(REG_DELAY, delay, OKAY);
    b = now() + 300;
    wr(REG_SWITCH_LO, b[31:0], OKAY);
    wr(REG_SWITCH_HI, b[63:32], OKAY);
    wr(REG_SWITCH_ARM, 1, OKAY);
    wait_until(b - 2);
    first = switch_frame(code[from], from, hand_s, b - 12);
    send(first);
    wait_until(b + longint'(send_after));
    second = switch_frame(code[1-from], 1 - from, hand_s, b + longint'(tc_offset));
    send(second);
    drain();
  endtask

  // The second job of each round waits for the OSD engine, which the first job holds until
  // E0 + X + G with the X of the first job's bank (15 with CLUSTER, 13 without). The capture
  // time of the second job moves its cutoff across its first merges, in both directions.
  task switch_waits(lbo_tb_case code[2]);
    lbo_tb_frame first;
    lbo_tb_frame second;
    int          gap;
    int          lead;
    int          from;
    int          statuses[2][6];
    from = hand_bank;
    switch_round(code, from, 2 * delay_full_bank(code[0], 1), 14, first, second);
    gap  = int'(second.t_last - first.t_last);
    lead = int'(second.t_last - (second.capture - 14));
    measure("switch_frame_gap", gap);
    from = 1 - from;
    foreach (statuses[d, k]) statuses[d][k] = 0;
    for (int round = 0; round < 26; round++) begin
      int wait_rel;
      int offset;
      int x_first;
      int x_second;
      offset   = round / 2 - 4;
      x_first  = sb.cluster_on[from] ? 15 : 13;
      x_second = sb.cluster_on[1-from] ? 15 : 13;
      wait_rel = rel_osd0(code[from]) + x_first + groups(code[from]) + e0_lead(code[from].n) +
          x_second - gap;
      switch_round(code, from, lead - 5 + wait_rel, 14 + offset, first, second);
      if (sb.header_of.exists(second.job_id))
        statuses[sb.cluster_on[from]][hdr_status(sb.header_of[second.job_id])]++;
      if (sb.bank_of.exists(second.job_id) && sb.bank_of[second.job_id] != 1 - from)
        sb.fail($sformatf("job %0d left with bank %0d, bound to %0d", second.job_id,
                          sb.bank_of[second.job_id], 1 - from));
      from = 1 - from;
    end
    for (int d = 0; d < 2; d++) begin
      measure($sformatf("waits_after_%s_osd0", d ? "cluster" : "cs"), statuses[d][3]);
      measure($sformatf("waits_after_%s_partial", d ? "cluster" : "cs"), statuses[d][2]);
      if (statuses[d][3] == 0 || statuses[d][2] == 0)
        sb.fail($sformatf("waiting job after a %s job: %0d OSD-0 and %0d partial results",
                          d ? "cluster" : "OSD-CS", statuses[d][3], statuses[d][2]));
    end
  endtask

  // ONE FRAME PER 2,048 CYCLES IN CLUSTER MODE
  task test_rate_2048_cluster();
    lbo_tb_case c;
    int         jobs;
    cluster_bank_up(default_case(), c);
    if (aborted) return;
    wr(REG_DELAY, 3072, OKAY);
    frames_at_rate(c, 0, jobs);
    drain();
    expect_count("complete sweeps", sb.status_seen[1], jobs);
    expect_count("release error", sb.max_release_error, 0);
    measure("cluster_jobs", jobs);
  endtask

  // WORST CASE AT FULL SIZE IN CLUSTER MODE
  // The last merge comes two cycles after that of OSD-CS. Complete with the cutoff one cycle
  // after it, partial on it, and complete at D = 3,072.
  task test_full_latency_cluster();
    lbo_tb_case         c;
    bit         [255:0] hard;
    bit         [2047:0] values;
    int                 last_merge;
    if (lbo_pkg::N_OSD != 512) begin
      sb.fail("full_latency_cluster needs the full build");
      aborted = 1;
      return;
    end
    cluster_bank_up("qc256", c);
    if (aborted) return;
    if (c.iters != 32 || c.lambda != 16) sb.fail("qc256 is not set to 32 iterations and lambda 16");
    if (find_cluster(1, c, 1, CL_MULTI, hard, values, '0, 200)) measure("combination_frames", 3);
    else hard = hard_syndrome(1, c);
    last_merge = rel_complete_bank(c, 1);
    if (last_merge != rel_cluster_merge(c, groups(c) - 1))
      sb.fail("the last merge of the helpers and of the specification differ");
    last_merge_frames(c, hard, last_merge, 3072);
    expect_count("accepted", sb.accepted, 3);
    measure("last_beat_to_ready_cycles", last_merge);
    measure("over_osd_cs_cycles", last_merge - rel_complete(c));
    measure("min_r_minus_tl_complete", last_merge + 9);
    if (last_merge - rel_complete(c) != 2)
      sb.fail($sformatf("cluster mode ends %0d cycles after OSD-CS, the specification gives 2",
                        last_merge - rel_complete(c)));
    if (last_merge + 9 > 3072 - 4 - c.syndrome_beats())
      sb.fail($sformatf("worst-case latency %0d does not fit D = 3072", last_merge + 9));
  endtask

  // Frames cut off one cycle after the last merge and on it, then one at D: two complete
  // sweeps and a partial one
  task last_merge_frames(lbo_tb_case c, bit [255:0] s, int last_merge, int delay);
    send_cut(c, s, last_merge + 1);
    drain();
    send_cut(c, s, last_merge);
    drain();
    send_d(c, s, delay);
    drain();
    expect_count("complete sweeps", sb.status_seen[1], 2);
    expect_count("partial sweeps", sb.status_seen[2], 1);
    expect_count("release error", sb.max_release_error, 0);
  endtask

  // A frame with the kind bits of a soft bank with ERASE set and a body of the beats given
  function lbo_tb_frame overlong_frame(lbo_tb_case c, bit [255:0] s, int body_beats);
    lbo_tb_frame f;
    f             = make_frame(c, s);
    f.beats       = body_beats;
    f.kind_forced = 1;
    f.kind_soft   = 1;
    f.kind_map    = 1;
    return f;
  endfunction

  // FRAMES FAR PAST THE LONGEST FRAME
  // Lengths just past each power of two up to 2^16 beats, so that a beat counter of any
  // width up to 16 bits saturates. Each frame must be rejected once, and the next frame
  // must be framed from its own header.
  task test_frame_overlong();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    bit          [255:0] hard;
    bit          [2047:0] values;
    int                  longest;
    int                  lengths[$];
    int                  expected;
    longest = lbo_pkg::SOFT_BEATS_MAX + lbo_pkg::ERASE_BEATS_MAX;
    for (int w = 6; w <= 12; w++) lengths.push_back((1 << w) + longest + 1);
    lengths.push_back((1 << 16) + longest + 1);
    load_case(1, default_case(), c);
    if (aborted) return;
    write_params2(1, 1, 0, 0);
    write_params3_fields(1, 1, 0, 0, 1, 1);
    wr(REG_DELAY, delay_full_bank(c, 1) + c.soft_beats() + c.correction_beats(), OKAY);
    hard = hard_syndrome(1, c);

    // Disabled
    foreach (lengths[k]) send(overlong_frame(c, hard, lengths[k]));
    cycles(20);
    expect_count("disabled rejections", sb.rejected[1], lengths.size());
    check_records();

    // Enabled, bank 1 valid: decided at the expected last beat, the rest dropped
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 1, OKAY);
    expected = c.soft_beats() + c.correction_beats();
    foreach (lengths[k]) begin
      send(overlong_frame(c, hard, lengths[k] + expected));
      values = soft_values(c, hard, '0, 20, 60);
      f = soft_map_frame(c, values, c.random_error(2));
      send(f);
      drain();
      expect_headers(f, 1, $sformatf("frame after one of %0d beats", lengths[k] + expected));
    end
    expect_count("framing rejections", sb.rejected[3], lengths.size());
    measure("longest_frame_beats", lengths[$] + expected);
  endtask
