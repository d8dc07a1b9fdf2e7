// Stand-in for the accountant's frame sequencer, as free as the close handshake allows
module formal_cbd_frame_view
  import cbd_pkg::*;
  import formal_cbd_conservation_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          i_started,
    input logic          i_view_go,
    input logic    [1:0] i_close_lag,
    input logic          i_close_inserted,
    input logic          i_close_marker,
    input tick_t         i_now,
    input bounds_t       i_bound,

    output frame_view_t                  o_view,
    output logic        [   FRAME_W-1:0] o_frame,
    output logic                         o_close_idle,
    output logic                         o_close_pending,
    output logic                         o_flushing,
    output logic                         o_advance,
    output logic        [NUM_FRAMES-1:0] o_frame_open,
    output logic                         o_close_order_ok
);

  localparam int LAG_W = 3;
  localparam int DRAIN_W = $clog2(EVENT_DRAIN_CYCLES + 1);

  typedef enum logic [1:0] {
    CLOSE_IDLE,
    CLOSE_MARKER,
    CLOSE_DRAIN,
    CLOSE_FLUSH
  } close_state_e;

  close_state_e               close_state_r;
  logic                       running_r;
  logic         [FRAME_W-1:0] frame_r;
  logic                       closing_r;
  logic         [  LAG_W-1:0] lag_r;
  logic         [DRAIN_W-1:0] drain_r;

  // Closing shows 1 to 4 cycles after the marker is inserted, the closing bank is flushed
  // EVENT_DRAIN_CYCLES after the sorter lets the marker out, and the view advances at any later cycle.
  assign o_advance = close_state_r == CLOSE_FLUSH && i_view_go &&
      frame_r < FRAME_W'(NUM_FRAMES - 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      close_state_r <= CLOSE_IDLE;
      running_r     <= 1'b0;
      frame_r       <= '0;
      closing_r     <= 1'b0;
      lag_r         <= '0;
      drain_r       <= '0;
    end else begin
      // Running rises right after the start, not on a free cycle, because the first word of a run
      // takes its slot four cycles after the start
      if (i_started && !running_r) begin
        running_r <= 1'b1;
      end

      if (lag_r != '0) begin
        lag_r <= lag_r - LAG_W'(1);
        if (lag_r == LAG_W'(1)) begin
          closing_r <= 1'b1;
        end
      end

      case (close_state_r)
        CLOSE_IDLE: begin
          if (i_close_inserted) begin
            close_state_r <= CLOSE_MARKER;
            lag_r         <= LAG_W'(i_close_lag) + LAG_W'(1);
          end
        end

        CLOSE_MARKER: begin
          if (i_close_marker) begin
            close_state_r <= CLOSE_DRAIN;
            drain_r       <= DRAIN_W'(EVENT_DRAIN_CYCLES - 1);
          end
        end

        CLOSE_DRAIN: begin
          if (drain_r == '0) begin
            close_state_r <= CLOSE_FLUSH;
          end else begin
            drain_r <= drain_r - DRAIN_W'(1);
          end
        end

        default: begin
          if (o_advance) begin
            close_state_r <= CLOSE_IDLE;
            frame_r       <= frame_r + FRAME_W'(1);
            closing_r     <= 1'b0;
          end
        end
      endcase
    end
  end

  always_comb begin
    o_view = '0;
    if (running_r) begin
      o_view.running       = 1'b1;
      o_view.index         = FRAME_IDX_W'(frame_r);
      o_view.start         = i_bound[frame_r];
      o_view.mid           = i_bound[frame_r+1];
      o_view.stop          = i_bound[frame_r+2];
      o_view.closing       = closing_r;
      o_view.release_limit = i_bound[frame_r+2];
      o_view.now_bank      = tick_before(i_now, o_view.mid) ? frame_r[0] : !frame_r[0];
    end
  end

  always_comb begin
    for (int f = 0; f < NUM_FRAMES; f++) begin
      o_frame_open[f] = running_r &&
          ((FRAME_W'(f) == frame_r && !closing_r) || FRAME_W'(f) == frame_r + FRAME_W'(1));
    end
  end

  assign o_frame = frame_r;
  assign o_close_idle = running_r && close_state_r == CLOSE_IDLE;
  assign o_close_pending = close_state_r == CLOSE_MARKER;
  assign o_flushing = close_state_r == CLOSE_FLUSH;
  assign o_close_order_ok = (!i_close_inserted || o_close_idle) &&
      (!i_close_marker || close_state_r == CLOSE_MARKER);

endmodule
