// Table-driven training sequencer and command-bus owner.
module thn_seq
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Firmware control
    input  logic        i_start,
    input  logic        i_abort,
    input  logic        i_resume,
    input  logic        i_switch_abort,
    output seq_status_t o_status,
    output logic        o_done,
    output logic        o_error,
    output logic        o_busy,
    output logic        o_search_active,
    output logic        o_bus_held,

    // Sub-sequence requests
    input  logic     i_sub_req,
    input  tbl_idx_t i_sub_idx,
    output logic     o_sub_done,

    // Sequence table window
    input  logic                 i_tbl_req,
    input  logic                 i_tbl_we,
    input  tbl_idx_t             i_tbl_addr,
    input  logic     [TBL_W-1:0] i_tbl_wdata,
    output logic                 o_tbl_ack,
    output logic                 o_tbl_err,
    output logic     [TBL_W-1:0] o_tbl_rdata,

    // Training command bus
    output logic                                                   o_trn_req,
    input  logic                                                   i_trn_gnt,
    output ca_frame_t  [NUM_CHANNELS-1:0]                          o_ca_frame,
    output logic       [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] o_ca_cs,
    output logic       [NUM_CHANNELS-1:0]                          o_ca_valid,
    output lane_mask_t                                             o_wr_burst,
    output lane_mask_t                                             o_raw_req,

    // Search steps
    output step_t                 o_step,
    output logic                  o_step_start,
    output logic                  o_step_abort,
    input  logic                  i_point_req,
    input  tag_t                  i_point_tag,
    output logic                  o_point_start,
    input  logic                  i_point_valid,
    input  logic                  i_step_done,
    input  logic                  i_step_ok,
    input  logic  [          3:0] i_step_cause,
    input  pin_t                  i_step_pin,
    input  logic                  i_vref_set_req,
    input  vref_t [NUM_LANES-1:0] i_trial_wvref,
    output logic                  o_vref_set_done,

    // Reads in flight
    output logic       o_rd_issue_valid,
    output rd_issue_t  o_rd_issue,
    input  lane_mask_t i_rd_pending,
    input  logic       i_stray_read,

    // Mode-register reads, captured here so the compare unit can sleep
    input  lane_mask_t                      i_rd_valid,
    input  lane_mask_t                      i_rd_capture,
    input  logic       [NUM_LANES-1:0][7:0] i_rd_ui0,
    output logic                            o_mrr_valid,
    output logic       [          7:0]      o_mrr_data,
    output logic       [          1:0]      o_mrr_dst,

    // Low-power hold-off
    input logic i_lp_active,

    // Committed DRAM write Vref for operand deposit
    input vref_t [NUM_RANKS-1:0][NUM_LANES-1:0] i_live_wvref
);

  // STATES
  localparam int STATE_W = 5;
  localparam logic [STATE_W-1:0] ST_IDLE = 5'd0;
  localparam logic [STATE_W-1:0] ST_REQ = 5'd1;  // borrowing the command bus
  localparam logic [STATE_W-1:0] ST_FETCH = 5'd2;
  localparam logic [STATE_W-1:0] ST_LOAD = 5'd3;
  localparam logic [STATE_W-1:0] ST_DECODE = 5'd4;
  localparam logic [STATE_W-1:0] ST_PREP = 5'd5;  // deposit count, second stage
  localparam logic [STATE_W-1:0] ST_FRAME = 5'd6;
  localparam logic [STATE_W-1:0] ST_GAP = 5'd7;  // entry wait and MRR capture
  localparam logic [STATE_W-1:0] ST_WAIT = 5'd8;
  localparam logic [STATE_W-1:0] ST_POINT = 5'd9;  // search step, no point in flight
  localparam logic [STATE_W-1:0] ST_SETTLE = 5'd10;
  localparam logic [STATE_W-1:0] ST_BURST = 5'd11;
  localparam logic [STATE_W-1:0] ST_RESULT = 5'd12;
  localparam logic [STATE_W-1:0] ST_DRAIN = 5'd13;
  localparam logic [STATE_W-1:0] ST_RELEASE = 5'd14;

  localparam int COUNT_W = 16;
  localparam int SETTLE_W = 8;
  localparam int BURST_W = 4;
  localparam logic [SETTLE_W-1:0] SETTLE_MIN = 8'd4;
  localparam logic [SETTLE_W-1:0] SETTLE_LEAD = 8'd2;  // cycles from the request to the count
  localparam logic [1:0] DRAIN_MIN = 2'd2;
  localparam tbl_idx_t LAST_ENTRY = tbl_idx_t'(TBL_DEPTH - 1);
  localparam logic [MAX_RANKS-1:0] RANKS_BUILT = MAX_RANKS'((1 << NUM_RANKS) - 1);

  // SEQUENCE TABLE
  logic       [STATE_W-1:0] state_r;
  tbl_idx_t                 pc_r;
  tbl_entry_t               entry_r;
  logic                     tbl_pending;

  thn_seq_table u_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tbl_req    (i_tbl_req),
      .i_tbl_we     (i_tbl_we),
      .i_tbl_addr   (i_tbl_addr),
      .i_tbl_wdata  (i_tbl_wdata),
      .o_tbl_ack    (o_tbl_ack),
      .o_tbl_err    (o_tbl_err),
      .o_tbl_rdata  (o_tbl_rdata),
      .o_tbl_pending(tbl_pending),
      .i_busy       (state_r != ST_IDLE),
      .i_fetch      (state_r == ST_FETCH),
      .i_fetch_idx  (pc_r),
      .i_load       (state_r == ST_LOAD),
      .o_entry      (entry_r)
  );

  // ENTRY DECODE
  logic  [NUM_CHANNELS-1:0] entry_chans;
  logic  [   MAX_RANKS-1:0] entry_ranks;
  lane_t                    entry_first_lane;
  logic                     entry_op_bad;
  logic                     entry_dep_met;
  logic  [    SETTLE_W-1:0] entry_settle;
  logic  [     BURST_W-1:0] entry_last_burst;
  logic  [       DEP_W-1:0] passed_r;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      entry_chans[channel] = entry_r.lane_mask[2*channel] || entry_r.lane_mask[2*channel+1];
    end
    entry_first_lane = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (entry_r.lane_mask[lane]) begin
        entry_first_lane = lane_t'(lane);
      end
    end
  end

  assign entry_ranks = entry_r.rank_mask & RANKS_BUILT;
  assign entry_op_bad = entry_r.op_src > OP_TRIAL_WV_HI;
  assign entry_dep_met = (entry_r.dep_mask & ~passed_r) == '0;
  assign entry_settle  = (i_cfg.profile[entry_r.profile].settle > SETTLE_MIN)
                       ? i_cfg.profile[entry_r.profile].settle : SETTLE_MIN;
  assign entry_last_burst = (entry_r.bursts == '0) ? '0 : entry_r.bursts - 1'b1;

  function automatic rank_t lowest_rank(input logic [MAX_RANKS-1:0] ranks);
    lowest_rank = '0;
    for (int rank = MAX_RANKS - 1; rank >= 0; rank--) begin
      if (ranks[rank]) begin
        lowest_rank = rank_t'(rank);
      end
    end
  endfunction

  // CONTROL REGISTERS
  logic                        sub_mode_r;  // running a requested sub-sequence
  logic                        in_exit_r;  // running the exit sub-sequence of a search entry
  tbl_idx_t                    search_entry_r;
  tbl_idx_t                    search_exit_r;
  rank_t                       rank_r;
  logic     [   MAX_RANKS-1:0] ranks_left_r;
  logic     [NUM_CHANNELS-1:0] chans_r;
  lane_t                       mrr_lane_r;
  logic                        captured_r;
  logic     [     COUNT_W-1:0] wait_cnt_r;
  logic     [     COUNT_W-1:0] timer_r;  // MRR, point result and drain limit
  logic     [    SETTLE_W-1:0] settle_cnt_r;
  logic     [     BURST_W-1:0] burst_cnt_r;
  logic     [             1:0] drain_min_r;
  tag_t                        tag_r;
  logic                        halt_r;  // a stop reason is recorded for this run
  logic                        exit_fail_r;  // an error inside the exit sub-sequence
  logic     [             3:0] err_cause_r;
  tbl_idx_t                    err_entry_r;
  pin_t                        err_pin_r;
  logic                        aborted_r;
  tbl_idx_t                    resume_idx_r;
  logic                        trn_req_r;
  step_t                       step_r;
  logic                        search_active_r;

  logic     [     STATE_W-1:0] state_nxt;
  logic                        sub_mode_nxt;
  logic                        in_exit_nxt;
  tbl_idx_t                    pc_nxt;
  tbl_idx_t                    search_entry_nxt;
  tbl_idx_t                    search_exit_nxt;
  rank_t                       rank_nxt;
  logic     [   MAX_RANKS-1:0] ranks_left_nxt;
  logic     [NUM_CHANNELS-1:0] chans_nxt;
  lane_t                       mrr_lane_nxt;
  logic                        captured_nxt;
  logic     [     COUNT_W-1:0] wait_cnt_nxt;
  logic     [     COUNT_W-1:0] timer_nxt;
  logic     [    SETTLE_W-1:0] settle_cnt_nxt;
  logic     [     BURST_W-1:0] burst_cnt_nxt;
  logic     [             1:0] drain_min_nxt;
  tag_t                        tag_nxt;
  logic                        halt_nxt;
  logic                        exit_fail_nxt;
  logic     [             3:0] err_cause_nxt;
  tbl_idx_t                    err_entry_nxt;
  pin_t                        err_pin_nxt;
  logic                        aborted_nxt;
  tbl_idx_t                    resume_idx_nxt;
  logic     [       DEP_W-1:0] passed_nxt;
  logic                        trn_req_nxt;
  step_t                       step_nxt;
  logic                        search_active_nxt;

  // Pulses and issue strobes
  logic                        done_nxt;
  logic                        error_nxt;
  logic                        sub_done_nxt;
  logic                        step_start_nxt;
  logic                        step_abort_nxt;
  logic                        point_start_nxt;
  logic                        mrr_valid_nxt;
  logic                        issue_cmd;
  logic                        issue_read;
  logic                        issue_last;

  // Errors raised by the state machine
  logic                        fsm_err;
  logic     [             3:0] fsm_cause;
  pin_t                        fsm_pin;

  // Requests from outside
  logic                        idle_ready;
  logic                        start_take;
  logic                        resume_take;
  logic                        sub_take;
  logic                        abort_in;
  logic                        stray;
  logic                        mrr_beat;
  logic                        stop_now;
  tbl_idx_t                    entry_now;
  logic                        done_r;
  logic                        error_r;
  logic                        sub_done_r;

  assign idle_ready  = state_r == ST_IDLE && !i_switch_abort && !i_lp_active;
  assign start_take  = idle_ready && i_start;
  assign resume_take = idle_ready && !i_start && i_resume && aborted_r;
  assign sub_take    = idle_ready && !i_start && !i_resume && i_sub_req && !sub_done_r;
  assign abort_in    = (i_abort || i_switch_abort) && state_r != ST_IDLE && state_r != ST_RELEASE;
  assign stray       = i_stray_read && o_bus_held;
  assign mrr_beat    = i_rd_valid[mrr_lane_r] && !i_rd_capture[mrr_lane_r];
  assign stop_now    = in_exit_r ? exit_fail_r : halt_r;
  assign entry_now   = in_exit_r ? search_entry_r : pc_r;

  // SEQUENCER
  always_comb begin
    state_nxt         = state_r;
    sub_mode_nxt      = sub_mode_r;
    in_exit_nxt       = in_exit_r;
    pc_nxt            = pc_r;
    search_entry_nxt  = search_entry_r;
    search_exit_nxt   = search_exit_r;
    rank_nxt          = rank_r;
    ranks_left_nxt    = ranks_left_r;
    chans_nxt         = chans_r;
    mrr_lane_nxt      = mrr_lane_r;
    captured_nxt      = captured_r;
    wait_cnt_nxt      = wait_cnt_r;
    timer_nxt         = timer_r;
    settle_cnt_nxt    = settle_cnt_r;
    burst_cnt_nxt     = burst_cnt_r;
    drain_min_nxt     = drain_min_r;
    tag_nxt           = tag_r;
    halt_nxt          = halt_r;
    exit_fail_nxt     = exit_fail_r;
    err_cause_nxt     = err_cause_r;
    err_entry_nxt     = err_entry_r;
    err_pin_nxt       = err_pin_r;
    aborted_nxt       = aborted_r;
    resume_idx_nxt    = resume_idx_r;
    passed_nxt        = passed_r;
    trn_req_nxt       = trn_req_r;
    step_nxt          = step_r;
    search_active_nxt = search_active_r;

    done_nxt          = 1'b0;
    error_nxt         = 1'b0;
    sub_done_nxt      = 1'b0;
    step_start_nxt    = 1'b0;
    step_abort_nxt    = 1'b0;
    point_start_nxt   = 1'b0;
    mrr_valid_nxt     = 1'b0;
    issue_cmd         = 1'b0;
    issue_read        = 1'b0;
    issue_last        = 1'b0;

    fsm_err           = 1'b0;
    fsm_cause         = CAUSE_NONE;
    fsm_pin           = '0;

    case (state_r)

      ST_IDLE: begin
        if (start_take || resume_take || sub_take) begin
          state_nxt     = ST_REQ;
          in_exit_nxt   = 1'b0;
          halt_nxt      = 1'b0;
          exit_fail_nxt = 1'b0;
          sub_mode_nxt  = sub_take;
        end
        if (start_take) begin
          pc_nxt         = i_cfg.start_idx;
          resume_idx_nxt = i_cfg.start_idx;
          passed_nxt     = '0;
        end else if (resume_take || sub_take) begin
          pc_nxt = sub_take ? i_sub_idx : resume_idx_r;
        end
        if (start_take || resume_take) begin
          aborted_nxt   = 1'b0;
          err_cause_nxt = CAUSE_NONE;
          err_entry_nxt = '0;
          err_pin_nxt   = '0;
        end
      end

      // An abort keeps a raised request until its grant and drops it in the
      // next cycle without a frame. Dropping it earlier would leave the
      // controller's grant handshake half done.
      ST_REQ: begin
        if (halt_r || abort_in) begin
          if (!trn_req_r || i_trn_gnt) begin
            trn_req_nxt = 1'b0;
            state_nxt   = ST_RELEASE;
          end
        end else if (!trn_req_r) begin
          trn_req_nxt = !i_lp_active;
        end else if (i_trn_gnt) begin
          state_nxt = ST_FETCH;
        end
      end

      ST_FETCH: begin
        state_nxt = ST_LOAD;
      end

      ST_LOAD: begin
        state_nxt = ST_DECODE;
      end

      ST_DECODE: begin
        if (halt_r && !in_exit_r) begin
          state_nxt = ST_RELEASE;
        end else begin
          case (step_kind_e'(entry_r.kind))

            STEP_END: begin
              if (!in_exit_r || halt_r) begin
                state_nxt = ST_RELEASE;
              end else if (search_entry_r == LAST_ENTRY) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                state_nxt = ST_RELEASE;
              end else begin
                in_exit_nxt            = 1'b0;
                passed_nxt[DEP_RD_EYE] = 1'b1;
                resume_idx_nxt         = search_entry_r + 1'b1;
                pc_nxt                 = search_entry_r + 1'b1;
                state_nxt              = ST_FETCH;
              end
            end

            STEP_CMD, STEP_MRR: begin
              rank_nxt       = lowest_rank(entry_ranks);
              ranks_left_nxt = entry_ranks & (entry_ranks - 1'b1);
              chans_nxt      = entry_chans;
              mrr_lane_nxt   = entry_first_lane;
              if (entry_op_bad) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                state_nxt = ST_RELEASE;
              end else if (entry_ranks == '0 || entry_chans == '0) begin
                // Nothing addressed, so the entry is complete.
                if (pc_r == LAST_ENTRY) begin
                  fsm_err   = 1'b1;
                  fsm_cause = CAUSE_ILLEGAL;
                  state_nxt = ST_RELEASE;
                end else begin
                  pc_nxt    = pc_r + 1'b1;
                  state_nxt = ST_FETCH;
                end
              end else begin
                state_nxt = ST_PREP;
              end
            end

            STEP_WAIT: begin
              wait_cnt_nxt = entry_r.wait_cyc;
              state_nxt    = ST_WAIT;
            end

            STEP_RD_EYE: begin
              search_entry_nxt = pc_r;
              search_exit_nxt  = entry_r.exit_idx;
              rank_nxt         = lowest_rank(entry_ranks);
              ranks_left_nxt   = entry_ranks & (entry_ranks - 1'b1);
              chans_nxt        = entry_chans;
              if (in_exit_r || sub_mode_r || entry_r.lane_mask == '0) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                state_nxt = ST_RELEASE;
              end else if (!entry_dep_met) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_DEP_UNMET;
                state_nxt = ST_RELEASE;
              end else if (entry_ranks == '0) begin
                in_exit_nxt = 1'b1;
                pc_nxt      = entry_r.exit_idx;
                state_nxt   = ST_FETCH;
              end else begin
                step_nxt.entry     = pc_r;
                step_nxt.profile   = entry_r.profile;
                step_nxt.bursts    = entry_r.bursts;
                step_nxt.pattern   = entry_r.pattern;
                step_nxt.lane_mask = entry_r.lane_mask;
                step_nxt.rank      = lowest_rank(entry_ranks);
                step_nxt.kind      = entry_r.kind;
                step_start_nxt     = 1'b1;
                search_active_nxt  = 1'b1;
                state_nxt          = ST_POINT;
              end
            end

            // Search kinds not built yet, an empty lane mask is still illegal
            STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_WR_EYE: begin
              fsm_err = 1'b1;
              fsm_cause = (in_exit_r || sub_mode_r || entry_r.lane_mask == '0) ?
                  CAUSE_ILLEGAL : CAUSE_UNSUPPORTED;
              state_nxt = ST_RELEASE;
            end

            STEP_SAVE: begin
              fsm_err   = 1'b1;
              fsm_cause = (in_exit_r || sub_mode_r) ? CAUSE_ILLEGAL : CAUSE_UNSUPPORTED;
              state_nxt = ST_RELEASE;
            end

            default: begin
              fsm_err   = 1'b1;
              fsm_cause = CAUSE_ILLEGAL;
              state_nxt = ST_RELEASE;
            end

          endcase
        end
      end

      ST_PREP: begin
        state_nxt = ST_FRAME;
      end

      ST_FRAME: begin
        if (halt_r && !in_exit_r) begin
          state_nxt = ST_RELEASE;
        end else if (i_trn_gnt) begin
          issue_cmd    = 1'b1;
          wait_cnt_nxt = entry_r.wait_cyc;
          timer_nxt    = i_cfg.rd_timeout;
          captured_nxt = entry_r.kind != STEP_MRR;
          state_nxt    = ST_GAP;
        end
      end

      ST_GAP: begin
        if (wait_cnt_r != '0) begin
          wait_cnt_nxt = wait_cnt_r - 1'b1;
        end
        if (!captured_r) begin
          if (mrr_beat) begin
            mrr_valid_nxt = 1'b1;
            captured_nxt  = 1'b1;
          end else if (timer_r == '0) begin
            fsm_err      = 1'b1;
            fsm_cause    = CAUSE_MRR_TIMEOUT;
            captured_nxt = 1'b1;
          end else begin
            timer_nxt = timer_r - 1'b1;
          end
        end else if (wait_cnt_r == '0) begin
          if (stop_now) begin
            state_nxt = ST_RELEASE;
          end else if (ranks_left_r != '0) begin
            rank_nxt       = lowest_rank(ranks_left_r);
            ranks_left_nxt = ranks_left_r & (ranks_left_r - 1'b1);
            state_nxt      = ST_FRAME;
          end else if (pc_r == LAST_ENTRY) begin
            fsm_err   = 1'b1;
            fsm_cause = CAUSE_ILLEGAL;
            state_nxt = ST_RELEASE;
          end else begin
            pc_nxt    = pc_r + 1'b1;
            state_nxt = ST_FETCH;
          end
        end
      end

      ST_WAIT: begin
        if (wait_cnt_r != '0) begin
          wait_cnt_nxt = wait_cnt_r - 1'b1;
        end else if (stop_now) begin
          state_nxt = ST_RELEASE;
        end else if (pc_r == LAST_ENTRY) begin
          fsm_err   = 1'b1;
          fsm_cause = CAUSE_ILLEGAL;
          state_nxt = ST_RELEASE;
        end else begin
          pc_nxt    = pc_r + 1'b1;
          state_nxt = ST_FETCH;
        end
      end

      ST_POINT, ST_SETTLE, ST_BURST, ST_RESULT: begin
        if (halt_r || stray) begin
          fsm_err        = stray && !halt_r;
          fsm_cause      = CAUSE_STRAY_READ;
          step_abort_nxt = 1'b1;
          state_nxt      = ST_DRAIN;
        end else begin
          case (state_r)

            ST_POINT: begin
              if (i_point_req) begin
                tag_nxt        = i_point_tag;
                settle_cnt_nxt = entry_settle - SETTLE_LEAD;
                state_nxt      = ST_SETTLE;
              end else if (i_step_done && i_step_ok && ranks_left_r != '0) begin
                rank_nxt       = lowest_rank(ranks_left_r);
                ranks_left_nxt = ranks_left_r & (ranks_left_r - 1'b1);
                step_nxt.rank  = lowest_rank(ranks_left_r);
                step_start_nxt = 1'b1;
              end else if (i_step_done) begin
                fsm_err   = !i_step_ok;
                fsm_cause = i_step_cause;
                fsm_pin   = (i_step_cause == CAUSE_NO_WINDOW) ? i_step_pin : '0;
                state_nxt = ST_DRAIN;
              end
            end

            ST_SETTLE: begin
              if (settle_cnt_r == '0) begin
                burst_cnt_nxt = '0;
                state_nxt     = ST_BURST;
              end else begin
                settle_cnt_nxt = settle_cnt_r - 1'b1;
              end
            end

            ST_BURST: begin
              if (i_trn_gnt) begin
                issue_read      = 1'b1;
                issue_last      = burst_cnt_r == entry_last_burst;
                point_start_nxt = burst_cnt_r == '0;
                burst_cnt_nxt   = burst_cnt_r + 1'b1;
                timer_nxt       = i_cfg.rd_timeout;
                if (issue_last) begin
                  state_nxt = ST_RESULT;
                end
              end
            end

            default: begin
              if (i_point_valid) begin
                state_nxt = ST_POINT;
              end else if (timer_r == '0) begin
                fsm_err        = 1'b1;
                fsm_cause      = CAUSE_RD_TIMEOUT;
                step_abort_nxt = 1'b1;
                state_nxt      = ST_DRAIN;
              end else begin
                timer_nxt = timer_r - 1'b1;
              end
            end

          endcase
        end
        if (state_nxt == ST_DRAIN) begin
          timer_nxt     = i_cfg.rd_timeout;
          drain_min_nxt = DRAIN_MIN;
        end
      end

      ST_DRAIN: begin
        if (drain_min_r != '0) begin
          drain_min_nxt = drain_min_r - 1'b1;
        end
        if (timer_r != '0) begin
          timer_nxt = timer_r - 1'b1;
        end
        if ((drain_min_r == '0 && i_rd_pending == '0) || timer_r == '0) begin
          search_active_nxt = 1'b0;
          in_exit_nxt       = 1'b1;
          pc_nxt            = search_exit_r;
          state_nxt         = ST_FETCH;
        end
      end

      ST_RELEASE: begin
        trn_req_nxt = 1'b0;
        if (!trn_req_r && !i_trn_gnt) begin
          state_nxt    = ST_IDLE;
          done_nxt     = !halt_r && !sub_mode_r;
          error_nxt    = halt_r;
          sub_done_nxt = sub_mode_r;
        end
      end

      default: begin
        state_nxt = ST_RELEASE;
      end

    endcase

    // STOP REASONS
    // The first reason of a run is kept. An error inside an exit sub-sequence
    // ends it even when the search step had already failed.
    if (fsm_err && in_exit_r) begin
      exit_fail_nxt = 1'b1;
    end
    if (!halt_r && (fsm_err || abort_in)) begin
      halt_nxt      = 1'b1;
      err_entry_nxt = entry_now;
      err_pin_nxt   = '0;
      if (fsm_err) begin
        err_cause_nxt = fsm_cause;
        err_pin_nxt   = fsm_pin;
      end else begin
        err_cause_nxt = i_switch_abort ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW;
        // An abort keeps the resume point, so the aborted step's setup entries run again.
        if (!sub_mode_r) begin
          aborted_nxt = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      sub_mode_r      <= 1'b0;
      in_exit_r       <= 1'b0;
      pc_r            <= '0;
      search_entry_r  <= '0;
      search_exit_r   <= '0;
      rank_r          <= '0;
      ranks_left_r    <= '0;
      chans_r         <= '0;
      mrr_lane_r      <= '0;
      captured_r      <= 1'b1;
      wait_cnt_r      <= '0;
      timer_r         <= '0;
      settle_cnt_r    <= '0;
      burst_cnt_r     <= '0;
      drain_min_r     <= '0;
      tag_r           <= '0;
      halt_r          <= 1'b0;
      exit_fail_r     <= 1'b0;
      err_cause_r     <= CAUSE_NONE;
      err_entry_r     <= '0;
      err_pin_r       <= '0;
      aborted_r       <= 1'b0;
      resume_idx_r    <= '0;
      passed_r        <= '0;
      trn_req_r       <= 1'b0;
      step_r          <= '0;
      search_active_r <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      sub_mode_r      <= sub_mode_nxt;
      in_exit_r       <= in_exit_nxt;
      pc_r            <= pc_nxt;
      search_entry_r  <= search_entry_nxt;
      search_exit_r   <= search_exit_nxt;
      rank_r          <= rank_nxt;
      ranks_left_r    <= ranks_left_nxt;
      chans_r         <= chans_nxt;
      mrr_lane_r      <= mrr_lane_nxt;
      captured_r      <= captured_nxt;
      wait_cnt_r      <= wait_cnt_nxt;
      timer_r         <= timer_nxt;
      settle_cnt_r    <= settle_cnt_nxt;
      burst_cnt_r     <= burst_cnt_nxt;
      drain_min_r     <= drain_min_nxt;
      tag_r           <= tag_nxt;
      halt_r          <= halt_nxt;
      exit_fail_r     <= exit_fail_nxt;
      err_cause_r     <= err_cause_nxt;
      err_entry_r     <= err_entry_nxt;
      err_pin_r       <= err_pin_nxt;
      aborted_r       <= aborted_nxt;
      resume_idx_r    <= resume_idx_nxt;
      passed_r        <= passed_nxt;
      trn_req_r       <= trn_req_nxt;
      step_r          <= step_nxt;
      search_active_r <= search_active_nxt;
    end
  end

  // PULSE OUTPUTS
  logic             step_start_r;
  logic             step_abort_r;
  logic             point_start_r;
  logic             mrr_valid_r;
  logic       [7:0] mrr_data_r;
  logic       [1:0] mrr_dst_r;
  logic             rd_issue_valid_r;
  rd_issue_t        rd_issue_r;
  lane_mask_t       issue_lanes;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      issue_lanes[2*channel]   = chans_r[channel];
      issue_lanes[2*channel+1] = chans_r[channel];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r           <= 1'b0;
      error_r          <= 1'b0;
      sub_done_r       <= 1'b0;
      step_start_r     <= 1'b0;
      step_abort_r     <= 1'b0;
      point_start_r    <= 1'b0;
      mrr_valid_r      <= 1'b0;
      mrr_data_r       <= '0;
      mrr_dst_r        <= '0;
      rd_issue_valid_r <= 1'b0;
      rd_issue_r       <= '0;
    end else begin
      done_r           <= done_nxt;
      error_r          <= error_nxt;
      sub_done_r       <= sub_done_nxt;
      step_start_r     <= step_start_nxt;
      step_abort_r     <= step_abort_nxt;
      point_start_r    <= point_start_nxt;
      mrr_valid_r      <= mrr_valid_nxt;
      rd_issue_valid_r <= issue_read;
      if (mrr_valid_nxt) begin
        mrr_data_r <= i_rd_ui0[mrr_lane_r];
        mrr_dst_r  <= entry_r.mrr_dst;
      end
      if (issue_read) begin
        rd_issue_r.last      <= issue_last;
        rd_issue_r.tag       <= tag_r;
        rd_issue_r.lane_mask <= issue_lanes;
      end
    end
  end

  // COMMAND FRAMES
  thn_seq_ca #(
      .NUM_RANKS(NUM_RANKS)
  ) u_ca (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame      (entry_r.frame),
      .i_mask       (entry_r.aux),
      .i_op_src     (entry_r.op_src),
      .i_cs_ck      (entry_r.cs_ck),
      .i_issue      (issue_cmd || issue_read),
      .i_deposit    (issue_cmd),
      .i_rank       (rank_r),
      .i_chan_mask  (chans_r),
      .i_live_wvref (i_live_wvref),
      .i_trial_wvref(i_trial_wvref),
      .o_ca_frame   (o_ca_frame),
      .o_ca_cs      (o_ca_cs),
      .o_ca_valid   (o_ca_valid)
  );

  // OUTPUTS
  assign o_trn_req = trn_req_r;
  assign o_bus_held = trn_req_r && i_trn_gnt;
  assign o_done = done_r;
  assign o_error = error_r;
  assign o_sub_done = sub_done_r;
  assign o_step = step_r;
  assign o_step_start = step_start_r;
  assign o_step_abort = step_abort_r;
  assign o_point_start = point_start_r;
  assign o_rd_issue_valid = rd_issue_valid_r;
  assign o_rd_issue = rd_issue_r;
  assign o_mrr_valid = mrr_valid_r;
  assign o_mrr_data = mrr_data_r;
  assign o_mrr_dst = mrr_dst_r;
  assign o_wr_burst = '0;
  assign o_raw_req = '0;
  assign o_vref_set_done = 1'b0;

  assign o_search_active = search_active_r || step_abort_r || point_start_r || rd_issue_valid_r;

  assign o_busy = state_r != ST_IDLE || tbl_pending || o_tbl_ack || done_r || error_r
               || sub_done_r || step_start_r || step_abort_r || point_start_r
               || rd_issue_valid_r || mrr_valid_r || o_ca_valid != '0;

  always_comb begin
    o_status           = '0;
    o_status.passed    = passed_r;
    o_status.err_pin   = err_pin_r;
    o_status.err_entry = err_entry_r;
    o_status.err_cause = err_cause_r;
    o_status.entry     = pc_r;
    o_status.aborted   = aborted_r;
    o_status.bus_held  = o_bus_held;
    o_status.busy      = state_r != ST_IDLE;
  end

  // Write-eye and leveling handshakes and most of the configuration are not used yet.
  logic unused_inputs;
  assign unused_inputs = ^{
    i_cfg,
    i_vref_set_req,
    entry_r.rsvd3,
    entry_r.data_lat,
    entry_r.rsvd2,
    entry_r.rsvd1
  };

  // ASSERTIONS
`ifndef SYNTHESIS
  logic               frame_due;
  logic               trn_req_q;
  logic               bus_held_q;
  logic               mrr_wait_q;
  logic [STATE_W-1:0] state_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trn_req_q  <= 1'b0;
      bus_held_q <= 1'b0;
      mrr_wait_q <= 1'b0;
      state_q    <= ST_IDLE;
    end else begin
      trn_req_q  <= o_trn_req;
      bus_held_q <= o_bus_held;
      mrr_wait_q <= state_r == ST_GAP && !captured_r;
      state_q    <= state_r;
    end
  end

  assign frame_due = state_r inside {ST_FETCH, ST_LOAD, ST_DECODE, ST_PREP, ST_FRAME, ST_GAP,
                                     ST_WAIT, ST_POINT, ST_SETTLE, ST_BURST, ST_RESULT, ST_DRAIN};

  thn_seq_frame_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ca_valid != '0) |-> o_bus_held);

  thn_seq_req_held_while_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_due |-> o_trn_req);

  thn_seq_req_falls_on_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (trn_req_q && !o_trn_req) |-> state_q inside {ST_REQ, ST_RELEASE});

  thn_seq_req_held_until_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trn_req && !i_trn_gnt |=> o_trn_req);

  thn_seq_gnt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bus_held_q && o_trn_req) |-> i_trn_gnt);

  thn_seq_one_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_point_req |-> !(state_r inside {ST_SETTLE, ST_BURST, ST_RESULT}));

  thn_seq_read_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_issue_valid |-> o_search_active && o_bus_held);

  thn_seq_sub_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sub_req && sub_mode_r && state_r != ST_IDLE) |=> i_sub_req);

  thn_seq_mrr_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mrr_valid |-> mrr_wait_q);

  thn_seq_busy_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_status.busy |-> o_busy);

  thn_seq_search_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_step_start || o_step_abort || o_point_start) |-> o_search_active && o_busy);
`endif

endmodule
