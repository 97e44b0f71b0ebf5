// Correction gather, timed release, overflow and H.e check.
module lbo_egress
  import lbo_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_port_rst_n,
    input  logic         [    TIME_W-1:0]                  i_time_base,
    input  logic                                           i_step_now,
    input  logic                                           i_cut_valid,
    input  logic         [SLOT_IDX_W-1:0]                  i_cut_slot,
    input  slot_rec_t    [     SLOTS-1:0]                  i_rec,
    input  pivot_col_t   [     SLOTS-1:0][      M_MAX-1:0] i_rec_pivots,
    input  bank_param_t  [           1:0]                  i_bank_param,
    input  bank_param5_t [           1:0]                  i_bank_param5,
    input  logic                                           i_flush,
    output logic         [COLL_REF_W-1:0]                  o_sent_ref,
    output logic                                           o_released_valid,
    output logic         [SLOT_IDX_W-1:0]                  o_released_slot,
    output logic                                           o_free_valid,
    output logic         [SLOT_IDX_W-1:0]                  o_free_slot,
    output logic                                           o_adj_rd_en,
    output logic                                           o_adj_rd_bank,
    output logic         [     COL_W-4:0]                  o_adj_rd_addr,
    output logic         [           7:0]                  o_adj_rd_use,
    input  logic         [           7:0][ADJ_ENTRY_W-1:0] i_adj_rd_data,
    input  mem_flag_t                                      i_adj_rd_flag,
    output logic                                           o_cor_tvalid,
    input  logic                                           i_cor_tready,
    output logic         [    AXIS_W-1:0]                  o_cor_tdata,
    output logic         [BEAT_IDX_W-1:0]                  o_cor_tuser,
    output logic                                           o_cor_tlast,
    output logic                                           o_ev_released,
    output status_e                                        o_ev_status,
    output logic                                           o_ev_overflow,
    output logic                                           o_ev_he_error,
    output logic                                           o_ev_he_fallback,
    output logic                                           o_mem_ev,
    output logic         [SLOT_IDX_W-1:0]                  o_mem_slot,
    output mem_flag_t                                      o_mem_flag,
    output logic                                           o_carry_valid,
    output logic                                           o_carry_void,
    output logic         [SLOT_IDX_W-1:0]                  o_carry_slot,
    output logic         [     M_MAX-1:0]                  o_carry_he
);

  // LOCAL SIZES
  localparam int BEAT_SEL_W = (COR_BEATS_MAX > 1) ? $clog2(COR_BEATS_MAX) : 1;
  localparam int BEAT_CNT_W = $clog2(COR_BEATS_MAX + 1);
  localparam int PACKET_CNT_W = $clog2(COR_BEATS_MAX + FLIP_BEATS_MAX + 1);
  localparam int REF_CNT_W = $clog2(COR_BEATS_MAX + FLIP_BEATS_MAX + 2);
  localparam int FLIP_SEL_W = (FLIP_BEATS_MAX > 1) ? $clog2(FLIP_BEATS_MAX) : 1;
  localparam int FLIP_BITS = (2 ** FLIP_SEL_W) * AXIS_W;
  localparam int BUF_BEATS = 2 ** BEAT_SEL_W;
  localparam int BUF_BITS = BUF_BEATS * AXIS_W;
  localparam int BUF_WORDS = SLOTS * BUF_BEATS;
  localparam int BEAT_SHIFT = $clog2(AXIS_W);
  localparam int HALF_W = TIME_W / 2;

  function automatic logic [BEAT_CNT_W-1:0] beat_count(input logic [NCNT_W-1:0] n);
    logic [NCNT_W:0] padded;
    padded = {1'b0, n} + (NCNT_W + 1)'(AXIS_W - 1);
    return BEAT_CNT_W'(padded >> BEAT_SHIFT);
  endfunction

  function automatic logic [PACKET_CNT_W-1:0] flip_count(input logic [MCNT_W-1:0] m);
    logic [MCNT_W:0] padded;
    padded = {1'b0, m} + (MCNT_W + 1)'(AXIS_W - 1);
    return PACKET_CNT_W'(padded >> BEAT_SHIFT);
  endfunction

  function automatic logic is_osd_status(input status_e status);
    return (status == ST_SWEEP_COMPLETE) || (status == ST_SWEEP_PARTIAL) || (status == ST_OSD0);
  endfunction

  // GATHER SAMPLE STAGE
  logic                          gather_active_r;
  logic                          gather_active_nxt;
  logic      [   SLOT_IDX_W-1:0] gather_slot_r;
  logic      [   SLOT_IDX_W-1:0] gather_slot_nxt;
  logic      [   BEAT_SEL_W-1:0] gather_beat_r;
  logic      [   BEAT_SEL_W-1:0] gather_beat_nxt;
  // The egress reads only some fields of the slot record.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_rec_t                     gather_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          cut_bank;
  logic                          cut_window;
  logic      [       NCNT_W-1:0] gather_n_r;
  logic      [   BEAT_CNT_W-1:0] gather_words_r;  // gathered beats, ceil(N/64)
  logic      [   BEAT_CNT_W-1:0] gather_nb_r;  // data beats of the packet
  logic      [   BEAT_SHIFT-1:0] gather_tail_r;  // columns sent in the last data beat, 0 for all
  logic                          gather_last;
  logic      [       AXIS_W-1:0] sample_pivot;
  logic      [       AXIS_W-1:0] sample_sol;  // solution bit of a pivot column
  logic      [       AXIS_W-1:0] sample_hd;
  logic      [       AXIS_W-1:0] sample_flip;
  logic      [REC_FLIPS_MAX-1:0] flip_here;  // flipped column in the gathered beat
  logic      [       AXIS_W-1:0] sample_in_range;
  logic                          gather_stop;
  logic      [        SLOTS-1:0] committed_r;  // header decided, packet goes ahead

  always_comb begin
    gather_rec  = i_rec[gather_slot_r];
    gather_last = (BEAT_CNT_W'(gather_beat_r) == gather_words_r - 1'b1);

    for (int i = 0; i < AXIS_W; i++) begin
      logic [COL_W-1:0] col;
      col                = COL_W'((int'(gather_beat_r) << BEAT_SHIFT) + i);
      sample_hd[i]       = gather_rec.hd[col];
      sample_in_range[i] = ({1'b0, col} < gather_n_r);
    end
  end

  // PACKET SIZES OF EACH BANK
  // The beat counts of each bank are registered a cycle ahead, so the cutoff
  // only selects them by the slot's bank and WINDOW. This is exact because a
  // bank is locked against table writes while a job is bound to it.
  logic [1:0][    NCNT_W-1:0] bank_n_r;
  logic [1:0][BEAT_CNT_W-1:0] bank_words_r;  // ceil(N/64)
  logic [1:0][BEAT_CNT_W-1:0] bank_window_nb_r;  // ceil(NC'/64)
  logic [1:0][BEAT_SHIFT-1:0] bank_window_tail_r;
  logic [1:0][    NCNT_W-1:0] bank_commit_cols;  // NC' of a window job

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_commit_cols[b] = (i_bank_param5[b].nc < i_bank_param[b].n) ? i_bank_param5[b].nc
          : i_bank_param[b].n;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      bank_n_r[b]           <= i_bank_param[b].n;
      bank_words_r[b]       <= beat_count(i_bank_param[b].n);
      bank_window_nb_r[b]   <= beat_count(bank_commit_cols[b]);
      bank_window_tail_r[b] <= bank_commit_cols[b][BEAT_SHIFT-1:0];
    end
  end

  // N and NB are taken at the cutoff, because the slot select of the gather
  // fans out to the whole record. A window job sends only its NC' commit
  // columns, but its whole correction is gathered, because the H.e check
  // reads every column from the buffer.
  assign cut_bank   = i_rec[i_cut_slot].bank;
  assign cut_window = i_rec[i_cut_slot].window;

  always_ff @(posedge i_clk) begin
    if (i_cut_valid) begin
      gather_n_r     <= bank_n_r[cut_bank];
      gather_words_r <= bank_words_r[cut_bank];
      gather_nb_r    <= cut_window ? bank_window_nb_r[cut_bank] : bank_words_r[cut_bank];
      gather_tail_r  <= cut_window ? bank_window_tail_r[cut_bank]
          : bank_n_r[cut_bank][BEAT_SHIFT-1:0];
    end
  end

  // FLIPPED COLUMNS OF THE BEAT
  // Each flipped column is matched against the beat once and then decoded to
  // its bit, so a bit sees a 16-input OR rather than 16 column compares.
  always_comb begin
    sample_flip = '0;
    for (int k = 0; k < REC_FLIPS_MAX; k++) begin
      flip_here[k] = gather_rec.flip_valid[k]
          && ((int'(gather_rec.flip_col[k]) >> BEAT_SHIFT) == int'(gather_beat_r));
      for (int i = 0; i < AXIS_W; i++) begin
        if (flip_here[k] && (gather_rec.flip_col[k][BEAT_SHIFT-1:0] == BEAT_SHIFT'(i))) begin
          sample_flip[i] = 1'b1;
        end
      end
    end
  end

  // PIVOT COLUMNS OF THE BEAT
  // The map holds a column per pivot row. Each row in the beat is decoded to
  // its bit, and every bit ORs its rows, with and without their solution bits.
  // The record is frozen from the cutoff, so the solution sampled here is the
  // one the header reports.
  logic [M_MAX-1:0][AXIS_W-1:0] pivot_bits;

  always_comb begin
    for (int r = 0; r < M_MAX; r++) begin
      pivot_col_t entry;
      entry = i_rec_pivots[gather_slot_r][r];
      pivot_bits[r] = '0;
      if (entry.valid && ((int'(entry.col) >> BEAT_SHIFT) == int'(gather_beat_r))) begin
        pivot_bits[r][entry.col[BEAT_SHIFT-1:0]] = 1'b1;
      end
    end

    for (int i = 0; i < AXIS_W; i++) begin
      logic [M_MAX-1:0] rows;
      for (int r = 0; r < M_MAX; r++) rows[r] = pivot_bits[r][i];
      sample_pivot[i] = |rows;
      sample_sol[i]   = |(rows & gather_rec.sol);
    end
  end

  // A flush stops the gather unless its job is already committed, which can
  // happen for the last beats of a long packet.
  assign gather_stop = i_flush && !committed_r[gather_slot_r];

  always_comb begin
    gather_active_nxt = gather_active_r;
    gather_slot_nxt   = gather_slot_r;
    gather_beat_nxt   = gather_beat_r;
    if (gather_active_r) begin
      gather_beat_nxt = gather_beat_r + 1'b1;
      if (gather_last) gather_active_nxt = 1'b0;
    end
    if (i_cut_valid) begin
      gather_active_nxt = 1'b1;
      gather_slot_nxt   = i_cut_slot;
      gather_beat_nxt   = '0;
    end
    if (gather_stop) gather_active_nxt = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_active_r <= 1'b0;
      gather_slot_r   <= '0;
      gather_beat_r   <= '0;
    end else begin
      gather_active_r <= gather_active_nxt;
      gather_slot_r   <= gather_slot_nxt;
      gather_beat_r   <= gather_beat_nxt;
    end
  end

  // GATHER WRITE STAGE
  logic                  write_valid_r;
  logic [SLOT_IDX_W-1:0] write_slot_r;
  logic [BEAT_SEL_W-1:0] write_beat_r;
  logic                  write_osd_r;
  logic [    AXIS_W-1:0] write_pivot_r;
  logic [    AXIS_W-1:0] write_sol_r;
  logic [    AXIS_W-1:0] write_hd_r;
  logic [    AXIS_W-1:0] write_flip_r;
  logic [    AXIS_W-1:0] write_in_range_r;
  logic [    AXIS_W-1:0] write_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= gather_active_r && !gather_stop;
    end
  end

  always_ff @(posedge i_clk) begin
    write_slot_r     <= gather_slot_r;
    write_beat_r     <= gather_beat_r;
    write_osd_r      <= is_osd_status(gather_rec.status);
    write_pivot_r    <= sample_pivot;
    write_sol_r      <= sample_sol;
    write_hd_r       <= sample_hd;
    write_flip_r     <= sample_flip;
    write_in_range_r <= sample_in_range;
  end

  always_comb begin
    for (int i = 0; i < AXIS_W; i++) begin
      if (!write_in_range_r[i]) begin
        write_word[i] = 1'b0;
      end else if (!write_osd_r) begin
        write_word[i] = write_hd_r[i];
      end else if (write_pivot_r[i]) begin
        write_word[i] = write_sol_r[i];
      end else begin
        write_word[i] = write_flip_r[i];
      end
    end
  end

  // CORRECTION BUFFERS
  logic [SLOTS-1:0][BUF_BITS-1:0] buffer_r;
  logic [BUF_WORDS-1:0][AXIS_W-1:0] buffer_words;

  assign buffer_words = buffer_r;

  always_ff @(posedge i_clk) begin
    if (write_valid_r) buffer_r[write_slot_r][write_beat_r*AXIS_W+:AXIS_W] <= write_word;
  end

  // HEADER AND RELEASE TIME
  // R is stored with the header. R - 1, the time base of the cycle that
  // decides the header, follows in two cycles, low half first.
  logic [       SLOTS-1:0]                   armed_r;
  logic [       SLOTS-1:0]                   armed_nxt;
  logic [       SLOTS-1:0][      AXIS_W-1:0] header_r;
  logic [       SLOTS-1:0][      TIME_W-1:0] release_time_r;
  logic [       SLOTS-1:0][      TIME_W-1:0] decide_time_r;
  logic [       SLOTS-1:0][  BEAT_CNT_W-1:0] data_beats_r;
  logic [       SLOTS-1:0][PACKET_CNT_W-1:0] beats_r;  // PB, data and flip beats
  logic [       SLOTS-1:0][   REF_CNT_W-1:0] ref_beats_r;  // 1 + PB_ref, all gathered words
  logic [       SLOTS-1:0][      AXIS_W-1:0] tail_mask_r;  // columns sent in the last data beat
  logic [      AXIS_W-1:0]                   tail_mask;
  logic [       SLOTS-1:0][      AXIS_W-1:0] header_live;
  logic [PACKET_CNT_W-1:0]                   gather_fb;
  logic                                      header_load;
  logic [      AXIS_W-1:0]                   header_word;
  logic [       SLOTS-1:0]                   decide_borrow_r;
  logic                                      prep_valid_r;
  logic [  SLOT_IDX_W-1:0]                   prep_slot_r;
  logic                                      arm_valid_r;
  logic [  SLOT_IDX_W-1:0]                   arm_slot_r;

  assign header_load = gather_active_r && (gather_beat_r == '0) && !i_flush;

  always_comb begin
    header_word = '0;
    header_word[HDR_JOB_LSB+:JOB_ID_W] = gather_rec.job_id;
    header_word[HDR_STATUS_LSB+:HDR_STATUS_W] = gather_rec.status;
    header_word[HDR_BANK_LSB] = gather_rec.bank;
    header_word[HDR_MEM_LSB] = gather_rec.mem_error;
    header_word[HDR_ITER_LSB+:ITER_W] = gather_rec.iters;
    header_word[HDR_RANK_LSB+:HDR_RANK_W] = HDR_RANK_W'(gather_rec.rank);
    header_word[HDR_SCORED_LSB+:SCORED_W] = gather_rec.scored;
    header_word[HDR_CAPTURE_LSB+:16] = gather_rec.capture_time[15:0];
  end

  assign gather_fb = gather_rec.soft_syn ? flip_count(i_bank_param[gather_rec.bank].m) : '0;

  always_comb begin
    for (int i = 0; i < AXIS_W; i++) begin
      tail_mask[i] = (gather_tail_r == '0) || (BEAT_SHIFT'(i) < gather_tail_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (header_load) begin
      header_r[gather_slot_r]       <= header_word;
      release_time_r[gather_slot_r] <= gather_rec.release_time;
      data_beats_r[gather_slot_r]   <= gather_nb_r;
      beats_r[gather_slot_r]        <= PACKET_CNT_W'(gather_nb_r) + gather_fb;
      ref_beats_r[gather_slot_r]    <= REF_CNT_W'(gather_words_r) + REF_CNT_W'(gather_fb) + 1'b1;
      tail_mask_r[gather_slot_r]    <= tail_mask;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (prep_valid_r && (prep_slot_r == SLOT_IDX_W'(s))) begin
        decide_time_r[s][HALF_W-1:0] <= release_time_r[s][HALF_W-1:0] - 1'b1;
        decide_borrow_r[s] <= (release_time_r[s][HALF_W-1:0] == '0);
      end
      if (arm_valid_r && (arm_slot_r == SLOT_IDX_W'(s))) begin
        decide_time_r[s][TIME_W-1:HALF_W] <=
            release_time_r[s][TIME_W-1:HALF_W] - HALF_W'(decide_borrow_r[s]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prep_valid_r <= 1'b0;
      prep_slot_r  <= '0;
      arm_valid_r  <= 1'b0;
      arm_slot_r   <= '0;
    end else begin
      prep_valid_r <= header_load;
      prep_slot_r  <= gather_slot_r;
      arm_valid_r  <= prep_valid_r && !i_flush;
      arm_slot_r   <= prep_slot_r;
    end
  end

  // RELEASE DECISION
  // The header is committed in the cycle before its expected time R and leaves
  // from the port flops. A time step in this cycle leaves the next one without
  // an expected time, and a flush cancels every job not yet committed.
  logic [     SLOTS-1:0] release_hit;
  logic                  commit;
  logic [SLOT_IDX_W-1:0] commit_slot;

  always_comb begin
    commit_slot = '0;
    for (int s = 0; s < SLOTS; s++) begin
      release_hit[s] = armed_r[s] && (i_time_base == decide_time_r[s]);
      if (release_hit[s]) commit_slot = SLOT_IDX_W'(s);
    end
    commit = (|release_hit) && !i_step_now && !i_flush;
  end

  always_comb begin
    armed_nxt = armed_r;
    if (arm_valid_r) armed_nxt[arm_slot_r] = 1'b1;
    if (commit) armed_nxt[commit_slot] = 1'b0;
    if (i_flush) armed_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else begin
      armed_r <= armed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= '0;
    end else begin
      if (i_cut_valid) committed_r[i_cut_slot] <= 1'b0;
      if (commit) committed_r[commit_slot] <= 1'b1;
    end
  end

  // COLLISION REFERENCE OF THE LAST PACKET SENT
  // Cycles from now to h + 1 + PB_ref of the last committed header, 0 once
  // passed. The ingress takes it in a flush cycle, when the packets it
  // counted from admissions may be gone and the time base may have stepped.
  logic [REF_CNT_W-1:0] sent_ref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_ref_r <= '0;
    end else if (commit) begin
      sent_ref_r <= ref_beats_r[commit_slot];
    end else if (sent_ref_r != '0) begin
      sent_ref_r <= sent_ref_r - 1'b1;
    end
  end

  assign o_sent_ref = COLL_REF_W'(sent_ref_r);

  // DATA AND FLIP BEAT SEQUENCE
  // Beat b of a packet is loaded into the port flops in cycle R + b - 1. Flip
  // beats are read from the record itself, which is frozen until the slot is
  // freed after the check. The data word is picked by a one-hot select that
  // shifts along the buffer, so the port flops see an AND-OR of the words
  // rather than a mux on a slot and word count.
  logic                  send_active_r;
  logic                  send_active_nxt;
  logic [SLOT_IDX_W-1:0] send_slot_r;
  logic [SLOT_IDX_W-1:0] send_slot_nxt;
  logic [BEAT_IDX_W-1:0] send_beat_r;
  logic [BEAT_IDX_W-1:0] send_beat_nxt;
  logic [ BUF_WORDS-1:0] send_pick_r;  // buffer word of the next data beat
  logic [ BUF_WORDS-1:0] send_pick_nxt;
  logic                  send_last_r;
  logic                  send_last_nxt;
  logic                  send_flip_r;
  logic                  send_flip_nxt;
  logic [FLIP_SEL_W-1:0] send_flip_word_r;
  logic [FLIP_SEL_W-1:0] send_flip_word_nxt;

  always_comb begin
    send_active_nxt = send_active_r;
    send_slot_nxt = send_slot_r;
    send_beat_nxt = send_beat_r;
    send_pick_nxt = send_pick_r;
    send_last_nxt = send_last_r;
    send_flip_nxt = send_flip_r;
    send_flip_word_nxt = send_flip_word_r;

    if (send_active_r) begin
      send_beat_nxt = send_beat_r + 1'b1;
      send_pick_nxt = send_pick_r << 1;
      send_last_nxt = (send_beat_r == BEAT_IDX_W'(beats_r[send_slot_r]) - 1'b1);
      send_flip_nxt = (send_beat_r >= BEAT_IDX_W'(data_beats_r[send_slot_r]));
      send_flip_word_nxt = send_flip_r ? send_flip_word_r + 1'b1 : '0;
      if (send_last_r) send_active_nxt = 1'b0;
    end

    if (commit) begin
      send_active_nxt = 1'b1;
      send_slot_nxt = commit_slot;
      send_beat_nxt = BEAT_IDX_W'(1);
      send_pick_nxt = BUF_WORDS'(1) << (int'(commit_slot) * BUF_BEATS);
      send_last_nxt = (beats_r[commit_slot] == PACKET_CNT_W'(1));
      send_flip_nxt = 1'b0;
      send_flip_word_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_active_r <= 1'b0;
      send_slot_r <= '0;
      send_beat_r <= '0;
      send_pick_r <= '0;
      send_last_r <= 1'b0;
      send_flip_r <= 1'b0;
      send_flip_word_r <= '0;
    end else begin
      send_active_r <= send_active_nxt;
      send_slot_r <= send_slot_nxt;
      send_beat_r <= send_beat_nxt;
      send_pick_r <= send_pick_nxt;
      send_last_r <= send_last_nxt;
      send_flip_r <= send_flip_nxt;
      send_flip_word_r <= send_flip_word_nxt;
    end
  end

  // CORRECTION PORT
  // Every port signal is a flop on the port reset, which runs a cycle ahead of
  // the logic reset. The header word is selected in front of them in its
  // deciding cycle.
  logic                  cor_valid_r;
  logic                  cor_header_r;
  logic [SLOT_IDX_W-1:0] cor_slot_r;
  logic [    AXIS_W-1:0] cor_data_r;
  logic [BEAT_IDX_W-1:0] cor_user_r;
  logic                  cor_last_r;
  logic [    AXIS_W-1:0] cor_data_nxt;
  logic [    AXIS_W-1:0] send_keep;  // columns of the beat that are sent
  logic [BUF_WORDS-1:0][AXIS_W-1:0] send_word_mask;
  logic [ FLIP_BITS-1:0] send_flips;

  assign send_flips = FLIP_BITS'(i_rec[send_slot_r].flips);

  // The tail mask enters each word's select from registers, so the commit
  // select that follows the time-base compare stays one level deep.
  always_comb begin
    send_keep = send_last_r ? tail_mask_r[send_slot_r] : '1;
    for (int k = 0; k < BUF_WORDS; k++) begin
      send_word_mask[k] = send_keep & {AXIS_W{send_pick_r[k]}};
    end
  end

  // The memory flag of the record is ORed in at the commit, because a window
  // job that takes a voided carry sets it after its header was gathered. No
  // other write of the flag comes after the cutoff. The last data beat drops
  // the columns at or above NC' of a window job, which stay in the buffer for
  // the check. The columns at or above N are already 0.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      header_live[s] = header_r[s];
      header_live[s][HDR_MEM_LSB] = header_r[s][HDR_MEM_LSB] || i_rec[s].mem_error;
    end
  end

  // The port flops load only in a commit or a packet, and a commit never
  // falls inside a packet, so the header is picked by the send state rather
  // than by the time-base compare, which then reaches only the load enable.
  always_comb begin
    if (!send_active_r) begin
      cor_data_nxt = header_live[commit_slot];
    end else if (send_flip_r) begin
      cor_data_nxt = send_flips[send_flip_word_r*AXIS_W+:AXIS_W];
    end else begin
      cor_data_nxt = '0;
      for (int k = 0; k < BUF_WORDS; k++) begin
        cor_data_nxt = cor_data_nxt | (buffer_words[k] & send_word_mask[k]);
      end
    end
  end

  // The port flops also idle in the last cycle of the logic reset, because a
  // reset one cycle long would otherwise let a job it removes commit a header.
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n || !i_rst_n) begin
      cor_valid_r  <= 1'b0;
      cor_header_r <= 1'b0;
      cor_slot_r   <= '0;
      cor_data_r   <= '0;
      cor_user_r   <= '0;
      cor_last_r   <= 1'b0;
    end else begin
      cor_valid_r  <= commit || send_active_r;
      cor_header_r <= commit;
      cor_slot_r   <= commit ? commit_slot : send_slot_r;
      cor_user_r   <= (send_active_r && !commit) ? send_beat_r : '0;
      cor_last_r   <= send_active_r && send_last_r && !commit;
      if (commit || send_active_r) cor_data_r <= cor_data_nxt;
    end
  end

  assign o_cor_tvalid     = cor_valid_r;
  assign o_cor_tdata      = cor_data_r;
  assign o_cor_tuser      = cor_user_r;
  assign o_cor_tlast      = cor_last_r;

  assign o_released_valid = cor_header_r;
  assign o_released_slot  = cor_slot_r;
  assign o_ev_released    = cor_header_r;
  assign o_ev_status      = status_e'(cor_data_r[HDR_STATUS_LSB+:HDR_STATUS_W]);

  // OVERFLOW
  logic beat_lost;
  logic packet_lost_r;
  logic packet_lost;
  logic overflow_r;

  assign beat_lost   = cor_valid_r && !i_cor_tready;
  assign packet_lost = !cor_header_r && packet_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_lost_r <= 1'b0;
      overflow_r    <= 1'b0;
    end else begin
      packet_lost_r <= packet_lost || beat_lost;
      overflow_r    <= beat_lost && !packet_lost;
    end
  end

  assign o_ev_overflow = overflow_r;

  // H.E CHECK AND CARRY
  logic                        send_done;
  logic [SLOTS-1:0][N_MAX-1:0] check_buffer;

  assign send_done = cor_valid_r && cor_last_r;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) check_buffer[s] = buffer_r[s][N_MAX-1:0];
  end

  lbo_he_check u_he_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_send_done     (send_done),
      .i_send_slot     (cor_slot_r),
      .i_rec           (i_rec),
      .i_bank_param    (i_bank_param),
      .i_bank_param5   (i_bank_param5),
      .i_buffer        (check_buffer),
      .o_adj_rd_en     (o_adj_rd_en),
      .o_adj_rd_bank   (o_adj_rd_bank),
      .o_adj_rd_addr   (o_adj_rd_addr),
      .o_adj_rd_use    (o_adj_rd_use),
      .i_adj_rd_data   (i_adj_rd_data),
      .i_adj_rd_flag   (i_adj_rd_flag),
      .o_free_valid    (o_free_valid),
      .o_free_slot     (o_free_slot),
      .o_ev_he_error   (o_ev_he_error),
      .o_ev_he_fallback(o_ev_he_fallback),
      .o_mem_ev        (o_mem_ev),
      .o_mem_slot      (o_mem_slot),
      .o_mem_flag      (o_mem_flag),
      .o_carry_valid   (o_carry_valid),
      .o_carry_void    (o_carry_void),
      .o_carry_slot    (o_carry_slot),
      .o_carry_he      (o_carry_he)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_cut_while_gathering :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cut_valid |-> !gather_active_r || i_flush)
  else $error("cutoff while the previous gather runs");
  a_pick_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(send_pick_r))
  else $error("two buffer words picked for one beat");
  a_header_during_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> !send_active_r)
  else $error("header released inside another packet");
  for (genvar s = 0; s < SLOTS; s++) begin : g_armed
    a_armed_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      armed_r[s] |-> (i_rec[s].busy && !i_rec[s].released))
    else $error("slot %0d armed for release while free or already released", s);
  end
  a_one_release_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(release_hit))
  else $error("two slots release in one cycle");
  a_beats_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_cor_tvalid, o_cor_tlast, o_cor_tuser, o_released_valid, o_free_valid}
  ))
  else $error("egress control output unknown");
  // PB from the record and the bank, apart from the stored count
  int expect_pb;

  always_comb begin
    logic bank;
    int   commit_cols;
    bank = i_rec[cor_slot_r].bank;
    commit_cols = int'(i_bank_param[bank].n);
    if (i_rec[cor_slot_r].window && (int'(i_bank_param5[bank].nc) < commit_cols)) begin
      commit_cols = int'(i_bank_param5[bank].nc);
    end
    expect_pb = (commit_cols + AXIS_W - 1) / AXIS_W;
    if (i_rec[cor_slot_r].soft_syn) expect_pb += (int'(i_bank_param[bank].m) + AXIS_W - 1) / AXIS_W;
  end

  // 1 + PB_ref of the packet on the port, and the count a cycle before
  int                   expect_ref;
  logic                 commit_past;
  logic [REF_CNT_W-1:0] sent_ref_past;

  // A reset in the previous cycle counts as a reload, because the count is
  // cleared there.
  always_ff @(posedge i_clk) begin
    commit_past   <= commit || !i_rst_n;
    sent_ref_past <= (sent_ref_r == '0) ? '0 : sent_ref_r - 1'b1;
  end

  always_comb begin
    logic bank;
    bank = i_rec[cor_slot_r].bank;
    expect_ref = 1 + (int'(i_bank_param[bank].n) + AXIS_W - 1) / AXIS_W;
    if (i_rec[cor_slot_r].soft_syn) begin
      expect_ref += (int'(i_bank_param[bank].m) + AXIS_W - 1) / AXIS_W;
    end
  end

  a_sent_ref_at_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cor_header_r |-> (int'(sent_ref_r) == expect_ref))
  else $error("reference count in the header cycle is not 1 + PB_ref");
  a_sent_ref_counts_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !commit_past |-> (sent_ref_r == sent_ref_past))
  else $error("reference count moved other than by one without a commit");
  a_header_after_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> (sent_ref_r <= 1))
  else $error("header before the collision reference of the packet before it");
  a_flushed_gather_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_flush && gather_active_r && !committed_r[gather_slot_r]) |=> !gather_active_r
      && !write_valid_r)
  else $error("gather of a flushed job goes on after its flush cycle");
  a_tlast_at_pb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_port_rst_n)
    (cor_valid_r && !cor_header_r) |-> (cor_last_r == (int'(cor_user_r) == expect_pb)))
  else $error("TLAST not on beat PB");
  a_beats_follow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_port_rst_n)
    (cor_valid_r && !cor_last_r) |=>
      (cor_valid_r && !cor_header_r && (cor_user_r == $past(
      cor_user_r
  ) + 1'b1)))
  else $error("packet beat missing or out of order");
  a_flip_beats_soft :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (send_active_r && send_flip_r) |-> i_rec[send_slot_r].soft_syn)
  else $error("flip beat in the packet of a hard job");
  a_cut_sizes_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cut_valid |-> (bank_n_r[cut_bank] == i_bank_param[cut_bank].n)
        && (bank_words_r[cut_bank] == beat_count(i_bank_param[cut_bank].n))
        && (bank_window_nb_r[cut_bank] == beat_count(bank_commit_cols[cut_bank]))
        && (bank_window_tail_r[cut_bank] == bank_commit_cols[cut_bank][BEAT_SHIFT-1:0]))
  else $error("bank table of a bound job changed in the cycle before its cutoff");
  a_tvalid_in_reset :
  assert property (@(posedge i_clk) !i_port_rst_n |=> !o_cor_tvalid)
  else $error("correction beat after the first cycle of reset");
`endif

endmodule
