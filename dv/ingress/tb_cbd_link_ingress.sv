// Unit testbench for cbd_link_ingress
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL
module tb_cbd_link_ingress;
  import cbd_pkg::*;

  localparam int LINK_ID = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 200_000;
  localparam int DRAIN_CYCLES = 400;
  localparam logic [TICK_W-1:0] NOW_START = TICK_W'(64'h0012_3400);

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always #1 clk = ~clk;

  // DUT ports
  logic               tvalid = 1'b0;
  logic               tready;
  logic        [63:0] tdata = '0;
  logic               run = 1'b0;
  logic               start = 1'b0;
  logic               stop = 1'b0;
  tick_t              stop_time = '0;
  logic               stop_cut;
  logic               stop_bank = 1'b0;
  logic        [ 1:0] stop_wait = '0;
  logic               enable = 1'b1;
  frame_view_t        view = '0;
  tick_t              now = NOW_START;
  logic               item_valid;
  logic               item_ready = 1'b1;
  link_item_t         item;
  logic               silent;
  lane_event_t        lane;
  logic               malformed;

  // The start cases take the view from the frame sequencer of the accountant
  bit                 view_from_sequencer = 1'b0;
  frame_view_t        dut_view;
  frame_view_t        sequencer_view;
  acq_set_t           shadow_set = '0;
  logic               close_inserted = 1'b0;
  logic               close_marker = 1'b0;
  logic               flush_done = 1'b0;
  logic               frame_done = 1'b0;
  logic               flush;
  logic               frame_ready;

  assign dut_view = view_from_sequencer ? sequencer_view : view;

  cbd_acct_sequencer u_sequencer (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_now           (now),
      .i_start         (start && view_from_sequencer),
      .i_stop          (stop && view_from_sequencer),
      .i_stop_time     (stop_time),
      .o_active        (),
      .o_stopped       (),
      .i_shadow_set    (shadow_set),
      .i_armed         (1'b0),
      .i_apply_time    ('0),
      .o_bind_done     (),
      .i_wmark         ('0),
      .o_view          (sequencer_view),
      .o_now_in_frame  (),
      .i_close_inserted(close_inserted),
      .i_marker_valid  (close_marker),
      .i_marker_kind   (ITEM_CLOSE),
      .o_flush         (flush),
      .o_flush_bank    (),
      .i_flush_done    (flush_done),
      .o_release       (),
      .o_reading       (),
      .o_frame_ready   (frame_ready),
      .o_frame_desc    (),
      .i_frame_done    (frame_done)
  );

  cbd_link_ingress #(
      .LINK_ID(LINK_ID)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_tvalid        (tvalid),
      .o_tready        (tready),
      .i_tdata         (tdata),
      .i_run           (run),
      .i_start         (start),
      .i_stop          (stop),
      .i_stop_time     (stop_time),
      .i_stop_cut      (stop_cut),
      .i_stop_bank     (stop_bank),
      .i_enable        (enable),
      .i_now           (now),
      .i_silent_timeout(SILENT_W'(1024)),
      .i_view          (dut_view),
      .o_item_valid    (item_valid),
      .i_item_ready    (item_ready),
      .o_item          (item),
      .o_silent        (silent),
      .o_lane          (lane),
      .o_malformed     (malformed)
  );

  // Stimulus knobs
  int unsigned     valid_percent = 0;
  int unsigned     ready_percent = 100;
  time_t           last_time = '0;

  // Scripted cases drive the link themselves and check the lane events they expect
  bit              scripted = 1'b0;
  lane_event_t     drops               [$];
  tick_t           drop_times          [$];
  lane_event_t     deads               [$];

  longint unsigned scripted_out = 0;
  int unsigned     stall_cycles = 0;
  bit              stalled = 1'b0;
  longint unsigned malformed_seen = 0;
  int unsigned     awake_cycles = 0;

  // A time reload while stopped
  bit              time_load = 1'b0;
  tick_t           time_set = '0;

  // Singles taken and not yet seen at the output
  single_t         expected            [$];
  longint unsigned taken = 0;
  longint unsigned offered_refused = 0;
  longint unsigned seen = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_cbd_link_ingress: cycle %0d: %s", cycle, message);
  endfunction

  // A single a little behind local time, later than the last one sent
  function automatic single_word_t next_single();
    single_word_t word;
    time_t        stamp;
    stamp = {now - tick_t'($urandom_range(400, 100)), SUBTICK_W'($urandom)};
    if (stamp <= last_time) stamp = last_time + time_t'($urandom_range(200, 1));
    last_time     = stamp;
    word.kind     = WORD_SINGLE;
    word.pileup   = 1'($urandom);
    word.crystal  = CRYSTAL_W'($urandom);
    word.energy   = ENERGY_W'($urandom);
    word.time_low = stamp[LINK_TIME_W-1:0];
    return word;
  endfunction

  // Before any epoch word, the 40-bit time extends to the value nearest local time
  function automatic single_t expect_single(single_word_t word);
    single_t single;
    time_t   local_time;
    time_t   candidate;
    local_time = {now, SUBTICK_W'(0)};
    candidate  = {local_time[TIME_W-1:LINK_TIME_W], word.time_low};
    if (candidate > local_time && candidate - local_time > time_t'(1) << (LINK_TIME_W - 1)) begin
      candidate -= time_t'(1) << LINK_TIME_W;
    end else if (candidate < local_time && local_time - candidate > time_t'(1) << (LINK_TIME_W - 1)) begin
      candidate += time_t'(1) << LINK_TIME_W;
    end
    single.timestamp = candidate;
    single.module_id = LINK_W'(LINK_ID);
    single.crystal   = word.crystal;
    single.energy    = word.energy;
    single.pileup    = word.pileup;
    return single;
  endfunction

  // Checks on every edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL ingress watchdog at cycle %0d", cycle);
      $finish;
    end

    // The ingress may close the port for single cycles to file a held drop
    if (rst_n && run && enable && tready === 1'b0) begin
      if (stalled) fail("TREADY low in two cycles in a row");
      stall_cycles++;
      stalled = 1'b1;
    end else begin
      stalled = 1'b0;
      if (tready !== (rst_n && run && enable)) begin
        fail($sformatf("TREADY %b with reset %b, run %b, enable %b", tready, !rst_n, run, enable));
      end
    end

    if (scripted) begin
      if (rst_n && lane.drop_valid) begin
        drops.push_back(lane);
        drop_times.push_back(now);
      end
      if (rst_n && lane.dead_valid) deads.push_back(lane);
    end else if (rst_n && tvalid && tready) begin
      expected.push_back(expect_single(single_word_t'(tdata)));
      taken++;
    end else if (tvalid) begin
      offered_refused++;
    end

    if (rst_n && item_valid && item_ready && scripted && item.is_single) scripted_out++;
    if (rst_n && malformed && scripted) malformed_seen++;

    if (rst_n && item_valid && item_ready && !scripted) begin
      if (!item.is_single) begin
        fail("bound item from a link that sent no heartbeat");
      end else if (expected.size() == 0) begin
        fail($sformatf("single at %h with none taken", item.single.timestamp));
      end else begin
        if (item.single !== expected[0]) begin
          fail($sformatf("single %h, expected %h", item.single, expected[0]));
        end
        void'(expected.pop_front());
        seen++;
      end
    end

    if (rst_n && !scripted && (lane.drop_valid || malformed))
      fail("drop or malformed word from an in-order single");
  end

  // The accountant raises the cut two cycles after the stop and holds it until the next start
  always @(posedge clk) begin
    if (!rst_n || start) stop_wait <= '0;
    else stop_wait <= {stop_wait[0], stop || stop_wait[0]};
  end

  assign stop_cut = stop_wait[1];

  // Drivers
  always @(posedge clk) begin
    now <= time_load ? time_set : now + 1'b1;
    time_load = 1'b0;
    item_ready <= $urandom_range(99) < ready_percent;
    if (scripted) begin
    end else if ($urandom_range(99) < valid_percent) begin
      tvalid <= 1'b1;
      if (!tvalid || tready) tdata <= next_single();
    end else if (!tvalid || tready) begin
      tvalid <= 1'b0;
    end
  end

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(string phase);
    valid_percent = 0;
    ready_percent = 100;
    run_cycles(DRAIN_CYCLES);
    if (expected.size() != 0)
      fail($sformatf("%s: %0d taken singles never came out", phase, expected.size()));
    $display("%-26s taken %0d, out %0d, refused offers %0d", phase, taken, seen, offered_refused);
  endtask

  task automatic start_run();
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    run   <= 1'b1;
  endtask

  function automatic logic [63:0] single_at(tick_t tick);
    single_word_t word;
    time_t        stamp;
    stamp         = {tick, SUBTICK_W'(0)};
    word          = '0;
    word.kind     = WORD_SINGLE;
    word.time_low = stamp[LINK_TIME_W-1:0];
    return word;
  endfunction

  function automatic logic [63:0] heartbeat_at(tick_t tick, int unsigned dead_ticks);
    heartbeat_word_t word;
    time_t           stamp;
    stamp           = {tick, SUBTICK_W'(0)};
    word.kind       = WORD_HEARTBEAT;
    word.dead_ticks = DEAD_W'(dead_ticks);
    word.time_low   = stamp[LINK_TIME_W-1:0];
    return word;
  endfunction

  function automatic logic [63:0] epoch_now();
    epoch_word_t word;
    time_t       local_time;
    local_time = {now, SUBTICK_W'(0)};
    word.kind  = WORD_EPOCH;
    word.zero  = '0;
    word.epoch = local_time[TIME_W-1:LINK_TIME_W];
    return word;
  endfunction

  function automatic void check_slot(string what, fslot_t slot, fslot_t want);
    if (slot !== want) fail($sformatf("%s in slot %b, expected %b", what, slot, want));
  endfunction

  // Words taken in the last cycles before a stop, stamped at or after the stop time, while the view
  // still shows the stop time in frame 3 (bank 1) and B(4) 50 ticks after it. The heartbeat and the
  // single that fails the order check must land in the last frame as range, and the one before the
  // stop time in its own frame.
  task automatic stop_cut_case();
    tick_t stop_tick;
    stop_tick = now + tick_t'(30);
    view <= '{
        running: 1'b1,
        index: FRAME_IDX_W'(3),
        start: stop_tick - tick_t'(1000),
        mid: stop_tick + tick_t'(50),
        stop: stop_tick + tick_t'(100_000),
        closing: 1'b0,
        last: 1'b0,
        release_limit: stop_tick + tick_t'(100_000),
        now_bank: 1'b1
    };
    start_run();
    scripted = 1'b1;
    drops.delete();
    deads.delete();
    while (now + 1'b1 != stop_tick - tick_t'(4)) @(posedge clk);
    tvalid <= 1'b1;
    tdata  <= single_at(stop_tick + tick_t'(70));
    @(posedge clk);
    tdata <= heartbeat_at(stop_tick + tick_t'(80), 7);
    @(posedge clk);
    tdata <= single_at(stop_tick + tick_t'(60));
    @(posedge clk);
    tdata <= single_at(stop_tick - tick_t'(5));
    @(posedge clk);
    tvalid    <= 1'b0;
    run       <= 1'b0;
    stop      <= 1'b1;
    stop_time <= stop_tick;
    stop_bank <= 1'b1;
    @(posedge clk);
    stop <= 1'b0;
    run_cycles(DRAIN_CYCLES);

    if (deads.size() != 1) begin
      fail($sformatf("stop cut: %0d dead-tick events, expected 1", deads.size()));
    end else begin
      if (deads[0].dead_ticks != DEAD_W'(7)) fail("stop cut: wrong dead ticks");
      check_slot("dead ticks after the stop time", deads[0].dead_slot,
                 '{range: 1'b1, bank: 1'b1});
    end
    if (drops.size() != 2) begin
      fail($sformatf("stop cut: %0d drops, expected 2", drops.size()));
    end else begin
      if (drops[0].drop_outcome != CNT_ORDER || drops[1].drop_outcome != CNT_ORDER)
        fail("stop cut: drops not counted as order");
      check_slot("order drop after the stop time", drops[0].drop_slot,
                 '{range: 1'b1, bank: 1'b1});
      check_slot("order drop before the stop time", drops[1].drop_slot,
                 '{range: 1'b0, bank: 1'b1});
    end
    $display("%-26s dead events %0d, drops %0d", "stop cut", deads.size(), drops.size());
  endtask

  function automatic tick_t stop_at_next_cycle();
    return now + 1'b1;
  endfunction

  task automatic stop_now(logic bank);
    tvalid    <= 1'b0;
    run       <= 1'b0;
    stop      <= 1'b1;
    stop_time <= stop_at_next_cycle();
    stop_bank <= bank;
    @(posedge clk);
    stop <= 1'b0;
    awake_cycles = 0;
    repeat (DRAIN_CYCLES) begin
      @(posedge clk);
      if (!silent) awake_cycles++;
    end
  endtask

  function automatic frame_view_t view_of(int unsigned index, tick_t start_tick, tick_t mid,
                                          tick_t stop_tick, logic now_bank);
    frame_view_t frame_view;
    frame_view               = '0;
    frame_view.running       = 1'b1;
    frame_view.index         = FRAME_IDX_W'(index);
    frame_view.start         = start_tick;
    frame_view.mid           = mid;
    frame_view.stop          = stop_tick;
    frame_view.release_limit = stop_tick;
    frame_view.now_bank      = now_bank;
    return frame_view;
  endfunction

  // Back-to-back words, one a cycle while TREADY stays high
  task automatic send_words(input logic [63:0] words[$]);
    tvalid <= 1'b1;
    foreach (words[index]) begin
      tdata <= words[index];
      do @(posedge clk); while (!tready);
    end
    tvalid <= 1'b0;
  endtask

  task automatic start_scripted();
    start_run();
    scripted = 1'b1;
    drops.delete();
    drop_times.delete();
    deads.delete();
    scripted_out   = 0;
    malformed_seen = 0;
  endtask

  // Local time in frame 3 (bank 1) and words stamped in frame 4 and past B(5). The dead ticks are
  // filed in bank 0 and the order drop is held, because it is stamped ahead of local time. The stop
  // comes 1500 cycles later, still in frame 3, so frame 4 is never written. After the cut the dead
  // ticks of both heartbeats must come again and the held drop must come once, all as range in
  // bank 1. The link is silent by then, and it must leave silence until the refile is done.
  task automatic refile_case();
    tick_t boundary;
    boundary = now + tick_t'(3000);
    view <= view_of(3, now - tick_t'(1000), boundary, boundary + tick_t'(20_000), 1'b1);
    start_scripted();
    run_cycles(10);
    send_words('{single_at(boundary + tick_t'(500)), single_at(boundary + tick_t'(100)),
               heartbeat_at(boundary + tick_t'(600), 11),
               heartbeat_at(boundary + tick_t'(30_000), 5)});
    run_cycles(1500);
    if (!silent) fail("refile: link not silent before the stop");
    stop_now(1'b1);

    if (drops.size() != 1) begin
      fail($sformatf("refile: %0d drops, expected 1", drops.size()));
    end else begin
      check_slot("held order drop", drops[0].drop_slot, '{range: 1'b1, bank: 1'b1});
    end
    if (deads.size() != 3) begin
      fail($sformatf("refile: %0d dead-tick events, expected 3", deads.size()));
    end else begin
      check_slot("dead ticks in frame 4", deads[0].dead_slot, '{range: 1'b0, bank: 1'b0});
      check_slot("dead ticks past B(5)", deads[1].dead_slot, '{range: 1'b1, bank: 1'b0});
      check_slot("refiled dead ticks", deads[2].dead_slot, '{range: 1'b1, bank: 1'b1});
      if (deads[2].dead_ticks != DEAD_W'(16))
        fail($sformatf("refile: %0d dead ticks refiled, expected 16", deads[2].dead_ticks));
    end
    if (!silent) fail("refile: link not silent after the refile");
    if (awake_cycles == 0 || awake_cycles > 8)
      fail($sformatf("refile: link awake for %0d cycles after the stop", awake_cycles));
    $display("%-26s drops %0d, dead events %0d", "refile at stop", drops.size(), deads.size());
  endtask

  // As above, but local time enters frame 4 before the stop, and the view then moves on to frames
  // 4 and 5. The first order drop is filed in frame 4 once local time passes its stamp. A second one
  // stamped in frame 5 is still held at a stop in frame 4 and comes as range in bank 0.
  task automatic refile_cleared_case();
    tick_t boundary;
    boundary = now + tick_t'(300);
    view <= view_of(3, now - tick_t'(1000), boundary, boundary + tick_t'(20_000), 1'b1);
    start_scripted();
    run_cycles(10);
    send_words('{single_at(boundary + tick_t'(500)), single_at(boundary + tick_t'(100)),
               heartbeat_at(boundary + tick_t'(600), 11)});
    while (now != boundary + tick_t'(10)) @(posedge clk);
    view <= view_of(4, boundary, boundary + tick_t'(20_000), boundary + tick_t'(40_000), 1'b0);
    run_cycles(10);
    send_words('{single_at(boundary + tick_t'(20_500)), single_at(boundary + tick_t'(20_100))});
    run_cycles(200);
    stop_now(1'b0);

    if (drops.size() != 2) begin
      fail($sformatf("refile cleared: %0d drops, expected 2", drops.size()));
    end else begin
      check_slot("order drop in frame 4", drops[0].drop_slot, '{range: 1'b0, bank: 1'b0});
      if (drop_times[0] <= boundary + tick_t'(100))
        fail("refile cleared: order drop filed before local time reached its stamp");
      check_slot("held order drop in frame 5", drops[1].drop_slot, '{range: 1'b1, bank: 1'b0});
    end
    if (deads.size() != 1)
      fail($sformatf("refile cleared: %0d dead-tick events, expected 1", deads.size()));
    $display("%-26s drops %0d, dead events %0d", "refile cleared", drops.size(), deads.size());
  endtask

  // Order drops stamped ahead of local time in frame 3, which becomes the last frame. The one at
  // +1500 must be filed under its own outcome once local time has passed it, and the one at +1700
  // must come as range at a stop at +1600.
  task automatic held_order_case();
    tick_t base;
    base = now;
    view <= view_of(3, base - tick_t'(1000), base + tick_t'(5000), base + tick_t'(25_000), 1'b1);
    start_scripted();
    run_cycles(10);
    send_words('{single_at(base + tick_t'(2000)), single_at(base + tick_t'(1500)),
               single_at(base + tick_t'(1700))});
    run_cycles(50);
    if (drops.size() != 0) fail("held order: a drop ahead of local time was filed at once");
    while (now != base + tick_t'(1599)) @(posedge clk);
    stop_now(1'b1);

    if (drops.size() != 2) begin
      fail($sformatf("held order: %0d drops, expected 2", drops.size()));
    end else begin
      if (drops[0].drop_outcome != CNT_ORDER) fail("held order: first drop not order");
      check_slot("order drop before the stop time", drops[0].drop_slot,
                 '{range: 1'b0, bank: 1'b1});
      if (drop_times[0] <= base + tick_t'(1500) || drop_times[0] > base + tick_t'(1520))
        fail($sformatf("held order: drop at +1500 filed at local time +%0d", drop_times[0] - base));
      check_slot("order drop after the stop time", drops[1].drop_slot,
                 '{range: 1'b1, bank: 1'b1});
    end
    $display("%-26s drops %0d", "held order drops", drops.size());
  endtask

  // A burst of 76 singles stamped ahead of local time against a blocked output. The first four
  // overflow drops are held and the rest find the store full and are filed at once, as overflow
  // in their own frame. The stop then falls between the second and third held stamps.
  task automatic held_overflow_case();
    tick_t              base;
    tick_t              stop_tick;
    logic        [63:0] words          [$];
    int unsigned        filed_at_once;
    int unsigned        first_overflow;
    int                 stop_offset;
    base = now;
    view <= view_of(3, base - tick_t'(1000), base + tick_t'(20_000), base + tick_t'(40_000), 1'b1);
    ready_percent = 0;
    start_scripted();
    run_cycles(10);
    for (int i = 0; i < 76; i++) words.push_back(single_at(base + tick_t'(3000 + 10 * i)));
    send_words(words);
    run_cycles(20);
    filed_at_once  = drops.size();
    first_overflow = 76 - (filed_at_once + 4);
    foreach (drops[i]) begin
      if (drops[i].drop_outcome != CNT_OVERFLOW)
        fail("held overflow: a drop filed at once is not overflow");
      check_slot("overflow drop with the store full", drops[i].drop_slot,
                 '{range: 1'b0, bank: 1'b1});
    end
    if (filed_at_once == 0 || filed_at_once > 10)
      fail($sformatf("held overflow: %0d drops filed at once", filed_at_once));

    stop_offset = 3000 + 10 * (int'(first_overflow) + 2) - 5;
    stop_tick   = base + tick_t'(stop_offset);
    while (now + 1'b1 != stop_tick) @(posedge clk);
    stop_now(1'b1);

    if (drops.size() != filed_at_once + 4) begin
      fail($sformatf("held overflow: %0d drops, expected %0d", drops.size(), filed_at_once + 4));
    end else begin
      for (int i = 0; i < 4; i++) begin
        if (drops[filed_at_once+i].drop_outcome != CNT_OVERFLOW)
          fail("held overflow: a held drop is not overflow");
      end
      check_slot("held overflow before the stop time", drops[filed_at_once].drop_slot,
                 '{range: 1'b0, bank: 1'b1});
      check_slot("held overflow before the stop time", drops[filed_at_once+1].drop_slot,
                 '{range: 1'b0, bank: 1'b1});
      check_slot("held overflow after the stop time", drops[filed_at_once+2].drop_slot,
                 '{range: 1'b1, bank: 1'b1});
      check_slot("held overflow after the stop time", drops[filed_at_once+3].drop_slot,
                 '{range: 1'b1, bank: 1'b1});
    end
    $display("%-26s overflow drops %0d, %0d filed at once", "held overflow drops", drops.size(),
             filed_at_once);
    ready_percent = 100;
    run_cycles(DRAIN_CYCLES);
  endtask

  // Four order drops stamped ahead of local time, all at +300, and then a single or heartbeat in
  // every cycle until well past +300. Each drop must still be filed within 36 cycles of local time
  // reaching its stamp, which takes one closed port cycle per drop, and every single must come out.
  task automatic busy_link_case();
    tick_t              base;
    tick_t              stamp;
    logic        [63:0] words         [$];
    int unsigned        latest;
    int unsigned        stalls_before;
    base  = now;
    stamp = base + tick_t'(300);
    view <= view_of(3, base - tick_t'(1000), base + tick_t'(20_000), base + tick_t'(40_000), 1'b1);
    start_scripted();
    stalls_before = stall_cycles;
    run_cycles(10);
    words.push_back(single_at(base + tick_t'(400)));
    repeat (4) words.push_back(single_at(stamp));
    for (int i = 0; i < 400; i++) begin
      if (i % 3 == 2) words.push_back(heartbeat_at(base + tick_t'(400), 0));
      else words.push_back(single_at(base + tick_t'(400)));
    end
    send_words(words);
    run_cycles(100);

    latest = 0;
    if (drops.size() != 4) fail($sformatf("busy link: %0d drops, expected 4", drops.size()));
    foreach (drops[i]) begin
      if (drops[i].drop_outcome != CNT_ORDER) fail("busy link: drop not counted as order");
      check_slot("order drop on a busy link", drops[i].drop_slot, '{range: 1'b0, bank: 1'b1});
      if (drop_times[i] <= stamp) fail("busy link: drop filed before local time reached its stamp");
      else if (int'(drop_times[i] - stamp) > int'(latest)) latest = int'(drop_times[i] - stamp);
    end
    if (latest > 36) fail($sformatf("busy link: drop filed %0d cycles after its stamp", latest));
    if (stall_cycles == stalls_before)
      fail("busy link: the port never closed, so the drops met no single or heartbeat");
    if (scripted_out != 268)
      fail($sformatf("busy link: %0d singles out, expected 268", scripted_out));
    $display("%-26s drops %0d, last %0d cycles after its stamp, %0d closed port cycles",
             "busy link", drops.size(), latest, stall_cycles - stalls_before);
    run <= 1'b0;
    run_cycles(DRAIN_CYCLES);
  endtask

  // A single and a heartbeat held by the detector across a stop and a time reload 2^26 ticks back
  // are taken first in the next run, far ahead of local time. The single is dropped as order and
  // the heartbeat is malformed, and neither becomes the order reference for the words after them.
  task automatic far_ahead_case();
    tick_t old_now;
    view <= view_of(3, now - tick_t'(1000), now + tick_t'(100_000), now + tick_t'(200_000), 1'b1);
    start_scripted();
    run_cycles(20);
    stop_now(1'b1);
    old_now   = now;
    time_set  = now - (tick_t'(1) << 26);
    time_load = 1'b1;
    @(posedge clk);
    @(posedge clk);
    view <= view_of(3, now - tick_t'(1000), now + tick_t'(100_000), now + tick_t'(200_000), 1'b1);
    start_scripted();
    tvalid <= 1'b1;
    tdata  <= single_at(old_now);
    @(posedge clk);
    tdata <= heartbeat_at(old_now + tick_t'(5), 9);
    @(posedge clk);
    tdata <= single_at(now - tick_t'(100));
    @(posedge clk);
    tdata <= heartbeat_at(now - tick_t'(90), 2);
    @(posedge clk);
    tdata <= single_at(now - tick_t'(80));
    @(posedge clk);
    tvalid <= 1'b0;
    run_cycles(50);

    if (drops.size() != 1 || drops[0].drop_outcome != CNT_ORDER)
      fail($sformatf("far ahead: %0d drops, expected one order drop", drops.size()));
    else
      check_slot("far single in the frame of local time", drops[0].drop_slot,
                 '{range: 1'b0, bank: 1'b1});
    if (malformed_seen != 1)
      fail($sformatf("far ahead: %0d malformed words, expected 1", malformed_seen));
    if (deads.size() != 1 || deads[0].dead_ticks != DEAD_W'(2))
      fail($sformatf("far ahead: %0d dead-tick events, expected one of 2 ticks", deads.size()));
    if (scripted_out != 2) fail($sformatf("far ahead: %0d singles out, expected 2", scripted_out));
    $display("%-26s drops %0d, malformed %0d, singles out %0d", "far ahead after reload",
             drops.size(), malformed_seen, scripted_out);
    run <= 1'b0;
    run_cycles(DRAIN_CYCLES);
  endtask

  // One epoch word every 100 cycles for 3000 cycles, counting the silent cycles
  task automatic epoch_words(output int unsigned silent_cycles);
    silent_cycles = 0;
    repeat (30) begin
      tvalid <= 1'b1;
      tdata  <= epoch_now();
      @(posedge clk);
      tvalid <= 1'b0;
      repeat (99) begin
        @(posedge clk);
        if (silent) silent_cycles++;
      end
    end
  endtask

  // A link that sends only epoch words after start must go silent, and once it has accepted a
  // single its epoch words keep it awake.
  task automatic epoch_only_case();
    int unsigned silent_cycles;
    int unsigned first_silent_cycles;
    start_run();
    scripted = 1'b1;
    epoch_words(silent_cycles);
    if (!silent || silent_cycles < 1500)
      fail($sformatf("epoch words alone kept the link awake (silent in %0d cycles)", silent_cycles
           ));
    first_silent_cycles = silent_cycles;

    tvalid <= 1'b1;
    tdata  <= single_at(now - tick_t'(100));
    @(posedge clk);
    tvalid <= 1'b0;
    run_cycles(20);
    if (silent) fail("a single did not revive the link");
    epoch_words(silent_cycles);
    if (silent_cycles != 0)
      fail($sformatf("link with a bound went silent between epoch words (%0d cycles)", silent_cycles
           ));
    $display("%-26s silent in %0d of 3000 cycles, then awake", "epoch words only",
             first_silent_cycles);
    run <= 1'b0;
    run_cycles(DRAIN_CYCLES);
  endtask

  // Close the sequencer's frame as the merge, sorter and statistics unit would
  task automatic close_frame();
    close_inserted <= 1'b1;
    @(posedge clk);
    close_inserted <= 1'b0;
    close_marker   <= 1'b1;
    @(posedge clk);
    close_marker <= 1'b0;
    while (!flush) @(posedge clk);
    flush_done <= 1'b1;
    @(posedge clk);
    flush_done <= 1'b0;
    while (!frame_ready) @(posedge clk);
    frame_done <= 1'b1;
    @(posedge clk);
    frame_done <= 1'b0;
  endtask

  // Lane events of the cycle TREADY rises, with the view of the accountant. FRAME_START is 40 ticks
  // ahead and frames are 300 ticks long. A heartbeat at local time and an order drop just after it
  // lie before frame 0, so both count in frame 0 (bank 0) as range. Heartbeats stamped in frame 1
  // and past B(2) count in bank 1. The first run follows a reset of the sequencer and ends in
  // frame 1, and the second run comes without a reset.
  task automatic start_view_run(string phase);
    tick_t frame_start;
    frame_start             = now + tick_t'(40);
    shadow_set.frame_start  = frame_start;
    shadow_set.frame_length = FRAME_LEN_W'(300);
    start_scripted();
    send_words('{heartbeat_at(now, 1), single_at(now + tick_t'(2)), single_at(now + tick_t'(1)),
               heartbeat_at(frame_start + tick_t'(310), 2),
               heartbeat_at(frame_start + tick_t'(610), 4)});
    run_cycles(20);

    if (deads.size() != 3) begin
      fail($sformatf("%s: %0d dead-tick events, expected 3", phase, deads.size()));
    end else begin
      check_slot({phase, ": dead ticks before frame 0"}, deads[0].dead_slot,
                 '{range: 1'b1, bank: 1'b0});
      check_slot({phase, ": dead ticks in frame 1"}, deads[1].dead_slot,
                 '{range: 1'b0, bank: 1'b1});
      check_slot({phase, ": dead ticks past B(2)"}, deads[2].dead_slot,
                 '{range: 1'b1, bank: 1'b1});
    end
    if (drops.size() != 1) begin
      fail($sformatf("%s: %0d drops, expected 1", phase, drops.size()));
    end else begin
      if (drops[0].drop_outcome != CNT_ORDER) fail({phase, ": drop not counted as order"});
      check_slot({phase, ": order drop before frame 0"}, drops[0].drop_slot,
                 '{range: 1'b1, bank: 1'b0});
    end
    $display("%-26s dead events %0d, drops %0d", phase, deads.size(), drops.size());

    // Close frame 0 and stop in frame 1
    run_cycles(30);
    close_frame();
    while (tick_t'(now - frame_start) < tick_t'(320)) @(posedge clk);
    stop_now(1'b1);
    close_frame();
    run_cycles(10);
  endtask

  task automatic start_view_case();
    view_from_sequencer = 1'b1;
    start_view_run("first view after reset");
    start_view_run("first view of a second run");
    view_from_sequencer = 1'b0;
  endtask

  initial begin
    longint unsigned taken_at_stop;

    // A view of a run for the random phases
    view <= view_of(
        0, NOW_START, NOW_START + tick_t'(1_000_000), NOW_START + tick_t'(2_000_000), 1'b0
    );

    // Words offered in reset and while stopped are never taken
    valid_percent = 100;
    run_cycles(20);
    rst_n <= 1'b1;
    run_cycles(100);
    if (taken != 0) fail("words taken outside a run");

    // A run with the link disabled, then enabled
    start_run();
    enable <= 1'b0;
    run_cycles(60);
    if (taken != 0) fail("words taken while the link is disabled");
    enable <= 1'b1;
    valid_percent = 40;
    ready_percent = 90;
    run_cycles(3000);
    drain("run");

    // The link disabled and enabled in mid-traffic
    valid_percent = 40;
    ready_percent = 90;
    repeat (6) begin
      run_cycles($urandom_range(300, 50));
      enable <= !enable;
    end
    enable <= 1'b1;
    drain("link enable toggled");

    // Stop with words still offered, then a second run
    valid_percent = 60;
    ready_percent = 80;
    run_cycles(1000);
    run <= 1'b0;
    drain("stop");
    taken_at_stop = taken;
    valid_percent = 100;
    run_cycles(50);
    valid_percent = 0;
    run_cycles(10);
    if (taken != taken_at_stop) fail("words taken after the stop");
    start_run();
    valid_percent = 50;
    ready_percent = 95;
    run_cycles(2000);
    drain("second run");

    if (taken == 0 || seen != taken) fail($sformatf("%0d singles taken, %0d out", taken, seen));
    if (stall_cycles != 0)
      fail($sformatf("%0d closed port cycles with no held drop", stall_cycles));

    // Scripted cases
    run <= 1'b0;
    run_cycles(DRAIN_CYCLES);
    stop_cut_case();
    refile_case();
    refile_cleared_case();
    held_order_case();
    held_overflow_case();
    far_ahead_case();
    busy_link_case();
    epoch_only_case();
    start_view_case();
    if (errors == 0) $display("PASS ingress");
    else $display("FAIL ingress %0d errors", errors);
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on BLKSEQ
