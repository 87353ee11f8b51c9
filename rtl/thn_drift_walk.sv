// Shared path that walks re-measured lanes and forms their nudge debts and holds.
module thn_drift_walk
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1,
    localparam int STRIDE = PER_BIT_DESKEW ? 1 : PINS_PER_LANE,
    localparam int NUM_SLOTS = PINS_PER_LANE / STRIDE,  // codes per lane
    localparam int NUM_CODES = NUM_LANES * NUM_SLOTS,
    localparam int DEBT_W = 6,
    localparam int GATHER_W = 4
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_enable,
    input logic [3:0] i_distance,
    input logic [5:0] i_guard,

    // Re-measure commits and clears
    input logic                                      i_remeasure,
    input rank_t                                     i_remeasure_rank,
    input lane_mask_t                                i_remeasure_lanes,
    input logic       [NUM_RANKS-1:0][NUM_LANES-1:0] i_clear,

    // Live read state, owed steps and the nudge steps of every code
    input span_t [NUM_RANKS-1:0][NUM_PINS-1:0] i_left,
    input span_t [NUM_RANKS-1:0][NUM_PINS-1:0] i_right,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_pend_up,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_pend_down,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_owe_up,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_owe_down,
    input further_t [NUM_RANKS-1:0][NUM_CHANNELS-1:0] i_further,  // four cycles late
    input logic [NUM_RANKS-1:0][NUM_CHANNELS-1:0] i_further_full,
    input logic [NUM_RANKS-1:0][NUM_CODES-1:0] i_outstanding,
    input logic [NUM_RANKS-1:0][NUM_CODES-1:0] i_up,
    input logic [NUM_RANKS-1:0][NUM_CODES-1:0][GATHER_W-1:0] i_gathered,  // low debt bits

    // Lane state for the codes
    output logic [NUM_RANKS-1:0][NUM_LANES-1:0] o_wait,  // in the set or in the path
    output logic [NUM_RANKS-1:0][NUM_LANES-1:0] o_take,  // sampled this cycle
    output logic [NUM_RANKS-1:0][NUM_LANES-1:0] o_form,  // sampled one to five cycles ago
    output logic [NUM_RANKS-1:0][NUM_LANES-1:0] o_place, // sampled five cycles ago

    // New debt of each code of the lane placed this cycle, saturated, and
    // whether the sum was past either end of the debt range
    output logic [NUM_SLOTS-1:0][DEBT_W-1:0] o_sum,
    output logic [NUM_SLOTS-1:0]             o_sum_high,  // 32 or more
    output logic [NUM_SLOTS-1:0]             o_sum_low,   // -32 or less
    output logic [NUM_SLOTS-1:0]             o_no_room,

    // Lanes with a code newly held by the placement, and the hold events
    input  logic       [NUM_RANKS-1:0][NUM_LANES-1:0] i_new_hold,
    output logic                                      o_hold_event,
    output hold_info_t                                o_hold_info,

    output logic o_walk
);

  localparam int DIFF_W = SPAN_W + 1;
  localparam int BASE_W = 7;
  localparam int SUM_W = BASE_W;
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = 6'sd31;
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = -6'sd31;
  localparam int LAST = 5;  // stage that places
  localparam int FURTHER_STAGE = 4;
  localparam logic signed [DIFF_W-1:0] BASE_MAX = DIFF_W'(48);
  localparam logic signed [DIFF_W-1:0] BASE_MIN = -DIFF_W'(48);

  // LANE SETS AND THE TAKE
  lane_mask_t [NUM_RANKS-1:0] set_r;
  lane_mask_t [NUM_RANKS-1:0] set_nxt;
  rank_t                      last_rank_r;  // rank taken in the cycle before
  logic                       took_r;
  logic                       take_valid;
  rank_t                      take_rank;
  lane_t                      take_lane;

  always_comb begin
    take_valid = set_r != '0;
    take_rank  = '0;
    take_lane  = '0;
    if (took_r && set_r[last_rank_r] != '0) begin
      take_rank = last_rank_r;
    end else begin
      for (int rank = NUM_RANKS - 1; rank >= 0; rank--) begin
        if (set_r[rank] != '0) begin
          take_rank = rank_t'(rank);
        end
      end
    end
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (set_r[take_rank][lane]) begin
        take_lane = lane_t'(lane);
      end
    end
  end

  // A clear of a lane wins over a commit of it in the same cycle
  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      set_nxt[rank] = set_r[rank];
      if (take_valid && take_rank == rank_t'(rank)) begin
        set_nxt[rank][take_lane] = 1'b0;
      end
      if (i_remeasure && i_remeasure_rank == rank_t'(rank)) begin
        set_nxt[rank] |= i_remeasure_lanes;
      end
      set_nxt[rank] &= ~i_clear[rank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_r       <= '0;
      last_rank_r <= '0;
      took_r      <= 1'b0;
    end else begin
      set_r  <= set_nxt;
      took_r <= take_valid;
      if (take_valid) begin
        last_rank_r <= take_rank;
      end
    end
  end

  // PATH STAGES
  // Stage k holds the lane taken k cycles ago. A clear drops the lane from
  // every stage, and the codes themselves drop the one placed in its cycle.
  logic  [LAST:1] stage_valid_r;
  rank_t [LAST:1] stage_rank_r;
  lane_t [LAST:1] stage_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_rank_r  <= '0;
      stage_lane_r  <= '0;
    end else begin
      stage_valid_r[1] <= take_valid && !i_clear[take_rank][take_lane];
      stage_rank_r[1]  <= take_rank;
      stage_lane_r[1]  <= take_lane;
      for (int stage = 2; stage <= LAST; stage++) begin
        stage_valid_r[stage] <= stage_valid_r[stage-1]
            && !i_clear[stage_rank_r[stage-1]][stage_lane_r[stage-1]];
        stage_rank_r[stage] <= stage_rank_r[stage-1];
        stage_lane_r[stage] <= stage_lane_r[stage-1];
      end
    end
  end

  // Lane decode for the codes
  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        o_take[rank][lane] = take_valid && take_rank == rank_t'(rank) && take_lane == lane_t'(lane);
        o_form[rank][lane] = 1'b0;
        for (int stage = 1; stage <= LAST - 1; stage++) begin
          o_form[rank][lane] |= stage_valid_r[stage] && stage_rank_r[stage] == rank_t'(rank)
              && stage_lane_r[stage] == lane_t'(lane);
        end
        o_place[rank][lane] = stage_valid_r[LAST] && stage_rank_r[LAST] == rank_t'(rank)
            && stage_lane_r[LAST] == lane_t'(lane);
        o_wait[rank][lane] = set_r[rank][lane] || o_form[rank][lane] || o_place[rank][lane];
      end
    end
  end

  // SAMPLE
  // The live distances, pending and owed steps of the taken lane. A nudge
  // step that is already pending counts in the pending step only.
  logic signed [   DIFF_W-1:0]             distance_r;
  logic signed [   DIFF_W-1:0]             distance_late_r;
  span_t                                   guard_r;

  logic        [NUM_SLOTS-1:0][DIFF_W-1:0] width_diff_r;  // right minus left
  logic        [NUM_SLOTS-1:0][       2:0] made_r;  // pending plus owed
  logic        [NUM_SLOTS-1:0][DIFF_W-1:0] offset_r;
  logic        [NUM_SLOTS-1:0][DIFF_W-1:0] offset_late_r;
  logic        [NUM_SLOTS-1:0][DIFF_W-1:0] offset_last_r;
  logic        [NUM_SLOTS-1:0][  LAST-1:1] tight_r;  // both written distances in the guard band
  logic        [NUM_SLOTS-1:0][BASE_W-1:0] base_r;
  logic        [NUM_SLOTS-1:0]             zero_r;  // new debt from the gains alone
  logic        [NUM_SLOTS-1:0]             held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      distance_r      <= '0;
      distance_late_r <= '0;
      guard_r         <= '0;
      width_diff_r    <= '0;
      made_r          <= '0;
      offset_r        <= '0;
      offset_late_r   <= '0;
      offset_last_r   <= '0;
      tight_r         <= '0;
      base_r          <= '0;
      zero_r          <= '0;
      held_r          <= '0;
    end else begin
      distance_r <= $signed(DIFF_W'(i_distance));
      distance_late_r <= distance_r;
      guard_r    <= SPAN_W'(i_guard);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        automatic span_t left = '0;
        automatic span_t right = '0;
        automatic logic signed [2:0] pend = '0;
        automatic logic signed [2:0] owe = '0;
        automatic logic signed [2:0] own = '0;
        automatic logic signed [DIFF_W-1:0] diff = $signed(width_diff_r[slot]);
        automatic logic signed [DIFF_W-1:0] half;
        automatic logic signed [DIFF_W-1:0] further;
        automatic logic signed [DIFF_W-1:0] shifted;  // offset less the further steps
        automatic logic signed [DIFF_W-1:0] above;
        automatic logic signed [DIFF_W-1:0] below;
        automatic logic signed [DIFF_W-1:0] value;
        automatic logic full;

        // Stage 0, the taken lane
        for (int rank = 0; rank < NUM_RANKS; rank++) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            automatic int pin = lane * PINS_PER_LANE + slot * STRIDE;
            if (take_rank == rank_t'(rank) && take_lane == lane_t'(lane)) begin
              left  = i_left[rank][pin];
              right = i_right[rank][pin];
              pend  = i_pend_up[rank][pin] ? 3'sd1 : (i_pend_down[rank][pin] ? -3'sd1 : 3'sd0);
              owe   = i_owe_up[rank][pin] ? 3'sd1 : (i_owe_down[rank][pin] ? -3'sd1 : 3'sd0);
              if (i_outstanding[rank][lane*NUM_SLOTS+slot]) begin
                own = i_up[rank][lane*NUM_SLOTS+slot] ? 3'sd1 : -3'sd1;
              end
            end
          end
        end
        if (pend != 3'sd0) begin
          own = 3'sd0;
        end
        width_diff_r[slot] <= {1'b0, right} - {1'b0, left};
        made_r[slot] <= $unsigned(pend + owe + own);
        tight_r[slot][1] <= right <= guard_r && left <= guard_r;

        // Stage 1, half the width difference rounded toward zero
        half = (diff + $signed(DIFF_W'(diff[DIFF_W-1]))) >>> 1;
        offset_r[slot] <= $unsigned(half - DIFF_W'($signed(made_r[slot])));

        // Stages 2 and 3
        offset_late_r[slot] <= offset_r[slot];
        offset_last_r[slot] <= offset_late_r[slot];
        for (int stage = 2; stage < LAST; stage++) begin
          tight_r[slot][stage] <= tight_r[slot][stage-1];
        end

        // Stage 4. The further steps of the cycle sampled are taken off now.
        further = '0;
        full = 1'b0;
        for (int rank = 0; rank < NUM_RANKS; rank++) begin
          for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
            if (stage_rank_r[FURTHER_STAGE] == rank_t'(rank) && stage_lane_r[FURTHER_STAGE][$bits(
                    lane_t
                )-1:1] == chan_t'(chan)) begin
              further = DIFF_W'(i_further[rank][chan]);
              full = i_further_full[rank][chan];
            end
          end
        end
        // The distance is applied after the further steps, so that one
        // subtraction of them serves both edges
        shifted = $signed(offset_last_r[slot]) - further;
        above   = shifted - distance_late_r;
        below   = shifted + distance_late_r;
        value   = above > 0 ? above : below;
        value   = value > BASE_MAX ? BASE_MAX : (value < BASE_MIN ? BASE_MIN : value);
        zero_r[slot] <= full || (above <= 0 && below >= 0);
        base_r[slot] <= (full || (above <= 0 && below >= 0)) ? '0 : $unsigned(BASE_W'(value));
        held_r[slot] <= tight_r[slot][FURTHER_STAGE];
      end
    end
  end

  // With the nudge at work a code without room is held only when its debt
  // would not be 0, and otherwise the distances alone decide
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      o_no_room[slot] = held_r[slot] && (!i_enable || !zero_r[slot]);
    end
  end

  // PLACEMENT SUMS
  // Only the lane in the last stage places, so the sum of the gathered debt
  // and the result is formed once per slot rather than in every code. The
  // take zeroed the debt five cycles before, and at most one gain a cycle
  // followed, so a debt that is placed lies within -4 to +4 and its low four
  // bits are read. The sum fits 7 bits, because the result is kept within
  // -48 to +48.
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      automatic logic [NUM_LANES-1:0][GATHER_W-1:0] lane_debt;
      automatic logic [SUM_W-1:0] sum;

      // Rank, then lane of the last stage
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        lane_debt[lane] = i_gathered[0][lane*NUM_SLOTS+slot];
        for (int rank = 1; rank < NUM_RANKS; rank++) begin
          if (stage_rank_r[LAST] == rank_t'(rank)) begin
            lane_debt[lane] = i_gathered[rank][lane*NUM_SLOTS+slot];
          end
        end
      end
      sum = $unsigned(SUM_W'($signed(lane_debt[stage_lane_r[LAST]]))) + base_r[slot];

      o_sum_high[slot] = !sum[SUM_W-1] && sum[DEBT_W-1];
      o_sum_low[slot] = sum[SUM_W-1] && (!sum[DEBT_W-1] || sum[DEBT_W-2:0] == '0);
      o_sum[slot] = o_sum_high[slot] ? DEBT_MAX : (o_sum_low[slot] ? DEBT_MIN : sum[DEBT_W-1:0]);
    end
  end

  // WALK PROGRESS AND HOLD EVENTS
  // A walk of a rank ends in the first cycle in which its set is empty and
  // no lane of it is in the path. Its event follows one cycle later, rank 0
  // first when both end together.
  logic       [NUM_RANKS-1:0] progress;
  logic       [NUM_RANKS-1:0] progress_r;
  lane_mask_t [NUM_RANKS-1:0] hold_lanes_r;  // lanes of the walk with a new hold
  logic       [NUM_RANKS-1:0] due;  // ended with hold lanes left
  logic       [NUM_RANKS-1:0] pending_r;  // event of an ended walk not yet raised
  lane_t      [NUM_RANKS-1:0] pending_lane_r;
  logic       [NUM_RANKS-1:0] ready;
  lane_t      [NUM_RANKS-1:0] ready_lane;
  logic                       raise;
  rank_t                      raise_rank;
  hold_info_t                 hold_info_r;
  logic                       hold_event_r;

  always_comb begin
    raise      = 1'b0;
    raise_rank = '0;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      progress[rank] = set_r[rank] != '0;
      for (int stage = 1; stage <= LAST; stage++) begin
        progress[rank] |= stage_valid_r[stage] && stage_rank_r[stage] == rank_t'(rank);
      end
      due[rank] = progress_r[rank] && !progress[rank] && hold_lanes_r[rank] != '0;
      ready[rank] = due[rank] || pending_r[rank];
      ready_lane[rank] = pending_lane_r[rank];
      if (due[rank]) begin
        for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
          if (hold_lanes_r[rank][lane]) begin
            ready_lane[rank] = lane_t'(lane);
          end
        end
      end
    end
    for (int rank = NUM_RANKS - 1; rank >= 0; rank--) begin
      if (ready[rank]) begin
        raise      = 1'b1;
        raise_rank = rank_t'(rank);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      progress_r     <= '0;
      hold_lanes_r   <= '0;
      pending_r      <= '0;
      pending_lane_r <= '0;
      hold_event_r   <= 1'b0;
      hold_info_r    <= '0;
    end else begin
      progress_r     <= progress;
      pending_lane_r <= ready_lane;
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        if (progress[rank]) begin
          hold_lanes_r[rank] <= (hold_lanes_r[rank] | i_new_hold[rank]) & ~i_clear[rank];
        end else begin
          hold_lanes_r[rank] <= '0;
        end
        pending_r[rank] <= ready[rank] && !(raise && raise_rank == rank_t'(rank));
      end
      hold_event_r <= raise;
      if (raise) begin
        hold_info_r.rank <= raise_rank;
        hold_info_r.lane <= ready_lane[raise_rank];
        if (hold_info_r.count != '1) begin
          hold_info_r.count <= hold_info_r.count + 1'b1;
        end
      end
    end
  end

  assign o_hold_event = hold_event_r;
  assign o_hold_info  = hold_info_r;
  assign o_walk       = progress != '0 || due != '0 || pending_r != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] in_path;

  always_comb begin
    in_path = '0;
    for (int stage = 1; stage <= LAST; stage++) begin
      if (stage_valid_r[stage]) begin
        in_path[stage_rank_r[stage]][stage_lane_r[stage]] = 1'b1;
      end
    end
  end

  thn_drift_walk_one_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_take
  ) && (o_take != '0) == (set_r != '0))
  else $error("thn_drift_walk: not exactly one lane taken while a set is not empty");

  thn_drift_walk_takes_from_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_take & ~set_r) == '0)
  else $error("thn_drift_walk: a lane taken that is not in its set");

  thn_drift_walk_covers_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (set_r != '0 || stage_valid_r != '0 || pending_r != '0) |-> o_walk)
  else $error("thn_drift_walk: a lane in the set or the path, or an event, while no walk is shown");

  thn_drift_walk_event_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hold_event |-> $past(o_walk))
  else $error("thn_drift_walk: a hold event raised outside a walk");

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      thn_drift_walk_clear_cancels :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear[rank][lane] |=> !set_r[rank][lane] && !in_path[rank][lane]
          && !hold_lanes_r[rank][lane])
      else $error("thn_drift_walk: rank %0d lane %0d kept in the walk after a clear", rank, lane);

      thn_drift_walk_placed_not_cleared :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_new_hold[rank][lane] |-> o_place[rank][lane] && !i_clear[rank][lane])
      else $error("thn_drift_walk: rank %0d lane %0d held outside its placement", rank, lane);
    end
  end
`endif

endmodule
