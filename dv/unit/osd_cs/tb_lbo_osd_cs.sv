// Unit testbench of the candidate sweep against a behavioural reference.
module tb_lbo_osd_cs;
  import lbo_pkg::*;

  localparam int TRIALS = 60;
  localparam int E_TRIALS = 120;
  localparam int SUBSETS_MAX = 1820;  // C(16, 4)
  localparam int CS_WORDS = N_OSD / EVALUATORS;
  localparam int READ_LAT = 2;

  logic                                           clk = 1'b0;
  logic                                           rst_n;
  logic                                           start;
  logic                                           abort;
  logic          [    OSD_CNT_W-1:0]              nonpivots;
  logic          [     LAMBDA_W-1:0]              lambda;
  logic                                           osd_e;
  logic          [      ORDER_W-1:0]              order;
  logic signed   [       COST_W-1:0]              cost0;
  logic          [        M_MAX-1:0][DELTA_W-1:0] delta;
  logic          [        M_MAX-1:0]              sol0;
  logic                                           cluster_mode = 1'b0;
  logic                                           cluster_ok = 1'b0;
  logic          [    OSD_CNT_W-1:0]              region_np = '0;
  logic          [        N_OSD-1:0][CLUSTER_ID_W-1:0] np_cluster = '0;
  logic                                           rd_en;
  logic          [    OSD_COL_W-4:0]              rd_addr;
  logic          [CSTORE_CHUNKS-1:0]              rd_use;
  cstore_entry_t [   EVALUATORS-1:0]              rd_data;
  mem_flag_t                                      rd_flag;
  cstore_entry_t [   LAMBDA_MAX-1:0]              lbuf;
  logic                                           busy;
  logic                                           best_wr;
  logic          [        M_MAX-1:0]              best_sol;
  logic          [REC_FLIPS_MAX-1:0]              best_flip_valid;
  logic          [REC_FLIPS_MAX-1:0][  COL_W-1:0] best_flip_col;
  logic          [     SCORED_W-1:0]              best_scored;
  logic                                           best_complete;
  logic                                           mem_ev;
  mem_flag_t                                      mem_flag;
  logic                                           done;

  cstore_entry_t                                  store           [N_OSD];
  int                                             errors = 0;
  longint                                         cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  lbo_osd_cs u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_abort          (abort),
      .i_nonpivots      (nonpivots),
      .i_lambda         (lambda),
      .i_osd_e          (osd_e),
      .i_order          (order),
      .i_delta          (delta),
      .i_sol0           (sol0),
      .i_cluster_mode   (cluster_mode),
      .i_cluster_ok     (cluster_ok),
      .i_region_np      (region_np),
      .i_np_cluster     (np_cluster),
      .o_cstore_rd_en   (rd_en),
      .o_cstore_rd_addr (rd_addr),
      .o_cstore_rd_use  (rd_use),
      .i_cstore_rd_data (rd_data),
      .i_cstore_rd_flag (rd_flag),
      .i_lbuf           (lbuf),
      .o_busy           (busy),
      .o_best_wr        (best_wr),
      .o_best_sol       (best_sol),
      .o_best_flip_valid(best_flip_valid),
      .o_best_flip_col  (best_flip_col),
      .o_best_scored    (best_scored),
      .o_best_complete  (best_complete),
      .o_mem_ev         (mem_ev),
      .o_mem_flag       (mem_flag),
      .o_done           (done)
  );

  // COLUMN STORE MODEL
  // Data and flags come two cycles after the read, as from the protected RAM.
  // An error planted in a word shows as a flag only where the read counts its
  // chunk, and the use mask is checked against the specification's rule.
  int                       plant_kind        [CS_WORDS];  // 0 none, 1 CE, 2 UE
  int                       plant_chunk       [CS_WORDS];
  int                       plant_bit         [CS_WORDS];
  int                       trial_k;
  int                       ce_merges = 0;
  int                       ue_stops = 0;
  int                       unused_plants = 0;
  logic                     rd_valid_r;
  logic [    OSD_COL_W-4:0] rd_addr_r;
  logic [CSTORE_CHUNKS-1:0] rd_use_r;

  function automatic logic [CSTORE_CHUNKS-1:0] expected_use(input int word, input int k);
    int live;
    logic [CSTORE_CHUNKS-1:0] use_mask;
    live = k - word * EVALUATORS;
    if (live > EVALUATORS) live = EVALUATORS;
    for (int j = 0; j < CSTORE_CHUNKS; j++) use_mask[j] = (64 * j) < (live * CSTORE_ENTRY_W);
    return use_mask;
  endfunction

  always @(posedge clk) begin
    rd_valid_r <= rst_n && rd_en;
    rd_addr_r  <= rd_addr;
    rd_use_r   <= rd_use;
    rd_flag    <= '0;
    if (rd_en && rd_use != expected_use(int'(rd_addr), trial_k)) begin
      $display("ERROR word %0d: use mask %b, expected %b", rd_addr, rd_use, expected_use(
               int'(rd_addr), trial_k));
      errors++;
    end
    if (!rd_en && rd_use != '0) begin
      $display("ERROR use mask %b without a read", rd_use);
      errors++;
    end
    if (rd_valid_r) begin
      for (int i = 0; i < EVALUATORS; i++) rd_data[i] <= store[rd_addr_r*EVALUATORS+i];
      if (plant_kind[rd_addr_r] != 0 && rd_use_r[plant_chunk[rd_addr_r]]) begin
        if (plant_kind[rd_addr_r] == 1) begin
          rd_flag.ce.valid   <= 1'b1;
          rd_flag.ce.addr    <= MEM_ADDR_W'(rd_addr_r);
          rd_flag.ce.chunk   <= MEM_CHUNK_W'(plant_chunk[rd_addr_r]);
          rd_flag.ce.bit_pos <= ECC_BIT_W'(plant_bit[rd_addr_r]);
        end else begin
          rd_flag.ue.valid <= 1'b1;
          rd_flag.ue.addr  <= MEM_ADDR_W'(rd_addr_r);
          rd_flag.ue.chunk <= MEM_CHUNK_W'(plant_chunk[rd_addr_r]);
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && mem_ev && !(best_wr || done)) begin
      $display("ERROR memory event away from a merge");
      errors++;
    end
  end

  // REFERENCE
  function automatic longint cost_of(input logic [M_MAX-1:0] mask, input int weight);
    longint sum;
    sum = cost0 + weight;
    for (int r = 0; r < M_MAX; r++) if (mask[r]) sum += signed'(delta[r]);
    return sum;
  endfunction

  // CLUSTER REFERENCE STATE
  // Rows are dealt to clusters, and a region non-pivot of cluster t has its
  // reduced column on rows of t only, as elimination leaves it. Columns past
  // the region take any rows.
  localparam int CL_LAT = CS_LAT + 2;
  int     row_cluster     [M_MAX];
  longint cl_change       [CLUSTER_MAX];
  logic   [M_MAX-1:0]     cl_vec          [CLUSTER_MAX];
  int     cl_cols         [CLUSTER_MAX][$];
  int     cl_trials = 0;
  int     cl_comb_wins = 0;
  int     cl_osd_wins = 0;
  int     cl_multi = 0;
  int     cl_ties = 0;
  int     cl_equal = 0;

  function automatic bit counts_for(input int a, input int b, output int t);
    // a single flip has b < 0
    int top;
    top = (b < 0) ? a : b;
    t = int'(np_cluster[a]);
    if (!cluster_mode || top >= int'(region_np)) return 1'b0;
    if (b >= 0 && np_cluster[b] != np_cluster[a]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic run_trial(input int trial, input bit cl);
    int k;
    int lam_eff;
    int groups_w1;
    int groups;
    longint best;
    logic [M_MAX-1:0] exp_sol;
    logic [1:0] exp_fv;
    logic [1:0][COL_W-1:0] exp_fc;
    int exp_scored;
    longint t0;
    int cut;
    int plant_x;
    bit stopped;
    int lat;
    int profile;
    int kstar;
    int clusters_live;

    lat = cl ? CL_LAT : CS_LAT;
    profile = cl ? (trial % 7) : -1;

    k = (trial % 5 == 0) ? $urandom_range(0, 20) : $urandom_range(0, N_OSD - 1);
    nonpivots = OSD_CNT_W'(k);
    trial_k = k;
    lambda = LAMBDA_W'($urandom_range(0, LAMBDA_MAX));
    osd_e = 1'b0;
    order = ORDER_W'($urandom_range(0, ORDER_MAX));
    cost0 = COST_W'($signed($urandom_range(0, 4000)) - 2000);
    for (int r = 0; r < M_MAX; r++) begin
      delta[r] = DELTA_W'($signed($urandom_range(0, 256)) - 128);
      sol0[r]  = 1'($urandom);
      if (trial % 7 == 3) delta[r] = DELTA_W'(4);
    end
    for (int c = 0; c < N_OSD; c++) begin
      store[c].col = '0;
      for (int r = 0; r < M_MAX; r += 32) store[c].col[r+:32] = $urandom;
      store[c].idx = COL_W'($urandom);
      store[c].weight = (trial % 7 == 3) ? PRIOR_W'(0) : PRIOR_W'($urandom);
    end

    // Cluster profiles: 0 random, 1 one cluster id for all, 2 ties within
    // clusters, 3 the labelling failed, 4 an empty region, 5 cheap columns
    // past the region, 6 a combination that only equals the OSD-CS best
    cluster_mode = cl;
    cluster_ok = cl && profile != 3;
    kstar = 0;
    region_np = '0;
    np_cluster = '0;
    if (cl) begin
      if (profile == 0 || profile == 5) k = $urandom_range(LAMBDA_MAX, N_OSD - 1);
      nonpivots = OSD_CNT_W'(k);
      trial_k = k;
      kstar = (profile == 4) ? 0 : $urandom_range(0, k);
      if (trial % 3 == 0) kstar = (k < LAMBDA_MAX + 4) ? k : $urandom_range(LAMBDA_MAX - 4, LAMBDA_MAX + 4);
      region_np = OSD_CNT_W'(kstar);
      clusters_live = (profile == 1) ? 1 : $urandom_range(2, CLUSTER_MAX);
      for (int r = 0; r < M_MAX; r++) row_cluster[r] = $urandom_range(0, clusters_live - 1);
      for (int a = 0; a < N_OSD; a++) begin
        np_cluster[a] = CLUSTER_ID_W'($urandom_range(0, clusters_live - 1));
      end
      if (profile == 6) begin
        k = $urandom_range(LAMBDA_MAX + 1, N_OSD - 1);
        nonpivots = OSD_CNT_W'(k);
        trial_k = k;
        kstar = $urandom_range(2, LAMBDA_MAX);
        region_np = OSD_CNT_W'(kstar);
        np_cluster[0] = CLUSTER_ID_W'(0);
        np_cluster[1] = CLUSTER_ID_W'(1);
      end
      for (int a = 0; a < kstar; a++) begin
        for (int r = 0; r < M_MAX; r++) begin
          if (row_cluster[r] != int'(np_cluster[a])) store[a].col[r] = 1'b0;
        end
      end
      if (profile == 2) begin
        for (int r = 0; r < M_MAX; r++) delta[r] = '0;
        for (int c = 0; c < N_OSD; c++) store[c].weight = PRIOR_W'($signed($urandom_range(0, 2)) - 2);
      end
      if (profile == 5) begin
        for (int c = kstar; c < N_OSD; c++) store[c].weight = PRIOR_W'(-100);
      end
      // u0 and u1 each lower the cost by 3 in clusters 0 and 1, and a single
      // flip past lambda and the region by 6
      if (profile == 6) begin
        for (int r = 0; r < M_MAX; r++) delta[r] = '0;
        for (int c = 0; c < N_OSD; c++) store[c].weight = '0;
        store[0].weight = PRIOR_W'(-3);
        store[1].weight = PRIOR_W'(-3);
        store[k-1].weight = PRIOR_W'(-6);
      end
    end
    for (int l = 0; l < LAMBDA_MAX; l++) lbuf[l] = store[l];
    cut = (cl ? (trial % 5 == 4) : (trial % 6 == 5)) ? $urandom_range(3, 40) : -1;
    for (int t = 0; t < CLUSTER_MAX; t++) begin
      cl_change[t] = 0;
      cl_vec[t] = '0;
      cl_cols[t] = {};
    end
    if (cl) cl_trials++;

    lam_eff = (lambda < k) ? lambda : k;
    groups_w1 = (k + EVALUATORS - 1) / EVALUATORS;
    groups = groups_w1 + W2_GROUPS;
    best = cost0;
    exp_sol = sol0;
    exp_fv = '0;
    exp_fc = '0;
    exp_scored = 1;

    // Plant errors: trial % 4 is 1 for a CE, 2 for a UE with a second UE in
    // the next word that must never act, and 3 for a UE in a chunk of the last
    // word that no read counts.
    for (int w = 0; w < CS_WORDS; w++) plant_kind[w] = 0;
    plant_x = -1;
    if (groups_w1 > 0 && trial % 4 != 0) begin
      logic [CSTORE_CHUNKS-1:0] use_mask;
      plant_x = (trial % 4 == 3) ? groups_w1 - 1 : $urandom_range(0, groups_w1 - 1);
      use_mask = expected_use(plant_x, k);
      plant_kind[plant_x] = (trial % 4 == 1) ? 1 : 2;
      plant_bit[plant_x] = $urandom_range(0, ECC_CODE_W - 1);
      if (trial % 4 == 3) begin
        plant_chunk[plant_x] = CSTORE_CHUNKS - 1;
        if (use_mask[CSTORE_CHUNKS-1]) plant_kind[plant_x] = 0;
        else unused_plants++;
        plant_x = -1;
      end else begin
        do
        plant_chunk[plant_x] = $urandom_range(0, CSTORE_CHUNKS - 1);
        while (!use_mask[plant_chunk[plant_x]]);
      end
      if (trial % 4 == 2 && plant_x + 1 < groups_w1) begin
        plant_kind[plant_x+1]  = 2;
        plant_chunk[plant_x+1] = 0;
      end
    end

    if (!start_now) @(negedge clk);
    start_now = 1'b0;
    start = 1'b1;
    t0 = cycle;
    @(negedge clk);
    start   = 1'b0;
    stopped = 1'b0;

    for (int x = 0; x < groups; x++) begin
      longint gbest;
      int glane;
      int count;
      bit ce_here;
      bit ue_here;
      logic [M_MAX-1:0] gmask[EVALUATORS];
      logic [1:0][COL_W-1:0] gcol[EVALUATORS];
      logic [1:0] gfv[EVALUATORS];
      longint gcost[EVALUATORS];
      bit gok[EVALUATORS];
      int gcl[EVALUATORS];
      bit gcounts[EVALUATORS];
      gbest   = 0;
      glane   = -1;
      count   = 0;
      ce_here = (x == plant_x) && plant_kind[x] == 1;
      ue_here = (x == plant_x) && plant_kind[x] == 2;
      for (int i = 0; i < EVALUATORS; i++) begin
        longint c;
        bit ok;
        if (x < groups_w1) begin
          ok = (x * EVALUATORS + i) < k;
          gcounts[i] = counts_for(x * EVALUATORS + i, -1, gcl[i]);
          gmask[i] = store[x*EVALUATORS+i].col;
          gfv[i] = 2'b01;
          gcol[i] = {COL_W'(0), store[x*EVALUATORS+i].idx};
          c = cost_of(gmask[i], signed'(store[x*EVALUATORS+i].weight));
        end else begin
          int p;
          int a;
          int b;
          int n;
          p = (x - groups_w1) * EVALUATORS + i;
          n = 0;
          a = 0;
          b = 0;
          for (int aa = 0; aa < LAMBDA_MAX; aa++)
          for (int bb = aa + 1; bb < LAMBDA_MAX; bb++) begin
            if (n == p) begin
              a = aa;
              b = bb;
            end
            n++;
          end
          ok = b < lam_eff;
          gcounts[i] = counts_for(a, b, gcl[i]);
          gmask[i] = lbuf[a].col ^ lbuf[b].col;
          gfv[i] = 2'b11;
          gcol[i] = {lbuf[b].idx, lbuf[a].idx};
          c = cost_of(gmask[i], signed'(lbuf[a].weight) + signed'(lbuf[b].weight));
        end
        gcost[i] = c;
        gok[i] = ok;
        if (ok) begin
          count++;
          if (glane < 0 || c < gbest) begin
            gbest = c;
            glane = i;
          end
        end
      end

      // wait for the merge of group x at start + lat + x
      forever begin
        abort = (cut >= 0) && (cycle == t0 + cut);
        #1;
        if (cycle == t0 + lat + x) break;
        if (best_wr || mem_ev || done) begin
          $display("ERROR trial %0d: merge at %0d, expected group %0d at %0d", trial, cycle - t0,
                   x, lat + x);
          errors++;
        end
        @(negedge clk);
      end
      if (cut >= 0 && cut <= lat + x) begin
        if (best_wr || mem_ev || done) begin
          $display("ERROR trial %0d: merge in or after the abort cycle", trial);
          errors++;
        end
        @(negedge clk);
        abort = 1'b0;
        break;
      end

      if (ue_here) begin
        if (best_wr || !done || !mem_ev || !mem_flag.ue.valid || mem_flag.ce.valid
            || int'(mem_flag.ue.addr) != x || int'(mem_flag.ue.chunk) != plant_chunk[x]) begin
          $display("ERROR trial %0d group %0d: UE merge wr %0b done %0b ev %0b flag %p", trial, x,
                   best_wr, done, mem_ev, mem_flag);
          errors++;
        end
        stopped = 1'b1;
        ue_stops++;
        @(negedge clk);
        break;
      end

      exp_scored += count;
      if (glane >= 0 && gbest < best) begin
        best = gbest;
        exp_sol = sol0 ^ gmask[glane];
        exp_fv = gfv[glane];
        exp_fc = gcol[glane];
      end

      // Cluster bests: the earliest lowest candidate of the group that counts
      // for the cluster, taken on a strictly lower change
      if (cl) begin
        int improved;
        improved = 0;
        for (int t = 0; t < CLUSTER_MAX; t++) begin
          int pick;
          pick = -1;
          for (int i = 0; i < EVALUATORS; i++) begin
            if (gok[i] && gcounts[i] && gcl[i] == t) begin
              if (pick >= 0 && gcost[i] == gcost[pick] && gcost[i] - cost0 < cl_change[t]) cl_ties++;
              if (pick < 0 || gcost[i] < gcost[pick]) pick = i;
            end
          end
          if (pick >= 0 && gcost[pick] - cost0 < cl_change[t]) begin
            cl_change[t] = gcost[pick] - cost0;
            cl_vec[t] = gmask[pick];
            cl_cols[t] = {int'(gcol[pick][0])};
            if (gfv[pick][1]) cl_cols[t].push_back(int'(gcol[pick][1]));
            improved++;
          end
        end
        if (improved > 1) cl_multi++;
      end
      if (cl) begin
        longint comb;
        logic [M_MAX-1:0] comb_sol;
        int exp_cols[$];
        int got_cols[$];
        bit last;
        comb = 0;
        comb_sol = sol0;
        exp_cols = {};
        for (int t = 0; t < CLUSTER_MAX; t++) begin
          comb += cl_change[t];
          comb_sol ^= cl_vec[t];
          for (int j = 0; j < cl_cols[t].size(); j++) exp_cols.push_back(cl_cols[t][j]);
        end
        if (x == groups - 1 && cluster_ok && comb == best - cost0 && comb < 0) cl_equal++;
        if (cluster_ok && comb < best - cost0) begin
          if (x == groups - 1) cl_comb_wins++;
        end else begin
          if (x == groups - 1) cl_osd_wins++;
          comb_sol = exp_sol;
          exp_cols = {};
          if (exp_fv[0]) exp_cols.push_back(int'(exp_fc[0]));
          if (exp_fv[1]) exp_cols.push_back(int'(exp_fc[1]));
        end
        got_cols = {};
        for (int j = 0; j < REC_FLIPS_MAX; j++)
        if (best_flip_valid[j]) got_cols.push_back(int'(best_flip_col[j]));
        got_cols.sort();
        exp_cols.sort();
        last = x == groups - 1;
        if (!best_wr || best_scored != SCORED_W'(exp_scored) || best_sol != comb_sol
            || got_cols != exp_cols || best_complete != last || done != last) begin
          $display("ERROR C trial %0d (profile %0d, K %0d, K* %0d) group %0d of %0d: wr %0b",
                   trial, profile, k, kstar, x, groups, best_wr,
                   " scored %0d/%0d cols %p/%p sol %0s complete %0b done %0b", best_scored,
                   exp_scored, got_cols, exp_cols, (best_sol == comb_sol) ? "ok" : "differs",
                   best_complete, done);
          errors++;
        end
      end else if (!best_wr || best_scored != SCORED_W'(exp_scored) || best_sol != exp_sol
          || best_flip_valid != REC_FLIPS_MAX'(exp_fv)
          || (exp_fv[0] && best_flip_col[0] != exp_fc[0])
          || (exp_fv[1] && best_flip_col[1] != exp_fc[1])
          || best_complete != (x == groups - 1) || done != (x == groups - 1)) begin
        $display(
            "ERROR trial %0d group %0d: wr %0b scored %0d/%0d flips %b/%b cols %0d,%0d/%0d,%0d sol %0s",
            trial, x, best_wr, best_scored, exp_scored, best_flip_valid, exp_fv, best_flip_col[0],
            best_flip_col[1], exp_fc[0], exp_fc[1], (best_sol == exp_sol) ? "ok" : "differs");
        errors++;
      end
      if (ce_here != mem_ev || (ce_here && (!mem_flag.ce.valid || mem_flag.ue.valid
          || int'(mem_flag.ce.addr) != x || int'(mem_flag.ce.chunk) != plant_chunk[x]
          || int'(mem_flag.ce.bit_pos) != plant_bit[x]))) begin
        $display("ERROR trial %0d group %0d: memory event %0b, expected %0b, flag %p", trial, x,
                 mem_ev, ce_here, mem_flag);
        errors++;
      end
      if (ce_here) ce_merges++;
      @(negedge clk);
      abort = 1'b0;
    end

    // Nothing acts after the sweep ends, and the sweep is free at once
    if (stopped && busy) begin
      $display("ERROR trial %0d: busy in the cycle after a UE merge", trial);
      errors++;
    end
    repeat (lat + 3) begin
      if (best_wr || mem_ev || done) begin
        $display("ERROR trial %0d: merge or event after the sweep ended", trial);
        errors++;
      end
      @(negedge clk);
    end
    if (busy) begin
      $display("ERROR trial %0d: still busy", trial);
      errors++;
    end
  endtask

  // COLEXICOGRAPHIC LISTS
  // Built from the definition: every k-subset of 0..15, sorted so that at the
  // highest position where two sets differ the smaller index comes first.
  int list_size[ORDER_MAX+1];
  int list_pos [ORDER_MAX+1] [SUBSETS_MAX][ORDER_MAX];

  function automatic bit colex_before(input int k, input int x[ORDER_MAX], input int y[ORDER_MAX]);
    for (int j = k - 1; j >= 0; j--) begin
      if (x[j] != y[j]) return x[j] < y[j];
    end
    return 1'b0;
  endfunction

  task automatic build_lists();
    for (int k = 1; k <= ORDER_MAX; k++) begin
      list_size[k] = 0;
      for (int a = 0; a < LAMBDA_MAX; a++)
      for (int b = a + 1; b < LAMBDA_MAX + 1; b++)
      for (int c = b + 1; c < LAMBDA_MAX + 2; c++)
      for (int d = c + 1; d < LAMBDA_MAX + 3; d++) begin
        int set[ORDER_MAX];
        int n;
        bit padded;
        set = '{a, b, c, d};
        // Slot j at or above k holds 16 + j - k, so each set comes once
        padded = set[k-1] < LAMBDA_MAX;
        for (int j = k; j < ORDER_MAX; j++) if (set[j] != LAMBDA_MAX + j - k) padded = 1'b0;
        if (!padded) continue;
        n = list_size[k];
        while (n > 0 && colex_before(
            k, set, list_pos[k][n-1]
        )) begin
          list_pos[k][n] = list_pos[k][n-1];
          n--;
        end
        list_pos[k][n] = set;
        list_size[k]++;
      end
    end
  endtask

  // EXHAUSTIVE SWEEP TRIAL
  // Profiles by trial: 0 random, 1 ties everywhere, 2 a weight-3 winner, 3 a
  // weight-4 winner, 4 equal costs across weights, 5 an empty sweep, 6 lambda'
  // below lambda, 7 random with a cut.
  int e_winner_weight[ORDER_MAX+1];
  int e_cuts = 0;
  int e_resets = 0;
  int e_empty = 0;
  bit start_now = 1'b0;  // start in the first cycle after a reset
  int e_ties = 0;

  task automatic run_e_trial(input int trial);
    int profile;
    int k;
    int lam_eff;
    int w;
    int cut;
    int n_sets[ORDER_MAX+1];
    int g_sets[ORDER_MAX+1];
    int groups;
    longint best;
    int best_weight;
    logic [M_MAX-1:0] exp_sol;
    int exp_cols[$];
    int exp_scored;
    longint t0;
    int weight_of[];
    int first_of[];
    bit reset_cut;

    profile = trial % 8;
    cluster_mode = 1'b0;
    cluster_ok = 1'b0;
    reset_cut = (profile == 7) && ((trial / 8) % 2 == 1);
    w = (trial / 8) % (ORDER_MAX + 1);
    lambda = LAMBDA_W'($urandom_range(0, LAMBDA_MAX));
    k = $urandom_range(0, N_OSD - 1);
    cost0 = COST_W'($signed($urandom_range(0, 4000)) - 2000);
    for (int r = 0; r < M_MAX; r++) begin
      delta[r] = DELTA_W'($signed($urandom_range(0, 256)) - 128);
      sol0[r]  = 1'($urandom);
    end
    for (int l = 0; l < LAMBDA_MAX; l++) begin
      lbuf[l].col = '0;
      for (int r = 0; r < M_MAX; r += 32) lbuf[l].col[r+:32] = $urandom;
      lbuf[l].idx    = COL_W'($urandom);
      lbuf[l].weight = PRIOR_W'($urandom);
    end
    cut = -1;

    case (profile)
      1: begin
        for (int r = 0; r < M_MAX; r++) delta[r] = '0;
        for (int l = 0; l < LAMBDA_MAX; l++)
        lbuf[l].weight = PRIOR_W'($signed($urandom_range(0, 2)) - 1);
      end
      2, 3: begin
        int picks;
        picks = profile + 1;
        w = $urandom_range(picks, ORDER_MAX);
        lambda = LAMBDA_W'($urandom_range(picks, LAMBDA_MAX));
        k = $urandom_range(int'(lambda), N_OSD - 1);
        for (int r = 0; r < M_MAX; r++)
        delta[r] = (r < 4) ? DELTA_W'($signed($urandom_range(0, 2)) - 1) : '0;
        for (int l = 0; l < LAMBDA_MAX; l++) lbuf[l].weight = PRIOR_W'(20);
        for (int p = 0; p < picks; p++) begin
          int l;
          do l = $urandom_range(0, int'(lambda) - 1); while (lbuf[l].weight != PRIOR_W'(20));
          lbuf[l].weight = PRIOR_W'(-15);
        end
      end
      4: begin
        // Columns a, b, c, d, e and p over three rows with
        // p = a ^ b = a ^ e = c ^ d ^ e = c ^ d ^ b, at equal weight sums.
        int r1;
        int r2;
        int r3;
        int pick[6];
        w = $urandom_range(1, ORDER_MAX);
        lambda = LAMBDA_W'($urandom_range(6, LAMBDA_MAX));
        k = $urandom_range(int'(lambda), N_OSD - 1);
        r1 = $urandom_range(0, M_MAX - 1);
        do r2 = $urandom_range(0, M_MAX - 1); while (r2 == r1);
        do r3 = $urandom_range(0, M_MAX - 1); while (r3 == r1 || r3 == r2);
        for (int r = 0; r < M_MAX; r++) delta[r] = '0;
        delta[r1] = DELTA_W'(-50);
        delta[r2] = DELTA_W'(100);
        delta[r3] = DELTA_W'(-50);
        for (int l = 0; l < LAMBDA_MAX; l++) begin
          lbuf[l].col    = '0;
          lbuf[l].weight = PRIOR_W'(30);
        end
        for (int i = 0; i < 6; i++) begin
          bit fresh;
          do begin
            pick[i] = $urandom_range(0, int'(lambda) - 1);
            fresh   = 1'b1;
            for (int j = 0; j < i; j++) if (pick[j] == pick[i]) fresh = 1'b0;
          end while (!fresh);
        end
        lbuf[pick[0]].col[r1] = 1'b1;  // a
        lbuf[pick[0]].col[r2] = 1'b1;
        lbuf[pick[1]].col[r2] = 1'b1;  // b
        lbuf[pick[1]].col[r3] = 1'b1;
        lbuf[pick[2]].col[r1] = 1'b1;  // c
        lbuf[pick[3]].col[r2] = 1'b1;  // d
        lbuf[pick[4]].col[r2] = 1'b1;  // e
        lbuf[pick[4]].col[r3] = 1'b1;
        lbuf[pick[5]].col[r1] = 1'b1;  // p
        lbuf[pick[5]].col[r3] = 1'b1;
        lbuf[pick[0]].weight  = PRIOR_W'(1);
        lbuf[pick[1]].weight  = PRIOR_W'(1);
        lbuf[pick[2]].weight  = PRIOR_W'(0);
        lbuf[pick[3]].weight  = PRIOR_W'(1);
        lbuf[pick[4]].weight  = PRIOR_W'(1);
        lbuf[pick[5]].weight  = (trial % 16 < 8) ? PRIOR_W'(2) : PRIOR_W'(40);
        e_ties++;
      end
      5: begin
        case ((trial / 8) % 3)
          0: w = 0;
          1: k = 0;
          default: lambda = '0;
        endcase
      end
      6: begin
        lambda = LAMBDA_W'($urandom_range(2, LAMBDA_MAX));
        k = $urandom_range(1, int'(lambda) - 1);
      end
      default: ;
    endcase
    if (trial % 5 == 4) k = $urandom_range(0, 20);
    nonpivots = OSD_CNT_W'(k);
    trial_k = k;
    order = ORDER_W'(w);
    osd_e = 1'b1;
    for (int x = 0; x < CS_WORDS; x++) plant_kind[x] = 0;

    // Candidate sets inside lambda' are counted from the lists, not from a
    // formula, and every one must sit in the list's leading run.
    lam_eff = (int'(lambda) < k) ? int'(lambda) : k;
    groups  = 0;
    for (int kk = 1; kk <= ORDER_MAX; kk++) begin
      n_sets[kk] = 0;
      if (kk <= w) begin
        for (int t = 0; t < list_size[kk]; t++) begin
          if (list_pos[kk][t][kk-1] < lam_eff) begin
            if (t != n_sets[kk]) begin
              $display("ERROR reference list %0d not led by the sets inside %0d", kk, lam_eff);
              errors++;
            end
            n_sets[kk]++;
          end
        end
      end
      g_sets[kk] = (n_sets[kk] + EVALUATORS - 1) / EVALUATORS;
      groups += g_sets[kk];
    end
    weight_of = new[groups];
    first_of  = new[groups];
    begin
      int x;
      x = 0;
      for (int kk = 1; kk <= ORDER_MAX; kk++) begin
        for (int y = 0; y < g_sets[kk]; y++) begin
          weight_of[x] = kk;
          first_of[x]  = EVALUATORS * y;
          x++;
        end
      end
    end
    if (profile == 7) cut = $urandom_range(3, CS_LAT + (groups > 0 ? groups : 1) + 2);
    if (groups == 0) e_empty++;

    best = cost0;
    best_weight = 0;
    exp_sol = sol0;
    exp_cols = {};
    exp_scored = 1;

    if (!start_now) @(negedge clk);
    start_now = 1'b0;
    start = 1'b1;
    t0 = cycle;
    @(negedge clk);
    start = 1'b0;

    // An empty sweep has one merge, of no candidate, at the first group's cycle
    for (int x = 0; x < ((groups > 0) ? groups : 1); x++) begin
      longint gbest;
      int glane;
      int count;
      logic [M_MAX-1:0] gmask[EVALUATORS];
      int gset[EVALUATORS][ORDER_MAX];
      int gweight;
      gbest   = 0;
      glane   = -1;
      count   = 0;
      gweight = (groups > 0) ? weight_of[x] : 0;
      for (int i = 0; i < EVALUATORS; i++) begin
        int t;
        longint c;
        int wsum;
        if (groups == 0) break;
        t = first_of[x] + i;
        if (t >= n_sets[gweight]) continue;
        gmask[i] = '0;
        wsum = 0;
        for (int j = 0; j < gweight; j++) begin
          gset[i][j] = list_pos[gweight][t][j];
          gmask[i] ^= lbuf[gset[i][j]].col;
          wsum += signed'(lbuf[gset[i][j]].weight);
        end
        c = cost_of(gmask[i], wsum);
        count++;
        if (glane < 0 || c < gbest) begin
          gbest = c;
          glane = i;
        end
      end

      forever begin
        abort = !reset_cut && (cut >= 0) && (cycle == t0 + cut);

        // A reset in mid-sweep: nothing is checked in its cycle, the sweep is
        // idle in the next, and the next trial starts there
        if (reset_cut && cut >= 0 && cycle == t0 + cut) begin
          rst_n = 1'b0;
          @(negedge clk);
          rst_n = 1'b1;
          #1;
          if (busy || best_wr || done || rd_en || mem_ev) begin
            $display("ERROR E trial %0d: busy %0b or output active after a reset", trial, busy);
            errors++;
          end
          e_resets++;
          start_now = 1'b1;
          return;
        end

        #1;
        if (rd_en || mem_ev) begin
          $display("ERROR E trial %0d: column store read %0b or memory event %0b", trial, rd_en,
                   mem_ev);
          errors++;
        end
        if (cycle == t0 + CS_LAT + x) break;
        if (best_wr || done) begin
          $display("ERROR E trial %0d: merge at %0d, expected group %0d at %0d", trial, cycle - t0,
                   x, CS_LAT + x);
          errors++;
        end
        @(negedge clk);
      end
      if (cut >= 0 && cut <= CS_LAT + x) begin
        if (best_wr || done) begin
          $display("ERROR E trial %0d: merge in or after the abort cycle", trial);
          errors++;
        end
        e_cuts++;
        @(negedge clk);
        abort = 1'b0;
        break;
      end

      exp_scored += count;
      if (glane >= 0 && gbest < best) begin
        best = gbest;
        best_weight = gweight;
        exp_sol = sol0 ^ gmask[glane];
        exp_cols = {};
        for (int j = 0; j < gweight; j++) exp_cols.push_back(int'(lbuf[gset[glane][j]].idx));
      end
      begin
        int got_cols  [$];
        int got_count;
        bit last;
        last = x == ((groups > 0) ? groups : 1) - 1;
        got_cols = {};
        got_count = 0;
        for (int j = 0; j < REC_FLIPS_MAX; j++) begin
          if (best_flip_valid[j]) begin
            got_cols.push_back(int'(best_flip_col[j]));
            got_count = j + 1;
          end
        end
        got_cols.sort();
        exp_cols.sort();
        if (!best_wr || best_scored != SCORED_W'(exp_scored) || best_sol != exp_sol
            || got_count != got_cols.size() || got_cols != exp_cols
            || best_complete != last || done != last) begin
          $display("ERROR E trial %0d (profile %0d, w %0d, lambda' %0d) group %0d of %0d: wr %0b",
                   trial, profile, w, lam_eff, x, groups, best_wr,
                   " scored %0d/%0d flips %b cols %p/%p sol %0s complete %0b done %0b",
                   best_scored, exp_scored, best_flip_valid, got_cols, exp_cols,
                   (best_sol == exp_sol) ? "ok" : "differs", best_complete, done);
          errors++;
        end
        if (last) begin
          e_winner_weight[best_weight]++;
          @(negedge clk);
          if (busy) begin
            $display("ERROR E trial %0d: busy in the cycle after the last merge", trial);
            errors++;
          end
          break;
        end
      end
      @(negedge clk);
      abort = 1'b0;
    end

    repeat (CS_LAT + 3) begin
      if (best_wr || mem_ev || done || rd_en) begin
        $display("ERROR E trial %0d: activity after the sweep ended", trial);
        errors++;
      end
      @(negedge clk);
    end
    if (busy) begin
      $display("ERROR E trial %0d: still busy", trial);
      errors++;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    build_lists();
    for (int k = 0; k <= ORDER_MAX; k++) e_winner_weight[k] = 0;

    // The modes alternate in blocks, so each mode starts after the other
    for (int t = 0; t < TRIALS; t++) begin
      run_trial(t, 1'b0);
      run_trial(t, 1'b1);
      run_e_trial(2 * t);
      run_e_trial(2 * t + 1);
    end
    $display("%0d CE merges, %0d UE stops, %0d errors in uncounted chunks", ce_merges, ue_stops,
             unused_plants);
    $display("cluster: %0d trials, final result %0d combination and %0d OSD-CS, %0d merges with",
             cl_trials, cl_comb_wins, cl_osd_wins, cl_multi,
             " several clusters improving, %0d ties inside a cluster, %0d equal costs", cl_ties,
             cl_equal);
    if (cl_comb_wins == 0 || cl_osd_wins == 0 || cl_multi == 0 || cl_ties == 0 || cl_equal == 0)
    begin
      $display("ERROR a cluster case was never reached");
      errors++;
    end
    $display("exhaustive: winners by weight %p, %0d empty, %0d cut, %0d reset, %0d tie cases",
             e_winner_weight, e_empty, e_cuts, e_resets, e_ties);
    if (ce_merges == 0 || ue_stops == 0 || unused_plants == 0) begin
      $display("ERROR a memory error case was never reached");
      errors++;
    end
    if (e_empty == 0 || e_cuts == 0 || e_resets == 0 || e_ties == 0 || e_winner_weight[3] == 0
        || e_winner_weight[4] == 0) begin
      $display("ERROR an exhaustive sweep case was never reached");
      errors++;
    end
    if (errors == 0) $display("TEST osd_cs PASS");
    else begin
      $display("TEST osd_cs FAIL %0d errors", errors);
      $fatal(1, "osd_cs failed");
    end
    $finish;
  end

endmodule
