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
  logic              abort;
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
      .i_abort        (abort),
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
  int case_id;
  int case_n;
  int case_m;
  int exp_rank;
  int exp_inconsistent;
  logic [M_MAX-1:0] case_syn;
  logic [M_MAX-1:0] case_col[N_OSD];
  logic exp_pivot[N_OSD];
  logic [M_MAX-1:0] exp_coef[N_OSD];  // expansion over the pivots in order
  logic [M_MAX-1:0] exp_sol;

  // OBSERVED
  int cycle;
  int step_cycle[N_OSD];
  int retire_cycle[N_OSD];
  int retire_count;
  logic got_pivot[N_OSD];
  logic [ROW_W-1:0] got_row[N_OSD];
  logic [M_MAX-1:0] got_col[N_OSD];
  logic [COL_W-1:0] got_map_col[N_OSD];
  map_entry_t got_map_entry[N_OSD];

  int errors;
  int cases_run;
  int write_cycle[$];
  int write_addr[$];
  int inject_cycle[$];
  int flags_seen;
  int injections_seen;
  int aborts_run;
  int word_aborts;  // aborts around the step of the eighth entry of word 0
  int eighth_aborts;  // aborts with that step
  bit start_now;  // next job starts in the cycle after an abort
  bit quiet;
  int abort_cycle;

  // COLUMN STORE BEHIND THE ARRAY
  // lbo_osd0 takes the retired columns as the engine feeds it, and is checked
  // for its write cycles, the stored words and the injection. Sorted position
  // k stands for original column (37 k + 11 case) mod N_MAX, so that column
  // indices above N_OSD reach the map and the store.
  logic finish;
  logic [COL_W-1:0] step_pos;
  logic [COL_W-1:0] retire_idx;
  logic [PRIOR_W-1:0] retire_prior;
  logic [PRIOR_W-1:0] case_prior[N_MAX];  // by original column
  mem_inject_t inject;
  mem_inject_t inject_port;
  logic inject_off;
  logic inject_used;
  logic cs_rd_en;
  logic [OSD_COL_W-4:0] cs_rd_addr;
  logic [CSTORE_CHUNKS-1:0] cs_rd_use;
  cstore_entry_t [EVALUATORS-1:0] cs_rd_data;
  mem_flag_t cs_rd_flag;
  logic osd0_map_wr;
  logic [COL_W-1:0] osd0_map_col;
  map_entry_t osd0_map_entry;
  logic osd0_ready;
  logic [MCNT_W-1:0] osd0_rank;
  logic osd0_inconsistent;
  logic [M_MAX-1:0] osd0_sol;
  logic [OSD_CNT_W-1:0] osd0_nonpivots;
  logic [M_MAX-1:0][DELTA_W-1:0] osd0_delta;
  cstore_entry_t [LAMBDA_MAX-1:0] osd0_lbuf;

  always @(posedge clk) begin
    if (step) begin
      retire_idx   <= step_pos;
      retire_prior <= case_prior[step_pos];
    end
    if (start) inject_off <= 1'b0;
    else if (inject_used) inject_off <= 1'b1;
  end

  // The register file masks the armed bit in the cycle of the used pulse.
  always_comb begin
    inject_port       = inject;
    inject_port.armed = inject.armed && !inject_off && !inject_used;
  end

  lbo_osd0 u_osd0 (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_abort         (abort),
      .i_n             (OSD_CNT_W'(case_n)),
      .i_retire_valid  (retire_valid),
      .i_retire_pivot  (retire_pivot),
      .i_retire_row    (retire_row),
      .i_retire_row_oh (retire_row_oh),
      .i_retire_col    (retire_col),
      .i_retire_idx    (retire_idx),
      .i_retire_prior  (retire_prior),
      .i_finish        (finish),
      .i_pivot_rows    (pivot_rows),
      .i_rank          (rank),
      .i_syndrome      (syndrome_out),
      .o_map_wr        (osd0_map_wr),
      .o_map_col       (osd0_map_col),
      .o_map_entry     (osd0_map_entry),
      .o_ready         (osd0_ready),
      .o_rank          (osd0_rank),
      .o_inconsistent  (osd0_inconsistent),
      .o_sol0          (osd0_sol),
      .o_nonpivots     (osd0_nonpivots),
      .o_delta         (osd0_delta),
      .i_cstore_rd_en  (cs_rd_en),
      .i_cstore_rd_addr(cs_rd_addr),
      .i_cstore_rd_use (cs_rd_use),
      .o_cstore_rd_data(cs_rd_data),
      .o_cstore_rd_flag(cs_rd_flag),
      .o_lbuf          (osd0_lbuf),
      .i_inject        (inject_port),
      .o_inject_used   (inject_used)
  );

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic [COL_W-1:0] orig_col(input int position);
    return COL_W'((37 * position + 11 * case_id) % N_MAX);
  endfunction

  always @(posedge clk) begin
    if (rst_n && u_osd0.cstore_we) begin
      write_cycle.push_back(cycle);
      write_addr.push_back(int'(u_osd0.cstore_addr));
    end
    if (rst_n && inject_used) begin
      inject_cycle.push_back(cycle);
    end
  end

  always @(posedge clk) begin
    if (rst_n && retire_valid) begin
      if (retire_count < N_OSD) begin
        retire_cycle[retire_count]  = cycle;
        got_pivot[retire_count]     = retire_pivot;
        got_row[retire_count]       = retire_row;
        got_col[retire_count]       = retire_col;
        got_map_col[retire_count]   = osd0_map_col;
        got_map_entry[retire_count] = osd0_map_entry;
        if (!osd0_map_wr) begin
          $error("case %0d: retire without a pivot map write", case_id);
          errors++;
        end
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

  // NOTHING AFTER AN ABORT
  // From the cycle after an abort to the first step of the next job, no
  // column may retire and the column store may take no write or injection.
  always @(posedge clk) begin
    if (rst_n && quiet && (retire_valid || u_osd0.cstore_we || inject_used)) begin
      fail($sformatf(
           "retire, column store write or injection %0d cycles after the abort", cycle - abort_cycle
           ));
    end
    if (!rst_n) quiet <= 1'b0;
    else if (abort) quiet <= 1'b1;
    else if (step) quiet <= 1'b0;
  end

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
      if (got_map_col[k] != orig_col(k) || got_map_entry[k].pivot != got_pivot[k]
          || (got_pivot[k] && got_map_entry[k].row != got_row[k])
          || (!got_pivot[k] && got_map_entry[k].row != '0)) begin
        fail($sformatf("column %0d: map write %0d %p", k, got_map_col[k], got_map_entry[k]));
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

  // COLUMN STORE CHECKS
  // A full word is written two cycles after the step of its eighth entry, a
  // part word two cycles after the last step, and the first word written
  // takes the injection, with the used pulse a cycle later. Every word is then read back with all chunks counted.
  function automatic bit flip_stored(input int chunk, input int bit_pos);
    int data_w;
    data_w = CSTORE_WORD_W - chunk * ECC_DATA_W;
    if (data_w > ECC_DATA_W) data_w = ECC_DATA_W;
    return (bit_pos >= ECC_DATA_W && bit_pos < ECC_CODE_W) || bit_pos < data_w;
  endfunction

  task automatic check_cstore();
    int nonpivot[$];
    int words;
    int expected_cycle;
    int stored[$];
    bit injected;
    for (int k = 0; k < case_n; k++) if (!exp_pivot[k]) nonpivot.push_back(k);
    words = (nonpivot.size() + EVALUATORS - 1) / EVALUATORS;

    // A used pulse for a word written in the last cycle comes a cycle later
    @(negedge clk);

    if (write_cycle.size() != words) begin
      fail($sformatf("%0d column store writes, expected %0d", write_cycle.size(), words));
      return;
    end
    for (int w = 0; w < words; w++) begin
      if (8 * w + 8 <= nonpivot.size()) expected_cycle = step_cycle[nonpivot[8*w+7]] + 2;
      else expected_cycle = step_cycle[case_n-1] + 2;
      if (write_cycle[w] != expected_cycle || write_addr[w] != w) begin
        fail($sformatf(
             "column store word %0d written at %0d to %0d, expected at %0d",
             w,
             write_cycle[w],
             write_addr[w],
             expected_cycle
             ));
      end
    end
    injected = words > 0 && int'(inject.chunk) < CSTORE_CHUNKS;
    if (inject_cycle.size() != int'(injected) || (injected && inject_cycle[0] != write_cycle[0] + 1)) begin
      fail($sformatf("injection used %0d times, expected %0d", inject_cycle.size(), injected));
    end
    if (injected) begin
      injections_seen++;
      if (flip_stored(int'(inject.chunk), int'(inject.bit0))) stored.push_back(int'(inject.bit0));
      if (inject.two && flip_stored(int'(inject.chunk), int'(inject.bit1))) begin
        stored.push_back(int'(inject.bit1));
      end
    end

    for (int w = 0; w < words; w++) begin
      cs_rd_en   = 1'b1;
      cs_rd_addr = (OSD_COL_W - 3)'(w);
      cs_rd_use  = '1;
      @(negedge clk);
      cs_rd_en  = 1'b0;
      cs_rd_use = '0;
      @(negedge clk);
      if (w == 0 && stored.size() == 1) begin
        if (!cs_rd_flag.ce.valid || cs_rd_flag.ue.valid || cs_rd_flag.ce.addr != 0
            || int'(cs_rd_flag.ce.chunk) != int'(inject.chunk)
            || int'(cs_rd_flag.ce.bit_pos) != stored[0]) begin
          fail($sformatf(
               "word 0 flag %p, expected a CE in chunk %0d bit %0d",
               cs_rd_flag,
               inject.chunk,
               stored[0]
               ));
        end
        flags_seen++;
      end else if (w == 0 && stored.size() == 2) begin
        if (!cs_rd_flag.ue.valid || cs_rd_flag.ue.addr != 0
            || int'(cs_rd_flag.ue.chunk) != int'(inject.chunk)) begin
          fail($sformatf("word 0 flag %p, expected a UE in chunk %0d", cs_rd_flag, inject.chunk));
        end
        flags_seen++;
        continue;
      end else if (cs_rd_flag.ce.valid || cs_rd_flag.ue.valid) begin
        fail($sformatf("word %0d flag %p, expected none", w, cs_rd_flag));
      end
      for (int e = 0; e < EVALUATORS; e++) begin
        int position;
        position = 8 * w + e;
        if (position < nonpivot.size()) begin
          if (cs_rd_data[e].col != got_col[nonpivot[position]]
              || cs_rd_data[e].idx != orig_col(nonpivot[position])
              || cs_rd_data[e].weight != case_prior[orig_col(nonpivot[position])]) begin
            fail($sformatf("column store entry %0d of word %0d differs", e, w));
          end
        end else if (cs_rd_data[e] != '0) begin
          fail($sformatf("dead entry %0d of word %0d is not zero", e, w));
        end
      end
    end
  endtask

  // ABORT CHECKS
  // The abort comes with the step of column a, so columns 0 to a - 1 retire
  // and word w is written only when it falls before the abort cycle, that is
  // when its eighth entry steps before column a - 2.
  task automatic check_abort(input int abort_step);
    int nonpivot [$];
    int words;
    bit injected;
    for (int k = 0; k < case_n; k++) if (!exp_pivot[k]) nonpivot.push_back(k);
    words = 0;
    while (8 * words + 8 <= nonpivot.size() && nonpivot[8*words+7] + 2 < abort_step) words++;

    if (retire_count != abort_step) begin
      fail($sformatf("%0d columns retired before an abort at column %0d", retire_count, abort_step
           ));
    end
    if (write_cycle.size() != words) begin
      fail($sformatf(
           "%0d column store writes before an abort at column %0d, expected %0d",
           write_cycle.size(),
           abort_step,
           words
           ));
      return;
    end
    for (int w = 0; w < words; w++) begin
      if (write_cycle[w] != step_cycle[nonpivot[8*w+7]] + 2 || write_addr[w] != w) begin
        fail($sformatf("column store word %0d written at %0d before an abort", w, write_cycle[w]));
      end
    end
    injected = words > 0 && int'(inject.chunk) < CSTORE_CHUNKS;
    if (inject_cycle.size() != int'(injected) || (injected && inject_cycle[0] != write_cycle[0] + 1)) begin
      fail($sformatf(
           "injection used %0d times before an abort, expected %0d", inject_cycle.size(), injected
           ));
    end
  endtask

  // Column a of an abort case lies around the eighth non-pivot column, where
  // word 0 is due, or anywhere when the case has fewer non-pivot columns.
  function automatic int abort_point();
    int offset[5] = '{0, -1, 1, 2, 3};
    int seen;
    int point;
    seen = 0;
    for (int k = 0; k < case_n; k++) begin
      if (!exp_pivot[k]) seen++;
      if (seen == EVALUATORS) begin
        point = k + offset[word_aborts%5];
        word_aborts++;
        if (point >= case_n) point = case_n - 1;
        if (point == k) eighth_aborts++;
        return point;
      end
    end
    return $urandom_range(case_n - 1);
  endfunction

  // STIMULUS
  // An abort comes with the step of column abort_step, as in the engine, and
  // ends the job.
  task automatic run_case(input int abort_step = -1);
    logic [M_MAX-1:0] final_syn;
    logic [M_MAX-1:0] final_rows;
    if (!start_now) @(negedge clk);
    start_now = 1'b0;
    start    = 1'b1;
    syndrome = case_syn;
    for (int k = 0; k < N_MAX; k++) case_prior[k] = PRIOR_W'($urandom);
    write_cycle.delete();
    write_addr.delete();
    inject_cycle.delete();
    inject = '0;
    inject.armed = 1'b1;
    inject.ram = RAM_CSTORE;
    inject.chunk =
        MEM_CHUNK_W'((cases_run % 5 == 4) ? CSTORE_CHUNKS : $urandom_range(CSTORE_CHUNKS - 1));
    inject.bit0 = ECC_BIT_W'($urandom_range(ECC_CODE_W - 1));
    inject.bit1 = ECC_BIT_W'((int'(inject.bit0) + $urandom_range(1, ECC_CODE_W - 1)) % ECC_CODE_W);
    inject.two = 1'($urandom);
    @(negedge clk);
    start        = 1'b0;
    retire_count = 0;

    // Load with random gaps, zero padding past N'
    for (int k = 0; k < N_OSD; k++) begin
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
      abort         = k == abort_step;
      step_pos      = orig_col(k);
      step_cycle[k] = cycle;
      @(negedge clk);
      if (abort) break;
    end
    step = 1'b0;
    if (abort) begin
      abort       = 1'b0;
      abort_cycle = step_cycle[abort_step];
      check_abort(abort_step);
      aborts_run++;
      return;
    end

    // Results are final RESULT_LAT cycles after the last step and stay put
    repeat (RESULT_LAT - 1) @(negedge clk);
    if (cycle != step_cycle[case_n-1] + RESULT_LAT) fail("result sampled on the wrong cycle");
    finish = 1'b1;
    check_case();
    @(negedge clk);
    finish = 1'b0;
    check_cstore();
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

    errors          = 0;
    cases_run       = 0;
    cycle           = 0;
    rst_n           = 1'b0;
    start           = 1'b0;
    shift           = 1'b0;
    step            = 1'b0;
    abort           = 1'b0;
    syndrome        = '0;
    col             = '0;
    finish          = 1'b0;
    step_pos        = '0;
    inject          = '0;
    cs_rd_en        = 1'b0;
    cs_rd_addr      = '0;
    cs_rd_use       = '0;
    flags_seen      = 0;
    injections_seen = 0;
    aborts_run      = 0;
    word_aborts     = 0;
    eighth_aborts   = 0;
    start_now       = 1'b0;
    if (!$value$plusargs("cases=%s", path)) begin
      case (N_OSD)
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
            ) != 5 || case_n > N_OSD || case_m > M_MAX) begin
          $fatal(1, "TEST gf2_elim FAIL unparsed line: %s", line);
        end
      end else if (tag == "syn") begin
        if ($sscanf(line, "syn %h", case_syn) != 1)
          $fatal(1, "TEST gf2_elim FAIL unparsed: %s", line);
      end else if (tag == "col") begin
        if ($sscanf(line, "col %d", index) != 1 || index >= N_OSD) begin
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
        // Every third case is first aborted, and every other abort is
        // followed by a start in the next cycle.
        if (cases_run % 3 == 1 && case_n > 0) begin
          run_case(abort_point());
          start_now = aborts_run % 2 == 0;
        end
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
    if (injections_seen == 0 || flags_seen == 0) begin
      $fatal(1, "TEST gf2_elim FAIL no column store injection reached a read");
    end
    if (eighth_aborts == 0)
      $fatal(1, "TEST gf2_elim FAIL no abort with the step of a word's last entry");
    if (errors != 0) $fatal(1, "TEST gf2_elim FAIL %0d errors in %0d cases", errors, cases_run);
    $display(
        "TEST gf2_elim PASS %0d cases (N_OSD %0d, M_MAX %0d), %0d aborted, %0d injections, %0d flagged",
        cases_run, N_OSD, M_MAX, aborts_run, injections_seen, flags_seen);
    $finish;
  end

endmodule
