// Unit testbench for cbd_fifo
module tb_cbd_fifo;

  localparam int NUM_DUTS = 4;
  localparam int DEPTHS[NUM_DUTS] = '{4, 5, 1, 16};
  localparam int WIDTH = 16;
  localparam int ITEMS = 3000;
  localparam int PHASE_CYCLES = 400;
  localparam int WATCHDOG_CYCLES = 60000;

  logic  clk;
  logic  rst_n;
  int    cycle;
  int    errors;
  int    valid_percent;
  int    ready_percent;
  bit    full_rate;
  string name;
  bit    done[NUM_DUTS] = '{default: 1'b0};

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reset at start and twice in mid-traffic
  function automatic bit reset_at(int at_cycle);
    return at_cycle < 4 || (at_cycle >= 1500 && at_cycle < 1503) || at_cycle == 3100;
  endfunction

  // Traffic phases, the first one at full rate
  function automatic int pick_percent();
    int choices[4] = '{10, 50, 90, 100};
    return choices[$urandom_range(3)];
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_n <= !reset_at(cycle + 1);
    if ((cycle + 1) % PHASE_CYCLES == 0) begin
      valid_percent <= pick_percent();
      ready_percent <= pick_percent();
    end
  end

  assign full_rate = valid_percent == 100 && ready_percent == 100;

  for (genvar dut = 0; dut < NUM_DUTS; dut++) begin : g_dut
    localparam int DEPTH = DEPTHS[dut];
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

    logic                   in_valid;
    logic                   in_ready;
    logic [      WIDTH-1:0] in_data;
    logic                   out_valid;
    logic                   out_ready;
    logic [      WIDTH-1:0] out_data;
    logic [COUNT_WIDTH-1:0] count;
    logic [      WIDTH-1:0] model                [$];
    int                     received = 0;
    int                     reset_edges = 0;
    int                     since_reset = 0;
    int                     full_rate_cycles = 0;

    cbd_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (clk),
        .i_rst_n(rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );

    always @(posedge clk) begin
      if (!rst_n) begin
        // Nothing may be offered or accepted once reset has been seen
        if (reset_edges > 0 && (out_valid || in_ready)) begin
          $display("FAIL %s depth %0d: port active in reset at cycle %0d", name, DEPTH, cycle);
          errors++;
        end
        reset_edges++;
        since_reset = 0;
        full_rate_cycles = 0;
        model.delete();
        in_valid  <= 1'b1;
        in_data   <= WIDTH'($urandom);
        out_ready <= 1'b1;
      end else begin
        reset_edges = 0;
        since_reset++;

        // State against the model
        if (count != COUNT_WIDTH'(model.size()) || out_valid != (model.size() != 0)) begin
          $display("FAIL %s depth %0d: count %0d valid %0d, model holds %0d at cycle %0d", name,
                   DEPTH, count, out_valid, model.size(), cycle);
          errors++;
        end
        if (since_reset >= 2 && in_ready != (model.size() != DEPTH)) begin
          $display("FAIL %s depth %0d: ready %0d with %0d entries at cycle %0d", name, DEPTH,
                   in_ready, model.size(), cycle);
          errors++;
        end

        // Full rate needs a transfer every cycle once the pipe is primed
        full_rate_cycles = full_rate ? full_rate_cycles + 1 : 0;
        if (DEPTH >= 2 && full_rate_cycles > 4 && !(out_valid && in_ready)) begin
          $display("FAIL %s depth %0d: bubble at full rate at cycle %0d", name, DEPTH, cycle);
          errors++;
        end

        // Pop, then push
        if (out_valid && out_ready) begin
          if (model.size() == 0 || out_data != model[0]) begin
            $display("FAIL %s depth %0d: got %h at cycle %0d", name, DEPTH, out_data, cycle);
            errors++;
          end
          if (model.size() != 0) begin
            void'(model.pop_front());
          end
          received++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
        end

        // Drive the next cycle, holding an offer until it is taken
        if (!in_valid || in_ready) begin
          in_valid <= $urandom_range(99) < valid_percent;
          in_data  <= WIDTH'($urandom);
        end
        out_ready <= $urandom_range(99) < ready_percent;
      end

      done[dut] <= received >= ITEMS;
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "cbd_fifo";
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    valid_percent = 100;
    ready_percent = 100;

    while (!(done.and()) && cycle < WATCHDOG_CYCLES) @(posedge clk);

    if (cycle >= WATCHDOG_CYCLES) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
    end else if (errors != 0) begin
      $display("FAIL %s %0d errors", name, errors);
    end else begin
      $display("PASS %s", name);
    end
    $finish;
  end

endmodule
