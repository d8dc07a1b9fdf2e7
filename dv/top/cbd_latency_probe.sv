// Decision latency per module, from link arrival to outcome event
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
module cbd_latency_probe
  import cbd_pkg::*;
#(
  parameter int NUM_LINKS = 32
) (
  input logic                       i_clk,
  input logic                       i_rst_n,
  input longint                     i_cycle,
  input logic [NUM_LINKS-1:0]       i_tvalid,
  input logic [NUM_LINKS-1:0]       i_tready,
  input logic [NUM_LINKS-1:0][63:0] i_tdata,
  input lane_event_t                i_lane[NUM_LINKS],
  input stream_event_t              i_merge,
  input stream_event_t              i_sorter[SORTER_EVENT_PORTS]
);

  // Only the first two sorter ports carry outcomes of singles
  localparam int OUTCOME_PORTS = 2;

  // Arrival cycles of the undecided singles of each module, oldest first
  longint          arrival[NUM_LINKS][$];

  longint unsigned latency_max = 0;
  int              latency_max_module = 0;
  longint          latency_max_cycle = 0;
  longint unsigned arrivals = 0;
  longint unsigned decisions = 0;
  longint unsigned unmatched = 0;

  // We match the k-th decision of a module with its k-th arrival. The largest gap is then
  // the smallest B with decided(t) >= arrived(t - B) for every cycle and module.
  function automatic void decide(int module_index);
    longint gap;
    decisions++;
    if (arrival[module_index].size() == 0) begin
      unmatched++;
      if (unmatched <= 5) begin
        $display("NOTE %0d latency probe: outcome for module %0d with no undecided single",
                 i_cycle, module_index);
      end
      return;
    end
    gap = i_cycle - arrival[module_index].pop_front();
    if (longint'(latency_max) < gap) begin
      latency_max = 64'(gap);
      latency_max_module = module_index;
      latency_max_cycle = i_cycle;
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int link = 0; link < NUM_LINKS; link++) arrival[link].delete();
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (i_tvalid[link] && i_tready[link] && i_tdata[link][63:62] == WORD_SINGLE) begin
          arrival[link].push_back(i_cycle);
          arrivals++;
        end
        if (i_lane[link].drop_valid) decide(link);
      end
      if (i_merge.valid) decide(int'(i_merge.module_id));
      for (int port = 0; port < OUTCOME_PORTS; port++) begin
        if (i_sorter[port].valid) decide(int'(i_sorter[port].module_id));
      end
    end
  end

  function automatic longint unsigned undecided();
    longint unsigned count = 0;
    for (int link = 0; link < NUM_LINKS; link++) count += 64'(arrival[link].size());
    return count;
  endfunction

endmodule
