// Oscillator counts against their baselines, and the steps each channel owes.
module thn_drift_osc
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live_rst_n, // baselines, held through a core reset like the codes

    // Settings
    input logic        i_wr_track,    // DQI counts step the write codes
    input logic        i_rd_track,    // DQO counts step the read codes
    input logic [ 7:0] i_step_thr,
    input logic [11:0] i_retrain_thr,

    // Count bytes of the read sub-sequence
    input logic        i_take,
    input logic        i_mrr_valid,
    input logic  [7:0] i_mrr_data,
    input logic  [1:0] i_mrr_dst,
    input lane_t       i_mrr_lane,
    input rank_t       i_mrr_rank,

    // Events that forget counts and steps
    input logic                                i_clear,
    input logic [NUM_RANKS-1:0][NUM_LANES-1:0] i_forget, // commit of the last cycle, registered

    // Steps to the queue, steps on the step port, and what the windows applied
    output pin_mask_t    [NUM_RANKS-1:0][1:0] o_set_up,
    output pin_mask_t    [NUM_RANKS-1:0][1:0] o_set_down,
    input  pin_mask_t    [NUM_RANKS-1:0][1:0] i_sent,
    input  trk_applied_t                      i_trk_applied,
    input  pin_mask_t    [NUM_RANKS-1:0]      i_rd_pend_up,
    input  pin_mask_t    [NUM_RANKS-1:0]      i_rd_pend_down,

    // Read steps owed for the nudge, and nudge steps that hold new ones
    output pin_mask_t [NUM_RANKS-1:0]                   o_rd_owe_up,
    output pin_mask_t [NUM_RANKS-1:0]                   o_rd_owe_down,
    output further_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0] o_rd_further,
    output logic      [NUM_RANKS-1:0][NUM_CHANNELS-1:0] o_rd_further_full,  // more than the cap
    output pin_mask_t [NUM_RANKS-1:0]                   o_rd_missed_up,     // handed to the nudge
    output pin_mask_t [NUM_RANKS-1:0]                   o_rd_missed_down,
    output pin_mask_t [NUM_RANKS-1:0]                   o_rd_busy,
    input  logic      [NUM_RANKS-1:0][   NUM_LANES-1:0] i_hold,

    // Baselines
    output osc_t     [NUM_RANKS-1:0][NUM_LANES-1:0] o_osc_base,
    output logic     [NUM_RANKS-1:0][NUM_LANES-1:0] o_osc_valid,
    input  logic                                    i_base_load,
    input  row_sel_t                                i_base_sel,
    input  osc_t                                    i_base_value,
    input  logic                                    i_base_valid,

    output logic o_retrain,
    output logic o_busy
);

  localparam int DIFF_W = OSC_W + 1;
  localparam int CHAN_PINS = 2 * PINS_PER_LANE;
  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;

  localparam logic [OSC_W:0] OSC_TOP = {1'b0, {OSC_W{1'b1}}};

  // Progress of a step in flight
  localparam logic [1:0] STAGE_ASKED = 2'd0;  // not yet on the step port
  localparam logic [1:0] STAGE_SENT = 2'd1;  // on the port last cycle
  localparam logic [1:0] STAGE_PENDING = 2'd2;  // pending in thn_apply
  localparam logic [1:0] STAGE_PARKED = 2'd3;  // dropped twice, waits for the next count

  // THRESHOLDS
  logic signed [DIFF_W-1:0] step_pos_r;
  logic signed [DIFF_W-1:0] step_neg_r;
  logic signed [DIFF_W-1:0] retrain_pos_r;
  logic signed [DIFF_W-1:0] retrain_neg_r;
  logic                     step_on_r;
  logic        [       7:0] step_thr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_pos_r    <= '0;
      step_neg_r    <= '0;
      retrain_pos_r <= '0;
      retrain_neg_r <= '0;
      step_on_r     <= 1'b0;
      step_thr_r    <= '0;
    end else begin
      step_thr_r    <= i_step_thr;
      step_pos_r    <= $signed(DIFF_W'(i_step_thr));
      step_neg_r    <= -$signed(DIFF_W'(i_step_thr));
      retrain_pos_r <= $signed(DIFF_W'(i_retrain_thr));
      retrain_neg_r <= -$signed(DIFF_W'(i_retrain_thr));
      step_on_r     <= i_step_thr != '0;
    end
  end

  // PER-OSCILLATOR STATE
  osc_t [NUM_RANKS-1:0][NUM_LANES-1:0] base_r;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] base_valid_r;
  osc_t [NUM_RANKS-1:0][NUM_LANES-1:0] count_r;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] count_valid_r;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0][7:0] low_r;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] low_valid_r;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0][DIFF_W-1:0] diff_r;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] stale_r;  // diff not yet recomputed
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] check_r;  // new count, retrain check due
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] owed_r;  // a step is out
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] owed_up_r;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0][CHAN_PINS-1:0] remain_r;  // codes still to step
  logic [NUM_RANKS-1:0][NUM_LANES-1:0][1:0] stage_r;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] retried_r;  // dropped codes were asked once more

  osc_t [NUM_RANKS-1:0][NUM_LANES-1:0] base_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] base_valid_nxt;
  osc_t [NUM_RANKS-1:0][NUM_LANES-1:0] count_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] count_valid_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0][7:0] low_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] low_valid_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] stale_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] check_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] owed_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] owed_up_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0][CHAN_PINS-1:0] remain_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0][1:0] stage_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] retried_nxt;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] owing;  // owes a step, or its difference is settling
  osc_t [NUM_RANKS-1:0][NUM_LANES-1:0] base_after;  // once the step in flight has moved every code
  logic retrain_nxt;
  pin_mask_t [NUM_RANKS-1:0][1:0] set_up_nxt;
  pin_mask_t [NUM_RANKS-1:0][1:0] set_down_nxt;
  pin_mask_t [NUM_RANKS-1:0] missed_up;
  pin_mask_t [NUM_RANKS-1:0] missed_down;
  pin_mask_t [NUM_RANKS-1:0][1:0] set_up_r;
  pin_mask_t [NUM_RANKS-1:0][1:0] set_down_r;

  // State as a forget of the last cycle left it
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] base_valid;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] count_valid;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] owed_now;
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] check_now;
  pin_mask_t [NUM_RANKS-1:0][1:0] forget_pins;

  assign base_valid  = base_valid_r & ~i_forget;
  assign count_valid = count_valid_r & ~i_forget;
  assign owed_now    = owed_r & ~i_forget;
  assign check_now   = check_r & ~i_forget;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic int kind = lane[0] ? KIND_RD : KIND_WR;
        forget_pins[rank][kind][(lane/2)*CHAN_PINS+:CHAN_PINS] = {CHAN_PINS{i_forget[rank][lane]}};
      end
    end
  end

  always_comb begin
    base_nxt        = base_r;
    base_valid_nxt  = base_valid;
    count_nxt       = count_r;
    count_valid_nxt = count_valid;
    low_nxt         = low_r;
    low_valid_nxt   = low_valid_r;
    stale_nxt       = '0;
    check_nxt       = check_now;
    owed_nxt        = owed_now;
    owed_up_nxt     = owed_up_r;
    remain_nxt      = remain_r;
    stage_nxt       = stage_r;
    retried_nxt     = retried_r;
    retrain_nxt     = 1'b0;
    set_up_nxt      = '0;
    set_down_nxt    = '0;
    missed_up       = '0;
    missed_down     = '0;
    base_after      = base_r;
    owing           = '0;

    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic int kind = lane[0] ? KIND_RD : KIND_WR;
        automatic pin_t first_pin = pin_t'((lane / 2) * CHAN_PINS);
        automatic logic track = lane[0] ? i_rd_track : i_wr_track;
        automatic
        logic
        byte_hit = i_take && i_mrr_valid && i_mrr_rank == rank_t'(rank)
            && i_mrr_lane == lane_t'(lane);
        automatic
        logic
        load_hit = i_base_load && i_base_sel.rank == rank_t'(rank)
            && i_base_sel.lane == lane_t'(lane);
        automatic logic [CHAN_PINS-1:0] applied;
        automatic logic [CHAN_PINS-1:0] left;
        automatic logic [CHAN_PINS-1:0] held;
        automatic logic [CHAN_PINS-1:0] dropped;
        automatic logic [OSC_W:0] moved;
        automatic logic new_count;
        automatic logic signed [DIFF_W-1:0] diff = $signed(diff_r[rank][lane]);
        automatic logic base_ok = base_valid[rank][lane];
        automatic logic count_ok = count_valid[rank][lane];
        automatic logic owed = owed_now[rank][lane];
        automatic logic stale = stale_r[rank][lane] || i_forget[rank][lane];

        new_count = byte_hit && mrr_dst_e'(i_mrr_dst) == MRR_TO_OSC_HI && low_valid_r[rank][lane];

        // Count bytes, low then high
        if (byte_hit && mrr_dst_e'(i_mrr_dst) == MRR_TO_OSC_LO) begin
          low_nxt[rank][lane]       = i_mrr_data;
          low_valid_nxt[rank][lane] = 1'b1;
        end else if (new_count) begin
          low_valid_nxt[rank][lane]   = 1'b0;
          count_nxt[rank][lane]       = {i_mrr_data, low_r[rank][lane]};
          count_valid_nxt[rank][lane] = 1'b1;
          check_nxt[rank][lane]       = base_ok;
          stale_nxt[rank][lane]       = 1'b1;
          if (!base_ok) begin
            base_nxt[rank][lane]       = {i_mrr_data, low_r[rank][lane]};
            base_valid_nxt[rank][lane] = 1'b1;
          end
        end
        if (!i_take) begin
          low_valid_nxt[rank][lane] = 1'b0;
        end

        // Retrain check of a new count
        if (check_now[rank][lane] && !stale) begin
          check_nxt[rank][lane] = 1'b0;
          retrain_nxt |= track && (diff > retrain_pos_r || diff < retrain_neg_r);
        end

        owing[rank][lane] = track && step_on_r && (stale || new_count
            || (base_ok && count_ok && (diff >= step_pos_r || diff <= step_neg_r)));

        // Steps owed: a count below its baseline steps the codes up
        if (track && step_on_r && base_ok && count_ok && !stale && !owed && !i_hold[rank][lane]
            && (diff >= step_pos_r || diff <= step_neg_r)) begin
          owed_nxt[rank][lane]    = 1'b1;
          owed_up_nxt[rank][lane] = diff <= step_neg_r;
          remain_nxt[rank][lane]  = '1;
          stage_nxt[rank][lane]   = STAGE_ASKED;
          retried_nxt[rank][lane] = 1'b0;
          if (diff <= step_neg_r) begin
            set_up_nxt[rank][kind][first_pin+:CHAN_PINS] = '1;
          end else begin
            set_down_nxt[rank][kind][first_pin+:CHAN_PINS] = '1;
          end
        end

        // Baseline one threshold toward the count, clamped
        if (owed_up_r[rank][lane]) begin
          moved = {1'b0, base_r[rank][lane]} - (OSC_W + 1)'(step_thr_r);
          if (moved[OSC_W]) begin
            moved = '0;
          end
        end else begin
          moved = {1'b0, base_r[rank][lane]} + (OSC_W + 1)'(step_thr_r);
          if (moved > OSC_TOP) begin
            moved = OSC_TOP;
          end
        end
        if (owed) begin
          base_after[rank][lane] = moved[OSC_W-1:0];
        end

        // Codes stepped by a window. The baseline moves in the same cycle, so
        // a switch right after the window keeps it. Codes that a window found
        // pending and neither moved nor kept pending were dropped. They are
        // asked for once more. After a second drop a DQI step waits for the
        // next count, because a step asked again after every window would keep
        // the PHY updates running while the code sits at the guard band. A
        // DQO step hands its dropped codes to the nudge instead, so that a
        // code stuck at its guard band never holds the other 17 back.
        applied = owed_up_r[rank][lane] ?
            i_trk_applied.up[rank][kind][first_pin+:CHAN_PINS] :
            i_trk_applied.down[rank][kind][first_pin+:CHAN_PINS];
        left = remain_r[rank][lane] & ~applied;
        held = '0;
        if (kind == KIND_RD) begin
          held = owed_up_r[rank][lane] ? i_rd_pend_up[rank][first_pin+:CHAN_PINS] :
              i_rd_pend_down[rank][first_pin+:CHAN_PINS];
        end
        dropped = left & ~held;
        case (stage_r[rank][lane])
          STAGE_ASKED: begin
            if (|i_sent[rank][kind][first_pin+:CHAN_PINS]) begin
              stage_nxt[rank][lane] = STAGE_SENT;
            end
          end
          STAGE_SENT: stage_nxt[rank][lane] = STAGE_PENDING;
          default: ;
        endcase
        if (i_trk_applied.valid && owed) begin
          remain_nxt[rank][lane] = left;
          if (left == '0) begin
            base_nxt[rank][lane]  = base_after[rank][lane];
            owed_nxt[rank][lane]  = 1'b0;
            stale_nxt[rank][lane] = 1'b1;
          end else if (stage_r[rank][lane] != STAGE_PENDING || dropped == '0) begin
            // Still on its way, or kept pending for the next window
          end else if (retried_r[rank][lane] && kind == KIND_RD) begin
            remain_nxt[rank][lane] = left & held;
            if (owed_up_r[rank][lane]) begin
              missed_up[rank][first_pin+:CHAN_PINS] = dropped;
            end else begin
              missed_down[rank][first_pin+:CHAN_PINS] = dropped;
            end
            if (held == '0) begin
              base_nxt[rank][lane]  = base_after[rank][lane];
              owed_nxt[rank][lane]  = 1'b0;
              stale_nxt[rank][lane] = 1'b1;
            end
          end else if (retried_r[rank][lane]) begin
            stage_nxt[rank][lane] = STAGE_PARKED;
          end else begin
            stage_nxt[rank][lane]   = STAGE_ASKED;
            retried_nxt[rank][lane] = 1'b1;
            if (owed_up_r[rank][lane]) begin
              set_up_nxt[rank][kind][first_pin+:CHAN_PINS] = left;
            end else begin
              set_down_nxt[rank][kind][first_pin+:CHAN_PINS] = left;
            end
          end
        end
        if (new_count && owed && stage_r[rank][lane] == STAGE_PARKED) begin
          stage_nxt[rank][lane] = STAGE_ASKED;
          if (owed_up_r[rank][lane]) begin
            set_up_nxt[rank][kind][first_pin+:CHAN_PINS] = remain_r[rank][lane];
          end else begin
            set_down_nxt[rank][kind][first_pin+:CHAN_PINS] = remain_r[rank][lane];
          end
        end

        // Forgetting and loading win over the steps above
        if (i_clear || load_hit) begin
          if (kind == KIND_RD) begin
            missed_up[rank][first_pin+:CHAN_PINS]   = '0;
            missed_down[rank][first_pin+:CHAN_PINS] = '0;
          end
          count_valid_nxt[rank][lane]                    = 1'b0;
          check_nxt[rank][lane]                          = 1'b0;
          owed_nxt[rank][lane]                           = 1'b0;
          stale_nxt[rank][lane]                          = 1'b1;
          set_up_nxt[rank][kind][first_pin+:CHAN_PINS]   = '0;
          set_down_nxt[rank][kind][first_pin+:CHAN_PINS] = '0;
          if (i_clear) begin
            low_valid_nxt[rank][lane] = 1'b0;
          end
          if (load_hit) begin
            base_nxt[rank][lane]       = i_base_value;
            base_valid_nxt[rank][lane] = i_base_valid;
          end
        end
      end
    end
  end

  // The baselines belong to the kept codes. A core reset forgets only the
  // counts and the steps in flight.
  always_ff @(posedge i_clk) begin
    if (!i_live_rst_n) begin
      base_r       <= '0;
      base_valid_r <= '0;
    end else if (i_rst_n) begin
      base_r       <= base_nxt;
      base_valid_r <= base_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r       <= '0;
      count_valid_r <= '0;
      low_r         <= '0;
      low_valid_r   <= '0;
      diff_r        <= '0;
      stale_r       <= '1;
      check_r       <= '0;
      owed_r        <= '0;
      owed_up_r     <= '0;
      remain_r      <= '0;
      stage_r       <= '0;
      retried_r     <= '0;
      o_retrain     <= 1'b0;
      set_up_r      <= '0;
      set_down_r    <= '0;
    end else begin
      count_r       <= count_nxt;
      count_valid_r <= count_valid_nxt;
      low_r         <= low_nxt;
      low_valid_r   <= low_valid_nxt;
      stale_r       <= stale_nxt;
      check_r       <= check_nxt;
      owed_r        <= owed_nxt;
      owed_up_r     <= owed_up_nxt;
      remain_r      <= remain_nxt;
      stage_r       <= stage_nxt;
      retried_r     <= retried_nxt;
      o_retrain     <= retrain_nxt;
      set_up_r      <= set_up_nxt;
      set_down_r    <= set_down_nxt;
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          diff_r[rank][lane] <= {1'b0, count_r[rank][lane]} - {1'b0, base_r[rank][lane]};
        end
      end
    end
  end

  // READ STEPS IN FLIGHT
  // A step that starts in this cycle counts as busy already, so the nudge
  // never asks for a step of the same code in the same cycle. An oscillator
  // that owes a step, or whose difference is being recomputed, also holds the
  // nudge back, so its step always goes first. Codes that the
  // window result of this cycle reports as moved are no longer owed, because
  // the live code and its pending step already show the move, and codes
  // handed to the nudge in this cycle are owed by the nudge.
  always_comb begin
    o_rd_owe_up   = '0;
    o_rd_owe_down = '0;
    o_rd_busy     = '0;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
        automatic int   lane = 2 * chan + 1;
        automatic logic out = owed_now[rank][lane] && owed_nxt[rank][lane] && i_rd_track;
        o_rd_owe_up[rank][chan*CHAN_PINS+:CHAN_PINS] =
            remain_nxt[rank][lane] & {CHAN_PINS{out && owed_up_r[rank][lane]}};
        o_rd_owe_down[rank][chan*CHAN_PINS+:CHAN_PINS] =
            remain_nxt[rank][lane] & {CHAN_PINS{out && !owed_up_r[rank][lane]}};
        o_rd_busy[rank][chan*CHAN_PINS+:CHAN_PINS] =
            {CHAN_PINS{owed_now[rank][lane] || owed_nxt[rank][lane] || owing[rank][lane]}};
      end
    end
  end

  // FURTHER READ STEPS OWED
  // The whole thresholds between a DQO count and the baseline its step in
  // flight leaves behind, as two radix-4 digits against registered
  // multiples of the threshold. The result describes the state of four
  // cycles before.
  localparam int REM_W = 10;  // below four thresholds
  localparam logic [3:0] FURTHER_TOP = 4'(FURTHER_MAX);

  logic     [    REM_W-1:0]                              thr_triple_r;

  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            far_live_r;  // stage 1
  osc_t     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            far_count_r;
  osc_t     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            far_base_r;
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            dist_live_r;  // stage 2
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            dist_up_r;
  osc_t     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            dist_r;
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            high_live_r;  // stage 3
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            high_up_r;
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            high_full_r;  // at the cap
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0][      1:0] high_digit_r;
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0][REM_W-1:0] high_rem_r;
  further_t [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            further_r;  // stage 4
  logic     [NUM_RANKS-1:0][NUM_CHANNELS-1:0]            further_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      thr_triple_r   <= '0;
      far_live_r     <= '0;
      far_count_r    <= '0;
      far_base_r     <= '0;
      dist_live_r    <= '0;
      dist_up_r      <= '0;
      dist_r         <= '0;
      high_live_r    <= '0;
      high_up_r      <= '0;
      high_full_r    <= '0;
      high_digit_r   <= '0;
      high_rem_r     <= '0;
      further_r      <= '0;
      further_full_r <= '0;
    end else begin
      thr_triple_r <= REM_W'(step_thr_r) + REM_W'({step_thr_r, 1'b0});
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
          automatic int lane = 2 * chan + 1;
          automatic logic [OSC_W:0] above;
          automatic osc_t below;
          automatic logic [OSC_W:0] less_four;
          automatic logic [OSC_W:0] less_eight;
          automatic logic [OSC_W:0] less_twelve;
          automatic logic [OSC_W:0] less_sixteen;
          automatic logic [REM_W:0] less_one;
          automatic logic [REM_W:0] less_two;
          automatic logic [REM_W:0] less_three;
          automatic logic [1:0] low_digit;
          automatic logic [3:0] steps;

          // Count and the baseline after the step in flight
          far_live_r[rank][chan] <= i_rd_track && step_on_r && base_valid[rank][lane]
              && count_valid[rank][lane];
          far_count_r[rank][chan] <= count_r[rank][lane];
          far_base_r[rank][chan] <= base_after[rank][lane];

          // Distance and direction
          above = {1'b0, far_count_r[rank][chan]} - {1'b0, far_base_r[rank][chan]};
          below = far_base_r[rank][chan] - far_count_r[rank][chan];
          dist_live_r[rank][chan] <= far_live_r[rank][chan];
          dist_up_r[rank][chan] <= above[OSC_W];
          dist_r[rank][chan] <= above[OSC_W] ? below : above[OSC_W-1:0];

          // High digit, fours of thresholds
          less_four = {1'b0, dist_r[rank][chan]} - (OSC_W + 1)'({step_thr_r, 2'b00});
          less_eight = {1'b0, dist_r[rank][chan]} - (OSC_W + 1)'({step_thr_r, 3'b000});
          less_twelve = {1'b0, dist_r[rank][chan]} - (OSC_W + 1)'({thr_triple_r, 2'b00});
          less_sixteen = {1'b0, dist_r[rank][chan]} - (OSC_W + 1)'({step_thr_r, 4'b0000});
          high_live_r[rank][chan] <= dist_live_r[rank][chan];
          high_up_r[rank][chan]   <= dist_up_r[rank][chan];
          high_full_r[rank][chan] <= !less_sixteen[OSC_W];
          if (!less_twelve[OSC_W]) begin
            high_digit_r[rank][chan] <= 2'd3;
            high_rem_r[rank][chan]   <= less_twelve[REM_W-1:0];
          end else if (!less_eight[OSC_W]) begin
            high_digit_r[rank][chan] <= 2'd2;
            high_rem_r[rank][chan]   <= less_eight[REM_W-1:0];
          end else if (!less_four[OSC_W]) begin
            high_digit_r[rank][chan] <= 2'd1;
            high_rem_r[rank][chan]   <= less_four[REM_W-1:0];
          end else begin
            high_digit_r[rank][chan] <= 2'd0;
            high_rem_r[rank][chan]   <= dist_r[rank][chan][REM_W-1:0];
          end

          // Low digit, single thresholds, and the signed count
          less_one   = {1'b0, high_rem_r[rank][chan]} - (REM_W + 1)'(step_thr_r);
          less_two   = {1'b0, high_rem_r[rank][chan]} - (REM_W + 1)'({step_thr_r, 1'b0});
          less_three = {1'b0, high_rem_r[rank][chan]} - {1'b0, thr_triple_r};
          if (!less_three[REM_W]) begin
            low_digit = 2'd3;
          end else if (!less_two[REM_W]) begin
            low_digit = 2'd2;
          end else if (!less_one[REM_W]) begin
            low_digit = 2'd1;
          end else begin
            low_digit = 2'd0;
          end
          steps = high_full_r[rank][chan] ? FURTHER_TOP : {high_digit_r[rank][chan], low_digit};
          further_full_r[rank][chan] <= high_live_r[rank][chan] && high_full_r[rank][chan];
          if (!high_live_r[rank][chan]) begin
            further_r[rank][chan] <= '0;
          end else if (high_up_r[rank][chan]) begin
            further_r[rank][chan] <= $signed({1'b0, steps});
          end else begin
            further_r[rank][chan] <= -$signed({1'b0, steps});
          end
        end
      end
    end
  end

  assign o_rd_further      = further_r;
  assign o_rd_further_full = further_full_r;
  assign o_rd_missed_up    = missed_up;
  assign o_rd_missed_down  = missed_down;

  assign o_osc_base        = base_r;
  assign o_osc_valid       = base_valid;
  assign o_set_up          = set_up_r & ~forget_pins;
  assign o_set_down        = set_down_r & ~forget_pins;
  assign o_busy            = (|owed_now) || (|check_now) || (|o_set_up) || (|o_set_down);

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_drift_osc_owed_has_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owed_r & ~base_valid_r) == '0)
  else $error("thn_drift_osc: a step is owed against an invalid baseline");

  thn_drift_osc_stale_after_move :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) base_r[0][0] != $past(
      base_r[0][0]
  ) |-> stale_r[0][0])
  else $error("thn_drift_osc: a baseline moved without marking its difference stale");

  thn_drift_osc_parked_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    owed_r[0][0] && stage_r[0][0] == STAGE_PARKED |-> o_set_up[0][1][0+:CHAN_PINS] == '0
      && o_set_down[0][1][0+:CHAN_PINS] == '0)
  else $error("thn_drift_osc: a parked step was asked for again without a new count");

  thn_drift_osc_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_set_up & o_set_down) == '0)
  else $error("thn_drift_osc: a code was asked to step both ways");
`endif

endmodule
