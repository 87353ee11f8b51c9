// Centers, margins and minimum-margin check of the read-eye search.
module thn_eye_center
  import thn_pkg::*;
#(
    parameter bit PER_BIT_DESKEW = 1'b1
) (
    input  logic                     i_clk,
    input  code_t     [NUM_PINS-1:0] i_left,
    input  code_t     [NUM_PINS-1:0] i_right,
    input  pin_mask_t                i_pin_mask,
    input  margin_t                  i_min_margin,
    output code_t     [NUM_PINS-1:0] o_center,
    output margin_t   [NUM_PINS-1:0] o_win_left,
    output margin_t   [NUM_PINS-1:0] o_win_right,
    output pin_mask_t                o_fail
);

  localparam int SUM_W = CODE_W + 1;
  localparam int DIFF_W = CODE_W + 1;

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic signed [DIFF_W-1:0] diff_t;

  localparam diff_t MARGIN_TOP = diff_t'(2 ** MARGIN_W - 1);

  // The whole unit is a data pipeline without reset. The search waits for
  // its full depth after the edges settle before it reads any output.

  // CENTER
  code_t [NUM_PINS-1:0] center;
  logic  [NUM_PINS-1:0] lane_bad;

  if (PER_BIT_DESKEW) begin : g_pin_center
    code_t [NUM_PINS-1:0] center_r;

    always_ff @(posedge i_clk) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        center_r[pin] <= code_t'((sum_t'(i_left[pin]) + sum_t'(i_right[pin])) >> 1);
      end
    end

    assign center   = center_r;
    assign lane_bad = '0;
  end else begin : g_lane_center
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      code_t lane_left;
      code_t lane_right;
      code_t lane_center_r;
      logic  lane_bad_r;

      thn_eye_tree #(
          .WIDTH   (CODE_W),
          .COUNT   (PINS_PER_LANE),
          .TAKE_MAX(1'b1)
      ) u_left (
          .i_clk   (i_clk),
          .i_values(i_left[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .o_value (lane_left)
      );

      thn_eye_tree #(
          .WIDTH   (CODE_W),
          .COUNT   (PINS_PER_LANE),
          .TAKE_MAX(1'b0)
      ) u_right (
          .i_clk   (i_clk),
          .i_values(i_right[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .o_value (lane_right)
      );

      always_ff @(posedge i_clk) begin
        lane_center_r <= code_t'((sum_t'(lane_left) + sum_t'(lane_right)) >> 1);
        lane_bad_r    <= lane_left > lane_right;
      end

      for (genvar pin = 0; pin < PINS_PER_LANE; pin++) begin : g_pin
        assign center[lane*PINS_PER_LANE+pin]   = lane_center_r;
        assign lane_bad[lane*PINS_PER_LANE+pin] = lane_bad_r;
      end
    end
  end

  // MARGINS
  // A margin below zero can only occur on a lane without a common window,
  // which fails on its own, so it is clamped to zero.
  function automatic margin_t clamp(diff_t value);
    if (value < 0) begin
      return '0;
    end else if (value > MARGIN_TOP) begin
      return '1;
    end
    return margin_t'(value);
  endfunction

  margin_t   [NUM_PINS-1:0] win_left_r;
  margin_t   [NUM_PINS-1:0] win_right_r;
  pin_mask_t                bad_r;

  always_ff @(posedge i_clk) begin
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      win_left_r[pin]  <= clamp(diff_t'({1'b0, center[pin]}) - diff_t'({1'b0, i_left[pin]}));
      win_right_r[pin] <= clamp(diff_t'({1'b0, i_right[pin]}) - diff_t'({1'b0, center[pin]}));
    end
    bad_r <= lane_bad;
  end

  // MINIMUM MARGIN
  pin_mask_t fail_r;

  always_ff @(posedge i_clk) begin
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      fail_r[pin] <= i_pin_mask[pin] &&
          (bad_r[pin] || win_left_r[pin] < i_min_margin || win_right_r[pin] < i_min_margin);
    end
  end

  assign o_center    = center;
  assign o_win_left  = win_left_r;
  assign o_win_right = win_right_r;
  assign o_fail      = fail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_check
    if (PER_BIT_DESKEW) begin : g_inside
      // verilog_format: off
      property center_within_window;
        @(posedge i_clk)
          $stable(i_left[pin]) && $stable(i_right[pin]) && i_left[pin] <= i_right[pin]
          |=> center[pin] >= $past(i_left[pin]) && center[pin] <= $past(i_right[pin]);
      endproperty
      // verilog_format: on

      thn_eye_center_inside_window :
      assert property (center_within_window)
      else $error("thn_eye_center: center of pin %0d outside its window", pin);
    end
  end
`endif

endmodule
