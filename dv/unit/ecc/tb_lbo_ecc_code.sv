// Encoder and decoder of one chunk width against the reference code.
module tb_lbo_ecc_code
  import lbo_pkg::*;
  import lbo_ecc_ref_pkg::*;
#(
    parameter int DATA_W = 64,
    parameter int SEED   = 1
) (
    output int   o_errors,
    output logic o_done
);

  localparam int RANDOM_WORDS = 1000;
  localparam int SINGLE_WORDS = 16;
  localparam int PAIR_WORDS = 2;
  localparam int RANDOM_PAIRS = 4000;
  localparam int SWEEP_WORDS = 4;
  localparam int MAX_SHOWN = 10;

  // DUT SIGNALS
  logic [DATA_W-1:0] enc_data;
  logic [0:0][ECC_CHECK_W-1:0] enc_check;
  logic [DATA_W-1:0] dec_data_in;
  logic [ECC_CHECK_W-1:0] dec_check_in;
  logic [DATA_W-1:0] dec_data;
  logic [ECC_CHECK_W-1:0] dec_syndrome;
  logic dec_ce;
  logic dec_ue;
  logic [ECC_BIT_W-1:0] dec_bit;

  lbo_ecc_enc #(
      .WIDTH  (DATA_W),
      .CHUNK_W(DATA_W)
  ) u_enc (
      .i_data (enc_data),
      .o_check(enc_check)
  );

  lbo_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data    (dec_data_in),
      .i_check   (dec_check_in),
      .o_data    (dec_data),
      .o_syndrome(dec_syndrome),
      .o_ce      (dec_ce),
      .o_ue      (dec_ue),
      .o_bit     (dec_bit)
  );

  // COUNTS
  int errors = 0;
  int words = 0;
  int singles = 0;
  int pairs = 0;
  int syndromes = 0;
  int padding_syndromes = 0;

  function automatic logic [DATA_W-1:0] random_data();
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    return value[DATA_W-1:0];
  endfunction

  function automatic int random_position();
    int position;
    position = $urandom_range(DATA_W + 7);
    return (position < DATA_W) ? position : position - DATA_W + 64;
  endfunction

  task automatic fail(input string text);
    if (errors < MAX_SHOWN) $display("ERROR width %0d: %s", DATA_W, text);
    errors++;
  endtask

  // ENCODE
  task automatic check_encode(input logic [DATA_W-1:0] data);
    ref_column_t expected;
    expected = ref_check(64'(data), DATA_W);
    enc_data = data;
    #1;
    if (enc_check[0] !== expected)
      fail($sformatf("check bits %h of %h, expected %h", enc_check[0], data, expected));
    words++;
  endtask

  // DECODE, EXPECTED VALUES FROM THE REFERENCE
  // The data of a UE chunk is not checked, because the specification leaves it
  // open.
  task automatic check_decode(input logic [DATA_W-1:0] data, input ref_column_t check,
                              input string what);
    ref_decode_t expected;
    expected = ref_decode(64'(data), check, DATA_W);
    dec_data_in = data;
    dec_check_in = check;
    #1;
    if (dec_syndrome !== expected.syndrome)
      fail($sformatf("%s: syndrome %h, expected %h", what, dec_syndrome, expected.syndrome));
    if (dec_ce !== (expected.kind == REF_CE) || dec_ue !== (expected.kind == REF_UE))
      fail($sformatf("%s: ce %b ue %b, expected %s", what, dec_ce, dec_ue, expected.kind.name()));
    if (dec_bit !== ((expected.kind == REF_CE) ? expected.bit_pos : '0))
      fail($sformatf("%s: bit %0d, expected %0d", what, dec_bit, expected.bit_pos));
    if (expected.kind != REF_UE && dec_data !== expected.data[DATA_W-1:0])
      fail($sformatf("%s: data %h, expected %h", what, dec_data, expected.data[DATA_W-1:0]));
  endtask

  function automatic logic [DATA_W-1:0] flip_data(input logic [DATA_W-1:0] data,
                                                  input int position);
    if (position < DATA_W) data[position] = ~data[position];
    return data;
  endfunction

  function automatic ref_column_t flip_check(input ref_column_t check, input int position);
    if (position >= 64) check[position-64] = ~check[position-64];
    return check;
  endfunction

  // SINGLE ERRORS, EVERY STORED POSITION
  task automatic check_singles(input logic [DATA_W-1:0] data);
    ref_column_t check;
    ref_decode_t expected;
    check = ref_check(64'(data), DATA_W);
    for (int position = 0; position < REF_CODE_BITS; position++) begin
      if (!ref_stored(DATA_W, position)) continue;
      expected = ref_decode(64'(flip_data(data, position)), flip_check(check, position), DATA_W);
      if (expected.kind != REF_CE || expected.bit_pos != position
          || expected.data[DATA_W-1:0] != data)
        fail($sformatf("reference does not correct bit %0d", position));
      check_decode(flip_data(data, position), flip_check(check, position), $sformatf(
                   "single bit %0d of %h", position, data));
      singles++;
    end
  endtask

  // DOUBLE ERRORS
  task automatic check_pair(input logic [DATA_W-1:0] data, input int first, input int second);
    ref_column_t check;
    ref_decode_t expected;
    check = flip_check(flip_check(ref_check(64'(data), DATA_W), first), second);
    data = flip_data(flip_data(data, first), second);
    expected = ref_decode(64'(data), check, DATA_W);
    if (expected.kind != REF_UE)
      fail($sformatf("reference misses bits %0d and %0d", first, second));
    check_decode(data, check, $sformatf("bits %0d and %0d", first, second));
    pairs++;
  endtask

  // EVERY SYNDROME
  // Adding a syndrome to the check bits of a clean word gives every decoder
  // outcome, padding columns among them.
  task automatic check_syndromes(input logic [DATA_W-1:0] data);
    ref_column_t check;
    check = ref_check(64'(data), DATA_W);
    for (int syndrome = 0; syndrome < 256; syndrome++) begin
      check_decode(data, check ^ ref_column_t'(syndrome), $sformatf("syndrome %02h", syndrome));
      syndromes++;
    end
    for (int position = DATA_W; position < REF_DATA_BITS; position++) begin
      check_decode(data, check ^ REF_COLUMNS[position], $sformatf("padding bit %0d", position));
      dec_check_in = check ^ REF_COLUMNS[position];
      #1;
      if (!dec_ue || dec_ce) fail($sformatf("padding bit %0d not flagged UE", position));
      padding_syndromes++;
    end
  endtask

  initial begin
    int first;
    int second;
    logic [DATA_W-1:0] data;
    o_done   = 1'b0;
    o_errors = 0;
    void'($urandom(SEED));

    check_encode('0);
    check_encode('1);
    for (int b = 0; b < DATA_W; b++) check_encode(DATA_W'(1) << b);
    for (int w = 0; w < RANDOM_WORDS; w++) begin
      data = random_data();
      check_encode(data);
      check_decode(data, ref_check(64'(data), DATA_W), "clean word");
    end

    check_singles('0);
    check_singles('1);
    for (int w = 0; w < SINGLE_WORDS; w++) check_singles(random_data());

    for (int w = 0; w < PAIR_WORDS; w++) begin
      data = (w == 0) ? '0 : random_data();
      for (first = 0; first < REF_CODE_BITS; first++) begin
        for (second = first + 1; second < REF_CODE_BITS; second++) begin
          if (ref_stored(DATA_W, first) && ref_stored(DATA_W, second))
            check_pair(data, first, second);
        end
      end
    end
    for (int p = 0; p < RANDOM_PAIRS; p++) begin
      first = random_position();
      do second = random_position(); while (second == first);
      check_pair(random_data(), first, second);
    end

    for (int w = 0; w < SWEEP_WORDS; w++) check_syndromes(random_data());

    $display(
        "width %0d: %0d words encoded, %0d single and %0d double errors, %0d syndromes, %0d padding",
        DATA_W, words, singles, pairs, syndromes, padding_syndromes);
    o_errors = errors;
    o_done   = 1'b1;
  end

endmodule
