// One host ring of the output DMA with its record buffer. A record is taken only when the buffer has
// room and the allocation pointer can advance without reaching the host's read pointer, and every
// buffered or in-flight record thus owns a ring slot. We request a burst of the oldest waiting records
// when a full burst is waiting (16 beats, fewer up to a 4 KB boundary or the ring end) or the oldest
// waiting record has waited the flush timeout, and the write pointer follows the OKAY responses. Every
// record is stamped with the cycle count as it enters, and the age of the record behind a full burst is
// taken from its stamp, so a record left behind a backlog is timed from its own arrival.
module cbd_dma_ring
  import cbd_pkg::*;
#(
  parameter int DEPTH = 128,
  localparam int LEN_W = $clog2(BURST_MAX + 1)
) (
  input  logic                    i_clk,
  input  logic                    i_rst_n,
  input  ring_cfg_t               i_cfg,
  input  logic [15:0]             i_flush_timeout,

  // Records in
  input  logic                    i_push,
  input  logic [RECORD_W-1:0]     i_record,
  output logic                    o_can_accept,
  output logic                    o_ring_full,

  // Burst request
  output logic                    o_req_valid,
  output logic [LEN_W-1:0]        o_req_len,
  output logic [HOST_ADDR_W-1:0]  o_req_addr,
  output logic                    o_req_wrap,
  input  logic                    i_grant,

  // Beats out
  input  logic                    i_rd_en,
  output logic [RECORD_W-1:0]     o_rd_data,

  // Responses and error recovery
  input  logic                    i_ack,
  input  logic [LEN_W-1:0]        i_ack_len,
  input  logic                    i_ack_wrap,
  input  logic                    i_halt,
  input  logic                    i_rewind,

  output logic [RING_PTR_W-1:0]   o_wr_ptr,
  output logic [LOST_COUNT_W-1:0] o_pending,
  output logic                    o_empty
);

  localparam int BUF_ADDR_W = $clog2(DEPTH);
  localparam int FILL_W = $clog2(DEPTH + 1);
  localparam int TIMER_W = 16;
  localparam int OFFSET_W = 12;
  localparam int PAGE_NUM_W = HOST_ADDR_W - OFFSET_W;
  localparam int PAGE_BEATS = (1 << OFFSET_W) / RECORD_BYTES;
  localparam int PAGE_W = $clog2(PAGE_BEATS);
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(DEPTH);
  localparam logic [LEN_W-1:0] FULL_BURST = LEN_W'(BURST_MAX);

  // Configuration
  logic [HOST_ADDR_W-1:0]  base_r;
  logic [RING_PTR_W-1:0]   size_r;
  logic [RING_PTR_W-1:0]   rd_ptr_r;
  logic                    cfg_change;
  logic                    restart;
  logic [RING_PTR_W-1:0]   restart_alloc_next;
  logic                    restart_full;

  // Allocation
  logic [RING_PTR_W-1:0]   alloc_r;
  logic [RING_PTR_W-1:0]   alloc_nxt;
  logic [RING_PTR_W-1:0]   alloc_next_r;
  logic [RING_PTR_W-1:0]   alloc_next_nxt;
  logic [RING_PTR_W-1:0]   alloc_step;
  logic                    full_r;
  logic                    full_nxt;
  logic                    can_accept_r;

  // Buffer
  logic [BUF_ADDR_W-1:0]   buf_wr_r;
  logic [BUF_ADDR_W-1:0]   buf_wr_nxt;
  logic [BUF_ADDR_W-1:0]   buf_rd_r;
  logic [FILL_W-1:0]       fill_r;
  logic [FILL_W-1:0]       fill_nxt;
  logic [FILL_W-1:0]       waiting_r;
  logic [FILL_W-1:0]       waiting_nxt;
  logic [FILL_W-1:0]       waiting_left;
  logic [FILL_W-1:0]       purged;

  // Issue position
  logic [PAGE_NUM_W-1:0]   issue_page_r;
  logic [PAGE_NUM_W-1:0]   issue_page_nxt;
  logic [OFFSET_W-1:0]     issue_offset_r;
  logic [OFFSET_W-1:0]     issue_offset_nxt;
  logic                    issue_carry_r;
  logic                    issue_carry_nxt;
  logic [OFFSET_W:0]       issue_sum;
  logic [RING_PTR_W-1:0]   issue_left_r;
  logic [RING_PTR_W-1:0]   issue_left_nxt;
  logic [PAGE_W:0]         page_left;
  logic [LEN_W-1:0]        cap_r;
  logic [LEN_W-1:0]        cap_nxt;
  logic                    settle_r;
  logic [TIMER_W-1:0]      timer_r;
  logic [TIMER_W-1:0]      timer_nxt;
  logic [TIMER_W-1:0]      clock_r;
  logic [BUF_ADDR_W-1:0]   behind_addr;
  logic                    behind_read;
  logic [TIMER_W-1:0]      behind_stamp;
  logic                    reload_r;
  logic                    flush_due;
  logic                    full_burst_waiting;
  logic [LEN_W-1:0]        req_len;
  logic [LEN_W-1:0]        grant_len;

  // Write position
  logic [RING_PTR_W-1:0]   wr_r;
  logic [RING_PTR_W-1:0]   wr_nxt;
  logic [PAGE_NUM_W-1:0]   wr_page_r;
  logic [PAGE_NUM_W-1:0]   wr_page_nxt;
  logic [OFFSET_W-1:0]     wr_offset_r;
  logic [OFFSET_W-1:0]     wr_offset_nxt;
  logic                    wr_carry_r;
  logic                    wr_carry_nxt;
  logic [OFFSET_W:0]       wr_sum;
  logic [RING_PTR_W-1:0]   wr_left_r;
  logic [RING_PTR_W-1:0]   wr_left_nxt;
  logic [LOST_COUNT_W-1:0] pending_r;
  logic [LOST_COUNT_W-1:0] pending_nxt;

  // Configuration changes
  assign cfg_change = i_cfg.base != base_r || i_cfg.size != size_r;
  assign restart = !i_rst_n || cfg_change;
  assign restart_alloc_next = (i_cfg.size == RING_PTR_W'(1)) ? '0 : RING_PTR_W'(1);
  assign restart_full = i_cfg.size == '0 || restart_alloc_next == i_cfg.rd_ptr;

  always_ff @(posedge i_clk) begin
    base_r   <= i_cfg.base;
    size_r   <= i_cfg.size;
    rd_ptr_r <= i_cfg.rd_ptr;
  end

  // Allocation pointer and room
  assign alloc_step = (alloc_next_r + 1'b1 == size_r) ? '0 : alloc_next_r + 1'b1;
  assign purged = i_halt ? waiting_r : '0;

  always_comb begin
    alloc_nxt      = alloc_r;
    alloc_next_nxt = alloc_next_r;
    full_nxt       = full_r;

    if (restart) begin
      alloc_nxt      = '0;
      alloc_next_nxt = restart_alloc_next;
      full_nxt       = restart_full;
    end else if (i_rewind) begin
      // Full for one cycle, because the compare needs the rewound alloc_next in a register
      alloc_nxt      = wr_r;
      alloc_next_nxt = (wr_left_r == RING_PTR_W'(1)) ? '0 : wr_r + 1'b1;
      full_nxt       = 1'b1;
    end else begin
      if (i_push) begin
        alloc_nxt      = alloc_next_r;
        alloc_next_nxt = alloc_step;
      end
      full_nxt = size_r == '0 || alloc_next_nxt == rd_ptr_r;
    end
  end

  assign fill_nxt = fill_r + FILL_W'(i_push) - FILL_W'(i_rd_en) - purged;

  // Buffer
  assign buf_wr_nxt = buf_wr_r + BUF_ADDR_W'(i_push) - BUF_ADDR_W'(purged);

  cbd_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(RECORD_W)
  ) u_buffer (
    .i_clk    (i_clk),
    .i_wr_en  (i_push),
    .i_wr_addr(buf_wr_r),
    .i_wr_data(i_record),
    .i_rd_en  (i_rd_en),
    .i_rd_addr(buf_rd_r),
    .o_rd_data(o_rd_data)
  );

  // Arrival stamps
  assign behind_addr = buf_wr_r - BUF_ADDR_W'(waiting_r) + BUF_ADDR_W'(cap_r);
  assign behind_read = waiting_r > FILL_W'(cap_r);

  cbd_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(TIMER_W)
  ) u_stamps (
    .i_clk    (i_clk),
    .i_wr_en  (i_push),
    .i_wr_addr(buf_wr_r),
    .i_wr_data(clock_r),
    .i_rd_en  (behind_read),
    .i_rd_addr(behind_addr),
    .o_rd_data(behind_stamp)
  );

  // Burst request
  assign full_burst_waiting = waiting_r >= FILL_W'(cap_r);
  assign flush_due = timer_r >= i_flush_timeout;
  assign req_len = full_burst_waiting ? cap_r : LEN_W'(waiting_r);
  assign grant_len = i_grant ? req_len : '0;

  assign o_req_valid = !settle_r && waiting_r != '0 && (full_burst_waiting || flush_due);
  assign o_req_len   = req_len;
  assign o_req_addr  = {issue_page_r, issue_offset_r};
  assign o_req_wrap  = issue_left_r == RING_PTR_W'(req_len);

  // Issue position. A burst ends at a 4 KB boundary at the latest, and only the page offset is
  // added at the grant. The page number takes the carry in the next cycle, while settle_r holds
  // the next request back, to keep a 52-bit increment out of the grant path.
  assign issue_sum = {1'b0, issue_offset_r} + (OFFSET_W + 1)'({req_len, 4'b0});

  always_comb begin
    issue_page_nxt   = issue_carry_r ? issue_page_r + 1'b1 : issue_page_r;
    issue_offset_nxt = issue_offset_r;
    issue_carry_nxt  = 1'b0;
    issue_left_nxt   = issue_left_r;

    if (restart) begin
      {issue_page_nxt, issue_offset_nxt} = i_cfg.base;
      issue_left_nxt = i_cfg.size;
    end else if (i_rewind) begin
      issue_page_nxt   = wr_page_r;
      issue_offset_nxt = wr_offset_r;
      issue_left_nxt   = wr_left_r;
    end else if (i_grant && o_req_wrap) begin
      {issue_page_nxt, issue_offset_nxt} = base_r;
      issue_left_nxt = size_r;
    end else if (i_grant) begin
      issue_offset_nxt = issue_sum[OFFSET_W-1:0];
      issue_carry_nxt  = issue_sum[OFFSET_W];
      issue_left_nxt   = issue_left_r - RING_PTR_W'(req_len);
    end
  end

  // The cap is computed from the registered issue position and lags it by one cycle. settle_r
  // holds the request back for that cycle.
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(issue_offset_r[OFFSET_W-1:4]);

  always_comb begin
    cap_nxt = FULL_BURST;
    if (page_left < (PAGE_W + 1)'(BURST_MAX)) begin
      cap_nxt = LEN_W'(page_left);
    end
    if (issue_left_r < RING_PTR_W'(cap_nxt)) begin
      cap_nxt = LEN_W'(issue_left_r);
    end
  end

  // Waiting records and flush timer
  assign waiting_left = waiting_r - FILL_W'(grant_len);

  // The stamp of the first record behind a full burst is read in the grant cycle and gives the
  // timer in the cycle after, while settle_r holds the request back. A stamp is 16 bits, so a
  // record that waited 65,536 cycles or more behind the bursts ahead of it is timed from a
  // later start.
  always_comb begin
    waiting_nxt = waiting_left + FILL_W'(i_push);
    if (i_halt) begin
      waiting_nxt = '0;
    end

    if (i_halt || waiting_left == '0) begin
      timer_nxt = TIMER_W'(i_push);
    end else if (reload_r) begin
      timer_nxt = clock_r - behind_stamp + 1'b1;
    end else if (timer_r == '1) begin
      timer_nxt = timer_r;
    end else begin
      timer_nxt = timer_r + 1'b1;
    end
  end

  // Write position. Two responses in a row never both end on a page boundary, and the page
  // carry waits a cycle here too.
  assign wr_sum = {1'b0, wr_offset_r} + (OFFSET_W + 1)'({i_ack_len, 4'b0});

  always_comb begin
    wr_nxt        = wr_r;
    wr_page_nxt   = wr_carry_r ? wr_page_r + 1'b1 : wr_page_r;
    wr_offset_nxt = wr_offset_r;
    wr_carry_nxt  = 1'b0;
    wr_left_nxt   = wr_left_r;
    pending_nxt   = pending_r + LOST_COUNT_W'(i_push);

    if (restart) begin
      wr_nxt      = '0;
      {wr_page_nxt, wr_offset_nxt} = i_cfg.base;
      wr_left_nxt = i_cfg.size;
      pending_nxt = '0;
    end else if (i_rewind) begin
      pending_nxt = '0;
    end else if (i_ack) begin
      pending_nxt = pending_r + LOST_COUNT_W'(i_push) - LOST_COUNT_W'(i_ack_len);
      if (i_ack_wrap) begin
        wr_nxt      = '0;
        {wr_page_nxt, wr_offset_nxt} = base_r;
        wr_left_nxt = size_r;
      end else begin
        wr_nxt        = wr_r + RING_PTR_W'(i_ack_len);
        wr_offset_nxt = wr_sum[OFFSET_W-1:0];
        wr_carry_nxt  = wr_sum[OFFSET_W];
        wr_left_nxt   = wr_left_r - RING_PTR_W'(i_ack_len);
      end
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_wr_r  <= '0;
      buf_rd_r  <= '0;
      fill_r    <= '0;
      waiting_r <= '0;
      timer_r   <= '0;
      clock_r   <= '0;
      reload_r  <= 1'b0;
      settle_r  <= 1'b1;
    end else begin
      buf_wr_r  <= buf_wr_nxt;
      buf_rd_r  <= buf_rd_r + BUF_ADDR_W'(i_rd_en);
      fill_r    <= fill_nxt;
      waiting_r <= waiting_nxt;
      timer_r   <= timer_nxt;
      clock_r   <= clock_r + 1'b1;
      reload_r  <= i_grant && waiting_left != '0 && !i_halt;
      settle_r  <= i_grant || i_rewind || cfg_change;
    end
  end

  // Ring pointers restart from the configuration seen in reset, so a record offered in the
  // first cycle after reset is taken.
  always_ff @(posedge i_clk) begin
    alloc_r        <= alloc_nxt;
    alloc_next_r   <= alloc_next_nxt;
    full_r         <= full_nxt;
    can_accept_r   <= !full_nxt && (!i_rst_n || fill_nxt != FULL_FILL);
    issue_page_r   <= issue_page_nxt;
    issue_offset_r <= issue_offset_nxt;
    issue_carry_r  <= issue_carry_nxt;
    issue_left_r   <= issue_left_nxt;
    cap_r          <= cap_nxt;
    wr_r           <= wr_nxt;
    wr_page_r      <= wr_page_nxt;
    wr_offset_r    <= wr_offset_nxt;
    wr_carry_r     <= wr_carry_nxt;
    wr_left_r      <= wr_left_nxt;
    pending_r      <= pending_nxt;
  end

  assign o_can_accept = can_accept_r;
  assign o_ring_full  = full_r;
  assign o_wr_ptr     = wr_r;
  assign o_pending    = pending_r;
  assign o_empty      = fill_r == '0;

`ifndef SYNTHESIS
  function automatic logic [RING_PTR_W-1:0] ring_distance(logic [RING_PTR_W-1:0] from,
                                                          logic [RING_PTR_W-1:0] to);
    return (to >= from) ? to - from : to + size_r - from;
  endfunction

  initial begin
    assert ((DEPTH & (DEPTH - 1)) == 0);
  end

  a_push_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> can_accept_r && !i_halt);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req_valid);

  a_read_committed_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> fill_r > waiting_r);

  a_ack_within_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ack |-> pending_r >= LOST_COUNT_W'(i_ack_len));

  a_fill_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r <= FULL_FILL && waiting_r <= fill_r);

  a_alloc_never_reaches_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> alloc_next_r != rd_ptr_r);

  a_write_never_passes_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      size_r != '0 && !cfg_change |->
      32'(pending_r) == 32'(ring_distance(wr_r, alloc_r)) && alloc_r < size_r && wr_r < size_r);

  a_burst_inside_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> o_req_len != '0 && RING_PTR_W'(o_req_len) <= issue_left_r);

  a_issue_carry_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_carry_r |-> !i_grant && !i_rewind);

  a_write_carry_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_carry_r |-> !i_rewind && !(i_ack && !i_ack_wrap && wr_sum[OFFSET_W]));

  a_burst_inside_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid |-> 32'(o_req_addr[11:0]) + 32'(o_req_len) * RECORD_BYTES <= 4096);

  // Arrival cycles of the waiting records. The oldest one must get a request once it has waited
  // the flush timeout, and a part burst must not go before that.
  longint unsigned cycle_count;
  longint unsigned arrivals_q[$];
  longint unsigned oldest_age;
  longint unsigned flush_wait;

  // verilator lint_off BLKSEQ
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_count = 0;
      arrivals_q.delete();
    end else begin
      a_arrivals_match_waiting : assert (arrivals_q.size() == 32'(waiting_r));

      flush_wait = (i_flush_timeout == '0) ? 1 : longint'(i_flush_timeout);
      if (arrivals_q.size() != 0) begin
        oldest_age = cycle_count - arrivals_q[0];
        if (!settle_r && oldest_age >= flush_wait && oldest_age < (1 << TIMER_W)) begin
          a_flush_wait_bounded : assert (o_req_valid);
        end
        if (o_req_valid && !full_burst_waiting) begin
          a_part_burst_not_early : assert (oldest_age >= flush_wait);
        end
      end

      if (i_halt) begin
        arrivals_q.delete();
      end
      for (int beat = 0; beat < 32'(grant_len); beat++) begin
        void'(arrivals_q.pop_front());
      end
      if (i_push) begin
        arrivals_q.push_back(cycle_count);
      end
      cycle_count++;
    end
  end
  // verilator lint_on BLKSEQ
`endif

endmodule
