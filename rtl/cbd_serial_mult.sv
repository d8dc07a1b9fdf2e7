// Word-serial integer multiplier with a carry-save accumulator. The serial operand enters one word
// per cycle, most significant word first, and each word's partial products are compressed together
// with the accumulator shifted left by one word. A narrow adder then resolves the carry-save pair
// into o_result over ADD_STEPS cycles, least significant chunk first.
module cbd_serial_mult #(
    parameter int WORD_W = 8,
    parameter int SERIAL_WORDS = 7,
    parameter int MCAND_W = 32,
    parameter int ACC_W = 81,
    parameter int ADD_STEPS = 3,
    localparam int SERIAL_W = WORD_W * SERIAL_WORDS,
    localparam int WORDS_W = $clog2(SERIAL_WORDS + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_load,
    input  logic [ WORDS_W-1:0] i_words,
    input  logic [SERIAL_W-1:0] i_serial,
    input  logic [ MCAND_W-1:0] i_mcand,
    input  logic [   ACC_W-1:0] i_sum,
    input  logic [   ACC_W-1:0] i_carry,
    input  logic                i_carry_in,
    input  logic                i_shift_one,
    input  logic                i_shift_chunk,
    output logic                o_busy,
    output logic                o_done,
    output logic [   ACC_W-1:0] o_result
);

  localparam int ADD_W = ACC_W / ADD_STEPS;
  localparam int STEP_W = $clog2(ADD_STEPS + 1);
  localparam int ROWS = WORD_W + 2;

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_MULTIPLY,
    PHASE_ADD
  } phase_e;

  phase_e                phase_r;
  phase_e                phase_nxt;
  logic   [ WORDS_W-1:0] words_r;
  logic   [ WORDS_W-1:0] words_nxt;
  logic   [  STEP_W-1:0] steps_r;
  logic   [  STEP_W-1:0] steps_nxt;
  logic                  done_nxt;
  logic                  done_r;

  logic   [   ACC_W-1:0] sum_r;
  logic   [   ACC_W-1:0] sum_nxt;
  logic   [   ACC_W-1:0] carry_r;
  logic   [   ACC_W-1:0] carry_nxt;
  logic                  carry_in_r;
  logic                  carry_in_nxt;
  logic   [SERIAL_W-1:0] serial_r;
  logic   [SERIAL_W-1:0] serial_nxt;
  logic   [ MCAND_W-1:0] mcand_r;
  logic   [ MCAND_W-1:0] mcand_nxt;
  logic   [   ACC_W-1:0] result_r;
  logic   [   ACC_W-1:0] result_nxt;

  logic   [  WORD_W-1:0] word;
  logic   [   ACC_W-1:0] rows             [ROWS];
  logic   [   ACC_W-1:0] compressed_sum;
  logic   [   ACC_W-1:0] compressed_carry;
  logic   [   ADD_W-1:0] chunk;
  logic                  chunk_carry;

  // Reduce the rows to a sum and carry pair with 3:2 compressors. Taking rows from the front and
  // appending the outputs at the back gives a balanced tree rather than a chain.
  function automatic void compress(input logic [ACC_W-1:0] in_rows[ROWS],
                                   output logic [ACC_W-1:0] sum, output logic [ACC_W-1:0] carry);
    logic [ACC_W-1:0] pending[3*ROWS];
    int head;
    int tail;
    for (int i = 0; i < 3 * ROWS; i++) begin
      pending[i] = '0;
    end
    for (int i = 0; i < ROWS; i++) begin
      pending[i] = in_rows[i];
    end
    head = 0;
    tail = ROWS;
    for (int step = 0; step < ROWS - 2; step++) begin
      pending[tail] = pending[head] ^ pending[head+1] ^ pending[head+2];
      pending[tail+1] = ((pending[head] & pending[head+1]) | (pending[head] & pending[head+2]) |
                       (pending[head+1] & pending[head+2])) << 1;
      head += 3;
      tail += 2;
    end
    sum   = pending[head];
    carry = pending[head+1];
  endfunction

  // Partial products of the leading word
  assign word = serial_r[SERIAL_W-1-:WORD_W];

  always_comb begin
    rows[0] = sum_r << WORD_W;
    rows[1] = carry_r << WORD_W;
    for (int bit_index = 0; bit_index < WORD_W; bit_index++) begin
      rows[bit_index+2] = word[bit_index] ? ACC_W'(mcand_r) << bit_index : '0;
    end
    compress(rows, compressed_sum, compressed_carry);
  end

  // Final add, one chunk per cycle
  assign {chunk_carry, chunk} = {1'b0, sum_r[ADD_W-1:0]} + {1'b0, carry_r[ADD_W-1:0]} +
                                (ADD_W + 1)'(carry_in_r);

  always_comb begin
    phase_nxt    = phase_r;
    words_nxt    = words_r;
    steps_nxt    = steps_r;
    done_nxt     = 1'b0;
    sum_nxt      = sum_r;
    carry_nxt    = carry_r;
    carry_in_nxt = carry_in_r;
    serial_nxt   = serial_r;
    mcand_nxt    = mcand_r;
    result_nxt   = result_r;

    unique case (phase_r)
      PHASE_IDLE: begin
        if (i_load) begin
          sum_nxt      = i_sum;
          carry_nxt    = i_carry;
          carry_in_nxt = i_carry_in;
          serial_nxt   = i_serial;
          mcand_nxt    = i_mcand;
          words_nxt    = i_words;
          steps_nxt    = STEP_W'(ADD_STEPS);
          phase_nxt    = (i_words != '0) ? PHASE_MULTIPLY : PHASE_ADD;
        end else if (i_shift_chunk) begin
          // Right shifts of the result let the caller align a product without a barrel shifter
          result_nxt = {ADD_W'(0), result_r[ACC_W-1:ADD_W]};
        end else if (i_shift_one) begin
          result_nxt = {1'b0, result_r[ACC_W-1:1]};
        end
      end

      PHASE_MULTIPLY: begin
        sum_nxt    = compressed_sum;
        carry_nxt  = compressed_carry;
        serial_nxt = serial_r << WORD_W;
        words_nxt  = words_r - 1'b1;
        if (words_r == WORDS_W'(1)) begin
          phase_nxt = PHASE_ADD;
        end
      end

      PHASE_ADD: begin
        result_nxt   = {chunk, result_r[ACC_W-1:ADD_W]};
        sum_nxt      = sum_r >> ADD_W;
        carry_nxt    = carry_r >> ADD_W;
        carry_in_nxt = chunk_carry;
        steps_nxt    = steps_r - 1'b1;
        if (steps_r == STEP_W'(1)) begin
          phase_nxt = PHASE_IDLE;
          done_nxt  = 1'b1;
        end
      end

      default: phase_nxt = PHASE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
      words_r <= '0;
      steps_r <= '0;
      done_r  <= 1'b0;
    end else begin
      phase_r <= phase_nxt;
      words_r <= words_nxt;
      steps_r <= steps_nxt;
      done_r  <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r      <= sum_nxt;
    carry_r    <= carry_nxt;
    carry_in_r <= carry_in_nxt;
    serial_r   <= serial_nxt;
    mcand_r    <= mcand_nxt;
    result_r   <= result_nxt;
  end

  assign o_busy   = phase_r != PHASE_IDLE;
  assign o_done   = done_r;
  assign o_result = result_r;

`ifndef SYNTHESIS
  initial begin
    assert (ADD_W * ADD_STEPS == ACC_W)
    else $fatal(1, "ACC_W must split into ADD_STEPS equal chunks");
  end

  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_load || i_shift_one || i_shift_chunk) |-> !o_busy);

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_load, i_shift_one, i_shift_chunk}
  ));

  a_done_after_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && $past(
      i_rst_n
  ) |-> $past(
      phase_r == PHASE_ADD
  ) && !o_busy);
`endif

endmodule
