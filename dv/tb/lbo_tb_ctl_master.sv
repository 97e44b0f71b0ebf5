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

  task pause();
    if (delay_max > 0) repeat ($urandom_range(delay_max)) @(vif.cb);
  endtask

  // WRITE
  // The response is 3 when a reset cut the transfer short.
  task automatic write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp,
                       input bit no_pause = 0);
    write_port.get();
    resp = 2'd3;
    fork
      begin
        if (!no_pause) pause();
        vif.cb.awvalid <= 1'b1;
        vif.cb.awaddr  <= addr;
        @(vif.cb);
        while (!vif.cb.awready && vif.cb.rst_n) @(vif.cb);
        vif.cb.awvalid <= 1'b0;
      end
      begin
        if (!no_pause) pause();
        vif.cb.wvalid <= 1'b1;
        vif.cb.wdata  <= data;
        vif.cb.wstrb  <= 4'hf;
        @(vif.cb);
        while (!vif.cb.wready && vif.cb.rst_n) @(vif.cb);
        vif.cb.wvalid <= 1'b0;
      end
    join
    if (vif.cb.rst_n) begin
      if (!no_pause) pause();
      vif.cb.bready <= 1'b1;
      @(vif.cb);
      while (!vif.cb.bvalid && vif.cb.rst_n) @(vif.cb);
      if (vif.cb.rst_n) resp = vif.cb.bresp;
      vif.cb.bready <= 1'b0;
    end
    if (!vif.cb.rst_n) idle();
    write_port.put();
  endtask

  // READ
  task automatic read(logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      input bit no_pause = 0);
    read_port.get();
    resp = 2'd3;
    data = '0;
    if (!no_pause) pause();
    vif.cb.arvalid <= 1'b1;
    vif.cb.araddr  <= addr;
    @(vif.cb);
    while (!vif.cb.arready && vif.cb.rst_n) @(vif.cb);
    vif.cb.arvalid <= 1'b0;
    if (vif.cb.rst_n) begin
      if (!no_pause) pause();
      vif.cb.rready <= 1'b1;
      @(vif.cb);
      while (!vif.cb.rvalid && vif.cb.rst_n) @(vif.cb);
      if (vif.cb.rst_n) begin
        data = vif.cb.rdata;
        resp = vif.cb.rresp;
      end
      vif.cb.rready <= 1'b0;
    end
    if (!vif.cb.rst_n) idle();
    read_port.put();
  endtask

endclass
