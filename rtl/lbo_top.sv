// Real-time BP plus OSD-CS syndrome decoder for one CSS sector.
module lbo_top
  import lbo_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [TIME_W-1:0] i_time_base,

    // SYNDROME STREAM
    input  logic                i_syn_tvalid,
    output logic                o_syn_tready,
    input  logic [  AXIS_W-1:0] i_syn_tdata,
    input  logic [SYN_USER_W-1:0] i_syn_tuser,
    input  logic                i_syn_tlast,

    // CORRECTION STREAM
    output logic                  o_cor_tvalid,
    input  logic                  i_cor_tready,
    output logic [    AXIS_W-1:0] o_cor_tdata,
    output logic [BEAT_IDX_W-1:0] o_cor_tuser,
    output logic                  o_cor_tlast,

    // CONTROL, AXI4-LITE
    input  logic                  i_ctl_awvalid,
    output logic                  o_ctl_awready,
    input  logic [CTL_ADDR_W-1:0] i_ctl_awaddr,
    input  logic                  i_ctl_wvalid,
    output logic                  o_ctl_wready,
    input  logic [CTL_DATA_W-1:0] i_ctl_wdata,
    input  logic [           3:0] i_ctl_wstrb,
    output logic                  o_ctl_bvalid,
    input  logic                  i_ctl_bready,
    output logic [           1:0] o_ctl_bresp,
    input  logic                  i_ctl_arvalid,
    output logic                  o_ctl_arready,
    input  logic [CTL_ADDR_W-1:0] i_ctl_araddr,
    output logic                  o_ctl_rvalid,
    input  logic                  i_ctl_rready,
    output logic [CTL_DATA_W-1:0] o_ctl_rdata,
    output logic [           1:0] o_ctl_rresp,

    // TABLES, AXI4 WRITE ONLY
    input  logic                  i_tbl_awvalid,
    output logic                  o_tbl_awready,
    input  logic [  TBL_ID_W-1:0] i_tbl_awid,
    input  logic [TBL_ADDR_W-1:0] i_tbl_awaddr,
    input  logic [           7:0] i_tbl_awlen,
    input  logic [           2:0] i_tbl_awsize,
    input  logic [           1:0] i_tbl_awburst,
    input  logic                  i_tbl_wvalid,
    output logic                  o_tbl_wready,
    input  logic [TBL_DATA_W-1:0] i_tbl_wdata,
    input  logic [           7:0] i_tbl_wstrb,
    input  logic                  i_tbl_wlast,
    output logic                  o_tbl_bvalid,
    input  logic                  i_tbl_bready,
    output logic [  TBL_ID_W-1:0] o_tbl_bid,
    output logic [           1:0] o_tbl_bresp,

    output logic o_irq
);

  // CONFIGURATION
  logic                                                       enable;
  logic        [   DELAY_W-1:0]                               delay;
  logic                                                       sw_flush;
  logic        [           1:0]                               bank_valid_set;
  logic        [           1:0]                               bank_valid_clr;
  logic                                                       select_wr;
  logic                                                       select_bank;
  logic                                                       arm_req;
  logic        [    TIME_W-1:0]                               arm_boundary;
  logic                                                       arm_ack;
  logic                                                       arm_ok;
  bank_param_t [           1:0]                               bank_param;
  bank_param2_t [          1:0]                               bank_param2;
  bank_param3_t [          1:0]                               bank_param3;
  bank_param4_t [          1:0]                               bank_param4;
  bank_param5_t [          1:0]                               bank_param5;
  alpha_sched_t [          1:0]                               bank_alpha;
  logic        [           1:0][      N_MAX-1:0][PRIOR_W-1:0] bank_prior;
  logic        [           1:0]                               bank_valid;
  logic        [           1:0]                               bank_lock;
  logic                                                       active_bank;
  logic                                                       switch_pending;
  logic                                                       bind_split;
  logic                                                       bind_old;
  logic                                                       bind_new;
  logic        [    TIME_W-1:0]                               bind_boundary;
  logic                                                       floor_valid;
  logic        [    TIME_W-1:0]                               floor_boundary;
  logic                                                       ev_switch_done;
  logic                                                       ev_switch_cancel;

  // ADMISSION AND SLOTS
  logic                                                       adm_valid;
  logic        [  JOB_ID_W-1:0]                               adm_job_id;
  logic                                                       adm_bank;
  logic        [    TIME_W-1:0]                               adm_capture;
  logic        [    TIME_W-1:0]                               adm_release;
  logic        [     M_MAX-1:0]                               adm_syndrome;
  logic        [     M_MAX-1:0][MU_W-1:0]                     adm_mu;
  logic                                                       adm_soft;
  logic                                                       adm_window;
  logic                                                       adm_start;
  logic        [     N_MAX-1:0]                               adm_erase;
  logic                                                       rej_valid;
  err_rec_t                                                   rej_rec;
  logic        [     SLOTS-1:0]                               slot_busy;
  logic        [     SLOTS-1:0]                               slot_bank;
  logic                                                       flush;
  logic                                                       chain_break;
  logic        [COLL_REF_W-1:0]                               sent_ref;
  logic                                                       carry_valid;
  logic                                                       carry_void;
  logic        [SLOT_IDX_W-1:0]                               carry_slot;
  logic        [     M_MAX-1:0]                               carry_he;
  logic                                                       time_step;
  logic        [     SLOTS-1:0]                               slot_err_valid;
  err_rec_t    [     SLOTS-1:0]                               slot_err_rec;

  // MEMORY PROTECTION
  mem_report_t [     SLOTS-1:0]                               mem_report;
  mem_inject_t                                                inject;
  logic                                                       inject_used;
  logic                                                       store_inject_used;
  logic                                                       osd_inject_used;

  // BP ENGINE
  logic                                                       bp_start;
  job_tag_t                                                   bp_tag_in;
  logic                                                       bp_bank;
  logic        [     M_MAX-1:0]                               bp_syndrome;
  logic        [     N_MAX-1:0]                               bp_erase;
  logic        [     M_MAX-1:0][       MU_W-1:0]              bp_mu;
  logic        [     M_MAX-1:0]                               bp_flips;
  logic                                                       bp_abort;
  logic                                                       bp_release;
  logic                                                       bp_busy;
  job_tag_t                                                   bp_tag_out;
  logic                                                       bp_hd_wr;
  logic        [     N_MAX-1:0]                               bp_hd;
  logic        [    ITER_W-1:0]                               bp_iters;
  logic                                                       bp_conv;
  logic                                                       bp_done;
  logic        [     N_MAX-1:0][     POST_W-1:0]              bp_post;
  logic                                                       sched_rd_en;
  logic        [    SLOT_W-1:0]                               sched_rd_addr;
  logic                                                       sched_rd_use;
  logic        [SCHED_BITS-1:0]                               sched_rd_data;
  mem_flag_t                                                  sched_rd_flag;
  logic                                                       bp_mem_ev;
  mem_flag_t                                                  bp_mem_flag;

  // OSD ENGINE
  logic                                                       osd_start;
  job_tag_t                                                   osd_tag_in;
  logic                                                       osd_bank;
  logic                                                       osd_held_bank;
  logic        [     M_MAX-1:0]                               osd_syndrome;
  logic        [     N_MAX-1:0]                               osd_erase;
  logic                                                       osd_abort;
  logic                                                       osd_busy;
  job_tag_t                                                   osd_tag_out;
  logic                                                       osd_map_wr;
  logic        [     COL_W-1:0]                               osd_map_col;
  map_entry_t                                                 osd_map_entry;
  logic                                                       osd0_wr;
  logic        [    MCNT_W-1:0]                               osd0_rank;
  logic                                                       osd0_inconsistent;
  logic        [     M_MAX-1:0]                               osd0_sol;
  logic                                                       best_wr;
  logic        [     M_MAX-1:0]                               best_sol;
  logic        [REC_FLIPS_MAX-1:0]                               best_flip_valid;
  logic        [REC_FLIPS_MAX-1:0][      COL_W-1:0]              best_flip_col;
  logic        [  SCORED_W-1:0]                               best_scored;
  logic                                                       best_complete;
  logic                                                       osd_done;
  logic                                                       dense_rd_en;
  logic        [     COL_W-1:0]                               dense_rd_addr;
  logic        [DENSE_UNIT-1:0]                               dense_rd_use;
  logic        [     M_MAX-1:0]                               dense_rd_data;
  mem_flag_t                                                  dense_rd_flag;
  logic                                                       osd_mem_ev;
  ram_e                                                       osd_mem_ram;
  mem_flag_t                                                  osd_mem_flag;

  // EGRESS
  logic                                                       cut_valid;
  logic        [SLOT_IDX_W-1:0]                               cut_slot;
  slot_rec_t   [     SLOTS-1:0]                               rec;
  pivot_col_t  [     SLOTS-1:0][      M_MAX-1:0]              rec_pivots;
  logic                                                       released_valid;
  logic        [SLOT_IDX_W-1:0]                               released_slot;
  logic                                                       free_valid;
  logic        [SLOT_IDX_W-1:0]                               free_slot;
  logic                                                       adj_rd_en;
  logic                                                       adj_rd_bank;
  logic        [     COL_W-4:0]                               adj_rd_addr;
  logic        [           7:0]                               adj_rd_use;
  logic        [           7:0][ADJ_ENTRY_W-1:0]              adj_rd_data;
  mem_flag_t                                                  adj_rd_flag;
  logic                                                       ev_released;
  status_e                                                    ev_status;
  logic                                                       ev_overflow;
  logic                                                       ev_he_error;
  logic                                                       ev_he_fallback;
  logic                                                       egr_mem_ev;
  logic        [SLOT_IDX_W-1:0]                               egr_mem_slot;
  mem_flag_t                                                  egr_mem_flag;

  // RESET
  logic                                                       rst_n_r;

  // TIME REFERENCE
  logic        [    TIME_W-1:0]                               time_prev;
  logic                                                       step_now;

  // ERROR RECORD SOURCES
  logic        [       SLOTS:0]                               rec_valid;
  err_rec_t    [       SLOTS:0]                               rec_word;

  assign rec_valid = {slot_err_valid, rej_valid};
  assign rec_word = {slot_err_rec, rej_rec};

  // INJECTION USE
  // The table port and the column store never take one injection in the same
  // cycle, because it selects one RAM.
  assign inject_used = store_inject_used || osd_inject_used;

  // RESET
  // The logic is reset from a registered copy of i_rst_n, a cycle behind the
  // port flops, which take i_rst_n itself. The time reference also takes
  // i_rst_n, so that the time base is checked from the second cycle after
  // reset.
  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // TIME REFERENCE
  lbo_time_ref u_time_ref (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_time_base(i_time_base),
      .o_time_prev(time_prev),
      .o_step_now (step_now),
      .o_time_step(time_step)
  );

  // SYNDROME INGRESS
  lbo_ingress u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_port_rst_n    (i_rst_n),
      .i_time_prev     (time_prev),
      .i_syn_tvalid    (i_syn_tvalid),
      .o_syn_tready    (o_syn_tready),
      .i_syn_tdata     (i_syn_tdata),
      .i_syn_tuser     (i_syn_tuser),
      .i_syn_tlast     (i_syn_tlast),
      .i_enable        (enable),
      .i_delay         (delay),
      .i_bank_valid    (bank_valid),
      .i_bank_param    (bank_param),
      .i_bank_param2   (bank_param2),
      .i_bank_param3   (bank_param3),
      .i_bind_split    (bind_split),
      .i_bind_old      (bind_old),
      .i_bind_new      (bind_new),
      .i_bind_boundary (bind_boundary),
      .i_floor_valid   (floor_valid),
      .i_floor_boundary(floor_boundary),
      .i_slot_busy     (slot_busy),
      .i_flush         (flush),
      .i_time_step     (time_step),
      .i_chain_break   (chain_break),
      .i_sent_ref      (sent_ref),
      .o_adm_valid     (adm_valid),
      .o_adm_job_id    (adm_job_id),
      .o_adm_bank      (adm_bank),
      .o_adm_capture   (adm_capture),
      .o_adm_release   (adm_release),
      .o_adm_syndrome  (adm_syndrome),
      .o_adm_mu        (adm_mu),
      .o_adm_soft      (adm_soft),
      .o_adm_erase     (adm_erase),
      .o_adm_window    (adm_window),
      .o_adm_start     (adm_start),
      .o_rej_valid     (rej_valid),
      .o_rej_rec       (rej_rec)
  );

  // JOB SEQUENCER AND SLOT RECORDS
  lbo_job_seq u_job_seq (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n_r),
      .i_time_base        (i_time_base),
      .i_time_prev        (time_prev),
      .i_step_now         (step_now),
      .i_time_step        (time_step),
      .i_adm_valid        (adm_valid),
      .i_adm_job_id       (adm_job_id),
      .i_adm_bank         (adm_bank),
      .i_adm_capture      (adm_capture),
      .i_adm_release      (adm_release),
      .i_adm_syndrome     (adm_syndrome),
      .i_adm_erase        (adm_erase),
      .i_adm_mu           (adm_mu),
      .i_adm_soft         (adm_soft),
      .i_adm_window       (adm_window),
      .i_adm_start        (adm_start),
      .i_bank_param       (bank_param),
      .i_bank_prior       (bank_prior),
      .i_bank_param2      (bank_param2),
      .i_bank_param5      (bank_param5),
      .i_sw_flush         (sw_flush),
      .o_slot_busy        (slot_busy),
      .o_slot_bank        (slot_bank),
      .o_flush            (flush),
      .o_chain_break      (chain_break),
      .o_err_valid        (slot_err_valid),
      .o_err_rec          (slot_err_rec),
      .o_mem_report       (mem_report),
      .o_bp_start         (bp_start),
      .o_bp_tag           (bp_tag_in),
      .o_bp_bank          (bp_bank),
      .o_bp_syndrome      (bp_syndrome),
      .o_bp_erase         (bp_erase),
      .o_bp_mu            (bp_mu),
      .o_bp_abort         (bp_abort),
      .o_bp_release       (bp_release),
      .i_bp_tag           (bp_tag_out),
      .i_bp_hd_wr         (bp_hd_wr),
      .i_bp_hd            (bp_hd),
      .i_bp_flips         (bp_flips),
      .i_bp_iters         (bp_iters),
      .i_bp_conv          (bp_conv),
      .i_bp_done          (bp_done),
      .i_bp_mem_ev        (bp_mem_ev),
      .i_bp_mem_flag      (bp_mem_flag),
      .o_osd_start        (osd_start),
      .o_osd_tag          (osd_tag_in),
      .o_osd_bank         (osd_bank),
      .o_osd_held_bank    (osd_held_bank),
      .o_osd_syndrome     (osd_syndrome),
      .o_osd_erase        (osd_erase),
      .o_osd_abort        (osd_abort),
      .i_osd_tag          (osd_tag_out),
      .i_osd_map_wr       (osd_map_wr),
      .i_osd_map_col      (osd_map_col),
      .i_osd_map_entry    (osd_map_entry),
      .i_osd0_wr          (osd0_wr),
      .i_osd0_rank        (osd0_rank),
      .i_osd0_inconsistent(osd0_inconsistent),
      .i_osd0_sol         (osd0_sol),
      .i_best_wr          (best_wr),
      .i_best_sol         (best_sol),
      .i_best_flip_valid  (best_flip_valid),
      .i_best_flip_col    (best_flip_col),
      .i_best_scored      (best_scored),
      .i_best_complete    (best_complete),
      .i_osd_done         (osd_done),
      .i_osd_mem_ev       (osd_mem_ev),
      .i_osd_mem_ram      (osd_mem_ram),
      .i_osd_mem_flag     (osd_mem_flag),
      .i_egr_mem_ev       (egr_mem_ev),
      .i_egr_mem_slot     (egr_mem_slot),
      .i_egr_mem_flag     (egr_mem_flag),
      .i_carry_valid      (carry_valid),
      .i_carry_he         (carry_he),
      .i_carry_slot       (carry_slot),
      .i_carry_void       (carry_void),
      .o_cut_valid        (cut_valid),
      .o_cut_slot         (cut_slot),
      .o_rec              (rec),
      .o_rec_pivots       (rec_pivots),
      .i_released_valid   (released_valid),
      .i_released_slot    (released_slot),
      .i_free_valid       (free_valid),
      .i_free_slot        (free_slot)
  );

  // BP ENGINE
  lbo_bp_engine u_bp_engine (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n_r),
      .i_start        (bp_start),
      .i_tag          (bp_tag_in),
      .i_syndrome     (bp_syndrome),
      .i_abort        (bp_abort),
      .i_release      (bp_release),
      .i_param        (bank_param[bp_bank]),
      .i_prior        (bank_prior[bp_bank]),
      .i_param2       (bank_param2[bp_bank]),
      .i_alpha_sched  (bank_alpha[bp_bank]),
      .i_erase        (bp_erase),
      .i_mu           (bp_mu),
      .i_param3       (bank_param3[bp_bank]),
      .i_param4       (bank_param4[bp_bank]),
      .o_sched_rd_en  (sched_rd_en),
      .o_sched_rd_addr(sched_rd_addr),
      .o_sched_rd_use (sched_rd_use),
      .i_sched_rd_data(sched_rd_data),
      .i_sched_rd_flag(sched_rd_flag),
      .o_busy         (bp_busy),
      .o_tag          (bp_tag_out),
      .o_hd_wr        (bp_hd_wr),
      .o_hd           (bp_hd),
      .o_iters        (bp_iters),
      .o_flips        (bp_flips),
      .o_conv         (bp_conv),
      .o_done         (bp_done),
      .o_mem_ev       (bp_mem_ev),
      .o_mem_flag     (bp_mem_flag),
      .o_post         (bp_post)
  );

  // OSD ENGINE
  // Priors, PARAM2 and the dense reads are used only after the start cycle,
  // so they take the bank from the sequencer's flop. PARAM and PARAM3 are
  // also read in the start cycle and keep the engine select.
  lbo_osd_engine u_osd_engine (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n_r),
      .i_start          (osd_start),
      .i_tag            (osd_tag_in),
      .i_syndrome       (osd_syndrome),
      .i_post           (bp_post),
      .i_abort          (osd_abort),
      .i_param          (bank_param[osd_bank]),
      .i_prior          (bank_prior[osd_held_bank]),
      .i_param2         (bank_param2[osd_held_bank]),
      .i_erase          (osd_erase),
      .i_param3         (bank_param3[osd_bank]),
      .o_dense_rd_en    (dense_rd_en),
      .o_dense_rd_addr  (dense_rd_addr),
      .o_dense_rd_use   (dense_rd_use),
      .i_dense_rd_data  (dense_rd_data),
      .i_dense_rd_flag  (dense_rd_flag),
      .i_inject         (inject),
      .o_inject_used    (osd_inject_used),
      .o_busy           (osd_busy),
      .o_tag            (osd_tag_out),
      .o_map_wr         (osd_map_wr),
      .o_map_col        (osd_map_col),
      .o_map_entry      (osd_map_entry),
      .o_osd0_wr        (osd0_wr),
      .o_rank           (osd0_rank),
      .o_inconsistent   (osd0_inconsistent),
      .o_sol0           (osd0_sol),
      .o_best_wr        (best_wr),
      .o_best_sol       (best_sol),
      .o_best_flip_valid(best_flip_valid),
      .o_best_flip_col  (best_flip_col),
      .o_best_scored    (best_scored),
      .o_best_complete  (best_complete),
      .o_done           (osd_done),
      .o_mem_ev         (osd_mem_ev),
      .o_mem_ram        (osd_mem_ram),
      .o_mem_flag       (osd_mem_flag)
  );

  // CORRECTION EGRESS
  lbo_egress u_egress (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n_r),
      .i_port_rst_n    (i_rst_n),
      .i_time_base     (i_time_base),
      .i_step_now      (step_now),
      .i_cut_valid     (cut_valid),
      .i_cut_slot      (cut_slot),
      .i_rec           (rec),
      .i_rec_pivots    (rec_pivots),
      .i_bank_param    (bank_param),
      .i_bank_param5   (bank_param5),
      .i_flush         (flush),
      .o_sent_ref      (sent_ref),
      .o_released_valid(released_valid),
      .o_released_slot (released_slot),
      .o_free_valid    (free_valid),
      .o_free_slot     (free_slot),
      .o_adj_rd_en     (adj_rd_en),
      .o_adj_rd_bank   (adj_rd_bank),
      .o_adj_rd_addr   (adj_rd_addr),
      .o_adj_rd_use    (adj_rd_use),
      .i_adj_rd_data   (adj_rd_data),
      .i_adj_rd_flag   (adj_rd_flag),
      .o_cor_tvalid    (o_cor_tvalid),
      .i_cor_tready    (i_cor_tready),
      .o_cor_tdata     (o_cor_tdata),
      .o_cor_tuser     (o_cor_tuser),
      .o_cor_tlast     (o_cor_tlast),
      .o_ev_released   (ev_released),
      .o_ev_status     (ev_status),
      .o_ev_overflow   (ev_overflow),
      .o_ev_he_error   (ev_he_error),
      .o_ev_he_fallback(ev_he_fallback),
      .o_mem_ev        (egr_mem_ev),
      .o_mem_slot      (egr_mem_slot),
      .o_mem_flag      (egr_mem_flag),
      .o_carry_valid   (carry_valid),
      .o_carry_void    (carry_void),
      .o_carry_slot    (carry_slot),
      .o_carry_he      (carry_he)
  );

  // CODE STORE
  lbo_code_store u_code_store (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_port_rst_n      (i_rst_n),
      .i_time_base       (i_time_base),
      .i_time_prev       (time_prev),
      .i_step_now        (step_now),
      .i_tbl_awvalid     (i_tbl_awvalid),
      .o_tbl_awready     (o_tbl_awready),
      .i_tbl_awid        (i_tbl_awid),
      .i_tbl_awaddr      (i_tbl_awaddr),
      .i_tbl_awlen       (i_tbl_awlen),
      .i_tbl_awsize      (i_tbl_awsize),
      .i_tbl_awburst     (i_tbl_awburst),
      .i_tbl_wvalid      (i_tbl_wvalid),
      .o_tbl_wready      (o_tbl_wready),
      .i_tbl_wdata       (i_tbl_wdata),
      .i_tbl_wstrb       (i_tbl_wstrb),
      .i_tbl_wlast       (i_tbl_wlast),
      .o_tbl_bvalid      (o_tbl_bvalid),
      .i_tbl_bready      (i_tbl_bready),
      .o_tbl_bid         (o_tbl_bid),
      .o_tbl_bresp       (o_tbl_bresp),
      .o_bank_param      (bank_param),
      .o_bank_prior      (bank_prior),
      .o_bank_param2     (bank_param2),
      .o_bank_param3     (bank_param3),
      .o_bank_param4     (bank_param4),
      .o_bank_param5     (bank_param5),
      .o_bank_alpha      (bank_alpha),
      .o_bank_valid      (bank_valid),
      .o_bank_lock       (bank_lock),
      .i_bank_valid_set  (bank_valid_set),
      .i_bank_valid_clr  (bank_valid_clr),
      .i_select_wr       (select_wr),
      .i_select_bank     (select_bank),
      .i_delay           (delay),
      .i_arm_req         (arm_req),
      .i_arm_boundary    (arm_boundary),
      .o_arm_ack         (arm_ack),
      .o_arm_ok          (arm_ok),
      .i_time_step       (time_step),
      .i_slot_busy       (slot_busy),
      .i_slot_bank       (slot_bank),
      .o_active_bank     (active_bank),
      .o_switch_pending  (switch_pending),
      .o_bind_split      (bind_split),
      .o_bind_old        (bind_old),
      .o_bind_new        (bind_new),
      .o_bind_boundary   (bind_boundary),
      .o_floor_valid     (floor_valid),
      .o_floor_boundary  (floor_boundary),
      .o_ev_switch_done  (ev_switch_done),
      .o_ev_switch_cancel(ev_switch_cancel),
      .i_sched_rd_en     (sched_rd_en),
      .i_sched_rd_bank   (bp_bank),
      .i_sched_rd_addr   (sched_rd_addr),
      .i_sched_rd_use    (sched_rd_use),
      .o_sched_rd_data   (sched_rd_data),
      .o_sched_rd_flag   (sched_rd_flag),
      .i_dense_rd_en     (dense_rd_en),
      .i_dense_rd_bank   (osd_held_bank),
      .i_dense_rd_addr   (dense_rd_addr),
      .i_dense_rd_use    (dense_rd_use),
      .o_dense_rd_data   (dense_rd_data),
      .o_dense_rd_flag   (dense_rd_flag),
      .i_adj_rd_en       (adj_rd_en),
      .i_adj_rd_bank     (adj_rd_bank),
      .i_adj_rd_addr     (adj_rd_addr),
      .i_adj_rd_use      (adj_rd_use),
      .o_adj_rd_data     (adj_rd_data),
      .o_adj_rd_flag     (adj_rd_flag),
      .i_inject          (inject),
      .o_inject_used     (store_inject_used)
  );

  // REGISTERS, COUNTERS AND INTERRUPT
  lbo_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n_r),
      .i_port_rst_n      (i_rst_n),
      .i_ctl_awvalid     (i_ctl_awvalid),
      .o_ctl_awready     (o_ctl_awready),
      .i_ctl_awaddr      (i_ctl_awaddr),
      .i_ctl_wvalid      (i_ctl_wvalid),
      .o_ctl_wready      (o_ctl_wready),
      .i_ctl_wdata       (i_ctl_wdata),
      .i_ctl_wstrb       (i_ctl_wstrb),
      .o_ctl_bvalid      (o_ctl_bvalid),
      .i_ctl_bready      (i_ctl_bready),
      .o_ctl_bresp       (o_ctl_bresp),
      .i_ctl_arvalid     (i_ctl_arvalid),
      .o_ctl_arready     (o_ctl_arready),
      .i_ctl_araddr      (i_ctl_araddr),
      .o_ctl_rvalid      (o_ctl_rvalid),
      .i_ctl_rready      (i_ctl_rready),
      .o_ctl_rdata       (o_ctl_rdata),
      .o_ctl_rresp       (o_ctl_rresp),
      .o_enable          (enable),
      .o_delay           (delay),
      .o_sw_flush        (sw_flush),
      .o_bank_valid_set  (bank_valid_set),
      .o_bank_valid_clr  (bank_valid_clr),
      .o_select_wr       (select_wr),
      .o_select_bank     (select_bank),
      .o_arm_req         (arm_req),
      .o_arm_boundary    (arm_boundary),
      .i_arm_ack         (arm_ack),
      .i_arm_ok          (arm_ok),
      .i_active_bank     (active_bank),
      .i_bank_valid      (bank_valid),
      .i_bank_lock       (bank_lock),
      .i_switch_pending  (switch_pending),
      .i_floor_valid     (floor_valid),
      .i_floor_boundary  (floor_boundary),
      .i_slot_busy       (slot_busy),
      .i_rec_valid       (rec_valid),
      .i_rec             (rec_word),
      .i_ev_accepted     (adm_valid),
      .i_ev_released     (ev_released),
      .i_ev_status       (ev_status),
      .i_ev_overflow     (ev_overflow),
      .i_ev_he_error     (ev_he_error),
      .i_ev_he_fallback  (ev_he_fallback),
      .i_ev_time_step    (time_step),
      .i_ev_switch_done  (ev_switch_done),
      .i_ev_switch_cancel(ev_switch_cancel),
      .i_mem_report      (mem_report),
      .i_inject_used     (inject_used),
      .o_inject          (inject),
      .o_irq             (o_irq)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_engine_start :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) !(bp_start && bp_busy))
  else $error("BP engine started while busy");
  a_osd_start_idle :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) !(osd_start && osd_busy))
  else $error("OSD engine started while busy");
  a_dense_rd_bank :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
    dense_rd_en |-> (osd_held_bank == osd_bank))
  else $error("dense read bank differs from the bank of the OSD job");
  a_osd_busy_bank :
  assert property (@(posedge i_clk) disable iff (!rst_n_r)
    (osd_busy && !osd_start) |-> (osd_held_bank == osd_bank))
  else $error("OSD engine busy with a bank other than its job's");
  a_one_inject_use :
  assert property (@(posedge i_clk) disable iff (!rst_n_r) !(store_inject_used && osd_inject_used))
  else $error("one injection applied by two writers");
  a_cor_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_cor_tvalid))
  else $error("correction valid unknown");
`endif

endmodule
