// One-port RAM seen only at the pins it samples, for equivalence proofs.
module lbo_ram_1p #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 256,
    parameter  bit HOLD   = 1'b1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_ce,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [ WIDTH-1:0] i_wdata,
  output logic [ WIDTH-1:0] o_rdata
);

  // SAMPLED PINS
  // The address is taken only with i_ce and the data only with a write, as in
  // the flop array and the macros, so the proof compares them only then.
  logic              we_seen;
  logic [ADDR_W-1:0] addr_seen;
  logic [ WIDTH-1:0] wdata_seen;

  assign we_seen    = i_ce && i_we;
  assign addr_seen  = i_ce ? i_addr : '0;
  assign wdata_seen = we_seen ? i_wdata : '0;

  // o_rdata is left undriven here and made an input of the top by the proof
  // script, so that both designs read the same data.

endmodule
