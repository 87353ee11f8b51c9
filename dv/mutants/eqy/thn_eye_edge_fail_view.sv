// thn_eye_edge of one pin as thn_eye reads it: the inner-fail flag only after a counted point of the left scan.
module thn_eye_edge_fail_view
  import thn_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  eye_cmd_t  i_cmd,
    input  code_t     i_run_left,
    input  code_t     i_run_right,
    input  logic      i_has_left,
    input  logic      i_has_right,
    input  code_t     i_span_start,
    input  code_t     i_live_code,
    input  logic      i_pass,
    output code_t     o_code,
    output edge_t     o_left_edge,
    output edge_t     o_right_edge,
    output edge_sum_t o_left_sum,
    output edge_sum_t o_right_sum,
    output logic      o_inner_fail
);

  logic inner_fail;

  thn_eye_edge #(
      .COUNT (1),
      .CHOOSE(1'b0)
  ) u_edge (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cmd       (i_cmd),
      .i_run_left  (i_run_left),
      .i_run_right (i_run_right),
      .i_has_left  (i_has_left),
      .i_has_right (i_has_right),
      .i_span_start(i_span_start),
      .i_live_code (i_live_code),
      .i_pass      (i_pass),
      .o_code      (o_code),
      .o_left_edge (o_left_edge),
      .o_right_edge(o_right_edge),
      .o_left_sum  (o_left_sum),
      .o_right_sum (o_right_sum),
      .o_inner_fail(inner_fail)
  );

  // Scan flag and counted points as the pin keeps them. A re-measure scan
  // always starts at or below the live code, so its first point counts.
  logic scan_r;
  logic left_seen_r;
  logic counted_left;

  assign counted_left = i_cmd.left_result && !i_cmd.setup && !i_cmd.code_load && scan_r &&
      o_code <= (i_cmd.remeasure ? i_live_code : i_run_right);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r      <= 1'b0;
      left_seen_r <= 1'b0;
    end else begin
      if (!i_cmd.code_load && i_cmd.setup) begin
        scan_r <= i_cmd.remeasure || (i_cmd.setup_right ? i_has_right : i_has_left);
      end
      if (i_cmd.setup && !i_cmd.setup_right) begin
        left_seen_r <= 1'b0;
      end else if (counted_left) begin
        left_seen_r <= 1'b1;
      end
    end
  end

  assign o_inner_fail = left_seen_r && inner_fail;

endmodule
