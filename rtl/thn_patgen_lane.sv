// Write-data and expected-data generators of one byte lane.
module thn_patgen_lane
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // PATTERN
    input pat_mode_t                     i_mode,
    input logic       [      PRBS_W-1:0] i_seed,
    input lane_data_t                    i_rdc_data,
    input lane_data_t                    i_fixed_data,
    input lane_data_t                    i_exp_mask,
    input logic       [UI_PER_CYCLE-1:0] i_dm_pattern,

    // BEATS
    input  logic       i_point_start,
    input  logic       i_wr_advance,
    input  logic       i_exp_advance,
    output lane_data_t o_wr_data,
    output lane_data_t o_exp_data,
    output lane_data_t o_exp_mask
);

  // SIZES
  localparam int BEAT_W = $clog2(UI_PER_CYCLE);
  localparam int DQ_PINS = PINS_PER_LANE - 1;
  localparam int DMI_PIN = PINS_PER_LANE - 1;
  localparam int UI_PER_GROUP = UI_PER_CYCLE / CA_GROUPS;
  localparam int NUM_GEN = 2;
  localparam int GEN_WR = 0;
  localparam int GEN_EXP = 1;

  typedef logic [PRBS_W-1:0] prbs_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef prbs_t [LANE_BITS-1:0] out_matrix_t;
  typedef prbs_t [PRBS_W-1:0] state_matrix_t;
  typedef logic [$clog2(DQ_PINS+1)-1:0] ones_t;

  localparam ones_t DBI_LIMIT = ones_t'(DQ_PINS / 2);  // invert above this many ones

  // ADDRESS PATTERN
  // The DRAM echoes CA bit n of group g on DQn in the UIs of group g
  function automatic lane_data_t address_feedback(ca_frame_t frame);
    lane_data_t bits;
    bits = '0;
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      for (int ca = 0; ca < CA_BITS; ca++) begin
        bits[ui*PINS_PER_LANE+ca] = frame[(ui/UI_PER_GROUP)*CA_BITS+ca];
      end
    end
    return bits;
  endfunction

  function automatic lane_data_t [NUM_ADDRESS_FRAMES-1:0] address_data();
    lane_data_t [NUM_ADDRESS_FRAMES-1:0] table_data;
    for (int k = 0; k < NUM_ADDRESS_FRAMES; k++) begin
      table_data[k] = address_feedback(address_frame(k));
    end
    return table_data;
  endfunction

  localparam lane_data_t [NUM_ADDRESS_FRAMES-1:0] ADDRESS_DATA = address_data();

  // LFSR MATRICES
  // Each row names the initial state bits whose XOR gives one output bit, or
  // one state bit after a whole beat of LANE_BITS steps.
  function automatic state_matrix_t lfsr_start(int length);
    state_matrix_t rows;
    rows = '0;
    for (int i = 0; i < length; i++) begin
      rows[i][i] = 1'b1;
    end
    return rows;
  endfunction

  function automatic state_matrix_t lfsr_step(state_matrix_t rows, int length, int tap);
    state_matrix_t next;
    next = '0;
    for (int i = 1; i < length; i++) begin
      next[i] = rows[i-1];
    end
    next[0] = rows[length-1] ^ rows[tap-1];
    return next;
  endfunction

  function automatic out_matrix_t lfsr_outputs(int length, int tap);
    state_matrix_t rows;
    out_matrix_t   outputs;
    rows = lfsr_start(length);
    for (int k = 0; k < LANE_BITS; k++) begin
      outputs[k] = rows[length-1];
      rows = lfsr_step(rows, length, tap);
    end
    return outputs;
  endfunction

  function automatic state_matrix_t lfsr_advance(int length, int tap);
    state_matrix_t rows;
    rows = lfsr_start(length);
    for (int k = 0; k < LANE_BITS; k++) begin
      rows = lfsr_step(rows, length, tap);
    end
    return rows;
  endfunction

  localparam out_matrix_t OUT_PRBS7 = lfsr_outputs(7, 6);
  localparam out_matrix_t OUT_PRBS15 = lfsr_outputs(15, 14);
  localparam out_matrix_t OUT_PRBS23 = lfsr_outputs(23, 18);
  localparam out_matrix_t OUT_PRBS31 = lfsr_outputs(31, 28);
  localparam state_matrix_t NEXT_PRBS7 = lfsr_advance(7, 6);
  localparam state_matrix_t NEXT_PRBS15 = lfsr_advance(15, 14);
  localparam state_matrix_t NEXT_PRBS23 = lfsr_advance(23, 18);
  localparam state_matrix_t NEXT_PRBS31 = lfsr_advance(31, 28);

  function automatic lane_data_t apply_outputs(out_matrix_t matrix, prbs_t state);
    lane_data_t bits;
    for (int k = 0; k < LANE_BITS; k++) begin
      bits[k] = ^(state & matrix[k]);
    end
    return bits;
  endfunction

  function automatic prbs_t apply_advance(state_matrix_t matrix, prbs_t state);
    prbs_t bits;
    for (int i = 0; i < PRBS_W; i++) begin
      bits[i] = ^(state & matrix[i]);
    end
    return bits;
  endfunction

  function automatic prbs_t prbs_advance(prbs_t current, prbs_len_t length);
    case (length)
      PRBS_LEN_7:  return apply_advance(NEXT_PRBS7, current);
      PRBS_LEN_15: return apply_advance(NEXT_PRBS15, current);
      PRBS_LEN_23: return apply_advance(NEXT_PRBS23, current);
      default:     return apply_advance(NEXT_PRBS31, current);
    endcase
  endfunction

  function automatic lane_data_t prbs_outputs(prbs_t current, prbs_len_t length);
    case (length)
      PRBS_LEN_7:  return apply_outputs(OUT_PRBS7, current);
      PRBS_LEN_15: return apply_outputs(OUT_PRBS15, current);
      PRBS_LEN_23: return apply_outputs(OUT_PRBS23, current);
      default:     return apply_outputs(OUT_PRBS31, current);
    endcase
  endfunction

  function automatic lane_data_t walk_outputs(beat_t current);
    lane_data_t bits;
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        bits[ui*PINS_PER_LANE+pin] = beat_t'(ui) == current + beat_t'(pin);
      end
    end
    return bits;
  endfunction

  // DMI ENCODING
  function automatic lane_data_t encode_dmi(lane_data_t raw, logic dbi, logic data_mask,
                                            logic [UI_PER_CYCLE-1:0] dm_pattern);
    lane_data_t               coded;
    logic       [DQ_PINS-1:0] dq;
    ones_t                    ones;
    coded = raw;
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      dq   = raw[ui*PINS_PER_LANE+:DQ_PINS];
      ones = '0;
      for (int pin = 0; pin < DQ_PINS; pin++) begin
        ones = ones + ones_t'(dq[pin]);
      end
      if (dbi) begin
        if (ones > DBI_LIMIT) begin
          coded[ui*PINS_PER_LANE+:DQ_PINS] = ~dq;
          coded[ui*PINS_PER_LANE+DMI_PIN]  = 1'b1;
        end else begin
          coded[ui*PINS_PER_LANE+DMI_PIN] = 1'b0;
        end
      end else if (data_mask) begin
        coded[ui*PINS_PER_LANE+DMI_PIN] = dm_pattern[ui];
      end
    end
    return coded;
  endfunction

  // Data of one beat of a generator
  function automatic lane_data_t beat_data(int gen, prbs_t current, beat_t count);
    lane_data_t raw;
    lane_data_t walk;
    raw  = '0;
    walk = walk_outputs(count);
    if (i_mode.prbs) begin
      raw = prbs_outputs(current, i_mode.prbs_len);
    end else if (i_mode.walk) begin
      raw = i_mode.walk_zero ? ~walk : walk;
    end else if (i_mode.known) begin
      raw = i_fixed_data;
    end

    if (i_mode.address) begin
      return (gen == GEN_EXP) ? ADDRESS_DATA[count] : '0;
    end else if (i_mode.rdc) begin
      return i_rdc_data;
    end else if (!i_mode.known) begin
      return '0;
    end
    return encode_dmi(raw, i_mode.dbi, i_mode.data_mask, i_dm_pattern);
  endfunction

  // START STATE
  prbs_t length_mask;
  prbs_t seed;
  prbs_t start_state;

  always_comb begin
    case (i_mode.prbs_len)
      PRBS_LEN_7:  length_mask = prbs_t'((1 << 7) - 1);
      PRBS_LEN_15: length_mask = prbs_t'((1 << 15) - 1);
      PRBS_LEN_23: length_mask = prbs_t'((1 << 23) - 1);
      default:     length_mask = '1;
    endcase
  end

  assign seed        = i_seed & length_mask;
  assign start_state = (seed == '0) ? prbs_t'(1) : seed;

  // GENERATORS
  // Generator 0 feeds the write path and generator 1 the expected path. A
  // beat in the cycle of i_point_start is the first beat of the new point, so
  // it takes the start state rather than the old one.
  prbs_t [NUM_GEN-1:0] state_r;
  beat_t [NUM_GEN-1:0] beat_r;
  prbs_t [NUM_GEN-1:0] gen_state;
  beat_t [NUM_GEN-1:0] gen_beat;
  logic  [NUM_GEN-1:0] advance;

  assign advance[GEN_WR]  = i_wr_advance;
  assign advance[GEN_EXP] = i_exp_advance;

  // The beat logic sits in the clocked blocks, so a simulator evaluates it
  // only on edges of the gated clock. The netlist is the same as with
  // separate combinational blocks.
  for (genvar gen = 0; gen < NUM_GEN; gen++) begin : g_gen
    assign gen_state[gen] = i_point_start ? start_state : state_r[gen];
    assign gen_beat[gen]  = i_point_start ? '0 : beat_r[gen];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_r[gen] <= '0;
        beat_r[gen]  <= '0;
      end else begin
        if (advance[gen] && i_mode.prbs) begin
          state_r[gen] <= prbs_advance(gen_state[gen], i_mode.prbs_len);
        end else begin
          state_r[gen] <= gen_state[gen];
        end
        if (advance[gen]) begin
          beat_r[gen] <= gen_beat[gen] + beat_t'(1);
        end else begin
          beat_r[gen] <= gen_beat[gen];
        end
      end
    end
  end

  // OUTPUT REGISTERS
  // Beat data is written on every beat before it is used, so it has no reset.
  lane_data_t wr_data_r;
  lane_data_t exp_data_r;
  lane_data_t exp_mask_r;

  always_ff @(posedge i_clk) begin
    if (advance[GEN_WR]) begin
      wr_data_r <= beat_data(GEN_WR, gen_state[GEN_WR], gen_beat[GEN_WR]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance[GEN_EXP]) begin
      exp_data_r <= beat_data(GEN_EXP, gen_state[GEN_EXP], gen_beat[GEN_EXP]);
      exp_mask_r <= i_exp_mask;
    end
  end

  assign o_wr_data  = wr_data_r;
  assign o_exp_data = exp_data_r;
  assign o_exp_mask = exp_mask_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar gen = 0; gen < NUM_GEN; gen++) begin : g_gen_check
    thn_patgen_lane_prbs_not_stuck :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_point_start && i_mode.prbs |=> (state_r[gen] & $past(
        length_mask
    )) != '0)
    else $error("thn_patgen_lane: LFSR of %m loaded with zero");
  end
`endif

endmodule
