// Clock, reset, time base and interrupt of the testbench.
interface lbo_tb_sys_if (
    input logic clk
);

  logic                   rst_n;
  logic            [63:0] time_base;
  logic                   irq;
  logic            [ 5:0] reset_take;  // handshakes in the first cycle of reset
  int                     first_take[6];  // cycle after reset of each port's first handshake

  // TIME BASE STEP
  bit                     step_armed;
  longint unsigned        step_after;  // last time base before the step
  longint unsigned        step_to;

  // SCHEDULE BACKDOOR
  // A request is served by lbo_tb_sched_backdoor in the same time step.
  event                   flip;
  int                     flip_bank;
  int                     flip_slot;
  int                     flip_chunk;  // table word of the slot
  int                     flip_bits[2];  // codeword bits, 0 to 71, -1 for none

  task automatic flip_sched(int bank, int slot, int chunk, int bit0, int bit1);
    flip_bank  = bank;
    flip_slot  = slot;
    flip_chunk = chunk;
    flip_bits  = '{bit0, bit1};
    ->flip;
  endtask

  // DENSE BACKDOOR
  // Served by lbo_tb_dense_backdoor in the same time step.
  event                   dense_flip;
  int                     dense_bank;
  int                     dense_column;
  int                     dense_chunk;  // table word of the column
  int                     dense_bits[2];  // codeword bits, 0 to 71, -1 for none

  task automatic flip_dense(int bank, int column, int chunk, int bit0, int bit1);
    dense_bank   = bank;
    dense_column = column;
    dense_chunk  = chunk;
    dense_bits   = '{bit0, (bit1 == bit0) ? -1 : bit1};
    ->dense_flip;
  endtask

  clocking cb @(posedge clk);
    default input #1step output #0;
    input time_base;
    input irq;
  endclocking

  // The step is keyed on the time base so that a test never races the clock edge.
  always @(posedge clk) begin
    if (step_armed && time_base == step_after) begin
      time_base  <= step_to;
      step_armed <= 1'b0;
    end else begin
      time_base <= time_base + 64'd1;
    end
  end

endinterface
