// Per-cluster best candidates of the sweep, their combination and the record choice.
module lbo_cluster_best
  import lbo_pkg::*;
#(
    localparam int PICK_FLIPS = 2,  // flipped columns of an OSD-CS candidate
    localparam int SUM_W = COST_W + $clog2(CLUSTER_MAX)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,
    input logic [M_MAX-1:0] i_sol0,
    input logic i_valid,
    input logic [EVALUATORS-1:0] i_lane_counts,
    input logic [EVALUATORS-1:0][CLUSTER_ID_W-1:0] i_lane_cluster,
    input logic signed [COST_W-1:0] i_lane_cost[EVALUATORS],
    input logic [EVALUATORS-1:0][M_MAX-1:0] i_lane_mask,
    input logic [EVALUATORS-1:0][PICK_FLIPS-1:0] i_lane_flip_valid,
    input logic [EVALUATORS-1:0][PICK_FLIPS-1:0][COL_W-1:0] i_lane_flip_col,
    input logic i_lane_ue,  // lanes of a read with a UE, for the checks only
    input logic i_cluster_ok,
    input logic signed [COST_W-1:0] i_osd_cost,
    input logic [M_MAX-1:0] i_osd_sol,
    input logic [FLIPS_MAX-1:0] i_osd_flip_valid,
    input logic [FLIPS_MAX-1:0][COL_W-1:0] i_osd_flip_col,
    output logic [M_MAX-1:0] o_sol,
    output logic [REC_FLIPS_MAX-1:0] o_flip_valid,
    output logic [REC_FLIPS_MAX-1:0][COL_W-1:0] o_flip_col
);

  // LANE WINNERS
  // Every lane compares its cost with every other lane once, and a lane wins
  // its cluster when it beats each lane of the same cluster. A lower lane is
  // an earlier candidate, so it keeps a tie. This is one compare level deep,
  // where a tree per cluster would be three.
  logic [EVALUATORS-1:0][EVALUATORS-1:0] beats;
  logic [EVALUATORS-1:0][EVALUATORS-1:0] rival;
  logic [EVALUATORS-1:0]                 lane_wins;

  always_comb begin
    for (int i = 0; i < EVALUATORS; i++) begin
      for (int j = 0; j < EVALUATORS; j++) begin
        if (j > i) begin
          beats[i][j] = !(i_lane_cost[j] < i_lane_cost[i]);
        end else if (j < i) begin
          beats[i][j] = i_lane_cost[i] < i_lane_cost[j];
        end else begin
          beats[i][j] = 1'b1;
        end
        rival[i][j] = i_lane_counts[j] && (i_lane_cluster[j] == i_lane_cluster[i]);
      end
      lane_wins[i] = i_valid && i_lane_counts[i] && (&(beats[i] | ~rival[i]));
    end
  end

  logic        [CLUSTER_MAX-1:0][EVALUATORS-1:0]            pick_r;
  logic signed [     COST_W-1:0]                            lane_cost_r       [EVALUATORS];
  logic        [ EVALUATORS-1:0][     M_MAX-1:0]            lane_mask_r;
  logic        [ EVALUATORS-1:0][PICK_FLIPS-1:0]            lane_flip_valid_r;
  logic        [ EVALUATORS-1:0][PICK_FLIPS-1:0][COL_W-1:0] lane_flip_col_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < CLUSTER_MAX; t++) begin
      for (int i = 0; i < EVALUATORS; i++) begin
        pick_r[t][i] <= lane_wins[i] && (i_lane_cluster[i] == CLUSTER_ID_W'(t));
      end
    end
    lane_cost_r       <= i_lane_cost;
    lane_mask_r       <= i_lane_mask;
    lane_flip_valid_r <= i_lane_flip_valid;
    lane_flip_col_r   <= i_lane_flip_col;
  end

  // CLUSTER BESTS
  // The pick of a cluster is one-hot, so its cost, vector and columns are an
  // AND-OR of the lanes. A cluster takes it on a strictly lower cost change.
  // The bests are cleared a cycle after the start, from a local flop, to keep
  // the sweep's start net off their wide enables. The first group arrives
  // eleven cycles later.
  logic clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= i_start;
    end
  end

  logic signed [COST_W-1:0] best_cost_r[CLUSTER_MAX];
  logic [CLUSTER_MAX-1:0][M_MAX-1:0] best_vec_r;
  logic [CLUSTER_MAX-1:0][PICK_FLIPS-1:0] best_flip_valid_r;
  logic [CLUSTER_MAX-1:0][PICK_FLIPS-1:0][COL_W-1:0] best_flip_col_r;
  logic [CLUSTER_MAX-1:0] improve;
  logic signed [COST_W-1:0] pick_cost[CLUSTER_MAX];
  logic [CLUSTER_MAX-1:0][M_MAX-1:0] pick_vec;
  logic [CLUSTER_MAX-1:0][PICK_FLIPS-1:0] pick_flip_valid;
  logic [CLUSTER_MAX-1:0][PICK_FLIPS-1:0][COL_W-1:0] pick_flip_col;

  always_comb begin
    for (int t = 0; t < CLUSTER_MAX; t++) begin
      pick_cost[t]       = '0;
      pick_vec[t]        = '0;
      pick_flip_valid[t] = '0;
      pick_flip_col[t]   = '0;
      for (int i = 0; i < EVALUATORS; i++) begin
        if (pick_r[t][i]) begin
          pick_cost[t]       = pick_cost[t] | lane_cost_r[i];
          pick_vec[t]        = pick_vec[t] | lane_mask_r[i];
          pick_flip_valid[t] = pick_flip_valid[t] | lane_flip_valid_r[i];
          pick_flip_col[t]   = pick_flip_col[t] | lane_flip_col_r[i];
        end
      end
      improve[t] = (|pick_r[t]) && (pick_cost[t] < best_cost_r[t]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < CLUSTER_MAX; t++) begin
      if (clear_r) begin
        best_cost_r[t]       <= '0;
        best_vec_r[t]        <= '0;
        best_flip_valid_r[t] <= '0;
        best_flip_col_r[t]   <= '0;
      end else if (improve[t]) begin
        best_cost_r[t]       <= pick_cost[t];
        best_vec_r[t]        <= pick_vec[t];
        best_flip_valid_r[t] <= pick_flip_valid[t];
        best_flip_col_r[t]   <= pick_flip_col[t];
      end
    end
  end

  // COMBINATION
  // The clusters' vectors lie on disjoint pivot rows and their cost changes
  // add, so the combination is a plain sum and XOR of the bests.
  logic signed [SUM_W-1:0] cost_sum;
  logic        [M_MAX-1:0] vec_sum;

  always_comb begin
    cost_sum = '0;
    vec_sum  = i_sol0;
    for (int t = 0; t < CLUSTER_MAX; t++) begin
      cost_sum = cost_sum + SUM_W'(best_cost_r[t]);
      vec_sum  = vec_sum ^ best_vec_r[t];
    end
  end

  logic signed [        SUM_W-1:0]            comb_cost_r;
  logic        [        M_MAX-1:0]            comb_sol_r;
  logic        [REC_FLIPS_MAX-1:0]            comb_flip_valid_r;
  logic        [REC_FLIPS_MAX-1:0][COL_W-1:0] comb_flip_col_r;

  always_ff @(posedge i_clk) begin
    comb_cost_r       <= cost_sum;
    comb_sol_r        <= vec_sum;
    comb_flip_valid_r <= best_flip_valid_r;
    comb_flip_col_r   <= best_flip_col_r;
  end

  // RECORD CHOICE
  // The combination of a group and the OSD-CS best after the same group
  // stand in flops together, so the choice is registered and the merge
  // cycle drives the record with no compare in it.
  logic use_comb;

  assign use_comb = i_cluster_ok && (comb_cost_r < SUM_W'(i_osd_cost));

  always_ff @(posedge i_clk) begin
    if (use_comb) begin
      o_sol        <= comb_sol_r;
      o_flip_valid <= comb_flip_valid_r;
      o_flip_col   <= comb_flip_col_r;
    end else begin
      o_sol        <= i_osd_sol;
      o_flip_valid <= REC_FLIPS_MAX'(i_osd_flip_valid);
      o_flip_col   <= (REC_FLIPS_MAX * COL_W)'(i_osd_flip_col);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_slots :
    assert (REC_FLIPS_MAX == CLUSTER_MAX * PICK_FLIPS)
    else $error("record slots %0d do not hold %0d columns per cluster", REC_FLIPS_MAX, PICK_FLIPS);
  end

  a_clear_before_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_r |-> !(|pick_r))
  else $error("a lane reached the cluster bests in their clear cycle");

  // The bests hold no value before the first sweep after a reset, and the
  // combination none until a cycle after their first clear.
  logic started_r;
  logic comb_known_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r    <= 1'b0;
      comb_known_r <= 1'b0;
    end else begin
      if (i_start) started_r <= 1'b1;
      if (started_r && !clear_r) comb_known_r <= 1'b1;
    end
  end

  for (genvar t = 0; t < CLUSTER_MAX; t++) begin : g_checks
    a_pick_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) started_r |-> $onehot0(pick_r[t]))
    else $error("cluster %0d picked two lanes", t);

    a_change_not_positive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      started_r && !clear_r |-> best_cost_r[t] <= 0)
    else $error("cluster %0d holds a cost above OSD-0", t);
  end

  a_combination_not_above :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) comb_known_r |-> comb_cost_r <= 0)
  else $error("combination cost above OSD-0");

  // Lanes of a group read with a UE reach the bests two cycles before the
  // sweep stops at that group's merge, and no record takes them. Their vectors
  // may share pivot rows, so the check skips the bests until their next clear.
  logic lane_ue_r;
  logic bests_ue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_ue_r  <= 1'b0;
      bests_ue_r <= 1'b0;
    end else begin
      lane_ue_r <= i_valid && i_lane_ue;
      if (clear_r) begin
        bests_ue_r <= 1'b0;
      end else if (lane_ue_r) begin
        bests_ue_r <= 1'b1;
      end
    end
  end

  a_disjoint_vectors :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    started_r && !clear_r && !bests_ue_r |-> $countones(
      vec_sum ^ i_sol0
  ) == $countones(
      best_vec_r[0]
  ) + $countones(
      best_vec_r[1]
  ) + $countones(
      best_vec_r[2]
  ) + $countones(
      best_vec_r[3]
  ) + $countones(
      best_vec_r[4]
  ) + $countones(
      best_vec_r[5]
  ) + $countones(
      best_vec_r[6]
  ) + $countones(
      best_vec_r[7]
  ))
  else $error("cluster vectors share a pivot row");
`endif

endmodule
