// SECDED RAM wrappers of the small build's four shapes, for equivalence proofs.
module lbo_ram_ecc_shapes
  import lbo_pkg::*;
(
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic      [            3:0]                  i_ce,
    input  logic      [            3:0]                  i_we,
    input  logic      [            5:0]                  i_addr,
    input  logic      [          479:0]                  i_wdata,
    input  logic      [            7:0][ECC_CHECK_W-1:0] i_wcheck,
    input  logic      [            3:0]                  i_flip_en,
    input  logic      [MEM_CHUNK_W-1:0]                  i_flip_chunk,
    input  logic      [  ECC_BIT_W-1:0]                  i_flip_bit0,
    input  logic      [  ECC_BIT_W-1:0]                  i_flip_bit1,
    input  logic                                         i_flip_two,
    input  logic      [            7:0]                  i_use,
    output logic      [          255:0]                  o_sched_rdata,
    output logic      [           31:0]                  o_dense_rdata,
    output logic      [          479:0]                  o_adj_rdata,
    output logic      [          367:0]                  o_cstore_rdata,
    output mem_flag_t [            3:0]                  o_flag
);

  // SCHEDULE, 64 x 256 IN 64-BIT CHUNKS
  lbo_ram_ecc #(
      .DEPTH  (64),
      .WIDTH  (256),
      .CHUNK_W(64)
  ) u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ce        (i_ce[0]),
      .i_we        (i_we[0]),
      .i_addr      (i_addr),
      .i_wdata     (i_wdata[255:0]),
      .i_wcheck    (i_wcheck[3:0]),
      .i_flip_en   (i_flip_en[0]),
      .i_flip_chunk(i_flip_chunk),
      .i_flip_bit0 (i_flip_bit0),
      .i_flip_bit1 (i_flip_bit1),
      .i_flip_two  (i_flip_two),
      .i_use       (i_use[3:0]),
      .o_rdata     (o_sched_rdata),
      .o_flag      (o_flag[0])
  );

  // DENSE IMAGE, 64 x 32 IN ONE PADDED CHUNK
  lbo_ram_ecc #(
      .DEPTH  (64),
      .WIDTH  (32),
      .CHUNK_W(64)
  ) u_dense (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ce        (i_ce[1]),
      .i_we        (i_we[1]),
      .i_addr      (i_addr),
      .i_wdata     (i_wdata[31:0]),
      .i_wcheck    (i_wcheck[0]),
      .i_flip_en   (i_flip_en[1]),
      .i_flip_chunk(i_flip_chunk),
      .i_flip_bit0 (i_flip_bit0),
      .i_flip_bit1 (i_flip_bit1),
      .i_flip_two  (i_flip_two),
      .i_use       (i_use[0]),
      .o_rdata     (o_dense_rdata),
      .o_flag      (o_flag[1])
  );

  // ADJACENCY, 8 x 480 IN 60-BIT CHUNKS
  lbo_ram_ecc #(
      .DEPTH  (8),
      .WIDTH  (480),
      .CHUNK_W(60)
  ) u_adj (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ce        (i_ce[2]),
      .i_we        (i_we[2]),
      .i_addr      (i_addr[2:0]),
      .i_wdata     (i_wdata),
      .i_wcheck    (i_wcheck),
      .i_flip_en   (i_flip_en[2]),
      .i_flip_chunk(i_flip_chunk),
      .i_flip_bit0 (i_flip_bit0),
      .i_flip_bit1 (i_flip_bit1),
      .i_flip_two  (i_flip_two),
      .i_use       (i_use),
      .o_rdata     (o_adj_rdata),
      .o_flag      (o_flag[2])
  );

  // COLUMN STORE, 8 x 368 WITH A 48-BIT LAST CHUNK
  lbo_ram_ecc #(
      .DEPTH  (8),
      .WIDTH  (368),
      .CHUNK_W(64)
  ) u_cstore (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ce        (i_ce[3]),
      .i_we        (i_we[3]),
      .i_addr      (i_addr[2:0]),
      .i_wdata     (i_wdata[367:0]),
      .i_wcheck    (i_wcheck[5:0]),
      .i_flip_en   (i_flip_en[3]),
      .i_flip_chunk(i_flip_chunk),
      .i_flip_bit0 (i_flip_bit0),
      .i_flip_bit1 (i_flip_bit1),
      .i_flip_two  (i_flip_two),
      .i_use       (i_use[5:0]),
      .o_rdata     (o_cstore_rdata),
      .o_flag      (o_flag[3])
  );

endmodule
