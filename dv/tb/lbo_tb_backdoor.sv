// Backdoor flips of schedule codeword bits in the RAM models.
module lbo_tb_sched_backdoor;

  localparam int SUB_RAMS = lbo_pkg::SCHED_SLOT_WORDS / lbo_pkg::SCHED_UNIT;

  // Sub-RAM c of a bank holds table words 4c to 4c + 3 of every slot, at the slot's address.
  // Data bit i of word 4c + j is bit 64j + i of its fakeram7_64x256, and check bit i is bit
  // 8j + i of the fakeram7_256x32 that takes the overhang.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar c = 0; c < SUB_RAMS; c++) begin : g_sub_ram
      always @(lbo_tb.sys.flip) begin
        int word;
        word = lbo_tb.sys.flip_chunk % lbo_pkg::SCHED_UNIT;
        if (lbo_tb.sys.flip_bank == b && lbo_tb.sys.flip_chunk / lbo_pkg::SCHED_UNIT == c) begin
          foreach (lbo_tb.sys.flip_bits[k]) begin
            int bit_index;
            bit_index = lbo_tb.sys.flip_bits[k];
            if (bit_index < 0) continue;
            if (bit_index < lbo_pkg::ECC_DATA_W)
              lbo_tb.u_dut.u_code_store.g_bank[b].g_sched[c].u_sched.u_ram.g_macros.g_stack[0]
                  .g_slice[0].g_64x256.u_macro.flip(
                  6'(lbo_tb.sys.flip_slot), 8'(64 * word + bit_index));
            else
              lbo_tb.u_dut.u_code_store.g_bank[b].g_sched[c].u_sched.u_ram.g_macros
                  .g_rest_macros.g_rest_stack[0].u_macro.flip(
                  8'(lbo_tb.sys.flip_slot), 5'(8 * word + bit_index - lbo_pkg::ECC_DATA_W));
          end
        end
      end
    end
  end

endmodule

// The netlist testbench shares lbo_tb.sv, so the backdoor is bound in from here.
bind lbo_tb lbo_tb_sched_backdoor u_sched_backdoor ();
