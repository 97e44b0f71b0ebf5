// Unit testbench of the elimination array against galois vectors.
module tb_lbo_gf2_elim;
  import lbo_pkg::*;

  localparam int RESULT_LAT = 2;  // last step to final syndrome column
  localparam int LINE_CHARS = 512;

  logic              clk;
  logic              rst_n;
  logic              start;
  logic [ M_MAX-1:0] syndrome;
  logic              shift;
  logic [ M_MAX-1:0] col;
  logic              step;
  logic              retire_valid;
  logic              retire_pivot;
  logic [ ROW_W-1:0] retire_row;
  logic [ M_MAX-1:0] retire_row_oh;
  logic [ M_MAX-1:0] retire_col;
  logic [ M_MAX-1:0] pivot_rows;
  logic [MCNT_W-1:0] rank;
  logic [ M_MAX-1:0] syndrome_out;

  lbo_gf2_elim u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_syndrome     (syndrome),
      .i_shift        (shift),
      .i_col          (col),
      .i_step         (step),
      .o_retire_valid (retire_valid),
      .o_retire_pivot (retire_pivot),
      .o_retire_row   (retire_row),
      .o_retire_row_oh(retire_row_oh),
      .o_retire_col   (retire_col),
      .o_pivot_rows   (pivot_rows),
      .o_rank         (rank),
      .o_syndrome     (syndrome_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CASE DATA
  int               case_id;
  int               case_n;
  int               case_m;
  int               exp_rank;
  int               exp_inconsistent;
  logic [M_MAX-1:0] case_syn;
  logic [M_MAX-1:0] case_col         [N_MAX];
  logic             exp_pivot        [N_MAX];
  logic [M_MAX-1:0] exp_coef         [N_MAX];  // expansion over the pivots in order
  logic [M_MAX-1:0] exp_sol;

  // OBSERVED
  int               cycle;
  int               step_cycle       [N_MAX];
  int               retire_cycle     [N_MAX];
  int               retire_count;
  logic             got_pivot        [N_MAX];
  logic [ROW_W-1:0] got_row          [N_MAX];
  logic [M_MAX-1:0] got_col          [N_MAX];

  int               errors;
  int               cases_run;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && retire_valid) begin
      if (retire_count < N_MAX) begin
        retire_cycle[retire_count] = cycle;
        got_pivot[retire_count]    = retire_pivot;
        got_row[retire_count]      = retire_row;
        got_col[retire_count]      = retire_col;
        if (retire_pivot && (retire_row_oh != (M_MAX'(1) << retire_row))) begin
          $error("case %0d: one-hot and encoded retire rows differ", case_id);
          errors++;
        end
      end
      retire_count++;
    end
  end

  function automatic void fail(input string message);
    $error("case %0d: %s", case_id, message);
    errors++;
  endfunction

  // CHECKS
  task automatic check_case();
    logic [M_MAX-1:0] pivot_row_set;
    logic [ROW_W-1:0] row_of         [$];
    int               ones_off_pivot;
    pivot_row_set = '0;

    if (retire_count != case_n) begin
      fail($sformatf("%0d columns retired, expected %0d", retire_count, case_n));
      return;
    end
    for (int k = 0; k < case_n; k++) begin
      if (retire_cycle[k] != step_cycle[k] + 1) begin
        fail($sformatf(
             "column %0d retired %0d cycles after its step", k, retire_cycle[k] - step_cycle[k]));
      end
      if (got_pivot[k] != exp_pivot[k]) begin
        fail($sformatf("column %0d pivot %0b, expected %0b", k, got_pivot[k], exp_pivot[k]));
      end
      if (got_pivot[k]) begin
        if (int'(got_row[k]) >= case_m) fail($sformatf("pivot row %0d past M", got_row[k]));
        if (pivot_row_set[got_row[k]]) fail($sformatf("pivot row %0d used twice", got_row[k]));
        pivot_row_set[got_row[k]] = 1'b1;
        row_of.push_back(got_row[k]);
      end
    end
    if (errors != 0) return;

    if (int'(rank) != exp_rank) fail($sformatf("rank %0d, expected %0d", rank, exp_rank));
    if (pivot_rows != pivot_row_set) fail("pivot row set differs from the retired pivots");

    // Reduced non-pivot columns on the pivot basis
    for (int k = 0; k < case_n; k++) begin
      if (!exp_pivot[k]) begin
        for (int j = 0; j < row_of.size(); j++) begin
          if (got_col[k][row_of[j]] != exp_coef[k][j]) begin
            fail($sformatf(
                 "column %0d: coefficient of pivot %0d is %0b", k, j, got_col[k][row_of[j]]));
          end
        end
        if ((got_col[k] & ~pivot_row_set) != '0) begin
          fail($sformatf("column %0d has a one on a non-pivot row", k));
        end
      end
    end

    // OSD-0 solution and consistency
    ones_off_pivot = $countones(syndrome_out & ~pivot_row_set);
    if (exp_inconsistent != 0) begin
      if (ones_off_pivot == 0) fail("inconsistent syndrome not detected");
    end else begin
      if (ones_off_pivot != 0) fail("consistent syndrome left a one on a non-pivot row");
      for (int j = 0; j < row_of.size(); j++) begin
        if (syndrome_out[row_of[j]] != exp_sol[j]) begin
          fail($sformatf("OSD-0 bit of pivot %0d is %0b", j, syndrome_out[row_of[j]]));
        end
      end
    end
  endtask

  // STIMULUS
  task automatic run_case();
    logic [M_MAX-1:0] final_syn;
    logic [M_MAX-1:0] final_rows;
    @(negedge clk);
    start    = 1'b1;
    syndrome = case_syn;
    @(negedge clk);
    start        = 1'b0;
    retire_count = 0;

    // Load with random gaps, zero padding past N
    for (int k = 0; k < N_MAX; k++) begin
      while ($urandom_range(3) == 0) @(negedge clk);
      shift = 1'b1;
      col   = (k < case_n) ? case_col[k] : '0;
      @(negedge clk);
      shift = 1'b0;
      col   = 'x;
    end
    repeat ($urandom_range(2)) @(negedge clk);

    for (int k = 0; k < case_n; k++) begin
      step          = 1'b1;
      step_cycle[k] = cycle;
      @(negedge clk);
    end
    step = 1'b0;

    // Results are final RESULT_LAT cycles after the last step and stay put
    repeat (RESULT_LAT - 1) @(negedge clk);
    if (cycle != step_cycle[case_n-1] + RESULT_LAT) fail("result sampled on the wrong cycle");
    check_case();
    final_syn  = syndrome_out;
    final_rows = pivot_rows;
    repeat (3) @(negedge clk);
    if (syndrome_out != final_syn || pivot_rows != final_rows) fail("results moved after the end");
    cases_run++;
  endtask

  // VECTOR FILE
  initial begin
    int    file;
    string path;
    string root;
    string build;
    string line;
    string tag;
    int    index;
    int    pivot;

    errors    = 0;
    cases_run = 0;
    cycle     = 0;
    rst_n     = 1'b0;
    start     = 1'b0;
    shift     = 1'b0;
    step      = 1'b0;
    syndrome  = '0;
    col       = '0;
    if (!$value$plusargs("cases=%s", path)) begin
      case (N_MAX)
        64: build = "small";
        128: build = "layout";
        default: build = "full";
      endcase
      if ($value$plusargs("ROOT=%s", root))
        path = {root, "/dv/unit/gf2_elim/cases/", build, ".txt"};
      else path = {"cases/", build, ".txt"};
    end
    void'($urandom(7));

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "TEST gf2_elim FAIL cannot open %s", path);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() < 2 || line.substr(0, 1) == "//") continue;
      void'($sscanf(line, "%s", tag));
      if (tag == "case") begin
        if ($sscanf(
                line, "case %d %d %d %d %d", case_id, case_n, case_m, exp_rank, exp_inconsistent
            ) != 5 || case_n > N_MAX || case_m > M_MAX) begin
          $fatal(1, "TEST gf2_elim FAIL unparsed line: %s", line);
        end
      end else if (tag == "syn") begin
        if ($sscanf(line, "syn %h", case_syn) != 1)
          $fatal(1, "TEST gf2_elim FAIL unparsed: %s", line);
      end else if (tag == "col") begin
        if ($sscanf(line, "col %d", index) != 1 || index >= N_MAX) begin
          $fatal(1, "TEST gf2_elim FAIL unparsed line: %s", line);
        end
        if ($sscanf(
                line, "col %d %h %d %h", index, case_col[index], pivot, exp_coef[index]
            ) != 4) begin
          $fatal(1, "TEST gf2_elim FAIL unparsed line: %s", line);
        end
        exp_pivot[index] = (pivot != 0);
      end else if (tag == "sol") begin
        if ($sscanf(line, "sol %h", exp_sol) != 1)
          $fatal(1, "TEST gf2_elim FAIL unparsed: %s", line);
        run_case();
      end else if (tag == "done") begin
        break;
      end else begin
        $fatal(1, "TEST gf2_elim FAIL unparsed line: %s", line);
      end
    end
    $fclose(file);

    if (tag != "done") $fatal(1, "TEST gf2_elim FAIL vector file ends early");
    if (cases_run == 0) $fatal(1, "TEST gf2_elim FAIL no cases run");
    if (errors != 0) $fatal(1, "TEST gf2_elim FAIL %0d errors in %0d cases", errors, cases_run);
    $display("TEST gf2_elim PASS %0d cases (N_MAX %0d, M_MAX %0d)", cases_run, N_MAX, M_MAX);
    $finish;
  end

endmodule
