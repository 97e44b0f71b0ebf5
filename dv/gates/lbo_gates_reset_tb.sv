// Reset from unknown state, checked at the ports of the synthesized block.
module lbo_gates_reset_tb;

  import lbo_pkg::*;

  localparam int CONTROLS = 16;

  // The clock starts high, so the first falling edge is in the middle of reset cycle 1.
  logic clk = 1'b1;
  always #1 clk = ~clk;

  // INPUTS, HELD IDLE
  logic              rst_n = 1'b0;
  logic [TIME_W-1:0] time_base = 64'd1000;

  always @(posedge clk) time_base <= time_base + 64'd1;

  // OUTPUTS
  logic                  syn_tready;
  logic                  cor_tvalid;
  logic [    AXIS_W-1:0] cor_tdata;
  logic [BEAT_IDX_W-1:0] cor_tuser;
  logic                  cor_tlast;
  logic                  ctl_awready;
  logic                  ctl_wready;
  logic                  ctl_bvalid;
  logic [           1:0] ctl_bresp;
  logic                  ctl_arready;
  logic                  ctl_rvalid;
  logic [CTL_DATA_W-1:0] ctl_rdata;
  logic [           1:0] ctl_rresp;
  logic                  tbl_awready;
  logic                  tbl_wready;
  logic                  tbl_bvalid;
  logic [  TBL_ID_W-1:0] tbl_bid;
  logic [           1:0] tbl_bresp;
  logic                  irq;

  // DEVICE UNDER TEST
  lbo_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_time_base  (time_base),
      .i_syn_tvalid (1'b0),
      .o_syn_tready (syn_tready),
      .i_syn_tdata  ('0),
      .i_syn_tuser  ('0),
      .i_syn_tlast  (1'b0),
      .o_cor_tvalid (cor_tvalid),
      .i_cor_tready (1'b1),
      .o_cor_tdata  (cor_tdata),
      .o_cor_tuser  (cor_tuser),
      .o_cor_tlast  (cor_tlast),
      .i_ctl_awvalid(1'b0),
      .o_ctl_awready(ctl_awready),
      .i_ctl_awaddr ('0),
      .i_ctl_wvalid (1'b0),
      .o_ctl_wready (ctl_wready),
      .i_ctl_wdata  ('0),
      .i_ctl_wstrb  ('0),
      .o_ctl_bvalid (ctl_bvalid),
      .i_ctl_bready (1'b1),
      .o_ctl_bresp  (ctl_bresp),
      .i_ctl_arvalid(1'b0),
      .o_ctl_arready(ctl_arready),
      .i_ctl_araddr ('0),
      .o_ctl_rvalid (ctl_rvalid),
      .i_ctl_rready (1'b1),
      .o_ctl_rdata  (ctl_rdata),
      .o_ctl_rresp  (ctl_rresp),
      .i_tbl_awvalid(1'b0),
      .o_tbl_awready(tbl_awready),
      .i_tbl_awid   ('0),
      .i_tbl_awaddr ('0),
      .i_tbl_awlen  ('0),
      .i_tbl_awsize ('0),
      .i_tbl_awburst('0),
      .i_tbl_wvalid (1'b0),
      .o_tbl_wready (tbl_wready),
      .i_tbl_wdata  ('0),
      .i_tbl_wstrb  ('0),
      .i_tbl_wlast  (1'b0),
      .o_tbl_bvalid (tbl_bvalid),
      .i_tbl_bready (1'b1),
      .o_tbl_bid    (tbl_bid),
      .o_tbl_bresp  (tbl_bresp),
      .o_irq        (irq)
  );

  // CONTROL OUTPUTS
  string names[CONTROLS] = '{
      "o_syn_tready",
      "o_cor_tvalid",
      "o_cor_tlast",
      "o_cor_tuser",
      "o_ctl_awready",
      "o_ctl_wready",
      "o_ctl_bvalid",
      "o_ctl_arready",
      "o_ctl_rvalid",
      "o_ctl_bresp",
      "o_ctl_rresp",
      "o_tbl_awready",
      "o_tbl_wready",
      "o_tbl_bvalid",
      "o_tbl_bresp",
      "o_irq"
  };

  function automatic logic [3:0] control(int index);
    case (index)
      0: return 4'(syn_tready);
      1: return 4'(cor_tvalid);
      2: return 4'(cor_tlast);
      3: return cor_tuser;
      4: return 4'(ctl_awready);
      5: return 4'(ctl_wready);
      6: return 4'(ctl_bvalid);
      7: return 4'(ctl_arready);
      8: return 4'(ctl_rvalid);
      9: return 4'(ctl_bresp);
      10: return 4'(ctl_rresp);
      11: return 4'(tbl_awready);
      12: return 4'(tbl_wready);
      13: return 4'(tbl_bvalid);
      14: return 4'(tbl_bresp);
      default: return 4'(irq);
    endcase
  endfunction

  // Readies, valids and the interrupt are low from the second cycle of reset up
  // to the first cycle after it.
  function automatic bit must_be_low(int index);
    return !(index inside {2, 3, 9, 10, 14});
  endfunction

  // Only the first unknown sample of each output is printed.
  bit reported[CONTROLS];

  function automatic int unknown_outputs(string when);
    int count = 0;
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(control(i))) begin
        if (!reported[i]) $display("UNKNOWN %s %s, value %b", names[i], when, control(i));
        reported[i] = 1'b1;
        count++;
      end
    end
    return count;
  endfunction

  function automatic int high_outputs(string when);
    int count = 0;
    for (int i = 0; i < CONTROLS; i++) begin
      if (must_be_low(i) && control(i) !== 4'd0) begin
        $display("NOT LOW %s %s, value %b", names[i], when, control(i));
        count++;
      end
    end
    return count;
  endfunction

  // SEQUENCE
  // Reset cycle k ends with the k-th rising edge, and the outputs are sampled at
  // the falling edge in its middle.
  initial begin
    int reset_cycles;
    int idle_cycles;
    int known_from;
    int not_low;
    int unknown_first;
    int unknown_idle;
    string known_note;

    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 4;
    if (!$value$plusargs("IDLE_CYCLES=%d", idle_cycles)) idle_cycles = 300;
    known_from = 0;
    not_low = 0;

    for (int cycle = 1; cycle <= reset_cycles; cycle++) begin
      @(negedge clk);
      if (known_from == 0) begin
        known_from = cycle;
        for (int i = 0; i < CONTROLS; i++) if ($isunknown(control(i))) known_from = 0;
      end
      if (cycle > 1) not_low += high_outputs($sformatf("in reset cycle %0d", cycle));
    end
    @(posedge clk);
    rst_n <= 1'b1;

    // First cycle after reset
    @(negedge clk);
    unknown_first = unknown_outputs("in the first cycle after reset");
    not_low += high_outputs("in the first cycle after reset");

    // Idle cycles
    unknown_idle = 0;
    for (int cycle = 2; cycle <= idle_cycles + 1; cycle++) begin
      @(negedge clk);
      unknown_idle += unknown_outputs($sformatf("in cycle %0d after reset", cycle));
    end

    $display("CHECK reset_low %s (%0d samples not low)", (not_low == 0) ? "PASS" : "FAIL", not_low);
    if (known_from > 0) known_note = $sformatf("all known from reset cycle %0d", known_from);
    else known_note = "some unknown through reset";
    $display("CHECK first_known %s (%0d outputs unknown, %s)",
             (unknown_first == 0) ? "PASS" : "FAIL", unknown_first, known_note);
    $display("CHECK idle_known %s (%0d unknown samples in %0d cycles)",
             (unknown_idle == 0) ? "PASS" : "FAIL", unknown_idle, idle_cycles);
    if (not_low + unknown_first + unknown_idle > 0) $fatal(1, "reset check failed");
    $finish;
  end

endmodule
