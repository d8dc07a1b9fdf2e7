// Tournament node of the merge tree. Each input has a two-entry queue, and the node forwards the
// earlier of the two heads on the 37-bit key, one item per cycle. A bound or late token arriving
// behind a bound that is still queued replaces it. Dropping a bound is always safe because the
// leaves offer fresh ones every cycle, and it keeps superseded bounds from filling the tree and
// from holding late tokens back. o_*_ready_replace says such an item can be taken.
module cbd_merge_node
  import cbd_pkg::*;
  import cbd_merge_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start,

    input  logic        i_left_valid,
    output logic        o_left_ready,
    output logic        o_left_ready_replace,
    input  merge_item_t i_left,

    input  logic        i_right_valid,
    output logic        o_right_ready,
    output logic        o_right_ready_replace,
    input  merge_item_t i_right,

    output logic        o_valid,
    input  logic        i_ready,
    input  logic        i_ready_replace,
    output merge_item_t o_item
);

  localparam int SIDES = 2;
  localparam int LEFT = 0;
  localparam int RIGHT = 1;
  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  logic                            in_valid       [SIDES];
  merge_item_t                     in_item        [SIDES];
  logic                            ready_r        [SIDES];
  logic                            ready_replace_r[SIDES];
  logic        [QUEUE_COUNT_W-1:0] count_r        [SIDES];
  merge_item_t                     head           [SIDES];
  logic                            pop            [SIDES];
  logic                            both;
  logic                            left_end;
  logic                            right_end;
  logic                            right_first;
  logic                            fire;

  assign in_valid[LEFT]        = i_left_valid;
  assign in_valid[RIGHT]       = i_right_valid;
  assign in_item[LEFT]         = i_left;
  assign in_item[RIGHT]        = i_right;
  assign o_left_ready          = ready_r[LEFT];
  assign o_right_ready         = ready_r[RIGHT];
  assign o_left_ready_replace  = ready_replace_r[LEFT];
  assign o_right_ready_replace = ready_replace_r[RIGHT];

  // Input queues
  for (genvar side = 0; side < SIDES; side++) begin : g_queue
    merge_item_t                     entry_r        [QUEUE_DEPTH];
    merge_item_t                     entry_nxt      [QUEUE_DEPTH];
    logic        [QUEUE_COUNT_W-1:0] kept;
    logic        [QUEUE_COUNT_W-1:0] count_nxt;
    logic                            light;
    logic                            push;
    logic                            replace;
    logic                            tail_bound_nxt;

    always_comb begin
      light     = in_item[side].kind != MERGE_SINGLE;
      push      = in_valid[side] && (light ? ready_replace_r[side] : ready_r[side]);
      entry_nxt = entry_r;
      kept      = count_r[side];

      if (pop[side]) begin
        entry_nxt[0] = entry_r[1];
        kept         = count_r[side] - 1'b1;
      end

      // With two entries, the tail sits at index count - 1, which is bit 1 of the count.
      replace = push && light && kept != '0 && entry_nxt[kept[1]].kind == MERGE_BOUND;

      if (replace) begin
        entry_nxt[kept[1]] = in_item[side];
      end else if (push) begin
        entry_nxt[kept[0]] = in_item[side];
      end

      count_nxt      = kept + QUEUE_COUNT_W'(push && !replace);
      tail_bound_nxt = count_nxt != '0 && entry_nxt[count_nxt[1]].kind == MERGE_BOUND;
    end

    always_ff @(posedge i_clk) begin
      entry_r <= entry_nxt;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[side]         <= '0;
        ready_r[side]         <= 1'b0;
        ready_replace_r[side] <= 1'b0;
      end else if (i_start) begin
        count_r[side]         <= '0;
        ready_r[side]         <= 1'b1;
        ready_replace_r[side] <= 1'b1;
      end else begin
        count_r[side]         <= count_nxt;
        ready_r[side]         <= count_nxt < QUEUE_COUNT_W'(QUEUE_DEPTH);
        ready_replace_r[side] <= count_nxt < QUEUE_COUNT_W'(QUEUE_DEPTH) || tail_bound_nxt;
      end
    end

    assign head[side] = entry_r[0];

`ifndef SYNTHESIS
    a_queue_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
        count_r[side] <= QUEUE_COUNT_W'(QUEUE_DEPTH));

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
        push && !replace |-> kept < QUEUE_COUNT_W'(QUEUE_DEPTH));
`endif
  end

  // Select
  assign both        = count_r[LEFT] != '0 && count_r[RIGHT] != '0;
  assign left_end    = head[LEFT].kind == MERGE_END;
  assign right_end   = head[RIGHT].kind == MERGE_END;
  assign right_first = left_end ? !right_end :
      !right_end && key_before(item_key(head[RIGHT]), item_key(head[LEFT]));
  assign o_valid     = both;
  assign o_item      = right_first ? head[RIGHT] : head[LEFT];
  assign fire        = both && (o_item.kind != MERGE_SINGLE ? i_ready_replace : i_ready);
  assign pop[LEFT]   = fire && !right_first;
  assign pop[RIGHT]  = fire && right_first;

`ifndef SYNTHESIS
  a_single_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      o_valid && !fire && o_item.kind == MERGE_SINGLE |=> o_valid);
`endif

  // Induction invariants, checked as immediate assertions by the proofs that set CBD_INVARIANTS
`ifndef SYNTHESIS
  `define CBD_NODE_INVARIANTS
`elsif CBD_INVARIANTS
  `define CBD_NODE_INVARIANTS
`endif

`ifdef CBD_NODE_INVARIANTS
  logic [SIDES-1:0] queue_ok;

  for (genvar side = 0; side < SIDES; side++) begin : g_queue_check
    assign queue_ok[side] = count_r[side] <= QUEUE_COUNT_W'(QUEUE_DEPTH) &&
        (!ready_r[side] || count_r[side] < QUEUE_COUNT_W'(QUEUE_DEPTH)) &&
        (!ready_replace_r[side] || count_r[side] < QUEUE_COUNT_W'(QUEUE_DEPTH) ||
         g_queue[side].entry_r[1].kind == MERGE_BOUND);
  end

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      a_queue_state : assert (queue_ok == '1);
    end
  end
`else
  a_queue_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok == '1);
`endif
`endif
  `undef CBD_NODE_INVARIANTS

endmodule
