// Order-2 candidate sweep with eight masked-sum evaluators.
module lbo_osd_cs
  import lbo_pkg::*;
(
  input  logic                                       i_clk,
  input  logic                                       i_rst_n,
  input  logic                                       i_start,
  input  logic                                       i_abort,
  input  logic [NCNT_W-1:0]                          i_nonpivots,
  input  logic [LAMBDA_W-1:0]                        i_lambda,
  input  logic signed [COST_W-1:0]                   i_cost0,
  input  logic [M_MAX-1:0][DELTA_W-1:0]              i_delta,
  input  logic [M_MAX-1:0]                           i_sol0,
  output logic                                       o_cstore_rd_en,
  output logic [COL_W-4:0]                           o_cstore_rd_addr,
  input  cstore_entry_t [EVALUATORS-1:0]             i_cstore_rd_data,
  input  cstore_entry_t [LAMBDA_MAX-1:0]             i_lbuf,
  output logic                                       o_busy,
  output logic                                       o_best_wr,
  output logic [M_MAX-1:0]                           o_best_sol,
  output logic [1:0]                                 o_best_flip_valid,
  output logic [1:0][COL_W-1:0]                      o_best_flip_col,
  output logic [SCORED_W-1:0]                        o_best_scored,
  output logic                                       o_best_complete
);
endmodule
