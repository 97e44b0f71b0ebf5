// Unit testbench of the window carry, against the carry rules of the specification.
module tb_lbo_carry;

  import lbo_pkg::*;

  localparam int OPS = 20000;

  logic                            clk = 1'b0;
  logic                            rst_n;
  bank_param_t  [     1:0]         bank_param;
  bank_param5_t [     1:0]         bank_param5;
  logic                            update;
  logic                            update_bank;
  logic         [M_MAX-1:0]        he;
  logic                            void_in;
  logic                            clear;
  logic         [     1:0][M_MAX-1:0] carry;
  logic                            void_out;

  int                              errors = 0;
  int                              updates = 0;
  int                              shifted_out = 0;

  always #1 clk = ~clk;

  lbo_carry u_carry (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bank_param (bank_param),
      .i_bank_param5(bank_param5),
      .i_update     (update),
      .i_update_bank(update_bank),
      .i_he         (he),
      .i_void       (void_in),
      .i_clear      (clear),
      .o_carry      (carry),
      .o_void       (void_out)
  );

  // REFERENCE
  // Row i of the new K is u[i + SH'] for i + SH' < M and 0 otherwise, with
  // u = K xor H e_C and SH' = min(SH, M).
  logic [M_MAX-1:0] ref_carry;
  logic             ref_void;

  function automatic logic [M_MAX-1:0] next_carry(input logic [M_MAX-1:0] carry_in,
                                                  input logic [M_MAX-1:0] he_in, input int m,
                                                  input int sh);
    logic [M_MAX-1:0] u;
    int shift;
    u = carry_in ^ he_in;
    shift = (sh < m) ? sh : m;
    next_carry = '0;
    for (int i = 0; i < M_MAX; i++) begin
      if (i + shift < m) next_carry[i] = u[i+shift];
    end
  endfunction

  function automatic logic [M_MAX-1:0] rows_below(input int m);
    rows_below = '0;
    for (int i = 0; i < M_MAX; i++) rows_below[i] = (i < m);
  endfunction

  function automatic logic [M_MAX-1:0] random_rows();
    for (int w = 0; w < M_MAX; w += 32) random_rows[w+:32] = $urandom();
  endfunction

  task automatic compare(input string where);
    for (int b = 0; b < 2; b++) begin
      if (carry[b] !== (ref_carry & rows_below(int'(bank_param[b].m)))) begin
        errors++;
        if (errors < 10) $display("ERROR %s: carry of bank %0d is %h, expected %h", where, b,
                                  carry[b], ref_carry & rows_below(int'(bank_param[b].m)));
      end
    end
    if (void_out !== ref_void) begin
      errors++;
      if (errors < 10) $display("ERROR %s: void bit is %b, expected %b", where, void_out, ref_void);
    end
  endtask

  // Parameters change only while no update is applied, and the unit sees
  // them a cycle later, as a locked bank would give them.
  task automatic set_bank(input int b);
    int m;
    int sh;
    case ($urandom_range(0, 3))
      0: m = M_MAX;
      1: m = 1;
      default: m = $urandom_range(1, M_MAX);
    endcase
    case ($urandom_range(0, 9))
      0: sh = 0;
      1: sh = m;
      2: sh = M_MAX;
      3: sh = $urandom_range(0, M_MAX);
      default: sh = $urandom_range(0, m - 1);
    endcase
    bank_param[b].m = MCNT_W'(m);
    bank_param5[b].sh = MCNT_W'(sh);
    bank_param5[b].nc = NCNT_W'(N_MAX);
  endtask

  initial begin
    int op;
    int b;

    rst_n = 1'b0;
    bank_param = '0;
    bank_param5 = '0;
    update = 1'b0;
    update_bank = 1'b0;
    he = '0;
    void_in = 1'b0;
    clear = 1'b0;
    set_bank(0);
    set_bank(1);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    ref_carry = '0;
    ref_void = 1'b0;
    @(posedge clk);
    @(negedge clk);
    compare("after reset");

    for (int n = 0; n < OPS; n++) begin
      op = $urandom_range(0, 19);
      b = $urandom_range(0, 1);
      if (op == 0) begin
        set_bank(b);
        @(posedge clk);
      end else if (op == 1) begin
        void_in = 1'b1;
        ref_carry = '0;
        ref_void = 1'b1;
      end else if (op == 2) begin
        clear = 1'b1;
        ref_carry = '0;
        ref_void = 1'b0;
      end else if (op == 3) begin
        rst_n = 1'b0;
        ref_carry = '0;
        ref_void = 1'b0;
      end else if (op < 16) begin
        update = 1'b1;
        update_bank = b[0];
        he = random_rows() & rows_below(int'(bank_param[b].m));
        ref_carry = next_carry(ref_carry, he, int'(bank_param[b].m), int'(bank_param5[b].sh));
        ref_void = 1'b0;
        updates++;
        if ((bank_param5[b].sh >= bank_param[b].m) && (ref_carry == '0)) shifted_out++;
      end
      @(posedge clk);
      @(negedge clk);
      update = 1'b0;
      void_in = 1'b0;
      clear = 1'b0;
      rst_n = 1'b1;
      compare($sformatf("op %0d kind %0d", n, op));
    end

    $display("MEASURE carry updates %0d", updates);
    $display("MEASURE carry shifted_out %0d", shifted_out);
    if (errors == 0 && updates > OPS / 2) $display("TEST carry PASS");
    else begin
      $display("TEST carry FAIL %0d errors", errors);
      $fatal(1, "carry failed");
    end
    $finish;
  end

endmodule
