// Elimination array driven as the OSD engine drives it.
module lbo_gf2_elim_drive
  import lbo_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_go,        // start a job from idle
    input  logic              i_abort,
    input  logic              i_wait,      // stall between phases
    input  logic [NCNT_W-1:0] i_n,
    input  logic [ M_MAX-1:0] i_syndrome,
    input  logic [ M_MAX-1:0] i_col,
    output logic              o_retire_valid,
    output logic              o_retire_pivot,
    output logic [ ROW_W-1:0] o_retire_row,
    output logic [ M_MAX-1:0] o_retire_row_oh,
    output logic [ M_MAX-1:0] o_retire_col,
    output logic [ M_MAX-1:0] o_pivot_rows,
    output logic [MCNT_W-1:0] o_rank,
    output logic [ M_MAX-1:0] o_syndrome,
    output logic              o_in_span
);

  typedef enum logic [2:0] {
    DR_IDLE,
    DR_SORT,
    DR_LOAD,
    DR_GAP,
    DR_ELIM
  } drive_e;

  // A job starts, waits out its sort, shifts in N_OSD columns, waits, and
  // takes n consecutive steps with n at most N_OSD. An abort ends it at any
  // point, a step still being taken in the abort cycle, and the next job
  // starts again with a full load.
  drive_e              state_r;
  logic   [NCNT_W-1:0] count_r;
  logic   [NCNT_W-1:0] n_r;
  logic                start;
  logic                shift;
  logic                step;

  assign start = (state_r == DR_IDLE) && i_go && !i_abort;
  assign shift = (state_r == DR_LOAD) && !i_abort;
  assign step  = (state_r == DR_ELIM) && (count_r < n_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= DR_IDLE;
      count_r <= '0;
    end else begin
      case (state_r)
        DR_IDLE: begin
          if (start) begin
            state_r <= DR_SORT;
            n_r <= (i_n > NCNT_W'(N_OSD)) ? NCNT_W'(N_OSD) : i_n;
          end
        end
        DR_SORT: begin
          if (!i_wait) begin
            state_r <= DR_LOAD;
            count_r <= '0;
          end
        end
        DR_LOAD: begin
          count_r <= count_r + 1'b1;
          if (count_r == NCNT_W'(N_OSD - 1)) state_r <= DR_GAP;
        end
        DR_GAP: begin
          if (!i_wait) begin
            state_r <= DR_ELIM;
            count_r <= '0;
          end
        end
        default: begin
          count_r <= count_r + 1'b1;
          if (count_r >= n_r) state_r <= DR_IDLE;
        end
      endcase
    end
  end

  lbo_gf2_elim u_elim (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start),
      .i_syndrome     (i_syndrome),
      .i_shift        (shift),
      .i_col          (i_col),
      .i_step         (step),
      .i_abort        (i_abort),
      .o_retire_valid (o_retire_valid),
      .o_retire_pivot (o_retire_pivot),
      .o_retire_row   (o_retire_row),
      .o_retire_row_oh(o_retire_row_oh),
      .o_retire_col   (o_retire_col),
      .o_pivot_rows   (o_pivot_rows),
      .o_rank         (o_rank),
      .o_syndrome     (o_syndrome),
      .o_in_span      (o_in_span)
  );

endmodule
