// Job-level reference checker of release, order, fallback and ownership.
module lbo_job_checker
  import lbo_pkg::*;
#(
    parameter bit WINDOW_COVER = 1  // proof covers of window jobs
) (
    input logic                                     i_clk,
    input logic                                     i_rst_n,
    input logic        [    TIME_W-1:0]             i_time_base,
    input logic                                     i_sw_flush,
    input logic        [   DELAY_W-1:0]             i_delay,
    input bank_param_t [           1:0]             i_bank_param,
    input bank_param5_t [          1:0]             i_bank_param5,
    input logic                                     i_adm_valid,
    input logic        [  JOB_ID_W-1:0]             i_adm_job_id,
    input logic                                     i_adm_bank,
    input logic        [    TIME_W-1:0]             i_adm_capture,
    input logic        [    TIME_W-1:0]             i_adm_release,
    input logic                                     i_adm_soft,
    input logic                                     i_adm_window,
    input logic                                     i_adm_start,
    input logic                                     i_bp_busy,
    input logic                                     i_bp_start,
    input job_tag_t                                 i_bp_start_tag,
    input job_tag_t                                 i_bp_tag,
    input logic                                     i_bp_hd_wr,
    input logic        [    ITER_W-1:0]             i_bp_iters,
    input logic                                     i_bp_conv,
    input logic                                     i_bp_done,
    input logic                                     i_bp_mem_ue,
    input logic                                     i_osd_busy,
    input logic                                     i_osd_start,
    input job_tag_t                                 i_osd_start_tag,
    input job_tag_t                                 i_osd_tag,
    input logic                                     i_osd_map_wr,
    input logic                                     i_osd0_wr,
    input logic        [    MCNT_W-1:0]             i_osd0_rank,
    input logic                                     i_osd0_inconsistent,
    input logic                                     i_best_wr,
    input logic        [  SCORED_W-1:0]             i_best_scored,
    input logic                                     i_best_complete,
    input logic                                     i_osd_done,
    input logic                                     i_osd_mem_ue,
    input slot_rec_t   [     SLOTS-1:0]             i_rec,
    input pivot_col_t  [     SLOTS-1:0][M_MAX-1:0]  i_rec_pivots,
    input logic                                     i_cor_tvalid,
    input logic        [    AXIS_W-1:0]             i_cor_tdata,
    input logic        [BEAT_IDX_W-1:0]             i_cor_tuser,
    input logic                                     i_egr_mem_ev,
    input logic        [SLOT_IDX_W-1:0]             i_egr_mem_slot,
    input logic                                     i_egr_mem_ue
);

  localparam int COUNT_W = 10;  // cycles to the end of a check

  function automatic status_e fallback(input logic conv, input logic osd0, input logic inconsistent,
                                       input logic merged, input logic complete);
    if (conv) return ST_BP_CONVERGED;
    if (osd0 && inconsistent) return ST_OSD_INCONSISTENT;
    if (complete) return ST_SWEEP_COMPLETE;
    if (merged) return ST_SWEEP_PARTIAL;
    if (osd0) return ST_OSD0;
    return ST_BP_HD;
  endfunction

  // RESET
  // The logic is reset from a registered copy of i_rst_n, so the model is
  // cleared and the checks are off until both are high.
  logic rst_n_r;
  logic live;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  assign live = i_rst_n && rst_n_r;

  // TIME BASE, EXPECTED TIME AND FLUSH
  logic [TIME_W-1:0] time_prev_r;
  logic [TIME_W-1:0] expect_time;
  logic              expect_valid_r;  // cycle has an expected time
  logic              step_check_r;
  logic              step_now;  // discontinuity in this cycle
  logic              step_flush_r;  // flush cycle of a discontinuity
  logic              flush;

  always_ff @(posedge i_clk) begin
    time_prev_r <= i_time_base;
    if (!i_rst_n) begin
      step_check_r <= 1'b0;
      step_flush_r <= 1'b0;
      expect_valid_r <= 1'b0;
    end else begin
      step_check_r <= 1'b1;
      step_flush_r <= step_now;
      expect_valid_r <= !step_now;
    end
  end

  assign step_now = step_check_r && (i_time_base != time_prev_r + 1'b1);
  assign expect_time = time_prev_r + 1'b1;
  assign flush = step_flush_r || i_sw_flush;

  // DELAY AT THE DECISION BEAT, TWO CYCLES BEFORE ADMISSION
  logic [DELAY_W-1:0] delay_1_r;
  logic [DELAY_W-1:0] delay_2_r;

  always_ff @(posedge i_clk) begin
    delay_1_r <= i_delay;
    delay_2_r <= delay_1_r;
  end

  // JOB MODEL, ONE ENTRY PER SLOT
  logic      [  SLOTS-1:0]              held_r;  // from A + 1 to E
  logic      [  SLOTS-1:0]              sent_r;  // header sent
  logic      [  SLOTS-1:0]              cut_r;
  logic      [  SLOTS-1:0][JOB_ID_W-1:0] job_id_r;
  logic      [  SLOTS-1:0]              bank_r;
  logic      [  SLOTS-1:0]              soft_r;  // packet carries flip beats
  logic      [  SLOTS-1:0]              window_r;
  logic      [  SLOTS-1:0]              start_r;
  logic      [  SLOTS-1:0][  TIME_W-1:0] release_r;
  logic      [  SLOTS-1:0][  TIME_W-1:0] cutoff_r;
  logic      [  SLOTS-1:0][        15:0] capture_r;
  logic      [  SLOTS-1:0][   TAG_W-1:0] tag_r;
  logic      [  SLOTS-1:0][ COUNT_W-1:0] end_left_r;  // cycles to E once sent
  logic                                 older_r;
  logic      [    TAG_W-1:0]            adm_count_r;

  // ACCEPTED EVENTS PER SLOT
  logic      [  SLOTS-1:0]              conv_r;
  logic      [  SLOTS-1:0]              osd0_r;
  logic      [  SLOTS-1:0]              inconsistent_r;
  logic      [  SLOTS-1:0]              merged_r;
  logic      [  SLOTS-1:0]              complete_r;
  logic      [  SLOTS-1:0]              mem_r;  // a UE stopped part of the work
  logic      [  SLOTS-1:0]              bp_ue_r;  // a UE stopped BP
  logic      [  SLOTS-1:0][  ITER_W-1:0] iters_r;
  logic      [  SLOTS-1:0][  MCNT_W-1:0] rank_r;
  logic      [  SLOTS-1:0][SCORED_W-1:0] scored_r;

  // CARRY
  // A window job whose predecessor holds the other slot in A waits to its
  // check end E_P, takes K in T_K = E_P + 1 and may start BP from T_K + 1.
  logic      [  SLOTS-1:0]              carry_wait_r;  // from A + 1 to E_P
  logic      [  SLOTS-1:0]              carry_take_r;  // in T_K after a wait
  logic      [  SLOTS-1:0]              carry_ready_r;  // after T_K
  logic      [  SLOTS-1:0]              carry_take_void_r;  // the check before was voided
  logic      [  SLOTS-1:0]              carry_void_r;  // memory flag from T_K + 1
  logic      [  SLOTS-1:0]              carry_void_seen_r;  // from T_K + 2
  logic      [  SLOTS-1:0]              void_end;  // a UE voids the check ending here
  logic                                 pred_pending;

  // ENGINE QUEUES AND HOLDERS
  logic      [  SLOTS-1:0]              bp_wait_r;
  logic      [  SLOTS-1:0]              osd_wait_r;
  logic                                 bp_held_r;
  logic                                 bp_holder_r;
  logic                                 bp_running_r;
  logic                                 osd_held_r;
  logic                                 osd_holder_r;

  // CHECK SCHEDULE
  logic                                 check_valid_r;
  logic      [  COUNT_W-1:0]            check_left_r;  // cycles to the last scheduled E

  logic      [  SLOTS-1:0]              pending;
  logic      [  SLOTS-1:0]              flush_slot;
  logic      [  SLOTS-1:0]              cut_now;
  logic      [  SLOTS-1:0]              stop;
  logic      [  SLOTS-1:0]              free_now;
  logic      [  SLOTS-1:0]              due;
  logic                                 adm_slot;
  logic                                 oldest;
  logic                                 header_beat;
  logic                                 header_due;
  logic                                 header_slot;
  logic      [  SLOTS-1:0]              bp_wait_now;
  logic      [  SLOTS-1:0]              osd_wait_now;
  logic                                 bp_grant;
  logic                                 osd_grant;
  logic                                 bp_start_due;
  logic                                 bp_ready_wait;
  logic                                 osd_start_due;
  logic                                 bp_take;
  logic                                 osd_take;
  logic      [  SLOTS-1:0]              bp_take_slot;
  logic      [  SLOTS-1:0]              osd_take_slot;
  logic      [  SLOTS-1:0]              touched;
  logic      [  SLOTS-1:0]              map_touched;
  logic      [AXIS_W-1:0]               header_word;
  logic      [  COUNT_W-1:0]            queue_offset;
  logic      [  COUNT_W-1:0]            end_offset;
  logic      [NCNT_W-1:0]               header_n;
  logic      [MCNT_W-1:0]               header_m;
  logic                                 header_mem;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      pending[s] = held_r[s] && !sent_r[s];
      due[s] = pending[s] && expect_valid_r && (expect_time == release_r[s]);
      // A header in the flush cycle was committed a cycle before, so its job
      // is not flushed.
      flush_slot[s] = flush && pending[s] && !due[s];
      cut_now[s] = pending[s] && !cut_r[s] && !flush_slot[s] && expect_valid_r
          && (expect_time == cutoff_r[s]);
      stop[s] = cut_now[s] || flush_slot[s];
      free_now[s] = flush_slot[s] || (held_r[s] && sent_r[s] && (end_left_r[s] == '0));
    end
  end

  assign adm_slot = held_r[0];
  assign oldest = pending[older_r] ? older_r : !older_r;

  // HEADER
  assign header_beat = i_cor_tvalid && (i_cor_tuser == '0);
  assign header_due = |due;
  assign header_slot = due[1];

  // The flag of a voided check reaches a header committed after T_K.
  assign header_mem = mem_r[header_slot] || carry_void_seen_r[header_slot];

  always_comb begin
    header_word = '0;
    header_word[HDR_JOB_LSB+:JOB_ID_W] = job_id_r[header_slot];
    header_word[HDR_STATUS_LSB+:HDR_STATUS_W] = fallback(
        conv_r[header_slot],
        osd0_r[header_slot],
        inconsistent_r[header_slot],
        merged_r[header_slot],
        complete_r[header_slot]
    );
    header_word[HDR_BANK_LSB] = bank_r[header_slot];
    header_word[HDR_MEM_LSB] = header_mem;
    header_word[HDR_ITER_LSB+:ITER_W] = iters_r[header_slot];
    header_word[HDR_RANK_LSB+:HDR_RANK_W] = HDR_RANK_W'(rank_r[header_slot]);
    header_word[HDR_SCORED_LSB+:SCORED_W] = scored_r[header_slot];
    header_word[HDR_CAPTURE_LSB+:16] = capture_r[header_slot];
  end

  // END OF THE H.E CHECK, Q = max(R + PB + 1, E_prev + 1, T_K + 1), E = Q + ceil(N/8) + 6
  always_comb begin
    logic [COUNT_W-1:0] beats;
    logic [NCNT_W-1:0]  commit_n;
    header_n = i_bank_param[bank_r[header_slot]].n;
    header_m = i_bank_param[bank_r[header_slot]].m;
    commit_n = i_bank_param5[bank_r[header_slot]].nc;
    if (commit_n > header_n) commit_n = header_n;
    beats = COUNT_W'((32'(window_r[header_slot] ? commit_n : header_n) + AXIS_W - 1) / AXIS_W);
    if (soft_r[header_slot]) beats = beats + COUNT_W'((32'(header_m) + AXIS_W - 1) / AXIS_W);
    queue_offset = beats + 1'b1;
    if (check_valid_r && (check_left_r + 1'b1 > queue_offset)) begin
      queue_offset = check_left_r + 1'b1;
    end
    // The predecessor's header went first, so its end counter runs.
    if (carry_wait_r[header_slot] && (end_left_r[!header_slot] + 2'd2 > queue_offset)) begin
      queue_offset = end_left_r[!header_slot] + 2'd2;
    end
    end_offset = queue_offset + COUNT_W'((32'(header_n) + 7) / 8) + COUNT_W'(6);
  end

  // ENGINE GRANTS IN ADMISSION ORDER
  assign bp_wait_now = bp_wait_r & ~stop;
  assign osd_wait_now = osd_wait_r & ~stop;
  // An older job that stops keeps its turn for that cycle.
  assign bp_grant = bp_wait_r[older_r] ? older_r : !older_r;
  assign osd_grant = osd_wait_now[older_r] ? older_r : !older_r;
  // A window job that has not taken K holds back every job behind it.
  assign bp_ready_wait = bp_wait_now[bp_grant] && carry_ready_r[bp_grant];
  assign bp_start_due = !bp_held_r && bp_ready_wait;
  assign osd_start_due = !osd_held_r && (|osd_wait_now);

  // ACCEPTED ENGINE EVENTS
  assign bp_take = bp_held_r && bp_running_r && (i_bp_tag.slot == bp_holder_r)
      && (i_bp_tag.tag == tag_r[bp_holder_r]) && !stop[bp_holder_r] && !cut_r[bp_holder_r];
  assign osd_take = osd_held_r && (i_osd_tag.slot == osd_holder_r)
      && (i_osd_tag.tag == tag_r[osd_holder_r]) && !stop[osd_holder_r] && !cut_r[osd_holder_r];

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      bp_take_slot[s] = bp_take && (int'(bp_holder_r) == s);
      osd_take_slot[s] = osd_take && (int'(osd_holder_r) == s);
      touched[s] = (i_adm_valid && (int'(adm_slot) == s))
          || (bp_take_slot[s] && (i_bp_hd_wr || i_bp_conv || i_bp_mem_ue))
          || (osd_take_slot[s] && (i_osd_map_wr || i_osd0_wr || i_best_wr || i_osd_mem_ue));
      map_touched[s] = (i_adm_valid && (int'(adm_slot) == s)) || (osd_take_slot[s] && i_osd_map_wr);
      // T_K loads s and s xor f, and the memory flag after a voided check.
      if (carry_take_r[s]) touched[s] = 1'b1;
      void_end[s] = i_egr_mem_ev && i_egr_mem_ue && (int'(i_egr_mem_slot) == s) && window_r[s];
    end
  end

  // PREDECESSOR
  // It is the window job in the other slot unless a flush in A removes it.
  assign pred_pending = held_r[!adm_slot] && window_r[!adm_slot] && !flush_slot[!adm_slot];

  // MODEL STATE
  always_ff @(posedge i_clk) begin
    if (!live) begin
      held_r <= '0;
      sent_r <= '0;
      cut_r <= '0;
      older_r <= 1'b0;
      adm_count_r <= '0;
      bp_wait_r <= '0;
      osd_wait_r <= '0;
      bp_held_r <= 1'b0;
      bp_holder_r <= 1'b0;
      bp_running_r <= 1'b0;
      osd_held_r <= 1'b0;
      osd_holder_r <= 1'b0;
      check_valid_r <= 1'b0;
      check_left_r <= '0;
      carry_wait_r <= '0;
      carry_take_r <= '0;
      carry_ready_r <= '0;
    end else begin
      // check schedule
      if (check_valid_r) begin
        if (check_left_r == '0) begin
          check_valid_r <= 1'b0;
        end else begin
          check_left_r <= check_left_r - 1'b1;
        end
      end
      if (header_due) begin
        check_valid_r <= 1'b1;
        check_left_r <= end_offset - 1'b1;
      end

      // engine holders, a UE ends BP with no handover
      if (bp_held_r && (stop[bp_holder_r] || (bp_take && (i_bp_conv || i_bp_mem_ue))
                        || osd_start_due)) begin
        bp_held_r <= 1'b0;
      end
      if (bp_take && (i_bp_done || i_bp_mem_ue)) begin
        bp_running_r <= 1'b0;
      end
      if (bp_start_due) begin
        bp_held_r <= 1'b1;
        bp_holder_r <= bp_grant;
        bp_running_r <= 1'b1;
      end
      if (osd_held_r && (stop[osd_holder_r] || (osd_take && i_osd_done))) begin
        osd_held_r <= 1'b0;
      end
      if (osd_start_due) begin
        osd_held_r <= 1'b1;
        osd_holder_r <= osd_grant;
      end

      for (int s = 0; s < SLOTS; s++) begin
        if (stop[s]) begin
          bp_wait_r[s] <= 1'b0;
          osd_wait_r[s] <= 1'b0;
        end
        if (bp_start_due && (int'(bp_grant) == s)) bp_wait_r[s] <= 1'b0;
        if (osd_start_due && (int'(osd_grant) == s)) osd_wait_r[s] <= 1'b0;
        if (bp_take_slot[s] && i_bp_done) osd_wait_r[s] <= 1'b1;

        // slot life
        if (cut_now[s]) cut_r[s] <= 1'b1;
        if (header_due && (int'(header_slot) == s)) begin
          sent_r[s] <= 1'b1;
          end_left_r[s] <= end_offset - 1'b1;
        end else if (held_r[s] && sent_r[s]) begin
          end_left_r[s] <= end_left_r[s] - 1'b1;
        end
        if (free_now[s]) held_r[s] <= 1'b0;

        // carry
        carry_take_r[s] <= 1'b0;
        if (carry_take_r[s]) carry_ready_r[s] <= 1'b1;
        if (carry_wait_r[s] && free_now[!s]) begin
          carry_wait_r[s] <= 1'b0;
          carry_take_r[s] <= !flush_slot[s];
          carry_take_void_r[s] <= void_end[!s] && !start_r[s];
        end
        if (carry_take_r[s] && carry_take_void_r[s]) carry_void_r[s] <= 1'b1;
        carry_void_seen_r[s] <= carry_void_r[s];
        if (flush_slot[s]) begin
          carry_wait_r[s] <= 1'b0;
          carry_take_r[s] <= 1'b0;
        end

        // accepted events
        if (bp_take_slot[s] && i_bp_hd_wr) iters_r[s] <= i_bp_iters;
        if (bp_take_slot[s] && i_bp_conv) begin
          conv_r[s]  <= 1'b1;
          iters_r[s] <= i_bp_iters;
        end
        if (osd_take_slot[s] && i_osd0_wr) begin
          osd0_r[s] <= 1'b1;
          inconsistent_r[s] <= i_osd0_inconsistent;
          rank_r[s] <= i_osd0_rank;
          if (!i_osd0_inconsistent) scored_r[s] <= SCORED_W'(1);
        end
        if ((bp_take_slot[s] && i_bp_mem_ue) || (osd_take_slot[s] && i_osd_mem_ue)) begin
          mem_r[s] <= 1'b1;
        end
        if (bp_take_slot[s] && i_bp_mem_ue) bp_ue_r[s] <= 1'b1;
        if (osd_take_slot[s] && i_best_wr) begin
          merged_r[s] <= 1'b1;
          complete_r[s] <= complete_r[s] || i_best_complete;
          scored_r[s] <= i_best_scored;
        end
      end

      // admission
      if (i_adm_valid) begin
        held_r[adm_slot] <= 1'b1;
        sent_r[adm_slot] <= 1'b0;
        cut_r[adm_slot] <= 1'b0;
        job_id_r[adm_slot] <= i_adm_job_id;
        bank_r[adm_slot] <= i_adm_bank;
        soft_r[adm_slot] <= i_adm_soft;
        window_r[adm_slot] <= i_adm_window;
        start_r[adm_slot] <= i_adm_start;
        carry_wait_r[adm_slot] <= i_adm_window && pred_pending && !free_now[!adm_slot];
        carry_take_r[adm_slot] <= i_adm_window && pred_pending && free_now[!adm_slot];
        carry_ready_r[adm_slot] <= !(i_adm_window && pred_pending);
        carry_take_void_r[adm_slot] <= void_end[!adm_slot] && !i_adm_start;
        carry_void_r[adm_slot] <= 1'b0;
        carry_void_seen_r[adm_slot] <= 1'b0;
        release_r[adm_slot] <= i_adm_release;
        cutoff_r[adm_slot] <= i_adm_release - TIME_W'(CUTOFF_LEAD);
        capture_r[adm_slot] <= i_adm_capture[15:0];
        tag_r[adm_slot] <= adm_count_r;
        bp_wait_r[adm_slot] <= 1'b1;
        osd_wait_r[adm_slot] <= 1'b0;
        conv_r[adm_slot] <= 1'b0;
        osd0_r[adm_slot] <= 1'b0;
        inconsistent_r[adm_slot] <= 1'b0;
        merged_r[adm_slot] <= 1'b0;
        complete_r[adm_slot] <= 1'b0;
        mem_r[adm_slot] <= 1'b0;
        bp_ue_r[adm_slot] <= 1'b0;
        iters_r[adm_slot] <= '0;
        rank_r[adm_slot] <= '0;
        scored_r[adm_slot] <= '0;
        adm_count_r <= adm_count_r + 1'b1;
        older_r <= (held_r[!adm_slot] && !free_now[!adm_slot]) ? !adm_slot : adm_slot;
      end
    end
  end

  // RECORD OF THE PREVIOUS CYCLE
  slot_rec_t  [SLOTS-1:0]           rec_prev_r;
  pivot_col_t [SLOTS-1:0][M_MAX-1:0] map_prev_r;
  logic       [SLOTS-1:0]           touched_r;
  logic       [SLOTS-1:0]           map_touched_r;
  logic                             live_r;
  logic       [SLOTS-1:0]           rec_still;

  always_ff @(posedge i_clk) begin
    rec_prev_r <= i_rec;
    map_prev_r <= i_rec_pivots;
    touched_r <= touched;
    map_touched_r <= map_touched;
    live_r <= live;
  end

  // Busy and released change at the slot's own events, so they are left out.
  // Fields never written since reset stay unknown in simulation.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_rec_t now_rec;
      slot_rec_t prev_rec;
      now_rec = i_rec[s];
      prev_rec = rec_prev_r[s];
      now_rec.busy = 1'b0;
      now_rec.released = 1'b0;
      prev_rec.busy = 1'b0;
      prev_rec.released = 1'b0;
      rec_still[s] = !live_r
          || ((touched_r[s] || (now_rec === prev_rec))
              && (map_touched_r[s] || (i_rec_pivots[s] === map_prev_r[s])));
    end
  end

  // PROPERTIES
  logic p_release_at_r;
  logic p_release_due;
  logic p_release_sum;
  logic p_release_step_late;
  logic p_in_order;
  logic p_no_overfill;
  logic p_header_fields;
  logic p_slot_single;
  logic p_slot_free;
  logic p_bp_single;
  logic p_osd_single;
  logic p_bp_grant;
  logic p_osd_grant;
  logic p_bp_held;
  logic p_osd_held;
  logic p_stale_write;
  logic p_mem_no_handover;
  logic p_mem_bp_held;
  logic p_mem_bp_status;
  logic p_mem_bp_free;
  logic p_mem_osd_free;
  logic p_mem_header;
  logic p_mem_egress_end;
  logic p_carry_bp;
  logic bp_ue_take_r;
  logic osd_ue_take_r;
  logic [SLOTS-1:0] bp_ue_kept;

  always_ff @(posedge i_clk) begin
    bp_ue_take_r  <= live && bp_take && i_bp_mem_ue;
    osd_ue_take_r <= live && osd_take && i_osd_mem_ue && i_osd_done;
  end

  // BP TURN OF A JOB CUT OFF AT ITS GRANT
  // Both slots wait with the engine free, the older job may start and is cut
  // off in that cycle, and the younger one stays waiting.
  logic cut_turn;
  logic cut_turn_r;
  logic cut_turn_slot_r;

  assign cut_turn = (&bp_wait_r) && !bp_held_r && carry_ready_r[older_r] && cut_now[older_r]
      && !stop[!older_r];

  always_ff @(posedge i_clk) begin
    cut_turn_r <= live && cut_turn;
    cut_turn_slot_r <= !older_r;
  end

  // A job stopped in BP keeps its slot, with status BP hard decision, until
  // its header.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      bp_ue_kept[s] = !(bp_ue_r[s] && pending[s])
          || (i_rec[s].busy && (i_rec[s].status == ST_BP_HD));
    end
  end

  // 1. release rule
  assign p_release_at_r = !header_beat || header_due;
  assign p_release_due = !header_due || header_beat;
  assign p_release_sum = !i_adm_valid
      || (i_adm_release == i_adm_capture + TIME_W'(delay_2_r));
  assign p_release_step_late = !(i_adm_valid && step_flush_r);

  // 2. in-order exactly-once delivery
  assign p_in_order = !header_due || (header_slot == oldest);
  assign p_no_overfill = !i_adm_valid || !(held_r[0] && held_r[1]);

  // 3. fallback status and header fields
  assign p_header_fields = !header_beat || (i_cor_tdata == header_word);

  // 4. exclusive ownership
  assign p_slot_single = !i_adm_valid || !i_rec[adm_slot].busy;
  assign p_slot_free = ({i_rec[1].busy, i_rec[0].busy} == held_r);
  assign p_bp_single = !i_bp_start || !i_bp_busy;
  assign p_osd_single = !i_osd_start || !i_osd_busy;
  assign p_bp_grant = (i_bp_start == bp_start_due)
      && (!i_bp_start || (i_bp_start_tag == {bp_grant, tag_r[bp_grant]}));
  assign p_osd_grant = (i_osd_start == osd_start_due)
      && (!i_osd_start || (i_osd_start_tag == {osd_grant, tag_r[osd_grant]}));
  assign p_bp_held = (i_bp_busy == bp_held_r);
  assign p_osd_held = (i_osd_busy == osd_held_r);
  assign p_stale_write = &rec_still;

  // 5. memory-error acts
  assign p_mem_no_handover = !i_osd_start || !bp_ue_r[i_osd_start_tag.slot];
  assign p_mem_bp_held = &bp_ue_kept;
  assign p_mem_bp_status = !(header_beat && header_due && bp_ue_r[header_slot])
      || (i_cor_tdata[HDR_STATUS_LSB+:HDR_STATUS_W] == ST_BP_HD);
  assign p_mem_bp_free = !bp_ue_take_r || (!i_bp_busy && (i_bp_start == bp_ready_wait));
  assign p_mem_osd_free = !osd_ue_take_r || (!i_osd_busy && (i_osd_start == (|osd_wait_now)));
  assign p_mem_header = !(header_beat && header_due) || (i_cor_tdata[HDR_MEM_LSB] == header_mem);
  assign p_mem_egress_end = !i_egr_mem_ev || (held_r[i_egr_mem_slot] && sent_r[i_egr_mem_slot]
      && (end_left_r[i_egr_mem_slot] == '0));

  // 6. carry order
  assign p_carry_bp = !i_bp_start
      || !(carry_wait_r[i_bp_start_tag.slot] || carry_take_r[i_bp_start_tag.slot]);

`ifdef FORMAL
  a_release_at_r : assert property (@(posedge i_clk) !live || p_release_at_r);
  a_release_due : assert property (@(posedge i_clk) !live || p_release_due);
  a_release_sum : assert property (@(posedge i_clk) !live || p_release_sum);
  a_release_step_late : assert property (@(posedge i_clk) !live || p_release_step_late);
  a_in_order : assert property (@(posedge i_clk) !live || p_in_order);
  a_no_overfill : assert property (@(posedge i_clk) !live || p_no_overfill);
  a_header_fields : assert property (@(posedge i_clk) !live || p_header_fields);
  a_slot_single : assert property (@(posedge i_clk) !live || p_slot_single);
  a_slot_free : assert property (@(posedge i_clk) !live || p_slot_free);
  a_bp_single : assert property (@(posedge i_clk) !live || p_bp_single);
  a_osd_single : assert property (@(posedge i_clk) !live || p_osd_single);
  a_bp_grant : assert property (@(posedge i_clk) !live || p_bp_grant);
  a_osd_grant : assert property (@(posedge i_clk) !live || p_osd_grant);
  a_bp_held : assert property (@(posedge i_clk) !live || p_bp_held);
  a_osd_held : assert property (@(posedge i_clk) !live || p_osd_held);
  a_stale_write : assert property (@(posedge i_clk) !live || p_stale_write);
  a_mem_no_handover : assert property (@(posedge i_clk) !live || p_mem_no_handover);
  a_mem_bp_held : assert property (@(posedge i_clk) !live || p_mem_bp_held);
  a_mem_bp_status : assert property (@(posedge i_clk) !live || p_mem_bp_status);
  a_mem_bp_free : assert property (@(posedge i_clk) !live || p_mem_bp_free);
  a_mem_osd_free : assert property (@(posedge i_clk) !live || p_mem_osd_free);
  a_mem_header : assert property (@(posedge i_clk) !live || p_mem_header);
  a_mem_egress_end : assert property (@(posedge i_clk) !live || p_mem_egress_end);
  a_carry_bp : assert property (@(posedge i_clk) !live || p_carry_bp);

  // Only window jobs make both slots wait with the engine free.
  if (WINDOW_COVER) begin : gen_window_cover
    c_window_cut_grant : cover property (@(posedge i_clk) live && cut_turn_r && i_bp_start
        && (i_bp_start_tag.slot == cut_turn_slot_r));
  end
`else
  // A simulator takes disable iff at its current value, which turns live on in the same tick
  // whose sampled values come from the last reset cycle. After a one-cycle reset the slots
  // are cleared only at the end of that cycle, so the concurrent checks wait one cycle more.
  logic checked;

  assign checked = live && live_r;

  a_release_at_r :
  assert property (@(posedge i_clk) disable iff (!checked) header_beat |-> header_due)
  else $error("header outside the release cycle of a waiting job");

  a_release_due :
  assert property (@(posedge i_clk) disable iff (!checked) header_due |-> header_beat)
  else $error("no header at the release time of job %0h", $sampled(job_id_r[header_slot]));

  a_release_sum :
  assert property (@(posedge i_clk) disable iff (!checked)
    i_adm_valid |-> (i_adm_release == i_adm_capture + TIME_W'($past(i_delay, 2))))
  else $error("release time is not capture time plus D");

  a_release_step_late :
  assert property (@(posedge i_clk) disable iff (!checked) i_adm_valid |-> !step_flush_r)
  else $error("admission in the flush cycle of a discontinuity");

  a_in_order :
  assert property (@(posedge i_clk) disable iff (!checked) header_due |-> (header_slot == oldest))
  else $error("header of job %0h before an older job", $sampled(job_id_r[header_slot]));

  a_no_overfill :
  assert property (@(posedge i_clk) disable iff (!checked) i_adm_valid |-> !(&held_r))
  else $error("admission with both slots held");

  a_header_fields :
  assert property (@(posedge i_clk) disable iff (!checked)
    header_beat |-> (i_cor_tdata == header_word))
  else $error("header %h, expected %h", $sampled(i_cor_tdata), $sampled(header_word));

  a_slot_single :
  assert property (@(posedge i_clk) disable iff (!checked) i_adm_valid |-> !i_rec[adm_slot].busy)
  else $error("admission into a busy slot");

  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!checked)
    ({i_rec[1].busy, i_rec[0].busy} == held_r))
  else
    $error(
        "slot busy %b, expected %b", $sampled({i_rec[1].busy, i_rec[0].busy}), $sampled(held_r)
    );

  a_bp_single :
  assert property (@(posedge i_clk) disable iff (!checked) i_bp_start |-> !i_bp_busy)
  else $error("BP engine granted while busy");

  a_osd_single :
  assert property (@(posedge i_clk) disable iff (!checked) i_osd_start |-> !i_osd_busy)
  else $error("OSD engine granted while busy");

  a_bp_grant :
  assert property (@(posedge i_clk) disable iff (!checked)
    (i_bp_start == bp_start_due)
    && (!i_bp_start || (i_bp_start_tag == {bp_grant, tag_r[bp_grant]})))
  else $error("BP grant out of admission order");

  a_osd_grant :
  assert property (@(posedge i_clk) disable iff (!checked)
    (i_osd_start == osd_start_due)
    && (!i_osd_start || (i_osd_start_tag == {osd_grant, tag_r[osd_grant]})))
  else $error("OSD handover out of admission order");

  a_bp_held :
  assert property (@(posedge i_clk) disable iff (!checked) i_bp_busy == bp_held_r)
  else $error("BP engine busy %b, expected %b", $sampled(i_bp_busy), $sampled(bp_held_r));

  a_osd_held :
  assert property (@(posedge i_clk) disable iff (!checked) i_osd_busy == osd_held_r)
  else $error("OSD engine busy %b, expected %b", $sampled(i_osd_busy), $sampled(osd_held_r));

  a_stale_write :
  assert property (@(posedge i_clk) disable iff (!checked) &rec_still)
  else $error("slot record changed without an accepted write");

  a_mem_no_handover :
  assert property (@(posedge i_clk) disable iff (!checked)
    i_osd_start |-> !bp_ue_r[i_osd_start_tag.slot])
  else $error("OSD handover of job %0h after a UE in BP", $sampled(job_id_r[i_osd_start_tag.slot]));

  a_mem_bp_held :
  assert property (@(posedge i_clk) disable iff (!checked) &bp_ue_kept)
  else $error("job stopped by a UE in BP left its slot or its status BP hard decision");

  a_mem_bp_status :
  assert property (@(posedge i_clk) disable iff (!checked)
    (header_beat && header_due && bp_ue_r[header_slot])
    |-> (i_cor_tdata[HDR_STATUS_LSB+:HDR_STATUS_W] == ST_BP_HD))
  else $error("header of job %0h after a UE in BP without status BP hard decision",
              $sampled(job_id_r[header_slot]));

  a_mem_bp_free :
  assert property (@(posedge i_clk) disable iff (!checked)
    (bp_take && i_bp_mem_ue) |=> (!i_bp_busy && (i_bp_start == bp_ready_wait)))
  else $error("BP engine not free in the cycle after a UE act");

  a_mem_osd_free :
  assert property (@(posedge i_clk) disable iff (!checked)
    (osd_take && i_osd_mem_ue && i_osd_done) |=> (!i_osd_busy && (i_osd_start == (|osd_wait_now))))
  else $error("OSD engine not free in the cycle after a UE act that ended the job");

  a_mem_header :
  assert property (@(posedge i_clk) disable iff (!checked)
    (header_beat && header_due) |-> (i_cor_tdata[HDR_MEM_LSB] == header_mem))
  else
    $error(
        "header of job %0h has memory flag %b, expected %b",
        $sampled(job_id_r[header_slot]),
        $sampled(i_cor_tdata[HDR_MEM_LSB]),
        $sampled(header_mem)
    );

  a_mem_egress_end :
  assert property (@(posedge i_clk) disable iff (!checked)
    i_egr_mem_ev |-> (held_r[i_egr_mem_slot] && sent_r[i_egr_mem_slot]
                      && (end_left_r[i_egr_mem_slot] == '0)))
  else $error("H.e check act for slot %0d outside the end of its check", $sampled(i_egr_mem_slot));

  a_carry_bp :
  assert property (@(posedge i_clk) disable iff (!checked)
    i_bp_start |-> !(carry_wait_r[i_bp_start_tag.slot] || carry_take_r[i_bp_start_tag.slot]))
  else $error("BP of window job %0h started before it took the carry",
              $sampled(job_id_r[i_bp_start_tag.slot]));

  c_window_cut_grant :
  cover property (@(posedge i_clk) disable iff (!checked)
    cut_turn ##1 (i_bp_start && (i_bp_start_tag.slot == cut_turn_slot_r)));
`endif

endmodule
