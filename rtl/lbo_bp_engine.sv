// BP engine: router, Benes networks, check-node lanes, variable-node banks.
module lbo_bp_engine
  import lbo_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_start,
    input  job_tag_t                                   i_tag,
    input  logic         [     M_MAX-1:0]              i_syndrome,
    input  logic                                       i_abort,
    input  logic                                       i_release,
    input  bank_param_t                                i_param,
    input  logic         [     N_MAX-1:0][PRIOR_W-1:0] i_prior,
    input  bank_param2_t                               i_param2,
    input  alpha_sched_t                               i_alpha_sched,
    input  logic         [     N_MAX-1:0]              i_erase,
    input  logic         [     M_MAX-1:0][   MU_W-1:0] i_mu,
    input  bank_param3_t                               i_param3,
    input  bank_param4_t                               i_param4,
    output logic                                       o_sched_rd_en,
    output logic         [    SLOT_W-1:0]              o_sched_rd_addr,
    output logic                                       o_sched_rd_use,
    input  logic         [SCHED_BITS-1:0]              i_sched_rd_data,
    input  mem_flag_t                                  i_sched_rd_flag,
    output logic                                       o_busy,
    output job_tag_t                                   o_tag,
    output logic                                       o_hd_wr,
    output logic         [     N_MAX-1:0]              o_hd,
    output logic         [    ITER_W-1:0]              o_iters,
    output logic         [     M_MAX-1:0]              o_flips,
    output logic                                       o_conv,
    output logic                                       o_done,
    output logic                                       o_mem_ev,
    output mem_flag_t                                  o_mem_flag,
    output logic         [     N_MAX-1:0][ POST_W-1:0] o_post
);

  localparam int NET_LATENCY = 3;  // register ranks per network
  localparam int ADD_DELAY = NET_LATENCY + 1;  // bank bits, read port to mirror output
  localparam int OK_GROUP = 16;  // lanes per registered convergence group
  localparam int OK_GROUPS = (M_MAX + OK_GROUP - 1) / OK_GROUP;
  localparam int BANK_BITS = SCHED_BANK_BITS;

  // ROUTER
  logic capture;
  logic send;
  logic [SLOT_W-1:0] msg_slot;
  logic [SLOT_W-1:0] old_slot;
  logic add;
  logic update;
  logic direct;
  logic [SLOT_W-1:0] update_slot;
  logic begin_pass;
  logic first;
  logic finish;
  logic flip_load;
  logic load;
  logic [ALPHA_W-1:0] alpha;
  logic round;
  logic [LAYER_BOUND_W-1:0] check_lo;
  logic [LAYER_BOUND_W:0] check_hi;
  logic [NCNT_W-1:0] n;
  logic all_ok;
  // Only SOFT and LAYERS of the third parameter word reach the router and
  // the lanes.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_param3_t param3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign param3 = i_param3;

  lbo_bp_router #(
      .NET_LATENCY(NET_LATENCY)
  ) u_router (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_tag          (i_tag),
      .i_abort        (i_abort),
      .i_release      (i_release),
      .i_param        (i_param),
      .i_asched       (i_param2.asched),
      .i_alpha_sched  (i_alpha_sched),
      .i_layers       (param3.layers),
      .i_bounds       (i_param4),
      .i_all_ok       (all_ok),
      .o_sched_rd_en  (o_sched_rd_en),
      .o_sched_rd_addr(o_sched_rd_addr),
      .o_sched_rd_use (o_sched_rd_use),
      .i_sched_rd_flag(i_sched_rd_flag),
      .o_capture      (capture),
      .o_send         (send),
      .o_msg_slot     (msg_slot),
      .o_old_slot     (old_slot),
      .o_add          (add),
      .o_update       (update),
      .o_direct       (direct),
      .o_update_slot  (update_slot),
      .o_begin        (begin_pass),
      .o_first        (first),
      .o_finish       (finish),
      .o_flip_load    (flip_load),
      .o_load         (load),
      .o_alpha        (alpha),
      .o_round        (round),
      .o_check_lo     (check_lo),
      .o_check_hi     (check_hi),
      .o_n            (n),
      .o_busy         (o_busy),
      .o_tag          (o_tag),
      .o_hd_wr        (o_hd_wr),
      .o_iters        (o_iters),
      .o_conv         (o_conv),
      .o_done         (o_done),
      .o_mem_ev       (o_mem_ev),
      .o_mem_flag     (o_mem_flag)
  );

  // SCHEDULE ROW
  logic [NET_SWITCH_BITS-1:0] switch_r;
  logic [ADD_DELAY-1:0][BANK_BITS-1:0] bank_bits_r;
  logic [BANK_BITS-1:0] bank_bits_now;
  // The row pads the switch settings to whole words.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SCHED_BITS-1:0] row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign row = i_sched_rd_data;
  assign bank_bits_now = row[SCHED_BANK_BASE+:BANK_BITS];

  always_ff @(posedge i_clk) begin
    if (capture) begin
      switch_r <= row[NET_SWITCH_BITS-1:0];
    end
    bank_bits_r[0] <= bank_bits_now;
    for (int d = 1; d < ADD_DELAY; d++) begin
      bank_bits_r[d] <= bank_bits_r[d-1];
    end
  end

  // NETWORKS
  logic [NET_PORTS-1:0][ POST_W:0] bank_send;
  logic [NET_PORTS-1:0][ POST_W:0] lane_post;
  logic [NET_PORTS-1:0][MSG_W-1:0] lane_msg;
  logic [NET_PORTS-1:0][MSG_W-1:0] bank_msg;

  lbo_benes #(
      .PORTS  (NET_PORTS),
      .WIDTH  (POST_W + 1),
      .LATENCY(NET_LATENCY),
      .MIRROR (1'b0)
  ) u_forward (
      .i_clk (i_clk),
      .i_sel (switch_r),
      .i_data(bank_send),
      .o_data(lane_post)
  );

  lbo_benes #(
      .PORTS  (NET_PORTS),
      .WIDTH  (MSG_W),
      .LATENCY(NET_LATENCY),
      .MIRROR (1'b1)
  ) u_mirror (
      .i_clk (i_clk),
      .i_sel (switch_r),
      .i_data(lane_msg),
      .o_data(bank_msg)
  );

  // CHECK-NODE LANES
  logic [M_MAX-1:0] lane_ok;

  for (genvar l = 0; l < M_MAX; l++) begin : g_lane
    lbo_cnp #(
        .INDEX(l)
    ) u_cnp (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_idle       (!o_busy),
        .i_syndrome   (i_syndrome[l] && (l < int'(i_param.m))),
        .i_soft       (param3.soft_syn),
        .i_mu         (i_mu[l]),
        .i_begin      (begin_pass),
        .i_first      (first),
        .i_check_lo   (check_lo),
        .i_check_hi   (check_hi),
        .i_old_slot   (old_slot),
        .i_post       (lane_post[l]),
        .i_update     (update),
        .i_direct     (direct),
        .i_update_slot(update_slot),
        .i_finish     (finish),
        .i_alpha      (alpha),
        .i_round      (round),
        .i_msg_slot   (msg_slot),
        .i_flip_load  (flip_load),
        .o_msg        (lane_msg[l]),
        .o_ok         (lane_ok[l]),
        .o_flip       (o_flips[l])
    );
  end

  // CONVERGENCE
  logic [OK_GROUPS-1:0] group_ok_r;
  logic [OK_GROUPS*OK_GROUP-1:0] lane_ok_padded;

  assign lane_ok_padded = {{(OK_GROUPS * OK_GROUP - M_MAX) {1'b1}}, lane_ok};

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < OK_GROUPS; g++) begin
      group_ok_r[g] <= &lane_ok_padded[g*OK_GROUP+:OK_GROUP];
    end
  end

  assign all_ok = &group_ok_r;

  // EFFECTIVE PRIORS
  // The banks reload the prior at every variable pass, so the erasure mux
  // stays on the live path for the whole job. Its output is registered and the
  // banks load a cycle after the router asks, which is still ahead of the
  // first send and the first add of the pass.
  logic [N_MAX-1:0][PRIOR_W-1:0] prior;
  logic [N_MAX-1:0][PRIOR_W-1:0] prior_r;
  logic load_r;

  assign prior = eff_priors(i_prior, i_erase, i_param2.erase, i_param2.erase_llr);

  always_ff @(posedge i_clk) begin
    prior_r <= prior;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_r <= 1'b0;
    end else begin
      load_r <= load;
    end
  end

  // VARIABLE-NODE BANKS
  logic [VN_BANKS-1:0][BANK_COLS-1:0][ POST_W-1:0] post;
  logic [VN_BANKS-1:0][BANK_COLS-1:0][PRIOR_W-1:0] bank_prior;

  for (genvar p = 0; p < VN_BANKS; p++) begin : g_bank
    localparam int FIELD = BANK_SLOT_W * p;

    for (genvar k = 0; k < BANK_COLS; k++) begin : g_prior
      assign bank_prior[p][k] = prior_r[k*VN_BANKS+p];
    end

    lbo_vnp u_vnp (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_load      (load_r),
        .i_prior     (bank_prior[p]),
        .i_send      (send),
        .i_send_valid(bank_bits_now[FIELD]),
        .i_send_index(bank_bits_now[FIELD+1+:BANK_IDX_W]),
        .o_send      (bank_send[p]),
        .i_add       (add),
        .i_add_valid (bank_bits_r[ADD_DELAY-1][FIELD]),
        .i_add_index (bank_bits_r[ADD_DELAY-1][FIELD+1+:BANK_IDX_W]),
        .i_msg       (bank_msg[p]),
        .o_post      (post[p])
    );
  end

  // RESULTS
  // The columns below N are registered as a mask, which keeps the compare with
  // N off the hard decision outputs. It settles two cycles after the start,
  // long before the first hard decision is written.
  logic [N_MAX-1:0] in_range_r;

  for (genvar j = 0; j < N_MAX; j++) begin : g_col
    always_ff @(posedge i_clk) begin
      in_range_r[j] <= (j < int'(n));
    end

    assign o_post[j] = post[j%VN_BANKS][j/VN_BANKS];
    assign o_hd[j]   = post[j%VN_BANKS][j/VN_BANKS][POST_W-1] && in_range_r[j];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_events_tagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_conv || o_done || o_hd_wr) |-> !$isunknown(
      o_tag
  ) && !$isunknown(
      o_iters
  ))
  else $error("BP event with unknown tag or iteration count");
  a_mem_ev_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_ev |-> !$isunknown(
      {o_tag, o_mem_flag}
  ))
  else $error("memory event with unknown tag or flag");
  a_ue_act_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_ev && o_mem_flag.ue.valid) |-> !(o_conv || o_hd_wr || o_done))
  else $error("BP result in the cycle of a UE act");
  a_hd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hd_wr |-> !$isunknown(o_hd))
  else $error("BP hard decision unknown");
  a_hd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_hd_wr |-> in_range_r == N_MAX'((N_MAX + 1)'(1) << n) - 1'b1)
  else $error("column mask of the hard decision differs from N");
  a_flips_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hd_wr |-> !$isunknown(o_flips))
  else $error("BP flips unknown");
  // mu and SOFT are read live at every pass start and at every flip that a
  // hard decision write will carry.
  logic [M_MAX-1:0][MU_W-1:0] start_mu;
  logic start_soft;
  logic [MCNT_W-1:0] start_m;
  logic [LAYERS_W-1:0] start_layers;
  bank_param4_t start_bounds;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      start_mu     <= i_mu;
      start_soft   <= param3.soft_syn;
      start_m      <= i_param.m;
      start_layers <= param3.layers;
      start_bounds <= i_param4;
    end
  end

  a_layer_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy && !i_start && !i_abort |-> (param3.layers == start_layers) &&
        (i_param4 == start_bounds))
  else $error("LAYERS or the boundaries of a job changed while it runs");

  a_soft_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (begin_pass && !i_start) ||
        (flip_load && !o_conv && !o_done && !o_mem_flag.ue.valid && !i_abort) |->
        (i_mu == start_mu) && (param3.soft_syn == start_soft))
  else $error("mu or SOFT of a job changed while the lanes use them");
  // A lane at or above M has no edge and s = 0, so its sign never allows a flip.
  a_flips_in_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hd_wr |-> (o_flips >> start_m) == '0)
  else $error("flip of a check at or above M");
  a_flips_hard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hd_wr && !start_soft |-> o_flips == '0)
  else $error("flip in a hard job");
  a_done_post_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !$isunknown(o_post))
  else $error("BP posteriors unknown at done");
  // The effective prior of every variable pass is the one loaded at BP start.
  logic [N_MAX-1:0][PRIOR_W-1:0] start_prior;

  always_ff @(posedge i_clk) begin
    if (i_start) start_prior <= prior;
  end

  a_prior_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load && !i_start |-> prior == start_prior)
  else $error("effective prior of a variable pass differs from the one at BP start");
  a_load_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load |=> !(send || add))
  else $error("bank send or add in the cycle of a delayed load");
  a_load_delayed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_r |-> $past(load))
  else $error("bank load without a router load in the cycle before");
  a_row_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture |-> !$isunknown(
      i_sched_rd_data[NET_SWITCH_BITS-1:0]
  ))
  else $error("schedule row unknown");
  a_bank_bits_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) send |-> !$isunknown(bank_bits_now))
  else $error("bank fields of the schedule row unknown");
`endif

endmodule
