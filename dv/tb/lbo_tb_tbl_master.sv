// AXI4 write master for the table port, with random gaps and response delays.
class lbo_tb_tbl_master;

  virtual lbo_tb_tbl_if vif;
  semaphore             port;
  int                   delay_max;
  int                   beat_gap_max;
  int                   burst_units_max = 64;
  int unsigned          next_id;
  bit                   reset_cut;  // a reset ended the last burst

  function new(virtual lbo_tb_tbl_if vif);
    this.vif = vif;
    port     = new(1);
  endfunction

  task idle();
    vif.cb.awvalid <= 1'b0;
    vif.cb.awid    <= '0;
    vif.cb.awaddr  <= '0;
    vif.cb.awlen   <= '0;
    vif.cb.awsize  <= '0;
    vif.cb.awburst <= '0;
    vif.cb.wvalid  <= 1'b0;
    vif.cb.wdata   <= '0;
    vif.cb.wstrb   <= '0;
    vif.cb.wlast   <= 1'b0;
    vif.cb.bready  <= 1'b0;
  endtask

  // A reset seen during the pause cuts the burst short
  task pause(int limit);
    if (limit > 0)
      repeat ($urandom_range(limit)) begin
        @(vif.cb);
        if (!vif.cb.rst_n) reset_cut = 1;
      end
  endtask

  // ONE BURST
  // Returns BRESP, or 3 when a reset cut it short or BID came back wrong.
  task automatic burst(logic [19:0] addr, bit [63:0] words[$], output logic [1:0] resp,
                       input logic [1:0] kind = 2'd1, input logic [2:0] size = 3'd3,
                       input int bad_strb_beat = -1);
    logic [3:0] id;
    port.get();
    resp      = 2'd3;
    reset_cut = 0;
    id        = 4'(next_id++);
    fork
      begin
        pause(delay_max);
        if (!reset_cut) begin
          vif.cb.awvalid <= 1'b1;
          vif.cb.awid    <= id;
          vif.cb.awaddr  <= addr;
          vif.cb.awlen   <= 8'(words.size() - 1);
          vif.cb.awsize  <= size;
          vif.cb.awburst <= kind;
          @(vif.cb);
          while (!vif.cb.awready && vif.cb.rst_n) @(vif.cb);
          if (!vif.cb.rst_n) reset_cut = 1;
          vif.cb.awvalid <= 1'b0;
        end
      end
      begin
        foreach (words[b]) begin
          if (reset_cut) break;
          if (beat_gap_max > 0) begin
            vif.cb.wvalid <= 1'b0;
            pause(beat_gap_max);
            if (reset_cut) break;
          end
          vif.cb.wvalid <= 1'b1;
          vif.cb.wdata  <= words[b];
          vif.cb.wstrb  <= (b == bad_strb_beat) ? 8'h0f : 8'hff;
          vif.cb.wlast  <= (b == words.size() - 1);
          @(vif.cb);
          while (!vif.cb.wready && vif.cb.rst_n) @(vif.cb);
          if (!vif.cb.rst_n) reset_cut = 1;
        end
        vif.cb.wvalid <= 1'b0;
        vif.cb.wlast  <= 1'b0;
      end
    join
    if (vif.cb.rst_n && !reset_cut) begin
      pause(delay_max);
      if (!reset_cut) begin
        vif.cb.bready <= 1'b1;
        @(vif.cb);
        while (!vif.cb.bvalid && vif.cb.rst_n) @(vif.cb);
        if (vif.cb.rst_n) resp = (vif.cb.bid == id) ? vif.cb.bresp : 2'd3;
        vif.cb.bready <= 1'b0;
      end
    end
    if (!vif.cb.rst_n || reset_cut) begin
      reset_cut = 1;
      idle();
    end
    port.put();
  endtask

  // WHOLE CASE INTO ONE BANK
  // Bursts cover a random number of whole units and stay inside one 4 KiB page, which also keeps
  // them inside one table.
  task automatic load(lbo_tb_case code, int bank, output int errors);
    int k;
    errors = 0;
    k      = 0;
    while (k < code.tbl_offset.size()) begin
      int unsigned        base;
      int unsigned        unit;
      int                 unit_count;
      bit          [63:0] words      [$];
      logic        [ 1:0] resp;
      base = table_base(code.tbl_offset[k]);
      unit = table_unit(base);
      unit_count = $urandom_range(1, burst_units_max);
      if (unit_count * unit > 256) unit_count = 256 / unit;
      words.delete();
      words.push_back(code.tbl_word[k]);
      while (words.size() < unit_count * unit && k + words.size() < code.tbl_offset.size() &&
             code.tbl_offset[k+words.size()] == code.tbl_offset[k] + 8 * words.size() &&
             code.tbl_offset[k+words.size()] / 4096 == code.tbl_offset[k] / 4096 &&
             table_base(code.tbl_offset[k+words.size()]) == base)
      words.push_back(code.tbl_word[k+words.size()]);
      burst(table_addr(bank, code.tbl_offset[k]), words, resp);
      if (reset_cut) break;
      if (resp != 2'd0) begin
        $display("TABLE bank %0d offset %h: BRESP %0d", bank, code.tbl_offset[k], resp);
        errors++;
      end
      k += words.size();
    end
  endtask

endclass
