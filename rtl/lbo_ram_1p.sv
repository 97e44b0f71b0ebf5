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
  localparam int OVERHANG = WIDTH % MACRO_WIDTH;
  localparam bit SPLIT = (WIDTH > MACRO_WIDTH) && (OVERHANG != 0) && (OVERHANG <= NARROW_W);
  localparam int REST_W = SPLIT ? OVERHANG : 0;
  localparam int MAIN_W = WIDTH - REST_W;
  localparam bit REST_FLOPS = DEPTH * REST_W <= REST_FLOP_BITS_MAX;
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

    // MACRO PARTS
    // Part 0 holds the full slices and part 1 an overhang that is too large
    // for flops. Each part stacks its macros in depth.
    localparam int PARTS = (SPLIT && !REST_FLOPS) ? 2 : 1;

    logic [WIDTH-1:0] read_data;

    for (genvar p = 0; p < PARTS; p++) begin : g_part
      localparam int LSB = (p == 0) ? 0 : MAIN_W;
      localparam int PART_W = (p == 0) ? MAIN_W : REST_W;
      localparam int PART_DEPTH = (p == 0) ? MACRO_DEPTH : NARROW_DEPTH;
      localparam int PART_MACRO_W = (p == 0) ? MACRO_WIDTH : NARROW_W;
      localparam int PART_ADDR_W = $clog2(PART_DEPTH);
      localparam int STACKS = (DEPTH + PART_DEPTH - 1) / PART_DEPTH;
      localparam int SLICES = (PART_W + PART_MACRO_W - 1) / PART_MACRO_W;
      localparam int STACK_W = (STACKS > 1) ? $clog2(STACKS) : 1;
      localparam int PAD_W = SLICES * PART_MACRO_W;

      // ADDRESS SPLIT
      logic [PART_ADDR_W-1:0]            macro_addr;
      logic [    STACK_W-1:0]            stack;
      logic [      PAD_W-1:0]            wdata_pad;
      logic [     STACKS-1:0]            stack_ce;
      logic [     STACKS-1:0][PAD_W-1:0] stack_rdata;

      if (DEPTH > PART_DEPTH) begin : g_stack_addr
        assign macro_addr = i_addr[PART_ADDR_W-1:0];
        assign stack = STACK_W'(i_addr[ADDR_W-1:PART_ADDR_W]);
      end else begin : g_flat_addr
        assign macro_addr = PART_ADDR_W'(i_addr);
        assign stack = '0;
      end

      assign wdata_pad = PAD_W'(i_wdata[LSB+:PART_W]);

      // MACROS
      for (genvar s = 0; s < STACKS; s++) begin : g_stack
        assign stack_ce[s] = i_ce && (stack == s[STACK_W-1:0]);

        for (genvar w = 0; w < SLICES; w++) begin : g_slice
          if (PART_MACRO_W == NARROW_W) begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (stack_rdata[s][w*PART_MACRO_W+:PART_MACRO_W]),
                .addr_in(macro_addr),
                .we_in  (i_we),
                .wd_in  (wdata_pad[w*PART_MACRO_W+:PART_MACRO_W]),
                .clk    (i_clk),
                .ce_in  (stack_ce[s])
            );
          end else if (PART_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (stack_rdata[s][w*PART_MACRO_W+:PART_MACRO_W]),
                .addr_in(macro_addr),
                .we_in  (i_we),
                .wd_in  (wdata_pad[w*PART_MACRO_W+:PART_MACRO_W]),
                .clk    (i_clk),
                .ce_in  (stack_ce[s])
            );
          end else if (PART_DEPTH == 128) begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (stack_rdata[s][w*PART_MACRO_W+:PART_MACRO_W]),
                .addr_in(macro_addr),
                .we_in  (i_we),
                .wd_in  (wdata_pad[w*PART_MACRO_W+:PART_MACRO_W]),
                .clk    (i_clk),
                .ce_in  (stack_ce[s])
            );
          end else begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (stack_rdata[s][w*PART_MACRO_W+:PART_MACRO_W]),
                .addr_in(macro_addr),
                .we_in  (i_we),
                .wd_in  (wdata_pad[w*PART_MACRO_W+:PART_MACRO_W]),
                .clk    (i_clk),
                .ce_in  (stack_ce[s])
            );
          end
        end
      end

      // STACK SELECT
      if (STACKS > 1) begin : g_stack_mux
        logic [STACK_W-1:0] read_stack_r;

        always_ff @(posedge i_clk) begin
          if (i_ce && !i_we) begin
            read_stack_r <= stack;
          end
        end

        assign read_data[LSB+:PART_W] = stack_rdata[read_stack_r][PART_W-1:0];
      end else begin : g_one_stack
        assign read_data[LSB+:PART_W] = stack_rdata[0][PART_W-1:0];
      end
    end

    // OVERHANG IN FLOPS
    if (SPLIT && REST_FLOPS) begin : g_rest_flops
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

      assign read_data[WIDTH-1:MAIN_W] = rest_rdata_r;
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
