// AXI4 write-only table port with unit buffering and burst checks.
module lbo_tbl_axi
  import lbo_pkg::*;
#(
    localparam int SCHED_CHUNKS = SCHED_SLOT_WORDS / SCHED_UNIT,
    localparam int CHUNK_W = (SCHED_CHUNKS > 1) ? $clog2(SCHED_CHUNKS) : 1
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_port_rst_n,
    input  logic                                   i_tbl_awvalid,
    output logic                                   o_tbl_awready,
    input  logic [  TBL_ID_W-1:0]                  i_tbl_awid,
    input  logic [TBL_ADDR_W-1:0]                  i_tbl_awaddr,
    input  logic [           7:0]                  i_tbl_awlen,
    input  logic [           2:0]                  i_tbl_awsize,
    input  logic [           1:0]                  i_tbl_awburst,
    input  logic                                   i_tbl_wvalid,
    output logic                                   o_tbl_wready,
    input  logic [TBL_DATA_W-1:0]                  i_tbl_wdata,
    input  logic [           7:0]                  i_tbl_wstrb,
    input  logic                                   i_tbl_wlast,
    output logic                                   o_tbl_bvalid,
    input  logic                                   i_tbl_bready,
    output logic [  TBL_ID_W-1:0]                  o_tbl_bid,
    output logic [           1:0]                  o_tbl_bresp,
    input  logic [           1:0]                  i_bank_lock,
    output logic                                   o_wr_param,
    output logic                                   o_wr_prior,
    output logic                                   o_wr_adj,
    output logic                                   o_wr_sched,
    output logic                                   o_wr_dense,
    output logic                                   o_wr_alpha,
    output logic                                   o_wr_bank,
    output logic [     COL_W-1:0]                  o_wr_addr,
    output logic [   CHUNK_W-1:0]                  o_wr_chunk,
    output logic [  ADJ_UNIT-1:0][ TBL_DATA_W-1:0] o_wr_data,
    output logic [  ADJ_UNIT-1:0][ECC_CHECK_W-1:0] o_wr_check,
    input  logic                                   i_wr_drop
);

  // CONSTANTS
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_64 = 3'd3;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int TABLES = 6;  // one write strobe per table
  localparam int WORD_W = TBL_OFFSET_W - 2;  // word offset within a table, plus carry
  localparam int BEAT_W = $clog2(ADJ_UNIT);
  localparam logic [12:0] N_LIMIT = 13'(N_MAX);
  localparam logic [9:0] M_LIMIT = 10'(M_MAX);
  localparam logic [8:0] SHIFT_LIMIT = 9'(M_MAX);
  localparam logic [6:0] L_LIMIT = 7'(SCHED_SLOTS);
  localparam logic [4:0] ALPHA_LIMIT = 5'(ALPHA_MAX);
  localparam logic [5:0] ITER_LIMIT = 6'(ITER_MAX);
  localparam logic [4:0] LAMBDA_LIMIT = 5'(LAMBDA_MAX);
  localparam logic [7:0] SCALE_LIMIT = 8'(ALPHA_MAX);  // one ALPHA byte
  localparam logic [ORDER_W-1:0] ORDER_LIMIT = ORDER_W'(ORDER_MAX);
  localparam logic [CHUNK_W-1:0] CHUNK_LAST = CHUNK_W'(SCHED_CHUNKS - 1);
  localparam int DENSE_WORD_W = (M_MAX < TBL_DATA_W) ? M_MAX : TBL_DATA_W;  // rows in a dense word
  localparam logic [TBL_DATA_W-1:0] ADJ_KEEP = TBL_DATA_W'((65'd1 << ADJ_ENTRY_W) - 1);
  localparam logic [TBL_DATA_W-1:0] DENSE_KEEP = TBL_DATA_W'((65'd1 << DENSE_WORD_W) - 1);

  localparam int SLOT_NUMBER_W = $clog2(SCHED_SLOTS);
  localparam int SCHED_SPAN_W = $clog2(SCHED_WORDS * 8);  // byte offset bits of the table

  // Unit where each slot starts. The entry past the last slot is all ones, so
  // a unit beyond the table falls in no slot (the burst is refused then).
  localparam logic [SCHED_SLOTS:0][WORD_W-1:0] SLOT_START = slot_starts();

  function automatic logic [SCHED_SLOTS:0][WORD_W-1:0] slot_starts();
    for (int s = 0; s < SCHED_SLOTS; s++) begin
      slot_starts[s] = WORD_W'(unsigned'(s * SCHED_CHUNKS));
    end
    slot_starts[SCHED_SLOTS] = '1;
  endfunction

  typedef enum logic [2:0] {
    TB_PARAM,
    TB_PRIOR,
    TB_ADJ,
    TB_SCHED,
    TB_DENSE,
    TB_ALPHA
  } table_e;

  // Base of each table, indexed by table_e
  localparam logic [TABLES-1:0][TBL_OFFSET_W-1:0] TABLE_BASE = {
    TBL_ALPHA_BASE, TBL_DENSE_BASE, TBL_SCHED_BASE, TBL_ADJ_BASE, TBL_PRIOR_BASE, TBL_PARAM_BASE
  };

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DATA,
    ST_LAST,
    ST_RESP
  } state_e;

  // STATE
  state_e                                     state_r;
  state_e                                     state_nxt;
  logic                                       burst_ok_r;
  logic                                       burst_ok_nxt;
  logic                                       err_r;
  logic                                       err_nxt;
  logic   [     TBL_ID_W-1:0]                 bid_r;
  logic   [     TBL_ID_W-1:0]                 bid_nxt;
  table_e                                     table_r;
  table_e                                     table_nxt;
  logic                                       bank_r;
  logic                                       bank_nxt;
  logic   [              7:0]                 beats_left_r;
  logic   [              7:0]                 beats_left_nxt;
  logic   [       BEAT_W-1:0]                 beat_r;
  logic   [       BEAT_W-1:0]                 beat_nxt;
  logic   [       BEAT_W-1:0]                 unit_last_r;
  logic   [       BEAT_W-1:0]                 unit_last_nxt;
  logic                                       unit_strb_ok_r;
  logic                                       unit_strb_ok_nxt;
  logic   [        COL_W-1:0]                 unit_addr_r;
  logic   [        COL_W-1:0]                 unit_addr_nxt;
  logic   [      CHUNK_W-1:0]                 chunk_r;
  logic   [      CHUNK_W-1:0]                 chunk_nxt;
  logic   [     ADJ_UNIT-1:0][TBL_DATA_W-1:0] buffer_r;
  logic   [       TABLES-1:0]                 wr_r;
  logic   [       TABLES-1:0]                 wr_nxt;
  logic                                       wr_bank_r;
  logic   [        COL_W-1:0]                 wr_addr_r;
  logic   [      CHUNK_W-1:0]                 wr_chunk_r;

  // BURST DECODE
  logic                                       aw_hs;
  logic                                       w_hs;
  table_e                                     aw_table;
  logic   [       WORD_W-1:0]                 aw_word;
  logic   [       WORD_W-1:0]                 aw_words;
  logic   [       WORD_W-1:0]                 aw_end;
  logic   [       BEAT_W-1:0]                 aw_unit_last;
  logic   [        COL_W-1:0]                 aw_unit_addr;
  logic   [      CHUNK_W-1:0]                 aw_chunk;
  logic   [       WORD_W-1:0]                 sched_unit;
  logic   [       WORD_W-1:0]                 slot_base;
  logic   [SLOT_NUMBER_W-1:0]                 aw_slot;
  logic                                       aw_ok;
  logic                                       unit_end;
  logic                                       unit_good;
  logic                                       param_ok;
  logic                                       param3_ok;
  logic                                       param4_ok;
  logic                                       param5_ok;
  logic                                       alpha_ok;
  logic                                       word_ok;
  logic                                       wr_any;

  assign aw_hs = i_tbl_awvalid && o_tbl_awready;
  assign w_hs  = i_tbl_wvalid && o_tbl_wready;

  // TABLE WINDOWS
  // A table owns the offsets from its base up to the next base above it, and
  // words past its size are refused. In the 64 KiB map the ALPHA window runs
  // to the end of the bank, where DENSE had those pages before, and both
  // refuse them alike.
  logic [      TABLES-1:0] above_base;
  logic [      TABLES-1:0] in_window;
  logic [             2:0] aw_table_idx;
  logic [TBL_OFFSET_W-1:0] aw_offset;
  logic [TBL_OFFSET_W-1:0] aw_base;

  always_comb begin
    aw_offset = i_tbl_awaddr[TBL_OFFSET_W-1:0];
    for (int t = 0; t < TABLES; t++) begin
      above_base[t] = aw_offset >= TABLE_BASE[t];
    end
    aw_table_idx = '0;
    aw_base = '0;
    for (int t = 0; t < TABLES; t++) begin
      in_window[t] = above_base[t];
      for (int u = 0; u < TABLES; u++) begin
        if (TABLE_BASE[u] > TABLE_BASE[t]) begin
          in_window[t] = in_window[t] && !above_base[u];
        end
      end
      if (in_window[t]) begin
        aw_table_idx = aw_table_idx | 3'(t);
        aw_base = aw_base | TABLE_BASE[t];
      end
    end
    aw_table = table_e'(aw_table_idx);
    aw_word  = WORD_W'((aw_offset - aw_base) >> 3);
  end

  always_comb begin
    aw_words = WORD_W'(1);
    aw_unit_last = '0;
    aw_unit_addr = '0;
    sched_unit = WORD_W'(aw_offset[SCHED_SPAN_W-1:$clog2(8*SCHED_UNIT)]);
    case (aw_table)
      TB_PARAM: begin
        aw_words = WORD_W'(PARAM_WORDS);
        aw_unit_addr = COL_W'(aw_word);
      end
      TB_ALPHA: begin
        aw_words = WORD_W'(ALPHA_WORDS);
        aw_unit_addr = COL_W'(aw_word);
      end
      TB_PRIOR: begin
        aw_words = WORD_W'(PRIOR_WORDS);
        aw_unit_addr = COL_W'(aw_word);
      end
      TB_ADJ: begin
        aw_words = WORD_W'(ADJ_WORDS);
        aw_unit_last = BEAT_W'(ADJ_UNIT - 1);
        aw_unit_addr = COL_W'(aw_word >> $clog2(ADJ_UNIT));
      end
      TB_SCHED: begin
        aw_words = WORD_W'(SCHED_WORDS);
        aw_unit_last = BEAT_W'(SCHED_UNIT - 1);
      end
      default: begin
        aw_words = WORD_W'(DENSE_WORDS);
        aw_unit_last = BEAT_W'(DENSE_UNIT - 1);
        aw_unit_addr = COL_W'(aw_word >> $clog2(DENSE_UNIT));
      end
    endcase

    // slot and chunk of the first schedule unit
    // The unit comes straight from the address bits below the table's span,
    // which works because the base is aligned to it, and skips the base
    // subtraction. The slots are matched in parallel and the hit selects its
    // start, to keep a chain of L_MAX compares off the address path.
    slot_base = '0;
    aw_slot   = '0;
    for (int s = 0; s < SCHED_SLOTS; s++) begin
      if ((sched_unit >= SLOT_START[s]) && (sched_unit < SLOT_START[s+1])) begin
        slot_base = slot_base | SLOT_START[s];
        aw_slot   = aw_slot | SLOT_NUMBER_W'(s);
      end
    end
    aw_chunk = (SCHED_CHUNKS == 1) ? '0 : CHUNK_W'(sched_unit - slot_base);
    if (aw_table == TB_SCHED) begin
      aw_unit_addr = COL_W'(aw_slot);
    end
  end

  assign aw_end = aw_word + WORD_W'(i_tbl_awlen);
  assign aw_ok = (i_tbl_awaddr[TBL_ADDR_W-1:TBL_BANK_BIT+1] == '0)
              && (i_tbl_awburst == BURST_INCR)
              && (i_tbl_awsize == SIZE_64)
              && (i_tbl_awaddr[2:0] == 3'b000)
              && ((aw_word[BEAT_W-1:0] & aw_unit_last) == '0)
              && ((i_tbl_awlen[BEAT_W-1:0] & aw_unit_last) == aw_unit_last)
              && (aw_end < aw_words)
              && !i_bank_lock[i_tbl_awaddr[TBL_BANK_BIT]];

  // PARAM FIELD RANGES
  always_comb begin
    logic [12:0] n;
    logic [ 9:0] m;
    logic [ 6:0] len;
    logic [ 4:0] alpha;
    logic [ 5:0] iters;
    logic [ 4:0] lambda;
    n = i_tbl_wdata[12:0];
    m = i_tbl_wdata[25:16];
    len = i_tbl_wdata[38:32];
    alpha = i_tbl_wdata[44:40];
    iters = i_tbl_wdata[53:48];
    lambda = i_tbl_wdata[60:56];
    param_ok = (n != '0) && (n <= N_LIMIT)
            && (m != '0) && (m <= M_LIMIT)
            && (len != '0) && (len <= L_LIMIT)
            && (alpha <= ALPHA_LIMIT)
            && (iters != '0) && (iters <= ITER_LIMIT)
            && (lambda <= LAMBDA_LIMIT);
  end

  function automatic logic alpha_word_ok(input logic [TBL_DATA_W-1:0] word);
    alpha_word_ok = 1'b1;
    for (int k = 0; k < ALPHA_PER_WORD; k++) begin
      if (word[8*k+:8] > SCALE_LIMIT) begin
        alpha_word_ok = 1'b0;
      end
    end
  endfunction

  // Every boundary is checked, also those above the bank's layer count.
  function automatic logic bounds_word_ok(input bank_param4_t bounds);
    bounds_word_ok = 1'b1;
    for (int g = 1; g < LAYER_BOUNDS; g++) begin
      if (bounds[g] < bounds[g-1]) begin
        bounds_word_ok = 1'b0;
      end
    end
  endfunction

  function automatic logic param3_word_ok(input logic [ORDER_W-1:0] order, input logic osd_e,
                                          input logic cluster, input logic soft_syn,
                                          input logic window);
    return (order <= ORDER_LIMIT) && !(osd_e && cluster) && !(soft_syn && window);
  endfunction

  function automatic logic param5_word_ok(input logic [12:0] commit, input logic [8:0] shift);
    return (commit != '0) && (commit <= N_LIMIT) && (shift <= SHIFT_LIMIT);
  endfunction

  assign alpha_ok = alpha_word_ok(i_tbl_wdata);
  assign param3_ok = param3_word_ok(
      i_tbl_wdata[10:8], i_tbl_wdata[1], i_tbl_wdata[2], i_tbl_wdata[0], i_tbl_wdata[3]
  );
  assign param4_ok = bounds_word_ok(i_tbl_wdata[LAYER_BOUNDS*LAYER_BOUND_W-1:0]);
  assign param5_ok = param5_word_ok(i_tbl_wdata[12:0], i_tbl_wdata[24:16]);

  // PARAM, PARAM3 to PARAM5 and every ALPHA word are checked, PARAM2 takes
  // any value.
  always_comb begin
    case (table_r)
      TB_PARAM: begin
        case (unit_addr_r[2:0])
          3'd0: word_ok = param_ok;
          3'd2: word_ok = param3_ok;
          3'd3: word_ok = param4_ok;
          3'd4: word_ok = param5_ok;
          default: word_ok = 1'b1;
        endcase
      end
      TB_ALPHA: word_ok = alpha_ok;
      default:  word_ok = 1'b1;
    endcase
  end

  // BURST CONTROL
  assign unit_end  = (beat_r == unit_last_r);
  assign unit_good = burst_ok_r && unit_strb_ok_r && (i_tbl_wstrb == '1) && word_ok;

  always_comb begin
    state_nxt = state_r;
    burst_ok_nxt = burst_ok_r;
    err_nxt = err_r;
    bid_nxt = bid_r;
    table_nxt = table_r;
    bank_nxt = bank_r;
    beats_left_nxt = beats_left_r;
    beat_nxt = beat_r;
    unit_last_nxt = unit_last_r;
    unit_strb_ok_nxt = unit_strb_ok_r;
    unit_addr_nxt = unit_addr_r;
    chunk_nxt = chunk_r;
    wr_nxt = '0;

    // a dropped write is still reported on the burst in progress
    if (wr_any && i_wr_drop) begin
      err_nxt = 1'b1;
    end

    case (state_r)
      ST_IDLE: begin
        if (aw_hs) begin
          state_nxt = ST_DATA;
          burst_ok_nxt = aw_ok;
          err_nxt = !aw_ok;
          bid_nxt = i_tbl_awid;
          table_nxt = aw_table;
          bank_nxt = i_tbl_awaddr[TBL_BANK_BIT];
          beats_left_nxt = i_tbl_awlen;
          beat_nxt = '0;
          unit_last_nxt = aw_ok ? aw_unit_last : '0;
          unit_strb_ok_nxt = 1'b1;
          unit_addr_nxt = aw_unit_addr;
          chunk_nxt = aw_chunk;
        end
      end
      ST_DATA: begin
        if (w_hs) begin
          beats_left_nxt = beats_left_r - 8'd1;
          if (beats_left_r == '0) begin
            state_nxt = ST_LAST;
          end
          if (unit_end) begin
            beat_nxt = '0;
            unit_strb_ok_nxt = 1'b1;
            if (unit_good) begin
              wr_nxt[table_r] = 1'b1;
            end else if (burst_ok_r) begin
              err_nxt = 1'b1;
            end
            if ((table_r == TB_SCHED) && (chunk_r != CHUNK_LAST)) begin
              chunk_nxt = chunk_r + 1'b1;
            end else begin
              chunk_nxt = '0;
              unit_addr_nxt = unit_addr_r + 1'b1;
            end
          end else begin
            beat_nxt = beat_r + 1'b1;
            unit_strb_ok_nxt = unit_strb_ok_r && (i_tbl_wstrb == '1);
          end
        end
      end
      ST_LAST: begin
        state_nxt = ST_RESP;
      end
      default: begin
        if (i_tbl_bready) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_port_rst_n) begin
      state_r <= ST_IDLE;
      burst_ok_r <= 1'b0;
      err_r <= 1'b0;
      bid_r <= '0;
      table_r <= TB_PARAM;
      bank_r <= 1'b0;
      beats_left_r <= '0;
      beat_r <= '0;
      unit_last_r <= '0;
      unit_strb_ok_r <= 1'b1;
      unit_addr_r <= '0;
      chunk_r <= '0;
      wr_r <= '0;
    end else begin
      state_r <= state_nxt;
      burst_ok_r <= burst_ok_nxt;
      err_r <= err_nxt;
      bid_r <= bid_nxt;
      table_r <= table_nxt;
      bank_r <= bank_nxt;
      beats_left_r <= beats_left_nxt;
      beat_r <= beat_nxt;
      unit_last_r <= unit_last_nxt;
      unit_strb_ok_r <= unit_strb_ok_nxt;
      unit_addr_r <= unit_addr_nxt;
      chunk_r <= chunk_nxt;
      wr_r <= wr_nxt;
    end
  end

  // UNIT BUFFER AND WRITE STAGE
  always_ff @(posedge i_clk) begin
    if (w_hs) begin
      buffer_r[beat_r] <= i_tbl_wdata;
    end
    if (w_hs && unit_end) begin
      wr_bank_r  <= bank_r;
      wr_addr_r  <= unit_addr_r;
      wr_chunk_r <= chunk_r;
    end
  end

  assign wr_any = |wr_r;
  assign o_wr_param = wr_r[TB_PARAM];
  assign o_wr_prior = wr_r[TB_PRIOR];
  assign o_wr_adj = wr_r[TB_ADJ];
  assign o_wr_sched = wr_r[TB_SCHED];
  assign o_wr_dense = wr_r[TB_DENSE];
  assign o_wr_alpha = wr_r[TB_ALPHA];
  assign o_wr_bank = wr_bank_r;
  assign o_wr_addr = wr_addr_r;
  assign o_wr_chunk = wr_chunk_r;
  assign o_wr_data = buffer_r;

  // CHECK BITS
  // Each word is encoded over the bits its RAM stores, so the top of an
  // adjacency word and the rows of a short dense word stay out of the code.
  logic [  ADJ_UNIT-1:0][TBL_DATA_W-1:0] stored_words;
  logic [TBL_DATA_W-1:0]                 keep;

  always_comb begin
    case (table_r)
      TB_ADJ:   keep = ADJ_KEEP;
      TB_DENSE: keep = DENSE_KEEP;
      default:  keep = '1;
    endcase
    for (int k = 0; k < ADJ_UNIT; k++) begin
      stored_words[k] = buffer_r[k] & keep;
    end
  end

  lbo_ecc_enc #(
      .WIDTH  (ADJ_UNIT * TBL_DATA_W),
      .CHUNK_W(TBL_DATA_W)
  ) u_enc (
      .i_data (stored_words),
      .o_check(o_wr_check)
  );

  // AXI OUTPUTS
  // Readies and BVALID are flops that decode the next state. The reset input
  // clears them, and in the last cycle of the logic reset (i_rst_n, one cycle
  // later) they load the idle port, because the state is not yet cleared.
  // BRESP needs no flop of its own, because it only wires err_r to bit 1.
  logic awready_r;
  logic wready_r;
  logic bvalid_r;

  always_ff @(posedge i_clk) begin
    if (!i_port_rst_n) begin
      awready_r <= 1'b0;
      wready_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else if (!i_rst_n) begin
      awready_r <= 1'b1;
      wready_r  <= 1'b0;
      bvalid_r  <= 1'b0;
    end else begin
      awready_r <= (state_nxt == ST_IDLE);
      wready_r  <= (state_nxt == ST_DATA);
      bvalid_r  <= (state_nxt == ST_RESP);
    end
  end

  assign o_tbl_awready = awready_r;
  assign o_tbl_wready = wready_r;
  assign o_tbl_bvalid = bvalid_r;
  assign o_tbl_bid = bid_r;
  assign o_tbl_bresp = err_r ? RESP_SLVERR : RESP_OKAY;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (TBL_SCHED_BASE % (1 << SCHED_SPAN_W) != 0) begin : g_sched_base_check
    $error("lbo_tbl_axi: schedule base not aligned to the table span");
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_awvalid && !o_tbl_awready |=> i_tbl_awvalid
      && $stable(
      {i_tbl_awid, i_tbl_awaddr, i_tbl_awlen, i_tbl_awsize, i_tbl_awburst}
  ))
  else $error("AW changed before its handshake");
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_wvalid && !o_tbl_wready |=> i_tbl_wvalid
      && $stable(
      {i_tbl_wdata, i_tbl_wstrb, i_tbl_wlast}
  ))
  else $error("W changed before its handshake");
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_bvalid && !i_tbl_bready |=> o_tbl_bvalid && $stable(
      {o_tbl_bid, o_tbl_bresp}
  ))
  else $error("B changed before its handshake");
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_hs |-> (i_tbl_wlast == (beats_left_r == '0)))
  else $error("WLAST does not match AWLEN");
  a_write_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_any |-> burst_ok_r)
  else $error("table write from a refused burst");
  a_locked_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aw_hs && i_bank_lock[i_tbl_awaddr[TBL_BANK_BIT]] |=> !burst_ok_r)
  else $error("burst into a locked bank accepted");
  a_idle_after_reset :
  assert property (@(posedge i_clk) !i_port_rst_n ##1 1'b1 |-> !(o_tbl_awready || o_tbl_wready ||
    o_tbl_bvalid))
  else $error("table port active from the second reset cycle to the first cycle after it");
  a_ready_after_reset :
  assert property (@(posedge i_clk) !i_port_rst_n ##1 i_port_rst_n [* 2] |-> o_tbl_awready)
  else $error("table port not ready in the second cycle after reset");
  a_one_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_r))
  else $error("two table writes in one cycle");
  a_param_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_param || o_wr_alpha) |-> (o_wr_addr < COL_W'(o_wr_param ? PARAM_WORDS : ALPHA_WORDS)))
  else $error("PARAM or ALPHA write past its table");
  a_param3_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_param && (o_wr_addr == COL_W'(2))) |-> param3_word_ok(
      o_wr_data[0][10:8], o_wr_data[0][1], o_wr_data[0][2], o_wr_data[0][0], o_wr_data[0][3]
  ))
  else $error("PARAM3 with ORDER above its limit, CLUSTER with OSD_E or WINDOW with SOFT written");
  a_param5_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_param && (o_wr_addr == COL_W'(4))) |-> param5_word_ok(
      o_wr_data[0][12:0], o_wr_data[0][24:16]
  ))
  else $error("PARAM5 with NC of 0 or above N_MAX, or SH above M_MAX, written");
  a_param4_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_param && (o_wr_addr == COL_W'(3))) |-> bounds_word_ok(
      o_wr_data[0][LAYER_BOUNDS*LAYER_BOUND_W-1:0]
  ))
  else $error("PARAM4 with a decreasing boundary written");
  a_alpha_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_alpha |-> alpha_word_ok(
      o_wr_data[0]
  ))
  else $error("ALPHA word out of range written");
  a_check_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_adj || o_wr_dense || o_wr_sched) |-> (wr_r[table_r] == 1'b1))
  else $error("table write encoded for another table");
`endif

endmodule
