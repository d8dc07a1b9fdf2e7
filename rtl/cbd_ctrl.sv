// Control unit: the AXI4-Lite register slave, the register file with its shadow and active
// settings, and the start, stop and arm logic. Software writes the shadow set and arms it, the
// merge and sorter take it at APPLY_TIME, and we unlock the shadow once the sorter has passed
// the apply marker and the accountant has bound the frame settings.
module cbd_ctrl
  import cbd_pkg::*;
#(
    parameter int NUM_LINKS = 32,
    parameter int WINDOW_DEPTH = 32,
    parameter int DELAY_DEPTH = 128,
    parameter int ADDR_W = 16,
    parameter logic [FRAME_LEN_W-1:0] FRAME_LEN_MIN = 40'd450_000
) (
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite
    input  logic              i_awvalid,
    output logic              o_awready,
    input  logic [ADDR_W-1:0] i_awaddr,
    input  logic              i_wvalid,
    output logic              o_wready,
    input  logic [      31:0] i_wdata,
    input  logic [       3:0] i_wstrb,
    output logic              o_bvalid,
    input  logic              i_bready,
    output logic [       1:0] o_bresp,
    input  logic              i_arvalid,
    output logic              o_arready,
    input  logic [ADDR_W-1:0] i_araddr,
    output logic              o_rvalid,
    input  logic              i_rready,
    output logic [      31:0] o_rdata,
    output logic [       1:0] o_rresp,

    // Run
    output logic                        o_run,
    output logic                        o_start,
    output logic                        o_stopping,
    output logic                        o_stop,
    output tick_t                       o_stop_time,
    input  logic                        i_stopped,
    output logic        [NUM_LINKS-1:0] o_link_enable,
    output direct_cfg_t                 o_direct,

    // Time base
    output tick_t o_time_set,
    output logic  o_time_load,
    input  tick_t i_now,
    input  logic  i_sync_mismatch,

    // Settings and apply
    output acq_set_t                                   o_shadow_set,
    output logic        [NUM_LINKS-1:0][NUM_LINKS-1:0] o_shadow_accept,
    output logic                                       o_arm_req,
    input  logic                                       i_arm_answer,
    input  logic                                       i_arm_ok,
    output logic                                       o_armed,
    output tick_t                                      o_apply_time,
    input  logic                                       i_apply_inserted,
    input  logic                                       i_apply_done,
    input  logic                                       i_bind_done,
    input  time_t                                      i_wmark,
    // Only the frame index and the closing flag are shown
    /* verilator lint_off UNUSEDSIGNAL */
    input  frame_view_t                                i_view,
    /* verilator lint_on UNUSEDSIGNAL */

    // DMA
    output ring_cfg_t                  o_lm_cfg,
    output ring_cfg_t                  o_fr_cfg,
    input  logic      [RING_PTR_W-1:0] i_lm_wr_ptr,
    input  logic      [RING_PTR_W-1:0] i_fr_wr_ptr,
    input  logic                       i_dma_idle,
    input  logic                       i_dma_error,
    output logic                       o_dma_error_clear,

    // Status counters
    input logic [NUM_LINKS-1:0] i_malformed,
    input logic                 i_frame_written,
    input logic                 i_frame_rec_lost,

    output logic o_irq
);

  logic              rd_req;
  logic [ADDR_W-1:0] rd_addr;
  logic              rd_done;
  logic [      31:0] rd_data;
  logic              rd_error;
  logic              wr_req;
  logic [ADDR_W-1:0] wr_addr;
  logic [      31:0] wr_data;
  logic [       3:0] wr_strb;
  logic              wr_done;
  logic              wr_error;

  logic              start_req;
  logic              stop_req;
  logic              arm_req;
  logic              start_ok;
  logic              arm_allowed;
  logic              locked;
  logic              applied;

  cbd_ctrl_axil #(
      .ADDR_W(ADDR_W)
  ) u_axil (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_awvalid (i_awvalid),
      .o_awready (o_awready),
      .i_awaddr  (i_awaddr),
      .i_wvalid  (i_wvalid),
      .o_wready  (o_wready),
      .i_wdata   (i_wdata),
      .i_wstrb   (i_wstrb),
      .o_bvalid  (o_bvalid),
      .i_bready  (i_bready),
      .o_bresp   (o_bresp),
      .i_arvalid (i_arvalid),
      .o_arready (o_arready),
      .i_araddr  (i_araddr),
      .o_rvalid  (o_rvalid),
      .i_rready  (i_rready),
      .o_rdata   (o_rdata),
      .o_rresp   (o_rresp),
      .o_rd_req  (rd_req),
      .o_rd_addr (rd_addr),
      .i_rd_done (rd_done),
      .i_rd_data (rd_data),
      .i_rd_error(rd_error),
      .o_wr_req  (wr_req),
      .o_wr_addr (wr_addr),
      .o_wr_data (wr_data),
      .o_wr_strb (wr_strb),
      .i_wr_done (wr_done),
      .i_wr_error(wr_error)
  );

  cbd_ctrl_regs #(
      .NUM_LINKS   (NUM_LINKS),
      .WINDOW_DEPTH(WINDOW_DEPTH),
      .DELAY_DEPTH (DELAY_DEPTH),
      .ADDR_W      (ADDR_W)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_req         (rd_req),
      .i_rd_addr        (rd_addr),
      .o_rd_done        (rd_done),
      .o_rd_data        (rd_data),
      .o_rd_error       (rd_error),
      .i_wr_req         (wr_req),
      .i_wr_addr        (wr_addr),
      .i_wr_data        (wr_data),
      .i_wr_strb        (wr_strb),
      .o_wr_done        (wr_done),
      .o_wr_error       (wr_error),
      .o_start_req      (start_req),
      .o_stop_req       (stop_req),
      .o_arm_req        (arm_req),
      .i_start_ok       (start_ok),
      .i_arm_allowed    (arm_allowed),
      .i_arm_answer     (i_arm_answer),
      .i_arm_ok         (i_arm_ok),
      .i_run            (o_run),
      .i_start          (o_start),
      .i_stopping       (o_stopping),
      .i_stopped        (i_stopped),
      .i_locked         (locked),
      .i_applied        (applied),
      .o_shadow_set     (o_shadow_set),
      .o_shadow_accept  (o_shadow_accept),
      .o_apply_time     (o_apply_time),
      .o_link_enable    (o_link_enable),
      .o_direct         (o_direct),
      .o_time_set       (o_time_set),
      .o_time_load      (o_time_load),
      .i_now            (i_now),
      .i_wmark          (i_wmark),
      .i_frame_index    (i_view.index),
      .i_closing        (i_view.closing),
      .i_sync_mismatch  (i_sync_mismatch),
      .o_lm_cfg         (o_lm_cfg),
      .o_fr_cfg         (o_fr_cfg),
      .i_lm_wr_ptr      (i_lm_wr_ptr),
      .i_fr_wr_ptr      (i_fr_wr_ptr),
      .i_dma_idle       (i_dma_idle),
      .i_dma_error      (i_dma_error),
      .o_dma_error_clear(o_dma_error_clear),
      .i_malformed      (i_malformed),
      .i_frame_written  (i_frame_written),
      .i_frame_rec_lost (i_frame_rec_lost),
      .o_irq            (o_irq)
  );

  cbd_ctrl_modes #(
      .FRAME_LEN_MIN(FRAME_LEN_MIN)
  ) u_modes (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_now           (i_now),
      .i_shadow_set    (o_shadow_set),
      .i_start_req     (start_req),
      .i_stop_req      (stop_req),
      .i_arm_req       (arm_req),
      .o_start_ok      (start_ok),
      .o_arm_allowed   (arm_allowed),
      .o_run           (o_run),
      .o_start         (o_start),
      .o_stop          (o_stop),
      .o_stop_time     (o_stop_time),
      .o_stopping      (o_stopping),
      .i_stopped       (i_stopped),
      .o_arm_req       (o_arm_req),
      .i_arm_answer    (i_arm_answer),
      .i_arm_ok        (i_arm_ok),
      .o_armed         (o_armed),
      .o_locked        (locked),
      .i_apply_inserted(i_apply_inserted),
      .i_apply_done    (i_apply_done),
      .i_bind_done     (i_bind_done),
      .o_applied       (applied)
  );

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_quiet_in_reset :
  assert property (!i_rst_n |-> !o_awready && !o_wready && !o_arready && !o_bvalid && !o_rvalid);

  a_start_pulse :
  assert property (disable iff (!i_rst_n) o_start |=> !o_start && o_run);

  a_stop_pulse :
  assert property (disable iff (!i_rst_n) o_stop |-> !o_run && o_stopping ##1 !o_stop);

  a_armed_shadow_stable :
  assert property (disable iff (!i_rst_n) o_armed && $past(
      o_armed
  ) && $past(
      i_rst_n
  ) |-> $stable(
      o_shadow_set
  ) && $stable(
      o_shadow_accept
  ) && $stable(
      o_apply_time
  ));

  a_stop_time_held :
  assert property (disable iff (!i_rst_n) !o_stop && $past(i_rst_n) |-> $stable(o_stop_time));
`endif

endmodule
