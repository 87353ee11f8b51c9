// WCK-to-CK leveling per lane and CA training per channel.
module thn_lvl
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

  localparam int LANES_PER_CHANNEL = NUM_LANES / NUM_CHANNELS;
  localparam int CHANNEL_PINS = LANES_PER_CHANNEL * PINS_PER_LANE;

  // STEP
  logic       own;
  logic       own_r;  // own in the previous cycle, for the commit outputs
  logic       start;
  logic       ca_r;
  rank_t      rank_r;
  lane_mask_t lane_mask_r;
  lane_mask_t slot_mask;
  logic       search_busy;

  assign own   = i_step.kind == STEP_WCK_LVL || i_step.kind == STEP_CA_TRAIN;
  assign start = i_step_start && own && !i_step_abort && !search_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ca_r        <= 1'b0;
      rank_r      <= '0;
      lane_mask_r <= '0;
    end else if (start) begin
      ca_r        <= i_step.kind == STEP_CA_TRAIN;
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

  // SLOTS
  // A lane per slot when leveling, a channel per slot in CA training. A
  // channel passes when each of its lanes in the mask passes.
  lane_mask_t level;

  always_comb begin
    slot_mask = i_step.lane_mask;
    level     = i_point.lane_pass;
    if (i_step.kind == STEP_CA_TRAIN) begin
      slot_mask = '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        slot_mask[channel] = |i_step.lane_mask[channel*LANES_PER_CHANNEL+:LANES_PER_CHANNEL];
      end
    end
    if (ca_r) begin
      level = '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        level[channel] = &(i_point.lane_pass[channel*LANES_PER_CHANNEL+:LANES_PER_CHANNEL] |
                           ~lane_mask_r[channel*LANES_PER_CHANNEL+:LANES_PER_CHANNEL]);
      end
    end
  end

  // SEARCH
  logic                  point_req;
  tag_t                  point_tag;
  logic                  en;
  code_t [NUM_LANES-1:0] trial;
  code_t [NUM_LANES-1:0] code;
  logic                  done;
  logic                  ok;
  logic                  commit;
  logic  [          3:0] cause;
  lane_t                 fail_slot;

  thn_lvl_search #(
      .SLOTS(NUM_LANES)
  ) u_search (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start),
      .i_abort      (i_step_abort),
      .i_profile    (i_cfg.profile[i_step.profile]),
      .i_slot_mask  (slot_mask),
      .i_window     (i_step.kind == STEP_CA_TRAIN),
      .i_need_low   (i_step.kind == STEP_WCK_LVL),
      .i_code_limit (CODE_MAX),
      .i_offset     ('0),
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
  // A lane's code sits in its pin 0, a channel's in the pin 0 of its even lane.
  code_t [NUM_PINS-1:0] trial_pins;
  code_t [NUM_PINS-1:0] code_pins;
  pin_t                 fail_pin;

  always_comb begin
    trial_pins = '0;
    code_pins  = '0;
    for (int slot = 0; slot < NUM_LANES; slot++) begin
      if (ca_r) begin
        if (slot < NUM_CHANNELS) begin
          trial_pins[slot*CHANNEL_PINS] = trial[slot];
          code_pins[slot*CHANNEL_PINS]  = code[slot];
        end
      end else begin
        trial_pins[slot*PINS_PER_LANE] = trial[slot];
        code_pins[slot*PINS_PER_LANE]  = code[slot];
      end
    end
    fail_pin = ca_r ? pin_t'(fail_slot) * pin_t'(CHANNEL_PINS) : pin_t'(fail_slot) * pin_t'(PINS_PER_LANE);
  end

  // OUTPUTS
  // Every output is zero unless this unit runs the step, so the top can OR
  // the search units together.
  always_comb begin
    o_override = '0;
    if (own && en) begin
      o_override.en        = 1'b1;
      o_override.target    = ca_r ? TGT_CA : TGT_WCK;
      o_override.rank      = rank_r;
      o_override.lane_mask = lane_mask_r;
      o_override.code      = trial_pins;
    end
  end

  always_comb begin
    o_commit_data = '0;
    if (own_r && commit) begin
      o_commit_data.target    = ca_r ? TGT_CA : TGT_WCK;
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
  assign o_step_pin   = own ? fail_pin : '0;
  assign o_busy       = own && search_busy;

  // Only the profiles of the configuration and the search fields of the step
  // and the result are used.
  logic unused_inputs;
  assign unused_inputs = ^{i_cfg, i_step.entry, i_step.bursts, i_step.pattern, i_step.remeasure,
                           i_point.pass, i_point.preamble};

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_lvl_commit_in_own_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> own && own_r)
  else $error("thn_lvl: commit outside a step of this unit or in its first cycle");

  thn_lvl_rank_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> int'(i_step.rank) < NUM_RANKS)
  else $error("thn_lvl: step for rank %0d in a %0d-rank build", i_step.rank, NUM_RANKS);

  thn_lvl_commit_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_commit |-> o_commit_data.lane_mask != '0)
  else $error("thn_lvl: commit with an empty lane mask");

  thn_lvl_quiet_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_busy |-> !o_point_req && !o_override.en && !o_commit && !o_step_done)
  else $error("thn_lvl: output active while idle");

  // The sequencer would take such a request while it leaves the step, and
  // send the point's frames after the bus is released.
  thn_lvl_no_point_at_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_req |-> !o_step_done)
  else $error("thn_lvl: point requested in the cycle of step done");
`endif

endmodule
