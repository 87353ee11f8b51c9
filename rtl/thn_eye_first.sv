// Lowest flagged pin, found per lane and then across lanes in two stages.
module thn_eye_first
  import thn_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  pin_mask_t i_flags,
    output logic      o_found,
    output pin_t      o_pin
);

  // STAGE 1, PER LANE
  lane_mask_t                 lane_found_nxt;
  pin_t       [NUM_LANES-1:0] lane_pin_nxt;
  lane_mask_t                 lane_found_r;
  pin_t       [NUM_LANES-1:0] lane_pin_r;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_found_nxt[lane] = 1'b0;
      lane_pin_nxt[lane]   = pin_t'(lane * PINS_PER_LANE);
      for (int pin = PINS_PER_LANE - 1; pin >= 0; pin--) begin
        if (i_flags[lane*PINS_PER_LANE+pin]) begin
          lane_found_nxt[lane] = 1'b1;
          lane_pin_nxt[lane]   = pin_t'(lane * PINS_PER_LANE + pin);
        end
      end
    end
  end

  // STAGE 2, ACROSS LANES
  logic found_nxt;
  pin_t pin_nxt;
  logic found_r;
  pin_t pin_r;

  always_comb begin
    found_nxt = 1'b0;
    pin_nxt   = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (lane_found_r[lane]) begin
        found_nxt = 1'b1;
        pin_nxt   = lane_pin_r[lane];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_found_r <= '0;
      lane_pin_r   <= '0;
      found_r      <= 1'b0;
      pin_r        <= '0;
    end else begin
      lane_found_r <= lane_found_nxt;
      lane_pin_r   <= lane_pin_nxt;
      found_r      <= found_nxt;
      pin_r        <= pin_nxt;
    end
  end

  assign o_found = found_r;
  assign o_pin   = pin_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_eye_first_pin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pin < pin_t'(NUM_PINS))
  else $error("thn_eye_first: pin index out of range");

  thn_eye_first_none_flagged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flags == '0 ##1 i_flags == '0 |=> !o_found)
  else $error("thn_eye_first: found a pin with no flag raised");
`endif

endmodule
