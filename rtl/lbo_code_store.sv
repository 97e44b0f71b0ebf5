// Table port, double-banked code store and bank switch.
module lbo_code_store
  import lbo_pkg::*;
(
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_port_rst_n,
    input  logic         [    TIME_W-1:0]                               i_time_base,
    input  logic         [    TIME_W-1:0]                               i_time_prev,
    input  logic                                                        i_step_now,
    input  logic                                                        i_tbl_awvalid,
    output logic                                                        o_tbl_awready,
    input  logic         [  TBL_ID_W-1:0]                               i_tbl_awid,
    input  logic         [TBL_ADDR_W-1:0]                               i_tbl_awaddr,
    input  logic         [           7:0]                               i_tbl_awlen,
    input  logic         [           2:0]                               i_tbl_awsize,
    input  logic         [           1:0]                               i_tbl_awburst,
    input  logic                                                        i_tbl_wvalid,
    output logic                                                        o_tbl_wready,
    input  logic         [TBL_DATA_W-1:0]                               i_tbl_wdata,
    input  logic         [           7:0]                               i_tbl_wstrb,
    input  logic                                                        i_tbl_wlast,
    output logic                                                        o_tbl_bvalid,
    input  logic                                                        i_tbl_bready,
    output logic         [  TBL_ID_W-1:0]                               o_tbl_bid,
    output logic         [           1:0]                               o_tbl_bresp,
    output bank_param_t  [           1:0]                               o_bank_param,
    output logic         [           1:0][      N_MAX-1:0][PRIOR_W-1:0] o_bank_prior,
    output bank_param2_t [           1:0]                               o_bank_param2,
    output bank_param3_t [           1:0]                               o_bank_param3,
    output bank_param4_t [           1:0]                               o_bank_param4,
    output bank_param5_t [           1:0]                               o_bank_param5,
    output alpha_sched_t [           1:0]                               o_bank_alpha,
    output logic         [           1:0]                               o_bank_valid,
    output logic         [           1:0]                               o_bank_lock,
    input  logic         [           1:0]                               i_bank_valid_set,
    input  logic         [           1:0]                               i_bank_valid_clr,
    input  logic                                                        i_select_wr,
    input  logic                                                        i_select_bank,
    input  logic         [   DELAY_W-1:0]                               i_delay,
    input  logic                                                        i_arm_req,
    input  logic         [    TIME_W-1:0]                               i_arm_boundary,
    output logic                                                        o_arm_ack,
    output logic                                                        o_arm_ok,
    input  logic                                                        i_time_step,
    input  logic         [     SLOTS-1:0]                               i_slot_busy,
    input  logic         [     SLOTS-1:0]                               i_slot_bank,
    output logic                                                        o_active_bank,
    output logic                                                        o_switch_pending,
    output logic                                                        o_bind_split,
    output logic                                                        o_bind_old,
    output logic                                                        o_bind_new,
    output logic         [    TIME_W-1:0]                               o_bind_boundary,
    output logic                                                        o_floor_valid,
    output logic         [    TIME_W-1:0]                               o_floor_boundary,
    output logic                                                        o_ev_switch_done,
    output logic                                                        o_ev_switch_cancel,
    input  logic                                                        i_sched_rd_en,
    input  logic                                                        i_sched_rd_bank,
    input  logic         [    SLOT_W-1:0]                               i_sched_rd_addr,
    input  logic                                                        i_sched_rd_use,
    output logic         [SCHED_BITS-1:0]                               o_sched_rd_data,
    output mem_flag_t                                                   o_sched_rd_flag,
    input  logic                                                        i_dense_rd_en,
    input  logic                                                        i_dense_rd_bank,
    input  logic         [     COL_W-1:0]                               i_dense_rd_addr,
    input  logic         [DENSE_UNIT-1:0]                               i_dense_rd_use,
    output logic         [     M_MAX-1:0]                               o_dense_rd_data,
    output mem_flag_t                                                   o_dense_rd_flag,
    input  logic                                                        i_adj_rd_en,
    input  logic                                                        i_adj_rd_bank,
    input  logic         [     COL_W-4:0]                               i_adj_rd_addr,
    input  logic         [  ADJ_UNIT-1:0]                               i_adj_rd_use,
    output logic         [           7:0][ADJ_ENTRY_W-1:0]              o_adj_rd_data,
    output mem_flag_t                                                   o_adj_rd_flag,
    input  mem_inject_t                                                 i_inject,
    output logic                                                        o_inject_used
);

  localparam int SCHED_CHUNKS = SCHED_SLOT_WORDS / SCHED_UNIT;
  localparam int CHUNK_W = (SCHED_CHUNKS > 1) ? $clog2(SCHED_CHUNKS) : 1;
  localparam int CHUNK_BITS = SCHED_UNIT * TBL_DATA_W;
  // A short schedule still takes 64-deep sub-RAMs. The layout build's 12
  // slots would otherwise fall to flops, whose read multiplexer loads the read
  // request that every sub-RAM repeats.
  localparam int CHUNK_DEPTH = (SCHED_SLOTS > 64) ? SCHED_SLOTS : 64;
  localparam int CHUNK_ADDR_W = $clog2(CHUNK_DEPTH);
  localparam int ADJ_DEPTH = N_MAX / ADJ_UNIT;
  localparam int ADJ_ADDR_W = COL_W - 3;
  localparam int ADJ_BITS = ADJ_UNIT * ADJ_ENTRY_W;
  localparam logic [SLOT_W-1:0] SLOT_LIMIT = SLOT_W'(SCHED_SLOTS);
  localparam int SCHED_UNIT_W = $clog2(SCHED_UNIT);

  // TABLE WRITES
  logic                                                      wr_param;
  logic                                                      wr_prior;
  logic                                                      wr_adj;
  logic                                                      wr_sched;
  logic                                                      wr_dense;
  logic                                                      wr_alpha;
  logic                                                      wr_bank;
  logic         [   COL_W-1:0]                               wr_addr;
  logic         [ CHUNK_W-1:0]                               wr_chunk;
  logic         [ADJ_UNIT-1:0][ TBL_DATA_W-1:0]              wr_data;
  logic         [ADJ_UNIT-1:0][ECC_CHECK_W-1:0]              wr_check;
  logic                                                      wr_drop;
  logic         [         1:0]                               bank_lock;
  bank_param_t                                               wr_param_word;
  bank_param2_t                                              wr_param2_word;
  bank_param3_t                                              wr_param3_word;
  bank_param4_t                                              wr_param4_word;
  bank_param5_t                                              wr_param5_word;

  // READ PORTS
  logic         [         1:0]                               sched_rd;
  logic         [         1:0]                               dense_rd;
  logic         [         1:0]                               adj_rd;
  logic         [         1:0]                               sched_wr;
  logic         [         1:0]                               dense_wr;
  logic         [         1:0]                               adj_wr;
  logic                                                      sched_bank_r;
  logic                                                      dense_bank_r;
  logic                                                      adj_bank_r;
  logic         [         1:0][ SCHED_BITS-1:0]              sched_rdata;
  logic         [         1:0][      M_MAX-1:0]              dense_rdata;
  logic         [         1:0][   ADJ_BITS-1:0]              adj_rdata;
  logic         [ADJ_BITS-1:0]                               adj_wdata;
  mem_flag_t    [         1:0]                               sched_flag;
  mem_flag_t    [         1:0]                               dense_flag;
  mem_flag_t    [         1:0]                               adj_flag;

  // INJECTION
  logic         [         1:0]                               sched_flip;
  logic         [         1:0]                               dense_flip;
  logic         [         1:0]                               adj_flip;
  logic         [         1:0]                               sched_inject;
  logic         [         1:0]                               dense_inject;
  logic         [         1:0]                               adj_inject;

  // BANK STORAGE
  bank_param_t  [         1:0]                               param_r;
  bank_param2_t [         1:0]                               param2_r;
  bank_param3_t [         1:0]                               param3_r;
  bank_param4_t [         1:0]                               param4_r;
  bank_param5_t [         1:0]                               param5_r;
  alpha_sched_t [         1:0]                               alpha_r;
  logic         [         1:0][      N_MAX-1:0][PRIOR_W-1:0] prior_r;

  // TABLE PORT
  lbo_tbl_axi u_tbl_axi (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_port_rst_n (i_port_rst_n),
      .i_tbl_awvalid(i_tbl_awvalid),
      .o_tbl_awready(o_tbl_awready),
      .i_tbl_awid   (i_tbl_awid),
      .i_tbl_awaddr (i_tbl_awaddr),
      .i_tbl_awlen  (i_tbl_awlen),
      .i_tbl_awsize (i_tbl_awsize),
      .i_tbl_awburst(i_tbl_awburst),
      .i_tbl_wvalid (i_tbl_wvalid),
      .o_tbl_wready (o_tbl_wready),
      .i_tbl_wdata  (i_tbl_wdata),
      .i_tbl_wstrb  (i_tbl_wstrb),
      .i_tbl_wlast  (i_tbl_wlast),
      .o_tbl_bvalid (o_tbl_bvalid),
      .i_tbl_bready (i_tbl_bready),
      .o_tbl_bid    (o_tbl_bid),
      .o_tbl_bresp  (o_tbl_bresp),
      .i_bank_lock  (bank_lock),
      .o_wr_param   (wr_param),
      .o_wr_prior   (wr_prior),
      .o_wr_adj     (wr_adj),
      .o_wr_sched   (wr_sched),
      .o_wr_dense   (wr_dense),
      .o_wr_alpha   (wr_alpha),
      .o_wr_bank    (wr_bank),
      .o_wr_addr    (wr_addr),
      .o_wr_chunk   (wr_chunk),
      .o_wr_data    (wr_data),
      .o_wr_check   (wr_check),
      .i_wr_drop    (wr_drop)
  );

  // BANK SWITCH AND LOCKS
  lbo_bank_switch u_bank_switch (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_time_base       (i_time_base),
      .i_time_prev       (i_time_prev),
      .i_step_now        (i_step_now),
      .i_bank_valid_set  (i_bank_valid_set),
      .i_bank_valid_clr  (i_bank_valid_clr),
      .i_select_wr       (i_select_wr),
      .i_select_bank     (i_select_bank),
      .i_delay           (i_delay),
      .i_arm_req         (i_arm_req),
      .i_arm_boundary    (i_arm_boundary),
      .o_arm_ack         (o_arm_ack),
      .o_arm_ok          (o_arm_ok),
      .i_time_step       (i_time_step),
      .i_slot_busy       (i_slot_busy),
      .i_slot_bank       (i_slot_bank),
      .o_bank_valid      (o_bank_valid),
      .o_bank_lock       (bank_lock),
      .o_active_bank     (o_active_bank),
      .o_switch_pending  (o_switch_pending),
      .o_bind_split      (o_bind_split),
      .o_bind_old        (o_bind_old),
      .o_bind_new        (o_bind_new),
      .o_bind_boundary   (o_bind_boundary),
      .o_floor_valid     (o_floor_valid),
      .o_floor_boundary  (o_floor_boundary),
      .o_ev_switch_done  (o_ev_switch_done),
      .o_ev_switch_cancel(o_ev_switch_cancel)
  );

  assign o_bank_lock = bank_lock;

  // PARAM WORDS, ALPHA AND PRIOR FLOPS
  // Table contents survive reset, as the bank valid bits guard their use.
  // PARAM2, PARAM3 and PARAM4 are the exception and are cleared, so that
  // software which never writes them decodes as in the release before each.
  assign wr_param_word.n = NCNT_W'(wr_data[0][12:0]);
  assign wr_param_word.m = MCNT_W'(wr_data[0][25:16]);
  assign wr_param_word.sched_len = SLOT_W'(wr_data[0][38:32]);
  assign wr_param_word.alpha = wr_data[0][44:40];
  assign wr_param_word.iters = wr_data[0][53:48];
  assign wr_param_word.lambda = wr_data[0][60:56];
  assign wr_param2_word.erase = wr_data[0][0];
  assign wr_param2_word.asched = wr_data[0][1];
  assign wr_param2_word.erase_llr = wr_data[0][15:8];
  assign wr_param3_word.soft_syn = wr_data[0][0];
  assign wr_param3_word.osd_e = wr_data[0][1];
  assign wr_param3_word.order = wr_data[0][10:8];
  assign wr_param3_word.cluster = wr_data[0][2];
  assign wr_param3_word.layers = wr_data[0][14:12];
  assign wr_param3_word.window = wr_data[0][3];
  assign wr_param4_word = bank_param4_t'(wr_data[0][LAYER_BOUNDS*LAYER_BOUND_W-1:0]);
  assign wr_param5_word.nc = wr_data[0][NCNT_W-1:0];
  assign wr_param5_word.sh = wr_data[0][16+:MCNT_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      param2_r <= '0;
      param3_r <= '0;
      param4_r <= '0;
      for (int b = 0; b < 2; b++) begin
        param5_r[b].nc <= NCNT_W'(N_MAX);
        param5_r[b].sh <= '0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (wr_param && (wr_bank == b[0]) && (wr_addr == COL_W'(1))) begin
          param2_r[b] <= wr_param2_word;
        end
        if (wr_param && (wr_bank == b[0]) && (wr_addr == COL_W'(2))) begin
          param3_r[b] <= wr_param3_word;
        end
        if (wr_param && (wr_bank == b[0]) && (wr_addr == COL_W'(3))) begin
          param4_r[b] <= wr_param4_word;
        end
        if (wr_param && (wr_bank == b[0]) && (wr_addr == COL_W'(4))) begin
          param5_r[b] <= wr_param5_word;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < 2; b++) begin
      if (wr_param && (wr_bank == b[0]) && (wr_addr == '0)) begin
        param_r[b] <= wr_param_word;
      end
      for (int w = 0; w < ALPHA_WORDS; w++) begin
        if (wr_alpha && (wr_bank == b[0]) && (wr_addr == w[COL_W-1:0])) begin
          for (int k = 0; k < ALPHA_PER_WORD; k++) begin
            alpha_r[b][ALPHA_PER_WORD*w+k] <= wr_data[0][8*k+:ALPHA_W];
          end
        end
      end
      for (int w = 0; w < PRIOR_WORDS; w++) begin
        if (wr_prior && (wr_bank == b[0]) && (wr_addr == w[COL_W-1:0])) begin
          for (int k = 0; k < 8; k++) begin
            prior_r[b][8*w+k] <= wr_data[0][8*k+:PRIOR_W];
          end
        end
      end
    end
  end

  assign o_bank_param  = param_r;
  assign o_bank_prior  = prior_r;
  assign o_bank_param2 = param2_r;
  assign o_bank_param3 = param3_r;
  assign o_bank_param4 = param4_r;
  assign o_bank_param5 = param5_r;
  assign o_bank_alpha  = alpha_r;

  // RAM ACCESS
  // A read has priority over a write into the same RAM. The bank being read
  // is locked, so this only happens after a software fault, and the dropped
  // unit makes the burst answer SLVERR.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      sched_rd[b] = i_sched_rd_en && (i_sched_rd_bank == b[0]);
      dense_rd[b] = i_dense_rd_en && (i_dense_rd_bank == b[0]);
      adj_rd[b]   = i_adj_rd_en && (i_adj_rd_bank == b[0]);
      sched_wr[b] = wr_sched && (wr_bank == b[0]) && !sched_rd[b];
      dense_wr[b] = wr_dense && (wr_bank == b[0]) && !dense_rd[b];
      adj_wr[b]   = wr_adj && (wr_bank == b[0]) && !adj_rd[b];
    end
    for (int k = 0; k < ADJ_UNIT; k++) begin
      adj_wdata[k*ADJ_ENTRY_W+:ADJ_ENTRY_W] = wr_data[k][ADJ_ENTRY_W-1:0];
    end
  end

  assign wr_drop = (wr_sched && sched_rd[wr_bank])
                || (wr_dense && dense_rd[wr_bank])
                || (wr_adj && adj_rd[wr_bank]);

  // INJECTION TARGET
  // Only a stored write that covers the selected chunk takes the injection.
  // A schedule unit covers the four table words of its sub-RAM. The flips
  // ignore a read that drops the write, since the RAM then takes no write
  // data, so the read request does not fan out to every data bit. The used
  // pulse still leaves a dropped write out.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      sched_flip[b] = i_inject.armed && (i_inject.ram == RAM_SCHED) && (i_inject.bank == b[0])
          && wr_sched && (wr_bank == b[0])
          && ((i_inject.chunk >> SCHED_UNIT_W) == MEM_CHUNK_W'(wr_chunk));
      dense_flip[b] = i_inject.armed && (i_inject.ram == RAM_DENSE) && (i_inject.bank == b[0])
          && wr_dense && (wr_bank == b[0]) && (i_inject.chunk < MEM_CHUNK_W'(DENSE_UNIT));
      adj_flip[b] = i_inject.armed && (i_inject.ram == RAM_ADJ) && (i_inject.bank == b[0])
          && wr_adj && (wr_bank == b[0]) && (i_inject.chunk < MEM_CHUNK_W'(ADJ_UNIT));
      sched_inject[b] = sched_flip[b] && !sched_rd[b];
      dense_inject[b] = dense_flip[b] && !dense_rd[b];
      adj_inject[b] = adj_flip[b] && !adj_rd[b];
    end
  end

  // The used pulse leaves a cycle after the write, from a flop, to keep the read
  // requests and i_inject off a path to the register file. lbo_regs masks the
  // armed bit in that cycle.
  logic inject_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_used_r <= 1'b0;
    end else begin
      inject_used_r <= (|sched_inject) || (|dense_inject) || (|adj_inject);
    end
  end

  assign o_inject_used = inject_used_r;

  // BANK RAMS
  for (genvar b = 0; b < 2; b++) begin : g_bank

    mem_flag_t [SCHED_CHUNKS-1:0] chunk_flag;

    for (genvar c = 0; c < SCHED_CHUNKS; c++) begin : g_sched
      logic                    chunk_wr;
      logic [CHUNK_ADDR_W-1:0] chunk_addr;
      logic [  SCHED_UNIT-1:0] chunk_use;

      // Each sub-RAM selects its own address and write enable from its own
      // write, so the read request does not drive every macro pin of the bank
      // through one net.
      assign chunk_wr   = sched_wr[b] && (wr_chunk == c[CHUNK_W-1:0]);
      assign chunk_addr = chunk_wr ? CHUNK_ADDR_W'(wr_addr) : CHUNK_ADDR_W'(i_sched_rd_addr);

      // The tail of a slot past the used words counts nowhere.
      for (genvar j = 0; j < SCHED_UNIT; j++) begin : g_use
        if (c * SCHED_UNIT + j < SCHED_USED_WORDS) begin : g_used
          assign chunk_use[j] = i_sched_rd_use;
        end else begin : g_tail
          assign chunk_use[j] = 1'b0;
        end
      end

      lbo_ram_ecc #(
          .DEPTH  (CHUNK_DEPTH),
          .WIDTH  (CHUNK_BITS),
          .CHUNK_W(TBL_DATA_W)
      ) u_sched (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_ce        (sched_rd[b] || chunk_wr),
          .i_we        (chunk_wr),
          .i_addr      (chunk_addr),
          .i_wdata     (CHUNK_BITS'(wr_data[SCHED_UNIT-1:0])),
          .i_wcheck    (wr_check[SCHED_UNIT-1:0]),
          .i_flip_en   (sched_flip[b] && (wr_chunk == c[CHUNK_W-1:0])),
          .i_flip_chunk(MEM_CHUNK_W'(i_inject.chunk[SCHED_UNIT_W-1:0])),
          .i_flip_bit0 (i_inject.bit0),
          .i_flip_bit1 (i_inject.bit1),
          .i_flip_two  (i_inject.two),
          .i_use       (chunk_use),
          .o_rdata     (sched_rdata[b][c*CHUNK_BITS+:CHUNK_BITS]),
          .o_flag      (chunk_flag[c])
      );
    end

    // Flags of the sub-RAMs become flags of the slot, numbered by table word.
    always_comb begin
      sched_flag[b] = '0;
      for (int c = SCHED_CHUNKS - 1; c >= 0; c--) begin
        if (chunk_flag[c].ce.valid) begin
          sched_flag[b].ce = chunk_flag[c].ce;
          sched_flag[b].ce.chunk = MEM_CHUNK_W'(c * SCHED_UNIT) + chunk_flag[c].ce.chunk;
        end
        if (chunk_flag[c].ue.valid) begin
          sched_flag[b].ue = chunk_flag[c].ue;
          sched_flag[b].ue.chunk = MEM_CHUNK_W'(c * SCHED_UNIT) + chunk_flag[c].ue.chunk;
        end
      end
    end

    lbo_ram_ecc #(
        .DEPTH  (N_MAX),
        .WIDTH  (M_MAX),
        .CHUNK_W(TBL_DATA_W)
    ) u_dense (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ce        (dense_rd[b] || dense_wr[b]),
        .i_we        (!dense_rd[b]),
        .i_addr      (dense_rd[b] ? i_dense_rd_addr : wr_addr),
        .i_wdata     (M_MAX'(wr_data[DENSE_UNIT-1:0])),
        .i_wcheck    (wr_check[DENSE_UNIT-1:0]),
        .i_flip_en   (dense_flip[b]),
        .i_flip_chunk(i_inject.chunk),
        .i_flip_bit0 (i_inject.bit0),
        .i_flip_bit1 (i_inject.bit1),
        .i_flip_two  (i_inject.two),
        .i_use       (i_dense_rd_use),
        .o_rdata     (dense_rdata[b]),
        .o_flag      (dense_flag[b])
    );

    lbo_ram_ecc #(
        .DEPTH  (ADJ_DEPTH),
        .WIDTH  (ADJ_BITS),
        .CHUNK_W(ADJ_ENTRY_W)
    ) u_adj (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ce        (adj_rd[b] || adj_wr[b]),
        .i_we        (!adj_rd[b]),
        .i_addr      (adj_rd[b] ? i_adj_rd_addr : ADJ_ADDR_W'(wr_addr)),
        .i_wdata     (adj_wdata),
        .i_wcheck    (wr_check),
        .i_flip_en   (adj_flip[b]),
        .i_flip_chunk(i_inject.chunk),
        .i_flip_bit0 (i_inject.bit0),
        .i_flip_bit1 (i_inject.bit1),
        .i_flip_two  (i_inject.two),
        .i_use       (i_adj_rd_use),
        .o_rdata     (adj_rdata[b]),
        .o_flag      (adj_flag[b])
    );
  end

  // READ DATA
  // Data and flags arrive two cycles after the read. The bank select follows
  // them and changes only with new data, so the output holds as the RAM does.
  logic sched_rd_r;
  logic dense_rd_r;
  logic adj_rd_r;
  logic sched_bank_rd_r;
  logic dense_bank_rd_r;
  logic adj_bank_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_rd_r      <= 1'b0;
      dense_rd_r      <= 1'b0;
      adj_rd_r        <= 1'b0;
      sched_bank_rd_r <= 1'b0;
      dense_bank_rd_r <= 1'b0;
      adj_bank_rd_r   <= 1'b0;
      sched_bank_r    <= 1'b0;
      dense_bank_r    <= 1'b0;
      adj_bank_r      <= 1'b0;
    end else begin
      sched_rd_r <= i_sched_rd_en;
      dense_rd_r <= i_dense_rd_en;
      adj_rd_r   <= i_adj_rd_en;
      if (i_sched_rd_en) begin
        sched_bank_rd_r <= i_sched_rd_bank;
      end
      if (i_dense_rd_en) begin
        dense_bank_rd_r <= i_dense_rd_bank;
      end
      if (i_adj_rd_en) begin
        adj_bank_rd_r <= i_adj_rd_bank;
      end
      if (sched_rd_r) begin
        sched_bank_r <= sched_bank_rd_r;
      end
      if (dense_rd_r) begin
        dense_bank_r <= dense_bank_rd_r;
      end
      if (adj_rd_r) begin
        adj_bank_r <= adj_bank_rd_r;
      end
    end
  end

  assign o_sched_rd_data = sched_rdata[sched_bank_r];
  assign o_dense_rd_data = dense_rdata[dense_bank_r];
  assign o_adj_rd_data   = adj_rdata[adj_bank_r];

  // A flag is zero outside its read's data cycle, so the banks merge by OR.
  assign o_sched_rd_flag = sched_flag[0] | sched_flag[1];
  assign o_dense_rd_flag = dense_flag[0] | dense_flag[1];
  assign o_adj_rd_flag   = adj_flag[0] | adj_flag[1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_sched_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_sched && sched_rd[wr_bank]))
  else $error("schedule RAM written and read in one cycle");
  a_dense_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_dense && dense_rd[wr_bank]))
  else $error("dense RAM written and read in one cycle");
  a_adj_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wr_adj && adj_rd[wr_bank]))
  else $error("adjacency RAM written and read in one cycle");
  a_sched_read_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sched_rd_en |-> bank_lock[i_sched_rd_bank])
  else $error("schedule read from an unlocked bank");
  a_dense_read_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_dense_rd_en |-> bank_lock[i_dense_rd_bank])
  else $error("dense read from an unlocked bank");
  a_adj_read_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_adj_rd_en |-> bank_lock[i_adj_rd_bank])
  else $error("adjacency read from an unlocked bank");
  a_sched_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sched_rd_en |-> (i_sched_rd_addr < SLOT_LIMIT))
  else $error("schedule slot out of range");
  a_param2_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (param2_r == '0))
  else $error("PARAM2 not cleared by reset");
  a_param3_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (param3_r == '0))
  else $error("PARAM3 not cleared by reset");
  a_param3_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (param3_r[0].order <= ORDER_W'(ORDER_MAX)) && (param3_r[1].order <= ORDER_W'(ORDER_MAX)))
  else $error("bank holds a PARAM3 ORDER above its limit");
  a_param3_modes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(param3_r[0].cluster && param3_r[0].osd_e) && !(param3_r[1].cluster && param3_r[1].osd_e))
  else $error("bank holds a PARAM3 with both CLUSTER and OSD_E");
  a_param3_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(param3_r[0].soft_syn && param3_r[0].window) && !(param3_r[1].soft_syn && param3_r[1].window))
  else $error("bank holds a PARAM3 with both SOFT and WINDOW");
  a_param4_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (param4_r == '0))
  else $error("PARAM4 not cleared by reset");

  function automatic logic bounds_rising(input bank_param4_t bounds);
    bounds_rising = 1'b1;
    for (int g = 1; g < LAYER_BOUNDS; g++) begin
      if (bounds[g] < bounds[g-1]) begin
        bounds_rising = 1'b0;
      end
    end
  endfunction

  a_param4_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bounds_rising(
      param4_r[0]
  ) && bounds_rising(
      param4_r[1]
  ))
  else $error("bank holds a PARAM4 with a decreasing boundary");
  a_param5_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> (param5_r[0].nc == NCNT_W'(N_MAX))
    && (param5_r[1].nc == NCNT_W'(N_MAX)) && (param5_r[0].sh == '0) && (param5_r[1].sh == '0))
  else $error("PARAM5 not set to NC = N_MAX and SH = 0 by reset");

  function automatic logic window_fields_ok(input bank_param5_t fields);
    return (fields.nc != '0) && (fields.nc <= NCNT_W'(N_MAX)) && (fields.sh <= MCNT_W'(M_MAX));
  endfunction

  a_param5_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_fields_ok(
      param5_r[0]
  ) && window_fields_ok(
      param5_r[1]
  ))
  else $error("bank holds a PARAM5 with NC of 0 or above N_MAX, or SH above M_MAX");
  a_inject_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sched_inject, dense_inject, adj_inject}
  ))
  else $error("injection applied to two writes in one cycle");
  a_inject_stored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (|{sched_inject, dense_inject, adj_inject}) |-> !wr_drop)
  else $error("injection applied to a dropped write");
`endif

endmodule
