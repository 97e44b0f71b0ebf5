  // COLUMN-STORE WRITES AROUND A STOP
  // Included in the test class last, because it uses helpers of the memory, cluster and UE-path
  // tests.
  // Job A is armed for a column-store word and stopped by a cutoff, a software flush or a
  // time-base step a few cycles before or after the word's write. A word written at or after
  // the stop is not stored, so the injection then waits for job B, the same syndrome with a
  // full D, whose word 0 takes it.
  localparam int STOP_CUT = 0;
  localparam int STOP_FLUSH = 1;
  localparam int STOP_STEP = 2;

  task run_stop_write(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "stop_write_cut":   test_stop_write_case(STOP_CUT);
      "stop_write_flush": test_stop_write_case(STOP_FLUSH);
      "stop_write_step":  test_stop_write_case(STOP_STEP);
      "stop_sweep_cut":   test_stop_sweep(STOP_CUT);
      "stop_sweep_flush": test_stop_sweep(STOP_FLUSH);
      "stop_sweep_step":  test_stop_sweep(STOP_STEP);
      default:            handled = 0;
    endcase
  endtask

  function string stop_name(int kind);
    case (kind)
      STOP_CUT:   return "cutoff";
      STOP_FLUSH: return "flush";
      default:    return "step";
    endcase
  endfunction

  // WRITE CYCLES
  // Write cycle of each column-store word after the decision beat, with both engines free.
  // The testbench eliminates over the model's posteriors of iteration I for the non-pivot
  // columns, and the model's probe gives their sorted positions.
  function void write_plan(int bank, lbo_tb_case c, bit [255:0] s, output int rel[$]);
    bit             [ 4095:0] hd;
    bit             [40959:0] post_bits;
    bit             [ 4095:0] e0;
    int                       post      [4096];
    int                       r;
    int                       k_count;
    cluster_probe_t           p;
    rel.delete();
    void'(lbo_model_bp_trace(bank, s, c.iters, hd, post_bits));
    for (int j = 0; j < 4096; j++) post[j] = (j < c.n) ? int'(signed'(post_bits[10*j+:10])) : 0;
    void'(c.osd0(post, s, e0, r));
    lbo_model_set_erase('0);
    void'(probe_cluster(bank, s, p));
    k_count = c.nonpivot.size();
    for (int w = 0; w < (k_count + 7) / 8; w++) begin
      int position;
      position = (8 * w + 8 <= k_count) ? lbo_model_probe_position(c.nonpivot[8*w+7]) : -1;
      if (8 * w + 8 > k_count) rel.push_back(rel_osd0(c) - 18);
      else if (position < 0) sb.fail($sformatf("no sorted position for column-store word %0d", w));
      else rel.push_back(rel_osd0(c) - osd_cols(c.n) - 17 + position);
    end
  endfunction

  // A job with a full D, whose column-store writes the model must plan where the testbench
  // puts them
  task plan_against_model(lbo_tb_case c, bit [255:0] s, int rel[$]);
    lbo_tb_frame f;
    wr(REG_DELAY, delay_full(c), OKAY);
    f = make_frame(c, s);
    send(f);
    foreach (rel[w]) begin
      longint unsigned planned;
      planned = f.t_last + longint'(rel[w]);
      if (lbo_model_cstore_write(w) != planned)
        sb.fail($sformatf("column-store word %0d: the model writes it at %0d, the plan at %0d", w,
                          lbo_model_cstore_write(w), planned));
    end
    if (lbo_model_cstore_write(rel.size()) != 0)
      sb.fail($sformatf("the model writes column-store word %0d of %0d", rel.size(), rel.size()));
    $display("STOP column-store words written %p cycles after the decision beat", rel);
    drain();
    check_records();
  endtask

  // CODES
  // A random hard code on the bank, I = 1 and lambda 4, with D for a complete decode and a
  // syndrome on which BP does not converge. part_word draws a code with fewer than eight
  // non-pivot columns, so its only column-store word is written in E0 - 18.
  task stop_code(int bank, bit part_word, output lbo_tb_case c, output bit [255:0] s,
                 output int rel[$]);
    for (int tries = 0; tries < 8; tries++) begin
      int m;
      m = $urandom_range(8, 16);
      if (part_word) random_case(bank, m + $urandom_range(2, 6), m, 1, 4, c);
      else random_case(bank, $urandom_range(40, 64), m, 1, 4, c);
      if (aborted) return;
      if (!part_word || (c.n - c.rank >= 1 && c.n - c.rank < 8)) break;
    end
    use_bank(bank);
    s = unsolved_syndrome(bank, c);
    if (s == '0) begin
      sb.fail("no syndrome found on which BP fails to converge");
      aborted = 1;
      return;
    end
    write_plan(bank, c, s, rel);
    if (part_word ? (rel.size() != 1 || c.n - c.rank >= 8) : (c.n - c.rank < 16)) begin
      sb.fail($sformatf("%0d non-pivot columns drawn", c.n - c.rank));
      aborted = 1;
      return;
    end
    plan_against_model(c, s, rel);
  endtask

  // ONE ROUND
  // MEM_INJECT must read the value armed, or with ARM clear and DONE set once applied
  task expect_inject(string what, logic [31:0] value, bit applied, output logic [31:0] seen);
    logic [31:0] expected;
    expected = applied ? {value[31:2], 2'b10} : value;
    rd(REG_MEM_INJECT, seen);
    if (seen != expected)
      sb.fail($sformatf("%s: MEM_INJECT reads %h, expected %h", what, seen, expected));
  endtask

  // Job A is armed for the word and stopped offset cycles from its write, then job B runs
  // with a full D. The arm for word 0 is made with no job in flight, and the arm for a later
  // word takes effect in the write cycle of the word before it, which it therefore misses.
  // The step lands jump cycles from the time base of the cycle before it.
  task stop_round(lbo_tb_case c, bit [255:0] s, int rel[$], int kind, int word, int offset, int lag,
                  logic [31:0] value, longint signed jump = 40_000);
    lbo_tb_frame            a;
    lbo_tb_frame            b;
    logic            [63:0] header;
    logic            [31:0] after_a;
    logic            [31:0] after_b;
    logic            [31:0] ue_before;
    logic            [83:0] expected  [$];
    longint unsigned        stop;
    longint unsigned        step_to;
    int                     delay;
    int                     steps;
    int                     status;
    int                     flag;
    bit                     stored;
    string                  size;
    string                  label;
    size   = (8 * word + 8 <= c.n - c.rank) ? "full" : "part";
    label  = $sformatf("%s %0d from the write of %s word %0d", stop_name(kind), offset, size, word);
    stored = offset > 0;
    steps  = sb.time_steps;
    rd(REG_MEM_UE, ue_before);

    // Job A, with the cutoff, the flush cycle or the step's flush cycle aimed at the write
    if (word == 0) wr(REG_MEM_INJECT, value, OKAY);
    delay = (kind == STOP_CUT) ? delay_for_cutoff(c, rel[word] + offset) : delay_full(c);
    wr(REG_DELAY, delay, OKAY);
    a = make_frame(c, s);
    send(a);
    stop = a.t_last + longint'(rel[word] + offset);
    if (kind == STOP_CUT) expect_time("cutoff of job A", a.capture + longint'(delay) - 8, stop);
    step_to = stop - 2 + longint'(jump);
    if (kind == STOP_STEP) begin
      if (now() + 1 >= stop - 2) sb.fail({label, ": too late to aim the step"});
      arm_step(stop - 2, step_to);
    end
    if (word > 0) inject_at(a.t_last + longint'(rel[word-1]), lag, value);
    if (kind == STOP_FLUSH) flush_in(stop);
    while (sys.step_armed && !sb.watchdog_fired) cycles(1);
    drain();
    expect_count({label, ": time steps"}, sb.time_steps, steps + (kind == STOP_STEP));
    expect_inject({label, ", after job A"}, value, stored, after_a);

    // Job B takes the injection at its word 0 unless A stored it
    wr(REG_DELAY, delay_full(c), OKAY);
    b = make_frame(c, s);
    send(b);
    drain();
    expect_inject({label, ", after job B"}, value, 1, after_b);
    if (!header_seen(b, header)) begin
      sb.fail({label, ": job B left no packet"});
      header = '0;
    end
    status = hdr_status(header);
    flag   = hdr_mem(header);
    if (stored ? flag : status != 3 || !flag)
      sb.fail($sformatf("%s: job B left with status %0d and memory flag %0d", label, status, flag));
    $display("STOP %s: MEM_INJECT %h after A and %h after B, B status %0d memory flag %0d", label,
             after_a, after_b, status, flag);
    expect_reg(REG_MEM_UE, ue_before + !stored);
    if (!stored) begin
      expect_reg(REG_MEM_UE_INFO, 32'h7);
      expect_reg(REG_MEM_UE_ADDR, 32'h0);
    end

    // A's flush record, then B's UE record at the merge of group 0. Records the model still
    // holds are reported here, so that a missing one does not shift the next rounds.
    if (kind == STOP_FLUSH) expected.push_back(record_of(9, a, stop - 1));
    if (kind == STOP_STEP) expected.push_back(record_of(8, a, step_to));
    if (!stored) expected.push_back(record_of(13, b, b.t_last + longint'(rel_osd0(c)) + 12));
    mem_counts_compare(label);
    check_mem_regs();
    expect_records(expected, label);
    check_no_records_left();
    mem_clear_all();
  endtask

  // TESTS
  // Three codes, each armed for a double error in chunk 0 of word 0 (bits 2 and 7) with job A
  // stopped two cycles before the word's write
  task test_stop_write_case(int kind);
    lbo_tb_case            c;
    bit            [255:0] s;
    int                    rel [$];
    longint signed         jump[3] = '{40_000, -2_000, 40_000};
    int                    rounds;
    rounds = 0;
    for (int code = 0; code < 3 && !aborted && !sb.watchdog_fired; code++) begin
      stop_code(1 - code % 2, 0, c, s, rel);
      if (aborted) return;
      stop_round(c, s, rel, kind, 0, -2, 0, 32'h021C_100D, jump[code]);
      rounds++;
    end
    measure("stop_rounds", rounds);
  endtask

  // Stops from four cycles before to one cycle after the write of word 0, of a later full
  // word and of the only word of a code with fewer than eight non-pivot columns. The steps
  // go forward and back in turn.
  task test_stop_sweep(int kind);
    lbo_tb_case         c;
    bit         [255:0] s;
    int                 rel    [$];
    int                 lag;
    int                 rounds;
    measure_write_lag(lag);
    rounds = 0;
    for (int part = 0; part < 2 && !aborted; part++) begin
      int targets[$];
      stop_code(1 - part, part, c, s, rel);
      if (aborted) return;
      targets.push_back(0);
      if (!part) targets.push_back($urandom_range(1, (c.n - c.rank) / 8 - 1));
      foreach (targets[k])
      for (int offset = -4; offset <= 1 && !sb.watchdog_fired; offset++) begin
        stop_round(c, s, rel, kind, targets[k], offset, lag, inject_value(RAM_CSTORE, 0, 0, 2, 7),
                   (offset % 2 != 0) ? -2_000 : 40_000);
        rounds++;
      end
    end
    measure("stop_rounds", rounds);
  endtask
