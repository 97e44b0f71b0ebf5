// Registered time base and discontinuity detection for the timed events.
module lbo_time_ref
  import lbo_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [TIME_W-1:0] i_time_base,
    output logic [TIME_W-1:0] o_time_prev,
    output logic              o_step_now,
    output logic              o_time_step
);

  localparam int HALF_W = TIME_W / 2;

  logic [  HALF_W:0] next_lo_r;  // low half plus one, with its carry
  logic [HALF_W-1:0] next_hi_inc_r;  // high half plus one
  logic [TIME_W-1:0] time_next;
  logic              check_r;

  // TIME BASE
  // The previous value plus one is kept as two half-width increments, so that
  // no carry runs through the whole width behind the input.
  always_ff @(posedge i_clk) begin
    o_time_prev   <= i_time_base;
    next_lo_r     <= {1'b0, i_time_base[HALF_W-1:0]} + 1'b1;
    next_hi_inc_r <= i_time_base[TIME_W-1:HALF_W] + 1'b1;
  end

  assign time_next = {
    next_lo_r[HALF_W] ? next_hi_inc_r : o_time_prev[TIME_W-1:HALF_W], next_lo_r[HALF_W-1:0]
  };

  // DISCONTINUITY
  // The first cycle after reset has no previous time to compare with.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= 1'b0;
    end else begin
      check_r <= 1'b1;
    end
  end

  assign o_step_now = check_r && (i_time_base != time_next);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_time_step <= 1'b0;
    end else begin
      o_time_step <= o_step_now;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_step_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_time_step))
  else $error("time step flag unknown");
  a_step_after_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_now |=> o_time_step)
  else $error("discontinuity not registered");
`endif

endmodule
