// Cover points of the mixed test: each event kind against the phase of every job in flight.
module lbo_tb_cover_mixed
  import lbo_tb_pkg::*;
(
    input logic clk,
    lbo_tb_mon_if mon
);

  // Phases come from the model's predicted cycles, taken one and two cycles ahead at each
  // falling edge, so that a step, a flush or a reset that the scoreboard hands to the model
  // is still seen against the jobs it removes.

  lbo_tb_scoreboard                                 sb;
  logic             [MIX_KINDS-1:0][MIX_PHASES-1:0] landed = '0;
  logic             [MIX_KINDS-1:0][MIX_JOB_KINDS-1:0] landed_on_kind = '0;
  logic             [MIX_PHASES-1:0]                landed_large = '0;  // any event kind
  logic             [MIX_CHAIN_EVENTS-1:0]          landed_chain = '0;
  logic             [MIX_STOP_KINDS-1:0][MIX_OFFSETS-1:0] landed_stop = '0;
  logic             [1:0][MIX_OFFSETS-1:0]          landed_stop_word = '0;  // full and part
  logic             [MIX_GRANT_OFFSETS-1:0]         landed_grant = '0;

  // PREDICTED PHASES
  int                                               phases_now = 0;  // the cycle just handled
  int                                               phases_last = 0;  // the cycle before it
  int                                               phases_flush = 0;  // the cycle after it
  int                                               ahead_one = 0;
  int                                               ahead_two = 0;

  // HISTORY
  int                                               kinds_last = 0;
  bit                                               large_last = 1'b0;
  bit                                               in_reset_prev = 1'b1;
  bit                                               pending_prev = 1'b0;
  longint unsigned                                  flush_time_prev = 0;
  bit                                               inject_done_prev = 1'b0;
  int                                               window_frames_prev = 0;
  int                                               reject14_prev = 0;
  int                                               voids_prev = 0;
  int                                               cut_waiting_prev = 0;
  bit                                               refused_since_start = 1'b0;
  int                                               stops_prev[MIX_STOP_KINDS][MIX_OFFSETS];
  int                                               stop_words_prev[2][MIX_OFFSETS];
  int                                               grants_prev[MIX_GRANT_OFFSETS];

  // A header or data beat on the port in the cycle just handled
  function automatic int port_phases();
    if (!mon.cb.rst_n || !mon.cb.cor_tvalid) return 0;
    return (mon.cb.cor_tuser == '0) ? (1 << MIX_PH_RELEASE) : (1 << MIX_PH_PACKET);
  endfunction

  // Kinds of a job, OSD_E, LAYERS and CLUSTER taken from its bank, which keeps its PARAM3
  // while the job is bound
  function automatic int kinds_of(lbo_tb_scoreboard::job_t job);
    int kinds;
    kinds = 0;
    if (job.erase_bank) kinds |= 1 << MIX_JOB_ERASE;
    if (job.asched) kinds |= 1 << MIX_JOB_ASCHED;
    if (job.soft_job) kinds |= 1 << MIX_JOB_SOFT;
    if (sb.osd_e_on[job.bank&1]) kinds |= 1 << MIX_JOB_OSDE;
    if (sb.layers[job.bank&1] > 1) kinds |= 1 << MIX_JOB_LAYERED;
    if (sb.cluster_on[job.bank&1]) kinds |= 1 << MIX_JOB_CLUSTER;
    if (sb.code[job.bank&1] != null && sb.code[job.bank&1].n > lbo_pkg::N_OSD)
      kinds |= 1 << MIX_JOB_LARGE;
    if (job.window_job) kinds |= 1 << MIX_JOB_WINDOW;
    return kinds;
  endfunction

  // Kinds of the jobs in flight, and of a packet on the port
  function automatic int job_kinds();
    int kinds;
    kinds = 0;
    foreach (sb.jobs[k]) if (!sb.jobs[k].flushed) kinds |= kinds_of(sb.jobs[k]);
    if (sb.pkt_active) kinds |= kinds_of(sb.pkt_entry);
    return kinds;
  endfunction

  // The model predicts the phases of all jobs in flight together, so a landing counts for
  // the large-bank bins only while every job in flight is of a large bank.
  function automatic bit only_large();
    int jobs;
    jobs = 0;
    foreach (sb.jobs[k])
    if (!sb.jobs[k].flushed) begin
      if (!kinds_of(sb.jobs[k])[MIX_JOB_LARGE]) return 0;
      jobs++;
    end
    if (sb.pkt_active) begin
      if (!kinds_of(sb.pkt_entry)[MIX_JOB_LARGE]) return 0;
      jobs++;
    end
    return jobs > 0;
  endfunction

  // A reset, a step or a flush has already removed the jobs it lands on when the cover module
  // samples, so those take the kinds of the cycle before.
  function automatic void land(int kind, int mask, bit removes = 0);
    string phases;
    int    kinds;
    bit    all_large;
    phases = "";
    kinds  = (mask == 0) ? 0 : removes ? kinds_last : job_kinds();
    all_large = (mask != 0) && (removes ? large_last : only_large());
    for (int j = 0; j < MIX_JOB_KINDS; j++)
    if (kinds[j]) begin
      landed_on_kind[kind][j] = 1'b1;
      lbo_tb_mixed::landed_on_kind[kind][j]++;
    end
    for (int p = 0; p < MIX_PHASES; p++)
    if (mask[p]) begin
      landed[kind][p] = 1'b1;
      lbo_tb_mixed::landed[kind][p]++;
      phases = {phases, " ", lbo_tb_mixed::phase_name(p)};
      if (all_large) begin
        landed_large[p] = 1'b1;
        lbo_tb_mixed::landed_large[kind][p]++;
      end
    end
    if (sb.verbose) sb.note({lbo_tb_mixed::kind_name(kind), " lands on", phases});
  endfunction

  function automatic void chain_event(int event_kind);
    landed_chain[event_kind] = 1'b1;
    lbo_tb_mixed::landed_chain[event_kind]++;
    if (sb.verbose) sb.note({"chain event ", lbo_tb_mixed::chain_name(event_kind)});
  endfunction

  // Window jobs in a slot other than the one just admitted
  function automatic int other_windows();
    int count;
    count = 0;
    foreach (sb.jobs[k]) if (!sb.jobs[k].flushed && sb.jobs[k].window_job) count++;
    if (sb.pkt_active && sb.pkt_window) count++;
    return count - 1;
  endfunction

  // Decisions and packets of window jobs, from the scoreboard's tallies. A reset clears the
  // tallies, so only a rise counts.
  function automatic void chain_events();
    if (sb.rejected[14] > reject14_prev) begin
      chain_event(MIX_CHAIN_REJECT14);
      refused_since_start = 1'b1;
    end
    if (sb.window_frames > window_frames_prev) begin
      if (sb.last_reason >= 1 && sb.last_reason <= 7) chain_event(MIX_CHAIN_REJECT);
      if (sb.last_reason == 0 && sb.last_job.start) begin
        chain_event(MIX_CHAIN_START);
        if (refused_since_start) chain_event(MIX_CHAIN_MEND);
        refused_since_start = 1'b0;
      end
      if (sb.last_reason == 0 && other_windows() > 0) chain_event(MIX_CHAIN_BEHIND);
    end
    if (sb.carry_voids > voids_prev) chain_event(MIX_CHAIN_VOID);
    if (sb.window_cut_before_bp > cut_waiting_prev) chain_event(MIX_CHAIN_CUT_WAITING);
    window_frames_prev = sb.window_frames;
    reject14_prev      = sb.rejected[14];
    voids_prev         = sb.carry_voids;
    cut_waiting_prev   = sb.window_cut_before_bp;
  endfunction

  // Stops at column-store writes and cutoffs at a grant, which the test itself places and
  // counts
  function automatic void stop_events();
    for (int o = 0; o < MIX_OFFSETS; o++) begin
      for (int k = 0; k < MIX_STOP_KINDS; k++) begin
        landed_stop[k][o] = lbo_tb_mixed::landed_stop[k][o] > stops_prev[k][o];
        stops_prev[k][o]  = lbo_tb_mixed::landed_stop[k][o];
      end
      for (int p = 0; p < 2; p++) begin
        landed_stop_word[p][o] = lbo_tb_mixed::landed_stop_word[p][o] > stop_words_prev[p][o];
        stop_words_prev[p][o]  = lbo_tb_mixed::landed_stop_word[p][o];
      end
    end
    for (int o = 0; o < MIX_GRANT_OFFSETS; o++) begin
      landed_grant[o] = lbo_tb_mixed::landed_grant[o] > grants_prev[o];
      grants_prev[o]  = lbo_tb_mixed::landed_grant[o];
    end
  endfunction

  always @(negedge clk) begin
    sb     = lbo_tb.scoreboard;
    landed = '0;
    landed_on_kind = '0;
    landed_large = '0;
    landed_chain = '0;
    landed_stop = '0;
    landed_stop_word = '0;
    landed_grant = '0;
    if (sb != null && lbo_tb_mixed::active) begin
      stop_events();
      phases_last  = phases_now;
      phases_now   = ahead_one;
      phases_flush = ahead_two;

      // Reset, from its first cycle
      if (sb.in_reset && !in_reset_prev) land(MIX_RESET, phases_now | port_phases(), 1);
      in_reset_prev = sb.in_reset;

      if (!sb.in_reset) begin

        // Step cycle, and a software flush whose flush cycle is the next one
        if (sb.step_now)
          land((sb.prev_time > sb.expected) ? MIX_STEP_FORWARD : MIX_STEP_BACK,
               phases_now | port_phases(), 1);
        if (sb.last_flush_cycle_time != flush_time_prev) land(MIX_FLUSH, phases_flush, 1);

        // TREADY low
        if (mon.cb.rst_n && !mon.cb.cor_tready) land(MIX_TREADY, phases_now | port_phases());

        // Arm applied, active-bank change at B, retirement
        if (sb.pending && !pending_prev) land(MIX_SWITCH, phases_last);
        if (sb.pending && sb.expected_valid && sb.expected == sb.boundary)
          land(MIX_SWITCH, phases_now);
        if (!sb.pending && pending_prev && sb.prev_expected_valid &&
            sb.prev_expected == sb.retire_time)
          land(MIX_SWITCH, phases_last);

        // Injection applied to a stored write in the cycle just handled
        if ((lbo_model_inject_status(sb.prev_time + 1) & 2) && !inject_done_prev)
          land(MIX_INJECT, phases_now);

        chain_events();
      end
      inject_done_prev = !sb.in_reset && (lbo_model_inject_status(sb.prev_time + 1) & 2);
      flush_time_prev = sb.last_flush_cycle_time;
      pending_prev    = sb.pending;

      // The scoreboard keeps the time base of the cycle just handled
      ahead_one = sb.in_reset ? 0 : lbo_model_phases(sb.prev_time + 1);
      ahead_two = sb.in_reset ? 0 : lbo_model_phases(sb.prev_time + 2);
      kinds_last = sb.in_reset ? 0 : job_kinds();
      large_last = !sb.in_reset && only_large();
    end
  end

  // COVER POINTS
  // One named point per bin, because the coverage tool merges the points of a generate loop
  // into one.
`define LBO_LANDINGS(name, kind) \
  c_``name``_wait : cover property (@(posedge clk) landed[kind][MIX_PH_WAIT]); \
  c_``name``_bp : cover property (@(posedge clk) landed[kind][MIX_PH_BP]); \
  c_``name``_elim : cover property (@(posedge clk) landed[kind][MIX_PH_ELIM]); \
  c_``name``_sweep : cover property (@(posedge clk) landed[kind][MIX_PH_SWEEP]); \
  c_``name``_cutoff : cover property (@(posedge clk) landed[kind][MIX_PH_CUTOFF]); \
  c_``name``_release : cover property (@(posedge clk) landed[kind][MIX_PH_RELEASE]); \
  c_``name``_packet : cover property (@(posedge clk) landed[kind][MIX_PH_PACKET]); \
  c_``name``_check : cover property (@(posedge clk) landed[kind][MIX_PH_CHECK]); \
  c_``name``_done : cover property (@(posedge clk) landed[kind][MIX_PH_DONE]); \
  c_``name``_on_erase : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_ERASE]); \
  c_``name``_on_asched : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_ASCHED]); \
  c_``name``_on_soft : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_SOFT]); \
  c_``name``_on_osde : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_OSDE]); \
  c_``name``_on_layered : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_LAYERED]); \
  c_``name``_on_cluster : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_CLUSTER]); \
  c_``name``_on_large : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_LARGE]); \
  c_``name``_on_window : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_WINDOW]);

  `LBO_LANDINGS(step_forward, MIX_STEP_FORWARD)
  `LBO_LANDINGS(step_back, MIX_STEP_BACK)
  `LBO_LANDINGS(flush, MIX_FLUSH)
  `LBO_LANDINGS(switch, MIX_SWITCH)
  `LBO_LANDINGS(tready, MIX_TREADY)
  `LBO_LANDINGS(reset, MIX_RESET)
  `LBO_LANDINGS(inject, MIX_INJECT)
`undef LBO_LANDINGS

  // Events of any kind landing while every job in flight is of a large bank. The eight seeds
  // of CI do not reach every event kind in every phase of such a job, so the phases are
  // covered over all kinds and the mixed test reports the full table of landings.
  c_large_wait : cover property (@(posedge clk) landed_large[MIX_PH_WAIT]);
  c_large_bp : cover property (@(posedge clk) landed_large[MIX_PH_BP]);
  c_large_elim : cover property (@(posedge clk) landed_large[MIX_PH_ELIM]);
  c_large_sweep : cover property (@(posedge clk) landed_large[MIX_PH_SWEEP]);
  c_large_cutoff : cover property (@(posedge clk) landed_large[MIX_PH_CUTOFF]);
  c_large_release : cover property (@(posedge clk) landed_large[MIX_PH_RELEASE]);
  c_large_packet : cover property (@(posedge clk) landed_large[MIX_PH_PACKET]);
  c_large_check : cover property (@(posedge clk) landed_large[MIX_PH_CHECK]);
  c_large_done : cover property (@(posedge clk) landed_large[MIX_PH_DONE]);

  // Chains of window banks among the disturbances
  c_chain_start : cover property (@(posedge clk) landed_chain[MIX_CHAIN_START]);
  c_chain_mend : cover property (@(posedge clk) landed_chain[MIX_CHAIN_MEND]);
  c_chain_reject14 : cover property (@(posedge clk) landed_chain[MIX_CHAIN_REJECT14]);
  c_chain_reject : cover property (@(posedge clk) landed_chain[MIX_CHAIN_REJECT]);
  c_chain_behind : cover property (@(posedge clk) landed_chain[MIX_CHAIN_BEHIND]);
  c_chain_void : cover property (@(posedge clk) landed_chain[MIX_CHAIN_VOID]);
  c_chain_cut_waiting : cover property (@(posedge clk) landed_chain[MIX_CHAIN_CUT_WAITING]);

  // Stops by kind and by word against the offset from the write cycle
`define LBO_STOPS(name, bins) \
  c_stop_``name``_before3 : cover property (@(posedge clk) bins[0]); \
  c_stop_``name``_before2 : cover property (@(posedge clk) bins[1]); \
  c_stop_``name``_before1 : cover property (@(posedge clk) bins[2]); \
  c_stop_``name``_on : cover property (@(posedge clk) bins[3]); \
  c_stop_``name``_after1 : cover property (@(posedge clk) bins[4]);

  `LBO_STOPS(flush, landed_stop[MIX_STOP_FLUSH])
  `LBO_STOPS(step, landed_stop[MIX_STOP_STEP])
  `LBO_STOPS(cutoff, landed_stop[MIX_STOP_CUTOFF])
  `LBO_STOPS(full, landed_stop_word[MIX_WORD_FULL])
  `LBO_STOPS(part, landed_stop_word[MIX_WORD_PART])
`undef LBO_STOPS

  // Cutoffs of a waiting window job against the cycle its BP would start
  c_cut_grant_before1 : cover property (@(posedge clk) landed_grant[0]);
  c_cut_grant_on : cover property (@(posedge clk) landed_grant[1]);
  c_cut_grant_after1 : cover property (@(posedge clk) landed_grant[2]);

endmodule

bind lbo_tb lbo_tb_cover_mixed u_cover_mixed (
    .clk(clk),
    .mon(mon)
);
