// AXI4-Lite master with random delays on its valid and ready signals.
class lbo_tb_ctl_master;

  virtual lbo_tb_ctl_if vif;
  semaphore             write_port;
  semaphore             read_port;
  int                   delay_max;  // 0 gives back-to-back transfers
  bit                   aborted;

  function new(virtual lbo_tb_ctl_if vif);
    this.vif   = vif;
    write_port = new(1);
    read_port  = new(1);
  endfunction

  task idle();
    vif.cb.awvalid <= 1'b0;
    vif.cb.awaddr  <= '0;
    vif.cb.wvalid  <= 1'b0;
    vif.cb.wdata   <= '0;
    vif.cb.wstrb   <= '0;
    vif.cb.bready  <= 1'b0;
    vif.cb.arvalid <= 1'b0;
    vif.cb.araddr  <= '0;
    vif.cb.rready  <= 1'b0;
  endtask

  // A reset seen during the pause is reported, so that the transfer stops
  task automatic pause(output bit reset_seen);
    reset_seen = 0;
    if (delay_max > 0)
      repeat ($urandom_range(delay_max)) begin
        @(vif.cb);
        if (!vif.cb.rst_n) reset_seen = 1;
      end
  endtask

  // WRITE
  // The response is 3 when a reset cut the transfer short. A reset in a pause ends the
  // transfer too, because what the block took before it is lost.
  task automatic write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp,
                       input bit no_pause = 0);
    bit cut;
    bit cut_aw;
    bit cut_w;
    write_port.get();
    resp   = 2'd3;
    cut_aw = 0;
    cut_w  = 0;
    fork
      begin
        if (!no_pause) pause(cut_aw);
        if (!cut_aw) begin
          vif.cb.awvalid <= 1'b1;
          vif.cb.awaddr  <= addr;
          @(vif.cb);
          while (!vif.cb.awready && vif.cb.rst_n) @(vif.cb);
          cut_aw = !vif.cb.rst_n;
          vif.cb.awvalid <= 1'b0;
        end
      end
      begin
        if (!no_pause) pause(cut_w);
        if (!cut_w) begin
          vif.cb.wvalid <= 1'b1;
          vif.cb.wdata  <= data;
          vif.cb.wstrb  <= 4'hf;
          @(vif.cb);
          while (!vif.cb.wready && vif.cb.rst_n) @(vif.cb);
          cut_w = !vif.cb.rst_n;
          vif.cb.wvalid <= 1'b0;
        end
      end
    join
    cut = cut_aw || cut_w;
    if (vif.cb.rst_n && !cut) begin
      if (!no_pause) pause(cut);
      if (!cut) begin
        vif.cb.bready <= 1'b1;
        @(vif.cb);
        while (!vif.cb.bvalid && vif.cb.rst_n) @(vif.cb);
        if (vif.cb.rst_n) resp = vif.cb.bresp;
        vif.cb.bready <= 1'b0;
      end
    end
    if (!vif.cb.rst_n || cut) idle();
    write_port.put();
  endtask

  // READ
  task automatic read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      input bit no_pause = 0);
    bit cut;
    read_port.get();
    resp = 2'd3;
    data = '0;
    cut  = 0;
    if (!no_pause) pause(cut);
    if (!cut) begin
      vif.cb.arvalid <= 1'b1;
      vif.cb.araddr  <= addr;
      @(vif.cb);
      while (!vif.cb.arready && vif.cb.rst_n) @(vif.cb);
      cut = !vif.cb.rst_n;
      vif.cb.arvalid <= 1'b0;
    end
    if (vif.cb.rst_n && !cut) begin
      if (!no_pause) pause(cut);
      if (!cut) begin
        vif.cb.rready <= 1'b1;
        @(vif.cb);
        while (!vif.cb.rvalid && vif.cb.rst_n) @(vif.cb);
        if (vif.cb.rst_n) begin
          data = vif.cb.rdata;
          resp = vif.cb.rresp;
        end
        vif.cb.rready <= 1'b0;
      end
    end
    if (!vif.cb.rst_n || cut) idle();
    read_port.put();
  endtask

endclass
