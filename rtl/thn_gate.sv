// Read gate training and read-latency calibration per lane.
module thn_gate
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input step_t i_step,
    input logic  i_step_start,
    input logic  i_step_abort,

    output logic       o_point_req,
    output tag_t       o_point_tag,
    input  logic       i_point_valid,
    input  point_res_t i_point,

    output override_t o_override,
    output logic      o_commit,
    output commit_t   o_commit_data,

    output logic       o_step_done,
    output logic       o_step_ok,
    output logic [3:0] o_step_cause,
    output pin_t       o_step_pin,
    output logic       o_busy
);

  localparam code_t LATENCY_MAX = code_t'((1 << RDLAT_W) - 1);

  // STEP
  logic       own;
  logic       own_r;  // own in the previous cycle, for the commit outputs
  logic       start;
  logic       latency_r;
  rank_t      rank_r;
  lane_mask_t lane_mask_r;
  logic       search_busy;
  logic       is_latency;

  assign own        = i_step.kind == STEP_GATE || i_step.kind == STEP_RD_LAT;
  assign is_latency = i_step.kind == STEP_RD_LAT;
  assign start      = i_step_start && own && !i_step_abort && !search_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      latency_r   <= 1'b0;
      rank_r      <= '0;
      lane_mask_r <= '0;
    end else if (start) begin
      latency_r   <= is_latency;
      rank_r      <= i_step.rank;
      lane_mask_r <= i_step.lane_mask;
    end
  end

  // The commit fans out to every code of the lane, so it is gated by a flop
  // and not by the step decode. A step is never committed in its first cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_r <= 1'b0;
    end else begin
      own_r <= own;
    end
  end

  // The gate follows the voted preamble detect, the latency the data compare
  lane_mask_t level;

  assign level = latency_r ? i_point.lane_pass : i_point.preamble;

  // SEARCH
  profile_t                 profile;
  logic                     point_req;
  tag_t                     point_tag;
  logic                     en;
  code_t    [NUM_LANES-1:0] trial;
  code_t    [NUM_LANES-1:0] code;
  logic                     done;
  logic                     ok;
  logic                     commit;
  logic     [          3:0] cause;
  lane_t                    fail_slot;

  assign profile = i_cfg.profile[i_step.profile];

  thn_lvl_search #(
      .SLOTS(NUM_LANES)
  ) u_search (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start),
      .i_abort      (i_step_abort),
      .i_profile    (profile),
      .i_slot_mask  (i_step.lane_mask),
      .i_window     (1'b0),
      .i_need_low   (1'b0),
      .i_code_limit (is_latency ? LATENCY_MAX : CODE_MAX),
      .i_offset     (is_latency ? '0 : profile.gate_offset),
      .o_point_req  (point_req),
      .o_point_tag  (point_tag),
      .i_point_valid(i_point_valid),
      .i_point_tag  (i_point.tag),
      .i_level      (level),
      .o_en         (en),
      .o_trial      (trial),
      .o_code       (code),
      .o_done       (done),
      .o_ok         (ok),
      .o_commit     (commit),
      .o_cause      (cause),
      .o_fail_slot  (fail_slot),
      .o_busy       (search_busy)
  );

  // CODE PLACEMENT
  // A lane's code, or its latency in bits 5:0, sits in the lane's pin 0.
  code_t [NUM_PINS-1:0] trial_pins;
  code_t [NUM_PINS-1:0] code_pins;

  always_comb begin
    trial_pins = '0;
    code_pins  = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      trial_pins[lane*PINS_PER_LANE] = trial[lane];
      code_pins[lane*PINS_PER_LANE]  = code[lane];
    end
  end

  // OUTPUTS
  // Every output is zero unless this unit runs the step, so the top can OR
  // the search units together.
  always_comb begin
    o_override = '0;
    if (own && en) begin
      o_override.en        = 1'b1;
      o_override.target    = latency_r ? TGT_LAT : TGT_GATE;
      o_override.rank      = rank_r;
      o_override.lane_mask = lane_mask_r;
      o_override.code      = trial_pins;
    end
  end

  always_comb begin
    o_commit_data = '0;
    if (own_r && commit) begin
      o_commit_data.target    = latency_r ? TGT_LAT : TGT_GATE;
      o_commit_data.rank      = rank_r;
      o_commit_data.lane_mask = lane_mask_r;
      o_commit_data.code      = code_pins;
    end
  end

  assign o_point_req  = own && point_req;
  assign o_point_tag  = own ? point_tag : '0;
  assign o_commit     = own_r && commit;
  assign o_step_done  = own && done;
  assign o_step_ok    = own && ok;
  assign o_step_cause = own ? cause : '0;
  assign o_step_pin   = own ? pin_t'(fail_slot) * pin_t'(PINS_PER_LANE) : '0;
  assign o_busy       = own && search_busy;

  // Only the profiles of the configuration and the search fields of the step
  // and the result are used.
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_step.entry, i_step.bursts, i_step.pattern, i_step.remeasure,
                           i_point.pass};

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_gate_commit_in_own_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> own && own_r)
  else $error("thn_gate: commit outside a step of this unit or in its first cycle");

  thn_gate_rank_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> int'(i_step.rank) < NUM_RANKS)
  else $error("thn_gate: step for rank %0d in a %0d-rank build", i_step.rank, NUM_RANKS);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    thn_gate_latency_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_override.en && latency_r && lane_mask_r[lane] |-> trial[lane] <= LATENCY_MAX)
    else $error("thn_gate: trial latency of lane %0d above the port width", lane);
  end

  thn_gate_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_busy |-> !o_point_req && !o_override.en && !o_commit && !o_step_done)
  else $error("thn_gate: output active while idle");

  // The sequencer would take such a request while it leaves the step, and
  // send the point's frames after the bus is released.
  thn_gate_no_point_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_req |-> !o_step_done)
  else $error("thn_gate: point requested in the cycle of step done");
`endif

endmodule
