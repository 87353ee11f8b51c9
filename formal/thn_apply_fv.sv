// Formal harness of thn_apply at one rank, with tracking and commits on the first pins of lane 0.
module thn_apply_fv
  import thn_pkg::*;
#(
    parameter int MOVING_PINS = 2
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_commit,
    input logic       [            2:0]      i_commit_target,
    input lane_mask_t                        i_commit_lanes,
    input code_t      [MOVING_PINS-1:0]      i_commit_code,
    input margin_t    [MOVING_PINS-1:0]      i_commit_left,
    input margin_t    [MOVING_PINS-1:0]      i_commit_right,
    input logic                              i_bus_held,
    input logic                              i_seq_busy,
    input logic                              i_lp_active,
    input logic                              i_hold,
    input logic                              i_trk_valid,
    input logic                              i_trk_wr,
    input logic       [MOVING_PINS-1:0]      i_trk_up,
    input logic       [MOVING_PINS-1:0]      i_trk_down,
    input logic                              i_phyupd_ack,
    input logic                              i_ctrlupd_req,
    input fsp_t                              i_ctrlupd_fsp,
    input logic                              i_swap_done,
    input logic       [    NUM_FSP-1:0]      i_fsp_valid,
    input logic       [            5:0]      i_guard,
    input logic       [            1:0]      i_upd_age,
    input logic       [            1:0]      i_upd_type,
    input logic       [            3:0][7:0] i_upd_bound
);

  localparam int NUM_KINDS = 2;
  localparam int EDGE_W = 12;
  localparam int MAX_HOLD = 4;

  // POWER-ON RESET IN THE FIRST CYCLE, HISTORY VALID FROM THE THIRD
  // A core reset alone is free in every later cycle. It resets the
  // handshakes and holds the live state.
  logic init = 1'b1;
  logic armed = 1'b0;
  logic rst_n;
  always_ff @(posedge i_clk) begin
    init  <= 1'b0;
    armed <= !init;
  end

  assign rst_n = i_rst_n && !init;

  // DUT
  logic                                 bus_owned;
  cfg_t                                 cfg;
  override_t                            override;
  commit_t                              commit_data;
  pin_mask_t                            trk_up;
  pin_mask_t                            trk_down;
  logic                                 phyupd_req;
  logic         [1:0]                   phyupd_type;
  logic                                 ctrlupd_ack;
  logic                                 switch_abort;
  fsp_t                                 live_fsp;
  logic                                 swap_req;
  fsp_t                                 swap_fsp;
  trk_applied_t                         trk_applied;
  code_t        [0:0][    NUM_PINS-1:0] live_rd_code;
  span_t        [0:0][    NUM_PINS-1:0] live_rd_left;
  span_t        [0:0][    NUM_PINS-1:0] live_rd_right;
  vref_t        [0:0][   NUM_LANES-1:0] live_rd_vref;
  logic         [0:0][    NUM_PINS-1:0] live_rd_pend_up;
  logic         [0:0][    NUM_PINS-1:0] live_rd_pend_down;
  lane_state_t                          row;
  logic                                 upd_busy;
  logic                                 remeasure_req;
  logic                                 retrain_req;
  code_t        [0:0][    NUM_PINS-1:0] rd_code;
  code_t        [0:0][    NUM_PINS-1:0] wr_code;
  vref_t        [0:0][   NUM_LANES-1:0] rd_vref;
  code_t        [0:0][   NUM_LANES-1:0] gate_code;
  rdlat_t       [0:0][   NUM_LANES-1:0] rd_lat;
  code_t        [0:0][   NUM_LANES-1:0] wck_code;
  code_t        [0:0][NUM_CHANNELS-1:0] ca_code;
  vref_t        [0:0][   NUM_LANES-1:0] wr_vref;
  res_t                                 res;
  logic                                 cfg_error;

  always_comb begin
    cfg                   = '0;
    cfg.guard             = i_guard;
    cfg.upd_age           = 16'(i_upd_age);
    cfg.upd_type          = i_upd_type;
    cfg.upd_bound         = i_upd_bound;

    override              = '0;

    commit_data           = '0;
    commit_data.target    = i_commit_target;
    commit_data.lane_mask = i_commit_lanes;
    for (int pin = 0; pin < MOVING_PINS; pin++) begin
      commit_data.code[pin]      = i_commit_code[pin];
      commit_data.win_left[pin]  = i_commit_left[pin];
      commit_data.win_right[pin] = i_commit_right[pin];
    end

    trk_up   = '0;
    trk_down = '0;
    for (int pin = 0; pin < MOVING_PINS; pin++) begin
      trk_up[pin]   = i_trk_up[pin];
      trk_down[pin] = i_trk_down[pin];
    end
  end

  thn_apply #(
      .NUM_RANKS     (1),
      .PER_BIT_DESKEW(1'b1)
  ) u_apply (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_live_rst_n   (!init),
      .i_cfg          (cfg),
      .i_override     (override),
      .i_commit       (i_commit),
      .i_commit_data  (commit_data),
      .i_bus_held     (i_bus_held),
      .i_seq_busy     (i_seq_busy),
      .i_lp_active    (i_lp_active),
      .i_hold         (i_hold),
      .i_trk_valid    (i_trk_valid),
      .i_trk_rank     ('0),
      .i_trk_wr       (i_trk_wr),
      .i_trk_up       (trk_up),
      .i_trk_down     (trk_down),
      .o_remeasure_req(remeasure_req),
      .o_retrain_req  (retrain_req),
      .o_trk_applied  (trk_applied),
      .i_rd_held      ('0),
      .o_live_rd_code (live_rd_code),
      .o_live_rd_left (live_rd_left),
      .o_live_rd_right(live_rd_right),
      .o_live_rd_vref (live_rd_vref),
      .o_live_rd_pend_up  (live_rd_pend_up),
      .o_live_rd_pend_down(live_rd_pend_down),
      .o_phyupd_req   (phyupd_req),
      .o_phyupd_type  (phyupd_type),
      .i_phyupd_ack   (i_phyupd_ack),
      .i_ctrlupd_req  (i_ctrlupd_req),
      .i_ctrlupd_fsp  (i_ctrlupd_fsp),
      .o_ctrlupd_ack  (ctrlupd_ack),
      .o_switch_abort (switch_abort),
      .o_upd_busy     (upd_busy),
      .i_live_fsp     (live_fsp),
      .i_fsp_valid    (i_fsp_valid),
      .o_swap_req     (swap_req),
      .o_swap_fsp     (swap_fsp),
      .i_swap_done    (i_swap_done),
      .i_row_sel      ('0),
      .o_row          (row),
      .i_row_load     (1'b0),
      .i_row_load_sel ('0),
      .i_row_load_data('0),
      .o_rd_code      (rd_code),
      .o_wr_code      (wr_code),
      .o_rd_vref      (rd_vref),
      .o_gate_code    (gate_code),
      .o_rd_lat       (rd_lat),
      .o_wck_code     (wck_code),
      .o_ca_code      (ca_code),
      .o_wr_vref      (wr_vref),
      .i_res_sel      ('0),
      .o_res          (res),
      .o_cfg_error    (cfg_error)
  );

  // SET-POINT STORE
  // The live set point follows a finished swap. Rows are never loaded, so a
  // switch keeps the codes.
  always_ff @(posedge i_clk) begin
    if (init) live_fsp <= '0;
    else if (swap_req && i_swap_done) live_fsp <= swap_fsp;
  end

  // HISTORY
  logic phyupd_req_q;
  logic phyupd_ack_q;
  logic hold_q;
  logic grant_q;
  logic switch_ack_q;  // acknowledge of a switch, up to its drop
  logic window_any_q;
  logic [1:0] done_age;
  logic ctrlupd_ack_q;
  logic ctrlupd_req_q;
  fsp_t ctrlupd_fsp_q;
  logic ctrl_open_q;  // request up, acknowledge not yet dropped
  logic seq_busy_q;
  logic bus_held_q;
  logic lp_active_q;
  logic [5:0] guard_q;
  code_t [NUM_KINDS-1:0][NUM_PINS-1:0] code_q;
  logic event_q;
  logic commit_q;
  logic window_q;
  logic rst_q;
  vref_t [NUM_LANES-1:0] rd_vref_q;
  vref_t [NUM_LANES-1:0] wr_vref_q;
  code_t [NUM_LANES-1:0] gate_q;
  rdlat_t [NUM_LANES-1:0] rd_lat_q;
  code_t [NUM_LANES-1:0] wck_q;
  code_t [NUM_CHANNELS-1:0] ca_q;
  span_t [NUM_KINDS-1:0][NUM_PINS-1:0] left_q;
  span_t [NUM_KINDS-1:0][NUM_PINS-1:0] right_q;
  logic [2:0] grant_age;
  logic [2:0] ack_age;
  logic signed [NUM_KINDS-1:0][MOVING_PINS-1:0][EDGE_W-1:0] left_edge;
  logic signed [NUM_KINDS-1:0][MOVING_PINS-1:0][EDGE_W-1:0] right_edge;
  logic [NUM_KINDS-1:0][MOVING_PINS-1:0] pend_up;  // shadow of the pending steps
  logic [NUM_KINDS-1:0][MOVING_PINS-1:0] pend_down;
  logic pending_q;

  logic commit_event;
  logic grant_event;
  logic ack_event;

  // The design takes commits once the bus has been held for a cycle, and
  // none in a core reset
  assign bus_owned    = i_bus_held && bus_held_q;
  assign commit_event = i_commit && bus_owned && rst_n;
  assign grant_event  = phyupd_req && i_phyupd_ack && !(phyupd_req_q && phyupd_ack_q);
  assign ack_event    = ctrlupd_ack && !ctrlupd_ack_q;

  // The grant is registered, so its window opens one cycle later

  always_ff @(posedge i_clk) begin
    phyupd_req_q  <= phyupd_req;
    phyupd_ack_q  <= i_phyupd_ack;
    hold_q        <= i_hold;
    grant_q       <= grant_event && rst_n;
    ctrlupd_ack_q <= ctrlupd_ack;
    ctrlupd_req_q <= i_ctrlupd_req;
    ctrlupd_fsp_q <= i_ctrlupd_fsp;
    seq_busy_q    <= i_seq_busy;
    bus_held_q    <= i_bus_held;
    lp_active_q   <= i_lp_active;
    guard_q       <= i_guard;
    code_q[0]     <= rd_code[0];
    code_q[1]     <= wr_code[0];
    event_q       <= commit_event || grant_q || ack_event;
    commit_q      <= commit_event;
    window_q      <= (grant_q || (ack_event && !swap_req)) && !commit_event && rst_n;
    window_any_q  <= (grant_q || (ack_event && !swap_req)) && rst_n;
    rst_q         <= rst_n;
    rd_vref_q     <= rd_vref[0];
    wr_vref_q     <= wr_vref[0];
    gate_q        <= gate_code[0];
    rd_lat_q      <= rd_lat[0];
    wck_q         <= wck_code[0];
    ca_q          <= ca_code[0];
    left_q        <= u_apply.live_left[0];
    right_q       <= u_apply.live_right[0];

    if (init || !ctrlupd_ack) switch_ack_q <= 1'b0;
    else if (ack_event) switch_ack_q <= swap_req;

    if (init || !rst_n) done_age <= '0;
    else if (swap_req && i_swap_done) done_age <= 2'd1;
    else if (done_age != '0) done_age <= done_age + 1'b1;

    if (init || (ctrlupd_ack_q && !ctrlupd_ack)) ctrl_open_q <= 1'b0;
    else if (i_ctrlupd_req) ctrl_open_q <= 1'b1;

    if (init || !rst_n || !phyupd_req) grant_age <= '0;
    else if (grant_event || grant_age != '0) grant_age <= grant_age + 1'b1;

    if (init || !rst_n || !ctrlupd_ack || swap_req) ack_age <= '0;
    else ack_age <= ack_age + 1'b1;
  end

  // Shadow of the absolute window edges of the moving pins
  always_ff @(posedge i_clk) begin
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      for (int pin = 0; pin < MOVING_PINS; pin++) begin
        if (init) begin
          left_edge[kind][pin]  <= '0;
          right_edge[kind][pin] <= '0;
        end else if (commit_event && i_commit_lanes[0]
                     && i_commit_target == (kind == 0 ? TGT_RD : TGT_WR)) begin
          left_edge[kind][pin]  <= EDGE_W'(i_commit_code[pin]) - EDGE_W'(i_commit_left[pin]);
          right_edge[kind][pin] <= EDGE_W'(i_commit_code[pin]) + EDGE_W'(i_commit_right[pin]);
        end
      end
    end
  end

  // Shadow of the pending steps of the moving pins, by the rules of Pending
  // steps. The window and the discard are the cycle after the grant and the
  // first acknowledge cycle.
  logic window_now;
  logic discard_now;
  logic [NUM_KINDS-1:0][MOVING_PINS-1:0] step_up;
  logic [NUM_KINDS-1:0][MOVING_PINS-1:0] step_down;
  logic [NUM_KINDS-1:0] commit_kind;

  assign window_now  = grant_q || (ack_event && !swap_req);
  assign discard_now = ack_event && swap_req;

  always_comb begin
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      commit_kind[kind] = commit_event && i_commit_lanes[0]
          && i_commit_target == (kind == 0 ? TGT_RD : TGT_WR);
      for (int pin = 0; pin < MOVING_PINS; pin++) begin
        step_up[kind][pin]   = i_trk_valid && i_trk_wr == kind[0] && i_trk_up[pin];
        step_down[kind][pin] = i_trk_valid && i_trk_wr == kind[0] && i_trk_down[pin];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pending_q <= !init && (pend_up != '0 || pend_down != '0);
    for (int kind = 0; kind < NUM_KINDS; kind++) begin
      for (int pin = 0; pin < MOVING_PINS; pin++) begin
        if (!rst_n || discard_now || commit_kind[kind]) begin
          pend_up[kind][pin]   <= 1'b0;
          pend_down[kind][pin] <= 1'b0;
        end else if (!window_now && ((step_up[kind][pin] && pend_down[kind][pin])
                     || (step_down[kind][pin] && pend_up[kind][pin]))) begin
          pend_up[kind][pin]   <= 1'b0;
          pend_down[kind][pin] <= 1'b0;
        end else if (step_up[kind][pin] || step_down[kind][pin]) begin
          pend_up[kind][pin]   <= step_up[kind][pin] && !step_down[kind][pin];
          pend_down[kind][pin] <= step_down[kind][pin] && !step_up[kind][pin];
        end else if (window_now) begin
          pend_up[kind][pin]   <= 1'b0;
          pend_down[kind][pin] <= 1'b0;
        end
      end
    end
  end

  // ENVIRONMENT
  always_comb begin
    if (!init) begin
      // DFI PHY update: acknowledge only under a request, held while it stays up,
      // and never raised while the controller's own update request is up
      assume (!i_phyupd_ack || phyupd_ack_q || phyupd_req);
      assume (!(phyupd_ack_q && phyupd_req_q) || i_phyupd_ack);
      assume (!(i_phyupd_ack && !phyupd_ack_q) || !i_ctrlupd_req);

      // DFI controller update: held with a stable set point until the acknowledge dropped
      assume (!ctrl_open_q || i_ctrlupd_req);
      assume (!(ctrlupd_req_q && i_ctrlupd_req) || i_ctrlupd_fsp == ctrlupd_fsp_q);

      // Commits only while the bus is held, and a fixed guard band
      assume (!i_commit || bus_owned);
      assume (i_guard == guard_q);

      // The store answers only a swap request
      assume (!i_swap_done || swap_req);
    end
  end

  // PROPERTIES
  always @(posedge i_clk) begin
    if (armed) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        // a: codes change only after a commit, a grant or an acknowledge
        assert (event_q || (rd_code[0][pin] == code_q[0][pin] && wr_code[0][pin] == code_q[1][pin]));

        // b, c: a window moves a code by at most one, in its first cycle
        assert (!window_q || rd_code[0][pin] == code_q[0][pin]
                || rd_code[0][pin] == code_q[0][pin] + 1'b1 || rd_code[0][pin] == code_q[0][pin] - 1'b1);
        assert (!window_q || wr_code[0][pin] == code_q[1][pin]
                || wr_code[0][pin] == code_q[1][pin] + 1'b1 || wr_code[0][pin] == code_q[1][pin] - 1'b1);
      end

      // f: a step never moves a code toward an edge into its guard band
      for (int pin = 0; pin < MOVING_PINS; pin++) begin
        assert (!window_q || rd_code[0][pin] != code_q[0][pin] + 1'b1
                || $signed({2'b00, rd_code[0][pin]})
                <= $signed(right_edge[0][pin]) - $signed({6'd0, guard_q}));
        assert (!window_q || rd_code[0][pin] != code_q[0][pin] - 1'b1
                || $signed({2'b00, rd_code[0][pin]})
                >= $signed(left_edge[0][pin]) + $signed({6'd0, guard_q}));
        assert (!window_q || wr_code[0][pin] != code_q[1][pin] + 1'b1
                || $signed({2'b00, wr_code[0][pin]})
                <= $signed(right_edge[1][pin]) - $signed({6'd0, guard_q}));
        assert (!window_q || wr_code[0][pin] != code_q[1][pin] - 1'b1
                || $signed({2'b00, wr_code[0][pin]})
                >= $signed(left_edge[1][pin]) + $signed({6'd0, guard_q}));
      end

      // g: a code moved by a window stays inside its measured window
      for (int pin = 0; pin < MOVING_PINS; pin++) begin
        assert (!window_q || rd_code[0][pin] == code_q[0][pin]
                || ($signed({2'b00, rd_code[0][pin]}) >= $signed(left_edge[0][pin])
                && $signed({2'b00, rd_code[0][pin]}) <= $signed(right_edge[0][pin])));
        assert (!window_q || wr_code[0][pin] == code_q[1][pin]
                || ($signed({2'b00, wr_code[0][pin]}) >= $signed(left_edge[1][pin])
                && $signed({2'b00, wr_code[0][pin]}) <= $signed(right_edge[1][pin])));
      end

      // d: the request and the acknowledge drop within 4 cycles of the grant
      assert (grant_age <= 3'(MAX_HOLD));
      assert (ack_age <= 3'(MAX_HOLD));

      // d, as built: the request stays up two cycles after the grant, an
      // update acknowledge one cycle after it rose, then both drop
      assert (grant_age <= 3'd2 || !phyupd_req);
      assert (grant_age == 3'd0 || grant_age > 3'd2 || phyupd_req);
      assert (switch_ack_q || ack_age <= 3'd1 || !ctrlupd_ack);
      assert (switch_ack_q || ack_age != 3'd1 || ctrlupd_ack);

      // A switch acknowledge stays up until the swap is done and drops two cycles after it
      assert (!switch_ack_q || done_age != 2'd1 || ctrlupd_ack);
      assert (done_age != 2'd2 || !ctrlupd_ack);
      assert (!(switch_ack_q && ctrlupd_ack_q && !ctrlupd_ack) || done_age == 2'd2 || !rst_q);

      // The applied-step record follows every window
      assert (!window_q || commit_q || trk_applied.valid);

      // g: a code moved by a window shows while the window is still open
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        assert (commit_q || (rd_code[0][pin] == code_q[0][pin] && wr_code[0][pin] == code_q[1][pin])
                || (phyupd_req && i_phyupd_ack) || ctrlupd_ack);
      end

      // e: the request never drops before its acknowledge, except in a core reset
      assert (!(phyupd_req_q && !phyupd_ack_q) || phyupd_req || !rst_q);

      // h: a core reset holds every code port and the live windows
      if (!rst_q) begin
        assert (rd_code[0] == code_q[0] && wr_code[0] == code_q[1]);
        assert (rd_vref[0] == rd_vref_q && wr_vref[0] == wr_vref_q && gate_code[0] == gate_q);
        assert (rd_lat[0] == rd_lat_q && wck_code[0] == wck_q && ca_code[0] == ca_q);
        assert (u_apply.live_left[0] == left_q && u_apply.live_right[0] == right_q);
      end

      // No acknowledge inside an open PHY-update window or on a held bus. A
      // waiting bus request (busy, bus not held) does not block it.
      assert (!ack_event || (!phyupd_ack_q && !bus_held_q && !hold_q));

      // No request under an acknowledge, in low power or during training
      assert (!(phyupd_req && !phyupd_req_q)
              || (!phyupd_ack_q && !lp_active_q && !seq_busy_q && !hold_q));

      // No request raised while no step is pending
      assert (!(phyupd_req && !phyupd_req_q) || pending_q);
    end
  end

  // INDUCTION INVARIANTS
  // State that every reachable state satisfies, stated so k-induction closes.
  localparam int COPIES = 2;  // copies of the window and discard decisions in a lane of one rank

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_copies
    always @(posedge i_clk) begin
      if (armed) begin
        assert (u_apply.u_store.g_lane[lane].u_lane.window_r
                == {COPIES{u_apply.u_ctrl.window_r}});
        assert (u_apply.u_store.g_lane[lane].u_lane.discard_r
                == {COPIES{u_apply.u_ctrl.discard_r}});
      end
    end

    // Only the moving pins have pending steps, and they match the shadow
    always @(posedge i_clk) begin
      if (!init) begin
        for (int kind = 0; kind < NUM_KINDS; kind++) begin
          for (int slot = 0; slot < PINS_PER_LANE; slot++) begin
            if (lane == 0 && slot < MOVING_PINS) begin
              assert (u_apply.u_store.g_lane[lane].u_lane.pend_up[0][kind][slot]
                      == pend_up[kind][slot]);
              assert (u_apply.u_store.g_lane[lane].u_lane.pend_down[0][kind][slot]
                      == pend_down[kind][slot]);
            end else begin
              assert (!u_apply.u_store.g_lane[lane].u_lane.pend_up[0][kind][slot]);
              assert (!u_apply.u_store.g_lane[lane].u_lane.pend_down[0][kind][slot]);
            end
          end
        end
      end
    end
  end

  always @(posedge i_clk) begin
    if (armed) begin
      assert (u_apply.u_ctrl.phyupd_req_r == (u_apply.u_ctrl.pu_state_r inside {3'd1, 3'd2, 3'd3}));
      assert (u_apply.u_ctrl.ctrlupd_ack_r == (u_apply.u_ctrl.cu_state_r inside {3'd1, 3'd2, 3'd3}));
      assert (u_apply.u_ctrl.pu_state_r <= 3'd4 && u_apply.u_ctrl.cu_state_r <= 3'd4);
      assert (u_apply.u_ctrl.pu_state_r != 3'd1 || grant_age == '0);
      assert (u_apply.u_ctrl.pu_state_r != 3'd2 || grant_age == 3'd1);
      assert (u_apply.u_ctrl.pu_state_r != 3'd3 || grant_age == 3'd2);
      assert (u_apply.u_ctrl.cu_state_r != 3'd1 || ack_age == '0);
      assert (u_apply.u_ctrl.cu_state_r != 3'd2 || (ack_age == '0 && u_apply.u_ctrl.switch_r));
      assert (u_apply.u_ctrl.cu_state_r != 3'd3 || u_apply.u_ctrl.switch_r || ack_age == 3'd1);
      assert (u_apply.u_ctrl.cu_state_r != 3'd3 || !u_apply.u_ctrl.switch_r
              || (ack_age == '0 && done_age == 2'd1));
      assert (done_age != 2'd1 || (u_apply.u_ctrl.cu_state_r == 3'd3 && u_apply.u_ctrl.switch_r));
      assert (done_age != 2'd2 || u_apply.u_ctrl.cu_state_r inside {3'd0, 3'd4});
      assert (!ctrlupd_ack || ack_event || switch_ack_q == u_apply.u_ctrl.switch_r);
      assert (u_apply.u_ctrl.swap_req_r
              == (u_apply.u_ctrl.cu_state_r inside {3'd1, 3'd2} && u_apply.u_ctrl.switch_r));
      assert (u_apply.u_ctrl.window_r == (u_apply.u_ctrl.pu_state_r == 3'd2
              || (u_apply.u_ctrl.cu_state_r == 3'd1 && !u_apply.u_ctrl.switch_r)));
      assert (u_apply.u_ctrl.discard_r
              == (u_apply.u_ctrl.cu_state_r == 3'd1 && u_apply.u_ctrl.switch_r));
      assert (u_apply.u_store.window_r == u_apply.u_ctrl.window_r);
      assert (grant_q == (u_apply.u_ctrl.pu_state_r == 3'd2));
      assert (u_apply.u_ctrl.pu_state_r != 3'd1 || !(phyupd_req_q && phyupd_ack_q));
      assert (u_apply.u_ctrl.cu_state_r != 3'd1 || !ctrlupd_ack_q);
      assert (u_apply.u_store.applied_valid_r == window_any_q);
      assert (!u_apply.u_ovr.en_r);
      assert (u_apply.u_ovr.hit_r == '0);
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        assert (rd_code[0][pin] == u_apply.live_code[0][0][pin]);
        assert (wr_code[0][pin] == u_apply.live_code[0][1][pin]);
      end
      for (int kind = 0; kind < NUM_KINDS; kind++) begin
        for (int pin = 0; pin < MOVING_PINS; pin++) begin
          assert (left_edge[kind][pin] == $signed(
              {2'b00, u_apply.live_code[0][kind][pin]}
          ) - $signed(
              {4'd0, u_apply.live_left[0][kind][pin]}
          ));
          assert (right_edge[kind][pin] == $signed(
              {2'b00, u_apply.live_code[0][kind][pin]}
          ) + $signed(
              {4'd0, u_apply.live_right[0][kind][pin]}
          ));
          assert ({1'b0, u_apply.live_left[0][kind][pin]}
                  + {1'b0, u_apply.live_right[0][kind][pin]} <= 9'd254);
        end
      end
    end
  end

endmodule
