// Register file of the control unit: decode, the direct, shadow and active registers, status
// counters and interrupts. A read is decoded in the cycle after its request and answered in the
// next. A write is committed two cycles after its request, and every refusal (partial strobe,
// unmapped or read-only offset, locked shadow, busy ring, refused start, arm or load) leaves the
// registers untouched and answers SLVERR. An arm that passes our checks is answered only once
// the merge root has taken or refused it.
module cbd_ctrl_regs
  import cbd_pkg::*;
#(
    parameter int NUM_LINKS = 32,
    parameter int WINDOW_DEPTH = 32,
    parameter int DELAY_DEPTH = 128,
    parameter int ADDR_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Accesses
    input  logic              i_rd_req,
    // Registers are whole words, so the two byte address bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic              o_rd_done,
    output logic [      31:0] o_rd_data,
    output logic              o_rd_error,
    input  logic              i_wr_req,
    input  logic [ADDR_W-1:0] i_wr_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      31:0] i_wr_data,
    input  logic [       3:0] i_wr_strb,
    output logic              o_wr_done,
    output logic              o_wr_error,

    // Modes
    output logic o_start_req,
    output logic o_stop_req,
    output logic o_arm_req,
    input  logic i_start_ok,
    input  logic i_arm_allowed,
    input  logic i_arm_answer,
    input  logic i_arm_ok,
    input  logic i_run,
    input  logic i_start,
    input  logic i_stopping,
    input  logic i_stopped,
    input  logic i_locked,
    input  logic i_applied,

    // Settings
    output acq_set_t                                   o_shadow_set,
    output logic        [NUM_LINKS-1:0][NUM_LINKS-1:0] o_shadow_accept,
    output tick_t                                      o_apply_time,
    output logic        [NUM_LINKS-1:0]                o_link_enable,
    output direct_cfg_t                                o_direct,
    output tick_t                                      o_time_set,
    output logic                                       o_time_load,

    // Status
    input tick_t                   i_now,
    input time_t                   i_wmark,
    input logic  [FRAME_IDX_W-1:0] i_frame_index,
    input logic                    i_closing,
    input logic                    i_sync_mismatch,

    // DMA
    output ring_cfg_t                  o_lm_cfg,
    output ring_cfg_t                  o_fr_cfg,
    input  logic      [RING_PTR_W-1:0] i_lm_wr_ptr,
    input  logic      [RING_PTR_W-1:0] i_fr_wr_ptr,
    input  logic                       i_dma_idle,
    input  logic                       i_dma_error,
    output logic                       o_dma_error_clear,

    // Counters
    input logic [NUM_LINKS-1:0] i_malformed,
    input logic                 i_frame_written,
    input logic                 i_frame_rec_lost,

    output logic o_irq
);

  localparam int OFFSET_W = 12;
  localparam int ROW_W = $clog2(NUM_LINKS);
  localparam int SET_WORDS = 15;
  localparam int NUM_RINGS = 2;
  localparam int LM = 0;
  localparam int FR = 1;

  typedef logic [OFFSET_W-1:0] offset_t;

  // Register offsets
  localparam offset_t REG_ID = 12'h000;
  localparam offset_t REG_BUILD = 12'h004;
  localparam offset_t REG_CONTROL = 12'h010;
  localparam offset_t REG_COMMAND = 12'h014;
  localparam offset_t REG_STATUS = 12'h018;
  localparam offset_t REG_IRQ_STATUS = 12'h020;
  localparam offset_t REG_IRQ_ENABLE = 12'h024;
  localparam offset_t REG_LINK_ENABLE = 12'h030;
  localparam offset_t REG_SILENT_TIMEOUT = 12'h034;
  localparam offset_t REG_LATENESS = 12'h038;
  localparam offset_t REG_FLUSH_TIMEOUT = 12'h03C;
  localparam offset_t REG_TIME_SET_LO = 12'h040;
  localparam offset_t REG_TIME_SET_HI = 12'h044;
  localparam offset_t REG_TIME_NOW_LO = 12'h048;
  localparam offset_t REG_TIME_NOW_HI = 12'h04C;
  localparam offset_t REG_WMARK_LO = 12'h050;
  localparam offset_t REG_WMARK_HI = 12'h054;
  localparam offset_t REG_FRAME_INDEX = 12'h058;
  localparam offset_t REG_FRAME_RECORDS_LOST = 12'h880;
  localparam offset_t REG_FRAMES_WRITTEN = 12'h884;

  // Register groups, by the offset bits above the group
  localparam logic [5:0] PAGE_RINGS = 6'h04;
  localparam logic [5:0] PAGE_SHADOW = 6'h08;
  localparam logic [5:0] PAGE_ACTIVE = 6'h0C;
  localparam logic [4:0] BLOCK_ACCEPT = 5'h08;
  localparam logic [4:0] BLOCK_ACTIVE_ACCEPT = 5'h09;
  localparam logic [4:0] BLOCK_MALFORMED = 5'h10;

  // Words of a ring, and of a settings set
  localparam logic [2:0] RING_BASE_LO = 3'd0;
  localparam logic [2:0] RING_BASE_HI = 3'd1;
  localparam logic [2:0] RING_SIZE = 3'd2;
  localparam logic [2:0] RING_RD_PTR = 3'd3;
  localparam logic [2:0] RING_WR_PTR = 3'd4;

  localparam logic [3:0] SET_ENERGY = 4'd0;
  localparam logic [3:0] SET_PILEUP = 4'd1;
  localparam logic [3:0] SET_WINDOW = 4'd2;
  localparam logic [3:0] SET_DELAY = 4'd3;
  localparam logic [3:0] SET_POLICY = 4'd4;
  localparam logic [3:0] SET_LENGTH_LO = 4'd5;
  localparam logic [3:0] SET_LENGTH_HI = 4'd6;
  localparam logic [3:0] SET_START_LO = 4'd7;
  localparam logic [3:0] SET_START_HI = 4'd8;
  localparam logic [3:0] SET_T_REF_LO = 4'd9;
  localparam logic [3:0] SET_T_REF_HI = 4'd10;
  localparam logic [3:0] SET_RATE_MANT = 4'd11;
  localparam logic [3:0] SET_RATE_SHIFT = 4'd12;
  localparam logic [3:0] SET_APPLY_LO = 4'd13;
  localparam logic [3:0] SET_APPLY_HI = 4'd14;

  // Values
  localparam logic [31:0] BLOCK_ID = 32'h4342_4430;
  localparam logic [31:0] BUILD_WORD = {16'(DELAY_DEPTH), 8'(WINDOW_DEPTH), 8'(NUM_LINKS)};
  localparam logic [RING_PTR_W-1:0] RING_SIZE_MIN = RING_PTR_W'(16);
  localparam logic [SILENT_W-1:0] SILENT_TIMEOUT_RESET = SILENT_W'(256);
  localparam logic [LATENESS_W-1:0] LATENESS_RESET = LATENESS_W'(1024);
  localparam logic [15:0] FLUSH_TIMEOUT_RESET = 16'd256;

  // Command bits
  localparam int CMD_ARM = 0;
  localparam int CMD_TIME_LOAD = 1;
  localparam int CMD_DMA_ERROR_CLEAR = 2;
  localparam int NUM_COMMANDS = 3;

  // Interrupt bits
  localparam int IRQ_APPLIED = 0;
  localparam int IRQ_ARM_REFUSED = 1;
  localparam int IRQ_FRAME_WRITTEN = 2;
  localparam int IRQ_DMA_ERROR = 3;
  localparam int IRQ_FRAME_RECORD_LOST = 4;
  localparam int IRQ_SYNC_MISMATCH = 5;
  localparam int IRQ_STOPPED = 6;
  localparam int NUM_IRQ = 7;

  // The shadow and active sets carry APPLY_TIME beside the acquisition settings.
  typedef struct packed {
    acq_set_t set;
    tick_t    apply_time;
  } settings_t;

  localparam settings_t SETTINGS_RESET = '{
      set: '{
          energy_low: '0,
          energy_high: '1,
          pileup_reject: 1'b1,
          window: WINDOW_W'(230),
          delay: DELAY_W'(14400),
          policy: POLICY_DISCARD,
          frame_length: FRAME_LEN_W'(450_000_000),
          frame_start: '0,
          t_ref: '0,
          rate_mant: '0,
          rate_shift: '0
      },
      apply_time: '0
  };

  function automatic logic [31:0] settings_read(settings_t settings, logic [3:0] index);
    acq_set_t set;
    set = settings.set;
    case (index)
      SET_ENERGY:     return 32'({6'd0, set.energy_high, 6'd0, set.energy_low});
      SET_PILEUP:     return 32'(set.pileup_reject);
      SET_WINDOW:     return 32'(set.window);
      SET_DELAY:      return 32'(set.delay);
      SET_POLICY:     return 32'(set.policy);
      SET_LENGTH_LO:  return set.frame_length[31:0];
      SET_LENGTH_HI:  return 32'(set.frame_length[FRAME_LEN_W-1:32]);
      SET_START_LO:   return set.frame_start[31:0];
      SET_START_HI:   return 32'(set.frame_start[TICK_W-1:32]);
      SET_T_REF_LO:   return set.t_ref[31:0];
      SET_T_REF_HI:   return 32'(set.t_ref[TICK_W-1:32]);
      SET_RATE_MANT:  return set.rate_mant;
      SET_RATE_SHIFT: return 32'(set.rate_shift);
      SET_APPLY_LO:   return settings.apply_time[31:0];
      SET_APPLY_HI:   return 32'(settings.apply_time[TICK_W-1:32]);
      default:        return '0;
    endcase
  endfunction

  function automatic settings_t settings_write(settings_t settings, logic [3:0] index,
                                               logic [31:0] data);
    settings_t next;
    next = settings;
    case (index)
      SET_ENERGY: begin
        next.set.energy_low  = data[ENERGY_W-1:0];
        next.set.energy_high = data[16+:ENERGY_W];
      end
      SET_PILEUP:     next.set.pileup_reject = data[0];
      SET_WINDOW:     next.set.window = data[WINDOW_W-1:0];
      SET_DELAY:      next.set.delay = data[DELAY_W-1:0];
      SET_POLICY:     next.set.policy = policy_e'(data[1:0]);
      SET_LENGTH_LO:  next.set.frame_length[31:0] = data;
      SET_LENGTH_HI:  next.set.frame_length[FRAME_LEN_W-1:32] = data[FRAME_LEN_W-33:0];
      SET_START_LO:   next.set.frame_start[31:0] = data;
      SET_START_HI:   next.set.frame_start[TICK_W-1:32] = data[TICK_W-33:0];
      SET_T_REF_LO:   next.set.t_ref[31:0] = data;
      SET_T_REF_HI:   next.set.t_ref[TICK_W-1:32] = data[TICK_W-33:0];
      SET_RATE_MANT:  next.set.rate_mant = data;
      SET_RATE_SHIFT: next.set.rate_shift = data[RATE_SHIFT_W-1:0];
      SET_APPLY_LO:   next.apply_time[31:0] = data;
      SET_APPLY_HI:   next.apply_time[TICK_W-1:32] = data[TICK_W-33:0];
      default:        ;
    endcase
    return next;
  endfunction

  // Storage
  settings_t                                     shadow_r;
  settings_t                                     active_r;
  logic        [   NUM_LINKS-1:0][NUM_LINKS-1:0] accept_r;
  logic        [   NUM_LINKS-1:0][NUM_LINKS-1:0] active_accept_r;
  logic        [     NUM_IRQ-1:0]                irq_status_r;
  logic        [     NUM_IRQ-1:0]                irq_enable_r;
  logic                                          irq_r;
  logic                                          dma_error_r;
  logic        [   NUM_LINKS-1:0]                link_enable_r;
  direct_cfg_t                                   direct_r;
  tick_t                                         time_set_r;
  logic                                          time_load_r;
  logic                                          error_clear_r;
  ring_cfg_t   [   NUM_RINGS-1:0]                ring_r;
  logic        [     TICK_W-33:0]                now_high_r;
  logic        [     TIME_W-33:0]                wmark_high_r;
  logic        [   NUM_LINKS-1:0][         31:0] malformed_r;
  logic        [            31:0]                records_lost_r;
  logic        [            31:0]                frames_written_r;

  // Read path
  logic                                          rd_go_r;
  offset_t                                       rd_offset_r;
  logic                                          rd_page_ok_r;
  logic                                          rd_hit;
  logic        [            31:0]                rd_value;
  logic                                          rd_done_r;
  logic        [            31:0]                rd_data_r;
  logic                                          rd_error_r;

  // Write path
  logic                                          wr_wait_r;
  logic                                          wr_go_r;
  offset_t                                       wr_offset_r;
  logic                                          wr_page_ok_r;
  logic        [            31:0]                wr_data_r;
  logic                                          wr_strb_ok_r;
  logic                                          wr_error;
  logic                                          wr_ok;
  logic                                          wr_done_r;
  logic                                          wr_error_r;
  logic                                          start_req;
  logic                                          stop_req;
  logic                                          arm_req;
  logic                                          arm_refused;
  logic                                          arm_wait_r;
  logic                                          arm_answer;
  logic                                          time_load;
  logic                                          error_clear;
  logic        [     NUM_IRQ-1:0]                irq_set;
  logic        [     NUM_IRQ-1:0]                irq_clear;

  // Decoded groups of the offsets
  logic                                          rd_shadow;
  logic                                          rd_active;
  logic                                          rd_accept;
  logic                                          rd_active_accept;
  logic                                          rd_malformed;
  logic                                          rd_ring;
  logic        [       ROW_W-1:0]                rd_row;
  logic                                          rd_ring_sel;
  logic                                          wr_shadow;
  logic                                          wr_accept;
  logic                                          wr_ring;
  logic        [       ROW_W-1:0]                wr_row;
  logic                                          wr_ring_sel;
  ring_cfg_t                                     wr_ring_cfg;
  logic        [  RING_PTR_W-1:0]                wr_size;
  logic        [NUM_COMMANDS-1:0]                command;
  logic        [             5:0]                status;

  function automatic logic row_in_range(logic [4:0] row);
    return {1'b0, row} < 6'(NUM_LINKS);
  endfunction

  // Read decode
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_go_r <= 1'b0;
    end else begin
      rd_go_r <= i_rd_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_req) begin
      rd_offset_r  <= {i_rd_addr[OFFSET_W-1:2], 2'b00};
      rd_page_ok_r <= i_rd_addr[ADDR_W-1:OFFSET_W] == '0;
    end
  end

  assign rd_shadow = rd_offset_r[11:6] == PAGE_SHADOW && rd_offset_r[5:2] < 4'(SET_WORDS);
  assign rd_active = rd_offset_r[11:6] == PAGE_ACTIVE && rd_offset_r[5:2] < 4'(SET_WORDS);
  assign rd_accept = rd_offset_r[11:7] == BLOCK_ACCEPT && row_in_range(rd_offset_r[6:2]);
  assign rd_active_accept = rd_offset_r[11:7] == BLOCK_ACTIVE_ACCEPT && row_in_range(
      rd_offset_r[6:2]
  );
  assign rd_malformed = rd_offset_r[11:7] == BLOCK_MALFORMED && row_in_range(rd_offset_r[6:2]);
  assign rd_ring = rd_offset_r[11:6] == PAGE_RINGS && rd_offset_r[4:2] <= RING_WR_PTR;
  assign rd_row = rd_offset_r[2+:ROW_W];
  assign rd_ring_sel = rd_offset_r[5];

  assign status = {i_closing, i_dma_error, i_dma_idle, i_locked, i_stopping, i_run};

  always_comb begin
    rd_hit   = 1'b1;
    rd_value = '0;
    if (rd_shadow) begin
      rd_value = settings_read(shadow_r, rd_offset_r[5:2]);
    end else if (rd_active) begin
      rd_value = settings_read(active_r, rd_offset_r[5:2]);
    end else if (rd_accept) begin
      rd_value = 32'(accept_r[rd_row]);
    end else if (rd_active_accept) begin
      rd_value = 32'(active_accept_r[rd_row]);
    end else if (rd_malformed) begin
      rd_value = malformed_r[rd_row];
    end else if (rd_ring) begin
      case (rd_offset_r[4:2])
        RING_BASE_LO: rd_value = ring_r[rd_ring_sel].base[31:0];
        RING_BASE_HI: rd_value = ring_r[rd_ring_sel].base[63:32];
        RING_SIZE:    rd_value = 32'(ring_r[rd_ring_sel].size);
        RING_RD_PTR:  rd_value = 32'(ring_r[rd_ring_sel].rd_ptr);
        default:      rd_value = 32'(rd_ring_sel ? i_fr_wr_ptr : i_lm_wr_ptr);
      endcase
    end else begin
      case (rd_offset_r)
        REG_ID:                 rd_value = BLOCK_ID;
        REG_BUILD:              rd_value = BUILD_WORD;
        REG_CONTROL:            rd_value = 32'(i_run);
        REG_COMMAND:            rd_value = '0;
        REG_STATUS:             rd_value = 32'(status);
        REG_IRQ_STATUS:         rd_value = 32'(irq_status_r);
        REG_IRQ_ENABLE:         rd_value = 32'(irq_enable_r);
        REG_LINK_ENABLE:        rd_value = 32'(link_enable_r);
        REG_SILENT_TIMEOUT:     rd_value = 32'(direct_r.silent_timeout);
        REG_LATENESS:           rd_value = 32'(direct_r.lateness);
        REG_FLUSH_TIMEOUT:      rd_value = 32'(direct_r.flush_timeout);
        REG_TIME_SET_LO:        rd_value = time_set_r[31:0];
        REG_TIME_SET_HI:        rd_value = 32'(time_set_r[TICK_W-1:32]);
        REG_TIME_NOW_LO:        rd_value = i_now[31:0];
        REG_TIME_NOW_HI:        rd_value = 32'(now_high_r);
        REG_WMARK_LO:           rd_value = i_wmark[31:0];
        REG_WMARK_HI:           rd_value = 32'(wmark_high_r);
        REG_FRAME_INDEX:        rd_value = i_frame_index;
        REG_FRAME_RECORDS_LOST: rd_value = records_lost_r;
        REG_FRAMES_WRITTEN:     rd_value = frames_written_r;
        default:                rd_hit = 1'b0;
      endcase
    end
    if (!rd_page_ok_r) begin
      rd_hit = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_done_r  <= 1'b0;
      rd_data_r  <= '0;
      rd_error_r <= 1'b0;
    end else begin
      rd_done_r <= rd_go_r;
      if (rd_go_r) begin
        rd_data_r  <= rd_hit ? rd_value : '0;
        rd_error_r <= !rd_hit;
      end
    end
  end

  // Reading a _LO word captures its _HI word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_high_r   <= '0;
      wmark_high_r <= '0;
    end else if (rd_go_r && rd_page_ok_r) begin
      if (rd_offset_r == REG_TIME_NOW_LO) begin
        now_high_r <= i_now[TICK_W-1:32];
      end
      if (rd_offset_r == REG_WMARK_LO) begin
        wmark_high_r <= i_wmark[TIME_W-1:32];
      end
    end
  end

  assign o_rd_done  = rd_done_r;
  assign o_rd_data  = rd_data_r;
  assign o_rd_error = rd_error_r;

  // Write decode, then commit a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_wait_r <= 1'b0;
      wr_go_r   <= 1'b0;
    end else begin
      wr_wait_r <= i_wr_req;
      wr_go_r   <= wr_wait_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_req) begin
      wr_offset_r  <= {i_wr_addr[OFFSET_W-1:2], 2'b00};
      wr_page_ok_r <= i_wr_addr[ADDR_W-1:OFFSET_W] == '0;
      wr_data_r    <= i_wr_data;
      wr_strb_ok_r <= i_wr_strb == 4'hF;
    end
  end

  assign wr_shadow   = wr_offset_r[11:6] == PAGE_SHADOW && wr_offset_r[5:2] < 4'(SET_WORDS);
  assign wr_accept   = wr_offset_r[11:7] == BLOCK_ACCEPT && row_in_range(wr_offset_r[6:2]);
  assign wr_ring     = wr_offset_r[11:6] == PAGE_RINGS && wr_offset_r[4:2] <= RING_RD_PTR;
  assign wr_row      = wr_offset_r[2+:ROW_W];
  assign wr_ring_sel = wr_offset_r[5];
  assign wr_size     = wr_data_r[RING_PTR_W-1:0];
  assign command     = wr_data_r[NUM_COMMANDS-1:0];

  // Checks and commands
  always_comb begin
    wr_error    = 1'b0;
    start_req   = 1'b0;
    stop_req    = 1'b0;
    arm_req     = 1'b0;
    arm_refused = 1'b0;
    time_load   = 1'b0;
    error_clear = 1'b0;
    if (!wr_strb_ok_r || !wr_page_ok_r) begin
      wr_error = 1'b1;
    end else if (wr_shadow || wr_accept) begin
      wr_error = i_locked;
    end else if (wr_ring) begin
      case (wr_offset_r[4:2])
        RING_RD_PTR: wr_error = 1'b0;
        RING_SIZE:
        wr_error = i_run || i_stopping || !i_dma_idle || (wr_size != '0 && wr_size < RING_SIZE_MIN);
        default: wr_error = i_run || i_stopping || !i_dma_idle;
      endcase
    end else begin
      case (wr_offset_r)
        REG_CONTROL: begin
          if (wr_data_r[0]) begin
            start_req = !i_run && i_start_ok;
            wr_error  = !i_run && !i_start_ok;
          end else begin
            stop_req = i_run;
          end
        end
        REG_COMMAND: begin
          if ((command & (command - 1'b1)) != '0) begin
            wr_error = 1'b1;
          end else if (wr_data_r[CMD_ARM]) begin
            arm_req     = i_arm_allowed;
            arm_refused = !i_arm_allowed;
            wr_error    = !i_arm_allowed;
          end else if (wr_data_r[CMD_TIME_LOAD]) begin
            time_load = !i_run && !i_stopping;
            wr_error  = i_run || i_stopping;
          end else if (wr_data_r[CMD_DMA_ERROR_CLEAR]) begin
            error_clear = 1'b1;
          end
        end
        REG_SILENT_TIMEOUT: begin
          wr_error = wr_data_r[SILENT_W-1:0] < SILENT_W'(SILENT_TIMEOUT_MIN);
        end
        REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_LINK_ENABLE, REG_LATENESS, REG_FLUSH_TIMEOUT,
            REG_TIME_SET_LO, REG_TIME_SET_HI: begin
          wr_error = 1'b0;
        end
        default: wr_error = 1'b1;
      endcase
    end
    if (!wr_go_r || wr_error) begin
      start_req   = 1'b0;
      stop_req    = 1'b0;
      arm_req     = 1'b0;
      time_load   = 1'b0;
      error_clear = 1'b0;
    end
    if (!wr_go_r || !wr_strb_ok_r || !wr_page_ok_r) begin
      arm_refused = 1'b0;
    end
  end

  assign wr_ok = wr_go_r && !wr_error;

  // Response. An arm sent to the merge is answered with the root's decision.
  assign arm_answer = arm_wait_r && i_arm_answer;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_done_r  <= 1'b0;
      wr_error_r <= 1'b0;
      arm_wait_r <= 1'b0;
    end else begin
      wr_done_r <= (wr_go_r && !arm_req) || arm_answer;
      if (wr_go_r) begin
        wr_error_r <= wr_error;
      end else if (arm_answer) begin
        wr_error_r <= !i_arm_ok;
      end
      if (arm_req) begin
        arm_wait_r <= 1'b1;
      end else if (i_arm_answer) begin
        arm_wait_r <= 1'b0;
      end
    end
  end

  assign o_wr_done   = wr_done_r;
  assign o_wr_error  = wr_error_r;
  assign o_start_req = start_req;
  assign o_stop_req  = stop_req;
  assign o_arm_req   = arm_req;

  // Shadow and active settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r        <= SETTINGS_RESET;
      accept_r        <= '1;
      active_r        <= SETTINGS_RESET;
      active_accept_r <= '1;
    end else begin
      if (wr_ok && wr_shadow) begin
        shadow_r <= settings_write(shadow_r, wr_offset_r[5:2], wr_data_r);
      end
      if (wr_ok && wr_accept) begin
        accept_r[wr_row] <= wr_data_r[NUM_LINKS-1:0];
      end
      if (i_start || i_applied) begin
        active_r        <= shadow_r;
        active_accept_r <= accept_r;
      end
    end
  end

  // Direct settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_enable_r <= '1;
      direct_r      <= '{SILENT_TIMEOUT_RESET, LATENESS_RESET, FLUSH_TIMEOUT_RESET};
      time_set_r    <= '0;
      irq_enable_r  <= '0;
    end else if (wr_ok) begin
      case (wr_offset_r)
        REG_LINK_ENABLE:    link_enable_r <= wr_data_r[NUM_LINKS-1:0];
        REG_SILENT_TIMEOUT: direct_r.silent_timeout <= wr_data_r[SILENT_W-1:0];
        REG_LATENESS:       direct_r.lateness <= wr_data_r[LATENESS_W-1:0];
        REG_FLUSH_TIMEOUT:  direct_r.flush_timeout <= wr_data_r[15:0];
        REG_TIME_SET_LO:    time_set_r[31:0] <= wr_data_r;
        REG_TIME_SET_HI:    time_set_r[TICK_W-1:32] <= wr_data_r[TICK_W-33:0];
        REG_IRQ_ENABLE:     irq_enable_r <= wr_data_r[NUM_IRQ-1:0];
        default:            ;
      endcase
    end
  end

  // Rings. The DMA restarts a ring when its base or size changes, and we restart the read
  // pointer with it. The low four bits of a base are always zero.
  always_comb begin
    wr_ring_cfg = ring_r[wr_ring_sel];
    case (wr_offset_r[4:2])
      RING_BASE_LO: wr_ring_cfg.base[31:4] = wr_data_r[31:4];
      RING_BASE_HI: wr_ring_cfg.base[63:32] = wr_data_r;
      RING_SIZE:    wr_ring_cfg.size = wr_size;
      default:      wr_ring_cfg.rd_ptr = wr_data_r[RING_PTR_W-1:0];
    endcase
    if (wr_ring_cfg.base != ring_r[wr_ring_sel].base
        || wr_ring_cfg.size != ring_r[wr_ring_sel].size) begin
      wr_ring_cfg.rd_ptr = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_r <= '0;
    end else if (wr_ok && wr_ring) begin
      ring_r[wr_ring_sel] <= wr_ring_cfg;
    end
  end

  // Command pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      time_load_r   <= 1'b0;
      error_clear_r <= 1'b0;
    end else begin
      time_load_r   <= time_load;
      error_clear_r <= error_clear;
    end
  end

  // Status counters, cleared at start
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_malformed
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_start) begin
        malformed_r[link] <= '0;
      end else if (i_malformed[link] && malformed_r[link] != '1) begin
        malformed_r[link] <= malformed_r[link] + 32'd1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      records_lost_r   <= '0;
      frames_written_r <= '0;
    end else begin
      if (i_frame_rec_lost && records_lost_r != '1) begin
        records_lost_r <= records_lost_r + 32'd1;
      end
      if (i_frame_written && frames_written_r != '1) begin
        frames_written_r <= frames_written_r + 32'd1;
      end
    end
  end

  // Interrupts. A hardware set wins over a clear in the same cycle.
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_APPLIED] = i_applied;
    irq_set[IRQ_ARM_REFUSED] = arm_refused || (arm_answer && !i_arm_ok);
    irq_set[IRQ_FRAME_WRITTEN] = i_frame_written;
    irq_set[IRQ_DMA_ERROR] = i_dma_error && !dma_error_r;
    irq_set[IRQ_FRAME_RECORD_LOST] = i_frame_rec_lost;
    irq_set[IRQ_SYNC_MISMATCH] = i_sync_mismatch;
    irq_set[IRQ_STOPPED] = i_stopped;
    irq_clear = (wr_ok && wr_offset_r == REG_IRQ_STATUS) ? wr_data_r[NUM_IRQ-1:0] : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_r        <= 1'b0;
      dma_error_r  <= 1'b0;
    end else begin
      irq_status_r <= (irq_status_r & ~irq_clear) | irq_set;
      irq_r        <= |(irq_status_r & irq_enable_r);
      dma_error_r  <= i_dma_error;
    end
  end

  // Outputs
  assign o_shadow_set      = shadow_r.set;
  assign o_shadow_accept   = accept_r;
  assign o_apply_time      = shadow_r.apply_time;
  assign o_link_enable     = link_enable_r;
  assign o_direct          = direct_r;
  assign o_time_set        = time_set_r;
  assign o_time_load       = time_load_r;
  assign o_lm_cfg          = ring_r[LM];
  assign o_fr_cfg          = ring_r[FR];
  assign o_dma_error_clear = error_clear_r;
  assign o_irq             = irq_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Cycles since the last write was committed
  logic [2:0] since_write_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_write_r <= '1;
    end else if (wr_go_r) begin
      since_write_r <= '0;
    end else if (since_write_r != '1) begin
      since_write_r <= since_write_r + 3'd1;
    end
  end

  a_arm_answer_awaited :
  assert property (disable iff (!i_rst_n) i_arm_answer |-> arm_wait_r && !wr_go_r);

  a_one_access :
  assert property (disable iff (!i_rst_n) !(i_rd_req && i_wr_req) && !(rd_go_r && wr_go_r));

  // The start and arm checks in the modes see register writes three cycles late.
  a_checks_settled :
  assert property (disable iff (!i_rst_n) i_wr_req |-> since_write_r >= 3'd3);

  a_locked_shadow_stable :
  assert property (disable iff (!i_rst_n) i_locked && $past(
      i_locked
  ) && $past(
      i_rst_n
  ) |-> $stable(
      shadow_r
  ) && $stable(
      accept_r
  ));

  a_ring_stable_while_running :
  assert property (disable iff (!i_rst_n) i_run |=> $stable(
      ring_r[LM].base
  ) && $stable(
      ring_r[LM].size
  ) && $stable(
      ring_r[FR].base
  ) && $stable(
      ring_r[FR].size
  ));

  a_base_aligned :
  assert property (disable iff (!i_rst_n) ring_r[LM].base[3:0] == '0 && ring_r[FR].base[3:0] == '0);

  a_irq_set_wins :
  assert property (disable iff (!i_rst_n) |irq_set |=> (irq_status_r & $past(
      irq_set
  )) == $past(
      irq_set
  ));
`endif

endmodule
