// Coarse pass of the eye search: profile check, Vref rows and the run scan.
module thn_eye_coarse
  import thn_pkg::*;
#(
    parameter int POS_W = $clog2(MAX_COARSE_POINTS),
    parameter int LEN_W = $clog2(MAX_COARSE_POINTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // CONTROL
    input  eye_state_e i_state,
    input  profile_t   i_profile,
    input  logic       i_check_start,
    input  profile_t   i_step_profile,  // profile of the step being accepted
    input  lane_mask_t i_lane_mask,
    input  logic       i_remeasure,
    input  logic       i_result_ok,
    input  logic       i_score_valid,
    input  logic       i_lone_capture,
    output logic       o_profile_bad,
    output logic       o_check_done,
    output logic       o_rows_done,

    // VREF
    input  vref_t [NUM_LANES-1:0] i_live_vref,
    output vref_t [NUM_LANES-1:0] o_trial_vref,
    output vref_t [NUM_LANES-1:0] o_best_vref,

    // TRACKER COMMANDS
    output logic       [MAX_COARSE_POINTS-1:0] o_row_sel,
    output logic                               o_scan_advance,
    output logic                               o_scan_first,
    output logic                               o_scan_last,
    output code_t                              o_code,
    output code_t                              o_prev_code,
    output lane_mask_t                         o_best_load,

    // TRACKER RESULTS
    input logic [NUM_LANES-1:0][MAX_COARSE_POINTS-1:0] i_lone,
    input logic [NUM_LANES-1:0][            LEN_W-1:0] i_score
);

  // SIZES
  localparam int DLY_ACC_W = CODE_W + 1;
  localparam int VREF_ACC_W = VREF_W + 1;
  localparam int OFFSET_W = 5;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [5:0] count_t;
  typedef logic [DLY_ACC_W-1:0] dly_acc_t;
  typedef logic [VREF_ACC_W-1:0] vref_acc_t;
  typedef logic signed [OFFSET_W-1:0] offset_t;
  typedef logic [VREF_W+1:0] vref_sum_t;

  // DECLARATIONS
  pos_t                       dly_last;
  count_t                     vref_last;

  code_t                      code_r;
  code_t                      code_nxt;
  code_t                      prev_code_r;
  code_t                      prev_code_nxt;
  pos_t                       pos_r;
  pos_t                       pos_nxt;
  logic                       lone_done_r;
  logic                       lone_done_nxt;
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
  logic                       check_done;
  logic                       rows_done;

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

  assign dly_last  = pos_t'(i_profile.dly_count - count_t'(1));
  assign vref_last = i_profile.vref_count - count_t'(1);

  // LONE POSITIONS
  // The row's lone failing points are recorded once before the scan. A
  // re-measure at one position cannot make or clear a lone point at
  // another, so the record holds through the scan. Only positions 1 to
  // dly_last-1 count, and the pins' record above dly_last is stale.
  logic [MAX_COARSE_POINTS-1:0] lone_row_r;
  logic [MAX_COARSE_POINTS-1:0] lone_row_nxt;

  always_comb begin
    lone_row_nxt = '0;
    for (int pos = 1; pos < MAX_COARSE_POINTS - 1; pos++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (i_lane_mask[lane] && !skip_r[lane] && i_lone[lane][pos] && pos_t'(pos) < dly_last) begin
          lone_row_nxt[pos] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lone_row_r <= '0;
    end else if (i_lone_capture) begin
      lone_row_r <= lone_row_nxt;
    end
  end

  assign lone_any = lone_row_r[pos_r];

  assign profile_bad = check_bad_r || i_profile.dly_step == '0 || i_profile.dly_count == '0 ||
      i_profile.dly_count > count_t'(MAX_COARSE_POINTS) || i_profile.vref_count == '0 ||
      (i_profile.vref_step == '0 && i_profile.vref_count > count_t'(1)) ||
      i_profile.fine_passes > FINE_FIELD_W'(unsigned'(FINE_PASSES_W));
  assign check_done = check_dly_left_r == '0 && check_vref_left_r == '0;

  // TRACKER COMMANDS
  always_comb begin
    o_row_sel = '0;
    o_row_sel[pos_r] = 1'b1;
  end

  assign o_scan_advance = i_state == EYE_SCAN && (lone_done_r || !lone_any);
  assign o_scan_first   = pos_r == '0;
  assign o_scan_last    = pos_r == dly_last;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      o_best_load[lane] = i_score_valid && !skip_r[lane] &&
          (first_row_r || i_score[lane] > best_score_r[lane]);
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

  // NEXT STATE
  always_comb begin
    code_nxt            = code_r;
    prev_code_nxt       = prev_code_r;
    pos_nxt             = pos_r;
    lone_done_nxt       = lone_done_r;
    check_dly_nxt       = check_dly_r;
    check_vref_nxt      = check_vref_r;
    check_dly_left_nxt  = check_dly_left_r;
    check_vref_left_nxt = check_vref_left_r;
    check_bad_nxt       = check_bad_r;
    rows_done           = 1'b0;
    row_nxt             = row_r;
    row_vref_nxt        = row_vref_r;
    first_row_nxt       = first_row_r;
    fine_vref_nxt       = fine_vref_r;
    offset_nxt          = offset_r;
    trial_vref_nxt      = trial_vref_r;
    skip_nxt            = skip_r;
    center_vref_nxt     = center_vref_r;
    best_vref_nxt       = best_vref_r;
    best_score_nxt      = best_score_r;

    case (i_state)
      EYE_IDLE: begin
        if (i_check_start) begin
          check_dly_nxt       = dly_acc_t'(i_step_profile.dly_start);
          check_vref_nxt      = vref_acc_t'(i_step_profile.vref_start);
          check_dly_left_nxt  = i_step_profile.dly_count - count_t'(1);
          check_vref_left_nxt = i_step_profile.vref_count - count_t'(1);
          check_bad_nxt       = 1'b0;
        end
      end

      // Profile limits, one add per cycle on each axis
      EYE_CHECK: begin
        if (!profile_bad && check_done) begin
          row_nxt       = '0;
          row_vref_nxt  = i_profile.vref_start;
          first_row_nxt = 1'b1;
          fine_vref_nxt = 1'b0;
        end else if (!profile_bad) begin
          if (check_dly_left_r != '0) begin
            check_dly_nxt      = check_dly_r + dly_acc_t'(i_profile.dly_step);
            check_dly_left_nxt = check_dly_left_r - count_t'(1);
            check_bad_nxt      = check_bad_nxt || check_dly_nxt[CODE_W];
          end
          if (check_vref_left_r != '0) begin
            check_vref_nxt      = check_vref_r + vref_acc_t'(i_profile.vref_step);
            check_vref_left_nxt = check_vref_left_r - count_t'(1);
            check_bad_nxt       = check_bad_nxt || check_vref_nxt[VREF_W];
          end
        end
      end

      // Vref of every lane for the coming row. Lanes outside the mask stay at
      // the last coarse row, so a write-eye Vref-set run gives them a known value.
      EYE_ROW_START: begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (fine_vref_r && i_lane_mask[lane]) begin
            skip_nxt[lane]       = fine_out[lane];
            trial_vref_nxt[lane] = fine_out[lane] ? best_vref_r[lane] : fine_sum[lane][VREF_W-1:0];
          end else begin
            skip_nxt[lane]       = 1'b0;
            trial_vref_nxt[lane] = row_vref_r;
          end
        end
        code_nxt = i_profile.dly_start;
        pos_nxt  = '0;
      end

      EYE_ROW_WAIT: begin
        if (i_result_ok && !o_scan_last) begin
          pos_nxt  = pos_r + pos_t'(1);
          code_nxt = code_r + code_t'(i_profile.dly_step);
        end
      end

      // Run scan with lone-point re-measure, one position per cycle
      EYE_SCAN_START: begin
        code_nxt      = i_profile.dly_start;
        pos_nxt       = '0;
        lone_done_nxt = 1'b0;
      end

      EYE_SCAN: begin
        if (o_scan_advance) begin
          lone_done_nxt = 1'b0;
          prev_code_nxt = code_r;
          if (!o_scan_last) begin
            pos_nxt  = pos_r + pos_t'(1);
            code_nxt = code_r + code_t'(i_profile.dly_step);
          end
        end
      end

      EYE_LONE_WAIT: begin
        if (i_result_ok) begin
          lone_done_nxt = 1'b1;
        end
      end

      // Narrowest pin of each lane against its best row
      EYE_SCORE: begin
        if (i_score_valid) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            if (o_best_load[lane]) begin
              best_score_nxt[lane] = i_score[lane];
              best_vref_nxt[lane]  = trial_vref_r[lane];
            end
          end
        end
      end

      EYE_NEXT_ROW: begin
        first_row_nxt = 1'b0;
        if (!fine_vref_r && row_r != vref_last) begin
          row_nxt      = row_r + count_t'(1);
          row_vref_nxt = row_vref_r + vref_t'(i_profile.vref_step);
        end else if (!fine_vref_r && i_profile.vref_step > 4'd1) begin
          fine_vref_nxt   = 1'b1;
          offset_nxt      = offset_t'(1) - offset_t'(i_profile.vref_step);
          center_vref_nxt = best_vref_r;
        end else if (!fine_vref_r || offset_r == offset_t'(i_profile.vref_step) - offset_t'(1)) begin
          rows_done = 1'b1;
        end else begin
          offset_nxt = (offset_r == -offset_t'(1)) ? offset_t'(1) : offset_r + offset_t'(1);
        end
      end

      // Vref of the fine delay pass
      EYE_LEFT_SETUP: begin
        if (i_remeasure) begin
          trial_vref_nxt = i_live_vref;
          best_vref_nxt  = i_live_vref;
        end else begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            trial_vref_nxt[lane] = i_lane_mask[lane] ? best_vref_r[lane] : row_vref_r;
          end
        end
      end

      // The rows hold through the requests and the fine pass
      EYE_VSET_ROW, EYE_ROW_REQ, EYE_LONE_REQ, EYE_WINDOW, EYE_SPAN, EYE_VSET_FINE, EYE_LEFT_REQ,
          EYE_LEFT_WAIT, EYE_RIGHT_SETUP, EYE_RIGHT_REQ, EYE_RIGHT_WAIT, EYE_CENTER: begin
      end

      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r            <= '0;
      prev_code_r       <= '0;
      pos_r             <= '0;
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
      trial_vref_r      <= '0;
      skip_r            <= '0;
      center_vref_r     <= '0;
      best_vref_r       <= '0;
      best_score_r      <= '0;
    end else begin
      code_r            <= code_nxt;
      prev_code_r       <= prev_code_nxt;
      pos_r             <= pos_nxt;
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
      trial_vref_r      <= trial_vref_nxt;
      skip_r            <= skip_nxt;
      center_vref_r     <= center_vref_nxt;
      best_vref_r       <= best_vref_nxt;
      best_score_r      <= best_score_nxt;
    end
  end

  // OUTPUTS
  assign o_profile_bad = profile_bad;
  assign o_check_done  = check_done;
  assign o_rows_done   = rows_done;
  assign o_trial_vref  = trial_vref_r;
  assign o_best_vref   = best_vref_r;
  assign o_code        = code_r;
  assign o_prev_code   = prev_code_r;

  // The check and the rows read only the delay and Vref fields of a profile.
  logic unused_profile;
  assign unused_profile = ^{i_profile.gate_offset, i_profile.vref_set_idx, i_profile.settle,
                            i_profile.min_margin, i_step_profile.gate_offset,
                            i_step_profile.vref_set_idx, i_step_profile.settle,
                            i_step_profile.min_margin, i_step_profile.dly_step,
                            i_step_profile.vref_step, i_step_profile.fine_passes};

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_eye_coarse_best_in_score :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_best_load != '0 |-> i_state == EYE_SCORE)
  else $error("thn_eye_coarse: best row loaded outside the score state");

  thn_eye_coarse_pos_in_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_state == EYE_ROW_WAIT || i_state == EYE_SCAN |-> pos_r <= dly_last)
  else $error("thn_eye_coarse: delay position past the last point of the row");

  thn_eye_coarse_lone_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lone_capture |=> $stable(i_lone))
  else $error("thn_eye_coarse: lone positions recorded before the row's last write settled");

  thn_eye_coarse_skip_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_state == EYE_SCORE |-> (skip_r & ~i_lane_mask) == '0)
  else $error("thn_eye_coarse: lane outside the step mask skipped");
`endif

endmodule
