// Unit testbench of the training sequencer.
module tb_seq
  import thn_pkg::*;
  import seq_ref_pkg::*;
#(
    parameter int NUM_RANKS = 2
);

  localparam int RD_TIMEOUT = 48;
  localparam int RUN_LIMIT = 20000;
  localparam int EXIT_BASE = 96;
  localparam int VSET_BASE = 100;  // one Vref-set run of up to three entries per profile

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n;
  logic   clk_dut;
  longint now = 0;

  always #1 clk = ~clk;

  always @(posedge clk) now <= now + 1;

  // DUT PORTS
  cfg_t                                                    cfg;
  logic                                                    i_start;
  logic                                                    i_abort;
  logic                                                    i_resume;
  logic                                                    i_switch_abort;
  seq_status_t                                             o_status;
  logic                                                    o_done;
  logic                                                    o_error;
  logic                                                    o_busy;
  logic                                                    o_search_active;
  logic                                                    o_bus_held;
  logic                                                    i_sub_req;
  tbl_idx_t                                                i_sub_idx;
  logic                                                    o_sub_done;
  logic                                                    i_tbl_req;
  logic                                                    i_tbl_we;
  tbl_idx_t                                                i_tbl_addr;
  logic        [       TBL_W-1:0]                          i_tbl_wdata;
  logic                                                    o_tbl_ack;
  logic                                                    o_tbl_err;
  logic        [       TBL_W-1:0]                          o_tbl_rdata;
  logic                                                    o_trn_req;
  logic                                                    i_trn_gnt;
  ca_frame_t   [NUM_CHANNELS-1:0]                          o_ca_frame;
  logic        [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] o_ca_cs;
  logic        [NUM_CHANNELS-1:0]                          o_ca_valid;
  lane_mask_t                                              o_wr_burst;
  lane_mask_t                                              o_raw_req;
  step_t                                                   o_step;
  logic                                                    o_step_start;
  logic                                                    o_step_abort;
  logic                                                    i_point_req;
  tag_t                                                    i_point_tag;
  logic                                                    o_point_start;
  logic                                                    i_point_valid;
  logic                                                    i_step_done;
  logic                                                    i_step_ok;
  logic        [             3:0]                          i_step_cause;
  pin_t                                                    i_step_pin;
  vref_t       [   NUM_LANES-1:0]                          i_trial_wvref;
  logic                                                    o_vref_set_done;
  logic                                                    o_rd_issue_valid;
  rd_issue_t                                               o_rd_issue;
  lane_mask_t                                              i_rd_pending;
  logic                                                    i_stray_read;
  lane_mask_t                                              i_rd_valid;
  lane_mask_t                                              i_rd_capture;
  logic        [   NUM_LANES-1:0][          7:0]           i_rd_ui0;
  logic                                                    o_mrr_valid;
  logic        [             7:0]                          o_mrr_data;
  logic        [             1:0]                          o_mrr_dst;
  logic                                                    i_lp_active;
  vref_t       [   NUM_RANKS-1:0][NUM_LANES-1:0]           i_live_wvref;
  ca_frame_t   [NUM_CHANNELS-1:0]                          i_pat_ca_frame;
  logic                                                    o_ca_next;
  logic                                                    o_save_req;
  logic                                                    i_save_done;
  logic                                                    o_reload_req;
  logic                                                    i_reload_done;
  logic                                                    i_fsp_live_valid;
  logic                                                    i_sub_remeasure;
  logic                                                    i_nudge_walk;
  logic                                                    i_retrain_start;
  logic                                                    i_vref_set_req;
  lane_t                                                   o_mrr_lane;
  rank_t                                                   o_mrr_rank;

  // CLOCK GATE AND WAKE TIMER, as the power manager wires them
  logic                                                    wake;
  logic                                                    seq_enable;
  logic                                                    o_sleep;
  lane_mask_t                                              o_mrr_owed;
  logic                                                    o_mrr_due;
  logic        [            15:0]                          timer;
  logic                                                    o_timer_load;
  logic        [            15:0]                          o_timer_value;
  logic        [  MRR_TIME_W-1:0]                          time_now;
  logic        [  MRR_TIME_W-1:0]                          time_lag;
  logic                                                    search_event;

  assign wake = i_start | i_resume | i_tbl_req | (i_sub_req & ~o_status.busy) | i_retrain_start;
  assign search_event = i_point_req | i_point_valid | i_step_done | i_vref_set_req | i_stray_read;

  thn_seq_wake u_wake (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_wake       (wake),
      .i_abort      (i_abort | i_switch_abort),
      .i_busy       (o_busy),
      .i_event      (search_event),
      .i_mrr_due    (o_mrr_due),
      .i_nudge_walk (i_nudge_walk),
      .i_mrr_owed   (o_mrr_owed),
      .i_rd_valid   (i_rd_valid),
      .i_rd_capture (i_rd_capture),
      .o_enable     (seq_enable),
      .i_sleep      (o_sleep),
      .i_timer_load (o_timer_load),
      .i_timer_value(o_timer_value),
      .o_timer      (timer),
      .o_time       (time_now),
      .o_time_lag   (time_lag)
  );

  thn_clkgate u_gate (
      .i_clk    (clk),
      .i_en     (seq_enable | !rst_n),
      .i_test_en(1'b0),
      .o_clk    (clk_dut)
  );

  // Cycles with the sequencer clock open, from the last clear
  longint clock_cycles = 0;
  longint clock_window = 0;

  always @(posedge clk) begin
    clock_window <= clock_window + 1;
    if (seq_enable) clock_cycles <= clock_cycles + 1;
  end

  thn_seq #(
      .NUM_RANKS(NUM_RANKS)
  ) u_dut (
      .i_clk           (clk_dut),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_start         (i_start),
      .i_abort         (i_abort),
      .i_resume        (i_resume),
      .i_switch_abort  (i_switch_abort),
      .o_status        (o_status),
      .o_done          (o_done),
      .o_error         (o_error),
      .o_busy          (o_busy),
      .o_search_active (o_search_active),
      .o_bus_held      (o_bus_held),
      .i_sub_req       (i_sub_req),
      .i_sub_idx       (i_sub_idx),
      .i_sub_remeasure (i_sub_remeasure),
      .i_nudge_walk    (i_nudge_walk),
      .o_sub_done      (o_sub_done),
      .i_retrain_start (i_retrain_start),
      .i_tbl_req       (i_tbl_req),
      .i_tbl_we        (i_tbl_we),
      .i_tbl_addr      (i_tbl_addr),
      .i_tbl_wdata     (i_tbl_wdata),
      .o_tbl_ack       (o_tbl_ack),
      .o_tbl_err       (o_tbl_err),
      .o_tbl_rdata     (o_tbl_rdata),
      .o_trn_req       (o_trn_req),
      .i_trn_gnt       (i_trn_gnt),
      .o_ca_frame      (o_ca_frame),
      .o_ca_cs         (o_ca_cs),
      .o_ca_valid      (o_ca_valid),
      .o_wr_burst      (o_wr_burst),
      .o_raw_req       (o_raw_req),
      .i_pat_ca_frame  (i_pat_ca_frame),
      .o_ca_next       (o_ca_next),
      .o_step          (o_step),
      .o_step_start    (o_step_start),
      .o_step_abort    (o_step_abort),
      .i_point_req     (i_point_req),
      .i_point_tag     (i_point_tag),
      .o_point_start   (o_point_start),
      .i_point_valid   (i_point_valid),
      .i_step_done     (i_step_done),
      .i_step_ok       (i_step_ok),
      .i_step_cause    (i_step_cause),
      .i_step_pin      (i_step_pin),
      .i_vref_set_req  (i_vref_set_req),
      .i_trial_wvref   (i_trial_wvref),
      .o_vref_set_done (o_vref_set_done),
      .o_rd_issue_valid(o_rd_issue_valid),
      .o_rd_issue      (o_rd_issue),
      .i_rd_pending    (i_rd_pending),
      .i_stray_read    (i_stray_read),
      .i_rd_valid      (i_rd_valid),
      .i_rd_capture    (i_rd_capture),
      .i_rd_ui0        (i_rd_ui0),
      .o_mrr_valid     (o_mrr_valid),
      .o_mrr_data      (o_mrr_data),
      .o_mrr_dst       (o_mrr_dst),
      .o_mrr_lane      (o_mrr_lane),
      .o_mrr_rank      (o_mrr_rank),
      .o_save_req      (o_save_req),
      .i_save_done     (i_save_done),
      .o_reload_req    (o_reload_req),
      .i_reload_done   (i_reload_done),
      .i_fsp_live_valid(i_fsp_live_valid),
      .i_lp_active     (i_lp_active),
      .i_live_wvref    (i_live_wvref),
      .o_sleep         (o_sleep),
      .o_mrr_owed      (o_mrr_owed),
      .o_mrr_due       (o_mrr_due),
      .i_timer         (timer),
      .o_timer_load    (o_timer_load),
      .o_timer_value   (o_timer_value),
      .i_time          (time_now),
      .i_time_lag      (time_lag)
  );

  // UNGATED REFERENCE
  // A second sequencer on the free-running clock sees the same inputs. Every
  // output of the gated one must match it in every cycle, so sleeping never
  // moves a frame, a pulse or a value.
  seq_status_t                                             ref_status;
  logic                                                    ref_done;
  logic                                                    ref_error;
  logic                                                    ref_search_active;
  logic                                                    ref_bus_held;
  logic                                                    ref_sub_done;
  logic                                                    ref_tbl_ack;
  logic                                                    ref_tbl_err;
  logic        [       TBL_W-1:0]                          ref_tbl_rdata;
  logic                                                    ref_trn_req;
  ca_frame_t   [NUM_CHANNELS-1:0]                          ref_ca_frame;
  logic        [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] ref_ca_cs;
  logic        [NUM_CHANNELS-1:0]                          ref_ca_valid;
  lane_mask_t                                              ref_wr_burst;
  lane_mask_t                                              ref_raw_req;
  logic                                                    ref_ca_next;
  step_t                                                   ref_step;
  logic                                                    ref_step_start;
  logic                                                    ref_step_abort;
  logic                                                    ref_point_start;
  logic                                                    ref_vref_set_done;
  logic                                                    ref_rd_issue_valid;
  rd_issue_t                                               ref_rd_issue;
  logic                                                    ref_mrr_valid;
  logic        [             7:0]                          ref_mrr_data;
  logic        [             1:0]                          ref_mrr_dst;
  lane_t                                                   ref_mrr_lane;
  rank_t                                                   ref_mrr_rank;
  logic                                                    ref_save_req;
  logic                                                    ref_reload_req;
  logic                                                    ref_busy;
  logic                                                    ref_sleep;
  lane_mask_t                                              ref_mrr_owed;
  logic                                                    ref_mrr_due;
  logic        [            15:0]                          ref_timer;
  logic                                                    ref_timer_load;
  logic        [            15:0]                          ref_timer_value;
  logic        [  MRR_TIME_W-1:0]                          ref_time;
  logic        [  MRR_TIME_W-1:0]                          ref_time_lag;
  logic                                                    ref_enable;

  thn_seq_wake u_ref_wake (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_wake       (1'b0),
      .i_abort      (i_abort | i_switch_abort),
      .i_busy       (1'b1),
      .i_event      (1'b0),
      .i_mrr_due    (1'b0),
      .i_nudge_walk (i_nudge_walk),
      .i_mrr_owed   ('0),
      .i_rd_valid   ('0),
      .i_rd_capture ('0),
      .o_enable     (ref_enable),
      .i_sleep      (1'b0),
      .i_timer_load (ref_timer_load),
      .i_timer_value(ref_timer_value),
      .o_timer      (ref_timer),
      .o_time       (ref_time),
      .o_time_lag   (ref_time_lag)
  );

  thn_seq #(
      .NUM_RANKS(NUM_RANKS)
  ) u_ref (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_start         (i_start),
      .i_abort         (i_abort),
      .i_resume        (i_resume),
      .i_switch_abort  (i_switch_abort),
      .o_status        (ref_status),
      .o_done          (ref_done),
      .o_error         (ref_error),
      .o_busy          (ref_busy),
      .o_search_active (ref_search_active),
      .o_bus_held      (ref_bus_held),
      .i_sub_req       (i_sub_req),
      .i_sub_idx       (i_sub_idx),
      .i_sub_remeasure (i_sub_remeasure),
      .i_nudge_walk    (i_nudge_walk),
      .o_sub_done      (ref_sub_done),
      .i_retrain_start (i_retrain_start),
      .i_tbl_req       (i_tbl_req),
      .i_tbl_we        (i_tbl_we),
      .i_tbl_addr      (i_tbl_addr),
      .i_tbl_wdata     (i_tbl_wdata),
      .o_tbl_ack       (ref_tbl_ack),
      .o_tbl_err       (ref_tbl_err),
      .o_tbl_rdata     (ref_tbl_rdata),
      .o_trn_req       (ref_trn_req),
      .i_trn_gnt       (i_trn_gnt),
      .o_ca_frame      (ref_ca_frame),
      .o_ca_cs         (ref_ca_cs),
      .o_ca_valid      (ref_ca_valid),
      .o_wr_burst      (ref_wr_burst),
      .o_raw_req       (ref_raw_req),
      .i_pat_ca_frame  (i_pat_ca_frame),
      .o_ca_next       (ref_ca_next),
      .o_step          (ref_step),
      .o_step_start    (ref_step_start),
      .o_step_abort    (ref_step_abort),
      .i_point_req     (i_point_req),
      .i_point_tag     (i_point_tag),
      .o_point_start   (ref_point_start),
      .i_point_valid   (i_point_valid),
      .i_step_done     (i_step_done),
      .i_step_ok       (i_step_ok),
      .i_step_cause    (i_step_cause),
      .i_step_pin      (i_step_pin),
      .i_vref_set_req  (i_vref_set_req),
      .i_trial_wvref   (i_trial_wvref),
      .o_vref_set_done (ref_vref_set_done),
      .o_rd_issue_valid(ref_rd_issue_valid),
      .o_rd_issue      (ref_rd_issue),
      .i_rd_pending    (i_rd_pending),
      .i_stray_read    (i_stray_read),
      .i_rd_valid      (i_rd_valid),
      .i_rd_capture    (i_rd_capture),
      .i_rd_ui0        (i_rd_ui0),
      .o_mrr_valid     (ref_mrr_valid),
      .o_mrr_data      (ref_mrr_data),
      .o_mrr_dst       (ref_mrr_dst),
      .o_mrr_lane      (ref_mrr_lane),
      .o_mrr_rank      (ref_mrr_rank),
      .o_save_req      (ref_save_req),
      .i_save_done     (i_save_done),
      .o_reload_req    (ref_reload_req),
      .i_reload_done   (i_reload_done),
      .i_fsp_live_valid(i_fsp_live_valid),
      .i_lp_active     (i_lp_active),
      .i_live_wvref    (i_live_wvref),
      .o_sleep         (ref_sleep),
      .o_mrr_owed      (ref_mrr_owed),
      .o_mrr_due       (ref_mrr_due),
      .i_timer         (ref_timer),
      .o_timer_load    (ref_timer_load),
      .o_timer_value   (ref_timer_value),
      .i_time          (ref_time),
      .i_time_lag      (ref_time_lag)
  );

  int ref_mismatches = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (ref_status != o_status || ref_done != o_done || ref_error != o_error
          || ref_search_active != o_search_active || ref_bus_held != o_bus_held
          || ref_sub_done != o_sub_done || ref_tbl_ack != o_tbl_ack || ref_tbl_err != o_tbl_err
          || (o_tbl_ack && !o_tbl_err && !i_tbl_we && ref_tbl_rdata != o_tbl_rdata) || ref_trn_req != o_trn_req
          || ref_ca_valid != o_ca_valid || (o_ca_valid != '0 && ref_ca_frame != o_ca_frame)
          || ref_ca_cs != o_ca_cs || ref_wr_burst != o_wr_burst || ref_raw_req != o_raw_req
          || ref_ca_next != o_ca_next || ref_step != o_step || ref_step_start != o_step_start
          || ref_step_abort != o_step_abort || ref_point_start != o_point_start
          || ref_vref_set_done != o_vref_set_done || ref_rd_issue_valid != o_rd_issue_valid
          || (o_rd_issue_valid && ref_rd_issue != o_rd_issue) || ref_mrr_valid != o_mrr_valid
          || (o_mrr_valid && {ref_mrr_data, ref_mrr_dst, ref_mrr_lane, ref_mrr_rank}
              != {o_mrr_data, o_mrr_dst, o_mrr_lane, o_mrr_rank})
          || ref_save_req != o_save_req || ref_reload_req != o_reload_req) begin
        ref_mismatches++;
        if (ref_mismatches <= 5) begin
          $display("cycle %0d: gated sequencer differs from the ungated one (state %0d, %0d)", now,
                   u_dut.u_ctrl.state_r, u_ref.u_ctrl.state_r);
        end
      end
    end
  end

  // CHECK BOOKKEEPING
  int    errors = 0;
  int    checks = 0;
  string reasons[$];

  function automatic void fail(string message);
    errors++;
    if (reasons.size() < 40) reasons.push_back($sformatf("cycle %0d: %s", now, message));
  endfunction

  function automatic void expect_eq(longint got, longint want, string what);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  // MODEL AND EXPECTATIONS
  seq_model model;

  typedef struct {
    logic [7:0] data;
    logic [1:0] dst;
    int         lane;
    int         rank;
  } mrr_exp_t;

  // Abort requests, one counter per requesting block, so i_abort has one driver
  int        eye_aborts = 0;
  int        eye_switches = 0;
  int        cmd_aborts = 0;
  int        cmd_switches = 0;
  int        test_aborts = 0;
  int        late_aborts = 0;
  int        abort_delay = 0;  // cycles from the frame that aborts to the abort
  int        aborts_done = 0;
  int        switches_done = 0;
  bit        switch_hold = 1'b0;
  int        run_id = 0;

  cmd_exp_t  exp_cmds                                                         [$];
  step_exp_t exp_steps                                                        [$];
  eye_plan_t exp_plans                                                        [$];
  mrr_exp_t  exp_mrr                                                          [$];
  bit        abort_expected;  // an o_step_abort is due in the running step
  bit        drain_check;  // the next command frame must find no read pending
  bit        drain_cut;  // a frame left after a drain that gave up on beats
  event      first_cmd_seen;

  // COMMAND GRANT, random delays, held while requested
  int        gnt_delay;
  bit        gnt_block = 1'b0;  // the controller withholds the grant

  always @(posedge clk) begin
    if (!rst_n) begin
      i_trn_gnt <= 1'b0;
      gnt_delay <= $urandom_range(0, 6);
    end else if (o_trn_req != i_trn_gnt && !(gnt_block && o_trn_req)) begin
      if (gnt_delay == 0) begin
        i_trn_gnt <= o_trn_req;
        gnt_delay <= $urandom_range(0, 6);
      end else begin
        gnt_delay <= gnt_delay - 1;
      end
    end
  end

  // READ AND MRR BEATS
  typedef struct {
    longint     at;
    logic [7:0] data;
    bit         capture;
    bit         is_read;
  } beat_t;

  beat_t beats[NUM_LANES][$];
  int pending[NUM_LANES];
  longint last_mrr_at[NUM_LANES];  // MRR beats of a lane return in command order
  bit mrr_silent;  // the responder stopped answering MRR frames in this run

  function automatic bit reads_back();
    foreach (pending[lane]) if (pending[lane] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // The drain waits for the beats, but no longer than read timeout cycles
  // after the last read or raw request.
  function automatic bit drain_over(longint at);
    return reads_back() || at - last_read_at >= longint'(cfg.rd_timeout);
  endfunction

  function automatic bit add_beat(int lane, beat_t beat);
    int position;
    foreach (beats[lane][index]) if (beats[lane][index].at == beat.at) return 1'b0;
    position = beats[lane].size();
    while (position > 0 && beats[lane][position-1].at > beat.at) position--;
    beats[lane].insert(position, beat);
    if (beat.is_read) pending[lane]++;
    return 1'b1;
  endfunction

  // Beats are driven on the falling edge, after every rising-edge process
  // has scheduled its beats, so that a beat due in the next cycle is never
  // missed by the order in which the simulator runs those processes. The
  // counter has already moved to the next cycle there.
  always @(negedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      i_rd_valid[lane]   <= 1'b0;
      i_rd_capture[lane] <= 1'b0;
      i_rd_ui0[lane]     <= 8'($urandom);
      if (beats[lane].size() != 0 && beats[lane][0].at == now) begin
        i_rd_valid[lane]   <= 1'b1;
        i_rd_capture[lane] <= beats[lane][0].capture;
        i_rd_ui0[lane]     <= beats[lane][0].data;
        if (beats[lane][0].is_read) pending[lane]--;
        void'(beats[lane].pop_front());
      end
      while (beats[lane].size() != 0 && beats[lane][0].at < now) begin
        fail($sformatf("beat on lane %0d scheduled in the past", lane));
        void'(beats[lane].pop_front());
      end
      i_rd_pending[lane] <= pending[lane] != 0;
    end
  end

  // EYE AND COMPARE STUBS
  typedef enum int {
    EYE_IDLE,
    EYE_GAP,
    EYE_VSET,
    EYE_START,
    EYE_RESULT
  } eye_state_e;

  eye_state_e eye_state;
  eye_plan_t  plan;
  step_exp_t  step_now;
  tbl_entry_t step_entry;
  int         point_index;
  int         eye_delay;
  int         settle_now;
  longint     req_at;
  tag_t       tag_count;
  int         bursts_due;
  int         frames_seen;
  longint     last_read_at;  // last read frame or raw request of the point
  longint     last_point_frame_at;
  longint     last_wr_at;  // last write burst of the point
  int         point_latency;
  int         point_latency_min = 6;  // read beats of a point, cycles after each frame
  int         point_latency_max = 24;
  bit         point_issued;
  bit         result_sent;
  bit         vset_served;

  task automatic eye_on_step_start();
    if (exp_steps.size() == 0 || exp_plans.size() == 0) begin
      fail("unexpected o_step_start");
      eye_state <= EYE_IDLE;
      return;
    end
    step_now   = exp_steps.pop_front();
    plan       = exp_plans.pop_front();
    step_entry = model.table_copy[step_now.entry];
    expect_eq(o_step.entry, step_now.entry, "step entry");
    expect_eq(o_step.rank, step_now.rank, "step rank");
    expect_eq(o_step.lane_mask, step_now.lane_mask, "step lane mask");
    expect_eq(o_step.bursts, step_now.bursts, "step bursts");
    expect_eq(o_step.pattern, step_now.pattern, "step pattern");
    expect_eq(o_step.profile, step_now.profile, "step profile");
    expect_eq(o_step.kind, step_now.kind, "step kind");
    expect_eq(o_step.remeasure, step_now.remeasure, "step re-measure flag");
    settle_now = cfg.profile[step_now.profile].settle;
    if (settle_now < 4) settle_now = 4;
    bursts_due  = (step_now.bursts == 0) ? 1 : int'(step_now.bursts);
    point_index = 0;
    vset_served = 1'b0;
    eye_delay   = $urandom_range(0, 3);
    eye_state <= EYE_GAP;
    abort_expected = plan.abort_point != NO_POINT || plan.stray_point != NO_POINT
                   || plan.lost_point != NO_POINT || plan.vset_fail;
  endtask

  always @(posedge clk) begin
    i_point_req   <= 1'b0;
    i_step_done   <= 1'b0;
    i_stray_read  <= 1'b0;
    i_point_valid <= 1'b0;
    if (!rst_n) begin
      eye_state <= EYE_IDLE;
      tag_count <= 8'($urandom);
      i_vref_set_req <= 1'b0;
      abort_expected = 1'b0;
      point_issued   = 1'b0;
    end else begin
      if (o_vref_set_done && eye_state != EYE_VSET) fail("unexpected o_vref_set_done");
      if (o_step_abort) begin
        if (!abort_expected) fail("unexpected o_step_abort");
        abort_expected = 1'b0;
        drain_check    = 1'b1;
        point_issued   = 1'b0;
        i_vref_set_req <= 1'b0;
        eye_state <= EYE_IDLE;
      end else if (o_step_start) begin
        if (eye_state != EYE_IDLE) fail("o_step_start while a step runs");
        eye_on_step_start();
      end else begin
        case (eye_state)
          EYE_GAP: begin
            if (eye_delay != 0) begin
              // An abort in the cycle of the result is asked for one cycle ahead
              if (eye_delay == 1 && point_index == plan.points && plan.done_abort == 0) begin
                eye_aborts <= eye_aborts + 1;
              end
              eye_delay--;
            end else if (point_index == plan.vset_point && !vset_served) begin
              // Held until done, the way the eye holds it
              i_vref_set_req <= 1'b1;
              eye_state <= EYE_VSET;
            end else if (point_index == plan.points) begin
              i_step_done  <= 1'b1;
              i_step_ok    <= plan.ok;
              i_step_cause <= plan.ok ? CAUSE_NONE : plan.cause;
              i_step_pin   <= plan.ok ? pin_t'($urandom) : pin_t'(plan.pin);
              if (!plan.ok) drain_check = 1'b1;
              if (plan.done_abort == 1) eye_aborts <= eye_aborts + 1;
              eye_state <= EYE_IDLE;
            end else begin
              i_point_req <= 1'b1;
              i_point_tag <= tag_count;
              req_at       = now + 1;
              frames_seen  = 0;
              point_issued = 1'b0;
              result_sent  = 1'b0;
              eye_state <= EYE_START;
            end
          end
          EYE_VSET: begin
            if (o_vref_set_done) begin
              if (plan.vset_fail) fail("Vref-set run done although it should stop the step");
              i_vref_set_req <= 1'b0;
              vset_served = 1'b1;
              eye_delay   = $urandom_range(0, 3);
              eye_state <= EYE_GAP;
            end
          end
          EYE_START: begin
            if (o_point_start) begin
              expect_eq(now, req_at + settle_now + 1, "o_point_start cycle");
              if (point_index == plan.stray_point) i_stray_read <= 1'b1;
              if (point_index == plan.abort_point) begin
                if (plan.abort_switch) eye_switches <= eye_switches + 1;
                else eye_aborts <= eye_aborts + 1;
              end
              eye_state <= EYE_RESULT;
            end
          end
          EYE_RESULT: begin
            // Compare stub: one result once every read beat of the point is back.
            if (point_issued && reads_back() && !result_sent && point_index != plan.lost_point
                && point_index != plan.exact_point) begin
              i_point_valid <= 1'b1;
              result_sent = 1'b1;
            end
            if (point_issued && !result_sent && point_index == plan.exact_point
                && now + 1 == last_read_at + RD_TIMEOUT) begin
              if (!reads_back()) fail("exact-timeout point: beats still out");
              i_point_valid <= 1'b1;
              result_sent = 1'b1;
            end
            if (i_point_valid) begin
              tag_count <= tag_count + 1'b1;
              point_index++;
              point_issued = 1'b0;
              eye_delay    = $urandom_range(0, 4);
              if (point_index == plan.points && plan.done_abort == 0) begin
                eye_delay = $urandom_range(1, 4);
              end
              eye_state <= EYE_GAP;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // An abort asked for at a passing result reaches the sequencer in the
  // cycle of the result or in the cycle after, as planned.
  logic step_done_q;

  always @(posedge clk) begin
    if (rst_n && plan.done_abort != NO_POINT) begin
      if (i_step_done) expect_eq(i_abort, plan.done_abort == 0, "abort in the cycle of the result");
      if (step_done_q) expect_eq(i_abort, plan.done_abort == 1, "abort in the cycle after the result");
    end
    step_done_q <= i_step_done;
  end

  // CA PATTERN STUB, one new frame per channel on each o_ca_next. It runs on
  // the gated clock, as the pattern generator does.
  typedef ca_frame_t [NUM_CHANNELS-1:0] ca_set_t;
  ca_set_t ca_taken[$];

  always @(posedge clk_dut) begin
    if (!rst_n) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        i_pat_ca_frame[channel] <= CA_FRAME_W'($urandom);
      end
    end else if (o_ca_next) begin
      ca_set_t taken;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        taken[channel] = i_pat_ca_frame[channel];
        i_pat_ca_frame[channel] <= CA_FRAME_W'($urandom);
      end
      ca_taken.push_back(taken);
    end
  end

  // SET-POINT STORE STUB
  int saves_seen;
  int reloads_seen;
  int save_delay;
  int reload_delay;
  bit save_busy;
  bit reload_busy;
  bit presave_due;  // the next save must come before the bus request

  always @(posedge clk) begin
    i_save_done   <= 1'b0;
    i_reload_done <= 1'b0;
    if (!rst_n) begin
      save_busy   = 1'b0;
      reload_busy = 1'b0;
    end else begin
      if (o_save_req && !save_busy && !i_save_done) begin
        saves_seen++;
        save_busy  = 1'b1;
        save_delay = $urandom_range(0, 6);
        if (presave_due) begin
          if (o_trn_req) fail("save before a retrain after the bus request");
          presave_due = 1'b0;
        end
        if (o_search_active) fail("save during a search step");
        if (saves_seen == model.abort_after_save) begin
          save_delay = $urandom_range(3, 8);
          test_aborts <= test_aborts + 1;
        end
      end else if (save_busy) begin
        if (!o_save_req) fail("o_save_req dropped before i_save_done");
        if (save_delay == 0) begin
          i_save_done <= 1'b1;
          save_busy = 1'b0;
        end else begin
          save_delay--;
        end
      end
      if (o_reload_req && !reload_busy && !i_reload_done) begin
        reloads_seen++;
        reload_busy  = 1'b1;
        reload_delay = $urandom_range(0, 6);
        if (!drain_over(now)) fail("reload before the reads drained");
        if (o_search_active) fail("reload while trial codes may be driven");
      end else if (reload_busy) begin
        if (!o_reload_req) fail("o_reload_req dropped before i_reload_done");
        if (reload_delay == 0) begin
          i_reload_done <= 1'b1;
          reload_busy = 1'b0;
        end else begin
          reload_delay--;
        end
      end
      if (o_save_req && o_reload_req) fail("save and reload together");
      if (o_ca_valid != '0 && (o_save_req || o_reload_req)) fail("frame during a save or reload");
    end
  end

  // FRAME MONITOR
  longint last_frame_at;
  int     last_frame_wait;
  int     first_cmd_entry;  // STATUS.entry at the first command frame of a run
  bit     tbl_poke;

  function automatic logic [NUM_CHANNELS-1:0] chans_of(lane_mask_t lanes);
    logic [NUM_CHANNELS-1:0] chans;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      chans[channel] = lanes[2*channel] | lanes[2*channel+1];
    end
    return chans;
  endfunction

  task automatic check_cs(logic [NUM_CHANNELS-1:0] chans, int rank, logic [CS_W-1:0] cs);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int other = 0; other < NUM_RANKS; other++) begin
        expect_eq(o_ca_cs[channel][other], (chans[channel] && other == rank) ? cs : 2'b00,
                  $sformatf("CS channel %0d rank %0d", channel, other));
      end
    end
  endtask

  // Write data and raw requests the point frames call for
  typedef struct {
    longint at;
    bit     last;
  } due_t;

  due_t wr_due [$];
  due_t raw_due[$];

  function automatic lane_mask_t lanes_of(lane_mask_t step_lanes);
    logic       [NUM_CHANNELS-1:0] chans;
    lane_mask_t                    lanes;
    chans = chans_of(step_lanes);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      lanes[2*channel]   = chans[channel];
      lanes[2*channel+1] = chans[channel];
    end
    return lanes;
  endfunction

  function automatic bit level_kind(logic [3:0] kind);
    return kind == STEP_CA_TRAIN || kind == STEP_WCK_LVL;
  endfunction

  task automatic on_point_frame(longint at);
    logic       [NUM_CHANNELS-1:0] chans;
    lane_mask_t                    lanes;
    bit                            write_frame;
    int                            index;
    bit                            last;
    chans = chans_of(step_now.lane_mask);
    lanes = lanes_of(step_now.lane_mask);
    if (eye_state != EYE_START && eye_state != EYE_RESULT) begin
      fail("point frame outside a point");
      return;
    end
    write_frame = step_now.kind == STEP_WR_EYE && frames_seen < bursts_due;
    index = (step_now.kind == STEP_WR_EYE && !write_frame) ? frames_seen - bursts_due : frames_seen;
    last = index == bursts_due - 1;
    if (frames_seen == 0) begin
      if (!o_point_start) fail("first frame of a point without o_point_start");
      point_latency = $urandom_range(point_latency_min, point_latency_max);
    end else if (index == 0) begin
      // First read frame of a write-eye point
      if (at < last_wr_at + 1 + step_entry.wait_cyc + 1) begin
        fail($sformatf(
             "read frame %0d cycles after the last write burst, wait %0d",
             at - last_wr_at,
             step_entry.wait_cyc
             ));
      end
    end else begin
      expect_eq(at, last_point_frame_at + 1, "point frames back to back");
    end
    expect_eq(o_ca_valid, chans, "point frame channels");
    check_cs(chans, step_now.rank, step_entry.cs_ck);

    if (write_frame) begin
      due_t due;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (chans[channel]) expect_eq(o_ca_frame[channel], step_entry.aux, "write frame bits");
      end
      if (o_rd_issue_valid) fail("read issue with a write frame");
      due.at   = at + step_entry.data_lat;
      due.last = last;
      wr_due.push_back(due);
    end else if (level_kind(step_now.kind)) begin
      due_t due;
      if (step_now.kind == STEP_CA_TRAIN) begin
        if (ca_taken.size() == 0) begin
          fail("CA-training frame without o_ca_next");
        end else begin
          ca_set_t taken;
          taken = ca_taken.pop_front();
          for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
            if (chans[channel]) begin
              expect_eq(o_ca_frame[channel], taken[channel], "CA-training frame bits");
            end
          end
        end
      end else begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          if (chans[channel]) expect_eq(o_ca_frame[channel], step_entry.frame, "leveling frame");
        end
      end
      if (o_rd_issue_valid && !o_rd_issue.capture) fail("read issue with a leveling frame");
      due.at   = at + step_entry.data_lat;
      due.last = last;
      raw_due.push_back(due);
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (chans[channel]) expect_eq(o_ca_frame[channel], step_entry.frame, "read frame bits");
      end
      expect_eq(o_rd_issue_valid, 1, "read issue with the read frame");
      expect_eq(o_rd_issue.capture, 0, "read issue capture flag");
      expect_eq(o_rd_issue.lane_mask, lanes, "read issue lanes");
      expect_eq(o_rd_issue.tag, i_point_tag, "read issue tag");
      expect_eq(o_rd_issue.last, last, "read issue last");
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lanes[lane]) begin
          beat_t beat;
          beat.at      = at + point_latency;
          beat.data    = 8'($urandom);
          beat.capture = 1'b0;
          beat.is_read = 1'b1;
          if (!add_beat(lane, beat)) fail("read beats collide");
        end
      end
      last_read_at = at;
      if (last) point_issued = 1'b1;
    end
    frames_seen++;
    last_point_frame_at = at;
  endtask

  // Write bursts and raw requests, each exactly data latency after its frame
  task automatic check_delayed(longint at);
    lane_mask_t lanes;
    lanes = lanes_of(step_now.lane_mask);
    if (o_wr_burst != '0) begin
      if (wr_due.size() == 0) begin
        fail($sformatf("unexpected o_wr_burst, step kind %0d", step_now.kind));
      end else begin
        due_t due;
        due = wr_due.pop_front();
        expect_eq(at, due.at, "write burst cycle");
        expect_eq(o_wr_burst, lanes, "write burst lanes");
        if (due.last) last_wr_at = at;
      end
    end else if (wr_due.size() != 0 && wr_due[0].at <= at) begin
      fail("write burst missing");
      void'(wr_due.pop_front());
    end
    if (o_raw_req != '0) begin
      if (raw_due.size() == 0) begin
        fail("unexpected o_raw_req");
      end else begin
        due_t due;
        due = raw_due.pop_front();
        expect_eq(at, due.at, "raw request cycle");
        expect_eq(o_raw_req, lanes, "raw request lanes");
        expect_eq(o_rd_issue_valid, 1, "capture issue with the raw request");
        expect_eq(o_rd_issue.capture, 1, "capture issue flag");
        expect_eq(o_rd_issue.lane_mask, lanes, "capture issue lanes");
        expect_eq(o_rd_issue.tag, i_point_tag, "capture issue tag");
        expect_eq(o_rd_issue.last, due.last, "capture issue last");
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (lanes[lane]) begin
            beat_t beat;
            beat.at      = at + point_latency;
            beat.data    = 8'($urandom);
            beat.capture = 1'b1;
            beat.is_read = 1'b1;
            if (!add_beat(lane, beat)) fail("capture beats collide");
          end
        end
        last_read_at = at;
        if (due.last) point_issued = 1'b1;
      end
    end else begin
      if (raw_due.size() != 0 && raw_due[0].at <= at) begin
        fail("raw request missing");
        void'(raw_due.pop_front());
      end
      if (o_rd_issue_valid && o_rd_issue.capture) fail("capture issue without a raw request");
    end
  endtask

  task automatic on_cmd_frame(longint at);
    cmd_exp_t cmd;
    int       other;
    if (exp_cmds.size() == 0) begin
      fail($sformatf("unexpected command frame %h", o_ca_frame));
      return;
    end
    cmd = exp_cmds.pop_front();
    if (first_cmd_entry < 0) first_cmd_entry = o_status.entry;
    if (cmd.in_vset) begin
      if (eye_state != EYE_VSET) fail("Vref-set frame outside the run");
      if (!o_search_active) fail("Vref-set frame without the step's trial codes");
    end else if (eye_state == EYE_VSET) begin
      fail($sformatf("frame of entry %0d during a Vref-set run", cmd.entry));
    end
    if (drain_check) begin
      if (!drain_over(at)) fail("exit frame before the reads drained");
      if (!reads_back()) drain_cut = 1'b1;
      drain_check = 1'b0;
    end
    expect_eq(o_ca_valid, cmd.chans, $sformatf("entry %0d frame channels", cmd.entry));
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (cmd.chans[channel]) begin
        expect_eq(o_ca_frame[channel], cmd.frame[channel], $sformatf(
                  "entry %0d rank %0d channel %0d frame", cmd.entry, cmd.rank, channel));
      end
    end
    check_cs(cmd.chans, cmd.rank, cmd.cs);
    if (cmd.mrr && cmd.mrr_latency == MRR_DROP) mrr_silent = 1'b1;
    if (cmd.mrr && !mrr_silent) begin
      // Both lanes of every addressed channel answer, in the same cycle
      // unless each lane has its own latency.
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (cmd.chans[lane/2]) begin
          beat_t beat;
          beat.at = at + (model.lane_latencies ? model.lane_latency[lane] : cmd.mrr_latency);
          if (beat.at <= last_mrr_at[lane]) beat.at = last_mrr_at[lane] + 1;
          last_mrr_at[lane] = beat.at;
          beat.data    = 8'($urandom);
          beat.capture = 1'b0;
          beat.is_read = 1'b0;
          if (!add_beat(lane, beat)) fail("MRR beats collide");
          if (lane == cmd.mrr_lane && cmd.mrr_latency <= cmd.mrr_timeout && !cmd.optional) begin
            mrr_exp_t result;
            result.data = beat.data;
            result.dst  = cmd.mrr_dst;
            result.lane = cmd.mrr_lane;
            result.rank = cmd.rank;
            exp_mrr.push_back(result);
          end
        end
      end
      // Decoys that must be ignored: a raw capture on the MRR lane, a beat on another lane.
      if (cmd.mrr_latency > 2) begin
        beat_t decoy;
        decoy.at      = at + cmd.mrr_latency - 1;
        decoy.data    = 8'($urandom);
        decoy.capture = 1'b1;
        decoy.is_read = 1'b0;
        void'(add_beat(cmd.mrr_lane, decoy));
        decoy.at      = at + 1;
        decoy.capture = 1'b0;
        // Only on a lane that owes no beat, since beats return in command order.
        // With a wait of 0 the next frame may leave in the decoy's cycle and
        // make its lane owe a beat, which the block then takes by its count
        // (Specification, Frames and Mode-register reads).
        other         = (cmd.mrr_lane + 1 + $urandom_range(0, 6)) % NUM_LANES;
        if (beats[other].size() == 0 && cmd.wait_cyc != 0) void'(add_beat(other, decoy));
      end
    end
    if (cmd.abort_here) begin
      if (model.abort_switch) begin
        cmd_switches <= cmd_switches + 1;
      end else if (abort_delay != 0) begin
        int delay;
        delay = abort_delay;
        fork
          begin
            repeat (delay) @(posedge clk);
            late_aborts <= late_aborts + 1;
          end
        join_none
      end else begin
        cmd_aborts <= cmd_aborts + 1;
      end
    end
    last_frame_wait = cmd.wait_cyc;

    // Read timeout of the next MRR frame, written while this frame leaves
    foreach (exp_cmds[index]) begin
      if (exp_cmds[index].mrr) begin
        cfg.rd_timeout <= 16'(exp_cmds[index].mrr_timeout);
        break;
      end
    end
    ->first_cmd_seen;
  endtask

  always @(posedge clk) begin
    int asked;
    int switched;
    asked    = eye_aborts + cmd_aborts + test_aborts + late_aborts;
    switched = eye_switches + cmd_switches;
    i_abort <= asked != aborts_done;
    aborts_done <= asked;
    switches_done <= switched;
    if (switched != switches_done || switch_hold) i_switch_abort <= 1'b1;
    else if (!o_status.busy) i_switch_abort <= 1'b0;
  end

  logic   trn_req_q;
  logic   busy_q;
  logic   lp_active_q;
  longint busy_rise_at = -1;  // first cycle of the last run with STATUS.busy high
  longint req_rise_at = -1;  // first cycle of that run with o_trn_req high

  always @(posedge clk) begin
    trn_req_q   <= o_trn_req;
    busy_q      <= o_status.busy;
    lp_active_q <= i_lp_active;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (o_ca_valid != '0) begin
        longint at;
        at = now;
        if (!(o_trn_req && i_trn_gnt)) fail("frame without the bus");
        if (at < last_frame_at + last_frame_wait + 1) begin
          fail($sformatf(
               "frame %0d cycles after the previous one, wait was %0d",
               at - last_frame_at,
               last_frame_wait
               ));
        end
        last_frame_wait = 0;
        if ((eye_state == EYE_START || eye_state == EYE_RESULT)
            && frames_seen < bursts_due * ((step_now.kind == STEP_WR_EYE) ? 2 : 1)) begin
          on_point_frame(at);
        end else begin
          on_cmd_frame(at);
        end
        last_frame_at = at;
      end else if (o_rd_issue_valid && !o_rd_issue.capture) begin
        fail("read issue without a frame");
      end
      check_delayed(now);
      if (o_mrr_valid) begin
        if (exp_mrr.size() == 0) begin
          fail("unexpected o_mrr_valid");
        end else begin
          mrr_exp_t result;
          result = exp_mrr.pop_front();
          expect_eq(o_mrr_data, result.data, "MRR data");
          expect_eq(o_mrr_dst, result.dst, "MRR destination");
          expect_eq(o_mrr_lane, result.lane, "MRR lane");
          expect_eq(o_mrr_rank, result.rank, "MRR rank");
        end
      end
      // The MRR value pulse is dropped without a clock edge, so it may show
      // while the sequencer sleeps (Specification, Sequencer sleep). The
      // comparison with the ungated copy checks that it lasts one cycle.
      if ((o_done || o_error || o_sub_done || o_step_start || o_step_abort || o_point_start
           || o_tbl_ack || o_rd_issue_valid) && !o_busy) begin
        fail("output pulse without o_busy");
      end
      if ((o_step_start || o_step_abort || o_point_start || o_rd_issue_valid)
          && !o_search_active) begin
        fail("search pulse without o_search_active");
      end
      // A run is never taken while low power is active, but one taken just
      // before it rose goes on to its bus request.
      if (o_status.busy && !busy_q) begin
        if (lp_active_q) fail("run taken in low power");
        busy_rise_at = now;
        req_rise_at  = -1;
      end
      if (o_trn_req && !trn_req_q && req_rise_at < 0) req_rise_at = now;
      if (o_trn_req && !o_status.busy) fail("bus requested while idle");
    end
  end

  // TABLE PORT
  task automatic tbl_access(bit write, int index, inout logic [TBL_W-1:0] data, input bit want_err);
    int waited;
    @(posedge clk);
    i_tbl_req   <= 1'b1;
    i_tbl_we    <= write;
    i_tbl_addr  <= tbl_idx_t'(index);
    i_tbl_wdata <= data;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!o_tbl_ack && waited < 20);
    checks++;
    if (!o_tbl_ack) fail("table access never acknowledged");
    expect_eq(o_tbl_err, want_err, $sformatf("table error flag, entry %0d", index));
    if (!write && !want_err) data = o_tbl_rdata;
    i_tbl_req <= 1'b0;
    if (write && !want_err) model.table_copy[index] = tbl_entry_t'(data);
    repeat ($urandom_range(0, 2)) @(posedge clk);
  endtask

  task automatic put(int index, tbl_entry_t entry);
    logic [TBL_W-1:0] data;
    data = entry;
    tbl_access(1'b1, index, data, 1'b0);
  endtask

  task automatic check_entry(int index);
    logic [TBL_W-1:0] data;
    data = '0;
    tbl_access(1'b0, index, data, 1'b0);
    expect_eq(data == TBL_W'(model.table_copy[index]), 1, $sformatf("read back entry %0d", index));
  endtask

  // ENTRY MAKERS
  function automatic ca_frame_t random_mask();
    ca_frame_t mask;
    mask = CA_FRAME_W'($urandom);
    case ($urandom_range(
        0, 3
    ))
      0: mask = mask & CA_FRAME_W'($urandom);
      1: mask = mask | CA_FRAME_W'($urandom);
      default: ;
    endcase
    return mask;
  endfunction

  function automatic tbl_entry_t make(logic [3:0] kind, logic [1:0] ranks, lane_mask_t lanes,
                                      int wait_cyc);
    tbl_entry_t entry;
    entry           = tbl_entry_t'({$urandom, $urandom, $urandom, $urandom});
    entry.kind      = kind;
    entry.rank_mask = ranks;
    entry.lane_mask = lanes;
    entry.wait_cyc  = 16'(wait_cyc);
    entry.dep_mask  = '0;
    entry.op_src    = 3'($urandom_range(0, 4));
    entry.aux       = random_mask();
    entry.cs_ck     = 2'($urandom_range(1, 3));
    return entry;
  endfunction

  function automatic lane_mask_t random_lanes();
    lane_mask_t lanes;
    do lanes = 8'($urandom); while (lanes == '0);
    return lanes;
  endfunction

  function automatic tbl_entry_t random_command(int max_wait);
    logic [3:0] kind;
    case ($urandom_range(
        0, 5
    ))
      0, 1, 2: kind = STEP_CMD;
      3, 4:    kind = STEP_MRR;
      default: kind = STEP_WAIT;
    endcase
    return make(kind, 2'($urandom_range(1, 3)), random_lanes(), $urandom_range(0, max_wait));
  endfunction

  function automatic tbl_entry_t search_entry(logic [1:0] ranks, int exit_index);
    tbl_entry_t entry;
    entry          = make(STEP_RD_EYE, ranks, random_lanes(), 0);
    entry.pattern  = 4'($urandom_range(PAT_RDC, PAT_FIXED));
    entry.bursts   = 4'($urandom_range(0, 5));
    entry.profile  = 2'($urandom);
    entry.exit_idx = tbl_idx_t'(exit_index);
    return entry;
  endfunction

  function automatic tbl_entry_t search_of(logic [3:0] kind, logic [1:0] ranks, int exit_index);
    tbl_entry_t entry;
    entry          = search_entry(ranks, exit_index);
    entry.kind     = kind;
    entry.data_lat = 6'($urandom_range(0, 12));
    entry.wait_cyc = 16'($urandom_range(0, 6));
    return entry;
  endfunction

  // Vref-set run of every profile: a command with the trial write Vref, a
  // command or MRR, then END. bad puts an illegal kind second.
  task automatic put_vset(bit with_mrr, bit bad);
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      tbl_entry_t entry;
      int         first;
      first        = VSET_BASE + 3 * profile;
      entry        = make(STEP_CMD, 2'($urandom), random_lanes(), $urandom_range(0, 4));
      entry.op_src = 3'($urandom_range(3, 4));
      put(first, entry);
      entry =
          make(with_mrr ? STEP_MRR : STEP_CMD, 2'($urandom), random_lanes(), $urandom_range(0, 3));
      if (bad) entry.kind = STEP_SAVE;
      put(first + 1, entry);
      put(first + 2, make(STEP_END, 2'b00, 8'h00, 0));
    end
  endtask

  // Exit sub-sequence at EXIT_BASE: command, wait, MRR, end.
  task automatic put_exit(int min_wait);
    put(EXIT_BASE, make(STEP_CMD, 2'b11, random_lanes(), min_wait + $urandom_range(0, 3)));
    put(EXIT_BASE + 1, make(STEP_WAIT, 2'b00, 8'h00, $urandom_range(0, 5)));
    put(EXIT_BASE + 2, make(STEP_MRR, 2'b01, random_lanes(), min_wait + $urandom_range(0, 3)));
    put(EXIT_BASE + 3, make(STEP_END, 2'b00, 8'h00, 0));
  endtask

  // RUN CONTROL
  typedef enum int {
    RUN_START,
    RUN_RESUME,
    RUN_SUB,
    RUN_RETRAIN,
    RUN_REMEASURE
  } run_kind_e;

  bit retrain_now;  // the last sequence run was a retrain
  int live_valid_mode = -1;  // the live set point's valid flag in the next runs, -1 random

  logic [3:0] last_cause;
  int last_entry;
  int last_pin;
  int resume_entry;
  bit aborted_now;
  logic [DEP_W-1:0] passed_now;

  function automatic void randomize_operands();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      i_trial_wvref[lane]     = 7'($urandom);
      model.trial_wvref[lane] = i_trial_wvref[lane];
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        i_live_wvref[rank][lane]     = 7'($urandom);
        model.live_wvref[rank][lane] = i_live_wvref[rank][lane];
      end
    end
  endfunction

  // NUDGE WALK
  // A walk case raises i_nudge_walk in the cycle after every step done of
  // the run, or with the request, and drops it walk_length cycles later.
  int     walk_length = 0;  // 0 outside the walk cases
  bit     walk_from_request;
  int     walk_left = 0;
  bit     walk_taken;
  longint walk_fall_at;  // first cycle with the walk low again
  longint walk_release_at;  // first cycle with o_trn_req low again
  bit     walk_held;  // the sequencer was at the END when the walk fell
  bit     walk_asleep;  // the sequencer clock closed at the END during the walk
  bit     walk_woken;  // the clock was open in the cycle the walk fell
  int     walk_open;  // cycles at the END during the walk with the clock open
  bit     walk_trn_req_q;

  always @(posedge clk) begin
    if (walk_length != 0 && (walk_from_request ? (i_sub_req && !walk_taken) : i_step_done)) begin
      i_nudge_walk <= 1'b1;
      walk_taken = 1'b1;
      walk_left  = walk_length;
    end else if (walk_left != 0) begin
      walk_left--;
      if (walk_left == 0) begin
        i_nudge_walk <= 1'b0;
        walk_fall_at = now + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (walk_length != 0) begin
      if (i_nudge_walk && o_trn_req && o_status.busy && o_status.entry == model.end_entry) begin
        if (!seq_enable) walk_asleep = 1'b1;
        else if (walk_asleep) fail("sequencer clock open again at the END during the walk");
        else walk_open++;
      end
      if (now == walk_fall_at) begin
        walk_held  = o_trn_req && o_status.busy && o_status.entry == model.end_entry;
        walk_woken = seq_enable;
      end
      if (walk_trn_req_q && !o_trn_req && walk_release_at < 0) walk_release_at = now;
    end
    walk_trn_req_q = o_trn_req;
  end

  int     last_run_cycles;  // cycles of the last run, start to end pulse
  longint last_run_open;  // cycles of the same run with the sequencer clock open

  // A run during a nudge walk. The END of a re-measure sub-sequence is taken
  // in the first cycle the walk is low, so the request drops two cycles
  // later, and the sequencer sleeps until then (Specification, Stopping the
  // re-measure sub-sequence). Any other run ends while the walk is high.
  task automatic walk_run(string name, run_kind_e kind, int index, bit from_request);
    walk_length       = from_request ? 300 + $urandom_range(0, 100) : 120 + $urandom_range(0, 80);
    walk_from_request = from_request;
    walk_taken        = 1'b0;
    walk_fall_at      = -1;
    walk_release_at   = -1;
    walk_held         = 1'b0;
    walk_asleep       = 1'b0;
    walk_woken        = 1'b0;
    walk_open         = 0;
    run(name, kind, index);
    if (model.walk_end) begin
      expect_eq(walk_held, 1, {name, ": END still waiting when the walk fell"});
      expect_eq(walk_asleep, 1, {name, ": sequencer asleep at the END"});
      expect_eq(walk_woken, 1, {name, ": sequencer woken as the walk fell"});
      expect_eq(walk_release_at, walk_fall_at + 2, {name, ": request drop after the walk"});
      if (walk_open > 3) begin
        fail($sformatf("%s: clock open %0d cycles at the END before sleeping", name, walk_open));
      end
    end else begin
      expect_eq(i_nudge_walk, 1, {name, ": ended during the walk"});
    end
    while (i_nudge_walk) @(posedge clk);
    @(posedge clk);
    walk_length = 0;
  endtask

  // Start a run, predict it with the model, wait for its end and check the outcome.
  task automatic run(string name, run_kind_e kind, int index, bit poke_table = 1'b0,
                     int side_sub = -1, bit lp_after_take = 1'b0);
    int waited;
    int errors_before;
    bit sub;
    bit retrain;
    errors_before = errors;
    sub           = kind == RUN_SUB || kind == RUN_REMEASURE;
    retrain       = kind == RUN_RETRAIN || (kind == RUN_RESUME && retrain_now);
    if (kind == RUN_RESUME && !aborted_now) begin
      // Only reachable in a build whose ranks left the planned abort out.
      $display("%-28s skipped, nothing to resume", name);
      return;
    end
    if (kind == RUN_RESUME) index = resume_entry;
    run_id++;
    randomize_operands();
    i_fsp_live_valid = (live_valid_mode < 0) ? 1'($urandom) : 1'(live_valid_mode);
    model.live_valid = i_fsp_live_valid;
    if (kind == RUN_START) retrain_now = 1'b0;
    if (kind == RUN_RETRAIN) retrain_now = 1'b1;
    model.run(index, sub, (kind == RUN_START) ? '0 : passed_now, aborted_now,
              (kind inside {RUN_START, RUN_RETRAIN}) ? index : resume_entry, kind == RUN_REMEASURE,
              retrain);
    exp_cmds = model.cmds;
    saves_seen = 0;
    reloads_seen = 0;
    presave_due = model.presave;
    wr_due.delete();
    raw_due.delete();
    ca_taken.delete();
    exp_steps = model.steps;
    exp_plans = model.used_plans;
    exp_mrr.delete();
    mrr_silent      = 1'b0;
    drain_check     = 1'b0;
    first_cmd_entry = -1;

    if (poke_table) begin
      fork
        begin
          logic [TBL_W-1:0] junk;
          int               mine;
          mine = run_id;
          @first_cmd_seen;
          if (mine == run_id) begin
            junk = {$urandom, $urandom, $urandom, $urandom};
            tbl_access(1'b1, 5, junk, 1'b1);
            tbl_access(1'b0, 6, junk, 1'b1);
          end
        end
      join_none
    end

    @(posedge clk);
    case (kind)
      RUN_START: begin
        cfg.start_idx <= tbl_idx_t'(index);
        i_start       <= 1'b1;
        if (side_sub >= 0) begin
          i_sub_req <= 1'b1;
          i_sub_idx <= tbl_idx_t'(side_sub);
        end
      end
      RUN_RESUME: i_resume <= 1'b1;
      RUN_RETRAIN: begin
        cfg.retrain_idx <= tbl_idx_t'(index);
        i_retrain_start <= 1'b1;
      end
      default: begin
        i_sub_req       <= 1'b1;
        i_sub_idx       <= tbl_idx_t'(index);
        i_sub_remeasure <= kind == RUN_REMEASURE;
      end
    endcase
    @(posedge clk);
    i_start         <= 1'b0;
    i_resume        <= 1'b0;
    i_retrain_start <= 1'b0;
    if (lp_after_take) i_lp_active <= 1'b1;

    waited = 0;
    last_run_open = clock_cycles;
    while (!(o_done || o_error || o_sub_done) && waited < RUN_LIMIT) begin
      // A second start or retrain in mid-run must be ignored.
      if (waited == 7 && o_trn_req) i_start <= 1'b1;
      if (waited == 8) i_start <= 1'b0;
      if (waited == 11 && o_trn_req) i_retrain_start <= 1'b1;
      if (waited == 12) i_retrain_start <= 1'b0;
      @(posedge clk);
      waited++;
    end
    i_start <= 1'b0;
    last_run_open   = clock_cycles - last_run_open;
    last_run_cycles = waited;
    if (waited >= RUN_LIMIT) begin
      fail($sformatf("%s: run did not end", name));
    end else begin
      expect_eq(o_done, !sub && !model.failed, {name, ": o_done"});
      expect_eq(o_error, model.failed, {name, ": o_error"});
      expect_eq(o_sub_done, sub, {name, ": o_sub_done"});
      expect_eq(o_status.busy, 0, {name, ": busy at the end pulse"});
      expect_eq(i_trn_gnt, 0, {name, ": grant still up at the end pulse"});
      if (model.failed) begin
        last_cause = model.cause;
        last_entry = model.err_entry;
        last_pin   = model.err_pin;
      end else if (!sub) begin
        last_cause = CAUSE_NONE;
        last_entry = 0;
        last_pin   = 0;
      end
      if (!sub) resume_entry = model.resume_entry;
      aborted_now = model.aborted;
      passed_now  = model.passed;
      expect_eq(o_status.err_cause, last_cause, {name, ": err_cause"});
      expect_eq(o_status.err_entry, last_entry, {name, ": err_entry"});
      expect_eq(o_status.err_pin, last_pin, {name, ": err_pin"});
      expect_eq(o_status.passed, passed_now, {name, ": passed"});
      expect_eq(o_status.aborted, aborted_now, {name, ": aborted"});
      // The bus request of a run taken in cycle t rises in t + 2.
      if (lp_after_take && !model.presave) begin
        expect_eq(req_rise_at - busy_rise_at, 1, {name, ": o_trn_req two cycles after the take"});
      end
    end
    if (lp_after_take) i_lp_active <= 1'b0;
    if (sub) begin
      i_sub_req       <= 1'b0;
      i_sub_remeasure <= 1'b0;
    end

    // A request that lost to the start is taken in the cycle the sequence
    // ends, so the sequencer is busy again in the next one.
    if (side_sub >= 0) begin
      @(posedge clk);
      expect_eq(o_status.busy, 1, {name, ": waiting sub-sequence taken at the end"});
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!o_sub_done && waited < 200);
      expect_eq(o_sub_done, 1, {name, ": waiting sub-sequence served"});
      expect_eq(o_error, 0, {name, ": waiting sub-sequence error"});
      i_sub_req <= 1'b0;
    end

    // Let late beats land, then check nothing was left over.
    repeat (RD_TIMEOUT + 30) @(posedge clk);
    while (exp_cmds.size() != 0 && exp_cmds[0].optional) void'(exp_cmds.pop_front());
    expect_eq(exp_cmds.size(), 0, {name, ": command frames missing"});
    expect_eq(exp_steps.size(), 0, {name, ": steps missing"});
    expect_eq(exp_mrr.size(), 0, {name, ": MRR results missing"});
    expect_eq(saves_seen, model.saves, {name, ": set-point saves"});
    expect_eq(reloads_seen, model.reloads, {name, ": set-point reloads"});
    expect_eq(wr_due.size() + raw_due.size(), 0, {name, ": write bursts or raw requests missing"});
    expect_eq(ca_taken.size(), 0, {name, ": CA-training frames taken but not sent"});
    expect_eq(o_trn_req, 0, {name, ": bus still requested"});
    if (eye_state != EYE_IDLE) fail({name, ": eye stub left in a step"});
    model.abort_after_cmd  = 0;
    model.abort_after_save = 0;
    model.abort_switch     = 1'b0;
    abort_delay            = 0;
    model.eye_plans.delete();
    model.mrr_latency.delete();
    model.mrr_timeout.delete();
    cfg.rd_timeout = 16'(RD_TIMEOUT);
    $display("%-28s %s (%0d cycles)", name, (errors == errors_before) ? "ok" : "FAILED", waited);
  endtask

  // Abort while the bus request waits for its grant. The request must stay up
  // until the grant, drop in the next cycle, and no frame may go out.
  task automatic abort_before_grant(string name, bit by_switch);
    int errors_before;
    int waited;
    int granted_cycles;
    bit req_q;
    bit gnt_q;
    logic [3:0] want_cause;
    errors_before = errors;
    want_cause = by_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW;
    put(50, make(STEP_CMD, 2'b11, random_lanes(), 0));
    put(51, make(STEP_END, 2'b00, 8'h00, 0));
    exp_cmds.delete();
    exp_steps.delete();
    exp_plans.delete();
    exp_mrr.delete();
    gnt_block   = 1'b1;
    retrain_now = 1'b0;

    @(posedge clk);
    cfg.start_idx <= tbl_idx_t'(50);
    i_start       <= 1'b1;
    @(posedge clk);
    i_start <= 1'b0;
    waited = 0;
    while (!o_trn_req && waited < 20) begin
      @(posedge clk);
      waited++;
    end
    expect_eq(o_trn_req, 1, {name, ": bus requested"});
    repeat (3) @(posedge clk);
    if (by_switch) switch_hold = 1'b1;
    else test_aborts <= test_aborts + 1;

    // grant withheld: the request stays up
    repeat (12) begin
      @(posedge clk);
      expect_eq(o_trn_req, 1, {name, ": request held without a grant"});
    end

    gnt_block      = 1'b0;
    granted_cycles = 0;
    req_q          = o_trn_req;
    gnt_q          = i_trn_gnt;
    waited         = 0;
    while (!(o_done || o_error) && waited < 200) begin
      @(posedge clk);
      if (req_q && !o_trn_req && !gnt_q) fail({name, ": o_trn_req dropped before its grant"});
      if (o_trn_req && i_trn_gnt) granted_cycles++;
      req_q = o_trn_req;
      gnt_q = i_trn_gnt;
      waited++;
    end
    switch_hold = 1'b0;
    expect_eq(granted_cycles, 1, {name, ": cycles with request and grant both up"});
    expect_eq(o_done, 0, {name, ": o_done"});
    expect_eq(o_error, 1, {name, ": o_error"});
    expect_eq(o_status.err_cause, want_cause, {name, ": err_cause"});
    expect_eq(o_status.err_entry, 50, {name, ": err_entry"});
    expect_eq(o_status.aborted, 1, {name, ": aborted"});
    last_cause   = want_cause;
    last_entry   = 50;
    last_pin     = 0;
    aborted_now  = 1'b1;
    resume_entry = 50;
    passed_now   = '0;
    repeat (RD_TIMEOUT) @(posedge clk);
    expect_eq(o_trn_req, 0, {name, ": bus still requested"});
    $display("%-28s %s (%0d cycles)", name, (errors == errors_before) ? "ok" : "FAILED", waited);
  endtask

  // An abort reaches a sequencer asleep in a long WAIT entry. The clock stays
  // closed while it sleeps, the abort wakes it, the wait still runs to its
  // end with the clock closed, then the bus is released with no further
  // frame. A switch holds its abort to the end and is no different.
  task automatic abort_asleep(string name, bit by_switch, int wait_cycles);
    int           errors_before;
    int           waited;
    longint       open_before;
    logic   [3:0] want_cause;
    errors_before = errors;
    want_cause = by_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW;
    put(50, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(51, make(STEP_WAIT, 2'b00, 8'h00, wait_cycles));
    put(52, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(53, make(STEP_END, 2'b00, 8'h00, 0));
    randomize_operands();
    i_fsp_live_valid = 1'b0;
    model.live_valid = 1'b0;
    model.run(50, 1'b0, '0, 1'b0, 50, 1'b0, 1'b0);
    exp_cmds.delete();
    exp_cmds.push_back(model.cmds[0]);
    exp_steps.delete();
    exp_plans.delete();
    exp_mrr.delete();
    retrain_now = 1'b0;

    @(posedge clk);
    cfg.start_idx <= tbl_idx_t'(50);
    i_start       <= 1'b1;
    @(posedge clk);
    i_start <= 1'b0;
    @first_cmd_seen;
    repeat (100) @(posedge clk);
    expect_eq(o_status.entry, 51, {name, ": in the WAIT entry"});
    expect_eq(o_sleep, 1, {name, ": asleep in the WAIT entry"});
    open_before = clock_cycles;
    repeat (100) @(posedge clk);
    expect_eq(clock_cycles - open_before, 0, {name, ": clock cycles while asleep"});

    if (by_switch) switch_hold = 1'b1;
    else test_aborts <= test_aborts + 1;
    waited = 0;
    open_before = clock_cycles;
    while (!(o_done || o_error) && waited < wait_cycles + 1000) begin
      @(posedge clk);
      waited++;
    end
    switch_hold = 1'b0;
    // The WAIT entry began about 200 cycles before the abort.
    if (waited < wait_cycles - 300 || waited > wait_cycles - 150) begin
      fail($sformatf("%s: the run ended %0d cycles after the abort", name, waited));
    end
    if (clock_cycles - open_before > 40) begin
      fail($sformatf(
           "%s: clock open %0d cycles in the rest of the wait", name, clock_cycles - open_before));
    end
    expect_eq(o_error, 1, {name, ": o_error"});
    expect_eq(o_status.err_cause, want_cause, {name, ": err_cause"});
    expect_eq(o_status.err_entry, 51, {name, ": err_entry"});
    expect_eq(o_status.aborted, 1, {name, ": aborted"});
    last_cause   = want_cause;
    last_entry   = 51;
    last_pin     = 0;
    aborted_now  = 1'b1;
    resume_entry = 50;
    passed_now   = '0;
    repeat (RD_TIMEOUT) @(posedge clk);
    expect_eq(exp_cmds.size(), 0, {name, ": command frames missing"});
    expect_eq(o_trn_req, 0, {name, ": bus still requested"});
    $display("%-28s %s (%0d cycles)", name, (errors == errors_before) ? "ok" : "FAILED", waited);
  endtask

  // A search step stopped with its point's beats still out, latency cycles
  // after each frame. The drain gives up on them read timeout cycles after
  // the last read, so the exit frame leaves before they return.
  task automatic drain_cut_run(string name, int timeout, int latency, eye_plan_t eye,
                               logic [3:0] cause);
    put(60, search_entry(2'b01, 92));
    put(61, make(STEP_END, 2'b00, 8'h00, 0));
    model.eye_plans.push_back(eye);
    cfg.rd_timeout    = 16'(timeout);
    point_latency_min = latency;
    point_latency_max = latency + 4;
    drain_cut         = 1'b0;
    run(name, RUN_START, 60);
    expect_eq(last_cause, cause, {name, ": cause"});
    expect_eq(drain_cut, 1, {name, ": exit frame before the late beats"});
    point_latency_min = 6;
    point_latency_max = 24;
  endtask

  // TESTS
  initial begin
    tbl_entry_t entry;
    eye_plan_t  eye;
    int         base;

    model          = new(NUM_RANKS, RD_TIMEOUT);
    rst_n          = 1'b0;
    cfg            = '0;
    cfg.rd_timeout = 16'(RD_TIMEOUT);
    for (int profile = 0; profile < NUM_PROFILES; profile++) begin
      cfg.profile[profile].settle       = 8'($urandom_range(0, 12));
      cfg.profile[profile].vref_set_idx = tbl_idx_t'(VSET_BASE + 3 * profile);
      model.vset_idx[profile]           = VSET_BASE + 3 * profile;
    end
    i_start          = 1'b0;
    i_resume         = 1'b0;
    i_sub_req        = 1'b0;
    i_sub_idx        = '0;
    i_tbl_req        = 1'b0;
    i_tbl_we         = 1'b0;
    i_tbl_addr       = '0;
    i_tbl_wdata      = '0;
    i_lp_active      = 1'b0;
    i_retrain_start  = 1'b0;
    i_nudge_walk     = 1'b0;
    i_sub_remeasure  = 1'b0;
    i_fsp_live_valid = 1'b0;
    retrain_now      = 1'b0;
    saves_seen       = 0;
    reloads_seen     = 0;
    presave_due      = 1'b0;
    i_step_ok        = 1'b0;
    i_step_cause     = '0;
    i_step_pin       = '0;
    i_point_tag      = '0;
    last_frame_at    = -100;
    last_cause       = CAUSE_NONE;
    last_entry       = 0;
    last_pin         = 0;
    aborted_now      = 1'b0;
    passed_now       = '0;
    resume_entry     = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      pending[lane]     = 0;
      last_mrr_at[lane] = 0;
    end
    repeat ($urandom_range(3, 8)) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Table load and read back. Every entry starts as an END.
    for (int index = 0; index < TBL_DEPTH; index++) begin
      put(index, make(STEP_END, 2'b00, 8'h00, 0));
    end
    for (int trial = 0; trial < 12; trial++) begin
      int index;
      index = $urandom_range(0, TBL_DEPTH - 1);
      put(index, random_command(6));
      check_entry(index);
    end
    check_entry(0);
    check_entry(TBL_DEPTH - 1);

    // Random command sequences with deposits and MRR captures
    for (int trial = 0; trial < 16; trial++) begin
      int count;
      base  = $urandom_range(8, 60);
      count = $urandom_range(2, 10);
      for (int step = 0; step < count; step++) put(base + step, random_command(6));
      put(base + count, make(STEP_END, 2'b00, 8'h00, 0));
      run($sformatf("commands %0d", trial), RUN_START, base, trial % 4 == 1);
    end
    check_entry(5);
    check_entry(6);

    // MRR capture at the timeout edge, one cycle late, and never
    base = 20;
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 2));
    put(base + 1, make(STEP_MRR, 2'b11, random_lanes(), 1));
    put(base + 2, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(base + 3, make(STEP_END, 2'b00, 8'h00, 0));
    model.mrr_latency.push_back(RD_TIMEOUT);
    model.mrr_latency.push_back(RD_TIMEOUT);
    run("mrr at timeout edge", RUN_START, base);
    model.mrr_latency.push_back(5);
    model.mrr_latency.push_back(RD_TIMEOUT + 1);
    run("mrr one cycle late", RUN_START, base);
    model.mrr_latency.push_back(MRR_DROP);
    run("mrr never answered", RUN_START, base);

    // MRR beats of both lanes of a channel at different latencies. A lane
    // with the longer latency still owes beats to earlier frames when the
    // next entry captures from it.
    for (int trial = 0; trial < 4; trial++) begin
      base = 80;
      model.lane_latencies = 1'b1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit slow;
        slow = (lane % 2 == 1) ^ (trial % 2 == 1);
        model.lane_latency[lane] = slow ? $urandom_range(RD_TIMEOUT - 16, RD_TIMEOUT) :
            $urandom_range(2, 6);
      end
      for (int step = 0; step < 8; step++) begin
        entry = make(STEP_MRR, 2'b11, lane_mask_t'(1 << step), $urandom_range(0, 2));
        if (trial >= 2 && step % 3 == 2) entry.lane_mask = entry.lane_mask | 8'hF0;
        put(base + step, entry);
      end
      if (trial == 3) begin
        // Frames that capture from the fast lane pile up beats on the slow one.
        for (int step = 8; step < 14; step++) put(base + step, make(STEP_MRR, 2'b11, 8'h02, 0));
        put(base + 14, make(STEP_END, 2'b00, 8'h00, 0));
      end else begin
        put(base + 8, make(STEP_END, 2'b00, 8'h00, 0));
      end
      run($sformatf("mrr lane latencies %0d", trial), RUN_START, base);
    end
    model.lane_latencies = 1'b0;

    // A late value while MRR frames keep leaving: frames sent until the
    // timeout is found bring no value, also one sent in that very cycle.
    // The waits keep fewer values in flight than the capture holds, so a
    // frame can leave in the cycle the late value is found.
    base = 80;
    for (int trial = 0; trial < 24; trial++) begin
      for (int step = 0; step < 14; step++) begin
        put(base + step, make(STEP_MRR, 2'b11, random_lanes(), $urandom_range(5, 9)));
      end
      put(base + 14, make(STEP_END, 2'b00, 8'h00, 0));
      model.mrr_latency.push_back(RD_TIMEOUT + 1 + trial % 3);
      run($sformatf("mrr late among frames %0d", trial), RUN_START, base);
    end

    // Read timeout lowered between two MRR frames of a run. The second value
    // never arrives and has the earlier deadline, so it is found late once
    // the first value is in, however long that takes.
    base = 80;
    put(base, make(STEP_MRR, 2'b01, 8'h01, 6));
    put(base + 1, make(STEP_MRR, 2'b01, 8'h01, 0));
    put(base + 2, make(STEP_END, 2'b00, 8'h00, 0));
    for (int latency = 12; latency <= RD_TIMEOUT - 4; latency++) begin
      model.mrr_latency.push_back(latency);
      model.mrr_latency.push_back(MRR_DROP);
      model.mrr_timeout.push_back(RD_TIMEOUT);
      model.mrr_timeout.push_back(4);
      run($sformatf("mrr timeout lowered %0d", latency), RUN_START, base);
    end

    // MRR answers at the shortest latency and at the timeout edge. Every value
    // is captured and none is found late. When only the last answer is late,
    // the clock stays closed while it is awaited.
    base = 80;
    for (int trial = 0; trial < 8; trial++) begin
      for (int step = 0; step < 6; step++) begin
        put(base + step, make(STEP_MRR, 2'b11, lane_mask_t'(1 << $urandom_range(0, 7)), 2));
      end
      put(base + 6, make(STEP_END, 2'b00, 8'h00, 0));
      for (int frame = 0; frame < 6 * NUM_RANKS; frame++) begin
        bit late;
        late = (trial % 2 == 0) ? frame == 6 * NUM_RANKS - 1 : 1'($urandom_range(0, 1));
        model.mrr_latency.push_back(late ? RD_TIMEOUT - $urandom_range(0, 1) : $urandom_range(1, 2
                                    ));
      end
      run($sformatf("mrr early and late %0d", trial), RUN_START, base);
      if (trial % 2 == 0 && last_run_cycles - last_run_open < RD_TIMEOUT - 12) begin
        fail($sformatf(
             "mrr early and late %0d: clock open %0d of %0d cycles",
             trial,
             last_run_open,
             last_run_cycles
             ));
      end
    end

    // Aborts that reach a sleeping sequencer: in the wait after a frame, and
    // in a WAIT entry. Both waits run to their end with the clock closed.
    base = 30;
    put(base, make(STEP_CMD, 2'b01, random_lanes(), 3000));
    put(base + 1, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(base + 2, make(STEP_END, 2'b00, 8'h00, 0));
    model.abort_after_cmd = 1;
    run("abort in a frame wait", RUN_START, base);
    if (last_run_cycles < 3000 || last_run_open > 80) begin
      fail($sformatf(
           "abort in a frame wait: clock open %0d of %0d cycles", last_run_open, last_run_cycles));
    end
    run("resume after frame wait", RUN_RESUME, 0);
    abort_asleep("abort asleep in wait", 1'b0, 3000);
    run("resume after wait abort", RUN_RESUME, 0);
    abort_asleep("switch asleep in wait", 1'b1, 3000);
    run("resume after wait switch", RUN_RESUME, 0);
    abort_asleep("switch asleep in long wait", 1'b1, 20000);

    // Abort two cycles after the last read of a point, with the read
    // timeout still counting. The point's count must not shorten the wait of
    // 200 cycles after the first exit frame.
    put(120, make(STEP_CMD, 2'b01, random_lanes(), 200));
    put(121, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(122, make(STEP_END, 2'b00, 8'h00, 0));
    base = 114;
    put(base, make(STEP_CMD, 2'b01, random_lanes(), 1));
    entry        = search_entry(2'b01, 120);
    entry.bursts = 4'd1;
    put(base + 1, entry);
    put(base + 2, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 4; trial++) begin
      eye             = plan_pass(2);
      eye.abort_point = trial % 2;
      model.eye_plans.push_back(eye);
      run($sformatf("abort with a long exit wait %0d", trial), RUN_START, base);
    end

    // An MRR value due inside a WAIT entry, so its deadline and the wait
    // count at once. A value that never comes or comes one cycle late raises
    // MRR_TIMEOUT and is not taken. One at the deadline is taken. The clock
    // stays closed through the wait apart from its wake cycles.
    base = 114;
    put(base, make(STEP_MRR, 2'b01, random_lanes(), 1));
    put(base + 1, make(STEP_WAIT, 2'b00, 8'h00, 400));
    put(base + 2, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(base + 3, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 3; trial++) begin
      int latency;
      latency = (trial == 0) ? MRR_DROP : RD_TIMEOUT + 1 - trial / 2;
      model.mrr_latency.push_back(latency);
      run($sformatf("mrr deadline in a wait %0d", trial), RUN_START, base);
      if (last_run_cycles < 400 || last_run_open > 80) begin
        fail($sformatf(
             "mrr deadline in a wait %0d: clock open %0d of %0d cycles",
             trial,
             last_run_open,
             last_run_cycles
             ));
      end
    end

    // Read eye: two search entries, the second depending on the first
    put_exit(0);
    base = 10;
    put(base, random_command(4));
    put(base + 1, search_entry(2'b11, EXIT_BASE));
    put(base + 2, random_command(4));
    entry          = search_entry(2'($urandom_range(1, 3)), EXIT_BASE);
    entry.dep_mask = 6'(1 << DEP_RD_EYE);
    put(base + 3, entry);
    put(base + 4, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 4; trial++) begin
      for (int step = 0; step < 4; step++) begin
        eye = plan_pass($urandom_range(1, 4));
        if (trial == 1 && step == 0) eye.exact_point = 0;
        model.eye_plans.push_back(eye);
      end
      put(base + 1, search_entry(2'b11, EXIT_BASE));
      run($sformatf("read eye %0d", trial), RUN_START, base, trial == 2);
    end

    // Unmet dependency
    entry          = search_entry(2'b11, EXIT_BASE);
    entry.dep_mask = 6'(1 << DEP_GATE);
    put(base + 1, entry);
    run("dependency unmet", RUN_START, base);

    // Empty lane mask in a search step, built or not
    entry           = search_entry(2'b11, EXIT_BASE);
    entry.lane_mask = '0;
    put(base + 1, entry);
    run("empty lane mask", RUN_START, base);
    put(base + 1, make(STEP_GATE, 2'b11, 8'h00, 0));
    run("empty lane mask, gate", RUN_START, base);
    put(base + 1, search_entry(2'b11, EXIT_BASE));

    // Search failures: no window on rank 1, bad profile, lost result, stray read
    model.eye_plans.push_back(plan_pass(2));
    eye       = plan_pass(3);
    eye.ok    = 1'b0;
    eye.cause = CAUSE_NO_WINDOW;
    eye.pin   = 37;
    model.eye_plans.push_back(eye);
    run("no window", RUN_START, base);

    eye       = plan_pass(0);
    eye.ok    = 1'b0;
    eye.cause = CAUSE_PROFILE;
    eye.pin   = 5;
    model.eye_plans.push_back(eye);
    run("bad profile", RUN_START, base);

    eye            = plan_pass(3);
    eye.lost_point = 1;
    model.eye_plans.push_back(eye);
    run("read timeout", RUN_START, base);

    eye             = plan_pass(3);
    eye.stray_point = 0;
    model.eye_plans.push_back(eye);
    run("stray read", RUN_START, base);

    // Pattern field of a search step. Outside CA training the address
    // pattern and the unused codes stop the sequence with ILLEGAL before
    // anything is issued, also in a re-measure. CA training runs whatever
    // its field.
    put(92, make(STEP_CMD, 2'b01, random_lanes(), 1));
    put(93, make(STEP_END, 2'b00, 8'h00, 0));
    put(61, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 6; trial++) begin
      logic [3:0] kind;
      case (trial % 3)
        0:       kind = STEP_RD_EYE;
        1:       kind = STEP_GATE;
        default: kind = (trial < 3) ? STEP_WCK_LVL : STEP_WR_EYE;
      endcase
      entry         = search_of(kind, 2'b11, 92);
      entry.pattern = (trial < 3) ? 4'(PAT_ADDRESS) : 4'($urandom_range(PAT_ADDRESS + 1, 15));
      put(60, entry);
      run($sformatf("pattern %0d in step kind %0d", entry.pattern, kind), RUN_START, 60);
    end
    entry         = search_entry(2'b11, 92);
    entry.pattern = 4'(PAT_ADDRESS);
    put(60, entry);
    run("address pattern in a re-measure", RUN_REMEASURE, 60);
    for (int trial = 0; trial < 2; trial++) begin
      entry         = search_of(STEP_CA_TRAIN, 2'b11, 92);
      entry.pattern = (trial == 0) ? 4'($urandom_range(PAT_RDC, PAT_FIXED)) : 4'(15);
      put(60, entry);
      run($sformatf("CA training with pattern %0d", entry.pattern), RUN_START, 60);
    end

    // Read timeout of 0. An MRR value is late in the cycle after its frame
    // even when its beat comes in the next one, and a point times out at
    // once.
    put(60, make(STEP_MRR, 2'b01, random_lanes(), 1));
    put(61, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(62, make(STEP_END, 2'b00, 8'h00, 0));
    cfg.rd_timeout   = 0;
    model.rd_timeout = 0;
    model.mrr_latency.push_back(1);
    run("read timeout 0, mrr", RUN_START, 60);
    model.rd_timeout = RD_TIMEOUT;
    expect_eq(last_cause, CAUSE_MRR_TIMEOUT, "read timeout 0, mrr: cause");
    eye            = plan_pass(2);
    eye.lost_point = 0;
    drain_cut_run("read timeout 0, point", 0, 20, eye, CAUSE_RD_TIMEOUT);

    // Read timeout while draining: a stray read stops the step 30 cycles
    // before the point's beats return
    eye             = plan_pass(3);
    eye.stray_point = 0;
    drain_cut_run("read timeout in the drain", 10, 30, eye, CAUSE_STRAY_READ);

    // Firmware abort in a search step, then resume
    model.eye_plans.push_back(plan_pass(1));
    eye             = plan_pass(3);
    eye.abort_point = 1;
    model.eye_plans.push_back(eye);
    run("abort in search", RUN_START, base);
    run("resume after abort", RUN_RESUME, 0);

    // Switch abort in a search step
    eye              = plan_pass(4);
    eye.abort_point  = 2;
    eye.abort_switch = 1'b1;
    model.eye_plans.push_back(eye);
    model.abort_switch = 1'b1;
    run("switch abort in search", RUN_START, base);
    run("resume after switch", RUN_RESUME, 0);

    // Resume point: each search step has its own training-mode entry in front
    base = 60;
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 1));
    put(base + 1, search_entry(2'b11, EXIT_BASE));
    put(base + 2, make(STEP_CMD, 2'b11, random_lanes(), 1));
    entry          = search_entry(2'b11, EXIT_BASE);
    entry.dep_mask = 6'(1 << DEP_RD_EYE);
    put(base + 3, entry);
    put(base + 4, make(STEP_END, 2'b00, 8'h00, 0));

    // Abort in the second step, twice, then finish
    for (int rank = 0; rank < NUM_RANKS; rank++) model.eye_plans.push_back(plan_pass(2));
    eye             = plan_pass(3);
    eye.abort_point = 1;
    model.eye_plans.push_back(eye);
    run("abort in second step", RUN_START, base);
    expect_eq(resume_entry, base + 2, "resume point after the first step");
    eye             = plan_pass(2);
    eye.abort_point = 0;
    model.eye_plans.push_back(eye);
    run("resume at second prep", RUN_RESUME, 0);
    expect_eq(first_cmd_entry, base + 2, "first frame after resume");
    run("resume again", RUN_RESUME, 0);
    expect_eq(first_cmd_entry, base + 2, "first frame after second resume");

    // Abort in the first step
    eye             = plan_pass(3);
    eye.abort_point = 1;
    model.eye_plans.push_back(eye);
    run("abort in first step", RUN_START, base);
    expect_eq(resume_entry, base, "resume point before any pass");
    run("resume at start entry", RUN_RESUME, 0);
    expect_eq(first_cmd_entry, base, "first frame after resume from start");

    // Aborts in command entries and inside the exit sub-sequence
    put_exit(2);
    base = 30;
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 3));
    put(base + 1, make(STEP_MRR, 2'b11, random_lanes(), 2));
    put(base + 2, make(STEP_CMD, 2'b11, random_lanes(), 4));
    put(base + 3, search_entry(2'b01, EXIT_BASE));
    put(base + 4, make(STEP_CMD, 2'b10, random_lanes(), 2));
    put(base + 5, make(STEP_END, 2'b00, 8'h00, 0));
    model.abort_after_cmd = 3;
    model.abort_switch    = 1'b1;
    run("switch abort in commands", RUN_START, base);
    run("resume in commands", RUN_RESUME, 0);
    model.abort_after_cmd = 7;
    run("abort in exit", RUN_START, base);
    run("resume after exit abort", RUN_RESUME, 0);

    // Aborts after a read eye of one rank has passed: in the cycle of its
    // result, in the cycle after (its drain), and 100 to 250 cycles into the
    // first wait of its exit sub-sequence. The exit runs to its END with no
    // reload, the END records the pass and the resume point, and the run
    // then stops with ABORT_FW.
    put(EXIT_BASE, make(STEP_CMD, 2'b01, random_lanes(), 400));
    put(EXIT_BASE + 1, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(EXIT_BASE + 2, make(STEP_END, 2'b00, 8'h00, 0));
    base = 50;
    put(base, make(STEP_CMD, 2'b01, random_lanes(), 1));
    put(base + 1, search_entry(2'b01, EXIT_BASE));
    put(base + 2, make(STEP_CMD, 2'b01, random_lanes(), 1));
    put(base + 3, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 6; trial++) begin
      string where;
      eye = plan_pass($urandom_range(1, 3));
      case (trial % 3)
        0, 1: begin
          eye.done_abort = trial % 3;
          where = (trial % 3 == 0) ? "at the result" : "in the drain";
        end
        default: begin
          model.abort_after_cmd = 2;
          abort_delay           = $urandom_range(100, 250);
          where                 = "in the exit wait";
        end
      endcase
      model.eye_plans.push_back(eye);
      run($sformatf("abort %s of a pass %0d", where, trial), RUN_START, base);
      expect_eq(o_status.passed, 1 << DEP_RD_EYE, {where, ": read eye passed"});
      expect_eq(o_status.aborted, 1, {where, ": aborted"});
      expect_eq(o_status.err_cause, CAUSE_ABORT_FW, {where, ": cause"});
      expect_eq(o_status.err_entry, base + 1, {where, ": entry"});
      expect_eq(resume_entry, base + 2, {where, ": resume point"});
      run($sformatf("resume after the pass %0d", trial), RUN_RESUME, 0);
      expect_eq(first_cmd_entry, base + 2, {where, ": first frame after resume"});
    end
    put_exit(2);

    // Aborts before the bus is granted
    abort_before_grant("abort before grant", 1'b0);
    run("resume after early abort", RUN_RESUME, 0);
    abort_before_grant("switch before grant", 1'b1);

    // Illegal and unsupported entries
    base = 40;
    put(base, make(STEP_CMD, 2'b01, random_lanes(), 1));
    put(base + 1, make(4'd13, 2'b01, random_lanes(), 0));
    run("illegal kind", RUN_START, base);
    entry        = make(STEP_CMD, 2'b11, random_lanes(), 0);
    entry.op_src = 3'd6;
    put(base + 1, entry);
    run("illegal operand", RUN_START, base);
    put(base + 1, make(STEP_SAVE, 2'b01, random_lanes(), 0));
    put(base + 2, make(STEP_END, 2'b00, 8'h00, 0));
    run("save entry", RUN_START, base);
    for (int index = TBL_DEPTH - 3; index < TBL_DEPTH; index++) put(index, random_command(3));
    run("past the last entry", RUN_START, TBL_DEPTH - 3);
    put(base + 1, search_entry(2'b11, 110));
    put(base + 2, make(STEP_END, 2'b00, 8'h00, 0));
    put(110, make(STEP_CMD, 2'b01, random_lanes(), 1));
    put(111, search_entry(2'b01, 110));
    put(112, make(STEP_END, 2'b00, 8'h00, 0));
    run("illegal in exit", RUN_START, base);

    // Requested sub-sequences
    base = 70;
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 2));
    put(base + 1, make(STEP_MRR, 2'b11, random_lanes(), 0));
    put(base + 2, make(STEP_WAIT, 2'b00, 8'h00, 9));
    put(base + 3, make(STEP_CMD, 2'b01, random_lanes(), 0));
    put(base + 4, make(STEP_END, 2'b00, 8'h00, 0));
    run("sub-sequence", RUN_SUB, base, 1'b1);
    put(base + 10, make(STEP_END, 2'b00, 8'h00, 0));
    run("start and sub together", RUN_START, base, 1'b0, base + 10);
    // The abort reaches the block two cycles after the frame shows, so the
    // aborted frame has a wait of 2 and the abort meets the wait of its own
    // entry. After a shorter wait the next entry may already run, and the
    // specification leaves open which of the two is named.
    put(base + 1, make(STEP_MRR, 2'b11, random_lanes(), 2));
    model.abort_after_cmd = 2;
    run("sub-sequence abort", RUN_SUB, base);
    put(base + 2, search_entry(2'b01, EXIT_BASE));
    run("sub-sequence illegal", RUN_SUB, base);

    // Every search kind in dependency order, a Vref-set run in the write eye, then SAVE
    put_exit(1);
    put_vset(1'b1, 1'b0);
    base = 0;
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 2));
    for (int kind = STEP_CA_TRAIN; kind <= STEP_WR_EYE; kind++) begin
      entry = search_of(4'(kind), 2'b11, EXIT_BASE);
      if (kind != STEP_CA_TRAIN) entry.dep_mask = 6'(1 << (kind - STEP_CA_TRAIN - 1));
      put(base + 1 + kind - STEP_CA_TRAIN, entry);
    end
    put(base + 7, make(STEP_SAVE, 2'b00, 8'h00, 0));
    put(base + 8, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 4; trial++) begin
      for (int step = 0; step < 6 * NUM_RANKS; step++) begin
        eye = plan_pass($urandom_range(1, 3));
        eye.vset_point = $urandom_range(0, eye.points - 1);
        if (trial == 1 && step == 0) eye.exact_point = 0;
        if (trial == 1 && step == 2) eye.exact_point = eye.points - 1;
        model.eye_plans.push_back(eye);
      end
      if (trial == 2) begin
        // Longest data latency, and none
        entry = model.table_copy[base+2];
        entry.data_lat = 6'd63;
        put(base + 2, entry);
        entry = model.table_copy[base+6];
        entry.data_lat = 6'd0;
        put(base + 6, entry);
      end
      run($sformatf("all kinds %0d", trial), RUN_START, base, trial == 3);
      expect_eq(o_status.passed, 6'h3F, "every kind passed");
    end

    // A failure in each kind: reload before the exit sub-sequence
    for (int kind = STEP_CA_TRAIN; kind <= STEP_WR_EYE; kind++) begin
      int at;
      at = base + 1 + kind - STEP_CA_TRAIN;
      for (int step = 0; step < at - base - 1; step++) begin
        for (int rank = 0; rank < NUM_RANKS; rank++) model.eye_plans.push_back(plan_pass(1));
      end
      eye = plan_pass(3);
      case ((kind + $urandom_range(
          0, 3
      )) % 4)
        0: begin
          eye.ok    = 1'b0;
          eye.cause = CAUSE_NO_WINDOW;
          eye.pin   = $urandom_range(0, NUM_PINS - 1);
        end
        1: eye.lost_point = $urandom_range(0, 2);
        2: eye.stray_point = $urandom_range(0, 2);
        default: eye.abort_point = $urandom_range(0, 2);
      endcase
      model.eye_plans.push_back(eye);
      run($sformatf("failure in kind %0d", kind), RUN_START, base);
      if (model.aborted) run($sformatf("resume in kind %0d", kind), RUN_RESUME, 0);
    end

    // Abort while a write-eye point's write data is still due
    entry = model.table_copy[base+6];
    entry.data_lat = 6'd40;
    entry.bursts = 4'd6;
    put(base + 6, entry);
    for (int step = 0; step < 5 * NUM_RANKS; step++) model.eye_plans.push_back(plan_pass(1));
    eye             = plan_pass(2);
    eye.abort_point = 0;
    model.eye_plans.push_back(eye);
    run("abort with write data due", RUN_START, base);
    run("resume in the write eye", RUN_RESUME, 0);

    // Vref-set runs that stop the write eye
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 2));
    entry = search_of(STEP_WR_EYE, 2'b11, EXIT_BASE);
    put(base + 1, entry);
    put(base + 2, make(STEP_END, 2'b00, 8'h00, 0));
    put_vset(1'b1, 1'b0);
    eye            = plan_pass(3);
    eye.vset_point = 1;
    model.eye_plans.push_back(eye);
    model.mrr_latency.push_back(MRR_DROP);
    run("vref-set mrr lost", RUN_START, base);
    put_vset(1'b0, 1'b1);
    eye            = plan_pass(2);
    eye.vset_point = 0;
    model.eye_plans.push_back(eye);
    run("vref-set illegal entry", RUN_START, base);
    put_vset(1'b0, 1'b0);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      eye            = plan_pass(3);
      eye.vset_point = rank + 1;
      model.eye_plans.push_back(eye);
    end
    run("vref-set runs", RUN_START, base);

    // SAVE: abort during it, then resume after it
    base = 20;
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 1));
    put(base + 1, make(STEP_SAVE, 2'b00, 8'h00, 0));
    put(base + 2, make(STEP_CMD, 2'b11, random_lanes(), 1));
    put(base + 3, make(STEP_SAVE, 2'b11, random_lanes(), 0));
    put(base + 4, make(STEP_END, 2'b00, 8'h00, 0));
    run("two saves", RUN_START, base);
    model.abort_after_save = 2;
    run("abort in save", RUN_START, base);
    run("resume after save abort", RUN_RESUME, 0);
    put(base + 3, make(STEP_CMD, 2'b11, random_lanes(), 1));
    put(EXIT_BASE + 1, make(STEP_SAVE, 2'b00, 8'h00, 0));
    put(base + 1, search_of(STEP_GATE, 2'b11, EXIT_BASE));
    run("save in exit", RUN_START, base);
    put_exit(1);

    // Retrain: from its own entry, a save first when the live set point is valid
    base = 30;
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 1));
    put(base + 1, search_of(STEP_WCK_LVL, 2'b11, EXIT_BASE));
    put(base + 2, make(STEP_MRR, 2'b11, random_lanes(), 1));
    entry          = search_of(STEP_RD_EYE, 2'b11, EXIT_BASE);
    entry.dep_mask = 6'(1 << DEP_WCK_LVL);
    put(base + 3, entry);
    put(base + 4, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 3; trial++) begin
      run($sformatf("retrain %0d", trial), RUN_RETRAIN, base);
    end
    for (int rank = 0; rank < NUM_RANKS; rank++) model.eye_plans.push_back(plan_pass(1));
    eye             = plan_pass(3);
    eye.abort_point = 1;
    model.eye_plans.push_back(eye);
    run("retrain abort", RUN_RETRAIN, base);
    expect_eq(resume_entry, base, "retrain resumes at its first entry");
    run("retrain resume", RUN_RESUME, 0);
    model.abort_after_save = 1;
    live_valid_mode        = 1;
    run("retrain abort in save", RUN_RETRAIN, base);
    run("retrain resume after save", RUN_RESUME, 0);
    live_valid_mode = 0;
    run("retrain without a valid set", RUN_RETRAIN, base);
    live_valid_mode = -1;
    run("start after retrain", RUN_START, base);

    // Re-measure sub-sequence: read-eye entries inside, no dependency, no exit
    base = 70;
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 2));
    entry          = search_of(STEP_RD_EYE, 2'b11, 127);
    entry.dep_mask = 6'h3F;
    put(base + 1, entry);
    put(base + 2, make(STEP_MRR, 2'b11, random_lanes(), 0));
    put(base + 3, search_of(STEP_RD_EYE, 2'($urandom_range(1, 3)), 127));
    put(base + 4, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 3; trial++) begin
      run($sformatf("re-measure %0d", trial), RUN_REMEASURE, base);
    end
    model.eye_plans.push_back(plan_pass(2));
    eye       = plan_pass(2);
    eye.ok    = 1'b0;
    eye.cause = CAUSE_NO_WINDOW;
    eye.pin   = 11;
    model.eye_plans.push_back(eye);
    run("re-measure failure", RUN_REMEASURE, base);
    eye             = plan_pass(3);
    eye.abort_point = 1;
    model.eye_plans.push_back(eye);
    run("re-measure abort", RUN_REMEASURE, base);
    // A switch in the second point, then an abort and a switch after the
    // first frame, each followed by the rest of the sub-sequence
    eye             = plan_pass(3);
    eye.abort_point = 2;
    for (int source = 0; source < 3; source++) begin
      eye.abort_switch   = 1'b1;
      model.abort_switch = source != 1;
      if (source == 0) model.eye_plans.push_back(eye);
      else model.abort_after_cmd = 1;
      run($sformatf(
          "re-measure %s in %s",
          (source == 1) ? "abort" : "switch",
          (source == 0) ? "a point" : "its first command"
          ), RUN_REMEASURE, base);
    end
    run("re-measure as plain sub", RUN_SUB, base);
    put(base + 3, search_of(STEP_GATE, 2'b11, 127));
    run("re-measure with a gate entry", RUN_REMEASURE, base);
    put(base + 3, make(STEP_SAVE, 2'b11, random_lanes(), 0));
    run("re-measure with a save", RUN_REMEASURE, base);

    // Nudge walk at the END. Only the END of the re-measure sub-sequence
    // waits, asleep, also after an abort. A stop and any other END do not.
    put(base, make(STEP_CMD, 2'b11, random_lanes(), 2));
    put(base + 1, search_of(STEP_RD_EYE, 2'b11, 127));
    put(base + 2, make(STEP_CMD, 2'b11, random_lanes(), 3));
    put(base + 3, make(STEP_WAIT, 2'b00, 8'h00, 8));
    put(base + 4, make(STEP_END, 2'b00, 8'h00, 0));
    for (int trial = 0; trial < 2; trial++) begin
      walk_run($sformatf("re-measure walk %0d", trial), RUN_REMEASURE, base, 1'b0);
    end
    eye             = plan_pass(3);
    eye.abort_point = 1;
    model.eye_plans.push_back(eye);
    walk_run("re-measure abort walk", RUN_REMEASURE, base, 1'b1);
    put(base + 1, search_of(STEP_GATE, 2'b11, 127));
    walk_run("re-measure illegal walk", RUN_REMEASURE, base, 1'b1);
    put(base + 1, make(STEP_MRR, 2'b11, random_lanes(), 1));
    walk_run("sub-sequence walk", RUN_SUB, base, 1'b1);

    // Sequencer clock of an oscillator round and of a re-measure of every
    // rank, with tables shaped like a tracking setup: two commands to start
    // the oscillators, 16 MRR entries of one lane each, and a re-measure of
    // 30 points per rank between training-mode commands and waits.
    begin
      longint round_open;
      longint round_cycles;
      longint start_open;
      longint start_cycles;
      base = 20;
      for (int step = 0; step < 2; step++) begin
        entry        = make(STEP_CMD, 2'b11, 8'hFF, 2);
        entry.op_src = OP_NONE;
        put(base + step, entry);
      end
      put(base + 2, make(STEP_END, 2'b00, 8'h00, 0));
      run("budget oscillator start", RUN_SUB, base);
      round_open   = last_run_open;
      round_cycles = last_run_cycles;
      start_open   = last_run_open;
      start_cycles = last_run_cycles;
      base         = 30;
      for (int step = 0; step < 16; step++) begin
        entry = make(STEP_MRR, 2'b11, lane_mask_t'(1 << (2 * (step / 4) + (step % 4) / 2)), 2);
        entry.op_src = OP_NONE;
        put(base + step, entry);
        for (int rank = 0; rank < NUM_RANKS; rank++) model.mrr_latency.push_back(20);
      end
      put(base + 16, make(STEP_END, 2'b00, 8'h00, 0));
      run("budget oscillator read", RUN_SUB, base);
      round_open += last_run_open;
      round_cycles += last_run_cycles;
      base = 70;
      put(base, make(STEP_CMD, 2'b11, 8'hFF, 4));
      put(base + 1, make(STEP_WAIT, 2'b00, 8'h00, 16));
      entry        = search_of(STEP_RD_EYE, 2'b11, 127);
      entry.bursts = 4'd3;
      put(base + 2, entry);
      put(base + 3, make(STEP_CMD, 2'b11, 8'hFF, 4));
      put(base + 4, make(STEP_WAIT, 2'b00, 8'h00, 8));
      put(base + 5, make(STEP_END, 2'b00, 8'h00, 0));
      for (int rank = 0; rank < NUM_RANKS; rank++) model.eye_plans.push_back(plan_pass(30));
      run("budget re-measure", RUN_REMEASURE, base);
      $display(
          "sleep budget: oscillator round %0d of %0d cycles with the clock open (start %0d of %0d), re-measure %0d of %0d",
          round_open, round_cycles, start_open, start_cycles, last_run_open, last_run_cycles);
    end

    // Search entries naming only ranks this build lacks run no step. A
    // sequence goes on to their exit, a re-measure to the next entry.
    base = 40;
    put(base, make(STEP_CMD, 2'b01, random_lanes(), 1));
    put(base + 1, search_of(STEP_RD_EYE, 2'(2'b11 << NUM_RANKS), EXIT_BASE));
    put(base + 2, make(STEP_END, 2'b00, 8'h00, 0));
    put_exit(1);
    run("search without a rank", RUN_START, base);
    run("re-measure without a rank", RUN_REMEASURE, base);

    // A search at the last entry has nothing to go on to after its exit
    put(TBL_DEPTH - 1, search_of(STEP_GATE, 2'b01, EXIT_BASE));
    run("search at the last entry", RUN_START, TBL_DEPTH - 1);

    // Low power active from the cycle after the take cycle. Each kind of
    // run still raises its bus request, in t + 2 unless a retrain saves
    // first, and ends as usual.
    base = 50;
    put(base, make(STEP_CMD, 2'b01, random_lanes(), 20));
    put(base + 1, make(STEP_END, 2'b00, 8'h00, 0));
    run("start, low power after take", RUN_START, base, 1'b0, -1, 1'b1);
    model.abort_after_cmd = 1;
    run("abort before a resume", RUN_START, base);
    run("resume, low power after take", RUN_RESUME, 0, 1'b0, -1, 1'b1);
    live_valid_mode = 1;
    run("retrain, low power after take", RUN_RETRAIN, base, 1'b0, -1, 1'b1);
    live_valid_mode = 0;
    run("retrain, no save, low power", RUN_RETRAIN, base, 1'b0, -1, 1'b1);
    live_valid_mode = -1;
    run("sub-sequence, low power", RUN_SUB, base, 1'b0, -1, 1'b1);
    run("start after low power", RUN_START, base);

    // Requests that must be ignored
    i_lp_active <= 1'b1;
    @(posedge clk);
    i_sub_req <= 1'b1;
    i_sub_idx <= tbl_idx_t'(base);
    repeat (8) @(posedge clk);
    expect_eq(o_status.busy, 0, "sub-sequence held back in low power");
    i_sub_req <= 1'b0;
    @(posedge clk);
    i_start <= 1'b1;
    @(posedge clk);
    i_start <= 1'b0;
    test_aborts <= test_aborts + 1;
    repeat (6) @(posedge clk);
    expect_eq(o_status.busy, 0, "start ignored in low power");
    expect_eq(o_trn_req, 0, "no bus request in low power");
    i_lp_active <= 1'b0;
    switch_hold = 1'b1;
    @(posedge clk);
    i_start <= 1'b1;
    @(posedge clk);
    i_start <= 1'b0;
    repeat (2) @(posedge clk);
    switch_hold = 1'b0;
    repeat (6) @(posedge clk);
    expect_eq(o_status.busy, 0, "start ignored during a switch abort");
    expect_eq(o_status.err_cause, last_cause, "idle abort left the cause alone");
    expect_eq(o_status.aborted, aborted_now, "idle abort left the flag alone");
    i_resume <= 1'b1;
    @(posedge clk);
    i_resume <= 1'b0;
    repeat (6) @(posedge clk);
    expect_eq(o_status.busy, 0, "resume ignored when not aborted");

    checks++;
    if (ref_mismatches != 0) begin
      fail($sformatf(
           "%0d cycles where the gated sequencer differs from the ungated one", ref_mismatches));
    end
    if (errors == 0 && checks > 500) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      if (checks <= 500) fail($sformatf("only %0d checks ran", checks));
      foreach (reasons[index]) $display("  %s", reasons[index]);
      $display("TEST FAILED (%0d errors, %0d checks)", errors, checks);
    end
    $finish;
  end

  initial begin
    #2_000_000;
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
