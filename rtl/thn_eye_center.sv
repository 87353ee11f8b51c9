// Centers, margins and minimum-margin check of the eye search.
module thn_eye_center
  import thn_pkg::*;
#(
    parameter int COUNT = NUM_PINS
) (
    input  logic                i_clk,
    input  code_t   [COUNT-1:0] i_left,
    input  code_t   [COUNT-1:0] i_right,
    input  logic    [COUNT-1:0] i_empty,
    input  logic    [COUNT-1:0] i_mask,
    input  logic                i_fixed,
    input  code_t   [COUNT-1:0] i_fixed_code,
    input  margin_t             i_min_margin,
    output code_t   [COUNT-1:0] o_center,
    output margin_t [COUNT-1:0] o_win_left,
    output margin_t [COUNT-1:0] o_win_right,
    output logic    [COUNT-1:0] o_fail
);

  localparam int SUM_W = CODE_W + 1;
  localparam int DIFF_W = CODE_W + 1;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  localparam diff_t MARGIN_TOP = diff_t'(2 ** MARGIN_W - 1);

  // The whole unit is a data pipeline without reset. The search waits for
  // its full depth after the edges settle before it reads any output.

  // CENTER
  code_t [COUNT-1:0] center_r;

  always_ff @(posedge i_clk) begin
    for (int window = 0; window < COUNT; window++) begin
      center_r[window] <= i_fixed ? i_fixed_code[window] :
          code_t'((sum_t'(i_left[window]) + sum_t'(i_right[window])) >> 1);
    end
  end

  // MARGINS
  // A margin below zero means the code lies outside its window. The search
  // only meets it in an empty window, a re-measure when an edge crossed the
  // live code, and both fail.
  function automatic margin_t clamp(diff_t value);
    if (value < 0) begin
      return '0;
    end else if (value > MARGIN_TOP) begin
      return '1;
    end
    return margin_t'(value);
  endfunction

  margin_t [COUNT-1:0] win_left_r;
  margin_t [COUNT-1:0] win_right_r;
  logic    [COUNT-1:0] empty_r;
  diff_t   [COUNT-1:0] diff_left;
  diff_t   [COUNT-1:0] diff_right;

  for (genvar window = 0; window < COUNT; window++) begin : g_diff
    assign diff_left[window] = diff_t'({1'b0, center_r[window]}) - diff_t'({1'b0, i_left[window]});
    assign diff_right[window] = diff_t'({1'b0, i_right[window]}) - diff_t'({1'b0, center_r[window]});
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

  assign o_center    = center_r;
  assign o_win_left  = win_left_r;
  assign o_win_right = win_right_r;
  assign o_fail      = fail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar window = 0; window < COUNT; window++) begin : g_check
    // verilog_format: off
    property center_within_window;
      @(posedge i_clk)
        !i_fixed && $stable(i_left[window]) && $stable(i_right[window]) &&
            i_left[window] <= i_right[window]
        |=> center_r[window] >= $past(i_left[window]) && center_r[window] <= $past(i_right[window]);
    endproperty
    // verilog_format: on

    thn_eye_center_inside_window :
    assert property (center_within_window)
    else $error("thn_eye_center: center %0d outside its window", window);
  end
`endif

endmodule
