// Shared trial code and fine edge scan of one lane without per-bit deskew.
module thn_eye_lane
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // BEST ROW OF THE PINS
    input code_t [PINS_PER_LANE-1:0] i_best_left,
    input code_t [PINS_PER_LANE-1:0] i_best_right,
    input logic  [PINS_PER_LANE-1:0] i_best_first,
    input logic  [PINS_PER_LANE-1:0] i_best_last,

    // TRIAL CODE AND FINE EDGES
    input  logic                          i_code_load,
    input  code_t                         i_code,
    input  logic                          i_remeasure,
    input  code_t                         i_span_start,
    input  code_t                         i_live_code,
    input  logic                          i_setup,
    input  logic                          i_setup_right,
    input  logic                          i_setup_first,
    input  code_t                         i_setup_offset,
    input  logic                          i_left_result,
    input  logic                          i_right_result,
    input  logic      [PINS_PER_LANE-1:0] i_pass,
    output code_t                         o_code,
    output edge_sum_t                     o_left_sum,
    output edge_sum_t                     o_right_sum,
    output logic                          o_empty,
    output logic                          o_inner_fail
);

  // COMMON COARSE RUN
  // The search sets up the fine pass at least as many cycles after the last
  // best row as the trees are deep, so the trees and flags carry no reset.
  code_t run_left;
  code_t run_right;
  logic  has_left_r;
  logic  has_right_r;
  logic  empty_r;

  thn_eye_tree #(
      .WIDTH   (CODE_W),
      .COUNT   (PINS_PER_LANE),
      .TAKE_MAX(1'b1)
  ) u_run_left (
      .i_clk   (i_clk),
      .i_values(i_best_left),
      .o_value (run_left)
  );

  thn_eye_tree #(
      .WIDTH   (CODE_W),
      .COUNT   (PINS_PER_LANE),
      .TAKE_MAX(1'b0)
  ) u_run_right (
      .i_clk   (i_clk),
      .i_values(i_best_right),
      .o_value (run_right)
  );

  always_ff @(posedge i_clk) begin
    has_left_r  <= i_best_first != '1;
    has_right_r <= i_best_last != '1;
    empty_r     <= run_left > run_right;
  end

  // FINE EDGE SCAN
  // Tracking the last failing left point and the first failing right point
  // of any pin gives the largest left edge and the smallest right edge of
  // the lane's pins, so the pins need no edges of their own. A re-measure
  // always scans from the start of its span.
  logic  lane_pass;
  logic  has_scan;
  code_t setup_code;
  edge_t right_init;

  assign lane_pass = i_pass == '1;

  always_comb begin
    if (i_remeasure) begin
      has_scan   = 1'b1;
      setup_code = i_span_start;
      right_init = edge_t'(i_span_start) - edge_t'(1);
    end else begin
      has_scan   = i_setup_right ? has_right_r : has_left_r;
      setup_code = (i_setup_right ? run_right : run_left) + i_setup_offset;
      right_init = edge_t'(run_right);
    end
  end

  thn_eye_edge u_edge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_code_load   (i_code_load),
      .i_code        (i_code),
      .i_setup       (i_setup),
      .i_setup_right (i_setup_right),
      .i_setup_first (i_setup_first),
      .i_has_scan    (has_scan),
      .i_setup_code  (setup_code),
      .i_hold_code   (run_left),
      .i_right_init  (right_init),
      .i_limit_en    (i_remeasure),
      .i_limit       (i_live_code),
      .i_left_result (i_left_result),
      .i_right_result(i_right_result),
      .i_pass        (lane_pass),
      .o_code        (o_code),
      .o_left_sum    (o_left_sum),
      .o_right_sum   (o_right_sum),
      .o_inner_fail  (o_inner_fail)
  );

  assign o_empty = empty_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  code_t expected_left;
  code_t expected_right;

  always_comb begin
    expected_left  = i_best_left[0];
    expected_right = i_best_right[0];
    for (int pin = 1; pin < PINS_PER_LANE; pin++) begin
      if (i_best_left[pin] > expected_left) begin
        expected_left = i_best_left[pin];
      end
      if (i_best_right[pin] < expected_right) begin
        expected_right = i_best_right[pin];
      end
    end
  end

  thn_eye_lane_settled_at_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_setup && !i_remeasure |-> run_left == expected_left && run_right == expected_right &&
        has_left_r == (i_best_first != '1) && has_right_r == (i_best_last != '1))
  else $error("thn_eye_lane: fine pass set up before the coarse runs settled");
`endif

endmodule
