// Stable counting sort of the posteriors, eight columns per cycle.
module lbo_sorter
  import lbo_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic                          i_abort,
    input  logic [ N_MAX-1:0][POST_W-1:0] i_post,
    input  logic [NCNT_W-1:0]             i_n,
    output logic [ N_OSD-1:0][ COL_W-1:0] o_perm,
    output logic                          o_done
);

  localparam int LANES = EVALUATORS;
  localparam int LANE_W = $clog2(LANES);
  localparam int GROUPS = N_MAX / LANES;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int OSD_GROUPS = N_OSD / LANES;  // fewest groups a pass covers
  localparam int KEYS = SORT_BINS + 1;  // the last key holds the columns at or above N
  localparam int KEY_W = BIN_W + 1;
  localparam logic [NCNT_W-1:0] TABLE_END = NCNT_W'(N_OSD);

  // SNAPSHOT
  logic [GROUPS-1:0][LANES-1:0][BIN_W-1:0] bin_r;

  // CONTROL
  logic                                    run_r;
  logic                                    pass_r;  // set in the placement pass
  logic [ GROUP_W-1:0]                     cnt_r;
  logic [ GROUP_W-1:0]                     group_last_r;
  logic [  NCNT_W-1:0]                     n_r;
  logic [  NCNT_W-1:0]                     group_count;
  logic                                    hist_r;
  logic                                    place_r;
  logic [ GROUP_W-1:0]                     group_r;
  logic                                    write_r;
  logic                                    last_r;
  logic                                    last_write_r;
  logic                                    done_r;

  // PIPELINE
  logic [   LANES-1:0][ KEY_W-1:0]         lane_key_r;
  logic [    KEYS-1:0][NCNT_W-1:0]         offset_r;  // next free position of each key
  logic [   LANES-1:0][NCNT_W-1:0]         pos_r;
  logic [   LANES-1:0][ COL_W-1:0]         col_r;
  logic [   N_OSD-1:0][ COL_W-1:0]         perm_r;

  logic [    KEYS-1:0][  LANE_W:0]         key_count;
  logic [   LANES-1:0][LANE_W-1:0]         lane_rank;
  logic [   LANES-1:0][NCNT_W-1:0]         lane_pos;

  // SNAPSHOT OF THE BINS
  // Sampled in every idle cycle, the last being the start cycle.
  always_ff @(posedge i_clk) begin
    if (!run_r) begin
      for (int col = 0; col < N_MAX; col++) begin
        bin_r[col/LANES][col%LANES] <= sort_bin($signed(i_post[col]));
      end
    end
  end

  // PASS LENGTH
  // A pass covers max(N, N_OSD) columns rounded up to a group, so that every
  // OSD position is written even when N < N_OSD.
  assign group_count = (i_n + NCNT_W'(LANES - 1)) >> LANE_W;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      n_r <= i_n;
      if (group_count > NCNT_W'(OSD_GROUPS)) begin
        group_last_r <= GROUP_W'(group_count - 1'b1);
      end else begin
        group_last_r <= GROUP_W'(OSD_GROUPS - 1);
      end
    end
  end

  // PASS CONTROL
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      run_r  <= 1'b0;
      pass_r <= 1'b0;
      cnt_r  <= '0;
    end else if (i_start) begin
      run_r  <= 1'b1;
      pass_r <= 1'b0;
      cnt_r  <= '0;
    end else if (run_r) begin
      cnt_r <= cnt_r + 1'b1;
      if (cnt_r == group_last_r) begin
        cnt_r  <= '0;
        pass_r <= 1'b1;
        if (pass_r) run_r <= 1'b0;
      end
    end
  end

  // ISSUE ONE GROUP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      hist_r  <= 1'b0;
      place_r <= 1'b0;
      last_r  <= 1'b0;
    end else begin
      hist_r  <= run_r && !pass_r;
      place_r <= run_r && pass_r;
      last_r  <= run_r && pass_r && cnt_r == group_last_r;
    end
  end

  // A column at or above N takes the last key, whatever its posterior.
  always_ff @(posedge i_clk) begin
    if (run_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (NCNT_W'({cnt_r, LANE_W'(lane)}) >= n_r) begin
          lane_key_r[lane] <= KEY_W'(KEYS - 1);
        end else begin
          lane_key_r[lane] <= {1'b0, bin_r[cnt_r][lane]};
        end
      end
      group_r <= cnt_r;
    end
  end

  // KEY COUNTS AND RANK INSIDE THE GROUP
  always_comb begin
    for (int key = 0; key < KEYS; key++) begin
      key_count[key] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (hist_r) begin
          key_count[key] = key_count[key] + (LANE_W + 1)'(int'(lane_key_r[lane]) < key);
        end else begin
          key_count[key] = key_count[key] + (LANE_W + 1)'(int'(lane_key_r[lane]) == key);
        end
      end
    end
    for (int lane = 0; lane < LANES; lane++) begin
      lane_rank[lane] = '0;
      for (int other = 0; other < lane; other++) begin
        lane_rank[lane] = lane_rank[lane] + LANE_W'(lane_key_r[other] == lane_key_r[lane]);
      end
      // A key with its top bit set is always the last key.
      if (lane_key_r[lane][BIN_W]) begin
        lane_pos[lane] = offset_r[KEYS-1] + NCNT_W'(lane_rank[lane]);
      end else begin
        lane_pos[lane] = offset_r[lane_key_r[lane][BIN_W-1:0]] + NCNT_W'(lane_rank[lane]);
      end
    end
  end

  // HISTOGRAM, THEN PLACEMENT
  // The histogram pass counts the keys below each key, which leaves every
  // offset at the start of its key without a prefix pass.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      offset_r <= '0;
    end else if (hist_r || place_r) begin
      for (int key = 0; key < KEYS; key++) begin
        offset_r[key] <= offset_r[key] + NCNT_W'(key_count[key]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      write_r      <= 1'b0;
      last_write_r <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      write_r      <= place_r;
      last_write_r <= last_r;
      done_r       <= last_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (place_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        pos_r[lane] <= lane_pos[lane];
        col_r[lane] <= {group_r, LANE_W'(lane)};
      end
    end
  end

  // PERMUTATION TABLE, EIGHT WRITE PORTS
  // Only the first N_OSD sorted positions are kept, and a write past them is
  // dropped.
  always_ff @(posedge i_clk) begin
    if (write_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (pos_r[lane] < TABLE_END) perm_r[OSD_COL_W'(pos_r[lane])] <= col_r[lane];
      end
    end
  end

  assign o_perm = perm_r;
  assign o_done = done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lanes_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    N_MAX % LANES == 0 && N_OSD % LANES == 0 && OSD_GROUPS >= 2 && N_OSD <= N_MAX)
  else $error("build size does not divide into sort lanes");

  a_positions_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    place_r |-> int'(lane_pos[LANES-1]) < LANES * (int'(group_last_r) + 1))
  else $error("placement position past the sorted columns");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r)
  else $error("sort started while running, so the snapshot missed it");

  // The sort ends 2 G + 3 cycles after its start, G groups a pass.
  int sort_cycle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sort_cycle <= -1;
    end else if (i_start) begin
      sort_cycle <= 1;
    end else if (sort_cycle >= 0) begin
      sort_cycle <= o_done ? -1 : sort_cycle + 1;
    end
  end

  a_done_in_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sort_cycle > 0 |-> o_done == (sort_cycle == 2 * (int'(group_last_r) + 1) + 3))
  else $error("sort ends off its cycle");
`endif

endmodule
