// Top-level testbench: runs one stimulus file and writes what it saw
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off DECLFILENAME
module tb
  import cbd_pkg::*;
  import cbd_stimulus_pkg::*;
#(
  parameter int NUM_LINKS = 32,
  parameter int WINDOW_DEPTH = 32,
  parameter int DELAY_DEPTH = 128,
  parameter int FRAME_LEN_MIN = 20_000
);

  localparam int     AXIL_ADDR_W = 16;
  localparam int     RESET_CYCLES = 16;
  localparam longint END_MARGIN = 20_000;
  localparam longint ACCESS_TIMEOUT = 10_000;
  localparam longint CLAIM_AHEAD = 8;
  localparam longint HOLD_CYCLES = 2000;
  localparam int     FIFO_DEPTH = 64;

  // Registers the testbench uses itself
  localparam logic [15:0] ADDR_COMMAND = 16'h014;
  localparam logic [15:0] ADDR_WMARK_LO = 16'h050;
  localparam logic [15:0] ADDR_APPLY_TIME_LO = 16'h234;
  localparam logic [15:0] ADDR_WINDOW = 16'h208;
  localparam logic [15:0] ADDR_POLICY = 16'h210;
  localparam logic [15:0] ADDR_LM_LAYOUT = 16'h100;
  localparam logic [15:0] ADDR_FR_LAYOUT = 16'h120;
  localparam logic [WINDOW_W-1:0] WINDOW_RESET = 11'd230;

  // Clock, cycle count and reset
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = -longint'(RESET_CYCLES);

  always #1 clk = ~clk;

  // cycle is the number of the current rising edge. Cycle 0 is the first one out of the
  // initial reset.
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic [NUM_LINKS-1:0]       link_tvalid;
  logic [NUM_LINKS-1:0]       link_tready;
  logic [NUM_LINKS-1:0][63:0] link_tdata;
  logic                       time_sync = 1'b0;

  logic                       axil_awvalid;
  logic                       axil_awready;
  logic [AXIL_ADDR_W-1:0]     axil_awaddr;
  logic                       axil_wvalid;
  logic                       axil_wready;
  logic [31:0]                axil_wdata;
  logic [3:0]                 axil_wstrb;
  logic                       axil_bvalid;
  logic                       axil_bready;
  logic [1:0]                 axil_bresp;
  logic                       axil_arvalid;
  logic                       axil_arready;
  logic [AXIL_ADDR_W-1:0]     axil_araddr;
  logic                       axil_rvalid;
  logic                       axil_rready;
  logic [31:0]                axil_rdata;
  logic [1:0]                 axil_rresp;

  logic                       axi_awvalid;
  logic                       axi_awready;
  logic [AXI_ID_W-1:0]        axi_awid;
  logic [HOST_ADDR_W-1:0]     axi_awaddr;
  logic [7:0]                 axi_awlen;
  logic [2:0]                 axi_awsize;
  logic [1:0]                 axi_awburst;
  logic [3:0]                 axi_awcache;
  logic [2:0]                 axi_awprot;
  logic                       axi_wvalid;
  logic                       axi_wready;
  logic [AXI_DATA_W-1:0]      axi_wdata;
  logic [AXI_DATA_W/8-1:0]    axi_wstrb;
  logic                       axi_wlast;
  logic                       axi_bvalid;
  logic                       axi_bready;
  logic                       mem_bvalid;
  logic                       mem_bready;
  logic [AXI_ID_W-1:0]        axi_bid;
  logic [1:0]                 axi_bresp;

  logic                       irq;

  cbd_top #(
    .NUM_LINKS    (NUM_LINKS),
    .WINDOW_DEPTH (WINDOW_DEPTH),
    .DELAY_DEPTH  (DELAY_DEPTH),
    .AXIL_ADDR_W  (AXIL_ADDR_W),
    .FRAME_LEN_MIN(FRAME_LEN_W'(FRAME_LEN_MIN))
  ) dut (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_link_tvalid (link_tvalid),
    .o_link_tready (link_tready),
    .i_link_tdata  (link_tdata),
    .i_time_sync   (time_sync),
    .i_axil_awvalid(axil_awvalid),
    .o_axil_awready(axil_awready),
    .i_axil_awaddr (axil_awaddr),
    .i_axil_wvalid (axil_wvalid),
    .o_axil_wready (axil_wready),
    .i_axil_wdata  (axil_wdata),
    .i_axil_wstrb  (axil_wstrb),
    .o_axil_bvalid (axil_bvalid),
    .i_axil_bready (axil_bready),
    .o_axil_bresp  (axil_bresp),
    .i_axil_arvalid(axil_arvalid),
    .o_axil_arready(axil_arready),
    .i_axil_araddr (axil_araddr),
    .o_axil_rvalid (axil_rvalid),
    .i_axil_rready (axil_rready),
    .o_axil_rdata  (axil_rdata),
    .o_axil_rresp  (axil_rresp),
    .o_axi_awvalid (axi_awvalid),
    .i_axi_awready (axi_awready),
    .o_axi_awid    (axi_awid),
    .o_axi_awaddr  (axi_awaddr),
    .o_axi_awlen   (axi_awlen),
    .o_axi_awsize  (axi_awsize),
    .o_axi_awburst (axi_awburst),
    .o_axi_awcache (axi_awcache),
    .o_axi_awprot  (axi_awprot),
    .o_axi_wvalid  (axi_wvalid),
    .i_axi_wready  (axi_wready),
    .o_axi_wdata   (axi_wdata),
    .o_axi_wstrb   (axi_wstrb),
    .o_axi_wlast   (axi_wlast),
    .i_axi_bvalid  (axi_bvalid),
    .o_axi_bready  (axi_bready),
    .i_axi_bid     (axi_bid),
    .i_axi_bresp   (axi_bresp),
    .o_irq         (irq)
  );

  // Outcome event ports, observed for the latency probe and coverage only
  lane_event_t   lane_events[NUM_LINKS];
  stream_event_t merge_event;
  stream_event_t sorter_events[SORTER_EVENT_PORTS];

  assign merge_event = dut.u_merge.o_event;

  for (genvar port = 0; port < SORTER_EVENT_PORTS; port++) begin : g_sorter_event
    assign sorter_events[port] = dut.u_sorter.o_events[port];
  end

  // Stimulus, read once at time zero, and register results
  typedef struct {
    longint      cycle;
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [1:0]  resp;
    longint      address_cycle;
    longint      data_cycle;
    longint      response_cycle;
  } reg_result_t;

  cbd_stimulus stimulus;
  string       name;
  string       stim_path;
  string       out_path;
  string       sent_path;
  bit          stimulus_ready = 1'b0;
  int unsigned errors = 0;

  longint      end_cycle = -1;
  reg_access_t reg_accesses[$];
  longint      sync_cycles[$];
  longint      reset_start[$];
  longint      reset_length[$];

  // Results
  reg_result_t reg_results[$];
  longint      irq_rises[$];
  longint      irq_falls[$];
  longint      sent_cycle[NUM_LINKS][$];
  logic [63:0] sent_data[NUM_LINKS][$];
  longint      refused_first[NUM_LINKS][$];
  longint      refused_last[NUM_LINKS][$];
  logic [63:0] refused_data[NUM_LINKS][$];
  longint unsigned singles_drawn = 0;
  longint unsigned asic_dropped = 0;
  int unsigned links_collected = 0;
  bit          collect = 1'b0;
  bit          reg_done = 1'b0;

  // Settings the testbench follows, for coverage only
  logic [WINDOW_W-1:0] window_setting = WINDOW_RESET;
  policy_e             policy_setting = POLICY_DISCARD;

  function automatic void error(string message);
    errors++;
    if (errors <= MESSAGES_MAX) $display("ERROR %0d tb: %s", cycle, message);
  endfunction

  function automatic bit in_reset(longint at);
    if (at < 0) return 1'b1;
    foreach (reset_start[index]) begin
      if (at >= reset_start[index] && at < reset_start[index] + reset_length[index]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reset follows the stimulus, one edge ahead
  always @(posedge clk) rst_n <= !in_reset(cycle + 1);

  // Detectors, one per link
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    cbd_detector #(
      .LINK(link)
    ) u_detector (
      .i_clk   (clk),
      .i_cycle (cycle),
      .o_tvalid(link_tvalid[link]),
      .i_tready(link_tready[link]),
      .o_tdata (link_tdata[link])
    );

    assign lane_events[link] = dut.g_link[link].u_ingress.o_lane;

    initial begin
      wait (stimulus_ready);
      u_detector.directed_cycle = stimulus.word_cycle[link];
      u_detector.directed_data = stimulus.word_data[link];
      u_detector.rise_after = stimulus.rise_after[link];
      u_detector.rise_offset = stimulus.rise_offset[link];
      u_detector.rise_data = stimulus.rise_data[link];
      u_detector.spans = stimulus.spans[link];
      u_detector.timebase_cycle = stimulus.timebase_cycle;
      u_detector.timebase_tick = stimulus.timebase_tick;
      stimulus.word_cycle[link].delete();
      stimulus.word_data[link].delete();

      wait (collect);
      u_detector.close_refusal();
      sent_cycle[link] = u_detector.sent_cycle;
      sent_data[link] = u_detector.sent_data;
      refused_first[link] = u_detector.refused_first;
      refused_last[link] = u_detector.refused_last;
      refused_data[link] = u_detector.refused_data;
      singles_drawn += u_detector.singles_drawn;
      asic_dropped += u_detector.asic_dropped;
      links_collected++;
    end
  end

  // Register slave master, host memory and host software
  cbd_axil_master #(
    .ADDR_W(AXIL_ADDR_W)
  ) u_axil (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .o_awvalid(axil_awvalid),
    .i_awready(axil_awready),
    .o_awaddr (axil_awaddr),
    .o_wvalid (axil_wvalid),
    .i_wready (axil_wready),
    .o_wdata  (axil_wdata),
    .o_wstrb  (axil_wstrb),
    .i_bvalid (axil_bvalid),
    .o_bready (axil_bready),
    .i_bresp  (axil_bresp),
    .o_arvalid(axil_arvalid),
    .i_arready(axil_arready),
    .o_araddr (axil_araddr),
    .i_rvalid (axil_rvalid),
    .o_rready (axil_rready),
    .i_rdata  (axil_rdata),
    .i_rresp  (axil_rresp)
  );

  cbd_axi_mem #(
    .ADDR_W(HOST_ADDR_W),
    .DATA_W(AXI_DATA_W),
    .ID_W  (AXI_ID_W),
    .NAME  ("host_mem")
  ) u_mem (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_awvalid(axi_awvalid),
    .o_awready(axi_awready),
    .i_awid   (axi_awid),
    .i_awaddr (axi_awaddr),
    .i_awlen  (axi_awlen),
    .i_awsize (axi_awsize),
    .i_awburst(axi_awburst),
    .i_wvalid (axi_wvalid),
    .o_wready (axi_wready),
    .i_wdata  (axi_wdata),
    .i_wstrb  (axi_wstrb),
    .i_wlast  (axi_wlast),
    .o_bvalid (mem_bvalid),
    .i_bready (mem_bready),
    .o_bid    (axi_bid),
    .o_bresp  (axi_bresp)
  );

  cbd_host u_host (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_cycle(cycle)
  );

  // Protocol monitors
  bind cbd_top cbd_axis_monitor #(
    .NUM_LINKS(NUM_LINKS)
  ) u_axis_monitor (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_tvalid(i_link_tvalid),
    .i_tready(o_link_tready),
    .i_tdata (i_link_tdata)
  );

  cbd_axil_monitor #(
    .ADDR_W(AXIL_ADDR_W)
  ) u_axil_monitor (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_cycle  (cycle),
    .i_awvalid(axil_awvalid),
    .i_awready(axil_awready),
    .i_awaddr (axil_awaddr),
    .i_wvalid (axil_wvalid),
    .i_wready (axil_wready),
    .i_wdata  (axil_wdata),
    .i_wstrb  (axil_wstrb),
    .i_bvalid (axil_bvalid),
    .i_bready (axil_bready),
    .i_bresp  (axil_bresp),
    .i_arvalid(axil_arvalid),
    .i_arready(axil_arready),
    .i_araddr (axil_araddr),
    .i_rvalid (axil_rvalid),
    .i_rready (axil_rready),
    .i_rdata  (axil_rdata),
    .i_rresp  (axil_rresp)
  );

  cbd_axi_monitor u_axi_monitor (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_cycle    (cycle),
    .i_awvalid  (axi_awvalid),
    .i_awready  (axi_awready),
    .i_awid     (axi_awid),
    .i_awaddr   (axi_awaddr),
    .i_awlen    (axi_awlen),
    .i_awsize   (axi_awsize),
    .i_awburst  (axi_awburst),
    .i_awcache  (axi_awcache),
    .i_awprot   (axi_awprot),
    .i_wvalid   (axi_wvalid),
    .i_wready   (axi_wready),
    .i_wdata    (axi_wdata),
    .i_wstrb    (axi_wstrb),
    .i_wlast    (axi_wlast),
    .i_bvalid   (axi_bvalid),
    .i_bready   (axi_bready),
    .i_bid      (axi_bid),
    .i_bresp    (axi_bresp),
    .i_lm_valid (dut.u_dma.i_lm_valid),
    .i_lm_record(dut.u_dma.i_lm_record),
    .i_fr_valid (dut.u_dma.i_fr_valid),
    .i_fr_ready (dut.u_dma.o_fr_ready),
    .i_fr_record(dut.u_dma.i_fr_record)
  );

  // Write responses held back before a reset that must find bursts outstanding, so that every
  // burst whose address is taken in that time is still owed when the reset comes
  longint hold_reset[$];
  bit     hold_b;

  always_comb begin
    hold_b = 1'b0;
    foreach (hold_reset[index]) begin
      if (cycle >= hold_reset[index] - HOLD_CYCLES && cycle < hold_reset[index]) hold_b = 1'b1;
    end
  end

  assign axi_bvalid = mem_bvalid && !hold_b;
  assign mem_bready = axi_bready && !hold_b;

  always @(posedge clk) begin
    foreach (hold_reset[index]) begin
      if (cycle == hold_reset[index]) begin
        if (u_axi_monitor.outstanding == 0) begin
          error($sformatf("no AXI4 burst outstanding at the reset in %0d", cycle));
        end else begin
          $display("tb: %0d AXI4 bursts outstanding at the reset in %0d", u_axi_monitor.outstanding,
                   cycle);
        end
      end
    end
  end

  // FIFO-full and sorter stall ticks, from the link FIFO RAM ports and the merge to sorter
  // handshake
  logic [NUM_LINKS-1:0]                          link_start;
  logic [NUM_LINKS-1:0]                          fifo_write;
  logic [NUM_LINKS-1:0][$clog2(FIFO_DEPTH)-1:0] fifo_write_addr;
  logic [NUM_LINKS-1:0]                          fifo_read;
  logic [NUM_LINKS-1:0][$clog2(FIFO_DEPTH)-1:0] fifo_read_addr;

  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_fifo
    assign link_start[link] = dut.g_link[link].u_ingress.i_start;
    assign fifo_write[link] = dut.g_link[link].u_ingress.u_fifo_ram.i_wr_en;
    assign fifo_write_addr[link] = dut.g_link[link].u_ingress.u_fifo_ram.i_wr_addr;
    assign fifo_read[link] = dut.g_link[link].u_ingress.u_fifo_ram.i_rd_en;
    assign fifo_read_addr[link] = dut.g_link[link].u_ingress.u_fifo_ram.i_rd_addr;
  end

  cbd_busy_monitor #(
    .NUM_LINKS (NUM_LINKS),
    .FIFO_DEPTH(FIFO_DEPTH)
  ) u_busy (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .i_cycle          (cycle),
    .i_start          (link_start),
    .i_fifo_write     (fifo_write),
    .i_fifo_write_addr(fifo_write_addr),
    .i_fifo_read      (fifo_read),
    .i_fifo_read_addr (fifo_read_addr),
    .i_offer_valid    (dut.u_merge.o_out_valid),
    .i_offer_ready    (dut.u_merge.i_out_ready)
  );

  // Latency probe and coverage
  cbd_latency_probe #(
    .NUM_LINKS(NUM_LINKS)
  ) u_latency (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_cycle     (cycle),
    .i_tvalid    (link_tvalid),
    .i_tready    (link_tready),
    .i_tdata     (link_tdata),
    .i_lane      (lane_events),
    .i_merge     (merge_event),
    .i_item_valid(dut.u_merge.o_out_valid),
    .i_item_ready(dut.u_merge.i_out_ready),
    .i_item      (dut.u_merge.o_out),
    .i_sorter    (sorter_events)
  );

  cbd_top_coverage #(
    .NUM_LINKS(NUM_LINKS)
  ) u_coverage (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_lane       (lane_events),
    .i_merge      (merge_event),
    .i_sorter     (sorter_events),
    .i_awvalid    (axi_awvalid),
    .i_awready    (axi_awready),
    .i_wvalid     (axi_wvalid),
    .i_wready     (axi_wready),
    .i_bvalid     (axi_bvalid),
    .i_bready     (axi_bready),
    .i_bresp      (axi_bresp),
    .i_outstanding(3'(u_axi_monitor.outstanding))
  );

  function automatic string response_name(logic [1:0] resp);
    if (resp == RESP_OKAY) return "OKAY";
    return "SLVERR";
  endfunction

  function automatic string access_name(bit write);
    if (write) return "write";
    return "read";
  endfunction

  // The build and the models follow the stimulus
  task automatic configure();
    bit fits;

    fits = (stimulus.build_name == "large" && NUM_LINKS == 32 && WINDOW_DEPTH == 32 &&
            DELAY_DEPTH == 128) ||
           (stimulus.build_name == "small" && NUM_LINKS == 8 && WINDOW_DEPTH == 16 &&
            DELAY_DEPTH == 64);
    if (stimulus.build_name != "" && !fits) begin
      stimulus.error($sformatf("stimulus is for the %s build, testbench has %0d links",
                               stimulus.build_name, NUM_LINKS));
    end
    if (stimulus.frame_len_min >= 0 && stimulus.frame_len_min != longint'(FRAME_LEN_MIN)) begin
      stimulus.error($sformatf("stimulus wants FRAME_LEN_MIN %0d, testbench has %0d",
                               stimulus.frame_len_min, FRAME_LEN_MIN));
    end

    if (stimulus.mem_given) begin
      u_mem.set_stall(stimulus.mem_stall, stimulus.mem_stall, 0);
      u_mem.set_seed(stimulus.mem_seed);
    end
    foreach (stimulus.mem_errors[index]) u_mem.fail_on_burst(stimulus.mem_errors[index]);
    u_host.period = stimulus.host_period;
    u_host.max_records = stimulus.host_max;

    end_cycle = stimulus.end_cycle;
    u_latency.timebase_cycle = stimulus.timebase_cycle;
    u_latency.timebase_tick = stimulus.timebase_tick;
    reg_accesses = stimulus.reg_accesses;
    sync_cycles = stimulus.sync_cycles;
    reset_start = stimulus.reset_start;
    reset_length = stimulus.reset_length;
    hold_reset = stimulus.hold_reset;
  endtask

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "";
    if (!$value$plusargs("out=%s", out_path)) out_path = "";
    if (!$value$plusargs("sent=%s", sent_path)) sent_path = "";
    if (!$value$plusargs("name=%s", name)) begin
      name = stim_path;
      for (int index = name.len() - 1; index >= 0; index--) begin
        if (name.getc(index) == "/") begin
          name = name.substr(index + 1, name.len() - 1);
          break;
        end
      end
      if (name.len() > 5 && name.substr(name.len() - 5, name.len() - 1) == ".stim") begin
        name = name.substr(0, name.len() - 6);
      end
    end

    if (stim_path == "" || out_path == "" || sent_path == "") begin
      $display("FAIL %s needs +stim=<file>, +out=<file> and +sent=<file>", name);
      $finish;
    end

    stimulus = new(NUM_LINKS, AXIL_ADDR_W);
    stimulus.load(stim_path);
    configure();
    if (stimulus.errors != 0) begin
      $display("FAIL %s stimulus (%0d problems)", name, stimulus.errors);
      $finish;
    end
    stimulus_ready = 1'b1;
  end

  // Time sync pulses
  always @(posedge clk) begin
    time_sync <= 1'b0;
    while (sync_cycles.size() != 0 && sync_cycles[0] <= cycle + 1) begin
      if (sync_cycles[0] == cycle + 1) time_sync <= 1'b1;
      void'(sync_cycles.pop_front());
    end
  end

  // BASE_LO, BASE_HI and SIZE of one ring
  function automatic bit in_layout(logic [15:0] addr, logic [15:0] block);
    return addr[15:2] >= block[15:2] && addr[15:2] <= block[15:2] + 14'd2;
  endfunction

  function automatic void follow_settings(reg_result_t result);
    if (!result.write || result.resp != RESP_OKAY) return;
    u_latency.note_write(result.addr, result.data);
    if (in_layout(result.addr, ADDR_LM_LAYOUT)) u_host.layout_writes[0]++;
    if (in_layout(result.addr, ADDR_FR_LAYOUT)) u_host.layout_writes[1]++;
    if (result.addr == ADDR_WINDOW) window_setting = result.data[WINDOW_W-1:0];
    if (result.addr == ADDR_POLICY) policy_setting = policy_e'(result.data[1:0]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      window_setting = WINDOW_RESET;
      policy_setting = POLICY_DISCARD;
    end
  end

  // Register handshake cycles. An access returns at its B or R handshake, which comes after
  // the handshakes kept here, so they are settled by then. The R handshake is taken from the
  // return cycle instead, because this block may not have run yet in that cycle.
  longint axil_address_cycle = -1;
  longint axil_data_cycle = -1;

  always @(posedge clk) begin
    if ((axil_awvalid && axil_awready) || (axil_arvalid && axil_arready)) begin
      axil_address_cycle = cycle;
    end
    if (axil_wvalid && axil_wready) axil_data_cycle = cycle;
  end

  // One access on the register master, issued in the next cycle
  task automatic perform(input bit write, input logic [15:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, output reg_result_t result, output bit aborted);
    result = '{cycle: cycle + 1, write: write, addr: addr, data: '0, resp: RESP_OKAY,
               address_cycle: -1, data_cycle: -1, response_cycle: -1};
    if (write) begin
      result.data = data;
      u_axil.write(addr, data, strb, result.resp, aborted);
      result.data_cycle = axil_data_cycle;
    end else begin
      u_axil.read(addr, result.data, result.resp, aborted);
      result.data_cycle = cycle;
    end
    result.address_cycle = axil_address_cycle;
    result.response_cycle = cycle;
  endtask

  // An arm a few ticks past the W just read, each access issued as soon as the one before
  // returns. W is read in time units and APPLY_TIME written in ticks, so the WMARK_LO value is
  // placed next to local time to recover the tick bits above it. APPLY_TIME_HI is the scenario's.
  task automatic arm_near(reg_access_t access);
    reg_result_t result;
    bit          aborted;
    string       text;
    longint      here;
    longint      watermark;
    longint      apply;

    text = "";
    for (int step = 0; step < 4; step++) begin
      case (step)
        0, 3: perform(1'b0, ADDR_WMARK_LO, '0, 4'hF, result, aborted);
        1: begin
          here = stimulus.local_time(cycle + 1) * 128;
          watermark = here + longint'($signed(result.data - here[31:0]));
          apply = (watermark >>> 7) + access.lead;
          perform(1'b1, ADDR_APPLY_TIME_LO, apply[31:0], 4'hF, result, aborted);
        end
        default: perform(1'b1, ADDR_COMMAND, 32'd1, 4'hF, result, aborted);
      endcase
      if (aborted) begin
        $display("NOTE %0d tb: arm near W issued at %0d cut by reset", cycle, result.cycle);
        break;
      end
      reg_results.push_back(result);
      follow_settings(result);
      if (step != 0) text = {text, "\n"};
      if (result.write) begin
        text = {text, $sformatf("reg %0d W %0d %0d", result.cycle, result.addr, result.data)};
      end else begin
        text = {text, $sformatf("reg %0d R %0d", result.cycle, result.addr)};
      end
    end
    stimulus.kept_lines[access.line] = text;
  endtask

  // Register accesses from the stimulus. We take the master a few cycles early so that a host
  // access cannot delay the stimulus. An access due in reset waits for its end, and one cut by
  // reset is not reported, because it got no response.
  initial begin
    reg_access_t access;
    reg_result_t result;
    bit          aborted;

    wait (stimulus_ready);
    @(posedge clk);
    foreach (reg_accesses[index]) begin
      access = reg_accesses[index];
      while (cycle + 1 + CLAIM_AHEAD < access.cycle) @(posedge clk);
      u_axil.claim(1'b1);
      while (cycle + 1 < access.cycle || in_reset(cycle + 1)) @(posedge clk);

      if (access.near) begin
        arm_near(access);
        u_axil.hand_back();
        continue;
      end
      perform(access.write, access.addr, access.data, access.strb, result, aborted);
      u_axil.hand_back();

      if (aborted) begin
        $display("NOTE %0d tb: %s 0x%03h issued at %0d cut by reset", cycle,
                 access_name(access.write), access.addr, result.cycle);
        continue;
      end
      reg_results.push_back(result);
      follow_settings(result);

      // Expected values are the checker's to judge, so a mismatch is only noted here
      if (access.check && result.resp != access.resp) begin
        $display("NOTE %0d tb: %s 0x%03h issued at %0d: response %s, scenario expects %s", cycle,
                 access_name(access.write), access.addr, result.cycle,
                 response_name(result.resp), response_name(access.resp));
      end
      if (access.check && !access.write && result.data != access.data) begin
        $display("NOTE %0d tb: read 0x%03h issued at %0d: 0x%08h, scenario expects 0x%08h", cycle,
                 access.addr, result.cycle, result.data, access.data);
      end
    end
    reg_done = 1'b1;
  end

  // Interrupt edges
  logic irq_previous = 1'b0;

  always @(posedge clk) begin
    if (cycle >= 0) begin
      if (irq === 1'b1 && irq_previous !== 1'b1) irq_rises.push_back(cycle);
      if (irq !== 1'b1 && irq_previous === 1'b1) irq_falls.push_back(cycle);
      irq_previous <= irq;
    end
  end

  // TREADY edges of every link, the first cycle of each level. TREADY is low in reset, so the
  // record starts from low at cycle 0.
  logic   [NUM_LINKS-1:0] tready_previous = '0;
  longint                 tready_cycle[$];
  int                     tready_link[$];
  bit                     tready_level[$];

  always @(posedge clk) begin
    if (cycle >= 0) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if ((link_tready[link] === 1'b1) != tready_previous[link]) begin
          tready_cycle.push_back(cycle);
          tready_link.push_back(link);
          tready_level.push_back(link_tready[link] === 1'b1);
          tready_previous[link] = (link_tready[link] === 1'b1);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_irq_known: assert property (@(posedge clk) rst_n |-> !$isunknown(irq))
  else error("o_irq unknown after reset");
`endif

  // Watchdog
  always @(posedge clk) begin
    if (stimulus_ready && cycle > end_cycle + END_MARGIN) begin
      $display("FAIL %s watchdog (cycle %0d, end %0d, register accesses done %0d, host done %0d)",
               name, cycle, end_cycle, reg_done, u_host.final_done);
      $finish;
    end
    if (u_axil.active_cycles > ACCESS_TIMEOUT) begin
      $display("FAIL %s watchdog (register access without response for %0d cycles)", name,
               u_axil.active_cycles);
      $finish;
    end
  end

  // Output file
  task automatic write_results();
    int          file;
    int unsigned next[NUM_LINKS];
    int          pick;

    file = $fopen(out_path, "w");
    if (file == 0) begin
      error($sformatf("cannot write %s", out_path));
      return;
    end

    // Refused words in (cycle, link) order
    foreach (next[link]) next[link] = 0;
    forever begin
      pick = -1;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (next[link] < refused_first[link].size() &&
            (pick < 0 || refused_first[link][next[link]] < refused_first[pick][next[pick]])) begin
          pick = link;
        end
      end
      if (pick < 0) break;
      $fdisplay(file, "refused %0d %0d 0x%016h %0d", refused_first[pick][next[pick]], pick,
                refused_data[pick][next[pick]], refused_last[pick][next[pick]]);
      next[pick]++;
    end

    foreach (reg_results[index]) begin
      if (reg_results[index].write) begin
        $fdisplay(file, "regwrite %0d 0x%03h %s", reg_results[index].cycle, reg_results[index].addr,
                  response_name(reg_results[index].resp));
      end else begin
        $fdisplay(file, "regread %0d 0x%03h 0x%08h %s", reg_results[index].cycle,
                  reg_results[index].addr, reg_results[index].data,
                  response_name(reg_results[index].resp));
      end
      $fdisplay(file, "axil_accept %0d %0d %0d %0d", reg_results[index].cycle,
                reg_results[index].address_cycle, reg_results[index].data_cycle,
                reg_results[index].response_cycle);
    end

    foreach (u_host.records[0][index]) $fdisplay(file, "lm 0x%032h", u_host.records[0][index]);
    foreach (u_host.records[1][index]) $fdisplay(file, "fr 0x%032h", u_host.records[1][index]);

    $fdisplay(file, "dma_stall_ticks %0d", u_axi_monitor.stall_ticks);
    foreach (u_axi_monitor.stall_first[index]) begin
      $fdisplay(file, "dma_stall %0d %0d", u_axi_monitor.stall_first[index],
                u_axi_monitor.stall_last[index]);
    end
    foreach (u_axi_monitor.reset_cycle[index]) begin
      $fdisplay(file, "reset_outstanding %0d %0d", u_axi_monitor.reset_cycle[index],
                u_axi_monitor.reset_bursts[index]);
    end
    foreach (irq_rises[index]) $fdisplay(file, "irq_rise %0d", irq_rises[index]);
    $fdisplay(file, "irq_falls %0d", irq_falls.size());
    foreach (irq_falls[index]) $fdisplay(file, "irq_fall %0d", irq_falls[index]);
    foreach (tready_cycle[index]) begin
      $fdisplay(file, "tready %0d %0d %0d", tready_cycle[index], tready_link[index],
                tready_level[index]);
    end
    $fdisplay(file, "tready_edges %0d", tready_cycle.size());
    $fdisplay(file, "dma_bursts %0d", u_axi_monitor.bursts.size());
    foreach (u_axi_monitor.record_cycle[index]) begin
      $fdisplay(file, "dma_in %0d %0d 0x%032h", u_axi_monitor.record_cycle[index],
                u_axi_monitor.record_frame[index], u_axi_monitor.record_data[index]);
    end
    foreach (u_axi_monitor.bursts[index]) begin
      $fdisplay(file, "burst %0d %0d 0x%0h %0d %0d %0d %0d", u_axi_monitor.bursts[index].issue,
                u_axi_monitor.bursts[index].accept, u_axi_monitor.bursts[index].addr,
                u_axi_monitor.bursts[index].length, u_axi_monitor.bursts[index].last,
                u_axi_monitor.bursts[index].response, u_axi_monitor.bursts[index].resp);
      foreach (u_axi_monitor.beat_data[index][beat]) begin
        $fdisplay(file, "beat 0x%032h", u_axi_monitor.beat_data[index][beat]);
      end
    end
    if (stimulus.busy_exact) $fdisplay(file, "busy_exact");
    for (int link = 0; link < NUM_LINKS; link++) begin
      $fdisplay(file, "fifo_full_ticks %0d %0d", link, u_busy.full_ticks[link]);
      foreach (u_busy.full_first[link][index]) begin
        $fdisplay(file, "fifo_full %0d %0d %0d", link, u_busy.full_first[link][index],
                  u_busy.full_last[link][index]);
      end
    end
    $fdisplay(file, "sorter_stall_ticks %0d", u_busy.stall_ticks);
    foreach (u_busy.stall_first[index]) begin
      $fdisplay(file, "sorter_stall %0d %0d", u_busy.stall_first[index], u_busy.stall_last[index]);
    end
    // Singles behind a sorter stall count here too
    $fdisplay(file, "latency_max %0d", (u_latency.stalled_max > u_latency.latency_max) ?
              u_latency.stalled_max : u_latency.latency_max);
    $fdisplay(file, "cycles %0d", cycle);
    $fclose(file);
  endtask

  // The stimulus the model reads: every line but the words and their generators, then every
  // word the block took at the cycle of its handshake
  task automatic write_sent();
    int          file;
    int unsigned next[NUM_LINKS];
    int          pick;

    file = $fopen(sent_path, "w");
    if (file == 0) begin
      error($sformatf("cannot write %s", sent_path));
      return;
    end
    foreach (stimulus.kept_lines[index]) $fdisplay(file, "%s", stimulus.kept_lines[index]);
    $fdisplay(file, "# Words taken at the link ports, written by the testbench");

    foreach (next[link]) next[link] = 0;
    forever begin
      pick = -1;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (next[link] < sent_cycle[link].size() &&
            (pick < 0 || sent_cycle[link][next[link]] < sent_cycle[pick][next[pick]])) begin
          pick = link;
        end
      end
      if (pick < 0) break;
      $fdisplay(file, "word %0d %0d %016h", sent_cycle[pick][next[pick]], pick,
                sent_data[pick][next[pick]]);
      next[pick]++;
    end
    $fclose(file);
  endtask

  // Coverage of what the host saw. Window edges are judged against the last WINDOW written.
  task automatic sample_coverage();
    pair_record_t  pair;
    frame_header_t header;

    foreach (u_host.records[0][index]) begin
      pair = pair_record_t'(u_host.records[0][index]);
      u_coverage.sample_pair(pair, window_setting, policy_setting);
    end
    foreach (u_host.records[1][index]) begin
      header = frame_header_t'(u_host.records[1][index]);
      if (header.kind == REC_FRAME_HEADER) u_coverage.sample_close(header);
    end
    foreach (reg_results[index]) begin
      if (reg_results[index].write && reg_results[index].addr == ADDR_COMMAND &&
          reg_results[index].data[0]) begin
        u_coverage.sample_arm(reg_results[index].resp != RESP_OKAY);
      end
    end
  endtask

  // End of the run: let the register accesses finish, drain the rings, write the results
  initial begin
    longint refused_total;
    longint sent_total;

    wait (stimulus_ready);
    while (cycle < end_cycle) @(posedge clk);
    wait (reg_done);
    u_host.final_request = 1'b1;
    wait (u_host.final_done);

    collect = 1'b1;
    wait (links_collected == NUM_LINKS);
    refused_total = 0;
    sent_total = 0;
    foreach (refused_first[link]) refused_total += longint'(refused_first[link].size());
    foreach (sent_cycle[link]) sent_total += longint'(sent_cycle[link].size());
    write_results();
    write_sent();
    sample_coverage();

    $display("tb: %0d cycles, %0d directed words, %0d words taken, %0d held before taken", cycle,
             stimulus.words_total, sent_total, refused_total);
    $display("tb: %0d register accesses", reg_results.size());
    $display("tb: %0d background singles drawn, %0d words dropped in full detector buffers",
             singles_drawn, asic_dropped);
    $display("tb: %0d list-mode and %0d frame records, %0d host visits, %0d restarts, %0d bursts",
             u_host.records[0].size(), u_host.records[1].size(), u_host.visits, u_host.restarts,
             u_mem.bursts);
    $display("tb: decision latency max %0d cycles (module %0d, decided at %0d), bound %0d",
             u_latency.latency_max, u_latency.latency_max_module, u_latency.latency_max_cycle,
             u_latency.bound_max);
    $display("tb: latency of %0d singles measured, %0d outside the premise, %0d decided %s",
             u_latency.measured, u_latency.exempt, u_latency.outside_sorter,
             $sformatf("before the sorter, %0d undecided at the end", u_latency.undecided()));
    $display("tb: latency of %0d singles behind a sorter stall up to %0d cycles, %0d %s",
             u_latency.stalled, u_latency.stalled_max, u_latency.stalled_net_max,
             "without the stall cycles");
    $display("tb: latency premise broken in %0d cycles with a link silent, %0d with a link %s",
             u_latency.silent_cycles, u_latency.lagging_cycles,
             $sformatf("behind and not lagging, sorter stalled in %0d cycles",
                       u_latency.stall_cycles));
    $display("tb: latency of %0d of %0d singles taken asserted (%0.1f%%), %0d stalled ones %s",
             u_latency.asserted, u_latency.arrivals,
             100.0 * real'(u_latency.asserted) / real'((u_latency.arrivals > 0) ?
                                                        u_latency.arrivals : 1),
             u_latency.stalled_taken, $sformatf("taken at their first offer up to %0d cycles",
                                                u_latency.stalled_taken_max));
    if (u_latency.unmatched != 0) begin
      $display("NOTE latency probe: %0d decisions or sorter entries matched no single",
               u_latency.unmatched);
    end

    errors += dut.u_axis_monitor.errors + u_axil_monitor.errors + u_axi_monitor.errors +
              u_host.errors + u_mem.errors + u_latency.errors + u_busy.errors;
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s (%0d testbench errors)", name, errors);
    $finish;
  end

endmodule
