// AXI4-Lite master with a task interface, one access at a time
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module cbd_axil_master #(
  parameter int ADDR_W = 16
) (
  input  logic              i_clk,
  input  logic              i_rst_n,

  output logic              o_awvalid,
  input  logic              i_awready,
  output logic [ADDR_W-1:0] o_awaddr,
  output logic              o_wvalid,
  input  logic              i_wready,
  output logic [31:0]       o_wdata,
  output logic [3:0]        o_wstrb,
  input  logic              i_bvalid,
  output logic              o_bready,
  input  logic [1:0]        i_bresp,
  output logic              o_arvalid,
  input  logic              i_arready,
  output logic [ADDR_W-1:0] o_araddr,
  input  logic              i_rvalid,
  output logic              o_rready,
  input  logic [31:0]       i_rdata,
  input  logic [1:0]        i_rresp
);

  // Ownership
  bit              busy = 1'b0;
  int unsigned     urgent_waiting = 0;

  // Cycles spent by the access in flight, for the watchdog
  bit              active = 1'b0;
  longint unsigned active_cycles = 0;
  longint unsigned accesses = 0;

  initial begin
    o_awvalid = 1'b0;
    o_awaddr  = '0;
    o_wvalid  = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_bready  = 1'b0;
    o_arvalid = 1'b0;
    o_araddr  = '0;
    o_rready  = 1'b0;
  end

  always @(posedge i_clk) begin
    if (active) active_cycles++;
    else active_cycles = 0;
  end

  // Callers take the master around each access. An urgent caller (the register stimulus) goes
  // ahead of the host model so that its accesses keep their cycles.
  task automatic claim(bit urgent);
    if (urgent) urgent_waiting++;
    while (busy || (!urgent && urgent_waiting != 0)) @(posedge i_clk);
    if (urgent) urgent_waiting--;
    busy = 1'b1;
  endtask

  task automatic hand_back();
    busy = 1'b0;
  endtask

  // Outputs change only at falling edges, away from the DUT. A finished access is cleared at
  // the next falling edge unless another access has already taken the bus there.
  bit clear_pending = 1'b0;

  always @(negedge i_clk) begin
    if (clear_pending) begin
      o_awvalid = 1'b0;
      o_wvalid  = 1'b0;
      o_bready  = 1'b0;
      o_arvalid = 1'b0;
      o_rready  = 1'b0;
      clear_pending = 1'b0;
    end
  end

  // Called at a rising edge, the access is seen from the next one, so an access issued at the
  // last edge of reset is seen in the first cycle after it. The testbench sets i_rst_n right
  // after a rising edge, so at the falling edge it already shows the next cycle. We use that to
  // keep every valid low in reset and to abandon an access that reset cuts.
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic [1:0] resp, output bit aborted);
    bit address_done = 1'b0;
    bit data_done = 1'b0;

    aborted = 1'b0;
    resp = 2'b00;
    active = 1'b1;
    accesses++;
    @(negedge i_clk);
    clear_pending = 1'b0;
    if (!i_rst_n) begin
      aborted = 1'b1;
      active = 1'b0;
      return;
    end
    o_awvalid = 1'b1;
    o_awaddr  = addr;
    o_wvalid  = 1'b1;
    o_wdata   = data;
    o_wstrb   = strb;
    o_bready  = 1'b1;

    forever begin
      @(posedge i_clk);
      if (o_awvalid && i_awready) address_done = 1'b1;
      if (o_wvalid && i_wready) data_done = 1'b1;
      if (o_bready && i_bvalid) begin
        resp = i_bresp;
        break;
      end

      @(negedge i_clk);
      if (!i_rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (address_done) o_awvalid = 1'b0;
      if (data_done) o_wvalid = 1'b0;
    end

    if (aborted) begin
      o_awvalid = 1'b0;
      o_wvalid  = 1'b0;
      o_bready  = 1'b0;
    end else begin
      clear_pending = 1'b1;
    end
    active = 1'b0;
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp, output bit aborted);
    bit address_done = 1'b0;

    aborted = 1'b0;
    data = '0;
    resp = 2'b00;
    active = 1'b1;
    accesses++;
    @(negedge i_clk);
    clear_pending = 1'b0;
    if (!i_rst_n) begin
      aborted = 1'b1;
      active = 1'b0;
      return;
    end
    o_arvalid = 1'b1;
    o_araddr  = addr;
    o_rready  = 1'b1;

    forever begin
      @(posedge i_clk);
      if (o_arvalid && i_arready) address_done = 1'b1;
      if (o_rready && i_rvalid) begin
        data = i_rdata;
        resp = i_rresp;
        break;
      end

      @(negedge i_clk);
      if (!i_rst_n) begin
        aborted = 1'b1;
        break;
      end
      if (address_done) o_arvalid = 1'b0;
    end

    if (aborted) begin
      o_arvalid = 1'b0;
      o_rready  = 1'b0;
    end else begin
      clear_pending = 1'b1;
    end
    active = 1'b0;
  endtask

endmodule
