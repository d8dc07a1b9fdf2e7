// Frame slot of an event time against the frame view, two cycles after both are presented
module cbd_frame_slot
  import cbd_pkg::*;
(
    input  logic        i_clk,
    // Only the tick part of the time and the boundaries of the view are compared
    /* verilator lint_off UNUSEDSIGNAL */
    input  time_t       i_time,
    input  frame_view_t i_view,
    /* verilator lint_on UNUSEDSIGNAL */
    output fslot_t      o_slot
);

  localparam int LOW_W = (TICK_W + 1) / 2;
  localparam int HIGH_W = TICK_W - LOW_W;
  localparam int NUM_BOUNDS = 3;
  localparam int BOUND_START = 0;
  localparam int BOUND_MID = 1;
  localparam int BOUND_STOP = 2;

  tick_t                   tick;
  tick_t  [NUM_BOUNDS-1:0] bound;
  logic   [NUM_BOUNDS-1:0] carry_nxt;
  logic   [NUM_BOUNDS-1:0] sign_carry_nxt;
  logic   [NUM_BOUNDS-1:0] sign_borrow_nxt;
  logic   [NUM_BOUNDS-1:0] carry_r;
  logic   [NUM_BOUNDS-1:0] sign_carry_r;
  logic   [NUM_BOUNDS-1:0] sign_borrow_r;
  logic                    closing_r;
  logic                    last_r;
  logic                    bank_r;
  logic   [NUM_BOUNDS-1:0] earlier;
  logic                    stale;
  logic                    ahead;
  fslot_t                  slot_nxt;

  assign tick = i_time[TIME_W-1:SUBTICK_W];
  assign bound[BOUND_START] = i_view.start;
  assign bound[BOUND_MID] = i_view.mid;
  assign bound[BOUND_STOP] = i_view.stop;

  // Each 49-bit compare is split by carry select. Stage 1 subtracts the low halves and works out
  // the high half both with and without the borrow, and stage 2 only picks one by the low carry.
  always_comb begin
    for (int b = 0; b < NUM_BOUNDS; b++) begin
      logic [LOW_W:0]    low_sum;
      logic [HIGH_W-1:0] high_carry;
      logic [HIGH_W-1:0] high_borrow;
      low_sum = {1'b0, tick[LOW_W-1:0]} + {1'b0, ~bound[b][LOW_W-1:0]} + (LOW_W + 1)'(1);
      high_carry = tick[TICK_W-1:LOW_W] - bound[b][TICK_W-1:LOW_W];
      high_borrow = tick[TICK_W-1:LOW_W] + ~bound[b][TICK_W-1:LOW_W];
      carry_nxt[b] = low_sum[LOW_W];
      sign_carry_nxt[b] = high_carry[HIGH_W-1];
      sign_borrow_nxt[b] = high_borrow[HIGH_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r       <= carry_nxt;
    sign_carry_r  <= sign_carry_nxt;
    sign_borrow_r <= sign_borrow_nxt;
    closing_r     <= i_view.closing;
    last_r        <= i_view.last;
    bank_r        <= i_view.index[0];
  end

  // Stage 2: stale, ahead or in range
  always_comb begin
    for (int b = 0; b < NUM_BOUNDS; b++) begin
      earlier[b] = carry_r[b] ? sign_carry_r[b] : sign_borrow_r[b];
    end
    stale = closing_r ? earlier[BOUND_MID] : earlier[BOUND_START];
    ahead = !earlier[BOUND_STOP];

    if (stale) begin
      slot_nxt.range = 1'b1;
      slot_nxt.bank  = closing_r ? !bank_r : bank_r;
    end else if (ahead) begin
      slot_nxt.range = 1'b1;
      slot_nxt.bank  = last_r ? bank_r : !bank_r;
    end else begin
      slot_nxt.range = 1'b0;
      slot_nxt.bank  = earlier[BOUND_MID] ? bank_r : !bank_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_slot <= slot_nxt;
  end

endmodule
