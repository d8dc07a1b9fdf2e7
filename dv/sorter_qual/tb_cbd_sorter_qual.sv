// Unit testbench for cbd_sorter_qual: qualification, acceptance rows and the stream clock
module tb_cbd_sorter_qual;

  import cbd_pkg::*;
  import cbd_sorter_pkg::*;

  localparam int NUM_LINKS = 32;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int REPORT_LIMIT = 12;
  localparam int HISTORY_DEPTH = 16;
  localparam longint unsigned TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam longint unsigned CLOCK_MASK = (64'd1 << CLOCK_W) - 1;
  localparam longint unsigned GAP_LIMIT = 64'd1 << GAP_W;
  localparam longint unsigned EXACT_LIMIT = 64'd1 << (CLOCK_W - 1);
  localparam int ERA_COUNT = 2 ** ERA_W;

  // A point of the stream: a true time and how the stream clock shows it
  typedef struct {
    longint unsigned t;
    longint unsigned clock;
    int unsigned     era;
    bit              far;
  } point_s;

  typedef struct {
    int energy_low;
    int energy_high;
    bit pileup_reject;
    int delay;
    bit accept[NUM_LINKS][NUM_LINKS];
  } settings_s;

  logic                                clk;
  logic                                rst_n;
  logic                                start;
  logic                                shift;
  logic                                in_valid;
  stream_item_t                        in_item;
  logic [ENERGY_W-1:0]                 energy_low;
  logic [ENERGY_W-1:0]                 energy_high;
  logic                                pileup_reject;
  logic [DELAY_W-1:0]                  delay;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] accept;
  logic                                out_valid;
  window_item_t                        out_item;
  logic [NUM_LINKS-1:0]                out_accept_row;

  cbd_sorter_qual #(
      .NUM_LINKS(NUM_LINKS)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_shift        (shift),
      .i_valid        (in_valid),
      .i_item         (in_item),
      .i_energy_low   (energy_low),
      .i_energy_high  (energy_high),
      .i_pileup_reject(pileup_reject),
      .i_delay        (delay),
      .i_accept       (accept),
      .o_valid        (out_valid),
      .o_item         (out_item),
      .o_accept_row   (out_accept_row)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Test state
  string           case_name = "none";
  int              errors = 0;
  int              case_errors = 0;
  int              cycle;
  longint unsigned random_state = 64'h9E37_79B9_7F4A_7C15;
  settings_s       settings;
  stream_item_t    pending[$];
  stream_item_t    sent[$];
  point_s          history[$];
  bit              running = 1'b0;
  bit              first_item;
  longint unsigned last_wmark;
  longint unsigned wmark;
  int              shift_percent;
  int              checked;
  int              far_checks;

  function automatic longint unsigned draw(longint unsigned range);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 7;
    random_state ^= random_state << 17;
    return (range == 0) ? 64'd0 : random_state % range;
  endfunction

  function automatic void report(string text);
    errors++;
    case_errors++;
    if (case_errors <= REPORT_LIMIT) begin
      $display("FAIL %s: %s", case_name, text);
    end
  endfunction

  // Stimulus

  function automatic void push_single(longint unsigned t, longint unsigned item_wmark);
    stream_item_t item;
    item                  = '0;
    item.kind             = ITEM_SINGLE;
    item.single.timestamp = time_t'(t & TIME_MASK);
    item.single.module_id = LINK_W'(draw(NUM_LINKS));
    item.single.crystal   = CRYSTAL_W'(draw(1 << CRYSTAL_W));
    item.single.energy    = ENERGY_W'(draw(1 << ENERGY_W));
    item.single.pileup    = draw(4) == 0;
    item.slot             = fslot_t'(draw(4));
    item.wmark            = time_t'(item_wmark & TIME_MASK);
    wmark                 = item_wmark;
    pending.push_back(item);
  endfunction

  function automatic void push_edge_single(longint unsigned t);
    int energy;
    push_single(t, t);
    case (draw(8))
      0: energy = settings.energy_low - 1;
      1: energy = settings.energy_low;
      2: energy = settings.energy_high;
      3: energy = settings.energy_high + 1;
      default: energy = int'(draw(1 << ENERGY_W));
    endcase
    if (energy >= 0 && energy < (1 << ENERGY_W)) begin
      pending[$].single.energy = ENERGY_W'(energy);
    end
  endfunction

  function automatic void push_wmark(longint unsigned item_wmark);
    stream_item_t item;
    item       = '0;
    item.kind  = ITEM_WMARK;
    item.wmark = time_t'(item_wmark & TIME_MASK);
    wmark      = item_wmark;
    pending.push_back(item);
  endfunction

  function automatic void push_marker(item_kind_e kind);
    stream_item_t item;
    item       = '0;
    item.kind  = kind;
    item.wmark = time_t'(wmark & TIME_MASK);
    pending.push_back(item);
  endfunction

  function automatic longint unsigned near_gap();
    return draw(8) == 0 ? GAP_LIMIT - 64'd1 - draw(3) : draw(700);
  endfunction

  function automatic longint unsigned far_gap();
    case (draw(4))
      0: return GAP_LIMIT + draw(3);
      1: return EXACT_LIMIT - draw(4);
      2: return GAP_LIMIT + draw(64'd1 << 30);
      default: return GAP_LIMIT + draw(GAP_LIMIT);
    endcase
  endfunction

  function automatic settings_s random_settings(int energy_low_value, int energy_high_value,
                                                bit reject);
    settings_s drawn;
    drawn.energy_low    = energy_low_value;
    drawn.energy_high   = energy_high_value;
    drawn.pileup_reject = reject;
    drawn.delay         = 1 + int'(draw((1 << DELAY_W) - 1));
    for (int row = 0; row < NUM_LINKS; row++) begin
      for (int column = 0; column < NUM_LINKS; column++) begin
        drawn.accept[row][column] = draw(3) != 0;
      end
    end
    return drawn;
  endfunction

  // Checks

  // Every later point must show its distance from an earlier one. With no gap of 2^GAP_W units
  // or more between them, both points share an era and the clock difference is the true one.
  // Behind one to three such gaps the era must differ, because the clock no longer tells.
  function automatic void add_point(string which, longint unsigned t, longint unsigned clock,
                                    int unsigned era);
    point_s point;
    int     steps;
    point.t     = t & TIME_MASK;
    point.clock = clock;
    point.era   = era;
    point.far   = history.size() != 0 && ((point.t - history[$].t) & TIME_MASK) >= GAP_LIMIT;
    history.push_back(point);
    steps = 0;
    for (int index = history.size() - 2; index >= 0; index--) begin
      longint unsigned distance;
      steps += int'(history[index+1].far);
      if (steps >= ERA_COUNT) break;
      distance = (point.t - history[index].t) & TIME_MASK;
      if (steps == 0) begin
        if (era != history[index].era) begin
          report($sformatf("item %0d %s point: era %0d, but %0d at %0d units back with no far gap",
                           checked, which, era, history[index].era, distance));
        end else if (distance < EXACT_LIMIT &&
                     ((clock - history[index].clock) & CLOCK_MASK) != distance) begin
          report($sformatf("item %0d %s point: clock distance %0d for a true distance of %0d",
                           checked, which, (clock - history[index].clock) & CLOCK_MASK,
                           distance));
        end
      end else begin
        far_checks++;
        if (era == history[index].era) begin
          report($sformatf("item %0d %s point: era %0d again %0d units on, across %0d far gaps",
                           checked, which, era, distance, steps));
        end
      end
    end
    if (history.size() > HISTORY_DEPTH) void'(history.pop_front());
  endfunction

  function automatic void check_item(stream_item_t item, window_item_t result,
                                     logic [NUM_LINKS-1:0] accept_row);
    longint unsigned origin;
    longint unsigned single_point;
    bit              in_window;
    bit              qualified;
    int              module_id;

    // Qualification and the fields passed on
    in_window = int'(item.single.energy) >= settings.energy_low &&
                int'(item.single.energy) <= settings.energy_high;
    qualified = item.kind == ITEM_SINGLE && in_window &&
                !(settings.pileup_reject && item.single.pileup);
    if (result.kind != item.kind) begin
      report($sformatf("item %0d: kind %s out for %s in", checked, result.kind.name(),
                       item.kind.name()));
    end
    if (result.qualified != qualified) begin
      report($sformatf("item %0d: qualified %0b, expected %0b (energy %0d, pile-up %0b)",
                       checked, result.qualified, qualified, item.single.energy,
                       item.single.pileup));
    end
    if (item.kind == ITEM_SINGLE) begin
      module_id = int'(item.single.module_id);
      if (!qualified && result.reject != (in_window ? CNT_PILEUP : CNT_ENERGY)) begin
        report($sformatf("item %0d: reject %s for energy %0d and pile-up %0b", checked,
                         result.reject.name(), item.single.energy, item.single.pileup));
      end
      if (result.member.timestamp != item.single.timestamp ||
          result.member.hit.module_id != item.single.module_id ||
          result.member.hit.crystal != item.single.crystal ||
          result.member.hit.energy != item.single.energy || result.member.slot != item.slot) begin
        report($sformatf("item %0d: single fields changed on the way", checked));
      end
      for (int other = 0; other < NUM_LINKS; other++) begin
        bit expected;
        expected = other < module_id ? settings.accept[other][module_id] :
                                       settings.accept[module_id][other];
        if (accept_row[other] != expected) begin
          report($sformatf("item %0d: acceptance of modules %0d and %0d is %0b, expected %0b",
                           checked, module_id, other, accept_row[other], expected));
        end
      end
      if (((longint'(result.clock_single) + longint'(settings.delay)) & CLOCK_MASK) !=
          longint'(result.delayed_start)) begin
        report($sformatf("item %0d: delayed start %0d for clock %0d and DELAY %0d", checked,
                         result.delayed_start, result.clock_single, settings.delay));
      end
    end

    // Stream clock. The first item after start has no earlier W and starts at its own time.
    if (first_item) begin
      origin = item.kind == ITEM_SINGLE ? longint'(item.single.timestamp) : longint'(item.wmark);
      history.delete();
      add_point("before", origin, longint'(result.clock_before), int'(result.era_before));
    end else begin
      origin = last_wmark;
      if (longint'(result.clock_before) != history[$].clock ||
          int'(result.era_before) != history[$].era) begin
        report($sformatf("item %0d: clock %0d era %0d before, but the last item left %0d era %0d",
                         checked, result.clock_before, result.era_before, history[$].clock,
                         history[$].era));
      end
    end
    single_point = item.kind == ITEM_SINGLE ? longint'(item.single.timestamp) : origin;
    add_point("single", single_point, longint'(result.clock_single), int'(result.era_single));
    add_point("wmark", longint'(item.wmark), longint'(result.clock_wmark), int'(result.era_wmark));
    last_wmark = longint'(item.wmark);
    first_item = 1'b0;
    checked++;
  endfunction

  // Driver and monitor. Items go in with bubbles and the stream stalls at random.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (running) begin
      if (shift && out_valid) begin
        if (sent.size() == 0) begin
          report("an item came out that was never sent");
        end else begin
          check_item(sent.pop_front(), out_item, out_accept_row);
        end
      end
      if (shift && in_valid) begin
        sent.push_back(in_item);
        void'(pending.pop_front());
      end
      shift <= draw(100) < longint'(shift_percent);
      if (pending.size() != 0 && (draw(4) != 0)) begin
        in_valid <= 1'b1;
        in_item  <= pending[0];
      end else begin
        in_valid <= 1'b0;
      end
    end else begin
      shift    <= 1'b0;
      in_valid <= 1'b0;
      in_item  <= '0;
    end
  end

  task automatic run_case(string name, settings_s chosen, int stall_percent);
    case_name     = name;
    case_errors   = 0;
    checked       = 0;
    far_checks    = 0;
    settings      = chosen;
    energy_low    = ENERGY_W'(chosen.energy_low);
    energy_high   = ENERGY_W'(chosen.energy_high);
    pileup_reject = chosen.pileup_reject;
    delay         = DELAY_W'(chosen.delay);
    for (int row = 0; row < NUM_LINKS; row++) begin
      for (int column = 0; column < NUM_LINKS; column++) begin
        accept[row][column] = chosen.accept[row][column];
      end
    end
    shift_percent = 100 - stall_percent;
    first_item    = 1'b1;
    sent.delete();

    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start   <= 1'b0;
    running <= 1'b1;
    while (pending.size() != 0 || sent.size() != 0) @(posedge clk);
    @(posedge clk);
    running <= 1'b0;
    @(posedge clk);
    $display("%s: %0d items checked, %0d compares across far gaps, %0d mismatches", name,
             checked, far_checks, case_errors);
  endtask

  // Cases

  task automatic case_qualify(string name, bit reject);
    settings_s chosen;
    longint unsigned t;
    chosen = random_settings(300 + int'(draw(100)), 600 + int'(draw(100)), reject);
    settings = chosen;
    t = 64'd5_000_000 + draw(64'd1 << 40);
    wmark = t;
    for (int index = 0; index < 2500; index++) begin
      case (draw(10))
        0: push_wmark(wmark + draw(500));
        1: push_marker(draw(2) == 0 ? ITEM_APPLY : ITEM_CLOSE);
        default: begin
          t = wmark + draw(600);
          push_edge_single(t);
        end
      endcase
    end
    run_case(name, chosen, 30);
  endtask

  // Gaps just below and at 2^GAP_W, and a run through the 56-bit wrap
  task automatic case_clock_edges();
    settings_s chosen;
    chosen = random_settings(0, (1 << ENERGY_W) - 1, 1'b0);
    wmark = TIME_MASK - 64'd3 * GAP_LIMIT;
    for (int index = 0; index < 2500; index++) begin
      longint unsigned gap;
      gap = draw(3) == 0 ? far_gap() : near_gap();
      if (draw(2) == 0) begin
        push_single(wmark + gap, wmark + gap);
      end else begin
        push_wmark(wmark + gap);
      end
    end
    run_case("clock_edges", chosen, 20);
  endtask

  // Far gaps as the merge sends them, each item with one kind of gap only: a single far past
  // the W before it, or a W item far past the previous W
  task automatic case_era_one_gap_per_item();
    settings_s chosen;
    chosen = random_settings(200, 800, 1'b1);
    wmark = 64'd1_000_000;
    for (int index = 0; index < 4000; index++) begin
      longint unsigned t;
      case (draw(6))
        0: push_wmark(wmark + far_gap());
        1: begin
          t = wmark + far_gap();
          push_single(t, t);
        end
        2: push_wmark(wmark + near_gap());
        3: push_marker(ITEM_CLOSE);
        default: begin
          t = wmark + near_gap();
          push_single(t, t);
        end
      endcase
    end
    run_case("era_one_gap_per_item", chosen, 25);
  endtask

  // A W item far ahead followed straight away by a single far past it
  task automatic case_era_alternate();
    settings_s chosen;
    chosen = random_settings(200, 800, 1'b0);
    wmark = 64'd77_000_000;
    for (int round = 0; round < 300; round++) begin
      longint unsigned t;
      push_wmark(wmark + far_gap());
      t = wmark + far_gap();
      push_single(t, t);
      for (int index = 0; index < int'(draw(4)); index++) begin
        t = wmark + draw(300);
        push_single(t, t);
      end
    end
    run_case("era_alternate", chosen, 10);
  endtask

  // Singles that carry a W ahead of their own time, so that one item holds both gaps
  task automatic case_era_both_gaps();
    settings_s chosen;
    chosen = random_settings(200, 800, 1'b1);
    wmark = TIME_MASK - 64'd40 * GAP_LIMIT;
    for (int index = 0; index < 3000; index++) begin
      longint unsigned t;
      t = wmark + (draw(2) == 0 ? far_gap() : near_gap());
      case (draw(4))
        0: push_single(t, t + far_gap());
        1: push_single(t, t + near_gap());
        2: push_wmark(t);
        default: push_single(t, t);
      endcase
    end
    run_case("era_both_gaps", chosen, 25);
  endtask

  initial begin
    string name;
    if (!$value$plusargs("name=%s", name)) name = "sorter_qual";
    rst_n         = 1'b0;
    start         = 1'b0;
    energy_low    = '0;
    energy_high   = '0;
    pileup_reject = 1'b0;
    delay         = '0;
    accept        = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case_qualify("qualify_reject", 1'b1);
    case_qualify("qualify_keep", 1'b0);
    case_clock_edges();
    case_era_one_gap_per_item();
    case_era_alternate();
    case_era_both_gaps();

    if (errors == 0) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %0d mismatches", name, errors);
    end
    $finish;
  end

  initial forever begin
    @(posedge clk);
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL sorter_qual: watchdog after %0d cycles in case %s", cycle, case_name);
      $finish;
    end
  end

endmodule
