// Conservation of singles through ingress, merge and sorter, from the link ports to the outcome ports
module formal_cbd_conservation
  import cbd_pkg::*;
  import formal_cbd_conservation_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int WINDOW_DEPTH = 4,
    parameter int DELAY_DEPTH = 8,
    parameter bit IN_ORDER = 1'b1,
    parameter int WORDS_MAX = 4,
    parameter int OFFSET_W = 18,
    parameter int QUIET_CYCLES = 128,
    parameter logic [FRAME_LEN_W-1:0] LENGTH_MIN = 40'd512,
    parameter int TICK_SPAN_W = 0,
    parameter bit FRAME_CHECKS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run control and view timing
    input logic       i_start_go,
    input logic       i_view_go,
    input logic [1:0] i_close_lag,

    // Link words
    input logic       [NUM_LINKS-1:0]               i_word_valid,
    input word_kind_e [NUM_LINKS-1:0]               i_word_kind,
    input logic       [NUM_LINKS-1:0][OFFSET_W-1:0] i_word_offset,
    input logic       [NUM_LINKS-1:0][        61:0] i_word_payload,

    // Settings, held for the run
    input logic     [ NUM_LINKS-1:0]                  i_enable,
    input tick_t                                      i_now_init,
    input acq_set_t                                   i_set,
    input logic     [ NUM_LINKS-1:0][  NUM_LINKS-1:0] i_accept,
    input logic     [  SILENT_W-1:0]                  i_silent_timeout,
    input logic     [LATENESS_W-1:0]                  i_lateness,
    input logic     [           3:0][FRAME_LEN_W-1:0] i_length
);

  localparam int TALLY_W = $clog2(WORDS_MAX * NUM_LINKS + 1);
  localparam int AGE_W = $clog2(QUIET_CYCLES + 1);

  logic                                                    checks_on;
  logic                                                    rst_q;

  // Chain wiring
  logic                                                    start;
  logic                                                    run_r;
  logic                                                    started_r;
  tick_t                                                   now_r;
  frame_view_t                                             view;
  logic          [         NUM_LINKS-1:0]                  tvalid;
  logic          [         NUM_LINKS-1:0]                  tready;
  logic          [         NUM_LINKS-1:0][           63:0] tdata;
  logic          [         NUM_LINKS-1:0]                  item_valid;
  logic          [         NUM_LINKS-1:0]                  item_ready;
  link_item_t    [         NUM_LINKS-1:0]                  item;
  logic          [         NUM_LINKS-1:0]                  silent;
  logic          [         NUM_LINKS-1:0]                  lagging;
  lane_event_t   [         NUM_LINKS-1:0]                  lane;
  logic                                                    stream_valid;
  logic                                                    stream_ready;
  stream_item_t                                            stream;
  stream_event_t                                           merge_event;
  logic                                                    close_inserted;
  stream_event_t [SORTER_EVENT_PORTS-1:0]                  sorter_events;
  logic                                                    marker_valid;
  item_kind_e                                              marker_kind;

  // Reset at the first step only, settings held for the run
  logic                                                    initial_r = 1'b1;
  acq_set_t                                                set_q;
  logic          [         NUM_LINKS-1:0][  NUM_LINKS-1:0] accept_q;
  logic          [         NUM_LINKS-1:0]                  enable_q;
  tick_t                                                   now_init_q;
  logic          [          SILENT_W-1:0]                  silent_timeout_q;
  logic          [        LATENESS_W-1:0]                  lateness_q;
  logic          [                   3:0][FRAME_LEN_W-1:0] length_q;

  always_ff @(posedge i_clk) begin
    initial_r        <= 1'b0;
    rst_q            <= i_rst_n;
    set_q            <= i_set;
    accept_q         <= i_accept;
    enable_q         <= i_enable;
    now_init_q       <= i_now_init;
    silent_timeout_q <= i_silent_timeout;
    lateness_q       <= i_lateness;
    length_q         <= i_length;
  end

  assign checks_on = i_rst_n && !initial_r;

`ifdef FORMAL
  always @(posedge i_clk) begin
    assume (i_rst_n == !initial_r);
  end
`endif

  logic settings_held;
  logic settings_legal;

  assign settings_held = !(i_rst_n && rst_q) || (i_set == set_q && i_accept == accept_q &&
      i_enable == enable_q && i_now_init == now_init_q && i_silent_timeout == silent_timeout_q &&
      i_lateness == lateness_q && i_length == length_q);

  always_comb begin
    settings_legal = 32'(i_set.window) <= WINDOW_MAX && 32'(i_set.delay) <= DELAY_MAX &&
        i_set.policy != 2'd3 && 32'(i_silent_timeout) >= SILENT_TIMEOUT_MIN;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      settings_legal &= i_length[f] >= LENGTH_MIN && i_length[f] <= FRAME_LEN_MAX;
    end
  end

  // The solver gets nowhere relating 56-bit times across the chain, so the proof may keep every time
  // within TICK_SPAN_W bits. Local time starts far enough from zero that no word time wraps.
  logic span_kept;

  always_comb begin
    span_kept = 1'b1;
    if (TICK_SPAN_W != 0) begin
      span_kept = i_now_init >= tick_t'(1 << (TICK_SPAN_W - 3)) &&
          i_now_init < tick_t'(1 << (TICK_SPAN_W - 2)) &&
          i_set.frame_start < tick_t'(1 << (TICK_SPAN_W - 1));
      for (int f = 0; f < NUM_FRAMES; f++) begin
        span_kept &= i_length[f] < FRAME_LEN_W'(1 << (TICK_SPAN_W - 3));
      end
    end
  end

  as_span_kept :
  assume property (@(posedge i_clk) span_kept);

  as_settings_held :
  assume property (@(posedge i_clk) settings_held);
  as_settings_legal :
  assume property (@(posedge i_clk) settings_legal);

  // Time base and run control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r     <= i_now_init;
      started_r <= 1'b0;
      run_r     <= 1'b0;
    end else begin
      now_r <= now_r + TICK_W'(1);
      if (start) begin
        started_r <= 1'b1;
      end
      run_r <= run_r || start;
    end
  end

  assign start = i_rst_n && i_start_go && !started_r;

  // Frame boundaries B(0) to B(4) of the run
  bounds_t bound;

  assign bound = frame_bounds(i_set.frame_start, i_length);

  // Accountant stand-in
  logic                  close_marker;
  logic [   FRAME_W-1:0] frame_r;
  logic                  flushing;
  logic                  advance;
  logic [NUM_FRAMES-1:0] frame_open;
  logic                  view_order_ok;

  assign close_marker = marker_valid && marker_kind == ITEM_CLOSE;

  formal_cbd_frame_view u_view (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_started       (started_r),
      .i_view_go       (i_view_go),
      .i_close_lag     (i_close_lag),
      .i_close_inserted(close_inserted),
      .i_close_marker  (close_marker),
      .i_now           (now_r),
      .i_bound         (bound),
      .o_view          (view),
      .o_frame         (frame_r),
      .o_close_idle    (),
      .o_close_pending (),
      .o_flushing      (flushing),
      .o_advance       (advance),
      .o_frame_open    (frame_open),
      .o_close_order_ok(view_order_ok)
  );

  // Link words
  time_t      [NUM_LINKS-1:0] word_time;
  word_kind_e [NUM_LINKS-1:0] word_kind;
  logic       [NUM_LINKS-1:0] take;
  logic       [NUM_LINKS-1:0] single_taken;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_word
    formal_cbd_link_words #(
        .IN_ORDER (IN_ORDER),
        .WORDS_MAX(WORDS_MAX),
        .OFFSET_W (OFFSET_W)
    ) u_words (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_now       (now_r),
        .i_lateness  (i_lateness),
        .i_valid     (i_word_valid[link]),
        .i_kind      (i_word_kind[link]),
        .i_offset    (i_word_offset[link]),
        .i_payload   (i_word_payload[link]),
        .o_tvalid    (tvalid[link]),
        .i_tready    (tready[link]),
        .o_tdata     (tdata[link]),
        .o_take      (take[link]),
        .o_kind      (word_kind[link]),
        .o_time      (word_time[link]),
        .o_epoch_good()
    );

    assign single_taken[link] = take[link] && word_kind[link] == WORD_SINGLE;
  end

  // Chain under proof
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    cbd_link_ingress #(
        .LINK_ID(link)
    ) u_ingress (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_tvalid        (tvalid[link]),
        .o_tready        (tready[link]),
        .i_tdata         (tdata[link]),
        .i_run           (run_r),
        .i_start         (start),
        .i_stop          (1'b0),
        .i_stop_time     ('0),
        .i_stop_cut      (1'b0),
        .i_stop_bank     (1'b0),
        .i_enable        (i_enable[link]),
        .i_now           (now_r),
        .i_silent_timeout(i_silent_timeout),
        .i_lateness      (i_lateness),
        .i_view          (view),
        .o_item_valid    (item_valid[link]),
        .i_item_ready    (item_ready[link]),
        .o_item          (item[link]),
        .o_silent        (silent[link]),
        .o_lagging       (lagging[link]),
        .o_lane          (lane[link]),
        .o_malformed     ()
    );
  end

  cbd_merge #(
      .NUM_LINKS(NUM_LINKS)
  ) u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start),
      .i_frame_start   (i_set.frame_start),
      .i_item_valid    (item_valid),
      .o_item_ready    (item_ready),
      .i_item          (item),
      .i_silent        (silent | lagging),
      .i_now           (now_r),
      .i_lateness      (i_lateness),
      .i_stopping      (1'b0),
      .i_stop_time     ('0),
      .i_view          (view),
      .i_armed         (1'b0),
      .i_apply_time    ('0),
      .i_arm_req       (1'b0),
      .o_arm_answer    (),
      .o_arm_ok        (),
      .o_apply_inserted(),
      .o_close_inserted(close_inserted),
      .o_out_valid     (stream_valid),
      .i_out_ready     (stream_ready),
      .o_out           (stream),
      .o_wmark         (),
      .o_event         (merge_event)
  );

  cbd_sorter #(
      .NUM_LINKS   (NUM_LINKS),
      .WINDOW_DEPTH(WINDOW_DEPTH),
      .DELAY_DEPTH (DELAY_DEPTH)
  ) u_sorter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (start),
      .i_shadow_set   (i_set),
      .i_shadow_accept(i_accept),
      .i_in_valid     (stream_valid),
      .o_in_ready     (stream_ready),
      .i_in           (stream),
      .o_events       (sorter_events),
      .o_stats        (),
      .o_rec_valid    (),
      .o_rec          (),
      .o_rec_slot     (),
      .o_rec_loss     (),
      .o_stall        (),
      .o_marker_valid (marker_valid),
      .o_marker_kind  (marker_kind)
  );

  // Singles at each stage boundary, per module
  logic [NUM_LINKS-1:0] ingress_single;
  logic [NUM_LINKS-1:0] lane_drop;
  logic [NUM_LINKS-1:0] merge_late;
  logic [NUM_LINKS-1:0] merge_single;
  logic [NUM_LINKS-1:0] arrival_outcome;
  logic [NUM_LINKS-1:0] close_outcome;
  logic                 stream_single;

  assign stream_single = stream_valid && stream_ready && stream.kind == ITEM_SINGLE;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_stage
    assign ingress_single[link] = item_valid[link] && item_ready[link] && item[link].is_single;
    assign lane_drop[link] = lane[link].drop_valid;
    assign merge_late[link] = merge_event.valid && merge_event.module_id == LINK_W'(link);
    assign merge_single[link] = stream_single && stream.single.module_id == LINK_W'(link);
    assign arrival_outcome[link] = sorter_events[0].valid &&
        sorter_events[0].module_id == LINK_W'(link);
    assign close_outcome[link] = sorter_events[1].valid && sorter_events[1].module_id == LINK_W'(link);
  end

  // Tallies, stepped by what happens this cycle
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              accepted_r;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              ingress_out_r;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              lane_drop_r;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              merge_late_r;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              merge_out_r;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              sorter_out_r;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              accepted_nxt;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              ingress_out_nxt;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              lane_drop_nxt;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              merge_late_nxt;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              merge_out_nxt;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              sorter_out_nxt;
  logic [ NUM_LINKS-1:0][   TALLY_W-1:0]              outcomes_nxt;

  logic [ NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] framed_r;
  logic [ NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] landed_r;
  logic [ NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] framed_nxt;
  logic [ NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] landed_nxt;
  logic [NUM_FRAMES-1:0]                              frame_used_r;
  logic [NUM_FRAMES-1:0]                              open_throughout_r;
  logic [NUM_FRAMES-1:0]                              frame_used_nxt;
  logic [NUM_FRAMES-1:0]                              open_throughout_nxt;

  logic [ NUM_LINKS-1:0][           2:0]              single_frame;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_frame
    assign single_frame[link] = frame_of(word_time[link], bound);
  end

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      accepted_nxt[link] = accepted_r[link] + TALLY_W'(single_taken[link]);
      ingress_out_nxt[link] = ingress_out_r[link] + TALLY_W'(ingress_single[link]);
      lane_drop_nxt[link] = lane_drop_r[link] + TALLY_W'(lane_drop[link]);
      merge_late_nxt[link] = merge_late_r[link] + TALLY_W'(merge_late[link]);
      merge_out_nxt[link] = merge_out_r[link] + TALLY_W'(merge_single[link]);
      sorter_out_nxt[link] = sorter_out_r[link] + TALLY_W'(arrival_outcome[link]) +
          TALLY_W'(close_outcome[link]);
      outcomes_nxt[link] = lane_drop_nxt[link] + merge_late_nxt[link] + sorter_out_nxt[link];
    end

    framed_nxt = framed_r;
    landed_nxt = landed_r;
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int f = 0; f < NUM_FRAMES; f++) begin
        if (single_taken[link] && single_frame[link] == 3'(f)) begin
          framed_nxt[link][f] = framed_nxt[link][f] + TALLY_W'(1);
        end
      end
      if (lane_drop[link] && !lane[link].drop_slot.range) begin
        landed_nxt[link][landing_frame(lane[link].drop_slot.bank, frame_r)] += TALLY_W'(1);
      end
      if (merge_late[link] && !merge_event.slot.range) begin
        landed_nxt[link][landing_frame(merge_event.slot.bank, frame_r)] += TALLY_W'(1);
      end
      if (arrival_outcome[link] && !sorter_events[0].slot.range) begin
        landed_nxt[link][landing_frame(sorter_events[0].slot.bank, frame_r)] += TALLY_W'(1);
      end
      if (close_outcome[link] && !sorter_events[1].slot.range) begin
        landed_nxt[link][landing_frame(sorter_events[1].slot.bank, frame_r)] += TALLY_W'(1);
      end
    end

    // A frame keeps its lower bound only while it stays open from its first single on
    frame_used_nxt = frame_used_r;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (single_taken[link] && single_frame[link] < 3'(NUM_FRAMES)) begin
        frame_used_nxt[single_frame[link][FRAME_W-1:0]] = 1'b1;
      end
    end
    open_throughout_nxt = open_throughout_r & ~(frame_used_nxt & ~frame_open);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accepted_r        <= '0;
      ingress_out_r     <= '0;
      lane_drop_r       <= '0;
      merge_late_r      <= '0;
      merge_out_r       <= '0;
      sorter_out_r      <= '0;
      framed_r          <= '0;
      landed_r          <= '0;
      frame_used_r      <= '0;
      open_throughout_r <= '1;
    end else begin
      accepted_r        <= accepted_nxt;
      ingress_out_r     <= ingress_out_nxt;
      lane_drop_r       <= lane_drop_nxt;
      merge_late_r      <= merge_late_nxt;
      merge_out_r       <= merge_out_nxt;
      sorter_out_r      <= sorter_out_nxt;
      framed_r          <= framed_nxt;
      landed_r          <= landed_nxt;
      frame_used_r      <= frame_used_nxt;
      open_throughout_r <= open_throughout_nxt;
    end
  end

  // Drained: the view is running and the sorter has taken a watermark past every single plus the
  // window, both for at least QUIET_CYCLES cycles, and no link word has come since then. The wait
  // must be long because the sorter can hold a window close while pair records of that entry wait in
  // the record queue, which sends one pair per cycle, and the items ahead of the watermark can wait
  // for such a close too. Outcomes then come well over 32 cycles after W passed.
  time_t             latest_single_r;
  time_t             latest_single_nxt;
  logic              single_seen_r;
  time_t             sorter_wmark_r;
  logic              sorter_wmark_seen_r;
  logic  [AGE_W-1:0] passed_age_r;
  logic  [AGE_W-1:0] word_age_r;
  logic              passed;
  logic              drained;

  // Local time must pass every single too, because an ingress holds a drop stamped ahead of local
  // time until then
  assign passed = sorter_wmark_seen_r && (!single_seen_r || (time_before(
      latest_single_r + TIME_W'(set_q.window), sorter_wmark_r
  ) && time_before(
      latest_single_r, {now_r, SUBTICK_W'(0)}
  )));
  assign drained = passed_age_r == AGE_W'(QUIET_CYCLES) && word_age_r == AGE_W'(QUIET_CYCLES) &&
      take == '0;

  always_comb begin
    logic seen;
    seen = single_seen_r;
    latest_single_nxt = latest_single_r;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (single_taken[link]) begin
        latest_single_nxt = seen ? time_latest(latest_single_nxt, word_time[link]) :
            word_time[link];
        seen = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_single_r     <= '0;
      single_seen_r       <= 1'b0;
      sorter_wmark_r      <= '0;
      sorter_wmark_seen_r <= 1'b0;
      passed_age_r        <= '0;
      word_age_r          <= '0;
    end else begin
      if (single_taken != '0) begin
        single_seen_r <= 1'b1;
      end
      latest_single_r <= latest_single_nxt;
      if (stream_valid && stream_ready) begin
        sorter_wmark_seen_r <= 1'b1;
        sorter_wmark_r      <= stream.wmark;
      end
      if (!passed || !view.running) begin
        passed_age_r <= '0;
      end else if (passed_age_r != AGE_W'(QUIET_CYCLES)) begin
        passed_age_r <= passed_age_r + AGE_W'(1);
      end
      if (take != '0) begin
        word_age_r <= '0;
      end else if (word_age_r != AGE_W'(QUIET_CYCLES)) begin
        word_age_r <= word_age_r + AGE_W'(1);
      end
    end
  end

  // Events that land in a bank
  logic [NUM_LINKS-1:0] lane_in_flush;
  logic merge_in_flush;
  logic [SORTER_EVENT_PORTS-1:0] sorter_in_flush;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_flush
    assign lane_in_flush[link] = flushing &&
        ((lane[link].drop_valid && lane[link].drop_slot.bank == frame_r[0]) ||
         (lane[link].dead_valid && lane[link].dead_slot.bank == frame_r[0]));
  end

  assign merge_in_flush = flushing && merge_event.valid && merge_event.slot.bank == frame_r[0];

  for (genvar port = 0; port < SORTER_EVENT_PORTS; port++) begin : g_sorter_flush
    assign sorter_in_flush[port] = flushing && sorter_events[port].valid &&
        sorter_events[port].slot.bank == frame_r[0];
  end

  // Outcome codes by port
  logic [NUM_LINKS-1:0] lane_code_ok;
  logic                 merge_code_ok;
  logic                 arrival_code_ok;
  logic                 close_code_ok;
  logic                 skip_code_ok;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_code
    assign lane_code_ok[link] = !lane[link].drop_valid ||
        lane[link].drop_outcome inside {CNT_OVERFLOW, CNT_ORDER};
  end

  assign merge_code_ok = !merge_event.valid ||
      (merge_event.counter == CNT_LATE && 32'(merge_event.module_id) < NUM_LINKS);
  assign arrival_code_ok = !sorter_events[0].valid ||
      (sorter_events[0].counter inside {CNT_ENERGY, CNT_PILEUP, CNT_WINDOW_FULL} &&
       32'(sorter_events[0].module_id) < NUM_LINKS);
  assign close_code_ok = !sorter_events[1].valid ||
      (sorter_events[1].counter inside {CNT_PAIRED, CNT_GEOMETRY, CNT_MULTIPLE, CNT_UNPAIRED} &&
       32'(sorter_events[1].module_id) < NUM_LINKS);
  assign skip_code_ok = !sorter_events[2].valid ||
      (sorter_events[2].counter == CNT_DELAY_SKIP && 32'(sorter_events[2].module_id) < NUM_LINKS);

  // Close handshake as the accountant expects it
  logic close_order_ok;

  assign close_order_ok = view_order_ok && !(marker_valid && marker_kind != ITEM_CLOSE);

`ifdef FORMAL
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_proof
    a_outcomes_bounded :
    assert property (@(posedge i_clk) !checks_on || outcomes_nxt[link] <= accepted_nxt[link]);
    a_outcomes_drained :
    assert property (@(posedge i_clk)
        !checks_on || !drained || outcomes_nxt[link] == accepted_nxt[link]);

    a_ingress_bounded :
    assert property (@(posedge i_clk)
        !checks_on || ingress_out_nxt[link] + lane_drop_nxt[link] <= accepted_nxt[link]);
    a_ingress_drained :
    assert property (@(posedge i_clk)
        !checks_on || !drained || ingress_out_nxt[link] + lane_drop_nxt[link] == accepted_nxt[link]);
    a_merge_bounded :
    assert property (@(posedge i_clk)
        !checks_on || merge_out_nxt[link] + merge_late_nxt[link] <= ingress_out_nxt[link]);
    a_merge_drained :
    assert property (@(posedge i_clk)
        !checks_on || !drained || merge_out_nxt[link] + merge_late_nxt[link] == ingress_out_nxt[link]);
    a_sorter_bounded :
    assert property (@(posedge i_clk) !checks_on || sorter_out_nxt[link] <= merge_out_nxt[link]);
    a_sorter_drained :
    assert property (@(posedge i_clk)
        !checks_on || !drained || sorter_out_nxt[link] == merge_out_nxt[link]);

    a_lane_code :
    assert property (@(posedge i_clk) !checks_on || lane_code_ok[link]);
    a_lane_not_flushed :
    assert property (@(posedge i_clk) !checks_on || !lane_in_flush[link]);

    // Relating the event banks to the word times over the whole chain is beyond the solver, so the
    // stage proofs carry these and the chain gets them only in simulation.
    if (FRAME_CHECKS) begin : g_landing
      for (genvar f = 0; f < NUM_FRAMES; f++) begin : g_frame
        a_landed_bounded :
        assert property (@(posedge i_clk) !checks_on || landed_nxt[link][f] <= framed_nxt[link][f]);
        a_landed_drained :
        assert property (@(posedge i_clk) !checks_on || !drained ||
            !open_throughout_nxt[f] || landed_nxt[link][f] == framed_nxt[link][f]);
      end
    end
  end

  a_merge_code :
  assert property (@(posedge i_clk) !checks_on || merge_code_ok);
  a_arrival_code :
  assert property (@(posedge i_clk) !checks_on || arrival_code_ok);
  a_close_code :
  assert property (@(posedge i_clk) !checks_on || close_code_ok);
  a_skip_code :
  assert property (@(posedge i_clk) !checks_on || skip_code_ok);
  a_merge_not_flushed :
  assert property (@(posedge i_clk) !checks_on || !merge_in_flush);
  a_sorter_not_flushed :
  assert property (@(posedge i_clk) !checks_on || sorter_in_flush == '0);
  a_close_order :
  assert property (@(posedge i_clk) !checks_on || close_order_ok);

  // Late and sorter outcomes lie beyond the depth the solver reaches on the whole chain
  c_order :
  cover property (@(posedge i_clk) checks_on && lane_drop != '0);
`endif

endmodule
