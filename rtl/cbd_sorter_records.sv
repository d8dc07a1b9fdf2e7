// Pair record queue. Pairs formed at a window close and up to four of those formed when a
// single arrives enter a queue that takes four records a cycle and sends one a cycle. Closes
// wait for room, so only pairs formed at arrival are ever lost, each counted in its own frame
// slot, and the losses leave one slot per cycle in turn.
module cbd_sorter_records
  import cbd_pkg::*;
  import cbd_sorter_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter int QUEUE_DEPTH = 16
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,

    // Pairs formed at arrival, grouped by the earlier single's slot
    input  logic                            i_arrival,
    input  logic [NUM_SLOTS-1:0][DEPTH-1:0] i_prompt_pairs,
    input  logic [NUM_SLOTS-1:0][DEPTH-1:0] i_delayed_pairs,
    input  logic [DEPTH-1:0]                i_prompt_multiple,
    input  logic [DEPTH-1:0]                i_delayed_multiple,
    input  hit_t                            i_hit,
    input  clock_t                          i_clock,

    // Window entries
    input  member_t                         i_prompt_members [DEPTH],
    input  clock_t                          i_prompt_starts [DEPTH],
    input  member_t                         i_delayed_members [DEPTH],
    input  clock_t                          i_delayed_starts [DEPTH],

    // Pairs formed at close, prompt first
    input  logic [1:0]                      i_close_valid,
    input  pair_record_t [1:0]              i_close_rec,
    input  fslot_t [1:0]                    i_close_slot,

    output logic                            o_rec_valid,
    output logic [RECORD_W-1:0]             o_rec,
    output fslot_t                          o_rec_slot,
    output record_loss_t                    o_rec_loss,
    output logic                            o_close_room,
    output logic                            o_idle
);

  localparam int LANES = 4;
  localparam int CLOSE_LANES = 2;
  localparam int SOURCES = CLOSE_LANES + LANES;
  localparam int PAIRS = 2 * DEPTH;
  localparam int RANK_W = 3;
  localparam logic [RANK_W-1:0] RANK_CAP = RANK_W'(LANES + 1);
  localparam int TOTAL_W = $clog2(PAIRS + 1);
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int QCOUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SOURCE_W = $clog2(SOURCES + 1);

  // Room kept for the records of closes already under way, three stages in each window
  localparam int CLOSE_RESERVE = 3 * CLOSE_LANES;
  localparam int ARRIVAL_LIMIT = QUEUE_DEPTH - CLOSE_RESERVE;

  typedef struct packed {
    pair_record_t record;
    fslot_t       slot;
  } queued_t;

  // Ranking
  logic                                r1_valid_r;
  logic [NUM_SLOTS-1:0][DEPTH-1:0]     r1_prompt_r;
  logic [NUM_SLOTS-1:0][DEPTH-1:0]     r1_delayed_r;
  logic [PAIRS-1:0]                    r1_multiple_r;
  hit_t                                r1_hit_r;
  clock_t                              r1_clock_r;
  logic [PAIRS-1:0]                    r1_pairs;
  logic [PAIRS-1:0][RANK_W-1:0]        r1_rank;
  logic [LANES-1:0][PAIRS-1:0]         r1_select;
  logic [NUM_SLOTS-1:0][TOTAL_W-1:0]   r1_total;

  // Records
  logic                                r2_valid_r;
  logic [LANES-1:0][PAIRS-1:0]         r2_select_r;
  logic [NUM_SLOTS-1:0][TOTAL_W-1:0]   r2_total_r;
  logic [PAIRS-1:0]                    r2_multiple_r;
  hit_t                                r2_hit_r;
  clock_t                              r2_clock_r;
  logic [LANES-1:0]                    r2_lane_valid;
  member_t [LANES-1:0]                 r2_earlier;
  clock_t [LANES-1:0]                  r2_start;
  pair_record_t [LANES-1:0]            r2_rec;
  logic [NUM_SLOTS-1:0][TOTAL_W-1:0]   r2_left;

  // Enqueue
  logic                                e_valid_r;
  logic [SOURCES-1:0]                  e_source_valid_r;
  queued_t [SOURCES-1:0]               e_source_r;
  logic [NUM_SLOTS-1:0][TOTAL_W-1:0]   e_left_r;
  logic [QCOUNT_W-1:0]                 e_closes;
  logic [QCOUNT_W-1:0]                 e_kept;
  logic [SOURCE_W-1:0]                 e_limit;
  logic [SOURCES-1:0][SOURCE_W-1:0]    e_position;
  logic [SOURCES-1:0]                  e_accept;
  logic [SOURCE_W-1:0]                 e_accepted;
  logic [NUM_SLOTS-1:0][LOST_COUNT_W-1:0] e_lost;

  // Queue and loss counts
  queued_t                             queue_r [QUEUE_DEPTH];
  logic [QPTR_W-1:0]                   wr_ptr_r;
  logic [QPTR_W-1:0]                   rd_ptr_r;
  logic [QCOUNT_W-1:0]                 count_r;
  logic                                pop;
  logic                                rec_valid_r;
  pair_record_t                        rec_r;
  fslot_t                              rec_slot_r;
  logic [NUM_SLOTS-1:0][LOST_COUNT_W-1:0] lost_r;
  logic [$clog2(NUM_SLOTS)-1:0]        turn_r;
  record_loss_t                        loss_r;

  // Ranking stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      r1_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= i_arrival;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arrival) begin
      r1_prompt_r   <= i_prompt_pairs;
      r1_delayed_r  <= i_delayed_pairs;
      r1_multiple_r <= {i_delayed_multiple, i_prompt_multiple};
      r1_hit_r      <= i_hit;
      r1_clock_r    <= i_clock;
    end
  end

  always_comb begin
    r1_pairs = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      r1_pairs[DEPTH-1:0]     = r1_pairs[DEPTH-1:0] | r1_prompt_r[slot];
      r1_pairs[PAIRS-1:DEPTH] = r1_pairs[PAIRS-1:DEPTH] | r1_delayed_r[slot];
      r1_total[slot]          = TOTAL_W'(count_ones(ONES_IN'({r1_delayed_r[slot],
                                                             r1_prompt_r[slot]})));
    end
  end

  // Running count of pairs up to each position, saturated, in log depth
  always_comb begin
    logic [PAIRS-1:0][RANK_W-1:0] level;
    for (int position = 0; position < PAIRS; position++) begin
      level[position] = RANK_W'(r1_pairs[position]);
    end
    for (int step = 1; step < PAIRS; step = step * 2) begin
      logic [PAIRS-1:0][RANK_W-1:0] next;
      for (int position = 0; position < PAIRS; position++) begin
        next[position] = level[position];
        if (position >= step) begin
          next[position] = (32'(level[position]) + 32'(level[position-step]) > 32'(RANK_CAP)) ?
                           RANK_CAP : level[position] + level[position-step];
        end
      end
      level = next;
    end
    r1_rank = level;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int position = 0; position < PAIRS; position++) begin
        r1_select[lane][position] = r1_pairs[position] && (r1_rank[position] == RANK_W'(lane + 1));
      end
    end
  end

  // Record stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      r2_select_r   <= r1_select;
      r2_total_r    <= r1_total;
      r2_multiple_r <= r1_multiple_r;
      r2_hit_r      <= r1_hit_r;
      r2_clock_r    <= r1_clock_r;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      r2_lane_valid[lane] = r2_valid_r && (|r2_select_r[lane]);
      r2_earlier[lane]    = '0;
      r2_start[lane]      = '0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (r2_select_r[lane][entry]) begin
          r2_earlier[lane] = r2_earlier[lane] | i_prompt_members[entry];
          r2_start[lane]   = r2_start[lane] | i_prompt_starts[entry];
        end
        if (r2_select_r[lane][DEPTH+entry]) begin
          r2_earlier[lane] = r2_earlier[lane] | i_delayed_members[entry];
          r2_start[lane]   = r2_start[lane] | i_delayed_starts[entry];
        end
      end

      r2_rec[lane]           = '0;
      r2_rec[lane].kind      = (|r2_select_r[lane][PAIRS-1:DEPTH]) ? REC_DELAYED : REC_PROMPT;
      r2_rec[lane].multiple  = |(r2_select_r[lane] & r2_multiple_r);
      r2_rec[lane].energy_b  = r2_hit_r.energy;
      r2_rec[lane].energy_a  = r2_earlier[lane].hit.energy;
      r2_rec[lane].module_b  = r2_hit_r.module_id;
      r2_rec[lane].module_a  = r2_earlier[lane].hit.module_id;
      r2_rec[lane].crystal_b = r2_hit_r.crystal;
      r2_rec[lane].crystal_a = r2_earlier[lane].hit.crystal;
      r2_rec[lane].offset    = window_offset(r2_clock_r, r2_start[lane]);
      r2_rec[lane].time_a    = r2_earlier[lane].timestamp;
    end

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      r2_left[slot] = r2_valid_r ? r2_total_r[slot] : '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (r2_lane_valid[lane] && r2_earlier[lane].slot == fslot_t'(slot)) begin
          r2_left[slot] = r2_left[slot] - 1'b1;
        end
      end
    end
  end

  // Enqueue stage, closes first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      e_valid_r        <= 1'b0;
      e_source_valid_r <= '0;
    end else begin
      e_valid_r        <= r2_valid_r || (|i_close_valid);
      e_source_valid_r <= {r2_lane_valid, i_close_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < CLOSE_LANES; lane++) begin
      e_source_r[lane] <= '{record: i_close_rec[lane], slot: i_close_slot[lane]};
    end
    for (int lane = 0; lane < LANES; lane++) begin
      e_source_r[CLOSE_LANES+lane] <= '{record: r2_rec[lane], slot: r2_earlier[lane].slot};
    end
    e_left_r <= r2_left;
  end

  // Closes always go in, and pairs formed at arrival take what room is left below the reserve
  assign pop      = count_r != '0;
  assign e_closes = QCOUNT_W'(e_source_valid_r[0]) + QCOUNT_W'(e_source_valid_r[1]);
  assign e_kept   = count_r - QCOUNT_W'(pop) + e_closes;

  always_comb begin
    if (32'(e_kept) >= ARRIVAL_LIMIT) begin
      e_limit = SOURCE_W'(e_closes);
    end else if (32'(e_closes) + ARRIVAL_LIMIT - 32'(e_kept) >= LANES) begin
      e_limit = SOURCE_W'(LANES);
    end else begin
      e_limit = SOURCE_W'(32'(e_closes) + ARRIVAL_LIMIT - 32'(e_kept));
    end
  end

  always_comb begin
    logic [SOURCE_W-1:0] ahead;
    ahead     = '0;
    e_accepted = '0;
    for (int source = 0; source < SOURCES; source++) begin
      e_position[source] = ahead;
      e_accept[source]   = e_source_valid_r[source] && (ahead < e_limit);
      ahead             = ahead + SOURCE_W'(e_source_valid_r[source]);
      e_accepted         = e_accepted + SOURCE_W'(e_accept[source]);
    end

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      e_lost[slot] = e_valid_r ? LOST_COUNT_W'(e_left_r[slot]) : '0;
      for (int source = 0; source < SOURCES; source++) begin
        if (e_source_valid_r[source] && !e_accept[source] &&
            e_source_r[source].slot == fslot_t'(slot)) begin
          e_lost[slot] = e_lost[slot] + 1'b1;
        end
      end
    end
  end

  // Queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      rec_valid_r <= 1'b0;
    end else begin
      wr_ptr_r    <= wr_ptr_r + QPTR_W'(e_accepted);
      rd_ptr_r    <= rd_ptr_r + QPTR_W'(pop);
      count_r     <= count_r + QCOUNT_W'(e_accepted) - QCOUNT_W'(pop);
      rec_valid_r <= pop;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (e_accept[source]) begin
        queue_r[wr_ptr_r+QPTR_W'(e_position[source])] <= e_source_r[source];
      end
    end
    if (pop) begin
      rec_r      <= queue_r[rd_ptr_r].record;
      rec_slot_r <= queue_r[rd_ptr_r].slot;
    end
  end

  // Loss counts per slot, one slot offered per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      lost_r <= '0;
      turn_r <= '0;
      loss_r <= '0;
    end else begin
      turn_r <= turn_r + 1'b1;
      loss_r <= '{valid: lost_r[turn_r] != '0, reason: LOST_BUFFER, slot: fslot_t'(turn_r),
                  count: lost_r[turn_r]};
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (slot == 32'(turn_r)) begin
          lost_r[slot] <= e_lost[slot];
        end else begin
          lost_r[slot] <= lost_r[slot] + e_lost[slot];
        end
      end
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec       = rec_r;
  assign o_rec_slot  = rec_slot_r;
  assign o_rec_loss  = loss_r;
  assign o_close_room = 32'(count_r) <= ARRIVAL_LIMIT;
  assign o_idle       = !r1_valid_r && !r2_valid_r && !e_valid_r && (count_r == '0) &&
                        (lost_r == '0);

`ifndef SYNTHESIS
  a_queue_depth_power_of_two :
  assert property (@(posedge i_clk) (QUEUE_DEPTH & (QUEUE_DEPTH - 1)) == 0);

  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      32'(count_r) <= QUEUE_DEPTH);

  a_at_most_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      32'(e_accepted) <= LANES);

  a_closes_never_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      e_accept[CLOSE_LANES-1:0] == e_source_valid_r[CLOSE_LANES-1:0]);

  // Losses leave every fourth cycle at the latest, far below the count width
  a_loss_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      32'(lost_r[turn_r]) < (1 << LOST_COUNT_W) - 4 * (PAIRS + CLOSE_LANES));
`endif

endmodule
