// Behavioural detector module on one link
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module cbd_detector
  import cbd_stimulus_pkg::*;
#(
  parameter int LINK = 0,
  parameter int ASIC_DEPTH = 16
) (
  input  logic        i_clk,
  input  longint      i_cycle,
  output logic        o_tvalid,
  input  logic        i_tready,
  output logic [63:0] o_tdata
);

  localparam longint UNITS_PER_TICK = 128;
  localparam longint LOW_MASK = (longint'(1) << 40) - 1;
  localparam longint GOLDEN = 64'h9E37_79B9_7F4A_7C15;

  // Loaded by the testbench before the first edge
  cbd_poisson_span spans[$];
  longint          directed_cycle[$];
  logic [63:0]     directed_data[$];
  longint          rise_after[$];
  longint          rise_offset[$];
  logic [63:0]     rise_data[$];
  longint          timebase_cycle[$];
  longint          timebase_tick[$];

  // Words taken by the block, and the spans in which a word was offered and refused
  longint          sent_cycle[$];
  logic [63:0]     sent_data[$];
  longint          refused_first[$];
  longint          refused_last[$];
  logic [63:0]     refused_data[$];
  longint unsigned singles_drawn = 0;
  longint unsigned asic_dropped = 0;

  // Span being drawn
  cbd_poisson_span span;
  bit              active = 1'b0;
  longint unsigned random_state;
  longint          next_single;
  longint          next_beat;
  longint          stop_tick;
  bit              singles_left;
  bit              beats_left;
  longint          arrival;
  int              previous_epoch;

  // Words drawn and waiting for their arrival cycle, then the ASIC output buffer
  longint          waiting_cycle[$];
  logic [63:0]     waiting_data[$];
  logic [63:0]     ready_data[$];
  bit              epoch_owed = 1'b0;
  logic [63:0]     owed_epoch;

  longint          offered_since = -1;
  logic            tready_previous = 1'b0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
  end

  // Local time as the scenario expects it
  function automatic longint local_time(longint at);
    return timebase_local_time(at, timebase_cycle, timebase_tick);
  endfunction

  // xorshift64* seeded through splitmix64
  function automatic longint unsigned draw();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'd2685821657736338717;
  endfunction

  function automatic real uniform();
    return real'(draw() >> 11) / 9007199254740992.0;
  endfunction

  function automatic longint between(longint low, longint high);
    return low + longint'(draw() % longint'(high - low + 1));
  endfunction

  function automatic longint unsigned mix(longint unsigned value);
    value += GOLDEN;
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  function automatic void next_interval();
    longint gap;
    gap = longint'(-$ln(1.0 - uniform()) / span.rate * real'(UNITS_PER_TICK));
    next_single += (gap < 1) ? 1 : gap;
    if (next_single >= stop_tick * UNITS_PER_TICK) singles_left = 1'b0;
  endfunction

  function automatic void open_span();
    longint start_tick;
    span = spans.pop_front();
    active = 1'b1;
    random_state = mix(mix(longint'(span.seed)) ^ longint'(LINK));
    if (random_state == 0) random_state = GOLDEN;
    start_tick = local_time(span.first) - longint'(span.late_high);
    stop_tick = local_time(span.last) - longint'(span.late_high);
    next_single = start_tick * UNITS_PER_TICK;
    singles_left = span.rate > 0.0;
    if (singles_left) next_interval();
    next_beat = start_tick + between(0, longint'(span.heartbeat) - 1);
    beats_left = next_beat < stop_tick;
    arrival = span.first - 1;
    previous_epoch = -1;
  endfunction

  function automatic bit quiet_at(longint at);
    foreach (span.quiet_first[index]) begin
      if (at >= span.quiet_first[index] && at <= span.quiet_last[index] + 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [9:0] draw_energy();
    int inside_count;
    int outside_count;
    int pick;
    inside_count = span.energy_high - span.energy_low + 1;
    outside_count = 1024 - inside_count;
    if (uniform() < span.inwindow || outside_count <= 0) begin
      return 10'(span.energy_low + int'(between(0, longint'(inside_count) - 1)));
    end
    pick = int'(between(0, longint'(outside_count) - 1));
    return 10'((pick < span.energy_low) ? pick : pick + inside_count);
  endfunction

  // One item of the span at its own time, with the arrival it gets from its lateness. An
  // item that misses the span end closes the span, because arrivals never go back.
  function automatic void draw_item(longint at, longint now_tick, longint units, bit beat);
    longint tick;
    longint ready;
    int     epoch;
    logic [63:0] word;

    tick = units / UNITS_PER_TICK;
    ready = at + tick + between(longint'(span.late_low), longint'(span.late_high)) - now_tick;
    if (ready < at) ready = at;
    arrival = (ready > arrival + 1) ? ready : arrival + 1;
    if (arrival + 1 > span.last) begin
      active = 1'b0;
      return;
    end
    if (quiet_at(arrival)) return;

    epoch = int'((units >> 40) & 64'hFFFF);
    if (span.epochs && previous_epoch >= 0 && epoch != previous_epoch) begin
      waiting_cycle.push_back(arrival);
      waiting_data.push_back({2'b01, 46'd0, 16'(epoch)});
      arrival++;
    end
    previous_epoch = epoch;

    if (beat) begin
      word = {2'b10, 22'd0, 40'(units & LOW_MASK)};
      if (tick >= span.dead_from) begin
        word[61:40] = 22'(between(longint'(span.dead_low), longint'(span.dead_high)));
      end
    end else begin
      word = {2'b00, 1'b0, 11'd0, 10'd0, 40'(units & LOW_MASK)};
      word[49:40] = draw_energy();
      word[61] = uniform() < span.pileup;
      word[60:50] = 11'(between(0, 2047));
      singles_drawn++;
    end
    waiting_cycle.push_back(arrival);
    waiting_data.push_back(word);
  endfunction

  // Every item whose own time local time has reached. At equal times the single goes first.
  function automatic void draw_until(longint at);
    longint now_tick;
    bit     single_first;

    now_tick = local_time(at);
    while (active && (singles_left || beats_left)) begin
      single_first = singles_left && (!beats_left || next_single <= next_beat * UNITS_PER_TICK);
      if (single_first) begin
        if (next_single / UNITS_PER_TICK > now_tick) break;
        if (span.begin_units < 0 || next_single >= span.begin_units) begin
          draw_item(at, now_tick, next_single, 1'b0);
        end
        next_interval();
      end else begin
        if (next_beat > now_tick) break;
        draw_item(at, now_tick, next_beat * UNITS_PER_TICK, 1'b1);
        next_beat += longint'(span.heartbeat);
        if (next_beat >= stop_tick) beats_left = 1'b0;
      end
    end
    if (active && !singles_left && !beats_left) active = 1'b0;
  endfunction

  // The ASIC buffer drops the newest word when full. An epoch word lost that way is sent
  // again ahead of the next word that gets in, so the link never misses a wrap.
  function automatic void fill_buffer(longint at);
    logic [63:0] word;
    while (waiting_cycle.size() != 0 && waiting_cycle[0] <= at) begin
      void'(waiting_cycle.pop_front());
      word = waiting_data.pop_front();
      if (word[63:62] == 2'b01) begin
        if (ready_data.size() < ASIC_DEPTH) begin
          ready_data.push_back(word);
          epoch_owed = 1'b0;
        end else begin
          owed_epoch = word;
          epoch_owed = 1'b1;
          asic_dropped++;
        end
      end else if (ready_data.size() + int'(epoch_owed) < ASIC_DEPTH) begin
        if (epoch_owed) ready_data.push_back(owed_epoch);
        ready_data.push_back(word);
        epoch_owed = 1'b0;
      end else begin
        asic_dropped++;
      end
    end
  endfunction

  // Words waiting for a rise of TREADY join the directed words once it comes. The time field
  // of a single or heartbeat is an offset from local time in the cycle it is offered.
  function automatic void place_rise_words(longint rise);
    longint      at;
    logic [63:0] word;
    int          position;

    while (rise_after.size() != 0 && rise_after[0] <= rise) begin
      void'(rise_after.pop_front());
      at = rise + rise_offset.pop_front();
      word = rise_data.pop_front();
      if (word[63:62] == 2'b00 || word[63:62] == 2'b10) begin
        word[39:0] = 40'((longint'(word[39:0]) + local_time(at) * UNITS_PER_TICK) & LOW_MASK);
      end
      position = directed_cycle.size();
      while (position > 0 && directed_cycle[position-1] > at) position--;
      directed_cycle.insert(position, at);
      directed_data.insert(position, word);
    end
  endfunction

  // Each edge: finish the handshake, draw what is due for the next cycle, and offer a word
  // when the link is free. Directed words go ahead of the background.
  always @(posedge i_clk) begin
    longint next_cycle;
    bit     holding;

    holding = o_tvalid;
    if (o_tvalid && i_tready) begin
      sent_cycle.push_back(i_cycle);
      sent_data.push_back(o_tdata);
      if (offered_since >= 0) begin
        refused_first.push_back(offered_since);
        refused_last.push_back(i_cycle - 1);
        refused_data.push_back(o_tdata);
      end
      offered_since = -1;
      holding = 1'b0;
    end else if (o_tvalid && offered_since < 0) begin
      offered_since = i_cycle;
    end

    if (i_tready && !tready_previous) place_rise_words(i_cycle);
    tready_previous = i_tready;

    next_cycle = i_cycle + 1;
    if (!active && spans.size() != 0 && spans[0].first <= next_cycle) open_span();
    if (active) draw_until(next_cycle);
    fill_buffer(next_cycle);

    if (!holding) begin
      if (directed_cycle.size() != 0 && directed_cycle[0] <= next_cycle) begin
        void'(directed_cycle.pop_front());
        o_tdata  <= directed_data.pop_front();
        o_tvalid <= 1'b1;
      end else if (ready_data.size() != 0) begin
        o_tdata  <= ready_data.pop_front();
        o_tvalid <= 1'b1;
      end else begin
        o_tvalid <= 1'b0;
      end
    end
  end

  // A word still held at the end counts as refused up to the last edge
  function automatic void close_refusal();
    if (offered_since < 0) return;
    refused_first.push_back(offered_since);
    refused_last.push_back(i_cycle);
    refused_data.push_back(o_tdata);
    offered_since = -1;
  endfunction

endmodule
