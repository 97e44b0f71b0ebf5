// One-port RAM with SECDED check bits, injection on write and decode on read.
module lbo_ram_ecc
  import lbo_pkg::*;
#(
    parameter  int DEPTH   = 64,
    parameter  int WIDTH   = 256,
    parameter  int CHUNK_W = 64,
    localparam int CHUNKS  = (WIDTH + CHUNK_W - 1) / CHUNK_W,
    localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_ce,
    input  logic                                         i_we,
    input  logic      [     ADDR_W-1:0]                  i_addr,
    input  logic      [      WIDTH-1:0]                  i_wdata,
    input  logic      [     CHUNKS-1:0][ECC_CHECK_W-1:0] i_wcheck,
    input  logic                                         i_flip_en,
    input  logic      [MEM_CHUNK_W-1:0]                  i_flip_chunk,
    input  logic      [  ECC_BIT_W-1:0]                  i_flip_bit0,
    input  logic      [  ECC_BIT_W-1:0]                  i_flip_bit1,
    input  logic                                         i_flip_two,
    input  logic      [     CHUNKS-1:0]                  i_use,
    output logic      [      WIDTH-1:0]                  o_rdata,
    output mem_flag_t                                    o_flag
);

  localparam int CHECK_W = CHUNKS * ECC_CHECK_W;
  localparam int LAST_W = WIDTH - (CHUNKS - 1) * CHUNK_W;  // data bits of the last chunk

  // WRITE WITH INJECTION
  // Codeword bits are numbered per chunk as the decoder sees them. A bit
  // number that falls on padding or above the check bits flips nothing, and
  // flips only change write data, so they are ignored on a read.
  logic [        WIDTH-1:0]                  data_flip;
  logic [       CHUNKS-1:0][ECC_CHECK_W-1:0] check_flip;
  logic [WIDTH+CHECK_W-1:0]                  stored_wdata;
  logic [WIDTH+CHECK_W-1:0]                  stored_rdata;

  always_comb begin
    data_flip  = '0;
    check_flip = '0;
    for (int j = 0; j < CHUNKS; j++) begin
      for (int k = 0; k < CHUNK_W; k++) begin
        if (j * CHUNK_W + k < WIDTH) begin
          data_flip[j*CHUNK_W+k] = i_flip_en && (i_flip_chunk == MEM_CHUNK_W'(j))
              && ((i_flip_bit0 == ECC_BIT_W'(k)) || (i_flip_two && (i_flip_bit1 == ECC_BIT_W'(k))));
        end
      end
      for (int i = 0; i < ECC_CHECK_W; i++) begin
        check_flip[j][i] = i_flip_en && (i_flip_chunk == MEM_CHUNK_W'(j))
            && ((i_flip_bit0 == ECC_BIT_W'(ECC_DATA_W + i))
            || (i_flip_two && (i_flip_bit1 == ECC_BIT_W'(ECC_DATA_W + i))));
      end
    end
  end

  assign stored_wdata = {i_wcheck ^ check_flip, i_wdata ^ data_flip};

  // RAM
  lbo_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH + CHECK_W),
      .HOLD (1'b0)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (i_ce),
      .i_we   (i_we),
      .i_addr (i_addr),
      .i_wdata(stored_wdata),
      .o_rdata(stored_rdata)
  );

  // READ PIPELINE
  logic                   read_r;
  logic      [ADDR_W-1:0] addr_r;
  logic      [CHUNKS-1:0] use_r;
  logic      [ WIDTH-1:0] rdata_r;
  mem_flag_t              flag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_ce && !i_we;
    end
    if (i_ce && !i_we) begin
      addr_r <= i_addr;
      use_r  <= i_use;
    end
  end

  // DECODE
  // The RAM output is only defined in the cycle after the read, so the
  // decode runs there and its result is registered.
  logic      [ WIDTH-1:0]                fixed_data;
  logic      [CHUNKS-1:0]                chunk_ce;
  logic      [CHUNKS-1:0]                chunk_ue;
  logic      [CHUNKS-1:0][ECC_BIT_W-1:0] chunk_bit;
  mem_flag_t                             flag_nxt;

  for (genvar j = 0; j < CHUNKS; j++) begin : g_chunk
    localparam int DATA_W = (j == CHUNKS - 1) ? LAST_W : CHUNK_W;

    logic [ECC_CHECK_W-1:0] syndrome;

    lbo_ecc_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .i_data    (stored_rdata[j*CHUNK_W+:DATA_W]),
        .i_check   (stored_rdata[WIDTH+j*ECC_CHECK_W+:ECC_CHECK_W]),
        .o_data    (fixed_data[j*CHUNK_W+:DATA_W]),
        .o_syndrome(syndrome),
        .o_ce      (chunk_ce[j]),
        .o_ue      (chunk_ue[j]),
        .o_bit     (chunk_bit[j])
    );
  end

  // FIRST COUNTED CHUNK OF EACH KIND
  always_comb begin
    flag_nxt = '0;
    for (int j = CHUNKS - 1; j >= 0; j--) begin
      if (use_r[j] && chunk_ce[j]) begin
        flag_nxt.ce.valid   = 1'b1;
        flag_nxt.ce.chunk   = MEM_CHUNK_W'(j);
        flag_nxt.ce.bit_pos = chunk_bit[j];
      end
      if (use_r[j] && chunk_ue[j]) begin
        flag_nxt.ue.valid = 1'b1;
        flag_nxt.ue.chunk = MEM_CHUNK_W'(j);
      end
    end
    if (flag_nxt.ce.valid) begin
      flag_nxt.ce.addr = MEM_ADDR_W'(addr_r);
    end
    if (flag_nxt.ue.valid) begin
      flag_nxt.ue.addr = MEM_ADDR_W'(addr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flag_r <= '0;
    end else begin
      flag_r <= read_r ? flag_nxt : '0;
    end
    if (read_r) begin
      rdata_r <= fixed_data;
    end
  end

  assign o_rdata = rdata_r;
  assign o_flag  = flag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (CHUNK_W > ECC_DATA_W || CHUNKS > 2 ** MEM_CHUNK_W || DEPTH > 2 ** MEM_ADDR_W)
  begin : g_size_check
    $error("lbo_ram_ecc: chunk, chunk count or depth beyond the flag fields");
  end

  a_flag_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_flag != '0) |-> $past(
      i_ce && !i_we, 2
  ))
  else $error("memory flag without a read two cycles before");
`endif

endmodule
