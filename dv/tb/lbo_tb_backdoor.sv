// Backdoor flips of schedule codeword bits in the RAM models.
module lbo_tb_sched_backdoor;

  // RAM SHAPE
  // Sub-RAM c of a bank holds table words 4c to 4c + 3 of every slot, at the slot's address.
  // Data bit i of word 4c + j is bit 64j + i of the RAM word and check bit i is bit
  // 256 + 8j + i. The sub-RAM is at least 64 words deep, and lbo_ram_1p places it by the
  // rules of the dense image below.
  localparam int SUB_RAMS = lbo_pkg::SCHED_SLOT_WORDS / lbo_pkg::SCHED_UNIT;
  localparam int DEPTH = (lbo_pkg::SCHED_SLOTS > 64) ? lbo_pkg::SCHED_SLOTS : 64;
  localparam int MAIN_W = lbo_pkg::SCHED_UNIT * lbo_pkg::ECC_DATA_W;
  localparam bit REST_FLOPS = DEPTH * lbo_pkg::SCHED_UNIT * lbo_pkg::ECC_CHECK_W <= 1024;

  // RAM word bit of a codeword bit of word j of the sub-RAM
  function automatic int word_bit(int j, int codeword_bit);
    if (codeword_bit < lbo_pkg::ECC_DATA_W) return lbo_pkg::ECC_DATA_W * j + codeword_bit;
    return MAIN_W + lbo_pkg::ECC_CHECK_W * j + codeword_bit - lbo_pkg::ECC_DATA_W;
  endfunction

  // Bit of the request that lands in the main slice or in the overhang, -1 otherwise
  function automatic int main_bit(int bank, int sub_ram, int k);
    int position;
    if (lbo_tb.sys.flip_bank != bank || lbo_tb.sys.flip_chunk / lbo_pkg::SCHED_UNIT != sub_ram)
      return -1;
    if (lbo_tb.sys.flip_bits[k] < 0) return -1;
    position = word_bit(lbo_tb.sys.flip_chunk % lbo_pkg::SCHED_UNIT, lbo_tb.sys.flip_bits[k]);
    return (position < MAIN_W) ? position : -1;
  endfunction

  function automatic int rest_bit(int bank, int sub_ram, int k);
    int position;
    if (lbo_tb.sys.flip_bank != bank || lbo_tb.sys.flip_chunk / lbo_pkg::SCHED_UNIT != sub_ram)
      return -1;
    if (lbo_tb.sys.flip_bits[k] < 0) return -1;
    position = word_bit(lbo_tb.sys.flip_chunk % lbo_pkg::SCHED_UNIT, lbo_tb.sys.flip_bits[k]);
    return (position >= MAIN_W) ? position - MAIN_W : -1;
  endfunction

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar c = 0; c < SUB_RAMS; c++) begin : g_sub_ram

      // Main slice
      if (DEPTH <= 64) begin : g_64x256
        always @(lbo_tb.sys.flip)
          foreach (lbo_tb.sys.flip_bits[k])
            if (main_bit(b, c, k) >= 0)
              lbo_tb.u_dut.u_code_store.g_bank[b].g_sched[c].u_sched.u_ram.g_macros.g_part[0]
                  .g_stack[0].g_slice[0].g_64x256.u_macro.flip(
                  6'(lbo_tb.sys.flip_slot), 8'(main_bit(b, c, k)));
      end else begin : g_256x256
        always @(lbo_tb.sys.flip)
          foreach (lbo_tb.sys.flip_bits[k])
            if (main_bit(b, c, k) >= 0)
              lbo_tb.u_dut.u_code_store.g_bank[b].g_sched[c].u_sched.u_ram.g_macros.g_part[0]
                  .g_stack[0].g_slice[0].g_256x256.u_macro.flip(
                  8'(lbo_tb.sys.flip_slot), 8'(main_bit(b, c, k)));
      end

      // Overhang
      if (REST_FLOPS) begin : g_rest_flops
        always @(lbo_tb.sys.flip)
          foreach (lbo_tb.sys.flip_bits[k])
            if (rest_bit(b, c, k) >= 0)
              lbo_tb.u_dut.u_code_store.g_bank[b].g_sched[c].u_sched.u_ram.g_macros.g_rest_flops
                  .rest_mem[lbo_tb.sys.flip_slot][rest_bit(b, c, k)] <= ~lbo_tb.u_dut
                  .u_code_store.g_bank[b].g_sched[c].u_sched.u_ram.g_macros.g_rest_flops
                  .rest_mem[lbo_tb.sys.flip_slot][rest_bit(b, c, k)];
      end else begin : g_256x32
        always @(lbo_tb.sys.flip)
          foreach (lbo_tb.sys.flip_bits[k])
            if (rest_bit(b, c, k) >= 0)
              lbo_tb.u_dut.u_code_store.g_bank[b].g_sched[c].u_sched.u_ram.g_macros.g_part[1]
                  .g_stack[0].g_slice[0].g_256x32.u_macro.flip(
                  8'(lbo_tb.sys.flip_slot), 5'(rest_bit(b, c, k)));
      end
    end
  end

endmodule

// The netlist testbench shares lbo_tb.sv, so the backdoor is bound in from here.
bind lbo_tb lbo_tb_sched_backdoor u_sched_backdoor ();

// Backdoor flips of dense-image codeword bits in the RAM models.
module lbo_tb_dense_backdoor;

  // RAM SHAPE
  // A bank's dense image is one lbo_ram_ecc of N_MAX columns. Its RAM word holds the data
  // bits from bit 0 and check bit i of chunk d at bit M_MAX + 8d + i, and lbo_ram_1p places
  // that word by the same rules as below: flops, or macro slices stacked in depth with an
  // overhang of at most 32 bits kept in flops or in fakeram7_256x32.
  localparam int DEPTH = lbo_pkg::N_MAX;
  localparam int WIDTH = lbo_pkg::M_MAX + lbo_pkg::ECC_CHECK_W * lbo_pkg::DENSE_UNIT;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= 4096;
  localparam int MACRO_DEPTH = (WIDTH <= 32) ? 256
                             : (DEPTH <= 64) ? 64 : (WIDTH <= 64 + 32) ? 128 : 256;
  localparam int MACRO_WIDTH = (WIDTH <= 32) ? 32
                             : (DEPTH <= 64) ? 256 : (WIDTH <= 64 + 32) ? 64 : 256;
  localparam int OVERHANG = WIDTH % MACRO_WIDTH;
  localparam bit SPLIT = (WIDTH > MACRO_WIDTH) && (OVERHANG != 0) && (OVERHANG <= 32);
  localparam int REST_W = SPLIT ? OVERHANG : 0;
  localparam int MAIN_W = WIDTH - REST_W;
  localparam bit REST_FLOPS = DEPTH * REST_W <= 1024;
  localparam int STACKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int SLICES = (MAIN_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int REST_STACKS = (DEPTH + 255) / 256;

  // RAM word bit of a codeword bit, -1 for padding, which is not stored
  function automatic int word_bit(int chunk, int codeword_bit);
    if (codeword_bit < 0 || codeword_bit > 71) return -1;
    if (codeword_bit >= lbo_pkg::ECC_DATA_W)
      return lbo_pkg::M_MAX + lbo_pkg::ECC_CHECK_W * chunk + codeword_bit - lbo_pkg::ECC_DATA_W;
    if (lbo_pkg::ECC_DATA_W * chunk + codeword_bit >= lbo_pkg::M_MAX) return -1;
    return lbo_pkg::ECC_DATA_W * chunk + codeword_bit;
  endfunction

  // Bit within slice w of stack s that request bit k flips, -1 when elsewhere
  function automatic int slice_index(int bank, int s, int w, int k);
    int position;
    position = word_bit(lbo_tb.sys.dense_chunk, lbo_tb.sys.dense_bits[k]);
    if (lbo_tb.sys.dense_bank != bank || lbo_tb.sys.dense_column / MACRO_DEPTH != s) return -1;
    if (position < 0 || position >= MAIN_W || position / MACRO_WIDTH != w) return -1;
    return position % MACRO_WIDTH;
  endfunction

  function automatic int slice_address();
    return lbo_tb.sys.dense_column % MACRO_DEPTH;
  endfunction

  // A flop array takes the flip as a second writer beside its clock process, which the
  // simulator reports as a warning. The flip is a nonblocking update, so a read at this clock
  // edge still returns the old bit, as it does from a macro.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    if (USE_FLOPS) begin : g_flops
      always @(lbo_tb.sys.dense_flip) begin
        if (lbo_tb.sys.dense_bank == b) begin
          foreach (lbo_tb.sys.dense_bits[k]) begin
            int position;
            position = word_bit(lbo_tb.sys.dense_chunk, lbo_tb.sys.dense_bits[k]);
            if (position >= 0)
              lbo_tb.u_dut.u_code_store.g_bank[b].u_dense.u_ram.g_flops.mem[
                  lbo_tb.sys.dense_column][position] <= ~lbo_tb.u_dut.u_code_store.g_bank[b]
                  .u_dense.u_ram.g_flops.mem[lbo_tb.sys.dense_column][position];
          end
        end
      end

    end else begin : g_macros

      // Full slices
      for (genvar s = 0; s < STACKS; s++) begin : g_stack
        for (genvar w = 0; w < SLICES; w++) begin : g_slice
          if (MACRO_WIDTH == 32) begin : g_256x32
            always @(lbo_tb.sys.dense_flip)
              foreach (lbo_tb.sys.dense_bits[k])
                if (slice_index(b, s, w, k) >= 0)
                  lbo_tb.u_dut.u_code_store.g_bank[b].u_dense.u_ram.g_macros.g_part[0]
                      .g_stack[s].g_slice[w].g_256x32.u_macro.flip(
                      8'(slice_address()), 5'(slice_index(b, s, w, k)));
          end else if (MACRO_DEPTH == 64) begin : g_64x256
            always @(lbo_tb.sys.dense_flip)
              foreach (lbo_tb.sys.dense_bits[k])
                if (slice_index(b, s, w, k) >= 0)
                  lbo_tb.u_dut.u_code_store.g_bank[b].u_dense.u_ram.g_macros.g_part[0]
                      .g_stack[s].g_slice[w].g_64x256.u_macro.flip(
                      6'(slice_address()), 8'(slice_index(b, s, w, k)));
          end else if (MACRO_DEPTH == 128) begin : g_128x64
            always @(lbo_tb.sys.dense_flip)
              foreach (lbo_tb.sys.dense_bits[k])
                if (slice_index(b, s, w, k) >= 0)
                  lbo_tb.u_dut.u_code_store.g_bank[b].u_dense.u_ram.g_macros.g_part[0]
                      .g_stack[s].g_slice[w].g_128x64.u_macro.flip(
                      7'(slice_address()), 6'(slice_index(b, s, w, k)));
          end else begin : g_256x256
            always @(lbo_tb.sys.dense_flip)
              foreach (lbo_tb.sys.dense_bits[k])
                if (slice_index(b, s, w, k) >= 0)
                  lbo_tb.u_dut.u_code_store.g_bank[b].u_dense.u_ram.g_macros.g_part[0]
                      .g_stack[s].g_slice[w].g_256x256.u_macro.flip(
                      8'(slice_address()), 8'(slice_index(b, s, w, k)));
          end
        end
      end

      // Overhang
      if (SPLIT && REST_FLOPS) begin : g_rest_flops
        always @(lbo_tb.sys.dense_flip) begin
          if (lbo_tb.sys.dense_bank == b) begin
            foreach (lbo_tb.sys.dense_bits[k]) begin
              int position;
              position = word_bit(lbo_tb.sys.dense_chunk, lbo_tb.sys.dense_bits[k]) - MAIN_W;
              if (position >= 0)
                lbo_tb.u_dut.u_code_store.g_bank[b].u_dense.u_ram.g_macros.g_rest_flops.rest_mem[
                    lbo_tb.sys.dense_column][position] <= ~lbo_tb.u_dut.u_code_store.g_bank[b]
                    .u_dense.u_ram.g_macros.g_rest_flops.rest_mem[lbo_tb.sys.dense_column][
                    position];
            end
          end
        end
      end else if (SPLIT) begin : g_rest_macros
        for (genvar s = 0; s < REST_STACKS; s++) begin : g_stack
          always @(lbo_tb.sys.dense_flip) begin
            if (lbo_tb.sys.dense_bank == b && lbo_tb.sys.dense_column / 256 == s) begin
              foreach (lbo_tb.sys.dense_bits[k]) begin
                int position;
                position = word_bit(lbo_tb.sys.dense_chunk, lbo_tb.sys.dense_bits[k]) - MAIN_W;
                if (position >= 0)
                  lbo_tb.u_dut.u_code_store.g_bank[b].u_dense.u_ram.g_macros.g_part[1]
                      .g_stack[s].g_slice[0].g_256x32.u_macro.flip(
                      8'(lbo_tb.sys.dense_column % 256), 5'(position));
              end
            end
          end
        end
      end
    end
  end

endmodule

bind lbo_tb lbo_tb_dense_backdoor u_dense_backdoor ();
