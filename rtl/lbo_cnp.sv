// Check-node lane: compressed min-sum state and messages of one check.
module lbo_cnp
  import lbo_pkg::*;
#(
    parameter  int INDEX   = 0,                 // check index of the lane
    localparam int CHECK_W = LAYER_BOUND_W + 1  // check index, 512 ends the last layer
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_idle,
    input  logic                     i_syndrome,
    input  logic                     i_soft,
    input  logic [         MU_W-1:0] i_mu,
    input  logic                     i_begin,
    input  logic                     i_first,
    input  logic [LAYER_BOUND_W-1:0] i_check_lo,
    input  logic [      CHECK_W-1:0] i_check_hi,
    input  logic [       SLOT_W-1:0] i_old_slot,     // a cycle ahead of the old message
    input  logic [         POST_W:0] i_post,         // {valid, posterior}
    input  logic                     i_update,
    input  logic                     i_direct,
    input  logic [       SLOT_W-1:0] i_update_slot,
    input  logic                     i_finish,
    input  logic [      ALPHA_W-1:0] i_alpha,
    input  logic                     i_round,        // round the scaling to nearest
    input  logic [       SLOT_W-1:0] i_msg_slot,     // a cycle ahead of o_msg
    input  logic                     i_flip_load,
    output logic [        MSG_W-1:0] o_msg,
    output logic                     o_ok,
    output logic                     o_flip
);

  localparam int DIFF_W = POST_W + 1;
  localparam int PROD_W = ALPHA_W + MAG_W;
  localparam int SCALE_SHIFT = 4;  // alpha in sixteenths
  // The syndrome node holds a slot index that no schedule slot uses, so that
  // every data edge takes min1 while it holds min1.
  localparam logic [SLOT_W-1:0] SYN_SLOT = SLOT_W'((1 << SLOT_W) - 1);
  localparam logic [CHECK_W-1:0] CHECK = CHECK_W'(INDEX);

  function automatic logic slot_sign(input logic [SCHED_SLOTS-1:0] signs,
                                     input logic [SLOT_W-1:0] slot);
    logic [(1<<SLOT_W)-1:0] slot_signs;
    slot_signs = (1 << SLOT_W)'(signs);
    return slot_signs[slot];
  endfunction

  function automatic logic [MSG_W-1:0] message(input logic [MAG_W-1:0] min1,
                                               input logic [MAG_W-1:0] min2, input logic take_min2,
                                               input logic negative);
    logic [MSG_W-1:0] mag;
    mag = {1'b0, take_min2 ? min2 : min1};
    return negative ? -mag : mag;
  endfunction

  // The half is added below the shift, so a rounded magnitude is the floor or
  // one more, and never exceeds 63 while alpha is at most 16.
  function automatic logic [PROD_W-1:0] scale_wide(
      input logic [MAG_W-1:0] mag, input logic [ALPHA_W-1:0] alpha, input logic round);
    logic [PROD_W-1:0] half;
    half = round ? PROD_W'(1 << (SCALE_SHIFT - 1)) : '0;
    return (PROD_W'(alpha) * PROD_W'(mag) + half) >> SCALE_SHIFT;
  endfunction

  function automatic logic [MAG_W-1:0] scale(input logic [MAG_W-1:0] mag,
                                             input logic [ALPHA_W-1:0] alpha, input logic round);
    return MAG_W'(scale_wide(mag, alpha, round));
  endfunction

  // CURRENT PASS STATE
  logic [MAG_W-1:0] min1_r;
  logic [MAG_W-1:0] min2_r;
  logic [SLOT_W-1:0] idx_r;
  logic sgn_r;
  logic [SCHED_SLOTS-1:0] sign_r;
  logic parity_r;
  logic syn_r;
  logic target_r;  // s xor the flip of the iteration that the next check pass decides

  // PREVIOUS PASS STATE
  logic [MAG_W-1:0] old_min1_r;
  logic [MAG_W-1:0] old_min2_r;
  logic [SLOT_W-1:0] old_idx_r;
  logic old_sgn_r;
  logic [SCHED_SLOTS-1:0] old_sign_r;

  // PIPELINE
  logic old_take_min2_r;
  logic old_sign_sel_r;
  logic take_min2_r;
  logic sign_sel_r;
  logic [MSG_W-1:0] old_msg_r;
  logic [MSG_W-1:0] q_r;
  logic q_valid_r;
  logic q_hd_r;
  logic [MSG_W-1:0] msg_r;

  logic [MAG_W-1:0] min1_nxt;
  logic [MAG_W-1:0] min2_nxt;
  logic [SLOT_W-1:0] idx_nxt;
  logic sgn_nxt;
  logic [SCHED_SLOTS-1:0] sign_nxt;
  logic parity_nxt;
  logic signed [DIFF_W-1:0] diff;
  logic [MSG_W-1:0] q_nxt;
  logic signed [POST_W-1:0] post_in;
  logic [MSG_W-1:0] q_direct;
  logic [MSG_W-1:0] q_now;
  logic q_valid_now;
  logic q_hd_now;
  logic [MAG_W-1:0] q_mag;
  logic [MAG_W-1:0] syn_mag;
  logic flip_nxt;
  logic parity_toggle;
  logic active;

  // LAYER
  // A lane outside the check range of the pass still forms its parity, but
  // keeps its state, and so its messages and its flip.
  assign active = ({1'b0, i_check_lo} <= CHECK) && (CHECK < i_check_hi);

  // EXTRINSIC INPUT
  always_comb begin
    diff = DIFF_W'($signed(i_post[POST_W-1:0])) - DIFF_W'($signed(old_msg_r));
    if (diff > DIFF_W'(MSG_MAX)) begin
      q_nxt = MSG_W'(MSG_MAX);
    end else if (diff < -DIFF_W'(MSG_MAX)) begin
      q_nxt = -MSG_W'(MSG_MAX);
    end else begin
      q_nxt = diff[MSG_W-1:0];
    end
  end

  // The first check pass subtracts no old message, so its input is only
  // clamped, which leaves room to update in the network output cycle.
  assign post_in = i_post[POST_W-1:0];

  always_comb begin
    if (post_in > POST_W'(MSG_MAX)) begin
      q_direct = MSG_W'(MSG_MAX);
    end else if (post_in < -POST_W'(MSG_MAX)) begin
      q_direct = -MSG_W'(MSG_MAX);
    end else begin
      q_direct = i_post[MSG_W-1:0];
    end
  end

  // MESSAGES
  // The slot's sign bit and min2 choice are registered a cycle before the
  // message is formed, to keep the wide slot select off the negation. The
  // state they read does not change in between: the old state is held for the
  // whole check pass, and the current state for the whole variable pass.
  always_ff @(posedge i_clk) begin
    old_take_min2_r <= (old_idx_r == i_old_slot);
    old_sign_sel_r <= slot_sign(old_sign_r, i_old_slot);
    take_min2_r <= (idx_r == i_msg_slot);
    sign_sel_r <= slot_sign(sign_r, i_msg_slot);
  end

  always_ff @(posedge i_clk) begin
    old_msg_r <= i_first ? '0 : message(
        old_min1_r, old_min2_r, old_take_min2_r, old_sgn_r ^ old_sign_sel_r
    );
    q_r <= q_nxt;
    q_valid_r <= i_post[POST_W];
    q_hd_r <= i_post[POST_W-1];
    msg_r <= message(min1_r, min2_r, take_min2_r, sgn_r ^ sign_sel_r);
  end

  // STATE UPDATE
  assign q_now = i_direct ? q_direct : q_r;
  assign q_valid_now = i_direct ? i_post[POST_W] : q_valid_r;
  assign q_hd_now = i_direct ? i_post[POST_W-1] : q_hd_r;
  assign q_mag = q_now[MSG_W-1] ? MAG_W'(-q_now) : q_now[MAG_W-1:0];

  always_comb begin
    min1_nxt = min1_r;
    min2_nxt = min2_r;
    idx_nxt = idx_r;
    sgn_nxt = sgn_r;
    sign_nxt = sign_r;
    parity_nxt = parity_r;
    if (i_begin) begin
      parity_nxt = 1'b0;
      if (active) begin
        min1_nxt = i_soft ? MAG_W'(i_mu) : MAG_W'(MSG_MAX);
        min2_nxt = MAG_W'(MSG_MAX);
        idx_nxt  = i_soft ? SYN_SLOT : '0;
        sgn_nxt  = 1'b0;
        sign_nxt = '0;
      end else if (i_first) begin
        // A lane whose layer has not run yet sends 0, and its first check
        // pass subtracts 0, so it starts the job with both minima at 0.
        min1_nxt = '0;
        min2_nxt = '0;
        idx_nxt  = '0;
        sgn_nxt  = 1'b0;
        sign_nxt = '0;
      end
    end else if (i_update && q_valid_now) begin
      parity_nxt = parity_r ^ q_hd_now;
      if (active) begin
        sign_nxt[i_update_slot] = q_now[MSG_W-1];
        sgn_nxt = sgn_r ^ q_now[MSG_W-1];
        if (q_mag < min1_r) begin
          min1_nxt = q_mag;
          min2_nxt = min1_r;
          idx_nxt  = i_update_slot;
        end else if (q_mag < min2_r) begin
          min2_nxt = q_mag;
        end
      end
    end else if (i_finish && active) begin
      min1_nxt = scale(min1_r, i_alpha, i_round);
      min2_nxt = scale(min2_r, i_alpha, i_round);
      sgn_nxt  = sgn_r ^ syn_r;
    end
  end

  always_ff @(posedge i_clk) begin
    min1_r <= min1_nxt;
    min2_r <= min2_nxt;
    idx_r <= idx_nxt;
    sgn_r <= sgn_nxt;
    sign_r <= sign_nxt;
    parity_r <= parity_nxt;
    // The syndrome is sampled in every idle cycle, the last being the start
    // cycle, so that i_start does not load every lane.
    if (i_idle) begin
      syn_r <= i_syndrome;
    end
    if (i_begin) begin
      old_min1_r <= min1_r;
      old_min2_r <= min2_r;
      old_idx_r  <= idx_r;
      old_sgn_r  <= sgn_r;
      old_sign_r <= sign_r;
    end
  end

  // SYNDROME NODE
  // The flip is taken from the state that finish has scaled, a cycle after
  // finish, to keep the compare off the scaling path. It is kept xor s, so the
  // convergence output has the depth of a hard lane.
  assign syn_mag  = (idx_r == SYN_SLOT) ? min2_r : min1_r;
  assign flip_nxt = i_soft && sgn_r && (syn_mag > MAG_W'(i_mu));

  always_ff @(posedge i_clk) begin
    if (i_begin && i_first) begin
      target_r <= syn_r;
    end else if (i_flip_load && active) begin
      target_r <= syn_r ^ flip_nxt;
    end
  end

  // CONVERGENCE
  // The check is formed from the parity toggle beside the state update rather
  // than from parity_nxt, because it reaches the engine's convergence register
  // through an AND tree in the same cycle.
  assign parity_toggle = i_update && (i_direct ? (i_post[POST_W] && i_post[POST_W-1]) :
      (q_valid_r && q_hd_r));

  assign o_msg = msg_r;
  assign o_ok = i_begin ? !target_r : (parity_r ^ parity_toggle) == target_r;
  assign o_flip = target_r ^ syn_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (SCHED_SLOTS >= (1 << SLOT_W) || MU_W != MAG_W) begin : g_bad_slot
    $error("lbo_cnp: no free slot index for the syndrome node, or mu is not a magnitude");
  end
  a_update_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update |-> !$isunknown(
      {q_valid_now, q_hd_now, q_now}
  ))
  else $error("lane update with unknown input");
  a_direct_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_direct |-> i_update)
  else $error("direct lane input without an update");
  a_update_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_update |-> int'(i_update_slot) < SCHED_SLOTS)
  else $error("lane update slot out of range");
  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_begin, i_update, i_finish}))
  else $error("lane begin, update and finish overlap");
  a_ok_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {parity_nxt, target_r}
  ) |-> o_ok == (parity_nxt == target_r))
  else $error("lane convergence differs from the parity of the pass");
  a_flip_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flip_load |-> !(i_idle || i_begin || i_update || i_finish))
  else $error("lane flip taken while the state changes");
  a_flip_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flip_load |-> !$isunknown(
      {i_soft, flip_nxt}
  ))
  else $error("lane flip unknown");
  a_flip_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_begin && i_first) |=> !o_flip)
  else $error("lane flip not cleared at the first check pass");
  a_flip_hard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_flip_load && !i_soft) |=> !o_flip)
  else $error("flip on a hard lane");
  a_soft_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (i_begin && i_soft && active) |=> (idx_r == SYN_SLOT) && (min1_r == MAG_W'($past(
      i_mu
  ))) && (min2_r == MAG_W'(MSG_MAX)))
  else $error("soft lane state does not start at the syndrome node");
  // The antecedent repeats the reset, because a one-cycle reset is over
  // before the consequent is checked.
  a_rest_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && ((i_begin && !i_first) || i_update || i_finish) && !active |=> $stable(
      {min1_r, min2_r, idx_r, sgn_r, sign_r}
  ))
  else $error("lane outside the check range changed its state");
  a_rest_flip_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && i_flip_load && !active |=> $stable(
      target_r
  ))
  else $error("lane outside the check range took a flip");
  a_rest_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (i_begin && i_first && !active) |=> (min1_r == '0) && (min2_r == '0))
  else $error("lane outside the first layer does not start with zero messages");

  // Scaled magnitudes at full width, and their floors. The alpha loaded for
  // check pass I scales nothing that is sent and may be unknown.
  logic [PROD_W-1:0] min1_wide;
  logic [PROD_W-1:0] min2_wide;
  logic [MAG_W-1:0] min1_floor;
  logic [MAG_W-1:0] min2_floor;
  logic scaled;

  assign min1_wide  = scale_wide(min1_r, i_alpha, i_round);
  assign min2_wide  = scale_wide(min2_r, i_alpha, i_round);
  assign min1_floor = MAG_W'((PROD_W'(i_alpha) * PROD_W'(min1_r)) >> SCALE_SHIFT);
  assign min2_floor = MAG_W'((PROD_W'(i_alpha) * PROD_W'(min2_r)) >> SCALE_SHIFT);
  assign scaled     = i_finish && active && !$isunknown(i_alpha);

  a_scale_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scaled && (i_alpha <= ALPHA_W'(ALPHA_MAX)) |->
        (min1_wide <= PROD_W'(MSG_MAX)) && (min2_wide <= PROD_W'(MSG_MAX)))
  else $error("scaled magnitude above 63");
  a_scale_floor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scaled && !i_round |-> (min1_nxt == min1_floor) && (min2_nxt == min2_floor))
  else $error("scaling without rounding differs from the floor");
  a_scale_round_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    scaled && i_round |-> (min1_nxt - min1_floor <= MAG_W'(1)) &&
        (min2_nxt - min2_floor <= MAG_W'(1)))
  else $error("rounded scaling is neither the floor nor one above it");
  a_round_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_finish |-> !$isunknown(i_round))
  else $error("lane scaling with an unknown rounding bit");
  a_syn_slot_soft :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_update || i_finish) && (idx_r == SYN_SLOT) |-> i_soft)
  else $error("syndrome node holds min1 in a hard lane");
`endif

endmodule
