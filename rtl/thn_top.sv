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
  cfg_t                                       cfg;
  logic                                       lock;
  logic                                       fw_start;
  logic                                       fw_abort;
  logic                                       fw_resume;
  seq_status_t                                seq_status;
  logic                                       seq_done;
  logic                                       seq_error;
  logic                                       seq_busy;
  logic                                       search_active;
  logic                                       bus_held;
  logic                                       switch_abort;

  logic                                       tbl_req;
  logic                                       tbl_we;
  tbl_idx_t                                   tbl_addr;
  logic        [    TBL_W-1:0]                tbl_wdata;
  logic                                       tbl_ack;
  logic                                       tbl_err;
  logic        [    TBL_W-1:0]                tbl_rdata;

  step_t                                      step;
  logic                                       step_start;
  logic                                       step_abort;
  logic                                       point_req;
  tag_t                                       point_tag;
  logic                                       point_start;
  logic                                       point_valid;
  point_res_t                                 point;
  logic                                       step_done;
  logic                                       step_ok;
  logic        [          3:0]                step_cause;
  pin_t                                       step_pin;
  logic                                       vref_set_req;
  vref_t       [NUM_LANES-1:0]                trial_wvref;
  logic                                       vref_set_done;
  logic                                       eye_busy;

  logic                                       rd_issue_valid;
  rd_issue_t                                  rd_issue;
  lane_mask_t                                 rd_pending;
  logic                                       stray_read;
  logic                                       mrr_valid;
  logic        [          7:0]                mrr_data;
  logic        [          1:0]                mrr_dst;
  logic        [NUM_LANES-1:0][          7:0] rd_ui0;
  logic                                       lp_active;
  logic                                       sub_done;  // read by the tracking unit, not built yet
  logic        [ NUM_PINS-1:0][ ERRCNT_W-1:0] err_cnt;
  lane_mask_t                                 wr_burst;
  lane_data_t  [NUM_LANES-1:0]                exp_data;
  lane_data_t  [NUM_LANES-1:0]                exp_mask;

  override_t                                  override;
  logic                                       commit;
  commit_t                                    commit_data;
  vref_t       [NUM_RANKS-1:0][NUM_LANES-1:0] live_wvref;
  fsp_t                                       live_fsp;
  logic        [  NUM_FSP-1:0]                fsp_valid;
  logic                                       upd_busy;
  logic                                       cfg_error;
  logic                                       fsp_untrained;
  logic                                       remeasure_req;
  logic                                       retrain_req;
  res_sel_t                                   res_sel;
  res_t                                       res;

  logic                                       clk_seq;
  logic                                       clk_pat;
  logic                                       clk_cmp;
  logic                                       clk_eye;
  logic        [ NUM_INTR-1:0]                intr_event;

  // REGISTERS
  thn_regs u_regs (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_pclk      (i_pclk),
      .i_presetn   (i_presetn),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .i_pprot     (i_pprot),
      .o_pready    (o_pready),
      .o_prdata    (o_prdata),
      .o_pslverr   (o_pslverr),
      .i_core_hold (1'b0),
      .o_cfg       (cfg),
      .o_lock      (lock),
      .o_start     (fw_start),
      .o_abort     (fw_abort),
      .o_resume    (fw_resume),
      .i_seq_status(seq_status),
      .o_tbl_req   (tbl_req),
      .o_tbl_we    (tbl_we),
      .o_tbl_addr  (tbl_addr),
      .o_tbl_wdata (tbl_wdata),
      .i_tbl_ack   (tbl_ack),
      .i_tbl_err   (tbl_err),
      .i_tbl_rdata (tbl_rdata),
      .o_res_sel   (res_sel),
      .i_res       (res),
      .i_err_cnt   (err_cnt),
      .i_mrr_valid (mrr_valid),
      .i_mrr_data  (mrr_data),
      .i_live_fsp  (live_fsp),
      .i_fsp_valid (fsp_valid),
      .i_intr_event(intr_event),
      .o_intr      (o_intr)
  );

  always_comb begin
    intr_event                     = '0;
    intr_event[INTR_SEQ_DONE]      = seq_done;
    intr_event[INTR_SEQ_ERROR]     = seq_error;
    intr_event[INTR_RETRAIN]       = retrain_req;
    intr_event[INTR_CFG_ERROR]     = cfg_error;
    intr_event[INTR_FSP_UNTRAINED] = fsp_untrained;
  end

  // POWER AND CLOCK GATES
  thn_pm u_pm (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_scan_mode    (i_scan_mode),
      .i_cfg          (cfg),
      .i_seq_wake     (fw_start | fw_abort | fw_resume | tbl_req | switch_abort),
      .i_seq_busy     (seq_busy),
      .i_search_active(search_active),
      .i_eye_busy     (eye_busy),
      .i_rd_pending   (rd_pending),
      .o_clk_seq      (clk_seq),
      .o_clk_pat      (clk_pat),
      .o_clk_cmp      (clk_cmp),
      .o_clk_eye      (clk_eye),
      .o_clk_en       (o_clk_en),
      .i_lp_req       (i_lp_req),
      .i_lp_wakeup    (i_lp_wakeup),
      .o_lp_ack       (o_lp_ack),
      .o_lp_active    (lp_active),
      .i_upd_busy     (upd_busy),
      .i_bus_held     (bus_held),
      .i_seq_running  (seq_status.busy)
  );

  // SEQUENCER
  thn_seq #(
      .NUM_RANKS(NUM_RANKS)
  ) u_seq (
      .i_clk           (clk_seq),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_start         (fw_start),
      .i_abort         (fw_abort),
      .i_resume        (fw_resume),
      .i_switch_abort  (switch_abort),
      .o_status        (seq_status),
      .o_done          (seq_done),
      .o_error         (seq_error),
      .o_busy          (seq_busy),
      .o_search_active (search_active),
      .o_bus_held      (bus_held),
      .i_sub_req       (1'b0),
      .i_sub_idx       ('0),
      .o_sub_done      (sub_done),
      .i_tbl_req       (tbl_req),
      .i_tbl_we        (tbl_we),
      .i_tbl_addr      (tbl_addr),
      .i_tbl_wdata     (tbl_wdata),
      .o_tbl_ack       (tbl_ack),
      .o_tbl_err       (tbl_err),
      .o_tbl_rdata     (tbl_rdata),
      .o_trn_req       (o_trn_req),
      .i_trn_gnt       (i_trn_gnt),
      .o_ca_frame      (o_trn_ca),
      .o_ca_cs         (o_trn_cs),
      .o_ca_valid      (o_trn_valid),
      .o_wr_burst      (wr_burst),
      .o_raw_req       (o_raw_req),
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
      .i_lp_active     (lp_active),
      .i_live_wvref    (live_wvref)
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
      .i_point_start(point_start),
      .i_wr_burst   (wr_burst),
      .i_rd_valid   (i_rd_valid),
      .i_rd_capture (i_rd_capture),
      .o_wr_data    (o_wr_data),
      .o_wr_en      (o_wr_en),
      .o_exp_data   (exp_data),
      .o_exp_mask   (exp_mask)
  );

  // COMPARE
  thn_cmp u_cmp (
      .i_clk           (clk_cmp),
      .i_rst_n         (rst_n),
      .i_seq_start     ((fw_start | fw_resume) & ~seq_status.busy),
      .i_rd_issue_valid(rd_issue_valid),
      .i_rd_issue      (rd_issue),
      .i_rd_data       (i_rd_data),
      .i_rd_valid      (i_rd_valid),
      .i_rd_capture    (i_rd_capture),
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
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_eye (
      .i_clk          (clk_eye),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_step         (step),
      .i_step_start   (step_start),
      .i_step_abort   (step_abort),
      .o_point_req    (point_req),
      .o_point_tag    (point_tag),
      .i_point_valid  (point_valid),
      .i_point        (point),
      .o_vref_set_req (vref_set_req),
      .o_trial_wvref  (trial_wvref),
      .i_vref_set_done(vref_set_done),
      .o_override     (override),
      .o_commit       (commit),
      .o_commit_data  (commit_data),
      .o_step_done    (step_done),
      .o_step_ok      (step_ok),
      .o_step_cause   (step_cause),
      .o_step_pin     (step_pin),
      .o_busy         (eye_busy)
  );

  // LIVE CODES AND UPDATES
  thn_apply #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_apply (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_override     (override),
      .i_commit       (commit),
      .i_commit_data  (commit_data),
      .i_bus_held     (bus_held),
      .i_seq_busy     (seq_status.busy),
      .i_lp_active    (lp_active),
      .i_trk_valid    (1'b0),
      .i_trk_rank     ('0),
      .i_trk_wr       (1'b0),
      .i_trk_up       ('0),
      .i_trk_down     ('0),
      .o_remeasure_req(remeasure_req),
      .o_retrain_req  (retrain_req),
      .o_phyupd_req   (o_phyupd_req),
      .o_phyupd_type  (o_phyupd_type),
      .i_phyupd_ack   (i_phyupd_ack),
      .i_ctrlupd_req  (i_ctrlupd_req),
      .i_ctrlupd_fsp  (i_ctrlupd_fsp),
      .o_ctrlupd_ack  (o_ctrlupd_ack),
      .o_switch_abort (switch_abort),
      .o_live_fsp     (live_fsp),
      .o_fsp_valid    (fsp_valid),
      .o_upd_busy     (upd_busy),
      .o_rd_code      (o_rd_code),
      .o_wr_code      (o_wr_code),
      .o_rd_vref      (o_rd_vref),
      .o_gate_code    (o_gate_code),
      .o_rd_lat       (o_rd_lat),
      .o_wck_code     (o_wck_code),
      .o_ca_code      (o_ca_code),
      .o_wr_vref      (live_wvref),
      .i_res_sel      (res_sel),
      .o_res          (res),
      .o_cfg_error    (cfg_error),
      .o_fsp_untrained(fsp_untrained)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_top_no_frame_in_ctrlupd :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_ctrlupd_ack |-> !(|o_trn_valid))
  else $error("thn_top: training frame issued during a controller-update acknowledge");

  thn_top_trial_codes_with_bus :
  assert property (@(posedge i_clk) disable iff (!rst_n) override.en |-> bus_held)
  else $error("thn_top: trial override driven without the command bus");
`endif

endmodule
