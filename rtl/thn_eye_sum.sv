// Sum of one window edge over the fine delay passes, each pass weighted by a power of two.
module thn_eye_sum
  import thn_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_setup,    // setup of this side, the previous pass is final
    input  logic            i_restart,  // the setup starts a new sum at i_start
    input  edge_sum_t       i_start,
    input  logic            i_hold,
    input  edge_t           i_edge,
    input  logic      [2:0] i_shift,
    output edge_sum_t       o_sum
);

  // Each pass adds its edge at the next setup of the same side. The sum
  // trails the edge by one register, so a setup must not follow the setup
  // of its own side in the next cycle. The search reads the sum only after
  // a setup with i_restart has started it, so it needs no reset.
  edge_sum_t base_r;
  edge_sum_t sum_r;

  always_ff @(posedge i_clk) begin
    if (i_setup) begin
      base_r <= i_restart ? i_start : sum_r;
    end
    if (!i_hold) begin
      sum_r <= base_r + (edge_sum_t'(i_edge) <<< i_shift);
    end
  end

  assign o_sum = sum_r;

endmodule
