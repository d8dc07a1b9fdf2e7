// Protocol checks on the register slave
// verilator lint_off PROCASSINIT
module cbd_axil_monitor #(
  parameter int ADDR_W = 16
) (
  input logic              i_clk,
  input logic              i_rst_n,
  input longint            i_cycle,
  input logic              i_awvalid,
  input logic              i_awready,
  input logic [ADDR_W-1:0] i_awaddr,
  input logic              i_wvalid,
  input logic              i_wready,
  input logic [31:0]       i_wdata,
  input logic [3:0]        i_wstrb,
  input logic              i_bvalid,
  input logic              i_bready,
  input logic [1:0]        i_bresp,
  input logic              i_arvalid,
  input logic              i_arready,
  input logic [ADDR_W-1:0] i_araddr,
  input logic              i_rvalid,
  input logic              i_rready,
  input logic [31:0]       i_rdata,
  input logic [1:0]        i_rresp
);

  int unsigned errors = 0;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d axil: %s", i_cycle, message);
  endfunction

  // Requests still owed a response
  longint unsigned addresses = 0;
  longint unsigned data_beats = 0;
  longint unsigned write_responses = 0;
  longint unsigned reads = 0;
  longint unsigned read_responses = 0;

  wire [63:0] writes_owed = ((addresses < data_beats) ? addresses : data_beats) - write_responses;
  wire [63:0] reads_owed = reads - read_responses;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      addresses       <= 0;
      data_beats      <= 0;
      write_responses <= 0;
      reads           <= 0;
      read_responses  <= 0;
    end else begin
      if (i_awvalid && i_awready) addresses <= addresses + 1;
      if (i_wvalid && i_wready) data_beats <= data_beats + 1;
      if (i_bvalid && i_bready) write_responses <= write_responses + 1;
      if (i_arvalid && i_arready) reads <= reads + 1;
      if (i_rvalid && i_rready) read_responses <= read_responses + 1;
    end
  end

`ifndef SYNTHESIS
  // Nothing moves in reset
  a_quiet_in_reset: assert property (@(posedge i_clk)
    !i_rst_n |-> !i_awready && !i_wready && !i_arready && !i_bvalid && !i_rvalid)
  else error("ready or response valid in reset");

  a_master_quiet_in_reset: assert property (@(posedge i_clk)
    !i_rst_n |-> !i_awvalid && !i_wvalid && !i_arvalid)
  else error("AWVALID, WVALID or ARVALID high in reset");

  a_known: assert property (@(posedge i_clk)
    i_rst_n |-> !$isunknown({i_awready, i_wready, i_arready, i_bvalid, i_rvalid}))
  else error("control output unknown after reset");

  a_response_known: assert property (@(posedge i_clk)
    i_rst_n && i_bvalid |-> !$isunknown(i_bresp))
  else error("BRESP unknown");

  a_read_data_known: assert property (@(posedge i_clk)
    i_rst_n && i_rvalid |-> !$isunknown({i_rresp, i_rdata}))
  else error("RDATA or RRESP unknown");

  // Master side
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !i_awready |=> i_awvalid && $stable(i_awaddr))
  else error("AW dropped or changed before AWREADY");

  a_w_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !i_wready |=> i_wvalid && $stable(i_wdata) && $stable(i_wstrb))
  else error("W dropped or changed before WREADY");

  a_ar_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !i_arready |=> i_arvalid && $stable(i_araddr))
  else error("AR dropped or changed before ARREADY");

  // Slave side
  a_b_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !i_bready |=> i_bvalid && $stable(i_bresp))
  else error("B dropped or changed before BREADY");

  a_r_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid && !i_rready |=> i_rvalid && $stable(i_rdata) && $stable(i_rresp))
  else error("R dropped or changed before RREADY");

  // One response per request
  a_b_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid |-> writes_owed != 0)
  else error("write response without a write");

  a_r_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid |-> reads_owed != 0)
  else error("read response without a read");

  a_bresp_code: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid |-> i_bresp inside {2'b00, 2'b10})
  else error("BRESP neither OKAY nor SLVERR");

  a_rresp_code: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rvalid |-> i_rresp inside {2'b00, 2'b10})
  else error("RRESP neither OKAY nor SLVERR");
`endif

endmodule
