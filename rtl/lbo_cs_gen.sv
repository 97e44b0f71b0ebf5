// Candidate generator of the exhaustive sweep, eight index sets per group.
module lbo_cs_gen
  import lbo_pkg::*;
#(
    parameter  int GROUP_W = 9,
    localparam int POS_W   = $clog2(LAMBDA_MAX)
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_start,
    input  logic [  LAMBDA_W-1:0]                           i_lambda_eff,
    input  logic [   ORDER_W-1:0]                           i_order,
    input  logic                                            i_issue,
    output logic [   GROUP_W-1:0]                           o_last_group,
    output logic [EVALUATORS-1:0][FLIPS_MAX-1:0][POS_W-1:0] o_pos,
    output logic [ FLIPS_MAX-1:0]                           o_flip_valid,
    output logic [EVALUATORS-1:0]                           o_ok
);

  localparam int LANE_W = $clog2(EVALUATORS);
  localparam int SETS_W = $clog2(E_GROUPS_MAX * EVALUATORS);  // sets of one weight, 0..1820
  localparam int TABLE_ROW_W = $clog2(E_GROUPS_MAX);
  localparam int TABLE_ROWS = 2 ** TABLE_ROW_W;
  localparam int Y_W = SETS_W - LANE_W;  // group within a weight
  localparam int LEVEL_W = $clog2(ORDER_MAX);  // weight k at level k - 1
  localparam int LAMBDA_VALUES = 2 ** LAMBDA_W;

  // SET COUNTS
  // Entry [l][k-1] is C(l, k), the number of k-subsets of the first l columns.
  typedef logic [LAMBDA_VALUES-1:0][ORDER_MAX-1:0][SETS_W-1:0] set_count_t;

  function automatic set_count_t set_counts();
    set_count_t counts;
    counts = '0;
    for (int l = 0; l <= LAMBDA_MAX; l++) begin
      for (int k = 1; k <= ORDER_MAX; k++) begin
        int value;
        value = 1;
        for (int j = 0; j < k; j++) value = value * (l - j) / (j + 1);
        counts[l][k-1] = (l >= k) ? SETS_W'(value) : '0;
      end
    end
    return counts;
  endfunction

  localparam set_count_t SET_COUNT = set_counts();

  // FIRST TABLE ROW OF EACH WEIGHT
  typedef logic [ORDER_MAX-1:0][TABLE_ROW_W-1:0] row_base_t;

  function automatic row_base_t row_bases();
    row_base_t bases;
    int row;
    row = 0;
    for (int level = 0; level < ORDER_MAX; level++) begin
      bases[level] = TABLE_ROW_W'(row);
      row += (int'(SET_COUNT[LAMBDA_MAX][level]) + EVALUATORS - 1) / EVALUATORS;
    end
    return bases;
  endfunction

  localparam row_base_t ROW_BASE = row_bases();

  // SUBSET TABLE
  // Row ROW_BASE[k-1] + y holds entries 8y .. 8y+7 of the colexicographic
  // list of k-subsets of 0..15, each as ascending indices. The successor of a
  // set raises its lowest index that can rise and resets the indices below it.
  typedef logic [TABLE_ROWS-1:0][EVALUATORS-1:0][FLIPS_MAX-1:0][POS_W-1:0] subset_table_t;

  function automatic subset_table_t subset_table();
    subset_table_t table_value;
    int pos[FLIPS_MAX];
    for (int row = 0; row < TABLE_ROWS; row++) table_value[row] = '0;
    for (int k = 1; k <= ORDER_MAX; k++) begin
      for (int j = 0; j < FLIPS_MAX; j++) pos[j] = j;
      for (int entry = 0; entry < int'(SET_COUNT[LAMBDA_MAX][k-1]); entry++) begin
        int row;
        int low;
        row = int'(ROW_BASE[k-1]) + entry / EVALUATORS;
        for (int j = 0; j < k; j++) begin
          table_value[row][entry%EVALUATORS][j] = POS_W'(pos[j]);
        end
        low = 0;
        while (low < k - 1 && pos[low] + 1 == pos[low+1]) low++;
        pos[low]++;
        for (int j = 0; j < low; j++) pos[j] = j;
      end
    end
    return table_value;
  endfunction

  localparam subset_table_t SUBSETS = subset_table();

  // GROUP COUNTS
  // Taken in the start cycle and summed in the next, so the issue of group 0
  // three cycles after the start sees them all.
  logic                             start_r;
  logic [ORDER_MAX-1:0][SETS_W-1:0] sets_r;
  logic [ORDER_MAX-1:0][   Y_W-1:0] y_last_r;
  logic [  GROUP_W-1:0]             last_group_r;
  logic [ORDER_MAX-1:0][   Y_W-1:0] groups;
  logic [  GROUP_W-1:0]             group_total;

  always_comb begin
    group_total = '0;
    for (int level = 0; level < ORDER_MAX; level++) begin
      groups[level] = Y_W'((sets_r[level] + SETS_W'(EVALUATORS - 1)) >> LANE_W);
      group_total   = group_total + GROUP_W'(groups[level]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r <= 1'b0;
    end else begin
      start_r <= i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int level = 0; level < ORDER_MAX; level++) begin
        sets_r[level] <= (ORDER_W'(level) < i_order) ? SET_COUNT[i_lambda_eff][level] : '0;
      end
    end
    if (start_r) begin
      for (int level = 0; level < ORDER_MAX; level++) y_last_r[level] <= groups[level] - 1'b1;
      last_group_r <= (group_total == '0) ? '0 : group_total - 1'b1;
    end
  end

  assign o_last_group = last_group_r;

  // ISSUE POSITION
  // An empty sweep still issues one group, with no live lane, so that its
  // merge comes at the cycle of the first group.
  logic [    LEVEL_W-1:0] level_r;
  logic [        Y_W-1:0] y_r;
  logic [TABLE_ROW_W-1:0] row_r;
  logic                   level_end;

  assign level_end = y_r == y_last_r[level_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      level_r <= '0;
      y_r     <= '0;
      row_r   <= '0;
    end else if (i_issue) begin
      if (level_end && level_r != LEVEL_W'(ORDER_MAX - 1)) begin
        level_r <= level_r + 1'b1;
        y_r     <= '0;
        row_r   <= ROW_BASE[level_r+1'b1];
      end else begin
        y_r   <= y_r + 1'b1;
        row_r <= row_r + 1'b1;
      end
    end
  end

  // TABLE READ
  logic [EVALUATORS-1:0] lane_ok;

  always_comb begin
    for (int i = 0; i < EVALUATORS; i++) begin
      lane_ok[i] = {y_r, LANE_W'(i)} < sets_r[level_r];
    end
  end

  always_ff @(posedge i_clk) begin
    o_pos        <= SUBSETS[row_r];
    o_flip_valid <= FLIPS_MAX'((2 << level_r) - 1);
    o_ok         <= i_issue ? lane_ok : '0;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_order_fits :
    assert (ORDER_MAX == FLIPS_MAX)
    else $error("order %0d does not match %0d flipped columns", ORDER_MAX, FLIPS_MAX);
    a_groups_fit :
    assert (int'(ROW_BASE[ORDER_MAX-1]) + (int'(SET_COUNT[LAMBDA_MAX][ORDER_MAX-1]) + 7) / 8
        == E_GROUPS_MAX)
    else $error("subset table does not hold %0d groups", E_GROUPS_MAX);
  end

  a_order_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_order <= ORDER_W'(ORDER_MAX))
  else $error("sweep order above %0d", ORDER_MAX);

  a_lambda_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> i_lambda_eff <= LAMBDA_W'(LAMBDA_MAX))
  else $error("lambda' above %0d", LAMBDA_MAX);

  a_issue_after_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_start || start_r) |-> !i_issue)
  else $error("group issued before the group counts are ready");

  a_issue_in_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue && lane_ok[0] |-> y_r <= y_last_r[level_r])
  else $error("live group past the last group of its weight");

  logic [LAMBDA_W-1:0] lambda_seen;

  always_ff @(posedge i_clk) begin
    if (i_start) lambda_seen <= i_lambda_eff;
  end

  // Every live set lies inside lambda' and its indices ascend.
  for (genvar i = 0; i < EVALUATORS; i++) begin : g_lane_checks
    for (genvar j = 0; j < FLIPS_MAX; j++) begin : g_slot_checks
      a_inside_lambda :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ok[i] && o_flip_valid[j] |-> LAMBDA_W'(o_pos[i][j]) < lambda_seen)
      else $error("lane %0d flips a column outside lambda'", i);
      if (j > 0) begin : g_ascending
        a_ascending :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_ok[i] && o_flip_valid[j] |-> o_pos[i][j] > o_pos[i][j-1])
        else $error("lane %0d indices out of order", i);
      end
    end
  end
`endif

endmodule
