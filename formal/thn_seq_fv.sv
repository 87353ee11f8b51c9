// Formal harness of thn_seq at one rank: frames under the grant, exit before release.
module thn_seq_fv
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_start,
    input logic i_abort,
    input logic i_resume,
    input logic i_switch_abort,
    input logic i_sub_req,
    input tbl_idx_t i_sub_idx,
    input logic i_sub_remeasure,
    input logic i_nudge_walk,
    input logic i_retrain_start,
    input logic i_tbl_req,
    input logic i_tbl_we,
    input tbl_idx_t i_tbl_addr,
    input logic [TBL_W-1:0] i_tbl_wdata,
    input logic i_trn_gnt,
    input ca_frame_t [NUM_CHANNELS-1:0] i_pat_ca_frame,
    input logic i_point_req,
    input tag_t i_point_tag,
    input logic i_point_valid,
    input logic i_step_done,
    input logic i_step_ok,
    input logic [3:0] i_step_cause,
    input pin_t i_step_pin,
    input logic i_vref_set_req,
    input vref_t [NUM_LANES-1:0] i_trial_wvref,
    input lane_mask_t i_rd_pending,
    input logic i_stray_read,
    input lane_mask_t i_rd_valid,
    input lane_mask_t i_rd_capture,
    input logic [NUM_LANES-1:0][7:0] i_rd_ui0,
    input logic i_save_done,
    input logic i_reload_done,
    input logic i_fsp_live_valid,
    input logic i_lp_active,
    input vref_t [NUM_RANKS-1:0][NUM_LANES-1:0] i_live_wvref
);

  // START IN RESET
  logic init = 1'b1;
  always_ff @(posedge i_clk) init <= 1'b0;

  // DUT
  seq_status_t status;
  logic done;
  logic error;
  logic busy;
  logic search_active;
  logic bus_held;
  logic sub_done;
  logic tbl_ack;
  logic tbl_err;
  logic [TBL_W-1:0] tbl_rdata;
  logic trn_req;
  ca_frame_t [NUM_CHANNELS-1:0] ca_frame;
  logic [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] ca_cs;
  logic [NUM_CHANNELS-1:0] ca_valid;
  lane_mask_t wr_burst;
  lane_mask_t raw_req;
  logic ca_next;
  step_t step;
  logic step_start;
  logic step_abort;
  logic point_start;
  logic vref_set_done;
  logic rd_issue_valid;
  rd_issue_t rd_issue;
  logic mrr_valid;
  logic [7:0] mrr_data;
  logic [1:0] mrr_dst;
  lane_t mrr_lane;
  rank_t mrr_rank;
  logic save_req;
  logic reload_req;

  thn_seq #(
      .NUM_RANKS(NUM_RANKS)
  ) u_seq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n && !init),
      .i_cfg(i_cfg),
      .i_start(i_start),
      .i_abort(i_abort),
      .i_resume(i_resume),
      .i_switch_abort(i_switch_abort),
      .o_status(status),
      .o_done(done),
      .o_error(error),
      .o_busy(busy),
      .o_search_active(search_active),
      .o_bus_held(bus_held),
      .i_sub_req(i_sub_req),
      .i_sub_idx(i_sub_idx),
      .i_sub_remeasure(i_sub_remeasure),
      .i_nudge_walk(i_nudge_walk),
      .o_sub_done(sub_done),
      .i_retrain_start(i_retrain_start),
      .i_tbl_req(i_tbl_req),
      .i_tbl_we(i_tbl_we),
      .i_tbl_addr(i_tbl_addr),
      .i_tbl_wdata(i_tbl_wdata),
      .o_tbl_ack(tbl_ack),
      .o_tbl_err(tbl_err),
      .o_tbl_rdata(tbl_rdata),
      .o_trn_req(trn_req),
      .i_trn_gnt(i_trn_gnt),
      .o_ca_frame(ca_frame),
      .o_ca_cs(ca_cs),
      .o_ca_valid(ca_valid),
      .o_wr_burst(wr_burst),
      .o_raw_req(raw_req),
      .i_pat_ca_frame(i_pat_ca_frame),
      .o_ca_next(ca_next),
      .o_step(step),
      .o_step_start(step_start),
      .o_step_abort(step_abort),
      .i_point_req(i_point_req),
      .i_point_tag(i_point_tag),
      .o_point_start(point_start),
      .i_point_valid(i_point_valid),
      .i_step_done(i_step_done),
      .i_step_ok(i_step_ok),
      .i_step_cause(i_step_cause),
      .i_step_pin(i_step_pin),
      .i_vref_set_req(i_vref_set_req),
      .i_trial_wvref(i_trial_wvref),
      .o_vref_set_done(vref_set_done),
      .o_rd_issue_valid(rd_issue_valid),
      .o_rd_issue(rd_issue),
      .i_rd_pending(i_rd_pending),
      .i_stray_read(i_stray_read),
      .i_rd_valid(i_rd_valid),
      .i_rd_capture(i_rd_capture),
      .i_rd_ui0(i_rd_ui0),
      .o_mrr_valid(mrr_valid),
      .o_mrr_data(mrr_data),
      .o_mrr_dst(mrr_dst),
      .o_mrr_lane(mrr_lane),
      .o_mrr_rank(mrr_rank),
      .o_save_req(save_req),
      .i_save_done(i_save_done),
      .o_reload_req(reload_req),
      .i_reload_done(i_reload_done),
      .i_fsp_live_valid(i_fsp_live_valid),
      .i_lp_active(i_lp_active),
      .i_live_wvref(i_live_wvref)
  );

  // HISTORY
  logic trn_req_q;
  logic trn_gnt_q;
  logic req_due_q;  // a taken run was in SEQ_REQ without its request and not stopped
  logic aborted_step;  // abort during a search step that has an exit
  logic exit_started;
  logic exit_closed;

  logic in_exit;
  logic walk_leaves_exit;
  logic exit_cause;

  // The walk, which runs the search steps and their exit sub-sequences
  assign in_exit = u_seq.u_ctrl.u_walk.in_exit_r;
  assign walk_leaves_exit = in_exit && u_seq.u_ctrl.state_r != SEQ_RELEASE
      && u_seq.u_ctrl.walk_state_nxt == SEQ_RELEASE && i_rst_n && !init;
  assign exit_cause = (u_seq.u_ctrl.state_r == SEQ_DECODE
      && u_seq.u_ctrl.u_walk.i_entry.kind == STEP_END) || u_seq.exit_fail
      || u_seq.u_ctrl.u_walk.fsm_err || u_seq.u_ctrl.u_walk.i_mrr_timeout;

  always_ff @(posedge i_clk) begin
    trn_req_q <= trn_req;
    trn_gnt_q <= i_trn_gnt;
    req_due_q <= u_seq.u_ctrl.state_r == SEQ_REQ && !trn_req && !u_seq.u_ctrl.i_halt
        && !u_seq.u_ctrl.abort_in && i_rst_n && !init;
    if (init || !i_rst_n || u_seq.u_ctrl.state_r == SEQ_IDLE) begin
      aborted_step <= 1'b0;
      exit_started <= 1'b0;
      exit_closed  <= 1'b0;
    end else begin
      if (u_seq.stop_abort && u_seq.u_ctrl.u_walk.search_active_r && !in_exit
          && !u_seq.u_ctrl.u_walk.step_r.remeasure) begin
        aborted_step <= 1'b1;
      end
      if (aborted_step && in_exit) begin
        exit_started <= 1'b1;
      end
      if (exit_started && walk_leaves_exit) begin
        exit_closed <= 1'b1;
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!init) begin
      // The controller grants only a request, holds the grant while the
      // request stays, and drops it after the request
      assume (!(i_trn_gnt && !trn_gnt_q) || trn_req);
      assume (!(trn_gnt_q && trn_req_q && trn_req) || i_trn_gnt);

      // A search unit asks for a point only while the point stage is idle,
      // and never in the cycle it reports its step done or asks for a Vref
      // set
      assume (!i_point_req || u_seq.point_idle);
      assume (!(i_point_req && (i_step_done || i_vref_set_req)));

      // The set-point store answers only its requests
      assume (!i_save_done || save_req);
      assume (!i_reload_done || reload_req);
    end
  end

  // PROPERTIES
  always @(posedge i_clk) begin
    if (!init && i_rst_n) begin
      // Frames, write bursts and raw requests only while the bus is granted
      assert (ca_valid == '0 || (trn_req && i_trn_gnt));
      assert ((wr_burst == '0 && raw_req == '0) || (trn_req && i_trn_gnt));

      // After an abort in a search step the bus is released only once the
      // exit sub-sequence has run, and an exit ends only at its END, on a
      // failure or on an illegal entry
      assert (!(trn_req_q && !trn_req && aborted_step) || exit_closed);
      assert (!walk_leaves_exit || exit_cause);

      // A run that has been taken raises its bus request in the next cycle,
      // whatever the low-power input does from its take cycle on
      assert (!req_due_q || trn_req);

      // The depth reaches a release after an aborted search step
      cover (trn_req_q && !trn_req && aborted_step && exit_closed);
    end
  end

endmodule
