  // MEMORY PROTECTION
  // Included in the test class. RAM codes follow the register map.
  localparam int RAM_SCHED = 0;
  localparam int RAM_DENSE = 1;
  localparam int RAM_ADJ = 2;
  localparam int RAM_CSTORE = 3;

  function logic [31:0] inject_value(int ram, int bank, int chunk, int bit0, int bit1 = -1);
    logic [31:0] value;
    value = 32'h1;
    value[3:2] = 2'(ram);
    value[4] = 1'(bank);
    value[10:5] = 6'(chunk);
    value[17:11] = 7'(bit0);
    if (bit1 >= 0) begin
      value[24:18] = 7'(bit1);
      value[25]    = 1'b1;
    end
    return value;
  endfunction

  // The scoreboard hands every MEM_INJECT write to the model.
  task inject_arm(int ram, int bank, int chunk, int bit0, int bit1 = -1);
    wr(REG_MEM_INJECT, inject_value(ram, bank, chunk, bit0, bit1), OKAY);
  endtask

  task inject_disarm();
    wr(REG_MEM_INJECT, 32'h0, OKAY);
  endtask

  // Byte offset and length of the table unit that holds a chunk of a RAM word
  function int unit_offset(int ram, int word, int chunk);
    case (ram)
      RAM_SCHED:
      return lbo_pkg::TBL_SCHED_BASE + 8 * (word * lbo_pkg::SCHED_SLOT_WORDS + chunk / 4 * 4);
      RAM_DENSE: return lbo_pkg::TBL_DENSE_BASE + 8 * word * lbo_pkg::DENSE_UNIT;
      default:   return lbo_pkg::TBL_ADJ_BASE + 64 * word;
    endcase
  endfunction

  function int unit_words(int ram);
    case (ram)
      RAM_SCHED: return 4;
      RAM_DENSE: return lbo_pkg::DENSE_UNIT;
      default:   return 8;
    endcase
  endfunction

  // Writes one unit of a bank again with the case's words, zero where the case has none.
  task rewrite_unit(lbo_tb_case c, int bank, int ram, int word, int chunk, int expect_resp = OKAY);
    bit   [63:0] words  [$];
    int          offset;
    logic [ 1:0] resp;
    offset = unit_offset(ram, word, chunk);
    for (int k = 0; k < unit_words(ram); k++) begin
      bit [63:0] value;
      value = '0;
      foreach (c.tbl_offset[x]) if (c.tbl_offset[x] == offset + 8 * k) value = c.tbl_word[x];
      words.push_back(value);
    end
    tbl.burst(table_addr(bank, offset), words, resp);
    if (resp != 2'(expect_resp))
      sb.fail($sformatf(
              "table unit %h of bank %0d: BRESP %0d, expected %0d", offset, bank, resp, expect_resp
              ));
  endtask

  // Arms an injection and stores it into one word of an inactive, unlocked bank.
  task inject_word(lbo_tb_case c, int bank, int ram, int word, int chunk, int bit0, int bit1 = -1);
    logic [31:0] value;
    inject_arm(ram, bank, chunk, bit0, bit1);
    rewrite_unit(c, bank, ram, word, chunk);
    rd(REG_MEM_INJECT, value);
    if (value[1:0] != 2'b10)
      sb.fail($sformatf("MEM_INJECT reads %h after its write, expected DONE", value));
  endtask

  // Stores an error into a unit of bank 1, or writes the unit clean again, with bank 0
  // selected for the write, then selects bank 1 again.
  task inject_aside(lbo_tb_case c, int ram, int word, int chunk, int bit0, int bit1 = -1);
    use_bank(0);
    inject_word(c, 1, ram, word, chunk, bit0, bit1);
    use_bank(1);
  endtask

  task rewrite_aside(lbo_tb_case c, int ram, int word, int chunk);
    use_bank(0);
    rewrite_unit(c, 1, ram, word, chunk);
    use_bank(1);
  endtask

  // Active bank for the next frames, from a state with both slots free.
  task use_bank(int bank);
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, (32'h1 << bank) | 32'h10 | (32'(bank) << 5), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // Bank 1 takes the case and is marked valid while bank 0 stays selected, so that words of
  // bank 1 can be injected before use_bank(1). D is set for a complete decode.
  task mem_setup(output lbo_tb_mem_setup m, input int iters = -1, input string case_name = "");
    m = new();
    load_case(1, (case_name == "") ? default_case() : case_name, m.c, iters);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h2, OKAY);
    m.full      = delay_full(m.c);
    m.nb        = m.c.correction_beats();
    m.check_len = (m.c.n + 7) / 8 + 6;
    m.hard      = hard_syndrome(1, m.c);
    m.column    = $urandom_range(m.c.n - 1);
    wr(REG_DELAY, m.full, OKAY);
  endtask

  // Bank 1 takes the build's case and bank 0 a second one, with bank 1 valid and selected.
  task load_two_cases(output lbo_tb_case c1, output lbo_tb_case c0, input string case0,
                      input int iters = -1);
    load_case(1, default_case(), c1, iters);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    load_case(0, case0, c0, iters);
  endtask

  task arm_switch(longint unsigned b);
    wr(REG_SWITCH_LO, b[31:0], OKAY);
    wr(REG_SWITCH_HI, b[63:32], OKAY);
    wr(REG_SWITCH_ARM, 1, OKAY);
  endtask

  task mem_clear_all();
    wr(REG_MEM_CE_INFO, 32'h1, OKAY);
    wr(REG_MEM_UE_INFO, 32'h1, OKAY);
    wr(REG_IRQ_STATUS, 32'h300, OKAY);
  endtask

  // Lag from offering a MEM_INJECT write to the cycle it takes effect.
  task measure_write_lag(output int lag);
    longint unsigned       offer;
    logic            [1:0] resp;
    offer = now() + 20;
    wait_until(offer - 1);
    ctl.write(REG_MEM_INJECT, 32'h0, resp, 1);
    cycles(1);
    lag = int'(sb.last_inject_time - offer);
  endtask

  // Arms an injection that takes effect in cycle t.
  task inject_at(longint unsigned t, int lag, logic [31:0] value);
    logic [1:0] resp;
    if (now() + longint'(lag) + 1 > t) begin
      sb.fail($sformatf("injection aimed at %0d is too late at %0d", t, now()));
      return;
    end
    wait_until(t - longint'(lag) - 1);
    ctl.write(REG_MEM_INJECT, value, resp, 1);
    cycles(1);
    if (sb.last_inject_time != t)
      sb.fail($sformatf("injection took effect at %0d, aimed at %0d", sb.last_inject_time, t));
  endtask

  // Captures, IRQ bits 8 and 9 and the injection status against the model.
  task check_mem_regs();
    logic [31:0] info;
    logic [31:0] addr;
    logic [31:0] value;
    int          want_info;
    int          want_addr;
    for (int ue = 0; ue < 2; ue++) begin
      rd(ue ? REG_MEM_UE_INFO : REG_MEM_CE_INFO, info);
      void'(lbo_model_mem_capture(sb.last_read_time, ue, want_info, want_addr));
      rd(ue ? REG_MEM_UE_ADDR : REG_MEM_CE_ADDR, addr);
      if (info != 32'(want_info) || addr != 32'(want_addr))
        sb.fail($sformatf(
                "%s capture reads %h addr %0d, expected %h addr %0d",
                ue ? "UE" : "CE",
                info,
                addr,
                want_info,
                want_addr
                ));
    end
    rd(REG_IRQ_STATUS, value);
    if ((value & 32'h300) != 32'(lbo_model_mem_irq(sb.last_read_time)))
      sb.fail($sformatf(
              "IRQ_STATUS bits 9:8 read %h, expected %h",
              value[9:8],
              lbo_model_mem_irq(
                  sb.last_read_time
              ) >> 8
              ));
    rd(REG_MEM_INJECT, value);
    if (value[1:0] != 2'(lbo_model_inject_status(sb.last_read_time)))
      sb.fail($sformatf(
              "MEM_INJECT ARM and DONE read %b, expected %b",
              value[1:0],
              2'(lbo_model_inject_status(
                  sb.last_read_time
              ))
              ));
    if (lbo_model_unpredicted() != 0)
      sb.fail("an injection met planned column-store writes that the model cannot place");
  endtask

  task expect_mem(string what, int flags, int ce, int ue);
    expect_count({what, ": headers with the memory flag"}, sb.mem_flags_seen, flags);
    expect_count({what, ": MEM_CE"}, lbo_model_mem_count(now() + 1, 0), ce);
    expect_count({what, ": MEM_UE"}, lbo_model_mem_count(now() + 1, 1), ue);
  endtask

  // A random counted chunk of a RAM word for the code, and the word
  task pick_target(lbo_tb_case c, int ram, output int word, output int chunk);
    int column;
    case (ram)
      RAM_SCHED: begin
        word  = $urandom_range(c.sched_len - 1);
        chunk = $urandom_range(lbo_pkg::SCHED_USED_WORDS - 1);
      end
      RAM_DENSE: begin
        word  = $urandom_range(c.n - 1);
        chunk = $urandom_range((c.m + 63) / 64 - 1);
      end
      RAM_ADJ: begin
        column = $urandom_range(c.n - 1);
        word   = column / 8;
        chunk  = column % 8;
      end
      default: begin
        word  = 0;
        chunk = 0;
      end
    endcase
  endtask

  // SINGLE AND DOUBLE ERRORS IN EVERY RAM AND BANK
  task test_mem_single_double();
    lbo_tb_case         c     [2];
    bit         [255:0] hard;
    int                 full;
    int                 flags;
    int                 ce;
    int                 ue;
    load_two_cases(c[1], c[0], default_case());
    if (aborted) return;
    full = delay_full(c[1]);
    wr(REG_DELAY, full, OKAY);
    wr(REG_BANK_CTRL, 32'h3, OKAY);
    hard  = hard_syndrome(1, c[1]);
    flags = 0;
    ce    = 0;
    ue    = 0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int ram = 0; ram < 4; ram++) begin
        for (int two = 0; two < 2; two++) begin
          int word;
          int chunk;
          int bit0;
          int bit1;
          pick_target(c[bank], ram, word, chunk);
          bit0 = $urandom_range(ram == RAM_ADJ ? 59 : 31);
          bit1 = two ? 64 + $urandom_range(7) : -1;
          $display("MEM bank %0d RAM %0d word %0d chunk %0d bits %0d %0d", bank, ram, word, chunk,
                   bit0, bit1);
          use_bank(1 - bank);
          if (ram == RAM_CSTORE) inject_arm(ram, bank, chunk, bit0, bit1);
          else inject_word(c[bank], bank, ram, word, chunk, bit0, bit1);
          use_bank(bank);
          send(make_frame(c[bank], hard));
          drain();
          check_mem_regs();
          mem_clear_all();
          if (two) ue++;
          else ce++;
          if (two && ram != RAM_ADJ) flags++;
          expect_mem($sformatf("bank %0d RAM %0d", bank, ram), flags, ce, ue);

          // Clean the word again
          if (ram != RAM_CSTORE) begin
            use_bank(1 - bank);
            rewrite_unit(c[bank], bank, ram, word, chunk);
          end
        end
      end
    end
  endtask

  // SCHEDULE ERROR WITH BOTH BANKS IN FLIGHT
  // Bank 0 carries a double error in slot 0. Each round arms a switch and sends a frame to
  // each bank around B, the bank-0 frame first in the second round, so the other bank's job
  // waits on an engine that the stopped job frees.
  task test_mem_sched_two_banks();
    lbo_tb_case              c1;
    lbo_tb_case              c0;
    int                      full;
    longint unsigned         b;
    lbo_tb_frame             f;
    bit              [255:0] hard1;
    bit              [255:0] hard0;
    load_two_cases(c1, c0, (lbo_pkg::N_OSD == 64) ? "hgp" : default_case(), 32);
    if (aborted) return;
    full = delay_full(c1);
    if (delay_full(c0) > full) full = delay_full(c0);
    wr(REG_DELAY, full, OKAY);
    wr(REG_BANK_CTRL, 32'h3, OKAY);
    use_bank(1);
    inject_word(c0, 0, RAM_SCHED, 0, 0, 5, 9);
    hard1 = hard_syndrome(1, c1);
    hard0 = hard_syndrome(0, c0);

    for (int round = 0; round < 2; round++) begin
      int first_bank;
      first_bank = 1 - round;  // the old bank, bound by a capture before B
      b = now() + 100;
      arm_switch(b);
      wait_until(b + 2);
      f = make_frame(first_bank ? c1 : c0, first_bank ? hard1 : hard0);
      f.capture_fixed = 1;
      f.capture = b - 1;
      send(f);
      f = make_frame(first_bank ? c0 : c1, first_bank ? hard0 : hard1);
      f.capture_fixed = 1;
      f.capture = b + 1 + lbo_pkg::COR_BEATS_MAX;
      send(f);
      drain();
      wait_until(b + full + 4);
      check_mem_regs();
    end
    expect_mem("schedule on one bank", 2, 0, 2);
  endtask

  // DENSE ERROR WITH A JOB THAT CONVERGES AND ONE THAT RUNS OSD
  task test_mem_dense_paths();
    lbo_tb_mem_setup         m;
    bit              [255:0] easy;
    int                      conv_k;
    mem_setup(m);
    if (aborted) return;
    inject_aside(m.c, RAM_DENSE, $urandom_range(m.c.n - 1), 0, 2, 3);
    conv_k = -1;
    for (int tries = 0; tries < 200 && conv_k < 0; tries++) begin
      easy   = m.c.syndrome_of(m.c.random_error(1 + tries % 3));
      conv_k = conv_iter(1, m.c, easy);
    end
    if (conv_k < 0) sb.fail("no syndrome converges");

    // One at a time, then both in flight
    send(make_frame(m.c, easy));
    drain();
    expect_mem("converging job", 0, 0, 0);
    send(make_frame(m.c, hard_syndrome(1, m.c)));
    drain();
    expect_mem("job in OSD", 1, 0, 1);
    send(make_frame(m.c, hard_syndrome(1, m.c)));
    cycles(40);
    send(make_frame(m.c, easy));
    drain();
    expect_mem("both in flight", 2, 0, 2);
  endtask

  // COLUMN-STORE ERRORS BY GROUP
  task test_mem_cstore_groups();
    lbo_tb_case              c;
    bit              [255:0] hard;
    int                      full;
    int                      lag;
    int                      k_count;
    int                      last_word;
    int                      live;
    int                      entry_w;
    longint unsigned         w_prev;
    longint unsigned         w_last;
    lbo_tb_frame             f;
    bring_up((lbo_pkg::N_OSD == 64) ? "tiny" : default_case(), c, 3072);
    if (aborted) return;
    full = delay_full(c);
    hard = hard_syndrome(1, c);

    // Group 0 merges: OSD-0 with the flag
    inject_arm(RAM_CSTORE, 0, 0, 1, 2);
    send_d(c, hard, full);
    drain();
    expect_mem("group 0 merged", 1, 0, 1);

    // Group 0 would merge at the cutoff: dropped
    inject_arm(RAM_CSTORE, 0, 0, 1, 2);
    send_cut(c, hard, rel_osd0(c) + 13);
    drain();
    expect_mem("group 0 after the cutoff", 1, 0, 1);
    check_mem_regs();

    // The last word, armed between the writes of the word before it and its own
    k_count   = c.n - c.rank;
    last_word = (k_count + 7) / 8 - 1;
    live      = k_count - 8 * last_word;
    entry_w   = lbo_pkg::CSTORE_ENTRY_W;
    if (last_word < 1) begin
      sb.fail("the code has one column-store word");
      return;
    end
    measure_write_lag(lag);
    for (int past = 0; past < 2; past++) begin
      int chunk;
      chunk = past ? (live * entry_w + 63) / 64 : (live * entry_w - 1) / 64;
      if (chunk >= lbo_pkg::CSTORE_CHUNKS) continue;
      wr(REG_DELAY, full, OKAY);
      f = make_frame(c, hard);
      send(f);
      w_prev = lbo_model_cstore_write(last_word - 1);
      w_last = lbo_model_cstore_write(last_word);
      $display("MEM column-store words %0d and %0d written at %0d and %0d, live %0d, chunk %0d",
               last_word - 1, last_word, w_prev, w_last, live, chunk);
      if (w_prev == 0 || w_last <= w_prev) sb.fail("no column-store write window");
      else inject_at(w_last - 1, lag, inject_value(RAM_CSTORE, 0, chunk, 0, 1));
      drain();
      check_mem_regs();
    end
    expect_mem("last word", 2, 0, 2);
  endtask

  // CHUNKS NO READER USES
  task test_mem_unused_chunks();
    lbo_tb_case c;
    lbo_tb_case short_code;
    int         full;
    int         unused_column;
    load_two_cases(c, short_code, (lbo_pkg::N_OSD == 64) ? "tiny" : "hgp");
    if (aborted) return;
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    wr(REG_BANK_CTRL, 32'h3, OKAY);
    use_bank(0);

    // Slots at and above L, and the padding of a short dense chunk
    if (c.sched_len < lbo_pkg::SCHED_SLOTS) begin
      inject_word(c, 1, RAM_SCHED, c.sched_len, 0, 4, 7);
      inject_word(c, 1, RAM_SCHED, lbo_pkg::SCHED_SLOTS - 1, 0, 1, 2);
    end
    if (lbo_pkg::M_MAX < 64) inject_word(c, 1, RAM_DENSE, 0, 0, 50, 60);

    // The unused tail of a slot, where the build has one
    for (
        int w = lbo_pkg::SCHED_USED_WORDS;
        w < lbo_pkg::SCHED_SLOT_WORDS;
        w++
    )
      inject_word(c, 1, RAM_SCHED, 0, w, 5, 6);
    use_bank(1);
    for (int k = 0; k < 3; k++) begin
      send(make_frame(c, hard_syndrome(1, c)));
      drain();
    end
    expect_mem("slots past L", 0, 0, 0);

    // A smaller code: dense columns and adjacency columns at or above its N
    use_bank(1);
    unused_column = short_code.n + $urandom_range(lbo_pkg::N_MAX - short_code.n - 1);
    inject_word(short_code, 0, RAM_DENSE, unused_column, 0, 3, 4);
    if (short_code.n % 8 != 0)
      inject_word(short_code, 0, RAM_ADJ, short_code.n / 8, short_code.n % 8, 3, 4);
    if ((short_code.m + 63) / 64 < lbo_pkg::DENSE_UNIT)
      inject_word(short_code, 0, RAM_DENSE, 0, (short_code.m + 63) / 64, 3, 4);
    use_bank(0);
    wr(REG_DELAY, delay_full(short_code), OKAY);
    for (int k = 0; k < 3; k++) begin
      send(make_frame(short_code, hard_syndrome(0, short_code)));
      drain();
    end
    expect_mem("columns at or above N", 0, 0, 0);
    check_mem_regs();

    // The live columns of the last adjacency word still count
    if (short_code.n % 8 != 0) begin
      use_bank(1);
      inject_word(short_code, 0, RAM_ADJ, short_code.n / 8, short_code.n % 8 - 1, 3, 4);
      use_bank(0);
      send(make_frame(short_code, hard_syndrome(0, short_code)));
      drain();
      expect_mem("live column of a part word", 0, 0, 1);
    end
  endtask

  // ADJACENCY ERROR UNDER THE H.E CHECK
  task test_mem_adj_check();
    lbo_tb_mem_setup m;
    mem_setup(m);
    if (aborted) return;
    inject_aside(m.c, RAM_ADJ, m.column / 8, m.column % 8, 11, 12);

    // Complete, converged and cut to BP's hard decision, whose mismatch the void check hides
    send(make_frame(m.c, m.hard));
    drain();
    send(make_frame(m.c, '0));
    drain();
    for (int k = 0; k < 3; k++) begin
      send_cut(m.c, m.hard, 40 + 10 * k);
      drain();
    end
    expect_mem("adjacency UE", 0, 0, 5);
    expect_count("H.e fallback mismatches", sb.he_fallback, 0);

    // A single error is corrected and the check works
    inject_aside(m.c, RAM_ADJ, m.column / 8, m.column % 8, 11);
    mem_clear_all();
    for (int k = 0; k < 2; k++) begin
      send_cut(m.c, m.hard, 40);
      drain();
    end
    check_mem_regs();
    expect_mem("adjacency CE", 0, 2, 5);
  endtask

  // INJECTION DURING TABLE TRAFFIC
  // Each round arms while bursts go into bank 0 and jobs decode from bank 1, stops the bursts
  // once the injection is applied, so that no later pass rewrites the word, and decodes from
  // bank 0.
  task test_mem_inject_traffic();
    lbo_tb_case        c;
    int                full;
    bit                tables_done;
    logic       [31:0] value;
    bring_up(default_case(), c, 3072);
    if (aborted) return;
    load_case(0, default_case(), c);
    if (aborted) return;
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    tbl.delay_max    = 3;
    tbl.beat_gap_max = 2;
    for (int ram = 0; ram < 3; ram++) begin
      int tries;
      background_stop = 0;
      fork
        background_tables(c, 0, tables_done);
      join_none
      cycles($urandom_range(50, 400));
      inject_arm(ram, 0, 0, $urandom_range(31), 64 + $urandom_range(7));
      send(make_frame(c, hard_syndrome(1, c)));
      tries = 0;
      do begin
        cycles(20);
        rd(REG_MEM_INJECT, value);
        tries++;
      end while (value[0] && tries < 1000);
      background_stop = 1;
      wait (tables_done);
      if (value[1:0] != 2'b10) sb.fail($sformatf("injection into RAM %0d never applied", ram));
      drain();

      use_bank(0);
      for (int k = 0; k < 2; k++) begin
        send(make_frame(c, hard_syndrome(0, c)));
        drain();
      end
      use_bank(1);
    end
    measure("table_units_stored", sb.table_units_stored);
    measure("mem_ue_reported", lbo_model_mem_count(now() + 1, 1));
    if (lbo_model_mem_count(now() + 1, 1) == 0) sb.fail("no injected error reached a reader");
  endtask

  // INJECTION ARMED DURING A BANK SWITCH
  // Bank 1 is locked while the switch is pending, so its refused writes leave the injection
  // armed, and the first write after retirement takes it.
  task test_mem_inject_switch();
    lbo_tb_case             c1;
    lbo_tb_case             c0;
    int                     full;
    longint unsigned        b;
    logic            [31:0] value;
    bring_up_two_banks(c1, c0, full);
    if (aborted) return;
    send(make_frame(c1, hard_syndrome(1, c1)));
    b = now() + 300;
    arm_switch(b);
    inject_arm(RAM_SCHED, 1, 0, 6, 7);
    rewrite_unit(c1, 1, RAM_SCHED, 0, 0, SLVERR);
    rewrite_unit(c1, 0, RAM_SCHED, 0, 0, SLVERR);
    expect_reg(REG_MEM_INJECT, 32'h1, 32'h3);
    wait_until(b + full + 4);
    drain();
    rewrite_unit(c1, 1, RAM_SCHED, 0, 0);
    rd(REG_MEM_INJECT, value);
    if (value[1:0] != 2'b10) sb.fail($sformatf("MEM_INJECT reads %h after the write", value));

    // Back to bank 1, which now stops every job at C_0
    use_bank(1);
    for (int k = 0; k < 2; k++) begin
      send(make_frame(c1, hard_syndrome(1, c1)));
      drain();
    end
    expect_mem("switch", 2, 0, 2);
  endtask

  // D BELOW THE WORST CASE AROUND EVERY ACT
  task test_mem_cutoff_mark();
    lbo_tb_mem_setup m;
    int              acts [3];
    mem_setup(m);
    if (aborted) return;
    inject_aside(m.c, RAM_DENSE, $urandom_range(m.c.n - 1), 0, 0, 5);
    acts = '{rel_check_pass(m.c, 0), rel_osd0(m.c), rel_osd0(m.c) + 13};

    // The dense UE acts at E0, dropped at the cutoff
    for (int d = -1; d <= 1; d++) begin
      send_cut(m.c, m.hard, acts[1] + d);
      drain();
    end

    // The column-store UE at merge 0, with the dense image clean
    use_bank(0);
    for (int w = 0; w < m.c.n; w++) rewrite_unit(m.c, 1, RAM_DENSE, w, 0);
    use_bank(1);
    for (int d = -1; d <= 1; d++) begin
      inject_arm(RAM_CSTORE, 0, 0, 0, 1);
      send_cut(m.c, m.hard, acts[2] + d);
      drain();
    end
    inject_disarm();

    // The schedule UE at C_0
    inject_aside(m.c, RAM_SCHED, 0, 0, 8, 70);
    for (int d = -1; d <= 1; d++) begin
      send_cut(m.c, m.hard, acts[0] + d);
      drain();
    end
    expect_mem("acts around the cutoff", 3, 0, 3);
  endtask

  // ONE RECORD PER JOB AT 32 ITERATIONS
  task test_mem_record_flood();
    lbo_tb_mem_setup        m;
    int                     jobs;
    logic            [31:0] status;
    mem_setup(m, 32);
    if (aborted) return;
    use_bank(0);
    inject_word(m.c, 1, RAM_SCHED, m.c.sched_len - 1, 0, 20, 21);
    wr(REG_DELAY, 120, OKAY);
    use_bank(1);
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = 40;
    for (int k = 0; k < jobs; k++) begin
      send(make_frame(m.c, m.c.syndrome_of(m.c.random_error($urandom_range(1, 4)))));
      cycles($urandom_range(150, 250));
      if (k % 8 == 7) begin
        rd(REG_ERR_STATUS, status);
        if (status[8]) sb.fail("error-record FIFO overflowed");
        check_records();
      end
    end
    drain();
    rd(REG_ERR_STATUS, status);
    if (status[8]) sb.fail("error-record FIFO overflowed");
    expect_mem("flood", jobs, 0, jobs);
  endtask

  // MEMORY-ERROR REGISTERS
  task test_mem_registers();
    lbo_tb_case        c;
    logic       [31:0] value;
    logic       [31:0] fields;

    // MEM_INJECT keeps its fields, DONE is read-only and ARM follows the arm
    fields = inject_value(RAM_ADJ, 1, 5, 70, 71) & ~32'h1;
    wr(REG_MEM_INJECT, fields | 32'h2, OKAY);
    expect_reg(REG_MEM_INJECT, fields);
    wr(REG_MEM_INJECT, fields | 32'h1, OKAY);
    expect_reg(REG_MEM_INJECT, fields | 32'h1);
    inject_disarm();
    expect_reg(REG_MEM_INJECT, 32'h0);

    // A decode, a capture, then its clear
    load_case(1, default_case(), c);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h2, OKAY);
    inject_word(c, 1, RAM_SCHED, 0, 1, 66);
    wr(REG_MEM_INJECT, 32'h0, OKAY);
    expect_reg(REG_MEM_INJECT, 32'h2, 32'h3);
    use_bank(1);
    wr(REG_DELAY, delay_full(c), OKAY);
    wr(REG_IRQ_ENABLE, 32'h300, OKAY);
    send(make_frame(c, hard_syndrome(1, c)));
    drain();
    check_mem_regs();
    expect_reg(REG_MEM_CE_INFO, 32'h1 | (32'd1 << 3) | (32'd1 << 4) | (32'd66 << 10));
    if (sys.cb.irq !== 1'b1) sb.fail("interrupt low with MEM_CE set and enabled");
    wr(REG_MEM_CE_INFO, 32'h1, OKAY);
    expect_reg(REG_MEM_CE_INFO, 32'h0);
    expect_reg(REG_MEM_CE_ADDR, 32'h0);
    wr(REG_IRQ_STATUS, 32'h100, OKAY);
    cycles(2);
    if (sys.cb.irq !== 1'b0) sb.fail("interrupt high after MEM_CE was cleared");
    wr(REG_IRQ_ENABLE, 32'h0, OKAY);
  endtask

  // EVENTS OF ONE CYCLE
  // Lead from sending a frame of the code to its decision beat.
  task measure_lead(lbo_tb_case c, output int lead);
    lbo_tb_frame     f;
    longint unsigned sent_at;
    f       = make_frame(c, '0);
    sent_at = now();
    send(f);
    lead = int'(f.t_last - sent_at);
    drain();
  endtask

  // Frame decided in the given cycle, with a fixed capture time unless capture is 0.
  task send_at(lbo_tb_case c, bit [255:0] syndrome, longint unsigned decision, int lead,
               output lbo_tb_frame f, input longint unsigned capture = 0);
    f = make_frame(c, syndrome);
    if (capture != 0) begin
      f.capture_fixed = 1;
      f.capture       = capture;
    end
    if (now() + longint'(lead) >= decision)
      sb.fail($sformatf("frame aimed at %0d is too late at %0d", decision, now()));
    send_decided_at(f, decision, lead);
    if (f.t_last != decision)
      sb.fail($sformatf("frame decided at %0d, aimed at %0d", f.t_last, decision));
  endtask

  // The records read last, after reading out the FIFO.
  task expect_last_records(logic [83:0] expected[$], string what);
    int first;
    check_records();
    first = records.size() - expected.size();
    if (first < 0) begin
      sb.fail($sformatf("%s: %0d records read", what, records.size()));
      return;
    end
    foreach (expected[k])
      if (records[first+k] != expected[k])
        sb.fail($sformatf(
                "%s: record %0d from the end is reason %0d job %0d time %0d, expected reason %0d job %0d time %0d",
                what,
                expected.size() - k,
                records[first+k][83:80],
                records[first+k][79:64],
                records[first+k][63:0],
                expected[k][83:80],
                expected[k][79:64],
                expected[k][63:0]
                ));
  endtask

  // End of the H.e check of a job released alone at R.
  function longint unsigned check_end(lbo_tb_case c, longint unsigned r);
    return r + longint'(c.correction_beats() + 1 + (c.n + 7) / 8 + 6);
  endfunction

  // Job A with D 200 and the end of its H.e check. With a_in_slot1 a short job Z takes slot 0
  // first, so A takes slot 1.
  task start_job_a(lbo_tb_case c, int lead, bit a_in_slot1, output lbo_tb_frame a,
                   output longint unsigned check_end_a);
    lbo_tb_frame z;
    if (a_in_slot1) begin
      wr(REG_DELAY, 40, OKAY);
      send_at(c, '0, now() + 40, lead, z);
    end
    wr(REG_DELAY, 200, OKAY);
    a = make_frame(c, '0);
    send(a);
    check_end_a = check_end(c, a.capture + 200);
  endtask

  // Two jobs whose acts fall in one cycle: A's adjacency act at the end of its check and B's
  // schedule act at C_0. With a_in_slot1 a short job Z takes slot 0 first, so A takes slot 1
  // and B slot 0 once Z has left. The UE capture is cleared between the earlier acts and that
  // cycle, so it takes the event of slot 0.
  task acts_in_one_cycle(lbo_tb_case c, int lead, bit a_in_slot1);
    lbo_tb_frame     a;
    lbo_tb_frame     b;
    longint unsigned ea;
    longint unsigned eb;
    int              c0;
    c0 = rel_check_pass(c, 0);
    start_job_a(c, lead, a_in_slot1, a, ea);
    wait_until(a.t_last + longint'(c0) + 20);
    mem_clear_all();
    send_at(c, '0, ea - longint'(c0), lead, b);
    eb = check_end(c, b.capture + 200);
    drain();
    if (a_in_slot1)
      expect_last_records(
          '{record_of(10, b, ea - 1), record_of(12, a, ea - 1), record_of(12, b, eb - 1)},
          "acts of slot 0 and slot 1 in one cycle");
    else
      expect_last_records(
          '{record_of(12, a, ea - 1), record_of(10, b, ea - 1), record_of(12, b, eb - 1)},
          "acts of slot 0 and slot 1 in one cycle");
    check_mem_regs();
  endtask

  // A flush of one slot's job in the cycle of the other slot's adjacency act.
  task flush_on_act(lbo_tb_case c, int lead, int lag, bit a_in_slot1);
    lbo_tb_frame           a;
    lbo_tb_frame           held;
    longint unsigned       ea;
    logic            [1:0] resp;
    start_job_a(c, lead, a_in_slot1, a, ea);
    wr(REG_DELAY, 2000, OKAY);
    wait_until(a.t_last + 100);
    held = make_frame(c, '0);
    send(held);
    wait_until(ea - longint'(lag) - 1);
    ctl.write(REG_CTRL, 32'h3, resp, 1);
    cycles(1);
    if (sb.last_flush_cycle_time != ea)
      sb.fail($sformatf("flush cycle %0d, aimed at the check end %0d", sb.last_flush_cycle_time, ea
              ));
    drain();
    if (a_in_slot1)
      expect_last_records('{record_of(9, held, ea - 1), record_of(12, a, ea - 1)},
                          "flush of slot 0 and act of slot 1 in one cycle");
    else
      expect_last_records('{record_of(12, a, ea - 1), record_of(9, held, ea - 1)},
                          "act of slot 0 and flush of slot 1 in one cycle");
    check_mem_regs();
  endtask

  task test_mem_same_cycle();
    lbo_tb_mem_setup m;
    int              lead;
    int              lag;
    lbo_tb_frame     x;
    lbo_tb_frame     y;
    longint unsigned c0;
    mem_setup(m);
    if (aborted) return;
    inject_word(m.c, 1, RAM_SCHED, 0, 0, 30, 31);
    inject_word(m.c, 1, RAM_ADJ, 0, 1, 30, 31);
    use_bank(1);
    measure_lead(m.c, lead);
    measure_write_lag(lag);

    // A late frame admitted in the cycle of a schedule act: the rejection's record first
    send_at(m.c, '0, now() + 60, lead, x);
    c0 = x.t_last + longint'(rel_check_pass(m.c, 0));
    send_at(m.c, '0, c0 - 2, lead, y, c0 - 2 - longint'(m.full));
    drain();
    expect_last_records(
        '{
            record_of(6, y, c0 - 2),
            record_of(10, x, c0 - 1),
            record_of(12, x, check_end(m.c, x.capture + longint'(m.full)) - 1)
        },
        "rejection and act in one cycle");

    // Both slots act in one cycle, each way round
    acts_in_one_cycle(m.c, lead, 0);
    acts_in_one_cycle(m.c, lead, 1);

    // A flush record and an act in one cycle, each way round
    flush_on_act(m.c, lead, lag, 0);
    flush_on_act(m.c, lead, lag, 1);
  endtask

  // INJECTION ON THE CYCLE OF A COLUMN-STORE WRITE
  // An arm taking effect in the cycle of word 0's write misses it and lands in word 1, one a
  // cycle earlier lands in word 0, and an arm in the cycle the previous one is applied holds.
  task test_mem_arm_on_write();
    lbo_tb_case              c;
    bit              [255:0] hard;
    int                      full;
    int                      lag;
    longint unsigned         w0;
    lbo_tb_frame             f;
    logic            [ 31:0] value;
    bring_up((lbo_pkg::N_OSD == 64) ? "tiny" : default_case(), c, 3072);
    if (aborted) return;
    full = delay_full(c);
    wr(REG_DELAY, full, OKAY);
    hard = hard_syndrome(1, c);
    measure_write_lag(lag);
    for (int round = 0; round < 3; round++) begin
      if (round == 2) inject_arm(RAM_CSTORE, 0, 0, 5);
      f = make_frame(c, hard);
      send(f);
      w0 = lbo_model_cstore_write(0);
      $display("MEM column-store word 0 written at %0d, round %0d", w0, round);
      inject_at((round == 1) ? w0 - 1 : w0, lag, inject_value(RAM_CSTORE, 0, 0, 0, 1));
      if (round == 2) begin
        rd(REG_MEM_INJECT, value);
        if (value[1:0] != 2'(lbo_model_inject_status(sb.last_read_time)))
          sb.fail($sformatf(
                  "MEM_INJECT reads %h at %0d after the second arm", value, sb.last_read_time));
      end
      drain();
      check_mem_regs();
    end
    expect_mem("arms on a write cycle", 3, 1, 3);
  endtask

  // INJECTION RULES
  task test_mem_inject_rules();
    lbo_tb_mem_setup        m;
    bit              [63:0] words  [$];
    logic            [ 1:0] resp;
    logic            [31:0] value;
    int                     column;
    int                     offset;
    mem_setup(m);
    if (aborted) return;
    column = $urandom_range(m.c.n - 2);

    // A unit dropped for its strobes is not stored, so the next unit takes the injection
    inject_arm(RAM_DENSE, 1, 0, 4, 9);
    offset = unit_offset(RAM_DENSE, column, 0);
    for (int k = 0; k < 2 * lbo_pkg::DENSE_UNIT; k++) begin
      bit [63:0] word;
      word = '0;
      foreach (m.c.tbl_offset[x]) if (m.c.tbl_offset[x] == offset + 8 * k) word = m.c.tbl_word[x];
      words.push_back(word);
    end
    tbl.burst(table_addr(1, offset), words, resp, 2'd1, 3'd3, 0);
    expect_count("BRESP of a burst with a dropped unit", resp, SLVERR);
    rd(REG_MEM_INJECT, value);
    if (value[1:0] != 2'b10) sb.fail($sformatf("MEM_INJECT reads %h after the burst", value));

    // A SCHED unit that does not cover the chunk leaves the injection armed
    inject_arm(RAM_SCHED, 1, 5, 3, 4);
    rewrite_unit(m.c, 1, RAM_SCHED, 1, 0);
    expect_reg(REG_MEM_INJECT, 32'h1, 32'h3);
    if (lbo_pkg::SCHED_SLOT_WORDS > 5) begin
      rewrite_unit(m.c, 1, RAM_SCHED, 1, 5);
      expect_reg(REG_MEM_INJECT, 32'h2, 32'h3);
    end
    inject_disarm();
    expect_reg(REG_MEM_INJECT, 32'h0, 32'h1);

    // A bit number above 71 is not stored, so one data bit gives a CE
    inject_word(m.c, 1, RAM_ADJ, column / 8, column % 8, 100, 17);

    // Decode: the dense UE, the schedule UE in slot 1 where the layout build stored it, the CE
    use_bank(1);
    wr(REG_DELAY, m.full, OKAY);
    for (int k = 0; k < 2; k++) begin
      send(make_frame(m.c, hard_syndrome(1, m.c)));
      drain();
    end
    check_mem_regs();
    expect_count("MEM_CE", lbo_model_mem_count(now() + 1, 0), 2);
  endtask

  // RESET
  // Reset disarms the injection and clears the reports, and the RAM keeps its words.
  task test_mem_reset();
    lbo_tb_mem_setup        m;
    logic            [31:0] value;
    mem_setup(m);
    if (aborted) return;
    inject_word(m.c, 1, RAM_SCHED, 0, 0, 1, 2);
    use_bank(1);
    send(make_frame(m.c, hard_syndrome(1, m.c)));
    drain();
    check_mem_regs();
    inject_arm(RAM_DENSE, 1, 0, 1, 2);

    reset();
    expect_reg(REG_MEM_INJECT, 32'h0);
    expect_reg(REG_MEM_UE, 32'h0);
    expect_reg(REG_MEM_UE_INFO, 32'h0);
    rewrite_unit(m.c, 1, RAM_DENSE, 0, 0);
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_DELAY, m.full, OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
    for (int k = 0; k < 2; k++) begin
      send(make_frame(m.c, hard_syndrome(1, m.c)));
      drain();
    end
    rd(REG_MEM_INJECT, value);
    if (value[1:0] != 2'b00) sb.fail($sformatf("MEM_INJECT reads %h after reset", value));
    expect_mem("after reset", 3, 0, 2);
  endtask

  // FIRST EVENT OF AN ACT
  // Two CEs and two UEs in the schedule, read in slot order, and two dense CEs, read in the
  // load's order, each go to the captures by the model's first event.
  task test_mem_first_event();
    lbo_tb_mem_setup m;
    int              slot_a;
    int              slot_b;
    int              col_a;
    int              col_b;
    mem_setup(m);
    if (aborted) return;
    slot_a = $urandom_range(m.c.sched_len - 1);
    slot_b = $urandom_range(m.c.sched_len - 1);
    if (slot_b == slot_a) slot_b = (slot_a + 1) % m.c.sched_len;
    col_a = $urandom_range(m.c.n - 1);
    col_b = $urandom_range(m.c.n - 1);
    if (col_b == col_a) col_b = (col_a + 1) % m.c.n;
    inject_word(m.c, 1, RAM_SCHED, slot_b, 1, 9);
    inject_word(m.c, 1, RAM_SCHED, slot_a, 2, 7);
    inject_word(m.c, 1, RAM_DENSE, col_a, 0, 3);
    inject_word(m.c, 1, RAM_DENSE, col_b, 0, 2);
    use_bank(1);
    for (int k = 0; k < 4; k++) begin
      mem_clear_all();
      send(make_frame(m.c, hard_syndrome(1, m.c)));
      drain();
      check_mem_regs();
    end

    // Two schedule UEs
    inject_aside(m.c, RAM_SCHED, slot_b, 0, 1, 2);
    inject_aside(m.c, RAM_SCHED, slot_a, 3, 1, 2);
    mem_clear_all();
    send(make_frame(m.c, hard_syndrome(1, m.c)));
    drain();
    check_mem_regs();
  endtask

  // RANDOM ERRORS UNDER TRAFFIC
  // Each round stores random errors into the inactive bank (any RAM word and chunk, counted
  // or not, one or two bits, padding included), sometimes arms the column store, makes that
  // bank active and sends frames with random syndromes, D and gaps.
  task test_mem_random();
    lbo_tb_case c      [2];
    int         full;
    int         rounds;
    int         frames;
    load_two_cases(c[1], c[0], default_case());
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    full = delay_full(c[1]);
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = 6;
    if (!$value$plusargs("JOBS=%d", frames)) frames = 10;
    for (int round = 0; round < rounds; round++) begin
      int bank;
      bank = round % 2;
      use_bank(1 - bank);
      for (int k = 0; k < $urandom_range(1, 3); k++) begin
        int ram;
        int word;
        int chunk;
        int bit0;
        int bit1;
        ram = $urandom_range(2);
        case (ram)
          RAM_SCHED: begin
            word = $urandom_range(3) ? $urandom_range(c[bank].sched_len - 1) :
                $urandom_range(lbo_pkg::SCHED_SLOTS - 1);
            chunk = $urandom_range(lbo_pkg::SCHED_SLOT_WORDS - 1);
          end
          RAM_DENSE: begin
            word = $urandom_range(3) ? $urandom_range(c[bank].n - 1) :
                $urandom_range(lbo_pkg::N_MAX - 1);
            chunk = $urandom_range(lbo_pkg::DENSE_UNIT - 1);
          end
          default: begin
            word  = $urandom_range(lbo_pkg::N_MAX / 8 - 1);
            chunk = $urandom_range(7);
          end
        endcase
        bit0 = $urandom_range(71);
        bit1 = $urandom_range(9) < 7 ? $urandom_range(71) : -1;
        if (bit1 == bit0) bit1 = -1;
        $display("MEM round %0d bank %0d RAM %0d word %0d chunk %0d bits %0d %0d", round, bank,
                 ram, word, chunk, bit0, bit1);
        inject_arm(ram, bank, chunk, bit0, bit1);
        rewrite_unit(c[bank], bank, ram, word, chunk);
      end
      if ($urandom_range(1)) begin
        int chunk;
        chunk = $urandom_range(lbo_pkg::CSTORE_CHUNKS - 1);
        inject_arm(RAM_CSTORE, 0, chunk, $urandom_range(71), $urandom_range(1) ? 71 : -1);
      end
      use_bank(bank);
      for (int k = 0; k < frames; k++) begin
        lbo_tb_frame f;
        int          pick;
        pick = $urandom_range(99);
        if (pick < 70)
          f = make_frame(c[bank], c[bank].syndrome_of(c[bank].random_error($urandom_range(1, 6))));
        else if (pick < 90) f = make_frame(c[bank], c[bank].random_syndrome());
        else f = make_frame(c[bank], '0);
        if ($urandom_range(2) == 0) wr(REG_DELAY, $urandom_range(20, full + 50), OKAY);
        else wr(REG_DELAY, full, OKAY);
        send(f);
        cycles($urandom_range(3) == 0 ? $urandom_range(30) : $urandom_range(100, 1500));
        if (k % 4 == 3) check_records();
        if (sb.watchdog_fired) break;
      end
      drain();
      inject_disarm();
      check_records();
      check_mem_regs();
    end
    measure("mem_flags", sb.mem_flags_seen);
    measure("mem_ue_reported", lbo_model_mem_count(now() + 1, 1));
    measure("mem_ce_reported", lbo_model_mem_count(now() + 1, 0));
  endtask
