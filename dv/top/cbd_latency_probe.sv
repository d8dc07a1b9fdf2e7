// Decision latency of every single, matched by module and timestamp
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off DECLFILENAME
module cbd_latency_probe
  import cbd_pkg::*;
#(
  parameter int NUM_LINKS = 32
) (
  input logic                                i_clk,
  input logic                                i_rst_n,
  input longint                              i_cycle,
  input logic          [NUM_LINKS-1:0]       i_tvalid,
  input logic          [NUM_LINKS-1:0]       i_tready,
  input logic          [NUM_LINKS-1:0][63:0] i_tdata,
  input lane_event_t                         i_lane      [         NUM_LINKS],
  input stream_event_t                       i_merge,
  input logic                                i_item_valid,
  input logic                                i_item_ready,
  input stream_item_t                        i_item,
  input stream_event_t                       i_sorter    [SORTER_EVENT_PORTS]
);

  localparam int UNITS_PER_TICK = 128;
  localparam int MATCH_W = LINK_W + LINK_TIME_W;
  localparam int QUALIFY_PORT = 0;
  localparam int CLOSE_PORT = 1;
  localparam logic [15:0] ADDR_CONTROL = 16'h010;
  localparam logic [15:0] ADDR_COMMAND = 16'h014;
  localparam logic [15:0] ADDR_SILENT_TIMEOUT = 16'h034;
  localparam logic [15:0] ADDR_LATENESS = 16'h038;
  localparam int LAG_MARGIN = 8;
  localparam logic [15:0] ADDR_ENERGY = 16'h200;
  localparam logic [15:0] ADDR_PILEUP = 16'h204;
  localparam logic [15:0] ADDR_WINDOW = 16'h208;
  localparam logic [15:0] ADDR_DELAY = 16'h20C;

  typedef struct {
    int energy_low;
    int energy_high;
    bit pileup_reject;
    int window;
    int delay;
  } settings_t;

  localparam settings_t SETTINGS_RESET = '{
    energy_low: 0,
    energy_high: 1023,
    pileup_reject: 1'b1,
    window: 230,
    delay: 14400
  };

  // One single from its handshake at the link port to its decision
  class cbd_tracked;
    longint arrival;
    int     module_index;
    bit     in_sorter      = 1'b0;
    bit     qualified      = 1'b0;
    bit     has_outcome    = 1'b0;
    bit     delayed_done   = 1'b1;
    longint outcome_cycle;
    longint delayed_cycle;
    time_t  due;
    longint bound;
    longint stalls_before;
    bit     refused        = 1'b0;
  endclass

  // Settings as the block takes them: start loads the shadow set, an apply marker the armed one
  settings_t       shadow = SETTINGS_RESET;
  settings_t       armed = SETTINGS_RESET;
  settings_t       active = SETTINGS_RESET;
  int              lateness = 1024;
  int              silent_timeout = 256;

  cbd_tracked      by_key                  [logic       [MATCH_W-1:0]][$];
  cbd_tracked      by_link                 [NUM_LINKS]                [$];
  cbd_tracked      stream                  [        $];
  cbd_tracked      delayed                 [        $];
  int              qualify_cursor = 0;
  int              close_cursor = 0;

  // Premise of the release bound: no link silent, and every link within LATENESS of local time
  // unless it lags, because a lagging link offers the silent bound and no longer holds W
  longint          last_word_units         [NUM_LINKS];
  bit              link_heard              [NUM_LINKS];
  longint          disturbed = 0;
  longint unsigned silent_cycles = 0;
  longint unsigned lagging_cycles = 0;
  longint          behind_run              [NUM_LINKS];
  bit              lags                    [NUM_LINKS];
  longint unsigned stall_cycles = 0;

  // Results
  longint          latency_max = 0;
  longint          stalled_max = 0;
  longint          stalled_net_max = 0;
  longint unsigned stalled = 0;
  longint unsigned stalled_taken = 0;
  longint          stalled_taken_max = 0;
  longint unsigned arrivals = 0;
  longint unsigned asserted = 0;
  bit              head_refused = 1'b0;
  int              latency_max_module = 0;
  longint          latency_max_cycle = 0;
  longint          bound_max = 0;
  longint unsigned measured = 0;
  longint unsigned exempt = 0;
  longint unsigned outside_sorter = 0;
  longint unsigned unmatched = 0;
  longint unsigned violations = 0;
  int unsigned     errors = 0;

  // Local time as the scenario expects it, loaded by the testbench
  longint          timebase_cycle          [        $];
  longint          timebase_tick           [        $];

  function automatic longint local_time(longint at);
    return cbd_stimulus_pkg::timebase_local_time(at, timebase_cycle, timebase_tick);
  endfunction

  function automatic void note_write(logic [15:0] address, logic [31:0] data);
    case (address)
      ADDR_ENERGY: begin
        shadow.energy_low  = int'(data[9:0]);
        shadow.energy_high = int'(data[25:16]);
      end
      ADDR_PILEUP: shadow.pileup_reject = data[0];
      ADDR_WINDOW: shadow.window = int'(data[10:0]);
      ADDR_DELAY: shadow.delay = int'(data[14:0]);
      ADDR_LATENESS: lateness = int'(data[15:0]);
      ADDR_SILENT_TIMEOUT: silent_timeout = int'(data[19:0]);
      ADDR_CONTROL: if (data[0]) active = shadow;
      ADDR_COMMAND: if (data[0]) armed = shadow;
      default: ;
    endcase
  endfunction

  function automatic void error(string message);
    errors++;
    if (errors <= 10) $display("ERROR %0d latency probe: %s", i_cycle, message);
  endfunction

  function automatic bit qualifies(single_t single);
    return int'(single.energy) >= active.energy_low && int'(single.energy) <= active.energy_high &&
           !(single.pileup && active.pileup_reject);
  endfunction

  function automatic bit time_after(time_t a, time_t b);
    time_t difference;
    difference = a - b;
    return difference != '0 && !difference[TIME_W-1];
  endfunction

  // Singles behind a sorter stall are bounded like the others, and reported on their own as well,
  // with and without the stall cycles
  function automatic void finish(cbd_tracked single);
    longint decided;
    longint latency;
    longint net;

    decided = single.outcome_cycle;
    if (!single.delayed_done) return;
    if (single.delayed_cycle > decided) decided = single.delayed_cycle;
    latency = decided - single.arrival;
    net = latency - longint'(stall_cycles) + single.stalls_before;
    if (disturbed >= single.arrival) begin
      exempt++;
      return;
    end

    if (net != latency) begin
      stalled++;
      if (!single.refused) begin
        stalled_taken++;
        if (latency > stalled_taken_max) stalled_taken_max = latency;
      end
      if (latency > stalled_max) stalled_max = latency;
      if (net > stalled_net_max) stalled_net_max = net;
    end else begin
      measured++;
      if (latency > latency_max) begin
        latency_max = latency;
        latency_max_module = single.module_index;
        latency_max_cycle = decided;
      end
    end

    asserted++;
    if (single.bound > bound_max) bound_max = single.bound;
    if (latency > single.bound) begin
      violations++;
      error($sformatf(
            "single of module %0d taken at %0d decided after %0d cycles, bound %0d",
            single.module_index,
            single.arrival,
            latency,
            single.bound
            ));
    end
  endfunction

  // Drops at the ingress and late singles at the merge carry no time, so they go to the oldest
  // single of their link that has not reached the sorter
  function automatic void decide_outside(int link);
    while (by_link[link].size() != 0 &&
           (by_link[link][0].in_sorter || by_link[link][0].has_outcome)) begin
      void'(by_link[link].pop_front());
    end
    if (by_link[link].size() == 0) begin
      unmatched++;
      return;
    end
    by_link[link][0].has_outcome = 1'b1;
    outside_sorter++;
    void'(by_link[link].pop_front());
  endfunction

  function automatic void enter_sorter(single_t single, bit refused);
    logic       [MATCH_W-1:0] key;
    cbd_tracked               tracked;
    int                       pick;
    int                       bound;

    key  = {single.module_id, single.timestamp[LINK_TIME_W-1:0]};
    pick = -1;
    if (by_key.exists(key)) begin
      foreach (by_key[key][index]) begin
        if (!by_key[key][index].in_sorter) begin
          pick = index;
          break;
        end
      end
    end
    if (pick < 0) begin
      unmatched++;
      if (unmatched <= 5) begin
        $display("NOTE %0d latency probe: module %0d time 0x%014h reached the sorter unmatched",
                 i_cycle, single.module_id, single.timestamp);
      end
      return;
    end
    tracked = by_key[key][pick];
    by_key[key].delete(pick);
    if (by_key[key].size() == 0) by_key.delete(key);

    // A single already given to a drop comes back, and the drop stays unmatched
    if (tracked.has_outcome) begin
      tracked.has_outcome = 1'b0;
      outside_sorter--;
      unmatched++;
    end
    tracked.in_sorter = 1'b1;
    tracked.refused = refused;
    tracked.qualified = qualifies(single);
    bound = lateness + (active.delay + UNITS_PER_TICK - 1) / UNITS_PER_TICK + 64;
    tracked.bound = longint'(bound);
    if (tracked.qualified) begin
      tracked.due = single.timestamp + time_t'(active.delay) + time_t'(active.window);
      tracked.delayed_done = 1'b0;
      delayed.push_back(tracked);
    end
    stream.push_back(tracked);
  endfunction

  // Qualification outcomes leave in stream order, window closes in the order the windows
  // opened, which is stream order too
  function automatic void decide_in_sorter(int port, stream_event_t event_bits);
    int first;
    int pick;
    bit want_qualified;

    first = (port == QUALIFY_PORT) ? qualify_cursor : close_cursor;
    want_qualified = port == CLOSE_PORT || event_bits.counter == CNT_WINDOW_FULL;
    pick = -1;
    for (int index = first; index < stream.size(); index++) begin
      if (!stream[index].has_outcome && stream[index].qualified == want_qualified &&
          stream[index].module_index == int'(event_bits.module_id)) begin
        pick = index;
        break;
      end
    end
    if (pick < 0) begin
      unmatched++;
      return;
    end
    if (port == QUALIFY_PORT) qualify_cursor = pick + 1;
    stream[pick].has_outcome   = 1'b1;
    stream[pick].outcome_cycle = i_cycle;
    finish(stream[pick]);
    while (close_cursor < stream.size() &&
           (stream[close_cursor].has_outcome || !stream[close_cursor].qualified)) begin
      close_cursor++;
    end
  endfunction

  function automatic void settle_stream();
    while (stream.size() != 0 && stream[0].has_outcome && stream[0].delayed_done) begin
      void'(stream.pop_front());
      if (qualify_cursor > 0) qualify_cursor--;
      if (close_cursor > 0) close_cursor--;
    end
  endfunction

  function automatic void resolve_delayed(time_t wmark);
    while (delayed.size() != 0 && time_after(
      wmark, delayed[0].due
    )) begin
      delayed[0].delayed_done  = 1'b1;
      delayed[0].delayed_cycle = i_cycle;
      if (delayed[0].has_outcome) finish(delayed[0]);
      void'(delayed.pop_front());
    end
  endfunction

  function automatic void clear();
    by_key.delete();
    foreach (by_link[link]) by_link[link].delete();
    stream.delete();
    delayed.delete();
    qualify_cursor = 0;
    close_cursor   = 0;
    foreach (link_heard[link]) begin
      link_heard[link] = 1'b0;
      behind_run[link] = 0;
      lags[link] = 1'b0;
    end
    shadow = SETTINGS_RESET;
    armed = SETTINGS_RESET;
    active = SETTINGS_RESET;
    lateness = 1024;
    silent_timeout = 256;
  endfunction

  function automatic bit behind(int link);
    longint lag;
    if (!link_heard[link]) return 1'b1;
    lag = (local_time(i_cycle) * UNITS_PER_TICK - last_word_units[link]) &
      ((longint'(1) << LINK_TIME_W) - 1);
    return lag > longint'(lateness) * UNITS_PER_TICK;
  endfunction

  always @(posedge i_clk) begin
    cbd_tracked tracked;
    logic [MATCH_W-1:0] key;

    if (!i_rst_n) begin
      clear();
      disturbed = i_cycle;
    end else begin
      // Arrivals
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (i_tvalid[link] && i_tready[link] &&
            i_tdata[link][63:62] inside {WORD_SINGLE, WORD_HEARTBEAT}) begin
          last_word_units[link] = longint'(i_tdata[link][LINK_TIME_W-1:0]);
          link_heard[link] = 1'b1;
        end
        if (i_tvalid[link] && i_tready[link] && i_tdata[link][63:62] == WORD_SINGLE) begin
          tracked = new();
          arrivals++;
          tracked.arrival = i_cycle;
          tracked.stalls_before = longint'(stall_cycles);
          tracked.module_index = link;
          key = {LINK_W'(link), i_tdata[link][LINK_TIME_W-1:0]};
          by_key[key].push_back(tracked);
          by_link[link].push_back(tracked);
        end
      end

      // Premise. We take a link to lag LAG_MARGIN cycles after the lagging rule says so, because
      // the block follows the rule within that many cycles.
      begin
        bit silent;
        bit holding;
        silent  = 1'b0;
        holding = 1'b0;
        for (int link = 0; link < NUM_LINKS; link++) begin
          while (by_link[link].size() != 0 &&
                 (by_link[link][0].in_sorter || by_link[link][0].has_outcome)) begin
            void'(by_link[link].pop_front());
          end
          if (i_lane[link].silent || !behind(link)) begin
            behind_run[link] = 0;
            lags[link] = 1'b0;
          end else begin
            behind_run[link]++;
            if (link_heard[link] && behind_run[link] > longint'(silent_timeout + LAG_MARGIN)) begin
              lags[link] = 1'b1;
            end
          end
          silent |= i_lane[link].silent;
          holding |= behind(link) && !lags[link];
        end
        silent_cycles += 64'(silent);
        lagging_cycles += 64'(holding);
        stall_cycles += 64'(i_item_valid && !i_item_ready);
        if (silent || holding) disturbed = i_cycle;
      end

      // Into the sorter
      if (i_item_valid && !i_item_ready) head_refused = 1'b1;
      if (i_item_valid && i_item_ready) begin
        if (i_item.kind == ITEM_SINGLE) enter_sorter(i_item.single, head_refused);
        head_refused = 1'b0;
        if (i_item.kind == ITEM_APPLY) active = armed;
        resolve_delayed(i_item.wmark);
      end

      // Decisions
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (i_lane[link].drop_valid) decide_outside(link);
      end
      if (i_merge.valid) decide_outside(int'(i_merge.module_id));
      if (i_sorter[QUALIFY_PORT].valid) decide_in_sorter(QUALIFY_PORT, i_sorter[QUALIFY_PORT]);
      if (i_sorter[CLOSE_PORT].valid) decide_in_sorter(CLOSE_PORT, i_sorter[CLOSE_PORT]);
      settle_stream();
    end
  end

  function automatic longint unsigned undecided();
    longint unsigned count = 0;
    foreach (by_link[link]) begin
      foreach (by_link[link][index]) begin
        if (!by_link[link][index].in_sorter && !by_link[link][index].has_outcome) count++;
      end
    end
    foreach (stream[index]) count += 64'(!stream[index].has_outcome);
    return count;
  endfunction

endmodule
