// Masked sum of per-row cost deltas, pipelined over a fixed latency.
module lbo_cs_eval
  import lbo_pkg::*;
#(
    parameter  int LATENCY = 4,
    localparam int LEVELS  = $clog2(M_MAX),
    localparam int SUM_W   = DELTA_W + LEVELS
) (
    input  logic                                 i_clk,
    input  logic        [M_MAX-1:0]              i_mask,
    input  logic        [M_MAX-1:0][DELTA_W-1:0] i_delta,
    output logic signed [SUM_W-1:0]              o_sum
);

  // Registers sit after every second adder level and after the last one, and
  // the remaining latency is padded at the output so that every build keeps
  // the same timing.
  function automatic bit level_registered(input int level);
    return (level % 2 == 0) || (level == LEVELS);
  endfunction

  function automatic int registers_up_to(input int level);
    int count;
    count = 0;
    for (int l = 1; l <= level; l++) begin
      if (level_registered(l)) count++;
    end
    return count;
  endfunction

  localparam int TREE_REGS = registers_up_to(LEVELS);
  localparam int PAD_REGS = LATENCY - TREE_REGS;

  // ADDER TREE
  // Level 0 holds the masked terms and level l the M_MAX >> l sums of pairs
  // of level l - 1. Each level is its own array, because one array across the
  // levels mixes registered and combinational nodes and reads to simulators
  // as a combinational loop.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int WIDTH = M_MAX >> l;
    logic signed [SUM_W-1:0] node[WIDTH];

    if (l == 0) begin : g_terms
      for (genvar r = 0; r < M_MAX; r++) begin : g_term
        assign node[r] = i_mask[r] ? SUM_W'(signed'(i_delta[r])) : '0;
      end
    end else begin : g_sums
      for (genvar k = 0; k < WIDTH; k++) begin : g_node
        logic signed [SUM_W-1:0] sum;
        assign sum = g_level[l-1].node[2*k] + g_level[l-1].node[2*k+1];
        if (level_registered(l)) begin : g_reg
          logic signed [SUM_W-1:0] sum_r;
          always_ff @(posedge i_clk) begin
            sum_r <= sum;
          end
          assign node[k] = sum_r;
        end else begin : g_comb
          assign node[k] = sum;
        end
      end
    end
  end

  // OUTPUT PADDING
  if (PAD_REGS > 0) begin : g_pad
    logic signed [SUM_W-1:0] pad_r[PAD_REGS];
    always_ff @(posedge i_clk) begin
      pad_r[0] <= g_level[LEVELS].node[0];
      for (int p = 1; p < PAD_REGS; p++) begin
        pad_r[p] <= pad_r[p-1];
      end
    end
    assign o_sum = pad_r[PAD_REGS-1];
  end else begin : g_no_pad
    assign o_sum = g_level[LEVELS].node[0];
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    a_latency_fits :
    assert (PAD_REGS >= 0)
    else $error("adder tree needs %0d registers, latency is %0d", TREE_REGS, LATENCY);
  end
`endif

endmodule
