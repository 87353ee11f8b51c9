// Early/late loop filters of the live read beats, one per read code and rank.
module thn_drift_filter
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings
    input logic       i_enable,
    input logic [7:0] i_thr,
    input logic [7:0] i_hyst,

    // Clears of the previous cycle, registered
    input logic [NUM_RANKS-1:0][NUM_LANES-1:0] i_clear_lane,

    // Counted beats of the previous cycle, registered
    input logic  [NUM_LANES-1:0]                    i_beat,
    input rank_t [NUM_LANES-1:0]                    i_beat_rank,
    input logic  [NUM_LANES-1:0][PINS_PER_LANE-1:0] i_early,
    input logic  [NUM_LANES-1:0][PINS_PER_LANE-1:0] i_late,

    // Steps
    output pin_mask_t [NUM_RANKS-1:0] o_up,
    output pin_mask_t [NUM_RANKS-1:0] o_down,
    output logic                      o_busy
);

  localparam int FILTERS_PER_LANE = PER_BIT_DESKEW ? PINS_PER_LANE : 1;
  localparam int NUM_FILTERS = NUM_LANES * FILTERS_PER_LANE;
  localparam int DELTA_W = PER_BIT_DESKEW ? 2 : 5;
  localparam int COUNT_W = 4;
  localparam int ACC_W = 10;
  localparam int LIMIT_W = 9;

  localparam logic signed [ACC_W-1:0] ACC_MAX = ACC_W'(511);
  localparam logic signed [ACC_W-1:0] ACC_MIN = -ACC_W'(511);

  // Last step direction of a filter
  localparam logic [1:0] DIR_NONE = 2'd0;
  localparam logic [1:0] DIR_UP = 2'd1;
  localparam logic [1:0] DIR_DOWN = 2'd2;

  // LIMITS
  logic        [LIMIT_W-1:0] limit_r;  // threshold, at least 1
  logic        [LIMIT_W-1:0] limit_hyst_r;  // threshold plus hysteresis
  logic signed [  ACC_W-1:0] neg_limit_r;
  logic signed [  ACC_W-1:0] neg_limit_hyst_r;
  logic        [LIMIT_W-1:0] limit;
  logic        [LIMIT_W-1:0] limit_hyst;

  assign limit      = (i_thr == '0) ? LIMIT_W'(1) : LIMIT_W'(i_thr);
  assign limit_hyst = limit + LIMIT_W'(i_hyst);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r          <= LIMIT_W'(1);
      limit_hyst_r     <= LIMIT_W'(1);
      neg_limit_r      <= -ACC_W'(1);
      neg_limit_hyst_r <= -ACC_W'(1);
    end else begin
      limit_r          <= limit;
      limit_hyst_r     <= limit_hyst;
      neg_limit_r      <= -$signed({1'b0, limit});
      neg_limit_hyst_r <= -$signed({1'b0, limit_hyst});
    end
  end

  // DELTA STAGE
  logic [NUM_RANKS-1:0][NUM_FILTERS-1:0][DELTA_W-1:0] delta_r;
  logic [NUM_RANKS-1:0][NUM_FILTERS-1:0][DELTA_W-1:0] delta_nxt;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic logic hit = i_beat[lane] && i_beat_rank[lane] == rank_t'(rank);
        if (PER_BIT_DESKEW) begin
          for (int pin = 0; pin < FILTERS_PER_LANE; pin++) begin
            delta_nxt[rank][lane*FILTERS_PER_LANE+pin] =
                DELTA_W'(hit && i_early[lane][pin]) - DELTA_W'(hit && i_late[lane][pin]);
          end
        end else begin
          automatic logic [COUNT_W-1:0] early_count = '0;
          automatic logic [COUNT_W-1:0] late_count = '0;
          for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
            early_count += COUNT_W'(i_early[lane][pin]);
            late_count += COUNT_W'(i_late[lane][pin]);
          end
          delta_nxt[rank][lane] = hit ? DELTA_W'(early_count) - DELTA_W'(late_count) : '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_r <= '0;
    end else begin
      delta_r <= delta_nxt;
    end
  end

  // CLEARS
  // A clear of cycle t arrives here in t+1 and reaches the sums with the beats
  // of cycle t. The step that a sum fires in cycle t is removed in thn_drift.
  logic [NUM_RANKS-1:0][NUM_LANES-1:0] clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= '0;
    end else begin
      clear_r <= i_clear_lane;
    end
  end

  // ACCUMULATORS
  // The compare looks at the registered sum, so a crossing fires one cycle
  // after the beat that made it, and that cycle's beat starts the new sum.
  logic [NUM_RANKS-1:0][NUM_FILTERS-1:0][ACC_W-1:0] acc_r;
  logic [NUM_RANKS-1:0][NUM_FILTERS-1:0][ACC_W-1:0] acc_nxt;
  logic [NUM_RANKS-1:0][NUM_FILTERS-1:0][      1:0] dir_r;
  logic [NUM_RANKS-1:0][NUM_FILTERS-1:0][      1:0] dir_nxt;
  logic [NUM_RANKS-1:0][NUM_FILTERS-1:0]            fire_up;
  logic [NUM_RANKS-1:0][NUM_FILTERS-1:0]            fire_down;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int filter = 0; filter < NUM_FILTERS; filter++) begin
        automatic lane_t lane = lane_t'(filter / FILTERS_PER_LANE);
        automatic logic clear = !i_enable || clear_r[rank][lane];
        automatic logic hold = clear || i_clear_lane[rank][lane];
        automatic logic [LIMIT_W-1:0] up_limit = '0;
        automatic logic signed [ACC_W-1:0] down_limit = '0;
        automatic logic signed [ACC_W:0] sum = '0;
        automatic logic signed [ACC_W-1:0] delta = '0;
        automatic logic signed [ACC_W-1:0] acc = $signed(acc_r[rank][filter]);

        up_limit = (dir_r[rank][filter] == DIR_DOWN) ? limit_hyst_r : limit_r;
        down_limit = (dir_r[rank][filter] == DIR_UP) ? neg_limit_hyst_r : neg_limit_r;
        fire_up[rank][filter] = !hold && acc >= $signed({1'b0, up_limit});
        fire_down[rank][filter] = !hold && acc <= down_limit;

        delta = ACC_W'($signed(delta_r[rank][filter]));
        sum = (ACC_W + 1)'(acc) + (ACC_W + 1)'(delta);
        if (sum > (ACC_W + 1)'(ACC_MAX)) begin
          sum = (ACC_W + 1)'(ACC_MAX);
        end else if (sum < (ACC_W + 1)'(ACC_MIN)) begin
          sum = (ACC_W + 1)'(ACC_MIN);
        end

        dir_nxt[rank][filter] = dir_r[rank][filter];
        if (clear) begin
          acc_nxt[rank][filter] = '0;
          dir_nxt[rank][filter] = DIR_NONE;
        end else if (fire_up[rank][filter] || fire_down[rank][filter]) begin
          acc_nxt[rank][filter] = $unsigned(delta);
          dir_nxt[rank][filter] = fire_up[rank][filter] ? DIR_UP : DIR_DOWN;
        end else begin
          acc_nxt[rank][filter] = $unsigned(ACC_W'(sum));
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
      dir_r <= '0;
    end else begin
      acc_r <= acc_nxt;
      dir_r <= dir_nxt;
    end
  end

  // STEP OUTPUTS
  pin_mask_t [NUM_RANKS-1:0] up_r;
  pin_mask_t [NUM_RANKS-1:0] down_r;
  pin_mask_t [NUM_RANKS-1:0] up_nxt;
  pin_mask_t [NUM_RANKS-1:0] down_nxt;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_out_rank
    for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_out_pin
      localparam int FILTER = PER_BIT_DESKEW ? pin : pin / PINS_PER_LANE;
      assign up_nxt[rank][pin]   = fire_up[rank][FILTER];
      assign down_nxt[rank][pin] = fire_down[rank][FILTER];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r   <= '0;
      down_r <= '0;
    end else begin
      up_r   <= up_nxt;
      down_r <= down_nxt;
    end
  end

  assign o_up   = up_r;
  assign o_down = down_r;
  assign o_busy = (|up_r) || (|down_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_drift_filter_one_direction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fire_up & fire_down) == '0)
  else $error("thn_drift_filter: a filter fired both ways");

  logic signed [ACC_W-1:0] first_delta;
  assign first_delta = ACC_W'($signed(delta_r[0][0]));

  thn_drift_filter_fire_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire_up[0][0] || fire_down[0][0] |=> acc_r[0][0] == $unsigned(
      $past(first_delta)
  ) || acc_r[0][0] == '0)
  else $error("thn_drift_filter: the sum was not restarted after a step");

  // A clear of cycle t leaves nothing of the beats up to t, and the first
  // filter of the lane then holds exactly the beat of t+1.
  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_clear_rank
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_clear_lane
      localparam int FIRST = lane * FILTERS_PER_LANE;

      logic [ACC_W-1:0] delta_d1_r;  // sign-extended delta of the previous cycle
      logic             clear_d1_r;
      logic             first_sum_r;  // sum holds only the beat after a clear

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          delta_d1_r  <= '0;
          clear_d1_r  <= 1'b0;
          first_sum_r <= 1'b0;
        end else begin
          delta_d1_r  <= $unsigned(ACC_W'($signed(delta_r[rank][FIRST])));
          clear_d1_r  <= clear_r[rank][lane];
          first_sum_r <= clear_d1_r && !clear_r[rank][lane] && i_enable;
        end
      end

      thn_drift_filter_clear_restarts :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_clear_lane[rank][lane] |-> ##2 acc_r[rank][FIRST+:FILTERS_PER_LANE] == '0
          && dir_r[rank][FIRST+:FILTERS_PER_LANE] == '0)
      else $error("thn_drift_filter: a cleared sum kept beats from before its clear");

      thn_drift_filter_clear_counts_next :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        first_sum_r |-> acc_r[rank][FIRST] == delta_d1_r)
      else $error("thn_drift_filter: the first beat after a clear was not counted alone");
    end
  end
`endif

endmodule
