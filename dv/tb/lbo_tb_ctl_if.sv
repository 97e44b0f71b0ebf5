// AXI4-Lite control port seen from the testbench.
interface lbo_tb_ctl_if (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] time_base
);

  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output awvalid;
    output awaddr;
    output wvalid;
    output wdata;
    output wstrb;
    output bready;
    output arvalid;
    output araddr;
    output rready;
    input awready;
    input wready;
    input bvalid;
    input bresp;
    input arready;
    input rvalid;
    input rdata;
    input rresp;
    input rst_n;
    input time_base;
  endclocking

endinterface
