// Coincidence sorter. Every qualified single opens a prompt window and enters the delay line,
// and when the live stream reaches a delayed single's time plus DELAY it moves into the delayed
// window buffer ahead of the live single that reaches it, at most one item early. The window
// stage takes one item per cycle, windows close on the watermarks that travel with the stream,
// and a marker leaves only once every window its own watermark has passed is closed and has
// sent its events, counts and records. A single just before the close point can still have its
// window open then.
module cbd_sorter
  import cbd_pkg::*;
  import cbd_sorter_pkg::*;
#(
    parameter int NUM_LINKS = 32,
    parameter int WINDOW_DEPTH = 32,
    parameter int DELAY_DEPTH = 128
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_start,
    // The frame settings in the set belong to the accountant
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_set_t                               i_shadow_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_LINKS-1:0][NUM_LINKS-1:0]    i_shadow_accept,
    input  logic                                   i_in_valid,
    output logic                                   o_in_ready,
    input  stream_item_t                           i_in,
    output stream_event_t [SORTER_EVENT_PORTS-1:0] o_events,
    output stat_event_t [SORTER_STAT_PORTS-1:0]    o_stats,
    output logic                                   o_rec_valid,
    output logic [RECORD_W-1:0]                    o_rec,
    output fslot_t                                 o_rec_slot,
    output record_loss_t                           o_rec_loss,
    output logic                                   o_stall,
    output logic                                   o_marker_valid,
    output item_kind_e                             o_marker_kind
);

  localparam int PORT_ARRIVAL = 0;
  localparam int PORT_CLOSE = 1;
  localparam int PORT_SKIP = 2;
  localparam int DELAY_COUNT_W = $clog2(DELAY_DEPTH + 1);
  localparam int NEAR_W = DELAY_W;
  localparam clock_t NEAR_LIMIT = clock_t'(1) << NEAR_W;

  // Active settings
  logic [ENERGY_W-1:0]                   energy_low_r;
  logic [ENERGY_W-1:0]                   energy_high_r;
  logic                                  pileup_reject_r;
  logic [WINDOW_W-1:0]                   window_r;
  logic [DELAY_W-1:0]                    delay_r;
  policy_e                               policy_r;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0]   accept_r;
  logic                                  load_settings;

  // Input and front stages
  logic                                  skid_rst_n;
  logic                                  skid_ready;
  logic                                  in_valid;
  stream_item_t                          in_item;
  logic                                  take;
  logic                                  shift;
  logic                                  apply_block_r;
  logic                                  c_valid;
  window_item_t                          c_item;
  logic [NUM_LINKS-1:0]                  c_accept_row;

  // Window stage
  logic                                  w_valid_r;
  window_item_t                          w_item_r;
  logic [NUM_LINKS-1:0]                  w_accept_row_r;
  logic                                  w_latched_r;
  logic                                  joins;
  logic                                  marker;
  logic                                  marker_late;
  clock_t                                probe_clock;
  era_t                                  probe_era;
  logic                                  probe_strict;
  clock_t                                due_clock;
  era_t                                  due_era;
  logic                                  pre_latch;
  logic                                  delayed_latch;
  clock_t                                delayed_latch_clock;
  era_t                                  delayed_latch_era;
  logic                                  full_checked_r;
  logic                                  prompt_latch;
  clock_t                                prompt_latch_clock;
  era_t                                  prompt_latch_era;
  logic                                  prompt_checked_r;
  logic                                  prompt_open_due;
  logic                                  delayed_open_due;

  // Delay line
  delayed_t [1:0]                        head;
  logic [1:0]                            head_valid;
  logic [1:0]                            head_known;
  logic [1:0]                            head_due;
  logic [DELAY_COUNT_W-1:0]              line_count;
  logic                                  line_full;
  logic                                  push;
  logic                                  push_skip;
  delayed_t                              push_entry;
  logic                                  pop;

  // Early moves for the next item
  logic                                  next_joins;
  logic [1:0]                            next_due;
  logic                                  early;
  logic                                  second;
  logic                                  second_open_due;
  logic [DELAY_COUNT_W-1:0]              early_count_r;

  // Delayed window order
  logic                                  last_valid_r;
  clock_t                                last_clock_r;
  era_t                                  last_era_r;
  logic [DELAY_W-1:0]                    last_delay_r;
  logic                                  far_r;
  clock_t                                last_distance;
  logic                                  order_skip;

  // Steps of the window stage
  logic                                  delayed_wait;
  logic                                  move;
  logic                                  move_in;
  logic                                  move_skip;
  logic                                  settled;
  logic                                  prompt_wait;
  logic                                  window_full;
  logic                                  join_ready;
  logic                                  final_join;
  logic                                  final_plain;
  logic                                  marker_latch;
  logic                                  marker_emit;
  logic                                  drained;
  logic                                  w_advance;
  logic                                  latch;

  // Windows
  logic                                  p_full;
  logic                                  p_closing;
  logic                                  p_saturated;
  logic [WINDOW_DEPTH-1:0]               p_pairs;
  logic [WINDOW_DEPTH-1:0]               p_pairs_multiple;
  logic [WINDOW_DEPTH-1:0]               p_pairs_other;
  logic [NUM_SLOTS-1:0][WINDOW_DEPTH-1:0] p_slot_is;
  member_t                               p_members [WINDOW_DEPTH];
  clock_t                                p_starts [WINDOW_DEPTH];
  logic [WINDOW_DEPTH-1:0]               p_live;
  logic                                  p_free;
  logic [$clog2(WINDOW_DEPTH)-1:0]       p_free_index;
  member_t                               p_free_member;
  clock_t                                p_free_start;
  stream_event_t                         p_outcome;
  logic                                  p_rec_valid;
  pair_record_t                          p_rec;
  fslot_t                                p_rec_slot;
  stat_event_t                           p_stat_flush;
  stat_event_t                           p_stat_partner;
  stat_event_t                           p_stat_multiple;

  logic                                  d_full;
  logic                                  d_live_full;
  logic                                  d_two_free;
  logic                                  d_closing;
  logic                                  d_saturated;
  logic [WINDOW_DEPTH-1:0]               d_pairs;
  logic [WINDOW_DEPTH-1:0]               d_pairs_multiple;
  logic [WINDOW_DEPTH-1:0]               d_pairs_other;
  logic [NUM_SLOTS-1:0][WINDOW_DEPTH-1:0] d_slot_is;
  member_t                               d_members [WINDOW_DEPTH];
  clock_t                                d_starts [WINDOW_DEPTH];
  logic [WINDOW_DEPTH-1:0]               d_live;
  logic                                  d_free;
  logic [$clog2(WINDOW_DEPTH)-1:0]       d_free_index;
  member_t                               d_free_member;
  clock_t                                d_free_start;
  stream_event_t                         d_outcome;
  logic                                  d_rec_valid;
  pair_record_t                          d_rec;
  fslot_t                                d_rec_slot;
  stat_event_t                           d_stat_flush;
  stat_event_t                           d_stat_partner;
  stat_event_t                           d_stat_multiple;

  // Records and counts
  logic [NUM_SLOTS-1:0][WINDOW_DEPTH-1:0] prompt_pairs_by_slot;
  logic [NUM_SLOTS-1:0][WINDOW_DEPTH-1:0] delayed_pairs_by_slot;
  logic [NUM_SLOTS-1:0][WINDOW_DEPTH-1:0] prompt_shares;
  logic [NUM_SLOTS-1:0][WINDOW_DEPTH-1:0] delayed_shares;
  logic                                  records_idle;
  logic                                  close_room;
  logic [WINDOW_DEPTH-1:0]               prompt_keep;
  logic [WINDOW_DEPTH-1:0]               delayed_keep;
  logic                                  stats_busy;
  logic                                  stats_idle;
  pair_record_t                          rec;

  // Outputs
  stream_event_t [SORTER_EVENT_PORTS-1:0] events_r;
  logic                                  marker_valid_r;
  item_kind_e                            marker_kind_r;

  // Active settings, loaded at start and at an apply marker
  assign load_settings = i_start || (marker_emit && w_item_r.kind == ITEM_APPLY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_low_r    <= '0;
      energy_high_r   <= '0;
      pileup_reject_r <= 1'b0;
      window_r        <= '0;
      delay_r         <= '0;
      policy_r        <= POLICY_DISCARD;
      accept_r        <= '0;
    end else if (load_settings) begin
      energy_low_r    <= i_shadow_set.energy_low;
      energy_high_r   <= i_shadow_set.energy_high;
      pileup_reject_r <= i_shadow_set.pileup_reject;
      window_r        <= i_shadow_set.window;
      delay_r         <= i_shadow_set.delay;
      policy_r        <= i_shadow_set.policy;
      accept_r        <= i_shadow_accept;
    end
  end

  // Input
  assign skid_rst_n = i_rst_n && !i_start;

  cbd_skid #(
      .WIDTH($bits(stream_item_t))
  ) u_input (
      .i_clk  (i_clk),
      .i_rst_n(skid_rst_n),
      .i_valid(i_in_valid),
      .o_ready(skid_ready),
      .i_data (i_in),
      .o_valid(in_valid),
      .i_ready(take),
      .o_data (in_item)
  );

  // Nothing follows an apply marker in until it has left, so every stage sees the new settings.
  assign take = shift && !apply_block_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      apply_block_r <= 1'b0;
    end else if (take && in_valid && in_item.kind == ITEM_APPLY) begin
      apply_block_r <= 1'b1;
    end else if (marker_emit && w_item_r.kind == ITEM_APPLY) begin
      apply_block_r <= 1'b0;
    end
  end

  cbd_sorter_qual #(
      .NUM_LINKS(NUM_LINKS)
  ) u_qual (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_shift        (shift),
      .i_valid        (in_valid && take),
      .i_item         (in_item),
      .i_energy_low   (energy_low_r),
      .i_energy_high  (energy_high_r),
      .i_pileup_reject(pileup_reject_r),
      .i_delay        (delay_r),
      .i_accept       (accept_r),
      .o_valid        (c_valid),
      .o_item         (c_item),
      .o_accept_row   (c_accept_row)
  );

  // Window stage register
  assign shift = !w_valid_r || w_advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      w_valid_r   <= 1'b0;
      w_latched_r <= 1'b0;
    end else if (shift) begin
      w_valid_r   <= c_valid;
      w_latched_r <= 1'b0;
    end else if (marker_latch) begin
      w_latched_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shift) begin
      w_item_r       <= c_item;
      w_accept_row_r <= c_accept_row;
    end
  end

  assign joins       = (w_item_r.kind == ITEM_SINGLE) && w_item_r.qualified;
  assign marker      = (w_item_r.kind == ITEM_APPLY) || (w_item_r.kind == ITEM_CLOSE);
  assign marker_late = marker && w_latched_r;

  // A qualified single pulls in every delayed window starting at or before its time. Other
  // items pull in those starting before the watermark ahead of them, and a marker after its own.
  always_comb begin
    if (joins) begin
      probe_clock = w_item_r.clock_single;
      probe_era   = w_item_r.era_single;
    end else if (marker_late) begin
      probe_clock = w_item_r.clock_wmark;
      probe_era   = w_item_r.era_wmark;
    end else begin
      probe_clock = w_item_r.clock_before;
      probe_era   = w_item_r.era_before;
    end
    probe_strict = !joins;
  end

  assign due_clock = (latch || marker_late) ? w_item_r.clock_wmark : w_item_r.clock_before;
  assign due_era   = (latch || marker_late) ? w_item_r.era_wmark : w_item_r.era_before;

  // Delay line
  always_comb begin
    for (int position = 0; position < 2; position++) begin
      head_due[position] = head_valid[position] &&
                           start_reached(probe_clock, probe_era, head[position].start,
                                         head[position].era, probe_strict);
    end
  end

  // Windows moved early still count as in the line until their own item arrives.
  assign line_full = 32'(line_count) + 32'(early_count_r) - 32'(move) >= DELAY_DEPTH;

  assign last_distance = clock_since(w_item_r.clock_single, last_clock_r);
  assign order_skip    = last_valid_r && !far_r && (w_item_r.era_single == last_era_r) &&
                         (last_distance < NEAR_LIMIT) &&
                         (last_distance + clock_t'(delay_r) < clock_t'(last_delay_r));
  assign push_skip     = order_skip || line_full;
  assign push          = final_join && !push_skip;

  assign push_entry = '{member: w_item_r.member, start: w_item_r.delayed_start,
                        era: w_item_r.era_single, window: window_r};

  cbd_sorter_delay_line #(
      .DEPTH(DELAY_DEPTH)
  ) u_delay_line (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_push      (push),
      .i_push_entry(push_entry),
      .i_pop       (pop),
      .i_pop_second(second),
      .o_head      (head),
      .o_head_valid(head_valid),
      .o_head_known(head_known),
      .o_count     (line_count)
  );

  // Once the stream is more than the largest DELAY past the last entry, no later window can
  // start before it, so the narrow distance only has to be exact below that.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      last_valid_r <= 1'b0;
      far_r        <= 1'b0;
    end else if (push) begin
      last_valid_r <= 1'b1;
      far_r        <= (w_item_r.era_wmark != w_item_r.era_single) ||
                      (clock_since(w_item_r.clock_wmark, w_item_r.clock_single) >= NEAR_LIMIT);
    end else if (w_advance && last_valid_r) begin
      far_r <= far_r || (w_item_r.era_wmark != last_era_r) ||
               (clock_since(w_item_r.clock_wmark, last_clock_r) >= NEAR_LIMIT);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      last_clock_r <= w_item_r.clock_single;
      last_era_r   <= w_item_r.era_single;
      last_delay_r <= delay_r;
    end
  end

  // A delayed window that falls due first makes the entries that end before its start due.
  assign pre_latch           = w_valid_r && head_due[0] && !latch;
  assign delayed_latch       = latch || pre_latch;
  assign delayed_latch_clock = latch ? w_item_r.clock_wmark : head[0].start;
  assign delayed_latch_era   = latch ? w_item_r.era_wmark : head[0].era;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      full_checked_r <= 1'b0;
    end else begin
      full_checked_r <= pre_latch && !move;
    end
  end

  // One delay line entry moves per cycle for the item itself, and the item waits while more are
  // due. d_full says whether every entry holds a window open at the last start compared. When
  // it does, or the buffer has no free entry, the move waits one cycle for the compares against
  // its own start. It is then skipped if d_full still holds, or else waits for an ended entry
  // to close.
  assign delayed_wait = ((d_full || d_live_full) && !full_checked_r) ||
                        (!d_full && d_live_full && d_closing);
  assign move         = w_valid_r && head_due[0] && !delayed_wait;
  assign move_skip    = move && d_full;
  assign move_in      = move && !d_full;
  assign settled      = head_known[0] &&
                        !(head_due[0] && (delayed_wait || !head_known[1] || head_due[1]));

  // Windows due for the next item can move in ahead of it, when that item is a qualified single
  // and entries are free. A cycle in which the item has no window due moves up to two, and the
  // cycle of its last move one more. They are never skipped, because a free entry means fewer
  // open windows than entries at their start. They start after this item's single, so it never
  // joins them. Markers move nothing early, so an apply or a close still sees every window of
  // its own watermark.
  assign next_joins = c_valid && (c_item.kind == ITEM_SINGLE) && c_item.qualified;

  always_comb begin
    for (int position = 0; position < 2; position++) begin
      next_due[position] = head_valid[position] &&
                           start_reached(c_item.clock_single, c_item.era_single,
                                         head[position].start, head[position].era, 1'b0);
    end
  end

  assign early  = w_valid_r && !marker && next_joins && !head_due[0] && next_due[0] &&
                  !d_live_full;
  assign second = w_valid_r && !marker && next_joins && !head_due[1] && next_due[1] &&
                  d_two_free && (early || move_in);
  assign pop    = move || early;

  assign second_open_due = past_window(due_clock, due_era, head[1].start, head[1].era,
                                       head[1].window);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      early_count_r <= '0;
    end else if (shift) begin
      early_count_r <= '0;
    end else begin
      early_count_r <= early_count_r + DELAY_COUNT_W'(early) + DELAY_COUNT_W'(second);
    end
  end

  // The same for a single arriving at a full prompt buffer. Windows that end before its time are
  // no longer open, so it waits one cycle for them to turn due and then for their closes. The
  // buffer also counts as full while its outcome store holds twice WINDOW_DEPTH singles, which
  // only short windows behind a long one after WINDOW decreases can cause.
  assign prompt_latch       = latch || (w_valid_r && joins);
  assign prompt_latch_clock = latch ? w_item_r.clock_wmark : w_item_r.clock_single;
  assign prompt_latch_era   = latch ? w_item_r.era_wmark : w_item_r.era_single;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      prompt_checked_r <= 1'b0;
    end else begin
      prompt_checked_r <= w_valid_r && joins && p_full && !final_join;
    end
  end

  assign prompt_wait = p_full && (p_closing || !prompt_checked_r);
  assign window_full = p_full;
  assign join_ready  = !prompt_wait && !p_saturated && !d_saturated && !stats_busy && !move_skip;

  assign final_join   = w_valid_r && joins && settled && join_ready;
  assign final_plain  = w_valid_r && !joins && !marker && settled;
  assign marker_latch = w_valid_r && marker && !w_latched_r && settled;
  assign drained      = !p_closing && !d_closing && records_idle && stats_idle;
  assign marker_emit  = w_valid_r && marker_late && head_known[0] && !head_due[0] && drained;
  assign w_advance    = final_join || final_plain || marker_emit;
  assign latch        = final_join || final_plain || marker_latch;

  // A window can be past already when it opens. The single's own window is past after a
  // watermark jump within its item, and a delayed one after any jump.
  assign prompt_open_due  = past_window(w_item_r.clock_wmark, w_item_r.era_wmark,
                                        w_item_r.clock_single, w_item_r.era_single, window_r);
  assign delayed_open_due = past_window(due_clock, due_era, head[0].start, head[0].era,
                                        head[0].window);

  // Prompt window, which keeps no count of open windows for later ones
  /* verilator lint_off PINCONNECTEMPTY */
  cbd_sorter_window #(
      .DEPTH    (WINDOW_DEPTH),
      .NUM_LINKS(NUM_LINKS),
      .PROMPT   (1'b1)
  ) u_prompt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_accept        (accept_r),
      .i_open          (final_join && !window_full),
      .i_open_member   (w_item_r.member),
      .i_open_start    (w_item_r.clock_single),
      .i_open_era      (w_item_r.era_single),
      .i_open_window   (window_r),
      .i_open_policy   (policy_r),
      .i_open_due      (prompt_open_due),
      .i_open_next     (1'b0),
      .i_second        (1'b0),
      .i_second_entry  ('0),
      .i_second_due    (1'b0),
      .i_join          (final_join),
      .i_join_hit      (w_item_r.member.hit),
      .i_join_clock    (w_item_r.clock_single),
      .i_join_era      (w_item_r.era_single),
      .i_join_accept   (w_accept_row_r),
      .i_latch         (prompt_latch),
      .i_latch_clock   (prompt_latch_clock),
      .i_latch_era     (prompt_latch_era),
      .i_hold          (!close_room),
      .i_keep          (prompt_keep),
      .i_probe         (1'b0),
      .i_probe_clock   ('0),
      .i_probe_era     ('0),
      .i_item_done     (1'b0),
      .o_full          (p_full),
      .o_two_free      (),
      .o_open_full     (),
      .o_closing       (p_closing),
      .o_saturated     (p_saturated),
      .o_pairs         (p_pairs),
      .o_pairs_multiple(p_pairs_multiple),
      .o_pairs_other   (p_pairs_other),
      .o_slot_is       (p_slot_is),
      .o_members       (p_members),
      .o_starts        (p_starts),
      .o_live          (p_live),
      .o_free          (p_free),
      .o_free_index    (p_free_index),
      .o_free_member   (p_free_member),
      .o_free_start    (p_free_start),
      .o_outcome       (p_outcome),
      .o_rec_valid     (p_rec_valid),
      .o_rec           (p_rec),
      .o_rec_slot      (p_rec_slot),
      .o_stat_flush    (p_stat_flush),
      .o_stat_partner  (p_stat_partner),
      .o_stat_multiple (p_stat_multiple)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Delayed window
  cbd_sorter_window #(
      .DEPTH    (WINDOW_DEPTH),
      .NUM_LINKS(NUM_LINKS),
      .PROMPT   (1'b0)
  ) u_delayed (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_accept        (accept_r),
      .i_open          (move_in),
      .i_open_member   (head[0].member),
      .i_open_start    (head[0].start),
      .i_open_era      (head[0].era),
      .i_open_window   (head[0].window),
      .i_open_policy   (policy_r),
      .i_open_due      (delayed_open_due),
      .i_open_next     (early),
      .i_second        (second),
      .i_second_entry  (head[1]),
      .i_second_due    (second_open_due),
      .i_join          (final_join),
      .i_join_hit      (w_item_r.member.hit),
      .i_join_clock    (w_item_r.clock_single),
      .i_join_era      (w_item_r.era_single),
      .i_join_accept   (w_accept_row_r),
      .i_latch         (delayed_latch),
      .i_latch_clock   (delayed_latch_clock),
      .i_latch_era     (delayed_latch_era),
      .i_hold          (!close_room),
      .i_keep          (delayed_keep),
      .i_probe         (head_valid[0]),
      .i_probe_clock   (head[0].start),
      .i_probe_era     (head[0].era),
      .i_item_done     (latch),
      .o_full          (d_live_full),
      .o_two_free      (d_two_free),
      .o_open_full     (d_full),
      .o_closing       (d_closing),
      .o_saturated     (d_saturated),
      .o_pairs         (d_pairs),
      .o_pairs_multiple(d_pairs_multiple),
      .o_pairs_other   (d_pairs_other),
      .o_slot_is       (d_slot_is),
      .o_members       (d_members),
      .o_starts        (d_starts),
      .o_live          (d_live),
      .o_free          (d_free),
      .o_free_index    (d_free_index),
      .o_free_member   (d_free_member),
      .o_free_start    (d_free_start),
      .o_outcome       (d_outcome),
      .o_rec_valid     (d_rec_valid),
      .o_rec           (d_rec),
      .o_rec_slot      (d_rec_slot),
      .o_stat_flush    (d_stat_flush),
      .o_stat_partner  (d_stat_partner),
      .o_stat_multiple (d_stat_multiple)
  );

  // Pairs formed at arrival, by the earlier single's slot
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      prompt_pairs_by_slot[slot]  = p_pairs & p_slot_is[slot];
      delayed_pairs_by_slot[slot] = d_pairs & d_slot_is[slot];
      prompt_shares[slot]         = prompt_pairs_by_slot[slot] & p_pairs_other;
      delayed_shares[slot]        = delayed_pairs_by_slot[slot] & d_pairs_other;
    end
  end

  cbd_sorter_records #(
      .DEPTH(WINDOW_DEPTH)
  ) u_records (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (i_start),
      .i_arrival         (final_join && ((|p_pairs) || (|d_pairs))),
      .i_prompt_pairs    (prompt_pairs_by_slot),
      .i_delayed_pairs   (delayed_pairs_by_slot),
      .i_prompt_multiple (p_pairs_multiple),
      .i_delayed_multiple(d_pairs_multiple),
      .i_hit             (w_item_r.member.hit),
      .i_clock           (w_item_r.clock_single),
      .i_prompt_members  (p_members),
      .i_prompt_starts   (p_starts),
      .i_delayed_members (d_members),
      .i_delayed_starts  (d_starts),
      .i_free_valid      ({d_free, p_free}),
      .i_free_index      ({d_free_index, p_free_index}),
      .i_free_member     ({d_free_member, p_free_member}),
      .i_free_start      ({d_free_start, p_free_start}),
      .i_close_valid     ({d_rec_valid, p_rec_valid}),
      .i_close_rec       ({d_rec, p_rec}),
      .i_close_slot      ({d_rec_slot, p_rec_slot}),
      .o_rec_valid       (o_rec_valid),
      .o_rec             (rec),
      .o_rec_slot        (o_rec_slot),
      .o_rec_loss        (o_rec_loss),
      .o_close_room      (close_room),
      .o_prompt_keep     (prompt_keep),
      .o_delayed_keep    (delayed_keep),
      .o_idle            (records_idle)
  );

  assign o_rec = rec;

  // Every join loads the share registers, empty or not, to keep the wide OR of the shares off the
  // path from the delayed window move. A join comes only while no share is held over, so an empty
  // load loses nothing.
  cbd_sorter_stats #(
      .DEPTH(WINDOW_DEPTH)
  ) u_stats (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_single         (final_join),
      .i_module         (w_item_r.member.hit.module_id),
      .i_slot           (w_item_r.member.slot),
      .i_shares         (final_join),
      .i_prompt_shares  (prompt_shares),
      .i_delayed_shares (delayed_shares),
      .i_prompt_flush   (p_stat_flush),
      .i_prompt_multiple(p_stat_multiple),
      .i_prompt_partner (p_stat_partner),
      .i_delayed_flush  (d_stat_flush),
      .i_delayed_partner(d_stat_partner),
      .o_stats          (o_stats),
      .o_busy           (stats_busy),
      .o_idle           (stats_idle)
  );

  // Outcome events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      events_r <= '0;
    end else begin
      events_r <= '0;
      if (final_join && window_full) begin
        events_r[PORT_ARRIVAL] <= make_event(CNT_WINDOW_FULL, w_item_r.member.hit.module_id,
                                             w_item_r.member.slot);
      end else if (final_plain && w_item_r.kind == ITEM_SINGLE) begin
        events_r[PORT_ARRIVAL] <= make_event(w_item_r.reject, w_item_r.member.hit.module_id,
                                             w_item_r.member.slot);
      end
      events_r[PORT_CLOSE] <= p_outcome;
      if (move_skip) begin
        events_r[PORT_SKIP] <= make_event(CNT_DELAY_SKIP, head[0].member.hit.module_id,
                                          head[0].member.slot);
      end else if (final_join && push_skip) begin
        events_r[PORT_SKIP] <= make_event(CNT_DELAY_SKIP, w_item_r.member.hit.module_id,
                                          w_item_r.member.slot);
      end
    end
  end

  // Markers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      marker_valid_r <= 1'b0;
      marker_kind_r  <= ITEM_WMARK;
    end else begin
      marker_valid_r <= marker_emit;
      if (marker_emit) begin
        marker_kind_r <= w_item_r.kind;
      end
    end
  end

  assign o_in_ready     = skid_ready && i_rst_n;
  assign o_stall        = i_in_valid && !o_in_ready;
  assign o_events       = events_r;
  assign o_marker_valid = marker_valid_r;
  assign o_marker_kind  = marker_kind_r;

`ifndef SYNTHESIS
  // Entries held for the record queue are still open
  a_kept_entries_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      ((prompt_keep & ~p_live) == '0) && ((delayed_keep & ~d_live) == '0));

  a_one_move_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (move |-> head_valid[0]) and !(move && early));

  a_early_not_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (early |-> !head_due[0] && !d_full) and (second |-> pop && !head_due[1] && !move_skip));

  a_marker_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      marker_emit |-> records_idle && stats_idle && !p_closing && !d_closing);

  a_apply_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      w_valid_r && w_item_r.kind == ITEM_APPLY |-> !c_valid);

  // Once checked, a move that is not skipped waits for room only while the oldest entry closes
  a_delayed_room_on_the_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      w_valid_r && head_due[0] && full_checked_r && !d_full && d_live_full |-> d_closing);

  a_skip_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) move_skip |-> full_checked_r);

  a_no_window_event_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      !(move_skip && final_join && push_skip));

  a_close_outcomes_prompt_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      d_outcome == '0 && d_stat_multiple == '0);

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_in_ready);
`endif

endmodule
