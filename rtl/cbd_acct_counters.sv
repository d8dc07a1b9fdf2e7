// Loss and busy counters of the accountant. Lane-fed counters, stream-fed counters and the global
// counters each sit in their own counter bank, so a burst on one side never delays the sweep of
// another. Events are registered once, decoded into bank, row and field, and a range slot turns
// an outcome into CNT_RANGE. Reads go to the bank of the closed frame and take three cycles.
module cbd_acct_counters
  import cbd_pkg::*;
#(
    parameter int NUM_LINKS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input lane_event_t   [         NUM_LINKS-1:0] i_lane,
    input stream_event_t                          i_merge_event,
    input stream_event_t [SORTER_EVENT_PORTS-1:0] i_sorter_events,
    input logic                                   i_sorter_stall,
    input record_loss_t                           i_sorter_loss,
    input logic                                   i_dma_stall,
    input record_loss_t                           i_dma_loss,
    input logic                                   i_running,
    input logic                                   i_now_bank,

    input  logic i_flush,
    input  logic i_flush_bank,
    output logic o_flush_done,
    input  logic i_release,

    input  logic               i_rd_en,
    input  logic               i_rd_bank,
    input  logic               i_rd_global,
    input  logic [ LINK_W-1:0] i_rd_module,
    input  logic [        3:0] i_rd_counter,
    output logic               o_rd_valid,
    output logic [COUNT_W-1:0] o_rd_data
);

  localparam int NUM_BANKS = 2;
  localparam int MODULE_W = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;

  // Lane counters, one row per module
  localparam int LANE_FIELDS = 5;
  localparam int LANE_FIELD_W = 3;
  localparam int LANE_OVERFLOW = 0;
  localparam int LANE_ORDER = 1;
  localparam int LANE_DEAD = 2;
  localparam int LANE_FULL = 3;
  localparam int LANE_SILENT = 4;

  // Stream counters, one row per module, fields CNT_LATE to CNT_DELAY_SKIP
  localparam int STREAM_PORTS = 1 + SORTER_EVENT_PORTS;
  localparam int STREAM_FIELDS = int'(CNT_DELAY_SKIP) - int'(CNT_LATE) + 1;
  localparam int STREAM_FIELD_W = $clog2(STREAM_FIELDS);
  localparam int STREAM_RANGE = int'(CNT_RANGE) - int'(CNT_LATE);

  // Global counters, one row
  localparam int GLOBAL_PORTS = 2;
  localparam int GLOBAL_FIELD_W = 3;

  // Every row is swept once per NUM_LINKS cycles, so an accumulator must hold NUM_LINKS cycles
  // of its largest increment. The global row is swept every cycle.
  localparam int SWEEP_PERIOD = NUM_LINKS;
  localparam int LANE_ACC_W = $clog2(SWEEP_PERIOD + 1);
  localparam int DEAD_ACC_W = $clog2(SWEEP_PERIOD * (2 ** DEAD_W - 1) + 1);
  localparam int STREAM_ACC_W = $clog2(SWEEP_PERIOD * (STREAM_PORTS + 1) + 1);
  localparam int GLOBAL_ACC_W = $clog2(GLOBAL_PORTS * (2 ** LOST_COUNT_W - 1) + 1);
  localparam logic [LANE_FIELDS-1:0] LANE_WIDE = LANE_FIELDS'(1 << LANE_DEAD);

  // Busy ticks of a cycle meet the frame decision for its local time, which the sequencer gives
  // NOW_SLOT_DELAY cycles after the cycle. Silent ticks leave the ingress SILENT_TICK_DELAY cycles
  // after their cycle, and DMA stall ticks one cycle after.
  localparam int NOW_SLOT_DELAY = 2;
  localparam int SILENT_TICK_DELAY = 6;
  localparam int DMA_STALL_DELAY = 1;
  localparam int SILENT_WAIT = SILENT_TICK_DELAY - NOW_SLOT_DELAY;
  localparam int STALL_WAIT = NOW_SLOT_DELAY + 1;
  localparam int DMA_STALL_WAIT = STALL_WAIT - DMA_STALL_DELAY;

  localparam int READ_LANE = 0;
  localparam int READ_STREAM = 1;
  localparam int READ_GLOBAL = 2;
  localparam int NUM_READERS = 3;

  // Input registers
  lane_event_t   [   NUM_LINKS-1:0] lane_r;
  stream_event_t [STREAM_PORTS-1:0] stream_r;
  record_loss_t  [GLOBAL_PORTS-1:0] loss_r;
  logic                             running_r;
  logic                             now_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      lane_r     <= '0;
      stream_r   <= '0;
      loss_r     <= '0;
      running_r  <= 1'b0;
      now_bank_r <= 1'b0;
    end else begin
      lane_r     <= i_lane;
      stream_r   <= {i_sorter_events, i_merge_event};
      loss_r     <= {i_dma_loss, i_sorter_loss};
      running_r  <= i_running;
      now_bank_r <= i_now_bank;
    end
  end

  // Busy tick alignment
  logic [NOW_SLOT_DELAY-1:0][NUM_LINKS-1:0] full_wait_r;
  logic [    STALL_WAIT-1:0]                sorter_stall_wait_r;
  logic [DMA_STALL_WAIT-1:0]                dma_stall_wait_r;
  logic [   SILENT_WAIT-1:0]                silent_running_r;
  logic [   SILENT_WAIT-1:0]                silent_bank_r;
  logic [     NUM_LINKS-1:0]                full_tick;
  logic [     NUM_LINKS-1:0]                silent_tick;
  logic                                     sorter_stall_tick;
  logic                                     dma_stall_tick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      full_wait_r         <= '0;
      sorter_stall_wait_r <= '0;
      dma_stall_wait_r    <= '0;
      silent_running_r    <= '0;
      silent_bank_r       <= '0;
    end else begin
      for (int m = 0; m < NUM_LINKS; m++) begin
        full_wait_r[0][m] <= lane_r[m].fifo_full;
      end
      for (int d = 1; d < NOW_SLOT_DELAY; d++) begin
        full_wait_r[d] <= full_wait_r[d-1];
      end
      sorter_stall_wait_r <= {sorter_stall_wait_r[STALL_WAIT-2:0], i_sorter_stall};
      dma_stall_wait_r    <= {dma_stall_wait_r[DMA_STALL_WAIT-2:0], i_dma_stall};
      silent_running_r    <= {silent_running_r[SILENT_WAIT-2:0], running_r};
      silent_bank_r       <= {silent_bank_r[SILENT_WAIT-2:0], now_bank_r};
    end
  end

  always_comb begin
    for (int m = 0; m < NUM_LINKS; m++) begin
      full_tick[m]   = full_wait_r[NOW_SLOT_DELAY-1][m];
      silent_tick[m] = lane_r[m].silent;
    end
    sorter_stall_tick = sorter_stall_wait_r[STALL_WAIT-1];
    dma_stall_tick    = dma_stall_wait_r[DMA_STALL_WAIT-1];
  end

  // Lane decode
  logic [NUM_BANKS-1:0][NUM_LINKS-1:0][  LANE_FIELDS-1:0][DEAD_W-1:0] lane_direct;
  logic [NUM_BANKS-1:0][NUM_LINKS-1:0][STREAM_FIELDS-1:0][       0:0] range_direct;

  always_comb begin
    lane_direct  = '0;
    range_direct = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int m = 0; m < NUM_LINKS; m++) begin
        logic drop_here;
        logic dead_here;
        logic full_here;
        logic silent_here;
        drop_here = lane_r[m].drop_valid && lane_r[m].drop_slot.bank == 1'(b);
        dead_here = lane_r[m].dead_valid && lane_r[m].dead_slot.bank == 1'(b);
        full_here = running_r && now_bank_r == 1'(b) && full_tick[m];
        silent_here = silent_running_r[SILENT_WAIT-1] && silent_bank_r[SILENT_WAIT-1] == 1'(b) &&
            silent_tick[m];

        range_direct[b][m][STREAM_RANGE] = drop_here && lane_r[m].drop_slot.range;
        lane_direct[b][m][LANE_OVERFLOW] = DEAD_W'(drop_here && !lane_r[m].drop_slot.range &&
            lane_r[m].drop_outcome == CNT_OVERFLOW);
        lane_direct[b][m][LANE_ORDER]    = DEAD_W'(drop_here && !lane_r[m].drop_slot.range &&
            lane_r[m].drop_outcome == CNT_ORDER);
        lane_direct[b][m][LANE_DEAD] = dead_here ? lane_r[m].dead_ticks : '0;
        lane_direct[b][m][LANE_FULL] = DEAD_W'(full_here);
        lane_direct[b][m][LANE_SILENT] = DEAD_W'(silent_here);
      end
    end
  end

  // Stream decode, with range substitution except for skipped delayed windows
  logic [STREAM_PORTS-1:0]                     stream_valid;
  logic [STREAM_PORTS-1:0]                     stream_bank;
  logic [STREAM_PORTS-1:0][      MODULE_W-1:0] stream_word;
  logic [STREAM_PORTS-1:0][STREAM_FIELD_W-1:0] stream_field;
  logic [STREAM_PORTS-1:0][               0:0] stream_count;

  always_comb begin
    for (int p = 0; p < STREAM_PORTS; p++) begin
      stream_valid[p] = stream_r[p].valid && stream_r[p].counter >= CNT_LATE &&
          stream_r[p].counter <= CNT_DELAY_SKIP;
      stream_bank[p] = stream_r[p].slot.bank;
      stream_word[p] = MODULE_W'(stream_r[p].module_id);
      stream_count[p] = 1'b1;
      if (stream_r[p].slot.range && stream_r[p].counter != CNT_DELAY_SKIP) begin
        stream_field[p] = STREAM_FIELD_W'(STREAM_RANGE);
      end else begin
        stream_field[p] = STREAM_FIELD_W'(stream_r[p].counter - CNT_LATE);
      end
    end
  end

  // Global decode
  logic [GLOBAL_PORTS-1:0]                                                   loss_valid;
  logic [GLOBAL_PORTS-1:0]                                                   loss_bank;
  logic [GLOBAL_PORTS-1:0][               0:0]                               loss_word;
  logic [GLOBAL_PORTS-1:0][GLOBAL_FIELD_W-1:0]                               loss_field;
  logic [GLOBAL_PORTS-1:0][  LOST_COUNT_W-1:0]                               loss_count;
  logic [   NUM_BANKS-1:0][               0:0][NUM_GLOBAL_COUNTERS-1:0][0:0] stall_direct;

  always_comb begin
    for (int p = 0; p < GLOBAL_PORTS; p++) begin
      loss_valid[p] = loss_r[p].valid && loss_r[p].reason != 2'd3;
      loss_bank[p]  = loss_r[p].slot.bank;
      loss_word[p]  = 1'b0;
      loss_count[p] = loss_r[p].count;
      case (loss_r[p].reason)
        LOST_RING: loss_field[p] = GCNT_LOST_RING;
        LOST_BUS:  loss_field[p] = GCNT_LOST_BUS;
        default:   loss_field[p] = GCNT_LOST_BUFFER;
      endcase
    end

    stall_direct = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      stall_direct[b][0][GCNT_SORTER_STALL] = running_r && now_bank_r == 1'(b) && sorter_stall_tick;
      stall_direct[b][0][GCNT_DMA_STALL] = running_r && now_bank_r == 1'(b) && dma_stall_tick;
    end
  end

  // Read decode
  logic [   NUM_READERS-1:0]              read_select;
  logic [  LANE_FIELD_W-1:0]              read_lane_field;
  logic [STREAM_FIELD_W-1:0]              read_stream_field;
  logic [   NUM_READERS-1:0]              reader_valid;
  logic [   NUM_READERS-1:0][COUNT_W-1:0] reader_data;
  logic [               1:0]              empty_read_r;
  logic                                   rd_valid_r;
  logic [       COUNT_W-1:0]              rd_data_r;

  always_comb begin
    read_select       = '0;
    read_lane_field   = '0;
    read_stream_field = STREAM_FIELD_W'(i_rd_counter - 4'(CNT_LATE));
    if (32'(i_rd_module) >= NUM_LINKS && !i_rd_global) begin
      read_select = '0;
    end else if (i_rd_global) begin
      read_select[READ_GLOBAL] = i_rd_en && i_rd_counter < 4'(NUM_GLOBAL_COUNTERS);
    end else begin
      case (i_rd_counter)
        CNT_OVERFLOW: begin
          read_select[READ_LANE] = i_rd_en;
          read_lane_field        = LANE_FIELD_W'(LANE_OVERFLOW);
        end
        CNT_ORDER: begin
          read_select[READ_LANE] = i_rd_en;
          read_lane_field        = LANE_FIELD_W'(LANE_ORDER);
        end
        CNT_DEAD_TICKS: begin
          read_select[READ_LANE] = i_rd_en;
          read_lane_field        = LANE_FIELD_W'(LANE_DEAD);
        end
        CNT_FULL_TICKS: begin
          read_select[READ_LANE] = i_rd_en;
          read_lane_field        = LANE_FIELD_W'(LANE_FULL);
        end
        CNT_SILENT_TICKS: begin
          read_select[READ_LANE] = i_rd_en;
          read_lane_field        = LANE_FIELD_W'(LANE_SILENT);
        end
        4'd15: begin
          read_select = '0;
        end
        default: begin
          read_select[READ_STREAM] = i_rd_en;
        end
      endcase
    end
  end

  // Counter banks
  logic [NUM_READERS-1:0] flush_done;
  logic [NUM_READERS-1:0] flush_seen_r;

  cbd_counter_bank #(
      .NUM_WORDS   (NUM_LINKS),
      .NUM_FIELDS  (LANE_FIELDS),
      .NUM_PORTS   (1),
      .PORT_COUNT_W(1),
      .DIRECT_W    (DEAD_W),
      .ACC_W       (LANE_ACC_W),
      .WIDE_ACC_W  (DEAD_ACC_W),
      .WIDE_FIELDS (LANE_WIDE),
      .COUNTER_W   (COUNT_W)
  ) u_lane_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_event_valid(1'b0),
      .i_event_bank (1'b0),
      .i_event_word ('0),
      .i_event_field('0),
      .i_event_count(1'b0),
      .i_direct     (lane_direct),
      .i_flush      (i_flush),
      .i_flush_bank (i_flush_bank),
      .o_flush_done (flush_done[READ_LANE]),
      .i_release    (i_release),
      .i_rd_en      (read_select[READ_LANE]),
      .i_rd_bank    (i_rd_bank),
      .i_rd_word    (MODULE_W'(i_rd_module)),
      .i_rd_field   (read_lane_field),
      .o_rd_valid   (reader_valid[READ_LANE]),
      .o_rd_data    (reader_data[READ_LANE])
  );

  cbd_counter_bank #(
      .NUM_WORDS   (NUM_LINKS),
      .NUM_FIELDS  (STREAM_FIELDS),
      .NUM_PORTS   (STREAM_PORTS),
      .PORT_COUNT_W(1),
      .DIRECT_W    (1),
      .ACC_W       (STREAM_ACC_W),
      .COUNTER_W   (COUNT_W)
  ) u_stream_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_event_valid(stream_valid),
      .i_event_bank (stream_bank),
      .i_event_word (stream_word),
      .i_event_field(stream_field),
      .i_event_count(stream_count),
      .i_direct     (range_direct),
      .i_flush      (i_flush),
      .i_flush_bank (i_flush_bank),
      .o_flush_done (flush_done[READ_STREAM]),
      .i_release    (i_release),
      .i_rd_en      (read_select[READ_STREAM]),
      .i_rd_bank    (i_rd_bank),
      .i_rd_word    (MODULE_W'(i_rd_module)),
      .i_rd_field   (read_stream_field),
      .o_rd_valid   (reader_valid[READ_STREAM]),
      .o_rd_data    (reader_data[READ_STREAM])
  );

  cbd_counter_bank #(
      .NUM_WORDS   (1),
      .NUM_FIELDS  (NUM_GLOBAL_COUNTERS),
      .NUM_PORTS   (GLOBAL_PORTS),
      .PORT_COUNT_W(LOST_COUNT_W),
      .DIRECT_W    (1),
      .ACC_W       (GLOBAL_ACC_W),
      .COUNTER_W   (COUNT_W)
  ) u_global_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (i_clear),
      .i_event_valid(loss_valid),
      .i_event_bank (loss_bank),
      .i_event_word (loss_word),
      .i_event_field(loss_field),
      .i_event_count(loss_count),
      .i_direct     (stall_direct),
      .i_flush      (i_flush),
      .i_flush_bank (i_flush_bank),
      .o_flush_done (flush_done[READ_GLOBAL]),
      .i_release    (i_release),
      .i_rd_en      (read_select[READ_GLOBAL]),
      .i_rd_bank    (i_rd_bank),
      .i_rd_word    (1'b0),
      .i_rd_field   (i_rd_counter[GLOBAL_FIELD_W-1:0]),
      .o_rd_valid   (reader_valid[READ_GLOBAL]),
      .o_rd_data    (reader_data[READ_GLOBAL])
  );

  // Flush completes when every bank has swept its closed half
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_flush) begin
      flush_seen_r <= '0;
    end else if ((flush_seen_r | flush_done) == '1) begin
      flush_seen_r <= '0;
    end else begin
      flush_seen_r <= flush_seen_r | flush_done;
    end
  end

  assign o_flush_done = (flush_seen_r | flush_done) == '1;

  // Read result, zero for a counter that does not exist
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      empty_read_r <= '0;
      rd_valid_r   <= 1'b0;
    end else begin
      empty_read_r <= {empty_read_r[0], i_rd_en && read_select == '0};
      rd_valid_r   <= reader_valid != '0 || empty_read_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    rd_data_r <= '0;
    for (int r = 0; r < NUM_READERS; r++) begin
      if (reader_valid[r]) begin
        rd_data_r <= reader_data[r];
      end
    end
  end

  assign o_rd_valid = rd_valid_r;
  assign o_rd_data  = rd_data_r;

`ifndef SYNTHESIS
  // Only lane events carry overflow and order, and only stream events the other outcomes
  for (genvar p = 0; p < STREAM_PORTS; p++) begin : g_stream_check
    a_stream_counter_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        stream_r[p].valid |-> stream_valid[p]);
  end

  for (genvar m = 0; m < NUM_LINKS; m++) begin : g_lane_check
    a_lane_outcome_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        lane_r[m].drop_valid |->
        lane_r[m].drop_outcome == CNT_OVERFLOW || lane_r[m].drop_outcome == CNT_ORDER);
  end

  for (genvar p = 0; p < GLOBAL_PORTS; p++) begin : g_loss_check
    a_loss_reason_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
        loss_r[p].valid |-> loss_valid[p]);
  end

  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) $onehot0(reader_valid));
`endif

endmodule
