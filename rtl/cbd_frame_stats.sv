// Frame statistics and frame record builder
//
// The sorter's statistics events count per module and bank in a swept counter bank, so the open
// frame keeps counting while the closed one is read. When the accountant hands over a closed frame,
// we flush our own bank, fetch the decay factor, and walk every counter of the frame once: the
// accountant's counters raw, our four statistics raw and corrected. Records that the frame ring
// cannot take are dropped with the rest of their frame, because the builder never waits on the host.
module cbd_frame_stats
  import cbd_pkg::*;
#(
  parameter int NUM_LINKS = 32
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  logic                                 i_start,

  // Statistics events
  input  stat_event_t [SORTER_STAT_PORTS-1:0]  i_stats,

  // Closed frame from the accountant
  input  logic                                 i_frame_ready,
  input  frame_desc_t                          i_frame_desc,
  output logic                                 o_rd_en,
  output logic                                 o_rd_global,
  output logic [LINK_W-1:0]                    o_rd_module,
  output logic [3:0]                           o_rd_counter,
  input  logic                                 i_rd_valid,
  input  logic [COUNT_W-1:0]                   i_rd_data,

  // Decay corrector
  output logic                                 o_decay_start,
  output frame_desc_t                          o_decay_desc,
  input  logic                                 i_factor_valid,
  input  decay_factor_t                        i_factor,
  output logic                                 o_count_valid,
  input  logic                                 i_count_ready,
  output logic [COUNT_W-1:0]                   o_count,
  input  logic                                 i_corr_valid,
  input  logic [CORR_W-1:0]                    i_corr,

  // Frame records to the DMA
  output logic                                 o_rec_valid,
  input  logic                                 i_rec_ready,
  output logic [RECORD_W-1:0]                  o_rec,
  output logic                                 o_rec_lost,
  output logic                                 o_frame_written,
  output logic                                 o_frame_done
);

  localparam int MODULE_IDX_W = (NUM_LINKS > 1) ? $clog2(NUM_LINKS) : 1;
  localparam int LOST_W = FRAME_IDX_W;
  localparam int REC_COUNT_W = 16;

  // Sweep period is NUM_LINKS cycles and every port can add its largest count each cycle.
  localparam int STAT_ACC_W = $clog2(NUM_LINKS * SORTER_STAT_PORTS * ((1 << STAT_COUNT_W) - 1) + 1);

  localparam logic [3:0] LAST_MODULE_COUNTER = 4'(NUM_MODULE_COUNTERS - 1);
  localparam logic [1:0] LAST_STAT = 2'(STAT_MULTIPLES);
  localparam logic [3:0] LAST_GLOBAL = 4'(GCNT_LOST_BUS);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_PREPARE,
    ST_HEADER,
    ST_TIMES,
    ST_COUNTER_READ,
    ST_COUNTER_WAIT,
    ST_STAT_READ,
    ST_STAT_WAIT,
    ST_STAT_CORRECT,
    ST_STAT_PRODUCT,
    ST_GLOBAL_READ,
    ST_GLOBAL_WAIT,
    ST_TRAILER,
    ST_FINISH
  } state_e;

  // Builder state
  state_e                  state_r;
  state_e                  state_nxt;
  frame_desc_t             desc_r;
  decay_factor_t           factor_r;
  logic                    factor_seen_r;
  logic                    flush_seen_r;
  logic [MODULE_IDX_W-1:0] module_r;
  logic [3:0]              item_r;
  logic [COUNT_W-1:0]      raw_r;
  logic                    dropping_r;
  logic [LOST_W-1:0]       lost_r;
  logic [REC_COUNT_W-1:0]  written_r;

  // Record emission
  logic                    emit;
  logic [RECORD_W-1:0]     emit_record;
  logic                    emit_taken;
  logic                    emit_dropped;
  logic                    emit_header;
  logic                    emit_trailer;

  // Statistics bank
  logic [SORTER_STAT_PORTS-1:0]                    event_valid;
  logic [SORTER_STAT_PORTS-1:0]                    event_bank;
  logic [SORTER_STAT_PORTS-1:0][MODULE_IDX_W-1:0]  event_word;
  logic [SORTER_STAT_PORTS-1:0][1:0]               event_field;
  logic [SORTER_STAT_PORTS-1:0][STAT_COUNT_W-1:0]  event_count;
  logic                                            bank_flush;
  logic                                            bank_flush_done;
  logic                                            bank_release;
  logic                                            bank_rd_en;
  logic                                            bank_rd_valid;
  logic [COUNT_W-1:0]                              bank_rd_data;

  // Statistics events
  always_comb begin
    for (int p = 0; p < SORTER_STAT_PORTS; p++) begin
      event_valid[p] = i_stats[p].valid;
      event_bank[p]  = i_stats[p].slot.bank;
      event_word[p]  = MODULE_IDX_W'(i_stats[p].module_id);
      event_field[p] = 2'(i_stats[p].kind);
      event_count[p] = i_stats[p].count;
    end
  end

  cbd_counter_bank #(
    .NUM_WORDS   (NUM_LINKS),
    .NUM_FIELDS  (NUM_STAT_KINDS),
    .NUM_PORTS   (SORTER_STAT_PORTS),
    .PORT_COUNT_W(STAT_COUNT_W),
    .DIRECT_W    (1),
    .ACC_W       (STAT_ACC_W),
    .COUNTER_W   (COUNT_W)
  ) u_bank (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_clear      (i_start),
    .i_event_valid(event_valid),
    .i_event_bank (event_bank),
    .i_event_word (event_word),
    .i_event_field(event_field),
    .i_event_count(event_count),
    .i_direct     ('0),
    .i_flush      (bank_flush),
    .i_flush_bank (i_frame_desc.index[0]),
    .o_flush_done (bank_flush_done),
    .i_release    (bank_release),
    .i_rd_en      (bank_rd_en),
    .i_rd_bank    (desc_r.index[0]),
    .i_rd_word    (module_r),
    .i_rd_field   (item_r[1:0]),
    .o_rd_valid   (bank_rd_valid),
    .o_rd_data    (bank_rd_data)
  );

  // Records of the frame
  function automatic logic [RECORD_W-1:0] counter_record(record_kind_e kind, logic [LINK_W-1:0] module_id,
                                                         logic [4:0] item, logic [CORR_W-1:0] corrected,
                                                         logic [COUNT_W-1:0] raw);
    counter_record_t record;
    record           = '0;
    record.kind      = kind;
    record.module_id = module_id;
    record.item      = item;
    record.corrected = corrected;
    record.raw       = raw;
    return record;
  endfunction

  always_comb begin
    frame_header_t  header;
    frame_times_t   times;
    frame_trailer_t trailer;

    header              = '0;
    header.kind         = REC_FRAME_HEADER;
    header.lost_records = lost_r;
    header.truncated    = desc_r.truncated;
    header.index        = desc_r.index;
    header.start        = desc_r.start;

    times             = '0;
    times.kind        = REC_FRAME_TIMES;
    times.factor_exp  = factor_r.exp;
    times.factor_mant = factor_r.mant;
    times.length      = desc_r.length;

    trailer         = '0;
    trailer.kind    = REC_FRAME_TRAILER;
    trailer.index   = desc_r.index;
    trailer.records = written_r + REC_COUNT_W'(1);

    emit         = 1'b0;
    emit_record  = '0;
    emit_header  = 1'b0;
    emit_trailer = 1'b0;
    case (state_r)
      ST_HEADER: begin
        emit        = 1'b1;
        emit_record = header;
        emit_header = 1'b1;
      end
      ST_TIMES: begin
        emit        = 1'b1;
        emit_record = times;
      end
      ST_COUNTER_WAIT: begin
        emit        = i_rd_valid;
        emit_record = counter_record(REC_MODULE_COUNTER, LINK_W'(module_r), 5'(item_r), '0, i_rd_data);
      end
      ST_STAT_PRODUCT: begin
        emit        = i_corr_valid;
        emit_record = counter_record(REC_MODULE_COUNTER, LINK_W'(module_r), 5'(ITEM_STAT_SINGLES) + 5'(item_r),
                                     i_corr, raw_r);
      end
      ST_GLOBAL_WAIT: begin
        emit        = i_rd_valid;
        emit_record = counter_record(REC_GLOBAL_COUNTER, '0, 5'(item_r), '0, i_rd_data);
      end
      ST_TRAILER: begin
        emit         = 1'b1;
        emit_record  = trailer;
        emit_trailer = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Once one record of a frame is dropped, the rest of that frame follows it. A record is offered
  // only in a cycle the DMA can take it, so nothing is withdrawn after being offered.
  assign emit_taken   = emit && !dropping_r && i_rec_ready;
  assign emit_dropped = emit && !emit_taken;

  assign o_rec_valid = emit_taken;
  assign o_rec       = emit_record;

  // Sequencing
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_frame_ready) begin
          state_nxt = ST_PREPARE;
        end
      end
      ST_PREPARE: begin
        if ((flush_seen_r || bank_flush_done) && (factor_seen_r || i_factor_valid)) begin
          state_nxt = ST_HEADER;
        end
      end
      ST_HEADER: begin
        state_nxt = ST_TIMES;
      end
      ST_TIMES: begin
        state_nxt = ST_COUNTER_READ;
      end
      ST_COUNTER_READ: begin
        state_nxt = ST_COUNTER_WAIT;
      end
      ST_COUNTER_WAIT: begin
        if (i_rd_valid) begin
          state_nxt = (item_r == LAST_MODULE_COUNTER) ? ST_STAT_READ : ST_COUNTER_READ;
        end
      end
      ST_STAT_READ: begin
        state_nxt = ST_STAT_WAIT;
      end
      ST_STAT_WAIT: begin
        if (bank_rd_valid) begin
          state_nxt = ST_STAT_CORRECT;
        end
      end
      ST_STAT_CORRECT: begin
        if (i_count_ready) begin
          state_nxt = ST_STAT_PRODUCT;
        end
      end
      ST_STAT_PRODUCT: begin
        if (i_corr_valid) begin
          if (item_r[1:0] != LAST_STAT) begin
            state_nxt = ST_STAT_READ;
          end else if (module_r != MODULE_IDX_W'(NUM_LINKS - 1)) begin
            state_nxt = ST_COUNTER_READ;
          end else begin
            state_nxt = ST_GLOBAL_READ;
          end
        end
      end
      ST_GLOBAL_READ: begin
        state_nxt = ST_GLOBAL_WAIT;
      end
      ST_GLOBAL_WAIT: begin
        if (i_rd_valid) begin
          state_nxt = (item_r == LAST_GLOBAL) ? ST_TRAILER : ST_GLOBAL_READ;
        end
      end
      ST_TRAILER: begin
        state_nxt = ST_FINISH;
      end
      ST_FINISH: begin
        state_nxt = ST_IDLE;
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      state_r       <= ST_IDLE;
      factor_seen_r <= 1'b0;
      flush_seen_r  <= 1'b0;
      module_r      <= '0;
      item_r        <= '0;
      dropping_r    <= 1'b0;
      lost_r        <= '0;
      written_r     <= '0;
    end else begin
      state_r <= state_nxt;

      if (state_r == ST_IDLE && i_frame_ready) begin
        factor_seen_r <= 1'b0;
        flush_seen_r  <= 1'b0;
        module_r      <= '0;
        item_r        <= '0;
        dropping_r    <= 1'b0;
        written_r     <= '0;
      end
      if (i_factor_valid) begin
        factor_seen_r <= 1'b1;
      end
      if (bank_flush_done) begin
        flush_seen_r <= 1'b1;
      end

      // Item walk
      if (state_r == ST_COUNTER_WAIT && i_rd_valid) begin
        item_r <= (item_r == LAST_MODULE_COUNTER) ? 4'd0 : item_r + 4'd1;
      end
      if (state_r == ST_STAT_PRODUCT && i_corr_valid) begin
        item_r <= '0;
        if (item_r[1:0] == LAST_STAT) begin
          module_r <= module_r + MODULE_IDX_W'(1);
        end else begin
          item_r <= item_r + 4'd1;
        end
      end
      if (state_r == ST_GLOBAL_WAIT && i_rd_valid) begin
        item_r <= item_r + 4'd1;
      end

      // Record accounting
      if (emit_taken) begin
        written_r <= written_r + REC_COUNT_W'(1);
      end
      if (emit_dropped) begin
        dropping_r <= 1'b1;
      end
      if (emit_taken && emit_header) begin
        lost_r <= '0;
      end else if (emit_dropped && lost_r != '1) begin
        lost_r <= lost_r + LOST_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_frame_ready) begin
      desc_r <= i_frame_desc;
    end
    if (i_factor_valid) begin
      factor_r <= i_factor;
    end
    if (state_r == ST_STAT_WAIT && bank_rd_valid) begin
      raw_r <= bank_rd_data;
    end
  end

  // Counter bank and accountant reads
  assign bank_flush   = (state_r == ST_IDLE) && i_frame_ready && i_rst_n;
  assign bank_release = (state_r == ST_FINISH);
  assign bank_rd_en   = (state_r == ST_STAT_READ);

  assign o_rd_en      = (state_r == ST_COUNTER_READ) || (state_r == ST_GLOBAL_READ);
  assign o_rd_global  = (state_r == ST_GLOBAL_READ);
  assign o_rd_module  = LINK_W'(module_r);
  assign o_rd_counter = item_r;

  // Decay corrector
  assign o_decay_start = (state_r == ST_IDLE) && i_frame_ready;
  assign o_decay_desc  = (state_r == ST_IDLE) ? i_frame_desc : desc_r;
  assign o_count_valid = (state_r == ST_STAT_CORRECT);
  assign o_count       = raw_r;

  // Status
  assign o_rec_lost      = emit_dropped;
  assign o_frame_written = emit_taken && emit_trailer;
  assign o_frame_done    = (state_r == ST_FINISH);

`ifndef SYNTHESIS
  a_ready_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_frame_ready |-> state_r == ST_IDLE);

  a_one_read_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      o_rd_en |=> !o_rd_en);

  a_counter_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_rd_valid |-> state_r == ST_COUNTER_WAIT || state_r == ST_GLOBAL_WAIT);

  a_product_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      i_corr_valid |-> state_r == ST_STAT_PRODUCT);

  a_stat_field_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
      state_r == ST_STAT_READ |-> item_r <= 4'(LAST_STAT));
`endif

endmodule
