// Sorter front stages: qualification, time gaps and the stream clock
module cbd_sorter_qual
  import cbd_pkg::*;
  import cbd_sorter_pkg::*;
#(
    parameter int NUM_LINKS = 32
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic                                i_shift,
    input  logic                                i_valid,
    input  stream_item_t                        i_item,
    input  logic [ENERGY_W-1:0]                 i_energy_low,
    input  logic [ENERGY_W-1:0]                 i_energy_high,
    input  logic                                i_pileup_reject,
    input  logic [DELAY_W-1:0]                  i_delay,
    input  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] i_accept,
    output logic                                o_valid,
    output window_item_t                        o_item,
    output logic [NUM_LINKS-1:0]                o_accept_row
);

  localparam int MODULE_W = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int LOW_W = TIME_W / 2;
  localparam int HIGH_W = TIME_W - LOW_W;

  // A 56-bit difference in two steps, the low half first with its carry
  function automatic logic [LOW_W:0] low_difference(logic [LOW_W-1:0] a, logic [LOW_W-1:0] b);
    return {1'b0, a} + {1'b0, ~b} + (LOW_W + 1)'(1);
  endfunction

  function automatic time_t full_difference(logic [HIGH_W-1:0] a, logic [HIGH_W-1:0] b,
                                            logic [LOW_W:0] low);
    return {a + ~b + HIGH_W'(low[LOW_W]), low[LOW_W-1:0]};
  endfunction

  // The merge never steps backwards, and we treat a backwards step as no gap.
  function automatic gap_t saturate(time_t difference);
    if (difference[TIME_W-1]) begin
      return '0;
    end else if (|difference[TIME_W-2:GAP_W]) begin
      return '1;
    end
    return difference[GAP_W-1:0];
  endfunction

  function automatic logic saturated(time_t difference);
    return !difference[TIME_W-1] && (|difference[TIME_W-2:GAP_W]);
  endfunction

  logic                       a_valid_r;
  stream_item_t               a_item_r;
  time_t                      a_previous_r;
  time_t                      last_wmark_r;
  logic                       have_last_r;
  time_t                      a_point;
  logic [MODULE_W-1:0]        a_module;

  logic                       b_valid_r;
  item_kind_e                 b_kind_r;
  single_t                    b_single_r;
  fslot_t                     b_slot_r;
  logic [HIGH_W-1:0]          b_point_r;
  logic [HIGH_W-1:0]          b_previous_r;
  logic [HIGH_W-1:0]          b_wmark_r;
  logic [LOW_W:0]             b_single_low_r;
  logic [LOW_W:0]             b_wmark_low_r;
  logic                       b_energy_ok_r;
  logic [NUM_LINKS-1:0]       b_row_r;
  logic [NUM_LINKS-1:0]       b_column_r;
  time_t                      b_to_single;
  time_t                      b_to_wmark;
  logic [MODULE_W-1:0]        b_module;
  logic [NUM_LINKS-1:0]       b_accept_row;

  logic                       c_valid_r;
  item_kind_e                 c_kind_r;
  member_t                    c_member_r;
  logic                       c_qualified_r;
  counter_e                   c_reject_r;
  gap_t                       c_gap_single_r;
  gap_t                       c_gap_wmark_r;
  logic                       c_sat_single_r;
  logic                       c_sat_wmark_r;
  logic [NUM_LINKS-1:0]       c_accept_row_r;
  clock_t                     clock_r;
  era_t                       era_r;
  clock_t                     c_clock_single;
  clock_t                     c_clock_wmark;
  era_t                       c_era_single;
  era_t                       c_era_wmark;

  // Stage A
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      a_valid_r   <= 1'b0;
      have_last_r <= 1'b0;
    end else if (i_shift) begin
      a_valid_r <= i_valid;
      if (i_valid) begin
        have_last_r <= 1'b1;
      end
    end
  end

  // The first item after start has no earlier watermark, so it starts the clock at its own time.
  always_ff @(posedge i_clk) begin
    if (i_shift && i_valid) begin
      a_item_r     <= i_item;
      last_wmark_r <= i_item.wmark;
      if (have_last_r) begin
        a_previous_r <= last_wmark_r;
      end else if (i_item.kind == ITEM_SINGLE) begin
        a_previous_r <= i_item.single.timestamp;
      end else begin
        a_previous_r <= i_item.wmark;
      end
    end
  end

  assign a_point  = (a_item_r.kind == ITEM_SINGLE) ? a_item_r.single.timestamp : a_previous_r;
  assign a_module = MODULE_W'(a_item_r.single.module_id);

  // Stage B
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      b_valid_r <= 1'b0;
    end else if (i_shift) begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      b_kind_r       <= a_item_r.kind;
      b_single_r     <= a_item_r.single;
      b_slot_r       <= a_item_r.slot;
      b_point_r      <= a_point[TIME_W-1:LOW_W];
      b_previous_r   <= a_previous_r[TIME_W-1:LOW_W];
      b_wmark_r      <= a_item_r.wmark[TIME_W-1:LOW_W];
      b_single_low_r <= low_difference(a_point[LOW_W-1:0], a_previous_r[LOW_W-1:0]);
      b_wmark_low_r  <= low_difference(a_item_r.wmark[LOW_W-1:0], a_point[LOW_W-1:0]);
      b_energy_ok_r  <= (a_item_r.single.energy >= i_energy_low) &&
                        (a_item_r.single.energy <= i_energy_high);
      b_row_r        <= i_accept[a_module];
      for (int link = 0; link < NUM_LINKS; link++) begin
        b_column_r[link] <= i_accept[link][a_module];
      end
    end
  end

  assign b_to_single = full_difference(b_point_r, b_previous_r, b_single_low_r);
  assign b_to_wmark  = full_difference(b_wmark_r, b_point_r, b_wmark_low_r);
  assign b_module    = MODULE_W'(b_single_r.module_id);

  // Row of the single's module in the symmetric table
  always_comb begin
    for (int link = 0; link < NUM_LINKS; link++) begin
      b_accept_row[link] = (MODULE_W'(link) < b_module) ? b_column_r[link] : b_row_r[link];
    end
  end

  // Stage C and the stream clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      c_valid_r <= 1'b0;
    end else if (i_shift) begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_shift) begin
      c_kind_r       <= b_kind_r;
      c_member_r     <= '{timestamp: b_single_r.timestamp,
                          hit: '{module_id: b_single_r.module_id, crystal: b_single_r.crystal,
                                 energy: b_single_r.energy},
                          slot: b_slot_r};
      c_qualified_r  <= (b_kind_r == ITEM_SINGLE) && b_energy_ok_r &&
                        !(i_pileup_reject && b_single_r.pileup);
      c_reject_r     <= b_energy_ok_r ? CNT_PILEUP : CNT_ENERGY;
      c_gap_single_r <= saturate(b_to_single);
      c_gap_wmark_r  <= saturate(b_to_wmark);
      c_sat_single_r <= saturated(b_to_single);
      c_sat_wmark_r  <= saturated(b_to_wmark);
      c_accept_row_r <= b_accept_row;
    end
  end

  assign c_clock_single = clock_r + CLOCK_W'(c_gap_single_r);
  assign c_clock_wmark  = c_clock_single + CLOCK_W'(c_gap_wmark_r);
  assign c_era_single   = era_r + ERA_W'(c_sat_single_r);
  assign c_era_wmark    = c_era_single + ERA_W'(c_sat_wmark_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      clock_r <= '0;
      era_r   <= '0;
    end else if (i_shift && c_valid_r) begin
      clock_r <= c_clock_wmark;
      era_r   <= c_era_wmark;
    end
  end

  always_comb begin
    o_item               = '0;
    o_item.kind          = c_kind_r;
    o_item.qualified     = c_qualified_r;
    o_item.reject        = c_reject_r;
    o_item.member        = c_member_r;
    o_item.clock_before  = clock_r;
    o_item.clock_single  = c_clock_single;
    o_item.clock_wmark   = c_clock_wmark;
    o_item.era_before    = era_r;
    o_item.era_single    = c_era_single;
    o_item.era_wmark     = c_era_wmark;
    o_item.delayed_start = c_clock_single + CLOCK_W'(i_delay);
  end

  assign o_valid      = c_valid_r;
  assign o_accept_row = c_accept_row_r;

`ifndef SYNTHESIS
  // The merge keeps every single at or after the watermark before it
  a_single_after_wmark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      b_valid_r |-> !b_to_single[TIME_W-1] && !b_to_wmark[TIME_W-1]);

  a_module_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      a_valid_r && a_item_r.kind == ITEM_SINGLE |-> 32'(a_item_r.single.module_id) < NUM_LINKS);
`endif

endmodule
