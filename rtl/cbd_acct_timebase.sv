// Local tick counter, loaded while stopped and checked against the sync pulse while running
module cbd_acct_timebase
  import cbd_pkg::*;
(
    input  logic  i_clk,
    input  logic  i_rst_n,
    input  tick_t i_time_set,
    input  logic  i_time_load,
    input  logic  i_time_sync,
    input  logic  i_active,
    output logic  o_sync_mismatch,
    output tick_t o_now
);

  tick_t now_r;
  logic  load;
  logic  check_r;
  tick_t check_time_r;
  logic  mismatch_r;

  assign load = i_time_load || (i_time_sync && !i_active);

  // Counter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else if (load) begin
      now_r <= i_time_set;
    end else begin
      now_r <= now_r + TICK_W'(1);
    end
  end

  // The tick after a sync pulse must read TIME_SET, as it would after a load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r    <= 1'b0;
      mismatch_r <= 1'b0;
    end else begin
      check_r    <= i_time_sync && i_active;
      mismatch_r <= check_r && now_r != check_time_r;
    end
  end

  always_ff @(posedge i_clk) begin
    check_time_r <= i_time_set;
  end

  assign o_sync_mismatch = mismatch_r;
  assign o_now           = now_r;

`ifndef SYNTHESIS
  a_load_only_while_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_time_load |-> !i_active);
`endif

endmodule
