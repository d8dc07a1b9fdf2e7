// Random legal runs through the conservation wrappers, with their checks bound in as assertions
module tb_cbd_conservation;
  import cbd_pkg::*;

  parameter bit IN_ORDER = 1'b1;

  localparam int NUM_LINKS = 4;
  localparam int OFFSET_W = 18;
  localparam int STEP_W = 11;
  localparam int CHAIN_WORDS = 100;
  localparam int STAGE_ITEMS = 40;
  localparam int RUNS = 120;
  localparam int RUN_CYCLES = 900;
  localparam int TAIL_CYCLES = 300;
  localparam int LATE_TAIL_CYCLES = 1100;
  localparam int RESET_CYCLES = 3;

  // A longer run draws another stream, in which the ingress stage meets other drop orders
  int   run_cycles = RUN_CYCLES;
  int   tail_cycles = TAIL_CYCLES;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Draws
  // The late tail draws from its own generator, so that every run sees the stimulus it had before
  // the tail grew. The tail grew because W stays behind local time, and local time must pass the
  // far heartbeats before the wrappers can drain.
  logic        late_draws = 1'b0;
  logic [31:0] late_state = 32'd1;

  function automatic logic [31:0] draw32();
    if (!late_draws) return $urandom();
    late_state = late_state * 32'd1664525 + 32'd1013904223;
    return late_state;
  endfunction

  function automatic logic [63:0] draw64();
    return {draw32(), draw32()};
  endfunction

  function automatic int draw_below(int limit);
    if (late_draws) return int'(draw32() % 32'(limit));
    return int'($urandom_range(limit - 1, 0));
  endfunction

  function automatic logic chance(int percent);
    return draw_below(100) < percent;
  endfunction

  // Local time near a 40-bit epoch edge or the 56-bit wrap now and then
  function automatic tick_t draw_now();
    tick_t now;
    now = tick_t'(draw64());
    case (draw_below(
        4
    ))
      0:
      now = {now[TICK_W-1:LINK_TIME_W-SUBTICK_W], {(LINK_TIME_W - SUBTICK_W) {1'b0}}} -
          tick_t'(draw_below(400));
      1: now = -tick_t'(draw_below(400));
      default: ;
    endcase
    return now;
  endfunction

  // Frame 0 starts before local time, or now and then just after it, so that early singles are stale
  function automatic tick_t draw_frame_start(tick_t now);
    if (chance(25)) return now + tick_t'(draw_below(500));
    return now + tick_t'(64) - tick_t'(draw_below(1600));
  endfunction

  function automatic logic [OFFSET_W-1:0] draw_offset(int spread);
    if (chance(30)) return OFFSET_W'(draw_below(64)) - OFFSET_W'(32);
    return OFFSET_W'(draw_below(2 * spread) - spread);
  endfunction

  //--------------------------------------------------------------------------------------------
  // Chain
  logic                                         c_start_go;
  logic                                         c_view_go;
  logic       [           1:0]                  c_close_lag;
  logic       [ NUM_LINKS-1:0]                  c_word_valid;
  word_kind_e [ NUM_LINKS-1:0]                  c_word_kind;
  logic       [ NUM_LINKS-1:0][   OFFSET_W-1:0] c_word_offset;
  logic       [ NUM_LINKS-1:0][           61:0] c_word_payload;
  logic       [ NUM_LINKS-1:0]                  c_enable;
  tick_t                                        c_now_init;
  acq_set_t                                     c_set;
  logic       [ NUM_LINKS-1:0][  NUM_LINKS-1:0] c_accept;
  logic       [  SILENT_W-1:0]                  c_silent_timeout;
  logic       [LATENESS_W-1:0]                  c_lateness;
  logic       [           3:0][FRAME_LEN_W-1:0] c_length;

  formal_cbd_conservation #(
      .NUM_LINKS   (NUM_LINKS),
      .WINDOW_DEPTH(4),
      .DELAY_DEPTH (8),
      .IN_ORDER    (IN_ORDER),
      .WORDS_MAX   (CHAIN_WORDS),
      .OFFSET_W    (OFFSET_W)
  ) u_chain (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start_go      (c_start_go),
      .i_view_go       (c_view_go),
      .i_close_lag     (c_close_lag),
      .i_word_valid    (c_word_valid),
      .i_word_kind     (c_word_kind),
      .i_word_offset   (c_word_offset),
      .i_word_payload  (c_word_payload),
      .i_enable        (c_enable),
      .i_now_init      (c_now_init),
      .i_set           (c_set),
      .i_accept        (c_accept),
      .i_silent_timeout(c_silent_timeout),
      .i_lateness      (c_lateness),
      .i_length        (c_length)
  );

  //--------------------------------------------------------------------------------------------
  // Sorter stage
  logic                                      s_start_go;
  logic                                      s_item_go;
  item_kind_e                                s_item_kind;
  logic       [   STEP_W-1:0]                s_time_step;
  logic       [   STEP_W-1:0]                s_wmark_step;
  logic       [          1:0]                s_module;
  logic       [ ENERGY_W-1:0]                s_energy;
  logic                                      s_pileup;
  logic       [CRYSTAL_W-1:0]                s_crystal;
  fslot_t                                    s_slot;
  acq_set_t                                  s_set;
  logic       [NUM_LINKS-1:0][NUM_LINKS-1:0] s_accept;

  formal_cbd_conservation_sorter #(
      .NUM_LINKS   (NUM_LINKS),
      .WINDOW_DEPTH(4),
      .DELAY_DEPTH (8),
      .SINGLES_MAX (STAGE_ITEMS),
      .STEP_W      (STEP_W)
  ) u_sorter_stage (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_start_go  (s_start_go),
      .i_item_go   (s_item_go),
      .i_item_kind (s_item_kind),
      .i_time_step (s_time_step),
      .i_wmark_step(s_wmark_step),
      .i_module    (s_module),
      .i_energy    (s_energy),
      .i_pileup    (s_pileup),
      .i_crystal   (s_crystal),
      .i_slot      (s_slot),
      .i_set       (s_set),
      .i_accept    (s_accept)
  );

  //--------------------------------------------------------------------------------------------
  // Merge stage
  logic                                    m_start_go;
  logic                                    m_view_go;
  logic  [           1:0]                  m_close_lag;
  logic                                    m_marker_go;
  logic                                    m_out_ready;
  logic  [ NUM_LINKS-1:0]                  m_item_go;
  logic  [ NUM_LINKS-1:0]                  m_item_bound;
  logic  [ NUM_LINKS-1:0][   OFFSET_W-1:0] m_item_offset;
  logic  [ NUM_LINKS-1:0]                  m_silent_go;
  tick_t                                   m_now_init;
  tick_t                                   m_frame_start;
  logic  [LATENESS_W-1:0]                  m_lateness;
  logic  [           3:0][FRAME_LEN_W-1:0] m_length;

  formal_cbd_conservation_merge #(
      .NUM_LINKS(NUM_LINKS),
      .ITEMS_MAX(STAGE_ITEMS),
      .OFFSET_W (OFFSET_W)
  ) u_merge_stage (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start_go   (m_start_go),
      .i_view_go    (m_view_go),
      .i_close_lag  (m_close_lag),
      .i_marker_go  (m_marker_go),
      .i_out_ready  (m_out_ready),
      .i_item_go    (m_item_go),
      .i_item_bound (m_item_bound),
      .i_item_offset(m_item_offset),
      .i_silent_go  (m_silent_go),
      .i_now_init   (m_now_init),
      .i_frame_start(m_frame_start),
      .i_lateness   (m_lateness),
      .i_length     (m_length)
  );

  //--------------------------------------------------------------------------------------------
  // Ingress stage
  logic                                       g_start_go;
  logic                                       g_view_go;
  logic       [         1:0]                  g_close_lag;
  logic                                       g_close_go;
  logic                                       g_marker_go;
  logic                                       g_item_ready;
  logic                                       g_word_valid;
  word_kind_e                                 g_word_kind;
  logic       [OFFSET_W-1:0]                  g_word_offset;
  logic       [        61:0]                  g_word_payload;
  logic                                       g_enable;
  tick_t                                      g_now_init;
  tick_t                                      g_frame_start;
  logic       [SILENT_W-1:0]                  g_silent_timeout;
  logic       [         3:0][FRAME_LEN_W-1:0] g_length;

  formal_cbd_conservation_ingress #(
      .IN_ORDER (IN_ORDER),
      .WORDS_MAX(STAGE_ITEMS),
      .OFFSET_W (OFFSET_W)
  ) u_ingress_stage (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start_go      (g_start_go),
      .i_view_go       (g_view_go),
      .i_close_lag     (g_close_lag),
      .i_close_go      (g_close_go),
      .i_marker_go     (g_marker_go),
      .i_item_ready    (g_item_ready),
      .i_word_valid    (g_word_valid),
      .i_word_kind     (g_word_kind),
      .i_word_offset   (g_word_offset),
      .i_word_payload  (g_word_payload),
      .i_enable        (g_enable),
      .i_now_init      (g_now_init),
      .i_frame_start   (g_frame_start),
      .i_silent_timeout(g_silent_timeout),
      .i_length        (g_length)
  );

  //--------------------------------------------------------------------------------------------
  // Settings of one run, changed only in reset
  task automatic draw_settings(int number);
    c_now_init = draw_now();
    c_set = acq_set_t'(draw64());
    c_set.energy_low = ENERGY_W'(draw_below(300));
    c_set.energy_high = c_set.energy_low + ENERGY_W'(draw_below(724));
    c_set.pileup_reject = chance(50);
    c_set.window = WINDOW_W'(draw_below(int'(WINDOW_MAX) + 1));
    c_set.delay = DELAY_W'(draw_below(int'(DELAY_MAX) + 1));
    c_set.policy = policy_e'(draw_below(3));
    c_set.frame_start = draw_frame_start(c_now_init);
    for (int f = 0; f < 4; f++) c_length[f] = FRAME_LEN_W'(512 + draw_below(1500));
    for (int row = 0; row < NUM_LINKS; row++) c_accept[row] = NUM_LINKS'(draw32());
    for (int link = 0; link < NUM_LINKS; link++) c_enable[link] = draw_below(8) != 0;
    c_silent_timeout = SILENT_W'(SILENT_TIMEOUT_MIN + draw_below(64));
    c_lateness = LATENESS_W'(chance(80) ? draw_below(100) : draw_below(2000));

    // A jump run puts B(1) just after the start of the tail, so the heartbeats of the tail carry W over
    // the close point of frame 0 in one step while its last windows are still open.
    if (number % 5 == 2) begin
      c_length[1] = FRAME_LEN_W'(512 + draw_below(300));
      c_set.frame_start = c_now_init +
          tick_t'(run_cycles - tail_cycles + RESET_CYCLES + draw_below(16)) - tick_t'(c_length[0]);
    end

    // A queue run pairs every single under all in the widest window, so arrival records fill the
    // record queue and the sorter holds the closes of the entries they name until they have left.
    if (number % 10 == 3) begin
      c_set.energy_low = '0;
      c_set.energy_high = '1;
      c_set.pileup_reject = 1'b0;
      c_set.window = WINDOW_W'(WINDOW_MAX);
      c_set.policy = POLICY_ALL;
      c_accept = '1;
    end

    s_set = acq_set_t'(draw64());
    s_set.energy_low = ENERGY_W'(draw_below(300));
    s_set.energy_high = s_set.energy_low + ENERGY_W'(draw_below(724));
    s_set.pileup_reject = chance(50);
    s_set.window = WINDOW_W'(draw_below(int'(WINDOW_MAX) + 1));
    s_set.delay = DELAY_W'(draw_below(int'(DELAY_MAX) + 1));
    s_set.policy = policy_e'(draw_below(3));
    s_set.frame_length = FRAME_LEN_W'(int'(CLOSE_DELAY >> SUBTICK_W) + 1 + draw_below(1500));
    for (int row = 0; row < NUM_LINKS; row++) s_accept[row] = NUM_LINKS'(draw32());

    m_now_init = draw_now();
    m_frame_start = draw_frame_start(m_now_init);
    for (int f = 0; f < 4; f++) m_length[f] = FRAME_LEN_W'(512 + draw_below(1500));
    m_lateness = LATENESS_W'(draw_below(200));

    g_now_init = draw_now();
    g_frame_start = draw_frame_start(g_now_init);
    for (int f = 0; f < 4; f++) g_length[f] = FRAME_LEN_W'(512 + draw_below(1500));
    g_enable = draw_below(10) != 0;
    g_silent_timeout = SILENT_W'(SILENT_TIMEOUT_MIN + draw_below(64));
  endtask

  //--------------------------------------------------------------------------------------------
  // What the runs reached
  int chain_drained;
  int sorter_drained;
  int merge_drained;
  int ingress_drained;
  int closes;
  int advances;
  int markers;
  int counted[NUM_MODULE_COUNTERS];
  int range_outcomes;
  int merge_lates;
  int ingress_drops;
  logic [3:0] run_drained;
  int heartbeats_taken[NUM_LINKS];
  int chain_words[NUM_LINKS];
  int decision_wait;
  int decision_wait_max;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        heartbeats_taken[link] = 0;
        chain_words[link] = 0;
      end
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (u_chain.take[link]) chain_words[link]++;
        if (u_chain.take[link] && u_chain.word_kind[link] == WORD_HEARTBEAT)
          heartbeats_taken[link]++;
      end
      if (u_chain.drained) run_drained[0] <= 1'b1;
      if (u_sorter_stage.drained) run_drained[1] <= 1'b1;
      if (u_merge_stage.drained) run_drained[2] <= 1'b1;
      if (u_ingress_stage.drained && u_ingress_stage.has_time_r) run_drained[3] <= 1'b1;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (u_chain.lane[link].drop_valid) begin
          counted[u_chain.lane[link].drop_outcome]++;
          if (u_chain.lane[link].drop_slot.range) range_outcomes++;
        end
      end
      if (u_chain.merge_event.valid) begin
        counted[u_chain.merge_event.counter]++;
        if (u_chain.merge_event.slot.range) range_outcomes++;
      end
      for (int port = 0; port < SORTER_EVENT_PORTS; port++) begin
        if (u_chain.sorter_events[port].valid) begin
          counted[u_chain.sorter_events[port].counter]++;
          if (port < 2 && u_chain.sorter_events[port].slot.range) range_outcomes++;
        end
      end
      if (u_chain.close_inserted) closes++;
      if (u_chain.advance) advances++;
      if (u_sorter_stage.close_out) markers++;
      if (u_merge_stage.merge_event.valid) merge_lates++;
      if (u_ingress_stage.drop_out) ingress_drops++;

      // Longest wait for outcomes after W passed every single and the links went quiet
      decision_wait = int'(u_chain.passed_age_r < u_chain.word_age_r ? u_chain.passed_age_r :
                                                                      u_chain.word_age_r);
      if (u_chain.take == '0 && u_chain.outcomes_nxt != u_chain.accepted_nxt &&
          decision_wait > decision_wait_max) begin
        decision_wait_max = decision_wait;
      end
    end
  end

  //--------------------------------------------------------------------------------------------
  // Inputs of every wrapper at rest
  task automatic idle_inputs();
    {c_start_go, c_view_go, c_close_lag, c_word_valid, c_word_offset, c_word_payload} = '0;
    for (int link = 0; link < NUM_LINKS; link++) c_word_kind[link] = WORD_SINGLE;
    {s_start_go, s_item_go, s_time_step, s_wmark_step, s_module} = '0;
    {s_energy, s_pileup, s_crystal, s_slot} = '0;
    s_item_kind = ITEM_WMARK;
    {m_start_go, m_view_go, m_close_lag, m_marker_go, m_out_ready} = '0;
    {m_item_go, m_item_bound, m_item_offset, m_silent_go} = '0;
    {g_start_go, g_view_go, g_close_lag, g_close_go, g_marker_go, g_item_ready} = '0;
    {g_word_valid, g_word_offset, g_word_payload} = '0;
    g_word_kind = WORD_SINGLE;
  endtask

  //--------------------------------------------------------------------------------------------
  // One run: traffic, then a tail that lets every wrapper drain
  task automatic run_once(int number);
    int rate[NUM_LINKS];
    int spread;
    int burst_link;
    logic [NUM_LINKS-1:0] tail_done;
    int tail_heartbeats[NUM_LINKS];
    logic tail;

    rst_n = 1'b0;
    idle_inputs();
    draw_settings(number);
    run_drained = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    for (int link = 0; link < NUM_LINKS; link++) rate[link] = 1 + draw_below(8);
    spread = 1 << (4 + draw_below(OFFSET_W - 4));
    burst_link = (number % 5 == 4) ? draw_below(NUM_LINKS) : -1;
    if (number % 10 == 3) begin
      for (int link = 0; link < NUM_LINKS; link++) rate[link] = 12;
      spread = 16;
    end

    for (int cycle = 0; cycle < run_cycles + LATE_TAIL_CYCLES; cycle++) begin
      @(negedge clk);
      late_draws = cycle >= run_cycles;
      tail = cycle >= run_cycles - tail_cycles;
      if (cycle == run_cycles - tail_cycles) begin
        tail_done = '0;
        for (int link = 0; link < NUM_LINKS; link++) tail_heartbeats[link] = heartbeats_taken[link];
      end

      // Chain: a burst run floods one link while the others stay quiet, so its FIFO overflows.
      // The tail sends each link one heartbeat far ahead, then nothing.
      c_start_go  = chance(25);
      c_view_go   = chance(25);
      c_close_lag = 2'(draw_below(4));
      for (int link = 0; link < NUM_LINKS; link++) begin
        c_word_payload[link] = 62'(draw64());
        c_word_offset[link]  = draw_offset(spread);
        if (!tail) begin
          if (burst_link >= 0) begin
            c_word_valid[link] = link == burst_link;
            c_word_kind[link]  = WORD_SINGLE;
          end else begin
            c_word_valid[link] = draw_below(16) < rate[link];
            case (draw_below(
                20
            ))
              0: c_word_kind[link] = WORD_EPOCH;
              1: c_word_kind[link] = WORD_RESERVED;
              2, 3, 4, 5: c_word_kind[link] = WORD_HEARTBEAT;
              default: c_word_kind[link] = WORD_SINGLE;
            endcase
          end
          if (chain_words[link] >= CHAIN_WORDS - 8) c_word_valid[link] = 1'b0;

          // A queue run ends each link on a heartbeat far ahead, so that W passes every window
          // while the record queue is still full
          if (number % 10 == 3 && chain_words[link] == CHAIN_WORDS - 9) begin
            c_word_kind[link]   = WORD_HEARTBEAT;
            c_word_offset[link] = {1'b0, {(OFFSET_W - 1) {1'b1}}};
          end
        end else begin
          c_word_valid[link]  = heartbeats_taken[link] == tail_heartbeats[link];
          c_word_kind[link]   = WORD_HEARTBEAT;
          c_word_offset[link] = {1'b0, {(OFFSET_W - 1) {1'b1}}};
        end
      end

      // Sorter stage: the tail sends watermarks far ahead
      s_start_go = chance(25);
      s_item_go  = tail ? cycle < run_cycles - tail_cycles + 8 : chance(60);
      case (draw_below(
          20
      ))
        0, 1: s_item_kind = ITEM_CLOSE;
        2: s_item_kind = ITEM_APPLY;
        3, 4, 5, 6, 7: s_item_kind = ITEM_WMARK;
        default: s_item_kind = ITEM_SINGLE;
      endcase
      s_time_step  = chance(50) ? STEP_W'(draw_below(64)) : STEP_W'(draw32());
      s_wmark_step = chance(70) ? '0 : STEP_W'(draw32());
      if (tail) begin
        s_item_kind  = ITEM_WMARK;
        s_wmark_step = '1;
      end
      s_module = 2'(draw32());
      s_energy = ENERGY_W'(draw32());
      s_pileup = chance(20);
      s_crystal = CRYSTAL_W'(draw32());
      s_slot = fslot_t'(2'(draw_below(4)));

      // Merge stage: the tail sends each link one bound far ahead
      m_start_go = chance(25);
      m_view_go = chance(25);
      m_close_lag = 2'(draw_below(4));
      m_marker_go = chance(25);
      m_out_ready = tail || chance(80);
      for (int link = 0; link < NUM_LINKS; link++) begin
        m_item_go[link] = tail ? !tail_done[link] : draw_below(16) < rate[link];
        m_item_bound[link] = tail || chance(30);
        m_item_offset[link] = tail ? {1'b0, {(OFFSET_W - 1) {1'b1}}} : draw_offset(spread);
        m_silent_go[link] = !tail && chance(6);
        if (tail && u_merge_stage.load[link]) tail_done[link] = 1'b1;
        if (!tail && u_merge_stage.items_r[link] >= STAGE_ITEMS - 4) m_item_go[link] = 1'b0;
      end

      // Ingress stage: the tail sends nothing and takes everything
      g_start_go = chance(25);
      g_view_go = chance(25);
      g_close_lag = 2'(draw_below(4));
      g_close_go = chance(3);
      g_marker_go = chance(25);
      g_item_ready = tail || chance(70);
      g_word_valid = !tail && chance(40);
      case (draw_below(
          20
      ))
        0: g_word_kind = WORD_EPOCH;
        1: g_word_kind = WORD_RESERVED;
        2, 3, 4, 5, 6: g_word_kind = WORD_HEARTBEAT;
        default: g_word_kind = WORD_SINGLE;
      endcase
      g_word_offset  = draw_offset(spread);
      g_word_payload = 62'(draw64());
    end

    late_draws = 1'b0;
    @(negedge clk);
    if (run_drained[0]) chain_drained++;
    if (run_drained[1]) sorter_drained++;
    if (run_drained[2]) merge_drained++;
    if (run_drained[3]) ingress_drained++;
  endtask

  //--------------------------------------------------------------------------------------------
  // Straddle run: one single of frame 0 just before B(1), and one of frame 1 just before the close
  // point, whose prompt window is still open when the close marker of frame 0 leaves. Its outcome
  // comes after the marker and counts in the other bank, which a_before_marker must allow.
  localparam int STRADDLE_LEAD = 16;
  localparam int STRADDLE_STEP = 1024;
  localparam int STRADDLE_QUIET = 300;
  localparam logic [1:0] STRADDLE_OLD_MODULE = 2'd1;
  localparam logic [1:0] STRADDLE_NEW_MODULE = 2'd2;

  logic straddle_on;
  int   straddle_markers;
  logic straddle_open_at_marker;

  always @(posedge clk) begin
    if (straddle_on && rst_n && u_sorter_stage.close_out) begin
      straddle_markers++;
      if (u_sorter_stage.in_r[STRADDLE_NEW_MODULE][1] == 1 &&
          u_sorter_stage.out_nxt[STRADDLE_NEW_MODULE][1] == 0) begin
        straddle_open_at_marker = 1'b1;
      end
    end
  end

  // Hold one item on the sorter stage inputs until the wrapper loads it. The step to a single's
  // time is taken at the negedge, after the item ahead has moved W.
  task automatic offer_sorter_item(item_kind_e kind, time_t single_time, time_t wmark_step,
                                   logic [1:0] module_id);
    @(negedge clk);
    s_item_go    = 1'b1;
    s_item_kind  = kind;
    s_time_step  = STEP_W'(single_time - u_sorter_stage.wmark_r);
    s_wmark_step = STEP_W'(wmark_step);
    s_module     = module_id;
    while (!u_sorter_stage.load) @(negedge clk);
  endtask

  task automatic advance_sorter_wmark(time_t target);
    forever begin
      @(negedge clk);
      s_item_go = 1'b0;
      if (u_sorter_stage.wmark_r + time_t'(STRADDLE_STEP + STRADDLE_LEAD) >= target) break;
      s_item_go    = 1'b1;
      s_item_kind  = ITEM_WMARK;
      s_wmark_step = STEP_W'(STRADDLE_STEP);
      while (!u_sorter_stage.load) @(negedge clk);
    end
  endtask

  task automatic run_straddle();
    time_t boundary;
    time_t close_point;

    rst_n = 1'b0;
    idle_inputs();
    s_set = '0;
    s_set.energy_high = '1;
    s_set.window = WINDOW_W'(WINDOW_MAX);
    s_set.policy = POLICY_DISCARD;
    s_set.frame_start = tick_t'(1000);
    s_set.frame_length = FRAME_LEN_W'(int'(CLOSE_DELAY >> SUBTICK_W) + 100);
    s_accept = '1;
    s_energy = ENERGY_W'(100);
    run_drained = '0;
    straddle_markers = 0;
    straddle_open_at_marker = 1'b0;
    straddle_on = 1'b1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    @(negedge clk);
    s_start_go = 1'b1;
    @(negedge clk);
    s_start_go = 1'b0;

    boundary   = {u_sorter_stage.frame_end_r, SUBTICK_W'(0)};
    advance_sorter_wmark(boundary);
    offer_sorter_item(ITEM_SINGLE, boundary - time_t'(STRADDLE_LEAD), '0, STRADDLE_OLD_MODULE);

    close_point = u_sorter_stage.close_point;
    advance_sorter_wmark(close_point);
    offer_sorter_item(ITEM_SINGLE, close_point - time_t'(STRADDLE_LEAD), time_t'(STRADDLE_LEAD),
                      STRADDLE_NEW_MODULE);
    offer_sorter_item(ITEM_CLOSE, '0, '0, '0);

    // W far past both windows, then quiet until drained
    repeat (8) offer_sorter_item(ITEM_WMARK, '0, '1, '0);
    @(negedge clk);
    s_item_go = 1'b0;
    repeat (STRADDLE_QUIET) @(negedge clk);
    straddle_on = 1'b0;

    if (straddle_markers != 1 || !straddle_open_at_marker || !run_drained[1]) begin
      $display(
          "FAIL straddle run: %0d close markers, frame 1 window open at the marker %0d, drained %0d",
          straddle_markers, straddle_open_at_marker, run_drained[1]);
    end
  endtask

  //--------------------------------------------------------------------------------------------
  string name;

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "formal_sim";
    void'($value$plusargs("run_cycles=%d", run_cycles));
    void'($value$plusargs("tail_cycles=%d", tail_cycles));
    for (int counter = 0; counter < NUM_MODULE_COUNTERS; counter++) counted[counter] = 0;
    {chain_drained, sorter_drained, merge_drained, ingress_drained} = '0;
    {closes, advances, markers, range_outcomes, merge_lates, ingress_drops} = '0;
    decision_wait_max = 0;
    straddle_on = 1'b0;

    for (int number = 0; number < RUNS; number++) begin
      run_once(number);
    end

    $display("runs %0d drained: chain %0d, sorter %0d, merge %0d, ingress %0d", RUNS,
             chain_drained, sorter_drained, merge_drained, ingress_drained);
    $display("chain: closes %0d, advances %0d, range outcomes %0d", closes, advances,
             range_outcomes);
    for (int counter = 0; counter < NUM_MODULE_COUNTERS; counter++) begin
      if (counted[counter] != 0) $display("  %-16s %0d", counter_e'(counter), counted[counter]);
    end
    $display("stages: sorter close markers %0d, merge late %0d, ingress order drops %0d", markers,
             merge_lates, ingress_drops);
    $display("chain: outcomes came up to %0d cycles after W passed the last window",
             decision_wait_max);

    run_straddle();

    // The checks only mean something if the runs reach them
    if (chain_drained < RUNS / 2 || sorter_drained < RUNS / 2 || merge_drained < RUNS / 2 ||
        ingress_drained < RUNS / 2) begin
      $display("FAIL fewer than half of the runs drained");
    end
    if (closes == 0 || advances == 0 || markers == 0) $display("FAIL no frame closed and advanced");
    if (counted[CNT_OVERFLOW] == 0) $display("FAIL no overflow drop");
    if (counted[CNT_UNPAIRED] + counted[CNT_PAIRED] == 0) $display("FAIL no close outcome");
    if (counted[CNT_ENERGY] == 0) $display("FAIL no arrival outcome");
    if (range_outcomes == 0) $display("FAIL no range outcome");
    if (!IN_ORDER && (counted[CNT_ORDER] == 0 || counted[CNT_LATE] == 0 || merge_lates == 0 ||
                      ingress_drops == 0)) begin
      $display("FAIL no order or late outcome");
    end
    $display("PASS %s", name);
    $finish;
  end

  //--------------------------------------------------------------------------------------------
  // Checks, bound into the wrappers
  bind formal_cbd_conservation cbd_conservation_sva #(
      .NUM_LINKS (NUM_LINKS),
      .NUM_FRAMES(formal_cbd_conservation_pkg::NUM_FRAMES),
      .TALLY_W   (TALLY_W)
  ) u_sva (
      .i_clk              (i_clk),
      .checks_on          (checks_on),
      .drained            (drained),
      .accepted_nxt       (accepted_nxt),
      .outcomes_nxt       (outcomes_nxt),
      .ingress_out_nxt    (ingress_out_nxt),
      .lane_drop_nxt      (lane_drop_nxt),
      .merge_out_nxt      (merge_out_nxt),
      .merge_late_nxt     (merge_late_nxt),
      .sorter_out_nxt     (sorter_out_nxt),
      .framed_nxt         (framed_nxt),
      .landed_nxt         (landed_nxt),
      .open_throughout_nxt(open_throughout_nxt),
      .lane_code_ok       (lane_code_ok),
      .merge_code_ok      (merge_code_ok),
      .arrival_code_ok    (arrival_code_ok),
      .close_code_ok      (close_code_ok),
      .skip_code_ok       (skip_code_ok),
      .close_order_ok     (close_order_ok),
      .lane_in_flush      (lane_in_flush),
      .merge_in_flush     (merge_in_flush),
      .sorter_in_flush    (sorter_in_flush),
      .lane               (lane),
      .merge_event        (merge_event),
      .sorter_events      (sorter_events)
  );

  bind formal_cbd_conservation_sorter cbd_conservation_sorter_sva #(
      .NUM_LINKS(NUM_LINKS),
      .NUM_SLOTS(NUM_SLOTS),
      .TALLY_W  (TALLY_W)
  ) u_sva (
      .i_clk          (i_clk),
      .checks_on      (checks_on),
      .drained        (drained),
      .close_out      (close_out),
      .closing_bank   (closing_bank_r),
      .codes_ok       (codes_ok),
      .marker_ok      (marker_ok),
      .in_nxt         (in_nxt),
      .out_nxt        (out_nxt),
      .before_marker_r(before_marker_r)
  );

  bind formal_cbd_conservation_merge cbd_conservation_merge_sva #(
      .NUM_LINKS (NUM_LINKS),
      .NUM_FRAMES(formal_cbd_conservation_pkg::NUM_FRAMES),
      .TALLY_W   (TALLY_W)
  ) u_sva (
      .i_clk          (i_clk),
      .checks_on      (checks_on),
      .drained        (drained),
      .release_slot_ok(release_slot_ok),
      .close_ok       (close_ok),
      .code_ok        (code_ok),
      .in_nxt         (in_nxt),
      .released_nxt   (released_nxt),
      .late_nxt       (late_nxt),
      .framed_nxt     (framed_nxt),
      .landed_nxt     (landed_nxt)
  );

  bind cbd_merge cbd_merge_order_sva #(
      .NUM_LINKS(NUM_LINKS)
  ) u_order_sva (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_item_valid(i_item_valid),
      .o_item_ready(o_item_ready),
      .i_item      (i_item),
      .o_out_valid (o_out_valid),
      .i_out_ready (i_out_ready),
      .o_out       (o_out),
      .o_wmark     (o_wmark),
      .o_event     (o_event)
  );

  bind formal_cbd_conservation_ingress cbd_conservation_ingress_sva #(
      .QUEUE_W(QUEUE_W)
  ) u_sva (
      .i_clk         (i_clk),
      .checks_on     (checks_on),
      .drained       (drained),
      .single_out    (single_out),
      .drop_out      (drop_out),
      .dead_out      (dead_out),
      .accounted_ok  (accounted_ok),
      .idle_ok       (idle_ok),
      .single_ok     (single_ok),
      .drop_ok       (drop_ok),
      .dead_ok       (dead_ok),
      .order_ok      (order_ok),
      .flush_ok      (flush_ok),
      .single_count_r(single_count_r),
      .drop_count_r  (drop_count_r),
      .dead_count_r  (dead_count_r)
  );

endmodule
