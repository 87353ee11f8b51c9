// Formal harness of thn_lvl or thn_gate: no point request in the cycle of step done.
module thn_search_fv
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 1
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input cfg_t       i_cfg,
    input step_t      i_step,
    input logic       i_step_start,
    input logic       i_step_abort,
    input logic       i_point_valid,
    input point_res_t i_point
);

  // START IN RESET
  logic init = 1'b1;
  always_ff @(posedge i_clk) init <= 1'b0;

  // DUT
  logic            point_req;
  tag_t            point_tag;
  override_t       override;
  logic            commit;
  commit_t         commit_data;
  logic            step_done;
  logic            step_ok;
  logic      [3:0] step_cause;
  pin_t            step_pin;
  logic            busy;

  // The sby task names the unit, thn_lvl or thn_gate, whose ports are alike
  `THN_SEARCH_UNIT #(
      .NUM_RANKS(NUM_RANKS)
  ) u_unit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n && !init),
      .i_cfg        (i_cfg),
      .i_step       (i_step),
      .i_step_start (i_step_start),
      .i_step_abort (i_step_abort),
      .o_point_req  (point_req),
      .o_point_tag  (point_tag),
      .i_point_valid(i_point_valid),
      .i_point      (i_point),
      .o_override   (override),
      .o_commit     (commit),
      .o_commit_data(commit_data),
      .o_step_done  (step_done),
      .o_step_ok    (step_ok),
      .o_step_cause (step_cause),
      .o_step_pin   (step_pin),
      .o_busy       (busy)
  );

  // PROPERTIES
  // Every input is free. The rule holds whatever the sequencer, the compare
  // and the configuration do.
  always @(posedge i_clk) begin
    if (!init && i_rst_n) begin
      assert (!(point_req && step_done));

      // The depth reaches a point request and a step done
      cover (point_req);
      cover (step_done);
    end
  end

endmodule
