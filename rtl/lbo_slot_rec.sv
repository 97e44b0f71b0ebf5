// Record, pivot map and cutoff time of one job slot.
module lbo_slot_rec
  import lbo_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic       [       TIME_W-1:0]            i_time_base,
    input  logic                                      i_step_now,
    input  logic                                      i_admit,
    input  logic       [     JOB_ID_W-1:0]            i_adm_job_id,
    input  logic                                      i_adm_bank,
    input  logic       [       TIME_W-1:0]            i_adm_capture,
    input  logic       [       TIME_W-1:0]            i_adm_release,
    input  logic       [        M_MAX-1:0]            i_adm_syndrome,
    input  logic       [        M_MAX-1:0][ MU_W-1:0] i_adm_mu,
    input  logic                                      i_adm_soft,
    input  logic                                      i_adm_window,
    input  logic                                      i_adm_start,
    input  logic                                      i_adm_wait,
    input  logic       [        N_MAX-1:0]            i_adm_erase,
    input  logic       [        N_MAX-1:0]            i_adm_hd,
    input  logic       [        TAG_W-1:0]            i_adm_tag,
    input  logic                                      i_take,
    input  logic       [        M_MAX-1:0]            i_take_carry,
    input  logic                                      i_take_void,
    input  logic                                      i_hd_wr,
    input  logic       [        N_MAX-1:0]            i_hd,
    input  logic       [        M_MAX-1:0]            i_flips,
    input  logic       [       ITER_W-1:0]            i_iters,
    input  logic                                      i_conv,
    input  logic                                      i_map_wr,
    input  logic       [        COL_W-1:0]            i_map_col,
    input  map_entry_t                                i_map_entry,
    input  logic                                      i_osd0_wr,
    input  logic       [       MCNT_W-1:0]            i_osd0_rank,
    input  logic                                      i_osd0_inconsistent,
    input  logic       [        M_MAX-1:0]            i_osd0_sol,
    input  logic                                      i_best_wr,
    input  logic       [        M_MAX-1:0]            i_best_sol,
    input  logic       [REC_FLIPS_MAX-1:0]            i_best_flip_valid,
    input  logic       [REC_FLIPS_MAX-1:0][COL_W-1:0] i_best_flip_col,
    input  logic       [     SCORED_W-1:0]            i_best_scored,
    input  logic                                      i_best_complete,
    input  logic                                      i_mem_error,
    input  logic       [         RAMS-1:0]            i_mark_ce,
    input  logic       [         RAMS-1:0]            i_mark_ue,
    input  logic                                      i_cut,
    input  logic                                      i_released,
    input  logic                                      i_free,
    output slot_rec_t                                 o_rec,
    output pivot_col_t [        M_MAX-1:0]            o_pivots,
    output logic       [        N_MAX-1:0]            o_erase,
    output logic       [        M_MAX-1:0][ MU_W-1:0] o_mu,
    output logic       [        M_MAX-1:0]            o_osd_syndrome,
    output logic       [        TAG_W-1:0]            o_tag,
    output logic                                      o_wait,
    output logic       [         RAMS-1:0]            o_mark_ce,
    output logic       [         RAMS-1:0]            o_mark_ue,
    output logic                                      o_cut_done,
    output logic                                      o_cut_hit
);

  localparam int HALF_W = TIME_W / 2;
  localparam logic [HALF_W:0] LEAD = (HALF_W + 1)'(CUTOFF_LEAD + 1);  // decided a cycle ahead

  // CONTROL
  logic                                      busy_r;
  logic                                      busy_nxt;
  logic                                      released_r;
  logic                                      released_nxt;
  logic                                      cut_r;
  logic                                      cut_nxt;
  logic                                      arm_pending_r;
  logic                                      armed_r;
  logic                                      cut_hit_r;
  logic                                      window_r;
  logic                                      start_r;
  logic                                      wait_r;
  logic                                      wait_nxt;
  logic                                      taken_r;
  logic                                      taken_nxt;

  // RECORD FIELDS
  // The hard decision and the erasure map stay in flops. BP writes the whole
  // hard decision in one cycle, and the banks read the whole map.
  logic       [     JOB_ID_W-1:0]            job_id_r;
  logic                                      bank_r;
  logic       [       TIME_W-1:0]            release_r;
  logic       [       TIME_W-1:0]            capture_r;
  status_e                                   status_r;
  logic       [       ITER_W-1:0]            iters_r;
  logic       [       MCNT_W-1:0]            rank_r;
  logic       [     SCORED_W-1:0]            scored_r;
  logic       [        N_MAX-1:0]            hd_r;
  logic       [        M_MAX-1:0]            sol_r;
  logic       [REC_FLIPS_MAX-1:0]            flip_valid_r;
  logic       [REC_FLIPS_MAX-1:0][COL_W-1:0] flip_col_r;
  logic       [        M_MAX-1:0]            syndrome_r;
  logic                                      soft_r;
  logic       [        M_MAX-1:0][ MU_W-1:0] mu_r;
  logic       [        M_MAX-1:0]            flips_r;
  logic       [        M_MAX-1:0]            osd_syndrome_r;  // syndrome xor flips
  logic       [        N_MAX-1:0]            erase_r;
  logic       [        TAG_W-1:0]            tag_r;
  pivot_col_t [        M_MAX-1:0]            pivot_r;

  // MEMORY ERROR STATE
  logic                                      mem_error_r;
  logic       [         RAMS-1:0]            mark_ce_r;
  logic       [         RAMS-1:0]            mark_ue_r;

  // CUTOFF DECISION TIME, R - CUTOFF_LEAD - 1 IN TWO HALVES
  logic       [         HALF_W:0]            cut_lo_diff;
  logic       [       HALF_W-1:0]            cut_lo_r;
  logic                                      cut_borrow_r;
  logic       [       HALF_W-1:0]            cut_hi_r;

  // SLOT STATE
  always_comb begin
    busy_nxt = busy_r;
    released_nxt = released_r;
    cut_nxt = cut_r;
    wait_nxt = wait_r;
    taken_nxt = taken_r;
    if (i_admit) begin
      busy_nxt = 1'b1;
      released_nxt = 1'b0;
      cut_nxt = 1'b0;
      wait_nxt = i_adm_wait;
      taken_nxt = !i_adm_wait;
    end else if (i_free) begin
      busy_nxt = 1'b0;
      wait_nxt = 1'b0;
    end else begin
      if (i_take) begin
        wait_nxt  = 1'b0;
        taken_nxt = 1'b1;
      end
      if (i_cut) begin
        cut_nxt = 1'b1;
      end
      if (i_released) begin
        released_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      released_r <= 1'b0;
      cut_r <= 1'b0;
      arm_pending_r <= 1'b0;
      armed_r <= 1'b0;
      window_r <= 1'b0;
      start_r <= 1'b0;
      wait_r <= 1'b0;
      taken_r <= 1'b0;
    end else begin
      busy_r <= busy_nxt;
      released_r <= released_nxt;
      cut_r <= cut_nxt;
      wait_r <= wait_nxt;
      taken_r <= taken_nxt;
      if (i_admit) begin
        window_r <= i_adm_window;
        start_r  <= i_adm_start;
      end
      arm_pending_r <= i_admit;
      armed_r <= (armed_r && !i_admit) || arm_pending_r;
    end
  end

  // CUTOFF TIME
  assign cut_lo_diff = {1'b0, i_adm_release[HALF_W-1:0]} - LEAD;

  always_ff @(posedge i_clk) begin
    if (i_admit) begin
      cut_lo_r <= cut_lo_diff[HALF_W-1:0];
      cut_borrow_r <= cut_lo_diff[HALF_W];
    end
    if (arm_pending_r) begin
      cut_hi_r <= release_r[TIME_W-1:HALF_W] - HALF_W'(cut_borrow_r);
    end
  end

  // The cutoff is decided in the cycle before it, so that it leaves from a flop.
  // A time step in the deciding cycle leaves the next cycle without an
  // expected time, so no cutoff falls in it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cut_hit_r <= 1'b0;
    end else begin
      cut_hit_r <= busy_r && armed_r && !cut_r && !i_cut && !i_free && !i_step_now
          && (i_time_base == {cut_hi_r, cut_lo_r});
    end
  end

  assign o_cut_hit  = cut_hit_r;
  assign o_cut_done = cut_r;

  // ADMISSION FIELDS
  always_ff @(posedge i_clk) begin
    if (i_admit) begin
      job_id_r <= i_adm_job_id;
      bank_r <= i_adm_bank;
      release_r <= i_adm_release;
      capture_r <= i_adm_capture;
      soft_r <= i_adm_soft;
      mu_r <= i_adm_mu;
      erase_r <= i_adm_erase;
      tag_r <= i_adm_tag;
    end
  end

  // CARRY TAKE
  logic [M_MAX-1:0] take_carry;

  assign take_carry = i_take ? i_take_carry : '0;

  // BP RESULTS
  always_ff @(posedge i_clk) begin
    if (i_admit) begin
      hd_r <= i_adm_hd;
    end else if (i_hd_wr) begin
      hd_r <= i_hd;
    end
  end

  // The OSD engine takes s xor f from its own register, so the handover path
  // from the slot select has no XOR in it. A convergence keeps the flips of
  // the hard decision it converged on, and OSD keeps those of the handover.
  // The carry is taken before BP starts, while the flips are still 0.
  always_ff @(posedge i_clk) begin
    if (i_admit) begin
      syndrome_r <= i_adm_syndrome ^ take_carry;
    end else if (i_take) begin
      syndrome_r <= syndrome_r ^ take_carry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_admit) begin
      flips_r <= '0;
      osd_syndrome_r <= i_adm_syndrome ^ take_carry;
    end else if (i_take) begin
      osd_syndrome_r <= syndrome_r ^ take_carry;
    end else if (i_hd_wr) begin
      flips_r <= i_flips;
      osd_syndrome_r <= syndrome_r ^ i_flips;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_admit) begin
      iters_r <= '0;
    end else if (i_hd_wr || i_conv) begin
      iters_r <= i_iters;
    end
  end

  // STATUS AND OSD RESULTS
  always_ff @(posedge i_clk) begin
    if (i_admit) begin
      status_r <= ST_BP_HD;
      rank_r <= '0;
      scored_r <= '0;
      sol_r <= '0;
      flip_valid_r <= '0;
      flip_col_r <= '0;
    end else if (i_conv) begin
      status_r <= ST_BP_CONVERGED;
    end else if (i_osd0_wr) begin
      rank_r <= i_osd0_rank;
      if (i_osd0_inconsistent) begin
        status_r <= ST_OSD_INCONSISTENT;
      end else begin
        status_r <= ST_OSD0;
        scored_r <= SCORED_W'(1);
        sol_r <= i_osd0_sol;
        flip_valid_r <= '0;
      end
    end else if (i_best_wr) begin
      status_r <= i_best_complete ? ST_SWEEP_COMPLETE : ST_SWEEP_PARTIAL;
      scored_r <= i_best_scored;
      sol_r <= i_best_sol;
      flip_valid_r <= i_best_flip_valid;
      flip_col_r <= i_best_flip_col;
    end
  end

  // MEMORY ERROR FLAG AND MARKS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_error_r <= 1'b0;
      mark_ce_r   <= '0;
      mark_ue_r   <= '0;
    end else if (i_admit) begin
      mem_error_r <= i_take_void;
      mark_ce_r   <= '0;
      mark_ue_r   <= '0;
    end else begin
      mem_error_r <= mem_error_r || i_mem_error || i_take_void;
      mark_ce_r   <= mark_ce_r | i_mark_ce;
      mark_ue_r   <= mark_ue_r | i_mark_ue;
    end
  end

  // PIVOT MAP
  // The map is kept by pivot row, one column index per row, rather than by
  // column. Only OSD columns can be pivots, each on its own row, so M_MAX
  // entries hold every pivot, and the admission clears M_MAX valid bits
  // instead of N_MAX flags. The egress scatters the rows onto its beat. A
  // non-pivot write leaves the map as it is, because every column is retired
  // once per job and the admission has already marked it non-pivot.
  always_ff @(posedge i_clk) begin
    for (int r = 0; r < M_MAX; r++) begin
      if (i_admit) begin
        pivot_r[r].valid <= 1'b0;
      end else if (i_map_wr && i_map_entry.pivot && (i_map_entry.row == ROW_W'(r))) begin
        pivot_r[r].valid <= 1'b1;
      end
      if (i_map_wr && i_map_entry.pivot && (i_map_entry.row == ROW_W'(r))) begin
        pivot_r[r].col <= i_map_col;
      end
    end
  end

  // RECORD OUT
  always_comb begin
    o_rec.busy = busy_r;
    o_rec.released = released_r;
    o_rec.job_id = job_id_r;
    o_rec.bank = bank_r;
    o_rec.release_time = release_r;
    o_rec.capture_time = capture_r;
    o_rec.status = status_r;
    o_rec.iters = iters_r;
    o_rec.rank = rank_r;
    o_rec.scored = scored_r;
    o_rec.hd = hd_r;
    o_rec.sol = sol_r;
    o_rec.flip_valid = flip_valid_r;
    o_rec.flip_col = flip_col_r;
    o_rec.syndrome = syndrome_r;
    o_rec.soft_syn = soft_r;
    o_rec.window = window_r;
    o_rec.start = start_r;
    o_rec.taken = taken_r;
    o_rec.flips = flips_r;
    o_rec.mem_error = mem_error_r;
  end

  assign o_pivots = pivot_r;
  assign o_erase = erase_r;
  assign o_mu = mu_r;
  assign o_osd_syndrome = osd_syndrome_r;
  assign o_tag = tag_r;
  assign o_wait = wait_r;
  assign o_mark_ce = mark_ce_r;
  assign o_mark_ue = mark_ue_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_admit_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit |-> !busy_r)
  else $error("admission into a busy slot");

  a_cut_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cut |-> (busy_r && !cut_r))
  else $error("cutoff of a free or already cut slot");

  a_release_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_released |-> (busy_r && cut_r && !released_r))
  else $error("header sent twice or before the cutoff");

  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free |-> busy_r)
  else $error("free slot released again");

  a_no_map_at_admit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit |-> !i_map_wr)
  else $error("map write in the admission cycle");

  a_pivot_row_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_map_wr && i_map_entry.pivot) |-> !pivot_r[i_map_entry.row].valid)
  else $error("second pivot column on one row");

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cut_r |-> !(i_hd_wr || i_conv || i_map_wr || i_osd0_wr || i_best_wr))
  else $error("record written after its cutoff");

  a_armed_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit |-> ##2 armed_r)
  else $error("cutoff time not ready two cycles after admission");

  a_erase_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_admit |=> (erase_r === $past(
      erase_r
  )))
  else $error("erasure map changed outside admission");

  a_mem_error_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mem_error || (|i_mark_ce) || (|i_mark_ue)) |-> (busy_r && !i_admit))
  else $error("memory error taken by a free slot");

  a_mem_error_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cut_r |-> !i_mem_error)
  else $error("memory error set after the cutoff");

  a_hard_no_flips :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (busy_r && !soft_r) |-> (flips_r == '0))
  else $error("flips recorded for a hard job");

  a_osd_syndrome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    busy_r |-> (osd_syndrome_r == (syndrome_r ^ flips_r)))
  else $error("OSD syndrome differs from s xor f");

  a_soft_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_admit |=> ((mu_r === $past(
      mu_r
  )) && (soft_r === $past(
      soft_r
  ))))
  else $error("mu or soft bit changed outside admission");

  a_take_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> (i_admit ? (i_adm_window && !i_adm_wait) : (busy_r && window_r && wait_r)))
  else $error("carry taken by a job that is not a waiting window job");

  a_take_before_bp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take |-> !(i_hd_wr || i_conv || i_map_wr || i_osd0_wr || i_best_wr))
  else $error("engine write in the cycle of the carry take");

  a_engine_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_hd_wr || i_conv || i_map_wr || i_osd0_wr || i_best_wr) |-> taken_r)
  else $error("engine write before the carry take");

  a_wait_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r |-> (busy_r && window_r && !taken_r))
  else $error("slot waits for the carry outside a window job");

  a_take_void_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_void |-> (i_take && !(i_admit ? i_adm_start : start_r)))
  else $error("memory flag of a void carry outside a take");

  a_taken_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && busy_r && taken_r && !i_admit |=> taken_r)
  else $error("taken bit cleared while the job holds the slot");

  a_hit_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cut_hit |-> (busy_r && !cut_r))
  else $error("cutoff decided for a free or already cut slot");
`endif

endmodule
