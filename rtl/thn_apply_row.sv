// Registered readout of the live state of one rank and lane, in set-point row format.
module thn_apply_row
  import thn_pkg::*;
#(
    parameter  int NUM_RANKS = 2,
    localparam int NUM_KINDS = 2
) (
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  row_sel_t                                                    i_row_sel,
    input  code_t       [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0] i_code,
    input  span_t       [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0] i_left,
    input  span_t       [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0] i_right,
    input  logic        [NUM_RANKS-1:0][    NUM_PINS-1:0]               i_two_region,
    input  vref_t       [NUM_RANKS-1:0][   NUM_LANES-1:0]               i_rd_vref,
    input  vref_t       [NUM_RANKS-1:0][   NUM_LANES-1:0]               i_wr_vref,
    input  code_t       [NUM_RANKS-1:0][   NUM_LANES-1:0]               i_gate_code,
    input  rdlat_t      [NUM_RANKS-1:0][   NUM_LANES-1:0]               i_rd_lat,
    input  code_t       [NUM_RANKS-1:0][   NUM_LANES-1:0]               i_wck_code,
    input  code_t       [NUM_RANKS-1:0][NUM_CHANNELS-1:0]               i_ca_code,
    output lane_state_t                                                 o_row
);

  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;
  localparam int LANES_PER_CHANNEL = NUM_LANES / NUM_CHANNELS;

  function automatic margin_t saturate(input span_t span);
    return span[SPAN_W-1] ? '1 : span[MARGIN_W-1:0];
  endfunction

  // EVERY ROW IN ROW FORMAT
  lane_state_t [NUM_RANKS-1:0][NUM_LANES-1:0] rows;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      localparam int FIRST_PIN = lane * PINS_PER_LANE;

      for (genvar slot = 0; slot < PINS_PER_LANE; slot++) begin : g_pin
        assign rows[rank][lane].code.rd_code[slot] = i_code[rank][KIND_RD][FIRST_PIN+slot];
        assign rows[rank][lane].code.wr_code[slot] = i_code[rank][KIND_WR][FIRST_PIN+slot];
        assign rows[rank][lane].win.rd_left[slot] = saturate(i_left[rank][KIND_RD][FIRST_PIN+slot]);
        assign rows[rank][lane].win.rd_right[slot] = saturate(
            i_right[rank][KIND_RD][FIRST_PIN+slot]
        );
        assign rows[rank][lane].win.wr_left[slot] = saturate(i_left[rank][KIND_WR][FIRST_PIN+slot]);
        assign rows[rank][lane].win.wr_right[slot] = saturate(
            i_right[rank][KIND_WR][FIRST_PIN+slot]
        );
      end

      assign rows[rank][lane].code.osc_valid = 1'b0;
      assign rows[rank][lane].code.osc_base = '0;
      assign rows[rank][lane].code.two_region = i_two_region[rank][FIRST_PIN+:PINS_PER_LANE];
      assign rows[rank][lane].code.wr_vref = i_wr_vref[rank][lane];
      assign rows[rank][lane].code.ca_code = i_ca_code[rank][lane/LANES_PER_CHANNEL];
      assign rows[rank][lane].code.wck_code = i_wck_code[rank][lane];
      assign rows[rank][lane].code.rd_lat = i_rd_lat[rank][lane];
      assign rows[rank][lane].code.gate_code = i_gate_code[rank][lane];
      assign rows[rank][lane].code.rd_vref = i_rd_vref[rank][lane];
    end
  end

  // SELECT
  // A select of an absent rank reads as zero.
  lane_state_t row_nxt;
  lane_state_t row_r;

  if (NUM_RANKS == 1) begin : g_one_rank
    assign row_nxt = i_row_sel.rank == '0 ? rows[0][i_row_sel.lane] : '0;
  end else begin : g_ranks
    assign row_nxt = rows[i_row_sel.rank][i_row_sel.lane];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r <= '0;
    end else begin
      row_r <= row_nxt;
    end
  end

  assign o_row = row_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_row_no_baseline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_row.code.osc_valid == 1'b0
      && o_row.code.osc_base == '0)
  else $error("thn_apply_row: oscillator fields of a row are not zero");
`endif

endmodule
