// Gauss-Jordan elimination array over GF(2), one sorted column retired per cycle.
module lbo_gf2_elim
  import lbo_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  logic [ M_MAX-1:0] i_syndrome,
    input  logic              i_shift,
    input  logic [ M_MAX-1:0] i_col,
    input  logic              i_step,
    input  logic              i_abort,
    output logic              o_retire_valid,
    output logic              o_retire_pivot,
    output logic [ ROW_W-1:0] o_retire_row,
    output logic [ M_MAX-1:0] o_retire_row_oh,
    output logic [ M_MAX-1:0] o_retire_col,
    output logic [ M_MAX-1:0] o_pivot_rows,
    output logic [MCNT_W-1:0] o_rank,
    output logic [ M_MAX-1:0] o_syndrome,
    output logic              o_in_span
);

  function automatic logic [M_MAX-1:0] first_one(input logic [M_MAX-1:0] bits);
    logic [M_MAX-1:0] below;
    below = bits << 1;
    for (int span = 1; span < M_MAX; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  function automatic logic [ROW_W-1:0] encode(input logic [M_MAX-1:0] onehot);
    logic [ROW_W-1:0] index;
    index = '0;
    for (int row = 0; row < M_MAX; row++) begin
      if (onehot[row]) index = index | ROW_W'(unsigned'(row));
    end
    return index;
  endfunction

  // ARRAY AND SYNDROME COLUMN
  logic [ M_MAX-1:0] col_r          [N_OSD];  // position 0 is the retire position
  logic [ M_MAX-1:0] syn_r;
  logic              advance;
  logic [ N_OSD-1:1] fan_bit;

  // PENDING ROW OPERATION
  // The loop copy feeds only the next pivot search. The fan-out copy drives the
  // array and the syndrome column and must be kept as a separate register in
  // synthesis, or its load lands on the loop.
  logic [ M_MAX-1:0] loop_pivot_r;
  logic [ M_MAX-1:0] loop_elim_r;
  // Kept apart from the loop copies, which synthesis would merge as equal
  // registers and so put the array fan-out back inside the pivot loop.
  (* keep *)logic [ M_MAX-1:0] fan_pivot_r;
  (* keep *)logic [ M_MAX-1:0] fan_elim_r;
  logic              pending_r;
  logic              stale_r;

  // PIVOT LOOP
  logic [ M_MAX-1:0] pivoted_r;
  logic [MCNT_W-1:0] rank_r;
  logic [ M_MAX-1:0] head;
  logic              head_bit;
  logic [ M_MAX-1:0] head_upd;
  logic [ M_MAX-1:0] cand_keep;
  logic [ M_MAX-1:0] cand_upd;
  logic [ M_MAX-1:0] first_keep;
  logic [ M_MAX-1:0] first_upd;
  logic              found_keep;
  logic              found_upd;
  logic [ M_MAX-1:0] step_col;
  logic [ M_MAX-1:0] step_pivot;
  logic              step_found;
  logic [ M_MAX-1:0] step_elim;

  // RETIRE OUTPUTS
  logic              retire_valid_r;
  logic              retire_pivot_r;
  logic [ M_MAX-1:0] retire_oh_r;
  logic [ M_MAX-1:0] retire_col_r;

  // PIVOT SEARCH FOR BOTH VALUES OF THE PIVOT ROW BIT
  // The head column still lacks the pending row operation. Its bit on the
  // pending pivot row only selects between the two searches, so the select is
  // off the find-first path.
  always_comb begin
    head       = col_r[0];
    head_bit   = |(head & loop_pivot_r);
    head_upd   = head ^ loop_elim_r;
    cand_keep  = head & ~pivoted_r;
    cand_upd   = head_upd & ~pivoted_r;
    first_keep = first_one(cand_keep);
    first_upd  = first_one(cand_upd);
    found_keep = |cand_keep;
    found_upd  = |cand_upd;
    step_col   = head_bit ? head_upd : head;
    step_pivot = head_bit ? first_upd : first_keep;
    step_found = head_bit ? found_upd : found_keep;
    step_elim  = step_found ? (step_col & ~step_pivot) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      loop_pivot_r <= '0;
      loop_elim_r  <= '0;
      fan_pivot_r  <= '0;
      fan_elim_r   <= '0;
      pending_r    <= 1'b0;
      pivoted_r    <= '0;
    end else if (i_step) begin
      loop_pivot_r <= step_pivot;
      loop_elim_r  <= step_elim;
      fan_pivot_r  <= step_pivot;
      fan_elim_r   <= step_elim;
      pending_r    <= step_found;
      pivoted_r    <= pivoted_r | step_pivot;
    end else begin
      loop_pivot_r <= '0;
      loop_elim_r  <= '0;
      fan_pivot_r  <= '0;
      fan_elim_r   <= '0;
      pending_r    <= 1'b0;
    end
  end

  // A pending operation is applied to the array only when the array advances.
  // After the last step the array is not needed, so it is left stale and only
  // the syndrome column takes the final operation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stale_r <= 1'b0;
    end else if (pending_r && !advance) begin
      stale_r <= 1'b1;
    end
  end

  // ARRAY SHIFT WITH THE PENDING OPERATION
  assign advance = i_shift || i_step;

  always_comb begin
    for (int pos = 1; pos < N_OSD; pos++) begin
      fan_bit[pos] = |(col_r[pos] & fan_pivot_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int pos = 0; pos < N_OSD - 1; pos++) begin
        col_r[pos] <= col_r[pos+1] ^ (fan_elim_r & {M_MAX{fan_bit[pos+1]}});
      end
      col_r[N_OSD-1] <= i_shift ? i_col : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      syn_r <= i_syndrome;
    end else begin
      syn_r <= syn_r ^ (fan_elim_r & {M_MAX{|(syn_r & fan_pivot_r)}});
    end
  end

  // RANK
  // The rank counts the registered retire flag, which keeps the adder off the
  // pivot loop. It is final with the syndrome column.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      rank_r <= '0;
    end else if (retire_valid_r && retire_pivot_r) begin
      rank_r <= rank_r + 1'b1;
    end
  end

  // RETIRE
  // A step in the abort cycle still moves the array, because the abort is
  // late and stays off the advance enable. Only its retire flag is dropped,
  // so nothing downstream takes the column.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      retire_valid_r <= 1'b0;
    end else begin
      retire_valid_r <= i_step && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_step) begin
      retire_pivot_r <= step_found;
      retire_oh_r    <= step_pivot;
      retire_col_r   <= step_col;
    end
  end

  // SPAN OF THE RETIRED COLUMNS
  // s' lies in the span of the retired columns once the syndrome column has no
  // one off their pivot rows, and stays there. The rows are gathered from the
  // retire register rather than pivoted_r, which belongs to the loop, so both
  // operands cover the columns retired up to the cycle before.
  logic [M_MAX-1:0] span_rows_r;
  logic             in_span_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      span_rows_r <= '0;
      in_span_r   <= 1'b0;
    end else begin
      if (retire_valid_r) span_rows_r <= span_rows_r | retire_oh_r;
      in_span_r <= (syn_r & ~span_rows_r) == '0;
    end
  end

  assign o_retire_valid  = retire_valid_r;
  assign o_retire_pivot  = retire_pivot_r;
  assign o_retire_row    = encode(retire_oh_r);
  assign o_retire_row_oh = retire_oh_r;
  assign o_retire_col    = retire_col_r;
  assign o_pivot_rows    = pivoted_r;
  assign o_rank          = rank_r;
  assign o_syndrome      = syn_r;
  assign o_in_span       = in_span_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pivot_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(loop_pivot_r))
  else $error("pivot register is not one-hot");

  a_copies_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fan_pivot_r == loop_pivot_r && fan_elim_r == loop_elim_r)
  else $error("loop and fan-out copies of the pending operation differ");

  a_pivot_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (step_pivot & pivoted_r) == '0)
  else $error("pivot chosen on a row that is already a pivot row");

  a_elim_off_pivot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (loop_elim_r & loop_pivot_r) == '0)
  else $error("row operation targets its own pivot row");

  // The step of an abort cycle pivots without a retire, so the pivot rows and
  // the rank agree only until an abort.
  logic aborted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      aborted_r <= 1'b0;
    end else if (i_abort) begin
      aborted_r <= 1'b1;
    end
  end

  a_rank_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aborted_r |-> $countones(
      pivoted_r
  ) == int'(rank_r) + int'(retire_valid_r && retire_pivot_r))
  else $error("rank differs from the number of pivot rows");

  a_step_fresh_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step |-> !stale_r)
  else $error("step on an array that missed a row operation");

  a_shift_no_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shift |-> !pending_r && !i_step)
  else $error("column loaded while elimination is in progress");

  // As below, the antecedent repeats the reset, because reset clears the
  // span rows and a one-cycle reset is over before the consequent is checked.
  a_span_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && in_span_r && !i_start |=> in_span_r)
  else $error("syndrome left the span of the retired columns");

  // The antecedents repeat the reset because a one-cycle reset is over before
  // the consequent is checked, and the step it catches is cleared.
  a_retire_follows_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && !i_start && i_step && !i_abort |=> o_retire_valid)
  else $error("retire output missing after a step");

  a_no_retire_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_abort |=> !o_retire_valid)
  else $error("column retired after an abort");
`endif

endmodule
