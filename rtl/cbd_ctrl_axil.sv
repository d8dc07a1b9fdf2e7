// AXI4-Lite register slave. Each channel has a one-entry holding register, and we hand one access
// at a time to the register file, a read before a write when both are waiting. A channel stays
// closed from its handshake until the response of its access has been taken, so a read accepted
// in the same cycle as a write always sees the registers as they were before that write.
module cbd_ctrl_axil #(
    parameter int ADDR_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite
    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [ADDR_W-1:0] i_awaddr,
    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [      31:0] i_wdata,
    input  logic [       3:0] i_wstrb,
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [       1:0] o_bresp,
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [ADDR_W-1:0] i_araddr,
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [      31:0] o_rdata,
    output logic [       1:0] o_rresp,

    // Register file
    output logic              o_rd_req,
    output logic [ADDR_W-1:0] o_rd_addr,
    input  logic              i_rd_done,
    input  logic [      31:0] i_rd_data,
    input  logic              i_rd_error,
    output logic              o_wr_req,
    output logic [ADDR_W-1:0] o_wr_addr,
    output logic [      31:0] o_wr_data,
    output logic [       3:0] o_wr_strb,
    input  logic              i_wr_done,
    input  logic              i_wr_error
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  logic              ar_full_r;
  logic [ADDR_W-1:0] ar_addr_r;
  logic              aw_full_r;
  logic [ADDR_W-1:0] aw_addr_r;
  logic              w_full_r;
  logic [      31:0] w_data_r;
  logic [       3:0] w_strb_r;
  logic              busy_r;
  logic              rvalid_r;
  logic [      31:0] rdata_r;
  logic [       1:0] rresp_r;
  logic              bvalid_r;
  logic [       1:0] bresp_r;

  logic              ar_take;
  logic              aw_take;
  logic              w_take;
  logic              r_take;
  logic              b_take;
  logic              rd_start;
  logic              wr_start;

  // Channel handshakes
  assign o_arready = !ar_full_r && i_rst_n;
  assign o_awready = !aw_full_r && i_rst_n;
  assign o_wready  = !w_full_r && i_rst_n;
  assign ar_take   = i_arvalid && o_arready;
  assign aw_take   = i_awvalid && o_awready;
  assign w_take    = i_wvalid && o_wready;
  assign r_take    = o_rvalid && i_rready;
  assign b_take    = o_bvalid && i_bready;

  // One access at a time, reads first
  assign rd_start  = !busy_r && ar_full_r;
  assign wr_start  = !busy_r && !ar_full_r && aw_full_r && w_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_full_r <= 1'b0;
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      busy_r    <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_full_r <= 1'b1;
      end else if (r_take) begin
        ar_full_r <= 1'b0;
      end
      if (aw_take) begin
        aw_full_r <= 1'b1;
      end else if (b_take) begin
        aw_full_r <= 1'b0;
      end
      if (w_take) begin
        w_full_r <= 1'b1;
      end else if (b_take) begin
        w_full_r <= 1'b0;
      end
      if (rd_start || wr_start) begin
        busy_r <= 1'b1;
      end else if (r_take || b_take) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      ar_addr_r <= i_araddr;
    end
    if (aw_take) begin
      aw_addr_r <= i_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_wdata;
      w_strb_r <= i_wstrb;
    end
  end

  assign o_rd_req  = rd_start;
  assign o_rd_addr = ar_addr_r;
  assign o_wr_req  = wr_start;
  assign o_wr_addr = aw_addr_r;
  assign o_wr_data = w_data_r;
  assign o_wr_strb = w_strb_r;

  // Responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
      rdata_r  <= '0;
      rresp_r  <= RESP_OKAY;
      bvalid_r <= 1'b0;
      bresp_r  <= RESP_OKAY;
    end else begin
      if (i_rd_done) begin
        rvalid_r <= 1'b1;
        rdata_r  <= i_rd_error ? 32'd0 : i_rd_data;
        rresp_r  <= i_rd_error ? RESP_SLVERR : RESP_OKAY;
      end else if (r_take) begin
        rvalid_r <= 1'b0;
      end
      if (i_wr_done) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_wr_error ? RESP_SLVERR : RESP_OKAY;
      end else if (b_take) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  assign o_rvalid = rvalid_r && i_rst_n;
  assign o_rdata  = rdata_r;
  assign o_rresp  = rresp_r;
  assign o_bvalid = bvalid_r && i_rst_n;
  assign o_bresp  = bresp_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Accesses handed on and not yet answered
  logic [1:0] reads_open_r;
  logic [1:0] writes_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r  <= '0;
      writes_open_r <= '0;
    end else begin
      reads_open_r <= reads_open_r + 2'(ar_take) - 2'(r_take);
      writes_open_r <= writes_open_r + 2'(aw_take && w_take || aw_take && w_full_r ||
          w_take && aw_full_r) - 2'(b_take);
    end
  end

  a_quiet_in_reset :
  assert property (!i_rst_n |-> !o_arready && !o_awready && !o_wready && !o_rvalid && !o_bvalid);

  a_rvalid_held :
  assert property (disable iff (!i_rst_n) o_rvalid && !i_rready |=> o_rvalid && $stable(
      o_rdata
  ) && $stable(
      o_rresp
  ));

  a_bvalid_held :
  assert property (disable iff (!i_rst_n) o_bvalid && !i_bready |=> o_bvalid && $stable(o_bresp));

  a_read_answered_once :
  assert property (disable iff (!i_rst_n) o_rvalid |-> reads_open_r == 2'd1);

  a_write_answered_once :
  assert property (disable iff (!i_rst_n) o_bvalid |-> writes_open_r == 2'd1);

  a_one_read_open :
  assert property (disable iff (!i_rst_n) reads_open_r <= 2'd1);

  a_one_write_open :
  assert property (disable iff (!i_rst_n) writes_open_r <= 2'd1);

  a_one_access_at_a_time :
  assert property (disable iff (!i_rst_n) !(i_rd_done && i_wr_done) && !(o_rvalid && o_bvalid));

  a_done_only_when_busy :
  assert property (disable iff (!i_rst_n) (i_rd_done || i_wr_done) |-> busy_r && !o_rvalid
      && !o_bvalid);
`endif

endmodule
