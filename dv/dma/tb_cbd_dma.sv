// Unit testbench for cbd_dma
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
// verilator lint_off UNUSEDSIGNAL
module tb_cbd_dma;
  import cbd_pkg::*;

  localparam int LIST = 0;
  localparam int FRAME = 1;
  localparam int RINGS = 2;
  localparam int SLOTS_MAX = 8192;
  localparam int OUTSTANDING_MAX = 4;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam int BANK_PERIOD = 700;
  localparam real THROUGHPUT_MIN = 0.95;
  localparam int HISTORY = 6;

  // Default ring placement
  localparam logic [HOST_ADDR_W-1:0] LM_BASE = 64'h0000_0001_0001_0000;
  localparam int                     LM_SIZE = 1024;
  localparam logic [HOST_ADDR_W-1:0] FR_BASE = 64'h0000_0001_0010_0000;
  localparam int                     FR_SIZE = 256;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  longint unsigned           cycle = 0;
  int unsigned               errors = 0;

  always #1 clk = ~clk;

  // DUT ports
  ring_cfg_t                 cfg[RINGS];
  logic [15:0]               flush_timeout = 16'd16;
  logic [RING_PTR_W-1:0]     wr_ptr[RINGS];
  logic                      idle;
  logic                      dma_error;
  logic                      error_clear = 1'b0;
  frame_view_t               view = '0;
  logic                      lm_valid = 1'b0;
  logic [RECORD_W-1:0]       lm_record = '0;
  fslot_t                    lm_slot = '0;
  logic                      fr_valid = 1'b0;
  logic                      fr_ready;
  logic [RECORD_W-1:0]       fr_record = '0;
  record_loss_t              loss;
  logic                      stall;

  logic                      awvalid;
  logic                      awready;
  logic [AXI_ID_W-1:0]       awid;
  logic [HOST_ADDR_W-1:0]    awaddr;
  logic [7:0]                awlen;
  logic [2:0]                awsize;
  logic [1:0]                awburst;
  logic [3:0]                awcache;
  logic [2:0]                awprot;
  logic                      wvalid;
  logic                      wready;
  logic [AXI_DATA_W-1:0]     wdata;
  logic [AXI_DATA_W/8-1:0]   wstrb;
  logic                      wlast;
  logic                      bvalid;
  logic                      bready;
  logic [AXI_ID_W-1:0]       bid;
  logic [1:0]                bresp;

  cbd_dma u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_lm_cfg       (cfg[LIST]),
    .i_fr_cfg       (cfg[FRAME]),
    .i_flush_timeout(flush_timeout),
    .o_lm_wr_ptr    (wr_ptr[LIST]),
    .o_fr_wr_ptr    (wr_ptr[FRAME]),
    .o_idle         (idle),
    .o_error        (dma_error),
    .i_error_clear  (error_clear),
    .i_view         (view),
    .i_lm_valid     (lm_valid),
    .i_lm_record    (lm_record),
    .i_lm_slot      (lm_slot),
    .i_fr_valid     (fr_valid),
    .o_fr_ready     (fr_ready),
    .i_fr_record    (fr_record),
    .o_loss         (loss),
    .o_stall        (stall),
    .o_awvalid      (awvalid),
    .i_awready      (awready),
    .o_awid         (awid),
    .o_awaddr       (awaddr),
    .o_awlen        (awlen),
    .o_awsize       (awsize),
    .o_awburst      (awburst),
    .o_awcache      (awcache),
    .o_awprot       (awprot),
    .o_wvalid       (wvalid),
    .i_wready       (wready),
    .o_wdata        (wdata),
    .o_wstrb        (wstrb),
    .o_wlast        (wlast),
    .i_bvalid       (bvalid),
    .o_bready       (bready),
    .i_bid          (bid),
    .i_bresp        (bresp)
  );

  cbd_axi_mem #(
    .ADDR_W(HOST_ADDR_W),
    .DATA_W(AXI_DATA_W),
    .ID_W  (AXI_ID_W),
    .NAME  ("host memory")
  ) u_mem (
    .i_clk    (clk),
    .i_rst_n  (rst_n),
    .i_awvalid(awvalid),
    .o_awready(awready),
    .i_awid   (awid),
    .i_awaddr (awaddr),
    .i_awlen  (awlen),
    .i_awsize (awsize),
    .i_awburst(awburst),
    .i_wvalid (wvalid),
    .o_wready (wready),
    .i_wdata  (wdata),
    .i_wstrb  (wstrb),
    .i_wlast  (wlast),
    .o_bvalid (bvalid),
    .i_bready (bready),
    .o_bid    (bid),
    .o_bresp  (bresp)
  );

  // Ring on its own, for the rewind case
  localparam int RING_LEN_W = $clog2(BURST_MAX + 1);
  localparam int RING_CASE_SIZE = 8;

  ring_cfg_t                 ring_cfg = '{base: 64'h0000_0001_0200_0000,
                                          size: RING_PTR_W'(RING_CASE_SIZE),
                                          rd_ptr: '0};
  logic                      ring_push = 1'b0;
  logic [RECORD_W-1:0]       ring_record = '0;
  logic                      ring_can_accept;
  logic                      ring_full;
  logic                      ring_req_valid;
  logic [RING_LEN_W-1:0]     ring_req_len;
  logic [HOST_ADDR_W-1:0]    ring_req_addr;
  logic                      ring_req_wrap;
  logic                      ring_grant = 1'b0;
  logic                      ring_rd_en = 1'b0;
  logic [RECORD_W-1:0]       ring_rd_data;
  logic                      ring_ack = 1'b0;
  logic [RING_LEN_W-1:0]     ring_ack_len = '0;
  logic                      ring_ack_wrap = 1'b0;
  logic                      ring_halt = 1'b0;
  logic                      ring_rewind = 1'b0;
  logic [RING_PTR_W-1:0]     ring_wr_ptr;
  logic [LOST_COUNT_W-1:0]   ring_pending;
  logic                      ring_empty;

  cbd_dma_ring #(
    .DEPTH(16)
  ) u_ring (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_cfg          (ring_cfg),
    .i_flush_timeout(16'd4),
    .i_push         (ring_push),
    .i_record       (ring_record),
    .o_can_accept   (ring_can_accept),
    .o_ring_full    (ring_full),
    .o_req_valid    (ring_req_valid),
    .o_req_len      (ring_req_len),
    .o_req_addr     (ring_req_addr),
    .o_req_wrap     (ring_req_wrap),
    .i_grant        (ring_grant),
    .i_rd_en        (ring_rd_en),
    .o_rd_data      (ring_rd_data),
    .i_ack          (ring_ack),
    .i_ack_len      (ring_ack_len),
    .i_ack_wrap     (ring_ack_wrap),
    .i_halt         (ring_halt),
    .i_rewind       (ring_rewind),
    .o_wr_ptr       (ring_wr_ptr),
    .o_pending      (ring_pending),
    .o_empty        (ring_empty)
  );

  // Stimulus knobs, set by the test sequence
  int unsigned               lm_percent = 0;
  int unsigned               fr_percent = 0;
  bit                        lm_once = 1'b0;
  int unsigned               lm_run_left = 0;
  bit                        fr_once = 1'b0;
  int unsigned               host_period[RINGS] = '{1, 1};
  int unsigned               host_batch[RINGS] = '{4, 4};
  int unsigned               reset_hold = 4;
  bit                        offer_after_reset = 1'b1;
  bit                        cfg_request[RINGS] = '{1'b0, 1'b0};
  logic [HOST_ADDR_W-1:0]    cfg_base_request[RINGS];
  int unsigned               cfg_size_request[RINGS];
  bit                        clear_request = 1'b0;

  // Ring model: what each slot must hold, and which slots the host has not read yet
  logic [RECORD_W-1:0]       slot_model[RINGS][SLOTS_MAX];
  bit                        unread[RINGS][SLOTS_MAX];
  logic [HOST_ADDR_W-1:0]    base[RINGS] = '{LM_BASE, FR_BASE};
  int unsigned               size[RINGS] = '{LM_SIZE, FR_SIZE};
  int unsigned               alloc[RINGS];
  int unsigned               rd[RINGS];
  int unsigned               issue_slot[RINGS];
  int unsigned               wr_seen[RINGS];
  int unsigned               wr_settle[RINGS];
  int unsigned               rd_history[RINGS][HISTORY];
  longint unsigned           next_number[RINGS] = '{0, 0};
  longint signed             last_found[RINGS];
  longint unsigned           must_find[RINGS];
  bit                        must_find_valid[RINGS];

  // Accounting since the last reset
  longint unsigned           offered[RINGS];
  longint unsigned           accepted[RINGS];
  longint unsigned           found[RINGS];
  longint unsigned           lost[3];
  longint unsigned           bus_expected;

  // Previous cycle
  bit                        offer_pending;
  logic [RECORD_W-1:0]       offer_record;
  fslot_t                    offer_slot;
  bit                        error_prev;
  bit                        stall_expected;
  logic                      bank_prev;
  int unsigned               held_wr[RINGS];

  // Measurements
  longint unsigned           aw_count = 0;
  longint unsigned           w_beats = 0;
  longint unsigned           stall_ticks = 0;
  longint unsigned           page_splits = 0;
  longint unsigned           ring_end_splits = 0;
  longint unsigned           ring_switches = 0;
  int                        last_aw_ring = -1;
  int                        last_commit_ring = -1;
  longint unsigned           contested_commits = 0;
  int unsigned               outstanding_max = 0;
  int unsigned               error_episodes = 0;
  int unsigned               in_flight_at_error_max = 0;
  int unsigned               full_with_outstanding = 0;
  bit                        probe_armed = 1'b0;
  longint unsigned           probe_offer = 0;
  longint unsigned           probe_aw = 0;
  bit                        probe_offer_seen = 1'b0;
  bit                        probe_aw_seen = 1'b0;
  logic [7:0]                probe_awlen;
  bit                        backlog_armed = 1'b0;
  longint unsigned           backlog_number;
  int unsigned               backlog_slot;
  longint unsigned           backlog_offer = 0;
  longint unsigned           backlog_aw = 0;
  bit                        backlog_offer_seen = 1'b0;
  bit                        backlog_aw_seen = 1'b0;
  logic [7:0]                backlog_awlen;

  int unsigned               stall_percents[3] = '{0, 10, 50};

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("tb_cbd_dma: cycle %0d: %s", cycle, message);
  endfunction

  function automatic logic [RECORD_W-1:0] make_record(int ring, longint unsigned number);
    logic [63:0] mix;
    mix = (number + 64'(ring) * 64'h1_0000) * 64'h9E37_79B9_7F4A_7C15;
    return {ring == LIST ? REC_PROMPT : REC_FRAME_HEADER, 4'(ring), 56'(number), mix};
  endfunction

  function automatic int unsigned distance(int ring, int unsigned from, int unsigned to);
    return (to >= from) ? to - from : to + size[ring] - from;
  endfunction

  function automatic int unsigned step(int ring, int unsigned slot, int unsigned count);
    return (slot + count) % size[ring];
  endfunction

  function automatic void forget_rings();
    for (int ring = 0; ring < RINGS; ring++) begin
      for (int slot = 0; slot < SLOTS_MAX; slot++) unread[ring][slot] = 1'b0;
      alloc[ring]      = 0;
      rd[ring]         = 0;
      issue_slot[ring] = 0;
      wr_seen[ring]    = 0;
      wr_settle[ring]  = 3;
      last_found[ring] = -1;
      for (int index = 0; index < HISTORY; index++) rd_history[ring][index] = 0;
    end
  endfunction

  function automatic void clear_accounts();
    for (int ring = 0; ring < RINGS; ring++) begin
      offered[ring]  = 0;
      accepted[ring] = 0;
      found[ring]    = 0;
    end
    lost         = '{0, 0, 0};
    bus_expected = 0;
  endfunction

  function automatic void take_record(int ring, logic [RECORD_W-1:0] record);
    int unsigned slot;
    slot = alloc[ring];
    if (unread[ring][slot]) fail($sformatf("ring %0d: record taken into unread slot %0d", ring, slot));
    slot_model[ring][slot] = record;
    unread[ring][slot]     = 1'b1;
    alloc[ring]            = step(ring, slot, 1);
    accepted[ring]++;
    if (alloc[ring] == rd[ring]) fail($sformatf("ring %0d: allocation reached the read pointer", ring));
  endfunction

  function automatic void read_slot(int ring);
    logic [RECORD_W-1:0] data;
    longint signed       number;
    data = u_mem.peek(base[ring] + HOST_ADDR_W'(rd[ring]) * RECORD_BYTES);
    number = longint'(data[119:64]);
    if (!unread[ring][rd[ring]]) begin
      fail($sformatf("ring %0d: slot %0d below the write pointer holds no new record", ring, rd[ring]));
    end else if (data !== slot_model[ring][rd[ring]]) begin
      fail($sformatf("ring %0d: slot %0d holds %h, expected %h", ring, rd[ring], data,
                     slot_model[ring][rd[ring]]));
    end else if (number <= last_found[ring]) begin
      fail($sformatf("ring %0d: record %0d found after %0d", ring, number, last_found[ring]));
    end
    if (must_find_valid[ring] && longint'(must_find[ring]) == number) must_find_valid[ring] = 1'b0;
    last_found[ring]         = number;
    unread[ring][rd[ring]]   = 1'b0;
    rd[ring]                 = step(ring, rd[ring], 1);
    found[ring]++;
  endfunction

  function automatic int ring_of(logic [HOST_ADDR_W-1:0] addr);
    for (int ring = 0; ring < RINGS; ring++) begin
      if (addr >= base[ring] && addr < base[ring] + HOST_ADDR_W'(size[ring]) * RECORD_BYTES) begin
        return ring;
      end
    end
    return -1;
  endfunction

  // Bursts on the bus
  function automatic void watch_address();
    int          ring;
    int unsigned beats;
    beats = int'(awlen) + 1;
    ring  = ring_of(awaddr);
    aw_count++;
    if (awid != '0 || awcache != 4'b0011 || awprot != '0 || awsize != 3'd4 || awburst != 2'b01) begin
      fail($sformatf("AW fields id %0d cache %b prot %0d size %0d burst %0d", awid, awcache, awprot,
                     awsize, awburst));
    end
    if (ring < 0) begin
      fail($sformatf("burst at %h outside both rings", awaddr));
      return;
    end
    if (awaddr != base[ring] + HOST_ADDR_W'(issue_slot[ring]) * RECORD_BYTES) begin
      fail($sformatf("ring %0d: burst at %h, expected slot %0d", ring, awaddr, issue_slot[ring]));
    end
    if (issue_slot[ring] + beats > size[ring]) begin
      fail($sformatf("ring %0d: burst of %0d at slot %0d runs past the ring end", ring, beats,
                     issue_slot[ring]));
    end
    if (beats < BURST_MAX && (awaddr + HOST_ADDR_W'(beats * RECORD_BYTES)) % 4096 == 0) page_splits++;
    if (beats < BURST_MAX && issue_slot[ring] + beats == size[ring]) ring_end_splits++;
    if (last_aw_ring >= 0 && ring != last_aw_ring) ring_switches++;
    last_aw_ring     = ring;
    issue_slot[ring] = step(ring, issue_slot[ring], beats);
  endfunction

  // Error episodes: the write pointers hold, and at the end every taken record past them is lost
  function automatic void watch_error();
    int unsigned in_flight;
    if (dma_error && !error_prev) begin
      error_episodes++;
      in_flight = int'(u_dut.outstanding) + 1;
      if (in_flight > in_flight_at_error_max) in_flight_at_error_max = in_flight;
      for (int ring = 0; ring < RINGS; ring++) held_wr[ring] = int'(wr_ptr[ring]);
    end
    if (dma_error) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        if (int'(wr_ptr[ring]) != held_wr[ring]) fail($sformatf("ring %0d: write pointer moved in error", ring));
      end
    end
    if (!dma_error && error_prev) begin
      for (int ring = 0; ring < RINGS; ring++) begin
        bus_expected += 64'(distance(ring, held_wr[ring], alloc[ring]));
        for (int unsigned slot = held_wr[ring]; slot != alloc[ring]; slot = step(ring, slot, 1)) begin
          unread[ring][slot] = 1'b0;
        end
        alloc[ring]      = held_wr[ring];
        issue_slot[ring] = held_wr[ring];
      end
    end
    error_prev = dma_error;
  endfunction

  // List-mode intake, decided by the loss port one cycle later
  function automatic void watch_list_mode();
    bit dropped;
    dropped = loss.valid && loss.reason != LOST_BUS;
    if (dropped) begin
      if (!offer_pending) fail("list-mode drop reported with no record offered");
      if (loss.count != 1) fail($sformatf("list-mode drop count %0d", loss.count));
      if (offer_pending && loss.slot != offer_slot) fail("list-mode drop in the wrong slot");
      if (loss.reason == LOST_RING) begin
        bit near_read;
        near_read = 1'b0;
        for (int index = 0; index < HISTORY; index++) begin
          if (step(LIST, alloc[LIST], 1) == rd_history[LIST][index]) near_read = 1'b1;
        end
        if (!near_read) fail("ring loss with room in the ring");
      end
      lost[loss.reason]++;
    end else if (offer_pending) begin
      take_record(LIST, offer_record);
    end
    offer_pending = 1'b0;

    if (lm_valid) begin
      offered[LIST]++;
      if (dma_error) begin
        bus_expected++;
      end else begin
        offer_pending = 1'b1;
        offer_record  = lm_record;
        offer_slot    = lm_slot;
      end
    end
  endfunction

  function automatic void watch_frame();
    if (fr_valid && fr_ready) begin
      offered[FRAME]++;
      if (dma_error) begin
        bus_expected++;
      end else begin
        take_record(FRAME, fr_record);
      end
    end
  endfunction

  function automatic void watch_bus_loss();
    if (loss.valid && loss.reason == LOST_BUS) begin
      if (loss.count == 0) fail("bus loss with count 0");
      if (loss.slot.range || loss.slot.bank != bank_prev) fail("bus loss not in the current bank");
      lost[LOST_BUS] += 64'(loss.count);
    end
    if (loss.valid && loss.reason == 2'd3) fail("loss with an undefined reason");
    bank_prev = view.now_bank;
  endfunction

  // The write pointer only passes taken records, and holds still in error
  function automatic void watch_write_pointers();
    for (int ring = 0; ring < RINGS; ring++) begin
      if (wr_settle[ring] != 0) begin
        wr_settle[ring]--;
        if (wr_settle[ring] == 0) begin
          if (wr_ptr[ring] != '0) fail($sformatf("ring %0d: write pointer %0d after restart", ring, wr_ptr[ring]));
          wr_seen[ring] = int'(wr_ptr[ring]);
        end
        continue;
      end
      if (int'(wr_ptr[ring]) >= size[ring]) begin
        fail($sformatf("ring %0d: write pointer %0d outside the ring", ring, wr_ptr[ring]));
        continue;
      end
      for (int unsigned slot = wr_seen[ring]; slot != int'(wr_ptr[ring]); slot = step(ring, slot, 1)) begin
        if (!unread[ring][slot]) begin
          fail($sformatf("ring %0d: write pointer passed slot %0d, which holds no taken record", ring, slot));
          break;
        end
      end
      wr_seen[ring] = int'(wr_ptr[ring]);
    end
  endfunction

  function automatic void host_reads();
    for (int ring = 0; ring < RINGS; ring++) begin
      if (wr_settle[ring] != 0 || host_period[ring] == 0 || cycle % 64'(host_period[ring]) != 0) continue;
      for (int count = 0; count < int'(host_batch[ring]) && rd[ring] != wr_seen[ring]; count++) begin
        read_slot(ring);
      end
    end
  endfunction

  function automatic void watch_bus();
    if (stall != stall_expected) fail("o_stall does not match the last cycle");
    if (stall) stall_ticks++;
    stall_expected = (awvalid && !awready) || (wvalid && !wready);
    if (awvalid && awready) watch_address();
    if (wvalid && wready) begin
      w_beats++;
      if (wstrb != '1) fail("WSTRB not all ones");
    end
    // Turns between the rings, seen at the commit
    if (u_dut.commit) begin
      if (u_dut.lm_req_valid && u_dut.fr_req_valid) begin
        contested_commits++;
        if (last_commit_ring >= 0 && int'(u_dut.commit_frame) == last_commit_ring) begin
          fail("ring took two turns in a row while the other ring waited");
        end
      end
      last_commit_ring = int'(u_dut.commit_frame);
    end
    if (int'(u_dut.outstanding) > outstanding_max) outstanding_max = int'(u_dut.outstanding);
    if (u_dut.lm_ring_full && u_dut.outstanding >= 2 && !u_dut.lm_empty) full_with_outstanding++;
    if (backlog_armed) begin
      if (lm_valid && 64'(lm_record[119:64]) == backlog_number) begin
        backlog_offer_seen = 1'b1;
        backlog_offer      = cycle;
      end
      if (backlog_offer_seen && !backlog_aw_seen && awvalid &&
          awaddr == base[LIST] + HOST_ADDR_W'(backlog_slot) * RECORD_BYTES) begin
        backlog_aw_seen = 1'b1;
        backlog_aw      = cycle;
        backlog_awlen   = awlen;
      end
    end
    if (probe_armed) begin
      if (!probe_offer_seen && (lm_valid || (fr_valid && fr_ready))) begin
        probe_offer_seen = 1'b1;
        probe_offer      = cycle;
      end
      if (probe_offer_seen && !probe_aw_seen && awvalid) begin
        probe_aw_seen = 1'b1;
        probe_aw      = cycle;
        probe_awlen   = awlen;
      end
    end
  endfunction

  // Idle means every taken record has its response
  function automatic void watch_idle();
    if (!idle || dma_error) return;
    for (int ring = 0; ring < RINGS; ring++) begin
      if (wr_settle[ring] == 0 && int'(wr_ptr[ring]) != alloc[ring]) begin
        fail($sformatf("ring %0d: idle with records outstanding", ring));
      end
    end
  endfunction

  // Checks and the host, on every edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL dma watchdog at cycle %0d", cycle);
      $finish;
    end

    if (!rst_n) begin
      forget_rings();
      clear_accounts();
      offer_pending  = 1'b0;
      error_prev     = 1'b0;
      stall_expected = 1'b0;
      last_aw_ring   = -1;
      last_commit_ring = -1;
    end else begin
      watch_error();
      watch_idle();
      watch_list_mode();
      watch_frame();
      watch_bus_loss();
      watch_write_pointers();
      host_reads();
      watch_bus();
    end
  end

  // Drivers
  always @(posedge clk) begin
    bit next_in_reset;
    next_in_reset = reset_hold != 0;
    if (next_in_reset) reset_hold--;
    rst_n <= !next_in_reset;

    if (next_in_reset) begin
      lm_valid <= 1'b0;
      fr_valid <= 1'b0;
    end else begin
      if (lm_once || lm_run_left != 0 || offer_after_reset || $urandom_range(99) < lm_percent) begin
        lm_valid  <= 1'b1;
        lm_record <= make_record(LIST, next_number[LIST]);
        lm_slot   <= fslot_t'(2'($urandom_range(3)));
        if (offer_after_reset) begin
          must_find[LIST]       = next_number[LIST];
          must_find_valid[LIST] = 1'b1;
        end
        next_number[LIST]++;
        lm_once = 1'b0;
        if (lm_run_left != 0) lm_run_left--;
      end else begin
        lm_valid <= 1'b0;
      end

      if (!fr_valid || fr_ready) begin
        if (fr_once || offer_after_reset || $urandom_range(99) < fr_percent) begin
          fr_valid  <= 1'b1;
          fr_record <= make_record(FRAME, next_number[FRAME]);
          if (offer_after_reset) begin
            must_find[FRAME]       = next_number[FRAME];
            must_find_valid[FRAME] = 1'b1;
          end
          next_number[FRAME]++;
          fr_once = 1'b0;
        end else begin
          fr_valid <= 1'b0;
        end
      end
      offer_after_reset = 1'b0;
    end

    // Ring configuration goes to the DUT with the host read pointers
    for (int ring = 0; ring < RINGS; ring++) begin
      if (cfg_request[ring]) begin
        base[ring]           = cfg_base_request[ring];
        size[ring]           = cfg_size_request[ring];
        cfg[ring].base      <= cfg_base_request[ring];
        cfg[ring].size      <= RING_PTR_W'(cfg_size_request[ring]);
        cfg_request[ring]    = 1'b0;
        alloc[ring]          = 0;
        rd[ring]             = 0;
        issue_slot[ring]     = 0;
        wr_settle[ring]      = 3;
        last_found[ring]     = -1;
      end
      cfg[ring].rd_ptr <= RING_PTR_W'(rd[ring]);
      for (int index = HISTORY - 1; index > 0; index--) rd_history[ring][index] = rd_history[ring][index-1];
      rd_history[ring][0] = rd[ring];
    end

    if ((cycle + 1) % 64'(BANK_PERIOD) == 0) view.now_bank <= !view.now_bank;
    error_clear   <= clear_request;
    clear_request = 1'b0;
  end

  // Test sequence helpers
  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic configure(int ring, logic [HOST_ADDR_W-1:0] ring_base, int unsigned ring_size);
    if (ring_base == base[ring] && ring_size == size[ring]) return;
    cfg_base_request[ring] = ring_base;
    cfg_size_request[ring] = ring_size;
    cfg_request[ring]      = 1'b1;
    run(6);
  endtask

  // Stop traffic, let the host read everything, and check that every offered record is accounted
  task automatic drain(string phase);
    int unsigned quiet;
    longint unsigned lost_total;
    lm_percent  = 0;
    fr_percent  = 0;
    host_period = '{1, 1};
    quiet       = 0;
    while (quiet < 6) begin
      @(posedge clk);
      if (idle && !dma_error && !lm_valid && !fr_valid && rd[LIST] == wr_seen[LIST] &&
          rd[FRAME] == wr_seen[FRAME]) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    lost_total = lost[LOST_BUFFER] + lost[LOST_RING] + lost[LOST_BUS];
    if (offered[LIST] + offered[FRAME] != found[LIST] + found[FRAME] + lost_total) begin
      fail($sformatf("%s: offered %0d, found %0d, lost %0d", phase, offered[LIST] + offered[FRAME],
                     found[LIST] + found[FRAME], lost_total));
    end
    if (lost[LOST_BUS] != bus_expected) begin
      fail($sformatf("%s: %0d bus losses reported, %0d expected", phase, lost[LOST_BUS], bus_expected));
    end
    $display("%-22s offered %6d/%5d  found %6d/%5d  lost buffer %5d ring %5d bus %5d  stall ticks %0d",
             phase, offered[LIST], offered[FRAME], found[LIST], found[FRAME], lost[LOST_BUFFER],
             lost[LOST_RING], lost[LOST_BUS], stall_ticks);
  endtask

  // One record on an idle ring must leave max(timeout, 1) + 1 cycles after it was offered
  task automatic probe_flush(int ring, int unsigned timeout, int unsigned records, int unsigned gap);
    longint unsigned expected;
    flush_timeout    = 16'(timeout);
    run(4);
    probe_offer_seen = 1'b0;
    probe_aw_seen    = 1'b0;
    probe_armed      = 1'b1;
    for (int unsigned index = 0; index < records; index++) begin
      if (ring == LIST) lm_once = 1'b1;
      else fr_once = 1'b1;
      run(gap);
    end
    while (!probe_aw_seen) @(posedge clk);
    probe_armed = 1'b0;
    expected = 64'((timeout > 1) ? timeout : 1) + 1;
    if (probe_aw - probe_offer != expected || int'(probe_awlen) + 1 != int'(records)) begin
      fail($sformatf("flush %0d: %0d records left after %0d cycles in %0d beats, expected %0d cycles",
                     timeout, records, probe_aw - probe_offer, int'(probe_awlen) + 1, expected));
    end
    drain($sformatf("flush %0d", timeout));
  endtask

  // Full bursts pile up behind a stalled bus, and the part burst left behind them must still leave
  // max(timeout, 1) + 1 cycles after its oldest record was offered. The ring starts at slot 0 of
  // a 4 KB page, so only the last burst is short.
  task automatic backlog_flush(int unsigned timeout, int unsigned full_bursts, int unsigned rest,
                               int unsigned hold);
    longint unsigned expected;
    configure(LIST, 64'h0000_0001_0040_0000, LM_SIZE);
    flush_timeout = 16'(timeout);
    run(4);
    u_mem.set_stall(100, 100, 0);
    backlog_slot       = full_bursts * BURST_MAX;
    backlog_number     = next_number[LIST] + 64'(backlog_slot);
    backlog_offer_seen = 1'b0;
    backlog_aw_seen    = 1'b0;
    backlog_armed      = 1'b1;

    lm_run_left = backlog_slot + rest;
    while (lm_run_left != 0) @(posedge clk);
    run(hold);
    u_mem.set_stall(0, 0, 0);

    while (!backlog_aw_seen) @(posedge clk);
    backlog_armed = 1'b0;
    expected = 64'((timeout > 1) ? timeout : 1) + 1;
    if (backlog_aw - backlog_offer != expected || int'(backlog_awlen) + 1 != int'(rest)) begin
      fail($sformatf("backlog flush %0d: %0d records left after %0d cycles in %0d beats, expected %0d cycles",
                     timeout, rest, backlog_aw - backlog_offer, int'(backlog_awlen) + 1, expected));
    end
    drain($sformatf("backlog flush %0d", timeout));
    configure(LIST, LM_BASE, LM_SIZE);
  endtask

  task automatic measure_throughput(int unsigned b_latency, output real rate);
    longint unsigned taken_start;
    longint unsigned beats_start;
    longint unsigned lost_start;
    real             beat_rate;
    u_mem.set_b_latency(b_latency);
    lm_percent = 100;
    run(2000);
    taken_start = accepted[LIST];
    beats_start = w_beats;
    lost_start  = lost[LOST_BUFFER];
    run(20000);
    rate      = real'(accepted[LIST] - taken_start) / 20000.0;
    beat_rate = real'(w_beats - beats_start) / 20000.0;
    $display("throughput at B latency %0d: %0d records taken in 20000 cycles (%.4f per cycle), %.4f beats per cycle, %0d lost",
             b_latency, accepted[LIST] - taken_start, rate, beat_rate, lost[LOST_BUFFER] - lost_start);
    if (rate < THROUGHPUT_MIN) fail($sformatf("throughput %.4f below %.2f", rate, THROUGHPUT_MIN));
    drain($sformatf("throughput B %0d", b_latency));
  endtask

  task automatic error_episode(string phase, bit clear_at_once, int unsigned hold_cycles);
    while (!dma_error) @(posedge clk);
    if (!clear_at_once) run(hold_cycles);
    clear_request = 1'b1;
    while (dma_error) @(posedge clk);
    run(800);
    $display("%-22s error cleared, write pointers %0d/%0d", phase, wr_ptr[LIST], wr_ptr[FRAME]);
  endtask

  // The ring is filled to one slot short of the host read pointer and written out, then rewound
  // after an error, and records are offered from the first cycle after the rewind. We drive
  // the ring without cbd_dma, which keeps records back for one more cycle, so that the ring's own
  // full flag is what must refuse them.
  task automatic ring_rewind_case();
    int unsigned taken;
    int unsigned acked;
    int unsigned beats_left;
    int unsigned burst_len;
    bit          burst_wrap;
    bit          burst_open;
    int unsigned wait_ack;

    taken      = 0;
    acked      = 0;
    burst_open = 1'b0;
    beats_left = 0;
    wait_ack   = 0;
    while (acked < RING_CASE_SIZE - 1) begin
      @(negedge clk);
      ring_ack   = 1'b0;
      ring_grant = 1'b0;
      ring_rd_en = 1'b0;
      ring_push  = ring_can_accept && taken < RING_CASE_SIZE - 1;
      ring_record = make_record(LIST, 64'(taken));
      if (ring_push) taken++;
      if (burst_open && beats_left != 0) begin
        ring_rd_en = 1'b1;
        beats_left--;
        wait_ack = 3;
      end else if (burst_open && wait_ack != 0) begin
        wait_ack--;
        if (wait_ack == 0) begin
          ring_ack      = 1'b1;
          ring_ack_len  = RING_LEN_W'(burst_len);
          ring_ack_wrap = burst_wrap;
          acked += burst_len;
          burst_open = 1'b0;
        end
      end else if (!burst_open && ring_req_valid) begin
        ring_grant = 1'b1;
        burst_len  = int'(ring_req_len);
        burst_wrap = ring_req_wrap;
        beats_left = burst_len;
        burst_open = 1'b1;
      end
      if (cycle > WATCHDOG_CYCLES) break;
    end
    @(negedge clk);
    ring_push  = 1'b0;
    ring_ack   = 1'b0;
    ring_grant = 1'b0;
    ring_rd_en = 1'b0;
    run(2);
    if (int'(ring_wr_ptr) != RING_CASE_SIZE - 1 || !ring_full || ring_can_accept) begin
      fail($sformatf("ring case: write pointer %0d, full %b, room %b after filling the ring",
                     ring_wr_ptr, ring_full, ring_can_accept));
    end

    // Error, rewind, and traffic straight after
    @(negedge clk);
    ring_halt = 1'b1;
    @(negedge clk);
    ring_rewind = 1'b1;
    @(negedge clk);
    ring_halt   = 1'b0;
    ring_rewind = 1'b0;
    repeat (8) begin
      ring_push = ring_can_accept;
      if (ring_push) fail("ring case: record taken after the rewind with no free slot");
      @(negedge clk);
    end
    ring_push = 1'b0;
    $display("ring rewind case       %0d records written, write pointer %0d, full %b", acked,
             ring_wr_ptr, ring_full);
  endtask

  initial begin
    real rate_short;
    real rate_long;
    real rate_offered;

    cfg[LIST]  = '{base: LM_BASE, size: RING_PTR_W'(LM_SIZE), rd_ptr: '0};
    cfg[FRAME] = '{base: FR_BASE, size: RING_PTR_W'(FR_SIZE), rd_ptr: '0};
    forget_rings();
    clear_accounts();

    // A record on each input in the first cycle after reset
    while (!rst_n) @(posedge clk);
    run(2);
    drain("first cycle");
    if (must_find_valid[LIST] || must_find_valid[FRAME]) fail("record of the first cycle after reset lost");

    // Both rings at moderate load
    flush_timeout = 16'd32;
    lm_percent    = 30;
    fr_percent    = 10;
    run(3000);
    drain("basic");

    // Flush timer
    probe_flush(LIST, 0, 1, 1);
    probe_flush(LIST, 1, 1, 1);
    probe_flush(LIST, 37, 1, 1);
    probe_flush(LIST, 200, 5, 7);
    probe_flush(FRAME, 50, 3, 4);
    backlog_flush(300, 6, 5, 40);

    // Splits at 4 KB boundaries and ring ends
    flush_timeout = 16'd16;
    configure(LIST, 64'h0000_0001_0002_0000 - 7 * RECORD_BYTES, 300);
    configure(FRAME, 64'h0000_0001_0030_0F30, 77);
    lm_percent = 100;
    fr_percent = 50;
    run(3000);
    drain("splits");
    if (page_splits == 0 || ring_end_splits == 0) begin
      fail($sformatf("splits not exercised: %0d at 4 KB, %0d at the ring end", page_splits,
                     ring_end_splits));
    end

    // Both rings interleaved
    configure(LIST, LM_BASE, LM_SIZE);
    configure(FRAME, FR_BASE, FR_SIZE);
    flush_timeout = 16'd64;
    lm_percent    = 60;
    fr_percent    = 60;
    ring_switches = 0;
    aw_count      = 0;
    run(4000);
    drain("interleaved");
    if (ring_switches * 3 < aw_count) fail($sformatf("only %0d ring switches in %0d bursts", ring_switches, aw_count));

    // Random stalls
    foreach (stall_percents[index]) begin
      int unsigned percent;
      percent = stall_percents[index];
      u_mem.set_stall(percent, percent, percent);
      lm_percent = 40;
      fr_percent = 20;
      run(4000);
      drain($sformatf("stalls %0d%%", percent));
    end
    u_mem.set_stall(0, 0, 0);

    // Ring nearly full with bursts outstanding, host slow
    configure(LIST, LM_BASE, 64);
    configure(FRAME, FR_BASE, 24);
    u_mem.set_b_latency(24);
    u_mem.set_stall(10, 10, 0);
    flush_timeout = 16'd20;
    host_period   = '{0, 0};
    host_batch    = '{1, 1};
    lm_percent    = 70;
    fr_percent    = 30;
    run(400);
    host_period = '{3, 5};
    lm_percent  = 70;
    fr_percent  = 30;
    run(4000);
    drain("ring nearly full");
    host_batch = '{4, 4};
    if (lost[LOST_RING] == 0) fail("the ring never filled");
    if (full_with_outstanding == 0) fail("ring never full with bursts outstanding and records buffered");
    u_mem.set_stall(0, 0, 0);

    // Error responses with bursts outstanding, then recovery
    configure(LIST, LM_BASE, LM_SIZE);
    configure(FRAME, FR_BASE, FR_SIZE);
    u_mem.set_b_latency(30);
    flush_timeout = 16'd16;
    lm_percent    = 90;
    fr_percent    = 30;
    run(300);
    u_mem.fail_on_burst(u_mem.next_burst() + 6);
    error_episode("error, late clear", 1'b0, 300);
    u_mem.fail_on_burst(u_mem.next_burst() + 4);
    u_mem.fail_on_burst(u_mem.next_burst() + 5);
    error_episode("error, early clear", 1'b1, 0);
    u_mem.fail_next_in(base[FRAME], base[FRAME] + HOST_ADDR_W'(size[FRAME]) * RECORD_BYTES);
    error_episode("error on frame ring", 1'b0, 100);
    drain("errors");
    if (error_episodes != 3) fail($sformatf("%0d error episodes, expected 3", error_episodes));
    if (in_flight_at_error_max < 2) fail("no error with bursts outstanding");
    u_mem.set_b_latency(8);

    // Throughput into a memory that takes every beat
    configure(LIST, 64'h0000_0001_0100_0000, SLOTS_MAX);
    flush_timeout = 16'd64;
    host_batch    = '{8, 8};
    measure_throughput(8, rate_short);
    measure_throughput(40, rate_long);
    begin
      longint unsigned lost_start;
      longint unsigned taken_start;
      u_mem.set_b_latency(8);
      lost_start  = lost[LOST_BUFFER] + lost[LOST_RING];
      taken_start = accepted[LIST];
      lm_percent  = 95;
      run(20000);
      rate_offered = real'(accepted[LIST] - taken_start) / 20000.0;
      if (lost[LOST_BUFFER] + lost[LOST_RING] != lost_start) fail("records lost at 95% offered load");
      drain("offered 0.95");
    end

    // Reset in mid-traffic, with records on both inputs in the first cycle after it
    configure(LIST, LM_BASE, LM_SIZE);
    configure(FRAME, FR_BASE, FR_SIZE);
    u_mem.set_b_latency(20);
    lm_percent = 80;
    fr_percent = 40;
    run(600);
    offer_after_reset = 1'b1;
    reset_hold        = 3;
    run(1500);
    drain("reset in traffic");
    if (must_find_valid[LIST] || must_find_valid[FRAME]) fail("record of the first cycle after reset lost");

    ring_rewind_case();

    $display("bursts outstanding: at most %0d (limit %0d), %0d at an error, memory saw %0d in flight",
             outstanding_max, OUTSTANDING_MAX, in_flight_at_error_max, u_mem.in_flight_max);
    $display("splits: %0d at 4 KB, %0d at the ring end; ring switches %0d, %0d commits with both rings waiting",
             page_splits, ring_end_splits, ring_switches, contested_commits);
    if (contested_commits == 0) fail("the rings never competed for a burst");
    $display("throughput: %.4f records per cycle at B latency 8, %.4f at 40, %.4f taken at 0.95 offered",
             rate_short, rate_long, rate_offered);

    if (u_mem.errors != 0) fail($sformatf("%0d protocol errors in the memory model", u_mem.errors));
    if (errors == 0) $display("PASS dma");
    else $display("FAIL dma %0d errors", errors);
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
// verilator lint_on PROCASSINIT
// verilator lint_on BLKSEQ
