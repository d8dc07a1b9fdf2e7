// Conservation through the sorter alone, fed with a stream that keeps the merge output rules
module formal_cbd_conservation_sorter
  import cbd_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int WINDOW_DEPTH = 4,
    parameter int DELAY_DEPTH = 8,
    parameter int SINGLES_MAX = 8,
    parameter int STEP_W = 11,
    parameter int QUIET_CYCLES = 128,
    parameter int TICK_SPAN_W = 0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_start_go,

    // Stream items
    input logic                               i_item_go,
    input item_kind_e                         i_item_kind,
    input logic       [           STEP_W-1:0] i_time_step,
    input logic       [           STEP_W-1:0] i_wmark_step,
    input logic       [$clog2(NUM_LINKS)-1:0] i_module,
    input logic       [         ENERGY_W-1:0] i_energy,
    input logic                               i_pileup,
    input logic       [        CRYSTAL_W-1:0] i_crystal,
    input fslot_t                             i_slot,

    // Settings, held for the run
    input acq_set_t                                i_set,
    input logic     [NUM_LINKS-1:0][NUM_LINKS-1:0] i_accept
);

  localparam int MODULE_W = $clog2(NUM_LINKS);
  localparam int NUM_SLOTS = 4;
  localparam int TALLY_W = $clog2(SINGLES_MAX * NUM_LINKS + 1);
  localparam int SINGLES_W = $clog2(SINGLES_MAX + 1);
  localparam int AGE_W = $clog2(QUIET_CYCLES + 1);

  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  logic initial_r = 1'b1;
  logic rst_q;
  logic checks_on;
  acq_set_t set_q;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] accept_q;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
    rst_q     <= i_rst_n;
    set_q     <= i_set;
    accept_q  <= i_accept;
  end

  assign checks_on = i_rst_n && !initial_r;

  as_settings_held :
  assume property (@(posedge i_clk)
      !(i_rst_n && rst_q) || (i_set == set_q && i_accept == accept_q));
  as_settings_legal :
  assume property (@(posedge i_clk)
      32'(i_set.window) <= WINDOW_MAX && 32'(i_set.delay) <= DELAY_MAX && i_set.policy != 2'd3);

  // Keeping the times small lets the solver go deeper
  as_span_kept :
  assume property (@(posedge i_clk)
      TICK_SPAN_W == 0 || (i_set.frame_start < tick_t'(1 << (TICK_SPAN_W - 1)) &&
                           i_set.frame_length < FRAME_LEN_W'(1 << (TICK_SPAN_W - 3))));

  // A frame is longer than the close delay, so nothing of frame k+2 comes before the close of k
  as_length_legal :
  assume property (@(posedge i_clk) i_set.frame_length > FRAME_LEN_W'(CLOSE_DELAY >> SUBTICK_W));

`ifdef FORMAL
  always @(posedge i_clk) begin
    assume (i_rst_n == !initial_r);
  end
`endif

  // Run control
  logic start;
  logic started_r;

  assign start = i_rst_n && i_start_go && !started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (start) begin
      started_r <= 1'b1;
    end
  end

  // Stream as the merge root sends it: singles never below the published W and W never decreasing.
  // W stops at the close point B(k+1) + CLOSE_DELAY until the close marker of frame k has gone in,
  // and the marker goes in only once W has reached the close point on an item of its own. One marker
  // at a time is inside the sorter. An offered item is held until the sorter takes it.
  logic                         in_ready;
  logic                         offer_valid_r;
  stream_item_t                 offer_r;
  stream_item_t                 next_item;
  time_t                        wmark_r;
  logic                         marker_open_r;
  logic         [SINGLES_W-1:0] singles_r;
  logic                         load;
  logic                         next_valid;
  logic                         marker_valid;
  item_kind_e                   marker_kind;
  logic                         close_out;

  assign close_out = marker_valid && marker_kind == ITEM_CLOSE;
  assign load = !offer_valid_r || in_ready;

  // Frame k ends at frame_end_r and its singles count in bank bank_r
  tick_t frame_end_r;
  logic  bank_r;
  logic  closing_bank_r;
  time_t close_point;
  time_t single_time;
  time_t single_wmark;
  time_t step_wmark;
  logic  single_held;
  logic  single_bank;

  function automatic time_t time_earliest(time_t a, time_t b);
    return time_before(a, b) ? a : b;
  endfunction

  assign close_point = {frame_end_r, SUBTICK_W'(0)} + CLOSE_DELAY;
  assign single_time = wmark_r + TIME_W'(i_time_step);
  assign single_wmark = time_earliest(single_time + TIME_W'(i_wmark_step), close_point);
  assign step_wmark = time_earliest(wmark_r + TIME_W'(i_wmark_step), close_point);
  assign single_held = !time_before(single_time, close_point);
  assign single_bank = tick_before(single_time[TIME_W-1:SUBTICK_W], frame_end_r) ? bank_r : !bank_r;

  always_comb begin
    next_item = '0;
    next_item.kind = i_item_kind;
    if (i_item_kind == ITEM_APPLY || (i_item_kind == ITEM_CLOSE && marker_open_r) ||
        (i_item_kind == ITEM_SINGLE && (singles_r == SINGLES_W'(SINGLES_MAX) || single_held))) begin
      next_item.kind = ITEM_WMARK;
    end

    case (next_item.kind)
      ITEM_SINGLE: begin
        next_item.single.timestamp = single_time;
        next_item.single.module_id = LINK_W'(i_module);
        next_item.single.crystal   = i_crystal;
        next_item.single.energy    = i_energy;
        next_item.single.pileup    = i_pileup;
        next_item.slot.range       = i_slot.range;
        next_item.slot.bank        = single_bank;
        next_item.wmark            = single_wmark;
      end
      ITEM_CLOSE: begin
        if (wmark_r == close_point) begin
          next_item.wmark = wmark_r;
        end else begin
          next_item.kind  = ITEM_WMARK;
          next_item.wmark = close_point;
        end
      end
      default: begin
        next_item.wmark = step_wmark;
      end
    endcase
  end

  assign next_valid = started_r && i_item_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
      offer_r       <= '0;
      wmark_r       <= '0;
      marker_open_r <= 1'b0;
      singles_r     <= '0;
    end else begin
      if (start) begin
        wmark_r <= {i_set.frame_start, SUBTICK_W'(0)};
      end else if (load && next_valid) begin
        wmark_r <= next_item.wmark;
      end

      if (load) begin
        offer_valid_r <= next_valid;
        offer_r       <= next_item;
        if (next_valid && next_item.kind == ITEM_SINGLE) begin
          singles_r <= singles_r + SINGLES_W'(1);
        end
      end

      if (load && next_valid && next_item.kind == ITEM_CLOSE) begin
        marker_open_r <= 1'b1;
      end else if (close_out) begin
        marker_open_r <= 1'b0;
      end
    end
  end

  // The next frame starts counting once the marker of the closing one is in
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_end_r    <= '0;
      bank_r         <= 1'b0;
      closing_bank_r <= 1'b0;
    end else if (start) begin
      frame_end_r <= i_set.frame_start + TICK_W'(i_set.frame_length);
      bank_r      <= 1'b0;
    end else if (load && next_valid && next_item.kind == ITEM_CLOSE) begin
      frame_end_r    <= frame_end_r + TICK_W'(set_q.frame_length);
      bank_r         <= !bank_r;
      closing_bank_r <= bank_r;
    end
  end

  // Sorter under proof
  stream_event_t [SORTER_EVENT_PORTS-1:0] events;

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
      .i_in_valid     (offer_valid_r),
      .o_in_ready     (in_ready),
      .i_in           (offer_r),
      .o_events       (events),
      .o_stats        (),
      .o_rec_valid    (),
      .o_rec          (),
      .o_rec_slot     (),
      .o_rec_loss     (),
      .o_stall        (),
      .o_marker_valid (marker_valid),
      .o_marker_kind  (marker_kind)
  );

  // Singles in and outcomes out, per module and slot
  logic taken;
  logic single_in;
  logic marker_in;

  assign taken = offer_valid_r && in_ready;
  assign single_in = taken && offer_r.kind == ITEM_SINGLE;
  assign marker_in = taken && offer_r.kind == ITEM_CLOSE;

  logic [NUM_LINKS-1:0][NUM_SLOTS-1:0][TALLY_W-1:0] in_r;
  logic [NUM_LINKS-1:0][NUM_SLOTS-1:0][TALLY_W-1:0] out_r;
  logic [NUM_LINKS-1:0][NUM_SLOTS-1:0][TALLY_W-1:0] before_marker_r;
  logic [NUM_LINKS-1:0][NUM_SLOTS-1:0][TALLY_W-1:0] in_nxt;
  logic [NUM_LINKS-1:0][NUM_SLOTS-1:0][TALLY_W-1:0] out_nxt;

  function automatic logic [1:0] slot_index(fslot_t slot);
    return {slot.range, slot.bank};
  endfunction

  always_comb begin
    in_nxt  = in_r;
    out_nxt = out_r;
    if (single_in) begin
      in_nxt[offer_r.single.module_id[MODULE_W-1:0]][slot_index(offer_r.slot)] += TALLY_W'(1);
    end
    for (int port = 0; port < 2; port++) begin
      if (events[port].valid) begin
        out_nxt[events[port].module_id[MODULE_W-1:0]][slot_index(events[port].slot)] += TALLY_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_r            <= '0;
      out_r           <= '0;
      before_marker_r <= '0;
    end else begin
      in_r  <= in_nxt;
      out_r <= out_nxt;
      if (marker_in) begin
        before_marker_r <= in_r;
      end
    end
  end

  // Drained: the sorter took a watermark past every single plus the window QUIET_CYCLES ago, and no
  // single has come since then. The wait covers closes held for the record queue, as in the chain.
  time_t             latest_r;
  logic              sorter_wmark_seen_r;
  time_t             sorter_wmark_r;
  logic  [AGE_W-1:0] passed_age_r;
  logic  [AGE_W-1:0] single_age_r;
  logic              passed;
  logic              drained;

  assign passed = sorter_wmark_seen_r && (singles_r == '0 || time_before(
      latest_r + TIME_W'(set_q.window), sorter_wmark_r
  ));
  assign drained = passed_age_r == AGE_W'(QUIET_CYCLES) && single_age_r == AGE_W'(QUIET_CYCLES) &&
      !single_in;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_r            <= '0;
      sorter_wmark_seen_r <= 1'b0;
      sorter_wmark_r      <= '0;
      passed_age_r        <= '0;
      single_age_r        <= '0;
    end else begin
      if (single_in) begin
        latest_r <= offer_r.single.timestamp;
      end
      if (taken) begin
        sorter_wmark_seen_r <= 1'b1;
        sorter_wmark_r      <= offer_r.wmark;
      end
      if (!passed) begin
        passed_age_r <= '0;
      end else if (passed_age_r != AGE_W'(QUIET_CYCLES)) begin
        passed_age_r <= passed_age_r + AGE_W'(1);
      end
      if (single_in) begin
        single_age_r <= '0;
      end else if (single_age_r != AGE_W'(QUIET_CYCLES)) begin
        single_age_r <= single_age_r + AGE_W'(1);
      end
    end
  end

  // Per-event checks
  logic codes_ok;
  logic marker_ok;
  logic [NUM_LINKS-1:0][NUM_SLOTS-1:0] bounded;
  logic [NUM_LINKS-1:0][NUM_SLOTS-1:0] complete;
  logic [NUM_LINKS-1:0][NUM_SLOTS-1:0] before_marker_out;

  assign codes_ok = (!events[0].valid ||
      (events[0].counter inside {CNT_ENERGY, CNT_PILEUP, CNT_WINDOW_FULL} &&
       32'(events[0].module_id) < NUM_LINKS)) &&
      (!events[1].valid ||
      (events[1].counter inside {CNT_PAIRED, CNT_GEOMETRY, CNT_MULTIPLE, CNT_UNPAIRED} &&
       32'(events[1].module_id) < NUM_LINKS)) &&
      (!events[2].valid ||
      (events[2].counter == CNT_DELAY_SKIP && 32'(events[2].module_id) < NUM_LINKS));

  assign marker_ok = !marker_valid || (marker_kind == ITEM_CLOSE && marker_open_r);

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        bounded[link][slot] = out_nxt[link][slot] <= in_nxt[link][slot];
        complete[link][slot] = !drained || out_nxt[link][slot] == in_nxt[link][slot];
        before_marker_out[link][slot] = !close_out || slot[0] != closing_bank_r ||
            out_nxt[link][slot] >= before_marker_r[link][slot];
      end
    end
  end

`ifdef FORMAL
  a_codes :
  assert property (@(posedge i_clk) !checks_on || codes_ok);
  a_marker :
  assert property (@(posedge i_clk) !checks_on || marker_ok);
  a_bounded :
  assert property (@(posedge i_clk) !checks_on || &bounded);
  a_complete :
  assert property (@(posedge i_clk) !checks_on || &complete);
  a_before_marker :
  assert property (@(posedge i_clk) !checks_on || &before_marker_out);

  c_arrival :
  cover property (@(posedge i_clk) checks_on && events[0].valid);
  c_close :
  cover property (@(posedge i_clk) checks_on && events[1].valid && singles_r >= SINGLES_W'(2));
  c_marker :
  cover property (@(posedge i_clk) checks_on && close_out && singles_r >= SINGLES_W'(2));
`endif

endmodule
