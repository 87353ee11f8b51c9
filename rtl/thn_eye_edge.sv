// Trial code and fine edge scan of one pin or one lane in the eye search.
module thn_eye_edge
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // COARSE POINTS
    input logic  i_code_load,
    input code_t i_code,

    // SCAN SETUP
    input logic  i_setup,
    input logic  i_setup_right,
    input logic  i_setup_first,
    input logic  i_has_scan,
    input code_t i_setup_code,
    input code_t i_hold_code,
    input edge_t i_right_init,
    input logic  i_limit_en,
    input code_t i_limit,

    // SCAN RESULTS
    input  logic      i_left_result,
    input  logic      i_right_result,
    input  logic      i_pass,
    output code_t     o_code,
    output edge_sum_t o_left_sum,
    output edge_sum_t o_right_sum,
    output logic      o_inner_fail
);

  // A scan without a point on its side holds i_hold_code, which passed in the
  // coarse pass, and keeps the edge it was set up with. With the limit on, a
  // left scan only counts points at or below it and a right scan only points
  // at or above it. The edges are signed and one bit wider than a code,
  // because a failing code 1023 gives the left edge 1024 and a failing code
  // 0 the right edge -1.
  code_t code_inc;
  edge_t edge_above;
  edge_t edge_below;
  logic  left_counts;
  logic  right_counts;

  code_t code_r;
  code_t code_nxt;
  edge_t left_r;
  edge_t left_nxt;
  edge_t right_r;
  edge_t right_nxt;
  logic  has_scan_r;
  logic  has_scan_nxt;
  logic  found_r;
  logic  found_nxt;
  logic  first_r;
  logic  first_nxt;
  logic  left_fail_r;
  logic  left_fail_nxt;
  logic  right_fail_r;
  logic  right_fail_nxt;

  assign code_inc     = code_r + code_t'(1);
  assign edge_above   = edge_t'(code_r) + edge_t'(1);
  assign edge_below   = edge_t'(code_r) - edge_t'(1);
  assign left_counts  = !i_limit_en || code_r <= i_limit;
  assign right_counts = !i_limit_en || code_r >= i_limit;

  always_comb begin
    code_nxt       = code_r;
    left_nxt       = left_r;
    right_nxt      = right_r;
    has_scan_nxt   = has_scan_r;
    found_nxt      = found_r;
    first_nxt      = first_r;
    left_fail_nxt  = left_fail_r;
    right_fail_nxt = right_fail_r;
    if (i_code_load) begin
      code_nxt = i_code;
    end else if (i_setup) begin
      code_nxt     = i_has_scan ? i_setup_code : i_hold_code;
      has_scan_nxt = i_has_scan;
      if (i_setup_right) begin
        right_nxt      = i_right_init;
        found_nxt      = 1'b0;
        first_nxt      = 1'b1;
        right_fail_nxt = 1'b0;
      end else begin
        left_nxt      = edge_t'(code_nxt);
        left_fail_nxt = 1'b0;
      end
    end else if (i_left_result && has_scan_r) begin
      code_nxt = code_inc;
      if (left_counts) begin
        left_fail_nxt = !i_pass;
        if (!i_pass) begin
          left_nxt = edge_above;
        end
      end
    end else if (i_right_result && has_scan_r) begin
      code_nxt = code_inc;
      if (right_counts) begin
        first_nxt = 1'b0;
        if (!found_r) begin
          right_nxt = i_pass ? edge_t'(code_r) : edge_below;
        end
        if (!i_pass) begin
          found_nxt = 1'b1;
        end
        if (first_r && !i_pass) begin
          right_fail_nxt = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r       <= '0;
      has_scan_r   <= 1'b0;
      found_r      <= 1'b0;
      first_r      <= 1'b0;
      left_fail_r  <= 1'b0;
      right_fail_r <= 1'b0;
    end else begin
      code_r       <= code_nxt;
      has_scan_r   <= has_scan_nxt;
      found_r      <= found_nxt;
      first_r      <= first_nxt;
      left_fail_r  <= left_fail_nxt;
      right_fail_r <= right_fail_nxt;
    end
  end

  // Edges are loaded by the setup of their own side before any use.
  always_ff @(posedge i_clk) begin
    left_r  <= left_nxt;
    right_r <= right_nxt;
  end

  // EDGE SUMS
  // Each fine pass adds its edges to the sums at the setup of the same side
  // in the next pass. The left sum starts at 2**FINE_PASSES_W - 1, which
  // rounds the center to the nearest code with a half going down. A
  // re-measure runs one pass and weights its edges as all passes. The sums
  // trail the edges by one register, so a setup must not follow the setup of
  // its own side in the next cycle.
  localparam edge_sum_t LEFT_ROUND = edge_sum_t'(2 ** FINE_PASSES_W - 1);

  edge_sum_t left_weight;
  edge_sum_t right_weight;
  edge_sum_t left_base_r;
  edge_sum_t right_base_r;
  edge_sum_t left_sum_r;
  edge_sum_t right_sum_r;

  assign left_weight  = i_limit_en ? edge_sum_t'(left_r) <<< FINE_PASSES_W : edge_sum_t'(left_r);
  assign right_weight = i_limit_en ? edge_sum_t'(right_r) <<< FINE_PASSES_W : edge_sum_t'(right_r);

  always_ff @(posedge i_clk) begin
    if (i_setup && !i_setup_right) begin
      left_base_r <= i_setup_first ? LEFT_ROUND : left_sum_r;
    end
    if (i_setup && i_setup_right) begin
      right_base_r <= i_setup_first ? edge_sum_t'(0) : right_sum_r;
    end
    left_sum_r  <= left_base_r + left_weight;
    right_sum_r <= right_base_r + right_weight;
  end

  assign o_code       = code_r;
  assign o_left_sum   = left_sum_r;
  assign o_right_sum  = right_sum_r;
  assign o_inner_fail = left_fail_r || right_fail_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [3:0] commands;

  assign commands = {i_code_load, i_setup, i_left_result, i_right_result};

  thn_eye_edge_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(commands))
  else $error("thn_eye_edge: two commands in one cycle");

  thn_eye_edge_right_after_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_right_result && has_scan_r && right_counts && !found_r && i_pass |->
        edge_t'(code_r) >= right_r || first_r)
  else $error("thn_eye_edge: right edge moved down");

  thn_eye_edge_setup_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_setup |=> !(i_setup && i_setup_right == $past(
      i_setup_right
  )))
  else $error("thn_eye_edge: setup of one side in two consecutive cycles");
`endif

endmodule
