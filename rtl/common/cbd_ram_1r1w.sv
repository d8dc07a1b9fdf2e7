// One-read one-write RAM with a registered read port and no reset on the array. Read data
// appears the cycle after i_rd_en and holds until the next read. With CBD_ASAP7_MACROS defined,
// depths of 32, 64 and 128 map onto fakeregfile macros tiled across the width, and other arrays
// of up to 4096 bits stay in flops.
module cbd_ram_1r1w #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_wr_en,
    input  logic [$clog2(DEPTH)-1:0] i_wr_addr,
    input  logic [        WIDTH-1:0] i_wr_data,
    input  logic                     i_rd_en,
    input  logic [$clog2(DEPTH)-1:0] i_rd_addr,
    output logic [        WIDTH-1:0] o_rd_data
);

`ifdef CBD_ASAP7_MACROS
  localparam int FLOP_BITS_MAX = 4096;

  localparam int MACRO_WIDTH = (DEPTH == 32) ? 46 : (DEPTH == 64 || DEPTH == 128) ? 64 : 0;
  localparam bit USE_MACRO = (MACRO_WIDTH != 0) &&
      (WIDTH == MACRO_WIDTH || DEPTH * WIDTH > FLOP_BITS_MAX);

  if (!USE_MACRO && DEPTH * WIDTH > FLOP_BITS_MAX) begin : g_no_macro
    $fatal(1, "cbd_ram_1r1w: no fakeregfile shape for %0d x %0d", DEPTH, WIDTH);
  end
`else
  localparam int MACRO_WIDTH = 1;
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_data_r <= mem_r[i_rd_addr];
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
      if (DEPTH == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rdata_out(macro_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .raddr_in (i_rd_addr),
            .ren_in   (i_rd_en),
            .wdata_in (wr_data_padded[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .waddr_in (i_wr_addr),
            .wen_in   (i_wr_en),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .wclk     (i_clk)
        );
      end else if (DEPTH == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rdata_out(macro_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .raddr_in (i_rd_addr),
            .ren_in   (i_rd_en),
            .wdata_in (wr_data_padded[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .waddr_in (i_wr_addr),
            .wen_in   (i_wr_en),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .wclk     (i_clk)
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rdata_out(macro_rd_data[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .raddr_in (i_rd_addr),
            .ren_in   (i_rd_en),
            .wdata_in (wr_data_padded[tile*MACRO_WIDTH+:MACRO_WIDTH]),
            .waddr_in (i_wr_addr),
            .wen_in   (i_wr_en),
            .wmask_in ({MACRO_WIDTH{1'b1}}),
            .rclk     (i_clk),
            .wclk     (i_clk)
        );
      end
    end
`endif

    // The macro output is undefined after a cycle without a read, so we keep the last word
    // ourselves to give the same hold behavior as the flop array.
    always_ff @(posedge i_clk) begin
      read_done_r <= i_rd_en;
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

  a_no_read_of_write_address :
  assert property (disable iff (!checks_on_r) !(i_wr_en && i_rd_en && i_wr_addr == i_rd_addr));

  a_write_address_in_range :
  assert property (disable iff (!checks_on_r) i_wr_en |-> 32'(i_wr_addr) < DEPTH);

  a_read_address_in_range :
  assert property (disable iff (!checks_on_r) i_rd_en |-> 32'(i_rd_addr) < DEPTH);
`endif

endmodule
