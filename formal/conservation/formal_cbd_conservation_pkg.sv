// Time and frame helpers of the conservation proofs
package formal_cbd_conservation_pkg;
  import cbd_pkg::*;

  // The proofs follow frames 0 to 3 of a run
  localparam int NUM_FRAMES = 4;
  localparam int FRAME_W = 2;
  localparam logic [2:0] FRAME_BEFORE = 3'd4;
  localparam logic [2:0] FRAME_AFTER = 3'd5;

  typedef tick_t [NUM_FRAMES:0] bounds_t;

  function automatic logic time_before(time_t a, time_t b);
    time_t diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

  function automatic time_t time_latest(time_t a, time_t b);
    return time_before(a, b) ? b : a;
  endfunction

  // B(0) to B(4) from the start of frame 0 and the first four lengths
  function automatic bounds_t frame_bounds(tick_t start,
                                           logic [NUM_FRAMES-1:0][FRAME_LEN_W-1:0] length);
    frame_bounds[0] = start;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      frame_bounds[f+1] = frame_bounds[f] + TICK_W'(length[f]);
    end
  endfunction

  // Frame of a time against B(0) to B(4)
  function automatic logic [2:0] frame_of(time_t stamp, bounds_t bounds);
    tick_t tick;
    tick = stamp[TIME_W-1:SUBTICK_W];
    if (tick_before(tick, bounds[0])) return FRAME_BEFORE;
    for (int f = 0; f < NUM_FRAMES; f++) begin
      if (tick_before(tick, bounds[f+1])) return 3'(f);
    end
    return FRAME_AFTER;
  endfunction

  // Frame that an in-range event lands in, by its bank, while frame k is the oldest in the view
  function automatic logic [FRAME_W-1:0] landing_frame(logic bank, logic [FRAME_W-1:0] frame);
    return (bank == frame[0]) ? frame : frame + FRAME_W'(1);
  endfunction

endpackage
