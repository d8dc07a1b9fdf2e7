// Host software model that drains the list-mode and frame rings
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL
module cbd_host
  import cbd_pkg::*;
(
  input logic   i_clk,
  input logic   i_rst_n,
  input longint i_cycle
);

  localparam int RINGS = 2;
  localparam int LIST = 0;
  localparam int FRAME = 1;

  // Ring register blocks and offsets
  localparam logic [15:0] RING_BLOCK[RINGS] = '{16'h100, 16'h120};
  localparam logic [15:0] BASE_LO = 16'h00;
  localparam logic [15:0] BASE_HI = 16'h04;
  localparam logic [15:0] SIZE = 16'h08;
  localparam logic [15:0] RD_PTR = 16'h0C;
  localparam logic [15:0] WR_PTR = 16'h10;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Settings from the stimulus (a zero period or limit means the host never visits)
  int unsigned period = 0;
  int unsigned max_records = 0;

  // Records in the order they were found in each ring
  logic [RECORD_W-1:0] records[RINGS][$];

  // What we believe about each ring
  bit                     known[RINGS];
  logic [HOST_ADDR_W-1:0] base[RINGS];
  logic [RING_PTR_W-1:0]  size[RINGS];
  logic [RING_PTR_W-1:0]  rd_ptr[RINGS];

  // Ring layout writes accepted from the register stimulus, counted by the testbench. The host
  // reads a layout again whenever the count moved, so a layout written back to its old value or
  // written between two of its reads is still seen.
  int unsigned            layout_writes[RINGS];
  int unsigned            layout_seen[RINGS];

  int unsigned     errors = 0;
  longint unsigned visits = 0;
  longint unsigned restarts = 0;
  bit              final_request = 1'b0;
  bit              final_done = 1'b0;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d host: %s", i_cycle, message);
  endfunction

  function automatic void forget();
    for (int ring = 0; ring < RINGS; ring++) begin
      known[ring]  = 1'b0;
      layout_seen[ring] = layout_writes[ring];
      base[ring]   = '0;
      size[ring]   = '0;
      rd_ptr[ring] = '0;
    end
  endfunction

  initial begin
    foreach (layout_writes[ring]) layout_writes[ring] = 0;
    forget();
  end

  // Register access through the shared master. The master and the memory are the testbench
  // instances u_axil and u_mem, reached by upward name. A bad response is an error, because
  // every register the host touches is readable and RD_PTR is always writable.
  task automatic read_register(logic [15:0] addr, output logic [31:0] data, output bit aborted);
    logic [1:0] resp;
    u_axil.claim(1'b0);
    u_axil.read(addr, data, resp, aborted);
    u_axil.hand_back();
    if (!aborted && resp != RESP_OKAY) begin
      error($sformatf("read 0x%03h got response %0d", addr, resp));
    end
  endtask

  task automatic write_register(logic [15:0] addr, logic [31:0] data, output bit aborted);
    logic [1:0] resp;
    u_axil.claim(1'b0);
    u_axil.write(addr, data, 4'hF, resp, aborted);
    u_axil.hand_back();
    if (!aborted && resp != RESP_OKAY) begin
      error($sformatf("write 0x%03h got response %0d", addr, resp));
    end
  endtask

  // One ring: read its layout and WR_PTR, copy the new slots from the memory backdoor and
  // hand them back through RD_PTR. A limit of zero takes everything.
  task automatic drain_ring(int ring, int unsigned limit, output bit aborted);
    logic [31:0]            base_low;
    logic [31:0]            base_high;
    logic [31:0]            size_word;
    logic [31:0]            pointer_word;
    logic [31:0]            wr_word;
    logic [HOST_ADDR_W-1:0] new_base;
    logic [RING_PTR_W-1:0]  new_size;
    logic [RING_PTR_W-1:0]  wr_ptr;
    longint unsigned        available;
    longint unsigned        count;
    logic [HOST_ADDR_W-1:0] slot_addr;
    int unsigned            writes;

    do begin
      writes = layout_writes[ring];
      read_register(RING_BLOCK[ring] + BASE_LO, base_low, aborted);
      if (aborted) return;
      read_register(RING_BLOCK[ring] + BASE_HI, base_high, aborted);
      if (aborted) return;
      read_register(RING_BLOCK[ring] + SIZE, size_word, aborted);
      if (aborted) return;
    end while (writes != layout_writes[ring]);
    new_base = {base_high, base_low};
    new_size = size_word[RING_PTR_W-1:0];
    if (new_size == 0) return;

    // A new layout means software starts again from the pointer the block holds
    if (!known[ring] || writes != layout_seen[ring] || new_base != base[ring] ||
        new_size != size[ring]) begin
      read_register(RING_BLOCK[ring] + RD_PTR, pointer_word, aborted);
      if (aborted) return;
      known[ring]  = 1'b1;
      layout_seen[ring] = writes;
      base[ring]   = new_base;
      size[ring]   = new_size;
      rd_ptr[ring] = pointer_word[RING_PTR_W-1:0];
    end

    read_register(RING_BLOCK[ring] + WR_PTR, wr_word, aborted);
    if (aborted) return;
    wr_ptr = wr_word[RING_PTR_W-1:0];
    if (wr_ptr >= size[ring]) begin
      error($sformatf("ring %0d WR_PTR %0d outside SIZE %0d", ring, wr_ptr, size[ring]));
      return;
    end

    available = (longint'(wr_ptr) + longint'(size[ring]) - longint'(rd_ptr[ring])) %
                longint'(size[ring]);
    count = (limit == 0 || available < 64'(limit)) ? available : 64'(limit);
    if (count == 0) return;

    for (longint unsigned index = 0; index < count; index++) begin
      slot_addr = base[ring] + HOST_ADDR_W'(RECORD_BYTES) *
                  HOST_ADDR_W'((longint'(rd_ptr[ring]) + index) % size[ring]);
      if (!u_mem.written(slot_addr)) begin
        error($sformatf("ring %0d slot at 0x%0h below WR_PTR was never written", ring, slot_addr));
      end
      records[ring].push_back(u_mem.peek(slot_addr));
    end

    rd_ptr[ring] = RING_PTR_W'((longint'(rd_ptr[ring]) + count) % size[ring]);
    write_register(RING_BLOCK[ring] + RD_PTR, 32'(rd_ptr[ring]), aborted);
  endtask

  task automatic visit(int unsigned limit, output bit aborted);
    visits++;
    drain_ring(LIST, limit, aborted);
    if (aborted) return;
    drain_ring(FRAME, limit, aborted);
  endtask

  // Visits every period cycles. A reset forgets the rings, as a driver would after the block
  // is reset, and the next visit is a full period after reset ends.
  initial begin
    longint next_visit;
    bit     in_reset;
    bit     aborted;

    next_visit = 0;
    in_reset = 1'b1;

    forever begin
      @(posedge i_clk);
      if (final_request) break;

      if (!i_rst_n) begin
        if (!in_reset) restarts++;
        in_reset = 1'b1;
        forget();
        next_visit = i_cycle + longint'(period);
        continue;
      end
      in_reset = 1'b0;

      if (period != 0 && max_records != 0 && i_cycle >= next_visit) begin
        next_visit = i_cycle + longint'(period);
        visit(max_records, aborted);
        if (aborted) forget();
      end
    end

    visit(0, aborted);
    if (aborted) error("final drain cut by reset");
    final_done = 1'b1;
  end

endmodule
