// Every port of the block in one clocking block, for the scoreboard.
interface lbo_tb_mon_if (
    input logic clk
);

  logic        rst_n;
  logic [63:0] time_base;
  logic        irq;

  // SYNDROME STREAM
  logic        syn_tvalid;
  logic        syn_tready;
  logic [63:0] syn_tdata;
  logic [lbo_pkg::SYN_USER_W-1:0] syn_tuser;
  logic        syn_tlast;

  // CORRECTION STREAM
  logic        cor_tvalid;
  logic        cor_tready;
  logic [63:0] cor_tdata;
  logic [lbo_pkg::BEAT_IDX_W-1:0] cor_tuser;
  logic        cor_tlast;

  // CONTROL
  logic        ctl_awvalid;
  logic        ctl_awready;
  logic [11:0] ctl_awaddr;
  logic        ctl_wvalid;
  logic        ctl_wready;
  logic [31:0] ctl_wdata;
  logic        ctl_bvalid;
  logic        ctl_bready;
  logic [ 1:0] ctl_bresp;
  logic        ctl_arvalid;
  logic        ctl_arready;
  logic        ctl_rvalid;
  logic        ctl_rready;

  // TABLES
  logic        tbl_awvalid;
  logic        tbl_awready;
  logic        tbl_wvalid;
  logic        tbl_wready;
  logic        tbl_bvalid;
  logic        tbl_bready;
  logic [19:0] tbl_awaddr;
  logic [ 7:0] tbl_awlen;
  logic [ 2:0] tbl_awsize;
  logic [ 1:0] tbl_awburst;
  logic [ 7:0] tbl_wstrb;
  logic [63:0] tbl_wdata;
  logic [ 1:0] tbl_bresp;

  clocking cb @(posedge clk);
    default input #1step;
    input rst_n;
    input time_base;
    input irq;
    input syn_tvalid;
    input syn_tready;
    input syn_tdata;
    input syn_tuser;
    input syn_tlast;
    input cor_tvalid;
    input cor_tready;
    input cor_tdata;
    input cor_tuser;
    input cor_tlast;
    input ctl_awvalid;
    input ctl_awready;
    input ctl_awaddr;
    input ctl_wvalid;
    input ctl_wready;
    input ctl_wdata;
    input ctl_bvalid;
    input ctl_bready;
    input ctl_bresp;
    input ctl_arvalid;
    input ctl_arready;
    input ctl_rvalid;
    input ctl_rready;
    input tbl_awvalid;
    input tbl_awready;
    input tbl_wvalid;
    input tbl_wready;
    input tbl_bvalid;
    input tbl_bready;
    input tbl_awaddr;
    input tbl_awlen;
    input tbl_awsize;
    input tbl_awburst;
    input tbl_wstrb;
    input tbl_wdata;
    input tbl_bresp;
  endclocking

endinterface
