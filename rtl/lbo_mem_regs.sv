// Memory-error captures and the error injection register.
module lbo_mem_regs
  import lbo_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  mem_report_t [     SLOTS-1:0] i_mem_report,
    input  logic                         i_ce_clear,
    input  logic                         i_ue_clear,
    input  logic                         i_inject_wr,
    input  logic        [CTL_DATA_W-1:0] i_wr_data,
    input  logic                         i_inject_used,
    output logic        [     SLOTS-1:0] o_ce_valid,      // registered report, per slot
    output logic        [     SLOTS-1:0] o_ue_valid,
    output logic        [CTL_DATA_W-1:0] o_read_ce_info,
    output logic        [CTL_DATA_W-1:0] o_read_ce_addr,
    output logic        [CTL_DATA_W-1:0] o_read_ue_info,
    output logic        [CTL_DATA_W-1:0] o_read_ue_addr,
    output logic        [CTL_DATA_W-1:0] o_read_inject,
    output mem_inject_t                  o_inject
);

  // MEM_INJECT FIELDS
  localparam int INJ_ARM = 0;
  localparam int INJ_RAM_LSB = 2;
  localparam int INJ_BANK = 4;
  localparam int INJ_CHUNK_LSB = 5;
  localparam int INJ_BIT0_LSB = 11;
  localparam int INJ_BIT1_LSB = 18;
  localparam int INJ_TWO = 25;

  // REPORT REGISTER
  mem_report_t [SLOTS-1:0] mem_report_r;
  logic        [SLOTS-1:0] mem_ce_valid;
  logic        [SLOTS-1:0] mem_ue_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_report_r <= '0;
    end else begin
      mem_report_r <= i_mem_report;
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      mem_ce_valid[s] = mem_report_r[s].ce;
      mem_ue_valid[s] = mem_report_r[s].ue;
    end
  end

  assign o_ce_valid = mem_ce_valid;
  assign o_ue_valid = mem_ue_valid;

  // MEMORY ERROR CAPTURES
  // A capture loads while VALID is clear, and also in the cycle software
  // clears it, so an event that meets the clear is kept. A clear alone
  // empties the whole capture. Slot 0 goes first.
  ram_e                       ce_ram;
  ram_e                       ue_ram;
  logic                       ce_bank;
  logic                       ue_bank;
  mem_err_t                   ce_err;
  logic                       ue_known;
  logic     [ MEM_ADDR_W-1:0] ue_addr;
  logic     [MEM_CHUNK_W-1:0] ue_chunk;
  logic                       ce_valid_r;
  logic                       ue_valid_r;
  ram_e                       ce_ram_r;
  ram_e                       ue_ram_r;
  logic                       ce_bank_r;
  logic                       ue_bank_r;
  logic     [ MEM_ADDR_W-1:0] ce_addr_r;
  logic     [ MEM_ADDR_W-1:0] ue_addr_r;
  logic     [MEM_CHUNK_W-1:0] ce_chunk_r;
  logic     [MEM_CHUNK_W-1:0] ue_chunk_r;
  logic     [  ECC_BIT_W-1:0] ce_bit_r;
  logic                       ce_load;
  logic                       ue_load;

  always_comb begin
    ce_ram   = RAM_SCHED;
    ue_ram   = RAM_SCHED;
    ce_bank  = 1'b0;
    ue_bank  = 1'b0;
    ce_err   = '0;
    ue_known = 1'b0;
    ue_addr  = '0;
    ue_chunk = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (mem_ce_valid[s]) begin
        ce_ram  = mem_report_r[s].ram;
        ce_bank = mem_report_r[s].bank;
        ce_err  = mem_report_r[s].flag.ce;
      end
      if (mem_ue_valid[s]) begin
        ue_ram   = mem_report_r[s].ram;
        ue_bank  = mem_report_r[s].bank;
        ue_known = mem_report_r[s].flag.ue.valid;
        ue_addr  = mem_report_r[s].flag.ue.addr;
        ue_chunk = mem_report_r[s].flag.ue.chunk;
      end
    end
    ce_load = (|mem_ce_valid) && (!ce_valid_r || i_ce_clear);
    ue_load = (|mem_ue_valid) && (!ue_valid_r || i_ue_clear);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ce_valid_r <= 1'b0;
      ue_valid_r <= 1'b0;
      ce_ram_r   <= RAM_SCHED;
      ue_ram_r   <= RAM_SCHED;
      ce_bank_r  <= 1'b0;
      ue_bank_r  <= 1'b0;
      ce_addr_r  <= '0;
      ue_addr_r  <= '0;
      ce_chunk_r <= '0;
      ue_chunk_r <= '0;
      ce_bit_r   <= '0;
    end else begin
      if (ce_load) begin
        ce_valid_r <= 1'b1;
        ce_ram_r   <= ce_ram;
        ce_bank_r  <= ce_bank;
        ce_addr_r  <= ce_err.addr;
        ce_chunk_r <= ce_err.chunk;
        ce_bit_r   <= ce_err.bit_pos;
      end else if (i_ce_clear) begin
        ce_valid_r <= 1'b0;
        ce_ram_r   <= RAM_SCHED;
        ce_bank_r  <= 1'b0;
        ce_addr_r  <= '0;
        ce_chunk_r <= '0;
        ce_bit_r   <= '0;
      end
      if (ue_load) begin
        ue_valid_r <= 1'b1;
        ue_ram_r   <= ue_ram;
        ue_bank_r  <= ue_bank;
        ue_addr_r  <= ue_addr;
        ue_chunk_r <= ue_chunk;
      end else if (i_ue_clear) begin
        ue_valid_r <= 1'b0;
        ue_ram_r   <= RAM_SCHED;
        ue_bank_r  <= 1'b0;
        ue_addr_r  <= '0;
        ue_chunk_r <= '0;
      end
    end
  end

  // ERROR INJECTION
  // A new arm wins over the disarm of an injection applied in the same cycle.
  // The armed bit reaches the writers a cycle after the write, so a RAM write
  // in the cycle the arm takes effect is never injected.
  // i_inject_used arrives a cycle after the injected write. The armed bit is
  // masked in that cycle, at the port and in the readback, so the writers and
  // software see the injection disarmed from the cycle after the write. A
  // pulse that follows a new arm belongs to the old one and is ignored.
  mem_inject_t inject_r;
  mem_inject_t inject_out;
  logic        inject_done_r;
  logic        inject_arm;
  logic        inject_arm_r;
  logic        inject_spent;

  assign inject_arm   = i_inject_wr && i_wr_data[INJ_ARM];
  assign inject_spent = i_inject_used && !inject_arm_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_r      <= '0;
      inject_done_r <= 1'b0;
      inject_arm_r  <= 1'b0;
    end else begin
      inject_arm_r <= inject_arm;
      if (i_inject_wr) begin
        inject_r.armed <= i_wr_data[INJ_ARM];
        inject_r.ram   <= ram_e'(i_wr_data[INJ_RAM_LSB+:2]);
        inject_r.bank  <= i_wr_data[INJ_BANK];
        inject_r.chunk <= i_wr_data[INJ_CHUNK_LSB+:MEM_CHUNK_W];
        inject_r.bit0  <= i_wr_data[INJ_BIT0_LSB+:ECC_BIT_W];
        inject_r.bit1  <= i_wr_data[INJ_BIT1_LSB+:ECC_BIT_W];
        inject_r.two   <= i_wr_data[INJ_TWO];
      end else if (inject_spent) begin
        inject_r.armed <= 1'b0;
      end
      if (inject_arm) begin
        inject_done_r <= 1'b0;
      end else if (inject_spent) begin
        inject_done_r <= 1'b1;
      end
    end
  end

  always_comb begin
    inject_out       = inject_r;
    inject_out.armed = inject_r.armed && !inject_spent;
  end

  assign o_inject = inject_out;

  // READ WORDS
  assign o_read_ce_info = CTL_DATA_W'({ce_bit_r, ce_chunk_r, ce_bank_r, ce_ram_r, ce_valid_r});
  assign o_read_ce_addr = CTL_DATA_W'(ce_addr_r);
  assign o_read_ue_info = CTL_DATA_W'({ue_chunk_r, ue_bank_r, ue_ram_r, ue_valid_r});
  assign o_read_ue_addr = CTL_DATA_W'(ue_addr_r);
  assign o_read_inject = CTL_DATA_W'({
    inject_r.two,
    inject_r.bit1,
    inject_r.bit0,
    inject_r.chunk,
    inject_r.bank,
    inject_r.ram,
    inject_done_r || inject_spent,
    inject_out.armed
  });

  // ASSERTIONS
`ifndef SYNTHESIS
  a_inject_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_inject_used |-> $past(o_inject.armed))
  else $error("injection applied while disarmed");
  a_mem_report_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((mem_ce_valid != '0) |-> ce_err.valid) and ((mem_ue_valid != '0) |-> ue_known))
  else $error("memory report without its error");
  a_ce_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && ce_valid_r && !i_ce_clear |=> ce_valid_r && $stable(
      {ce_ram_r, ce_bank_r, ce_addr_r, ce_chunk_r, ce_bit_r}
  ))
  else $error("CE capture changed before its clear");
  a_ue_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && ue_valid_r && !i_ue_clear |=> ue_valid_r && $stable(
      {ue_ram_r, ue_bank_r, ue_addr_r, ue_chunk_r}
  ))
  else $error("UE capture changed before its clear");
`endif

endmodule
