// OSD engine: sort, load, elimination, OSD-0 and the candidate sweep.
module lbo_osd_engine
  import lbo_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_start,
    input  job_tag_t                                  i_tag,
    input  logic        [     M_MAX-1:0]              i_syndrome,
    input  logic        [     N_MAX-1:0][ POST_W-1:0] i_post,
    input  logic                                      i_abort,
    // The iteration limit, scaling and schedule length are the BP engine's.
    // verilator lint_off UNUSEDSIGNAL
    input  bank_param_t                               i_param,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [     N_MAX-1:0][PRIOR_W-1:0] i_prior,
    input  bank_param2_t                              i_param2,
    input  logic        [     N_MAX-1:0]              i_erase,
    // SOFT is the BP engine's and the sequencer's.
    // verilator lint_off UNUSEDSIGNAL
    input  bank_param3_t                              i_param3,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                      o_dense_rd_en,
    output logic        [     COL_W-1:0]              o_dense_rd_addr,
    output logic        [DENSE_UNIT-1:0]              o_dense_rd_use,
    input  logic        [     M_MAX-1:0]              i_dense_rd_data,
    input  mem_flag_t                                 i_dense_rd_flag,
    input  mem_inject_t                               i_inject,
    output logic                                      o_inject_used,
    output logic                                      o_busy,
    output job_tag_t                                  o_tag,
    output logic                                      o_map_wr,
    output logic        [     COL_W-1:0]              o_map_col,
    output map_entry_t                                o_map_entry,
    output logic                                      o_osd0_wr,
    output logic        [    MCNT_W-1:0]              o_rank,
    output logic                                      o_inconsistent,
    output logic        [     M_MAX-1:0]              o_sol0,
    output logic                                      o_best_wr,
    output logic        [     M_MAX-1:0]              o_best_sol,
    output logic        [REC_FLIPS_MAX-1:0]              o_best_flip_valid,
    output logic        [REC_FLIPS_MAX-1:0][  COL_W-1:0] o_best_flip_col,
    output logic        [  SCORED_W-1:0]              o_best_scored,
    output logic                                      o_best_complete,
    output logic                                      o_mem_ev,
    output ram_e                                      o_mem_ram,
    output mem_flag_t                                 o_mem_flag,
    output logic                                      o_done
);

  localparam int PHASE_MAX = (SORT_CYCLES_MAX > LOAD_CYCLES) ? SORT_CYCLES_MAX : LOAD_CYCLES;
  localparam int CNT_W = $clog2(PHASE_MAX + 1) + 1;
  localparam int SORT_GROUPS_MIN = N_OSD / EVALUATORS;
  localparam logic [CNT_W-1:0] LOAD_LAST = CNT_W'(LOAD_CYCLES - 1);
  localparam logic [CNT_W-1:0] OSD0_LAST = CNT_W'(OSD0_CYCLES - 1);
  localparam logic [CNT_W-1:0] ELIM_TAIL = CNT_W'(ELIM_FILL - 1);
  localparam logic [CNT_W-1:0] LOAD_COLUMNS = CNT_W'(N_OSD);

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_SORT,
    PH_LOAD,
    PH_ELIM,
    PH_OSD0
  } phase_e;

  // JOB STATE
  phase_e                   phase_r;
  logic     [    CNT_W-1:0] cnt_r;  // cycle within the phase
  logic                     sweep_r;
  job_tag_t                 tag_r;
  logic     [OSD_CNT_W-1:0] osd_n_r;  // N', the OSD columns
  logic     [    CNT_W-1:0] sort_last_r;
  logic     [   NCNT_W-1:0] sort_groups;
  logic     [OSD_CNT_W-1:0] osd_n;
  logic     [ LAMBDA_W-1:0] lambda_r;
  logic                     osd_e_r;
  logic     [  ORDER_W-1:0] order_r;
  logic                     cluster_r;
  logic     [    M_MAX-1:0] row_mask;
  logic                     phase_end;
  logic                     e0;

  always_comb begin
    phase_end = 1'b0;
    case (phase_r)
      PH_IDLE: phase_end = 1'b0;
      PH_SORT: phase_end = cnt_r == sort_last_r;
      PH_LOAD: phase_end = cnt_r == LOAD_LAST;
      PH_ELIM: phase_end = cnt_r == CNT_W'(osd_n_r) + ELIM_TAIL;
      PH_OSD0: phase_end = cnt_r == OSD0_LAST;
      default: phase_end = 1'b0;
    endcase
  end

  assign e0 = phase_r == PH_OSD0 && phase_end;

  // The start cycle is the first sort cycle, so the sort phase counts from one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      phase_r <= PH_IDLE;
      cnt_r   <= '0;
    end else if (i_start) begin
      phase_r <= PH_SORT;
      cnt_r   <= CNT_W'(1'b1);
    end else if (phase_end) begin
      cnt_r <= '0;
      case (phase_r)
        PH_SORT: phase_r <= PH_LOAD;
        PH_LOAD: phase_r <= PH_ELIM;
        PH_ELIM: phase_r <= PH_OSD0;
        PH_OSD0: phase_r <= PH_IDLE;
        PH_IDLE: phase_r <= PH_IDLE;
        default: phase_r <= PH_IDLE;
      endcase
    end else if (phase_r != PH_IDLE) begin
      cnt_r <= cnt_r + 1'b1;
    end
  end

  // SORT LENGTH AND OSD COLUMNS
  // The sort takes S / 4 + SORT_FILL cycles, S / 8 being the larger of
  // ceil(N / 8) and N_OSD / 8.
  always_comb begin
    sort_groups = (i_param.n + NCNT_W'(EVALUATORS - 1)) >> $clog2(EVALUATORS);
    if (sort_groups < NCNT_W'(SORT_GROUPS_MIN)) sort_groups = NCNT_W'(SORT_GROUPS_MIN);
    osd_n = (i_param.n > NCNT_W'(N_OSD)) ? OSD_CNT_W'(N_OSD) : OSD_CNT_W'(i_param.n);
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      tag_r       <= i_tag;
      osd_n_r     <= osd_n;
      sort_last_r <= CNT_W'({sort_groups, 1'b0}) + CNT_W'(SORT_FILL - 1);
      lambda_r    <= i_param.lambda;
      osd_e_r     <= i_param3.osd_e;
      order_r     <= i_param3.order;
      cluster_r   <= i_param3.cluster;
    end
  end

  always_comb begin
    for (int row = 0; row < M_MAX; row++) begin
      row_mask[row] = MCNT_W'(unsigned'(row)) < i_param.m;
    end
  end

  // SORTER
  logic [N_OSD-1:0][COL_W-1:0] perm;
  logic                        sort_done;

  lbo_sorter u_sorter (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(i_start),
      .i_abort(i_abort),
      .i_post (i_post),
      .i_n    (i_param.n),
      .o_perm (perm),
      .o_done (sort_done)
  );

  // LOADER
  // Every position of the permutation is loaded, and positions at or above N'
  // go in as zero columns. This pads the load so that sorted column 0 always
  // reaches the retire position. A read in t returns its column and flags in
  // t + 2.
  logic                  load_issue;
  logic                  rd_en_r;
  logic [     COL_W-1:0] rd_addr_r;
  logic                  rd_keep_r;
  logic [DENSE_UNIT-1:0] rd_use_r;
  logic                  wait_valid_r;
  logic                  wait_keep_r;
  logic                  data_valid_r;
  logic                  data_keep_r;
  logic                  shift_r;
  logic [     M_MAX-1:0] shift_col_r;
  logic [     M_MAX-1:0] row_mask_r;
  logic [DENSE_UNIT-1:0] dense_use;
  logic                  label_issue;
  logic [ OSD_COL_W-1:0] label_pos;
  logic                  label_rd_r;

  assign load_issue = phase_r == PH_LOAD && cnt_r < LOAD_COLUMNS;

  // Table word d of a column counts when row 64 d is below M.
  always_comb begin
    for (int d = 0; d < DENSE_UNIT; d++) begin
      dense_use[d] = row_mask_r[d*64];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      rd_en_r      <= 1'b0;
      label_rd_r   <= 1'b0;
      wait_valid_r <= 1'b0;
      data_valid_r <= 1'b0;
      shift_r      <= 1'b0;
    end else begin
      rd_en_r      <= load_issue;
      label_rd_r   <= label_issue;
      wait_valid_r <= rd_en_r;
      data_valid_r <= wait_valid_r;
      shift_r      <= data_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) row_mask_r <= row_mask;
    if (load_issue) begin
      rd_addr_r <= perm[cnt_r[OSD_COL_W-1:0]];
      rd_keep_r <= cnt_r < CNT_W'(osd_n_r);
      rd_use_r  <= (cnt_r < CNT_W'(osd_n_r)) ? dense_use : '0;
    end else if (label_issue) begin
      rd_addr_r <= perm[label_pos];
      rd_keep_r <= 1'b1;
      rd_use_r  <= dense_use;
    end
    wait_keep_r <= rd_keep_r;
    data_keep_r <= wait_keep_r;
    shift_col_r <= data_keep_r ? (i_dense_rd_data & row_mask_r) : '0;
  end

  assign o_dense_rd_en   = rd_en_r || label_rd_r;
  assign o_dense_rd_addr = rd_addr_r;
  assign o_dense_rd_use  = (rd_en_r || label_rd_r) ? rd_use_r : '0;

  // DENSE FLAGS
  // The first CE and the first UE of the load, by read order, are kept for the
  // act at E0. Flags are taken only in the return cycle of this job's own
  // reads, so a read left in flight by an abort cannot mark the next job.
  mem_flag_t dense_flag_r;
  logic      dense_ue;
  logic      dense_ev;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      dense_flag_r <= '0;
    end else if (data_valid_r) begin
      if (!dense_flag_r.ce.valid && i_dense_rd_flag.ce.valid) dense_flag_r.ce <= i_dense_rd_flag.ce;
      if (!dense_flag_r.ue.valid && i_dense_rd_flag.ue.valid) dense_flag_r.ue <= i_dense_rd_flag.ue;
    end
  end

  // LABEL FLAGS
  // Label reads join the load's act at E0, behind the load's reads. With an
  // inconsistent syndrome there is no region, so the speculative reads of
  // that job are dropped.
  mem_flag_t label_flag;
  logic      label_done;
  logic      label_counts;
  mem_flag_t e0_flag;

  assign label_counts = cluster_r && !o_inconsistent;

  always_comb begin
    e0_flag = dense_flag_r;
    if (!dense_flag_r.ce.valid && label_counts) e0_flag.ce = label_flag.ce;
    if (!dense_flag_r.ue.valid && label_counts) e0_flag.ue = label_flag.ue;
  end

  assign dense_ue = dense_flag_r.ue.valid;
  assign dense_ev = e0 && (e0_flag.ce.valid || e0_flag.ue.valid);

  // ELIMINATION
  logic              elim_start;
  logic              step;
  logic              retire_valid;
  logic              retire_pivot;
  logic [ ROW_W-1:0] retire_row;
  logic [ M_MAX-1:0] retire_row_oh;
  logic [ M_MAX-1:0] retire_col;
  logic [ M_MAX-1:0] pivot_rows;
  logic [MCNT_W-1:0] elim_rank;
  logic [ M_MAX-1:0] reduced_syndrome;
  logic              in_span;

  assign elim_start = i_start;
  assign step       = phase_r == PH_ELIM && cnt_r < CNT_W'(osd_n_r);

  lbo_gf2_elim u_elim (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (elim_start),
      .i_syndrome     (i_syndrome & row_mask),
      .i_shift        (shift_r),
      .i_col          (shift_col_r),
      .i_step         (step),
      .i_abort        (i_abort),
      .o_retire_valid (retire_valid),
      .o_retire_pivot (retire_pivot),
      .o_retire_row   (retire_row),
      .o_retire_row_oh(retire_row_oh),
      .o_retire_col   (retire_col),
      .o_pivot_rows   (pivot_rows),
      .o_rank         (elim_rank),
      .o_syndrome     (reduced_syndrome),
      .o_in_span      (in_span)
  );

  // CLUSTER LABELLER
  // Label reads take the loader's read port and permutation lookup, which are
  // idle during elimination, and their columns come back through shift_col_r.
  logic                                   cluster_ok;
  logic [OSD_CNT_W-1:0]                   region_np;
  logic [    N_OSD-1:0][CLUSTER_ID_W-1:0] np_cluster;

  lbo_cluster_label u_label (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_abort       (i_abort),
      .i_enable      (cluster_r),
      .i_retire_valid(retire_valid),
      .i_retire_pivot(retire_pivot),
      .i_in_span     (in_span),
      .o_rd_issue    (label_issue),
      .o_rd_pos      (label_pos),
      .i_rd_flag     (i_dense_rd_flag),
      .i_col         (shift_col_r),
      .o_done        (label_done),
      .o_flag        (label_flag),
      .o_region_np   (region_np),
      .o_np_cluster  (np_cluster)
  );

  assign cluster_ok = cluster_r && label_done && !label_flag.ue.valid;

  // RETIRING COLUMN INDEX AND EFFECTIVE PRIOR
  // The lookup of sorted column k starts three cycles before its step, so the
  // index and the prior line up with the registered retire outputs. The prior
  // read selects one of N_MAX columns and is split over two cycles, first
  // within each group of 2^PRIOR_LOW_W columns and then between the groups.
  localparam int PRIOR_LOW_W = COL_W / 2;
  localparam int PRIOR_GROUPS = 2 ** (COL_W - PRIOR_LOW_W);
  localparam int LOOKUP_LEAD = 3;

  logic [   OSD_COL_W-1:0]              lookup_pos;
  logic                                 lookup_run;
  logic [       COL_W-1:0]              lookup_idx_r;
  logic [       COL_W-1:0]              part_idx_r;
  logic [PRIOR_GROUPS-1:0][PRIOR_W-1:0] part_prior_r;
  logic [PRIOR_GROUPS-1:0]              part_erase_r;
  logic [       COL_W-1:0]              ahead_idx_r;
  logic [     PRIOR_W-1:0]              ahead_prior_r;
  logic [       COL_W-1:0]              retire_idx_r;
  logic [     PRIOR_W-1:0]              retire_prior_r;
  logic                                 finish;

  // Positions 0, 1 and 2 are looked up in the last three load cycles.
  always_comb begin
    lookup_run = phase_r == PH_LOAD || phase_r == PH_ELIM;
    if (phase_r == PH_ELIM) begin
      lookup_pos = OSD_COL_W'(cnt_r + CNT_W'(LOOKUP_LEAD));
    end else begin
      lookup_pos = OSD_COL_W'(cnt_r + CNT_W'(LOOKUP_LEAD) - CNT_W'(LOAD_CYCLES));
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup_run) begin
      lookup_idx_r <= perm[lookup_pos];
      part_idx_r   <= lookup_idx_r;
      for (int group = 0; group < PRIOR_GROUPS; group++) begin
        part_prior_r[group] <= i_prior[{
          (COL_W - PRIOR_LOW_W)'(group), lookup_idx_r[PRIOR_LOW_W-1:0]
        }];
        part_erase_r[group] <= i_erase[{
          (COL_W - PRIOR_LOW_W)'(group), lookup_idx_r[PRIOR_LOW_W-1:0]
        }];
      end
      ahead_idx_r <= part_idx_r;
      ahead_prior_r <= eff_prior(
          part_prior_r[part_idx_r[COL_W-1:PRIOR_LOW_W]],
          part_erase_r[part_idx_r[COL_W-1:PRIOR_LOW_W]],
          i_param2.erase,
          i_param2.erase_llr
      );
    end
    if (step) begin
      retire_idx_r   <= ahead_idx_r;
      retire_prior_r <= ahead_prior_r;
    end
  end

  // The last row operation reaches the syndrome column two cycles after the
  // last step.
  assign finish = phase_r == PH_ELIM && cnt_r == CNT_W'(osd_n_r) + 1'b1;

  // OSD-0 AND COLUMN STORE
  logic                                           osd0_ready;
  logic          [    OSD_CNT_W-1:0]              nonpivots;
  logic          [        M_MAX-1:0][DELTA_W-1:0] delta;
  logic                                           cstore_rd_en;
  logic          [    OSD_COL_W-4:0]              cstore_rd_addr;
  logic          [CSTORE_CHUNKS-1:0]              cstore_rd_use;
  cstore_entry_t [   EVALUATORS-1:0]              cstore_rd_data;
  mem_flag_t                                      cstore_rd_flag;
  cstore_entry_t [   LAMBDA_MAX-1:0]              lbuf;
  logic                                           map_wr;

  lbo_osd0 u_osd0 (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_abort         (i_abort),
      .i_n             (osd_n_r),
      .i_retire_valid  (retire_valid),
      .i_retire_pivot  (retire_pivot),
      .i_retire_row    (retire_row),
      .i_retire_row_oh (retire_row_oh),
      .i_retire_col    (retire_col),
      .i_retire_idx    (retire_idx_r),
      .i_retire_prior  (retire_prior_r),
      .i_finish        (finish),
      .i_pivot_rows    (pivot_rows),
      .i_rank          (elim_rank),
      .i_syndrome      (reduced_syndrome),
      .o_map_wr        (map_wr),
      .o_map_col       (o_map_col),
      .o_map_entry     (o_map_entry),
      .o_ready         (osd0_ready),
      .o_rank          (o_rank),
      .o_inconsistent  (o_inconsistent),
      .o_sol0          (o_sol0),
      .o_nonpivots     (nonpivots),
      .o_delta         (delta),
      .i_cstore_rd_en  (cstore_rd_en),
      .i_cstore_rd_addr(cstore_rd_addr),
      .i_cstore_rd_use (cstore_rd_use),
      .o_cstore_rd_data(cstore_rd_data),
      .o_cstore_rd_flag(cstore_rd_flag),
      .o_lbuf          (lbuf),
      .i_inject        (i_inject),
      .o_inject_used   (o_inject_used)
  );

  // A UE in the load stops the job at E0 with no OSD-0 write.
  assign o_map_wr  = map_wr && phase_r == PH_ELIM;
  assign o_osd0_wr = e0 && !dense_ue;

  // CANDIDATE SWEEP
  logic      cs_start;
  logic      cs_busy;
  logic      cs_best_wr;
  logic      cs_best_complete;
  logic      cs_mem_ev;
  mem_flag_t cs_mem_flag;
  logic      cs_done;

  assign cs_start = e0 && !o_inconsistent && !dense_ue;

  lbo_osd_cs u_cs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (cs_start),
      .i_abort          (i_abort),
      .i_nonpivots      (nonpivots),
      .i_lambda         (lambda_r),
      .i_osd_e          (osd_e_r),
      .i_order          (order_r),
      .i_delta          (delta),
      .i_sol0           (o_sol0),
      .i_cluster_mode   (cluster_r),
      .i_cluster_ok     (cluster_ok),
      .i_region_np      (region_np),
      .i_np_cluster     (np_cluster),
      .o_cstore_rd_en   (cstore_rd_en),
      .o_cstore_rd_addr (cstore_rd_addr),
      .o_cstore_rd_use  (cstore_rd_use),
      .i_cstore_rd_data (cstore_rd_data),
      .i_cstore_rd_flag (cstore_rd_flag),
      .i_lbuf           (lbuf),
      .o_busy           (cs_busy),
      .o_best_wr        (cs_best_wr),
      .o_best_sol       (o_best_sol),
      .o_best_flip_valid(o_best_flip_valid),
      .o_best_flip_col  (o_best_flip_col),
      .o_best_scored    (o_best_scored),
      .o_best_complete  (cs_best_complete),
      .o_mem_ev         (cs_mem_ev),
      .o_mem_flag       (cs_mem_flag),
      .o_done           (cs_done)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      sweep_r <= 1'b0;
    end else if (cs_start) begin
      sweep_r <= 1'b1;
    end else if (cs_done) begin
      sweep_r <= 1'b0;
    end
  end

  // MEMORY ACTS AND DONE
  assign o_best_wr       = cs_best_wr && sweep_r;
  assign o_best_complete = cs_best_complete && sweep_r;
  assign o_mem_ev        = dense_ev || (cs_mem_ev && sweep_r);
  assign o_mem_ram       = e0 ? RAM_DENSE : RAM_CSTORE;
  assign o_mem_flag      = e0 ? e0_flag : cs_mem_flag;
  assign o_done          = (e0 && (o_inconsistent || dense_ue)) || (cs_done && sweep_r);
  assign o_busy          = phase_r != PH_IDLE || sweep_r;
  assign o_tag           = tag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_prior_groups :
    assert (N_MAX == 2 ** COL_W)
    else $error("the prior lookup splits a column index of a power-of-two N_MAX");
  end

  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy)
  else $error("OSD engine started while busy");

  logic sorted_seen;
  int   job_cycle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sorted_seen <= 1'b0;
      job_cycle   <= 1;
    end else begin
      if (sort_done) sorted_seen <= 1'b1;
      job_cycle <= job_cycle + 1;
    end
  end

  a_sort_before_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r == PH_LOAD |-> sorted_seen)
  else $error("sort not finished when the load starts");

  a_osd0_ready_at_e0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e0 |-> osd0_ready)
  else $error("OSD-0 results not ready at E0");

  a_e0_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    e0 |-> job_cycle == int'(sort_last_r) + LOAD_CYCLES + ELIM_FILL + OSD0_CYCLES + int'(osd_n_r))
  else $error("E0 off its cycle");

  a_sweep_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sweep_r && !cs_start |-> !cs_busy)
  else $error("sweep busy outside its phase");

  a_dense_use_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_dense_rd_en |-> o_dense_rd_use == '0)
  else $error("dense use mask without a read");

  a_dense_flag_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_valid_r && (i_dense_rd_flag.ce.valid || i_dense_rd_flag.ue.valid) |-> $past(
      o_dense_rd_use != '0, 2
  ))
  else $error("dense flag on a read with no counted chunk");

  a_dense_ue_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    e0 && dense_ue |-> o_done && o_mem_ev && !o_osd0_wr && !cs_start)
  else $error("dense UE at E0 did not stop the job");

  // The labelling completes at most N' + 9 cycles after the first step, ten
  // cycles before E0, and its flags are in by then.
  a_label_before_e0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    e0 && cluster_r && !o_inconsistent |-> label_done)
  else $error("labelling not complete at E0");

  a_label_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    label_rd_r |-> !rd_en_r && o_dense_rd_use == dense_use)
  else $error("label read off the free port or with a wrong use mask");

  a_dense_ue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) e0 && dense_ue |=> !o_busy)
  else $error("engine held after a dense UE");

  a_mem_ev_at_act :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_ev |-> e0 || o_best_wr || o_done)
  else $error("memory event outside E0 and the merges");

  a_cstore_ue_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mem_ev && o_mem_ram == RAM_CSTORE && o_mem_flag.ue.valid |-> o_done && !o_best_wr ##1 !o_busy)
  else $error("sweep went on after a column store UE");

  a_erase_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (phase_r == PH_LOAD || phase_r == PH_ELIM) |=>
        !(phase_r == PH_LOAD || phase_r == PH_ELIM) || $stable(
      {i_erase, i_param2}
  ))
  else $error("erasure map or PARAM2 changed while priors are read");

  a_map_in_elim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_wr |-> phase_r == PH_ELIM)
  else $error("map write outside the elimination phase");
`endif

endmodule
