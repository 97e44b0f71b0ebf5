// Reference (72,64) Hsiao code of the testbench and the formal harness.
package lbo_ecc_ref_pkg;

  localparam int REF_DATA_BITS = 64;
  localparam int REF_CHECK_BITS = 8;
  localparam int REF_CODE_BITS = 72;

  typedef logic [REF_CHECK_BITS-1:0] ref_column_t;

  typedef enum logic [1:0] {
    REF_CLEAN,
    REF_CE,
    REF_UE
  } ref_kind_e;

  typedef struct packed {
    ref_kind_e                 kind;
    logic [6:0]                bit_pos;   // codeword bit of a CE, else 0
    logic [REF_CHECK_BITS-1:0] syndrome;
    logic [REF_DATA_BITS-1:0]  data;      // corrected for a CE
  } ref_decode_t;

  // PARITY-CHECK COLUMNS
  // Counted up from 1 rather than listed, so the table stays independent of
  // the constant in the RTL package.
  function automatic ref_column_t [REF_CODE_BITS-1:0] ref_build_columns();
    int weight3 = 0;
    int weight5 = 0;
    ref_build_columns = '0;
    for (int value = 1; value < 256; value++) begin
      int ones = 0;
      for (int b = 0; b < REF_CHECK_BITS; b++) ones += (value >> b) & 1;
      if (ones == 3) begin
        ref_build_columns[weight3] = ref_column_t'(value);
        weight3++;
      end else if (ones == 5 && weight5 < 8) begin
        ref_build_columns[56+weight5] = ref_column_t'(value);
        weight5++;
      end
    end
    for (int b = 0; b < REF_CHECK_BITS; b++) ref_build_columns[64+b] = ref_column_t'(1 << b);
  endfunction

  localparam ref_column_t [REF_CODE_BITS-1:0] REF_COLUMNS = ref_build_columns();

  // STORED BITS OF A CHUNK
  function automatic logic ref_stored(input int width, input int position);
    return (position >= 0 && position < width) || (position >= 64 && position < REF_CODE_BITS);
  endfunction

  // ENCODER
  function automatic ref_column_t ref_check(input logic [REF_DATA_BITS-1:0] data, input int width);
    ref_check = '0;
    for (int b = 0; b < width; b++) if (data[b]) ref_check ^= REF_COLUMNS[b];
  endfunction

  // DECODER
  function automatic ref_decode_t ref_decode(input logic [REF_DATA_BITS-1:0] data,
                                             input ref_column_t check, input int width);
    ref_decode.syndrome = ref_check(data, width) ^ check;
    ref_decode.data = data;
    ref_decode.bit_pos = '0;
    ref_decode.kind = (ref_decode.syndrome == '0) ? REF_CLEAN : REF_UE;
    for (int position = 0; position < REF_CODE_BITS; position++) begin
      if (ref_decode.syndrome != '0 && ref_stored(
              width, position
          ) && REF_COLUMNS[position] == ref_decode.syndrome) begin
        ref_decode.kind = REF_CE;
        ref_decode.bit_pos = 7'(position);
        if (position < width) ref_decode.data[position] = ~data[position];
      end
    end
  endfunction

endpackage
