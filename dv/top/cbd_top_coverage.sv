// Functional coverage of the top-level tests
// verilator lint_off UNUSEDSIGNAL
// verilator lint_off VARHIDDEN
module cbd_top_coverage
  import cbd_pkg::*;
#(
  parameter int NUM_LINKS = 32
) (
  input logic          i_clk,
  input logic          i_rst_n,
  input lane_event_t   i_lane[NUM_LINKS],
  input stream_event_t i_merge,
  input stream_event_t i_sorter[SORTER_EVENT_PORTS],
  input logic          i_awvalid,
  input logic          i_awready,
  input logic          i_wvalid,
  input logic          i_wready,
  input logic          i_bvalid,
  input logic          i_bready,
  input logic [1:0]    i_bresp,
  input logic [2:0]    i_outstanding
);

  typedef enum logic [1:0] {
    OFFSET_LOW,
    OFFSET_INSIDE,
    OFFSET_HIGH
  } offset_class_e;

  // Outcome and skip events by module
  covergroup cg_outcome with function sample(counter_e counter, logic [2:0] module_low,
                                             logic range);
    cp_counter: coverpoint counter {
      bins outcome[] = {[CNT_OVERFLOW:CNT_DELAY_SKIP]};
    }
    cp_module: coverpoint module_low;
    cp_range: coverpoint range;
    x_counter_module: cross cp_counter, cp_module;
  endgroup

  // Pair records under each policy, and window edges
  covergroup cg_pair with function sample(logic delayed, logic multiple, policy_e policy,
                                          offset_class_e offset);
    cp_delayed: coverpoint delayed;
    cp_multiple: coverpoint multiple;
    cp_policy: coverpoint policy {
      bins discard = {POLICY_DISCARD};
      bins all = {POLICY_ALL};
      bins highest = {POLICY_HIGHEST};
    }
    cp_offset: coverpoint offset;
    x_policy: cross cp_delayed, cp_multiple, cp_policy;
    x_edge: cross cp_delayed, cp_offset;
  endgroup

  // Apply and close markers, as the host sees them
  covergroup cg_marker with function sample(logic arm, logic refused, logic truncated,
                                            logic lost);
    cp_arm: coverpoint arm;
    cp_refused: coverpoint refused;
    cp_truncated: coverpoint truncated;
    cp_lost: coverpoint lost;
    x_arm: cross cp_arm, cp_refused;
    x_close: cross cp_truncated, cp_lost;
  endgroup

  // Host memory stalls and errors against bursts in flight
  covergroup cg_axi with function sample(logic aw_stall, logic w_stall, logic error_response,
                                         logic [2:0] outstanding);
    cp_aw_stall: coverpoint aw_stall;
    cp_w_stall: coverpoint w_stall;
    cp_error: coverpoint error_response;
    cp_outstanding: coverpoint outstanding {
      bins count[] = {[0:4]};
    }
    x_aw_stall: cross cp_aw_stall, cp_outstanding;
    x_w_stall: cross cp_w_stall, cp_outstanding;
    x_error: cross cp_error, cp_outstanding;
  endgroup

  cg_outcome outcome_cov = new;
  cg_pair    pair_cov = new;
  cg_marker  marker_cov = new;
  cg_axi     axi_cov = new;

  function automatic void sample_event(stream_event_t event_port);
    if (event_port.valid) begin
      outcome_cov.sample(event_port.counter, event_port.module_id[2:0], event_port.slot.range);
    end
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (i_lane[link].drop_valid) begin
          outcome_cov.sample(i_lane[link].drop_outcome, 3'(link), i_lane[link].drop_slot.range);
        end
      end
      sample_event(i_merge);
      for (int port = 0; port < SORTER_EVENT_PORTS; port++) sample_event(i_sorter[port]);

      if (i_awvalid || i_wvalid || i_bvalid) begin
        axi_cov.sample(i_awvalid && !i_awready, i_wvalid && !i_wready,
                       i_bvalid && i_bready && i_bresp != 2'b00, i_outstanding);
      end
    end
  end

  // Called for every list-mode record the host found, with the settings last written
  function automatic void sample_pair(pair_record_t record, logic [WINDOW_W-1:0] window,
                                      policy_e policy);
    offset_class_e offset;
    if (record.offset == '0) offset = OFFSET_LOW;
    else if (record.offset == window) offset = OFFSET_HIGH;
    else offset = OFFSET_INSIDE;
    pair_cov.sample(record.kind == REC_DELAYED, record.multiple, policy, offset);
  endfunction

  function automatic void sample_arm(logic refused);
    marker_cov.sample(1'b1, refused, 1'b0, 1'b0);
  endfunction

  function automatic void sample_close(frame_header_t header);
    marker_cov.sample(1'b0, 1'b0, header.truncated, header.lost_records != '0);
  endfunction

endmodule
