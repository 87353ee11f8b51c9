// thn_lvl as the sequencer drives and reads it: a step held while the unit is busy, the pin read with done.
module thn_lvl_step_view
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input step_t i_step,
    input logic i_step_start,
    input logic i_step_abort,
    output logic o_point_req,
    output tag_t o_point_tag,
    input logic i_point_valid,
    input point_res_t i_point,
    output override_t o_override,
    output logic o_commit,
    output commit_t o_commit_data,
    output logic o_step_done,
    output logic o_step_ok,
    output logic [3:0] o_step_cause,
    output pin_t o_step_pin,
    output logic o_busy
);

  // STEP REGISTER
  // The step and its start pulse leave registers together, and a new step
  // is taken only while the unit is idle and not in its start cycle.
  step_t step_r;
  logic  step_start_r;
  logic  take;
  pin_t  step_pin;

  assign take = !o_busy && !step_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r       <= '0;
      step_start_r <= 1'b0;
    end else begin
      step_start_r <= take && i_step_start;
      if (take) begin
        step_r <= i_step;
      end
    end
  end

  thn_lvl u_lvl (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(i_cfg),
      .i_step(step_r),
      .i_step_start(step_start_r),
      .i_step_abort(i_step_abort),
      .o_point_req(o_point_req),
      .o_point_tag(o_point_tag),
      .i_point_valid(i_point_valid),
      .i_point(i_point),
      .o_override(o_override),
      .o_commit(o_commit),
      .o_commit_data(o_commit_data),
      .o_step_done(o_step_done),
      .o_step_ok(o_step_ok),
      .o_step_cause(o_step_cause),
      .o_step_pin(step_pin),
      .o_busy(o_busy)
  );

  // Failing pin, sampled with the step done only
  assign o_step_pin = o_step_done ? step_pin : '0;

endmodule
