// Candidate lookup of the sweep: flipped positions, limits and cluster of each lane.
module lbo_cs_lookup
  import lbo_pkg::*;
#(
    parameter int GROUP_W = 8
) (
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  logic                                                            i_start,
    input  logic [  LAMBDA_W-1:0]                                           i_start_lambda,
    input  logic [   ORDER_W-1:0]                                           i_order,
    input  logic                                                            i_issue,
    output logic [   GROUP_W-1:0]                                           o_last_group,
    input  logic [   GROUP_W-1:0]                                           i_group,
    input  logic [   GROUP_W-1:0]                                           i_w1_groups,
    input  logic                                                            i_exhaustive,
    input  logic                                                            i_cluster,
    input  logic [  LAMBDA_W-1:0]                                           i_lambda_eff,
    input  logic [ OSD_CNT_W-1:0]                                           i_nonpivots,
    input  logic [ OSD_CNT_W-1:0]                                           i_region_np,
    input  logic [     N_OSD-1:0][CLUSTER_ID_W-1:0]                         i_np_cluster,
    output logic                                                            o_buffered,
    output logic [EVALUATORS-1:0][   FLIPS_MAX-1:0][$clog2(LAMBDA_MAX)-1:0] o_pos,
    output logic [EVALUATORS-1:0][   FLIPS_MAX-1:0]                         o_flip_valid,
    output logic [EVALUATORS-1:0][  LAMBDA_MAX-1:0]                         o_set,
    output logic [EVALUATORS-1:0]                                           o_ok,
    output logic [EVALUATORS-1:0]                                           o_counts,
    output logic [EVALUATORS-1:0][CLUSTER_ID_W-1:0]                         o_cluster
);

  localparam int LANE_W = $clog2(EVALUATORS);
  localparam int PAIR_IDX_W = $clog2(LAMBDA_MAX);
  localparam int POSITION_W = GROUP_W + LANE_W;

  // EXHAUSTIVE CANDIDATES
  // The generator reads its table in the issue cycle, so its index sets line
  // up with the pair lookup of OSD-CS in the wait cycle. An OSD-CS sweep gives
  // it order 0, which leaves every lane empty.
  logic [EVALUATORS-1:0][FLIPS_MAX-1:0][PAIR_IDX_W-1:0] e_pos;
  logic [ FLIPS_MAX-1:0]                                e_flip_valid;
  logic [EVALUATORS-1:0]                                e_ok;

  lbo_cs_gen #(
      .GROUP_W(GROUP_W)
  ) u_gen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_lambda_eff(i_start_lambda),
      .i_order     (i_order),
      .i_issue     (i_issue),
      .o_last_group(o_last_group),
      .o_pos       (e_pos),
      .o_flip_valid(e_flip_valid),
      .o_ok        (e_ok)
  );

  // PAIR TABLE
  // Pairs a < b < LAMBDA_MAX in lexicographic order; entry p of group y is lane p - 8y.
  typedef logic [2**$clog2(W2_PAIRS)-1:0][PAIR_IDX_W-1:0] pair_table_t;  // padded to a power of two

  function automatic pair_table_t pair_table(input bit second);
    pair_table_t table_value;
    int index;
    index = 0;
    table_value = '0;
    for (int a = 0; a < LAMBDA_MAX; a++) begin
      for (int b = a + 1; b < LAMBDA_MAX; b++) begin
        table_value[index] = second ? PAIR_IDX_W'(b) : PAIR_IDX_W'(a);
        index++;
      end
    end
    return table_value;
  endfunction

  localparam pair_table_t PAIR_A = pair_table(1'b0);
  localparam pair_table_t PAIR_B = pair_table(1'b1);

  // GROUP KIND
  logic [GROUP_W-1:0] pair_group;
  logic               buffered;

  assign pair_group = i_group - i_w1_groups;
  assign buffered   = i_exhaustive || (i_group >= i_w1_groups);

  always_ff @(posedge i_clk) begin
    o_buffered <= buffered;
  end

  // LANES
  // The pair table and the candidate limits are read in the wait cycle and
  // registered per lane with the one-hot set of buffer positions, so the
  // select stage only has the buffer read and the first weight sum behind
  // its flops.
  for (genvar i = 0; i < EVALUATORS; i++) begin : g_lane
    logic [$clog2(W2_PAIRS)-1:0]                 pair_index;
    logic [      PAIR_IDX_W-1:0]                 first;
    logic [      PAIR_IDX_W-1:0]                 second;
    logic [      POSITION_W-1:0]                 position;
    logic [       FLIPS_MAX-1:0][PAIR_IDX_W-1:0] pos;
    logic [       FLIPS_MAX-1:0]                 flip_valid;
    logic                                        ok;
    logic [      LAMBDA_MAX-1:0]                 set;
    logic [    CLUSTER_ID_W-1:0]                 first_cluster;
    logic [    CLUSTER_ID_W-1:0]                 second_cluster;
    logic [    CLUSTER_ID_W-1:0]                 single_cluster;
    logic                                        counts;
    logic [    CLUSTER_ID_W-1:0]                 cluster;

    assign pair_index = $clog2(W2_PAIRS)'({pair_group, LANE_W'(i)});
    assign first = PAIR_A[pair_index];
    assign second = PAIR_B[pair_index];
    assign position = {i_group, LANE_W'(i)};

    // A pair counts when both columns are region non-pivots of one cluster,
    // and b < K* covers a < K*.
    assign first_cluster = i_np_cluster[first];
    assign second_cluster = i_np_cluster[second];
    assign single_cluster = i_np_cluster[OSD_COL_W'(position)];

    always_comb begin
      if (!i_cluster || i_exhaustive) begin
        counts  = 1'b0;
        cluster = '0;
      end else if (buffered) begin
        counts  = (OSD_CNT_W'(second) < i_region_np) && (first_cluster == second_cluster);
        cluster = first_cluster;
      end else begin
        counts  = position < POSITION_W'(i_region_np);
        cluster = single_cluster;
      end
    end

    always_comb begin
      if (i_exhaustive) begin
        pos        = e_pos[i];
        flip_valid = e_flip_valid;
        ok         = e_ok[i];
      end else if (buffered) begin
        pos        = '0;
        pos[0]     = first;
        pos[1]     = second;
        flip_valid = FLIPS_MAX'(2'b11);
        ok         = LAMBDA_W'(second) < i_lambda_eff;
      end else begin
        pos        = '0;
        flip_valid = FLIPS_MAX'(1'b1);
        ok         = position < POSITION_W'(i_nonpivots);
      end
      set = '0;
      for (int j = 0; j < FLIPS_MAX; j++) begin
        if (flip_valid[j]) set[pos[j]] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      o_pos[i]        <= pos;
      o_flip_valid[i] <= flip_valid;
      o_set[i]        <= set;
      o_ok[i]         <= ok;
      o_counts[i]     <= counts;
      o_cluster[i]    <= cluster;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_positions_fit :
    assert (POSITION_W >= OSD_CNT_W)
    else $error("lane position narrower than the non-pivot count");
    a_pairs_fit :
    assert (LAMBDA_MAX <= N_OSD)
    else $error("a pair position falls outside the cluster ids");
  end
`endif

endmodule
