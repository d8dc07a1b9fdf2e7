// Unit testbench for cbd_ctrl
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off UNUSEDPARAM
// verilator lint_off PROCASSINIT
module tb_cbd_ctrl;
  import cbd_pkg::*;

  parameter int NUM_LINKS = 32;
  parameter int WINDOW_DEPTH = 32;
  parameter int DELAY_DEPTH = 128;

  localparam int ADDR_W = 16;
  localparam logic [FRAME_LEN_W-1:0] FRAME_LEN_MIN = 40'd450_000;
  localparam longint unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [31:0] LINK_MASK = 32'((64'd1 << NUM_LINKS) - 1);
  localparam int RANDOM_OPS = 600;

  // Offsets from the register map
  localparam int REG_ID = 'h000;
  localparam int REG_BUILD = 'h004;
  localparam int REG_CONTROL = 'h010;
  localparam int REG_COMMAND = 'h014;
  localparam int REG_STATUS = 'h018;
  localparam int REG_IRQ_STATUS = 'h020;
  localparam int REG_IRQ_ENABLE = 'h024;
  localparam int REG_LINK_ENABLE = 'h030;
  localparam int REG_SILENT_TIMEOUT = 'h034;
  localparam int REG_LATENESS = 'h038;
  localparam int REG_FLUSH_TIMEOUT = 'h03C;
  localparam int REG_TIME_SET_LO = 'h040;
  localparam int REG_TIME_SET_HI = 'h044;
  localparam int REG_TIME_NOW_LO = 'h048;
  localparam int REG_TIME_NOW_HI = 'h04C;
  localparam int REG_WMARK_LO = 'h050;
  localparam int REG_WMARK_HI = 'h054;
  localparam int REG_FRAME_INDEX = 'h058;
  localparam int REG_LM_BASE_LO = 'h100;
  localparam int REG_FR_BASE_LO = 'h120;
  localparam int RING_BASE_HI = 'h4;
  localparam int RING_SIZE = 'h8;
  localparam int RING_RD_PTR = 'hC;
  localparam int RING_WR_PTR = 'h10;
  localparam int REG_ENERGY = 'h200;
  localparam int REG_PILEUP = 'h204;
  localparam int REG_WINDOW = 'h208;
  localparam int REG_DELAY = 'h20C;
  localparam int REG_POLICY = 'h210;
  localparam int REG_FRAME_LENGTH_LO = 'h214;
  localparam int REG_FRAME_LENGTH_HI = 'h218;
  localparam int REG_FRAME_START_LO = 'h21C;
  localparam int REG_FRAME_START_HI = 'h220;
  localparam int REG_T_REF_LO = 'h224;
  localparam int REG_T_REF_HI = 'h228;
  localparam int REG_RATE_MANT = 'h22C;
  localparam int REG_RATE_SHIFT = 'h230;
  localparam int REG_APPLY_TIME_LO = 'h234;
  localparam int REG_APPLY_TIME_HI = 'h238;
  localparam int ACTIVE_OFFSET = 'h100;
  localparam int REG_ACCEPT = 'h400;
  localparam int REG_ACTIVE_ACCEPT = 'h480;
  localparam int REG_MALFORMED = 'h800;
  localparam int REG_FRAME_RECORDS_LOST = 'h880;
  localparam int REG_FRAMES_WRITTEN = 'h884;
  localparam int SHADOW_WORDS = 15;

  // Bits
  localparam logic [31:0] CMD_ARM = 32'h1;
  localparam logic [31:0] CMD_TIME_LOAD = 32'h2;
  localparam logic [31:0] CMD_DMA_ERROR_CLEAR = 32'h4;
  localparam logic [31:0] ST_RUNNING = 32'h01;
  localparam logic [31:0] ST_STOPPING = 32'h02;
  localparam logic [31:0] ST_ARMED = 32'h04;
  localparam logic [31:0] ST_DMA_IDLE = 32'h08;
  localparam logic [31:0] ST_DMA_ERROR = 32'h10;
  localparam logic [31:0] ST_CLOSING = 32'h20;
  localparam int IRQ_APPLIED = 0;
  localparam int IRQ_ARM_REFUSED = 1;
  localparam int IRQ_FRAME_WRITTEN = 2;
  localparam int IRQ_DMA_ERROR = 3;
  localparam int IRQ_FRAME_RECORD_LOST = 4;
  localparam int IRQ_SYNC_MISMATCH = 5;
  localparam int IRQ_STOPPED = 6;

  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C
  } access_e;

  typedef struct {
    string           name;
    int              offset;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;
    bit              fixed;
  } reg_entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  string test_name = "ctrl";

  always #1 clk = ~clk;

  // AXI4-Lite master
  logic                                        awvalid = 1'b0;
  logic                                        awready;
  logic        [    ADDR_W-1:0]                awaddr = '0;
  logic                                        wvalid = 1'b0;
  logic                                        wready;
  logic        [          31:0]                wdata = '0;
  logic        [           3:0]                wstrb = '0;
  logic                                        bvalid;
  logic                                        bready = 1'b0;
  logic        [           1:0]                bresp;
  logic                                        arvalid = 1'b0;
  logic                                        arready;
  logic        [    ADDR_W-1:0]                araddr = '0;
  logic                                        rvalid;
  logic                                        rready = 1'b0;
  logic        [          31:0]                rdata;
  logic        [           1:0]                rresp;

  // Unit outputs
  logic                                        run;
  logic                                        start;
  logic                                        stopping;
  logic                                        stop;
  tick_t                                       stop_time;
  logic        [ NUM_LINKS-1:0]                link_enable;
  direct_cfg_t                                 direct;
  tick_t                                       time_set;
  logic                                        time_load;
  acq_set_t                                    shadow_set;
  logic        [ NUM_LINKS-1:0][NUM_LINKS-1:0] shadow_accept;
  logic                                        armed;
  tick_t                                       apply_time;
  ring_cfg_t                                   lm_cfg;
  ring_cfg_t                                   fr_cfg;
  logic                                        dma_error_clear;
  logic                                        irq;

  // Surroundings
  tick_t                                       now;
  logic                                        stopped = 1'b0;
  logic                                        sync_mismatch = 1'b0;
  logic                                        apply_inserted = 1'b0;
  logic                                        apply_done = 1'b0;
  logic                                        bind_done = 1'b0;
  time_t                                       wmark = '0;
  logic                                        arm_req;
  logic                                        arm_answer;
  logic                                        arm_ok;
  frame_view_t                                 view = '0;
  logic        [RING_PTR_W-1:0]                lm_wr_ptr = '0;
  logic        [RING_PTR_W-1:0]                fr_wr_ptr = '0;
  logic                                        dma_idle = 1'b1;
  logic                                        dma_error = 1'b0;
  logic        [ NUM_LINKS-1:0]                malformed = '0;
  logic                                        frame_written = 1'b0;
  logic                                        frame_rec_lost = 1'b0;

  cbd_ctrl #(
      .NUM_LINKS    (NUM_LINKS),
      .WINDOW_DEPTH (WINDOW_DEPTH),
      .DELAY_DEPTH  (DELAY_DEPTH),
      .ADDR_W       (ADDR_W),
      .FRAME_LEN_MIN(FRAME_LEN_MIN)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_awvalid        (awvalid),
      .o_awready        (awready),
      .i_awaddr         (awaddr),
      .i_wvalid         (wvalid),
      .o_wready         (wready),
      .i_wdata          (wdata),
      .i_wstrb          (wstrb),
      .o_bvalid         (bvalid),
      .i_bready         (bready),
      .o_bresp          (bresp),
      .i_arvalid        (arvalid),
      .o_arready        (arready),
      .i_araddr         (araddr),
      .o_rvalid         (rvalid),
      .i_rready         (rready),
      .o_rdata          (rdata),
      .o_rresp          (rresp),
      .o_run            (run),
      .o_start          (start),
      .o_stopping       (stopping),
      .o_stop           (stop),
      .o_stop_time      (stop_time),
      .i_stopped        (stopped),
      .o_link_enable    (link_enable),
      .o_direct         (direct),
      .o_time_set       (time_set),
      .o_time_load      (time_load),
      .i_now            (now),
      .i_sync_mismatch  (sync_mismatch),
      .o_shadow_set     (shadow_set),
      .o_shadow_accept  (shadow_accept),
      .o_arm_req        (arm_req),
      .i_arm_answer     (arm_answer),
      .i_arm_ok         (arm_ok),
      .o_armed          (armed),
      .o_apply_time     (apply_time),
      .i_apply_inserted (apply_inserted),
      .i_apply_done     (apply_done),
      .i_bind_done      (bind_done),
      .i_wmark          (wmark),
      .i_view           (view),
      .o_lm_cfg         (lm_cfg),
      .o_fr_cfg         (fr_cfg),
      .i_lm_wr_ptr      (lm_wr_ptr),
      .i_fr_wr_ptr      (fr_wr_ptr),
      .i_dma_idle       (dma_idle),
      .i_dma_error      (dma_error),
      .o_dma_error_clear(dma_error_clear),
      .i_malformed      (malformed),
      .i_frame_written  (frame_written),
      .i_frame_rec_lost (frame_rec_lost),
      .o_irq            (irq)
  );

  // Local time base, loaded the cycle after o_time_load like the accountant's
  always @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else if (time_load) begin
      now <= time_set;
    end else begin
      now <= now + TICK_W'(1);
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("FAIL %s: cycle %0d: %s", test_name, cycle, message);
  endfunction

  // Edge monitor. It runs before the registers update, so it sees the values of the cycle that
  // ends at this edge, which that edge's cycle number labels.
  longint unsigned                                aw_count = 0;
  longint unsigned                                w_count = 0;
  longint unsigned                                b_count = 0;
  longint unsigned                                ar_count = 0;
  longint unsigned                                r_count = 0;
  longint unsigned                                aw_cycle = 0;
  longint unsigned                                w_cycle = 0;
  longint unsigned                                b_cycle = 0;
  longint unsigned                                ar_cycle = 0;
  logic            [          1:0]                last_bresp = '0;
  logic            [         31:0]                last_rdata = '0;
  logic            [          1:0]                last_rresp = '0;
  int unsigned                                    start_count = 0;
  int unsigned                                    stop_count = 0;
  int unsigned                                    time_load_count = 0;
  int unsigned                                    error_clear_count = 0;
  longint unsigned                                start_cycle = 0;
  tick_t                                          start_now = '0;
  acq_set_t                                       start_set;
  logic            [NUM_LINKS-1:0][NUM_LINKS-1:0] start_accept;
  tick_t                                          load_value = '0;
  logic                                           start_prev = 1'b0;
  logic                                           irq_prev = 1'b0;
  longint unsigned                                irq_fall_cycle = 0;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
    if (!rst_n) begin
      if (awready || wready || arready || bvalid || rvalid) fail("handshake signal high in reset");
      start_prev = 1'b0;
    end else begin
      if (awvalid && awready) begin
        aw_count++;
        aw_cycle = cycle;
      end
      if (wvalid && wready) begin
        w_count++;
        w_cycle = cycle;
      end
      if (bvalid && bready) begin
        b_count++;
        b_cycle = cycle;
        last_bresp = bresp;
      end
      if (arvalid && arready) begin
        ar_count++;
        ar_cycle = cycle;
      end
      if (rvalid && rready) begin
        r_count++;
        last_rdata = rdata;
        last_rresp = rresp;
      end
      if (start) begin
        start_count++;
        start_cycle  = cycle;
        start_now    = now;
        start_set    = shadow_set;
        start_accept = shadow_accept;
        if (run) fail("o_run high in the start cycle");
      end
      if (start_prev && !run) fail("o_run not high the cycle after o_start");
      if (stop) begin
        stop_count++;
        if (stop_time != now) begin
          fail($sformatf("stop time 0x%0h, local time 0x%0h", stop_time, now));
        end
        if (run || !stopping) fail("o_stop without o_run low and o_stopping high");
      end
      if (time_load) begin
        time_load_count++;
        load_value = time_set;
      end
      if (dma_error_clear) error_clear_count++;
      if (irq_prev && !irq) irq_fall_cycle = cycle;
      start_prev = start;
    end
    irq_prev = irq;
    cycle++;
  end

  // Merge root stand-in. It answers an arm four cycles after the request, against W of the cycle
  // after it. A test can move W in the request cycle, as traffic would.
  logic  [3:0] arm_pipe_r = '0;
  logic        arm_verdict_r = 1'b0;
  logic        move_at_request = 1'b0;
  time_t       wmark_at_request = '0;
  int unsigned arm_request_count = 0;

  always @(posedge clk) begin
    arm_pipe_r <= {arm_pipe_r[2:0], arm_req && rst_n};
    if (arm_pipe_r[0]) begin
      automatic time_t diff = wmark - {apply_time, 7'd0};
      arm_verdict_r <= diff[TIME_W-1];
    end
    if (arm_req && rst_n) begin
      arm_request_count++;
      if (move_at_request) wmark = wmark_at_request;
    end
  end

  assign arm_answer = arm_pipe_r[3];
  assign arm_ok     = arm_verdict_r;

  // AXI4-Lite transfers. One engine process drives the write channels and one the read channels,
  // and the test tasks only hand them a request, so that every call site stays small. Requests
  // start and finish at a falling edge.
  task automatic send_address(input int addr, input int delay);
    longint unsigned seen;
    repeat (delay) @(negedge clk);
    seen    = aw_count;
    awvalid = 1'b1;
    awaddr  = ADDR_W'(addr);
    while (aw_count == seen) @(negedge clk);
    awvalid = 1'b0;
  endtask

  task automatic send_data(input logic [31:0] data, input logic [3:0] strb, input int delay);
    longint unsigned seen;
    repeat (delay) @(negedge clk);
    seen   = w_count;
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    while (w_count == seen) @(negedge clk);
    wvalid = 1'b0;
  endtask

  int           write_addr;
  logic  [31:0] write_data;
  logic  [ 3:0] write_strb;
  int           write_delays   [3];
  logic  [ 1:0] write_resp;
  bit           write_check;
  logic  [ 1:0] write_expect;
  event         write_kick;
  event         write_finished;

  int           read_addr;
  int           read_delays    [2];
  logic  [31:0] read_data;
  logic  [ 1:0] read_resp;
  bit           read_check;
  logic  [31:0] read_expect;
  string        read_what;
  event         read_kick;
  event         read_finished;

  initial begin : write_engine
    longint unsigned seen;
    forever begin
      @(write_kick);
      fork
        send_address(write_addr, write_delays[0]);
        send_data(write_data, write_strb, write_delays[1]);
      join
      repeat (write_delays[2]) @(negedge clk);
      seen   = b_count;
      bready = 1'b1;
      while (b_count == seen) @(negedge clk);
      bready     = 1'b0;
      write_resp = last_bresp;
      if (write_check && write_resp != write_expect) begin
        fail($sformatf("write 0x%08h to 0x%03h answered %0d", write_data, write_addr, write_resp));
      end
      ->write_finished;
    end
  end

  initial begin : read_engine
    longint unsigned seen;
    forever begin
      @(read_kick);
      repeat (read_delays[0]) @(negedge clk);
      seen    = ar_count;
      arvalid = 1'b1;
      araddr  = ADDR_W'(read_addr);
      while (ar_count == seen) @(negedge clk);
      arvalid = 1'b0;
      repeat (read_delays[1]) @(negedge clk);
      seen   = r_count;
      rready = 1'b1;
      while (r_count == seen) @(negedge clk);
      rready    = 1'b0;
      read_data = last_rdata;
      read_resp = last_rresp;
      if (read_check && read_resp != OKAY) begin
        fail($sformatf("read of 0x%03h answered %0d", read_addr, read_resp));
      end else if (read_check && read_data != read_expect) begin
        fail(
            $sformatf(
            "%s: 0x%03h reads 0x%08h, expected 0x%08h", read_what, read_addr, read_data, read_expect
            ));
      end
      ->read_finished;
    end
  end

  task automatic axi_write(input int addr, input logic [31:0] data, output logic [1:0] resp,
                           input logic [3:0] strb = 4'hF, input int aw_delay = 0,
                           input int w_delay = 0, input int b_delay = 0);
    write_addr   = addr;
    write_data   = data;
    write_strb   = strb;
    write_delays = '{aw_delay, w_delay, b_delay};
    write_check  = 1'b0;
    ->write_kick;
    @(write_finished);
    resp = write_resp;
  endtask

  task automatic write_expecting(input int addr, input logic [31:0] data, input logic [1:0] resp);
    write_addr   = addr;
    write_data   = data;
    write_strb   = 4'hF;
    write_delays = '{0, 0, 0};
    write_check  = 1'b1;
    write_expect = resp;
    ->write_kick;
    @(write_finished);
  endtask

  task automatic write_ok(input int addr, input logic [31:0] data);
    write_expecting(addr, data, OKAY);
  endtask

  task automatic write_refused(input int addr, input logic [31:0] data);
    write_expecting(addr, data, SLVERR);
  endtask

  task automatic axi_read(input int addr, output logic [31:0] data, output logic [1:0] resp,
                          input int ar_delay = 0, input int r_delay = 0);
    read_addr   = addr;
    read_delays = '{ar_delay, r_delay};
    read_check  = 1'b0;
    ->read_kick;
    @(read_finished);
    data = read_data;
    resp = read_resp;
  endtask

  task automatic expect_reg(input int addr, input logic [31:0] expected, input string what);
    read_addr   = addr;
    read_delays = '{0, 0};
    read_check  = 1'b1;
    read_expect = expected;
    read_what   = what;
    ->read_kick;
    @(read_finished);
  endtask

  task automatic read_reg(input int addr, output logic [31:0] data);
    read_addr   = addr;
    read_delays = '{0, 0};
    read_check  = 1'b0;
    ->read_kick;
    @(read_finished);
    data = read_data;
    if (read_resp != OKAY) fail($sformatf("read of 0x%03h answered %0d", addr, read_resp));
  endtask

  task automatic pulse(ref logic signal);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n          = 1'b0;
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    bready         = 1'b0;
    arvalid        = 1'b0;
    rready         = 1'b0;
    stopped        = 1'b0;
    sync_mismatch  = 1'b0;
    apply_inserted = 1'b0;
    apply_done     = 1'b0;
    bind_done      = 1'b0;
    wmark          = '0;
    view           = '0;
    lm_wr_ptr      = '0;
    fr_wr_ptr      = '0;
    dma_idle       = 1'b1;
    dma_error      = 1'b0;
    malformed      = '0;
    frame_written  = 1'b0;
    frame_rec_lost = 1'b0;
    idle(3);
    rst_n = 1'b1;
  endtask

  // Register map as specified
  reg_entry_t map      [$];
  int         map_index[int];

  function automatic void add(string name, int offset, access_e access, logic [31:0] reset,
                              logic [31:0] mask, bit fixed = 1'b1);
    reg_entry_t entry;
    entry.name = name;
    entry.offset = offset;
    entry.access = access;
    entry.reset = reset;
    entry.mask = mask;
    entry.fixed = fixed;
    map_index[offset] = map.size();
    map.push_back(entry);
  endfunction

  string set_names[SHADOW_WORDS] = '{
      "ENERGY",
      "PILEUP",
      "WINDOW",
      "DELAY",
      "POLICY",
      "FRAME_LENGTH_LO",
      "FRAME_LENGTH_HI",
      "FRAME_START_LO",
      "FRAME_START_HI",
      "T_REF_LO",
      "T_REF_HI",
      "RATE_MANT",
      "RATE_SHIFT",
      "APPLY_TIME_LO",
      "APPLY_TIME_HI"
  };
  logic [31:0] set_resets[SHADOW_WORDS] = '{
      32'h03FF_0000,
      32'd1,
      32'd230,
      32'd14400,
      32'd0,
      32'd450_000_000,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0,
      32'd0
  };
  logic [31:0] set_masks[SHADOW_WORDS] = '{
      32'h03FF_03FF,
      32'h1,
      32'h7FF,
      32'h7FFF,
      32'h3,
      32'hFFFF_FFFF,
      32'hFF,
      32'hFFFF_FFFF,
      32'h1_FFFF,
      32'hFFFF_FFFF,
      32'h1_FFFF,
      32'hFFFF_FFFF,
      32'h7F,
      32'hFFFF_FFFF,
      32'h1_FFFF
  };

  function automatic void build_map();
    string ring_names[2] = '{"LM", "FR"};
    int    ring_bases[2] = '{REG_LM_BASE_LO, REG_FR_BASE_LO};
    add("ID", REG_ID, ACC_RO, 32'h4342_4430, '1);
    add("BUILD", REG_BUILD, ACC_RO, {16'(DELAY_DEPTH), 8'(WINDOW_DEPTH), 8'(NUM_LINKS)}, '1);
    add("CONTROL", REG_CONTROL, ACC_RW, 32'd0, 32'h1);
    add("COMMAND", REG_COMMAND, ACC_WO, 32'd0, 32'h0);
    add("STATUS", REG_STATUS, ACC_RO, ST_DMA_IDLE, 32'h3F);
    add("IRQ_STATUS", REG_IRQ_STATUS, ACC_W1C, 32'd0, 32'h7F);
    add("IRQ_ENABLE", REG_IRQ_ENABLE, ACC_RW, 32'd0, 32'h7F);
    add("LINK_ENABLE", REG_LINK_ENABLE, ACC_RW, LINK_MASK, LINK_MASK);
    add("SILENT_TIMEOUT", REG_SILENT_TIMEOUT, ACC_RW, 32'd256, 32'hF_FFFF);
    add("LATENESS", REG_LATENESS, ACC_RW, 32'd1024, 32'hFFFF);
    add("FLUSH_TIMEOUT", REG_FLUSH_TIMEOUT, ACC_RW, 32'd256, 32'hFFFF);
    add("TIME_SET_LO", REG_TIME_SET_LO, ACC_RW, 32'd0, 32'hFFFF_FFFF);
    add("TIME_SET_HI", REG_TIME_SET_HI, ACC_RW, 32'd0, 32'h1_FFFF);
    add("TIME_NOW_LO", REG_TIME_NOW_LO, ACC_RO, 32'd0, 32'hFFFF_FFFF, 1'b0);
    add("TIME_NOW_HI", REG_TIME_NOW_HI, ACC_RO, 32'd0, 32'h1_FFFF, 1'b0);
    add("WMARK_LO", REG_WMARK_LO, ACC_RO, 32'd0, 32'hFFFF_FFFF, 1'b0);
    add("WMARK_HI", REG_WMARK_HI, ACC_RO, 32'd0, 32'hFF_FFFF, 1'b0);
    add("FRAME_INDEX", REG_FRAME_INDEX, ACC_RO, 32'd0, 32'hFFFF_FFFF);
    for (int ring = 0; ring < 2; ring++) begin
      add({ring_names[ring], "_BASE_LO"}, ring_bases[ring], ACC_RW, 32'd0, 32'hFFFF_FFF0);
      add({ring_names[ring], "_BASE_HI"}, ring_bases[ring] + RING_BASE_HI, ACC_RW, 32'd0, '1);
      add({ring_names[ring], "_SIZE"}, ring_bases[ring] + RING_SIZE, ACC_RW, 32'd0, 32'hFF_FFFF);
      add({ring_names[ring], "_RD_PTR"}, ring_bases[ring] + RING_RD_PTR, ACC_RW, 32'd0,
          32'hFF_FFFF);
      add({ring_names[ring], "_WR_PTR"}, ring_bases[ring] + RING_WR_PTR, ACC_RO, 32'd0,
          32'hFF_FFFF);
    end
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      add(set_names[word], REG_ENERGY + 4 * word, ACC_RW, set_resets[word], set_masks[word]);
    end
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      add({"ACTIVE_", set_names[word]}, REG_ENERGY + ACTIVE_OFFSET + 4 * word, ACC_RO,
          set_resets[word], set_masks[word]);
    end
    for (int row = 0; row < NUM_LINKS; row++) begin
      add($sformatf("ACCEPT(%0d)", row), REG_ACCEPT + 4 * row, ACC_RW, LINK_MASK, LINK_MASK);
    end
    for (int row = 0; row < NUM_LINKS; row++) begin
      add($sformatf("ACTIVE_ACCEPT(%0d)", row), REG_ACTIVE_ACCEPT + 4 * row, ACC_RO, LINK_MASK,
          LINK_MASK);
    end
    for (int link = 0; link < NUM_LINKS; link++) begin
      add($sformatf("MALFORMED(%0d)", link), REG_MALFORMED + 4 * link, ACC_RO, 32'd0, '1);
    end
    add("FRAME_RECORDS_LOST", REG_FRAME_RECORDS_LOST, ACC_RO, 32'd0, '1);
    add("FRAMES_WRITTEN", REG_FRAMES_WRITTEN, ACC_RO, 32'd0, '1);
  endfunction

  // Whether a write of this value is allowed while stopped, idle and unlocked
  function automatic bit value_allowed(int offset, logic [31:0] value);
    logic [23:0] size;
    size = value[23:0];
    if (offset == REG_SILENT_TIMEOUT) return value[19:0] >= 20'(SILENT_TIMEOUT_MIN);
    if (offset == REG_LM_BASE_LO + RING_SIZE || offset == REG_FR_BASE_LO + RING_SIZE) begin
      return size == '0 || size >= 24'd16;
    end
    return 1'b1;
  endfunction

  // A valid shadow set, written word by word
  logic [31:0] set_words[SHADOW_WORDS];

  task automatic write_set(input logic [31:0] words[SHADOW_WORDS]);
    for (int word = 0; word < SHADOW_WORDS; word++) write_ok(REG_ENERGY + 4 * word, words[word]);
  endtask

  task automatic expect_active(input logic [31:0] words[SHADOW_WORDS], input string what);
    for (int word = 0; word < SHADOW_WORDS; word++) begin
      expect_reg(REG_ENERGY + ACTIVE_OFFSET + 4 * word, words[word] & set_masks[word], what);
    end
  endtask

  function automatic void default_set(tick_t frame_start, tick_t apply);
    set_words = set_resets;
    set_words[7] = frame_start[31:0];
    set_words[8] = 32'(frame_start[TICK_W-1:32]);
    set_words[13] = apply[31:0];
    set_words[14] = 32'(apply[TICK_W-1:32]);
  endfunction

  function automatic acq_set_t set_of(logic [31:0] words[SHADOW_WORDS]);
    acq_set_t set;
    set.energy_low    = words[0][9:0];
    set.energy_high   = words[0][25:16];
    set.pileup_reject = words[1][0];
    set.window        = words[2][10:0];
    set.delay         = words[3][14:0];
    set.policy        = policy_e'(words[4][1:0]);
    set.frame_length  = {words[6][7:0], words[5]};
    set.frame_start   = {words[8][16:0], words[7]};
    set.t_ref         = {words[10][16:0], words[9]};
    set.rate_mant     = words[11];
    set.rate_shift    = words[12][6:0];
    return set;
  endfunction

  // Start a run whose frame 0 begins a little ahead of the local time
  task automatic start_run();
    int unsigned starts;
    default_set(now + TICK_W'(200), now + TICK_W'(1_000_000));
    write_set(set_words);
    starts = start_count;
    write_ok(REG_CONTROL, 32'd1);
    if (start_count != starts + 1) fail("accepted start without one o_start");
    idle(1);
  endtask

  task automatic stop_run();
    write_ok(REG_CONTROL, 32'd0);
    idle(2);
    pulse(stopped);
    idle(1);
  endtask

  task automatic clear_irqs();
    write_ok(REG_IRQ_STATUS, 32'h7F);
  endtask

  // Tests

  // Requests held through reset are taken in the first cycle after it
  task automatic test_first_cycle();
    logic            [31:0] data;
    longint unsigned        release_cycle;
    longint unsigned        seen_ar;
    longint unsigned        seen_aw;
    longint unsigned        seen_w;

    test_name = "first cycle after reset";
    @(negedge clk);
    rst_n   = 1'b0;
    arvalid = 1'b1;
    araddr  = ADDR_W'(REG_LATENESS);
    awvalid = 1'b1;
    awaddr  = ADDR_W'(REG_LATENESS);
    wvalid  = 1'b1;
    wdata   = 32'd77;
    wstrb   = 4'hF;
    idle(4);
    seen_ar       = ar_count;
    seen_aw       = aw_count;
    seen_w        = w_count;
    release_cycle = cycle;
    rst_n         = 1'b1;
    @(negedge clk);
    if (ar_count != seen_ar + 1 || ar_cycle != release_cycle) fail("read not taken at once");
    if (aw_count != seen_aw + 1 || aw_cycle != release_cycle)
      fail("write address not taken at once");
    if (w_count != seen_w + 1 || w_cycle != release_cycle) fail("write data not taken at once");
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    seen_ar = r_count;
    rready  = 1'b1;
    while (r_count == seen_ar) @(negedge clk);
    rready = 1'b0;
    if (last_rresp != OKAY || last_rdata != 32'd1024) fail("read in the first cycle saw the write");
    seen_w = b_count;
    bready = 1'b1;
    while (b_count == seen_w) @(negedge clk);
    bready = 1'b0;
    if (last_bresp != OKAY) fail("write in the first cycle refused");
    expect_reg(REG_LATENESS, 32'd77, "write in the first cycle");
    read_reg(REG_ID, data);
  endtask

  // Every offset: mapped ones answer OKAY and are printed for the header check
  task automatic test_map();
    logic [31:0] data;
    logic [ 1:0] resp;
    int          hits = 0;

    test_name = "map";
    reset_dut();
    for (int offset = 0; offset < 'h1000; offset += 4) begin
      axi_read(offset, data, resp);
      if (resp == OKAY) begin
        hits++;
        if (map_index.exists(offset)) begin
          $display("REG %s 0x%03h", map[map_index[offset]].name, offset);
        end else begin
          $display("REG ? 0x%03h", offset);
          fail($sformatf("unmapped offset 0x%03h answers OKAY", offset));
        end
      end else if (resp != SLVERR) begin
        fail($sformatf("offset 0x%03h answered %0d", offset, resp));
      end else if (map_index.exists(offset)) begin
        fail($sformatf("%s at 0x%03h answers SLVERR", map[map_index[offset]].name, offset));
      end
      if (data != '0 && resp != OKAY) fail("SLVERR read with nonzero data");
    end
    if (hits != map.size()) fail($sformatf("%0d offsets answer, map has %0d", hits, map.size()));
    foreach (map[index]) begin
      if (map[index].fixed && map[index].access != ACC_WO) begin
        read_reg(map[index].offset, data);
        $display("RESET %s 0x%08h", map[index].name, data);
      end
    end
    for (int page = 1; page < 16; page++) begin
      axi_read(page * 'h1000 + REG_ID, data, resp);
      if (resp != SLVERR) fail($sformatf("page %0d aliases the map", page));
    end
  endtask

  task automatic test_reset_values();
    test_name = "reset values";
    reset_dut();
    foreach (map[index]) begin
      if (map[index].fixed) expect_reg(map[index].offset, map[index].reset, map[index].name);
    end
    if (link_enable != NUM_LINKS'(LINK_MASK) || shadow_accept != '1)
      fail("enables and table not all ones");
    if (direct.silent_timeout != 256 || direct.lateness != 1024
        || direct.flush_timeout != 256) begin
      fail("direct settings reset");
    end
    if (shadow_set != set_of(set_resets) || apply_time != '0) fail("shadow set reset");
    if (lm_cfg != '0 || fr_cfg != '0 || run || stopping || armed || irq) fail("outputs reset");
  endtask

  // Read-only registers refuse writes, writable ones keep exactly their field bits
  task automatic test_access();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] patterns  [2];
    logic [ 1:0] resp;

    test_name = "access";
    reset_dut();
    foreach (map[index]) begin
      reg_entry_t entry;
      entry = map[index];
      case (entry.access)
        ACC_RO: begin
          read_reg(entry.offset, old_value);
          write_refused(entry.offset, ~old_value);
          read_reg(entry.offset, new_value);
          if (entry.fixed && new_value != old_value)
            fail($sformatf("%s changed by a refused write", entry.name));
        end
        ACC_WO: begin
          expect_reg(entry.offset, 32'd0, "command reads zero");
          write_ok(entry.offset, 32'd0);
        end
        ACC_RW: begin
          if (entry.offset == REG_CONTROL) continue;
          patterns[0] = 32'hA5C3_5A3C ^ (32'(entry.offset) * 32'h0101_0101);
          patterns[1] = ~patterns[0];
          foreach (patterns[which]) begin
            read_reg(entry.offset, old_value);
            axi_write(entry.offset, patterns[which], resp);
            if (value_allowed(entry.offset, patterns[which])) begin
              if (resp != OKAY) fail($sformatf("%s refused 0x%08h", entry.name, patterns[which]));
              expect_reg(entry.offset, patterns[which] & entry.mask, entry.name);
            end else begin
              if (resp != SLVERR) fail($sformatf("%s took 0x%08h", entry.name, patterns[which]));
              expect_reg(entry.offset, old_value, entry.name);
            end
          end
          write_ok(entry.offset, entry.reset);
        end
        default: ;
      endcase
    end
  endtask

  task automatic test_strobes_and_addresses();
    logic [1:0] resp;

    test_name = "strobes";
    reset_dut();
    for (int strb = 0; strb < 15; strb++) begin
      axi_write(REG_LATENESS, 32'h0000_5555, resp, 4'(strb));
      if (resp != SLVERR) fail($sformatf("strobe %0h not refused", strb));
      axi_write(REG_ENERGY, 32'h0001_0001, resp, 4'(strb));
      if (resp != SLVERR) fail($sformatf("strobe %0h on a shadow register not refused", strb));
      axi_write(REG_COMMAND, CMD_TIME_LOAD, resp, 4'(strb));
      if (resp != SLVERR) fail($sformatf("strobe %0h on COMMAND not refused", strb));
    end
    expect_reg(REG_LATENESS, 32'd1024, "partial writes");
    expect_reg(REG_ENERGY, 32'h03FF_0000, "partial writes");
    if (time_load_count != 0) fail("partial COMMAND write loaded the time");

    // SILENT_TIMEOUT at its lower limit
    write_refused(REG_SILENT_TIMEOUT, SILENT_TIMEOUT_MIN - 1);
    write_ok(REG_SILENT_TIMEOUT, SILENT_TIMEOUT_MIN);
    expect_reg(REG_SILENT_TIMEOUT, SILENT_TIMEOUT_MIN, "SILENT_TIMEOUT minimum");
    if (direct.silent_timeout != SILENT_W'(SILENT_TIMEOUT_MIN)) fail("o_direct silent timeout");

    // A write above the map, and one at an unaligned byte address
    write_refused('h1000 + REG_LATENESS, 32'd5);
    write_refused('hF000 + REG_LATENESS, 32'd5);
    expect_reg(REG_LATENESS, 32'd1024, "write above the map");
    write_ok(REG_LATENESS + 2, 32'd99);
    expect_reg(REG_LATENESS, 32'd99, "unaligned address");
    expect_reg(REG_LATENESS + 3, 32'd99, "unaligned read");
  endtask

  task automatic test_back_to_back();
    logic [31:0] data;
    logic [31:0] data_old;
    logic [ 1:0] resp;
    logic [ 1:0] resp_write;

    test_name = "back to back";
    reset_dut();
    for (int index = 0; index < 8; index++) write_ok(REG_ACCEPT + 4 * index, 32'(index * 3 + 1));
    for (int index = 0; index < 8; index++) begin
      expect_reg(REG_ACCEPT + 4 * index, 32'(index * 3 + 1) & LINK_MASK, "back-to-back");
    end

    // Address and data apart, responses held
    axi_write(REG_FLUSH_TIMEOUT, 32'd1000, resp, 4'hF, 0, 5, 7);
    if (resp != OKAY) fail("write with late data");
    axi_write(REG_FLUSH_TIMEOUT, 32'd1001, resp, 4'hF, 6, 0, 0);
    if (resp != OKAY) fail("write with late address");
    axi_read(REG_FLUSH_TIMEOUT, data, resp, 0, 7);
    if (data != 32'd1001) fail("read with a held response");

    // A read taken in the same cycle as a write sees the old value
    fork
      axi_read(REG_FLUSH_TIMEOUT, data_old, resp);
      axi_write(REG_FLUSH_TIMEOUT, 32'd2002, resp_write);
    join
    if (ar_cycle != aw_cycle || ar_cycle != w_cycle) fail("read and write not taken together");
    if (data_old != 32'd1001) fail($sformatf("simultaneous read returned 0x%0h", data_old));
    expect_reg(REG_FLUSH_TIMEOUT, 32'd2002, "write after the simultaneous read");

    // A read one cycle after the write sees it, one cycle before does not
    fork
      axi_read(REG_FLUSH_TIMEOUT, data, resp, 1);
      axi_write(REG_FLUSH_TIMEOUT, 32'd3003, resp_write);
    join
    if (data != 32'd3003) fail("read after the write saw the old value");
    fork
      axi_read(REG_FLUSH_TIMEOUT, data, resp);
      axi_write(REG_FLUSH_TIMEOUT, 32'd4004, resp_write, 4'hF, 1, 1);
    join
    if (data != 32'd3003) fail("read before the write saw the new value");
  endtask

  // Random accesses with random channel timing against a model of plain registers
  task automatic test_random();
    int          offsets    [$];
    logic [31:0] model      [int];
    logic [31:0] mask       [int];
    logic [31:0] data;
    logic [31:0] value;
    logic [ 1:0] resp;
    logic [ 1:0] resp_write;
    logic [ 3:0] strb;
    int          offset;
    int          kind;
    logic [31:0] old_value;
    bit          allowed;

    test_name = "random";
    reset_dut();
    foreach (map[index]) begin
      if (map[index].access == ACC_RW && map[index].offset != REG_CONTROL
          && !(map[index].offset >= REG_LM_BASE_LO && map[index].offset < REG_ENERGY
               && (map[index].offset & 'hF) != RING_RD_PTR)) begin
        offsets.push_back(map[index].offset);
        model[map[index].offset] = map[index].reset;
        mask[map[index].offset]  = map[index].mask;
      end
    end
    for (int op = 0; op < RANDOM_OPS; op++) begin
      offset = offsets[$urandom_range(offsets.size()-1)];
      kind   = $urandom_range(9);
      value  = $urandom();
      if (offset == REG_SILENT_TIMEOUT && $urandom_range(3) == 0)
        value[19:0] = 20'($urandom_range(63));
      strb    = ($urandom_range(7) == 0) ? 4'($urandom_range(14)) : 4'hF;
      allowed = strb == 4'hF && value_allowed(offset, value);
      if (kind < 4) begin
        axi_write(offset, value, resp, strb, $urandom_range(3), $urandom_range(3), $urandom_range(3
                  ));
        if (resp != (allowed ? OKAY : SLVERR)) fail($sformatf("random write to 0x%03h", offset));
        if (allowed) model[offset] = value & mask[offset];
      end else if (kind < 7) begin
        axi_read(offset, data, resp, $urandom_range(3), $urandom_range(3));
        if (resp != OKAY || data != model[offset]) begin
          fail($sformatf("random read of 0x%03h: 0x%08h, model 0x%08h", offset, data, model[offset]
               ));
        end
      end else begin
        old_value = model[offset];
        fork
          axi_read(offset, data, resp, $urandom_range(2), $urandom_range(2));
          axi_write(offset, value, resp_write, strb, $urandom_range(2), $urandom_range(2),
                    $urandom_range(2));
        join
        if (resp_write != (allowed ? OKAY : SLVERR)) fail("random write beside a read");
        if (allowed) model[offset] = value & mask[offset];
        if (ar_cycle <= (aw_cycle > w_cycle ? aw_cycle : w_cycle)) begin
          if (data != old_value) fail($sformatf("read taken first saw 0x%08h", data));
        end else if (data != model[offset]) begin
          fail($sformatf("read taken last saw 0x%08h", data));
        end
      end
    end
    if (direct.lateness != model[REG_LATENESS][15:0]
        || direct.silent_timeout != model[REG_SILENT_TIMEOUT][19:0]
        || direct.flush_timeout != model[REG_FLUSH_TIMEOUT][15:0]) begin
      fail("direct settings differ from the registers");
    end
    if (link_enable != model[REG_LINK_ENABLE][NUM_LINKS-1:0]) fail("link enables differ");
    if (time_set != {model[REG_TIME_SET_HI][16:0], model[REG_TIME_SET_LO]})
      fail("time set differs");
    if (lm_cfg.rd_ptr != model[REG_LM_BASE_LO+RING_RD_PTR][23:0]) fail("read pointer differs");
    for (int row = 0; row < NUM_LINKS; row++) begin
      if (32'(shadow_accept[row]) != model[REG_ACCEPT+4*row]) fail("acceptance row differs");
    end
  endtask

  // Reset arriving at each point of a write and of a read, with the responses held back
  task automatic test_reset_in_access();
    longint unsigned seen;

    test_name = "reset in access";
    for (int point = 0; point < 9; point++) begin
      reset_dut();
      write_ok(REG_LATENESS, 32'd500);
      awvalid = 1'b1;
      awaddr  = ADDR_W'(REG_LATENESS);
      wvalid  = 1'b1;
      wdata   = 32'd600;
      wstrb   = 4'hF;
      idle(point);
      rst_n   = 1'b0;
      awvalid = 1'b0;
      wvalid  = 1'b0;
      idle(2);
      rst_n = 1'b1;
      if (bvalid || rvalid) fail("write response left over from before the reset");
      expect_reg(REG_LATENESS, 32'd1024, "write cut by reset");

      arvalid = 1'b1;
      araddr  = ADDR_W'(REG_ID);
      seen    = ar_count;
      while (ar_count == seen) @(negedge clk);
      arvalid = 1'b0;
      idle(point);
      rst_n = 1'b0;
      idle(2);
      rst_n = 1'b1;
      if (bvalid || rvalid) fail("read response left over from before the reset");
      expect_reg(REG_ID, 32'h4342_4430, "read after a read cut by reset");
    end
  endtask

  task automatic test_time();
    logic  [31:0] low;
    logic  [31:0] data;
    tick_t        lower;
    tick_t        load;

    test_name = "time";
    reset_dut();

    // Load while stopped
    load = 49'h1_FFFF_FF00;
    write_ok(REG_TIME_SET_LO, load[31:0]);
    write_ok(REG_TIME_SET_HI, 32'(load[48:32]));
    write_ok(REG_COMMAND, CMD_TIME_LOAD);
    if (time_load_count != 1 || load_value != load) fail("TIME_LOAD pulse or value");
    lower = now;
    read_reg(REG_TIME_NOW_LO, low);
    if (low < lower[31:0] || low > now[31:0]) fail($sformatf("TIME_NOW_LO 0x%08h", low));

    // The high word is the one captured with the low word, even across a carry
    while (now[32] != 1'b0) @(negedge clk);
    expect_reg(REG_TIME_NOW_HI, 32'h1, "TIME_NOW_HI after a carry");
    expect_reg(REG_TIME_NOW_HI, 32'h1, "TIME_NOW_HI read twice");
    read_reg(REG_TIME_NOW_LO, low);
    expect_reg(REG_TIME_NOW_HI, 32'h2, "TIME_NOW_HI after a new low read");

    wmark = 56'hAB_CDEF_1234_5678;
    read_reg(REG_WMARK_LO, data);
    if (data != 32'h1234_5678) fail("WMARK_LO");
    wmark = 56'h11_2233_4455_6677;
    expect_reg(REG_WMARK_HI, 32'h00AB_CDEF, "WMARK_HI captured");
    expect_reg(REG_WMARK_LO, 32'h4455_6677, "WMARK_LO");
    expect_reg(REG_WMARK_HI, 32'h0011_2233, "WMARK_HI");

    // Two commands in one write do nothing
    write_refused(REG_COMMAND, CMD_TIME_LOAD | CMD_DMA_ERROR_CLEAR);
    write_refused(REG_COMMAND, CMD_ARM | CMD_TIME_LOAD);
    if (time_load_count != 1 || error_clear_count != 0) fail("a refused command took effect");

    // Refused while running and while stopping, and TIME_SET stays writable
    start_run();
    write_refused(REG_COMMAND, CMD_TIME_LOAD);
    write_ok(REG_TIME_SET_LO, 32'd1234);
    write_ok(REG_CONTROL, 32'd0);
    write_refused(REG_COMMAND, CMD_TIME_LOAD);
    if (time_load_count != 1) fail("TIME_LOAD taken while running or stopping");
    pulse(stopped);
    write_ok(REG_COMMAND, CMD_TIME_LOAD);
    if (time_load_count != 2 || load_value != {load[48:32], 32'd1234})
      fail("TIME_LOAD after the stop");
  endtask

  // Start and stop, and the FRAME_START check at the exact start cycle
  task automatic test_start_stop();
    logic            [         31:0]                accept_rows     [MAX_LINKS];
    logic            [NUM_LINKS-1:0][NUM_LINKS-1:0] expected_accept;
    int unsigned                                    starts;
    int unsigned                                    stops;
    longint unsigned                                issue_cycle;
    tick_t                                          issue_now;
    tick_t                                          frame_start;
    int                                             latency;
    logic            [          1:0]                resp;

    test_name = "start and stop";
    reset_dut();
    clear_irqs();

    // A full set and table, and counts that the start clears
    default_set(now + TICK_W'(300), 49'h1_2345_6789);
    set_words[0]  = 32'h0300_0010;
    set_words[1]  = 32'd0;
    set_words[2]  = 32'd100;
    set_words[3]  = 32'd5000;
    set_words[4]  = 32'd2;
    set_words[5]  = 32'd900_000;
    set_words[6]  = 32'd0;
    set_words[9]  = 32'hDEAD_BEEF;
    set_words[10] = 32'h0_1234;
    set_words[11] = 32'h8765_4321;
    set_words[12] = 32'd45;
    write_set(set_words);
    for (int row = 0; row < NUM_LINKS; row++) begin
      accept_rows[row]     = $urandom() & LINK_MASK;
      expected_accept[row] = accept_rows[row][NUM_LINKS-1:0];
      write_ok(REG_ACCEPT + 4 * row, accept_rows[row]);
    end
    for (int count = 0; count < 3; count++) begin
      malformed[0] = 1'b1;
      pulse(frame_written);
      malformed = '0;
    end
    clear_irqs();
    expect_reg(REG_MALFORMED, 32'd3, "malformed before start");

    starts = start_count;
    write_ok(REG_CONTROL, 32'd1);
    if (start_count != starts + 1) fail("no start");
    if (start_set != set_of(set_words) || start_accept != expected_accept) fail("set at o_start");
    if (start_now > set_of(set_words).frame_start) fail("started with FRAME_START behind");
    expect_reg(REG_CONTROL, 32'd1, "CONTROL while running");
    expect_reg(REG_STATUS, ST_RUNNING | ST_DMA_IDLE, "STATUS while running");
    expect_active(set_words, "active set after start");
    for (int row = 0; row < NUM_LINKS; row++) begin
      expect_reg(REG_ACTIVE_ACCEPT + 4 * row, accept_rows[row], "active table after start");
    end
    expect_reg(REG_MALFORMED, 32'd0, "malformed after start");
    expect_reg(REG_FRAMES_WRITTEN, 32'd0, "frames written after start");

    write_ok(REG_CONTROL, 32'd1);
    if (start_count != starts + 1) fail("second ENABLE restarted the run");

    // Stop, then ENABLE while stopping
    stops = stop_count;
    write_ok(REG_CONTROL, 32'd0);
    if (stop_count != stops + 1 || run || !stopping) fail("stop");
    expect_reg(REG_STATUS, ST_STOPPING | ST_DMA_IDLE, "STATUS while stopping");
    expect_reg(REG_CONTROL, 32'd0, "CONTROL while stopping");
    write_refused(REG_CONTROL, 32'd1);
    write_ok(REG_CONTROL, 32'd0);
    if (start_count != starts + 1 || stop_count != stops + 1) fail("ENABLE while stopping acted");
    idle(5);
    pulse(stopped);
    expect_reg(REG_STATUS, ST_DMA_IDLE, "STATUS after stopped");
    expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_STOPPED), "stopped interrupt");
    write_ok(REG_CONTROL, 32'd0);
    if (stop_count != stops + 1) fail("ENABLE=0 while stopped stopped again");

    // Refused starts
    default_set(now - TICK_W'(1), '0);
    write_set(set_words);
    write_refused(REG_CONTROL, 32'd1);
    default_set(now + TICK_W'(1000), '0);
    set_words[2] = 32'd0;
    write_set(set_words);
    write_refused(REG_CONTROL, 32'd1);
    set_words[2] = 32'd230;
    set_words[3] = 32'd230;
    write_set(set_words);
    write_refused(REG_CONTROL, 32'd1);
    set_words[3] = 32'd14400;
    set_words[4] = 32'd3;
    write_set(set_words);
    write_refused(REG_CONTROL, 32'd1);
    if (start_count != starts + 1 || run) fail("refused start started");

    // FRAME_START a fixed distance ahead of the write, swept across the start latency
    latency = -1;
    default_set(now + TICK_W'(1000), '0);
    write_set(set_words);
    for (int distance = 12; distance >= 0; distance--) begin
      frame_start = now + TICK_W'(60);
      write_ok(REG_FRAME_START_LO, frame_start[31:0]);
      write_ok(REG_FRAME_START_HI, 32'(frame_start[TICK_W-1:32]));
      while (now != frame_start - TICK_W'(distance)) @(negedge clk);
      issue_cycle = cycle;
      issue_now   = now;
      starts      = start_count;
      axi_write(REG_CONTROL, 32'd1, resp);
      if (resp == OKAY) begin
        if (start_count != starts + 1) fail("accepted without o_start");
        if (latency < 0) latency = int'(start_cycle - issue_cycle);
        if (int'(start_cycle - issue_cycle) != latency) fail("start latency varies");
        if (tick_before(frame_start, start_now))
          fail("started with FRAME_START behind the local time");
        if (distance < latency)
          fail($sformatf("start accepted %0d ticks short", latency - distance));
        if (distance == latency && start_now != frame_start) fail("start at the boundary");
        stop_run();
      end else begin
        if (start_count != starts) fail("refused start pulsed o_start");
        if (latency < 0 || distance >= latency)
          fail($sformatf("start refused at distance %0d", distance));
        if (!tick_before(frame_start, issue_now + TICK_W'(latency)))
          fail("refused with FRAME_START ahead");
      end
    end
    if (latency < 0) fail("no start accepted in the sweep");

    // Reset during a run
    start_run();
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    if (run || stopping) fail("reset left the run going");
    expect_reg(REG_STATUS, ST_DMA_IDLE, "STATUS after reset in a run");
  endtask

  // Arm checks, refusals and the apply handshake
  task automatic arm_expect_refused(input string what);
    logic [31:0] status;
    logic        was_armed;
    was_armed = armed;
    write_refused(REG_COMMAND, CMD_ARM);
    read_reg(REG_IRQ_STATUS, status);
    if (!status[IRQ_ARM_REFUSED]) fail({"no arm-refused interrupt: ", what});
    if (armed != was_armed) fail({"arm state changed: ", what});
    write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_ARM_REFUSED));
  endtask

  task automatic arm_expect_ok(input string what);
    logic [1:0] resp;
    axi_write(REG_COMMAND, CMD_ARM, resp);
    if (resp != OKAY) fail({"arm refused: ", what});
    if (!armed) fail({"not armed: ", what});
  endtask

  task automatic complete_apply(input int order);
    pulse(apply_inserted);
    idle(2);
    case (order)
      0: begin
        pulse(apply_done);
        idle(10);
        if (!armed) fail("unlocked before the binding");
        pulse(bind_done);
      end
      1: begin
        pulse(bind_done);
        idle(10);
        if (!armed) fail("unlocked before the marker left the sorter");
        pulse(apply_done);
      end
      default: begin
        apply_done = 1'b1;
        bind_done  = 1'b1;
        @(negedge clk);
        apply_done = 1'b0;
        bind_done  = 1'b0;
      end
    endcase
    idle(2);
    if (armed) fail("still armed after the apply");
  endtask

  task automatic test_arm();
    longint unsigned plain_latency;
    tick_t        apply;
    logic  [31:0] status;
    logic  [31:0] applied_words[SHADOW_WORDS];

    test_name = "arm";
    reset_dut();
    clear_irqs();
    arm_expect_refused("stopped");
    start_run();

    apply = now + TICK_W'(100_000);
    wmark = {apply - TICK_W'(50_000), 7'd0};
    default_set(set_of(set_words).frame_start, apply);
    write_set(set_words);

    // One invalid field at a time
    write_ok(REG_DELAY, 32'd230);
    arm_expect_refused("DELAY equal to WINDOW");
    write_ok(REG_DELAY, 32'd100);
    arm_expect_refused("DELAY below WINDOW");
    write_ok(REG_DELAY, 32'd14400);
    write_ok(REG_WINDOW, 32'd0);
    arm_expect_refused("WINDOW zero");
    write_ok(REG_WINDOW, 32'd1025);
    arm_expect_refused("WINDOW above 1024");
    write_ok(REG_WINDOW, 32'd230);
    write_ok(REG_FRAME_LENGTH_LO, 32'(FRAME_LEN_MIN - 1));
    arm_expect_refused("frame length below the minimum");
    write_ok(REG_FRAME_LENGTH_LO, 32'hFF80_0001);
    write_ok(REG_FRAME_LENGTH_HI, 32'hFF);
    arm_expect_refused("frame length above the maximum");
    write_ok(REG_FRAME_LENGTH_LO, 32'd450_000_000);
    write_ok(REG_FRAME_LENGTH_HI, 32'd0);
    write_ok(REG_ENERGY, 32'h0100_0101);
    arm_expect_refused("ENERGY_LOW above ENERGY_HIGH");
    write_ok(REG_ENERGY, 32'h03FF_0000);
    write_ok(REG_POLICY, 32'd3);
    arm_expect_refused("POLICY 3");
    write_ok(REG_POLICY, 32'd1);
    wmark = {apply, 7'd0};
    arm_expect_refused("APPLY_TIME at W");
    wmark = {apply, 7'd0} + 56'd1;
    arm_expect_refused("APPLY_TIME behind W");

    // W still before APPLY_TIME when the write is taken, but past it when the root checks
    wmark = {apply, 7'd0} - 56'd1;
    wmark_at_request = {apply, 7'd0} + 56'd1;
    move_at_request = 1'b1;
    arm_expect_refused("W past APPLY_TIME at the root's check");
    move_at_request = 1'b0;
    wmark_at_request = {apply, 7'd0};
    move_at_request = 1'b1;
    arm_expect_refused("W at APPLY_TIME at the root's check");
    move_at_request = 1'b0;

    // Limits that are allowed, then the arm. The request goes to the root only now.
    wmark = {apply, 7'd0} - 56'd1;
    arm_request_count = 0;
    write_ok(REG_WINDOW, 32'd1024);
    write_ok(REG_DELAY, 32'd1025);
    write_ok(REG_FRAME_LENGTH_LO, 32'hFF80_0000);
    write_ok(REG_FRAME_LENGTH_HI, 32'hFF);
    write_ok(REG_ENERGY, 32'h0123_0123);
    write_ok(REG_ENERGY, 32'h0123_0123);
    plain_latency = b_cycle - w_cycle;
    arm_expect_ok("limits");
    if (arm_request_count != 1) fail("arm not passed to the root once");
    if (b_cycle - w_cycle != plain_latency + 5) begin
      fail($sformatf("ARM answered %0d cycles after the data, other writes %0d", b_cycle - w_cycle,
                     plain_latency));
    end
    if (apply_time != apply) fail("o_apply_time");
    read_reg(REG_STATUS, status);
    if ((status & ST_ARMED) == 0) fail("STATUS armed");
    read_reg(REG_IRQ_STATUS, status);
    if (status != 0) fail("interrupt on an accepted arm");

    // While armed: a second arm, shadow writes, and other writes
    arm_expect_refused("already armed");
    for (int word = 0; word < SHADOW_WORDS; word++) write_refused(REG_ENERGY + 4 * word, 32'd7);
    for (int row = 0; row < NUM_LINKS; row++) write_refused(REG_ACCEPT + 4 * row, 32'd0);
    write_ok(REG_LATENESS, 32'd2000);
    write_ok(REG_CONTROL, 32'd1);
    expect_reg(REG_WINDOW, 32'd1024, "shadow while armed");

    applied_words    = set_words;
    applied_words[0] = 32'h0123_0123;
    applied_words[2] = 32'd1024;
    applied_words[3] = 32'd1025;
    applied_words[4] = 32'd1;
    applied_words[5] = 32'hFF80_0000;
    applied_words[6] = 32'hFF;
    complete_apply(0);
    read_reg(REG_IRQ_STATUS, status);
    if (status != 32'(1 << IRQ_APPLIED))
      fail($sformatf("interrupts after the apply 0x%0h", status));
    read_reg(REG_STATUS, status);
    if ((status & ST_ARMED) != 0) fail("STATUS armed after the apply");
    expect_active(applied_words, "active set after the apply");
    clear_irqs();

    // Other completion orders, and a W across the 56-bit wrap
    write_ok(REG_LATENESS, 32'd1024);
    write_ok(REG_ACCEPT, 32'd0);
    apply = TICK_W'(16);
    wmark = 56'hFF_FFFF_FFFF_FF00;
    write_ok(REG_APPLY_TIME_LO, 32'd16);
    write_ok(REG_APPLY_TIME_HI, 32'd0);
    arm_expect_ok("W across the wrap");
    complete_apply(1);
    expect_reg(REG_ACTIVE_ACCEPT, 32'd0, "active table after the apply");
    expect_reg(REG_ACTIVE_ACCEPT + 4, LINK_MASK, "active table after the apply");
    wmark = 56'hFF_FFFF_FFFF_FF00;
    write_ok(REG_RATE_MANT, 32'h1111_2222);
    arm_expect_ok("again");
    complete_apply(2);
    expect_reg(ACTIVE_OFFSET + REG_RATE_MANT, 32'h1111_2222, "active rate after the apply");
    write_ok(REG_RATE_MANT, 32'd5);
  endtask

  // A stop cancels an arm unless its marker is already in the stream
  task automatic test_stop_while_armed();
    logic [31:0] status;
    logic [31:0] active_mant;
    int          unlock_wait;

    test_name = "stop while armed";
    reset_dut();
    clear_irqs();

    // A cancelled arm drops o_armed with the stop and unlocks the shadow shortly after
    start_run();
    wmark = '0;
    write_ok(REG_APPLY_TIME_LO, 32'd1_000_000);
    write_ok(REG_RATE_MANT, 32'd77);
    arm_expect_ok("to be cancelled");
    write_ok(REG_CONTROL, 32'd0);
    if (armed) fail("armed after the stop");
    unlock_wait = 0;
    do begin
      read_reg(REG_STATUS, status);
      unlock_wait++;
    end while (((status & ST_ARMED) != 0) && unlock_wait < 20);
    if ((status & ST_ARMED) != 0) fail("shadow still locked after a cancel");
    write_ok(REG_RATE_MANT, 32'd78);
    expect_reg(ACTIVE_OFFSET + REG_RATE_MANT, 32'd0, "active set after a cancel");
    pulse(stopped);
    read_reg(REG_IRQ_STATUS, status);
    if (status[IRQ_APPLIED]) fail("applied interrupt after a cancel");
    clear_irqs();

    // The apply completes when its marker went in before the stop
    start_run();
    write_ok(REG_RATE_MANT, 32'd79);
    arm_expect_ok("inserted then stopped");
    pulse(apply_inserted);
    write_ok(REG_CONTROL, 32'd0);
    if (!armed) fail("stop cancelled an inserted arm");
    pulse(apply_done);
    pulse(bind_done);
    idle(2);
    if (armed) fail("apply did not complete while stopping");
    expect_reg(ACTIVE_OFFSET + REG_RATE_MANT, 32'd79, "active set after apply while stopping");
    pulse(stopped);
    read_reg(REG_IRQ_STATUS, status);
    if (status != 32'((1 << IRQ_APPLIED) | (1 << IRQ_STOPPED)))
      fail("interrupts, apply while stopping");
    clear_irqs();

    // With no frame left to bind, the end of the run completes the apply
    start_run();
    write_ok(REG_RATE_MANT, 32'd80);
    arm_expect_ok("no binding");
    pulse(apply_inserted);
    write_ok(REG_CONTROL, 32'd0);
    pulse(apply_done);
    idle(5);
    if (!armed) fail("unlocked without a binding before the run ended");
    pulse(stopped);
    idle(1);
    if (armed) fail("still armed after the run ended");
    expect_reg(ACTIVE_OFFSET + REG_RATE_MANT, 32'd80, "active set, apply at the end of the run");
    read_reg(REG_IRQ_STATUS, status);
    if (!status[IRQ_APPLIED]) fail("no applied interrupt at the end of the run");
    clear_irqs();

    // A marker just after the cancel keeps the shadow locked until the sorter has it
    start_run();
    write_ok(REG_RATE_MANT, 32'd81);
    arm_expect_ok("late marker");
    write_ok(REG_CONTROL, 32'd0);
    pulse(apply_inserted);
    idle(30);
    write_refused(REG_RATE_MANT, 32'd82);
    read_reg(REG_STATUS, status);
    if ((status & ST_ARMED) == 0 || armed) fail("late marker: lock or armed");
    pulse(apply_done);
    idle(2);
    read_reg(REG_STATUS, status);
    if ((status & ST_ARMED) != 0) fail("late marker: still locked after the sorter took it");
    expect_reg(ACTIVE_OFFSET + REG_RATE_MANT, 32'd81, "active set after a late marker");
    pulse(stopped);
    clear_irqs();

    // Marker inserted, run ends before the sorter passes it on
    start_run();
    read_reg(ACTIVE_OFFSET + REG_RATE_MANT, active_mant);
    write_ok(REG_RATE_MANT, 32'd83);
    arm_expect_ok("run ends first");
    pulse(apply_inserted);
    write_ok(REG_CONTROL, 32'd0);
    idle(3);
    pulse(stopped);
    idle(1);
    read_reg(REG_STATUS, status);
    if (armed || ((status & ST_ARMED) != 0)) fail("locked after the run ended");
    expect_reg(ACTIVE_OFFSET + REG_RATE_MANT, active_mant, "active set, arm dropped at the end");
    read_reg(REG_IRQ_STATUS, status);
    if (status[IRQ_APPLIED]) fail("applied interrupt for a dropped arm");
  endtask

  task automatic test_rings();
    int bases[2] = '{REG_LM_BASE_LO, REG_FR_BASE_LO};
    ring_cfg_t cfg;

    test_name = "rings";
    reset_dut();
    foreach (bases[ring]) begin
      write_ok(bases[ring], 32'h1234_567F);
      write_ok(bases[ring] + RING_BASE_HI, 32'h0000_00AB + 32'(ring));
      write_ok(bases[ring] + RING_SIZE, 32'd1024);
      write_ok(bases[ring] + RING_RD_PTR, 32'd5);
      cfg = ring == 0 ? lm_cfg : fr_cfg;
      if (cfg.base != {32'h0000_00AB + 32'(ring), 32'h1234_5670} || cfg.size != 1024
          || cfg.rd_ptr != 5) begin
        fail("ring configuration outputs");
      end
      write_ok(bases[ring] + RING_SIZE, 32'd1024);
      expect_reg(bases[ring] + RING_RD_PTR, 32'd5, "size written unchanged");
      write_ok(bases[ring] + RING_SIZE, 32'd2048);
      expect_reg(bases[ring] + RING_RD_PTR, 32'd0, "read pointer after a size change");
      write_ok(bases[ring] + RING_RD_PTR, 32'd9);
      write_ok(bases[ring], 32'h1234_5680);
      expect_reg(bases[ring] + RING_RD_PTR, 32'd0, "read pointer after a base change");
      write_refused(bases[ring] + RING_SIZE, 32'd15);
      write_refused(bases[ring] + RING_SIZE, 32'd1);
      write_ok(bases[ring] + RING_SIZE, 32'd16);
      write_ok(bases[ring] + RING_SIZE, 32'd0);
      write_ok(bases[ring] + RING_SIZE, 32'd4096);
      write_refused(bases[ring] + RING_WR_PTR, 32'd3);

      // A busy DMA refuses the configuration and takes the read pointer
      dma_idle = 1'b0;
      write_refused(bases[ring], 32'h0);
      write_refused(bases[ring] + RING_BASE_HI, 32'h0);
      write_refused(bases[ring] + RING_SIZE, 32'd64);
      write_ok(bases[ring] + RING_RD_PTR, 32'd33);
      expect_reg(bases[ring] + RING_SIZE, 32'd4096, "size after a refused write");
      expect_reg(bases[ring], 32'h1234_5680, "base after a refused write");
      expect_reg(bases[ring] + RING_RD_PTR, 32'd33, "read pointer while busy");
      dma_idle = 1'b1;
    end

    // Running and stopping refuse the configuration even when the DMA is idle
    start_run();
    write_refused(REG_LM_BASE_LO, 32'h0);
    write_refused(REG_FR_BASE_LO + RING_SIZE, 32'd64);
    write_ok(REG_LM_BASE_LO + RING_RD_PTR, 32'd40);
    write_ok(REG_CONTROL, 32'd0);
    write_refused(REG_FR_BASE_LO + RING_BASE_HI, 32'h0);
    pulse(stopped);
    write_ok(REG_FR_BASE_LO + RING_BASE_HI, 32'h0);

    // Write pointers, DMA status and the error clear
    lm_wr_ptr = 24'h12_3456;
    fr_wr_ptr = 24'hAB_CDEF;
    expect_reg(REG_LM_BASE_LO + RING_WR_PTR, 32'h0012_3456, "LM_WR_PTR");
    expect_reg(REG_FR_BASE_LO + RING_WR_PTR, 32'h00AB_CDEF, "FR_WR_PTR");
    dma_idle  = 1'b0;
    dma_error = 1'b1;
    expect_reg(REG_STATUS, ST_DMA_ERROR, "STATUS with a DMA error");
    write_ok(REG_COMMAND, CMD_DMA_ERROR_CLEAR);
    if (error_clear_count != 1) fail("DMA_ERROR_CLEAR pulses");
    dma_error = 1'b0;
    dma_idle  = 1'b1;
  endtask

  // Measure when an IRQ_STATUS write takes effect, then pulse a source around that cycle
  task automatic test_irq();
    logic            [31:0] status;
    longint unsigned        issue_cycle;
    int                     commit;

    test_name = "interrupts";
    reset_dut();

    // Every source sets its own bit
    pulse(frame_written);
    expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_FRAME_WRITTEN), "frame written");
    pulse(frame_rec_lost);
    pulse(sync_mismatch);
    pulse(stopped);
    expect_reg(REG_IRQ_STATUS, 32'h74, "lost, mismatch, stopped");
    write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_SYNC_MISMATCH));
    expect_reg(REG_IRQ_STATUS, 32'h54, "one bit cleared");
    clear_irqs();
    expect_reg(REG_IRQ_STATUS, 32'd0, "all cleared");
    dma_error = 1'b1;
    idle(3);
    expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_DMA_ERROR), "DMA error");
    clear_irqs();
    idle(3);
    expect_reg(REG_IRQ_STATUS, 32'd0, "DMA error level does not set again");
    dma_error = 1'b0;
    idle(1);
    dma_error = 1'b1;
    idle(1);
    expect_reg(REG_IRQ_STATUS, 32'(1 << IRQ_DMA_ERROR), "DMA error rising again");
    dma_error = 1'b0;
    clear_irqs();

    // o_irq follows the enabled bits
    pulse(frame_written);
    idle(3);
    if (irq) fail("o_irq without an enable");
    write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_STOPPED));
    idle(3);
    if (irq) fail("o_irq for a disabled bit");
    write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_FRAME_WRITTEN));
    idle(2);
    if (!irq) fail("o_irq not raised");

    // Find the commit cycle of a clear from the fall of o_irq
    issue_cycle = cycle;
    write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_FRAME_WRITTEN));
    idle(3);
    if (irq) fail("o_irq not cleared");
    commit = int'(irq_fall_cycle - issue_cycle) - 2;

    // A set one cycle before the clear is lost, in the same cycle or later it stays
    for (int offset = -1; offset <= 1; offset++) begin
      pulse(frame_written);
      idle(2);
      fork
        write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_FRAME_WRITTEN));
        begin
          idle(commit + offset);
          pulse(frame_written);
        end
      join
      idle(2);
      read_reg(REG_IRQ_STATUS, status);
      if (status[IRQ_FRAME_WRITTEN] != (offset >= 0)) begin
        fail($sformatf("set %0d cycles from the clear: bit %0d", offset, status[IRQ_FRAME_WRITTEN]
             ));
      end
      if (irq != status[IRQ_FRAME_WRITTEN]) fail("o_irq after the meeting");
    end
    write_ok(REG_IRQ_ENABLE, 32'd0);
    idle(2);
    if (irq) fail("o_irq with nothing enabled");
  endtask

  task automatic test_counters();
    int counts[3] = '{5, 2, 7};
    int links [3];

    test_name = "counters";
    reset_dut();
    links = '{0, 3, NUM_LINKS - 1};
    for (int step = 0; step < 7; step++) begin
      for (int which = 0; which < 3; which++) malformed[links[which]] = step < counts[which];
      if (step < 4) frame_rec_lost = 1'b1;
      if (step < 6) frame_written = 1'b1;
      @(negedge clk);
      malformed      = '0;
      frame_rec_lost = 1'b0;
      frame_written  = 1'b0;
    end
    for (int which = 0; which < 3; which++) begin
      expect_reg(REG_MALFORMED + 4 * links[which], 32'(counts[which]), "malformed count");
    end
    expect_reg(REG_MALFORMED + 4, 32'd0, "malformed on a quiet link");
    expect_reg(REG_FRAME_RECORDS_LOST, 32'd4, "frame records lost");
    expect_reg(REG_FRAMES_WRITTEN, 32'd6, "frames written");

    // Saturation, from a count placed just below it
    force u_dut.u_regs.malformed_r[1] = 32'hFFFF_FFFE;
    force u_dut.u_regs.records_lost_r = 32'hFFFF_FFFE;
    @(negedge clk);
    release u_dut.u_regs.malformed_r[1];
    release u_dut.u_regs.records_lost_r;
    for (int step = 0; step < 3; step++) begin
      malformed[1]   = 1'b1;
      frame_rec_lost = 1'b1;
      @(negedge clk);
      malformed      = '0;
      frame_rec_lost = 1'b0;
    end
    expect_reg(REG_MALFORMED + 4, 32'hFFFF_FFFF, "malformed saturates");
    expect_reg(REG_FRAME_RECORDS_LOST, 32'hFFFF_FFFF, "records lost saturates");

    // Frame view
    view.index   = 32'hCAFE_0042;
    view.closing = 1'b1;
    expect_reg(REG_FRAME_INDEX, 32'hCAFE_0042, "FRAME_INDEX");
    expect_reg(REG_STATUS, ST_CLOSING | ST_DMA_IDLE, "STATUS closing");
    view = '0;

    // A start clears them
    start_run();
    expect_reg(REG_MALFORMED + 4, 32'd0, "malformed after start");
    expect_reg(REG_FRAME_RECORDS_LOST, 32'd0, "records lost after start");
  endtask

  // Each test runs in a process of its own, in turn, because Verilator builds one large process
  // far more slowly than several small ones.
  localparam int NUM_TESTS = 15;
  int unsigned turn = 0;
  bit          map_only = 1'b0;

  initial begin
    wait (turn == 1);
    test_first_cycle();
    turn++;
  end

  initial begin
    wait (turn == 2);
    test_map();
    turn = map_only ? NUM_TESTS + 1 : turn + 1;
  end

  initial begin
    wait (turn == 3);
    test_reset_values();
    turn++;
  end

  initial begin
    wait (turn == 4);
    test_access();
    turn++;
  end

  initial begin
    wait (turn == 5);
    test_strobes_and_addresses();
    turn++;
  end

  initial begin
    wait (turn == 6);
    test_back_to_back();
    turn++;
  end

  initial begin
    wait (turn == 7);
    test_random();
    turn++;
  end

  initial begin
    wait (turn == 8);
    test_reset_in_access();
    turn++;
  end

  initial begin
    wait (turn == 9);
    test_time();
    turn++;
  end

  initial begin
    wait (turn == 10);
    test_start_stop();
    turn++;
  end

  initial begin
    wait (turn == 11);
    test_arm();
    turn++;
  end

  initial begin
    wait (turn == 12);
    test_stop_while_armed();
    turn++;
  end

  initial begin
    wait (turn == 13);
    test_rings();
    turn++;
  end

  initial begin
    wait (turn == 14);
    test_irq();
    turn++;
  end

  initial begin
    wait (turn == 15);
    test_counters();
    turn++;
  end

  initial begin
    string name;
    name = "ctrl";
    map_only = $test$plusargs("map_only");
    build_map();
    turn = 1;
    wait (turn == NUM_TESTS + 1);
    idle(4);
    void'($value$plusargs("name=%s", name));
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, errors);
    $finish;
  end

endmodule
