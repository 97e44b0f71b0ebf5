// Unit testbench of the BP engine against the reference model.
`include "lbo_model_dpi.svh"

module tb_lbo_bp;

  import lbo_pkg::*;

  localparam int SYN_BITS = 256;
  localparam int COL_BITS = 4096;
  localparam int POST_BITS = 40960;
  localparam int SOFT_BITS = 2048;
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
  bank_param2_t param2;
  alpha_sched_t alpha_sched;
  logic [N_MAX-1:0] erase;
  logic [M_MAX-1:0][MU_W-1:0] mu;  // of the next job
  bank_param3_t param3;
  logic [M_MAX-1:0][MU_W-1:0] mu_in;
  bank_param3_t param3_in;
  bank_param4_t param4;  // of the next job
  bank_param4_t param4_in;
  // The bank inputs of a job are driven from its start cycle on, as the slot
  // drives them, so a load that takes them a cycle early sees the job before.
  logic [N_MAX-1:0][PRIOR_W-1:0] prior_in;
  bank_param2_t param2_in;
  logic [N_MAX-1:0] erase_in;
  logic sched_rd_en;
  logic [SLOT_W-1:0] sched_rd_addr;
  logic sched_rd_use;
  logic [SCHED_BITS-1:0] sched_rd_data;
  mem_flag_t sched_rd_flag;
  logic busy;
  job_tag_t tag_out;
  logic hd_wr;
  logic [N_MAX-1:0] hd;
  logic [ITER_W-1:0] iters_out;
  logic [M_MAX-1:0] flips;
  logic conv;
  logic done;
  logic mem_ev;
  mem_flag_t mem_flag;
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
  int job_len;
  string case_name;
  string case_dir;
  string names[$] = '{"tiny", "qc32", "hgp", "qc32_flat", "qc64", "qc256"};

  // RESULTS
  int errors = 0;
  int jobs = 0;
  int jobs_conv = 0;
  int jobs_done = 0;
  int jobs_abort = 0;
  int jobs_last_iter = 0;
  int jobs_reset = 0;
  int jobs_ce = 0;
  int jobs_ue = 0;
  int jobs_ue_aborted = 0;
  int jobs_sched = 0;
  int jobs_erase = 0;
  int jobs_same = 0;
  int jobs_soft = 0;
  int jobs_soft_sched = 0;
  int jobs_flipped = 0;
  int jobs_flip_conv = 0;
  int jobs_empty_row = 0;
  int jobs_layered = 0;
  int jobs_layered_apart = 0;
  int jobs_layered_soft = 0;
  int cases_run = 0;
  int case_iter_time;
  int iter_time_l12 = -1;
  int iter_time_lmax = -1;
  longint cycle = 0;
  bit reset_ends = 1'b0;

  // SCHEDULE FLAGS PLANTED BY READ INDEX WITHIN THE JOB
  localparam int INJECT_MAX = 4;
  int inject_count = 0;
  int inject_read[INJECT_MAX];
  bit inject_ue[INJECT_MAX];
  mem_err_t inject_err[INJECT_MAX];
  int read_index = 0;

  // RESULTS OF THE LAST JOB, FOR RUNS THAT MUST AGREE
  logic [N_MAX-1:0] job_hd[ITER_MAX+1];
  logic [N_MAX-1:0][POST_W-1:0] job_post;
  int job_conv;
  logic [M_MAX-1:0] job_flips[ITER_MAX+1];
  logic [M_MAX-1:0] saved_flips[ITER_MAX+1];
  logic [M_MAX-1:0][7:0] soft_value;  // readout byte of each check, for the model
  bit empty_row = 1'b0;
  logic [N_MAX-1:0] saved_hd[ITER_MAX+1];
  logic [N_MAX-1:0][POST_W-1:0] saved_post;
  int saved_conv;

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
      .i_prior        (prior_in),
      .i_param2       (param2_in),
      .i_alpha_sched  (alpha_sched),
      .i_erase        (erase_in),
      .i_mu           (mu_in),
      .i_param3       (param3_in),
      .i_param4       (param4_in),
      .o_sched_rd_en  (sched_rd_en),
      .o_sched_rd_addr(sched_rd_addr),
      .o_sched_rd_use (sched_rd_use),
      .i_sched_rd_data(sched_rd_data),
      .i_sched_rd_flag(sched_rd_flag),
      .o_busy         (busy),
      .o_tag          (tag_out),
      .o_hd_wr        (hd_wr),
      .o_hd           (hd),
      .o_iters        (iters_out),
      .o_flips        (flips),
      .o_conv         (conv),
      .o_done         (done),
      .o_mem_ev       (mem_ev),
      .o_mem_flag     (mem_flag),
      .o_post         (post)
  );

  // SCHEDULE MEMORY, TWO-CYCLE READ WITH FLAGS
  // The data of a read is held until the data of the next one, as the RAM
  // wrapper holds it, and the flag is valid for one cycle only.
  logic read_1_en = 1'b0;
  logic [SLOT_W-1:0] read_1_addr;
  mem_flag_t read_1_flag;

  always @(posedge clk) begin
    int index;
    mem_flag_t flag;
    index = (start === 1'b1) ? 0 : read_index;
    flag  = '0;
    // Reads are checked out of reset only, because a random start state can
    // show one before the first reset edge.
    if (sched_rd_en === 1'b1 && rst_n === 1'b1) begin
      if (sched_rd_use !== (int'(sched_rd_addr) < job_len)) begin
        fail($sformatf(
             "o_sched_rd_use %b on a read of slot %0d at L = %0d",
             sched_rd_use,
             sched_rd_addr,
             job_len
             ));
      end
      if (int'(sched_rd_addr) != index % job_len) begin
        fail($sformatf("read %0d of the job is of slot %0d", index, sched_rd_addr));
      end
      for (int i = 0; i < inject_count; i++) begin
        if (inject_read[i] == index) begin
          if (inject_ue[i]) flag.ue = inject_err[i];
          else flag.ce = inject_err[i];
        end
      end
      read_index <= index + 1;
    end
    read_1_en   <= sched_rd_en;
    read_1_addr <= sched_rd_addr;
    read_1_flag <= flag;
    if (read_1_en === 1'b1) begin
      sched_rd_data <= sched_mem[read_1_addr];
    end
    sched_rd_flag <= (read_1_en === 1'b1) ? read_1_flag : '0;
  end

  // CHECKING
  function automatic void fail(input string msg);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) begin
      $display("ERROR cycle %0d case %s: %s", cycle, case_name, msg);
    end
  endfunction

  // SCHEDULE
  // The testbench compiles its own schedule from H. Column j sits in bank
  // j mod M_MAX at index j div M_MAX. The edges of the lane-bank multigraph are
  // coloured by alternating paths, so max(row weight, bank degree) slots
  // suffice, and each slot is routed through the Benes network by the
  // looping algorithm. Fields the engine must ignore are filled at random.
  localparam int PORTS = NET_PORTS;
  localparam int HALF = PORTS / 2;

  int edge_lane[$];
  int edge_col [$];

  // Stage settings for a permutation, perm[x] the lane port reached from bank
  // port x. Level d splits 2^d blocks of PORTS >> d ports, block b having its
  // switches from b * size / 2 in stages d and NET_STAGES - 1 - d.
  function automatic logic [NET_SWITCH_BITS-1:0] route(input int perm[PORTS]);
    logic [NET_SWITCH_BITS-1:0] bits;
    int level[PORTS];
    int next_level[PORTS];
    int local_perm[PORTS];
    int inverse[PORTS];
    int side[PORTS];
    int size;
    int first;
    int x;
    bits  = '0;
    level = perm;
    for (int d = 0; d < NET_LOG - 1; d++) begin
      size = PORTS >> d;
      for (int b = 0; b < (1 << d); b++) begin
        first = b * size / 2;
        for (int i = 0; i < size; i++) local_perm[i] = level[b*size+i];
        for (int i = 0; i < size; i++) inverse[local_perm[i]] = i;
        for (int i = 0; i < size; i++) side[i] = -1;
        for (int start = 0; start < size; start += 2) begin
          if (side[start] != -1) continue;
          x = start;
          while (side[x] == -1) begin
            side[x] = 0;
            side[x^1] = 1;
            x = inverse[local_perm[x^1]^1];
          end
          if (side[x] != 0) fail("looping algorithm closed a loop on the wrong side");
        end
        for (int i = 0; i < size / 2; i++) begin
          bits[d*HALF+first+i] = side[2*i][0];
          bits[(NET_STAGES-1-d)*HALF+first+i] = side[inverse[2*i]][0];
        end
        for (int i = 0; i < size; i++) begin
          next_level[b*size+side[i]*(size/2)+i/2] = local_perm[i] / 2;
        end
      end
      level = next_level;
    end
    for (int b = 0; b < HALF; b++) bits[(NET_LOG-1)*HALF+b] = (level[2*b] != 0);
    return bits;
  endfunction

  // Carries bank ports to lane ports through the settings, as a check of route().
  function automatic void check_route(input logic [NET_SWITCH_BITS-1:0] bits,
                                      input int perm[PORTS]);
    int value  [PORTS];
    int swapped[PORTS];
    int size;
    int first;
    for (int x = 0; x < PORTS; x++) value[x] = x;
    // forward through the recursive network, stage by stage
    for (int t = 0; t < NET_STAGES; t++) begin
      int d;
      d = (t < NET_LOG) ? t : NET_STAGES - 1 - t;
      size = PORTS >> d;
      for (int b = 0; b < (1 << d); b++) begin
        first = b * size / 2;
        for (int i = 0; i < size / 2; i++) begin
          int lo;
          int hi;
          lo = value[b*size+2*i];
          hi = value[b*size+2*i+1];
          if (bits[t*HALF+first+i]) begin
            swapped[b*size+2*i]   = hi;
            swapped[b*size+2*i+1] = lo;
          end else begin
            swapped[b*size+2*i]   = lo;
            swapped[b*size+2*i+1] = hi;
          end
        end
      end
      // unshuffle into the halves after a first-half stage, shuffle back after
      // a second-half one
      if (t < NET_LOG - 1) begin
        for (int b = 0; b < (1 << d); b++) begin
          for (int i = 0; i < size; i++) value[b*size+(i%2)*(size/2)+i/2] = swapped[b*size+i];
        end
      end else if (t < NET_STAGES - 1) begin
        size = PORTS >> (d - 1);
        for (int b = 0; b < (1 << (d - 1)); b++) begin
          for (int i = 0; i < size; i++)
          value[b*size+2*(i%(size/2))+i/(size/2)] = swapped[b*size+i];
        end
      end else begin
        value = swapped;
      end
    end
    for (int y = 0; y < PORTS; y++) begin
      if (perm[value[y]] != y) begin
        fail($sformatf("schedule routes bank %0d to lane %0d, not %0d", value[y], y, perm[value[y]]
             ));
        return;
      end
    end
  endfunction

  // Colours every edge in degree colours, each lane and bank taking one edge
  // of a colour at most. Returns the colour of each edge, or an empty array.
  function automatic void colour_edges(input int colours, output int colour[$]);
    int at_lane[M_MAX][SCHED_SLOTS];
    int at_bank[VN_BANKS][SCHED_SLOTS];
    int path[$];
    int lane;
    int bank;
    int a;
    int b;
    int node;
    bit on_bank;
    int want;
    int f;
    colour.delete();
    for (int i = 0; i < M_MAX; i++) for (int c = 0; c < SCHED_SLOTS; c++) at_lane[i][c] = -1;
    for (int p = 0; p < VN_BANKS; p++) for (int c = 0; c < SCHED_SLOTS; c++) at_bank[p][c] = -1;
    for (int e = 0; e < edge_lane.size(); e++) colour.push_back(-1);
    for (int e = 0; e < edge_lane.size(); e++) begin
      lane = edge_lane[e];
      bank = edge_col[e] % VN_BANKS;
      a = -1;
      b = -1;
      for (int c = colours - 1; c >= 0; c--) begin
        if (at_lane[lane][c] == -1) a = c;
        if (at_bank[bank][c] == -1) b = c;
      end
      if (a < 0 || b < 0) begin
        fail($sformatf("degree above %0d at lane %0d or bank %0d", colours, lane, bank));
        colour.delete();
        return;
      end
      if (at_bank[bank][a] != -1) begin
        path.delete();
        node = bank;
        on_bank = 1'b1;
        want = a;
        forever begin
          f = on_bank ? at_bank[node][want] : at_lane[node][want];
          if (f == -1) break;
          path.push_back(f);
          node = on_bank ? edge_lane[f] : edge_col[f] % VN_BANKS;
          on_bank = !on_bank;
          want = (want == a) ? b : a;
        end
        foreach (path[i]) begin
          at_lane[edge_lane[path[i]]][colour[path[i]]] = -1;
          at_bank[edge_col[path[i]]%VN_BANKS][colour[path[i]]] = -1;
        end
        foreach (path[i]) begin
          colour[path[i]] = (colour[path[i]] == a) ? b : a;
          at_lane[edge_lane[path[i]]][colour[path[i]]] = path[i];
          at_bank[edge_col[path[i]]%VN_BANKS][colour[path[i]]] = path[i];
        end
        if (at_lane[lane][a] != -1 || at_bank[bank][a] != -1) begin
          fail($sformatf("recolouring failed at edge %0d", e));
          colour.delete();
          return;
        end
      end
      colour[e] = a;
      at_lane[lane][a] = e;
      at_bank[bank][a] = e;
    end
  endfunction

  // Schedule of the loaded case into sched_mem. L becomes the number of slots
  // the colouring needs where the case asks for fewer.
  function automatic bit build_schedule();
    int lane_degree[M_MAX];
    int bank_degree[VN_BANKS];
    int degree;
    int colour[$];
    int lane_of_bank[PORTS];
    int index_of_bank[PORTS];
    int perm[PORTS];
    bit used[PORTS];
    int free_lane;
    logic [NET_SWITCH_BITS-1:0] bits;
    int field;

    edge_lane.delete();
    edge_col.delete();
    for (int i = 0; i < M_MAX; i++) lane_degree[i] = 0;
    for (int p = 0; p < VN_BANKS; p++) bank_degree[p] = 0;
    for (int i = 0; i < case_m; i++) begin
      for (int j = 0; j < case_n; j++) begin
        if (!h_rows[i][j]) continue;
        edge_lane.push_back(i);
        edge_col.push_back(j);
        lane_degree[i]++;
        bank_degree[j%VN_BANKS]++;
      end
    end
    degree = 1;
    foreach (lane_degree[i]) if (lane_degree[i] > degree) degree = lane_degree[i];
    foreach (bank_degree[p]) if (bank_degree[p] > degree) degree = bank_degree[p];
    if (degree > SCHED_SLOTS) begin
      fail($sformatf("case %s needs %0d slots, above L_MAX", case_name, degree));
      return 1'b0;
    end
    colour_edges(degree, colour);
    if (colour.size() != edge_lane.size()) return 1'b0;
    if (degree > case_len) case_len = degree;

    for (int slot = 0; slot < SCHED_SLOTS; slot++) begin
      for (int w = 0; w < SCHED_BITS; w += 32) sched_mem[slot][w+:32] = $urandom;
      for (int p = 0; p < PORTS; p++) begin
        lane_of_bank[p] = -1;
        index_of_bank[p] = 0;
        used[p] = 1'b0;
      end
      foreach (colour[e]) begin
        if (colour[e] != slot) continue;
        lane_of_bank[edge_col[e]%VN_BANKS] = edge_lane[e];
        index_of_bank[edge_col[e]%VN_BANKS] = edge_col[e] / VN_BANKS;
        used[edge_lane[e]] = 1'b1;
      end
      free_lane = 0;
      for (int p = 0; p < PORTS; p++) begin
        if (lane_of_bank[p] >= 0) begin
          perm[p] = lane_of_bank[p];
        end else begin
          while (used[free_lane]) free_lane++;
          perm[p] = free_lane;
          used[free_lane] = 1'b1;
        end
      end
      bits = route(perm);
      check_route(bits, perm);
      sched_mem[slot][NET_SWITCH_BITS-1:0] = bits;
      for (int p = 0; p < VN_BANKS; p++) begin
        field = SCHED_BANK_BASE + BANK_SLOT_W * p;
        sched_mem[slot][field] = (lane_of_bank[p] >= 0);
        if (lane_of_bank[p] >= 0)
          sched_mem[slot][field+1+:BANK_IDX_W] = BANK_IDX_W'(index_of_bank[p]);
      end
    end
    return 1'b1;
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

    if (!build_schedule()) return 1'b0;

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

  // The model takes the ALPHA table as its four table words and the map as sent.
  function automatic void model_setup(input int alpha, input int iters);
    bit              [ITER_MAX*8-1:0] table_words;
    bit              [  COL_BITS-1:0] map;
    longint unsigned                  word3;
    table_words = '0;
    for (int k = 0; k < ITER_MAX; k++) table_words[8*k+:8] = 8'(alpha_sched[k]);
    map = COL_BITS'(erase);
    lbo_model_set_params(0, alpha, iters, case_lambda);
    lbo_model_set_params2(0, int'(param2.erase), int'($signed(param2.erase_llr)),
                          int'(param2.asched));
    lbo_model_set_alpha(0, table_words);
    lbo_model_set_erase(map);
    word3 = 64'(param3.soft_syn) | (64'(param3.osd_e) << 1) | (64'(param3.cluster) << 2) |
        (64'(param3.order) << 8) | (64'(param3.layers) << 12);
    if (lbo_model_set_param3_word(0, word3) != 0) fail("model refused PARAM3");
    if (lbo_model_set_param4_word(0, 64'(param4)) != 0) fail("model refused PARAM4");
    lbo_model_set_soft(SOFT_BITS'(soft_value));
  endfunction

  // Job inputs from the bench's copies
  function automatic void present_inputs();
    mu_in = mu;
    param3_in = param3;
    prior_in = prior;
    param2_in = param2;
    erase_in = erase;
    param4_in = param4;
  endfunction

  function automatic void show_case();
    $display("case %s: N %0d M %0d L %0d alpha %0d I %0d", case_name, case_n, case_m, case_len,
             case_alpha, case_iters);
  endfunction

  // Up to count distinct bits below limit
  function automatic logic [N_MAX-1:0] random_set(input int count, input int limit);
    logic [N_MAX-1:0] set;
    set = '0;
    for (int k = 0; k < count; k++) set[$urandom_range(0, limit-1)] = 1'b1;
    return set;
  endfunction

  function automatic logic [N_MAX-1:0] random_map(input int weight);
    return random_set(weight, case_n);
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

  // PLANTED FLAGS
  function automatic void inject_clear();
    inject_count = 0;
  endfunction

  // A flag on read r of the job, which is slot r % L of pass r / L. Passes
  // alternate check and variable, from check pass 0.
  function automatic void inject(input int read, input bit ue);
    mem_err_t err;
    err.valid = 1'b1;
    err.addr = MEM_ADDR_W'(read % job_len);
    err.chunk = MEM_CHUNK_W'($urandom_range(0, SCHED_SLOT_WORDS - 1));
    err.bit_pos = ue ? '0 : ECC_BIT_W'($urandom_range(0, ECC_CODE_W - 1));
    inject_read[inject_count] = read;
    inject_ue[inject_count] = ue;
    inject_err[inject_count] = err;
    inject_count++;
  endfunction

  // Last cycle of linear pass p: check pass p / 2 when p is even, else
  // variable pass (p - 1) / 2.
  function automatic longint pass_end(input longint s_cycle, input int p, input int t_cp,
                                      input int t_it);
    if (p % 2 == 0) return s_cycle + (p / 2) * t_it + t_cp - 1;
    return s_cycle + ((p - 1) / 2 + 1) * t_it - 1;
  endfunction

  // First CE and first UE planted in pass p, by read order.
  function automatic mem_flag_t pass_flag(input int p);
    mem_flag_t flag;
    int ce_read;
    int ue_read;
    flag = '0;
    ce_read = -1;
    ue_read = -1;
    for (int i = 0; i < inject_count; i++) begin
      if (inject_read[i] / job_len != p) continue;
      if (inject_ue[i] && (ue_read < 0 || inject_read[i] < ue_read)) begin
        ue_read = inject_read[i];
        flag.ue = inject_err[i];
      end
      if (!inject_ue[i] && (ce_read < 0 || inject_read[i] < ce_read)) begin
        ce_read = inject_read[i];
        flag.ce = inject_err[i];
      end
    end
    return flag;
  endfunction

  // JOBS AND CASES
  // The job and case tasks are static methods of a class, because Verilator
  // copies a module task into every caller, and the job task alone has some
  // seventy callers. As methods they are compiled once each.
  class test_tasks;

    // MODEL TRACE
    // The model always writes 4,096 columns. They are cut to N_MAX at once, so
    // that no wide value is passed on.
    static function int trace(input logic [M_MAX-1:0] s, input int k, output bit [N_MAX-1:0] hd_out,
                              output bit [N_MAX-1:0][POST_W-1:0] post_out);
      bit [SYN_BITS-1:0] s_wide;
      bit [COL_BITS-1:0] hd_wide;
      bit [POST_BITS-1:0] post_wide;
      s_wide = SYN_BITS'(s);
      trace = lbo_model_bp_trace(0, s_wide, k, hd_wide, post_wide);
      hd_out = hd_wide[N_MAX-1:0];
      post_out = post_wide[N_MAX*POST_W-1:0];
    endfunction

    static function int model_conv(input logic [M_MAX-1:0] s, input int alpha, input int iters);
      bit [N_MAX-1:0] hd_model;
      bit [N_MAX-1:0][POST_W-1:0] post_model;
      model_setup(alpha, iters);
      return trace(s, 0, hd_model, post_model);
    endfunction

    // ONE JOB
    // The job starts at the next negedge. Every cycle is sampled and driven at the
    // negedge, so the values seen belong to that cycle. The task returns in the
    // last cycle the engine serves the job, so the engine must be free in the
    // cycle the next job is driven. The job runs at L = job_len, which may pad
    // the case's schedule with empty slots, and with the planted flags.
    //   abort_at: cycles after S of an abort, or -1
    //   hold: cycles from done to release
    //   reset_at: cycles after S of a two-cycle reset, or -1
    static task run_job(input logic [M_MAX-1:0] s, input int alpha, input int iters,
                        input int abort_at, input int hold, input int reset_at);
      bit [N_MAX-1:0] hd_model[ITER_MAX+1];
      bit [SYN_BITS-1:0] flips_model[ITER_MAX+1];
      bit [N_MAX-1:0] hd_scratch;
      bit [N_MAX-1:0][POST_W-1:0] post_model;
      bit [N_MAX-1:0][POST_W-1:0] post_scratch;
      logic [N_MAX-1:0][POST_W-1:0] post_held;
      job_tag_t job_tag;
      mem_flag_t flag_expected;
      int conv_k;
      int last_k;
      int last_pass;
      int ue_pass;
      bit stopped;
      int len;
      int t_cp;
      int t_it;
      longint s_cycle;
      longint end_cycle;
      longint t;
      bit kind_conv;
      bit kind_hd;
      bit kind_done;
      bit kind_mem;
      int k_hd;
      int first_hd;
      bit is_abort;
      bit flipped;

      model_setup(alpha, iters);
      conv_k = trace(s, 0, hd_model[0], post_scratch);
      lbo_model_trace_flips(flips_model[0]);
      if (flips_model[0] != '0) fail("model flips at iteration 0");
      if (conv_k > iters) fail($sformatf("model converged at %0d past I = %0d", conv_k, iters));
      last_k = (conv_k >= 0) ? conv_k : iters;
      for (int k = 1; k <= last_k; k++) begin
        void'(trace(s, k, hd_model[k], post_scratch));
        lbo_model_trace_flips(flips_model[k]);
      end
      void'(trace(s, iters, hd_scratch, post_model));

      len = job_len;
      t_cp = len + 8;
      t_it = 2 * len + 16;
      job_tag = job_tag_t'($urandom);

      // The first pass with a UE stops the job at its end, if the job gets there.
      last_pass = 2 * last_k;
      ue_pass = -1;
      for (int i = 0; i < inject_count; i++) begin
        if (inject_ue[i] && (ue_pass < 0 || inject_read[i] / len < ue_pass)) begin
          ue_pass = inject_read[i] / len;
        end
      end
      stopped = (ue_pass >= 0) && (ue_pass <= last_pass);
      if (stopped) last_pass = ue_pass;
      for (int k = 0; k <= ITER_MAX; k++) begin
        job_hd[k] = '0;
        job_flips[k] = '0;
      end
      job_post = '0;
      job_conv = -1;

      @(negedge clk);
      s_cycle = cycle;
      if (reset_ends) begin
        rst_n = 1'b1;
        reset_ends = 1'b0;
      end
      if (busy !== 1'b0) fail("engine busy in the start cycle");
      start = 1'b1;
      tag = job_tag;
      present_inputs();
      syndrome = s;
      param.n = NCNT_W'(case_n);
      param.m = MCNT_W'(case_m);
      param.sched_len = SLOT_W'(len);
      param.alpha = ALPHA_W'(alpha);
      param.iters = ITER_W'(iters);
      param.lambda = LAMBDA_W'(case_lambda);

      if (stopped) end_cycle = pass_end(s_cycle, ue_pass, t_cp, t_it);
      else if (conv_k >= 0) end_cycle = s_cycle + conv_k * t_it + t_cp - 1;
      else end_cycle = s_cycle + iters * t_it + t_cp - 1 + ((hold < 1) ? 1 : hold);
      is_abort = (abort_at >= 0) && (s_cycle + abort_at <= end_cycle);
      if (is_abort) end_cycle = s_cycle + abort_at;
      first_hd = -1;
      flipped  = 1'b0;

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
            if (conv || done || hd_wr || busy || mem_ev) fail("event or busy in reset");
            reset_ends = 1'b1;
            jobs_reset++;
            inject_clear();
            return;
          end
          continue;
        end

        // busy from S + 1 up to the last cycle of the job
        if (t > s_cycle && busy !== (t <= end_cycle)) begin
          fail($sformatf("o_busy %b at S + %0d, job ends at S + %0d", busy, t - s_cycle,
                         end_cycle - s_cycle));
        end

        // expected event in this cycle
        kind_conv = 1'b0;
        kind_hd = 1'b0;
        kind_done = 1'b0;
        kind_mem = 1'b0;
        flag_expected = '0;
        k_hd = 0;
        for (int p = 0; p <= last_pass; p++) begin
          if (t != pass_end(s_cycle, p, t_cp, t_it)) continue;
          flag_expected = pass_flag(p);
          kind_mem = flag_expected.ce.valid || flag_expected.ue.valid;
          if (stopped && p == ue_pass) continue;
          if (p % 2 == 0) begin
            kind_conv = (conv_k == p / 2);
            kind_done = (conv_k < 0) && (p / 2 == iters);
          end else begin
            kind_hd = 1'b1;
            k_hd = (p - 1) / 2;
          end
        end
        if (t > end_cycle) begin
          kind_conv = 1'b0;
          kind_hd   = 1'b0;
          kind_done = 1'b0;
          kind_mem  = 1'b0;
        end

        // An abort cycle may or may not show the event already registered for it.
        if (is_abort && t == end_cycle) begin
          if (!conv) kind_conv = 1'b0;
          if (!done) kind_done = 1'b0;
          if (!hd_wr) kind_hd = 1'b0;
          if (!mem_ev) kind_mem = 1'b0;
        end

        if (conv !== kind_conv)
          fail($sformatf("o_conv %b at S + %0d, expected %b", conv, t - s_cycle, kind_conv));
        if (done !== kind_done)
          fail($sformatf("o_done %b at S + %0d, expected %b", done, t - s_cycle, kind_done));
        if (hd_wr !== kind_hd)
          fail($sformatf("o_hd_wr %b at S + %0d, expected %b", hd_wr, t - s_cycle, kind_hd));
        if (mem_ev !== kind_mem)
          fail($sformatf("o_mem_ev %b at S + %0d, expected %b", mem_ev, t - s_cycle, kind_mem));

        if (mem_ev === 1'b1 && kind_mem) begin
          if (mem_flag !== flag_expected) begin
            fail($sformatf(
                 "o_mem_flag %h at S + %0d, expected %h", mem_flag, t - s_cycle, flag_expected));
          end
          if (tag_out !== job_tag) fail("o_tag wrong at o_mem_ev");
        end
        if (conv === 1'b1 && kind_conv) begin
          if (iters_out !== ITER_W'(conv_k))
            fail($sformatf("o_iters %0d at convergence %0d", iters_out, conv_k));
          if (tag_out !== job_tag) fail("o_tag wrong at convergence");
          job_conv = conv_k;
          jobs_conv++;
        end
        if (hd_wr === 1'b1 && kind_hd) begin
          if (iters_out !== ITER_W'(k_hd + 1))
            fail($sformatf("o_iters %0d at variable pass %0d", iters_out, k_hd));
          if (tag_out !== job_tag) fail("o_tag wrong at o_hd_wr");
          if (hd !== hd_model[k_hd+1]) begin
            fail($sformatf("o_hd differs from the model after %0d iterations", k_hd + 1));
          end
          job_hd[k_hd+1] = hd;
          if (flips !== flips_model[k_hd+1][M_MAX-1:0]) begin
            fail($sformatf(
                 "o_flips %h, model %h after %0d iterations",
                 flips,
                 flips_model[k_hd+1][M_MAX-1:0],
                 k_hd + 1
                 ));
          end
          if (!param3.soft_syn && flips !== '0) fail("o_flips set in a hard job");
          job_flips[k_hd+1] = flips;
          if (flips != '0) flipped = 1'b1;
          if (k_hd == 0) first_hd = int'(t - s_cycle);
          if (k_hd == 1) begin
            if (int'(t - s_cycle) - first_hd != t_it)
              fail($sformatf("iteration time %0d at L = %0d", int'(t - s_cycle) - first_hd, len));
            if (len == case_len) case_iter_time = int'(t - s_cycle) - first_hd;
            if (len == 12) iter_time_l12 = int'(t - s_cycle) - first_hd;
            if (len == SCHED_SLOTS) iter_time_lmax = int'(t - s_cycle) - first_hd;
          end
        end
        if (done === 1'b1 && kind_done) begin
          if (iters_out !== ITER_W'(iters)) fail($sformatf("o_iters %0d at done", iters_out));
          if (tag_out !== job_tag) fail("o_tag wrong at o_done");
          for (int j = 0; j < case_n; j++) begin
            if (post[j] !== post_model[j]) begin
              fail($sformatf(
                   "o_post[%0d] %0d, model %0d",
                   j,
                   $signed(
                       post[j]
                   ),
                   $signed(
                       post_model[j]
                   )
                   ));
            end
          end
          post_held = post;
          job_post  = post;
          jobs_done++;
        end

        // posteriors held from done to release
        if (conv_k < 0 && !stopped && t > s_cycle + iters * t_it + t_cp - 1 && t <= end_cycle) begin
          if (post !== post_held) fail("o_post changed while held");
        end

        if (t == end_cycle && t > s_cycle) begin
          if (is_abort) begin
            abort = 1'b1;
            jobs_abort++;
            if (ue_pass >= 0) jobs_ue_aborted++;
          end else if (conv_k < 0 && !stopped) begin
            release_post = 1'b1;
          end
        end
        if (t == end_cycle && t == s_cycle && is_abort) begin
          fail("abort in the start cycle is not a test case");
        end
        if (t == end_cycle) break;
      end
      jobs++;
      if (param3.layers != '0) begin
        jobs_layered++;
        if (param3.soft_syn) jobs_layered_soft++;
      end
      if (param2.asched) jobs_sched++;
      if (param2.erase && erase != '0) jobs_erase++;
      if (param3.soft_syn) begin
        jobs_soft++;
        if (param2.asched) jobs_soft_sched++;
        if (flipped) jobs_flipped++;
        if (empty_row && !is_abort) jobs_empty_row++;
        if (conv_k >= 1 && flips_model[conv_k] != '0 && !is_abort && !stopped) jobs_flip_conv++;
      end
      if (conv_k >= 0 && conv_k == iters && !is_abort && !stopped) jobs_last_iter++;
      if (stopped && !is_abort) jobs_ue++;
      else if (inject_count > 0 && !is_abort) jobs_ce++;
      inject_clear();
    endtask

    // DECODING INPUTS OF RELEASE 1.2
    // Without ASCHED the table is filled at random, since it must be ignored.
    static function void plain_decode();
      param2 = '0;
      erase = '0;
      param3 = '0;
      param4 = '0;
      soft_value = '0;
      for (int i = 0; i < M_MAX; i++) mu[i] = MU_W'(MU_MAX);
      for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ALPHA_W'($urandom_range(0, ALPHA_MAX));
    endfunction

    static function void save_run();
      saved_hd = job_hd;
      saved_post = job_post;
      saved_conv = job_conv;
      saved_flips = job_flips;
    endfunction

    // Results of the last job against those saved from an earlier one.
    static function void compare_runs(input string what);
      if (job_conv != saved_conv) begin
        fail($sformatf("%s: converged at %0d, the plain run at %0d", what, job_conv, saved_conv));
      end
      for (int k = 0; k <= ITER_MAX; k++) begin
        if (job_hd[k] !== saved_hd[k])
          fail($sformatf("%s: o_hd differs after %0d iterations", what, k));
        if (job_flips[k] !== saved_flips[k])
          fail($sformatf("%s: o_flips differs after %0d iterations", what, k));
      end
      if (job_post !== saved_post) fail($sformatf("%s: o_post differs at done", what));
      jobs_same++;
    endfunction

    // Jobs on syndromes that converge in the last allowed check pass, until count are found
    // within 200 tries.
    static task run_last_pass(input int count);
      logic [M_MAX-1:0] s;
      int found;
      int conv_k;
      found = 0;
      for (int tries = 0; tries < 200 && found < count; tries++) begin
        s = random_syndrome($urandom_range(1, 1 + case_n / 8));
        conv_k = model_conv(s, case_alpha, ITER_MAX);
        if (conv_k >= 1) begin
          run_job(s, case_alpha, conv_k, -1, 0, -1);
          found++;
        end
      end
    endtask

    // SCALING SCHEDULE
    static task run_schedule_cases();
      logic [M_MAX-1:0] s;
      int pos;
      int constant;
      int other;

      // 16 and 0 in turn, from either end
      param2 = '0;
      param2.asched = 1'b1;
      for (int start = 0; start < 2; start++) begin
        for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ((k + start) % 2 == 0) ? 5'd16 : 5'd0;
        for (int r = 0; r < 2; r++) begin
          s = random_syndrome($urandom_range(2, 2 + case_n / 8));
          run_job(s, $urandom_range(0, ALPHA_MAX), (r == 0) ? ITER_MAX : case_iters, -1, 1, -1);
        end
      end

      // A new value every iteration with 0, 16, 0 in a row. Entries at or above I
      // are unknown, so a read of one shows in the results.
      for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ALPHA_W'($urandom_range(0, ALPHA_MAX));
      pos = $urandom_range(0, case_iters - 1);
      for (int d = 0; d < 3; d++) begin
        if (pos + d < ITER_MAX) alpha_sched[pos+d] = (d == 1) ? 5'd16 : 5'd0;
      end
      for (int k = case_iters; k < ITER_MAX; k++) alpha_sched[k] = 'x;
      for (int r = 0; r < 3; r++) begin
        s = random_syndrome($urandom_range(1, 2 + case_n / 8));
        run_job(s, case_alpha, case_iters, -1, $urandom_range(0, 2), -1);
      end

      // abort in mid-job, then a full job
      s = random_syndrome($urandom_range(2, 2 + case_n / 8));
      run_job(s, case_alpha, case_iters, $urandom_range(1, 3 * (2 * case_len + 16)), 0, -1);
      run_job(s, case_alpha, case_iters, -1, 0, -1);

      // convergence in the last allowed check pass
      for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ALPHA_W'($urandom_range(0, ALPHA_MAX));
      run_last_pass(1);

      // A constant table decodes as the same PARAM alpha without ASCHED, whatever
      // PARAM alpha the scheduled run carries.
      for (int r = 0; r < 3; r++) begin
        constant = (r == 0) ? 0 : (r == 1) ? ALPHA_MAX : $urandom_range(1, ALPHA_MAX - 1);
        other = (constant + $urandom_range(1, ALPHA_MAX)) % (ALPHA_MAX + 1);
        s = random_syndrome($urandom_range(1, 2 + case_n / 8));
        plain_decode();
        run_job(s, constant, case_iters, -1, 1, -1);
        save_run();
        param2.asched = 1'b1;
        for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ALPHA_W'(constant);
        run_job(s, other, case_iters, -1, 1, -1);
        compare_runs("constant table");
      end
      plain_decode();
    endtask

    // ERASURE MAP
    static task run_erasure_cases();
      logic [M_MAX-1:0] s;
      logic [N_MAX-1:0] error;
      logic [N_MAX-1:0] positive;
      logic [N_MAX-1:0] negative;
      int c;

      for (int j = 0; j < N_MAX; j++) begin
        positive[j] = (j < case_n) && !prior[j][PRIOR_W-1];
        negative[j] = (j < case_n) && prior[j][PRIOR_W-1];
      end

      // ERASE_LLR of 0, then of the other sign from the bank prior of the erased
      // columns, with errors inside the erased set and, last, one outside it
      plain_decode();
      param2.erase = 1'b1;
      for (int r = 0; r < 4; r++) begin
        case (r)
          0: param2.erase_llr = '0;
          1: param2.erase_llr = PRIOR_W'(-128);
          default: param2.erase_llr = PRIOR_W'(-$urandom_range(1, 40));
        endcase
        erase = random_map($urandom_range(1, 1 + case_n / 6));
        if (r > 0) erase &= positive;
        error = erase & random_map($urandom_range(1, 1 + case_n / 8));
        if (r == 3) error[$urandom_range(0, case_n-1)] = 1'b1;
        run_job(syndrome_of(error), case_alpha, case_iters, -1, 1, -1);
      end
      if (negative != '0) begin
        param2.erase_llr = PRIOR_W'(127);
        erase = negative & random_map($urandom_range(1, case_n));
        run_job(random_syndrome($urandom_range(1, 1 + case_n / 8)), case_alpha, case_iters, -1, 1,
                -1);
      end

      // One erased column of prior -128 that the syndrome points at, which
      // converges in check pass 0 where the other priors are positive.
      c = $urandom_range(0, case_n - 1);
      param2.erase_llr = PRIOR_W'(-128);
      erase = '0;
      erase[c] = 1'b1;
      error = '0;
      error[c] = 1'b1;
      run_job(syndrome_of(error), case_alpha, case_iters, -1, 0, -1);

      // every column erased, with map bits at or above N set as well
      param2.erase_llr = '0;
      erase = '1;
      run_job(random_syndrome($urandom_range(1, 1 + case_n / 8)), case_alpha, case_iters, -1, 1,
              -1);

      // map and schedule together, then an abort and a reset with a map
      param2.erase_llr = PRIOR_W'(-$urandom_range(1, 128));
      param2.asched = 1'b1;
      for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ALPHA_W'($urandom_range(0, ALPHA_MAX));
      erase = random_map($urandom_range(1, 1 + case_n / 6));
      s = syndrome_of(erase & random_map($urandom_range(1, 1 + case_n / 8)));
      run_job(s, case_alpha, case_iters, -1, 1, -1);
      run_job(s, case_alpha, case_iters, $urandom_range(1, 3 * (2 * case_len + 16)), 0, -1);
      run_job(s, case_alpha, case_iters, -1, 0, $urandom_range(1, 2 * case_len + 16));
      run_job(s, case_alpha, case_iters, -1, 0, -1);

      // A map without ERASE is ignored, and an empty map with ERASE changes
      // nothing.
      plain_decode();
      s = random_syndrome($urandom_range(1, 2 + case_n / 8));
      run_job(s, case_alpha, case_iters, -1, 1, -1);
      save_run();
      param2.erase_llr = PRIOR_W'(-128);
      erase = random_map($urandom_range(1, case_n));
      run_job(s, case_alpha, case_iters, -1, 1, -1);
      compare_runs("map without ERASE");
      param2.erase = 1'b1;
      erase = '0;
      run_job(s, case_alpha, case_iters, -1, 1, -1);
      compare_runs("empty map");
      plain_decode();
    endtask

    // SOFT SYNDROMES
    // A readout byte of bit b with magnitude mag, as the control system would
    // send it: -mag for b = 1, where -128 is the largest.
    static function logic [7:0] readout(input bit b, input int mag);
      if (b) return 8'(-((mag < 1) ? 1 : (mag > 128) ? 128 : mag));
      return 8'((mag > 127) ? 127 : mag);
    endfunction

    // Takes the bytes of checks below M, drives s and mu of a soft job from them
    // and returns s. Bytes and mu of the checks at or above M are random, since
    // the engine must ignore them.
    static function logic [M_MAX-1:0] soft_apply(input logic [M_MAX-1:0][7:0] value);
      logic [M_MAX-1:0] s;
      int magnitude;
      s = '0;
      param3.soft_syn = 1'b1;
      for (int i = 0; i < M_MAX; i++) begin
        if (i < case_m) begin
          soft_value[i] = value[i];
          s[i] = value[i][7];
          magnitude = value[i][7] ? 256 - int'(value[i]) : int'(value[i]);
          mu[i] = MU_W'((magnitude > MU_MAX) ? MU_MAX : magnitude);
        end else begin
          soft_value[i] = 8'($urandom);
          mu[i] = MU_W'($urandom);
        end
      end
      return s;
    endfunction

    // Bytes for a data error with measurement errors on the checks in flip_set.
    // A wrong check reads a magnitude from 0 to wrong_max, every other one from
    // right_min to right_max.
    static function logic [M_MAX-1:0][7:0] soft_values(
        input logic [N_MAX-1:0] error, input logic [M_MAX-1:0] flip_set, input int wrong_max,
        input int right_min, input int right_max);
      logic [M_MAX-1:0][7:0] value;
      logic [M_MAX-1:0] s;
      s = syndrome_of(error) ^ flip_set;
      value = '0;
      for (int i = 0; i < case_m; i++) begin
        value[i] = flip_set[i] ? readout(s[i], $urandom_range(0, wrong_max)) :
            readout(s[i], $urandom_range(right_min, right_max));
      end
      return value;
    endfunction

    static function logic [M_MAX-1:0] random_checks(input int count);
      return M_MAX'(random_set(count, case_m));
    endfunction

    // Flips of the model at iteration k, with the inputs as they stand.
    static function logic [M_MAX-1:0] model_flips(input logic [M_MAX-1:0] s, input int k);
      bit [N_MAX-1:0] hd_model;
      bit [N_MAX-1:0][POST_W-1:0] post_model;
      bit [SYN_BITS-1:0] f;
      void'(trace(s, k, hd_model, post_model));
      lbo_model_trace_flips(f);
      return f[M_MAX-1:0];
    endfunction

    // SCRATCH CASES FOR THE MODEL
    static function string scratch_dir(string label);
      string dir;
      dir = "";
      for (int tries = 0; tries < 8 && dir.len() == 0; tries++) begin
        dir = $sformatf("/tmp/lbo_bp_%s_%0d_%0d", label, $urandom, $urandom);
        if ($system({"mkdir ", dir}) != 0) dir = "";
      end
      if (dir.len() == 0) fail({"no scratch folder for the ", label, " case"});
      return dir;
    endfunction

    static function void write_case(string dir, int n, int m, int len, int alpha, int iters,
                                    int lambda, int priors[N_MAX], logic [N_MAX-1:0] rows[M_MAX]);
      int fd;
      fd = $fopen({dir, "/params.txt"}, "w");
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", n, m, len, alpha, iters, lambda);
      $fclose(fd);
      fd = $fopen({dir, "/priors.txt"}, "w");
      for (int j = 0; j < n; j++) $fdisplay(fd, "%0d", priors[j]);
      $fclose(fd);
      fd = $fopen({dir, "/h.txt"}, "w");
      for (int i = 0; i < m; i++) begin
        for (int j = 0; j < n; j++) $fwrite(fd, "%0d", rows[i][j]);
        $fwrite(fd, "\n");
      end
      $fclose(fd);
    endfunction

    // The case with one more check that has no edge. The schedule stays as it
    // is, since it routes nothing to the lane of the new check, and the model
    // takes the case from a copy with an empty row in a scratch folder. Rows
    // from case_m up are zero.
    static function string empty_row_case();
      string dir;
      int    priors[N_MAX];
      dir = scratch_dir("empty_row");
      if (dir.len() == 0) return "";
      // The prior goes through a byte variable, because Verilator printed 32 bits
      // of the packed array for the indexed select.
      for (int j = 0; j < case_n; j++) begin
        logic signed [PRIOR_W-1:0] value;
        value = prior[j];
        priors[j] = value;
      end
      write_case(dir, case_n, case_m + 1, case_len, case_alpha, case_iters, case_lambda, priors,
                 h_rows);
      return dir;
    endfunction

    static task run_empty_row_cases();
      string dir;
      logic [M_MAX-1:0][7:0] value;
      logic [N_MAX-1:0] error;
      int last;

      if (case_m >= M_MAX) return;
      dir = empty_row_case();
      if (dir.len() == 0) return;
      if (lbo_model_load_bank(0, dir) != 0) begin
        fail({"model refused the empty-row copy in ", dir});
        void'($system({"rm -rf ", dir}));
        return;
      end
      case_m++;
      last = case_m - 1;
      empty_row = 1'b1;

      // a wrong check of low mu, which flips; one of mu 63 with s = 1, which
      // never can; a right one; and the hard job with s = 1 there
      for (int r = 0; r < 4; r++) begin
        plain_decode();
        if (r == 1) param2.asched = 1'b1;
        for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ALPHA_W'($urandom_range(8, ALPHA_MAX));
        error = random_map($urandom_range(0, 1 + case_n / 12));
        value = soft_values(error, '0, 0, 30, 127);
        case (r)
          0, 1: value[last] = readout(1'b1, $urandom_range(0, 6));
          2: value[last] = 8'h80;
          default: value[last] = readout(1'b0, $urandom_range(0, 63));
        endcase
        run_job(soft_apply(value), case_alpha, case_iters, -1, 1, -1);
      end
      plain_decode();
      error = random_map($urandom_range(0, 1 + case_n / 12));
      run_job(syndrome_of(error) | (M_MAX'(1) << last), case_alpha, 2, -1, 1, -1);

      empty_row = 1'b0;
      case_m--;
      void'($system({"rm -rf ", dir}));
      if (lbo_model_load_bank(0, case_dir) != 0) fail({"model refused ", case_dir});
    endtask

    static task run_soft_cases();
      logic [M_MAX-1:0][7:0] value;
      logic [M_MAX-1:0] flip_set;
      int wrong_max;
      int right_min;
      logic [M_MAX-1:0] s;
      logic [N_MAX-1:0] error;
      int conv_k;
      int found;

      // Every check at mu 63 decodes as the hard job on the same s, with no
      // flips. v = -128 is among them.
      for (int r = 0; r < 2; r++) begin
        plain_decode();
        error = random_map($urandom_range(1, 1 + case_n / 10));
        value = soft_values(error, '0, 0, 63, 127);
        if (r == 1) begin
          for (int i = 0; i < case_m; i++) if (value[i][7]) value[i] = 8'h80;
        end
        run_job(syndrome_of(error), case_alpha, case_iters, -1, 1, -1);
        save_run();
        run_job(soft_apply(value), case_alpha, case_iters, -1, 1, -1);
        compare_runs("soft job at mu 63");
      end

      // mu 0 on every check, then on some of them
      plain_decode();
      run_job(soft_apply('0), case_alpha, case_iters, -1, 1, -1);
      for (int r = 0; r < 2; r++) begin
        plain_decode();
        error = random_map($urandom_range(1, 1 + case_n / 10));
        value = soft_values(error, random_checks(2), 8, 10, 127);
        for (int i = 0; i < case_m; i++) if ($urandom_range(0, 3) == 0) value[i] = '0;
        run_job(soft_apply(value), case_alpha, case_iters, -1, 1, -1);
      end

      // v = -128 and 127 among low values
      plain_decode();
      error = random_map($urandom_range(1, 1 + case_n / 10));
      value = soft_values(error, random_checks(2), 6, 4, 40);
      for (int i = 0; i < case_m; i++) begin
        if ($urandom_range(0, 2) == 0) value[i] = value[i][7] ? 8'h80 : 8'h7f;
      end
      run_job(soft_apply(value), case_alpha, case_iters, -1, 1, -1);

      // Jobs that converge only through a flip: measurement errors of low mu
      // beside a small data error, until two are found within 200 tries.
      found = 0;
      for (int tries = 0; tries < 200 && found < 2; tries++) begin
        plain_decode();
        error = random_map($urandom_range(0, 1 + case_n / 16));
        value = soft_values(error, random_checks($urandom_range(1, 2)), 6, 20, 127);
        s = soft_apply(value);
        conv_k = model_conv(s, case_alpha, case_iters);
        if (conv_k >= 1 && model_flips(s, conv_k) != '0) begin
          run_job(s, case_alpha, case_iters, -1, 0, -1);
          found++;
        end
      end
      if (found == 0) fail("no soft job that converges only through a flip");

      // random soft jobs with ASCHED off and on, and the flips after an abort,
      // a reset and before a hard job
      for (int r = 0; r < 8; r++) begin
        plain_decode();
        if (r % 2 == 1) begin
          param2.asched = 1'b1;
          for (int k = 0; k < ITER_MAX; k++)
            alpha_sched[k] = ALPHA_W'($urandom_range(0, ALPHA_MAX));
        end
        error = random_map($urandom_range(0, 1 + case_n / 8));
        flip_set = random_checks($urandom_range(0, 3));
        wrong_max = $urandom_range(0, 30);
        right_min = $urandom_range(0, 30);
        value = soft_values(error, flip_set, wrong_max, right_min, $urandom_range(30, 127));
        s = soft_apply(value);
        case (r)
          4: run_job(s, case_alpha, case_iters, $urandom_range(1, 3 * (2 * case_len + 16)), 0, -1);
          5: run_job(s, case_alpha, case_iters, -1, 0, $urandom_range(1, 3 * (2 * case_len + 16)));
          default:
          run_job(s, case_alpha, (r == 6) ? ITER_MAX : case_iters, -1, $urandom_range(0, 2), -1);
        endcase
        if (r >= 4) begin
          plain_decode();
          run_job(random_syndrome($urandom_range(1, 1 + case_n / 8)), case_alpha, case_iters, -1, 0,
                  -1);
        end
      end

      // soft values with an erasure map and a planted CE
      plain_decode();
      param2.erase = 1'b1;
      param2.erase_llr = '0;
      erase = random_map($urandom_range(1, 1 + case_n / 8));
      error = erase & random_map($urandom_range(1, 1 + case_n / 8));
      value = soft_values(error, random_checks(1), 10, 10, 127);
      inject($urandom_range(0, 2 * job_len - 1), 1'b0);
      run_job(soft_apply(value), case_alpha, case_iters, -1, 1, -1);

      run_empty_row_cases();
      plain_decode();
    endtask

    // LAYERED SCHEDULE
    // Boundaries are drawn up to M, with one in six up to 511, and sorted, so
    // layers can be empty and can start at or above M.
    static function bank_param4_t random_bounds();
      bank_param4_t bounds;
      logic [LAYER_BOUND_W-1:0] value;
      int top;
      for (int g = 0; g < LAYER_BOUNDS; g++) begin
        top = ($urandom_range(0, 5) == 0) ? (1 << LAYER_BOUND_W) - 1 : case_m;
        bounds[g] = LAYER_BOUND_W'($urandom_range(0, top));
      end
      for (int a = 0; a < LAYER_BOUNDS; a++) begin
        for (int b = 0; b + 1 < LAYER_BOUNDS - a; b++) begin
          if (bounds[b] > bounds[b+1]) begin
            value = bounds[b];
            bounds[b] = bounds[b+1];
            bounds[b+1] = value;
          end
        end
      end
      return bounds;
    endfunction

    // G layers of equal size over M, and the unused boundaries at random above
    // the last one.
    static function bank_param4_t even_bounds(input int layers);
      bank_param4_t bounds;
      for (int g = 0; g < LAYER_BOUNDS; g++) begin
        if (g + 1 < layers) bounds[g] = LAYER_BOUND_W'((g + 1) * case_m / layers);
        else bounds[g] = LAYER_BOUND_W'($urandom_range(case_m, (1 << LAYER_BOUND_W) - 1));
      end
      for (int g = layers; g < LAYER_BOUNDS; g++) begin
        if (bounds[g] < bounds[g-1]) bounds[g] = bounds[g-1];
      end
      return bounds;
    endfunction

    // A layered job, counted as apart when the flooding decode of the same
    // syndrome converges in another pass or ends with other posteriors.
    static task run_layered_job(input logic [M_MAX-1:0] s, input int iters, input int abort_at,
                                input int hold, input int reset_at);
      bit [N_MAX-1:0] hd_model;
      bit [N_MAX-1:0][POST_W-1:0] post_layered;
      bit [N_MAX-1:0][POST_W-1:0] post_flooding;
      int conv_layered;
      int conv_flooding;
      logic [LAYERS_W-1:0] layers;
      model_setup(case_alpha, iters);
      conv_layered = trace(s, iters, hd_model, post_layered);
      layers = param3.layers;
      param3.layers = '0;
      model_setup(case_alpha, iters);
      conv_flooding = trace(s, iters, hd_model, post_flooding);
      param3.layers = layers;
      if (conv_layered != conv_flooding || post_layered != post_flooding) jobs_layered_apart++;
      run_job(s, case_alpha, iters, abort_at, hold, reset_at);
    endtask

    static task run_layered_cases();
      logic [M_MAX-1:0] s;
      logic [M_MAX-1:0][7:0] value;
      logic [N_MAX-1:0] error;
      int iters;

      // Boundaries without LAYERS change nothing.
      plain_decode();
      s = random_syndrome($urandom_range(1, 2 + case_n / 8));
      run_job(s, case_alpha, case_iters, -1, 1, -1);
      save_run();
      param4 = random_bounds();
      run_job(s, case_alpha, case_iters, -1, 1, -1);
      compare_runs("boundaries on a flooding job");

      // G from 2 to 8, in even layers and at random
      for (int g = 2; g <= LAYERS_MAX; g++) begin
        plain_decode();
        param3.layers = LAYERS_W'(g - 1);
        for (int r = 0; r < 2; r++) begin
          param4 = (r == 0) ? even_bounds(g) : random_bounds();
          s = random_syndrome($urandom_range(1, 2 + case_n / 8));
          iters = (g == LAYERS_MAX && r == 1) ? ITER_MAX : case_iters;
          run_layered_job(s, iters, -1, $urandom_range(0, 2), -1);
        end
      end

      // LAYERS set and PARAM4 at reset, so every check is in the last layer
      plain_decode();
      param3.layers = LAYERS_W'($urandom_range(1, LAYERS_MAX - 1));
      run_layered_job(random_syndrome($urandom_range(1, 2 + case_n / 8)), case_iters, -1, 1, -1);

      // one check in a layer of its own, first and last
      plain_decode();
      param3.layers = 2;
      param4 = '1;
      param4[0] = LAYER_BOUND_W'($urandom_range(0, case_m - 1));
      param4[1] = param4[0] + 1'b1;
      run_layered_job(random_syndrome($urandom_range(1, 2 + case_n / 8)), case_iters, -1, 1, -1);
      param3.layers = 1;
      param4 = '1;
      param4[0] = LAYER_BOUND_W'(case_m - 1);
      run_layered_job(random_syndrome($urandom_range(1, 2 + case_n / 8)), case_iters, -1, 1, -1);

      // convergence in the last allowed pass
      plain_decode();
      param3.layers = LAYERS_W'($urandom_range(1, 3));
      param4 = even_bounds(int'(param3.layers) + 1);
      run_last_pass(1);

      // with a scaling schedule and with an erasure map
      param2.asched = 1'b1;
      for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ALPHA_W'($urandom_range(0, ALPHA_MAX));
      run_layered_job(random_syndrome($urandom_range(1, 2 + case_n / 8)), case_iters, -1, 1, -1);
      param2.erase = 1'b1;
      param2.erase_llr = '0;
      erase = random_map($urandom_range(1, 1 + case_n / 6));
      s = syndrome_of(erase & random_map($urandom_range(1, 1 + case_n / 8)));
      run_layered_job(s, case_iters, -1, 1, -1);

      // soft jobs with measurement errors, one with a schedule
      for (int r = 0; r < 3; r++) begin
        plain_decode();
        param3.layers = LAYERS_W'($urandom_range(1, LAYERS_MAX - 1));
        param4 = (r == 0) ? even_bounds(int'(param3.layers) + 1) : random_bounds();
        if (r == 2) begin
          param2.asched = 1'b1;
          for (int k = 0; k < ITER_MAX; k++)
            alpha_sched[k] = ALPHA_W'($urandom_range(4, ALPHA_MAX));
        end
        error = random_map($urandom_range(0, 1 + case_n / 10));
        value = soft_values(error, random_checks($urandom_range(1, 3)), 8, 12, 127);
        run_layered_job(soft_apply(value), case_iters, -1, 1, -1);
      end

      // An abort and a reset in mid-job, each followed by a flooding job and a
      // layered one, whose lanes must start from zero messages again.
      for (int r = 0; r < 2; r++) begin
        plain_decode();
        param3.layers = 3;
        param4 = even_bounds(4);
        s = random_syndrome($urandom_range(2, 2 + case_n / 8));
        if (r == 0) begin
          run_layered_job(s, case_iters, $urandom_range(1, 3 * (2 * case_len + 16)), 0, -1);
        end else begin
          run_layered_job(s, case_iters, -1, 0, $urandom_range(1, 3 * (2 * case_len + 16)));
        end
        plain_decode();
        run_job(random_syndrome($urandom_range(1, 1 + case_n / 8)), case_alpha, case_iters, -1, 0,
                -1);
        param3.layers = 1;
        param4 = even_bounds(2);
        run_layered_job(s, case_iters, -1, 0, -1);
      end
      plain_decode();
    endtask

    // REGULAR CASE
    // A code with N = N_MAX, M = M_MAX and column weight 6, in which every lane
    // and every bank has degree exactly L_MAX. Copy k of column j goes to check
    // (j + offset) mod M_MAX, with six distinct offsets for each index j div
    // M_MAX, so each check meets each index of every copy once.
    static function string regular_case();
      string dir;
      int offset[COL_WEIGHT_MAX];
      int priors[N_MAX];
      logic [N_MAX-1:0] rows[M_MAX];
      bit taken;
      dir = scratch_dir("regular");
      if (dir.len() == 0) return "";
      for (int i = 0; i < M_MAX; i++) rows[i] = '0;
      for (int index = 0; index < BANK_COLS; index++) begin
        for (int k = 0; k < COL_WEIGHT_MAX; k++) begin
          do begin
            offset[k] = $urandom_range(0, M_MAX - 1);
            taken = 1'b0;
            for (int q = 0; q < k; q++) if (offset[q] == offset[k]) taken = 1'b1;
          end while (taken);
        end
        for (int p = 0; p < VN_BANKS; p++) begin
          for (int k = 0; k < COL_WEIGHT_MAX; k++) begin
            rows[(p+offset[k])%M_MAX][index*VN_BANKS+p] = 1'b1;
          end
        end
      end
      for (int j = 0; j < N_MAX; j++) priors[j] = $urandom_range(6, 40);
      write_case(dir, N_MAX, M_MAX, SCHED_SLOTS, 12, 3, 8, priors, rows);
      return dir;
    endfunction

    // A short run at L = L_MAX with every index of every bank in use.
    static task run_regular_case();
      logic [M_MAX-1:0] s;
      logic [N_MAX-1:0] error;
      logic [M_MAX-1:0][7:0] value;

      job_len = case_len;
      inject_clear();
      plain_decode();
      if (case_len != SCHED_SLOTS) fail($sformatf("regular case at L = %0d", case_len));

      run_job('0, case_alpha, case_iters, -1, 0, -1);
      for (int r = 0; r < 3; r++) begin
        s = random_syndrome($urandom_range(1, 1 + case_n / 64));
        if (r == 1) inject($urandom_range(0, 4 * job_len - 1), 1'b0);
        run_job(s, case_alpha, (r == 2) ? 1 : case_iters, -1, $urandom_range(0, 2), -1);
      end

      // erasure map and a scaling schedule
      param2.erase = 1'b1;
      param2.erase_llr = PRIOR_W'(-$urandom_range(0, 20));
      param2.asched = 1'b1;
      for (int k = 0; k < ITER_MAX; k++) alpha_sched[k] = ALPHA_W'($urandom_range(4, ALPHA_MAX));
      erase = random_map($urandom_range(1, 1 + case_n / 16));
      run_job(syndrome_of(erase & random_map($urandom_range(1, 1 + case_n / 32))), case_alpha,
              case_iters, -1, 1, -1);

      // soft syndrome, then two layers
      plain_decode();
      error = random_map($urandom_range(1, 1 + case_n / 64));
      value = soft_values(error, random_checks(2), 8, 12, 127);
      run_job(soft_apply(value), case_alpha, case_iters, -1, 1, -1);
      plain_decode();
      param3.layers = 1;
      param4 = even_bounds(2);
      run_job(random_syndrome($urandom_range(1, 1 + case_n / 64)), case_alpha, case_iters, -1, 1,
              -1);

      // abort in mid-job, then a full job
      plain_decode();
      s = random_syndrome($urandom_range(1, 1 + case_n / 64));
      run_job(s, case_alpha, case_iters, $urandom_range(1, 2 * (2 * case_len + 16)), 0, -1);
      run_job(s, case_alpha, case_iters, -1, 0, -1);
      plain_decode();
    endtask

    // ONE CASE
    static task run_case();
      int random_jobs;
      int conv_k;
      int alpha;
      int iters;
      logic [M_MAX-1:0] s;

      if (!$value$plusargs("RANDOM_JOBS=%d", random_jobs)) random_jobs = (N_MAX <= 64) ? 12 : 3;

      case_iter_time = -1;
      job_len = case_len;
      inject_clear();
      plain_decode();

      // zero syndrome
      run_job('0, case_alpha, case_iters, -1, 0, -1);

      // random errors at the case parameters, some with a flag in the first passes
      for (int r = 0; r < random_jobs; r++) begin
        s = random_syndrome($urandom_range(1, 1 + case_n / 12));
        if ($urandom_range(0, 3) == 0)
          inject($urandom_range(0, 4 * job_len - 1), $urandom_range(0, 1));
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
      run_last_pass(2);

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

      // schedule flags on a job that runs at least two iterations
      s = '0;
      for (int tries = 0; tries < 200; tries++) begin
        s = random_syndrome($urandom_range(2, 2 + case_n / 8));
        conv_k = model_conv(s, case_alpha, case_iters);
        if (conv_k < 0 || conv_k >= 2) break;
      end

      // CE on the first read of check pass 0 and the last of variable pass 0
      inject(0, 1'b0);
      inject(2 * job_len - 1, 1'b0);
      run_job(s, case_alpha, case_iters, -1, 1, -1);

      // CE only in variable pass 1
      inject(3 * job_len + job_len / 2, 1'b0);
      run_job(s, case_alpha, case_iters, -1, 1, -1);

      // UE in check pass 1 behind two CEs, the later CE planted first
      inject(2 * job_len + job_len - 1, 1'b0);
      inject(2 * job_len + job_len - 1, 1'b1);
      inject(2 * job_len, 1'b0);
      run_job(s, case_alpha, case_iters, -1, 0, -1);
      run_job(random_syndrome(1), case_alpha, case_iters, -1, 0, -1);

      // UE in variable pass 0 after a CE in the same pass
      inject(job_len, 1'b0);
      inject(job_len + job_len / 2, 1'b1);
      run_job(s, case_alpha, case_iters, -1, 0, -1);
      run_job(s, case_alpha, case_iters, -1, 0, -1);

      // UE on the first read of the job, stop at C_0
      inject(0, 1'b1);
      run_job(s, case_alpha, case_iters, -1, 0, -1);
      run_job(random_syndrome(2), case_alpha, case_iters, -1, 0, -1);

      // UE in check pass 1, aborted before C_1, so it never acts
      inject(2 * job_len + 1, 1'b1);
      run_job(s, case_alpha, case_iters, 2 * job_len + 16 + job_len + 2, 0, -1);
      run_job(s, case_alpha, case_iters, -1, 0, -1);

      // the same schedule padded with empty slots to L = 12 and to L_MAX
      if (case_len < 12) begin
        job_len = 12;
        run_job(s, case_alpha, case_iters, -1, 1, -1);
        job_len = case_len;
      end
      if (case_len < SCHED_SLOTS) begin
        job_len = SCHED_SLOTS;
        run_job(s, case_alpha, case_iters, -1, 1, -1);
        inject(SCHED_SLOTS + 1, 1'b1);
        run_job(s, case_alpha, case_iters, -1, 0, -1);
        job_len = case_len;
      end

      run_schedule_cases();
      run_erasure_cases();
      run_soft_cases();
      run_layered_cases();
      plain_decode();

      if (case_iter_time < 0) begin
        fail("no iteration time measured");
      end else begin
        $display("case %s: iteration time %0d cycles at L = %0d", case_name, case_iter_time,
                 case_len);
      end
    endtask

  endclass

  // MAIN
  initial begin
    string cases_dir;
    string dir;

    rst_n = 1'b0;
    drive_idle();
    scramble_inputs();
    param.lambda = '0;
    test_tasks::plain_decode();
    present_inputs();
    lbo_model_init(N_MAX, M_MAX);
    if (!$value$plusargs("CASES=%s", cases_dir)) begin
      fail("no +CASES folder given");
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    foreach (names[c]) begin
      dir = {cases_dir, "/", names[c]};
      case_name = names[c];
      case_dir = dir;
      if (cases_dir.len() == 0 || !load_case(dir)) continue;
      show_case();
      test_tasks::run_case();
      cases_run++;
    end

    dir = test_tasks::regular_case();
    case_name = "regular";
    if (dir.len() != 0 && load_case(dir)) begin
      show_case();
      test_tasks::run_regular_case();
      cases_run++;
    end else begin
      fail("regular case not loaded");
    end
    if (dir.len() != 0) void'($system({"rm -rf ", dir}));
    repeat (4) @(negedge clk);

    case_name = "-";
    if (cases_run == 0) fail("no case folder could be loaded");
    if (jobs_last_iter == 0) fail("no job converged in its last allowed check pass");
    if (jobs_abort == 0) fail("no job was aborted");
    if (jobs_ce == 0 || jobs_ue == 0 || jobs_ue_aborted == 0) fail("memory flag cases missing");
    if (jobs_soft == 0 || jobs_soft_sched == 0 || jobs_flipped == 0 || jobs_flip_conv == 0)
      fail("soft cases missing");
    if (jobs_empty_row == 0) fail("no soft job with a check that has no edge");
    if (jobs_layered == 0 || jobs_layered_soft == 0 || jobs_layered_apart == 0)
      fail("layered cases missing");
    if (jobs_sched == 0 || jobs_erase == 0 || jobs_same == 0)
      fail("schedule or erasure cases missing");
    if (iter_time_l12 < 0) begin
      fail("no iteration measured at L = 12");
    end else if (iter_time_l12 > 40) begin
      fail($sformatf("iteration time %0d at L = 12 exceeds 40 cycles", iter_time_l12));
    end
    if (iter_time_lmax != 2 * SCHED_SLOTS + 16) begin
      fail($sformatf("iteration time %0d at L = L_MAX = %0d", iter_time_lmax, SCHED_SLOTS));
    end
    $display("MEASURE bp iteration_cycles_L12 %0d", iter_time_l12);
    $display("MEASURE bp iteration_cycles_Lmax %0d", iter_time_lmax);

    $display("cases %0d, jobs %0d: converged %0d (last allowed pass %0d), done %0d, aborted %0d,",
             cases_run, jobs, jobs_conv, jobs_last_iter, jobs_done, jobs_abort);
    $display("reset in mid-job %0d, with a CE %0d, stopped by a UE %0d, UE then abort %0d,",
             jobs_reset, jobs_ce, jobs_ue, jobs_ue_aborted);
    $display("soft %0d (with a schedule %0d, with flips %0d, converged through a flip %0d,",
             jobs_soft, jobs_soft_sched, jobs_flipped, jobs_flip_conv);
    $display("with an empty check %0d),", jobs_empty_row);
    $display("layered %0d (soft %0d, decoded apart from flooding %0d),", jobs_layered,
             jobs_layered_soft, jobs_layered_apart);
    $display("with a schedule %0d, with a map %0d, matched to a plain run %0d,", jobs_sched,
             jobs_erase, jobs_same);
    $display("cycles %0d", cycle);
    if (errors == 0) begin
      $display("TEST bp PASS");
      $finish;
    end else begin
      $display("TEST bp FAIL %0d errors", errors);
      $fatal(1, "BP engine test failed");
    end
  end

endmodule
