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

  // PREDICTED PHASES
  int                                               phases_now = 0;  // the cycle just handled
  int                                               phases_last = 0;  // the cycle before it
  int                                               phases_flush = 0;  // the cycle after it
  int                                               ahead_one = 0;
  int                                               ahead_two = 0;

  // HISTORY
  int                                               kinds_last = 0;
  bit                                               in_reset_prev = 1'b1;
  bit                                               pending_prev = 1'b0;
  longint unsigned                                  flush_time_prev = 0;
  bit                                               inject_done_prev = 1'b0;

  // A header or data beat on the port in the cycle just handled
  function automatic int port_phases();
    if (!mon.cb.rst_n || !mon.cb.cor_tvalid) return 0;
    return (mon.cb.cor_tuser == 4'd0) ? (1 << MIX_PH_RELEASE) : (1 << MIX_PH_PACKET);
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

  // A reset, a step or a flush has already removed the jobs it lands on when the cover module
  // samples, so those take the kinds of the cycle before.
  function automatic void land(int kind, int mask, bit removes = 0);
    string phases;
    int    kinds;
    phases = "";
    kinds  = (mask == 0) ? 0 : removes ? kinds_last : job_kinds();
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
    end
    if (sb.verbose) sb.note({lbo_tb_mixed::kind_name(kind), " lands on", phases});
  endfunction

  always @(negedge clk) begin
    sb     = lbo_tb.scoreboard;
    landed = '0;
    landed_on_kind = '0;
    if (sb != null && lbo_tb_mixed::active) begin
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
      end
      inject_done_prev = !sb.in_reset && (lbo_model_inject_status(sb.prev_time + 1) & 2);
      flush_time_prev = sb.last_flush_cycle_time;
      pending_prev    = sb.pending;

      // The scoreboard keeps the time base of the cycle just handled
      ahead_one = sb.in_reset ? 0 : lbo_model_phases(sb.prev_time + 1);
      ahead_two = sb.in_reset ? 0 : lbo_model_phases(sb.prev_time + 2);
      kinds_last = sb.in_reset ? 0 : job_kinds();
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
  c_``name``_on_cluster : cover property (@(posedge clk) landed_on_kind[kind][MIX_JOB_CLUSTER]);

  `LBO_LANDINGS(step_forward, MIX_STEP_FORWARD)
  `LBO_LANDINGS(step_back, MIX_STEP_BACK)
  `LBO_LANDINGS(flush, MIX_FLUSH)
  `LBO_LANDINGS(switch, MIX_SWITCH)
  `LBO_LANDINGS(tready, MIX_TREADY)
  `LBO_LANDINGS(reset, MIX_RESET)
  `LBO_LANDINGS(inject, MIX_INJECT)
`undef LBO_LANDINGS

endmodule

bind lbo_tb lbo_tb_cover_mixed u_cover_mixed (
    .clk(clk),
    .mon(mon)
);
