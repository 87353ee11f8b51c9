// Shared trial code, pin edges, lane edges and margin window of one lane without per-bit deskew.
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
    input  eye_cmd_t                      i_cmd,
    input  code_t                         i_span_start,
    input  code_t                         i_live_code,
    input  logic      [PINS_PER_LANE-1:0] i_pass,
    output code_t                         o_code,
    output edge_sum_t                     o_left_sum,
    output edge_sum_t                     o_right_sum,
    output edge_sum_t                     o_win_left_sum,
    output edge_sum_t                     o_win_right_sum,
    output logic                          o_empty,
    output logic                          o_inner_fail
);

  localparam int PIN_W = $clog2(PINS_PER_LANE);
  localparam int SHIFT_W = 3;

  typedef logic [PIN_W-1:0] lane_pin_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [EDGE_SUM_W-1:0] order_t;  // a sum with its sign bit flipped, ordered unsigned

  // COMMON COARSE RUN
  // The search sets up the fine pass at least as many cycles after the last
  // best row as the trees are deep, so the trees and flags carry no reset.
  code_t     run_left;
  code_t     run_right;
  lane_pin_t unused_run_left_pin;
  lane_pin_t unused_run_right_pin;
  logic      has_left_r;
  logic      has_right_r;
  logic      empty_r;

  thn_eye_tree #(
      .WIDTH   (CODE_W),
      .COUNT   (PINS_PER_LANE),
      .TAKE_MAX(1'b1)
  ) u_run_left (
      .i_clk   (i_clk),
      .i_values(i_best_left),
      .o_value (run_left),
      .o_index (unused_run_left_pin)
  );

  thn_eye_tree #(
      .WIDTH   (CODE_W),
      .COUNT   (PINS_PER_LANE),
      .TAKE_MAX(1'b0)
  ) u_run_right (
      .i_clk   (i_clk),
      .i_values(i_best_right),
      .o_value (run_right),
      .o_index (unused_run_right_pin)
  );

  always_ff @(posedge i_clk) begin
    has_left_r  <= i_best_first != '1;
    has_right_r <= i_best_last != '1;
    empty_r     <= run_left > run_right;
  end

  // PIN EDGES AT THE LANE'S POINTS
  edge_t     [PINS_PER_LANE-1:0] pin_left;
  edge_t     [PINS_PER_LANE-1:0] pin_right;
  edge_sum_t [PINS_PER_LANE-1:0] pin_left_sum;
  edge_sum_t [PINS_PER_LANE-1:0] pin_right_sum;
  logic      [PINS_PER_LANE-1:0] pin_inner_fail;

  thn_eye_edge #(
      .COUNT (PINS_PER_LANE),
      .CHOOSE(1'b1)
  ) u_edge (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd       (i_cmd),
      .i_run_left  (run_left),
      .i_run_right (run_right),
      .i_has_left  (has_left_r),
      .i_has_right (has_right_r),
      .i_span_start(i_span_start),
      .i_live_code (i_live_code),
      .i_pass      (i_pass),
      .o_code      (o_code),
      .o_left_edge (pin_left),
      .o_right_edge(pin_right),
      .o_left_sum  (pin_left_sum),
      .o_right_sum (pin_right_sum),
      .o_inner_fail(pin_inner_fail)
  );

  // CHOICE OF THE INNERMOST PINS
  // The pins' sums of the choosing passes are held once the lane measures,
  // so the trees settle early in its first measuring pass and stay.
  order_t    [PINS_PER_LANE-1:0] left_order;
  order_t    [PINS_PER_LANE-1:0] right_order;
  order_t                        left_best;
  order_t                        right_best;
  lane_pin_t                     left_pin;
  lane_pin_t                     right_pin;

  for (genvar pin = 0; pin < PINS_PER_LANE; pin++) begin : g_order
    assign left_order[pin] = {~pin_left_sum[pin][EDGE_SUM_W-1], pin_left_sum[pin][EDGE_SUM_W-2:0]};
    assign right_order[pin] = {
      ~pin_right_sum[pin][EDGE_SUM_W-1], pin_right_sum[pin][EDGE_SUM_W-2:0]
    };
  end

  thn_eye_tree #(
      .WIDTH   (EDGE_SUM_W),
      .COUNT   (PINS_PER_LANE),
      .TAKE_MAX(1'b1)
  ) u_choose_left (
      .i_clk   (i_clk),
      .i_values(left_order),
      .o_value (left_best),
      .o_index (left_pin)
  );

  thn_eye_tree #(
      .WIDTH   (EDGE_SUM_W),
      .COUNT   (PINS_PER_LANE),
      .TAKE_MAX(1'b0)
  ) u_choose_right (
      .i_clk   (i_clk),
      .i_values(right_order),
      .o_value (right_best),
      .o_index (right_pin)
  );

  // LANE EDGE SUMS
  // A measuring pass adds the chosen pins' edges times 2**(pass_shift+1),
  // because only half of the passes measure. The one pass of a single-pass
  // search, a short delay step and a re-measure both chooses and measures.
  edge_t     left_edge_r;
  edge_t     right_edge_r;
  shift_t    lane_shift;
  edge_sum_t left_round;

  assign lane_shift = (i_cmd.pass_shift == shift_t'(unsigned'(FINE_PASSES_W))) ? i_cmd.pass_shift :
      i_cmd.pass_shift + shift_t'(1);
  assign left_round = edge_sum_t'(2 ** FINE_PASSES_W) - (edge_sum_t'(1) <<< i_cmd.pass_shift);

  always_ff @(posedge i_clk) begin
    left_edge_r  <= pin_left[left_pin];
    right_edge_r <= pin_right[right_pin];
  end

  thn_eye_sum u_left_sum (
      .i_clk    (i_clk),
      .i_setup  (i_cmd.setup && !i_cmd.setup_right),
      .i_restart(i_cmd.setup_measure),
      .i_start  (left_round),
      .i_hold   (1'b0),
      .i_edge   (left_edge_r),
      .i_shift  (lane_shift),
      .o_sum    (o_left_sum)
  );

  thn_eye_sum u_right_sum (
      .i_clk    (i_clk),
      .i_setup  (i_cmd.setup && i_cmd.setup_right),
      .i_restart(i_cmd.setup_measure),
      .i_start  ('0),
      .i_hold   (1'b0),
      .i_edge   (right_edge_r),
      .i_shift  (lane_shift),
      .o_sum    (o_right_sum)
  );

  // WINDOW SUMS
  // The margins are taken from the innermost of the lane edge and the chosen
  // pin's edge over the choosing passes, so the window never reaches past
  // another pin's measured edge. The doubled choosing sums take the scale and
  // the rounding offset of the lane sums. A single pass both chooses and
  // measures, and its window is the lane's.
  logic      single_pass;
  edge_sum_t choose_left;
  edge_sum_t choose_right;
  edge_sum_t scaled_left_r;
  edge_sum_t scaled_right_r;
  edge_sum_t win_left_r;
  edge_sum_t win_right_r;

  assign single_pass  = lane_shift == i_cmd.pass_shift;
  assign choose_left  = signed'({~left_best[EDGE_SUM_W-1], left_best[EDGE_SUM_W-2:0]});
  assign choose_right = signed'({~right_best[EDGE_SUM_W-1], right_best[EDGE_SUM_W-2:0]});

  always_ff @(posedge i_clk) begin
    scaled_left_r  <= (choose_left <<< 1) - edge_sum_t'(2 ** FINE_PASSES_W);
    scaled_right_r <= choose_right <<< 1;
  end

  always_ff @(posedge i_clk) begin
    win_left_r  <= (single_pass || o_left_sum > scaled_left_r) ? o_left_sum : scaled_left_r;
    win_right_r <= (single_pass || o_right_sum < scaled_right_r) ? o_right_sum : scaled_right_r;
  end

  assign o_win_left_sum  = win_left_r;
  assign o_win_right_sum = win_right_r;

  // A re-measure loses the lane's side when any pin's innermost point fails.
  logic inner_fail_r;

  always_ff @(posedge i_clk) begin
    inner_fail_r <= pin_inner_fail != '0;
  end

  assign o_empty      = empty_r;
  assign o_inner_fail = inner_fail_r;

  logic unused_outputs;
  assign unused_outputs = ^{unused_run_left_pin, unused_run_right_pin};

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
    i_cmd.setup && !i_cmd.remeasure |-> run_left == expected_left &&
        run_right == expected_right && has_left_r == (i_best_first != '1) &&
        has_right_r == (i_best_last != '1))
  else $error("thn_eye_lane: fine pass set up before the coarse runs settled");

  // A later measuring pass reads the lane sums, so the choice trees must
  // have settled on the held sums of the choosing passes by then.
  localparam int CHOICE_LEVELS = $clog2(PINS_PER_LANE);

  typedef logic [3:0] age_t;

  order_t [PINS_PER_LANE-1:0] left_order_r;
  order_t [PINS_PER_LANE-1:0] right_order_r;
  age_t                       order_age_r;

  always_ff @(posedge i_clk) begin
    left_order_r  <= left_order;
    right_order_r <= right_order;
    if (!i_rst_n || left_order != left_order_r || right_order != right_order_r) begin
      order_age_r <= '0;
    end else if (order_age_r != '1) begin
      order_age_r <= order_age_r + age_t'(1);
    end
  end

  thn_eye_lane_choice_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.setup && i_cmd.setup_hold && !i_cmd.setup_measure |->
        order_age_r > age_t'(CHOICE_LEVELS))
  else $error("thn_eye_lane: lane edge measured before its pin choice settled");
`endif

endmodule
