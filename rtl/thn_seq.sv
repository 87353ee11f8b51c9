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

    // Sub-sequence and retrain requests
    input  logic     i_sub_req,
    input  tbl_idx_t i_sub_idx,
    input  logic     i_sub_remeasure,
    input  logic     i_nudge_walk,
    output logic     o_sub_done,
    input  logic     i_retrain_start,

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

    // CA-training frames from the pattern generator
    input  ca_frame_t [NUM_CHANNELS-1:0] i_pat_ca_frame,
    output logic                         o_ca_next,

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
    output lane_t                           o_mrr_lane,
    output rank_t                           o_mrr_rank,

    // Set-point store
    output logic o_save_req,
    input  logic i_save_done,
    output logic o_reload_req,
    input  logic i_reload_done,
    input  logic i_fsp_live_valid,

    // Low-power hold-off
    input logic i_lp_active,

    // Committed DRAM write Vref for operand deposit
    input vref_t [NUM_RANKS-1:0][NUM_LANES-1:0] i_live_wvref,

    // Sleep, with the wait timer and time base on the ungated clock
    output logic                        o_sleep,
    output lane_mask_t                  o_mrr_owed,
    output logic                        o_mrr_due,
    input  logic       [          15:0] i_timer,
    output logic                        o_timer_load,
    output logic       [          15:0] o_timer_value,
    input  logic       [MRR_TIME_W-1:0] i_time,
    input  logic       [MRR_TIME_W-1:0] i_time_lag
);

  localparam logic [1:0] FRAME_ENTRY = 2'd0;
  localparam logic [1:0] FRAME_AUX = 2'd1;
  localparam logic [1:0] FRAME_PATTERN = 2'd2;

  // SEQUENCE TABLE
  logic       active;
  logic       fetch;
  logic       load;
  logic       load_next;
  logic       shift;
  tbl_idx_t   pc;
  tbl_idx_t   fetch_idx;
  tbl_entry_t entry;
  tbl_entry_t next_entry;
  logic       tbl_pending;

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
      .i_busy       (active),
      .i_fetch      (fetch),
      .i_fetch_idx  (fetch_idx),
      .i_load       (load),
      .i_load_next  (load_next),
      .i_shift      (shift),
      .o_entry      (entry),
      .o_next       (next_entry)
  );

  // ENTRY CONTROL
  logic                        issue_cmd;
  rank_t                       rank;
  logic     [NUM_CHANNELS-1:0] chans;
  step_t                       step;
  logic                        search_active;
  logic                        point_enable;
  logic                        point_stop;
  logic                        point_idle;
  logic                        point_timeout;
  logic                        line_busy;
  logic     [       DEP_W-1:0] passed;
  logic     [             3:0] err_cause;
  tbl_idx_t                    err_entry;
  pin_t                        err_pin;
  logic                        aborted;
  logic                        pulse_busy;
  logic                        run_begin;
  logic                        run_clear;
  logic                        stop_err;
  logic     [             3:0] stop_cause;
  pin_t                        stop_pin;
  logic                        stop_abort;
  logic                        in_exit;
  logic                        sub_mode;
  logic                        halt;
  logic                        exit_fail;
  logic                        parked;  // waiting only for the grant to rise or fall
  logic                        mrr_issue;
  lane_t                       mrr_lane;
  tbl_idx_t                    entry_now;
  logic                        mrr_full;
  logic                        mrr_idle;
  logic                        mrr_timeout;
  tbl_idx_t                    mrr_timeout_entry;
  logic                        mrr_work;
  logic                        walk_wait;
  logic                        walk_timer_load;
  logic     [            15:0] walk_timer_value;
  logic                        point_wait;
  logic                        point_timer_load;
  logic     [            15:0] point_timer_value;

  thn_seq_ctrl #(
      .NUM_RANKS(NUM_RANKS)
  ) u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_start         (i_start),
      .i_abort         (i_abort),
      .i_resume        (i_resume),
      .i_switch_abort  (i_switch_abort),
      .i_retrain_start (i_retrain_start),
      .i_sub_req       (i_sub_req),
      .i_sub_idx       (i_sub_idx),
      .i_sub_remeasure (i_sub_remeasure),
      .i_nudge_walk    (i_nudge_walk),
      .i_lp_active     (i_lp_active),
      .o_done          (o_done),
      .o_error         (o_error),
      .o_sub_done      (o_sub_done),
      .o_active        (active),
      .o_fetch         (fetch),
      .o_load          (load),
      .o_load_next     (load_next),
      .o_shift         (shift),
      .o_fetch_idx     (fetch_idx),
      .o_pc            (pc),
      .i_entry         (entry),
      .i_next          (next_entry),
      .o_trn_req       (o_trn_req),
      .i_trn_gnt       (i_trn_gnt),
      .o_issue_cmd     (issue_cmd),
      .o_rank          (rank),
      .o_chans         (chans),
      .o_step          (step),
      .o_step_start    (o_step_start),
      .o_step_abort    (o_step_abort),
      .o_search_active (search_active),
      .o_point_enable  (point_enable),
      .o_point_stop    (point_stop),
      .i_point_idle    (point_idle),
      .i_point_timeout (point_timeout),
      .i_line_busy     (line_busy),
      .i_step_done     (i_step_done),
      .i_step_ok       (i_step_ok),
      .i_step_cause    (i_step_cause),
      .i_step_pin      (i_step_pin),
      .i_vref_set_req  (i_vref_set_req),
      .o_vref_set_done (o_vref_set_done),
      .i_rd_pending    (i_rd_pending),
      .i_stray_read    (i_stray_read),
      .o_save_req      (o_save_req),
      .i_save_done     (i_save_done),
      .o_reload_req    (o_reload_req),
      .i_reload_done   (i_reload_done),
      .i_fsp_live_valid(i_fsp_live_valid),
      .o_mrr_issue     (mrr_issue),
      .o_mrr_lane      (mrr_lane),
      .o_entry_now     (entry_now),
      .i_mrr_full      (mrr_full),
      .i_mrr_idle      (mrr_idle),
      .i_mrr_timeout   (mrr_timeout),
      .i_timer         (i_timer),
      .o_timer_load    (walk_timer_load),
      .o_timer_value   (walk_timer_value),
      .i_point_wait    (point_wait),
      .o_wait          (walk_wait),
      .o_begin         (run_begin),
      .o_clear         (run_clear),
      .o_err           (stop_err),
      .o_cause         (stop_cause),
      .o_pin           (stop_pin),
      .o_abort         (stop_abort),
      .o_in_exit       (in_exit),
      .o_sub_mode      (sub_mode),
      .i_halt          (halt),
      .i_exit_fail     (exit_fail),
      .i_aborted       (aborted),
      .o_passed        (passed),
      .o_pulse_busy    (pulse_busy),
      .o_parked        (parked)
  );

  // STOP REASONS
  thn_seq_stop u_stop (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_begin       (run_begin),
      .i_clear       (run_clear),
      .i_err         (stop_err),
      .i_cause       (stop_cause),
      .i_pin         (stop_pin),
      .i_entry       (entry_now),
      .i_abort       (stop_abort),
      .i_switch_abort(i_switch_abort),
      .i_mrr_timeout (mrr_timeout),
      .i_mrr_entry   (mrr_timeout_entry),
      .i_in_exit     (in_exit),
      .i_sub_mode    (sub_mode),
      .o_halt        (halt),
      .o_exit_fail   (exit_fail),
      .o_err_cause   (err_cause),
      .o_err_entry   (err_entry),
      .o_err_pin     (err_pin),
      .o_aborted     (aborted)
  );

  // LANES OF THE ADDRESSED CHANNELS
  lane_mask_t issue_lanes;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      issue_lanes[2*channel]   = chans[channel];
      issue_lanes[2*channel+1] = chans[channel];
    end
  end

  // ONE-CYCLE PULSES
  // The frame and MRR value registers are shown only in the cycle after the
  // edge that set them, so the clock need not open again to drop them. That
  // cycle is found by stamping each edge with the ungated time base. A later
  // edge always follows within a wait or read timeout, long before the stamp
  // could wrap, and clears both registers.
  logic [MRR_TIME_W-1:0] edge_time_r;
  logic                  fresh;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_time_r <= '0;
    end else begin
      edge_time_r <= i_time;
    end
  end

  assign fresh = edge_time_r == i_time_lag;

  // MODE-REGISTER READS
  logic mrr_valid;

  thn_seq_mrr u_mrr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_timeout   (i_cfg.rd_timeout),
      .i_time         (i_time),
      .i_time_lag     (i_time_lag),
      .i_issue        (mrr_issue),
      .i_lanes        (issue_lanes),
      .i_lane         (mrr_lane),
      .i_rank         (rank),
      .i_dst          (entry.mrr_dst),
      .i_err_entry    (entry_now),
      .o_full         (mrr_full),
      .o_idle         (mrr_idle),
      .o_work         (mrr_work),
      .o_due          (o_mrr_due),
      .o_owed         (o_mrr_owed),
      .o_timeout      (mrr_timeout),
      .o_timeout_entry(mrr_timeout_entry),
      .i_rd_valid     (i_rd_valid),
      .i_rd_capture   (i_rd_capture),
      .i_rd_ui0       (i_rd_ui0),
      .o_mrr_valid    (mrr_valid),
      .o_mrr_data     (o_mrr_data),
      .o_mrr_dst      (o_mrr_dst),
      .o_mrr_lane     (o_mrr_lane),
      .o_mrr_rank     (o_mrr_rank)
  );

  // POINT LOOP
  logic issue_read;
  logic issue_write;
  logic issue_level;
  logic issue_last;
  tag_t point_tag;
  logic wr_last;
  logic last_issued;

  thn_seq_point u_point (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_enable     (point_enable),
      .i_stop       (point_stop),
      .i_kind       (step.kind),
      .i_settle     (i_cfg.profile[step.profile].settle),
      .i_bursts     (step.bursts),
      .i_wait_cyc   (entry.wait_cyc),
      .i_rd_timeout (i_cfg.rd_timeout),
      .i_gnt        (i_trn_gnt),
      .i_timer      (i_timer),
      .o_timer_load (point_timer_load),
      .o_timer_value(point_timer_value),
      .i_point_tag  (i_point_tag),
      .i_point_req  (i_point_req),
      .i_point_valid(i_point_valid),
      .o_point_start(o_point_start),
      .o_issue_read (issue_read),
      .o_issue_write(issue_write),
      .o_issue_level(issue_level),
      .o_issue_last (issue_last),
      .o_tag        (point_tag),
      .i_wr_last    (wr_last),
      .i_last_issued(last_issued),
      .o_idle       (point_idle),
      .o_timeout    (point_timeout),
      .o_wait       (point_wait)
  );

  // ISSUE AND DELAY LINE
  thn_seq_issue u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_issue_read    (issue_read),
      .i_issue_write   (issue_write),
      .i_issue_level   (issue_level),
      .i_issue_last    (issue_last),
      .i_tag           (point_tag),
      .i_lanes         (issue_lanes),
      .i_data_lat      (entry.data_lat),
      .o_rd_issue_valid(o_rd_issue_valid),
      .o_rd_issue      (o_rd_issue),
      .o_wr_burst      (o_wr_burst),
      .o_raw_req       (o_raw_req),
      .o_wr_last       (wr_last),
      .o_last_issued   (last_issued),
      .o_line_busy     (line_busy)
  );

  // COMMAND FRAMES
  logic       frame_issue;
  logic [1:0] frame_sel;

  assign frame_issue = issue_cmd || issue_read || issue_write || issue_level;
  assign o_ca_next   = issue_level && step.kind == STEP_CA_TRAIN;

  always_comb begin
    frame_sel = FRAME_ENTRY;
    if (issue_write) begin
      frame_sel = FRAME_AUX;
    end else if (o_ca_next) begin
      frame_sel = FRAME_PATTERN;
    end
  end

  logic [NUM_CHANNELS-1:0]                          ca_valid;
  logic [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] ca_cs;

  thn_seq_ca #(
      .NUM_RANKS(NUM_RANKS)
  ) u_ca (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_frame      (entry.frame),
      .i_mask       (entry.aux),
      .i_op_src     (entry.op_src),
      .i_cs_ck      (entry.cs_ck),
      .i_frame_sel  (frame_sel),
      .i_pat_frame  (i_pat_ca_frame),
      .i_issue      (frame_issue),
      .i_deposit    (issue_cmd),
      .i_rank       (rank),
      .i_chan_mask  (chans),
      .i_live_wvref (i_live_wvref),
      .i_trial_wvref(i_trial_wvref),
      .o_ca_frame   (o_ca_frame),
      .o_ca_cs      (ca_cs),
      .o_ca_valid   (ca_valid)
  );

  always_comb begin
    o_ca_valid = '0;
    o_ca_cs    = '0;
    if (fresh) begin
      o_ca_valid = ca_valid;
      o_ca_cs    = ca_cs;
    end
  end

  assign o_mrr_valid = mrr_valid && fresh;

  // OUTPUTS
  assign o_bus_held = o_trn_req && i_trn_gnt;
  assign o_step = step;

  assign o_search_active = search_active || o_step_abort || o_point_start || o_rd_issue_valid
                        || line_busy;

  // The clock stops while the sequencer waits only for the grant. The grant
  // itself reopens it, through o_busy. It also stops while the walk waits for
  // the timer, an MRR beat, the search unit or an abort, which thn_pm turns
  // into wake reasons.
  logic other_work;

  assign other_work = mrr_work || tbl_pending || o_tbl_ack || pulse_busy || o_point_start
                   || o_rd_issue_valid || line_busy;
  assign o_busy = (active && !parked && !walk_wait) || other_work;
  assign o_sleep = active && !parked && walk_wait && !other_work;

  // The walk and the point loop never load the timer in the same cycle.
  assign o_timer_load = walk_timer_load || point_timer_load;
  assign o_timer_value = walk_timer_load ? walk_timer_value : point_timer_value;

  always_comb begin
    o_status           = '0;
    o_status.passed    = passed;
    o_status.err_pin   = err_pin;
    o_status.err_entry = err_entry;
    o_status.err_cause = err_cause;
    o_status.entry     = pc;
    o_status.aborted   = aborted;
    o_status.bus_held  = o_bus_held;
    o_status.busy      = active;
  end

  // Reserved table bits
  logic unused_entry;
  assign unused_entry = ^{entry.rsvd3, entry.rsvd2, entry.rsvd1};

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_seq_frame_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ca_valid != '0) |-> o_bus_held);

  thn_seq_read_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_issue_valid |-> o_search_active && o_bus_held);

  thn_seq_data_in_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_burst != '0 || o_raw_req != '0) |-> o_search_active && o_bus_held);

  thn_seq_one_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_point_req |-> point_idle);

  thn_seq_busy_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_status.busy |-> o_busy || parked || o_sleep);

  thn_seq_no_frame_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_issue |-> o_busy && !o_sleep);

  // A pulse register is cleared by an edge before the stamp can wrap.
  logic [MRR_TIME_W-1:0] since_edge;

  assign since_edge = i_time_lag - edge_time_r;

  thn_seq_pulse_cleared_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ca_valid != '0 || mrr_valid) |-> since_edge < MRR_TIME_W'(unsigned'(2 ** 17)));

  thn_seq_timer_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walk_timer_load && point_timer_load));

  thn_seq_search_covered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_step_start || o_step_abort || o_point_start) |-> o_search_active && o_busy);

  thn_seq_parked_on_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parked |-> o_trn_req != i_trn_gnt);

  thn_seq_save_reload_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_save_req && o_reload_req));
`endif

endmodule
