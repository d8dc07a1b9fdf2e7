// Coincidence sorter internal types
package cbd_sorter_pkg;

  import cbd_pkg::*;

  // Windows never compare 56-bit times. Every item advances a narrow stream clock by its gaps,
  // each saturated at GAP_W bits, and a saturated gap steps the era instead. Two clock values of
  // the same era differ by their true time difference as long as it stays below 2^(CLOCK_W-1),
  // which the gap limit guarantees for every live compare.
  localparam int GAP_W = 16;
  localparam int CLOCK_W = 18;
  localparam int ERA_W = 2;
  localparam int OFFSET_W = WINDOW_W;
  localparam int NUM_SLOTS = 2 ** $bits(fslot_t);

  typedef logic [CLOCK_W-1:0] clock_t;
  typedef logic [ERA_W-1:0] era_t;
  typedef logic [GAP_W-1:0] gap_t;

  // Detector fields of a single
  typedef struct packed {
    logic [LINK_W-1:0]    module_id;
    logic [CRYSTAL_W-1:0] crystal;
    logic [ENERGY_W-1:0]  energy;
  } hit_t;

  // A single as the windows and the delay line keep it
  typedef struct packed {
    time_t  timestamp;
    hit_t   hit;
    fslot_t slot;
  } member_t;

  // Later single of a pair formed at close
  typedef struct packed {
    hit_t                hit;
    logic [OFFSET_W-1:0] offset;
  } partner_t;

  // Delay line entry with the start and width of its delayed window
  typedef struct packed {
    member_t             member;
    clock_t              start;
    era_t                era;
    logic [WINDOW_W-1:0] window;
  } delayed_t;

  // Item handed from qualification to the window stage
  typedef struct packed {
    item_kind_e kind;
    logic       qualified;
    counter_e   reject;
    member_t    member;
    clock_t     clock_before;
    clock_t     clock_single;
    clock_t     clock_wmark;
    era_t       era_before;
    era_t       era_single;
    era_t       era_wmark;
    clock_t     delayed_start;
  } window_item_t;

  // Events and counts, all zero when not valid
  function automatic stream_event_t make_event(counter_e counter, logic [LINK_W-1:0] module_id,
                                               fslot_t slot);
    return '{valid: 1'b1, counter: counter, module_id: module_id, slot: slot};
  endfunction

  function automatic stat_event_t make_stat(logic valid, stat_kind_e kind,
                                            logic [LINK_W-1:0] module_id, fslot_t slot,
                                            logic [STAT_COUNT_W-1:0] count);
    stat_event_t stat;
    stat = '{valid: 1'b1, kind: kind, module_id: module_id, slot: slot, count: count};
    return valid ? stat : '0;
  endfunction

  // Stream clock distance from a start, and the window tests on it
  function automatic clock_t clock_since(clock_t now, clock_t start);
    return now - start;
  endfunction

  function automatic logic [OFFSET_W-1:0] window_offset(clock_t now, clock_t start);
    return OFFSET_W'(now - start);
  endfunction

  function automatic logic within_window(clock_t now, clock_t start, logic [WINDOW_W-1:0] window);
    return clock_since(now, start) <= CLOCK_W'(window);
  endfunction

  // A delayed window can move in while the watermark is still short of its start, and then the
  // distance is negative.
  function automatic logic past_window(clock_t now, era_t now_era, clock_t start, era_t start_era,
                                       logic [WINDOW_W-1:0] window);
    clock_t distance;
    distance = clock_since(now, start);
    return (now_era != start_era) || (!distance[CLOCK_W-1] && distance > CLOCK_W'(window));
  endfunction

  // A delayed window is due for a time at or after its start, or only after it when strict
  function automatic logic start_reached(clock_t now, era_t now_era, clock_t start, era_t start_era,
                                         logic strict);
    clock_t distance;
    distance = clock_since(now, start);
    return (now_era != start_era) || (!distance[CLOCK_W-1] && (!strict || distance != '0));
  endfunction

  // For a time that never lies before the start, so the whole clock range counts forwards
  function automatic logic past_end(clock_t now, era_t now_era, clock_t start, era_t start_era,
                                    logic [WINDOW_W-1:0] window);
    return (now_era != start_era) || (clock_since(now, start) > CLOCK_W'(window));
  endfunction

  // Number of set bits, summed as a tree
  localparam int ONES_IN = 64;
  localparam int ONES_W = $clog2(ONES_IN + 1);

  function automatic logic [ONES_W-1:0] count_ones(logic [ONES_IN-1:0] bits);
    logic [ONES_IN-1:0][ONES_W-1:0] sums;
    for (int position = 0; position < ONES_IN; position++) begin
      sums[position] = ONES_W'(bits[position]);
    end
    for (int width = ONES_IN / 2; width >= 1; width = width / 2) begin
      for (int position = 0; position < width; position++) begin
        sums[position] = sums[2*position] + sums[2*position+1];
      end
    end
    return sums[0];
  endfunction

endpackage
