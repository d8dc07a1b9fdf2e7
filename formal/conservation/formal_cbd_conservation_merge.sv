// Conservation through the merge alone, fed the way the ingress units feed it
module formal_cbd_conservation_merge
  import cbd_pkg::*;
  import formal_cbd_conservation_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int ITEMS_MAX = 4,
    parameter int OFFSET_W = 18,
    parameter int QUIET_CYCLES = 32,
    parameter logic [FRAME_LEN_W-1:0] LENGTH_MIN = 40'd512,
    parameter int TICK_SPAN_W = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run control, view timing and the sorter side
    input logic       i_start_go,
    input logic       i_view_go,
    input logic [1:0] i_close_lag,
    input logic       i_marker_go,
    input logic       i_out_ready,

    // Items per link
    input logic [NUM_LINKS-1:0]               i_item_go,
    input logic [NUM_LINKS-1:0]               i_item_bound,
    input logic [NUM_LINKS-1:0][OFFSET_W-1:0] i_item_offset,
    input logic [NUM_LINKS-1:0]               i_silent_go,

    // Settings, held for the run
    input tick_t                                   i_now_init,
    input tick_t                                   i_frame_start,
    input logic  [LATENESS_W-1:0]                  i_lateness,
    input logic  [           3:0][FRAME_LEN_W-1:0] i_length
);

  localparam int TALLY_W = $clog2(ITEMS_MAX * NUM_LINKS + 1);
  localparam int ITEMS_W = $clog2(ITEMS_MAX + 1);
  localparam int AGE_W = $clog2(QUIET_CYCLES + 1);

  logic initial_r = 1'b1;
  logic rst_q;
  logic checks_on;
  tick_t now_init_q;
  tick_t frame_start_q;
  logic [LATENESS_W-1:0] lateness_q;
  logic [3:0][FRAME_LEN_W-1:0] length_q;

  always_ff @(posedge i_clk) begin
    initial_r     <= 1'b0;
    rst_q         <= i_rst_n;
    now_init_q    <= i_now_init;
    frame_start_q <= i_frame_start;
    lateness_q    <= i_lateness;
    length_q      <= i_length;
  end

  assign checks_on = i_rst_n && !initial_r;

`ifdef FORMAL
  always @(posedge i_clk) begin
    assume (i_rst_n == !initial_r);
  end
`endif

  logic settings_legal;

  always_comb begin
    settings_legal = 1'b1;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      settings_legal &= i_length[f] >= LENGTH_MIN && i_length[f] <= FRAME_LEN_MAX;
    end
    if (TICK_SPAN_W != 0) begin
      settings_legal &= i_now_init >= tick_t'(1 << (TICK_SPAN_W - 3)) &&
          i_now_init < tick_t'(1 << (TICK_SPAN_W - 2)) &&
          i_frame_start < tick_t'(1 << (TICK_SPAN_W - 1));
      for (int f = 0; f < NUM_FRAMES; f++) begin
        settings_legal &= i_length[f] < FRAME_LEN_W'(1 << (TICK_SPAN_W - 3));
      end
    end
  end

  as_settings_held :
  assume property (@(posedge i_clk) !(i_rst_n && rst_q) ||
      (i_now_init == now_init_q && i_frame_start == frame_start_q && i_lateness == lateness_q &&
       i_length == length_q));
  as_settings_legal :
  assume property (@(posedge i_clk) settings_legal);

  // Time base and run control
  logic  start;
  logic  started_r;
  tick_t now_r;

  assign start = i_rst_n && i_start_go && !started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r     <= i_now_init;
      started_r <= 1'b0;
    end else begin
      now_r <= now_r + TICK_W'(1);
      if (start) begin
        started_r <= 1'b1;
      end
    end
  end

  // Frame boundaries and the accountant stand-in
  bounds_t bound;

  assign bound = frame_bounds(i_frame_start, i_length);

  frame_view_t               view;
  logic        [FRAME_W-1:0] frame_r;
  logic                      close_pending;
  logic                      view_order_ok;
  logic                      close_inserted;
  logic                      close_marker;
  logic                      close_item_out_r;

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
      .o_close_pending (close_pending),
      .o_flushing      (),
      .o_advance       (),
      .o_frame_open    (),
      .o_close_order_ok(view_order_ok)
  );

  // The sorter lets the marker out only after the merge has sent it
  assign close_marker = i_marker_go && close_pending && close_item_out_r;

  // Leaf feeds as the ingress gives them
  logic       [NUM_LINKS-1:0]              item_valid_r;
  logic       [NUM_LINKS-1:0]              item_ready;
  link_item_t [NUM_LINKS-1:0]              item_r;
  logic       [NUM_LINKS-1:0]              silent_r;
  logic       [NUM_LINKS-1:0][ITEMS_W-1:0] items_r;
  time_t      [NUM_LINKS-1:0]              last_time_r;
  logic       [NUM_LINKS-1:0]              has_time_r;
  time_t      [NUM_LINKS-1:0]              next_time;
  link_item_t [NUM_LINKS-1:0]              next_item;
  logic       [NUM_LINKS-1:0]              load;
  logic       [NUM_LINKS-1:0]              single_in;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_leaf
    always_comb begin
      next_time[link] = {now_r, SUBTICK_W'(0)} + TIME_W'($signed(i_item_offset[link]));
      if (has_time_r[link]) begin
        next_time[link] = time_latest(next_time[link], last_time_r[link]);
      end
      next_item[link] = '0;
      next_item[link].is_single = !i_item_bound[link];
      next_item[link].single.timestamp = next_time[link];
      next_item[link].single.module_id = LINK_W'(link);
    end

    assign load[link] = started_r && i_item_go[link] && items_r[link] < ITEMS_W'(ITEMS_MAX) &&
        (!item_valid_r[link] || item_ready[link]);
    assign single_in[link] = item_valid_r[link] && item_ready[link] && item_r[link].is_single;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        item_valid_r[link] <= 1'b0;
        item_r[link]       <= '0;
        silent_r[link]     <= 1'b0;
        items_r[link]      <= '0;
        last_time_r[link]  <= '0;
        has_time_r[link]   <= 1'b0;
      end else begin
        if (item_valid_r[link] && item_ready[link]) begin
          item_valid_r[link] <= 1'b0;
        end
        if (load[link]) begin
          item_valid_r[link] <= 1'b1;
          item_r[link]       <= next_item[link];
          items_r[link]      <= items_r[link] + ITEMS_W'(1);
          last_time_r[link]  <= next_time[link];
          has_time_r[link]   <= 1'b1;
          silent_r[link]     <= 1'b0;
        end else if (i_silent_go[link] && !item_valid_r[link]) begin
          silent_r[link] <= 1'b1;
        end
      end
    end
  end

  // Merge under proof
  logic          out_valid;
  stream_item_t  out;
  time_t         wmark;
  stream_event_t merge_event;
  logic          apply_inserted;

  cbd_merge #(
      .NUM_LINKS(NUM_LINKS)
  ) u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (start),
      .i_frame_start   (i_frame_start),
      .i_item_valid    (item_valid_r),
      .o_item_ready    (item_ready),
      .i_item          (item_r),
      .i_silent        (silent_r),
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
      .o_apply_inserted(apply_inserted),
      .o_close_inserted(close_inserted),
      .o_out_valid     (out_valid),
      .i_out_ready     (i_out_ready),
      .o_out           (out),
      .o_wmark         (wmark),
      .o_event         (merge_event)
  );

  // Items leaving the merge
  logic        out_taken;
  logic        out_single;
  logic  [2:0] out_frame;
  time_t       out_wmark_r;
  logic        out_seen_r;

  assign out_taken  = out_valid && i_out_ready;
  assign out_single = out_taken && out.kind == ITEM_SINGLE;
  assign out_frame  = frame_of(out.single.timestamp, bound);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_item_out_r <= 1'b0;
      out_wmark_r      <= '0;
      out_seen_r       <= 1'b0;
    end else begin
      if (out_taken && out.kind == ITEM_CLOSE) begin
        close_item_out_r <= 1'b1;
      end else if (close_marker) begin
        close_item_out_r <= 1'b0;
      end
      if (out_taken) begin
        out_wmark_r <= out.wmark;
        out_seen_r  <= 1'b1;
      end
    end
  end

  // Tallies per module, and per module and frame for in-range late singles
  logic [NUM_LINKS-1:0][   TALLY_W-1:0]              in_r;
  logic [NUM_LINKS-1:0][   TALLY_W-1:0]              released_r;
  logic [NUM_LINKS-1:0][   TALLY_W-1:0]              late_r;
  logic [NUM_LINKS-1:0][   TALLY_W-1:0]              in_nxt;
  logic [NUM_LINKS-1:0][   TALLY_W-1:0]              released_nxt;
  logic [NUM_LINKS-1:0][   TALLY_W-1:0]              late_nxt;
  logic [NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] framed_r;
  logic [NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] landed_r;
  logic [NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] framed_nxt;
  logic [NUM_LINKS-1:0][NUM_FRAMES-1:0][TALLY_W-1:0] landed_nxt;
  logic [NUM_LINKS-1:0][           2:0]              in_frame;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_in_frame
    assign in_frame[link] = frame_of(item_r[link].single.timestamp, bound);
  end

  always_comb begin
    in_nxt = in_r;
    released_nxt = released_r;
    late_nxt = late_r;
    framed_nxt = framed_r;
    landed_nxt = landed_r;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (single_in[link]) begin
        in_nxt[link] += TALLY_W'(1);
        for (int f = 0; f < NUM_FRAMES; f++) begin
          if (in_frame[link] == 3'(f)) begin
            framed_nxt[link][f] += TALLY_W'(1);
          end
        end
      end
      if (out_single && out.single.module_id == LINK_W'(link)) begin
        released_nxt[link] += TALLY_W'(1);
        if (!out.slot.range) begin
          landed_nxt[link][landing_frame(out.slot.bank, frame_r)] += TALLY_W'(1);
        end
      end
      if (merge_event.valid && merge_event.module_id == LINK_W'(link)) begin
        late_nxt[link] += TALLY_W'(1);
        if (!merge_event.slot.range) begin
          landed_nxt[link][landing_frame(merge_event.slot.bank, frame_r)] += TALLY_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r       <= '0;
      released_r <= '0;
      late_r     <= '0;
      framed_r   <= '0;
      landed_r   <= '0;
    end else begin
      in_r       <= in_nxt;
      released_r <= released_nxt;
      late_r     <= late_nxt;
      framed_r   <= framed_nxt;
      landed_r   <= landed_nxt;
    end
  end

  // Drained: the view is running and the published W is past every single, and no single came in and
  // the sorter side took every offer, for QUIET_CYCLES cycles. The merge counts nothing before the view
  // runs, so a late single may wait that long.
  time_t             latest_r;
  time_t             latest_nxt;
  logic              latest_seen_r;
  logic              latest_seen_nxt;
  logic  [AGE_W-1:0] passed_age_r;
  logic  [AGE_W-1:0] quiet_age_r;
  logic              passed;
  logic              drained;

  assign passed = !latest_seen_r || time_before(latest_r, wmark);
  assign drained = passed_age_r == AGE_W'(QUIET_CYCLES) && quiet_age_r == AGE_W'(QUIET_CYCLES) &&
      single_in == '0;

  always_comb begin
    latest_nxt = latest_r;
    latest_seen_nxt = latest_seen_r;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (load[link] && !i_item_bound[link]) begin
        latest_nxt = latest_seen_nxt ? time_latest(latest_nxt, next_time[link]) : next_time[link];
        latest_seen_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_r      <= '0;
      latest_seen_r <= 1'b0;
      passed_age_r  <= '0;
      quiet_age_r   <= '0;
    end else begin
      latest_r      <= latest_nxt;
      latest_seen_r <= latest_seen_nxt;
      if (!passed || !view.running) begin
        passed_age_r <= '0;
      end else if (passed_age_r != AGE_W'(QUIET_CYCLES)) begin
        passed_age_r <= passed_age_r + AGE_W'(1);
      end
      if (load != '0 || !i_out_ready) begin
        quiet_age_r <= '0;
      end else if (quiet_age_r != AGE_W'(QUIET_CYCLES)) begin
        quiet_age_r <= quiet_age_r + AGE_W'(1);
      end
    end
  end

  // Checks
  logic [NUM_LINKS-1:0] bounded;
  logic [NUM_LINKS-1:0] complete;
  logic [NUM_LINKS-1:0][NUM_FRAMES-1:0] landed_ok;
  logic release_slot_ok;
  logic close_ok;
  logic code_ok;

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      bounded[link]  = released_nxt[link] + late_nxt[link] <= in_nxt[link];
      complete[link] = !drained || released_nxt[link] + late_nxt[link] == in_nxt[link];
      for (int f = 0; f < NUM_FRAMES; f++) begin
        landed_ok[link][f] = landed_nxt[link][f] <= framed_nxt[link][f];
      end
    end
  end

  // A released single in range carries the bank of its own frame
  assign release_slot_ok = !out_single || out.slot.range ||
      (out_frame < 3'(NUM_FRAMES) && landing_frame(
      out.slot.bank, frame_r
  ) == out_frame[FRAME_W-1:0]);

  // The close marker comes once per frame and carries the W already published
  assign close_ok = view_order_ok && !apply_inserted && !(out_taken && out.kind == ITEM_APPLY) &&
      !(out_taken && out.kind == ITEM_CLOSE && out_seen_r && out.wmark != out_wmark_r);

  assign code_ok = !merge_event.valid ||
      (merge_event.counter == CNT_LATE && 32'(merge_event.module_id) < NUM_LINKS);

`ifdef FORMAL
  a_bounded :
  assert property (@(posedge i_clk) !checks_on || &bounded);
  a_complete :
  assert property (@(posedge i_clk) !checks_on || &complete);
  a_landed :
  assert property (@(posedge i_clk) !checks_on || &landed_ok);
  a_release_slot :
  assert property (@(posedge i_clk) !checks_on || release_slot_ok);
  a_close :
  assert property (@(posedge i_clk) !checks_on || close_ok);
  a_code :
  assert property (@(posedge i_clk) !checks_on || code_ok);

  c_release :
  cover property (@(posedge i_clk) checks_on && out_single && !out.slot.range);
  c_close :
  cover property (@(posedge i_clk) checks_on && close_inserted);
`endif

endmodule
