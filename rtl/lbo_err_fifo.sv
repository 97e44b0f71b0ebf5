// Error-record FIFO with several ordered pushes per cycle.
module lbo_err_fifo
  import lbo_pkg::*;
#(
    parameter  int DEPTH   = 16,
    parameter  int PUSHES  = SLOTS + 1,
    localparam int PTR_W   = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic     [ PUSHES-1:0] i_push_valid,
    input  err_rec_t [ PUSHES-1:0] i_push_rec,
    input  logic                   i_pop,
    input  logic                   i_clr_overflow,
    output err_rec_t               o_head,
    output logic     [COUNT_W-1:0] o_count,
    output logic                   o_overflow,
    output logic                   o_drop
);

  // STATE
  err_rec_t [  DEPTH-1:0]              entry_r;
  logic     [  PTR_W-1:0]              head_r;
  logic     [  PTR_W-1:0]              head_nxt;
  logic     [COUNT_W-1:0]              count_r;
  logic     [COUNT_W-1:0]              count_nxt;
  logic                                overflow_r;
  logic                                overflow_nxt;
  logic                                pop;

  // PUSH PLACEMENT
  logic     [ PUSHES-1:0]              accept;
  logic     [ PUSHES-1:0][  PTR_W-1:0] slot;
  logic     [COUNT_W-1:0]              accepted;
  logic     [        1:0][ PUSHES-1:0] accept_case;
  logic     [        1:0][COUNT_W-1:0] accepted_case;
  logic     [  PTR_W-1:0]              slot_offset;
  logic     [        1:0][COUNT_W-1:0] space_case;
  logic     [        1:0]              drop_case;

  assign pop = i_pop && (count_r != '0);

  // A pop frees its entry for pushes of the same cycle, so a full FIFO that
  // is popped and pushed in one cycle drops nothing. Placement is worked out
  // for both outcomes of the pop, which then only selects, to keep the pop
  // off the long path to the drop flag.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      space_case[c] = COUNT_W'(DEPTH) - count_r + COUNT_W'(c);
      accepted_case[c] = '0;
      for (int p = 0; p < PUSHES; p++) begin
        accept_case[c][p] = i_push_valid[p] && (accepted_case[c] < space_case[c]);
        accepted_case[c]  = accepted_case[c] + COUNT_W'(accept_case[c][p]);
      end
      drop_case[c] = |(i_push_valid & ~accept_case[c]);
    end
  end

  assign accept   = accept_case[pop];
  assign accepted = accepted_case[pop];

  // Accepted records fill the entries in order, so slot p follows from the
  // valid pushes before it.
  always_comb begin
    slot_offset = '0;
    for (int p = 0; p < PUSHES; p++) begin
      slot[p]     = head_r + PTR_W'(count_r) + slot_offset;
      slot_offset = slot_offset + PTR_W'(i_push_valid[p]);
    end
  end

  always_comb begin
    head_nxt     = head_r + PTR_W'(pop);
    count_nxt    = count_r - COUNT_W'(pop) + accepted;
    o_drop       = drop_case[pop];
    overflow_nxt = o_drop || (overflow_r && !i_clr_overflow);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r     <= '0;
      count_r    <= '0;
      overflow_r <= 1'b0;
    end else begin
      head_r     <= head_nxt;
      count_r    <= count_nxt;
      overflow_r <= overflow_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PUSHES; p++) begin
      if (accept[p]) entry_r[slot[p]] <= i_push_rec[p];
    end
  end

  // OUTPUTS
  assign o_head     = (count_r == '0) ? '0 : entry_r[head_r];
  assign o_count    = count_r;
  assign o_overflow = overflow_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH))
  else $error("error FIFO over its depth");
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0) |-> (count_nxt == accepted))
  else $error("error FIFO underflow");
  a_accept_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (PUSHES > 1) |-> !(accept[PUSHES-1] && !accept[0] && i_push_valid[0]))
  else $error("a later record taken before an earlier one");
`endif

endmodule
