// Unit testbench for cbd_merge_node
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
module tb_cbd_merge_node;
  import cbd_pkg::*;
  import cbd_merge_pkg::*;

  localparam int SIDES = 2;
  localparam int LEFT = 0;
  localparam int RIGHT = 1;
  localparam int QUEUE_DEPTH = 2;
  localparam int CYCLES = 40_000;
  localparam longint unsigned WATCHDOG_CYCLES = 100_000;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            start = 1'b0;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always #1 clk = ~clk;

  // DUT ports
  logic        in_valid                 [SIDES];
  logic        in_ready                 [SIDES];
  logic        in_ready_replace         [SIDES];
  merge_item_t in_item                  [SIDES];
  logic        out_valid;
  logic        out_ready = 1'b0;
  logic        out_ready_replace = 1'b0;
  merge_item_t out_item;

  cbd_merge_node u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
      .i_left_valid         (in_valid[LEFT]),
      .o_left_ready         (in_ready[LEFT]),
      .o_left_ready_replace (in_ready_replace[LEFT]),
      .i_left               (in_item[LEFT]),
      .i_right_valid        (in_valid[RIGHT]),
      .o_right_ready        (in_ready[RIGHT]),
      .o_right_ready_replace(in_ready_replace[RIGHT]),
      .i_right              (in_item[RIGHT]),
      .o_valid              (out_valid),
      .i_ready              (out_ready),
      .i_ready_replace      (out_ready_replace),
      .o_item               (out_item)
  );

  // Stimulus knobs
  int unsigned                      valid_percent = 60;
  int unsigned                      ready_percent = 50;

  // Reference queues, and what was seen
  merge_item_t                      queue               [SIDES] [$];
  logic            [KEY_TIME_W-1:0] next_time           [SIDES];
  longint unsigned                  taken               [SIDES];
  longint unsigned                  replaced            [SIDES];
  longint unsigned                  forwarded = 0;
  longint unsigned                  full_with_bound = 0;
  bit                               running = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_cbd_merge_node: cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit is_light(merge_item_t item);
    return item.kind != MERGE_SINGLE;
  endfunction

  // Keys rise on each side, and the side is the module so that no two keys are equal
  function automatic merge_item_t new_item(int side);
    merge_item_t item;
    int unsigned pick;
    item = '0;
    pick = $urandom_range(99);
    item.kind = pick < 50 ? MERGE_SINGLE : pick < 90 ? MERGE_BOUND : MERGE_LATE;
    next_time[side] += KEY_TIME_W'($urandom_range(6, 1));
    item.key_time = next_time[side];
    item.single.timestamp = TIME_W'(next_time[side]) << 5;
    item.single.module_id = LINK_W'(side);
    item.single.energy = ENERGY_W'($urandom);
    item.single.crystal = CRYSTAL_W'($urandom);
    return item;
  endfunction

  // Checks against the reference, on every edge
  always @(posedge clk) begin
    int first;
    bit fire;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL merge_node watchdog at cycle %0d", cycle);
      $finish;
    end

    if (running) begin
      // Room, and room for a light item behind a queued bound
      for (int side = 0; side < SIDES; side++) begin
        bit room;
        bit bound_tail;
        room       = queue[side].size() < QUEUE_DEPTH;
        bound_tail = queue[side].size() != 0 && queue[side][$].kind == MERGE_BOUND;
        if (!room && bound_tail) full_with_bound++;
        if (in_ready[side] !== room) begin
          fail($sformatf(
               "side %0d: ready %b with %0d queued", side, in_ready[side], queue[side].size()));
        end
        if (in_ready_replace[side] !== (room || bound_tail)) begin
          fail($sformatf(
               "side %0d: ready_replace %b with %0d queued, tail bound %b",
               side,
               in_ready_replace[side],
               queue[side].size(),
               bound_tail
               ));
        end
      end

      // The earlier head goes out once both sides have one
      fire = 1'b0;
      if (out_valid !== (queue[LEFT].size() != 0 && queue[RIGHT].size() != 0)) begin
        fail($sformatf(
             "valid %b with %0d and %0d queued", out_valid, queue[LEFT].size(), queue[RIGHT].size()
             ));
      end else if (out_valid) begin
        first = key_before(item_key(queue[RIGHT][0]), item_key(queue[LEFT][0])) ? RIGHT : LEFT;
        if (out_item !== queue[first][0]) begin
          fail($sformatf("item %h, expected %h", out_item, queue[first][0]));
        end
        fire = is_light(out_item) ? out_ready_replace : out_ready;
        if (fire) begin
          void'(queue[first].pop_front());
          forwarded++;
        end
      end

      // Items taken, a light one replacing a bound at the tail
      for (int side = 0; side < SIDES; side++) begin
        if (in_valid[side] && (is_light(
                in_item[side]
            ) ? in_ready_replace[side] : in_ready[side])) begin
          taken[side]++;
          if (is_light(
                  in_item[side]
              ) && queue[side].size() != 0 && queue[side][$].kind == MERGE_BOUND) begin
            queue[side][$] = in_item[side];
            replaced[side]++;
          end else begin
            queue[side].push_back(in_item[side]);
          end
        end
      end
    end
  end

  // Drivers
  always @(posedge clk) begin
    for (int side = 0; side < SIDES; side++) begin
      if ($urandom_range(99) < valid_percent) begin
        in_valid[side] <= 1'b1;
        in_item[side]  <= new_item(side);
      end else begin
        in_valid[side] <= 1'b0;
      end
    end
    out_ready         <= $urandom_range(99) < ready_percent;
    out_ready_replace <= $urandom_range(99) < ready_percent + 20;
  end

  initial begin
    for (int side = 0; side < SIDES; side++) begin
      in_valid[side]  = 1'b0;
      in_item[side]   = '0;
      next_time[side] = KEY_TIME_W'(1000);
      taken[side]     = 0;
      replaced[side]  = 0;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    @(negedge clk);
    running = 1'b1;

    // Busy and slow downstream, then a fast one
    repeat (CYCLES / 2) @(posedge clk);
    ready_percent = 90;
    valid_percent = 80;
    repeat (CYCLES / 2) @(posedge clk);

    $display("taken %0d/%0d, replaced %0d/%0d, forwarded %0d, %0d cycles full behind a bound",
             taken[LEFT], taken[RIGHT], replaced[LEFT], replaced[RIGHT], forwarded,
             full_with_bound);
    if (replaced[LEFT] == 0 || replaced[RIGHT] == 0) fail("no bound was replaced");
    if (full_with_bound == 0) fail("no queue was full behind a bound");
    if (errors == 0) $display("PASS merge_node");
    else $display("FAIL merge_node %0d errors", errors);
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on PROCASSINIT
// verilator lint_on BLKSEQ
