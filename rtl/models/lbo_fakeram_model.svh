// Simulation model of an ASAP7 fakeram one-port macro, one module per size.
`ifndef LBO_FAKERAM_MODEL_SVH
`define LBO_FAKERAM_MODEL_SVH

// The output is only defined in the cycle after a read. It goes unknown after
// a write or an idle cycle, so a user that relies on held data fails. The array
// is written from a plain always block, because the flip task writes it too.
// A testbench calls flip to upset a stored bit. The flip lands with the
// nonblocking updates of the current time step, so a read at this clock edge
// still returns the old bit.
`define LBO_FAKERAM_MODEL(NAME, DEPTH, WIDTH) \
module NAME ( \
    output logic [WIDTH-1:0] rd_out, \
    input  logic [$clog2(DEPTH)-1:0] addr_in, \
    input  logic we_in, \
    input  logic [WIDTH-1:0] wd_in, \
    input  logic clk, \
    input  logic ce_in \
); \
 \
  logic [WIDTH-1:0] mem[DEPTH]; \
 \
  always @(posedge clk) begin \
    if (ce_in && we_in) begin \
      mem[addr_in] <= wd_in; \
    end \
    if (ce_in && !we_in) begin \
      rd_out <= mem[addr_in]; \
    end else begin \
      rd_out <= 'x; \
    end \
  end \
 \
  task automatic flip(input logic [$clog2(DEPTH)-1:0] address, \
                      input logic [$clog2(WIDTH)-1:0] index); \
    mem[address][index] <= ~mem[address][index]; \
  endtask \
 \
endmodule

`endif
