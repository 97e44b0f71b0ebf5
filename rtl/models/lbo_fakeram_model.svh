// Simulation model of an ASAP7 fakeram one-port macro, one module per size.
`ifndef LBO_FAKERAM_MODEL_SVH
`define LBO_FAKERAM_MODEL_SVH

// The output is only defined in the cycle after a read. It goes unknown after
// a write or an idle cycle, so a user that relies on held data fails.
// A testbench calls flip to upset a stored bit. The upsets are kept in an array
// of their own that only the task writes, and the stored words only the clock
// process, so that neither array has two drivers. A read returns the word xor
// its upsets, and a write stores the data xor the upsets of its address, so a
// written word reads back as written. The flip lands with the nonblocking
// updates of the current time step, so a read at this clock edge still returns
// the old bit.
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
  logic [WIDTH-1:0] upset[DEPTH]; \
 \
  initial begin \
    for (int a = 0; a < DEPTH; a++) begin \
      upset[a] = '0; \
    end \
  end \
 \
  always_ff @(posedge clk) begin \
    if (ce_in && we_in) begin \
      mem[addr_in] <= wd_in ^ upset[addr_in]; \
    end \
    if (ce_in && !we_in) begin \
      rd_out <= mem[addr_in] ^ upset[addr_in]; \
    end else begin \
      rd_out <= 'x; \
    end \
  end \
 \
  task automatic flip(input logic [$clog2(DEPTH)-1:0] address, \
                      input logic [$clog2(WIDTH)-1:0] index); \
    upset[address][index] <= ~upset[address][index]; \
  endtask \
 \
endmodule

`endif
