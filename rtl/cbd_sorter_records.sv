// Pair record queue. An arrival's pairs enter as one entry holding the window entry flags and the
// later single, and a close record enters as an entry of its own. The queue sends one pair a cycle,
// reading the earlier single from its window entry, or from the partner store once that entry has
// closed. Counts per window entry tell the two apart, and a level count of the pairs held decides at
// once whether an arrival is kept or lost whole.
module cbd_sorter_records
  import cbd_pkg::*;
  import cbd_sorter_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter int QUEUE_DEPTH = 64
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

    // Window entries leaving, prompt first
    input  logic [1:0]                      i_free_valid,
    input  logic [1:0][$clog2(DEPTH)-1:0]   i_free_index,
    input  member_t [1:0]                   i_free_member,
    input  clock_t [1:0]                    i_free_start,

    // Pairs formed at close, prompt first
    input  logic [1:0]                      i_close_valid,
    input  pair_record_t [1:0]              i_close_rec,
    input  fslot_t [1:0]                    i_close_slot,

    output logic                            o_rec_valid,
    output logic [RECORD_W-1:0]             o_rec,
    output fslot_t                          o_rec_slot,
    output record_loss_t                    o_rec_loss,
    output logic                            o_close_room,
    output logic [DEPTH-1:0]                o_prompt_keep,
    output logic [DEPTH-1:0]                o_delayed_keep,
    output logic                            o_idle
);

  localparam int CLOSE_LANES = 2;
  localparam int SOURCES = CLOSE_LANES + 1;
  localparam int PAIRS = 2 * DEPTH;
  localparam int PAIR_INDEX_W = $clog2(PAIRS);
  localparam int ENTRY_W = $clog2(DEPTH);
  localparam int PAIR_COUNT_W = $clog2(PAIRS + 1);
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int BANKS = 4;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_DEPTH = QUEUE_DEPTH / BANKS;
  localparam int LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SOURCE_W = $clog2(SOURCES + 1);
  localparam int PAYLOAD_W = (RECORD_W > 2 * PAIRS) ? RECORD_W : 2 * PAIRS;

  // Room for close records on their way in. A record enters two cycles after its close issues,
  // and the level lags a cycle, so up to three per window are not yet counted.
  localparam int CLOSE_RESERVE = 3 * CLOSE_LANES;
  localparam int ARRIVAL_LIMIT = QUEUE_DEPTH - CLOSE_RESERVE;

  // A close record, or an arrival with {multiple, pairs} in the payload
  typedef struct packed {
    logic                 closed;
    logic [PAYLOAD_W-1:0] payload;
    hit_t                 hit;
    clock_t               clock;
    fslot_t               slot;
    logic [PAIR_COUNT_W-1:0]   count;
  } entry_t;

  // Pair counts
  logic                                r1_valid_r;
  logic [NUM_SLOTS-1:0][DEPTH-1:0]     r1_prompt_r;
  logic [NUM_SLOTS-1:0][DEPTH-1:0]     r1_delayed_r;
  logic [PAIRS-1:0]                    r1_multiple_r;
  hit_t                                r1_hit_r;
  clock_t                              r1_clock_r;
  logic [PAIRS-1:0]                    r1_pairs;
  logic [NUM_SLOTS-1:0][PAIR_COUNT_W-1:0]   r1_total;
  logic [PAIR_COUNT_W-1:0]                  r1_count;

  // Admission
  logic                                r2_valid_r;
  logic [PAIRS-1:0]                    r2_pairs_r;
  logic [PAIRS-1:0]                    r2_multiple_r;
  hit_t                                r2_hit_r;
  clock_t                              r2_clock_r;
  logic [NUM_SLOTS-1:0][PAIR_COUNT_W-1:0]   r2_total_r;
  logic [PAIR_COUNT_W-1:0]                  r2_count_r;
  logic [LEVEL_W-1:0]                  held;
  logic                                admit;
  logic [NUM_SLOTS-1:0][LOST_COUNT_W-1:0] lost_now;

  // Queue
  entry_t [BANKS-1:0]                  bank_head;
  logic [QUEUE_DEPTH-1:0]              used_r;
  logic [QPTR_W-1:0]                   wr_ptr_r;
  logic [QPTR_W-1:0]                   rd_ptr_r;
  logic [LEVEL_W-1:0]                  level_r;
  logic [SOURCES-1:0]                  push;
  entry_t [SOURCES-1:0]                push_entry;
  logic [SOURCES-1:0][QPTR_W-1:0]      push_ptr;
  logic [SOURCE_W-1:0]                 pushes;

  // Queued pairs per window entry, and the partner store
  logic [LEVEL_W-1:0]                  live_count_r [PAIRS];
  logic [LEVEL_W-1:0]                  moved_count_r [PAIRS];
  logic [PAIRS-1:0]                    live_held;
  logic [PAIRS-1:0]                    moved_held;
  logic [PAIRS-1:0]                    in_flight;
  logic [PAIRS-1:0]                    take_live;
  logic [PAIRS-1:0]                    take_moved;
  logic [PAIRS-1:0]                    freed;
  logic [PAIRS-1:0]                    moving;
  logic [PAIRS-1:0][LEVEL_W-1:0]       live_next;
  member_t                             prompt_partner_r [DEPTH];
  clock_t                              prompt_start_r [DEPTH];
  member_t                             delayed_partner_r [DEPTH];
  clock_t                              delayed_start_r [DEPTH];

  // Head
  logic                                drain;
  entry_t                              head;
  logic [PAIRS-1:0]                    head_pairs;
  logic [PAIRS-1:0]                    head_multiple;
  logic [PAIRS-1:0]                    remaining;
  logic [PAIRS-1:0]                    below;
  logic [PAIRS-1:0]                    lowest;
  logic [PAIR_INDEX_W-1:0]             lowest_index;
  logic                                last;
  logic                                arrival_pair;
  logic [PAIRS-1:0]                    done_r;
  logic [PAIR_COUNT_W-1:0]                  taken_r;

  // Read of the earlier single, then the record
  logic                                s1_valid_r;
  logic                                s1_closed_r;
  logic                                s1_moved_r;
  pair_record_t                        s1_rec_r;
  fslot_t                              s1_slot_r;
  logic [PAIR_INDEX_W-1:0]             s1_index_r;
  logic                                s1_multiple_r;
  hit_t                                s1_hit_r;
  clock_t                              s1_clock_r;
  logic                                s1_delayed;
  logic [ENTRY_W-1:0]                  s1_entry;
  member_t                             s1_earlier;
  clock_t                              s1_start;
  pair_record_t                        s1_rec;
  fslot_t                              s1_slot;

  logic                                rec_valid_r;
  pair_record_t                        rec_r;
  fslot_t                              rec_slot_r;
  logic [NUM_SLOTS-1:0][LOST_COUNT_W-1:0] lost_r;
  logic [$clog2(NUM_SLOTS)-1:0]        turn_r;
  record_loss_t                        loss_r;

  // Count stage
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
      r1_total[slot]          = PAIR_COUNT_W'(count_ones(ONES_IN'({r1_delayed_r[slot],
                                                             r1_prompt_r[slot]})));
    end
    r1_count = PAIR_COUNT_W'(count_ones(ONES_IN'(r1_pairs)));
  end

  // Admission stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      r2_valid_r <= 1'b0;
    end else begin
      r2_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      r2_pairs_r    <= r1_pairs;
      r2_multiple_r <= r1_multiple_r;
      r2_hit_r      <= r1_hit_r;
      r2_clock_r    <= r1_clock_r;
      r2_total_r    <= r1_total;
      r2_count_r    <= r1_count;
    end
  end

  // One pair leaves whenever any is held, and close records count before the arrival
  assign drain = level_r != '0;
  assign held  = level_r - LEVEL_W'(drain) + LEVEL_W'(i_close_valid[0]) +
                 LEVEL_W'(i_close_valid[1]);
  assign admit = r2_valid_r && (32'(held) + 32'(r2_count_r) <= ARRIVAL_LIMIT);

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      lost_now[slot] = (r2_valid_r && !admit) ? LOST_COUNT_W'(r2_total_r[slot]) : '0;
    end
  end

  // Queue writes, closes first
  always_comb begin
    logic [QPTR_W-1:0] ahead;
    push = {admit, i_close_valid};
    for (int lane = 0; lane < CLOSE_LANES; lane++) begin
      push_entry[lane] = '{closed: 1'b1, payload: PAYLOAD_W'(i_close_rec[lane]), hit: '0,
                           clock: '0, slot: i_close_slot[lane], count: PAIR_COUNT_W'(1)};
    end
    push_entry[CLOSE_LANES] = '{closed: 1'b0, payload: PAYLOAD_W'({r2_multiple_r, r2_pairs_r}),
                                hit: r2_hit_r, clock: r2_clock_r, slot: '0,
                                count: r2_count_r};
    ahead  = wr_ptr_r;
    pushes = '0;
    for (int source = 0; source < SOURCES; source++) begin
      push_ptr[source] = ahead;
      ahead            = ahead + QPTR_W'(push[source]);
      pushes           = pushes + SOURCE_W'(push[source]);
    end
  end

  // Consecutive entries sit in different banks, so the three writes of a cycle never meet and
  // no bank grows past the size we keep in flops.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    entry_t entries_r[BANK_DEPTH];

    always_ff @(posedge i_clk) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (push[source] && push_ptr[source][BANK_W-1:0] == BANK_W'(bank)) begin
          entries_r[push_ptr[source][QPTR_W-1:BANK_W]] <= push_entry[source];
        end
      end
    end

    assign bank_head[bank] = entries_r[rd_ptr_r[QPTR_W-1:BANK_W]];
  end

  // Head entry, one pair a cycle in entry order
  assign head          = bank_head[rd_ptr_r[BANK_W-1:0]];
  assign head_pairs    = head.payload[PAIRS-1:0];
  assign head_multiple = head.payload[2*PAIRS-1:PAIRS];
  assign remaining     = head_pairs & ~done_r;

  always_comb begin
    below = {remaining[PAIRS-2:0], 1'b0};
    for (int step = 1; step < PAIRS; step = step * 2) begin
      logic [PAIRS-1:0] next;
      next = below;
      for (int position = step; position < PAIRS; position++) begin
        next[position] = below[position] | below[position-step];
      end
      below = next;
    end
    lowest       = remaining & ~below;
    lowest_index = '0;
    for (int position = 0; position < PAIRS; position++) begin
      if (lowest[position]) begin
        lowest_index = lowest_index | PAIR_INDEX_W'(position);
      end
    end
  end

  assign last = head.closed || (taken_r + 1'b1 == head.count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      used_r   <= '0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
      done_r   <= '0;
      taken_r  <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (push[source]) begin
          used_r[push_ptr[source]] <= 1'b1;
        end
      end
      if (drain && last) begin
        used_r[rd_ptr_r] <= 1'b0;
      end
      wr_ptr_r <= wr_ptr_r + QPTR_W'(pushes);
      rd_ptr_r <= rd_ptr_r + QPTR_W'(drain && last);
      level_r  <= held + (admit ? LEVEL_W'(r2_count_r) : '0);
      if (drain) begin
        done_r  <= last ? '0 : done_r | lowest;
        taken_r <= last ? '0 : taken_r + 1'b1;
      end
    end
  end

  // Queued pairs per window entry. A pair counts under its window entry until that entry closes,
  // and from then on under the partner store, which takes the entry's fields as it leaves. The
  // queue is in order, so every pair of a moved entry leaves before any pair of the next single
  // that opens in the same place.
  assign arrival_pair = drain && !head.closed;

  always_comb begin
    for (int position = 0; position < PAIRS; position++) begin
      live_held[position]  = live_count_r[position] != '0;
      moved_held[position] = moved_count_r[position] != '0;
    end
    take_live  = arrival_pair ? lowest & ~moved_held : '0;
    take_moved = arrival_pair ? lowest & moved_held : '0;
    freed      = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (i_free_valid[lane]) begin
        freed[lane*DEPTH+32'(i_free_index[lane])] = 1'b1;
      end
    end
    for (int position = 0; position < PAIRS; position++) begin
      live_next[position] = live_count_r[position] - LEVEL_W'(take_live[position]) +
                            LEVEL_W'(admit && r2_pairs_r[position]);
      moving[position]    = freed[position] && (live_next[position] != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int position = 0; position < PAIRS; position++) begin
        live_count_r[position]  <= '0;
        moved_count_r[position] <= '0;
      end
    end else begin
      for (int position = 0; position < PAIRS; position++) begin
        if (freed[position]) begin
          live_count_r[position] <= '0;
        end else begin
          live_count_r[position] <= live_next[position];
        end
        if (moving[position]) begin
          moved_count_r[position] <= live_next[position];
        end else if (take_moved[position]) begin
          moved_count_r[position] <= moved_count_r[position] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (moving[entry]) begin
        prompt_partner_r[entry] <= i_free_member[0];
        prompt_start_r[entry]   <= i_free_start[0];
      end
      if (moving[DEPTH+entry]) begin
        delayed_partner_r[entry] <= i_free_member[1];
        delayed_start_r[entry]   <= i_free_start[1];
      end
    end
  end

  // An entry may close unless an arrival naming it is still on its way in, or it has queued
  // pairs while its store place is still taken by the single before it.
  assign in_flight = (r1_valid_r ? r1_pairs : '0) | (r2_valid_r ? r2_pairs_r : '0);
  assign {o_delayed_keep, o_prompt_keep} = in_flight | (live_held & moved_held);

  // Earlier single read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= drain;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain) begin
      s1_closed_r   <= head.closed;
      s1_moved_r    <= |take_moved;
      s1_rec_r      <= head.payload[RECORD_W-1:0];
      s1_slot_r     <= head.slot;
      s1_index_r    <= lowest_index;
      s1_multiple_r <= |(head_multiple & lowest);
      s1_hit_r      <= head.hit;
      s1_clock_r    <= head.clock;
    end
  end

  assign s1_delayed = s1_index_r[PAIR_INDEX_W-1];
  assign s1_entry   = s1_index_r[PAIR_INDEX_W-2:0];

  always_comb begin
    if (s1_moved_r && s1_delayed) begin
      s1_earlier = delayed_partner_r[s1_entry];
      s1_start   = delayed_start_r[s1_entry];
    end else if (s1_moved_r) begin
      s1_earlier = prompt_partner_r[s1_entry];
      s1_start   = prompt_start_r[s1_entry];
    end else if (s1_delayed) begin
      s1_earlier = i_delayed_members[s1_entry];
      s1_start   = i_delayed_starts[s1_entry];
    end else begin
      s1_earlier = i_prompt_members[s1_entry];
      s1_start   = i_prompt_starts[s1_entry];
    end
  end

  always_comb begin
    s1_rec           = '0;
    s1_rec.kind      = s1_delayed ? REC_DELAYED : REC_PROMPT;
    s1_rec.multiple  = s1_multiple_r;
    s1_rec.energy_b  = s1_hit_r.energy;
    s1_rec.energy_a  = s1_earlier.hit.energy;
    s1_rec.module_b  = s1_hit_r.module_id;
    s1_rec.module_a  = s1_earlier.hit.module_id;
    s1_rec.crystal_b = s1_hit_r.crystal;
    s1_rec.crystal_a = s1_earlier.hit.crystal;
    s1_rec.offset    = window_offset(s1_clock_r, s1_start);
    s1_rec.time_a    = s1_earlier.timestamp;
    s1_slot          = s1_earlier.slot;
    if (s1_closed_r) begin
      s1_rec  = s1_rec_r;
      s1_slot = s1_slot_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      rec_valid_r <= 1'b0;
    end else begin
      rec_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      rec_r      <= s1_rec;
      rec_slot_r <= s1_slot;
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
          lost_r[slot] <= lost_now[slot];
        end else begin
          lost_r[slot] <= lost_r[slot] + lost_now[slot];
        end
      end
    end
  end

  assign o_rec_valid  = rec_valid_r;
  assign o_rec        = rec_r;
  assign o_rec_slot   = rec_slot_r;
  assign o_rec_loss   = loss_r;
  assign o_close_room = 32'(level_r) < ARRIVAL_LIMIT;
  assign o_idle       = !r1_valid_r && !r2_valid_r && (level_r == '0) && !s1_valid_r &&
                        (lost_r == '0);

`ifndef SYNTHESIS
  a_queue_depth_power_of_two :
  assert property (@(posedge i_clk) (QUEUE_DEPTH & (QUEUE_DEPTH - 1)) == 0 &&
      QUEUE_DEPTH >= BANKS && BANKS >= SOURCES);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      32'(level_r) <= QUEUE_DEPTH);

  a_push_to_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (!push[0] || !used_r[push_ptr[0]]) && (!push[1] || !used_r[push_ptr[1]]) &&
      (!push[2] || !used_r[push_ptr[2]]));

  a_head_used_when_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      drain |-> used_r[rd_ptr_r] && (head.closed || (|remaining)));

  a_level_empty_with_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (level_r == '0) |-> (used_r == '0));

  a_pair_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      arrival_pair |-> (|(lowest & (live_held | moved_held))));

  a_window_read_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (take_live & ~live_held) == '0);

  a_free_not_named_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (freed & in_flight) == '0);

  a_move_to_free_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (moving & moved_held) == '0);

  a_counts_clear_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (level_r == '0) |-> ((live_held | moved_held) == '0));

  // Losses leave every fourth cycle at the latest, far below the count width
  a_loss_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      32'(lost_r[turn_r]) < (1 << LOST_COUNT_W) - 4 * PAIRS);
`endif

endmodule
