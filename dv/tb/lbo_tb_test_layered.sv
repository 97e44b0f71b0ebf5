  // LAYERED TESTS
  task run_layered(string test_name, output bit handled);
    handled = 1;
    case (test_name)
      "layered_basic":        test_layered_basic();
      "layered_empty":        test_layered_empty();
      "layered_last_pass":    test_layered_last_pass();
      "layered_cutoff":       test_layered_cutoff();
      "layered_soft":         test_layered_soft();
      "layered_erase":        test_layered_erase();
      "layered_alpha":        test_layered_alpha();
      "layered_switch":       test_layered_switch();
      "param4_errors":        test_param4_errors();
      "rate_2048_layered":    test_rate_2048_layered();
      "full_latency_layered": test_full_latency_layered();
      default: handled = 0;
    endcase
  endtask

  // LAYERED BANKS
  // New layers for a bank while the other one is selected, both slots free. The valid bits
  // stay as they are.
  task layers_aside(int bank, int layer_count, bit [63:0] bounds, bit with_soft = 0);
    wr(REG_CTRL, 32'h0, OKAY);
    wr(REG_BANK_CTRL, 32'h10 | (32'(1 - bank) << 5), OKAY);
    write_layers(bank, layer_count, bounds, with_soft);
    wr(REG_BANK_CTRL, (32'h1 << bank) | 32'h10 | (32'(bank) << 5), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // Bank 1 with the case and G given, valid, active and enabled, D for a complete decode.
  // The boundaries are even, or drawn at random.
  task bring_up_layered(string case_name, output lbo_tb_case c, input int layer_count,
                        input bit drawn = 0);
    load_case(1, case_name, c);
    if (aborted) return;
    write_layers(1, layer_count, drawn ? c.random_bounds(layer_count) :
                 c.even_bounds(layer_count));
    wr(REG_BANK_CTRL, 32'h0000_0032, OKAY);
    wr(REG_DELAY, delay_full(c), OKAY);
    wr(REG_CTRL, 32'h1, OKAY);
  endtask

  // Relative to the decision beat, with the BP engine free: the end of variable pass k
  function int rel_variable_pass(lbo_tb_case c, int k);
    return 3 + (k + 1) * (2 * c.sched_len + 16) - 1;
  endfunction

  // MODEL RUNS AGAINST FLOODING
  // The model's BP on the bank with its layers and again with LAYERS cleared, the words put
  // back at once. Call it only while the model has no job of the bank to decide.
  function void flooding_view(int bank, bit on);
    bit [63:0] word;
    word = sb.param3_word[bank];
    if (on) word[14:12] = 3'd0;
    void'(lbo_model_set_param3_word(bank, word));
  endfunction

  function int model_run(int bank, bit [255:0] s, int k, output bit [4095:0] hd,
                         input bit [4095:0] map, input bit [2047:0] values);
    bit [40959:0] post;
    lbo_model_set_erase(map);
    lbo_model_set_soft(values);
    return lbo_model_bp_trace(bank, s, k, hd, post);
  endfunction

  // The convergence pass or the hard decision after I passes differs from flooding
  function bit differs_from_flooding(int bank, lbo_tb_case c, bit [255:0] s,
                                     bit [4095:0] map = '0, bit [2047:0] values = '0);
    bit [4095:0] hd_layered;
    bit [4095:0] hd_flooding;
    int         conv_layered;
    int         conv_flooding;
    conv_layered = model_run(bank, s, c.iters, hd_layered, map, values);
    flooding_view(bank, 1);
    conv_flooding = model_run(bank, s, c.iters, hd_flooding, map, values);
    flooding_view(bank, 0);
    if (conv_layered > c.iters) conv_layered = -1;
    if (conv_flooding > c.iters) conv_flooding = -1;
    return conv_layered != conv_flooding || hd_layered != hd_flooding;
  endfunction

  // The hard decision after pass k differs from that of flooding iteration k
  function bit pass_differs(int bank, bit [255:0] s, int k, bit [4095:0] map = '0,
                            bit [2047:0] values = '0);
    bit [4095:0] hd_layered;
    bit [4095:0] hd_flooding;
    void'(model_run(bank, s, k, hd_layered, map, values));
    flooding_view(bank, 1);
    void'(model_run(bank, s, k, hd_flooding, map, values));
    flooding_view(bank, 0);
    return hd_layered != hd_flooding;
  endfunction

  // The model's result differs when ALPHA is taken by sweep (entry k / G at pass k) instead
  // of by pass, so the job tells the two apart. The table is put back at once.
  function bit alpha_by_pass_matters(int bank, lbo_tb_case c, bit [255:0] s);
    bit [255:0] by_sweep;
    bit [4095:0] hd_pass;
    bit [4095:0] hd_sweep;
    int         conv_pass;
    int         conv_sweep;
    for (int k = 0; k < 32; k++)
      by_sweep[8*k+:8] = sb.alpha_table[bank][8*(k/sb.layers[bank])+:8];
    conv_pass = model_run(bank, s, c.iters, hd_pass, '0, '0);
    lbo_model_set_alpha(bank, by_sweep);
    conv_sweep = model_run(bank, s, c.iters, hd_sweep, '0, '0);
    lbo_model_set_alpha(bank, sb.alpha_table[bank]);
    if (conv_pass > c.iters) conv_pass = -1;
    if (conv_sweep > c.iters) conv_sweep = -1;
    return conv_pass != conv_sweep || hd_pass != hd_sweep;
  endfunction

  // First check pass at which the model's BP converges, or -1, from one run of I passes
  function int first_pass_converging(int bank, lbo_tb_case c, bit [255:0] s);
    bit [4095:0] hd;
    int         conv;
    conv = model_run(bank, s, 0, hd, '0, '0);
    return (conv < 0 || conv > c.iters) ? -1 : conv;
  endfunction

  // Passes that a job of the bank runs, I when BP does not converge
  function int passes_run(int bank, lbo_tb_case c, bit [255:0] s, bit [4095:0] map = '0,
                          bit [2047:0] values = '0);
    bit [4095:0] hd;
    int         conv;
    conv = model_run(bank, s, 0, hd, map, values);
    return (conv < 0 || conv > c.iters) ? c.iters : conv;
  endfunction

  // A pass of an empty layer among the first passes given
  function bit runs_empty_layer(int bank, int passes);
    for (int k = 0; k < passes; k++) if (sb.layer_empty(bank, k % sb.layers[bank])) return 1;
    return 0;
  endfunction

  // Header iteration field of a job that has left
  function int iters_of(lbo_tb_frame f);
    if (!sb.header_of.exists(16'(f.job_id))) return -1;
    return hdr_iters(sb.header_of[16'(f.job_id)]);
  endfunction

  function int status_of(lbo_tb_frame f);
    if (!sb.header_of.exists(16'(f.job_id))) return -1;
    return hdr_status(sb.header_of[16'(f.job_id)]);
  endfunction

  // A syndrome drawn as one of the usual kinds
  function bit [255:0] some_syndrome(int bank, lbo_tb_case c, int kind);
    case (kind % 4)
      0, 1:    return c.syndrome_of(c.random_error($urandom_range(1, c.n / 8 + 1)));
      2:       return hard_syndrome(bank, c);
      default: return c.random_syndrome();
    endcase
  endfunction

  // Sends the frames two at a time and waits for each pair
  task send_pairs(lbo_tb_frame frames[$]);
    foreach (frames[k]) begin
      send(frames[k]);
      if (k % 2 == 1 || k == frames.size() - 1) drain();
      else cycles($urandom_range(300));
    end
    foreach (frames[k]) expect_headers(frames[k], 1, $sformatf("frame %0d", k));
  endtask

  // G FROM 2 TO 8
  // Boundaries at random or even, six frames for each G. The frames are chosen before any is
  // sent, so the model's flooding view never meets a job in flight.
  task test_layered_basic();
    lbo_tb_case  c;
    lbo_tb_frame frames[$];
    bit   [63:0] bounds;
    int          full;
    int          differs;
    int          deep;
    string       folders[2] = '{"_g2", "_g4"};
    bring_up_full(c, full);
    if (aborted) return;
    differs = 0;
    deep    = 0;
    for (int g = 2; g <= lbo_pkg::LAYERS_MAX; g++) begin
      int differs_here;
      bounds = (g % 2 == 1) ? c.random_bounds(g) : c.even_bounds(g);
      layers_aside(1, g, bounds);
      frames.delete();
      differs_here = 0;
      for (int k = 0; k < 6; k++) begin
        bit [255:0] s;
        s = some_syndrome(1, c, k);
        if (differs_from_flooding(1, c, s)) differs_here++;
        if (passes_run(1, c, s) >= 2) deep++;
        frames.push_back(make_frame(c, s));
      end
      send_pairs(frames);
      measure($sformatf("g%0d_differs_from_flooding", g), differs_here);
      differs += differs_here;
    end

    // The generator's layered folders, whose tables carry PARAM3 and PARAM4, in bank 0
    foreach (folders[n]) begin
      lbo_tb_case cg;
      bit [63:0]  word;
      int         differs_here;
      load_case(0, {default_case(), folders[n]}, cg);
      if (aborted) return;
      if (!cg.table_word(16, word)) sb.fail({"no PARAM3 in the tables of ", folders[n]});
      if (sb.layers[0] != int'(word[14:12]) + 1)
        sb.fail($sformatf("bank 0 has G = %0d after loading %s", sb.layers[0], folders[n]));
      use_bank(0);
      wr(REG_DELAY, delay_full(cg), OKAY);
      frames.delete();
      differs_here = 0;
      for (int k = 0; k < 6; k++) begin
        bit [255:0] s;
        s = some_syndrome(0, cg, k);
        if (differs_from_flooding(0, cg, s)) differs_here++;
        frames.push_back(make_frame(cg, s));
      end
      send_pairs(frames);
      measure($sformatf("folder%s_differs_from_flooding", folders[n]), differs_here);
      differs += differs_here;
      use_bank(1);
      wr(REG_DELAY, full, OKAY);
    end
    measure("jobs_past_pass_1", deep);
    if (differs == 0) sb.fail("no job decodes differently from flooding, so no layer was tested");
    if (deep == 0) sb.fail("no job ran two passes or more");
  endtask

  // EMPTY LAYERS AND BOUNDARIES AT OR ABOVE M
  task test_layered_empty();
    lbo_tb_case  c;
    lbo_tb_frame frames[$];
    bit   [63:0] configs[$];
    int          counts[$];
    int          full;
    int          m;
    int          x;
    bring_up_full(c, full);
    if (aborted) return;
    m = c.m;
    x = $urandom_range(1, m - 1);

    // Layer 1 empty inside, layer 3 from M; layers 2 to 7 at or above M; layer 1 at 511;
    // every check in the last of five layers
    configs = '{
        c.pack_bounds('{x, x, m, 511, 511, 511, 511}),
        c.pack_bounds('{m / 2, m, m, 300, 300, 511, 511}),
        c.pack_bounds('{511, 511, 511, 511, 511, 511, 511}),
        c.pack_bounds('{0, 0, 0, 0, 511, 511, 511})
    };
    counts = '{4, 8, 2, 5};
    foreach (configs[n]) begin
      int empty_runs;
      layers_aside(1, counts[n], configs[n]);
      frames.delete();
      empty_runs = 0;
      for (int k = 0; k < 4; k++) begin
        bit [255:0] s;
        s = some_syndrome(1, c, (k == 3) ? 2 : k);
        if (runs_empty_layer(1, passes_run(1, c, s))) empty_runs++;
        frames.push_back(make_frame(c, s));
      end
      send_pairs(frames);
      measure($sformatf("config%0d_jobs_on_empty_layers", n), empty_runs);
      if (empty_runs == 0)
        sb.fail($sformatf("configuration %0d: no job ran a pass of an empty layer", n));
    end

    // LAYERS set with PARAM4 at its reset value
    reset();
    cycles(2);
    write_params3_fields(1, 0, 0, 0, 0, 6);
    enable_bank1(full);
    if (sb.param4_word[1] != '0) sb.fail("PARAM4 of bank 1 is not clear after reset");
    frames.delete();
    for (int k = 0; k < 4; k++)
      frames.push_back(make_frame(c, some_syndrome(1, c, (k == 3) ? 2 : k)));
    send_pairs(frames);
  endtask

  // CONVERGENCE ON PASS I
  // G = 3, so neither I = 8 nor I = 32 is a multiple of G and pass I - 1 is of layer 1. The
  // boundaries are drawn again until a syndrome converges exactly at check pass I. Where none
  // does, I is lowered to the latest such pass found that is no multiple of G, and the case is
  // bound again before its tables are written. The syndrome is decoded with full D, with the
  // cutoff on that check pass and one cycle after it.
  task test_layered_last_pass();
    lbo_tb_case         c;
    bit         [255:0] s;
    bit         [255:0] best_s;
    bit         [ 63:0] bounds;
    bit         [ 63:0] best_bounds;
    int                 layer_count;
    int                 found;
    int                 converged;
    int                 tries;
    int                 best_k;
    int                 errors;
    layer_count = 3;
    load_case(1, default_case(), c);
    if (aborted) return;
    found  = 0;
    tries  = 0;
    best_k = 0;
    for (int round = 0; round < 8 && !found; round++) begin
      bounds = (round == 0) ? c.even_bounds(layer_count) : c.random_bounds(layer_count);
      write_layers(1, layer_count, bounds);
      for (int k = 0; k < 400 && !found; k++) begin
        int conv;
        tries++;
        s    = c.syndrome_of(c.random_error(1 + k % (c.n / 16 + 12)));
        conv = first_pass_converging(1, c, s);
        if (conv == c.iters) begin
          found = 1;
        end else if (conv > best_k && conv % layer_count != 0) begin
          best_k      = conv;
          best_s      = s;
          best_bounds = bounds;
        end
      end
    end
    measure("search_tries", tries);
    if (!found) begin
      if (best_k < layer_count) begin
        sb.fail("no syndrome converges after a full sweep of the layered bank");
        return;
      end
      s = best_s;
      write_layers(1, layer_count, best_bounds);
      c.set_params(c.alpha, best_k, c.lambda);
      sb.bind_case(1, c);
      tbl.load(c, 1, errors);
      if (errors > 0) sb.fail("table load refused for the lowered I");
    end
    if (conv_iter(1, c, s) != c.iters)
      sb.fail($sformatf("the model's pass by pass run does not converge at pass %0d", c.iters));
    measure("iteration_limit", c.iters);
    measure("layers", layer_count);
    measure("last_pass_layer", (c.iters - 1) % layer_count);
    if (c.iters % layer_count == 0) sb.fail("I is a multiple of G");
    wr(REG_BANK_CTRL, 32'h32, OKAY);
    wr(REG_CTRL, 1, OKAY);

    send_d(c, s, delay_full(c));
    drain();
    if (status_of(last_frame) != 0 || iters_of(last_frame) != c.iters)
      sb.fail($sformatf("full D: status %0d after %0d passes, expected 0 after %0d",
                        status_of(last_frame), iters_of(last_frame), c.iters));
    send_cut(c, s, rel_check_pass(c, c.iters));
    drain();
    if (status_of(last_frame) != 4 || iters_of(last_frame) != c.iters)
      sb.fail($sformatf("cutoff on check pass I: status %0d after %0d passes, expected 4 after %0d",
                        status_of(last_frame), iters_of(last_frame), c.iters));
    send_cut(c, s, rel_check_pass(c, c.iters) + 1);
    drain();
    converged = sb.status_seen[0];
    expect_count("converged packets", converged, 2);
  endtask

  // CUTOFFS INSIDE BP
  // Per pass k: the cutoff in the middle of variable pass k, on its last cycle and one cycle
  // after it. The record holds the hard decision of the last completed pass, which the
  // scoreboard checks against the model's trace, so the iteration field must be k, k and
  // k + 1.
  task test_layered_cutoff();
    lbo_tb_case         c;
    bit         [255:0] s;
    int                 layer_count;
    int                 passes     [$];
    int                 differs;
    int                 cuts;
    layer_count = $urandom_range(2, lbo_pkg::LAYERS_MAX);
    bring_up_layered(default_case(), c, layer_count, 1);
    if (aborted) return;
    measure("layers", layer_count);
    s = hard_syndrome(1, c);
    passes = '{0, 1, c.iters / 2, c.iters - 1};
    differs = 0;
    cuts = 0;
    foreach (passes[n]) begin
      int k;
      int rel[3];
      int expected[3];
      k = passes[n];
      rel = '{(rel_check_pass(c, k) + rel_variable_pass(c, k)) / 2, rel_variable_pass(c, k),
              rel_variable_pass(c, k) + 1};
      expected = '{k, k, k + 1};
      if (pass_differs(1, s, k + 1)) differs++;
      for (int r = 0; r < 3; r++) begin
        send_cut(c, s, rel[r]);
        drain();
        cuts++;
        if (status_of(last_frame) != 4 || iters_of(last_frame) != expected[r])
          sb.fail($sformatf("cutoff at %0d: status %0d after %0d passes, expected 4 after %0d",
                            rel[r], status_of(last_frame), iters_of(last_frame), expected[r]));
      end
    end

    // A cutoff in check pass 2, before the hard-decision write of pass 2
    send_cut(c, s, rel_check_pass(c, 2) - 1);
    drain();
    if (iters_of(last_frame) != 2)
      sb.fail($sformatf("cutoff in check pass 2: %0d passes, expected 2", iters_of(last_frame)));
    measure("cutoffs", cuts + 1);
    measure("passes_unlike_flooding", differs);
    if (differs == 0)
      sb.fail("no cut pass has a hard decision unlike flooding, so the record was not tested");
  endtask

  // SOFT FRAMES
  task test_layered_soft();
    lbo_tb_case  c;
    lbo_tb_frame frames[$];
    int          differs;
    int          layer_count;
    bring_up_soft(default_case(), c);
    if (aborted) return;
    differs = 0;
    for (int round = 0; round < 3; round++) begin
      layer_count = (round == 0) ? lbo_pkg::LAYERS_MAX : $urandom_range(2, lbo_pkg::LAYERS_MAX);
      layers_aside(1, layer_count, c.random_bounds(layer_count), 1);
      frames.delete();
      for (int k = 0; k < 4; k++) begin
        bit [2047:0] values;
        values = (k < 2) ? hard_soft(1, c) : soft_random(c);
        if (differs_from_flooding(1, c, '0, '0, values)) differs++;
        frames.push_back(soft_frame(c, values));
      end
      send_pairs(frames);
    end

    // A soft job cut off inside BP carries the flips of its last completed pass
    begin
      lbo_tb_frame f;
      bit [2047:0] values;
      values = hard_soft(1, c);
      wr(REG_DELAY, delay_soft(c, rel_variable_pass(c, 2) + 1), OKAY);
      f = soft_frame(c, values);
      send(f);
      drain();
      if (iters_of(f) != 3) sb.fail($sformatf("soft cutoff: %0d passes, expected 3", iters_of(f)));
    end
    measure("soft_jobs_unlike_flooding", differs);
    measure("flip_packets", sb.flip_packets);
    if (differs == 0) sb.fail("no soft job decodes differently from flooding");
  endtask

  // ERASURE MAPS
  task test_layered_erase();
    lbo_tb_case          c;
    lbo_tb_frame         frames[$];
    bit          [4095:0] map;
    int                  differs;
    int                  layer_count;
    bring_up_params2(default_case(), c, 1, $urandom_range(1) ? 0 : -20, 0);
    if (aborted) return;
    wr(REG_DELAY, delay_full_map(c), OKAY);
    differs = 0;
    for (int round = 0; round < 3; round++) begin
      layer_count = $urandom_range(2, lbo_pkg::LAYERS_MAX);
      layers_aside(1, layer_count, c.random_bounds(layer_count));
      frames.delete();
      for (int k = 0; k < 4; k++) begin
        bit [255:0] s;
        map = c.random_error($urandom_range(1, c.n / 4));
        s   = (k < 2) ? hard_syndrome_map(1, c, map) : c.syndrome_of(error_in(c, map, 2));
        if (differs_from_flooding(1, c, s, map)) differs++;
        frames.push_back(map_frame(c, s, map));
      end
      send_pairs(frames);
    end
    measure("map_jobs_unlike_flooding", differs);
    if (differs == 0) sb.fail("no map job decodes differently from flooding");
  endtask

  // SCALING SCHEDULE
  // Entry k of ALPHA scales pass k. Entries 0 and 1 differ, and the rest are random, so a job
  // that runs two passes or more tells a pass index from a sweep index.
  task test_layered_alpha();
    lbo_tb_case          c;
    lbo_tb_frame         frames[$];
    bit          [255:0] alphas;
    int                  deep;
    int                  indexed;
    int                  layer_count;
    alphas          = alpha_random();
    alphas[7:0]     = 8'd16;
    alphas[15:8]    = 8'd5;
    bring_up_params2(default_case(), c, 0, 0, 1, alphas);
    if (aborted) return;
    deep    = 0;
    indexed = 0;
    for (int round = 0; round < 3; round++) begin
      layer_count = (round == 0) ? 2 : $urandom_range(3, lbo_pkg::LAYERS_MAX);
      layers_aside(1, layer_count, c.random_bounds(layer_count));
      frames.delete();
      for (int k = 0; k < 4; k++) begin
        bit [255:0] s;
        s = some_syndrome(1, c, k);
        if (passes_run(1, c, s) >= 2) deep++;
        if (alpha_by_pass_matters(1, c, s)) indexed++;
        frames.push_back(make_frame(c, s));
      end
      send_pairs(frames);
    end
    measure("jobs_past_pass_1", deep);
    measure("jobs_unlike_alpha_by_sweep", indexed);
    if (deep == 0) sb.fail("no ASCHED job ran two passes or more");
    if (indexed == 0) sb.fail("no ASCHED job tells ALPHA by pass from ALPHA by sweep");
  endtask

  // BANK SWITCH BETWEEN FLOODING AND LAYERS
  // Bank 1 floods and bank 0 runs the same code in layers. Each round arms a switch, sends a
  // frame captured before B and one at B, both in flight together, then one more on the new
  // bank. The frames of the layered bank decode differently from flooding where the model
  // finds such a syndrome.
  task test_layered_switch();
    lbo_tb_case      c;
    lbo_tb_case      c0;
    lbo_tb_case      code[2];
    lbo_tb_frame     sent[$];
    int              bound[$];
    int              full;
    int              layer_count;
    bring_up_full(c, full);
    if (aborted) return;
    load_case(0, default_case(), c0);
    if (aborted) return;
    layer_count = $urandom_range(2, lbo_pkg::LAYERS_MAX);
    write_layers(0, layer_count, c0.random_bounds(layer_count));
    wr(REG_BANK_CTRL, 32'h1, OKAY);
    measure("layers", layer_count);
    code = '{c0, c};
    full = 2 * full;
    wr(REG_DELAY, full, OKAY);

    switch_rounds("layered", code, 4, full, sent, bound);
    check_bound(sent, bound);
    measure("layered_jobs_unlike_flooding", switch_unlike);
    if (switch_unlike == 0) sb.fail("no switched job of the layered bank decodes unlike flooding");
  endtask

  // A hard syndrome for the bank, on the layered bank one that decodes unlike flooding when
  // the model finds one in 20 tries. The frame it goes into is sent while a job of the other
  // bank may be in flight, which the flooding view of the layered bank does not touch.
  function bit [255:0] layered_pick(int bank, lbo_tb_case c, ref int differs);
    bit [255:0] s;
    s = hard_syndrome(bank, c);
    if (sb.layers[bank] == 1) return s;
    for (int tries = 0; tries < 20; tries++) begin
      if (differs_from_flooding(bank, c, s)) begin
        differs++;
        return s;
      end
      s = hard_syndrome(bank, c);
    end
    return s;
  endfunction

  // PARAM4 AND PARAM3 REFUSALS, RESET
  task test_param4_errors();
    lbo_tb_case          c;
    lbo_tb_case          c0;
    bit          [ 63:0] good;
    bit          [ 63:0] words   [$];
    bit          [255:0] s1;
    bit          [255:0] s0;
    logic        [  1:0] resp;
    int                  full;
    int                  refused4;
    bring_up_full(c, full);
    if (aborted) return;
    load_case(0, default_case(), c0);
    if (aborted) return;
    wr(REG_BANK_CTRL, 32'h1, OKAY);

    // Decreasing boundaries, used or not by the bank's G
    good = c0.even_bounds(4);
    write_layers(0, 4, good);
    write_params4(0, c0.pack_bounds('{5, 4, 10, 10, 10, 10, 10}), SLVERR);
    write_params4(0, c0.pack_bounds('{1, 2, 3, 4, 5, 7, 6}), SLVERR);
    write_params4(0, c0.pack_bounds('{0, 0, 0, 0, 0, 511, 0}), SLVERR);
    write_params4(0, c0.pack_bounds('{511, 511, 511, 511, 511, 511, 510}), SLVERR);
    refused4 = 4;
    for (int k = 0; k < 4; k++) begin
      int bounds[lbo_pkg::LAYER_BOUNDS];
      int g;
      bounds[0] = $urandom_range(511);
      for (int n = 1; n < lbo_pkg::LAYER_BOUNDS; n++) bounds[n] = $urandom_range(511, bounds[n-1]);
      g = $urandom_range(1, lbo_pkg::LAYER_BOUNDS - 1);
      if (bounds[g-1] > 0) begin
        bounds[g] = $urandom_range(bounds[g-1] - 1);
        write_params4(0, c0.pack_bounds(bounds), SLVERR);
        refused4++;
      end
    end
    if (sb.param4_word[0] != good) sb.fail("the scoreboard lost the PARAM4 of bank 0");

    // Bit 63 is ignored, equal boundaries are allowed
    write_params4(0, good | (64'h1 << 63));
    write_params4(0, c0.pack_bounds('{3, 3, 3, 3, 3, 3, 3}));
    write_params4(0, good);

    // CLUSTER with OSD_E, alone and in a burst of the whole PARAM table
    write_params3_fields(0, 0, 1, 0, 1, 1, SLVERR);
    write_params3_fields(0, 1, 1, 2, 1, 4, SLVERR);
    write_params3_fields(0, 0, 1, 4, 1, 8, SLVERR);
    words = '{c0.tbl_word[0], params2_word(0, 0, 0), params3_fields(0, 1, 3, 1, 2),
              c0.pack_bounds('{9, 8, 9, 9, 9, 9, 9})};
    tbl.burst(20'(lbo_pkg::TBL_PARAM_BASE), words, resp);
    cycles(1);
    expect_count("BRESP of a PARAM burst with two refused words", resp, SLVERR);
    words = '{c0.tbl_word[0], params2_word(0, 0, 0), params3_fields(0, 0, 0, 0, 4), good};
    tbl.burst(20'(lbo_pkg::TBL_PARAM_BASE), words, resp);
    cycles(1);
    expect_count("BRESP of a good PARAM burst", resp, OKAY);
    measure("params3_refused", sb.params3_refused);
    measure("params4_refused", sb.params4_refused);
    expect_count("PARAM3 words refused", sb.params3_refused, 4);
    expect_count("PARAM4 words refused", sb.params4_refused, refused4 + 1);

    // The active bank is locked, so good words are refused there
    write_params4(1, good, SLVERR);
    write_params3_fields(1, 0, 0, 0, 0, 4, SLVERR);

    // Bank 0 decodes with the words it kept
    use_bank(0);
    for (int k = 0; k < 3; k++) begin
      send(make_frame(c0, hard_syndrome(0, c0)));
      drain();
    end
    if (sb.layers[0] != 4) sb.fail("bank 0 does not keep G = 4");

    // Reset clears PARAM3 and PARAM4 in both banks. The syndromes decode differently with
    // the layers, where the model finds one, so a kept word shows.
    layers_aside(1, lbo_pkg::LAYERS_MAX, c.random_bounds(lbo_pkg::LAYERS_MAX));
    s1 = layered_syndrome(1, c);
    s0 = layered_syndrome(0, c0);
    reset();
    cycles(2);
    if (sb.layers[0] != 1 || sb.layers[1] != 1 || sb.param4_word[0] != '0 ||
        sb.param4_word[1] != '0)
      sb.fail("the scoreboard keeps PARAM3 or PARAM4 over reset");
    wr(REG_BANK_CTRL, 32'h3, OKAY);
    use_bank(1);
    wr(REG_DELAY, full, OKAY);
    send(make_frame(c, s1));
    drain();
    use_bank(0);
    send(make_frame(c0, s0));
    drain();

    // A PARAM4 write in the first cycle after reset, then LAYERS, then a decode on it
    ctl.delay_max    = 0;
    tbl.delay_max    = 0;
    tbl.beat_gap_max = 0;
    sys.rst_n <= 1'b0;
    cycles(4);
    words = '{c.even_bounds(3)};
    sys.rst_n <= 1'b1;
    tbl.burst(table_addr(1, lbo_pkg::TBL_PARAM_BASE + 'h18), words, resp);
    cycles(1);
    expect_count("BRESP of PARAM4 offered in the first cycle after reset", resp, OKAY);
    if (sys.first_take[4] != 2)
      sb.fail($sformatf("PARAM4 AW taken in cycle %0d after reset, expected 2", sys.first_take[4]
              ));
    if (sb.param4_word[1] != c.even_bounds(3))
      sb.fail("the scoreboard did not take the PARAM4 written after reset");
    write_params3_fields(1, 0, 0, 0, 0, 3);
    enable_bank1(full);
    send(make_frame(c, layered_syndrome(1, c)));
    drain();
    expect_headers(last_frame, 1, "frame on the layers written after reset");
  endtask

  // A hard syndrome that the bank's layers decode differently from flooding, if one is found
  function bit [255:0] layered_syndrome(int bank, lbo_tb_case c);
    bit [255:0] s;
    for (int tries = 0; tries < 40; tries++) begin
      s = some_syndrome(bank, c, tries);
      if (differs_from_flooding(bank, c, s)) return s;
    end
    return s;
  endfunction

  // RATE AND LATENCY AT G = 8
  task test_rate_2048_layered();
    lbo_tb_case c;
    int         jobs;
    bring_up_layered(default_case(), c, lbo_pkg::LAYERS_MAX);
    if (aborted) return;
    wr(REG_DELAY, 3072, OKAY);
    frames_at_rate(c, 0, jobs);
    drain();
    expect_count("packets at one frame per 2,048 cycles", sb.packets, jobs);
    measure("layers", sb.layers[1]);
  endtask

  // The flooding figures hold: 2,555 cycles from the last beat to a complete sweep on qc256
  // at I = 32 and lambda 16
  task test_full_latency_layered();
    lbo_tb_case         c;
    bit         [255:0] hard;
    int                 last_merge;
    if (not_full_build("full_latency_layered")) return;
    bring_up_layered("qc256", c, lbo_pkg::LAYERS_MAX);
    if (aborted) return;
    if (c.iters != 32 || c.lambda != 16) sb.fail("qc256 is not set to 32 iterations and lambda 16");
    hard = hard_syndrome(1, c);
    last_merge = rel_complete(c);

    last_merge_frames(c, hard, last_merge, 3072);
    measure("layers", sb.layers[1]);
    measure("last_beat_to_ready_cycles", last_merge);
    measure("max_release_error", sb.max_release_error);
    expect_count("cycles from the last beat to a complete sweep", last_merge, 2555);
    if (last_merge + 9 > 3072 - 4 - c.syndrome_beats())
      sb.fail($sformatf("worst-case latency %0d does not fit D = 3072", last_merge + 9));
  endtask
