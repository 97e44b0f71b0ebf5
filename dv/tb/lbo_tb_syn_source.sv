// AXI4-Stream syndrome source.
class lbo_tb_syn_source;

  virtual lbo_tb_syn_if       vif;
  mailbox #(lbo_tb_frame)     queue;
  int                         pending;

  function new(virtual lbo_tb_syn_if vif);
    this.vif = vif;
    queue    = new();
  endfunction

  task idle();
    vif.cb.tvalid <= 1'b0;
    vif.cb.tlast  <= 1'b0;
    vif.cb.tdata  <= '0;
    vif.cb.tuser  <= '0;
  endtask

  function void send(lbo_tb_frame frame);
    pending++;
    void'(queue.try_put(frame));
  endfunction

  task run();
    lbo_tb_frame frame;
    idle();
    forever begin
      queue.get(frame);
      drive(frame);
      pending--;
    end
  endtask

  // One beat; returns 0 when a reset ended it.
  task automatic beat(logic [63:0] data, logic [lbo_pkg::SYN_USER_W-1:0] user, logic last,
                      output bit ok);
    vif.cb.tvalid <= 1'b1;
    vif.cb.tdata  <= data;
    vif.cb.tuser  <= user;
    vif.cb.tlast  <= last;
    @(vif.cb);
    while (!vif.cb.tready && vif.cb.rst_n) @(vif.cb);
    ok = vif.cb.rst_n && vif.cb.tready;
  endtask

  task automatic drive(lbo_tb_frame frame);
    int          total;
    int          last_at;
    bit          ok;
    logic [63:0] data;

    repeat (frame.gap) @(vif.cb);
    if (!frame.at_once) while (!vif.cb.rst_n) @(vif.cb);

    // Beats after the header, and the one that carries TLAST
    total   = frame.beats + frame.map_beats;
    last_at = total;
    case (frame.fault)
      lbo_tb_frame::TLAST_ON_HEADER: begin
        total   = 0;
        last_at = 0;
      end
      lbo_tb_frame::TLAST_EARLY: begin
        total   = (last_at > 1) ? last_at - 1 : 0;
        last_at = total;
      end
      lbo_tb_frame::TLAST_MISSING: begin
        total   = last_at + 1;
        last_at = total;
      end
      default: ;
    endcase

    // Header
    if (!frame.capture_fixed) frame.capture = vif.cb.time_base + 1 - longint'(frame.lag);
    beat(frame.capture, frame.header_user(), last_at == 0, ok);
    frame.t_header = vif.cb.time_base;
    if (!ok) begin
      abort(frame);
      return;
    end

    // Syndrome beats, then the erasure map
    for (int b = 1; b <= total; b++) begin
      if (frame.beat_gap_max > 0) begin
        int wait_cycles;
        wait_cycles = $urandom_range(frame.beat_gap_max);
        if (wait_cycles > 0) begin
          idle();
          repeat (wait_cycles) @(vif.cb);
        end
      end
      if (b > frame.beats && b <= frame.beats + frame.map_beats)
        data = frame.erase_map[64*(b-frame.beats-1)+:64];
      else if (frame.soft_frame)
        data = (b <= 32) ? frame.soft_values[64*(b-1)+:64] : {$urandom(), $urandom()};
      else data = (b <= 4) ? frame.syndrome[64*(b-1)+:64] : $urandom();
      beat(data, lbo_pkg::SYN_USER_W'($urandom()), b == last_at, ok);
      if (!ok) begin
        abort(frame);
        return;
      end
    end
    frame.t_last = vif.cb.time_base;
    frame.sent   = 1'b1;
    idle();
  endtask

  task abort(lbo_tb_frame frame);
    frame.aborted = 1'b1;
    frame.sent    = 1'b1;
    idle();
  endtask

endclass
