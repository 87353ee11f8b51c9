// Table walk of the sequencer: entry decode, operand deposit, frames, search steps and drains.
module thn_seq_walk
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter int COUNT_W   = 16
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Run control
    input  seq_state_e             i_state,
    output seq_state_e             o_state_nxt,
    input  logic                   i_begin,
    input  tbl_idx_t               i_begin_idx,
    input  logic       [DEP_W-1:0] i_passed,
    output logic                   o_exit_end,      // exit sub-sequence of a passed step ended
    output tbl_idx_t               o_search_entry,
    input  logic                   i_sub_mode,
    input  logic                   i_remeasure,
    input  logic                   i_nudge_walk,    // the nudge debt walk is in progress
    input  logic                   i_presave,
    input  logic                   i_abort,
    input  logic                   i_halt,
    input  logic                   i_exit_fail,

    // Table fetch
    output logic       o_fetch,
    output logic       o_load,
    output logic       o_load_next,
    output logic       o_shift,
    output tbl_idx_t   o_fetch_idx,
    output tbl_idx_t   o_pc,
    input  tbl_entry_t i_entry,
    input  tbl_entry_t i_next,

    // Command bus
    input  logic                     i_trn_req,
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
    input logic i_save_done,
    input logic i_reload_done,

    // Mode-register reads
    output logic     o_mrr_issue,
    output lane_t    o_mrr_lane,
    output tbl_idx_t o_entry_now,
    input  logic     i_mrr_full,
    input  logic     i_mrr_idle,
    input  logic     i_mrr_timeout,

    // Wait timer on the ungated clock
    input  logic [COUNT_W-1:0] i_timer,
    output logic               o_timer_load,
    output logic [COUNT_W-1:0] o_timer_value,
    input  logic               i_point_wait,
    output logic               o_wait,

    // Stop reasons
    output logic       o_err,
    output logic [3:0] o_cause,
    output pin_t       o_pin,
    output logic       o_in_exit
);

  localparam logic [1:0] DRAIN_MIN = 2'd2;
  localparam tbl_idx_t LAST_ENTRY = tbl_idx_t'(TBL_DEPTH - 1);
  localparam logic [MAX_RANKS-1:0] RANKS_BUILT = MAX_RANKS'((1 << NUM_RANKS) - 1);

  // ENTRY DECODE
  logic  [NUM_CHANNELS-1:0] entry_chans;
  logic  [   MAX_RANKS-1:0] entry_ranks;
  lane_t                    entry_first_lane;
  logic                     entry_op_bad;
  logic                     entry_pattern_bad;
  logic                     entry_dep_met;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      entry_chans[channel] = i_entry.lane_mask[2*channel] || i_entry.lane_mask[2*channel+1];
    end
  end

  assign entry_ranks = i_entry.rank_mask & RANKS_BUILT;
  assign entry_first_lane = lowest_set(i_entry.lane_mask);
  assign entry_op_bad = i_entry.op_src > OP_TRIAL_WV_HI;
  assign entry_dep_met = (i_entry.dep_mask & ~i_passed) == '0;

  // CA training sends the address pattern whatever its field says. Any other
  // search step needs a data pattern, so the address and the unused codes
  // stop it before anything is issued.
  assign entry_pattern_bad = i_entry.kind != STEP_CA_TRAIN && i_entry.pattern >= PAT_ADDRESS;

  // Index of the lowest set bit, 0 when none is set
  function automatic lane_t lowest_set(input lane_mask_t bits);
    lowest_set = '0;
    for (int index = NUM_LANES - 1; index >= 0; index--) begin
      if (bits[index]) begin
        lowest_set = lane_t'(index);
      end
    end
  endfunction

  function automatic rank_t lowest_rank(input logic [MAX_RANKS-1:0] ranks);
    lowest_rank = rank_t'(lowest_set(lane_mask_t'(ranks)));
  endfunction

  function automatic logic [NUM_CHANNELS-1:0] chans_of(input lane_mask_t lanes);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      chans_of[channel] = lanes[2*channel] || lanes[2*channel+1];
    end
  endfunction

  // WALK REGISTERS
  logic                          in_exit_r;  // running the exit sub-sequence of a search entry
  logic                          step_ok_r;  // the last rank of the search step passed
  logic                          close_r;  // a stopped sub-sequence runs on to its END
  logic                          vset_r;  // running the Vref-set entries of a write-eye step
  logic                          refetch_r;  // fetching the search entry again after a Vref-set run
  tbl_idx_t                      pc_r;
  tbl_idx_t                      search_entry_r;
  tbl_idx_t                      search_exit_r;
  logic       [   MAX_RANKS-1:0] search_ranks_r;  // ranks of the search step still to run
  rank_t                         rank_r;
  logic       [   MAX_RANKS-1:0] ranks_left_r;
  logic       [NUM_CHANNELS-1:0] chans_r;
  lane_t                         mrr_lane_r;
  logic                          early_r;  // moved on to the staged entry, the wait before it runs
  logic       [     COUNT_W-1:0] timer_r;  // drain limit
  logic       [             1:0] drain_min_r;
  step_t                         step_r;
  logic                          search_active_r;

  seq_state_e                    state_nxt;
  logic                          in_exit_nxt;
  logic                          step_ok_nxt;
  logic                          close_nxt;
  logic                          vset_nxt;
  logic                          refetch_nxt;
  tbl_idx_t                      pc_nxt;
  tbl_idx_t                      search_entry_nxt;
  tbl_idx_t                      search_exit_nxt;
  logic       [   MAX_RANKS-1:0] search_ranks_nxt;
  rank_t                         rank_nxt;
  logic       [   MAX_RANKS-1:0] ranks_left_nxt;
  logic       [NUM_CHANNELS-1:0] chans_nxt;
  lane_t                         mrr_lane_nxt;
  logic                          early_nxt;
  logic       [     COUNT_W-1:0] timer_nxt;
  logic       [             1:0] drain_min_nxt;
  step_t                         step_nxt;
  logic                          search_active_nxt;

  // Pulses
  logic                          step_start_nxt;
  logic                          step_abort_nxt;
  logic                          vref_done_nxt;
  logic                          issue_cmd;
  logic                          step_start_r;
  logic                          step_abort_r;
  logic                          vref_done_r;

  // Entry completion and stops, resolved after the state case
  logic                          entry_end;  // the current entry is complete
  logic                          leave;  // the run stops at this entry
  logic                          exit_end;
  logic                          fsm_err;
  logic       [             3:0] fsm_cause;
  pin_t                          fsm_pin;

  logic                          prime;  // the next entry is staged and the one after fetched
  logic                          advance;  // the last frame moves on to the staged entry
  logic                          shift;
  logic                          stray;
  logic                          timer_load;
  logic       [     COUNT_W-1:0] timer_value;
  logic                          wait_done;
  logic                          decode_hold;
  logic                          walk_hold;
  logic                          stop_now;
  logic                          frame_stop;
  logic                          search_stop;
  logic                          write_step;
  logic                          close_now;
  logic                          run_on;
  logic                          exit_pass;

  // CMD AND MRR DECODE
  // A Vref-set run addresses the rank of its write-eye step only.
  rank_t                         cmd_rank;
  logic       [   MAX_RANKS-1:0] cmd_ranks_left;
  logic                          cmd_empty;

  assign cmd_rank = vset_r ? step_r.rank : lowest_rank(entry_ranks);
  assign cmd_ranks_left = vset_r ? '0 : entry_ranks & (entry_ranks - 1'b1);
  assign cmd_empty = (entry_ranks == '0 && !vset_r) || entry_chans == '0;

  // STAGED ENTRY
  // While a CMD or MRR entry runs, the entry after it is staged and the one
  // after that fetched. The last frame moves a staged CMD or MRR entry
  // without an operand straight into its place, decoded, so its first frame
  // leaves as soon as the wait ends, and the clock opens only for frames.
  logic  [   MAX_RANKS-1:0] next_ranks;
  logic  [NUM_CHANNELS-1:0] next_chans;
  rank_t                    next_rank;
  logic  [   MAX_RANKS-1:0] next_ranks_left;
  lane_t                    next_first_lane;
  logic                     next_ready;

  assign next_ranks = i_next.rank_mask & RANKS_BUILT;
  assign next_chans = chans_of(i_next.lane_mask);
  assign next_rank = vset_r ? step_r.rank : lowest_rank(next_ranks);
  assign next_ranks_left = vset_r ? '0 : next_ranks & (next_ranks - 1'b1);
  assign next_first_lane = lowest_set(i_next.lane_mask);
  assign next_ready = (i_next.kind == STEP_CMD || i_next.kind == STEP_MRR)
      && i_next.op_src == OP_NONE && (next_ranks != '0 || vset_r) && next_chans != '0
      && !stop_now && pc_r != LAST_ENTRY;

  // Frame spacing and WAIT entries are counted by the timer.
  assign wait_done = i_timer == '0;
  assign stray = i_stray_read && i_trn_req && i_trn_gnt;
  // An abort or a failed re-measure does not cut the re-measure sub-sequence
  // short. Its later entries run without their re-measures and its END
  // releases the bus, because they take the DRAM out of the read training
  // mode that its first entries set, and no exit sub-sequence follows.
  assign close_now = i_sub_mode && i_remeasure && !i_halt && !close_r && !i_mrr_timeout
                  && (i_abort || (i_state == SEQ_SEARCH && (stray || i_point_timeout
                  || (i_point_idle && i_step_done && !i_step_ok))));
  assign run_on = in_exit_r || close_r || close_now;
  assign stop_now = (in_exit_r || close_r) ? i_exit_fail : i_halt;
  assign frame_stop = ((i_halt || i_abort) && !run_on) || i_exit_fail || i_mrr_timeout;
  assign search_stop = i_state == SEQ_SEARCH && (i_halt || stray);
  assign write_step = step_r.kind == STEP_WR_EYE;
  // The exit of a step that passed records the pass at its END, also when an
  // abort came after the pass. An error in the exit itself ends it at once.
  assign exit_pass = in_exit_r && step_ok_r && !i_exit_fail;

  // The END of the re-measure sub-sequence keeps the bus until every debt and
  // hold of the nudge walk is in place.
  assign walk_hold = i_sub_mode && i_remeasure && i_entry.kind == STEP_END && i_nudge_walk;

  // Frames and MRR values of the entries before are complete before the bus
  // carries anything else.
  always_comb begin
    if (i_entry.kind == STEP_CMD || i_entry.kind == STEP_MRR) begin
      decode_hold = 1'b0;
    end else if (i_entry.kind == STEP_WAIT) begin
      decode_hold = !wait_done;
    end else begin
      decode_hold = !wait_done || !i_mrr_idle || walk_hold;
    end
  end

  // SEQUENCER
  always_comb begin
    state_nxt         = i_state;
    in_exit_nxt       = in_exit_r;
    step_ok_nxt       = step_ok_r;
    close_nxt         = close_r || close_now;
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
    early_nxt         = early_r && i_state == SEQ_FRAME;
    timer_load        = 1'b0;
    timer_value       = '0;
    timer_nxt         = timer_r;
    drain_min_nxt     = drain_min_r;
    step_nxt          = step_r;
    search_active_nxt = search_active_r;

    step_start_nxt    = 1'b0;
    step_abort_nxt    = 1'b0;
    vref_done_nxt     = 1'b0;
    issue_cmd         = 1'b0;
    prime             = 1'b0;
    advance           = 1'b0;
    shift             = 1'b0;

    entry_end         = 1'b0;
    leave             = 1'b0;
    exit_end          = 1'b0;
    fsm_err           = 1'b0;
    fsm_cause         = CAUSE_NONE;
    fsm_pin           = '0;

    case (i_state)

      SEQ_IDLE: begin
        if (i_begin) begin
          in_exit_nxt = 1'b0;
          step_ok_nxt = 1'b0;
          close_nxt   = 1'b0;
          vset_nxt    = 1'b0;
          refetch_nxt = 1'b0;
          pc_nxt      = i_begin_idx;
          timer_load  = 1'b1;
        end
      end

      // The save before a retrain is left to the run control.
      SEQ_SAVE: begin
        if (i_save_done && !i_presave) begin
          entry_end = 1'b1;
        end
      end

      SEQ_REQ, SEQ_RELEASE: begin
      end

      SEQ_FETCH: begin
        state_nxt = SEQ_LOAD;
      end

      // The search entry comes back after a Vref-set run, and its step goes on.
      SEQ_LOAD: begin
        if (refetch_r) begin
          refetch_nxt   = 1'b0;
          rank_nxt      = step_r.rank;
          chans_nxt     = chans_of(step_r.lane_mask);
          vref_done_nxt = 1'b1;
          state_nxt     = SEQ_SEARCH;
        end else begin
          state_nxt = SEQ_DECODE;
        end
      end

      SEQ_DECODE: begin
        if (i_halt && !run_on) begin
          leave = 1'b1;
        end else if (!decode_hold) begin
          case (step_kind_e'(i_entry.kind))

            STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE, STEP_WR_EYE: begin
              if (close_r && i_remeasure && i_entry.kind == STEP_RD_EYE) begin
                entry_end = 1'b1;
              end else if (in_exit_r || vset_r || (i_sub_mode && !(i_remeasure && i_entry.kind == STEP_RD_EYE))
                  || i_entry.lane_mask == '0 || entry_pattern_bad) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                leave     = 1'b1;
              end else if (!i_sub_mode && !entry_dep_met) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_DEP_UNMET;
                leave     = 1'b1;
              end else if (entry_ranks == '0) begin
                search_entry_nxt = pc_r;
                search_exit_nxt  = i_entry.exit_idx;
                if (i_sub_mode) begin
                  entry_end = 1'b1;
                end else begin
                  step_nxt.kind = i_entry.kind;
                  step_ok_nxt   = 1'b1;
                  in_exit_nxt   = 1'b1;
                  pc_nxt        = i_entry.exit_idx;
                  state_nxt     = SEQ_FETCH;
                end
              end else begin
                search_entry_nxt   = pc_r;
                search_exit_nxt    = i_entry.exit_idx;
                search_ranks_nxt   = entry_ranks & (entry_ranks - 1'b1);
                rank_nxt           = lowest_rank(entry_ranks);
                chans_nxt          = entry_chans;
                step_nxt.remeasure = i_sub_mode;
                step_nxt.entry     = pc_r;
                step_nxt.profile   = i_entry.profile;
                step_nxt.bursts    = i_entry.bursts;
                step_nxt.pattern   = i_entry.pattern;
                step_nxt.lane_mask = i_entry.lane_mask;
                step_nxt.rank      = lowest_rank(entry_ranks);
                step_nxt.kind      = i_entry.kind;
                step_start_nxt     = 1'b1;
                search_active_nxt  = 1'b1;
                step_ok_nxt        = 1'b0;
                state_nxt          = SEQ_SEARCH;
              end
            end

            STEP_END: begin
              if (vset_r) begin
                vset_nxt    = 1'b0;
                refetch_nxt = 1'b1;
                pc_nxt      = search_entry_r;
                state_nxt   = SEQ_FETCH;
              end else if (!exit_pass) begin
                state_nxt = SEQ_RELEASE;
              end else if (search_entry_r == LAST_ENTRY) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                leave     = 1'b1;
              end else begin
                in_exit_nxt = 1'b0;
                exit_end    = 1'b1;
                pc_nxt      = search_entry_r + 1'b1;
                state_nxt   = i_halt ? SEQ_RELEASE : SEQ_FETCH;
              end
            end

            STEP_CMD, STEP_MRR: begin
              rank_nxt       = cmd_rank;
              ranks_left_nxt = cmd_ranks_left;
              chans_nxt      = entry_chans;
              mrr_lane_nxt   = entry_first_lane;
              if (entry_op_bad) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                leave     = 1'b1;
              end else if (cmd_empty) begin
                entry_end = 1'b1;
              end else begin
                prime     = 1'b1;
                // The deposit count takes two edges after the entry changes.
                state_nxt = (i_entry.op_src == OP_NONE) ? SEQ_FRAME : SEQ_PREP;
              end
            end

            STEP_WAIT: begin
              timer_load  = 1'b1;
              timer_value = i_entry.wait_cyc;
              state_nxt   = SEQ_WAIT;
            end

            STEP_SAVE: begin
              if (in_exit_r || vset_r || i_sub_mode) begin
                fsm_err   = 1'b1;
                fsm_cause = CAUSE_ILLEGAL;
                leave     = 1'b1;
              end else begin
                state_nxt = SEQ_SAVE;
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

      SEQ_PREP: begin
        state_nxt = SEQ_FRAME;
      end

      // An abort or MRR timeout seen here stops the entry before its next
      // frame, because the next rank's frame can be due in the same cycle.
      // The wait after the frame before still runs to its end, because it
      // carries DRAM timing.
      SEQ_FRAME: begin
        if (frame_stop) begin
          leave = wait_done;
        end else if (i_trn_gnt && wait_done && !(i_entry.kind == STEP_MRR && i_mrr_full)) begin
          issue_cmd   = 1'b1;
          timer_load  = 1'b1;
          timer_value = i_entry.wait_cyc;
          early_nxt   = 1'b0;
          if (ranks_left_r != '0) begin
            rank_nxt       = lowest_rank(ranks_left_r);
            ranks_left_nxt = ranks_left_r & (ranks_left_r - 1'b1);
          end else if (next_ready) begin
            advance        = 1'b1;
            early_nxt      = 1'b1;
            pc_nxt         = pc_r + 1'b1;
            rank_nxt       = next_rank;
            ranks_left_nxt = next_ranks_left;
            chans_nxt      = next_chans;
            mrr_lane_nxt   = next_first_lane;
          end else begin
            state_nxt = SEQ_GAP;
          end
        end
      end

      // The entry ends once its wait has run, as if nothing overlapped, and
      // the staged entry takes its place.
      SEQ_GAP: begin
        if (wait_done) begin
          entry_end = 1'b1;
        end
      end

      SEQ_WAIT: begin
        if (wait_done) begin
          entry_end = 1'b1;
        end
      end

      SEQ_SEARCH: begin
        if (i_halt || stray || i_point_timeout) begin
          fsm_err        = !i_halt;
          fsm_cause      = stray ? CAUSE_STRAY_READ : CAUSE_RD_TIMEOUT;
          step_abort_nxt = 1'b1;
          state_nxt      = SEQ_DRAIN;
        end else if (i_point_idle && i_vref_set_req && !vref_done_r && write_step) begin
          vset_nxt  = 1'b1;
          pc_nxt    = i_cfg.profile[step_r.profile].vref_set_idx;
          state_nxt = SEQ_FETCH;
        end else if (i_point_idle && i_step_done && i_step_ok && search_ranks_r != '0) begin
          rank_nxt         = lowest_rank(search_ranks_r);
          search_ranks_nxt = search_ranks_r & (search_ranks_r - 1'b1);
          step_nxt.rank    = lowest_rank(search_ranks_r);
          step_start_nxt   = 1'b1;
        end else if (i_point_idle && i_step_done) begin
          fsm_err     = !i_step_ok;
          fsm_cause   = i_step_cause;
          fsm_pin     = (i_step_cause == CAUSE_NO_WINDOW) ? i_step_pin : '0;
          step_ok_nxt = i_step_ok;
          state_nxt   = SEQ_DRAIN;
        end
      end

      // Write data and raw requests already scheduled still leave, then
      // every read issued must be back or timed out.
      SEQ_DRAIN: begin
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
          end else if (i_halt && !step_ok_r) begin
            state_nxt = SEQ_RELOAD;
          end else begin
            in_exit_nxt = 1'b1;
            pc_nxt      = search_exit_r;
            state_nxt   = SEQ_FETCH;
          end
        end
      end

      SEQ_RELOAD: begin
        if (i_reload_done) begin
          in_exit_nxt = 1'b1;
          pc_nxt      = search_exit_r;
          state_nxt   = SEQ_FETCH;
        end
      end

      default: begin
        state_nxt = SEQ_RELEASE;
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
        shift     = i_state == SEQ_GAP;
        state_nxt = (i_state == SEQ_GAP) ? SEQ_DECODE : SEQ_FETCH;
      end
    end

    // A stop inside a Vref-set run ends its write-eye step, whose drain and
    // exit sub-sequence still run. Any other stop releases the bus.
    if (leave) begin
      if (vset_r) begin
        vset_nxt       = 1'b0;
        step_abort_nxt = 1'b1;
        state_nxt      = SEQ_DRAIN;
      end else begin
        state_nxt = SEQ_RELEASE;
      end
    end

    if (state_nxt == SEQ_DRAIN && i_state != SEQ_DRAIN) begin
      timer_nxt     = i_cfg.rd_timeout;
      drain_min_nxt = DRAIN_MIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_exit_r       <= 1'b0;
      step_ok_r       <= 1'b0;
      close_r         <= 1'b0;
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
      early_r         <= 1'b0;
      timer_r         <= '0;
      drain_min_r     <= '0;
      step_r          <= '0;
      search_active_r <= 1'b0;
      step_start_r    <= 1'b0;
      step_abort_r    <= 1'b0;
      vref_done_r     <= 1'b0;
    end else begin
      in_exit_r       <= in_exit_nxt;
      step_ok_r       <= step_ok_nxt;
      close_r         <= close_nxt;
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
      early_r         <= early_nxt;
      timer_r         <= timer_nxt;
      drain_min_r     <= drain_min_nxt;
      step_r          <= step_nxt;
      search_active_r <= search_active_nxt;
      step_start_r    <= step_start_nxt;
      step_abort_r    <= step_abort_nxt;
      vref_done_r     <= vref_done_nxt;
    end
  end

  // SLEEP
  // States that wait only for the timer, an MRR beat, the search unit or an
  // abort, each of which wakes the sequencer.
  logic search_event;

  assign search_event = i_halt || stray || i_point_timeout
                     || (i_point_idle && (i_step_done || (i_vref_set_req && !vref_done_r && write_step)));

  always_comb begin
    case (i_state)
      SEQ_GAP:    o_wait = !wait_done;
      SEQ_FRAME:  o_wait = !wait_done;
      SEQ_DECODE: o_wait = decode_hold && !(i_halt && !run_on);
      SEQ_WAIT:   o_wait = !wait_done;
      SEQ_SEARCH: o_wait = i_point_wait && !search_event;
      SEQ_IDLE, SEQ_SAVE, SEQ_REQ, SEQ_RELEASE, SEQ_FETCH, SEQ_LOAD, SEQ_PREP, SEQ_DRAIN,
          SEQ_RELOAD: begin
        o_wait = 1'b0;
      end
      default: o_wait = 1'b0;
    endcase
  end

  // OUTPUTS
  assign o_state_nxt = state_nxt;
  assign o_timer_load = timer_load;
  assign o_timer_value = timer_value;
  // Fetches: the entry itself, then the one after it with its load, and one
  // further ahead each time an entry is staged.
  assign o_fetch = i_state == SEQ_FETCH || i_state == SEQ_LOAD || prime || advance;
  assign o_load = i_state == SEQ_LOAD;
  assign o_load_next = prime || advance;
  assign o_shift = shift || advance;

  always_comb begin
    if (i_state == SEQ_FETCH) begin
      o_fetch_idx = pc_r;
    end else if (i_state == SEQ_LOAD) begin
      o_fetch_idx = pc_r + 1'b1;
    end else if (advance) begin
      o_fetch_idx = pc_r + tbl_idx_t'(3);
    end else begin
      o_fetch_idx = pc_r + tbl_idx_t'(2);
    end
  end

  // Until its first frame leaves, the staged entry is not yet the current
  // one, so a stop in the wait before it names the entry of that wait.
  tbl_idx_t pc_shown;

  assign pc_shown = early_r ? pc_r - 1'b1 : pc_r;
  assign o_pc = pc_shown;
  assign o_issue_cmd = issue_cmd;
  assign o_rank = rank_r;
  assign o_chans = chans_r;
  assign o_step = step_r;
  assign o_step_start = step_start_r;
  assign o_step_abort = step_abort_r;
  assign o_search_active = search_active_r;
  assign o_point_enable = i_state == SEQ_SEARCH && !i_halt;
  assign o_point_stop = search_stop;
  assign o_vref_set_done = vref_done_r;
  assign o_mrr_issue = issue_cmd && i_entry.kind == STEP_MRR;
  assign o_mrr_lane = mrr_lane_r;
  always_comb begin
    if (in_exit_r || vset_r) begin
      o_entry_now = search_entry_r;
    end else if (issue_cmd) begin
      o_entry_now = pc_r;
    end else begin
      o_entry_now = pc_shown;
    end
  end
  assign o_err = fsm_err;
  assign o_cause = fsm_cause;
  assign o_pin = fsm_pin;
  assign o_in_exit = in_exit_r || close_r;
  assign o_exit_end = exit_end;
  assign o_search_entry = search_entry_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_seq_walk_frame_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_cmd |-> wait_done);

  thn_seq_walk_no_frame_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_cmd |-> !o_wait);

  thn_seq_walk_still_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wait |-> state_nxt == i_state && pc_nxt == pc_r && !entry_end && !leave && !timer_load);

  // The staged entry is the one after the running entry, and the SRAM
  // output holds the one after that.
  logic staged_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_state == SEQ_IDLE) begin
      staged_r <= 1'b0;
    end else if (prime || advance) begin
      staged_r <= 1'b1;
    end else if (shift || i_state == SEQ_FETCH) begin
      staged_r <= 1'b0;
    end
  end

  thn_seq_walk_staged_before_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_cmd |-> staged_r);

  thn_seq_walk_staged_before_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shift |-> staged_r);

  thn_seq_walk_advance_leaves_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) advance |-> state_nxt == SEQ_FRAME);

  thn_seq_walk_remeasure_end_after_nudge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_state == SEQ_DECODE && walk_hold && !(i_halt && !run_on)) |-> state_nxt == SEQ_DECODE && o_wait);

  // A step whose last rank passed keeps its committed codes.
  thn_seq_walk_no_reload_after_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_state == SEQ_RELOAD |-> !step_ok_r);

  thn_seq_walk_mrr_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mrr_issue |-> !i_mrr_full);

  thn_seq_walk_search_without_mrr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_start_nxt |-> i_mrr_idle);

  thn_seq_walk_vset_in_write_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    vset_r |-> step_r.kind == STEP_WR_EYE && search_active_r);
`endif

endmodule
