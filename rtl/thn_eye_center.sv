// Centers, margins and minimum-margin check of the eye search.
module thn_eye_center
  import thn_pkg::*;
#(
    parameter int COUNT = NUM_PINS
) (
    input  logic                  i_clk,
    input  edge_sum_t [COUNT-1:0] i_left,
    input  edge_sum_t [COUNT-1:0] i_right,
    input  edge_sum_t [COUNT-1:0] i_win_left,    // margin window edges, up to a cycle later
    input  edge_sum_t [COUNT-1:0] i_win_right,
    input  logic      [COUNT-1:0] i_empty,
    input  logic      [COUNT-1:0] i_mask,
    input  logic                  i_fixed,
    input  code_t     [COUNT-1:0] i_fixed_code,
    input  margin_t               i_min_margin,
    output code_t     [COUNT-1:0] o_center,
    output margin_t   [COUNT-1:0] o_win_left,
    output margin_t   [COUNT-1:0] o_win_right,
    output logic      [COUNT-1:0] o_fail
);

  // The edges arrive as signed sums over the fine passes, scaled to 2**SHIFT
  // passes whatever the pass count.
  localparam int SHIFT = FINE_PASSES_W;
  localparam int SUM_W = EDGE_SUM_W + 1;
  localparam int CENTER_W = SUM_W - SHIFT - 1;
  localparam int DIFF_W = SUM_W;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [CENTER_W-1:0] center_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [DIFF_W-SHIFT-1:0] steps_t;

  localparam steps_t MARGIN_TOP = steps_t'(2 ** MARGIN_W - 1);

  // The whole unit is a data pipeline without reset. The search waits for
  // its full depth after the edges settle before it reads any output.

  // CENTER
  // The left sum carries 2**SHIFT less one pass weight from the edge units,
  // so the shift rounds the mean of the two edges to the nearest code, a
  // half going down.
  // The center runs from -1 to 1023 and stays signed until the margins are
  // taken. A center of -1 always has a negative left margin, so its
  // truncated code is never committed.
  center_t [COUNT-1:0] center_r;

  always_ff @(posedge i_clk) begin
    for (int window = 0; window < COUNT; window++) begin
      center_r[window] <= i_fixed ? center_t'(i_fixed_code[window]) :
          center_t'((sum_t'(i_left[window]) + sum_t'(i_right[window])) >>> (SHIFT + 1));
    end
  end

  // MARGINS
  // Each margin is the distance from the code to the mean window edge,
  // rounded down. Filling the low bits of the scaled code with ones takes out
  // the rounding offset of the left sum, because the sums are whole multiples
  // of one pass weight and the offset falls short of 2**SHIFT by exactly one.
  // A margin below zero means the code lies outside its window. The search
  // meets it in an empty or a single-code window, in a lane whose innermost
  // edges of the choosing passes exclude the code, or in a re-measure when an
  // edge crossed the live code, and all fail.
  function automatic margin_t clamp(steps_t value);
    if (value < 0) begin
      return '0;
    end else if (value > MARGIN_TOP) begin
      return '1;
    end
    return margin_t'(value);
  endfunction

  // Distances from the code to the mean edges, scaled by 2**SHIFT
  function automatic diff_t left_distance(center_t code, edge_sum_t edge_sum);
    return diff_t'(signed'({code, {SHIFT{1'b1}}})) - diff_t'(edge_sum);
  endfunction

  function automatic diff_t right_distance(center_t code, edge_sum_t edge_sum);
    return diff_t'(edge_sum) - diff_t'(signed'({code, {SHIFT{1'b0}}}));
  endfunction

  margin_t [COUNT-1:0] win_left_r;
  margin_t [COUNT-1:0] win_right_r;
  logic    [COUNT-1:0] empty_r;
  steps_t  [COUNT-1:0] diff_left;
  steps_t  [COUNT-1:0] diff_right;

  for (genvar window = 0; window < COUNT; window++) begin : g_diff
    diff_t scaled_left;
    diff_t scaled_right;

    assign scaled_left = left_distance(center_r[window], i_win_left[window]);
    assign scaled_right = right_distance(center_r[window], i_win_right[window]);
    assign diff_left[window] = steps_t'(scaled_left >>> SHIFT);
    assign diff_right[window] = steps_t'(scaled_right >>> SHIFT);
  end

  always_ff @(posedge i_clk) begin
    for (int window = 0; window < COUNT; window++) begin
      win_left_r[window]  <= clamp(diff_left[window]);
      win_right_r[window] <= clamp(diff_right[window]);
      empty_r[window]     <= i_empty[window] || diff_left[window] < 0 || diff_right[window] < 0;
    end
  end

  // MINIMUM MARGIN
  logic [COUNT-1:0] fail_r;

  always_ff @(posedge i_clk) begin
    for (int window = 0; window < COUNT; window++) begin
      fail_r[window] <= i_mask[window] && (empty_r[window] ||
          win_left_r[window] < i_min_margin || win_right_r[window] < i_min_margin);
    end
  end

  for (genvar window = 0; window < COUNT; window++) begin : g_code
    assign o_center[window] = code_t'(center_r[window]);
  end
  assign o_win_left  = win_left_r;
  assign o_win_right = win_right_r;
  assign o_fail      = fail_r;

  // ASSERTIONS
  // A window whose mean edges lie at least two codes apart gets its code
  // strictly inside them. The margins may come from narrower window edges,
  // so the check takes its own distances to the code sums.
`ifndef SYNTHESIS
  for (genvar window = 0; window < COUNT; window++) begin : g_check
    diff_t code_left;
    diff_t code_right;

    assign code_left  = left_distance(center_r[window], i_left[window]);
    assign code_right = right_distance(center_r[window], i_right[window]);

    // verilog_format: off
    property center_within_window;
      @(posedge i_clk)
        !i_fixed && $stable(i_left[window]) && $stable(i_right[window]) &&
            sum_t'(i_left[window]) + sum_t'(2 ** SHIFT + 1) <= sum_t'(i_right[window])
        |=> !$stable(i_left[window]) || !$stable(i_right[window]) ||
            (code_left >= 0 && code_right >= 0);
    endproperty
    // verilog_format: on

    thn_eye_center_inside_window :
    assert property (center_within_window)
    else $error("thn_eye_center: center %0d outside its window", window);
  end
`endif

endmodule
