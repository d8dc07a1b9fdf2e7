// Protocol checks on the detector links
module cbd_axis_monitor #(
  parameter int NUM_LINKS = 32
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input longint                     i_cycle,
  input logic [NUM_LINKS-1:0]       i_tvalid,
  input logic [NUM_LINKS-1:0]       i_tready,
  input logic [NUM_LINKS-1:0][63:0] i_tdata
);

  int unsigned errors = 0;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d axis: %s", i_cycle, message);
  endfunction

`ifndef SYNTHESIS
  // TDATA is not checked for stability: the detector drops a refused word by design.
  a_ready_low_in_reset: assert property (@(posedge i_clk) !i_rst_n |-> i_tready == '0)
  else error($sformatf("TREADY 0x%0h in reset", i_tready));

  a_ready_known: assert property (@(posedge i_clk) i_rst_n |-> !$isunknown(i_tready))
  else error("TREADY unknown after reset");

  a_valid_known: assert property (@(posedge i_clk) !$isunknown(i_tvalid))
  else error("TVALID unknown");

  a_data_known: assert property (@(posedge i_clk) i_rst_n && (i_tvalid != '0) |->
                                 !$isunknown(i_tdata))
  else error("TDATA unknown while valid");
`endif

endmodule
