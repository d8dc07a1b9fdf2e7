// Formal harness of the watermark merge at four links
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
module formal_cbd_merge
  import cbd_pkg::*;
  import cbd_merge_pkg::*;
#(
    parameter int NUM_LINKS = 4
) (
    input logic                         i_clk,
    input logic        [ NUM_LINKS-1:0] i_item_valid,
    input link_item_t  [ NUM_LINKS-1:0] i_item,
    input logic        [ NUM_LINKS-1:0] i_silent,
    input tick_t                        i_frame_start,
    input tick_t                        i_now_start,
    input logic        [LATENESS_W-1:0] i_lateness,
    input logic                         i_stopping,
    input tick_t                        i_stop_time,
    input frame_view_t                  i_view,
    input logic                         i_armed,
    input tick_t                        i_apply_time,
    input logic                         i_arm_req,
    input logic                         i_out_ready
);

  // The one single the solver may mark, on link 0
  localparam logic [CRYSTAL_W-1:0] MARK = '1;
  localparam int COUNT_W = 6;
  localparam int WINDOW_W = KEY_TIME_W - 2;

  // Once o_wmark has passed a single that its leaf has taken, its late event leaves within
  // RELEASE_BOUND cycles (the leaf latency of 12 plus six, as in the testbench). The root
  // decides OUT_LATENCY cycles before the event, so the check sits at the decision.
  localparam int OUT_LATENCY = 3;
`ifndef RELEASE_BOUND_CYCLES
  `define RELEASE_BOUND_CYCLES 18
`endif
  localparam int RELEASE_BOUND = `RELEASE_BOUND_CYCLES;

  // Every compare in the merge is modular, so shifting all times by whole ticks changes
  // nothing. We pin FRAME_START just below the wrap and let every other time move freely in a
  // window around it, so the window spans the wrap.
  localparam tick_t FRAME_START = tick_t'(-8);

  // Reset in the first cycle and start in the second
  logic [3:0] step_r = '0;
  logic       rst_n;
  logic       start;
  logic       run;

  always @(posedge i_clk) begin
    if (step_r != 4'hF) step_r <= step_r + 1'b1;
  end

  assign rst_n = step_r != '0;
  assign start = step_r == 4'd1;
  assign run   = step_r >= 4'd2;

  // Local time counts ticks from a free start
  tick_t now_r;
  tick_t now;

  assign now = step_r == '0 ? i_now_start : now_r;

  always @(posedge i_clk) now_r <= now + 1'b1;

  // Settings, the view and APPLY_TIME hold still, each at a free value in the window
  time_t       start_units;
  tick_t       lateness_q;
  tick_t       stop_time_q;
  frame_view_t view_q;
  tick_t       apply_time_q;

  assign start_units = {FRAME_START, SUBTICK_W'(0)};

  function automatic logic near_start(time_t value);
    time_t offset;
    offset = value - start_units;
    return offset[TIME_W-1:WINDOW_W] == '0 || offset[TIME_W-1:WINDOW_W] == '1;
  endfunction

  always @(posedge i_clk) begin
    lateness_q   <= tick_t'(i_lateness);
    stop_time_q  <= i_stop_time;
    view_q       <= i_view;
    apply_time_q <= i_apply_time;
    assume (i_frame_start == FRAME_START);
`ifdef RELEASE_TASK
    // Only the start of local time lies in the window here. Kept there for the whole depth, it
    // would keep the hold point, and so W, low in the window.
    if (step_r == '0) assume (near_start({now, SUBTICK_W'(0)}));
`else
    assume (near_start({now, SUBTICK_W'(0)}));
`endif
    assume (near_start({i_stop_time, SUBTICK_W'(0)}));
    assume (near_start({i_apply_time, SUBTICK_W'(0)}));
    assume (near_start({i_view.mid, SUBTICK_W'(0)}));
`ifndef RELEASE_TASK
    assume (near_start({i_view.release_limit, SUBTICK_W'(0)}));
`endif
    if (step_r != '0) begin
      assume (tick_t'(i_lateness) == lateness_q);
      assume (i_stop_time == stop_time_q);
      assume (i_view == view_q);
      assume (i_apply_time == apply_time_q);
    end
  end

`ifdef ORDER_TASK
  always @(posedge i_clk) assume (i_out_ready);
`endif

  // Quiet surroundings for the release bound: nothing held, no marker, no silent link
`ifdef RELEASE_TASK
  time_t limit_offset;

  assign limit_offset = {i_view.release_limit, SUBTICK_W'(0)} - start_units;

  always @(posedge i_clk) begin
    assume (i_out_ready);
    assume (!i_armed);
    assume (!i_arm_req);
    assume (!i_stopping);
    assume (i_silent == '0);
    assume (i_view.running && i_view.closing);
    assume (limit_offset[TIME_W-1:TIME_W-2] == '0 && limit_offset[TIME_W-3:WINDOW_W] != '0);
  end
`endif

  // DUT
  logic          [NUM_LINKS-1:0] item_ready;
  logic                          apply_inserted;
  logic                          close_inserted;
  logic                          out_valid;
  stream_item_t                  out;
  time_t                         wmark;
  stream_event_t                 merge_event;

  cbd_merge #(
      .NUM_LINKS(NUM_LINKS)
  ) u_merge (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_frame_start   (i_frame_start),
      .i_item_valid    (i_item_valid),
      .o_item_ready    (item_ready),
      .i_item          (i_item),
      .i_silent        (i_silent),
      .i_now           (now),
      .i_lateness      (i_lateness),
      .i_stopping      (i_stopping),
      .i_stop_time     (i_stop_time),
      .i_view          (i_view),
      .i_armed         (i_armed),
      .i_apply_time    (i_apply_time),
      .i_arm_req       (i_arm_req),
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

  // Link contract: each link's words in time order, within 2^WINDOW_W units of FRAME_START (a
  // quarter of the clamp distance), and nothing offered by a silent link
  time_t                 last_time_r         [NUM_LINKS];
  logic  [NUM_LINKS-1:0] has_word_r = '0;
  logic  [  COUNT_W-1:0] taken_r             [NUM_LINKS];
  logic                  mark_taken_r = 1'b0;
  time_t                 mark_time_r;
  logic  [  COUNT_W-1:0] mark_index_r;

  initial begin
    for (int link = 0; link < NUM_LINKS; link++) taken_r[link] = '0;
  end

`ifdef MARK_TASK
  // In the mark task any link may offer the marked single, one link at a time
  logic [NUM_LINKS-1:0] marked_offer;

  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      marked_offer[link] = i_item_valid[link] && i_item[link].is_single &&
          i_item[link].single.crystal == MARK;
    end
  end

  always @(posedge i_clk) begin
    assume ((marked_offer & (marked_offer - 1'b1)) == '0);
    if (marked_offer != '0) assume (!mark_taken_r);
  end
`endif

  always @(posedge i_clk) begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      time_t stamp;
      logic  marked;
      stamp  = single_time(i_item[link].single);
      marked = i_item[link].is_single && i_item[link].single.crystal == MARK;

      if (i_item_valid[link]) begin
        assume (near_start(stamp));
        if (has_word_r[link]) assume (!time_before(stamp, last_time_r[link]));
`ifndef MARK_TASK
        if (marked) assume (link == 0 && !mark_taken_r);
`endif
      end
      assume (!(i_silent[link] && i_item_valid[link]));

      if (run && i_item_valid[link] && item_ready[link]) begin
        last_time_r[link] <= stamp;
        has_word_r[link]  <= 1'b1;
        if (i_item[link].is_single) taken_r[link] <= taken_r[link] + 1'b1;
        if (marked) begin
          mark_taken_r <= 1'b1;
          mark_time_r  <= stamp;
          mark_index_r <= taken_r[link];
        end
      end
    end
  end

  // What leaves the merge, at the ports and at the root's decision
  merge_item_t                head;
  stream_item_t               emit_item;
  logic                       emit;
  logic                       late_event;
  logic                       out_fire;
  logic                       single_out;
  logic                       single_decided;
  time_t                      out_time;
  time_t                      decided_time;
  logic         [ LINK_W-1:0] decided_link;
  logic         [ LINK_W-1:0] head_link;
  logic         [ LINK_W-1:0] out_link;
  logic         [ LINK_W-1:0] event_link;
  logic         [COUNT_W-1:0] resolved_r            [NUM_LINKS];
  logic         [COUNT_W-1:0] decided_r             [NUM_LINKS];
  logic         [        1:0] mark_released_r = '0;
  logic                       released_any_r = 1'b0;
  time_t                      last_out_time_r;
  logic         [ LINK_W-1:0] last_out_link_r;
  logic                       decided_any_r = 1'b0;
  time_t                      last_decided_time_r;
  logic         [ LINK_W-1:0] last_decided_link_r;
  logic                       out_seen_r = 1'b0;
  time_t                      last_out_wmark_r;
  logic                       wmark_seen_r = 1'b0;
  time_t                      wmark_q;

  assign head           = u_merge.u_root.head;
  assign emit           = u_merge.u_root.emit;
  assign emit_item      = u_merge.u_root.emit_item;
  assign late_event     = u_merge.u_root.late_event;
  assign out_fire       = out_valid && i_out_ready;
  assign single_out     = out_fire && out.kind == ITEM_SINGLE;
  assign single_decided = emit && emit_item.kind == ITEM_SINGLE;
  assign out_time       = single_time(out.single);
  assign decided_time   = single_time(emit_item.single);
  assign decided_link   = single_module(emit_item.single);
  assign head_link      = single_module(head.single);
  assign out_link       = single_module(out.single);
  assign event_link     = merge_event[$bits(fslot_t)+:LINK_W];

  initial begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      resolved_r[link] = '0;
      decided_r[link]  = '0;
    end
  end

  always @(posedge i_clk) begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      resolved_r[link] <= resolved_r[link]
          + COUNT_W'(run && single_out && out_link == LINK_W'(link))
          + COUNT_W'(run && merge_event.valid && event_link == LINK_W'(link));
      decided_r[link] <= decided_r[link]
          + COUNT_W'(run && single_decided && decided_link == LINK_W'(link))
          + COUNT_W'(run && late_event && head_link == LINK_W'(link));
    end
    if (run && single_out) begin
      released_any_r  <= 1'b1;
      last_out_time_r <= out_time;
      last_out_link_r <= out_link;
      if (out.single.crystal == MARK && out_link == '0) mark_released_r <= mark_released_r + 1'b1;
    end
    if (run && single_decided) begin
      decided_any_r       <= 1'b1;
      last_decided_time_r <= decided_time;
      last_decided_link_r <= decided_link;
    end
    if (run && out_fire) begin
      out_seen_r       <= 1'b1;
      last_out_wmark_r <= out.wmark;
    end
    wmark_q      <= wmark;
    wmark_seen_r <= run;
  end

  function automatic logic key_less(time_t time_a, logic [LINK_W-1:0] link_a, time_t time_b,
                                    logic [LINK_W-1:0] link_b);
    return time_before(time_a, time_b) || (time_a == time_b && link_a < link_b);
  endfunction

`ifdef ORDER_TASK
  // Window lemmas. W, every leaf offer and every queued bound or single stay within
  // 2^(KEY_TIME_W-1) units above FRAME_START here, which keeps the key compares exact. smtbmc
  // assumes each lemma once it has checked it, so later steps reason locally.
  function automatic logic in_window(time_t value);
    time_t offset;
    offset = value - start_units;
    return offset[TIME_W-1:KEY_TIME_W-1] == '0;
  endfunction

  function automatic logic item_in_window(merge_item_t item);
    return item.kind == MERGE_LATE || (in_window(single_time(item.single)) &&
                                       item.key_time == single_time(item.single) [KEY_TIME_W-1:0]);
  endfunction

  always @(posedge i_clk) begin
    if (run) begin
      assert (in_window(wmark));
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (u_merge.stream_valid[NUM_LINKS-1+link]) begin
          assert (item_in_window(u_merge.stream_item[NUM_LINKS-1+link]));
        end
      end
      if (u_merge.u_root.in_valid) assert (item_in_window(u_merge.u_root.in_item));
      if (u_merge.u_root.u_in.count_r == 2'd2) begin
        assert (item_in_window(merge_item_t'(u_merge.u_root.u_in.entries_r[0])));
        assert (item_in_window(merge_item_t'(u_merge.u_root.u_in.entries_r[1])));
      end
      if (u_merge.u_root.stage1_valid_r) assert (item_in_window(u_merge.u_root.stage1_item_r));
      if (u_merge.u_root.stage2_valid_r) assert (item_in_window(u_merge.u_root.stage2_item_r));
      if (u_merge.u_root.decide_count_r != '0) begin
        assert (item_in_window(u_merge.u_root.decide_item_r[0]));
      end
      if (u_merge.u_root.decide_count_r == 2'd2) begin
        assert (item_in_window(u_merge.u_root.decide_item_r[1]));
      end
    end
  end

  for (genvar node = 0; node < NUM_LINKS - 1; node++) begin : g_node_lemma
    for (genvar side = 0; side < 2; side++) begin : g_side
      always @(posedge i_clk) begin
        if (run && u_merge.g_node[node].u_node.count_r[side] != '0) begin
          assert (item_in_window(u_merge.g_node[node].u_node.g_queue[side].entry_r[0]));
        end
        if (run && u_merge.g_node[node].u_node.count_r[side] == 2'd2) begin
          assert (item_in_window(u_merge.g_node[node].u_node.g_queue[side].entry_r[1]));
        end
      end
    end
  end

  // Singles leave in key order, each with W at or after its time, and W never decreases
  always @(posedge i_clk) begin
    if (run) begin
      if (single_decided && decided_any_r) begin
        assert (!key_less(decided_time, decided_link, last_decided_time_r, last_decided_link_r));
      end
      if (single_out && released_any_r) begin
        assert (!key_less(out_time, out_link, last_out_time_r, last_out_link_r));
      end
      if (single_out) assert (!time_before(out.wmark, out_time));
      if (out_fire && out_seen_r) assert (!time_before(out.wmark, last_out_wmark_r));
      if (wmark_seen_r) assert (!time_before(wmark, wmark_q));
    end
  end
`endif

`ifdef COUNT_TASK
  // Nothing made up or duplicated, and the marked single leaves at most once
  always @(posedge i_clk) begin
    if (run) begin
      for (int link = 0; link < NUM_LINKS; link++) assert (resolved_r[link] <= taken_r[link]);
      assert (mark_released_r <= 2'd1);
      if (mark_released_r != '0) assert (mark_taken_r);
    end
  end
`endif

`ifdef MARK_TASK
  // The marked single, by induction: once taken it sits in exactly one place of the merge until
  // it leaves as a release or a late event, and it leaves once. Late events carry no crystal, so
  // we follow the marked single into the event register ourselves.
  function automatic logic marked_merge(merge_item_t item);
    return item.kind inside {MERGE_SINGLE, MERGE_LATE} && item.single.crystal == MARK;
  endfunction

  function automatic logic marked_link(link_item_t item);
    return item.is_single && item.single.crystal == MARK;
  endfunction

  function automatic logic marked_stream(stream_item_t item);
    return item.kind == ITEM_SINGLE && item.single.crystal == MARK;
  endfunction

  logic       mark_event_r;
  logic [6:0] mark_places;
  logic       mark_event_out;
  logic       mark_released;
  logic       mark_shadow_ok;
  logic [1:0] mark_outs_r = '0;

  always @(posedge i_clk) begin
    if (!rst_n || start) begin
      mark_event_r <= 1'b0;
    end else begin
      mark_event_r <= u_merge.u_root.post2_late_r &&
          u_merge.u_root.post2_item_r.single.crystal == MARK;
    end
  end

  assign mark_event_out = merge_event.valid && mark_event_r;
  assign mark_released  = single_out && out.single.crystal == MARK;

  always @(posedge i_clk) begin
    if (run && (mark_released || mark_event_out) && mark_outs_r != 2'd3) begin
      mark_outs_r <= mark_outs_r + 2'd1;
    end
  end

  always_comb begin
    logic [1:0] leaf_offset;
    logic       in_offset;
    logic [1:0] out_offset;

    mark_places = '0;

    // Leaf queues. Only link 0 takes the mark, but an induction step may start with it anywhere.
    for (int entry = 0; entry < 4; entry++) begin
      leaf_offset = 2'(entry) - u_merge.g_leaf[0].u_leaf.head_ptr_r[1:0];
      mark_places += 7'({1'b0, leaf_offset} < u_merge.g_leaf[0].u_leaf.count &&
                        marked_link(u_merge.g_leaf[0].u_leaf.entry_r[entry]));
      leaf_offset = 2'(entry) - u_merge.g_leaf[1].u_leaf.head_ptr_r[1:0];
      mark_places += 7'({1'b0, leaf_offset} < u_merge.g_leaf[1].u_leaf.count &&
                        marked_link(u_merge.g_leaf[1].u_leaf.entry_r[entry]));
      leaf_offset = 2'(entry) - u_merge.g_leaf[2].u_leaf.head_ptr_r[1:0];
      mark_places += 7'({1'b0, leaf_offset} < u_merge.g_leaf[2].u_leaf.count &&
                        marked_link(u_merge.g_leaf[2].u_leaf.entry_r[entry]));
      leaf_offset = 2'(entry) - u_merge.g_leaf[3].u_leaf.head_ptr_r[1:0];
      mark_places += 7'({1'b0, leaf_offset} < u_merge.g_leaf[3].u_leaf.count &&
                        marked_link(u_merge.g_leaf[3].u_leaf.entry_r[entry]));
    end

    // Node queues
    for (int entry = 0; entry < 2; entry++) begin
      mark_places += 7'(u_merge.g_node[0].u_node.count_r[0] > 2'(entry) &&
                        marked_merge(u_merge.g_node[0].u_node.g_queue[0].entry_r[entry]));
      mark_places += 7'(u_merge.g_node[0].u_node.count_r[1] > 2'(entry) &&
                        marked_merge(u_merge.g_node[0].u_node.g_queue[1].entry_r[entry]));
      mark_places += 7'(u_merge.g_node[1].u_node.count_r[0] > 2'(entry) &&
                        marked_merge(u_merge.g_node[1].u_node.g_queue[0].entry_r[entry]));
      mark_places += 7'(u_merge.g_node[1].u_node.count_r[1] > 2'(entry) &&
                        marked_merge(u_merge.g_node[1].u_node.g_queue[1].entry_r[entry]));
      mark_places += 7'(u_merge.g_node[2].u_node.count_r[0] > 2'(entry) &&
                        marked_merge(u_merge.g_node[2].u_node.g_queue[0].entry_r[entry]));
      mark_places += 7'(u_merge.g_node[2].u_node.count_r[1] > 2'(entry) &&
                        marked_merge(u_merge.g_node[2].u_node.g_queue[1].entry_r[entry]));
    end

    // Root input queue, compare stages and decision queue
    for (int entry = 0; entry < 2; entry++) begin
      in_offset = 1'(entry) - u_merge.u_root.u_in.rd_ptr_r;
      mark_places += 7'({1'b0, in_offset} < u_merge.u_root.u_in.count_r &&
                        marked_merge(u_merge.u_root.u_in.entries_r[entry]));
      mark_places += 7'(u_merge.u_root.decide_count_r > 2'(entry) &&
                        marked_merge(u_merge.u_root.decide_item_r[entry]));
    end
    mark_places += 7'(u_merge.u_root.stage1_valid_r && marked_merge(u_merge.u_root.stage1_item_r));
    mark_places += 7'(u_merge.u_root.stage2_valid_r && marked_merge(u_merge.u_root.stage2_item_r));

    // Decided, as a release or a late event
    mark_places += 7'((u_merge.u_root.post1_emit_r && marked_stream(u_merge.u_root.post1_item_r)) ||
                      (u_merge.u_root.post1_late_r &&
                       u_merge.u_root.post1_item_r.single.crystal == MARK));
    mark_places += 7'((u_merge.u_root.post2_emit_r && marked_stream(u_merge.u_root.post2_item_r)) ||
                      (u_merge.u_root.post2_late_r &&
                       u_merge.u_root.post2_item_r.single.crystal == MARK));
    for (int entry = 0; entry < 4; entry++) begin
      out_offset = 2'(entry) - u_merge.u_root.u_out.rd_ptr_r;
      mark_places += 7'({1'b0, out_offset} < u_merge.u_root.u_out.count_r &&
                        marked_stream(u_merge.u_root.u_out.entries_r[entry]));
    end
    mark_places += 7'(mark_event_r);
  end

  assign mark_shadow_ok = !mark_event_r || u_merge.u_root.event_r.valid;

  always_comb begin
    if (step_r >= 4'd2) begin
      a_mark : assert ({5'd0, mark_outs_r} + mark_places == {6'd0, mark_taken_r});
      a_mark_shadow : assert (mark_shadow_ok);
    end else begin
      a_mark_idle : assert (!mark_taken_r && mark_outs_r == '0);
    end
  end

  // The marked single does leave both ways
  always @(posedge i_clk) begin
    if (run) begin
      c_mark_released : cover (mark_released);
      c_mark_late : cover (mark_event_out);
    end
  end
`endif

`ifdef RELEASE_TASK
  // Once the published W is past the marked single, and its leaf has it, the root decides on
  // it by cycle RELEASE_BOUND - OUT_LATENCY.
  logic               passed;
  logic [COUNT_W-1:0] passed_cycles_r = '0;
  logic               mark_ahead_r = 1'b0;

  assign passed = mark_taken_r && time_before(mark_time_r, wmark);

  always @(posedge i_clk) begin
    if (!run || !passed) begin
      passed_cycles_r <= '0;
    end else if (passed_cycles_r != '1) begin
      passed_cycles_r <= passed_cycles_r + 1'b1;
    end
  end

  always @(posedge i_clk) begin
    if (run && i_item_valid[0] && item_ready[0] && i_item[0].is_single &&
        i_item[0].single.crystal == MARK) begin
      mark_ahead_r <= !time_before(single_time(i_item[0].single), wmark);
    end
  end

`ifndef RELEASE_AHEAD
  always @(posedge i_clk) begin
    if (run && passed_cycles_r >= COUNT_W'(RELEASE_BOUND - OUT_LATENCY + 1)) begin
      a_release_bound : assert (decided_r[0] > mark_index_r);
    end
  end
`else
  // W moves only to the head of the tree, so it cannot pass a single taken at or ahead of it
  // before the root has decided on that single. We check this stronger rule in the cycle W
  // passes, since the bound itself would first be checked near step 30.
  always @(posedge i_clk) begin
    if (run && passed && mark_ahead_r) begin
      a_decided_before_passed : assert (decided_r[0] > mark_index_r);
    end
  end
`endif

  // Both checks are reached within the depth
  always @(posedge i_clk) begin
    if (run) begin
      c_bound_behind :
      cover (passed_cycles_r >= COUNT_W'(RELEASE_BOUND - OUT_LATENCY + 1) && !mark_ahead_r);
      c_passed_ahead : cover (passed && mark_ahead_r);
    end
  end
`endif

endmodule
