// Burst issue for the output DMA: round-robin choice between the rings, the AW queue and the
// in-order response tracker. A burst is committed to AW, W and the tracker in the same cycle,
// and at most OUTSTANDING_MAX bursts are committed without a response.
module cbd_dma_issue
  import cbd_pkg::*;
#(
  parameter int OUTSTANDING_MAX = 4,
  localparam int LEN_W = $clog2(BURST_MAX + 1),
  localparam int OUT_W = $clog2(OUTSTANDING_MAX + 1)
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  logic                   i_halt,

  // Requests from the rings
  input  logic                   i_lm_req_valid,
  input  logic [LEN_W-1:0]       i_lm_req_len,
  input  logic [HOST_ADDR_W-1:0] i_lm_req_addr,
  input  logic                   i_lm_req_wrap,
  output logic                   o_lm_grant,
  input  logic                   i_fr_req_valid,
  input  logic [LEN_W-1:0]       i_fr_req_len,
  input  logic [HOST_ADDR_W-1:0] i_fr_req_addr,
  input  logic                   i_fr_req_wrap,
  output logic                   o_fr_grant,

  // Committed burst, to the W engine
  output logic                   o_commit,
  output logic                   o_commit_frame,
  output logic [LEN_W-1:0]       o_commit_len,

  // Write address channel
  output logic                   o_awvalid,
  input  logic                   i_awready,
  output logic [HOST_ADDR_W-1:0] o_awaddr,
  output logic [7:0]             o_awlen,

  // Write response channel
  input  logic                   i_bvalid,
  output logic                   o_bready,
  input  logic [1:0]             i_bresp,

  // Response of the oldest burst
  output logic                   o_resp_valid,
  output logic                   o_resp_frame,
  output logic [LEN_W-1:0]       o_resp_len,
  output logic                   o_resp_wrap,
  output logic                   o_resp_okay,
  output logic [OUT_W-1:0]       o_outstanding
);

  localparam int AW_W = HOST_ADDR_W + 8;
  localparam int TRACK_W = 1 + LEN_W + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  logic                   can_commit;
  logic                   last_frame_r;
  logic                   commit_wrap;
  logic [HOST_ADDR_W-1:0] commit_addr;
  logic [AW_W-1:0]        aw_entry;
  logic                   aw_ready;
  logic                   aw_valid;
  logic [AW_W-1:0]        aw_head;
  logic [OUT_W-1:0]       aw_count;
  logic [TRACK_W-1:0]     track_entry;
  logic                   track_ready;
  logic                   track_valid;
  logic [TRACK_W-1:0]     track_head;
  logic [OUT_W-1:0]       track_count;
  logic                   resp_taken;

  // Round robin
  assign can_commit = !i_halt && track_count < OUT_W'(OUTSTANDING_MAX);
  assign o_lm_grant = can_commit && i_lm_req_valid && (!i_fr_req_valid || last_frame_r);
  assign o_fr_grant = can_commit && i_fr_req_valid && (!i_lm_req_valid || !last_frame_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_frame_r <= 1'b0;
    end else if (o_commit) begin
      last_frame_r <= o_fr_grant;
    end
  end

  // Commit
  assign o_commit       = o_lm_grant || o_fr_grant;
  assign o_commit_frame = o_fr_grant;
  assign o_commit_len   = o_fr_grant ? i_fr_req_len : i_lm_req_len;
  assign commit_addr    = o_fr_grant ? i_fr_req_addr : i_lm_req_addr;
  assign commit_wrap    = o_fr_grant ? i_fr_req_wrap : i_lm_req_wrap;

  // Address queue
  assign aw_entry = {commit_addr, 8'(o_commit_len - 1'b1)};

  cbd_fifo #(
    .WIDTH(AW_W),
    .DEPTH(OUTSTANDING_MAX)
  ) u_aw_queue (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(o_commit),
    .o_ready(aw_ready),
    .i_data (aw_entry),
    .o_valid(aw_valid),
    .i_ready(i_awready),
    .o_data (aw_head),
    .o_count(aw_count)
  );

  assign o_awvalid = aw_valid && i_rst_n;
  assign o_awaddr  = aw_head[8+:HOST_ADDR_W];
  assign o_awlen   = aw_head[7:0];

  // Response tracker
  assign track_entry = {o_commit_frame, o_commit_len, commit_wrap};

  cbd_fifo #(
    .WIDTH(TRACK_W),
    .DEPTH(OUTSTANDING_MAX)
  ) u_tracker (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(o_commit),
    .o_ready(track_ready),
    .i_data (track_entry),
    .o_valid(track_valid),
    .i_ready(resp_taken),
    .o_data (track_head),
    .o_count(track_count)
  );

  // We take each response at once, since every burst has a tracker entry.
  assign o_bready   = i_rst_n;
  assign resp_taken = i_bvalid && o_bready;

  assign o_resp_valid  = resp_taken;
  assign o_resp_frame  = track_head[TRACK_W-1];
  assign o_resp_len    = track_head[1+:LEN_W];
  assign o_resp_wrap   = track_head[0];
  assign o_resp_okay   = i_bresp == RESP_OKAY;
  assign o_outstanding = track_count;

`ifndef SYNTHESIS
  a_queues_have_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit |-> aw_ready && track_ready);

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_lm_grant && o_fr_grant));

  a_turns_when_both_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      can_commit && i_lm_req_valid && i_fr_req_valid |-> o_fr_grant == !last_frame_r);

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> track_valid);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      track_count <= OUT_W'(OUTSTANDING_MAX) && aw_count <= track_count);

  a_len_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_commit |-> o_commit_len != '0 && o_commit_len <= LEN_W'(BURST_MAX));
`endif

endmodule
