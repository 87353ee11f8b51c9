// Integrated clock gate wrapper.
module thn_clkgate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);

`ifdef THN_ASAP7

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_clk)
  );

`else

  // BEHAVIORAL MODEL
  logic en_r;

  always_latch begin
    if (!i_clk) begin
      en_r = i_en | i_test_en;
    end
  end

  assign o_clk = i_clk & en_r;

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_clkgate_enable_known :
  assert property (@(posedge i_clk) !$isunknown({i_en, i_test_en}));
`endif

endmodule
