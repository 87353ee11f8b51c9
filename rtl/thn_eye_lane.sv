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
    input  logic                      i_code_load,
    input  code_t                     i_code,
    input  logic                      i_setup,
    input  logic                      i_setup_right,
    input  code_t                     i_setup_offset,
    input  logic                      i_left_result,
    input  logic                      i_right_result,
    input  logic  [PINS_PER_LANE-1:0] i_pass,
    output code_t                     o_code,
    output code_t                     o_left,
    output code_t                     o_right,
    output logic                      o_empty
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
  // the lane's pins, so the pins need no edges of their own.
  logic  lane_pass;
  code_t setup_code;
  code_t code_inc;

  code_t code_r;
  code_t code_nxt;
  code_t left_r;
  code_t left_nxt;
  code_t right_r;
  code_t right_nxt;
  logic  found_r;
  logic  found_nxt;

  assign lane_pass  = i_pass == '1;
  assign setup_code = (i_setup_right ? run_right : run_left) + i_setup_offset;
  assign code_inc   = code_r + code_t'(1);

  always_comb begin
    code_nxt  = code_r;
    left_nxt  = left_r;
    right_nxt = right_r;
    found_nxt = found_r;
    if (i_code_load) begin
      code_nxt = i_code;
    end else if (i_setup && !i_setup_right) begin
      code_nxt = has_left_r ? setup_code : run_left;
      left_nxt = code_nxt;
    end else if (i_setup) begin
      code_nxt  = has_right_r ? setup_code : run_left;
      right_nxt = run_right;
      found_nxt = 1'b0;
    end else if (i_left_result && has_left_r) begin
      code_nxt = code_inc;
      if (!lane_pass) begin
        left_nxt = code_inc;
      end
    end else if (i_right_result && has_right_r) begin
      code_nxt = code_inc;
      if (!found_r && lane_pass) begin
        right_nxt = code_r;
      end
      if (!lane_pass) begin
        found_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r  <= '0;
      found_r <= 1'b0;
    end else begin
      code_r  <= code_nxt;
      found_r <= found_nxt;
    end
  end

  // Edges are loaded by the setup of their own side before any use.
  always_ff @(posedge i_clk) begin
    left_r  <= left_nxt;
    right_r <= right_nxt;
  end

  assign o_code  = code_r;
  assign o_left  = left_r;
  assign o_right = right_r;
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
    i_setup |-> run_left == expected_left && run_right == expected_right &&
        has_left_r == (i_best_first != '1) && has_right_r == (i_best_last != '1))
  else $error("thn_eye_lane: fine pass set up before the coarse runs settled");

  logic [3:0] commands;

  assign commands = {i_code_load, i_setup, i_left_result, i_right_result};

  thn_eye_lane_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(commands))
  else $error("thn_eye_lane: two commands in one cycle");
`endif

endmodule
