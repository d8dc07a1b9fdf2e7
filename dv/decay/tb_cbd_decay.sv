// Unit testbench for cbd_decay against float64 vectors
module tb_cbd_decay;
  import cbd_pkg::*;

  localparam real ERROR_LIMIT = 2.0 ** -22;
  localparam int FACTOR_CYCLES = 600;
  localparam int COUNT_CYCLES = 40;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int RESET_EVERY = 41;
  localparam int MAX_GAP = 6;

  typedef struct {
    bit                 saturated;
    frame_desc_t        desc;
    real                factor;
    decay_factor_t      limit;
    logic [COUNT_W-1:0] counts[$];
    real                corrected[$];
  } frame_case_t;

  typedef struct {
    bit                is_factor;
    decay_factor_t     factor;
    logic [CORR_W-1:0] corr;
  } event_t;

  logic                        clk;
  logic                        rst_n;
  logic                        start;
  frame_desc_t                 desc;
  logic                        busy;
  logic                        factor_valid;
  decay_factor_t               factor;
  logic                        count_valid;
  logic                        count_ready;
  logic          [COUNT_W-1:0] count;
  logic                        corr_valid;
  logic          [ CORR_W-1:0] corr;

  string                       name;
  string                       path;
  frame_case_t                 cases                               [$];
  event_t                      events                              [$];
  int                          cycle = 0;
  int                          errors = 0;
  bit                          taken;
  real                         worst_factor = 0.0;
  real                         worst_count = 0.0;
  real                         worst_factor_log2;
  real                         worst_count_log2;
  int                          factors_checked = 0;
  int                          counts_checked = 0;
  int                          resets = 0;
  int                          overlaps = 0;
  int                          factor_cycles_min = WATCHDOG_CYCLES;
  int                          factor_cycles_max = 0;
  int                          count_cycles_min = WATCHDOG_CYCLES;
  int                          count_cycles_max = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cbd_decay u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_desc        (desc),
      .o_busy        (busy),
      .o_factor_valid(factor_valid),
      .o_factor      (factor),
      .i_count_valid (count_valid),
      .o_count_ready (count_ready),
      .i_count       (count),
      .o_corr_valid  (corr_valid),
      .o_corr        (corr)
  );

  function automatic void fail(string what);
    $display("FAIL %s %s at cycle %0d", name, what, cycle);
    errors++;
  endfunction

  // Vectors
  function automatic void read_vectors();
    int                             file;
    string                          line;
    frame_case_t                    entry;
    logic        [      TICK_W-1:0] start_field;
    logic        [      TICK_W-1:0] t_ref_field;
    logic        [ FRAME_LEN_W-1:0] length_field;
    logic        [ RATE_MANT_W-1:0] mant_field;
    logic        [RATE_SHIFT_W-1:0] shift_field;
    logic                           truncated_field;
    logic        [            63:0] value_field;
    logic        [FACTOR_EXP_W-1:0] exp_field;
    logic        [     COUNT_W-1:0] count_field;
    int                             fields;
    bit                             open = 0;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    while (!$feof(
        file
    )) begin
      line = "";
      void'($fgets(line, file));
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      if (line[0] == "F" || line[0] == "S") begin
        if (open) cases.push_back(entry);
        entry.counts.delete();
        entry.corrected.delete();
        entry.limit = '0;
        entry.saturated = line[0] == "S";
        if (entry.saturated) begin
          fields = $sscanf(
              line.substr(
                  2, line.len() - 1
              ),
              "%h %h %h %h %h %h %h %h",
              start_field,
              t_ref_field,
              length_field,
              mant_field,
              shift_field,
              truncated_field,
              value_field,
              exp_field
          );
        end else begin
          fields = $sscanf(
              line.substr(
                  2, line.len() - 1
              ),
              "%h %h %h %h %h %h %h",
              start_field,
              t_ref_field,
              length_field,
              mant_field,
              shift_field,
              truncated_field,
              value_field
          ) + 1;
        end
        if (fields != 8) fail($sformatf("unparsed line '%s'", line));
        entry.desc.index = FRAME_IDX_W'(cases.size());
        entry.desc.start = start_field;
        entry.desc.t_ref = t_ref_field;
        entry.desc.length = length_field;
        entry.desc.rate_mant = mant_field;
        entry.desc.rate_shift = shift_field;
        entry.desc.truncated = truncated_field;
        if (entry.saturated) begin
          entry.limit.mant = FACTOR_MANT_W'(value_field);
          entry.limit.exp = exp_field;
          entry.factor = real'(entry.limit.mant) * 2.0 ** entry.limit.exp;
        end else begin
          entry.factor = $bitstoreal(value_field);
        end
        open = 1;
      end else if (line[0] == "C" && open) begin
        if ($sscanf(line.substr(2, line.len() - 1), "%h %h", count_field, value_field) != 2) begin
          fail($sformatf("unparsed line '%s'", line));
        end
        entry.counts.push_back(count_field);
        entry.corrected.push_back($bitstoreal(value_field));
      end else begin
        fail($sformatf("unparsed line '%s'", line));
      end
    end
    if (open) cases.push_back(entry);
    $fclose(file);
  endfunction

  // One clock edge: record outputs and the count handshake
  task automatic step();
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $finish;
    end
    taken = 1'b0;
    if (!rst_n) begin
      if (count_ready) fail("count ready in reset");
    end else begin
      taken = count_valid && count_ready;
      if (factor_valid) events.push_back('{is_factor: 1'b1, factor: factor, corr: '0});
      if (corr_valid) events.push_back('{is_factor: 1'b0, factor: '0, corr: corr});
    end
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step();
  endtask

  function automatic real corr_value(logic [CORR_W-1:0] value, logic signed [FACTOR_EXP_W-1:0] exp);
    real high;
    real low;
    high = real'(value[CORR_W-1:36]);
    low  = real'(value[35:0]);
    return (high * 2.0 ** 36 + low) * 2.0 ** exp;
  endfunction

  function automatic real relative(real got, real want);
    real difference;
    difference = got - want;
    if (difference < 0.0) difference = -difference;
    return difference / want;
  endfunction

  task automatic wait_event(bit is_factor, int limit, output event_t seen);
    int waited = 0;
    while (events.size() == 0 && waited < limit) begin
      step();
      waited++;
      if (is_factor && events.size() == 0 && rst_n && !busy) fail("not busy before the factor");
    end
    if (events.size() == 0) begin
      fail(is_factor ? "no factor" : "no corrected count");
      seen = '{is_factor: is_factor, factor: '0, corr: '0};
      return;
    end
    seen = events.pop_front();
    if (seen.is_factor != is_factor)
      fail(is_factor ? "count before factor" : "factor before count");
    if (is_factor) begin
      factor_cycles_min = waited < factor_cycles_min ? waited : factor_cycles_min;
      factor_cycles_max = waited > factor_cycles_max ? waited : factor_cycles_max;
    end else begin
      count_cycles_min = waited < count_cycles_min ? waited : count_cycles_min;
      count_cycles_max = waited > count_cycles_max ? waited : count_cycles_max;
    end
  endtask

  function automatic void check_factor(frame_case_t entry, decay_factor_t got);
    real error;
    factors_checked++;
    if (!got.mant[FACTOR_MANT_W-1]) fail($sformatf("factor %h not normalized", got));
    if (entry.saturated) begin
      if (got != entry.limit) fail($sformatf("factor %h, want saturation %h", got, entry.limit));
      return;
    end
    error = relative(real'(got.mant) * 2.0 ** got.exp, entry.factor);
    if (error > worst_factor) worst_factor = error;
    if (!(error < ERROR_LIMIT)) begin
      fail($sformatf("frame %0d factor %h error %g", entry.desc.index, got, error));
    end
  endfunction

  function automatic void check_count(logic [COUNT_W-1:0] value, real want,
                                      decay_factor_t with_factor, logic [CORR_W-1:0] got);
    real error;
    counts_checked++;
    if (got !== CORR_W'(value) * CORR_W'(with_factor.mant)) begin
      fail($sformatf(
           "count %h gave %h, want the exact product with %h", value, got, with_factor.mant));
    end
    if (value == '0) return;
    error = relative(corr_value(got, with_factor.exp), want);
    if (error > worst_count) worst_count = error;
    if (!(error < ERROR_LIMIT)) fail($sformatf("count %h error %g", value, error));
  endfunction

  // Offer a count after a random gap and wait for its handshake
  task automatic offer_count(logic [COUNT_W-1:0] value);
    idle($urandom_range(MAX_GAP));
    count_valid <= 1'b1;
    count <= value;
    do step(); while (!taken);
    count_valid <= 1'b0;
    count <= 'x;
  endtask

  task automatic correct_count(logic [COUNT_W-1:0] value, real want, decay_factor_t with_factor);
    event_t seen;
    offer_count(value);
    wait_event(1'b0, COUNT_CYCLES, seen);
    check_count(value, want, with_factor, seen.corr);
  endtask

  task automatic pulse_start(frame_desc_t frame);
    desc  <= frame;
    start <= 1'b1;
    step();
    start <= 1'b0;
  endtask

  function automatic decay_factor_t unity();
    return '{mant: {1'b1, (FACTOR_MANT_W - 1)'(0)}, exp: -FACTOR_EXP_W'(FACTOR_MANT_W - 1)};
  endfunction

  // Reset while a factor or a count is in flight, then start in the first cycle after reset
  task automatic reset_then_start(frame_desc_t frame, bit during_count);
    if (during_count) begin
      offer_count(COUNT_W'({$urandom, $urandom}));
      idle($urandom_range(8));
    end else begin
      pulse_start(frame);
      idle($urandom_range(1, 150));
    end
    rst_n <= 1'b0;
    idle($urandom_range(1, 3));
    events.delete();
    rst_n <= 1'b1;
    desc  <= frame;
    start <= 1'b1;
    step();
    start <= 1'b0;
    if (factor !== unity()) fail($sformatf("factor %h after reset", factor));
    resets++;
  endtask

  // Last count of a frame offered in the same cycle as the next frame's start
  task automatic count_with_start(logic [COUNT_W-1:0] value, real want, decay_factor_t with_factor,
                                  frame_desc_t next);
    event_t seen;
    while (!count_ready) step();
    count_valid <= 1'b1;
    count <= value;
    desc <= next;
    start <= 1'b1;
    step();
    start <= 1'b0;
    count_valid <= 1'b0;
    if (!taken) fail("count beside a start not taken");
    wait_event(1'b0, COUNT_CYCLES, seen);
    check_count(value, want, with_factor, seen.corr);
    if (factor !== with_factor) fail("factor changed before the next factor");
    overlaps++;
  endtask

  initial begin
    event_t        seen;
    decay_factor_t current;
    frame_case_t   entry;
    int            counts;
    bit            started;
    bit            overlap;

    if (!$value$plusargs("name=%s", name)) name = "decay";
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/decay_vectors.txt";

    rst_n = 1'b0;
    start = 1'b0;
    count_valid = 1'b0;
    count = '0;
    desc = '0;
    read_vectors();
    if (cases.size() == 0) fail("no vectors");

    idle(3);
    rst_n <= 1'b1;
    idle(2);
    if (factor !== unity()) fail($sformatf("factor %h after reset", factor));

    started = 1'b0;
    foreach (cases[k]) begin
      entry  = cases[k];
      counts = entry.counts.size();

      if (started) begin
        started = 1'b0;
      end else if (k % RESET_EVERY == RESET_EVERY - 1) begin
        reset_then_start(entry.desc, k % 2 == 1);
      end else begin
        idle($urandom_range(MAX_GAP));
        pulse_start(entry.desc);
      end

      wait_event(1'b1, FACTOR_CYCLES, seen);
      check_factor(entry, seen.factor);
      current = seen.factor;
      if (factor !== current) fail("factor not held");

      // Every third frame hands its last count over beside the next start
      overlap = k % 3 == 2 && counts != 0 && k + 1 < cases.size() &&
          (k + 1) % RESET_EVERY != RESET_EVERY - 1;
      for (int c = 0; c < counts - int'(overlap); c++) begin
        correct_count(entry.counts[c], entry.corrected[c], current);
      end
      if (overlap) begin
        count_with_start(entry.counts[counts-1], entry.corrected[counts-1], current,
                         cases[k+1].desc);
        started = 1'b1;
      end
    end

    idle(5);
    if (events.size() != 0) fail("unexpected pulses");
    $display("%s: %0d factors and %0d counts, %0d resets, %0d counts beside a start", name,
             factors_checked, counts_checked, resets, overlaps);
    worst_factor_log2 = $ln(worst_factor) / $ln(2.0);
    worst_count_log2  = $ln(worst_count) / $ln(2.0);
    $display("%s: worst relative error 2^%0.2f for F, 2^%0.2f for counts (limit 2^-22)", name,
             worst_factor_log2, worst_count_log2);
    $display("%s: factor %0d to %0d cycles after the start", name, factor_cycles_min,
             factor_cycles_max);
    $display("%s: count result %0d to %0d cycles after the handshake", name, count_cycles_min,
             count_cycles_max);
    if (errors != 0) $display("FAIL %s %0d errors", name, errors);
    else $display("PASS %s", name);
    $finish;
  end

endmodule
