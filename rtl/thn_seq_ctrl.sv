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
    output tbl_idx_t   o_fetch_idx,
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
    output logic     o_mrr_issue,
    output lane_t    o_mrr_lane,
    output tbl_idx_t o_entry_now,
    input  logic     i_mrr_full,
    input  logic     i_mrr_idle,
    input  logic     i_mrr_timeout,

    // Stop reasons
    output logic       o_begin,
    output logic       o_clear,
    output logic       o_err,
    output logic [3:0] o_cause,
    output pin_t       o_pin,
    output logic       o_abort,
    output logic       o_in_exit,
    output logic       o_sub_mode,
    input  logic       i_halt,
    input  logic       i_exit_fail,
    input  logic       i_aborted,

    // Status
    output logic [DEP_W-1:0] o_passed,
    output logic             o_pulse_busy,
    output logic             o_parked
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
  localparam logic [STATE_W-1:0] ST_GAP = 4'd8;  // wait after the last frame, next entry fetched
  localparam logic [STATE_W-1:0] ST_WAIT = 4'd9;
  localparam logic [STATE_W-1:0] ST_SEARCH = 4'd10;
  localparam logic [STATE_W-1:0] ST_DRAIN = 4'd11;
  localparam logic [STATE_W-1:0] ST_RELOAD = 4'd12;
  localparam logic [STATE_W-1:0] ST_RELEASE = 4'd13;

  localparam int COUNT_W = 16;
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
  logic     [     COUNT_W-1:0] wait_cnt_r;  // frame spacing
  logic     [             1:0] prefetch_r;  // next entry fetched, then loaded
  logic                        preloaded_r;  // entry loaded ahead, its deposit count is ready
  logic     [     COUNT_W-1:0] timer_r;  // WAIT entry and drain limit
  logic     [             1:0] drain_min_r;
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
  logic     [     COUNT_W-1:0] wait_cnt_nxt;
  logic     [             1:0] prefetch_nxt;
  logic                        preloaded_nxt;
  logic     [     COUNT_W-1:0] timer_nxt;
  logic     [             1:0] drain_min_nxt;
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
  logic                        decode_hold;
  logic                        stop_now;
  tbl_idx_t                    entry_now;
  logic                        search_stop;
  logic                        write_step;
  logic     [       DEP_W-1:0] step_dep;

  assign idle_ready = state_r == ST_IDLE && !i_switch_abort && !i_lp_active;
  assign start_take = idle_ready && i_start;
  assign resume_take = idle_ready && !i_start && i_resume && i_aborted;
  assign retrain_take = idle_ready && !i_start && !resume_take && i_retrain_start;
  assign sub_take = idle_ready && !i_start && !resume_take && !i_retrain_start && i_sub_req
                 && !sub_done_r;
  assign begin_retrain = retrain_take || (resume_take && retrain_r);
  assign abort_in = (i_abort || i_switch_abort) && state_r != ST_IDLE && state_r != ST_RELEASE;
  assign stray = i_stray_read && trn_req_r && i_trn_gnt;
  assign stop_now = in_exit_r ? i_exit_fail : i_halt;
  assign entry_now = (in_exit_r || vset_r) ? search_entry_r : pc_r;
  assign search_stop = state_r == ST_SEARCH && (i_halt || stray);
  assign write_step = step_r.kind == STEP_WR_EYE;

  // Passed-step bit of the running search kind
  always_comb begin
    for (int dep = 0; dep < DEP_W; dep++) begin
      step_dep[dep] = step_r.kind == 4'(unsigned'(int'(STEP_CA_TRAIN) + dep));
    end
  end

  // Frames and MRR values of the entries before are complete before the bus
  // carries anything else.
  always_comb begin
    if (i_entry.kind == STEP_CMD || i_entry.kind == STEP_MRR) begin
      decode_hold = 1'b0;
    end else if (i_entry.kind == STEP_WAIT) begin
      decode_hold = wait_cnt_r != '0;
    end else begin
      decode_hold = wait_cnt_r != '0 || !i_mrr_idle;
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
    wait_cnt_nxt      = (wait_cnt_r != '0) ? wait_cnt_r - 1'b1 : wait_cnt_r;
    timer_nxt         = timer_r;
    prefetch_nxt      = prefetch_r;
    preloaded_nxt     = preloaded_r;
    drain_min_nxt     = drain_min_r;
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
    issue_cmd         = 1'b0;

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
      end

      ST_SAVE: begin
        if (i_save_done) begin
          if (!presave_r) begin
            entry_end = 1'b1;
          end else if (i_halt) begin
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
        if (i_halt || abort_in) begin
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
          preloaded_nxt = 1'b0;
          state_nxt     = ST_DECODE;
        end
      end

      ST_DECODE: begin
        if (i_halt && !in_exit_r) begin
          leave = 1'b1;
        end else if (!decode_hold) begin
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
              end else if (!in_exit_r || i_halt) begin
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
                state_nxt = preloaded_r ? ST_FRAME : ST_PREP;
              end
            end

            STEP_WAIT: begin
              timer_nxt = i_entry.wait_cyc;
              state_nxt = ST_WAIT;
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

      // An abort or MRR timeout seen here stops the entry before its next
      // frame, because the next rank's frame can be due in the same cycle.
      ST_FRAME: begin
        if (((i_halt || abort_in) && !in_exit_r) || i_exit_fail || i_mrr_timeout) begin
          leave = 1'b1;
        end else if (i_trn_gnt && wait_cnt_r == '0
                     && !(i_entry.kind == STEP_MRR && i_mrr_full)) begin
          issue_cmd    = 1'b1;
          wait_cnt_nxt = i_entry.wait_cyc;
          if (ranks_left_r != '0) begin
            rank_nxt       = lowest_rank(ranks_left_r);
            ranks_left_nxt = ranks_left_r & (ranks_left_r - 1'b1);
          end else begin
            prefetch_nxt = 2'd0;
            state_nxt    = ST_GAP;
          end
        end
      end

      // The entry ends once its wait has run, as if nothing overlapped, and
      // the next entry is fetched meanwhile.
      ST_GAP: begin
        if (prefetch_r != 2'd2) begin
          prefetch_nxt = prefetch_r + 1'b1;
        end else if (wait_cnt_r == '0) begin
          entry_end = 1'b1;
        end
      end

      ST_WAIT: begin
        if (timer_r != '0) begin
          timer_nxt = timer_r - 1'b1;
        end else begin
          entry_end = 1'b1;
        end
      end

      ST_SEARCH: begin
        if (i_halt || stray || i_point_timeout) begin
          fsm_err        = !i_halt;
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
          end else if (i_halt) begin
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

      // The bus is kept until every MRR value is in or late.
      ST_RELEASE: begin
        if (i_mrr_idle) begin
          trn_req_nxt = 1'b0;
        end
        if (!trn_req_r && !i_trn_gnt) begin
          state_nxt    = ST_IDLE;
          done_nxt     = !i_halt && !sub_mode_r;
          error_nxt    = i_halt;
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
        pc_nxt        = pc_r + 1'b1;
        preloaded_nxt = state_r == ST_GAP;
        state_nxt     = (state_r == ST_GAP) ? ST_DECODE : ST_FETCH;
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
      wait_cnt_r      <= '0;
      prefetch_r      <= '0;
      preloaded_r     <= 1'b0;
      timer_r         <= '0;
      drain_min_r     <= '0;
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
      wait_cnt_r      <= wait_cnt_nxt;
      prefetch_r      <= prefetch_nxt;
      preloaded_r     <= preloaded_nxt;
      timer_r         <= timer_nxt;
      drain_min_r     <= drain_min_nxt;
      resume_idx_r    <= resume_idx_nxt;
      passed_r        <= passed_nxt;
      trn_req_r       <= trn_req_nxt;
      step_r          <= step_nxt;
      search_active_r <= search_active_nxt;
    end
  end

  // PULSES AND HANDSHAKE LEVELS
  logic save_req_r;
  logic reload_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r       <= 1'b0;
      error_r      <= 1'b0;
      sub_done_r   <= 1'b0;
      step_start_r <= 1'b0;
      step_abort_r <= 1'b0;
      vref_done_r  <= 1'b0;
      save_req_r   <= 1'b0;
      reload_req_r <= 1'b0;
    end else begin
      done_r       <= done_nxt;
      error_r      <= error_nxt;
      sub_done_r   <= sub_done_nxt;
      step_start_r <= step_start_nxt;
      step_abort_r <= step_abort_nxt;
      vref_done_r  <= vref_done_nxt;
      save_req_r   <= state_nxt == ST_SAVE;
      reload_req_r <= state_nxt == ST_RELOAD;
    end
  end

  // OUTPUTS
  assign o_done = done_r;
  assign o_error = error_r;
  assign o_sub_done = sub_done_r;
  assign o_active = state_r != ST_IDLE;
  assign o_fetch = state_r == ST_FETCH || (state_r == ST_GAP && prefetch_r == 2'd0);
  assign o_load = state_r == ST_LOAD || (state_r == ST_GAP && prefetch_r == 2'd1);
  assign o_fetch_idx = (state_r == ST_GAP) ? pc_r + 1'b1 : pc_r;
  assign o_pc = pc_r;
  assign o_trn_req = trn_req_r;
  assign o_issue_cmd = issue_cmd;
  assign o_rank = rank_r;
  assign o_chans = chans_r;
  assign o_step = step_r;
  assign o_step_start = step_start_r;
  assign o_step_abort = step_abort_r;
  assign o_search_active = search_active_r;
  assign o_point_enable = state_r == ST_SEARCH && !i_halt;
  assign o_point_stop = search_stop;
  assign o_vref_set_done = vref_done_r;
  assign o_save_req = save_req_r;
  assign o_reload_req = reload_req_r;
  assign o_mrr_issue = issue_cmd && i_entry.kind == STEP_MRR;
  assign o_mrr_lane = mrr_lane_r;
  assign o_entry_now = entry_now;
  assign o_passed = passed_r;
  assign o_begin = start_take || resume_take || retrain_take || sub_take;
  assign o_clear = start_take || resume_take || retrain_take;
  assign o_err = fsm_err;
  assign o_cause = fsm_cause;
  assign o_pin = fsm_pin;
  assign o_abort = abort_in;
  assign o_in_exit = in_exit_r;
  assign o_sub_mode = sub_mode_r;
  assign o_parked = (state_r == ST_REQ && trn_req_r && !i_trn_gnt)
                 || (state_r == ST_RELEASE && !trn_req_r && i_trn_gnt);
  assign o_pulse_busy    = done_r || error_r || sub_done_r || step_start_r || step_abort_r
                        || vref_done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic trn_req_q;
  logic bus_held_q;
  logic [STATE_W-1:0] state_q;
  logic frame_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trn_req_q  <= 1'b0;
      bus_held_q <= 1'b0;
      state_q    <= ST_IDLE;
    end else begin
      trn_req_q  <= trn_req_r;
      bus_held_q <= trn_req_r && i_trn_gnt;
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

  thn_seq_ctrl_deposit_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_DECODE && preloaded_r) |-> $past(
      state_r
  ) inside {ST_GAP, ST_DECODE});

  thn_seq_ctrl_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_cmd |-> wait_cnt_r == '0);

  thn_seq_ctrl_mrr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mrr_issue |-> !i_mrr_full);

  thn_seq_ctrl_search_without_mrr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_start_nxt |-> i_mrr_idle);

  thn_seq_ctrl_release_after_mrr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (trn_req_r && !trn_req_nxt && state_r == ST_RELEASE) |-> i_mrr_idle);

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
