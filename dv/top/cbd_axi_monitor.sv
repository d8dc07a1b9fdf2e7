// Protocol checks and stall count on the host memory master
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module cbd_axi_monitor
  import cbd_pkg::*;
(
  input logic                    i_clk,
  input logic                    i_rst_n,
  input longint                  i_cycle,
  input logic                    i_awvalid,
  input logic                    i_awready,
  input logic [AXI_ID_W-1:0]     i_awid,
  input logic [HOST_ADDR_W-1:0]  i_awaddr,
  input logic [7:0]              i_awlen,
  input logic [2:0]              i_awsize,
  input logic [1:0]              i_awburst,
  input logic [3:0]              i_awcache,
  input logic [2:0]              i_awprot,
  input logic                    i_wvalid,
  input logic                    i_wready,
  input logic [AXI_DATA_W-1:0]   i_wdata,
  input logic [AXI_DATA_W/8-1:0] i_wstrb,
  input logic                    i_wlast,
  input logic                    i_bvalid,
  input logic                    i_bready,
  input logic [AXI_ID_W-1:0]     i_bid,
  input logic [1:0]              i_bresp,

  // Records handed to the DMA, list-mode and frame
  input logic                    i_lm_valid,
  input logic [RECORD_W-1:0]     i_lm_record,
  input logic                    i_fr_valid,
  input logic                    i_fr_ready,
  input logic [RECORD_W-1:0]     i_fr_record
);

  localparam int          OUTSTANDING_MAX = 4;
  localparam int          PAGE_BYTES = 4096;
  localparam logic [2:0]  SIZE_16_BYTES = 3'd4;
  localparam logic [1:0]  BURST_INCR = 2'b01;
  localparam logic [3:0]  CACHE_MODIFIABLE = 4'b0011;

  int unsigned     errors = 0;

  // DMA stall ticks, over the whole run and as spans of cycles
  longint unsigned stall_ticks = 0;
  longint          stall_first[$];
  longint          stall_last[$];

  // Bursts outstanding when each reset began
  longint          reset_cycle[$];
  longint unsigned reset_bursts[$];
  logic            rst_n_previous = 1'b0;

  // Burst bookkeeping since the last reset
  longint unsigned addresses = 0;
  longint unsigned last_beats = 0;
  longint unsigned responses = 0;
  int unsigned     burst_length[$];
  int unsigned     burst_beats[$];
  int unsigned     beats = 0;

  // Events for coverage
  longint unsigned bursts_total = 0;
  longint unsigned error_responses = 0;

  // Burst log over the whole run, in address order. A burst cut by reset keeps -1 for what it
  // never reached.
  typedef struct {
    longint                 issue;
    longint                 accept;
    logic [HOST_ADDR_W-1:0] addr;
    int unsigned            length;
    longint                 last;
    longint                 response;
    logic [1:0]             resp;
  } burst_t;

  burst_t              bursts[$];
  logic [RECORD_W-1:0] beat_data[$][$];
  longint              aw_pending_since = -1;
  int unsigned         next_address = 0;
  int unsigned         next_data = 0;
  int unsigned         next_response = 0;

  // Records handed to the DMA, with the cycle and ring of each
  longint              record_cycle[$];
  bit                  record_frame[$];
  logic [RECORD_W-1:0] record_data[$];

  wire [63:0] outstanding = addresses - responses;
  wire [63:0] completed = (addresses < last_beats) ? addresses : last_beats;
  wire [12:0] burst_end = 13'(i_awaddr[11:0]) + 13'((int'(i_awlen) + 1) * RECORD_BYTES);

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d axi: %s", i_cycle, message);
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n && ((i_awvalid && !i_awready) || (i_wvalid && !i_wready))) begin
      stall_ticks <= stall_ticks + 1;
      if (stall_last.size() != 0 && stall_last[stall_last.size()-1] == i_cycle - 1) begin
        stall_last[stall_last.size()-1] = i_cycle;
      end else begin
        stall_first.push_back(i_cycle);
        stall_last.push_back(i_cycle);
      end
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n && i_lm_valid) begin
      record_cycle.push_back(i_cycle);
      record_frame.push_back(1'b0);
      record_data.push_back(i_lm_record);
    end
    if (i_rst_n && i_fr_valid && i_fr_ready) begin
      record_cycle.push_back(i_cycle);
      record_frame.push_back(1'b1);
      record_data.push_back(i_fr_record);
    end
  end

  // Burst log. W beats may come ahead of their address, so the beats go to the oldest burst
  // still missing WLAST and open one when no address has been taken for them yet.
  function automatic void open_burst();
    burst_t burst;
    logic [RECORD_W-1:0] none[$];
    burst = '{issue: -1, accept: -1, addr: '0, length: 0, last: -1, response: -1, resp: 2'b00};
    bursts.push_back(burst);
    beat_data.push_back(none);
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_pending_since = -1;
      next_address = bursts.size();
      next_data = bursts.size();
      next_response = bursts.size();
    end else begin
      if (i_awvalid && aw_pending_since < 0) aw_pending_since = i_cycle;
      if (i_awvalid && i_awready) begin
        if (next_address == bursts.size()) open_burst();
        bursts[next_address].issue = aw_pending_since;
        bursts[next_address].accept = i_cycle;
        bursts[next_address].addr = i_awaddr;
        bursts[next_address].length = int'(i_awlen) + 1;
        next_address++;
        aw_pending_since = -1;
      end
      if (i_wvalid && i_wready) begin
        if (next_data == bursts.size()) open_burst();
        beat_data[next_data].push_back(i_wdata);
        if (i_wlast) begin
          bursts[next_data].last = i_cycle;
          next_data++;
        end
      end
      if (i_bvalid && i_bready && next_response < bursts.size()) begin
        bursts[next_response].response = i_cycle;
        bursts[next_response].resp = i_bresp;
        next_response++;
      end
    end
  end

  // The counts below still hold their values in the first reset cycle
  always @(posedge i_clk) begin
    if (!i_rst_n && rst_n_previous) begin
      reset_cycle.push_back(i_cycle);
      reset_bursts.push_back(outstanding);
    end
    rst_n_previous <= i_rst_n;
  end

  // AWLEN against the beats up to WLAST. W may run ahead of AW, so both sides queue.
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      addresses <= 0;
      last_beats <= 0;
      responses <= 0;
      burst_length.delete();
      burst_beats.delete();
      beats = 0;
    end else begin
      if (i_awvalid && i_awready) begin
        addresses <= addresses + 1;
        bursts_total <= bursts_total + 1;
        burst_length.push_back(int'(i_awlen) + 1);
      end
      if (i_wvalid && i_wready) begin
        beats = beats + 1;
        if (i_wlast) begin
          last_beats <= last_beats + 1;
          burst_beats.push_back(beats);
          beats = 0;
        end
      end
      if (i_bvalid && i_bready) begin
        responses <= responses + 1;
        if (i_bresp != 2'b00) error_responses <= error_responses + 1;
      end

      while (burst_length.size() != 0 && burst_beats.size() != 0) begin
        if (burst_length[0] != burst_beats[0]) begin
          error($sformatf("burst of AWLEN+1 = %0d ended by WLAST after %0d beats",
                          burst_length[0], burst_beats[0]));
        end
        void'(burst_length.pop_front());
        void'(burst_beats.pop_front());
      end
      if (burst_length.size() != 0 && beats > burst_length[0]) begin
        error($sformatf("no WLAST on beat %0d of a %0d-beat burst", burst_length[0],
                        burst_length[0]));
        beats = 0;
        void'(burst_length.pop_front());
      end
    end
  end

`ifndef SYNTHESIS
  // Nothing moves in reset
  a_quiet_in_reset: assert property (@(posedge i_clk)
    !i_rst_n |-> !i_awvalid && !i_wvalid && !i_bready)
  else error("AWVALID, WVALID or BREADY high in reset");

  a_known: assert property (@(posedge i_clk)
    i_rst_n |-> !$isunknown({i_awvalid, i_wvalid, i_bready}))
  else error("control output unknown after reset");

  // Handshake stability
  a_aw_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !i_awready |=> i_awvalid && $stable(i_awaddr) && $stable(i_awlen) &&
                                $stable(i_awid))
  else error("AW dropped or changed before AWREADY");

  a_w_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !i_wready |=> i_wvalid && $stable(i_wdata) && $stable(i_wlast))
  else error("W dropped or changed before WREADY");

  a_b_stable: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid && !i_bready |=> i_bvalid && $stable(i_bresp) && $stable(i_bid))
  else error("B dropped or changed before BREADY");

  // Address channel contents
  a_aw_fixed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awid == '0 && i_awsize == SIZE_16_BYTES && i_awburst == BURST_INCR &&
                  i_awcache == CACHE_MODIFIABLE && i_awprot == '0)
  else error($sformatf("AW fields id %0d size %0d burst %0d cache %0d prot %0d", i_awid, i_awsize,
                       i_awburst, i_awcache, i_awprot));

  a_aw_aligned: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> i_awaddr[3:0] == '0 && i_awlen < 8'(BURST_MAX))
  else error($sformatf("AWADDR 0x%0h or AWLEN %0d", i_awaddr, i_awlen));

  a_aw_page: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid |-> int'(burst_end) <= PAGE_BYTES)
  else error($sformatf("burst at 0x%0h of %0d beats crosses 4 KB", i_awaddr, int'(i_awlen) + 1));

  a_w_strobes: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid |-> &i_wstrb)
  else error("WSTRB not all ones");

  a_w_known: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid |-> !$isunknown({i_wdata, i_wlast}))
  else error("W payload unknown");

  // Responses in order, one per completed burst, with bounded bursts in flight
  a_b_owed: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bvalid |-> completed > responses && i_bid == '0)
  else error("write response without a completed burst");

  a_outstanding: assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && i_awready |-> outstanding - 64'(i_bvalid && i_bready) < 64'(OUTSTANDING_MAX))
  else error($sformatf("more than %0d bursts outstanding", OUTSTANDING_MAX));
`endif

endmodule
