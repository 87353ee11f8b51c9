// thn_seq_mrr as thn_drift reads it: the value fields only with the value's valid pulse.
module thn_seq_mrr_value_view
  import thn_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic       [          15:0]      i_rd_timeout,
    input  logic       [MRR_TIME_W-1:0]      i_time,
    input  logic       [MRR_TIME_W-1:0]      i_time_lag,
    input  logic                             i_issue,
    input  lane_mask_t                       i_lanes,
    input  lane_t                            i_lane,
    input  rank_t                            i_rank,
    input  logic       [           1:0]      i_dst,
    input  tbl_idx_t                         i_err_entry,
    output logic                             o_full,
    output logic                             o_idle,
    output logic                             o_work,
    output logic                             o_due,
    output lane_mask_t                       o_owed,
    output logic                             o_timeout,
    output tbl_idx_t                         o_timeout_entry,
    input  lane_mask_t                       i_rd_valid,
    input  lane_mask_t                       i_rd_capture,
    input  logic       [ NUM_LANES-1:0][7:0] i_rd_ui0,
    output logic                             o_mrr_valid,
    output logic       [           7:0]      o_mrr_data,
    output logic       [           1:0]      o_mrr_dst,
    output lane_t                            o_mrr_lane,
    output rank_t                            o_mrr_rank
);

  logic  mrr_valid;
  rank_t mrr_rank;

  thn_seq_mrr u_mrr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_timeout   (i_rd_timeout),
      .i_time         (i_time),
      .i_time_lag     (i_time_lag),
      .i_issue        (i_issue),
      .i_lanes        (i_lanes),
      .i_lane         (i_lane),
      .i_rank         (i_rank),
      .i_dst          (i_dst),
      .i_err_entry    (i_err_entry),
      .o_full         (o_full),
      .o_idle         (o_idle),
      .o_work         (o_work),
      .o_due          (o_due),
      .o_owed         (o_owed),
      .o_timeout      (o_timeout),
      .o_timeout_entry(o_timeout_entry),
      .i_rd_valid     (i_rd_valid),
      .i_rd_capture   (i_rd_capture),
      .i_rd_ui0       (i_rd_ui0),
      .o_mrr_valid    (mrr_valid),
      .o_mrr_data     (o_mrr_data),
      .o_mrr_dst      (o_mrr_dst),
      .o_mrr_lane     (o_mrr_lane),
      .o_mrr_rank     (mrr_rank)
  );

  // The oscillator rounds compare the rank only with the valid pulse
  assign o_mrr_valid = mrr_valid;
  assign o_mrr_rank  = mrr_valid ? mrr_rank : '0;

endmodule
