// Live codes, windows and lane fields of one lane in every rank, with its code output registers.
module thn_apply_lane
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

    // Training commit to this lane, one strobe per rank
    input logic    [    NUM_RANKS-1:0] i_commit,
    input logic    [              2:0] i_commit_target,
    input logic                        i_commit_win_only,
    input code_t   [PINS_PER_LANE-1:0] i_commit_code,
    input margin_t [PINS_PER_LANE-1:0] i_commit_left,
    input margin_t [PINS_PER_LANE-1:0] i_commit_right,
    input vref_t                       i_commit_vref,
    input logic    [PINS_PER_LANE-1:0] i_commit_two_region,

    // Tracking steps of this lane's pins
    input logic [    NUM_RANKS-1:0] i_trk_hit,
    input logic                     i_trk_wr,
    input logic [PINS_PER_LANE-1:0] i_trk_up,
    input logic [PINS_PER_LANE-1:0] i_trk_down,

    // Update windows
    input  logic                                                       i_window_nxt,
    input  logic                                                       i_discard_nxt,
    output logic                                                       o_remeasure_req,
    input  logic [NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    i_rd_held,
    output logic                                                       o_retrain_req,
    output logic [NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] o_moved_up,
    output logic [NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] o_moved_down,

    // Row load from the set-point store, one strobe per rank
    input logic        [NUM_RANKS-1:0] i_load,
    input lane_state_t                 i_load_data,

    // Trial override
    input logic  [    NUM_RANKS-1:0][NUM_TARGETS-1:0] i_ovr_hit,
    input code_t [PINS_PER_LANE-1:0]                  i_ovr_code,
    input vref_t                                      i_ovr_vref,

    // Codes to the PHY
    output code_t  [NUM_RANKS-1:0][PINS_PER_LANE-1:0] o_rd_code,
    output code_t  [NUM_RANKS-1:0][PINS_PER_LANE-1:0] o_wr_code,
    output vref_t  [NUM_RANKS-1:0]                    o_rd_vref,
    output code_t  [NUM_RANKS-1:0]                    o_gate_code,
    output rdlat_t [NUM_RANKS-1:0]                    o_rd_lat,
    output code_t  [NUM_RANKS-1:0]                    o_wck_code,
    output vref_t  [NUM_RANKS-1:0]                    o_wr_vref,

    // Live state
    output code_t  [NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] o_live_code,
    output span_t  [NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] o_live_left,
    output span_t  [NUM_RANKS-1:0][    NUM_KINDS-1:0][PINS_PER_LANE-1:0] o_live_right,
    output span_t  [NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    o_live_rd_shift,
    output logic   [NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    o_live_two_region,
    output vref_t  [NUM_RANKS-1:0]                                       o_live_rd_vref,
    output code_t  [NUM_RANKS-1:0]                                       o_live_gate_code,
    output rdlat_t [NUM_RANKS-1:0]                                       o_live_rd_lat,
    output code_t  [NUM_RANKS-1:0]                                       o_live_wck_code,
    output logic   [NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    o_live_rd_pend_up,
    output logic   [NUM_RANKS-1:0][PINS_PER_LANE-1:0]                    o_live_rd_pend_down
);

  // SIZES
  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;
  localparam int CODES_PER_LANE = PER_BIT_DESKEW ? PINS_PER_LANE : 1;
  localparam int PINS_PER_CODE = PER_BIT_DESKEW ? 1 : PINS_PER_LANE;
  localparam vref_t VREF_RESET = 7'd64;

  // UPDATE CONTROLS
  // The window and discard decisions are registered once per rank and kind
  // in every lane, so no single net drives the step select of every code.
  localparam int NUM_COPIES = NUM_RANKS * NUM_KINDS;

  logic [NUM_COPIES-1:0] window_r;
  logic [NUM_COPIES-1:0] discard_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_r  <= '0;
      discard_r <= '0;
    end else begin
      window_r  <= {NUM_COPIES{i_window_nxt}};
      discard_r <= {NUM_COPIES{i_discard_nxt}};
    end
  end

  // COMMIT DECODE
  logic [NUM_RANKS-1:0][NUM_KINDS-1:0] commit_full;
  logic [NUM_RANKS-1:0][NUM_KINDS-1:0] commit_win;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_decode_rank
    for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_decode_kind
      localparam target_e TARGET = kind == KIND_WR ? TGT_WR : TGT_RD;
      assign commit_full[rank][kind] = i_commit[rank] && target_e'(i_commit_target) == TARGET
          && !i_commit_win_only;
      assign commit_win[rank][kind] = i_commit[rank] && target_e'(i_commit_target) == TARGET
          && i_commit_win_only;
    end
  end

  // CODES AND WINDOWS
  code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] code;
  code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] code_nxt;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] dropped;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] pend_up;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] pend_down;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] moved_up;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] moved_down;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_rank
    for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_kind
      for (genvar slot = 0; slot < CODES_PER_LANE; slot++) begin : g_code
        localparam int COPY = rank * NUM_KINDS + kind;

        code_t                     load_code;
        span_t [PINS_PER_CODE-1:0] load_left;
        span_t [PINS_PER_CODE-1:0] load_right;
        span_t [PINS_PER_CODE-1:0] commit_left;
        span_t [PINS_PER_CODE-1:0] commit_right;
        span_t                     shift;

        if (kind == KIND_RD) begin : g_rd_shift
          for (genvar offset = 0; offset < PINS_PER_CODE; offset++) begin : g_pin
            assign o_live_rd_shift[rank][slot+offset] = shift;
          end
        end else begin : g_wr_shift
          logic unused_shift;
          assign unused_shift = ^shift;
        end

        if (kind == KIND_RD) begin : g_rd_source
          assign load_code = i_load_data.code.rd_code[slot];
          for (genvar offset = 0; offset < PINS_PER_CODE; offset++) begin : g_pin
            assign load_left[offset]  = SPAN_W'(i_load_data.win.rd_left[slot+offset]);
            assign load_right[offset] = SPAN_W'(i_load_data.win.rd_right[slot+offset]);
          end
        end else begin : g_wr_source
          assign load_code = i_load_data.code.wr_code[slot];
          for (genvar offset = 0; offset < PINS_PER_CODE; offset++) begin : g_pin
            assign load_left[offset]  = SPAN_W'(i_load_data.win.wr_left[slot+offset]);
            assign load_right[offset] = SPAN_W'(i_load_data.win.wr_right[slot+offset]);
          end
        end

        for (genvar offset = 0; offset < PINS_PER_CODE; offset++) begin : g_commit_pin
          assign commit_left[offset]  = SPAN_W'(i_commit_left[slot+offset]);
          assign commit_right[offset] = SPAN_W'(i_commit_right[slot+offset]);
        end

        thn_apply_code #(
            .PINS_PER_CODE(PINS_PER_CODE),
            .TRACK_SHIFT  (kind == KIND_RD)
        ) u_code (
            .i_clk         (i_clk),
            .i_rst_n       (i_rst_n),
            .i_live_rst_n  (i_live_rst_n),
            .i_guard       (i_guard),
            .i_window      (window_r[COPY]),
            .i_discard     (discard_r[COPY]),
            .i_load        (i_load[rank]),
            .i_commit      (commit_full[rank][kind]),
            .i_commit_win  (commit_win[rank][kind]),
            .i_load_code   (load_code),
            .i_load_left   (load_left),
            .i_load_right  (load_right),
            .i_commit_code (i_commit_code[slot]),
            .i_commit_left (commit_left),
            .i_commit_right(commit_right),
            .i_trk_hit     (i_trk_hit[rank] && i_trk_wr == kind[0]),
            .i_trk_up      (i_trk_up[slot]),
            .i_trk_down    (i_trk_down[slot]),
            .o_code        (code[rank][kind][slot]),
            .o_code_nxt    (code_nxt[rank][kind][slot]),
            .o_left        (o_live_left[rank][kind][slot+:PINS_PER_CODE]),
            .o_right       (o_live_right[rank][kind][slot+:PINS_PER_CODE]),
            .o_shift       (shift),
            .o_pend_up     (pend_up[rank][kind][slot]),
            .o_pend_down   (pend_down[rank][kind][slot]),
            .o_dropped     (dropped[rank][kind][slot]),
            .o_moved_up    (moved_up[rank][kind][slot]),
            .o_moved_down  (moved_down[rank][kind][slot])
        );
      end
    end
  end

  // A lane code takes its step and commit value from the lane's first pin.
  if (!PER_BIT_DESKEW) begin : g_lane_code
    logic unused_pins;
    assign unused_pins = ^{
        i_trk_up[PINS_PER_LANE-1:1],
        i_trk_down[PINS_PER_LANE-1:1],
        i_commit_code[PINS_PER_LANE-1:1]
    };
  end

  // DROPPED STEPS
  // Registered here, so the store only ORs flops across the lanes. A held
  // read code asks for no re-measure.
  logic                                     remeasure_r;
  logic                                     retrain_r;
  logic [NUM_RANKS-1:0]                     rd_dropped;
  logic [NUM_RANKS-1:0]                     wr_dropped;
  logic [NUM_RANKS-1:0][CODES_PER_LANE-1:0] rd_held;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_dropped
    for (genvar slot = 0; slot < CODES_PER_LANE; slot++) begin : g_held
      assign rd_held[rank][slot] = i_rd_held[rank][slot*PINS_PER_CODE];
    end
    assign rd_dropped[rank] = |(dropped[rank][KIND_RD] & ~rd_held[rank]);
    assign wr_dropped[rank] = |dropped[rank][KIND_WR];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      remeasure_r <= 1'b0;
      retrain_r   <= 1'b0;
    end else begin
      remeasure_r <= |rd_dropped;
      retrain_r   <= |wr_dropped;
    end
  end

  assign o_remeasure_req = remeasure_r;
  assign o_retrain_req   = retrain_r;

  // APPLIED STEPS
  // Without per-bit deskew the lane's code moves all nine of its pins.
  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_applied_rank
    for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_applied_kind
      for (genvar pin = 0; pin < PINS_PER_LANE; pin++) begin : g_applied_pin
        localparam int INDEX = PER_BIT_DESKEW ? pin : 0;
        assign o_moved_up[rank][kind][pin]   = moved_up[rank][kind][INDEX];
        assign o_moved_down[rank][kind][pin] = moved_down[rank][kind][INDEX];
      end
    end
  end

  // LANE FIELDS
  vref_t  [NUM_RANKS-1:0]                    rd_vref_r;
  vref_t  [NUM_RANKS-1:0]                    rd_vref_nxt;
  vref_t  [NUM_RANKS-1:0]                    wr_vref_r;
  vref_t  [NUM_RANKS-1:0]                    wr_vref_nxt;
  code_t  [NUM_RANKS-1:0]                    gate_r;
  code_t  [NUM_RANKS-1:0]                    gate_nxt;
  rdlat_t [NUM_RANKS-1:0]                    rd_lat_r;
  rdlat_t [NUM_RANKS-1:0]                    rd_lat_nxt;
  code_t  [NUM_RANKS-1:0]                    wck_r;
  code_t  [NUM_RANKS-1:0]                    wck_nxt;
  logic   [NUM_RANKS-1:0][PINS_PER_LANE-1:0] two_region_r;
  logic   [NUM_RANKS-1:0][PINS_PER_LANE-1:0] two_region_nxt;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_field_rank
    logic commit_rd;
    logic commit_wr;
    logic commit_gate;
    logic commit_lat;
    logic commit_wck;

    assign commit_rd   = commit_full[rank][KIND_RD];
    assign commit_wr   = commit_full[rank][KIND_WR];
    assign commit_gate = i_commit[rank] && target_e'(i_commit_target) == TGT_GATE;
    assign commit_lat  = i_commit[rank] && target_e'(i_commit_target) == TGT_LAT;
    assign commit_wck  = i_commit[rank] && target_e'(i_commit_target) == TGT_WCK;

    always_comb begin
      if (i_load[rank]) begin
        rd_vref_nxt[rank]    = i_load_data.code.rd_vref;
        two_region_nxt[rank] = i_load_data.code.two_region;
      end else if (commit_rd) begin
        rd_vref_nxt[rank]    = i_commit_vref;
        two_region_nxt[rank] = i_commit_two_region;
      end else begin
        rd_vref_nxt[rank]    = rd_vref_r[rank];
        two_region_nxt[rank] = two_region_r[rank];
      end
    end

    always_comb begin
      if (i_load[rank]) begin
        wr_vref_nxt[rank] = i_load_data.code.wr_vref;
      end else if (commit_wr) begin
        wr_vref_nxt[rank] = i_commit_vref;
      end else begin
        wr_vref_nxt[rank] = wr_vref_r[rank];
      end
    end

    always_comb begin
      if (i_load[rank]) begin
        gate_nxt[rank] = i_load_data.code.gate_code;
      end else if (commit_gate) begin
        gate_nxt[rank] = i_commit_code[0];
      end else begin
        gate_nxt[rank] = gate_r[rank];
      end
    end

    always_comb begin
      if (i_load[rank]) begin
        rd_lat_nxt[rank] = i_load_data.code.rd_lat;
      end else if (commit_lat) begin
        rd_lat_nxt[rank] = i_commit_code[0][RDLAT_W-1:0];
      end else begin
        rd_lat_nxt[rank] = rd_lat_r[rank];
      end
    end

    always_comb begin
      if (i_load[rank]) begin
        wck_nxt[rank] = i_load_data.code.wck_code;
      end else if (commit_wck) begin
        wck_nxt[rank] = i_commit_code[0];
      end else begin
        wck_nxt[rank] = wck_r[rank];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_live_rst_n) begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        rd_vref_r[rank] <= VREF_RESET;
        wr_vref_r[rank] <= VREF_RESET;
      end
      gate_r       <= '0;
      rd_lat_r     <= '0;
      wck_r        <= '0;
      two_region_r <= '0;
    end else if (i_rst_n) begin
      rd_vref_r    <= rd_vref_nxt;
      wr_vref_r    <= wr_vref_nxt;
      gate_r       <= gate_nxt;
      rd_lat_r     <= rd_lat_nxt;
      wck_r        <= wck_nxt;
      two_region_r <= two_region_nxt;
    end
  end

  // PORT REGISTERS
  // They load from the next live value, so a commit or a step reaches the
  // PHY in the cycle after it, together with the live flops. Like those,
  // they hold through a core reset, and the trial codes of a cut step give
  // way to the live codes in the first cycle out of reset.
  code_t  [NUM_RANKS-1:0][PINS_PER_LANE-1:0] port_rd_code_r;
  code_t  [NUM_RANKS-1:0][PINS_PER_LANE-1:0] port_rd_code_nxt;
  code_t  [NUM_RANKS-1:0][PINS_PER_LANE-1:0] port_wr_code_r;
  code_t  [NUM_RANKS-1:0][PINS_PER_LANE-1:0] port_wr_code_nxt;
  vref_t  [NUM_RANKS-1:0]                    port_rd_vref_r;
  vref_t  [NUM_RANKS-1:0]                    port_rd_vref_nxt;
  code_t  [NUM_RANKS-1:0]                    port_gate_r;
  code_t  [NUM_RANKS-1:0]                    port_gate_nxt;
  rdlat_t [NUM_RANKS-1:0]                    port_rd_lat_r;
  rdlat_t [NUM_RANKS-1:0]                    port_rd_lat_nxt;
  code_t  [NUM_RANKS-1:0]                    port_wck_r;
  code_t  [NUM_RANKS-1:0]                    port_wck_nxt;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_port_rank
    for (genvar pin = 0; pin < PINS_PER_LANE; pin++) begin : g_port_pin
      localparam int INDEX = PER_BIT_DESKEW ? pin : 0;

      assign port_rd_code_nxt[rank][pin] = i_ovr_hit[rank][TGT_RD] ?
          i_ovr_code[pin] : code_nxt[rank][KIND_RD][INDEX];
      assign port_wr_code_nxt[rank][pin] = i_ovr_hit[rank][TGT_WR] ?
          i_ovr_code[pin] : code_nxt[rank][KIND_WR][INDEX];
      assign o_live_code[rank][KIND_RD][pin] = code[rank][KIND_RD][INDEX];
      assign o_live_code[rank][KIND_WR][pin] = code[rank][KIND_WR][INDEX];
      assign o_live_rd_pend_up[rank][pin] = pend_up[rank][KIND_RD][INDEX];
      assign o_live_rd_pend_down[rank][pin] = pend_down[rank][KIND_RD][INDEX];
    end

    assign port_rd_vref_nxt[rank] = i_ovr_hit[rank][TGT_RD] ? i_ovr_vref : rd_vref_nxt[rank];
    assign port_gate_nxt[rank] = i_ovr_hit[rank][TGT_GATE] ? i_ovr_code[0] : gate_nxt[rank];
    assign port_rd_lat_nxt[rank] = i_ovr_hit[rank][TGT_LAT] ?
        i_ovr_code[0][RDLAT_W-1:0] : rd_lat_nxt[rank];
    assign port_wck_nxt[rank] = i_ovr_hit[rank][TGT_WCK] ? i_ovr_code[0] : wck_nxt[rank];
  end

  always_ff @(posedge i_clk) begin
    if (!i_live_rst_n) begin
      port_rd_code_r <= '0;
      port_wr_code_r <= '0;
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        port_rd_vref_r[rank] <= VREF_RESET;
      end
      port_gate_r   <= '0;
      port_rd_lat_r <= '0;
      port_wck_r    <= '0;
    end else if (i_rst_n) begin
      port_rd_code_r <= port_rd_code_nxt;
      port_wr_code_r <= port_wr_code_nxt;
      port_rd_vref_r <= port_rd_vref_nxt;
      port_gate_r    <= port_gate_nxt;
      port_rd_lat_r  <= port_rd_lat_nxt;
      port_wck_r     <= port_wck_nxt;
    end
  end

  // OUTPUTS
  assign o_rd_code         = port_rd_code_r;
  assign o_wr_code         = port_wr_code_r;
  assign o_rd_vref         = port_rd_vref_r;
  assign o_gate_code       = port_gate_r;
  assign o_rd_lat          = port_rd_lat_r;
  assign o_wck_code        = port_wck_r;
  assign o_wr_vref         = wr_vref_r;
  assign o_live_two_region = two_region_r;
  assign o_live_rd_vref    = rd_vref_r;
  assign o_live_gate_code  = gate_r;
  assign o_live_rd_lat     = rd_lat_r;
  assign o_live_wck_code   = wck_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // RULES OF EVERY CODE
  // A code changes only in a load, a commit or a window. A window moves it
  // by at most one, keeps both edges of each of its pins, stays inside the
  // guard band and clears its pending step. The per-code check runs as a
  // function only after a cycle with an update, because checking all codes
  // in every cycle costs a quarter of the top simulation time.
  code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] code_q;
  span_t [NUM_RANKS-1:0][NUM_KINDS-1:0][ PINS_PER_LANE-1:0] left_q;
  span_t [NUM_RANKS-1:0][NUM_KINDS-1:0][ PINS_PER_LANE-1:0] right_q;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0]                     touched_q;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0]                     commit_win_q;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] trk_set_q;
  logic  [          5:0]                                    guard_q;
  logic                                                     window_q;
  logic                                                     discard_q;
  logic                                                     update_q;
  logic                                                     history_q;
  logic  [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] trk_set;

  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_trk_rank
    for (genvar kind = 0; kind < NUM_KINDS; kind++) begin : g_trk_kind
      for (genvar slot = 0; slot < CODES_PER_LANE; slot++) begin : g_trk_code
        assign trk_set[rank][kind][slot] = i_trk_hit[rank] && i_trk_wr == kind[0]
            && (i_trk_up[slot] || i_trk_down[slot]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    code_q       <= code;
    left_q       <= o_live_left;
    right_q      <= o_live_right;
    commit_win_q <= commit_win;
    trk_set_q    <= trk_set;
    guard_q      <= i_guard;
    window_q     <= window_r[0];
    discard_q    <= discard_r[0];
    update_q     <= window_r[0] || discard_r[0] || |i_commit || |i_load;
    history_q    <= i_rst_n;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        touched_q[rank][kind] <= commit_full[rank][kind] || commit_win[rank][kind] || i_load[rank];
      end
    end
  end

  function automatic logic codes_kept_rules(
      input code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] code_now,
      input code_t [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] code_old,
      input span_t [NUM_RANKS-1:0][NUM_KINDS-1:0][PINS_PER_LANE-1:0] left, left_old,
      input span_t [NUM_RANKS-1:0][NUM_KINDS-1:0][PINS_PER_LANE-1:0] right, right_old,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] pending,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0] touched_kind,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0] win_kind,
      input logic [NUM_RANKS-1:0][NUM_KINDS-1:0][CODES_PER_LANE-1:0] trk_code,
      input logic [5:0] guard, input logic window, input logic discard);
    logic ok = 1'b1;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        for (int slot = 0; slot < CODES_PER_LANE; slot++) begin
          int now = int'(code_now[rank][kind][slot]);
          int old = int'(code_old[rank][kind][slot]);
          logic touched = touched_kind[rank][kind];
          logic step_cycle = window && !touched;
          logic clear = (window || discard) && !win_kind[rank][kind] && !trk_code[rank][kind][slot];
          if (!touched && !window && now != old) ok = 1'b0;
          if (step_cycle && (now - old > 1 || old - now > 1)) ok = 1'b0;
          if (clear && pending[rank][kind][slot]) ok = 1'b0;
          for (int pin = slot; pin < slot + PINS_PER_CODE; pin++) begin
            int left_now = int'(left[rank][kind][pin]);
            int right_now = int'(right[rank][kind][pin]);
            int left_was = int'(left_old[rank][kind][pin]);
            int right_was = int'(right_old[rank][kind][pin]);
            if (!touched && !window && (left_now != left_was || right_now != right_was)) ok = 1'b0;
            if (step_cycle && (now - left_now != old - left_was
                || now + right_now != old + right_was)) begin
              ok = 1'b0;
            end
            if (step_cycle && ((now > old && right_now < int'(guard))
                || (now < old && left_now < int'(guard)))) begin
              ok = 1'b0;
            end
          end
        end
      end
    end
    return ok;
  endfunction

  thn_lane_pending_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_up & pend_down) == '0)
  else $error("thn_apply_lane: a code is pending up and down");

  thn_lane_code_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    history_q && !update_q |-> code == code_q && o_live_left == left_q && o_live_right == right_q)
  else $error("thn_apply_lane: a code or window changed outside a load, a commit or a window");

  thn_lane_code_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    history_q && update_q |-> codes_kept_rules(
      code,
      code_q,
      o_live_left,
      left_q,
      o_live_right,
      right_q,
      pend_up | pend_down,
      touched_q,
      commit_win_q,
      trk_set_q,
      guard_q,
      window_q,
      discard_q
  ))
  else
    $error(
        "thn_apply_lane: a code changed outside an update, moved by more than one, moved an edge, left its guard band, or kept a pending step"
    );

  logic [$bits({rd_vref_r, wr_vref_r, gate_r, rd_lat_r, wck_r, two_region_r})-1:0] lane_fields;
  assign lane_fields = {rd_vref_r, wr_vref_r, gate_r, rd_lat_r, wck_r, two_region_r};

  thn_lane_fields_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit == '0 && i_load == '0 |=> $stable(
      lane_fields
  ))
  else $error("thn_apply_lane: lane field changed outside a commit or a row load");

  thn_lane_kept_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n) !i_rst_n |=> $stable(
      port_rd_code_r
  ) && $stable(
      port_wr_code_r
  ) && $stable(
      port_rd_vref_r
  ) && $stable(
      port_gate_r
  ) && $stable(
      port_rd_lat_r
  ) && $stable(
      port_wck_r
  ) && $stable(
      code
  ) && $stable(
      lane_fields
  ))
  else $error("thn_apply_lane: a code or its port changed in a core reset");

  thn_lane_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (window_r == '0 || &window_r) && (discard_r == '0 || &discard_r))
  else $error("thn_apply_lane: copies of the window or discard decision disagree");
`endif

endmodule
