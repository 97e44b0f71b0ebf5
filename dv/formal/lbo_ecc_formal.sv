// SECDED encoder and decoder of one chunk width against the reference code.
module lbo_ecc_formal
  import lbo_pkg::*;
  import lbo_ecc_ref_pkg::*;
#(
    parameter int DATA_W    = 64,
    parameter bit FREE_BASE = 1'b1  // error patterns on i_data, else on zero
) (
    input logic                   i_clk,
    input logic [     DATA_W-1:0] i_data,
    input logic [ECC_CHECK_W-1:0] i_check,
    input logic [            1:0] i_errors,  // flipped bits, 0 to 2
    input logic [  ECC_BIT_W-1:0] i_pos0,
    input logic [  ECC_BIT_W-1:0] i_pos1
);

  // REFERENCE ENCODE AND DECODE
  logic [ECC_CHECK_W-1:0] ref_bits;
  logic [ECC_CHECK_W-1:0] ref_syndrome;
  logic [DATA_W-1:0] ref_data;
  logic ref_ce;
  logic [ECC_BIT_W-1:0] ref_bit;

  always_comb begin
    ref_bits = '0;
    for (int b = 0; b < DATA_W; b++) if (i_data[b]) ref_bits ^= REF_COLUMNS[b];
    ref_syndrome = ref_bits ^ i_check;
    ref_data = i_data;
    ref_ce = 1'b0;
    ref_bit = '0;
    for (int b = 0; b < DATA_W; b++) begin
      if (ref_syndrome == REF_COLUMNS[b]) begin
        ref_data[b] = ~i_data[b];
        ref_ce = 1'b1;
        ref_bit = ECC_BIT_W'(b);
      end
    end
    for (int b = 0; b < ECC_CHECK_W; b++) begin
      if (ref_syndrome == REF_COLUMNS[64+b]) begin
        ref_ce  = 1'b1;
        ref_bit = ECC_BIT_W'(64 + b);
      end
    end
  end

  // ENCODER
  logic [0:0][ECC_CHECK_W-1:0] enc_check;

  lbo_ecc_enc #(
      .WIDTH  (DATA_W),
      .CHUNK_W(DATA_W)
  ) u_enc (
      .i_data (i_data),
      .o_check(enc_check)
  );

  // DECODER ON A FREE CODEWORD
  logic [DATA_W-1:0] word_data;
  logic [ECC_CHECK_W-1:0] word_syndrome;
  logic word_ce;
  logic word_ue;
  logic [ECC_BIT_W-1:0] word_bit;

  lbo_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec_word (
      .i_data    (i_data),
      .i_check   (i_check),
      .o_data    (word_data),
      .o_syndrome(word_syndrome),
      .o_ce      (word_ce),
      .o_ue      (word_ue),
      .o_bit     (word_bit)
  );

  // CODEWORD WITH ERRORS
  // A padding position is not stored, so its single error is given as the
  // syndrome it would leave, by adding its column to the check bits.
  logic [DATA_W-1:0] base_data;
  logic [0:0][ECC_CHECK_W-1:0] base_check;
  logic [DATA_W-1:0] flip_data;
  logic [ECC_CHECK_W-1:0] flip_check;
  logic stored0;
  logic stored1;
  logic padding0;
  logic clean;
  logic single;
  logic double;
  logic padding_single;

  assign base_data = FREE_BASE ? i_data : '0;

  lbo_ecc_enc #(
      .WIDTH  (DATA_W),
      .CHUNK_W(DATA_W)
  ) u_enc_base (
      .i_data (base_data),
      .o_check(base_check)
  );

  assign stored0  = (32'(i_pos0) < DATA_W) || (i_pos0 >= 7'd64 && i_pos0 < 7'd72);
  assign stored1  = (32'(i_pos1) < DATA_W) || (i_pos1 >= 7'd64 && i_pos1 < 7'd72);
  assign padding0 = (32'(i_pos0) >= DATA_W) && (i_pos0 < 7'd64);

  always_comb begin
    flip_data  = base_data;
    flip_check = base_check[0];
    for (int b = 0; b < DATA_W; b++) begin
      if (i_errors != 2'd0 && 32'(i_pos0) == b) flip_data[b] = ~flip_data[b];
      if (i_errors == 2'd2 && 32'(i_pos1) == b) flip_data[b] = ~flip_data[b];
    end
    for (int b = 0; b < ECC_CHECK_W; b++) begin
      if (i_errors != 2'd0 && 32'(i_pos0) == 64 + b) flip_check[b] = ~flip_check[b];
      if (i_errors == 2'd2 && 32'(i_pos1) == 64 + b) flip_check[b] = ~flip_check[b];
    end
    for (int b = DATA_W; b < 64; b++) begin
      if (i_errors == 2'd1 && 32'(i_pos0) == b) flip_check ^= REF_COLUMNS[b];
    end
  end

  assign clean = (i_errors == 2'd0);
  assign single = (i_errors == 2'd1) && stored0;
  assign double = (i_errors == 2'd2) && stored0 && stored1 && (i_pos0 != i_pos1);
  assign padding_single = (i_errors == 2'd1) && padding0;

  logic [DATA_W-1:0] dec_data;
  logic [ECC_CHECK_W-1:0] dec_syndrome;
  logic dec_ce;
  logic dec_ue;
  logic [ECC_BIT_W-1:0] dec_bit;

  lbo_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data    (flip_data),
      .i_check   (flip_check),
      .o_data    (dec_data),
      .o_syndrome(dec_syndrome),
      .o_ce      (dec_ce),
      .o_ue      (dec_ue),
      .o_bit     (dec_bit)
  );

  // PROPERTIES
  logic p_encode;
  logic p_decode;
  logic p_clean;
  logic p_single;
  logic p_double;
  logic p_padding;

  assign p_encode = (enc_check[0] == ref_bits);
  assign p_decode = (word_syndrome == ref_syndrome) && (word_ce == ref_ce)
      && (word_ue == (!ref_ce && ref_syndrome != '0)) && (word_bit == ref_bit)
      && (!ref_ce || word_data == ref_data) && (ref_syndrome != '0 || word_data == i_data);
  assign p_clean = !clean
      || ((dec_data == base_data) && !dec_ce && !dec_ue && (dec_syndrome == '0) && (dec_bit == '0));
  assign p_single = !single
      || ((dec_data == base_data) && dec_ce && !dec_ue && (dec_bit == i_pos0)
          && (dec_syndrome == REF_COLUMNS[i_pos0]));
  assign p_double = !double || (dec_ue && !dec_ce);
  assign p_padding = !padding_single || (dec_ue && !dec_ce);

`ifdef FORMAL
  always_comb begin
    assume (i_errors != 2'd3);
    a_ecc_encode : assert (p_encode);
    a_ecc_decode : assert (p_decode);
    a_ecc_clean : assert (p_clean);
    a_ecc_single : assert (p_single);
    a_ecc_double : assert (p_double);
    a_ecc_padding : assert (p_padding);
  end
`else
  a_ecc_encode :
  assert property (@(posedge i_clk) p_encode)
  else $error("check bits %h of %h, expected %h", enc_check[0], i_data, ref_bits);

  a_ecc_decode :
  assert property (@(posedge i_clk) p_decode)
  else
    $error(
        "codeword %h %h decoded as ce %b ue %b bit %0d", i_data, i_check, word_ce, word_ue, word_bit
    );

  a_ecc_clean :
  assert property (@(posedge i_clk) clean |->
    (dec_data == base_data) && !dec_ce && !dec_ue && (dec_syndrome == '0) && (dec_bit == '0))
  else $error("clean codeword of %h decoded with a flag", base_data);

  a_ecc_single :
  assert property (@(posedge i_clk) single |->
    (dec_data == base_data) && dec_ce && !dec_ue && (dec_bit == i_pos0)
    && (dec_syndrome == REF_COLUMNS[i_pos0]))
  else $error("bit %0d of %h not corrected", i_pos0, base_data);

  a_ecc_double :
  assert property (@(posedge i_clk) double |-> dec_ue && !dec_ce)
  else $error("bits %0d and %0d of %h not flagged UE", i_pos0, i_pos1, base_data);

  a_ecc_padding :
  assert property (@(posedge i_clk) padding_single |-> dec_ue && !dec_ce)
  else $error("syndrome of padding bit %0d not flagged UE", i_pos0);
`endif

endmodule
