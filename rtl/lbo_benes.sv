// Pipelined Benes permutation network of 2x2 switches.
module lbo_benes #(
    parameter int PORTS = 32,
    parameter int WIDTH = 8,
    parameter int LATENCY = 3,  // register ranks, the last one drives o_data
    parameter bit MIRROR = 1'b0,  // run the stages last to first
    localparam int LOG = $clog2(PORTS),
    localparam int STAGES = 2 * LOG - 1,
    localparam int SWITCHES = PORTS / 2,
    localparam int SEL_BITS = STAGES * SWITCHES
) (
    input  logic                           i_clk,
    input  logic [SEL_BITS-1:0]            i_sel,
    input  logic [   PORTS-1:0][WIDTH-1:0] i_data,
    output logic [   PORTS-1:0][WIDTH-1:0] o_data
);

  // Position that output pos of stage t feeds in stage t + 1. The first half
  // unshuffles inside blocks that halve at each stage, the second half shuffles
  // them back, as the recursive definition of B(PORTS) gives.
  function automatic int unsigned link(input int unsigned t, input int unsigned pos);
    int unsigned levels;
    int unsigned depth;
    int unsigned size;
    int unsigned half;
    int unsigned base;
    int unsigned offset;
    levels = unsigned'(LOG);
    depth  = (t + 1 < levels) ? t : 2 * levels - 3 - t;
    size   = unsigned'(PORTS) >> depth;
    half   = size >> 1;
    base   = pos & ~(size - 1);
    offset = pos & (size - 1);
    if (t + 1 < levels) return base + (offset & 1) * half + (offset >> 1);
    return base + 2 * (offset & (half - 1)) + (offset >> (levels - 1 - depth));
  endfunction

  // Split per element so that lint does not see one array feeding itself.
  logic [WIDTH-1:0] node[STAGES+1][PORTS]  /* verilator split_var */;

  for (genvar p = 0; p < PORTS; p++) begin : g_in
    assign node[0][p] = i_data[p];
  end

  // STAGES
  for (genvar t = 0; t < STAGES; t++) begin : g_stage
    localparam int SOURCE = MIRROR ? STAGES - 1 - t : t;
    localparam int RANK = t * LATENCY / STAGES;
    localparam bit REG_OUT = (t == STAGES - 1) || ((t + 1) * LATENCY / STAGES != RANK);

    logic [SWITCHES-1:0] sel;
    logic [   WIDTH-1:0] switched [PORTS];
    logic [   WIDTH-1:0] linked   [PORTS];

    // settings delayed by the ranks the data has passed
    if (RANK == 0) begin : g_sel_now
      assign sel = i_sel[SOURCE*SWITCHES+:SWITCHES];
    end else begin : g_sel_late
      logic [RANK-1:0][SWITCHES-1:0] sel_r;
      always_ff @(posedge i_clk) begin
        sel_r[0] <= i_sel[SOURCE*SWITCHES+:SWITCHES];
        for (int d = 1; d < RANK; d++) begin
          sel_r[d] <= sel_r[d-1];
        end
      end
      assign sel = sel_r[RANK-1];
    end

    for (genvar i = 0; i < SWITCHES; i++) begin : g_switch
      assign switched[2*i]   = sel[i] ? node[t][2*i+1] : node[t][2*i];
      assign switched[2*i+1] = sel[i] ? node[t][2*i] : node[t][2*i+1];
    end

    for (genvar p = 0; p < PORTS; p++) begin : g_link
      if (t == STAGES - 1) begin : g_port
        assign linked[p] = switched[p];
      end else begin : g_inner
        assign linked[link(t, p)] = switched[p];
      end
    end

    if (REG_OUT) begin : g_reg
      always_ff @(posedge i_clk) begin
        node[t+1] <= linked;
      end
    end else begin : g_wire
      assign node[t+1] = linked;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_out
    assign o_data[p] = node[STAGES][p];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (PORTS != (1 << LOG) || PORTS < 4) begin : g_bad_ports
    $error("lbo_benes: PORTS must be a power of two of at least 4");
  end
  if (LATENCY < 1 || LATENCY > STAGES) begin : g_bad_latency
    $error("lbo_benes: LATENCY must be 1 to STAGES");
  end
`endif

endmodule
