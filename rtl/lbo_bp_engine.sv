// BP engine: router, Benes networks, check-node lanes, variable-node banks.
module lbo_bp_engine
  import lbo_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_start,
  input  job_tag_t                        i_tag,
  input  logic [M_MAX-1:0]                i_syndrome,
  input  logic                            i_abort,
  input  logic                            i_release,
  input  bank_param_t                     i_param,
  input  logic [N_MAX-1:0][PRIOR_W-1:0]   i_prior,
  output logic                            o_sched_rd_en,
  output logic [SLOT_W-1:0]               o_sched_rd_addr,
  input  logic [SCHED_BITS-1:0]           i_sched_rd_data,
  output logic                            o_busy,
  output job_tag_t                        o_tag,
  output logic                            o_hd_wr,
  output logic [N_MAX-1:0]                o_hd,
  output logic [ITER_W-1:0]               o_iters,
  output logic                            o_conv,
  output logic                            o_done,
  output logic [N_MAX-1:0][POST_W-1:0]    o_post
);
endmodule
