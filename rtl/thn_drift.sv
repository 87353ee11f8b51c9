// Drift tracking: oscillator rounds, in-band loop filters, re-measure and retrain requests.
module thn_drift
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1,
    parameter bit INBAND_TRACKING = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    // Block state
    input logic i_bus_held,
    input logic i_seq_busy,
    input logic i_lp_active,
    input logic i_switch,

    // Live read beats
    input logic  [NUM_LANES-1:0]                    i_rd_valid,
    input logic  [NUM_LANES-1:0]                    i_rd_capture,
    input rank_t [NUM_LANES-1:0]                    i_rd_rank,
    input logic  [NUM_LANES-1:0][PINS_PER_LANE-1:0] i_rd_early,
    input logic  [NUM_LANES-1:0][PINS_PER_LANE-1:0] i_rd_late,

    // Sub-sequences and retrain
    output logic     o_sub_req,
    output tbl_idx_t o_sub_idx,
    output logic     o_sub_remeasure,
    input  logic     i_sub_done,
    output logic     o_retrain_start,
    output logic     o_retrain_event,

    // Mode-register read results
    input logic        i_mrr_valid,
    input logic  [7:0] i_mrr_data,
    input logic  [1:0] i_mrr_dst,
    input lane_t       i_mrr_lane,
    input rank_t       i_mrr_rank,

    // Step port of thn_apply
    output logic o_trk_valid,
    output rank_t o_trk_rank,
    output logic o_trk_wr,
    output pin_mask_t o_trk_up,
    output pin_mask_t o_trk_down,
    input trk_applied_t i_trk_applied,
    input logic i_remeasure_req,
    input logic i_retrain_req,
    output pin_mask_t [NUM_RANKS-1:0] o_rd_held,  // drops of these codes ask for no re-measure
    output hold_info_t o_hold_info,

    // High from the cycle after a re-measure commit adds lanes to a rank's
    // set while the set is not empty or a lane of it is in the debt path
    // (up to the cycle before its debt is in place), in the cycle in which
    // such a walk ends with held lanes, and while the event of a walk that
    // ended with the other rank's stays waiting. It is low in the cycle in
    // which the last walk's hold event is raised.
    output logic o_nudge_walk,

    // Commits of trained codes, taken only while the bus is owned
    input logic    i_commit,
    input commit_t i_commit_data,

    // Live read windows and pending steps of thn_apply
    input span_t [NUM_RANKS-1:0][NUM_PINS-1:0] i_live_rd_left,
    input span_t [NUM_RANKS-1:0][NUM_PINS-1:0] i_live_rd_right,
    input logic  [NUM_RANKS-1:0][NUM_PINS-1:0] i_live_rd_pend_up,
    input logic  [NUM_RANKS-1:0][NUM_PINS-1:0] i_live_rd_pend_down,

    // Baselines
    output osc_t     [NUM_RANKS-1:0][NUM_LANES-1:0] o_osc_base,
    output logic     [NUM_RANKS-1:0][NUM_LANES-1:0] o_osc_valid,
    input  logic                                    i_base_load,
    input  row_sel_t                                i_base_sel,
    input  osc_t                                    i_base_value,
    input  logic                                    i_base_valid,

    output logic o_busy
);

  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;
  localparam int TIMER_W = 16;
  localparam int PERIOD_W = 24;

  // Round states
  localparam logic [1:0] RND_IDLE = 2'd0;
  localparam logic [1:0] RND_START = 2'd1;  // start sub-sequence requested
  localparam logic [1:0] RND_RUN = 2'd2;  // oscillators run, bus released
  localparam logic [1:0] RND_READ = 2'd3;  // read sub-sequence requested

  // COMMITS
  logic commit;
  logic remeasure_commit;
  logic rd_commit;  // a read commit that is not a re-measure
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] forget;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] rd_clear_lane;  // read commit or row load
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] base_hit;
  logic [NUM_RANKS-1:0][1:0][NUM_LANES-1:0] queue_clear;

  assign commit = i_commit && !i_commit_data.win_only;
  assign remeasure_commit = i_commit && i_commit_data.win_only
      && target_e'(i_commit_data.target) == TGT_RD;
  assign rd_commit = commit && target_e'(i_commit_data.target) == TGT_RD;

  always_comb begin
    forget        = '0;
    rd_clear_lane = '0;
    base_hit      = '0;
    queue_clear   = '0;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      automatic logic hit = commit && i_commit_data.rank == rank_t'(rank);
      automatic logic rd_hit = hit && target_e'(i_commit_data.target) == TGT_RD;
      automatic logic wr_hit = hit && target_e'(i_commit_data.target) == TGT_WR;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic logic chan_hit = i_commit_data.lane_mask[lane] || i_commit_data.lane_mask[lane^1];
        forget[rank][lane] = lane[0] ? rd_hit && chan_hit : wr_hit && chan_hit;
        base_hit[rank][lane] = i_base_load && i_base_sel.rank == rank_t'(rank)
            && i_base_sel.lane == lane_t'(lane);
        rd_clear_lane[rank][lane] = (rd_hit && i_commit_data.lane_mask[lane]) || base_hit[rank][lane];
        queue_clear[rank][KIND_RD][lane] = i_switch || (rd_hit && i_commit_data.lane_mask[lane]);
        queue_clear[rank][KIND_WR][lane] = i_switch || (wr_hit && i_commit_data.lane_mask[lane]);
      end
    end
  end

  // The queue and the oscillators take the decode from flops and apply it
  // as of the cycle before. A load in the commit's cycle already forgets
  // everything the commit would, and then sets the baseline itself.
  logic      [NUM_RANKS-1:0][          1:0][NUM_LANES-1:0] queue_clear_r;
  logic      [NUM_RANKS-1:0][NUM_LANES-1:0]                forget_r;
  pin_mask_t [NUM_RANKS-1:0][          1:0]                queue_clear_pins;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_clear_r <= '0;
      forget_r      <= '0;
    end else begin
      queue_clear_r <= queue_clear;
      forget_r      <= forget & ~base_hit;
    end
  end

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          queue_clear_pins[rank][kind][lane*PINS_PER_LANE+:PINS_PER_LANE] =
              {PINS_PER_LANE{queue_clear_r[rank][kind][lane]}};
        end
      end
    end
  end

  // SETTINGS
  logic inband_on;
  logic osc_on;

  assign inband_on = INBAND_TRACKING && i_cfg.inband_en;
  assign osc_on    = i_cfg.osc_en;

  // ROUNDS AND SUB-SEQUENCE REQUESTS
  logic     [         1:0] round_r;
  logic     [         1:0] round_nxt;
  logic     [ TIMER_W-1:0] timer_r;
  logic     [ TIMER_W-1:0] timer_nxt;
  logic                    cancel_r;  // round cancelled, waiting for its sub-sequence
  logic                    cancel_nxt;
  logic                    baseline_due_r;  // a baseline was forgotten, next round at once
  logic                    baseline_due_nxt;
  logic                    baseline_lost;  // a commit or load leaves a baseline invalid
  logic                    remeasure_r;  // re-measure waiting for the bus
  logic                    remeasure_nxt;
  logic                    retrain_r;  // retrain start waiting for an idle sequencer
  logic                    retrain_nxt;
  logic                    sub_req_r;
  logic                    sub_req_nxt;
  tbl_idx_t                sub_idx_r;
  tbl_idx_t                sub_idx_nxt;
  logic                    sub_remeasure_r;
  logic                    sub_remeasure_nxt;
  logic                    retrain_start_r;
  logic                    retrain_start_nxt;
  logic                    retrain_event_r;
  logic                    osc_retrain;
  logic                    hold_event;  // a re-measure commit held read codes
  logic                    free;
  logic                    cancel;
  logic                    take;
  logic     [PERIOD_W-1:0] period_r;  // cycles since the last re-measure
  logic     [PERIOD_W-1:0] period_nxt;
  logic                    period_due;
  logic                    remeasure_end;
  logic                    remeasure_clear;  // forgets a queued re-measure
  logic                    remeasure_ask;
  logic                    measured_r;  // the running re-measure has made a commit
  logic                    measured_nxt;
  logic                    again_r;  // one more re-measure after the running one
  logic                    again_nxt;
  logic                    held_handover_r;  // a held code dropped a DQO step twice

  // BASELINES TO TAKE AGAIN
  assign baseline_lost = (|forget_r) || (i_base_load && !i_base_valid);

  // PERIODIC RE-MEASURE
  assign remeasure_end = sub_req_r && i_sub_done && sub_remeasure_r;
  assign remeasure_clear = i_switch || rd_commit || i_base_load;
  assign remeasure_ask = i_remeasure_req || held_handover_r || period_due;
  assign period_due = i_cfg.nudge_interval != '0 && period_r == i_cfg.nudge_interval;

  always_comb begin
    if (i_cfg.nudge_interval == '0 || !osc_on || remeasure_end || remeasure_clear || period_due)
    begin
      period_nxt = '0;
    end else begin
      period_nxt = period_r + 1'b1;
    end
  end

  assign free   = !sub_req_r && !i_seq_busy && !i_bus_held && !i_lp_active && !i_switch;
  assign cancel = i_switch || i_lp_active || !osc_on || (|forget_r);
  assign take   = round_r == RND_READ && !cancel_r && !cancel;

  always_comb begin
    round_nxt = round_r;
    timer_nxt = timer_r;
    cancel_nxt = cancel_r;
    baseline_due_nxt = baseline_due_r || baseline_lost;
    remeasure_nxt = (remeasure_r || remeasure_ask) && !remeasure_clear;
    measured_nxt = measured_r || (sub_req_r && sub_remeasure_r && remeasure_commit);
    again_nxt         = (again_r || (remeasure_ask && sub_req_r && sub_remeasure_r
        && (measured_r || remeasure_commit))) && !remeasure_clear;
    retrain_nxt = retrain_r && !i_switch;
    sub_req_nxt = sub_req_r;
    sub_idx_nxt = sub_idx_r;
    sub_remeasure_nxt = sub_remeasure_r;
    retrain_start_nxt = 1'b0;

    if (i_cfg.retrain_en && (osc_retrain || i_retrain_req || hold_event)) begin
      retrain_nxt = 1'b1;
    end

    // Sub-sequence done
    if (sub_req_r && i_sub_done) begin
      sub_req_nxt       = 1'b0;
      sub_remeasure_nxt = 1'b0;
      if (sub_remeasure_r) begin
        remeasure_nxt = (again_nxt || remeasure_ask) && !remeasure_clear;
        measured_nxt  = 1'b0;
        again_nxt     = 1'b0;
      end else if (round_r == RND_START && !cancel_r && !cancel) begin
        round_nxt = RND_RUN;
        timer_nxt = '0;
      end else begin
        round_nxt = RND_IDLE;
        timer_nxt = '0;
      end
    end

    // Round timer and cancel
    case (round_r)
      RND_IDLE: begin
        if (!osc_on) begin
          timer_nxt = '0;
        end else if (timer_r != '1) begin
          timer_nxt = timer_r + 1'b1;
        end
      end
      RND_RUN: begin
        if (cancel) begin
          round_nxt = RND_IDLE;
          timer_nxt = '0;
        end else if (timer_r != '1) begin
          timer_nxt = timer_r + 1'b1;
        end
      end
      default: begin
        if (cancel) begin
          cancel_nxt = 1'b1;
        end
      end
    endcase

    // New requests, a re-measure first
    if (free && remeasure_r) begin
      sub_req_nxt       = 1'b1;
      sub_idx_nxt       = i_cfg.remeasure_idx;
      sub_remeasure_nxt = 1'b1;
    end else if (free && round_r == RND_IDLE && osc_on
        && (timer_r >= i_cfg.osc_interval || baseline_due_r)) begin
      sub_req_nxt = 1'b1;
      sub_idx_nxt = i_cfg.osc_start_idx;
      round_nxt   = RND_START;
      cancel_nxt  = 1'b0;
    end else if (free && round_r == RND_RUN && !cancel && timer_r >= i_cfg.osc_run) begin
      sub_req_nxt = 1'b1;
      sub_idx_nxt = i_cfg.osc_read_idx;
      round_nxt   = RND_READ;
    end else if (free && retrain_r) begin
      retrain_start_nxt = 1'b1;
      retrain_nxt       = 1'b0;
    end

    // Only a round that read its counts ends the due round
    if (sub_req_r && i_sub_done && !sub_remeasure_r && take) begin
      baseline_due_nxt = baseline_lost;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_r         <= RND_IDLE;
      timer_r         <= '0;
      period_r        <= '0;
      cancel_r        <= 1'b0;
      baseline_due_r  <= 1'b0;
      remeasure_r     <= 1'b0;
      measured_r      <= 1'b0;
      again_r         <= 1'b0;
      retrain_r       <= 1'b0;
      sub_req_r       <= 1'b0;
      sub_idx_r       <= '0;
      sub_remeasure_r <= 1'b0;
      retrain_start_r <= 1'b0;
      retrain_event_r <= 1'b0;
    end else begin
      round_r         <= round_nxt;
      timer_r         <= timer_nxt;
      period_r        <= period_nxt;
      cancel_r        <= cancel_nxt;
      baseline_due_r  <= baseline_due_nxt;
      remeasure_r     <= remeasure_nxt;
      measured_r      <= measured_nxt;
      again_r         <= again_nxt;
      retrain_r       <= retrain_nxt;
      sub_req_r       <= sub_req_nxt;
      sub_idx_r       <= sub_idx_nxt;
      sub_remeasure_r <= sub_remeasure_nxt;
      retrain_start_r <= retrain_start_nxt;
      retrain_event_r <= osc_retrain || i_retrain_req || hold_event;
    end
  end

  assign o_sub_req       = sub_req_r;
  assign o_sub_idx       = sub_idx_r;
  assign o_sub_remeasure = sub_remeasure_r;
  assign o_retrain_start = retrain_start_r;
  assign o_retrain_event = retrain_event_r;

  // OSCILLATOR COUNTS AND OWED STEPS
  pin_mask_t [NUM_RANKS-1:0][             1:0] osc_up;
  pin_mask_t [NUM_RANKS-1:0][             1:0] osc_down;
  pin_mask_t [NUM_RANKS-1:0][             1:0] sent;
  logic                                        osc_busy;
  pin_mask_t [NUM_RANKS-1:0]                   owe_up;
  pin_mask_t [NUM_RANKS-1:0]                   owe_down;
  further_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0] owe_further;
  logic      [NUM_RANKS-1:0][NUM_CHANNELS-1:0] owe_further_full;
  pin_mask_t [NUM_RANKS-1:0]                   osc_missed_up;
  pin_mask_t [NUM_RANKS-1:0]                   osc_missed_down;
  pin_mask_t [NUM_RANKS-1:0]                   osc_rd_busy;
  logic      [NUM_RANKS-1:0][   NUM_LANES-1:0] osc_hold;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < 2; kind++) begin
        sent[rank][kind] = (o_trk_valid && o_trk_rank == rank_t'(rank) && o_trk_wr == kind[0]) ?
            o_trk_up | o_trk_down : '0;
      end
    end
  end

  thn_drift_osc #(
      .NUM_RANKS(NUM_RANKS)
  ) u_osc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_track       (osc_on),
      .i_rd_track       (osc_on && !inband_on),
      .i_step_thr       (i_cfg.osc_step_thr),
      .i_retrain_thr    (i_cfg.osc_retrain_thr),
      .i_take           (take),
      .i_mrr_valid      (i_mrr_valid),
      .i_mrr_data       (i_mrr_data),
      .i_mrr_dst        (i_mrr_dst),
      .i_mrr_lane       (i_mrr_lane),
      .i_mrr_rank       (i_mrr_rank),
      .i_clear          (i_switch),
      .i_forget         (forget_r),
      .o_set_up         (osc_up),
      .o_set_down       (osc_down),
      .i_sent           (sent),
      .i_trk_applied    (i_trk_applied),
      .i_rd_pend_up     (i_live_rd_pend_up),
      .i_rd_pend_down   (i_live_rd_pend_down),
      .o_rd_owe_up      (owe_up),
      .o_rd_owe_down    (owe_down),
      .o_rd_further     (owe_further),
      .o_rd_further_full(owe_further_full),
      .o_rd_missed_up   (osc_missed_up),
      .o_rd_missed_down (osc_missed_down),
      .o_rd_busy        (osc_rd_busy),
      .i_hold           (osc_hold),
      .o_osc_base       (o_osc_base),
      .o_osc_valid      (o_osc_valid),
      .i_base_load      (i_base_load),
      .i_base_sel       (i_base_sel),
      .i_base_value     (i_base_value),
      .i_base_valid     (i_base_valid),
      .o_retrain        (osc_retrain),
      .o_busy           (osc_busy)
  );

  // IN-BAND FILTERS
  pin_mask_t [NUM_RANKS-1:0] filter_up;
  pin_mask_t [NUM_RANKS-1:0] filter_down;
  logic                      filter_busy;

  if (INBAND_TRACKING) begin : g_inband
    logic      [NUM_LANES-1:0]                    beat_r;
    rank_t     [NUM_LANES-1:0]                    beat_rank_r;
    logic      [NUM_LANES-1:0][PINS_PER_LANE-1:0] early_r;
    logic      [NUM_LANES-1:0][PINS_PER_LANE-1:0] late_r;
    logic      [NUM_RANKS-1:0][    NUM_LANES-1:0] clear_r;
    pin_mask_t [NUM_RANKS-1:0]                    step_up;
    pin_mask_t [NUM_RANKS-1:0]                    step_down;

    // Beats and clears are registered here, because the filters are placed as
    // a block of their own and take only flops. Edge bits are taken with the
    // bus-held flag of the same cycle, because the block's own reads run at
    // trial codes until their last beat has returned.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        beat_r      <= '0;
        beat_rank_r <= '0;
        early_r     <= '0;
        late_r      <= '0;
        clear_r     <= '0;
      end else begin
        beat_r      <= i_rd_valid & ~i_rd_capture & {NUM_LANES{i_cfg.inband_en && !i_bus_held}};
        beat_rank_r <= i_rd_rank;
        early_r     <= i_rd_early;
        late_r      <= i_rd_late;
        for (int rank = 0; rank < NUM_RANKS; rank++) begin
          clear_r[rank] <= rd_clear_lane[rank] | {NUM_LANES{i_switch}};
        end
      end
    end

    thn_drift_filter #(
        .NUM_RANKS     (NUM_RANKS),
        .PER_BIT_DESKEW(PER_BIT_DESKEW)
    ) u_filter (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_enable    (i_cfg.inband_en),
        .i_thr       (i_cfg.el_thr),
        .i_hyst      (i_cfg.el_hyst),
        .i_clear_lane(clear_r),
        .i_beat      (beat_r),
        .i_beat_rank (beat_rank_r),
        .i_early     (early_r),
        .i_late      (late_r),
        .o_up        (step_up),
        .o_down      (step_down),
        .o_busy      (filter_busy)
    );

    // A step that a filter fired in the cycle of its clear leaves the filter
    // with the registered clear, and is dropped here.
    for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
      for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
        localparam int FIRST = lane * PINS_PER_LANE;
        assign filter_up[rank][FIRST+:PINS_PER_LANE] =
            step_up[rank][FIRST+:PINS_PER_LANE] & {PINS_PER_LANE{!clear_r[rank][lane]}};
        assign filter_down[rank][FIRST+:PINS_PER_LANE] =
            step_down[rank][FIRST+:PINS_PER_LANE] & {PINS_PER_LANE{!clear_r[rank][lane]}};
      end
    end
  end else begin : g_no_inband
    assign filter_up   = '0;
    assign filter_down = '0;
    assign filter_busy = 1'b0;
  end

  // NUDGE
  pin_mask_t [NUM_RANKS-1:0] nudge_up;
  pin_mask_t [NUM_RANKS-1:0] nudge_down;
  pin_mask_t [NUM_RANKS-1:0] nudge_sent;
  pin_mask_t [NUM_RANKS-1:0] nudge_outstanding;
  pin_mask_t [NUM_RANKS-1:0] owe_up_free;
  pin_mask_t [NUM_RANKS-1:0] owe_down_free;
  pin_mask_t [NUM_RANKS-1:0] missed_up;
  pin_mask_t [NUM_RANKS-1:0] missed_down;
  logic                      nudge_busy;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      nudge_sent[rank]    = sent[rank][KIND_RD];
      owe_up_free[rank]   = owe_up[rank] & ~i_live_rd_pend_up[rank] & ~i_live_rd_pend_down[rank];
      owe_down_free[rank] = owe_down[rank] & ~i_live_rd_pend_up[rank] & ~i_live_rd_pend_down[rank];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic pin_t first = pin_t'((lane / 2) * 2 * PINS_PER_LANE);
        osc_hold[rank][lane] = lane[0] && (|nudge_outstanding[rank][first+:2*PINS_PER_LANE]);
      end
      // Codes a commit of this cycle forgets are not handed over, because the
      // oscillators see the commit one cycle later
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        automatic lane_t dqo = lane_t'(2 * (pin / (2 * PINS_PER_LANE)) + 1);
        missed_up[rank][pin]   = osc_missed_up[rank][pin] && !forget[rank][dqo];
        missed_down[rank][pin] = osc_missed_down[rank][pin] && !forget[rank][dqo];
      end
    end
  end

  // A held code that hands a DQO step to the nudge asks for one re-measure
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_handover_r <= 1'b0;
    end else begin
      held_handover_r <= |((missed_up | missed_down) & o_rd_held);
    end
  end

  thn_drift_nudge #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_nudge (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (!inband_on),
      .i_distance       (i_cfg.nudge_dist),
      .i_guard          (i_cfg.guard),
      .i_remeasure      (remeasure_commit),
      .i_remeasure_rank (i_commit_data.rank),
      .i_remeasure_lanes(i_commit_data.lane_mask),
      .i_switch         (i_switch),
      .i_clear_lane     (rd_clear_lane),
      .i_left           (i_live_rd_left),
      .i_right          (i_live_rd_right),
      .i_pend_up        (i_live_rd_pend_up),
      .i_pend_down      (i_live_rd_pend_down),
      .i_owe_up         (owe_up_free),
      .i_owe_down       (owe_down_free),
      .i_further        (owe_further),
      .i_further_full   (owe_further_full),
      .i_osc_busy       (osc_rd_busy),
      .i_missed_up      (missed_up),
      .i_missed_down    (missed_down),
      .o_set_up         (nudge_up),
      .o_set_down       (nudge_down),
      .i_sent           (nudge_sent),
      .i_trk_applied    (i_trk_applied),
      .o_outstanding    (nudge_outstanding),
      .o_held           (o_rd_held),
      .o_hold_event     (hold_event),
      .o_hold_info      (o_hold_info),
      .o_walk           (o_nudge_walk),
      .o_busy           (nudge_busy)
  );

  // STEP QUEUE
  pin_mask_t [NUM_RANKS-1:0][1:0] set_up;
  pin_mask_t [NUM_RANKS-1:0][1:0] set_down;
  logic                           queue_busy;

  always_comb begin
    set_up   = osc_up;
    set_down = osc_down;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      set_up[rank][KIND_RD] |= filter_up[rank] | nudge_up[rank];
      set_down[rank][KIND_RD] |= filter_down[rank] | nudge_down[rank];
    end
  end

  thn_drift_queue #(
      .NUM_RANKS(NUM_RANKS)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_set_up   (set_up),
      .i_set_down (set_down),
      .i_clear    (queue_clear_pins),
      .o_trk_valid(o_trk_valid),
      .o_trk_rank (o_trk_rank),
      .o_trk_wr   (o_trk_wr),
      .o_trk_up   (o_trk_up),
      .o_trk_down (o_trk_down),
      .o_busy     (queue_busy)
  );

  assign o_busy = round_r != RND_IDLE || remeasure_r || retrain_r || sub_req_r || osc_busy
      || filter_busy || queue_busy || nudge_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_drift_sub_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sub_req && !i_sub_done |=> o_sub_req && $stable(
      o_sub_idx
  ) && $stable(
      o_sub_remeasure
  ))
  else $error("thn_drift: sub-sequence request dropped or changed before its done");

  thn_drift_sub_req_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sub_req && i_sub_done |=> !o_sub_req)
  else $error("thn_drift: sub-sequence request still up after its done");

  thn_drift_retrain_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retrain_start |-> !o_sub_req && !$past(
      i_seq_busy
  ) && !$past(
      i_bus_held
  ))
  else $error("thn_drift: retrain started while the sequencer was busy");

  thn_drift_round_needs_osc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    round_r == RND_RUN && !osc_on |=> round_r == RND_IDLE)
  else $error("thn_drift: a round kept running with the oscillators disabled");

  thn_drift_baseline_due_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) baseline_lost |=> baseline_due_r)
  else $error("thn_drift: a forgotten baseline did not make the next round due");

  thn_drift_baseline_round_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    baseline_due_r && free && !remeasure_r && round_r == RND_IDLE && osc_on |=> o_sub_req
      && !o_sub_remeasure && o_sub_idx == $past(
      i_cfg.osc_start_idx
  ))
  else $error("thn_drift: the round after a forgotten baseline waited for the interval");

  thn_drift_walk_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    remeasure_commit && i_commit_data.lane_mask != '0 && int'(i_commit_data.rank) < NUM_RANKS
      && !i_switch && !i_base_load |=> o_nudge_walk)
  else $error("thn_drift: no nudge walk in the cycle after a re-measure commit");

  // No filter step made before a clear enters the queue after it. The first
  // one possible is that of the beat in the cycle after the clear.
  if (INBAND_TRACKING) begin : g_clear_checks
    for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
      for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
        localparam int FIRST = lane * PINS_PER_LANE;

        thn_drift_clear_stops_steps :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_inband.clear_r[rank][lane] |-> (filter_up[rank][FIRST+:PINS_PER_LANE] == '0
            && filter_down[rank][FIRST+:PINS_PER_LANE] == '0) [* 4])
        else $error("thn_drift: a filter step from before a clear reached the queue");
      end
    end
  end
`endif

endmodule
