// Merge root: takes the tree's items in key order, counts late singles, publishes the watermark
// W and releases singles, bounds and markers to the sorter at one item per cycle. Each item's
// time is compared with the release limit, APPLY_TIME and the close point in two stages on its
// way in, while W itself moves only through 37-bit key compares. When the view or the arm
// changes under an item already compared, we compare its time again before deciding on it.
// W never moves to the local-time hold point or past it until a stop has set the last frame, and
// an arm is taken or refused here against the W we publish while we hold it still.
module cbd_merge_root
  import cbd_pkg::*;
  import cbd_merge_pkg::*;
(
    input logic  i_clk,
    input logic  i_rst_n,
    input logic  i_start,
    input time_t i_start_time,
    input time_t i_hold,

    // Tree
    input  logic        i_valid,
    output logic        o_ready,
    input  merge_item_t i_item,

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

  localparam int IN_DEPTH = 2;
  localparam int IN_COUNT_W = $clog2(IN_DEPTH + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int STREAM_ITEM_W = $bits(stream_item_t);
  localparam int DECIDE_DEPTH = 2;
  localparam int RECHECK_CYCLES = 2;
  localparam int ARM_CHECK_CYCLES = 3;
  localparam int HOLD_FILL_CYCLES = 5;

  typedef enum logic [1:0] {
    CLOSE_READY = 2'd0,
    CLOSE_SENT  = 2'd1,
    CLOSE_SEEN  = 2'd2
  } close_state_e;

  // Compare results for one item
  typedef struct packed {
    logic before_limit;
    logic before_apply;
    logic after_close;
  } item_flags_t;

  // References, as presented and as decided on
  frame_view_t                       view_a_r;
  logic                              armed_a_r;
  tick_t                             apply_a_r;
  logic                              change_a_r;
  frame_view_t                       view_b_r;
  logic                              armed_b_r;
  time_t                             apply_point_b_r;
  time_t                             close_point_b_r;
  logic                              change_b_r;
  logic                              change_c_r;
  time_t                             limit_point;

  // Input queue and compare stages
  logic                              queue_rst_n;
  logic                              in_valid;
  logic                              in_pop;
  logic          [ MERGE_ITEM_W-1:0] in_data;
  logic          [   IN_COUNT_W-1:0] in_count;
  merge_item_t                       in_item;
  logic                              advance;
  logic                              stage1_valid_r;
  logic                              stage1_fresh_r;
  merge_item_t                       stage1_item_r;
  logic                              stage2_valid_r;
  logic                              stage2_fresh_r;
  merge_item_t                       stage2_item_r;
  item_flags_t                       stage2_flags;

  // Decision queue
  merge_item_t                       decide_item_r       [DECIDE_DEPTH];
  item_flags_t                       decide_flags_r      [DECIDE_DEPTH];
  logic                              decide_fresh_r      [DECIDE_DEPTH];
  logic          [              1:0] decide_count_r;
  logic          [              1:0] decide_age_r;
  logic                              decide_space_r;
  merge_item_t                       decide_item_nxt     [DECIDE_DEPTH];
  item_flags_t                       decide_flags_nxt    [DECIDE_DEPTH];
  logic                              decide_fresh_nxt    [DECIDE_DEPTH];
  logic          [              1:0] decide_count_nxt;
  logic                              decide_write;
  merge_item_t                       head;
  item_flags_t                       recheck_flags;
  logic                              recheck_ok;

  // Reference compares
  logic                              apply_before_limit;
  logic                              close_before_apply;
  logic                              wmark_before_apply;
  logic                              wmark_before_close;

  // Local-time hold
  time_t                             wmark_ahead_r;
  logic          [   KEY_TIME_W-1:0] hold_d1_r;
  logic          [   KEY_TIME_W-1:0] hold_d2_r;
  logic          [   KEY_TIME_W-1:0] ahead_d1_r;
  logic          [   KEY_TIME_W-1:0] ahead_d2_r;
  logic          [   KEY_TIME_W-1:0] hold_point_r;
  logic                              hold_before_ahead;
  logic                              hold_before_wmark;
  logic                              hold_behind_r;
  logic          [              2:0] hold_fill_r;
  logic                              hold_lifted_r;
  logic                              hold_valid;
  merge_key_t                        hold_key;
  logic                              head_in_hold;
  logic                              apply_in_hold;
  logic                              close_in_hold;

  // Arm check
  logic          [              1:0] arm_check_r;
  logic                              arm_wait_r;
  logic                              arm_accept;
  logic                              arm_answer_r;
  logic                              arm_ok_r;
  logic                              apply_hold;

  // Decision
  time_t                             wmark_r;
  logic          [       LINK_W-1:0] wmark_link_r;
  time_t                             wmark_nxt;
  logic          [       LINK_W-1:0] wmark_link_nxt;
  close_state_e                      close_state_r;
  close_state_e                      close_state_nxt;
  logic                              apply_done_r;
  logic                              apply_done_nxt;
  logic                              apply_published_r;
  logic                              apply_published_nxt;
  logic                              close_published_r;
  logic                              close_published_nxt;
  logic                              wmark_at_close;
  logic                              close_stale_ok;
  merge_key_t                        close_key;
  logic                              have;
  logic                              head_bound;
  logic                              close_allowed;
  logic                              leftover;
  logic                              close_step;
  merge_key_t                        head_key;
  merge_key_t                        wmark_key;
  merge_key_t                        apply_key;
  logic                              head_before_wmark;
  logic                              fresh;
  logic                              flags_ok;
  item_flags_t                       flags;
  logic                              credit;
  logic                              close_open;
  logic                              late_single;
  logic                              consume;
  logic                              late_event;
  logic                              emit;
  stream_item_t                      emit_item;

  // Frame slot and output
  logic                              post1_emit_r;
  logic                              post1_late_r;
  stream_item_t                      post1_item_r;
  logic                              post2_emit_r;
  logic                              post2_late_r;
  stream_item_t                      post2_item_r;
  fslot_t                            slot;
  stream_item_t                      out_push_item;
  logic                              out_ready;
  logic                              out_valid;
  logic          [STREAM_ITEM_W-1:0] out_data;
  logic          [  OUT_COUNT_W-1:0] out_count;
  stream_event_t                     event_r;
  logic                              apply_inserted_r;
  logic                              close_inserted_r;

  assign queue_rst_n = i_rst_n && !i_start;

  // References
  always_ff @(posedge i_clk) begin
    view_a_r        <= i_view;
    apply_a_r       <= i_apply_time;
    view_b_r        <= view_a_r;
    apply_point_b_r <= {apply_a_r, SUBTICK_W'(0)};
    close_point_b_r <= {view_a_r.mid, SUBTICK_W'(0)} + CLOSE_DELAY;
  end

  // Decisions wait two cycles after a reset, so the flag bits alone are reset here.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_a_r  <= 1'b0;
      armed_b_r  <= 1'b0;
      change_a_r <= 1'b1;
      change_b_r <= 1'b1;
      change_c_r <= 1'b1;
    end else begin
      armed_a_r <= i_armed;
      armed_b_r <= armed_a_r;
      change_a_r <= i_view.release_limit != view_a_r.release_limit || i_view.mid != view_a_r.mid
          || i_view.closing != view_a_r.closing || i_view.running != view_a_r.running
          || i_armed != armed_a_r || i_apply_time != apply_a_r;
      change_b_r <= change_a_r;
      change_c_r <= change_b_r;
    end
  end

  assign limit_point = {view_b_r.release_limit, SUBTICK_W'(0)};

  // Input queue
  cbd_fifo #(
      .WIDTH(MERGE_ITEM_W),
      .DEPTH(IN_DEPTH)
  ) u_in (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_item),
      .o_valid(in_valid),
      .i_ready(in_pop),
      .o_data (in_data),
      .o_count(in_count)
  );

  assign in_item = merge_item_t'(in_data);
  assign advance = decide_space_r;
  assign in_pop  = advance && in_valid;

  // Compare stages
  // Only the order of the compares is used
  /* verilator lint_off PINCONNECTEMPTY */
  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_limit (
      .i_clk   (i_clk),
      .i_en    (advance),
      .i_a     (single_time(in_item.single)),
      .i_b     (limit_point),
      .o_before(stage2_flags.before_limit),
      .o_equal ()
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_apply (
      .i_clk   (i_clk),
      .i_en    (advance),
      .i_a     (single_time(in_item.single)),
      .i_b     (apply_point_b_r),
      .o_before(stage2_flags.before_apply),
      .o_equal ()
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_close (
      .i_clk   (i_clk),
      .i_en    (advance),
      .i_a     (close_point_b_r),
      .i_b     (single_time(in_item.single)),
      .o_before(stage2_flags.after_close),
      .o_equal ()
  );

  always_ff @(posedge i_clk) begin
    if (!queue_rst_n) begin
      stage1_valid_r <= 1'b0;
      stage2_valid_r <= 1'b0;
    end else if (advance) begin
      stage1_valid_r <= in_valid;
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      stage1_item_r  <= in_item;
      stage1_fresh_r <= 1'b1;
      stage2_item_r  <= stage1_item_r;
      stage2_fresh_r <= stage1_fresh_r && !change_b_r;
    end else begin
      stage1_fresh_r <= stage1_fresh_r && !change_b_r;
      stage2_fresh_r <= stage2_fresh_r && !change_b_r;
    end
  end

  // Decision queue
  assign decide_write = advance && stage2_valid_r;

  always_comb begin
    logic [1:0] kept;

    for (int i = 0; i < DECIDE_DEPTH; i++) begin
      decide_item_nxt[i]  = decide_item_r[i];
      decide_flags_nxt[i] = decide_flags_r[i];
      decide_fresh_nxt[i] = decide_fresh_r[i] && !change_b_r;
    end

    kept = decide_count_r;
    if (consume) begin
      decide_item_nxt[0]  = decide_item_r[1];
      decide_flags_nxt[0] = decide_flags_r[1];
      decide_fresh_nxt[0] = decide_fresh_r[1] && !change_b_r;
      kept                = decide_count_r - 2'd1;
    end

    if (decide_write) begin
      decide_item_nxt[kept[0]]  = stage2_item_r;
      decide_flags_nxt[kept[0]] = stage2_flags;
      decide_fresh_nxt[kept[0]] = stage2_fresh_r && !change_b_r;
    end

    decide_count_nxt = kept + 2'(decide_write);
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < DECIDE_DEPTH; i++) begin
      decide_item_r[i]  <= decide_item_nxt[i];
      decide_flags_r[i] <= decide_flags_nxt[i];
      decide_fresh_r[i] <= decide_fresh_nxt[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!queue_rst_n) begin
      decide_count_r <= '0;
      decide_space_r <= 1'b0;
      decide_age_r   <= '0;
    end else begin
      decide_count_r <= decide_count_nxt;
      decide_space_r <= decide_count_nxt < 2'(DECIDE_DEPTH);
      if (consume || decide_count_r == '0) begin
        decide_age_r <= '0;
      end else if (decide_age_r != 2'(RECHECK_CYCLES)) begin
        decide_age_r <= decide_age_r + 2'd1;
      end
    end
  end

  assign head = decide_item_r[0];

  // Recheck of a head whose compares went stale
  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_recheck_limit (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (single_time(head.single)),
      .i_b     (limit_point),
      .o_before(recheck_flags.before_limit),
      .o_equal ()
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_recheck_apply (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (single_time(head.single)),
      .i_b     (apply_point_b_r),
      .o_before(recheck_flags.before_apply),
      .o_equal ()
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_recheck_close (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (close_point_b_r),
      .i_b     (single_time(head.single)),
      .o_before(recheck_flags.after_close),
      .o_equal ()
  );

  assign recheck_ok = decide_age_r == 2'(RECHECK_CYCLES) && !change_b_r && !change_c_r;

  // Reference compares
  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_apply_limit (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (apply_point_b_r),
      .i_b     (limit_point),
      .o_before(apply_before_limit),
      .o_equal ()
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_close_apply (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (close_point_b_r),
      .i_b     (apply_point_b_r),
      .o_before(close_before_apply),
      .o_equal ()
  );

  // W two cycles ago, which only errs towards earlier than W now
  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_wmark_apply (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (wmark_r),
      .i_b     (apply_point_b_r),
      .o_before(wmark_before_apply),
      .o_equal ()
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_wmark_close (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (wmark_r),
      .i_b     (close_point_b_r),
      .o_before(wmark_before_close),
      .o_equal ()
  );

  // Local-time hold. We use min(i_hold, W + AHEAD_LIMIT) of three cycles back, which lies within
  // the key window of every head, so key compares against it are exact. Until the compares have
  // filled after a start, and while i_hold is still behind W, nothing moves W.
  always_ff @(posedge i_clk) begin
    wmark_ahead_r <= wmark_r + AHEAD_LIMIT;
    hold_d1_r     <= i_hold[KEY_TIME_W-1:0];
    hold_d2_r     <= hold_d1_r;
    ahead_d1_r    <= wmark_ahead_r[KEY_TIME_W-1:0];
    ahead_d2_r    <= ahead_d1_r;
    hold_point_r  <= hold_before_ahead ? hold_d2_r : ahead_d2_r;
    hold_behind_r <= hold_before_wmark;
  end

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_hold_ahead (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (i_hold),
      .i_b     (wmark_ahead_r),
      .o_before(hold_before_ahead),
      .o_equal ()
  );

  cbd_time_cmp #(
      .WIDTH(TIME_W)
  ) u_cmp_hold_wmark (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (i_hold),
      .i_b     (wmark_r),
      .o_before(hold_before_wmark),
      .o_equal ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Once the last frame is set the stop time is known here, so the hold is lifted and the end of
  // every stream can raise W to the stop bound at once.
  always_ff @(posedge i_clk) begin
    if (!queue_rst_n) begin
      hold_fill_r   <= '0;
      hold_lifted_r <= 1'b0;
    end else begin
      if (hold_fill_r != 3'(HOLD_FILL_CYCLES)) begin
        hold_fill_r <= hold_fill_r + 3'd1;
      end
      if (view_b_r.running && view_b_r.last) begin
        hold_lifted_r <= 1'b1;
      end
    end
  end

  assign hold_valid = hold_fill_r == 3'(HOLD_FILL_CYCLES) && !hold_behind_r;
  assign hold_key = {hold_point_r, LINK_W'(0)};
  assign head_in_hold = hold_lifted_r || head.kind == MERGE_END || (hold_valid && key_before(
      head_key, hold_key
  ));
  assign apply_in_hold = hold_lifted_r || (hold_valid && key_before(apply_key, hold_key));
  assign close_in_hold = hold_lifted_r || (hold_valid && key_before(close_key, hold_key));

  // Arm check. W stands still from the cycle after the request until the compare of that W with
  // APPLY_TIME is out, and an accepted arm holds W at APPLY_TIME from the next cycle on. The
  // armed state then reaches us from the control unit a few cycles later.
  always_ff @(posedge i_clk) begin
    if (!queue_rst_n) begin
      arm_check_r  <= '0;
      arm_wait_r   <= 1'b0;
      arm_answer_r <= 1'b0;
      arm_ok_r     <= 1'b0;
    end else begin
      arm_answer_r <= arm_check_r == 2'd1;
      arm_ok_r     <= arm_accept;
      if (i_arm_req) begin
        arm_check_r <= 2'(ARM_CHECK_CYCLES);
      end else if (arm_check_r != '0) begin
        arm_check_r <= arm_check_r - 2'd1;
      end
      if (arm_accept) begin
        arm_wait_r <= 1'b1;
      end else if (armed_b_r) begin
        arm_wait_r <= 1'b0;
      end
    end
  end

  assign arm_accept = arm_check_r == 2'd1 && wmark_before_apply;
  assign apply_hold = (arm_wait_r || armed_b_r) && !apply_done_r;
  assign o_arm_answer = arm_answer_r && i_rst_n;
  assign o_arm_ok = arm_ok_r;

  // Decide
  assign have = decide_count_r != '0 && view_b_r.running && arm_check_r == '0;
  assign head_key = item_key(head);
  assign wmark_key = {wmark_r[KEY_TIME_W-1:0], wmark_link_r};
  assign apply_key = {apply_point_b_r[KEY_TIME_W-1:0], LINK_W'(0)};
  assign close_key = {close_point_b_r[KEY_TIME_W-1:0], LINK_W'(0)};
  assign wmark_at_close = !(wmark_before_close && key_before(wmark_key, close_key));
  assign close_stale_ok = !change_b_r && !change_c_r;
  assign head_before_wmark = key_before(head_key, wmark_key);
  assign fresh = decide_fresh_r[0] && !change_b_r;
  assign flags_ok = fresh || recheck_ok;
  assign flags = fresh ? decide_flags_r[0] : recheck_flags;
  assign credit = 3'(out_count) + 3'(post1_emit_r) + 3'(post2_emit_r) < 3'(OUT_DEPTH);
  assign close_open = close_state_r == CLOSE_READY && !view_b_r.closing;
  assign late_single = head.kind == MERGE_SINGLE && head_before_wmark;
  assign head_bound = head.kind == MERGE_BOUND || head.kind == MERGE_END;

  // The last frame closes only behind the end of every stream. Until then a single past its
  // close point is counted here as range, and a bound past it is dropped without moving W.
  assign close_allowed = !view_b_r.last || head.kind == MERGE_END;
  assign leftover = view_b_r.last && head.kind != MERGE_END && flags_ok && flags.after_close;

  always_comb begin
    consume             = 1'b0;
    late_event          = 1'b0;
    emit                = 1'b0;
    emit_item           = '0;
    emit_item.wmark     = wmark_r;
    wmark_nxt           = wmark_r;
    wmark_link_nxt      = wmark_link_r;
    close_state_nxt     = close_state_r;
    apply_done_nxt      = apply_done_r && armed_b_r;
    apply_published_nxt = apply_published_r && apply_hold;
    close_published_nxt = close_published_r && close_open;
    close_step          = 1'b0;

    case (close_state_r)
      CLOSE_SENT: if (view_b_r.closing) close_state_nxt = CLOSE_SEEN;
      CLOSE_SEEN: if (!view_b_r.closing) close_state_nxt = CLOSE_READY;
      default: ;
    endcase

    if (!have) begin
      // Nothing to decide
    end else if (head.kind == MERGE_LATE || late_single) begin
      consume    = 1'b1;
      late_event = 1'b1;
    end else if (head_bound && !key_before(wmark_key, head_key)) begin
      // W can already be past the close point of a stop that came late, so the close goes out
      // here even though no item moves W. The close point may lie far ahead of W here, where a
      // key compare would wrap, so only the 56-bit compare of W two cycles ago decides.
      if (close_open && close_allowed && close_stale_ok && !wmark_before_close && credit) begin
        emit            = 1'b1;
        emit_item.kind  = ITEM_CLOSE;
        close_state_nxt = CLOSE_SENT;
      end else begin
        consume = 1'b1;
      end
    end else if (leftover) begin
      consume    = 1'b1;
      late_event = head.kind == MERGE_SINGLE;
    end else if (flags_ok && credit) begin
      if (apply_hold && !flags.before_apply) begin
        // W goes to APPLY_TIME on its own item before the marker, unless it is there already.
        // The marker waits until the armed state has come round from the control unit.
        if (apply_published_r) begin
          if (armed_b_r) begin
            emit                = 1'b1;
            emit_item.kind      = ITEM_APPLY;
            apply_done_nxt      = 1'b1;
            apply_published_nxt = 1'b0;
          end
        end else if (!(wmark_before_apply && key_before(wmark_key, apply_key))) begin
          apply_published_nxt = 1'b1;
        end else if (close_before_apply && close_open) begin
          close_step = 1'b1;
        end else if (apply_before_limit && apply_in_hold) begin
          emit                = 1'b1;
          emit_item.kind      = ITEM_WMARK;
          emit_item.wmark     = apply_point_b_r;
          wmark_nxt           = apply_point_b_r;
          wmark_link_nxt      = '0;
          apply_published_nxt = 1'b1;
        end
      end else if (flags.after_close && close_open) begin
        close_step = 1'b1;
      end else if (flags.before_limit && head_in_hold) begin
        consume        = 1'b1;
        wmark_nxt      = single_time(head.single);
        wmark_link_nxt = single_module(head.single);
        if (head.kind == MERGE_SINGLE) begin
          emit             = 1'b1;
          emit_item.kind   = ITEM_SINGLE;
          emit_item.wmark  = single_time(head.single);
          emit_item.single = head.single;
        end else if (head.key_time != wmark_r[KEY_TIME_W-1:0]) begin
          emit            = 1'b1;
          emit_item.kind  = ITEM_WMARK;
          emit_item.wmark = single_time(head.single);
        end
      end
    end

    // Close step. W goes to the close point on its own item first, so every window of the frame
    // ends before the marker.
    if (close_step) begin
      if (close_published_r || wmark_at_close) begin
        emit                = 1'b1;
        emit_item.kind      = ITEM_CLOSE;
        close_state_nxt     = CLOSE_SENT;
        close_published_nxt = 1'b0;
      end else if (close_in_hold) begin
        emit                = 1'b1;
        emit_item.kind      = ITEM_WMARK;
        emit_item.wmark     = close_point_b_r;
        wmark_nxt           = close_point_b_r;
        wmark_link_nxt      = '0;
        close_published_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wmark_r           <= '0;
      wmark_link_r      <= '0;
      close_state_r     <= CLOSE_READY;
      apply_done_r      <= 1'b0;
      apply_published_r <= 1'b0;
      close_published_r <= 1'b0;
    end else if (i_start) begin
      wmark_r           <= i_start_time;
      wmark_link_r      <= '0;
      close_state_r     <= CLOSE_READY;
      apply_done_r      <= 1'b0;
      apply_published_r <= 1'b0;
      close_published_r <= 1'b0;
    end else begin
      wmark_r           <= wmark_nxt;
      wmark_link_r      <= wmark_link_nxt;
      close_state_r     <= close_state_nxt;
      apply_done_r      <= apply_done_nxt;
      apply_published_r <= apply_published_nxt;
      close_published_r <= close_published_nxt;
    end
  end

  // Frame slot of the head's own time, two cycles on
  cbd_frame_slot u_slot (
      .i_clk (i_clk),
      .i_time(single_time(head.single)),
      .i_view(view_b_r),
      .o_slot(slot)
  );

  always_ff @(posedge i_clk) begin
    if (!queue_rst_n) begin
      post1_emit_r <= 1'b0;
      post1_late_r <= 1'b0;
      post2_emit_r <= 1'b0;
      post2_late_r <= 1'b0;
    end else begin
      post1_emit_r <= emit;
      post1_late_r <= late_event;
      post2_emit_r <= post1_emit_r;
      post2_late_r <= post1_late_r;
    end
  end

  always_ff @(posedge i_clk) begin
    post1_item_r <= emit_item;
    if (late_event) begin
      post1_item_r.single <= head.single;
    end
    post2_item_r <= post1_item_r;
  end

  // Output
  always_comb begin
    out_push_item = post2_item_r;
    if (post2_item_r.kind == ITEM_SINGLE) begin
      out_push_item.slot = slot;
    end
  end

  cbd_fifo #(
      .WIDTH(STREAM_ITEM_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(queue_rst_n),
      .i_valid(post2_emit_r),
      .o_ready(out_ready),
      .i_data (out_push_item),
      .o_valid(out_valid),
      .i_ready(i_out_ready),
      .o_data (out_data),
      .o_count(out_count)
  );

  assign o_out_valid = out_valid && i_rst_n;
  assign o_out       = stream_item_t'(out_data);

  always_ff @(posedge i_clk) begin
    if (!queue_rst_n) begin
      event_r          <= '0;
      apply_inserted_r <= 1'b0;
      close_inserted_r <= 1'b0;
    end else begin
      event_r          <= '{post2_late_r, CNT_LATE, single_module(post2_item_r.single), slot};
      apply_inserted_r <= emit && emit_item.kind == ITEM_APPLY;
      close_inserted_r <= emit && emit_item.kind == ITEM_CLOSE;
    end
  end

  // Pulses stay low in reset from the first cycle on
  always_comb begin
    o_event       = event_r;
    o_event.valid = event_r.valid && i_rst_n;
  end

  assign o_wmark          = wmark_r;
  assign o_apply_inserted = apply_inserted_r && i_rst_n;
  assign o_close_inserted = close_inserted_r && i_rst_n;

`ifndef SYNTHESIS
  logic  checks_on_r;
  time_t wmark_q_r;
  logic  wmark_back;
  time_t last_out_wmark_r;
  logic  last_out_valid_r;
  logic  out_wmark_back;

  always_ff @(posedge i_clk) begin
    if (!queue_rst_n) begin
      last_out_valid_r <= 1'b0;
    end else if (o_out_valid && i_out_ready) begin
      last_out_valid_r <= 1'b1;
      last_out_wmark_r <= o_out.wmark;
    end
  end

  always_ff @(posedge i_clk) begin
    checks_on_r <= queue_rst_n;
    wmark_q_r   <= wmark_r;
  end

  assign wmark_back     = time_before(wmark_r, wmark_q_r);
  assign out_wmark_back = time_before(o_out.wmark, last_out_wmark_r);

  a_output_always_taken :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n) post2_emit_r |-> out_ready);

  a_wmark_never_decreases :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n || !checks_on_r) !wmark_back);

  a_stream_wmark_never_decreases :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n)
      o_out_valid && last_out_valid_r |-> !out_wmark_back);

  a_single_not_late :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n)
      emit && emit_item.kind == ITEM_SINGLE |-> !head_before_wmark);

  a_released_below_limit :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n)
      emit && emit_item.kind == ITEM_SINGLE |-> flags_ok && flags.before_limit);

  a_decide_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n) decide_count_r <= 2'(DECIDE_DEPTH));

  a_decide_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n)
      decide_write && !consume |-> decide_count_r < 2'(DECIDE_DEPTH));

  a_input_queue_in_range :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n) in_count <= IN_COUNT_W'(IN_DEPTH));

  a_close_step_allowed :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n) close_step |-> close_allowed);

  a_wmark_still_in_arm_check :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n)
      arm_check_r != '0 |-> wmark_nxt == wmark_r);

  a_late_event_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n || !checks_on_r)
      late_event |-> ##3 o_event.valid);
`endif

  // Induction invariants, checked as immediate assertions by the proofs that set CBD_INVARIANTS
`ifndef SYNTHESIS
  `define CBD_ROOT_INVARIANTS
`elsif CBD_INVARIANTS
  `define CBD_ROOT_INVARIANTS
`endif

`ifdef CBD_ROOT_INVARIANTS
  logic decide_ok;
  logic output_ok;

  assign decide_ok = decide_count_r <= 2'(DECIDE_DEPTH) &&
      (!decide_space_r || decide_count_r < 2'(DECIDE_DEPTH));
  assign output_ok = 3'(out_count) + 3'(post1_emit_r) + 3'(post2_emit_r) <= 3'(OUT_DEPTH) &&
      (!post2_emit_r || out_ready) && !(post1_emit_r && post1_late_r) &&
      !(post2_emit_r && post2_late_r);

`ifdef FORMAL
  always_comb begin
    if (queue_rst_n) begin
      a_decide_state : assert (decide_ok);
      a_output_credit : assert (output_ok);
    end
  end
`else
  a_decide_state :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n) decide_ok);
  a_output_credit :
  assert property (@(posedge i_clk) disable iff (!queue_rst_n) output_ok);
`endif
`endif
  `undef CBD_ROOT_INVARIANTS

endmodule
