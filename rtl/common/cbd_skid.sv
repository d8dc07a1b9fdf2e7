// Two-entry skid buffer that registers both o_valid and o_ready, so no combinational path runs
// from i_ready back to o_ready. A word arriving while the output is stalled parks in the skid
// register, and o_ready falls for as long as it is occupied.
module cbd_skid #(
    parameter int WIDTH = 64
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic [WIDTH-1:0] skid_data_nxt;
  logic             ready_r;
  logic             accept;

  assign accept = i_valid && ready_r;

  always_comb begin
    out_valid_nxt  = out_valid_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;
    skid_data_nxt  = skid_data_r;

    if (skid_valid_r) begin
      // Drain the skid entry
      if (i_ready) begin
        out_data_nxt   = skid_data_r;
        skid_valid_nxt = 1'b0;
      end
    end else if (!out_valid_r || i_ready) begin
      // Output free this cycle
      out_valid_nxt = accept;
      if (accept) begin
        out_data_nxt = i_data;
      end
    end else if (accept) begin
      // Output stalled, park the word
      skid_valid_nxt = 1'b1;
      skid_data_nxt  = i_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
      ready_r      <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
      ready_r      <= !skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r  <= out_data_nxt;
    skid_data_r <= skid_data_nxt;
  end

  assign o_ready = ready_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_input_held :
  assert property (disable iff (!i_rst_n) i_valid && !o_ready |=> i_valid && $stable(i_data));

  a_output_held :
  assert property (disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid && $stable(o_data));

  a_skid_behind_output :
  assert property (disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  a_no_accept_when_full :
  assert property (disable iff (!i_rst_n) o_ready |-> !skid_valid_r);
`endif

endmodule
