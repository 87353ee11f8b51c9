// Training and drift-tracking logic of a four-channel LPDDR5X PHY.
module thn_top
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1,
    parameter bit INBAND_TRACKING = 1'b1
) (
    // CLOCKS AND RESETS
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pclk,
    input logic i_presetn,
    input logic i_aon_rst_n,
    input logic i_scan_mode,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // PHY UPDATE
    output logic       o_phyupd_req,
    output logic [1:0] o_phyupd_type,
    input  logic       i_phyupd_ack,

    // CONTROLLER UPDATE
    input  logic i_ctrlupd_req,
    input  fsp_t i_ctrlupd_fsp,
    output logic o_ctrlupd_ack,

    // LOW POWER
    input  logic       i_lp_req,
    input  logic [3:0] i_lp_wakeup,
    output logic       o_lp_ack,

    // TRAINING COMMAND
    output logic                                                  o_trn_req,
    input  logic                                                  i_trn_gnt,
    output ca_frame_t [NUM_CHANNELS-1:0]                          o_trn_ca,
    output logic      [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] o_trn_cs,
    output logic      [NUM_CHANNELS-1:0]                          o_trn_valid,

    // WRITE DATA AND RAW CAPTURE
    output lane_data_t [NUM_LANES-1:0] o_wr_data,
    output lane_mask_t                 o_wr_en,
    output lane_mask_t                 o_raw_req,

    // READ DATA
    input lane_data_t [NUM_LANES-1:0]                    i_rd_data,
    input lane_mask_t                                    i_rd_valid,
    input lane_mask_t                                    i_rd_capture,
    input rank_t      [NUM_LANES-1:0]                    i_rd_rank,
    input logic       [NUM_LANES-1:0][PINS_PER_LANE-1:0] i_rd_early,
    input logic       [NUM_LANES-1:0][PINS_PER_LANE-1:0] i_rd_late,
    input lane_mask_t                                    i_preamble,

    // CODES
    output code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0] o_rd_code,
    output code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0] o_wr_code,
    output vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_rd_vref,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_gate_code,
    output rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0] o_rd_lat,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_wck_code,
    output code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0] o_ca_code,

    // STATUS
    output logic [NUM_INTR-1:0] o_intr,
    output logic [         5:0] o_clk_en
);

  // RESETS
  logic rst_n;
  logic aon_rst_n;
  logic live_rst_n;  // power-on reset, or a core reset with the retention flag set

  thn_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  thn_rst_sync u_aon_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_aon_rst_n),
      .o_rst_n(aon_rst_n)
  );

  // INTERCONNECT
  cfg_t                                           cfg;
  cfg_t                                           cfg_image;
  logic                                           lock;
  logic                                           fw_start;
  logic                                           fw_abort;
  logic                                           fw_resume;
  seq_status_t                                    seq_status;
  seq_status_t                                    seq_own_status;  // without the kept bus
  logic                                           seq_done;
  logic                                           seq_error;
  logic                                           seq_busy;
  logic                                           search_active;
  logic                                           bus_held;  // by the sequencer
  logic                                           bus_held_all;  // also the kept bus
  logic                                           bus_held_r;  // bus held in the previous cycle
  logic                                           bus_owned;  // held now and before, flops only
  logic                                           switch_abort;

  logic                                           tbl_req;
  logic                                           tbl_we;
  tbl_idx_t                                       tbl_addr;
  logic         [       TBL_W-1:0]                tbl_wdata;
  logic                                           tbl_ack;
  logic                                           tbl_err;
  logic         [       TBL_W-1:0]                tbl_rdata;

  step_t                                          step;
  logic                                           step_start;
  logic                                           step_abort;
  logic                                           point_start;
  logic                                           point_valid;
  point_res_t                                     point;
  logic                                           vref_set_req;
  vref_t        [   NUM_LANES-1:0]                trial_wvref;
  logic                                           vref_set_done;

  // Search units, ORed below because only the unit of the running step drives them
  logic                                           point_req;
  tag_t                                           point_tag;
  override_t                                      override;
  logic                                           commit;
  logic                                           commit_owned;  // taken by every consumer
  commit_t                                        commit_data;
  logic                                           step_done;
  logic                                           step_ok;
  logic         [             3:0]                step_cause;
  pin_t                                           step_pin;
  logic                                           eye_point_req;
  tag_t                                           eye_point_tag;
  override_t                                      eye_override;
  logic                                           eye_commit;
  commit_t                                        eye_commit_data;
  logic                                           eye_step_done;
  logic                                           eye_step_ok;
  logic         [             3:0]                eye_step_cause;
  pin_t                                           eye_step_pin;
  logic                                           eye_busy;
  logic                                           lvl_point_req;
  tag_t                                           lvl_point_tag;
  override_t                                      lvl_override;
  logic                                           lvl_commit;
  commit_t                                        lvl_commit_data;
  logic                                           lvl_step_done;
  logic                                           lvl_step_ok;
  logic         [             3:0]                lvl_step_cause;
  pin_t                                           lvl_step_pin;
  logic                                           lvl_busy;
  logic                                           gate_point_req;
  tag_t                                           gate_point_tag;
  override_t                                      gate_override;
  logic                                           gate_commit;
  commit_t                                        gate_commit_data;
  logic                                           gate_step_done;
  logic                                           gate_step_ok;
  logic         [             3:0]                gate_step_cause;
  pin_t                                           gate_step_pin;
  logic                                           gate_busy;

  logic                                           rd_issue_valid;
  rd_issue_t                                      rd_issue;
  lane_mask_t                                     rd_pending;
  logic                                           stray_read;
  logic                                           mrr_valid;
  logic         [             7:0]                mrr_data;
  logic         [             1:0]                mrr_dst;
  lane_t                                          mrr_lane;
  rank_t                                          mrr_rank;
  logic         [   NUM_LANES-1:0][          7:0] rd_ui0;
  logic                                           lp_active;
  logic         [    NUM_PINS-1:0][ ERRCNT_W-1:0] err_cnt;
  lane_mask_t                                     wr_burst;
  ca_frame_t    [NUM_CHANNELS-1:0]                pat_ca_frame;
  logic                                           ca_next;
  lane_data_t   [   NUM_LANES-1:0]                exp_data;
  lane_data_t   [   NUM_LANES-1:0]                exp_mask;

  vref_t        [   NUM_RANKS-1:0][NUM_LANES-1:0] live_wvref;
  code_t        [   NUM_RANKS-1:0][ NUM_PINS-1:0] live_rd_code;
  span_t        [   NUM_RANKS-1:0][ NUM_PINS-1:0] live_rd_left;
  span_t        [   NUM_RANKS-1:0][ NUM_PINS-1:0] live_rd_right;
  logic         [   NUM_RANKS-1:0][ NUM_PINS-1:0] live_rd_pend_up;
  logic         [   NUM_RANKS-1:0][ NUM_PINS-1:0] live_rd_pend_down;
  vref_t        [   NUM_RANKS-1:0][NUM_LANES-1:0] live_rd_vref;
  logic                                           upd_busy;
  logic                                           cfg_error;
  logic                                           remeasure_req;
  logic                                           apply_retrain_req;
  pin_mask_t    [   NUM_RANKS-1:0]                rd_held;
  hold_info_t                                     hold_info;
  trk_applied_t                                   trk_applied;
  res_sel_t                                       res_sel;
  res_t                                           res;

  // Tracking
  logic                                           sub_req;
  tbl_idx_t                                       sub_idx;
  logic                                           sub_remeasure;
  logic                                           sub_done;
  logic                                           nudge_walk;  // the re-measure END waits for it
  logic                                           retrain_start;
  logic                                           drift_retrain;
  logic                                           drift_busy;
  logic                                           trk_valid;
  rank_t                                          trk_rank;
  logic                                           trk_wr;
  pin_mask_t                                      trk_up;
  pin_mask_t                                      trk_down;
  osc_t         [   NUM_RANKS-1:0][NUM_LANES-1:0] osc_base;
  logic         [   NUM_RANKS-1:0][NUM_LANES-1:0] osc_valid;
  logic                                           base_load;
  row_sel_t                                       base_sel;
  osc_t                                           base_value;
  logic                                           base_valid;

  // Set points and retention
  logic                                           save_req;
  logic                                           save_done;
  logic                                           reload_req;
  logic                                           seq_reload_req;
  logic                                           reload_done;
  logic                                           swap_req;
  fsp_t                                           swap_fsp;
  logic                                           swap_done;
  row_sel_t                                       row_sel;
  lane_state_t                                    row;
  logic                                           row_load;
  row_sel_t                                       row_load_sel;
  lane_state_t                                    row_load_data;
  logic                                           cfg_restore;
  cfg_t                                           cfg_restore_data;
  logic                                           lock_restore;
  logic                                           ret_save_req;
  logic                                           ret_save_done;
  fsp_t                                           live_fsp;
  logic         [     NUM_FSP-1:0]                fsp_valid;
  logic                                           fsp_live_valid;
  logic                                           live_owned;
  logic                                           fsp_untrained;
  logic                                           ret_valid;
  logic                                           hold;
  logic                                           fsp_busy;

  logic                                           clk_seq;
  logic                                           seq_sleep;
  lane_mask_t                                     seq_mrr_owed;
  logic                                           seq_mrr_due;
  logic         [            15:0]                seq_timer;
  logic                                           seq_timer_load;
  logic         [            15:0]                seq_timer_value;
  logic         [  MRR_TIME_W-1:0]                seq_time;
  logic         [  MRR_TIME_W-1:0]                seq_time_lag;
  logic                                           clk_pat;
  logic                                           clk_cmp;
  logic                                           clk_eye;
  logic                                           clk_lvl;
  logic                                           clk_gate;
  logic         [    NUM_INTR-1:0]                intr_event;

  // Bus and switch kept through a core reset
  logic                                           seq_trn_req;
  logic                                           apply_ctrlupd_ack;
  logic                                           kept_held;
  logic                                           kept_busy;
  logic                                           grant_left;  // i_trn_gnt up after o_trn_req fell
  logic                                           bus_taken;  // held, or not yet released
  logic                                           kept_reload_req;
  logic                                           ack_kept;
  logic                                           apply_phyupd_req;
  logic                                           upd_kept;
  logic                                           run_hold;  // no run may begin
  logic                                           start;
  logic                                           resume;
  logic                                           retrain_take;
  logic                                           sub_take;

  // REGISTERS
  thn_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_pclk            (i_pclk),
      .i_presetn         (i_presetn),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_pready          (o_pready),
      .o_prdata          (o_prdata),
      .o_pslverr         (o_pslverr),
      .i_core_hold       (hold),
      .i_cfg_restore     (cfg_restore),
      .i_cfg_restore_data(cfg_restore_data),
      .i_lock_restore    (lock_restore),
      .o_cfg_image       (cfg_image),
      .o_cfg             (cfg),
      .o_lock            (lock),
      .o_start           (fw_start),
      .o_abort           (fw_abort),
      .o_resume          (fw_resume),
      .i_seq_status      (seq_status),
      .o_tbl_req         (tbl_req),
      .o_tbl_we          (tbl_we),
      .o_tbl_addr        (tbl_addr),
      .o_tbl_wdata       (tbl_wdata),
      .i_tbl_ack         (tbl_ack),
      .i_tbl_err         (tbl_err),
      .i_tbl_rdata       (tbl_rdata),
      .o_res_sel         (res_sel),
      .i_res             (res),
      .i_err_cnt         (err_cnt),
      .i_mrr_valid       (mrr_valid),
      .i_mrr_data        (mrr_data),
      .i_live_fsp        (live_fsp),
      .i_fsp_valid       (fsp_valid),
      .i_ret_valid       (ret_valid),
      .i_live_owned      (live_owned),
      .i_hold_info       (hold_info),
      .i_intr_event      (intr_event),
      .o_intr            (o_intr)
  );

  always_comb begin
    intr_event                     = '0;
    intr_event[INTR_SEQ_DONE]      = seq_done;
    intr_event[INTR_SEQ_ERROR]     = seq_error;
    intr_event[INTR_RETRAIN]       = drift_retrain;
    intr_event[INTR_CFG_ERROR]     = cfg_error;
    intr_event[INTR_FSP_UNTRAINED] = fsp_untrained;
  end

  // BUS OWNERSHIP
  // Commits reach every code and the set-point store, so they are gated by a
  // flag made of flops only, and i_trn_gnt does not reach them. The flag
  // equals bus_held except in the first granted cycle, which carries no
  // commit because no frame has been issued yet.
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      bus_held_r <= 1'b0;
    end else begin
      bus_held_r <= bus_held;
    end
  end

  assign bus_owned = bus_held_r && seq_trn_req;
  assign commit_owned = commit && bus_owned;

  // KEPT THROUGH A CORE RESET
  // The live state is held through a core reset alone. After a power
  // collapse its flops have lost their values, and the retention flag then
  // makes the core reset reset them ahead of the restore.
  assign live_rst_n = rst_n || (aon_rst_n && !ret_valid);

  thn_keep u_keep (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_live_rst_n (live_rst_n),
      .i_rd_timeout (cfg.rd_timeout),
      .i_trn_req    (seq_trn_req),
      .i_trn_gnt    (i_trn_gnt),
      .i_commit     (commit_owned && !commit_data.win_only),
      .o_trn_req    (o_trn_req),
      .o_bus_held   (kept_held),
      .o_bus_busy   (kept_busy),
      .o_grant_left (grant_left),
      .o_reload_req (kept_reload_req),
      .i_reload_done(reload_done),
      .i_swap_req   (swap_req),
      .i_ctrlupd_req(i_ctrlupd_req),
      .i_ctrlupd_ack(apply_ctrlupd_ack),
      .o_ctrlupd_ack(o_ctrlupd_ack),
      .o_ack_kept   (ack_kept),
      .i_phyupd_req (apply_phyupd_req),
      .i_phyupd_ack (i_phyupd_ack),
      .o_phyupd_req (o_phyupd_req),
      .o_upd_kept   (upd_kept)
  );

  // The kept bus counts as a run for every unit that waits for one
  always_comb begin
    seq_status          = seq_own_status;
    seq_status.busy     = seq_own_status.busy || kept_busy;
    seq_status.bus_held = seq_own_status.bus_held || kept_held;
  end

  // A sub-sequence request that the sequencer already serves stays up
  // through the release of its own run, where the grant can outlast it.
  assign bus_held_all = bus_held || kept_held;
  assign run_hold     = kept_busy || ack_kept;
  assign start        = fw_start && !run_hold;
  assign resume       = fw_resume && !run_hold;
  assign retrain_take = retrain_start && !run_hold;
  assign sub_take     = sub_req && (!run_hold || seq_own_status.busy);
  assign reload_req   = seq_reload_req || kept_reload_req;

  // POWER AND CLOCK GATES
  // A sub-sequence request is held until it is done, so it wakes only an
  // idle sequencer. Counting it later would keep the sequencer and compare
  // clocks open for the whole oscillator round, the wait for the grant
  // included.
  thn_pm u_pm (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_scan_mode(i_scan_mode),
      .i_cfg(cfg),
      .i_seq_wake(start | resume | tbl_req | retrain_take | (sub_take & ~seq_status.busy)),
      .i_seq_busy(seq_busy),
      .i_seq_abort(fw_abort | switch_abort),
      .i_seq_event(point_req | point_valid | step_done | vref_set_req | stray_read),
      .i_seq_mrr_due(seq_mrr_due),
      .i_nudge_walk(nudge_walk),
      .i_seq_mrr_owed(seq_mrr_owed),
      .i_rd_valid(i_rd_valid),
      .i_rd_capture(i_rd_capture),
      .i_seq_sleep(seq_sleep),
      .i_seq_timer_load(seq_timer_load),
      .i_seq_timer_value(seq_timer_value),
      .o_seq_timer(seq_timer),
      .o_seq_time(seq_time),
      .o_seq_time_lag(seq_time_lag),
      .i_search_active(search_active),
      .i_eye_busy(eye_busy),
      .i_lvl_busy(lvl_busy),
      .i_gate_busy(gate_busy),
      .i_step_kind(step.kind),
      .i_rd_pending(rd_pending),
      .o_clk_seq(clk_seq),
      .o_clk_pat(clk_pat),
      .o_clk_cmp(clk_cmp),
      .o_clk_eye(clk_eye),
      .o_clk_lvl(clk_lvl),
      .o_clk_gate(clk_gate),
      .o_clk_en(o_clk_en),
      .i_lp_req(i_lp_req),
      .i_lp_wakeup(i_lp_wakeup),
      .o_lp_ack(o_lp_ack),
      .o_lp_active(lp_active),
      .i_upd_busy(upd_busy || ack_kept || upd_kept),
      .i_bus_held(bus_held_all),
      .i_seq_running(seq_status.busy),
      .i_fsp_busy(fsp_busy),
      .i_hold(hold),
      .o_ret_save_req(ret_save_req),
      .i_ret_save_done(ret_save_done)
  );

  // SEQUENCER
  thn_seq #(
      .NUM_RANKS(NUM_RANKS)
  ) u_seq (
      .i_clk           (clk_seq),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_start         (start),
      .i_abort         (fw_abort),
      .i_resume        (resume),
      .i_switch_abort  (switch_abort),
      .o_status        (seq_own_status),
      .o_done          (seq_done),
      .o_error         (seq_error),
      .o_busy          (seq_busy),
      .o_search_active (search_active),
      .o_bus_held      (bus_held),
      .i_sub_req       (sub_take),
      .i_sub_idx       (sub_idx),
      .i_sub_remeasure (sub_remeasure),
      .i_nudge_walk    (nudge_walk),
      .o_sub_done      (sub_done),
      .i_retrain_start (retrain_take),
      .i_tbl_req       (tbl_req),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .o_tbl_ack       (tbl_ack),
      .o_tbl_err       (tbl_err),
      .o_tbl_rdata     (tbl_rdata),
      .o_trn_req       (seq_trn_req),
      .i_trn_gnt       (i_trn_gnt),
      .o_ca_frame      (o_trn_ca),
      .o_ca_cs         (o_trn_cs),
      .o_ca_valid      (o_trn_valid),
      .o_wr_burst      (wr_burst),
      .o_raw_req       (o_raw_req),
      .i_pat_ca_frame  (pat_ca_frame),
      .o_ca_next       (ca_next),
      .o_step          (step),
      .o_step_start    (step_start),
      .o_step_abort    (step_abort),
      .i_point_req     (point_req),
      .i_point_tag     (point_tag),
      .o_point_start   (point_start),
      .i_point_valid   (point_valid),
      .i_step_done     (step_done),
      .i_step_ok       (step_ok),
      .i_step_cause    (step_cause),
      .i_step_pin      (step_pin),
      .i_vref_set_req  (vref_set_req),
      .i_trial_wvref   (trial_wvref),
      .o_vref_set_done (vref_set_done),
      .o_rd_issue_valid(rd_issue_valid),
      .o_rd_issue      (rd_issue),
      .i_rd_pending    (rd_pending),
      .i_stray_read    (stray_read),
      .i_rd_valid      (i_rd_valid),
      .i_rd_capture    (i_rd_capture),
      .i_rd_ui0        (rd_ui0),
      .o_mrr_valid     (mrr_valid),
      .o_mrr_data      (mrr_data),
      .o_mrr_dst       (mrr_dst),
      .o_mrr_lane      (mrr_lane),
      .o_mrr_rank      (mrr_rank),
      .o_save_req      (save_req),
      .i_save_done     (save_done),
      .o_reload_req    (seq_reload_req),
      .i_reload_done   (reload_done && !kept_reload_req),
      .i_fsp_live_valid(fsp_live_valid),
      .i_lp_active     (lp_active),
      .i_live_wvref    (live_wvref),
      .o_sleep         (seq_sleep),
      .o_mrr_owed      (seq_mrr_owed),
      .o_mrr_due       (seq_mrr_due),
      .i_timer         (seq_timer),
      .o_timer_load    (seq_timer_load),
      .o_timer_value   (seq_timer_value),
      .i_time          (seq_time),
      .i_time_lag      (seq_time_lag)
  );

  // UI 0 of DQ0..DQ7 of every lane, the bits a mode-register read returns
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      rd_ui0[lane] = i_rd_data[lane][7:0];
    end
  end

  // PATTERN GENERATOR
  thn_patgen u_patgen (
      .i_clk        (clk_pat),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_step       (step),
      .i_step_start (step_start),
      .i_point_start(point_start),
      .i_wr_burst   (wr_burst),
      .i_rd_valid   (i_rd_valid),
      .i_rd_capture (i_rd_capture),
      .i_ca_next    (ca_next),
      .o_ca_frame   (pat_ca_frame),
      .o_wr_data    (o_wr_data),
      .o_wr_en      (o_wr_en),
      .o_exp_data   (exp_data),
      .o_exp_mask   (exp_mask)
  );

  // COMPARE
  thn_cmp u_cmp (
      .i_clk           (clk_cmp),
      .i_rst_n         (rst_n),
      .i_seq_start     ((start | resume) & ~seq_status.busy),
      .i_rd_issue_valid(rd_issue_valid),
      .i_rd_issue      (rd_issue),
      .i_rd_data       (i_rd_data),
      .i_rd_valid      (i_rd_valid),
      .i_rd_capture    (i_rd_capture),
      .i_preamble      (i_preamble),
      .i_exp_data      (exp_data),
      .i_exp_mask      (exp_mask),
      .o_point_valid   (point_valid),
      .o_point         (point),
      .o_rd_pending    (rd_pending),
      .o_stray_read    (stray_read),
      .o_err_cnt       (err_cnt)
  );

  // EYE SEARCH
  thn_eye #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_eye (
      .i_clk          (clk_eye),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_step         (step),
      .i_step_start   (step_start),
      .i_step_abort   (step_abort),
      .o_point_req    (eye_point_req),
      .o_point_tag    (eye_point_tag),
      .i_point_valid  (point_valid),
      .i_point        (point),
      .o_vref_set_req (vref_set_req),
      .o_trial_wvref  (trial_wvref),
      .i_vref_set_done(vref_set_done),
      .i_live_rd_code (live_rd_code),
      .i_live_rd_left (live_rd_left),
      .i_live_rd_right(live_rd_right),
      .i_live_rd_vref (live_rd_vref),
      .o_override     (eye_override),
      .o_commit       (eye_commit),
      .o_commit_data  (eye_commit_data),
      .o_step_done    (eye_step_done),
      .o_step_ok      (eye_step_ok),
      .o_step_cause   (eye_step_cause),
      .o_step_pin     (eye_step_pin),
      .o_busy         (eye_busy)
  );

  // LEVELING AND CA TRAINING
  thn_lvl #(
      .NUM_RANKS(NUM_RANKS)
  ) u_lvl (
      .i_clk        (clk_lvl),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_step       (step),
      .i_step_start (step_start),
      .i_step_abort (step_abort),
      .o_point_req  (lvl_point_req),
      .o_point_tag  (lvl_point_tag),
      .i_point_valid(point_valid),
      .i_point      (point),
      .o_override   (lvl_override),
      .o_commit     (lvl_commit),
      .o_commit_data(lvl_commit_data),
      .o_step_done  (lvl_step_done),
      .o_step_ok    (lvl_step_ok),
      .o_step_cause (lvl_step_cause),
      .o_step_pin   (lvl_step_pin),
      .o_busy       (lvl_busy)
  );

  // GATE AND READ LATENCY
  thn_gate #(
      .NUM_RANKS(NUM_RANKS)
  ) u_gate (
      .i_clk        (clk_gate),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_step       (step),
      .i_step_start (step_start),
      .i_step_abort (step_abort),
      .o_point_req  (gate_point_req),
      .o_point_tag  (gate_point_tag),
      .i_point_valid(point_valid),
      .i_point      (point),
      .o_override   (gate_override),
      .o_commit     (gate_commit),
      .o_commit_data(gate_commit_data),
      .o_step_done  (gate_step_done),
      .o_step_ok    (gate_step_ok),
      .o_step_cause (gate_step_cause),
      .o_step_pin   (gate_step_pin),
      .o_busy       (gate_busy)
  );

  assign point_req   = eye_point_req | lvl_point_req | gate_point_req;
  assign point_tag   = eye_point_tag | lvl_point_tag | gate_point_tag;
  assign override    = eye_override | lvl_override | gate_override;
  assign commit      = eye_commit | lvl_commit | gate_commit;
  assign commit_data = eye_commit_data | lvl_commit_data | gate_commit_data;
  assign step_done   = eye_step_done | lvl_step_done | gate_step_done;
  assign step_ok     = eye_step_ok | lvl_step_ok | gate_step_ok;
  assign step_cause  = eye_step_cause | lvl_step_cause | gate_step_cause;
  assign step_pin    = eye_step_pin | lvl_step_pin | gate_step_pin;

  // DRIFT TRACKING
  thn_drift #(
      .NUM_RANKS      (NUM_RANKS),
      .PER_BIT_DESKEW (PER_BIT_DESKEW),
      .INBAND_TRACKING(INBAND_TRACKING)
  ) u_drift (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_live_rst_n       (live_rst_n),
      .i_cfg              (cfg),
      .i_bus_held         (bus_held_all),
      .i_seq_busy         (seq_status.busy),
      .i_lp_active        (lp_active),
      .i_switch           (swap_req),
      .i_rd_valid         (i_rd_valid),
      .i_rd_capture       (i_rd_capture),
      .i_rd_rank          (i_rd_rank),
      .i_rd_early         (i_rd_early),
      .i_rd_late          (i_rd_late),
      .o_sub_req          (sub_req),
      .o_sub_idx          (sub_idx),
      .o_sub_remeasure    (sub_remeasure),
      .i_sub_done         (sub_done),
      .o_retrain_start    (retrain_start),
      .o_retrain_event    (drift_retrain),
      .i_mrr_valid        (mrr_valid),
      .i_mrr_data         (mrr_data),
      .i_mrr_dst          (mrr_dst),
      .i_mrr_lane         (mrr_lane),
      .i_mrr_rank         (mrr_rank),
      .o_trk_valid        (trk_valid),
      .o_trk_rank         (trk_rank),
      .o_trk_wr           (trk_wr),
      .o_trk_up           (trk_up),
      .o_trk_down         (trk_down),
      .i_trk_applied      (trk_applied),
      .i_remeasure_req    (remeasure_req),
      .i_retrain_req      (apply_retrain_req),
      .o_rd_held          (rd_held),
      .o_hold_info        (hold_info),
      .o_nudge_walk       (nudge_walk),
      .i_commit           (commit_owned),
      .i_commit_data      (commit_data),
      .i_live_rd_left     (live_rd_left),
      .i_live_rd_right    (live_rd_right),
      .i_live_rd_pend_up  (live_rd_pend_up),
      .i_live_rd_pend_down(live_rd_pend_down),
      .o_osc_base         (osc_base),
      .o_osc_valid        (osc_valid),
      .i_base_load        (base_load),
      .i_base_sel         (base_sel),
      .i_base_value       (base_value),
      .i_base_valid       (base_valid),
      .o_busy             (drift_busy)
  );

  // LIVE CODES AND UPDATES
  // A controller update waits for the release cycle of a run, so a grant
  // that outlasts the request still counts as a taken bus here.
  assign bus_taken = bus_held_all || grant_left;

  thn_apply #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_apply (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_live_rst_n       (live_rst_n),
      .i_cfg              (cfg),
      .i_override         (override),
      .i_commit           (commit_owned),
      .i_commit_data      (commit_data),
      .i_bus_held         (bus_taken),
      .i_seq_busy         (seq_status.busy),
      .i_lp_active        (lp_active),
      .i_hold             (hold),
      .i_trk_valid        (trk_valid),
      .i_trk_rank         (trk_rank),
      .i_trk_wr           (trk_wr),
      .i_trk_up           (trk_up),
      .i_trk_down         (trk_down),
      .o_remeasure_req    (remeasure_req),
      .o_retrain_req      (apply_retrain_req),
      .i_rd_held          (rd_held),
      .o_trk_applied      (trk_applied),
      .o_live_rd_code     (live_rd_code),
      .o_live_rd_left     (live_rd_left),
      .o_live_rd_right    (live_rd_right),
      .o_live_rd_vref     (live_rd_vref),
      .o_live_rd_pend_up  (live_rd_pend_up),
      .o_live_rd_pend_down(live_rd_pend_down),
      .o_phyupd_req       (apply_phyupd_req),
      .o_phyupd_type      (o_phyupd_type),
      .i_phyupd_ack       (i_phyupd_ack),
      .i_ctrlupd_req      (i_ctrlupd_req),
      .i_ctrlupd_fsp      (i_ctrlupd_fsp),
      .o_ctrlupd_ack      (apply_ctrlupd_ack),
      .o_switch_abort     (switch_abort),
      .o_upd_busy         (upd_busy),
      .i_live_fsp         (live_fsp),
      .i_fsp_valid        (fsp_valid),
      .o_swap_req         (swap_req),
      .o_swap_fsp         (swap_fsp),
      .i_swap_done        (swap_done),
      .i_row_sel          (row_sel),
      .o_row              (row),
      .i_row_load         (row_load),
      .i_row_load_sel     (row_load_sel),
      .i_row_load_data    (row_load_data),
      .o_rd_code          (o_rd_code),
      .o_wr_code          (o_wr_code),
      .o_rd_vref          (o_rd_vref),
      .o_gate_code        (o_gate_code),
      .o_rd_lat           (o_rd_lat),
      .o_wck_code         (o_wck_code),
      .o_ca_code          (o_ca_code),
      .o_wr_vref          (live_wvref),
      .i_res_sel          (res_sel),
      .o_res              (res),
      .o_cfg_error        (cfg_error)
  );

  // SET POINTS AND RETENTION
  logic fsp_save_done;
  logic fsp_ret_save_done;

  thn_fsp #(
      .NUM_RANKS(NUM_RANKS)
  ) u_fsp (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_aon_rst_n       (aon_rst_n),
      .i_live_rst_n      (live_rst_n),
      .i_save_req        (save_req),
      .o_save_done       (fsp_save_done),
      .i_reload_req      (reload_req),
      .o_reload_done     (reload_done),
      .i_commit          (commit_owned),
      .i_commit_win_only (commit_data.win_only),
      .i_swap_req        (swap_req),
      .i_swap_fsp        (swap_fsp),
      .o_swap_done       (swap_done),
      .o_row_sel         (row_sel),
      .i_row             (row),
      .o_row_load        (row_load),
      .o_row_load_sel    (row_load_sel),
      .o_row_load_data   (row_load_data),
      .i_osc_base        (osc_base),
      .i_osc_valid       (osc_valid),
      .o_base_load       (base_load),
      .o_base_sel        (base_sel),
      .o_base_value      (base_value),
      .o_base_valid      (base_valid),
      .i_cfg_image       (cfg_image),
      .i_lock            (lock),
      .o_cfg_restore     (cfg_restore),
      .o_cfg_restore_data(cfg_restore_data),
      .o_lock_restore    (lock_restore),
      .i_ret_save_req    (ret_save_req),
      .o_ret_save_done   (fsp_ret_save_done),
      .i_lp_req          (i_lp_req),
      .o_live_fsp        (live_fsp),
      .o_fsp_valid       (fsp_valid),
      .o_fsp_live_valid  (fsp_live_valid),
      .o_live_owned      (live_owned),
      .o_fsp_untrained   (fsp_untrained),
      .o_ret_valid       (ret_valid),
      .o_hold            (hold),
      .o_busy            (fsp_busy)
  );

  // An always-on reset in the cycle of a save done makes the store write the
  // rows again, so the done is dropped here. The store leaves this term out
  // because a path from its reset port to an output port could not meet its
  // partition port budgets.
  assign save_done     = fsp_save_done && aon_rst_n;
  assign ret_save_done = fsp_ret_save_done && aon_rst_n;

  // The tracking unit's busy flag is for power monitoring in simulation only
  logic unused_top;
  assign unused_top = drift_busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_top_no_frame_in_ctrlupd :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_ctrlupd_ack |-> !(|o_trn_valid))
  else $error("thn_top: training frame issued during a controller-update acknowledge");

  thn_top_commit_owned :
  assert property (@(posedge i_clk) disable iff (!rst_n) commit && bus_held |-> bus_owned)
  else $error("thn_top: commit in the first cycle of a bus grant");

  thn_top_owned_is_held :
  assert property (@(posedge i_clk) disable iff (!rst_n) bus_owned |-> bus_held)
  else $error("thn_top: i_trn_gnt dropped while o_trn_req was still high");

  thn_top_trial_codes_with_bus :
  assert property (@(posedge i_clk) disable iff (!rst_n) override.en |-> bus_held)
  else $error("thn_top: trial override driven without the command bus");

  thn_top_one_search_unit :
  assert property (@(posedge i_clk) disable iff (!rst_n) $onehot0(
      {eye_point_req, lvl_point_req, gate_point_req}
  ) && $onehot0(
      {eye_commit, lvl_commit, gate_commit}
  ) && $onehot0(
      {eye_step_done, lvl_step_done, gate_step_done}
  ))
  else $error("thn_top: two search units drive the shared step signals at once");
`endif

endmodule
