// Internal nets of thn_top sampled by the covergroups.
// Arrays of the one-rank build are zero-extended to two ranks.
/* verilator lint_off WIDTHEXPAND */
interface tb_cover_if;
  import thn_pkg::*;

  // SEQUENCER AND STEPS
  logic                                                   rst_n;
  logic                                                   busy;
  logic                                                   bus_held;
  step_t                                                  step;
  logic                                                   step_start;
  logic                                                   sub_req;
  logic                                                   retrain_start;
  logic                                                   remeasure_req;
  logic                                                   lock;
  cfg_t                                                   cfg;
  logic      [ NUM_INTR-1:0]                              intr_event;

  // SET POINTS
  logic                                                   save_req;
  logic                                                   reload_req;
  logic                                                   swap_req;
  logic                                                   ret_save_req;
  logic                                                   hold;
  logic                                                   fsp_busy;
  fsp_t                                                   live_fsp;
  logic      [  NUM_FSP-1:0]                              fsp_valid;

  // TRACKING
  logic                                                   trk_valid;
  rank_t                                                  trk_rank;
  logic                                                   trk_wr;
  pin_mask_t                                              trk_up;
  pin_mask_t                                              trk_down;
  span_t     [MAX_RANKS-1:0][          1:0][NUM_PINS-1:0] live_left;  // kind 0 read, 1 write
  span_t     [MAX_RANKS-1:0][          1:0][NUM_PINS-1:0] live_right;
  logic                                                   mrr_valid;
  logic      [          7:0]                              mrr_data;
  logic      [          1:0]                              mrr_dst;
  lane_t                                                  mrr_lane;
  rank_t                                                  mrr_rank;
  osc_t      [MAX_RANKS-1:0][NUM_LANES-1:0]               osc_base;
  logic      [MAX_RANKS-1:0][NUM_LANES-1:0]               osc_valid;

  assign rst_n         = tb_top.u_dut.rst_n;
  assign busy          = tb_top.u_dut.seq_status.busy;
  assign bus_held      = tb_top.u_dut.seq_status.bus_held;
  assign step          = tb_top.u_dut.step;
  assign step_start    = tb_top.u_dut.step_start;
  assign sub_req       = tb_top.u_dut.sub_req;
  assign retrain_start = tb_top.u_dut.retrain_start;
  assign remeasure_req = tb_top.u_dut.remeasure_req;
  assign lock          = tb_top.u_dut.lock;
  assign cfg           = tb_top.u_dut.cfg;
  assign intr_event    = tb_top.u_dut.intr_event;
  assign save_req      = tb_top.u_dut.save_req;
  assign reload_req    = tb_top.u_dut.reload_req;
  assign swap_req      = tb_top.u_dut.swap_req;
  assign ret_save_req  = tb_top.u_dut.ret_save_req;
  assign hold          = tb_top.u_dut.hold;
  assign fsp_busy      = tb_top.u_dut.fsp_busy;
  assign live_fsp      = tb_top.u_dut.live_fsp;
  assign fsp_valid     = tb_top.u_dut.fsp_valid;
  assign trk_valid     = tb_top.u_dut.trk_valid;
  assign trk_rank      = tb_top.u_dut.trk_rank;
  assign trk_wr        = tb_top.u_dut.trk_wr;
  assign trk_up        = tb_top.u_dut.trk_up;
  assign trk_down      = tb_top.u_dut.trk_down;
  assign live_left     = tb_top.u_dut.u_apply.live_left;
  assign live_right    = tb_top.u_dut.u_apply.live_right;
  assign mrr_valid     = tb_top.u_dut.mrr_valid;
  assign mrr_data      = tb_top.u_dut.mrr_data;
  assign mrr_dst       = tb_top.u_dut.mrr_dst;
  assign mrr_lane      = tb_top.u_dut.mrr_lane;
  assign mrr_rank      = tb_top.u_dut.mrr_rank;
  assign osc_base      = tb_top.u_dut.osc_base;
  assign osc_valid     = tb_top.u_dut.osc_valid;
endinterface
/* verilator lint_on WIDTHEXPAND */
