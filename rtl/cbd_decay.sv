// Decay corrector. For each frame we compute F = 2^x1 x g(x2) as a normalized mantissa and
// exponent, then multiply every count of that frame by the mantissa. One word-serial multiplier
// does all the arithmetic in turn: the start offset, x1 and x2, the linear interpolations of the
// 2^f and g tables, the product of the two, and each count.
module cbd_decay
  import cbd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  frame_desc_t                 i_desc,
    output logic                        o_busy,
    output logic                        o_factor_valid,
    output decay_factor_t               o_factor,
    input  logic                        i_count_valid,
    output logic                        o_count_ready,
    input  logic          [COUNT_W-1:0] i_count,
    output logic                        o_corr_valid,
    output logic          [ CORR_W-1:0] o_corr
);

  import cbd_decay_tables::*;

  // Multiplier shape
  localparam int WORD_W = 8;
  localparam int SERIAL_WORDS = 7;
  localparam int SERIAL_W = WORD_W * SERIAL_WORDS;
  localparam int WORDS_W = $clog2(SERIAL_WORDS + 1);
  localparam int ACC_W = TICK_W + RATE_MANT_W;
  localparam int ADD_STEPS = 3;
  localparam int CHUNK_W = ACC_W / ADD_STEPS;

  // Fixed-point formats
  localparam int FRACTION_W = 32;
  localparam int WHOLE_W = 9;
  localparam int ALIGNED_W = WHOLE_W + FRACTION_W;
  localparam int X1_W = WHOLE_W + 1;
  localparam int X2_W = G_WHOLE_W + FRACTION_W;
  localparam int EXP2_SEGMENT_W = 10;
  localparam int EXP2_REST_W = FRACTION_W - EXP2_SEGMENT_W;
  localparam int EXP2_REST_WORDS = (EXP2_REST_W + WORD_W - 1) / WORD_W;
  localparam int G_REST_WORDS = FRACTION_W / WORD_W;
  localparam int COUNT_WORDS = COUNT_W / WORD_W;
  localparam int G_WORDS = (G_NODE_W + WORD_W - 1) / WORD_W;
  localparam int OFFSET_W = TICK_W - 1;
  localparam int ALIGN_W = RATE_SHIFT_W;
  localparam int TABLE_W = G_NODE_W;

  // e = 2^f is u1.31 and g is u6.32, so their product has 63 fraction bits
  localparam int E_LSB = EXP2_REST_WORDS * WORD_W + EXP2_NODE_W - FACTOR_MANT_W;
  localparam int G_LSB = G_REST_WORDS * WORD_W;
  localparam int PRODUCT_FRACTION_W = FACTOR_MANT_W - 1 + FRACTION_W;
  localparam int LEAD_LOW = PRODUCT_FRACTION_W - 1;
  localparam int LEAD_POSITIONS = 8;
  localparam int LEAD_W = $clog2(LEAD_POSITIONS);
  localparam int EXP_SUM_W = 12;
  localparam int EXP_BIAS = LEAD_LOW - (FACTOR_MANT_W - 1) - PRODUCT_FRACTION_W;

  localparam logic [FACTOR_MANT_W-1:0] MANT_ONE = {1'b1, (FACTOR_MANT_W - 1)'(0)};
  localparam logic signed [FACTOR_EXP_W-1:0] EXP_MAX = {1'b0, {(FACTOR_EXP_W - 1) {1'b1}}};
  localparam logic signed [FACTOR_EXP_W-1:0] EXP_MIN = {1'b1, (FACTOR_EXP_W - 1)'(0)};
  localparam logic signed [FACTOR_EXP_W-1:0] EXP_UNITY = -FACTOR_EXP_W'(FACTOR_MANT_W - 1);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_COUNT,
    ST_OFFSET,
    ST_X1_PRODUCT,
    ST_X1_ALIGN,
    ST_X1_SPLIT,
    ST_EXP2_READ,
    ST_EXP2_NEXT,
    ST_EXP2_LOAD,
    ST_EXP2_INTERP,
    ST_X2_PRODUCT,
    ST_X2_ALIGN,
    ST_X2_SPLIT,
    ST_G_READ,
    ST_G_NEXT,
    ST_G_LOAD,
    ST_G_INTERP,
    ST_PRODUCT
  } state_e;

  // Control
  state_e                            state_r;
  state_e                            state_nxt;
  logic                              start_pending_r;
  logic                              start_pending_nxt;
  logic          [      ALIGN_W-1:0] align_r;
  logic          [      ALIGN_W-1:0] align_nxt;
  logic                              factor_valid_r;
  logic                              factor_valid_nxt;
  logic                              count_accept;
  logic                              factor_active;

  // Per-factor values
  logic                              negative_r;
  logic                              negative_nxt;
  logic                              below_r;
  logic                              below_nxt;
  logic signed   [         X1_W-1:0] whole_r;
  logic signed   [         X1_W-1:0] whole_nxt;
  logic                              saturate_high_r;
  logic                              saturate_high_nxt;
  logic                              saturate_low_r;
  logic                              saturate_low_nxt;
  logic                              clamp_r;
  logic                              clamp_nxt;
  logic          [     G_STEP_W-1:0] step_r;
  logic          [     G_STEP_W-1:0] step_nxt;
  logic          [FACTOR_MANT_W-1:0] e_r;
  logic          [FACTOR_MANT_W-1:0] e_nxt;
  decay_factor_t                     factor_r;
  decay_factor_t                     factor_nxt;

  // Table read
  logic          [TABLE_INDEX_W-1:0] table_index_r;
  logic          [TABLE_INDEX_W-1:0] table_index_nxt;
  logic                              table_g_r;
  logic                              table_g_nxt;
  logic          [      TABLE_W-1:0] table_r;
  logic          [      TABLE_W-1:0] base_r;
  logic          [FACTOR_MANT_W-1:0] slope;

  // Multiplier
  logic                              mult_load;
  logic          [      WORDS_W-1:0] mult_words;
  logic          [     SERIAL_W-1:0] mult_serial;
  logic          [  RATE_MANT_W-1:0] mult_mcand;
  logic          [        ACC_W-1:0] mult_sum;
  logic          [        ACC_W-1:0] mult_carry;
  logic                              mult_carry_in;
  logic                              mult_shift_one;
  logic                              mult_shift_chunk;
  logic                              mult_busy;
  logic                              mult_done;
  logic          [        ACC_W-1:0] mult_result;

  // Result fields
  logic                              offset_negative;
  logic          [     OFFSET_W-1:0] offset_magnitude;
  logic                              window_over;
  logic          [    ALIGNED_W-1:0] x1_window;
  logic          [  EXP2_REST_W-1:0] exp2_rest;
  logic                              x2_clamp;
  logic          [         X2_W-1:0] x2_split;
  logic          [   FRACTION_W-1:0] x2_rest;
  g_segment_t                        segment;
  logic          [TABLE_INDEX_W-1:0] x2_steps;
  logic          [   FRACTION_W-1:0] g_rest;
  logic          [       LEAD_W-1:0] lead;
  logic          [FACTOR_MANT_W-1:0] product_mant;
  logic signed   [    EXP_SUM_W-1:0] product_exp;

  // The frame index and truncated flag travel with the descriptor but do not change F.
  logic                              unused_desc;
  assign unused_desc = ^{i_desc.index, i_desc.truncated};

  cbd_serial_mult #(
      .WORD_W      (WORD_W),
      .SERIAL_WORDS(SERIAL_WORDS),
      .MCAND_W     (RATE_MANT_W),
      .ACC_W       (ACC_W),
      .ADD_STEPS   (ADD_STEPS)
  ) u_mult (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_load       (mult_load),
      .i_words      (mult_words),
      .i_serial     (mult_serial),
      .i_mcand      (mult_mcand),
      .i_sum        (mult_sum),
      .i_carry      (mult_carry),
      .i_carry_in   (mult_carry_in),
      .i_shift_one  (mult_shift_one),
      .i_shift_chunk(mult_shift_chunk),
      .o_busy       (mult_busy),
      .o_done       (mult_done),
      .o_result     (mult_result)
  );

  // Handshakes
  assign factor_active = !(state_r inside {ST_IDLE, ST_COUNT});
  assign o_count_ready = i_rst_n && state_r == ST_IDLE && !start_pending_r;
  assign count_accept = i_count_valid && o_count_ready;

  // Start offset as a one's complement magnitude. For a frame before T_REF this is one tick short,
  // which moves x1 by R, far below its last fraction bit.
  // B(k) - T_REF is a modular 49-bit difference, like every time compare in the block
  assign offset_negative = mult_result[TICK_W-1];
  assign offset_magnitude = mult_result[OFFSET_W-1:0] ^ {OFFSET_W{offset_negative}};

  // Aligned x window and its overflow
  assign window_over = below_r ? (|mult_result) : (|mult_result[ACC_W-1:ALIGNED_W]);
  assign x1_window = mult_result[ALIGNED_W-1:0] ^ {ALIGNED_W{negative_r}};
  assign exp2_rest = x1_window[EXP2_REST_W-1:0];

  // x2 past the g table is held at its last node
  assign x2_clamp = window_over || (|mult_result[ALIGNED_W-1:X2_W]);
  assign x2_split = x2_clamp ? '1 : mult_result[X2_W-1:0];
  assign x2_rest = clamp_r ? '1 : mult_result[FRACTION_W-1:0];
  assign segment = g_segment(x2_split[X2_W-1-:G_WHOLE_W]);
  assign x2_steps = TABLE_INDEX_W'(x2_split >> (FRACTION_W - int'(segment.step)));
  assign g_rest = x2_rest << step_r;

  assign slope = table_r[FACTOR_MANT_W-1:0] - base_r[FACTOR_MANT_W-1:0];

  // Normalize e x g
  always_comb begin
    lead = '0;
    for (int position = 0; position < LEAD_POSITIONS; position++) begin
      if (mult_result[LEAD_LOW+position]) begin
        lead = LEAD_W'(position);
      end
    end
    product_mant = FACTOR_MANT_W'((mult_result >> (LEAD_LOW - (FACTOR_MANT_W - 1))) >> lead);
    product_exp  = EXP_SUM_W'(whole_r) + EXP_SUM_W'(lead) + EXP_SUM_W'(EXP_BIAS);
  end

  always_comb begin
    factor_nxt = factor_r;
    if (saturate_high_r || product_exp > EXP_SUM_W'(EXP_MAX)) begin
      factor_nxt.mant = '1;
      factor_nxt.exp  = EXP_MAX;
    end else if (saturate_low_r || product_exp < EXP_SUM_W'(EXP_MIN)) begin
      factor_nxt.mant = MANT_ONE;
      factor_nxt.exp  = EXP_MIN;
    end else begin
      factor_nxt.mant = product_mant;
      factor_nxt.exp  = FACTOR_EXP_W'(product_exp);
    end
  end

  // Sequencer
  always_comb begin
    state_nxt         = state_r;
    start_pending_nxt = start_pending_r || i_start;
    align_nxt         = align_r;
    factor_valid_nxt  = 1'b0;
    negative_nxt      = negative_r;
    below_nxt         = below_r;
    whole_nxt         = whole_r;
    saturate_high_nxt = saturate_high_r;
    saturate_low_nxt  = saturate_low_r;
    clamp_nxt         = clamp_r;
    step_nxt          = step_r;
    e_nxt             = e_r;
    table_index_nxt   = table_index_r;
    table_g_nxt       = table_g_r;

    mult_load         = 1'b0;
    mult_words        = '0;
    mult_serial       = '0;
    mult_mcand        = '0;
    mult_sum          = '0;
    mult_carry        = '0;
    mult_carry_in     = 1'b0;
    mult_shift_one    = 1'b0;
    mult_shift_chunk  = 1'b0;

    unique case (state_r)
      ST_IDLE: begin
        if (count_accept) begin
          mult_load   = 1'b1;
          mult_words  = WORDS_W'(COUNT_WORDS);
          mult_serial = {i_count, (SERIAL_W - COUNT_W)'(0)};
          mult_mcand  = factor_r.mant;
          state_nxt   = ST_COUNT;
        end else if (start_pending_r) begin
          // start - t_ref
          mult_load         = 1'b1;
          mult_sum          = ACC_W'(i_desc.start);
          mult_carry        = ~ACC_W'(i_desc.t_ref);
          mult_carry_in     = 1'b1;
          start_pending_nxt = 1'b0;
          state_nxt         = ST_OFFSET;
        end
      end

      ST_COUNT: begin
        if (mult_done) begin
          state_nxt = ST_IDLE;
        end
      end

      ST_OFFSET: begin
        if (mult_done) begin
          negative_nxt = offset_negative;
          mult_load    = 1'b1;
          mult_words   = WORDS_W'(SERIAL_WORDS);
          mult_serial  = SERIAL_W'(offset_magnitude);
          mult_mcand   = i_desc.rate_mant;
          state_nxt    = ST_X1_PRODUCT;
        end
      end

      ST_X1_PRODUCT, ST_X2_PRODUCT: begin
        if (mult_done) begin
          below_nxt = i_desc.rate_shift < RATE_SHIFT_W'(FRACTION_W);
          align_nxt = below_nxt ? '0 : i_desc.rate_shift - RATE_SHIFT_W'(FRACTION_W);
          state_nxt = (state_r == ST_X1_PRODUCT) ? ST_X1_ALIGN : ST_X2_ALIGN;
        end
      end

      // Shift the product right by R_SHIFT - 32, a chunk or a bit per cycle
      ST_X1_ALIGN, ST_X2_ALIGN: begin
        if (align_r >= ALIGN_W'(CHUNK_W)) begin
          mult_shift_chunk = 1'b1;
          align_nxt        = align_r - ALIGN_W'(CHUNK_W);
        end else if (align_r != '0) begin
          mult_shift_one = 1'b1;
          align_nxt      = align_r - 1'b1;
        end else begin
          state_nxt = (state_r == ST_X1_ALIGN) ? ST_X1_SPLIT : ST_X2_SPLIT;
        end
      end

      ST_X1_SPLIT: begin
        whole_nxt         = {negative_r, x1_window[ALIGNED_W-1:FRACTION_W]};
        saturate_high_nxt = window_over && !negative_r;
        saturate_low_nxt  = window_over && negative_r;
        table_index_nxt   = TABLE_INDEX_W'(x1_window[FRACTION_W-1:EXP2_REST_W]);
        table_g_nxt       = 1'b0;
        state_nxt         = ST_EXP2_READ;
      end

      ST_X2_SPLIT: begin
        clamp_nxt       = x2_clamp;
        step_nxt        = segment.step;
        table_index_nxt = x2_steps + segment.offset;
        table_g_nxt     = 1'b1;
        state_nxt       = ST_G_READ;
      end

      // Two nodes, one per cycle
      ST_EXP2_READ, ST_G_READ: begin
        table_index_nxt = table_index_r + 1'b1;
        state_nxt       = (state_r == ST_EXP2_READ) ? ST_EXP2_NEXT : ST_G_NEXT;
      end

      ST_EXP2_NEXT: state_nxt = ST_EXP2_LOAD;

      ST_G_NEXT: state_nxt = ST_G_LOAD;

      ST_EXP2_LOAD: begin
        mult_load   = 1'b1;
        mult_words  = WORDS_W'(EXP2_REST_WORDS);
        mult_serial = {exp2_rest, (SERIAL_W - EXP2_REST_W)'(0)};
        mult_mcand  = slope;
        mult_sum    = ACC_W'(base_r);
        state_nxt   = ST_EXP2_INTERP;
      end

      ST_EXP2_INTERP: begin
        if (mult_done) begin
          e_nxt       = mult_result[E_LSB+:FACTOR_MANT_W];
          mult_load   = 1'b1;
          mult_words  = WORDS_W'(COUNT_WORDS);
          mult_serial = {i_desc.length, (SERIAL_W - FRAME_LEN_W)'(0)};
          mult_mcand  = i_desc.rate_mant;
          state_nxt   = ST_X2_PRODUCT;
        end
      end

      ST_G_LOAD: begin
        mult_load   = 1'b1;
        mult_words  = WORDS_W'(G_REST_WORDS);
        mult_serial = {g_rest, (SERIAL_W - FRACTION_W)'(0)};
        mult_mcand  = slope;
        mult_sum    = ACC_W'(base_r);
        state_nxt   = ST_G_INTERP;
      end

      ST_G_INTERP: begin
        if (mult_done) begin
          mult_load = 1'b1;
          mult_words = WORDS_W'(G_WORDS);
          mult_serial = {
            (G_WORDS * WORD_W)'(mult_result[G_LSB+:G_NODE_W]), (SERIAL_W - G_WORDS * WORD_W)'(0)
          };
          mult_mcand = e_r;
          state_nxt = ST_PRODUCT;
        end
      end

      ST_PRODUCT: begin
        if (mult_done) begin
          factor_valid_nxt = 1'b1;
          state_nxt        = ST_IDLE;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      start_pending_r <= 1'b0;
      align_r         <= '0;
      factor_valid_r  <= 1'b0;
      factor_r.mant   <= MANT_ONE;
      factor_r.exp    <= EXP_UNITY;
    end else begin
      state_r         <= state_nxt;
      start_pending_r <= start_pending_nxt;
      align_r         <= align_nxt;
      factor_valid_r  <= factor_valid_nxt;
      if (factor_valid_nxt) begin
        factor_r <= factor_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    negative_r      <= negative_nxt;
    below_r         <= below_nxt;
    whole_r         <= whole_nxt;
    saturate_high_r <= saturate_high_nxt;
    saturate_low_r  <= saturate_low_nxt;
    clamp_r         <= clamp_nxt;
    step_r          <= step_nxt;
    e_r             <= e_nxt;
    table_index_r   <= table_index_nxt;
    table_g_r       <= table_g_nxt;
    table_r         <= table_g_r ? g_node(table_index_r) : TABLE_W'(exp2_node(table_index_r));
    if (state_r inside {ST_EXP2_NEXT, ST_G_NEXT}) begin
      base_r <= table_r;
    end
  end

  assign o_busy         = start_pending_r || state_r != ST_IDLE;
  assign o_factor_valid = factor_valid_r;
  assign o_factor       = factor_r;
  assign o_corr_valid   = mult_done && state_r == ST_COUNT;
  assign o_corr         = mult_result[CORR_W-1:0];

`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !start_pending_r && !factor_active);

  a_factor_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_factor_valid |=> !o_factor_valid);

  a_corr_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_corr_valid |=> !o_corr_valid);

  a_no_count_during_factor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) factor_active |-> !o_count_ready);

  a_mant_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_factor_valid |-> o_factor.mant[FACTOR_MANT_W-1]);

  a_multiplier_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (mult_load || mult_shift_one || mult_shift_chunk) |-> !mult_busy);

  a_factor_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_factor_valid && $past(
      i_rst_n
  ) |-> $stable(
      o_factor
  ));
`endif

endmodule
