// Test sequences, one task per test.
class lbo_tb_test;

  // REGISTER MAP
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_VERSION = 12'h0FC;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_DELAY = 12'h00C;
  localparam logic [11:0] REG_BANK_STATUS = 12'h010;
  localparam logic [11:0] REG_BANK_CTRL = 12'h014;
  localparam logic [11:0] REG_SWITCH_LO = 12'h018;
  localparam logic [11:0] REG_SWITCH_HI = 12'h01C;
  localparam logic [11:0] REG_SWITCH_ARM = 12'h020;
  localparam logic [11:0] REG_FLOOR_LO = 12'h024;
  localparam logic [11:0] REG_FLOOR_HI = 12'h028;
  localparam logic [11:0] REG_BUILD2 = 12'h02C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [11:0] REG_ERR_STATUS = 12'h040;
  localparam logic [11:0] REG_ERR_HEAD = 12'h044;
  localparam logic [11:0] REG_ERR_TIME_LO = 12'h048;
  localparam logic [11:0] REG_ERR_TIME_HI = 12'h04C;
  localparam logic [11:0] REG_ERR_POP = 12'h050;
  localparam logic [11:0] REG_ACCEPTED = 12'h080;
  localparam logic [11:0] REG_REJECTED = 12'h084;
  localparam logic [11:0] REG_RELEASED = 12'h0A0;
  localparam logic [11:0] REG_OVERFLOW = 12'h0C0;
  localparam logic [11:0] REG_HE_ERROR = 12'h0C4;
  localparam logic [11:0] REG_HE_FALLBACK = 12'h0C8;
  localparam logic [11:0] REG_TIME_STEP = 12'h0CC;
  localparam logic [11:0] REG_FLUSHED = 12'h0D0;
  localparam logic [11:0] REG_MEM_CE = 12'h0D4;
  localparam logic [11:0] REG_MEM_UE = 12'h0D8;
  localparam logic [11:0] REG_REJECTED14 = 12'h0DC;
  localparam logic [11:0] REG_MEM_CE_INFO = 12'h0E0;
  localparam logic [11:0] REG_MEM_CE_ADDR = 12'h0E4;
  localparam logic [11:0] REG_MEM_UE_INFO = 12'h0E8;
  localparam logic [11:0] REG_MEM_UE_ADDR = 12'h0EC;
  localparam logic [11:0] REG_MEM_INJECT = 12'h0F0;

  localparam int OKAY = 0;
  localparam int SLVERR = 2;

  virtual lbo_tb_sys_if sys;
  lbo_tb_syn_source     src;
  lbo_tb_cor_sink       sink;
  lbo_tb_ctl_master     ctl;
  lbo_tb_tbl_master     tbl;
  lbo_tb_scoreboard     sb;
  string                cases_dir;
  string                name;
  int unsigned          next_job         = 1;
  lbo_tb_frame          last_frame;  // the frame make_frame gave last
  bit                   aborted;
  bit                   background_stop;
  bit                   tables_done;  // set when tables_start's writes have stopped
  int                   switch_unlike;  // layered switch jobs that decode unlike flooding
  logic          [83:0] records[$];  // records read back, {reason, job ID, time}
  string                scratch_dirs[$];  // folders the test wrote for the model

  function new(virtual lbo_tb_sys_if sys, lbo_tb_syn_source src, lbo_tb_cor_sink sink,
               lbo_tb_ctl_master ctl, lbo_tb_tbl_master tbl, lbo_tb_scoreboard sb);
    this.sys  = sys;
    this.src  = src;
    this.sink = sink;
    this.ctl  = ctl;
    this.tbl  = tbl;
    this.sb   = sb;
  endfunction

  // BASIC STEPS
  task cycles(int count);
    repeat (count) @(sys.cb);
  endtask

  function longint unsigned now();
    return sys.cb.time_base;
  endfunction

  function void measure(string what, int value);
    $display("MEASURE %s %s %0d", name, what, value);
  endfunction

  task wr(logic [11:0] addr, logic [31:0] data, int expect_resp = -1);
    logic [1:0] resp;
    ctl.write(addr, data, resp);
    if (expect_resp >= 0 && resp != 2'(expect_resp))
      sb.fail(
          $sformatf(
          "write %h data %h: BRESP %0d, the specification gives %0d", addr, data, resp, expect_resp
          ));
  endtask

  task rd(logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    ctl.read(addr, data, resp);
    if (resp != OKAY) sb.fail($sformatf("read %h: RRESP %0d", addr, resp));
  endtask

  task expect_reg(logic [11:0] addr, logic [31:0] value, logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    if ((data & mask) != (value & mask))
      sb.fail($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, value, mask));
  endtask

  // CASES AND BRING-UP
  task load_case(int bank, string case_name, output lbo_tb_case code, input int iters = -1,
                 input int lambda = -1, input bit to_table = 1);
    string err;
    int    errors;
    code = new();
    err  = code.load({cases_dir, "/", case_name});
    if (err != "") begin
      sb.fail({"case not readable: ", err});
      aborted = 1;
      return;
    end
    if (iters >= 0 || lambda >= 0)
      code.set_params(code.alpha, (iters >= 0) ? iters : code.iters,
                      (lambda >= 0) ? lambda : code.lambda);
    $display("CASE %s in bank %0d: N %0d M %0d rank %0d L %0d alpha %0d I %0d lambda %0d",
             case_name, bank, code.n, code.m, code.rank, code.sched_len, code.alpha, code.iters,
             code.lambda);
    sb.bind_case(bank, code);
    if (!to_table) return;
    tbl.load(code, bank, errors);
    if (errors > 0)
      sb.fail($sformatf("%0d table bursts refused loading %s into bank %0d", errors, case_name, bank
              ));
  endtask

  // Loads a case into bank 1, makes it valid and active, and enables the block.
  task bring_up(string case_name, output lbo_tb_case code, input int delay, input int iters = -1,
                input int lambda = -1);
    load_case(1, case_name, code, iters, lambda);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);  // valid 1, select bank 1
    wr(REG_DELAY, delay, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // PHASE TIMES RELATIVE TO THE DECISION BEAT, BOTH ENGINES FREE

  function int rel_check_pass(lbo_tb_case c, int k);
    return 3 + k * (2 * c.sched_len + 16) + c.sched_len + 8 - 1;
  endfunction

  function int rel_osd0(lbo_tb_case c);
    return rel_check_pass(c, c.iters) + 1 + e0_lead(c.n);
  endfunction

  function int groups(lbo_tb_case c);
    return (c.n - c.rank + 7) / 8 + 15;
  endfunction

  function int rel_complete(lbo_tb_case c);
    return rel_osd0(c) + 12 + groups(c);
  endfunction

  // D that puts the cutoff R - 8 at the given time after the decision beat
  function int delay_for_cutoff(lbo_tb_case c, int rel_cutoff, int lag = 4);
    return rel_cutoff + 8 + lag + c.syndrome_beats();
  endfunction

  function int delay_full(lbo_tb_case c);
    return delay_for_cutoff(c, rel_complete(c) + 1) + 16;
  endfunction

  // A cluster bank merges group x at E0 + 15 + x, two cycles after the other sweep modes.
  function int cluster_lag(int bank);
    return sb.cluster_on[bank] ? 2 : 0;
  endfunction

  function int rel_complete_bank(lbo_tb_case c, int bank);
    return rel_complete(c) + cluster_lag(bank);
  endfunction

  function int delay_full_bank(lbo_tb_case c, int bank);
    return delay_full(c) + cluster_lag(bank);
  endfunction

  // PARAM3 WITH EVERY FIELD, AND PARAM4
  function bit [63:0] params3_fields(bit with_soft, bit osd_e, int order, bit cluster,
                                     int layer_count);
    bit [63:0] word;
    word        = params3_word(with_soft, osd_e, order);
    word[2]     = cluster;
    word[14:12] = 3'(layer_count - 1);
    return word;
  endfunction

  task write_param_word(int bank, int offset, bit [63:0] word, int expect_resp, string what);
    bit   [63:0] words[$];
    logic [ 1:0] resp;
    words = '{word};
    tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + offset), words, resp);

    // The model takes the word at the response, one clock edge after the burst ends
    cycles(1);
    if (expect_resp >= 0 && resp != 2'(expect_resp))
      sb.fail($sformatf("%s write %h to bank %0d: BRESP %0d, the specification gives %0d", what,
                        word, bank, resp, expect_resp));
  endtask

  task write_params3_fields(int bank, bit with_soft, bit osd_e, int order, bit cluster,
                            int layer_count, int expect_resp = OKAY);
    write_param_word(bank, 16, params3_fields(with_soft, osd_e, order, cluster, layer_count),
                     expect_resp, "PARAM3");
  endtask

  task write_params4(int bank, bit [63:0] bounds, int expect_resp = OKAY);
    write_param_word(bank, 24, bounds, expect_resp, "PARAM4");
  endtask

  // Layers of a bank that is not active and has no job, boundaries first
  task write_layers(int bank, int layer_count, bit [63:0] bounds, bit with_soft = 0,
                    bit cluster = 0);
    write_params4(bank, bounds);
    write_params3_fields(bank, with_soft, 0, 0, cluster, layer_count);
  endtask

  // FRAMES
  function lbo_tb_frame make_frame(lbo_tb_case c, bit [255:0] syndrome);
    lbo_tb_frame f;
    f = new(next_job, syndrome, c.syndrome_beats());
    next_job = (next_job + 1) & 16'hffff;
    last_frame = f;
    return f;
  endfunction

  task send(lbo_tb_frame f, bit wait_sent = 1);
    src.send(f);
    if (wait_sent) wait (f.sent);
  endtask

  // Sends a frame with its own D, chosen so that the cutoff falls rel_cutoff after the
  // decision beat.
  task send_cut(lbo_tb_case c, bit [255:0] syndrome, int rel_cutoff);
    longint unsigned release_time;
    send_cut_at(c, syndrome, rel_cutoff, release_time);
  endtask

  task send_cut_at(lbo_tb_case c, bit [255:0] syndrome, int rel_cutoff,
                   output longint unsigned release_time);
    lbo_tb_frame f;
    int          delay;
    delay = delay_for_cutoff(c, rel_cutoff);
    wr(REG_DELAY, delay, OKAY);
    f = make_frame(c, syndrome);
    send(f);
    release_time = f.capture + delay;
  endtask

  // Waits until every predicted packet has left and its H.e check is done.
  task drain();
    longint unsigned next_time;
    while (!sb.watchdog_fired && (src.pending > 0 || sb.pkt_active || lbo_model_peek_release_time(
        next_time
    )))
      cycles(1);
    cycles(lbo_pkg::N_MAX / 8 + 40);
  endtask

  // BP SEARCH THROUGH THE MODEL
  // First check pass at which the model's BP converges, or -1.
  function int conv_iter(int bank, lbo_tb_case c, bit [255:0] s, bit [4095:0] map = '0);
    bit [4095:0] hd;
    bit [40959:0] post;
    for (int k = 0; k <= c.iters; k++) begin
      lbo_model_set_erase(map);
      void'(lbo_model_bp_trace(bank, s, k, hd, post));
      if (c.syndrome_of(hd) == s) return k;
    end
    return -1;
  endfunction

  // A consistent syndrome on which BP does not converge.
  function bit [255:0] hard_syndrome(int bank, lbo_tb_case c);
    bit [255:0] s;
    for (int tries = 0; tries < 400; tries++) begin
      s = c.syndrome_of(c.random_error(2 + tries % (c.n / 4 + 1)));
      if (s != '0 && conv_iter(bank, c, s) < 0) return s;
    end
    sb.fail("no syndrome found on which BP fails to converge");
    return s;
  endfunction

  // A syndrome outside the column space, or zero when there is none.
  function bit [255:0] inconsistent_syndrome(lbo_tb_case c);
    bit [255:0] s;
    int         post[4096];
    bit [4095:0] e0;
    int         r;
    for (int j = 0; j < 4096; j++) post[j] = 0;
    for (int tries = 0; tries < 200; tries++) begin
      s = c.random_syndrome();
      if (!c.osd0(post, s, e0, r)) return s;
    end
    return '0;
  endfunction

  // RECORDS AND COUNTERS
  task check_records();
    logic            [31:0] status;
    logic            [31:0] head;
    logic            [31:0] lo;
    logic            [31:0] hi;
    int                     reason;
    int                     job_id;
    longint unsigned        t;
    rd(REG_ERR_STATUS, status);
    lbo_model_records_at(sb.last_read_time);
    for (int k = 0; k < int'(status[4:0]); k++) begin
      rd(REG_ERR_HEAD, head);
      rd(REG_ERR_TIME_LO, lo);
      rd(REG_ERR_TIME_HI, hi);
      wr(REG_ERR_POP, 0, OKAY);
      records.push_back({head[19:0], hi, lo});
      if (!lbo_model_next_record(reason, job_id, t)) begin
        sb.fail(
            $sformatf(
            "record reason %0d job %0d time %0d not predicted", head[19:16], head[15:0], {hi, lo}));
      end else if (head[19:16] != 4'(reason) || head[15:0] != 16'(job_id) || {hi, lo} != t) begin
        sb.fail($sformatf(
                "record reason %0d job %0d time %0d, expected reason %0d job %0d time %0d",
                head[19:16],
                head[15:0],
                {
                  hi, lo
                },
                reason,
                job_id,
                t
                ));
      end
    end
  endtask

  task check_no_records_left();
    int              reason;
    int              job_id;
    longint unsigned t;
    while (lbo_model_next_record(
        reason, job_id, t
    ))
      sb.fail($sformatf("record reason %0d job %0d time %0d missing", reason, job_id, t));
  endtask

  task check_counter(logic [11:0] addr, int value, string label);
    logic [31:0] data;
    rd(addr, data);
    if (data != 32'(value))
      sb.fail($sformatf("counter %s reads %0d, expected %0d", label, data, value));
  endtask

  task check_counters();
    check_counter(REG_ACCEPTED, sb.accepted, "ACCEPTED");
    for (int r = 1; r <= 7; r++)
      check_counter(REG_REJECTED + 12'(4 * (r - 1)), sb.rejected[r], $sformatf("REJECTED%0d", r));
    check_counter(REG_REJECTED14, sb.rejected[14], "REJECTED14");
    for (int s = 0; s < 6; s++)
      check_counter(REG_RELEASED + 12'(4 * s), sb.released[s], $sformatf("RELEASED%0d", s));
    check_counter(REG_OVERFLOW, sb.overflows, "OVERFLOW");
    check_counter(REG_HE_ERROR, 0, "HE_ERROR");
    check_counter(REG_HE_FALLBACK, sb.he_fallback, "HE_FALLBACK");
    check_counter(REG_TIME_STEP, sb.time_steps, "TIME_STEP");
    check_counter(REG_FLUSHED, sb.flushed, "FLUSHED");
    for (int ue = 0; ue < 2; ue++) begin
      logic [31:0] data;
      rd(ue ? REG_MEM_UE : REG_MEM_CE, data);
      if (data != 32'(lbo_model_mem_count(sb.last_read_time, ue)))
        sb.fail($sformatf("counter %s reads %0d at %0d, expected %0d", ue ? "MEM_UE" : "MEM_CE",
                          data, sb.last_read_time, lbo_model_mem_count(sb.last_read_time, ue)));
    end
  endtask

  task finish();
    int rejections;
    drain();
    check_records();
    check_no_records_left();
    check_counters();
    check_mem_regs();
    rejections = 0;
    for (int r = 1; r <= 7; r++) rejections += sb.rejected[r];
    rejections += sb.rejected[14];
    measure("packets", sb.packets);
    measure("accepted", sb.accepted);
    measure("rejections", rejections);
    measure("release_error_max_cycles", sb.max_release_error);
    measure("cost_checks_against_osd0", sb.cost_checks);
    measure("bp_results_against_trace", sb.bp_checks);
    for (int s = 0; s < 6; s++) measure($sformatf("status%0d", s), sb.status_seen[s]);
  endtask

  // RESET
  task reset(int length = 8);
    sys.rst_n <= 1'b0;
    cycles(length);
    sys.rst_n <= 1'b1;
    cycles(1);
  endtask

  // TEST SELECTION
  task run(string test_name);
    name = test_name;
    case (test_name)
      "mem_single_double": test_mem_single_double();
      "mem_sched_two_banks": test_mem_sched_two_banks();
      "mem_dense_paths":  test_mem_dense_paths();
      "mem_cstore_groups": test_mem_cstore_groups();
      "mem_unused_chunks": test_mem_unused_chunks();
      "mem_adj_check":    test_mem_adj_check();
      "mem_inject_traffic": test_mem_inject_traffic();
      "mem_inject_switch": test_mem_inject_switch();
      "mem_cutoff_mark":  test_mem_cutoff_mark();
      "mem_record_flood": test_mem_record_flood();
      "mem_registers":    test_mem_registers();
      "mem_same_cycle":   test_mem_same_cycle();
      "mem_arm_on_write": test_mem_arm_on_write();
      "mem_inject_rules": test_mem_inject_rules();
      "mem_reset":        test_mem_reset();
      "mem_first_event":  test_mem_first_event();
      "mem_random":       test_mem_random();
      "mem_same_bit":     test_mem_same_bit();
      "mem_osd_wait":     test_mem_osd_wait();
      "mem_both_slots":   test_mem_both_slots();
      "mem_cstore_cut":   test_mem_cstore_cut();
      "mem_adj_reuse":    test_mem_adj_reuse();
      "mem_step_act":     test_mem_step_act();
      "mem_reset_inject": test_mem_reset_inject();
      "mem_use_edges":    test_mem_use_edges();
      "mem_flush_act":    test_mem_flush_act();
      "mem_inject_strobe": test_mem_inject_strobe();
      "mem_inject_meet":  test_mem_inject_meet();
      "mem_both_ue":      test_mem_both_ue();
      "mem_sched_upset":  test_mem_sched_upset();
      "cluster_label_ue": test_cluster_label_ue();
      "smoke":            test_smoke();
      "random":           test_random();
      "reject_reasons":   test_reject_reasons();
      "overflow":         test_overflow();
      "d_below_worst":    test_d_below_worst();
      "zero_syndrome":    test_zero_syndrome();
      "redundant_checks": test_redundant_checks();
      "flat_priors":      test_flat_priors();
      "last_iteration":   test_last_iteration();
      "lambda_above_k":   test_lambda_above_k();
      "pair_first_column": test_pair_first_column();
      "close_jobs":       test_close_jobs();
      "cutoff_race":      test_cutoff_race();
      "time_step":        test_time_step();
      "sw_flush":         test_sw_flush();
      "bank_switch":      test_bank_switch();
      "reset_midtraffic": test_reset_midtraffic();
      "smaller_code":     test_smaller_code();
      "full_latency":     test_full_latency();
      "rate_2048":        test_rate_2048();
      "table_errors":     test_table_errors();
      "registers":        test_registers();
      "close_releases":   test_close_releases();
      "switch_step":      test_switch_step();
      "step_before_release": test_step_before_release();
      "step_at_release":  test_step_at_release();
      "step_mid_packet":  test_step_mid_packet();
      "step_at_cutoff":   test_step_at_cutoff();
      "step_late_window": test_step_late_window();
      "reset_held":       test_reset_held();
      "reset_mid_packet": test_reset_mid_packet();
      "flush_at_release": test_flush_at_release();
      "arm_expected_time": test_arm_expected_time();
      "flush_eve":        test_flush_eve();
      "switch_resolve_eve": test_switch_resolve_eve();
      "arm_next_cycle":   test_arm_next_cycle();
      "switch_step_traffic": test_switch_step_traffic();
      "sw_done_irq":      test_sw_done_irq();
      "mixed":            test_mixed();
      "erase_map":        test_erase_map();
      "erase_zero_map":   test_erase_zero_map();
      "erase_llr":        test_erase_llr();
      "erase_iter0":      test_erase_iter0();
      "erase_framing":    test_erase_framing();
      "erase_switch":     test_erase_switch();
      "erase_prior_reload": test_erase_prior_reload();
      "rate_2048_erase":  test_rate_2048_erase();
      "full_latency_erase": test_full_latency_erase();
      "alpha_constant":   test_alpha_constant();
      "alpha_schedule":   test_alpha_schedule();
      "alpha_last_iteration": test_alpha_last_iteration();
      "alpha_table_errors": test_alpha_table_errors();
      "params2_reset":    test_params2_reset();
      "param_alpha_range": test_param_alpha_range();
      "alpha_late_passes": test_alpha_late_passes();
      "long_frames":      test_long_frames();
      "soft_frames":      test_soft_frames();
      "soft_flip_converge": test_soft_flip_converge();
      "soft_cutoff":      test_soft_cutoff();
      "frame_kind":       test_frame_kind();
      "soft_switch":      test_soft_switch();
      "rate_2048_soft":   test_rate_2048_soft();
      "full_latency_soft": test_full_latency_soft();
      "soft_erase_alpha": test_soft_erase_alpha();
      "soft_reset":       test_soft_reset();
      "osde_orders":      test_osde_orders();
      "osde_short":       test_osde_short();
      "osde_ties":        test_osde_ties();
      "osde_wide_winner": test_osde_wide_winner();
      "osde_cutoff":      test_osde_cutoff();
      "param3_errors":    test_param3_errors();
      "osde_switch":      test_osde_switch();
      "full_latency_osde": test_full_latency_osde();
      "rate_2048_osde":   test_rate_2048_osde();
      "osde_lambdas":     test_osde_lambdas();
      "osde_soft":        test_osde_soft();
      "osde_erase":       test_osde_erase();
      "capture_carry":    test_capture_carry();
      "ctl_write_order":  test_ctl_write_order();
      "window_cut_grant": test_window_cut_grant();
      "window_cut_grant_iter": test_window_cut_grant_iter();
      default: begin
        bit handled;
        run_layered(test_name, handled);
        if (!handled) run_cluster(test_name, handled);
        if (!handled) run_large(test_name, handled);
        if (!handled) run_window(test_name, handled);
        if (!handled) run_window_edges(test_name, handled);
        if (!handled) run_sort_key(test_name, handled);
        if (!handled) run_spared(test_name, handled);
        if (!handled) run_ue_paths(test_name, handled);
        if (!handled) run_stop_write(test_name, handled);
        if (!handled) begin
          sb.fail({"unknown test ", test_name});
          aborted = 1;
        end
      end
    endcase
    if (!aborted && !sb.watchdog_fired) finish();
    foreach (scratch_dirs[k]) void'($system({"rm -rf ", scratch_dirs[k]}));
  endtask

  // TESTS
  `include "lbo_tb_test_mem.sv"
  `include "lbo_tb_test_review.sv"
  `include "lbo_tb_test_erase.sv"
  `include "lbo_tb_test_alpha.sv"
  `include "lbo_tb_test_upset.sv"
  `include "lbo_tb_test_param_alpha.sv"
  `include "lbo_tb_test_alpha_tail.sv"
  `include "lbo_tb_test_long_frames.sv"
  `include "lbo_tb_test_soft.sv"
  `include "lbo_tb_test_osde.sv"
  `include "lbo_tb_test_mutants.sv"
  `include "lbo_tb_test_ctl_order.sv"
  `include "lbo_tb_test_layered.sv"
  `include "lbo_tb_test_cluster.sv"
  `include "lbo_tb_test_large.sv"
  `include "lbo_tb_test_window.sv"
  `include "lbo_tb_test_window2.sv"
  `include "lbo_tb_test_window_edges.sv"
  `include "lbo_tb_test_sort_key.sv"
  `include "lbo_tb_test_spared.sv"
  `include "lbo_tb_test_ue_paths.sv"
  `include "lbo_tb_test_stop_write.sv"

  // CASE OF THE BUILD
  // Fails a test that needs the full build on any other
  function bit not_full_build(string test_name);
    if (lbo_pkg::N_OSD == 512) return 0;
    sb.fail({test_name, " needs the full build"});
    aborted = 1;
    return 1;
  endfunction

  function string default_case();
    string name_arg;
    if ($value$plusargs("CASE=%s", name_arg)) return name_arg;
    case (lbo_pkg::N_OSD)
      64:      return "qc32";
      128:     return "qc64";
      default: return "qc256";
    endcase
  endfunction

  // Bank 1 active with the build's case and D for a complete decode.
  task bring_up_full(output lbo_tb_case c, output int full);
    full = 0;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
  endtask

  // Bank 1 active, bank 0 loaded with a second code and valid, D for both.
  task bring_up_two_banks(output lbo_tb_case c1, output lbo_tb_case c0, output int full);
    full = 0;
    bring_up(default_case(), c1, 3072);
    if (aborted) return;
    load_case(0, (lbo_pkg::N_OSD == 64) ? "hgp" : default_case(), c0);
    if (aborted) return;
    full = delay_full(c1);
    if (delay_full(c0) > full) full = delay_full(c0);
    wr(REG_DELAY, full, OKAY);
    wr(REG_BANK_CTRL, 32'h1, OKAY);
  endtask

  // Bank 0 loaded with the build's second code and valid
  task load_bank0(output lbo_tb_case c0);
    load_case(0, (lbo_pkg::N_OSD == 64) ? "hgp" : default_case(), c0);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h1, OKAY);
  endtask

  // Bank 1 valid and selected, D and the enable written again, as after a reset.
  task enable_bank1(int delay);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_DELAY, delay, OKAY);
    wr(REG_CTRL, 1, OKAY);
  endtask

  // One frame on which BP does not converge, drained, whose header must leave once.
  task decode_one(lbo_tb_case c, string what);
    lbo_tb_frame f;
    f = make_frame(c, hard_syndrome(1, c));
    send(f);
    drain();
    expect_headers(f, 1, what);
  endtask

  // Decodes a syndrome on which BP converges on check pass I of bank 1 with full D, then with
  // the cutoff on that pass and one cycle after it. Where no syndrome converges on I, I is
  // lowered to the latest pass found and the case is bound again before the tables load.
  task converge_on_last_pass(lbo_tb_case c, string what);
    bit [255:0] s;
    bit [255:0] best_s;
    int         best_k;
    int         k;
    int         found;
    int         errors;

    // Search through the model
    found  = 0;
    best_k = 0;
    for (int tries = 0; tries < 600 && !found; tries++) begin
      s = c.syndrome_of(c.random_error(1 + tries % 12));
      k = conv_iter(1, c, s);
      if (k == c.iters) found = 1;
      else if (k > best_k) begin
        best_k = k;
        best_s = s;
      end
    end
    if (!found) begin
      if (best_k < 1) begin
        sb.fail({"no syndrome converges after one or more iterations", what});
        return;
      end
      s = best_s;
      c.set_params(c.alpha, best_k, c.lambda);
      sb.bind_case(1, c);
    end
    measure("iteration_limit", c.iters);
    tbl.load(c, 1, errors);
    if (errors > 0) sb.fail({"table load refused", what});
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 1, OKAY);

    // Full D, then the cutoff on the pass and one cycle later
    send_d(c, s, delay_full(c));
    drain();
    send_cut(c, s, rel_check_pass(c, c.iters));
    drain();
    send_cut(c, s, rel_check_pass(c, c.iters) + 1);
    drain();
    if (sb.status_seen[0] != 2)
      sb.fail($sformatf("expected two converged packets, model gave %0d", sb.status_seen[0]));
  endtask

  // Two frames on which BP does not converge, the second gap cycles after the first is sent.
  task send_two_hard(lbo_tb_case c, int gap);
    send(make_frame(c, hard_syndrome(1, c)));
    cycles(gap);
    send(make_frame(c, hard_syndrome(1, c)));
  endtask

  task send_d(lbo_tb_case c, bit [255:0] s, int delay);
    lbo_tb_frame f;
    wr(REG_DELAY, delay, OKAY);
    f = make_frame(c, s);
    send(f);
  endtask

  task expect_count(string what, int seen, int expected);
    if (seen != expected) sb.fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endtask

  // Rejections for reasons 1 to 7
  function int frame_rejections();
    int count;
    count = 0;
    for (int r = 1; r <= 7; r++) count += sb.rejected[r];
    return count;
  endfunction

  task expect_time(string what, longint unsigned seen, longint unsigned aimed);
    if (seen != aimed) sb.fail($sformatf("%s at %0d, aimed at %0d", what, seen, aimed));
  endtask

  // Step to the time base to, taken in the cycle after the one with time base after
  task arm_step(longint unsigned after, longint unsigned to);
    sys.step_after = after;
    sys.step_to    = to;
    sys.step_armed = 1'b1;
  endtask

  task step_time(longint unsigned after, longint unsigned to);
    arm_step(after, to);
    while (sys.step_armed && !sb.watchdog_fired) cycles(1);
    cycles(1);
  endtask

  task wait_until(longint unsigned t);
    while (now() < t && !sb.watchdog_fired) cycles(1);
  endtask

  // BANK SWITCHES
  task write_switch_time(longint unsigned b);
    wr(REG_SWITCH_LO, b[31:0], OKAY);
    wr(REG_SWITCH_HI, b[63:32], OKAY);
  endtask

  // Sends a frame and notes the bank it must be bound to
  task send_bound(lbo_tb_frame f, int bank, ref lbo_tb_frame sent[$], ref int bound[$]);
    sent.push_back(f);
    bound.push_back(bank);
    send(f);
  endtask

  // Rounds that arm a switch, send a frame captured before B and one at B, both in flight
  // together, then one more on the new bank once the old bank's job has left. The kind picks
  // the frames (erase, soft, layered, or hard on any other).
  task switch_rounds(string kind, lbo_tb_case code[2], int rounds, int full,
                     ref lbo_tb_frame sent[$], ref int bound[$]);
    int from;
    int lead;
    int capture_lead;
    lead          = (kind == "soft") ? 400 : 300;
    capture_lead  = (kind == "soft") ? 20 : 12;
    switch_unlike = 0;
    from          = 1;
    for (int round = 0; round < rounds; round++) begin
      int              to;
      longint unsigned b;
      to = 1 - from;
      b  = now() + lead;
      arm_switch(b);
      if (kind == "soft") wait_until(b - 2 - frame_beats(code[from], sb.soft_on[from], 0));
      else wait_until(b - 2);
      send_bound(round_frame(kind, code[from], from, 0, b - capture_lead), from, sent, bound);
      wait_until(b + 1);
      send_bound(round_frame(kind, code[to], to, 1, b), to, sent, bound);
      wait_until(b - capture_lead + full + 80);
      send_bound(round_frame(kind, code[to], to, 2, 0), to, sent, bound);
      if (kind == "erase" || kind == "soft") begin
        wait_until(b + full + 4);
        expect_reg(REG_BANK_STATUS, 32'(to) | 32'h40, 32'h49);
      end
      drain();
      from = to;
    end
  endtask

  // Frame k of a round: 0 before B, 1 at B, 2 after the old bank's job has left
  function lbo_tb_frame round_frame(string kind, lbo_tb_case c, int bank, int k,
                                    longint unsigned capture);
    case (kind)
      "erase":
      return switch_frame(c, bank, (k == 1) ? c.syndrome_of(c.random_error(3)) :
                          hard_syndrome_map(bank, c, '0), capture);
      "soft": return soft_switch_frame(c, bank, k != 1, capture);
      "layered": return switch_frame(c, bank, layered_pick(bank, c, switch_unlike), capture);
      default: return switch_frame(c, bank, hard_syndrome(bank, c), capture);
    endcase
  endfunction

  // Every frame sent leaves once with the bank it was bound to, and none is rejected
  task check_bound(lbo_tb_frame sent[$], int bound[$]);
    foreach (sent[k]) begin
      expect_headers(sent[k], 1, $sformatf("switch frame %0d", k));
      if (sb.bank_of.exists(sent[k].job_id) && sb.bank_of[sent[k].job_id] != bound[k])
        sb.fail($sformatf("job %0d left with bank %0d, bound to %0d", sent[k].job_id,
                          sb.bank_of[sent[k].job_id], bound[k]));
    end
    expect_count("rejections", sb.rejected[3] + sb.rejected[5] + sb.rejected[6], 0);
  endtask

  // Background table writes into a bank until stopped.
  task background_tables(lbo_tb_case c, int bank, ref bit done);
    int errors;
    done = 0;
    while (!background_stop) begin
      tbl.load(c, bank, errors);
      if (errors > 0)
        sb.fail($sformatf("%0d table bursts refused in background writes to bank %0d", errors, bank
                ));
    end
    done = 1;
  endtask

  task tables_start(lbo_tb_case c, int bank);
    background_stop = 0;
    tables_done     = 0;
    fork
      background_tables(c, bank, tables_done);
    join_none
  endtask

  task tables_stop();
    background_stop = 1;
    wait (tables_done);
  endtask

  // Background register reads with backpressure until stopped.
  task background_reads(ref bit done);
    logic [31:0] data;
    logic [ 1:0] resp;
    done = 0;
    while (!background_stop) begin
      // A reset may cut the read short, which returns 3
      ctl.read(REG_ACCEPTED + 12'(4 * $urandom_range(20)), data, resp);
      if (resp != OKAY && resp != 2'd3) sb.fail($sformatf("background read: RRESP %0d", resp));
      cycles($urandom_range(50));
    end
    done = 1;
  endtask

  task test_smoke();
    lbo_tb_case         c;
    bit         [255:0] hard;
    bit         [255:0] odd;
    int                 full;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    full = delay_full(c);
    expect_reg(REG_ID, 32'h4C42_4F44);
    expect_reg(REG_BUILD, {16'(lbo_pkg::M_MAX), 16'(lbo_pkg::N_MAX)});
    hard = hard_syndrome(1, c);
    odd  = inconsistent_syndrome(c);

    // One frame per status, each alone in the block
    send_d(c, '0, full);
    drain();
    send_d(c, c.syndrome_of(c.random_error(1)), full);
    drain();
    send_d(c, hard, full);
    drain();
    send_cut(c, hard, rel_osd0(c) + 2);
    drain();
    send_cut(c, hard, rel_osd0(c) + 14);
    drain();
    send_cut(c, hard, 60);
    drain();
    if (odd != '0) begin
      send_d(c, odd, full);
      drain();
    end
    measure("delay_full", full);
    for (int s = 0; s < 6; s++)
      if (sb.status_seen[s] == 0) sb.fail($sformatf("smoke never reached status %0d", s));
  endtask

  task test_random();
    lbo_tb_case c;
    int         full;
    bit         tables_done;
    bit         reads_done;
    int         gaps        [8] = '{2048, 1500, 1000, 600, 300, 100, 20, 0};
    int         jobs;
    string      seed_case;
    // The seed picks the build's default code or the hypergraph product, unless a case is named
    seed_case = default_case();
    if (!$test$plusargs("CASE=") && $urandom_range(1) == 1) seed_case = "hgp";
    bring_up(seed_case, c, 3072);
    if (aborted) return;
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    ctl.delay_max    = 3;
    tbl.delay_max    = 3;
    tbl.beat_gap_max = 2;
    background_stop  = 0;
    fork
      background_tables(c, 0, tables_done);
      background_reads(reads_done);
    join_none
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 40;
    for (int k = 0; k < jobs; k++) begin
      lbo_tb_frame f;
      int          pick;
      pick = $urandom_range(99);
      if (pick < 70) f = make_frame(c, c.syndrome_of(c.random_error($urandom_range(1, 6))));
      else if (pick < 85) f = make_frame(c, c.random_syndrome());
      else if (pick < 95) f = make_frame(c, '0);
      else begin
        f = make_frame(c, c.random_syndrome());
        f.fault = lbo_tb_frame::TLAST_MISSING;
      end
      f.lag = $urandom_range(2, 40);
      f.beat_gap_max = $urandom_range(1);

      // A quarter of the frames run with a random D, so cutoffs land in every phase
      if ($urandom_range(3) == 0) wr(REG_DELAY, $urandom_range(20, full + 50), OKAY);
      else if ($urandom_range(3) == 0) wr(REG_DELAY, full, OKAY);
      send(f);
      cycles(gaps[($urandom_range(9)<8)?$urandom_range(5) : $urandom_range(7)]);
      if (k % 6 == 5) check_records();
      if (sb.watchdog_fired) break;
    end
    background_stop = 1;
    wait (tables_done && reads_done);
  endtask

  task test_reject_reasons();
    lbo_tb_case          c;
    lbo_tb_frame         f;
    lbo_tb_frame         first;
    bit          [255:0] hard;
    int                  full;
    load_case(1, default_case(), c);
    if (aborted) return;
    full = delay_full(c);
    hard = hard_syndrome(1, c);
    wr(REG_DELAY, full, OKAY);

    // 1 disabled, 2 bank invalid
    send(make_frame(c, hard));
    wr(REG_CTRL, 1, OKAY);
    send(make_frame(c, hard));
    wr(REG_CTRL, 0, OKAY);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 1, OKAY);
    cycles(20);

    // 3 framing
    f = make_frame(c, hard);
    f.fault = lbo_tb_frame::TLAST_ON_HEADER;
    send(f);
    f = make_frame(c, hard);
    f.fault = lbo_tb_frame::TLAST_MISSING;
    send(f);
    if (c.syndrome_beats() > 1) begin
      f = make_frame(c, hard);
      f.fault = lbo_tb_frame::TLAST_EARLY;
      send(f);
    end

    // 4 future, 6 late
    f = make_frame(c, hard);
    f.capture_fixed = 1;
    f.capture = now() + 100;
    send(f);
    f = make_frame(c, hard);
    f.capture_fixed = 1;
    f.capture = now() - full + 10;
    send(f);
    check_records();

    // 5 busy, with rejections between admitted jobs
    first = make_frame(c, hard);
    send(first);
    cycles(30);
    send(make_frame(c, hard));
    cycles(30);
    send(make_frame(c, hard));
    f = make_frame(c, hard);
    f.fault = lbo_tb_frame::TLAST_ON_HEADER;
    send(f);
    f = make_frame(c, hard);
    f.capture_fixed = 1;
    f.capture = now() + 5;
    send(f);
    drain();
    check_records();

    // 7 collision, second frame on the first one's capture time
    first = make_frame(c, hard);
    send(first);
    f = make_frame(c, hard);
    f.capture_fixed = 1;
    f.capture = first.capture;
    send(f);
    drain();
    // Error records past the 16 the FIFO holds are dropped and flagged
    check_records();
    wr(REG_CTRL, 0, OKAY);
    wr(REG_IRQ_ENABLE, 32'h10, OKAY);
    for (int k = 0; k < 18; k++) send(make_frame(c, hard));
    cycles(8);
    expect_reg(REG_ERR_STATUS, 32'h110);
    expect_reg(REG_IRQ_STATUS, 32'h10, 32'h10);
    if (sys.cb.irq !== 1'b1) sb.fail("interrupt low with ERR_OVF set and enabled");
    check_records();
    for (int k = 0; k < 2; k++) begin
      int              reason;
      int              job_id;
      longint unsigned t;
      if (!lbo_model_next_record(reason, job_id, t)) sb.fail("fewer records than frames");
    end
    wr(REG_ERR_POP, 32'h100, OKAY);
    expect_reg(REG_ERR_STATUS, 32'h0);
    wr(REG_IRQ_STATUS, 32'h10, OKAY);

    for (int r = 1; r <= 7; r++)
      if (sb.rejected[r] == 0) sb.fail($sformatf("no frame was rejected with reason %0d", r));
  endtask

  task test_overflow();
    lbo_tb_case  c;
    lbo_tb_frame f;
    int          full;
    int          nb;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    full = delay_full(c);
    nb   = c.correction_beats();
    wr(REG_DELAY, full, OKAY);
    wr(REG_IRQ_ENABLE, 32'h2, OKAY);

    // Header, first data beat, TLAST beat, then a clean packet
    for (int k = 0; k < 4; k++) begin
      longint unsigned r;
      f = make_frame(c, c.syndrome_of(c.random_error(2)));
      send(f);
      r = f.capture + full;
      case (k)
        0: sink.drop_at(r);
        1: sink.drop_at(r + 1);
        2: sink.drop_at(r + nb);
        default: ;
      endcase
      drain();
    end
    expect_count("overflowed packets", sb.overflows, 3);
    expect_count("packets the consumer discards", sb.damaged_seen, 3);
    expect_reg(REG_IRQ_STATUS, 32'h2, 32'h2);
    if (sys.cb.irq !== 1'b1) sb.fail("interrupt low with OVERFLOW set and enabled");
    wr(REG_IRQ_STATUS, 32'h2, OKAY);
    cycles(4);
    expect_reg(REG_IRQ_STATUS, 32'h0, 32'h2);
    if (sys.cb.irq !== 1'b0) sb.fail("interrupt still high after OVERFLOW was cleared");
    measure("overflows", sb.overflows);
  endtask

  task test_d_below_worst();
    lbo_tb_case         c;
    bit         [255:0] hard;
    int                 cut  [$];
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    hard = hard_syndrome(1, c);

    // R - T_L of 15 is late, 16 is the first admitted
    cut = '{
        7,
        8,
        9,
        12,
        40,
        rel_check_pass(c, 0),
        rel_check_pass(c, 0) + 1,
        2 + (2 * c.sched_len + 16),
        3 + (2 * c.sched_len + 16),
        rel_check_pass(c, c.iters / 2),
        rel_check_pass(c, c.iters) + 1,
        rel_osd0(c) - 1,
        rel_osd0(c),
        rel_osd0(c) + 1
    };
    foreach (cut[k]) begin
      send_cut(c, hard, cut[k]);
      drain();
    end
    send_cut(c, '0, 8);
    drain();
    expect_count("late rejections", sb.rejected[6], 1);
    measure("late_threshold_r_minus_tl", 16);
    measure("fallback_bp_hd", sb.status_seen[4]);
  endtask

  task test_zero_syndrome();
    lbo_tb_case c;
    int         cut[$];
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    cut = '{8, rel_check_pass(c, 0), rel_check_pass(c, 0) + 1};
    send_d(c, '0, delay_full(c));
    drain();
    foreach (cut[k]) begin
      send_cut(c, '0, cut[k]);
      drain();
    end
    send_d(c, '0, delay_full(c));
    cycles(20);
    send_d(c, '0, delay_full(c));
    drain();
  endtask

  task test_redundant_checks();
    lbo_tb_case         c;
    bit         [255:0] odd;
    int                 full;
    bring_up("qc32", c, 3072);
    if (aborted) return;
    full = delay_full(c);
    measure("rank", c.rank);
    measure("m", c.m);
    if (c.rank >= c.m) sb.fail($sformatf("case qc32 has full rank %0d", c.rank));
    wr(REG_DELAY, full, OKAY);
    for (int k = 0; k < 6; k++) begin
      send(make_frame(c, hard_syndrome(1, c)));
      drain();
    end
    for (int k = 0; k < 3; k++) begin
      odd = inconsistent_syndrome(c);
      if (odd == '0) sb.fail("no inconsistent syndrome found");
      send(make_frame(c, odd));
      drain();
    end
  endtask

  task test_flat_priors();
    lbo_tb_case c;
    int         full;
    bring_up("qc32_flat", c, 3072);
    if (aborted) return;
    for (int j = 1; j < c.n; j++)
      if (c.prior[j] != c.prior[0]) begin
        sb.fail("qc32_flat has unequal priors");
        break;
      end
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    for (int k = 0; k < 10; k++) begin
      send(make_frame(c, c.syndrome_of(c.random_error(1 + k))));
      drain();
    end
  endtask

  task test_last_iteration();
    lbo_tb_case c;
    load_case(1, default_case(), c, -1, -1, 0);
    if (aborted) return;
    converge_on_last_pass(c, "");
  endtask

  task test_lambda_above_k();
    lbo_tb_case c;
    int         full;
    bring_up("tiny", c, 3072, -1, 16);
    if (aborted) return;
    measure("k_nonpivot", c.n - c.rank);
    if (c.n - c.rank >= 16)
      sb.fail($sformatf("tiny has %0d non-pivot columns, not below lambda", c.n - c.rank));
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    for (int k = 0; k < 5; k++) begin
      send(make_frame(c, hard_syndrome(1, c)));
      drain();
    end
    send_cut(c, hard_syndrome(1, c), rel_osd0(c) + 13 + (c.n - c.rank + 7) / 8 + 3);
    drain();
  endtask

  // WEIGHT-2 PAIRS ON THE FIRST NON-PIVOT COLUMN
  // With lambda 16 and more than 16 non-pivot columns, each job carries an error whose
  // non-pivot part is u[0] and one other of u[1] to u[15], found from the model's posteriors
  // and the testbench's own elimination, so the pair (u[0], u[j]) rebuilds it.
  task test_pair_first_column();
    lbo_tb_case c;
    int         jobs;
    bring_up(default_case(), c, 3072, -1, 16);
    if (aborted) return;
    if (c.n - c.rank <= 16)
      sb.fail($sformatf("%0d non-pivot columns, not above lambda", c.n - c.rank));
    wr(REG_DELAY, delay_full(c), OKAY);
    jobs = 0;
    for (int tries = 0; tries < 8000 && jobs < 8; tries++) begin
      bit [4095:0] e;
      bit [ 255:0] s;
      bit [4095:0] hd;
      bit [40959:0] post_bits;
      int          post[4096];
      bit [4095:0] e0;
      int          r;
      int          hits      [$];
      e = c.random_error($urandom_range(2, 5));
      s = c.syndrome_of(e);
      if (s == '0 || conv_iter(1, c, s) >= 0) continue;
      void'(lbo_model_bp_trace(1, s, c.iters, hd, post_bits));
      for (int j = 0; j < 4096; j++) post[j] = (j < c.n) ? int'(signed'(post_bits[10*j+:10])) : 0;
      if (!c.osd0(post, s, e0, r)) continue;
      foreach (c.nonpivot[k]) if (e[c.nonpivot[k]]) hits.push_back(k);
      if (hits.size() != 2 || hits[0] != 0 || hits[1] >= 16) continue;
      $display("PAIR u[0] = %0d, u[%0d] = %0d", c.nonpivot[0], hits[1], c.nonpivot[hits[1]]);
      send(make_frame(c, s));
      drain();
      jobs++;
    end
    measure("jobs", jobs);
    if (jobs < 8) sb.fail($sformatf("%0d errors found on a pair with u[0]", jobs));
  endtask

  task test_close_jobs();
    lbo_tb_case c;
    int         full;
    int         spacing[3] = '{40, 300, 8};
    bring_up_full(c, full);
    if (aborted) return;
    foreach (spacing[k]) begin
      send_two_hard(c, spacing[k]);
      drain();
    end
    measure("close_pair_status2", sb.status_seen[2]);
    measure("close_pair_status3", sb.status_seen[3]);
    measure("close_pair_status4", sb.status_seen[4]);
  endtask

  task test_cutoff_race();
    lbo_tb_case         c;
    bit         [255:0] hard;
    bit         [255:0] conv;
    int                 conv_k;
    int                 events [$];
    string              labels [$];
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    hard   = hard_syndrome(1, c);
    conv_k = -1;
    for (int tries = 0; tries < 400 && conv_k < 1; tries++) begin
      conv   = c.syndrome_of(c.random_error(1 + tries % 6));
      conv_k = conv_iter(1, c, conv);
    end
    if (conv_k < 1) sb.fail("no syndrome converges after one or more iterations");

    // Cutoff one cycle before, on and after each event
    events = '{
        rel_check_pass(c, conv_k),
        rel_check_pass(c, c.iters) + 1,
        rel_osd0(c),
        rel_osd0(c) + 13,
        rel_complete(c)
    };
    labels = '{"convergence", "handover", "osd0", "first_merge", "engine_finish"};
    foreach (events[e]) begin
      for (int d = -1; d <= 1; d++) begin
        send_cut(c, (e == 0) ? conv : hard, events[e] + d);
        drain();
      end
      measure({labels[e], "_cycle"}, events[e]);
    end

    // Cutoff of the first job on its handover, while a second waits for the BP engine
    send_cut(c, hard, rel_check_pass(c, c.iters) + 1);
    wr(REG_DELAY, delay_full(c), OKAY);
    send(make_frame(c, hard_syndrome(1, c)));
    drain();
  endtask

  task test_time_step();
    lbo_tb_case      c;
    lbo_tb_frame     f;
    int              full;
    longint unsigned t;
    longint unsigned r;
    bring_up_full(c, full);
    if (aborted) return;

    // Forward step with two jobs in flight
    send_two_hard(c, 30);
    cycles(100);
    t = now();
    step_time(t + 5, t + 100_000);
    drain();
    check_records();

    // Backward step after one header was sent, with the next job in flight
    send_cut_at(c, hard_syndrome(1, c), 100, r);
    f = make_frame(c, hard_syndrome(1, c));
    wr(REG_DELAY, full, OKAY);
    send(f);
    wait_until(r + 2);
    t = now();
    step_time(t + 2, t - 50_000);
    drain();
    check_records();

    // Step in the cycle after a header, during its packet
    f = make_frame(c, hard_syndrome(1, c));
    send(f);
    wait_until(f.capture + full - 10);
    step_time(f.capture + full, f.capture + full + 7);
    drain();

    // Normal work in the new time base
    send(make_frame(c, hard_syndrome(1, c)));
    drain();
    measure("time_steps", sb.time_steps);
  endtask

  task test_sw_flush();
    lbo_tb_case      c;
    lbo_tb_frame     f;
    int              full;
    longint unsigned r;
    bring_up_full(c, full);
    if (aborted) return;

    // Two jobs in flight
    send_two_hard(c, 50);
    cycles(200);
    wr(REG_CTRL, 32'h3, OKAY);
    drain();
    check_records();

    // One job released and in its check, one in flight
    send_cut_at(c, hard_syndrome(1, c), 60, r);
    wr(REG_DELAY, full, OKAY);
    f = make_frame(c, hard_syndrome(1, c));
    send(f);
    wait_until(r + 2);
    wr(REG_CTRL, 32'h3, OKAY);
    drain();

    // Flush with nothing in flight, then normal work
    wr(REG_CTRL, 32'h3, OKAY);
    expect_reg(REG_CTRL, 32'h1);
    send(make_frame(c, hard_syndrome(1, c)));
    drain();
    expect_reg(REG_IRQ_STATUS, 32'h80, 32'h80);
    measure("flushed", sb.flushed);
  endtask

  task test_bank_switch();
    lbo_tb_case             c1;
    lbo_tb_case             c0;
    lbo_tb_frame            f;
    int                     full;
    longint unsigned        b;
    bit              [63:0] word [$];
    logic            [ 1:0] resp;
    bring_up_two_banks(c1, c0, full);
    if (aborted) return;

    // Arm refused with the boundary not later than now
    b = now();
    write_switch_time(b);
    wr(REG_SWITCH_ARM, 1, SLVERR);

    // Arm with a job in flight on bank 1
    send(make_frame(c1, hard_syndrome(1, c1)));
    b = now() + full + 200;
    arm_switch(b);
    wr(REG_SWITCH_ARM, 1, SLVERR);
    wr(REG_DELAY, full, SLVERR);
    expect_reg(REG_BANK_STATUS, 32'h8, 32'h8);

    // Both banks locked while pending
    word = '{c0.tbl_word[0]};
    tbl.burst(table_addr(0, 0), word, resp);
    if (resp != SLVERR) sb.fail($sformatf("table write to bank 0 while pending: BRESP %0d", resp));
    tbl.burst(table_addr(1, 0), word, resp);
    if (resp != SLVERR) sb.fail($sformatf("table write to active bank 1: BRESP %0d", resp));

    // Just before and at the boundary
    wait_until(b - 2);
    f = make_frame(c1, hard_syndrome(1, c1));
    f.capture_fixed = 1;
    f.capture = b - 4;
    send(f);
    wait_until(b + 2);
    f = make_frame(c0, hard_syndrome(0, c0));
    f.capture_fixed = 1;
    f.capture = b;
    send(f);
    wait_until(b + full + 4);
    expect_reg(REG_BANK_STATUS, 32'h40, 32'h49);
    expect_reg(REG_FLOOR_LO, b[31:0]);
    expect_reg(REG_FLOOR_HI, b[63:32]);
    expect_reg(REG_IRQ_STATUS, 32'h20, 32'h20);

    // A frame captured before B is late at the floor
    drain();
    f = make_frame(c0, hard_syndrome(0, c0));
    f.capture_fixed = 1;
    f.capture = b - 1;
    send(f);
    drain();

    // Arm refused with the inactive bank not valid
    wr(REG_BANK_CTRL, 32'h8, OKAY);
    b = now() + 1000;
    write_switch_time(b);
    wr(REG_SWITCH_ARM, 1, SLVERR);
    send(make_frame(c0, hard_syndrome(0, c0)));
    drain();
    expect_count("late rejections at the floor", sb.rejected[6], 1);
  endtask

  // A time step while a switch is pending: before B it cancels the switch,
  // after B it completes it, and either way the floor is cleared.
  task test_switch_step();
    lbo_tb_case      c1;
    lbo_tb_case      c0;
    int              full;
    longint unsigned b;
    longint unsigned t;
    bring_up_two_banks(c1, c0, full);
    if (aborted) return;

    // Step before B with a job in flight cancels the switch
    send(make_frame(c1, hard_syndrome(1, c1)));
    b = now() + 5000;
    arm_switch(b);
    cycles(40);
    t = now();
    step_time(t + 3, t + 200_000);
    drain();
    check_records();
    expect_reg(REG_BANK_STATUS, 32'h1, 32'h49);
    expect_reg(REG_IRQ_STATUS, 32'h48, 32'h68);
    wr(REG_IRQ_STATUS, 32'hff, OKAY);
    send(make_frame(c1, hard_syndrome(1, c1)));
    drain();

    // Step after B, before the retire time, completes it
    b = now() + 300;
    arm_switch(b);
    wait_until(b + 20);
    expect_reg(REG_BANK_STATUS, 32'h8, 32'h9);
    t = now();
    step_time(t + 3, t - 30_000);
    cycles(4);
    expect_reg(REG_BANK_STATUS, 32'h0, 32'h49);
    expect_reg(REG_IRQ_STATUS, 32'h28, 32'h68);
    send(make_frame(c0, hard_syndrome(0, c0)));
    drain();
    check_records();
    measure("time_steps", sb.time_steps);
  endtask

  task test_table_errors();
    lbo_tb_case        c;
    lbo_tb_case        c0;
    bit         [63:0] words     [$];
    bit         [63:0] junk      [$];
    bit         [63:0] param;
    logic       [ 1:0] resp;
    int                full;
    int                prior_end;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    load_case(0, default_case(), c0);
    if (aborted) return;
    full = delay_full(c);
    tbl.delay_max = 2;
    tbl.beat_gap_max = 2;
    junk = '{
        64'hffff_ffff_ffff_ffff,
        64'h8080_8080_8080_8080,
        64'h7f7f_7f7f_7f7f_7f7f,
        64'h0123_4567_89ab_cdef,
        64'hffff_0000_ffff_0000,
        64'h5555_aaaa_5555_aaaa,
        64'h8000_0000_0000_0001,
        64'hdead_beef_dead_beef
    };

    // Bursts that are refused whole
    words = junk[0:1];
    tbl.burst(table_addr(0, lbo_pkg::TBL_PRIOR_BASE), words, resp, 2'd0);
    expect_count("BRESP of a FIXED burst", resp, SLVERR);
    tbl.burst(table_addr(0, lbo_pkg::TBL_PRIOR_BASE), words, resp, 2'd1, 3'd2);
    expect_count("BRESP of a 32-bit beat size", resp, SLVERR);
    words = junk;
    tbl.burst(table_addr(0, lbo_pkg::TBL_ADJ_BASE + 'h20), words, resp);
    expect_count("BRESP of an ADJ burst off a unit boundary", resp, SLVERR);
    words = junk[0:3];
    tbl.burst(table_addr(0, lbo_pkg::TBL_ADJ_BASE), words, resp);
    expect_count("BRESP of a partial ADJ unit", resp, SLVERR);
    prior_end = lbo_pkg::TBL_PRIOR_BASE + 8 * lbo_pkg::PRIOR_WORDS;
    words = junk[0:1];
    tbl.burst(table_addr(0, prior_end - 8), words, resp);
    expect_count("BRESP of a burst past the PRIOR table", resp, SLVERR);
    tbl.burst(table_addr(2, lbo_pkg::TBL_PRIOR_BASE), words, resp);
    expect_count("BRESP with an address bit above the bank bit set", resp, SLVERR);
    param = c0.tbl_word[0];
    param[12:0] = '0;
    words = '{param};
    tbl.burst(table_addr(0, 0), words, resp);
    expect_count("BRESP of a PARAM word with N of 0", resp, SLVERR);
    param = c0.tbl_word[0];
    param[53:48] = 6'd33;
    words = '{param};
    tbl.burst(table_addr(0, 0), words, resp);
    expect_count("BRESP of a PARAM word with 33 iterations", resp, SLVERR);

    // A bad strobe drops only its own unit, so the first PRIOR word goes in unchanged
    words = '{c0.tbl_word[1], junk[0]};
    tbl.burst(table_addr(0, lbo_pkg::TBL_PRIOR_BASE), words, resp, 2'd1, 3'd3, 1);
    expect_count("BRESP of a burst with a partial strobe", resp, SLVERR);

    // Decode on bank 0, which must still hold the case as loaded
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    wr(REG_CTRL, 0, OKAY);
    wr(REG_BANK_CTRL, 32'h10, OKAY);
    wr(REG_DELAY, full, OKAY);
    wr(REG_CTRL, 1, OKAY);
    for (int k = 0; k < 6; k++) begin
      send(make_frame(c0, c0.syndrome_of(c0.random_error(1 + k))));
      drain();
    end
  endtask

  task test_reset_midtraffic();
    lbo_tb_case         c;
    lbo_tb_frame        f;
    bit                 tables_done;
    bit                 reads_done;
    logic        [ 1:0] resp_w;
    logic        [ 1:0] resp_t;
    logic        [ 1:0] resp_r;
    logic        [31:0] data;
    bit          [63:0] word        [$];
    int                 full;
    bring_up_full(c, full);
    if (aborted) return;

    // Traffic on every port
    ctl.delay_max   = 2;
    background_stop = 0;
    fork
      background_tables(c, 0, tables_done);
      background_reads(reads_done);
    join_none
    send(make_frame(c, hard_syndrome(1, c)));
    cycles(60);
    send(make_frame(c, hard_syndrome(1, c)), 0);
    cycles(2);
    background_stop = 1;
    sys.rst_n <= 1'b0;
    cycles(6);
    wait (tables_done && reads_done && src.pending == 0);
    cycles(2);

    // An access on every port in the first cycle after reset
    ctl.delay_max    = 0;
    tbl.delay_max    = 0;
    tbl.beat_gap_max = 0;
    word = '{c.tbl_word[0]};
    f = make_frame(c, hard_syndrome(1, c));
    f.at_once = 1;
    sys.rst_n <= 1'b1;
    fork
      ctl.write(REG_IRQ_ENABLE, 32'hff, resp_w, 1);
      ctl.read(REG_ID, data, resp_r, 1);
      tbl.burst(table_addr(1, 0), word, resp_t);
      src.drive(f);
    join
    check_first_takes("offered in the first cycle after reset");
    if (resp_w != OKAY) sb.fail($sformatf("first write after reset: BRESP %0d", resp_w));
    if (resp_r != OKAY || data != 32'h4C42_4F44)
      sb.fail($sformatf("first read after reset: %h RRESP %0d", data, resp_r));
    if (resp_t != OKAY) sb.fail($sformatf("first table write after reset: BRESP %0d", resp_t));
    expect_reg(REG_IRQ_ENABLE, 32'hff);
    expect_reg(REG_DELAY, 32'd3072);
    expect_reg(REG_CTRL, 32'h0);
    expect_reg(REG_BANK_STATUS, 32'h0, 32'h4f);
    check_records();

    // Tables survive reset, so bank 1 is marked valid again without a reload
    enable_bank1(full);
    for (int k = 0; k < 3; k++) begin
      send(make_frame(c, hard_syndrome(1, c)));
      cycles(400);
    end
  endtask

  // Every port is taken in the second cycle after reset. The table port's W channel may wait
  // for its AW.
  task check_first_takes(string what);
    string port[6] = '{"syndrome", "control AW", "control W", "control AR", "table AW", "table W"};
    for (int p = 0; p < 6; p++) begin
      bit ok;
      ok = (p == 5) ? sys.first_take[p] >= 2 : sys.first_take[p] == 2;
      if (!ok)
        sb.fail($sformatf("%s taken in cycle %0d after reset, %s", port[p], sys.first_take[p], what
                ));
    end
    measure("first_take_syndrome", sys.first_take[0]);
    measure("first_take_control_aw", sys.first_take[1]);
    measure("first_take_table_aw", sys.first_take[4]);
  endtask

  // STEPS AROUND A COMMITTED RELEASE
  // Job A is released early with its own D while job B holds the other slot with a full D.
  // The step is keyed on the time base of the cycle before it.
  task step_pair(lbo_tb_case c, int full, output lbo_tb_frame a, output lbo_tb_frame b,
                 output longint unsigned r);
    int delay;
    delay = delay_for_cutoff(c, 120);
    wr(REG_DELAY, delay, OKAY);
    a = make_frame(c, hard_syndrome(1, c));
    send(a);
    r = a.capture + delay;
    wr(REG_DELAY, full, OKAY);
    b = make_frame(c, hard_syndrome(1, c));
    send(b);
  endtask

  // Reads back every record and checks each against the model, then against the list given.
  task expect_records(logic [83:0] expected[$], string what);
    records.delete();
    check_records();
    if (records.size() != expected.size())
      sb.fail($sformatf("%s: %0d records, expected %0d", what, records.size(), expected.size()));
    foreach (expected[k]) begin
      if (k >= records.size()) break;
      if (records[k] != expected[k])
        sb.fail($sformatf(
                "%s: record %0d is reason %0d job %0d time %0d, expected reason %0d job %0d time %0d",
                what,
                k,
                records[k][83:80],
                records[k][79:64],
                records[k][63:0],
                expected[k][83:80],
                expected[k][79:64],
                expected[k][63:0]
                ));
    end
  endtask

  function logic [83:0] record_of(int reason, lbo_tb_frame f, longint unsigned t);
    return {4'(reason), 16'(f.job_id), 64'(t)};
  endfunction

  // A job either leaves once or has one record, never both.
  task expect_headers(lbo_tb_frame f, int count, string what);
    int seen;
    seen = sb.headers_of.exists(16'(f.job_id)) ? sb.headers_of[16'(f.job_id)] : 0;
    if (seen != count)
      sb.fail($sformatf("%s: job %0d has %0d headers, expected %0d", what, f.job_id, seen, count));
  endtask

  // Normal work on the new time base after a step
  task after_step(lbo_tb_case c, int full);
    lbo_tb_frame f;
    wr(REG_DELAY, full, OKAY);
    f = make_frame(c, c.syndrome_of(c.random_error(2)));
    send(f);
    drain();
    expect_headers(f, 1, "after the step");
  endtask

  // Step in the cycle before the header, forward and back, and a step that lands on R - 1.
  // The flush cycle after the step has no expected time, so neither job is sent.
  task test_step_before_release();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    int              full;
    longint unsigned r;
    longint unsigned after [3];
    longint signed   jump  [3] = '{40_000, -30_000, 0};
    longint unsigned to;
    string           label;
    logic     [83:0] want  [$];
    bring_up_full(c, full);
    if (aborted) return;

    // The label and the expected records are plain locals, because Verilator's
    // coroutines free an element of a local string array, or a pattern passed to
    // a task that waits, a second time.
    for (int k = 0; k < 3; k++) begin
      case (k)
        0: label = "forward step before R";
        1: label = "backward step before R";
        default: label = "step onto R - 1";
      endcase
      step_pair(c, full, a, b, r);
      if (k < 2) begin
        after[k] = r - 2;
        to = r - 1 + jump[k];
      end else begin
        after[k] = r - 40;
        to = r - 1;
      end
      step_time(after[k], to);
      drain();
      want = '{record_of(8, a, to), record_of(8, b, to)};
      expect_records(want, label);
      expect_headers(a, 0, label);
      expect_headers(b, 0, label);
      after_step(c, full);
    end
    measure("steps", sb.time_steps);
  endtask

  // Step in the header's cycle: the header was committed a cycle earlier and the packet and
  // check complete. The other job is flushed.
  task test_step_at_release();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    int              full;
    longint unsigned r;
    longint signed   jump[2] = '{25_000, -25_000};
    bring_up_full(c, full);
    if (aborted) return;
    foreach (jump[k]) begin
      step_pair(c, full, a, b, r);
      step_time(r - 1, r + jump[k]);
      drain();
      expect_records('{record_of(8, b, r + jump[k])}, "step in the header's cycle");
      expect_headers(a, 1, "step in the header's cycle");
      expect_headers(b, 0, "step in the header's cycle");
      after_step(c, full);
    end
    measure("he_fallback", sb.he_fallback);
  endtask

  // Step on each data beat of the packet
  task test_step_mid_packet();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    int              full;
    longint unsigned r;
    bring_up_full(c, full);
    if (aborted) return;
    for (int beat = 1; beat <= c.correction_beats(); beat++) begin
      longint unsigned to;
      step_pair(c, full, a, b, r);
      to = (beat % 2 == 1) ? r + 60_000 : r - 60_000;
      step_time(r + beat - 1, to);
      drain();
      expect_records('{record_of(8, b, to)}, $sformatf("step on data beat %0d", beat));
      expect_headers(a, 1, "step on a data beat");
      expect_headers(b, 0, "step on a data beat");
      after_step(c, full);
    end
    measure("data_beats", c.correction_beats());
  endtask

  // Step in the cycle before, in and after the cutoff. The job is cut off, then flushed in the
  // next cycle.
  task test_step_at_cutoff();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    int              full;
    longint unsigned r;
    bring_up_full(c, full);
    if (aborted) return;
    for (int d = -1; d <= 1; d++) begin
      longint unsigned to;
      step_pair(c, full, a, b, r);
      to = r + 100_000;
      step_time(r - 9 + longint'(d), to);
      drain();
      expect_records('{record_of(8, a, to), record_of(8, b, to)},
                     $sformatf("step at cutoff %0d", d));
      expect_headers(a, 0, "step at the cutoff");
      expect_headers(b, 0, "step at the cutoff");
      after_step(c, full);
    end
  endtask

  // Frames decided two cycles before the step (admitted in the step cycle, then flushed), in
  // the cycle before it (late) and in the step cycle (decided on the new time base).
  task test_step_late_window();
    lbo_tb_case      c;
    lbo_tb_frame     f;
    int              full;
    int              lead;
    longint unsigned sent_at;
    longint unsigned decision;
    logic     [83:0] none     [$];
    bring_up_full(c, full);
    if (aborted) return;
    f = make_frame(c, hard_syndrome(1, c));
    sent_at = now();
    send(f);
    lead = int'(f.t_last - sent_at);
    drain();
    for (int offset = -2; offset <= 0; offset++) begin
      f = make_frame(c, hard_syndrome(1, c));
      decision = now() + 40;
      arm_step(decision - 1 - longint'(offset), decision + 100 - longint'(offset));
      send_decided_at(f, decision, lead);
      if (f.t_last != ((offset == 0) ? sys.step_to : decision))
        sb.fail($sformatf("decision beat at %0d, aimed at %0d", f.t_last, decision));
      drain();
      case (offset)
        -2: expect_records('{record_of(8, f, sys.step_to)}, "admitted in the step cycle");
        -1: expect_records('{record_of(6, f, decision)}, "decided in the cycle before the step");
        default: expect_records(none, "decided in the step cycle");
      endcase
      expect_headers(f, (offset == 0) ? 1 : 0, "late window");
    end
  endtask

  // Software flushes whose flush cycle is the cycle before A's header, its header cycle and
  // the cycle after. A header in the flush cycle was committed a cycle earlier.
  task test_flush_at_release();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    int              full;
    longint unsigned r;
    logic     [ 1:0] resp;
    bring_up_full(c, full);
    if (aborted) return;
    for (int d = -1; d <= 1; d++) begin
      longint unsigned flushed_before;
      step_pair(c, full, a, b, r);

      // The write is offered in the cycle before the flush cycle and taken at once
      wait_until(r + longint'(d) - 2);
      ctl.write(REG_CTRL, 32'h3, resp, 1);
      expect_time("flush cycle", sb.last_flush_cycle_time, r + longint'(d));
      drain();
      if (d < 0) begin
        expect_records('{record_of(9, a, r - 2), record_of(9, b, r - 2)}, "flush before R");
        expect_headers(a, 0, "flush before R");
      end else begin
        expect_records('{record_of(9, b, r + longint'(d) - 1)}, "flush on or after R");
        expect_headers(a, 1, "flush on or after R");
      end
      expect_headers(b, 0, "software flush");
      after_step(c, full);
    end
  endtask

  // ARM AGAINST THE EXPECTED TIME
  // An arm is applied in the cycle before its response rises. A first arm, refused, offered in
  // a known cycle gives the lag from offer to that cycle, and each arm is then offered so that it is
  // applied where the test wants it. B equal to the expected time of the applying cycle is
  // refused and one later is taken. An arm applied in a step cycle or in its flush cycle is
  // refused.
  task test_arm_expected_time();
    lbo_tb_case      c1;
    lbo_tb_case      c0;
    int              full;
    int              lag;
    longint unsigned offer;
    longint unsigned b;
    logic     [ 1:0] resp;
    bring_up_two_banks(c1, c0, full);
    if (aborted) return;
    measure_arm_lag(lag);
    measure("offer_to_apply_cycles", lag);

    for (int k = 0; k < 2; k++) begin
      offer = now() + 60;
      b = offer + longint'(lag + k);
      write_switch_time(b);
      wait_until(offer - 1);
      ctl.write(REG_SWITCH_ARM, 1, resp, 1);
      cycles(1);
      expect_time("arm applied", sb.last_write_time, offer + longint'(lag));
      expect_count($sformatf("BRESP of an arm with B %0d after the expected time", k), resp,
                   (k == 0) ? SLVERR : OKAY);
    end
    wait_until(b + full + 4);
    expect_reg(REG_BANK_STATUS, 32'h40, 32'h49);

    // Arms applied in a step cycle and in the flush cycle after it
    for (int k = 0; k < 2; k++) begin
      b = now() + 5000;
      write_switch_time(b);
      offer = now() + 60;
      arm_step(offer + longint'(lag) - 2 + longint'(k), offer + longint'(lag) + 1000);
      wait_until(offer - 1);
      ctl.write(REG_SWITCH_ARM, 1, resp, 1);
      expect_count((k == 0) ? "BRESP of an arm in the flush cycle of a step" :
                   "BRESP of an arm in a step cycle", resp, SLVERR);
      expect_reg(REG_BANK_STATUS, 32'h0, 32'h8);
    end

    // The cycle after the flush cycle has an expected time again
    offer = now() + 60;
    wait_until(offer - 1);
    ctl.write(REG_SWITCH_ARM, 1, resp, 1);
    expect_count("BRESP of an arm after the flush cycle", resp, OKAY);
    measure("time_steps", sb.time_steps);
  endtask

  // RESET DURING A PACKET
  // The first reset cycle falls on each beat of a packet in turn. That beat is presented, and
  // nothing follows it.
  task test_reset_mid_packet();
    lbo_tb_case      c;
    lbo_tb_frame     f;
    int              full;
    longint unsigned r;
    bring_up_full(c, full);
    if (aborted) return;
    for (int beat = 0; beat <= c.correction_beats(); beat++) begin
      f = make_frame(c, hard_syndrome(1, c));
      send(f);
      r = f.capture + full;
      wait_until(r + longint'(beat) - 1);
      sys.rst_n <= 1'b0;
      cycles(1);
      if (!(sb.vif.cb.cor_tvalid && sb.vif.cb.cor_tuser == lbo_pkg::BEAT_IDX_W'(beat)))
        sb.fail($sformatf("beat %0d not presented in the first reset cycle", beat));
      for (int k = 0; k < 4; k++) begin
        cycles(1);
        if (sb.vif.cb.cor_tvalid) sb.fail($sformatf("a beat follows beat %0d into reset", beat));
      end
      sys.rst_n <= 1'b1;
      cycles(2);
      enable_bank1(full);
    end
    decode_one(c, "after the resets");
  endtask

  // RESET WITH TRANSFERS HELD
  // Every port is offered a transfer in the first cycle of reset and holds it through reset.
  // What the handshakes of that cycle start is cleared with no response, and the held
  // transfers are taken again in the second cycle after reset.
  task test_reset_held();
    lbo_tb_case         c;
    int                 full;
    logic        [31:0] data;
    logic        [ 1:0] resp_w;
    logic        [ 1:0] resp_r;
    logic        [ 1:0] resp_t;
    int                 responses[3];
    lbo_tb_frame        f;
    bring_up_full(c, full);
    if (aborted) return;
    cycles(10);
    f = make_frame(c, hard_syndrome(1, c));
    f.capture = now() - 3;

    src.vif.cb.tvalid  <= 1'b1;
    src.vif.cb.tdata   <= f.capture;
    src.vif.cb.tuser   <= f.header_user();
    src.vif.cb.tlast   <= 1'b0;
    ctl.vif.cb.awvalid <= 1'b1;
    ctl.vif.cb.awaddr  <= REG_IRQ_ENABLE;
    ctl.vif.cb.wvalid  <= 1'b1;
    ctl.vif.cb.wdata   <= 32'h81;
    ctl.vif.cb.wstrb   <= 4'hf;
    ctl.vif.cb.bready  <= 1'b1;
    ctl.vif.cb.arvalid <= 1'b1;
    ctl.vif.cb.araddr  <= REG_ID;
    ctl.vif.cb.rready  <= 1'b1;
    tbl.vif.cb.awvalid <= 1'b1;
    tbl.vif.cb.awid    <= 4'd5;
    tbl.vif.cb.awaddr  <= table_addr(1, 0);
    tbl.vif.cb.awlen   <= 8'd0;
    tbl.vif.cb.awsize  <= 3'd3;
    tbl.vif.cb.awburst <= 2'd1;
    tbl.vif.cb.wvalid  <= 1'b1;
    tbl.vif.cb.wdata   <= c.tbl_word[0];
    tbl.vif.cb.wstrb   <= 8'hff;
    tbl.vif.cb.wlast   <= 1'b1;
    tbl.vif.cb.bready  <= 1'b1;
    sys.rst_n <= 1'b0;
    cycles(5);
    sys.rst_n <= 1'b1;

    // Each valid falls after its handshake; responses are counted for a while after
    responses = '{0, 0, 0};
    for (int k = 0; k < 40; k++) begin
      cycles(1);
      if (src.vif.cb.tready) src.vif.cb.tvalid <= 1'b0;
      if (ctl.vif.cb.awready) ctl.vif.cb.awvalid <= 1'b0;
      if (ctl.vif.cb.wready) ctl.vif.cb.wvalid <= 1'b0;
      if (ctl.vif.cb.arready) ctl.vif.cb.arvalid <= 1'b0;
      if (tbl.vif.cb.awready) tbl.vif.cb.awvalid <= 1'b0;
      if (tbl.vif.cb.wready) begin
        tbl.vif.cb.wvalid <= 1'b0;
        tbl.vif.cb.wlast  <= 1'b0;
      end
      if (ctl.vif.cb.bvalid) begin
        responses[0]++;
        resp_w = ctl.vif.cb.bresp;
      end
      if (ctl.vif.cb.rvalid) begin
        responses[1]++;
        resp_r = ctl.vif.cb.rresp;
        data   = ctl.vif.cb.rdata;
      end
      if (tbl.vif.cb.bvalid) begin
        responses[2]++;
        resp_t = tbl.vif.cb.bresp;
      end
    end
    ctl.idle();
    tbl.idle();

    // Syndrome beats of the frame whose header was taken after reset
    for (int k = 1; k <= c.syndrome_beats(); k++) begin
      bit ok;
      src.beat(f.syndrome[64*(k-1)+:64], 16'h0, k == c.syndrome_beats(), ok);
    end
    src.idle();

    if (!sys.reset_take[0]) sb.fail("syndrome TREADY low in the first cycle of reset");
    measure("handshakes_in_first_reset_cycle", $countones(sys.reset_take));
    check_first_takes("held through reset");
    expect_count("control write responses", responses[0], 1);
    expect_count("control read responses", responses[1], 1);
    expect_count("table write responses", responses[2], 1);
    if (resp_w != OKAY) sb.fail($sformatf("held write: BRESP %0d", resp_w));
    if (resp_r != OKAY || data != 32'h4C42_4F44)
      sb.fail($sformatf("held read: %h RRESP %0d", data, resp_r));
    if (resp_t != OKAY) sb.fail($sformatf("held table write: BRESP %0d", resp_t));
    expect_reg(REG_IRQ_ENABLE, 32'h81);
    expect_reg(REG_CTRL, 32'h0);
    cycles(10);
    check_records();

    // The block decodes again once enabled
    wr(REG_IRQ_ENABLE, 32'h0, OKAY);
    enable_bank1(full);
    decode_one(c, "after reset");
  endtask

  task test_smaller_code();
    lbo_tb_case c;
    int         full;
    bring_up("tiny", c, 3072);
    if (aborted) return;
    measure("n", c.n);
    measure("m", c.m);
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    for (int k = 0; k < 8; k++) begin
      send(make_frame(
           c, (k % 3 == 0) ? c.random_syndrome() : c.syndrome_of(c.random_error(1 + k % 4))));
      drain();
    end
    send_cut(c, hard_syndrome(1, c), rel_osd0(c) + 13);
    drain();
  endtask

  task test_full_latency();
    lbo_tb_case         c;
    bit         [255:0] hard;
    int                 last_merge;
    if (not_full_build("full_latency")) return;
    bring_up("qc256", c, 3072);
    if (aborted) return;
    if (c.iters != 32 || c.lambda != 16) sb.fail("qc256 is not set to 32 iterations and lambda 16");
    hard = hard_syndrome(1, c);
    last_merge = rel_complete(c);

    last_merge_frames(c, hard, last_merge, 3072);
    measure("schedule_length", c.sched_len);
    measure("nonpivot_columns", c.n - c.rank);
    measure("last_beat_to_ready_cycles", last_merge);
    measure("min_r_minus_tl_complete", last_merge + 9);
    if (last_merge + 9 > 3072 - 4 - c.syndrome_beats())
      sb.fail($sformatf("worst-case latency %0d does not fit D = 3072", last_merge + 9));
  endtask

  // One frame every 2,048 cycles on bank 1, with table writes into bank 0 throughout, and
  // no rejection. With with_map set each frame carries a random erasure map.
  task frames_at_rate(lbo_tb_case c, bit with_map, output int jobs, input bit with_soft = 0);
    tbl.delay_max    = 2;
    tbl.beat_gap_max = 1;
    tables_start(c, 0);
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 6;
    for (int k = 0; k < jobs; k++) begin
      lbo_tb_frame             f;
      longint unsigned         start;
      bit              [4095:0] map;
      start = now();
      if (with_soft) begin
        map = with_map ? c.random_error($urandom_range(1, c.n / 4)) : '0;
        f   = soft_frame(c, hard_soft(1, c, map));
        if (with_map) f = add_map(f, c, map);
      end else if (with_map) begin
        map = c.random_error($urandom_range(1, c.n / 4));
        f   = map_frame(c, hard_syndrome_map(1, c, map), map);
      end else begin
        f = make_frame(c, hard_syndrome(1, c));
      end
      send(f);
      wait_until(start + 2048);
    end
    tables_stop();
    expect_count(with_map ? "rejections at one map frame per 2,048 cycles" :
                 "rejections at one frame per 2,048 cycles", frame_rejections(), 0);
    measure("interval_cycles", 2048);
  endtask

  task test_rate_2048();
    lbo_tb_case c;
    int         jobs;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    frames_at_rate(c, 0, jobs);
  endtask

  task test_registers();
    lbo_tb_case        c;
    logic       [11:0] unmapped [$];
    logic       [11:0] zero_regs[$];
    logic       [31:0] patterns [$];
    int                full;

    // Reset values
    expect_reg(REG_ID, 32'h4C42_4F44);
    expect_reg(REG_BUILD, {16'(lbo_pkg::M_MAX), 16'(lbo_pkg::N_MAX)});
    expect_reg(REG_BUILD2, {16'(lbo_pkg::L_MAX), 16'(lbo_pkg::N_OSD)});
    expect_reg(REG_VERSION, 32'h0002_0000);
    expect_reg(REG_DELAY, 32'd3072);
    zero_regs = '{
        REG_CTRL,
        REG_BANK_STATUS,
        REG_BANK_CTRL,
        REG_SWITCH_LO,
        REG_SWITCH_HI,
        REG_SWITCH_ARM,
        REG_FLOOR_LO,
        REG_FLOOR_HI,
        REG_IRQ_STATUS,
        REG_IRQ_ENABLE,
        REG_ERR_STATUS,
        REG_ERR_HEAD,
        REG_ERR_TIME_LO,
        REG_ERR_TIME_HI,
        REG_ERR_POP
    };
    for (int k = 0; k <= (REG_FLUSHED - REG_ACCEPTED) / 4; k++)
      zero_regs.push_back(REG_ACCEPTED + 12'(4 * k));
    zero_regs = {
      zero_regs,
      REG_MEM_CE,
      REG_MEM_UE,
      REG_MEM_CE_INFO,
      REG_MEM_CE_ADDR,
      REG_MEM_UE_INFO,
      REG_MEM_UE_ADDR,
      REG_MEM_INJECT
    };
    // LOCK0 follows the lock rule, bank 0 being active from reset
    foreach (zero_regs[k])
      expect_reg(zero_regs[k], 32'h0, (zero_regs[k] == REG_BANK_STATUS) ? 32'hFFFF_FFCF : '1);
    unmapped = '{12'h038, 12'h03C, 12'h054, 12'h07C, 12'h0DC, 12'h0F4, 12'h0F8, 12'h100,
                 12'hFFC};
    foreach (unmapped[k]) expect_reg(unmapped[k], 32'h0);

    // Read-write registers
    patterns = '{32'hFFFF_FFFF, 32'hA5A5_5A5A, 32'h5A5A_A5A5, 32'h0000_0001, 32'h8000_0000, 32'h0};
    foreach (patterns[k]) begin
      wr(REG_SWITCH_LO, patterns[k], OKAY);
      wr(REG_SWITCH_HI, ~patterns[k], OKAY);
      expect_reg(REG_SWITCH_LO, patterns[k]);
      expect_reg(REG_SWITCH_HI, ~patterns[k]);
      wr(REG_IRQ_ENABLE, patterns[k], OKAY);
      expect_reg(REG_IRQ_ENABLE, patterns[k] & 32'h3FF);
      if (sys.cb.irq !== 1'b0) sb.fail("interrupt high with IRQ_STATUS clear");
    end
    wr(REG_IRQ_ENABLE, 32'h0, OKAY);
    foreach (patterns[k]) begin
      wr(REG_DELAY, patterns[k], OKAY);
      expect_reg(REG_DELAY, {16'h0, patterns[k][15:0]});
      wr(REG_DELAY, 32'd3072, OKAY);
    end
    wr(REG_DELAY, 32'd8192, OKAY);
    expect_reg(REG_DELAY, 32'd8192);
    wr(REG_DELAY, 32'd65535, OKAY);
    expect_reg(REG_DELAY, 32'd65535);
    wr(REG_DELAY, 32'd0, OKAY);
    expect_reg(REG_DELAY, 32'd0);
    wr(REG_CTRL, 32'hFFFF_FFFD, OKAY);
    expect_reg(REG_CTRL, 32'h1);
    wr(REG_CTRL, 32'h3, OKAY);
    expect_reg(REG_CTRL, 32'h1);
    wr(REG_CTRL, 32'h0, OKAY);
    expect_reg(REG_CTRL, 32'h0);

    // Read-only registers ignore writes
    wr(REG_ID, 32'h0, OKAY);
    wr(REG_BUILD, 32'h0, OKAY);
    wr(REG_BUILD2, 32'h0, OKAY);
    wr(REG_VERSION, 32'h0, OKAY);
    wr(REG_FLOOR_LO, 32'hFFFF_FFFF, OKAY);
    wr(REG_ERR_STATUS, 32'hFFFF_FFFF, OKAY);
    wr(REG_ACCEPTED, 32'hFFFF_FFFF, OKAY);
    wr(REG_HE_ERROR, 32'hFFFF_FFFF, OKAY);
    wr(REG_MEM_CE, 32'hFFFF_FFFF, OKAY);
    wr(REG_MEM_UE_ADDR, 32'hFFFF_FFFF, OKAY);
    expect_reg(REG_MEM_CE, 32'h0);
    expect_reg(REG_MEM_UE_ADDR, 32'h0);
    expect_reg(REG_ID, 32'h4C42_4F44);
    expect_reg(REG_BUILD, {16'(lbo_pkg::M_MAX), 16'(lbo_pkg::N_MAX)});
    expect_reg(REG_BUILD2, {16'(lbo_pkg::L_MAX), 16'(lbo_pkg::N_OSD)});
    expect_reg(REG_VERSION, 32'h0002_0000);
    expect_reg(REG_FLOOR_LO, 32'h0);
    expect_reg(REG_ERR_STATUS, 32'h0);
    expect_reg(REG_ACCEPTED, 32'h0);
    expect_reg(REG_HE_ERROR, 32'h0);

    // Write-only registers read 0
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    expect_reg(REG_BANK_CTRL, 32'h0);
    expect_reg(REG_BANK_STATUS, 32'h2, 32'hFFFF_FFCF);
    wr(REG_BANK_CTRL, 32'h5, OKAY);
    expect_reg(REG_BANK_STATUS, 32'h0, 32'hFFFF_FFCF);
    wr(REG_SWITCH_ARM, 32'h0, OKAY);
    expect_reg(REG_SWITCH_ARM, 32'h0);
    expect_reg(REG_ERR_POP, 32'h0);

    // Decode with the values written last
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    full = delay_full(c);
    send_d(c, hard_syndrome(1, c), full);
    wr(REG_SWITCH_HI, 32'h1, OKAY);
    wr(REG_SWITCH_LO, 32'h0, OKAY);
    expect_reg(REG_SWITCH_HI, 32'h1);
    send_d(c, c.syndrome_of(c.random_error(2)), full + 3);
    drain();
    expect_reg(REG_CTRL, 32'h1);
    expect_reg(REG_DELAY, full + 3);
    expect_reg(REG_BANK_STATUS, 32'h5, 32'h4f);
  endtask

  // Frame whose decision beat falls at the given time. The source takes a fixed number of
  // cycles from send to the decision beat, measured on an earlier frame as lead.
  task send_decided_at(lbo_tb_frame f, longint unsigned decision, int lead);
    wait_until(decision - longint'(lead));
    send(f);
  endtask

  task test_close_releases();
    lbo_tb_case         c;
    bit         [255:0] hard;
    bit         [255:0] odd;
    bit         [255:0] first_syndrome;
    bit         [255:0] second_syndrome;
    int                 full;
    int                 short_delay;
    int                 nb;
    int                 check_len;
    int                 lead;
    int                 gaps            [$];
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    full        = delay_full(c);
    short_delay = delay_for_cutoff(c, 9);
    nb          = c.correction_beats();
    check_len   = (c.n + 7) / 8 + 6;
    hard        = hard_syndrome(1, c);
    odd         = inconsistent_syndrome(c);
    if (odd == '0) odd = c.random_syndrome();
    for (int gap = nb; gap <= 12; gap++) gaps.push_back(gap);

    // The first pair is on slots 0 and 1. Followers arrive around the first cycle in which
    // each slot is free again, so the next release order is slot 1, then slot 0.
    foreach (gaps[k]) begin
      for (int offset = -1; offset <= 1; offset++) begin
        lbo_tb_frame     first;
        lbo_tb_frame     second;
        lbo_tb_frame     follower;
        longint unsigned sent_at;
        longint unsigned r1;
        longint unsigned r2;
        longint unsigned e1;
        longint unsigned e2;
        int              pick;
        pick = (k + offset + 1) % 4;
        first_syndrome = (pick == 1) ? odd : hard;
        second_syndrome = (pick == 0) ? odd : (pick == 2) ? '0 : hard;

        // Pair, releases gap cycles apart
        wr(REG_DELAY, full, OKAY);
        first = make_frame(c, first_syndrome);
        first.lag = 16;
        sent_at = now();
        send(first);
        lead = int'(first.t_last - sent_at);
        second = make_frame(c, second_syndrome);
        second.capture_fixed = 1;
        second.capture = first.capture + longint'(gaps[k]);
        send(second);
        r1 = first.capture + full;
        r2 = second.capture + full;
        e1 = r1 + nb + 1 + check_len;
        e2 = ((r2 + nb + 1 > e1 + 1) ? r2 + nb + 1 : e1 + 1) + check_len;

        // Followers admitted around E + 1 of each slot, with early releases
        wr(REG_DELAY, short_delay, OKAY);
        follower = make_frame(c, (offset == 0) ? hard : c.random_syndrome());
        send_decided_at(follower, e1 - 1 + longint'(offset), lead);
        follower = make_frame(c, (offset == 0) ? c.random_syndrome() : hard);
        send_decided_at(follower, e2 - 1 + longint'(offset), lead);
        drain();
        check_records();
      end
    end

    // A run of pairs, each released close behind the last
    wr(REG_DELAY, full, OKAY);
    for (int k = 0; k < 6; k++) begin
      lbo_tb_frame first;
      lbo_tb_frame second;
      first = make_frame(c, (k % 2 == 0) ? hard : odd);
      first.lag = 16;
      send(first);
      second = make_frame(c, (k % 3 == 0) ? odd : hard);
      second.capture_fixed = 1;
      second.capture = first.capture + longint'(nb + 1 + k);
      send(second);
      cycles(full / 2);
    end
    drain();
    check_records();
    measure("he_fallback", sb.he_fallback);
    measure("busy_rejections", sb.rejected[5]);
    if (sb.rejected[5] == 0) sb.fail("no follower was refused with both slots busy");
    if (sb.he_fallback == 0) sb.fail("no H.e mismatch was counted");
  endtask

  // FLUSH ON THE EVE OF A TIMED EVENT
  // A software flush accepted at R - k, or a step landing on R - k, puts the flush cycle at
  // R - k + 1. For k of 2 the cycle after it is the release cycle, for k of 10 the cutoff cycle,
  // and for k of 9 the flush cycle is the cutoff cycle itself. Each job gets one record and no
  // header.
  task test_flush_eve();
    lbo_tb_case      c;
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    int              full;
    longint unsigned r;
    longint unsigned at;
    logic     [ 1:0] resp;
    string           label;
    int              ahead  [4] = '{2, 3, 9, 10};
    bring_up_full(c, full);
    if (aborted) return;

    // Software flush
    foreach (ahead[k]) begin
      step_pair(c, full, a, b, r);
      at    = r - longint'(ahead[k]);
      label = $sformatf("flush accepted at R - %0d", ahead[k]);
      wait_until(at - 1);
      ctl.write(REG_CTRL, 32'h3, resp, 1);
      expect_time({label, ": flush cycle"}, sb.last_flush_cycle_time, at + 1);
      drain();
      expect_records('{record_of(9, a, at), record_of(9, b, at)}, label);
      expect_headers(a, 0, label);
      expect_headers(b, 0, label);
      after_step(c, full);
    end

    // Time-base step
    foreach (ahead[k]) begin
      step_pair(c, full, a, b, r);
      at    = r - longint'(ahead[k]);
      label = $sformatf("step landing on R - %0d", ahead[k]);
      step_time(r - 40, at);
      drain();
      expect_records('{record_of(8, a, at), record_of(8, b, at)}, label);
      expect_headers(a, 0, label);
      expect_headers(b, 0, label);
      after_step(c, full);
    end
    measure("flushed", sb.flushed);
  endtask

  // INTERRUPT TIMING OF ONE EVENT
  task irq_prepare(logic [31:0] bits);
    wr(REG_IRQ_STATUS, 32'hff, OKAY);
    wr(REG_IRQ_ENABLE, bits, OKAY);
  endtask

  // Checks the bits of an event in the cycle with time base event_time. The caller clears
  // IRQ_STATUS, enables the bits and calls this before event_time. IRQ_STATUS is read with its
  // AR handshake in event_time + offset (1 or 2). With offset 1 a write clearing the bits takes
  // effect in event_time + 1, the cycle the event enters, and must leave them set.
  task irq_at(longint unsigned event_time, int offset, logic [31:0] bits, string label);
    longint unsigned rise;
    logic     [31:0] status;
    logic     [31:0] expected;
    logic     [ 1:0] resp;
    logic     [ 1:0] read_resp;
    if (now() + 1 > event_time) begin
      sb.fail($sformatf("%s: at %0d, too late for an event at %0d", label, now(), event_time));
      return;
    end
    wait_until(event_time - 1);
    if (sys.cb.irq) sb.fail($sformatf("%s: interrupt high at %0d before the event", label, now()));
    rise = 0;
    fork
      begin
        if (offset == 1) ctl.write(REG_IRQ_STATUS, bits, resp, 1);
      end
      begin
        wait_until(event_time + longint'(offset) - 1);
        ctl.read(REG_IRQ_STATUS, status, read_resp, 1);
      end
      begin
        while (!sys.cb.irq && now() < event_time + 10) cycles(1);
        if (sys.cb.irq) rise = now();
      end
    join
    cycles(1);

    // Bits as read
    expect_time({label, ": IRQ_STATUS read"}, sb.last_read_time, event_time + longint'(offset));
    expected = (offset >= 2) ? bits : 32'h0;
    if ((status & bits) != expected)
      sb.fail($sformatf("%s: IRQ_STATUS read at %0d for an event at %0d gives %h, expected %h",
                        label, sb.last_read_time, event_time, status & bits, expected));

    // Clear in the entering cycle
    if (offset == 1) begin
      expect_time({label, ": clear took effect"}, sb.last_write_time, event_time + 1);
      expect_reg(REG_IRQ_STATUS, bits, bits);
    end

    // Interrupt low through event_time + 2
    if (rise != event_time + 3)
      sb.fail($sformatf("%s: interrupt rose at %0d for an event at %0d, expected %0d", label, rise,
                        event_time, event_time + 3));
  endtask

  // Arms a switch to the target bank, waits past B and steps onto B + D - 2, so that the switch
  // completes in f and f + 1 has the expected time B + D. With irq_read of 0 the state is
  // checked after f + 1, where a retirement would have set the floor. With 1 or 2, SW_DONE and
  // TIME_STEP are read in f + irq_read (see irq_at), with SW_DONE alone enabled.
  task complete_on_eve(int full, int target, int irq_read);
    longint unsigned b;
    longint unsigned to;
    string           label;
    b = now() + 300;
    arm_switch(b);
    wait_until(b + 20);
    expect_reg(REG_BANK_STATUS, 32'h8 | 32'(target), 32'h49);
    to             = b + longint'(full) - 2;
    arm_step(now() + 20, to);
    if (irq_read > 0) begin
      label = $sformatf("switch completed in f, read in f + %0d", irq_read);
      irq_at(to + 1, irq_read, 32'h28, label);
      wr(REG_IRQ_STATUS, 32'h20, OKAY);
      expect_reg(REG_IRQ_STATUS, 32'h08, 32'h68);
    end else begin
      wait_until(to);
      cycles(4);
      expect_reg(REG_IRQ_STATUS, 32'h28, 32'h68);
      wr(REG_IRQ_STATUS, 32'h20, OKAY);
    end
    expect_reg(REG_BANK_STATUS, 32'(target), 32'h49);
    wait_until(to + 100);
    expect_reg(REG_IRQ_STATUS, 32'h08, 32'h68);
    expect_reg(REG_BANK_STATUS, 32'(target), 32'h49);
  endtask

  // SWITCH RESOLVED ON THE EVE OF ITS EVENTS
  // A step landing on B - 2 cancels the switch in the flush cycle f, whose next cycle has the
  // expected time B. A step landing on B + D - 2 after the active bank changed completes it in
  // f, and f + 1 has the expected time B + D. SW_DONE is cleared by a write that takes effect
  // in f + 1, so a retirement there would leave it set.
  task test_switch_resolve_eve();
    lbo_tb_case      c1;
    lbo_tb_case      c0;
    lbo_tb_frame     f;
    int              full;
    longint unsigned b;
    bring_up_two_banks(c1, c0, full);
    if (aborted) return;

    // Cancelled, no active-bank change in f + 1 or at B + D
    b = now() + 3000;
    arm_switch(b);
    step_time(now() + 20, b - 2);
    cycles(4);
    expect_reg(REG_BANK_STATUS, 32'h1, 32'h49);
    wait_until(b + longint'(full) + 4);
    expect_reg(REG_BANK_STATUS, 32'h1, 32'h49);
    expect_reg(REG_IRQ_STATUS, 32'h48, 32'h68);
    f = make_frame(c1, hard_syndrome(1, c1));
    send(f);
    if (f.capture < b) sb.fail("frame after the cancel captured before B");
    drain();
    expect_headers(f, 1, "frame after the cancelled switch");
    if (sb.bank_of.exists(f.job_id) && sb.bank_of[f.job_id] != 1)
      sb.fail("frame captured after B of a cancelled switch left with bank 0");
    check_records();
    wr(REG_IRQ_STATUS, 32'hff, OKAY);

    // Completed, no retirement in f + 1
    complete_on_eve(full, 0, 0);
    f = make_frame(c0, hard_syndrome(0, c0));
    send(f);
    drain();
    expect_headers(f, 1, "frame after the completed switch");
    check_records();
    measure("time_steps", sb.time_steps);
  endtask

  // ARM WITH B ONE CYCLE AHEAD
  // Lag from offering an arm to the cycle it is applied in, from a refused arm offered in a
  // known cycle.
  task measure_arm_lag(output int lag);
    longint unsigned offer;
    logic     [ 1:0] resp;
    wr(REG_SWITCH_LO, 32'h0, OKAY);
    wr(REG_SWITCH_HI, 32'h0, OKAY);
    offer = now() + 60;
    wait_until(offer - 1);
    ctl.write(REG_SWITCH_ARM, 1, resp, 1);
    expect_count("BRESP of an arm with B of 0", resp, SLVERR);
    cycles(1);
    lag = int'(sb.last_write_time - offer);
  endtask

  // Arms a switch applied in the cycle with expected time B - 1 and reads BANK_STATUS near B.
  // The active bank changes in the cycle B and the switch retires in B + D, each visible from
  // the next cycle. SW_DONE of the retirement enters IRQ_STATUS a cycle later and raises the
  // interrupt in B + D + 3. With irq_read of 0 IRQ_STATUS is read after BANK_STATUS and checked
  // by the cycle it sampled, with 1 or 2 it is read first in B + D + irq_read, and with -1 not
  // at all.
  task arm_ahead(int lag, longint unsigned b, int delay, int sample, int irq_read,
                 ref int active, ref bit floor_valid);
    longint unsigned offer;
    longint unsigned retire;
    longint unsigned read_time;
    longint unsigned rise;
    longint unsigned irq_time;
    logic     [31:0] irq_status;
    logic     [31:0] status;
    logic     [31:0] expected;
    logic     [ 1:0] resp;
    logic     [ 1:0] read_resp;
    string           label;
    label = $sformatf("arm with B %0h, D %0d, read at B + %0d", b, delay, sample);
    if (irq_read > 0) label = {label, $sformatf(", IRQ_STATUS at B + D + %0d", irq_read)};
    retire = b + longint'(delay);
    wr(REG_DELAY, delay, OKAY);
    write_switch_time(b);
    wr(REG_IRQ_STATUS, 32'hff, OKAY);
    offer = b - longint'(lag) - 1;
    if (now() + 2 > offer) begin
      sb.fail({label, ": too late to offer the arm"});
      return;
    end
    wait_until(offer - 1);
    rise = 0;
    fork
      ctl.write(REG_SWITCH_ARM, 1, resp, 1);
      begin
        if (irq_read > 0) begin
          wait_until(retire + longint'(irq_read) - 1);
          ctl.read(REG_IRQ_STATUS, irq_status, read_resp, 1);
          irq_time = sb.last_read_time;
        end
        wait_until(b + longint'(sample) - 1);
        ctl.read(REG_BANK_STATUS, status, read_resp, 1);
        read_time = sb.last_read_time;
        if (irq_read == 0) begin
          ctl.read(REG_IRQ_STATUS, irq_status, read_resp, 1);
          irq_time = sb.last_read_time;
        end
      end
      begin
        while (!sys.cb.irq && now() < retire + 40) cycles(1);
        if (sys.cb.irq) rise = now();
      end
    join
    cycles(1);
    expect_count({label, ": BRESP"}, resp, OKAY);
    expect_time({label, ": applied"}, sb.last_write_time, b - 1);
    if (read_time != b + longint'(sample))
      sb.note($sformatf("%s: BANK_STATUS sampled at %0d", label, read_time));

    // Expected from the cycle the read sampled
    if (read_time >= retire + 1) floor_valid = 1;
    expected = 32'((read_time >= b + 1) ? 1 - active : active);
    if (read_time >= b && read_time <= retire) expected |= 32'h8;
    if (floor_valid) expected |= 32'h40;
    if ((status & 32'h49) != expected)
      sb.fail($sformatf("%s: BANK_STATUS sampled at %0d reads %h, expected %h (mask 49)", label,
                        read_time, status, expected));

    // SW_DONE readable from B + D + 2, interrupt from B + D + 3
    if (irq_read >= 0) begin
      if (irq_read > 0)
        expect_time({label, ": IRQ_STATUS read"}, irq_time, retire + longint'(irq_read));
      if (irq_status[5] != (irq_time >= retire + 2))
        sb.fail($sformatf("%s: IRQ_STATUS sampled at %0d reads %h, SW_DONE expected from %0d",
                          label, irq_time, irq_status, retire + 2));
      if (rise != retire + 3)
        sb.fail($sformatf("%s: interrupt from SW_DONE rose at %0d, expected %0d", label, rise,
                          retire + 3));
    end
    active      = 1 - active;
    floor_valid = 1;
    expect_reg(REG_FLOOR_LO, b[31:0]);
    expect_reg(REG_FLOOR_HI, b[63:32]);
  endtask

  // Six arms with D of 0 and 1, BANK_STATUS read in the cycles B, B + 1 and B + 2
  task arm_rounds(int lag, int irq_read, ref int active, ref bit floor_valid);
    for (int delay = 0; delay <= 1; delay++) begin
      for (int sample = 0; sample <= 2; sample++)
        arm_ahead(lag, now() + 80, delay, sample, irq_read, active, floor_valid);
    end
  endtask

  // Decoding on the active bank afterwards
  task decode_on_active(lbo_tb_case c1, lbo_tb_case c0, int active, int full);
    wr(REG_DELAY, full, OKAY);
    if (active == 1) send(make_frame(c1, hard_syndrome(1, c1)));
    else send(make_frame(c0, hard_syndrome(0, c0)));
    drain();
  endtask

  // B one cycle after the expected time of the applying cycle, with D of 0 and 1, and with
  // B - 1 or B + D - 1 across a 32-bit boundary.
  task test_arm_next_cycle();
    lbo_tb_case c1;
    lbo_tb_case c0;
    int         full;
    int         lag;
    int         active;
    bit         floor_valid;
    longint unsigned b;
    bring_up_two_banks(c1, c0, full);
    if (aborted) return;
    measure_arm_lag(lag);
    measure("offer_to_apply_cycles", lag);
    active      = 1;
    floor_valid = 0;
    arm_rounds(lag, -1, active, floor_valid);

    // B - 1 borrows from the high half. A step clears the floor.
    b = 64'h1_0000_0000;
    step_time(now() + 5, b - 200);
    floor_valid = 0;
    arm_ahead(lag, b, 1, 1, -1, active, floor_valid);

    // B + D - 1 carries into the high half
    b = 64'h2_FFFF_FFF8;
    step_time(now() + 5, b - 200);
    floor_valid = 0;
    arm_ahead(lag, b, 16, 1, -1, active, floor_valid);

    decode_on_active(c1, c0, active, full);
  endtask

  // SW_DONE AND THE INTERRUPT
  // An event in cycle t enters IRQ_STATUS at the end of t + 1, so a read in t + 1 finds the bit
  // clear, a read in t + 2 finds it set, and the interrupt rises in t + 3. SW_DONE of a switch
  // completed in a flush cycle is read in f + 1, with a clear taking effect there, and in
  // f + 2. Arms with B one cycle ahead and D of 0 and 1 then retire with SW_DONE enabled,
  // followed by a TIME_STEP of a step and a REJECT of a framing error, each read in t + 1 and
  // t + 2.
  task test_sw_done_irq();
    lbo_tb_case      c1;
    lbo_tb_case      c0;
    lbo_tb_frame     f;
    int              full;
    int              lag;
    int              active;
    bit              floor_valid;
    longint unsigned to;
    bring_up_two_banks(c1, c0, full);
    if (aborted) return;

    // Completed in the flush cycle
    irq_prepare(32'h20);
    complete_on_eve(full, 0, 1);
    irq_prepare(32'h20);
    complete_on_eve(full, 1, 2);
    wr(REG_IRQ_STATUS, 32'hff, OKAY);

    // Retirement
    measure_arm_lag(lag);
    wr(REG_IRQ_ENABLE, 32'h20, OKAY);
    active      = 1;
    floor_valid = 0;
    arm_rounds(lag, 0, active, floor_valid);
    for (int delay = 0; delay <= 1; delay++) begin
      for (int offset = 1; offset <= 2; offset++)
        arm_ahead(lag, now() + 80, delay, delay + offset + 2, offset, active, floor_valid);
    end
    wr(REG_DELAY, full, OKAY);

    // TIME_STEP in the flush cycle of a forward step
    for (int offset = 1; offset <= 2; offset++) begin
      irq_prepare(32'h08);
      to             = now() + 1000;
      arm_step(now() + 20, to);
      irq_at(to + 1, offset, 32'h08, $sformatf("step, TIME_STEP read in f + %0d", offset));
    end

    // REJECT in the admission cycle of a frame with TLAST on its header
    for (int offset = 1; offset <= 2; offset++) begin
      irq_prepare(32'h01);
      f       = make_frame(c1, '0);
      f.fault = lbo_tb_frame::TLAST_ON_HEADER;
      send(f);
      irq_at(f.t_last + 2, offset, 32'h01, $sformatf("rejection, REJECT read in A + %0d", offset));
    end
    irq_prepare(32'h0);
    decode_on_active(c1, c0, active, full);
  endtask

  // HEADER AND WRITE AROUND A STEP WHILE A SWITCH IS PENDING
  // A frame whose header beat is in the step cycle t or its flush cycle f is bound with the
  // pending switch, and a DELAY write taking effect there is refused. One round per pair of
  // the resolution (cancel, complete) and the header cycle (t with the write in f, f with the
  // write in t).
  task test_switch_step_traffic();
    lbo_tb_case      c1;
    lbo_tb_case      c0;
    lbo_tb_case      c;
    lbo_tb_frame     f;
    int              full;
    int              lead;
    int              active;
    int              bound;
    longint unsigned sent_at;
    longint unsigned b;
    longint unsigned step_after;
    longint unsigned to;
    logic     [ 1:0] resp;
    string           label;
    bring_up_two_banks(c1, c0, full);
    if (aborted) return;
    active = 1;

    // Send-to-header lead of the source
    f       = make_frame(c1, hard_syndrome(1, c1));
    sent_at = now();
    send(f);
    lead = int'(f.t_header - sent_at);
    drain();
    if (lead < 1) begin
      sb.fail($sformatf("source lead of %0d cycles is too short", lead));
      return;
    end

    for (int completes = 0; completes <= 1; completes++) begin
      for (int header_in_flush = 0; header_in_flush <= 1; header_in_flush++) begin
        label = $sformatf("%s, header in %s", completes ? "completed" : "cancelled",
                          header_in_flush ? "f" : "t");

        // Arm, and for the completed case wait past B
        b = now() + (completes ? 200 : 3000);
        arm_switch(b);
        if (completes) wait_until(b + 10);

        // Capture before B binds to the old bank, at or after B to the new one
        step_after = now() + 60;
        to         = completes ? b - 400 : b + 300;
        bound      = completes ? active : 1 - active;
        c          = (bound == 1) ? c1 : c0;
        f          = make_frame(c, hard_syndrome(bound, c));
        f.capture_fixed = 1;
        f.capture  = to - 5;
        arm_step(step_after, to);
        fork
          begin
            wait_until(step_after + 1 - longint'(lead));
            if (header_in_flush) cycles(1);
            send(f);
          end
          begin
            wait_until(step_after - 1);
            if (!header_in_flush) cycles(1);
            ctl.write(REG_DELAY, full + 1, resp, 1);
            expect_count({label, ": BRESP of DELAY"}, resp, SLVERR);
          end
        join
        cycles(1);
        expect_time({label, ": header"}, f.t_header, to + longint'(header_in_flush));
        expect_time({label, ": DELAY write took effect"}, sb.last_write_time,
                    to + longint'(!header_in_flush));
        drain();
        expect_headers(f, 1, label);
        if (sb.bank_of.exists(f.job_id) && sb.bank_of[f.job_id] != bound)
          sb.fail($sformatf("%s: job %0d left with bank %0d, expected %0d", label, f.job_id,
                            sb.bank_of[f.job_id], bound));
        if (completes) active = 1 - active;
        expect_reg(REG_BANK_STATUS, 32'(active), 32'h49);
        expect_reg(REG_DELAY, full);
        check_records();
        wr(REG_IRQ_STATUS, 32'hff, OKAY);
      end
    end
    measure("time_steps", sb.time_steps);
  endtask

  // EVERY DISTURBANCE AT RANDOM
  task test_mixed();
    lbo_tb_mixed mixed;
    mixed = new(this);
    mixed.run();
  endtask

endclass
