// Pattern generator with the shared decode and CA frames, and one lane generator per byte lane.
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
  localparam int BEAT_W = $clog2(UI_PER_CYCLE);
  localparam int DQ_PINS = PINS_PER_LANE - 1;

  localparam logic [1:0] DMI_DBI = 2'd1;
  localparam logic [1:0] DMI_MASK = 2'd2;

  typedef logic [BEAT_W-1:0] beat_t;
  typedef ca_frame_t [NUM_ADDRESS_FRAMES-1:0] frame_table_t;

  // ADDRESS PATTERN
  function automatic frame_table_t address_frames();
    frame_table_t frames;
    for (int k = 0; k < NUM_ADDRESS_FRAMES; k++) begin
      frames[k] = address_frame(k);
    end
    return frames;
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

  // PATTERN DECODE
  logic      is_prbs;
  logic      is_walk;
  logic      is_walk0;
  logic      is_rdc;
  logic      is_known;
  prbs_len_t prbs_len;

  always_comb begin
    is_prbs  = 1'b0;
    is_walk  = 1'b0;
    is_walk0 = 1'b0;
    is_rdc   = 1'b0;
    is_known = 1'b1;
    prbs_len = PRBS_LEN_31;
    case (pattern_e'(i_step.pattern))
      PAT_RDC:     is_rdc = 1'b1;
      PAT_PRBS7: begin
        is_prbs  = 1'b1;
        prbs_len = PRBS_LEN_7;
      end
      PAT_PRBS15: begin
        is_prbs  = 1'b1;
        prbs_len = PRBS_LEN_15;
      end
      PAT_PRBS23: begin
        is_prbs  = 1'b1;
        prbs_len = PRBS_LEN_23;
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

  pat_mode_t mode;

  assign mode = '{
          address: is_address,
          rdc: is_rdc,
          known: is_known,
          prbs: is_prbs,
          prbs_len: prbs_len,
          walk: is_walk,
          walk_zero: is_walk0,
          dbi: i_cfg.dmi_mode == DMI_DBI,
          data_mask: i_cfg.dmi_mode == DMI_MASK
      };

  // DECODE REGISTER
  // The decode is registered so that the step register of thn_seq does not
  // reach the lane generators in the same cycle. The step changes with
  // i_step_start and its first point starts several cycles later, so the
  // registered mode is in place before any beat uses it.
  pat_mode_t mode_r;
  logic      capture_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r    <= '0;
      capture_r <= 1'b0;
    end else begin
      mode_r    <= mode;
      capture_r <= is_capture;
    end
  end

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
      if (mode_r.address) begin
        exp_mask[FIRST+:PINS_PER_LANE] = ADDRESS_MASK[FIRST+:PINS_PER_LANE];
      end else if (mode_r.rdc) begin
        exp_mask[FIRST+:PINS_PER_LANE] = '1;
      end else if (!mode_r.known) begin
        exp_mask[FIRST+:PINS_PER_LANE] = '0;
      end else if (mode_r.data_mask) begin
        exp_mask[FIRST+:PINS_PER_LANE] = {1'b0, {DQ_PINS{!i_cfg.dm_pattern[ui]}}};
      end else begin
        exp_mask[FIRST+:PINS_PER_LANE] = '1;
      end
    end
  end

  // LANES
  lane_mask_t wr_advance;
  lane_mask_t exp_advance;

  assign wr_advance  = i_wr_burst;
  assign exp_advance = i_rd_valid & (capture_r ? i_rd_capture : ~i_rd_capture);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    thn_patgen_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_mode       (mode_r),
        .i_seed       (i_cfg.prbs_seed[lane]),
        .i_rdc_data   (rdc_data),
        .i_fixed_data (fixed_data),
        .i_exp_mask   (exp_mask),
        .i_dm_pattern (i_cfg.dm_pattern),
        .i_point_start(i_point_start),
        .i_wr_advance (wr_advance[lane]),
        .i_exp_advance(exp_advance[lane]),
        .o_wr_data    (o_wr_data[lane]),
        .o_exp_data   (o_exp_data[lane]),
        .o_exp_mask   (o_exp_mask[lane])
    );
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
    if (i_step_start || !mode_r.address) begin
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

  // WRITE ENABLE
  lane_mask_t wr_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_en_r <= '0;
    end else begin
      wr_en_r <= i_wr_burst;
    end
  end

  assign o_wr_en = wr_en_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_patgen_wr_en_follows_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_wr_en == $past(
      i_wr_burst
  ))
  else $error("thn_patgen: o_wr_en is not i_wr_burst delayed by one cycle");

  thn_patgen_mode_settled_at_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_point_start |-> mode_r == mode && capture_r == is_capture)
  else $error("thn_patgen: a point starts before the decode of its step is registered");
`endif

endmodule
