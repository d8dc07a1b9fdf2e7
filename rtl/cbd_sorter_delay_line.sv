// Delay line of qualified singles waiting for their delayed windows. Entries live in a RAM
// behind a sixteen-entry prefetch queue, so the two oldest entries are always in registers and
// both can leave in one cycle. The RAM refills one entry per cycle, and the deep queue covers
// the runs of cycles with two leaving. A push goes straight to the prefetch queue when the RAM
// holds nothing older.
module cbd_sorter_delay_line
  import cbd_pkg::*;
  import cbd_sorter_pkg::*;
#(
    parameter int DEPTH = 128
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic                       i_push,
    input  delayed_t                   i_push_entry,
    input  logic                       i_pop,
    input  logic                       i_pop_second,
    output delayed_t [1:0]             o_head,
    output logic [1:0]                 o_head_valid,
    output logic [1:0]                 o_head_known,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int LINE_COUNT_W = $clog2(DEPTH + 1);
  localparam int ENTRY_W = $bits(delayed_t);
  localparam int PREFETCH = 16;
  localparam int PREFETCH_W = $clog2(PREFETCH + 1);

  delayed_t [PREFETCH-1:0] prefetch_r;
  logic [PREFETCH_W-1:0]   prefetch_count_r;
  logic [PREFETCH_W-1:0]   kept;
  logic [PREFETCH_W-1:0]   popped;
  logic [ADDR_W-1:0]       wr_addr_r;
  logic [ADDR_W-1:0]       rd_addr_r;
  logic [LINE_COUNT_W-1:0]      stored_r;
  logic                    read_pending_r;
  logic                    bypass;
  logic                    ram_write;
  logic                    ram_read;
  logic [ENTRY_W-1:0]      ram_rd_data;
  logic [LINE_COUNT_W-1:0]      count;

  assign popped    = PREFETCH_W'(i_pop) + PREFETCH_W'(i_pop_second);
  assign kept      = prefetch_count_r - popped;
  assign bypass    = i_push && (stored_r == '0) && !read_pending_r && (32'(kept) < PREFETCH);
  assign ram_write = i_push && !bypass;
  assign ram_read  = (stored_r != '0) &&
                     (32'(kept) + 32'(read_pending_r) + 1 <= PREFETCH);

  cbd_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (ram_write),
      .i_wr_addr(wr_addr_r),
      .i_wr_data(i_push_entry),
      .i_rd_en  (ram_read),
      .i_rd_addr(rd_addr_r),
      .o_rd_data(ram_rd_data)
  );

  // RAM pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      wr_addr_r      <= '0;
      rd_addr_r      <= '0;
      stored_r       <= '0;
      read_pending_r <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_addr_r <= (32'(wr_addr_r) == DEPTH - 1) ? '0 : wr_addr_r + 1'b1;
      end
      if (ram_read) begin
        rd_addr_r <= (32'(rd_addr_r) == DEPTH - 1) ? '0 : rd_addr_r + 1'b1;
      end
      stored_r       <= stored_r + LINE_COUNT_W'(ram_write) - LINE_COUNT_W'(ram_read);
      read_pending_r <= ram_read;
    end
  end

  // Prefetch queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      prefetch_count_r <= '0;
    end else begin
      prefetch_count_r <= kept + PREFETCH_W'(read_pending_r) + PREFETCH_W'(bypass);
    end
  end

  // Never more than one of the RAM word and the bypass arrives in a cycle
  always_ff @(posedge i_clk) begin
    for (int slot = 0; slot < PREFETCH; slot++) begin
      if (i_pop_second && slot < PREFETCH - 2) begin
        prefetch_r[slot] <= prefetch_r[slot+2];
      end else if (i_pop && slot < PREFETCH - 1) begin
        prefetch_r[slot] <= prefetch_r[slot+1];
      end
      if (PREFETCH_W'(slot) == kept) begin
        if (read_pending_r) begin
          prefetch_r[slot] <= ram_rd_data;
        end else if (bypass) begin
          prefetch_r[slot] <= i_push_entry;
        end
      end
    end
  end

  assign count = LINE_COUNT_W'(prefetch_count_r) + LINE_COUNT_W'(read_pending_r) + stored_r;

  assign o_head          = prefetch_r[1:0];
  assign o_head_valid[0] = prefetch_count_r >= PREFETCH_W'(1);
  assign o_head_valid[1] = prefetch_count_r >= PREFETCH_W'(2);
  assign o_head_known[0] = o_head_valid[0] || (count == '0);
  assign o_head_known[1] = o_head_valid[1] || (count <= LINE_COUNT_W'(1));
  assign o_count         = count;

`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_push |-> 32'(count) - 32'(popped) < DEPTH);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (i_pop |-> o_head_valid[0]) and (i_pop_second |-> i_pop && o_head_valid[1]));

  a_prefetch_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      32'(prefetch_count_r) <= PREFETCH);
`endif

endmodule
