// W channel of the output DMA. Committed bursts are read from their ring's buffer in commit order,
// one beat per cycle, into a short output queue that drives WVALID and WDATA, so the data of a
// burst can go out before its address is accepted.
module cbd_dma_wdata
  import cbd_pkg::*;
#(
  parameter int OUTSTANDING_MAX = 4,
  localparam int LEN_W = $clog2(BURST_MAX + 1)
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,

  // Committed bursts
  input  logic                  i_commit,
  input  logic                  i_commit_frame,
  input  logic [LEN_W-1:0]      i_commit_len,

  // Buffer reads, data one cycle later
  output logic                  o_lm_rd_en,
  output logic                  o_fr_rd_en,
  input  logic [RECORD_W-1:0]   i_lm_rd_data,
  input  logic [RECORD_W-1:0]   i_fr_rd_data,

  // Write data channel
  output logic                  o_wvalid,
  input  logic                  i_wready,
  output logic [AXI_DATA_W-1:0] o_wdata,
  output logic                  o_wlast
);

  // Reads run at most this far ahead of the W handshakes. Three entries cover the queue head, the
  // word arriving from the RAM and the word being read.
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int BURST_W = 1 + LEN_W;
  localparam int BEAT_W = AXI_DATA_W + 1;

  logic                   burst_valid;
  logic                   burst_ready;
  logic [BURST_W-1:0]     burst_head;
  logic [$clog2(OUTSTANDING_MAX+1)-1:0] burst_count;
  logic                   burst_queue_ready;

  logic                   active_r;
  logic                   frame_r;
  logic [LEN_W-1:0]       left_r;
  logic                   load;
  logic                   read;
  logic                   read_last;

  logic                   arriving_r;
  logic                   arriving_frame_r;
  logic                   arriving_last_r;
  logic [BEAT_W-1:0]      arriving_beat;

  logic                   out_ready;
  logic                   out_valid;
  logic [BEAT_W-1:0]      out_head;
  logic [OUT_COUNT_W-1:0] out_count;
  logic                   beat_taken;

  // Committed bursts
  cbd_fifo #(
    .WIDTH(BURST_W),
    .DEPTH(OUTSTANDING_MAX)
  ) u_burst_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_commit),
    .o_ready(burst_queue_ready),
    .i_data ({i_commit_frame, i_commit_len}),
    .o_valid(burst_valid),
    .i_ready(burst_ready),
    .o_data (burst_head),
    .o_count(burst_count)
  );

  // Buffer reads
  assign read      = active_r && 32'(out_count) + 32'(arriving_r) < OUT_DEPTH;
  assign read_last = left_r == LEN_W'(1);

  // The next burst is loaded as the last beat of the current one is read, to avoid a bubble.
  assign load        = burst_valid && (!active_r || (read && read_last));
  assign burst_ready = load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      arriving_r <= 1'b0;
    end else begin
      if (load) begin
        active_r <= 1'b1;
      end else if (read && read_last) begin
        active_r <= 1'b0;
      end
      arriving_r <= read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      frame_r <= burst_head[LEN_W];
      left_r  <= burst_head[LEN_W-1:0];
    end else if (read) begin
      left_r <= left_r - 1'b1;
    end
    arriving_frame_r <= frame_r;
    arriving_last_r  <= read_last;
  end

  assign o_lm_rd_en = read && !frame_r;
  assign o_fr_rd_en = read && frame_r;

  // Output queue
  assign arriving_beat = {arriving_last_r, arriving_frame_r ? i_fr_rd_data : i_lm_rd_data};

  cbd_fifo #(
    .WIDTH(BEAT_W),
    .DEPTH(OUT_DEPTH)
  ) u_out_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(arriving_r),
    .o_ready(out_ready),
    .i_data (arriving_beat),
    .o_valid(out_valid),
    .i_ready(beat_taken),
    .o_data (out_head),
    .o_count(out_count)
  );

  assign o_wvalid   = out_valid && i_rst_n;
  assign beat_taken = o_wvalid && i_wready;
  assign o_wdata    = out_head[AXI_DATA_W-1:0];
  assign o_wlast    = out_head[AXI_DATA_W];

`ifndef SYNTHESIS
  a_burst_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> burst_queue_ready);

  a_out_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) arriving_r |-> out_ready);

  a_active_has_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> left_r != '0);

  a_burst_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(burst_count) <= OUTSTANDING_MAX);
`endif

endmodule
