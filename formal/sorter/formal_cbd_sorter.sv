// Formal harness of the coincidence sorter: no pair is counted as both prompt and delayed
module formal_cbd_sorter
  import cbd_pkg::*;
  import cbd_sorter_pkg::*;
#(
    parameter int NUM_LINKS = 4,
    parameter int GAP_BITS = 4,
    parameter int LEVEL_BITS = 2,
    parameter int TAG_W = 3
) (
    input logic                                   i_clk,
    input logic                                   i_restart,
    input logic                                   i_offer,
    input item_kind_e                             i_kind,
    input logic [GAP_BITS-1:0]                    i_gap_single,
    input logic [GAP_BITS-1:0]                    i_gap_wmark,
    input logic [$clog2(NUM_LINKS)-1:0]           i_module,
    input logic [LEVEL_BITS-1:0]                  i_energy,
    input logic                                   i_pileup,
    input fslot_t                                 i_slot,
    input logic                                   i_new_settings,
    input logic [2:0]                             i_window,
    input logic [2:0]                             i_delay_extra,
    input logic [1:0]                             i_policy,
    input logic [LEVEL_BITS-1:0]                  i_energy_low,
    input logic [LEVEL_BITS-1:0]                  i_energy_high,
    input logic                                   i_pileup_reject,
    input logic [NUM_LINKS-1:0][NUM_LINKS-1:0]    i_accept,
    input logic [GAP_BITS-1:0]                    i_origin,
    input logic [TAG_W-1:0]                       i_tag_a,
    input logic [TAG_W-1:0]                       i_tag_b
);

  localparam int WINDOW_DEPTH = 4;
  localparam int DELAY_DEPTH = 8;
  localparam logic [CRYSTAL_W-1:0] CRYSTAL_A = CRYSTAL_W'(1);
  localparam logic [CRYSTAL_W-1:0] CRYSTAL_B = CRYSTAL_W'(2);
  localparam time_t BEFORE_WRAP = TIME_W'(64'hFF_FFFF_FFFF_FFC0);

  // Every input is free in every cycle. The stream is built from them so that it is always
  // legal: sorted singles, watermarks that never fall, and a DELAY above the WINDOW. Times start
  // a little before the 56-bit wrap and energies take a few levels across the whole range, to
  // keep the problem small. The start time and the two tagged singles are taken in the reset
  // cycle and kept until a restart.
  function automatic logic [ENERGY_W-1:0] level(logic [LEVEL_BITS-1:0] value);
    return {value, (ENERGY_W - LEVEL_BITS)'(0)};
  endfunction

  time_t            origin_r;
  logic [TAG_W-1:0] tag_a_r;
  logic [TAG_W-1:0] tag_b_r;

  // Reset in the first cycle, start in the second. The step counter itself has only its
  // initial value, since it makes the reset.
  /* verilator lint_off PROCASSINIT */
  logic [1:0] step_r = '0;
  /* verilator lint_on PROCASSINIT */
  logic       rst_n;
  logic       start;
  logic       run;

  // A restart only repeats a shorter trace, and an idle input cycle does little that a
  // watermark item without a gap does not, so the proof does without both.
  logic restart;
  logic offer;

`ifdef FORMAL
  assign restart = 1'b0;
  assign offer   = 1'b1;
`else
  assign restart = i_restart;
  assign offer   = i_offer;
`endif

  always @(posedge i_clk) begin
    if (restart) begin
      step_r <= 2'd0;
    end else if (step_r != 2'd3) begin
      step_r <= step_r + 1'b1;
    end
    if (step_r == 2'd0) begin
      origin_r <= BEFORE_WRAP + TIME_W'(i_origin);
      tag_a_r  <= i_tag_a;
      tag_b_r  <= i_tag_b;
    end
  end

  assign rst_n = step_r != 2'd0;
  assign start = step_r == 2'd1;
  assign run   = step_r == 2'd3;

  // Settings, held while an apply marker is inside the sorter
  acq_set_t                            shadow_r;
  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] accept_r;
  logic                                apply_inside_r;
  logic                                marker_valid;
  item_kind_e                          marker_kind;

  always @(posedge i_clk) begin
    if (step_r == 2'd0 || (!apply_inside_r && i_new_settings)) begin
      shadow_r               <= '0;
      shadow_r.energy_low    <= level(i_energy_low);
      shadow_r.energy_high   <= level(i_energy_high);
      shadow_r.pileup_reject <= i_pileup_reject;
      shadow_r.window        <= WINDOW_W'(i_window);
      shadow_r.delay         <= DELAY_W'(i_window) + DELAY_W'(i_delay_extra) + 1'b1;
      shadow_r.policy        <= (i_policy == 2'd3) ? POLICY_DISCARD : policy_e'(i_policy);
      accept_r               <= i_accept;
    end
  end

  // Stream: the item on offer stays put until taken
  logic         in_valid_r;
  logic         in_ready;
  stream_item_t in_item_r;
  time_t        last_wmark_r;
  time_t        single_time;
  logic [TAG_W:0] singles_r;
  logic         take_next;

  assign take_next   = !in_valid_r || in_ready;
  assign single_time = last_wmark_r + TIME_W'(i_gap_single);

  always @(posedge i_clk) begin
    if (!rst_n || start) begin
      in_valid_r     <= 1'b0;
      apply_inside_r <= 1'b0;
      last_wmark_r   <= origin_r;
      singles_r      <= '0;
    end else begin
      if (take_next) begin
        in_valid_r <= run && offer && !apply_inside_r;
        if (run && offer && !apply_inside_r) begin
          in_item_r      <= '0;
          in_item_r.kind <= i_kind;
          in_item_r.slot <= i_slot;
          if (i_kind == ITEM_SINGLE) begin
            in_item_r.single <= '{timestamp: single_time, module_id: LINK_W'(i_module),
                                  crystal: (singles_r == {1'b0, tag_a_r}) ? CRYSTAL_A :
                                           (singles_r == {1'b0, tag_b_r}) ? CRYSTAL_B : '0,
                                  energy: level(i_energy), pileup: i_pileup};
            in_item_r.wmark  <= single_time + TIME_W'(i_gap_wmark);
            last_wmark_r     <= single_time + TIME_W'(i_gap_wmark);
            if (singles_r != '1) singles_r <= singles_r + 1'b1;
          end else if (i_kind == ITEM_WMARK) begin
            in_item_r.wmark <= last_wmark_r + TIME_W'(i_gap_wmark);
            last_wmark_r    <= last_wmark_r + TIME_W'(i_gap_wmark);
          end else begin
            in_item_r.wmark <= last_wmark_r;
          end
          if (i_kind == ITEM_APPLY) begin
            apply_inside_r <= 1'b1;
          end
        end
      end
      if (marker_valid && marker_kind == ITEM_APPLY) begin
        apply_inside_r <= 1'b0;
      end
    end
  end

  // Outputs the property does not look at stay open
  /* verilator lint_off PINCONNECTEMPTY */
  cbd_sorter #(
      .NUM_LINKS   (NUM_LINKS),
      .WINDOW_DEPTH(WINDOW_DEPTH),
      .DELAY_DEPTH (DELAY_DEPTH)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_start        (start),
      .i_shadow_set   (shadow_r),
      .i_shadow_accept(accept_r),
      .i_in_valid     (in_valid_r),
      .o_in_ready     (in_ready),
      .i_in           (in_item_r),
      .o_events       (),
      .o_stats        (),
      .o_rec_valid    (),
      .o_rec          (),
      .o_rec_slot     (),
      .o_rec_loss     (),
      .o_stall        (),
      .o_marker_valid (marker_valid),
      .o_marker_kind  (marker_kind)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Pairs of the two tagged singles as they are counted: when the later one arrives under all
  // pairs, or when the earlier one's window closes under the other policies
  logic [WINDOW_DEPTH-1:0] prompt_holds_a;
  logic [WINDOW_DEPTH-1:0] delayed_holds_a;
  logic                    joins_b;
  logic                    prompt_now;
  logic                    delayed_now;
  logic                    prompt_seen_r;
  logic                    delayed_seen_r;

  always_comb begin
    for (int entry = 0; entry < WINDOW_DEPTH; entry++) begin
      prompt_holds_a[entry]  = u_dut.u_prompt.present[entry].hit.crystal == CRYSTAL_A;
      delayed_holds_a[entry] = u_dut.u_delayed.present[entry].hit.crystal == CRYSTAL_A;
    end
  end

  assign joins_b     = u_dut.final_join && (u_dut.w_item_r.member.hit.crystal == CRYSTAL_B);
  assign prompt_now  = (joins_b && (|(u_dut.p_pairs & prompt_holds_a))) ||
                       (u_dut.p_rec_valid && u_dut.p_rec.crystal_a == CRYSTAL_A &&
                        u_dut.p_rec.crystal_b == CRYSTAL_B);
  assign delayed_now = (joins_b && (|(u_dut.d_pairs & delayed_holds_a))) ||
                       (u_dut.d_rec_valid && u_dut.d_rec.crystal_a == CRYSTAL_A &&
                        u_dut.d_rec.crystal_b == CRYSTAL_B);

  always @(posedge i_clk) begin
    if (!rst_n || start) begin
      prompt_seen_r  <= 1'b0;
      delayed_seen_r <= 1'b0;
    end else begin
      prompt_seen_r  <= prompt_seen_r || prompt_now;
      delayed_seen_r <= delayed_seen_r || delayed_now;
    end
  end

`ifdef FORMAL
  always @(posedge i_clk) begin
    if (run) begin
      assume (tag_a_r < tag_b_r);
      assert (!((prompt_seen_r || prompt_now) && (delayed_seen_r || delayed_now)));
    end
  end

  // Both kinds of pair of the tagged singles are reachable, one trace each
  always @(posedge i_clk) begin
    if (run) begin
      cover (prompt_now);
      cover (delayed_now);
    end
  end
`else
  a_not_prompt_and_delayed :
  assert property (@(posedge i_clk) disable iff (!run)
      !((prompt_seen_r || prompt_now) && (delayed_seen_r || delayed_now)));
`endif

endmodule
