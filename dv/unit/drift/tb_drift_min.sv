// Unit testbench of thn_drift in the minimal build.
module tb_drift_min;

  tb_drift #(
      .NUM_RANKS      (1),
      .PER_BIT_DESKEW (1'b0),
      .INBAND_TRACKING(1'b0)
  ) u_tb ();

endmodule
