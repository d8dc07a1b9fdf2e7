// Watermark merge items and key helpers
package cbd_merge_pkg;

  import cbd_pkg::*;

  // An end of stream is a bound that sorts after every key. A leaf offers it once its link has
  // drained at a stop.
  typedef enum logic [1:0] {
    MERGE_BOUND  = 2'd0,
    MERGE_SINGLE = 2'd1,
    MERGE_LATE   = 2'd2,
    MERGE_END    = 2'd3
  } merge_kind_e;

  // The tree orders items by key_time and then the single's module. A bound carries its full
  // time as the single's time. A late token keeps the single's own time there, and key_time
  // holds the low bits of the watermark it was keyed with.
  typedef struct packed {
    merge_kind_e           kind;
    logic [KEY_TIME_W-1:0] key_time;
    single_t               single;
  } merge_item_t;

  localparam int MERGE_ITEM_W = $bits(merge_item_t);

  typedef logic [KEY_W-1:0] merge_key_t;

  // Accessors read only part of their argument
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic time_t single_time(single_t single);
    return single.timestamp;
  endfunction

  function automatic logic [LINK_W-1:0] single_module(single_t single);
    return single.module_id;
  endfunction

  function automatic merge_key_t item_key(merge_item_t item);
    return {item.key_time, item.single.module_id};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic single_t with_module(single_t single, logic [LINK_W-1:0] link);
    single_t result;
    result           = single;
    result.module_id = link;
    return result;
  endfunction

  // Modular order on 37-bit keys, exact while the two times lie within 2^31 units
  function automatic logic key_before(merge_key_t a, merge_key_t b);
    merge_key_t diff;
    diff = a - b;
    return diff[KEY_W-1];
  endfunction

  // Modular order on full times
  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  function automatic merge_item_t bound_item(time_t bound, logic [LINK_W-1:0] link);
    merge_item_t item;
    item                  = '0;
    item.kind             = MERGE_BOUND;
    item.key_time         = bound[KEY_TIME_W-1:0];
    item.single.timestamp = bound;
    item.single.module_id = link;
    return item;
  endfunction

endpackage
