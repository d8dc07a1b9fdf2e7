// Chimbote-DAQ coincidence front end, top level
//
// Singles from NUM_LINKS detector links are time-extended and buffered per link, merged into one
// time-ordered stream behind a heartbeat watermark, and paired into prompt and delayed coincidences.
// Every single ends in one outcome counter of one frame, chosen by its own timestamp, and closed
// frames are written as records next to the list-mode pairs through one AXI4 write master.
module cbd_top
  import cbd_pkg::*;
#(
  parameter int NUM_LINKS = 32,
  parameter int WINDOW_DEPTH = 32,
  parameter int DELAY_DEPTH = 128,
  parameter int AXIL_ADDR_W = 16,
  parameter logic [FRAME_LEN_W-1:0] FRAME_LEN_MIN = 40'd450_000
) (
  input  logic                                   i_clk,
  input  logic                                   i_rst_n,

  // Detector links, AXI4-Stream
  input  logic [NUM_LINKS-1:0]                   i_link_tvalid,
  output logic [NUM_LINKS-1:0]                   o_link_tready,
  input  logic [NUM_LINKS-1:0][63:0]             i_link_tdata,

  // Time base
  input  logic                                   i_time_sync,

  // Register slave, AXI4-Lite
  input  logic                                   i_axil_awvalid,
  output logic                                   o_axil_awready,
  input  logic [AXIL_ADDR_W-1:0]                 i_axil_awaddr,
  input  logic                                   i_axil_wvalid,
  output logic                                   o_axil_wready,
  input  logic [31:0]                            i_axil_wdata,
  input  logic [3:0]                             i_axil_wstrb,
  output logic                                   o_axil_bvalid,
  input  logic                                   i_axil_bready,
  output logic [1:0]                             o_axil_bresp,
  input  logic                                   i_axil_arvalid,
  output logic                                   o_axil_arready,
  input  logic [AXIL_ADDR_W-1:0]                 i_axil_araddr,
  output logic                                   o_axil_rvalid,
  input  logic                                   i_axil_rready,
  output logic [31:0]                            o_axil_rdata,
  output logic [1:0]                             o_axil_rresp,

  // Host memory, AXI4 write master
  output logic                                   o_axi_awvalid,
  input  logic                                   i_axi_awready,
  output logic [AXI_ID_W-1:0]                    o_axi_awid,
  output logic [HOST_ADDR_W-1:0]                 o_axi_awaddr,
  output logic [7:0]                             o_axi_awlen,
  output logic [2:0]                             o_axi_awsize,
  output logic [1:0]                             o_axi_awburst,
  output logic [3:0]                             o_axi_awcache,
  output logic [2:0]                             o_axi_awprot,
  output logic                                   o_axi_wvalid,
  input  logic                                   i_axi_wready,
  output logic [AXI_DATA_W-1:0]                  o_axi_wdata,
  output logic [AXI_DATA_W/8-1:0]                o_axi_wstrb,
  output logic                                   o_axi_wlast,
  input  logic                                   i_axi_bvalid,
  output logic                                   o_axi_bready,
  input  logic [AXI_ID_W-1:0]                    i_axi_bid,
  input  logic [1:0]                             i_axi_bresp,

  output logic                                   o_irq
);

  // Control outputs
  logic                              run;
  logic                              start;
  logic                              stopping;
  logic                              stop;
  tick_t                             stop_time;
  logic [NUM_LINKS-1:0]              link_enable;
  direct_cfg_t                       direct;
  tick_t                             time_set;
  logic                              time_load;
  acq_set_t                          shadow_set;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] shadow_accept;
  logic                              arm_req;
  logic                              arm_answer;
  logic                              arm_ok;
  logic                              armed;
  tick_t                             apply_time;
  ring_cfg_t                         lm_cfg;
  ring_cfg_t                         fr_cfg;
  logic                              dma_error_clear;

  // Accountant outputs
  tick_t                             now;
  logic                              sync_mismatch;
  frame_view_t                       view;
  logic                              bind_done;
  logic                              stopped;
  logic                              stop_cut;
  logic                              stop_bank;
  logic                              frame_ready;
  frame_desc_t                       frame_desc;
  logic                              acct_rd_valid;
  logic [COUNT_W-1:0]                acct_rd_data;

  // Ingress outputs
  logic [NUM_LINKS-1:0]              item_valid;
  logic [NUM_LINKS-1:0]              item_ready;
  link_item_t [NUM_LINKS-1:0]        item;
  logic [NUM_LINKS-1:0]              silent;
  logic [NUM_LINKS-1:0]              lagging;
  lane_event_t [NUM_LINKS-1:0]       lane;
  logic [NUM_LINKS-1:0]              malformed;

  // Merge outputs
  logic                              stream_valid;
  logic                              stream_ready;
  stream_item_t                      stream;
  time_t                             wmark;
  stream_event_t                     merge_event;
  logic                              close_inserted;
  logic                              apply_inserted;

  // Sorter outputs
  stream_event_t [SORTER_EVENT_PORTS-1:0] sorter_events;
  stat_event_t [SORTER_STAT_PORTS-1:0]    sorter_stats;
  logic                              pair_valid;
  logic [RECORD_W-1:0]               pair_record;
  fslot_t                            pair_slot;
  record_loss_t                      sorter_loss;
  logic                              sorter_stall;
  logic                              marker_valid;
  item_kind_e                        marker_kind;

  // Frame statistics outputs
  logic                              stats_rd_en;
  logic                              stats_rd_global;
  logic [LINK_W-1:0]                 stats_rd_module;
  logic [3:0]                        stats_rd_counter;
  logic                              frame_done;
  logic                              frame_rec_valid;
  logic                              frame_rec_ready;
  logic [RECORD_W-1:0]               frame_rec;
  logic                              frame_rec_lost;
  logic                              frame_written;
  logic                              decay_start;
  frame_desc_t                       decay_desc;
  logic                              decay_count_valid;
  logic [COUNT_W-1:0]                decay_count;

  // Decay outputs
  logic                              decay_busy;
  logic                              factor_valid;
  decay_factor_t                     factor;
  logic                              decay_count_ready;
  logic                              corr_valid;
  logic [CORR_W-1:0]                 corr;

  // DMA outputs
  logic [RING_PTR_W-1:0]             lm_wr_ptr;
  logic [RING_PTR_W-1:0]             fr_wr_ptr;
  logic                              dma_idle;
  logic                              dma_error;
  record_loss_t                      dma_loss;
  logic                              dma_stall;

  // Apply completion
  logic                              apply_done;

  assign apply_done = marker_valid && (marker_kind == ITEM_APPLY);

  // Control
  cbd_ctrl #(
    .NUM_LINKS   (NUM_LINKS),
    .WINDOW_DEPTH(WINDOW_DEPTH),
    .DELAY_DEPTH  (DELAY_DEPTH),
    .ADDR_W       (AXIL_ADDR_W),
    .FRAME_LEN_MIN(FRAME_LEN_MIN)
  ) u_ctrl (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_awvalid        (i_axil_awvalid),
    .o_awready        (o_axil_awready),
    .i_awaddr         (i_axil_awaddr),
    .i_wvalid         (i_axil_wvalid),
    .o_wready         (o_axil_wready),
    .i_wdata          (i_axil_wdata),
    .i_wstrb          (i_axil_wstrb),
    .o_bvalid         (o_axil_bvalid),
    .i_bready         (i_axil_bready),
    .o_bresp          (o_axil_bresp),
    .i_arvalid        (i_axil_arvalid),
    .o_arready        (o_axil_arready),
    .i_araddr         (i_axil_araddr),
    .o_rvalid         (o_axil_rvalid),
    .i_rready         (i_axil_rready),
    .o_rdata          (o_axil_rdata),
    .o_rresp          (o_axil_rresp),
    .o_run            (run),
    .o_start          (start),
    .o_stopping       (stopping),
    .o_stop           (stop),
    .o_stop_time      (stop_time),
    .i_stopped        (stopped),
    .o_link_enable    (link_enable),
    .o_direct         (direct),
    .o_time_set       (time_set),
    .o_time_load      (time_load),
    .i_now            (now),
    .i_sync_mismatch  (sync_mismatch),
    .o_shadow_set     (shadow_set),
    .o_shadow_accept  (shadow_accept),
    .o_arm_req        (arm_req),
    .i_arm_answer     (arm_answer),
    .i_arm_ok         (arm_ok),
    .o_armed          (armed),
    .o_apply_time     (apply_time),
    .i_apply_inserted (apply_inserted),
    .i_apply_done     (apply_done),
    .i_bind_done      (bind_done),
    .i_wmark          (wmark),
    .i_view           (view),
    .o_lm_cfg         (lm_cfg),
    .o_fr_cfg         (fr_cfg),
    .i_lm_wr_ptr      (lm_wr_ptr),
    .i_fr_wr_ptr      (fr_wr_ptr),
    .i_dma_idle       (dma_idle),
    .i_dma_error      (dma_error),
    .o_dma_error_clear(dma_error_clear),
    .i_malformed      (malformed),
    .i_frame_written  (frame_written),
    .i_frame_rec_lost (frame_rec_lost),
    .o_irq            (o_irq)
  );

  // Accountant: time base, frame sequencer, loss and busy counters
  cbd_acct #(
    .NUM_LINKS(NUM_LINKS)
  ) u_acct (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_time_set      (time_set),
    .i_time_load     (time_load),
    .i_time_sync     (i_time_sync),
    .o_sync_mismatch (sync_mismatch),
    .o_now           (now),
    .i_start         (start),
    .i_stop          (stop),
    .i_stop_time     (stop_time),
    .o_stopped       (stopped),
    .o_stop_cut      (stop_cut),
    .o_stop_bank     (stop_bank),
    .i_shadow_set    (shadow_set),
    .i_armed         (armed),
    .i_apply_time    (apply_time),
    .o_bind_done     (bind_done),
    .i_wmark         (wmark),
    .o_view          (view),
    .i_close_inserted(close_inserted),
    .i_marker_valid  (marker_valid),
    .i_marker_kind   (marker_kind),
    .i_lane          (lane),
    .i_merge_event   (merge_event),
    .i_sorter_events (sorter_events),
    .i_sorter_stall  (sorter_stall),
    .i_sorter_loss   (sorter_loss),
    .i_dma_stall     (dma_stall),
    .i_dma_loss      (dma_loss),
    .o_frame_ready   (frame_ready),
    .o_frame_desc    (frame_desc),
    .i_rd_en         (stats_rd_en),
    .i_rd_global     (stats_rd_global),
    .i_rd_module     (stats_rd_module),
    .i_rd_counter    (stats_rd_counter),
    .o_rd_valid      (acct_rd_valid),
    .o_rd_data       (acct_rd_data),
    .i_frame_done    (frame_done)
  );

  // Link ingress, one per module
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link
    cbd_link_ingress #(
      .LINK_ID(link)
    ) u_ingress (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tvalid        (i_link_tvalid[link]),
      .o_tready        (o_link_tready[link]),
      .i_tdata         (i_link_tdata[link]),
      .i_run           (run),
      .i_start         (start),
      .i_stop          (stop),
      .i_stop_time     (stop_time),
      .i_stop_cut      (stop_cut),
      .i_stop_bank     (stop_bank),
      .i_enable        (link_enable[link]),
      .i_now           (now),
      .i_silent_timeout(direct.silent_timeout),
      .i_lateness      (direct.lateness),
      .i_view          (view),
      .o_item_valid    (item_valid[link]),
      .i_item_ready    (item_ready[link]),
      .o_item          (item[link]),
      .o_silent        (silent[link]),
      .o_lagging       (lagging[link]),
      .o_lane          (lane[link]),
      .o_malformed     (malformed[link])
    );
  end

  // Watermark merge
  cbd_merge #(
    .NUM_LINKS(NUM_LINKS)
  ) u_merge (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_start         (start),
    .i_frame_start   (shadow_set.frame_start),
    .i_item_valid    (item_valid),
    .o_item_ready    (item_ready),
    .i_item          (item),
    .i_silent        (silent | lagging),
    .i_now           (now),
    .i_lateness      (direct.lateness),
    .i_stopping      (stopping),
    .i_stop_time     (stop_time),
    .i_view          (view),
    .i_armed         (armed),
    .i_apply_time    (apply_time),
    .i_arm_req       (arm_req),
    .o_arm_answer    (arm_answer),
    .o_arm_ok        (arm_ok),
    .o_apply_inserted(apply_inserted),
    .o_close_inserted(close_inserted),
    .o_out_valid     (stream_valid),
    .i_out_ready     (stream_ready),
    .o_out           (stream),
    .o_wmark         (wmark),
    .o_event         (merge_event)
  );

  // Coincidence sorter
  cbd_sorter #(
    .NUM_LINKS   (NUM_LINKS),
    .WINDOW_DEPTH(WINDOW_DEPTH),
    .DELAY_DEPTH (DELAY_DEPTH)
  ) u_sorter (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_start         (start),
    .i_shadow_set    (shadow_set),
    .i_shadow_accept (shadow_accept),
    .i_in_valid      (stream_valid),
    .o_in_ready      (stream_ready),
    .i_in            (stream),
    .o_events        (sorter_events),
    .o_stats         (sorter_stats),
    .o_rec_valid     (pair_valid),
    .o_rec           (pair_record),
    .o_rec_slot      (pair_slot),
    .o_rec_loss      (sorter_loss),
    .o_stall         (sorter_stall),
    .o_marker_valid  (marker_valid),
    .o_marker_kind   (marker_kind)
  );

  // Frame statistics and frame record builder
  cbd_frame_stats #(
    .NUM_LINKS(NUM_LINKS)
  ) u_stats (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_start            (start),
    .i_stats            (sorter_stats),
    .i_frame_ready      (frame_ready),
    .i_frame_desc       (frame_desc),
    .o_rd_en            (stats_rd_en),
    .o_rd_global        (stats_rd_global),
    .o_rd_module        (stats_rd_module),
    .o_rd_counter       (stats_rd_counter),
    .i_rd_valid         (acct_rd_valid),
    .i_rd_data          (acct_rd_data),
    .o_decay_start      (decay_start),
    .o_decay_desc       (decay_desc),
    .i_factor_valid     (factor_valid),
    .i_factor           (factor),
    .o_count_valid      (decay_count_valid),
    .i_count_ready      (decay_count_ready),
    .o_count            (decay_count),
    .i_corr_valid       (corr_valid),
    .i_corr             (corr),
    .o_rec_valid        (frame_rec_valid),
    .i_rec_ready        (frame_rec_ready),
    .o_rec              (frame_rec),
    .o_rec_lost         (frame_rec_lost),
    .o_frame_written    (frame_written),
    .o_frame_done       (frame_done)
  );

  // Decay corrector
  cbd_decay u_decay (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_start       (decay_start),
    .i_desc        (decay_desc),
    .o_busy        (decay_busy),
    .o_factor_valid(factor_valid),
    .o_factor      (factor),
    .i_count_valid (decay_count_valid),
    .o_count_ready (decay_count_ready),
    .i_count       (decay_count),
    .o_corr_valid  (corr_valid),
    .o_corr        (corr)
  );

  // Output DMA
  cbd_dma u_dma (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_lm_cfg       (lm_cfg),
    .i_fr_cfg       (fr_cfg),
    .i_flush_timeout(direct.flush_timeout),
    .o_lm_wr_ptr    (lm_wr_ptr),
    .o_fr_wr_ptr    (fr_wr_ptr),
    .o_idle         (dma_idle),
    .o_error        (dma_error),
    .i_error_clear  (dma_error_clear),
    .i_view         (view),
    .i_lm_valid     (pair_valid),
    .i_lm_record    (pair_record),
    .i_lm_slot      (pair_slot),
    .i_fr_valid     (frame_rec_valid),
    .o_fr_ready     (frame_rec_ready),
    .i_fr_record    (frame_rec),
    .o_loss         (dma_loss),
    .o_stall        (dma_stall),
    .o_awvalid      (o_axi_awvalid),
    .i_awready      (i_axi_awready),
    .o_awid         (o_axi_awid),
    .o_awaddr       (o_axi_awaddr),
    .o_awlen        (o_axi_awlen),
    .o_awsize       (o_axi_awsize),
    .o_awburst      (o_axi_awburst),
    .o_awcache      (o_axi_awcache),
    .o_awprot       (o_axi_awprot),
    .o_wvalid       (o_axi_wvalid),
    .i_wready       (i_axi_wready),
    .o_wdata        (o_axi_wdata),
    .o_wstrb        (o_axi_wstrb),
    .o_wlast        (o_axi_wlast),
    .i_bvalid       (i_axi_bvalid),
    .o_bready       (o_axi_bready),
    .i_bid          (i_axi_bid),
    .i_bresp        (i_axi_bresp)
  );

`ifndef SYNTHESIS
  // Record layouts fill exactly one beat
  initial begin
    assert ($bits(pair_record_t) == RECORD_W);
    assert ($bits(frame_header_t) == RECORD_W);
    assert ($bits(frame_times_t) == RECORD_W);
    assert ($bits(counter_record_t) == RECORD_W);
    assert ($bits(frame_trailer_t) == RECORD_W);
    assert (NUM_LINKS <= MAX_LINKS && (NUM_LINKS & (NUM_LINKS - 1)) == 0);
  end

  // No transfer accepted in reset
  property p_quiet_in_reset;
    @(posedge i_clk) !i_rst_n |-> (o_link_tready == '0) && !o_axil_awready && !o_axil_arready
      && !o_axil_wready && !o_axil_bvalid && !o_axil_rvalid && !o_axi_awvalid && !o_axi_wvalid
      && !o_axi_bready;
  endproperty
  a_quiet_in_reset : assert property (p_quiet_in_reset);

  // One frame at a time through the decay corrector
  a_decay_idle_at_close : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frame_ready |-> !decay_busy);
`endif

endmodule
