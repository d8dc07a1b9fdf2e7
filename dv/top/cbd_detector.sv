// Behavioral detector for one link
// verilator lint_off BLKSEQ
// verilator lint_off PROCASSINIT
module cbd_detector (
  input  logic        i_clk,
  input  longint      i_cycle,
  output logic        o_tvalid,
  input  logic        i_tready,
  output logic [63:0] o_tdata
);

  // Words to send, in strictly increasing cycles, loaded by the testbench
  longint      word_cycle[$];
  logic [63:0] word_data[$];
  int unsigned next_word = 0;

  // Words the block refused
  longint      refused_cycle[$];
  logic [63:0] refused_data[$];

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
  end

  // Each word is offered for exactly one cycle. TREADY low at that edge means the block
  // refused it, and we move on to the next word instead of holding it.
  always @(posedge i_clk) begin
    if (o_tvalid && !i_tready) begin
      refused_cycle.push_back(i_cycle);
      refused_data.push_back(o_tdata);
    end

    if (next_word < word_cycle.size() && word_cycle[next_word] == i_cycle + 1) begin
      o_tvalid <= 1'b1;
      o_tdata  <= word_data[next_word];
      next_word++;
    end else begin
      o_tvalid <= 1'b0;
    end
  end

endmodule
