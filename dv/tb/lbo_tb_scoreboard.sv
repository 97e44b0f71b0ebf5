// Scoreboard that watches every port, keeps the reference model in step and checks each packet.
class lbo_tb_scoreboard;

  typedef struct {
    int unsigned     job_id;
    longint unsigned capture;
    longint unsigned release_time;
    bit [255:0]      syndrome;
    int              bank;
    longint unsigned admit_cycle;
    bit              flushed;
    bit [4095:0]     erase;  // columns erased for this job, none on a plain bank
    int              erase_llr;
    bit              erase_bank;
    bit              asched;
    bit              soft_job;  // bound bank had SOFT set
    bit [2047:0]     soft_values;  // as sent, check i in bits 8i+7:8i
    bit              window_job;  // bound bank had WINDOW set
    bit              start;  // START on the header beat
    bit [255:0]      raw;  // syndrome of the frame, before the carry
  } job_t;

  virtual lbo_tb_mon_if vif;
  lbo_tb_case           code[2];

  // RESULTS
  int                   errors;
  string                first_error;
  int                   error_print_limit = 40;

  // TALLIES SINCE RESET
  int                   accepted;
  int                   rejected[15];
  int                   released[6];
  int                   overflows;
  int                   he_fallback;
  int                   flushed;
  int                   time_steps;
  int                   packets;
  int                   damaged_seen;  // packets the consumer had to discard
  int                   status_seen[6];
  int                   max_release_error;
  int                   cost_checks;
  int                   bp_checks;  // BP results checked against the trace
  int                   headers_of[int unsigned];  // correction headers per job ID
  int                   bank_of[int unsigned];  // bank field of the last header per job ID
  logic [63:0]          header_of[int unsigned];  // last header per job ID
  bit [4095:0]          correction_of[int unsigned];  // last correction per job ID

  // SECOND PARAMETER WORD AND ALPHA TABLE AS STORED
  bit                   erase_on[2];
  bit                   asched_on[2];
  int                   erase_llr[2];
  bit [255:0]           alpha_table[2];  // kept over reset, as the block keeps it
  int                   params2_writes;
  int                   alpha_writes;
  int                   alpha_refused;
  int                   locked_refusals;  // PARAM2 or ALPHA bursts refused for the lock

  // THIRD AND FOURTH PARAMETER WORDS AS STORED
  bit                   soft_on[2];
  bit                   osd_e_on[2];
  int                   order[2];
  bit                   cluster_on[2];
  int                   layers[2];  // G, 1 for a flooding bank
  bit [63:0]            param3_word[2];
  bit [63:0]            param4_word[2];
  int                   params3_writes;
  int                   params3_refused;  // ORDER above 4, or CLUSTER with OSD_E
  int                   params4_writes;
  int                   params4_refused;  // decreasing boundaries
  int                   cluster_refused;  // PARAM3 with CLUSTER and OSD_E
  int                   model_refusal_mismatches;

  // WINDOW BANKS
  bit                   window_on[2];
  int                   commit_cols[2];  // NC of PARAM5
  int                   shift_rows[2];  // SH of PARAM5
  bit [63:0]            param5_word[2];
  int                   params5_writes;
  int                   params5_refused;
  int                   window_refused;  // PARAM3 with SOFT and WINDOW
  bit [255:0]           carry;  // K after the last window packet, from the packets seen
  int                   window_packets;
  int                   start_packets;
  int                   carry_checks;  // window syndromes checked against raw xor K
  int                   carry_nonzero;  // window jobs that took a nonzero K
  int                   carry_voids;  // window checks the model voids
  int                   window_cut_before_bp;  // status 4 with 0 iterations on a window job
  int                   window_mem_flags;  // window headers with the memory bit
  int                   start_frames;
  int                   window_frames;

  // REGISTER SHADOW
  bit                   enable;
  int                   delay;
  bit                   bank_valid[2];
  int                   active_bank;
  bit                   pending;
  int                   pending_bank;
  longint unsigned      boundary;
  longint unsigned      retire_time;
  longint unsigned      switch_reg;

  // CONTROL PORT TRACKING
  bit                   aw_done;
  bit                   w_done;
  logic [11:0]          wr_addr;
  logic [31:0]          wr_data;
  logic [11:0]          applied_addr[$];
  logic [31:0]          applied_data[$];
  bit                   bvalid_prev;

  // SYNDROME FRAMING
  bit                   in_frame;
  bit                   dropping;
  longint unsigned      fr_capture;
  int unsigned          fr_job;
  longint unsigned      fr_header;
  int                   fr_count;
  int                   fr_expect;
  int                   fr_bank;
  bit [255:0]           fr_syndrome;
  int                   fr_syn_beats;
  bit [4095:0]          fr_map;
  int                   erase_frames;  // decided frames bound to an ERASE bank
  int                   erase_rejected[10];
  int                   map_on_plain;  // a map's worth of beats after a plain bank's last
  int                   map_missing;  // TLAST on the last syndrome beat of an ERASE bank
  int                   map_above_n;  // maps with bits of columns at or above N
  int                   fr_dropped;
  bit                   fr_kind_soft;  // kind bits of the header beat
  bit                   fr_kind_map;
  bit                   fr_start;
  bit [2047:0]          fr_soft;
  int                   soft_frames;  // decided frames bound to a SOFT bank
  int                   soft_rejected[10];
  int                   kind_mismatch;  // decided frames whose kind differs from the bank
  int                   kind_pairs[4][4];  // decided frames by bank kind and frame kind
  int                   kind_pair_reason[4][4];  // reason of the last such frame

  // PACKET IN FLIGHT
  bit                   pkt_active;
  int                   pkt_beats;
  int                   pkt_next;
  bit                   pkt_lost;
  int                   pkt_job;
  int                   pkt_status;
  int                   pkt_bank;
  int                   pkt_iters;
  int                   pkt_rank;
  int                   pkt_scored;
  bit [4095:0]          pkt_expect;
  bit [4095:0]          pkt_seen;
  job_t                 pkt_entry;
  int                   consumer_next;
  int                   pkt_mem;  // header bit 21 from the model
  int                   pkt_adj_void;  // the model voids this job's H.e check
  int                   pkt_data_beats;  // NB, the flip beats follow
  bit                   pkt_window;
  int                   pkt_commit;  // NC' of a window job
  bit [4095:0]          pkt_full;  // the model's correction on every column
  bit [255:0]           pkt_flips_expect;
  bit [255:0]           pkt_flips_seen;
  int                   flip_beats_seen;
  int                   flip_packets;  // packets with at least one flip set
  bit [255:0]           flips_of[int unsigned];  // flips of the last packet per job ID

  // TABLE PORT, FOR THE MODEL'S RAM CONTENTS
  logic        [19:0]   tb_addr;
  int                   tb_beat;
  int                   tb_unit;
  bit                   tb_shape_ok;  // accepted unless the bank is locked
  bit                   tb_locked;
  bit                   tb_unit_bad;
  bit                   tb_any_bad;
  bit                   tb_lock_unsure;  // a released job of the bank may still hold its slot
  int                   tb_table;  // base offset of the burst's table
  bit [63:0]            tb_store_data[$];  // first word of each unit
  longint unsigned      hold_until[2];  // last cycle of the H.e check window per bank
  int                   bresp_checked;
  longint unsigned      tb_store_time[$];
  int                   tb_store_offset[$];
  bit                   tb_store_good[$];
  int                   table_units_stored;
  int                   mem_flags_seen;
  longint unsigned      last_inject_time;  // cycle the last MEM_INJECT write took effect

  // JOBS AND TIME
  job_t                 jobs[$];
  job_t                 last_job;  // last decided frame, which a flush can re-decide
  int                   last_reason;
  longint unsigned      cycle;
  longint unsigned      prev_time;
  bit                   prev_valid;
  bit                   step_now;  // this cycle is a discontinuity
  bit                   step_prev;
  bit                   switch_resolving;  // a step resolves the pending switch
  bit                   switch_completes;
  longint unsigned      switch_resolved_from;  // first cycle that sees the resolved switch
  longint unsigned      expected;  // expected time of this cycle
  bit                   expected_valid;
  longint unsigned      prev_expected;
  bit                   prev_expected_valid;
  longint unsigned      last_flush_cycle_time;  // time base of the last software flush cycle
  longint unsigned      last_write_time;  // time base of the cycle the last write took effect
  longint unsigned      last_read_time;  // time base of the last AR handshake
  int                   step_lates;  // frames made late by a step
  int                   header_flushes;  // software flushes whose flush cycle sends a header
  bit                   in_reset = 1'b1;  // power-up counts as reset
  int                   idle_cycles;
  int                   watchdog_limit = lbo_pkg::DELAY_MAX + 30000;  // D of silence is legal
  bit                   watchdog_fired;
  bit                   cost_check = 1;
  bit                   verbose;

  function new(virtual lbo_tb_mon_if vif);
    this.vif = vif;
    verbose  = $test$plusargs("VERBOSE");
  endfunction

  // REPORTING
  function void fail(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    if (errors <= error_print_limit)
      $display("ERROR cycle %0d time %0d: %s", cycle, vif.cb.time_base, msg);
  endfunction

  function void note(string msg);
    $display("NOTE  cycle %0d time %0d: %s", cycle, vif.cb.time_base, msg);
  endfunction

  // MODEL SET-UP
  function void bind_case(int bank, lbo_tb_case c);
    code[bank] = c;
    if (lbo_model_load_bank(bank, c.dir) != 0) fail($sformatf("model cannot load %s", c.dir));
    lbo_model_set_params(bank, c.alpha, c.iters, c.lambda);
    params2_to_model(bank);
  endfunction

  function void params2_to_model(int bank);
    lbo_model_set_params2(bank, int'(erase_on[bank]), erase_llr[bank], int'(asched_on[bank]));
    lbo_model_set_alpha(bank, alpha_table[bank]);
    if (lbo_model_set_param3_word(bank, param3_word[bank]) != 0 ||
        lbo_model_set_param4_word(bank, param4_word[bank]) != 0 ||
        lbo_model_set_param5_word(bank, param5_word[bank]) != 0)
      fail($sformatf("the model refuses the stored PARAM3 %h, PARAM4 %h or PARAM5 %h of bank %0d",
                     param3_word[bank], param4_word[bank], param5_word[bank], bank));
  endfunction

  // LAYERS OF A BANK
  // Boundary g of the bank's PARAM4, with B_0 = 0 and B_G = 512
  function int bound_of(int bank, int g);
    if (g <= 0) return 0;
    if (g >= layers[bank]) return 512;
    return int'(param4_word[bank][9*(g-1)+:9]);
  endfunction

  // A layer with no check below the bank's M
  function bit layer_empty(int bank, int g);
    int m;
    m = (code[bank] == null) ? lbo_pkg::M_MAX : code[bank].m;
    return bound_of(bank, g) >= bound_of(bank, g + 1) || bound_of(bank, g) >= m;
  endfunction

  function void clear_state();
    erase_on  = '{0, 0};
    asched_on = '{0, 0};
    erase_llr = '{0, 0};
    soft_on   = '{0, 0};
    osd_e_on  = '{0, 0};
    order     = '{0, 0};
    cluster_on  = '{0, 0};
    layers      = '{1, 1};
    param3_word = '{0, 0};
    param4_word = '{0, 0};
    window_on   = '{0, 0};
    commit_cols = '{lbo_pkg::N_MAX, lbo_pkg::N_MAX};
    shift_rows  = '{0, 0};
    param5_word = '{64'(lbo_pkg::N_MAX), 64'(lbo_pkg::N_MAX)};
    carry       = '0;
    hold_until = '{0, 0};
    lbo_model_init(lbo_pkg::N_MAX, lbo_pkg::M_MAX);
    for (int b = 0; b < 2; b++) if (code[b] == null) params2_to_model(b);
    for (int b = 0; b < 2; b++) if (code[b] != null) bind_case(b, code[b]);
    accepted    = 0;
    rejected    = '{default: 0};
    released    = '{default: 0};
    overflows   = 0;
    he_fallback = 0;
    flushed     = 0;
    time_steps  = 0;
    enable      = 0;
    delay       = 3072;
    bank_valid  = '{0, 0};
    active_bank = 0;
    pending     = 0;
    switch_reg  = 0;
    aw_done     = 0;
    w_done      = 0;
    bvalid_prev = 0;
    applied_addr.delete();
    applied_data.delete();
    in_frame      = 0;
    dropping      = 0;
    pkt_active    = 0;
    consumer_next = -1;
    tb_store_time.delete();
    tb_store_offset.delete();
    tb_store_good.delete();
    tb_store_data.delete();
    tb_beat = 0;
    jobs.delete();
    last_reason         = 0;
    prev_valid          = 0;
    step_now            = 0;
    step_prev           = 0;
    switch_resolving    = 0;
    expected_valid      = 0;
    prev_expected_valid = 0;
  endfunction

  // BANK BINDING
  function int bound_bank(longint unsigned capture);
    if (pending && capture >= boundary) return pending_bank;
    return active_bank;
  endfunction

  function int syn_beats_of(int bank);
    if (code[bank] == null) return 1;
    return soft_on[bank] ? code[bank].soft_beats() : code[bank].syndrome_beats();
  endfunction

  function int beats_of(int bank);
    if (code[bank] == null) return 1;
    return syn_beats_of(bank) + (erase_on[bank] ? code[bank].correction_beats() : 0);
  endfunction

  // NC' of a window bank, and its NB
  function int commit_of(int bank);
    if (code[bank] == null) return commit_cols[bank];
    return (commit_cols[bank] < code[bank].n) ? commit_cols[bank] : code[bank].n;
  endfunction

  // Packet beats after the header, PB = NB + FB
  function int flip_beats_of(int bank, bit soft_job);
    if (code[bank] == null || !soft_job) return 0;
    return code[bank].syndrome_beats();
  endfunction

  // Syndrome bits of soft values, 1 where v is negative
  function bit [255:0] soft_signs(bit [2047:0] values, int m);
    bit [255:0] s;
    s = '0;
    for (int i = 0; i < m && i < 256; i++) s[i] = values[8*i+7];
    return s;
  endfunction

  // Effective prior of a column for a job, and the cost of a correction with it
  function int eff_prior(lbo_tb_case c, job_t job, int column);
    return job.erase[column] ? job.erase_llr : c.prior[column];
  endfunction

  function int eff_cost(lbo_tb_case c, job_t job, bit [4095:0] e);
    int sum;
    sum = 0;
    for (int j = 0; j < c.n; j++) if (e[j]) sum += eff_prior(c, job, j);
    return sum;
  endfunction

  // REGISTER WRITE TAKES EFFECT
  function void apply_write(logic [11:0] addr, logic [31:0] data, logic [1:0] resp,
                            bit t_valid, longint unsigned t);
    logic [1:0] expect_resp;
    int         refused;
    expect_resp = 2'd0;
    lbo_model_set_time(prev_time);
    case (addr)
      12'h008: begin
        enable = data[0];
        lbo_model_set_enable(enable);
      end
      12'h00C: begin
        if (pending) begin
          expect_resp = 2'd2;
        end else begin
          delay = data[15:0];
          lbo_model_set_delay(delay);
        end
      end
      12'h014: begin
        for (int b = 0; b < 2; b++) begin
          if (data[b]) begin
            bank_valid[b] = 1;
            lbo_model_set_bank_valid(b, 1);
          end
          if (data[2+b]) begin
            bank_valid[b] = 0;
            lbo_model_set_bank_valid(b, 0);
          end
        end
        if (data[4]) begin
          refused = pending ? 1 : lbo_model_select_bank(int'(data[5]));
          if (refused == 0) active_bank = int'(data[5]);
          else expect_resp = 2'd2;
        end
      end
      12'h018: switch_reg[31:0] = data;
      12'h01C: switch_reg[63:32] = data;
      12'h020: begin
        if (data[0]) begin
          // A step cycle and its flush cycle refuse every arm
          refused = t_valid ? lbo_model_arm(switch_reg, t) : 1;
          if (refused == 0) begin
            pending      = 1;
            pending_bank = 1 - active_bank;
            boundary     = switch_reg;
            retire_time  = switch_reg + longint'(delay);
          end else begin
            expect_resp = 2'd2;
          end
        end
      end
      default: ;
    endcase
    if (resp != expect_resp)
      fail($sformatf("write %h data %h: BRESP %0d, expected %0d", addr, data, resp, expect_resp));
  endfunction

  // FLUSH OF EVERY JOB WITHOUT A HEADER
  // A job admitted by the given cycle leaves with a record unless its header is due at or
  // before header_last. The model may re-decide the last frame, so its verdict is taken again.
  function void flush_jobs(longint unsigned admitted_by, longint unsigned header_last);
    foreach (jobs[k]) begin
      if (!jobs[k].flushed && jobs[k].admit_cycle <= admitted_by &&
          jobs[k].release_time > header_last) begin
        jobs[k].flushed = 1;
        flushed++;
      end
    end
    redecided(lbo_model_last_reason());
  endfunction

  function void redecided(int reason);
    if (reason == last_reason) return;
    if (verbose)
      note($sformatf(
           "job %0d re-decided: reason %0d, was %0d", last_job.job_id, reason, last_reason));
    if (last_reason == 0) begin
      if (jobs.size() == 0 || jobs[$].job_id != last_job.job_id) begin
        fail($sformatf("job %0d re-decided after it left", last_job.job_id));
        return;
      end
      void'(jobs.pop_back());
      accepted--;
    end else begin
      rejected[last_reason]--;
    end
    if (reason == 0) begin
      jobs.push_back(last_job);
      accepted++;
    end else begin
      rejected[reason]++;
    end
    if (step_now && reason == 6) step_lates++;
    last_reason = reason;
  endfunction

  // FRAME AT ITS DECISION BEAT
  function void decide(longint unsigned t, bit framing_bad);
    int   reason;
    job_t job;
    if (soft_on[fr_bank] && code[fr_bank] != null)
      fr_syndrome = soft_signs(fr_soft, code[fr_bank].m);
    lbo_model_set_erase(fr_map);
    lbo_model_set_kind(int'(fr_kind_soft), int'(fr_kind_map));
    lbo_model_set_start(int'(fr_start));
    lbo_model_set_soft(fr_soft);
    reason =
        lbo_model_frame(int'(fr_job), fr_capture, fr_header, t, int'(framing_bad), fr_syndrome);
    if (verbose)
      note($sformatf(
           "frame job %0d capture %0d bank %0d framing_bad %0d D %0d: reason %0d",
           fr_job,
           fr_capture,
           fr_bank,
           framing_bad,
           delay,
           reason
           ));
    job.job_id       = fr_job;
    job.capture      = fr_capture;
    job.release_time = fr_capture + longint'(delay);
    job.syndrome     = fr_syndrome;
    job.bank         = fr_bank;
    job.admit_cycle  = cycle + 2;
    job.flushed      = 0;
    job.erase        = '0;
    job.erase_llr    = erase_llr[fr_bank];
    job.erase_bank   = erase_on[fr_bank];
    job.asched       = asched_on[fr_bank];
    job.soft_job     = soft_on[fr_bank];
    job.soft_values  = fr_soft;
    job.window_job   = window_on[fr_bank];
    job.start        = fr_start;
    job.raw          = fr_syndrome;
    if (window_on[fr_bank]) window_frames++;
    if (fr_start) start_frames++;
    if (soft_on[fr_bank]) begin
      soft_frames++;
      if (reason >= 1 && reason <= 7) soft_rejected[reason]++;
    end
    begin
      int bank_kind;
      int frame_kind;
      bank_kind  = {erase_on[fr_bank], soft_on[fr_bank]};
      frame_kind = {fr_kind_map, fr_kind_soft};
      kind_pairs[bank_kind][frame_kind]++;
      kind_pair_reason[bank_kind][frame_kind] = reason;
      if (bank_kind != frame_kind) kind_mismatch++;
    end
    if (erase_on[fr_bank] && code[fr_bank] != null) begin
      for (int j = 0; j < code[fr_bank].n; j++) job.erase[j] = fr_map[j];
      for (int j = code[fr_bank].n; j < 4096; j++) if (fr_map[j]) begin
        map_above_n++;
        break;
      end
      erase_frames++;
      if (reason >= 1 && reason <= 7) erase_rejected[reason]++;
    end
    last_job         = job;
    last_reason      = reason;
    if (reason == 0) begin
      accepted++;
      jobs.push_back(job);
    end else if ((reason >= 1 && reason <= 7) || reason == 14) begin
      rejected[reason]++;
    end else begin
      fail($sformatf("model returned reason %0d for job %0d", reason, fr_job));
    end
  endfunction

  function void watch_syndrome(longint unsigned t);
    if (!(vif.cb.syn_tvalid && vif.cb.syn_tready)) return;
    if (dropping) begin
      fr_dropped++;
      if (vif.cb.syn_tlast) begin
        dropping = 0;
        if (!erase_on[fr_bank] && code[fr_bank] != null &&
            fr_dropped == code[fr_bank].correction_beats())
          map_on_plain++;
      end
      return;
    end
    if (!in_frame) begin
      fr_capture   = vif.cb.syn_tdata;
      fr_job       = vif.cb.syn_tuser[lbo_pkg::JOB_ID_W-1:0];
      fr_kind_soft = vif.cb.syn_tuser[lbo_pkg::SYN_KIND_SOFT];
      fr_kind_map  = vif.cb.syn_tuser[lbo_pkg::SYN_KIND_MAP];
      fr_start     = vif.cb.syn_tuser[lbo_pkg::SYN_START];
      fr_header    = t;
      fr_count     = 0;
      fr_syndrome  = '0;
      fr_soft      = '0;
      fr_map       = '0;
      fr_bank      = bound_bank(fr_capture);
      fr_syn_beats = syn_beats_of(fr_bank);
      fr_expect   = (enable && bank_valid[fr_bank]) ? beats_of(fr_bank) : -1;
      if (vif.cb.syn_tlast) decide(t, 1);
      else in_frame = 1;
      return;
    end
    fr_count++;
    if (soft_on[fr_bank] && fr_count <= fr_syn_beats && fr_count <= 32)
      fr_soft[64*(fr_count-1)+:64] = vif.cb.syn_tdata;
    else if (fr_count <= fr_syn_beats && fr_count <= 4)
      fr_syndrome[64*(fr_count-1)+:64] = vif.cb.syn_tdata;
    else if (erase_on[fr_bank] && fr_count > fr_syn_beats &&
             fr_count - fr_syn_beats <= lbo_pkg::ERASE_BEATS_MAX)
      fr_map[64*(fr_count-fr_syn_beats-1)+:64] = vif.cb.syn_tdata;
    if (vif.cb.syn_tlast) begin
      in_frame = 0;
      if (erase_on[fr_bank] && fr_expect >= 0 && fr_count == fr_syn_beats) map_missing++;
      decide(t, (fr_expect >= 0) && (fr_count != fr_expect));
    end else if (fr_expect >= 0 && fr_count == fr_expect) begin
      in_frame = 0;
      dropping = 1;
      fr_dropped = 0;
      decide(t, 1);
    end
  endfunction

  // CONTROL PORT
  function void watch_control(longint unsigned t);
    if (vif.cb.ctl_arvalid && vif.cb.ctl_arready) last_read_time = t;

    // A response rising applies the write in the cycle before it.
    if (vif.cb.ctl_bvalid && !bvalid_prev) begin
      if (applied_addr.size() == 0) begin
        fail("write response without a write");
      end else begin
        apply_write(applied_addr.pop_front(), applied_data.pop_front(), vif.cb.ctl_bresp,
                    prev_expected_valid && !step_prev, prev_expected);
        last_write_time = prev_time;
      end
    end
    bvalid_prev = vif.cb.ctl_bvalid && !vif.cb.ctl_bready;
  endfunction

  // The memory-error registers reach the model when the write is taken, with the cycle after
  // both handshakes, in which it takes effect.
  function void mem_write(logic [11:0] addr, logic [31:0] data, longint unsigned t);
    case (addr)
      12'h030: lbo_model_irq_clear(t, int'(data));
      12'h0E0: if (data[0]) lbo_model_mem_clear(t, 0);
      12'h0E8: if (data[0]) lbo_model_mem_clear(t, 1);
      12'h0F0: begin
        lbo_model_inject(t, data);
        last_inject_time = t;
      end
      default: ;
    endcase
  endfunction

  function bit watch_write_accept();
    bit flush_now;
    flush_now = 0;
    if (vif.cb.ctl_awvalid && vif.cb.ctl_awready) begin
      aw_done = 1;
      wr_addr = vif.cb.ctl_awaddr;
    end
    if (vif.cb.ctl_wvalid && vif.cb.ctl_wready) begin
      w_done  = 1;
      wr_data = vif.cb.ctl_wdata;
    end
    if (aw_done && w_done) begin
      aw_done = 0;
      w_done  = 0;
      applied_addr.push_back(wr_addr);
      applied_data.push_back(wr_data);
      flush_now = (wr_addr == 12'h008) && wr_data[1];

      // A write taken in a step cycle reaches the model ahead of the step, which then moves
      // it with the past. It is given its flush cycle on the old time base for that reason.
      mem_write(wr_addr, wr_data, step_now ? prev_time + 2 : vif.cb.time_base + 1);
    end
    return flush_now;
  endfunction

  // CORRECTION PORT
  function void start_packet(bit t_valid, longint unsigned t);
    int                     got;
    int                     job_id;
    longint unsigned        release_time;
    logic            [63:0] hdr;
    bit                     found;
    int                     model_fb;
    int                     flip_beats;
    int                     model_nb;
    bit              [255:0] model_syndrome;
    bit              [255:0] model_carry;

    hdr = vif.cb.cor_tdata;
    got = lbo_model_next_release(job_id, release_time, pkt_status, pkt_bank, pkt_iters, pkt_rank,
                                 pkt_scored, pkt_expect);
    if (got == 0) begin
      fail($sformatf("header of job %0d with no packet predicted", hdr[15:0]));
      return;
    end
    pkt_job = job_id;
    pkt_mem = lbo_model_job_mem(pkt_adj_void);
    model_fb = lbo_model_job_flips(pkt_flips_expect);
    pkt_window = lbo_model_job_window(model_nb, model_syndrome, model_carry) != 0;
    if (hdr_mem(hdr)) mem_flags_seen++;
    headers_of[hdr[15:0]] = headers_of.exists(hdr[15:0]) ? headers_of[hdr[15:0]] + 1 : 1;
    bank_of[hdr[15:0]]    = hdr_bank(hdr);
    header_of[hdr[15:0]]  = hdr;
    if (!t_valid) fail($sformatf("header of job %0d in a cycle with no expected time", job_id));
    if (verbose)
      note($sformatf(
           "packet job %0d status %0d iter %0d rank %0d scored %0d bank %0d",
           job_id,
           pkt_status,
           pkt_iters,
           pkt_rank,
           pkt_scored,
           pkt_bank
           ));
    if (release_time != t)
      fail($sformatf("job %0d released at %0d, model %0d", job_id, t, release_time));

    // In order and exactly once
    found = 0;
    while (jobs.size() > 0) begin
      pkt_entry = jobs.pop_front();
      if (pkt_entry.flushed) continue;
      found = 1;
      break;
    end
    if (!found) begin
      fail($sformatf("header of job %0d with no admitted job left", hdr[15:0]));
      pkt_entry.job_id = hdr[15:0];
      pkt_entry.bank = pkt_bank;
      pkt_entry.capture = 0;
      pkt_entry.release_time = t;
      pkt_entry.soft_job = (model_fb > 0);
      pkt_entry.window_job = pkt_window;
      pkt_entry.start = 0;
      pkt_entry.raw = '0;
    end else begin
      if (hdr[15:0] != 16'(pkt_entry.job_id))
        fail($sformatf("job %0d released where job %0d was next", hdr[15:0], pkt_entry.job_id));
      if (pkt_entry.release_time != t)
        fail($sformatf(
             "job %0d released at %0d, capture + D is %0d",
             pkt_entry.job_id,
             t,
             pkt_entry.release_time
             ));
    end
    if (t > pkt_entry.release_time && t - pkt_entry.release_time > max_release_error)
      max_release_error = int'(t - pkt_entry.release_time);
    if (t < pkt_entry.release_time && pkt_entry.release_time - t > max_release_error)
      max_release_error = int'(pkt_entry.release_time - t);

    // Header fields against the model
    if (hdr_job(hdr) != job_id || hdr_status(hdr) != pkt_status || hdr_bank(hdr) != pkt_bank ||
        hdr_mem(hdr) != pkt_mem || hdr_iters(hdr) != pkt_iters || hdr_rank(hdr) != pkt_rank ||
        hdr_scored(hdr) != pkt_scored || hdr_time(hdr) != int'(pkt_entry.capture[15:0]))
      fail($sformatf(
           {
             "header job %0d: seen status %0d bank %0d mem %0d iter %0d rank %0d scored %0d",
             " time %h, expected status %0d bank %0d mem %0d iter %0d rank %0d scored %0d",
             " time %h"
           },
           hdr_job(hdr),
           hdr_status(hdr),
           hdr_bank(hdr),
           hdr_mem(hdr),
           hdr_iters(hdr),
           hdr_rank(hdr),
           hdr_scored(hdr),
           hdr_time(hdr),
           pkt_status,
           pkt_bank,
           pkt_mem,
           pkt_iters,
           pkt_rank,
           pkt_scored,
           pkt_entry.capture[15:0]
           ));
    // PB = NB + FB, with FB from the bank the job was bound to at admission
    pkt_data_beats = (code[pkt_bank] != null) ? code[pkt_bank].correction_beats() : 1;
    if (pkt_window != pkt_entry.window_job)
      fail($sformatf("job %0d: the model %s it a window job", job_id,
                     pkt_window ? "makes" : "does not make"));
    if (pkt_window) window_header(model_nb, model_syndrome);
    if (pkt_window && hdr_mem(hdr)) window_mem_flags++;
    flip_beats     = flip_beats_of(pkt_bank, pkt_entry.soft_job);
    if (model_fb != flip_beats)
      fail($sformatf("job %0d: the model gives %0d flip beats, the testbench %0d", job_id,
                     model_fb, flip_beats));
    pkt_beats      = pkt_data_beats + flip_beats;
    pkt_flips_seen = '0;
    hold_until[pkt_bank&1] = cycle + 2 * (lbo_pkg::N_MAX / 64 + lbo_pkg::N_MAX / 8 + 8);
    if (vif.cb.cor_tlast) fail($sformatf("job %0d: TLAST on the header", job_id));
    pkt_active = 1;
    pkt_next   = 1;
    pkt_lost   = !vif.cb.cor_tready;
    pkt_seen   = '0;
  endfunction

  // A window job decodes raw xor K, with K as the packets before it leave it, and sends the
  // columns below NC' alone.
  function void window_header(int model_nb, bit [255:0] model_syndrome);
    int         m;
    bit [255:0] taken;
    window_packets++;
    pkt_commit     = commit_of(pkt_entry.bank);
    pkt_data_beats = (pkt_commit + 63) / 64;
    if (model_nb != pkt_data_beats)
      fail($sformatf("job %0d: the model gives %0d data beats, NC' %0d gives %0d", pkt_job,
                     model_nb, pkt_commit, pkt_data_beats));
    if (pkt_entry.start) begin
      carry = '0;
      start_packets++;
    end
    m = (code[pkt_entry.bank] != null) ? code[pkt_entry.bank].m : 256;
    taken = carry;
    for (int i = m; i < 256; i++) begin
      taken[i] = 0;
      pkt_entry.raw[i] = 0;
    end
    if (taken != '0) carry_nonzero++;
    pkt_entry.syndrome = pkt_entry.raw ^ taken;
    carry_checks++;
    if (model_syndrome != pkt_entry.syndrome)
      fail($sformatf("job %0d: the model decodes s = %h, raw xor K is %h", pkt_job,
                     model_syndrome, pkt_entry.syndrome));
    pkt_full = pkt_expect;
    for (int j = pkt_commit; j < 4096; j++) pkt_expect[j] = 0;
    if (pkt_status == 4 && pkt_iters == 0) window_cut_before_bp++;
  endfunction

  // K after a window job's check: the update by the columns seen, or 0 when the check is void.
  // The columns past NC' are the model's from here on, for the checks of the whole vector.
  function void window_end();
    bit [4095:0] committed;
    committed = pkt_seen;
    for (int j = pkt_commit; j < 4096; j++) committed[j] = 0;
    if (pkt_adj_void) begin
      carry = '0;
      carry_voids++;
    end else begin
      lbo_model_carry(pkt_entry.bank, committed, carry, carry);
    end
    pkt_seen = committed;
    for (int j = pkt_commit; j < 4096; j++) pkt_seen[j] = pkt_full[j];
  endfunction

  function void data_beat();
    logic [63:0] expect_word;
    bit          flip_beat;
    flip_beat = pkt_next > pkt_data_beats;
    if (flip_beat) expect_word = pkt_flips_expect[64*(pkt_next-pkt_data_beats-1)+:64];
    else expect_word = pkt_expect[64*(pkt_next-1)+:64];
    if (vif.cb.cor_tdata != expect_word)
      fail($sformatf("job %0d %s beat %0d: data %h, expected %h", pkt_job,
                     flip_beat ? "flip" : "data", pkt_next, vif.cb.cor_tdata, expect_word));
    if (vif.cb.cor_tlast != (pkt_next == pkt_beats))
      fail($sformatf("job %0d beat %0d: TLAST %0d", pkt_job, pkt_next, vif.cb.cor_tlast));
    if (!vif.cb.cor_tready) pkt_lost = 1;
    if (flip_beat) begin
      pkt_flips_seen[64*(pkt_next-pkt_data_beats-1)+:64] = vif.cb.cor_tdata;
      flip_beats_seen++;
    end else begin
      pkt_seen[64*(pkt_next-1)+:64] = vif.cb.cor_tdata;
    end
    if (pkt_next == pkt_beats) end_packet();
    else pkt_next++;
  endfunction

  function void end_packet();
    lbo_tb_case c;
    bit [255:0] s_mask;
    bit [255:0] s_seen;
    pkt_active = 0;
    packets++;
    correction_of[pkt_job] = pkt_seen;
    flips_of[pkt_job] = pkt_flips_seen;
    if (pkt_flips_seen != '0) flip_packets++;
    if (pkt_status >= 0 && pkt_status < 6) begin
      released[pkt_status]++;
      status_seen[pkt_status]++;
    end
    if (pkt_lost) overflows++;
    if (pkt_window) window_end();
    c = code[pkt_entry.bank];
    if (c == null) return;

    for (int j = c.n; j < 4096; j++)
    if (pkt_seen[j]) begin
      fail($sformatf("job %0d: correction bit %0d at or above N", pkt_job, j));
      break;
    end

    for (int i = c.m; i < 256; i++)
    if (pkt_flips_seen[i]) begin
      fail($sformatf("job %0d: flip of check %0d at or above M", pkt_job, i));
      break;
    end

    // H e xor f = s where the status claims it
    s_mask = '0;
    for (int i = 0; i < c.m; i++) s_mask[i] = pkt_entry.syndrome[i];
    s_seen = c.syndrome_of(pkt_seen) ^ pkt_flips_seen;
    if (s_seen != s_mask) begin
      if (pkt_status <= 3)
        fail($sformatf("job %0d status %0d: H e xor f differs from s", pkt_job, pkt_status));
      else if (!pkt_adj_void) he_fallback++;
    end

    // Cost against OSD-0, and a BP result against the model's trace of its iteration
    if (cost_check && pkt_status >= 1 && pkt_status <= 3) check_osd0(c);
    if (cost_check && (pkt_status == 0 || pkt_status >= 4)) check_bp_result(c);
  endfunction

  // A BP result is the hard decision of the iteration in the header, with its flips f_k
  function void check_bp_result(lbo_tb_case c);
    bit [4095:0] hd;
    bit [40959:0] post;
    bit [ 255:0] s;
    bit [ 255:0] flips;
    s = '0;
    for (int i = 0; i < c.m; i++) s[i] = pkt_entry.syndrome[i];
    lbo_model_set_erase(pkt_entry.erase);
    lbo_model_set_soft(pkt_entry.soft_values);
    void'(lbo_model_bp_trace(pkt_entry.bank, s, pkt_iters, hd, post));
    lbo_model_trace_flips(flips);
    if (!pkt_entry.soft_job) flips = '0;
    bp_checks++;
    if (hd != pkt_seen)
      fail($sformatf("job %0d status %0d: correction is not the hard decision of iteration %0d",
                     pkt_job, pkt_status, pkt_iters));
    if (flips != pkt_flips_seen)
      fail($sformatf("job %0d status %0d: flips are not those of iteration %0d", pkt_job,
                     pkt_status, pkt_iters));
  endfunction

  function void check_osd0(lbo_tb_case c);
    int         post[4096];
    bit [4095:0] e0;
    bit [255:0] s;
    int         r;
    int         cost_seen;
    int         cost0;

    // A frame made for the other bank's code can carry bits at or above M, which are ignored.
    // OSD of a soft job decodes s xor f_I, with the flips of the last iteration.
    s = '0;
    for (int i = 0; i < c.m; i++) s[i] = pkt_entry.syndrome[i];
    lbo_model_set_erase(pkt_entry.erase);
    lbo_model_set_soft(pkt_entry.soft_values);
    if (!posteriors(pkt_entry.bank, s, c.iters, post)) return;
    if (pkt_entry.soft_job) begin
      bit [255:0] flips_last;
      lbo_model_trace_flips(flips_last);
      if (flips_last != pkt_flips_seen)
        fail($sformatf("job %0d status %0d: flips differ from those of iteration %0d", pkt_job,
                       pkt_status, c.iters));
      s ^= flips_last;
    end
    if (!c.osd0(post, s, e0, r)) begin
      fail($sformatf("job %0d status %0d: the testbench finds s inconsistent", pkt_job, pkt_status
           ));
      return;
    end
    if (r != pkt_rank)
      fail($sformatf("job %0d: rank %0d, the testbench finds %0d", pkt_job, pkt_rank, r));
    if ((pkt_seen & ~c.osd_set) != '0)
      fail($sformatf("job %0d status %0d: correction outside the OSD columns", pkt_job,
                     pkt_status));
    cost_checks++;
    cost_seen = eff_cost(c, pkt_entry, pkt_seen);
    cost0     = eff_cost(c, pkt_entry, e0);
    if (lbo_model_cost(pkt_entry.bank, pkt_seen) != cost_seen)
      fail($sformatf(
           "job %0d: model cost %0d, testbench cost %0d",
           pkt_job,
           lbo_model_cost(
               pkt_entry.bank, pkt_seen
           ),
           cost_seen
           ));
    if (cost_seen > cost0)
      fail($sformatf(
           "job %0d status %0d: cost %0d above the OSD-0 cost %0d",
           pkt_job,
           pkt_status,
           cost_seen,
           cost0
           ));
    if (pkt_status == 3 && pkt_seen != e0)
      fail($sformatf("job %0d: status OSD-0 but the correction is not the OSD-0 vector", pkt_job));
  endfunction

  // Posteriors after the last variable pass, from the model's trace.
  function bit posteriors(int bank, bit [255:0] s, int k, output int post[4096]);
    bit [4095:0] hd;
    bit [40959:0] packed_post;
    void'(lbo_model_bp_trace(bank, s, k, hd, packed_post));
    for (int j = 0; j < 4096; j++) post[j] = int'($signed(packed_post[10*j+:10]));
    return 1;
  endfunction

  // Consumer view: a packet counts only with indices 0 to NB in consecutive cycles. The state
  // is -1 between packets, -2 while a damaged packet is discarded, else the next index.
  function void consumer_beat();
    if (!(vif.cb.cor_tvalid && vif.cb.cor_tready)) begin
      if (consumer_next > 0) begin
        damaged_seen++;
        consumer_next = -2;
      end
      return;
    end
    if (vif.cb.cor_tuser == 0) begin
      if (consumer_next > 0) damaged_seen++;
      consumer_next = 1;
    end else if (consumer_next > 0 && consumer_next == int'(vif.cb.cor_tuser)) begin
      consumer_next++;
      if (vif.cb.cor_tlast) consumer_next = -1;
    end else begin
      if (consumer_next != -2) damaged_seen++;
      consumer_next = vif.cb.cor_tlast ? -1 : -2;
    end
  endfunction

  function void watch_correction(bit t_valid, longint unsigned t);
    longint unsigned next_time;
    if (pkt_active) begin
      if (!vif.cb.cor_tvalid) begin
        fail($sformatf("job %0d: beat %0d missing", pkt_job, pkt_next));
        pkt_active = 0;
      end else if (int'(vif.cb.cor_tuser) != pkt_next) begin
        fail($sformatf("job %0d: beat index %0d, expected %0d", pkt_job, vif.cb.cor_tuser, pkt_next
             ));
        pkt_active = 0;
      end else begin
        data_beat();
      end
    end else if (vif.cb.cor_tvalid) begin
      if (vif.cb.cor_tuser == 0) start_packet(t_valid, t);
      else fail($sformatf("data beat %0d outside a packet", vif.cb.cor_tuser));
    end
    consumer_beat();

    // Nothing predicted may pass unsent
    while (t_valid && lbo_model_peek_release_time(
        next_time
    ) && next_time <= t) begin
      int              job_id;
      longint unsigned release_time;
      int status, bank, iters, rank, scored;
      bit [4095:0] corr;
      void'(lbo_model_next_release(job_id, release_time, status, bank, iters, rank, scored, corr));
      fail($sformatf("job %0d: no header at %0d", job_id, release_time));
      foreach (jobs[k])
      if (!jobs[k].flushed) begin
        if (jobs[k].job_id == job_id) jobs.delete(k);
        break;
      end
    end
  endfunction

  // TABLE PORT
  // Every unit is stored in the cycle after its last beat. The model learns of the stored
  // units at the response. The lock is known from the register shadow and the jobs in flight,
  // except for a short window after a header while the released job may still hold its slot
  // for the H.e check. There BRESP tells a locked burst from a written one. The window counts
  // cycles, as the packet and its check do, since a backward step would stretch a window on
  // the time base and keep the units of a burst cut by reset from the model.
  // A table burst that reset cuts off keeps the units it stored before, although no response
  // comes, and a burst that the lock would refuse stores none. A unit whose last beat is taken
  // in the first cycle of reset is cleared with the logic in the next cycle and not stored.
  function bit unit_in_range(int table_base, int offset, bit [63:0] word);
    if (table_base == int'(lbo_pkg::TBL_PARAM_BASE) && offset == 0)
      return word[12:0] >= 1 && word[12:0] <= lbo_pkg::N_MAX && word[25:16] >= 1 &&
          word[25:16] <= lbo_pkg::M_MAX && word[38:32] >= 1 && word[38:32] <= lbo_pkg::L_MAX &&
          word[44:40] <= 16 && word[53:48] >= 1 && word[53:48] <= 32 && word[60:56] <= 16;
    if (table_base == int'(lbo_pkg::TBL_PARAM_BASE) && offset == 16)
      return word[10:8] <= lbo_pkg::ORDER_MAX && !(word[1] && word[2]) && !(word[0] && word[3]);
    if (table_base == int'(lbo_pkg::TBL_PARAM_BASE) && offset == 32)
      return word[12:0] >= 1 && word[12:0] <= lbo_pkg::N_MAX && word[24:16] <= lbo_pkg::M_MAX;
    if (table_base == int'(lbo_pkg::TBL_PARAM_BASE) && offset == 24)
      for (int g = 1; g < lbo_pkg::LAYER_BOUNDS; g++)
        if (word[9*g+:9] < word[9*(g-1)+:9]) return 0;
    if (table_base == int'(lbo_pkg::TBL_ALPHA_BASE))
      for (int k = 0; k < 8; k++) if (word[8*k+:8] > 8'd16) return 0;
    return 1;
  endfunction

  function void unit_stored(int bank, int offset, bit [63:0] word, longint unsigned t);
    int index;
    if (tb_table == int'(lbo_pkg::TBL_ALPHA_BASE)) begin
      index = (offset - int'(lbo_pkg::TBL_ALPHA_BASE)) / 8;
      alpha_table[bank][64*index+:64] = word;
      lbo_model_set_alpha(bank, alpha_table[bank]);
      alpha_writes++;
      return;
    end
    if (tb_table == int'(lbo_pkg::TBL_PARAM_BASE) && offset == 8) begin
      erase_on[bank]  = word[0];
      asched_on[bank] = word[1];
      erase_llr[bank] = int'($signed(word[15:8]));
      lbo_model_set_params2(bank, int'(erase_on[bank]), erase_llr[bank], int'(asched_on[bank]));
      params2_writes++;
      return;
    end
    if (tb_table == int'(lbo_pkg::TBL_PARAM_BASE) && offset == 16) begin
      param3_word[bank] = word;
      soft_on[bank]     = word[0];
      osd_e_on[bank]    = word[1];
      cluster_on[bank]  = word[2];
      order[bank]       = int'(word[10:8]);
      layers[bank]      = int'(word[14:12]) + 1;
      window_on[bank]   = word[3];
      if (lbo_model_set_param3_word(bank, word) != 0) begin
        model_refusal_mismatches++;
        fail($sformatf("PARAM3 %h of bank %0d: stored, but the model refuses it", word, bank));
      end
      params3_writes++;
      return;
    end
    if (tb_table == int'(lbo_pkg::TBL_PARAM_BASE) && offset == 24) begin
      param4_word[bank] = word;
      if (lbo_model_set_param4_word(bank, word) != 0) begin
        model_refusal_mismatches++;
        fail($sformatf("PARAM4 %h of bank %0d: stored, but the model refuses it", word, bank));
      end
      params4_writes++;
      return;
    end
    if (tb_table == int'(lbo_pkg::TBL_PARAM_BASE) && offset == 32) begin
      param5_word[bank] = word;
      commit_cols[bank] = int'(word[12:0]);
      shift_rows[bank]  = int'(word[24:16]);
      if (lbo_model_set_param5_word(bank, word) != 0) begin
        model_refusal_mismatches++;
        fail($sformatf("PARAM5 %h of bank %0d: stored, but the model refuses it", word, bank));
      end
      params5_writes++;
      return;
    end
    lbo_model_table_store(t, bank, offset, tb_unit);
    table_units_stored++;
  endfunction

  // A PARAM3 or PARAM4 unit that the range rule refuses must be refused by the model too,
  // which then keeps the bank's word.
  function void param_refused(int offset, bit [63:0] word);
    int bank;
    int model_refuses;
    bank = int'(tb_addr[lbo_pkg::TBL_BANK_BIT]);
    if (unit_in_range(0, offset, word)) return;  // refused for its strobes
    if (offset == 16) begin
      params3_refused++;
      if (word[1] && word[2]) cluster_refused++;
      if (word[0] && word[3]) window_refused++;
      model_refuses = lbo_model_set_param3_word(bank, word);
    end else if (offset == 32) begin
      params5_refused++;
      model_refuses = lbo_model_set_param5_word(bank, word);
    end else if (offset == 24) begin
      params4_refused++;
      model_refuses = lbo_model_set_param4_word(bank, word);
    end else begin
      return;
    end
    if (model_refuses == 0) begin
      model_refusal_mismatches++;
      fail($sformatf("PARAM word %h at %h of bank %0d: refused, but the model takes it", word,
                     offset, bank));
      params2_to_model(bank);
    end
  endfunction

  function void store_cut_units();
    if (tb_shape_ok && !tb_locked && !tb_lock_unsure)
      foreach (tb_store_time[k]) begin
        if (!tb_store_good[k]) continue;
        unit_stored(int'(tb_addr[lbo_pkg::TBL_BANK_BIT]), tb_store_offset[k], tb_store_data[k],
                    tb_store_time[k]);
      end
  endfunction

  function bit bank_has_job(int bank);
    foreach (jobs[k]) if (!jobs[k].flushed && jobs[k].bank == bank) return 1;
    return 0;
  endfunction

  function void watch_table(longint unsigned t);
    logic [lbo_pkg::TBL_OFFSET_W-1:0] offset;
    int                               words;
    int                               index;
    int                               bank;
    if (vif.cb.tbl_awvalid && vif.cb.tbl_awready) begin
      tb_addr  = vif.cb.tbl_awaddr;
      offset   = tb_addr[lbo_pkg::TBL_OFFSET_W-1:0];
      bank     = int'(tb_addr[lbo_pkg::TBL_BANK_BIT]);
      tb_table = int'(table_base(offset));
      tb_unit  = table_unit(tb_table);
      words    = table_words(tb_table);
      index = (int'(offset) - tb_table) / 8;
      tb_shape_ok = vif.cb.tbl_awburst == 2'd1 && vif.cb.tbl_awsize == 3'd3 &&
          (tb_addr >> (lbo_pkg::TBL_BANK_BIT + 1)) == 0 && offset[2:0] == 3'd0 &&
          index % tb_unit == 0 && (int'(vif.cb.tbl_awlen) + 1) % tb_unit == 0 &&
          index + int'(vif.cb.tbl_awlen) + 1 <= words;
      tb_locked = pending || bank == active_bank || bank_has_job(bank);
      tb_lock_unsure = !tb_locked && cycle <= hold_until[bank];
      tb_beat = 0;
      tb_unit_bad = 0;
      tb_any_bad = 0;
      tb_store_time.delete();
      tb_store_offset.delete();
      tb_store_good.delete();
      tb_store_data.delete();
    end
    if (vif.cb.tbl_wvalid && vif.cb.tbl_wready) begin
      int unit_offset;
      if (vif.cb.tbl_wstrb != 8'hff) tb_unit_bad = 1;
      if (tb_beat % tb_unit == 0) tb_store_data.push_back(vif.cb.tbl_wdata);
      tb_beat++;
      if (tb_beat % tb_unit == 0) begin
        unit_offset = int'(tb_addr[lbo_pkg::TBL_OFFSET_W-1:0]) + 8 * (tb_beat - tb_unit);
        if (!unit_in_range(tb_table, unit_offset - tb_table, tb_store_data[$])) tb_unit_bad = 1;
        if (tb_unit_bad) tb_any_bad = 1;
        tb_store_time.push_back(t + 1);
        tb_store_offset.push_back(unit_offset);
        tb_store_good.push_back(!tb_unit_bad);
        tb_unit_bad = 0;
      end
    end
    if (vif.cb.tbl_bvalid && vif.cb.tbl_bready) begin
      bit         written;
      logic [1:0] expect_resp;
      expect_resp = (!tb_shape_ok || tb_locked || tb_any_bad) ? 2'd2 : 2'd0;
      if (tb_lock_unsure && tb_shape_ok) begin
        // SLVERR on clean units here can only be the lock of a job still in its H.e check
        written = (vif.cb.tbl_bresp == 2'd0) || tb_any_bad;
        if (vif.cb.tbl_bresp != 2'd2 && tb_any_bad)
          fail($sformatf("table burst at %h with a refused unit: BRESP %0d, expected 2", tb_addr,
                         vif.cb.tbl_bresp));
      end else begin
        written = tb_shape_ok && !tb_locked;
        bresp_checked++;
        if (vif.cb.tbl_bresp != expect_resp)
          fail($sformatf("table burst at %h: BRESP %0d, expected %0d", tb_addr, vif.cb.tbl_bresp,
                         expect_resp));
      end
      if (tb_table == int'(lbo_pkg::TBL_ALPHA_BASE) && tb_shape_ok && !tb_locked)
        foreach (tb_store_good[k]) if (!tb_store_good[k]) alpha_refused++;
      if (tb_table == 0 && written)
        foreach (tb_store_good[k])
          if (!tb_store_good[k]) param_refused(tb_store_offset[k], tb_store_data[k]);
      if (tb_shape_ok && tb_locked && (tb_table == int'(lbo_pkg::TBL_ALPHA_BASE) ||
          (tb_table == 0 && tb_store_offset.size() > 0 && tb_store_offset[$] == 8)))
        locked_refusals++;
      if (written)
        foreach (tb_store_time[k]) begin
          if (!tb_store_good[k]) continue;
          unit_stored(int'(tb_addr[lbo_pkg::TBL_BANK_BIT]), tb_store_offset[k], tb_store_data[k],
                    tb_store_time[k]);
        end
      tb_store_time.delete();
      tb_store_offset.delete();
      tb_store_good.delete();
      tb_store_data.delete();
    end
  endfunction

  // MAIN LOOP
  task run();
    clear_state();
    forever begin
      longint unsigned t;
      bit              flush_next;
      bit              progress;
      @(vif.cb);
      cycle++;
      t = vif.cb.time_base;

      if (!vif.cb.rst_n) begin
        if (!in_reset) begin
          store_cut_units();
          clear_state();
        end
        in_reset    = 1;
        idle_cycles = 0;
        continue;
      end
      in_reset = 0;

      // Expected time: the previous time base plus one, none after a step
      prev_expected       = expected;
      prev_expected_valid = expected_valid;
      expected            = prev_time + 1;
      expected_valid      = prev_valid && !step_now;
      step_prev           = step_now;
      step_now            = prev_valid && (t != prev_time + 1);

      watch_control(t);
      if (pending && prev_expected_valid && prev_expected == retire_time) begin
        active_bank = pending_bank;
        pending     = 0;
      end

      // A step resolves a pending switch in its flush cycle, seen from the cycle after
      if (switch_resolving && cycle == switch_resolved_from) begin
        if (pending && switch_completes) active_bank = pending_bank;
        pending          = 0;
        switch_resolving = 0;
      end
      flush_next = watch_write_accept();

      // A step flushes in the next cycle, which sends no header. The model takes it ahead of
      // a frame decided in this cycle.
      if (step_now) begin
        time_steps++;
        switch_resolving     = pending;
        switch_completes     = (prev_time + 1 >= boundary);
        switch_resolved_from = cycle + 2;
        lbo_model_time_step(prev_time, t);
        flush_jobs(cycle, prev_time + 1);

        // The model moves its past onto the new time base, so units stored before the step
        // and not yet answered move with it.
        foreach (tb_store_time[k]) tb_store_time[k] += t - (prev_time + 1);
      end
      watch_syndrome(t);
      watch_table(t);
      watch_correction(expected_valid, expected);

      // A software flush acts in the next cycle, whose header still goes out. When that cycle
      // is also the flush cycle of a step, the step's records stand.
      if (flush_next && !step_now) begin
        foreach (jobs[k]) if (!jobs[k].flushed && jobs[k].release_time == t + 1) header_flushes++;
        last_flush_cycle_time = t + 1;
        lbo_model_flush(t + 1, 9);
        flush_jobs(cycle, t + 1);
      end
      prev_time  = t;
      prev_valid = 1;

      // Watchdog
      progress = (vif.cb.syn_tvalid && vif.cb.syn_tready) || vif.cb.cor_tvalid ||
        (vif.cb.ctl_bvalid && vif.cb.ctl_bready) || (vif.cb.ctl_rvalid && vif.cb.ctl_rready) ||
        (vif.cb.tbl_wvalid && vif.cb.tbl_wready) || (vif.cb.tbl_bvalid && vif.cb.tbl_bready);
      idle_cycles = progress ? 0 : idle_cycles + 1;
      if (idle_cycles > watchdog_limit && !watchdog_fired) begin
        watchdog_fired = 1;
        fail($sformatf("watchdog: no transfer on any port for %0d cycles", watchdog_limit));
      end
    end
  endtask

endclass
