// OSD-0 extraction, pivot map, column store and lambda buffer.
module lbo_osd0
  import lbo_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_start,
    input  logic                                           i_abort,
    input  logic          [    OSD_CNT_W-1:0]              i_n,
    input  logic                                           i_retire_valid,
    input  logic                                           i_retire_pivot,
    input  logic          [        ROW_W-1:0]              i_retire_row,
    input  logic          [        M_MAX-1:0]              i_retire_row_oh,
    input  logic          [        M_MAX-1:0]              i_retire_col,
    input  logic          [        COL_W-1:0]              i_retire_idx,
    input  logic          [      PRIOR_W-1:0]              i_retire_prior,
    input  logic                                           i_finish,
    input  logic          [        M_MAX-1:0]              i_pivot_rows,
    input  logic          [       MCNT_W-1:0]              i_rank,
    input  logic          [        M_MAX-1:0]              i_syndrome,
    output logic                                           o_map_wr,
    output logic          [        COL_W-1:0]              o_map_col,
    output map_entry_t                                     o_map_entry,
    output logic                                           o_ready,
    output logic          [       MCNT_W-1:0]              o_rank,
    output logic                                           o_inconsistent,
    output logic          [        M_MAX-1:0]              o_sol0,
    output logic          [    OSD_CNT_W-1:0]              o_nonpivots,
    output logic          [        M_MAX-1:0][DELTA_W-1:0] o_delta,
    input  logic                                           i_cstore_rd_en,
    input  logic          [    OSD_COL_W-4:0]              i_cstore_rd_addr,
    input  logic          [CSTORE_CHUNKS-1:0]              i_cstore_rd_use,
    output cstore_entry_t [   EVALUATORS-1:0]              o_cstore_rd_data,
    output mem_flag_t                                      o_cstore_rd_flag,
    output cstore_entry_t [   LAMBDA_MAX-1:0]              o_lbuf,
    // The column store is not banked, so the injection's bank is ignored.
    // verilator lint_off UNUSEDSIGNAL
    input  mem_inject_t                                    i_inject,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                           o_inject_used
);

  localparam int WORD_ENTRIES = EVALUATORS;
  localparam int ENTRY_SEL_W = $clog2(WORD_ENTRIES);
  localparam int CSTORE_DEPTH = N_OSD / WORD_ENTRIES;
  localparam int CSTORE_ADDR_W = OSD_COL_W - ENTRY_SEL_W;
  localparam int CHECK_W = CSTORE_CHUNKS * ECC_CHECK_W;
  localparam int READY_LAT = 2;
  localparam logic [OSD_CNT_W-1:0] LBUF_END = OSD_CNT_W'(LAMBDA_MAX);

  typedef cstore_entry_t [WORD_ENTRIES-1:0] cstore_word_t;

  // PIVOT MAP
  assign o_map_wr          = i_retire_valid;
  assign o_map_col         = i_retire_idx;
  assign o_map_entry.pivot = i_retire_pivot;
  assign o_map_entry.row   = i_retire_pivot ? i_retire_row : '0;

  // NON-PIVOT COLUMNS
  cstore_entry_t                     retire_entry;
  logic                              take_nonpivot;
  logic          [    OSD_CNT_W-1:0] nonpivot_cnt_r;
  cstore_word_t                      pack_r;
  logic                              word_full_r;
  logic          [CSTORE_ADDR_W-1:0] word_addr_r;
  cstore_entry_t [   LAMBDA_MAX-1:0] lbuf_r;

  assign retire_entry.col    = i_retire_col;
  assign retire_entry.idx    = i_retire_idx;
  assign retire_entry.weight = i_retire_prior;
  assign take_nonpivot       = i_retire_valid && !i_retire_pivot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      nonpivot_cnt_r <= '0;
    end else if (take_nonpivot) begin
      nonpivot_cnt_r <= nonpivot_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_nonpivot) begin
      pack_r[nonpivot_cnt_r[ENTRY_SEL_W-1:0]] <= retire_entry;
      word_addr_r                             <= nonpivot_cnt_r[OSD_COL_W-1:ENTRY_SEL_W];
    end
  end

  // A word is written in the cycle after its eighth entry, and a part word at
  // the finish. A full word written at the finish leaves no part word behind,
  // so the two writes never meet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      word_full_r <= 1'b0;
    end else begin
      word_full_r <= take_nonpivot && &nonpivot_cnt_r[ENTRY_SEL_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      lbuf_r <= '0;
    end else if (take_nonpivot && nonpivot_cnt_r < LBUF_END) begin
      lbuf_r[nonpivot_cnt_r[$clog2(LAMBDA_MAX)-1:0]] <= retire_entry;
    end
  end

  // COLUMN STORE
  // A part word is written with its dead entries zeroed, so that the stored
  // word and its check bits depend on the job alone and never on what the
  // packing register held before.
  logic                             flush_part;
  logic                             write_req;
  logic                             cstore_we;
  logic                             cstore_ce;
  logic         [CSTORE_ADDR_W-1:0] cstore_addr;
  cstore_word_t                     cstore_wdata;
  logic         [      CHECK_W-1:0] cstore_wcheck;
  logic         [CSTORE_WORD_W-1:0] cstore_rdata;
  logic                             flip_req;
  logic                             inject;

  // The abort gates only the write enable. The address select and the flip
  // take the request without it, which keeps the abort port off the RAM's
  // address and data pins. A write never meets a read, so the select holds.
  assign flush_part  = i_finish && nonpivot_cnt_r[ENTRY_SEL_W-1:0] != '0;
  assign write_req   = word_full_r || flush_part;
  assign cstore_we   = write_req && !i_abort;
  assign cstore_ce   = cstore_we || i_cstore_rd_en;
  assign cstore_addr = write_req ? word_addr_r : i_cstore_rd_addr;

  always_comb begin
    for (int e = 0; e < WORD_ENTRIES; e++) begin
      if (word_full_r || ENTRY_SEL_W'(e) < nonpivot_cnt_r[ENTRY_SEL_W-1:0]) begin
        cstore_wdata[e] = pack_r[e];
      end else begin
        cstore_wdata[e] = '0;
      end
    end
  end

  lbo_ecc_enc #(
      .WIDTH  (CSTORE_WORD_W),
      .CHUNK_W(ECC_DATA_W)
  ) u_cstore_enc (
      .i_data (CSTORE_WORD_W'(cstore_wdata)),
      .o_check(cstore_wcheck)
  );

  // INJECTION
  // Every column store write covers the whole word, so any chunk of the word
  // takes the flip. The first word written after the arm uses it up.
  assign flip_req = write_req && i_inject.armed && i_inject.ram == RAM_CSTORE
      && i_inject.chunk < MEM_CHUNK_W'(CSTORE_CHUNKS);
  assign inject = flip_req && !i_abort;

  lbo_ram_ecc #(
      .DEPTH  (CSTORE_DEPTH),
      .WIDTH  (CSTORE_WORD_W),
      .CHUNK_W(ECC_DATA_W)
  ) u_cstore (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ce        (cstore_ce),
      .i_we        (cstore_we),
      .i_addr      (cstore_addr),
      .i_wdata     (CSTORE_WORD_W'(cstore_wdata)),
      .i_wcheck    (cstore_wcheck),
      .i_flip_en   (flip_req),
      .i_flip_chunk(i_inject.chunk),
      .i_flip_bit0 (i_inject.bit0),
      .i_flip_bit1 (i_inject.bit1),
      .i_flip_two  (i_inject.two),
      .i_use       (i_cstore_rd_use),
      .o_rdata     (cstore_rdata),
      .o_flag      (o_cstore_rd_flag)
  );

  assign o_cstore_rd_data = cstore_word_t'(cstore_rdata);
  assign o_lbuf           = lbuf_r;

  // The used pulse leaves from a flop a cycle after the write, as the code
  // store's does, and lbo_regs masks the armed bit in that cycle.
  logic inject_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_used_r <= 1'b0;
    end else begin
      inject_used_r <= inject;
    end
  end

  assign o_inject_used = inject_used_r;

  // PRIOR OF EACH PIVOT ROW
  logic [M_MAX-1:0][PRIOR_W-1:0] row_prior_r;

  always_ff @(posedge i_clk) begin
    if (i_retire_valid && i_retire_pivot) begin
      for (int row = 0; row < M_MAX; row++) begin
        if (i_retire_row_oh[row]) row_prior_r[row] <= i_retire_prior;
      end
    end
  end

  // SOLUTION, CONSISTENCY AND DELTAS
  logic [READY_LAT-1:0]              ready_pipe_r;
  logic                              ready_r;
  logic [    M_MAX-1:0]              sol0_r;
  logic                              inconsistent_r;
  logic [   MCNT_W-1:0]              rank_r;
  logic [OSD_CNT_W-1:0]              nonpivots_r;
  logic [    M_MAX-1:0][DELTA_W-1:0] delta_r;

  always_ff @(posedge i_clk) begin
    if (i_finish) begin
      sol0_r         <= i_syndrome & i_pivot_rows;
      inconsistent_r <= |(i_syndrome & ~i_pivot_rows);
      rank_r         <= i_rank;
      nonpivots_r    <= i_n - OSD_CNT_W'(i_rank);
      for (int row = 0; row < M_MAX; row++) begin
        if (!i_pivot_rows[row]) begin
          delta_r[row] <= '0;
        end else if (i_syndrome[row]) begin
          delta_r[row] <= unsigned'(-DELTA_W'($signed(row_prior_r[row])));
        end else begin
          delta_r[row] <= unsigned'(DELTA_W'($signed(row_prior_r[row])));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      ready_pipe_r <= '0;
      ready_r      <= 1'b0;
    end else begin
      ready_pipe_r <= {ready_pipe_r[READY_LAT-2:0], i_finish};
      if (ready_pipe_r[READY_LAT-1]) ready_r <= 1'b1;
    end
  end

  assign o_ready        = ready_r;
  assign o_rank         = rank_r;
  assign o_inconsistent = inconsistent_r;
  assign o_sol0         = sol0_r;
  assign o_nonpivots    = nonpivots_r;
  assign o_delta        = delta_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_retire_row_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_retire_valid && i_retire_pivot |-> $onehot(
      i_retire_row_oh
  ))
  else $error("pivot retire without a one-hot row");

  a_nonpivot_on_pivot_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_nonpivot |-> (i_retire_col & ~i_pivot_rows) == '0)
  else $error("non-pivot column has a one off the pivot rows");

  a_no_retire_at_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_finish |-> !i_retire_valid && !(word_full_r && flush_part))
  else $error("column retired during the finish");

  a_cstore_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(write_req && i_cstore_rd_en))
  else $error("column store read during a write");

  a_read_use_only_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_cstore_rd_en |-> i_cstore_rd_use == '0)
  else $error("column store use mask without a read");

  a_inject_on_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inject |-> cstore_we && i_inject.armed)
  else $error("injection used without a column store write");

  logic [CSTORE_ADDR_W:0] next_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      next_word <= '0;
    end else if (cstore_we) begin
      next_word <= next_word + 1'b1;
    end
  end

  a_words_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cstore_we |-> {1'b0, cstore_addr} == next_word)
  else $error("column store word written out of order");

  // Nothing of an aborted job is taken or written from the cycle after the
  // abort up to and including the next start, which can be that cycle.
  logic aborted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      aborted_r <= 1'b0;
    end else if (i_abort) begin
      aborted_r <= 1'b1;
    end
  end

  a_quiet_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aborted_r |-> !i_retire_valid && !word_full_r && !cstore_we && !inject && !inject_used_r)
  else $error("retire, column store write or injection after an abort");

  a_nonpivot_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_finish |-> nonpivot_cnt_r == i_n - OSD_CNT_W'(i_rank))
  else $error("non-pivot count differs from N minus rank");
`endif

endmodule
