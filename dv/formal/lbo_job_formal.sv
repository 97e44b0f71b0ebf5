// Formal harness of the job path with free engines, code store and registers.
module lbo_job_formal
  import lbo_pkg::*;
#(
    parameter int DELAY_LIMIT = 20,  // largest D the solver sees
    parameter bit TIME_STEPS  = 0,   // allow time-base discontinuities
    parameter bit TIME_FIXED  = 1,   // start the time base at TIME_START
    parameter bit DATA_FIXED  = 0,   // tie correction data to zero
    parameter bit REUSE       = 0,   // deep restrictions in every run
    parameter int SPLIT       = 0,   // if nonzero, full runs end at this step
    parameter bit QUIET       = 0,   // engines send nothing in deep runs
    parameter bit DEEP_FLUSH  = 0,   // software flushes also in deep runs
    parameter bit WINDOW_FREE = 0    // WINDOW, START and PARAM5 free
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [TIME_W-1:0] i_time_base,
    input logic i_deep,  // with SPLIT, the run takes the deep restrictions

    // SYNDROME STREAM
    input logic                  i_syn_tvalid,
    input logic [    AXIS_W-1:0] i_syn_tdata,
    input logic [SYN_USER_W-1:0] i_syn_tuser,
    input logic                  i_syn_tlast,
    input logic                  i_cor_tready,

    // REGISTERS AND CODE STORE
    input bank_param_t [           1:0]             i_bank_param,
    input bank_param2_t [          1:0]             i_bank_param2,
    input bank_param3_t [          1:0]             i_bank_param3,
    input bank_param4_t [          1:0]             i_bank_param4,  // read by no unit of the harness
    input bank_param5_t [          1:0]             i_bank_param5,
    input logic                                     i_enable,
    input logic [   DELAY_W-1:0]                    i_delay,
    input logic                                     i_sw_flush,
    input logic [           1:0]                    i_bank_valid,
    input logic [           1:0][N_MAX-1:0][PRIOR_W-1:0] i_bank_prior,
    input logic                                     i_bind_split,
    input logic                                     i_bind_old,
    input logic                                     i_bind_new,
    input logic [    TIME_W-1:0]                    i_bind_boundary,
    input logic                                     i_floor_valid,
    input logic [    TIME_W-1:0]                    i_floor_boundary,
    input logic [           7:0][ADJ_ENTRY_W-1:0]   i_adj_rd_data,
    input mem_flag_t                                i_adj_rd_flag,

    // BP ENGINE OUTPUTS
    input logic                      i_bp_stray,
    input job_tag_t                  i_bp_tag,
    input logic                      i_bp_hd_wr,
    input logic        [N_MAX-1:0]   i_bp_hd,
    input logic        [M_MAX-1:0]   i_bp_flips,
    input logic        [ITER_W-1:0]  i_bp_iters,
    input logic                      i_bp_conv,
    input logic                      i_bp_done,
    input logic                      i_bp_mem_ev,
    input mem_flag_t                 i_bp_mem_flag,

    // OSD ENGINE OUTPUTS
    input logic                               i_osd_stray,
    input job_tag_t                           i_osd_tag,
    input logic                               i_osd_map_wr,
    input logic       [   COL_W-1:0]          i_osd_map_col,
    input map_entry_t                         i_osd_map_entry,
    input logic                               i_osd0_wr,
    input logic       [  MCNT_W-1:0]          i_osd0_rank,
    input logic                               i_osd0_inconsistent,
    input logic       [   M_MAX-1:0]          i_osd0_sol,
    input logic                               i_best_wr,
    input logic       [   M_MAX-1:0]          i_best_sol,
    input logic       [REC_FLIPS_MAX-1:0]          i_best_flip_valid,
    input logic       [REC_FLIPS_MAX-1:0][COL_W-1:0] i_best_flip_col,
    input logic       [SCORED_W-1:0]          i_best_scored,
    input logic                               i_best_complete,
    input logic                               i_osd_done,
    input logic                               i_osd_mem_ev,
    input ram_e                               i_osd_mem_ram,
    input mem_flag_t                          i_osd_mem_flag
);

  // The fixed start puts a carry out of bit 31 of the time base in the
  // twelfth cycle, so release and cutoff times straddle it.
  localparam logic [TIME_W-1:0] TIME_START = 64'h0000_0001_ffff_fff4;

  // FIRST CYCLE
  logic                     started_r = 1'b0;
  logic        [TIME_W-1:0] time_prev_r;
  bank_param_t [       1:0] bank_param;
  bank_param_t [       1:0] bank_param_prev_r;
  bank_param3_t [      1:0] bank_param3;
  bank_param5_t [      1:0] bank_param5;
  bank_param5_t [      1:0] bank_param5_prev_r;
  bank_param2_t [      1:0] bank_param2_prev_r;
  bank_param3_t [      1:0] bank_param3_prev_r;
  bank_param4_t [      1:0] bank_param4_prev_r;
  logic        [DELAY_W-1:0] delay_prev_r;
  logic                     body_beat_r;  // next beat is a syndrome beat
  logic                     syn_tready;
  logic                     deep_r;
  logic        [       5:0] step_r;
  logic                     deep;
  logic                     quiet;  // engines send nothing

  assign bank_param = i_bank_param;

  // Without WINDOW_FREE, WINDOW is tied to zero and PARAM5 to its reset value,
  // so every START frame is rejected as a framing error. They are constants,
  // not assumptions, so that synthesis removes the carry logic from the model.
  always_comb begin
    bank_param3 = i_bank_param3;
    for (int b = 0; b < 2; b++) begin
      if (WINDOW_FREE) begin
        bank_param5[b] = i_bank_param5[b];
      end else begin
        bank_param3[b].window = 1'b0;
        bank_param5[b].nc = NCNT_W'(N_MAX);
        bank_param5[b].sh = '0;
      end
    end
  end

  assign deep = REUSE || ((SPLIT != 0) && i_deep);
  assign quiet = QUIET && deep;

  // The units take a registered copy of the reset input, and the port flops
  // and the time reference take the input itself.
  logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    time_prev_r <= i_time_base;
    bank_param_prev_r <= i_bank_param;
    bank_param2_prev_r <= i_bank_param2;
    bank_param3_prev_r <= i_bank_param3;
    bank_param4_prev_r <= i_bank_param4;
    bank_param5_prev_r <= i_bank_param5;
    delay_prev_r <= i_delay;
    deep_r <= i_deep;
    if (!started_r) begin
      step_r <= '0;
    end else if (step_r != '1) begin
      step_r <= step_r + 1'b1;
    end
    if (!i_rst_n) begin
      body_beat_r <= 1'b0;
    end else if (i_syn_tvalid && syn_tready) begin
      body_beat_r <= !body_beat_r;
    end
  end

  // ENVIRONMENT
  always_comb begin
    // Two cycles of reset at the start clear the logic behind its registered
    // reset.
    if (!started_r || (step_r == '0)) assume (!i_rst_n);
    assume (i_delay <= DELAY_W'(DELAY_LIMIT));
    // no wrap of the 64-bit time base
    assume (i_time_base[TIME_W-1:16] != '1);
    if (TIME_FIXED && !started_r) assume (i_time_base == TIME_START);
    if (started_r && !TIME_STEPS) assume (i_time_base == time_prev_r + 1'b1);
    // both banks stay loaded, and no table write reaches a bound bank
    if (started_r) begin
      assume (i_bank_param == bank_param_prev_r);
      assume (i_bank_param2 == bank_param2_prev_r);
      assume (i_bank_param3 == bank_param3_prev_r);
      assume (i_bank_param4 == bank_param4_prev_r);
      assume (i_bank_param5 == bank_param5_prev_r);
    end
    // Header checks do not read correction bits, so a task may fix them.
    if (DATA_FIXED || deep) begin
      assume (i_bp_hd == '0);
      assume (i_bp_flips == '0);
      assume (i_osd0_sol == '0);
      assume (i_best_sol == '0);
      assume (i_best_flip_valid == '0);
      assume (i_osd_map_entry == '0);
      assume (i_bank_prior == '0);
    end
    // A deep run keeps only what slot reuse needs: no reset after the start,
    // both banks valid and enabled, no flush, no stray engine write, a fixed
    // D, well-formed frames captured on their header beat and codes of at most
    // eight columns, so that an H.e check takes eight cycles.
    if (deep) begin
      if (started_r && (step_r != '0)) assume (i_rst_n);
      assume (i_enable && (i_bank_valid == 2'b11) && !i_bind_split && !i_floor_valid);
      assume (!i_bp_stray && !i_osd_stray);
      if (!DEEP_FLUSH) assume (!i_sw_flush);
      for (int b = 0; b < 2; b++) assume (bank_param[b].n <= NCNT_W'(8));
      if (started_r) assume (i_delay == delay_prev_r);
      assume (i_syn_tlast == body_beat_r);
      if (!body_beat_r) assume (i_syn_tdata == i_time_base);
      // A soft frame of at most eight checks also has one syndrome beat, and
      // no frame carries a map.
      for (int b = 0; b < 2; b++) begin
        assume (!i_bank_param2[b].erase);
        if (i_bank_param3[b].soft_syn) assume (bank_param[b].m <= MCNT_W'(8));
      end
      if (!body_beat_r) begin
        assume (!i_syn_tuser[SYN_KIND_MAP]);
        assume (i_syn_tuser[SYN_KIND_SOFT] == i_bank_param3[i_bind_old].soft_syn);
      end
    end
    // A split run chooses once between the full environment, cut short at
    // SPLIT steps, and the deep restrictions with frames back to back.
    if (started_r) assume (i_deep == deep_r);
    if ((SPLIT != 0) && !i_deep && started_r) assume (step_r < 6'(SPLIT));
    if ((SPLIT != 0) && i_deep) assume (i_syn_tvalid);
    if (quiet) begin
      assume (!i_bp_hd_wr && !i_bp_conv && !i_bp_done && !i_bp_mem_ev);
      assume (!i_osd_map_wr && !i_osd0_wr && !i_best_wr && !i_osd_done && !i_osd_mem_ev);
    end
    for (int b = 0; b < 2; b++) begin
      assume ((bank_param[b].n >= 1) && (bank_param[b].n <= N_MAX));
      assume ((bank_param[b].m >= 1) && (bank_param[b].m <= M_MAX));
      assume ((bank_param[b].sched_len >= 1) && (bank_param[b].sched_len <= SCHED_SLOTS));
      assume (bank_param[b].iters >= 1 && bank_param[b].iters <= ITER_MAX);
      assume (bank_param[b].alpha <= ALPHA_MAX);
      assume (bank_param[b].lambda <= LAMBDA_MAX);
      assume (i_bank_param3[b].order <= ORDER_W'(ORDER_MAX));
      assume (!(i_bank_param3[b].cluster && i_bank_param3[b].osd_e));
      // Software never sets WINDOW with SOFT.
      if (WINDOW_FREE) begin
        if (i_bank_param3[b].window) assume (!i_bank_param3[b].soft_syn);
        assume ((i_bank_param5[b].nc >= 1) && (i_bank_param5[b].nc <= N_MAX));
        assume (i_bank_param5[b].sh <= M_MAX);
      end
      for (int g = 1; g < LAYER_BOUNDS; g++) assume (i_bank_param4[b][g] >= i_bank_param4[b][g-1]);
    end
  end

  // DEVICE NETS
  logic                        adm_valid;
  logic       [JOB_ID_W-1:0]   adm_job_id;
  logic                        adm_bank;
  logic       [  TIME_W-1:0]   adm_capture;
  logic       [  TIME_W-1:0]   adm_release;
  logic       [   M_MAX-1:0]   adm_syndrome;
  logic       [   M_MAX-1:0][MU_W-1:0] adm_mu;
  logic       [   N_MAX-1:0]   adm_erase;
  logic                        adm_soft;
  logic                        adm_window;
  logic                        adm_start;
  logic                        chain_break;
  logic       [COLL_REF_W-1:0]   sent_ref;
  logic                        carry_valid;
  logic                        carry_void;
  logic       [SLOT_IDX_W-1:0] carry_slot;
  logic       [   M_MAX-1:0]   carry_he;
  logic                        rej_valid;
  err_rec_t                    rej_rec;
  logic       [   SLOTS-1:0]   slot_busy;
  logic       [   SLOTS-1:0]   slot_bank;
  logic                        flush;
  logic       [  TIME_W-1:0]   time_prev;
  logic                        step_now;
  logic                        time_step;
  logic       [   SLOTS-1:0]   flush_valid;
  err_rec_t   [   SLOTS-1:0]   flush_rec;
  mem_report_t [  SLOTS-1:0]   mem_report;
  logic                        bp_start;
  job_tag_t                    bp_tag_in;
  logic                        bp_bank;
  logic       [   M_MAX-1:0]   bp_syndrome;
  logic                        bp_abort;
  logic                        bp_release;
  logic                        osd_start;
  job_tag_t                    osd_tag_in;
  logic                        osd_bank;
  logic                        osd_held_bank;
  logic       [   M_MAX-1:0]   osd_syndrome;
  logic                        osd_abort;
  logic                        cut_valid;
  logic       [SLOT_IDX_W-1:0] cut_slot;
  slot_rec_t  [   SLOTS-1:0]   rec;
  pivot_col_t [   SLOTS-1:0][M_MAX-1:0] rec_pivots;
  logic                        released_valid;
  logic       [SLOT_IDX_W-1:0] released_slot;
  logic                        free_valid;
  logic       [SLOT_IDX_W-1:0] free_slot;
  logic                        adj_rd_en;
  logic                        adj_rd_bank;
  logic       [   COL_W-4:0]   adj_rd_addr;
  logic       [         7:0]   adj_rd_use;
  logic                        cor_tvalid;
  logic       [  AXIS_W-1:0]   cor_tdata;
  logic       [BEAT_IDX_W-1:0] cor_tuser;
  logic                        cor_tlast;
  logic                        ev_released;
  status_e                     ev_status;
  logic                        ev_overflow;
  logic                        ev_he_error;
  logic                        ev_he_fallback;
  logic                        egr_mem_ev;
  logic       [SLOT_IDX_W-1:0] egr_mem_slot;
  mem_flag_t                   egr_mem_flag;

  // BP ENGINE CONTRACT
  logic     bp_busy_r;
  logic     bp_done_r;
  job_tag_t bp_tag_r;
  logic     bp_bank_r;
  logic [1:0] bp_age_r;  // busy cycles since the start, saturating
  logic     bp_ue;  // UE act of the running job

  assign bp_ue = i_bp_mem_ev && i_bp_mem_flag.ue.valid && !i_bp_stray;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      bp_busy_r <= 1'b0;
      bp_done_r <= 1'b0;
    end else if (bp_start) begin
      bp_busy_r <= 1'b1;
      bp_done_r <= 1'b0;
      bp_tag_r  <= bp_tag_in;
      bp_bank_r <= bp_bank;
      bp_age_r  <= 2'd1;
    end else begin
      if (bp_age_r != 2'd3) bp_age_r <= bp_age_r + 1'b1;
      if (bp_abort || bp_release || (i_bp_conv && !i_bp_stray) || bp_ue) bp_busy_r <= 1'b0;
      if (i_bp_done && !i_bp_stray) bp_done_r <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n_r) begin
      assume (32'(i_bp_hd_wr) + 32'(i_bp_conv) + 32'(i_bp_done) <= 1);
      if (i_bp_mem_ev) assume (i_bp_mem_flag.ce.valid || i_bp_mem_flag.ue.valid);
      if (i_bp_stray) begin
        // a late write or act of an earlier job, never the current one
        assume (!i_bp_conv && !i_bp_done);
        if (bp_busy_r) assume (i_bp_tag != bp_tag_r);
      end else if (i_bp_hd_wr || i_bp_conv || i_bp_done || i_bp_mem_ev) begin
        assume (bp_busy_r && !bp_done_r && (i_bp_tag == bp_tag_r));
      end
      // Flips of the running job lie below its M, and a hard job has none.
      if (i_bp_hd_wr && !i_bp_stray) begin
        assume ((i_bp_flips >> bank_param[bp_bank_r].m) == '0);
        if (!i_bank_param3[bp_bank_r].soft_syn) assume (i_bp_flips == '0);
      end
      // A pass that ends with a UE gives no result, and the engine is free
      // from the next cycle.
      if (bp_ue) assume (!i_bp_hd_wr && !i_bp_conv && !i_bp_done);
      // A deep run keeps BP short: it writes only in its second busy cycle,
      // or stays silent until the cutoff.
      if (deep && (i_bp_hd_wr || i_bp_conv || i_bp_done || i_bp_mem_ev)) begin
        assume (bp_age_r == 2'd2);
      end
    end
  end

  // OSD ENGINE CONTRACT
  logic     osd_busy_r;
  logic     osd_zero_r;
  logic     osd_inconsistent_r;
  job_tag_t osd_tag_r;
  logic [1:0] osd_age_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      osd_busy_r <= 1'b0;
      osd_zero_r <= 1'b0;
      osd_inconsistent_r <= 1'b0;
    end else if (osd_start) begin
      osd_busy_r <= 1'b1;
      osd_zero_r <= 1'b0;
      osd_inconsistent_r <= 1'b0;
      osd_tag_r <= osd_tag_in;
      osd_age_r <= 2'd1;
    end else begin
      if (osd_age_r != 2'd3) osd_age_r <= osd_age_r + 1'b1;
      if (osd_abort || (i_osd_done && !i_osd_stray)) osd_busy_r <= 1'b0;
      if (i_osd0_wr && !i_osd_stray) begin
        osd_zero_r <= 1'b1;
        osd_inconsistent_r <= i_osd0_inconsistent;
      end
    end
  end

  always_comb begin
    if (rst_n_r) begin
      assume (32'(i_osd_map_wr) + 32'(i_osd0_wr) + 32'(i_best_wr) <= 1);
      if (i_osd_mem_ev) begin
        assume (i_osd_mem_flag.ce.valid || i_osd_mem_flag.ue.valid);
        assume ((i_osd_mem_ram == RAM_DENSE) || (i_osd_mem_ram == RAM_CSTORE));
      end
      if (i_osd_stray) begin
        assume (!i_osd_done);
        if (osd_busy_r) assume (i_osd_tag != osd_tag_r);
      end else begin
        if (i_osd_map_wr || i_osd0_wr || i_best_wr || i_osd_done || i_osd_mem_ev) begin
          assume (osd_busy_r && (i_osd_tag == osd_tag_r));
        end
        if (i_osd_map_wr || i_osd0_wr) assume (!osd_zero_r);
        if (i_best_wr) assume (osd_zero_r && !osd_inconsistent_r);
        // The load and the labelling act at E0 with OSD-0. A UE of the load
        // comes in place of OSD-0, and one of the labelling alone with a
        // consistent OSD-0 that keeps the job on the engine. The harness
        // allows the labelling act on every bank. A group of the sweep acts
        // with its merge, or in its place with a UE.
        if (i_osd_mem_ev && (i_osd_mem_ram == RAM_DENSE)) begin
          assume (!osd_zero_r && !i_osd_map_wr && !i_best_wr);
          if (!i_osd_mem_flag.ue.valid) assume (i_osd0_wr);
        end
        if (i_osd_mem_ev && (i_osd_mem_ram == RAM_CSTORE)) begin
          assume (osd_zero_r && !osd_inconsistent_r && !i_osd_map_wr && !i_osd0_wr);
          assume (i_best_wr == !i_osd_mem_flag.ue.valid);
        end
        assume (i_osd_done == ((i_best_wr && i_best_complete) || (i_osd0_wr && i_osd0_inconsistent)
                               || (i_osd_mem_ev && i_osd_mem_flag.ue.valid
                                   && !(i_osd0_wr && !i_osd0_inconsistent))));
      end
      // Likewise OSD-0 and the map come in the second OSD cycle and the sweep
      // in the third.
      if (deep && (i_osd_map_wr || i_osd0_wr)) assume (osd_age_r == 2'd2);
      if (deep && i_best_wr) assume (osd_age_r == 2'd3);
      if (deep && i_osd_mem_ev) begin
        assume (osd_age_r == ((i_osd_mem_ram == RAM_DENSE) ? 2'd2 : 2'd3));
      end
    end
  end

  // ADJACENCY READ CONTRACT
  // A flag comes only with the data of a read that has a counted column, two
  // cycles after it. The address and chunk fields are left free, because no
  // property reads them.
  logic [1:0] adj_used_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      adj_used_r <= '0;
    end else begin
      adj_used_r <= {adj_used_r[0], adj_rd_en && (|adj_rd_use)};
    end
  end

  always_comb begin
    if (!adj_used_r[1]) assume (!i_adj_rd_flag.ce.valid && !i_adj_rd_flag.ue.valid);
  end

  // UNITS
  lbo_time_ref u_time_ref (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_time_base(i_time_base),
      .o_time_prev(time_prev),
      .o_step_now (step_now),
      .o_time_step(time_step)
  );

  lbo_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_port_rst_n    (i_rst_n),
      .i_time_prev     (time_prev),
      .i_syn_tvalid    (i_syn_tvalid),
      .o_syn_tready    (syn_tready),
      .i_syn_tdata     (i_syn_tdata),
      .i_syn_tuser     (i_syn_tuser),
      .i_syn_tlast     (i_syn_tlast),
      .i_enable        (i_enable),
      .i_delay         (i_delay),
      .i_bank_valid    (i_bank_valid),
      .i_bank_param    (bank_param),
      .i_bank_param2   (i_bank_param2),
      .i_bank_param3   (bank_param3),
      .i_bind_split    (i_bind_split),
      .i_bind_old      (i_bind_old),
      .i_bind_new      (i_bind_new),
      .i_bind_boundary (i_bind_boundary),
      .i_floor_valid   (i_floor_valid),
      .i_floor_boundary(i_floor_boundary),
      .i_slot_busy     (slot_busy),
      .i_flush         (flush),
      .i_time_step     (time_step),
      .i_chain_break   (chain_break),
      .i_sent_ref      (sent_ref),
      .o_adm_valid     (adm_valid),
      .o_adm_job_id    (adm_job_id),
      .o_adm_bank      (adm_bank),
      .o_adm_capture   (adm_capture),
      .o_adm_release   (adm_release),
      .o_adm_syndrome  (adm_syndrome),
      .o_adm_mu        (adm_mu),
      .o_adm_soft      (adm_soft),
      .o_adm_erase     (adm_erase),
      .o_adm_window    (adm_window),
      .o_adm_start     (adm_start),
      .o_rej_valid     (rej_valid),
      .o_rej_rec       (rej_rec)
  );

  lbo_job_seq u_job_seq (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n_r),
      .i_time_base        (i_time_base),
      .i_time_prev        (time_prev),
      .i_step_now         (step_now),
      .i_time_step        (time_step),
      .i_adm_valid        (adm_valid),
      .i_adm_job_id       (adm_job_id),
      .i_adm_bank         (adm_bank),
      .i_adm_capture      (adm_capture),
      .i_adm_release      (adm_release),
      .i_adm_syndrome     (adm_syndrome),
      .i_adm_erase        (adm_erase),
      .i_adm_mu           (adm_mu),
      .i_adm_soft         (adm_soft),
      .i_adm_window       (adm_window),
      .i_adm_start        (adm_start),
      .i_bank_param       (bank_param),
      .i_bank_prior       (i_bank_prior),
      .i_bank_param2      (i_bank_param2),
      .i_bank_param5      (bank_param5),
      .i_sw_flush         (i_sw_flush),
      .o_slot_busy        (slot_busy),
      .o_slot_bank        (slot_bank),
      .o_flush            (flush),
      .o_chain_break      (chain_break),
      .o_err_valid        (flush_valid),
      .o_err_rec          (flush_rec),
      .o_mem_report       (mem_report),
      .o_bp_start         (bp_start),
      .o_bp_tag           (bp_tag_in),
      .o_bp_bank          (bp_bank),
      .o_bp_syndrome      (bp_syndrome),
      .o_bp_erase         (),
      .o_bp_mu            (),
      .o_bp_abort         (bp_abort),
      .o_bp_release       (bp_release),
      .i_bp_tag           (i_bp_tag),
      .i_bp_hd_wr         (i_bp_hd_wr),
      .i_bp_hd            (i_bp_hd),
      .i_bp_flips         (i_bp_flips),
      .i_bp_iters         (i_bp_iters),
      .i_bp_conv          (i_bp_conv),
      .i_bp_done          (i_bp_done),
      .i_bp_mem_ev        (i_bp_mem_ev),
      .i_bp_mem_flag      (i_bp_mem_flag),
      .o_osd_start        (osd_start),
      .o_osd_tag          (osd_tag_in),
      .o_osd_bank         (osd_bank),
      .o_osd_held_bank    (osd_held_bank),
      .o_osd_syndrome     (osd_syndrome),
      .o_osd_erase        (),
      .o_osd_abort        (osd_abort),
      .i_osd_tag          (i_osd_tag),
      .i_osd_map_wr       (i_osd_map_wr),
      .i_osd_map_col      (i_osd_map_col),
      .i_osd_map_entry    (i_osd_map_entry),
      .i_osd0_wr          (i_osd0_wr),
      .i_osd0_rank        (i_osd0_rank),
      .i_osd0_inconsistent(i_osd0_inconsistent),
      .i_osd0_sol         (i_osd0_sol),
      .i_best_wr          (i_best_wr),
      .i_best_sol         (i_best_sol),
      .i_best_flip_valid  (i_best_flip_valid),
      .i_best_flip_col    (i_best_flip_col),
      .i_best_scored      (i_best_scored),
      .i_best_complete    (i_best_complete),
      .i_osd_done         (i_osd_done),
      .i_osd_mem_ev       (i_osd_mem_ev),
      .i_osd_mem_ram      (i_osd_mem_ram),
      .i_osd_mem_flag     (i_osd_mem_flag),
      .i_egr_mem_ev       (egr_mem_ev),
      .i_egr_mem_slot     (egr_mem_slot),
      .i_egr_mem_flag     (egr_mem_flag),
      .i_carry_valid      (carry_valid),
      .i_carry_he         (carry_he),
      .i_carry_slot       (carry_slot),
      .i_carry_void       (carry_void),
      .o_cut_valid        (cut_valid),
      .o_cut_slot         (cut_slot),
      .o_rec              (rec),
      .o_rec_pivots       (rec_pivots),
      .i_released_valid   (released_valid),
      .i_released_slot    (released_slot),
      .i_free_valid       (free_valid),
      .i_free_slot        (free_slot)
  );

  lbo_egress u_egress (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_port_rst_n    (i_rst_n),
      .i_time_base     (i_time_base),
      .i_step_now      (step_now),
      .i_cut_valid     (cut_valid),
      .i_cut_slot      (cut_slot),
      .i_rec           (rec),
      .i_rec_pivots    (rec_pivots),
      .i_bank_param    (bank_param),
      .i_bank_param5   (bank_param5),
      .i_flush         (flush),
      .o_sent_ref      (sent_ref),
      .o_released_valid(released_valid),
      .o_released_slot (released_slot),
      .o_free_valid    (free_valid),
      .o_free_slot     (free_slot),
      .o_adj_rd_en     (adj_rd_en),
      .o_adj_rd_bank   (adj_rd_bank),
      .o_adj_rd_addr   (adj_rd_addr),
      .o_adj_rd_use    (adj_rd_use),
      .i_adj_rd_data   (i_adj_rd_data),
      .i_adj_rd_flag   (i_adj_rd_flag),
      .o_cor_tvalid    (cor_tvalid),
      .i_cor_tready    (i_cor_tready),
      .o_cor_tdata     (cor_tdata),
      .o_cor_tuser     (cor_tuser),
      .o_cor_tlast     (cor_tlast),
      .o_ev_released   (ev_released),
      .o_ev_status     (ev_status),
      .o_ev_overflow   (ev_overflow),
      .o_ev_he_error   (ev_he_error),
      .o_ev_he_fallback(ev_he_fallback),
      .o_mem_ev        (egr_mem_ev),
      .o_mem_slot      (egr_mem_slot),
      .o_mem_flag      (egr_mem_flag),
      .o_carry_valid   (carry_valid),
      .o_carry_void    (carry_void),
      .o_carry_slot    (carry_slot),
      .o_carry_he      (carry_he)
  );

  // CHECKER
  lbo_job_checker #(
      .WINDOW_COVER(WINDOW_FREE)
  ) u_checker (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time_base        (i_time_base),
      .i_sw_flush         (i_sw_flush),
      .i_delay            (i_delay),
      .i_bank_param       (bank_param),
      .i_bank_param5      (bank_param5),
      .i_adm_valid        (adm_valid),
      .i_adm_job_id       (adm_job_id),
      .i_adm_bank         (adm_bank),
      .i_adm_capture      (adm_capture),
      .i_adm_release      (adm_release),
      .i_adm_soft         (adm_soft),
      .i_adm_window       (adm_window),
      .i_adm_start        (adm_start),
      .i_bp_busy          (bp_busy_r),
      .i_bp_start         (bp_start),
      .i_bp_start_tag     (bp_tag_in),
      .i_bp_tag           (i_bp_tag),
      .i_bp_hd_wr         (i_bp_hd_wr),
      .i_bp_iters         (i_bp_iters),
      .i_bp_conv          (i_bp_conv),
      .i_bp_done          (i_bp_done),
      .i_bp_mem_ue        (i_bp_mem_ev && i_bp_mem_flag.ue.valid),
      .i_osd_busy         (osd_busy_r),
      .i_osd_start        (osd_start),
      .i_osd_start_tag    (osd_tag_in),
      .i_osd_tag          (i_osd_tag),
      .i_osd_map_wr       (i_osd_map_wr),
      .i_osd0_wr          (i_osd0_wr),
      .i_osd0_rank        (i_osd0_rank),
      .i_osd0_inconsistent(i_osd0_inconsistent),
      .i_best_wr          (i_best_wr),
      .i_best_scored      (i_best_scored),
      .i_best_complete    (i_best_complete),
      .i_osd_done         (i_osd_done),
      .i_osd_mem_ue       (i_osd_mem_ev && i_osd_mem_flag.ue.valid),
      .i_rec              (rec),
      .i_rec_pivots       (rec_pivots),
      .i_cor_tvalid       (cor_tvalid),
      .i_cor_tdata        (cor_tdata),
      .i_cor_tuser        (cor_tuser),
      .i_egr_mem_ev       (egr_mem_ev),
      .i_egr_mem_slot     (egr_mem_slot),
      .i_egr_mem_ue       (egr_mem_flag.ue.valid)
  );

  // REACHABILITY
  // Counts restart with the logic reset, so that no packet cut short by a
  // reset is counted.
  logic       live;
  logic [1:0] headers_r;
  logic [1:0] admitted_r;
  logic       checked_r;  // an H.e check has ended
  logic       flushed_r;
  logic       soft_checked_r;  // the H.e check of a soft job has ended
  logic       both_held;
  logic       bp_ue_r;  // UE act of the running BP job in the cycle before
  logic       label_ue_r;  // UE act of the labelling that kept the job on OSD
  logic [HDR_STATUS_W-1:0] header_status;
  logic [SLOTS-1:0] carry_wait_r;  // admitted behind a window job in the other slot
  logic [SLOTS-1:0] carry_taken_r;  // and the check of that job has ended since

  assign live = i_rst_n && rst_n_r;

  always_ff @(posedge i_clk) begin
    if (!live) begin
      headers_r  <= '0;
      admitted_r <= '0;
      checked_r  <= 1'b0;
      flushed_r  <= 1'b0;
      soft_checked_r <= 1'b0;
    end else begin
      if (cor_tvalid && (cor_tuser == '0) && (headers_r != '1)) headers_r <= headers_r + 1'b1;
      if (adm_valid && (admitted_r != '1)) admitted_r <= admitted_r + 1'b1;
      if (free_valid) checked_r <= 1'b1;
      if (free_valid && rec[free_slot].soft_syn) soft_checked_r <= 1'b1;
      if (flush) flushed_r <= 1'b1;
    end
    bp_ue_r <= live && bp_ue;
    // A flush clears both, so that only a carry taken at the end of a check
    // counts.
    for (int s = 0; s < SLOTS; s++) begin
      if (!live || flush) begin
        carry_wait_r[s]  <= 1'b0;
        carry_taken_r[s] <= 1'b0;
      end else if (adm_valid && (int'(slot_busy[0]) == s)) begin
        carry_wait_r[s]  <= adm_window && rec[1-s].busy && rec[1-s].window;
        carry_taken_r[s] <= 1'b0;
      end else if (carry_wait_r[s] && free_valid && (int'(free_slot) == 1 - s)) begin
        carry_wait_r[s]  <= 1'b0;
        carry_taken_r[s] <= 1'b1;
      end
    end
    if (!live || osd_start) begin
      label_ue_r <= 1'b0;
    end else if (i_osd_mem_ev && i_osd_mem_flag.ue.valid && i_osd0_wr && !i_osd0_inconsistent
                 && !i_osd_stray) begin
      label_ue_r <= 1'b1;
    end
  end

  assign header_status = cor_tdata[HDR_STATUS_LSB+:HDR_STATUS_W];

  assign both_held = rec[0].busy && rec[1].busy;

`ifdef FORMAL
  c_header : cover property (@(posedge i_clk) live && cor_tvalid && (cor_tuser == '0));
  c_two_headers : cover property (@(posedge i_clk) live && (headers_r == 2'd2));
  c_both_slots : cover property (@(posedge i_clk) live && both_held);
  c_osd_partial : cover property (@(posedge i_clk) live && cor_tvalid && (cor_tuser == '0)
      && (cor_tdata[HDR_STATUS_LSB+:HDR_STATUS_W] == ST_SWEEP_PARTIAL));
  c_flush_pending : cover property (@(posedge i_clk) live && (|flush_valid));
  // third job in a slot freed by the end of its check, with no flush
  c_reuse : cover property (@(posedge i_clk) live && adm_valid && (admitted_r == 2'd2)
      && checked_r && !flushed_r);
  c_third_header : cover property (@(posedge i_clk) live && (headers_r == 2'd3) && !flushed_r);
  // soft jobs, whose packets carry a flip beat after the one data beat
  c_soft_flip_beat : cover property (@(posedge i_clk) live && cor_tvalid && cor_tlast
      && (cor_tuser == BEAT_IDX_W'(2)));
  c_soft_reuse : cover property (@(posedge i_clk) live && adm_valid && (admitted_r == 2'd2)
      && soft_checked_r && !flushed_r);
  c_soft_third_header : cover property (@(posedge i_clk) live && (headers_r == 2'd3)
      && soft_checked_r && !flushed_r);
  // memory-error acts
  c_mem_bp_header : cover property (@(posedge i_clk) live && cor_tvalid && (cor_tuser == '0)
      && cor_tdata[HDR_MEM_LSB] && (header_status == ST_BP_HD));
  c_mem_osd_header : cover property (@(posedge i_clk) live && cor_tvalid && (cor_tuser == '0)
      && cor_tdata[HDR_MEM_LSB] && (header_status == ST_SWEEP_PARTIAL));
  c_mem_bp_regrant : cover property (@(posedge i_clk) live && bp_ue_r && bp_start);
  c_mem_label_merge : cover property (@(posedge i_clk) live && label_ue_r && i_best_wr
      && !i_osd_stray);
  c_mem_label_header : cover property (@(posedge i_clk) live && cor_tvalid && (cor_tuser == '0)
      && cor_tdata[HDR_MEM_LSB] && (header_status == ST_SWEEP_COMPLETE));
  c_mem_egress_ue : cover property (@(posedge i_clk) live && egr_mem_ev && egr_mem_flag.ue.valid);

  // WINDOW JOBS
  if (WINDOW_FREE) begin : gen_window_covers
    c_window_header : cover property (@(posedge i_clk) live && released_valid
        && rec[released_slot].window);
    c_window_wait_bp : cover property (@(posedge i_clk) live && bp_start
        && carry_taken_r[bp_tag_in.slot]);
  end
`endif

endmodule
