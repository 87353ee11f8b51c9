// Delay sweep shared by the leveling, CA, gate and latency steps.
module thn_lvl_search
  import thn_pkg::*;
#(
    parameter int SLOTS = NUM_LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Step, sampled at start
    input logic                 i_start,
    input logic                 i_abort,
    input profile_t             i_profile,
    input logic     [SLOTS-1:0] i_slot_mask,
    input logic                 i_window,      // widest passing run, else first edge
    input logic                 i_need_low,    // the edge must follow a low coarse point
    input code_t                i_code_limit,
    input code_t                i_offset,

    // Points
    output logic             o_point_req,
    output tag_t             o_point_tag,
    input  logic             i_point_valid,
    input  tag_t             i_point_tag,
    input  logic [SLOTS-1:0] i_level,

    // Trial codes and result
    output logic                      o_en,
    output code_t [        SLOTS-1:0] o_trial,
    output code_t [        SLOTS-1:0] o_code,
    output logic                      o_done,
    output logic                      o_ok,
    output logic                      o_commit,
    output logic  [              3:0] o_cause,
    output logic  [$clog2(SLOTS)-1:0] o_fail_slot,
    output logic                      o_busy
);

  // SIZES
  localparam int POS_W = $clog2(MAX_COARSE_POINTS);
  localparam int SUM_W = CODE_W + 1;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int WAIT_W = 3;

  // Cycles from stable edges to a valid lowest failing slot
  localparam int EVAL_LATENCY = 1;
  localparam int FINISH_LATENCY = 5;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [5:0] count_t;
  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WAIT_W-1:0] wait_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_CHECK,
    ST_COARSE_REQ,
    ST_COARSE_WAIT,
    ST_EVAL,
    ST_LEFT_SETUP,
    ST_LEFT_REQ,
    ST_LEFT_WAIT,
    ST_RIGHT_SETUP,
    ST_RIGHT_REQ,
    ST_RIGHT_WAIT,
    ST_FINISH
  } state_e;

  // STEP SETTINGS
  state_e              state_r;
  code_t               dly_start_r;
  count_t              dly_step_r;
  count_t              dly_count_r;
  margin_t             min_margin_r;
  logic    [SLOTS-1:0] mask_r;
  logic                window_r;
  logic                need_low_r;
  code_t               limit_r;
  code_t               offset_r;
  logic                accept;
  logic                result_ok;
  pos_t                pos_last;
  count_t              fine_points;

  assign accept      = i_start && !i_abort && state_r == ST_IDLE;
  assign result_ok   = i_point_valid && i_point_tag == o_point_tag;
  assign pos_last    = pos_t'(dly_count_r - count_t'(1));
  assign fine_points = dly_step_r - count_t'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dly_start_r  <= '0;
      dly_step_r   <= '0;
      dly_count_r  <= '0;
      min_margin_r <= '0;
      mask_r       <= '0;
      window_r     <= 1'b0;
      need_low_r   <= 1'b0;
      limit_r      <= '0;
      offset_r     <= '0;
    end else if (accept) begin
      dly_start_r  <= i_profile.dly_start;
      dly_step_r   <= i_profile.dly_step;
      dly_count_r  <= i_profile.dly_count;
      min_margin_r <= i_profile.min_margin;
      mask_r       <= i_slot_mask;
      window_r     <= i_window;
      need_low_r   <= i_need_low;
      limit_r      <= i_code_limit;
      offset_r     <= i_offset;
    end
  end

  // Vref, settle and set-point fields belong to the other steps
  logic unused_profile;
  assign unused_profile = ^{i_profile.gate_offset, i_profile.vref_set_idx, i_profile.settle,
                            i_profile.vref_count, i_profile.vref_step, i_profile.vref_start, i_profile.fine_passes};

  // CONTROL SIGNALS TO THE SLOTS
  code_t code_r;
  pos_t  pos_r;
  logic  fine_r;
  logic  slot_clear;
  logic  coarse_result;
  logic  coarse_first;
  logic  coarse_last;
  logic  left_setup;
  logic  left_result;
  logic  right_setup;
  logic  right_result;

  assign coarse_result = state_r == ST_COARSE_WAIT && result_ok;
  assign coarse_first  = pos_r == '0;
  assign coarse_last   = pos_r == pos_last;
  assign left_setup    = state_r == ST_LEFT_SETUP;
  assign left_result   = state_r == ST_LEFT_WAIT && result_ok;
  assign right_setup   = state_r == ST_RIGHT_SETUP;
  assign right_result  = state_r == ST_RIGHT_WAIT && result_ok;

  // SLOTS
  logic  [SLOTS-1:0] found;
  logic  [SLOTS-1:0] finish_fail;
  code_t [SLOTS-1:0] trial;
  code_t [SLOTS-1:0] final_code;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic   prev_r;
    logic   found_r;
    logic   in_run_r;
    count_t run_len_r;
    code_t  run_start_r;
    logic   run_first_r;
    count_t best_len_r;
    code_t  low_base_r;  // coarse edge, or the first code of the widest run
    logic   low_first_r;
    code_t  high_base_r;  // last code of the widest run
    logic   high_last_r;
    code_t  trial_r;
    code_t  low_r;
    code_t  high_r;
    logic   fine_found_r;
    count_t run_len_new;
    code_t  run_start_new;
    logic   run_first_new;

    assign run_len_new   = in_run_r ? run_len_r + count_t'(1) : count_t'(1);
    assign run_start_new = in_run_r ? run_start_r : code_r;
    assign run_first_new = in_run_r ? run_first_r : coarse_first;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || slot_clear) begin
        prev_r       <= 1'b0;
        found_r      <= 1'b0;
        in_run_r     <= 1'b0;
        run_len_r    <= '0;
        run_start_r  <= '0;
        run_first_r  <= 1'b0;
        best_len_r   <= '0;
        low_base_r   <= '0;
        low_first_r  <= 1'b0;
        high_base_r  <= '0;
        high_last_r  <= 1'b0;
        trial_r      <= '0;
        low_r        <= '0;
        high_r       <= '0;
        fine_found_r <= 1'b0;
      end else begin
        // Coarse pass
        if (coarse_result) begin
          prev_r <= i_level[slot];
          if (window_r) begin
            in_run_r <= i_level[slot];
            if (i_level[slot]) begin
              found_r     <= 1'b1;
              run_len_r   <= run_len_new;
              run_start_r <= run_start_new;
              run_first_r <= run_first_new;
              if (run_len_new > best_len_r) begin
                best_len_r  <= run_len_new;
                low_base_r  <= run_start_new;
                low_first_r <= run_first_new;
                high_base_r <= code_r;
                high_last_r <= coarse_last;
              end
            end
          end else if (!found_r && i_level[slot] && (!need_low_r || (!coarse_first && !prev_r))) begin
            found_r     <= 1'b1;
            low_base_r  <= code_r;
            low_first_r <= coarse_first;
          end
        end

        // Left scan, below the coarse edge or the run
        if (left_setup) begin
          trial_r <= low_first_r ? low_base_r : low_base_r - code_t'(fine_points);
          low_r <= (low_first_r || !window_r) ? low_base_r : low_base_r - code_t'(fine_points);
          high_r <= high_last_r ? high_base_r : high_base_r + code_t'(fine_points);
          fine_found_r <= 1'b0;
        end
        if (left_result) begin
          if (!low_first_r) begin
            trial_r <= trial_r + code_t'(1);
            if (window_r && !i_level[slot]) begin
              low_r <= trial_r + code_t'(1);
            end
            if (!window_r && i_level[slot] && !fine_found_r) begin
              low_r        <= trial_r;
              fine_found_r <= 1'b1;
            end
          end
        end

        // Right scan, above the run
        if (right_setup) begin
          trial_r      <= high_last_r ? high_base_r : high_base_r + code_t'(1);
          fine_found_r <= 1'b0;
        end
        if (right_result && !high_last_r) begin
          trial_r <= trial_r + code_t'(1);
          if (!i_level[slot] && !fine_found_r) begin
            high_r       <= trial_r - code_t'(1);
            fine_found_r <= 1'b1;
          end
        end
      end
    end

    // Final code, one add or compare per stage
    sum_t  sum_r;
    code_t center_r;
    logic  overflow_r;
    code_t margin_left_r;
    code_t margin_right_r;
    logic  fail_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sum_r          <= '0;
        center_r       <= '0;
        overflow_r     <= 1'b0;
        margin_left_r  <= '0;
        margin_right_r <= '0;
        fail_r         <= 1'b0;
      end else begin
        sum_r <= sum_t'(low_r) + (window_r ? sum_t'(high_r) : sum_t'(offset_r));
        center_r <= window_r ? sum_r[SUM_W-1:1] : sum_r[CODE_W-1:0];
        overflow_r <= !window_r && sum_r[CODE_W];
        margin_left_r <= center_r - low_r;
        margin_right_r <= high_r - center_r;
        fail_r         <= mask_r[slot] && (overflow_r || (window_r &&
          (margin_left_r < code_t'(min_margin_r) ||
           margin_right_r < code_t'(min_margin_r))));
      end
    end

    assign found[slot]       = found_r;
    assign trial[slot]       = trial_r;
    assign final_code[slot]  = center_r;
    assign finish_fail[slot] = fail_r;
  end : g_slot

  // LOWEST FAILING SLOT
  logic  [SLOTS-1:0] fail_flags;
  logic              fail_found_r;
  slot_t             fail_slot_r;

  assign fail_flags = (state_r == ST_EVAL) ? (mask_r & ~found) : finish_fail;

  slot_t fail_slot;

  always_comb begin
    fail_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (fail_flags[slot]) begin
        fail_slot = slot_t'(slot);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_found_r <= 1'b0;
      fail_slot_r  <= '0;
    end else begin
      fail_found_r <= fail_flags != '0;
      fail_slot_r  <= fail_slot;
    end
  end

  // CONTROL
  state_e             state_nxt;
  code_t              code_nxt;
  pos_t               pos_nxt;
  logic               fine_nxt;
  wait_t              wait_r;
  wait_t              wait_nxt;
  count_t             fine_k_r;
  count_t             fine_k_nxt;
  sum_t               check_r;
  sum_t               check_nxt;
  count_t             check_left_r;
  count_t             check_left_nxt;
  logic               profile_bad;

  tag_t               tag_r;
  tag_t               tag_nxt;
  logic               point_req_r;
  logic               point_req_nxt;
  logic               en_r;
  logic               en_nxt;
  logic               done_r;
  logic               done_nxt;
  logic               ok_r;
  logic               ok_nxt;
  logic               commit_r;
  logic               commit_nxt;
  logic   [      3:0] cause_r;
  logic   [      3:0] cause_nxt;
  slot_t              slot_r;
  slot_t              slot_nxt;
  code_t  [SLOTS-1:0] result_r;

  assign profile_bad = check_r > sum_t'(limit_r) || dly_step_r == '0 || dly_count_r == '0 ||
      dly_count_r > count_t'(MAX_COARSE_POINTS);
  assign slot_clear = state_r == ST_CHECK;

  always_comb begin
    state_nxt      = state_r;
    code_nxt       = code_r;
    pos_nxt        = pos_r;
    fine_nxt       = fine_r;
    wait_nxt       = wait_r;
    fine_k_nxt     = fine_k_r;
    check_nxt      = check_r;
    check_left_nxt = check_left_r;
    tag_nxt        = tag_r;
    point_req_nxt  = 1'b0;
    en_nxt         = en_r;
    done_nxt       = 1'b0;
    ok_nxt         = 1'b0;
    commit_nxt     = 1'b0;
    cause_nxt      = cause_r;
    slot_nxt       = slot_r;

    case (state_r)
      ST_IDLE: begin
        if (accept) begin
          check_nxt      = sum_t'(i_profile.dly_start);
          check_left_nxt = i_profile.dly_count - count_t'(1);
          fine_nxt       = 1'b0;
          state_nxt      = ST_CHECK;
        end
      end

      // Every coarse code against the limit, one add per cycle
      ST_CHECK: begin
        if (profile_bad) begin
          done_nxt  = 1'b1;
          cause_nxt = CAUSE_PROFILE;
          slot_nxt  = '0;
          state_nxt = ST_IDLE;
        end else if (check_left_r == '0) begin
          code_nxt  = dly_start_r;
          pos_nxt   = '0;
          state_nxt = ST_COARSE_REQ;
        end else begin
          check_nxt      = check_r + sum_t'(dly_step_r);
          check_left_nxt = check_left_r - count_t'(1);
        end
      end

      ST_COARSE_REQ, ST_LEFT_REQ, ST_RIGHT_REQ: begin
        point_req_nxt = 1'b1;
        en_nxt        = 1'b1;
        tag_nxt       = tag_r + tag_t'(1);
        if (state_r == ST_COARSE_REQ) begin
          state_nxt = ST_COARSE_WAIT;
        end else if (state_r == ST_LEFT_REQ) begin
          state_nxt = ST_LEFT_WAIT;
        end else begin
          state_nxt = ST_RIGHT_WAIT;
        end
      end

      ST_COARSE_WAIT: begin
        if (result_ok) begin
          if (pos_r == pos_last) begin
            wait_nxt  = '0;
            state_nxt = ST_EVAL;
          end else begin
            pos_nxt   = pos_r + pos_t'(1);
            code_nxt  = code_r + code_t'(dly_step_r);
            state_nxt = ST_COARSE_REQ;
          end
        end
      end

      // A slot without a coarse edge or window fails before the fine pass
      ST_EVAL: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(EVAL_LATENCY)) begin
          if (fail_found_r) begin
            done_nxt  = 1'b1;
            cause_nxt = CAUSE_NO_WINDOW;
            slot_nxt  = fail_slot_r;
            en_nxt    = 1'b0;
            state_nxt = ST_IDLE;
          end else begin
            state_nxt = ST_LEFT_SETUP;
          end
        end
      end

      ST_LEFT_SETUP: begin
        fine_nxt   = 1'b1;
        fine_k_nxt = count_t'(1);
        wait_nxt   = '0;
        if (fine_points != '0) begin
          state_nxt = ST_LEFT_REQ;
        end else begin
          state_nxt = ST_FINISH;
        end
      end

      ST_LEFT_WAIT: begin
        if (result_ok) begin
          fine_k_nxt = fine_k_r + count_t'(1);
          wait_nxt   = '0;
          if (fine_k_r != fine_points) begin
            state_nxt = ST_LEFT_REQ;
          end else if (window_r) begin
            state_nxt = ST_RIGHT_SETUP;
          end else begin
            state_nxt = ST_FINISH;
          end
        end
      end

      ST_RIGHT_SETUP: begin
        fine_k_nxt = count_t'(1);
        state_nxt  = ST_RIGHT_REQ;
      end

      ST_RIGHT_WAIT: begin
        if (result_ok) begin
          fine_k_nxt = fine_k_r + count_t'(1);
          wait_nxt   = '0;
          state_nxt  = (fine_k_r == fine_points) ? ST_FINISH : ST_RIGHT_REQ;
        end
      end

      ST_FINISH: begin
        wait_nxt = wait_r + wait_t'(1);
        if (wait_r == wait_t'(FINISH_LATENCY)) begin
          done_nxt   = 1'b1;
          ok_nxt     = !fail_found_r;
          commit_nxt = !fail_found_r;
          cause_nxt  = fail_found_r ? CAUSE_NO_WINDOW : CAUSE_NONE;
          slot_nxt   = fail_found_r ? fail_slot_r : '0;
          en_nxt     = 1'b0;
          state_nxt  = ST_IDLE;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    // An abort drops the override and every pending pulse at once.
    if (i_abort) begin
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
      state_r      <= ST_IDLE;
      code_r       <= '0;
      pos_r        <= '0;
      fine_r       <= 1'b0;
      wait_r       <= '0;
      fine_k_r     <= '0;
      check_r      <= '0;
      check_left_r <= '0;
      tag_r        <= '0;
      point_req_r  <= 1'b0;
      en_r         <= 1'b0;
      done_r       <= 1'b0;
      ok_r         <= 1'b0;
      commit_r     <= 1'b0;
      cause_r      <= CAUSE_NONE;
      slot_r       <= '0;
    end else begin
      state_r      <= state_nxt;
      code_r       <= code_nxt;
      pos_r        <= pos_nxt;
      fine_r       <= fine_nxt;
      wait_r       <= wait_nxt;
      fine_k_r     <= fine_k_nxt;
      check_r      <= check_nxt;
      check_left_r <= check_left_nxt;
      tag_r        <= tag_nxt;
      point_req_r  <= point_req_nxt;
      en_r         <= en_nxt;
      done_r       <= done_nxt;
      ok_r         <= ok_nxt;
      commit_r     <= commit_nxt;
      cause_r      <= cause_nxt;
      slot_r       <= slot_nxt;
    end
  end

  // Final codes held for the commit cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
    end else if (commit_nxt) begin
      result_r <= final_code;
    end
  end

  // OUTPUTS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_trial
    assign o_trial[slot] = fine_r ? trial[slot] : code_r;
  end

  assign o_point_req = point_req_r;
  assign o_point_tag = tag_r;
  assign o_en        = en_r;
  assign o_code      = result_r;
  assign o_done      = done_r;
  assign o_ok        = ok_r;
  assign o_commit    = commit_r;
  assign o_cause     = cause_r;
  assign o_fail_slot = slot_r;
  assign o_busy      = state_r != ST_IDLE || point_req_r || en_r || done_r || commit_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 1'b0;
    end else if (i_abort || (i_point_valid && (in_flight_r || o_point_req))) begin
      in_flight_r <= 1'b0;
    end else if (o_point_req) begin
      in_flight_r <= 1'b1;
    end
  end

  thn_lvl_search_override_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_point_req || in_flight_r) && !i_point_valid && !i_abort |=> $stable(
      o_trial
  ))
  else $error("thn_lvl_search: trial code changed while its point is in flight");

  thn_lvl_search_one_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_req |-> !in_flight_r)
  else $error("thn_lvl_search: point requested while another is in flight");

  thn_lvl_search_request_with_en :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_req |-> o_en)
  else $error("thn_lvl_search: point requested without trial codes");

  thn_lvl_search_commit_with_ok_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_commit == (o_done && o_ok))
  else $error("thn_lvl_search: commit without an ok step done, or the reverse");

  thn_lvl_search_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done)
  else $error("thn_lvl_search: step done held for more than one cycle");

  thn_lvl_search_fine_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_point_req && fine_r |-> fine_k_r != '0 && fine_k_r <= fine_points)
  else $error("thn_lvl_search: fine point outside the coarse step");
`endif

endmodule
