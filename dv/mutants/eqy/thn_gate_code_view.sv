// thn_gate as thn_apply sees it: a gate or latency trial code only in each lane's pin 0.
module thn_gate_code_view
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

  override_t override;

  thn_gate u_gate (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cfg(i_cfg),
      .i_step(i_step),
      .i_step_start(i_step_start),
      .i_step_abort(i_step_abort),
      .o_point_req(o_point_req),
      .o_point_tag(o_point_tag),
      .i_point_valid(i_point_valid),
      .i_point(i_point),
      .o_override(override),
      .o_commit(o_commit),
      .o_commit_data(o_commit_data),
      .o_step_done(o_step_done),
      .o_step_ok(o_step_ok),
      .o_step_cause(o_step_cause),
      .o_step_pin(o_step_pin),
      .o_busy(o_busy)
  );

  // Gate and latency overrides reach the codes through each lane's pin 0 only
  always_comb begin
    o_override = override;
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      if (pin % PINS_PER_LANE != 0) o_override.code[pin] = '0;
    end
  end

endmodule
