// Job slots, engine grants, cutoff and flush.
module lbo_job_seq
  import lbo_pkg::*;
(
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic         [       TIME_W-1:0]                         i_time_base,
    input  logic         [       TIME_W-1:0]                         i_time_prev,
    input  logic                                                     i_step_now,
    input  logic                                                     i_time_step,
    input  logic                                                     i_adm_valid,
    input  logic         [     JOB_ID_W-1:0]                         i_adm_job_id,
    input  logic                                                     i_adm_bank,
    input  logic         [       TIME_W-1:0]                         i_adm_capture,
    input  logic         [       TIME_W-1:0]                         i_adm_release,
    input  logic         [        M_MAX-1:0]                         i_adm_syndrome,
    input  logic         [        N_MAX-1:0]                         i_adm_erase,
    input  logic         [        M_MAX-1:0][ MU_W-1:0]              i_adm_mu,
    input  logic                                                     i_adm_soft,
    input  logic                                                     i_adm_window,
    input  logic                                                     i_adm_start,
    input  bank_param_t  [              1:0]                         i_bank_param,
    input  logic         [              1:0][N_MAX-1:0][PRIOR_W-1:0] i_bank_prior,
    input  bank_param2_t [              1:0]                         i_bank_param2,
    input  bank_param5_t [              1:0]                         i_bank_param5,
    input  logic                                                     i_sw_flush,
    output logic         [        SLOTS-1:0]                         o_slot_busy,
    output logic         [        SLOTS-1:0]                         o_slot_bank,
    output logic                                                     o_flush,
    output logic                                                     o_chain_break,
    output logic         [        SLOTS-1:0]                         o_err_valid,
    output err_rec_t     [        SLOTS-1:0]                         o_err_rec,
    output mem_report_t  [        SLOTS-1:0]                         o_mem_report,
    output logic                                                     o_bp_start,
    output job_tag_t                                                 o_bp_tag,
    output logic                                                     o_bp_bank,
    output logic         [        M_MAX-1:0]                         o_bp_syndrome,
    output logic         [        N_MAX-1:0]                         o_bp_erase,
    output logic         [        M_MAX-1:0][ MU_W-1:0]              o_bp_mu,
    output logic                                                     o_bp_abort,
    output logic                                                     o_bp_release,
    input  job_tag_t                                                 i_bp_tag,
    input  logic                                                     i_bp_hd_wr,
    input  logic         [        N_MAX-1:0]                         i_bp_hd,
    input  logic         [        M_MAX-1:0]                         i_bp_flips,
    input  logic         [       ITER_W-1:0]                         i_bp_iters,
    input  logic                                                     i_bp_conv,
    input  logic                                                     i_bp_done,
    input  logic                                                     i_bp_mem_ev,
    input  mem_flag_t                                                i_bp_mem_flag,
    output logic                                                     o_osd_start,
    output job_tag_t                                                 o_osd_tag,
    output logic                                                     o_osd_bank,
    output logic                                                     o_osd_held_bank,
    output logic         [        M_MAX-1:0]                         o_osd_syndrome,
    output logic         [        N_MAX-1:0]                         o_osd_erase,
    output logic                                                     o_osd_abort,
    input  job_tag_t                                                 i_osd_tag,
    input  logic                                                     i_osd_map_wr,
    input  logic         [        COL_W-1:0]                         i_osd_map_col,
    input  map_entry_t                                               i_osd_map_entry,
    input  logic                                                     i_osd0_wr,
    input  logic         [       MCNT_W-1:0]                         i_osd0_rank,
    input  logic                                                     i_osd0_inconsistent,
    input  logic         [        M_MAX-1:0]                         i_osd0_sol,
    input  logic                                                     i_best_wr,
    input  logic         [        M_MAX-1:0]                         i_best_sol,
    input  logic         [REC_FLIPS_MAX-1:0]                         i_best_flip_valid,
    input  logic         [REC_FLIPS_MAX-1:0][COL_W-1:0]              i_best_flip_col,
    input  logic         [     SCORED_W-1:0]                         i_best_scored,
    input  logic                                                     i_best_complete,
    input  logic                                                     i_osd_done,
    input  logic                                                     i_osd_mem_ev,
    input  ram_e                                                     i_osd_mem_ram,
    input  mem_flag_t                                                i_osd_mem_flag,
    input  logic                                                     i_egr_mem_ev,
    input  logic         [   SLOT_IDX_W-1:0]                         i_egr_mem_slot,
    input  mem_flag_t                                                i_egr_mem_flag,
    input  logic                                                     i_carry_valid,
    input  logic         [        M_MAX-1:0]                         i_carry_he,
    input  logic         [   SLOT_IDX_W-1:0]                         i_carry_slot,
    input  logic                                                     i_carry_void,
    output logic                                                     o_cut_valid,
    output logic         [   SLOT_IDX_W-1:0]                         o_cut_slot,
    output slot_rec_t    [        SLOTS-1:0]                         o_rec,
    output pivot_col_t   [        SLOTS-1:0][M_MAX-1:0]              o_rec_pivots,
    input  logic                                                     i_released_valid,
    input  logic         [   SLOT_IDX_W-1:0]                         i_released_slot,
    input  logic                                                     i_free_valid,
    input  logic         [   SLOT_IDX_W-1:0]                         i_free_slot
);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_WAIT_BP,
    PH_BP,
    PH_WAIT_OSD,
    PH_OSD,
    PH_DONE
  } phase_e;

  // COLUMN MASK
  localparam int MASK_COLS = (N_MAX < AXIS_W) ? N_MAX : AXIS_W;
  localparam int MASK_SHIFT = $clog2(MASK_COLS);
  localparam int MASK_WORDS = N_MAX / MASK_COLS;

  // A column is below N when its 64-column word is below N's word, or is
  // N's word and its bit is below N's bit. This keeps the mask to one gate a
  // column at 4,096 columns.
  function automatic logic [N_MAX-1:0] below_n(input logic [NCNT_W-1:0] n);
    for (int w = 0; w < MASK_WORDS; w++) begin
      logic word_below;
      logic word_at;
      word_below = (NCNT_W'(w) < (n >> MASK_SHIFT));
      word_at = (NCNT_W'(w) == (n >> MASK_SHIFT));
      for (int i = 0; i < MASK_COLS; i++) begin
        below_n[w*MASK_COLS+i] = word_below || (word_at && (MASK_SHIFT'(i) < n[MASK_SHIFT-1:0]));
      end
    end
  endfunction

  // SLOTS
  slot_rec_t   [SLOTS-1:0]                        rec;
  logic        [SLOTS-1:0][  TAG_W-1:0]           slot_tag;
  logic        [SLOTS-1:0]                        busy;
  logic        [SLOTS-1:0]                        released;
  logic        [SLOTS-1:0]                        cut_done;
  logic        [SLOTS-1:0]                        cut_hit;
  phase_e      [SLOTS-1:0]                        phase_r;
  phase_e      [SLOTS-1:0]                        phase_nxt;
  logic        [TAG_W-1:0]                        adm_count_r;
  logic        [SLOTS-1:0][  N_MAX-1:0]           slot_erase;
  logic        [SLOTS-1:0][  M_MAX-1:0][MU_W-1:0] slot_mu;
  logic        [SLOTS-1:0][  M_MAX-1:0]           slot_osd_syndrome;
  logic                                           older_r;  // slot admitted first

  // WINDOW JOBS
  logic                                           adm_other;
  logic                                           adm_wait;
  logic        [SLOTS-1:0]                        slot_wait;
  logic        [SLOTS-1:0]                        take;
  logic        [SLOTS-1:0]                        take_start;
  logic        [SLOTS-1:0]                        take_void;
  logic        [SLOTS-1:0][  M_MAX-1:0]           take_carry;
  logic                                           carry_clear;
  logic                                           carry_void;
  logic        [      1:0][  M_MAX-1:0]           bank_carry;
  logic                                           carry_bank_r;

  // ADMISSION
  logic                                           adm_slot;
  logic        [SLOTS-1:0]                        admit;
  logic        [N_MAX-1:0][PRIOR_W-1:0]           adm_prior;
  logic        [N_MAX-1:0]                        prior_hd;
  logic        [      1:0][ NCNT_W-1:0]           bank_n_r;
  logic        [      1:0][  N_MAX-1:0]           adm_mask;
  logic        [N_MAX-1:0]                        bp_mask;

  // FLUSH AND CUTOFF
  logic        [SLOTS-1:0]                        releasing;
  logic        [SLOTS-1:0]                        flush_slot;
  logic        [SLOTS-1:0]                        cut_now;
  logic        [SLOTS-1:0]                        stop;
  logic        [SLOTS-1:0]                        free;
  reason_e                                        flush_reason;

  // ENGINES
  logic                                           bp_busy_r;
  logic                                           bp_busy_nxt;
  logic                                           bp_owner_r;
  logic                                           bp_owner_nxt;
  logic                                           osd_busy_r;
  logic                                           osd_busy_nxt;
  logic                                           osd_owner_r;
  logic                                           osd_owner_nxt;
  logic                                           osd_bank_r;  // bank of the OSD engine's job
  logic                                           osd_bank_nxt;
  logic        [SLOTS-1:0]                        bp_queued;
  logic        [SLOTS-1:0]                        osd_queued;
  logic        [SLOTS-1:0]                        bp_waiting;
  logic        [SLOTS-1:0]                        osd_waiting;
  logic                                           bp_both_queued;
  logic                                           bp_grant_slot;
  logic                                           osd_grant_slot;
  logic                                           bp_sel;
  logic                                           osd_sel;

  // ENGINE EVENTS
  logic                                           bp_event_slot;
  logic                                           bp_event_ok;
  logic        [SLOTS-1:0]                        bp_ok;
  logic                                           osd_event_slot;
  logic                                           osd_event_ok;
  logic        [SLOTS-1:0]                        osd_ok;
  logic                                           bp_hd_take;
  logic                                           bp_conv_take;
  logic                                           osd_done_take;
  logic        [N_MAX-1:0]                        bp_hd_masked;
  logic                                           bp_ue_take;
  logic                                           osd_ue_take;

  // MEMORY ERROR ACTS
  logic        [SLOTS-1:0]                        act;
  ram_e        [SLOTS-1:0]                        act_ram;
  mem_flag_t   [SLOTS-1:0]                        act_flag;
  logic        [SLOTS-1:0]                        act_engine_ue;
  logic        [SLOTS-1:0][   RAMS-1:0]           mark_ce;
  logic        [SLOTS-1:0][   RAMS-1:0]           mark_ue;
  logic        [SLOTS-1:0][   RAMS-1:0]           mark_ce_set;
  logic        [SLOTS-1:0][   RAMS-1:0]           mark_ue_set;
  mem_report_t [SLOTS-1:0]                        report;

  // FLUSH
  assign o_flush = i_time_step || i_sw_flush;
  assign flush_reason = i_time_step ? RSN_FLUSH_TIME : RSN_FLUSH_SW;

  // A header on the port in the flush cycle was committed in the cycle before,
  // so its job is kept.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      releasing[s] = i_released_valid && (i_released_slot == SLOT_IDX_W'(s));
      flush_slot[s] = o_flush && busy[s] && !released[s] && !releasing[s];
      cut_now[s] = cut_hit[s] && !flush_slot[s];
      stop[s] = cut_now[s] || flush_slot[s];
      free[s] = flush_slot[s] || (i_free_valid && (i_free_slot == SLOT_IDX_W'(s)));
    end
  end

  // RECORD LANES
  // A slot has at most one record a cycle: a flushed job takes no act in its
  // flush cycle, and the egress act comes after the header, when no flush
  // reaches the job.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_err_valid[s] = flush_slot[s] || report[s].ue;
      o_err_rec[s].reason = flush_slot[s] ? flush_reason
          : reason_e'(4'(RSN_MEM_SCHED) + 4'(act_ram[s]));
      o_err_rec[s].job_id = rec[s].job_id;
      o_err_rec[s].time_stamp = i_time_prev;
    end
  end

  // CUTOFF
  assign o_cut_valid = |cut_now;
  assign o_cut_slot = cut_now[1];

  // ADMISSION
  assign adm_slot = busy[0];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      admit[s] = i_adm_valid && (adm_slot == SLOT_IDX_W'(s));
    end
  end

  // The masks use N a cycle late, which keeps the parameter port off the
  // hard-decision flops. A job's bank is locked from before its frame's last
  // beat until the job leaves, so its N is stable wherever a mask is used.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      bank_n_r[b] <= i_bank_param[b].n;
    end
  end

  // Admission selects between the masks of both banks, so the admitted bank
  // reaches the hard-decision flops through one mux. A hard decision from BP
  // is taken only from the slot that holds the engine, so that mask follows
  // the owner flop rather than the tag of the event.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      adm_mask[b] = below_n(bank_n_r[b]);
    end
  end

  assign bp_mask = below_n(bank_n_r[rec[bp_owner_r].bank]);

  always_comb begin
    for (int j = 0; j < N_MAX; j++) begin
      prior_hd[j] = adm_prior[j][PRIOR_W-1] && adm_mask[i_adm_bank][j];
    end
  end

  assign adm_prior = eff_priors(
      i_bank_prior[i_adm_bank],
      i_adm_erase,
      i_bank_param2[i_adm_bank].erase,
      i_bank_param2[i_adm_bank].erase_llr
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adm_count_r <= '0;
      older_r <= 1'b0;
    end else if (i_adm_valid) begin
      adm_count_r <= adm_count_r + 1'b1;
      older_r <= adm_other;
    end
  end

  // CARRY TAKE
  // The predecessor of a window job is pending only when it holds the other
  // slot, so a job waits when the other slot holds a window job that is not
  // flushed now, and takes K in the cycle after that slot is freed. A START
  // job takes in the same cycle, loading its raw syndrome and clearing K.
  assign adm_other = !adm_slot;
  assign adm_wait = i_adm_window && busy[adm_other] && rec[adm_other].window
      && !flush_slot[adm_other];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic bank;
      bank = admit[s] ? i_adm_bank : rec[s].bank;
      take_start[s] = admit[s] ? i_adm_start : rec[s].start;
      take[s] = (admit[s] && i_adm_window && !adm_wait)
          || (slot_wait[s] && !busy[SLOTS-1-s] && !flush_slot[s]);
      take_void[s] = take[s] && !take_start[s] && carry_void;
      take_carry[s] = take_start[s] ? '0 : bank_carry[bank];
    end
  end

  assign carry_clear = |(take & take_start);

  // The update takes its bank from a flop to keep the slot input off the
  // carry shifter. The H.e check loads its slot at least two cycles before it
  // ends, so the bank taken a cycle early is the one of the updating slot.
  always_ff @(posedge i_clk) begin
    carry_bank_r <= rec[i_carry_slot].bank;
  end

  lbo_carry u_carry (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bank_param (i_bank_param),
      .i_bank_param5(i_bank_param5),
      .i_update     (i_carry_valid),
      .i_update_bank(carry_bank_r),
      .i_he         (i_carry_he),
      .i_void       (i_carry_void),
      .i_clear      (carry_clear),
      .o_carry      (bank_carry),
      .o_void       (carry_void)
  );

  // A voided check breaks the chain unless a START job already stands behind
  // it, which can only be in the other slot.
  assign o_chain_break = i_carry_void && !(busy[!i_carry_slot] && rec[!i_carry_slot].start);

  // BP GRANT AND OSD HANDOVER
  // At most one job waits for the OSD engine, because the BP engine holds the
  // slot that hands over. Two jobs wait for the BP engine only behind a window
  // job, which is granted when it has taken K, and the older job goes first.
  // The granted slot is the waiting one whether or not it stops in this
  // cycle, which keeps the flush off the engine's tag, bank and syndrome. A
  // job that stops is not started, and the younger one is granted from the
  // next cycle, when the older one no longer waits.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      bp_queued[s]   = busy[s] && (phase_r[s] == PH_WAIT_BP);
      osd_queued[s]  = busy[s] && (phase_r[s] == PH_WAIT_OSD);
      bp_waiting[s]  = bp_queued[s] && !stop[s];
      osd_waiting[s] = osd_queued[s] && !stop[s];
    end
  end

  assign bp_both_queued = &bp_queued;
  assign bp_grant_slot = bp_both_queued ? older_r : bp_queued[1];
  assign osd_grant_slot = osd_queued[1];
  assign o_bp_start = !bp_busy_r && bp_waiting[bp_grant_slot] && rec[bp_grant_slot].taken;
  assign o_osd_start = !osd_busy_r && (|osd_waiting);
  assign o_bp_release = o_osd_start;

  assign bp_sel = bp_busy_r ? bp_owner_r : bp_grant_slot;
  assign osd_sel = osd_busy_r ? osd_owner_r : osd_grant_slot;

  assign o_bp_tag.slot = bp_sel;
  assign o_bp_tag.tag = slot_tag[bp_sel];
  assign o_bp_bank = rec[bp_sel].bank;
  assign o_bp_syndrome = rec[bp_sel].syndrome;
  assign o_bp_erase = slot_erase[bp_sel];
  assign o_bp_mu = slot_mu[bp_sel];

  assign o_osd_tag.slot = osd_sel;
  assign o_osd_tag.tag = slot_tag[osd_sel];
  assign o_osd_bank = rec[osd_sel].bank;
  assign o_osd_held_bank = osd_bank_r;
  assign o_osd_syndrome = slot_osd_syndrome[osd_sel];
  assign o_osd_erase = slot_erase[osd_sel];

  // ABORTS
  assign o_bp_abort = bp_busy_r && stop[bp_owner_r];
  assign o_osd_abort = osd_busy_r && stop[osd_owner_r];

  // ENGINE EVENTS
  // An event is taken only from the engine that holds the slot, with the
  // slot's own tag, and never in or after the slot's cutoff cycle. Each slot
  // compares the tag with its own, so no slot select lies ahead of the
  // compare on the engines' event paths.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      bp_ok[s] = bp_busy_r && (bp_owner_r == SLOT_IDX_W'(s)) && (i_bp_tag.slot == SLOT_IDX_W'(s))
          && (phase_r[s] == PH_BP) && busy[s] && (slot_tag[s] == i_bp_tag.tag) && !cut_done[s]
          && !stop[s];
      osd_ok[s] = osd_busy_r && (osd_owner_r == SLOT_IDX_W'(s))
          && (i_osd_tag.slot == SLOT_IDX_W'(s)) && (phase_r[s] == PH_OSD) && busy[s]
          && (slot_tag[s] == i_osd_tag.tag) && !cut_done[s] && !stop[s];
    end
  end

  assign bp_event_slot = i_bp_tag.slot;
  assign bp_event_ok = |bp_ok;
  assign bp_hd_take = i_bp_hd_wr && bp_event_ok;
  assign bp_conv_take = i_bp_conv && bp_event_ok;
  assign bp_hd_masked = i_bp_hd & bp_mask;

  assign osd_event_slot = i_osd_tag.slot;
  assign osd_event_ok = |osd_ok;
  assign osd_done_take = i_osd_done && osd_event_ok;

  // A UE act stops the engine's work on the job. The BP engine frees itself
  // from the next cycle, and the OSD engine signals it with o_done. A UE of
  // the cluster labelling alone comes with the OSD-0 write and no o_done,
  // and the job keeps the engine for its sweep.
  assign bp_ue_take = i_bp_mem_ev && i_bp_mem_flag.ue.valid && bp_event_ok;
  assign osd_ue_take = i_osd_mem_ev && i_osd_mem_flag.ue.valid && osd_event_ok;

  // MEMORY ERROR ACTS
  // The egress act belongs to a released job and is always taken.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      logic bp_act;
      logic osd_act;
      logic egr_act;
      bp_act = i_bp_mem_ev && bp_ok[s];
      osd_act = i_osd_mem_ev && osd_ok[s];
      egr_act = i_egr_mem_ev && (i_egr_mem_slot == SLOT_IDX_W'(s));
      act[s] = bp_act || osd_act || egr_act;
      act_engine_ue[s] = (bp_act && i_bp_mem_flag.ue.valid) || (osd_act && i_osd_mem_flag.ue.valid);
      if (bp_act) begin
        act_ram[s]  = RAM_SCHED;
        act_flag[s] = i_bp_mem_flag;
      end else if (osd_act) begin
        act_ram[s]  = i_osd_mem_ram;
        act_flag[s] = i_osd_mem_flag;
      end else if (egr_act) begin
        act_ram[s]  = RAM_ADJ;
        act_flag[s] = i_egr_mem_flag;
      end else begin
        act_ram[s]  = RAM_SCHED;
        act_flag[s] = '0;
      end
    end
  end

  // REPORTS AND MARKS
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      for (int r = 0; r < RAMS; r++) begin
        mark_ce_set[s][r] = act[s] && act_flag[s].ce.valid && (act_ram[s] == ram_e'(r));
        mark_ue_set[s][r] = act[s] && act_flag[s].ue.valid && (act_ram[s] == ram_e'(r));
      end
      report[s].ce   = act[s] && act_flag[s].ce.valid && !mark_ce[s][act_ram[s]];
      report[s].ue   = act[s] && act_flag[s].ue.valid && !mark_ue[s][act_ram[s]];
      report[s].ram  = act_ram[s];
      report[s].bank = (act_ram[s] == RAM_CSTORE) ? 1'b0 : rec[s].bank;
      report[s].flag = act_flag[s];
    end
  end

  assign o_mem_report = report;

  // ENGINE OWNERSHIP
  always_comb begin
    bp_busy_nxt  = bp_busy_r;
    bp_owner_nxt = bp_owner_r;
    if (o_bp_start) begin
      bp_busy_nxt  = 1'b1;
      bp_owner_nxt = bp_grant_slot;
    end else if (o_bp_abort || bp_conv_take || bp_ue_take || o_bp_release) begin
      bp_busy_nxt = 1'b0;
    end

    osd_busy_nxt  = osd_busy_r;
    osd_owner_nxt = osd_owner_r;
    osd_bank_nxt  = osd_bank_r;
    if (o_osd_start) begin
      osd_busy_nxt  = 1'b1;
      osd_owner_nxt = osd_grant_slot;
      osd_bank_nxt  = rec[osd_grant_slot].bank;
    end else if (o_osd_abort || osd_done_take) begin
      osd_busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bp_busy_r   <= 1'b0;
      bp_owner_r  <= 1'b0;
      osd_busy_r  <= 1'b0;
      osd_owner_r <= 1'b0;
      osd_bank_r  <= 1'b0;
    end else begin
      bp_busy_r   <= bp_busy_nxt;
      bp_owner_r  <= bp_owner_nxt;
      osd_busy_r  <= osd_busy_nxt;
      osd_owner_r <= osd_owner_nxt;
      osd_bank_r  <= osd_bank_nxt;
    end
  end

  // SLOT PHASES
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      phase_nxt[s] = phase_r[s];
      if (admit[s]) begin
        phase_nxt[s] = PH_WAIT_BP;
      end else if (free[s]) begin
        phase_nxt[s] = PH_IDLE;
      end else if (cut_now[s]) begin
        phase_nxt[s] = PH_DONE;
      end else if (o_bp_start && (bp_grant_slot == SLOT_IDX_W'(s))) begin
        phase_nxt[s] = PH_BP;
      end else if (o_osd_start && (osd_grant_slot == SLOT_IDX_W'(s))) begin
        phase_nxt[s] = PH_OSD;
      end else if ((i_bp_conv || (i_bp_mem_ev && i_bp_mem_flag.ue.valid)) && bp_ok[s]) begin
        phase_nxt[s] = PH_DONE;
      end else if (i_bp_done && bp_ok[s]) begin
        phase_nxt[s] = PH_WAIT_OSD;
      end else if (i_osd_done && osd_ok[s]) begin
        phase_nxt[s] = PH_DONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        phase_r[s] <= PH_IDLE;
      end
    end else begin
      phase_r <= phase_nxt;
    end
  end

  // SLOT RECORDS
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic bp_here;
    logic osd_here;

    assign bp_here  = bp_ok[s];
    assign osd_here = osd_ok[s];

    lbo_slot_rec u_rec (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_time_base        (i_time_base),
        .i_step_now         (i_step_now),
        .i_admit            (admit[s]),
        .i_adm_job_id       (i_adm_job_id),
        .i_adm_bank         (i_adm_bank),
        .i_adm_capture      (i_adm_capture),
        .i_adm_release      (i_adm_release),
        .i_adm_syndrome     (i_adm_syndrome),
        .i_adm_erase        (i_adm_erase),
        .i_adm_mu           (i_adm_mu),
        .i_adm_soft         (i_adm_soft),
        .i_adm_window       (i_adm_window),
        .i_adm_start        (i_adm_start),
        .i_adm_wait         (adm_wait),
        .i_adm_hd           (prior_hd),
        .i_adm_tag          (adm_count_r),
        .i_take             (take[s]),
        .i_take_carry       (take_carry[s]),
        .i_take_void        (take_void[s]),
        .i_hd_wr            (i_bp_hd_wr && bp_here),
        .i_hd               (bp_hd_masked),
        .i_flips            (i_bp_flips),
        .i_iters            (i_bp_iters),
        .i_conv             (i_bp_conv && bp_here),
        .i_map_wr           (i_osd_map_wr && osd_here),
        .i_map_col          (i_osd_map_col),
        .i_map_entry        (i_osd_map_entry),
        .i_osd0_wr          (i_osd0_wr && osd_here),
        .i_osd0_rank        (i_osd0_rank),
        .i_osd0_inconsistent(i_osd0_inconsistent),
        .i_osd0_sol         (i_osd0_sol),
        .i_best_wr          (i_best_wr && osd_here),
        .i_best_sol         (i_best_sol),
        .i_best_flip_valid  (i_best_flip_valid),
        .i_best_flip_col    (i_best_flip_col),
        .i_best_scored      (i_best_scored),
        .i_best_complete    (i_best_complete),
        .i_mem_error        (act_engine_ue[s]),
        .i_mark_ce          (mark_ce_set[s]),
        .i_mark_ue          (mark_ue_set[s]),
        .i_cut              (cut_now[s]),
        .i_released         (releasing[s]),
        .i_free             (free[s]),
        .o_rec              (rec[s]),
        .o_pivots           (o_rec_pivots[s]),
        .o_erase            (slot_erase[s]),
        .o_mu               (slot_mu[s]),
        .o_osd_syndrome     (slot_osd_syndrome[s]),
        .o_tag              (slot_tag[s]),
        .o_wait             (slot_wait[s]),
        .o_mark_ce          (mark_ce[s]),
        .o_mark_ue          (mark_ue[s]),
        .o_cut_done         (cut_done[s]),
        .o_cut_hit          (cut_hit[s])
    );

    assign busy[s] = rec[s].busy;
    assign released[s] = rec[s].released;
  end

  assign o_rec = rec;
  assign o_slot_busy = busy;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      o_slot_bank[s] = rec[s].bank;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [1:0][M_MAX-1:0] row_mask;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < M_MAX; i++) begin
        row_mask[b][i] = (MCNT_W'(i) < i_bank_param[b].m);
      end
    end
  end

  a_one_cutoff :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cut_now))
  else $error("two cutoffs in one cycle");

  a_bp_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bp_start |-> !bp_busy_r)
  else $error("BP start while the engine is held");

  a_osd_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_osd_start |-> (!osd_busy_r && bp_busy_r && (bp_owner_r == osd_grant_slot)))
  else $error("OSD handover without the BP engine or with the OSD engine held");

  a_admit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adm_valid |-> !busy[adm_slot])
  else $error("admission with both slots busy");

  a_release_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_released_valid |-> (busy[i_released_slot] && cut_done[i_released_slot]
                          && !released[i_released_slot]))
  else $error("header of a slot that is free, not cut off or already sent");

  a_release_no_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_released_valid |-> !i_time_step)
  else $error("header in the flush cycle of a time step");

  a_free_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> (busy[i_free_slot] && released[i_free_slot]))
  else $error("slot freed twice or before its header");

  a_one_osd_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(osd_queued[0] && osd_queued[1]))
  else $error("two jobs waiting for the OSD engine");

  a_bp_owner_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bp_busy_r |-> (phase_r[bp_owner_r] inside {PH_BP, PH_WAIT_OSD}))
  else $error("BP engine held by a slot outside BP");

  a_osd_owner_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    osd_busy_r |-> (phase_r[osd_owner_r] == PH_OSD))
  else $error("OSD engine held by a slot outside OSD");

  a_osd_held_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    osd_busy_r |-> (osd_bank_r == o_osd_bank))
  else $error("held OSD bank differs from the bank of the engine's job");

  a_carry_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_carry_valid |-> (carry_bank_r == rec[i_carry_slot].bank))
  else $error("carry update bank differs from the bank of its slot");

  a_abort_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bp_abort |=> !bp_busy_r)
  else $error("BP engine still held after its abort");

  a_osd_abort_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_osd_abort |=> !osd_busy_r)
  else $error("OSD engine still held after its abort");

  a_flush_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_flush, o_cut_valid, o_bp_start, o_osd_start}
  ))
  else $error("sequencer control output unknown");

  a_bp_erase_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bp_busy_r |-> $stable(o_bp_erase))
  else $error("BP map changed while the engine is held");

  a_osd_erase_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) osd_busy_r |-> $stable(o_osd_erase))
  else $error("OSD map changed while the engine is held");

  a_bp_mu_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bp_busy_r |-> $stable(o_bp_mu))
  else $error("BP mu changed while the engine is held");

  a_osd_syndrome_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) osd_busy_r |-> $stable(o_osd_syndrome))
  else $error("OSD syndrome changed while the engine is held");

  a_hard_flips_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (bp_hd_take && !rec[bp_event_slot].soft_syn) |-> (i_bp_flips == '0))
  else $error("flips from BP for a hard job");

  a_flips_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bp_hd_take |-> ((i_bp_flips & ~row_mask[rec[bp_event_slot].bank]) == '0))
  else $error("flips from BP on a check at or above M");

  a_one_bp_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    bp_both_queued |-> (rec[0].window || rec[1].window))
  else $error("two jobs wait for the BP engine with no window job");

  a_bp_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bp_start |-> rec[bp_grant_slot].taken)
  else $error("BP start of a window job before its carry take");

  a_bp_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_bp_start && bp_both_queued) |-> (bp_grant_slot == older_r))
  else $error("BP granted to the younger of two waiting jobs");

  a_one_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(take))
  else $error("both slots take the carry in one cycle");

  a_carry_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_carry_valid, i_carry_void, carry_clear}
  ))
  else $error("two writes of the carry in one cycle");

  a_carry_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_carry_valid || i_carry_void) |-> (busy[i_carry_slot] && rec[i_carry_slot].window
        && i_free_valid && (i_free_slot == i_carry_slot)))
  else $error("carry update outside the check end of a window job");

  for (genvar s = 0; s < SLOTS; s++) begin : g_window_checks
    a_wait_other_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_wait[s] |-> (busy[SLOTS-1-s] ? rec[SLOTS-1-s].window : $past(
        free[SLOTS-1-s]
    )))
    else $error("slot %0d waits without a window job in the other slot", s);

    a_take_after_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_wait[s] && !busy[SLOTS-1-s] && !flush_slot[s]) |-> take[s])
    else $error("slot %0d missed its carry take", s);
  end

  a_bp_ue_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_bp_mem_ev && i_bp_mem_flag.ue.valid) |-> !(i_bp_hd_wr || i_bp_conv || i_bp_done))
  else $error("BP result with a UE act");

  a_osd_ue_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_osd_mem_ev && i_osd_mem_flag.ue.valid) |-> !i_best_wr
        && (i_osd_done ? (!i_osd0_wr || i_osd0_inconsistent)
                       : (i_osd0_wr && (i_osd_mem_ram == RAM_DENSE))))
  else $error("OSD UE act neither ending the job nor a labelling act at the OSD-0 write");

  a_bp_ue_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bp_ue_take |=> !bp_busy_r)
  else $error("BP engine still held after a UE");

  a_osd_ue_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) osd_ue_take && i_osd_done |=> !osd_busy_r)
  else $error("OSD engine still held after a UE");

  // The antecedent repeats the reset, because a one-cycle reset is over
  // before the consequent is checked.
  a_label_ue_keeps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && osd_ue_take && !i_osd_done && !o_osd_abort |=> osd_busy_r && rec[osd_owner_r].mem_error)
  else $error("OSD engine dropped or memory flag clear after a labelling UE");

  // The record's memory flag is also set by a voided carry, which does not
  // stop the job, so the handover check keeps a flag of engine UE acts alone.
  logic [SLOTS-1:0] engine_ue_r;

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!i_rst_n || admit[s]) begin
        engine_ue_r[s] <= 1'b0;
      end else if (act_engine_ue[s]) begin
        engine_ue_r[s] <= 1'b1;
      end
    end
  end

  a_no_handover_after_ue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_osd_start |-> !engine_ue_r[osd_grant_slot])
  else $error("OSD handover of a job stopped by a UE");

  a_egr_act_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_egr_mem_ev |-> (busy[i_egr_mem_slot] && released[i_egr_mem_slot]))
  else $error("H.e check act for a slot not released");

  a_osd_act_ram :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_osd_mem_ev |-> (i_osd_mem_ram inside {RAM_DENSE, RAM_CSTORE}))
  else $error("OSD act for a RAM it does not read");

  for (genvar s = 0; s < SLOTS; s++) begin : g_report_checks
    a_one_act :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {
          i_bp_mem_ev && bp_event_ok && (bp_event_slot == SLOT_IDX_W'(s)),
          i_osd_mem_ev && osd_event_ok && (osd_event_slot == SLOT_IDX_W'(s)),
          i_egr_mem_ev && (i_egr_mem_slot == SLOT_IDX_W'(s))
        }
    ))
    else $error("two memory acts for slot %0d in one cycle", s);

    a_one_record :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(flush_slot[s] && report[s].ue))
    else $error("flush and memory records for slot %0d in one cycle", s);

    a_report_unmarked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (report[s].ce || report[s].ue) |-> (busy[s] && act[s]
        && (!report[s].ce || !mark_ce[s][report[s].ram])
        && (!report[s].ue || !mark_ue[s][report[s].ram])))
    else $error("slot %0d reports a marked kind or without an act", s);

    a_report_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report[s].ue |=> !(report[s].ue && (report[s].ram == $past(
        report[s].ram
    ))))
    else $error("slot %0d reports one UE twice", s);
  end
`endif

endmodule
