// Two banks of 40-bit counters kept as narrow accumulators in flops and swept into RAM. Each
// bank has its own RAM and sweeps one word (NUM_FIELDS counters of one row) per cycle, so an
// accumulator is emptied every NUM_WORDS cycles. A flush sweeps one bank once more and then
// holds it, and while held the read port returns a counter and clears it in the RAM.
module cbd_counter_bank #(
    parameter int NUM_WORDS = 32,
    parameter int NUM_FIELDS = 4,
    parameter int NUM_PORTS = 1,
    parameter int PORT_COUNT_W = 1,
    parameter int DIRECT_W = 1,
    parameter int ACC_W = 8,
    parameter int WIDE_ACC_W = ACC_W,
    parameter logic [NUM_FIELDS-1:0] WIDE_FIELDS = '0,
    parameter int COUNTER_W = 40,
    localparam int WORD_W = (NUM_WORDS > 1) ? $clog2(NUM_WORDS) : 1,
    localparam int FIELD_W = (NUM_FIELDS > 1) ? $clog2(NUM_FIELDS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic [NUM_PORTS-1:0]                                                 i_event_valid,
    input logic [NUM_PORTS-1:0]                                                 i_event_bank,
    input logic [NUM_PORTS-1:0][      WORD_W-1:0]                               i_event_word,
    input logic [NUM_PORTS-1:0][     FIELD_W-1:0]                               i_event_field,
    input logic [NUM_PORTS-1:0][PORT_COUNT_W-1:0]                               i_event_count,
    input logic [          1:0][   NUM_WORDS-1:0][NUM_FIELDS-1:0][DIRECT_W-1:0] i_direct,

    input  logic i_flush,
    input  logic i_flush_bank,
    output logic o_flush_done,
    input  logic i_release,

    input  logic                 i_rd_en,
    input  logic                 i_rd_bank,
    input  logic [   WORD_W-1:0] i_rd_word,
    input  logic [  FIELD_W-1:0] i_rd_field,
    output logic                 o_rd_valid,
    output logic [COUNTER_W-1:0] o_rd_data
);

  localparam int NUM_BANKS = 2;
  localparam int RAM_DEPTH = (NUM_WORDS > 1) ? NUM_WORDS : 2;
  localparam int RAM_W = NUM_FIELDS * COUNTER_W;
  localparam int MAX_ACC_W = (WIDE_ACC_W > ACC_W) ? WIDE_ACC_W : ACC_W;
  localparam int IN_COUNT_W = (PORT_COUNT_W > DIRECT_W) ? PORT_COUNT_W : DIRECT_W;
  localparam int INC_W = IN_COUNT_W + $clog2(NUM_PORTS + 2);
  localparam int SUM_W = ((INC_W > MAX_ACC_W) ? INC_W : MAX_ACC_W) + 1;
  localparam int FLUSH_W = $clog2(NUM_WORDS + 1);
  localparam int DONE_DELAY = 3;
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(NUM_WORDS - 1);
  localparam bit SWEEP_BYPASS = NUM_WORDS < 3;

  typedef logic [NUM_FIELDS-1:0][COUNTER_W-1:0] word_t;

  // Sweep control
  logic  [    WORD_W-1:0]                                           sweep_word_r;
  logic                                                             clear_pass_r;
  logic  [ NUM_BANKS-1:0]                                           hold_r;
  logic                                                             flushing_r;
  logic                                                             flush_bank_r;
  logic  [   FLUSH_W-1:0]                                           flush_left_r;
  logic  [DONE_DELAY-1:0]                                           done_shift_r;
  logic  [ NUM_BANKS-1:0]                                           sweep_take;

  // Sweep pipeline
  logic  [ NUM_BANKS-1:0]                                           s1_valid_r;
  logic  [    WORD_W-1:0]                                           s1_word_r;
  logic                                                             s1_clear_r;
  word_t [ NUM_BANKS-1:0]                                           s1_delta_r;
  word_t [ NUM_BANKS-1:0]                                           delta;
  logic  [ NUM_BANKS-1:0]                                           s2_valid_r;
  logic  [    WORD_W-1:0]                                           s2_word_r;
  word_t [ NUM_BANKS-1:0]                                           s2_data_r;
  word_t [ NUM_BANKS-1:0]                                           s1_old;
  word_t [ NUM_BANKS-1:0]                                           s1_sum;

  // Read pipeline
  logic                                                             r1_valid_r;
  logic                                                             r1_bank_r;
  logic  [    WORD_W-1:0]                                           r1_word_r;
  logic  [   FIELD_W-1:0]                                           r1_field_r;
  logic                                                             r1_bypass_r;
  word_t                                                            r1_cleared_r;
  word_t                                                            r1_word_data;
  word_t                                                            r1_cleared;
  logic                                                             rd_collide;
  logic [(1 << FIELD_W)-1:0][COUNTER_W-1:0]                         r1_fields;
  logic                                                             rd_valid_r;
  logic  [ COUNTER_W-1:0]                                           rd_data_r;

  // RAM ports
  logic  [ NUM_BANKS-1:0]                                           ram_rd_en;
  logic  [ NUM_BANKS-1:0][   WORD_W-1:0]                            ram_rd_addr;
  word_t [ NUM_BANKS-1:0]                                           ram_rd_data;
  logic  [ NUM_BANKS-1:0]                                           ram_wr_en;
  logic  [ NUM_BANKS-1:0][   WORD_W-1:0]                            ram_wr_addr;
  word_t [ NUM_BANKS-1:0]                                           ram_wr_data;

  // Increments, one per accumulator
  logic  [ NUM_BANKS-1:0][NUM_WORDS-1:0][NUM_FIELDS-1:0][INC_W-1:0] inc;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int w = 0; w < NUM_WORDS; w++) begin
        for (int f = 0; f < NUM_FIELDS; f++) begin
          inc[b][w][f] = INC_W'(i_direct[b][w][f]);
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (i_event_valid[p] && i_event_bank[p] == 1'(b) && i_event_word[p] == WORD_W'(w) &&
                i_event_field[p] == FIELD_W'(f)) begin
              inc[b][w][f] = inc[b][w][f] + INC_W'(i_event_count[p]);
            end
          end
        end
      end
    end
  end

  // Sweep order and flush
  assign sweep_take = ~hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sweep_word_r <= '0;
      clear_pass_r <= 1'b1;
      hold_r       <= '0;
      flushing_r   <= 1'b0;
      flush_bank_r <= 1'b0;
      flush_left_r <= '0;
      done_shift_r <= '0;
    end else begin
      sweep_word_r <= (sweep_word_r == LAST_WORD) ? '0 : sweep_word_r + WORD_W'(1);
      if (sweep_word_r == LAST_WORD) begin
        clear_pass_r <= 1'b0;
      end

      done_shift_r <= {done_shift_r[DONE_DELAY-2:0], 1'b0};
      if (i_flush) begin
        flushing_r   <= 1'b1;
        flush_bank_r <= i_flush_bank;
        flush_left_r <= FLUSH_W'(NUM_WORDS);
      end else if (flushing_r) begin
        flush_left_r <= flush_left_r - FLUSH_W'(1);
        if (flush_left_r == FLUSH_W'(1)) begin
          flushing_r           <= 1'b0;
          hold_r[flush_bank_r] <= 1'b1;
          done_shift_r[0]      <= 1'b1;
        end
      end

      if (i_release) begin
        hold_r <= '0;
      end
    end
  end

  assign o_flush_done = done_shift_r[DONE_DELAY-1];

  // Accumulators, one width per field
  for (genvar f = 0; f < NUM_FIELDS; f++) begin : g_field
    localparam int FW = WIDE_FIELDS[f] ? WIDE_ACC_W : ACC_W;

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      logic [NUM_WORDS-1:0][FW-1:0]    acc_r;
      logic [NUM_WORDS-1:0][SUM_W-1:0] acc_sum;

      assign delta[b][f] = COUNTER_W'(acc_r[sweep_word_r]);

      always_comb begin
        for (int w = 0; w < NUM_WORDS; w++) begin
          if (sweep_take[b] && sweep_word_r == WORD_W'(w)) begin
            acc_sum[w] = SUM_W'(inc[b][w][f]);
          end else begin
            acc_sum[w] = SUM_W'(acc_r[w]) + SUM_W'(inc[b][w][f]);
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear) begin
          acc_r <= '0;
        end else begin
          for (int w = 0; w < NUM_WORDS; w++) begin
            acc_r[w] <= acc_sum[w][FW-1:0];
          end
        end
      end

`ifndef SYNTHESIS
      for (genvar w = 0; w < NUM_WORDS; w++) begin : g_word_check
        a_no_wrap :
        assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
            (acc_sum[w] >> FW) == '0);
      end
`endif
    end
  end

  // Sweep read, add and write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      s1_valid_r <= '0;
      s2_valid_r <= '0;
    end else begin
      s1_valid_r <= sweep_take;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_word_r  <= sweep_word_r;
    s1_clear_r <= clear_pass_r;
    s1_delta_r <= delta;
    s2_word_r  <= s1_word_r;
    s2_data_r  <= s1_sum;
  end

  // With fewer than three rows a word comes round again before its last two writes have reached
  // the RAM, so we take the old value from those writes instead.
  if (SWEEP_BYPASS) begin : g_sweep_bypass
    logic [NUM_BANKS-1:0] s3_valid_r;
    logic [WORD_W-1:0]    s3_word_r;
    word_t [NUM_BANKS-1:0] s3_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        s3_valid_r <= '0;
      end else begin
        s3_valid_r <= s2_valid_r;
      end
      s3_word_r <= s2_word_r;
      s3_data_r <= s2_data_r;
    end

    always_comb begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (s2_valid_r[b] && s2_word_r == s1_word_r) begin
          s1_old[b] = s2_data_r[b];
        end else if (s3_valid_r[b] && s3_word_r == s1_word_r) begin
          s1_old[b] = s3_data_r[b];
        end else begin
          s1_old[b] = ram_rd_data[b];
        end
      end
    end
  end else begin : g_sweep_direct
    assign s1_old = ram_rd_data;
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int f = 0; f < NUM_FIELDS; f++) begin
        s1_sum[b][f] = (s1_clear_r ? '0 : s1_old[b][f]) + s1_delta_r[b][f];
      end
    end
  end

  // Read and clear. A read of the word cleared in the cycle before uses the cleared copy, and
  // its RAM read is skipped because the RAM cannot read a word on the cycle it is written.
  assign rd_collide = r1_valid_r && r1_bank_r == i_rd_bank && r1_word_r == i_rd_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      r1_valid_r <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      r1_valid_r <= i_rd_en;
      rd_valid_r <= r1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    r1_bank_r    <= i_rd_bank;
    r1_word_r    <= i_rd_word;
    r1_field_r   <= i_rd_field;
    r1_bypass_r  <= rd_collide;
    r1_cleared_r <= r1_cleared;
  end

  always_comb begin
    r1_word_data = r1_bypass_r ? r1_cleared_r : ram_rd_data[r1_bank_r];
    r1_cleared   = r1_word_data;
    if (32'(r1_field_r) < NUM_FIELDS) begin
      r1_cleared[r1_field_r] = '0;
    end
  end

  // Fields past NUM_FIELDS read as zero, so the read mux has no out-of-range select
  always_comb begin
    r1_fields = '0;
    for (int f = 0; f < NUM_FIELDS; f++) begin
      r1_fields[f] = r1_word_data[f];
    end
  end

  always_ff @(posedge i_clk) begin
    if (r1_valid_r) begin
      rd_data_r <= r1_fields[r1_field_r];
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_data  = rd_data_r;

  // RAM port sharing between sweep and read
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (hold_r[b]) begin
        ram_rd_en[b]   = i_rd_en && i_rd_bank == 1'(b) && !rd_collide;
        ram_rd_addr[b] = i_rd_word;
      end else begin
        ram_rd_en[b]   = sweep_take[b] &&
            !(SWEEP_BYPASS && s2_valid_r[b] && s2_word_r == sweep_word_r);
        ram_rd_addr[b] = sweep_word_r;
      end

      // The last flush writes land after the hold starts, so the sweep keeps the write port until
      // its pipeline is empty.
      if (s2_valid_r[b]) begin
        ram_wr_en[b]   = 1'b1;
        ram_wr_addr[b] = s2_word_r;
        ram_wr_data[b] = s2_data_r[b];
      end else begin
        ram_wr_en[b]   = hold_r[b] && r1_valid_r && r1_bank_r == 1'(b);
        ram_wr_addr[b] = r1_word_r;
        ram_wr_data[b] = r1_cleared;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ram
    cbd_ram_1r1w #(
        .DEPTH(RAM_DEPTH),
        .WIDTH(RAM_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_wr_en  (ram_wr_en[b]),
        .i_wr_addr(ram_wr_addr[b]),
        .i_wr_data(ram_wr_data[b]),
        .i_rd_en  (ram_rd_en[b]),
        .i_rd_addr(ram_rd_addr[b]),
        .o_rd_data(ram_rd_data[b])
    );
  end

`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] bank_busy;
  logic [NUM_BANKS-1:0] bank_hit;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_busy[b] = hold_r[b] || (flushing_r && flush_bank_r == 1'(b));
      bank_hit[b]  = 1'b0;
      for (int w = 0; w < NUM_WORDS; w++) begin
        for (int f = 0; f < NUM_FIELDS; f++) begin
          bank_hit[b] = bank_hit[b] || inc[b][w][f] != '0;
        end
      end
    end
  end

  // Nothing counts into a bank that is being flushed or read
  a_no_event_in_busy_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) (bank_hit & bank_busy) == '0);

  a_read_held_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rd_en |-> hold_r[i_rd_bank]);

  a_read_word_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_rd_en |-> 32'(i_rd_word) < NUM_WORDS);

  a_one_flush_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_flush |-> !flushing_r && hold_r == '0);

  a_release_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_release |-> !flushing_r && !r1_valid_r);

  a_no_sweep_write_while_reading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      r1_valid_r |-> !s2_valid_r[r1_bank_r]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    a_event_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        i_event_valid[p] |-> 32'(i_event_word[p]) < NUM_WORDS && 32'(i_event_field[p]) < NUM_FIELDS);
  end
`endif

endmodule
