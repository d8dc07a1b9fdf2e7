// Behavioral AXI4 write slave with random stalls, chosen error responses and protocol checks
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module cbd_axi_mem #(
  parameter int ADDR_W = 64,
  parameter int DATA_W = 128,
  parameter int ID_W = 4,
  parameter string NAME = "axi_mem"
) (
  input  logic                i_clk,
  input  logic                i_rst_n,

  input  logic                i_awvalid,
  output logic                o_awready,
  input  logic [ID_W-1:0]     i_awid,
  input  logic [ADDR_W-1:0]   i_awaddr,
  input  logic [7:0]          i_awlen,
  input  logic [2:0]          i_awsize,
  input  logic [1:0]          i_awburst,

  input  logic                i_wvalid,
  output logic                o_wready,
  input  logic [DATA_W-1:0]   i_wdata,
  input  logic [DATA_W/8-1:0] i_wstrb,
  input  logic                i_wlast,

  output logic                o_bvalid,
  input  logic                i_bready,
  output logic [ID_W-1:0]     o_bid,
  output logic [1:0]          o_bresp
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int PAGE_BYTES = 4096;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    int unsigned       beats;
    logic [ID_W-1:0]   id;
    bit                fail;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]   data;
    logic [DATA_W/8-1:0] strb;
    bit                  last;
  } beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned due;
  } response_t;

  // Settings, from plusargs at time zero or from the tasks below
  int unsigned aw_stall_percent = 0;
  int unsigned w_stall_percent = 0;
  int unsigned b_stall_percent = 0;
  int unsigned b_latency = 8;
  int unsigned aw_queue_max = 8;
  bit          fail_burst[longint unsigned];
  bit          fail_range_armed = 1'b0;
  logic [ADDR_W-1:0] fail_range_low;
  logic [ADDR_W-1:0] fail_range_high;

  // Results for the testbench
  int unsigned     errors = 0;
  longint unsigned bursts = 0;
  longint unsigned beats = 0;
  longint unsigned failed_bursts = 0;
  int unsigned     in_flight = 0;
  int unsigned     in_flight_max = 0;

  logic [DATA_W-1:0] mem[logic [ADDR_W-1:0]];

  burst_t          aw_q[$];
  beat_t           w_q[$];
  response_t       b_q[$];
  int unsigned     beat_index = 0;
  longint unsigned cycle = 0;
  logic [31:0]     random_state = 32'h1234_5678;

  logic              awready_r = 1'b0;
  logic              wready_r = 1'b0;
  logic              bvalid_r = 1'b0;
  logic [ID_W-1:0]   bid_r = '0;
  logic [1:0]        bresp_r = RESP_OKAY;

  // Previous cycle, for the stability checks
  logic              aw_waiting_r = 1'b0;
  logic [ADDR_W-1:0] awaddr_r;
  logic [7:0]        awlen_r;
  logic [ID_W-1:0]   awid_r;
  logic              w_waiting_r = 1'b0;
  logic [DATA_W-1:0] wdata_r;
  logic              wlast_r;

  assign o_awready = awready_r && i_rst_n;
  assign o_wready  = wready_r && i_rst_n;
  assign o_bvalid  = bvalid_r && i_rst_n;
  assign o_bid     = bid_r;
  assign o_bresp   = bresp_r;

  initial begin
    int unsigned value;
    if ($value$plusargs("axi_mem_aw_stall=%d", value)) aw_stall_percent = value;
    if ($value$plusargs("axi_mem_w_stall=%d", value)) w_stall_percent = value;
    if ($value$plusargs("axi_mem_b_stall=%d", value)) b_stall_percent = value;
    if ($value$plusargs("axi_mem_b_latency=%d", value)) b_latency = value;
    if ($value$plusargs("axi_mem_seed=%d", value)) random_state = value | 32'h1;
    if ($value$plusargs("axi_mem_fail_burst=%d", value)) fail_burst[64'(value)] = 1'b1;
  end

  // Control
  task automatic set_stall(int unsigned aw_percent, int unsigned w_percent,
                           int unsigned b_percent);
    aw_stall_percent = aw_percent;
    w_stall_percent  = w_percent;
    b_stall_percent  = b_percent;
  endtask

  task automatic set_b_latency(int unsigned cycles);
    b_latency = cycles;
  endtask

  task automatic set_seed(int unsigned seed);
    random_state = seed | 32'h1;
  endtask

  // Bursts are numbered from zero in AW order, across resets
  task automatic fail_on_burst(longint unsigned index);
    fail_burst[index] = 1'b1;
  endtask

  // The next burst that starts in [low, high) fails, once
  task automatic fail_next_in(logic [ADDR_W-1:0] low, logic [ADDR_W-1:0] high);
    fail_range_low   = low;
    fail_range_high  = high;
    fail_range_armed = 1'b1;
  endtask

  task automatic clear_failures();
    fail_burst.delete();
    fail_range_armed = 1'b0;
  endtask

  function automatic longint unsigned next_burst();
    return bursts;
  endfunction

  // Memory access
  function automatic bit written(logic [ADDR_W-1:0] addr);
    return mem.exists(addr >> BEAT_SHIFT);
  endfunction

  function automatic logic [DATA_W-1:0] peek(logic [ADDR_W-1:0] addr);
    if (!mem.exists(addr >> BEAT_SHIFT)) return 'x;
    return mem[addr>>BEAT_SHIFT];
  endfunction

  task automatic forget();
    mem.delete();
  endtask

  function automatic bit stall(int unsigned percent);
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return (random_state % 100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("%s: cycle %0d: %s", NAME, cycle, message);
  endfunction

  // Burst checks on the address
  function automatic void check_address(burst_t burst, logic [2:0] size, logic [1:0] kind);
    longint unsigned offset;
    if (kind != BURST_INCR) fail($sformatf("AWBURST %0d, only INCR is expected", kind));
    if (size != 3'(BEAT_SHIFT)) fail($sformatf("AWSIZE %0d on a %0d-bit bus", size, DATA_W));
    if (burst.addr[BEAT_SHIFT-1:0] != '0) fail($sformatf("AWADDR %h not beat aligned", burst.addr));
    offset = longint'(burst.addr % ADDR_W'(PAGE_BYTES));
    if (offset + 64'(burst.beats * BEAT_BYTES) > 64'(PAGE_BYTES)) begin
      fail($sformatf("burst at %h of %0d beats crosses a 4 KB boundary", burst.addr, burst.beats));
    end
  endfunction

  // Write one beat of the oldest burst
  function automatic void write_beat(beat_t beat);
    logic [ADDR_W-1:0] key;
    logic [DATA_W-1:0] word;
    burst_t            burst;

    burst = aw_q[0];
    if (beat.last != (beat_index + 1 == burst.beats)) begin
      fail($sformatf("WLAST %0d on beat %0d of a %0d-beat burst at %h", beat.last, beat_index,
                     burst.beats, burst.addr));
    end

    if (!burst.fail) begin
      key  = (burst.addr >> BEAT_SHIFT) + ADDR_W'(beat_index);
      word = mem.exists(key) ? mem[key] : '0;
      for (int byte_index = 0; byte_index < BEAT_BYTES; byte_index++) begin
        if (beat.strb[byte_index]) word[byte_index*8+:8] = beat.data[byte_index*8+:8];
      end
      mem[key] = word;
    end
    beats++;
    beat_index++;

    // A burst ends at WLAST or at its AWLEN, whichever comes first
    if (beat.last || beat_index == burst.beats) begin
      b_q.push_back('{id: burst.id, resp: burst.fail ? RESP_SLVERR : RESP_OKAY,
                      due: cycle + 64'(b_latency)});
      if (burst.fail) failed_bursts++;
      void'(aw_q.pop_front());
      beat_index = 0;
    end
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      if (i_awvalid || i_wvalid) fail("AWVALID or WVALID high in reset");
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      beat_index    = 0;
      in_flight     = 0;
      awready_r    <= 1'b0;
      wready_r     <= 1'b0;
      bvalid_r     <= 1'b0;
      aw_waiting_r <= 1'b0;
      w_waiting_r  <= 1'b0;
    end else begin
      // Master rules
      if (aw_waiting_r && (!i_awvalid || i_awaddr != awaddr_r || i_awlen != awlen_r ||
                           i_awid != awid_r)) begin
        fail("AWVALID dropped or AW payload changed before AWREADY");
      end
      if (w_waiting_r && (!i_wvalid || i_wdata != wdata_r || i_wlast != wlast_r)) begin
        fail("WVALID dropped or W payload changed before WREADY");
      end
      if ($isunknown({i_awvalid, i_wvalid, i_bready})) fail("valid or ready unknown");

      aw_waiting_r <= i_awvalid && !o_awready;
      awaddr_r     <= i_awaddr;
      awlen_r      <= i_awlen;
      awid_r       <= i_awid;
      w_waiting_r  <= i_wvalid && !o_wready;
      wdata_r      <= i_wdata;
      wlast_r      <= i_wlast;

      // Address and data handshakes
      if (i_awvalid && o_awready) begin
        burst_t burst;
        burst.addr  = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.id    = i_awid;
        burst.fail  = fail_burst.exists(bursts);
        if (fail_range_armed && i_awaddr >= fail_range_low && i_awaddr < fail_range_high) begin
          burst.fail       = 1'b1;
          fail_range_armed = 1'b0;
        end
        check_address(burst, i_awsize, i_awburst);
        aw_q.push_back(burst);
        bursts++;
        in_flight++;
        if (in_flight > in_flight_max) in_flight_max = in_flight;
      end
      if (i_wvalid && o_wready) begin
        w_q.push_back('{data: i_wdata, strb: i_wstrb, last: i_wlast});
      end

      // Data may lead its address, so beats wait here until their burst is known
      while (w_q.size() != 0 && aw_q.size() != 0) begin
        write_beat(w_q.pop_front());
      end

      // Responses in order
      if (o_bvalid && i_bready) begin
        void'(b_q.pop_front());
        in_flight--;
      end
      if (o_bvalid && !i_bready) begin
        bvalid_r <= 1'b1;
      end else if (b_q.size() != 0 && b_q[0].due <= cycle && !stall(b_stall_percent)) begin
        bvalid_r <= 1'b1;
        bid_r    <= b_q[0].id;
        bresp_r  <= b_q[0].resp;
      end else begin
        bvalid_r <= 1'b0;
      end

      awready_r <= !stall(aw_stall_percent) && aw_q.size() < aw_queue_max;
      wready_r  <= !stall(w_stall_percent);
    end
  end

endmodule
// verilator lint_on PROCASSINIT
// verilator lint_on BLKSEQ
