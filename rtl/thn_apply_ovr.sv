// Registered broadcast of the trial override, one copy per lane.
module thn_apply_ovr
  import thn_pkg::*;
#(
    parameter  int NUM_RANKS      = 2,
    parameter  bit PER_BIT_DESKEW = 1'b1,
    localparam int NUM_TARGETS    = 6
) (
    input  logic                                                          i_clk,
    input  logic                                                          i_rst_n,
    input  override_t                                                     i_override,
    output logic      [NUM_LANES-1:0][    NUM_RANKS-1:0][NUM_TARGETS-1:0] o_hit,
    output code_t     [NUM_LANES-1:0][PINS_PER_LANE-1:0]                  o_code,
    output vref_t     [NUM_LANES-1:0]                                     o_vref
);

  // SINGLE COPY
  // Codes and Vref are not reset. They are read only behind en, which is.
  logic                       en_r;
  logic       [          2:0] target_r;
  rank_t                      rank_r;
  lane_mask_t                 lane_mask_r;
  code_t      [ NUM_PINS-1:0] code_r;
  vref_t      [NUM_LANES-1:0] vref_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r        <= 1'b0;
      target_r    <= TGT_RD;
      rank_r      <= '0;
      lane_mask_r <= '0;
    end else begin
      en_r        <= i_override.en;
      target_r    <= i_override.target;
      rank_r      <= i_override.rank;
      lane_mask_r <= i_override.lane_mask;
    end
  end

  always_ff @(posedge i_clk) begin
    code_r <= i_override.code;
    vref_r <= i_override.vref;
  end

  // PER-LANE COPY
  logic  [NUM_LANES-1:0][    NUM_RANKS-1:0][NUM_TARGETS-1:0] hit_r;
  logic  [NUM_LANES-1:0][    NUM_RANKS-1:0][NUM_TARGETS-1:0] hit_nxt;
  code_t [NUM_LANES-1:0][PINS_PER_LANE-1:0]                  lane_code_r;
  code_t [NUM_LANES-1:0][PINS_PER_LANE-1:0]                  lane_code_nxt;
  vref_t [NUM_LANES-1:0]                                     lane_vref_r;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        for (int target = 0; target < NUM_TARGETS; target++) begin
          hit_nxt[lane][rank][target] = en_r && lane_mask_r[lane]
              && rank_r == rank_t'(rank) && int'(target_r) == target;
        end
      end

      // Without per-bit deskew the lane's pin 0 code drives all nine pins
      for (int slot = 0; slot < PINS_PER_LANE; slot++) begin
        lane_code_nxt[lane][slot] = code_r[lane*PINS_PER_LANE+(PER_BIT_DESKEW?slot : 0)];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_r <= '0;
    end else begin
      hit_r <= hit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    lane_code_r <= lane_code_nxt;
    lane_vref_r <= vref_r;
  end

  assign o_hit  = hit_r;
  assign o_code = lane_code_r;
  assign o_vref = lane_vref_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    thn_ovr_one_hit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hit_r[lane]))
    else $error("thn_apply_ovr: override hits two targets or ranks of one lane");
  end
`endif

endmodule
