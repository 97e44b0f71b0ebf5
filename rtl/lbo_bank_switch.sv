// Bank valid bits, active bank, locks and the timed bank switch.
module lbo_bank_switch
  import lbo_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic [ TIME_W-1:0] i_time_base,
  input  logic [ TIME_W-1:0] i_time_prev,
  input  logic               i_step_now,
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
  localparam int CHUNK_W = 16;
  localparam int CHUNKS = TIME_W / CHUNK_W;

  // ARM PIPELINE
  logic              arm1_r;
  logic              arm2_r;
  logic              arm3_r;
  logic [TIME_W-1:0] boundary_r;
  logic [ DELAY_W:0] delay_less_one_r;  // D - 1, signed
  logic [TIME_W-1:0] change_lead_r;  // B - 1
  logic [TIME_W-1:0] retire_lead_r;  // B + D - 1
  logic [HALF_W-1:0] limit_low_r;  // B - 2, low half
  logic              limit_valid_r;  // B >= 2
  logic [HALF_W-1:0] high_inc_r;  // high half of B, plus one
  logic [HALF_W-1:0] high_dec_r;  // high half of B, less one
  logic              change_borrow_r;
  logic              limit_borrow_r;
  logic              retire_carry_r;
  logic [CHUNKS-1:0] chunk_gt_r;
  logic [CHUNKS-1:0] chunk_eq_r;
  logic [HALF_W-1:0] delay_low;
  logic [  HALF_W:0] change_low;
  logic [  HALF_W:0] limit_low;
  logic [  HALF_W:0] retire_low;
  logic [HALF_W-1:0] change_high;
  logic [HALF_W-1:0] retire_high;
  logic [TIME_W-1:0] limit;
  logic              later;
  logic              arm_ok;
  logic              arm_apply;

  // SWITCH STATE
  logic [       1:0] valid_r;
  logic              active_r;
  logic              active_nxt;
  logic              pending_r;
  logic              pending_nxt;
  logic              flipped_r;
  logic              flipped_nxt;
  logic              old_r;
  logic              target_r;
  logic              floor_valid_r;
  logic              floor_valid_nxt;
  logic [TIME_W-1:0] floor_r;
  logic [TIME_W-1:0] floor_nxt;

  // TIMED EVENTS
  logic              change_fire_r;
  logic              retire_fire_r;
  logic              timed_ok;
  logic              change_load;
  logic              retire_load;
  logic              change_now;
  logic              retire_now;
  logic              ev_done;
  logic              ev_cancel;
  logic [       1:0] slot_lock;

  // ARM CHECK AND EVENT TIMES
  // No arm request comes while a switch is pending, so the registers loaded at
  // the request also serve the switch once arm3 applies it. Sums take a 32-bit
  // half per cycle from flops, and the high halves only move by one. The
  // expected time of arm3 is i_time_prev of arm2 plus two, or arm3 is a flush
  // cycle that refuses the arm, so arm2 compares B - 2 with i_time_prev. A
  // discontinuity in arm3 itself also refuses it.
  assign delay_low  = HALF_W'(signed'(delay_less_one_r));
  assign change_low = {1'b0, boundary_r[HALF_W-1:0]} - (HALF_W + 1)'(1);
  assign limit_low  = {1'b0, boundary_r[HALF_W-1:0]} - (HALF_W + 1)'(2);
  assign retire_low = {1'b0, boundary_r[HALF_W-1:0]} + {1'b0, delay_low};

  always_comb begin
    change_high = change_borrow_r ? high_dec_r : boundary_r[TIME_W-1:HALF_W];
    limit = {limit_borrow_r ? high_dec_r : boundary_r[TIME_W-1:HALF_W], limit_low_r};
    if (delay_less_one_r[DELAY_W]) begin
      retire_high = retire_carry_r ? boundary_r[TIME_W-1:HALF_W] : high_dec_r;
    end else begin
      retire_high = retire_carry_r ? high_inc_r : boundary_r[TIME_W-1:HALF_W];
    end
  end

  always_comb begin
    later = 1'b0;
    for (int k = 0; k < CHUNKS; k++) begin
      later = chunk_gt_r[k] || (chunk_eq_r[k] && later);
    end
    later = later && limit_valid_r;
  end

  assign arm_ok = later && !pending_r && valid_r[!active_r] && !i_step_now && !i_time_step;
  assign arm_apply = arm3_r && arm_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm1_r <= 1'b0;
      arm2_r <= 1'b0;
      arm3_r <= 1'b0;
    end else begin
      arm1_r <= i_arm_req;
      arm2_r <= arm1_r;
      arm3_r <= arm2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boundary_r <= '0;
    end else if (i_arm_req) begin
      boundary_r <= i_arm_boundary;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arm_req) begin
      delay_less_one_r <= {1'b0, i_delay} - 1'b1;
    end
    if (arm1_r) begin
      change_lead_r[HALF_W-1:0] <= change_low[HALF_W-1:0];
      change_borrow_r <= change_low[HALF_W];
      limit_low_r <= limit_low[HALF_W-1:0];
      limit_borrow_r <= limit_low[HALF_W];
      limit_valid_r <= |boundary_r[TIME_W-1:1];
      retire_lead_r[HALF_W-1:0] <= retire_low[HALF_W-1:0];
      retire_carry_r <= retire_low[HALF_W];
      high_inc_r <= boundary_r[TIME_W-1:HALF_W] + 1'b1;
      high_dec_r <= boundary_r[TIME_W-1:HALF_W] - 1'b1;
    end
    if (arm2_r) begin
      change_lead_r[TIME_W-1:HALF_W] <= change_high;
      retire_lead_r[TIME_W-1:HALF_W] <= retire_high;
      for (int k = 0; k < CHUNKS; k++) begin
        chunk_gt_r[k] <= limit[k*CHUNK_W+:CHUNK_W] > i_time_prev[k*CHUNK_W+:CHUNK_W];
        chunk_eq_r[k] <= limit[k*CHUNK_W+:CHUNK_W] == i_time_prev[k*CHUNK_W+:CHUNK_W];
      end
    end
  end

  // TIMED EVENTS
  // Each event is decided in the cycle before it, from the time base and the
  // event time less one, and fires from a flop. No event is loaded across a
  // time step or in a flush cycle, which resolves the switch instead.
  assign timed_ok = !i_step_now && !i_time_step;
  assign change_load = timed_ok && ((pending_r && !flipped_r) || arm_apply)
                    && (i_time_base == change_lead_r);
  assign retire_load = timed_ok && (pending_r || arm_apply) && (i_time_base == retire_lead_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      change_fire_r <= 1'b0;
      retire_fire_r <= 1'b0;
    end else begin
      change_fire_r <= change_load;
      retire_fire_r <= retire_load;
    end
  end

  assign change_now = change_fire_r && pending_r;
  assign retire_now = retire_fire_r && pending_r;

  // SWITCH PROGRESS
  // A flush cycle resolves a pending switch: it completes when the active
  // bank has already changed and is cancelled otherwise.
  assign ev_done = retire_now || (i_time_step && pending_r && flipped_r);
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
      if (change_now) begin
        active_nxt  = target_r;
        flipped_nxt = 1'b1;
      end
      if (retire_now) begin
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
  assign o_arm_ack = arm3_r;
  assign o_arm_ok = arm3_r && arm_ok;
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
  a_arm_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arm_req |-> !pending_r && !(arm1_r || arm2_r || arm3_r))
  else $error("arm request while a switch is pending or an arm is in progress");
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
  a_no_event_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_time_step |-> !change_fire_r && !retire_fire_r)
  else $error("timed switch event in a flush cycle");
  a_retire_after_change :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire_now |-> flipped_r || change_now)
  else $error("switch retired before the active bank changed");
  a_change_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    change_now |-> (i_time_prev + 1'b1 == boundary_r))
  else $error("active bank changed off its expected time");
  a_retire_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    retire_now |-> (i_time_prev == retire_lead_r))
  else $error("switch retired off its expected time");
  a_flip_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) change_now |=> flipped_r || !pending_r)
  else $error("boundary reached without a flip");
`endif

endmodule
