// Two-dimensional delay and Vref eye search of the read and write eyes.
module thn_eye
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input step_t i_step,
    input logic  i_step_start,
    input logic  i_step_abort,

    output logic       o_point_req,
    output tag_t       o_point_tag,
    input  logic       i_point_valid,
    input  point_res_t i_point,

    output logic                  o_vref_set_req,
    output vref_t [NUM_LANES-1:0] o_trial_wvref,
    input  logic                  i_vref_set_done,

    input code_t [NUM_RANKS-1:0][ NUM_PINS-1:0] i_live_rd_code,
    input span_t [NUM_RANKS-1:0][ NUM_PINS-1:0] i_live_rd_left,
    input span_t [NUM_RANKS-1:0][ NUM_PINS-1:0] i_live_rd_right,
    input vref_t [NUM_RANKS-1:0][NUM_LANES-1:0] i_live_rd_vref,

    output override_t o_override,
    output logic      o_commit,
    output commit_t   o_commit_data,

    output logic       o_step_done,
    output logic       o_step_ok,
    output logic [3:0] o_step_cause,
    output pin_t       o_step_pin,
    output logic       o_busy
);

  // SIZES
  localparam int POS_W = $clog2(MAX_COARSE_POINTS);
  localparam int LEN_W = $clog2(MAX_COARSE_POINTS + 1);
  localparam int HALF_W = 7;

  // Tracker commands reach the pins through a register in thn_eye_ctrl and
  // one per lane here.
  localparam int PIN_LATENCY = 2;

  // Without per-bit deskew every lane scans at one trial code and has one
  // window, which all its pins share.
  localparam int WINDOWS = PER_BIT_DESKEW ? NUM_PINS : NUM_LANES;
  localparam int WINDOW_PINS = PER_BIT_DESKEW ? 1 : PINS_PER_LANE;

  // Cycles from a final edge to its window sum. A lane adds the choice
  // tree, the chosen edge register and its own sum to the pin sum.
  localparam int SUM_LATENCY = PER_BIT_DESKEW ? 1 : 3 + $clog2(PINS_PER_LANE);

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [MAX_COARSE_POINTS-1:0] points_t;  // one bit per coarse position

  // SEARCH CONTROL
  logic                       accept;
  logic                       write;
  logic                       remeasure;
  rank_t                      rank;
  lane_mask_t                 lane_mask;
  pin_mask_t                  pin_mask;
  margin_t                    min_margin;
  logic                       point_req;
  tag_t                       tag;
  logic                       en;
  logic                       show;
  vref_t      [NUM_LANES-1:0] trial_vref;
  logic                       vref_set_req;
  vref_t      [NUM_LANES-1:0] best_vref;
  eye_cmd_t                   cmd;
  lane_mask_t                 best_load;
  logic                       window_check;
  logic                       span_right;
  logic       [   HALF_W-1:0] span_half;
  code_t                      span_top;
  points_t    [NUM_LANES-1:0] lane_lone;
  len_t       [NUM_LANES-1:0] score;
  logic                       fail_found;
  pin_t                       fail_pin;
  logic                       done;
  logic                       ok;
  logic                       commit;
  logic       [          3:0] cause;
  pin_t                       pin;
  logic                       idle;
  vref_t      [NUM_LANES-1:0] live_vref;

  thn_eye_ctrl #(
      .POS_W      (POS_W),
      .LEN_W      (LEN_W),
      .HALF_W     (HALF_W),
      .PIN_LATENCY(PIN_LATENCY),
      .SUM_LATENCY(SUM_LATENCY)
  ) u_ctrl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_step         (i_step),
      .i_step_start   (i_step_start),
      .i_step_abort   (i_step_abort),
      .o_accept       (accept),
      .o_write        (write),
      .o_remeasure    (remeasure),
      .o_rank         (rank),
      .o_lane_mask    (lane_mask),
      .o_pin_mask     (pin_mask),
      .o_min_margin   (min_margin),
      .i_point_valid  (i_point_valid),
      .i_point_tag    (i_point.tag),
      .i_vref_set_done(i_vref_set_done),
      .i_live_vref    (live_vref),
      .o_point_req    (point_req),
      .o_tag          (tag),
      .o_en           (en),
      .o_show         (show),
      .o_trial_vref   (trial_vref),
      .o_vref_set_req (vref_set_req),
      .o_best_vref    (best_vref),
      .o_cmd          (cmd),
      .o_best_load    (best_load),
      .o_window_check (window_check),
      .o_span_right   (span_right),
      .o_span_half    (span_half),
      .o_span_top     (span_top),
      .i_lone         (lane_lone),
      .i_score        (score),
      .i_fail_found   (fail_found),
      .i_fail_pin     (fail_pin),
      .o_done         (done),
      .o_ok           (ok),
      .o_commit       (commit),
      .o_cause        (cause),
      .o_pin          (pin),
      .o_idle         (idle)
  );

  // LIVE READ STATE OF THE STEP'S RANK
  code_t [NUM_PINS-1:0] live_code;
  span_t [NUM_PINS-1:0] live_left;
  span_t [NUM_PINS-1:0] live_right;

  if (NUM_RANKS > 1) begin : g_live_rank
    assign live_code  = i_live_rd_code[rank];
    assign live_left  = i_live_rd_left[rank];
    assign live_right = i_live_rd_right[rank];
    assign live_vref  = i_live_rd_vref[rank];
  end else begin : g_live_single
    logic unused_rank;
    assign unused_rank = ^rank;
    assign live_code   = i_live_rd_code[0];
    assign live_left   = i_live_rd_left[0];
    assign live_right  = i_live_rd_right[0];
    assign live_vref   = i_live_rd_vref[0];
  end

  code_t [WINDOWS-1:0] window_live_code;
  span_t [WINDOWS-1:0] window_live_left;
  span_t [WINDOWS-1:0] window_live_right;
  code_t [WINDOWS-1:0] span_start;

  for (genvar window = 0; window < WINDOWS; window++) begin : g_window_live
    assign window_live_code[window]  = live_code[window*WINDOW_PINS];
    assign window_live_left[window]  = live_left[window*WINDOW_PINS];
    assign window_live_right[window] = live_right[window*WINDOW_PINS];
  end

  thn_eye_span #(
      .COUNT (WINDOWS),
      .HALF_W(HALF_W)
  ) u_span (
      .i_clk       (i_clk),
      .i_right     (span_right),
      .i_code      (window_live_code),
      .i_left      (window_live_left),
      .i_right_dist(window_live_right),
      .i_half      (span_half),
      .i_top       (span_top),
      .o_start     (span_start)
  );

  // LANE COMMAND REGISTERS
  // Every lane takes the tracker commands through its own register, so no
  // net of the search control drives all pins. The point results are
  // delayed by PIN_LATENCY to stay with the commands that record them.
  eye_cmd_t   [NUM_LANES-1:0] lane_cmd;
  lane_mask_t                 lane_best_load;
  pin_mask_t                  pin_pass;
  points_t    [ NUM_PINS-1:0] lone;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_cmd
    eye_cmd_t                     cmd_r;
    logic                         best_load_r;
    logic     [PINS_PER_LANE-1:0] pass_delay_r;
    logic     [PINS_PER_LANE-1:0] pass_r;
    points_t                      lone_nxt;
    points_t                      lone_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        cmd_r       <= '0;
        best_load_r <= 1'b0;
      end else begin
        cmd_r       <= cmd;
        best_load_r <= best_load[lane];
      end
    end

    always_ff @(posedge i_clk) begin
      pass_delay_r <= i_point.pass[lane*PINS_PER_LANE+:PINS_PER_LANE];
      pass_r       <= pass_delay_r;
    end

    // Lone positions of any pin of the lane
    always_comb begin
      lone_nxt = '0;
      for (int index = 0; index < PINS_PER_LANE; index++) begin
        lone_nxt = lone_nxt | lone[lane*PINS_PER_LANE+index];
      end
    end

    always_ff @(posedge i_clk) begin
      lone_r <= lone_nxt;
    end

    assign lane_cmd[lane]                              = cmd_r;
    assign lane_best_load[lane]                        = best_load_r;
    assign pin_pass[lane*PINS_PER_LANE+:PINS_PER_LANE] = pass_r;
    assign lane_lone[lane]                             = lone_r;
  end

  // PER-PIN TRACKERS
  // With per-bit deskew every pin also scans its own fine edges.
  len_t      [NUM_PINS-1:0] width;
  pin_mask_t                has_window;
  pin_mask_t                two_region;
  code_t     [NUM_PINS-1:0] best_left;
  code_t     [NUM_PINS-1:0] best_right;
  pin_mask_t                best_first;
  pin_mask_t                best_last;
  code_t     [NUM_PINS-1:0] pin_code;
  edge_sum_t [NUM_PINS-1:0] pin_low;
  edge_sum_t [NUM_PINS-1:0] pin_high;
  pin_mask_t                pin_inner_fail;

  for (genvar pin_index = 0; pin_index < NUM_PINS; pin_index++) begin : g_pin
    localparam int LANE = pin_index / PINS_PER_LANE;
    localparam int WINDOW = pin_index / WINDOW_PINS;

    thn_eye_pin #(
        .LEN_W         (LEN_W),
        .PER_BIT_DESKEW(PER_BIT_DESKEW)
    ) u_pin (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_cmd       (lane_cmd[LANE]),
        .i_pass      (pin_pass[pin_index]),
        .o_lone      (lone[pin_index]),
        .o_width     (width[pin_index]),
        .i_best_load (lane_best_load[LANE]),
        .o_has_window(has_window[pin_index]),
        .o_two_region(two_region[pin_index]),
        .o_best_left (best_left[pin_index]),
        .o_best_right(best_right[pin_index]),
        .o_best_first(best_first[pin_index]),
        .o_best_last (best_last[pin_index]),
        .i_span_start(span_start[WINDOW]),
        .i_live_code (window_live_code[WINDOW]),
        .o_code      (pin_code[pin_index]),
        .o_left_sum  (pin_low[pin_index]),
        .o_right_sum (pin_high[pin_index]),
        .o_inner_fail(pin_inner_fail[pin_index])
    );
  end

  // ROW SCORES
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_score
    logic [$clog2(PINS_PER_LANE)-1:0] narrowest;

    thn_eye_tree #(
        .WIDTH   (LEN_W),
        .COUNT   (PINS_PER_LANE),
        .TAKE_MAX(1'b0)
    ) u_score (
        .i_clk   (i_clk),
        .i_values(width[lane*PINS_PER_LANE+:PINS_PER_LANE]),
        .o_value (score[lane]),
        .o_index (narrowest)
    );

    logic unused_narrowest;
    assign unused_narrowest = ^narrowest;
  end

  // WINDOWS
  code_t [NUM_PINS-1:0] trial_code;
  edge_sum_t [WINDOWS-1:0] window_low;
  edge_sum_t [WINDOWS-1:0] window_high;
  edge_sum_t [WINDOWS-1:0] margin_low;
  edge_sum_t [WINDOWS-1:0] margin_high;
  logic [WINDOWS-1:0] window_empty;
  logic [WINDOWS-1:0] window_inner_fail;
  logic [WINDOWS-1:0] window_mask;

  if (PER_BIT_DESKEW) begin : g_pin_window
    assign trial_code        = pin_code;
    assign window_low        = pin_low;
    assign window_high       = pin_high;
    assign window_inner_fail = pin_inner_fail;

    logic unused_best;
    assign unused_best  = ^{best_left, best_right, best_first, best_last};

    assign margin_low   = window_low;
    assign margin_high  = window_high;
    assign window_empty = '0;
    assign window_mask  = pin_mask;
  end else begin : g_lane_window
    code_t [NUM_LANES-1:0] lane_code;

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      thn_eye_lane u_lane (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_best_left    (best_left[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .i_best_right   (best_right[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .i_best_first   (best_first[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .i_best_last    (best_last[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .i_cmd          (lane_cmd[lane]),
          .i_span_start   (span_start[lane]),
          .i_live_code    (window_live_code[lane]),
          .i_pass         (pin_pass[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .o_code         (lane_code[lane]),
          .o_left_sum     (window_low[lane]),
          .o_right_sum    (window_high[lane]),
          .o_win_left_sum (margin_low[lane]),
          .o_win_right_sum(margin_high[lane]),
          .o_empty        (window_empty[lane]),
          .o_inner_fail   (window_inner_fail[lane])
      );
    end

    for (genvar pin_index = 0; pin_index < NUM_PINS; pin_index++) begin : g_trial
      assign trial_code[pin_index] = lane_code[pin_index/PINS_PER_LANE];
    end

    assign window_mask = lane_mask;

    logic unused_pin_edges;
    assign unused_pin_edges = ^{pin_code, pin_low, pin_high, pin_inner_fail};
  end

  // CENTERS AND MARGINS
  // A re-measure keeps the live code as the center, and a scan whose inner
  // end failed leaves its window empty.
  code_t     [ WINDOWS-1:0] window_center;
  margin_t   [ WINDOWS-1:0] window_margin_left;
  margin_t   [ WINDOWS-1:0] window_margin_right;
  logic      [ WINDOWS-1:0] window_fail;
  logic      [ WINDOWS-1:0] window_lost;
  code_t     [NUM_PINS-1:0] center;
  margin_t   [NUM_PINS-1:0] win_left;
  margin_t   [NUM_PINS-1:0] win_right;
  pin_mask_t                margin_fail;

  assign window_lost = remeasure ? window_inner_fail : window_empty;

  thn_eye_center #(
      .COUNT(WINDOWS)
  ) u_center (
      .i_clk       (i_clk),
      .i_left      (window_low),
      .i_right     (window_high),
      .i_win_left  (margin_low),
      .i_win_right (margin_high),
      .i_empty     (window_lost),
      .i_mask      (window_mask),
      .i_fixed     (remeasure),
      .i_fixed_code(window_live_code),
      .i_min_margin(min_margin),
      .o_center    (window_center),
      .o_win_left  (window_margin_left),
      .o_win_right (window_margin_right),
      .o_fail      (window_fail)
  );

  for (genvar pin_index = 0; pin_index < NUM_PINS; pin_index++) begin : g_window_pin
    localparam int WINDOW = pin_index / WINDOW_PINS;

    assign center[pin_index]      = window_center[WINDOW];
    assign win_left[pin_index]    = window_margin_left[WINDOW];
    assign win_right[pin_index]   = window_margin_right[WINDOW];
    assign margin_fail[pin_index] = window_fail[WINDOW];
  end

  // LOWEST FAILING PIN
  pin_mask_t fail_flags;

  assign fail_flags = window_check ? (pin_mask & ~has_window) : margin_fail;

  thn_eye_first u_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flags(fail_flags),
      .o_found(fail_found),
      .o_pin  (fail_pin)
  );

  // OUTPUTS
  // The search and gate units share every output but the Vref-set request
  // through an OR, so each one is zero unless its own step runs.
  always_comb begin
    o_override = '0;
    if (show) begin
      o_override.en        = 1'b1;
      o_override.target    = write ? TGT_WR : TGT_RD;
      o_override.rank      = rank;
      o_override.lane_mask = lane_mask;
      o_override.code      = trial_code;
      o_override.vref      = trial_vref;
    end
  end

  always_comb begin
    o_commit_data = '0;
    if (commit) begin
      o_commit_data.target     = write ? TGT_WR : TGT_RD;
      o_commit_data.win_only   = remeasure;
      o_commit_data.rank       = rank;
      o_commit_data.lane_mask  = lane_mask;
      o_commit_data.code       = center;
      o_commit_data.vref       = best_vref;
      o_commit_data.win_left   = win_left;
      o_commit_data.win_right  = win_right;
      o_commit_data.two_region = remeasure ? '0 : two_region;
    end
  end

  always_comb begin
    o_trial_wvref = '0;
    if (en && write) begin
      o_trial_wvref = trial_vref;
    end
  end

  assign o_point_req    = point_req;
  assign o_point_tag    = idle ? '0 : tag;
  assign o_commit       = commit;
  assign o_step_done    = done;
  assign o_step_ok      = ok;
  assign o_step_cause   = done ? cause : '0;
  assign o_step_pin     = done ? pin : '0;
  assign o_vref_set_req = vref_set_req;
  assign o_busy         = !idle || point_req || en || show || done || commit || vref_set_req;

  logic unused_inputs;
  assign unused_inputs = ^{i_point.lane_pass, i_point.preamble};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_flight_r;
  logic step_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 1'b0;
      step_open_r <= 1'b0;
    end else begin
      if (i_step_abort || (i_point_valid && (in_flight_r || o_point_req))) begin
        in_flight_r <= 1'b0;
      end else if (o_point_req) begin
        in_flight_r <= 1'b1;
      end
      if (accept) begin
        step_open_r <= 1'b1;
      end else if (i_step_abort || o_step_done) begin
        step_open_r <= 1'b0;
      end
    end
  end

  logic point_held;

  assign point_held = (o_point_req || in_flight_r) && !i_point_valid && !i_step_abort;

  thn_eye_override_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) point_held |=> $stable(o_override))
  else $error("thn_eye: override changed while its point is in flight");

  thn_eye_one_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_req |-> !in_flight_r)
  else $error("thn_eye: point requested while another is in flight");

  thn_eye_result_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_point_valid && in_flight_r |-> i_point.tag == o_point_tag)
  else $error("thn_eye: point result carries tag %0d, expected %0d", i_point.tag, o_point_tag);

  thn_eye_commit_with_ok_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit == (o_step_done && o_step_ok))
  else $error("thn_eye: commit without an ok step done, or the reverse");

  thn_eye_request_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_point_req || o_vref_set_req |-> step_open_r)
  else $error("thn_eye: point or Vref set requested after done or abort");

  thn_eye_override_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_req |-> o_override.en)
  else $error("thn_eye: point requested without the override");

  thn_eye_busy_covers_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_point_req || o_commit || o_step_done || o_override.en || o_vref_set_req |-> o_busy)
  else $error("thn_eye: output active while the unit reports idle");

  thn_eye_idle_outputs_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_busy |-> o_override == '0 && o_commit_data == '0 && o_point_tag == '0 &&
        o_step_cause == '0 && o_step_pin == '0 && o_trial_wvref == '0)
  else $error("thn_eye: shared output not zero while idle");

  thn_eye_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_done |=> !o_step_done)
  else $error("thn_eye: step done held for more than one cycle");

  // Every command that moves a trial code has reached the pins when the
  // point is requested, and every result command reaches them with its
  // point's pass flags.
  logic [  NUM_LANES-1:0] code_moving;
  logic [  NUM_LANES-1:0] result_moving;
  logic [PIN_LATENCY-1:0] valid_delay_r;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_check
    assign code_moving[lane] = lane_cmd[lane].code_load || lane_cmd[lane].setup ||
        lane_cmd[lane].left_result || lane_cmd[lane].right_result;
    assign result_moving[lane] = lane_cmd[lane].row_write || lane_cmd[lane].lone_write ||
        lane_cmd[lane].left_result || lane_cmd[lane].right_result;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_delay_r <= '0;
    end else begin
      valid_delay_r <= {valid_delay_r[PIN_LATENCY-2:0], i_point_valid};
    end
  end

  thn_eye_code_settled_at_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_point_req |-> code_moving == '0 &&
        !(cmd.code_load || cmd.setup || cmd.left_result || cmd.right_result))
  else $error("thn_eye: point requested before its trial code reached the pins");

  thn_eye_result_with_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    result_moving != '0 |-> valid_delay_r[PIN_LATENCY-1] && result_moving == '1)
  else $error("thn_eye: result command reached the pins without its pass flags");

  thn_eye_remeasure_commit_keeps_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit && o_commit_data.win_only |-> o_commit_data.target == TGT_RD)
  else $error("thn_eye: window-only commit outside a read re-measure");

  // The sequencer would take such a request while it leaves the step or
  // starts the Vref-set run, and send the point's frames out of turn.
  thn_eye_no_point_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_point_req |-> !o_step_done && !o_vref_set_req)
  else $error("thn_eye: point requested with step done or a Vref-set request");
`endif

endmodule
