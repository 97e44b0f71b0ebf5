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
    used_words = lbo_pkg::SCHED_SWITCH_WORDS + lbo_pkg::N_MAX / 64;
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
