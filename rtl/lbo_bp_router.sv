// BP pass sequencing, schedule reads, convergence stop and job events.
module lbo_bp_router
  import lbo_pkg::*;
#(
    parameter  int NET_LATENCY = 3,
    localparam int CHECK_W     = LAYER_BOUND_W + 1  // check index, 512 ends the last layer
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_start,
    input  job_tag_t                         i_tag,
    input  logic                             i_abort,
    input  logic                             i_release,
    input  bank_param_t                      i_param,
    input  logic                             i_asched,
    input  alpha_sched_t                     i_alpha_sched,
    input  logic         [     LAYERS_W-1:0] i_layers,
    input  bank_param4_t                     i_bounds,
    input  logic                             i_all_ok,
    output logic                             o_sched_rd_en,
    output logic         [       SLOT_W-1:0] o_sched_rd_addr,
    output logic                             o_sched_rd_use,
    input  mem_flag_t                        i_sched_rd_flag,
    output logic                             o_capture,
    output logic                             o_send,
    output logic         [       SLOT_W-1:0] o_msg_slot,
    output logic         [       SLOT_W-1:0] o_old_slot,
    output logic                             o_add,
    output logic                             o_update,
    output logic                             o_direct,
    output logic         [       SLOT_W-1:0] o_update_slot,
    output logic                             o_begin,
    output logic                             o_first,
    output logic                             o_finish,
    output logic                             o_flip_load,
    output logic                             o_load,
    output logic         [      ALPHA_W-1:0] o_alpha,
    output logic                             o_round,
    output logic         [LAYER_BOUND_W-1:0] o_check_lo,
    output logic         [      CHECK_W-1:0] o_check_hi,
    output logic         [       NCNT_W-1:0] o_n,
    output logic                             o_busy,
    output job_tag_t                         o_tag,
    output logic                             o_hd_wr,
    output logic         [       ITER_W-1:0] o_iters,
    output logic                             o_conv,
    output logic                             o_done,
    output logic                             o_mem_ev,
    output mem_flag_t                        o_mem_flag
);

  // Cycles from a schedule read to the stages that use it. Every pass but the
  // first check pass of a job reads each row a cycle ahead of its slot in the
  // pass, so its stages land as they would with a one-cycle read. The first
  // check pass cannot read before i_start, so its rows update straight from
  // the network (AT_DIRECT) and skip the extrinsic register, whose old
  // message is zero in that pass anyway.
  localparam int READ_LAT = 2;  // read enable to data and flag
  localparam int AT_CAPTURE = READ_LAT;  // row on the read port, banks send
  localparam int AT_NET = AT_CAPTURE + 1 + NET_LATENCY;  // network output
  localparam int AT_OLD = AT_NET - 1;  // lanes regenerate the old message
  localparam int AT_ADD = AT_NET;  // banks add the messages
  localparam int AT_UPDATE = AT_NET + 1;  // lanes update min1, min2, idx, signs
  localparam int AT_DIRECT = AT_NET;  // first check pass, no extrinsic register
  localparam int DEPTH = AT_UPDATE;
  // One count past the longest pass, so that cyc_r + 1 cannot wrap.
  localparam int CYC_W = $clog2(SCHED_SLOTS + CP_FILL + 1);
  localparam logic [CYC_W-1:0] CP_DECIDE = CYC_W'(CP_FILL - 2);
  localparam logic [CYC_W-1:0] CP_LAST = CYC_W'(CP_FILL - 1);
  localparam logic [CYC_W-1:0] VP_DECIDE = CYC_W'(VP_FILL - 2);
  localparam logic [CYC_W-1:0] VP_LAST = CYC_W'(VP_FILL - 1);
  localparam logic [CHECK_W-1:0] CHECK_END = CHECK_W'(1 << LAYER_BOUND_W);

  typedef enum logic [1:0] {
    PH_IDLE,
    PH_CHECK,
    PH_VAR,
    PH_HOLD
  } phase_e;

  phase_e phase_r;
  phase_e phase_nxt;
  logic [CYC_W-1:0] cyc_r;
  logic [CYC_W-1:0] cyc_nxt;
  logic [ITER_W-1:0] iter_r;
  logic [ITER_W-1:0] iter_nxt;
  logic [SLOT_W-1:0] len_r;
  logic [ITER_W-1:0] iters_r;
  logic [ALPHA_W-1:0] alpha_r;
  logic asched_r;
  logic [NCNT_W-1:0] n_r;
  logic round_r;  // bank wider than N_OSD, scaling rounds to nearest
  job_tag_t tag_r;
  logic [DEPTH:1] issue_r;
  logic [DEPTH:1] issue_direct_r;
  logic [DEPTH:1][SLOT_W-1:0] issue_slot_r;
  logic conv_r;
  logic done_r;
  logic hd_wr_r;
  mem_flag_t pass_flag_r;
  logic mem_ev_r;
  mem_flag_t mem_flag_r;

  // Only the BP fields of the parameter word are used.
  /* verilator lint_off UNUSEDSIGNAL */
  bank_param_t param;
  /* verilator lint_on UNUSEDSIGNAL */
  logic kill;
  logic issue;
  logic issue_ahead;
  logic issue_direct;
  logic ahead_in_pass;
  logic ahead_next_pass;
  logic [SLOT_W-1:0] issue_slot;
  logic flag_take;
  logic cp_end;
  logic vp_end;
  logic pass_decide;
  logic pass_ue;
  logic stop;
  logic [CYC_W-1:0] cp_decide;
  logic [CYC_W-1:0] cp_last;
  logic [CYC_W-1:0] vp_decide;
  logic [CYC_W-1:0] vp_last;
  logic iter_step;
  logic [ITER_W-2:0] next_index;

  assign param = i_param;
  assign kill = i_abort && (phase_r != PH_IDLE);
  assign cp_decide = CYC_W'(len_r) + CP_DECIDE;
  assign cp_last = CYC_W'(len_r) + CP_LAST;
  assign vp_decide = CYC_W'(len_r) + VP_DECIDE;
  assign vp_last = CYC_W'(len_r) + VP_LAST;

  // SCHEDULE READS
  // The first check pass reads in its own slot cycles, from slot 0 in the
  // start cycle. Every later pass reads the row of the next cycle, so the
  // pass that follows is read from the last cycle of the one before, once its
  // decision is known. The ahead terms leave i_start out, because no start
  // comes while a pass runs, and cyc_r is zero in the start cycle, which keeps
  // i_start off the address.
  assign issue_direct = i_start ||
      ((phase_r == PH_CHECK) && (iter_r == '0) && (cyc_r < CYC_W'(len_r)) && !kill);
  assign ahead_in_pass = (((phase_r == PH_CHECK) && (iter_r != '0)) || (phase_r == PH_VAR)) &&
      (cyc_r + 1'b1 < CYC_W'(len_r));
  assign ahead_next_pass =
      ((phase_r == PH_CHECK) && (cyc_r == cp_last) && !conv_r && !done_r && !stop) ||
      ((phase_r == PH_VAR) && (cyc_r == vp_last) && !stop);
  assign issue_ahead = (ahead_in_pass || ahead_next_pass) && !kill;
  assign issue = issue_direct || issue_ahead;
  assign issue_slot = !issue_ahead ? cyc_r[SLOT_W-1:0] :
      ahead_next_pass ? '0 : cyc_r[SLOT_W-1:0] + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      issue_r <= '0;
    end else begin
      issue_r <= {issue_r[DEPTH-1:1], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    issue_slot_r[1]   <= issue_slot;
    issue_direct_r[1] <= issue_direct;
    for (int d = 2; d <= DEPTH; d++) begin
      issue_slot_r[d]   <= issue_slot_r[d-1];
      issue_direct_r[d] <= issue_direct_r[d-1];
    end
  end

  // PHASE AND ITERATION
  always_comb begin
    phase_nxt = phase_r;
    cyc_nxt   = cyc_r + 1'b1;
    iter_nxt  = iter_r;
    case (phase_r)
      PH_IDLE: begin
        cyc_nxt = '0;
        if (i_start) begin
          phase_nxt = PH_CHECK;
          cyc_nxt   = CYC_W'(1);
          iter_nxt  = '0;
        end
      end
      PH_CHECK: begin
        if (cyc_r == cp_last) begin
          cyc_nxt = '0;
          if (conv_r || stop) begin
            phase_nxt = PH_IDLE;
          end else if (done_r) begin
            phase_nxt = PH_HOLD;
          end else begin
            phase_nxt = PH_VAR;
          end
        end
      end
      PH_VAR: begin
        if (iter_step) begin
          iter_nxt = iter_r + 1'b1;
        end
        if (cyc_r == vp_last) begin
          cyc_nxt   = '0;
          phase_nxt = stop ? PH_IDLE : PH_CHECK;
        end
      end
      PH_HOLD: begin
        cyc_nxt = '0;
        if (i_release) begin
          phase_nxt = PH_IDLE;
        end
      end
      default: begin
        phase_nxt = PH_IDLE;
        cyc_nxt   = '0;
      end
    endcase
    if (kill) begin
      phase_nxt = PH_IDLE;
      cyc_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PH_IDLE;
      cyc_r   <= '0;
      iter_r  <= '0;
    end else begin
      phase_r <= phase_nxt;
      cyc_r   <= cyc_nxt;
      iter_r  <= iter_nxt;
    end
  end

  // JOB PARAMETERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      len_r <= '0;
      iters_r <= '0;
      asched_r <= 1'b0;
      n_r <= '0;
      round_r <= 1'b0;
      tag_r <= '0;
    end else if (i_start) begin
      len_r <= param.sched_len;
      iters_r <= param.iters;
      asched_r <= i_asched;
      n_r <= param.n;
      round_r <= (param.n > NCNT_W'(N_OSD));
      tag_r <= i_tag;
    end
  end

  // SCALING OF THE NEXT VARIABLE PASS
  // alpha_k is loaded when iteration k begins, a whole check pass before the
  // lanes scale with it at the end of check pass k. The table is read live,
  // since the job's bank is locked. The entry loaded for check pass I scales
  // nothing that is sent.
  assign iter_step  = (phase_r == PH_VAR) && (cyc_r == vp_decide) && !pass_ue;
  assign next_index = iter_r[ITER_W-2:0] + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alpha_r <= '0;
    end else if (i_start) begin
      alpha_r <= i_asched ? i_alpha_sched[0] : param.alpha;
    end else if (iter_step && asched_r) begin
      alpha_r <= i_alpha_sched[next_index];
    end
  end

  // LAYER OF THE NEXT PASS
  // The layer count wraps at G - 1, and the check range of the layer is
  // registered with it in the variable pass before, where alpha_k+1 is
  // loaded. The lanes use the range from the begin of the check pass to its
  // flips. The boundaries are read live, as the ALPHA table is.
  logic [LAYERS_W-1:0] layers_r;
  logic [LAYERS_W-1:0] layer_r;
  logic [LAYERS_W-1:0] layer_nxt;
  logic [LAYER_BOUND_W-1:0] check_lo_r;
  logic [CHECK_W-1:0] check_hi_r;

  function automatic logic [LAYER_BOUND_W-1:0] layer_lo(input logic [LAYERS_W-1:0] layer,
                                                        input bank_param4_t bounds);
    layer_lo = '0;
    for (int g = 1; g < LAYERS_MAX; g++) begin
      if (layer == LAYERS_W'(g)) begin
        layer_lo = bounds[g-1];
      end
    end
  endfunction

  function automatic logic [CHECK_W-1:0] layer_hi(input logic [LAYERS_W-1:0] layer,
                                                  input logic [LAYERS_W-1:0] layers,
                                                  input bank_param4_t bounds);
    layer_hi = CHECK_END;
    for (int g = 0; g < LAYER_BOUNDS; g++) begin
      if ((layer == LAYERS_W'(g)) && (layer != layers)) begin
        layer_hi = {1'b0, bounds[g]};
      end
    end
  endfunction

  assign layer_nxt = (layer_r == layers_r) ? '0 : layer_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      layers_r   <= '0;
      layer_r    <= '0;
      check_lo_r <= '0;
      check_hi_r <= CHECK_END;
    end else if (i_start) begin
      layers_r   <= i_layers;
      layer_r    <= '0;
      check_lo_r <= '0;
      check_hi_r <= layer_hi('0, i_layers, i_bounds);
    end else if (iter_step) begin
      layer_r    <= layer_nxt;
      check_lo_r <= layer_lo(layer_nxt, i_bounds);
      check_hi_r <= layer_hi(layer_nxt, layers_r, i_bounds);
    end
  end

  // MEMORY FLAGS
  // A flag comes with its row and is gathered into the pass it belongs to.
  // No row of a pass arrives in its decision cycle, so the gather is cleared
  // there.
  assign flag_take = issue_r[AT_CAPTURE];
  assign cp_end = (phase_r == PH_CHECK) && (cyc_r == cp_decide);
  assign vp_end = (phase_r == PH_VAR) && (cyc_r == vp_decide);
  assign pass_decide = cp_end || vp_end;
  assign pass_ue = pass_flag_r.ue.valid;
  assign stop = mem_ev_r && mem_flag_r.ue.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill || pass_decide) begin
      pass_flag_r <= '0;
    end else if (flag_take) begin
      if (!pass_flag_r.ce.valid) begin
        pass_flag_r.ce <= i_sched_rd_flag.ce;
      end
      if (!pass_flag_r.ue.valid) begin
        pass_flag_r.ue <= i_sched_rd_flag.ue;
      end
    end
  end

  // EVENTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || kill) begin
      conv_r   <= 1'b0;
      done_r   <= 1'b0;
      hd_wr_r  <= 1'b0;
      mem_ev_r <= 1'b0;
    end else begin
      conv_r   <= cp_end && i_all_ok && !pass_ue;
      done_r   <= cp_end && !i_all_ok && (iter_r == iters_r) && !pass_ue;
      hd_wr_r  <= vp_end && !pass_ue;
      mem_ev_r <= pass_decide && (pass_flag_r.ce.valid || pass_ue);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_flag_r <= '0;
    end else if (pass_decide) begin
      mem_flag_r <= pass_flag_r;
    end
  end

  // LANE AND BANK CONTROL
  assign o_sched_rd_en = issue;
  assign o_sched_rd_addr = issue_slot;
  assign o_sched_rd_use = issue;
  assign o_capture = issue_r[AT_CAPTURE];
  assign o_send = issue_r[AT_CAPTURE] && (phase_r == PH_CHECK);
  // The lanes select the sign bit of a slot a cycle ahead of the message that
  // uses it, so both slots leave one stage early.
  assign o_msg_slot = issue_slot_r[AT_CAPTURE-1];
  assign o_old_slot = issue_slot_r[AT_OLD-1];
  assign o_add = issue_r[AT_ADD] && (phase_r == PH_VAR);
  assign o_direct = issue_r[AT_DIRECT] && issue_direct_r[AT_DIRECT];
  assign o_update = (o_direct || (issue_r[AT_UPDATE] && !issue_direct_r[AT_UPDATE])) &&
      (phase_r == PH_CHECK);
  assign o_update_slot = o_direct ? issue_slot_r[AT_DIRECT] : issue_slot_r[AT_UPDATE];
  // Check pass 0 begins the lane state in S + 1, its first cycle after the
  // start, which keeps i_start off the wide begin net. No row reaches the
  // lanes before S + AT_DIRECT.
  assign o_begin = (phase_r == PH_CHECK) && (cyc_r == ((iter_r == '0) ? CYC_W'(1) : '0));
  assign o_first = (iter_r == '0);
  assign o_finish = (phase_r == PH_CHECK) && (cyc_r == cp_decide);
  assign o_flip_load = (phase_r == PH_CHECK) && (cyc_r == cp_last);
  assign o_load = i_start || ((phase_r == PH_VAR) && (cyc_r == '0));
  assign o_alpha = alpha_r;
  assign o_round = round_r;
  assign o_check_lo = check_lo_r;
  assign o_check_hi = check_hi_r;
  assign o_n = n_r;

  assign o_busy = (phase_r != PH_IDLE);
  assign o_tag = tag_r;
  assign o_hd_wr = hd_wr_r;
  assign o_iters = iter_r;
  assign o_conv = conv_r;
  assign o_done = done_r;
  assign o_mem_ev = mem_ev_r;
  assign o_mem_flag = mem_flag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (AT_UPDATE + 1 > CP_FILL || AT_DIRECT + 2 > CP_FILL || AT_ADD + 1 > VP_FILL ||
      AT_DIRECT < 2 || AT_CAPTURE < 2 || VP_FILL != CP_FILL ||
      READ_LAT + 2 > CP_FILL || READ_LAT < 2) begin : g_bad_fill
    $error("lbo_bp_router: the pass pipeline does not fit the pass length");
  end
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (phase_r == PH_IDLE))
  else $error("BP start while busy");
  a_start_param :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start |-> (int'(i_param.sched_len) inside {[1 : SCHED_SLOTS]}) &&
        (int'(i_param.iters) inside {[1 : ITER_MAX]}))
  else $error("BP start with parameters out of range");
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({conv_r, done_r, hd_wr_r}))
  else $error("BP events overlap");
  a_events_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (conv_r || done_r || hd_wr_r) |-> o_busy)
  else $error("BP event while idle");
  a_read_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_sched_rd_en && !i_start) |-> (o_sched_rd_addr < len_r))
  else $error("schedule read past the schedule length");
  a_hold_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (phase_r == PH_HOLD) |-> !(issue || o_add || o_load))
  else $error("posteriors change while held");
  a_read_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(issue_direct && issue_ahead))
  else $error("schedule read both in its slot cycle and ahead of it");
  a_read_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sched_rd_en |-> (o_sched_rd_addr < (i_start ? i_param.sched_len : len_r)))
  else $error("schedule read past the schedule length");
  a_read_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_start |-> (issue_ahead == (((phase_nxt == PH_VAR) || ((phase_nxt == PH_CHECK) &&
        (iter_nxt != '0))) && (cyc_nxt < CYC_W'(len_r)))))
  else $error("schedule read ahead does not match the next cycle");
  a_idle_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (phase_r == PH_IDLE) |-> (cyc_r == '0))
  else $error("cycle count not zero while idle");
  a_direct_first_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_direct |-> (phase_r == PH_CHECK) && (iter_r == '0))
  else $error("direct update outside the first check pass");
  a_update_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_direct && issue_r[AT_UPDATE] && !issue_direct_r[AT_UPDATE]))
  else $error("two rows update the lanes in one cycle");
  a_flag_in_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flag_take |-> !pass_decide)
  else $error("schedule flag in a pass decision cycle");
  a_mem_ev_pass_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mem_ev_r |-> ((phase_r == PH_CHECK) && (cyc_r == cp_last)) ||
        ((phase_r == PH_VAR) && (cyc_r == vp_last)))
  else $error("memory event outside a pass end");
  a_ue_no_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |-> !(conv_r || done_r || hd_wr_r))
  else $error("BP result with a UE act");
  a_ue_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |=> !o_busy && !issue_r[1])
  else $error("BP engine runs on after a UE act");
  a_alpha_in_check_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (phase_r == PH_CHECK) |=> !o_busy || $stable(
      alpha_r
  ))
  else $error("scaling changed inside a check pass");
  a_alpha_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy && !asched_r |=> !o_busy || $stable(
      alpha_r
  ))
  else $error("scaling changed in a job without a schedule");
  a_alpha_of_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_finish && asched_r && (iter_r < iters_r) |-> (alpha_r == i_alpha_sched[iter_r[ITER_W-2:0]]))
  else $error("check pass k does not scale with alpha_k");
  a_round_of_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy |-> (round_r == (n_r > NCNT_W'(N_OSD))))
  else $error("scaling rounds on a bank of N <= N_OSD, or floors on a wider one");
  a_layer_of_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_begin |-> (int'(layer_r) == int'(iter_r) % (int'(layers_r) + 1)))
  else $error("check pass k does not process layer k mod G");
  a_range_of_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_begin |-> (check_lo_r == layer_lo(
      layer_r, i_bounds
  )) && (check_hi_r == layer_hi(
      layer_r, layers_r, i_bounds
  )))
  else $error("check range differs from the boundaries of the layer");
  // The antecedent repeats the reset, because a one-cycle reset is over
  // before the consequent is checked.
  a_range_in_check_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && (phase_r == PH_CHECK) |=> $stable(
      {check_lo_r, check_hi_r}
  ))
  else $error("check range changed inside a check pass");
  a_flooding_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy && (layers_r == '0) |-> (check_lo_r == '0) && (check_hi_r == CHECK_END))
  else $error("flooding job with a check range short of every lane");
  a_flip_after_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_flip_load |-> $past(o_finish))
  else $error("lane flips taken other than the cycle after finish");
  a_tag_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_busy && !i_start) |=> (!o_busy || $stable(
      tag_r
  )))
  else $error("tag changed during a job");
`endif

endmodule
