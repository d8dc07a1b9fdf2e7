// Flop-based synchronous FIFO with first-word fall-through. The head entry drives o_data
// directly, and o_valid and o_ready come straight from registers. Both are low during reset, so
// nothing is accepted until the cycle after reset ends.
module cbd_fifo #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 4
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    output logic                       o_ready,
    input  logic [          WIDTH-1:0] i_data,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic [          WIDTH-1:0] o_data,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam logic [PTR_WIDTH-1:0] LAST_PTR = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [      WIDTH-1:0] entries_r  [DEPTH];
  logic [  PTR_WIDTH-1:0] wr_ptr_r;
  logic [  PTR_WIDTH-1:0] wr_ptr_nxt;
  logic [  PTR_WIDTH-1:0] rd_ptr_r;
  logic [  PTR_WIDTH-1:0] rd_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic                   valid_r;
  logic                   ready_r;
  logic                   push;
  logic                   pop;

  assign push = i_valid && ready_r;
  assign pop  = valid_r && i_ready;

  // Pointers and count
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end

    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end

    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      valid_r  <= 1'b0;
      ready_r  <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      valid_r  <= count_nxt != '0;
      ready_r  <= count_nxt != FULL_COUNT;
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      entries_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_ready = ready_r;
  assign o_valid = valid_r;
  assign o_data  = entries_r[rd_ptr_r];
  assign o_count = count_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_output_held :
  assert property (disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(o_data));

  a_valid_matches_count :
  assert property (disable iff (!i_rst_n) o_valid == (o_count != '0));

  a_no_push_when_full :
  assert property (disable iff (!i_rst_n) o_ready |-> o_count != FULL_COUNT);

  a_count_in_range :
  assert property (disable iff (!i_rst_n) 32'(o_count) <= DEPTH);

`endif

  // Induction invariants, checked as immediate assertions by the proofs that set CBD_INVARIANTS
`ifndef SYNTHESIS
  `define CBD_FIFO_INVARIANTS
`elsif CBD_INVARIANTS
  `define CBD_FIFO_INVARIANTS
`endif

`ifdef CBD_FIFO_INVARIANTS
  logic [COUNT_WIDTH:0] rd_ptr_ahead;
  logic [COUNT_WIDTH:0] rd_ptr_wrapped;
  logic                 count_ok;
  logic                 pointers_ok;

  assign rd_ptr_ahead = (COUNT_WIDTH + 1)'(rd_ptr_r) + (COUNT_WIDTH + 1)'(count_r);
  assign rd_ptr_wrapped = (rd_ptr_ahead >= (COUNT_WIDTH + 1)'(DEPTH)) ?
      rd_ptr_ahead - (COUNT_WIDTH + 1)'(DEPTH) : rd_ptr_ahead;
  assign count_ok = 32'(count_r) <= DEPTH && valid_r == (count_r != '0) &&
      !(ready_r && count_r == FULL_COUNT);
  assign pointers_ok = 32'(rd_ptr_r) < DEPTH && 32'(wr_ptr_r) == 32'(rd_ptr_wrapped);

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      a_count_bounded : assert (count_ok);
      a_pointer_distance : assert (pointers_ok);
    end
  end
`else
  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_ok);
  a_pointer_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pointers_ok);
`endif
`endif
  `undef CBD_FIFO_INVARIANTS

endmodule
