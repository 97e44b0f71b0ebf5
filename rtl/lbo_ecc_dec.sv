// SECDED decode of one chunk: syndrome, corrected data and error kind.
module lbo_ecc_dec
  import lbo_pkg::*;
#(
    parameter int DATA_W = 64
) (
    input  logic [     DATA_W-1:0] i_data,
    input  logic [ECC_CHECK_W-1:0] i_check,
    output logic [     DATA_W-1:0] o_data,
    output logic [ECC_CHECK_W-1:0] o_syndrome,
    output logic                   o_ce,
    output logic                   o_ue,
    output logic [  ECC_BIT_W-1:0] o_bit
);

  logic [ECC_CHECK_W-1:0] data_check;
  logic [ECC_CHECK_W-1:0] syndrome;
  logic [     DATA_W-1:0] data_hit;
  logic [ECC_CHECK_W-1:0] check_hit;

  // SYNDROME
  lbo_ecc_enc #(
      .WIDTH  (DATA_W),
      .CHUNK_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(data_check)
  );

  assign syndrome = data_check ^ i_check;

  // COLUMN MATCH
  // Columns are distinct, so at most one bit matches and the bit number is a
  // plain OR of the matching indices.
  always_comb begin
    o_bit = '0;
    for (int k = 0; k < DATA_W; k++) begin
      data_hit[k] = (syndrome == ECC_H[k]);
      o_bit |= ECC_BIT_W'(k) & {ECC_BIT_W{data_hit[k]}};
    end
    for (int i = 0; i < ECC_CHECK_W; i++) begin
      check_hit[i] = (syndrome == ECC_H[ECC_DATA_W+i]);
      o_bit |= ECC_BIT_W'(ECC_DATA_W + i) & {ECC_BIT_W{check_hit[i]}};
    end
  end

  // OUTPUTS
  assign o_data = i_data ^ data_hit;
  assign o_syndrome = syndrome;
  assign o_ce = (|data_hit) || (|check_hit);
  assign o_ue = (syndrome != '0) && !o_ce;

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DATA_W > ECC_DATA_W || DATA_W < 1) begin : g_width_check
    $error("lbo_ecc_dec: DATA_W must be 1 to 64");
  end

  always_comb begin
    if (!$isunknown({i_data, i_check})) begin
      a_one_match :
      assert ($onehot0({data_hit, check_hit}))
      else $error("syndrome matches two columns");
      a_one_kind :
      assert (!(o_ce && o_ue))
      else $error("chunk flagged both correctable and uncorrectable");
    end
  end
`endif

endmodule
