// Two-dimensional delay and Vref eye search.
module thn_eye
  import thn_pkg::*;
#(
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
  localparam int DLY_ACC_W = CODE_W + 1;
  localparam int VREF_ACC_W = VREF_W + 1;
  localparam int OFFSET_W = 5;
  localparam int WAIT_W = 4;

  // Cycles from stable inputs to a valid output of the score tree, the
  // margin pipeline and the lowest-pin finder.
  localparam int TREE_LATENCY = $clog2(PINS_PER_LANE);
  localparam int CENTER_LATENCY = 3;
  localparam int FIRST_LATENCY = 2;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [5:0] count_t;
  typedef logic [DLY_ACC_W-1:0] dly_acc_t;
  typedef logic [VREF_ACC_W-1:0] vref_acc_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [VREF_W+1:0] vref_sum_t;
  typedef logic [WAIT_W-1:0] wait_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_CHECK,
    ST_ROW_START,
    ST_ROW_REQ,
    ST_ROW_WAIT,
    ST_SCAN_START,
    ST_SCAN,
    ST_LONE_REQ,
    ST_LONE_WAIT,
    ST_SCORE,
    ST_NEXT_ROW,
    ST_WINDOW,
    ST_LEFT_SETUP,
    ST_LEFT_REQ,
    ST_LEFT_WAIT,
    ST_RIGHT_SETUP,
    ST_RIGHT_REQ,
    ST_RIGHT_WAIT,
    ST_CENTER
  } state_e;

  // STEP AND PROFILE
  state_e     state_r;
  logic       step_accept;
  logic       result_ok;
  profile_t   profile_r;
  rank_t      rank_r;
  lane_mask_t lane_mask_r;
  pin_mask_t  pin_mask;
  pos_t       dly_last;
  count_t     fine_points;
  count_t     vref_last;

  assign step_accept = i_step_start && !i_step_abort && i_step.kind == STEP_RD_EYE;
  assign result_ok   = i_point_valid && i_point.tag == o_point_tag;
  assign dly_last    = pos_t'(profile_r.dly_count - count_t'(1));
  assign fine_points = profile_r.dly_step - count_t'(1);
  assign vref_last   = profile_r.vref_count - count_t'(1);

  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_pin_mask
    assign pin_mask[pin] = lane_mask_r[pin/PINS_PER_LANE];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      profile_r   <= '0;
      rank_r      <= '0;
      lane_mask_r <= '0;
    end else if (step_accept && state_r == ST_IDLE) begin
      profile_r   <= i_cfg.profile[i_step.profile];
      rank_r      <= i_step.rank;
      lane_mask_r <= i_step.lane_mask;
    end
  end

  // PER-PIN TRACKERS
  logic                               row_write;
  logic       [MAX_COARSE_POINTS-1:0] row_sel;
  logic                               scan_clear;
  logic                               scan_advance;
  logic                               scan_first;
  logic                               scan_last;
  logic                               lone_write;
  logic                               code_load;
  logic                               setup;
  logic                               setup_right;
  code_t                              setup_offset;
  logic                               left_result;
  logic                               right_result;
  lane_mask_t                         best_load;
  pin_mask_t                          lone;
  len_t       [         NUM_PINS-1:0] width;
  pin_mask_t                          has_window;
  pin_mask_t                          two_region;
  code_t      [         NUM_PINS-1:0] pin_code;
  code_t      [         NUM_PINS-1:0] pin_left;
  code_t      [         NUM_PINS-1:0] pin_right;
  code_t      [         NUM_PINS-1:0] best_left;
  code_t      [         NUM_PINS-1:0] best_right;
  pin_mask_t                          best_first;
  pin_mask_t                          best_last;

  code_t                              code_r;
  code_t                              prev_code_r;
  pos_t                               pos_r;

  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_pin
    thn_eye_pin #(
        .POINTS(MAX_COARSE_POINTS),
        .LEN_W (LEN_W)
    ) u_pin (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_row_sel       (row_sel),
        .i_row_write     (row_write),
        .i_pass          (i_point.pass[pin]),
        .i_scan_clear    (scan_clear),
        .i_scan_advance  (scan_advance),
        .i_scan_first    (scan_first),
        .i_scan_last     (scan_last),
        .i_scan_code     (code_r),
        .i_scan_prev_code(prev_code_r),
        .i_lone_write    (lone_write),
        .o_lone          (lone[pin]),
        .o_width         (width[pin]),
        .i_best_load     (best_load[pin/PINS_PER_LANE]),
        .o_has_window    (has_window[pin]),
        .o_two_region    (two_region[pin]),
        .o_best_left     (best_left[pin]),
        .o_best_right    (best_right[pin]),
        .o_best_first    (best_first[pin]),
        .o_best_last     (best_last[pin]),
        .i_code_load     (code_load),
        .i_code          (code_r),
        .i_setup         (setup),
        .i_setup_right   (setup_right),
        .i_setup_offset  (setup_offset),
        .i_left_result   (left_result),
        .i_right_result  (right_result),
        .o_code          (pin_code[pin]),
        .o_left          (pin_left[pin]),
        .o_right         (pin_right[pin])
    );
  end

  // ROW SCORES
  len_t [NUM_LANES-1:0] score;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_score
    thn_eye_tree #(
        .WIDTH   (LEN_W),
        .COUNT   (PINS_PER_LANE),
        .TAKE_MAX(1'b0)
    ) u_score (
        .i_clk   (i_clk),
        .i_values(width[lane*PINS_PER_LANE+:PINS_PER_LANE]),
        .o_value (score[lane])
    );
  end

  // CENTERS AND MARGINS
  // Without per-bit deskew every lane scans at one trial code and has one
  // window, which all its pins share.
  localparam int WINDOWS = PER_BIT_DESKEW ? NUM_PINS : NUM_LANES;

  code_t     [NUM_PINS-1:0] trial_code;
  code_t     [ WINDOWS-1:0] window_low;
  code_t     [ WINDOWS-1:0] window_high;
  logic      [ WINDOWS-1:0] window_empty;
  logic      [ WINDOWS-1:0] window_mask;
  code_t     [ WINDOWS-1:0] window_center;
  margin_t   [ WINDOWS-1:0] window_margin_left;
  margin_t   [ WINDOWS-1:0] window_margin_right;
  logic      [ WINDOWS-1:0] window_fail;
  code_t     [NUM_PINS-1:0] center;
  margin_t   [NUM_PINS-1:0] win_left;
  margin_t   [NUM_PINS-1:0] win_right;
  pin_mask_t                margin_fail;

  if (PER_BIT_DESKEW) begin : g_pin_window
    assign trial_code   = pin_code;
    assign window_low   = pin_left;
    assign window_high  = pin_right;
    assign window_empty = '0;
    assign window_mask  = pin_mask;

    // The coarse runs of the best row only feed the lane scans.
    logic unused_best;
    assign unused_best = ^{best_left, best_right, best_first, best_last};
  end else begin : g_lane_window
    code_t [NUM_LANES-1:0] lane_code;

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      thn_eye_lane u_lane (
          .i_clk         (i_clk),
          .i_rst_n       (i_rst_n),
          .i_best_left   (best_left[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .i_best_right  (best_right[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .i_best_first  (best_first[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .i_best_last   (best_last[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .i_code_load   (code_load),
          .i_code        (code_r),
          .i_setup       (setup),
          .i_setup_right (setup_right),
          .i_setup_offset(setup_offset),
          .i_left_result (left_result),
          .i_right_result(right_result),
          .i_pass        (i_point.pass[lane*PINS_PER_LANE+:PINS_PER_LANE]),
          .o_code        (lane_code[lane]),
          .o_left        (window_low[lane]),
          .o_right       (window_high[lane]),
          .o_empty       (window_empty[lane])
      );
    end

    for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_trial
      assign trial_code[pin] = lane_code[pin/PINS_PER_LANE];
    end

    assign window_mask = lane_mask_r;

    // The pins' own fine scans are left unused, because the lane scans
    // replace them in this build.
    logic unused_pin_scan;
    assign unused_pin_scan = ^{pin_code, pin_left, pin_right};
  end

  thn_eye_center #(
      .COUNT(WINDOWS)
  ) u_center (
      .i_clk       (i_clk),
      .i_left      (window_low),
      .i_right     (window_high),
      .i_empty     (window_empty),
      .i_mask      (window_mask),
      .i_min_margin(profile_r.min_margin),
      .o_center    (window_center),
      .o_win_left  (window_margin_left),
      .o_win_right (window_margin_right),
      .o_fail      (window_fail)
  );

  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_window_pin
    localparam int WINDOW = PER_BIT_DESKEW ? pin : pin / PINS_PER_LANE;

    assign center[pin]      = window_center[WINDOW];
    assign win_left[pin]    = window_margin_left[WINDOW];
    assign win_right[pin]   = window_margin_right[WINDOW];
    assign margin_fail[pin] = window_fail[WINDOW];
  end

  // LOWEST FAILING PIN
  pin_mask_t fail_flags;
  logic      fail_found;
  pin_t      fail_pin;

  assign fail_flags = (state_r == ST_WINDOW) ? (pin_mask & ~has_window) : margin_fail;

  thn_eye_first u_first (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flags(fail_flags),
      .o_found(fail_found),
      .o_pin  (fail_pin)
  );

  // CONTROL
  state_e                     state_nxt;
  code_t                      code_nxt;
  code_t                      prev_code_nxt;
  pos_t                       pos_nxt;
  wait_t                      wait_r;
  wait_t                      wait_nxt;
  logic                       lone_done_r;
  logic                       lone_done_nxt;
  pin_mask_t                  active_pins;
  logic                       lone_any;

  dly_acc_t                   check_dly_r;
  dly_acc_t                   check_dly_nxt;
  vref_acc_t                  check_vref_r;
  vref_acc_t                  check_vref_nxt;
  count_t                     check_dly_left_r;
  count_t                     check_dly_left_nxt;
  count_t                     check_vref_left_r;
  count_t                     check_vref_left_nxt;
  logic                       check_bad_r;
  logic                       check_bad_nxt;
  logic                       profile_bad;

  count_t                     row_r;
  count_t                     row_nxt;
  vref_t                      row_vref_r;
  vref_t                      row_vref_nxt;
  logic                       first_row_r;
  logic                       first_row_nxt;
  logic                       fine_vref_r;
  logic                       fine_vref_nxt;
  offset_t                    offset_r;
  offset_t                    offset_nxt;
  count_t                     fine_k_r;
  count_t                     fine_k_nxt;

  vref_t      [NUM_LANES-1:0] trial_vref_r;
  vref_t      [NUM_LANES-1:0] trial_vref_nxt;
  lane_mask_t                 skip_r;
  lane_mask_t                 skip_nxt;
  vref_t      [NUM_LANES-1:0] center_vref_r;
  vref_t      [NUM_LANES-1:0] center_vref_nxt;
  vref_t      [NUM_LANES-1:0] best_vref_r;
  vref_t      [NUM_LANES-1:0] best_vref_nxt;
  len_t       [NUM_LANES-1:0] best_score_r;
  len_t       [NUM_LANES-1:0] best_score_nxt;

  tag_t                       tag_r;
  tag_t                       tag_nxt;
  logic                       point_req_r;
  logic                       point_req_nxt;
  logic                       en_r;
  logic                       en_nxt;
  logic                       done_r;
  logic                       done_nxt;
  logic                       ok_r;
  logic                       ok_nxt;
  logic                       commit_r;
  logic                       commit_nxt;
  logic       [          3:0] cause_r;
  logic       [          3:0] cause_nxt;
  pin_t                       pin_r;
  pin_t                       pin_nxt;

  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_active
    assign active_pins[pin] = pin_mask[pin] && !skip_r[pin/PINS_PER_LANE];
  end

  assign lone_any = (lone & active_pins) != '0;

  assign profile_bad = check_bad_r || profile_r.dly_step == '0 || profile_r.dly_count == '0 ||
      profile_r.dly_count > count_t'(MAX_COARSE_POINTS) || profile_r.vref_count == '0 ||
      (profile_r.vref_step == '0 && profile_r.vref_count > count_t'(1));

  // Tracker commands
  always_comb begin
    row_sel = '0;
    row_sel[pos_r] = 1'b1;
  end

  assign row_write    = state_r == ST_ROW_WAIT && result_ok;
  assign scan_clear   = state_r == ST_SCAN_START;
  assign scan_advance = state_r == ST_SCAN && (lone_done_r || !lone_any);
  assign scan_first   = pos_r == '0;
  assign scan_last    = pos_r == dly_last;
  assign lone_write   = state_r == ST_LONE_WAIT && result_ok;
  assign code_load    = state_r == ST_ROW_REQ || state_r == ST_LONE_REQ;
  assign setup        = state_r == ST_LEFT_SETUP || state_r == ST_RIGHT_SETUP;
  assign setup_right  = state_r == ST_RIGHT_SETUP;
  assign setup_offset = setup_right ? code_t'(1) : -code_t'(fine_points);
  assign left_result  = state_r == ST_LEFT_WAIT && result_ok;
  assign right_result = state_r == ST_RIGHT_WAIT && result_ok;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      best_load[lane] = state_r == ST_SCORE && wait_r == wait_t'(TREE_LATENCY) &&
          !skip_r[lane] && (first_row_r || score[lane] > best_score_r[lane]);
    end
  end

  // Fine Vref rows, offset around the best coarse row of each lane
  vref_sum_t  [NUM_LANES-1:0] fine_sum;
  lane_mask_t                 fine_out;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      fine_sum[lane] = {2'b00, center_vref_r[lane]} + vref_sum_t'(offset_r);
      fine_out[lane] = fine_sum[lane][VREF_W+1:VREF_W] != 2'b00;
    end
  end

  // Next state
  always_comb begin
    state_nxt           = state_r;
    code_nxt            = code_r;
    prev_code_nxt       = prev_code_r;
    pos_nxt             = pos_r;
    wait_nxt            = wait_r;
    lone_done_nxt       = lone_done_r;
    check_dly_nxt       = check_dly_r;
    check_vref_nxt      = check_vref_r;
    check_dly_left_nxt  = check_dly_left_r;
    check_vref_left_nxt = check_vref_left_r;
    check_bad_nxt       = check_bad_r;
    row_nxt             = row_r;
    row_vref_nxt        = row_vref_r;
    first_row_nxt       = first_row_r;
    fine_vref_nxt       = fine_vref_r;
    offset_nxt          = offset_r;
    fine_k_nxt          = fine_k_r;
    trial_vref_nxt      = trial_vref_r;
    skip_nxt            = skip_r;
    center_vref_nxt     = center_vref_r;
    best_vref_nxt       = best_vref_r;
    best_score_nxt      = best_score_r;
    tag_nxt             = tag_r;
    point_req_nxt       = 1'b0;
    en_nxt              = en_r;
    done_nxt            = 1'b0;
    ok_nxt              = 1'b0;
    commit_nxt          = 1'b0;
    cause_nxt           = cause_r;
    pin_nxt             = pin_r;

    case (state_r)
      ST_IDLE: begin
        if (step_accept) begin
          check_dly_nxt       = dly_acc_t'(i_cfg.profile[i_step.profile].dly_start);
          check_vref_nxt      = vref_acc_t'(i_cfg.profile[i_step.profile].vref_start);
          check_dly_left_nxt  = i_cfg.profile[i_step.profile].dly_count - count_t'(1);
          check_vref_left_nxt = i_cfg.profile[i_step.profile].vref_count - count_t'(1);
          check_bad_nxt       = 1'b0;
          state_nxt           = ST_CHECK;
        end
      end

      // Profile limits, one add per cycle on each axis
      ST_CHECK: begin
        if (profile_bad) begin
          done_nxt  = 1'b1;
          cause_nxt = CAUSE_PROFILE;
          pin_nxt   = '0;
          state_nxt = ST_IDLE;
        end else if (check_dly_left_r == '0 && check_vref_left_r == '0) begin
          row_nxt       = '0;
          row_vref_nxt  = profile_r.vref_start;
          first_row_nxt = 1'b1;
          fine_vref_nxt = 1'b0;
          state_nxt     = ST_ROW_START;
        end else begin
          if (check_dly_left_r != '0) begin
            check_dly_nxt      = check_dly_r + dly_acc_t'(profile_r.dly_step);
            check_dly_left_nxt = check_dly_left_r - count_t'(1);
            check_bad_nxt      = check_bad_nxt || check_dly_nxt[CODE_W];
          end
          if (check_vref_left_r != '0) begin
            check_vref_nxt      = check_vref_r + vref_acc_t'(profile_r.vref_step);
            check_vref_left_nxt = check_vref_left_r - count_t'(1);
            check_bad_nxt       = check_bad_nxt || check_vref_nxt[VREF_W];
          end
        end
      end

      // Vref of every lane for the coming row
      ST_ROW_START: begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (fine_vref_r) begin
            skip_nxt[lane]       = fine_out[lane];
            trial_vref_nxt[lane] = fine_out[lane] ? best_vref_r[lane] : fine_sum[lane][VREF_W-1:0];
          end else begin
            skip_nxt[lane]       = 1'b0;
            trial_vref_nxt[lane] = row_vref_r;
          end
        end
        code_nxt  = profile_r.dly_start;
        pos_nxt   = '0;
        state_nxt = ST_ROW_REQ;
      end

      ST_ROW_REQ, ST_LONE_REQ, ST_LEFT_REQ, ST_RIGHT_REQ: begin
        point_req_nxt = 1'b1;
        en_nxt        = 1'b1;
        tag_nxt       = tag_r + tag_t'(1);
        if (state_r == ST_ROW_REQ) begin
          state_nxt = ST_ROW_WAIT;
        end else if (state_r == ST_LONE_REQ) begin
          state_nxt = ST_LONE_WAIT;
        end else if (state_r == ST_LEFT_REQ) begin
          state_nxt = ST_LEFT_WAIT;
        end else begin
          state_nxt = ST_RIGHT_WAIT;
        end
      end

      ST_ROW_WAIT: begin
        if (result_ok) begin
          if (pos_r == dly_last) begin
            state_nxt = ST_SCAN_START;
          end else begin
            pos_nxt   = pos_r + pos_t'(1);
            code_nxt  = code_r + code_t'(profile_r.dly_step);
            state_nxt = ST_ROW_REQ;
          end
        end
      end

      // Run scan with lone-point re-measure, one position per cycle
      ST_SCAN_START: begin
        code_nxt      = profile_r.dly_start;
        pos_nxt       = '0;
        lone_done_nxt = 1'b0;
        state_nxt     = ST_SCAN;
      end

      ST_SCAN: begin
        if (scan_advance) begin
          lone_done_nxt = 1'b0;
          prev_code_nxt = code_r;
          if (scan_last) begin
            wait_nxt  = '0;
            state_nxt = ST_SCORE;
          end else begin
            pos_nxt  = pos_r + pos_t'(1);
            code_nxt = code_r + code_t'(profile_r.dly_step);
          end
        end else begin
          state_nxt = ST_LONE_REQ;
        end
      end

      ST_LONE_WAIT: begin
        if (result_ok) begin
          lone_done_nxt = 1'b1;
          state_nxt     = ST_SCAN;
        end
      end

      // Narrowest pin of each lane against its best row
      ST_SCORE: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(TREE_LATENCY)) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (best_load[lane]) begin
              best_score_nxt[lane] = score[lane];
              best_vref_nxt[lane]  = trial_vref_r[lane];
            end
          end
          state_nxt = ST_NEXT_ROW;
        end
      end

      ST_NEXT_ROW: begin
        first_row_nxt = 1'b0;
        wait_nxt      = '0;
        state_nxt     = ST_ROW_START;
        if (!fine_vref_r && row_r != vref_last) begin
          row_nxt      = row_r + count_t'(1);
          row_vref_nxt = row_vref_r + vref_t'(profile_r.vref_step);
        end else if (!fine_vref_r && profile_r.vref_step > 4'd1) begin
          fine_vref_nxt   = 1'b1;
          offset_nxt      = offset_t'(1) - offset_t'(profile_r.vref_step);
          center_vref_nxt = best_vref_r;
        end else if (!fine_vref_r || offset_r == offset_t'(profile_r.vref_step) - offset_t'(1)) begin
          state_nxt = ST_WINDOW;
        end else begin
          offset_nxt = (offset_r == -offset_t'(1)) ? offset_t'(1) : offset_r + offset_t'(1);
        end
      end

      // Lanes without any passing point fail before the fine delay pass
      ST_WINDOW: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(FIRST_LATENCY)) begin
          if (fail_found) begin
            done_nxt  = 1'b1;
            cause_nxt = CAUSE_NO_WINDOW;
            pin_nxt   = fail_pin;
            en_nxt    = 1'b0;
            state_nxt = ST_IDLE;
          end else begin
            state_nxt = ST_LEFT_SETUP;
          end
        end
      end

      // Fine delay pass, left edges then right edges
      ST_LEFT_SETUP: begin
        trial_vref_nxt = best_vref_r;
        fine_k_nxt     = count_t'(1);
        state_nxt      = (fine_points != '0) ? ST_LEFT_REQ : ST_RIGHT_SETUP;
      end

      ST_LEFT_WAIT: begin
        if (result_ok) begin
          fine_k_nxt = fine_k_r + count_t'(1);
          state_nxt  = (fine_k_r == fine_points) ? ST_RIGHT_SETUP : ST_LEFT_REQ;
        end
      end

      ST_RIGHT_SETUP: begin
        fine_k_nxt = count_t'(1);
        wait_nxt   = '0;
        state_nxt  = (fine_points != '0) ? ST_RIGHT_REQ : ST_CENTER;
      end

      ST_RIGHT_WAIT: begin
        if (result_ok) begin
          fine_k_nxt = fine_k_r + count_t'(1);
          wait_nxt   = '0;
          state_nxt  = (fine_k_r == fine_points) ? ST_CENTER : ST_RIGHT_REQ;
        end
      end

      ST_CENTER: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(CENTER_LATENCY + FIRST_LATENCY)) begin
          done_nxt   = 1'b1;
          ok_nxt     = !fail_found;
          commit_nxt = !fail_found;
          cause_nxt  = fail_found ? CAUSE_NO_WINDOW : CAUSE_NONE;
          pin_nxt    = fail_found ? fail_pin : '0;
          en_nxt     = 1'b0;
          state_nxt  = ST_IDLE;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    // An abort drops the override and every pending pulse at once.
    if (i_step_abort) begin
      state_nxt     = ST_IDLE;
      tag_nxt       = tag_r;
      point_req_nxt = 1'b0;
      en_nxt        = 1'b0;
      done_nxt      = 1'b0;
      ok_nxt        = 1'b0;
      commit_nxt    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_IDLE;
      code_r            <= '0;
      prev_code_r       <= '0;
      pos_r             <= '0;
      wait_r            <= '0;
      lone_done_r       <= 1'b0;
      check_dly_r       <= '0;
      check_vref_r      <= '0;
      check_dly_left_r  <= '0;
      check_vref_left_r <= '0;
      check_bad_r       <= 1'b0;
      row_r             <= '0;
      row_vref_r        <= '0;
      first_row_r       <= 1'b0;
      fine_vref_r       <= 1'b0;
      offset_r          <= '0;
      fine_k_r          <= '0;
      trial_vref_r      <= '0;
      skip_r            <= '0;
      center_vref_r     <= '0;
      best_vref_r       <= '0;
      best_score_r      <= '0;
      tag_r             <= '0;
      point_req_r       <= 1'b0;
      en_r              <= 1'b0;
      done_r            <= 1'b0;
      ok_r              <= 1'b0;
      commit_r          <= 1'b0;
      cause_r           <= CAUSE_NONE;
      pin_r             <= '0;
    end else begin
      state_r           <= state_nxt;
      code_r            <= code_nxt;
      prev_code_r       <= prev_code_nxt;
      pos_r             <= pos_nxt;
      wait_r            <= wait_nxt;
      lone_done_r       <= lone_done_nxt;
      check_dly_r       <= check_dly_nxt;
      check_vref_r      <= check_vref_nxt;
      check_dly_left_r  <= check_dly_left_nxt;
      check_vref_left_r <= check_vref_left_nxt;
      check_bad_r       <= check_bad_nxt;
      row_r             <= row_nxt;
      row_vref_r        <= row_vref_nxt;
      first_row_r       <= first_row_nxt;
      fine_vref_r       <= fine_vref_nxt;
      offset_r          <= offset_nxt;
      fine_k_r          <= fine_k_nxt;
      trial_vref_r      <= trial_vref_nxt;
      skip_r            <= skip_nxt;
      center_vref_r     <= center_vref_nxt;
      best_vref_r       <= best_vref_nxt;
      best_score_r      <= best_score_nxt;
      tag_r             <= tag_nxt;
      point_req_r       <= point_req_nxt;
      en_r              <= en_nxt;
      done_r            <= done_nxt;
      ok_r              <= ok_nxt;
      commit_r          <= commit_nxt;
      cause_r           <= cause_nxt;
      pin_r             <= pin_nxt;
    end
  end

  // OUTPUTS
  always_comb begin
    o_override           = '0;
    o_override.en        = en_r;
    o_override.target    = TGT_RD;
    o_override.rank      = rank_r;
    o_override.lane_mask = lane_mask_r;
    o_override.code      = trial_code;
    o_override.vref      = trial_vref_r;
  end

  always_comb begin
    o_commit_data            = '0;
    o_commit_data.target     = TGT_RD;
    o_commit_data.rank       = rank_r;
    o_commit_data.lane_mask  = lane_mask_r;
    o_commit_data.code       = center;
    o_commit_data.vref       = best_vref_r;
    o_commit_data.win_left   = win_left;
    o_commit_data.win_right  = win_right;
    o_commit_data.two_region = two_region;
  end

  assign o_point_req    = point_req_r;
  assign o_point_tag    = tag_r;
  assign o_commit       = commit_r;
  assign o_step_done    = done_r;
  assign o_step_ok      = ok_r;
  assign o_step_cause   = cause_r;
  assign o_step_pin     = pin_r;
  assign o_busy         = state_r != ST_IDLE || point_req_r || en_r || done_r || commit_r;

  // The write eye is not built yet, so its Vref-set handshake stays idle.
  assign o_vref_set_req = 1'b0;
  assign o_trial_wvref  = '0;

  // Only the profiles of the configuration and the read-eye fields of the
  // step and the result are used.
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_vref_set_done, i_point.lane_pass, i_step.entry, i_step.bursts,
                           i_step.pattern, profile_r.settle, profile_r.vref_set_idx};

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
      if (step_accept) begin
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_req |-> step_open_r)
  else $error("thn_eye: point requested after done or abort");

  thn_eye_override_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_req |-> o_override.en)
  else $error("thn_eye: point requested without the override");

  thn_eye_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_accept |-> state_r == ST_IDLE)
  else $error("thn_eye: read-eye step started while busy");

  thn_eye_busy_covers_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_point_req || o_commit || o_step_done || o_override.en |-> o_busy)
  else $error("thn_eye: output active while the unit reports idle");

  thn_eye_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_step_done |=> !o_step_done)
  else $error("thn_eye: step done held for more than one cycle");
`endif

endmodule
