// Register block with read data seen only while RVALID is high.
module lbo_regs_read
  import lbo_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_port_rst_n,
    input  logic                         i_ctl_awvalid,
    output logic                         o_ctl_awready,
    input  logic        [CTL_ADDR_W-1:0] i_ctl_awaddr,
    input  logic                         i_ctl_wvalid,
    output logic                         o_ctl_wready,
    input  logic        [CTL_DATA_W-1:0] i_ctl_wdata,
    input  logic        [           3:0] i_ctl_wstrb,
    output logic                         o_ctl_bvalid,
    input  logic                         i_ctl_bready,
    output logic        [           1:0] o_ctl_bresp,
    input  logic                         i_ctl_arvalid,
    output logic                         o_ctl_arready,
    input  logic        [CTL_ADDR_W-1:0] i_ctl_araddr,
    output logic                         o_ctl_rvalid,
    input  logic                         i_ctl_rready,
    output logic        [CTL_DATA_W-1:0] o_ctl_rdata,
    output logic        [           1:0] o_ctl_rresp,
    output logic                         o_enable,
    output logic        [   DELAY_W-1:0] o_delay,
    output logic                         o_sw_flush,
    output logic        [           1:0] o_bank_valid_set,
    output logic        [           1:0] o_bank_valid_clr,
    output logic                         o_select_wr,
    output logic                         o_select_bank,
    output logic                         o_arm_req,
    output logic        [    TIME_W-1:0] o_arm_boundary,
    input  logic                         i_arm_ack,
    input  logic                         i_arm_ok,
    input  logic                         i_active_bank,
    input  logic        [           1:0] i_bank_valid,
    input  logic        [           1:0] i_bank_lock,
    input  logic                         i_switch_pending,
    input  logic                         i_floor_valid,
    input  logic        [    TIME_W-1:0] i_floor_boundary,
    input  logic        [     SLOTS-1:0] i_slot_busy,
    input  logic        [       SLOTS:0] i_rec_valid,
    input  err_rec_t    [       SLOTS:0] i_rec,
    input  logic                         i_ev_accepted,
    input  logic                         i_ev_released,
    input  status_e                      i_ev_status,
    input  logic                         i_ev_overflow,
    input  logic                         i_ev_he_error,
    input  logic                         i_ev_he_fallback,
    input  logic                         i_ev_time_step,
    input  logic                         i_ev_switch_done,
    input  logic                         i_ev_switch_cancel,
    input  mem_report_t [     SLOTS-1:0] i_mem_report,
    input  logic                         i_inject_used,
    output mem_inject_t                  o_inject,
    output logic                         o_irq
);

  logic [CTL_DATA_W-1:0] rdata;

  lbo_regs u_regs (
      .*,
      .o_ctl_rdata(rdata)
  );

  assign o_ctl_rdata = rdata & {CTL_DATA_W{o_ctl_rvalid}};

endmodule
