// One-port RAM: flops up to 4,096 bits, ASAP7 fakeram macros above.
module lbo_ram_1p #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 256,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wdata,
  output logic [WIDTH-1:0]  o_rdata
);
endmodule
