// AXI4-Lite registers, counters, error-record FIFO and interrupt.
module lbo_regs
  import lbo_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_port_rst_n,
    input  logic                         i_ctl_awvalid,
    output logic                         o_ctl_awready,
    input  logic        [CTL_ADDR_W-1:0] i_ctl_awaddr,
    input  logic                         i_ctl_wvalid,
    output logic                         o_ctl_wready,
    input  logic        [CTL_DATA_W-1:0] i_ctl_wdata,
    input  logic        [           3:0] i_ctl_wstrb,
    output logic                         o_ctl_bvalid,
    input  logic                         i_ctl_bready,
    output logic        [           1:0] o_ctl_bresp,
    input  logic                         i_ctl_arvalid,
    output logic                         o_ctl_arready,
    input  logic        [CTL_ADDR_W-1:0] i_ctl_araddr,
    output logic                         o_ctl_rvalid,
    input  logic                         i_ctl_rready,
    output logic        [CTL_DATA_W-1:0] o_ctl_rdata,
    output logic        [           1:0] o_ctl_rresp,
    output logic                         o_enable,
    output logic        [   DELAY_W-1:0] o_delay,
    output logic                         o_sw_flush,
    output logic        [           1:0] o_bank_valid_set,
    output logic        [           1:0] o_bank_valid_clr,
    output logic                         o_select_wr,
    output logic                         o_select_bank,
    output logic                         o_arm_req,
    output logic        [    TIME_W-1:0] o_arm_boundary,
    input  logic                         i_arm_ack,
    input  logic                         i_arm_ok,
    input  logic                         i_active_bank,
    input  logic        [           1:0] i_bank_valid,
    input  logic        [           1:0] i_bank_lock,
    input  logic                         i_switch_pending,
    input  logic                         i_floor_valid,
    input  logic        [    TIME_W-1:0] i_floor_boundary,
    input  logic        [     SLOTS-1:0] i_slot_busy,
    input  logic        [       SLOTS:0] i_rec_valid,
    input  err_rec_t    [       SLOTS:0] i_rec,
    input  logic                         i_ev_accepted,
    input  logic                         i_ev_released,
    input  status_e                      i_ev_status,
    input  logic                         i_ev_overflow,
    input  logic                         i_ev_he_error,
    input  logic                         i_ev_he_fallback,
    input  logic                         i_ev_time_step,
    input  logic                         i_ev_switch_done,
    input  logic                         i_ev_switch_cancel,
    input  mem_report_t [     SLOTS-1:0] i_mem_report,
    input  logic                         i_inject_used,
    output mem_inject_t                  o_inject,
    output logic                         o_irq
);

  // EVENT REGISTERS
  // Records and events are registered on entry, so that the FIFO placement and
  // the counters start from flops and not from the other units' decisions.
  logic     [SLOTS:0] rec_valid_r;
  err_rec_t [SLOTS:0] rec_r;
  logic               ev_accepted_r;
  logic               ev_released_r;
  status_e            ev_status_r;
  logic               ev_overflow_r;
  logic               ev_he_error_r;
  logic               ev_he_fallback_r;
  logic               ev_time_step_r;
  logic               ev_switch_done_r;
  logic               ev_switch_cancel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r        <= '0;
      ev_accepted_r      <= 1'b0;
      ev_released_r      <= 1'b0;
      ev_overflow_r      <= 1'b0;
      ev_he_error_r      <= 1'b0;
      ev_he_fallback_r   <= 1'b0;
      ev_time_step_r     <= 1'b0;
      ev_switch_done_r   <= 1'b0;
      ev_switch_cancel_r <= 1'b0;
    end else begin
      rec_valid_r        <= i_rec_valid;
      ev_accepted_r      <= i_ev_accepted;
      ev_released_r      <= i_ev_released;
      ev_overflow_r      <= i_ev_overflow;
      ev_he_error_r      <= i_ev_he_error;
      ev_he_fallback_r   <= i_ev_he_fallback;
      ev_time_step_r     <= i_ev_time_step;
      ev_switch_done_r   <= i_ev_switch_done;
      ev_switch_cancel_r <= i_ev_switch_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r       <= i_rec;
    ev_status_r <= i_ev_status;
  end

  // REGISTER MAP
  localparam logic [CTL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [CTL_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [CTL_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [CTL_ADDR_W-1:0] REG_DELAY = 12'h00C;
  localparam logic [CTL_ADDR_W-1:0] REG_BANK_STATUS = 12'h010;
  localparam logic [CTL_ADDR_W-1:0] REG_BANK_CTRL = 12'h014;
  localparam logic [CTL_ADDR_W-1:0] REG_SWITCH_LO = 12'h018;
  localparam logic [CTL_ADDR_W-1:0] REG_SWITCH_HI = 12'h01C;
  localparam logic [CTL_ADDR_W-1:0] REG_SWITCH_ARM = 12'h020;
  localparam logic [CTL_ADDR_W-1:0] REG_FLOOR_LO = 12'h024;
  localparam logic [CTL_ADDR_W-1:0] REG_FLOOR_HI = 12'h028;
  localparam logic [CTL_ADDR_W-1:0] REG_BUILD2 = 12'h02C;
  localparam logic [CTL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [CTL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [CTL_ADDR_W-1:0] REG_ERR_STATUS = 12'h040;
  localparam logic [CTL_ADDR_W-1:0] REG_ERR_HEAD = 12'h044;
  localparam logic [CTL_ADDR_W-1:0] REG_ERR_TIME_LO = 12'h048;
  localparam logic [CTL_ADDR_W-1:0] REG_ERR_TIME_HI = 12'h04C;
  localparam logic [CTL_ADDR_W-1:0] REG_ERR_POP = 12'h050;
  localparam logic [CTL_ADDR_W-1:0] REG_COUNTER_BASE = 12'h080;
  localparam logic [CTL_ADDR_W-1:0] REG_MEM_CE_INFO = 12'h0E0;
  localparam logic [CTL_ADDR_W-1:0] REG_MEM_CE_ADDR = 12'h0E4;
  localparam logic [CTL_ADDR_W-1:0] REG_MEM_UE_INFO = 12'h0E8;
  localparam logic [CTL_ADDR_W-1:0] REG_MEM_UE_ADDR = 12'h0EC;
  localparam logic [CTL_ADDR_W-1:0] REG_MEM_INJECT = 12'h0F0;
  localparam logic [CTL_ADDR_W-1:0] REG_VERSION = 12'h0FC;

  localparam logic [CTL_DATA_W-1:0] BLOCK_ID = 32'h4C42_4F44;
  localparam logic [CTL_DATA_W-1:0] BLOCK_VERSION = {16'd2, 16'd0};  // major, minor
  localparam logic [DELAY_W-1:0] DELAY_RESET = DELAY_W'(3072);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // IRQ BITS
  localparam int IRQ_REJECT = 0;
  localparam int IRQ_OVERFLOW = 1;
  localparam int IRQ_HE_ERROR = 2;
  localparam int IRQ_TIME_STEP = 3;
  localparam int IRQ_ERR_OVF = 4;
  localparam int IRQ_SW_DONE = 5;
  localparam int IRQ_SW_CANCEL = 6;
  localparam int IRQ_FLUSH = 7;
  localparam int IRQ_MEM_CE = 8;
  localparam int IRQ_MEM_UE = 9;
  localparam int IRQ_BITS = 10;

  // COUNTER INDEX, ADDRESS = REG_COUNTER_BASE + 4 INDEX
  localparam int CNT_ACCEPTED = 0;
  localparam int CNT_REJECTED = 1;  // reasons 1..7 at 1..7
  localparam int CNT_RELEASED = 8;  // statuses 0..5 at 8..13
  localparam int CNT_OVERFLOW = 16;
  localparam int CNT_HE_ERROR = 17;
  localparam int CNT_HE_FALLBACK = 18;
  localparam int CNT_TIME_STEP = 19;
  localparam int CNT_FLUSHED = 20;
  localparam int CNT_MEM_CE = 21;
  localparam int CNT_MEM_UE = 22;
  localparam int CNT_REJECTED_CHAIN = 23;  // reason 14
  localparam int CNT_SLOTS = 24;
  localparam int CNT_INDEX_W = $clog2(CNT_SLOTS);
  localparam int CNT_TABLE = 2 ** CNT_INDEX_W;  // read table, unused entries read 0
  localparam int CNT_STEP_W = $clog2(SLOTS + 1);

  localparam int ERR_DEPTH = 16;
  localparam int ERR_COUNT_W = $clog2(ERR_DEPTH + 1);

  // BANK_CTRL AND ERR_POP FIELDS
  localparam int BANK_SET_LSB = 0;
  localparam int BANK_CLR_LSB = 2;
  localparam int BANK_SELECT = 4;
  localparam int BANK_SELECT_BANK = 5;
  localparam int ERR_CLR_OVERFLOW = 8;

  // WRITE CHANNEL
  typedef enum logic [1:0] {
    WR_IDLE,
    WR_EXEC,
    WR_ARM,
    WR_RESP
  } wr_state_e;

  wr_state_e                  wr_state_r;
  wr_state_e                  wr_state_nxt;
  logic                       aw_held_r;
  logic                       aw_held_nxt;
  logic                       w_held_r;
  logic                       w_held_nxt;
  logic                       awready_r;
  logic                       wready_r;
  logic                       bvalid_r;
  logic      [CTL_ADDR_W-1:0] wr_addr_r;
  logic      [CTL_DATA_W-1:0] wr_data_r;
  logic      [           1:0] bresp_r;
  logic      [           1:0] bresp_nxt;
  logic                       aw_fire;
  logic                       w_fire;
  logic                       wr_exec;

  assign aw_fire = i_ctl_awvalid && awready_r;
  assign w_fire  = i_ctl_wvalid && wready_r;
  assign wr_exec = (wr_state_r == WR_EXEC);

  // CONTROL REGISTERS
  logic                enable_r;
  logic [ DELAY_W-1:0] delay_r;
  logic [  TIME_W-1:0] boundary_r;
  logic [IRQ_BITS-1:0] irq_status_r;
  logic [IRQ_BITS-1:0] irq_enable_r;
  logic                irq_r;

  // WRITE DECODE
  logic                wr_ctrl;
  logic                wr_delay;
  logic                wr_bank_ctrl;
  logic                wr_switch_lo;
  logic                wr_switch_hi;
  logic                wr_switch_arm;
  logic                wr_irq_status;
  logic                wr_irq_enable;
  logic                wr_err_pop;
  logic                wr_mem_ce_info;
  logic                wr_mem_ue_info;
  logic                wr_mem_inject;
  logic                ce_clear;
  logic                ue_clear;
  logic                delay_refused;
  logic                select_request;
  logic                select_refused;
  logic                arm_request;
  logic                arm_refused;
  logic                wr_refused;

  always_comb begin
    wr_ctrl = wr_exec && (wr_addr_r == REG_CTRL);
    wr_delay = wr_exec && (wr_addr_r == REG_DELAY);
    wr_bank_ctrl = wr_exec && (wr_addr_r == REG_BANK_CTRL);
    wr_switch_lo = wr_exec && (wr_addr_r == REG_SWITCH_LO);
    wr_switch_hi = wr_exec && (wr_addr_r == REG_SWITCH_HI);
    wr_switch_arm = wr_exec && (wr_addr_r == REG_SWITCH_ARM);
    wr_irq_status = wr_exec && (wr_addr_r == REG_IRQ_STATUS);
    wr_irq_enable = wr_exec && (wr_addr_r == REG_IRQ_ENABLE);
    wr_err_pop = wr_exec && (wr_addr_r == REG_ERR_POP);
    wr_mem_ce_info = wr_exec && (wr_addr_r == REG_MEM_CE_INFO);
    wr_mem_ue_info = wr_exec && (wr_addr_r == REG_MEM_UE_INFO);
    wr_mem_inject = wr_exec && (wr_addr_r == REG_MEM_INJECT);

    ce_clear = wr_mem_ce_info && wr_data_r[0];
    ue_clear = wr_mem_ue_info && wr_data_r[0];

    delay_refused = i_switch_pending;
    select_request = wr_bank_ctrl && wr_data_r[BANK_SELECT];
    select_refused = enable_r || (|i_slot_busy) || i_switch_pending;
    arm_request = wr_switch_arm && wr_data_r[0];
    arm_refused = i_switch_pending || !i_bank_valid[!i_active_bank];

    wr_refused     = (wr_delay && delay_refused) || (select_request && select_refused) ||
                     (arm_request && arm_refused);
  end

  // WRITE SEQUENCE
  always_comb begin
    wr_state_nxt = wr_state_r;
    aw_held_nxt  = aw_held_r || aw_fire;
    w_held_nxt   = w_held_r || w_fire;
    bresp_nxt    = bresp_r;

    unique case (wr_state_r)
      WR_IDLE: begin
        if (aw_held_nxt && w_held_nxt) wr_state_nxt = WR_EXEC;
      end
      WR_EXEC: begin
        aw_held_nxt = 1'b0;
        w_held_nxt = 1'b0;
        bresp_nxt = wr_refused ? RESP_SLVERR : RESP_OKAY;
        wr_state_nxt = (arm_request && !arm_refused) ? WR_ARM : WR_RESP;
      end
      WR_ARM: begin
        if (i_arm_ack) begin
          bresp_nxt    = i_arm_ok ? RESP_OKAY : RESP_SLVERR;
          wr_state_nxt = WR_RESP;
        end
      end
      WR_RESP: begin
        if (i_ctl_bready) wr_state_nxt = WR_IDLE;
      end
      default: wr_state_nxt = WR_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_port_rst_n) begin
      wr_state_r <= WR_IDLE;
      aw_held_r  <= 1'b0;
      w_held_r   <= 1'b0;
      bresp_r    <= RESP_OKAY;
    end else begin
      wr_state_r <= wr_state_nxt;
      aw_held_r  <= aw_held_nxt;
      w_held_r   <= w_held_nxt;
      bresp_r    <= bresp_nxt;
    end
  end

  // PORT FLOPS
  // The port flops are cleared by the reset input and the logic by its
  // registered copy, one cycle later. In the last cycle of the logic reset
  // they load the values that follow reset, because the logic state they
  // would decode is not cleared until the end of that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else if (!i_rst_n) begin
      awready_r <= 1'b1;
      wready_r  <= 1'b1;
      bvalid_r  <= 1'b0;
    end else begin
      awready_r <= (wr_state_nxt == WR_IDLE) && !aw_held_nxt;
      wready_r  <= (wr_state_nxt == WR_IDLE) && !w_held_nxt;
      bvalid_r  <= (wr_state_nxt == WR_RESP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_fire) wr_addr_r <= {i_ctl_awaddr[CTL_ADDR_W-1:2], 2'b00};
    if (w_fire) wr_data_r <= i_ctl_wdata;
  end

  assign o_ctl_awready = awready_r;
  assign o_ctl_wready  = wready_r;
  assign o_ctl_bvalid  = bvalid_r;
  assign o_ctl_bresp   = bresp_r;

  // CONTROL REGISTER UPDATE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b0;
      delay_r      <= DELAY_RESET;
      boundary_r   <= '0;
      irq_enable_r <= '0;
    end else begin
      if (wr_ctrl) enable_r <= wr_data_r[0];
      if (wr_delay && !delay_refused) delay_r <= wr_data_r[DELAY_W-1:0];
      if (wr_switch_lo) boundary_r[31:0] <= wr_data_r;
      if (wr_switch_hi) boundary_r[63:32] <= wr_data_r;
      if (wr_irq_enable) irq_enable_r <= wr_data_r[IRQ_BITS-1:0];
    end
  end

  // CONTROL PULSES
  always_comb begin
    o_enable         = enable_r;
    o_delay          = delay_r;
    o_sw_flush       = wr_ctrl && wr_data_r[1];
    o_bank_valid_set = wr_bank_ctrl ? wr_data_r[BANK_SET_LSB+:2] : 2'b00;
    o_bank_valid_clr = wr_bank_ctrl ? wr_data_r[BANK_CLR_LSB+:2] : 2'b00;
    o_select_wr      = select_request && !select_refused;
    o_select_bank    = wr_data_r[BANK_SELECT_BANK];
    o_arm_req        = arm_request && !arm_refused;
    o_arm_boundary   = boundary_r;
  end

  // ERROR RECORDS
  err_rec_t                   err_head;
  logic     [ERR_COUNT_W-1:0] err_count;
  logic                       err_overflow;
  logic                       err_drop;

  lbo_err_fifo #(
      .DEPTH (ERR_DEPTH),
      .PUSHES(SLOTS + 1)
  ) u_err_fifo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push_valid  (rec_valid_r),
      .i_push_rec    (rec_r),
      .i_pop         (wr_err_pop),
      .i_clr_overflow(wr_err_pop && wr_data_r[ERR_CLR_OVERFLOW]),
      .o_head        (err_head),
      .o_count       (err_count),
      .o_overflow    (err_overflow),
      .o_drop        (err_drop)
  );

  // SLOT RECORD KINDS
  // The slot lanes carry flush and memory-error records, told apart by reason.
  logic [SLOTS-1:0] flush_valid;

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      flush_valid[s] = rec_valid_r[s+1]
          && ((rec_r[s+1].reason == RSN_FLUSH_TIME) || (rec_r[s+1].reason == RSN_FLUSH_SW));
    end
  end

  // MEMORY ERRORS
  logic [     SLOTS-1:0] mem_ce_valid;
  logic [     SLOTS-1:0] mem_ue_valid;
  logic [CTL_DATA_W-1:0] mem_ce_info;
  logic [CTL_DATA_W-1:0] mem_ce_addr;
  logic [CTL_DATA_W-1:0] mem_ue_info;
  logic [CTL_DATA_W-1:0] mem_ue_addr;
  logic [CTL_DATA_W-1:0] mem_inject;

  lbo_mem_regs u_mem_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mem_report  (i_mem_report),
      .i_ce_clear    (ce_clear),
      .i_ue_clear    (ue_clear),
      .i_inject_wr   (wr_mem_inject),
      .i_wr_data     (wr_data_r),
      .i_inject_used (i_inject_used),
      .o_ce_valid    (mem_ce_valid),
      .o_ue_valid    (mem_ue_valid),
      .o_read_ce_info(mem_ce_info),
      .o_read_ce_addr(mem_ce_addr),
      .o_read_ue_info(mem_ue_info),
      .o_read_ue_addr(mem_ue_addr),
      .o_read_inject (mem_inject),
      .o_inject      (o_inject)
  );

  // INTERRUPT
  logic [IRQ_BITS-1:0] irq_event;
  logic [IRQ_BITS-1:0] irq_clear;

  always_comb begin
    irq_event                = '0;
    irq_event[IRQ_REJECT]    = rec_valid_r[0];
    irq_event[IRQ_OVERFLOW]  = ev_overflow_r;
    irq_event[IRQ_HE_ERROR]  = ev_he_error_r;
    irq_event[IRQ_TIME_STEP] = ev_time_step_r;
    irq_event[IRQ_ERR_OVF]   = err_drop;
    irq_event[IRQ_SW_DONE]   = ev_switch_done_r;
    irq_event[IRQ_SW_CANCEL] = ev_switch_cancel_r;
    irq_event[IRQ_FLUSH]     = |flush_valid;
    irq_event[IRQ_MEM_CE]    = |mem_ce_valid;
    irq_event[IRQ_MEM_UE]    = |mem_ue_valid;
    irq_clear                = wr_irq_status ? wr_data_r[IRQ_BITS-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n || !i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= |(irq_status_r & irq_enable_r);
    end
  end

  assign o_irq = irq_r;

  // COUNTERS
  logic [CNT_SLOTS-1:0][CNT_STEP_W-1:0] cnt_step;
  logic [CNT_TABLE-1:0][CTL_DATA_W-1:0] cnt_value;

  always_comb begin
    cnt_step = '0;
    cnt_step[CNT_ACCEPTED] = CNT_STEP_W'(ev_accepted_r);
    for (int r = 1; r <= REJECT_REASONS; r++) begin
      cnt_step[CNT_REJECTED+r-1] = CNT_STEP_W'(rec_valid_r[0] && (rec_r[0].reason == reason_e'(r)));
    end
    cnt_step[CNT_REJECTED_CHAIN] = CNT_STEP_W'(rec_valid_r[0] && (rec_r[0].reason == RSN_CHAIN));
    for (int s = 0; s < STATUS_CODES; s++) begin
      cnt_step[CNT_RELEASED+s] = CNT_STEP_W'(ev_released_r && (ev_status_r == status_e'(s)));
    end
    cnt_step[CNT_OVERFLOW] = CNT_STEP_W'(ev_overflow_r);
    cnt_step[CNT_HE_ERROR] = CNT_STEP_W'(ev_he_error_r);
    cnt_step[CNT_HE_FALLBACK] = CNT_STEP_W'(ev_he_fallback_r);
    cnt_step[CNT_TIME_STEP] = CNT_STEP_W'(ev_time_step_r);
    for (int s = 0; s < SLOTS; s++) begin
      cnt_step[CNT_FLUSHED] = cnt_step[CNT_FLUSHED] + CNT_STEP_W'(flush_valid[s]);
      cnt_step[CNT_MEM_CE]  = cnt_step[CNT_MEM_CE] + CNT_STEP_W'(mem_ce_valid[s]);
      cnt_step[CNT_MEM_UE]  = cnt_step[CNT_MEM_UE] + CNT_STEP_W'(mem_ue_valid[s]);
    end
  end

  for (genvar c = 0; c < CNT_TABLE; c++) begin : g_counter
    if ((c < CNT_RELEASED + STATUS_CODES) || ((c >= CNT_OVERFLOW) && (c < CNT_SLOTS))) begin : g_used
      logic [CTL_DATA_W-1:0] count_r;
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          count_r <= '0;
        end else begin
          count_r <= count_r + CTL_DATA_W'(cnt_step[c]);
        end
      end
      assign cnt_value[c] = count_r;
    end else begin : g_gap
      assign cnt_value[c] = '0;
    end
  end

  // READ CHANNEL
  logic                   arready_r;
  logic                   rvalid_r;
  logic                   rvalid_nxt;
  logic [ CTL_DATA_W-1:0] rdata_r;
  logic [ CTL_DATA_W-1:0] read_word;
  logic                   ar_fire;
  logic [ CTL_ADDR_W-1:0] read_addr;
  logic [ CTL_ADDR_W-1:0] cnt_offset;
  logic [CNT_INDEX_W-1:0] cnt_index;

  assign ar_fire = i_ctl_arvalid && arready_r;

  always_comb begin
    read_addr  = {i_ctl_araddr[CTL_ADDR_W-1:2], 2'b00};
    cnt_offset = read_addr - REG_COUNTER_BASE;
    cnt_index  = CNT_INDEX_W'(cnt_offset >> 2);
    read_word  = '0;
    unique case (read_addr)
      REG_ID: read_word = BLOCK_ID;
      REG_BUILD: read_word = {16'(M_MAX), 16'(N_MAX)};
      REG_BUILD2: read_word = {16'(L_MAX), 16'(N_OSD)};
      REG_CTRL: read_word = {31'd0, enable_r};
      REG_DELAY: read_word = CTL_DATA_W'(delay_r);
      REG_BANK_STATUS: begin
        read_word = CTL_DATA_W'({
          i_floor_valid, i_bank_lock, i_switch_pending, i_bank_valid, i_active_bank
        });
      end
      REG_SWITCH_LO: read_word = boundary_r[31:0];
      REG_SWITCH_HI: read_word = boundary_r[63:32];
      REG_FLOOR_LO: read_word = i_floor_boundary[31:0];
      REG_FLOOR_HI: read_word = i_floor_boundary[63:32];
      REG_IRQ_STATUS: read_word = CTL_DATA_W'(irq_status_r);
      REG_IRQ_ENABLE: read_word = CTL_DATA_W'(irq_enable_r);
      REG_ERR_STATUS: read_word = CTL_DATA_W'({err_overflow, 3'd0, ERR_COUNT_W'(err_count)});
      REG_ERR_HEAD: read_word = CTL_DATA_W'({err_head.reason, err_head.job_id});
      REG_ERR_TIME_LO: read_word = err_head.time_stamp[31:0];
      REG_ERR_TIME_HI: read_word = err_head.time_stamp[63:32];
      REG_MEM_CE_INFO: read_word = mem_ce_info;
      REG_MEM_CE_ADDR: read_word = mem_ce_addr;
      REG_MEM_UE_INFO: read_word = mem_ue_info;
      REG_MEM_UE_ADDR: read_word = mem_ue_addr;
      REG_MEM_INJECT: read_word = mem_inject;
      REG_VERSION: read_word = BLOCK_VERSION;
      default: begin
        if ((read_addr >= REG_COUNTER_BASE) && (cnt_offset < CTL_ADDR_W'(4 * CNT_SLOTS))) begin
          read_word = cnt_value[cnt_index];
        end
      end
    endcase
  end

  always_comb begin
    rvalid_nxt = rvalid_r;
    if (ar_fire) begin
      rvalid_nxt = 1'b1;
    end else if (i_ctl_rready) begin
      rvalid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      arready_r <= 1'b0;
      rvalid_r  <= 1'b0;
    end else if (!i_rst_n) begin
      arready_r <= 1'b1;
      rvalid_r  <= 1'b0;
    end else begin
      arready_r <= !rvalid_nxt;
      rvalid_r  <= rvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
    end else if (ar_fire) begin
      rdata_r <= read_word;
    end
  end

  // Every read is answered with OKAY, so RRESP is tied off and has no flop.
  assign o_ctl_arready = arready_r;
  assign o_ctl_rvalid  = rvalid_r;
  assign o_ctl_rdata   = rdata_r;
  assign o_ctl_rresp   = RESP_OKAY;

  // The write strobes carry no register function.
  logic unused;
  assign unused = ^{i_ctl_wstrb, i_ctl_awaddr[1:0], i_ctl_araddr[1:0]};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctl_bvalid && !i_ctl_bready |=> o_ctl_bvalid && $stable(
      o_ctl_bresp
  ))
  else $error("BVALID dropped or BRESP changed before BREADY");
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ctl_rvalid && !i_ctl_rready |=> o_ctl_rvalid && $stable(
      o_ctl_rdata
  ))
  else $error("RVALID dropped or RDATA changed before RREADY");
  a_awvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctl_awvalid && !o_ctl_awready |=> i_ctl_awvalid && $stable(
      i_ctl_awaddr
  ))
  else $error("AWVALID dropped or AWADDR changed before AWREADY");
  a_wvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctl_wvalid && !o_ctl_wready |=> i_ctl_wvalid && $stable(
      i_ctl_wdata
  ))
  else $error("WVALID dropped or WDATA changed before WREADY");
  a_arvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ctl_arvalid && !o_ctl_arready |=> i_ctl_arvalid && $stable(
      i_ctl_araddr
  ))
  else $error("ARVALID dropped or ARADDR changed before ARREADY");
  a_idle_after_reset :
  assert property (@(posedge i_clk) !i_port_rst_n ##1 1'b1 |-> !(o_ctl_awready || o_ctl_wready ||
    o_ctl_arready || o_ctl_bvalid || o_ctl_rvalid || o_irq))
  else $error("control port active from the second reset cycle to the first cycle after it");
  a_ready_after_reset :
  assert property (@(posedge i_clk) !i_port_rst_n ##1 i_port_rst_n [* 2] |->
    o_ctl_awready && o_ctl_wready && o_ctl_arready)
  else $error("control port not ready in the second cycle after reset");
  a_flush_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sw_flush |=> !o_sw_flush)
  else $error("flush longer than one cycle");
  a_arm_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_arm_req |=> !o_arm_req)
  else $error("arm request longer than one cycle");
  a_select_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_select_wr |=> !o_select_wr)
  else $error("select longer than one cycle");
  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arm_ack |-> wr_state_r == WR_ARM)
  else $error("arm acknowledge without a request");
  a_reject_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_valid_r[0] |-> (((rec_r[0].reason >= RSN_DISABLED) && (rec_r[0].reason <= RSN_COLLISION))
      || (rec_r[0].reason == RSN_CHAIN)))
  else $error("rejection record without a rejection reason");
  a_controls_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {o_enable, o_sw_flush, o_select_wr, o_arm_req, o_irq, o_ctl_bvalid, o_ctl_rvalid}
  ))
  else $error("register control output unknown");
`endif

endmodule
