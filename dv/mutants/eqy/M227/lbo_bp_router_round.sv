// BP router with the rounding flag seen only in its finish cycles.
module lbo_bp_router_round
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

  logic round;

  lbo_bp_router #(
      .NET_LATENCY(NET_LATENCY)
  ) u_router (
      .*,
      .o_round(round)
  );

  assign o_round = round & o_finish;

endmodule
