// Correction gather, timed release, overflow and H.e check.
module lbo_egress
  import lbo_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic [TIME_W-1:0]                 i_time_base,
  input  logic                              i_cut_valid,
  input  logic [SLOT_IDX_W-1:0]             i_cut_slot,
  input  slot_rec_t [SLOTS-1:0]             i_rec,
  input  map_entry_t [SLOTS-1:0][N_MAX-1:0] i_rec_map,
  input  bank_param_t [1:0]                 i_bank_param,
  input  logic                              i_flush,
  output logic                              o_released_valid,
  output logic [SLOT_IDX_W-1:0]             o_released_slot,
  output logic                              o_free_valid,
  output logic [SLOT_IDX_W-1:0]             o_free_slot,
  output logic                              o_adj_rd_en,
  output logic                              o_adj_rd_bank,
  output logic [COL_W-4:0]                  o_adj_rd_addr,
  input  logic [7:0][ADJ_ENTRY_W-1:0]       i_adj_rd_data,
  output logic                              o_cor_tvalid,
  input  logic                              i_cor_tready,
  output logic [AXIS_W-1:0]                 o_cor_tdata,
  output logic [BEAT_IDX_W-1:0]             o_cor_tuser,
  output logic                              o_cor_tlast,
  output logic                              o_ev_released,
  output status_e                           o_ev_status,
  output logic                              o_ev_overflow,
  output logic                              o_ev_he_error,
  output logic                              o_ev_he_fallback
);
endmodule
