// Trial code and fine edge scans of one pin, or of the pins of one lane at a shared code.
module thn_eye_edge
  import thn_pkg::*;
#(
    parameter int COUNT  = 1,
    parameter bit CHOOSE = 1'b0  // pin sums stop at the lane's first measuring pass
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMMANDS
    input eye_cmd_t i_cmd,

    // SPAN PLACEMENT
    input code_t i_run_left,    // d_L, also held by a side without a scan
    input code_t i_run_right,   // d_R
    input logic  i_has_left,
    input logic  i_has_right,
    input code_t i_span_start,  // re-measure
    input code_t i_live_code,   // re-measure

    // SCAN RESULTS
    input  logic      [COUNT-1:0] i_pass,
    output code_t                 o_code,
    output edge_t     [COUNT-1:0] o_left_edge,
    output edge_t     [COUNT-1:0] o_right_edge,
    output edge_sum_t [COUNT-1:0] o_left_sum,
    output edge_sum_t [COUNT-1:0] o_right_sum,
    output logic      [COUNT-1:0] o_inner_fail
);

  // SPAN START
  // The offset add and both range compares work on the run end in
  // parallel, so a span moved whole into the code range costs one add.
  code_t base;
  code_t base_sum;
  code_t span_code;
  code_t setup_code;
  logic  has_scan;
  edge_t right_init;

  assign base     = i_cmd.setup_right ? i_run_right : i_run_left;
  assign base_sum = base + i_cmd.setup_offset;

  always_comb begin
    if (i_cmd.remeasure) begin
      has_scan   = 1'b1;
      span_code  = i_span_start;
      right_init = edge_t'(i_span_start) - edge_t'(1);
    end else begin
      has_scan   = i_cmd.setup_right ? i_has_right : i_has_left;
      right_init = edge_t'(i_run_right);
      if (base < i_cmd.setup_low) begin
        span_code = '0;
      end else if (base > i_cmd.setup_high) begin
        span_code = i_cmd.setup_top;
      end else begin
        span_code = base_sum;
      end
    end
  end

  // SHARED CODE
  // A scan without a point on its side holds d_L, which passed in the
  // coarse pass. The code stays on the last point of a scan, and a setup
  // that no point follows leaves it where it is.
  code_t code_r;
  code_t code_nxt;
  logic  has_scan_r;
  logic  has_scan_nxt;
  logic  advance;

  assign advance    = (i_cmd.left_result || i_cmd.right_result) && has_scan_r;
  assign setup_code = has_scan ? span_code : i_run_left;

  always_comb begin
    code_nxt     = code_r;
    has_scan_nxt = has_scan_r;
    if (i_cmd.code_load) begin
      code_nxt = i_cmd.code;
    end else if (i_cmd.setup) begin
      if (i_cmd.setup_move) begin
        code_nxt = setup_code;
      end
      has_scan_nxt = has_scan;
    end else if (advance && !i_cmd.result_last) begin
      code_nxt = code_r + code_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r     <= '0;
      has_scan_r <= 1'b0;
    end else begin
      code_r     <= code_nxt;
      has_scan_r <= has_scan_nxt;
    end
  end

  // EDGE WEIGHTS
  // A pass adds its edges times 2**pass_shift, so the sums of every pass
  // count are scaled to 2**FINE_PASSES_W passes. The left sum starts at
  // 2**FINE_PASSES_W - 2**pass_shift, which rounds the center to the
  // nearest code with a half going down.
  localparam int SHIFT_W = 3;

  typedef logic [SHIFT_W-1:0] shift_t;

  shift_t    shift;
  edge_sum_t left_round;

  assign shift      = i_cmd.pass_shift;
  assign left_round = edge_sum_t'(2 ** FINE_PASSES_W) - (edge_sum_t'(1) <<< shift);

  // A left scan only counts points at or below d_R and a right scan only
  // points at or above d_L, because a span can reach past the other end of
  // a short run. In a re-measure the live code takes the place of both run
  // ends. The edges are signed
  // and one bit wider than a code, because a failure at code 1023 gives the
  // left edge 1024 and a failure at code 0 the right edge -1.
  edge_t edge_above;
  edge_t edge_below;
  logic  left_counts;
  logic  right_counts;

  assign edge_above   = edge_t'(code_r) + edge_t'(1);
  assign edge_below   = edge_t'(code_r) - edge_t'(1);
  assign left_counts  = code_r <= (i_cmd.remeasure ? i_live_code : i_run_right);
  assign right_counts = code_r >= (i_cmd.remeasure ? i_live_code : i_run_left);

  // The sums of the choosing passes are kept from the cycle after the setup
  // of the lane's first measuring pass, which still adds the last edges.
  logic left_hold;
  logic right_hold;

  if (CHOOSE) begin : g_hold
    logic left_hold_r;
    logic right_hold_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        left_hold_r  <= 1'b0;
        right_hold_r <= 1'b0;
      end else if (i_cmd.setup) begin
        if (i_cmd.setup_right) begin
          right_hold_r <= i_cmd.setup_hold;
        end else begin
          left_hold_r <= i_cmd.setup_hold;
        end
      end
    end

    assign left_hold  = left_hold_r;
    assign right_hold = right_hold_r;
  end else begin : g_free
    assign left_hold  = 1'b0;
    assign right_hold = 1'b0;
  end

  // PER-PIN EDGES AND SUMS
  for (genvar pin = 0; pin < COUNT; pin++) begin : g_pin
    edge_t left_r;
    edge_t left_nxt;
    edge_t right_r;
    edge_t right_nxt;
    logic  found_r;
    logic  found_nxt;
    logic  first_r;
    logic  first_nxt;
    logic  left_fail_r;
    logic  left_fail_nxt;
    logic  right_fail_r;
    logic  right_fail_nxt;

    always_comb begin
      left_nxt       = left_r;
      right_nxt      = right_r;
      found_nxt      = found_r;
      first_nxt      = first_r;
      left_fail_nxt  = left_fail_r;
      right_fail_nxt = right_fail_r;
      if (i_cmd.setup) begin
        if (i_cmd.setup_right) begin
          right_nxt      = right_init;
          found_nxt      = 1'b0;
          first_nxt      = 1'b1;
          right_fail_nxt = 1'b0;
        end else begin
          left_nxt      = edge_t'(setup_code);
          left_fail_nxt = 1'b0;
        end
      end else if (i_cmd.left_result && has_scan_r && left_counts) begin
        left_fail_nxt = !i_pass[pin];
        if (!i_pass[pin]) begin
          left_nxt = edge_above;
        end
      end else if (i_cmd.right_result && has_scan_r && right_counts) begin
        first_nxt = 1'b0;
        if (!found_r) begin
          right_nxt = i_pass[pin] ? edge_t'(code_r) : edge_below;
        end
        if (!i_pass[pin]) begin
          found_nxt = 1'b1;
        end
        if (first_r && !i_pass[pin]) begin
          right_fail_nxt = 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        found_r      <= 1'b0;
        first_r      <= 1'b0;
        left_fail_r  <= 1'b0;
        right_fail_r <= 1'b0;
      end else begin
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

    thn_eye_sum u_left_sum (
        .i_clk    (i_clk),
        .i_setup  (i_cmd.setup && !i_cmd.setup_right),
        .i_restart(i_cmd.setup_first),
        .i_start  (left_round),
        .i_hold   (left_hold),
        .i_edge   (left_r),
        .i_shift  (shift),
        .o_sum    (o_left_sum[pin])
    );

    thn_eye_sum u_right_sum (
        .i_clk    (i_clk),
        .i_setup  (i_cmd.setup && i_cmd.setup_right),
        .i_restart(i_cmd.setup_first),
        .i_start  ('0),
        .i_hold   (right_hold),
        .i_edge   (right_r),
        .i_shift  (shift),
        .o_sum    (o_right_sum[pin])
    );

    assign o_left_edge[pin]  = left_r;
    assign o_right_edge[pin] = right_r;
    assign o_inner_fail[pin] = left_fail_r || right_fail_r;
  end

  assign o_code = code_r;

  // Row commands belong to the pin records, and only a lane measures.
  logic unused_cmd;
  assign unused_cmd = ^{
    i_cmd.row_sel,
    i_cmd.row_write,
    i_cmd.scan_clear,
    i_cmd.scan_advance,
    i_cmd.scan_first,
    i_cmd.scan_last,
    i_cmd.lone_write,
    i_cmd.prev_code,
    i_cmd.setup_measure,
    i_cmd.setup_hold
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [3:0] commands;

  assign commands = {i_cmd.code_load, i_cmd.setup, i_cmd.left_result, i_cmd.right_result};

  thn_eye_edge_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(commands))
  else $error("thn_eye_edge: two commands in one cycle");

  thn_eye_edge_setup_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.setup |=> !(i_cmd.setup && i_cmd.setup_right == $past(
      i_cmd.setup_right
  )))
  else $error("thn_eye_edge: setup of one side in two consecutive cycles");

  thn_eye_edge_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.setup |-> i_cmd.pass_shift <= shift_t'(unsigned'(FINE_PASSES_W)))
  else $error("thn_eye_edge: pass weight above the sum range");

  thn_eye_edge_span_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.setup && has_scan && !i_cmd.remeasure |-> span_code <= i_cmd.setup_top)
  else $error("thn_eye_edge: fine span leaves the code range");

  thn_eye_edge_right_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmd.right_result && has_scan_r && right_counts && !g_pin[0].found_r && i_pass[0] |->
        edge_t'(code_r) >= g_pin[0].right_r || g_pin[0].first_r)
  else $error("thn_eye_edge: right edge moved down");
`endif

endmodule
