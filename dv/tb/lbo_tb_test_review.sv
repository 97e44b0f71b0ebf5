  // MEMORY PROTECTION AT ITS EDGES
  // Included in the test class, after the memory-protection tests whose tasks it uses.

  // MEM_CE and MEM_UE against the model at their reads
  task mem_counts_compare(string what);
    logic [31:0] value;
    for (int ue = 0; ue < 2; ue++) begin
      rd(ue ? REG_MEM_UE : REG_MEM_CE, value);
      if (value != 32'(lbo_model_mem_count(sb.last_read_time, ue)))
        sb.fail($sformatf(
                "%s: %s reads %0d, expected %0d",
                what,
                ue ? "MEM_UE" : "MEM_CE",
                value,
                lbo_model_mem_count(
                    sb.last_read_time, ue
                )
                ));
    end
  endtask

  // Counters, captures, injection status and records against the model
  task mem_compare(string what);
    mem_counts_compare(what);
    check_mem_regs();
    check_records();
  endtask

  // Cleans the dense column of bank 1 and stores a double error at the column's adjacency
  // entry instead, with bank 0 selected meanwhile.
  task move_error_to_adjacency(lbo_tb_mem_setup m);
    rewrite_aside(m.c, RAM_DENSE, m.column, 0);
    inject_aside(m.c, RAM_ADJ, m.column / 8, m.column % 8, 2, 3);
  endtask

  // ONE BIT NAMED TWICE
  // The bit is flipped once, so every RAM holds a single-bit error.
  task test_mem_same_bit();
    lbo_tb_mem_setup m;
    mem_setup(m);
    if (aborted) return;

    for (int ram = 0; ram < 3; ram++) begin
      int word;
      int chunk;
      word  = (ram == RAM_DENSE) ? m.column : (ram == RAM_ADJ) ? m.column / 8 : 0;
      chunk = (ram == RAM_ADJ) ? m.column % 8 : 0;
      inject_aside(m.c, ram, word, chunk, 9, 9);
      send(make_frame(m.c, m.hard));
      drain();
      mem_compare($sformatf("RAM %0d, bit 9 twice", ram));
      mem_clear_all();
      use_bank(0);
      rewrite_unit(m.c, 1, ram, word, chunk);
    end

    use_bank(1);
    inject_arm(RAM_CSTORE, 0, 0, 9, 9);
    send(make_frame(m.c, m.hard));
    drain();
    mem_compare("column store, bit 9 twice");
  endtask

  // UE AT E0 AND AT MERGE 0 WITH A JOB WAITING FOR THE OSD ENGINE
  // One iteration keeps BP shorter than OSD, so the second job waits for the handover.
  task test_mem_osd_wait();
    lbo_tb_mem_setup m;
    mem_setup(m, 1);
    if (aborted) return;
    wr(REG_DELAY, 2 * m.full, OKAY);

    // Dense UE, then a dense CE
    for (int two = 1; two >= 0; two--) begin
      use_bank(0);
      if (two) inject_word(m.c, 1, RAM_DENSE, m.column, 0, 4, 6);
      else inject_word(m.c, 1, RAM_DENSE, m.column, 0, 4);
      use_bank(1);
      send(make_frame(m.c, m.hard));
      send(make_frame(m.c, m.hard));
      drain();
      mem_compare($sformatf("dense %s with a job waiting", two ? "UE" : "CE"));
      mem_clear_all();
    end
    rewrite_aside(m.c, RAM_DENSE, m.column, 0);

    // Column-store UE at merge 0
    inject_arm(RAM_CSTORE, 0, 0, 1, 2);
    send(make_frame(m.c, m.hard));
    send(make_frame(m.c, m.hard));
    drain();
    mem_compare("column-store UE with a job waiting");
  endtask

  // ACTS OF BOTH SLOTS IN ONE CYCLE
  // The older job (slot 0) reports a dense CE at its E0, and a newer job (slot 1) a schedule
  // CE at its C_0, aimed at the same cycle. The CE capture is cleared in between, so the
  // meeting cycle decides what it holds.
  task test_mem_both_slots();
    lbo_tb_mem_setup m;
    int              lead;
    mem_setup(m, 1);
    if (aborted) return;
    inject_aside(m.c, RAM_SCHED, 0, 0, 5);
    inject_aside(m.c, RAM_DENSE, m.column, 0, 3);
    wr(REG_DELAY, 2 * m.full, OKAY);
    measure_lead(m.c, lead);
    mem_clear_all();

    for (int offset = -2; offset <= 2; offset++) begin
      lbo_tb_frame     first;
      lbo_tb_frame     second;
      longint unsigned meet;
      first = make_frame(m.c, m.hard);
      send(first);
      meet = first.t_last + longint'(rel_osd0(m.c));
      wait_until(first.t_last + longint'(rel_check_pass(m.c, 0)) + 4);
      mem_clear_all();
      second = make_frame(m.c, m.hard);
      send_decided_at(second, meet - longint'(rel_check_pass(m.c, 0)) + longint'(offset), lead);
      drain();
      $display("MEM offset %0d: first decided %0d, second %0d, E0 %0d", offset, first.t_last,
               second.t_last, meet);
      mem_compare($sformatf("both slots, offset %0d", offset));
      mem_clear_all();
    end
  endtask

  // COLUMN-STORE WRITE AT THE CUTOFF
  // A word written at or after the cutoff is not stored, so it takes no injection, and the
  // next job's first word does.
  task test_mem_cstore_cut();
    lbo_tb_case              c;
    lbo_tb_frame             f;
    bit              [255:0] hard;
    int                      full;
    int                      words;
    longint unsigned         write_rel[2];
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    full  = delay_full(c);
    hard  = hard_syndrome(1, c);
    words = (c.n - c.rank + 7) / 8;

    // Write cycles of the first and last word, relative to the decision beat
    wr(REG_DELAY, full, OKAY);
    f = make_frame(c, hard);
    send(f);
    write_rel[0] = lbo_model_cstore_write(0) - f.t_last;
    write_rel[1] = lbo_model_cstore_write(words - 1) - f.t_last;
    drain();
    $display("MEM column-store words 0 and %0d written %0d and %0d after the decision beat",
             words - 1, write_rel[0], write_rel[1]);

    for (int which = 0; which < 2; which++) begin
      for (int d = -1; d <= 1; d++) begin
        inject_arm(RAM_CSTORE, 0, 0, 1, 2);
        send_cut(c, hard, int'(write_rel[which]) + d);
        drain();
        mem_compare($sformatf("cutoff %0d from the write of word %0d", d, which ? words - 1 : 0));
        inject_disarm();
        mem_clear_all();
      end
    end

    // An arm left over from a cut job goes to the next job's first word
    inject_arm(RAM_CSTORE, 0, 0, 1, 2);
    send_cut(c, hard, int'(write_rel[0]));
    drain();
    send_d(c, hard, full);
    drain();
    mem_compare("armed across a cut job");
  endtask

  // ADJACENCY ACT AT E WITH THE SLOT TAKEN AGAIN AT E + 1
  // Both jobs of a pair carry the same adjacency CE. A third frame is aimed at the first free
  // cycle of the slot the first job held, and reports its own CE at its own E.
  task test_mem_adj_reuse();
    lbo_tb_mem_setup m;
    int              lead;
    mem_setup(m);
    if (aborted) return;
    inject_aside(m.c, RAM_ADJ, m.column / 8, m.column % 8, 13);
    measure_lead(m.c, lead);

    for (int offset = -1; offset <= 1; offset++) begin
      lbo_tb_frame     first;
      lbo_tb_frame     second;
      lbo_tb_frame     follower;
      longint unsigned e1;
      wr(REG_DELAY, m.full, OKAY);
      first = make_frame(m.c, m.hard);
      send(first);
      second = make_frame(m.c, m.hard);
      second.capture_fixed = 1;
      second.capture = first.capture + longint'(m.nb + 1);
      send(second);
      e1 = first.capture + longint'(m.full) + longint'(m.nb) + 1 + longint'(m.check_len);
      wr(REG_DELAY, delay_for_cutoff(m.c, 20), OKAY);
      follower = make_frame(m.c, m.hard);
      send_decided_at(follower, e1 - 1 + longint'(offset), lead);
      drain();
      mem_compare($sformatf("slot taken again, offset %0d", offset));
      mem_clear_all();
    end
  endtask

  // TIME STEP AROUND AN ACT
  // A dense UE acts at E0 with a step in the cycle before, in and after it, and an adjacency
  // UE acts at the end of an H.e check that a step crosses.
  task test_mem_step_act();
    lbo_tb_mem_setup m;
    mem_setup(m);
    if (aborted) return;
    inject_aside(m.c, RAM_DENSE, m.column, 0, 2, 3);

    for (int d = -1; d <= 1; d++) begin
      lbo_tb_frame     f;
      longint unsigned e0;
      wr(REG_DELAY, m.full, OKAY);
      f = make_frame(m.c, m.hard);
      send(f);
      e0 = f.t_last + longint'(rel_osd0(m.c));
      step_time(e0 - 1 + longint'(d), e0 + 40_000);
      drain();
      mem_compare($sformatf("step %0d from E0", d));
      mem_clear_all();
    end

    move_error_to_adjacency(m);
    for (int k = 0; k < 4; k++) begin
      lbo_tb_frame     f;
      longint unsigned r;
      int              after[4];
      after = '{0, 2, 5, 9};
      wr(REG_DELAY, m.full, OKAY);
      f = make_frame(m.c, m.hard);
      send(f);
      r = f.capture + longint'(m.full);
      step_time(r + longint'(after[k]), r + 40_000);
      drain();
      mem_compare($sformatf("step %0d after the header", after[k]));
      mem_clear_all();
    end
  endtask

  // RESET OF THE INJECTION AND THE CAPTURES
  // A one-cycle reset drops a pending injection and both captures, while a stored error
  // stays in the RAM.
  task test_mem_reset_inject();
    lbo_tb_mem_setup         m;
    logic            [ 31:0] value;
    mem_setup(m);
    if (aborted) return;
    inject_aside(m.c, RAM_SCHED, 0, 0, 5);
    send(make_frame(m.c, m.hard));
    drain();
    mem_compare("before reset");

    // Bank 1 is active and locked, so the arm waits
    inject_arm(RAM_DENSE, 1, 0, 3, 4);
    rewrite_unit(m.c, 1, RAM_DENSE, m.column, 0, SLVERR);
    reset(1);
    rd(REG_MEM_INJECT, value);
    if (value[1:0] != 2'b00) sb.fail($sformatf("MEM_INJECT reads %h after reset", value));
    rd(REG_MEM_CE_INFO, value);
    if (value != 0) sb.fail($sformatf("MEM_CE_INFO reads %h after reset", value));

    // Bank 1 is no longer active, so the write goes in clean
    rewrite_unit(m.c, 1, RAM_DENSE, m.column, 0);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_DELAY, m.full, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    send(make_frame(m.c, m.hard));
    drain();
    mem_compare("after reset");
  endtask

  // USE MASKS AT THE CODE'S EDGES
  // Each pair puts a double error into the last chunk or column that counts and into the
  // first one that does not, on a code whose N and M are not multiples of 64.
  task test_mem_use_edges();
    lbo_tb_mem_setup m;
    int              used_words;
    int              targets    [$];  // ram, word, chunk
    mem_setup(m, -1, "hgp");
    if (aborted) return;
    used_words = lbo_pkg::SCHED_USED_WORDS;

    // Schedule: last slot and last used word, then the tail
    targets.push_back(RAM_SCHED);
    targets.push_back(m.c.sched_len - 1);
    targets.push_back(used_words - 1);
    if (used_words < lbo_pkg::SCHED_SLOT_WORDS) begin
      targets.push_back(RAM_SCHED);
      targets.push_back(m.c.sched_len - 1);
      targets.push_back(used_words);
    end

    // Dense: last column, last chunk below M, first chunk at or above M
    targets.push_back(RAM_DENSE);
    targets.push_back(m.c.n - 1);
    targets.push_back((m.c.m - 1) / 64);
    if ((m.c.m + 63) / 64 < lbo_pkg::DENSE_UNIT) begin
      targets.push_back(RAM_DENSE);
      targets.push_back(m.c.n - 1);
      targets.push_back((m.c.m + 63) / 64);
    end

    // Adjacency: last column, then the one above it in the same word
    targets.push_back(RAM_ADJ);
    targets.push_back((m.c.n - 1) / 8);
    targets.push_back((m.c.n - 1) % 8);
    if (m.c.n % 8 != 0) begin
      targets.push_back(RAM_ADJ);
      targets.push_back(m.c.n / 8);
      targets.push_back(m.c.n % 8);
    end

    for (int k = 0; k + 2 < targets.size(); k += 3) begin
      $display("MEM RAM %0d word %0d chunk %0d", targets[k], targets[k+1], targets[k+2]);
      inject_aside(m.c, targets[k], targets[k+1], targets[k+2], 1, 2);
      send(make_frame(m.c, m.hard));
      drain();
      mem_compare($sformatf("RAM %0d word %0d chunk %0d", targets[k], targets[k+1], targets[k+2]));
      mem_clear_all();
      use_bank(0);
      rewrite_unit(m.c, 1, targets[k], targets[k+1], targets[k+2]);
    end
  endtask

  // SOFTWARE FLUSH AROUND AN ACT
  // The flush cycle falls one cycle before, on and after a dense UE at E0, the end of a
  // released job's H.e check with an adjacency UE while the other slot is flushed, and the
  // write of the first column-store word with an arm pending.
  task flush_in(longint unsigned flush_cycle);
    logic [1:0] resp;
    wait_until(flush_cycle - 2);
    ctl.write(REG_CTRL, 32'h3, resp, 1);
    if (sb.last_flush_cycle_time != flush_cycle)
      sb.fail($sformatf("flush cycle at %0d, aimed at %0d", sb.last_flush_cycle_time, flush_cycle));
  endtask

  task test_mem_flush_act();
    lbo_tb_mem_setup m;
    longint unsigned write_rel;
    mem_setup(m);
    if (aborted) return;
    inject_aside(m.c, RAM_DENSE, m.column, 0, 2, 3);

    for (int d = -1; d <= 1; d++) begin
      lbo_tb_frame f;
      f = make_frame(m.c, m.hard);
      send(f);
      flush_in(f.t_last + longint'(rel_osd0(m.c)) + longint'(d));
      drain();
      mem_compare($sformatf("flush %0d from E0", d));
      mem_clear_all();
    end

    move_error_to_adjacency(m);
    for (int d = -1; d <= 1; d++) begin
      lbo_tb_frame     first;
      lbo_tb_frame     second;
      longint unsigned e1;
      first = make_frame(m.c, m.hard);
      send(first);
      second = make_frame(m.c, m.hard);
      second.capture_fixed = 1;
      second.capture = first.capture + 40;
      send(second);
      e1 = first.capture + longint'(m.full) + longint'(m.nb) + 1 + longint'(m.check_len);
      flush_in(e1 + longint'(d));
      drain();
      mem_compare($sformatf("flush %0d from E of the released job", d));
      mem_clear_all();
    end

    rewrite_aside(m.c, RAM_ADJ, m.column / 8, m.column % 8);
    begin
      lbo_tb_frame f;
      f = make_frame(m.c, m.hard);
      send(f);
      write_rel = lbo_model_cstore_write(0) - f.t_last;
      drain();
    end
    for (int d = -1; d <= 1; d++) begin
      lbo_tb_frame f;
      inject_arm(RAM_CSTORE, 0, 0, 1, 2);
      f = make_frame(m.c, m.hard);
      send(f);
      flush_in(f.t_last + write_rel + longint'(d));
      drain();
      send(make_frame(m.c, m.hard));
      drain();
      mem_compare($sformatf("flush %0d from the first column-store write", d));
      inject_disarm();
      mem_clear_all();
    end
  endtask

  // INJECTION ACROSS A UNIT NOT WRITTEN
  // A burst of two units whose first has a bad strobe stores only the second, which takes the
  // injection. A refused burst before it takes none.
  task test_mem_inject_strobe();
    lbo_tb_mem_setup m;
    mem_setup(m);
    if (aborted) return;

    for (int ram = 0; ram < 3; ram += 2) begin
      bit   [63:0] words  [$];
      int          offset;
      int          unit;
      logic [ 1:0] resp;
      use_bank(0);
      inject_arm(ram, 1, 1, 4, 5);
      offset = unit_offset(ram, 0, 0);
      unit   = unit_words(ram);
      for (int k = 0; k < 2 * unit; k++) begin
        bit [63:0] value;
        value = '0;
        foreach (m.c.tbl_offset[x])
          if (m.c.tbl_offset[x] == offset + 8 * k) value = m.c.tbl_word[x];
        words.push_back(value);
      end
      tbl.burst(table_addr(1, offset), words, resp, 2'd1, 3'd2);
      if (resp != 2'(SLVERR)) sb.fail($sformatf("RAM %0d: narrow burst answered %0d", ram, resp));
      tbl.burst(table_addr(1, offset), words, resp, 2'd1, 3'd3, 1);
      if (resp != 2'(SLVERR)) sb.fail($sformatf("RAM %0d: bad strobe answered %0d", ram, resp));
      use_bank(1);
      send(make_frame(m.c, m.hard));
      drain();
      mem_compare($sformatf("RAM %0d, second unit of a burst", ram));
      mem_clear_all();
      use_bank(0);
      for (int w = 0; w < 2; w++) rewrite_unit(m.c, 1, ram, w, 0);
    end
    expect_count("UEs from the second units", lbo_model_mem_count(now() + 1, 1), 2);
  endtask

  // MEM_INJECT WRITES THAT MEET A COLUMN-STORE WRITE
  // Each case aims a MEM_INJECT write at the write cycle of column-store word 0 (or the cycle
  // before it): an arm, an arm a cycle earlier, a re-arm over a pending CE and a disarm.
  task test_mem_inject_meet();
    lbo_tb_case              c;
    bit              [255:0] hard;
    int                      full;
    int                      lag;
    longint unsigned         write_rel;
    logic            [ 31:0] ce_value;
    logic            [ 31:0] ue_value;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    full     = delay_full(c);
    hard     = hard_syndrome(1, c);
    ce_value = inject_value(RAM_CSTORE, 0, 0, 3);
    ue_value = inject_value(RAM_CSTORE, 0, 0, 1, 2);
    wr(REG_DELAY, full, OKAY);
    begin
      lbo_tb_frame f;
      f = make_frame(c, hard);
      send(f);
      write_rel = lbo_model_cstore_write(0) - f.t_last;
      drain();
    end
    measure_write_lag(lag);

    for (int kind = 0; kind < 4; kind++) begin
      lbo_tb_frame     f;
      longint unsigned w0;
      string           label;
      label = (kind == 0) ? "arm on the write" : (kind == 1) ? "arm a cycle before the write" :
          (kind == 2) ? "re-arm on the write" : "disarm on the write";
      if (kind >= 2) inject_arm(RAM_CSTORE, 0, 0, 3);
      f = make_frame(c, hard);
      send(f);
      w0 = f.t_last + write_rel;
      $display("MEM %s, word 0 written at %0d", label, w0);
      case (kind)
        0: inject_at(w0, lag, ce_value);
        1: inject_at(w0 - 1, lag, ce_value);
        2: inject_at(w0, lag, ue_value);
        default: inject_at(w0, lag, 32'h0);
      endcase
      drain();
      mem_compare(label);
      inject_disarm();
      mem_clear_all();
    end
  endtask

  // UE RECORDS OF BOTH SLOTS IN ONE CYCLE
  // The older job (slot 0) ends its H.e check with an adjacency UE in the cycle in which the
  // newer job (slot 1) reaches E0 with a dense UE. Both records enter, slot 0 first.
  task test_mem_both_ue();
    lbo_tb_mem_setup m;
    int              lead;
    mem_setup(m);
    if (aborted) return;
    inject_aside(m.c, RAM_DENSE, m.column, 0, 2, 3);
    inject_aside(m.c, RAM_ADJ, m.column / 8, m.column % 8, 2, 3);
    measure_lead(m.c, lead);

    for (int offset = -1; offset <= 1; offset++) begin
      lbo_tb_frame     first;
      lbo_tb_frame     second;
      longint unsigned e1;
      first = make_frame(m.c, m.hard);
      send(first);
      e1 = first.capture + longint'(m.full) + longint'(m.nb) + 1 + longint'(m.check_len);
      second = make_frame(m.c, m.hard);
      send_decided_at(second, e1 - longint'(rel_osd0(m.c)) + longint'(offset), lead);
      drain();
      $display("MEM offset %0d: first E %0d, second E0 %0d", offset, e1,
               second.t_last + longint'(rel_osd0(m.c)));
      mem_compare($sformatf("both UEs, offset %0d", offset));
      mem_clear_all();
    end
  endtask

  // GRANT BEHIND A WINDOW JOB CUT OFF AT ITS OWN GRANT
  // Plain job Y waits behind window job W, whose cutoff c falls in the cycle its
  // BP would start. Y may start BP from c + 1, so a capture of W one cycle
  // either side gives the control rounds, in which Y starts at c and c + 2.

  // Bank 1 as a window bank with the build's case, bank 0 plain, D = 300
  task cut_grant_banks(output lbo_tb_case c1, output lbo_tb_case c0, output int lead,
                       input int iters = -1);
    lbo_tb_frame     p;
    longint unsigned t0;
    load_case(1, default_case(), c1);
    if (aborted) return;
    write_window(1, c1.n, c1.m / 4);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    load_case(0, (lbo_pkg::N_OSD == 64) ? "hgp" : default_case(), c0, iters);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h33, OKAY);
    wr(REG_DELAY, 300, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);

    // lead of a window frame
    p  = window_frame(c1, 1);
    t0 = now();
    send(p);
    lead = int'(p.t_last - t0);
    drain();
  endtask

  // Bank 1 active again after the switch of a round
  task cut_grant_reselect();
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h33, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // One round: a START P, a window W that waits for the end E of P's check and
  // is cut off in E + 2 + offset, and Y on bank 0, admitted in E + 1 behind a
  // switch whose boundary is Y's capture. Y's cutoff is y_cut cycles after
  // E + 3, the BP start that the specification gives Y when the offset is 0.
  task cut_grant_round(lbo_tb_case c1, lbo_tb_case c0, int lead, int offset, bit [255:0] syndrome,
                       int y_cut, output lbo_tb_frame w, output lbo_tb_frame y);
    lbo_tb_frame     p;
    int              d;
    longint unsigned t0;
    longint unsigned e_p;
    longint unsigned cut;
    longint unsigned boundary;
    d        = sb.delay;
    t0       = now() + 100;
    e_p      = (t0 - 10) + longint'(d) + longint'((c1.n + 63) / 64 + 1 + (c1.n + 7) / 8 + 6);
    cut      = e_p + 2;
    boundary = cut + 1 + longint'(y_cut) + 8 - longint'(d);
    arm_switch(boundary);
    p = window_frame(c1, 1);
    p.capture_fixed = 1;
    p.capture = t0 - 10;
    send_decided_at(p, t0, lead);
    w = window_frame(c1, 0);
    w.capture_fixed = 1;
    w.capture = cut + longint'(offset) + 8 - longint'(d);
    send_decided_at(w, e_p - 20, lead);
    y = make_frame(c0, syndrome);
    y.capture_fixed = 1;
    y.capture = boundary;
    send_decided_at(y, e_p - 1, lead + c0.syndrome_beats() - c1.syndrome_beats());
    expect_time("P decided", p.t_last, t0);
    expect_time("W decided", w.t_last, e_p - 20);
    expect_time("Y decided", y.t_last, e_p - 1);
    drain();
    wait_until(boundary + d + 20);
    drain();
    cut_grant_reselect();
  endtask

  // W is cut off before BP or in its first check pass, so it leaves with 0 iterations
  task expect_cut_window(lbo_tb_frame w, string what);
    int status;
    int iters;
    if (!sb.header_of.exists(w.job_id)) begin
      sb.fail($sformatf("%s: window job %0d has no packet", what, w.job_id));
      return;
    end
    status = hdr_status(sb.header_of[w.job_id]);
    iters  = hdr_iters(sb.header_of[w.job_id]);
    if (status != 4 || iters != 0)
      sb.fail($sformatf(
              "%s: window job %0d status %0d iter %0d, the specification gives 4 and 0",
              what,
              w.job_id,
              status,
              iters
              ));
  endtask

  function string offset_name(int offset);
    return (offset < 0) ? "early" : (offset > 0) ? "late" : "on";
  endfunction

  task measure_cut_grant(string round, lbo_tb_frame y);
    if (!sb.header_of.exists(y.job_id)) return;
    measure({round, "_status"}, hdr_status(sb.header_of[y.job_id]));
    measure({round, "_iterations"}, hdr_iters(sb.header_of[y.job_id]));
  endtask

  task expect_positive_priors(lbo_tb_case c);
    for (int j = 0; j < c.n; j++)
      if (c.prior[j] <= 0) begin
        sb.fail($sformatf(
                "prior of column %0d is %0d, the test needs positive priors", j, c.prior[j]));
        aborted = 1;
        return;
      end
  endtask

  // Y has a zero syndrome and its cutoff at C_0 of the start c + 1, so BP converges
  // only when Y starts at c.
  task test_window_cut_grant();
    lbo_tb_case  c1;
    lbo_tb_case  c0;
    lbo_tb_frame w;
    lbo_tb_frame y;
    int          lead;
    cut_grant_banks(c1, c0, lead);
    if (aborted) return;
    expect_positive_priors(c0);
    if (aborted) return;
    for (int offset = -1; offset <= 1; offset++) begin
      string round;
      round = offset_name(offset);
      cut_grant_round(c1, c0, lead, offset, '0, c0.sched_len + 7, w, y);
      expect_cut_window(w, round);
      expect_result(y, (offset < 0) ? 0 : 4, 0, '0, round);
      measure_cut_grant(round, y);
    end
  endtask

  // A syndrome on which BP fails, with hard decisions after k and k + 1 passes
  // that differ where one can be found, so that a start a cycle early changes
  // the correction as well as the iteration count.
  function bit [255:0] cut_grant_syndrome(lbo_tb_case c, int k);
    bit [ 255:0] s;
    bit [4095:0] at_k;
    bit [4095:0] at_next;
    for (int tries = 0; tries < 40; tries++) begin
      s = hard_syndrome(0, c);
      void'(model_run(0, s, k, at_k, '0, '0));
      void'(model_run(0, s, k + 1, at_next, '0, '0));
      if (at_k != at_next) return s;
    end
    return s;
  endfunction

  // GRANT BEHIND A CUT WINDOW JOB, CUTOFF ON A VARIABLE PASS
  // Y has a syndrome that BP does not solve, I = 2 and then 3, and its cutoff
  // at V_k = S + (k + 1)(2L + 16) - 1 of the start S = c + 1. The pass ending
  // at the cutoff is dropped, so Y leaves with k iterations and the hard
  // decision of iteration k, and with k + 1 when W is cut off a cycle earlier.
  task test_window_cut_grant_iter();
    lbo_tb_case  c1;
    lbo_tb_case  c0;
    lbo_tb_frame w;
    lbo_tb_frame y;
    int          lead;
    int          distinct;
    distinct = 0;
    for (int iters = 2; iters <= 3; iters++) begin
      if (iters == 2) cut_grant_banks(c1, c0, lead, iters);
      else load_case(0, (lbo_pkg::N_OSD == 64) ? "hgp" : default_case(), c0, iters);
      if (aborted) return;
      expect_positive_priors(c0);
      if (aborted) return;
      for (int k = 0; k < iters; k++) begin
        for (int offset = -1; offset <= 1; offset++) begin
          bit    [ 255:0] s;
          bit    [4095:0] hd;
          bit    [4095:0] other;
          int             passes;
          string          round;
          round  = $sformatf("i%0d_k%0d_%s", iters, k, offset_name(offset));
          s      = cut_grant_syndrome(c0, k);
          passes = (offset < 0) ? k + 1 : k;
          void'(model_run(0, s, passes, hd, '0, '0));
          void'(model_run(0, s, (offset < 0) ? k : k + 1, other, '0, '0));
          if (hd != other) distinct++;
          cut_grant_round(c1, c0, lead, offset, s, (k + 1) * (2 * c0.sched_len + 16) - 1, w, y);
          expect_cut_window(w, round);
          expect_result(y, 4, passes, hd, round);
          measure_cut_grant(round, y);
        end
      end
    end
    measure("rounds_with_distinct_corrections", distinct);
  endtask
