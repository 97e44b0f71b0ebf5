// AXI4 write-only table port seen from the testbench.
interface lbo_tb_tbl_if (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] time_base
);

  logic        awvalid;
  logic        awready;
  logic [ 3:0] awid;
  logic [19:0] awaddr;
  logic [ 7:0] awlen;
  logic [ 2:0] awsize;
  logic [ 1:0] awburst;
  logic        wvalid;
  logic        wready;
  logic [63:0] wdata;
  logic [ 7:0] wstrb;
  logic        wlast;
  logic        bvalid;
  logic        bready;
  logic [ 3:0] bid;
  logic [ 1:0] bresp;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output awvalid;
    output awid;
    output awaddr;
    output awlen;
    output awsize;
    output awburst;
    output wvalid;
    output wdata;
    output wstrb;
    output wlast;
    output bready;
    input awready;
    input wready;
    input bvalid;
    input bid;
    input bresp;
    input rst_n;
    input time_base;
  endclocking

endinterface
