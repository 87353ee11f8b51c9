// Multi-flop synchronizer wrapper.
module thn_sync #(
    parameter int               WIDTH       = 1,
    parameter int               STAGES      = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = stage_r[STAGES-1];

  if (STAGES < 2) begin : g_stages_check
    $error("thn_sync: STAGES must be at least 2");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_sync_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_q == RESET_VALUE);
`endif

endmodule
