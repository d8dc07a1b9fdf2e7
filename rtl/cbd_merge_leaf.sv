// Merge leaf of one link. Every cycle it offers the tree the next single, a late token or a
// bound, judged against the watermark it last saw through two 56-bit compare stages. Ingress
// items wait in a four-entry queue and are judged in order ahead of their turn. An item that
// cannot go yet (tree input full, or a single too far ahead) stays queued, and judging replays
// from it, so the watermark only ever moves forward under it.
module cbd_merge_leaf
  import cbd_pkg::*;
  import cbd_merge_pkg::*;
#(
    parameter int LINK_ID = 0
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_start,
    input time_t i_start_time,
    input logic  i_run,
    input logic  i_feed_en,

    // Ingress
    input  logic       i_item_valid,
    output logic       o_item_ready,
    input  link_item_t i_item,
    input  logic       i_silent,

    // Shared bounds
    input time_t i_silent_bound,
    input logic  i_stopping,
    input logic  i_stop_final,
    input time_t i_stop_bound,

    // Watermark seen, as fed to the compares and again two cycles later
    input time_t                  i_wseen,
    input time_t                  i_wseen_limit,
    input time_t                  i_wseen_late,
    input time_t                  i_wseen_clamp,
    input logic  [KEY_TIME_W-1:0] i_token_key,

    // Tree
    output logic        o_valid,
    input  logic        i_ready,
    input  logic        i_ready_replace,
    output merge_item_t o_item
);

  localparam int DEPTH = 4;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int PTR_W = INDEX_W + 1;
  localparam logic [LINK_W-1:0] LINK = LINK_W'(LINK_ID);

  // Queue
  link_item_t               entry_r             [DEPTH];
  logic       [  PTR_W-1:0] wr_ptr_r;
  logic       [  PTR_W-1:0] wr_ptr_nxt;
  logic       [  PTR_W-1:0] head_ptr_r;
  logic       [  PTR_W-1:0] head_ptr_nxt;
  logic       [  PTR_W-1:0] eval_ptr_r;
  logic       [  PTR_W-1:0] eval_ptr_nxt;
  logic       [  PTR_W-1:0] count;
  logic       [  PTR_W-1:0] count_nxt;
  logic                     ready_r;
  logic                     push;
  link_item_t               head_entry;
  time_t                    last_time_r;
  logic                     idle_silent;

  // Candidate and its two compare stages
  logic                     unevaluated;
  logic                     feed_end;
  time_t                    feed_time;
  logic                     generation_r;
  logic                     stage1_valid_r;
  logic                     stage1_queued_r;
  logic                     stage1_generation_r;
  logic       [INDEX_W-1:0] stage1_index_r;
  time_t                    stage1_time_r;
  logic                     stage1_end_r;
  logic                     stage2_valid_r;
  logic                     stage2_queued_r;
  logic                     stage2_generation_r;
  logic       [INDEX_W-1:0] stage2_index_r;
  time_t                    stage2_time_r;
  logic                     stage2_end_r;
  logic                     before_seen;
  logic                     before_limit;

  // Offer
  logic                     queued_current;
  logic                     late;
  logic                     far;
  logic                     stop_token;
  time_t                    bound_time;
  logic                     commit;
  logic                     replay;

  assign count       = wr_ptr_r - head_ptr_r;
  assign unevaluated = eval_ptr_r != wr_ptr_r;
  assign head_entry  = entry_r[head_ptr_r[INDEX_W-1:0]];
  assign push        = i_item_valid && o_item_ready;

  // Candidate
  // With the queue judged but not yet drained, the head's own time is the bound we can give,
  // because nothing behind it is earlier and an equal key is never late.
  always_comb begin
    if (unevaluated) begin
      feed_time = single_time(entry_r[eval_ptr_r[INDEX_W-1:0]].single);
    end else if (count != '0) begin
      feed_time = single_time(head_entry.single);
    end else if (i_silent) begin
      feed_time = i_stopping ? i_stop_bound : i_silent_bound;
    end else begin
      feed_time = last_time_r;
    end
  end

  assign feed_end = !unevaluated && count == '0 && i_silent && i_stopping;

  // Only the order of the compares is used
  /* verilator lint_off PINCONNECTEMPTY */
  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_seen (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (feed_time),
      .i_b     (i_wseen),
      .o_before(before_seen),
      .o_equal ()
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_limit (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (feed_time),
      .i_b     (i_wseen_limit),
      .o_before(before_limit),
      .o_equal ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= i_feed_en;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stage1_queued_r     <= unevaluated;
    stage1_generation_r <= generation_r;
    stage1_index_r      <= eval_ptr_r[INDEX_W-1:0];
    stage1_time_r       <= feed_time;
    stage1_end_r        <= feed_end;
    stage2_queued_r     <= stage1_queued_r;
    stage2_generation_r <= stage1_generation_r;
    stage2_index_r      <= stage1_index_r;
    stage2_time_r       <= stage1_time_r;
    stage2_end_r        <= stage1_end_r;
  end

  // Offer
  assign queued_current = stage2_valid_r && stage2_queued_r && stage2_generation_r == generation_r;
  assign late           = before_seen;
  assign far            = !before_limit;
  assign stop_token     = far && i_stop_final;
  assign bound_time     = late ? i_wseen_late : far ? i_wseen_clamp : stage2_time_r;

  always_comb begin
    o_valid = 1'b0;
    o_item  = bound_item(bound_time, LINK);
    commit  = 1'b0;
    replay  = 1'b0;

    if (queued_current) begin
      o_valid = 1'b1;
      // Once the last frame is set, a single too far ahead goes to the root as a token, which
      // counts it in the last frame, since waiting for W would keep the stop from ending.
      if (head_entry.is_single && (late || stop_token)) begin
        o_item.kind     = MERGE_LATE;
        o_item.key_time = i_token_key;
        o_item.single   = with_module(head_entry.single, LINK);
        commit          = i_ready_replace;
      end else if (head_entry.is_single && !far) begin
        o_item.kind     = MERGE_SINGLE;
        o_item.key_time = stage2_time_r[KEY_TIME_W-1:0];
        o_item.single   = with_module(head_entry.single, LINK);
        commit          = i_ready;
      end else if (!head_entry.is_single) begin
        commit = i_ready_replace;
      end
      // A single too far ahead is offered as the clamped bound and judged again.
      replay = !commit;
    end else if (stage2_valid_r && !stage2_queued_r) begin
      o_valid = 1'b1;
      if (stage2_end_r) begin
        o_item.kind = MERGE_END;
      end
    end
  end

  // Queue pointers
  always_comb begin
    wr_ptr_nxt   = wr_ptr_r + PTR_W'(push);
    head_ptr_nxt = head_ptr_r + PTR_W'(commit);
    eval_ptr_nxt = eval_ptr_r;

    if (replay) begin
      eval_ptr_nxt = head_ptr_r;
    end else if (i_feed_en && unevaluated) begin
      eval_ptr_nxt = eval_ptr_r + 1'b1;
    end

    count_nxt = wr_ptr_nxt - head_ptr_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r     <= '0;
      head_ptr_r   <= '0;
      eval_ptr_r   <= '0;
      generation_r <= 1'b0;
      ready_r      <= 1'b0;
    end else if (i_start) begin
      wr_ptr_r     <= '0;
      head_ptr_r   <= '0;
      eval_ptr_r   <= '0;
      generation_r <= 1'b0;
      ready_r      <= 1'b1;
    end else begin
      wr_ptr_r     <= wr_ptr_nxt;
      head_ptr_r   <= head_ptr_nxt;
      eval_ptr_r   <= eval_ptr_nxt;
      generation_r <= generation_r ^ replay;
      ready_r      <= i_run && count_nxt < PTR_W'(DEPTH);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[wr_ptr_r[INDEX_W-1:0]] <= i_item;
    end
  end

  // The silent or stop bound we offered stays the link's floor after it revives, so a revived
  // word below it is late instead of undoing the promise.
  assign idle_silent = !unevaluated && count == '0 && i_silent;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_time_r <= '0;
    end else if (i_start) begin
      last_time_r <= i_start_time;
    end else if (push) begin
      last_time_r <= single_time(i_item.single);
    end else if (i_feed_en && idle_silent) begin
      last_time_r <= feed_time;
    end
  end

  assign o_item_ready = ready_r && i_rst_n && !i_start;

`ifndef SYNTHESIS
  merge_key_t offer_key;
  merge_key_t seen_key;
  logic       offer_before_seen;

  assign offer_key         = {o_item.key_time, LINK};
  assign seen_key          = {i_wseen_late[KEY_TIME_W-1:0], LINK};
  assign offer_before_seen = key_before(offer_key, seen_key);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= PTR_W'(DEPTH));

  a_eval_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(eval_ptr_r - head_ptr_r) <= count);

  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count < PTR_W'(DEPTH));

  a_judged_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      queued_current |-> count != '0 && stage2_index_r == head_ptr_r[INDEX_W-1:0]);

  a_commit_only_when_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> o_valid && (o_item.kind != MERGE_SINGLE ? i_ready_replace : i_ready));

  a_offer_not_before_seen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_item.kind != MERGE_LATE |-> !offer_before_seen);

  a_end_only_when_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      o_valid && o_item.kind == MERGE_END |-> count == '0);
`endif

  // Induction invariants, checked as immediate assertions by the proofs that set CBD_INVARIANTS
`ifndef SYNTHESIS
  `define CBD_LEAF_INVARIANTS
`elsif CBD_INVARIANTS
  `define CBD_LEAF_INVARIANTS
`endif

`ifdef CBD_LEAF_INVARIANTS
  logic stage1_current;
  logic stage2_current;
  logic queue_ok;
  logic stages_ok;

  // Entries judged in the current generation and not yet committed sit in the two stages
  assign stage1_current = stage1_valid_r && stage1_queued_r && stage1_generation_r == generation_r;
  assign stage2_current = stage2_valid_r && stage2_queued_r && stage2_generation_r == generation_r;
  assign queue_ok = count <= PTR_W'(DEPTH) && (!ready_r || count < PTR_W'(DEPTH)) &&
      PTR_W'(eval_ptr_r - head_ptr_r) <= count;
  assign stages_ok =
      PTR_W'(eval_ptr_r - head_ptr_r) == PTR_W'(stage1_current) + PTR_W'(stage2_current) &&
      (!stage2_current || stage2_index_r == head_ptr_r[INDEX_W-1:0]) &&
      (!stage1_current || stage1_index_r == INDEX_W'(head_ptr_r + PTR_W'(stage2_current))) &&
      !(stage2_current && stage1_valid_r && stage1_queued_r && !stage1_current);

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      a_queue_state : assert (queue_ok);
      a_stages_state : assert (stages_ok);
    end
  end
`else
  a_queue_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok);
  a_stages_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stages_ok);
`endif
`endif
  `undef CBD_LEAF_INVARIANTS

endmodule
