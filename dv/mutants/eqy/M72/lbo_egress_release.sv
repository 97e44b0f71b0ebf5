// Correction egress with the released slot seen only while its valid is high.
module lbo_egress_release
  import lbo_pkg::*;
(
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_port_rst_n,
    input  logic        [    TIME_W-1:0]                  i_time_base,
    input  logic                                          i_step_now,
    input  logic                                          i_cut_valid,
    input  logic        [SLOT_IDX_W-1:0]                  i_cut_slot,
    input  slot_rec_t   [     SLOTS-1:0]                  i_rec,
    input  pivot_col_t  [     SLOTS-1:0][      M_MAX-1:0] i_rec_pivots,
    input  bank_param_t [           1:0]                  i_bank_param,
    input  bank_param5_t[           1:0]                  i_bank_param5,
    input  logic                                          i_flush,
    output logic        [COLL_REF_W-1:0]                  o_sent_ref,
    output logic                                          o_released_valid,
    output logic        [SLOT_IDX_W-1:0]                  o_released_slot,
    output logic                                          o_free_valid,
    output logic        [SLOT_IDX_W-1:0]                  o_free_slot,
    output logic                                          o_adj_rd_en,
    output logic                                          o_adj_rd_bank,
    output logic        [     COL_W-4:0]                  o_adj_rd_addr,
    output logic        [           7:0]                  o_adj_rd_use,
    input  logic        [           7:0][ADJ_ENTRY_W-1:0] i_adj_rd_data,
    input  mem_flag_t                                     i_adj_rd_flag,
    output logic                                          o_cor_tvalid,
    input  logic                                          i_cor_tready,
    output logic        [    AXIS_W-1:0]                  o_cor_tdata,
    output logic        [BEAT_IDX_W-1:0]                  o_cor_tuser,
    output logic                                          o_cor_tlast,
    output logic                                          o_ev_released,
    output status_e                                       o_ev_status,
    output logic                                          o_ev_overflow,
    output logic                                          o_ev_he_error,
    output logic                                          o_ev_he_fallback,
    output logic                                          o_mem_ev,
    output logic        [SLOT_IDX_W-1:0]                  o_mem_slot,
    output mem_flag_t                                     o_mem_flag,
    output logic                                          o_carry_valid,
    output logic                                          o_carry_void,
    output logic        [SLOT_IDX_W-1:0]                  o_carry_slot,
    output logic        [     M_MAX-1:0]                  o_carry_he
);

  logic [SLOT_IDX_W-1:0] released_slot;

  lbo_egress u_egress (
      .*,
      .o_released_slot(released_slot)
  );

  assign o_released_slot = o_released_valid ? released_slot : '0;

endmodule
