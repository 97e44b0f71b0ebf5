// Candidate sweep, OSD-CS or exhaustive, with eight masked-sum evaluators.
module lbo_osd_cs
  import lbo_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_start,
    input  logic                                                i_abort,
    input  logic          [    OSD_CNT_W-1:0]                   i_nonpivots,
    input  logic          [     LAMBDA_W-1:0]                   i_lambda,
    input  logic                                                i_osd_e,
    input  logic          [      ORDER_W-1:0]                   i_order,
    input  logic          [        M_MAX-1:0][     DELTA_W-1:0] i_delta,
    input  logic          [        M_MAX-1:0]                   i_sol0,
    input  logic                                                i_cluster_mode,
    input  logic                                                i_cluster_ok,
    input  logic          [    OSD_CNT_W-1:0]                   i_region_np,
    input  logic          [        N_OSD-1:0][CLUSTER_ID_W-1:0] i_np_cluster,
    output logic                                                o_cstore_rd_en,
    output logic          [    OSD_COL_W-4:0]                   o_cstore_rd_addr,
    output logic          [CSTORE_CHUNKS-1:0]                   o_cstore_rd_use,
    input  cstore_entry_t [   EVALUATORS-1:0]                   i_cstore_rd_data,
    input  mem_flag_t                                           i_cstore_rd_flag,
    input  cstore_entry_t [   LAMBDA_MAX-1:0]                   i_lbuf,
    output logic                                                o_busy,
    output logic                                                o_best_wr,
    output logic          [        M_MAX-1:0]                   o_best_sol,
    output logic          [REC_FLIPS_MAX-1:0]                   o_best_flip_valid,
    output logic          [REC_FLIPS_MAX-1:0][       COL_W-1:0] o_best_flip_col,
    output logic          [     SCORED_W-1:0]                   o_best_scored,
    output logic                                                o_best_complete,
    output logic                                                o_mem_ev,
    output mem_flag_t                                           o_mem_flag,
    output logic                                                o_done
);

  localparam int CS_GROUPS = N_OSD / EVALUATORS + W2_GROUPS;
  localparam int GROUP_W = $clog2(CS_GROUPS > E_GROUPS_MAX ? CS_GROUPS : E_GROUPS_MAX);
  localparam int LANE_W = $clog2(EVALUATORS);
  localparam int PAIR_IDX_W = $clog2(LAMBDA_MAX);
  localparam int COUNT_W = LANE_W + 1;
  localparam int ISSUE_DELAY = 3;  // start to first column store read
  localparam int LIVE_W = LANE_W + 1;  // live entries of a word, 1..8
  localparam int CLUSTER_LAT = CS_LAT + 2;  // start to first merge in cluster mode
  localparam int PICK_FLIPS = 2;

  // FIRST ENTRY OF EACH COLUMN STORE CHUNK
  // Chunk j counts when the word has more live entries than the entry that
  // holds bit 64 j.
  typedef logic [CSTORE_CHUNKS-1:0][LANE_W-1:0] chunk_entry_t;

  function automatic chunk_entry_t chunk_entry_table();
    chunk_entry_t table_value;
    for (int j = 0; j < CSTORE_CHUNKS; j++) begin
      table_value[j] = LANE_W'((j * ECC_DATA_W) / CSTORE_ENTRY_W);
    end
    return table_value;
  endfunction

  localparam chunk_entry_t CHUNK_ENTRY = chunk_entry_table();

  // SWEEP STATE
  logic                                     run_r;
  logic                                     issue_r;
  logic        [ISSUE_DELAY-1:0]            start_d_r;
  logic        [    GROUP_W-1:0]            group_r;
  logic        [    GROUP_W-1:0]            w1_groups_r;
  logic        [    GROUP_W-1:0]            last_group_r;
  logic        [    GROUP_W-1:0]            e_last_group;
  logic        [    GROUP_W-1:0]            last_group;
  logic                                     exhaustive_r;
  logic                                     cluster_r;
  logic                                     cluster_ok_r;
  logic        [  OSD_CNT_W-1:0]            nonpivots_r;
  logic        [   LAMBDA_W-1:0]            lambda_eff_r;
  logic        [      M_MAX-1:0]            sol0_r;
  logic        [   LAMBDA_W-1:0]            lambda_eff;
  logic        [  OSD_CNT_W-1:0]            w1_round;
  logic        [    GROUP_W-1:0]            w1_groups;
  logic                                     stop;  // merge with an uncorrectable read
  logic                                     flush;

  // BEST RECORD
  logic signed [     COST_W-1:0]            best_cost_r;
  logic        [      M_MAX-1:0]            best_sol_r;
  logic        [  FLIPS_MAX-1:0]            best_flip_valid_r;
  logic        [  FLIPS_MAX-1:0][COL_W-1:0] best_flip_col_r;
  logic        [   SCORED_W-1:0]            scored_r;

  assign lambda_eff = (OSD_CNT_W'(i_lambda) < i_nonpivots) ? i_lambda : LAMBDA_W'(i_nonpivots);
  assign w1_round   = i_nonpivots + OSD_CNT_W'(EVALUATORS - 1);
  assign w1_groups  = GROUP_W'(w1_round >> LANE_W);
  assign flush      = !i_rst_n || i_abort || stop;
  assign last_group = exhaustive_r ? e_last_group : last_group_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      run_r     <= 1'b0;
      issue_r   <= 1'b0;
      start_d_r <= '0;
      group_r   <= '0;
    end else begin
      start_d_r <= {start_d_r[ISSUE_DELAY-2:0], i_start};
      if (i_start) begin
        run_r <= 1'b1;
      end else if (o_done) begin
        run_r <= 1'b0;
      end
      if (start_d_r[ISSUE_DELAY-2]) begin
        issue_r <= 1'b1;
        group_r <= '0;
      end else if (issue_r) begin
        group_r <= group_r + 1'b1;
        if (group_r == last_group) begin
          issue_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exhaustive_r <= 1'b0;
      cluster_r    <= 1'b0;
      cluster_ok_r <= 1'b0;
    end else if (i_start) begin
      exhaustive_r <= i_osd_e;
      cluster_r    <= i_cluster_mode;
      cluster_ok_r <= i_cluster_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      nonpivots_r  <= i_nonpivots;
      lambda_eff_r <= lambda_eff;
      sol0_r       <= i_sol0;
      w1_groups_r  <= w1_groups;
      last_group_r <= w1_groups + GROUP_W'(W2_GROUPS - 1);
    end
  end

  // COLUMN STORE READ
  // Only weight-1 groups read. The use mask counts a chunk when it holds a
  // bit of a live entry, u[8x + e] with 8x + e < K.
  logic [OSD_CNT_W-1:0] remaining;
  logic [LIVE_W-1:0] live;
  logic [CSTORE_CHUNKS-1:0] chunk_use;

  assign remaining = nonpivots_r - OSD_CNT_W'({group_r, LANE_W'(0)});
  assign live = (remaining >= OSD_CNT_W'(EVALUATORS)) ? LIVE_W'(EVALUATORS) : LIVE_W'(remaining);

  always_comb begin
    for (int j = 0; j < CSTORE_CHUNKS; j++) begin
      chunk_use[j] = live > LIVE_W'(CHUNK_ENTRY[j]);
    end
  end

  assign o_cstore_rd_en   = issue_r && !exhaustive_r && (group_r < w1_groups_r);
  assign o_cstore_rd_addr = (OSD_COL_W - 3)'(group_r);
  assign o_cstore_rd_use  = o_cstore_rd_en ? chunk_use : '0;

  // READ WAIT
  // The column store answers two cycles after the read, so the group waits a
  // cycle here before its lookup.
  logic               look_valid_r;
  logic [GROUP_W-1:0] look_group_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      look_valid_r <= 1'b0;
    end else begin
      look_valid_r <= issue_r;
    end
    look_group_r <= group_r;
  end

  // CANDIDATE LOOKUP
  // Exhaustive index sets come from the generator and OSD-CS pairs from a
  // table, both registered per lane for the select stage.
  logic                                                    sel_buffered_r;
  logic [EVALUATORS-1:0][   FLIPS_MAX-1:0][PAIR_IDX_W-1:0] sel_pos_r;
  logic [EVALUATORS-1:0][   FLIPS_MAX-1:0]                 sel_flip_valid_r;
  logic [EVALUATORS-1:0][  LAMBDA_MAX-1:0]                 sel_set_r;
  logic [EVALUATORS-1:0]                                   sel_ok_r;
  logic [EVALUATORS-1:0]                                   sel_counts_r;
  logic [EVALUATORS-1:0][CLUSTER_ID_W-1:0]                 sel_cluster_r;

  lbo_cs_lookup #(
      .GROUP_W(GROUP_W)
  ) u_lookup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_start_lambda(lambda_eff),
      .i_order       (i_osd_e ? i_order : '0),
      .i_issue       (issue_r),
      .o_last_group  (e_last_group),
      .i_group       (look_group_r),
      .i_w1_groups   (w1_groups_r),
      .i_exhaustive  (exhaustive_r),
      .i_cluster     (cluster_r),
      .i_lambda_eff  (lambda_eff_r),
      .i_nonpivots   (nonpivots_r),
      .i_region_np   (i_region_np),
      .i_np_cluster  (i_np_cluster),
      .o_buffered    (sel_buffered_r),
      .o_pos         (sel_pos_r),
      .o_flip_valid  (sel_flip_valid_r),
      .o_set         (sel_set_r),
      .o_ok          (sel_ok_r),
      .o_counts      (sel_counts_r),
      .o_cluster     (sel_cluster_r)
  );

  // CANDIDATE SCORING
  // Every lane of the cost stage goes to the cluster bests, and the group
  // winner to the merge.
  logic                                                      lane_valid_r;
  logic        [EVALUATORS-1:0]                              lane_counts;
  logic        [EVALUATORS-1:0][CLUSTER_ID_W-1:0]            lane_cluster;
  logic signed [    COST_W-1:0]                              lane_cost_r      [EVALUATORS];
  logic        [EVALUATORS-1:0][       M_MAX-1:0]            lane_mask_r;
  logic        [EVALUATORS-1:0][  PICK_FLIPS-1:0]            lane_flip_valid;
  logic        [EVALUATORS-1:0][  PICK_FLIPS-1:0][COL_W-1:0] lane_flip_col;
  logic                                                      lane_ue;
  logic                                                      win_valid_r;
  logic                                                      win_last_r;
  mem_flag_t                                                 win_flag_r;
  logic                                                      win_ok_r;
  logic                                                      win_below_r;
  logic signed [    COST_W-1:0]                              win_cost_r;
  logic        [ FLIPS_MAX-1:0]                              win_flip_valid_r;
  logic        [ FLIPS_MAX-1:0][       COL_W-1:0]            win_flip_col_r;
  logic        [     M_MAX-1:0]                              win_mask_r;
  logic        [   COUNT_W-1:0]                              win_count_r;
  logic                                                      best_moves;

  lbo_cs_score u_score (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_drop           (i_abort || stop),
      .i_valid          (look_valid_r),
      .i_last           (look_group_r == last_group),
      .i_buffered       (sel_buffered_r),
      .i_pos            (sel_pos_r),
      .i_flip_valid     (sel_flip_valid_r),
      .i_set            (sel_set_r),
      .i_ok             (sel_ok_r),
      .i_counts         (sel_counts_r),
      .i_cluster        (sel_cluster_r),
      .i_cstore_rd_data (i_cstore_rd_data),
      .i_cstore_rd_flag (i_cstore_rd_flag),
      .i_lbuf           (i_lbuf),
      .i_delta          (i_delta),
      .i_best_cost      (best_cost_r),
      .i_best_moves     (best_moves),
      .o_lane_valid     (lane_valid_r),
      .o_lane_counts    (lane_counts),
      .o_lane_cluster   (lane_cluster),
      .o_lane_cost      (lane_cost_r),
      .o_lane_mask      (lane_mask_r),
      .o_lane_flip_valid(lane_flip_valid),
      .o_lane_flip_col  (lane_flip_col),
      .o_lane_ue        (lane_ue),
      .o_valid          (win_valid_r),
      .o_last           (win_last_r),
      .o_flag           (win_flag_r),
      .o_ok             (win_ok_r),
      .o_below          (win_below_r),
      .o_cost           (win_cost_r),
      .o_flip_valid     (win_flip_valid_r),
      .o_flip_col       (win_flip_col_r),
      .o_mask           (win_mask_r),
      .o_count          (win_count_r)
  );

  // MERGE
  // Strictly lower cost only, so the best so far, an earlier candidate, keeps a
  // tie. A group whose read was uncorrectable is not merged and ends the
  // sweep, and the groups behind it in the pipeline are dropped with it. In
  // cluster mode this merge only moves the OSD-CS best, and the record is
  // written two cycles later by the cluster merge below.
  logic             merge;
  logic             take;
  logic             improve;
  logic [M_MAX-1:0] osd_sol;
  logic             cluster_merge;
  logic             cluster_stop;

  assign merge      = win_valid_r && run_r && !i_abort;
  assign take       = merge && !win_flag_r.ue.valid;
  assign stop       = cluster_r ? cluster_stop : (merge && win_flag_r.ue.valid);
  assign improve    = win_valid_r && win_ok_r && win_below_r;
  assign best_moves = take && improve;
  assign osd_sol    = improve ? (sol0_r ^ win_mask_r) : best_sol_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      best_cost_r       <= '0;
      best_sol_r        <= i_sol0;
      best_flip_valid_r <= '0;
      best_flip_col_r   <= '0;
      scored_r          <= SCORED_W'(1);
    end else if (take) begin
      scored_r <= scored_r + SCORED_W'(win_count_r);
      if (improve) begin
        best_cost_r       <= win_cost_r;
        best_sol_r        <= osd_sol;
        best_flip_valid_r <= win_flip_valid_r;
        best_flip_col_r   <= win_flip_col_r;
      end
    end
  end

  // CLUSTER BESTS
  logic [        M_MAX-1:0]            out_sol;
  logic [REC_FLIPS_MAX-1:0]            out_flip_valid;
  logic [REC_FLIPS_MAX-1:0][COL_W-1:0] out_flip_col;

  lbo_cluster_best u_cluster (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_sol0           (sol0_r),
      .i_valid          (lane_valid_r && cluster_r),
      .i_lane_counts    (lane_counts),
      .i_lane_cluster   (lane_cluster),
      .i_lane_cost      (lane_cost_r),
      .i_lane_mask      (lane_mask_r),
      .i_lane_flip_valid(lane_flip_valid),
      .i_lane_flip_col  (lane_flip_col),
      .i_lane_ue        (lane_ue),
      .i_cluster_ok     (cluster_ok_r),
      .i_osd_cost       (best_cost_r),
      .i_osd_sol        (best_sol_r),
      .i_osd_flip_valid (best_flip_valid_r),
      .i_osd_flip_col   (best_flip_col_r),
      .o_sol            (out_sol),
      .o_flip_valid     (out_flip_valid),
      .o_flip_col       (out_flip_col)
  );

  // CLUSTER MERGE
  // Group x leaves the OSD-CS merge at C + 2 and is written at C + 4, when
  // the cluster bests have taken it and the record choice is in flops.
  logic                     rec_valid_r;
  logic                     rec_last_r;
  mem_flag_t                rec_flag_r;
  logic                     out_valid_r;
  logic                     out_last_r;
  mem_flag_t                out_flag_r;
  logic      [SCORED_W-1:0] out_scored_r;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      rec_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= win_valid_r && cluster_r;
      out_valid_r <= rec_valid_r;
    end
    rec_last_r   <= win_last_r;
    rec_flag_r   <= win_flag_r;
    out_last_r   <= rec_last_r;
    out_flag_r   <= rec_flag_r;
    out_scored_r <= scored_r;
  end

  assign cluster_merge = out_valid_r && run_r && !i_abort;
  assign cluster_stop  = cluster_merge && out_flag_r.ue.valid;

  // RECORD WRITE
  always_comb begin
    if (cluster_r) begin
      o_best_wr         = cluster_merge && !out_flag_r.ue.valid;
      o_best_complete   = o_best_wr && out_last_r;
      o_best_sol        = out_sol;
      o_best_flip_valid = out_flip_valid;
      o_best_flip_col   = out_flip_col;
      o_best_scored     = out_scored_r;
      o_mem_ev          = cluster_merge && (out_flag_r.ce.valid || out_flag_r.ue.valid);
      o_mem_flag        = out_flag_r;
    end else begin
      o_best_wr         = take;
      o_best_complete   = take && win_last_r;
      o_best_sol        = osd_sol;
      o_best_flip_valid = REC_FLIPS_MAX'(improve ? win_flip_valid_r : best_flip_valid_r);
      o_best_flip_col   = (REC_FLIPS_MAX * COL_W)'(improve ? win_flip_col_r : best_flip_col_r);
      o_best_scored     = scored_r + SCORED_W'(win_count_r);
      o_mem_ev          = merge && (win_flag_r.ce.valid || win_flag_r.ue.valid);
      o_mem_flag        = win_flag_r;
    end
  end

  assign o_done = o_best_complete || stop;
  assign o_busy = run_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r)
  else $error("sweep started while busy");
  a_delta_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (run_r && !i_start) |-> $stable(i_delta))
  else $error("cost deltas changed during the sweep");
  a_lbuf_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (run_r && !i_start) |-> $stable(i_lbuf))
  else $error("lambda buffer changed during the sweep");
  a_merge_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) win_valid_r |-> run_r || $past(i_abort))
  else $error("merge outside a sweep");
  a_use_with_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cstore_rd_en |-> o_cstore_rd_use[0])
  else $error("column store read without its first chunk counted");
  a_use_only_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cstore_rd_en |-> o_cstore_rd_use == '0)
  else $error("use mask without a column store read");
  a_ue_drops_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |-> !o_best_wr && o_done && o_mem_ev)
  else $error("uncorrectable group merged or the sweep went on");
  a_ue_ends_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stop |=> !run_r && !issue_r && !look_valid_r && !lane_valid_r && !win_valid_r
        && !rec_valid_r && !out_valid_r)
  else $error("sweep still running after an uncorrectable group");
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("sweep ended twice");

  a_improve_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    win_valid_r && win_ok_r |-> win_below_r == (win_cost_r < best_cost_r))
  else $error("improvement flag differs from the cost compare");

  // Exhaustive sweep
  localparam int SCORED_MAX = 2517;  // 1 + C(16,1) + .. + C(16,4)

  a_exhaustive_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exhaustive_r |-> !o_cstore_rd_en)
  else $error("exhaustive sweep read the column store");
  a_exhaustive_no_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) exhaustive_r && run_r |-> !o_mem_ev)
  else $error("memory event in an exhaustive sweep");
  a_empty_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_start && !i_abort && i_osd_e && (i_order == '0 || lambda_eff == '0) |->
        ##CS_LAT o_best_wr && o_best_complete && o_done && o_best_scored == SCORED_W'(1)
        && o_best_flip_valid == '0 ##1 !o_busy)
  else $error("empty sweep did not end with OSD-0 at the first merge");
  a_flips_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_best_wr && !cluster_r |-> ((o_best_flip_valid + 1'b1) & o_best_flip_valid) == '0)
  else $error("flipped columns not packed from slot 0");
  a_scored_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_best_wr |-> o_best_scored <= SCORED_W'(SCORED_MAX))
  else $error("more candidates scored than the sweep holds");
  a_merge_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_start && !i_abort && !i_cluster_mode |-> ##CS_LAT o_best_wr || o_done)
  else $error("first merge off its cycle");

  // Cluster mode
  a_cluster_not_exhaustive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !(i_cluster_mode && i_osd_e))
  else $error("cluster mode with the exhaustive sweep");
  a_cluster_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_r && !i_start && cluster_r) |-> $stable(
      {i_region_np, i_np_cluster}
  ))
  else $error("region or cluster ids changed during the sweep");
  a_region_within_nonpivots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && i_cluster_mode |-> i_region_np <= i_nonpivots)
  else $error("more region non-pivots than non-pivots");
  a_cluster_merge_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_start && !i_abort && i_cluster_mode |-> ##CLUSTER_LAT o_best_wr || o_done)
  else $error("first cluster merge off its cycle");
  a_cluster_no_early_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cluster_r && (o_best_wr || o_mem_ev || o_done) |-> out_valid_r)
  else $error("record write in cluster mode away from a cluster merge");
  a_cluster_pairs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_best_wr && cluster_r |->
        (o_best_flip_valid & ~{o_best_flip_valid[REC_FLIPS_MAX-2:0], 1'b1}
         & {(REC_FLIPS_MAX / 2) {2'b10}}) == '0)
  else $error("second column of a cluster best without the first");
`endif

endmodule
