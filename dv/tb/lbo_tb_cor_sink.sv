// AXI4-Stream correction sink. TREADY is high unless a test lowers it.
class lbo_tb_cor_sink;

  virtual lbo_tb_cor_if vif;
  bit                   low_at[longint unsigned];  // time base values with TREADY low

  function new(virtual lbo_tb_cor_if vif);
    this.vif = vif;
  endfunction

  function void drop_at(longint unsigned t);
    low_at[t] = 1'b1;
  endfunction

  task run();
    vif.cb.tready <= 1'b1;
    forever begin
      longint unsigned next;
      @(vif.cb);
      next = vif.cb.time_base + 1;
      vif.cb.tready <= !low_at.exists(next);
    end
  endtask

endclass
