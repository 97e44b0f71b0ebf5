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
    idle_write();
    idle_read();
  endtask

  // A write and a read can be in flight together, so each quiets its own channels
  task idle_write();
    vif.cb.awvalid <= 1'b0;
    vif.cb.awaddr  <= '0;
    vif.cb.wvalid  <= 1'b0;
    vif.cb.wdata   <= '0;
    vif.cb.wstrb   <= '0;
    vif.cb.bready  <= 1'b0;
  endtask

  task idle_read();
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
  // transfer too, because what the block took before it is lost. AW and W run in one
  // process, each after its own pause, so that a reset seen on either channel stops both.
  task automatic write(logic [11:0] addr, logic [31:0] data, output logic [1:0] resp,
                       input bit no_pause = 0);
    int aw_wait;
    int w_wait;
    bit aw_done;
    bit w_done;
    bit cut;
    write_port.get();
    resp    = 2'd3;
    cut     = 0;
    aw_done = 0;
    w_done  = 0;
    aw_wait = (no_pause || delay_max == 0) ? 0 : $urandom_range(delay_max);
    w_wait  = (no_pause || delay_max == 0) ? 0 : $urandom_range(delay_max);
    while (!(aw_done && w_done) && !cut) begin
      if (aw_wait == 0 && !aw_done) begin
        vif.cb.awvalid <= 1'b1;
        vif.cb.awaddr  <= addr;
      end
      if (w_wait == 0 && !w_done) begin
        vif.cb.wvalid <= 1'b1;
        vif.cb.wdata  <= data;
        vif.cb.wstrb  <= 4'hf;
      end
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        cut = 1;
      end else begin
        if (aw_wait == 0 && !aw_done && vif.cb.awready) begin
          aw_done = 1;
          vif.cb.awvalid <= 1'b0;
        end
        if (w_wait == 0 && !w_done && vif.cb.wready) begin
          w_done = 1;
          vif.cb.wvalid <= 1'b0;
        end
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
    end
    if (!cut) begin
      if (!no_pause) pause(cut);
      if (!cut) begin
        vif.cb.bready <= 1'b1;
        @(vif.cb);
        while (!vif.cb.bvalid && vif.cb.rst_n) @(vif.cb);
        if (vif.cb.rst_n) resp = vif.cb.bresp;
        vif.cb.bready <= 1'b0;
      end
    end
    if (!vif.cb.rst_n || cut) idle_write();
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
    if (!vif.cb.rst_n || cut) idle_read();
    read_port.put();
  endtask

endclass
