// Merge order and count checks of the merge proofs, bound into every cbd_merge
module cbd_merge_order_sva
  import cbd_pkg::*;
  import cbd_merge_pkg::*;
#(
    parameter int NUM_LINKS = 4
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_start,
    input logic          [NUM_LINKS-1:0] i_item_valid,
    input logic          [NUM_LINKS-1:0] o_item_ready,
    input link_item_t    [NUM_LINKS-1:0] i_item,
    input logic                          o_out_valid,
    input logic                          i_out_ready,
    input stream_item_t                  o_out,
    input time_t                         o_wmark,
    input stream_event_t                 o_event
);

  localparam int COUNT_W = 16;

  logic                               single_out;
  logic                               released_r;
  time_t                              last_time_r;
  logic  [   LINK_W-1:0]              last_link_r;
  logic                               wmark_seen_r;
  time_t                              last_wmark_r;
  logic                               out_seen_r;
  time_t                              last_out_wmark_r;
  logic  [NUM_LINKS-1:0][COUNT_W-1:0] taken_r;
  logic  [NUM_LINKS-1:0][COUNT_W-1:0] resolved_r;
  logic  [NUM_LINKS-1:0][COUNT_W-1:0] taken_nxt;
  logic  [NUM_LINKS-1:0][COUNT_W-1:0] resolved_nxt;
  logic                               counts_ok;

  assign single_out = o_out_valid && i_out_ready && o_out.kind == ITEM_SINGLE;

  function automatic logic key_less(time_t time_a, logic [LINK_W-1:0] link_a, time_t time_b,
                                    logic [LINK_W-1:0] link_b);
    return time_before(time_a, time_b) || (time_a == time_b && link_a < link_b);
  endfunction

  // Singles taken and resolved per link
  always_comb begin
    taken_nxt    = taken_r;
    resolved_nxt = resolved_r;
    counts_ok    = 1'b1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (i_item_valid[link] && o_item_ready[link] && i_item[link].is_single) begin
        taken_nxt[link] += COUNT_W'(1);
      end
      if (single_out && single_module(o_out.single) == LINK_W'(link)) begin
        resolved_nxt[link] += COUNT_W'(1);
      end
      if (o_event.valid && o_event.module_id == LINK_W'(link)) begin
        resolved_nxt[link] += COUNT_W'(1);
      end
      if (resolved_nxt[link] > taken_nxt[link]) counts_ok = 1'b0;
    end
  end

  // History since the last start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      released_r   <= 1'b0;
      wmark_seen_r <= 1'b0;
      out_seen_r   <= 1'b0;
      taken_r      <= '0;
      resolved_r   <= '0;
    end else begin
      if (single_out) begin
        released_r  <= 1'b1;
        last_time_r <= single_time(o_out.single);
        last_link_r <= single_module(o_out.single);
      end
      if (o_out_valid && i_out_ready) begin
        out_seen_r       <= 1'b1;
        last_out_wmark_r <= o_out.wmark;
      end
      wmark_seen_r <= 1'b1;
      last_wmark_r <= o_wmark;
      taken_r      <= taken_nxt;
      resolved_r   <= resolved_nxt;
    end
  end

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n || i_start); a_singles_in_key_order :
  assert property (single_out && released_r |-> !key_less(
      single_time(o_out.single), single_module(o_out.single), last_time_r, last_link_r
  ));
  a_single_wmark_covers_it :
  assert property (single_out |-> !time_before(o_out.wmark, single_time(o_out.single)));
  a_item_wmark_never_decreases :
  assert property (o_out_valid && i_out_ready && out_seen_r |-> !time_before(
      o_out.wmark, last_out_wmark_r
  ));
  a_wmark_never_decreases :
  assert property (wmark_seen_r |-> !time_before(o_wmark, last_wmark_r));
  a_nothing_made_up :
  assert property (counts_ok);

endmodule
