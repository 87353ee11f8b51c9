// thn_patgen_lane as the write path and the compare read it: beat data only from a beat of a point on.
module thn_patgen_lane_point_view
  import thn_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  pat_mode_t                     i_mode,
    input  logic       [      PRBS_W-1:0] i_seed,
    input  lane_data_t                    i_rdc_data,
    input  lane_data_t                    i_fixed_data,
    input  lane_data_t                    i_exp_mask,
    input  logic       [UI_PER_CYCLE-1:0] i_dm_pattern,
    input  logic                          i_point_start,
    input  logic                          i_wr_advance,
    input  logic                          i_exp_advance,
    output lane_data_t                    o_wr_data,
    output lane_data_t                    o_exp_data,
    output lane_data_t                    o_exp_mask
);

  lane_data_t wr_data;
  lane_data_t exp_data;

  thn_patgen_lane u_lane (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_mode       (i_mode),
      .i_seed       (i_seed),
      .i_rdc_data   (i_rdc_data),
      .i_fixed_data (i_fixed_data),
      .i_exp_mask   (i_exp_mask),
      .i_dm_pattern (i_dm_pattern),
      .i_point_start(i_point_start),
      .i_wr_advance (i_wr_advance),
      .i_exp_advance(i_exp_advance),
      .o_wr_data    (wr_data),
      .o_exp_data   (exp_data),
      .o_exp_mask   (o_exp_mask)
  );

  // BEATS OF A POINT
  // Write data leaves and expected data is compared only for the beats of a
  // point, so the view shows each stream from its first beat at or after the
  // first point start.
  logic started_r;
  logic wr_read_r;
  logic exp_read_r;
  logic in_point;

  assign in_point = started_r || i_point_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      wr_read_r  <= 1'b0;
      exp_read_r <= 1'b0;
    end else begin
      started_r  <= in_point;
      wr_read_r  <= wr_read_r || (in_point && i_wr_advance);
      exp_read_r <= exp_read_r || (in_point && i_exp_advance);
    end
  end

  assign o_wr_data  = wr_read_r ? wr_data : '0;
  assign o_exp_data = exp_read_r ? exp_data : '0;

endmodule
