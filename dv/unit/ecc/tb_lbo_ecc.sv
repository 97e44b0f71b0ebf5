// Unit testbench of the SECDED encoder, decoder and RAM wrapper.
module tb_lbo_ecc;

  import lbo_pkg::*;
  import lbo_ecc_ref_pkg::*;

  // CHUNK WIDTHS
  // The last column-store chunk of each build, from its column count and
  // check count: eight entries of M + log2(N) + 8 bits. The small and layout
  // builds share 56 bits, and the full build's 32 is the small dense word.
  localparam int ADJ_CHUNK_W = 60;
  localparam int DENSE_SMALL_W = 32;
  localparam int CSTORE_SMALL_W = (8 * (32 + 7 + 8)) % 64;  // 56
  localparam int CSTORE_LAYOUT_W = (8 * (64 + 7 + 8)) % 64;  // 56
  localparam int CSTORE_FULL_W = (8 * (256 + 12 + 8)) % 64;  // 32
  localparam int WIDTHS = 4;
  localparam int CHUNK_WIDTHS[WIDTHS] = '{64, ADJ_CHUNK_W, DENSE_SMALL_W, CSTORE_SMALL_W};
  localparam int RAMS_UNDER_TEST = 5;
  localparam int HARNESS_WIDTHS = 3;
  localparam int HARNESS_CYCLES = 20000;
  localparam int WORD_CHECKS = 2000;

  logic clk = 1'b0;
  int   errors = 0;

  always #1 clk = ~clk;

  // ENCODER AND DECODER PER CHUNK WIDTH
  int code_errors[WIDTHS];
  logic [WIDTHS-1:0] code_done;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_code
    tb_lbo_ecc_code #(
        .DATA_W(CHUNK_WIDTHS[w]),
        .SEED  (101 + w)
    ) u_code (
        .o_errors(code_errors[w]),
        .o_done  (code_done[w])
    );
  end

  // MULTI-CHUNK ENCODERS
  // The column-store word of this build in 64-bit chunks, and an adjacency
  // word of eight 60-bit chunks.
  localparam int ADJ_WORD_W = 8 * ADJ_CHUNK_W;
  localparam int CSTORE_LAST_W = CSTORE_WORD_W - (CSTORE_CHUNKS - 1) * 64;

  logic [CSTORE_WORD_W-1:0] cstore_word;
  logic [CSTORE_CHUNKS-1:0][ECC_CHECK_W-1:0] cstore_check;
  logic [ADJ_WORD_W-1:0] adj_word;
  logic [7:0][ECC_CHECK_W-1:0] adj_check;

  lbo_ecc_enc #(
      .WIDTH  (CSTORE_WORD_W),
      .CHUNK_W(64)
  ) u_enc_cstore (
      .i_data (cstore_word),
      .o_check(cstore_check)
  );

  lbo_ecc_enc #(
      .WIDTH  (ADJ_WORD_W),
      .CHUNK_W(ADJ_CHUNK_W)
  ) u_enc_adj (
      .i_data (adj_word),
      .o_check(adj_check)
  );

  task automatic check_words();
    logic [63:0] chunk;
    int width;
    for (int t = 0; t < WORD_CHECKS; t++) begin
      for (int b = 0; b < CSTORE_WORD_W; b += 32) cstore_word[b+:32] = $urandom();
      for (int b = 0; b < ADJ_WORD_W; b += 32) adj_word[b+:32] = $urandom();
      #1;
      for (int j = 0; j < CSTORE_CHUNKS; j++) begin
        width = (j == CSTORE_CHUNKS - 1) ? CSTORE_LAST_W : 64;
        chunk = '0;
        for (int b = 0; b < width; b++) chunk[b] = cstore_word[64*j+b];
        if (cstore_check[j] !== ref_check(chunk, width)) begin
          $display("ERROR column-store chunk %0d check %h, expected %h", j, cstore_check[j],
                   ref_check(chunk, width));
          errors++;
        end
      end
      for (int j = 0; j < 8; j++) begin
        chunk = 64'(adj_word[ADJ_CHUNK_W*j+:ADJ_CHUNK_W]);
        if (adj_check[j] !== ref_check(chunk, ADJ_CHUNK_W)) begin
          $display("ERROR adjacency chunk %0d check %h, expected %h", j, adj_check[j], ref_check(
                   chunk, ADJ_CHUNK_W));
          errors++;
        end
      end
    end
  endtask

  // RAM WRAPPERS
  // The shapes of the bank RAMs and the column store, whatever build the
  // test is compiled for:
  // - a schedule sub-RAM of the small and layout builds (64 deep, macros
  //   with a 32-bit overhang macro)
  // - a schedule sub-RAM of the full build (96 of 256 macro rows used)
  // - the column store of the small build in flops, with its 56-bit last chunk
  // - the adjacency of the full build in 60-bit chunks, two macro stacks deep
  // - the dense table of the full build, sixteen stacks deep and with the
  //   whole 12-bit capture address
  localparam int RAM_DEPTHS[RAMS_UNDER_TEST] = '{64, 96, 8, 512, 4096};
  localparam int RAM_WIDTHS[RAMS_UNDER_TEST] = '{256, 256, 8 * (32 + 7 + 8), ADJ_WORD_W, 256};
  localparam int RAM_CHUNK_WIDTHS[RAMS_UNDER_TEST] = '{64, 64, 64, ADJ_CHUNK_W, 64};
  localparam int RAM_OPS[RAMS_UNDER_TEST] = '{4000, 4000, 4000, 8000, 16000};

  int ram_errors[RAMS_UNDER_TEST];
  logic [RAMS_UNDER_TEST-1:0] ram_done;

  for (genvar r = 0; r < RAMS_UNDER_TEST; r++) begin : g_ram
    tb_lbo_ecc_ram #(
        .DEPTH  (RAM_DEPTHS[r]),
        .WIDTH  (RAM_WIDTHS[r]),
        .CHUNK_W(RAM_CHUNK_WIDTHS[r]),
        .SEED   (201 + r),
        .OPS    (RAM_OPS[r])
    ) u_ram (
        .i_clk   (clk),
        .o_errors(ram_errors[r]),
        .o_done  (ram_done[r])
    );
  end

  // PROOF HARNESS UNDER RANDOM STIMULUS
  // The formal properties run here as concurrent assertions, on random data
  // with up to two errors.
  localparam int HARNESS_DATA_W[HARNESS_WIDTHS] = '{64, ADJ_CHUNK_W, CSTORE_SMALL_W};

  logic [HARNESS_WIDTHS-1:0][63:0] harness_data;
  logic [HARNESS_WIDTHS-1:0][ECC_CHECK_W-1:0] harness_check;
  logic [HARNESS_WIDTHS-1:0][1:0] harness_errors;
  logic [HARNESS_WIDTHS-1:0][ECC_BIT_W-1:0] harness_pos0;
  logic [HARNESS_WIDTHS-1:0][ECC_BIT_W-1:0] harness_pos1;
  logic harness_done = 1'b0;

  for (genvar h = 0; h < HARNESS_WIDTHS; h++) begin : g_harness
    lbo_ecc_formal #(
        .DATA_W(HARNESS_DATA_W[h])
    ) u_harness (
        .i_clk   (clk),
        .i_data  (harness_data[h][HARNESS_DATA_W[h]-1:0]),
        .i_check (harness_check[h]),
        .i_errors(harness_errors[h]),
        .i_pos0  (harness_pos0[h]),
        .i_pos1  (harness_pos1[h])
    );
  end

  initial begin
    void'($urandom(301));
    harness_data   = '0;
    harness_check  = '0;
    harness_errors = '0;
    harness_pos0   = '0;
    harness_pos1   = '0;
    for (int c = 0; c < HARNESS_CYCLES; c++) begin
      @(negedge clk);
      for (int h = 0; h < HARNESS_WIDTHS; h++) begin
        harness_data[h]   = {$urandom(), $urandom()};
        harness_check[h]  = ECC_CHECK_W'($urandom());
        harness_errors[h] = 2'($urandom_range(2));
        harness_pos0[h]   = ECC_BIT_W'($urandom_range(75));
        harness_pos1[h]   = ECC_BIT_W'($urandom_range(75));
      end
    end
    harness_done = 1'b1;
  end

  // RESULT
  initial begin
    void'($urandom(302));
    if (CSTORE_WORD_W % 64 != CSTORE_SMALL_W && CSTORE_WORD_W % 64 != CSTORE_LAYOUT_W
        && CSTORE_WORD_W % 64 != CSTORE_FULL_W) begin
      $display("ERROR column-store last chunk %0d is not one of the tested widths",
               CSTORE_WORD_W % 64);
      errors++;
    end
    check_words();
    wait (&code_done && &ram_done && harness_done);
    for (int w = 0; w < WIDTHS; w++) errors += code_errors[w];
    for (int r = 0; r < RAMS_UNDER_TEST; r++) errors += ram_errors[r];
    if (errors == 0) $display("TEST ecc PASS");
    else begin
      $display("TEST ecc FAIL %0d errors", errors);
      $fatal(1, "ecc failed");
    end
    $finish;
  end

endmodule
