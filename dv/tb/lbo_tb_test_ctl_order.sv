  // AXI4-LITE WRITE ORDER
  // One write with AW and W offered in a fixed order. A positive lead puts W that many
  // cycles ahead of AW, a negative one puts AW ahead of W. The write fails when a
  // channel or the response does not arrive within 64 cycles.
  task automatic ctl_write_skewed(logic [11:0] addr, logic [31:0] data, int w_lead,
                                  output logic [1:0] resp, output bit timed_out);
    int aw_wait;
    int w_wait;
    bit aw_done;
    bit w_done;
    int waited;
    int limit = 64;
    ctl.write_port.get();
    aw_wait   = (w_lead > 0) ? w_lead : 0;
    w_wait    = (w_lead < 0) ? -w_lead : 0;
    aw_done   = 0;
    w_done    = 0;
    waited    = 0;
    resp      = 2'd3;
    timed_out = 0;

    while (!(aw_done && w_done) && waited < limit) begin
      if (aw_wait == 0 && !aw_done) begin
        ctl.vif.cb.awvalid <= 1'b1;
        ctl.vif.cb.awaddr  <= addr;
      end
      if (w_wait == 0 && !w_done) begin
        ctl.vif.cb.wvalid <= 1'b1;
        ctl.vif.cb.wdata  <= data;
        ctl.vif.cb.wstrb  <= 4'hf;
      end
      @(ctl.vif.cb);
      if (aw_wait == 0 && !aw_done && ctl.vif.cb.awready) begin
        aw_done = 1;
        ctl.vif.cb.awvalid <= 1'b0;
      end
      if (w_wait == 0 && !w_done && ctl.vif.cb.wready) begin
        w_done = 1;
        ctl.vif.cb.wvalid <= 1'b0;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      waited++;
    end

    ctl.vif.cb.bready <= 1'b1;
    if (aw_done && w_done) begin
      @(ctl.vif.cb);
      while (!ctl.vif.cb.bvalid && waited < limit) begin
        @(ctl.vif.cb);
        waited++;
      end
    end
    if (aw_done && w_done && ctl.vif.cb.bvalid) resp = ctl.vif.cb.bresp;
    else timed_out = 1;
    ctl.idle_write();
    ctl.write_port.put();
  endtask

  // Every order of AW and W must complete the write, and the register must read back
  // the written word.
  task test_ctl_write_order();
    int          leads    [5] = '{3, 1, 0, -1, -3};
    logic [31:0] patterns [5] = '{32'h1234_5678, 32'h8765_4321, 32'hA5A5_5A5A, 32'h0F0F_F0F0, 32'h0};
    logic [ 1:0] resp;
    bit          timed_out;

    foreach (leads[k]) begin
      ctl_write_skewed(REG_SWITCH_LO, patterns[k], leads[k], resp, timed_out);
      if (timed_out) begin
        sb.fail($sformatf("write with W %0d cycles ahead of AW did not complete", leads[k]));
        return;
      end
      if (resp != OKAY)
        sb.fail($sformatf("write with W %0d cycles ahead of AW: BRESP %0d", leads[k], resp));
      expect_reg(REG_SWITCH_LO, patterns[k]);
      cycles(2);
    end
  endtask
