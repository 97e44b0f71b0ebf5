// Unit testbench of the BP engine against the reference model.
`include "lbo_model_dpi.svh"

module tb_lbo_bp;
  timeunit 1ns; timeprecision 1ps;

  import lbo_pkg::*;

  localparam int SYN_BITS = 256;
  localparam int COL_BITS = 512;
  localparam int POST_BITS = 5120;
  localparam int MAX_ERRORS_SHOWN = 20;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n;
  logic start;
  job_tag_t tag;
  logic [M_MAX-1:0] syndrome;
  logic abort;
  logic release_post;
  bank_param_t param;
  logic [N_MAX-1:0][PRIOR_W-1:0] prior;
  logic sched_rd_en;
  logic [SLOT_W-1:0] sched_rd_addr;
  logic [SCHED_BITS-1:0] sched_rd_data;
  logic busy;
  job_tag_t tag_out;
  logic hd_wr;
  logic [N_MAX-1:0] hd;
  logic [ITER_W-1:0] iters_out;
  logic conv;
  logic done;
  logic [N_MAX-1:0][POST_W-1:0] post;

  // CASE DATA
  logic [SCHED_BITS-1:0] sched_mem[SCHED_SLOTS];
  logic [N_MAX-1:0] h_rows[M_MAX];
  int case_n;
  int case_m;
  int case_len;
  int case_alpha;
  int case_iters;
  int case_lambda;
  string case_name;
  string names[$] = '{"tiny", "qc32", "hgp", "qc32_flat", "qc64", "qc256"};

  // RESULTS
  int errors = 0;
  int jobs = 0;
  int jobs_conv = 0;
  int jobs_done = 0;
  int jobs_abort = 0;
  int jobs_last_iter = 0;
  int jobs_reset = 0;
  int cases_run = 0;
  int case_iter_time;
  longint cycle = 0;
  bit reset_ends = 1'b0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  lbo_bp_engine u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_tag          (tag),
      .i_syndrome     (syndrome),
      .i_abort        (abort),
      .i_release      (release_post),
      .i_param        (param),
      .i_prior        (prior),
      .o_sched_rd_en  (sched_rd_en),
      .o_sched_rd_addr(sched_rd_addr),
      .i_sched_rd_data(sched_rd_data),
      .o_busy         (busy),
      .o_tag          (tag_out),
      .o_hd_wr        (hd_wr),
      .o_hd           (hd),
      .o_iters        (iters_out),
      .o_conv         (conv),
      .o_done         (done),
      .o_post         (post)
  );

  // SCHEDULE MEMORY, ONE CYCLE READ LATENCY
  always @(posedge clk) begin
    if (sched_rd_en) begin
      sched_rd_data <= sched_mem[sched_rd_addr];
    end
  end

  // CHECKING
  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR cycle %0d case %s: %s", cycle, case_name, msg);
    end
  endfunction

  // FILE READING
  function automatic bit next_line(input int fd, output string line);
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit load_case(input string dir);
    int fd;
    string line;
    int value;
    longint unsigned offset;
    logic [63:0] word;
    int index;

    fd = $fopen({dir, "/params.txt"}, "r");
    if (fd == 0) return 1'b0;
    if (!next_line(
            fd, line
        ) || $sscanf(
            line, "%d %d %d %d %d %d", case_n, case_m, case_len, case_alpha, case_iters, case_lambda
        ) != 6) begin
      fail({"bad params.txt in ", dir});
      $fclose(fd);
      return 1'b0;
    end
    $fclose(fd);
    if (case_n > N_MAX || case_m > M_MAX) begin
      fail({"case larger than the build: ", dir});
      return 1'b0;
    end

    fd = $fopen({dir, "/priors.txt"}, "r");
    if (fd == 0) begin
      fail({"no priors.txt in ", dir});
      return 1'b0;
    end
    prior = '0;
    for (int j = 0; j < case_n; j++) begin
      if (!next_line(fd, line) || $sscanf(line, "%d", value) != 1) begin
        fail({"short priors.txt in ", dir});
        $fclose(fd);
        return 1'b0;
      end
      prior[j] = PRIOR_W'(value);
    end
    $fclose(fd);

    fd = $fopen({dir, "/h.txt"}, "r");
    if (fd == 0) begin
      fail({"no h.txt in ", dir});
      return 1'b0;
    end
    for (int i = 0; i < M_MAX; i++) h_rows[i] = '0;
    for (int i = 0; i < case_m; i++) begin
      if (!next_line(fd, line) || line.len() < case_n) begin
        fail({"short h.txt in ", dir});
        $fclose(fd);
        return 1'b0;
      end
      for (int j = 0; j < case_n; j++) h_rows[i][j] = (line[j] == "1");
    end
    $fclose(fd);

    fd = $fopen({dir, "/tables.txt"}, "r");
    if (fd == 0) begin
      fail({"no tables.txt in ", dir});
      return 1'b0;
    end
    for (int s = 0; s < SCHED_SLOTS; s++) sched_mem[s] = '0;
    while (next_line(
        fd, line
    )) begin
      if ($sscanf(line, "%h %h", offset, word) != 2) begin
        fail({"unparsed line in tables.txt: ", line});
        continue;
      end
      if (offset >= 64'(TBL_SCHED_BASE) && offset < 64'(TBL_SCHED_BASE) + 8 * SCHED_WORDS) begin
        index = int'((offset - 64'(TBL_SCHED_BASE)) / 8);
        sched_mem[index/SCHED_SLOT_WORDS][(index%SCHED_SLOT_WORDS)*64+:64] = word;
      end
    end
    $fclose(fd);

    if (lbo_model_load_bank(0, dir) != 0) begin
      fail({"model refused ", dir});
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // STIMULUS HELPERS
  function automatic logic [M_MAX-1:0] syndrome_of(input logic [N_MAX-1:0] error);
    logic [M_MAX-1:0] s;
    s = '0;
    for (int i = 0; i < case_m; i++) s[i] = ^(h_rows[i] & error);
    return s;
  endfunction

  function automatic logic [M_MAX-1:0] random_syndrome(input int weight);
    logic [N_MAX-1:0] error;
    error = '0;
    for (int w = 0; w < weight; w++) error[$urandom_range(0, case_n-1)] = 1'b1;
    return syndrome_of(error);
  endfunction

  function automatic int model_conv(input logic [M_MAX-1:0] s, input int alpha, input int iters);
    bit [ SYN_BITS-1:0] s_wide;
    bit [ COL_BITS-1:0] hd_model;
    bit [POST_BITS-1:0] post_model;
    s_wide = SYN_BITS'(s);
    lbo_model_set_params(0, alpha, iters, case_lambda);
    return lbo_model_bp_trace(0, s_wide, 0, hd_model, post_model);
  endfunction

  task automatic drive_idle();
    start = 1'b0;
    abort = 1'b0;
    release_post = 1'b0;
  endtask

  // Inputs the engine must sample in the start cycle are scrambled afterwards.
  task automatic scramble_inputs();
    tag = job_tag_t'($urandom);
    for (int i = 0; i < M_MAX; i += 32) syndrome[i+:32] = $urandom;
    param.sched_len = SLOT_W'($urandom_range(1, SCHED_SLOTS));
    param.alpha = ALPHA_W'($urandom_range(0, ALPHA_MAX));
    param.iters = ITER_W'($urandom_range(1, ITER_MAX));
    param.m = MCNT_W'($urandom_range(1, M_MAX));
    param.n = NCNT_W'($urandom_range(1, N_MAX));
  endtask

  // ONE JOB
  // The job starts at the next negedge. Every cycle is sampled and driven at the
  // negedge, so the values seen belong to that cycle. The task returns in the
  // last cycle the engine serves the job, so the engine must be free in the
  // cycle the next job is driven.
  //   abort_at: cycles after S of an abort, or -1
  //   hold: cycles from done to release
  //   reset_at: cycles after S of a two-cycle reset, or -1
  task automatic run_job(input logic [M_MAX-1:0] s, input int alpha, input int iters,
                         input int abort_at, input int hold, input int reset_at);
    bit [SYN_BITS-1:0] s_wide;
    bit [COL_BITS-1:0] hd_model[ITER_MAX+1];
    bit [COL_BITS-1:0] hd_scratch;
    bit [POST_BITS-1:0] post_model;
    bit [POST_BITS-1:0] post_scratch;
    logic [N_MAX-1:0][POST_W-1:0] post_held;
    job_tag_t job_tag;
    int conv_k;
    int last_k;
    int len;
    int t_cp;
    int t_it;
    longint s_cycle;
    longint end_cycle;
    longint t;
    bit kind_conv;
    bit kind_hd;
    bit kind_done;
    int k_hd;
    int first_hd;
    bit is_abort;

    s_wide = SYN_BITS'(s);
    lbo_model_set_params(0, alpha, iters, case_lambda);
    conv_k = lbo_model_bp_trace(0, s_wide, 0, hd_model[0], post_scratch);
    if (conv_k > iters) fail($sformatf("model converged at %0d past I = %0d", conv_k, iters));
    last_k = (conv_k >= 0) ? conv_k : iters;
    for (int k = 1; k <= last_k; k++) begin
      void'(lbo_model_bp_trace(0, s_wide, k, hd_model[k], post_scratch));
    end
    void'(lbo_model_bp_trace(0, s_wide, iters, hd_scratch, post_model));

    len = case_len;
    t_cp = len + 8;
    t_it = 2 * len + 16;
    job_tag = job_tag_t'($urandom);

    @(negedge clk);
    s_cycle = cycle;
    if (reset_ends) begin
      rst_n = 1'b1;
      reset_ends = 1'b0;
    end
    if (busy !== 1'b0) fail("engine busy in the start cycle");
    start = 1'b1;
    tag = job_tag;
    syndrome = s;
    param.n = NCNT_W'(case_n);
    param.m = MCNT_W'(case_m);
    param.sched_len = SLOT_W'(case_len);
    param.alpha = ALPHA_W'(alpha);
    param.iters = ITER_W'(iters);
    param.lambda = LAMBDA_W'(case_lambda);

    if (conv_k >= 0) end_cycle = s_cycle + conv_k * t_it + t_cp - 1;
    else end_cycle = s_cycle + iters * t_it + t_cp - 1 + ((hold < 1) ? 1 : hold);
    is_abort = (abort_at >= 0) && (s_cycle + abort_at <= end_cycle);
    if (is_abort) end_cycle = s_cycle + abort_at;
    first_hd = -1;

    for (t = s_cycle; t <= end_cycle; t++) begin
      if (t > s_cycle) begin
        @(negedge clk);
        drive_idle();
        scramble_inputs();
      end

      // Reset in mid-job for two cycles. The next job starts in the first
      // cycle after it, where no event of this one may show.
      if (reset_at >= 0 && t >= s_cycle + reset_at) begin
        if (t == s_cycle + reset_at) begin
          rst_n = 1'b0;
        end else begin
          if (conv || done || hd_wr || busy) fail("event or busy in reset");
          reset_ends = 1'b1;
          jobs_reset++;
          return;
        end
        continue;
      end

      // busy from S + 1 up to the last cycle of the job
      if (t > s_cycle && busy !== (t <= end_cycle)) begin
        fail($sformatf(
             "o_busy %b at S + %0d, job ends at S + %0d", busy, t - s_cycle, end_cycle - s_cycle));
      end

      // expected event in this cycle
      kind_conv = 1'b0;
      kind_hd = 1'b0;
      kind_done = 1'b0;
      k_hd = 0;
      for (int k = 0; k <= last_k; k++) begin
        if (t == s_cycle + k * t_it + t_cp - 1) begin
          kind_conv = (conv_k == k);
          kind_done = (conv_k < 0) && (k == iters);
        end
        if (k < last_k && t == s_cycle + (k + 1) * t_it - 1) begin
          kind_hd = 1'b1;
          k_hd = k;
        end
      end
      if (t > end_cycle) begin
        kind_conv = 1'b0;
        kind_hd   = 1'b0;
        kind_done = 1'b0;
      end

      // An abort cycle may or may not show the event already registered for it.
      if (is_abort && t == end_cycle) begin
        if (!conv) kind_conv = 1'b0;
        if (!done) kind_done = 1'b0;
        if (!hd_wr) kind_hd = 1'b0;
      end

      if (conv !== kind_conv)
        fail($sformatf("o_conv %b at S + %0d, expected %b", conv, t - s_cycle, kind_conv));
      if (done !== kind_done)
        fail($sformatf("o_done %b at S + %0d, expected %b", done, t - s_cycle, kind_done));
      if (hd_wr !== kind_hd)
        fail($sformatf("o_hd_wr %b at S + %0d, expected %b", hd_wr, t - s_cycle, kind_hd));

      if (conv === 1'b1 && kind_conv) begin
        if (iters_out !== ITER_W'(conv_k))
          fail($sformatf("o_iters %0d at convergence %0d", iters_out, conv_k));
        if (tag_out !== job_tag) fail("o_tag wrong at convergence");
        jobs_conv++;
      end
      if (hd_wr === 1'b1 && kind_hd) begin
        if (iters_out !== ITER_W'(k_hd + 1))
          fail($sformatf("o_iters %0d at variable pass %0d", iters_out, k_hd));
        if (tag_out !== job_tag) fail("o_tag wrong at o_hd_wr");
        if (hd !== hd_model[k_hd+1][N_MAX-1:0]) begin
          fail($sformatf("o_hd differs from the model after %0d iterations", k_hd + 1));
        end
        if (k_hd == 0) first_hd = int'(t - s_cycle);
        if (k_hd == 1) begin
          case_iter_time = int'(t - s_cycle) - first_hd;
          if (case_iter_time != t_it) fail($sformatf("iteration time %0d", case_iter_time));
        end
      end
      if (done === 1'b1 && kind_done) begin
        if (iters_out !== ITER_W'(iters)) fail($sformatf("o_iters %0d at done", iters_out));
        if (tag_out !== job_tag) fail("o_tag wrong at o_done");
        for (int j = 0; j < case_n; j++) begin
          if (post[j] !== post_model[POST_W*j+:POST_W]) begin
            fail($sformatf(
                 "o_post[%0d] %0d, model %0d",
                 j,
                 $signed(
                     post[j]
                 ),
                 $signed(
                     post_model[POST_W*j+:POST_W]
                 )
                 ));
          end
        end
        post_held = post;
        jobs_done++;
      end

      // posteriors held from done to release
      if (conv_k < 0 && t > s_cycle + iters * t_it + t_cp - 1 && t <= end_cycle) begin
        if (post !== post_held) fail("o_post changed while held");
      end

      if (t == end_cycle && t > s_cycle) begin
        if (is_abort) begin
          abort = 1'b1;
          jobs_abort++;
        end else if (conv_k < 0) begin
          release_post = 1'b1;
        end
      end
      if (t == end_cycle && t == s_cycle && is_abort) begin
        fail("abort in the start cycle is not a test case");
      end
      if (t == end_cycle) break;
    end
    jobs++;
    if (conv_k >= 0 && conv_k == iters && !is_abort) jobs_last_iter++;
  endtask

  // ONE CASE
  task automatic run_case();
    int random_jobs;
    int found;
    int conv_k;
    int alpha;
    int iters;
    logic [M_MAX-1:0] s;

    if (!$value$plusargs("RANDOM_JOBS=%d", random_jobs)) random_jobs = (N_MAX <= 64) ? 12 : 3;

    case_iter_time = -1;

    // zero syndrome
    run_job('0, case_alpha, case_iters, -1, 0, -1);

    // random errors at the case parameters
    for (int r = 0; r < random_jobs; r++) begin
      s = random_syndrome($urandom_range(1, 1 + case_n / 12));
      run_job(s, case_alpha, case_iters, -1, $urandom_range(0, 4), -1);
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end

    // alpha sweep
    for (int a = 0; a < 4; a++) begin
      alpha = (a == 0) ? 0 : (a == 1) ? 16 : (a == 2) ? 8 : $urandom_range(1, 15);
      s = random_syndrome($urandom_range(1, 1 + case_n / 10));
      run_job(s, alpha, case_iters, -1, 1, -1);
    end

    // iteration limit sweep
    for (int v = 0; v < 4; v++) begin
      iters = (v == 0) ? 1 : (v == 1) ? 2 : (v == 2) ? ITER_MAX : $urandom_range(3, 12);
      s = random_syndrome($urandom_range(2, 2 + case_n / 8));
      run_job(s, case_alpha, iters, -1, 2, -1);
    end

    // convergence in the last allowed check pass
    found = 0;
    for (int tries = 0; tries < 200 && found < 2; tries++) begin
      s = random_syndrome($urandom_range(1, 1 + case_n / 8));
      conv_k = model_conv(s, case_alpha, ITER_MAX);
      if (conv_k >= 1) begin
        run_job(s, case_alpha, conv_k, -1, 0, -1);
        found++;
      end
    end

    // aborts, each followed at once by a full job
    for (int a = 0; a < 3; a++) begin
      s = random_syndrome($urandom_range(2, 2 + case_n / 8));
      run_job(s, case_alpha, case_iters, $urandom_range(1, 3 * (2 * case_len + 16)), 0, -1);
      s = random_syndrome($urandom_range(1, 1 + case_n / 8));
      run_job(s, case_alpha, case_iters, -1, 0, -1);
    end

    // reset in mid-job, then a job in the first cycle after it
    s = random_syndrome($urandom_range(2, 2 + case_n / 8));
    run_job(s, case_alpha, case_iters, -1, 0, $urandom_range(1, 2 * case_len + 16));
    s = random_syndrome($urandom_range(1, 1 + case_n / 8));
    run_job(s, case_alpha, case_iters, -1, 0, -1);

    if (case_iter_time < 0) begin
      fail("no iteration time measured");
    end else begin
      $display("case %s: iteration time %0d cycles at L = %0d", case_name, case_iter_time,
               case_len);
    end
  endtask

  // MAIN
  initial begin
    string cases_dir;
    string dir;

    rst_n = 1'b0;
    drive_idle();
    scramble_inputs();
    param.lambda = '0;
    lbo_model_init(N_MAX, M_MAX);
    if (!$value$plusargs("CASES=%s", cases_dir)) begin
      fail("no +CASES folder given");
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (names[c]) begin
      dir = {cases_dir, "/", names[c]};
      case_name = names[c];
      if (cases_dir.len() == 0 || !load_case(dir)) continue;
      $display("case %s: N %0d M %0d L %0d alpha %0d I %0d", case_name, case_n, case_m, case_len,
               case_alpha, case_iters);
      run_case();
      cases_run++;
    end
    repeat (4) @(negedge clk);

    case_name = "-";
    if (cases_run == 0) fail("no case folder could be loaded");
    if (jobs_last_iter == 0) fail("no job converged in its last allowed check pass");
    if (jobs_abort == 0) fail("no job was aborted");

    $display("cases %0d, jobs %0d: converged %0d (last allowed pass %0d), done %0d, aborted %0d,",
             cases_run, jobs, jobs_conv, jobs_last_iter, jobs_done, jobs_abort);
    $display("reset in mid-job %0d, cycles %0d", jobs_reset, cycle);
    if (errors == 0) begin
      $display("TEST bp PASS");
      $finish;
    end else begin
      $display("TEST bp FAIL %0d errors", errors);
      $fatal(1, "BP engine test failed");
    end
  end

endmodule
