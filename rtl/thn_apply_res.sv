// Registered readout of the live state of one pin.
module thn_apply_res
  import thn_pkg::*;
#(
    parameter  int NUM_RANKS = 2,
    localparam int NUM_KINDS = 2
) (
    input  logic                                                                 i_clk,
    input  logic                                                                 i_rst_n,
    input  res_sel_t                                                             i_res_sel,
    input  code_t    [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0]             i_code,
    input  logic     [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] i_left,
    input  logic     [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] i_right,
    input  logic     [NUM_RANKS-1:0][    NUM_PINS-1:0]                           i_two_region,
    input  vref_t    [NUM_RANKS-1:0][   NUM_LANES-1:0]                           i_rd_vref,
    input  vref_t    [NUM_RANKS-1:0][   NUM_LANES-1:0]                           i_wr_vref,
    input  code_t    [NUM_RANKS-1:0][   NUM_LANES-1:0]                           i_gate_code,
    input  rdlat_t   [NUM_RANKS-1:0][   NUM_LANES-1:0]                           i_rd_lat,
    input  code_t    [NUM_RANKS-1:0][   NUM_LANES-1:0]                           i_wck_code,
    input  code_t    [NUM_RANKS-1:0][NUM_CHANNELS-1:0]                           i_ca_code,
    output res_t                                                                 o_res
);

  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;
  localparam int NUM_SPANS = 4;  // read left, read right, write left, write right
  localparam int LANE_W = $bits(lane_t);
  localparam int SLOT_W = $clog2(PINS_PER_LANE);
  localparam int SEL_PINS = 2 ** $bits(pin_t);
  localparam int LANES_PER_CHANNEL = NUM_LANES / NUM_CHANNELS;

  // PIN TABLES
  function automatic logic [SEL_PINS-1:0][LANE_W-1:0] lane_table();
    logic [LANE_W-1:0] lane = '0;
    int position = 0;
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      lane_table[pin] = lane;
      position++;
      if (position == PINS_PER_LANE) begin
        position = 0;
        lane++;
      end
    end
    for (int pin = NUM_PINS; pin < SEL_PINS; pin++) begin
      lane_table[pin] = '0;
    end
  endfunction

  function automatic logic [SEL_PINS-1:0][SLOT_W-1:0] slot_table();
    logic [SLOT_W-1:0] position = '0;
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      slot_table[pin] = position;
      position++;
      if (int'(position) == PINS_PER_LANE) begin
        position = '0;
      end
    end
    for (int pin = NUM_PINS; pin < SEL_PINS; pin++) begin
      slot_table[pin] = '0;
    end
  endfunction

  localparam logic [SEL_PINS-1:0][LANE_W-1:0] PIN_LANE = lane_table();
  localparam logic [SEL_PINS-1:0][SLOT_W-1:0] PIN_SLOT = slot_table();

  // STAGE 1, PIN WITHIN EACH LANE AND RANK
  res_t  [NUM_LANES-1:0]                            lane_res_r;
  res_t  [NUM_LANES-1:0]                            lane_res_nxt;
  logic  [NUM_LANES-1:0][NUM_SPANS-1:0][SPAN_W-1:0] lane_span_r;
  logic  [NUM_LANES-1:0][NUM_SPANS-1:0][SPAN_W-1:0] lane_span_nxt;
  lane_t                                            sel_lane_r;
  logic                                             sel_valid_r;
  logic  [   SLOT_W-1:0]                            sel_slot;
  logic                                             sel_valid;

  assign sel_slot  = PIN_SLOT[i_res_sel.pin];
  assign sel_valid = int'(i_res_sel.pin) < NUM_PINS && int'(i_res_sel.rank) < NUM_RANKS;

  always_comb begin
    lane_res_nxt  = '0;
    lane_span_nxt = '0;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      if (i_res_sel.rank == rank_t'(rank)) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int index = 0; index < PINS_PER_LANE; index++) begin
            if (int'(sel_slot) == index) begin
              automatic int pin = lane * PINS_PER_LANE + index;
              lane_res_nxt[lane].rd_code    = i_code[rank][KIND_RD][pin];
              lane_res_nxt[lane].wr_code    = i_code[rank][KIND_WR][pin];
              lane_res_nxt[lane].two_region = i_two_region[rank][pin];
              lane_span_nxt[lane][0]        = i_left[rank][KIND_RD][pin];
              lane_span_nxt[lane][1]        = i_right[rank][KIND_RD][pin];
              lane_span_nxt[lane][2]        = i_left[rank][KIND_WR][pin];
              lane_span_nxt[lane][3]        = i_right[rank][KIND_WR][pin];
            end
          end
          lane_res_nxt[lane].rd_vref   = i_rd_vref[rank][lane];
          lane_res_nxt[lane].wr_vref   = i_wr_vref[rank][lane];
          lane_res_nxt[lane].gate_code = i_gate_code[rank][lane];
          lane_res_nxt[lane].rd_lat    = i_rd_lat[rank][lane];
          lane_res_nxt[lane].wck_code  = i_wck_code[rank][lane];
        end
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          for (int member = 0; member < LANES_PER_CHANNEL; member++) begin
            lane_res_nxt[channel*LANES_PER_CHANNEL+member].ca_code = i_ca_code[rank][channel];
          end
        end
      end
    end
  end

  // STAGE 2, ACROSS LANES
  res_t                             pick_res_r;
  logic [NUM_SPANS-1:0][SPAN_W-1:0] pick_span_r;
  logic                             pick_valid_r;

  // STAGE 3, MARGIN FORMAT
  res_t                             res_r;
  res_t                             res_nxt;

  always_comb begin
    res_nxt          = pick_res_r;
    res_nxt.rd_left  = saturate(pick_span_r[0]);
    res_nxt.rd_right = saturate(pick_span_r[1]);
    res_nxt.wr_left  = saturate(pick_span_r[2]);
    res_nxt.wr_right = saturate(pick_span_r[3]);
    if (!pick_valid_r) begin
      res_nxt = '0;
    end
  end

  function automatic margin_t saturate(input logic [SPAN_W-1:0] span);
    return span[SPAN_W-1] ? '1 : span[MARGIN_W-1:0];
  endfunction

  // REGISTERS
  // Readout data is not reset. The select and valid bits are, and so is the
  // output register, so nothing unknown leaves the block.
  always_ff @(posedge i_clk) begin
    lane_res_r  <= lane_res_nxt;
    lane_span_r <= lane_span_nxt;
    pick_res_r  <= lane_res_r[sel_lane_r];
    pick_span_r <= lane_span_r[sel_lane_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_lane_r   <= '0;
      sel_valid_r  <= 1'b0;
      pick_valid_r <= 1'b0;
      res_r        <= '0;
    end else begin
      sel_lane_r   <= PIN_LANE[i_res_sel.pin];
      sel_valid_r  <= sel_valid;
      pick_valid_r <= sel_valid_r;
      res_r        <= res_nxt;
    end
  end

  assign o_res = res_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_res_invalid_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pick_valid_r |=> o_res == '0)
  else $error("thn_apply_res: a result for an invalid pin or rank is not zero");
`endif

endmodule
