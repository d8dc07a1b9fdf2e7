// Unit testbench for cbd_ram_1r1w and cbd_ram_1p
module tb_cbd_ram;

  localparam int CYCLES = 6000;
  localparam int WATCHDOG_CYCLES = 10000;
  localparam int MIN_CHECKS = CYCLES / 10;
  localparam int HOT_ADDRESSES = 8;

  // Shapes cover exact macro matches, tiled macros and flop arrays
  localparam int NUM_1R1W = 5;
  localparam int DEPTHS_1R1W[NUM_1R1W] = '{64, 128, 32, 16, 32};
  localparam int WIDTHS_1R1W[NUM_1R1W] = '{64, 110, 46, 8, 200};
  localparam int NUM_1P = 7;
  localparam int DEPTHS_1P[NUM_1P] = '{256, 64, 64, 2048, 256, 8, 128};
  localparam int WIDTHS_1P[NUM_1P] = '{32, 40, 100, 39, 64, 5, 64};

  logic  clk;
  int    cycle = 0;
  int    errors = 0;
  string name;
  bit    enough_1r1w[NUM_1R1W] = '{default: 1'b0};
  bit    enough_1p[NUM_1P] = '{default: 1'b0};

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int pick_address(int depth);
    return ($urandom_range(1) == 0) ? $urandom_range(HOT_ADDRESSES - 1) : $urandom_range(depth - 1);
  endfunction

  for (genvar shape = 0; shape < NUM_1R1W; shape++) begin : g_1r1w
    localparam int DEPTH = DEPTHS_1R1W[shape];
    localparam int WIDTH = WIDTHS_1R1W[shape];
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic                  wr_en;
    logic [ADDR_WIDTH-1:0] wr_addr;
    logic [     WIDTH-1:0] wr_data;
    logic                  rd_en;
    logic [ADDR_WIDTH-1:0] rd_addr;
    logic [     WIDTH-1:0] rd_data;
    logic [     WIDTH-1:0] model                 [DEPTH];
    bit                    written               [DEPTH] = '{default: 1'b0};
    logic [     WIDTH-1:0] expected;
    bit                    expected_known = 1'b0;
    int                    checks = 0;

    cbd_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk    (clk),
        .i_wr_en  (wr_en),
        .i_wr_addr(wr_addr),
        .i_wr_data(wr_data),
        .i_rd_en  (rd_en),
        .i_rd_addr(rd_addr),
        .o_rd_data(rd_data)
    );

    initial begin
      wr_en = 1'b0;
      rd_en = 1'b0;
    end

    always @(posedge clk) begin
      logic [ADDR_WIDTH-1:0] next_wr_addr;
      logic [ADDR_WIDTH-1:0] next_rd_addr;
      logic                  next_wr_en;
      logic                  next_rd_en;

      // Read data holds from one read to the next
      if (expected_known) begin
        if (rd_data != expected) begin
          $display("FAIL %s 1r1w %0dx%0d: got %h expected %h at cycle %0d", name, DEPTH, WIDTH,
                   rd_data, expected, cycle);
          errors++;
        end
        checks++;
      end

      if (rd_en) begin
        expected = model[rd_addr];
        expected_known = written[rd_addr];
      end
      if (wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1'b1;
      end

      // Never read the address written in the same cycle
      next_wr_en   = $urandom_range(1) == 1;
      next_rd_en   = $urandom_range(2) != 0;
      next_wr_addr = ADDR_WIDTH'(pick_address(DEPTH));
      next_rd_addr = ADDR_WIDTH'(pick_address(DEPTH));
      if (next_wr_en && next_rd_en && next_wr_addr == next_rd_addr) begin
        next_rd_addr = next_rd_addr + 1'b1;
      end
      wr_en <= next_wr_en;
      rd_en <= next_rd_en;
      wr_addr <= next_wr_addr;
      rd_addr <= next_rd_addr;
      wr_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});

      enough_1r1w[shape] <= checks >= MIN_CHECKS;
    end
  end

  for (genvar shape = 0; shape < NUM_1P; shape++) begin : g_1p
    localparam int DEPTH = DEPTHS_1P[shape];
    localparam int WIDTH = WIDTHS_1P[shape];
    localparam int ADDR_WIDTH = $clog2(DEPTH);

    logic                  enable;
    logic                  write;
    logic [ADDR_WIDTH-1:0] address;
    logic [     WIDTH-1:0] wr_data;
    logic [     WIDTH-1:0] rd_data;
    logic [     WIDTH-1:0] model                 [DEPTH];
    bit                    written               [DEPTH] = '{default: 1'b0};
    logic [     WIDTH-1:0] expected;
    bit                    expected_known = 1'b0;
    int                    checks = 0;

    cbd_ram_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_dut (
        .i_clk    (clk),
        .i_en     (enable),
        .i_wr     (write),
        .i_addr   (address),
        .i_wr_data(wr_data),
        .o_rd_data(rd_data)
    );

    initial enable = 1'b0;

    always @(posedge clk) begin
      if (expected_known) begin
        if (rd_data != expected) begin
          $display("FAIL %s 1p %0dx%0d: got %h expected %h at cycle %0d", name, DEPTH, WIDTH,
                   rd_data, expected, cycle);
          errors++;
        end
        checks++;
      end

      if (enable && !write) begin
        expected = model[address];
        expected_known = written[address];
      end
      if (enable && write) begin
        model[address]   = wr_data;
        written[address] = 1'b1;
      end

      enable <= $urandom_range(3) != 0;
      write <= $urandom_range(1) == 1;
      address <= ADDR_WIDTH'(pick_address(DEPTH));
      wr_data <= WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});

      enough_1p[shape] <= checks >= MIN_CHECKS;
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "cbd_ram";

    while (cycle < CYCLES && cycle < WATCHDOG_CYCLES) @(posedge clk);

    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
    end else if (errors != 0) begin
      $display("FAIL %s %0d errors", name, errors);
    end else if (!enough_1r1w.and() || !enough_1p.and()) begin
      $display("FAIL %s too few checked reads", name);
    end else begin
      $display("PASS %s", name);
    end
    $finish;
  end

endmodule
