// Reset synchronizer wrapper.
module thn_rst_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  localparam int STAGES = 2;

  // The reset level is sampled like data because every flop in the block
  // resets synchronously, so both edges reach o_rst_n STAGES clocks late.
  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], i_rst_n};
  end

  assign o_rst_n = stage_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_rst_sync_delay :
  assert property (@(posedge i_clk) !i_rst_n |-> ##STAGES !o_rst_n);
`endif

endmodule
