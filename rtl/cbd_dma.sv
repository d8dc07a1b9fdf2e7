// The output DMA writes list-mode and frame records into two host rings through one AXI4 128-bit
// write master. Each ring buffers its records and asks for bursts, the issue unit takes turns between
// the rings with up to OUTSTANDING_MAX bursts in flight, and the write pointers follow the
// responses in order. After an error response we stop issuing, count every record past the
// failed burst as lost, and rewind the allocation pointers once software clears the error.
module cbd_dma
  import cbd_pkg::*;
#(
  parameter int LM_DEPTH = 128,
  parameter int FR_DEPTH = 32,
  parameter int OUTSTANDING_MAX = 4
) (
  input  logic                   i_clk,
  input  logic                   i_rst_n,

  // Rings and status
  input  ring_cfg_t              i_lm_cfg,
  input  ring_cfg_t              i_fr_cfg,
  input  logic [15:0]            i_flush_timeout,
  output logic [RING_PTR_W-1:0]  o_lm_wr_ptr,
  output logic [RING_PTR_W-1:0]  o_fr_wr_ptr,
  output logic                   o_idle,
  output logic                   o_error,
  input  logic                   i_error_clear,
  input  frame_view_t            i_view,

  // List-mode records, no backpressure
  input  logic                   i_lm_valid,
  input  logic [RECORD_W-1:0]    i_lm_record,
  input  fslot_t                 i_lm_slot,

  // Frame records
  input  logic                   i_fr_valid,
  output logic                   o_fr_ready,
  input  logic [RECORD_W-1:0]    i_fr_record,

  // Losses and stall ticks
  output record_loss_t           o_loss,
  output logic                   o_stall,

  // Host memory, AXI4 write master
  output logic                   o_awvalid,
  input  logic                   i_awready,
  output logic [AXI_ID_W-1:0]    o_awid,
  output logic [HOST_ADDR_W-1:0] o_awaddr,
  output logic [7:0]             o_awlen,
  output logic [2:0]             o_awsize,
  output logic [1:0]             o_awburst,
  output logic [3:0]             o_awcache,
  output logic [2:0]             o_awprot,
  output logic                   o_wvalid,
  input  logic                   i_wready,
  output logic [AXI_DATA_W-1:0]  o_wdata,
  output logic [AXI_DATA_W/8-1:0] o_wstrb,
  output logic                   o_wlast,
  input  logic                   i_bvalid,
  output logic                   o_bready,
  input  logic [AXI_ID_W-1:0]    i_bid,
  input  logic [1:0]             i_bresp
);

  localparam int LEN_W = $clog2(BURST_MAX + 1);
  localparam int OUT_W = $clog2(OUTSTANDING_MAX + 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_DATA_W / 8));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_BUFFERABLE_MODIFIABLE = 4'b0011;

  typedef enum logic [1:0] {
    ERR_NONE,
    ERR_HOLD,
    ERR_REWIND,
    ERR_SETTLE
  } error_state_e;

  // Ring unit wiring
  logic                    lm_push;
  logic                    lm_can_accept;
  logic                    lm_ring_full;
  logic                    lm_req_valid;
  logic [LEN_W-1:0]        lm_req_len;
  logic [HOST_ADDR_W-1:0]  lm_req_addr;
  logic                    lm_req_wrap;
  logic                    lm_grant;
  logic                    lm_rd_en;
  logic [RECORD_W-1:0]     lm_rd_data;
  logic                    lm_ack;
  logic [LOST_COUNT_W-1:0] lm_pending;
  logic                    lm_empty;

  logic                    fr_push;
  logic                    fr_can_accept;
  logic                    fr_ring_full;
  logic                    fr_req_valid;
  logic [LEN_W-1:0]        fr_req_len;
  logic [HOST_ADDR_W-1:0]  fr_req_addr;
  logic                    fr_req_wrap;
  logic                    fr_grant;
  logic                    fr_rd_en;
  logic [RECORD_W-1:0]     fr_rd_data;
  logic                    fr_ack;
  logic [LOST_COUNT_W-1:0] fr_pending;
  logic                    fr_empty;

  // Issue and responses
  logic                    commit;
  logic                    commit_frame;
  logic [LEN_W-1:0]        commit_len;
  logic                    resp_valid;
  logic                    resp_frame;
  logic [LEN_W-1:0]        resp_len;
  logic                    resp_wrap;
  logic                    resp_okay;
  logic [OUT_W-1:0]        outstanding;

  // Error handling
  error_state_e            error_state_r;
  error_state_e            error_state_nxt;
  logic                    error_r;
  logic                    error_start_r;
  logic                    clear_seen_r;
  logic                    rewind;
  logic                    fr_taken;

  // Losses
  logic                    lm_drop;
  logic [LOST_COUNT_W-1:0] bus_lost;
  record_loss_t            loss_nxt;
  record_loss_t            loss_r;
  logic                    stall_r;
  logic                    unused_inputs;

  // Record intake
  assign fr_taken = i_fr_valid && o_fr_ready;
  assign lm_push  = i_lm_valid && lm_can_accept && !error_r;
  assign fr_push  = fr_taken && !error_r;

  // Frame records offered while the error is up are taken and counted, like list-mode ones.
  assign o_fr_ready = (fr_can_accept || error_r) && i_rst_n;

  // Rings
  cbd_dma_ring #(
    .DEPTH(LM_DEPTH)
  ) u_lm_ring (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_lm_cfg),
    .i_flush_timeout(i_flush_timeout),
    .i_push         (lm_push),
    .i_record       (i_lm_record),
    .o_can_accept   (lm_can_accept),
    .o_ring_full    (lm_ring_full),
    .o_req_valid    (lm_req_valid),
    .o_req_len      (lm_req_len),
    .o_req_addr     (lm_req_addr),
    .o_req_wrap     (lm_req_wrap),
    .i_grant        (lm_grant),
    .i_rd_en        (lm_rd_en),
    .o_rd_data      (lm_rd_data),
    .i_ack          (lm_ack),
    .i_ack_len      (resp_len),
    .i_ack_wrap     (resp_wrap),
    .i_halt         (error_r),
    .i_rewind       (rewind),
    .o_wr_ptr       (o_lm_wr_ptr),
    .o_pending      (lm_pending),
    .o_empty        (lm_empty)
  );

  cbd_dma_ring #(
    .DEPTH(FR_DEPTH)
  ) u_fr_ring (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (i_fr_cfg),
    .i_flush_timeout(i_flush_timeout),
    .i_push         (fr_push),
    .i_record       (i_fr_record),
    .o_can_accept   (fr_can_accept),
    .o_ring_full    (fr_ring_full),
    .o_req_valid    (fr_req_valid),
    .o_req_len      (fr_req_len),
    .o_req_addr     (fr_req_addr),
    .o_req_wrap     (fr_req_wrap),
    .i_grant        (fr_grant),
    .i_rd_en        (fr_rd_en),
    .o_rd_data      (fr_rd_data),
    .i_ack          (fr_ack),
    .i_ack_len      (resp_len),
    .i_ack_wrap     (resp_wrap),
    .i_halt         (error_r),
    .i_rewind       (rewind),
    .o_wr_ptr       (o_fr_wr_ptr),
    .o_pending      (fr_pending),
    .o_empty        (fr_empty)
  );

  // Burst issue
  cbd_dma_issue #(
    .OUTSTANDING_MAX(OUTSTANDING_MAX)
  ) u_issue (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_halt        (error_r),
    .i_lm_req_valid(lm_req_valid),
    .i_lm_req_len  (lm_req_len),
    .i_lm_req_addr (lm_req_addr),
    .i_lm_req_wrap (lm_req_wrap),
    .o_lm_grant    (lm_grant),
    .i_fr_req_valid(fr_req_valid),
    .i_fr_req_len  (fr_req_len),
    .i_fr_req_addr (fr_req_addr),
    .i_fr_req_wrap (fr_req_wrap),
    .o_fr_grant    (fr_grant),
    .o_commit      (commit),
    .o_commit_frame(commit_frame),
    .o_commit_len  (commit_len),
    .o_awvalid     (o_awvalid),
    .i_awready     (i_awready),
    .o_awaddr      (o_awaddr),
    .o_awlen       (o_awlen),
    .i_bvalid      (i_bvalid),
    .o_bready      (o_bready),
    .i_bresp       (i_bresp),
    .o_resp_valid  (resp_valid),
    .o_resp_frame  (resp_frame),
    .o_resp_len    (resp_len),
    .o_resp_wrap   (resp_wrap),
    .o_resp_okay   (resp_okay),
    .o_outstanding (outstanding)
  );

  assign o_awid    = '0;
  assign o_awsize  = BEAT_SIZE;
  assign o_awburst = BURST_INCR;
  assign o_awcache = CACHE_BUFFERABLE_MODIFIABLE;
  assign o_awprot  = '0;

  // Write data
  cbd_dma_wdata #(
    .OUTSTANDING_MAX(OUTSTANDING_MAX)
  ) u_wdata (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_commit      (commit),
    .i_commit_frame(commit_frame),
    .i_commit_len  (commit_len),
    .o_lm_rd_en    (lm_rd_en),
    .o_fr_rd_en    (fr_rd_en),
    .i_lm_rd_data  (lm_rd_data),
    .i_fr_rd_data  (fr_rd_data),
    .o_wvalid      (o_wvalid),
    .i_wready      (i_wready),
    .o_wdata       (o_wdata),
    .o_wlast       (o_wlast)
  );

  assign o_wstrb = '1;

  // Write pointers follow OKAY responses until an error
  assign lm_ack = resp_valid && resp_okay && !error_r && !resp_frame;
  assign fr_ack = resp_valid && resp_okay && !error_r && resp_frame;

  // Error sequence
  always_comb begin
    error_state_nxt = error_state_r;
    case (error_state_r)
      ERR_NONE: begin
        if (resp_valid && !resp_okay) begin
          error_state_nxt = ERR_HOLD;
        end
      end
      ERR_HOLD: begin
        // Bursts issued before the error still return responses, and we wait for the last one
        if ((clear_seen_r || i_error_clear) && outstanding == '0) begin
          error_state_nxt = ERR_REWIND;
        end
      end
      ERR_REWIND: error_state_nxt = ERR_SETTLE;
      default: error_state_nxt = ERR_NONE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_state_r <= ERR_NONE;
      error_r       <= 1'b0;
      error_start_r <= 1'b0;
      clear_seen_r  <= 1'b0;
    end else begin
      error_state_r <= error_state_nxt;
      error_r       <= error_state_nxt != ERR_NONE;
      error_start_r <= error_state_r == ERR_NONE && error_state_nxt == ERR_HOLD;
      clear_seen_r  <= error_state_r == ERR_HOLD && (clear_seen_r || i_error_clear);
    end
  end

  assign rewind  = error_state_r == ERR_REWIND;
  assign o_error = error_r;

  // Losses. A list-mode drop and a bus loss never meet, because drops are only counted while
  // error_r is low and bus losses only while it is high.
  assign lm_drop = i_lm_valid && !lm_can_accept && !error_r;

  always_comb begin
    bus_lost = '0;
    if (error_start_r) begin
      bus_lost = lm_pending + fr_pending;
    end
    if (error_r) begin
      bus_lost = bus_lost + LOST_COUNT_W'(i_lm_valid) + LOST_COUNT_W'(fr_taken);
    end

    loss_nxt = '0;
    if (lm_drop) begin
      loss_nxt.valid  = 1'b1;
      loss_nxt.reason = lm_ring_full ? LOST_RING : LOST_BUFFER;
      loss_nxt.slot   = i_lm_slot;
      loss_nxt.count  = LOST_COUNT_W'(1);
    end else if (bus_lost != '0) begin
      loss_nxt.valid      = 1'b1;
      loss_nxt.reason     = LOST_BUS;
      loss_nxt.slot.range = 1'b0;
      loss_nxt.slot.bank  = i_view.now_bank;
      loss_nxt.count      = bus_lost;
    end
  end

  // Stall ticks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_r  <= '0;
      stall_r <= 1'b0;
    end else begin
      loss_r  <= loss_nxt;
      stall_r <= (o_awvalid && !i_awready) || (o_wvalid && !i_wready);
    end
  end

  assign o_loss  = loss_r;
  assign o_stall = stall_r;
  assign o_idle  = lm_empty && fr_empty && outstanding == '0;

  assign unused_inputs = ^{i_view, fr_ring_full};

`ifndef SYNTHESIS
  // Shadow of the committed bursts for the W and AW checks
  int unsigned w_lens_q[$];
  int unsigned aw_lens_q[$];
  int unsigned w_beat;

  // verilator lint_off BLKSEQ
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_lens_q.delete();
      aw_lens_q.delete();
      w_beat = 0;
    end else begin
      if (o_wvalid && i_wready) begin
        a_w_burst_known : assert (w_lens_q.size() != 0);
        w_beat++;
        if (w_lens_q.size() != 0) begin
          a_wlast_on_last_beat : assert (o_wlast == (w_beat == w_lens_q[0]));
          if (w_beat == w_lens_q[0]) begin
            void'(w_lens_q.pop_front());
            w_beat = 0;
          end
        end
      end
      if (o_awvalid && i_awready) begin
        a_aw_burst_known : assert (aw_lens_q.size() != 0);
        if (aw_lens_q.size() != 0) begin
          a_awlen_matches : assert (32'(o_awlen) + 1 == aw_lens_q[0]);
          void'(aw_lens_q.pop_front());
        end
      end
      if (commit) begin
        w_lens_q.push_back(32'(commit_len));
        aw_lens_q.push_back(32'(commit_len));
      end
    end
  end
  // verilator lint_on BLKSEQ

  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_awvalid && !o_wvalid && !o_bready && !o_fr_ready);

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(o_awaddr) && $stable(o_awlen));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready |=> o_wvalid && $stable(o_wdata) && $stable(o_wlast));

  a_no_page_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> 32'(o_awaddr[11:0]) + (32'(o_awlen) + 1) * RECORD_BYTES <= 4096);

  a_burst_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> 32'(o_awlen) < BURST_MAX);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding) <= OUTSTANDING_MAX);

  a_response_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> i_bid == '0);

  a_no_issue_in_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_r |-> !commit);

  a_loss_sources_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(lm_drop && bus_lost != '0));

  a_pending_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(lm_pending) + 32'(fr_pending) + 2 < (1 << LOST_COUNT_W));
`endif

endmodule
