// Table port with BRESP seen only while BVALID is high.
module lbo_tbl_axi_resp
  import lbo_pkg::*;
#(
    localparam int SCHED_CHUNKS = SCHED_SLOT_WORDS / SCHED_UNIT,
    localparam int CHUNK_W = (SCHED_CHUNKS > 1) ? $clog2(SCHED_CHUNKS) : 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_port_rst_n,
    input  logic                                   i_tbl_awvalid,
    output logic                                   o_tbl_awready,
    input  logic [  TBL_ID_W-1:0]                  i_tbl_awid,
    input  logic [TBL_ADDR_W-1:0]                  i_tbl_awaddr,
    input  logic [           7:0]                  i_tbl_awlen,
    input  logic [           2:0]                  i_tbl_awsize,
    input  logic [           1:0]                  i_tbl_awburst,
    input  logic                                   i_tbl_wvalid,
    output logic                                   o_tbl_wready,
    input  logic [TBL_DATA_W-1:0]                  i_tbl_wdata,
    input  logic [           7:0]                  i_tbl_wstrb,
    input  logic                                   i_tbl_wlast,
    output logic                                   o_tbl_bvalid,
    input  logic                                   i_tbl_bready,
    output logic [  TBL_ID_W-1:0]                  o_tbl_bid,
    output logic [           1:0]                  o_tbl_bresp,
    input  logic [           1:0]                  i_bank_lock,
    output logic                                   o_wr_param,
    output logic                                   o_wr_prior,
    output logic                                   o_wr_adj,
    output logic                                   o_wr_sched,
    output logic                                   o_wr_dense,
    output logic                                   o_wr_alpha,
    output logic                                   o_wr_bank,
    output logic [     COL_W-1:0]                  o_wr_addr,
    output logic [   CHUNK_W-1:0]                  o_wr_chunk,
    output logic [  ADJ_UNIT-1:0][ TBL_DATA_W-1:0] o_wr_data,
    output logic [  ADJ_UNIT-1:0][ECC_CHECK_W-1:0] o_wr_check,
    input  logic                                   i_wr_drop
);

  logic [1:0] bresp;

  lbo_tbl_axi u_axi (
      .*,
      .o_tbl_bresp(bresp)
  );

  assign o_tbl_bresp = bresp & {2{o_tbl_bvalid}};

endmodule
