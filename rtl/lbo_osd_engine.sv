// OSD engine: sort, load, elimination, OSD-0 and the candidate sweep.
module lbo_osd_engine
  import lbo_pkg::*;
(
  input  logic                            i_clk,
  input  logic                            i_rst_n,
  input  logic                            i_start,
  input  job_tag_t                        i_tag,
  input  logic [M_MAX-1:0]                i_syndrome,
  input  logic [N_MAX-1:0][POST_W-1:0]    i_post,
  input  logic                            i_abort,
  input  bank_param_t                     i_param,
  input  logic [N_MAX-1:0][PRIOR_W-1:0]   i_prior,
  output logic                            o_dense_rd_en,
  output logic [COL_W-1:0]                o_dense_rd_addr,
  input  logic [M_MAX-1:0]                i_dense_rd_data,
  output logic                            o_busy,
  output job_tag_t                        o_tag,
  output logic                            o_map_wr,
  output logic [COL_W-1:0]                o_map_col,
  output map_entry_t                      o_map_entry,
  output logic                            o_osd0_wr,
  output logic [MCNT_W-1:0]               o_rank,
  output logic                            o_inconsistent,
  output logic [M_MAX-1:0]                o_sol0,
  output logic                            o_best_wr,
  output logic [M_MAX-1:0]                o_best_sol,
  output logic [1:0]                      o_best_flip_valid,
  output logic [1:0][COL_W-1:0]           o_best_flip_col,
  output logic [SCORED_W-1:0]             o_best_scored,
  output logic                            o_best_complete,
  output logic                            o_done
);
endmodule
