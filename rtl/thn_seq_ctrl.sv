// Run control of the sequencer: requests, resume point, set-point save, bus borrowing and release.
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
    input  logic     i_nudge_walk,
    input  logic     i_lp_active,
    output logic     o_done,
    output logic     o_error,
    output logic     o_sub_done,

    // Table fetch
    output logic       o_active,
    output logic       o_fetch,
    output logic       o_load,
    output logic       o_load_next,
    output logic       o_shift,
    output tbl_idx_t   o_fetch_idx,
    output tbl_idx_t   o_pc,
    input  tbl_entry_t i_entry,
    input  tbl_entry_t i_next,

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

    // Wait timer on the ungated clock
    input  logic [15:0] i_timer,
    output logic        o_timer_load,
    output logic [15:0] o_timer_value,
    input  logic        i_point_wait,
    output logic        o_wait,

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

  // RUN REGISTERS
  seq_state_e             state_r;
  logic                   sub_mode_r;  // running a requested sub-sequence
  logic                   sub_remeasure_r;  // the requested sub-sequence is the re-measure
  logic                   retrain_r;  // the run is a retrain
  logic                   presave_r;  // the save before a retrain's first entry
  logic                   trn_req_r;
  tbl_idx_t               resume_idx_r;
  logic       [DEP_W-1:0] passed_r;

  seq_state_e             state_nxt;
  logic                   sub_mode_nxt;
  logic                   sub_remeasure_nxt;
  logic                   retrain_nxt;
  logic                   presave_nxt;
  logic                   trn_req_nxt;
  tbl_idx_t               resume_idx_nxt;
  logic       [DEP_W-1:0] passed_nxt;

  // Pulses
  logic                   done_nxt;
  logic                   error_nxt;
  logic                   sub_done_nxt;
  logic                   done_r;
  logic                   error_r;
  logic                   sub_done_r;

  // REQUESTS
  logic                   idle_ready;
  logic                   start_take;
  logic                   resume_take;
  logic                   retrain_take;
  logic                   sub_take;
  logic                   begin_retrain;  // a retrain, new or resumed
  logic                   abort_in;
  logic                   run_begin;
  tbl_idx_t               begin_idx;

  assign idle_ready = state_r == SEQ_IDLE && !i_switch_abort && !i_lp_active;
  assign start_take = idle_ready && i_start;
  assign resume_take = idle_ready && !i_start && i_resume && i_aborted;
  assign retrain_take = idle_ready && !i_start && !resume_take && i_retrain_start;
  assign sub_take = idle_ready && !i_start && !resume_take && !i_retrain_start && i_sub_req
                 && !sub_done_r;
  assign run_begin = start_take || resume_take || retrain_take || sub_take;
  assign begin_retrain = retrain_take || (resume_take && retrain_r);
  assign abort_in = (i_abort || i_switch_abort) && state_r != SEQ_IDLE && state_r != SEQ_RELEASE;

  always_comb begin
    if (start_take) begin
      begin_idx = i_cfg.start_idx;
    end else if (retrain_take) begin
      begin_idx = i_cfg.retrain_idx;
    end else if (sub_take) begin
      begin_idx = i_sub_idx;
    end else begin
      begin_idx = resume_idx_r;
    end
  end

  // TABLE WALK
  seq_state_e             walk_state_nxt;
  logic                   exit_end;
  tbl_idx_t               search_entry;
  step_t                  step;
  logic       [DEP_W-1:0] step_dep;

  thn_seq_walk #(
      .NUM_RANKS(NUM_RANKS)
  ) u_walk (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_state        (state_r),
      .o_state_nxt    (walk_state_nxt),
      .i_begin        (run_begin),
      .i_begin_idx    (begin_idx),
      .i_passed       (passed_r),
      .o_exit_end     (exit_end),
      .o_search_entry (search_entry),
      .i_sub_mode     (sub_mode_r),
      .i_remeasure    (sub_remeasure_r),
      .i_nudge_walk   (i_nudge_walk),
      .i_presave      (presave_r),
      .i_abort        (abort_in),
      .i_halt         (i_halt),
      .i_exit_fail    (i_exit_fail),
      .o_fetch        (o_fetch),
      .o_load         (o_load),
      .o_load_next    (o_load_next),
      .o_shift        (o_shift),
      .o_fetch_idx    (o_fetch_idx),
      .o_pc           (o_pc),
      .i_entry        (i_entry),
      .i_next         (i_next),
      .i_trn_req      (trn_req_r),
      .i_trn_gnt      (i_trn_gnt),
      .o_issue_cmd    (o_issue_cmd),
      .o_rank         (o_rank),
      .o_chans        (o_chans),
      .o_step         (step),
      .o_step_start   (o_step_start),
      .o_step_abort   (o_step_abort),
      .o_search_active(o_search_active),
      .o_point_enable (o_point_enable),
      .o_point_stop   (o_point_stop),
      .i_point_idle   (i_point_idle),
      .i_point_timeout(i_point_timeout),
      .i_line_busy    (i_line_busy),
      .i_step_done    (i_step_done),
      .i_step_ok      (i_step_ok),
      .i_step_cause   (i_step_cause),
      .i_step_pin     (i_step_pin),
      .i_vref_set_req (i_vref_set_req),
      .o_vref_set_done(o_vref_set_done),
      .i_rd_pending   (i_rd_pending),
      .i_stray_read   (i_stray_read),
      .i_save_done    (i_save_done),
      .i_reload_done  (i_reload_done),
      .o_mrr_issue    (o_mrr_issue),
      .o_mrr_lane     (o_mrr_lane),
      .o_entry_now    (o_entry_now),
      .i_mrr_full     (i_mrr_full),
      .i_mrr_idle     (i_mrr_idle),
      .i_mrr_timeout  (i_mrr_timeout),
      .i_timer        (i_timer),
      .o_timer_load   (o_timer_load),
      .o_timer_value  (o_timer_value),
      .i_point_wait   (i_point_wait),
      .o_wait         (o_wait),
      .o_err          (o_err),
      .o_cause        (o_cause),
      .o_pin          (o_pin),
      .o_in_exit      (o_in_exit)
  );

  // Passed-step bit of the running search kind
  always_comb begin
    for (int dep = 0; dep < DEP_W; dep++) begin
      step_dep[dep] = step.kind == 4'(unsigned'(int'(STEP_CA_TRAIN) + dep));
    end
  end

  // SEQUENCER
  // The walk decides the next state outside the four run states.
  always_comb begin
    state_nxt         = walk_state_nxt;
    sub_mode_nxt      = sub_mode_r;
    sub_remeasure_nxt = sub_remeasure_r;
    retrain_nxt       = retrain_r;
    presave_nxt       = presave_r;
    trn_req_nxt       = trn_req_r;
    resume_idx_nxt    = resume_idx_r;
    passed_nxt        = passed_r;

    done_nxt          = 1'b0;
    error_nxt         = 1'b0;
    sub_done_nxt      = 1'b0;

    case (state_r)

      SEQ_IDLE: begin
        if (run_begin) begin
          state_nxt         = SEQ_REQ;
          sub_mode_nxt      = sub_take;
          sub_remeasure_nxt = sub_take && i_sub_remeasure;
        end
        if (start_take) begin
          retrain_nxt    = 1'b0;
          resume_idx_nxt = i_cfg.start_idx;
          passed_nxt     = '0;
        end else if (retrain_take) begin
          retrain_nxt    = 1'b1;
          resume_idx_nxt = i_cfg.retrain_idx;
          passed_nxt     = '0;
        end
        // A retrain saves the live set point first, so its stop can reload it.
        if (begin_retrain) begin
          passed_nxt  = '0;
          presave_nxt = i_fsp_live_valid;
          state_nxt   = i_fsp_live_valid ? SEQ_SAVE : SEQ_REQ;
        end
      end

      // The walk ends a SAVE entry.
      SEQ_SAVE: begin
        if (i_save_done) begin
          if (presave_r) begin
            state_nxt = i_halt ? SEQ_RELEASE : SEQ_REQ;
          end
          presave_nxt = 1'b0;
        end
      end

      // An abort keeps a raised request until its grant and drops it in the
      // next cycle without a frame. Dropping it earlier would leave the
      // controller's grant handshake half done. A low-power request accepted
      // after the take cycle does not hold the request back, because the
      // power manager waits for this run to end before it acknowledges.
      SEQ_REQ: begin
        if (i_halt || abort_in) begin
          if (!trn_req_r || i_trn_gnt) begin
            trn_req_nxt = 1'b0;
            state_nxt   = SEQ_RELEASE;
          end
        end else if (!trn_req_r) begin
          trn_req_nxt = 1'b1;
        end else if (i_trn_gnt) begin
          state_nxt = SEQ_FETCH;
        end
      end

      // The bus is kept until every MRR value is in or late.
      SEQ_RELEASE: begin
        if (i_mrr_idle) begin
          trn_req_nxt = 1'b0;
        end
        if (!trn_req_r && !i_trn_gnt) begin
          state_nxt    = SEQ_IDLE;
          done_nxt     = !i_halt && !sub_mode_r;
          error_nxt    = i_halt;
          sub_done_nxt = sub_mode_r;
        end
      end

      SEQ_FETCH, SEQ_LOAD, SEQ_DECODE, SEQ_PREP, SEQ_FRAME, SEQ_GAP, SEQ_WAIT, SEQ_SEARCH,
          SEQ_DRAIN, SEQ_RELOAD: begin
      end

      default: begin
      end

    endcase

    // An aborted retrain starts over when resumed, so its resume point stays.
    if (exit_end) begin
      passed_nxt = passed_r | step_dep;
      if (!retrain_r) begin
        resume_idx_nxt = search_entry + 1'b1;
      end
    end
  end

  // PULSES AND HANDSHAKE LEVELS
  logic save_req_r;
  logic reload_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SEQ_IDLE;
      sub_mode_r      <= 1'b0;
      sub_remeasure_r <= 1'b0;
      retrain_r       <= 1'b0;
      presave_r       <= 1'b0;
      trn_req_r       <= 1'b0;
      resume_idx_r    <= '0;
      passed_r        <= '0;
      done_r          <= 1'b0;
      error_r         <= 1'b0;
      sub_done_r      <= 1'b0;
      save_req_r      <= 1'b0;
      reload_req_r    <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      sub_mode_r      <= sub_mode_nxt;
      sub_remeasure_r <= sub_remeasure_nxt;
      retrain_r       <= retrain_nxt;
      presave_r       <= presave_nxt;
      trn_req_r       <= trn_req_nxt;
      resume_idx_r    <= resume_idx_nxt;
      passed_r        <= passed_nxt;
      done_r          <= done_nxt;
      error_r         <= error_nxt;
      sub_done_r      <= sub_done_nxt;
      save_req_r      <= state_nxt == SEQ_SAVE;
      reload_req_r    <= state_nxt == SEQ_RELOAD;
    end
  end

  // OUTPUTS
  assign o_done = done_r;
  assign o_error = error_r;
  assign o_sub_done = sub_done_r;
  assign o_active = state_r != SEQ_IDLE;
  assign o_trn_req = trn_req_r;
  assign o_step = step;
  assign o_passed = passed_r;
  assign o_save_req = save_req_r;
  assign o_reload_req = reload_req_r;
  assign o_begin = run_begin;
  assign o_clear = start_take || resume_take || retrain_take;
  assign o_abort = abort_in;
  assign o_sub_mode = sub_mode_r;
  assign o_parked = (state_r == SEQ_REQ && trn_req_r && !i_trn_gnt)
                 || (state_r == SEQ_RELEASE && !trn_req_r && i_trn_gnt);
  assign o_pulse_busy    = done_r || error_r || sub_done_r || o_step_start || o_step_abort
                        || o_vref_set_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic trn_req_q;
  logic bus_held_q;
  seq_state_e state_q;
  logic frame_due;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trn_req_q  <= 1'b0;
      bus_held_q <= 1'b0;
      state_q    <= SEQ_IDLE;
    end else begin
      trn_req_q  <= trn_req_r;
      bus_held_q <= trn_req_r && i_trn_gnt;
      state_q    <= state_r;
    end
  end

  assign frame_due = state_r inside {SEQ_FETCH, SEQ_LOAD, SEQ_DECODE, SEQ_PREP, SEQ_FRAME, SEQ_GAP,
                                     SEQ_WAIT, SEQ_SEARCH, SEQ_DRAIN, SEQ_RELOAD};

  thn_seq_ctrl_req_held_while_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_due |-> trn_req_r);

  thn_seq_ctrl_req_falls_on_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (trn_req_q && !trn_req_r) |-> state_q inside {SEQ_REQ, SEQ_RELEASE});

  // A run taken in its take cycle raises its request in the next cycle
  // of SEQ_REQ, whatever the low-power state has become since.
  thn_seq_ctrl_req_raised :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_REQ && !trn_req_r && !i_halt && !abort_in) |=> trn_req_r);

  thn_seq_ctrl_req_held_until_gnt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) trn_req_r && !i_trn_gnt |=> trn_req_r);

  thn_seq_ctrl_gnt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bus_held_q && trn_req_r) |-> i_trn_gnt);

  thn_seq_ctrl_sub_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_sub_req && sub_mode_r && state_r != SEQ_IDLE) |=> i_sub_req);

  thn_seq_ctrl_release_after_mrr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (trn_req_r && !trn_req_nxt && state_r == SEQ_RELEASE) |-> i_mrr_idle);

  thn_seq_ctrl_save_done_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_save_done |-> save_req_r);

  thn_seq_ctrl_reload_done_asked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reload_done |-> reload_req_r);

  thn_seq_ctrl_save_without_bus_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) presave_r |-> !trn_req_r);

  // Exit sub-sequence before release. An abort in a search step that has
  // an exit lets the bus go only after the exit sub-sequence has run, and
  // the walk leaves an exit only at its END, on a failure or on an illegal
  // entry.
  logic aborted_step_r;
  logic exit_started_r;
  logic exit_closed_r;
  logic leaves_exit;
  logic exit_cause;

  assign leaves_exit = o_in_exit && state_r != SEQ_RELEASE && walk_state_nxt == SEQ_RELEASE;
  assign exit_cause = (state_r == SEQ_DECODE && i_entry.kind == STEP_END) || i_exit_fail
      || o_err || i_mrr_timeout;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || state_r == SEQ_IDLE) begin
      aborted_step_r <= 1'b0;
      exit_started_r <= 1'b0;
      exit_closed_r  <= 1'b0;
    end else begin
      if (abort_in && o_search_active && !o_in_exit && !step.remeasure) begin
        aborted_step_r <= 1'b1;
      end
      if (aborted_step_r && o_in_exit) begin
        exit_started_r <= 1'b1;
      end
      if (exit_started_r && leaves_exit) begin
        exit_closed_r <= 1'b1;
      end
    end
  end

  thn_seq_ctrl_exit_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    trn_req_q && !trn_req_r && aborted_step_r |-> exit_closed_r);

  thn_seq_ctrl_exit_left_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaves_exit |-> exit_cause);
`endif

endmodule
