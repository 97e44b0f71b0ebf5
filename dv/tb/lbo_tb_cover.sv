// Cover points of the test plan, sampled from the ports and the scoreboard.
module lbo_tb_cover
  import lbo_tb_pkg::*;
(
    input logic   clk,
    lbo_tb_mon_if mon
);

  // The scoreboard handles a port cycle at the rising edge, so its state and the
  // clocking block's samples of that cycle are both settled at the falling edge.

  typedef enum int {
    RACE_NONE,
    RACE_CONVERGENCE,
    RACE_HANDOVER,
    RACE_ENGINE_FINISH
  } race_e;

  typedef enum int {
    PHASE_BP,
    PHASE_OSD,
    PHASE_SWEEP,
    PHASE_COMPLETE
  } phase_e;

  typedef struct {
    race_e  race;
    phase_e phase;
    bit     alone;
    bit     long_sort;  // N > N_OSD, cutoff inside the sort
  } job_info_t;

  lbo_tb_scoreboard sb;
  job_info_t        info         [int unsigned];

  // EVENTS OF THE CYCLE, SET AT THE FALLING EDGE
  logic [5:0] released_status = '0;
  logic [7:1] rejected_reason = '0;
  logic       flush_time_step = '0;
  logic       flush_software = '0;
  logic       lost_header = '0;
  logic       lost_first_data = '0;
  logic       lost_last = '0;
  logic       cut_on_convergence = '0;
  logic       cut_on_handover = '0;
  logic       cut_on_engine_finish = '0;
  logic       cut_in_bp = '0;
  logic       cut_in_osd = '0;
  logic       cut_in_sweep = '0;
  logic       cut_after_sweep = '0;
  logic       converged_last_iteration = '0;
  logic       rank_below_m = '0;
  logic       lambda_above_k = '0;
  logic       zero_syndrome = '0;
  logic       flat_priors = '0;
  logic       d_below_worst = '0;
  logic       both_slots = '0;
  logic       both_banks = '0;
  logic       arm_in_flight = '0;
  logic       step_before_header = '0;
  logic       step_after_header = '0;
  logic       step_while_pending = '0;
  logic       flush_after_header = '0;
  logic       step_on_header = '0;
  logic       step_on_data_beat = '0;
  logic       step_on_cutoff = '0;
  logic       step_onto_r_minus_1 = '0;
  logic       step_late = '0;
  logic       flush_on_header = '0;
  logic       mem_flag_bp = '0;
  logic       mem_flag_osd = '0;
  logic       mem_adj_void = '0;
  logic       erase_admitted = '0;
  logic       erase_osd = '0;
  logic       erase_converged_iter0 = '0;
  logic       erase_fallback_iter0 = '0;
  logic       erase_all_columns = '0;
  logic       erase_map_above_n = '0;
  logic       erase_map_on_plain = '0;
  logic       erase_map_missing = '0;
  logic       erase_reject_busy = '0;
  logic       erase_reject_late = '0;
  logic       erase_plain_in_flight = '0;
  logic       asched_job = '0;
  logic       alpha_slverr = '0;
  logic       params2_locked = '0;
  logic [5:0] soft_status = '0;
  logic       soft_flips_bp = '0;
  logic       soft_flips_osd = '0;
  logic [3:0][3:0] kind_refused = '0;  // bank kind by frame kind, {map, soft} each
  logic [4:0] osde_order = '0;
  logic       osde_empty = '0;
  logic [4:1] osde_winner = '0;
  logic [4:1] osde_cut = '0;
  logic [8:2] layered_g = '0;
  logic       layered_empty_pass = '0;
  logic       layered_converged_late_layer = '0;
  logic       layered_last_pass = '0;
  logic       layered_cutoff = '0;
  logic       param4_slverr = '0;
  logic       param3_cluster_slverr = '0;
  logic       cluster_empty_region = '0;
  logic       cluster_shared_id = '0;
  logic       cluster_combined = '0;
  logic       cluster_cs_kept = '0;
  logic       cluster_label_ue = '0;
  logic       large_osd = '0;
  logic       large_span_h_only = '0;
  logic       large_sort_tie = '0;
  logic       large_cut_in_sort = '0;
  logic       schedule_l_max = '0;
  logic       erase_max_beats = '0;
  logic       packet_max_beats = '0;

  // HISTORY
  longint unsigned cycle = 0;
  longint unsigned last_header_cycle = 0;
  int              hold_after_header = 0;  // packet and H.e check of the last release
  bit              header_seen = 0;
  int              prev_rejected[10] = '{default: 0};
  int              prev_accepted = 0;
  int              prev_flushed = 0;
  int              prev_time_steps = 0;
  bit              prev_pending = 0;
  int              prev_step_lates = 0;
  int              prev_header_flushes = 0;
  int              prev_erase_rejected[10] = '{default: 0};
  int              prev_map_above_n = 0;
  int              prev_map_on_plain = 0;
  int              prev_map_missing = 0;
  int              prev_alpha_refused = 0;
  int              prev_locked_refusals = 0;
  int              prev_packets = 0;
  int              prev_kind_pairs[4][4] = '{default: 0};
  int              prev_params4_refused = 0;
  int              prev_cluster_refused = 0;

  // PHASE TIMES OF A JOB THAT FINDS BOTH ENGINES FREE, FROM ITS DECISION BEAT
  function automatic int check_pass_end(lbo_tb_case c, int k);
    return 3 + k * (2 * c.sched_len + 16) + c.sched_len + 8 - 1;
  endfunction

  function automatic int osd0_ready(lbo_tb_case c);
    return check_pass_end(c, c.iters) + 1 + e0_lead(c.n);
  endfunction

  function automatic int binomial(int n, int k);
    int value;
    if (k < 0 || k > n) return 0;
    value = 1;
    for (int i = 1; i <= k; i++) value = value * (n - k + i) / i;
    return value;
  endfunction

  // lambda' of a job with the rank given
  function automatic int sweep_lambda(lbo_tb_case c, int rank);
    return (c.lambda < osd_cols(c.n) - rank) ? c.lambda : osd_cols(c.n) - rank;
  endfunction

  // Last merge of the bank's sweep, or the completion of an empty exhaustive sweep
  function automatic int last_merge(lbo_tb_case c, int bank);
    int groups;
    if (!sb.osd_e_on[bank])
      return osd0_ready(c) + 12 + (osd_cols(c.n) - c.rank + 7) / 8 + 15 +
          (sb.cluster_on[bank] ? 2 : 0);
    groups = 0;
    for (int k = 1; k <= sb.order[bank]; k++)
      groups += (binomial(sweep_lambda(c, c.rank), k) + 7) / 8;
    return osd0_ready(c) + 12 + ((groups > 0) ? groups : 1);
  endfunction

  // Weight of the last group merged, from the candidates scored
  function automatic int cut_weight(lbo_tb_case c, int rank, int scored);
    int total;
    total = 1;
    for (int k = 1; k <= lbo_pkg::ORDER_MAX; k++) begin
      total += binomial(sweep_lambda(c, rank), k);
      if (scored <= total) return k;
    end
    return 0;
  endfunction

  // Non-pivot columns flipped by the correction of a hard job that has just left, from the
  // model's posteriors and the testbench's own elimination
  function automatic int winner_weight();
    lbo_tb_case c;
    int         post[4096];
    bit [4095:0] e0;
    bit [4095:0] e;
    bit [255:0] s;
    int         r;
    int         count;
    c = sb.code[sb.pkt_entry.bank];
    if (c == null || !sb.correction_of.exists(sb.pkt_job)) return 0;
    e = sb.correction_of[sb.pkt_job];
    s = '0;
    for (int i = 0; i < c.m; i++) s[i] = sb.pkt_entry.syndrome[i];
    lbo_model_set_erase(sb.pkt_entry.erase);
    if (!sb.posteriors(sb.pkt_entry.bank, s, c.iters, post)) return 0;
    if (!c.osd0(post, s, e0, r)) return 0;
    count = 0;
    foreach (c.nonpivot[k]) if (e[c.nonpivot[k]]) count++;
    return count;
  endfunction

  // Bits of the situations that the model's cluster probe reports
  localparam int CL_SHARED = 1 << 0;  // a component joined cluster 7 with every id live
  localparam int CL_CS_KEPT = 1 << 4;  // a cluster improved, yet the OSD-CS best won

  // LAYERED AND CLUSTER JOBS
  // The bank keeps its PARAM3 and PARAM4 while the job is bound, which lasts past its header.
  function automatic void layered_header(int bank, int status, int iter, lbo_tb_case c);
    int layer_count;
    layer_count = sb.layers[bank];
    if (layer_count < 2) return;
    layered_g[layer_count] = 1'b1;
    for (int k = 0; k < iter; k++)
    if (sb.layer_empty(bank, k % layer_count)) layered_empty_pass = 1'b1;
    layered_converged_late_layer = (status == 0) && (iter >= 1) && ((iter - 1) % layer_count != 0);
    layered_last_pass = (status == 0) && (iter == c.iters);
    layered_cutoff = (status == 4) && (iter >= 1);
  endfunction

  // The model's view of a complete cluster sweep of the job on the port
  function automatic void cluster_header(int bank, int status, logic [63:0] hdr, lbo_tb_case c);
    bit [255:0] s;
    int kstar, kstar_np, clusters, improved, combined, comb_weight;
    int cost_delta_cs, cost_delta_comb, situations;
    if (!sb.cluster_on[bank] || !sb.pkt_active || status != 1) return;
    cluster_label_ue = hdr_mem(hdr) != 0 && !sb.pkt_entry.window_job;
    s = '0;
    for (int i = 0; i < c.m; i++) s[i] = sb.pkt_entry.syndrome[i];
    lbo_model_set_erase(sb.pkt_entry.erase);
    lbo_model_set_soft(sb.pkt_entry.soft_values);
    if (lbo_model_probe_cluster(bank, s, kstar, kstar_np, clusters, improved, combined,
                                comb_weight, cost_delta_cs, cost_delta_comb, situations) != 1)
      return;
    cluster_empty_region = (kstar == 0);
    cluster_shared_id    = (situations & CL_SHARED) != 0;
    cluster_combined     = (combined != 0) && !hdr_mem(hdr);
    cluster_cs_kept      = (situations & CL_CS_KEPT) != 0;
  endfunction

  // LARGE BANKS
  function automatic int sort_bin_of(int post);
    int q;
    q = (post >= 0) ? post / 4 : -((-post + 3) / 4);
    if (q < -32) q = -32;
    if (q > 31) q = 31;
    return q + 32;
  endfunction

  // Equal bins on sorted positions N_OSD - 1 and N_OSD, from the model's posteriors after pass I
  function automatic bit tie_at_osd_edge(lbo_tb_case c, int bank);
    int         post[4096];
    int         ranked[$];
    bit [255:0] s;
    s = '0;
    for (int i = 0; i < c.m; i++) s[i] = sb.pkt_entry.syndrome[i];
    lbo_model_set_erase(sb.pkt_entry.erase);
    lbo_model_set_soft(sb.pkt_entry.soft_values);
    if (!sb.posteriors(bank, s, c.iters, post)) return 0;
    for (int j = 0; j < c.n; j++) ranked.push_back(sort_bin_of(post[j]));
    ranked.sort();
    return ranked[lbo_pkg::N_OSD-1] == ranked[lbo_pkg::N_OSD];
  endfunction

  function automatic bit in_span_of_h(lbo_tb_case c, bit [255:0] s);
    bit [255:0] basis[256];
    int         lead [256];
    int         count;
    count = 0;
    for (int j = 0; j < c.n; j++) void'(c.reduce_column(j, basis, lead, count));
    for (int b = 0; b < count; b++) if (s[lead[b]]) s ^= basis[b];
    return s == '0;
  endfunction

  // Released header of a job on a bank with N > N_OSD
  function automatic void large_header(int bank, int status, lbo_tb_case c);
    bit [255:0] s;
    if (c.n <= lbo_pkg::N_OSD || !sb.pkt_active) return;
    large_osd = status inside {1, 2, 3};
    if (status inside {1, 2, 3, 5}) large_sort_tie = tie_at_osd_edge(c, bank);

    // A hard job's s' is its syndrome.
    if (status == 5 && !sb.pkt_entry.soft_job) begin
      s = '0;
      for (int i = 0; i < c.m; i++) s[i] = sb.pkt_entry.syndrome[i];
      large_span_h_only = in_span_of_h(c, s);
    end
  endfunction

  // JOBS IN FLIGHT
  function automatic int unreleased(int skip_last);
    int count = 0;
    for (int k = 0; k < sb.jobs.size() - skip_last; k++) if (!sb.jobs[k].flushed) count++;
    return count;
  endfunction

  function automatic bit other_bank_unreleased(int bank);
    for (int k = 0; k < sb.jobs.size() - 1; k++)
    if (!sb.jobs[k].flushed && sb.jobs[k].bank != bank) return 1;
    return 0;
  endfunction

  // A job of the other bank in flight, one bank with ERASE set and the other without
  function automatic bit other_erase_kind_unreleased(lbo_tb_scoreboard::job_t job);
    for (int k = 0; k < sb.jobs.size() - 1; k++)
    if (!sb.jobs[k].flushed && sb.jobs[k].bank != job.bank &&
        sb.jobs[k].erase_bank != job.erase_bank)
      return 1;
    return 0;
  endfunction

  // ADMISSION
  function automatic void admit();
    lbo_tb_scoreboard::job_t job;
    lbo_tb_case              c;
    job_info_t               entry;
    int                      rel_cut;
    int                      conv;
    bit          [4095:0]    hd;
    bit          [40959:0]  post;
    job = sb.jobs[sb.jobs.size()-1];
    c   = sb.code[job.bank];
    if (c == null) return;

    // Cutoff R - 8 against the decision beat, whose time the scoreboard keeps as prev_time
    rel_cut = int'(job.release_time - 8 - sb.prev_time);
    lbo_model_set_erase(job.erase);
    lbo_model_set_soft(job.soft_values);
    conv = lbo_model_bp_trace(job.bank, job.syndrome, 0, hd, post);
    if (conv > c.iters) conv = -1;
    entry.alone = (unreleased(1) == 0);
    entry.race  = RACE_NONE;
    if (conv >= 0 && rel_cut == check_pass_end(c, conv)) entry.race = RACE_CONVERGENCE;
    if (conv < 0 && rel_cut == check_pass_end(c, c.iters) + 1) entry.race = RACE_HANDOVER;
    if (conv < 0 && rel_cut == last_merge(c, job.bank)) entry.race = RACE_ENGINE_FINISH;
    if (rel_cut <= check_pass_end(c, c.iters)) entry.phase = PHASE_BP;
    else if (rel_cut <= osd0_ready(c)) entry.phase = PHASE_OSD;
    else if (rel_cut <= last_merge(c, job.bank)) entry.phase = PHASE_SWEEP;
    else entry.phase = PHASE_COMPLETE;
    entry.long_sort = (conv < 0) && (c.n > lbo_pkg::N_OSD) &&
        (rel_cut > check_pass_end(c, c.iters) + 1) &&
        (rel_cut < check_pass_end(c, c.iters) + 1 + sort_span(c.n) / 4 + lbo_pkg::SORT_FILL);
    info[job.job_id] = entry;

    d_below_worst = (rel_cut <= last_merge(c, job.bank));
    both_slots    = !entry.alone;
    both_banks    = other_bank_unreleased(job.bank);
    erase_admitted        = job.erase_bank;
    erase_plain_in_flight = other_erase_kind_unreleased(job);
    erase_max_beats       = job.erase_bank && (c.correction_beats() == (lbo_pkg::N_MAX + 63) / 64);
  endfunction

  // CORRECTION HEADER
  function automatic void release_header(logic [63:0] hdr);
    lbo_tb_case         c;
    bit         [255:0] mask;
    int                 status;
    int                 iter;
    int                 rank;
    int                 scored;
    int                 bank;
    int unsigned        job_id;
    status = hdr_status(hdr);
    iter   = hdr_iters(hdr);
    rank   = hdr_rank(hdr);
    scored = hdr_scored(hdr);
    bank   = hdr_bank(hdr);
    job_id = hdr_job(hdr);
    c      = sb.code[bank];
    if (status < 6) released_status[status] = 1'b1;
    if (status < 6 && sb.pkt_active && sb.pkt_entry.soft_job) soft_status[status] = 1'b1;
    if (c == null) return;

    // Exhaustive sweep, with the bank's PARAM3, which cannot change while a job is bound to it
    if (sb.osd_e_on[bank] && status inside {1, 2, 3} && sb.order[bank] <= lbo_pkg::ORDER_MAX)
      osde_order[sb.order[bank]] = 1'b1;
    osde_empty = sb.osd_e_on[bank] && (status == 1) && (scored == 1);
    if (sb.osd_e_on[bank] && status == 2 && cut_weight(c, rank, scored) > 0)
      osde_cut[cut_weight(c, rank, scored)] = 1'b1;
    layered_header(bank, status, iter, c);
    cluster_header(bank, status, hdr, c);
    large_header(bank, status, c);
    schedule_l_max = (c.sched_len == lbo_pkg::L_MAX) && (iter >= 1);
    mask = '0;
    for (int i = 0; i < c.m; i++) mask[i] = 1'b1;
    converged_last_iteration = (status == 0) && (iter == c.iters);
    rank_below_m             = (status inside {1, 2, 3, 5}) && (rank < c.m);
    lambda_above_k           = (status inside {1, 2, 3}) && (c.lambda > osd_cols(c.n) - rank);
    zero_syndrome            = sb.pkt_active && ((sb.pkt_entry.syndrome & mask) == '0);
    flat_priors              = (status inside {1, 2, 3});
    if (sb.pkt_active && sb.pkt_entry.erase_bank) begin
      erase_osd             = (status inside {1, 2, 3}) && (sb.pkt_entry.erase != '0);
      erase_converged_iter0 = (status == 0) && (iter == 0) && (sb.pkt_entry.erase != '0);
      erase_fallback_iter0  = (status == 4) && (iter == 0) && (sb.pkt_entry.erase != '0);
      erase_all_columns     = 1;
      for (int j = 0; j < c.n; j++) if (!sb.pkt_entry.erase[j]) erase_all_columns = 0;
    end
    asched_job = sb.pkt_active && sb.pkt_entry.asched && iter > 0;
    for (int j = 1; j < c.n; j++) if (c.prior[j] != c.prior[0]) flat_priors = 0;

    // Cutoff position of a job that found both engines free
    if (info.exists(job_id)) begin
      job_info_t entry;
      entry = info[job_id];
      info.delete(job_id);
      if (entry.alone) begin
        cut_on_convergence   = (entry.race == RACE_CONVERGENCE);
        cut_on_handover      = (entry.race == RACE_HANDOVER);
        cut_on_engine_finish = (entry.race == RACE_ENGINE_FINISH) && (status != 5);
        cut_in_bp            = (entry.phase == PHASE_BP);
        cut_in_osd           = (entry.phase == PHASE_OSD);
        cut_in_sweep         = (entry.phase == PHASE_SWEEP);
        cut_after_sweep      = (entry.phase == PHASE_COMPLETE);
        large_cut_in_sort    = entry.long_sort;
      end
    end
    header_seen       = 1;
    last_header_cycle = cycle;
    hold_after_header = c.correction_beats() + (c.n + 7) / 8 + 7;
    if (sb.pkt_active && sb.pkt_entry.soft_job) hold_after_header += c.syndrome_beats();
  endfunction

  // A released job still holds its slot through its packet and H.e check.
  function automatic bit recent_header();
    return header_seen && (cycle - last_header_cycle <= hold_after_header);
  endfunction

  function automatic void clear_events();
    released_status          = '0;
    rejected_reason          = '0;
    flush_time_step          = 0;
    flush_software           = 0;
    lost_header              = 0;
    lost_first_data          = 0;
    lost_last                = 0;
    cut_on_convergence       = 0;
    cut_on_handover          = 0;
    cut_on_engine_finish     = 0;
    cut_in_bp                = 0;
    cut_in_osd               = 0;
    cut_in_sweep             = 0;
    cut_after_sweep          = 0;
    converged_last_iteration = 0;
    rank_below_m             = 0;
    lambda_above_k           = 0;
    zero_syndrome            = 0;
    d_below_worst            = 0;
    both_slots               = 0;
    both_banks               = 0;
    arm_in_flight            = 0;
    step_before_header       = 0;
    step_after_header        = 0;
    step_while_pending       = 0;
    flush_after_header       = 0;
    flat_priors              = 0;
    step_on_header           = 0;
    step_on_data_beat        = 0;
    step_on_cutoff           = 0;
    step_onto_r_minus_1      = 0;
    step_late                = 0;
    flush_on_header          = 0;
    mem_flag_bp              = 0;
    mem_flag_osd             = 0;
    mem_adj_void             = 0;
    erase_admitted           = 0;
    erase_osd                = 0;
    erase_converged_iter0    = 0;
    erase_fallback_iter0     = 0;
    erase_all_columns        = 0;
    erase_map_above_n        = 0;
    erase_map_on_plain       = 0;
    erase_map_missing        = 0;
    erase_reject_busy        = 0;
    erase_reject_late        = 0;
    erase_plain_in_flight    = 0;
    asched_job               = 0;
    alpha_slverr             = 0;
    params2_locked           = 0;
    soft_status              = '0;
    soft_flips_bp            = 0;
    soft_flips_osd           = 0;
    kind_refused             = '0;
    osde_order               = '0;
    osde_empty               = 0;
    osde_winner              = '0;
    osde_cut                 = '0;
    layered_g                = '0;
    layered_empty_pass       = 0;
    layered_converged_late_layer = 0;
    layered_last_pass        = 0;
    layered_cutoff           = 0;
    param4_slverr            = 0;
    param3_cluster_slverr    = 0;
    cluster_empty_region     = 0;
    cluster_shared_id        = 0;
    cluster_combined         = 0;
    cluster_cs_kept          = 0;
    cluster_label_ue         = 0;
    large_osd                = 0;
    large_span_h_only        = 0;
    large_sort_tie           = 0;
    large_cut_in_sort        = 0;
    schedule_l_max           = 0;
    erase_max_beats          = 0;
    packet_max_beats         = 0;
  endfunction

  // EVERY CYCLE
  always @(negedge clk) begin
    sb = lbo_tb.scoreboard;
    cycle++;
    clear_events();
    if (sb != null) begin

      // Rejections and admissions
      for (int r = 1; r <= 7; r++) begin
        if (sb.rejected[r] > prev_rejected[r]) rejected_reason[r] = 1'b1;
        prev_rejected[r] = sb.rejected[r];
      end
      if (sb.accepted > prev_accepted && sb.jobs.size() > 0) admit();
      prev_accepted = sb.accepted;

      // Correction port
      if (mon.cb.rst_n && mon.cb.cor_tvalid && mon.cb.cor_tuser == 4'd0)
        release_header(mon.cb.cor_tdata);
      if (mon.cb.rst_n && mon.cb.cor_tvalid && mon.cb.cor_tuser == 4'd0) begin
        mem_flag_bp  = hdr_mem(mon.cb.cor_tdata) && hdr_status(mon.cb.cor_tdata) == 4;
        mem_flag_osd = hdr_mem(mon.cb.cor_tdata) && hdr_status(mon.cb.cor_tdata) inside {2, 3};
        mem_adj_void = sb.pkt_adj_void != 0;
      end

      // Packet just ended: flips sent, and the weight of an exhaustive winner
      if (sb.packets > prev_packets && sb.correction_of.exists(sb.pkt_job)) begin
        bit flips;
        flips = sb.flips_of.exists(sb.pkt_job) && sb.flips_of[sb.pkt_job] != '0;
        soft_flips_bp  = flips && sb.pkt_status inside {0, 4};
        soft_flips_osd = flips && sb.pkt_status inside {1, 2, 3, 5};
        if (sb.osd_e_on[sb.pkt_entry.bank] && sb.pkt_status == 1 && !sb.pkt_entry.soft_job) begin
          int weight;
          weight = winner_weight();
          if (weight >= 1 && weight <= lbo_pkg::ORDER_MAX) osde_winner[weight] = 1'b1;
        end
      end
      prev_packets = sb.packets;
      packet_max_beats = mon.cb.rst_n && mon.cb.cor_tvalid && mon.cb.cor_tready &&
          (int'(mon.cb.cor_tuser) == (lbo_pkg::N_MAX + 63) / 64);
      if (mon.cb.rst_n && mon.cb.cor_tvalid && !mon.cb.cor_tready) begin
        lost_header     = (mon.cb.cor_tuser == 4'd0);
        lost_first_data = (mon.cb.cor_tuser == 4'd1);
        lost_last       = mon.cb.cor_tlast;
      end

      // Flushes and time-base steps
      if (sb.flushed > prev_flushed) begin
        flush_time_step    = (sb.time_steps > prev_time_steps);
        flush_software     = !flush_time_step;
        flush_after_header = flush_software && recent_header();
      end
      if (sb.time_steps > prev_time_steps) begin
        step_before_header = (sb.flushed > prev_flushed);
        step_after_header  = recent_header();
        step_while_pending = prev_pending;
      end
      prev_flushed    = sb.flushed;
      prev_time_steps = sb.time_steps;

      // Steps and flushes around a release
      if (sb.step_now && mon.cb.rst_n && mon.cb.cor_tvalid) begin
        step_on_header    = (mon.cb.cor_tuser == 4'd0);
        step_on_data_beat = (mon.cb.cor_tuser != 4'd0);
      end
      if (sb.step_now)
        foreach (sb.jobs[k]) begin
          if (sb.expected_valid && sb.jobs[k].release_time - 8 == sb.expected) step_on_cutoff = 1;
          if (sb.jobs[k].release_time == sb.prev_time + 1) step_onto_r_minus_1 = 1;
        end
      step_late           = (sb.step_lates > prev_step_lates);
      flush_on_header     = (sb.header_flushes > prev_header_flushes);
      prev_step_lates     = sb.step_lates;
      prev_header_flushes = sb.header_flushes;

      // Bank switch armed
      if (sb.pending && !prev_pending) arm_in_flight = (unreleased(0) > 0);
      prev_pending = sb.pending;

      // Erasure frames and the tables of release 1.2
      erase_reject_busy    = (sb.erase_rejected[5] > prev_erase_rejected[5]);
      erase_reject_late    = (sb.erase_rejected[6] > prev_erase_rejected[6]);
      erase_map_above_n    = (sb.map_above_n > prev_map_above_n);
      erase_map_on_plain   = (sb.map_on_plain > prev_map_on_plain);
      erase_map_missing    = (sb.map_missing > prev_map_missing);
      alpha_slverr         = (sb.alpha_refused > prev_alpha_refused);
      params2_locked       = (sb.locked_refusals > prev_locked_refusals);
      prev_erase_rejected  = sb.erase_rejected;
      prev_map_above_n     = sb.map_above_n;
      prev_map_on_plain    = sb.map_on_plain;
      prev_map_missing     = sb.map_missing;
      prev_alpha_refused   = sb.alpha_refused;
      prev_locked_refusals = sb.locked_refusals;

      // PARAM3 and PARAM4 refusals of release 1.4
      param4_slverr         = (sb.params4_refused > prev_params4_refused);
      param3_cluster_slverr = (sb.cluster_refused > prev_cluster_refused);
      prev_params4_refused  = sb.params4_refused;
      prev_cluster_refused  = sb.cluster_refused;

      // Frame kinds against the bound bank
      for (int b = 0; b < 4; b++)
      for (int f = 0; f < 4; f++) begin
        if (b != f && sb.kind_pairs[b][f] > prev_kind_pairs[b][f] &&
            sb.kind_pair_reason[b][f] == 3)
          kind_refused[b][f] = 1'b1;
        prev_kind_pairs[b][f] = sb.kind_pairs[b][f];
      end
    end
  end

  // COVER POINTS
  c_status0_bp_converged : cover property (@(posedge clk) released_status[0]);
  c_status1_osd_cs_complete : cover property (@(posedge clk) released_status[1]);
  c_status2_osd_cs_partial : cover property (@(posedge clk) released_status[2]);
  c_status3_osd0 : cover property (@(posedge clk) released_status[3]);
  c_status4_bp_hard_decision : cover property (@(posedge clk) released_status[4]);
  c_status5_osd_inconsistent : cover property (@(posedge clk) released_status[5]);

  c_reject1_disabled : cover property (@(posedge clk) rejected_reason[1]);
  c_reject2_bank_invalid : cover property (@(posedge clk) rejected_reason[2]);
  c_reject3_framing : cover property (@(posedge clk) rejected_reason[3]);
  c_reject4_future : cover property (@(posedge clk) rejected_reason[4]);
  c_reject5_busy : cover property (@(posedge clk) rejected_reason[5]);
  c_reject6_late : cover property (@(posedge clk) rejected_reason[6]);
  c_reject7_collision : cover property (@(posedge clk) rejected_reason[7]);

  c_flush8_time_step : cover property (@(posedge clk) flush_time_step);
  c_flush9_software : cover property (@(posedge clk) flush_software);

  c_lost_header : cover property (@(posedge clk) lost_header);
  c_lost_first_data : cover property (@(posedge clk) lost_first_data);
  c_lost_last : cover property (@(posedge clk) lost_last);

  c_cut_on_convergence : cover property (@(posedge clk) cut_on_convergence);
  c_cut_on_handover : cover property (@(posedge clk) cut_on_handover);
  c_cut_on_engine_finish : cover property (@(posedge clk) cut_on_engine_finish);
  c_cut_in_bp : cover property (@(posedge clk) cut_in_bp);
  c_cut_in_osd : cover property (@(posedge clk) cut_in_osd);
  c_cut_in_sweep : cover property (@(posedge clk) cut_in_sweep);
  c_cut_after_sweep : cover property (@(posedge clk) cut_after_sweep);

  c_converged_last_iteration : cover property (@(posedge clk) converged_last_iteration);
  c_zero_syndrome : cover property (@(posedge clk) zero_syndrome);
  c_flat_priors : cover property (@(posedge clk) flat_priors);
  c_rank_below_m : cover property (@(posedge clk) rank_below_m);
  c_lambda_above_k : cover property (@(posedge clk) lambda_above_k);

  c_d_below_worst : cover property (@(posedge clk) d_below_worst);
  c_both_slots : cover property (@(posedge clk) both_slots);
  c_both_banks : cover property (@(posedge clk) both_banks);
  c_arm_in_flight : cover property (@(posedge clk) arm_in_flight);
  c_step_before_header : cover property (@(posedge clk) step_before_header);
  c_step_after_header : cover property (@(posedge clk) step_after_header);
  c_step_while_pending : cover property (@(posedge clk) step_while_pending);
  c_flush_after_header : cover property (@(posedge clk) flush_after_header);
  c_step_on_header : cover property (@(posedge clk) step_on_header);
  c_step_on_data_beat : cover property (@(posedge clk) step_on_data_beat);
  c_step_on_cutoff : cover property (@(posedge clk) step_on_cutoff);
  c_step_onto_r_minus_1 : cover property (@(posedge clk) step_onto_r_minus_1);
  c_step_late : cover property (@(posedge clk) step_late);
  c_flush_on_header : cover property (@(posedge clk) flush_on_header);
  c_mem_flag_bp : cover property (@(posedge clk) mem_flag_bp);
  c_mem_flag_osd : cover property (@(posedge clk) mem_flag_osd);
  c_mem_adj_void : cover property (@(posedge clk) mem_adj_void);

  c_erase_admitted : cover property (@(posedge clk) erase_admitted);
  c_erase_osd : cover property (@(posedge clk) erase_osd);
  c_erase_converged_iter0 : cover property (@(posedge clk) erase_converged_iter0);
  c_erase_fallback_iter0 : cover property (@(posedge clk) erase_fallback_iter0);
  c_erase_all_columns : cover property (@(posedge clk) erase_all_columns);
  c_erase_map_above_n : cover property (@(posedge clk) erase_map_above_n);
  c_erase_map_on_plain : cover property (@(posedge clk) erase_map_on_plain);
  c_erase_map_missing : cover property (@(posedge clk) erase_map_missing);
  c_erase_reject_busy : cover property (@(posedge clk) erase_reject_busy);
  c_erase_reject_late : cover property (@(posedge clk) erase_reject_late);
  c_erase_plain_in_flight : cover property (@(posedge clk) erase_plain_in_flight);
  c_asched_job : cover property (@(posedge clk) asched_job);
  c_alpha_slverr : cover property (@(posedge clk) alpha_slverr);
  c_params2_locked : cover property (@(posedge clk) params2_locked);

  c_soft_status0_bp_converged : cover property (@(posedge clk) soft_status[0]);
  c_soft_status1_sweep_complete : cover property (@(posedge clk) soft_status[1]);
  c_soft_status2_sweep_partial : cover property (@(posedge clk) soft_status[2]);
  c_soft_status3_osd0 : cover property (@(posedge clk) soft_status[3]);
  c_soft_status4_bp_hard_decision : cover property (@(posedge clk) soft_status[4]);
  c_soft_status5_osd_inconsistent : cover property (@(posedge clk) soft_status[5]);
  c_soft_flips_bp : cover property (@(posedge clk) soft_flips_bp);
  c_soft_flips_osd : cover property (@(posedge clk) soft_flips_osd);

  // Bank kind against frame kind, with the kinds {map, soft}
  c_kind_plain_bank_soft_frame : cover property (@(posedge clk) kind_refused[0][1]);
  c_kind_plain_bank_map_frame : cover property (@(posedge clk) kind_refused[0][2]);
  c_kind_plain_bank_soft_map_frame : cover property (@(posedge clk) kind_refused[0][3]);
  c_kind_soft_bank_plain_frame : cover property (@(posedge clk) kind_refused[1][0]);
  c_kind_soft_bank_map_frame : cover property (@(posedge clk) kind_refused[1][2]);
  c_kind_soft_bank_soft_map_frame : cover property (@(posedge clk) kind_refused[1][3]);
  c_kind_map_bank_plain_frame : cover property (@(posedge clk) kind_refused[2][0]);
  c_kind_map_bank_soft_frame : cover property (@(posedge clk) kind_refused[2][1]);
  c_kind_map_bank_soft_map_frame : cover property (@(posedge clk) kind_refused[2][3]);
  c_kind_soft_map_bank_plain_frame : cover property (@(posedge clk) kind_refused[3][0]);
  c_kind_soft_map_bank_soft_frame : cover property (@(posedge clk) kind_refused[3][1]);
  c_kind_soft_map_bank_map_frame : cover property (@(posedge clk) kind_refused[3][2]);

  c_osde_order0 : cover property (@(posedge clk) osde_order[0]);
  c_osde_order1 : cover property (@(posedge clk) osde_order[1]);
  c_osde_order2 : cover property (@(posedge clk) osde_order[2]);
  c_osde_order3 : cover property (@(posedge clk) osde_order[3]);
  c_osde_order4 : cover property (@(posedge clk) osde_order[4]);
  c_osde_empty : cover property (@(posedge clk) osde_empty);
  c_osde_winner1 : cover property (@(posedge clk) osde_winner[1]);
  c_osde_winner2 : cover property (@(posedge clk) osde_winner[2]);
  c_osde_winner3 : cover property (@(posedge clk) osde_winner[3]);
  c_osde_winner4 : cover property (@(posedge clk) osde_winner[4]);
  c_osde_cut_weight1 : cover property (@(posedge clk) osde_cut[1]);
  c_osde_cut_weight2 : cover property (@(posedge clk) osde_cut[2]);
  c_osde_cut_weight3 : cover property (@(posedge clk) osde_cut[3]);
  c_osde_cut_weight4 : cover property (@(posedge clk) osde_cut[4]);

  c_layered_g2 : cover property (@(posedge clk) layered_g[2]);
  c_layered_g3 : cover property (@(posedge clk) layered_g[3]);
  c_layered_g4 : cover property (@(posedge clk) layered_g[4]);
  c_layered_g5 : cover property (@(posedge clk) layered_g[5]);
  c_layered_g6 : cover property (@(posedge clk) layered_g[6]);
  c_layered_g7 : cover property (@(posedge clk) layered_g[7]);
  c_layered_g8 : cover property (@(posedge clk) layered_g[8]);
  c_layered_empty_pass : cover property (@(posedge clk) layered_empty_pass);
  c_layered_converged_late_layer : cover property (@(posedge clk) layered_converged_late_layer);
  c_layered_last_pass : cover property (@(posedge clk) layered_last_pass);
  c_layered_cutoff : cover property (@(posedge clk) layered_cutoff);
  c_param4_slverr : cover property (@(posedge clk) param4_slverr);
  c_param3_cluster_slverr : cover property (@(posedge clk) param3_cluster_slverr);

  c_cluster_empty_region : cover property (@(posedge clk) cluster_empty_region);
  c_cluster_shared_id : cover property (@(posedge clk) cluster_shared_id);
  c_cluster_combined : cover property (@(posedge clk) cluster_combined);
  c_cluster_cs_kept : cover property (@(posedge clk) cluster_cs_kept);
  c_cluster_label_ue : cover property (@(posedge clk) cluster_label_ue);

  c_large_osd : cover property (@(posedge clk) large_osd);
  c_large_span_h_only : cover property (@(posedge clk) large_span_h_only);
  c_large_sort_tie : cover property (@(posedge clk) large_sort_tie);
  c_large_cut_in_sort : cover property (@(posedge clk) large_cut_in_sort);
  c_schedule_l_max : cover property (@(posedge clk) schedule_l_max);
  c_erase_max_beats : cover property (@(posedge clk) erase_max_beats);
  c_packet_max_beats : cover property (@(posedge clk) packet_max_beats);

endmodule

bind lbo_tb lbo_tb_cover u_cover (
    .clk(clk),
    .mon(mon)
);
