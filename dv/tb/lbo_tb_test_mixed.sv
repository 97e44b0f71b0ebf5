// Random traffic mixed with time-base steps, flushes, bank switches, lost beats, resets and
// injected memory errors.

typedef class lbo_tb_test;

// EVENT KINDS AND JOB PHASES
// The phase codes are the reference model's LBO_PH_* codes.
typedef enum int {
  MIX_STEP_FORWARD,
  MIX_STEP_BACK,
  MIX_FLUSH,
  MIX_SWITCH,
  MIX_TREADY,
  MIX_RESET,
  MIX_INJECT,
  MIX_STOP,
  MIX_CUT_GRANT
} lbo_tb_mix_event_e;

localparam int MIX_KINDS = 7;  // kinds with phase bins
localparam int MIX_EVENTS = 9;
localparam int MIX_PH_WAIT = 0;
localparam int MIX_PH_BP = 1;
localparam int MIX_PH_ELIM = 2;
localparam int MIX_PH_SWEEP = 3;
localparam int MIX_PH_CUTOFF = 4;
localparam int MIX_PH_RELEASE = 5;
localparam int MIX_PH_PACKET = 6;
localparam int MIX_PH_CHECK = 7;
localparam int MIX_PH_DONE = 8;
localparam int MIX_AIMED_PHASES = 8;  // every phase but done
localparam int MIX_PHASES = 9;
localparam int MIX_JOB_ERASE = 0;  // a job of an ERASE bank in flight
localparam int MIX_JOB_ASCHED = 1;  // a job of an ASCHED bank in flight
localparam int MIX_JOB_SOFT = 2;  // a job of a SOFT bank in flight
localparam int MIX_JOB_OSDE = 3;  // a job of an OSD_E bank in flight
localparam int MIX_JOB_LAYERED = 4;  // a job of a bank with LAYERS set in flight
localparam int MIX_JOB_CLUSTER = 5;  // a job of a CLUSTER bank in flight
localparam int MIX_JOB_LARGE = 6;  // a job of a bank with N above N_OSD in flight
localparam int MIX_JOB_WINDOW = 7;  // a job of a WINDOW bank in flight
localparam int MIX_JOB_KINDS = 8;

// CHAIN EVENTS OF WINDOW BANKS
localparam int MIX_CHAIN_START = 0;  // START job admitted
localparam int MIX_CHAIN_MEND = 1;  // START job admitted after a reason 14 since the last START
localparam int MIX_CHAIN_REJECT14 = 2;  // window frame refused for a broken chain
localparam int MIX_CHAIN_REJECT = 3;  // window frame rejected with reason 1 to 7
localparam int MIX_CHAIN_BEHIND = 4;  // window job admitted with another window job in a slot
localparam int MIX_CHAIN_VOID = 5;  // window check voided by a UE
localparam int MIX_CHAIN_CUT_WAITING = 6;  // window job cut off before its BP
localparam int MIX_CHAIN_EVENTS = 7;

// STOPS AT COLUMN-STORE WRITES
localparam int MIX_STOP_FLUSH = 0;
localparam int MIX_STOP_STEP = 1;
localparam int MIX_STOP_CUTOFF = 2;
localparam int MIX_STOP_KINDS = 3;
localparam int MIX_OFFSET_FIRST = -3;  // stop cycle less the write cycle
localparam int MIX_OFFSETS = 5;  // -3 to +1
localparam int MIX_WORD_FULL = 0;
localparam int MIX_WORD_PART = 1;

// CUTOFF OF A WAITING WINDOW JOB AT ITS BP GRANT
localparam int MIX_GRANT_FIRST = -1;  // cutoff less the cycle its BP would start
localparam int MIX_GRANT_OFFSETS = 3;  // -1 to +1

class lbo_tb_mixed;

  // LANDINGS, COUNTED BY THE COVER MODULE
  static bit active;
  static int landed[MIX_KINDS][MIX_PHASES];
  static int landed_on_kind[MIX_KINDS][MIX_JOB_KINDS];
  static int landed_large[MIX_KINDS][MIX_PHASES];  // every job in flight of a large bank
  static int landed_chain[MIX_CHAIN_EVENTS];
  static int landed_stop[MIX_STOP_KINDS][MIX_OFFSETS];
  static int landed_stop_word[2][MIX_OFFSETS];  // full and part word
  static int landed_grant[MIX_GRANT_OFFSETS];

  lbo_tb_test t;
  lbo_tb_case code[2];
  int full;
  int jobs;
  int rate[MIX_EVENTS];  // events per 100 jobs
  int planned[MIX_EVENTS];
  int performed[MIX_EVENTS];
  mailbox #(int) requests[MIX_EVENTS];
  int busy;
  semaphore step_lock;
  semaphore sequence_lock;  // register sequences that a reset must not split
  semaphore table_lock;  // held by a switch from its arm until it ends
  int resets;
  semaphore frame_lock;  // held by a column-store arm, so that no job is admitted meanwhile
  bit hold[2];  // bank kept from background rewrites until a job of it has left
  bit carry[2];  // injection armed for the next background pass of the bank
  int injected[4][2];  // by RAM, single and double
  int injections_reset;  // armed injections that a reset cleared
  int missed;  // injections that found no write to aim at
  bit frames_done;
  int before_reset[string];  // scoreboard tallies that a reset clears
  longint unsigned cycle;
  longint unsigned last_header_cycle[2];
  bit stop_watch;
  int params2_loads;  // background passes that rewrote PARAM2
  int params3_loads;  // background passes that rewrote PARAM3
  int layered_loads;  // PARAM3 loads with LAYERS set
  int cluster_loads;  // PARAM3 loads with CLUSTER set
  int param_refusals;  // PARAM3 or PARAM4 words sent to be refused
  int mixed_switches;  // switches armed between banks of different kinds
  int kind_faults;  // frames sent with the wrong kind bits
  lbo_tb_case regular[2];  // each bank's code from the bring-up
  lbo_tb_case large_code;  // code of more than N_OSD columns, null where the build has none
  int large_loads;  // background passes that swapped a bank's code
  int large_frames;
  int window_rate;  // PARAM3 loads with WINDOW, per 100 loads without SOFT
  int window_loads;
  bit window_loaded;  // the last pass set WINDOW
  int start_frames;  // START frames sent to window banks
  int start_on_plain;  // START frames sent to banks without WINDOW
  int stop_frames;  // frames sent by the stop events
  int stops_spoilt;  // aimed stops that missed their bin
  int offsets[2][$];  // offsets still to deal, for the first job and the second
  bit stop_arm_left;  // a stop event's arm may still be in force
  int grant_frames;  // frames sent by the grant events
  int grants_spoilt;  // grant events that missed their bin
  int grant_offsets[$];  // offsets still to deal

  function new(lbo_tb_test t);
    this.t        = t;
    step_lock     = new(1);
    sequence_lock = new(1);
    table_lock    = new(1);
    frame_lock    = new(1);
    for (int k = 0; k < MIX_EVENTS; k++) requests[k] = new();
  endfunction

  // NAMES AND KNOBS
  static function string kind_name(int kind);
    case (kind)
      MIX_STEP_FORWARD: return "step_forward";
      MIX_STEP_BACK:    return "step_back";
      MIX_FLUSH:        return "flush";
      MIX_SWITCH:       return "switch";
      MIX_TREADY:       return "tready";
      MIX_RESET:        return "reset";
      MIX_INJECT:       return "inject";
      MIX_STOP:         return "stop";
      default:          return "cut_grant";
    endcase
  endfunction

  static function string job_kind_name(int kind);
    case (kind)
      MIX_JOB_ERASE:  return "erase";
      MIX_JOB_ASCHED: return "asched";
      MIX_JOB_SOFT:    return "soft";
      MIX_JOB_OSDE:    return "osde";
      MIX_JOB_LAYERED: return "layered";
      MIX_JOB_CLUSTER: return "cluster";
      MIX_JOB_LARGE:   return "large";
      default:         return "window";
    endcase
  endfunction

  static function string chain_name(int event_kind);
    case (event_kind)
      MIX_CHAIN_START:    return "start";
      MIX_CHAIN_MEND:     return "mend";
      MIX_CHAIN_REJECT14: return "reject14";
      MIX_CHAIN_REJECT:   return "reject";
      MIX_CHAIN_BEHIND:   return "behind";
      MIX_CHAIN_VOID:     return "void";
      default:            return "cut_waiting";
    endcase
  endfunction

  static function string stop_name(int kind);
    case (kind)
      MIX_STOP_FLUSH: return "flush";
      MIX_STOP_STEP:  return "step";
      default:        return "cutoff";
    endcase
  endfunction

  static function string offset_name(int index);
    case (index + MIX_OFFSET_FIRST)
      -3:      return "before3";
      -2:      return "before2";
      -1:      return "before1";
      0:       return "on";
      default: return "after1";
    endcase
  endfunction

  static function string phase_name(int phase);
    case (phase)
      MIX_PH_WAIT:    return "wait";
      MIX_PH_BP:      return "bp";
      MIX_PH_ELIM:    return "elim";
      MIX_PH_SWEEP:   return "sweep";
      MIX_PH_CUTOFF:  return "cutoff";
      MIX_PH_RELEASE: return "release";
      MIX_PH_PACKET:  return "packet";
      MIX_PH_CHECK:   return "check";
      default:        return "done";
    endcase
  endfunction

  function void read_knobs();
    int value;
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 40;
    rate = '{10, 10, 10, 10, 15, 10, 50, 10, 5};
    if ($value$plusargs("MIX_STEP_FORWARD=%d", value)) rate[MIX_STEP_FORWARD] = value;
    if ($value$plusargs("MIX_STEP_BACK=%d", value)) rate[MIX_STEP_BACK] = value;
    if ($value$plusargs("MIX_FLUSH=%d", value)) rate[MIX_FLUSH] = value;
    if ($value$plusargs("MIX_SWITCH=%d", value)) rate[MIX_SWITCH] = value;
    if ($value$plusargs("MIX_TREADY=%d", value)) rate[MIX_TREADY] = value;
    if ($value$plusargs("MIX_RESET=%d", value)) rate[MIX_RESET] = value;
    if ($value$plusargs("MIX_INJECT=%d", value)) rate[MIX_INJECT] = value;
    if ($value$plusargs("MIX_STOP=%d", value)) rate[MIX_STOP] = value;
    if ($value$plusargs("MIX_CUT_GRANT=%d", value)) rate[MIX_CUT_GRANT] = value;
    if (!$value$plusargs("MIX_WINDOW=%d", window_rate)) window_rate = 70;
  endfunction

  // Each kind gets rate x jobs / 100 events, each requested after a random job. Resets come
  // in the first three quarters, so that the checks at the end see traffic since the last one.
  function void plan(ref int after_job[MIX_EVENTS][$]);
    int last;
    for (int k = 0; k < MIX_EVENTS; k++) begin
      planned[k] = (rate[k] * jobs + 50) / 100;
      last = (k == MIX_RESET) ? jobs * 3 / 4 : jobs - 1;
      after_job[k].delete();
      for (int e = 0; e < planned[k]; e++) after_job[k].push_back($urandom_range(last));
    end
  endfunction

  // AIMING
  // Three events in four are aimed at a cycle in which some job in flight is in a phase drawn
  // at random, as the model predicts it. While no job reaches that phase the search is
  // repeated as new frames arrive, for a while. The rest land at random. The task returns
  // `ahead` cycles before the aimed cycle, and an aim that another event has spoilt by then
  // (a flushed job, say) is made again.
  task aim(int ahead, output longint unsigned x);
    int phase;
    int lead;
    bit reached;
    lead = ahead + 2;
    if ($urandom_range(3) != 0) begin
      phase = $urandom_range(MIX_AIMED_PHASES - 1);
      for (int tries = 0; tries < 60; tries++) begin
        if (find_phase(phase, t.now() + longint'(lead), x)) begin
          wait_for(x - longint'(ahead), reached);
          if (reached && (lbo_model_phases(x) >> phase & 1)) return;
        end else begin
          t.cycles(50);
        end
      end
    end
    do begin
      x = t.now() + longint'(lead) + longint'($urandom_range(1500));
      wait_for(x - longint'(ahead), reached);
    end while (!reached);
  endtask

  function bit find_phase(int phase, longint unsigned base, output longint unsigned x);
    longint unsigned first;
    longint unsigned last;
    for (first = base; first < base + 4000; first++)
    if (lbo_model_phases(first) >> phase & 1) break;
    if (first >= base + 4000) return 0;
    last = first;
    while (last < first + 2000 && (lbo_model_phases(last + 1) >> phase & 1)) last++;
    x = first + longint'($urandom_range(int'(last - first)));
    if (t.sb.verbose)
      t.sb.note($sformatf("aim at %0d, %s from %0d to %0d", x, phase_name(phase), first, last));
    return 1;
  endfunction

  // Waits the cycles to the time base given, counted now so that a step on the way cannot
  // stall the wait, and reports whether the time base reached it.
  task automatic wait_for(longint unsigned target, output bit reached);
    longint unsigned at;
    at = t.now();
    if (target > at && target - at < 100_000) t.cycles(int'(target - at));
    reached = (t.now() == target);
  endtask

  // EVENTS
  task perform(int kind);
    case (kind)
      MIX_STEP_FORWARD: step(1);
      MIX_STEP_BACK:    step(0);
      MIX_FLUSH:        flush();
      MIX_SWITCH:       switch_banks();
      MIX_TREADY:       drop_ready();
      MIX_RESET:        reset_block();
      MIX_INJECT:       inject();
      MIX_STOP:         stop_at_write();
      default:          cut_at_grant();
    endcase
    performed[kind]++;
  endtask

  task step(bit forward);
    longint unsigned x;
    step_lock.get();
    aim(3, x);
    step_at(x, forward);
    step_lock.put();
  endtask

  // The step cycle has the expected time x and the time base x + jump. It is armed two
  // cycles ahead.
  task step_at(longint unsigned x, bit forward);
    longint signed jump;
    jump = ($urandom_range(1) == 0) ? $urandom_range(1, 64) : $urandom_range(1000, 100_000);
    if (!forward) jump = -jump;
    if (t.sb.verbose) t.sb.note($sformatf("step after %0d to %0d", x - 1, x + jump));
    t.sys.step_after = x - 1;
    t.sys.step_to    = x + jump;
    t.sys.step_armed = 1'b1;
    while (t.sys.step_armed && !t.sb.watchdog_fired) t.cycles(1);
    t.cycles(2);
  endtask

  // The write is offered two cycles ahead, so the flush cycle is x unless the port is busy.
  task flush();
    longint unsigned       x;
    logic            [1:0] resp;
    aim(2, x);
    t.ctl.write(lbo_tb_test::REG_CTRL, {30'h0, 1'b1, t.sb.enable}, resp, 1);
  endtask

  // TREADY low for one beat or several from x
  task drop_ready();
    longint unsigned x;
    int              length;
    aim(2, x);
    length = ($urandom_range(1) == 0) ? 1 : $urandom_range(2, 6);
    for (int k = 0; k < length; k++) t.sink.drop_at(x + longint'(k));
    t.cycles(length + 2);
  endtask

  // The boundary B is aimed, so frames captured on either side of it are in flight together.
  // Table writes wait until the switch has ended.
  task switch_banks();
    longint unsigned       b;
    logic            [1:0] resp;
    table_lock.get();
    aim(60, b);
    sequence_lock.get();
    t.ctl.write(lbo_tb_test::REG_SWITCH_LO, b[31:0], resp);
    t.ctl.write(lbo_tb_test::REG_SWITCH_HI, b[63:32], resp);
    t.ctl.write(lbo_tb_test::REG_SWITCH_ARM, 1, resp);
    if (resp == 2'd0 && bank_kind(0) != bank_kind(1)) mixed_switches++;
    sequence_lock.put();
    t.cycles(2);
    while (t.sb.pending && !t.sb.watchdog_fired) t.cycles(1);

    // A frame whose header was in a step cycle that resolved the switch can still be bound to
    // the old bank, so the tables wait for its decision.
    t.cycles(40);
    table_lock.put();
  endtask

  // The first reset cycle is x, and the block is set up again once reset ends.
  task reset_block();
    longint unsigned x;
    int              length;
    aim(1, x);
    sequence_lock.get();
    resets++;
    keep_tallies();
    if (lbo_model_inject_status(t.now()) & 1) injections_reset++;
    carry  = '{0, 0};
    length = $urandom_range(1, 8);
    if (t.sb.verbose) t.sb.note($sformatf("reset for %0d cycles", length));
    t.sys.rst_n <= 1'b0;
    t.cycles(length);
    t.sys.rst_n <= 1'b1;
    t.cycles(2);
    set_up();
    sequence_lock.put();
  endtask

  function void keep_tallies();
    before_reset["overflows"] += t.sb.overflows;
    before_reset["flushed"] += t.sb.flushed;
    before_reset["time_steps"] += t.sb.time_steps;
    before_reset["accepted"] += t.sb.accepted;
  endfunction

  task set_up();
    logic [1:0] resp;
    t.ctl.write(lbo_tb_test::REG_BANK_CTRL, 32'h3, resp);
    t.ctl.write(lbo_tb_test::REG_DELAY, full, resp);
    t.ctl.write(lbo_tb_test::REG_IRQ_ENABLE, 32'h9f, resp);
    t.ctl.write(lbo_tb_test::REG_CTRL, 32'h1, resp);
  endtask

  // ERROR INJECTION
  // One or two bits, a data bit and a check bit for a double, in a random RAM.
  //
  // A column-store arm that a stop event left in force goes first to the next job that
  // writes the column store, as the event's own arms do. The model cannot place another
  // MEM_INJECT write while it is in force and an earlier job has writes to come.
  task inject();
    int ram;
    int bit0;
    int bit1;
    bit armed;
    while (arm_left() && !t.sb.watchdog_fired) t.cycles(20);
    ram = $urandom_range(3);
    draw_bits(bit0, bit1);
    if (ram == lbo_tb_test::RAM_CSTORE) inject_column_store(bit0, bit1, armed);
    else inject_table(ram, bit0, bit1, armed);
    if (armed) injected[ram][bit1>=0]++;
    else missed++;
  endtask

  function void draw_bits(output int bit0, output int bit1);
    bit0 = ($urandom_range(3) == 0) ? 64 + $urandom_range(7) : $urandom_range(31);
    bit1 = -1;
    if ($urandom_range(1)) begin
      bit1 = 64 + $urandom_range(7);
      if (bit1 == bit0) bit1 = (bit0 == 71) ? 64 : bit0 + 1;
    end
  endfunction

  // A table error goes into a counted chunk of the inactive bank, stored by a rewrite of its
  // unit or by the next background pass. A rewrite is aimed like the other events, about
  // 16 cycles being its arm and burst. The bank is then held from background rewrites until
  // one of its jobs has left, because the next pass would otherwise clean the word before
  // any job reads it. Half of them are followed by a switch to that bank.
  task inject_table(int ram, int bit0, int bit1, output bit armed);
    longint unsigned x;
    int              bank;
    int              word;
    int              chunk;
    bit              rewrite;
    armed   = 0;
    rewrite = $urandom_range(1);
    table_lock.get();
    for (int tries = 0; tries < 100 && !armed; tries++) begin
      if (rewrite && tries == 0) aim(16, x);
      bank = 1 - t.sb.active_bank;
      if (bank_quiet(bank)) begin
        sequence_lock.get();
        if (bank == 1 - t.sb.active_bank && bank_quiet(bank) && !arm_left()) begin
          t.pick_target(code[bank], ram, word, chunk);
          if (t.sb.verbose)
            t.sb.note($sformatf(
                      "inject RAM %0d bank %0d word %0d chunk %0d bits %0d %0d",
                      ram,
                      bank,
                      word,
                      chunk,
                      bit0,
                      bit1
                      ));
          t.inject_arm(ram, bank, chunk, bit0, bit1);
          if (rewrite) begin
            t.rewrite_unit(code[bank], bank, ram, word, chunk);
            hold[bank] = 1;
          end else begin
            carry[bank] = 1;
          end
          armed = 1;
        end
        sequence_lock.put();
      end
      if (!armed) t.cycles(50);
    end
    table_lock.put();
    if (armed && $urandom_range(1)) switch_banks();
  endtask

  // The model can place a column-store arm only while no job but the last admitted one has
  // writes to come. The arm is made past the last job's handover, which lies at least
  // `lead` cycles before its first write, with frames held back until it has taken effect.
  // After 100 tries without that window it is also made with no job in flight, and then
  // lands in the next job that writes the column store.
  task inject_column_store(int bit0, int bit1, output bit armed);
    longint unsigned first;
    longint unsigned last;
    longint unsigned target;
    int              lead;
    int              chunk;
    int              words;
    chunk = $urandom_range(lbo_pkg::CSTORE_CHUNKS - 1);
    lead  = lbo_pkg::SORT_CYCLES_MAX - lbo_pkg::SORT_FILL + lbo_pkg::N_OSD + 22;
    armed = 0;
    for (int tries = 0; tries < 300 && !armed && !t.sb.watchdog_fired; tries++) begin
      frame_lock.get();
      t.cycles(3);
      first = lbo_model_cstore_write(0);
      words = 0;
      while (words < lbo_pkg::N_OSD / 8 && lbo_model_cstore_write(words) != 0) words++;
      last = (words > 0) ? lbo_model_cstore_write(words - 1) : 0;

      // Wait for the handover when it is near
      if (first != 0 && first > t.now() + longint'(lead) && first < t.now() + longint'(lead) + 1000)
        t.cycles(int'(first - t.now()) - lead + 1);
      if (first != 0 && t.now() + longint'(lead) > first && last > t.now() + 20) begin
        target = lbo_model_cstore_write($urandom_range(words - 1));
        if (target > t.now() + 20) t.cycles($urandom_range(int'(target - t.now()) - 20));
        arm_column_store(chunk, bit0, bit1);
        armed = 1;
      end else if (tries >= 100 && idle(40)) begin
        arm_column_store(chunk, bit0, bit1);
        armed = 1;
      end
      frame_lock.put();
      if (!armed) t.cycles(40);
    end

    // The next MEM_INJECT write would replace an arm still in force, which the model cannot
    // place while an earlier job has column-store writes to come, so the thread waits for the
    // write that takes it, or for the end of the frames and of every job.
    while (!t.sb.watchdog_fired && arm_in_force() && !(frames_done && idle(40))) t.cycles(20);
  endtask

  function bit arm_in_force();
    return 1'(lbo_model_inject_status(t.now()));
  endfunction

  function bit arm_left();
    if (stop_arm_left && !arm_in_force()) stop_arm_left = 0;
    return stop_arm_left && !(frames_done && idle(40));
  endfunction

  task arm_column_store(int chunk, int bit0, int bit1);
    sequence_lock.get();
    if (t.sb.verbose)
      t.sb.note($sformatf("inject column store chunk %0d bits %0d %0d", chunk, bit0, bit1));
    t.inject_arm(lbo_tb_test::RAM_CSTORE, 0, chunk, bit0, bit1);
    sequence_lock.put();
  endtask

  // No job in flight from now for the cycles given, as the model predicts
  function bit idle(int cycles);
    for (int k = 0; k < cycles; k++) if (lbo_model_phases(t.now() + longint'(k)) != 0) return 0;
    return 1;
  endfunction

  // STOPS AT COLUMN-STORE WRITES
  // An event sends two jobs of its own, each with no other job in flight and with a
  // column-store injection armed for one of its words. The first is stopped by a software
  // flush or a time-base step whose flush cycle is that word's write cycle plus an offset
  // from -3 to +1. The second carries the same frame, so it writes its words at the same
  // cycles after its decision beat, and its D puts the cutoff at such an offset from a
  // write. Other steps, table writes, switches and frames wait while the event runs.
  //
  // A first job that writes no word is flushed at once, and the event tries again later, up
  // to four times, because a table UE can stop the BP of every job of the active bank until
  // the bank has been switched out and rewritten.
  task stop_at_write();
    lbo_tb_case      c;
    lbo_tb_frame     first;
    longint unsigned writes[$];
    longint unsigned handover;
    int              delay;
    bit              ok;
    bit              idle_again;
    ok = 0;
    for (int tries = 0; tries < 4 && !ok && !t.sb.watchdog_fired; tries++) begin
      if (tries > 0) t.cycles($urandom_range(500, 1500));
      step_lock.get();
      table_lock.get();
      frame_lock.get();
      delay = t.sb.delay;
      c     = code[t.sb.active_bank];
      send_first(c, first, writes, handover, ok);
      if (ok) begin
        stop_first(c, writes);
        wait_idle(idle_again);
        if (idle_again) cut_second(c, first, writes, handover);
        stop_arm_left = 1;
      end
      t.wr(lbo_tb_test::REG_DELAY, delay);
      frame_lock.put();
      table_lock.put();
      step_lock.put();
    end
  endtask

  // A frame sent once no job is in flight, with D long enough for all its writes. Gives the
  // job's write cycle of each word and its handover, or flushes it when it writes none or
  // its load reads a dense UE.
  task automatic send_first(lbo_tb_case c, output lbo_tb_frame f, ref longint unsigned writes[$],
                            output longint unsigned handover, output bit ok);
    logic [1:0] resp;
    wait_idle(ok);
    if (!ok) return;
    t.wr(lbo_tb_test::REG_DELAY, full);
    f = stop_frame(c);
    send_admitted(f, ok);
    writes.delete();
    while (ok && writes.size() < lbo_pkg::N_OSD / 8 && lbo_model_cstore_write(writes.size()) != 0)
      writes.push_back(lbo_model_cstore_write(writes.size()));
    ok = ok && writes.size() > 0 && !dense_ue(writes[writes.size()-1]);
    if (ok) handover = elim_start(f.t_last, writes[0]);
    else t.ctl.write(lbo_tb_test::REG_CTRL, {30'h0, 1'b1, t.sb.enable}, resp, 1);
  endtask

  // The first job is stopped by a flush or a step aimed at a write
  task automatic stop_first(lbo_tb_case c, ref longint unsigned writes[$]);
    int              kind;
    int              offset;
    int              word;
    int              resets_before;
    bit              part;
    bit              aimed;
    bit              reached;
    longint unsigned stop;
    logic            [1:0] resp;
    kind          = $urandom_range(MIX_STOP_STEP);
    offset        = deal_offset(0);
    word          = pick_word(c, writes, (kind == MIX_STOP_FLUSH) ? 4 - offset : 6 - offset, part);
    resets_before = resets;
    arm_for_word(writes, word, aimed);
    stop = writes[word] + longint'(offset);
    if (kind == MIX_STOP_FLUSH) begin
      wait_for(stop - 2, reached);
      aimed = aimed && reached && in_force(writes, word) && still_due(writes[word]);
      if (reached) t.ctl.write(lbo_tb_test::REG_CTRL, {30'h0, 1'b1, t.sb.enable}, resp, 1);
      stop = t.sb.last_flush_cycle_time;
    end else begin
      wait_for(stop - 4, reached);
      aimed = aimed && reached && in_force(writes, word) && still_due(writes[word]);
      if (reached) step_at(stop - 1, $urandom_range(1));
    end

    // A job that was not stopped can still act at E0 between the register reads
    if (reached) begin
      t.cycles(8);
      check_after_stop();
    end
    if (aimed && resets == resets_before) land_stop(kind, longint'(stop - writes[word]), part);
    else stops_spoilt++;
  endtask

  // The second job takes the first one's frame again, with the cutoff aimed at a write. Its
  // handover confirms that its writes follow its decision beat as the first job's did.
  task automatic cut_second(lbo_tb_case c, lbo_tb_frame first, ref longint unsigned writes[$],
                            input longint unsigned handover);
    lbo_tb_frame     f;
    longint unsigned moved[$];
    longint unsigned flush_before;
    int              offset;
    int              word;
    int              delay;
    int              resets_before;
    bit              part;
    bit              aimed;
    bit              reached;
    logic            [1:0] resp;
    offset        = deal_offset(1);
    word          = pick_word(c, writes, 1, part);
    delay         = int'(writes[word] - first.capture) + offset + 8;
    resets_before = resets;
    flush_before  = t.sb.last_flush_cycle_time;
    t.ctl.write(lbo_tb_test::REG_DELAY, delay, resp);
    f = copy_frame(first, c);
    send_admitted(f, aimed);
    foreach (writes[k]) moved.push_back(f.t_last + (writes[k] - first.t_last));
    aimed = aimed && resp == 2'd0 && f.t_last - f.capture == first.t_last - first.capture &&
        elim_start(f.t_last, moved[word]) - f.t_last == handover - first.t_last;
    if (!aimed) begin
      stops_spoilt++;
      return;
    end
    arm_for_word(moved, word, aimed);
    wait_for(moved[word] + 6, reached);
    aimed = aimed && reached && in_force(moved, word) && resets == resets_before &&
        t.sb.last_flush_cycle_time == flush_before;

    // The registers are read once the job has left, because the adjacency act at the end of
    // its H.e check could fall between the reads of a capture's INFO and ADDR
    wait_idle(reached);
    check_after_stop();
    if (aimed) land_stop(MIX_STOP_CUTOFF, longint'(f.capture + delay - 8 - moved[word]), part);
    else stops_spoilt++;
  endtask

  // Waits, with frames held back, until the model has no job in flight
  task automatic wait_idle(output bit ok);
    ok = 0;
    for (int tries = 0; tries < 500 && !ok && !t.sb.watchdog_fired; tries++) begin
      ok = idle(40);
      if (!ok) t.cycles(20);
    end
  endtask

  // A syndrome that BP seldom solves, on a START frame for a window bank
  function lbo_tb_frame stop_frame(lbo_tb_case c);
    lbo_tb_frame f;
    int          bank;
    bank = t.sb.active_bank;
    if ($urandom_range(1)) f = t.make_frame(c, c.random_syndrome());
    else f = t.make_frame(c, c.syndrome_of(c.random_error($urandom_range(7, c.n / 4 + 7))));
    dress(f, c, bank);
    f.start = t.sb.window_on[bank];
    if (f.start) start_frames++;
    f.lag = $urandom_range(2, 20);
    return f;
  endfunction

  // The same frame under a new job ID, also without beat gaps
  function lbo_tb_frame copy_frame(lbo_tb_frame f, lbo_tb_case c);
    lbo_tb_frame copy;
    copy             = t.make_frame(c, f.syndrome);
    copy.beats       = f.beats;
    copy.erase_map   = f.erase_map;
    copy.map_beats   = f.map_beats;
    copy.soft_frame  = f.soft_frame;
    copy.soft_values = f.soft_values;
    copy.start       = f.start;
    copy.lag         = f.lag;
    if (copy.start) start_frames++;
    return copy;
  endfunction

  task automatic send_admitted(lbo_tb_frame f, output bit ok);
    stop_frames++;
    t.send(f);
    t.cycles(2);
    ok = !f.aborted && t.sb.last_job.job_id == f.job_id && t.sb.last_reason == 0;
  endtask

  // First cycle from `from` to `last` in which the model has a job in the elimination
  function longint unsigned elim_start(longint unsigned from, longint unsigned last);
    for (longint unsigned x = from; x <= last; x++)
    if (lbo_model_phases(x) >> MIX_PH_ELIM & 1) return x;
    return 0;
  endfunction

  // A UE act at E0, which only the load of the dense image makes. The elimination then works
  // on a column that the specification does not give, and the model places the writes as
  // for the stored one.
  function bit dense_ue(longint unsigned last_write);
    longint unsigned e0;
    e0 = last_write;
    while (lbo_model_phases(e0 + 1) >> MIX_PH_ELIM & 1) e0++;
    return lbo_model_mem_count(e0 + 2, 1) > lbo_model_mem_count(e0 + 1, 1);
  endfunction

  // The job still has the write planned
  function bit still_due(longint unsigned write);
    return 1'(lbo_model_phases(write) >> MIX_PH_ELIM);
  endfunction

  // The arm took effect no earlier than the write of the word before, and is in force for
  // the word
  function bit in_force(ref longint unsigned writes[$], input int word);
    return (word == 0 || t.sb.last_inject_time >= writes[word-1]) &&
        (lbo_model_inject_status(writes[word]) & 1);
  endfunction

  // The part word one time in three where the job has one, else a full word. The words of a
  // code wider than N_OSD are counted as full only up to N_OSD - M entries, which every
  // such job has. A word after the first needs room after the write before it for a flush
  // write or a step armed after the arm.
  function int pick_word(lbo_tb_case c, ref longint unsigned writes[$], input int room,
                         output bit part);
    int entries;
    int full_words;
    int word;
    bit has_part;
    entries    = (c.n <= lbo_pkg::N_OSD) ? c.n - c.rank : lbo_pkg::N_OSD - c.m;
    full_words = entries / 8;
    has_part   = c.n <= lbo_pkg::N_OSD && entries % 8 != 0 && writes.size() == full_words + 1;
    if (full_words > writes.size()) full_words = writes.size();
    part = has_part &&
        (full_words == 0 || ($urandom_range(2) == 0 && roomy(writes, full_words, room)));
    if (part) return full_words;
    word = (full_words > 0) ? $urandom_range(full_words - 1) : 0;
    return roomy(writes, word, room) ? word : 0;
  endfunction

  function bit roomy(ref longint unsigned writes[$], input int word, input int room);
    return word == 0 || writes[word] >= writes[word-1] + longint'(room);
  endfunction

  // Arms a column-store injection that takes effect in the cycle of the write of the word
  // before, which it does not take, or at once for word 0. The word given is then the next
  // write it can take, even when it follows the one before in the next cycle.
  task automatic arm_for_word(ref longint unsigned writes[$], input int word, output bit armed);
    int         bit0;
    int         bit1;
    int         chunk;
    bit         reached;
    logic [1:0] resp;
    draw_bits(bit0, bit1);
    chunk   = $urandom_range(lbo_pkg::CSTORE_CHUNKS - 1);
    reached = 1;
    if (word > 0) wait_for(writes[word-1] - 2, reached);
    sequence_lock.get();
    if (t.sb.verbose)
      t.sb.note($sformatf("stop: word %0d written at %0d, bits %0d %0d", word, writes[word], bit0,
                          bit1));
    t.ctl.write(lbo_tb_test::REG_MEM_INJECT, t.inject_value(lbo_tb_test::RAM_CSTORE, 0, chunk, bit0,
                                                             bit1), resp, 1);
    sequence_lock.put();
    armed = reached && resp == 2'd0;
  endtask

  // The memory registers, once the write that the stop drops is due
  task check_after_stop();
    sequence_lock.get();
    t.check_mem_regs();
    sequence_lock.put();
  endtask

  // Offsets come from a shuffled deck of all five, so that a few events cover them
  function int deal_offset(int which);
    if (offsets[which].size() == 0) begin
      for (int k = 0; k < MIX_OFFSETS; k++) offsets[which].push_back(MIX_OFFSET_FIRST + k);
      for (int k = MIX_OFFSETS - 1; k > 0; k--) begin
        int j;
        int x;
        j                    = $urandom_range(k);
        x                    = offsets[which][k];
        offsets[which][k]    = offsets[which][j];
        offsets[which][j]    = x;
      end
    end
    return offsets[which].pop_front();
  endfunction

  function void land_stop(int kind, longint signed offset, bit part);
    int index;
    index = int'(offset) - MIX_OFFSET_FIRST;
    if (t.sb.verbose)
      t.sb.note($sformatf("%s stop %0d from a %s word write", stop_name(kind), offset,
                          part ? "part" : "full"));
    if (index < 0 || index >= MIX_OFFSETS) begin
      stops_spoilt++;
      return;
    end
    landed_stop[kind][index]++;
    landed_stop_word[part][index]++;
  endfunction

  // CUTOFF OF A WAITING WINDOW JOB AT ITS BP GRANT
  // Window job W waits for the check end E of its predecessor P. Plain job Y, on the other
  // bank because it is captured at or after the boundary of a pending switch, is admitted in
  // E + 1, so both wait for the BP engine in E + 2. W's cutoff falls at E + 2 plus an offset
  // from -1 to +1, and Y may start BP only in the cycle after that cutoff. Y carries a zero
  // syndrome, no erased column and confident readout values, which BP solves at check pass
  // 0, and its own cutoff falls on that pass, so a start one cycle early changes its status.
  // The event takes the step, table and frame locks, as the stop event does.
  task cut_at_grant();
    bit ok;
    int delay;
    step_lock.get();
    table_lock.get();
    frame_lock.get();
    delay = t.sb.delay;
    wait_idle(ok);
    if (ok) window_banks(ok);
    if (ok) grant_round(ok);
    if (!ok) grants_spoilt++;
    while (t.sb.pending && !t.sb.watchdog_fired) t.cycles(1);
    wait_idle(ok);
    t.wr(lbo_tb_test::REG_DELAY, delay);
    frame_lock.put();
    table_lock.put();
    step_lock.put();
  endtask

  // D is written and the switch armed before P is sent, because D cannot be written while a
  // switch is pending, so every time of the round is planned from P's capture. P's check
  // ends at E = R_P + NB + ceil(N/8) + 7, which the model must confirm once P is admitted.
  task automatic grant_round(output bit landed);
    lbo_tb_case      window_code;
    lbo_tb_case      plain_code;
    lbo_tb_frame     p;
    lbo_tb_frame     w;
    lbo_tb_frame     y;
    int              window_bank;
    int              offset;
    int              gap;
    int              delay;
    int              commit;
    int              lead;
    int              end_after_release;
    int              resets_before;
    longint unsigned flush_before;
    longint unsigned send_p;
    longint unsigned e_p;
    longint unsigned cut_w;
    longint unsigned r_w;
    longint unsigned r_y;
    longint unsigned b;
    bit              ok;
    logic            [1:0] resp;
    landed        = 0;
    window_bank   = t.sb.active_bank;
    window_code   = code[window_bank];
    plain_code    = code[1-window_bank];
    offset        = deal_grant_offset();
    p             = grant_window_frame(window_code, window_bank,
                                       lbo_model_chain() == 0 || $urandom_range(1));
    w             = grant_window_frame(window_code, window_bank, $urandom_range(3) == 0);
    y             = zero_frame(plain_code, 1 - window_bank);
    gap           = $urandom_range(8);
    delay         = 40 + plain_code.sched_len + beats_of(p) + beats_of(w) + beats_of(y) + gap;
    delay         = ($urandom_range(1) || full <= delay) ? delay + $urandom_range(40) :
        $urandom_range(delay, full);
    commit        = int'(t.sb.param5_word[window_bank][12:0]);
    if (commit > window_code.n) commit = window_code.n;
    end_after_release  = (commit + 63) / 64 + (window_code.n + 7) / 8 + 7;
    resets_before = resets;
    flush_before  = t.sb.last_flush_cycle_time;
    t.wr(lbo_tb_test::REG_DELAY, delay);

    // Plan and switch
    sequence_lock.get();
    send_p          = t.now() + 48;
    p.capture_fixed = 1;
    p.capture       = send_p - longint'($urandom_range(2, 10));
    e_p             = p.capture + longint'(delay + end_after_release);
    cut_w           = e_p + 2 + longint'(offset);
    r_w             = cut_w + 8;
    r_y             = cut_w + 1 + longint'(plain_code.sched_len + 7) + 8;
    w.capture_fixed = 1;
    w.capture       = r_w - longint'(delay);
    y.capture_fixed = 1;
    y.capture       = r_y - longint'(delay);
    b               = y.capture - longint'($urandom_range(7 + plain_code.sched_len));
    if (t.sb.verbose)
      t.sb.note($sformatf("grant: offset %0d, D %0d, E %0d, W cut at %0d, Y released at %0d, B %0d",
                          offset, delay, e_p, cut_w, r_y, b));
    t.ctl.write(lbo_tb_test::REG_SWITCH_LO, b[31:0], resp);
    t.ctl.write(lbo_tb_test::REG_SWITCH_HI, b[63:32], resp);
    t.ctl.write(lbo_tb_test::REG_SWITCH_ARM, 1, resp);
    sequence_lock.put();
    t.cycles(2);
    if (resp == 2'd0) mixed_switches++;
    ok = resp == 2'd0 && t.sb.pending && t.sb.boundary == b && t.sb.delay == delay &&
        r_y >= r_w + 1 + longint'((window_code.n + 63) / 64);

    // P, then W and Y decided at their cycles
    if (ok) begin
      wait_for(send_p, ok);
      if (ok) send_grant(p, ok);
      lead = int'(p.t_last - send_p) - beats_of(p);
    end
    ok = ok && check_end(t.now()) == e_p;
    if (ok) send_decided(w, e_p - 7 - longint'(beats_of(y) + gap), lead, ok);
    if (ok) send_decided(y, e_p - 1, lead, ok);

    // The model starts Y's BP in the cycle after W's cutoff and still has it in BP at its own
    ok = ok && !(lbo_model_phases(cut_w) >> MIX_PH_BP & 1) &&
        (lbo_model_phases(cut_w + 1) >> MIX_PH_BP & 1) &&
        (lbo_model_phases(r_y - 9) >> MIX_PH_BP & 1);
    if (ok) wait_for(r_y + 1, ok);
    landed = ok && resets == resets_before && t.sb.last_flush_cycle_time == flush_before;
    if (t.sb.verbose)
      t.sb.note($sformatf("grant: offset %0d %s", offset, landed ? "landed" : "missed"));
    if (landed) landed_grant[offset-MIX_GRANT_FIRST]++;
  endtask

  // The active bank with WINDOW set and the other bank without it. A bank of the wrong kind
  // gets its PARAM3 again with WINDOW changed, and a switch with a short D makes the window
  // bank active where it is not.
  task automatic window_banks(output bit ok);
    int bank;
    ok = 1;
    if (!t.sb.window_on[t.sb.active_bank]) begin
      bank = 1 - t.sb.active_bank;
      if (!t.sb.window_on[bank]) set_window(bank, 1, ok);
      if (ok) switch_now(ok);
    end
    bank = 1 - t.sb.active_bank;
    if (ok && t.sb.window_on[bank]) set_window(bank, 0, ok);
    ok = ok && !t.sb.pending && t.sb.window_on[t.sb.active_bank] && !t.sb.window_on[bank] &&
        t.sb.bank_valid[0] && t.sb.bank_valid[1];
  endtask

  // WINDOW set needs SOFT clear and a PARAM5 first, NC and SH drawn as for the passes
  task automatic set_window(int bank, bit on, output bit ok);
    bit   [63:0] words[$];
    logic [ 1:0] resp;
    ok = 0;
    for (int tries = 0; tries < 50 && !bank_quiet(bank); tries++) t.cycles(20);
    if (!bank_quiet(bank)) return;
    if (on) begin
      words = '{t.param5_of($urandom_range(1, lbo_pkg::N_MAX), $urandom_range(lbo_pkg::M_MAX))};
      t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h20), words, resp);
      if (!table_ok(bank, resp)) return;
      words = '{(t.sb.param3_word[bank] & ~64'h1) | 64'h8};
    end else begin
      words = '{t.sb.param3_word[bank] & ~64'h8};
    end
    t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h10), words, resp);
    if (!table_ok(bank, resp)) return;
    t.cycles(1);
    ok = 1;
  endtask

  function bit table_ok(int bank, logic [1:0] resp);
    if (resp != 2'd0 && !t.tbl.reset_cut)
      t.sb.fail($sformatf("table burst refused writing inactive bank %0d", bank));
    return resp == 2'd0;
  endfunction

  // With no job in flight, so a short D lets it retire soon
  task automatic switch_now(output bit ok);
    longint unsigned       b;
    logic            [1:0] resp;
    t.wr(lbo_tb_test::REG_DELAY, 20);
    sequence_lock.get();
    b = t.now() + 30;
    t.ctl.write(lbo_tb_test::REG_SWITCH_LO, b[31:0], resp);
    t.ctl.write(lbo_tb_test::REG_SWITCH_HI, b[63:32], resp);
    t.ctl.write(lbo_tb_test::REG_SWITCH_ARM, 1, resp);
    sequence_lock.put();
    ok = resp == 2'd0;
    if (ok && bank_kind(0) != bank_kind(1)) mixed_switches++;
    t.cycles(2);
    while (t.sb.pending && !t.sb.watchdog_fired) t.cycles(1);
    t.cycles(2);
  endtask

  // A window frame of one to three errors with its bank's erasure map
  function lbo_tb_frame grant_window_frame(lbo_tb_case c, int bank, bit start);
    lbo_tb_frame f;
    f = t.make_frame(c, c.syndrome_of(c.random_error($urandom_range(1, 3))));
    dress(f, c, bank);
    f.start = start;
    if (start) start_frames++;
    return f;
  endfunction

  function lbo_tb_frame zero_frame(lbo_tb_case c, int bank);
    lbo_tb_frame f;
    f = t.make_frame(c, '0);
    if (t.sb.erase_on[bank]) f.map_beats = c.correction_beats();
    if (t.sb.soft_on[bank]) begin
      f.soft_frame  = 1;
      f.beats       = c.soft_beats();
      f.soft_values = t.soft_values(c, '0, '0, 64, 127);
    end
    return f;
  endfunction

  function int beats_of(lbo_tb_frame f);
    return f.beats + f.map_beats;
  endfunction

  task automatic send_grant(lbo_tb_frame f, output bit ok);
    grant_frames++;
    t.send(f);
    t.cycles(2);
    ok = !f.aborted && t.sb.last_job.job_id == f.job_id && t.sb.last_reason == 0;
  endtask

  // The source takes `lead` cycles and one more per beat after the header to the decision beat
  task automatic send_decided(lbo_tb_frame f, longint unsigned decision, int lead, output bit ok);
    bit reached;
    wait_for(decision - longint'(lead + beats_of(f)), reached);
    send_grant(f, ok);
    ok = ok && reached && f.t_last == decision;
  endtask

  // Last cycle of the first H.e check from the time given, as the model plans it
  function longint unsigned check_end(longint unsigned from);
    longint unsigned x;
    for (x = from; x < from + 100_000; x++) if (lbo_model_phases(x) >> MIX_PH_CHECK & 1) break;
    while (lbo_model_phases(x + 1) >> MIX_PH_CHECK & 1) x++;
    return x;
  endfunction

  function int deal_grant_offset();
    if (grant_offsets.size() == 0) begin
      for (int k = 0; k < MIX_GRANT_OFFSETS; k++)
        grant_offsets.insert($urandom_range(k), MIX_GRANT_FIRST + k);
    end
    return grant_offsets.pop_front();
  endfunction

  static function string grant_name(int index);
    case (index + MIX_GRANT_FIRST)
      -1:      return "before1";
      0:       return "on";
      default: return "after1";
    endcase
  endfunction

  // One thread per kind takes its requests in turn. A negative request ends it.
  task event_thread(int kind);
    int request;
    forever begin
      requests[kind].get(request);
      if (request < 0) break;
      busy++;
      if (t.sb.verbose) t.sb.note({kind_name(kind), " requested"});
      perform(kind);
      if (t.sb.verbose) t.sb.note({kind_name(kind), " done"});
      busy--;
    end
  endtask

  // BACKGROUND TABLE WRITES
  // The inactive bank is rewritten with its own contents while it is unlocked: no switch
  // pending and no job bound to it in a slot. A released job holds its slot through its
  // packet and H.e check, which the margin after its header covers.
  function bit bank_quiet(int bank);
    int margin;
    margin = lbo_pkg::N_MAX / 64 + lbo_pkg::N_MAX / 8 + 100;
    if (t.sb.pending) return 0;
    foreach (t.sb.jobs[k]) if (!t.sb.jobs[k].flushed && t.sb.jobs[k].bank == bank) return 0;
    return cycle > last_header_cycle[bank] + longint'(margin);
  endfunction

  // WINDOW, CLUSTER, layers, OSD_E, SOFT, ASCHED and ERASE of a bank, 0 for a plain one
  function int bank_kind(int bank);
    return {
      t.sb.window_on[bank],
      t.sb.cluster_on[bank],
      t.sb.layers[bank] > 1,
      t.sb.osd_e_on[bank],
      t.sb.soft_on[bank],
      t.sb.asched_on[bank],
      t.sb.erase_on[bank]
    };
  endfunction

  // Half of the passes also give the bank a new PARAM2, mostly of the other kind than the
  // active bank's, with the ALPHA table written first when ASCHED is to be set.
  task reload_params2(int bank, ref int errors);
    bit   [ 63:0] words[$];
    bit   [255:0] alphas;
    logic [  1:0] resp;
    bit           erase;
    bit           asched;
    int           erase_llr;
    if ($urandom_range(1) == 0) return;
    if (bank_kind(1 - bank) == 0 || $urandom_range(3) == 0) begin
      erase  = $urandom_range(1);
      asched = !erase || $urandom_range(1);
    end else begin
      erase  = 0;
      asched = 0;
    end
    erase_llr = ($urandom_range(1) == 0) ? 0 : $urandom_range(255) - 128;
    if (asched) begin
      alphas = t.alpha_random();
      for (int w = 0; w < lbo_pkg::ALPHA_WORDS; w++) words.push_back(alphas[64*w+:64]);
      t.tbl.burst(table_addr(bank, lbo_pkg::TBL_ALPHA_BASE), words, resp);
      if (resp != 2'd0) errors++;
      if (t.tbl.reset_cut) return;
    end
    words = '{t.params2_word(erase, erase_llr, asched)};
    t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h8), words, resp);
    if (resp != 2'd0) errors++;
    params2_loads++;
  endtask

  // Half of the passes also give the bank a new PARAM3: SOFT, OSD_E and ORDER at random,
  // with both features off one time in four. Half of those set LAYERS, after a PARAM4 of
  // random boundaries, and a third set CLUSTER in place of OSD_E. One load in eight first
  // sends a word that must be refused: decreasing boundaries, or CLUSTER with OSD_E.
  task reload_params3(int bank, ref int errors);
    bit   [63:0] words[$];
    logic [ 1:0] resp;
    bit          soft_syn;
    bit          osd_e;
    bit          cluster;
    int          order;
    int          layer_count;
    bit          window;
    window_loaded = 0;
    if ($urandom_range(1) == 0) return;
    soft_syn    = $urandom_range(1);
    osd_e       = $urandom_range(1);
    order       = $urandom_range(lbo_pkg::ORDER_MAX);
    cluster     = 0;
    layer_count = 1;
    if ($urandom_range(3) == 0) begin
      soft_syn = 0;
      osd_e    = 0;
    end
    if ($urandom_range(2) == 0) begin
      cluster = 1;
      osd_e   = 0;
    end
    if ($urandom_range(1)) layer_count = $urandom_range(2, lbo_pkg::LAYERS_MAX);
    if ($urandom_range(7) == 0) refused_param(bank, errors);
    if (t.tbl.reset_cut) return;
    if (layer_count > 1) begin
      words = '{code[bank].random_bounds(layer_count, ($urandom_range(3) == 0) ? 511 : -1)};
      t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h18), words, resp);
      if (resp != 2'd0) errors++;
      if (t.tbl.reset_cut) return;
      layered_loads++;
    end
    if (cluster) cluster_loads++;
    window = !soft_syn && $urandom_range(99) < window_rate;
    if (window) begin
      reload_params5(bank, errors);
      if (t.tbl.reset_cut) return;
      window_loads++;
    end
    words = '{t.params3_fields(soft_syn, osd_e, order, cluster, layer_count) | (64'(window) << 3)};
    t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h10), words, resp);
    if (resp != 2'd0) errors++;
    params3_loads++;
    window_loaded = window && resp == 2'd0;
  endtask

  // NC and SH at random over their whole range, so that NC is often above N
  task reload_params5(int bank, ref int errors);
    bit   [63:0] words[$];
    logic [ 1:0] resp;
    words = '{t.param5_of($urandom_range(1, lbo_pkg::N_MAX), $urandom_range(lbo_pkg::M_MAX))};
    t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h20), words, resp);
    if (resp != 2'd0) errors++;
  endtask

  // A PARAM4 word with one boundary below the one before it, a PARAM3 word with CLUSTER and
  // OSD_E, or now and then one with SOFT and WINDOW or a PARAM5 word out of range. The bank
  // keeps its words, which the scoreboard checks through the model.
  task refused_param(int bank, ref int errors);
    bit   [63:0] words[$];
    logic [ 1:0] resp;
    if ($urandom_range(3) == 0) begin
      if ($urandom_range(1)) begin
        words = '{t.params3_fields(1, 0, 0, 0, 1) | 64'h8};
        t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h10), words, resp);
      end else begin
        words = '{($urandom_range(1)) ? t.param5_of(0, 0) : t.param5_of(1, lbo_pkg::M_MAX + 1)};
        t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h20), words, resp);
      end
    end else if ($urandom_range(1)) begin
      bit [63:0] bounds;
      int        g;
      bounds = code[bank].random_bounds(lbo_pkg::LAYERS_MAX, 511);
      g      = $urandom_range(1, lbo_pkg::LAYER_BOUNDS - 1);
      if (bounds[9*(g-1)+:9] == 0) bounds[9*(g-1)+:9] = 9'd1;
      bounds[9*g+:9] = bounds[9*(g-1)+:9] - 9'd1;
      words = '{bounds};
      t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h18), words, resp);
    end else begin
      words = '{t.params3_fields($urandom_range(1), 1, $urandom_range(lbo_pkg::ORDER_MAX), 1,
                                 $urandom_range(1, lbo_pkg::LAYERS_MAX))};
      t.tbl.burst(table_addr(bank, lbo_pkg::TBL_PARAM_BASE + 'h10), words, resp);
    end
    if (resp != 2'd2 && !t.tbl.reset_cut) errors++;
    param_refusals++;
  endtask

  // LARGE BANKS
  // Where the build has N_MAX above N_OSD, a code of more than N_OSD columns joins the mix.
  // It is the bank 0 code with columns added up to a random N, each on one to three random
  // checks at a random prior, so that some of them sort among the OSD columns and some of the
  // old columns drop out of them. Half of the runs take the case folder's large code instead,
  // where the build has one (+MIX_LARGE names it).
  task prepare_large();
    string name;
    string root;
    string folder;
    string err;
    int    fd;
    large_code = null;
    if (lbo_pkg::N_MAX <= lbo_pkg::N_OSD) return;
    large_code = new();
    if (!$value$plusargs("MIX_LARGE=%s", name)) name = "hgp128";
    fd = $fopen({t.cases_dir, "/", name, "/params.txt"}, "r");
    if (fd != 0) $fclose(fd);
    if (fd != 0 && $urandom_range(1)) begin
      err = large_code.load({t.cases_dir, "/", name});
    end else begin
      if (!$value$plusargs("ROOT=%s", root)) root = ".";
      folder = $sformatf("mixed_large_%0d", $urandom_range(999999));
      t.scratch_dirs.push_back(folder);
      t.scratch_dirs.push_back({folder, ".log"});
      err = large_code.load(regular[0].dir);
      if (err == "") grow(large_code, $urandom_range(lbo_pkg::N_OSD + 1, lbo_pkg::N_MAX));
      if (err == "") err = large_code.write_files(folder);
      if (err == "" && $system({"python3 ", root, "/dv/gen/lbo_tables.py ", folder, " --build ",
                                t.build_name(), " > ", folder, ".log 2>&1"}) != 0)
        err = {"the table compiler failed, see ", folder, ".log"};
      if (err == "") err = large_code.load(folder);
    end
    if (err == "" && large_code.n <= lbo_pkg::N_OSD) err = "no more than N_OSD columns";
    if (err != "") begin
      t.sb.fail({"large code: ", err});
      t.aborted = 1;
      return;
    end
    $display("CASE %s for large banks: N %0d M %0d rank %0d L %0d", large_code.dir, large_code.n,
             large_code.m, large_code.rank, large_code.sched_len);
  endtask

  // New columns keep every row weight within L_MAX, and the schedule length covers the row
  // weights and the bank degrees.
  function void grow(lbo_tb_case c, int n);
    int row_weight[256];
    int bank_degree[lbo_pkg::M_MAX];
    for (int i = 0; i < c.m; i++) row_weight[i] = $countones(c.h_row[i]);
    for (int j = c.n; j < n; j++) begin
      int weight;
      weight = $urandom_range(1, 3);
      for (int tries = 0; tries < 50 && weight > 0; tries++) begin
        int row;
        row = $urandom_range(c.m - 1);
        if (c.h_col[j][row] || row_weight[row] >= lbo_pkg::L_MAX) continue;
        c.h_row[row][j] = 1'b1;
        c.h_col[j][row] = 1'b1;
        row_weight[row]++;
        weight--;
      end
      c.prior[j] = $urandom_range(1, 40);
    end
    c.n = n;
    foreach (bank_degree[p]) bank_degree[p] = 0;
    for (int j = 0; j < n; j++) bank_degree[j%lbo_pkg::M_MAX] += $countones(c.h_col[j]);
    c.sched_len = 1;
    for (int i = 0; i < c.m; i++) if (row_weight[i] > c.sched_len) c.sched_len = row_weight[i];
    foreach (bank_degree[p]) if (bank_degree[p] > c.sched_len) c.sched_len = bank_degree[p];
  endfunction

  // Gives the inactive bank the other of its two codes. A reset must not cut the pass, because
  // the model takes the new code at once, so the pass holds the sequence lock.
  task swap_code(int bank, ref int errors);
    sequence_lock.get();
    code[bank] = (code[bank] == large_code) ? regular[bank] : large_code;
    t.sb.bind_case(bank, code[bank]);
    t.tbl.load(code[bank], bank, errors);
    large_loads++;
    sequence_lock.put();
  endtask

  // A pass that gives the bank the large code or WINDOW is followed by a switch to it in half
  // of the cases, because the planned switches alone seldom make such a bank active.
  task tables(ref bit done);
    int bank;
    int errors;
    int resets_before;
    bit to_switch;
    done = 0;
    while (!t.background_stop) begin
      table_lock.get();
      bank = 1 - t.sb.active_bank;
      to_switch = 0;
      if (!hold[bank] && bank_quiet(bank)) begin
        resets_before = resets;
        if (large_code != null && !carry[bank] && $urandom_range(3) == 0) begin
          swap_code(bank, errors);
          to_switch = (code[bank] == large_code);
        end else begin
          t.tbl.load(code[bank], bank, errors);
        end
        if (!t.tbl.reset_cut) reload_params2(bank, errors);
        window_loaded = 0;
        if (!t.tbl.reset_cut) reload_params3(bank, errors);
        if (window_loaded) to_switch = 1;
        if (errors > 0 && resets == resets_before && !t.tbl.reset_cut)
          t.sb.fail($sformatf("%0d table bursts refused writing inactive bank %0d", errors, bank));
        if (carry[bank]) hold[bank] = 1;
        carry[bank] = 0;
      end
      table_lock.put();
      if (to_switch && !frames_done && $urandom_range(1)) switch_banks();
      t.cycles($urandom_range(20, 200));
    end
    done = 1;
  endtask

  task watch_headers();
    while (!stop_watch) begin
      t.cycles(1);
      cycle++;
      if (t.sb.vif.cb.rst_n && t.sb.vif.cb.cor_tvalid && t.sb.vif.cb.cor_tuser == '0) begin
        last_header_cycle[hdr_bank(t.sb.vif.cb.cor_tdata)] = cycle;
        hold[hdr_bank(t.sb.vif.cb.cor_tdata)] = 0;
      end
    end
  endtask

  // FRAMES
  function lbo_tb_frame next_frame();
    lbo_tb_case  c;
    lbo_tb_frame f;
    int          pick;
    int          bank;
    bank = t.sb.active_bank;
    if (t.sb.pending && $urandom_range(1) == 1) bank = t.sb.pending_bank;
    c    = code[bank];
    if (c.n > lbo_pkg::N_OSD) large_frames++;
    pick = $urandom_range(99);
    if (pick < 55) f = t.make_frame(c, c.syndrome_of(c.random_error($urandom_range(1, 6))));
    else if (pick < 70)
      f = t.make_frame(c, c.syndrome_of(c.random_error($urandom_range(7, c.n / 4 + 7))));
    else if (pick < 85) f = t.make_frame(c, c.random_syndrome());
    else if (pick < 95) f = t.make_frame(c, '0);
    else begin
      f = t.make_frame(c, c.random_syndrome());
      f.fault = lbo_tb_frame::TLAST_MISSING;
    end
    dress(f, c, bank);

    // START goes mostly to a window bank whose chain is broken, and now and then to a plain
    // bank, which rejects it as framing
    if (t.sb.window_on[bank]) begin
      f.start = (lbo_model_chain() != 0) ? ($urandom_range(9) == 0) : ($urandom_range(3) != 0);
      if (f.start) start_frames++;
    end else if ($urandom_range(59) == 0) begin
      f.start = 1;
      start_on_plain++;
    end

    // A few frames carry kind bits that differ from the bank's
    if ($urandom_range(49) == 0) begin
      {f.kind_map, f.kind_soft} = f.kind() ^ 2'($urandom_range(1, 3));
      f.kind_forced = 1;
      kind_faults++;
    end
    f.lag          = $urandom_range(2, 40);
    f.beat_gap_max = $urandom_range(1);
    return f;
  endfunction

  // Erasure map and readout values for the bank's kind
  function void dress(lbo_tb_frame f, lbo_tb_case c, int bank);
    int pick;
    if (t.sb.erase_on[bank]) begin
      pick = $urandom_range(9);
      f.map_beats = c.correction_beats();
      if (pick == 0) f.erase_map = t.all_columns(c);
      else if (pick > 1) f.erase_map = c.random_error($urandom_range(1, c.n / 4));
      if (pick > 6) f.syndrome = c.syndrome_of(t.error_in(c, f.erase_map, $urandom_range(1, 6)));
    end
    if (t.sb.soft_on[bank]) begin
      f.soft_frame  = 1;
      f.beats       = c.soft_beats();
      f.soft_values = t.soft_values(c, f.syndrome, t.random_checks(c, $urandom_range(c.m / 8)), 0,
                                    128, 1, 12);
    end
  endfunction

  // Memory registers too, now and then, with the captures and IRQ bits sometimes cleared.
  // The model learns of a stored table unit only at its burst's response, so the check
  // takes the table lock, and is skipped while a burst may be on its way.
  task check_records();
    sequence_lock.get();
    t.check_records();
    if (performed[MIX_INJECT] > 0 && $urandom_range(3) == 0 && table_lock.try_get()) begin
      t.check_mem_regs();
      if ($urandom_range(1)) t.mem_clear_all();
      table_lock.put();
    end
    sequence_lock.put();
  endtask

  // INTERRUPT AGAINST THE TALLIES SINCE RESET
  task check_irq();
    logic [31:0] status;
    logic [31:0] expected;
    int          rejections;
    rejections = t.sb.rejected[14];
    for (int r = 1; r <= 7; r++) rejections += t.sb.rejected[r];
    expected = {
      24'h0, t.sb.flushed > 0, 3'b000, t.sb.time_steps > 0, 1'b0, t.sb.overflows > 0, rejections > 0
    };
    t.rd(lbo_tb_test::REG_IRQ_STATUS, status);
    if ((status & 32'h9f) != expected)
      t.sb.fail($sformatf("IRQ_STATUS reads %h, expected %h (mask 9f)", status, expected));
    t.cycles(4);
    if (t.sys.cb.irq !== |(status & 32'h9f))
      t.sb.fail($sformatf("interrupt %0d with IRQ_STATUS %h and IRQ_ENABLE 9f", t.sys.cb.irq, status
                ));
  endtask

  // REPORT
  function void report();
    string ram_names[4] = '{"sched", "dense", "adj", "cstore"};
    int    hit;
    for (int k = 0; k < MIX_EVENTS; k++) begin
      t.measure({"planned_", kind_name(k)}, planned[k]);
      t.measure({"performed_", kind_name(k)}, performed[k]);
    end
    hit = 0;
    for (int k = 0; k < MIX_KINDS; k++)
    for (int p = 0; p < MIX_PHASES; p++) begin
      t.measure($sformatf("landed_%s_%s", kind_name(k), phase_name(p)), landed[k][p]);
      if (p < MIX_AIMED_PHASES && landed[k][p] > 0) hit++;
    end
    t.measure("bins_hit", hit);
    t.measure("bins", MIX_KINDS * MIX_AIMED_PHASES);
    foreach (ram_names[ram]) begin
      t.measure({"armed_", ram_names[ram], "_single"}, injected[ram][0]);
      t.measure({"armed_", ram_names[ram], "_double"}, injected[ram][1]);
    end
    t.measure("inject_missed", missed);
    t.measure("params2_loads", params2_loads);
    t.measure("params3_loads", params3_loads);
    t.measure("layered_loads", layered_loads);
    t.measure("cluster_loads", cluster_loads);
    t.measure("param_refusals", param_refusals);
    t.measure("mixed_switches", mixed_switches);
    t.measure("erase_frames", t.sb.erase_frames);
    t.measure("soft_frames", t.sb.soft_frames);
    t.measure("kind_faults", kind_faults);
    hit = 0;
    for (int k = 0; k < MIX_KINDS; k++)
    for (int j = 0; j < MIX_JOB_KINDS; j++) begin
      t.measure($sformatf("landed_%s_on_%s", kind_name(k), job_kind_name(j)),
                landed_on_kind[k][j]);
      if (landed_on_kind[k][j] > 0) hit++;
    end
    t.measure("job_kind_bins_hit", hit);
    t.measure("job_kind_bins", MIX_KINDS * MIX_JOB_KINDS);
    hit = 0;
    for (int k = 0; k < MIX_KINDS; k++)
    for (int p = 0; p < MIX_PHASES; p++) begin
      t.measure($sformatf("landed_large_%s_%s", kind_name(k), phase_name(p)), landed_large[k][p]);
      if (p < MIX_AIMED_PHASES && landed_large[k][p] > 0) hit++;
    end
    t.measure("large_bins_hit", hit);
    t.measure("large_bins", (large_code == null) ? 0 : MIX_KINDS * MIX_AIMED_PHASES);
    t.measure("large_columns", (large_code == null) ? 0 : large_code.n);
    t.measure("large_loads", large_loads);
    t.measure("large_frames", large_frames);
    hit = 0;
    for (int e = 0; e < MIX_CHAIN_EVENTS; e++) begin
      t.measure({"landed_chain_", chain_name(e)}, landed_chain[e]);
      if (landed_chain[e] > 0) hit++;
    end
    t.measure("chain_bins_hit", hit);
    t.measure("chain_bins", MIX_CHAIN_EVENTS);
    hit = 0;
    for (int o = 0; o < MIX_OFFSETS; o++) begin
      for (int k = 0; k < MIX_STOP_KINDS; k++) begin
        t.measure($sformatf("landed_stop_%s_%s", stop_name(k), offset_name(o)), landed_stop[k][o]);
        if (landed_stop[k][o] > 0) hit++;
      end
      for (int p = MIX_WORD_FULL; p <= MIX_WORD_PART; p++) begin
        t.measure($sformatf("landed_stop_%s_%s", (p == MIX_WORD_PART) ? "part" : "full",
                            offset_name(o)), landed_stop_word[p][o]);
        if (landed_stop_word[p][o] > 0) hit++;
      end
    end
    t.measure("stop_bins_hit", hit);
    t.measure("stop_bins", (MIX_STOP_KINDS + 2) * MIX_OFFSETS);
    t.measure("stop_frames", stop_frames);
    t.measure("stops_spoilt", stops_spoilt);
    hit = 0;
    for (int o = 0; o < MIX_GRANT_OFFSETS; o++) begin
      t.measure({"landed_cut_grant_", grant_name(o)}, landed_grant[o]);
      if (landed_grant[o] > 0) hit++;
    end
    t.measure("grant_bins_hit", hit);
    t.measure("grant_bins", MIX_GRANT_OFFSETS);
    t.measure("grant_frames", grant_frames);
    t.measure("grants_spoilt", grants_spoilt);
    t.measure("window_loads", window_loads);
    t.measure("start_frames", start_frames);
    t.measure("start_on_plain", start_on_plain);
    t.measure("window_packets", t.sb.window_packets);
    t.measure("carry_checks", t.sb.carry_checks);
    t.measure("reason14_since_reset", t.sb.rejected[14]);
    t.measure("injections_reset", injections_reset);
    t.measure("mem_ce_since_reset", lbo_model_mem_count(t.now() + 1, 0));
    t.measure("mem_ue_since_reset", lbo_model_mem_count(t.now() + 1, 1));
    t.measure("mem_flags", t.sb.mem_flags_seen);

    // Whole run, across resets
    keep_tallies();
    foreach (before_reset[name]) t.measure({"run_", name}, before_reset[name]);
  endfunction

  // TEST
  task run();
    int after_job[MIX_EVENTS][$];

    int gaps[8] = '{2048, 1500, 1000, 600, 300, 100, 20, 0};
    bit tables_done;
    bit reads_done;
    lbo_tb_frame f;

    // Far from zero, so that backward steps cannot wrap the time base
    t.step_time(t.now() + 2, 64'h100_0000_0000);
    t.bring_up_two_banks(code[1], code[0], full);
    if (t.aborted) return;
    regular = code;

    // Bank 0 starts with the large code in two runs of three
    prepare_large();
    if (t.aborted) return;
    if (large_code != null) begin
      if (t.delay_full(large_code) > full) full = t.delay_full(large_code);
      if ($urandom_range(2) != 0) begin
        int errors;
        swap_code(0, errors);
        if (errors > 0)
          t.sb.fail($sformatf("%0d table bursts refused loading the large code", errors));
      end
    end

    // A cluster bank merges two cycles later, and full D lets its sweep complete too
    full += 2;
    t.wr(lbo_tb_test::REG_DELAY, full, lbo_tb_test::OKAY);
    t.write_alpha(0, t.alpha_random());
    t.write_params2(0, 1, $urandom_range(255) - 128, $urandom_range(1));

    // Bank 0 also takes SOFT, OSD_E or both, or one run in three layers with CLUSTER, then
    // WINDOW in some of the runs without SOFT, and half of the runs start on it
    read_knobs();
    begin
      bit soft_syn;
      int layer_count;
      soft_syn = $urandom_range(1);
      if ($urandom_range(2) == 0) begin
        layer_count = $urandom_range(2, lbo_pkg::LAYERS_MAX);
        t.write_layers(0, layer_count, code[0].random_bounds(layer_count), soft_syn, 1);
      end else begin
        t.write_params3(0, soft_syn, !soft_syn || $urandom_range(1),
                        $urandom_range(lbo_pkg::ORDER_MAX));
      end
      if (!soft_syn && $urandom_range(99) < window_rate) begin
        t.write_param5(0, $urandom_range(1, lbo_pkg::N_MAX), $urandom_range(lbo_pkg::M_MAX));
        t.write_param_word(0, 16, t.sb.param3_word[0] | 64'h8, lbo_tb_test::OKAY, "PARAM3");
      end
      if ($urandom_range(1)) t.use_bank(0);
    end
    t.wr(lbo_tb_test::REG_IRQ_ENABLE, 32'h9f, lbo_tb_test::OKAY);
    plan(after_job);
    active             = 1;
    t.ctl.delay_max    = 3;
    t.tbl.delay_max    = 3;
    t.tbl.beat_gap_max = 2;
    t.background_stop  = 0;
    fork
      tables(tables_done);
      t.background_reads(reads_done);
      watch_headers();
    join_none
    for (int k = 0; k < MIX_EVENTS; k++) begin
      fork
        automatic int kind = k;
        event_thread(kind);
      join_none
    end

    for (int k = 0; k < jobs; k++) begin
      f = next_frame();
      if ($urandom_range(3) == 0) t.wr(lbo_tb_test::REG_DELAY, $urandom_range(20, full + 50));
      else if ($urandom_range(3) == 0) t.wr(lbo_tb_test::REG_DELAY, full);
      frame_lock.get();
      t.send(f);
      frame_lock.put();
      for (int e = 0; e < MIX_EVENTS; e++)
      foreach (after_job[e][n]) if (after_job[e][n] == k) void'(requests[e].try_put(k));
      t.cycles(gaps[($urandom_range(9)<8)?$urandom_range(5) : $urandom_range(7)]);
      check_records();
      if (t.sb.watchdog_fired) break;
    end

    // Every event ends before the checks at the end of the test
    frames_done = 1;
    for (int e = 0; e < MIX_EVENTS; e++) void'(requests[e].try_put(-1));
    while (!t.sb.watchdog_fired && (busy > 0 || requests_left())) t.cycles(1);
    t.background_stop = 1;
    wait (tables_done && reads_done);
    stop_watch = 1;
    t.wr(lbo_tb_test::REG_DELAY, full);
    t.drain();
    check_irq();
    t.check_mem_regs();
    active = 0;
    report();
  endtask

  function bit requests_left();
    for (int e = 0; e < MIX_EVENTS; e++) if (requests[e].num() > 0) return 1;
    return 0;
  endfunction

endclass
