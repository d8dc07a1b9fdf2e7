// Words of one detector link, built from free inputs
module formal_cbd_link_words
  import cbd_pkg::*;
  import formal_cbd_conservation_pkg::*;
#(
    parameter bit IN_ORDER  = 1'b1,
    parameter int WORDS_MAX = 4,
    parameter int OFFSET_W  = 18
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input tick_t                  i_now,
    input logic  [LATENESS_W-1:0] i_lateness,

    input logic                      i_valid,
    input word_kind_e                i_kind,
    input logic       [OFFSET_W-1:0] i_offset,
    input logic       [        61:0] i_payload,

    output logic        o_tvalid,
    input  logic        i_tready,
    output logic [63:0] o_tdata,

    output logic       o_take,
    output word_kind_e o_kind,
    output time_t      o_time,
    output logic       o_epoch_good
);

  localparam int WORDS_W = $clog2(WORDS_MAX + 1);

  logic  [WORDS_W-1:0] words_r;
  logic                has_time_r;
  time_t               last_time_r;
  logic                has_epoch_r;
  logic  [EPOCH_W-1:0] epoch_r;
  logic                epoch_due;

  // Word times stay close to local time, so the nearest-epoch extension gives them back exactly. Under
  // the contract a word is also never earlier than the previous one or than the lateness bound.
  always_comb begin
    o_time = {i_now, SUBTICK_W'(0)} + TIME_W'($signed(i_offset));
    if (IN_ORDER) begin
      o_time = time_latest(o_time, {i_now - TICK_W'(i_lateness), SUBTICK_W'(0)});
      if (has_time_r) begin
        o_time = time_latest(o_time, last_time_r);
      end
    end
  end

  assign epoch_due = has_epoch_r && o_time[TIME_W-1:LINK_TIME_W] != epoch_r;
  assign o_kind = epoch_due ? WORD_EPOCH : i_kind;
  assign o_epoch_good = epoch_due || !i_payload[0];

  always_comb begin
    case (o_kind)
      WORD_SINGLE, WORD_HEARTBEAT: begin
        o_tdata = {o_kind, i_payload[61:40], o_time[LINK_TIME_W-1:0]};
      end
      WORD_EPOCH: begin
        o_tdata = {
          o_kind, o_epoch_good ? 46'd0 : i_payload[61:16] | 46'd1, o_time[TIME_W-1:LINK_TIME_W]
        };
      end
      default: begin
        o_tdata = {o_kind, i_payload};
      end
    endcase
  end

  assign o_tvalid = i_valid && words_r < WORDS_W'(WORDS_MAX);
  assign o_take   = o_tvalid && i_tready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      words_r     <= '0;
      has_time_r  <= 1'b0;
      last_time_r <= '0;
      has_epoch_r <= 1'b0;
      epoch_r     <= '0;
    end else if (o_take) begin
      words_r <= words_r + WORDS_W'(1);
      if (o_kind == WORD_SINGLE || o_kind == WORD_HEARTBEAT) begin
        has_time_r  <= 1'b1;
        last_time_r <= o_time;
      end
      if (o_kind == WORD_EPOCH && o_epoch_good) begin
        has_epoch_r <= 1'b1;
        epoch_r     <= o_time[TIME_W-1:LINK_TIME_W];
      end
    end
  end

endmodule
