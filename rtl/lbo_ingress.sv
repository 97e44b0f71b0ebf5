// Syndrome stream framing, bank binding and admission.
module lbo_ingress
  import lbo_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_port_rst_n,
    input  logic         [    TIME_W-1:0]           i_time_prev,
    input  logic                                    i_syn_tvalid,
    output logic                                    o_syn_tready,
    input  logic         [    AXIS_W-1:0]           i_syn_tdata,
    input  logic         [SYN_USER_W-1:0]           i_syn_tuser,
    input  logic                                    i_syn_tlast,
    input  logic                                    i_enable,
    input  logic         [   DELAY_W-1:0]           i_delay,
    input  logic         [           1:0]           i_bank_valid,
    input  bank_param_t  [           1:0]           i_bank_param,
    input  bank_param2_t [           1:0]           i_bank_param2,
    input  bank_param3_t [           1:0]           i_bank_param3,
    input  logic                                    i_bind_split,
    input  logic                                    i_bind_old,
    input  logic                                    i_bind_new,
    input  logic         [    TIME_W-1:0]           i_bind_boundary,
    input  logic                                    i_floor_valid,
    input  logic         [    TIME_W-1:0]           i_floor_boundary,
    input  logic         [     SLOTS-1:0]           i_slot_busy,
    input  logic                                    i_flush,
    input  logic                                    i_time_step,
    input  logic                                    i_chain_break,
    input  logic         [COLL_REF_W-1:0]           i_sent_ref,
    output logic                                    o_adm_valid,
    output logic         [  JOB_ID_W-1:0]           o_adm_job_id,
    output logic                                    o_adm_bank,
    output logic         [    TIME_W-1:0]           o_adm_capture,
    output logic         [    TIME_W-1:0]           o_adm_release,
    output logic         [     M_MAX-1:0]           o_adm_syndrome,
    output logic         [     M_MAX-1:0][MU_W-1:0] o_adm_mu,
    output logic                                    o_adm_soft,
    output logic         [     N_MAX-1:0]           o_adm_erase,
    output logic                                    o_adm_window,
    output logic                                    o_adm_start,
    output logic                                    o_rej_valid,
    output err_rec_t                                o_rej_rec
);

  localparam int HALF_W = TIME_W / 2;
  localparam int FRAME_BEATS_MAX = SOFT_BEATS_MAX + ERASE_BEATS_MAX;
  localparam int BEAT_CNT_W = $clog2(FRAME_BEATS_MAX + 2);
  localparam int LOW_W = DELAY_W;  // low part of a time that D reaches
  localparam int UP_W = TIME_W - LOW_W;
  localparam int BOUND_W = LOW_W + 2;
  localparam int PKT_W = $clog2(COR_BEATS_MAX + FLIP_BEATS_MAX + 2);
  localparam int BEAT_SHIFT = $clog2(AXIS_W);
  localparam int unsigned BEAT_ROUND = AXIS_W - 1;
  localparam int SOFT_SHIFT = $clog2(SOFT_PER_BEAT);
  localparam int unsigned SOFT_ROUND = SOFT_PER_BEAT - 1;
  localparam int BEAT_IDX_BITS = $clog2(SOFT_BEATS_MAX);
  localparam logic [SOFT_W-1:0] SOFT_MU_LIMIT = SOFT_W'(MU_MAX);
  localparam logic [BEAT_CNT_W-1:0] BEAT_SAT = BEAT_CNT_W'(FRAME_BEATS_MAX + 1);
  localparam logic [BOUND_W-1:0] LATE_BOUND = BOUND_W'(LATE_MIN);

  typedef enum logic [1:0] {
    FR_HEADER,
    FR_BODY,
    FR_DROP
  } frame_state_e;

  // FRAME STATE
  frame_state_e                                 frame_state_r;
  frame_state_e                                 frame_state_nxt;
  logic         [     BEAT_CNT_W-1:0]           beat_r;
  logic         [     BEAT_CNT_W-1:0]           beat_nxt;
  logic         [         TIME_W-1:0]           capture_r;
  logic         [       JOB_ID_W-1:0]           job_id_r;
  logic                                         kind_soft_r;
  logic                                         kind_map_r;
  logic                                         kind_start_r;
  logic         [          M_MAX-1:0]           syndrome_r;
  logic         [          M_MAX-1:0][MU_W-1:0] mu_r;
  logic         [          N_MAX-1:0]           erase_r;

  // BANK BINDING, COMPARED IN HALVES AT THE HEADER BEAT
  logic                                         bind_split_r;
  logic                                         bind_old_r;
  logic                                         bind_new_r;
  logic                                         bind_hi_gt_r;
  logic                                         bind_hi_eq_r;
  logic                                         bind_lo_ge_r;
  logic                                         frame_bank;
  logic         [         MCNT_W-1:0]           frame_m;
  logic         [     BEAT_SHIFT-1:0]           frame_n_tail;
  logic         [     BEAT_CNT_W-1:0]           frame_syn_beats;
  logic         [     BEAT_CNT_W-1:0]           frame_map_beats;
  logic         [     BEAT_CNT_W-1:0]           frame_beats;
  logic                                         frame_live;
  logic                                         frame_soft;
  logic                                         kind_err;

  // FRAME LENGTH PER BANK
  logic         [     BEAT_CNT_W-1:0]           bank_syn_beats_r   [2];
  logic         [     BEAT_CNT_W-1:0]           bank_map_beats_r   [2];
  logic         [     BEAT_CNT_W-1:0]           bank_beats_r       [2];
  logic         [          PKT_W-1:0]           bank_packet_r      [2];
  logic                                         bank_soft_r        [2];
  logic                                         bank_map_r         [2];
  logic                                         bank_window_r      [2];

  // SYNDROME BEAT STAGE
  logic                                         beat_wr_r;
  logic                                         beat_soft_r;
  logic         [  BEAT_IDX_BITS-1:0]           beat_idx_r;
  logic         [         AXIS_W-1:0]           beat_data_r;
  logic         [  SOFT_PER_BEAT-1:0]           soft_sign;
  logic         [  SOFT_PER_BEAT-1:0][MU_W-1:0] soft_mu;

  // BEAT DECODE
  logic                                         beat_fire;
  logic                                         header_beat;
  logic                                         body_beat;
  logic                                         last_beat;
  logic                                         last_expected;
  logic                                         decide;
  logic                                         framing_err;

  // ERASURE MAP
  logic         [         AXIS_W-1:0]           tail_mask;
  logic         [         AXIS_W-1:0]           map_data;
  logic         [ERASE_BEATS_MAX-1:0]           map_words;

  // STAGE 1, CYCLE AFTER THE DECISION BEAT
  logic                                         s1_valid_r;
  logic                                         s1_enable_r;
  logic         [                1:0]           s1_bank_valid_r;
  logic                                         s1_framing_r;
  logic                                         s1_kind_err_r;
  logic                                         s1_soft_r;
  logic         [          LOW_W-1:0]           s1_release_low_r;
  logic                                         s1_release_carry_r;
  logic         [          LOW_W-1:0]           s1_bound_low_r;
  logic                                         s1_bound_neg_r;
  logic                                         s1_bound_high_r;
  logic         [           UP_W-1:0]           s1_capture_inc_r;
  logic         [          PKT_W-1:0]           s1_packet_beats_r;
  logic                                         s1_floor_valid_r;
  logic                                         s1_floor_hi_lt_r;
  logic                                         s1_floor_hi_eq_r;
  logic                                         s1_floor_lo_lt_r;

  logic         [            LOW_W:0]           release_low_sum;
  logic         [        BOUND_W-1:0]           bound_sum;
  logic         [         TIME_W-1:0]           release_time;
  logic                                         now_up_gt;
  logic                                         now_up_eq;
  logic                                         now_up_eq_inc;
  logic                                         now_low_lt;
  logic                                         now_low_gt_bound;
  logic                                         age_up_zero;
  logic                                         late_low;
  logic                                         future;
  logic                                         late_time;
  logic                                         late_floor;
  logic         [          LOW_W-1:0]           lead;
  logic         [          M_MAX-1:0]           row_mask;
  reason_e                                      pre_reason;

  // STAGE 2, ADMISSION CYCLE
  logic                                         s2_valid_r;
  reason_e                                      s2_pre_reason_r;
  logic                                         s2_late_r;
  logic                                         s2_collision_r;
  logic         [         TIME_W-1:0]           s2_release_r;
  logic         [     COLL_REF_W-1:0]           s2_ref_r;
  logic         [         TIME_W-1:0]           s2_capture_r;
  logic         [         TIME_W-1:0]           s2_decision_time_r;
  logic         [       JOB_ID_W-1:0]           s2_job_id_r;
  logic                                         s2_bank_r;
  logic         [          M_MAX-1:0]           s2_row_mask_r;
  logic         [          M_MAX-1:0]           s2_mu_keep_r;
  logic                                         s2_soft_r;
  logic                                         s2_window_r;
  logic                                         s2_start_r;
  logic                                         s2_chain_need_r;
  logic         [ERASE_BEATS_MAX-1:0]           s2_map_words_r;
  logic                                         collision;
  logic                                         chain_fail;
  reason_e                                      reason;

  // CHAIN
  logic                                         chain_r;
  logic                                         chain_set;
  logic                                         chain_clear;

  // COLLISION REFERENCE, CYCLES TO IT
  logic         [     COLL_REF_W-1:0]           ref_count_r;
  logic         [     COLL_REF_W-1:0]           ref_cand_r;
  logic         [     COLL_REF_W-1:0]           ref_now;
  logic                                         ref_load_r;

  // READY
  // The ready flop takes the port reset, a cycle ahead of the logic reset, so
  // it is low from the second cycle of reset through the first cycle after it.
  logic                                         ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  assign o_syn_tready = ready_r;

  // FRAME AND PACKET LENGTHS PER BANK
  // The lengths and kind trail the bank parameters by a cycle, which keeps
  // the parameter ports off the decision beat. Frames bind only to a locked
  // bank, so its parameters have been stable for many cycles by the first
  // syndrome beat.
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      logic [BEAT_CNT_W-1:0] hard_beats;
      logic [BEAT_CNT_W-1:0] syn_beats;
      logic [BEAT_CNT_W-1:0] map_beats;
      logic [PKT_W-1:0] data_beats;
      logic [PKT_W-1:0] flip_beats;
      hard_beats = BEAT_CNT_W'((32'(i_bank_param[b].m) + BEAT_ROUND) >> BEAT_SHIFT);
      syn_beats = i_bank_param3[b].soft_syn
          ? BEAT_CNT_W'((32'(i_bank_param[b].m) + SOFT_ROUND) >> SOFT_SHIFT) : hard_beats;
      map_beats = i_bank_param2[b].erase
          ? BEAT_CNT_W'((32'(i_bank_param[b].n) + BEAT_ROUND) >> BEAT_SHIFT) : '0;
      data_beats = PKT_W'((32'(i_bank_param[b].n) + BEAT_ROUND) >> BEAT_SHIFT);
      flip_beats = i_bank_param3[b].soft_syn ? PKT_W'(hard_beats) : '0;
      bank_syn_beats_r[b] <= syn_beats;
      bank_map_beats_r[b] <= map_beats;
      bank_beats_r[b] <= syn_beats + map_beats;
      bank_packet_r[b] <= data_beats + flip_beats;
      bank_soft_r[b] <= i_bank_param3[b].soft_syn;
      bank_map_r[b] <= i_bank_param2[b].erase;
      bank_window_r[b] <= i_bank_param3[b].window;
    end
  end

  // BEAT DECODE
  assign beat_fire = i_syn_tvalid && o_syn_tready;
  assign header_beat = beat_fire && (frame_state_r == FR_HEADER);
  assign body_beat = beat_fire && (frame_state_r == FR_BODY);

  assign frame_bank =
      (bind_split_r && (bind_hi_gt_r || (bind_hi_eq_r && bind_lo_ge_r))) ? bind_new_r : bind_old_r;
  assign frame_m = i_bank_param[frame_bank].m;
  assign frame_n_tail = i_bank_param[frame_bank].n[BEAT_SHIFT-1:0];
  assign frame_syn_beats = bank_syn_beats_r[frame_bank];
  assign frame_map_beats = bank_map_beats_r[frame_bank];
  assign frame_beats = bank_beats_r[frame_bank];
  assign frame_live = i_enable && i_bank_valid[frame_bank];
  assign frame_soft = bank_soft_r[frame_bank];
  assign kind_err = (kind_soft_r != frame_soft) || (kind_map_r != bank_map_r[frame_bank])
      || (kind_start_r && !bank_window_r[frame_bank]);

  assign last_beat = (beat_r + 1'b1) == frame_beats;
  assign last_expected = body_beat && frame_live && last_beat;
  assign decide = (header_beat && i_syn_tlast) || (body_beat && (i_syn_tlast || last_expected));
  assign framing_err = !(last_expected && i_syn_tlast);

  always_comb begin
    frame_state_nxt = frame_state_r;
    beat_nxt = beat_r;
    if (header_beat) begin
      frame_state_nxt = i_syn_tlast ? FR_HEADER : FR_BODY;
      beat_nxt = '0;
    end else if (body_beat) begin
      if (i_syn_tlast) begin
        frame_state_nxt = FR_HEADER;
      end else if (last_expected) begin
        frame_state_nxt = FR_DROP;
      end
      if (beat_r != BEAT_SAT) begin
        beat_nxt = beat_r + 1'b1;
      end
    end else if (beat_fire && (frame_state_r == FR_DROP) && i_syn_tlast) begin
      frame_state_nxt = FR_HEADER;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_state_r <= FR_HEADER;
      beat_r <= '0;
    end else begin
      frame_state_r <= frame_state_nxt;
      beat_r <= beat_nxt;
    end
  end

  // HEADER CAPTURE
  always_ff @(posedge i_clk) begin
    if (header_beat) begin
      capture_r <= i_syn_tdata;
      job_id_r <= i_syn_tuser[JOB_ID_W-1:0];
      kind_soft_r <= i_syn_tuser[SYN_KIND_SOFT];
      kind_map_r <= i_syn_tuser[SYN_KIND_MAP];
      kind_start_r <= i_syn_tuser[SYN_START];
      bind_split_r <= i_bind_split;
      bind_old_r <= i_bind_old;
      bind_new_r <= i_bind_new;
      bind_hi_gt_r <= i_syn_tdata[TIME_W-1:HALF_W] > i_bind_boundary[TIME_W-1:HALF_W];
      bind_hi_eq_r <= i_syn_tdata[TIME_W-1:HALF_W] == i_bind_boundary[TIME_W-1:HALF_W];
      bind_lo_ge_r <= i_syn_tdata[HALF_W-1:0] >= i_bind_boundary[HALF_W-1:0];
    end
  end

  // SYNDROME BEAT STAGE
  // Each syndrome beat is registered first and converted in the next cycle,
  // so the soft conversion and the word decode stay off the stream input.
  // Beats past the frame's syndrome beats are stored as well, into checks at
  // or above M, which admission masks.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_wr_r <= 1'b0;
    end else begin
      beat_wr_r <= body_beat && (beat_r < BEAT_CNT_W'(SOFT_BEATS_MAX));
    end
  end

  always_ff @(posedge i_clk) begin
    if (body_beat) begin
      beat_soft_r <= frame_soft;
      beat_idx_r  <= BEAT_IDX_BITS'(beat_r);
      beat_data_r <= i_syn_tdata;
    end
  end

  // SOFT CONVERSION
  // |v| is formed on nine bits, so -128 gives 128 and saturates like any
  // value above 63.
  always_comb begin
    for (int k = 0; k < SOFT_PER_BEAT; k++) begin
      logic [SOFT_W-1:0] value;
      logic [  SOFT_W:0] magnitude;
      value = beat_data_r[SOFT_W*k+:SOFT_W];
      magnitude = value[SOFT_W-1] ? ((SOFT_W + 1)'(0) - {1'b1, value}) : {1'b0, value};
      soft_sign[k] = value[SOFT_W-1];
      soft_mu[k] = (magnitude > (SOFT_W + 1)'(SOFT_MU_LIMIT)) ? MU_W'(MU_MAX) : MU_W'(magnitude);
    end
  end

  // SYNDROME AND MU WORDS
  // The accumulators are not copied down the pipeline. The next frame's first
  // syndrome beat is written at the end of the cycle after admission at the
  // earliest.
  for (genvar i = 0; i < M_MAX; i++) begin : g_check
    localparam int HARD_BEAT = i / AXIS_W;
    localparam int SOFT_BEAT = i / SOFT_PER_BEAT;
    localparam int BYTE = i % SOFT_PER_BEAT;
    always_ff @(posedge i_clk) begin
      if (beat_wr_r) begin
        if (beat_soft_r) begin
          if (int'(beat_idx_r) == SOFT_BEAT) begin
            syndrome_r[i] <= soft_sign[BYTE];
            mu_r[i] <= soft_mu[BYTE];
          end
        end else if (int'(beat_idx_r) == HARD_BEAT) begin
          syndrome_r[i] <= beat_data_r[i%AXIS_W];
        end
      end
    end
  end

  // ERASURE MAP
  // Bits at or above N are cleared as the last map beat is written, and words
  // past the frame's map are masked at admission, so no full column mask is
  // kept. Like the syndrome, the map is not copied down the pipeline, because
  // the next frame's map beats come after its syndrome beats.
  always_comb begin
    for (int i = 0; i < AXIS_W; i++) begin
      tail_mask[i] = (frame_n_tail == '0) || (BEAT_SHIFT'(i) < frame_n_tail);
    end
  end

  assign map_data = last_beat ? (i_syn_tdata & tail_mask) : i_syn_tdata;

  for (genvar w = 0; w < ERASE_BEATS_MAX; w++) begin : g_map_word
    localparam int LSB = w * AXIS_W;
    localparam int WORD_W = (N_MAX - LSB < AXIS_W) ? (N_MAX - LSB) : AXIS_W;
    always_ff @(posedge i_clk) begin
      if (body_beat && (beat_r == frame_syn_beats + BEAT_CNT_W'(w))) begin
        erase_r[LSB+:WORD_W] <= map_data[WORD_W-1:0];
      end
    end
  end

  always_comb begin
    for (int w = 0; w < ERASE_BEATS_MAX; w++) begin
      map_words[w] = BEAT_CNT_W'(w) < frame_map_beats;
    end
  end

  // STAGE 1
  // D reaches only the low part of R = T_c + D, and the upper part takes the
  // carry in stage 2. The late bound B = T_c + D - LATE_MIN is kept as its
  // low part with two flags, which is all the compare in stage 2 needs.
  assign release_low_sum = {1'b0, capture_r[LOW_W-1:0]} + {1'b0, i_delay};
  assign bound_sum = BOUND_W'(capture_r[LOW_W-1:0]) + BOUND_W'(i_delay) - LATE_BOUND;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= decide;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      s1_enable_r <= i_enable;
      s1_bank_valid_r <= i_bank_valid;
      s1_framing_r <= framing_err;
      s1_kind_err_r <= kind_err;
      s1_soft_r <= frame_soft;
      s1_release_low_r <= release_low_sum[LOW_W-1:0];
      s1_release_carry_r <= release_low_sum[LOW_W];
      s1_bound_low_r <= bound_sum[LOW_W-1:0];
      s1_bound_neg_r <= bound_sum[BOUND_W-1];
      s1_bound_high_r <= !bound_sum[BOUND_W-1] && bound_sum[LOW_W];
      s1_capture_inc_r <= capture_r[TIME_W-1:LOW_W] + 1'b1;
      s1_packet_beats_r <= bank_packet_r[frame_bank];
      s1_floor_valid_r <= i_floor_valid;
      s1_floor_hi_lt_r <= capture_r[TIME_W-1:HALF_W] < i_floor_boundary[TIME_W-1:HALF_W];
      s1_floor_hi_eq_r <= capture_r[TIME_W-1:HALF_W] == i_floor_boundary[TIME_W-1:HALF_W];
      s1_floor_lo_lt_r <= capture_r[HALF_W-1:0] < i_floor_boundary[HALF_W-1:0];
    end
  end

  // STAGE 2
  // i_time_prev is T_L here. A frame decided on its header beat has a stale
  // capture time, but it is always rejected for framing or an earlier reason.
  assign release_time = {
    s1_release_carry_r ? s1_capture_inc_r : capture_r[TIME_W-1:LOW_W], s1_release_low_r
  };

  assign now_up_gt = i_time_prev[TIME_W-1:LOW_W] > capture_r[TIME_W-1:LOW_W];
  assign now_up_eq = i_time_prev[TIME_W-1:LOW_W] == capture_r[TIME_W-1:LOW_W];
  assign now_up_eq_inc = i_time_prev[TIME_W-1:LOW_W] == s1_capture_inc_r;
  assign now_low_lt = i_time_prev[LOW_W-1:0] < capture_r[LOW_W-1:0];
  assign now_low_gt_bound = i_time_prev[LOW_W-1:0] > s1_bound_low_r;

  // future when T_c > T_L
  assign future = !(now_up_gt || (now_up_eq && !now_low_lt));

  // Late when the age T_L - T_c exceeds D - LATE_MIN. An age past the low
  // part is always late, because D fits in it.
  assign age_up_zero = now_low_lt ? now_up_eq_inc : now_up_eq;
  assign late_low = now_low_lt ? (!s1_bound_high_r || now_low_gt_bound)
      : (s1_bound_neg_r || (!s1_bound_high_r && now_low_gt_bound));
  assign late_time = !age_up_zero || late_low;
  assign late_floor = s1_floor_valid_r
      && (s1_floor_hi_lt_r || (s1_floor_hi_eq_r && s1_floor_lo_lt_r));

  // R - T_L from the low parts alone. It is exact for every frame that the
  // future and late tests pass, because R - T_L is then between 16 and D.
  assign lead = s1_release_low_r - i_time_prev[LOW_W-1:0];

  always_comb begin
    for (int i = 0; i < M_MAX; i++) begin
      row_mask[i] = (i < int'(frame_m));
    end
  end

  always_comb begin
    if (!s1_enable_r) begin
      pre_reason = RSN_DISABLED;
    end else if (!s1_bank_valid_r[frame_bank]) begin
      pre_reason = RSN_BANK_INVALID;
    end else if (s1_framing_r || s1_kind_err_r) begin
      pre_reason = RSN_FRAMING;
    end else if (future) begin
      pre_reason = RSN_FUTURE;
    end else begin
      pre_reason = RSN_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_pre_reason_r <= pre_reason;
      s2_late_r <= late_time || late_floor;
      s2_collision_r <= (COLL_REF_W'(lead) <= ref_now);
      s2_release_r <= release_time;
      s2_ref_r <= COLL_REF_W'(lead) + COLL_REF_W'(s1_packet_beats_r) - COLL_REF_W'(2);
      s2_capture_r <= capture_r;
      s2_decision_time_r <= i_time_prev;
      s2_job_id_r <= job_id_r;
      s2_bank_r <= frame_bank;
      s2_row_mask_r <= row_mask;
      s2_mu_keep_r <= row_mask & {M_MAX{s1_soft_r}};
      s2_soft_r <= s1_soft_r;
      // The window bit and START are taken here and not at the decision beat,
      // because a frame decided on its header beat has its bank bound only
      // from stage 1, and a rejection on a window bank breaks the chain.
      s2_window_r <= bank_window_r[frame_bank];
      s2_start_r <= kind_start_r;
      s2_chain_need_r <= bank_window_r[frame_bank] && !kind_start_r;
      s2_map_words_r <= map_words;
    end
  end

  // ADMISSION DECISION
  // A time step in the cycle after the decision beat leaves R on the old time
  // base. Its flush cycle is the admission cycle, and the frame is late.
  assign collision  = s2_collision_r;
  assign chain_fail = s2_chain_need_r && (!chain_r || i_flush);

  always_comb begin
    if (s2_pre_reason_r != RSN_NONE) begin
      reason = s2_pre_reason_r;
    end else if (&i_slot_busy) begin
      reason = RSN_BUSY;
    end else if (s2_late_r || i_time_step) begin
      reason = RSN_LATE;
    end else if (collision) begin
      reason = RSN_COLLISION;
    end else if (chain_fail) begin
      reason = RSN_CHAIN;
    end else begin
      reason = RSN_NONE;
    end
  end

  assign o_adm_valid = s2_valid_r && (reason == RSN_NONE);
  assign o_adm_job_id = s2_job_id_r;
  assign o_adm_bank = s2_bank_r;
  assign o_adm_capture = s2_capture_r;
  assign o_adm_release = s2_release_r;
  assign o_adm_syndrome = syndrome_r & s2_row_mask_r;
  assign o_adm_soft = s2_soft_r;
  assign o_adm_window = s2_window_r;
  assign o_adm_start = s2_start_r;

  // A hard frame and the checks at or above M read as fully reliable.
  for (genvar i = 0; i < M_MAX; i++) begin : g_mu_out
    assign o_adm_mu[i] = mu_r[i] | {MU_W{!s2_mu_keep_r[i]}};
  end

  for (genvar w = 0; w < ERASE_BEATS_MAX; w++) begin : g_map_out
    localparam int LSB = w * AXIS_W;
    localparam int WORD_W = (N_MAX - LSB < AXIS_W) ? (N_MAX - LSB) : AXIS_W;
    assign o_adm_erase[LSB+:WORD_W] = erase_r[LSB+:WORD_W] & {WORD_W{s2_map_words_r[w]}};
  end

  assign o_rej_valid = s2_valid_r && (reason != RSN_NONE);
  assign o_rej_rec.reason = reason;
  assign o_rej_rec.job_id = s2_job_id_r;
  assign o_rej_rec.time_stamp = s2_decision_time_r;

  // CHAIN FLAG
  // A START admission wins over a break or a flush in the same cycle.
  assign chain_set = o_adm_valid && s2_start_r;
  assign chain_clear = (o_rej_valid && s2_window_r) || i_flush || i_chain_break;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chain_r <= 1'b0;
    end else if (chain_set) begin
      chain_r <= 1'b1;
    end else if (chain_clear) begin
      chain_r <= 1'b0;
    end
  end

  // COLLISION REFERENCE
  // The reference is kept as the number of cycles from now to it, 0 when it
  // is cleared or passed, so it holds its place across a discontinuity. In a
  // flush cycle it is the egress count of the last packet sent, and an
  // admission in that cycle still sets it from A + 1. A frame compares in
  // T_L + 1 with the count of that cycle, so R < T_L + count + 1 collides.
  assign ref_now = i_flush ? i_sent_ref : (ref_load_r ? ref_cand_r : ref_count_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_count_r <= '0;
      ref_load_r  <= 1'b0;
    end else begin
      ref_count_r <= (ref_now == '0) ? '0 : ref_now - 1'b1;
      ref_load_r  <= o_adm_valid;
    end
  end

  // The count in A + 1 of every decided frame is kept as a candidate, and
  // ref_now takes it in A + 1 after an admission, so o_adm_valid, which
  // settles late on the busy input, drives no wide load enable.
  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      ref_cand_r <= s2_ref_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic mu_full_from(input logic [M_MAX-1:0][MU_W-1:0] mu,
                                        input logic [MCNT_W-1:0] m);
    mu_full_from = 1'b1;
    for (int i = 0; i < M_MAX; i++) begin
      mu_full_from = mu_full_from && ((i < int'(m)) || (mu[i] == MU_W'(MU_MAX)));
    end
  endfunction

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_adm_valid && o_rej_valid))
  else $error("admission and rejection in one cycle");

  a_outcome_at_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide |-> ##2 (o_adm_valid || o_rej_valid))
  else $error("decision beat without an outcome two cycles later");

  a_admit_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adm_valid |-> !(&i_slot_busy))
  else $error("admission with both slots busy");

  a_admit_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adm_valid |=> !o_adm_valid)
  else $error("admissions in consecutive cycles");

  a_reason_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rej_valid |-> (((reason >= RSN_DISABLED) && (reason <= RSN_COLLISION))
      || (reason == RSN_CHAIN)))
  else $error("rejection reason out of range");

  a_map_below_n :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid |-> ((o_adm_erase >> i_bank_param[o_adm_bank].n) == '0))
  else $error("admitted map marks a column at or above N");

  a_no_map_on_plain_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_adm_valid && !i_bank_param2[o_adm_bank].erase) |-> (o_adm_erase == '0))
  else $error("admitted map on a bank with ERASE clear");

  a_syndrome_below_m :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid |-> ((o_adm_syndrome >> i_bank_param[o_adm_bank].m) == '0))
  else $error("admitted syndrome sets a check at or above M");

  a_soft_of_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid |-> (o_adm_soft == i_bank_param3[o_adm_bank].soft_syn))
  else $error("admitted soft bit differs from the bound bank's SOFT");

  a_hard_mu :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_adm_valid && !o_adm_soft) |-> (o_adm_mu == '1))
  else $error("hard job admitted with a reliability below 63");

  a_mu_above_m :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_adm_valid |-> mu_full_from(
      o_adm_mu, i_bank_param[o_adm_bank].m
  ))
  else $error("admitted reliability below 63 on a check at or above M");

  a_kind_rejected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide && kind_err) |-> ##2 !o_adm_valid)
  else $error("frame of the wrong kind admitted");

  a_kind_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (decide && kind_err && i_enable && i_bank_valid[frame_bank]) |-> ##2 (o_rej_valid
      && (o_rej_rec.reason == RSN_FRAMING)))
  else $error("frame of the wrong kind on a live bank not rejected for framing");

  a_window_of_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_adm_valid |-> (o_adm_window == i_bank_param3[o_adm_bank].window))
  else $error("admitted window bit differs from the bound bank's WINDOW");

  a_start_on_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_adm_valid && o_adm_start) |-> o_adm_window)
  else $error("START frame admitted on a bank with WINDOW clear");

  a_window_needs_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_adm_valid && o_adm_window && !o_adm_start) |-> (chain_r && !i_flush))
  else $error("window frame without START admitted on a broken chain");

  a_chain_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_rej_valid && (o_rej_rec.reason == RSN_CHAIN)) |-> (s2_window_r && !s2_start_r
      && (!chain_r || i_flush)))
  else $error("reason 14 for a frame that is not a window frame on a broken chain");

  a_chain_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chain_set |=> chain_r)
  else $error("chain broken after a START admission");

  a_chain_broken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!chain_set && ((o_rej_valid && s2_window_r) || i_flush || i_chain_break)) |=> !chain_r)
  else $error("chain still valid after a break");

  a_chain_mended_by_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!chain_r && !chain_set) |=> !chain_r)
  else $error("chain valid without a START admission");

  a_chain_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !chain_r)
  else $error("chain valid after reset");

  // Reference from the full times, and the previous cycle's state
  logic                  adm_valid_past;
  logic                  reset_past;
  logic [COLL_REF_W-1:0] ref_now_past;
  logic [COLL_REF_W-1:0] ref_expected;

  always_ff @(posedge i_clk) begin
    adm_valid_past <= o_adm_valid && i_rst_n;
    reset_past <= !i_rst_n;
    ref_now_past <= ref_now;
    ref_expected <= COLL_REF_W'(o_adm_release - s2_decision_time_r
        + TIME_W'(bank_packet_r[o_adm_bank]) - TIME_W'(2));
  end

  a_ref_from_admission :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    adm_valid_past |-> i_flush || (ref_now == ref_expected))
  else $error("collision reference in A + 1 is not R + 1 + PB_ref - (A + 1)");

  a_ref_counts_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (!adm_valid_past && !reset_past && !i_flush) |-> ((ref_now == '0) || (ref_now < ref_now_past)))
  else $error("collision reference moved later without an admission or a flush");

  a_ref_no_reject_when_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_valid_r && (ref_now < COLL_REF_W'(LATE_MIN))) |=> !s2_collision_r || s2_late_r
      || (s2_pre_reason_r != RSN_NONE))
  else $error("collision on a cleared or passed reference");

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_port_rst_n |=> !o_syn_tready)
  else $error("stream ready after the first cycle of reset");
`endif

endmodule
