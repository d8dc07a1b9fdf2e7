// Unit testbench for cbd_time_cmp
module tb_cbd_time_cmp;

  localparam int WIDTH = 56;
  localparam int ODD_WIDTH = 9;
  localparam int CYCLES = 20000;
  localparam int WATCHDOG_CYCLES = 30000;

  typedef struct packed {
    logic is_before;
    logic is_equal;
  } result_t;

  logic                    clk;
  logic                    enable;
  logic    [    WIDTH-1:0] a;
  logic    [    WIDTH-1:0] b;
  logic    [ODD_WIDTH-1:0] odd_a;
  logic    [ODD_WIDTH-1:0] odd_b;
  result_t                 result;
  result_t                 odd_result;
  result_t                 expect_stage    [2];
  result_t                 odd_expect_stage[2];
  int                      fill = 0;
  int                      cycle = 0;
  int                      errors = 0;
  int                      before_seen = 0;
  int                      equal_seen = 0;
  string                   name;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cbd_time_cmp #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk   (clk),
      .i_en    (enable),
      .i_a     (a),
      .i_b     (b),
      .o_before(result.is_before),
      .o_equal (result.is_equal)
  );

  cbd_time_cmp #(
      .WIDTH(ODD_WIDTH)
  ) u_dut_odd (
      .i_clk   (clk),
      .i_en    (enable),
      .i_a     (odd_a),
      .i_b     (odd_b),
      .o_before(odd_result.is_before),
      .o_equal (odd_result.is_equal)
  );

  function automatic logic [WIDTH-1:0] random_time();
    return WIDTH'({$urandom, $urandom});
  endfunction

  // Half the pairs are picked near the edges of the compare
  function automatic logic [WIDTH-1:0] pick_b(logic [WIDTH-1:0] a_value);
    logic [WIDTH-1:0] half = {1'b1, {(WIDTH - 1) {1'b0}}};
    logic [WIDTH-1:0] other = random_time();
    case ($urandom_range(
        11
    ))
      0: return a_value;
      1: return a_value + 1'b1;
      2: return a_value - 1'b1;
      3: return a_value + half;
      4: return a_value + half - 1'b1;
      5: return a_value + half + 1'b1;
      6: return {other[WIDTH-1:WIDTH/2], a_value[WIDTH/2-1:0]};
      7: return {a_value[WIDTH-1:WIDTH/2], other[WIDTH/2-1:0]};
      8: return a_value + (WIDTH'(1) << (WIDTH / 2));
      9: return a_value - (WIDTH'(1) << (WIDTH / 2));
      default: return other;
    endcase
  endfunction

  function automatic result_t reference(logic [WIDTH-1:0] a_value, logic [WIDTH-1:0] b_value,
                                        int width);
    logic [WIDTH-1:0] difference = a_value - b_value;
    logic [WIDTH-1:0] mask = (WIDTH'(1) << width) - 1'b1;
    if (width == WIDTH) mask = '1;
    return '{is_before: difference[width-1], is_equal: (difference & mask) == '0};
  endfunction

  always @(posedge clk) begin
    logic [    WIDTH-1:0] next_a;
    logic [ODD_WIDTH-1:0] next_odd_a;

    cycle++;

    // Outputs after two enabled edges
    if (fill >= 2) begin
      if (result != expect_stage[1] || odd_result != odd_expect_stage[1]) begin
        $display("FAIL %s got %b/%b expected %b/%b at cycle %0d", name, result, odd_result,
                 expect_stage[1], odd_expect_stage[1], cycle);
        errors++;
      end
      before_seen += int'(result.is_before);
      equal_seen += int'(result.is_equal);
    end

    if (enable) begin
      expect_stage[1] = expect_stage[0];
      expect_stage[0] = reference(a, b, WIDTH);
      odd_expect_stage[1] = odd_expect_stage[0];
      odd_expect_stage[0] = reference(WIDTH'(odd_a), WIDTH'(odd_b), ODD_WIDTH);
      fill++;
    end

    // Next inputs
    next_a = random_time();
    next_odd_a = ODD_WIDTH'($urandom);
    enable <= $urandom_range(9) < 7;
    a      <= next_a;
    b      <= pick_b(next_a);
    odd_a  <= next_odd_a;
    odd_b  <= ($urandom_range(3) == 0) ? next_odd_a : ODD_WIDTH'($urandom);
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "cbd_time_cmp";
    enable = 1'b0;

    while (cycle < CYCLES && cycle < WATCHDOG_CYCLES) @(posedge clk);

    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
    end else if (errors != 0) begin
      $display("FAIL %s %0d errors", name, errors);
    end else if (before_seen < CYCLES / 8 || equal_seen < CYCLES / 40) begin
      $display("FAIL %s too few hits: before %0d, equal %0d", name, before_seen, equal_seen);
    end else begin
      $display("PASS %s", name);
    end
    $finish;
  end

endmodule
