// Entry control of the sequencer: table walk, bus borrowing, steps, stops and sub-sequences.
module thn_seq_ctrl
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Firmware and tracking requests
    input  logic     i_start,
    input  logic     i_abort,
    input  logic     i_resume,
    input  logic     i_switch_abort,
    input  logic     i_retrain_start,
    input  logic     i_sub_req,
    input  tbl_idx_t i_sub_idx,
    input  logic     i_sub_remeasure,
    input  logic     i_lp_active,
    output logic     o_done,
    output logic     o_error,
    output logic     o_sub_done,

    // Table fetch
    output logic       o_active,
    output logic       o_fetch,
    output logic       o_load,
    output tbl_idx_t   o_pc,
    input  tbl_entry_t i_entry,

    // Command bus
    output logic                     o_trn_req,
    input  logic                     i_trn_gnt,
    output logic                     o_issue_cmd,
    output rank_t                    o_rank,
    output logic  [NUM_CHANNELS-1:0] o_chans,

    // Search step
    output step_t            o_step,
    output logic             o_step_start,
    output logic             o_step_abort,
    output logic             o_search_active,
    output logic             o_point_enable,
    output logic             o_point_stop,
    input  logic             i_point_idle,
    input  logic             i_point_timeout,
    input  logic             i_line_busy,
    input  logic             i_step_done,
    input  logic             i_step_ok,
    input  logic       [3:0] i_step_cause,
    input  pin_t             i_step_pin,
    input  logic             i_vref_set_req,
    output logic             o_vref_set_done,
    input  lane_mask_t       i_rd_pending,
    input  logic             i_stray_read,

    // Set-point store
    output logic o_save_req,
    input  logic i_save_done,
    output logic o_reload_req,
    input  logic i_reload_done,
    input  logic i_fsp_live_valid,

    // Mode-register reads
    input  lane_mask_t                      i_rd_valid,
    input  lane_mask_t                      i_rd_capture,
    input  logic       [NUM_LANES-1:0][7:0] i_rd_ui0,
    output logic                            o_mrr_valid,
    output logic       [          7:0]      o_mrr_data,
    output logic       [          1:0]      o_mrr_dst,
    output lane_t                           o_mrr_lane,
    output rank_t                           o_mrr_rank,
    output logic                            o_mrr_owed,

    // Status
    output logic     [DEP_W-1:0] o_passed,
    output logic     [      3:0] o_err_cause,
    output tbl_idx_t             o_err_entry,
    output pin_t                 o_err_pin,
    output logic                 o_aborted,
    output logic                 o_pulse_busy
);

  // STATES
  localparam int STATE_W = 4;
  localparam logic [STATE_W-1:0] ST_IDLE = 4'd0;
  localparam logic [STATE_W-1:0] ST_SAVE = 4'd1;  // SAVE entry, or the save before a retrain
  localparam logic [STATE_W-1:0] ST_REQ = 4'd2;  // borrowing the command bus
  localparam logic [STATE_W-1:0] ST_FETCH = 4'd3;
  localparam logic [STATE_W-1:0] ST_LOAD = 4'd4;
  localparam logic [STATE_W-1:0] ST_DECODE = 4'd5;
  localparam logic [STATE_W-1:0] ST_PREP = 4'd6;  // deposit count, second stage
  localparam logic [STATE_W-1:0] ST_FRAME = 4'd7;
  localparam logic [STATE_W-1:0] ST_GAP = 4'd8;  // entry wait and MRR capture
  localparam logic [STATE_W-1:0] ST_WAIT = 4'd9;
  localparam logic [STATE_W-1:0] ST_SEARCH = 4'd10;
  localparam logic [STATE_W-1:0] ST_DRAIN = 4'd11;
  localparam logic [STATE_W-1:0] ST_RELOAD = 4'd12;
  localparam logic [STATE_W-1:0] ST_RELEASE = 4'd13;

  localparam int COUNT_W = 16;
  localparam int OWED_W = 3;
  localparam logic [OWED_W-1:0] OWED_MAX = '1;
  localparam logic [1:0] DRAIN_MIN = 2'd2;
  localparam tbl_idx_t LAST_ENTRY = tbl_idx_t'(TBL_DEPTH - 1);
  localparam logic [MAX_RANKS-1:0] RANKS_BUILT = MAX_RANKS'((1 << NUM_RANKS) - 1);

  logic     [     STATE_W-1:0] state_r;
  tbl_idx_t                    pc_r;

  // ENTRY DECODE
  logic     [NUM_CHANNELS-1:0] entry_chans;
  logic     [   MAX_RANKS-1:0] entry_ranks;
  lane_t                       entry_first_lane;
  logic                        entry_op_bad;
  logic                        entry_dep_met;
  logic     [       DEP_W-1:0] passed_r;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      entry_chans[channel] = i_entry.lane_mask[2*channel] || i_entry.lane_mask[2*channel+1];
    end
    entry_first_lane = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (i_entry.lane_mask[lane]) begin
        entry_first_lane = lane_t'(lane);
      end
    end
  end

  assign entry_ranks   = i_entry.rank_mask & RANKS_BUILT;
  assign entry_op_bad  = i_entry.op_src > OP_TRIAL_WV_HI;
  assign entry_dep_met = (i_entry.dep_mask & ~passed_r) == '0;

  function automatic rank_t lowest_rank(input logic [MAX_RANKS-1:0] ranks);
    lowest_rank = '0;
    for (int rank = MAX_RANKS - 1; rank >= 0; rank--) begin
      if (ranks[rank]) begin
        lowest_rank = rank_t'(rank);
      end
    end
  endfunction

  function automatic logic [NUM_CHANNELS-1:0] chans_of(input lane_mask_t lanes);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      chans_of[channel] = lanes[2*channel] || lanes[2*channel+1];
    end
  endfunction

  // CONTROL REGISTERS
  logic                        sub_mode_r;  // running a requested sub-sequence
  logic                        remeasure_r;  // the requested sub-sequence is the re-measure
  logic                        retrain_r;  // the run is a retrain
  logic                        presave_r;  // the save before a retrain's first entry
  logic                        in_exit_r;  // running the exit sub-sequence of a search entry
  logic                        vset_r;  // running the Vref-set entries of a write-eye step
  logic                        refetch_r;  // fetching the search entry again after a Vref-set run
  tbl_idx_t                    search_entry_r;
  tbl_idx_t                    search_exit_r;
  logic     [   MAX_RANKS-1:0] search_ranks_r;  // ranks of the search step still to run
  rank_t                       rank_r;
  logic     [   MAX_RANKS-1:0] ranks_left_r;
  logic     [NUM_CHANNELS-1:0] chans_r;
  lane_t                       mrr_lane_r;
  logic                        captured_r;
  logic     [     COUNT_W-1:0] wait_cnt_r;
  logic     [     COUNT_W-1:0] timer_r;  // MRR and drain limit
  logic     [             1:0] drain_min_r;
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
  logic                        remeasure_nxt;
  logic                        retrain_nxt;
  logic                        presave_nxt;
  logic                        in_exit_nxt;
  logic                        vset_nxt;
  logic                        refetch_nxt;
  tbl_idx_t                    pc_nxt;
  tbl_idx_t                    search_entry_nxt;
  tbl_idx_t                    search_exit_nxt;
  logic     [   MAX_RANKS-1:0] search_ranks_nxt;
  rank_t                       rank_nxt;
  logic     [   MAX_RANKS-1:0] ranks_left_nxt;
  logic     [NUM_CHANNELS-1:0] chans_nxt;
  lane_t                       mrr_lane_nxt;
  logic                        captured_nxt;
  logic     [     COUNT_W-1:0] wait_cnt_nxt;
  logic     [     COUNT_W-1:0] timer_nxt;
  logic     [             1:0] drain_min_nxt;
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

  // Pulses
  logic                        done_nxt;
  logic                        error_nxt;
  logic                        sub_done_nxt;
  logic                        step_start_nxt;
  logic                        step_abort_nxt;
  logic                        vref_done_nxt;
  logic                        mrr_valid_nxt;
  logic                        issue_cmd;
  logic                        done_r;
  logic                        error_r;
  logic                        sub_done_r;
  logic                        step_start_r;
  logic                        step_abort_r;
  logic                        vref_done_r;

  // Entry completion and stops, resolved after the state case
  logic                        entry_end;  // the current entry is complete
  logic                        leave;  // the run stops at this entry
  logic                        fsm_err;
  logic     [             3:0] fsm_cause;
  pin_t                        fsm_pin;

  // REQUESTS
  logic                        idle_ready;
  logic                        start_take;
  logic                        resume_take;
  logic                        retrain_take;
  logic                        sub_take;
  logic                        begin_retrain;  // a retrain, new or resumed
  logic                        abort_in;
  logic                        stray;
  logic                        mrr_beat;
  logic                        stop_now;
  tbl_idx_t                    entry_now;
  logic                        search_stop;
  logic                        write_step;
  logic     [       DEP_W-1:0] step_dep;

  assign idle_ready = state_r == ST_IDLE && !i_switch_abort && !i_lp_active;
  assign start_take = idle_ready && i_start;
  assign resume_take = idle_ready && !i_start && i_resume && aborted_r;
  assign retrain_take = idle_ready && !i_start && !resume_take && i_retrain_start;
  assign sub_take = idle_ready && !i_start && !resume_take && !i_retrain_start && i_sub_req
                 && !sub_done_r;
  assign begin_retrain = retrain_take || (resume_take && retrain_r);
  assign abort_in = (i_abort || i_switch_abort) && state_r != ST_IDLE && state_r != ST_RELEASE;
  assign stray = i_stray_read && trn_req_r && i_trn_gnt;
  assign mrr_beat = own_beat[mrr_lane_r];
  assign stop_now = in_exit_r ? exit_fail_r : halt_r;
  assign entry_now = (in_exit_r || vset_r) ? search_entry_r : pc_r;
  assign search_stop = state_r == ST_SEARCH && (halt_r || stray);
  assign write_step = step_r.kind == STEP_WR_EYE;

  // Passed-step bit of the running search kind
  always_comb begin
    for (int dep = 0; dep < DEP_W; dep++) begin
      step_dep[dep] = step_r.kind == 4'(unsigned'(int'(STEP_CA_TRAIN) + dep));
    end
  end

  // MRR BEATS OWED
  // The DRAM answers an MRR on both lanes of every addressed channel, each
  // lane at its own latency. Every such beat is counted per lane, so the
  // capture of a frame skips the beats still owed to earlier frames on its
  // lane. Owed beats expire with the timeout of the last MRR frame.
  logic       [NUM_LANES-1:0][OWED_W-1:0] owed_r;
  logic       [NUM_LANES-1:0][OWED_W-1:0] owed_nxt;
  logic       [NUM_LANES-1:0][OWED_W-1:0] owed_left;  // after this cycle's beats
  logic       [  COUNT_W-1:0]             owed_timer_r;
  logic       [  COUNT_W-1:0]             owed_timer_nxt;
  logic       [   OWED_W-1:0]             skip_r;  // owed beats ahead of the awaited one
  logic       [   OWED_W-1:0]             skip_nxt;
  lane_mask_t                             own_beat;
  lane_mask_t                             mrr_lanes;
  logic                                   mrr_issue;
  logic                                   owed_full;

  always_comb begin
    owed_full = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      mrr_lanes[lane] = chans_r[lane/2];
      own_beat[lane]  = i_rd_valid[lane] && !i_rd_capture[lane] && owed_r[lane] != '0;
      owed_left[lane] = owed_r[lane] - OWED_W'(own_beat[lane]);
      if (mrr_lanes[lane] && owed_r[lane] == OWED_MAX) begin
        owed_full = 1'b1;
      end
    end
  end

  always_comb begin
    owed_timer_nxt = owed_timer_r;
    owed_nxt       = owed_left;
    if (mrr_issue) begin
      owed_timer_nxt = i_cfg.rd_timeout;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        owed_nxt[lane] = owed_left[lane] + OWED_W'(mrr_lanes[lane]);
      end
    end else if (owed_timer_r != '0) begin
      owed_timer_nxt = owed_timer_r - 1'b1;
    end else begin
      owed_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r       <= '0;
      owed_timer_r <= '0;
      skip_r       <= '0;
    end else begin
      owed_r       <= owed_nxt;
      owed_timer_r <= owed_timer_nxt;
      skip_r       <= skip_nxt;
    end
  end

  // SEQUENCER
  always_comb begin
    state_nxt         = state_r;
    sub_mode_nxt      = sub_mode_r;
    remeasure_nxt     = remeasure_r;
    retrain_nxt       = retrain_r;
    presave_nxt       = presave_r;
    in_exit_nxt       = in_exit_r;
    vset_nxt          = vset_r;
    refetch_nxt       = refetch_r;
    pc_nxt            = pc_r;
    search_entry_nxt  = search_entry_r;
    search_exit_nxt   = search_exit_r;
    search_ranks_nxt  = search_ranks_r;
    rank_nxt          = rank_r;
    ranks_left_nxt    = ranks_left_r;
    chans_nxt         = chans_r;
    mrr_lane_nxt      = mrr_lane_r;
    captured_nxt      = captured_r;
    skip_nxt          = skip_r;
    wait_cnt_nxt      = wait_cnt_r;
    timer_nxt         = timer_r;
    drain_min_nxt     = drain_min_r;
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
    vref_done_nxt     = 1'b0;
    mrr_valid_nxt     = 1'b0;
    issue_cmd         = 1'b0;
    mrr_issue         = 1'b0;

    entry_end         = 1'b0;
    leave             = 1'b0;
    fsm_err           = 1'b0;
    fsm_cause         = CAUSE_NONE;
    fsm_pin           = '0;

    case (state_r)

      ST_IDLE: begin
        if (start_take || resume_take || retrain_take || sub_take) begin
          state_nxt     = ST_REQ;
          in_exit_nxt   = 1'b0;
          vset_nxt      = 1'b0;
          refetch_nxt   = 1'b0;
          halt_nxt      = 1'b0;
          exit_fail_nxt = 1'b0;
          sub_mode_nxt  = sub_take;
          remeasure_nxt = sub_take && i_sub_remeasure;
        end
        if (start_take) begin
          retrain_nxt    = 1'b0;
          pc_nxt         = i_cfg.start_idx;
          resume_idx_nxt = i_cfg.start_idx;
          passed_nxt     = '0;
        end else if (retrain_take) begin
          retrain_nxt    = 1'b1;
          pc_nxt         = i_cfg.retrain_idx;
          resume_idx_nxt = i_cfg.retrain_idx;
          passed_nxt     = '0;
        end else if (resume_take || sub_take) begin
          pc_nxt = sub_take ? i_sub_idx : resume_idx_r;
        end
        // A retrain saves the live set point first, so its stop can reload it.
        if (begin_retrain) begin
          passed_nxt  = '0;
          presave_nxt = i_fsp_live_valid;
          state_nxt   = i_fsp_live_valid ? ST_SAVE : ST_REQ;
        end
        if (start_take || resume_take || retrain_take) begin
          aborted_nxt   = 1'b0;
          err_cause_nxt = CAUSE_NONE;
          err_entry_nxt = '0;
          err_pin_nxt   = '0;
        end
      end

      ST_SAVE: begin
        if (i_save_done) begin
          if (!presave_r) begin
            entry_end = 1'b1;
          end else if (halt_r) begin
            state_nxt = ST_RELEASE;
          end else begin
            state_nxt = ST_REQ;
          end
          presave_nxt = 1'b0;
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

      // The search entry comes back after a Vref-set run, and its step goes on.
      ST_LOAD: begin
        if (refetch_r) begin
          refetch_nxt   = 1'b0;
          rank_nxt      = step_r.rank;
          chans_nxt     = chans_of(step_r.lane_mask);
          vref_done_nxt = 1'b1;
          state_nxt     = ST_SEARCH;
        end else begin
          state_nxt = ST_DECODE;
        end
      end

      ST_DECODE: begin
        if (halt_r && !in_exit_r) begin
          leave = 1'b1;
        end else begin
          case (step_kind_e'(i_entry.kind))

            STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE, STEP_WR_EYE: begin
              if (in_exit_r || vset_r || (sub_mode_r && !(remeasure_r && i_entry.kind == STEP_RD_EYE))
                  || i_entry.lane_mask == '0) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                leave     = 1'b1;
              end else if (!sub_mode_r && !entry_dep_met) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_DEP_UNMET;
                leave     = 1'b1;
              end else if (entry_ranks == '0) begin
                search_entry_nxt = pc_r;
                search_exit_nxt  = i_entry.exit_idx;
                if (sub_mode_r) begin
                  entry_end = 1'b1;
                end else begin
                  step_nxt.kind = i_entry.kind;
                  in_exit_nxt   = 1'b1;
                  pc_nxt        = i_entry.exit_idx;
                  state_nxt     = ST_FETCH;
                end
              end else begin
                search_entry_nxt   = pc_r;
                search_exit_nxt    = i_entry.exit_idx;
                search_ranks_nxt   = entry_ranks & (entry_ranks - 1'b1);
                rank_nxt           = lowest_rank(entry_ranks);
                chans_nxt          = entry_chans;
                step_nxt.remeasure = sub_mode_r;
                step_nxt.entry     = pc_r;
                step_nxt.profile   = i_entry.profile;
                step_nxt.bursts    = i_entry.bursts;
                step_nxt.pattern   = i_entry.pattern;
                step_nxt.lane_mask = i_entry.lane_mask;
                step_nxt.rank      = lowest_rank(entry_ranks);
                step_nxt.kind      = i_entry.kind;
                step_start_nxt     = 1'b1;
                search_active_nxt  = 1'b1;
                state_nxt          = ST_SEARCH;
              end
            end

            STEP_END: begin
              if (vset_r) begin
                vset_nxt    = 1'b0;
                refetch_nxt = 1'b1;
                pc_nxt      = search_entry_r;
                state_nxt   = ST_FETCH;
              end else if (!in_exit_r || halt_r) begin
                state_nxt = ST_RELEASE;
              end else if (search_entry_r == LAST_ENTRY) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                leave     = 1'b1;
              end else begin
                in_exit_nxt = 1'b0;
                passed_nxt  = passed_r | step_dep;
                if (!retrain_r) begin
                  resume_idx_nxt = search_entry_r + 1'b1;
                end
                pc_nxt    = search_entry_r + 1'b1;
                state_nxt = ST_FETCH;
              end
            end

            STEP_CMD, STEP_MRR: begin
              // A Vref-set run addresses the rank of its write-eye step only.
              rank_nxt       = vset_r ? step_r.rank : lowest_rank(entry_ranks);
              ranks_left_nxt = vset_r ? '0 : entry_ranks & (entry_ranks - 1'b1);
              chans_nxt      = entry_chans;
              mrr_lane_nxt   = entry_first_lane;
              if (entry_op_bad) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                leave     = 1'b1;
              end else if ((entry_ranks == '0 && !vset_r) || entry_chans == '0) begin
                entry_end = 1'b1;
              end else begin
                state_nxt = ST_PREP;
              end
            end

            STEP_WAIT: begin
              wait_cnt_nxt = i_entry.wait_cyc;
              state_nxt    = ST_WAIT;
            end

            STEP_SAVE: begin
              if (in_exit_r || vset_r || sub_mode_r) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                leave     = 1'b1;
              end else begin
                state_nxt = ST_SAVE;
              end
            end

            default: begin
              fsm_err   = 1'b1;
              fsm_cause = CAUSE_ILLEGAL;
              leave     = 1'b1;
            end

          endcase
        end
      end

      ST_PREP: begin
        state_nxt = ST_FRAME;
      end

      ST_FRAME: begin
        if (halt_r && !in_exit_r) begin
          leave = 1'b1;
        end else if (i_trn_gnt && !(i_entry.kind == STEP_MRR && owed_full)) begin
          issue_cmd    = 1'b1;
          mrr_issue    = i_entry.kind == STEP_MRR;
          wait_cnt_nxt = i_entry.wait_cyc;
          timer_nxt    = i_cfg.rd_timeout;
          captured_nxt = i_entry.kind != STEP_MRR;
          skip_nxt     = owed_left[mrr_lane_r];
          state_nxt    = ST_GAP;
        end
      end

      ST_GAP: begin
        if (wait_cnt_r != '0) begin
          wait_cnt_nxt = wait_cnt_r - 1'b1;
        end
        if (!captured_r) begin
          if (mrr_beat && skip_r == '0) begin
            mrr_valid_nxt = 1'b1;
            captured_nxt  = 1'b1;
          end else if (timer_r == '0) begin
            fsm_err      = 1'b1;
            fsm_cause    = CAUSE_MRR_TIMEOUT;
            captured_nxt = 1'b1;
          end else begin
            timer_nxt = timer_r - 1'b1;
            if (mrr_beat) begin
              skip_nxt = skip_r - 1'b1;
            end
          end
        end else if (wait_cnt_r == '0) begin
          if (ranks_left_r != '0 && !stop_now) begin
            rank_nxt       = lowest_rank(ranks_left_r);
            ranks_left_nxt = ranks_left_r & (ranks_left_r - 1'b1);
            state_nxt      = ST_FRAME;
          end else begin
            entry_end = 1'b1;
          end
        end
      end

      ST_WAIT: begin
        if (wait_cnt_r != '0) begin
          wait_cnt_nxt = wait_cnt_r - 1'b1;
        end else begin
          entry_end = 1'b1;
        end
      end

      ST_SEARCH: begin
        if (halt_r || stray || i_point_timeout) begin
          fsm_err        = !halt_r;
          fsm_cause      = stray ? CAUSE_STRAY_READ : CAUSE_RD_TIMEOUT;
          step_abort_nxt = 1'b1;
          state_nxt      = ST_DRAIN;
        end else if (i_point_idle && i_vref_set_req && !vref_done_r && write_step) begin
          vset_nxt  = 1'b1;
          pc_nxt    = i_cfg.profile[step_r.profile].vref_set_idx;
          state_nxt = ST_FETCH;
        end else if (i_point_idle && i_step_done && i_step_ok && search_ranks_r != '0) begin
          rank_nxt         = lowest_rank(search_ranks_r);
          search_ranks_nxt = search_ranks_r & (search_ranks_r - 1'b1);
          step_nxt.rank    = lowest_rank(search_ranks_r);
          step_start_nxt   = 1'b1;
        end else if (i_point_idle && i_step_done) begin
          fsm_err   = !i_step_ok;
          fsm_cause = i_step_cause;
          fsm_pin   = (i_step_cause == CAUSE_NO_WINDOW) ? i_step_pin : '0;
          state_nxt = ST_DRAIN;
        end
      end

      // Write data and raw requests already scheduled still leave, then
      // every read issued must be back or timed out.
      ST_DRAIN: begin
        if (drain_min_r != '0) begin
          drain_min_nxt = drain_min_r - 1'b1;
        end
        if (i_line_busy) begin
          timer_nxt = i_cfg.rd_timeout;
        end else if (timer_r != '0) begin
          timer_nxt = timer_r - 1'b1;
        end
        if (!i_line_busy && ((drain_min_r == '0 && i_rd_pending == '0) || timer_r == '0)) begin
          search_active_nxt = 1'b0;
          if (step_r.remeasure) begin
            entry_end = 1'b1;
          end else if (halt_r) begin
            state_nxt = ST_RELOAD;
          end else begin
            in_exit_nxt = 1'b1;
            pc_nxt      = search_exit_r;
            state_nxt   = ST_FETCH;
          end
        end
      end

      ST_RELOAD: begin
        if (i_reload_done) begin
          in_exit_nxt = 1'b1;
          pc_nxt      = search_exit_r;
          state_nxt   = ST_FETCH;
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

    // NEXT ENTRY
    if (entry_end) begin
      if (stop_now) begin
        leave = 1'b1;
      end else if (pc_r == LAST_ENTRY) begin
        fsm_err   = 1'b1;
        fsm_cause = CAUSE_ILLEGAL;
        leave     = 1'b1;
      end else begin
        pc_nxt    = pc_r + 1'b1;
        state_nxt = ST_FETCH;
      end
    end

    // A stop inside a Vref-set run ends its write-eye step, whose drain and
    // exit sub-sequence still run. Any other stop releases the bus.
    if (leave) begin
      if (vset_r) begin
        vset_nxt       = 1'b0;
        step_abort_nxt = 1'b1;
        state_nxt      = ST_DRAIN;
      end else begin
        state_nxt = ST_RELEASE;
      end
    end

    if (state_nxt == ST_DRAIN && state_r != ST_DRAIN) begin
      timer_nxt     = i_cfg.rd_timeout;
      drain_min_nxt = DRAIN_MIN;
    end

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
      remeasure_r     <= 1'b0;
      retrain_r       <= 1'b0;
      presave_r       <= 1'b0;
      in_exit_r       <= 1'b0;
      vset_r          <= 1'b0;
      refetch_r       <= 1'b0;
      pc_r            <= '0;
      search_entry_r  <= '0;
      search_exit_r   <= '0;
      search_ranks_r  <= '0;
      rank_r          <= '0;
      ranks_left_r    <= '0;
      chans_r         <= '0;
      mrr_lane_r      <= '0;
      captured_r      <= 1'b1;
      wait_cnt_r      <= '0;
      timer_r         <= '0;
      drain_min_r     <= '0;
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
      remeasure_r     <= remeasure_nxt;
      retrain_r       <= retrain_nxt;
      presave_r       <= presave_nxt;
      in_exit_r       <= in_exit_nxt;
      vset_r          <= vset_nxt;
      refetch_r       <= refetch_nxt;
      pc_r            <= pc_nxt;
      search_entry_r  <= search_entry_nxt;
      search_exit_r   <= search_exit_nxt;
      search_ranks_r  <= search_ranks_nxt;
      rank_r          <= rank_nxt;
      ranks_left_r    <= ranks_left_nxt;
      chans_r         <= chans_nxt;
      mrr_lane_r      <= mrr_lane_nxt;
      captured_r      <= captured_nxt;
      wait_cnt_r      <= wait_cnt_nxt;
      timer_r         <= timer_nxt;
      drain_min_r     <= drain_min_nxt;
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

  // PULSES AND HANDSHAKE LEVELS
  logic        save_req_r;
  logic        reload_req_r;
  logic        mrr_valid_r;
  logic  [7:0] mrr_data_r;
  logic  [1:0] mrr_dst_r;
  lane_t       mrr_from_lane_r;
  rank_t       mrr_from_rank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r          <= 1'b0;
      error_r         <= 1'b0;
      sub_done_r      <= 1'b0;
      step_start_r    <= 1'b0;
      step_abort_r    <= 1'b0;
      vref_done_r     <= 1'b0;
      save_req_r      <= 1'b0;
      reload_req_r    <= 1'b0;
      mrr_valid_r     <= 1'b0;
      mrr_data_r      <= '0;
      mrr_dst_r       <= '0;
      mrr_from_lane_r <= '0;
      mrr_from_rank_r <= '0;
    end else begin
      done_r       <= done_nxt;
      error_r      <= error_nxt;
      sub_done_r   <= sub_done_nxt;
      step_start_r <= step_start_nxt;
      step_abort_r <= step_abort_nxt;
      vref_done_r  <= vref_done_nxt;
      save_req_r   <= state_nxt == ST_SAVE;
      reload_req_r <= state_nxt == ST_RELOAD;
      mrr_valid_r  <= mrr_valid_nxt;
      if (mrr_valid_nxt) begin
        mrr_data_r      <= i_rd_ui0[mrr_lane_r];
        mrr_dst_r       <= i_entry.mrr_dst;
        mrr_from_lane_r <= mrr_lane_r;
        mrr_from_rank_r <= rank_r;
      end
    end
  end

  // OUTPUTS
  assign o_done = done_r;
  assign o_error = error_r;
  assign o_sub_done = sub_done_r;
  assign o_active = state_r != ST_IDLE;
  assign o_fetch = state_r == ST_FETCH;
  assign o_load = state_r == ST_LOAD;
  assign o_pc = pc_r;
  assign o_trn_req = trn_req_r;
  assign o_issue_cmd = issue_cmd;
  assign o_rank = rank_r;
  assign o_chans = chans_r;
  assign o_step = step_r;
  assign o_step_start = step_start_r;
  assign o_step_abort = step_abort_r;
  assign o_search_active = search_active_r;
  assign o_point_enable = state_r == ST_SEARCH && !halt_r;
  assign o_point_stop = search_stop;
  assign o_vref_set_done = vref_done_r;
  assign o_save_req = save_req_r;
  assign o_reload_req = reload_req_r;
  assign o_mrr_valid = mrr_valid_r;
  assign o_mrr_data = mrr_data_r;
  assign o_mrr_dst = mrr_dst_r;
  assign o_mrr_lane = mrr_from_lane_r;
  assign o_mrr_rank = mrr_from_rank_r;
  assign o_mrr_owed = owed_r != '0;
  assign o_passed = passed_r;
  assign o_err_cause = err_cause_r;
  assign o_err_entry = err_entry_r;
  assign o_err_pin = err_pin_r;
  assign o_aborted = aborted_r;
  assign o_pulse_busy    = done_r || error_r || sub_done_r || step_start_r || step_abort_r
                        || vref_done_r || mrr_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic trn_req_q;
  logic bus_held_q;
  logic mrr_wait_q;
  logic [STATE_W-1:0] state_q;
  logic frame_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trn_req_q  <= 1'b0;
      bus_held_q <= 1'b0;
      mrr_wait_q <= 1'b0;
      state_q    <= ST_IDLE;
    end else begin
      trn_req_q  <= trn_req_r;
      bus_held_q <= trn_req_r && i_trn_gnt;
      mrr_wait_q <= state_r == ST_GAP && !captured_r;
      state_q    <= state_r;
    end
  end

  assign frame_due = state_r inside {ST_FETCH, ST_LOAD, ST_DECODE, ST_PREP, ST_FRAME, ST_GAP,
                                     ST_WAIT, ST_SEARCH, ST_DRAIN, ST_RELOAD};

  thn_seq_ctrl_req_held_while_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_due |-> trn_req_r);

  thn_seq_ctrl_req_falls_on_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (trn_req_q && !trn_req_r) |-> state_q inside {ST_REQ, ST_RELEASE});

  thn_seq_ctrl_req_held_until_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trn_req_r && !i_trn_gnt |=> trn_req_r);

  thn_seq_ctrl_gnt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bus_held_q && trn_req_r) |-> i_trn_gnt);

  thn_seq_ctrl_sub_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sub_req && sub_mode_r && state_r != ST_IDLE) |=> i_sub_req);

  thn_seq_ctrl_mrr_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mrr_valid |-> mrr_wait_q);

  logic owed_overflow;

  always_comb begin
    owed_overflow = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (mrr_issue && mrr_lanes[lane] && owed_left[lane] == OWED_MAX) begin
        owed_overflow = 1'b1;
      end
    end
  end

  thn_seq_ctrl_owed_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_overflow);

  thn_seq_ctrl_awaited_beat_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_GAP && !captured_r) |-> skip_r < owed_r[mrr_lane_r]);

  thn_seq_ctrl_capture_own_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mrr_valid_nxt |-> own_beat[mrr_lane_r] && skip_r == '0);

  thn_seq_ctrl_save_done_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_save_done |-> save_req_r);

  thn_seq_ctrl_reload_done_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reload_done |-> reload_req_r);

  thn_seq_ctrl_save_without_bus_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) presave_r |-> !trn_req_r);

  thn_seq_ctrl_vset_in_write_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vset_r |-> step_r.kind == STEP_WR_EYE && search_active_r);
`endif

endmodule
