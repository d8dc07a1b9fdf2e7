// Random simulation of the sorter formal harness, so that Verilator checks its SVA form
module sim_formal_cbd_sorter;

  import cbd_pkg::*;

  localparam int COPIES = 4;
  localparam int CYCLES = 100_000;
  localparam int RUN_CYCLES = 200;
  localparam int NUM_LINKS = 4;

  logic clk;
  int   prompt_pairs;
  int   delayed_pairs;

  initial begin
    clk           = 1'b0;
    prompt_pairs  = 0;
    delayed_pairs = 0;
  end

  always #5 clk = ~clk;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    logic                                restart;
    logic                                offer;
    item_kind_e                          kind;
    logic [3:0]                          gap_single;
    logic [3:0]                          gap_wmark;
    logic [1:0]                          module_id;
    logic [1:0]                          energy;
    logic                                pileup;
    fslot_t                              slot;
    logic                                new_settings;
    logic [2:0]                          window;
    logic [2:0]                          delay_extra;
    logic [1:0]                          policy;
    logic [NUM_LINKS-1:0][NUM_LINKS-1:0] accept;
    logic [3:0]                          origin;
    logic [2:0]                          tag_a;
    logic [2:0]                          tag_b;

    // Short runs of mostly singles, close together, under settings changed now and then
    always @(negedge clk) begin
      restart      <= $urandom_range(RUN_CYCLES - 1) == 0;
      origin       <= 4'($urandom);
      tag_a        <= 3'($urandom_range(3));
      tag_b        <= 3'($urandom_range(4, 7));
      offer        <= $urandom_range(3) != 0;
      kind         <= ($urandom_range(9) < 6) ? ITEM_SINGLE :
                      ($urandom_range(9) < 8) ? ITEM_WMARK :
                      item_kind_e'(2 + $urandom_range(1));
      gap_single   <= ($urandom_range(3) == 0) ? 4'($urandom) : 4'($urandom_range(3));
      gap_wmark    <= ($urandom_range(3) == 0) ? 4'($urandom) : 4'd0;
      module_id    <= 2'($urandom);
      energy       <= 2'($urandom);
      pileup       <= $urandom_range(7) == 0;
      slot         <= fslot_t'($urandom);
      new_settings <= $urandom_range(15) == 0;
      window       <= 3'($urandom);
      delay_extra  <= 3'($urandom);
      policy       <= 2'($urandom);
      accept       <= ($urandom_range(1) == 0) ? '1 : (NUM_LINKS * NUM_LINKS)'($urandom);
    end

    formal_cbd_sorter u_harness (
        .i_clk          (clk),
        .i_restart      (restart),
        .i_offer        (offer),
        .i_kind         (kind),
        .i_gap_single   (gap_single),
        .i_gap_wmark    (gap_wmark),
        .i_module       (module_id),
        .i_energy       (energy),
        .i_pileup       (pileup),
        .i_slot         (slot),
        .i_new_settings (new_settings),
        .i_window       (window),
        .i_delay_extra  (delay_extra),
        .i_policy       (policy),
        .i_energy_low   (2'd0),
        .i_energy_high  (2'd3),
        .i_pileup_reject(1'b0),
        .i_accept       (accept),
        .i_origin       (origin),
        .i_tag_a        (tag_a),
        .i_tag_b        (tag_b)
    );

    initial forever begin
      @(posedge clk);
      if (u_harness.prompt_now) prompt_pairs++;
      if (u_harness.delayed_now) delayed_pairs++;
    end
  end

  initial begin
    string name;
    if (!$value$plusargs("name=%s", name)) name = "sorter_pairs";
    repeat (CYCLES) @(posedge clk);
    $display("tagged pairs formed: %0d prompt, %0d delayed", prompt_pairs, delayed_pairs);
    if (prompt_pairs == 0 || delayed_pairs == 0) begin
      $display("FAIL %s: the tagged singles never formed both kinds of pair", name);
    end else begin
      $display("PASS %s", name);
    end
    $finish;
  end

endmodule
