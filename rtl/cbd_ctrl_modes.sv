// Acquisition modes: start, stop and the armed shadow set. The register file asks for a start, a
// stop or an arm only when our o_start_ok or o_arm_allowed allowed it. The time and set checks
// run continuously on registered copies, and a request sees them at least three cycles after the
// last register write. An allowed arm is passed on to the merge root, which takes or refuses it
// against its own W, and we follow its answer.
module cbd_ctrl_modes
  import cbd_pkg::*;
#(
    parameter logic [FRAME_LEN_W-1:0] FRAME_LEN_MIN = 40'd450_000
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input tick_t    i_now,
    // The checks read the limits, the frame length and FRAME_START of the set
    /* verilator lint_off UNUSEDSIGNAL */
    input acq_set_t i_shadow_set,
    /* verilator lint_on UNUSEDSIGNAL */

    // Requests from the register file
    input  logic i_start_req,
    input  logic i_stop_req,
    input  logic i_arm_req,
    output logic o_start_ok,
    output logic o_arm_allowed,

    // Run
    output logic  o_run,
    output logic  o_start,
    output logic  o_stop,
    output tick_t o_stop_time,
    output logic  o_stopping,
    input  logic  i_stopped,

    // Apply
    output logic o_arm_req,
    input  logic i_arm_answer,
    input  logic i_arm_ok,
    output logic o_armed,
    output logic o_locked,
    input  logic i_apply_inserted,
    input  logic i_apply_done,
    input  logic i_bind_done,
    output logic o_applied
);

  // The compare result seen by a start request comes from start_now_r of two cycles earlier,
  // which was registered a cycle before that, and o_start follows the request by one cycle.
  // Feeding the local time four ticks ahead makes the check hold at the o_start cycle.
  localparam tick_t START_LEAD = TICK_W'(4);

  // The merge root samples o_armed through two registers and reports an insertion one cycle
  // later, so its apply marker can still go in just after we cancel. We keep the shadow locked
  // this long after a cancel and finish the apply if a marker does appear.
  localparam int SETTLE_CYCLES = 8;
  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [2:0] {
    ARM_IDLE,
    ARM_ASK,
    ARM_ARMED,
    ARM_SETTLE,
    ARM_LATE
  } arm_state_e;

  // Checks
  logic                      set_valid_r;
  tick_t                     start_now_r;
  tick_t                     next_now_r;
  logic                      start_behind;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      start_equal;
  /* verilator lint_on UNUSEDSIGNAL */

  // Run
  logic                      run_r;
  logic                      start_r;
  logic                      stop_r;
  logic                      stopping_r;
  tick_t                     stop_time_r;
  logic                      run_end;

  // Apply
  arm_state_e                arm_state_r;
  logic                      arm_req_r;
  logic       [SETTLE_W-1:0] settle_r;
  logic                      inserted_seen_r;
  logic                      apply_seen_r;
  logic                      bind_seen_r;
  logic                      applied_r;
  logic                      inserted;
  logic                      apply_seen;
  logic                      bind_seen;

  // Shadow set limits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_valid_r <= 1'b0;
    end else begin
      set_valid_r <= i_shadow_set.window != '0 && i_shadow_set.window <= WINDOW_W'(WINDOW_MAX)
          && DELAY_W'(i_shadow_set.window) < i_shadow_set.delay
          && i_shadow_set.frame_length >= FRAME_LEN_MIN
          && i_shadow_set.frame_length <= FRAME_LEN_MAX
          && i_shadow_set.energy_low <= i_shadow_set.energy_high
          && 2'(i_shadow_set.policy) != 2'd3;
    end
  end

  // Local time ahead
  always_ff @(posedge i_clk) begin
    start_now_r <= i_now + START_LEAD;
    next_now_r  <= i_now + TICK_W'(2);
  end

  cbd_time_cmp #(
      .WIDTH(TICK_W)
  ) u_start_cmp (
      .i_clk   (i_clk),
      .i_en    (1'b1),
      .i_a     (i_shadow_set.frame_start),
      .i_b     (start_now_r),
      .o_before(start_behind),
      .o_equal (start_equal)
  );

  assign o_start_ok = !run_r && !start_r && !stopping_r && arm_state_r == ARM_IDLE && set_valid_r
      && !start_behind;
  assign o_arm_allowed = run_r && arm_state_r == ARM_IDLE && set_valid_r;

  // Start and stop
  assign run_end = i_stopped && stopping_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      start_r    <= 1'b0;
      stop_r     <= 1'b0;
      stopping_r <= 1'b0;
    end else begin
      start_r <= i_start_req;
      stop_r  <= i_stop_req;
      if (start_r) begin
        run_r <= 1'b1;
      end else if (i_stop_req) begin
        run_r <= 1'b0;
      end
      if (i_stop_req) begin
        stopping_r <= 1'b1;
      end else if (run_end) begin
        stopping_r <= 1'b0;
      end
    end
  end

  // The stop time is the local time of the cycle in which o_stop pulses and TREADY is first low.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_time_r <= '0;
    end else if (i_stop_req) begin
      stop_time_r <= next_now_r;
    end
  end

  assign o_run       = run_r;
  assign o_start     = start_r;
  assign o_stop      = stop_r;
  assign o_stop_time = stop_time_r;
  assign o_stopping  = stopping_r;

  // Apply
  assign inserted    = inserted_seen_r || i_apply_inserted;
  assign apply_seen  = apply_seen_r || i_apply_done;
  assign bind_seen   = bind_seen_r || i_bind_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_state_r     <= ARM_IDLE;
      arm_req_r       <= 1'b0;
      settle_r        <= '0;
      inserted_seen_r <= 1'b0;
      apply_seen_r    <= 1'b0;
      bind_seen_r     <= 1'b0;
      applied_r       <= 1'b0;
    end else begin
      applied_r       <= 1'b0;
      arm_req_r       <= i_arm_req;
      inserted_seen_r <= inserted;
      apply_seen_r    <= apply_seen;
      bind_seen_r     <= bind_seen;

      case (arm_state_r)
        ARM_IDLE: begin
          if (i_arm_req) begin
            arm_state_r <= ARM_ASK;
          end
        end

        // The root holds W at or below APPLY_TIME from the cycle it takes the arm
        ARM_ASK: begin
          if (i_arm_answer) begin
            arm_state_r     <= i_arm_ok ? ARM_ARMED : ARM_IDLE;
            inserted_seen_r <= 1'b0;
            apply_seen_r    <= 1'b0;
            bind_seen_r     <= 1'b0;
          end
        end

        // A stop cancels the arm unless its marker is already in the stream. The run can end
        // before any frame starts after APPLY_TIME, and then no binding comes.
        ARM_ARMED: begin
          if (apply_seen && (bind_seen || run_end)) begin
            arm_state_r <= ARM_IDLE;
            applied_r   <= 1'b1;
          end else if (run_end) begin
            arm_state_r <= ARM_IDLE;
          end else if (i_stop_req && !inserted) begin
            arm_state_r <= ARM_SETTLE;
            settle_r    <= SETTLE_W'(SETTLE_CYCLES);
          end
        end

        ARM_SETTLE: begin
          settle_r <= settle_r - SETTLE_W'(1);
          if (i_apply_inserted) begin
            arm_state_r <= ARM_LATE;
          end else if (settle_r == SETTLE_W'(1) || run_end) begin
            arm_state_r <= ARM_IDLE;
          end
        end

        // A marker that slipped in after the cancel still loads the sorter, so we wait for it.
        ARM_LATE: begin
          if (apply_seen) begin
            arm_state_r <= ARM_IDLE;
            applied_r   <= 1'b1;
          end else if (run_end) begin
            arm_state_r <= ARM_IDLE;
          end
        end

        default: begin
          arm_state_r <= ARM_IDLE;
        end
      endcase
    end
  end

  assign o_arm_req = arm_req_r;
  assign o_armed   = arm_state_r == ARM_ARMED;
  assign o_locked  = arm_state_r != ARM_IDLE;
  assign o_applied = applied_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_one_request :
  assert property (disable iff (!i_rst_n) $onehot0({i_start_req, i_stop_req, i_arm_req}));

  a_start_allowed :
  assert property (disable iff (!i_rst_n) i_start_req |-> o_start_ok);

  a_stop_while_running :
  assert property (disable iff (!i_rst_n) i_stop_req |-> run_r);

  a_arm_allowed :
  assert property (disable iff (!i_rst_n) i_arm_req |-> o_arm_allowed);

  a_answer_asked :
  assert property (disable iff (!i_rst_n) i_arm_answer |-> arm_state_r == ARM_ASK);

  a_run_and_stopping_exclusive :
  assert property (disable iff (!i_rst_n) !(run_r && stopping_r));

  a_stopped_unlocked :
  assert property (disable iff (!i_rst_n) !run_r && !stopping_r && !start_r |-> !o_locked);

  a_armed_while_running :
  assert property (disable iff (!i_rst_n) o_armed |-> run_r || stopping_r);

  a_apply_after_marker :
  assert property (disable iff (!i_rst_n) o_applied && $past(
      i_rst_n
  ) |-> $past(
      inserted_seen_r || i_apply_inserted
  ));
`endif

endmodule
