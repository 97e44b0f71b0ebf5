// Syndrome stream driven by the testbench.
interface lbo_tb_syn_if (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] time_base
);

  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [lbo_pkg::SYN_USER_W-1:0] tuser;
  logic        tlast;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output tvalid;
    output tdata;
    output tuser;
    output tlast;
    input tready;
    input rst_n;
    input time_base;
  endclocking

endinterface
