// Ingress conservation checks as concurrent assertions, bound into the ingress proof wrapper
module cbd_conservation_ingress_sva
  import cbd_pkg::*;
#(
    parameter int QUEUE_W = 3
) (
    input logic i_clk,
    input logic checks_on,
    input logic drained,
    input logic single_out,
    input logic drop_out,
    input logic dead_out,
    input logic accounted_ok,
    input logic idle_ok,
    input logic single_ok,
    input logic drop_ok,
    input logic dead_ok,
    input logic order_ok,
    input logic flush_ok,
    input logic [QUEUE_W-1:0] single_count_r,
    input logic [QUEUE_W-1:0] drop_count_r,
    input logic [QUEUE_W-1:0] dead_count_r
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!checks_on);

  // Every single taken is either inside the ingress or has left exactly once
  a_accounted :
  assert property (accounted_ok);
  a_idle :
  assert property (idle_ok);

  // Every output matches the next expected single, order drop or dead-tick event
  a_single :
  assert property (single_out |-> single_ok);
  a_drop :
  assert property (drop_out |-> drop_ok);
  a_dead :
  assert property (dead_out |-> dead_ok);
  a_order :
  assert property (order_ok);
  a_flush :
  assert property (flush_ok);

  // Nothing is left behind once drained
  a_complete :
  assert property (drained |-> single_count_r == '0 && drop_count_r == '0 && dead_count_r == '0);

endmodule
