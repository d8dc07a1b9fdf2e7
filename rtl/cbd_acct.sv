// Loss and livetime accountant: the local time base, the frame sequencer with its view and
// descriptors, and the per-module and global loss and busy counters. The sequencer decides when
// the closed frame's counters are flushed, and the statistics unit then reads and clears them.
module cbd_acct
  import cbd_pkg::*;
#(
    parameter int NUM_LINKS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input  tick_t i_time_set,
    input  logic  i_time_load,
    input  logic  i_time_sync,
    output logic  o_sync_mismatch,
    output tick_t o_now,

    input  logic  i_start,
    input  logic  i_stop,
    input  tick_t i_stop_time,
    output logic  o_stopped,
    output logic  o_stop_cut,
    output logic  o_stop_bank,

    input  acq_set_t i_shadow_set,
    input  logic     i_armed,
    input  tick_t    i_apply_time,
    output logic     o_bind_done,
    input  time_t    i_wmark,

    output frame_view_t o_view,
    input  logic        i_close_inserted,
    input  logic        i_marker_valid,
    input  item_kind_e  i_marker_kind,

    input lane_event_t   [         NUM_LINKS-1:0] i_lane,
    input stream_event_t                          i_merge_event,
    input stream_event_t [SORTER_EVENT_PORTS-1:0] i_sorter_events,
    input logic                                   i_sorter_stall,
    input record_loss_t                           i_sorter_loss,
    input logic                                   i_dma_stall,
    input record_loss_t                           i_dma_loss,

    output logic                      o_frame_ready,
    output frame_desc_t               o_frame_desc,
    input  logic                      i_rd_en,
    input  logic                      i_rd_global,
    input  logic        [ LINK_W-1:0] i_rd_module,
    input  logic        [        3:0] i_rd_counter,
    output logic                      o_rd_valid,
    output logic        [COUNT_W-1:0] o_rd_data,
    input  logic                      i_frame_done
);

  // An event reaches its accumulator two cycles after it arrives, and the first word of the
  // flush is swept three cycles after the drain count ends. The count is one short of
  // EVENT_DRAIN_CYCLES, so the last event the drain must cover is exactly the last one flushed.
  localparam int DRAIN_CYCLES = EVENT_DRAIN_CYCLES - 1;

  logic              active;
  logic              flush;
  logic              flush_bank;
  logic              flush_done;
  logic              release_banks;
  logic              reading;
  frame_view_t       view;
  logic              now_in_frame;

  // Stop bank
  logic              stop_seen_r;
  logic        [1:0] cut_pipe_r;
  frame_view_t       stop_view_r;
  frame_view_t       stop_view;
  // Only the bank of the stop time is needed
  /* verilator lint_off UNUSEDSIGNAL */
  fslot_t            stop_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  cbd_acct_timebase u_timebase (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_set     (i_time_set),
      .i_time_load    (i_time_load),
      .i_time_sync    (i_time_sync),
      .i_active       (active),
      .o_sync_mismatch(o_sync_mismatch),
      .o_now          (o_now)
  );

  cbd_acct_sequencer #(
      .DRAIN_CYCLES(DRAIN_CYCLES)
  ) u_sequencer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (o_now),
      .i_start         (i_start),
      .i_stop          (i_stop),
      .i_stop_time     (i_stop_time),
      .o_active        (active),
      .o_stopped       (o_stopped),
      .i_shadow_set    (i_shadow_set),
      .i_armed         (i_armed),
      .i_apply_time    (i_apply_time),
      .o_bind_done     (o_bind_done),
      .i_wmark         (i_wmark),
      .o_view          (view),
      .o_now_in_frame  (now_in_frame),
      .i_close_inserted(i_close_inserted),
      .i_marker_valid  (i_marker_valid),
      .i_marker_kind   (i_marker_kind),
      .o_flush         (flush),
      .o_flush_bank    (flush_bank),
      .i_flush_done    (flush_done),
      .o_release       (release_banks),
      .o_reading       (reading),
      .o_frame_ready   (o_frame_ready),
      .o_frame_desc    (o_frame_desc),
      .i_frame_done    (i_frame_done)
  );

  cbd_acct_counters #(
      .NUM_LINKS(NUM_LINKS)
  ) u_counters (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_clear        (i_start),
      .i_lane         (i_lane),
      .i_merge_event  (i_merge_event),
      .i_sorter_events(i_sorter_events),
      .i_sorter_stall (i_sorter_stall),
      .i_sorter_loss  (i_sorter_loss),
      .i_dma_stall    (i_dma_stall),
      .i_dma_loss     (i_dma_loss),
      .i_running      (now_in_frame),
      .i_now_bank     (view.now_bank),
      .i_flush        (flush),
      .i_flush_bank   (flush_bank),
      .o_flush_done   (flush_done),
      .i_release      (release_banks),
      .i_rd_en        (i_rd_en),
      .i_rd_bank      (flush_bank),
      .i_rd_global    (i_rd_global),
      .i_rd_module    (i_rd_module),
      .i_rd_counter   (i_rd_counter),
      .o_rd_valid     (o_rd_valid),
      .o_rd_data      (o_rd_data)
  );

  assign o_view = view;

  // Stop bank
  // Every link ingress files words at or after the stop time in the bank of the stop time, taken
  // against the view of the stop cycle as the sequencer does when it cuts the view. We work it out
  // once here with the view and the stop time held from the stop cycle, so the slot register keeps
  // the bank and drives the links directly, two cycles after the stop as the cut.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stop_seen_r <= 1'b0;
      cut_pipe_r  <= '0;
    end else begin
      if (i_stop) begin
        stop_seen_r <= 1'b1;
      end
      cut_pipe_r <= {cut_pipe_r[0], i_stop || stop_seen_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_stop) begin
      stop_view_r <= view;
    end
  end

  assign stop_view = i_stop ? view : stop_view_r;

  cbd_frame_slot u_stop_slot (
      .i_clk (i_clk),
      .i_time({i_stop_time, SUBTICK_W'(0)}),
      .i_view(stop_view),
      .o_slot(stop_slot)
  );

  assign o_stop_cut  = cut_pipe_r[1];
  assign o_stop_bank = stop_slot.bank;

`ifndef SYNTHESIS
  a_stop_bank_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) o_stop_cut && $past(
      o_stop_cut
  ) && $past(
      i_rst_n
  ) |-> $stable(
      o_stop_bank
  ));

  a_read_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> reading);
`endif

endmodule
