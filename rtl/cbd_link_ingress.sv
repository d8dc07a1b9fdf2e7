// Link ingress for one detector module. We take a word on every cycle the link runs, extend its
// time to 56 bits, check it for form and order, and keep it as a raw word in a 64-entry RAM FIFO,
// with an epoch word written ahead of every word whose epoch differs from the last one written.
// The read side rebuilds each time from those epoch words and offers singles and heartbeat bounds
// to the merge leaf. Drops and dead ticks leave as lane events a fixed time after the take, except
// a drop stamped ahead of local time, which waits until local time passes its stamp so that a stop
// before then can still count it as range in the last frame.
module cbd_link_ingress
  import cbd_pkg::*;
#(
    parameter int LINK_ID = 0
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_tvalid,
    output logic                         o_tready,
    input  logic        [          63:0] i_tdata,
    input  logic                         i_run,
    input  logic                         i_start,
    input  logic                         i_stop,
    input  tick_t                        i_stop_time,
    input  logic                         i_stop_cut,
    input  logic                         i_stop_bank,
    input  logic                         i_enable,
    input  tick_t                        i_now,
    input  logic        [  SILENT_W-1:0] i_silent_timeout,
    input  logic        [LATENESS_W-1:0] i_lateness,
    input  frame_view_t                  i_view,
    output logic                         o_item_valid,
    input  logic                         i_item_ready,
    output link_item_t                   o_item,
    output logic                         o_silent,
    output logic                         o_lagging,
    output lane_event_t                  o_lane,
    output logic                         o_malformed
);

  localparam int WORD_W = 64;
  localparam int FIFO_DEPTH = 64;
  localparam int PTR_W = $clog2(FIFO_DEPTH);
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam logic [FIFO_COUNT_W-1:0] FIFO_FULL_COUNT = FIFO_COUNT_W'(FIFO_DEPTH);
  localparam int OUT_DEPTH = 2;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int ITEM_W = $bits(link_item_t);

  // The take is in cycle 0 and the order check resolves in cycle 5. The silence timer restarts
  // at the value it would have reached had it restarted at the take.
  localparam int TAKE_TO_RESOLVE = 5;
  localparam logic [SILENT_W-1:0] TIMER_AT_RESTART = SILENT_W'(TAKE_TO_RESOLVE + 1);
  localparam logic [SILENT_W-1:0] TIMER_MAX = '1;

  // Bits 48:33 of the tick counter are the local epoch, and bits 32:31 the top of its low time
  localparam int NOW_EPOCH_LSB = LINK_TIME_W - SUBTICK_W;
  localparam int NOW_QUARTER_LSB = NOW_EPOCH_LSB - 2;

  // A word 2^31 units ahead of local time would wait in its merge leaf, so we reject it here. The
  // bound is our own rule and does not follow the leaf limit.
  localparam tick_t FAR_AHEAD = tick_t'(1) << (KEY_TIME_W - 1 - SUBTICK_W);
  localparam logic [DEAD_W-1:0] DEAD_MAX = '1;

  // Held drops. A held stamp is never more than the far bound away from local time, so its low
  // HOLD_TIME_W tick bits and the local time rebuild it.
  localparam int HOLD_DEPTH = 4;
  localparam int HOLD_INDEX_W = $clog2(HOLD_DEPTH);
  localparam int HOLD_TIME_W = KEY_TIME_W - SUBTICK_W;
  localparam int HOLD_HIGH_W = TICK_W - HOLD_TIME_W;
  localparam int HOLD_DRAIN_MAX = 2 * HOLD_DEPTH + 8;

  // A due drop that finds a single or heartbeat in its way HOLD_WAIT cycles in a row closes the
  // port for one cycle, which gives it the gap it needs two cycles later.
  localparam int HOLD_WAIT = 4;
  localparam int HOLD_WAIT_W = $clog2(HOLD_WAIT + 1);
  localparam logic [HOLD_WAIT_W-1:0] HOLD_WAIT_LAST = HOLD_WAIT_W'(HOLD_WAIT - 1);
  localparam logic [HOLD_WAIT_W-1:0] HOLD_WAIT_FULL = HOLD_WAIT_W'(HOLD_WAIT);
  localparam int HOLD_RELEASE_MAX = HOLD_DEPTH * (HOLD_WAIT + 4);

  // Input register
  logic                            link_on;
  logic                            active;
  logic                            taken;
  logic                            in_valid_r;
  logic         [      WORD_W-1:0] in_word_r;
  tick_t                           in_now_r;

  // Decode and nearest epoch
  word_kind_e                      in_kind;
  epoch_word_t                     in_epoch_word;
  logic         [ LINK_TIME_W-1:0] local_low;
  logic         [     EPOCH_W-1:0] local_epoch;
  logic         [     EPOCH_W-1:0] local_epoch_up;
  logic         [     EPOCH_W-1:0] local_epoch_down;
  logic         [             1:0] local_quarter;
  logic         [   LINK_TIME_W:0] near_diff;
  logic                            epoch_in_range;
  logic                            decode_valid_r;
  logic         [      WORD_W-1:0] decode_word_r;
  logic                            decode_near_down_r;
  logic                            decode_near_up_r;
  logic                            decode_epoch_ok_r;
  logic         [     EPOCH_W-1:0] decode_local_epoch_r;
  logic         [     EPOCH_W-1:0] decode_local_epoch_up_r;
  logic         [     EPOCH_W-1:0] decode_local_epoch_down_r;

  // Time extension
  word_kind_e                      decode_kind;
  logic                            decode_epoch_accept;
  logic         [     EPOCH_W-1:0] near_epoch;
  logic         [     EPOCH_W-1:0] word_epoch;
  time_t                           decode_time;
  logic                            decode_malformed;
  logic                            epoch_seen_r;
  logic         [     EPOCH_W-1:0] epoch_r;

  // Order check pipeline
  logic                            extended_valid_r;
  logic         [      WORD_W-1:0] extended_word_r;
  time_t                           extended_time_r;
  logic                            extended_malformed_r;
  logic                            compare_valid_r;
  logic         [      WORD_W-1:0] compare_word_r;
  time_t                           compare_time_r;
  logic                            compare_malformed_r;
  logic                            compare_prev_valid_r;
  logic                            resolve_valid_r;
  logic         [      WORD_W-1:0] resolve_word_r;
  time_t                           resolve_time_r;
  logic                            resolve_malformed_r;
  logic                            resolve_prev_valid_r;
  logic                            before_last;
  logic                            before_second;
  logic                            before_prev;
  logic                            unused_equal_last;
  logic                            unused_equal_second;
  logic                            unused_equal_prev;
  logic                            prev_valid_r;
  time_t                           prev_time_r;
  logic                            accept_last_r;
  logic                            accept_second_r;
  fslot_t                          view_slot;
  fslot_t                          resolve_slot;

  // Far ahead of local time
  tick_t                           decode_far_r;
  tick_t                           extended_far_r;
  logic                            before_far;
  logic                            unused_equal_far;
  logic                            far_ahead;

  // Stop cut
  logic                            before_cut;
  logic                            unused_equal_cut;
  logic                            resolve_cut;

  // Refile at the stop
  logic                            before_local;
  logic                            unused_equal_local;
  logic                            file_ahead;
  logic                            drop_nxt;
  logic                            dead_nxt;
  logic                            now_bank_r;
  logic                            refile_clear;
  logic                            refile_pending;
  logic                            refile_stopped;
  logic                            refile_keep;
  logic                            refile_drop;
  logic                            refile_dead;
  logic         [     COUNT_W-1:0] refile_drops_r;
  logic         [     COUNT_W-1:0] refile_drops_nxt;
  logic         [     COUNT_W-1:0] refile_drops_base;
  logic         [     COUNT_W-1:0] refile_drops_up;
  logic         [     COUNT_W-1:0] refile_drops_down;
  logic         [     COUNT_W-1:0] refile_ticks_base;
  logic         [     COUNT_W-1:0] refile_ticks_up;
  logic         [     COUNT_W-1:0] refile_ticks_down;
  logic         [     COUNT_W-1:0] refile_ticks_r;
  logic         [     COUNT_W-1:0] refile_ticks_nxt;
  logic         [      DEAD_W-1:0] refile_chunk;
  logic                            refile_bank_r;
  logic                            refile_bank_nxt;

  // Held drops
  logic         [  HOLD_DEPTH-1:0] hold_valid_r;
  logic         [  HOLD_DEPTH-1:0] hold_order_r;
  logic         [ HOLD_TIME_W-1:0] hold_time_r               [HOLD_DEPTH];
  logic                            hold_ahead;
  logic                            hold_free;
  logic         [HOLD_INDEX_W-1:0] hold_free_index;
  logic                            hold_insert;
  logic                            drop_filed;
  logic         [HOLD_INDEX_W-1:0] scan_r;
  logic                            candidate_blocked;
  logic         [ HOLD_WAIT_W-1:0] blocked_r;
  logic                            stall_r;
  logic                            candidate_valid_r;
  logic         [HOLD_INDEX_W-1:0] candidate_index_r;
  logic                            candidate_order_r;
  logic         [ HOLD_TIME_W-1:0] candidate_time_r;
  logic         [   HOLD_TIME_W:0] candidate_diff;
  logic                            candidate_passed;
  logic                            candidate_borrow;
  logic                            candidate_due;
  logic         [ HOLD_HIGH_W-1:0] candidate_high;
  tick_t                           now_r;
  logic         [ HOLD_HIGH_W-1:0] now_high_up_r;
  logic         [ HOLD_HIGH_W-1:0] now_high_down_r;
  logic                            release_gap;
  logic                            release_fire;
  logic                            release_valid_r;
  logic                            release_compare_r;
  logic                            release_resolve_r;
  logic                            release_order_r;
  logic                            release_order_compare_r;
  logic                            release_order_resolve_r;
  tick_t                           release_time_r;
  time_t                           slot_time;
  tick_t                           cut_time;
  logic                            release_drop;
  fslot_t                          release_slot;

  // Resolve
  word_kind_e                      resolve_kind;
  logic                            resolve_single;
  logic                            resolve_heartbeat;
  logic                            resolve_epoch_accept;
  logic         [     EPOCH_W-1:0] resolve_epoch;
  logic                            order_before;
  logic                            in_order;
  logic                            order_error;

  // Holding registers and write port
  logic                            heartbeat_held_r;
  logic                            heartbeat_held_nxt;
  logic         [      WORD_W-1:0] heartbeat_word_r;
  logic         [      WORD_W-1:0] heartbeat_word_nxt;
  logic         [     EPOCH_W-1:0] heartbeat_epoch_r;
  logic         [     EPOCH_W-1:0] heartbeat_epoch_nxt;
  logic                            single_held_r;
  logic                            single_held_nxt;
  logic         [      WORD_W-1:0] single_word_r;
  logic         [      WORD_W-1:0] single_word_nxt;
  logic         [     EPOCH_W-1:0] single_epoch_r;
  logic         [     EPOCH_W-1:0] single_epoch_nxt;
  logic                            heartbeat_first_r;
  logic                            heartbeat_first_nxt;
  logic                            held_any;
  logic                            head_is_heartbeat;
  logic         [      WORD_W-1:0] head_word;
  logic         [     EPOCH_W-1:0] head_epoch;
  logic                            head_epoch_written;
  logic                            resolve_epoch_written;
  word_kind_e                      compare_kind;
  logic                            compare_timed;
  logic         [     EPOCH_W-1:0] compare_epoch;
  logic                            compare_epoch_written;
  logic                            written_epoch_valid_r;
  logic         [     EPOCH_W-1:0] written_epoch_r;
  logic                            write_held;
  logic                            write_incoming;
  logic                            write_epoch;
  logic         [     EPOCH_W-1:0] write_epoch_value;
  logic                            overflow;
  epoch_word_t                     epoch_entry;

  // FIFO RAM
  logic                            wr_en;
  logic         [      WORD_W-1:0] wr_data;
  logic         [       PTR_W-1:0] wr_ptr_r;
  logic                            rd_en;
  logic         [       PTR_W-1:0] rd_ptr_r;
  logic         [      WORD_W-1:0] rd_data;
  logic         [FIFO_COUNT_W-1:0] count_r;
  logic         [FIFO_COUNT_W-1:0] count_nxt;
  logic                            full_r;

  // Read side
  logic                            read_pending_r;
  logic         [     EPOCH_W-1:0] read_epoch_r;
  word_kind_e                      read_kind;
  single_word_t                    read_single;
  link_item_t                      read_item;
  logic                            out_push;
  logic                            out_pop;
  logic                            out_rst_n;
  logic                            out_ready;
  logic                            out_valid;
  logic         [      ITEM_W-1:0] out_data;
  logic         [ OUT_COUNT_W-1:0] out_count;
  logic         [ OUT_COUNT_W-1:0] out_claimed;

  // Lagging
  tick_t                           decode_floor_r;
  tick_t                           extended_floor_r;
  tick_t                           floor_r;
  logic                            before_floor;
  logic                            unused_equal_floor;
  logic                            timely;
  logic                            timely_accept;
  logic                            behind;
  logic                            unused_equal_behind;
  logic                            behind_valid_r;
  logic                            behind_valid_d1_r;
  logic         [    SILENT_W-1:0] lag_timer_r;
  logic                            lagging_r;

  // Silence and events
  logic         [    SILENT_W-1:0] timer_r;
  logic                            timer_restart;
  logic                            busy;
  logic                            silent_r;
  logic                            drop_valid_r;
  counter_e                        drop_outcome_r;
  fslot_t                          drop_slot_r;
  logic                            dead_valid_r;
  logic         [      DEAD_W-1:0] dead_ticks_r;
  fslot_t                          dead_slot_r;
  logic                            malformed_r;

  // Input register
  assign link_on  = i_run && i_enable;
  assign active   = link_on && !stall_r;
  assign o_tready = active && i_rst_n;
  assign taken    = i_tvalid && o_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= taken;
    end
  end

  always_ff @(posedge i_clk) begin
    in_word_r <= i_tdata;
    in_now_r  <= i_now;
  end

  // Decode
  assign in_epoch_word    = in_word_r;
  assign in_kind          = in_epoch_word.kind;
  assign local_low        = {in_now_r[NOW_EPOCH_LSB-1:0], SUBTICK_W'(0)};
  assign local_epoch      = in_now_r[TICK_W-1:NOW_EPOCH_LSB];
  assign local_quarter    = in_now_r[NOW_EPOCH_LSB-1:NOW_QUARTER_LSB];
  assign local_epoch_up   = local_epoch + 1'b1;
  assign local_epoch_down = local_epoch - 1'b1;

  // Low bits more than half a wrap away from local time belong to the neighbouring epoch, so we
  // keep only the borrow and the top bit of the difference.
  assign near_diff        = {1'b0, in_word_r[LINK_TIME_W-1:0]} - {1'b0, local_low};

  always_comb begin
    epoch_in_range = 1'b0;
    if (in_epoch_word.epoch == local_epoch) begin
      epoch_in_range = 1'b1;
    end else if (in_epoch_word.epoch == local_epoch_up && local_quarter == 2'b11) begin
      epoch_in_range = 1'b1;
    end else if (in_epoch_word.epoch == local_epoch_down && local_quarter == 2'b00) begin
      epoch_in_range = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      decode_valid_r <= 1'b0;
    end else begin
      decode_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    decode_word_r <= in_word_r;
    decode_floor_r <= in_now_r - TICK_W'(i_lateness);
    decode_far_r <= in_now_r + FAR_AHEAD;
    decode_near_down_r <= !near_diff[LINK_TIME_W] && near_diff[LINK_TIME_W-1];
    decode_near_up_r <= near_diff[LINK_TIME_W] && !near_diff[LINK_TIME_W-1];
    decode_epoch_ok_r <= in_kind == WORD_EPOCH && in_epoch_word.zero == '0 && epoch_in_range;
    decode_local_epoch_r <= local_epoch;
    decode_local_epoch_up_r <= local_epoch_up;
    decode_local_epoch_down_r <= local_epoch_down;
  end

  // Time extension
  assign decode_kind = word_kind_e'(decode_word_r[WORD_W-1:WORD_W-2]);
  assign decode_epoch_accept = decode_valid_r && decode_epoch_ok_r;

  assign decode_malformed = decode_kind == WORD_RESERVED ||
      (decode_kind == WORD_EPOCH && !decode_epoch_ok_r);

  always_comb begin
    near_epoch = decode_local_epoch_r;
    if (decode_near_down_r) begin
      near_epoch = decode_local_epoch_down_r;
    end else if (decode_near_up_r) begin
      near_epoch = decode_local_epoch_up_r;
    end

    word_epoch  = epoch_seen_r ? epoch_r : near_epoch;
    decode_time = {word_epoch, decode_word_r[LINK_TIME_W-1:0]};
    if (decode_kind == WORD_EPOCH) begin
      decode_time = {decode_word_r[EPOCH_W-1:0], LINK_TIME_W'(0)};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      epoch_seen_r <= 1'b0;
    end else if (decode_epoch_accept) begin
      epoch_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode_epoch_accept) begin
      epoch_r <= decode_word_r[EPOCH_W-1:0];
    end
  end

  // Order check pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      extended_valid_r <= 1'b0;
      compare_valid_r  <= 1'b0;
      resolve_valid_r  <= 1'b0;
    end else begin
      extended_valid_r <= decode_valid_r;
      compare_valid_r  <= extended_valid_r;
      resolve_valid_r  <= compare_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    extended_word_r      <= decode_word_r;
    extended_time_r      <= decode_time;
    extended_malformed_r <= decode_malformed;
    extended_floor_r     <= decode_floor_r;
    extended_far_r       <= decode_far_r;
    compare_word_r       <= extended_word_r;
    compare_time_r       <= extended_time_r;
    compare_malformed_r  <= extended_malformed_r;
    compare_prev_valid_r <= prev_valid_r;
    resolve_word_r       <= compare_word_r;
    resolve_time_r       <= compare_time_r;
    resolve_malformed_r  <= compare_malformed_r;
    resolve_prev_valid_r <= compare_prev_valid_r;
  end

  // Acceptance of the two words ahead is not known when a compare starts, so we compare with
  // both of them and with the last accepted time as it stood then. Resolve takes whichever of
  // the three was accepted last.
  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_compare_last (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (extended_time_r),
      .i_b     (compare_time_r),
      .o_before(before_last),
      .o_equal (unused_equal_last)
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_compare_second (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (extended_time_r),
      .i_b     (resolve_time_r),
      .o_before(before_second),
      .o_equal (unused_equal_second)
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_compare_prev (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (extended_time_r),
      .i_b     (prev_time_r),
      .o_before(before_prev),
      .o_equal (unused_equal_prev)
  );

  // Against local time minus LATENESS at the take, for the lagging state
  cbd_time_cmp #(
      .WIDTH(TICK_W)
  ) u_compare_floor (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (extended_time_r[TIME_W-1:SUBTICK_W]),
      .i_b     (extended_floor_r),
      .o_before(before_floor),
      .o_equal (unused_equal_floor)
  );

  // Frame slot, ready at resolve
  cbd_frame_slot u_slot (
      .i_clk (i_clk),
      .i_time(slot_time),
      .i_view(i_view),
      .o_slot(view_slot)
  );

  // Far ahead
  cbd_time_cmp #(
      .WIDTH(TICK_W)
  ) u_compare_far (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (extended_time_r[TIME_W-1:SUBTICK_W]),
      .i_b     (extended_far_r),
      .o_before(before_far),
      .o_equal (unused_equal_far)
  );

  assign far_ahead = !before_far;

  // Stop cut
  // The published view shows the stop only some cycles after the stop cycle. A drop or dead tick at
  // or after the stop time must land in the last frame, so from the cut on (two cycles after the
  // stop, when the accountant has the bank of the stop time) we compare every word against the
  // stop time ourselves. The stop time is held by the control block until the next stop.
  cbd_time_cmp #(
      .WIDTH(TICK_W)
  ) u_compare_cut (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (cut_time),
      .i_b     (i_stop_time),
      .o_before(before_cut),
      .o_equal (unused_equal_cut)
  );

  assign resolve_cut = i_stop_cut && !before_cut;

  // A word far ahead counts in the frame of local time, because its own time means nothing
  always_comb begin
    resolve_slot = view_slot;
    if (resolve_cut) begin
      resolve_slot.range = 1'b1;
      resolve_slot.bank  = i_stop_bank;
    end else if (far_ahead) begin
      resolve_slot.range = 1'b0;
      resolve_slot.bank  = i_view.now_bank;
    end
  end

  // Resolve
  assign resolve_kind = word_kind_e'(resolve_word_r[WORD_W-1:WORD_W-2]);
  assign resolve_single = resolve_valid_r && resolve_kind == WORD_SINGLE;
  assign resolve_heartbeat = resolve_valid_r && resolve_kind == WORD_HEARTBEAT;
  assign resolve_epoch = resolve_time_r[TIME_W-1:LINK_TIME_W];

  assign resolve_epoch_accept = resolve_valid_r && resolve_kind == WORD_EPOCH &&
      !resolve_malformed_r;

  always_comb begin
    if (accept_last_r) begin
      order_before = before_last;
    end else if (accept_second_r) begin
      order_before = before_second;
    end else begin
      order_before = resolve_prev_valid_r && before_prev;
    end
  end

  assign in_order    = (resolve_single || resolve_heartbeat) && !order_before && !far_ahead;
  assign order_error = (resolve_single || resolve_heartbeat) && (order_before || far_ahead);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      accept_last_r   <= 1'b0;
      accept_second_r <= 1'b0;
      prev_valid_r    <= 1'b0;
    end else begin
      accept_last_r   <= in_order;
      accept_second_r <= accept_last_r;
      if (in_order) begin
        prev_valid_r <= 1'b1;
      end
    end
  end

  // A single later dropped for overflow still sets the previous time, since it was in order.
  always_ff @(posedge i_clk) begin
    if (in_order) begin
      prev_time_r <= resolve_time_r;
    end
  end

  // Held words leave in arrival order, at most one heartbeat and one single, each behind its own
  // epoch word when that epoch differs from the last one written. A newer heartbeat replaces the
  // held one and goes behind everything else, and a single that finds the single slot still
  // taken is dropped as overflow.
  assign held_any = heartbeat_held_r || single_held_r;
  assign head_is_heartbeat = heartbeat_held_r && (!single_held_r || heartbeat_first_r);
  assign head_word = head_is_heartbeat ? heartbeat_word_r : single_word_r;
  assign head_epoch = head_is_heartbeat ? heartbeat_epoch_r : single_epoch_r;
  assign head_epoch_written = written_epoch_valid_r && head_epoch == written_epoch_r;
  assign resolve_epoch_written = written_epoch_valid_r && resolve_epoch == written_epoch_r;

  // An idle port writes the epoch that the next word will need, so a link that starts at full
  // rate does not have to park its first word.
  assign compare_kind = word_kind_e'(compare_word_r[WORD_W-1:WORD_W-2]);
  assign compare_epoch = compare_time_r[TIME_W-1:LINK_TIME_W];
  assign compare_epoch_written = written_epoch_valid_r && compare_epoch == written_epoch_r;

  assign compare_timed = compare_valid_r &&
      (compare_kind == WORD_SINGLE || compare_kind == WORD_HEARTBEAT);

  always_comb begin
    write_held        = 1'b0;
    write_incoming    = 1'b0;
    write_epoch       = 1'b0;
    write_epoch_value = resolve_epoch;

    if (!full_r) begin
      if (held_any) begin
        if (head_epoch_written) begin
          write_held = 1'b1;
        end else begin
          write_epoch       = 1'b1;
          write_epoch_value = head_epoch;
        end
      end else if (in_order) begin
        if (resolve_epoch_written) begin
          write_incoming = 1'b1;
        end else begin
          write_epoch = 1'b1;
        end
      end else if (resolve_epoch_accept && !resolve_epoch_written) begin
        write_epoch = 1'b1;
      end else if (compare_timed && !compare_epoch_written) begin
        write_epoch       = 1'b1;
        write_epoch_value = compare_epoch;
      end
    end
  end

  // Park or drop
  always_comb begin
    heartbeat_held_nxt  = heartbeat_held_r && !(write_held && head_is_heartbeat);
    heartbeat_word_nxt  = heartbeat_word_r;
    heartbeat_epoch_nxt = heartbeat_epoch_r;
    single_held_nxt     = single_held_r && !(write_held && !head_is_heartbeat);
    single_word_nxt     = single_word_r;
    single_epoch_nxt    = single_epoch_r;
    heartbeat_first_nxt = heartbeat_first_r;
    overflow            = 1'b0;

    if (in_order && !write_incoming) begin
      if (resolve_heartbeat) begin
        heartbeat_held_nxt  = 1'b1;
        heartbeat_word_nxt  = resolve_word_r;
        heartbeat_epoch_nxt = resolve_epoch;
        heartbeat_first_nxt = 1'b0;
      end else if (!single_held_nxt) begin
        single_held_nxt     = 1'b1;
        single_word_nxt     = resolve_word_r;
        single_epoch_nxt    = resolve_epoch;
        heartbeat_first_nxt = 1'b1;
      end else begin
        overflow = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      heartbeat_held_r      <= 1'b0;
      single_held_r         <= 1'b0;
      heartbeat_first_r     <= 1'b0;
      written_epoch_valid_r <= 1'b0;
    end else begin
      heartbeat_held_r  <= heartbeat_held_nxt;
      single_held_r     <= single_held_nxt;
      heartbeat_first_r <= heartbeat_first_nxt;
      if (write_epoch) begin
        written_epoch_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    heartbeat_word_r  <= heartbeat_word_nxt;
    heartbeat_epoch_r <= heartbeat_epoch_nxt;
    single_word_r     <= single_word_nxt;
    single_epoch_r    <= single_epoch_nxt;
    if (write_epoch) begin
      written_epoch_r <= write_epoch_value;
    end
  end

  always_comb begin
    epoch_entry       = '0;
    epoch_entry.kind  = WORD_EPOCH;
    epoch_entry.epoch = write_epoch_value;
  end

  assign wr_en = write_held || write_incoming || write_epoch;

  always_comb begin
    wr_data = resolve_word_r;
    if (write_epoch) begin
      wr_data = epoch_entry;
    end else if (write_held) begin
      wr_data = head_word;
    end
  end

  // FIFO RAM
  cbd_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(WORD_W)
  ) u_fifo_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_ptr_r),
      .i_wr_data(wr_data),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_ptr_r),
      .o_rd_data(rd_data)
  );

  assign count_nxt = count_r + FIFO_COUNT_W'(wr_en) - FIFO_COUNT_W'(rd_en);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      full_r   <= 1'b0;
    end else begin
      if (wr_en) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (rd_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_nxt;
      full_r  <= count_nxt == FIFO_FULL_COUNT;
    end
  end

  // A read is issued only when the output queue will have room for its word, counting the read
  // already in flight, so the RAM word can always be pushed the cycle it appears.
  assign out_pop     = out_valid && i_item_ready;
  assign out_claimed = out_count + OUT_COUNT_W'(read_pending_r) - OUT_COUNT_W'(out_pop);
  assign rd_en       = count_r != '0 && out_claimed < OUT_COUNT_W'(OUT_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      read_pending_r <= 1'b0;
    end else begin
      read_pending_r <= rd_en;
    end
  end

  assign read_kind   = read_single.kind;
  assign read_single = rd_data;
  assign out_push    = read_pending_r && read_kind != WORD_EPOCH;

  always_ff @(posedge i_clk) begin
    if (read_pending_r && read_kind == WORD_EPOCH) begin
      read_epoch_r <= rd_data[EPOCH_W-1:0];
    end
  end

  // Bounds carry only their time
  always_comb begin
    read_item                  = '0;
    read_item.is_single        = read_kind == WORD_SINGLE;
    read_item.single.timestamp = {read_epoch_r, read_single.time_low};
    if (read_kind == WORD_SINGLE) begin
      read_item.single.module_id = LINK_W'(LINK_ID);
      read_item.single.crystal   = read_single.crystal;
      read_item.single.energy    = read_single.energy;
      read_item.single.pileup    = read_single.pileup;
    end
  end

  // Output queue
  assign out_rst_n = i_rst_n && !i_start;

  cbd_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(out_rst_n),
      .i_valid(out_push),
      .o_ready(out_ready),
      .i_data (read_item),
      .o_valid(out_valid),
      .i_ready(i_item_ready),
      .o_data (out_data),
      .o_count(out_count)
  );

  assign o_item_valid  = out_valid;
  assign o_item        = out_data;

  // Lagging
  // The bound is the previous accepted time, and it is behind once it falls under local time minus
  // LATENESS. Words that are behind still restart the silence timer, so only this timer lets a
  // link that keeps sending old words stop holding the merge.
  assign timely        = !before_floor;
  assign timely_accept = in_order && timely;

  always_ff @(posedge i_clk) begin
    floor_r <= i_now - TICK_W'(i_lateness);
  end

  cbd_time_cmp #(
      .WIDTH(TICK_W)
  ) u_compare_behind (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (prev_time_r[TIME_W-1:SUBTICK_W]),
      .i_b     (floor_r),
      .o_before(behind),
      .o_equal (unused_equal_behind)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      behind_valid_d1_r <= 1'b0;
      behind_valid_r    <= 1'b0;
    end else begin
      behind_valid_d1_r <= prev_valid_r;
      behind_valid_r    <= behind_valid_d1_r && prev_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      lag_timer_r <= '0;
      lagging_r   <= 1'b0;
    end else if (!link_on || timely_accept || silent_r) begin
      lag_timer_r <= '0;
      lagging_r   <= 1'b0;
    end else if (!(behind_valid_r && behind)) begin
      lag_timer_r <= '0;
    end else begin
      if (lag_timer_r != TIMER_MAX) begin
        lag_timer_r <= lag_timer_r + 1'b1;
      end
      if (lag_timer_r >= i_silent_timeout) begin
        lagging_r <= 1'b1;
      end
    end
  end

  assign o_lagging = lagging_r && link_on;

  // Silence
  // An epoch word counts only once the link has a bound, so that epoch words alone can't hold W
  assign timer_restart = in_order || (resolve_epoch_accept && prev_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      timer_r <= '0;
    end else if (timer_restart) begin
      timer_r <= TIMER_AT_RESTART;
    end else if (timer_r != TIMER_MAX) begin
      timer_r <= timer_r + 1'b1;
    end
  end

  assign busy = in_valid_r || decode_valid_r || extended_valid_r || compare_valid_r ||
      resolve_valid_r || held_any || count_r != '0 || read_pending_r || out_count != '0;

  // Only a word accepted in time order revives a silent link, so a link whose words are all
  // rejected stays silent and never holds the merge. The leaf's silent bound keeps a margin for
  // the cycles a reviving word spends before its order check. After a stop, a link with a refile
  // to do or a word still in flight is not silent, even if it was before, so that its stream ends
  // only once both are done. The stop bound has no such margin, and a reviving word taken up to 3
  // cycles before the stop cycle is checked only after the leaf has seen the stop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silent_r <= 1'b1;
    end else if (i_start) begin
      silent_r <= 1'b0;
    end else if (silent_r) begin
      silent_r <= !timer_restart && !refile_stopped && (i_run || !busy);
    end else begin
      silent_r <= !taken && !busy && !refile_stopped && (!link_on || timer_r >= i_silent_timeout);
    end
  end

  assign o_silent = silent_r;

  // Silent ticks. Each cycle is decided at resolve, TAKE_TO_RESOLVE cycles late, once we know whether
  // the word taken in it restarts the timer. The timer is then past the timeout by TAKE_TO_RESOLVE + 1
  // exactly when the expiry seen that many cycles ago still stands, because a restart in between
  // leaves it below SILENT_TICK_RESTARTED.
  localparam logic [SILENT_W-1:0] SILENT_TICK_RESTARTED = TIMER_AT_RESTART +
      SILENT_W'(TAKE_TO_RESOLVE + 1);

  logic [TAKE_TO_RESOLVE:0] expired_r;
  logic [TAKE_TO_RESOLVE-1:0] enabled_r;
  logic off_since_r;
  logic timed_out;
  logic silent_tick;
  logic silent_tick_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      expired_r   <= '0;
      enabled_r   <= '1;
      off_since_r <= 1'b0;
    end else begin
      expired_r   <= {expired_r[TAKE_TO_RESOLVE-1:0], timer_r >= i_silent_timeout};
      enabled_r   <= {enabled_r[TAKE_TO_RESOLVE-2:0], i_enable || !i_run};
      off_since_r <= !timer_restart && (off_since_r || !enabled_r[TAKE_TO_RESOLVE-1]);
    end
  end

  assign timed_out   = expired_r[TAKE_TO_RESOLVE] && timer_r >= SILENT_TICK_RESTARTED;
  assign silent_tick = !enabled_r[TAKE_TO_RESOLVE-1] || off_since_r || timed_out;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      silent_tick_r <= 1'b0;
    end else begin
      silent_tick_r <= silent_tick;
    end
  end

  // Refile at the stop
  // A drop or dead tick stamped ahead of local time can be filed in the open frame after the frame
  // of local time, and a stop before local time gets there leaves that frame unwritten. We keep a
  // tally of what was filed that way since the bank of local time last changed, and once the cut
  // shows the stop bank is not that bank, we file the tally again as range in the last frame.
  // The copies in the unwritten bank are never read.
  cbd_time_cmp #(
      .WIDTH(TICK_W)
  ) u_compare_local (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (extended_time_r[TIME_W-1:SUBTICK_W]),
      .i_b     (i_now),
      .o_before(before_local),
      .o_equal (unused_equal_local)
  );

  assign drop_nxt = (resolve_single && order_error) || overflow;
  assign dead_nxt = resolve_heartbeat && in_order;
  assign file_ahead = !resolve_cut && !before_local && resolve_slot.bank != i_view.now_bank;

  // The now bank moves on after the stop, so it clears the tally only before the cut
  assign refile_clear = !i_stop_cut && i_view.now_bank != now_bank_r;
  assign refile_pending = refile_drops_r != '0 || refile_ticks_r != '0 || hold_valid_r != '0 ||
      release_valid_r || release_compare_r || release_resolve_r;
  assign refile_stopped = refile_pending && !i_run;
  assign refile_keep = i_stop_cut && refile_bank_r != i_stop_bank;
  assign refile_drop = refile_keep && refile_drops_r != '0 && !drop_filed && !release_drop;
  assign refile_dead = refile_keep && refile_ticks_r != '0 && !dead_nxt;
  assign refile_chunk = (refile_ticks_r > COUNT_W'(DEAD_MAX)) ? DEAD_MAX :
      refile_ticks_r[DEAD_W-1:0];

  // The sums are formed from registers alone and the late drop and dead decisions only select,
  // because the decisions come at the end of the resolve cycle. The tally grows only before the
  // cut and shrinks only after it.
  assign refile_drops_base = refile_clear ? '0 : refile_drops_r;
  assign refile_ticks_base = refile_clear ? '0 : refile_ticks_r;
  assign refile_drops_up = refile_drops_base + 1'b1;
  assign refile_ticks_up = refile_ticks_base + COUNT_W'(resolve_word_r[LINK_TIME_W+:DEAD_W]);
  assign refile_drops_down = refile_drops_r - 1'b1;
  assign refile_ticks_down = refile_ticks_r - COUNT_W'(refile_chunk);

  always_comb begin
    refile_drops_nxt = refile_drops_base;
    refile_ticks_nxt = refile_ticks_base;
    refile_bank_nxt  = refile_bank_r;

    if (i_stop_cut) begin
      refile_drops_nxt = '0;
      refile_ticks_nxt = '0;
      if (refile_keep) begin
        refile_drops_nxt = refile_drop ? refile_drops_down : refile_drops_r;
        refile_ticks_nxt = refile_dead ? refile_ticks_down : refile_ticks_r;
      end
    end else begin
      if (drop_filed && file_ahead) begin
        refile_drops_nxt = refile_drops_up;
        refile_bank_nxt  = resolve_slot.bank;
      end
      if (dead_nxt && file_ahead) begin
        refile_ticks_nxt = refile_ticks_up;
        refile_bank_nxt  = resolve_slot.bank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      now_bank_r     <= 1'b0;
      refile_drops_r <= '0;
      refile_ticks_r <= '0;
      refile_bank_r  <= 1'b0;
    end else begin
      now_bank_r     <= i_view.now_bank;
      refile_drops_r <= refile_drops_nxt;
      refile_ticks_r <= refile_ticks_nxt;
      refile_bank_r  <= refile_bank_nxt;
    end
  end

  // Held drops
  // A drop stamped at or after local time is not filed when it resolves, because a stop before
  // local time reaches the stamp must count it as range in the last frame, and the stop time is
  // not known yet. It waits here and is filed once local time has passed its stamp, against the
  // frame view of that cycle. After the cut every held drop is filed at once, and the stop time
  // compare turns the ones at or after it into range. A drop that finds the store full is filed
  // when it resolves, as if it were not ahead.
  assign hold_ahead  = drop_nxt && !resolve_cut && !far_ahead && !before_local;
  assign hold_insert = hold_ahead && hold_free;
  assign drop_filed  = drop_nxt && !hold_insert;

  always_comb begin
    hold_free       = 1'b0;
    hold_free_index = '0;
    for (int e = HOLD_DEPTH - 1; e >= 0; e--) begin
      if (!hold_valid_r[e]) begin
        hold_free       = 1'b1;
        hold_free_index = HOLD_INDEX_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      hold_valid_r <= '0;
    end else begin
      if (release_fire) begin
        hold_valid_r[candidate_index_r] <= 1'b0;
      end
      if (hold_insert) begin
        hold_valid_r[hold_free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_insert) begin
      hold_order_r[hold_free_index] <= order_error;
      hold_time_r[hold_free_index]  <= resolve_time_r[SUBTICK_W+:HOLD_TIME_W];
    end
  end

  // Scan one entry a cycle, and keep a due candidate until it goes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      scan_r            <= '0;
      candidate_valid_r <= 1'b0;
    end else if (!candidate_blocked) begin
      scan_r            <= scan_r + 1'b1;
      candidate_valid_r <= hold_valid_r[scan_r] && !(release_fire && candidate_index_r == scan_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!candidate_blocked) begin
      candidate_index_r <= scan_r;
      candidate_order_r <= hold_order_r[scan_r];
      candidate_time_r  <= hold_time_r[scan_r];
    end
    now_r           <= i_now;
    now_high_up_r   <= i_now[TICK_W-1:HOLD_TIME_W] + 1'b1;
    now_high_down_r <= i_now[TICK_W-1:HOLD_TIME_W] - 1'b1;
  end

  // The borrow of the low difference tells which side of a wrap of the low bits the stamp lies
  assign candidate_diff   = {1'b0, now_r[HOLD_TIME_W-1:0]} - {1'b0, candidate_time_r};
  assign candidate_borrow = candidate_diff[HOLD_TIME_W];
  assign candidate_passed = !candidate_diff[HOLD_TIME_W-1];
  assign candidate_due    = candidate_valid_r && (candidate_passed || i_stop_cut);

  always_comb begin
    candidate_high = now_r[TICK_W-1:HOLD_TIME_W];
    if (candidate_passed && candidate_borrow) begin
      candidate_high = now_high_down_r;
    end else if (!candidate_passed && !candidate_borrow) begin
      candidate_high = now_high_up_r;
    end
  end

  // A released drop borrows the slot and cut compares of the order check pipeline, so it goes
  // only when the next word into the extended stage is neither a single nor a heartbeat. Its
  // resolve cycle then has no drop of its own.
  assign release_gap = !(decode_valid_r &&
      (decode_kind == WORD_SINGLE || decode_kind == WORD_HEARTBEAT));
  assign release_fire = candidate_due && release_gap;
  assign candidate_blocked = candidate_due && !release_gap;

  // Port stall
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || !candidate_blocked) begin
      blocked_r <= '0;
    end else if (blocked_r != HOLD_WAIT_FULL) begin
      blocked_r <= blocked_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stall_r <= 1'b0;
    end else begin
      stall_r <= candidate_blocked && blocked_r == HOLD_WAIT_LAST;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      release_valid_r   <= 1'b0;
      release_compare_r <= 1'b0;
      release_resolve_r <= 1'b0;
    end else begin
      release_valid_r   <= release_fire;
      release_compare_r <= release_valid_r;
      release_resolve_r <= release_compare_r;
    end
  end

  always_ff @(posedge i_clk) begin
    release_time_r          <= {candidate_high, candidate_time_r};
    release_order_r         <= candidate_order_r;
    release_order_compare_r <= release_order_r;
    release_order_resolve_r <= release_order_compare_r;
  end

  assign slot_time = release_valid_r ? {release_time_r, SUBTICK_W'(0)} : extended_time_r;
  assign cut_time = release_valid_r ? release_time_r : extended_time_r[TIME_W-1:SUBTICK_W];
  assign release_drop = release_resolve_r;
  assign release_slot = resolve_cut ? '{range: 1'b1, bank: i_stop_bank} : view_slot;

  // Lane events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      drop_valid_r <= 1'b0;
      dead_valid_r <= 1'b0;
      malformed_r  <= 1'b0;
    end else begin
      drop_valid_r <= drop_filed || refile_drop || release_drop;
      dead_valid_r <= dead_nxt || refile_dead;
      malformed_r <= (resolve_valid_r && resolve_malformed_r) || (resolve_heartbeat && order_error);
    end
  end

  always_ff @(posedge i_clk) begin
    drop_outcome_r <= order_error ? CNT_ORDER : CNT_OVERFLOW;
    drop_slot_r    <= resolve_slot;
    dead_ticks_r   <= resolve_word_r[LINK_TIME_W+:DEAD_W];
    dead_slot_r    <= resolve_slot;
    if (refile_drop) begin
      drop_outcome_r <= CNT_ORDER;
      drop_slot_r    <= '{range: 1'b1, bank: i_stop_bank};
    end
    if (release_drop) begin
      drop_outcome_r <= release_order_resolve_r ? CNT_ORDER : CNT_OVERFLOW;
      drop_slot_r    <= release_slot;
    end
    if (refile_dead) begin
      dead_ticks_r <= refile_chunk;
      dead_slot_r  <= '{range: 1'b1, bank: i_stop_bank};
    end
  end

  always_comb begin
    o_lane.drop_valid   = drop_valid_r;
    o_lane.drop_outcome = drop_outcome_r;
    o_lane.drop_slot    = drop_slot_r;
    o_lane.dead_valid   = dead_valid_r;
    o_lane.dead_ticks   = dead_ticks_r;
    o_lane.dead_slot    = dead_slot_r;
    o_lane.fifo_full    = full_r;
    o_lane.silent       = silent_tick_r;
  end

  assign o_malformed = malformed_r;

`ifndef SYNTHESIS
  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  // Merge side order
  logic  last_out_valid_r;
  time_t last_out_time_r;
  logic  read_epoch_valid_r;
  logic  out_before_last;

  assign out_before_last = time_before(o_item.single.timestamp, last_out_time_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      last_out_valid_r   <= 1'b0;
      read_epoch_valid_r <= 1'b0;
    end else begin
      if (out_pop) begin
        last_out_valid_r <= 1'b1;
        last_out_time_r  <= o_item.single.timestamp;
      end
      if (read_pending_r && read_kind == WORD_EPOCH) begin
        read_epoch_valid_r <= 1'b1;
      end
    end
  end

  a_tready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_tready);

  // The stop time is the local time of the first cycle with TREADY low
  a_stop_with_tready_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |-> !o_tready);

  a_no_write_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_en |-> count_r != FIFO_FULL_COUNT);

  a_no_read_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_en |-> count_r != '0);

  a_full_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) full_r == (count_r == FIFO_FULL_COUNT));

  a_output_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) out_push |-> out_ready);

  a_epoch_before_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      out_push |-> read_epoch_valid_r);

  a_items_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      out_pop && last_out_valid_r |-> !out_before_last);

  a_drop_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lane.drop_valid |-> o_lane.drop_outcome inside {CNT_OVERFLOW, CNT_ORDER});

  a_one_drop_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(order_error && overflow));

  // Every slot is taken against a view of the current run, also in the first cycles after a start
  a_slot_view_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      extended_valid_r || release_valid_r |-> i_view.running);

  // Words resolved after the cut are either cut or before the stop time, so the tally is closed
  a_no_refile_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_stop_cut |-> !((drop_filed || dead_nxt) && file_ahead));

  a_refile_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      !(refile_drops_r == '1 && drop_filed && file_ahead));

  a_refile_only_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      refile_drop || refile_dead |-> !i_run);

  // A full store files at once, and a released drop never meets another drop on the lane
  a_full_store_files_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      hold_ahead && !hold_free |-> drop_filed);

  a_release_lane_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      release_drop |-> !drop_nxt && !refile_drop);

  a_release_after_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      release_fire && !i_stop_cut |-> candidate_passed);

  // The store empties within HOLD_DRAIN_MAX cycles of the cut
  int unsigned hold_drain_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || !i_stop_cut || hold_valid_r == '0) begin
      hold_drain_age_r <= 0;
    end else begin
      hold_drain_age_r <= hold_drain_age_r + 1;
    end
  end

  a_hold_drains_after_cut :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      hold_drain_age_r < HOLD_DRAIN_MAX);

  // Every held drop leaves the store within HOLD_RELEASE_MAX cycles of local time reaching its
  // stamp, also on a link that takes a single or heartbeat in every cycle. Its lane event follows
  // four cycles later.
  // Narrow saturating counters keep the proofs cheap
  localparam int DUE_AGE_W = $clog2(HOLD_RELEASE_MAX + 2);
  localparam logic [DUE_AGE_W-1:0] DUE_AGE_LIMIT = DUE_AGE_W'(HOLD_RELEASE_MAX);
  localparam logic [DUE_AGE_W-1:0] DUE_AGE_TOP = DUE_AGE_W'(HOLD_RELEASE_MAX + 1);

  for (genvar e = 0; e < HOLD_DEPTH; e++) begin : g_hold_check
    logic [HOLD_TIME_W-1:0] due_diff;
    logic [  DUE_AGE_W-1:0] due_age_r;

    assign due_diff = i_now[HOLD_TIME_W-1:0] - hold_time_r[e];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start || !hold_valid_r[e] || due_diff[HOLD_TIME_W-1]) begin
        due_age_r <= '0;
      end else if (due_age_r != DUE_AGE_TOP) begin
        due_age_r <= due_age_r + 1'b1;
      end
    end

    a_held_drop_leaves :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) due_age_r <= DUE_AGE_LIMIT);
  end

  a_stall_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) stall_r |=> !stall_r);

  // Each closed cycle lets a drop go within two cycles. A word that needs no order check can
  // leave a gap first, so the drop may go before the gap of the stall.
  logic [1:0] stall_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || release_fire) begin
      stall_wait_r <= '0;
    end else if ((stall_r || stall_wait_r != '0) && stall_wait_r != 2'd3) begin
      stall_wait_r <= stall_wait_r + 1'b1;
    end
  end

  a_stall_gives_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) stall_wait_r != 2'd3);

  a_item_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      o_item_valid && !i_item_ready |=> o_item_valid && $stable(
      o_item
  ));

`endif

  // Induction invariants. The proof front end defines SYNTHESIS, so the induction proofs turn these
  // on with CBD_INVARIANTS and check them as immediate assertions, which hold in the same cycle.
`ifndef SYNTHESIS
  `define CBD_INGRESS_INVARIANTS
`elsif CBD_INVARIANTS
  `define CBD_INGRESS_INVARIANTS
`endif

`ifdef CBD_INGRESS_INVARIANTS
  logic fifo_state_ok;
  logic output_state_ok;
  logic held_kinds_ok;
  logic candidate_held_ok;
  logic release_gap_ok;
  logic extended_timed;
  logic compare_timed_word;

  assign fifo_state_ok = count_r <= FIFO_FULL_COUNT && full_r == (count_r == FIFO_FULL_COUNT) &&
      wr_ptr_r == rd_ptr_r + PTR_W'(count_r);
  assign output_state_ok = out_valid == (out_count != '0) && (!read_pending_r || out_ready) &&
      out_count + OUT_COUNT_W'(read_pending_r) <= OUT_COUNT_W'(OUT_DEPTH);
  assign held_kinds_ok =
      (!single_held_r || word_kind_e'(single_word_r[WORD_W-1:WORD_W-2]) == WORD_SINGLE) &&
      (!heartbeat_held_r || word_kind_e'(heartbeat_word_r[WORD_W-1:WORD_W-2]) == WORD_HEARTBEAT);
  assign candidate_held_ok = !candidate_valid_r || hold_valid_r[candidate_index_r];

  // A released drop travels in a gap of the order check pipeline
  assign extended_timed = extended_valid_r &&
      word_kind_e'(extended_word_r[WORD_W-1:WORD_W-2]) inside {WORD_SINGLE, WORD_HEARTBEAT};
  assign compare_timed_word = compare_valid_r && compare_kind inside {WORD_SINGLE, WORD_HEARTBEAT};
  assign release_gap_ok = !((release_valid_r && extended_timed) ||
                             (release_compare_r && compare_timed_word) ||
                             (release_resolve_r && (resolve_single || resolve_heartbeat)));

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      a_fifo_state : assert (fifo_state_ok);
      a_output_state : assert (output_state_ok);
      a_held_kinds : assert (held_kinds_ok);
      a_candidate_held : assert (candidate_held_ok);
      a_release_gap : assert (release_gap_ok);
    end
  end
`else
  a_fifo_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_state_ok);
  a_output_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) output_state_ok);
  a_held_kinds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_kinds_ok);
  a_candidate_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) candidate_held_ok);
  a_release_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) release_gap_ok);
`endif
`endif
  `undef CBD_INGRESS_INVARIANTS

endmodule
