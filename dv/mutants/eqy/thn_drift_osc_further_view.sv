// thn_drift_osc as the nudge reads it: the further steps only in the last stage of a commit pipeline.
module thn_drift_osc_further_view
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_wr_track,
    input  logic                                           i_rd_track,
    input  logic         [          7:0]                   i_step_thr,
    input  logic         [         11:0]                   i_retrain_thr,
    input  logic                                           i_take,
    input  logic                                           i_mrr_valid,
    input  logic         [          7:0]                   i_mrr_data,
    input  logic         [          1:0]                   i_mrr_dst,
    input  lane_t                                          i_mrr_lane,
    input  rank_t                                          i_mrr_rank,
    input  logic                                           i_clear,
    input  logic         [NUM_RANKS-1:0][   NUM_LANES-1:0] i_forget,
    output pin_mask_t    [NUM_RANKS-1:0][             1:0] o_set_up,
    output pin_mask_t    [NUM_RANKS-1:0][             1:0] o_set_down,
    input  pin_mask_t    [NUM_RANKS-1:0][             1:0] i_sent,
    input  trk_applied_t                                   i_trk_applied,
    input  pin_mask_t    [NUM_RANKS-1:0]                   i_rd_pend_up,
    input  pin_mask_t    [NUM_RANKS-1:0]                   i_rd_pend_down,
    output pin_mask_t    [NUM_RANKS-1:0]                   o_rd_owe_up,
    output pin_mask_t    [NUM_RANKS-1:0]                   o_rd_owe_down,
    input  logic                                           i_remeasure,
    output further_t     [NUM_RANKS-1:0][NUM_CHANNELS-1:0] o_rd_further,
    output logic         [NUM_RANKS-1:0][NUM_CHANNELS-1:0] o_rd_further_full,
    output pin_mask_t    [NUM_RANKS-1:0]                   o_rd_missed_up,
    output pin_mask_t    [NUM_RANKS-1:0]                   o_rd_missed_down,
    output pin_mask_t    [NUM_RANKS-1:0]                   o_rd_busy,
    input  logic         [NUM_RANKS-1:0][   NUM_LANES-1:0] i_hold,
    output osc_t         [NUM_RANKS-1:0][   NUM_LANES-1:0] o_osc_base,
    output logic         [NUM_RANKS-1:0][   NUM_LANES-1:0] o_osc_valid,
    input  logic                                           i_base_load,
    input  row_sel_t                                       i_base_sel,
    input  osc_t                                           i_base_value,
    input  logic                                           i_base_valid,
    output logic                                           o_retrain,
    output logic                                           o_busy
);

  localparam int LAST_STAGE = 4;

  further_t [NUM_RANKS-1:0][NUM_CHANNELS-1:0] further;
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0] further_full;
  logic     [ LAST_STAGE:0]                   sample_r;

  thn_drift_osc #(
      .NUM_RANKS(NUM_RANKS)
  ) u_osc (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_live_rst_n     (i_rst_n),
      .i_wr_track       (i_wr_track),
      .i_rd_track       (i_rd_track),
      .i_step_thr       (i_step_thr),
      .i_retrain_thr    (i_retrain_thr),
      .i_take           (i_take),
      .i_mrr_valid      (i_mrr_valid),
      .i_mrr_data       (i_mrr_data),
      .i_mrr_dst        (i_mrr_dst),
      .i_mrr_lane       (i_mrr_lane),
      .i_mrr_rank       (i_mrr_rank),
      .i_clear          (i_clear),
      .i_forget         (i_forget),
      .o_set_up         (o_set_up),
      .o_set_down       (o_set_down),
      .i_sent           (i_sent),
      .i_trk_applied    (i_trk_applied),
      .i_rd_pend_up     (i_rd_pend_up),
      .i_rd_pend_down   (i_rd_pend_down),
      .o_rd_owe_up      (o_rd_owe_up),
      .o_rd_owe_down    (o_rd_owe_down),
      .o_rd_further     (further),
      .o_rd_further_full(further_full),
      .o_rd_missed_up   (o_rd_missed_up),
      .o_rd_missed_down (o_rd_missed_down),
      .o_rd_busy        (o_rd_busy),
      .i_hold           (i_hold),
      .o_osc_base       (o_osc_base),
      .o_osc_valid      (o_osc_valid),
      .i_base_load      (i_base_load),
      .i_base_sel       (i_base_sel),
      .i_base_value     (i_base_value),
      .i_base_valid     (i_base_valid),
      .o_retrain        (o_retrain),
      .o_busy           (o_busy)
  );

  // Commit pipeline of thn_drift_nudge, without its clears
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r <= '0;
    end else begin
      sample_r <= {sample_r[LAST_STAGE-1:0], i_remeasure};
    end
  end

  assign o_rd_further      = sample_r[LAST_STAGE] ? further : '0;
  assign o_rd_further_full = sample_r[LAST_STAGE] ? further_full : '0;

endmodule
