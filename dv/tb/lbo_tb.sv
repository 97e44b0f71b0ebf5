// Top-level testbench of the decoder.
module lbo_tb;

  import lbo_tb_pkg::*;

  // The period is arbitrary because every check counts cycles.
  logic clk = 1'b0;
  always #1 clk = ~clk;

  // INTERFACES
  lbo_tb_sys_if sys (.clk(clk));
  lbo_tb_syn_if syn (
      .clk(clk),
      .rst_n(sys.rst_n),
      .time_base(sys.time_base)
  );
  lbo_tb_cor_if cor (
      .clk(clk),
      .rst_n(sys.rst_n),
      .time_base(sys.time_base)
  );
  lbo_tb_ctl_if ctl (
      .clk(clk),
      .rst_n(sys.rst_n),
      .time_base(sys.time_base)
  );
  lbo_tb_tbl_if tbl (
      .clk(clk),
      .rst_n(sys.rst_n),
      .time_base(sys.time_base)
  );
  lbo_tb_mon_if mon (.clk(clk));

  // DEVICE UNDER TEST
  lbo_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (sys.rst_n),
      .i_time_base  (sys.time_base),
      .i_syn_tvalid (syn.tvalid),
      .o_syn_tready (syn.tready),
      .i_syn_tdata  (syn.tdata),
      .i_syn_tuser  (syn.tuser),
      .i_syn_tlast  (syn.tlast),
      .o_cor_tvalid (cor.tvalid),
      .i_cor_tready (cor.tready),
      .o_cor_tdata  (cor.tdata),
      .o_cor_tuser  (cor.tuser),
      .o_cor_tlast  (cor.tlast),
      .i_ctl_awvalid(ctl.awvalid),
      .o_ctl_awready(ctl.awready),
      .i_ctl_awaddr (ctl.awaddr),
      .i_ctl_wvalid (ctl.wvalid),
      .o_ctl_wready (ctl.wready),
      .i_ctl_wdata  (ctl.wdata),
      .i_ctl_wstrb  (ctl.wstrb),
      .o_ctl_bvalid (ctl.bvalid),
      .i_ctl_bready (ctl.bready),
      .o_ctl_bresp  (ctl.bresp),
      .i_ctl_arvalid(ctl.arvalid),
      .o_ctl_arready(ctl.arready),
      .i_ctl_araddr (ctl.araddr),
      .o_ctl_rvalid (ctl.rvalid),
      .i_ctl_rready (ctl.rready),
      .o_ctl_rdata  (ctl.rdata),
      .o_ctl_rresp  (ctl.rresp),
      .i_tbl_awvalid(tbl.awvalid),
      .o_tbl_awready(tbl.awready),
      .i_tbl_awid   (tbl.awid),
      .i_tbl_awaddr (tbl.awaddr),
      .i_tbl_awlen  (tbl.awlen),
      .i_tbl_awsize (tbl.awsize),
      .i_tbl_awburst(tbl.awburst),
      .i_tbl_wvalid (tbl.wvalid),
      .o_tbl_wready (tbl.wready),
      .i_tbl_wdata  (tbl.wdata),
      .i_tbl_wstrb  (tbl.wstrb),
      .i_tbl_wlast  (tbl.wlast),
      .o_tbl_bvalid (tbl.bvalid),
      .i_tbl_bready (tbl.bready),
      .o_tbl_bid    (tbl.bid),
      .o_tbl_bresp  (tbl.bresp),
      .o_irq        (sys.irq)
  );

  // MONITOR TAPS
  assign mon.rst_n       = sys.rst_n;
  assign mon.time_base   = sys.time_base;
  assign mon.irq         = sys.irq;
  assign mon.syn_tvalid  = syn.tvalid;
  assign mon.syn_tready  = syn.tready;
  assign mon.syn_tdata   = syn.tdata;
  assign mon.syn_tuser   = syn.tuser;
  assign mon.syn_tlast   = syn.tlast;
  assign mon.cor_tvalid  = cor.tvalid;
  assign mon.cor_tready  = cor.tready;
  assign mon.cor_tdata   = cor.tdata;
  assign mon.cor_tuser   = cor.tuser;
  assign mon.cor_tlast   = cor.tlast;
  assign mon.ctl_awvalid = ctl.awvalid;
  assign mon.ctl_awready = ctl.awready;
  assign mon.ctl_awaddr  = ctl.awaddr;
  assign mon.ctl_wvalid  = ctl.wvalid;
  assign mon.ctl_wready  = ctl.wready;
  assign mon.ctl_wdata   = ctl.wdata;
  assign mon.ctl_bvalid  = ctl.bvalid;
  assign mon.ctl_bready  = ctl.bready;
  assign mon.ctl_bresp   = ctl.bresp;
  assign mon.ctl_arvalid = ctl.arvalid;
  assign mon.ctl_arready = ctl.arready;
  assign mon.ctl_rvalid  = ctl.rvalid;
  assign mon.ctl_rready  = ctl.rready;
  assign mon.tbl_awvalid = tbl.awvalid;
  assign mon.tbl_awready = tbl.awready;
  assign mon.tbl_wvalid  = tbl.wvalid;
  assign mon.tbl_wready  = tbl.wready;
  assign mon.tbl_bvalid  = tbl.bvalid;
  assign mon.tbl_bready  = tbl.bready;
  assign mon.tbl_awaddr  = tbl.awaddr;
  assign mon.tbl_awlen   = tbl.awlen;
  assign mon.tbl_awsize  = tbl.awsize;
  assign mon.tbl_awburst = tbl.awburst;
  assign mon.tbl_wstrb   = tbl.wstrb;
  assign mon.tbl_wdata   = tbl.wdata;
  assign mon.tbl_bresp   = tbl.bresp;

  // HANDSHAKES AROUND RESET
  // Bits and entries 0 to 5 are the syndrome stream, control AW, W and AR, and table AW and
  // W. Cycles after reset count from 1.
  logic [5:0] handshake;
  logic [5:0] readies;
  logic       rst_n_prev = 1'b1;
  int         after_reset = 0;

  assign readies = {tbl.wready, tbl.awready, ctl.arready, ctl.wready, ctl.awready, syn.tready};
  assign handshake = readies & {
    tbl.wvalid, tbl.awvalid, ctl.arvalid, ctl.wvalid, ctl.awvalid, syn.tvalid
  };

  always @(posedge clk) begin
    rst_n_prev   <= sys.rst_n;
    if (!sys.rst_n) begin
      after_reset <= 0;
      if (rst_n_prev) sys.reset_take <= handshake;
      sys.first_take <= '{default: 0};
    end else begin
      after_reset <= after_reset + 1;
      for (int p = 0; p < 6; p++)
      if (handshake[p] && sys.first_take[p] == 0) sys.first_take[p] <= after_reset + 1;
    end
  end

  // TEST
  lbo_tb_syn_source syn_source;
  lbo_tb_cor_sink   cor_sink;
  lbo_tb_ctl_master ctl_master;
  lbo_tb_tbl_master tbl_master;
  lbo_tb_scoreboard scoreboard;
  lbo_tb_test       test;

  initial begin
    string test_name;
    string cases_dir;
    int    seed;
    int    limit;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases/small";
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    if (!$value$plusargs("CYCLES=%d", limit)) limit = 400_000;

    // The design's assertions wait for its registered reset, which starts
    // from an arbitrary value in the first cycle and is low from the second.
    $assertoff(0, u_dut);
    sys.rst_n       = 1'b0;
    sys.time_base   = 64'd1000;
    sys.step_armed  = 1'b0;
    cor.tready      = 1'b1;
    sys.reset_take  = '0;
    sys.first_take  = '{default: 0};

    syn_source      = new(syn);
    cor_sink        = new(cor);
    ctl_master      = new(ctl);
    tbl_master      = new(tbl);
    scoreboard      = new(mon);
    test            = new(sys, syn_source, cor_sink, ctl_master, tbl_master, scoreboard);
    test.cases_dir  = cases_dir;

    ctl_master.idle();
    tbl_master.idle();
    fork
      syn_source.run();
      cor_sink.run();
      scoreboard.run();
    join_none

    // Reset, then the test, with an overall cycle limit
    repeat (2) @(sys.cb);
    $asserton(0, u_dut);
    repeat (8) @(sys.cb);
    sys.rst_n <= 1'b1;
    repeat (2) @(sys.cb);
    fork
      test.run(test_name);
      begin
        repeat (limit) @(sys.cb);
        scoreboard.fail($sformatf("test did not end within %0d cycles", limit));
      end
      wait (scoreboard.watchdog_fired);
    join_any
    disable fork;

    if (scoreboard.errors == 0) begin
      $display("TEST %s PASS", test_name);
      $finish;
    end else begin
      $display("TEST %s FAIL %s", test_name, scoreboard.first_error);
      $fatal(1, "%0d errors", scoreboard.errors);
    end
  end

  // ASSERTIONS
  int assert_fails;

  function automatic void assert_failed(string msg);
    assert_fails++;
    $error("%s", msg);
    if (scoreboard != null) scoreboard.fail({"assertion: ", msg});
  endfunction

  // Outputs come from flops, so they go quiet one cycle into reset and stay quiet through the
  // first cycle after it.
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n_prev |-> !syn.tready && !ctl.awready && !ctl.wready && !ctl.arready &&
                    !tbl.awready && !tbl.wready && !cor.tvalid && !ctl.bvalid && !ctl.rvalid &&
                    !tbl.bvalid && !sys.irq)
  else assert_failed("a port is active from the second cycle of reset to the first after it");
  a_syn_ready :
  assert property (@(posedge clk) sys.rst_n && rst_n_prev |-> syn.tready)
  else assert_failed("syndrome TREADY low from the second cycle after reset");
  a_cor_known :
  assert property (@(posedge clk) sys.rst_n |-> !$isunknown(cor.tvalid))
  else assert_failed("correction TVALID unknown");
  a_cor_header_not_last :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    cor.tvalid && cor.tuser == '0 |-> !cor.tlast)
  else assert_failed("TLAST on a correction header");
  a_cor_beats_consecutive :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    cor.tvalid && !cor.tlast |=> cor.tvalid && cor.tuser == $past(
      cor.tuser
  ) + 1'b1)
  else assert_failed("correction beats not on consecutive cycles");
  a_ctl_b_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    ctl.bvalid && !ctl.bready |=> ctl.bvalid && $stable(
      ctl.bresp
  ))
  else assert_failed("control write response dropped before its handshake");
  a_ctl_r_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    ctl.rvalid && !ctl.rready |=> ctl.rvalid && $stable(
      ctl.rdata
  ))
  else assert_failed("control read data dropped before its handshake");
  a_tbl_b_stable :
  assert property (@(posedge clk) disable iff (!sys.rst_n)
    tbl.bvalid && !tbl.bready |=> tbl.bvalid && $stable(
      tbl.bresp
  ) && $stable(
      tbl.bid
  ))
  else assert_failed("table write response dropped before its handshake");
  a_irq_known :
  assert property (@(posedge clk) sys.rst_n |-> !$isunknown(sys.irq))
  else assert_failed("interrupt unknown");

endmodule
