// Reset synchronizer wrapper.
module thn_rst_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  localparam int STAGES = 2;

  // Entry into reset bypasses the stages, so the block is in reset from the
  // first cycle of i_rst_n low even while the stages still hold their
  // power-up values. Release is delayed by STAGES clocks. i_rst_n comes from
  // this clock domain, so the bypass cannot glitch.
  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], i_rst_n};
  end

  assign o_rst_n = stage_r[STAGES-1] & i_rst_n;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_rst_sync_entry :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rst_n);

  thn_rst_sync_release :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> !o_rst_n ##1 !o_rst_n);
`endif

endmodule
