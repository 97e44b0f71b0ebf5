// Carry vector of window jobs and its void bit.
module lbo_carry
  import lbo_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  bank_param_t  [      1:0]            i_bank_param,
    input  bank_param5_t [      1:0]            i_bank_param5,
    input  logic                                i_update,
    input  logic                                i_update_bank,
    input  logic         [M_MAX-1:0]            i_he,
    input  logic                                i_void,
    input  logic                                i_clear,
    output logic         [      1:0][M_MAX-1:0] o_carry,
    output logic                                o_void
);

  // BANK ROWS AND SHIFT
  // Both follow the parameters a cycle late, which keeps the parameter ports
  // off the shifter. A bank is locked while a job is bound to it, so the
  // values are settled wherever a job of the bank reads or updates K.
  logic [1:0][ M_MAX-1:0] bank_rows_r;
  logic [1:0][MCNT_W-1:0] bank_shift_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < M_MAX; i++) begin
        bank_rows_r[b][i] <= (MCNT_W'(i) < i_bank_param[b].m);
      end
      bank_shift_r[b] <= i_bank_param5[b].sh;
    end
  end

  // CARRY UPDATE
  // Masking to the rows below M before the shift clears every row from
  // M - SH' up, so no second mask follows the shifter, and a shift by SH
  // gives the same K as one by SH' = min(SH, M).
  logic [ M_MAX-1:0] carry_r;
  logic [ M_MAX-1:0] carry_held;
  logic [ M_MAX-1:0] carry_nxt;
  logic [ M_MAX-1:0] update_rows;
  logic [ M_MAX-1:0] update_mask;
  logic [MCNT_W-1:0] update_shift;
  logic              void_r;
  logic              void_held;
  logic              void_nxt;
  logic              clear_r;

  // The clear comes late in the cycle, behind the flush, so it is kept in a
  // flop and zeroes K and the void bit at the flop outputs one cycle on. K
  // seen at the outputs and by an update is the same as with a direct clear.
  assign carry_held   = clear_r ? '0 : carry_r;
  assign void_held    = void_r && !clear_r;

  assign update_mask  = bank_rows_r[i_update_bank];
  assign update_shift = bank_shift_r[i_update_bank];
  assign update_rows  = (carry_held ^ i_he) & update_mask;

  always_comb begin
    carry_nxt = carry_held;
    void_nxt  = void_held;
    if (i_void) begin
      carry_nxt = '0;
      void_nxt  = 1'b1;
    end else if (i_update) begin
      carry_nxt = update_rows >> update_shift;
      void_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carry_r <= '0;
      void_r  <= 1'b0;
      clear_r <= 1'b0;
    end else begin
      carry_r <= carry_nxt;
      void_r  <= void_nxt;
      clear_r <= i_clear;
    end
  end

  // CARRY OUT, MASKED TO EACH BANK
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      o_carry[b] = carry_held & bank_rows_r[b];
    end
  end

  assign o_void = void_held;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_update, i_void, i_clear}))
  else $error("two writes of the carry in one cycle");

  a_carry_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({carry_r, void_r}))
  else $error("carry or void bit unknown");

  a_update_in_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_update |=> ((carry_r & ~($past(
      update_mask
  ) >> $past(
      update_shift
  ))) == '0))
  else $error("carry row at or above M - SH' set by an update");
`endif

endmodule
