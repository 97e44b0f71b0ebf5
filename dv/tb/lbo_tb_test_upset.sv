  // SCHEDULE UPSETS DURING BP
  // Included in the test class, after the memory-protection tests whose tasks it uses.

  // Cycle in which pass p of a job whose BP starts at S reads a slot. Check pass k is
  // p = 2k and variable pass k is p = 2k + 1.
  function longint unsigned sched_read(lbo_tb_case c, longint unsigned start, int pass, int slot);
    longint unsigned cp;
    cp = longint'(c.sched_len + 8);
    if (pass == 0) return start + longint'(slot);
    return start + longint'(pass) * cp + longint'(slot) - 1;
  endfunction

  function longint unsigned sched_pass_end(lbo_tb_case c, longint unsigned start, int pass);
    return start + longint'(pass + 1) * longint'(c.sched_len + 8) - 1;
  endfunction

  // Flips one or two codeword bits of a schedule chunk in the RAM at the end of cycle t.
  task sched_upset(longint unsigned t, int bank, int slot, int chunk, int bit0, int bit1 = -1);
    if (now() > t) begin
      sb.fail($sformatf("upset aimed at %0d is too late at %0d", t, now()));
      return;
    end
    wait_until(t);
    $display("MEM upset at %0d: bank %0d slot %0d chunk %0d bits %0d %0d", t, bank, slot, chunk,
             bit0, bit1);
    sys.flip_sched(bank, slot, chunk, bit0, bit1);
    lbo_model_sched_flip(t, bank, slot, chunk, bit0, bit1);
  endtask

  // MEM_CE and MEM_UE read back to back until a given time, each against the model.
  task poll_mem_counts(string what, longint unsigned last_time);
    do begin
      mem_counts_compare(what);
    end while (now() < last_time && !sb.watchdog_fired);
  endtask

  typedef struct {
    int    pass;
    int    late;
    int    two;
    string label;
  } upset_case_t;

  // Each case flips bits at the end of the cycle before its slot's read in one pass, so that
  // this pass is the first to see them, or (late) at the end of the read cycle itself, so that
  // only the next pass does. The counts are polled across the act, a UE is checked against its
  // record at the pass end, and the next job on the bank sees the upset from C_0. A table
  // write of the unit then clears it.
  task test_mem_sched_upset();
    lbo_tb_mem_setup m;
    upset_case_t     cases      [$];
    int              used_words;
    mem_setup(m, 8);
    if (aborted) return;
    use_bank(1);
    used_words = lbo_pkg::SCHED_USED_WORDS;
    cases = '{
        '{4, 0, 0, "single, check pass 2"},
        '{2, 0, 1, "double, check pass 1"},
        '{3, 0, 0, "single, variable pass 1"},
        '{1, 0, 1, "double, variable pass 0"},
        '{2, 1, 1, "double, after the read of check pass 1"},
        '{5, 1, 0, "single, after the read of variable pass 2"}
    };

    foreach (cases[k]) begin
      lbo_tb_frame     f;
      lbo_tb_frame     next;
      longint unsigned start;
      longint unsigned act;
      longint unsigned next_check0;
      int              slot;
      int              chunk;
      int              bit0;
      int              bit1;
      int              act_pass;
      slot  = $urandom_range(m.c.sched_len - 1);
      chunk = $urandom_range(used_words - 1);
      bit0  = $urandom_range(71);
      bit1  = cases[k].two ? (bit0 + 1 + $urandom_range(70)) % 72 : -1;

      f = make_frame(m.c, m.hard);
      send(f);
      start    = f.t_last + 3;
      act_pass = cases[k].pass + cases[k].late;
      act      = sched_pass_end(m.c, start, act_pass);
      sched_upset(sched_read(m.c, start, cases[k].pass, slot) - 1 + longint'(cases[k].late), 1,
                  slot, chunk, bit0, bit1);
      poll_mem_counts(cases[k].label, act + 8);
      drain();
      mem_compare(cases[k].label);
      if (cases[k].two)
        expect_last_records('{record_of(10, f, act - 1)}, cases[k].label);
      else
        expect_reg(REG_MEM_CE_INFO, 32'h1 | (32'd1 << 3) | (32'(chunk) << 4) | (32'(bit0) << 10));

      next = make_frame(m.c, m.hard);
      send(next);
      drain();
      mem_compare({cases[k].label, ", next job"});
      next_check0 = next.t_last + longint'(rel_check_pass(m.c, 0));
      if (cases[k].two)
        expect_last_records('{record_of(10, next, next_check0 - 1)},
                            {cases[k].label, ", next job"});
      mem_clear_all();

      rewrite_aside(m.c, RAM_SCHED, slot, chunk);
    end

    // Slots at and above L are never read
    if (m.c.sched_len < lbo_pkg::SCHED_SLOTS) begin
      lbo_tb_frame f;
      int          slot;
      slot = m.c.sched_len + $urandom_range(lbo_pkg::SCHED_SLOTS - m.c.sched_len - 1);
      f    = make_frame(m.c, m.hard);
      send(f);
      sched_upset(f.t_last + longint'(rel_check_pass(m.c, 1)), 1, slot, 0, 3, 40);
      drain();
      send(make_frame(m.c, m.hard));
      drain();
      mem_compare("slot at or above L");
      rewrite_aside(m.c, RAM_SCHED, slot, 0);
    end
    expect_mem("schedule upsets", 6, 6, 6);
  endtask

  // DENSE UPSETS ON A CLUSTER BANK
  // Flips one or two codeword bits of a dense chunk in the RAM at the end of cycle t.
  task dense_upset(longint unsigned t, int bank, int column, int chunk, int bit0, int bit1 = -1);
    if (now() > t) begin
      sb.fail($sformatf("dense upset aimed at %0d is too late at %0d", t, now()));
      return;
    end
    wait_until(t);
    $display("MEM dense upset at %0d: bank %0d column %0d chunk %0d bits %0d %0d", t, bank,
             column, chunk, bit0, bit1);
    sys.flip_dense(bank, column, chunk, bit0, bit1);
    lbo_model_dense_flip(t, bank, column, chunk, bit0, bit1);
  endtask

  // A stored codeword bit of a dense chunk other than avoid: data bits below the chunk's
  // width, or check bits 64 to 71
  function int dense_bit(int chunk, int avoid = -1);
    int width;
    int pick;
    width = lbo_pkg::M_MAX - 64 * chunk;
    if (width > 64) width = 64;
    do begin
      pick = $urandom_range(width + 7);
      if (pick >= width) pick = 64 + pick - width;
    end while (pick == avoid);
    return pick;
  endfunction

  // Read cycles of sorted position k by the load and by the labelling, for a job whose OSD-0
  // is ready at e0
  function longint unsigned load_read(lbo_tb_case c, longint unsigned e0, int k);
    return e0 - longint'(osd_cols(c.n) + lbo_pkg::N_OSD + 23 - k);
  endfunction

  function longint unsigned label_read(lbo_tb_case c, longint unsigned e0, int k);
    return e0 - longint'(osd_cols(c.n) + 16 - k);
  endfunction

  typedef struct {
    int    column;  // 0 the region column, 1 the column past the region
    int    at_label;  // 0 at the load's read of the column, 1 at its label read
    int    offset;  // cycles from the end of that read cycle
    int    two;
    string label;
  } dense_case_t;

  // The hand case three_and_copy releases a combination of improved clusters. Each upset
  // lands at a read cycle of the job's load or labelling, and the job, its counts, captures and
  // records are checked against the model, then the next job on the bank, which reads the
  // flipped chunk at its load. A write of the unit then clears the chunk.
  task test_cluster_label_ue();
    lbo_tb_case     c;
    dense_case_t    cases       [$];
    cluster_probe_t p;
    int             region_column;
    int             past_column;
    int             ce_total;
    int             ue_total;
    hand_use("cl_split", c);
    if (aborted) return;
    hand_read("cl_split", "three_and_copy");
    if (aborted) return;
    void'(hand_probe(hand_bank, "three_and_copy"));

    // Without an upset the combination is released, and it beats the OSD-CS best
    void'(probe_cluster(hand_bank, hand_s, p));
    region_column = 4;
    past_column   = 10;
    if (p.combined != 1 || p.improved < 2 || p.delta_comb >= p.delta_cs)
      sb.fail($sformatf("three_and_copy: combined %0d improved %0d deltas %0d %0d, %s",
                        p.combined, p.improved, p.delta_cs, p.delta_comb,
                        "no combination to drop"));
    if (lbo_model_probe_position(region_column) >= p.kstar ||
        lbo_model_probe_position(past_column) < p.kstar)
      sb.fail($sformatf("three_and_copy: columns %0d and %0d at %0d and %0d, k* %0d",
                        region_column, past_column, lbo_model_probe_position(region_column),
                        lbo_model_probe_position(past_column), p.kstar));
    if (sb.errors > 0) return;

    cases = '{
        '{0, 0, 0, 1, "double, after the load's read"},
        '{0, 1, -1, 1, "double, before the label read"},
        '{0, 0, 4, 0, "single, between the reads"},
        '{1, 0, 0, 1, "double past the region, after its load read"},
        '{0, 0, -1, 1, "double, before the load's read"},
        '{0, 0, -1, 0, "single, before the load's read"}
    };
    ce_total = 0;
    ue_total = 0;
    mem_clear_all();
    foreach (cases[k]) begin
      lbo_tb_frame     f;
      lbo_tb_frame     next;
      longint unsigned e0;
      longint unsigned t;
      int              column;
      int              position;
      int              chunk;
      int              bit0;
      int              bit1;
      bit              label_only;
      bit              load_sees;
      column     = cases[k].column ? past_column : region_column;
      position   = lbo_model_probe_position(column);
      chunk      = $urandom_range((c.m + 63) / 64 - 1);
      bit0       = dense_bit(chunk);
      bit1       = cases[k].two ? dense_bit(chunk, bit0) : -1;
      load_sees  = !cases[k].at_label && cases[k].offset < 0;
      label_only = !load_sees && cases[k].column == 0;

      f = make_frame(c, hand_s);
      send(f);
      e0 = f.t_last + longint'(rel_osd0(c));
      t  = cases[k].at_label ? label_read(c, e0, position) : load_read(c, e0, position);
      t  = t + longint'(cases[k].offset);
      dense_upset(t, hand_bank, column, chunk, bit0, bit1);
      poll_mem_counts(cases[k].label, e0 + 4);
      drain();
      expect_headers(f, 1, cases[k].label);
      mem_compare(cases[k].label);

      // The job itself
      if (cases[k].two && load_sees) begin
        expect_status(f, 4, cases[k].label);
        ue_total++;
      end else if (cases[k].two && label_only) begin
        bit [4095:0] e;
        e = correction_sent(f);
        expect_status(f, 1, cases[k].label);
        if (e == hand_e[hand_groups-1])
          sb.fail({cases[k].label, ": the combination was released"});
        if (lbo_model_cost(hand_bank, e) != hand_cost0 + p.delta_cs)
          sb.fail($sformatf("%s: cost %0d, the OSD-CS best costs %0d", cases[k].label,
                            lbo_model_cost(hand_bank, e), hand_cost0 + p.delta_cs));
        ue_total++;
      end else begin
        hand_expect(f, hand_groups - 1, cases[k].label);
      end
      if (sb.header_of.exists(f.job_id) &&
          hdr_mem(sb.header_of[f.job_id]) != (cases[k].two && (load_sees || label_only)))
        sb.fail($sformatf("%s: header memory bit %0d", cases[k].label,
                          hdr_mem(sb.header_of[f.job_id])));
      if (cases[k].two && (load_sees || label_only)) begin
        expect_last_records('{record_of(11, f, e0 - 1)}, cases[k].label);
        expect_reg(REG_MEM_UE_INFO, 32'h1 | (32'(RAM_DENSE) << 1) | (32'(hand_bank) << 3) |
                                        (32'(chunk) << 4));
        expect_reg(REG_MEM_UE_ADDR, 32'(column));
      end
      if (!cases[k].two) begin
        ce_total++;
        expect_reg(REG_MEM_CE_INFO, 32'h1 | (32'(RAM_DENSE) << 1) | (32'(hand_bank) << 3) |
                                        (32'(chunk) << 4) | (32'(bit0) << 10));
        expect_reg(REG_MEM_CE_ADDR, 32'(column));
      end
      expect_count({cases[k].label, ": MEM_CE"}, lbo_model_mem_count(now() + 1, 0), ce_total);
      expect_count({cases[k].label, ": MEM_UE"}, lbo_model_mem_count(now() + 1, 1), ue_total);

      // The next job reads the chunk at its load
      next = make_frame(c, hand_s);
      send(next);
      drain();
      mem_compare({cases[k].label, ", next job"});
      if (cases[k].two) begin
        expect_status(next, 4, {cases[k].label, ", next job"});
        expect_last_records('{record_of(11, next, next.t_last + longint'(rel_osd0(c)) - 1)},
                            {cases[k].label, ", next job"});
        ue_total++;
      end else begin
        hand_expect(next, hand_groups - 1, {cases[k].label, ", next job"});
        ce_total++;
      end
      expect_count({cases[k].label, ", next job: MEM_CE"}, lbo_model_mem_count(now() + 1, 0),
                   ce_total);
      expect_count({cases[k].label, ", next job: MEM_UE"}, lbo_model_mem_count(now() + 1, 1),
                   ue_total);
      mem_clear_all();
      rewrite_aside_bank(c, RAM_DENSE, column, chunk);
    end

    // Clean again
    begin
      lbo_tb_frame f;
      f = make_frame(c, hand_s);
      send(f);
      drain();
      hand_expect(f, hand_groups - 1, "after the rewrites");
      mem_compare("after the rewrites");
    end
    if (lbo_model_unpredicted() != 0) sb.fail("the model could not place a dense upset");
    dense_upset_reach();
  endtask

  // Double upsets before the load on columns and chunks anywhere in the default code, the
  // first in the upper half of the columns, which the full build keeps in its second stack of
  // macros. The code goes into the bank that the hand case left inactive.
  task dense_upset_reach();
    lbo_tb_case  c;
    bit  [255:0] hard;
    int          bank;
    bank = 1 - hand_bank;
    load_case(bank, default_case(), c);
    if (aborted) return;
    use_bank(bank);
    wr(REG_DELAY, delay_full_bank(c, bank), OKAY);
    hard = hard_syndrome(bank, c);
    for (int k = 0; k < 3; k++) begin
      lbo_tb_frame     f;
      longint unsigned e0;
      int              column;
      int              chunk;
      int              bit0;
      string           what;
      column = (k == 0) ? c.n / 2 + $urandom_range(c.n - c.n / 2 - 1) : $urandom_range(c.n - 1);
      chunk  = $urandom_range((c.m + 63) / 64 - 1);
      bit0   = dense_bit(chunk);
      what   = $sformatf("double upset before the load, column %0d chunk %0d", column, chunk);
      f = make_frame(c, hard);
      send(f);
      e0 = f.t_last + longint'(rel_osd0(c));
      dense_upset(now() + 2, bank, column, chunk, bit0, dense_bit(chunk, bit0));
      drain();
      mem_compare(what);
      expect_status(f, 4, what);
      expect_last_records('{record_of(11, f, e0 - 1)}, what);
      expect_reg(REG_MEM_UE_INFO, 32'h1 | (32'(RAM_DENSE) << 1) | (32'(bank) << 3) |
                                      (32'(chunk) << 4));
      expect_reg(REG_MEM_UE_ADDR, 32'(column));
      mem_clear_all();
      use_bank(hand_bank);
      rewrite_unit(c, bank, RAM_DENSE, column, chunk);
      use_bank(bank);
    end
  endtask
