// Chimbote-DAQ shared types, word and record layouts
package cbd_pkg;

  // Time base. CBD_NARROW_TIME gives the merge proofs 16-bit times, because no solver gets deep
  // enough at 56 bits. The lateness width and the close delay shrink with it.
`ifdef CBD_NARROW_TIME
  localparam int SUBTICK_W = 2;
  localparam int TIME_W = 16;
  localparam int LINK_TIME_W = 12;
  localparam int KEY_TIME_W = 8;
  localparam int LATENESS_W = 4;
`else
  localparam int SUBTICK_W = 7;
  localparam int TIME_W = 56;
  localparam int LINK_TIME_W = 40;
  localparam int KEY_TIME_W = 32;
  localparam int LATENESS_W = 16;
`endif
  localparam int TICK_W = TIME_W - SUBTICK_W;
  localparam int EPOCH_W = TIME_W - LINK_TIME_W;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [TICK_W-1:0] tick_t;

  // Build limits
  localparam int MAX_LINKS = 32;
  localparam int LINK_W = 5;
  localparam int KEY_W = KEY_TIME_W + LINK_W;

  // Single fields
  localparam int CRYSTAL_W = 11;
  localparam int ENERGY_W = 10;
  localparam int DEAD_W = 22;

  // Settings widths
  localparam int WINDOW_W = 11;
  localparam int DELAY_W = 15;
  localparam int SILENT_W = 20;
  localparam int FRAME_IDX_W = 32;
  localparam int FRAME_LEN_W = 40;
  localparam int RATE_MANT_W = 32;
  localparam int RATE_SHIFT_W = 7;
  localparam int COUNT_W = 40;
  localparam int FACTOR_MANT_W = 32;
  localparam int FACTOR_EXP_W = 8;
  localparam int CORR_W = COUNT_W + FACTOR_MANT_W;

  // Setting limits, in their register units
  localparam int unsigned WINDOW_MAX = 1024;
  localparam int unsigned DELAY_MAX = 32767;
  localparam int unsigned SILENT_TIMEOUT_MIN = 64;
  localparam logic [FRAME_LEN_W-1:0] FRAME_LEN_MAX = 40'hFF_FF80_0000;

  // Close waits for W to pass B(k+1) by the largest delay plus the largest window, in time units.
`ifdef CBD_NARROW_TIME
  localparam logic [TIME_W-1:0] CLOSE_DELAY = TIME_W'(9);
`else
  localparam logic [TIME_W-1:0] CLOSE_DELAY = TIME_W'(DELAY_MAX) + TIME_W'(WINDOW_MAX) + TIME_W'(1);
`endif

  // Every event pipeline into the accountant is at most this long, so a close can drain by count.
  localparam int EVENT_DRAIN_CYCLES = 24;

  // Leaf clamp for singles far ahead of the watermark. It is half the key window, because a token
  // or single keyed against an older W can meet a bound clamped to a newer W at the same node.
  localparam logic [TIME_W-1:0] AHEAD_LIMIT = TIME_W'(1) << (KEY_TIME_W - 2);

  // Link words
  typedef enum logic [1:0] {
    WORD_SINGLE    = 2'b00,
    WORD_EPOCH     = 2'b01,
    WORD_HEARTBEAT = 2'b10,
    WORD_RESERVED  = 2'b11
  } word_kind_e;

  typedef struct packed {
    word_kind_e             kind;
    logic                   pileup;
    logic [CRYSTAL_W-1:0]   crystal;
    logic [ENERGY_W-1:0]    energy;
    logic [LINK_TIME_W-1:0] time_low;
  } single_word_t;

  typedef struct packed {
    word_kind_e             kind;
    logic [DEAD_W-1:0]      dead_ticks;
    logic [LINK_TIME_W-1:0] time_low;
  } heartbeat_word_t;

  typedef struct packed {
    word_kind_e         kind;
    logic [45:0]        zero;
    logic [EPOCH_W-1:0] epoch;
  } epoch_word_t;

  // A single inside the block
  typedef struct packed {
    time_t                timestamp;
    logic [LINK_W-1:0]    module_id;
    logic [CRYSTAL_W-1:0] crystal;
    logic [ENERGY_W-1:0]  energy;
    logic                 pileup;
  } single_t;

  // Ingress to merge leaf: a single or a bound (heartbeat time)
  typedef struct packed {
    logic    is_single;
    single_t single;
  } link_item_t;

  // Frame slot of an event: which bank it counts in, and whether its frame was not open
  typedef struct packed {
    logic range;
    logic bank;
  } fslot_t;

  // Frame view, published by the accountant through registered fan-out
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

  // Frame descriptor bound when a boundary is computed
  typedef struct packed {
    logic [FRAME_IDX_W-1:0]  index;
    tick_t                   start;
    logic [FRAME_LEN_W-1:0]  length;
    tick_t                   t_ref;
    logic [RATE_MANT_W-1:0]  rate_mant;
    logic [RATE_SHIFT_W-1:0] rate_shift;
    logic                    truncated;
  } frame_desc_t;

  typedef struct packed {
    logic [FACTOR_MANT_W-1:0]       mant;
    logic signed [FACTOR_EXP_W-1:0] exp;
  } decay_factor_t;

  // Outcomes and per-module counters (the first eleven are outcomes of a single)
  typedef enum logic [3:0] {
    CNT_OVERFLOW    = 4'd0,
    CNT_ORDER       = 4'd1,
    CNT_LATE        = 4'd2,
    CNT_ENERGY      = 4'd3,
    CNT_PILEUP      = 4'd4,
    CNT_PAIRED      = 4'd5,
    CNT_GEOMETRY    = 4'd6,
    CNT_MULTIPLE    = 4'd7,
    CNT_UNPAIRED    = 4'd8,
    CNT_WINDOW_FULL = 4'd9,
    CNT_RANGE       = 4'd10,
    CNT_DELAY_SKIP  = 4'd11,
    CNT_DEAD_TICKS  = 4'd12,
    CNT_FULL_TICKS  = 4'd13,
    CNT_SILENT_TICKS = 4'd14
  } counter_e;

  localparam int NUM_MODULE_COUNTERS = 15;

  // Global counters per frame
  typedef enum logic [2:0] {
    GCNT_SORTER_STALL = 3'd0,
    GCNT_DMA_STALL    = 3'd1,
    GCNT_LOST_BUFFER  = 3'd2,
    GCNT_LOST_RING    = 3'd3,
    GCNT_LOST_BUS     = 3'd4
  } global_counter_e;

  localparam int NUM_GLOBAL_COUNTERS = 5;

  // Lane events, one set per link per cycle
  typedef struct packed {
    logic              drop_valid;
    counter_e          drop_outcome;
    fslot_t            drop_slot;
    logic              dead_valid;
    logic [DEAD_W-1:0] dead_ticks;
    fslot_t            dead_slot;
    logic              fifo_full;
    logic              silent;
  } lane_event_t;

  // Stream events from the merge and the sorter
  typedef struct packed {
    logic              valid;
    counter_e          counter;
    logic [LINK_W-1:0] module_id;
    fslot_t            slot;
  } stream_event_t;

  localparam int SORTER_EVENT_PORTS = 3;

  // List-mode records lost, counted by the accountant as global counters
  localparam int LOST_COUNT_W = 10;

  typedef enum logic [1:0] {
    LOST_BUFFER = 2'd0,
    LOST_RING   = 2'd1,
    LOST_BUS    = 2'd2
  } lost_reason_e;

  typedef struct packed {
    logic                    valid;
    lost_reason_e            reason;
    fslot_t                  slot;
    logic [LOST_COUNT_W-1:0] count;
  } record_loss_t;

  // Frame statistics events from the sorter
  typedef enum logic [1:0] {
    STAT_SINGLES   = 2'd0,
    STAT_PROMPTS   = 2'd1,
    STAT_DELAYEDS  = 2'd2,
    STAT_MULTIPLES = 2'd3
  } stat_kind_e;

  localparam int NUM_STAT_KINDS = 4;
  localparam int STAT_COUNT_W = 7;
  localparam int SORTER_STAT_PORTS = 6;

  typedef struct packed {
    logic                    valid;
    stat_kind_e              kind;
    logic [LINK_W-1:0]       module_id;
    fslot_t                  slot;
    logic [STAT_COUNT_W-1:0] count;
  } stat_event_t;

  // Merge to sorter stream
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

  // Multiples policy
  typedef enum logic [1:0] {
    POLICY_DISCARD = 2'd0,
    POLICY_ALL     = 2'd1,
    POLICY_HIGHEST = 2'd2
  } policy_e;

  // Acquisition settings (shadowed, applied at APPLY_TIME)
  typedef struct packed {
    logic [ENERGY_W-1:0]     energy_low;
    logic [ENERGY_W-1:0]     energy_high;
    logic                    pileup_reject;
    logic [WINDOW_W-1:0]     window;
    logic [DELAY_W-1:0]      delay;
    policy_e                 policy;
    logic [FRAME_LEN_W-1:0]  frame_length;
    tick_t                   frame_start;
    tick_t                   t_ref;
    logic [RATE_MANT_W-1:0]  rate_mant;
    logic [RATE_SHIFT_W-1:0] rate_shift;
  } acq_set_t;

  // Direct settings
  typedef struct packed {
    logic [SILENT_W-1:0]   silent_timeout;
    logic [LATENESS_W-1:0] lateness;
    logic [15:0]           flush_timeout;
  } direct_cfg_t;

  // Host rings
  localparam int HOST_ADDR_W = 64;
  localparam int RING_PTR_W = 24;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;
  localparam int RECORD_W = 128;
  localparam int RECORD_BYTES = RECORD_W / 8;
  localparam int BURST_MAX = 16;

  typedef struct packed {
    logic [HOST_ADDR_W-1:0] base;
    logic [RING_PTR_W-1:0]  size;
    logic [RING_PTR_W-1:0]  rd_ptr;
  } ring_cfg_t;

  // Record types, in bits [127:124] of every record
  typedef enum logic [3:0] {
    REC_PROMPT         = 4'h1,
    REC_DELAYED        = 4'h2,
    REC_FRAME_HEADER   = 4'h8,
    REC_FRAME_TIMES    = 4'h9,
    REC_MODULE_COUNTER = 4'hA,
    REC_GLOBAL_COUNTER = 4'hB,
    REC_FRAME_TRAILER  = 4'hC
  } record_kind_e;

  // List-mode pair record: a is the earlier single of the pair
  typedef struct packed {
    record_kind_e         kind;
    logic [3:0]           zero;
    logic                 multiple;
    logic [ENERGY_W-1:0]  energy_b;
    logic [ENERGY_W-1:0]  energy_a;
    logic [LINK_W-1:0]    module_b;
    logic [LINK_W-1:0]    module_a;
    logic [CRYSTAL_W-1:0] crystal_b;
    logic [CRYSTAL_W-1:0] crystal_a;
    logic [WINDOW_W-1:0]  offset;
    time_t                time_a;
  } pair_record_t;

  // Frame header: flags, index, start
  typedef struct packed {
    record_kind_e           kind;
    logic [FRAME_IDX_W-1:0] lost_records;
    logic [6:0]             zero;
    logic                   truncated;
    logic [FRAME_IDX_W-1:0] index;
    logic [2:0]             zero_start;
    tick_t                  start;
  } frame_header_t;

  // Frame times: actual length and the decay factor
  typedef struct packed {
    record_kind_e                   kind;
    logic [43:0]                    zero;
    logic signed [FACTOR_EXP_W-1:0] factor_exp;
    logic [FACTOR_MANT_W-1:0]       factor_mant;
    logic [FRAME_LEN_W-1:0]         length;
  } frame_times_t;

  // Per-module counter or statistic, raw and corrected
  typedef enum logic [4:0] {
    ITEM_STAT_SINGLES   = 5'd16,
    ITEM_STAT_PROMPTS   = 5'd17,
    ITEM_STAT_DELAYEDS  = 5'd18,
    ITEM_STAT_MULTIPLES = 5'd19
  } frame_item_e;

  typedef struct packed {
    record_kind_e      kind;
    logic [LINK_W-1:0] module_id;
    logic [4:0]        item;
    logic [1:0]        zero;
    logic [CORR_W-1:0] corrected;
    logic [COUNT_W-1:0] raw;
  } counter_record_t;

  typedef struct packed {
    record_kind_e           kind;
    logic [FRAME_IDX_W-1:0] index;
    logic [15:0]            records;
    logic [75:0]            zero;
  } frame_trailer_t;

  // Frame slot of a time against a view, without pipelining (reference for cbd_frame_slot)
  function automatic logic tick_before(tick_t a, tick_t b);
    tick_t diff;
    diff = a - b;
    return diff[TICK_W-1];
  endfunction

endpackage
