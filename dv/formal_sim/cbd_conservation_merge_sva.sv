// Merge conservation checks as concurrent assertions, bound into the merge proof wrapper
module cbd_conservation_merge_sva
  import cbd_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int NUM_FRAMES = 4,
    parameter int TALLY_W = 4
) (
    input logic i_clk,
    input logic checks_on,
    input logic drained,
    input logic release_slot_ok,
    input logic close_ok,
    input logic code_ok,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] in_nxt,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] released_nxt,
    input logic [NUM_LINKS-1:0][TALLY_W-1:0] late_nxt,
    input logic [NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] framed_nxt,
    input logic [NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] landed_nxt
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!checks_on); a_release_slot :
  assert property (release_slot_ok);
  a_close :
  assert property (close_ok);
  a_code :
  assert property (code_ok);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    // Each single is released or counted late, once
    a_bounded :
    assert property (released_nxt[link] + late_nxt[link] <= in_nxt[link]);
    a_complete :
    assert property (drained |-> released_nxt[link] + late_nxt[link] == in_nxt[link]);

    for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
      a_landed :
      assert property (landed_nxt[link][f] <= framed_nxt[link][f]);
    end
  end

endmodule
