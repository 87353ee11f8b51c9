// First code of each re-measure scan, a written edge less the scan half-width.
module thn_eye_span
  import thn_pkg::*;
#(
    parameter int COUNT  = NUM_PINS,
    parameter int HALF_W = 7
) (
    input  logic               i_clk,
    input  logic               i_right,
    input  code_t [ COUNT-1:0] i_code,
    input  span_t [ COUNT-1:0] i_left,
    input  span_t [ COUNT-1:0] i_right_dist,
    input  logic  [HALF_W-1:0] i_half,
    input  code_t              i_top,
    output code_t [ COUNT-1:0] o_start
);

  localparam int POS_W = CODE_W + 2;

  typedef logic signed [POS_W-1:0] pos_t;

  // The unit is a data pipeline without reset. The search holds its inputs
  // for the full depth before it reads o_start.

  // INPUT REGISTERS
  // The distances arrive through a subtract in the live store, so they are
  // registered before the edge add.
  logic              right_r;
  code_t [COUNT-1:0] code_r;
  span_t [COUNT-1:0] dist_r;

  always_ff @(posedge i_clk) begin
    right_r <= i_right;
    code_r  <= i_code;
    for (int window = 0; window < COUNT; window++) begin
      dist_r[window] <= i_right ? i_right_dist[window] : i_left[window];
    end
  end

  // STORED EDGE
  pos_t [COUNT-1:0] edge_r;

  always_ff @(posedge i_clk) begin
    for (int window = 0; window < COUNT; window++) begin
      edge_r[window] <= right_r ? pos_t'({2'b00, code_r[window]}) + pos_t'({4'b0000, dist_r[window]}) :
          pos_t'({2'b00, code_r[window]}) - pos_t'({4'b0000, dist_r[window]});
    end
  end

  // SPAN START
  pos_t [COUNT-1:0] low_r;

  always_ff @(posedge i_clk) begin
    for (int window = 0; window < COUNT; window++) begin
      low_r[window] <= edge_r[window] - pos_t'({{(POS_W - HALF_W) {1'b0}}, i_half});
    end
  end

  // A span that would leave the code range is moved inside it whole.
  code_t [COUNT-1:0] start_r;

  always_ff @(posedge i_clk) begin
    for (int window = 0; window < COUNT; window++) begin
      if (low_r[window] < 0) begin
        start_r[window] <= '0;
      end else if (low_r[window] > pos_t'({2'b00, i_top})) begin
        start_r[window] <= i_top;
      end else begin
        start_r[window] <= code_t'(low_r[window]);
      end
    end
  end

  assign o_start = start_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar window = 0; window < COUNT; window++) begin : g_check
    thn_eye_span_inside_range :
    assert property (@(posedge i_clk) $stable(i_top) [* 3] |-> o_start[window] <= i_top)
    else $error("thn_eye_span: scan %0d starts above the last start code", window);
  end
`endif

endmodule
