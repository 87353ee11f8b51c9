// Nudge debt of the untracked read codes toward their re-measured window centers.
module thn_drift_nudge
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_enable,    // read codes untracked by the filters
    input logic [3:0] i_distance,
    input logic [5:0] i_guard,

    // Re-measure commit of read windows, and the events that clear debt
    input logic                                      i_remeasure,
    input rank_t                                     i_remeasure_rank,
    input lane_mask_t                                i_remeasure_lanes,
    input logic                                      i_switch,
    input logic       [NUM_RANKS-1:0][NUM_LANES-1:0] i_clear_lane,

    // Live read state of thn_apply and the oscillator's owed steps
    input span_t [NUM_RANKS-1:0][NUM_PINS-1:0] i_left,
    input span_t [NUM_RANKS-1:0][NUM_PINS-1:0] i_right,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_pend_up,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_pend_down,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_owe_up,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_owe_down,
    input further_t [NUM_RANKS-1:0][NUM_CHANNELS-1:0] i_further,  // four cycles late
    input logic [NUM_RANKS-1:0][NUM_CHANNELS-1:0] i_further_full,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_osc_busy,
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_missed_up,  // oscillator steps handed over
    input logic [NUM_RANKS-1:0][NUM_PINS-1:0] i_missed_down,

    // Steps to the queue, read steps on the step port, and window results
    output pin_mask_t    [NUM_RANKS-1:0] o_set_up,
    output pin_mask_t    [NUM_RANKS-1:0] o_set_down,
    input  pin_mask_t    [NUM_RANKS-1:0] i_sent,
    input  trk_applied_t                 i_trk_applied,
    output pin_mask_t    [NUM_RANKS-1:0] o_outstanding,

    // Held codes and hold events
    output pin_mask_t  [NUM_RANKS-1:0] o_held,
    output logic                       o_hold_event,
    output hold_info_t                 o_hold_info,

    output logic o_walk,  // a walk in progress or its event still to be raised
    output logic o_busy
);

  localparam int KIND_RD = 0;
  localparam int STRIDE = PER_BIT_DESKEW ? 1 : PINS_PER_LANE;
  localparam int NUM_SLOTS = PINS_PER_LANE / STRIDE;
  localparam int NUM_CODES = NUM_LANES * NUM_SLOTS;
  localparam int DEBT_W = 6;
  localparam int GATHER_W = 4;  // debt gathered before a placement
  localparam logic signed [DEBT_W-1:0] DEBT_MAX = 6'sd31;
  localparam logic signed [DEBT_W-1:0] DEBT_MIN = -6'sd31;

  // Progress of an outstanding step
  localparam logic [1:0] STAGE_ASKED = 2'd0;  // in the queue
  localparam logic [1:0] STAGE_SENT = 2'd1;  // on the step port last cycle
  localparam logic [1:0] STAGE_PENDING = 2'd2;  // pending in thn_apply

  // CLEARS
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] clear;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      clear[rank] = i_clear_lane[rank] | {NUM_LANES{i_switch}};
    end
  end

  // WALK
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] outstanding_r;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] up_r;  // direction of the outstanding step
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] walk_wait;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] walk_take;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] walk_form;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] walk_place;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0][DEBT_W-1:0] debt_r;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0][GATHER_W-1:0] gathered;
  logic [NUM_SLOTS-1:0][DEBT_W-1:0] walk_sum;  // new debt of a placed code
  logic [NUM_SLOTS-1:0] walk_sum_high;
  logic [NUM_SLOTS-1:0] walk_sum_low;
  logic [NUM_SLOTS-1:0] walk_no_room;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] new_hold;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int code = 0; code < NUM_CODES; code++) begin
        gathered[rank][code] = debt_r[rank][code][GATHER_W-1:0];
      end
    end
  end

  thn_drift_walk #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_walk (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (i_enable),
      .i_distance       (i_distance),
      .i_guard          (i_guard),
      .i_remeasure      (i_remeasure),
      .i_remeasure_rank (i_remeasure_rank),
      .i_remeasure_lanes(i_remeasure_lanes),
      .i_clear          (clear),
      .i_left           (i_left),
      .i_right          (i_right),
      .i_pend_up        (i_pend_up),
      .i_pend_down      (i_pend_down),
      .i_owe_up         (i_owe_up),
      .i_owe_down       (i_owe_down),
      .i_further        (i_further),
      .i_further_full   (i_further_full),
      .i_outstanding    (outstanding_r),
      .i_up             (up_r),
      .i_gathered       (gathered),
      .o_wait           (walk_wait),
      .o_take           (walk_take),
      .o_form           (walk_form),
      .o_place          (walk_place),
      .o_sum            (walk_sum),
      .o_sum_high       (walk_sum_high),
      .o_sum_low        (walk_sum_low),
      .o_no_room        (walk_no_room),
      .i_new_hold       (new_hold),
      .o_hold_event     (o_hold_event),
      .o_hold_info      (o_hold_info),
      .o_walk           (o_walk)
  );

  // DEBT AND STEPS
  logic [NUM_RANKS-1:0][NUM_CODES-1:0][DEBT_W-1:0] debt_nxt;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] outstanding_nxt;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] up_nxt;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] charge_r;  // not detached by a re-measure
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] charge_nxt;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0][1:0] stage_r;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0][1:0] stage_nxt;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] held_r;  // no step of the nudge can move the code
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] held_nxt;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] cut_r;  // a drop ended the debt being formed
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] cut_nxt;
  pin_mask_t [NUM_RANKS-1:0] set_up_nxt;
  pin_mask_t [NUM_RANKS-1:0] set_down_nxt;
  logic [NUM_RANKS-1:0][NUM_CODES-1:0] owing;  // debt not zero

  always_comb begin
    debt_nxt        = debt_r;
    outstanding_nxt = outstanding_r;
    up_nxt          = up_r;
    charge_nxt      = charge_r;
    stage_nxt       = stage_r;
    held_nxt        = held_r;
    cut_nxt         = cut_r;
    new_hold        = '0;
    set_up_nxt      = '0;
    set_down_nxt    = '0;
    owing           = '0;

    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int code = 0; code < NUM_CODES; code++) begin
        automatic pin_t pin = pin_t'(code * STRIDE);
        automatic lane_t lane = lane_t'(code / NUM_SLOTS);
        automatic int slot = code % NUM_SLOTS;
        automatic logic take = walk_take[rank][lane];
        automatic logic form = walk_form[rank][lane];
        automatic logic place = walk_place[rank][lane];
        automatic logic settle = place && !take && !form;  // the latest take places
        automatic
        logic
        moved = i_trk_applied.valid && (up_r[rank][code] ?
            i_trk_applied.up[rank][KIND_RD][pin] : i_trk_applied.down[rank][KIND_RD][pin]);
        automatic logic pending = i_pend_up[rank][pin] || i_pend_down[rank][pin];
        automatic logic kept = up_r[rank][code] ? i_pend_up[rank][pin] : i_pend_down[rank][pin];
        automatic
        logic
        result = outstanding_r[rank][code] && stage_r[rank][code] == STAGE_PENDING
            && i_trk_applied.valid;
        automatic logic dropped = result && !moved && !kept;
        automatic logic paid = result && moved && charge_r[rank][code];
        automatic logic take_up = i_missed_up[rank][pin] && !held_r[rank][code];
        automatic logic take_down = i_missed_down[rank][pin] && !held_r[rank][code] && !take_up;
        automatic logic gain_up;  // one step added to the debt
        automatic logic gain_down;
        automatic logic joined;  // the placement adds the path's result
        automatic logic [DEBT_W-1:0] base;  // debt before the gain
        automatic logic base_max;
        automatic logic base_low;
        automatic logic base_min;
        automatic logic [DEBT_W-1:0] base_up;
        automatic logic [DEBT_W-1:0] base_keep;
        automatic logic [DEBT_W-1:0] base_down;

        // Outstanding step through the queue, the port and the window
        case (stage_r[rank][code])
          STAGE_ASKED: begin
            if (i_sent[rank][pin]) begin
              stage_nxt[rank][code] = STAGE_SENT;
            end
          end
          STAGE_SENT: stage_nxt[rank][code] = STAGE_PENDING;
          default: ;
        endcase

        // Window result. A step that a re-measure commit kept pending stays
        // outstanding. A charged step pays the debt, and any dropped step
        // ends it, detached or not.
        if (result && (moved || !kept)) begin
          outstanding_nxt[rank][code] = 1'b0;
        end
        gain_up = take_up || (!take_down && paid && !up_r[rank][code]);
        gain_down = take_down || (!take_up && paid && up_r[rank][code]);

        // From its sampling on, the debt register gathers the gains for the
        // new debt, which the placement adds to the path's result. A drop in
        // that time leaves only the later gains. The handed-over steps come
        // late through the commit decode, so each debt is formed both ways
        // and the gain only picks one.
        joined = settle && !cut_r[rank][code] && !dropped;
        if (joined) begin
          base = walk_sum[slot];
        end else begin
          base = dropped ? '0 : debt_r[rank][code];
        end

        // A placed sum past the debt range stays saturated after a gain
        // back into it. The debt -32 is never reached, and every gain leaves
        // it at -31, as it does a sum of -32 at a placement.
        base_max  = !base[DEBT_W-1] && base[DEBT_W-2:0] == '1;
        base_min  = base[DEBT_W-1] && base[DEBT_W-2:0] == '0;
        base_low  = base[DEBT_W-1] && base[DEBT_W-2:1] == '0;
        base_up   = joined && walk_sum_low[slot] ? DEBT_MIN : (base_max ? DEBT_MAX : base + 1'b1);
        base_keep = base_min ? DEBT_MIN : base;
        base_down = joined && walk_sum_high[slot] ? DEBT_MAX : (base_low ? DEBT_MIN : base - 1'b1);
        if (gain_up) begin
          debt_nxt[rank][code] = base_up;
        end else if (gain_down) begin
          debt_nxt[rank][code] = base_down;
        end else begin
          debt_nxt[rank][code] = base_keep;
        end
        if (take || (dropped && !form && !settle) || (settle && walk_no_room[slot])) begin
          debt_nxt[rank][code] = '0;
        end

        // A step outstanding when the lane is sampled is detached
        if (take) begin
          charge_nxt[rank][code] = 1'b0;
          cut_nxt[rank][code]    = dropped;
        end else if (form && dropped) begin
          cut_nxt[rank][code] = 1'b1;
        end else if (settle) begin
          cut_nxt[rank][code] = 1'b0;
        end

        // Hold, also when the lane is walked again before its new debt
        if (place) begin
          held_nxt[rank][code] = walk_no_room[slot];
          new_hold[rank][lane] |= walk_no_room[slot] && !held_r[rank][code];
        end

        // A step toward the center when the code is free of other steps
        owing[rank][code] = debt_r[rank][code] != '0;
        if (owing[rank][code] && !outstanding_r[rank][code] && !pending
            && !i_osc_busy[rank][pin] && !walk_wait[rank][lane]) begin
          outstanding_nxt[rank][code] = 1'b1;
          up_nxt[rank][code]          = !debt_r[rank][code][DEBT_W-1];
          charge_nxt[rank][code]      = 1'b1;
          stage_nxt[rank][code]       = STAGE_ASKED;
          if (debt_r[rank][code][DEBT_W-1]) begin
            set_down_nxt[rank][pin+:STRIDE] = '1;
          end else begin
            set_up_nxt[rank][pin+:STRIDE] = '1;
          end
        end

        // While the filters track the read codes only holds are kept
        if (clear[rank][lane] || !i_enable) begin
          debt_nxt[rank][code]            = '0;
          cut_nxt[rank][code]             = 1'b0;
          outstanding_nxt[rank][code]     = 1'b0;
          set_up_nxt[rank][pin+:STRIDE]   = '0;
          set_down_nxt[rank][pin+:STRIDE] = '0;
        end
        if (clear[rank][lane]) begin
          held_nxt[rank][code] = 1'b0;
        end
      end
      new_hold[rank] &= ~clear[rank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      debt_r        <= '0;
      outstanding_r <= '0;
      up_r          <= '0;
      charge_r      <= '0;
      stage_r       <= '0;
      held_r        <= '0;
      cut_r         <= '0;
      o_set_up      <= '0;
      o_set_down    <= '0;
    end else begin
      debt_r        <= debt_nxt;
      outstanding_r <= outstanding_nxt;
      up_r          <= up_nxt;
      charge_r      <= charge_nxt;
      stage_r       <= stage_nxt;
      held_r        <= held_nxt;
      cut_r         <= cut_nxt;
      o_set_up      <= set_up_nxt;
      o_set_down    <= set_down_nxt;
    end
  end

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int code = 0; code < NUM_CODES; code++) begin
        o_outstanding[rank][code*STRIDE+:STRIDE] = {STRIDE{outstanding_r[rank][code]}};
        o_held[rank][code*STRIDE+:STRIDE]        = {STRIDE{held_r[rank][code]}};
      end
    end
  end

  // The busy flag reuses the debt test of each code, so the OR is shared
  assign o_busy = (|outstanding_r) || (|owing) || o_walk;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_drift_nudge_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_set_up & o_set_down) == '0)
  else $error("thn_drift_nudge: a code was asked to step both ways");

  thn_drift_nudge_quiet_when_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_enable |=> o_set_up == '0 && o_set_down == '0)
  else $error("thn_drift_nudge: a step for a code an in-band filter tracks");

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_code_rank
    for (genvar code = 0; code < NUM_CODES; code++) begin : g_code
      localparam int PIN = code * STRIDE;

      thn_drift_nudge_debt_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $signed(
          debt_r[rank][code]
      ) >= DEBT_MIN && $signed(
          debt_r[rank][code]
      ) <= DEBT_MAX)
      else $error("thn_drift_nudge: debt of rank %0d code %0d outside its range", rank, code);

      thn_drift_nudge_one_outstanding :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        outstanding_r[rank][code] |-> (o_set_up[rank][PIN] == 1'b0
          && o_set_down[rank][PIN] == 1'b0) || $rose(
          outstanding_r[rank][code]
      ))
      else $error("thn_drift_nudge: a second step asked for rank %0d code %0d", rank, code);

      localparam int LANE = code / NUM_SLOTS;

      // A lane walked again gathers gains in the debt of a held code until
      // its later placement
      thn_drift_nudge_held_no_debt :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        held_r[rank][code] && !walk_wait[rank][LANE] |-> debt_r[rank][code] == '0)
      else $error("thn_drift_nudge: held code of rank %0d code %0d has a debt", rank, code);

      thn_drift_nudge_no_step_in_walk :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        walk_wait[rank][LANE] |=> o_set_up[rank][PIN] == 1'b0 && o_set_down[rank][PIN] == 1'b0)
      else
        $error(
            "thn_drift_nudge: rank %0d code %0d asked for a step before its new debt", rank, code
        );
    end
  end

`endif

endmodule
