// Unit testbench of the read-eye, write-eye and re-measure search.
module tb_eye #(
    parameter bit PER_BIT_DESKEW = 1'b1
);
  import thn_pkg::*;
  import eye_tb_pkg::*;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  eye_if vif (.clk(clk));

  thn_eye #(
      .NUM_RANKS     (MAX_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_dut (
      .i_clk          (clk),
      .i_rst_n        (vif.rst_n),
      .i_cfg          (vif.cfg),
      .i_step         (vif.step),
      .i_step_start   (vif.step_start),
      .i_step_abort   (vif.step_abort),
      .o_point_req    (vif.point_req),
      .o_point_tag    (vif.point_tag),
      .i_point_valid  (vif.point_valid),
      .i_point        (vif.point),
      .o_vref_set_req (vif.vref_set_req),
      .o_trial_wvref  (vif.trial_wvref),
      .i_vref_set_done(vif.vref_set_done),
      .i_live_rd_code (vif.live_rd_code),
      .i_live_rd_left (vif.live_rd_left),
      .i_live_rd_right(vif.live_rd_right),
      .i_live_rd_vref (vif.live_rd_vref),
      .o_override     (vif.trial_override),
      .o_commit       (vif.commit),
      .o_commit_data  (vif.commit_data),
      .o_step_done    (vif.step_done),
      .o_step_ok      (vif.step_ok),
      .o_step_cause   (vif.step_cause),
      .o_step_pin     (vif.step_pin),
      .o_busy         (vif.busy)
  );

  initial begin
    eye_test test;
    test = new(vif, PER_BIT_DESKEW);
    test.run();
    $finish;
  end

endmodule
