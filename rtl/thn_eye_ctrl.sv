// Step control, fine pass and result of the eye search and the re-measure.
module thn_eye_ctrl
  import thn_pkg::*;
#(
    parameter int POS_W = $clog2(MAX_COARSE_POINTS),
    parameter int LEN_W = $clog2(MAX_COARSE_POINTS + 1),
    parameter int HALF_W = 7,
    parameter int PIN_LATENCY = 2,  // command decode to the pins
    parameter int SUM_LATENCY = 1  // final edge to its window sum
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
    output logic                  o_show,           // the pins hold trial codes of this step
    output vref_t [NUM_LANES-1:0] o_trial_vref,
    output logic                  o_vref_set_req,
    output vref_t [NUM_LANES-1:0] o_best_vref,

    // TRACKER COMMANDS
    output eye_cmd_t   o_cmd,
    output lane_mask_t o_best_load,
    output logic       o_window_check,

    // RE-MEASURE SPANS
    output logic               o_span_right,
    output logic  [HALF_W-1:0] o_span_half,
    output code_t              o_span_top,

    // TRACKER RESULTS
    input logic [NUM_LANES-1:0][MAX_COARSE_POINTS-1:0] i_lone,        // lone positions of each lane
    input logic [NUM_LANES-1:0][            LEN_W-1:0] i_score,
    input logic                                        i_fail_found,
    input pin_t                                        i_fail_pin,

    // STEP END
    output logic       o_done,
    output logic       o_ok,
    output logic       o_commit,
    output logic [3:0] o_cause,
    output pin_t       o_pin,
    output logic       o_idle
);

  // SIZES
  localparam int WAIT_W = 5;
  localparam int SCAN_W = HALF_W + 1;

  // Cycles from stable inputs to a valid output of the score tree, the
  // margin pipeline, the lowest-pin finder and the span start pipeline.
  // Every wait on a pin result adds PIN_LATENCY.
  localparam int TREE_LATENCY = $clog2(PINS_PER_LANE);
  localparam int CENTER_LATENCY = SUM_LATENCY + 3;  // window sums and the margin pipeline
  localparam int FIRST_LATENCY = 2;
  localparam int SPAN_LATENCY = 4;

  // The row's last write reaches the pins PIN_LATENCY cycles after its
  // result, and the pin record and the lane register add a cycle each, so
  // the lone record is valid this many cycles into the scan start.
  localparam int LONE_LATENCY = PIN_LATENCY + 1;

  // The re-measure scans the guard band and this many steps beyond it.
  localparam int SPAN_EXTRA = 3;

  typedef logic [5:0] count_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [SCAN_W-1:0] scan_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic [FINE_PASSES_W-1:0] pass_t;
  typedef logic [FINE_FIELD_W-1:0] fine_log_t;

  // STEP AND PROFILE
  eye_state_e state_r;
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
  profile_t   step_profile;
  scan_t      scan_points;

  half_t      span_half_r;
  code_t      span_top_r;
  logic       span_right_r;
  logic       span_right_nxt;
  logic       vset_r;
  logic       vset_nxt;

  assign step_kind = i_step.kind == STEP_RD_EYE || i_step.kind == STEP_WR_EYE;
  assign step_accept = i_step_start && !i_step_abort && step_kind;
  assign result_ok = i_point_valid && i_point_tag == o_tag;
  assign vset_done = i_vref_set_done && vset_r;
  assign step_profile = i_cfg.profile[i_step.profile];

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
    end else if (step_accept && state_r == EYE_IDLE) begin
      profile_r   <= step_profile;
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

  // FINE PASS GEOMETRY
  // A span holds step + 2w codes, w = floor(step / 2), from d_L - step - w + 1
  // on the left and from d_R - w on the right. The limits tell which run ends
  // move a span whole into the code range. Every value settles within two
  // cycles of the step start, long before the first fine pass.
  typedef logic [5:0] half_step_t;
  typedef logic [FINE_PASSES_W:0] passes_t;

  half_step_t       half_step;
  logic             fine_scan;
  scan_t            step_sum_r;  // step + w
  scan_t            span_r;  // step + 2w
  scan_t            fine_points_r;
  fine_log_t        fine_log_r;
  code_t            left_offset_r;
  code_t            left_low_r;
  code_t            left_high_r;
  code_t            right_offset_r;
  code_t            right_low_r;
  code_t            right_high_r;
  code_t            fine_top_r;
  logic       [2:0] pass_shift_r;
  pass_t            last_pass_r;
  pass_t            half_pass_r;  // first measuring pass of a lane, 0 with one pass

  assign half_step = half_step_t'(profile_r.dly_step[5:1]);
  assign fine_scan = profile_r.dly_step > 6'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_sum_r     <= '0;
      span_r         <= '0;
      fine_points_r  <= '0;
      fine_log_r     <= '0;
      left_offset_r  <= '0;
      left_low_r     <= '0;
      left_high_r    <= '0;
      right_offset_r <= '0;
      right_low_r    <= '0;
      right_high_r   <= '0;
      fine_top_r     <= '0;
      pass_shift_r   <= '0;
      last_pass_r    <= '0;
      half_pass_r    <= '0;
    end else begin
      step_sum_r     <= scan_t'(profile_r.dly_step) + scan_t'(half_step);
      span_r         <= scan_t'(profile_r.dly_step) + scan_t'({half_step, 1'b0});
      fine_points_r  <= fine_scan ? span_r : '0;
      fine_log_r     <= (fine_scan && !remeasure_r) ? profile_r.fine_passes : '0;
      left_offset_r  <= code_t'(1) - code_t'(step_sum_r);
      left_low_r     <= code_t'(step_sum_r) - code_t'(1);
      left_high_r    <= CODE_MAX - code_t'(half_step);
      right_offset_r <= '0 - code_t'(half_step);
      right_low_r    <= code_t'(half_step);
      right_high_r   <= '0 - code_t'(step_sum_r);
      fine_top_r     <= '0 - code_t'(span_r);
      pass_shift_r   <= 3'(unsigned'(FINE_PASSES_W)) - 3'(fine_log_r);
      last_pass_r    <= ~(pass_t'('1) << fine_log_r);
      half_pass_r    <= pass_t'(passes_t'(1) << fine_log_r >> 1);
    end
  end

  assign scan_points = remeasure_r ? {span_half_r, 1'b1} : fine_points_r;

  // CONTROL
  eye_state_e       state_nxt;
  wait_t            wait_r;
  wait_t            wait_nxt;
  scan_t            scan_k_r;
  scan_t            scan_k_nxt;
  pass_t            pass_r;
  pass_t            pass_nxt;
  logic             passes_done;
  logic             check_start;
  logic             lone_capture;
  logic             profile_bad;
  logic             check_done;
  logic             rows_done;
  logic             score_valid;

  tag_t             tag_r;
  tag_t             tag_nxt;
  logic             point_req_r;
  logic             point_req_nxt;
  logic             en_r;
  logic             en_nxt;
  logic             show_r;
  logic             show_nxt;
  logic             scan_end;
  logic             done_r;
  logic             done_nxt;
  logic             ok_r;
  logic             ok_nxt;
  logic             commit_r;
  logic             commit_nxt;
  logic       [3:0] cause_r;
  logic       [3:0] cause_nxt;
  pin_t             pin_r;
  pin_t             pin_nxt;

  assign lone_capture = state_r == EYE_SCAN_START && wait_r == wait_t'(LONE_LATENCY);
  assign passes_done  = remeasure_r || pass_r == last_pass_r;
  assign scan_end     = result_ok && scan_k_r == scan_points;
  assign score_valid  = state_r == EYE_SCORE && wait_r == wait_t'(TREE_LATENCY + PIN_LATENCY);

  // COARSE PASS
  logic       [MAX_COARSE_POINTS-1:0] row_sel;
  logic                               scan_advance;
  logic                               scan_first;
  logic                               scan_last;
  code_t                              scan_code;
  code_t                              prev_code;
  lane_mask_t                         best_load;

  thn_eye_coarse #(
      .POS_W(POS_W),
      .LEN_W(LEN_W)
  ) u_coarse (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_state       (state_r),
      .i_profile     (profile_r),
      .i_check_start (check_start),
      .i_step_profile(step_profile),
      .i_lane_mask   (lane_mask_r),
      .i_remeasure   (remeasure_r),
      .i_result_ok   (result_ok),
      .i_score_valid (score_valid),
      .i_lone_capture(lone_capture),
      .o_profile_bad (profile_bad),
      .o_check_done  (check_done),
      .o_rows_done   (rows_done),
      .i_live_vref   (i_live_vref),
      .o_trial_vref  (o_trial_vref),
      .o_best_vref   (o_best_vref),
      .o_row_sel     (row_sel),
      .o_scan_advance(scan_advance),
      .o_scan_first  (scan_first),
      .o_scan_last   (scan_last),
      .o_code        (scan_code),
      .o_prev_code   (prev_code),
      .o_best_load   (best_load),
      .i_lone        (i_lone),
      .i_score       (i_score)
  );

  // POINT REQUEST AND TRIAL CODE DELAYS
  // A point request waits for its trial code, which the pins load
  // PIN_LATENCY cycles after the request state. The override is enabled
  // once the pins hold a trial code of this step, PIN_LATENCY + 1 cycles
  // after the command that moves it, so a step never shows the codes an
  // earlier step left in the pins. An abort drops both.
  logic [PIN_LATENCY-1:0] req_delay_r;
  logic                   req_hidden;
  logic [PIN_LATENCY-1:0] show_delay_r;
  logic                   code_move;

  assign req_hidden = point_req_r || req_delay_r[PIN_LATENCY-2:0] != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_delay_r  <= '0;
      show_delay_r <= '0;
    end else if (i_step_abort) begin
      req_delay_r  <= '0;
      show_delay_r <= '0;
    end else begin
      req_delay_r  <= {req_delay_r[PIN_LATENCY-2:0], point_req_r};
      show_delay_r <= {show_delay_r[PIN_LATENCY-2:0], code_move};
    end
  end

  // Next state
  always_comb begin
    state_nxt      = state_r;
    wait_nxt       = wait_r;
    scan_k_nxt     = scan_k_r;
    pass_nxt       = pass_r;
    span_right_nxt = span_right_r;
    vset_nxt       = vset_r;
    check_start    = 1'b0;
    tag_nxt        = tag_r;
    point_req_nxt  = 1'b0;
    en_nxt         = en_r;
    done_nxt       = 1'b0;
    ok_nxt         = 1'b0;
    commit_nxt     = 1'b0;
    cause_nxt      = cause_r;
    pin_nxt        = pin_r;

    case (state_r)
      EYE_IDLE: begin
        pass_nxt = '0;
        if (step_accept && i_step.kind == STEP_RD_EYE && i_step.remeasure) begin
          span_right_nxt = 1'b0;
          wait_nxt       = '0;
          state_nxt      = EYE_SPAN;
        end else if (step_accept) begin
          check_start = 1'b1;
          state_nxt   = EYE_CHECK;
        end
      end

      EYE_CHECK: begin
        if (profile_bad) begin
          done_nxt  = 1'b1;
          cause_nxt = CAUSE_PROFILE;
          pin_nxt   = '0;
          state_nxt = EYE_IDLE;
        end else if (check_done) begin
          state_nxt = EYE_ROW_START;
        end
      end

      EYE_ROW_START: begin
        if (write_r) begin
          vset_nxt  = 1'b1;
          en_nxt    = 1'b1;
          state_nxt = EYE_VSET_ROW;
        end else begin
          state_nxt = EYE_ROW_REQ;
        end
      end

      // The DRAM write Vref of each lane is set before the row's points
      EYE_VSET_ROW, EYE_VSET_FINE: begin
        if (vset_done) begin
          vset_nxt  = 1'b0;
          state_nxt = (state_r == EYE_VSET_ROW) ? EYE_ROW_REQ : EYE_LEFT_REQ;
        end
      end

      EYE_ROW_REQ, EYE_LONE_REQ, EYE_LEFT_REQ, EYE_RIGHT_REQ: begin
        point_req_nxt = 1'b1;
        en_nxt        = 1'b1;
        tag_nxt       = tag_r + tag_t'(1);
        if (state_r == EYE_ROW_REQ) begin
          state_nxt = EYE_ROW_WAIT;
        end else if (state_r == EYE_LONE_REQ) begin
          state_nxt = EYE_LONE_WAIT;
        end else if (state_r == EYE_LEFT_REQ) begin
          state_nxt = EYE_LEFT_WAIT;
        end else begin
          state_nxt = EYE_RIGHT_WAIT;
        end
      end

      EYE_ROW_WAIT: begin
        if (result_ok) begin
          wait_nxt  = '0;
          state_nxt = scan_last ? EYE_SCAN_START : EYE_ROW_REQ;
        end
      end

      // The lone positions are read once the row's last write reached the pins
      EYE_SCAN_START: begin
        wait_nxt = wait_r + wait_t'(1);
        if (lone_capture) begin
          state_nxt = EYE_SCAN;
        end
      end

      EYE_SCAN: begin
        if (!scan_advance) begin
          state_nxt = EYE_LONE_REQ;
        end else if (scan_last) begin
          wait_nxt  = '0;
          state_nxt = EYE_SCORE;
        end
      end

      EYE_LONE_WAIT: begin
        if (result_ok) begin
          state_nxt = EYE_SCAN;
        end
      end

      EYE_SCORE: begin
        wait_nxt = wait_r + wait_t'(1);
        if (score_valid) begin
          state_nxt = EYE_NEXT_ROW;
        end
      end

      EYE_NEXT_ROW: begin
        wait_nxt  = '0;
        state_nxt = rows_done ? EYE_WINDOW : EYE_ROW_START;
      end

      // Lanes without any passing point fail before the fine delay pass
      EYE_WINDOW: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(FIRST_LATENCY + PIN_LATENCY)) begin
          if (i_fail_found) begin
            done_nxt  = 1'b1;
            cause_nxt = CAUSE_NO_WINDOW;
            pin_nxt   = i_fail_pin;
            en_nxt    = 1'b0;
            state_nxt = EYE_IDLE;
          end else begin
            state_nxt = EYE_LEFT_SETUP;
          end
        end
      end

      // Span starts of a re-measure side settle before its setup
      EYE_SPAN: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(SPAN_LATENCY)) begin
          state_nxt = span_right_r ? EYE_RIGHT_SETUP : EYE_LEFT_SETUP;
        end
      end

      // Fine delay passes, each with the left edges then the right edges.
      // Only the first pass of a write eye follows a Vref-set run.
      EYE_LEFT_SETUP: begin
        scan_k_nxt = scan_t'(1);
        if (remeasure_r) begin
          state_nxt = EYE_LEFT_REQ;
        end else if (fine_points_r == '0) begin
          state_nxt = EYE_RIGHT_SETUP;
        end else if (write_r && pass_r == '0) begin
          vset_nxt  = 1'b1;
          state_nxt = EYE_VSET_FINE;
        end else begin
          state_nxt = EYE_LEFT_REQ;
        end
      end

      EYE_LEFT_WAIT: begin
        if (result_ok) begin
          scan_k_nxt = scan_k_r + scan_t'(1);
          if (scan_k_r != scan_points) begin
            state_nxt = EYE_LEFT_REQ;
          end else if (remeasure_r) begin
            span_right_nxt = 1'b1;
            wait_nxt       = '0;
            state_nxt      = EYE_SPAN;
          end else begin
            state_nxt = EYE_RIGHT_SETUP;
          end
        end
      end

      EYE_RIGHT_SETUP: begin
        scan_k_nxt = scan_t'(1);
        wait_nxt   = '0;
        if (scan_points != '0) begin
          state_nxt = EYE_RIGHT_REQ;
        end else begin
          pass_nxt  = pass_r + pass_t'(1);
          state_nxt = passes_done ? EYE_CENTER : EYE_LEFT_SETUP;
        end
      end

      EYE_RIGHT_WAIT: begin
        if (result_ok) begin
          scan_k_nxt = scan_k_r + scan_t'(1);
          wait_nxt   = '0;
          if (scan_k_r != scan_points) begin
            state_nxt = EYE_RIGHT_REQ;
          end else begin
            pass_nxt  = pass_r + pass_t'(1);
            state_nxt = passes_done ? EYE_CENTER : EYE_LEFT_SETUP;
          end
        end
      end

      EYE_CENTER: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(CENTER_LATENCY + FIRST_LATENCY + PIN_LATENCY)) begin
          done_nxt   = 1'b1;
          ok_nxt     = !i_fail_found;
          commit_nxt = !i_fail_found;
          cause_nxt  = i_fail_found ? CAUSE_NO_WINDOW : CAUSE_NONE;
          pin_nxt    = i_fail_found ? i_fail_pin : '0;
          en_nxt     = 1'b0;
          state_nxt  = EYE_IDLE;
        end
      end

      default: begin
        state_nxt = EYE_IDLE;
      end
    endcase

    // A re-measure shows the live codes again after each scan's last point.
    show_nxt = show_r || show_delay_r[PIN_LATENCY-1];
    if (remeasure_r && scan_end && (state_r == EYE_LEFT_WAIT || state_r == EYE_RIGHT_WAIT)) begin
      show_nxt = 1'b0;
    end

    // An abort drops the override, a waiting Vref-set request and every
    // pending pulse at once. A request still in the delay gives its tag
    // back, so the tags on the port stay consecutive.
    if (i_step_abort) begin
      state_nxt     = EYE_IDLE;
      pass_nxt      = '0;
      tag_nxt       = req_hidden ? tag_r - tag_t'(1) : tag_r;
      point_req_nxt = 1'b0;
      vset_nxt      = 1'b0;
      en_nxt        = 1'b0;
      done_nxt      = 1'b0;
      ok_nxt        = 1'b0;
      commit_nxt    = 1'b0;
    end
    if (!en_nxt) begin
      show_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= EYE_IDLE;
      wait_r       <= '0;
      scan_k_r     <= '0;
      pass_r       <= '0;
      span_right_r <= 1'b0;
      vset_r       <= 1'b0;
      tag_r        <= '0;
      point_req_r  <= 1'b0;
      en_r         <= 1'b0;
      show_r       <= 1'b0;
      done_r       <= 1'b0;
      ok_r         <= 1'b0;
      commit_r     <= 1'b0;
      cause_r      <= CAUSE_NONE;
      pin_r        <= '0;
    end else begin
      state_r      <= state_nxt;
      wait_r       <= wait_nxt;
      scan_k_r     <= scan_k_nxt;
      pass_r       <= pass_nxt;
      span_right_r <= span_right_nxt;
      vset_r       <= vset_nxt;
      tag_r        <= tag_nxt;
      point_req_r  <= point_req_nxt;
      en_r         <= en_nxt;
      show_r       <= show_nxt;
      done_r       <= done_nxt;
      ok_r         <= ok_nxt;
      commit_r     <= commit_nxt;
      cause_r      <= cause_nxt;
      pin_r        <= pin_nxt;
    end
  end

  // TRACKER COMMAND REGISTERS
  // The commands and their codes leave through registers, so the pins see
  // them PIN_LATENCY cycles after this decode, together with the results
  // that thn_eye delays by as much.
  eye_cmd_t   cmd_nxt;
  eye_cmd_t   cmd_r;
  lane_mask_t best_load_r;
  logic       window_check_r;

  always_comb begin
    cmd_nxt               = '0;
    cmd_nxt.row_sel       = row_sel;
    cmd_nxt.row_write     = state_r == EYE_ROW_WAIT && result_ok;
    cmd_nxt.scan_clear    = lone_capture;
    cmd_nxt.scan_advance  = scan_advance;
    cmd_nxt.scan_first    = scan_first;
    cmd_nxt.scan_last     = scan_last;
    cmd_nxt.lone_write    = state_r == EYE_LONE_WAIT && result_ok;
    cmd_nxt.code_load     = state_r == EYE_ROW_REQ || state_r == EYE_LONE_REQ;
    cmd_nxt.code          = scan_code;
    cmd_nxt.prev_code     = prev_code;
    cmd_nxt.remeasure     = remeasure_r;
    cmd_nxt.setup         = state_r == EYE_LEFT_SETUP || state_r == EYE_RIGHT_SETUP;
    cmd_nxt.setup_right   = state_r == EYE_RIGHT_SETUP;
    cmd_nxt.setup_first   = pass_r == '0;
    cmd_nxt.setup_move    = scan_points != '0;
    cmd_nxt.setup_hold    = (pass_r & half_pass_r) != '0;
    cmd_nxt.setup_measure = pass_r == half_pass_r;
    cmd_nxt.pass_shift    = pass_shift_r;
    cmd_nxt.setup_offset  = cmd_nxt.setup_right ? right_offset_r : left_offset_r;
    cmd_nxt.setup_low     = cmd_nxt.setup_right ? right_low_r : left_low_r;
    cmd_nxt.setup_high    = cmd_nxt.setup_right ? right_high_r : left_high_r;
    cmd_nxt.setup_top     = fine_top_r;
    cmd_nxt.left_result   = state_r == EYE_LEFT_WAIT && result_ok;
    cmd_nxt.right_result  = state_r == EYE_RIGHT_WAIT && result_ok;
    cmd_nxt.result_last   = scan_end;
  end

  assign code_move = cmd_nxt.code_load || (cmd_nxt.setup && cmd_nxt.setup_move);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_r          <= '0;
      best_load_r    <= '0;
      window_check_r <= 1'b0;
    end else begin
      cmd_r          <= cmd_nxt;
      best_load_r    <= best_load;
      window_check_r <= state_nxt == EYE_WINDOW;
    end
  end

  // OUTPUTS
  assign o_cmd          = cmd_r;
  assign o_best_load    = best_load_r;
  assign o_window_check = window_check_r;
  assign o_accept       = step_accept;
  assign o_write        = write_r;
  assign o_remeasure    = remeasure_r;
  assign o_rank         = rank_r;
  assign o_lane_mask    = lane_mask_r;
  assign o_pin_mask     = pin_mask;
  assign o_min_margin   = remeasure_r ? '0 : profile_r.min_margin;
  assign o_point_req    = req_delay_r[PIN_LATENCY-1];
  assign o_tag          = tag_r;
  assign o_en           = en_r;
  assign o_show         = show_r;
  assign o_vref_set_req = vset_r;
  assign o_span_right   = span_right_r;
  assign o_span_half    = span_half_r;
  assign o_span_top     = span_top_r;
  assign o_done         = done_r;
  assign o_ok           = ok_r;
  assign o_commit       = commit_r;
  assign o_cause        = cause_r;
  assign o_pin          = pin_r;
  assign o_idle         = state_r == EYE_IDLE;

  // Only the profiles and the guard band of the configuration are used.
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_step.entry, i_step.bursts, i_step.pattern};

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_eye_ctrl_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_accept |-> state_r == EYE_IDLE)
  else $error("thn_eye_ctrl: eye step started while busy");

  thn_eye_ctrl_vset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vset_r && !i_vref_set_done && !i_step_abort |=> vset_r && $stable(
      o_trial_vref
  ))
  else $error("thn_eye_ctrl: Vref-set request dropped or its Vref changed before done");

  thn_eye_ctrl_vset_write_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vset_r |-> write_r && en_r)
  else $error("thn_eye_ctrl: Vref-set request outside a write-eye step");

  thn_eye_ctrl_no_point_in_vset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) vset_r |-> !point_req_r)
  else $error("thn_eye_ctrl: point requested during a Vref-set run");

  thn_eye_ctrl_request_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_point_req |-> state_r inside {EYE_ROW_WAIT, EYE_LONE_WAIT, EYE_LEFT_WAIT, EYE_RIGHT_WAIT})
  else $error("thn_eye_ctrl: delayed point request outside a wait state");

  thn_eye_ctrl_span_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    remeasure_r && (state_r == EYE_LEFT_WAIT || state_r == EYE_RIGHT_WAIT) |->
        scan_k_r <= scan_points)
  else $error("thn_eye_ctrl: re-measure scan past its span");
`endif

endmodule
