// Write-data and expected-data pattern generator.
module thn_patgen
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // Only the pattern fields of the configuration and the step are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t i_cfg,

    input step_t      i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       i_step_start,
    input logic       i_point_start,
    input lane_mask_t i_wr_burst,
    input lane_mask_t i_rd_valid,
    input lane_mask_t i_rd_capture,
    input logic       i_ca_next,

    output ca_frame_t  [NUM_CHANNELS-1:0] o_ca_frame,
    output lane_data_t [   NUM_LANES-1:0] o_wr_data,
    output lane_mask_t                    o_wr_en,
    output lane_data_t [   NUM_LANES-1:0] o_exp_data,
    output lane_data_t [   NUM_LANES-1:0] o_exp_mask
);

  // SIZES
  localparam int PRBS_W = 31;  // widest LFSR
  localparam int BEAT_W = $clog2(UI_PER_CYCLE);
  localparam int DQ_PINS = PINS_PER_LANE - 1;
  localparam int DMI_PIN = PINS_PER_LANE - 1;
  localparam int NUM_GEN = 2;
  localparam int GEN_WR = 0;
  localparam int GEN_EXP = 1;

  localparam logic [1:0] DMI_DBI = 2'd1;
  localparam logic [1:0] DMI_MASK = 2'd2;

  typedef logic [PRBS_W-1:0] prbs_t;
  typedef logic [BEAT_W-1:0] beat_t;
  typedef prbs_t [LANE_BITS-1:0] out_matrix_t;
  typedef prbs_t [PRBS_W-1:0] state_matrix_t;
  typedef logic [$clog2(DQ_PINS+1)-1:0] ones_t;

  localparam ones_t DBI_LIMIT = ones_t'(DQ_PINS / 2);  // invert above this many ones

  // ADDRESS PATTERN
  localparam int CA_BITS = 7;
  localparam int CA_GROUPS = CA_FRAME_W / CA_BITS;
  localparam int UI_PER_GROUP = UI_PER_CYCLE / CA_GROUPS;
  localparam int NUM_FRAMES = 1 << BEAT_W;

  typedef ca_frame_t [NUM_FRAMES-1:0] frame_table_t;

  // Group g of frame k walks a one over CA bit (k + g) mod 7, inverted on odd groups
  function automatic frame_table_t address_frames();
    frame_table_t frames;
    for (int k = 0; k < NUM_FRAMES; k++) begin
      for (int group = 0; group < CA_GROUPS; group++) begin
        for (int ca = 0; ca < CA_BITS; ca++) begin
          frames[k][group*CA_BITS+ca] = (ca == (k + group) % CA_BITS) ^ group[0];
        end
      end
    end
    return frames;
  endfunction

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

  function automatic lane_data_t address_mask();
    lane_data_t bits;
    bits = '0;
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      for (int ca = 0; ca < CA_BITS; ca++) begin
        bits[ui*PINS_PER_LANE+ca] = 1'b1;
      end
    end
    return bits;
  endfunction

  localparam frame_table_t ADDRESS_FRAMES = address_frames();
  localparam lane_data_t ADDRESS_MASK = address_mask();

  function automatic lane_data_t [NUM_FRAMES-1:0] address_data();
    lane_data_t [NUM_FRAMES-1:0] table_data;
    for (int k = 0; k < NUM_FRAMES; k++) begin
      table_data[k] = address_feedback(ADDRESS_FRAMES[k]);
    end
    return table_data;
  endfunction

  localparam lane_data_t [NUM_FRAMES-1:0] ADDRESS_DATA = address_data();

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

  // PATTERN DECODE
  localparam logic [1:0] SEL_PRBS7 = 2'd0;
  localparam logic [1:0] SEL_PRBS15 = 2'd1;
  localparam logic [1:0] SEL_PRBS23 = 2'd2;
  localparam logic [1:0] SEL_PRBS31 = 2'd3;

  logic        is_prbs;
  logic        is_walk;
  logic        is_walk0;
  logic        is_rdc;
  logic        is_known;
  logic  [1:0] prbs_sel;
  prbs_t       length_mask;

  always_comb begin
    is_prbs     = 1'b0;
    is_walk     = 1'b0;
    is_walk0    = 1'b0;
    is_rdc      = 1'b0;
    is_known    = 1'b1;
    prbs_sel    = SEL_PRBS31;
    length_mask = '1;
    case (pattern_e'(i_step.pattern))
      PAT_RDC:     is_rdc = 1'b1;
      PAT_PRBS7: begin
        is_prbs     = 1'b1;
        prbs_sel    = SEL_PRBS7;
        length_mask = prbs_t'((1 << 7) - 1);
      end
      PAT_PRBS15: begin
        is_prbs     = 1'b1;
        prbs_sel    = SEL_PRBS15;
        length_mask = prbs_t'((1 << 15) - 1);
      end
      PAT_PRBS23: begin
        is_prbs     = 1'b1;
        prbs_sel    = SEL_PRBS23;
        length_mask = prbs_t'((1 << 23) - 1);
      end
      PAT_PRBS31:  is_prbs = 1'b1;
      PAT_WALK1:   is_walk = 1'b1;
      PAT_WALK0: begin
        is_walk  = 1'b1;
        is_walk0 = 1'b1;
      end
      PAT_FIXED:   is_known = 1'b1;
      PAT_ADDRESS: is_known = 1'b0;
      default:     is_known = 1'b0;
    endcase
  end

  // Capture steps compare raw captures, and CA training always uses the address pattern
  logic is_address;
  logic is_capture;

  assign is_address = i_step.kind == STEP_CA_TRAIN;
  assign is_capture = is_address || i_step.kind == STEP_WCK_LVL;

  // STATIC PART OF THE BEAT
  // RDC, fixed and mask patterns depend only on configuration.
  lane_data_t rdc_data;
  lane_data_t fixed_data;
  lane_data_t exp_mask;

  for (genvar ui = 0; ui < UI_PER_CYCLE; ui++) begin : g_static
    localparam int FIRST = ui * PINS_PER_LANE;

    assign rdc_data[FIRST+:PINS_PER_LANE] = {PINS_PER_LANE{i_cfg.rdc_pattern[ui]}} ^ i_cfg.rdc_invert;
    assign fixed_data[FIRST+:PINS_PER_LANE] =
        {PINS_PER_LANE{i_cfg.fixed_pattern[ui]}} ^ i_cfg.fixed_invert;

    always_comb begin
      if (is_address) begin
        exp_mask[FIRST+:PINS_PER_LANE] = ADDRESS_MASK[FIRST+:PINS_PER_LANE];
      end else if (is_rdc) begin
        exp_mask[FIRST+:PINS_PER_LANE] = '1;
      end else if (!is_known) begin
        exp_mask[FIRST+:PINS_PER_LANE] = '0;
      end else if (i_cfg.dmi_mode == DMI_MASK) begin
        exp_mask[FIRST+:PINS_PER_LANE] = {1'b0, {DQ_PINS{!i_cfg.dm_pattern[ui]}}};
      end else begin
        exp_mask[FIRST+:PINS_PER_LANE] = '1;
      end
    end
  end

  // DMI ENCODING
  function automatic lane_data_t encode_dmi(lane_data_t raw, logic [1:0] mode,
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
      if (mode == DMI_DBI) begin
        if (ones > DBI_LIMIT) begin
          coded[ui*PINS_PER_LANE+:DQ_PINS] = ~dq;
          coded[ui*PINS_PER_LANE+DMI_PIN]  = 1'b1;
        end else begin
          coded[ui*PINS_PER_LANE+DMI_PIN] = 1'b0;
        end
      end else if (mode == DMI_MASK) begin
        coded[ui*PINS_PER_LANE+DMI_PIN] = dm_pattern[ui];
      end
    end
    return coded;
  endfunction

  // GENERATORS
  // Generator 0 of a lane feeds the write path and generator 1 the expected
  // path. A beat in the cycle of i_point_start is the first beat of the new
  // point, so it takes the start state rather than the old one.
  prbs_t      [NUM_LANES-1:0][NUM_GEN-1:0] state_r;
  beat_t      [NUM_LANES-1:0][NUM_GEN-1:0] beat_r;
  prbs_t      [NUM_LANES-1:0][NUM_GEN-1:0] gen_state;
  beat_t      [NUM_LANES-1:0][NUM_GEN-1:0] gen_beat;
  lane_mask_t [  NUM_GEN-1:0]              advance;

  assign advance[GEN_WR]  = i_wr_burst;
  assign advance[GEN_EXP] = i_rd_valid & (is_capture ? i_rd_capture : ~i_rd_capture);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    prbs_t seed;
    prbs_t start_state;

    assign seed        = i_cfg.prbs_seed[lane] & length_mask;
    assign start_state = (seed == '0) ? prbs_t'(1) : seed;

    for (genvar gen = 0; gen < NUM_GEN; gen++) begin : g_gen
      assign gen_state[lane][gen] = i_point_start ? start_state : state_r[lane][gen];
      assign gen_beat[lane][gen]  = i_point_start ? '0 : beat_r[lane][gen];
    end
  end

  function automatic prbs_t prbs_advance(prbs_t current, logic [1:0] sel);
    case (sel)
      SEL_PRBS7:  return apply_advance(NEXT_PRBS7, current);
      SEL_PRBS15: return apply_advance(NEXT_PRBS15, current);
      SEL_PRBS23: return apply_advance(NEXT_PRBS23, current);
      default:    return apply_advance(NEXT_PRBS31, current);
    endcase
  endfunction

  function automatic lane_data_t prbs_outputs(prbs_t current, logic [1:0] sel);
    case (sel)
      SEL_PRBS7:  return apply_outputs(OUT_PRBS7, current);
      SEL_PRBS15: return apply_outputs(OUT_PRBS15, current);
      SEL_PRBS23: return apply_outputs(OUT_PRBS23, current);
      default:    return apply_outputs(OUT_PRBS31, current);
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

  // Data of one beat of a generator
  function automatic lane_data_t beat_data(int gen, prbs_t current, beat_t count);
    lane_data_t raw;
    lane_data_t walk;
    raw  = '0;
    walk = walk_outputs(count);
    if (is_prbs) begin
      raw = prbs_outputs(current, prbs_sel);
    end else if (is_walk) begin
      raw = is_walk0 ? ~walk : walk;
    end else if (is_known) begin
      raw = fixed_data;
    end

    if (is_address) begin
      return (gen == GEN_EXP) ? ADDRESS_DATA[count] : '0;
    end else if (is_rdc) begin
      return rdc_data;
    end else if (!is_known) begin
      return '0;
    end
    return encode_dmi(raw, i_cfg.dmi_mode, i_cfg.dm_pattern);
  endfunction

  // The beat logic sits in the clocked blocks, so a simulator evaluates it
  // only on edges of the gated clock. The netlist is the same as with
  // separate combinational blocks.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_reg
    for (genvar gen = 0; gen < NUM_GEN; gen++) begin : g_gen_reg
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          state_r[lane][gen] <= '0;
          beat_r[lane][gen]  <= '0;
        end else begin
          if (advance[gen][lane] && is_prbs) begin
            state_r[lane][gen] <= prbs_advance(gen_state[lane][gen], prbs_sel);
          end else begin
            state_r[lane][gen] <= gen_state[lane][gen];
          end
          if (advance[gen][lane]) begin
            beat_r[lane][gen] <= gen_beat[lane][gen] + beat_t'(1);
          end else begin
            beat_r[lane][gen] <= gen_beat[lane][gen];
          end
        end
      end
    end
  end

  // CA FRAMES
  // The burst count restarts with every step and wraps after the last burst
  // of a point, so an aborted point cannot shift the next step's frames.
  beat_t     frame_index_r;
  beat_t     frame_index_nxt;
  beat_t     last_burst;
  ca_frame_t frame_r;

  assign last_burst = (i_step.bursts == '0) ? '0 : beat_t'(i_step.bursts - 4'd1);

  always_comb begin
    frame_index_nxt = frame_index_r;
    if (i_step_start || !is_address) begin
      frame_index_nxt = '0;
    end else if (i_ca_next) begin
      frame_index_nxt = (frame_index_r == last_burst) ? '0 : frame_index_r + beat_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_index_r <= '0;
      frame_r       <= ADDRESS_FRAMES[0];
    end else begin
      frame_index_r <= frame_index_nxt;
      frame_r       <= ADDRESS_FRAMES[frame_index_nxt];
    end
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_ca_frame
    assign o_ca_frame[channel] = frame_r;
  end

  // OUTPUT REGISTERS
  // Beat data is written on every beat before it is used, so it has no reset.
  lane_mask_t                 wr_en_r;
  lane_data_t [NUM_LANES-1:0] wr_data_r;
  lane_data_t [NUM_LANES-1:0] exp_data_r;
  lane_data_t [NUM_LANES-1:0] exp_mask_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      wr_en_r <= i_wr_burst;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_out
    always_ff @(posedge i_clk) begin
      if (advance[GEN_WR][lane]) begin
        wr_data_r[lane] <= beat_data(GEN_WR, gen_state[lane][GEN_WR], gen_beat[lane][GEN_WR]);
      end
    end

    always_ff @(posedge i_clk) begin
      if (advance[GEN_EXP][lane]) begin
        exp_data_r[lane] <= beat_data(GEN_EXP, gen_state[lane][GEN_EXP], gen_beat[lane][GEN_EXP]);
        exp_mask_r[lane] <= exp_mask;
      end
    end
  end

  assign o_wr_en    = wr_en_r;
  assign o_wr_data  = wr_data_r;
  assign o_exp_data = exp_data_r;
  assign o_exp_mask = exp_mask_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_patgen_wr_en_follows_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_wr_en == $past(
      i_wr_burst
  ))
  else $error("thn_patgen: o_wr_en is not i_wr_burst delayed by one cycle");

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    for (genvar gen = 0; gen < NUM_GEN; gen++) begin : g_gen_check
      thn_patgen_prbs_not_stuck :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_point_start && is_prbs |=> (state_r[lane][gen] & $past(
          length_mask
      )) != '0)
      else $error("thn_patgen: LFSR of lane %0d loaded with zero", lane);
    end
  end
`endif

endmodule
