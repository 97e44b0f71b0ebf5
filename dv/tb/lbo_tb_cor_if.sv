// Correction stream received by the testbench.
interface lbo_tb_cor_if (
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] time_base
);

  logic        tvalid;
  logic        tready;
  logic [63:0] tdata;
  logic [lbo_pkg::BEAT_IDX_W-1:0] tuser;
  logic        tlast;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output tready;
    input tvalid;
    input rst_n;
    input time_base;
  endclocking

endinterface
