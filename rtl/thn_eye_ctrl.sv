// Point order and row bookkeeping of the eye search and the re-measure.
module thn_eye_ctrl
  import thn_pkg::*;
#(
    parameter int POS_W  = $clog2(MAX_COARSE_POINTS),
    parameter int LEN_W  = $clog2(MAX_COARSE_POINTS + 1),
    parameter int HALF_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // STEP
    input  step_t      i_step,
    input  logic       i_step_start,
    input  logic       i_step_abort,
    output logic       o_accept,
    output logic       o_write,
    output logic       o_remeasure,
    output rank_t      o_rank,
    output lane_mask_t o_lane_mask,
    output pin_mask_t  o_pin_mask,
    output margin_t    o_min_margin,

    // POINTS AND VREF-SET RUNS
    input  logic                  i_point_valid,
    input  tag_t                  i_point_tag,
    input  logic                  i_vref_set_done,
    input  vref_t [NUM_LANES-1:0] i_live_vref,
    output logic                  o_point_req,
    output tag_t                  o_tag,
    output logic                  o_en,
    output vref_t [NUM_LANES-1:0] o_trial_vref,
    output logic                  o_vref_set_req,
    output vref_t [NUM_LANES-1:0] o_best_vref,

    // TRACKER COMMANDS
    output logic       [MAX_COARSE_POINTS-1:0] o_row_sel,
    output logic                               o_row_write,
    output logic                               o_scan_clear,
    output logic                               o_scan_advance,
    output logic                               o_scan_first,
    output logic                               o_scan_last,
    output logic                               o_lone_write,
    output logic                               o_code_load,
    output code_t                              o_code,
    output code_t                              o_prev_code,
    output logic                               o_setup,
    output logic                               o_setup_right,
    output code_t                              o_setup_offset,
    output logic                               o_left_result,
    output logic                               o_right_result,
    output lane_mask_t                         o_best_load,
    output logic                               o_window_check,

    // RE-MEASURE SPANS
    output logic               o_span_right,
    output logic  [HALF_W-1:0] o_span_half,
    output code_t              o_span_top,

    // TRACKER RESULTS
    input pin_mask_t                            i_lone,
    input logic      [NUM_LANES-1:0][LEN_W-1:0] i_score,
    input logic                                 i_fail_found,
    input pin_t                                 i_fail_pin,

    // STEP END
    output logic       o_done,
    output logic       o_ok,
    output logic       o_commit,
    output logic [3:0] o_cause,
    output pin_t       o_pin,
    output logic       o_idle
);

  // SIZES
  localparam int DLY_ACC_W = CODE_W + 1;
  localparam int VREF_ACC_W = VREF_W + 1;
  localparam int OFFSET_W = 5;
  localparam int WAIT_W = 4;
  localparam int SCAN_W = HALF_W + 1;

  // Cycles from stable inputs to a valid output of the score tree, the
  // margin pipeline, the lowest-pin finder and the span start pipeline.
  localparam int TREE_LATENCY = $clog2(PINS_PER_LANE);
  localparam int CENTER_LATENCY = 3;
  localparam int FIRST_LATENCY = 2;
  localparam int SPAN_LATENCY = 4;

  // The re-measure scans the guard band and this many steps beyond it.
  localparam int SPAN_EXTRA = 3;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [5:0] count_t;
  typedef logic [DLY_ACC_W-1:0] dly_acc_t;
  typedef logic [VREF_ACC_W-1:0] vref_acc_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [VREF_W+1:0] vref_sum_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [SCAN_W-1:0] scan_t;
  typedef logic [HALF_W-1:0] half_t;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_CHECK,
    ST_ROW_START,
    ST_VSET_ROW,
    ST_ROW_REQ,
    ST_ROW_WAIT,
    ST_SCAN_START,
    ST_SCAN,
    ST_LONE_REQ,
    ST_LONE_WAIT,
    ST_SCORE,
    ST_NEXT_ROW,
    ST_WINDOW,
    ST_SPAN,
    ST_LEFT_SETUP,
    ST_VSET_FINE,
    ST_LEFT_REQ,
    ST_LEFT_WAIT,
    ST_RIGHT_SETUP,
    ST_RIGHT_REQ,
    ST_RIGHT_WAIT,
    ST_CENTER
  } state_e;

  // STEP AND PROFILE
  state_e     state_r;
  logic       step_kind;
  logic       step_accept;
  logic       result_ok;
  logic       vset_done;
  profile_t   profile_r;
  rank_t      rank_r;
  lane_mask_t lane_mask_r;
  logic       write_r;
  logic       remeasure_r;
  pin_mask_t  pin_mask;
  pos_t       dly_last;
  count_t     fine_points;
  count_t     vref_last;
  scan_t      scan_points;

  half_t      span_half_r;
  code_t      span_top_r;
  logic       span_right_r;
  logic       span_right_nxt;
  logic       vset_r;
  logic       vset_nxt;

  assign step_kind   = i_step.kind == STEP_RD_EYE || i_step.kind == STEP_WR_EYE;
  assign step_accept = i_step_start && !i_step_abort && step_kind;
  assign result_ok   = i_point_valid && i_point_tag == o_tag;
  assign vset_done   = i_vref_set_done && vset_r;
  assign dly_last    = pos_t'(profile_r.dly_count - count_t'(1));
  assign fine_points = profile_r.dly_step - count_t'(1);
  assign vref_last   = profile_r.vref_count - count_t'(1);
  assign scan_points = remeasure_r ? {span_half_r, 1'b1} : scan_t'(fine_points);

  for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_pin_mask
    assign pin_mask[pin] = lane_mask_r[pin/PINS_PER_LANE];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      profile_r   <= '0;
      rank_r      <= '0;
      lane_mask_r <= '0;
      write_r     <= 1'b0;
      remeasure_r <= 1'b0;
      span_half_r <= '0;
    end else if (step_accept && state_r == ST_IDLE) begin
      profile_r   <= i_cfg.profile[i_step.profile];
      rank_r      <= i_step.rank;
      lane_mask_r <= i_step.lane_mask;
      write_r     <= i_step.kind == STEP_WR_EYE;
      remeasure_r <= i_step.kind == STEP_RD_EYE && i_step.remeasure;
      span_half_r <= half_t'(i_cfg.guard) + half_t'(SPAN_EXTRA);
    end
  end

  // Last span start that keeps the whole span inside the code range
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      span_top_r <= '0;
    end else begin
      span_top_r <= CODE_MAX - code_t'({span_half_r, 1'b0});
    end
  end

  // CONTROL
  state_e                     state_nxt;
  code_t                      code_r;
  code_t                      code_nxt;
  code_t                      prev_code_r;
  code_t                      prev_code_nxt;
  pos_t                       pos_r;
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
  scan_t                      scan_k_r;
  scan_t                      scan_k_nxt;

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

  assign lone_any = (i_lone & active_pins) != '0;

  assign profile_bad = check_bad_r || profile_r.dly_step == '0 || profile_r.dly_count == '0 ||
      profile_r.dly_count > count_t'(MAX_COARSE_POINTS) || profile_r.vref_count == '0 ||
      (profile_r.vref_step == '0 && profile_r.vref_count > count_t'(1));

  // Tracker commands
  always_comb begin
    o_row_sel = '0;
    o_row_sel[pos_r] = 1'b1;
  end

  assign o_row_write    = state_r == ST_ROW_WAIT && result_ok;
  assign o_scan_clear   = state_r == ST_SCAN_START;
  assign o_scan_advance = state_r == ST_SCAN && (lone_done_r || !lone_any);
  assign o_scan_first   = pos_r == '0;
  assign o_scan_last    = pos_r == dly_last;
  assign o_lone_write   = state_r == ST_LONE_WAIT && result_ok;
  assign o_code_load    = state_r == ST_ROW_REQ || state_r == ST_LONE_REQ;
  assign o_setup        = state_r == ST_LEFT_SETUP || state_r == ST_RIGHT_SETUP;
  assign o_setup_right  = state_r == ST_RIGHT_SETUP;
  assign o_setup_offset = o_setup_right ? code_t'(1) : -code_t'(fine_points);
  assign o_left_result  = state_r == ST_LEFT_WAIT && result_ok;
  assign o_right_result = state_r == ST_RIGHT_WAIT && result_ok;
  assign o_window_check = state_r == ST_WINDOW;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      o_best_load[lane] = state_r == ST_SCORE && wait_r == wait_t'(TREE_LATENCY) &&
          !skip_r[lane] && (first_row_r || i_score[lane] > best_score_r[lane]);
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
    scan_k_nxt          = scan_k_r;
    span_right_nxt      = span_right_r;
    vset_nxt            = vset_r;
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
        if (step_accept && i_step.kind == STEP_RD_EYE && i_step.remeasure) begin
          span_right_nxt = 1'b0;
          wait_nxt       = '0;
          state_nxt      = ST_SPAN;
        end else if (step_accept) begin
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

      // Vref of every lane for the coming row. Lanes outside the mask stay at
      // the last coarse row, so a write-eye Vref-set run gives them a known value.
      ST_ROW_START: begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (fine_vref_r && lane_mask_r[lane]) begin
            skip_nxt[lane]       = fine_out[lane];
            trial_vref_nxt[lane] = fine_out[lane] ? best_vref_r[lane] : fine_sum[lane][VREF_W-1:0];
          end else begin
            skip_nxt[lane]       = 1'b0;
            trial_vref_nxt[lane] = row_vref_r;
          end
        end
        code_nxt = profile_r.dly_start;
        pos_nxt  = '0;
        if (write_r) begin
          vset_nxt  = 1'b1;
          en_nxt    = 1'b1;
          state_nxt = ST_VSET_ROW;
        end else begin
          state_nxt = ST_ROW_REQ;
        end
      end

      // The DRAM write Vref of each lane is set before the row's points
      ST_VSET_ROW, ST_VSET_FINE: begin
        if (vset_done) begin
          vset_nxt  = 1'b0;
          state_nxt = (state_r == ST_VSET_ROW) ? ST_ROW_REQ : ST_LEFT_REQ;
        end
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
        if (o_scan_advance) begin
          lone_done_nxt = 1'b0;
          prev_code_nxt = code_r;
          if (o_scan_last) begin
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
            if (o_best_load[lane]) begin
              best_score_nxt[lane] = i_score[lane];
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
          if (i_fail_found) begin
            done_nxt  = 1'b1;
            cause_nxt = CAUSE_NO_WINDOW;
            pin_nxt   = i_fail_pin;
            en_nxt    = 1'b0;
            state_nxt = ST_IDLE;
          end else begin
            state_nxt = ST_LEFT_SETUP;
          end
        end
      end

      // Span starts of a re-measure side settle before its setup
      ST_SPAN: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(SPAN_LATENCY)) begin
          state_nxt = span_right_r ? ST_RIGHT_SETUP : ST_LEFT_SETUP;
        end
      end

      // Fine delay pass, left edges then right edges
      ST_LEFT_SETUP: begin
        scan_k_nxt = scan_t'(1);
        if (remeasure_r) begin
          trial_vref_nxt = i_live_vref;
          best_vref_nxt  = i_live_vref;
          state_nxt      = ST_LEFT_REQ;
        end else begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            trial_vref_nxt[lane] = lane_mask_r[lane] ? best_vref_r[lane] : row_vref_r;
          end
          if (fine_points == '0) begin
            state_nxt = ST_RIGHT_SETUP;
          end else if (write_r) begin
            vset_nxt  = 1'b1;
            state_nxt = ST_VSET_FINE;
          end else begin
            state_nxt = ST_LEFT_REQ;
          end
        end
      end

      ST_LEFT_WAIT: begin
        if (result_ok) begin
          scan_k_nxt = scan_k_r + scan_t'(1);
          if (scan_k_r != scan_points) begin
            state_nxt = ST_LEFT_REQ;
          end else if (remeasure_r) begin
            span_right_nxt = 1'b1;
            wait_nxt       = '0;
            state_nxt      = ST_SPAN;
          end else begin
            state_nxt = ST_RIGHT_SETUP;
          end
        end
      end

      ST_RIGHT_SETUP: begin
        scan_k_nxt = scan_t'(1);
        wait_nxt   = '0;
        state_nxt  = (scan_points != '0) ? ST_RIGHT_REQ : ST_CENTER;
      end

      ST_RIGHT_WAIT: begin
        if (result_ok) begin
          scan_k_nxt = scan_k_r + scan_t'(1);
          wait_nxt   = '0;
          state_nxt  = (scan_k_r == scan_points) ? ST_CENTER : ST_RIGHT_REQ;
        end
      end

      ST_CENTER: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(CENTER_LATENCY + FIRST_LATENCY)) begin
          done_nxt   = 1'b1;
          ok_nxt     = !i_fail_found;
          commit_nxt = !i_fail_found;
          cause_nxt  = i_fail_found ? CAUSE_NO_WINDOW : CAUSE_NONE;
          pin_nxt    = i_fail_found ? i_fail_pin : '0;
          en_nxt     = 1'b0;
          state_nxt  = ST_IDLE;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    // An abort drops the override, a waiting Vref-set request and every
    // pending pulse at once.
    if (i_step_abort) begin
      state_nxt     = ST_IDLE;
      tag_nxt       = tag_r;
      point_req_nxt = 1'b0;
      vset_nxt      = 1'b0;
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
      scan_k_r          <= '0;
      span_right_r      <= 1'b0;
      vset_r            <= 1'b0;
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
      scan_k_r          <= scan_k_nxt;
      span_right_r      <= span_right_nxt;
      vset_r            <= vset_nxt;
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
  assign o_accept       = step_accept;
  assign o_write        = write_r;
  assign o_remeasure    = remeasure_r;
  assign o_rank         = rank_r;
  assign o_lane_mask    = lane_mask_r;
  assign o_pin_mask     = pin_mask;
  assign o_min_margin   = remeasure_r ? '0 : profile_r.min_margin;
  assign o_point_req    = point_req_r;
  assign o_tag          = tag_r;
  assign o_en           = en_r;
  assign o_trial_vref   = trial_vref_r;
  assign o_vref_set_req = vset_r;
  assign o_best_vref    = best_vref_r;
  assign o_code         = code_r;
  assign o_prev_code    = prev_code_r;
  assign o_span_right   = span_right_r;
  assign o_span_half    = span_half_r;
  assign o_span_top     = span_top_r;
  assign o_done         = done_r;
  assign o_ok           = ok_r;
  assign o_commit       = commit_r;
  assign o_cause        = cause_r;
  assign o_pin          = pin_r;
  assign o_idle         = state_r == ST_IDLE;

  // Only the profiles and the guard band of the configuration are used.
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_step.entry, i_step.bursts, i_step.pattern, profile_r.settle,
                           profile_r.vref_set_idx, profile_r.gate_offset};

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_eye_ctrl_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_accept |-> state_r == ST_IDLE)
  else $error("thn_eye_ctrl: eye step started while busy");

  thn_eye_ctrl_vset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vset_r && !i_vref_set_done && !i_step_abort |=> vset_r && $stable(
      trial_vref_r
  ))
  else $error("thn_eye_ctrl: Vref-set request dropped or its Vref changed before done");

  thn_eye_ctrl_vset_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vset_r |-> write_r && en_r)
  else $error("thn_eye_ctrl: Vref-set request outside a write-eye step");

  thn_eye_ctrl_no_point_in_vset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vset_r |-> !point_req_r)
  else $error("thn_eye_ctrl: point requested during a Vref-set run");

  thn_eye_ctrl_span_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    remeasure_r && (state_r == ST_LEFT_WAIT || state_r == ST_RIGHT_WAIT) |->
        scan_k_r <= scan_points)
  else $error("thn_eye_ctrl: re-measure scan past its span");
`endif

endmodule
