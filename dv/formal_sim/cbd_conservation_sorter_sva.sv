// Sorter conservation checks as concurrent assertions, bound into the sorter proof wrapper
module cbd_conservation_sorter_sva
  import cbd_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int NUM_SLOTS = 4,
    parameter int TALLY_W   = 4
) (
    input logic i_clk,
    input logic checks_on,
    input logic drained,
    input logic close_out,
    input logic closing_bank,
    input logic codes_ok,
    input logic marker_ok,
    input logic [NUM_LINKS-1:0][NUM_SLOTS-1:0][TALLY_W-1:0] in_nxt,
    input logic [NUM_LINKS-1:0][NUM_SLOTS-1:0][TALLY_W-1:0] out_nxt,
    input logic [NUM_LINKS-1:0][NUM_SLOTS-1:0][TALLY_W-1:0] before_marker_r
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!checks_on); a_codes :
  assert property (codes_ok);
  a_marker :
  assert property (marker_ok);

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      // At most one outcome per single, with its own slot, and exactly one once drained
      a_bounded :
      assert property (out_nxt[link][slot] <= in_nxt[link][slot]);
      a_complete :
      assert property (drained |-> out_nxt[link][slot] == in_nxt[link][slot]);

      // Singles of the next frame can be ahead of the marker with their windows still open, and
      // they count in the other bank, so only the slots of the closing bank are held to the marker.
      a_before_marker :
      assert property (close_out && (slot % 2 == 32'(closing_bank)) |->
                       out_nxt[link][slot] >= before_marker_r[link][slot]);
    end
  end

endmodule
