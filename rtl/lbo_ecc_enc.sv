// SECDED check bits of a word, eight per chunk.
module lbo_ecc_enc
  import lbo_pkg::*;
#(
    parameter  int WIDTH   = 64,
    parameter  int CHUNK_W = 64,
    localparam int CHUNKS  = (WIDTH + CHUNK_W - 1) / CHUNK_W
) (
    input  logic [ WIDTH-1:0]                  i_data,
    output logic [CHUNKS-1:0][ECC_CHECK_W-1:0] o_check
);

  // CHECK BITS
  // Bits past the end of a short last chunk are the padding and add nothing.
  always_comb begin
    o_check = '0;
    for (int j = 0; j < CHUNKS; j++) begin
      for (int k = 0; k < CHUNK_W; k++) begin
        if (j * CHUNK_W + k < WIDTH) begin
          o_check[j] ^= ECC_H[k] & {ECC_CHECK_W{i_data[j*CHUNK_W+k]}};
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (CHUNK_W > ECC_DATA_W || CHUNK_W < 1) begin : g_chunk_check
    $error("lbo_ecc_enc: CHUNK_W must be 1 to 64");
  end
`endif

endmodule
