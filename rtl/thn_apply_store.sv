// Live codes, windows and pending tracking steps, with the code output registers.
module thn_apply_store
  import thn_pkg::*;
#(
    parameter  int NUM_RANKS      = 2,
    parameter  bit PER_BIT_DESKEW = 1'b1,
    localparam int NUM_KINDS      = 2,
    localparam int NUM_TARGETS    = 6,
    localparam int SPAN_W         = MARGIN_W + 1
) (
    input logic       i_clk,
    input logic       i_rst_n,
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

    // Update windows
    input  logic i_window,
    input  logic i_discard,
    output logic o_remeasure_req,
    output logic o_retrain_req,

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

    // Live state for the result readout
    output code_t  [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0]             o_live_code,
    output logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] o_live_left,
    output logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] o_live_right,
    output logic   [NUM_RANKS-1:0][    NUM_PINS-1:0]                           o_live_two_region,
    output vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                           o_live_rd_vref,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                           o_live_gate_code,
    output rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0]                           o_live_rd_lat,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                           o_live_wck_code,
    output code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0]                           o_live_ca_code
);

  // SIZES
  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;
  localparam int CODES_PER_LANE = PER_BIT_DESKEW ? PINS_PER_LANE : 1;
  localparam int PINS_PER_CODE = PER_BIT_DESKEW ? 1 : PINS_PER_LANE;
  localparam int NUM_CODES = NUM_LANES * CODES_PER_LANE;
  localparam int LANES_PER_CHANNEL = NUM_LANES / NUM_CHANNELS;
  localparam vref_t VREF_RESET = 7'd64;

  // LIVE STATE
  // The window of a pin is kept as its distances from the live code to the
  // left and right edges. A step moves the code and both distances, so the
  // edges stay put and the guard check needs no add of edge and guard.
  code_t  [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_CODES-1:0]             code_r;
  code_t  [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_CODES-1:0]             code_nxt;
  logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][ NUM_PINS-1:0][SPAN_W-1:0] left_r;
  logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][ NUM_PINS-1:0][SPAN_W-1:0] left_nxt;
  logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][ NUM_PINS-1:0][SPAN_W-1:0] right_r;
  logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][ NUM_PINS-1:0][SPAN_W-1:0] right_nxt;
  logic   [NUM_RANKS-1:0][    NUM_PINS-1:0]                            two_region_r;
  logic   [NUM_RANKS-1:0][    NUM_PINS-1:0]                            two_region_nxt;
  logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_CODES-1:0]             pend_up_r;
  logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_CODES-1:0]             pend_up_nxt;
  logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_CODES-1:0]             pend_down_r;
  logic   [NUM_RANKS-1:0][   NUM_KINDS-1:0][NUM_CODES-1:0]             pend_down_nxt;
  vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            rd_vref_r;
  vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            rd_vref_nxt;
  vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            wr_vref_r;
  vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            wr_vref_nxt;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            gate_r;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            gate_nxt;
  rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0]                            rd_lat_r;
  rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0]                            rd_lat_nxt;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            wck_r;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            wck_nxt;
  code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0]                            ca_r;
  code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0]                            ca_nxt;
  logic                                                                remeasure_r;
  logic                                                                remeasure_nxt;
  logic                                                                retrain_r;
  logic                                                                retrain_nxt;
  logic                                                                trk_step;

  // PORT REGISTERS
  code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0]                            port_rd_code_r;
  code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0]                            port_rd_code_nxt;
  code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0]                            port_wr_code_r;
  code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0]                            port_wr_code_nxt;
  vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            port_rd_vref_r;
  vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            port_rd_vref_nxt;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            port_gate_r;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            port_gate_nxt;
  rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0]                            port_rd_lat_r;
  rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0]                            port_rd_lat_nxt;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            port_wck_r;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0]                            port_wck_nxt;
  code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0]                            port_ca_r;
  code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0]                            port_ca_nxt;

  // CODES, WINDOWS AND PENDING STEPS
  always_comb begin
    code_nxt      = code_r;
    left_nxt      = left_r;
    right_nxt     = right_r;
    pend_up_nxt   = pend_up_r;
    pend_down_nxt = pend_down_r;
    remeasure_nxt = 1'b0;
    retrain_nxt   = 1'b0;
    trk_step      = 1'b0;

    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int slot = 0; slot < CODES_PER_LANE; slot++) begin
            automatic int   index = lane * CODES_PER_LANE + slot;
            automatic int   first_pin = lane * PINS_PER_LANE + slot;
            automatic logic up_room = 1'b1;
            automatic logic down_room = 1'b1;
            automatic logic up_ok;
            automatic logic down_ok;
            automatic logic commit_hit;
            automatic logic trk_hit;
            automatic logic req_up;
            automatic logic req_down;
            automatic logic step_up;
            automatic logic step_down;
            automatic logic dropped;

            // Guarded window and code range
            for (int offset = 0; offset < PINS_PER_CODE; offset++) begin
              automatic logic [SPAN_W:0] left = {1'b0, left_r[rank][kind][first_pin+offset]};
              automatic logic [SPAN_W:0] right = {1'b0, right_r[rank][kind][first_pin+offset]};
              up_room &= right > (SPAN_W + 1)'(i_guard) && left + 1'b1 >= (SPAN_W + 1)'(i_guard);
              down_room &= left > (SPAN_W + 1)'(i_guard) && right + 1'b1 >= (SPAN_W + 1)'(i_guard);
            end
            up_ok = up_room && code_r[rank][kind][index] != CODE_MAX;
            down_ok = down_room && code_r[rank][kind][index] != '0;

            commit_hit = i_commit && i_commit_data.rank == rank_t'(rank)
                && i_commit_data.lane_mask[lane]
                && target_e'(i_commit_data.target) == (kind == KIND_WR ? TGT_WR : TGT_RD);

            step_up = i_window && !commit_hit && pend_up_r[rank][kind][index] && up_ok;
            step_down = i_window && !commit_hit && pend_down_r[rank][kind][index] && down_ok;
            dropped   = i_window && !commit_hit
                && ((pend_up_r[rank][kind][index] && !up_ok)
                || (pend_down_r[rank][kind][index] && !down_ok));

            if (kind == KIND_RD) begin
              remeasure_nxt |= dropped;
            end else begin
              retrain_nxt |= dropped;
            end

            // Code and window
            if (commit_hit) begin
              code_nxt[rank][kind][index] = i_commit_data.code[first_pin];
              for (int offset = 0; offset < PINS_PER_CODE; offset++) begin
                left_nxt[rank][kind][first_pin+offset] =
                    SPAN_W'(i_commit_data.win_left[first_pin+offset]);
                right_nxt[rank][kind][first_pin+offset] =
                    SPAN_W'(i_commit_data.win_right[first_pin+offset]);
              end
            end else if (step_up) begin
              code_nxt[rank][kind][index] = code_r[rank][kind][index] + 1'b1;
              for (int offset = 0; offset < PINS_PER_CODE; offset++) begin
                left_nxt[rank][kind][first_pin+offset] =
                    left_r[rank][kind][first_pin+offset] + 1'b1;
                right_nxt[rank][kind][first_pin+offset] =
                    right_r[rank][kind][first_pin+offset] - 1'b1;
              end
            end else if (step_down) begin
              code_nxt[rank][kind][index] = code_r[rank][kind][index] - 1'b1;
              for (int offset = 0; offset < PINS_PER_CODE; offset++) begin
                left_nxt[rank][kind][first_pin+offset] =
                    left_r[rank][kind][first_pin+offset] - 1'b1;
                right_nxt[rank][kind][first_pin+offset] =
                    right_r[rank][kind][first_pin+offset] + 1'b1;
              end
            end

            // Pending step
            trk_hit  = i_trk_valid && i_trk_rank == rank_t'(rank) && i_trk_wr == kind[0];
            req_up   = i_trk_up[first_pin];
            req_down = i_trk_down[first_pin];
            trk_step |= trk_hit && (req_up ^ req_down);

            if (commit_hit || i_discard) begin
              pend_up_nxt[rank][kind][index]   = 1'b0;
              pend_down_nxt[rank][kind][index] = 1'b0;
            end else if (trk_hit && (req_up || req_down)) begin
              pend_up_nxt[rank][kind][index]   = req_up && !req_down;
              pend_down_nxt[rank][kind][index] = req_down && !req_up;
            end else if (i_window) begin
              pend_up_nxt[rank][kind][index]   = 1'b0;
              pend_down_nxt[rank][kind][index] = 1'b0;
            end
          end
        end
      end
    end
  end

  // LANE AND CHANNEL FIELDS
  always_comb begin
    two_region_nxt = two_region_r;
    rd_vref_nxt    = rd_vref_r;
    wr_vref_nxt    = wr_vref_r;
    gate_nxt       = gate_r;
    rd_lat_nxt     = rd_lat_r;
    wck_nxt        = wck_r;
    ca_nxt         = ca_r;

    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      if (i_commit && i_commit_data.rank == rank_t'(rank)) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (i_commit_data.lane_mask[lane]) begin
            automatic int first_pin = lane * PINS_PER_LANE;
            case (target_e'(i_commit_data.target))
              TGT_RD: begin
                rd_vref_nxt[rank][lane] = i_commit_data.vref[lane];
                for (int slot = 0; slot < PINS_PER_LANE; slot++) begin
                  two_region_nxt[rank][first_pin+slot] = i_commit_data.two_region[first_pin+slot];
                end
              end
              TGT_WR:   wr_vref_nxt[rank][lane] = i_commit_data.vref[lane];
              TGT_GATE: gate_nxt[rank][lane] = i_commit_data.code[first_pin];
              TGT_LAT:  rd_lat_nxt[rank][lane] = i_commit_data.code[first_pin][RDLAT_W-1:0];
              TGT_WCK:  wck_nxt[rank][lane] = i_commit_data.code[first_pin];
              TGT_CA:   ;  // per channel, below
              default:  ;
            endcase
          end
        end

        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          automatic int first_lane = channel * LANES_PER_CHANNEL;
          if (target_e'(i_commit_data.target) == TGT_CA && (i_commit_data.lane_mask[first_lane]
              || i_commit_data.lane_mask[first_lane+1])) begin
            ca_nxt[rank][channel] = i_commit_data.code[first_lane*PINS_PER_LANE];
          end
        end
      end
    end
  end

  // OUTPUT SELECTION
  // The port registers load from the next live value, so a commit or a step
  // reaches the PHY in the cycle after it, together with the live flops.
  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int slot = 0; slot < PINS_PER_LANE; slot++) begin
          automatic int pin = lane * PINS_PER_LANE + slot;
          automatic int index = PER_BIT_DESKEW ? pin : lane;
          port_rd_code_nxt[rank][pin] = i_ovr_hit[lane][rank][TGT_RD] ?
              i_ovr_code[lane][slot] : code_nxt[rank][KIND_RD][index];
          port_wr_code_nxt[rank][pin] = i_ovr_hit[lane][rank][TGT_WR] ?
              i_ovr_code[lane][slot] : code_nxt[rank][KIND_WR][index];
        end

        port_rd_vref_nxt[rank][lane] = i_ovr_hit[lane][rank][TGT_RD] ?
            i_ovr_vref[lane] : rd_vref_nxt[rank][lane];
        port_gate_nxt[rank][lane] = i_ovr_hit[lane][rank][TGT_GATE] ?
            i_ovr_code[lane][0] : gate_nxt[rank][lane];
        port_rd_lat_nxt[rank][lane] = i_ovr_hit[lane][rank][TGT_LAT] ?
            i_ovr_code[lane][0][RDLAT_W-1:0] : rd_lat_nxt[rank][lane];
        port_wck_nxt[rank][lane] = i_ovr_hit[lane][rank][TGT_WCK] ?
            i_ovr_code[lane][0] : wck_nxt[rank][lane];
      end

      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        automatic int first_lane = channel * LANES_PER_CHANNEL;
        port_ca_nxt[rank][channel] = (i_ovr_hit[first_lane][rank][TGT_CA]
            || i_ovr_hit[first_lane+1][rank][TGT_CA]) ?
            i_ovr_code[first_lane][0] : ca_nxt[rank][channel];
      end
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_r         <= '0;
      left_r         <= '0;
      right_r        <= '0;
      two_region_r   <= '0;
      pend_up_r      <= '0;
      pend_down_r    <= '0;
      gate_r         <= '0;
      rd_lat_r       <= '0;
      wck_r          <= '0;
      ca_r           <= '0;
      remeasure_r    <= 1'b0;
      retrain_r      <= 1'b0;
      port_rd_code_r <= '0;
      port_wr_code_r <= '0;
      port_gate_r    <= '0;
      port_rd_lat_r  <= '0;
      port_wck_r     <= '0;
      port_ca_r      <= '0;
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          rd_vref_r[rank][lane]      <= VREF_RESET;
          wr_vref_r[rank][lane]      <= VREF_RESET;
          port_rd_vref_r[rank][lane] <= VREF_RESET;
        end
      end
    end else begin
      code_r         <= code_nxt;
      left_r         <= left_nxt;
      right_r        <= right_nxt;
      two_region_r   <= two_region_nxt;
      pend_up_r      <= pend_up_nxt;
      pend_down_r    <= pend_down_nxt;
      rd_vref_r      <= rd_vref_nxt;
      wr_vref_r      <= wr_vref_nxt;
      gate_r         <= gate_nxt;
      rd_lat_r       <= rd_lat_nxt;
      wck_r          <= wck_nxt;
      ca_r           <= ca_nxt;
      remeasure_r    <= remeasure_nxt;
      retrain_r      <= retrain_nxt;
      port_rd_code_r <= port_rd_code_nxt;
      port_wr_code_r <= port_wr_code_nxt;
      port_rd_vref_r <= port_rd_vref_nxt;
      port_gate_r    <= port_gate_nxt;
      port_rd_lat_r  <= port_rd_lat_nxt;
      port_wck_r     <= port_wck_nxt;
      port_ca_r      <= port_ca_nxt;
    end
  end

  // OUTPUTS
  assign o_trk_step      = trk_step;
  assign o_remeasure_req = remeasure_r;
  assign o_retrain_req   = retrain_r;
  assign o_rd_code       = port_rd_code_r;
  assign o_wr_code       = port_wr_code_r;
  assign o_rd_vref       = port_rd_vref_r;
  assign o_gate_code     = port_gate_r;
  assign o_rd_lat        = port_rd_lat_r;
  assign o_wck_code      = port_wck_r;
  assign o_ca_code       = port_ca_r;
  assign o_wr_vref       = wr_vref_r;

  always_comb begin
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          for (int slot = 0; slot < PINS_PER_LANE; slot++) begin
            automatic int pin = lane * PINS_PER_LANE + slot;
            o_live_code[rank][kind][pin] = code_r[rank][kind][PER_BIT_DESKEW?pin : lane];
          end
        end
      end
    end
  end

  assign o_live_left       = left_r;
  assign o_live_right      = right_r;
  assign o_live_two_region = two_region_r;
  assign o_live_rd_vref    = rd_vref_r;
  assign o_live_gate_code  = gate_r;
  assign o_live_rd_lat     = rd_lat_r;
  assign o_live_wck_code   = wck_r;
  assign o_live_ca_code    = ca_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every code moved by at most one and kept its pins' edges.
  function automatic logic steps_kept_edges(
      input code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_CODES-1:0] code_now,
      input code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_CODES-1:0] code_old,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] left_now,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] left_old,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] right_now,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] right_old);
    logic ok = 1'b1;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        for (int index = 0; index < NUM_CODES; index++) begin
          automatic
          int
          delta = int'(code_now[rank][kind][index]) - int'(code_old[rank][kind][index]);
          ok &= delta >= -1 && delta <= 1;
          for (int offset = 0; offset < PINS_PER_CODE; offset++) begin
            automatic int pin = index * PINS_PER_CODE + offset;
            ok &= int'(left_now[rank][kind][pin]) == int'(left_old[rank][kind][pin]) + delta;
            ok &= int'(right_now[rank][kind][pin]) == int'(right_old[rank][kind][pin]) - delta;
          end
        end
      end
    end
    return ok;
  endfunction

  // Every code that moved sits inside its guarded window.
  function automatic logic moved_inside_guard(
      input code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_CODES-1:0] code_now,
      input code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_CODES-1:0] code_old,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] left_now,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] right_now,
      input logic [5:0] guard);
    logic ok = 1'b1;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        for (int index = 0; index < NUM_CODES; index++) begin
          if (code_now[rank][kind][index] != code_old[rank][kind][index]) begin
            for (int offset = 0; offset < PINS_PER_CODE; offset++) begin
              automatic int pin = index * PINS_PER_CODE + offset;
              ok &= left_now[rank][kind][pin] >= SPAN_W'(guard);
              ok &= right_now[rank][kind][pin] >= SPAN_W'(guard);
            end
          end
        end
      end
    end
    return ok;
  endfunction

  code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_CODES-1:0] code_q;
  logic [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] left_q;
  logic [NUM_RANKS-1:0][NUM_KINDS-1:0][NUM_PINS-1:0][SPAN_W-1:0] right_q;
  logic [5:0] guard_q;
  logic step_cycle_q;
  logic clear_cycle_q;

  always_ff @(posedge i_clk) begin
    code_q        <= code_r;
    left_q        <= left_r;
    right_q       <= right_r;
    guard_q       <= i_guard;
    step_cycle_q  <= i_rst_n && i_window && !i_commit;
    clear_cycle_q <= i_rst_n && (i_window || i_discard) && !i_trk_valid;
  end

  thn_live_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit && !i_window |=> $stable(
      code_r
  ) && $stable(
      left_r
  ) && $stable(
      right_r
  ))
  else $error("thn_apply_store: live code changed outside a commit or a window");

  thn_fields_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_commit |=> $stable(
      rd_vref_r
  ) && $stable(
      wr_vref_r
  ) && $stable(
      gate_r
  ) && $stable(
      rd_lat_r
  ) && $stable(
      wck_r
  ) && $stable(
      ca_r
  ) && $stable(
      two_region_r
  ))
  else $error("thn_apply_store: lane field changed outside a commit");

  thn_window_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_cycle_q |-> steps_kept_edges(
      code_r, code_q, left_r, left_q, right_r, right_q
  ))
  else $error("thn_apply_store: a window moved a code by more than one or moved an edge");

  thn_window_guard :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_cycle_q |-> moved_inside_guard(
      code_r, code_q, left_r, right_r, guard_q
  ))
  else $error("thn_apply_store: a step left its guarded window");

  thn_window_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    clear_cycle_q |-> pend_up_r == '0 && pend_down_r == '0)
  else $error("thn_apply_store: a pending step survived its window");

  thn_pending_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_up_r & pend_down_r) == '0)
  else $error("thn_apply_store: a code is pending up and down");
`endif

endmodule
