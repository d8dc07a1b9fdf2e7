// Statistics ports of the sorter. Port 0 counts qualified singles, ports 1 and 2 carry the
// prompt closes (opener's pairs, multiple windows), port 4 the delayed closes, and ports 3 and 5
// carry either the partner of a pair formed at close or, under all pairs, the arriving single's
// share of the pairs it formed, one frame slot per cycle.
module cbd_sorter_stats
  import cbd_pkg::*;
  import cbd_sorter_pkg::*;
#(
    parameter int DEPTH = 32
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_start,

    input  logic                                          i_single,
    input  logic [LINK_W-1:0]                             i_module,
    input  fslot_t                                        i_slot,

    // Arriving single's pairs whose earlier single sits in another module, by slot
    input  logic                                          i_shares,
    input  logic [NUM_SLOTS-1:0][DEPTH-1:0]               i_prompt_shares,
    input  logic [NUM_SLOTS-1:0][DEPTH-1:0]               i_delayed_shares,

    input  stat_event_t                                   i_prompt_flush,
    input  stat_event_t                                   i_prompt_multiple,
    input  stat_event_t                                   i_prompt_partner,
    input  stat_event_t                                   i_delayed_flush,
    input  stat_event_t                                   i_delayed_partner,

    output stat_event_t [SORTER_STAT_PORTS-1:0]           o_stats,
    output logic                                          o_busy,
    output logic                                          o_idle
);

  localparam int PORT_SINGLES = 0;
  localparam int PORT_PROMPT_FLUSH = 1;
  localparam int PORT_PROMPT_MULTIPLE = 2;
  localparam int PORT_PROMPT_SHARE = 3;
  localparam int PORT_DELAYED_FLUSH = 4;
  localparam int PORT_DELAYED_SHARE = 5;
  localparam int KINDS = 2;
  localparam int PROMPT = 0;
  localparam int DELAYED = 1;

  logic [KINDS-1:0][NUM_SLOTS-1:0][DEPTH-1:0] shares_r;
  logic [LINK_W-1:0]                          share_module_r;
  logic [KINDS-1:0][NUM_SLOTS-1:0]            pending;
  logic [KINDS-1:0]                           partner_busy;
  logic [KINDS-1:0]                           send;
  logic [KINDS-1:0][$clog2(NUM_SLOTS)-1:0]    send_slot;
  logic [KINDS-1:0][STAT_COUNT_W-1:0]         share_count;
  stat_event_t [KINDS-1:0]                    share_event;
  logic [KINDS-1:0]                           held_over;
  stat_event_t [SORTER_STAT_PORTS-1:0]        stats_r;

  assign partner_busy[PROMPT]  = i_prompt_partner.valid;
  assign partner_busy[DELAYED] = i_delayed_partner.valid;

  // Lowest pending slot goes out when the partner port is free
  always_comb begin
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        pending[kind][slot] = |shares_r[kind][slot];
      end
      send_slot[kind] = '0;
      for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
        if (pending[kind][slot]) begin
          send_slot[kind] = slot[$clog2(NUM_SLOTS)-1:0];
        end
      end
      send[kind] = (|pending[kind]) && !partner_busy[kind];

      share_count[kind] = STAT_COUNT_W'(count_ones(ONES_IN'(shares_r[kind][send_slot[kind]])));
      share_event[kind] = make_stat(send[kind], (kind == PROMPT) ? STAT_PROMPTS : STAT_DELAYEDS,
                                    share_module_r, fslot_t'(send_slot[kind]), share_count[kind]);

      held_over[kind] = (count_ones(ONES_IN'(pending[kind])) > 1) ||
                        ((|pending[kind]) && partner_busy[kind]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      shares_r <= '0;
    end else if (i_shares) begin
      shares_r <= {i_delayed_shares, i_prompt_shares};
    end else begin
      for (int kind = 0; kind < KINDS; kind++) begin
        if (send[kind]) begin
          shares_r[kind][send_slot[kind]] <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_shares) begin
      share_module_r <= i_module;
    end
  end

  // Output registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      stats_r <= '0;
    end else begin
      stats_r[PORT_SINGLES] <= make_stat(i_single, STAT_SINGLES, i_module, i_slot,
                                         STAT_COUNT_W'(1));
      stats_r[PORT_PROMPT_FLUSH]    <= i_prompt_flush;
      stats_r[PORT_PROMPT_MULTIPLE] <= i_prompt_multiple;
      stats_r[PORT_PROMPT_SHARE]    <= i_prompt_partner.valid ? i_prompt_partner :
                                                                share_event[PROMPT];
      stats_r[PORT_DELAYED_FLUSH]   <= i_delayed_flush;
      stats_r[PORT_DELAYED_SHARE]   <= i_delayed_partner.valid ? i_delayed_partner :
                                                                 share_event[DELAYED];
    end
  end

  assign o_stats = stats_r;
  assign o_busy  = |held_over;
  assign o_idle  = !(|pending);

`ifndef SYNTHESIS
  // New shares arrive only once the old ones have left this cycle
  a_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) i_shares |-> !o_busy);
`endif

endmodule
