  // UE PATHS THAT LET A JOB GO ON
  // Included in the test class after the memory, window and cluster tests, whose helpers it
  // uses. The codes are drawn at run time, so every seed decodes a code of its own.

  task run_ue_paths(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "window_void_osd":      test_window_void_osd();
      "cluster_cstore_first": test_cluster_cstore_first();
      "cluster_cstore_later": test_cluster_cstore_later();
      "cstore_cl_many":       test_cluster_cstore_hand("cl_many");
      "cstore_cl_sixteen":    test_cluster_cstore_hand("cl_sixteen");
      default:                handled = 0;
    endcase
  endtask

  // RANDOM CODES
  // Every column is on two or three random checks, and no check goes past L_MAX. A check
  // left empty takes one edge, so that every row of the syndrome is used.
  function void draw_code(lbo_tb_case c, int n, int m, int iters, int lambda,
                          int weight_min = 2);
    int row_weight [256];
    int bank_degree[lbo_pkg::M_MAX];
    c.n      = n;
    c.m      = m;
    c.alpha  = 12;
    c.iters  = iters;
    c.lambda = lambda;
    for (int i = 0; i < 256; i++) begin
      c.h_row[i]    = '0;
      row_weight[i] = 0;
    end
    for (int j = 0; j < n; j++) begin
      int weight;
      c.h_col[j] = '0;
      weight     = $urandom_range(weight_min, 3);
      for (int tries = 0; tries < 50 && weight > 0; tries++) begin
        int row;
        row = $urandom_range(m - 1);
        if (c.h_col[j][row] || row_weight[row] >= lbo_pkg::L_MAX) continue;
        c.h_row[row][j] = 1'b1;
        c.h_col[j][row] = 1'b1;
        row_weight[row]++;
        weight--;
      end
      c.prior[j] = $urandom_range(4, 40);
    end
    for (int i = 0; i < m; i++)
    if (row_weight[i] == 0) begin
      int j;
      j = $urandom_range(n - 1);
      c.h_row[i][j] = 1'b1;
      c.h_col[j][i] = 1'b1;
      row_weight[i] = 1;
    end

    // L covers the row weights and the degree of every column bank
    foreach (bank_degree[p]) bank_degree[p] = 0;
    for (int j = 0; j < n; j++) bank_degree[j%lbo_pkg::M_MAX] += $countones(c.h_col[j]);
    c.sched_len = 1;
    for (int i = 0; i < m; i++) if (row_weight[i] > c.sched_len) c.sched_len = row_weight[i];
    foreach (bank_degree[p]) if (bank_degree[p] > c.sched_len) c.sched_len = bank_degree[p];
  endfunction

  // Draws a code, compiles its tables into a scratch folder and loads it into a bank that is
  // neither active nor locked.
  task random_case(int bank, int n, int m, int iters, int lambda, output lbo_tb_case c,
                   input int weight_min = 2);
    string root;
    string folder;
    string err;
    int    errors;
    if (!$value$plusargs("ROOT=%s", root)) root = ".";
    folder = $sformatf("ue_code_%0d_%08h", bank, $urandom());
    scratch_dirs.push_back(folder);
    scratch_dirs.push_back({folder, ".log"});
    c = new();
    draw_code(c, n, m, iters, lambda, weight_min);
    err = c.write_files(folder);
    if (err == "" && $system({"python3 ", root, "/dv/gen/lbo_tables.py ", folder, " --build ",
                              build_name(), " > ", folder, ".log 2>&1"}) != 0)
      err = {"the table compiler failed, see ", folder, ".log"};
    if (err == "") err = c.load(folder);
    if (err != "") begin
      sb.fail({"random code: ", err});
      aborted = 1;
      return;
    end
    $display("CASE random in bank %0d: N %0d M %0d rank %0d L %0d I %0d lambda %0d", bank, c.n,
             c.m, c.rank, c.sched_len, c.iters, c.lambda);
    sb.bind_case(bank, c);
    tbl.load(c, bank, errors);
    if (errors > 0) sb.fail($sformatf("%0d table bursts refused loading a random code", errors));
  endtask

  // A consistent syndrome on which BP does not converge, or zero when none was found
  function bit [255:0] unsolved_syndrome(int bank, lbo_tb_case c);
    bit [255:0] s;
    for (int tries = 0; tries < 400; tries++) begin
      s = c.syndrome_of(c.random_error(2 + tries % (c.n / 4 + 1)));
      if (s != '0 && conv_iter(bank, c, s) < 0) return s;
    end
    return '0;
  endfunction

  function bit header_seen(lbo_tb_frame f, output logic [63:0] header);
    header = '0;
    if (!sb.header_of.exists(f.job_id)) return 0;
    header = sb.header_of[f.job_id];
    return 1;
  endfunction

  // WINDOW JOB BEHIND A VOIDED CHECK
  // Adjacency word 0 of bank 1 is stored with a double error, so every check on the bank is
  // void. A START job A with D = 41 is released early, and a window job B captured five
  // cycles after it is admitted before the end E of A's check. B takes K = 0 and its memory
  // flag in E + 1, starts BP in E + 2, and with a D that covers the sweep goes on to OSD.
  task test_window_void_osd();
    lbo_tb_case      c;
    logic     [31:0] value;
    int              pairs;
    int              osd_seen;
    pairs    = (lbo_pkg::N_MAX > 512) ? 4 : 8;
    osd_seen = 0;

    inject_arm(RAM_ADJ, 1, 0, 3, 9);
    random_case(1, $urandom_range(36, 44), $urandom_range(10, 14), 2, 8, c);
    if (aborted) return;
    rd(REG_MEM_INJECT, value);
    if (value[1:0] != 2'b10)
      sb.fail($sformatf("MEM_INJECT reads %h after the load, expected DONE", value));
    write_window(1, c.n, 0);
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);

    for (int k = 0; k < pairs && !sb.watchdog_fired; k++) begin
      lbo_tb_frame     a;
      lbo_tb_frame     b;
      bit      [255:0] s;
      logic    [ 63:0] header;
      longint unsigned a_end;
      longint unsigned b_admit;

      s = unsolved_syndrome(1, c);
      if (s == '0) begin
        sb.fail("no syndrome found on which BP fails to converge");
        break;
      end

      // Job A, a START whose check ends at E = R + PB + 1 + ceil(N/8) + 6
      wr(REG_DELAY, 41, OKAY);
      a = window_frame(c, 1);
      send(a);
      a_end = a.capture + 41 + longint'((c.n + 63) / 64) + 1 + longint'((c.n + 7) / 8) + 6;

      // Job B, captured five cycles after A
      wr(REG_DELAY, delay_full(c) + 64, OKAY);
      b = make_frame(c, s);
      b.capture_fixed = 1;
      b.capture = a.capture + 5;
      send(b);
      b_admit = b.t_last + 2;
      if (b_admit >= a_end)
        sb.fail($sformatf("pair %0d: job B admitted at %0d, not before the check end %0d of A",
                          k, b_admit, a_end));
      drain();
      check_records();

      // The packets were checked against the model, and B must have been an OSD job
      if (!header_seen(b, header)) begin
        sb.fail($sformatf("pair %0d: job B left no packet", k));
      end else begin
        if (hdr_status(header) != 1 && hdr_status(header) != 5)
          sb.fail($sformatf("pair %0d: job B left with status %0d, not after its sweep", k,
                            hdr_status(header)));
        if (!hdr_mem(header))
          sb.fail($sformatf("pair %0d: job B left without the memory flag", k));
        osd_seen++;
      end
    end
    expect_count("voided window checks", sb.carry_voids, 2 * pairs);
    expect_count("window jobs behind a voided check that ran OSD", osd_seen, pairs);
    measure("window_mem_flags", sb.window_mem_flags);
  endtask

  // COLUMN-STORE UE ON A CLUSTER BANK
  // Cluster bank up with a random code in the bank that is not active, then selected
  task cluster_random_bank(int bank, output lbo_tb_case c);
    random_case(bank, $urandom_range(40, 64), $urandom_range(6, 16), 1, $urandom_range(16),
                c, 1);
    if (aborted) return;
    write_params3_fields(bank, 0, 0, 0, 1, 1);
    use_bank(bank);
    wr(REG_DELAY, delay_full_bank(c, bank), OKAY);
  endtask

  // A syndrome of a random error, now and then one drawn row by row
  function bit [255:0] cluster_syndrome(lbo_tb_case c);
    bit [255:0] s;
    if ($urandom_range(4) == 0) return c.random_syndrome();
    do s = c.syndrome_of(c.random_error($urandom_range(2, c.n / 4 + 2))); while (s == '0);
    return s;
  endfunction

  // Mostly a syndrome with two clusters or more whose merge of group 0 improves one of them,
  // so that a corrupted column can meet the rows of a second cluster in that merge
  function bit [255:0] group0_syndrome(int bank, lbo_tb_case c, output bit several);
    cluster_probe_t p;
    bit [255:0]     s;
    several = 0;
    if ($urandom_range(4) == 0) return cluster_syndrome(c);
    for (int tries = 0; tries < 300; tries++) begin
      int delta;
      int improved;
      s = c.syndrome_of(c.random_error($urandom_range(2, 8)));
      if (s == '0 || probe_cluster(bank, s, p) != 1) continue;
      void'(lbo_model_probe_merge(0, delta, improved));
      if (p.clusters < 2 || improved == 0) continue;
      several = 1;
      return s;
    end
    return cluster_syndrome(c);
  endfunction

  // Two codeword bits of one chunk of word 0, drawn in three ways: two rows below M of one
  // entry, the sign of an entry's prior with a row, index or sign bit of another entry, or
  // any two bits. Entry e starts at bit e EW of the word.
  function void cstore_bits(lbo_tb_case c, output int chunk, output int bit0, output int bit1);
    int ew;
    int live;
    int way;
    ew   = lbo_pkg::CSTORE_ENTRY_W;
    live = (c.n - c.rank > 8) ? 8 : c.n - c.rank;
    way  = $urandom_range(2);
    for (int tries = 0; tries < 200 && way < 2; tries++) begin
      int first;
      int second;
      if (way == 0) begin
        first  = $urandom_range(live - 1) * ew;
        second = first + $urandom_range(c.m - 1);
        first  = first + $urandom_range(c.m - 1);
      end else begin
        int field;
        first  = $urandom_range(live - 1) * ew + ew - 1;
        second = $urandom_range(live - 1) * ew;
        field  = $urandom_range(2);
        if (field == 0) second += $urandom_range(c.m - 1);
        else if (field == 1) second += lbo_pkg::M_MAX + $urandom_range(6);
        else second += ew - 1;
      end
      if (first == second || first / 64 != second / 64) continue;
      chunk = first / 64;
      bit0  = first % 64;
      bit1  = second % 64;
      return;
    end
    chunk = $urandom_range(lbo_pkg::CSTORE_CHUNKS - 1);
    bit0  = $urandom_range(71);
    do bit1 = $urandom_range(71); while (bit1 == bit0);
  endfunction

  // Every job is armed before it is sent, so its column-store word 0 is stored with the
  // error. With the merge of group 0 gone the record keeps OSD-0.
  task test_cluster_cstore_first();
    lbo_tb_case c;
    int         codes;
    int         jobs;
    int         first_acts;
    int         several_seen;
    several_seen = 0;
    codes      = 6;
    jobs       = 10;
    first_acts = 0;
    for (int code = 0; code < codes && !aborted && !sb.watchdog_fired; code++) begin
      int bank;
      bank = 1 - code % 2;
      cluster_random_bank(bank, c);
      if (aborted) return;
      for (int k = 0; k < jobs && !sb.watchdog_fired; k++) begin
        lbo_tb_frame        f;
        logic        [63:0] header;
        int                 chunk;
        int                 bit0;
        int                 bit1;
        int                 ue_before;
        bit                 several;
        cstore_bits(c, chunk, bit0, bit1);
        ue_before = lbo_model_mem_count(now() + 1, 1);
        inject_arm(RAM_CSTORE, 0, chunk, bit0, bit1);
        f = make_frame(c, group0_syndrome(bank, c, several));
        several_seen += several;
        send(f);
        drain();
        check_records();
        if (header_seen(f, header) && hdr_mem(header) && hdr_status(header) == 3 &&
            lbo_model_mem_count(now() + 1, 1) > ue_before)
          first_acts++;
      end
      check_mem_regs();
      mem_clear_all();
    end
    measure("osd0_after_group0_ue", first_acts);
    measure("group0_several_clusters", several_seen);
    if (first_acts == 0) sb.fail("no job kept OSD-0 after a UE at the merge of group 0");
  endtask

  // The arm takes effect between the writes of words x - 1 and x of the job's elimination,
  // so the UE is read at group x and the record keeps the result after merge x - 1.
  task test_cluster_cstore_later();
    lbo_tb_case c;
    int         lag;
    int         codes;
    int         jobs;
    int         placed;
    codes  = 3;
    jobs   = 8;
    placed = 0;
    measure_write_lag(lag);
    for (int code = 0; code < codes && !aborted && !sb.watchdog_fired; code++) begin
      int bank;
      bank = 1 - code % 2;
      cluster_random_bank(bank, c);
      if (aborted) return;
      for (int k = 0; k < jobs && !sb.watchdog_fired; k++) begin
        lbo_tb_frame            f;
        int                     chunk;
        int                     bit0;
        int                     bit1;
        int                     words;
        int                     group;
        longint unsigned        w_prev;
        longint unsigned        w_next;
        bit              [255:0] s;
        s = unsolved_syndrome(bank, c);
        if (s == '0) begin
          sb.fail("no syndrome found on which BP fails to converge");
          break;
        end
        f = make_frame(c, s);
        send(f);

        // Words of the job's elimination, as the model plans them at admission
        words = 0;
        while (words < 64 && lbo_model_cstore_write(words) != 0) words++;
        if (words < 2) begin
          sb.fail($sformatf("job %0d: %0d column-store writes planned", f.job_id, words));
          drain();
          continue;
        end
        group  = $urandom_range(1, words - 1);
        w_prev = lbo_model_cstore_write(group - 1);
        w_next = lbo_model_cstore_write(group);
        cstore_bits(c, chunk, bit0, bit1);
        $display("MEM job %0d: column-store words %0d and %0d written at %0d and %0d", f.job_id,
                 group - 1, group, w_prev, w_next);
        if (w_next <= w_prev) sb.fail("no cycle between two column-store writes");
        else inject_at(w_next - 1, lag, inject_value(RAM_CSTORE, 0, chunk, bit0, bit1));
        drain();
        check_records();
        placed++;
      end
      check_mem_regs();
      mem_clear_all();
    end
    measure("later_group_ue", placed);
  endtask

  // COLUMN-STORE UE ON A HAND CLUSTER CASE
  // Two codeword bits of chunk 0 aimed at entry 0 of word 0. The entry holds the reduced
  // column, the original index and the prior, and the reduced column sits at one end of it.
  // Both ends are drawn, so that a flip lands on a row whichever end holds the column.
  function int entry_row_bit(lbo_tb_case c, bit top);
    int row;
    row = $urandom_range(c.m - 1);
    return top ? lbo_pkg::CSTORE_ENTRY_W - lbo_pkg::M_MAX + row : row;
  endfunction

  function void hand_cstore_bits(lbo_tb_case c, output int bit0, output int bit1);
    int way;
    bit top;
    way = $urandom_range(9);
    top = $urandom_range(1);
    if (way < 6) begin
      bit0 = entry_row_bit(c, top);
      do bit1 = entry_row_bit(c, top); while (bit1 == bit0);
    end else if (way < 9) begin
      bit0 = entry_row_bit(c, top);
      bit1 = 64 + $urandom_range(7);
    end else begin
      bit0 = $urandom_range(lbo_pkg::CSTORE_ENTRY_W - 1);
      do bit1 = $urandom_range(lbo_pkg::CSTORE_ENTRY_W - 1); while (bit1 == bit0);
    end
  endfunction

  // Every job is armed for a double error in chunk 0 of its column-store word 0. On cl_many
  // the first job is a syndrome whose group 0 improves two clusters, with bits 21 and 36, so
  // that the corrupted entry takes a pivot row of the other cluster's best.
  task test_cluster_cstore_hand(string case_name);
    lbo_tb_case c;
    int         jobs;
    int         ue_acts;
    jobs    = 80;
    ue_acts = 0;
    hand_use(case_name, c);
    if (aborted) return;

    for (int k = 0; k < jobs && !sb.watchdog_fired; k++) begin
      lbo_tb_frame         f;
      logic        [ 63:0] header;
      bit          [255:0] s;
      int                  bit0;
      int                  bit1;
      int                  ue_before;
      if (k == 0 && case_name == "cl_many") begin
        s    = 256'h28a0615d;
        bit0 = 36;
        bit1 = 21;
      end else begin
        s = c.syndrome_of(c.random_error($urandom_range(1, 8)));
        hand_cstore_bits(c, bit0, bit1);
      end
      $display("MEM job %0d: syndrome %h, column store chunk 0 bits %0d and %0d", next_job, s,
               bit0, bit1);

      ue_before = lbo_model_mem_count(now() + 1, 1);
      inject_arm(RAM_CSTORE, 0, 0, bit0, bit1);
      f = make_frame(c, s);
      send(f);
      drain();
      check_records();
      if (header_seen(f, header) && hdr_mem(header) &&
          lbo_model_mem_count(now() + 1, 1) > ue_before)
        ue_acts++;
      if (k % 16 == 15) begin
        check_mem_regs();
        mem_clear_all();
      end
    end
    measure("hand_cstore_ue_acts", ue_acts);
    if (ue_acts == 0) sb.fail({"no job on ", case_name, " took a column-store UE"});
  endtask

