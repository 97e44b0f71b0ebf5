// Simulation model of the ASAP7 fakeram7_64x256 one-port macro.
module fakeram7_64x256 (
  output logic [255:0] rd_out,
  input  logic [  5:0] addr_in,
  input  logic         we_in,
  input  logic [255:0] wd_in,
  input  logic         clk,
  input  logic         ce_in
);

  logic [255:0] mem[64];

  // The output is only defined in the cycle after a read. It goes unknown
  // after a write or an idle cycle, so a user that relies on held data fails.
  // A plain always block, because the backdoor below writes the array too.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  // BACKDOOR
  // A testbench flips a stored bit as an upset would. The flip lands with the
  // nonblocking updates of the current time step, so a read at this clock
  // edge still returns the old bit.
  task automatic flip(input logic [5:0] address, input logic [7:0] index);
    mem[address][index] <= ~mem[address][index];
  endtask
`endif

endmodule
