// One-port RAM: flops up to 4,096 bits, ASAP7 fakeram macros above.
module lbo_ram_1p #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 256,
    parameter  bit HOLD   = 1'b1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // MACRO SELECTION
  // A word that overhangs its last full slice by at most NARROW_W bits (check
  // bits, mostly) keeps the overhang apart instead of padding a whole slice.
  // The overhang goes into fakeram7_256x32 above 1,024 bits, because a larger
  // flop array with its read multiplexer takes more area than the macro and
  // loads the read request, which the schedule repeats in every sub-RAM.
  localparam int FLOP_BITS_MAX = 4096;
  localparam int REST_FLOP_BITS_MAX = 1024;
  localparam int NARROW_W = 32;
  localparam int NARROW_DEPTH = 256;
  localparam bit USE_FLOPS = DEPTH * WIDTH <= FLOP_BITS_MAX;
  localparam int MACRO_DEPTH = (WIDTH <= NARROW_W) ? NARROW_DEPTH
                             : (DEPTH <= 64) ? 64 : (WIDTH <= 64 + NARROW_W) ? 128 : 256;
  localparam int MACRO_WIDTH = (WIDTH <= NARROW_W) ? NARROW_W
                             : (DEPTH <= 64) ? 256 : (WIDTH <= 64 + NARROW_W) ? 64 : 256;
  localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int OVERHANG = WIDTH % MACRO_WIDTH;
  localparam bit SPLIT = (WIDTH > MACRO_WIDTH) && (OVERHANG != 0) && (OVERHANG <= NARROW_W);
  localparam int REST_W = SPLIT ? OVERHANG : 0;
  localparam int MAIN_W = WIDTH - REST_W;
  localparam bit REST_FLOPS = DEPTH * REST_W <= REST_FLOP_BITS_MAX;
  localparam int STACKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int SLICES = (MAIN_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int STACK_W = (STACKS > 1) ? $clog2(STACKS) : 1;
  localparam int PAD_W = SLICES * MACRO_WIDTH;
  localparam logic [ADDR_W-1:0] ADDR_LAST = ADDR_W'(DEPTH - 1);

  if (USE_FLOPS) begin : g_flops

    // FLOP ARRAY
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_ce && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_ce && !i_we) begin
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros

    // ADDRESS SPLIT
    logic [MACRO_ADDR_W-1:0]            macro_addr;
    logic [     STACK_W-1:0]            stack;
    logic [       PAD_W-1:0]            wdata_pad;
    logic [      STACKS-1:0]            stack_ce;
    logic [      STACKS-1:0][PAD_W-1:0] stack_rdata;
    logic [      MAIN_W-1:0]            main_rdata;
    logic [       WIDTH-1:0]            read_data;

    if (DEPTH > MACRO_DEPTH) begin : g_stack_addr
      assign macro_addr = i_addr[MACRO_ADDR_W-1:0];
      assign stack = STACK_W'(i_addr[ADDR_W-1:MACRO_ADDR_W]);
    end else begin : g_flat_addr
      assign macro_addr = MACRO_ADDR_W'(i_addr);
      assign stack = '0;
    end

    assign wdata_pad = PAD_W'(i_wdata[MAIN_W-1:0]);

    for (genvar s = 0; s < STACKS; s++) begin : g_stack
      assign stack_ce[s] = i_ce && (stack == s[STACK_W-1:0]);

      for (genvar w = 0; w < SLICES; w++) begin : g_slice
        if (MACRO_WIDTH == NARROW_W) begin : g_256x32
          fakeram7_256x32 u_macro (
              .rd_out (stack_rdata[s][w*MACRO_WIDTH+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
              .clk    (i_clk),
              .ce_in  (stack_ce[s])
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .rd_out (stack_rdata[s][w*MACRO_WIDTH+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
              .clk    (i_clk),
              .ce_in  (stack_ce[s])
          );
        end else if (MACRO_DEPTH == 128) begin : g_128x64
          fakeram7_128x64 u_macro (
              .rd_out (stack_rdata[s][w*MACRO_WIDTH+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
              .clk    (i_clk),
              .ce_in  (stack_ce[s])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .rd_out (stack_rdata[s][w*MACRO_WIDTH+:MACRO_WIDTH]),
              .addr_in(macro_addr),
              .we_in  (i_we),
              .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
              .clk    (i_clk),
              .ce_in  (stack_ce[s])
          );
        end
      end
    end

    if (STACKS > 1) begin : g_stack_mux
      logic [STACK_W-1:0] read_stack_r;

      always_ff @(posedge i_clk) begin
        if (i_ce && !i_we) begin
          read_stack_r <= stack;
        end
      end

      assign main_rdata = stack_rdata[read_stack_r][MAIN_W-1:0];
    end else begin : g_one_stack
      assign main_rdata = stack_rdata[0][MAIN_W-1:0];
    end

    // OVERHANG
    if (!SPLIT) begin : g_no_rest
      assign read_data = main_rdata;
    end else if (REST_FLOPS) begin : g_rest_flops
      logic [REST_W-1:0] rest_mem     [DEPTH];
      logic [REST_W-1:0] rest_rdata_r;

      always_ff @(posedge i_clk) begin
        if (i_ce && i_we) begin
          rest_mem[i_addr] <= i_wdata[WIDTH-1:MAIN_W];
        end
        if (i_ce && !i_we) begin
          rest_rdata_r <= rest_mem[i_addr];
        end
      end

      assign read_data = {rest_rdata_r, main_rdata};
    end else begin : g_rest_macros
      localparam int REST_STACKS = (DEPTH + NARROW_DEPTH - 1) / NARROW_DEPTH;
      localparam int REST_STACK_W = (REST_STACKS > 1) ? $clog2(REST_STACKS) : 1;
      localparam int NARROW_ADDR_W = $clog2(NARROW_DEPTH);

      logic [NARROW_ADDR_W-1:0]               rest_addr;
      logic [ REST_STACK_W-1:0]               rest_stack;
      logic [  REST_STACKS-1:0][NARROW_W-1:0] rest_rdata;

      if (DEPTH > NARROW_DEPTH) begin : g_rest_stack_addr
        assign rest_addr  = i_addr[NARROW_ADDR_W-1:0];
        assign rest_stack = REST_STACK_W'(i_addr[ADDR_W-1:NARROW_ADDR_W]);
      end else begin : g_rest_flat_addr
        assign rest_addr  = NARROW_ADDR_W'(i_addr);
        assign rest_stack = '0;
      end

      for (genvar s = 0; s < REST_STACKS; s++) begin : g_rest_stack
        fakeram7_256x32 u_macro (
            .rd_out (rest_rdata[s]),
            .addr_in(rest_addr),
            .we_in  (i_we),
            .wd_in  (NARROW_W'(i_wdata[WIDTH-1:MAIN_W])),
            .clk    (i_clk),
            .ce_in  (i_ce && (rest_stack == s[REST_STACK_W-1:0]))
        );
      end

      if (REST_STACKS > 1) begin : g_rest_stack_mux
        logic [REST_STACK_W-1:0] rest_stack_r;

        always_ff @(posedge i_clk) begin
          if (i_ce && !i_we) begin
            rest_stack_r <= rest_stack;
          end
        end

        assign read_data = {rest_rdata[rest_stack_r][REST_W-1:0], main_rdata};
      end else begin : g_rest_one_stack
        assign read_data = {rest_rdata[0][REST_W-1:0], main_rdata};
      end
    end

    // READ HOLD
    // The macro output is only defined in the cycle after a read. With HOLD
    // the wrapper keeps the last read word itself, and without it the user
    // must take the word in that cycle. read_r has no reset because it is
    // rewritten from i_ce every cycle.
    if (HOLD) begin : g_hold
      logic             read_r;
      logic [WIDTH-1:0] hold_r;

      always_ff @(posedge i_clk) begin
        read_r <= i_ce && !i_we;
        hold_r <= o_rdata;
      end

      assign o_rdata = read_r ? read_data : hold_r;
    end else begin : g_no_hold
      assign o_rdata = read_data;
    end

  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DEPTH < 2 ** ADDR_W) begin : g_addr_check
    a_addr_range :
    assert property (@(posedge i_clk) i_ce |-> (i_addr <= ADDR_LAST))
    else $error("RAM address out of range");
  end
`endif

endmodule
