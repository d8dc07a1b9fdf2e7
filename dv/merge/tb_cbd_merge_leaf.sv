// Unit testbench for the cbd_merge_leaf queue
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
module tb_cbd_merge_leaf;
  import cbd_pkg::*;
  import cbd_merge_pkg::*;

  localparam int LINK_ID = 3;
  localparam int DEPTH = 4;
  localparam int RUNS = 200;
  localparam longint unsigned WATCHDOG_CYCLES = 50_000;

  logic            clk = 1'b0;
  logic            rst_n = 1'b0;
  logic            start = 1'b0;
  logic            run = 1'b0;
  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always #1 clk = ~clk;

  // DUT ports
  logic        item_valid = 1'b0;
  logic        item_ready;
  link_item_t  item = '0;
  logic        out_valid;
  merge_item_t out_item;

  // The tree never takes an item and nothing is judged, so the queue only fills
  cbd_merge_leaf #(
      .LINK_ID(LINK_ID)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_start_time   (TIME_W'(64'h100_0000)),
      .i_run          (run),
      .i_feed_en      (1'b0),
      .i_item_valid   (item_valid),
      .o_item_ready   (item_ready),
      .i_item         (item),
      .i_silent       (1'b0),
      .i_silent_bound ('0),
      .i_stopping     (1'b0),
      .i_stop_bound   ('0),
      .i_wseen        ('0),
      .i_wseen_limit  ('0),
      .i_wseen_late   ('0),
      .i_wseen_clamp  ('0),
      .i_token_key    ('0),
      .o_valid        (out_valid),
      .i_ready        (1'b0),
      .i_ready_replace(1'b0),
      .o_item         (out_item)
  );

  int unsigned     queued = 0;
  bit              checking = 1'b0;
  longint unsigned taken = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_cbd_merge_leaf: cycle %0d: %s", cycle, message);
  endfunction

  // A running leaf takes an item whenever its queue has room, from the first cycle after start
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL merge_leaf watchdog at cycle %0d", cycle);
      $finish;
    end
    if (checking) begin
      if (item_ready !== (queued < DEPTH)) begin
        fail($sformatf("ready %b with %0d queued", item_ready, queued));
      end
      if (item_valid && item_ready) begin
        queued++;
        taken++;
      end
    end
  end

  always @(posedge clk) begin
    item_valid <= $urandom_range(99) < 50;
    item.is_single <= 1'b1;
    item.single.timestamp <= TIME_W'(64'h100_0000) + TIME_W'($urandom_range(5000));
    item.single.module_id <= LINK_W'(LINK_ID);
    item.single.energy <= ENERGY_W'($urandom);
  end

  initial begin
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    run   <= 1'b1;
    repeat (3) @(posedge clk);

    // Each run starts with an empty queue
    repeat (RUNS) begin
      @(negedge clk);
      start    = 1'b1;
      checking = 1'b0;
      @(negedge clk);
      start    = 1'b0;
      queued   = 0;
      checking = 1'b1;
      repeat ($urandom_range(20, 2)) @(negedge clk);
    end

    $display("%0d runs, %0d items taken", RUNS, taken);
    if (taken == 0) fail("no item taken");
    if (errors == 0) $display("PASS merge_leaf");
    else $display("FAIL merge_leaf %0d errors", errors);
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on PROCASSINIT
// verilator lint_on BLKSEQ
