// Shared types for the merge proofs, with the time base narrowed so the solver gets deep enough
package cbd_pkg;

  // Time base: 16-bit times, 8-bit key times, clamp at 2^7 units
  localparam int SUBTICK_W = 2;
  localparam int TIME_W = 16;
  localparam int TICK_W = TIME_W - SUBTICK_W;
  localparam int KEY_TIME_W = 8;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [TICK_W-1:0] tick_t;

  localparam int MAX_LINKS = 32;
  localparam int LINK_W = 5;
  localparam int KEY_W = KEY_TIME_W + LINK_W;

  localparam int CRYSTAL_W = 2;
  localparam int ENERGY_W = 1;
  localparam int LATENESS_W = 4;
  localparam int FRAME_IDX_W = 2;

  localparam logic [TIME_W-1:0] CLOSE_DELAY = TIME_W'(9);
  localparam logic [TIME_W-1:0] AHEAD_LIMIT = TIME_W'(1 << (KEY_TIME_W - 1));

  typedef struct packed {
    time_t                timestamp;
    logic [LINK_W-1:0]    module_id;
    logic [CRYSTAL_W-1:0] crystal;
    logic [ENERGY_W-1:0]  energy;
    logic                 pileup;
  } single_t;

  typedef struct packed {
    logic    is_single;
    single_t single;
  } link_item_t;

  typedef struct packed {
    logic range;
    logic bank;
  } fslot_t;

  typedef struct packed {
    logic                   running;
    logic [FRAME_IDX_W-1:0] index;
    tick_t                  start;
    tick_t                  mid;
    tick_t                  stop;
    logic                   closing;
    logic                   last;
    tick_t                  release_limit;
    logic                   now_bank;
  } frame_view_t;

  typedef enum logic [3:0] {
    CNT_OVERFLOW = 4'd0,
    CNT_ORDER    = 4'd1,
    CNT_LATE     = 4'd2
  } counter_e;

  typedef struct packed {
    logic              valid;
    counter_e          counter;
    logic [LINK_W-1:0] module_id;
    fslot_t            slot;
  } stream_event_t;

  typedef enum logic [1:0] {
    ITEM_WMARK  = 2'd0,
    ITEM_SINGLE = 2'd1,
    ITEM_APPLY  = 2'd2,
    ITEM_CLOSE  = 2'd3
  } item_kind_e;

  typedef struct packed {
    item_kind_e kind;
    time_t      wmark;
    single_t    single;
    fslot_t     slot;
  } stream_item_t;

  function automatic logic tick_before(tick_t a, tick_t b);
    tick_t diff;
    diff = a - b;
    return diff[TICK_W-1];
  endfunction

endpackage
