// Unit testbench for cbd_merge
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off WIDTHEXPAND
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
module tb_cbd_merge;
  import cbd_pkg::*;
  import cbd_merge_pkg::*;

  parameter int NUM_LINKS = 32;

  // Latency bounds, in cycles, with i_out_ready high and nothing held at the root:
  // - a single taken by its leaf while every other leaf offers a later bound leaves o_out
  //   exactly LEAF_LATENCY cycles later (15 at 32 links);
  // - once the last other link hands its leaf a bound past a waiting single, the single leaves
  //   within RELEASE_BOUND cycles;
  // - once o_wmark passes a single still inside the merge, its late event follows within
  //   LATE_BOUND cycles while nothing else waits at the root. Late items ahead of it add a
  //   cycle each.
  // Both bounds allow for six stale items ahead, which is what the root's input queue, compare
  // stages and decision queue hold.
  localparam int LEVELS = $clog2(NUM_LINKS);
  localparam int LEAF_LATENCY = 10 + LEVELS;
  localparam int RELEASE_BOUND = LEAF_LATENCY + 6;
  localparam int LATE_BOUND = LEAF_LATENCY + 6;
  localparam int OUT_LATENCY = 3;
  localparam int HOLD_MARGIN = 6;

  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int PROGRESS_CYCLES = 40_000;
  localparam int HISTORY = 16;
  localparam int LAG_MAX = 48;
  localparam logic [LATENESS_W-1:0] LATENESS = 16'd64;
  localparam int HEARTBEAT_PERIOD = 32;
  localparam int FIFO_ENTRIES = 64;
  localparam real THROUGHPUT_MIN = 0.95;

  localparam int EXPECT_EITHER = 0;
  localparam int EXPECT_RELEASE = 1;
  localparam int EXPECT_LATE = 2;

  localparam int MODE_ACTIVE = 0;
  localparam int MODE_QUIET = 1;
  localparam int MODE_SILENT = 2;
  localparam int MODE_LAGGING = 3;
  localparam int MODE_LAGGING_NEAR = 4;

  // Last frame after a stop, as the accountant shows it
  localparam tick_t LAST_RELEASE_MARGIN = tick_t'(CLOSE_DELAY >> SUBTICK_W) + tick_t'(2);

  // Clock, reset and DUT ports
  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  longint unsigned            cycle = 0;
  int unsigned                errors = 0;

  always #1 clk = ~clk;

  logic                       start = 1'b0;
  tick_t                      frame_start = '0;
  logic [NUM_LINKS-1:0]       item_valid = '0;
  logic [NUM_LINKS-1:0]       item_ready;
  link_item_t [NUM_LINKS-1:0] item = '0;
  logic [NUM_LINKS-1:0]       silent = '0;
  tick_t                      now = '0;
  logic [LATENESS_W-1:0]      lateness = LATENESS;
  logic                       stopping = 1'b0;
  tick_t                      stop_time = '0;
  frame_view_t                view = '0;
  logic                       armed = 1'b0;
  tick_t                      apply_time = '0;
  logic                       arm_req = 1'b0;
  logic                       arm_answer;
  logic                       arm_ok;
  logic                       apply_inserted;
  logic                       close_inserted;
  logic                       out_valid;
  logic                       out_ready = 1'b1;
  stream_item_t               out;
  time_t                      wmark;
  stream_event_t              merge_event;

  cbd_merge #(
      .NUM_LINKS(NUM_LINKS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_frame_start   (frame_start),
      .i_item_valid    (item_valid),
      .o_item_ready    (item_ready),
      .i_item          (item),
      .i_silent        (silent),
      .i_now           (now),
      .i_lateness      (lateness),
      .i_stopping      (stopping),
      .i_stop_time     (stop_time),
      .i_view          (view),
      .i_armed         (armed),
      .i_apply_time    (apply_time),
      .i_arm_req       (arm_req),
      .o_arm_answer    (arm_answer),
      .o_arm_ok        (arm_ok),
      .o_apply_inserted(apply_inserted),
      .o_close_inserted(close_inserted),
      .o_out_valid     (out_valid),
      .i_out_ready     (out_ready),
      .o_out           (out),
      .o_wmark         (wmark),
      .o_event         (merge_event)
  );

  // Values the per-cycle block drives onto the inputs
  logic                       reset_model = 1'b1;
  logic                       start_request = 1'b0;
  logic                       now_load = 1'b0;
  tick_t                      now_value = '0;
  tick_t                      frame_start_model = '0;
  logic                       stopping_model = 1'b0;
  tick_t                      stop_time_model = '0;
  frame_view_t                view_model = '0;
  logic                       armed_model = 1'b0;
  logic                       arm_req_model = 1'b0;
  tick_t                      apply_time_model = '0;

  // Cycle stamps for the latency measurements
  longint unsigned            taken_cycle[NUM_LINKS];
  longint unsigned            release_cycle[int unsigned];

  // Helpers
  function automatic time_t to_units(tick_t tick);
    return {tick, SUBTICK_W'(0)};
  endfunction

  function automatic time_t later_of(time_t a, time_t b);
    return time_before(a, b) ? b : a;
  endfunction

  function automatic logic key_less(time_t time_a, int link_a, time_t time_b, int link_b);
    return time_before(time_a, time_b) || (time_a == time_b && link_a < link_b);
  endfunction

  function automatic int unsigned single_id(single_t single);
    return 32'({single.crystal, single.energy, single.pileup});
  endfunction

  function automatic logic [LINK_W-1:0] event_module(stream_event_t merge_ev);
    return merge_ev[$bits(fslot_t)+:LINK_W];
  endfunction

  function automatic fslot_t reference_slot(time_t event_time, frame_view_t frame);
    tick_t  tick;
    tick_t  lower;
    fslot_t slot;
    tick  = event_time[TIME_W-1:SUBTICK_W];
    lower = frame.closing ? frame.mid : frame.start;
    if (tick_before(tick, lower)) begin
      slot.range = 1'b1;
      slot.bank  = frame.closing ? !frame.index[0] : frame.index[0];
    end else if (!tick_before(tick, frame.stop)) begin
      slot.range = 1'b1;
      slot.bank  = frame.last ? frame.index[0] : !frame.index[0];
    end else begin
      slot.range = 1'b0;
      slot.bank  = tick_before(tick, frame.mid) ? frame.index[0] : !frame.index[0];
    end
    return slot;
  endfunction

  function automatic time_t close_point(frame_view_t frame);
    return to_units(frame.mid) + CLOSE_DELAY;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("FAIL merge cycle %0d: %s", cycle, message);
  endtask

  // Link model: each link has a queue standing for its ingress FIFO
  typedef struct {
    int unsigned id;
    time_t       stamp;
    int          outcome;
    logic        probe;
    longint      passed;
    logic        stalled;
  } pending_t;

  link_item_t link_queue[NUM_LINKS][$];
  pending_t   pending[NUM_LINKS][$];
  time_t      link_last[NUM_LINKS];
  time_t      promise[NUM_LINKS];
  int         link_mode[NUM_LINKS];
  int         link_lag[NUM_LINKS];
  int unsigned next_id = 1;
  int unsigned probe_ids[$];
  int         queue_max = 0;

  // Traffic settings of the running phase
  logic       traffic_on = 1'b0;
  int         single_permille = 0;
  int         near_permille = 150;
  int         ready_percent = 100;
  int         quiet_per_million = 0;
  int         revive_per_million = 0;
  int         violate_percent = 0;
  int         equal_per_million = 0;
  int         arm_per_million = 0;
  int         rebind_per_million = 0;
  logic       heartbeats_on = 1'b0;
  logic       last_frame = 1'b0;

  // Reference state
  time_t      start_units;
  logic       run_started = 1'b0;
  longint unsigned last_progress = 0;
  logic       released_any = 1'b0;
  time_t      last_time;
  int         last_link;
  time_t      last_out_wmark;
  logic       last_out_valid = 1'b0;
  time_t      previous_wmark;
  logic       wmark_checks = 1'b0;
  stream_item_t expected_out[$];
  typedef struct {
    longint unsigned when;
    logic [LINK_W-1:0] link;
    fslot_t slot;
  } event_t;
  event_t     expected_event[$];
  int unsigned released_count = 0;
  int unsigned late_count = 0;
  int unsigned late_per_link[NUM_LINKS];
  int unsigned released_per_link[NUM_LINKS];
  int unsigned leftover_count = 0;
  int unsigned last_close_count = 0;
  int unsigned root_late_count = 0;
  int unsigned probe_root_late = 0;
  int unsigned close_count = 0;
  int unsigned apply_count = 0;
  int unsigned rebind_count = 0;
  longint     closed_index = -1;
  stream_item_t last_emitted;
  logic       emitted_any = 1'b0;

  // History of what the root decides on
  frame_view_t view_history[HISTORY];
  logic        armed_history[HISTORY];
  tick_t       apply_history[HISTORY];

  // View sequencer and apply control
  tick_t      boundary[$];
  int         frame_index = 0;
  int         frame_length = 2500;
  longint     closing_at = -1;
  longint     advance_at = -1;
  longint     rebind_until = -1;
  logic       apply_wmark_seen = 1'b0;
  logic       apply_seen = 1'b0;
  longint     disarm_at = -1;
  time_t      apply_units;

  // Arm requests. The root answers four cycles after a request and must hold W still from the
  // cycle after it, so its answer is decided against that W. An accepted arm holds W from the
  // answer cycle on, so the apply checks use arm_hold of the cycle itself, not the history of
  // i_armed.
  logic       arm_asking = 1'b0;
  longint     arm_ask_at = -1;
  longint     arm_check_at = -1;
  time_t      arm_wmark;
  logic       arm_hold = 1'b0;
  logic       hold_check = 1'b0;
  int unsigned arm_refused_count = 0;
  int unsigned arm_close_count = 0;
  int unsigned arm_far_count = 0;
  int unsigned arm_answer_count = 0;
  logic       far_armed = 1'b0;
  int unsigned far_checked = 0;
  time_t      far_wmark;

  task automatic set_view();
    while (boundary.size() < frame_index + 3) begin
      boundary.push_back(boundary[boundary.size()-1] + tick_t'(frame_length));
    end
    view_model.running       = 1'b1;
    view_model.index         = FRAME_IDX_W'(frame_index);
    view_model.start         = boundary[frame_index];
    view_model.mid           = boundary[frame_index+1];
    view_model.stop          = boundary[frame_index+2];
    view_model.last          = 1'b0;
    view_model.release_limit = rebind_until >= 0 ? boundary[frame_index+1]
                                                 : boundary[frame_index+2];
    view_model.now_bank      = 1'b0;
  endtask

  function automatic time_t next_stamp(int link);
    time_t proposal;
    proposal = to_units(now - tick_t'(link_lag[link])) + TIME_W'($urandom_range(0, 127));
    return later_of(proposal, link_last[link]);
  endfunction

  task automatic push_single(int link, time_t stamp, logic probe);
    link_item_t word;
    int unsigned id;
    id = next_id;
    next_id++;
    word.is_single = 1'b1;
    word.single = '{stamp, LINK_W'(link), id[21:11], id[10:1], id[0]};
    link_queue[link].push_back(word);
    link_last[link] = stamp;
    if (probe) probe_ids.push_back(id);
  endtask

  task automatic push_bound(int link, time_t stamp);
    link_item_t word;
    word = '0;
    word.single = '{stamp, '0, '0, '0, 1'b0};
    link_queue[link].push_back(word);
    link_last[link] = stamp;
  endtask

  // Per-cycle model, checks and sequencer
  always @(posedge clk) begin
    automatic int slot_index = int'(cycle % HISTORY);
    automatic frame_view_t decided_view = view_history[int'((cycle + HISTORY - 2) % HISTORY)];
    automatic logic decided_armed = armed_history[int'((cycle + HISTORY - 2) % HISTORY)];
    automatic tick_t decided_apply = apply_history[int'((cycle + HISTORY - 2) % HISTORY)];

    // W stays before local time minus the hold margin until a stop is under way, so that every
    // stop is known at the root before W reaches its stop time
    if (start) hold_check = 1'b1;
    else if (!rst_n || stopping) hold_check = 1'b0;
    else if (hold_check && wmark != start_units
        && !time_before(wmark, to_units(now - tick_t'(HOLD_MARGIN)))) begin
      fail($sformatf("W %0h not behind local time %0h by the hold margin", wmark, now));
    end

    // Arm answer, decided against W as it stood from the cycle after the request
    if (arm_req) arm_check_at = longint'(cycle) + 1;
    if (longint'(cycle) == arm_check_at) arm_wmark = wmark;
    if (arm_answer) begin
      if (!arm_asking) fail("arm answer without a request");
      if (wmark != arm_wmark) fail("W moved while the root checked an arm");
      if (arm_ok != time_before(arm_wmark, apply_units)) begin
        fail($sformatf("arm answered %0d with W %0h and APPLY_TIME %0h", arm_ok, arm_wmark,
                       apply_units));
      end
      arm_asking = 1'b0;
      arm_answer_count++;
      if (arm_ok) begin
        arm_hold = 1'b1;
        armed_model = 1'b1;
        // A far arm is dropped after a while, as a stop would, so that arming goes on
        if (time_before(to_units(now + tick_t'(1 << 24)), apply_units)) begin
          disarm_at = longint'(cycle) + 3000;
          far_wmark = wmark;
          far_armed = 1'b1;
        end
        apply_seen = 1'b0;
        apply_wmark_seen = 1'b0;
      end else begin
        arm_refused_count++;
      end
    end
    if (!armed_model && !arm_answer) arm_hold = 1'b0;

    view_history[slot_index]  = view;
    armed_history[slot_index] = armed;
    apply_history[slot_index] = apply_time;

    if (!rst_n && cycle > 0) begin
      if (item_ready != '0) fail("item taken in reset");
      if (out_valid) fail("output valid in reset");
    end

    // Items taken by the leaves
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (item_valid[link] && item_ready[link]) begin
        link_item_t word;
        time_t stamp;
        word = link_queue[link].pop_front();
        stamp = single_time(word.single);
        taken_cycle[link] = cycle;
        if (word.is_single) begin
          pending_t entry;
          entry.id = single_id(word.single);
          entry.stamp = stamp;
          entry.probe = 1'b0;
          entry.passed = -1;
          entry.stalled = 1'b0;
          foreach (probe_ids[i]) if (probe_ids[i] == entry.id) entry.probe = 1'b1;
          if (time_before(stamp, start_units) || time_before(stamp, wmark)) begin
            entry.outcome = EXPECT_LATE;
          end else if (!time_before(stamp, promise[link])) begin
            entry.outcome = EXPECT_RELEASE;
          end else begin
            entry.outcome = EXPECT_EITHER;
          end
          pending[link].push_back(entry);
        end
        promise[link] = later_of(promise[link], stamp);
      end
      if (silent[link]) begin
        promise[link] = later_of(promise[link], to_units(now - tick_t'(lateness)));
        if (stopping) begin
          promise[link] = later_of(promise[link], to_units(stop_time) + CLOSE_DELAY + TIME_W'(1));
        end
      end
      if (link_queue[link].size() > queue_max) queue_max = link_queue[link].size();
    end

    // When W passes a single still inside the merge
    for (int link = 0; link < NUM_LINKS; link++) begin
      foreach (pending[link][i]) begin
        if (pending[link][i].passed < 0 && time_before(pending[link][i].stamp, wmark)) begin
          pending[link][i].passed = longint'(cycle);
        end
        // Waits through an output stall, a hold or a marker do not count
        if (pending[link][i].passed >= 0
            && (!out_ready || (dut.u_root.have && !dut.u_root.consume))) begin
          pending[link][i].stalled = 1'b1;
        end
      end
    end

    // Root decisions
    if (rst_n && dut.u_root.late_event) begin
      automatic merge_item_t head = dut.u_root.head;
      automatic int link = int'(single_module(head.single));
      automatic time_t stamp = single_time(head.single);
      event_t expected;
      automatic logic leftover = decided_view.last
          && !time_before(stamp, to_units(decided_view.stop));
      late_count++;
      late_per_link[link]++;
      last_progress = cycle;
      if (head.kind == MERGE_SINGLE) root_late_count++;
      if (leftover) leftover_count++;
      if (pending[link].size() == 0) begin
        fail($sformatf("late single from link %0d matches nothing", link));
      end else begin
        pending_t entry;
        entry = pending[link].pop_front();
        if (entry.id != single_id(head.single)) begin
          fail($sformatf("link %0d late id %0d, expected id %0d", link, single_id(head.single),
                         entry.id));
        end
        if (entry.outcome == EXPECT_RELEASE && !leftover) begin
          fail($sformatf("link %0d id %0d late but owed release", link, entry.id));
        end
        if (entry.probe && head.kind == MERGE_SINGLE) probe_root_late++;
        if (measure_late_wait && entry.passed >= 0 && !entry.stalled
            && longint'(cycle) + OUT_LATENCY - entry.passed > late_wait_seen) begin
          late_wait_seen = int'(longint'(cycle) + OUT_LATENCY - entry.passed);
        end
        if (measure_loaded_wait && entry.passed >= 0 && !entry.stalled
            && longint'(cycle) + OUT_LATENCY - entry.passed > late_wait_loaded) begin
          late_wait_loaded = int'(longint'(cycle) + OUT_LATENCY - entry.passed);
        end
      end
      if (time_before(wmark, stamp) && !leftover) begin
        fail($sformatf("late single %0h after W %0h", stamp, wmark));
      end
      expected.when = cycle + 3;
      expected.link = LINK_W'(link);
      expected.slot = reference_slot(stamp, decided_view);
      expected_event.push_back(expected);
    end

    if (rst_n && dut.u_root.emit) begin
      automatic stream_item_t emitted = dut.u_root.emit_item;
      automatic time_t limit = to_units(decided_view.release_limit);
      last_progress = cycle;
      if (emitted.kind == ITEM_SINGLE || emitted.kind == ITEM_WMARK) begin
        if (!time_before(emitted.wmark, limit)) begin
          fail($sformatf("item at %0h released at or after the limit %0h", emitted.wmark, limit));
        end
        if (time_before(emitted.wmark, wmark)) fail("W decreased");
        if (time_before(close_point(decided_view), emitted.wmark)
            && closed_index != longint'(decided_view.index)) begin
          fail($sformatf("W %0h passed close point of frame %0d without a marker",
                         emitted.wmark, decided_view.index));
        end
      end
      case (emitted.kind)
        ITEM_SINGLE: begin
          automatic int link = int'(single_module(emitted.single));
          automatic time_t stamp = single_time(emitted.single);
          released_count++;
          released_per_link[link]++;
          if (pending[link].size() == 0) begin
            fail($sformatf("released single from link %0d matches nothing", link));
          end else begin
            pending_t entry;
            entry = pending[link].pop_front();
            if (entry.id != single_id(emitted.single)) begin
              fail($sformatf("link %0d released id %0d, expected id %0d", link,
                             single_id(emitted.single), entry.id));
            end
            if (entry.outcome == EXPECT_LATE) fail($sformatf("link %0d id %0d released but late",
                                                           link, entry.id));
            if (entry.probe) fail($sformatf("revived single %0h between W_seen and W was released, W %0h, now %0h", stamp, wmark, now));
          end
          if (emitted.wmark != stamp) fail("single's wmark is not its time");
          if (time_before(stamp, wmark)) fail("released single is earlier than W");
          if (released_any && key_less(stamp, link, last_time, last_link)) begin
            fail($sformatf("order: %0h/%0d after %0h/%0d", stamp, link, last_time, last_link));
          end
          if (arm_hold && !apply_seen && !time_before(stamp, apply_units)) begin
            fail("single at or after APPLY_TIME released before the apply marker");
          end
          released_any = 1'b1;
          last_time = stamp;
          last_link = link;
          emitted.slot = reference_slot(stamp, decided_view);
        end
        ITEM_WMARK: begin
          if (arm_hold && !apply_seen && emitted.wmark == apply_units) apply_wmark_seen = 1'b1;
          if (arm_hold && !apply_seen && time_before(apply_units, emitted.wmark)) begin
            fail("W passed APPLY_TIME before the apply marker");
          end
        end
        ITEM_CLOSE: begin
          close_count++;
          if (decided_view.last) begin
            last_close_count++;
            if (pending_total() != 0) fail("last close marker before every single was counted");
          end
          if (decided_view.closing) fail("close marker while the view is closing");
          if (closed_index == longint'(decided_view.index)) fail("second close marker for a frame");
          if (emitted.wmark != wmark) fail("close marker does not carry W");
          if (time_before(wmark, close_point(decided_view))) fail("close marker before W reached the close point");
          closed_index = longint'(decided_view.index);
        end
        ITEM_APPLY: begin
          apply_count++;
          if (!decided_armed) fail("apply marker while not armed");
          if (apply_seen) fail("second apply marker for one arm");
          if (!apply_wmark_seen || !emitted_any || last_emitted.kind != ITEM_WMARK
              || last_emitted.wmark != to_units(decided_apply)) begin
            fail($sformatf("apply marker not right after W = APPLY_TIME %0h: seen %0d, last kind %0d wmark %0h",
                           to_units(decided_apply), apply_wmark_seen, last_emitted.kind, last_emitted.wmark));
          end
          apply_seen = 1'b1;
        end
        default: ;
      endcase
      last_emitted = emitted;
      emitted_any = 1'b1;
      expected_out.push_back(emitted);
    end

    // Ports against the decisions
    if (rst_n && out_valid && out_ready) begin
      if (expected_out.size() == 0) begin
        fail("output item nobody decided on");
      end else begin
        automatic stream_item_t expected = expected_out.pop_front();
        if (out != expected) fail($sformatf("output %p, expected %p", out, expected));
      end
      if (last_out_valid && time_before(out.wmark, last_out_wmark)) fail("stream wmark decreased");
      last_out_valid = 1'b1;
      last_out_wmark = out.wmark;
      if (out.kind == ITEM_SINGLE) release_cycle[single_id(out.single)] = cycle;
    end

    if (rst_n && expected_event.size() != 0 && expected_event[0].when == cycle) begin
      automatic event_t expected = expected_event.pop_front();
      if (!merge_event.valid || merge_event.counter != CNT_LATE
          || event_module(merge_event) != expected.link || merge_event.slot != expected.slot) begin
        fail($sformatf("late event %p, expected module %0d slot %p", merge_event, expected.link,
                       expected.slot));
      end
    end else if (rst_n && merge_event.valid) begin
      fail("late event nobody decided on");
    end

    if (rst_n && wmark_checks && time_before(wmark, previous_wmark)) fail("o_wmark decreased");
    if (rst_n && wmark_checks && wmark < previous_wmark) wrap_seen = 1'b1;
    previous_wmark = wmark;
    wmark_checks   = rst_n && !start;

    // View sequencer
    if (run_started) begin
      if (close_inserted) begin
        if (closing_at >= 0 || advance_at >= 0 || view_model.closing) begin
          fail("close marker before the view advanced");
        end
        closing_at = longint'(cycle) + longint'($urandom_range(1, 6));
      end
      if (closing_at >= 0 && longint'(cycle) >= closing_at) begin
        view_model.closing = 1'b1;
        closing_at = -1;
        advance_at = longint'(cycle) + longint'($urandom_range(10, 60));
      end
      if (advance_at >= 0 && longint'(cycle) >= advance_at) begin
        advance_at = -1;
        view_model.closing = 1'b0;
        if (last_frame) begin
          view_model.running = 1'b0;
          view_model.last = 1'b0;
        end else begin
          frame_index++;
          set_view();
        end
      end
      view_model.last = last_frame && view_model.running && !view_model.closing;
      if (rebind_until >= 0 && longint'(cycle) >= rebind_until) begin
        rebind_until = -1;
        boundary[frame_index+2] = boundary[frame_index+1] + tick_t'($urandom_range(1500, 4000));
        while (boundary.size() > frame_index + 3) boundary.pop_back();
        set_view();
      end else if (rebind_until < 0 && !view_model.closing && closing_at < 0 && traffic_on
                   && $urandom_range(0, 999_999) < rebind_per_million
                   && time_before(wmark + to_units(tick_t'(600)), to_units(boundary[frame_index+1]))) begin
        rebind_until = longint'(cycle) + longint'($urandom_range(5, 100));
        rebind_count++;
        set_view();
      end

      // Apply control
      if (apply_inserted && !armed) fail("apply inserted while not armed");
      if (armed_model && apply_seen && disarm_at < 0) disarm_at = longint'(cycle) + 20;
      if (disarm_at >= 0 && longint'(cycle) >= disarm_at) begin
        if (far_armed && traffic_on) begin
          far_checked++;
          if (!time_before(far_wmark, wmark)) fail("W stood still while a far arm was held");
        end
        far_armed = 1'b0;
        armed_model = 1'b0;
        disarm_at = -1;
      end else if (arm_asking && arm_ask_at == longint'(cycle)) begin
        arm_req_model = 1'b1;
      end else if (!armed_model && !arm_asking && disarm_at < 0 && traffic_on
                   && $urandom_range(0, 999_999) < arm_per_million) begin
        // Half of the arms land a few ticks around W, where the answer can go either way. A few
        // lie past the key window, and must not stop W before their time.
        if ($urandom_range(0, 15) == 0) begin
          apply_time_model = now + tick_t'((1 << 24) + (1 << 23));
          arm_far_count++;
        end else if ($urandom_range(0, 1) == 0) begin
          apply_time_model = now + tick_t'($urandom_range(20, 900));
        end else begin
          apply_time_model = tick_t'(wmark >> SUBTICK_W) + tick_t'($urandom_range(0, 8)) - tick_t'(2);
          arm_close_count++;
        end
        apply_units = to_units(apply_time_model);
        arm_asking = 1'b1;
        arm_ask_at = longint'(cycle) + 4;
      end
    end

    // Link traffic
    if (traffic_on) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        case (link_mode[link])
          MODE_ACTIVE: begin
            if ($urandom_range(0, 999) < single_permille) push_single(link, next_stamp(link), 1'b0);
            if (heartbeats_on && (cycle % HEARTBEAT_PERIOD) == longint'(link % HEARTBEAT_PERIOD)) begin
              push_bound(link, next_stamp(link));
            end
            if ($urandom_range(0, 999_999) < quiet_per_million) link_mode[link] = MODE_QUIET;
            if ($urandom_range(0, 99) == 0) link_lag[link] = $urandom_range(0, LAG_MAX);
          end
          MODE_QUIET: begin
            if (link_queue[link].size() == 0) link_mode[link] = MODE_SILENT;
          end
          MODE_LAGGING_NEAR: begin
            if ($urandom_range(0, 999) < near_permille) begin
              automatic tick_t behind = now - tick_t'(lateness) - tick_t'($urandom_range(0, 24));
              push_single(link, later_of(link_last[link], to_units(behind)
                                         + TIME_W'($urandom_range(0, 127))), 1'b0);
            end
          end
          MODE_LAGGING: begin
            automatic time_t old = later_of(link_last[link],
                                            to_units(now - tick_t'(3 * int'(lateness))));
            if ($urandom_range(0, 999) < single_permille) push_single(link, old, 1'b0);
            if (heartbeats_on && (cycle % HEARTBEAT_PERIOD) == longint'(link % HEARTBEAT_PERIOD)) begin
              push_bound(link, old);
            end
          end
          default: begin
            if ($urandom_range(0, 999_999) < revive_per_million) begin
              time_t stamp;
              link_mode[link] = MODE_ACTIVE;
              stamp = next_stamp(link);
              // A revived link may break the lateness bound, and its single may then be late.
              if ($urandom_range(0, 99) < violate_percent) begin
                stamp = later_of(link_last[link],
                                 to_units(now - tick_t'(lateness) - tick_t'($urandom_range(1, 300))));
              end
              push_single(link, stamp, 1'b0);
            end
          end
        endcase
      end

      // The same time on several links
      if ($urandom_range(0, 999_999) < equal_per_million) begin
        automatic logic [NUM_LINKS-1:0] chosen = '0;
        automatic time_t stamp = to_units(now - tick_t'(20));
        for (int i = 0; i < 5; i++) begin
          automatic int link = $urandom_range(0, NUM_LINKS - 1);
          if (link_mode[link] == MODE_ACTIVE) chosen[link] = 1'b1;
        end
        for (int link = 0; link < NUM_LINKS; link++) begin
          if (chosen[link]) stamp = later_of(stamp, link_last[link]);
        end
        for (int link = 0; link < NUM_LINKS; link++) begin
          if (chosen[link]) push_single(link, stamp, 1'b0);
        end
      end
    end

    for (int link = 0; link < NUM_LINKS; link++) begin
      item_valid[link] <= link_queue[link].size() != 0;
      item[link]       <= link_queue[link].size() != 0 ? link_queue[link][0] : '0;
      silent[link]     <= (link_mode[link] == MODE_SILENT && link_queue[link].size() == 0)
          || link_mode[link] == MODE_LAGGING || link_mode[link] == MODE_LAGGING_NEAR;
    end

    rst_n       <= !reset_model;
    out_ready   <= $urandom_range(0, 99) < ready_percent;
    now         <= now_load ? now_value : now + 1'b1;
    now_load    = 1'b0;
    start       <= start_request;
    start_request = 1'b0;
    frame_start <= frame_start_model;
    stopping    <= stopping_model;
    stop_time   <= stop_time_model;
    view        <= view_model;
    armed       <= armed_model;
    arm_req     <= arm_req_model;
    arm_req_model = 1'b0;
    apply_time  <= apply_time_model;
    cycle++;

    if (cycle > WATCHDOG_CYCLES) begin
      fail("watchdog");
      $finish;
    end
  end

  // The proof properties, as concurrent assertions
  time_t             sva_last_time;
  logic [LINK_W-1:0] sva_last_link;
  logic              sva_released = 1'b0;
  time_t             sva_last_wmark;
  logic              sva_wmark_valid = 1'b0;
  int unsigned       sva_taken[NUM_LINKS];
  int unsigned       sva_resolved[NUM_LINKS];
  logic              sva_counts_ok;
  logic              sva_late_seen = 1'b0;
  int                sva_late_wait = 0;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      sva_released    <= 1'b0;
      sva_wmark_valid <= 1'b0;
      for (int link = 0; link < NUM_LINKS; link++) begin
        sva_taken[link]    <= 0;
        sva_resolved[link] <= 0;
      end
    end else begin
      if (out_valid && out_ready && out.kind == ITEM_SINGLE) begin
        sva_released  <= 1'b1;
        sva_last_time <= single_time(out.single);
        sva_last_link <= single_module(out.single);
      end
      sva_wmark_valid <= 1'b1;
      sva_last_wmark  <= wmark;
      for (int link = 0; link < NUM_LINKS; link++) begin
        sva_taken[link] <= sva_taken[link]
            + ((item_valid[link] && item_ready[link] && item[link].is_single) ? 1 : 0);
        sva_resolved[link] <= sva_resolved[link]
            + ((out_valid && out_ready && out.kind == ITEM_SINGLE
                && single_module(out.single) == LINK_W'(link)) ? 1 : 0)
            + ((merge_event.valid && event_module(merge_event) == LINK_W'(link)) ? 1 : 0);
      end
    end
    sva_late_seen <= late_wait_seen != sva_late_wait;
    sva_late_wait <= late_wait_seen;
  end

  always_comb begin
    sva_counts_ok = 1'b1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (sva_resolved[link] > sva_taken[link]) sva_counts_ok = 1'b0;
    end
  end

  a_singles_in_key_order :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      out_valid && out_ready && out.kind == ITEM_SINGLE && sva_released
      |-> !key_less(single_time(out.single), int'(single_module(out.single)), sva_last_time,
                    int'(sva_last_link)));

  a_single_wmark_covers_it :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      out_valid && out.kind == ITEM_SINGLE |-> !time_before(out.wmark, single_time(out.single)));

  a_wmark_never_decreases :
  assert property (@(posedge clk) disable iff (!rst_n || start)
      sva_wmark_valid |-> !time_before(wmark, sva_last_wmark));

  a_nothing_made_up :
  assert property (@(posedge clk) disable iff (!rst_n || start) sva_counts_ok);

  a_late_within_bound :
  assert property (@(posedge clk) sva_late_seen |-> sva_late_wait <= LATE_BOUND);

  // Node compare window
  localparam time_t KEY_WINDOW = TIME_W'(1) << (KEY_TIME_W - 1);
  int unsigned window_errors = 0;

  // A token keeps only the low bits of the W it was keyed with, which lies below the current W.
  function automatic time_t key_position(merge_item_t entry);
    if (entry.kind == MERGE_LATE) return wmark - TIME_W'(wmark[KEY_TIME_W-1:0] - entry.key_time);
    return single_time(entry.single);
  endfunction

  for (genvar node = 0; node < NUM_LINKS - 1; node++) begin : g_window
    merge_item_t left_head;
    merge_item_t right_head;
    time_t       spread;

    assign left_head  = dut.g_node[node].u_node.head[0];
    assign right_head = dut.g_node[node].u_node.head[1];

    always @(posedge clk) begin
      if (rst_n && !start && dut.g_node[node].u_node.both && left_head.kind != MERGE_END
          && right_head.kind != MERGE_END) begin
        spread = key_position(left_head) - key_position(right_head);
        if (spread[TIME_W-1]) spread = -spread;
        if (spread >= KEY_WINDOW) begin
          window_errors++;
          if (window_errors <= 3) begin
            fail($sformatf("node %0d compares %0h/%0d with %0h/%0d, outside the key window", node,
                           key_position(left_head), single_module(left_head.single),
                           key_position(right_head), single_module(right_head.single)));
          end
        end
      end
    end
  end

  // Phase control
  int unsigned phase_released;
  logic        wrap_seen = 1'b0;
  int unsigned phase_late;

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic begin_run(tick_t local_time, tick_t first_frame, int length, int ready);
    now_value = local_time;
    now_load = 1'b1;
    frame_start_model = first_frame;
    start_units = to_units(first_frame);
    frame_length = length;
    boundary.delete();
    boundary.push_back(first_frame);
    frame_index = 0;
    closing_at = -1;
    advance_at = -1;
    rebind_until = -1;
    closed_index = -1;
    view_model.closing = 1'b0;
    set_view();
    armed_model = 1'b0;
    arm_hold = 1'b0;
    disarm_at = -1;
    apply_seen = 1'b0;
    stopping_model = 1'b0;
    last_frame = 1'b0;
    ready_percent = ready;
    released_any = 1'b0;
    emitted_any = 1'b0;
    last_out_valid = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_queue[link].delete();
      pending[link].delete();
      link_mode[link] = MODE_ACTIVE;
      link_lag[link] = $urandom_range(0, LAG_MAX);
      link_last[link] = to_units(local_time - tick_t'(LAG_MAX));
      promise[link] = start_units;
    end
    expected_out.delete();
    expected_event.delete();
    probe_ids.delete();
    start_request = 1'b1;
    do @(posedge clk); while (!start);
    run_started = 1'b1;
    last_progress = cycle;
  endtask

  function automatic int pending_total();
    int total;
    total = 0;
    for (int link = 0; link < NUM_LINKS; link++) total += pending[link].size();
    return total;
  endfunction

  // Stop the traffic and the model's arm, and return the bound W must pass
  function automatic time_t begin_stop();
    traffic_on = 1'b0;
    armed_model = 1'b0;
    far_armed = 1'b0;
    disarm_at = -1;
    stop_time_model = now;
    stopping_model = 1'b1;
    for (int link = 0; link < NUM_LINKS; link++) link_mode[link] = MODE_QUIET;
    return to_units(now) + CLOSE_DELAY + TIME_W'(1);
  endfunction

  // Until every single is out and W has passed the stop bound, silencing links as they empty
  task automatic wait_drained(string name, time_t stop_bound);
    while (pending_total() != 0 || time_before(wmark, stop_bound) || expected_out.size() != 0
           || expected_event.size() != 0) begin
      @(posedge clk);
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (link_queue[link].size() == 0) link_mode[link] = MODE_SILENT;
      end
      if (cycle - last_progress > PROGRESS_CYCLES) begin
        fail($sformatf("%s: no progress, %0d singles pending, W %0h, stop bound %0h", name,
                       pending_total(), wmark, stop_bound));
        break;
      end
    end
  endtask

  // Stop the links and let the stop bound carry W past every single
  task automatic drain(string name);
    time_t stop_bound;
    // A stop cancels an arm. Register accesses come one at a time, so no stop meets a request.
    while (arm_asking) @(posedge clk);
    wait_cycles(4);
    stop_bound = begin_stop();
    wait_drained(name, stop_bound);
    armed_model = 1'b0;
    stopping_model = 1'b0;
    run_started = 1'b0;
    last_frame = 1'b0;
    wait_cycles(4);
  endtask

  // Stop with the accountant's last frame, which ends at the stop time. Singles at or after the
  // close point must be counted by the root before the last close marker.
  task automatic drain_last(string name);
    time_t stop_bound;
    while (arm_asking) @(posedge clk);
    wait_cycles(4);
    stop_bound = begin_stop();
    wait_cycles(6);
    if (closing_at >= 0 || advance_at >= 0 || rebind_until >= 0 || view_model.closing) begin
      fail($sformatf("%s: stop during a close or rebind", name));
    end
    boundary[frame_index+1] = stop_time_model;
    boundary[frame_index+2] = stop_time_model;
    while (boundary.size() > frame_index + 3) boundary.pop_back();
    set_view();
    view_model.release_limit = stop_time_model + LAST_RELEASE_MARGIN;
    last_frame = 1'b1;
    view_model.last = 1'b1;
    wait_drained(name, stop_bound);
    wait_cycles(100);
    stopping_model = 1'b0;
    run_started = 1'b0;
    last_frame = 1'b0;
    wait_cycles(4);
  endtask

  task automatic quiet_traffic();
    single_permille = 0;
    quiet_per_million = 0;
    revive_per_million = 0;
    violate_percent = 0;
    equal_per_million = 0;
    arm_per_million = 0;
    rebind_per_million = 0;
    heartbeats_on = 1'b0;
  endtask

  // Measured latencies
  int latency_seen = 0;
  int release_seen = 0;
  int late_wait_seen = 0;
  int late_wait_loaded = 0;
  logic measure_late_wait = 1'b0;
  logic measure_loaded_wait = 1'b0;

  task automatic wait_release(int unsigned id, output longint unsigned when);
    longint unsigned limit;
    limit = cycle + 1000;
    while (!release_cycle.exists(id)) begin
      @(posedge clk);
      if (cycle > limit) begin
        fail($sformatf("single %0d not released", id));
        break;
      end
    end
    when = release_cycle.exists(id) ? release_cycle[id] : cycle;
  endtask

  // Wait until the link's queue is empty, and give the cycle its last word was taken
  task automatic wait_taken(int link, output longint unsigned when);
    while (link_queue[link].size() != 0) @(posedge clk);
    when = taken_cycle[link];
  endtask

  task automatic latency_phase();
    longint unsigned taken;
    longint unsigned released;
    time_t base;
    quiet_traffic();
    begin_run(tick_t'(49'h1_0000), tick_t'(49'h1_0100), 1 << 30, 100);
    base = start_units;
    wait_cycles(8);
    // Local time well past every stamp below, so the hold plays no part in the latencies
    now_value = tick_t'(49'h1_0100) + tick_t'(1_000_000);
    now_load = 1'b1;
    wait_cycles(8);

    // Leaf in to root out with every other leaf offering a later bound
    for (int link = 1; link < NUM_LINKS; link++) push_bound(link, base + to_units(tick_t'(100_000)));
    wait_cycles(60);
    for (int trial = 0; trial < 8; trial++) begin
      automatic int unsigned id = next_id;
      push_single(0, base + to_units(tick_t'(100 + trial)), 1'b0);
      wait_taken(0, taken);
      wait_release(id, released);
      latency_seen = int'(released - taken);
      if (latency_seen != LEAF_LATENCY) begin
        fail($sformatf("leaf to root latency %0d, expected %0d", latency_seen, LEAF_LATENCY));
      end
      wait_cycles($urandom_range(5, 30));
    end

    // Release once the last blocking link moves past the single
    for (int trial = 0; trial < 4 * NUM_LINKS; trial++) begin
      automatic int blocker = 1 + (trial % (NUM_LINKS - 1));
      automatic int unsigned id;
      automatic time_t stamp = base + to_units(tick_t'(200_000 + 2000 * trial));
      int wait_time;
      for (int link = 1; link < NUM_LINKS; link++) begin
        if (link != blocker) push_bound(link, stamp + to_units(tick_t'(500)));
      end
      wait_cycles($urandom_range(0, 40));
      id = next_id;
      push_single(0, stamp, 1'b0);
      wait_time = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 80);
      wait_cycles(wait_time);
      push_bound(blocker, stamp + to_units(tick_t'(500)));
      wait_taken(blocker, taken);
      wait_release(id, released);
      if (int'(released - taken) > release_seen) release_seen = int'(released - taken);
      wait_cycles($urandom_range(0, 10));
    end
    if (release_seen > RELEASE_BOUND) begin
      fail($sformatf("release took %0d cycles, bound %0d", release_seen, RELEASE_BOUND));
    end
    drain("latency");
  endtask

  // Every link stamps its words ahead of local time. W follows local time at the hold margin, and
  // a single ahead of local time leaves once local time has passed it by the margin.
  task automatic hold_phase();
    tick_t local_time;
    int unsigned ids[4];
    tick_t stamps[4];
    longint unsigned mark_cycle;
    tick_t mark_now;
    quiet_traffic();
    local_time = tick_t'(49'h2_0000);
    begin_run(local_time, local_time + tick_t'(40), 1 << 30, 100);
    wait_cycles(60);
    for (int trial = 0; trial < 4; trial++) begin
      stamps[trial] = now + tick_t'(100 + 150 * trial);
      ids[trial] = next_id;
      push_single(trial, to_units(stamps[trial]), 1'b0);
    end
    for (int link = 0; link < NUM_LINKS; link++) push_bound(link, to_units(now + tick_t'(5000)));
    mark_cycle = cycle;
    mark_now = now;
    for (int trial = 0; trial < 4; trial++) begin
      longint unsigned released;
      tick_t release_now;
      wait_release(ids[trial], released);
      release_now = mark_now + tick_t'(released - mark_cycle);
      if (release_now != stamps[trial] + tick_t'(HOLD_MARGIN + 1 + OUT_LATENCY)) begin
        fail($sformatf("single %0d ticks ahead left at local time %0d ticks past its stamp",
                       100 + 150 * trial, int'(release_now - stamps[trial])));
      end
    end
    wait_cycles(100);
    if (wmark != to_units(stamps[3])) fail("W moved past the last single towards the far bounds");
    drain("hold");
  endtask

  // All links backlogged, output always ready
  real throughput_seen = 0.0;

  task automatic throughput_phase();
    longint unsigned first;
    int unsigned released_before;
    quiet_traffic();
    begin_run(tick_t'(49'h2_0000), tick_t'(49'h2_0100), 1 << 30, 100);
    for (int step = 0; step < 300 + 3000 / NUM_LINKS; step++) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        push_single(link, start_units + to_units(tick_t'(10 + step)) + TIME_W'(link % 3), 1'b0);
      end
    end
    while (released_count == 0 || !out_valid) @(posedge clk);
    wait_cycles(200);
    first = cycle;
    released_before = released_count;
    wait_cycles(2000);
    throughput_seen = real'(released_count - released_before) / real'(cycle - first);
    if (throughput_seen < THROUGHPUT_MIN) begin
      fail($sformatf("throughput %0.3f singles per cycle", throughput_seen));
    end
    drain("throughput");
  endtask

  // Random traffic with everything on
  task automatic random_phase(string name, tick_t local_time, int cycles, int ready);
    begin_run(local_time, local_time + tick_t'(100), $urandom_range(2000, 3500), ready);
    single_permille = 12;
    quiet_per_million = 150;
    revive_per_million = 2000;
    violate_percent = 30;
    equal_per_million = 3000;
    arm_per_million = 600;
    rebind_per_million = 400;
    heartbeats_on = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(cycles);
    drain(name);
  endtask

  // A link that keeps sending in order but three LATENESS behind local time. The ingress
  // reports it lagging, which the leaf sees as silent while items keep coming.
  task automatic lagging_phase();
    int unsigned late_before;
    int unsigned released_before;
    int unsigned revived_before;
    quiet_traffic();
    begin_run(tick_t'(49'hA_0000), tick_t'(49'hA_0040), 1 << 30, 90);
    single_permille = 12;
    heartbeats_on = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(1000);
    late_before = late_per_link[2];
    released_before = released_per_link[0];
    link_mode[2] = MODE_LAGGING;
    for (int step = 0; step < 40; step++) begin
      wait_cycles(100);
      if (time_before(wmark, to_units(now - tick_t'(lateness) - tick_t'(120)))) begin
        fail($sformatf("W %0h held back by the lagging link, now %0h", wmark, now));
      end
    end
    if (late_per_link[2] - late_before < 20) begin
      fail($sformatf("%0d singles of the lagging link were late", late_per_link[2] - late_before));
    end
    if (released_per_link[0] - released_before < 20) fail("link 0 stalled behind the lagging link");

    // Caught up again
    revived_before = released_per_link[2];
    link_mode[2] = MODE_ACTIVE;
    wait_cycles(2000);
    if (released_per_link[2] - revived_before < 10) fail("link 2 not released after it caught up");
    $display("merge: lagging link, %0d late, %0d released after it caught up",
             late_per_link[2] - late_before, released_per_link[2] - revived_before);
    drain("lagging");
  endtask

  // Words of a lagging link that reach its leaf while the leaf is empty and offers the silent
  // bound, as when the link FIFO still holds words. Stamped around that bound, some are passed by
  // it and counted late, the others are released, and the scoreboard sees each exactly once.
  localparam int NEAR_LINK = 2;
  int unsigned near_passed = 0;

  always @(posedge clk) begin
    if (rst_n && dut.g_leaf[NEAR_LINK].u_leaf.push && dut.g_leaf[NEAR_LINK].u_leaf.idle_silent
        && time_before(item[NEAR_LINK].single.timestamp, dut.g_leaf[NEAR_LINK].u_leaf.feed_time)) begin
      near_passed++;
    end
  end

  task automatic lagging_near_phase();
    int unsigned late_before;
    int unsigned released_before;
    int unsigned passed_before;
    quiet_traffic();
    begin_run(tick_t'(49'hB_0000), tick_t'(49'hB_0040), 1 << 30, 90);
    single_permille = 12;
    heartbeats_on = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(1000);
    late_before = late_per_link[NEAR_LINK];
    released_before = released_per_link[NEAR_LINK];
    passed_before = near_passed;
    link_mode[NEAR_LINK] = MODE_LAGGING_NEAR;
    wait_cycles(4000);
    link_mode[NEAR_LINK] = MODE_ACTIVE;
    wait_cycles(500);
    $display("merge: lagging link near its silent bound, %0d passed in the leaf, %0d late, %0d released",
             near_passed - passed_before, late_per_link[NEAR_LINK] - late_before,
             released_per_link[NEAR_LINK] - released_before);
    if (near_passed - passed_before < 20) fail("few singles reached the leaf under its silent bound");
    if (late_per_link[NEAR_LINK] - late_before < 20) fail("few singles of the lagging link were late");
    if (released_per_link[NEAR_LINK] - released_before < 20) begin
      fail("few singles of the lagging link were released");
    end
    drain("lagging near");
  endtask

  // Singles stamped after the stop time: one before the close point, one past it and one too far
  // ahead for its leaf. Every one is counted before the last close marker, and a second run
  // starts clean.
  task automatic stop_phase();
    int unsigned near_id;
    int unsigned past_id;
    int unsigned far_id;
    int unsigned leftover_before;
    int unsigned close_before;
    int unsigned released_before;
    for (int run = 0; run < 2; run++) begin
      quiet_traffic();
      begin_run(tick_t'(49'hB_0000) + tick_t'(run * 100_000), tick_t'(49'hB_0040)
                + tick_t'(run * 100_000), 1 << 30, 80);
      single_permille = 10;
      heartbeats_on = 1'b1;
      traffic_on = 1'b1;
      wait_cycles(1500);
      leftover_before = leftover_count;
      close_before = last_close_count;
      released_before = released_count;
      for (int link = 3; link <= 5; link++) link_mode[link] = MODE_QUIET;
      wait_cycles(4);
      near_id = next_id;
      push_single(3, later_of(link_last[3], to_units(now + tick_t'(100))), 1'b0);
      past_id = next_id;
      push_single(4, later_of(link_last[4], to_units(now + tick_t'(400))), 1'b0);
      far_id = next_id;
      push_single(5, wmark + AHEAD_LIMIT + to_units(tick_t'(5000)), 1'b0);
      wait_cycles(20);
      drain_last($sformatf("stop %0d", run));
      if (last_close_count - close_before != 1) fail("no single close marker for the last frame");
      if (leftover_count - leftover_before != 2) begin
        fail($sformatf("%0d singles counted past the close point, expected 2",
                       leftover_count - leftover_before));
      end
      if (!release_cycle.exists(near_id)) fail("single before the close point not released");
      if (release_cycle.exists(past_id) || release_cycle.exists(far_id)) begin
        fail("single past the close point released");
      end
      if (released_count - released_before < 10) fail("few singles released in the stop run");
      $display("merge: stop run %0d, %0d released, %0d counted past the last close point", run,
               released_count - released_before, leftover_count - leftover_before);
    end
  endtask

  // Reset in mid traffic, then a run from scratch
  task automatic reset_phase();
    random_phase_start(tick_t'(49'h7_0000));
    wait_cycles(3000);
    traffic_on = 1'b0;
    reset_model = 1'b1;
    wait_cycles(5);
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_queue[link].delete();
      pending[link].delete();
    end
    expected_out.delete();
    expected_event.delete();
    run_started = 1'b0;
    reset_model = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++) push_bound(link, to_units(now));
    wait_cycles(6);
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (link_queue[link].size() != 1) fail("item taken before start after reset");
    end
    random_phase("after reset", now, 6000, 80);
  endtask

  task automatic random_phase_start(tick_t local_time);
    begin_run(local_time, local_time + tick_t'(100), 2500, 70);
    single_permille = 12;
    quiet_per_million = 150;
    revive_per_million = 2000;
    violate_percent = 30;
    equal_per_million = 3000;
    arm_per_million = 600;
    rebind_per_million = 400;
    heartbeats_on = 1'b1;
    traffic_on = 1'b1;
  endtask

  // A revived link whose single lies between the leaf's W and the root's W. Link 1 goes
  // silent, and its single is placed halfway between the published W and the silent bound its
  // leaf offered last, which is still on its way to the root.
  task automatic revival_phase();
    quiet_traffic();
    begin_run(tick_t'(49'h3_0000), tick_t'(49'h3_0040), 1 << 30, 100);
    measure_late_wait = 1'b1;
    heartbeats_on = 1'b1;
    traffic_on = 1'b1;
    for (int trial = 0; trial < 6; trial++) begin
      time_t gap;
      link_mode[1] = MODE_QUIET;
      wait_cycles(300);
      if (link_mode[1] != MODE_SILENT) fail("revival link did not go silent");
      gap = dut.g_leaf[1].u_leaf.last_time_r - wmark;
      if (gap < to_units(tick_t'(6)) || gap > to_units(tick_t'(100))) begin
        fail($sformatf("silent bound %0h not just ahead of W %0h", dut.g_leaf[1].u_leaf.last_time_r,
                       wmark));
      end
      push_single(1, wmark + (gap >> 1), 1'b1);
      link_mode[1] = MODE_ACTIVE;
      wait_cycles(200);
    end
    drain("revival");
    measure_late_wait = 1'b0;
    if (probe_root_late != 6) begin
      fail($sformatf("%0d of 6 revived singles were late at the root", probe_root_late));
    end
  endtask

  // A late token next to a link clamped at its leaf. Link 5 sends one heartbeat three quarters
  // of the key range ahead, so its leaf offers the clamped bound from then on. Its sibling link 4
  // goes silent and revives with a single just below the published W, then sends in order.
  // Node 17 must rank the token against the clamp in key order, or link 4 stalls behind it.
  localparam int CLAMP_LINK = 5;
  localparam int REVIVED_LINK = 4;
  localparam int CLAMP_TRIALS = 6;
  localparam int REGULAR_SINGLES = 20;

  task automatic clamp_phase();
    int unsigned late_before;
    int unsigned released_before;
    int unsigned link0_before;
    int unsigned regular_sent;
    int unsigned link0_sent;
    time_t       below[3] = '{TIME_W'(1), TIME_W'(128), TIME_W'(256)};
    quiet_traffic();
    begin_run(tick_t'(49'h9_0000), tick_t'(49'h9_0040), 1 << 30, 100);
    traffic_on = 1'b1;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (link != 0 && link != CLAMP_LINK) link_mode[link] = MODE_QUIET;
    end
    wait_cycles(20);
    push_bound(CLAMP_LINK, to_units(now) + 3 * (TIME_W'(1) << (KEY_TIME_W - 2)));
    wait_cycles(100);

    late_before = late_per_link[REVIVED_LINK];
    released_before = released_per_link[REVIVED_LINK];
    link0_before = released_per_link[0];
    regular_sent = 0;
    link0_sent = 0;
    for (int trial = 0; trial < CLAMP_TRIALS; trial++) begin
      // Silent for 200 cycles
      link_mode[REVIVED_LINK] = MODE_QUIET;
      for (int step = 0; step < 20; step++) begin
        push_single(0, later_of(link_last[0], to_units(now)), 1'b0);
        link0_sent++;
        wait_cycles(10);
      end
      if (link_mode[REVIVED_LINK] != MODE_SILENT) begin
        fail($sformatf("link %0d still holds %0d words and never went silent", REVIVED_LINK,
                       link_queue[REVIVED_LINK].size()));
        break;
      end

      // Revived below W, then regular singles at local time
      push_single(REVIVED_LINK, wmark - below[trial % 3], 1'b0);
      link_mode[REVIVED_LINK] = MODE_ACTIVE;
      for (int step = 0; step < REGULAR_SINGLES; step++) begin
        wait_cycles(10);
        push_single(0, later_of(link_last[0], to_units(now)), 1'b0);
        push_single(REVIVED_LINK, later_of(link_last[REVIVED_LINK], to_units(now)), 1'b0);
        link0_sent++;
        regular_sent++;
      end
    end
    drain("clamp");
    $display("merge: late token next to a clamped link, %0d late and %0d released on link %0d",
             late_per_link[REVIVED_LINK] - late_before,
             released_per_link[REVIVED_LINK] - released_before, REVIVED_LINK);
    if (released_per_link[REVIVED_LINK] - released_before != regular_sent) begin
      fail($sformatf("link %0d released %0d of %0d regular singles, %0d left in its queue",
                     REVIVED_LINK, released_per_link[REVIVED_LINK] - released_before,
                     regular_sent, link_queue[REVIVED_LINK].size()));
    end
    if (released_per_link[0] - link0_before != link0_sent) begin
      fail($sformatf("link 0 released %0d of %0d singles", released_per_link[0] - link0_before,
                     link0_sent));
    end
    if (late_per_link[REVIVED_LINK] - late_before != CLAMP_TRIALS) begin
      fail($sformatf("%0d singles of link %0d late, expected %0d",
                     late_per_link[REVIVED_LINK] - late_before, REVIVED_LINK, CLAMP_TRIALS));
    end
  endtask

  // A single 2^30 units or more ahead waits at its leaf until W comes within reach
  task automatic far_phase();
    time_t far_stamp;
    int unsigned far_id;
    quiet_traffic();
    begin_run(tick_t'(49'h4_0000), tick_t'(49'h4_0040), 1 << 30, 90);
    single_permille = 10;
    heartbeats_on = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(500);
    far_stamp = wmark + AHEAD_LIMIT + to_units(tick_t'(5000));
    far_id = next_id;
    link_mode[0] = MODE_QUIET;
    wait_cycles(5);
    push_single(0, far_stamp, 1'b0);
    push_bound(0, far_stamp + to_units(tick_t'(1)));
    wait_cycles(2000);
    foreach (pending[0][i]) if (pending[0][i].id == far_id && pending[0][i].outcome != EXPECT_RELEASE)
      fail("far single not owed a release");
    traffic_on = 1'b0;
    for (int link = 0; link < NUM_LINKS; link++) link_mode[link] = MODE_QUIET;
    wait_cycles(200);
    // The stop bound lies past the far single, so W climbs to it in clamped steps
    now_value = far_stamp[TIME_W-1:SUBTICK_W] + tick_t'(100);
    now_load = 1'b1;
    wait_cycles(3);
    drain("far ahead");
    if (!release_cycle.exists(far_id)) fail("far single never released");
  endtask

  // FRAME_START 50 ms ahead of local time
  task automatic ahead_phase();
    tick_t local_time;
    local_time = tick_t'(49'h5_0000);
    quiet_traffic();
    begin_run(local_time, local_time + tick_t'(22_500_000), 2500, 85);
    measure_loaded_wait = 1'b1;
    single_permille = 12;
    heartbeats_on = 1'b1;
    traffic_on = 1'b1;
    phase_late = late_count;
    wait_cycles(3000);
    if (wmark != start_units) fail("W moved before FRAME_START");
    $display("merge: %0d late while W waits at FRAME_START", late_count - phase_late);
    if (late_count - phase_late < 18 * NUM_LINKS) begin
      fail($sformatf("%0d singles before FRAME_START were late", late_count - phase_late));
    end
    phase_released = released_count;
    // The local time base reaches FRAME_START and the links follow
    now_value = frame_start_model - tick_t'(200);
    now_load = 1'b1;
    wait_cycles(3);
    for (int link = 0; link < NUM_LINKS; link++) begin
      link_last[link] = later_of(link_last[link], to_units(now - tick_t'(60)));
    end
    quiet_per_million = 150;
    revive_per_million = 2000;
    equal_per_million = 3000;
    wait_cycles(6000);
    drain("ahead start");
    measure_loaded_wait = 1'b0;
    if (released_count - phase_released < 30 * NUM_LINKS) begin
      fail("few singles released after FRAME_START");
    end
  endtask

  initial begin
    $display("merge testbench, %0d links", NUM_LINKS);
    for (int i = 0; i < HISTORY; i++) begin
      view_history[i] = '0;
      armed_history[i] = 1'b0;
      apply_history[i] = '0;
    end
    reset_model = 1'b1;
    wait_cycles(4);
    reset_model = 1'b0;
    wait_cycles(3);
    if (item_ready != '0) fail("item taken before the first start");

    latency_phase();
    phase_released = released_count;
    throughput_phase();
    hold_phase();
    random_phase("random", tick_t'(49'h6_0000), 40_000, 75);
    revival_phase();
    clamp_phase();
    far_phase();
    ahead_phase();
    wrap_seen = 1'b0;
    random_phase("wrap", tick_t'({TICK_W{1'b1}}) - tick_t'(4000), 12_000, 80);
    if (!wrap_seen) fail("W did not cross the 56-bit wrap");
    reset_phase();
    lagging_phase();
    lagging_near_phase();
    stop_phase();

    // Poisson-like load near 8 Mcps per link, output always ready
    quiet_traffic();
    begin_run(tick_t'(49'h8_0000), tick_t'(49'h8_0040), 3000, 100);
    queue_max = 0;
    single_permille = 18;
    heartbeats_on = 1'b1;
    traffic_on = 1'b1;
    wait_cycles(20_000);
    if (queue_max > FIFO_ENTRIES) fail($sformatf("link queue reached %0d entries", queue_max));
    drain("load");

    $display("merge: %0d released, %0d late (%0d at the root), %0d close and %0d apply markers, %0d rebinds",
             released_count, late_count, root_late_count, close_count, apply_count, rebind_count);
    $display("merge: leaf to root latency %0d cycles, release after the last bound %0d cycles (bound %0d)",
             latency_seen, release_seen, RELEASE_BOUND);
    $display("merge: throughput %0.3f singles per cycle, deepest link queue at 8 Mcps %0d",
             throughput_seen, queue_max);
    $display("merge: late event at most %0d cycles after W passed the single (bound %0d)",
             late_wait_seen, LATE_BOUND);
    $display("merge: with every link sending late singles at once, at most %0d cycles",
             late_wait_loaded);
    if (late_wait_seen > LATE_BOUND) fail("late event too long after W passed the single");
    $display("merge: %0d arms, %0d of them close to W, %0d far ahead (%0d held through traffic), %0d refused",
             arm_answer_count, arm_close_count, arm_far_count, far_checked, arm_refused_count);
    if (close_count == 0 || apply_count == 0 || rebind_count == 0 || root_late_count == 0
        || arm_refused_count == 0) begin
      fail("a marker, rebind or root-late case never happened");
    end
    if (errors == 0) $display("PASS merge");
    else $display("FAIL merge (%0d errors)", errors);
    $finish;
  end

endmodule
