// One-port RAM with a registered read and no reset on the array. A read (i_en with i_wr low)
// returns data the next cycle, and the data holds until the next read. With CBD_ASAP7_MACROS
// defined, depths of 64, 128, 256 and 2048 map onto fakeram7 macros, choosing the macro width that
// wastes the fewest bits, and other arrays of up to 4096 bits stay in flops.
module cbd_ram_1p #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_wr,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    output logic [        WIDTH-1:0] o_rd_data
);

`ifdef CBD_ASAP7_MACROS
  localparam int FLOP_BITS_MAX = 4096;

  function automatic int padded_bits(int macro_width, int width);
    return ((width + macro_width - 1) / macro_width) * macro_width;
  endfunction

  // Ties go to the wider macro, which needs fewer instances
  function automatic int pick_macro_width(int depth, int width);
    int choice;
    choice = 0;
    case (depth)
      64: begin
        choice = 21;
        if (padded_bits(25, width) <= padded_bits(choice, width)) choice = 25;
        if (padded_bits(28, width) <= padded_bits(choice, width)) choice = 28;
        if (padded_bits(256, width) <= padded_bits(choice, width)) choice = 256;
      end
      128: choice = 64;
      256: begin
        choice = 32;
        if (padded_bits(34, width) <= padded_bits(choice, width)) choice = 34;
        if (padded_bits(256, width) <= padded_bits(choice, width)) choice = 256;
      end
      2048: choice = 39;
      default: choice = 0;
    endcase
    return choice;
  endfunction

  localparam int MACRO_WIDTH = pick_macro_width(DEPTH, WIDTH);
  localparam bit USE_MACRO = (MACRO_WIDTH != 0) &&
      (WIDTH == MACRO_WIDTH || DEPTH * WIDTH > FLOP_BITS_MAX);

  if (!USE_MACRO && DEPTH * WIDTH > FLOP_BITS_MAX) begin : g_no_macro
    $fatal(1, "cbd_ram_1p: no fakeram7 shape for %0d x %0d", DEPTH, WIDTH);
  end
`else
  localparam int MACRO_WIDTH = 1;
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_wr) begin
        mem_r[i_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_wr) begin
        rd_data_r <= mem_r[i_addr];
      end
    end

    assign o_rd_data = rd_data_r;
  end else begin : g_macro
    localparam int TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PADDED_WIDTH = TILES * MACRO_WIDTH;

    logic [PADDED_WIDTH-1:0] wr_data_padded;
    logic [PADDED_WIDTH-1:0] macro_rd_data;
    logic                    read_done_r;
    logic [       WIDTH-1:0] hold_r;

    assign wr_data_padded = PADDED_WIDTH'(i_wr_data);

`ifdef CBD_ASAP7_MACROS
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      logic [MACRO_WIDTH-1:0] tile_rd_data;
      logic [MACRO_WIDTH-1:0] tile_wr_data;

      assign tile_wr_data = wr_data_padded[tile*MACRO_WIDTH+:MACRO_WIDTH];
      assign macro_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd_data;

      if (DEPTH == 64 && MACRO_WIDTH == 21) begin : g_64x21
        fakeram7_64x21 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end else if (DEPTH == 64 && MACRO_WIDTH == 25) begin : g_64x25
        fakeram7_64x25 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end else if (DEPTH == 64 && MACRO_WIDTH == 28) begin : g_64x28
        fakeram7_64x28 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end else if (DEPTH == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end else if (DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end else if (DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end else if (DEPTH == 256 && MACRO_WIDTH == 34) begin : g_256x34
        fakeram7_256x34 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end else if (DEPTH == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end else begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .rd_out (tile_rd_data),
            .addr_in(i_addr),
            .we_in  (i_wr),
            .wd_in  (tile_wr_data),
            .clk    (i_clk),
            .ce_in  (i_en)
        );
      end
    end
`endif

    // The macro output changes on a write and is undefined while idle, so we keep the last
    // read word ourselves to give the same hold behavior as the flop array.
    always_ff @(posedge i_clk) begin
      read_done_r <= i_en && !i_wr;
      hold_r      <= o_rd_data;
    end

    assign o_rd_data = read_done_r ? macro_rd_data[WIDTH-1:0] : hold_r;
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Checks start after the first edge, before which upstream control has not seen reset.
  logic checks_on_r;
  initial checks_on_r = 1'b0;
  always @(posedge i_clk) checks_on_r <= 1'b1;

  a_address_in_range :
  assert property (disable iff (!checks_on_r) i_en |-> 32'(i_addr) < DEPTH);
`endif

endmodule
