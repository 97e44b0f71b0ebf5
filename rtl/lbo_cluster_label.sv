// Cluster labeller of the OSD region, one sorted column per cycle behind the elimination.
module lbo_cluster_label
  import lbo_pkg::*;
(
    input  logic                                        i_clk,
    input  logic                                        i_rst_n,
    input  logic                                        i_start,
    input  logic                                        i_abort,
    input  logic                                        i_enable,
    input  logic                                        i_retire_valid,
    input  logic                                        i_retire_pivot,
    input  logic                                        i_in_span,
    output logic                                        o_rd_issue,
    output logic        [   OSD_COL_W-1:0]              o_rd_pos,
    input  mem_flag_t                                   i_rd_flag,
    input  logic        [       M_MAX-1:0]              i_col,
    output logic                                        o_done,
    output mem_flag_t                                   o_flag,
    output logic        [   OSD_CNT_W-1:0]              o_region_np,
    output logic        [       N_OSD-1:0][CLUSTER_ID_W-1:0] o_np_cluster
);

  localparam int STAGES = 6;  // issue + 1 to the last state update
  localparam int FLAG_STAGE = 3;  // read data and flags
  localparam int COL_STAGE = 4;  // column registered by the loader
  localparam int LOOP_STAGE = 5;  // id decision
  localparam int UPDATE_STAGE = 6;  // check and non-pivot ids

  typedef logic [CLUSTER_MAX-1:0] id_set_t;

  function automatic logic [CLUSTER_MAX-1:0] lowest(input logic [CLUSTER_MAX-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [CLUSTER_ID_W-1:0] encode(input logic [CLUSTER_MAX-1:0] onehot);
    logic [CLUSTER_ID_W-1:0] index;
    index = '0;
    for (int id = 0; id < CLUSTER_MAX; id++) begin
      if (onehot[id]) index = index | CLUSTER_ID_W'(unsigned'(id));
    end
    return index;
  endfunction

  // Ids of a set after the merge of the ids in merged into the one-hot target.
  function automatic id_set_t remap(input id_set_t ids, input id_set_t merged, input id_set_t target);
    return (ids & ~merged) | ((|(ids & merged)) ? target : '0);
  endfunction

  // READ ISSUE
  // A slot comes a cycle after each retire. i_in_span then tells whether s'
  // lies in the span of the columns before the slot's column, so a column is
  // read only when it is known to be in the region.
  logic                 slot_r;
  logic                 slot_pivot_r;
  logic [OSD_COL_W-1:0] pos_r;
  logic                 stop_r;
  logic                 halt_r;
  logic                 issue;

  assign issue = i_enable && slot_r && !stop_r && !halt_r && !i_in_span;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      slot_r <= 1'b0;
      pos_r  <= '0;
      stop_r <= 1'b0;
    end else begin
      slot_r <= i_retire_valid;
      if (slot_r) pos_r <= pos_r + 1'b1;
      if (slot_r && i_in_span) stop_r <= 1'b1;
    end
  end

  // The column stepped before the abort retires in the abort cycle and has
  // its slot in the next, and the engine's bank may be written from then on,
  // so an aborted job issues no further read.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      halt_r <= 1'b0;
    end else if (i_abort) begin
      halt_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    slot_pivot_r <= i_retire_pivot;
  end

  assign o_rd_issue = issue;
  assign o_rd_pos   = pos_r;

  // COLUMN PIPELINE
  // Stage s of a column is s cycles after its issue.
  logic [STAGES:1] valid_r;
  logic [STAGES:1] pivot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    pivot_r <= {pivot_r[STAGES-1:1], slot_pivot_r};
  end

  // LABEL READ FLAGS
  mem_flag_t flag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      flag_r <= '0;
    end else if (valid_r[FLAG_STAGE]) begin
      if (!flag_r.ce.valid && i_rd_flag.ce.valid) flag_r.ce <= i_rd_flag.ce;
      if (!flag_r.ue.valid && i_rd_flag.ue.valid) flag_r.ue <= i_rd_flag.ue;
    end
  end

  // COLUMNS
  // next_col is the column of the loop's next step, near_col_r the one in the
  // loop and far_col_r the one before it, whose checks are written this cycle.
  logic [M_MAX-1:0] next_col;
  logic [M_MAX-1:0] near_col_r;
  logic [M_MAX-1:0] far_col_r;

  assign next_col = valid_r[COL_STAGE] ? i_col : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      near_col_r <= '0;
      far_col_r  <= '0;
    end else begin
      near_col_r <= next_col;
      far_col_r  <= near_col_r;
    end
  end

  // CHECK STATE
  // Every check in a live cluster holds its id. The state lags the loop by two
  // columns, and the lookahead below makes up for both.
  logic [M_MAX-1:0]                   live_r;
  logic [M_MAX-1:0][CLUSTER_ID_W-1:0] check_id_r;

  // LOOP REGISTERS
  // The loop copies feed only the id decision. The fan-out copies drive the
  // check state, the non-pivot ids and the lookahead, and are kept as
  // separate registers so that their load stays off the loop.
  id_set_t                            loop_set_r;  // ids of the last step and its target
  id_set_t                            loop_target_r;
  id_set_t                            free_r;
  (* keep *)id_set_t                  fan_set_r;
  (* keep *)id_set_t                  fan_target_r;
  (* keep *)logic [CLUSTER_ID_W-1:0]  fan_id_r;

  // LOOKAHEAD
  // The ids that the next column touches are formed against the check state,
  // which stands two columns back. The merge of the column before the loop's
  // is applied here from the fan-out copies, and a check shared with that
  // column adds its target. The loop then applies its own last merge and the
  // check shared with the column in the loop.
  logic    [CLUSTER_MAX-1:0][M_MAX-1:0] member;
  id_set_t seen;
  id_set_t near_ids;
  logic    far_share;
  id_set_t near_ids_r;
  logic    near_share_r;

  always_comb begin
    for (int id = 0; id < CLUSTER_MAX; id++) begin
      for (int check = 0; check < M_MAX; check++) begin
        member[id][check] = live_r[check] && check_id_r[check] == CLUSTER_ID_W'(unsigned'(id));
      end
      seen[id] = |(next_col & member[id]);
    end
    far_share = |(next_col & far_col_r);
    near_ids  = remap(seen, fan_set_r, fan_target_r) | (far_share ? fan_target_r : '0);
  end

  always_ff @(posedge i_clk) begin
    near_ids_r   <= near_ids;
    near_share_r <= |(next_col & near_col_r);
  end

  // ID DECISION
  id_set_t touched;
  id_set_t target;
  id_set_t free_next;

  always_comb begin
    touched = remap(near_ids_r, loop_set_r, loop_target_r) | (near_share_r ? loop_target_r : '0);
    if (touched != '0) begin
      target    = lowest(touched);
      free_next = free_r | (touched & ~target);
    end else if (free_r != '0) begin
      target    = lowest(free_r);
      free_next = free_r & ~target;
    end else begin
      target    = id_set_t'(1) << (CLUSTER_MAX - 1);
      free_next = free_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      loop_set_r    <= '0;
      loop_target_r <= '0;
      fan_set_r     <= '0;
      fan_target_r  <= '0;
      fan_id_r      <= '0;
      free_r        <= '1;
    end else if (valid_r[LOOP_STAGE]) begin
      loop_set_r    <= touched | target;
      loop_target_r <= target;
      fan_set_r     <= touched | target;
      fan_target_r  <= target;
      fan_id_r      <= encode(target);
      free_r        <= free_next;
    end else begin
      loop_set_r <= '0;
      fan_set_r  <= '0;
    end
  end

  // CHECK STATE UPDATE
  // The column whose ids were decided last cycle joins its target, and so
  // does every check of a cluster merged into it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      live_r <= '0;
    end else begin
      live_r <= live_r | far_col_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int check = 0; check < M_MAX; check++) begin
      if (far_col_r[check] || (live_r[check] && fan_set_r[check_id_r[check]])) begin
        check_id_r[check] <= fan_id_r;
      end
    end
  end

  // NON-PIVOT IDS
  // A region non-pivot takes its cluster's id when that is final for its
  // step, and follows every later merge.
  logic [OSD_CNT_W-1:0]                np_count_r;
  logic [N_OSD-1:0][CLUSTER_ID_W-1:0]  np_id_r;
  logic                                np_write;

  assign np_write = valid_r[UPDATE_STAGE] && !pivot_r[UPDATE_STAGE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      np_count_r <= '0;
    end else if (np_write) begin
      np_count_r <= np_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int np = 0; np < N_OSD; np++) begin
      if (!i_rst_n || i_start) begin
        np_id_r[np] <= '0;
      end else if ((np_write && np_count_r == OSD_CNT_W'(unsigned'(np))) || fan_set_r[np_id_r[np]]) begin
        np_id_r[np] <= fan_id_r;
      end
    end
  end

  // DONE
  // The labelling is complete once k* is known and the last region column
  // has left the pipeline.
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      done_r <= 1'b0;
    end else if (i_enable && i_in_span && !halt_r && valid_r == '0) begin
      done_r <= 1'b1;
    end
  end

  assign o_done       = done_r;
  assign o_flag       = flag_r;
  assign o_region_np  = np_count_r;
  assign o_np_cluster = np_id_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_no_issue_after_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halt_r |-> !o_rd_issue && !done_r)
  else $error("label read or done after an abort");

  a_no_slot_after_halt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) halt_r |=> !slot_r)
  else $error("column retired after an abort");

  a_issue_in_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_issue |-> !i_in_span && !done_r)
  else $error("label read of a column past the region");

  a_target_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[LOOP_STAGE] |-> $onehot(target))
  else $error("cluster target is not one id");

  a_touched_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[LOOP_STAGE] |-> (touched & free_r) == '0)
  else $error("column touches a free id");

  a_target_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[LOOP_STAGE] && touched != '0 |-> (target & touched) != '0 && (touched & (target - 1'b1)) == '0)
  else $error("joining column did not take its smallest touched id");

  // The antecedent repeats the reset, because a one-cycle reset is over
  // before the consequent is checked.
  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && done_r && !i_start && !i_abort |=> done_r && $stable(
      {np_count_r, np_id_r, flag_r}
  ))
  else $error("labels changed after the labelling completed");

  // An id freed by the last merge may still stand in the check state, which
  // lags, but no older free id may.
  a_checks_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[COL_STAGE] |-> (seen & free_r & ~fan_set_r) == '0)
  else $error("a check holds a free id");
`endif

endmodule
