// Formal harness of thn_eye: no point request with step done or a Vref-set request.
module thn_eye_fv
  import thn_pkg::*;
#(
    parameter int NUM_RANKS      = 1,
    parameter bit PER_BIT_DESKEW = 1'b0
) (
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input cfg_t                                      i_cfg,
    input step_t                                     i_step,
    input logic                                      i_step_start,
    input logic                                      i_step_abort,
    input logic                                      i_point_valid,
    input point_res_t                                i_point,
    input logic                                      i_vref_set_done,
    input code_t      [NUM_RANKS-1:0][ NUM_PINS-1:0] i_live_rd_code,
    input span_t      [NUM_RANKS-1:0][ NUM_PINS-1:0] i_live_rd_left,
    input span_t      [NUM_RANKS-1:0][ NUM_PINS-1:0] i_live_rd_right,
    input vref_t      [NUM_RANKS-1:0][NUM_LANES-1:0] i_live_rd_vref
);

  // START IN RESET
  logic init = 1'b1;
  always_ff @(posedge i_clk) init <= 1'b0;

  // DUT
  logic                      point_req;
  tag_t                      point_tag;
  logic                      vref_set_req;
  vref_t     [NUM_LANES-1:0] trial_wvref;
  override_t                 override;
  logic                      commit;
  commit_t                   commit_data;
  logic                      step_done;
  logic                      step_ok;
  logic      [          3:0] step_cause;
  pin_t                      step_pin;
  logic                      busy;

  thn_eye #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_eye (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n && !init),
      .i_cfg          (i_cfg),
      .i_step         (i_step),
      .i_step_start   (i_step_start),
      .i_step_abort   (i_step_abort),
      .o_point_req    (point_req),
      .o_point_tag    (point_tag),
      .i_point_valid  (i_point_valid),
      .i_point        (i_point),
      .o_vref_set_req (vref_set_req),
      .o_trial_wvref  (trial_wvref),
      .i_vref_set_done(i_vref_set_done),
      .i_live_rd_code (i_live_rd_code),
      .i_live_rd_left (i_live_rd_left),
      .i_live_rd_right(i_live_rd_right),
      .i_live_rd_vref (i_live_rd_vref),
      .o_override     (override),
      .o_commit       (commit),
      .o_commit_data  (commit_data),
      .o_step_done    (step_done),
      .o_step_ok      (step_ok),
      .o_step_cause   (step_cause),
      .o_step_pin     (step_pin),
      .o_busy         (busy)
  );

  // PROPERTIES
  // Every input is free. The rule holds whatever the sequencer, the compare
  // and the configuration do.
  always @(posedge i_clk) begin
    if (!init && i_rst_n) begin
      assert (!(point_req && (step_done || vref_set_req)));

      // The depth reaches a point request, a Vref-set request and a step done
      cover (point_req);
      cover (vref_set_req);
      cover (step_done);
    end
  end

endmodule
