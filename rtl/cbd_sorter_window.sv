// Sliding window buffer and its close pipeline, used for the prompt and the delayed windows.
// Every entry is a single whose window is open. A joining single is tested against all entries
// at once on the narrow stream clock, and any entry closes once a watermark has passed it, which
// takes three stages and frees its slot. A prompt single's outcome waits in an outcome store, in
// arrival order, until its own window and every older one have closed. A delayed entry also
// counts as open for the delayed windows behind it until none of them can start before its end.
module cbd_sorter_window
  import cbd_pkg::*;
  import cbd_sorter_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter int NUM_LINKS = 32,
    parameter bit PROMPT = 1'b1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic [NUM_LINKS-1:0][NUM_LINKS-1:0] i_accept,

    // Open a window at the tail
    input  logic                                i_open,
    input  member_t                             i_open_member,
    input  clock_t                              i_open_start,
    input  era_t                                i_open_era,
    input  logic [WINDOW_W-1:0]                 i_open_window,
    input  policy_e                             i_open_policy,
    input  logic                                i_open_due,
    input  logic                                i_open_next,

    // A second window for the next item, in the same cycle as the one above
    input  logic                                i_second,
    input  delayed_t                            i_second_entry,
    input  logic                                i_second_due,

    // A qualified single tries every open window
    input  logic                                i_join,
    input  hit_t                                i_join_hit,
    input  clock_t                              i_join_clock,
    input  era_t                                i_join_era,
    input  logic [NUM_LINKS-1:0]                i_join_accept,

    // Watermark of the item leaving the window stage
    input  logic                                i_latch,
    input  clock_t                              i_latch_clock,
    input  era_t                                i_latch_era,

    // No room for the records of another close, and entries that must not close yet
    input  logic                                i_hold,
    input  logic [DEPTH-1:0]                    i_keep,

    // Start of the next delayed window in line, and the end of an item
    input  logic                                i_probe,
    input  clock_t                              i_probe_clock,
    input  era_t                                i_probe_era,
    input  logic                                i_item_done,

    // Occupancy
    output logic                                o_full,
    output logic                                o_two_free,
    output logic                                o_open_full,
    output logic                                o_closing,
    output logic                                o_saturated,

    // Pairs formed by this cycle's join
    output logic [DEPTH-1:0]                    o_pairs,
    output logic [DEPTH-1:0]                    o_pairs_multiple,
    output logic [DEPTH-1:0]                    o_pairs_other,
    output logic [NUM_SLOTS-1:0][DEPTH-1:0]     o_slot_is,

    // Entries, read a few cycles later for records of those pairs
    output member_t                             o_members [DEPTH],
    output clock_t                              o_starts [DEPTH],
    output logic [DEPTH-1:0]                    o_live,
    output logic                                o_free,
    output logic [$clog2(DEPTH)-1:0]            o_free_index,
    output member_t                             o_free_member,
    output clock_t                              o_free_start,

    // Close results
    output stream_event_t                       o_outcome,
    output logic                                o_rec_valid,
    output pair_record_t                        o_rec,
    output fslot_t                              o_rec_slot,
    output stat_event_t                         o_stat_flush,
    output stat_event_t                         o_stat_partner,
    output stat_event_t                         o_stat_multiple
);

  localparam int INDEX_W = $clog2(DEPTH);
  localparam int OUTCOMES = 2 * DEPTH;
  localparam int OUTCOME_INDEX_W = $clog2(OUTCOMES);
  localparam int OUTCOME_PTR_W = OUTCOME_INDEX_W + 1;
  localparam logic [OUTCOME_INDEX_W-1:0] NEAR_PLACES = 4;
  localparam int MODULE_W = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam logic [STAT_COUNT_W-1:0] PAIR_COUNT_MAX = '1;
  localparam logic [1:0] SEEN_NONE = 2'd0;
  localparam logic [1:0] SEEN_ONE = 2'd1;
  localparam logic [1:0] SEEN_MANY = 2'd2;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [OUTCOME_INDEX_W-1:0] outcome_index_t;

  // Entries
  logic [DEPTH-1:0]                         live_r;
  logic [DEPTH-1:0]                         due_r;
  member_t                                  member_r [DEPTH];
  clock_t                                   start_r [DEPTH];
  era_t                                     era_r [DEPTH];
  logic [WINDOW_W-1:0]                      window_r [DEPTH];
  policy_e                                  policy_r [DEPTH];
  logic [1:0]                               seen_r [DEPTH];
  partner_t                                 best_r [DEPTH];
  outcome_index_t                           best_index_r [DEPTH];
  logic [DEPTH-1:0]                         best_entry_r;
  logic [STAT_COUNT_W-1:0]                  pair_count_r [DEPTH];
  logic [OUTCOMES-1:0]                      mask_r [DEPTH];
  outcome_index_t                           own_r [DEPTH];
  logic [DEPTH-1:0]                         paired_r;
  logic [DEPTH-1:0]                         geometry_r;
  logic [DEPTH-1:0]                         counted_r;
  logic [DEPTH-1:0]                         issued_r;

  // Free slots, lowest first
  logic [DEPTH-1:0]                         vacant;
  index_t                                   tail;
  logic [DEPTH-1:0]                         tail_onehot;
  logic [DEPTH-1:0]                         vacant_after;
  index_t                                   second_tail;
  logic                                     two_vacant;
  logic [DEPTH-1:0]                         first_here;
  logic [DEPTH-1:0]                         second_here;

  // Outcome store, in arrival order
  logic [LINK_W-1:0]                        outcome_module_r [OUTCOMES];
  fslot_t                                   outcome_slot_r [OUTCOMES];
  logic [OUTCOMES-1:0]                      outcome_paired_r;
  logic [OUTCOMES-1:0]                      outcome_geometry_r;
  logic [OUTCOMES-1:0]                      outcome_multiple_r;
  logic [OUTCOMES-1:0]                      outcome_closed_r;
  logic [OUTCOME_PTR_W-1:0]                 outcome_alloc_ptr_r;
  logic [OUTCOME_PTR_W-1:0]                 outcome_free_ptr_r;
  outcome_index_t                           outcome_tail;
  outcome_index_t                           outcome_head;
  logic                                     outcomes_full;
  logic                                     release_outcome;

  // Join
  logic                                     opening;
  logic [DEPTH-1:0]                         candidate;
  logic [DEPTH-1:0]                         pair;
  logic [DEPTH-1:0]                         all_pairs_policy;
  logic                                     new_candidate;
  logic                                     new_pair;
  partner_t                                 joiner [DEPTH];
  partner_t                                 new_joiner;
  member_t                                  present [DEPTH];

  // Close pipeline
  logic [DEPTH-1:0]                         close_waiting;
  logic [DEPTH-1:0]                         closable;
  logic [DEPTH-1:0]                         near_closable;
  index_t                                   lowest_index;
  index_t                                   near_index;
  index_t                                   issue_index;
  logic                                     issue;
  logic                                     k1_valid_r;
  index_t                                   k1_index_r;
  member_t                                  k1_member;
  partner_t                                 k1_best;
  logic [1:0]                               k1_seen;
  policy_e                                  k1_policy;
  logic                                     k1_examined;
  logic [MODULE_W-1:0]                      k1_low;
  logic [MODULE_W-1:0]                      k1_high;
  logic                                     k2_valid_r;
  index_t                                   k2_index_r;
  outcome_index_t                           k2_own_r;
  member_t                                  k2_member_r;
  clock_t                                   k2_start_r;
  partner_t                                 k2_best_r;
  outcome_index_t                           k2_best_index_r;
  logic                                     k2_best_entry_r;
  logic [STAT_COUNT_W-1:0]                  k2_pair_count_r;
  logic                                     k2_multiple_r;
  logic                                     k2_examined_r;
  logic                                     k2_accepted_r;
  logic [STAT_COUNT_W-1:0]                  k2_flush_count;
  counter_e                                 outcome;
  stat_kind_e                               pair_kind;
  logic                                     k2_flush;

  // Windows still open for the delayed windows in line
  logic [DEPTH-1:0]                         ended;

  // Spill of a full pair counter
  logic [DEPTH-1:0]                         saturated;
  index_t                                   spill_index;
  logic                                     spill;

  // Lowest set bit, 0 when none is set
  function automatic index_t lowest_set(logic [DEPTH-1:0] bits);
    lowest_set = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (bits[entry]) begin
        lowest_set = index_t'(entry);
      end
    end
  endfunction

  // A slot is free once its window has closed and no later delayed window can still overlap it
  assign vacant = ~live_r & ~counted_r;
  assign tail   = lowest_set(vacant);

  always_comb begin
    tail_onehot       = '0;
    tail_onehot[tail] = 1'b1;
  end

  assign vacant_after = vacant & ~tail_onehot;
  assign two_vacant   = |vacant_after;
  assign second_tail  = lowest_set(vacant_after);

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      first_here[entry]  = opening && index_t'(entry) == tail;
      second_here[entry] = i_second && index_t'(entry) == second_tail;
    end
  end

  assign outcome_tail  = outcome_alloc_ptr_r[OUTCOME_INDEX_W-1:0];
  assign outcome_head  = outcome_free_ptr_r[OUTCOME_INDEX_W-1:0];
  assign outcomes_full = PROMPT &&
                         (outcome_alloc_ptr_r - outcome_free_ptr_r) == OUTCOME_PTR_W'(OUTCOMES);

  // Candidate tests, all entries in parallel
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      candidate[entry]        = live_r[entry] && !due_r[entry] && (era_r[entry] == i_join_era) &&
                                within_window(i_join_clock, start_r[entry], window_r[entry]);
      all_pairs_policy[entry] = policy_r[entry] == POLICY_ALL;
      pair[entry]             = candidate[entry] && all_pairs_policy[entry] &&
                                i_join_accept[member_r[entry].hit.module_id[MODULE_W-1:0]];
    end
  end

  // A delayed window moved in for the next item starts after the joining single, so only a
  // window moved in for this item is tested. That keeps the early move off the pair path.
  assign opening = i_open || i_open_next;

  // A delayed window moving in this cycle can take the joining single at once
  assign new_candidate = !PROMPT && i_open && !i_open_due && (i_open_era == i_join_era) &&
                         within_window(i_join_clock, i_open_start, i_open_window);
  assign new_pair      = new_candidate && (i_open_policy == POLICY_ALL) &&
                         i_join_accept[i_open_member.hit.module_id[MODULE_W-1:0]];

  // The joining single as partner of each window, with its offset into that window
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      joiner[entry] = '{hit: i_join_hit, offset: window_offset(i_join_clock, start_r[entry])};
    end
    new_joiner = '{hit: i_join_hit, offset: window_offset(i_join_clock, i_open_start)};
  end

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      present[entry] = first_here[entry] ? i_open_member : member_r[entry];
    end
  end

  always_comb begin
    o_pairs          = '0;
    o_pairs_multiple = '0;
    if (i_join) begin
      o_pairs          = pair | (new_pair ? tail_onehot : '0);
      for (int entry = 0; entry < DEPTH; entry++) begin
        o_pairs_multiple[entry] = pair[entry] && (seen_r[entry] != SEEN_NONE);
      end
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      o_pairs_other[entry] = present[entry].hit.module_id != i_join_hit.module_id;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        o_slot_is[slot][entry] = present[entry].slot == fslot_t'(slot);
      end
    end
  end

  // Entry contents
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      // A second window never takes the joining single, which comes before its start
      if (first_here[entry] || second_here[entry]) begin
        member_r[entry]     <= second_here[entry] ? i_second_entry.member : i_open_member;
        start_r[entry]      <= second_here[entry] ? i_second_entry.start : i_open_start;
        era_r[entry]        <= second_here[entry] ? i_second_entry.era : i_open_era;
        window_r[entry]     <= second_here[entry] ? i_second_entry.window : i_open_window;
        policy_r[entry]     <= i_open_policy;
        seen_r[entry]       <= (first_here[entry] && i_join && new_candidate) ? SEEN_ONE :
                                                                                SEEN_NONE;
        best_r[entry]       <= new_joiner;
        best_index_r[entry] <= outcome_tail;
        best_entry_r[entry] <= 1'b0;
        pair_count_r[entry] <= (first_here[entry] && i_join && new_pair) ? STAT_COUNT_W'(1) : '0;
        mask_r[entry]       <= '0;
        own_r[entry]        <= outcome_tail;
        paired_r[entry]     <= 1'b0;
        geometry_r[entry]   <= 1'b0;
      end else begin
        if (i_join && candidate[entry]) begin
          seen_r[entry] <= (seen_r[entry] == SEEN_NONE) ? SEEN_ONE : SEEN_MANY;
          if (seen_r[entry] == SEEN_NONE || i_join_hit.energy > best_r[entry].hit.energy) begin
            best_r[entry]        <= joiner[entry];
            best_index_r[entry]  <= outcome_tail;
            best_entry_r[entry]  <= PROMPT && i_open;
          end
          if (PROMPT && i_open) begin
            mask_r[entry][outcome_tail] <= 1'b1;
          end
          if (PROMPT && all_pairs_policy[entry]) begin
            geometry_r[entry] <= 1'b1;
          end
          if (PROMPT && pair[entry]) begin
            paired_r[entry] <= 1'b1;
          end
        end

        if (spill && index_t'(entry) == spill_index) begin
          pair_count_r[entry] <= '0;
        end else if (i_join && pair[entry]) begin
          pair_count_r[entry] <= pair_count_r[entry] + 1'b1;
        end
      end
    end
  end

  // Outcome store. An arrival sets its own flags as a candidate, and a close in its last stage
  // sets those of its opener and of its candidates, which are always younger.
  always_ff @(posedge i_clk) begin
    for (int position = 0; position < OUTCOMES; position++) begin
      if (PROMPT && i_open && outcome_index_t'(position) == outcome_tail) begin
        outcome_module_r[position] <= i_open_member.hit.module_id;
        outcome_slot_r[position]   <= i_open_member.slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      outcome_paired_r    <= '0;
      outcome_geometry_r  <= '0;
      outcome_multiple_r  <= '0;
      outcome_closed_r    <= '0;
      outcome_alloc_ptr_r <= '0;
      outcome_free_ptr_r  <= '0;
    end else begin
      for (int position = 0; position < OUTCOMES; position++) begin
        if (PROMPT && i_open && outcome_index_t'(position) == outcome_tail) begin
          outcome_paired_r[position]   <= i_join && (|pair);
          outcome_geometry_r[position] <= i_join && (|(candidate & all_pairs_policy));
          outcome_multiple_r[position] <= 1'b0;
          outcome_closed_r[position]   <= 1'b0;
        end else if (PROMPT && k2_valid_r) begin
          if (outcome_index_t'(position) == k2_own_r) begin
            outcome_closed_r[position] <= 1'b1;
            if (paired_r[k2_index_r] || k2_accepted_r) begin
              outcome_paired_r[position] <= 1'b1;
            end
            if (geometry_r[k2_index_r] || k2_examined_r) begin
              outcome_geometry_r[position] <= 1'b1;
            end
            if (k2_multiple_r) begin
              outcome_multiple_r[position] <= 1'b1;
            end
          end
          if (k2_multiple_r && mask_r[k2_index_r][position]) begin
            outcome_multiple_r[position] <= 1'b1;
          end
          if (k2_examined_r && k2_best_entry_r &&
              k2_best_index_r == outcome_index_t'(position)) begin
            outcome_geometry_r[position] <= 1'b1;
            if (k2_accepted_r) begin
              outcome_paired_r[position] <= 1'b1;
            end
          end
        end
      end
      if (PROMPT && i_open) begin
        outcome_alloc_ptr_r <= outcome_alloc_ptr_r + 1'b1;
      end
      if (release_outcome) begin
        outcome_free_ptr_r <= outcome_free_ptr_r + 1'b1;
      end
    end
  end

  assign release_outcome = PROMPT && (outcome_alloc_ptr_r != outcome_free_ptr_r) &&
                           outcome_closed_r[outcome_head];

  // Entry state and pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      live_r   <= '0;
      due_r    <= '0;
      issued_r <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (first_here[entry] || second_here[entry]) begin
          live_r[entry]   <= 1'b1;
          due_r[entry]    <= second_here[entry] ? i_second_due : i_open_due;
          issued_r[entry] <= 1'b0;
        end else begin
          if (k2_valid_r && index_t'(entry) == k2_index_r) begin
            live_r[entry] <= 1'b0;
          end
          if (issue && index_t'(entry) == issue_index) begin
            issued_r[entry] <= 1'b1;
          end
          if (i_latch && live_r[entry] && past_window(i_latch_clock, i_latch_era, start_r[entry],
                                                      era_r[entry], window_r[entry])) begin
            due_r[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // A delayed entry counts as open until the start of a later delayed window passes its end,
  // whether or not it has closed. W can pass a window and close it before the windows that
  // overlap it fall due, and those must still find it open. They all move before the stage
  // finishes the next item, so an entry already due then stops counting. That keeps every
  // compare with a start within the stream clock range.
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      ended[entry] = (i_probe && past_end(i_probe_clock, i_probe_era, start_r[entry],
                                          era_r[entry], window_r[entry])) ||
                     (i_item_done && due_r[entry]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      counted_r <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (!PROMPT && (first_here[entry] || second_here[entry])) begin
          counted_r[entry] <= 1'b1;
        end else if (ended[entry]) begin
          counted_r[entry] <= 1'b0;
        end
      end
    end
  end

  // Closes issue lowest slot first, but the windows of the four oldest undecided singles go
  // ahead. Lowest first alone can pass over an old due window for as long as every arrival makes a
  // new one due, and its outcome then holds up the store. Four places cover the close pipeline.
  // Only a close that can form a record waits for room in the record queue.
  assign close_waiting = live_r & due_r & ~issued_r;
  assign closable      = close_waiting & ~i_keep & (i_hold ? all_pairs_policy : '1);

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      outcome_index_t distance;
      distance             = own_r[entry] - outcome_head;
      near_closable[entry] = PROMPT && closable[entry] && (distance < NEAR_PLACES);
    end
  end

  assign lowest_index = lowest_set(closable);
  assign near_index   = lowest_set(near_closable);
  assign issue_index  = (|near_closable) ? near_index : lowest_index;

  assign issue = |closable;

  // Close stage 1, partner and table lookup
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      k1_valid_r <= 1'b0;
      k2_valid_r <= 1'b0;
    end else begin
      k1_valid_r <= issue;
      k2_valid_r <= k1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    k1_index_r <= issue_index;
  end

  assign k1_member   = member_r[k1_index_r];
  assign k1_best     = best_r[k1_index_r];
  assign k1_seen     = seen_r[k1_index_r];
  assign k1_policy   = policy_r[k1_index_r];
  assign k1_examined = (k1_policy != POLICY_ALL) &&
                       ((k1_seen == SEEN_ONE) ||
                        (k1_seen == SEEN_MANY && k1_policy == POLICY_HIGHEST));

  always_comb begin
    if (k1_member.hit.module_id < k1_best.hit.module_id) begin
      k1_low  = MODULE_W'(k1_member.hit.module_id);
      k1_high = MODULE_W'(k1_best.hit.module_id);
    end else begin
      k1_low  = MODULE_W'(k1_best.hit.module_id);
      k1_high = MODULE_W'(k1_member.hit.module_id);
    end
  end

  // Close stage 2, flags, outcome, record and counts
  always_ff @(posedge i_clk) begin
    k2_index_r      <= k1_index_r;
    k2_own_r        <= own_r[k1_index_r];
    k2_member_r     <= k1_member;
    k2_start_r      <= start_r[k1_index_r];
    k2_best_r       <= k1_best;
    k2_best_index_r <= best_index_r[k1_index_r];
    k2_best_entry_r <= best_entry_r[k1_index_r];
    k2_pair_count_r <= pair_count_r[k1_index_r];
    k2_multiple_r   <= k1_seen == SEEN_MANY;
    k2_examined_r   <= k1_examined;
    k2_accepted_r   <= k1_examined && i_accept[k1_low][k1_high];
  end

  // Oldest outcome, once every window that can hold its single has closed
  always_comb begin
    if (outcome_paired_r[outcome_head]) begin
      outcome = CNT_PAIRED;
    end else if (outcome_geometry_r[outcome_head]) begin
      outcome = CNT_GEOMETRY;
    end else if (outcome_multiple_r[outcome_head]) begin
      outcome = CNT_MULTIPLE;
    end else begin
      outcome = CNT_UNPAIRED;
    end
    o_outcome = '0;
    if (release_outcome) begin
      o_outcome = make_event(outcome, outcome_module_r[outcome_head],
                             outcome_slot_r[outcome_head]);
    end
  end

  always_comb begin
    o_rec           = '0;
    o_rec.kind      = PROMPT ? REC_PROMPT : REC_DELAYED;
    o_rec.multiple  = k2_multiple_r;
    o_rec.energy_b  = k2_best_r.hit.energy;
    o_rec.energy_a  = k2_member_r.hit.energy;
    o_rec.module_b  = k2_best_r.hit.module_id;
    o_rec.module_a  = k2_member_r.hit.module_id;
    o_rec.crystal_b = k2_best_r.hit.crystal;
    o_rec.crystal_a = k2_member_r.hit.crystal;
    o_rec.offset    = k2_best_r.offset;
    o_rec.time_a    = k2_member_r.timestamp;
  end

  assign o_rec_valid = k2_valid_r && k2_accepted_r;
  assign o_rec_slot  = k2_member_r.slot;

  // Pair and multiple window counts
  assign k2_flush_count = k2_pair_count_r + STAT_COUNT_W'(k2_accepted_r);
  assign k2_flush       = k2_valid_r && (k2_flush_count != '0);

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      saturated[entry] = live_r[entry] && !due_r[entry] && (pair_count_r[entry] == PAIR_COUNT_MAX);
    end
  end

  assign spill_index = lowest_set(saturated);

  assign spill       = (|saturated) && !k2_flush;
  assign o_saturated = |saturated;

  assign pair_kind = PROMPT ? STAT_PROMPTS : STAT_DELAYEDS;

  always_comb begin
    if (k2_flush) begin
      o_stat_flush = make_stat(1'b1, pair_kind, k2_member_r.hit.module_id, k2_member_r.slot,
                               k2_flush_count);
    end else begin
      o_stat_flush = make_stat(spill, pair_kind, member_r[spill_index].hit.module_id,
                               member_r[spill_index].slot, pair_count_r[spill_index]);
    end
    o_stat_partner = make_stat(k2_valid_r && k2_accepted_r &&
                               (k2_best_r.hit.module_id != k2_member_r.hit.module_id),
                               pair_kind, k2_best_r.hit.module_id, k2_member_r.slot,
                               STAT_COUNT_W'(1));
    o_stat_multiple = make_stat(PROMPT && k2_valid_r && k2_multiple_r, STAT_MULTIPLES,
                                k2_member_r.hit.module_id, k2_member_r.slot, STAT_COUNT_W'(1));
  end

  assign o_full      = !(|vacant) || outcomes_full;
  assign o_two_free  = two_vacant && !outcomes_full;
  assign o_open_full = &counted_r;
  assign o_closing   = k1_valid_r || k2_valid_r || (|close_waiting) || release_outcome;
  assign o_members   = member_r;
  assign o_starts    = start_r;
  assign o_live      = live_r;

  assign o_free        = k2_valid_r;
  assign o_free_index  = k2_index_r;
  assign o_free_member = k2_member_r;
  assign o_free_start  = k2_start_r;

`ifndef SYNTHESIS
  a_depth_power_of_two :
  assert property (@(posedge i_clk) (DEPTH & (DEPTH - 1)) == 0);

  a_open_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) opening |-> !o_full);

  a_tail_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) opening |-> !live_r[tail]);

  a_one_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start) !(i_open && i_open_next));

  a_next_opens_delayed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_open_next || i_second |-> !PROMPT);

  a_second_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_second |-> opening && two_vacant);

  a_issue_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      issue |-> live_r[issue_index] && due_r[issue_index] && !issued_r[issue_index]);

  // An open entry's outcome is still in the store and not yet closed
  logic [DEPTH-1:0] own_closed;

  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      own_closed[entry] = outcome_closed_r[own_r[entry]];
    end
  end

  a_outcome_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      PROMPT |-> (live_r & own_closed) == '0);

  a_close_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      k2_valid_r |-> live_r[k2_index_r]);

  // A closing entry takes no candidates, so its contents stay put through the pipeline
  a_no_join_while_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      k1_valid_r |-> !candidate[k1_index_r]);

  // An entry held by the record queue never enters the close pipeline
  a_kept_entry_not_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (!k1_valid_r || !i_keep[k1_index_r]) && (!k2_valid_r || !i_keep[k2_index_r]));

  a_open_not_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      (opening |-> !counted_r[tail]) and (i_second |-> !counted_r[second_tail]));

  a_prompt_counts_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      PROMPT |-> counted_r == '0);

  a_no_count_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_join |-> !(|(pair & saturated)));
`endif

endmodule
