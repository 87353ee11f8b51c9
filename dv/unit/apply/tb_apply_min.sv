// Unit testbench of thn_apply in the minimal build.
module tb_apply_min;

  tb_apply #(
      .NUM_RANKS     (1),
      .PER_BIT_DESKEW(1'b0)
  ) u_tb ();

endmodule
