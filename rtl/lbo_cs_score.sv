// Candidate scoring of the sweep: lane select, masked-sum evaluators and the group minimum.
module lbo_cs_score
  import lbo_pkg::*;
#(
    localparam int PAIR_IDX_W = $clog2(LAMBDA_MAX),
    localparam int COUNT_W = $clog2(EVALUATORS) + 1,  // lanes of a group, 0..8
    localparam int PICK_FLIPS = 2  // flipped columns of a cluster candidate
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_drop,  // abort, or stop on an uncorrectable group
    input logic i_valid,
    input logic i_last,
    input logic i_buffered,
    input logic [EVALUATORS-1:0][FLIPS_MAX-1:0][PAIR_IDX_W-1:0] i_pos,
    input logic [EVALUATORS-1:0][FLIPS_MAX-1:0] i_flip_valid,
    input logic [EVALUATORS-1:0][LAMBDA_MAX-1:0] i_set,
    input logic [EVALUATORS-1:0] i_ok,
    input logic [EVALUATORS-1:0] i_counts,
    input logic [EVALUATORS-1:0][CLUSTER_ID_W-1:0] i_cluster,
    input cstore_entry_t [EVALUATORS-1:0] i_cstore_rd_data,
    input mem_flag_t i_cstore_rd_flag,
    input cstore_entry_t [LAMBDA_MAX-1:0] i_lbuf,
    input logic [M_MAX-1:0][DELTA_W-1:0] i_delta,
    input logic signed [COST_W-1:0] i_best_cost,
    input logic i_best_moves,
    output logic o_lane_valid,
    output logic [EVALUATORS-1:0] o_lane_counts,
    output logic [EVALUATORS-1:0][CLUSTER_ID_W-1:0] o_lane_cluster,
    output logic signed [COST_W-1:0] o_lane_cost[EVALUATORS],
    output logic [EVALUATORS-1:0][M_MAX-1:0] o_lane_mask,
    output logic [EVALUATORS-1:0][PICK_FLIPS-1:0] o_lane_flip_valid,
    output logic [EVALUATORS-1:0][PICK_FLIPS-1:0][COL_W-1:0] o_lane_flip_col,
    output logic o_lane_ue,
    output logic o_valid,
    output logic o_last,
    output mem_flag_t o_flag,
    output logic o_ok,
    output logic o_below,
    output logic signed [COST_W-1:0] o_cost,
    output logic [FLIPS_MAX-1:0] o_flip_valid,
    output logic [FLIPS_MAX-1:0][COL_W-1:0] o_flip_col,
    output logic [M_MAX-1:0] o_mask,
    output logic [COUNT_W-1:0] o_count
);

  localparam int EVAL_LAT = 4;
  localparam int SUM_W = DELTA_W + $clog2(M_MAX);
  localparam int WEIGHT_W = PRIOR_W + 2;  // sum of up to four priors
  localparam int PART_W = PRIOR_W + 1;  // sum of two priors

  logic flush;

  assign flush = !i_rst_n || i_drop;

  // CANDIDATE LANE
  // A lane from the lambda buffer carries the buffer positions of its flipped
  // columns, and a weight-1 lane of OSD-CS the column index from the store.
  // Positions turn into column indices only for the four pair winners, so the
  // pipeline carries 16 bits per lane rather than four indices.
  localparam int REF_W = FLIPS_MAX * PAIR_IDX_W;

  typedef struct packed {
    logic                                 valid;
    logic                                 buffered;
    logic                                 counts;      // counts for a cluster
    logic [CLUSTER_ID_W-1:0]              cluster;
    logic [FLIPS_MAX-1:0]                 flip_valid;
    logic [FLIPS_MAX-1:0][PAIR_IDX_W-1:0] flip_ref;
  } lane_tag_t;

  // SELECT STAGE
  // A buffered lane's mask is the XOR of its set's buffer columns, taken per
  // row as the parity of the set under the row's 16 buffer bits. This serves
  // OSD-CS pairs and exhaustive sets alike, in place of one 16-to-1
  // multiplexer per flipped column.
  logic                                         sel_valid_r;
  logic                                         sel_last_r;
  logic        [     M_MAX-1:0][LAMBDA_MAX-1:0] lbuf_rows;
  logic        [EVALUATORS-1:0][     M_MAX-1:0] lane_mask;
  logic signed [    PART_W-1:0]                 lane_part   [EVALUATORS][2];
  lane_tag_t   [EVALUATORS-1:0]                 lane_tag;
  mem_flag_t                                    sel_flag;

  always_ff @(posedge i_clk) begin
    if (flush) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= i_valid;
    end
    sel_last_r <= i_last;
  end

  assign sel_flag = (sel_valid_r && !i_buffered) ? i_cstore_rd_flag : '0;

  always_comb begin
    for (int r = 0; r < M_MAX; r++) begin
      for (int l = 0; l < LAMBDA_MAX; l++) begin
        lbuf_rows[r][l] = i_lbuf[l].col[r];
      end
    end
  end

  for (genvar i = 0; i < EVALUATORS; i++) begin : g_lane_select
    logic signed [PRIOR_W-1:0] term[FLIPS_MAX];

    always_comb begin
      for (int j = 0; j < FLIPS_MAX; j++) begin
        term[j] = i_flip_valid[i][j] ? signed'(i_lbuf[i_pos[i][j]].weight) : '0;
      end
      lane_tag[i].valid      = sel_valid_r && i_ok[i];
      lane_tag[i].buffered   = i_buffered;
      lane_tag[i].counts     = i_counts[i];
      lane_tag[i].cluster    = i_cluster[i];
      lane_tag[i].flip_valid = i_flip_valid[i];
      if (i_buffered) begin
        for (int r = 0; r < M_MAX; r++) begin
          lane_mask[i][r] = ^(i_set[i] & lbuf_rows[r]);
        end
        lane_part[i][0]      = PART_W'(term[0]) + PART_W'(term[1]);
        lane_part[i][1]      = PART_W'(term[2]) + PART_W'(term[3]);
        lane_tag[i].flip_ref = i_pos[i];
      end else begin
        lane_mask[i]         = i_cstore_rd_data[i].col;
        lane_part[i][0]      = PART_W'(signed'(i_cstore_rd_data[i].weight));
        lane_part[i][1]      = '0;
        lane_tag[i].flip_ref = REF_W'(i_cstore_rd_data[i].idx);
      end
    end
  end

  // LANE PIPELINE
  // Stage 0 holds the selected candidates, the evaluators add EVAL_LAT
  // stages, and one more stage forms the cost. The weight is two partial sums
  // in stage 0 and their sum from stage 1. Costs are kept relative to
  // OSD-0, which starts the sweep as the best at 0: the OSD-0 cost is common
  // to every candidate, so it changes no comparison and is never computed.
  localparam int COST_STAGE = EVAL_LAT + 1;

  logic        [COST_STAGE:0]                            pipe_valid_r;
  logic        [COST_STAGE:0]                            pipe_last_r;
  mem_flag_t   [COST_STAGE:0]                            pipe_flag_r;
  lane_tag_t   [COST_STAGE:0][EVALUATORS-1:0]            pipe_tag_r;
  logic        [COST_STAGE:0][EVALUATORS-1:0][M_MAX-1:0] pipe_mask_r;
  logic signed [  PART_W-1:0]                            part_r       [EVALUATORS] [         2];
  logic signed [WEIGHT_W-1:0]                            pipe_weight_r[1:EVAL_LAT] [EVALUATORS];
  logic signed [   SUM_W-1:0]                            eval_sum     [EVALUATORS];
  logic signed [  COST_W-1:0]                            cost_r       [EVALUATORS];

  always_ff @(posedge i_clk) begin
    if (flush) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[COST_STAGE-1:0], sel_valid_r};
    end
    pipe_last_r    <= {pipe_last_r[COST_STAGE-1:0], sel_last_r};
    pipe_flag_r    <= {pipe_flag_r[COST_STAGE-1:0], sel_flag};
    pipe_tag_r[0]  <= lane_tag;
    pipe_mask_r[0] <= lane_mask;
    part_r         <= lane_part;
    for (int s = 1; s <= COST_STAGE; s++) begin
      pipe_tag_r[s]  <= pipe_tag_r[s-1];
      pipe_mask_r[s] <= pipe_mask_r[s-1];
    end
    for (int i = 0; i < EVALUATORS; i++) begin
      pipe_weight_r[1][i] <= WEIGHT_W'(part_r[i][0]) + WEIGHT_W'(part_r[i][1]);
    end
    for (int s = 2; s <= EVAL_LAT; s++) begin
      pipe_weight_r[s] <= pipe_weight_r[s-1];
    end
  end

  for (genvar i = 0; i < EVALUATORS; i++) begin : g_eval
    lbo_cs_eval #(
        .LATENCY(EVAL_LAT)
    ) u_eval (
        .i_clk  (i_clk),
        .i_mask (pipe_mask_r[0][i]),
        .i_delta(i_delta),
        .o_sum  (eval_sum[i])
    );

    always_ff @(posedge i_clk) begin
      cost_r[i] <= COST_W'(pipe_weight_r[EVAL_LAT][i]) + COST_W'(eval_sum[i]);
    end
  end

  // GROUP MINIMUM
  // Two compare levels per stage. A lower lane is an earlier candidate, so it
  // wins a tie.
  localparam int HALF = EVALUATORS / 2;

  logic                                   min_valid_r;
  logic                                   min_last_r;
  mem_flag_t                              min_flag_r;
  logic        [     HALF-1:0]            pair_ok_r;
  logic signed [   COST_W-1:0]            pair_cost_r      [HALF];
  lane_tag_t   [     HALF-1:0]            pair_tag_r;
  logic        [     HALF-1:0][M_MAX-1:0] pair_mask_r;
  logic        [  COUNT_W-1:0]            pair_count_r;
  logic                                   win_valid_r;
  logic                                   win_last_r;
  mem_flag_t                              win_flag_r;
  logic                                   win_ok_r;
  logic signed [   COST_W-1:0]            win_cost_r;
  logic        [FLIPS_MAX-1:0]            win_flip_valid_r;
  logic        [FLIPS_MAX-1:0][COL_W-1:0] win_flip_col_r;
  logic        [    M_MAX-1:0]            win_mask_r;
  logic        [  COUNT_W-1:0]            win_count_r;

  function automatic logic pick_second(
      input logic first_ok, input logic signed [COST_W-1:0] first_cost, input logic second_ok,
      input logic signed [COST_W-1:0] second_cost);
    return second_ok && (!first_ok || (second_cost < first_cost));
  endfunction

  always_ff @(posedge i_clk) begin
    if (flush) begin
      min_valid_r <= 1'b0;
      win_valid_r <= 1'b0;
    end else begin
      min_valid_r <= pipe_valid_r[COST_STAGE];
      win_valid_r <= min_valid_r;
    end
  end

  logic [   HALF-1:0] pair_pick_hi;
  logic [   HALF-1:0] pair_ok;
  logic [COUNT_W-1:0] lane_count;

  always_comb begin
    lane_count = '0;
    for (int h = 0; h < HALF; h++) begin
      pair_pick_hi[h] = pick_second(
        pipe_tag_r[COST_STAGE][2*h].valid,
        cost_r[2*h],
        pipe_tag_r[COST_STAGE][2*h+1].valid,
        cost_r[2*h+1]
      );
      pair_ok[h] = pipe_tag_r[COST_STAGE][2*h].valid || pipe_tag_r[COST_STAGE][2*h+1].valid;
      lane_count      = lane_count + COUNT_W'(pipe_tag_r[COST_STAGE][2*h].valid)
                      + COUNT_W'(pipe_tag_r[COST_STAGE][2*h+1].valid);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HALF; h++) begin
      pair_cost_r[h] <= cost_r[2*h+int'(pair_pick_hi[h])];
      pair_tag_r[h]  <= pipe_tag_r[COST_STAGE][2*h+int'(pair_pick_hi[h])];
      pair_mask_r[h] <= pipe_mask_r[COST_STAGE][2*h+int'(pair_pick_hi[h])];
    end
    pair_ok_r    <= pair_ok;
    pair_count_r <= lane_count;
    min_last_r   <= pipe_last_r[COST_STAGE];
    min_flag_r   <= pipe_flag_r[COST_STAGE];
  end

  // All six pair compares run side by side, so the winner is one compare level
  // and an AND deep rather than two compares with a cost mux between them.
  logic [HALF-1:0][HALF-1:0] beats;
  logic [HALF-1:0]           wins;
  logic [     1:0]           winner;

  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      for (int j = 0; j < HALF; j++) begin
        if (j < i) begin
          beats[i][j] = pick_second(pair_ok_r[j], pair_cost_r[j], pair_ok_r[i], pair_cost_r[i]);
        end else if (j > i) begin
          beats[i][j] = !pick_second(pair_ok_r[i], pair_cost_r[i], pair_ok_r[j], pair_cost_r[j]);
        end else begin
          beats[i][j] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < HALF; i++) begin
      wins[i] = pair_ok_r[i] && (&beats[i]);
    end
    winner = '0;
    for (int i = HALF - 1; i > 0; i--) begin
      if (wins[i]) winner = 2'(i);
    end
  end

  // FLIPPED COLUMNS OF THE PAIR WINNERS
  // Buffer positions become original column indices here, beside the
  // compares and off their path.
  logic [HALF-1:0][FLIPS_MAX-1:0][COL_W-1:0] pair_cols;

  always_comb begin
    for (int h = 0; h < HALF; h++) begin
      for (int j = 0; j < FLIPS_MAX; j++) begin
        if (!pair_tag_r[h].flip_valid[j]) begin
          pair_cols[h][j] = '0;
        end else if (pair_tag_r[h].buffered) begin
          pair_cols[h][j] = i_lbuf[pair_tag_r[h].flip_ref[j]].idx;
        end else begin
          pair_cols[h][j] = COL_W'(pair_tag_r[h].flip_ref);
        end
      end
    end
  end

  // IMPROVEMENT FLAG
  // Each pair winner is compared with the best cost and with the cost merging
  // in this cycle, which becomes the best if it improves, so the merge takes
  // its improvement from a flop. This keeps the cost compare off the wide
  // fan-out to the best-candidate outputs.
  logic [HALF-1:0] below_best;
  logic [HALF-1:0] below_merging;
  logic            win_below_r;

  always_comb begin
    for (int h = 0; h < HALF; h++) begin
      below_best[h]    = pair_cost_r[h] < i_best_cost;
      below_merging[h] = pair_cost_r[h] < win_cost_r;
    end
  end

  always_ff @(posedge i_clk) begin
    win_below_r      <= i_best_moves ? below_merging[winner] : below_best[winner];
    win_cost_r       <= pair_cost_r[winner];
    win_flip_valid_r <= pair_tag_r[winner].flip_valid;
    win_flip_col_r   <= pair_cols[winner];
    win_mask_r       <= pair_mask_r[winner];
    win_ok_r         <= |pair_ok_r;
    win_count_r      <= pair_count_r;
    win_last_r       <= min_last_r;
    win_flag_r       <= min_flag_r;
  end

  // OUTPUTS
  // The cost stage hands every lane to the cluster bests, with its flipped
  // columns as original indices.
  assign o_lane_valid = pipe_valid_r[COST_STAGE];
  assign o_lane_cost  = cost_r;
  assign o_lane_mask  = pipe_mask_r[COST_STAGE];
  assign o_lane_ue    = pipe_flag_r[COST_STAGE].ue.valid;

  always_comb begin
    for (int i = 0; i < EVALUATORS; i++) begin
      o_lane_counts[i]  = pipe_tag_r[COST_STAGE][i].valid && pipe_tag_r[COST_STAGE][i].counts;
      o_lane_cluster[i] = pipe_tag_r[COST_STAGE][i].cluster;
      for (int j = 0; j < PICK_FLIPS; j++) begin
        o_lane_flip_valid[i][j] = pipe_tag_r[COST_STAGE][i].flip_valid[j];
        if (!pipe_tag_r[COST_STAGE][i].flip_valid[j]) begin
          o_lane_flip_col[i][j] = '0;
        end else if (pipe_tag_r[COST_STAGE][i].buffered) begin
          o_lane_flip_col[i][j] = i_lbuf[pipe_tag_r[COST_STAGE][i].flip_ref[j]].idx;
        end else begin
          o_lane_flip_col[i][j] = COL_W'(pipe_tag_r[COST_STAGE][i].flip_ref);
        end
      end
    end
  end

  assign o_valid      = win_valid_r;
  assign o_last       = win_last_r;
  assign o_flag       = win_flag_r;
  assign o_ok         = win_ok_r;
  assign o_below      = win_below_r;
  assign o_cost       = win_cost_r;
  assign o_flip_valid = win_flip_valid_r;
  assign o_flip_col   = win_flip_col_r;
  assign o_mask       = win_mask_r;
  assign o_count      = win_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_ref_fits :
    assert (COL_W <= REF_W)
    else $error("a column index does not fit the %0d-bit lane reference", REF_W);
    a_four_flips :
    assert (FLIPS_MAX == 4)
    else $error("the weight sum takes four flipped columns, not %0d", FLIPS_MAX);
  end

  a_no_flag_on_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sel_valid_r && i_buffered |-> !i_cstore_rd_flag.ce.valid && !i_cstore_rd_flag.ue.valid)
  else $error("flag on a lambda-buffer group, which reads no RAM");
  a_drop_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop |=> !sel_valid_r && pipe_valid_r == '0 && !min_valid_r && !win_valid_r)
  else $error("a group still in the pipeline after a drop");
`endif

endmodule
