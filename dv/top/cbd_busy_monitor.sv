// Per-cycle count of FIFO-full and sorter stall ticks
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module cbd_busy_monitor #(
  parameter int NUM_LINKS = 32,
  parameter int FIFO_DEPTH = 64
) (
  input logic                                          i_clk,
  input logic                                          i_rst_n,
  input longint                                        i_cycle,
  input logic   [NUM_LINKS-1:0]                        i_start,
  input logic   [NUM_LINKS-1:0]                        i_fifo_write,
  input logic   [NUM_LINKS-1:0][$clog2(FIFO_DEPTH)-1:0] i_fifo_write_addr,
  input logic   [NUM_LINKS-1:0]                        i_fifo_read,
  input logic   [NUM_LINKS-1:0][$clog2(FIFO_DEPTH)-1:0] i_fifo_read_addr,
  input logic                                          i_offer_valid,
  input logic                                          i_offer_ready
);

  localparam int ADDR_W = $clog2(FIFO_DEPTH);

  int unsigned     errors = 0;

  // Our own FIFO occupancy, from the RAM write and read ports
  longint          writes[NUM_LINKS];
  longint          reads[NUM_LINKS];

  // Busy cycles as spans, and their totals
  longint          full_first[NUM_LINKS][$];
  longint          full_last[NUM_LINKS][$];
  longint unsigned full_ticks[NUM_LINKS];
  longint          stall_first[$];
  longint          stall_last[$];
  longint unsigned stall_ticks = 0;

  function automatic void error(string message);
    errors++;
    if (errors <= 20) $display("ERROR %0d busy monitor: %s", i_cycle, message);
  endfunction

  function automatic void extend(ref longint first[$], ref longint last[$], input longint at);
    if (last.size() != 0 && last[last.size()-1] == at - 1) last[last.size()-1] = at;
    else begin
      first.push_back(at);
      last.push_back(at);
    end
  endfunction

  initial begin
    foreach (writes[link]) begin
      writes[link] = 0;
      reads[link] = 0;
      full_ticks[link] = 0;
    end
  end

  // The FIFO is taken to be written and read in address order, one entry per enable, and every
  // enable is checked against that. The count before this cycle's enables is the occupancy at
  // the start of the cycle, so a word written now counts from the next cycle. A start clears the
  // FIFO, which must be empty by then because a stop drains it.
  always @(posedge i_clk) begin
    longint held;

    if (!i_rst_n) begin
      foreach (writes[link]) begin
        writes[link] = 0;
        reads[link] = 0;
      end
    end else begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (i_start[link]) begin
          if (writes[link] != reads[link]) begin
            error($sformatf("link %0d FIFO holds %0d words at a start", link,
                            writes[link] - reads[link]));
          end
          writes[link] = 0;
          reads[link] = 0;
        end
        held = writes[link] - reads[link];
        if (held == longint'(FIFO_DEPTH)) begin
          extend(full_first[link], full_last[link], i_cycle);
          full_ticks[link]++;
        end

        if (i_fifo_write[link]) begin
          if (i_fifo_write_addr[link] != ADDR_W'(writes[link])) begin
            error($sformatf("link %0d FIFO written at %0d, expected %0d", link,
                            i_fifo_write_addr[link], ADDR_W'(writes[link])));
          end
          if (held - longint'(i_fifo_read[link]) >= longint'(FIFO_DEPTH)) begin
            error($sformatf("link %0d FIFO written while full", link));
          end
          writes[link]++;
        end
        if (i_fifo_read[link]) begin
          if (i_fifo_read_addr[link] != ADDR_W'(reads[link])) begin
            error($sformatf("link %0d FIFO read at %0d, expected %0d", link,
                            i_fifo_read_addr[link], ADDR_W'(reads[link])));
          end
          if (held <= 0) error($sformatf("link %0d FIFO read while empty", link));
          reads[link]++;
        end
      end

      if (i_offer_valid && !i_offer_ready) begin
        extend(stall_first, stall_last, i_cycle);
        stall_ticks++;
      end
    end
  end

endmodule
