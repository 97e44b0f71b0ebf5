// SECDED RAM wrapper of one shape against a model of its stored codewords.
module tb_lbo_ecc_ram
  import lbo_pkg::*;
  import lbo_ecc_ref_pkg::*;
#(
    parameter int DEPTH   = 64,
    parameter int WIDTH   = 256,
    parameter int CHUNK_W = 64,
    parameter int SEED    = 1,
    parameter int OPS     = 4000
) (
    input  logic i_clk,
    output int   o_errors,
    output logic o_done
);

  localparam int CHUNKS = (WIDTH + CHUNK_W - 1) / CHUNK_W;
  localparam int LAST_W = WIDTH - (CHUNKS - 1) * CHUNK_W;
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int MAX_SHOWN = 10;

  // DUT SIGNALS
  logic rst_n;
  logic ce;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [CHUNKS-1:0][ECC_CHECK_W-1:0] wcheck;
  logic flip_en;
  logic [MEM_CHUNK_W-1:0] flip_chunk;
  logic [ECC_BIT_W-1:0] flip_bit0;
  logic [ECC_BIT_W-1:0] flip_bit1;
  logic flip_two;
  logic [CHUNKS-1:0] use_mask;
  logic [WIDTH-1:0] rdata;
  mem_flag_t flag;

  lbo_ram_ecc #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .CHUNK_W(CHUNK_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_ce        (ce),
      .i_we        (we),
      .i_addr      (addr),
      .i_wdata     (wdata),
      .i_wcheck    (wcheck),
      .i_flip_en   (flip_en),
      .i_flip_chunk(flip_chunk),
      .i_flip_bit0 (flip_bit0),
      .i_flip_bit1 (flip_bit1),
      .i_flip_two  (flip_two),
      .i_use       (use_mask),
      .o_rdata     (rdata),
      .o_flag      (flag)
  );

  // MODEL OF THE STORED CODEWORDS
  logic [REF_DATA_BITS-1:0] stored_data[DEPTH][CHUNKS];
  ref_column_t stored_check[DEPTH][CHUNKS];

  typedef struct {
    bit               read;
    logic [WIDTH-1:0] data;
    logic [WIDTH-1:0] care;  // bits outside UE chunks
    mem_flag_t        flag;
  } expect_t;

  expect_t issued;
  expect_t stage1;
  expect_t stage2;
  expect_t held;

  // COUNTS
  int errors = 0;
  int reads = 0;
  int writes = 0;
  int injections = 0;
  int ignored_flips = 0;
  int ce_flags = 0;
  int ue_flags = 0;
  int masked_errors = 0;
  int lower_first = 0;
  int held_cycles = 0;

  function automatic int chunk_width(input int chunk);
    return (chunk == CHUNKS - 1) ? LAST_W : CHUNK_W;
  endfunction

  task automatic fail(input string text);
    if (errors < MAX_SHOWN) $display("ERROR ram %0dx%0d/%0d: %s", DEPTH, WIDTH, CHUNK_W, text);
    errors++;
  endtask

  // EXPECTED READ
  function automatic expect_t read_of(input int address, input logic [CHUNKS-1:0] mask);
    ref_decode_t result;
    int errored_chunks;
    int used_errors;
    read_of.read = 1'b1;
    read_of.data = '0;
    read_of.care = '1;
    read_of.flag = '0;
    errored_chunks = 0;
    used_errors = 0;
    for (int j = 0; j < CHUNKS; j++) begin
      result = ref_decode(stored_data[address][j], stored_check[address][j], chunk_width(j));
      for (int b = 0; b < chunk_width(j); b++) read_of.data[j*CHUNK_W+b] = result.data[b];
      if (result.kind == REF_UE)
        for (int b = 0; b < chunk_width(j); b++) read_of.care[j*CHUNK_W+b] = 1'b0;
      if (result.kind != REF_CLEAN) begin
        errored_chunks++;
        if (!mask[j]) masked_errors++;
        else used_errors++;
      end
      if (mask[j] && result.kind == REF_CE && !read_of.flag.ce.valid) begin
        read_of.flag.ce.valid = 1'b1;
        read_of.flag.ce.addr = MEM_ADDR_W'(address);
        read_of.flag.ce.chunk = MEM_CHUNK_W'(j);
        read_of.flag.ce.bit_pos = result.bit_pos;
      end
      if (mask[j] && result.kind == REF_UE && !read_of.flag.ue.valid) begin
        read_of.flag.ue.valid = 1'b1;
        read_of.flag.ue.addr  = MEM_ADDR_W'(address);
        read_of.flag.ue.chunk = MEM_CHUNK_W'(j);
      end
    end
    if (used_errors > 1) lower_first++;
  endfunction

  // STORED WRITE WITH INJECTION
  task automatic store(input int address);
    for (int j = 0; j < CHUNKS; j++) begin
      stored_data[address][j] = '0;
      for (int b = 0; b < chunk_width(j); b++) stored_data[address][j][b] = wdata[j*CHUNK_W+b];
      stored_check[address][j] = wcheck[j];
    end
    if (!flip_en) return;
    for (int k = 0; k < (flip_two ? 2 : 1); k++) begin
      int position;
      int j;
      position = (k == 0) ? int'(flip_bit0) : int'(flip_bit1);
      j = int'(flip_chunk);
      if (j >= CHUNKS || !ref_stored(chunk_width(j), position)) begin
        ignored_flips++;
        continue;
      end
      if (position < 64) stored_data[address][j][position] ^= 1'b1;
      else stored_check[address][j][position-64] ^= 1'b1;
      injections++;
    end
  endtask

  // RANDOM WRITE DATA AND FAULTS
  task automatic random_write(input int address, input bit faults);
    int choice;
    for (int b = 0; b < WIDTH; b += 32) wdata[b+:32] = $urandom();
    for (int j = 0; j < CHUNKS; j++) begin
      logic [REF_DATA_BITS-1:0] chunk;
      chunk = '0;
      for (int b = 0; b < chunk_width(j); b++) chunk[b] = wdata[j*CHUNK_W+b];
      wcheck[j] = ref_check(chunk, chunk_width(j));
    end
    flip_en = 1'b0;
    flip_chunk = MEM_CHUNK_W'($urandom_range(CHUNKS - 1));
    flip_bit0 = ECC_BIT_W'($urandom());
    flip_bit1 = ECC_BIT_W'($urandom());
    flip_two = 1'($urandom());
    choice = faults ? $urandom_range(99) : 99;
    if (choice < 30) begin
      flip_en   = 1'b1;
      flip_bit0 = ECC_BIT_W'($urandom_range(79));
      flip_bit1 = ECC_BIT_W'($urandom_range(79));
      if (flip_bit1 == flip_bit0) flip_bit1 = flip_bit0 ^ 7'd1;
      if ($urandom_range(9) == 0) flip_bit0 = ECC_BIT_W'($urandom_range(127, 72));
    end else if (choice < 40) begin
      int j;
      j = $urandom_range(CHUNKS - 1);
      if (chunk_width(j) < 64 && $urandom_range(1))
        wcheck[j] ^= REF_COLUMNS[$urandom_range(63, chunk_width(j))];
      else wcheck[j] ^= ref_column_t'($urandom_range(255, 1));
    end
    ce = 1'b1;
    we = 1'b1;
    addr = ADDR_W'(address);
    use_mask = CHUNKS'({$urandom(), $urandom()});
    store(address);
    writes++;
  endtask

  task automatic random_read(input int address);
    ce = 1'b1;
    we = 1'b0;
    addr = ADDR_W'(address);
    wdata = '0;
    use_mask = ($urandom_range(3) == 0) ? '1 : CHUNKS'({$urandom(), $urandom()});
    flip_en = 1'b0;
    issued = read_of(address, use_mask);
    reads++;
  endtask

  task automatic idle();
    ce = 1'b0;
    we = 1'b0;
    flip_en = 1'b0;
    use_mask = CHUNKS'($urandom());
  endtask

  // OUTPUT CHECKS, ONE PER CYCLE AT THE FALLING EDGE
  task automatic check_outputs();
    if (stage2.read) held = stage2;
    else held_cycles += held.read;
    if (stage2.read) begin
      if (flag.ce.valid !== stage2.flag.ce.valid || (stage2.flag.ce.valid && flag.ce !== stage2.flag.ce))
        fail($sformatf("CE flag %p, expected %p", flag.ce, stage2.flag.ce));
      if (flag.ue.valid !== stage2.flag.ue.valid || (stage2.flag.ue.valid && flag.ue !== stage2.flag.ue))
        fail($sformatf("UE flag %p, expected %p", flag.ue, stage2.flag.ue));
      ce_flags += stage2.flag.ce.valid;
      ue_flags += stage2.flag.ue.valid;
    end else if (flag !== '0) fail($sformatf("flag %p outside a read's data cycle", flag));
    if (held.read && ((rdata ^ held.data) & held.care) !== '0)
      fail($sformatf("read data %h, expected %h", rdata & held.care, held.data & held.care));
  endtask

  task automatic cycle();
    stage2 = stage1;
    stage1 = issued;
    issued = '{default: '0};
    @(negedge i_clk);
    check_outputs();
  endtask

  initial begin
    int address;
    int choice;
    o_done   = 1'b0;
    o_errors = 0;
    void'($urandom(SEED));
    issued = '{default: '0};
    stage1 = '{default: '0};
    stage2 = '{default: '0};
    held = '{default: '0};
    rst_n = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    wcheck = '0;
    flip_en = 1'b0;
    flip_chunk = '0;
    flip_bit0 = '0;
    flip_bit1 = '0;
    flip_two = 1'b0;
    use_mask = '0;
    repeat (3) @(negedge i_clk);
    rst_n = 1'b1;
    idle();
    cycle();
    if (flag !== '0) fail("flag after reset");

    // FILL
    for (address = 0; address < DEPTH; address++) begin
      random_write(address, 1'b0);
      cycle();
    end

    // ERRORS IN SEVERAL CHUNKS UNDER EVERY MASK
    // Chunk 0 and the last chunk hold a CE and chunk 1 a UE, so every mask
    // shows which chunk is reported first.
    random_write(1, 1'b0);
    wcheck[0] ^= REF_COLUMNS[64+3];
    wcheck[1] ^= ref_column_t'(8'h03);
    wcheck[CHUNKS-1] ^= REF_COLUMNS[0];
    store(1);
    cycle();
    for (int mask = 0; mask < 2 ** CHUNKS && mask < 64; mask++) begin
      random_read(1);
      use_mask = CHUNKS'(mask);
      issued   = read_of(1, use_mask);
      cycle();
    end

    // INJECTION OF TWO BITS, ONE OF THEM PADDING OR ABOVE 71
    for (int k = 0; k < 2; k++) begin
      random_write(2, 1'b0);
      flip_en = 1'b1;
      flip_chunk = MEM_CHUNK_W'(CHUNKS - 1);
      flip_bit0 = 7'd5;
      flip_bit1 = (k == 0 && LAST_W < 64) ? ECC_BIT_W'(LAST_W) : 7'd100;
      flip_two = 1'b1;
      store(2);
      cycle();
      random_read(2);
      cycle();
    end

    // RANDOM TRAFFIC
    for (int op = 0; op < OPS; op++) begin
      address = $urandom_range(DEPTH - 1);
      choice  = $urandom_range(99);
      if (choice < 40) random_write(address, 1'b1);
      else if (choice < 80) random_read(address);
      else idle();
      cycle();
    end
    idle();
    cycle();
    cycle();

    $display(
        "ram %0dx%0d/%0d: %0d writes, %0d reads, %0d flips, %0d ignored, %0d CE and %0d UE flags, %0d masked, %0d reads with two used errors, %0d held cycles",
        DEPTH, WIDTH, CHUNK_W, writes, reads, injections, ignored_flips, ce_flags, ue_flags,
        masked_errors, lower_first, held_cycles);
    if (ce_flags == 0 || ue_flags == 0 || masked_errors == 0 || lower_first == 0
        || ignored_flips == 0 || held_cycles == 0)
      fail("a case was never reached");
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
