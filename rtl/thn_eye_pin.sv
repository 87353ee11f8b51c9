// Pass record, run tracker, best coarse run and fine edge scans of one pin in the eye search.
module thn_eye_pin
  import thn_pkg::*;
#(
    parameter int LEN_W = $clog2(MAX_COARSE_POINTS + 1),
    parameter bit PER_BIT_DESKEW = 1'b1  // the pin scans its own fine edges
) (
    input logic i_clk,
    input logic i_rst_n,

    // COMMANDS
    input eye_cmd_t i_cmd,
    input logic     i_pass,

    // ROW SCAN
    output logic [MAX_COARSE_POINTS-1:0] o_lone,  // positions with a lone failing point
    output logic [            LEN_W-1:0] o_width,

    // BEST ROW
    input  logic  i_best_load,
    output logic  o_has_window,
    output logic  o_two_region,
    output code_t o_best_left,
    output code_t o_best_right,
    output logic  o_best_first,
    output logic  o_best_last,

    // FINE EDGES
    input  code_t     i_span_start,  // re-measure
    input  code_t     i_live_code,   // re-measure
    output code_t     o_code,
    output edge_sum_t o_left_sum,
    output edge_sum_t o_right_sum,
    output logic      o_inner_fail
);

  localparam int POINTS = MAX_COARSE_POINTS;

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [1:0] runs_t;

  localparam runs_t RUNS_MAX = '1;

  // PASS RECORD
  // Each row writes positions 0 to dly_count-1 before the scan shifts them
  // out through bit 0, so the record needs no reset.
  logic [POINTS-1:0] pass_r;
  logic [POINTS-1:0] pass_nxt;
  logic              prev_r;
  logic              prev_nxt;
  logic              lone;

  assign lone = !i_cmd.scan_first && !i_cmd.scan_last && prev_r && !pass_r[0] && pass_r[1];

  // Lone positions of the whole row, read before the scan shifts it
  always_comb begin
    o_lone = '0;
    for (int pos = 1; pos < POINTS - 1; pos++) begin
      o_lone[pos] = pass_r[pos-1] && !pass_r[pos] && pass_r[pos+1];
    end
  end

  always_comb begin
    pass_nxt = pass_r;
    prev_nxt = prev_r;
    if (i_cmd.row_write) begin
      for (int pos = 0; pos < POINTS; pos++) begin
        if (i_cmd.row_sel[pos]) begin
          pass_nxt[pos] = i_pass;
        end
      end
    end else if (i_cmd.scan_advance) begin
      pass_nxt = pass_r >> 1;
      prev_nxt = pass_r[0];
    end else if (i_cmd.lone_write && lone) begin
      pass_nxt[0] = i_pass;
    end
    if (i_cmd.scan_clear) begin
      prev_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    pass_r <= pass_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_r <= 1'b0;
    end else begin
      prev_r <= prev_nxt;
    end
  end

  // RUN TRACKER
  logic  bit_now;
  logic  run_ends;
  logic  run_wider;
  len_t  run_len;
  code_t run_start;
  logic  run_first;
  code_t run_end;

  len_t  cur_len_r;
  len_t  cur_len_nxt;
  code_t cur_start_r;
  code_t cur_start_nxt;
  logic  cur_first_r;
  logic  cur_first_nxt;
  runs_t runs_r;
  runs_t runs_nxt;
  len_t  wide_len_r;
  len_t  wide_len_nxt;
  code_t wide_start_r;
  code_t wide_start_nxt;
  code_t wide_end_r;
  code_t wide_end_nxt;
  logic  wide_first_r;
  logic  wide_first_nxt;
  logic  wide_last_r;
  logic  wide_last_nxt;

  assign bit_now   = pass_r[0];
  assign run_len   = cur_len_r + len_t'(bit_now);
  assign run_start = (cur_len_r == '0) ? i_cmd.code : cur_start_r;
  assign run_first = (cur_len_r == '0) ? i_cmd.scan_first : cur_first_r;
  assign run_end   = bit_now ? i_cmd.code : i_cmd.prev_code;
  assign run_ends  = bit_now ? i_cmd.scan_last : (cur_len_r != '0);

  // A run that only ties the widest one does not replace it, which keeps the
  // run that starts lowest.
  assign run_wider = bit_now ? (cur_len_r >= wide_len_r) : (cur_len_r > wide_len_r);

  always_comb begin
    cur_len_nxt    = cur_len_r;
    cur_start_nxt  = cur_start_r;
    cur_first_nxt  = cur_first_r;
    runs_nxt       = runs_r;
    wide_len_nxt   = wide_len_r;
    wide_start_nxt = wide_start_r;
    wide_end_nxt   = wide_end_r;
    wide_first_nxt = wide_first_r;
    wide_last_nxt  = wide_last_r;
    if (i_cmd.scan_clear) begin
      cur_len_nxt  = '0;
      runs_nxt     = '0;
      wide_len_nxt = '0;
    end else if (i_cmd.scan_advance) begin
      cur_len_nxt   = (bit_now && !i_cmd.scan_last) ? run_len : '0;
      cur_start_nxt = run_start;
      cur_first_nxt = run_first;
      if (run_ends) begin
        if (runs_r != RUNS_MAX) begin
          runs_nxt = runs_r + runs_t'(1);
        end
        if (run_wider) begin
          wide_len_nxt   = run_len;
          wide_start_nxt = run_start;
          wide_end_nxt   = run_end;
          wide_first_nxt = run_first;
          wide_last_nxt  = bit_now && i_cmd.scan_last;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_len_r  <= '0;
      runs_r     <= '0;
      wide_len_r <= '0;
    end else begin
      cur_len_r  <= cur_len_nxt;
      runs_r     <= runs_nxt;
      wide_len_r <= wide_len_nxt;
    end
  end

  // Codes and flags of a run are only read while its length is nonzero.
  always_ff @(posedge i_clk) begin
    cur_start_r  <= cur_start_nxt;
    cur_first_r  <= cur_first_nxt;
    wide_start_r <= wide_start_nxt;
    wide_end_r   <= wide_end_nxt;
    wide_first_r <= wide_first_nxt;
    wide_last_r  <= wide_last_nxt;
  end

  assign o_width = wide_len_r;

  // BEST ROW
  code_t best_left_r;
  code_t best_right_r;
  logic  best_first_r;
  logic  best_last_r;
  logic  best_has_r;
  logic  best_multi_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      best_has_r   <= 1'b0;
      best_multi_r <= 1'b0;
    end else if (i_best_load) begin
      best_has_r   <= wide_len_r != '0;
      best_multi_r <= runs_r >= runs_t'(2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_best_load) begin
      best_left_r  <= wide_start_r;
      best_right_r <= wide_end_r;
      best_first_r <= wide_first_r;
      best_last_r  <= wide_last_r;
    end
  end

  assign o_has_window = best_has_r;
  assign o_two_region = best_multi_r;
  assign o_best_left  = best_left_r;
  assign o_best_right = best_right_r;
  assign o_best_first = best_first_r;
  assign o_best_last  = best_last_r;

  // FINE EDGES
  // Without per-bit deskew the pins of a lane share one scan in thn_eye_lane.
  if (PER_BIT_DESKEW) begin : g_edge
    edge_t unused_left_edge;
    edge_t unused_right_edge;

    thn_eye_edge #(
        .COUNT (1),
        .CHOOSE(1'b0)
    ) u_edge (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd       (i_cmd),
        .i_run_left  (best_left_r),
        .i_run_right (best_right_r),
        .i_has_left  (!best_first_r),
        .i_has_right (!best_last_r),
        .i_span_start(i_span_start),
        .i_live_code (i_live_code),
        .i_pass      (i_pass),
        .o_code      (o_code),
        .o_left_edge (unused_left_edge),
        .o_right_edge(unused_right_edge),
        .o_left_sum  (o_left_sum),
        .o_right_sum (o_right_sum),
        .o_inner_fail(o_inner_fail)
    );

    logic unused_edges;
    assign unused_edges = ^{unused_left_edge, unused_right_edge};
  end else begin : g_no_edge
    assign o_code       = '0;
    assign o_left_sum   = '0;
    assign o_right_sum  = '0;
    assign o_inner_fail = 1'b0;

    logic unused_edge_inputs;
    assign unused_edge_inputs = ^{i_cmd, i_span_start, i_live_code};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [3:0] commands;

  assign commands = {i_cmd.row_write, i_cmd.scan_clear, i_cmd.scan_advance, i_cmd.lone_write};

  thn_eye_pin_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(commands))
  else $error("thn_eye_pin: two commands in one cycle");

  thn_eye_pin_row_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd.row_write |-> $onehot(
      i_cmd.row_sel
  ))
  else $error("thn_eye_pin: row write without a single position");

  thn_eye_pin_run_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cur_len_r <= len_t'(POINTS) && wide_len_r <= len_t'(POINTS))
  else $error("thn_eye_pin: run longer than a row");
`endif

endmodule
