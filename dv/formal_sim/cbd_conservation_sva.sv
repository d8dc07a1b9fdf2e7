// Conservation checks of the formal wrapper as concurrent assertions, bound into it for simulation
module cbd_conservation_sva
  import cbd_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int NUM_FRAMES = 4,
    parameter int TALLY_W = 4
) (
    input logic i_clk,
    input logic checks_on,
    input logic drained,

    input logic [NUM_LINKS-1:0][TALLY_W-1:0] accepted_nxt,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] outcomes_nxt,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] ingress_out_nxt,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] lane_drop_nxt,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] merge_out_nxt,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] merge_late_nxt,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] sorter_out_nxt,
    input logic [NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] framed_nxt,
    input logic [NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] landed_nxt,
    input logic [NUM_FRAMES-1:0] open_throughout_nxt,

    input logic [NUM_LINKS-1:0] lane_code_ok,
    input logic merge_code_ok,
    input logic arrival_code_ok,
    input logic close_code_ok,
    input logic skip_code_ok,
    input logic close_order_ok,
    input logic [NUM_LINKS-1:0] lane_in_flush,
    input logic merge_in_flush,
    input logic [SORTER_EVENT_PORTS-1:0] sorter_in_flush,

    input lane_event_t [NUM_LINKS-1:0] lane,
    input stream_event_t merge_event,
    input stream_event_t [SORTER_EVENT_PORTS-1:0] sorter_events
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!checks_on);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    // Each single at most one outcome, and exactly one once drained
    a_outcomes_bounded :
    assert property (outcomes_nxt[link] <= accepted_nxt[link]);
    a_outcomes_drained :
    assert property (drained |-> outcomes_nxt[link] == accepted_nxt[link]);

    // Stage by stage
    a_ingress_bounded :
    assert property (ingress_out_nxt[link] + lane_drop_nxt[link] <= accepted_nxt[link]);
    a_ingress_drained :
    assert property (drained |-> ingress_out_nxt[link] + lane_drop_nxt[link] == accepted_nxt[link]);
    a_merge_bounded :
    assert property (merge_out_nxt[link] + merge_late_nxt[link] <= ingress_out_nxt[link]);
    a_merge_drained :
    assert property (
        drained |-> merge_out_nxt[link] + merge_late_nxt[link] == ingress_out_nxt[link]);
    a_sorter_bounded :
    assert property (sorter_out_nxt[link] <= merge_out_nxt[link]);
    a_sorter_drained :
    assert property (drained |-> sorter_out_nxt[link] == merge_out_nxt[link]);

    // Slots
    a_lane_code :
    assert property (lane_code_ok[link]);
    a_lane_not_flushed :
    assert property (!lane_in_flush[link]);
    a_lane_slot_known :
    assert property (lane[link].drop_valid |-> !$isunknown(
        {lane[link].drop_outcome, lane[link].drop_slot}
    ));

    for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
      a_landed_bounded :
      assert property (landed_nxt[link][f] <= framed_nxt[link][f]);
      a_landed_drained :
      assert property (
          drained && open_throughout_nxt[f] |-> landed_nxt[link][f] == framed_nxt[link][f]);
    end
  end

  a_merge_code :
  assert property (merge_code_ok);
  a_arrival_code :
  assert property (arrival_code_ok);
  a_close_code :
  assert property (close_code_ok);
  a_skip_code :
  assert property (skip_code_ok);
  a_merge_not_flushed :
  assert property (!merge_in_flush);
  a_sorter_not_flushed :
  assert property (sorter_in_flush == '0);
  a_close_order :
  assert property (close_order_ok);

  a_merge_slot_known :
  assert property (merge_event.valid |-> !$isunknown(merge_event));

  for (genvar port = 0; port < SORTER_EVENT_PORTS; port++) begin : g_port
    a_sorter_slot_known :
    assert property (sorter_events[port].valid |-> !$isunknown(sorter_events[port]));
  end

endmodule
