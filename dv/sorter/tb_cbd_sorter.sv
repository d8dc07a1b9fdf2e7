// Unit testbench for cbd_sorter against a reference model of the pairing rules
module tb_cbd_sorter;

  import cbd_pkg::*;

  localparam int NUM_LINKS = 32;
  localparam int WINDOW_DEPTH = 32;
  localparam int OUTCOME_DEPTH = 2 * WINDOW_DEPTH;
  localparam int OUTCOME_PTR_W = $clog2(OUTCOME_DEPTH) + 1;
  localparam int DELAY_DEPTH = 128;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int CASE_CYCLES_MAX = 400_000;
  localparam longint unsigned TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam int TICK = 128;

  localparam int EVENT_W = $bits(stream_event_t);
  localparam int STAT_W = $bits(stat_event_t);

  typedef struct {
    longint unsigned t;
    int              module_id;
    int              crystal;
    int              energy;
    bit              pileup;
    int              slot;
    int              id;
  } single_s;

  typedef struct {
    int energy_low;
    int energy_high;
    bit pileup_reject;
    int window;
    int delay;
    policy_e policy;
    bit accept[NUM_LINKS][NUM_LINKS];
  } settings_s;

  typedef struct {
    item_kind_e      kind;
    longint unsigned wmark;
    single_s         single;
    int              apply_index;
  } item_s;

  typedef struct {
    int events[SORTER_EVENT_PORTS];
    int pairs;
    int stats[NUM_STAT_KINDS];
  } snapshot_s;

  // Lint does not follow class members used through handles, nor wants classes in files of
  // their own
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  // A single in a window or in the delay line
  class Member;
    single_s         s;
    longint unsigned start;
    int              window;
    policy_e         policy;
    int              seen;
    single_s         best;
    int              candidates[$];
    int              pair_count;
    bit              closed;
  endclass

  // Clock, reset and the unit
  logic                                   clk;
  logic                                   rst_n;
  logic                                   start;
  acq_set_t                               shadow_set;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0]    shadow_accept;
  logic                                   in_valid;
  logic                                   in_ready;
  stream_item_t                           in_item;
  stream_event_t [SORTER_EVENT_PORTS-1:0] events;
  stat_event_t [SORTER_STAT_PORTS-1:0]    stats;
  logic                                   rec_valid;
  logic [RECORD_W-1:0]                    rec;
  fslot_t                                 rec_slot;
  record_loss_t                           rec_loss;
  logic                                   stall;
  logic                                   marker_valid;
  item_kind_e                             marker_kind;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cbd_sorter #(
      .NUM_LINKS   (NUM_LINKS),
      .WINDOW_DEPTH(WINDOW_DEPTH),
      .DELAY_DEPTH (DELAY_DEPTH)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_shadow_set   (shadow_set),
      .i_shadow_accept(shadow_accept),
      .i_in_valid     (in_valid),
      .o_in_ready     (in_ready),
      .i_in           (in_item),
      .o_events       (events),
      .o_stats        (stats),
      .o_rec_valid    (rec_valid),
      .o_rec          (rec),
      .o_rec_slot     (rec_slot),
      .o_rec_loss     (rec_loss),
      .o_stall        (stall),
      .o_marker_valid (marker_valid),
      .o_marker_kind  (marker_kind)
  );

  // Stimulus of one case, with our own generator so that a case does not depend on the seed
  class Stimulus;
    string           name;
    item_s           items[$];
    settings_s       applies[$];
    settings_s       first;
    longint unsigned w;
    int              next_id;
    longint unsigned state;
    bit              shrinks;

    function new(string case_name, settings_s set, longint unsigned origin, longint unsigned seed);
      name    = case_name;
      first   = set;
      w       = origin;
      next_id = 0;
      state   = seed;
      shrinks = 1'b0;
    endfunction

    function int unsigned draw(int unsigned bound);
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return (bound == 0) ? 0 : int'(state % longint'(bound));
    endfunction

    function settings_s random_table(settings_s set, int percent);
      for (int a = 0; a < NUM_LINKS; a++) begin
        for (int b = 0; b < NUM_LINKS; b++) begin
          set.accept[a][b] = draw(100) < percent;
        end
      end
      return set;
    endfunction

    function void single(longint unsigned t, int module_id, int energy = 500, bit pileup = 1'b0,
                         int slot = 0);
      item_s item;
      if (t < w) $fatal(1, "case %s builds a single behind the watermark", name);
      item.kind             = ITEM_SINGLE;
      item.single.t         = t;
      item.single.module_id = module_id;
      item.single.crystal   = int'(draw(2048));
      item.single.energy    = energy;
      item.single.pileup    = pileup;
      item.single.slot      = slot;
      item.single.id        = next_id;
      item.wmark            = t;
      item.apply_index      = -1;
      next_id++;
      w = t;
      items.push_back(item);
    endfunction

    function void wmark(longint unsigned bound);
      item_s item;
      if (bound > w) w = bound;
      item.kind        = ITEM_WMARK;
      item.wmark       = w;
      item.single      = '{default: 0};
      item.apply_index = -1;
      items.push_back(item);
    endfunction

    function void marker(item_kind_e kind);
      item_s item;
      item.kind        = kind;
      item.wmark       = w;
      item.single      = '{default: 0};
      item.apply_index = -1;
      items.push_back(item);
    endfunction

    function void apply(longint unsigned apply_time, settings_s set);
      wmark(apply_time);
      marker(ITEM_APPLY);
      items[$].apply_index = applies.size();
      if (set.window < ((applies.size() != 0) ? applies[$].window : first.window)) shrinks = 1'b1;
      applies.push_back(set);
    endfunction

    // A last watermark far enough ahead to close every window, then a close marker as a fence
    function void finish();
      wmark(w + longint'(40 * TICK * 1024));
      marker(ITEM_CLOSE);
    endfunction
  endclass

  function automatic settings_s plain_settings(int window, int delay, policy_e policy);
    /* verilator no_inline_task */
    settings_s set;
    set.energy_low    = 0;
    set.energy_high   = 1023;
    set.pileup_reject = 1'b0;
    set.window        = window;
    set.delay         = delay;
    set.policy        = policy;
    for (int a = 0; a < NUM_LINKS; a++) begin
      for (int b = 0; b < NUM_LINKS; b++) begin
        set.accept[a][b] = 1'b1;
      end
    end
    return set;
  endfunction

  // Ring table: each module accepts the modules at least a quarter of the ring away
  function automatic settings_s ring_table(settings_s set);
    /* verilator no_inline_task */
    for (int a = 0; a < NUM_LINKS; a++) begin
      for (int b = 0; b < NUM_LINKS; b++) begin
        int distance;
        distance = (a > b) ? a - b : b - a;
        if (NUM_LINKS - distance < distance) distance = NUM_LINKS - distance;
        set.accept[a][b] = distance >= NUM_LINKS / 4;
      end
    end
    return set;
  endfunction

  localparam int NUM_SLOTS_TB = 4;

  typedef int event_count_t[logic [2+EVENT_W-1:0]];
  typedef int stat_count_t[logic [STAT_W-1:0]];
  typedef int record_count_t[logic [RECORD_W+1:0]];

  // Events are counted by port and contents, statistics summed by everything but the count
  function automatic logic [2+EVENT_W-1:0] event_key(logic [1:0] port, counter_e counter,
                                                     logic [LINK_W-1:0] module_id, fslot_t slot);
    stream_event_t event_bits;
    event_bits = '{valid: 1'b1, counter: counter, module_id: module_id, slot: slot};
    return {port, event_bits};
  endfunction

  function automatic logic [STAT_W-1:0] stat_key(stat_kind_e kind, logic [LINK_W-1:0] module_id,
                                                 fslot_t slot);
    stat_event_t stat;
    stat = '{valid: 1'b1, kind: kind, module_id: module_id, slot: slot, count: '0};
    return stat;
  endfunction

  // Reference model: every rule of the sorter applied to the item list in stream order
  class Reference;
    event_count_t    event_counts;
    stat_count_t     stat_sums;
    record_count_t   records;
    int              pairs_by_slot[NUM_SLOTS_TB];
    snapshot_s       running;
    snapshot_s       markers[$];
    item_kind_e      marker_kinds[$];

    Member           prompt[$];
    Member           delayed[$];
    Member           line[$];
    longint unsigned delayed_ends[$];
    settings_s       set;
    bit              have_push;
    longint unsigned last_start;
    bit              paired[int];
    int              arrival_pairs[int];
    bit              geometry[int];
    bit              multiple[int];

    function void add_event(int port, counter_e counter, single_s s);
      logic [2+EVENT_W-1:0] key;
      key = event_key(2'(port), counter, LINK_W'(s.module_id), fslot_t'(s.slot));
      event_counts[key] = event_counts.exists(key) ? event_counts[key] + 1 : 1;
      running.events[port]++;
    endfunction

    function void add_stat(stat_kind_e kind, int module_id, int slot, int count);
      logic [STAT_W-1:0] key;
      key = stat_key(kind, LINK_W'(module_id), fslot_t'(slot));
      stat_sums[key] = stat_sums.exists(key) ? stat_sums[key] + count : count;
      running.stats[kind] += count;
    endfunction

    function void add_pair(record_kind_e kind, single_s a, single_s b, longint unsigned offset,
                           bit in_multiple);
      pair_record_t record;
      logic [RECORD_W+1:0] key;
      record           = '0;
      record.kind      = kind;
      record.multiple  = in_multiple;
      record.energy_b  = ENERGY_W'(b.energy);
      record.energy_a  = ENERGY_W'(a.energy);
      record.module_b  = LINK_W'(b.module_id);
      record.module_a  = LINK_W'(a.module_id);
      record.crystal_b = CRYSTAL_W'(b.crystal);
      record.crystal_a = CRYSTAL_W'(a.crystal);
      record.offset    = WINDOW_W'(offset);
      record.time_a    = TIME_W'(a.t & TIME_MASK);
      key = {2'(a.slot), record};
      records[key] = records.exists(key) ? records[key] + 1 : 1;
      pairs_by_slot[a.slot]++;
      running.pairs++;
    endfunction

    function bit accepts(int a, int b);
      return (a < b) ? set.accept[a][b] : set.accept[b][a];
    endfunction

    function void close(Member m, bit is_prompt);
      bit examined;
      bit accepted;
      stat_kind_e kind;
      kind     = is_prompt ? STAT_PROMPTS : STAT_DELAYEDS;
      examined = (m.policy != POLICY_ALL) &&
                 ((m.seen == 1) || (m.seen >= 2 && m.policy == POLICY_HIGHEST));
      accepted = examined && accepts(m.s.module_id, m.best.module_id);
      if (is_prompt && examined) begin
        geometry[m.s.id]    = 1'b1;
        geometry[m.best.id] = 1'b1;
        if (accepted) begin
          paired[m.s.id]    = 1'b1;
          paired[m.best.id] = 1'b1;
        end
      end
      if (accepted) begin
        add_pair(is_prompt ? REC_PROMPT : REC_DELAYED, m.s, m.best, m.best.t - m.start,
                 m.seen >= 2);
        m.pair_count++;
        if (m.best.module_id != m.s.module_id) add_stat(kind, m.best.module_id, m.s.slot, 1);
      end
      if (is_prompt && m.seen >= 2) begin
        multiple[m.s.id] = 1'b1;
        foreach (m.candidates[index]) multiple[m.candidates[index]] = 1'b1;
        add_stat(STAT_MULTIPLES, m.s.module_id, m.s.slot, 1);
      end
      if (m.pair_count != 0) add_stat(kind, m.s.module_id, m.s.slot, m.pair_count);
      m.closed = 1'b1;
    endfunction

    function void release_outcome(Member m);
      counter_e outcome;
      if (paired.exists(m.s.id)) outcome = CNT_PAIRED;
      else if (geometry.exists(m.s.id)) outcome = CNT_GEOMETRY;
      else if (multiple.exists(m.s.id)) outcome = CNT_MULTIPLE;
      else outcome = CNT_UNPAIRED;
      add_event(1, outcome, m.s);
    endfunction

    function bit due(Member m, longint unsigned bound);
      return bound > m.start + longint'(m.window);
    endfunction

    // Windows close as soon as they are due, in any order. A prompt outcome is counted once its
    // own window and every older one have closed.
    function void close_delayed(longint unsigned bound);
      Member open[$];
      foreach (delayed[index]) begin
        if (due(delayed[index], bound)) close(delayed[index], 1'b0);
        else open.push_back(delayed[index]);
      end
      delayed = open;
    endfunction

    function void close_prompt(longint unsigned bound);
      foreach (prompt[index]) begin
        if (!prompt[index].closed && due(prompt[index], bound)) close(prompt[index], 1'b1);
      end
      while (prompt.size() != 0 && prompt[0].closed) release_outcome(prompt.pop_front());
    endfunction

    function void close_all(longint unsigned bound);
      close_prompt(bound);
      close_delayed(bound);
    endfunction

    function int open_prompts();
      int count;
      count = 0;
      foreach (prompt[index]) count += int'(!prompt[index].closed);
      return count;
    endfunction

    // A window that ends before the next one starts is no longer open when that one is due. It
    // still counts as open until then, even when W has passed and closed it.
    function void move(longint unsigned standing);
      Member m;
      longint unsigned still_open[$];
      m = line.pop_front();
      close_delayed(m.start);
      foreach (delayed_ends[index]) begin
        if (delayed_ends[index] >= m.start) still_open.push_back(delayed_ends[index]);
      end
      delayed_ends = still_open;
      if (delayed_ends.size() == WINDOW_DEPTH) begin
        add_event(2, CNT_DELAY_SKIP, m.s);
      end else begin
        m.policy = set.policy;
        delayed.push_back(m);
        delayed_ends.push_back(m.start + longint'(m.window));
        close_delayed(standing);
      end
    endfunction

    function void moves_before(longint unsigned bound);
      while (line.size() != 0 && line[0].start < bound) move(bound);
    endfunction

    function void take(single_s x);
      foreach (delayed[index]) begin
        Member d;
        d = delayed[index];
        if (d.start <= x.t && x.t <= d.start + longint'(d.window)) begin
          int earlier;
          earlier = d.seen;
          d.seen++;
          if (earlier == 0 || x.energy > d.best.energy) d.best = x;
          if (d.policy == POLICY_ALL && accepts(d.s.module_id, x.module_id)) begin
            add_pair(REC_DELAYED, d.s, x, x.t - d.start, earlier >= 1);
            arrival_pairs[x.id] = arrival_pairs.exists(x.id) ? arrival_pairs[x.id] + 1 : 1;
            d.pair_count++;
            if (x.module_id != d.s.module_id) add_stat(STAT_DELAYEDS, x.module_id, d.s.slot, 1);
          end
        end
      end
      foreach (prompt[index]) begin
        Member p;
        p = prompt[index];
        if (x.t - p.start <= longint'(p.window)) begin
          int earlier;
          earlier = p.seen;
          p.seen++;
          if (earlier == 0 || x.energy > p.best.energy) p.best = x;
          p.candidates.push_back(x.id);
          if (p.policy == POLICY_ALL) begin
            geometry[p.s.id] = 1'b1;
            geometry[x.id]   = 1'b1;
            if (accepts(p.s.module_id, x.module_id)) begin
              paired[p.s.id] = 1'b1;
              paired[x.id]   = 1'b1;
              add_pair(REC_PROMPT, p.s, x, x.t - p.start, earlier >= 1);
              arrival_pairs[x.id] = arrival_pairs.exists(x.id) ? arrival_pairs[x.id] + 1 : 1;
              p.pair_count++;
              if (x.module_id != p.s.module_id) add_stat(STAT_PROMPTS, x.module_id, p.s.slot, 1);
            end
          end
        end
      end
    endfunction

    function void single(single_s x, longint unsigned previous);
      Member m;
      longint unsigned start_time;
      if (x.energy < set.energy_low || x.energy > set.energy_high) begin
        add_event(0, CNT_ENERGY, x);
        moves_before(previous);
        return;
      end
      if (set.pileup_reject && x.pileup) begin
        add_event(0, CNT_PILEUP, x);
        moves_before(previous);
        return;
      end

      while (line.size() != 0 && line[0].start <= x.t) move(previous);
      // Prompt windows that end before x are no longer open when it arrives. Outcomes still
      // waiting for an older window fill the outcome store only after WINDOW decreases.
      close_prompt(x.t);
      take(x);

      if (open_prompts() == WINDOW_DEPTH || prompt.size() == OUTCOME_DEPTH) begin
        add_event(0, CNT_WINDOW_FULL, x);
      end else begin
        m        = new;
        m.s      = x;
        m.start  = x.t;
        m.window = set.window;
        m.policy = set.policy;
        prompt.push_back(m);
      end
      add_stat(STAT_SINGLES, x.module_id, x.slot, 1);

      start_time = x.t + longint'(set.delay);
      if ((have_push && start_time < last_start) || line.size() == DELAY_DEPTH) begin
        add_event(2, CNT_DELAY_SKIP, x);
      end else begin
        m        = new;
        m.s      = x;
        m.start  = start_time;
        m.window = set.window;
        line.push_back(m);
        have_push  = 1'b1;
        last_start = start_time;
      end
    endfunction

    function new(Stimulus stim);
      bit have_w;
      longint unsigned w;
      pairs_by_slot = '{default: 0};
      running       = '{default: 0};
      set           = stim.first;
      have_w        = 1'b0;
      have_push     = 1'b0;
      foreach (stim.items[index]) begin
        item_s item;
        longint unsigned previous;
        item     = stim.items[index];
        previous = have_w ? w : ((item.kind == ITEM_SINGLE) ? item.single.t : item.wmark);
        case (item.kind)
          ITEM_SINGLE: single(item.single, previous);
          ITEM_WMARK:  moves_before(previous);
          default: begin
            moves_before(previous);
            close_all(item.wmark);
            moves_before(item.wmark);
            markers.push_back(running);
            marker_kinds.push_back(item.kind);
            if (item.kind == ITEM_APPLY) set = stim.applies[item.apply_index];
          end
        endcase
        close_all(item.wmark);
        w      = item.wmark;
        have_w = 1'b1;
      end
    endfunction
  endclass

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  int        cycle = 0;
  int        errors = 0;
  Stimulus   stim;
  Reference  model;

  // Driving
  bit        driving = 1'b0;
  int        drive_index;
  int        gap_percent;
  int        applies_sent;
  int        applies_seen;
  int        first_take;
  int        last_take;
  int        stall_cycles;
  int        store_peak;
  int        store_level;
  int        prompt_waits;
  int        take_cycles[$];

  function automatic acq_set_t to_acq(settings_s set);
    acq_set_t acq;
    acq               = '0;
    acq.energy_low    = ENERGY_W'(set.energy_low);
    acq.energy_high   = ENERGY_W'(set.energy_high);
    acq.pileup_reject = set.pileup_reject;
    acq.window        = WINDOW_W'(set.window);
    acq.delay         = DELAY_W'(set.delay);
    acq.policy        = set.policy;
    return acq;
  endfunction

  function automatic logic [NUM_LINKS-1:0][NUM_LINKS-1:0] to_table(settings_s set);
    /* verilator no_inline_task */
    logic [NUM_LINKS-1:0][NUM_LINKS-1:0] table_bits;
    for (int a = 0; a < NUM_LINKS; a++) begin
      for (int b = 0; b < NUM_LINKS; b++) begin
        table_bits[a][b] = set.accept[a][b];
      end
    end
    return table_bits;
  endfunction

  function automatic stream_item_t to_item(item_s item);
    stream_item_t dut_item;
    dut_item.kind   = item.kind;
    dut_item.wmark  = TIME_W'(item.wmark & TIME_MASK);
    dut_item.single = {TIME_W'(item.single.t & TIME_MASK), LINK_W'(item.single.module_id),
                       CRYSTAL_W'(item.single.crystal), ENERGY_W'(item.single.energy),
                       item.single.pileup};
    dut_item.slot   = fslot_t'(item.single.slot);
    return dut_item;
  endfunction

  // An apply marker goes in only once the previous one has come out, since the shadow set it
  // loads has to stay put until then.
  initial forever begin
    @(posedge clk);
    cycle <= cycle + 1;
    if (driving) begin
      bit waiting;
      waiting = in_valid && !in_ready;
      if (in_valid && in_ready) begin
        if (first_take < 0) first_take = cycle;
        take_cycles.push_back(cycle);
        last_take = cycle;
        drive_index++;
      end
      if (stall) stall_cycles++;
      store_level = int'(OUTCOME_PTR_W'(u_dut.u_prompt.outcome_alloc_ptr_r -
                                        u_dut.u_prompt.outcome_free_ptr_r));
      if (store_level > store_peak) store_peak = store_level;
      if (u_dut.w_valid_r && u_dut.joins && u_dut.prompt_wait) prompt_waits++;
      if (!waiting) begin
        in_valid <= 1'b0;
        if (drive_index < stim.items.size() && int'($urandom_range(99)) >= gap_percent) begin
          item_s item;
          item = stim.items[drive_index];
          if (item.kind != ITEM_APPLY || applies_seen == applies_sent) begin
            if (item.kind == ITEM_APPLY) begin
              shadow_set    <= to_acq(stim.applies[item.apply_index]);
              shadow_accept <= to_table(stim.applies[item.apply_index]);
              applies_sent++;
            end
            in_valid <= 1'b1;
            in_item  <= to_item(item);
          end
        end
      end
    end
  end

  // Monitoring
  event_count_t  got_events;
  stat_count_t   got_stats;
  record_count_t got_records;
  int            got_records_by_slot[NUM_SLOTS_TB];
  int            got_lost_by_slot[NUM_SLOTS_TB];
  snapshot_s     got_running;
  snapshot_s     got_markers[$];
  item_kind_e    got_marker_kinds[$];
  bit            watch_latency = 1'b0;
  int            close_event_cycle;

  initial forever begin
    @(posedge clk);
    if (rst_n && !start) begin
      for (int port = 0; port < SORTER_EVENT_PORTS; port++) begin
        if (events[port].valid) begin
          logic [2+EVENT_W-1:0] key;
          key = {2'(port), events[port]};
          got_events[key] = got_events.exists(key) ? got_events[key] + 1 : 1;
          got_running.events[port]++;
          if (port == 1 && watch_latency) close_event_cycle = cycle;
        end
      end
      for (int port = 0; port < SORTER_STAT_PORTS; port++) begin
        if (stats[port].valid) begin
          logic [STAT_W-1:0] key;
          int count;
          count = int'(stats[port].count);
          key   = stat_key(stats[port].kind, stats[port].module_id, stats[port].slot);
          if (count == 0) begin
            $display("FAIL sorter %s: statistic with count 0 on port %0d", stim.name, port);
            errors++;
          end
          got_stats[key] = got_stats.exists(key) ? got_stats[key] + count : count;
          got_running.stats[stats[port].kind] += count;
        end
      end
      if (rec_valid) begin
        logic [RECORD_W+1:0] key;
        key = {rec_slot, rec};
        got_records[key] = got_records.exists(key) ? got_records[key] + 1 : 1;
        got_records_by_slot[rec_slot]++;
        got_running.pairs++;
      end
      if (rec_loss.valid) begin
        if (rec_loss.reason != LOST_BUFFER) begin
          $display("FAIL sorter %s: record loss with reason %0d", stim.name, rec_loss.reason);
          errors++;
        end
        got_lost_by_slot[rec_loss.slot] += int'(rec_loss.count);
        got_running.pairs += int'(rec_loss.count);
      end
      if (marker_valid) begin
        got_markers.push_back(got_running);
        got_marker_kinds.push_back(marker_kind);
        if (marker_kind == ITEM_APPLY) applies_seen++;
      end
    end
  end

  function automatic void clear_monitor();
    got_events.delete();
    got_stats.delete();
    got_records.delete();
    got_records_by_slot = '{default: 0};
    got_lost_by_slot    = '{default: 0};
    got_running         = '{default: 0};
    got_markers         = {};
    got_marker_kinds    = {};
  endfunction

  function automatic string show_event(logic [2+EVENT_W-1:0] key);
    stream_event_t event_bits;
    event_bits = key[EVENT_W-1:0];
    return $sformatf("port %0d %p", key[EVENT_W+1:EVENT_W], event_bits);
  endfunction

  function automatic string show_stat(logic [STAT_W-1:0] key);
    stat_event_t stat;
    stat = key;
    return $sformatf("%p", stat);
  endfunction

  function automatic string show_snapshot(snapshot_s snap);
    return $sformatf("events %0d/%0d/%0d pairs %0d stats %0d/%0d/%0d/%0d", snap.events[0],
                     snap.events[1], snap.events[2], snap.pairs, snap.stats[0], snap.stats[1],
                     snap.stats[2], snap.stats[3]);
  endfunction

  // Exact comparison of everything the case produced. Losses: 0 none allowed, 1 some required,
  // -1 either.
  function automatic void compare_case(int expect_losses);
    int case_errors;
    int lost;
    int emitted;
    case_errors = 0;

    foreach (model.event_counts[key]) begin
      int got;
      got = got_events.exists(key) ? got_events[key] : 0;
      if (got != model.event_counts[key]) begin
        if (case_errors < 10) $display("FAIL sorter %s: event %s expected %0d, got %0d",
                                       stim.name, show_event(key), model.event_counts[key], got);
        case_errors++;
      end
    end
    foreach (got_events[key]) begin
      if (!model.event_counts.exists(key)) begin
        if (case_errors < 10) $display("FAIL sorter %s: unexpected event %s x%0d", stim.name,
                                       show_event(key), got_events[key]);
        case_errors++;
      end
    end

    foreach (model.stat_sums[key]) begin
      int got;
      got = got_stats.exists(key) ? got_stats[key] : 0;
      if (got != model.stat_sums[key]) begin
        if (case_errors < 10) $display("FAIL sorter %s: statistic %s expected %0d, got %0d",
                                       stim.name, show_stat(key), model.stat_sums[key], got);
        case_errors++;
      end
    end
    foreach (got_stats[key]) begin
      if (!model.stat_sums.exists(key)) begin
        if (case_errors < 10) $display("FAIL sorter %s: unexpected statistic %s = %0d",
                                       stim.name, show_stat(key), got_stats[key]);
        case_errors++;
      end
    end

    // Every record sent is an expected pair, and sent plus lost covers every pair of each slot
    lost    = 0;
    emitted = 0;
    foreach (got_records[key]) begin
      int expected;
      expected = model.records.exists(key) ? model.records[key] : 0;
      emitted += got_records[key];
      if (got_records[key] > expected) begin
        if (case_errors < 10) $display("FAIL sorter %s: record %h sent %0d times, expected %0d",
                                       stim.name, key, got_records[key], expected);
        case_errors++;
      end
    end
    for (int slot = 0; slot < NUM_SLOTS_TB; slot++) begin
      lost += got_lost_by_slot[slot];
      if (got_records_by_slot[slot] + got_lost_by_slot[slot] != model.pairs_by_slot[slot]) begin
        $display("FAIL sorter %s: slot %0d has %0d records and %0d lost, expected %0d pairs",
                 stim.name, slot, got_records_by_slot[slot], got_lost_by_slot[slot],
                 model.pairs_by_slot[slot]);
        case_errors++;
      end
    end
    if (expect_losses == 0 && lost != 0) begin
      $display("FAIL sorter %s: %0d records lost where none should be", stim.name, lost);
      case_errors++;
    end
    if (expect_losses > 0 && lost == 0) begin
      $display("FAIL sorter %s: no record lost, the case should overrun the queue", stim.name);
      case_errors++;
    end

    // Markers in order, each after everything before it and nothing after it
    if (got_markers.size() != model.markers.size()) begin
      $display("FAIL sorter %s: %0d markers, expected %0d", stim.name, got_markers.size(),
               model.markers.size());
      case_errors++;
    end else begin
      foreach (model.markers[index]) begin
        if (got_marker_kinds[index] != model.marker_kinds[index] ||
            got_markers[index] != model.markers[index]) begin
          if (case_errors < 10) begin
            $display("FAIL sorter %s: marker %0d kind %0d at %s, expected kind %0d at %s",
                     stim.name, index, got_marker_kinds[index], show_snapshot(got_markers[index]),
                     model.marker_kinds[index], show_snapshot(model.markers[index]));
          end
          case_errors++;
        end
      end
    end

    // Windows of one WINDOW end in the order they open, so they must never fill the outcome store
    if (!stim.shrinks && store_peak >= OUTCOME_DEPTH) begin
      $display("FAIL sorter %s: outcome store full without a WINDOW decrease", stim.name);
      case_errors++;
    end

    errors += case_errors;
    $display("case %-20s items %5d pairs %6d sent %5d lost %6d markers %3d stall %5d store %2d%s",
             stim.name, stim.items.size(), model.running.pairs, emitted, lost,
             model.markers.size(), stall_cycles, store_peak, (case_errors != 0) ? " FAILED" : "");
  endfunction

  // Hazards the cases must reach, counted in cycles over the whole run
  localparam int HAZARDS = 17;
  string hazard_names[HAZARDS] = '{
      "delayed window moved in", "delayed window buffer full", "delay line full",
      "delayed window out of order", "prompt window full", "wait for a prompt close",
      "wait for a delayed close", "second due delayed window", "pair count spilled",
      "share held for the port", "close held for record room", "stream era stepped",
      "apply marker left", "close held for a queued record", "earlier single moved to store",
      "outcome store full", "move behind a closed open entry"};
  int hazard_cycles[HAZARDS];
  logic [HAZARDS-1:0] hazard_now;

  assign hazard_now = {
      u_dut.w_valid_r && u_dut.head_due[0] && u_dut.full_checked_r && !u_dut.d_full &&
          u_dut.d_live_full && (|(~u_dut.u_delayed.live_r & u_dut.u_delayed.counted_r)) &&
          (|(u_dut.u_delayed.live_r & ~u_dut.u_delayed.counted_r)),
      u_dut.final_join && u_dut.u_prompt.outcomes_full,
      |u_dut.u_records.moving,
      (|(u_dut.u_prompt.close_waiting & u_dut.prompt_keep)) ||
          (|(u_dut.u_delayed.close_waiting & u_dut.delayed_keep)),
      u_dut.marker_emit && u_dut.w_item_r.kind == ITEM_APPLY,
      u_dut.w_advance && u_dut.w_item_r.era_wmark != u_dut.w_item_r.era_before,
      (|u_dut.u_prompt.close_waiting) && !u_dut.close_room,
      u_dut.stats_busy,
      u_dut.u_prompt.spill || u_dut.u_delayed.spill,
      u_dut.move && u_dut.head_due[1],
      u_dut.w_valid_r && u_dut.head_due[0] && u_dut.delayed_wait,
      u_dut.w_valid_r && u_dut.joins && u_dut.prompt_wait,
      u_dut.final_join && u_dut.window_full,
      u_dut.final_join && u_dut.order_skip,
      u_dut.final_join && u_dut.line_full,
      u_dut.move_skip,
      u_dut.move_in};

  initial forever begin
    @(posedge clk);
    for (int hazard = 0; hazard < HAZARDS; hazard++) begin
      if (hazard_now[hazard]) hazard_cycles[hazard]++;
    end
  end

  function automatic void report_hazards();
    for (int hazard = 0; hazard < HAZARDS; hazard++) begin
      $display("hazard %-28s %6d cycles", hazard_names[hazard], hazard_cycles[hazard]);
      if (hazard_cycles[hazard] == 0) begin
        $display("FAIL sorter: no case reaches '%s'", hazard_names[hazard]);
        errors++;
      end
    end
  endfunction

  // Start the unit on the case's first settings and drive its items
  task automatic start_case(int gaps);
    model = new(stim);
    clear_monitor();
    @(posedge clk);
    shadow_set    <= to_acq(stim.first);
    shadow_accept <= to_table(stim.first);
    start         <= 1'b1;
    @(posedge clk);
    start         <= 1'b0;
    drive_index  = 0;
    gap_percent  = gaps;
    applies_sent = 0;
    applies_seen = 0;
    first_take   = -1;
    last_take    = -1;
    stall_cycles = 0;
    store_peak   = 0;
    prompt_waits = 0;
    take_cycles  = {};
    driving      = 1'b1;
  endtask

  task automatic run_case(int gaps, int expect_losses = 0);
    int deadline;
    start_case(gaps);
    deadline = cycle + CASE_CYCLES_MAX;
    while (got_markers.size() < model.markers.size() && cycle < deadline) @(posedge clk);
    repeat (20) @(posedge clk);
    driving = 1'b0;
    in_valid <= 1'b0;
    if (cycle >= deadline) begin
      $display("FAIL sorter %s: hung after %0d of %0d items", stim.name, drive_index,
               stim.items.size());
      errors++;
    end
    compare_case(expect_losses);
  endtask

  // Cases
  localparam longint unsigned ORIGIN = 64'h0000_0100_0000_0000;
  localparam int WINDOW_4NS = 230;
  localparam int WINDOW_16NS = 921;
  localparam int DELAY_250NS = 14400;

  task automatic case_window_edge();
    longint unsigned t;
    stim = new("window_edge", plain_settings(WINDOW_4NS, DELAY_250NS, POLICY_DISCARD), ORIGIN, 11);
    t = ORIGIN;
    stim.single(t, 1);
    stim.single(t + longint'(WINDOW_4NS), 9);
    t += longint'(4 * WINDOW_4NS);
    stim.single(t, 2);
    stim.single(t + longint'(WINDOW_4NS) + 1, 10);
    t += longint'(4 * WINDOW_4NS);
    stim.single(t, 3);
    stim.single(t, 4);
    stim.finish();
    run_case(0);
  endtask

  // Highest energy in the middle, a tie that goes to the earlier candidate, and a pair the
  // table refuses
  task automatic case_triple(policy_e policy, string name);
    settings_s set;
    longint unsigned t;
    set = plain_settings(WINDOW_4NS, DELAY_250NS, policy);
    set.accept[1][2] = 1'b0;
    stim = new(name, set, ORIGIN, 12 + longint'(policy));
    t = ORIGIN;
    stim.single(t, 1, 400);
    stim.single(t + 40, 2, 700);
    stim.single(t + 80, 3, 600);
    t += 8 * WINDOW_4NS;
    stim.single(t, 4, 400);
    stim.single(t + 10, 5, 650);
    stim.single(t + 20, 6, 650);
    t += 8 * WINDOW_4NS;
    stim.single(t, 1, 400);
    stim.single(t + 10, 2, 900);
    stim.single(t + 20, 3, 300);
    stim.finish();
    run_case(20);
  endtask

  // a, b at 3 ns and c at 6 ns with a 4 ns window
  task automatic case_chain(policy_e policy, string name);
    longint unsigned t;
    stim = new(name, plain_settings(WINDOW_4NS, DELAY_250NS, policy), ORIGIN,
               20 + longint'(policy));
    t = ORIGIN;
    stim.single(t, 1);
    stim.single(t + 173, 7);
    stim.single(t + 346, 13);
    stim.wmark(t + 1000);
    stim.single(t + 2000, 2);
    stim.single(t + 2000 + 173, 8);
    stim.single(t + 2000 + 346, 14);
    stim.finish();
    run_case(30);
  endtask

  task automatic case_window_full();
    longint unsigned t;
    stim = new("window_full", plain_settings(WINDOW_16NS, DELAY_250NS, POLICY_HIGHEST), ORIGIN, 31);
    t = ORIGIN;
    for (int index = 0; index < WINDOW_DEPTH + 10; index++) begin
      stim.single(t + longint'(index * 5), index % NUM_LINKS, 100 + index * 7);
    end
    t += 3 * WINDOW_16NS;
    stim.wmark(t);
    for (int index = 0; index < 6; index++) stim.single(t + longint'(index * 50), index);
    stim.finish();
    run_case(0);
  endtask

  // The burst's delayed windows fill the buffer while live singles pour into them
  task automatic case_delayed_full();
    longint unsigned t;
    stim = new("delayed_full", plain_settings(WINDOW_16NS, 2000, POLICY_ALL), ORIGIN, 41);
    t = ORIGIN;
    for (int index = 0; index < WINDOW_DEPTH + 20; index++) begin
      stim.single(t + longint'(index * 3), index % NUM_LINKS);
    end
    for (int index = 0; index < 30; index++) begin
      stim.single(t + 2000 + longint'(index * 20), (index * 5) % NUM_LINKS);
    end
    for (int index = 0; index < 40; index++) stim.wmark(t + 2600 + longint'(index * 40));
    stim.finish();
    run_case(10, 1);
  endtask

  // The delayed buffer fills, then watermarks pass and close its oldest windows before the rest
  // fall due. The rest start before those end, so they still find 32 open windows and are skipped.
  task automatic case_delayed_wait();
    longint unsigned t;
    stim = new("delayed_wait", plain_settings(200, 2000, POLICY_HIGHEST), ORIGIN, 45);
    t = ORIGIN;
    for (int index = 0; index < WINDOW_DEPTH + 20; index++) begin
      stim.single(t + longint'(index * 3), index % NUM_LINKS);
    end
    stim.wmark(t + 2100);
    stim.wmark(t + 2101);
    stim.wmark(t + 2250);
    stim.wmark(t + 2251);
    stim.single(t + 2260, 3);
    stim.finish();
    run_case(0);
  endtask

  // A single far past a full delay line pulls in more delayed windows than the buffer holds,
  // as the last single before a stop can. None of them overlaps the next, so none is skipped.
  task automatic case_far_single();
    longint unsigned t;
    stim = new("far_single", plain_settings(200, 20000, POLICY_DISCARD), ORIGIN, 57);
    t = ORIGIN;
    for (int index = 0; index < WINDOW_DEPTH + 16; index++) begin
      stim.single(t + longint'(index * 300), index % NUM_LINKS);
    end
    stim.single(t + 40000, 2);
    stim.finish();
    run_case(0);
  endtask

  // One watermark step passes a full delayed buffer and the windows due after it. W closes the
  // first 32 at once, but the windows starting at or before their end (offsets 100, 101 and 1024)
  // must still find them open and are skipped, and those starting after it (1025, 1030) open.
  task automatic case_delayed_step();
    longint unsigned t;
    stim = new("delayed_step", plain_settings(1024, DELAY_250NS, POLICY_HIGHEST), ORIGIN, 63);
    t = ORIGIN;
    for (int index = 0; index < WINDOW_DEPTH; index++) stim.single(t, index % NUM_LINKS);
    stim.single(t + 100, 3);
    stim.single(t + 101, 4);
    stim.single(t + 1024, 5);
    stim.single(t + 1025, 6);
    stim.single(t + 1030, 7);
    stim.wmark(t + longint'(DELAY_250NS) + 4000);
    stim.finish();
    run_case(0);
  endtask

  // A full delayed buffer, then W moves on in steps below the gap limit, so the era stays put
  // while the stream clock goes round more than once. The windows of the next singles must not
  // find the old ones still open.
  task automatic case_delayed_quiet();
    longint unsigned t;
    stim = new("delayed_quiet", plain_settings(1024, DELAY_250NS, POLICY_DISCARD), ORIGIN, 65);
    t = ORIGIN;
    for (int index = 0; index < WINDOW_DEPTH; index++) stim.single(t + longint'(index * 8), index);
    for (int step = 1; step <= 15; step++) stim.wmark(t + longint'(step * 30000));
    t += 462144;
    for (int index = 0; index < 4; index++) stim.single(t + longint'(index * 8), index + 5);
    stim.finish();
    run_case(0);
  endtask

  // The oldest window of a full prompt buffer ends one unit before the next arrival, with no
  // watermark between them, so the arrival waits for that close instead of getting window_full
  task automatic case_prompt_edge();
    longint unsigned t;
    stim = new("prompt_edge", plain_settings(128, 2000, POLICY_DISCARD), ORIGIN, 59);
    t = ORIGIN;
    for (int index = 0; index < WINDOW_DEPTH; index++) begin
      stim.single(t + longint'(index), index % NUM_LINKS);
    end
    stim.single(t + 129, 1);
    stim.finish();
    run_case(0);
  endtask

  task automatic case_line_full();
    longint unsigned t;
    stim = new("line_full", plain_settings(100, 30000, POLICY_DISCARD), ORIGIN, 51);
    t = ORIGIN;
    for (int index = 0; index < DELAY_DEPTH + 40; index++) begin
      stim.single(t + longint'(index * 150), index % NUM_LINKS);
    end
    stim.finish();
    run_case(0);
  endtask

  task automatic case_delay_decrease();
    longint unsigned t;
    stim = new("delay_decrease", plain_settings(WINDOW_4NS, 6000, POLICY_HIGHEST), ORIGIN, 61);
    t = ORIGIN;
    for (int index = 0; index < 20; index++) stim.single(t + longint'(index * 97), index % 7);
    t += 20 * 97;
    stim.apply(t + 50, plain_settings(WINDOW_4NS, 1500, POLICY_HIGHEST));
    for (int index = 0; index < 60; index++) begin
      stim.single(t + 50 + longint'(index * 97), index % 11);
    end
    stim.finish();
    run_case(20);
  endtask

  // After WINDOW shrinks, the window of e ends behind 31 older open ones. Single f comes after e's
  // prompt window and its delayed window start after e's delayed window, so both find e's window
  // ended and open their own.
  task automatic case_shorter_window();
    longint unsigned t;
    stim = new("shorter_window", plain_settings(1024, 2000, POLICY_DISCARD), ORIGIN, 67);
    t = ORIGIN + 10;
    for (int index = 0; index < WINDOW_DEPTH - 1; index++) begin
      stim.single(t - 10, (index + 2) % NUM_LINKS);
    end
    stim.apply(t, plain_settings(1, 1990, POLICY_DISCARD));
    stim.single(t, 0);
    stim.single(t + 5, 1);
    stim.finish();
    run_case(0);
  endtask

  // One long window and then short ones five units apart. The short windows end at once, but
  // their outcomes wait for the long one, so the 64th arrival finds the outcome store full.
  task automatic case_outcome_store();
    longint unsigned t;
    stim = new("outcome_store", plain_settings(1024, DELAY_250NS, POLICY_HIGHEST), ORIGIN, 69);
    t = ORIGIN;
    stim.single(t, 3);
    stim.apply(t + 1, plain_settings(1, DELAY_250NS, POLICY_HIGHEST));
    for (int index = 0; index < OUTCOME_DEPTH + 4; index++) begin
      stim.single(t + 1 + longint'(index * 5), index % NUM_LINKS);
    end
    stim.single(t + 1030, 5);
    stim.finish();
    run_case(0);
  endtask

  // The store is full when the long window reaches its edge. A single on the edge is its
  // candidate and finds the store full, and one a unit later must wait for the long window to
  // close and the store to drain instead.
  task automatic case_store_edge();
    longint unsigned t;
    stim = new("store_edge", plain_settings(1024, DELAY_250NS, POLICY_HIGHEST), ORIGIN, 77);
    t = ORIGIN;
    stim.single(t, 3);
    stim.apply(t + 1, plain_settings(1, DELAY_250NS, POLICY_HIGHEST));
    for (int index = 0; index < OUTCOME_DEPTH - 1; index++) begin
      stim.single(t + 1 + longint'(index * 5), index % NUM_LINKS);
    end
    stim.single(t + 1024, 4);
    stim.single(t + 1025, 5);
    stim.finish();
    run_case(0);
    $display("store_edge: %0d cycles of waits at a full prompt buffer", prompt_waits);
  endtask

  // Each arrival makes one window due while older due windows wait. The oldest must still close
  // in time, or its outcome holds up the store with one WINDOW.
  task automatic case_due_backlog();
    longint unsigned t;
    stim = new("due_backlog", plain_settings(WINDOW_4NS, DELAY_250NS, POLICY_DISCARD), ORIGIN, 73);
    t = ORIGIN;
    for (int index = 0; index < WINDOW_DEPTH; index++) begin
      stim.single(t, index % NUM_LINKS);
      t += 7;
    end
    for (int index = 0; index < 400; index++) begin
      t += 224;
      stim.single(t, index % NUM_LINKS);
    end
    stim.finish();
    run_case(0);
  endtask

  // Poisson arrivals about as dense as the buffer allows, at one item per cycle
  task automatic case_poisson_backlog();
    longint unsigned t;
    real gap;
    stim = new("poisson_backlog", plain_settings(WINDOW_4NS, DELAY_250NS, POLICY_HIGHEST), ORIGIN,
               75);
    t = ORIGIN;
    for (int index = 0; index < 730; index++) begin
      gap = -9.0 * $ln((real'(stim.draw(1 << 20)) + 1.0) / real'(1 << 20));
      t += longint'(gap);
      stim.single(t, int'(stim.draw(NUM_LINKS)));
    end
    stim.finish();
    run_case(0);
  endtask

  task automatic case_all_pairs_16ns();
    longint unsigned t;
    stim = new("all_pairs_16ns", plain_settings(WINDOW_16NS, DELAY_250NS, POLICY_ALL), ORIGIN, 71);
    t = ORIGIN;
    for (int index = 0; index < 3000; index++) begin
      t += longint'(stim.draw(2 * TICK));
      if (t < stim.w) t = stim.w;
      stim.single(t, int'(stim.draw(NUM_LINKS)), 500, 1'b0, int'(stim.draw(2)));
      if (stim.draw(10) == 0) stim.wmark(t + longint'(stim.draw(TICK)));
    end
    stim.finish();
    run_case(0, 1);
  endtask

  task automatic case_rejects();
    settings_s set;
    longint unsigned t;
    set = plain_settings(WINDOW_4NS, DELAY_250NS, POLICY_DISCARD);
    set.energy_low    = 300;
    set.energy_high   = 700;
    set.pileup_reject = 1'b1;
    stim = new("rejects", set, ORIGIN, 81);
    t = ORIGIN;
    for (int index = 0; index < 400; index++) begin
      t += longint'(stim.draw(300));
      stim.single(t, int'(stim.draw(NUM_LINKS)), int'(stim.draw(1024)), stim.draw(5) == 0,
                  int'(stim.draw(4)));
    end
    stim.finish();
    run_case(30);
  endtask

  // More candidates than a pair counter holds
  task automatic case_spill();
    longint unsigned t;
    stim = new("spill", plain_settings(WINDOW_16NS, DELAY_250NS, POLICY_ALL), ORIGIN, 91);
    t = ORIGIN;
    for (int index = 0; index < 200; index++) stim.single(t + longint'(index * 2), index % 3);
    stim.finish();
    run_case(0, 1);
  endtask

  // Arrivals with six to ten pairs each, one every 6 items. Each single pairs with the singles of
  // the last 16 ns, and the first LEAD_IN singles only fill the window. We work out the losses from
  // our own pair counts and the arrival limit of 58 pairs, one leaving per cycle. The gaps of the
  // first case bring the queue to exactly 58 and never past it. Those of the second fill it to 58
  // and then overrun it by exactly one pair, several times. The pairs wait long enough for their
  // earlier singles to close and move to the partner store.
  localparam int RECORD_QUEUE_PAIRS = 58;
  localparam int RECORD_SPACING = 6;
  localparam int LEAD_IN = 6;
  localparam int RUN_SINGLES = 40;
  localparam int RATE_GAPS = LEAD_IN + RUN_SINGLES - 1;

  typedef int rate_gaps_t[RATE_GAPS];

  localparam rate_gaps_t GAPS_WITHIN = '{
      112, 120, 101, 102, 141, 98, 117, 128, 121, 98, 148, 99, 101, 116, 111, 106, 153, 92, 98, 145,
      124, 91, 134, 97, 126, 128, 153, 91, 96, 125, 91, 113, 148, 139, 111, 123, 93, 98, 143, 102,
      104, 152, 132, 95, 120};
  localparam rate_gaps_t GAPS_OVER = '{
      112, 120, 101, 102, 141, 93, 93, 86, 92, 93, 116, 111, 105, 151, 134, 85, 102, 109, 131, 104,
      105, 93, 90, 104, 98, 132, 128, 104, 87, 134, 112, 104, 123, 125, 102, 125, 103, 86, 103, 150,
      129, 93, 85, 150, 145};

  task automatic case_record_rate(rate_gaps_t gaps, string name, bit expect_loss);
    int spacing = RECORD_SPACING;
    int single_items[$];
    longint unsigned t;
    int level;
    int expected_lost;
    int lost;
    int previous_cycle;
    int filled;
    int overran;
    bit kept[$];
    int written_by_time[longint unsigned];

    stim = new(name, plain_settings(WINDOW_16NS, DELAY_250NS, POLICY_ALL), ORIGIN, 141);
    t = ORIGIN;
    for (int index = 0; index < LEAD_IN + RUN_SINGLES; index++) begin
      single_items.push_back(stim.items.size());
      stim.single(t, index % NUM_LINKS);
      for (int filler = 1; filler < spacing; filler++) stim.wmark(t);
      if (index < RATE_GAPS) t += longint'(gaps[index]);
    end
    stim.finish();
    run_case(0, expect_loss ? 1 : 0);

    // Spacing in cycles, which holds only if the sorter took one item every cycle
    for (int index = 1; index < single_items.size(); index++) begin
      int apart;
      apart = take_cycles[single_items[index]] - take_cycles[single_items[index-1]];
      if (apart != spacing) begin
        $display("FAIL sorter %s: singles %0d and %0d taken %0d cycles apart, expected %0d",
                 name, index - 1, index, apart, spacing);
        errors++;
        return;
      end
    end

    level          = 0;
    expected_lost  = 0;
    filled         = 0;
    overran        = 0;
    previous_cycle = take_cycles[single_items[0]];
    foreach (single_items[index]) begin
      int pairs;
      int id;
      int now;
      id    = stim.items[single_items[index]].single.id;
      pairs = model.arrival_pairs.exists(id) ? model.arrival_pairs[id] : 0;
      now   = take_cycles[single_items[index]];
      if (index >= LEAD_IN && (pairs < 6 || pairs > 10)) begin
        $display("FAIL sorter %s: single %0d forms %0d pairs, the case needs 6 to 10", name,
                 index, pairs);
        errors++;
      end
      level          = (level > now - previous_cycle) ? level - (now - previous_cycle) : 0;
      previous_cycle = now;
      kept.push_back(level + pairs <= RECORD_QUEUE_PAIRS);
      if (level + pairs <= RECORD_QUEUE_PAIRS) begin
        level += pairs;
        if (level == RECORD_QUEUE_PAIRS) filled++;
      end else begin
        expected_lost += pairs;
        if (level + pairs == RECORD_QUEUE_PAIRS + 1) overran++;
      end
    end

    // A prompt record names its later single by time_a plus offset, so we can tell which
    // arrivals were kept
    foreach (got_records[key]) begin
      pair_record_t record;
      longint unsigned later;
      record = key[RECORD_W-1:0];
      later  = (longint'(record.time_a) + longint'(record.offset)) & TIME_MASK;
      written_by_time[later] = (written_by_time.exists(later) ? written_by_time[later] : 0) +
                               got_records[key];
    end
    foreach (single_items[index]) begin
      single_s single;
      int written;
      int pairs;
      single  = stim.items[single_items[index]].single;
      pairs   = model.arrival_pairs.exists(single.id) ? model.arrival_pairs[single.id] : 0;
      written = 0;
      if (written_by_time.exists(single.t & TIME_MASK)) begin
        written = written_by_time[single.t & TIME_MASK];
      end
      if (written != (kept[index] ? pairs : 0)) begin
        $display("FAIL sorter %s: single %0d has %0d records written, expected %0d", name, index,
                 written, kept[index] ? pairs : 0);
        errors++;
      end
    end

    lost = 0;
    for (int slot = 0; slot < NUM_SLOTS_TB; slot++) lost += got_lost_by_slot[slot];
    if (lost != expected_lost) begin
      $display("FAIL sorter %s: %0d pairs lost, expected %0d", name, lost, expected_lost);
      errors++;
    end
    if ((expect_loss == (expected_lost == 0)) || filled == 0 || (expect_loss && overran == 0)) begin
      $display("FAIL sorter %s: the case was meant to %s", name,
               expect_loss ? "fill the queue to its limit and overrun it by one" :
                             "fill the queue to its limit and stay within it");
      errors++;
    end
    $display("record rate %s: one single every %0d cycles, %0d pairs, %0d lost, %0d expected", name,
             spacing, model.running.pairs, lost, expected_lost);
    $display("record rate %s: %0d arrivals filled the queue to the limit, %0d overran it by one",
             name, filled, overran);
  endtask

  // Gaps past the stream clock range, through the 56-bit wrap
  task automatic case_era_jumps();
    longint unsigned t;
    t = (64'd1 << TIME_W) - 64'd3000;
    stim = new("era_jumps", ring_table(plain_settings(WINDOW_16NS, 20000, POLICY_HIGHEST)), t, 101);
    for (int round = 0; round < 12; round++) begin
      for (int index = 0; index < 30; index++) begin
        t += longint'(stim.draw(400));
        stim.single(t, int'(stim.draw(NUM_LINKS)));
      end
      case (round % 4)
        0: t += 64'd70000;
        1: stim.wmark(t + 64'd90000);
        2: t += 64'd5 << 40;
        default: t += 64'd19000;
      endcase
      if (t < stim.w) t = stim.w;
    end
    stim.finish();
    run_case(15);
  endtask

  task automatic case_random(policy_e policy, string name, longint unsigned seed, int gaps);
    settings_s set;
    longint unsigned t;
    t = ORIGIN + seed * 64'd1_000_000_000;
    set = plain_settings(WINDOW_4NS, DELAY_250NS, policy);
    set.energy_low  = 200;
    set.energy_high = 800;
    stim = new(name, set, t, seed);
    stim.first = stim.random_table(stim.first, 60);
    for (int index = 0; index < 4000; index++) begin
      int choice;
      choice = int'(stim.draw(1000));
      t += longint'(stim.draw(3 * TICK));
      if (choice < 30) begin
        stim.wmark(t);
      end else if (choice < 33) begin
        stim.marker(ITEM_CLOSE);
      end else if (choice < 36) begin
        settings_s next;
        int window;
        window = 1 + int'(stim.draw(1024));
        next = plain_settings(window, window + 1 + int'(stim.draw(20000)),
                              policy_e'(stim.draw(3)));
        next = stim.random_table(next, 30 + int'(stim.draw(70)));
        next.energy_low    = int'(stim.draw(400));
        next.energy_high   = 600 + int'(stim.draw(424));
        next.pileup_reject = stim.draw(2) == 1;
        stim.apply(t, next);
      end else if (choice < 37) begin
        t += 64'd200000;
      end else begin
        stim.single(t, int'(stim.draw(NUM_LINKS)), int'(stim.draw(1024)), stim.draw(8) == 0,
                    int'(stim.draw(3)));
      end
    end
    stim.finish();
    run_case(gaps, -1);
  endtask

  // Poisson singles at 256 Mcps (a mean gap of 1.75 ticks) offered one item per cycle
  task automatic case_throughput(policy_e policy, string name);
    longint unsigned t;
    real rate;
    stim = new(name, ring_table(plain_settings(WINDOW_4NS, DELAY_250NS, policy)), ORIGIN,
               111 + longint'(policy));
    t = ORIGIN;
    for (int index = 0; index < 6000; index++) begin
      t += longint'(stim.draw(448));
      stim.single(t, int'(stim.draw(NUM_LINKS)));
    end
    stim.finish();
    run_case(0, -1);
    rate = real'(stim.items.size()) / real'(last_take - first_take + 1);
    $display("throughput %s: %0d items in %0d cycles, %.3f items per cycle", name,
             stim.items.size(), last_take - first_take + 1, rate);
  endtask

  // The reference scan: 0.57 singles per cycle, 60% of them in the energy window, the ring
  // table, 4 ns and 250 ns. Nothing may be lost.
  task automatic case_reference_scan(policy_e policy, string name);
    settings_s set;
    longint unsigned t;
    set = ring_table(plain_settings(WINDOW_4NS, DELAY_250NS, policy));
    set.energy_low  = 400;
    set.energy_high = 1023;
    stim = new(name, set, ORIGIN, 131 + longint'(policy));
    t = ORIGIN;
    for (int index = 0; index < 6000; index++) begin
      t += longint'(stim.draw(448));
      stim.single(t, int'(stim.draw(NUM_LINKS)), int'(stim.draw(1024)));
      if (stim.draw(8) == 0) stim.wmark(t + longint'(stim.draw(64)));
      if (t < stim.w) t = stim.w;
    end
    stim.finish();
    run_case(43, 0);
  endtask

  // Cycles from taking the watermark that closes a window to the single's outcome
  task automatic case_latency();
    int take_cycle;
    stim = new("latency", plain_settings(WINDOW_4NS, DELAY_250NS, POLICY_DISCARD), ORIGIN, 121);
    stim.single(ORIGIN, 1);
    stim.wmark(ORIGIN + longint'(10 * TICK));
    stim.finish();
    close_event_cycle = -1;
    watch_latency     = 1'b1;
    start_case(0);
    while (drive_index < 2) @(posedge clk);
    take_cycle = last_take;
    while (got_markers.size() < model.markers.size()) @(posedge clk);
    repeat (5) @(posedge clk);
    driving       = 1'b0;
    watch_latency = 1'b0;
    compare_case(0);
    $display("latency: closing watermark taken at cycle %0d, outcome at cycle %0d, %0d cycles",
             take_cycle, close_event_cycle, close_event_cycle - take_cycle);
  endtask

  initial begin
    string name;
    if (!$value$plusargs("name=%s", name)) name = "sorter";
    rst_n         = 1'b0;
    start         = 1'b0;
    in_valid      = 1'b0;
    in_item       = '0;
    shadow_set    = '0;
    shadow_accept = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    case_window_edge();
    case_triple(POLICY_DISCARD, "triple_discard");
    case_triple(POLICY_HIGHEST, "triple_highest");
    case_triple(POLICY_ALL, "triple_all");
    case_chain(POLICY_DISCARD, "chain_discard");
    case_chain(POLICY_ALL, "chain_all");
    case_window_full();
    case_delayed_full();
    case_delayed_wait();
    case_far_single();
    case_delayed_step();
    case_delayed_quiet();
    case_prompt_edge();
    case_line_full();
    case_delay_decrease();
    case_shorter_window();
    case_outcome_store();
    case_store_edge();
    case_due_backlog();
    case_poisson_backlog();
    case_all_pairs_16ns();
    case_rejects();
    case_spill();
    case_record_rate(GAPS_WITHIN, "record_rate_within", 1'b0);
    case_record_rate(GAPS_OVER, "record_rate_over", 1'b1);
    case_era_jumps();
    case_random(POLICY_DISCARD, "random_discard", 1001, 20);
    case_random(POLICY_HIGHEST, "random_highest", 1002, 0);
    case_random(POLICY_ALL, "random_all", 1003, 40);
    case_reference_scan(POLICY_DISCARD, "scan_discard");
    case_reference_scan(POLICY_HIGHEST, "scan_highest");
    case_reference_scan(POLICY_ALL, "scan_all");
    case_throughput(POLICY_ALL, "throughput_all");
    case_throughput(POLICY_HIGHEST, "throughput_highest");
    case_latency();

    report_hazards();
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
      $display("FAIL sorter: watchdog after %0d cycles in case %s", cycle, stim.name);
      $finish;
    end
  end

endmodule
