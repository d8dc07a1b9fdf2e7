// AXI4-Stream rules on the detector links, bound to cbd_top
module cbd_axis_monitor #(
  parameter int NUM_LINKS = 32
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input logic [NUM_LINKS-1:0]       i_tvalid,
  input logic [NUM_LINKS-1:0]       i_tready,
  input logic [NUM_LINKS-1:0][63:0] i_tdata
);

  int unsigned errors = 0;

  function automatic void error(int link, string message);
    errors++;
    if (errors <= 20) $display("ERROR %0t axis link %0d: %s", $time, link, message);
  endfunction

`ifndef SYNTHESIS
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> i_tready == '0)
  else error(-1, $sformatf("TREADY 0x%0h in reset", i_tready));

  a_ready_known :
  assert property (@(posedge i_clk) i_rst_n |-> !$isunknown(i_tready))
  else error(-1, "TREADY unknown after reset");

  // The detectors are not reset with the block, so the source rules hold through its reset too
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    a_valid_known :
    assert property (@(posedge i_clk) !$isunknown(i_tvalid[link]))
    else error(link, "TVALID unknown");

    a_data_known :
    assert property (@(posedge i_clk) !$isunknown(i_tdata[link]))
    else error(link, "TDATA unknown");

    a_valid_held :
    assert property (@(posedge i_clk) i_tvalid[link] && !i_tready[link] |=> i_tvalid[link])
    else error(link, "TVALID dropped before the handshake");

    a_data_held :
    assert property (@(posedge i_clk) i_tvalid[link] && !i_tready[link] |=> $stable(i_tdata[link]))
    else error(link, "TDATA changed before the handshake");
  end
`endif

endmodule
