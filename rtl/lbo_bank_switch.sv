// Bank valid bits, active bank, locks and the timed bank switch.
module lbo_bank_switch
  import lbo_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [ TIME_W-1:0] i_time_base,
  input  logic [        1:0] i_bank_valid_set,
  input  logic [        1:0] i_bank_valid_clr,
  input  logic               i_select_wr,
  input  logic               i_select_bank,
  input  logic [DELAY_W-1:0] i_delay,
  input  logic               i_arm_req,
  input  logic [ TIME_W-1:0] i_arm_boundary,
  output logic               o_arm_ack,
  output logic               o_arm_ok,
  input  logic               i_time_step,
  input  logic [  SLOTS-1:0] i_slot_busy,
  input  logic [  SLOTS-1:0] i_slot_bank,
  output logic [        1:0] o_bank_valid,
  output logic [        1:0] o_bank_lock,
  output logic               o_active_bank,
  output logic               o_switch_pending,
  output logic               o_bind_split,
  output logic               o_bind_old,
  output logic               o_bind_new,
  output logic [ TIME_W-1:0] o_bind_boundary,
  output logic               o_floor_valid,
  output logic [ TIME_W-1:0] o_floor_boundary,
  output logic               o_ev_switch_done,
  output logic               o_ev_switch_cancel
);

  localparam int HALF_W = TIME_W / 2;

  // ARM PIPELINE
  logic               arm1_r;
  logic [ TIME_W-1:0] arm1_boundary_r;
  logic [DELAY_W-1:0] arm1_delay_r;
  logic               arm2_r;
  logic [ TIME_W-1:0] arm2_boundary_r;
  logic               arm2_carry_r;
  logic               arm2_low_nonzero_r;
  logic [ HALF_W-1:0] arm2_time_high_r;
  logic [ HALF_W-1:0] arm2_retire_low_r;
  logic               arm2_retire_carry_r;
  logic [   HALF_W:0] low_diff;
  logic [   HALF_W:0] low_retire;
  logic [   HALF_W:0] high_diff;
  logic [ HALF_W-1:0] high_retire;
  logic               later;
  logic               arm_ok;
  logic               arm_apply;

  // SWITCH STATE
  logic [        1:0] valid_r;
  logic               active_r;
  logic               active_nxt;
  logic               pending_r;
  logic               pending_nxt;
  logic               flipped_r;
  logic               flipped_nxt;
  logic               old_r;
  logic               target_r;
  logic [ TIME_W-1:0] boundary_r;
  logic [ TIME_W-1:0] retire_r;
  logic               floor_valid_r;
  logic               floor_valid_nxt;
  logic [ TIME_W-1:0] floor_r;
  logic [ TIME_W-1:0] floor_nxt;
  logic               reach_boundary;
  logic               reach_retire;
  logic               ev_done;
  logic               ev_cancel;
  logic [        1:0] slot_lock;

  // BOUNDARY CHECK AND RETIRE TIME
  // B > T(ack) is taken as B > T(ack - 1) + 1, one half per cycle. The sum
  // B + ~T carries out when B > T and equals B - T - 1 otherwise, so it must
  // also be nonzero. A step of the time base in the ack cycle refuses the arm.
  assign low_diff = {1'b0, arm1_boundary_r[HALF_W-1:0]} + {1'b0, ~i_time_base[HALF_W-1:0]};
  assign low_retire = {1'b0, arm1_boundary_r[HALF_W-1:0]} + (HALF_W + 1)'(arm1_delay_r);
  assign high_diff = {1'b0, arm2_boundary_r[TIME_W-1:HALF_W]} + {1'b0, ~arm2_time_high_r}
                   + (HALF_W + 1)'(arm2_carry_r);
  assign high_retire = arm2_boundary_r[TIME_W-1:HALF_W] + HALF_W'(arm2_retire_carry_r);
  assign later = high_diff[HALF_W] && ((high_diff[HALF_W-1:0] != '0) || arm2_low_nonzero_r);
  assign arm_ok = later && !pending_r && valid_r[!active_r] && !i_time_step;
  assign arm_apply = arm2_r && arm_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm1_r <= 1'b0;
      arm2_r <= 1'b0;
    end else begin
      arm1_r <= i_arm_req;
      arm2_r <= arm1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arm_req) begin
      arm1_boundary_r <= i_arm_boundary;
      arm1_delay_r <= i_delay;
    end
    if (arm1_r) begin
      arm2_boundary_r <= arm1_boundary_r;
      arm2_carry_r <= low_diff[HALF_W];
      arm2_low_nonzero_r <= low_diff[HALF_W-1:0] != '0;
      arm2_time_high_r <= i_time_base[TIME_W-1:HALF_W];
      arm2_retire_low_r <= low_retire[HALF_W-1:0];
      arm2_retire_carry_r <= low_retire[HALF_W];
    end
    if (arm_apply) begin
      retire_r <= {high_retire, arm2_retire_low_r};
    end
  end

  // SWITCH PROGRESS
  // Only equalities are compared per cycle. A step of the time base wins over
  // a match in the same cycle, because that time was not reached in order.
  assign reach_boundary = pending_r && !flipped_r && (i_time_base == boundary_r);
  assign reach_retire = pending_r && (flipped_r || reach_boundary) && (i_time_base == retire_r);
  assign ev_done = i_time_step ? (pending_r && flipped_r) : reach_retire;
  assign ev_cancel = i_time_step && pending_r && !flipped_r;

  always_comb begin
    active_nxt = active_r;
    pending_nxt = pending_r;
    flipped_nxt = flipped_r;
    floor_valid_nxt = floor_valid_r;
    floor_nxt = floor_r;

    if (i_time_step) begin
      pending_nxt = 1'b0;
      floor_valid_nxt = 1'b0;
    end else begin
      if (reach_boundary) begin
        active_nxt  = target_r;
        flipped_nxt = 1'b1;
      end
      if (reach_retire) begin
        pending_nxt = 1'b0;
        floor_valid_nxt = 1'b1;
        floor_nxt = boundary_r;
      end
    end

    if (i_select_wr && !pending_r) begin
      active_nxt = i_select_bank;
    end

    if (arm_apply) begin
      pending_nxt = 1'b1;
      flipped_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      active_r <= 1'b0;
      pending_r <= 1'b0;
      flipped_r <= 1'b0;
      old_r <= 1'b0;
      target_r <= 1'b1;
      boundary_r <= '0;
      floor_valid_r <= 1'b0;
      floor_r <= '0;
    end else begin
      valid_r <= (valid_r | i_bank_valid_set) & ~i_bank_valid_clr;
      active_r <= active_nxt;
      pending_r <= pending_nxt;
      flipped_r <= flipped_nxt;
      floor_valid_r <= floor_valid_nxt;
      floor_r <= floor_nxt;
      if (arm_apply) begin
        old_r <= active_r;
        target_r <= !active_r;
        boundary_r <= arm2_boundary_r;
      end
    end
  end

  // LOCKS
  always_comb begin
    slot_lock = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (i_slot_busy[s]) begin
        slot_lock[i_slot_bank[s]] = 1'b1;
      end
    end
  end

  // OUTPUTS
  assign o_arm_ack = arm2_r;
  assign o_arm_ok = arm2_r && arm_ok;
  assign o_bank_valid = valid_r;
  assign o_bank_lock = {
    active_r || pending_r || slot_lock[1], !active_r || pending_r || slot_lock[0]
  };
  assign o_active_bank = active_r;
  assign o_switch_pending = pending_r;
  assign o_bind_split = pending_r;
  assign o_bind_old = pending_r ? old_r : active_r;
  assign o_bind_new = target_r;
  assign o_bind_boundary = boundary_r;
  assign o_floor_valid = floor_valid_r;
  assign o_floor_boundary = floor_r;
  assign o_ev_switch_done = ev_done;
  assign o_ev_switch_cancel = ev_cancel;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_select_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_select_wr |-> !pending_r)
  else $error("bank select while a switch is pending");
  a_select_arm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_select_wr && arm_apply))
  else $error("bank select in the cycle an arm is applied");
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ev_done && ev_cancel))
  else $error("switch both done and cancelled");
  a_pending_locks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> (o_bank_lock == 2'b11))
  else $error("bank unlocked while a switch is pending");
  a_flip_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reach_boundary |=> flipped_r || !pending_r)
  else $error("boundary reached without a flip");
`endif

endmodule
