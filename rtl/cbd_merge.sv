// Watermark merge: one leaf per link, a tree of two-way nodes and the root. The root's
// watermark W comes back to every leaf through registers, one cycle after o_wmark, so a leaf
// judges its head against the W of three cycles earlier. Since W never decreases, that older W
// still bounds every late or clamped decision safely. The root keeps W behind local time by the
// hold margin, so a stop is known at the root before W can reach its stop time.
//
// Late tokens are keyed one unit below the W the leaf saw. Bounds raised to that W would
// otherwise hold back the tokens of higher-numbered links for as long as W stands still, for
// example for the whole wait after a start far ahead of local time.
module cbd_merge
  import cbd_pkg::*;
  import cbd_merge_pkg::*;
#(
    parameter int NUM_LINKS = 32
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_start,
    input tick_t i_frame_start,

    // Ingress
    input  logic       [NUM_LINKS-1:0] i_item_valid,
    output logic       [NUM_LINKS-1:0] o_item_ready,
    input  link_item_t [NUM_LINKS-1:0] i_item,
    input  logic       [NUM_LINKS-1:0] i_silent,

    // Time base and stop
    input tick_t                  i_now,
    input logic  [LATENESS_W-1:0] i_lateness,
    input logic                   i_stopping,
    input tick_t                  i_stop_time,

    // View and apply
    input  frame_view_t i_view,
    input  logic        i_armed,
    input  tick_t       i_apply_time,
    input  logic        i_arm_req,
    output logic        o_arm_answer,
    output logic        o_arm_ok,
    output logic        o_apply_inserted,
    output logic        o_close_inserted,

    // Sorter
    output logic         o_out_valid,
    input  logic         i_out_ready,
    output stream_item_t o_out,

    output time_t         o_wmark,
    output stream_event_t o_event
);

  localparam int NUM_STREAMS = 2 * NUM_LINKS - 1;
  localparam int FIRST_LEAF = NUM_LINKS - 1;
  localparam time_t STOP_OFFSET = CLOSE_DELAY + TIME_W'(1);
  localparam int BOUND_LOW_W = $clog2(int'(STOP_OFFSET) + 1);

  time_t                  start_time;
  logic                   started_r;
  logic                   starting_r;
  logic                   feed_en;

  // Watermark seen by the leaves
  time_t                  wmark;
  time_t                  wseen_r;
  time_t                  wseen_limit_r;
  time_t                  wseen_d1_r;
  time_t                  wseen_late_r;
  time_t                  wseen_clamp_d1_r;
  time_t                  wseen_clamp_r;
  logic  [KEY_TIME_W-1:0] token_key_r;

  // Silent and stop bounds
  localparam int SILENT_LOW_W = LATENESS_W + 1;
  localparam int SILENT_MARGIN = 8;

  // Hold point
  localparam int HOLD_TICKS = 1;
  localparam int HOLD_LOW_W = 4;

  logic        [       SILENT_LOW_W-1:0] lateness_margin_r;
  logic        [         SILENT_LOW_W:0] silent_low_r;
  logic        [TICK_W-SILENT_LOW_W-1:0] silent_high_r;
  time_t                                 silent_bound_r;
  time_t                                 stop_units;
  logic        [          BOUND_LOW_W:0] stop_low_r;
  logic        [ TIME_W-BOUND_LOW_W-1:0] stop_high_r;
  time_t                                 stop_bound_r;
  logic        [           HOLD_LOW_W:0] hold_low_r;
  logic        [  TICK_W-HOLD_LOW_W-1:0] hold_high_r;
  time_t                                 hold_r;
  logic                                  stopping_d1_r;
  logic                                  stopping_r;
  logic                                  stop_final_r;

  // Tree streams in heap order: node k feeds stream k from streams 2k+1 and 2k+2, and the
  // leaves drive the last NUM_LINKS streams.
  logic                                  stream_valid        [NUM_STREAMS];
  logic                                  stream_ready        [NUM_STREAMS];
  logic                                  stream_ready_replace[NUM_STREAMS];
  merge_item_t                           stream_item         [NUM_STREAMS];

  assign start_time = {i_frame_start, SUBTICK_W'(0)};

  // Leaves stay idle until the first start, and feed once W from the start has come round.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      starting_r <= 1'b0;
    end else begin
      started_r  <= started_r || i_start;
      starting_r <= i_start;
    end
  end

  assign feed_en = started_r && !starting_r && !i_start;

  // Watermark feedback
  always_ff @(posedge i_clk) begin
    wseen_r          <= wmark;
    wseen_limit_r    <= wmark + AHEAD_LIMIT;
    wseen_d1_r       <= wseen_r;
    wseen_late_r     <= wseen_d1_r;
    wseen_clamp_d1_r <= wseen_r + (AHEAD_LIMIT - TIME_W'(1));
    wseen_clamp_r    <= wseen_clamp_d1_r;
    token_key_r      <= wseen_d1_r[KEY_TIME_W-1:0] - 1'b1;
  end

  // Silent bound, local time minus LATENESS and a margin. A word that revives a silent link is
  // checked for order a few cycles after it is taken, and the bound we offer meanwhile must stay
  // below its time.
  always_ff @(posedge i_clk) begin
    lateness_margin_r <= SILENT_LOW_W'(i_lateness) + SILENT_LOW_W'(SILENT_MARGIN);
    silent_low_r <= {1'b0, i_now[SILENT_LOW_W-1:0]} - {1'b0, lateness_margin_r};
    silent_high_r <= i_now[TICK_W-1:SILENT_LOW_W];
    silent_bound_r <= {
      silent_high_r - (TICK_W - SILENT_LOW_W)'(silent_low_r[SILENT_LOW_W]),
      silent_low_r[SILENT_LOW_W-1:0],
      SUBTICK_W'(0)
    };
  end

  // Hold point, local time minus HOLD_TICKS in two stages. The root uses it three cycles later,
  // so W stays before local time minus 6 ticks of the deciding cycle. A stop reaches the root's
  // decisions 7 cycles after the stop cycle, and the last decision on the old view is therefore
  // still before the stop time.
  always_ff @(posedge i_clk) begin
    hold_low_r <= {1'b0, i_now[HOLD_LOW_W-1:0]} - (HOLD_LOW_W + 1)'(HOLD_TICKS);
    hold_high_r <= i_now[TICK_W-1:HOLD_LOW_W];
    hold_r <= {
      hold_high_r - (TICK_W - HOLD_LOW_W)'(hold_low_r[HOLD_LOW_W]),
      hold_low_r[HOLD_LOW_W-1:0],
      SUBTICK_W'(0)
    };
  end

  // Stop bound, carried with its own stopping flag
  assign stop_units = {i_stop_time, SUBTICK_W'(0)};

  always_ff @(posedge i_clk) begin
    stop_low_r <= {1'b0, stop_units[BOUND_LOW_W-1:0]} + {1'b0, STOP_OFFSET[BOUND_LOW_W-1:0]};
    stop_high_r <= stop_units[TIME_W-1:BOUND_LOW_W];
    stop_bound_r <= {
      stop_high_r + (TIME_W - BOUND_LOW_W)'(stop_low_r[BOUND_LOW_W]), stop_low_r[BOUND_LOW_W-1:0]
    };
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopping_d1_r <= 1'b0;
      stopping_r    <= 1'b0;
      stop_final_r  <= 1'b0;
    end else begin
      stopping_d1_r <= i_stopping;
      stopping_r    <= stopping_d1_r && i_stopping;
      stop_final_r  <= stopping_d1_r && i_stopping && i_view.running && i_view.last;
    end
  end

  // Leaves
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_leaf
    cbd_merge_leaf #(
        .LINK_ID(link)
    ) u_leaf (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_start        (i_start),
        .i_start_time   (start_time),
        .i_run          (started_r),
        .i_feed_en      (feed_en),
        .i_item_valid   (i_item_valid[link]),
        .o_item_ready   (o_item_ready[link]),
        .i_item         (i_item[link]),
        .i_silent       (i_silent[link]),
        .i_silent_bound (silent_bound_r),
        .i_stopping     (stopping_r),
        .i_stop_final   (stop_final_r),
        .i_stop_bound   (stop_bound_r),
        .i_wseen        (wseen_r),
        .i_wseen_limit  (wseen_limit_r),
        .i_wseen_late   (wseen_late_r),
        .i_wseen_clamp  (wseen_clamp_r),
        .i_token_key    (token_key_r),
        .o_valid        (stream_valid[FIRST_LEAF+link]),
        .i_ready        (stream_ready[FIRST_LEAF+link]),
        .i_ready_replace(stream_ready_replace[FIRST_LEAF+link]),
        .o_item         (stream_item[FIRST_LEAF+link])
    );
  end

  // Tree
  for (genvar node = 0; node < FIRST_LEAF; node++) begin : g_node
    cbd_merge_node u_node (
        .i_clk                (i_clk),
        .i_rst_n              (i_rst_n),
        .i_start              (i_start),
        .i_left_valid         (stream_valid[2*node+1]),
        .o_left_ready         (stream_ready[2*node+1]),
        .o_left_ready_replace (stream_ready_replace[2*node+1]),
        .i_left               (stream_item[2*node+1]),
        .i_right_valid        (stream_valid[2*node+2]),
        .o_right_ready        (stream_ready[2*node+2]),
        .o_right_ready_replace(stream_ready_replace[2*node+2]),
        .i_right              (stream_item[2*node+2]),
        .o_valid              (stream_valid[node]),
        .i_ready              (stream_ready[node]),
        .i_ready_replace      (stream_ready_replace[node]),
        .o_item               (stream_item[node])
    );
  end

  // Root
  cbd_merge_root u_root (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_start_time    (start_time),
      .i_hold          (hold_r),
      .i_valid         (stream_valid[0]),
      .o_ready         (stream_ready[0]),
      .i_item          (stream_item[0]),
      .i_view          (i_view),
      .i_armed         (i_armed),
      .i_apply_time    (i_apply_time),
      .i_arm_req       (i_arm_req),
      .o_arm_answer    (o_arm_answer),
      .o_arm_ok        (o_arm_ok),
      .o_apply_inserted(o_apply_inserted),
      .o_close_inserted(o_close_inserted),
      .o_out_valid     (o_out_valid),
      .i_out_ready     (i_out_ready),
      .o_out           (o_out),
      .o_wmark         (wmark),
      .o_event         (o_event)
  );

  // The root's input queue replaces nothing
  assign stream_ready_replace[0] = stream_ready[0];

  assign o_wmark = wmark;

`ifndef SYNTHESIS
  initial begin
    assert (NUM_LINKS >= 2 && NUM_LINKS <= MAX_LINKS && (NUM_LINKS & (NUM_LINKS - 1)) == 0);
  end

  // Ready flops hold reset only from the first edge on
  logic checks_on_r;
  initial checks_on_r = 1'b0;
  always @(posedge i_clk) checks_on_r <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge i_clk) disable iff (!checks_on_r)
      !i_rst_n |-> o_item_ready == '0 && !o_out_valid);

  a_no_take_on_start :
  assert property (@(posedge i_clk) i_start |-> o_item_ready == '0);

  // A single sent on at a stop for being too far ahead is counted range by its own time, so it
  // must lie at or after the stop time. W trails local time by far less than AHEAD_LIMIT, so this
  // holds at full scale only, not on the narrow time base of the proofs.
`ifndef CBD_NARROW_TIME
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_far_check
    time_t offer_time;
    logic  token;
    logic  below_seen;
    logic  before_stop;

    assign offer_time = single_time(stream_item[FIRST_LEAF+link].single);
    assign token = stream_valid[FIRST_LEAF+link] && stop_final_r
        && stream_item[FIRST_LEAF+link].kind == MERGE_LATE;
    assign below_seen = time_before(offer_time, wseen_late_r);
    assign before_stop = time_before(offer_time, stop_units);

    a_far_single_after_stop :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
        token && !below_seen |-> !before_stop);
  end
`endif
`endif

endmodule
