// Unit testbench for cbd_skid
module tb_cbd_skid;

  localparam int WIDTH = 12;
  localparam int ITEMS = 4000;
  localparam int PHASE_CYCLES = 300;
  localparam int WATCHDOG_CYCLES = 60000;

  logic              clk;
  logic              rst_n;
  int                cycle;
  int                errors = 0;
  int                valid_percent;
  int                ready_percent;
  string             name;

  logic              in_valid;
  logic              in_ready;
  logic  [WIDTH-1:0] in_data;
  logic              out_valid;
  logic              out_ready;
  logic  [WIDTH-1:0] out_data;
  logic  [WIDTH-1:0] model                [$];
  int                received = 0;
  int                reset_edges = 0;
  int                since_reset = 0;
  int                full_rate_cycles = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cbd_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  // Reset at start and twice in mid-traffic
  function automatic bit reset_at(int at_cycle);
    return at_cycle < 3 || (at_cycle >= 1100 && at_cycle < 1102) || at_cycle == 2900;
  endfunction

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

  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_edges > 0 && (out_valid || in_ready)) begin
        $display("FAIL %s port active in reset at cycle %0d", name, cycle);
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

      // Occupancy against the model
      if (out_valid != (model.size() != 0) || model.size() > 2) begin
        $display("FAIL %s valid %0d with %0d held at cycle %0d", name, out_valid, model.size(),
                 cycle);
        errors++;
      end
      if (since_reset >= 2 && in_ready != (model.size() < 2)) begin
        $display("FAIL %s ready %0d with %0d held at cycle %0d", name, in_ready, model.size(),
                 cycle);
        errors++;
      end

      full_rate_cycles = (valid_percent == 100 && ready_percent == 100) ? full_rate_cycles + 1 : 0;
      if (full_rate_cycles > 3 && !(out_valid && in_ready)) begin
        $display("FAIL %s bubble at full rate at cycle %0d", name, cycle);
        errors++;
      end

      // Pop, then push
      if (out_valid && out_ready) begin
        if (model.size() == 0 || out_data != model[0]) begin
          $display("FAIL %s got %h at cycle %0d", name, out_data, cycle);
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

      if (!in_valid || in_ready) begin
        in_valid <= $urandom_range(99) < valid_percent;
        in_data  <= WIDTH'($urandom);
      end
      out_ready <= $urandom_range(99) < ready_percent;
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "cbd_skid";
    cycle = 0;
    rst_n = 1'b0;
    valid_percent = 100;
    ready_percent = 100;

    while (received < ITEMS && cycle < WATCHDOG_CYCLES) @(posedge clk);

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
