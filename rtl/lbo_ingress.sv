// Syndrome stream framing, bank binding and admission.
module lbo_ingress
  import lbo_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic [TIME_W-1:0]    i_time_base,
  input  logic                 i_syn_tvalid,
  output logic                 o_syn_tready,
  input  logic [AXIS_W-1:0]    i_syn_tdata,
  input  logic [JOB_ID_W-1:0]  i_syn_tuser,
  input  logic                 i_syn_tlast,
  input  logic                 i_enable,
  input  logic [DELAY_W-1:0]   i_delay,
  input  logic [1:0]           i_bank_valid,
  input  bank_param_t [1:0]    i_bank_param,
  input  logic                 i_bind_split,
  input  logic                 i_bind_old,
  input  logic                 i_bind_new,
  input  logic [TIME_W-1:0]    i_bind_boundary,
  input  logic                 i_floor_valid,
  input  logic [TIME_W-1:0]    i_floor_boundary,
  input  logic [SLOTS-1:0]     i_slot_busy,
  input  logic                 i_flush,
  output logic                 o_adm_valid,
  output logic [JOB_ID_W-1:0]  o_adm_job_id,
  output logic                 o_adm_bank,
  output logic [TIME_W-1:0]    o_adm_capture,
  output logic [TIME_W-1:0]    o_adm_release,
  output logic [M_MAX-1:0]     o_adm_syndrome,
  output logic                 o_rej_valid,
  output err_rec_t             o_rej_rec
);
endmodule
