// Unit testbench of the elimination's span flag and the cluster labeller against set-based vectors.
module tb_lbo_cluster_label;
  import lbo_pkg::*;

  localparam int SORT_WAIT = 3;  // start to the first column shift
  localparam int LOAD_GAP = 5;  // last shift to the first step, as in the engine
  localparam int E0_AFTER_STEP = ELIM_FILL + OSD0_CYCLES - 1;  // last step + 1 to E0
  localparam int DONE_LAT = 9;  // first step + k* to the done flag
  localparam int LINE_CHARS = 512;

  logic clk;
  logic rst_n;
  logic start;
  logic [M_MAX-1:0] syndrome;
  logic shift;
  logic [M_MAX-1:0] shift_col;
  logic step;
  logic abort;
  logic enable;

  logic retire_valid;
  logic retire_pivot;
  logic [ROW_W-1:0] retire_row;
  logic [M_MAX-1:0] retire_row_oh;
  logic [M_MAX-1:0] retire_col;
  logic [M_MAX-1:0] pivot_rows;
  logic [MCNT_W-1:0] rank;
  logic [M_MAX-1:0] syndrome_out;
  logic in_span;

  logic rd_issue;
  logic [OSD_COL_W-1:0] rd_pos;
  mem_flag_t rd_flag;
  logic [M_MAX-1:0] label_col;
  logic done;
  mem_flag_t flag;
  logic [OSD_CNT_W-1:0] region_np;
  logic [N_OSD-1:0][CLUSTER_ID_W-1:0] np_cluster;

  lbo_gf2_elim u_elim (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_syndrome     (syndrome),
      .i_shift        (shift),
      .i_col          (shift_col),
      .i_step         (step),
      .i_abort        (abort),
      .o_retire_valid (retire_valid),
      .o_retire_pivot (retire_pivot),
      .o_retire_row   (retire_row),
      .o_retire_row_oh(retire_row_oh),
      .o_retire_col   (retire_col),
      .o_pivot_rows   (pivot_rows),
      .o_rank         (rank),
      .o_syndrome     (syndrome_out),
      .o_in_span      (in_span)
  );

  lbo_cluster_label u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_abort       (abort),
      .i_enable      (enable),
      .i_retire_valid(retire_valid),
      .i_retire_pivot(retire_pivot),
      .i_in_span     (in_span),
      .o_rd_issue    (rd_issue),
      .o_rd_pos      (rd_pos),
      .i_rd_flag     (rd_flag),
      .i_col         (label_col),
      .o_done        (done),
      .o_flag        (flag),
      .o_region_np   (region_np),
      .o_np_cluster  (np_cluster)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // CASE DATA
  int case_id;
  int case_n;
  int case_m;
  int exp_kstar;  // -1 when s' is out of the span
  int exp_np;
  int exp_ce;
  int exp_ue;
  logic [M_MAX-1:0] case_syn;
  logic [M_MAX-1:0] case_col[N_OSD];
  logic case_pivot[N_OSD];
  logic [1:0] case_flag[N_OSD];  // bit 0 CE, bit 1 UE on the label read
  int exp_cluster[N_OSD];

  int errors;
  int cases_run;
  int cycle;
  int step_first;
  int done_cycle;
  int reads[$];
  int read_cycles[$];
  int span_rise;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    $error("case %0d: %s", case_id, message);
    errors++;
  endfunction

  // DENSE READ PATH
  // The engine registers a label read a cycle after its issue, and the RAM
  // returns data and flags two cycles later. The column then sits one cycle in
  // the loader's register, which holds unrelated data between label columns.
  logic [4:1] read_valid;
  logic [OSD_COL_W-1:0] read_pos[5];

  always @(posedge clk) begin
    read_valid <= {read_valid[3:1], rd_issue && rst_n};
    read_pos[1] <= rd_pos;
    for (int s = 2; s <= 4; s++) read_pos[s] <= read_pos[s-1];
    if (rst_n && rd_issue) begin
      reads.push_back(int'(rd_pos));
      read_cycles.push_back(cycle);
    end
    label_col <= read_valid[3] ? case_col[read_pos[3]] : M_MAX'({$urandom, $urandom, $urandom, $urandom,
                                                               $urandom, $urandom, $urandom, $urandom});
  end

  always_comb begin
    rd_flag = '0;
    if (read_valid[3]) begin
      if (case_flag[read_pos[3]][0]) begin
        rd_flag.ce.valid   = 1'b1;
        rd_flag.ce.addr    = MEM_ADDR_W'(read_pos[3]);
        rd_flag.ce.chunk   = MEM_CHUNK_W'(1);
        rd_flag.ce.bit_pos = ECC_BIT_W'(5);
      end
      if (case_flag[read_pos[3]][1]) begin
        rd_flag.ue.valid = 1'b1;
        rd_flag.ue.addr  = MEM_ADDR_W'(read_pos[3]);
        rd_flag.ue.chunk = MEM_CHUNK_W'(0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !start && in_span && span_rise < 0) span_rise = cycle;
    if (rst_n && !start && done && done_cycle < 0) done_cycle = cycle;
  end

  // CASE FILE
  int fd;
  string line;
  string word;

  task automatic read_case(output bit more);
    int k;
    int value;
    string kind;
    more = 0;
    for (int c = 0; c < N_OSD; c++) begin
      case_col[c]    = '0;
      case_pivot[c]  = 0;
      case_flag[c]   = '0;
      exp_cluster[c] = -1;
    end
    while ($fgets(line, fd)) begin
      if ($sscanf(line, "%s", word) != 1 || word.substr(0, 1) == "//") continue;
      case (word)
        "case": void'($sscanf(line, "case %d %d %d", case_id, case_n, case_m));
        "syn": void'($sscanf(line, "syn %h", case_syn));
        "col": begin
          logic [M_MAX-1:0] bits;
          void'($sscanf(line, "col %d %h %d", k, bits, value));
          case_col[k]   = bits;
          case_pivot[k] = value != 0;
        end
        "flag": begin
          void'($sscanf(line, "flag %d %s", k, kind));
          case_flag[k] = kind == "ce" ? 2'b01 : kind == "ue" ? 2'b10 : 2'b11;
        end
        "expect": void'($sscanf(line, "expect %d %d %d %d", exp_kstar, exp_np, exp_ce, exp_ue));
        "np": begin
          void'($sscanf(line, "np %d %d", k, value));
          exp_cluster[k] = value;
        end
        "end": begin
          more = 1;
          return;
        end
        "done": return;
        default: $fatal(1, "unknown line in the case file: %s", line);
      endcase
    end
  endtask

  // ONE JOB
  // The array is loaded with every position, as the engine pads it, and then
  // stepped over the N columns. An abort comes with a step, as in the engine,
  // and ends the steps.
  task automatic run_case(input bit with_enable, input int abort_step = -1);
    int abort_cycle;
    reads       = {};
    read_cycles = {};
    enable      = with_enable;
    @(negedge clk);
    start    = 1'b1;
    syndrome = case_syn;
    @(negedge clk);
    start = 1'b0;
    // The flags of the last job are cleared by the end of this cycle.
    span_rise  = -1;
    done_cycle = -1;
    repeat (SORT_WAIT) @(negedge clk);
    for (int k = 0; k < N_OSD; k++) begin
      shift     = 1'b1;
      shift_col = k < case_n ? case_col[k] : '0;
      @(negedge clk);
    end
    shift = 1'b0;
    repeat (LOAD_GAP) @(negedge clk);
    step_first = cycle;
    for (int k = 0; k < case_n; k++) begin
      step  = 1'b1;
      abort = k == abort_step;
      abort_cycle = cycle;
      @(negedge clk);
      if (abort) break;
    end
    step  = 1'b0;
    if (abort) begin
      abort = 1'b0;
      repeat (20) @(negedge clk);
      foreach (read_cycles[r]) begin
        if (read_cycles[r] > abort_cycle) fail($sformatf("label read %0d cycles after the abort",
                                                         read_cycles[r] - abort_cycle));
      end
      if (done) fail("labelling done after an abort");
      return;
    end
    while (cycle < step_first + case_n + E0_AFTER_STEP) @(negedge clk);
    check_case(with_enable);
    repeat (3) @(negedge clk);
    if (with_enable && exp_kstar >= 0 && !done) fail("done dropped after E0");
  endtask

  // CHECKS
  task automatic check_case(input bit with_enable);
    int reach;
    reach = exp_kstar < 0 ? case_n : exp_kstar;

    // Span flag: high from the second cycle after the retire of column k* - 1.
    if (exp_kstar < 0) begin
      if (span_rise >= 0) fail($sformatf("span flag rose at %0d for an inconsistent syndrome", span_rise));
    end else if (exp_kstar == 0) begin
      if (span_rise < 0 || span_rise > step_first) fail("span flag not high before the first step for s' = 0");
    end else if (span_rise != step_first + exp_kstar + 2) begin
      fail($sformatf("span flag rose %0d cycles after the first step, expected %0d", span_rise - step_first,
                     exp_kstar + 2));
    end

    if (!with_enable) begin
      if (reads.size() != 0) fail("label reads with the labeller off");
      if (done) fail("labelling done with the labeller off");
      return;
    end

    // Reads: exactly the region, in sorted order, each issued two cycles after
    // the step of its column.
    if (reads.size() != reach) fail($sformatf("%0d label reads, expected %0d", reads.size(), reach));
    foreach (reads[r]) begin
      if (reads[r] != r || read_cycles[r] != step_first + r + 2) begin
        fail($sformatf("label read %0d is of position %0d, %0d cycles after the first step", r, reads[r],
                       read_cycles[r] - step_first));
        break;
      end
    end

    if (exp_kstar < 0) begin
      if (done) fail("labelling done for an inconsistent syndrome");
      return;
    end

    if (!done) begin
      fail("labelling not done at E0");
      return;
    end
    if (exp_kstar > 0 && done_cycle != step_first + exp_kstar + DONE_LAT) begin
      fail($sformatf("done %0d cycles after the first step, expected %0d", done_cycle - step_first,
                     exp_kstar + DONE_LAT));
    end
    if (int'(region_np) != exp_np) fail($sformatf("K* %0d, expected %0d", region_np, exp_np));
    for (int a = 0; a < exp_np; a++) begin
      if (int'(np_cluster[a]) != exp_cluster[a]) begin
        fail($sformatf("non-pivot %0d in cluster %0d, expected %0d", a, np_cluster[a], exp_cluster[a]));
      end
    end
    if (flag.ce.valid != (exp_ce >= 0) || (exp_ce >= 0 && int'(flag.ce.addr) != exp_ce)) begin
      fail($sformatf("first CE %0d at %0d, expected %0d", flag.ce.valid, flag.ce.addr, exp_ce));
    end
    if (flag.ue.valid != (exp_ue >= 0) || (exp_ue >= 0 && int'(flag.ue.addr) != exp_ue)) begin
      fail($sformatf("first UE %0d at %0d, expected %0d", flag.ue.valid, flag.ue.addr, exp_ue));
    end
  endtask

  // MAIN
  initial begin
    string path;
    string build;
    bit more;
    errors    = 0;
    cases_run = 0;
    cycle     = 0;
    rst_n     = 1'b0;
    start     = 1'b0;
    shift     = 1'b0;
    step      = 1'b0;
    abort     = 1'b0;
    enable    = 1'b0;
    syndrome  = '0;
    shift_col = '0;
    read_valid = '0;
    if (!$value$plusargs("ROOT=%s", path)) $fatal(1, "+ROOT= not given");
    build = N_OSD == 64 ? "small" : N_OSD == 128 ? "layout" : "full";
    path  = {path, "/dv/unit/cluster_label/cases/", build, ".txt"};
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      read_case(more);
      if (!more) break;
      // Every seventh case is first aborted in the middle of its region.
      if (case_id % 7 == 3 && exp_kstar > 1) run_case(1'b1, exp_kstar / 2);
      run_case(1'b1);
      cases_run++;
      // Every fifth case runs again with the labeller off.
      if (case_id % 5 == 0) run_case(1'b0);
    end
    $fclose(fd);
    if (cases_run == 0) begin
      $display("TEST cluster_label FAIL no cases");
    end else if (errors == 0) begin
      $display("TEST cluster_label PASS %0d cases", cases_run);
    end else begin
      $display("TEST cluster_label FAIL %0d errors in %0d cases", errors, cases_run);
    end
    $finish;
  end

endmodule
