// H.e check of released corrections, in release order.
module lbo_he_check
  import lbo_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_send_done,
    input  logic         [SLOT_IDX_W-1:0]                  i_send_slot,
    input  slot_rec_t    [     SLOTS-1:0]                  i_rec,
    input  bank_param_t  [           1:0]                  i_bank_param,
    input  bank_param5_t [           1:0]                  i_bank_param5,
    input  logic         [     SLOTS-1:0][      N_MAX-1:0] i_buffer,
    output logic                                           o_adj_rd_en,
    output logic                                           o_adj_rd_bank,
    output logic         [     COL_W-4:0]                  o_adj_rd_addr,
    output logic         [           7:0]                  o_adj_rd_use,
    input  logic         [           7:0][ADJ_ENTRY_W-1:0] i_adj_rd_data,
    input  mem_flag_t                                      i_adj_rd_flag,
    output logic                                           o_free_valid,
    output logic         [SLOT_IDX_W-1:0]                  o_free_slot,
    output logic                                           o_ev_he_error,
    output logic                                           o_ev_he_fallback,
    output logic                                           o_mem_ev,
    output logic         [SLOT_IDX_W-1:0]                  o_mem_slot,
    output mem_flag_t                                      o_mem_flag,
    output logic                                           o_carry_valid,
    output logic                                           o_carry_void,
    output logic         [SLOT_IDX_W-1:0]                  o_carry_slot,
    output logic         [     M_MAX-1:0]                  o_carry_he
);

  // LOCAL SIZES
  localparam int CHECK_COLS = 8;  // columns per ADJ read
  localparam int CHECK_SHIFT = $clog2(CHECK_COLS);
  localparam int CHECK_WORD_W = COL_W - CHECK_SHIFT;
  localparam int CHECK_WORDS_MAX = N_MAX / CHECK_COLS;
  localparam int CHECK_CNT_W = $clog2(CHECK_WORDS_MAX + HE_FILL + 1);
  localparam int ADJ_ROW_W = ADJ_FIELD_W - 1;
  localparam int DIFF_GROUP_W = 16;
  localparam int DIFF_GROUPS = M_MAX / DIFF_GROUP_W;

  // Check pipeline, counted from the cycle after Q: RAM decode, read data,
  // row decode, accumulate, group compare, final compare, end.
  localparam int CHECK_TAIL_CMP = 4;
  localparam int CHECK_TAIL_OR = 5;
  localparam int CHECK_TAIL_END = HE_FILL - 1;

  typedef struct packed {
    logic                 valid;
    logic [ADJ_ROW_W-1:0] row;
  } adj_field_t;

  function automatic logic [CHECK_WORD_W:0] word_count(input logic [NCNT_W-1:0] n);
    logic [NCNT_W:0] padded;
    padded = {1'b0, n} + (NCNT_W + 1)'(CHECK_COLS - 1);
    return (CHECK_WORD_W + 1)'(padded >> CHECK_SHIFT);
  endfunction

  function automatic logic [NCNT_W-1:0] commit_cols(input logic [NCNT_W-1:0] nc,
                                                    input logic [NCNT_W-1:0] n);
    return (nc < n) ? nc : n;
  endfunction

  // CHECK QUEUE
  // One release at most waits while a check runs: a third job needs a free
  // slot, and a slot frees only when its check ends. The queue keeps the
  // job's bank, N and NC', so the first read's use mask needs no record
  // select. A window job waits in the queue until it has taken K.
  logic                  queue_valid_r;
  logic                  queue_valid_nxt;
  logic [SLOT_IDX_W-1:0] queue_slot_r;
  logic [SLOT_IDX_W-1:0] queue_slot_nxt;
  logic                  queue_bank_r;
  logic [    NCNT_W-1:0] queue_n_r;
  logic [    NCNT_W-1:0] queue_nc_r;
  logic                  check_start;

  always_comb begin
    queue_valid_nxt = queue_valid_r && !check_start;
    queue_slot_nxt  = queue_slot_r;
    if (i_send_done) begin
      queue_valid_nxt = 1'b1;
      queue_slot_nxt  = i_send_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_valid_r <= '0;
      queue_slot_r  <= '0;
    end else begin
      queue_valid_r <= queue_valid_nxt;
      queue_slot_r  <= queue_slot_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_send_done) begin
      queue_bank_r <= i_rec[i_send_slot].bank;
      queue_n_r <= i_bank_param[i_rec[i_send_slot].bank].n;
      queue_nc_r <= commit_cols(
          i_bank_param5[i_rec[i_send_slot].bank].nc, i_bank_param[i_rec[i_send_slot].bank].n
      );
    end
  end

  // CHECK SEQUENCE
  logic                         check_active_r;
  logic                         check_active_nxt;
  logic      [  SLOT_IDX_W-1:0] check_slot_r;
  logic      [  SLOT_IDX_W-1:0] check_slot;
  logic                         check_bank_r;
  logic                         check_bank;
  logic      [      NCNT_W-1:0] check_n_r;
  logic      [      NCNT_W-1:0] check_nc_r;
  logic      [      NCNT_W-1:0] check_nc;
  logic      [ CHECK_CNT_W-1:0] check_cnt_r;
  logic      [ CHECK_CNT_W-1:0] check_cnt_nxt;
  logic      [ CHECK_CNT_W-1:0] check_words_r;
  logic      [ CHECK_CNT_W-1:0] check_words;
  logic      [       M_MAX-1:0] check_rows_r;
  logic      [       M_MAX-1:0] check_rows;
  logic      [      NCNT_W-1:0] check_n;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_rec_t                    check_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         check_issue;
  logic      [CHECK_WORD_W-1:0] check_word;
  logic                         check_cmp;
  logic                         check_or;
  logic                         check_end;
  logic      [  CHECK_COLS-1:0] check_commit;  // column below NC'

  assign check_start = !check_active_r && queue_valid_r && i_rec[queue_slot_r].taken;
  assign check_slot  = check_start ? queue_slot_r : check_slot_r;
  assign check_rec   = i_rec[check_slot];
  assign check_bank  = check_start ? queue_bank_r : check_bank_r;
  assign check_n     = check_start ? queue_n_r : check_n_r;
  assign check_nc    = check_start ? queue_nc_r : check_nc_r;

  always_comb begin
    logic [MCNT_W-1:0] m;
    check_words = CHECK_CNT_W'(word_count(check_n));
    m           = i_bank_param[check_bank].m;
    for (int r = 0; r < M_MAX; r++) check_rows[r] = (MCNT_W'(r) < m);
  end

  always_comb begin
    check_issue = check_start || (check_active_r && (check_cnt_r < check_words_r));
    check_word = check_start ? '0 : CHECK_WORD_W'(check_cnt_r);
    check_cmp = check_active_r && (check_cnt_r == check_words_r + CHECK_CNT_W'(CHECK_TAIL_CMP));
    check_or = check_active_r && (check_cnt_r == check_words_r + CHECK_CNT_W'(CHECK_TAIL_OR));
    check_end = check_active_r && (check_cnt_r == check_words_r + CHECK_CNT_W'(CHECK_TAIL_END));

    check_active_nxt = check_active_r;
    check_cnt_nxt = check_cnt_r + 1'b1;
    if (check_start) begin
      check_active_nxt = 1'b1;
      check_cnt_nxt    = CHECK_CNT_W'(1);
    end else if (check_end) begin
      check_active_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_active_r <= 1'b0;
      check_slot_r   <= '0;
      check_cnt_r    <= '0;
      check_words_r  <= '0;
    end else begin
      check_active_r <= check_active_nxt;
      check_cnt_r    <= check_cnt_nxt;
      if (check_start) begin
        check_slot_r  <= queue_slot_r;
        check_words_r <= check_words;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (check_start) begin
      check_rows_r <= check_rows;
      check_bank_r <= queue_bank_r;
      check_n_r    <= queue_n_r;
      check_nc_r   <= queue_nc_r;
    end
  end

  assign o_adj_rd_en   = check_issue;
  assign o_adj_rd_bank = check_bank;
  assign o_adj_rd_addr = check_word;

  always_comb begin
    for (int k = 0; k < CHECK_COLS; k++) begin
      o_adj_rd_use[k] = check_issue && ({1'b0, check_word, CHECK_SHIFT'(k)} < check_n);
      check_commit[k] = ({1'b0, check_word, CHECK_SHIFT'(k)} < check_nc);
    end
  end

  // CHECK DATAPATH
  // The RAM decodes its read in the cycle after the issue, so read data and
  // flags arrive two cycles after it. H e_C, over the columns below NC', is
  // summed beside H e from the same column rows.
  logic                                    fetch_valid_r;
  logic [ CHECK_COLS-1:0]                  fetch_bits_r;
  logic [ CHECK_COLS-1:0]                  fetch_commit_r;
  logic                                    read_valid_r;
  logic [ CHECK_COLS-1:0]                  read_bits_r;
  logic [ CHECK_COLS-1:0]                  read_commit_r;
  logic                                    decode_valid_r;
  logic [ CHECK_COLS-1:0]                  decode_bits_r;
  logic [ CHECK_COLS-1:0]                  decode_commit_r;
  logic [ CHECK_COLS-1:0][      M_MAX-1:0] column_rows;
  logic [ CHECK_COLS-1:0][ADJ_ENTRY_W-1:0] decode_adj_r;
  logic                                    accum_valid_r;
  logic [      M_MAX-1:0]                  accum_rows_r;
  logic [      M_MAX-1:0]                  decode_rows;
  logic [      M_MAX-1:0]                  partial_rows_r;
  logic [      M_MAX-1:0]                  commit_rows;
  logic [      M_MAX-1:0]                  partial_commit_r;
  logic [      M_MAX-1:0]                  accum_commit_r;
  logic [      M_MAX-1:0]                  syndrome_r;
  logic [      M_MAX-1:0]                  difference;
  logic [DIFF_GROUPS-1:0]                  diff_group_r;
  logic [ CHECK_COLS-1:0]                  check_bits;
  logic                                    mismatch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r  <= 1'b0;
      read_valid_r   <= 1'b0;
      decode_valid_r <= 1'b0;
      accum_valid_r  <= 1'b0;
    end else begin
      fetch_valid_r  <= check_issue;
      read_valid_r   <= fetch_valid_r;
      decode_valid_r <= read_valid_r;
      accum_valid_r  <= decode_valid_r;
    end
  end

  always_comb begin
    for (int j = 0; j < CHECK_COLS; j++) begin
      column_rows[j] = '0;
      for (int f = 0; f < COL_WEIGHT_MAX; f++) begin
        adj_field_t field;
        field = decode_adj_r[j][f*ADJ_FIELD_W+:ADJ_FIELD_W];
        for (int r = 0; r < M_MAX; r++) begin
          if (field.valid && (field.row == ADJ_ROW_W'(r))) begin
            column_rows[j][r] = !column_rows[j][r];
          end
        end
      end
    end

    decode_rows = '0;
    commit_rows = '0;
    for (int j = 0; j < CHECK_COLS; j++) begin
      if (decode_bits_r[j]) decode_rows = decode_rows ^ column_rows[j];
      if (decode_commit_r[j]) commit_rows = commit_rows ^ column_rows[j];
    end
  end

  assign difference = (accum_rows_r ^ syndrome_r) & check_rows_r;
  assign check_bits = i_buffer[check_slot][check_word*CHECK_COLS+:CHECK_COLS];

  always_ff @(posedge i_clk) begin
    if (check_issue) begin
      fetch_bits_r   <= check_bits;
      fetch_commit_r <= check_bits & check_commit;
    end
    if (fetch_valid_r) begin
      read_bits_r   <= fetch_bits_r;
      read_commit_r <= fetch_commit_r;
    end
    if (read_valid_r) begin
      decode_bits_r   <= read_bits_r;
      decode_commit_r <= read_commit_r;
      decode_adj_r    <= i_adj_rd_data;
    end
    if (decode_valid_r) begin
      partial_rows_r   <= decode_rows;
      partial_commit_r <= commit_rows;
    end
    if (check_start) begin
      accum_rows_r   <= '0;
      accum_commit_r <= '0;
      syndrome_r     <= check_rec.syndrome ^ check_rec.flips;
    end else if (accum_valid_r) begin
      accum_rows_r   <= accum_rows_r ^ partial_rows_r;
      accum_commit_r <= accum_commit_r ^ partial_commit_r;
    end
    if (check_cmp) begin
      for (int g = 0; g < DIFF_GROUPS; g++) begin
        diff_group_r[g] <= |difference[g*DIFF_GROUP_W+:DIFF_GROUP_W];
      end
    end
    if (check_or) mismatch_r <= |diff_group_r;
  end

  // CHECK MEMORY FLAGS
  // The first CE and the first UE of the check are kept in read order.
  mem_flag_t check_flag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || check_start) begin
      check_flag_r <= '0;
    end else if (read_valid_r) begin
      if (!check_flag_r.ce.valid) check_flag_r.ce <= i_adj_rd_flag.ce;
      if (!check_flag_r.ue.valid) check_flag_r.ue <= i_adj_rd_flag.ue;
    end
  end

  // CHECK RESULT
  // A UE voids the check, so it counts no mismatch.
  assign o_free_valid = check_end;
  assign o_free_slot = check_slot_r;
  assign o_ev_he_error    = check_end && mismatch_r && !check_flag_r.ue.valid
      && (check_rec.status < ST_BP_HD);
  assign o_ev_he_fallback = check_end && mismatch_r && !check_flag_r.ue.valid
      && (check_rec.status >= ST_BP_HD);
  assign o_mem_ev = check_end && (check_flag_r.ce.valid || check_flag_r.ue.valid);
  assign o_mem_slot = check_slot_r;
  assign o_mem_flag = check_flag_r;

  // CARRY UPDATE
  // A window job's check end updates K, or voids it when a UE hit the check.
  assign o_carry_valid = check_end && check_rec.window && !check_flag_r.ue.valid;
  assign o_carry_void = check_end && check_rec.window && check_flag_r.ue.valid;
  assign o_carry_slot = check_slot_r;
  assign o_carry_he = accum_commit_r & check_rows_r;


  // ASSERTIONS
`ifndef SYNTHESIS
  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_send_done |-> !queue_valid_r || check_start)
  else $error("check queue overflow");
  a_free_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_free_valid |=> !o_free_valid)
  else $error("free longer than one cycle");
  a_flag_in_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_adj_rd_flag.ce.valid || i_adj_rd_flag.ue.valid) |-> read_valid_r)
  else $error("adjacency flag outside the read data cycle");
  a_mem_ev_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_ev |-> o_free_valid)
  else $error("H.e check act outside the end of a check");
  a_void_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_ev && o_mem_flag.ue.valid) |-> !(o_ev_he_error || o_ev_he_fallback))
  else $error("mismatch counted for a check with a UE");
  a_use_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_adj_rd_use) |-> o_adj_rd_en)
  else $error("adjacency use mask without a read");
  a_check_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_start |-> (i_rec[queue_slot_r].busy && i_rec[queue_slot_r].taken))
  else $error("check started before the job took the carry");
  a_carry_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_carry_valid || o_carry_void) |-> (o_free_valid && !(o_carry_valid && o_carry_void)))
  else $error("carry update outside the end of a check");
  a_carry_window_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_free_valid && !i_rec[o_free_slot].window) |-> !(o_carry_valid || o_carry_void))
  else $error("carry update at the check end of a job on a plain bank");
  a_commit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    check_issue |-> ((check_commit & ~o_adj_rd_use) == '0))
  else $error("commit column at or above N");
`endif

endmodule
