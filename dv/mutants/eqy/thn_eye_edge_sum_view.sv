// thn_eye_edge of a lane as the search reads it: each side's sums only once a first-pass setup has restarted them.
module thn_eye_edge_sum_view
  import thn_pkg::*;
#(
    parameter int COUNT  = PINS_PER_LANE,
    parameter bit CHOOSE = 1'b1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  eye_cmd_t              i_cmd,
    input  code_t                 i_run_left,
    input  code_t                 i_run_right,
    input  logic                  i_has_left,
    input  logic                  i_has_right,
    input  code_t                 i_span_start,
    input  code_t                 i_live_code,
    input  logic      [COUNT-1:0] i_pass,
    output code_t                 o_code,
    output edge_t     [COUNT-1:0] o_left_edge,
    output edge_t     [COUNT-1:0] o_right_edge,
    output edge_sum_t [COUNT-1:0] o_left_sum,
    output edge_sum_t [COUNT-1:0] o_right_sum,
    output logic      [COUNT-1:0] o_inner_fail
);

  edge_sum_t [COUNT-1:0] left_sum;
  edge_sum_t [COUNT-1:0] right_sum;

  thn_eye_edge #(
      .COUNT (COUNT),
      .CHOOSE(CHOOSE)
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
      .o_left_sum  (left_sum),
      .o_right_sum (right_sum),
      .o_inner_fail(o_inner_fail)
  );

  // A side's sums count from the cycle after a first-pass setup of that
  // side that does not hold them, which restarts them and loads the hold.
  // The search never sets up a side in the cycle after its own setup, and
  // such a pair stops the count until the next restart.
  logic left_setup;
  logic right_setup;
  logic left_setup_r;
  logic right_setup_r;
  logic left_start_r;
  logic right_start_r;
  logic left_live_r;
  logic right_live_r;

  assign left_setup  = i_cmd.setup && !i_cmd.setup_right;
  assign right_setup = i_cmd.setup && i_cmd.setup_right;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_setup_r  <= 1'b0;
      right_setup_r <= 1'b0;
      left_start_r  <= 1'b0;
      right_start_r <= 1'b0;
      left_live_r   <= 1'b0;
      right_live_r  <= 1'b0;
    end else begin
      left_setup_r  <= left_setup;
      right_setup_r <= right_setup;
      left_start_r  <= left_setup && i_cmd.setup_first && !i_cmd.setup_hold && !left_setup_r;
      right_start_r <= right_setup && i_cmd.setup_first && !i_cmd.setup_hold && !right_setup_r;
      left_live_r   <= (left_live_r || left_start_r) && !(left_setup && left_setup_r);
      right_live_r  <= (right_live_r || right_start_r) && !(right_setup && right_setup_r);
    end
  end

  // Nothing reads the sums while the unit is in reset.
  assign o_left_sum  = (left_live_r && i_rst_n) ? left_sum : '0;
  assign o_right_sum = (right_live_r && i_rst_n) ? right_sum : '0;

endmodule
