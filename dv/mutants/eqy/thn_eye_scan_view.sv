// thn_eye_pin or thn_eye_lane as thn_eye drives and reads its fine scans: edges read only after a whole scan pair.
module thn_eye_scan_view
  import thn_pkg::*;
#(
    parameter bit LANE   = 1'b0,
    parameter int HALF_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    // COARSE PASS OF THE PIN
    input  logic [MAX_COARSE_POINTS-1:0] i_row_sel,
    input  logic                         i_row_write,
    input  logic                         i_scan_clear,
    input  logic                         i_scan_advance,
    input  logic                         i_scan_first,
    input  logic                         i_scan_last,
    input  code_t                        i_scan_code,
    input  code_t                        i_scan_prev_code,
    input  logic                         i_lone_write,
    input  logic                         i_best_load,
    output logic [MAX_COARSE_POINTS-1:0] o_lone,
    output logic [                  5:0] o_width,
    output logic                         o_has_window,
    output logic                         o_two_region,
    output code_t                        o_best_left,
    output code_t                        o_best_right,
    output logic                         o_best_first,
    output logic                         o_best_last,

    // BEST ROW OF THE LANE'S PINS
    input code_t [PINS_PER_LANE-1:0] i_best_left,
    input code_t [PINS_PER_LANE-1:0] i_best_right,
    input logic  [PINS_PER_LANE-1:0] i_best_first,
    input logic  [PINS_PER_LANE-1:0] i_best_last,
    output logic                     o_empty,

    // FINE SCANS
    input  logic                     i_code_load,
    input  code_t                    i_code,
    input  logic                     i_remeasure,
    input  code_t                    i_span_start,
    input  code_t                    i_live_code,
    input  logic        [HALF_W-1:0] i_half,
    input  logic                     i_setup,
    input  logic                     i_setup_right,
    input  logic                     i_setup_first,
    input  code_t                    i_setup_offset,
    input  logic                     i_left_result,
    input  logic                     i_right_result,
    input  logic [PINS_PER_LANE-1:0] i_pass,
    input  logic                     i_read,
    output code_t                    o_code,
    output edge_sum_t                o_left_sum,
    output edge_sum_t                o_right_sum,
    output logic                     o_inner_fail
);

  code_t     code;
  code_t     code_r;
  edge_sum_t left_sum;
  edge_sum_t right_sum;
  logic      inner_fail;

  // UNIT
  if (LANE) begin : g_lane
    thn_eye_lane u_unit (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_best_left   (i_best_left),
        .i_best_right  (i_best_right),
        .i_best_first  (i_best_first),
        .i_best_last   (i_best_last),
        .i_code_load   (i_code_load),
        .i_code        (i_code),
        .i_remeasure   (i_remeasure),
        .i_span_start  (i_span_start),
        .i_live_code   (i_live_code),
        .i_setup       (i_setup),
        .i_setup_right (i_setup_right),
        .i_setup_first (i_setup_first),
        .i_setup_offset(i_setup_offset),
        .i_left_result (i_left_result),
        .i_right_result(i_right_result),
        .i_pass        (i_pass),
        .o_code        (code),
        .o_left_sum    (left_sum),
        .o_right_sum   (right_sum),
        .o_empty       (o_empty),
        .o_inner_fail  (inner_fail)
    );

    assign o_lone       = '0;
    assign o_width      = '0;
    assign o_has_window = 1'b0;
    assign o_two_region = 1'b0;
    assign o_best_left  = '0;
    assign o_best_right = '0;
    assign o_best_first = 1'b0;
    assign o_best_last  = 1'b0;
  end else begin : g_pin
    thn_eye_pin u_unit (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_row_sel       (i_row_sel),
        .i_row_write     (i_row_write),
        .i_pass          (i_pass[0]),
        .i_scan_clear    (i_scan_clear),
        .i_scan_advance  (i_scan_advance),
        .i_scan_first    (i_scan_first),
        .i_scan_last     (i_scan_last),
        .i_scan_code     (i_scan_code),
        .i_scan_prev_code(i_scan_prev_code),
        .i_lone_write    (i_lone_write),
        .o_lone          (o_lone),
        .o_width         (o_width),
        .i_best_load     (i_best_load),
        .o_has_window    (o_has_window),
        .o_two_region    (o_two_region),
        .o_best_left     (o_best_left),
        .o_best_right    (o_best_right),
        .o_best_first    (o_best_first),
        .o_best_last     (o_best_last),
        .i_code_load     (i_code_load),
        .i_code          (i_code),
        .i_remeasure     (i_remeasure),
        .i_span_start    (i_span_start),
        .i_live_code     (i_live_code),
        .i_setup         (i_setup),
        .i_setup_right   (i_setup_right),
        .i_setup_first   (i_setup_first),
        .i_setup_offset  (i_setup_offset),
        .i_left_result   (i_left_result),
        .i_right_result  (i_right_result),
        .o_code          (code),
        .o_left_sum      (left_sum),
        .o_right_sum     (right_sum),
        .o_inner_fail    (inner_fail)
    );

    assign o_empty = 1'b0;
  end

  // SCAN ORDER
  // A step of the view runs from a left setup to the next left setup or code
  // load. Each rule below clears legal_r, and the edges show only in a read
  // of a step that kept every rule, so the rules act as assumptions on the
  // parent.
  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_LEFT,
    PHASE_RIGHT,
    PHASE_DONE
  } phase_e;

  localparam int POS_W = CODE_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  phase_e phase_r;
  phase_e phase_nxt;
  logic   legal_r;
  logic   legal_nxt;
  logic   remeasure_r;
  logic   remeasure_nxt;
  logic   first_r;
  logic   first_nxt;
  code_t  live_r;
  code_t  live_nxt;
  code_t  end_r;
  code_t  end_nxt;
  code_t  scan_code_r;
  code_t  scan_code_nxt;
  logic   left_seen_r;
  logic   left_seen_nxt;
  logic   setup_r;
  logic   setup_right_r;
  logic   [1:0] quiet_r;
  logic   [1:0] quiet_nxt;

  logic   left_setup;
  logic   right_setup;
  logic   command;
  logic   one_command;
  pos_t   span_end;
  logic   read_ok;

  assign left_setup  = i_setup && !i_setup_right;
  assign right_setup = i_setup && i_setup_right;
  assign command     = i_code_load || i_setup || i_left_result || i_right_result;
  assign one_command = 3'(i_code_load) + 3'(i_setup) + 3'(i_left_result) + 3'(i_right_result) <= 3'd1;
  assign span_end    = pos_t'(i_span_start) + pos_t'({i_half, 1'b0});

  always_comb begin
    phase_nxt     = phase_r;
    legal_nxt     = legal_r;
    remeasure_nxt = remeasure_r;
    first_nxt     = first_r;
    live_nxt      = live_r;
    end_nxt       = end_r;
    scan_code_nxt = (i_left_result || i_right_result) ? scan_code_r + code_t'(1) : scan_code_r;
    left_seen_nxt = left_seen_r;
    quiet_nxt     = command ? 2'd0 : (quiet_r == 2'd2 ? quiet_r : quiet_r + 2'd1);

    // Step start
    // A re-measure sets up its left scan at S_L with S_L + 2H inside the
    // code range (Re-measure, Scans). It runs one pass, so its setups are
    // the first of the step.
    if (left_setup) begin
      phase_nxt     = PHASE_LEFT;
      remeasure_nxt = i_remeasure;
      scan_code_nxt = i_span_start;
      first_nxt     = i_setup_first;
      live_nxt      = i_live_code;
      left_seen_nxt = 1'b0;
      legal_nxt     = 1'b1;
      if (i_remeasure && (!i_setup_first || span_end > pos_t'(CODE_MAX))) begin
        legal_nxt = 1'b0;
      end

      // Only a later pass of a normal search follows the right scan of
      // the pass before it, which the sums carry over.
      if (!i_setup_first && (remeasure_r || !legal_r || phase_r == PHASE_IDLE || phase_r == PHASE_LEFT)) begin
        legal_nxt = 1'b0;
      end
    end else if (i_code_load) begin
      phase_nxt = PHASE_IDLE;
    end else if (phase_r != PHASE_IDLE) begin
      // The step holds its mode and pass, and the live codes do not move
      // while training holds the bus (Controller update, Batching).
      if (i_remeasure != remeasure_r || (remeasure_r && i_live_code != live_r)) begin
        legal_nxt = 1'b0;
      end

      // A right setup follows the left scan. In a re-measure its span
      // S_R to S_R + 2H stays inside the code range (Re-measure, Scans).
      if (right_setup) begin
        phase_nxt     = PHASE_RIGHT;
        end_nxt       = code_t'(span_end);
        scan_code_nxt = i_span_start;
        if (phase_r != PHASE_LEFT || i_setup_first != first_r) begin
          legal_nxt = 1'b0;
        end
        if (remeasure_r && (!left_seen_r || span_end > pos_t'(CODE_MAX))) begin
          legal_nxt = 1'b0;
        end
      end

      // Results come in the scan of their own side. A re-measure scan has
      // 2H + 1 points from its start, so its right scan ends with the
      // point at S_R + 2H. The view keeps its own count of the code. The
      // span rules are checked at the points they place: S_L at or below
      // the live code, S_R + 2H at or above it (Re-measure, Scans).
      if (i_left_result) begin
        left_seen_nxt = 1'b1;
        if (phase_r != PHASE_LEFT) begin
          legal_nxt = 1'b0;
        end
        if (remeasure_r && !left_seen_r && scan_code_r > i_live_code) begin
          legal_nxt = 1'b0;
        end
      end
      if (i_right_result) begin
        if (phase_r != PHASE_RIGHT) begin
          legal_nxt = 1'b0;
        end
        if (!remeasure_r || scan_code_r == end_r) begin
          phase_nxt = PHASE_DONE;
        end
        if (remeasure_r && scan_code_r == end_r && scan_code_r < i_live_code) begin
          legal_nxt = 1'b0;
        end
      end
    end

    // Commands come one at a time, and a setup never follows the setup of
    // its own side in the next cycle (thn_eye_ctrl states).
    if (!one_command || (i_setup && setup_r && i_setup_right == setup_right_r)) begin
      legal_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= PHASE_IDLE;
      legal_r       <= 1'b0;
      remeasure_r   <= 1'b0;
      first_r       <= 1'b0;
      live_r        <= '0;
      end_r         <= '0;
      scan_code_r   <= '0;
      left_seen_r   <= 1'b0;
      setup_r       <= 1'b0;
      setup_right_r <= 1'b0;
      quiet_r       <= '0;
    end else begin
      phase_r       <= phase_nxt;
      legal_r       <= legal_nxt;
      remeasure_r   <= remeasure_nxt;
      first_r       <= first_nxt;
      live_r        <= live_nxt;
      end_r         <= end_nxt;
      scan_code_r   <= scan_code_nxt;
      left_seen_r   <= left_seen_nxt;
      setup_r       <= i_setup;
      setup_right_r <= i_setup_right;
      quiet_r       <= quiet_nxt;
    end
  end

  // TRIAL CODE
  // The code is shown through a register, so that it is not a cut point of
  // the proof inside the scan.
  always_ff @(posedge i_clk) begin
    code_r <= code;
  end

  assign o_code = code_r;

  // READ
  // The center pipeline reads the sums, and in a re-measure the inner-fail
  // flag, with no command after the step's last right result, two or more
  // cycles after it. A normal search may have no right points, and it
  // reads no inner-fail flag.
  assign read_ok = i_read && legal_r && quiet_r == 2'd2 && !command &&
      (phase_r == PHASE_DONE || (!remeasure_r && phase_r == PHASE_RIGHT)) &&
      i_remeasure == remeasure_r && (!remeasure_r || i_live_code == live_r);

  assign o_left_sum   = read_ok ? left_sum : '0;
  assign o_right_sum  = read_ok ? right_sum : '0;
  assign o_inner_fail = read_ok && remeasure_r && inner_fail;

endmodule
