// Modular time compare in two pipeline stages. We compute a - b as a + ~b + 1, the low half in
// the first stage and the high half with the registered carry in the second, so neither stage
// holds a full-width carry chain. o_before is the top bit of the difference and o_equal flags
// a == b, both two enabled cycles after the inputs. The pipeline holds while i_en is low.
module cbd_time_cmp #(
    parameter int WIDTH = 56
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic             o_before,
    output logic             o_equal
);

  localparam int LOW_WIDTH = WIDTH / 2;
  localparam int HIGH_WIDTH = WIDTH - LOW_WIDTH;

  logic [   LOW_WIDTH:0] low_sum;
  logic                  carry_r;
  logic                  low_equal_r;
  logic [HIGH_WIDTH-1:0] a_high_r;
  logic [HIGH_WIDTH-1:0] b_high_r;
  logic [HIGH_WIDTH-1:0] high_sum;
  logic                  before_r;
  logic                  equal_r;

  // Low half
  assign low_sum = {1'b0, i_a[LOW_WIDTH-1:0]} + {1'b0, ~i_b[LOW_WIDTH-1:0]} + (LOW_WIDTH + 1)'(1);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      carry_r     <= low_sum[LOW_WIDTH];
      low_equal_r <= i_a[LOW_WIDTH-1:0] == i_b[LOW_WIDTH-1:0];
      a_high_r    <= i_a[WIDTH-1:LOW_WIDTH];
      b_high_r    <= i_b[WIDTH-1:LOW_WIDTH];
    end
  end

  // High half
  assign high_sum = a_high_r + ~b_high_r + HIGH_WIDTH'(carry_r);

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      before_r <= high_sum[HIGH_WIDTH-1];
      equal_r  <= low_equal_r && a_high_r == b_high_r;
    end
  end

  assign o_before = before_r;
  assign o_equal  = equal_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // The datapath has no reset, so checks wait for two enabled edges.
  logic [1:0] fill_r;
  initial fill_r = '0;
  always @(posedge i_clk) begin
    if (i_en && fill_r != 2'd2) fill_r <= fill_r + 2'd1;
  end

  a_equal_not_before :
  assert property (disable iff (fill_r != 2'd2) o_equal |-> !o_before);
`endif

endmodule
