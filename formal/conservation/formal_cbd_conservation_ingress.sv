// Conservation through one link ingress, every output matched one for one
module formal_cbd_conservation_ingress
  import cbd_pkg::*;
  import formal_cbd_conservation_pkg::*;
#(
    parameter int LINK_ID = 2,
    parameter bit IN_ORDER = 1'b0,
    parameter int WORDS_MAX = 6,
    parameter int OFFSET_W = 18,
    parameter int QUIET_CYCLES = 32,
    parameter logic [FRAME_LEN_W-1:0] LENGTH_MIN = 40'd512,
    parameter int TICK_SPAN_W = 0,
    parameter bit MATCH_CHECKS = 1'b1,
    parameter bit DRAIN_COVER = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run control, view timing and the merge side
    input logic       i_start_go,
    input logic       i_view_go,
    input logic [1:0] i_close_lag,
    input logic       i_close_go,
    input logic       i_marker_go,
    input logic       i_item_ready,

    // Link words
    input logic                      i_word_valid,
    input word_kind_e                i_word_kind,
    input logic       [OFFSET_W-1:0] i_word_offset,
    input logic       [        61:0] i_word_payload,

    // Settings, held for the run
    input logic                                  i_enable,
    input tick_t                                 i_now_init,
    input tick_t                                 i_frame_start,
    input logic  [SILENT_W-1:0]                  i_silent_timeout,
    input logic  [         3:0][FRAME_LEN_W-1:0] i_length
);

  localparam int AGE_W = $clog2(QUIET_CYCLES + 1);
  localparam int QUEUE_W = $clog2(WORDS_MAX + 1);

  // Drops for a full FIFO cannot happen with this few words
  if (WORDS_MAX >= 64) begin : g_words_check
    $error("formal_cbd_conservation_ingress: WORDS_MAX must stay below the FIFO depth");
  end

  logic initial_r = 1'b1;
  logic rst_q;
  logic checks_on;
  logic enable_q;
  tick_t now_init_q;
  tick_t frame_start_q;
  logic [SILENT_W-1:0] silent_timeout_q;
  logic [3:0][FRAME_LEN_W-1:0] length_q;

  always_ff @(posedge i_clk) begin
    initial_r        <= 1'b0;
    rst_q            <= i_rst_n;
    enable_q         <= i_enable;
    now_init_q       <= i_now_init;
    frame_start_q    <= i_frame_start;
    silent_timeout_q <= i_silent_timeout;
    length_q         <= i_length;
  end

  assign checks_on = i_rst_n && !initial_r;

`ifdef FORMAL
  always @(posedge i_clk) begin
    assume (i_rst_n == !initial_r);
  end
`endif

  logic settings_legal;

  always_comb begin
    settings_legal = 32'(i_silent_timeout) >= SILENT_TIMEOUT_MIN;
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
      (i_enable == enable_q && i_now_init == now_init_q && i_frame_start == frame_start_q &&
       i_silent_timeout == silent_timeout_q && i_length == length_q));
  as_settings_legal :
  assume property (@(posedge i_clk) settings_legal);

  // Time base and run control
  logic  start;
  logic  started_r;
  logic  run_r;
  tick_t now_r;

  assign start = i_rst_n && i_start_go && !started_r;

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

  // Frame boundaries and the accountant stand-in, with the close marker and its way through the rest
  // of the chain left free
  bounds_t                   bound;
  frame_view_t               view;
  logic        [FRAME_W-1:0] frame_r;
  logic                      flushing;
  logic                      close_pending;
  logic                      close_inserted;
  logic                      close_marker;
  logic                      close_idle;

  assign bound = frame_bounds(i_frame_start, i_length);

  assign close_inserted = i_close_go && close_idle;
  assign close_marker = i_marker_go && close_pending;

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
      .o_close_idle    (close_idle),
      .o_close_pending (close_pending),
      .o_flushing      (flushing),
      .o_advance       (),
      .o_frame_open    (),
      .o_close_order_ok()
  );

  // Link words
  logic              tvalid;
  logic              tready;
  logic       [63:0] tdata;
  logic              take;
  word_kind_e        word_kind;
  time_t             word_time;
  logic              epoch_good;

  formal_cbd_link_words #(
      .IN_ORDER (IN_ORDER),
      .WORDS_MAX(WORDS_MAX),
      .OFFSET_W (OFFSET_W)
  ) u_words (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_now       (now_r),
      .i_lateness  ('0),
      .i_valid     (i_word_valid),
      .i_kind      (i_word_kind),
      .i_offset    (i_word_offset),
      .i_payload   (i_word_payload),
      .o_tvalid    (tvalid),
      .i_tready    (tready),
      .o_tdata     (tdata),
      .o_take      (take),
      .o_kind      (word_kind),
      .o_time      (word_time),
      .o_epoch_good(epoch_good)
  );

  // Ingress under proof
  logic        item_valid;
  link_item_t  item;
  lane_event_t lane;

  cbd_link_ingress #(
      .LINK_ID(LINK_ID)
  ) u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tvalid        (tvalid),
      .o_tready        (tready),
      .i_tdata         (tdata),
      .i_run           (run_r),
      .i_start         (start),
      .i_stop          (1'b0),
      .i_stop_time     ('0),
      .i_stop_cut      (1'b0),
      .i_stop_bank     (1'b0),
      .i_enable        (i_enable),
      .i_now           (now_r),
      .i_silent_timeout(i_silent_timeout),
      .i_lateness      ('0),
      .i_view          (view),
      .o_item_valid    (item_valid),
      .i_item_ready    (i_item_ready),
      .o_item          (item),
      .o_silent        (),
      .o_lagging       (),
      .o_lane          (lane),
      .o_malformed     ()
  );

  // Expected outputs. A single or heartbeat earlier than the last one taken in order is an order
  // error, which drops a single and only counts a heartbeat as malformed.
  time_t last_time_r;
  logic has_time_r;
  logic in_order;
  logic single_kept;
  logic single_dropped;
  logic heartbeat_kept;
  single_t word_single;

  assign in_order = !has_time_r || !time_before(word_time, last_time_r);
  assign single_kept = take && word_kind == WORD_SINGLE && in_order;
  assign single_dropped = take && word_kind == WORD_SINGLE && !in_order;
  assign heartbeat_kept = take && word_kind == WORD_HEARTBEAT && in_order;

  always_comb begin
    word_single           = '0;
    word_single.timestamp = word_time;
    word_single.module_id = LINK_W'(LINK_ID);
    word_single.pileup    = tdata[61];
    word_single.crystal   = tdata[60:50];
    word_single.energy    = tdata[49:40];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_time_r <= '0;
      has_time_r  <= 1'b0;
    end else if (single_kept || heartbeat_kept) begin
      last_time_r <= word_time;
      has_time_r  <= 1'b1;
    end
  end

  single_t [WORDS_MAX-1:0]             single_queue_r;
  logic    [WORDS_MAX-1:0][       2:0] drop_queue_r;
  logic    [WORDS_MAX-1:0][DEAD_W-1:0] dead_queue_r;
  logic    [WORDS_MAX-1:0][       2:0] dead_frame_queue_r;
  logic    [  QUEUE_W-1:0]             single_count_r;
  logic    [  QUEUE_W-1:0]             drop_count_r;
  logic    [  QUEUE_W-1:0]             dead_count_r;
  logic                                single_out;
  logic                                drop_out;
  logic                                dead_out;
  logic    [  QUEUE_W-1:0]             drop_match;
  logic                                drop_found;

  assign single_out = item_valid && i_item_ready && item.is_single;
  assign drop_out   = lane.drop_valid;
  assign dead_out   = lane.dead_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      single_queue_r     <= '0;
      drop_queue_r       <= '0;
      dead_queue_r       <= '0;
      dead_frame_queue_r <= '0;
      single_count_r     <= '0;
      drop_count_r       <= '0;
      dead_count_r       <= '0;
    end else begin
      // Singles in order of arrival
      if (single_out) begin
        for (int entry = 0; entry < WORDS_MAX - 1; entry++) begin
          single_queue_r[entry] <= single_queue_r[entry+1];
        end
      end
      if (single_kept) begin
        single_queue_r[single_count_r-QUEUE_W'(single_out)] <= word_single;
      end
      single_count_r <= single_count_r + QUEUE_W'(single_kept) - QUEUE_W'(single_out && single_count_r != '0);

      // Order drops by frame of the dropped single
      if (drop_out) begin
        for (int entry = 0; entry < WORDS_MAX - 1; entry++) begin
          if (QUEUE_W'(entry) >= drop_match) begin
            drop_queue_r[entry] <= drop_queue_r[entry+1];
          end
        end
      end
      if (single_dropped) begin
        drop_queue_r[drop_count_r-QUEUE_W'(drop_out)] <= frame_of(word_time, bound);
      end
      drop_count_r <= drop_count_r + QUEUE_W'(single_dropped) - QUEUE_W'(drop_out && drop_count_r != '0);

      // Dead ticks of heartbeats taken in order
      if (dead_out) begin
        for (int entry = 0; entry < WORDS_MAX - 1; entry++) begin
          dead_queue_r[entry]       <= dead_queue_r[entry+1];
          dead_frame_queue_r[entry] <= dead_frame_queue_r[entry+1];
        end
      end
      if (heartbeat_kept) begin
        dead_queue_r[dead_count_r-QUEUE_W'(dead_out)]       <= tdata[61:40];
        dead_frame_queue_r[dead_count_r-QUEUE_W'(dead_out)] <= frame_of(word_time, bound);
      end
      dead_count_r <= dead_count_r + QUEUE_W'(heartbeat_kept) - QUEUE_W'(dead_out && dead_count_r != '0);
    end
  end

  // The ingress holds a drop stamped ahead of local time until local time passes it, so drops can
  // leave out of order. An in-range event takes the oldest pending drop of its landing frame. A range
  // event takes the oldest pending drop of a frame before the open ones, else of the earliest frame
  // after them, else the oldest of all. The oldest frame of the view is no longer open once it is
  // closing.
  function automatic logic [4:0] drop_rank(logic [2:0] frame, logic [FRAME_W-1:0] oldest,
                                           logic closing);
    if (frame == FRAME_BEFORE || (frame < 3'(NUM_FRAMES) && frame < 3'(oldest))) return 5'd0;
    if (closing && frame == 3'(oldest)) return 5'd0;
    if (frame == FRAME_AFTER || frame > 3'(oldest) + 3'd1) return {2'd1, frame};
    return {2'd2, 3'd0};
  endfunction

  // View of the slot. A drop takes its slot against the view three cycles before it leaves, and
  // closing can rise in between, so a range event is ranked against that older view.
  localparam int SLOT_LAG = 3;

  logic [SLOT_LAG-1:0][FRAME_W-1:0] slot_frame_r;
  logic [SLOT_LAG-1:0]              slot_closing_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_frame_r   <= '0;
      slot_closing_r <= '0;
    end else begin
      slot_frame_r   <= {slot_frame_r[SLOT_LAG-2:0], frame_r};
      slot_closing_r <= {slot_closing_r[SLOT_LAG-2:0], view.closing};
    end
  end

  always_comb begin
    logic [4:0] best;
    logic [4:0] rank;
    drop_found = 1'b0;
    drop_match = '0;
    best       = '1;
    for (int entry = 0; entry < WORDS_MAX; entry++) begin
      rank = drop_rank(drop_queue_r[entry], slot_frame_r[SLOT_LAG-1], slot_closing_r[SLOT_LAG-1]);
      if (QUEUE_W'(entry) < drop_count_r) begin
        if (!lane.drop_slot.range) begin
          if (!drop_found && drop_queue_r[entry] == {1'b0, landing_frame(
                  lane.drop_slot.bank, frame_r
              )}) begin
            drop_found = 1'b1;
            drop_match = QUEUE_W'(entry);
          end
        end else if (!drop_found || rank < best) begin
          drop_found = 1'b1;
          drop_match = QUEUE_W'(entry);
          best       = rank;
        end
      end
    end
  end

  // Output order, by time
  time_t out_time_r;
  logic  out_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_time_r <= '0;
      out_seen_r <= 1'b0;
    end else if (item_valid && i_item_ready) begin
      out_time_r <= item.single.timestamp;
      out_seen_r <= 1'b1;
    end
  end

  // Drained: no word for QUIET_CYCLES cycles, the merge side ready all that time, and local time past
  // every single taken, because a held drop leaves only once local time passes its stamp
  logic  [AGE_W-1:0] quiet_age_r;
  logic              drained;
  time_t             latest_single_r;
  logic              single_seen_r;
  logic              local_passed;

  assign local_passed = !single_seen_r || time_before(latest_single_r, {now_r, SUBTICK_W'(0)});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latest_single_r <= '0;
      single_seen_r   <= 1'b0;
    end else if (take && word_kind == WORD_SINGLE) begin
      latest_single_r <= single_seen_r ? time_latest(latest_single_r, word_time) : word_time;
      single_seen_r   <= 1'b1;
    end
  end

  assign drained = quiet_age_r == AGE_W'(QUIET_CYCLES);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quiet_age_r <= '0;
    end else if (take || !i_item_ready || !local_passed) begin
      quiet_age_r <= '0;
    end else if (quiet_age_r != AGE_W'(QUIET_CYCLES)) begin
      quiet_age_r <= quiet_age_r + AGE_W'(1);
    end
  end

  // Singles inside the ingress. Every single taken and not yet out as an item or a drop sits in
  // one of these places, which simulation checks by count in every cycle.
  localparam int INSIDE_W = 8;
  localparam int RAM_DEPTH = 64;

  function automatic logic single_word(logic [63:0] word);
    return word_kind_e'(word[63:62]) == WORD_SINGLE;
  endfunction

  logic [INSIDE_W-1:0] singles_inside;
  logic [INSIDE_W-1:0] pending_r;

  always_comb begin
    logic [5:0] ram_offset;
    logic       out_offset;
    link_item_t out_item;

    // Order check pipeline and the park slot
    singles_inside = INSIDE_W'(u_ingress.in_valid_r && single_word(u_ingress.in_word_r));
    singles_inside += INSIDE_W'(u_ingress.decode_valid_r && single_word(u_ingress.decode_word_r));
    singles_inside += INSIDE_W'(u_ingress.extended_valid_r &&
                                single_word(u_ingress.extended_word_r));
    singles_inside += INSIDE_W'(u_ingress.compare_valid_r && single_word(u_ingress.compare_word_r));
    singles_inside += INSIDE_W'(u_ingress.resolve_valid_r && single_word(u_ingress.resolve_word_r));
    singles_inside += INSIDE_W'(u_ingress.single_held_r);

    // FIFO RAM, its read register and the output queue
    for (int entry = 0; entry < RAM_DEPTH; entry++) begin
      ram_offset = 6'(entry) - u_ingress.rd_ptr_r;
      singles_inside += INSIDE_W'({1'b0, ram_offset} < u_ingress.count_r &&
                          single_word(u_ingress.u_fifo_ram.g_flops.mem_r[entry]));
    end
    singles_inside += INSIDE_W'(u_ingress.read_pending_r && single_word(u_ingress.rd_data));
    for (int entry = 0; entry < 2; entry++) begin
      out_offset = 1'(entry) - u_ingress.u_out.rd_ptr_r;
      out_item = u_ingress.u_out.entries_r[entry];
      singles_inside += INSIDE_W'({1'b0, out_offset} < u_ingress.u_out.count_r &&
                                  out_item.is_single);
    end

    // Drops on their way out, held ones included
    singles_inside += INSIDE_W'(u_ingress.drop_valid_r);
    for (int entry = 0; entry < 4; entry++) begin
      singles_inside += INSIDE_W'(u_ingress.hold_valid_r[entry]);
    end
    singles_inside += INSIDE_W'(u_ingress.release_valid_r) +
        INSIDE_W'(u_ingress.release_compare_r) + INSIDE_W'(u_ingress.release_resolve_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= pending_r + INSIDE_W'(take && word_kind == WORD_SINGLE) - INSIDE_W'(single_out) -
          INSIDE_W'(drop_out);
    end
  end

  // Marked single. The induction proof follows one single, marked by its crystal, instead of
  // counting all of them, because a count over the 64 RAM entries is too hard for the solver.
  // While inside, the marked single sits in exactly one place. Drops carry no crystal, so we
  // follow the marked single along the drop path ourselves.
  localparam logic [CRYSTAL_W-1:0] MARK = '1;

  function automatic logic marked_word(logic [63:0] word);
    return single_word(word) && word[60:50] == MARK;
  endfunction

  logic       mark_take;
  logic       mark_resolve;
  logic       mark_single_out;
  logic       mark_drop_out;
  logic [1:0] marks_r;
  logic [1:0] mark_outs_r;
  logic       mark_drop_r;
  logic [3:0] mark_hold_r;
  logic [2:0] mark_release_r;
  logic       mark_ram_r;
  logic [5:0] mark_ram_index_r;
  logic [4:0] mark_places;
  logic       mark_ram_ok;

  assign mark_take = take && word_kind == WORD_SINGLE && tdata[60:50] == MARK;
  assign mark_resolve = u_ingress.resolve_valid_r && marked_word(u_ingress.resolve_word_r);
  assign mark_single_out = single_out && item.single.crystal == MARK;
  assign mark_drop_out = drop_out && mark_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marks_r     <= '0;
      mark_outs_r <= '0;
    end else begin
      if (mark_take && marks_r != 2'd3) begin
        marks_r <= marks_r + 2'd1;
      end
      if ((mark_single_out || mark_drop_out) && mark_outs_r != 2'd3) begin
        mark_outs_r <= mark_outs_r + 2'd1;
      end
    end
  end

  // Along the drop path, mirroring the ingress control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      mark_drop_r    <= 1'b0;
      mark_hold_r    <= '0;
      mark_release_r <= '0;
    end else begin
      mark_drop_r <= (mark_resolve && u_ingress.drop_filed) ||
          (mark_release_r[2] && u_ingress.release_drop);
      mark_release_r <= {mark_release_r[1:0],
                         u_ingress.release_fire && mark_hold_r[u_ingress.candidate_index_r]};
      if (u_ingress.release_fire) begin
        mark_hold_r[u_ingress.candidate_index_r] <= 1'b0;
      end
      if (mark_resolve && u_ingress.hold_insert) begin
        mark_hold_r[u_ingress.hold_free_index] <= 1'b1;
      end
    end
  end

  // In the RAM, by its address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      mark_ram_r <= 1'b0;
    end else if (u_ingress.wr_en && marked_word(u_ingress.wr_data)) begin
      mark_ram_r       <= 1'b1;
      mark_ram_index_r <= u_ingress.wr_ptr_r;
    end else if (u_ingress.rd_en && u_ingress.rd_ptr_r == mark_ram_index_r) begin
      mark_ram_r <= 1'b0;
    end
  end

  always_comb begin
    logic [5:0] ram_offset;
    logic       out_offset;
    link_item_t out_item;

    mark_ram_ok = 1'b1;
    for (int entry = 0; entry < RAM_DEPTH; entry++) begin
      ram_offset = 6'(entry) - u_ingress.rd_ptr_r;
      mark_ram_ok &= ({1'b0, ram_offset} < u_ingress.count_r &&
                      marked_word(u_ingress.u_fifo_ram.g_flops.mem_r[entry])) ==
          (mark_ram_r && mark_ram_index_r == 6'(entry));
    end

    mark_places = 5'(u_ingress.in_valid_r && marked_word(u_ingress.in_word_r));
    mark_places += 5'(u_ingress.decode_valid_r && marked_word(u_ingress.decode_word_r));
    mark_places += 5'(u_ingress.extended_valid_r && marked_word(u_ingress.extended_word_r));
    mark_places += 5'(u_ingress.compare_valid_r && marked_word(u_ingress.compare_word_r));
    mark_places += 5'(mark_resolve);
    mark_places += 5'(u_ingress.single_held_r && marked_word(u_ingress.single_word_r));
    mark_places += 5'(mark_ram_r);
    mark_places += 5'(u_ingress.read_pending_r && marked_word(u_ingress.rd_data));
    for (int entry = 0; entry < 2; entry++) begin
      out_offset = 1'(entry) - u_ingress.u_out.rd_ptr_r;
      out_item = u_ingress.u_out.entries_r[entry];
      mark_places += 5'({1'b0, out_offset} < u_ingress.u_out.count_r && out_item.is_single &&
                        out_item.single.crystal == MARK);
    end
    mark_places += 5'(mark_drop_r);
    for (int entry = 0; entry < 4; entry++) begin
      mark_places += 5'(mark_hold_r[entry]);
    end
    for (int stage = 0; stage < 3; stage++) begin
      mark_places += 5'(mark_release_r[stage]);
    end
  end

  // Checks
  logic mark_ok;
  logic mark_shadow_ok;
  logic accounted_ok;
  logic idle_ok;
  logic single_ok;
  logic drop_ok;
  logic dead_ok;
  logic order_ok;
  logic complete_ok;
  logic flush_ok;

  function automatic logic slot_fits(fslot_t slot, logic [2:0] frame, logic [FRAME_W-1:0] oldest);
    return slot.range ||
        (frame < 3'(NUM_FRAMES) && landing_frame(slot.bank, oldest) == frame[FRAME_W-1:0]);
  endfunction

  assign single_ok = !single_out || (single_count_r != '0 && item.single == single_queue_r[0]);
  assign drop_ok = !drop_out || (drop_count_r != '0 && lane.drop_outcome == CNT_ORDER && drop_found);
  assign dead_ok = !dead_out || (dead_count_r != '0 && lane.dead_ticks == dead_queue_r[0] &&
      slot_fits(
      lane.dead_slot, dead_frame_queue_r[0], frame_r
  ));
  assign order_ok = !(item_valid && i_item_ready && out_seen_r) || !time_before(
      item.single.timestamp, out_time_r
  );
  assign accounted_ok = pending_r == singles_inside;
  assign idle_ok = run_r == started_r && (run_r || marks_r == '0);
  assign mark_ok = marks_r > 2'd1 ||
      ({3'd0, mark_outs_r} + mark_places == {3'd0, marks_r} && mark_ram_ok);
  assign mark_shadow_ok = (!mark_drop_r || u_ingress.drop_valid_r) &&
      (mark_hold_r & ~u_ingress.hold_valid_r) == '0 &&
      (!mark_release_r[0] || u_ingress.release_valid_r) &&
      (!mark_release_r[1] || u_ingress.release_compare_r) &&
      (!mark_release_r[2] || u_ingress.release_resolve_r);
  assign complete_ok = !drained || (single_count_r == '0 && drop_count_r == '0 && dead_count_r == '0);
  assign flush_ok = !flushing || !((drop_out && lane.drop_slot.bank == frame_r[0]) ||
      (dead_out && lane.dead_slot.bank == frame_r[0]));

`ifdef FORMAL
  if (MATCH_CHECKS) begin : g_match_checks
    a_single :
    assert property (@(posedge i_clk) !checks_on || single_ok);
    a_drop :
    assert property (@(posedge i_clk) !checks_on || drop_ok);
    a_dead :
    assert property (@(posedge i_clk) !checks_on || dead_ok);
    a_order :
    assert property (@(posedge i_clk) !checks_on || order_ok);
    a_complete :
    assert property (@(posedge i_clk) !checks_on || complete_ok);
    a_flush :
    assert property (@(posedge i_clk) !checks_on || flush_ok);
  end else begin : g_mark_checks
    // Immediate, so that an induction step sees them in the same cycle. The crystal of the
    // marked single is taken at most once.
    always_comb begin
      if (checks_on) begin
        as_one_mark : assume (marks_r <= 2'd1);
        a_idle : assert (idle_ok);
        a_mark : assert (mark_ok);
        a_mark_shadow : assert (mark_shadow_ok);
      end
    end
  end

  // The drained state after traffic lies far deeper than the other covers, so it has its own task
  if (DRAIN_COVER) begin : g_drain_cover
    c_drained :
    cover property (@(posedge i_clk) checks_on && drained && single_seen_r && out_seen_r &&
        complete_ok && singles_inside == '0);
  end else if (!MATCH_CHECKS) begin : g_mark_covers
    c_mark_item :
    cover property (@(posedge i_clk) checks_on && mark_single_out);
    c_mark_held_drop :
    cover property (@(posedge i_clk) checks_on && mark_drop_out && u_ingress.release_drop);
  end else begin : g_reach_covers
    c_single :
    cover property (@(posedge i_clk) checks_on && single_out && !single_queue_r[0].pileup);
    c_drop :
    cover property (@(posedge i_clk) checks_on && drop_out && !lane.drop_slot.range);
    c_dead :
    cover property (@(posedge i_clk) checks_on && dead_out);
  end
`endif

endmodule
