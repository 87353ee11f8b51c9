// Unit testbench of thn_drift with in-band tracking and per-lane deskew.
module tb_drift_lane;

  tb_drift #(
      .NUM_RANKS      (2),
      .PER_BIT_DESKEW (1'b0),
      .INBAND_TRACKING(1'b1)
  ) u_tb ();

endmodule
