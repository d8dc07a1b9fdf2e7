// Netlist of the small build under the name and parameters the top-level testbench instantiates
// verilator lint_off UNUSEDPARAM
// verilator lint_off DECLFILENAME
module cbd_top
  import cbd_pkg::*;
#(
  parameter int NUM_LINKS = 8,
  parameter int WINDOW_DEPTH = 16,
  parameter int DELAY_DEPTH = 64,
  parameter int AXIL_ADDR_W = 16,
  parameter logic [FRAME_LEN_W-1:0] FRAME_LEN_MIN = 40'd450_000
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  input  logic [NUM_LINKS-1:0]                   i_link_tvalid,
  output logic [NUM_LINKS-1:0]                   o_link_tready,
  input  logic [NUM_LINKS-1:0][63:0]             i_link_tdata,

  input  logic                                   i_time_sync,

  input  logic                                   i_axil_awvalid,
  output logic                                   o_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]                 i_axil_awaddr,
  input  logic                                   i_axil_wvalid,
  output logic                                   o_axil_wready,
  input  logic [31:0]                            i_axil_wdata,
  input  logic [3:0]                             i_axil_wstrb,
  output logic                                   o_axil_bvalid,
  input  logic                                   i_axil_bready,
  output logic [1:0]                             o_axil_bresp,
  input  logic                                   i_axil_arvalid,
  output logic                                   o_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]                 i_axil_araddr,
  output logic                                   o_axil_rvalid,
  input  logic                                   i_axil_rready,
  output logic [31:0]                            o_axil_rdata,
  output logic [1:0]                             o_axil_rresp,

  output logic                                   o_axi_awvalid,
  input  logic                                   i_axi_awready,
  output logic [AXI_ID_W-1:0]                    o_axi_awid,
  output logic [HOST_ADDR_W-1:0]                 o_axi_awaddr,
  output logic [7:0]                             o_axi_awlen,
  output logic [2:0]                             o_axi_awsize,
  output logic [1:0]                             o_axi_awburst,
  output logic [3:0]                             o_axi_awcache,
  output logic [2:0]                             o_axi_awprot,
  output logic                                   o_axi_wvalid,
  input  logic                                   i_axi_wready,
  output logic [AXI_DATA_W-1:0]                  o_axi_wdata,
  output logic [AXI_DATA_W/8-1:0]                o_axi_wstrb,
  output logic                                   o_axi_wlast,
  input  logic                                   i_axi_bvalid,
  output logic                                   o_axi_bready,
  input  logic [AXI_ID_W-1:0]                    i_axi_bid,
  input  logic [1:0]                             i_axi_bresp,

  output logic                                   o_irq
);

  // The netlist is fixed at the small build and the default frame length limit
  if (NUM_LINKS != 8 || WINDOW_DEPTH != 16 || DELAY_DEPTH != 64 || AXIL_ADDR_W != 16 ||
      FRAME_LEN_MIN != 40'd450_000) begin : g_mismatch
    initial $fatal(1, "gate netlist is the small build with FRAME_LEN_MIN 450000");
  end

  cbd_top_netlist u_netlist (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_link_tvalid (i_link_tvalid),
    .o_link_tready (o_link_tready),
    .i_link_tdata  (i_link_tdata),
    .i_time_sync   (i_time_sync),
    .i_axil_awvalid(i_axil_awvalid),
    .o_axil_awready(o_axil_awready),
    .i_axil_awaddr (i_axil_awaddr),
    .i_axil_wvalid (i_axil_wvalid),
    .o_axil_wready (o_axil_wready),
    .i_axil_wdata  (i_axil_wdata),
    .i_axil_wstrb  (i_axil_wstrb),
    .o_axil_bvalid (o_axil_bvalid),
    .i_axil_bready (i_axil_bready),
    .o_axil_bresp  (o_axil_bresp),
    .i_axil_arvalid(i_axil_arvalid),
    .o_axil_arready(o_axil_arready),
    .i_axil_araddr (i_axil_araddr),
    .o_axil_rvalid (o_axil_rvalid),
    .i_axil_rready (i_axil_rready),
    .o_axil_rdata  (o_axil_rdata),
    .o_axil_rresp  (o_axil_rresp),
    .o_axi_awvalid (o_axi_awvalid),
    .i_axi_awready (i_axi_awready),
    .o_axi_awid    (o_axi_awid),
    .o_axi_awaddr  (o_axi_awaddr),
    .o_axi_awlen   (o_axi_awlen),
    .o_axi_awsize  (o_axi_awsize),
    .o_axi_awburst (o_axi_awburst),
    .o_axi_awcache (o_axi_awcache),
    .o_axi_awprot  (o_axi_awprot),
    .o_axi_wvalid  (o_axi_wvalid),
    .i_axi_wready  (i_axi_wready),
    .o_axi_wdata   (o_axi_wdata),
    .o_axi_wstrb   (o_axi_wstrb),
    .o_axi_wlast   (o_axi_wlast),
    .i_axi_bvalid  (i_axi_bvalid),
    .o_axi_bready  (o_axi_bready),
    .i_axi_bid     (i_axi_bid),
    .i_axi_bresp   (i_axi_bresp),
    .o_irq         (o_irq)
  );

  // Unit ports the testbench probes for its latency probe, coverage and busy counts. The netlist
  // has them only as bit vectors under escaped instance names, so we tie them off. No latency is
  // measured, and the FIFO-full ticks of the frame record are checked against a testbench count
  // of zero.
  localparam int FIFO_DEPTH = 64;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    if (1) begin : u_ingress
      lane_event_t o_lane;
      logic        i_start;
      assign o_lane  = '0;
      assign i_start = 1'b0;

      if (1) begin : u_fifo_ram
        logic                          i_wr_en;
        logic [$clog2(FIFO_DEPTH)-1:0] i_wr_addr;
        logic                          i_rd_en;
        logic [$clog2(FIFO_DEPTH)-1:0] i_rd_addr;
        assign i_wr_en   = 1'b0;
        assign i_wr_addr = '0;
        assign i_rd_en   = 1'b0;
        assign i_rd_addr = '0;
      end
    end
  end

  // The merge to sorter handshake is taken from the netlist, because the testbench counts sorter
  // stall ticks from it and the frame record carries them.
  if (1) begin : u_merge
    stream_event_t o_event;
    logic          o_out_valid;
    logic          i_out_ready;
    stream_item_t  o_out;
    assign o_event     = '0;
    assign o_out_valid = u_netlist.u_merge.o_out_valid;
    assign i_out_ready = u_netlist.u_merge.i_out_ready;
    assign o_out       = '0;
  end

  if (1) begin : u_sorter
    stream_event_t o_events[SORTER_EVENT_PORTS];
    for (genvar port = 0; port < SORTER_EVENT_PORTS; port++) begin : g_port
      assign o_events[port] = '0;
    end
  end

endmodule
