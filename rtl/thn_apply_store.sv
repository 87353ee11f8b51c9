// Live state of every lane, with the requests, step record and CA codes shared across lanes.
module thn_apply_store
  import thn_pkg::*;
#(
    parameter  int NUM_RANKS      = 2,
    parameter  bit PER_BIT_DESKEW = 1'b1,
    localparam int NUM_KINDS      = 2,
    localparam int NUM_TARGETS    = 6
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input logic       i_live_rst_n,  // live state and port registers
    input logic [5:0] i_guard,

    // Training commit, already qualified with the bus
    input logic    i_commit,
    input commit_t i_commit_data,

    // Tracking steps
    input  logic      i_trk_valid,
    input  rank_t     i_trk_rank,
    input  logic      i_trk_wr,
    input  pin_mask_t i_trk_up,
    input  pin_mask_t i_trk_down,
    output logic      o_trk_step,

    // Update windows, registered here once per rank, kind and lane
    input  logic                         i_window_nxt,
    input  logic                         i_discard_nxt,
    output logic                         o_remeasure_req,
    output logic                         o_retrain_req,
    output trk_applied_t                 o_trk_applied,
    input  pin_mask_t    [NUM_RANKS-1:0] i_rd_held,

    // Row load from the set-point store
    input logic        i_row_load,
    input row_sel_t    i_row_load_sel,
    input lane_state_t i_row_load_data,

    // Trial override, one copy per lane
    input logic  [NUM_LANES-1:0][    NUM_RANKS-1:0][NUM_TARGETS-1:0] i_ovr_hit,
    input code_t [NUM_LANES-1:0][PINS_PER_LANE-1:0]                  i_ovr_code,
    input vref_t [NUM_LANES-1:0]                                     i_ovr_vref,

    // Codes to the PHY
    output code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0] o_rd_code,
    output code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0] o_wr_code,
    output vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_rd_vref,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_gate_code,
    output rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0] o_rd_lat,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_wck_code,
    output code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0] o_ca_code,
    output vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_wr_vref,

    // Live state
    output code_t  [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0] o_live_code,
    output span_t  [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0] o_live_left,
    output span_t  [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0] o_live_right,
    output span_t  [NUM_RANKS-1:0][    NUM_PINS-1:0]               o_live_rd_shift,
    output logic   [NUM_RANKS-1:0][    NUM_PINS-1:0]               o_live_rd_pend_up,
    output logic   [NUM_RANKS-1:0][    NUM_PINS-1:0]               o_live_rd_pend_down,
    output logic   [NUM_RANKS-1:0][    NUM_PINS-1:0]               o_live_two_region,
    output vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]               o_live_rd_vref,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]               o_live_gate_code,
    output rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0]               o_live_rd_lat,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]               o_live_wck_code,
    output code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0]               o_live_ca_code
);

  // SIZES
  localparam int CODES_PER_LANE = PER_BIT_DESKEW ? PINS_PER_LANE : 1;
  localparam int NUM_CODES = NUM_LANES * CODES_PER_LANE;
  localparam int LANES_PER_CHANNEL = NUM_LANES / NUM_CHANNELS;

  // APPLIED STEP VALID
  logic window_r;
  logic applied_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r        <= 1'b0;
      applied_valid_r <= 1'b0;
    end else begin
      window_r        <= i_window_nxt;
      applied_valid_r <= window_r;
    end
  end

  // COMMIT AND LOAD DECODE
  logic [NUM_LANES-1:0][NUM_RANKS-1:0] commit_lane;
  logic [NUM_LANES-1:0][NUM_RANKS-1:0] load;
  logic [NUM_RANKS-1:0]                trk_rank_hit;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_decode_rank
    assign trk_rank_hit[rank] = i_trk_valid && i_trk_rank == rank_t'(rank);

    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_decode_lane
      assign commit_lane[lane][rank] = i_commit && i_commit_data.rank == rank_t'(rank)
          && i_commit_data.lane_mask[lane];
      assign load[lane][rank] = i_row_load && i_row_load_sel.rank == rank_t'(rank)
          && i_row_load_sel.lane == lane_t'(lane);
    end
  end

  // LANES
  logic   [NUM_LANES-1:0]                                                      lane_remeasure;
  logic   [NUM_LANES-1:0]                                                      lane_retrain;
  logic   [NUM_LANES-1:0][NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] lane_moved_up;
  logic   [NUM_LANES-1:0][NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] lane_moved_down;
  code_t  [NUM_LANES-1:0][NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    lane_rd_code;
  code_t  [NUM_LANES-1:0][NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    lane_wr_code;
  code_t  [NUM_LANES-1:0][NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] lane_live_code;
  span_t  [NUM_LANES-1:0][NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] lane_live_left;
  span_t  [NUM_LANES-1:0][NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] lane_live_right;
  span_t  [NUM_LANES-1:0][NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    lane_live_rd_shift;
  logic   [NUM_LANES-1:0][NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    lane_rd_pend_up;
  logic   [NUM_LANES-1:0][NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    lane_rd_pend_down;
  logic   [NUM_LANES-1:0][NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    lane_live_two_region;
  vref_t  [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_rd_vref;
  vref_t  [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_wr_vref;
  code_t  [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_gate_code;
  rdlat_t [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_rd_lat;
  code_t  [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_wck_code;
  vref_t  [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_live_rd_vref;
  code_t  [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_live_gate_code;
  rdlat_t [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_live_rd_lat;
  code_t  [NUM_LANES-1:0][NUM_RANKS-1:0]                                       lane_live_wck_code;
  logic   [NUM_LANES-1:0][NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    lane_rd_held;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    localparam int FIRST_PIN = lane * PINS_PER_LANE;

    for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_held
      assign lane_rd_held[lane][rank] = i_rd_held[rank][FIRST_PIN+:PINS_PER_LANE];
    end

    thn_apply_lane #(
        .NUM_RANKS     (NUM_RANKS),
        .PER_BIT_DESKEW(PER_BIT_DESKEW)
    ) u_lane (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_live_rst_n       (i_live_rst_n),
        .i_guard            (i_guard),
        .i_commit           (commit_lane[lane]),
        .i_commit_target    (i_commit_data.target),
        .i_commit_win_only  (i_commit_data.win_only),
        .i_commit_code      (i_commit_data.code[FIRST_PIN+:PINS_PER_LANE]),
        .i_commit_left      (i_commit_data.win_left[FIRST_PIN+:PINS_PER_LANE]),
        .i_commit_right     (i_commit_data.win_right[FIRST_PIN+:PINS_PER_LANE]),
        .i_commit_vref      (i_commit_data.vref[lane]),
        .i_commit_two_region(i_commit_data.two_region[FIRST_PIN+:PINS_PER_LANE]),
        .i_trk_hit          (trk_rank_hit),
        .i_trk_wr           (i_trk_wr),
        .i_trk_up           (i_trk_up[FIRST_PIN+:PINS_PER_LANE]),
        .i_trk_down         (i_trk_down[FIRST_PIN+:PINS_PER_LANE]),
        .i_window_nxt       (i_window_nxt),
        .i_discard_nxt      (i_discard_nxt),
        .o_remeasure_req    (lane_remeasure[lane]),
        .i_rd_held          (lane_rd_held[lane]),
        .o_retrain_req      (lane_retrain[lane]),
        .o_moved_up         (lane_moved_up[lane]),
        .o_moved_down       (lane_moved_down[lane]),
        .i_load             (load[lane]),
        .i_load_data        (i_row_load_data),
        .i_ovr_hit          (i_ovr_hit[lane]),
        .i_ovr_code         (i_ovr_code[lane]),
        .i_ovr_vref         (i_ovr_vref[lane]),
        .o_rd_code          (lane_rd_code[lane]),
        .o_wr_code          (lane_wr_code[lane]),
        .o_rd_vref          (lane_rd_vref[lane]),
        .o_gate_code        (lane_gate_code[lane]),
        .o_rd_lat           (lane_rd_lat[lane]),
        .o_wck_code         (lane_wck_code[lane]),
        .o_wr_vref          (lane_wr_vref[lane]),
        .o_live_code        (lane_live_code[lane]),
        .o_live_left        (lane_live_left[lane]),
        .o_live_right       (lane_live_right[lane]),
        .o_live_rd_shift    (lane_live_rd_shift[lane]),
        .o_live_two_region  (lane_live_two_region[lane]),
        .o_live_rd_vref     (lane_live_rd_vref[lane]),
        .o_live_gate_code   (lane_live_gate_code[lane]),
        .o_live_rd_lat      (lane_live_rd_lat[lane]),
        .o_live_wck_code    (lane_live_wck_code[lane]),
        .o_live_rd_pend_up  (lane_rd_pend_up[lane]),
        .o_live_rd_pend_down(lane_rd_pend_down[lane])
    );

    for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
      assign o_rd_code[rank][FIRST_PIN+:PINS_PER_LANE]           = lane_rd_code[lane][rank];
      assign o_wr_code[rank][FIRST_PIN+:PINS_PER_LANE]           = lane_wr_code[lane][rank];
      assign o_rd_vref[rank][lane]                               = lane_rd_vref[lane][rank];
      assign o_gate_code[rank][lane]                             = lane_gate_code[lane][rank];
      assign o_rd_lat[rank][lane]                                = lane_rd_lat[lane][rank];
      assign o_wck_code[rank][lane]                              = lane_wck_code[lane][rank];
      assign o_wr_vref[rank][lane]                               = lane_wr_vref[lane][rank];
      assign o_live_rd_shift[rank][FIRST_PIN+:PINS_PER_LANE]     = lane_live_rd_shift[lane][rank];
      assign o_live_rd_pend_up[rank][FIRST_PIN+:PINS_PER_LANE]   = lane_rd_pend_up[lane][rank];
      assign o_live_rd_pend_down[rank][FIRST_PIN+:PINS_PER_LANE] = lane_rd_pend_down[lane][rank];
      assign o_live_two_region[rank][FIRST_PIN+:PINS_PER_LANE]   = lane_live_two_region[lane][rank];
      assign o_live_rd_vref[rank][lane]                          = lane_live_rd_vref[lane][rank];
      assign o_live_gate_code[rank][lane]                        = lane_live_gate_code[lane][rank];
      assign o_live_rd_lat[rank][lane]                           = lane_live_rd_lat[lane][rank];
      assign o_live_wck_code[rank][lane]                         = lane_live_wck_code[lane][rank];

      for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_kind
        assign o_live_code[rank][kind][FIRST_PIN+:PINS_PER_LANE] = lane_live_code[lane][rank][kind];
        assign o_live_left[rank][kind][FIRST_PIN+:PINS_PER_LANE] = lane_live_left[lane][rank][kind];
        assign o_live_right[rank][kind][FIRST_PIN+:PINS_PER_LANE] =
            lane_live_right[lane][rank][kind];
      end
    end
  end

  // TRACKING STEP REQUEST
  // Only a request with a direction on a code's first pin starts a batch.
  logic [NUM_CODES-1:0] code_step;

  for (genvar index = 0; index < NUM_CODES; index++) begin : g_step_req
    localparam int FIRST_PIN = index / CODES_PER_LANE * PINS_PER_LANE + index % CODES_PER_LANE;
    assign code_step[index] = i_trk_up[FIRST_PIN] ^ i_trk_down[FIRST_PIN];
  end

  assign o_trk_step = |trk_rank_hit && |code_step;

  // DROPPED STEPS
  // Each lane registers its own request, so this OR has flops at its inputs.
  assign o_remeasure_req = |lane_remeasure;
  assign o_retrain_req = |lane_retrain;

  // APPLIED STEPS
  logic [MAX_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0] applied_up;
  logic [MAX_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0] applied_down;

  for (genvar rank = 0; rank < MAX_RANKS; rank++) begin : g_applied_rank
    for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_applied_kind
      for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_applied_lane
        localparam int FIRST_PIN = lane * PINS_PER_LANE;
        if (rank < NUM_RANKS) begin : g_present
          assign applied_up[rank][kind][FIRST_PIN+:PINS_PER_LANE] = lane_moved_up[lane][rank][kind];
          assign applied_down[rank][kind][FIRST_PIN+:PINS_PER_LANE] =
              lane_moved_down[lane][rank][kind];
        end else begin : g_absent
          assign applied_up[rank][kind][FIRST_PIN+:PINS_PER_LANE]   = '0;
          assign applied_down[rank][kind][FIRST_PIN+:PINS_PER_LANE] = '0;
        end
      end
    end
  end

  assign o_trk_applied.up    = applied_up;
  assign o_trk_applied.down  = applied_down;
  assign o_trk_applied.valid = applied_valid_r;

  // CHANNEL FIELDS
  // The CA code is loaded from the row of the channel's even lane.
  code_t [NUM_RANKS-1:0][NUM_CHANNELS-1:0] ca_r;
  code_t [NUM_RANKS-1:0][NUM_CHANNELS-1:0] ca_nxt;
  code_t [NUM_RANKS-1:0][NUM_CHANNELS-1:0] port_ca_r;
  code_t [NUM_RANKS-1:0][NUM_CHANNELS-1:0] port_ca_nxt;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_ca_rank
    for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_ca_channel
      localparam int FIRST_LANE = channel * LANES_PER_CHANNEL;

      logic commit_ca;

      assign commit_ca = (commit_lane[FIRST_LANE][rank] || commit_lane[FIRST_LANE+1][rank])
          && target_e'(i_commit_data.target) == TGT_CA;

      always_comb begin
        if (load[FIRST_LANE][rank]) begin
          ca_nxt[rank][channel] = i_row_load_data.code.ca_code;
        end else if (commit_ca) begin
          ca_nxt[rank][channel] = i_commit_data.code[FIRST_LANE*PINS_PER_LANE];
        end else begin
          ca_nxt[rank][channel] = ca_r[rank][channel];
        end
      end

      // The port register loads from the next live value, as in the lanes.
      assign port_ca_nxt[rank][channel] = (i_ovr_hit[FIRST_LANE][rank][TGT_CA]
          || i_ovr_hit[FIRST_LANE+1][rank][TGT_CA]) ?
          i_ovr_code[FIRST_LANE][0] : ca_nxt[rank][channel];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_live_rst_n) begin
      ca_r      <= '0;
      port_ca_r <= '0;
    end else if (i_rst_n) begin
      ca_r      <= ca_nxt;
      port_ca_r <= port_ca_nxt;
    end
  end

  assign o_ca_code      = port_ca_r;
  assign o_live_ca_code = ca_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_store_ca_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit && !i_row_load |=> $stable(
      ca_r
  ))
  else $error("thn_apply_store: CA code changed outside a commit or a row load");

  thn_store_ca_kept_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n) !i_rst_n |=> $stable(
      ca_r
  ) && $stable(
      port_ca_r
  ))
  else $error("thn_apply_store: CA code or its port changed in a core reset");

  thn_store_applied_only_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !applied_valid_r |-> lane_moved_up == '0 && lane_moved_down == '0)
  else $error("thn_apply_store: a code moved outside a window");
`endif

endmodule
