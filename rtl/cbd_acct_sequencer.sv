// Frame sequencer. We keep B(k), B(k+1), B(k+2) and the descriptors of the two open frames, and
// work out each new boundary serially with one pipelined compare pair and one two-stage adder,
// because boundaries change at most once per frame. A separate close process counts the drain,
// has the counters flushed and hands the closed frame to the statistics unit.
module cbd_acct_sequencer
  import cbd_pkg::*;
#(
    parameter int DRAIN_CYCLES = EVENT_DRAIN_CYCLES
) (
    input logic  i_clk,
    input logic  i_rst_n,
    input tick_t i_now,

    input  logic  i_start,
    input  logic  i_stop,
    input  tick_t i_stop_time,
    output logic  o_active,
    output logic  o_stopped,

    // Only the frame settings of the set are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_set_t i_shadow_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     i_armed,
    input  tick_t    i_apply_time,
    output logic     o_bind_done,
    input  time_t    i_wmark,

    output frame_view_t o_view,
    output logic        o_now_in_frame,
    input  logic        i_close_inserted,
    input  logic        i_marker_valid,
    input  item_kind_e  i_marker_kind,

    output logic        o_flush,
    output logic        o_flush_bank,
    input  logic        i_flush_done,
    output logic        o_release,
    output logic        o_reading,
    output logic        o_frame_ready,
    output frame_desc_t o_frame_desc,
    input  logic        i_frame_done
);

  localparam int NUM_CMP = 2;
  localparam int LOW_W = (TICK_W + 1) / 2;
  localparam int HIGH_W = TICK_W - LOW_W;
  localparam int WAIT_W = 2;
  localparam logic [WAIT_W-1:0] PIPE_WAIT = WAIT_W'(2);
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int NUM_FIRST = 2;

  typedef struct packed {
    logic [FRAME_LEN_W-1:0]  length;
    tick_t                   t_ref;
    logic [RATE_MANT_W-1:0]  rate_mant;
    logic [RATE_SHIFT_W-1:0] rate_shift;
  } frame_set_t;

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_DISPATCH,
    SEQ_BIND_CMP,
    SEQ_BIND_ADD,
    SEQ_STOP_CMP,
    SEQ_STOP_SUB,
    SEQ_ARM_CMP,
    SEQ_PUBLISH,
    SEQ_RUN
  } seq_state_e;

  typedef enum logic [2:0] {
    CLOSE_IDLE,
    CLOSE_MARKER,
    CLOSE_DRAIN,
    CLOSE_FLUSH,
    CLOSE_READY
  } close_state_e;

  // Working state
  seq_state_e                     state_r;
  logic         [     WAIT_W-1:0] wait_r;
  logic                           active_r;
  logic         [FRAME_IDX_W-1:0] index_r;
  tick_t        [            2:0] boundary_r;
  frame_desc_t  [            1:0] desc_r;
  frame_set_t                     set_r;
  frame_set_t                     bind_set_r;
  logic         [            1:0] bind_queue_r;
  logic                           bind_sel_r;
  logic                           last_r;
  logic                           show_last_r;
  logic                           advancing_r;
  logic                           bind_done_r;
  logic                           stopped_r;

  // Arm tracking
  logic                           arm_seen_r;
  logic                           arm_pending_r;
  logic                           arm_bound_r;
  logic                           hold_r;
  logic                           arm_rise;
  frame_set_t                     shadow_frame_set;

  // Stop tracking
  logic                           stop_pending_r;
  logic                           stop_checked_r;
  tick_t                          stop_time_r;
  logic                           stop_early_r;

  // Close tracking
  close_state_e                   close_state_r;
  logic         [    DRAIN_W-1:0] drain_r;
  logic                           closing_r;
  logic                           flushed_r;
  logic                           flush_r;
  logic                           release_r;
  logic                           frame_ready_r;
  frame_desc_t                    desc_out_r;
  logic                           ready_sent_r;
  logic                           done_pending_r;
  logic                           ready_fire;
  logic                           done_accept;
  logic                           close_marker;
  logic                           publish_advance;

  // Compare pair and adder
  tick_t        [    NUM_CMP-1:0] cmp_a_r;
  tick_t        [    NUM_CMP-1:0] cmp_b_r;
  logic         [    NUM_CMP-1:0] cmp_before;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the ordering of the compare is used here
  logic         [    NUM_CMP-1:0] cmp_equal;
  /* verilator lint_on UNUSEDSIGNAL */
  tick_t                          add_a_r;
  tick_t                          add_b_r;
  logic                           add_carry_in_r;
  logic         [      LOW_W-1:0] add_low_r;
  logic                           add_carry_r;
  logic         [     HIGH_W-1:0] add_a_high_r;
  logic         [     HIGH_W-1:0] add_b_high_r;
  tick_t                          sum_r;
  logic         [        LOW_W:0] add_low;

  // First view adders
  tick_t        [  NUM_FIRST-1:0] first_span;
  logic         [  NUM_FIRST-1:0] first_carry_r;
  logic         [      LOW_W-1:0] first_low_r      [NUM_FIRST];
  logic         [     HIGH_W-1:0] first_high_r     [NUM_FIRST];
  logic         [     HIGH_W-1:0] first_start_r;
  tick_t        [  NUM_FIRST-1:0] first_bound;
  logic                           first_view_r;

  // Published view
  logic                           view_running_r;
  logic         [FRAME_IDX_W-1:0] view_index_r;
  tick_t                          view_start_r;
  tick_t                          view_mid_r;
  tick_t                          view_stop_r;
  logic                           view_last_r;
  frame_view_t                    stage_view_r;
  logic                           stage_hold_r;
  frame_view_t                    out_view_r;
  frame_view_t                    slot_view;
  frame_view_t                    now_view;
  fslot_t                         now_slot;
  logic                           now_cut_r;

  // Stop cut of the published view
  logic         [            1:0] cut_wait_r;
  logic         [FRAME_IDX_W-1:0] cut_index_r      [2];
  logic                           cut_r;
  logic                           cut_mid_r;
  tick_t                          cut_limit_r;
  logic         [FRAME_IDX_W-1:0] stop_index_r;
  logic                           cut_here;
  logic                           stop_before_mid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           stop_at_mid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [            1:0] now_open_r;
  tick_t                          hold_bound;

  assign shadow_frame_set = '{
          length: i_shadow_set.frame_length,
          t_ref: i_shadow_set.t_ref,
          rate_mant: i_shadow_set.rate_mant,
          rate_shift: i_shadow_set.rate_shift
      };

  assign arm_rise = i_armed && !arm_seen_r && active_r;
  assign close_marker = i_marker_valid && i_marker_kind == ITEM_CLOSE;
  assign ready_fire      = close_state_r == CLOSE_FLUSH && (flushed_r || i_flush_done) &&
      state_r == SEQ_RUN;
  assign done_accept = close_state_r == CLOSE_READY && i_frame_done;
  assign publish_advance = state_r == SEQ_PUBLISH && advancing_r;

  // Compare pair
  for (genvar c = 0; c < NUM_CMP; c++) begin : g_cmp
    cbd_time_cmp #(
        .WIDTH(TICK_W)
    ) u_cmp (
        .i_clk   (i_clk),
        .i_en    (1'b1),
        .i_a     (cmp_a_r[c]),
        .i_b     (cmp_b_r[c]),
        .o_before(cmp_before[c]),
        .o_equal (cmp_equal[c])
    );
  end

  // Adder, low half then high half
  assign add_low = {1'b0, add_a_r[LOW_W-1:0]} + {1'b0, add_b_r[LOW_W-1:0]} +
      (LOW_W + 1)'(add_carry_in_r);

  always_ff @(posedge i_clk) begin
    add_low_r    <= add_low[LOW_W-1:0];
    add_carry_r  <= add_low[LOW_W];
    add_a_high_r <= add_a_r[TICK_W-1:LOW_W];
    add_b_high_r <= add_b_r[TICK_W-1:LOW_W];
    sum_r        <= {add_a_high_r + add_b_high_r + HIGH_W'(add_carry_r), add_low_r};
  end

  // First view. The serial bind takes about 14 cycles, but a link may send from the cycle after the
  // start, and its first lane event takes its slot three cycles later. So we add L and 2L to
  // FRAME_START on the side, low half in the start cycle and high half in the next, and publish
  // B(0) to B(2) at once. An arm can't rebind frame 0 here, because its APPLY_TIME must be later
  // than W, which starts at FRAME_START.
  assign first_span[0] = TICK_W'(i_shadow_set.frame_length);
  assign first_span[1] = TICK_W'({i_shadow_set.frame_length, 1'b0});

  always_ff @(posedge i_clk) begin
    first_start_r <= i_shadow_set.frame_start[TICK_W-1:LOW_W];
    for (int b = 0; b < NUM_FIRST; b++) begin
      {first_carry_r[b], first_low_r[b]} <= {1'b0, i_shadow_set.frame_start[LOW_W-1:0]} +
          {1'b0, first_span[b][LOW_W-1:0]};
      first_high_r[b] <= first_span[b][TICK_W-1:LOW_W];
    end
  end

  for (genvar b = 0; b < NUM_FIRST; b++) begin : g_first
    assign first_bound[b] = {
      first_start_r + first_high_r[b] + HIGH_W'(first_carry_r[b]), first_low_r[b]
    };
  end

  // Sequencer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= SEQ_IDLE;
      wait_r         <= '0;
      active_r       <= 1'b0;
      index_r        <= '0;
      boundary_r     <= '0;
      desc_r         <= '0;
      set_r          <= '0;
      bind_set_r     <= '0;
      bind_queue_r   <= '0;
      bind_sel_r     <= 1'b0;
      last_r         <= 1'b0;
      show_last_r    <= 1'b0;
      advancing_r    <= 1'b0;
      bind_done_r    <= 1'b0;
      stopped_r      <= 1'b0;
      arm_seen_r     <= 1'b0;
      arm_pending_r  <= 1'b0;
      arm_bound_r    <= 1'b0;
      hold_r         <= 1'b0;
      stop_pending_r <= 1'b0;
      stop_checked_r <= 1'b0;
      stop_time_r    <= '0;
      stop_early_r   <= 1'b0;
      ready_sent_r   <= 1'b0;
      done_pending_r <= 1'b0;
      cmp_a_r        <= '0;
      cmp_b_r        <= '0;
      add_a_r        <= '0;
      add_b_r        <= '0;
      add_carry_in_r <= 1'b0;
      view_running_r <= 1'b0;
      view_index_r   <= '0;
      view_start_r   <= '0;
      view_mid_r     <= '0;
      view_stop_r    <= '0;
      view_last_r    <= 1'b0;
      first_view_r   <= 1'b0;
    end else begin
      bind_done_r  <= 1'b0;
      stopped_r    <= 1'b0;
      first_view_r <= 1'b0;
      if (wait_r != '0) begin
        wait_r <= wait_r - WAIT_W'(1);
      end

      // Handshakes latched for the state machine
      if (ready_fire) begin
        ready_sent_r <= 1'b1;
      end
      if (done_accept) begin
        done_pending_r <= 1'b1;
      end
      if (i_stop && active_r) begin
        stop_pending_r <= 1'b1;
        stop_checked_r <= 1'b0;
        stop_time_r    <= i_stop_time;
      end
      if (arm_rise) begin
        arm_seen_r    <= 1'b1;
        arm_pending_r <= 1'b1;
        hold_r        <= 1'b1;
      end

      case (state_r)
        // The merge can close frame 0 on the first view, before the bind is done. No advance is
        // marked, so that the first publish keeps that closing flag.
        SEQ_IDLE: begin
          if (i_start) begin
            state_r        <= SEQ_DISPATCH;
            active_r       <= 1'b1;
            index_r        <= '0;
            boundary_r[0]  <= i_shadow_set.frame_start;
            set_r          <= shadow_frame_set;
            bind_queue_r   <= 2'b11;
            last_r         <= 1'b0;
            show_last_r    <= 1'b0;
            advancing_r    <= 1'b0;
            first_view_r   <= 1'b1;
            arm_bound_r    <= 1'b0;
            stop_pending_r <= 1'b0;
            stop_checked_r <= 1'b0;
            ready_sent_r   <= 1'b0;
            done_pending_r <= 1'b0;
          end
        end

        SEQ_DISPATCH: begin
          wait_r <= PIPE_WAIT;
          if (bind_queue_r != '0) begin
            state_r    <= SEQ_BIND_CMP;
            bind_sel_r <= !bind_queue_r[0];
            cmp_a_r[0] <= bind_queue_r[0] ? boundary_r[0] : boundary_r[1];
            cmp_b_r[0] <= i_apply_time;
          end else if (stop_pending_r && !stop_checked_r) begin
            state_r    <= SEQ_STOP_CMP;
            cmp_a_r[0] <= stop_time_r;
            cmp_b_r[0] <= boundary_r[1];
            cmp_a_r[1] <= stop_time_r;
            cmp_b_r[1] <= boundary_r[0];
          end else begin
            state_r <= SEQ_PUBLISH;
          end
        end

        // Frame settings from the armed set once APPLY_TIME is at or before B(j)
        SEQ_BIND_CMP: begin
          if (wait_r == '0) begin
            state_r <= SEQ_BIND_ADD;
            wait_r <= PIPE_WAIT;
            add_a_r <= bind_sel_r ? boundary_r[1] : boundary_r[0];
            add_carry_in_r <= 1'b0;
            if (i_armed && !arm_bound_r && !cmp_before[0]) begin
              bind_set_r  <= shadow_frame_set;
              set_r       <= shadow_frame_set;
              arm_bound_r <= 1'b1;
              bind_done_r <= 1'b1;
              add_b_r     <= TICK_W'(shadow_frame_set.length);
            end else begin
              bind_set_r <= set_r;
              add_b_r    <= TICK_W'(set_r.length);
            end
          end
        end

        SEQ_BIND_ADD: begin
          if (wait_r == '0) begin
            state_r <= SEQ_DISPATCH;
            if (bind_sel_r) begin
              boundary_r[2] <= sum_r;
            end else begin
              boundary_r[1] <= sum_r;
            end
            bind_queue_r[bind_sel_r] <= 1'b0;
            desc_r[bind_sel_r] <= '{
                index: index_r + FRAME_IDX_W'(bind_sel_r),
                start: bind_sel_r ? boundary_r[1] : boundary_r[0],
                length: bind_set_r.length,
                t_ref: bind_set_r.t_ref,
                rate_mant: bind_set_r.rate_mant,
                rate_shift: bind_set_r.rate_shift,
                truncated: 1'b0
            };
          end
        end

        // A stop inside frame k truncates it, unless frame k has been handed over already. A
        // stop before B(k) gives an empty frame, but the view still ends at the stop time so
        // that the stop bound of the leaves lies past the close point.
        SEQ_STOP_CMP: begin
          if (wait_r == '0) begin
            if (cmp_before[0] && !ready_sent_r) begin
              state_r        <= SEQ_STOP_SUB;
              wait_r         <= PIPE_WAIT;
              stop_early_r   <= cmp_before[1];
              add_a_r        <= stop_time_r;
              add_b_r        <= ~boundary_r[0];
              add_carry_in_r <= 1'b1;
            end else begin
              state_r        <= SEQ_DISPATCH;
              stop_checked_r <= 1'b1;
            end
          end
        end

        // A closing frame keeps its view, so only its descriptor is cut. While advancing, the
        // closing flag still belongs to the frame just handed over.
        SEQ_STOP_SUB: begin
          if (wait_r == '0) begin
            state_r             <= SEQ_DISPATCH;
            desc_r[0].length    <= stop_early_r ? '0 : sum_r[FRAME_LEN_W-1:0];
            desc_r[0].truncated <= 1'b1;
            last_r              <= 1'b1;
            stop_pending_r      <= 1'b0;
            if (!closing_r || advancing_r) begin
              boundary_r[1] <= stop_time_r;
              boundary_r[2] <= stop_time_r;
              show_last_r   <= 1'b1;
            end
          end
        end

        // Rebind the first open frame at or after APPLY_TIME
        SEQ_ARM_CMP: begin
          if (wait_r == '0) begin
            state_r <= SEQ_DISPATCH;
            if (i_armed && !arm_bound_r && !closing_r && !last_r) begin
              if (!cmp_before[0] && !ready_sent_r) begin
                bind_queue_r <= 2'b11;
              end else if (!cmp_before[1]) begin
                bind_queue_r <= 2'b10;
              end
            end
          end
        end

        SEQ_PUBLISH: begin
          state_r        <= SEQ_RUN;
          advancing_r    <= 1'b0;
          view_running_r <= 1'b1;
          view_index_r   <= index_r;
          view_start_r   <= boundary_r[0];
          view_mid_r     <= boundary_r[1];
          view_stop_r    <= boundary_r[2];
          view_last_r    <= show_last_r;
          if (!arm_pending_r && !arm_rise) begin
            hold_r <= 1'b0;
          end
        end

        SEQ_RUN: begin
          if (done_pending_r) begin
            done_pending_r <= 1'b0;
            if (last_r) begin
              state_r        <= SEQ_IDLE;
              active_r       <= 1'b0;
              view_running_r <= 1'b0;
              stopped_r      <= 1'b1;
              hold_r         <= 1'b0;
            end else begin
              state_r        <= SEQ_DISPATCH;
              index_r        <= index_r + FRAME_IDX_W'(1);
              boundary_r[0]  <= boundary_r[1];
              boundary_r[1]  <= boundary_r[2];
              desc_r[0]      <= desc_r[1];
              bind_queue_r   <= 2'b10;
              advancing_r    <= 1'b1;
              ready_sent_r   <= 1'b0;
              stop_checked_r <= 1'b0;
            end
          end else if (arm_pending_r) begin
            state_r       <= SEQ_ARM_CMP;
            wait_r        <= PIPE_WAIT;
            arm_pending_r <= 1'b0;
            cmp_a_r[0]    <= boundary_r[0];
            cmp_b_r[0]    <= i_apply_time;
            cmp_a_r[1]    <= boundary_r[1];
            cmp_b_r[1]    <= i_apply_time;
          end else if (stop_pending_r && !stop_checked_r) begin
            state_r <= SEQ_DISPATCH;
          end
        end

        default: begin
          state_r <= SEQ_IDLE;
        end
      endcase

      // First view of the run, the cycle after the start
      if (first_view_r) begin
        view_running_r <= 1'b1;
        view_index_r   <= '0;
        view_start_r   <= boundary_r[0];
        view_mid_r     <= first_bound[0];
        view_stop_r    <= first_bound[1];
        view_last_r    <= 1'b0;
      end

      // A cancelled arm is forgotten at once
      if (!i_armed) begin
        arm_seen_r    <= 1'b0;
        arm_pending_r <= 1'b0;
        arm_bound_r   <= 1'b0;
        if (state_r == SEQ_RUN) begin
          hold_r <= 1'b0;
        end
      end
    end
  end

  // Two-step close
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_state_r <= CLOSE_IDLE;
      drain_r       <= '0;
      closing_r     <= 1'b0;
      flushed_r     <= 1'b0;
      flush_r       <= 1'b0;
      release_r     <= 1'b0;
      frame_ready_r <= 1'b0;
      desc_out_r    <= '0;
    end else begin
      flush_r       <= 1'b0;
      release_r     <= 1'b0;
      frame_ready_r <= 1'b0;

      case (close_state_r)
        CLOSE_IDLE: begin
          if (i_close_inserted && active_r) begin
            close_state_r <= CLOSE_MARKER;
            closing_r     <= 1'b1;
          end
        end

        CLOSE_MARKER: begin
          if (close_marker) begin
            close_state_r <= CLOSE_DRAIN;
            drain_r       <= DRAIN_W'(DRAIN_CYCLES);
          end
        end

        CLOSE_DRAIN: begin
          if (drain_r == '0) begin
            close_state_r <= CLOSE_FLUSH;
            flushed_r     <= 1'b0;
            flush_r       <= 1'b1;
          end else begin
            drain_r <= drain_r - DRAIN_W'(1);
          end
        end

        CLOSE_FLUSH: begin
          if (i_flush_done) begin
            flushed_r <= 1'b1;
          end
          if (ready_fire) begin
            close_state_r <= CLOSE_READY;
            frame_ready_r <= 1'b1;
            desc_out_r    <= desc_r[0];
          end
        end

        CLOSE_READY: begin
          if (i_frame_done) begin
            close_state_r <= CLOSE_IDLE;
            release_r     <= 1'b1;
          end
        end

        default: begin
          close_state_r <= CLOSE_IDLE;
        end
      endcase

      if (publish_advance || stopped_r) begin
        closing_r <= 1'b0;
      end
    end
  end

  // The view goes out two registers after the working state, in step with the now bank
  assign hold_bound = (view_index_r == '0) ? view_start_r : view_mid_r;

  // The last frame has no successor to wait for. Singles up to the close point after the stop time
  // are released, so they count as range in the last frame instead of waiting in the root forever.
  localparam tick_t LAST_RELEASE_MARGIN = tick_t'(CLOSE_DELAY >> SUBTICK_W) + tick_t'(2);

  // A stop cuts the published view as soon as we know which open frame holds the stop time, long
  // before the sequencer gets to it, which can take a whole frame close. Until then the merge could
  // release a single stamped at or after the stop time into a frame that is never written, or one
  // past the last close point to a sorter that will never decide it. A frame already closing keeps
  // its view, as in the sequencer.
  cbd_time_cmp #(
      .WIDTH(TICK_W)
  ) u_cut_cmp (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (i_stop_time),
      .i_b     (view_mid_r),
      .o_before(stop_before_mid),
      .o_equal (stop_at_mid)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      cut_wait_r   <= '0;
      cut_r        <= 1'b0;
      cut_mid_r    <= 1'b0;
      stop_index_r <= '0;
      cut_limit_r  <= '0;
    end else begin
      cut_wait_r <= {cut_wait_r[0], i_stop && active_r && view_running_r};
      if (cut_wait_r[1]) begin
        cut_r        <= 1'b1;
        cut_mid_r    <= !(stop_before_mid && closing_r);
        stop_index_r <= cut_index_r[1] + FRAME_IDX_W'(!stop_before_mid);
        cut_limit_r  <= stop_time_r + LAST_RELEASE_MARGIN;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cut_index_r[0] <= view_index_r;
    cut_index_r[1] <= cut_index_r[0];
  end

  assign cut_here = cut_r && cut_mid_r && view_index_r == stop_index_r;

  always_comb begin
    slot_view               = '0;
    slot_view.running       = view_running_r;
    slot_view.index         = view_index_r;
    slot_view.start         = view_start_r;
    slot_view.mid           = view_mid_r;
    slot_view.stop          = view_stop_r;
    slot_view.closing       = closing_r;
    slot_view.last          = view_last_r && !closing_r;
    slot_view.release_limit = view_last_r ? view_stop_r + LAST_RELEASE_MARGIN : view_stop_r;
    if (cut_r) begin
      slot_view.stop          = stop_time_r;
      slot_view.release_limit = cut_limit_r;
    end
    if (cut_here) begin
      slot_view.mid  = stop_time_r;
      slot_view.last = !closing_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_view_r <= '0;
      stage_hold_r <= 1'b0;
      out_view_r   <= '0;
    end else begin
      stage_view_r      <= slot_view;
      stage_view_r.last <= view_last_r || cut_here;
      stage_hold_r      <= hold_r;

      out_view_r        <= stage_view_r;
      if (arm_rise || hold_r || stage_hold_r) begin
        out_view_r.release_limit <= hold_bound;
      end
    end
  end

  // Now view. In the cycle after the start the first view is not out yet, so frame 0 is taken to
  // run from FRAME_START for half the tick range, and the busy ticks of that cycle are not lost.
  // From the stop cycle on the stop time ends the view, and every later tick is ahead of it.
  localparam tick_t HALF_RANGE = tick_t'(1) << (TICK_W - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      now_cut_r <= 1'b0;
    end else if (i_stop && active_r) begin
      now_cut_r <= 1'b1;
    end
  end

  always_comb begin
    now_view = slot_view;
    if (!view_running_r) begin
      now_view.index   = '0;
      now_view.start   = boundary_r[0];
      now_view.mid     = boundary_r[0] ^ HALF_RANGE;
      now_view.stop    = boundary_r[0] ^ HALF_RANGE;
      now_view.closing = 1'b0;
      now_view.last    = 1'b0;
    end
    if (i_stop) begin
      now_view.stop = i_stop_time;
    end else if (now_cut_r) begin
      now_view.stop = stop_time_r;
    end
  end

  // Bank of the local time. Once the last frame closes we point at the other bank, so that no
  // loss lands in the bank being read.
  cbd_frame_slot u_now_slot (
      .i_clk (i_clk),
      .i_time({i_now, SUBTICK_W'(0)}),
      .i_view(now_view),
      .o_slot(now_slot)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_open_r <= '0;
    end else begin
      now_open_r <= {now_open_r[0], active_r};
    end
  end

  always_comb begin
    o_view          = out_view_r;
    o_view.now_bank = now_slot.bank;
  end

  // Busy ticks count only while the local time lies in an open frame of the run
  assign o_now_in_frame = now_open_r[1] && !now_slot.range;

  assign o_active       = active_r;
  assign o_stopped      = stopped_r;
  assign o_bind_done    = bind_done_r;
  assign o_flush        = flush_r;
  assign o_flush_bank   = index_r[0];
  assign o_release      = release_r;
  assign o_reading      = close_state_r == CLOSE_READY;
  assign o_frame_ready  = frame_ready_r;
  assign o_frame_desc   = desc_out_r;

`ifndef SYNTHESIS
  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  // Boundaries of the published view increase, and a last frame ends at its stop
  a_view_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      view_running_r && !view_last_r |->
      tick_before(
      view_start_r, view_mid_r
  ) && tick_before(
      view_mid_r, view_stop_r
  ));

  a_last_view :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      view_running_r && view_last_r |-> view_mid_r == view_stop_r);

  a_advance_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) view_running_r && $past(
      view_running_r
  ) && view_index_r != $past(
      view_index_r
  ) && $past(
      i_rst_n
  ) |-> view_index_r == $past(
      view_index_r
  ) + FRAME_IDX_W'(1) && view_start_r == $past(
      view_mid_r
  ));

  a_closing_after_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      closing_r
  ) && $past(
      i_rst_n
  ) |-> $past(
      i_close_inserted
  ));

  a_insert_while_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_close_inserted |-> close_state_r == CLOSE_IDLE && view_running_r);

  a_marker_while_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      close_marker |-> close_state_r == CLOSE_MARKER);

  a_frame_done_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_frame_done |-> close_state_r == CLOSE_READY);

  // The sequencer's own last view agrees with the cut it follows
  a_cut_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_r && view_running_r && view_last_r |-> view_stop_r == stop_time_r);

  a_cut_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      cut_r
  ) && $past(
      i_rst_n
  ) |-> now_cut_r);

  a_start_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> state_r == SEQ_IDLE && close_state_r == CLOSE_IDLE);

  // A rebind must come before W passes the start of the rebound frame
  logic  rebind_now;
  tick_t rebind_start;

  assign rebind_now = state_r == SEQ_ARM_CMP && wait_r == '0 && i_armed && !arm_bound_r &&
      !closing_r && !last_r && (!cmp_before[1] || (!cmp_before[0] && !ready_sent_r));
  assign rebind_start = (!cmp_before[0] && !ready_sent_r) ? boundary_r[0] : boundary_r[1];

  a_rebind_ahead_of_wmark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rebind_now |-> !time_before(
      {rebind_start, SUBTICK_W'(0)}, i_wmark
  ));
`endif

endmodule
