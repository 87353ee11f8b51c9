// PHY-update batching, controller-update grants and the set-point switch.
module thn_apply_ctrl
  import thn_pkg::*;
(
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [15:0]      i_upd_age,
    input logic [ 3:0][7:0] i_upd_bound,
    input logic [ 1:0]      i_upd_type,

    // Pending steps and the activity that holds off the handshakes
    input logic i_trk_pending,  // some step pending in this cycle
    input logic i_seq_busy,
    input logic i_bus_held,
    input logic i_lp_active,
    input logic i_hold,

    // PHY update
    output logic       o_phyupd_req,
    output logic [1:0] o_phyupd_type,
    input  logic       i_phyupd_ack,

    // Controller update and set-point switch
    input  logic i_ctrlupd_req,
    input  fsp_t i_ctrlupd_fsp,
    output logic o_ctrlupd_ack,
    output logic o_switch_abort,
    output logic o_upd_busy,

    // Set-point swap
    input  fsp_t i_live_fsp,
    output logic o_swap_req,
    output fsp_t o_swap_fsp,
    input  logic i_swap_done,

    // Commit controls and events
    output logic o_window_nxt,
    output logic o_discard_nxt,
    output logic o_window,
    output logic o_cfg_error
);

  // STATES
  localparam int STATE_W = 3;

  localparam logic [STATE_W-1:0] PU_IDLE = 3'd0;
  localparam logic [STATE_W-1:0] PU_REQ = 3'd1;
  localparam logic [STATE_W-1:0] PU_WINDOW = 3'd2;  // grant registered, steps applied
  localparam logic [STATE_W-1:0] PU_SHOW = 3'd3;  // request held while the new codes show
  localparam logic [STATE_W-1:0] PU_DONE = 3'd4;

  localparam logic [STATE_W-1:0] CU_IDLE = 3'd0;
  localparam logic [STATE_W-1:0] CU_ACK = 3'd1;  // window, or discard and swap request
  localparam logic [STATE_W-1:0] CU_SWAP = 3'd2;  // set-point store moving rows
  localparam logic [STATE_W-1:0] CU_SHOW = 3'd3;  // acknowledge held while the new codes show
  localparam logic [STATE_W-1:0] CU_DONE = 3'd4;

  localparam logic [7:0] BOUND_MIN = 8'd4;  // cycles from the grant to the drop
  localparam int AGE_W = 16;

  logic [STATE_W-1:0] pu_state_r;
  logic [STATE_W-1:0] pu_state_nxt;
  logic               phyupd_req_r;
  logic               phyupd_req_nxt;
  logic [        1:0] phyupd_type_r;
  logic [        1:0] phyupd_type_nxt;
  logic [STATE_W-1:0] cu_state_r;
  logic [STATE_W-1:0] cu_state_nxt;
  logic               ctrlupd_ack_r;
  logic               ctrlupd_ack_nxt;
  logic               switch_r;
  logic               switch_nxt;
  fsp_t               target_fsp_r;
  fsp_t               target_fsp_nxt;
  logic               abort_r;
  logic               abort_nxt;
  logic               switch_hold_r;  // switch on a held bus, waits for the sequence end
  logic               switch_hold_nxt;
  logic               swap_req_r;
  logic               swap_req_nxt;
  logic               window_r;
  logic               discard_r;
  logic [  AGE_W-1:0] age_r;
  logic [  AGE_W-1:0] age_nxt;
  logic               err_sent_r;
  logic               err_sent_nxt;
  logic [        9:0] err_key_r;
  logic [        9:0] err_key_nxt;
  logic               cfg_error_r;
  logic               cfg_error_nxt;

  logic               grant;
  logic               ctrl_grant;
  logic               due;
  logic               bound_ok;
  logic [        9:0] cfg_key;
  logic               raise_ok;
  logic               ctrl_blocked;
  logic               same_fsp;
  logic               switch_req;
  logic               switch_ack;

  // GRANT EVENTS
  // The PHY-update grant is registered before it reaches the codes, so the
  // window opens in the cycle after the grant. A controller update is
  // decided from its request, and its window opens with the acknowledge.
  assign grant = pu_state_r == PU_REQ && i_phyupd_ack;
  assign ctrl_grant = cu_state_r == CU_IDLE && i_ctrlupd_req && !ctrl_blocked;
  assign o_window_nxt = grant || (ctrl_grant && same_fsp);
  assign o_discard_nxt = ctrl_grant && !same_fsp;

  // BATCH AGE
  // A batch is a run of cycles with a step pending, so a cancel or a clear of
  // its last step ends it. A window or a discard ends it too, and a step still
  // pending in the next cycle starts the next batch.
  always_comb begin
    age_nxt = age_r;
    if (window_r || discard_r || !i_trk_pending) begin
      age_nxt = '0;
    end else if (age_r != '1) begin
      age_nxt = age_r + 1'b1;
    end
  end

  assign due = i_trk_pending && age_r >= i_upd_age;

  // WINDOW BOUND CHECK
  assign cfg_key = {i_upd_type, i_upd_bound[i_upd_type]};
  assign bound_ok = i_upd_bound[i_upd_type] >= BOUND_MIN;
  assign raise_ok = pu_state_r == PU_IDLE && due && !i_phyupd_ack && !i_lp_active && !i_seq_busy
      && !i_bus_held && cu_state_r == CU_IDLE && !i_ctrlupd_req && !i_hold;

  // One error per batch. A changed type or bound is checked again.
  always_comb begin
    err_sent_nxt  = err_sent_r;
    err_key_nxt   = err_key_r;
    cfg_error_nxt = 1'b0;
    if (window_r || discard_r || !i_trk_pending) begin
      err_sent_nxt = 1'b0;
    end else if (err_sent_r && cfg_key != err_key_r) begin
      err_sent_nxt = 1'b0;
    end else if (raise_ok && !bound_ok && !err_sent_r) begin
      err_sent_nxt  = 1'b1;
      err_key_nxt   = cfg_key;
      cfg_error_nxt = 1'b1;
    end
  end

  // PHY UPDATE
  always_comb begin
    pu_state_nxt    = pu_state_r;
    phyupd_req_nxt  = phyupd_req_r;
    phyupd_type_nxt = phyupd_type_r;
    case (pu_state_r)
      PU_IDLE: begin
        if (raise_ok && bound_ok) begin
          pu_state_nxt    = PU_REQ;
          phyupd_req_nxt  = 1'b1;
          phyupd_type_nxt = i_upd_type;
        end
      end
      PU_REQ: begin
        if (i_phyupd_ack) begin
          pu_state_nxt = PU_WINDOW;
        end
      end
      PU_WINDOW: begin
        pu_state_nxt = PU_SHOW;
      end
      PU_SHOW: begin
        pu_state_nxt   = PU_DONE;
        phyupd_req_nxt = 1'b0;
      end
      default: begin
        if (!i_phyupd_ack) begin
          pu_state_nxt = PU_IDLE;
        end
      end
    endcase
  end

  // CONTROLLER UPDATE AND SWITCH
  // A bus request still waiting for its grant does not hold the bus. Blocking
  // on it would deadlock a controller that grants only after its own update.
  assign same_fsp = i_ctrlupd_fsp == i_live_fsp;
  assign switch_req = cu_state_r == CU_IDLE && i_ctrlupd_req && !same_fsp;
  assign ctrl_blocked = i_phyupd_ack || pu_state_r == PU_WINDOW || pu_state_r == PU_SHOW
      || pu_state_r == PU_DONE || i_bus_held || i_lp_active || i_hold
      || (switch_hold_r && i_seq_busy);

  // Abort level of a switch, held until the sequencer has gone idle. A
  // sequence that begins in the cycle of the switch grant, or later under its
  // acknowledge, is aborted too, so it issues no frame while the swap runs.
  assign switch_ack = ctrlupd_ack_r && switch_r;
  assign abort_nxt = i_seq_busy && (abort_r || switch_req || switch_ack);
  assign switch_hold_nxt = i_seq_busy && (switch_hold_r || (switch_req && i_bus_held));

  always_comb begin
    cu_state_nxt    = cu_state_r;
    ctrlupd_ack_nxt = ctrlupd_ack_r;
    switch_nxt      = switch_r;
    target_fsp_nxt  = target_fsp_r;
    swap_req_nxt    = swap_req_r;
    case (cu_state_r)
      CU_IDLE: begin
        if (ctrl_grant) begin
          cu_state_nxt    = CU_ACK;
          ctrlupd_ack_nxt = 1'b1;
          switch_nxt      = !same_fsp;
          target_fsp_nxt  = i_ctrlupd_fsp;
          swap_req_nxt    = !same_fsp;
        end
      end
      CU_ACK, CU_SWAP: begin
        if (!switch_r || i_swap_done) begin
          cu_state_nxt = CU_SHOW;
          swap_req_nxt = 1'b0;
        end else begin
          cu_state_nxt = CU_SWAP;
        end
      end
      CU_SHOW: begin
        cu_state_nxt    = CU_DONE;
        ctrlupd_ack_nxt = 1'b0;
      end
      default: begin
        if (!i_ctrlupd_req) begin
          cu_state_nxt = CU_IDLE;
        end
      end
    endcase
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pu_state_r    <= PU_IDLE;
      phyupd_req_r  <= 1'b0;
      phyupd_type_r <= '0;
      cu_state_r    <= CU_IDLE;
      ctrlupd_ack_r <= 1'b0;
      switch_r      <= 1'b0;
      target_fsp_r  <= '0;
      abort_r       <= 1'b0;
      switch_hold_r <= 1'b0;
      swap_req_r    <= 1'b0;
      window_r      <= 1'b0;
      discard_r     <= 1'b0;
      age_r         <= '0;
      err_sent_r    <= 1'b0;
      err_key_r     <= '0;
      cfg_error_r   <= 1'b0;
    end else begin
      pu_state_r    <= pu_state_nxt;
      phyupd_req_r  <= phyupd_req_nxt;
      phyupd_type_r <= phyupd_type_nxt;
      cu_state_r    <= cu_state_nxt;
      ctrlupd_ack_r <= ctrlupd_ack_nxt;
      switch_r      <= switch_nxt;
      target_fsp_r  <= target_fsp_nxt;
      abort_r       <= abort_nxt;
      switch_hold_r <= switch_hold_nxt;
      swap_req_r    <= swap_req_nxt;
      window_r      <= o_window_nxt;
      discard_r     <= o_discard_nxt;
      age_r         <= age_nxt;
      err_sent_r    <= err_sent_nxt;
      err_key_r     <= err_key_nxt;
      cfg_error_r   <= cfg_error_nxt;
    end
  end

  // OUTPUTS
  assign o_phyupd_req   = phyupd_req_r;
  assign o_phyupd_type  = phyupd_type_r;
  assign o_ctrlupd_ack  = ctrlupd_ack_r;
  assign o_switch_abort = abort_r;
  assign o_upd_busy     = pu_state_r != PU_IDLE || cu_state_r != CU_IDLE || abort_r;
  assign o_swap_req     = swap_req_r;
  assign o_swap_fsp     = target_fsp_r;
  assign o_window       = window_r;
  assign o_cfg_error    = cfg_error_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_ctrl_req_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phyupd_req_r == (pu_state_r == PU_REQ || pu_state_r == PU_WINDOW || pu_state_r == PU_SHOW))
  else $error("thn_apply_ctrl: o_phyupd_req out of step with its state");

  thn_ctrl_ack_matches_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ctrlupd_ack_r == (cu_state_r == CU_ACK || cu_state_r == CU_SWAP || cu_state_r == CU_SHOW))
  else $error("thn_apply_ctrl: o_ctrlupd_ack out of step with its state");

  thn_ctrl_ack_not_on_held_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cu_state_r == CU_IDLE && i_bus_held |=> cu_state_r != CU_ACK)
  else $error("thn_apply_ctrl: controller update acknowledged while training holds the bus");

  thn_ctrl_abort_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_r && i_seq_busy |=> abort_r)
  else $error("thn_apply_ctrl: o_switch_abort dropped while the sequence still runs");

  thn_ctrl_no_bus_in_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) switch_ack && i_bus_held |-> abort_r)
  else $error("thn_apply_ctrl: training holds the bus under a switch acknowledge without an abort");

  thn_ctrl_switch_after_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    switch_hold_r && i_seq_busy |=> cu_state_r != CU_ACK)
  else $error("thn_apply_ctrl: switch acknowledged before the aborted sequence ended");

  thn_ctrl_one_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_r || discard_r |=> !window_r && !discard_r)
  else $error("thn_apply_ctrl: two commit cycles in a row");

  thn_ctrl_nothing_on_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_hold && cu_state_r == CU_IDLE && pu_state_r == PU_IDLE
    |=> cu_state_r != CU_ACK && pu_state_r != PU_REQ)
  else $error("thn_apply_ctrl: an update started during a restore");

  thn_ctrl_swap_in_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_req_r |-> ctrlupd_ack_r && switch_r)
  else $error("thn_apply_ctrl: o_swap_req outside a switch acknowledge");

  thn_ctrl_swap_fsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_req_r && $past(
      swap_req_r
  ) |-> $stable(
      target_fsp_r
  ))
  else $error("thn_apply_ctrl: o_swap_fsp changed under the swap request");

  thn_ctrl_swap_done_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_done |-> swap_req_r)
  else $error("thn_apply_ctrl: i_swap_done without a swap request");

  thn_ctrl_switch_ack_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    swap_req_r && i_swap_done |=> ctrlupd_ack_r && !swap_req_r ##1 !ctrlupd_ack_r)
  else $error("thn_apply_ctrl: switch acknowledge not dropped two cycles after the swap");

  thn_ctrl_update_ack_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cu_state_r == CU_ACK && !switch_r |=> ctrlupd_ack_r ##1 !ctrlupd_ack_r)
  else $error("thn_apply_ctrl: controller-update acknowledge not held exactly two cycles");

  thn_ctrl_request_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !phyupd_req_r && !i_trk_pending |=> !phyupd_req_r)
  else $error("thn_apply_ctrl: PHY update requested with no step pending");

  thn_ctrl_age_in_batch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_trk_pending |=> age_r == '0)
  else $error("thn_apply_ctrl: batch age kept over a cycle with no step pending");

  thn_ctrl_type_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phyupd_req_r && $past(
      phyupd_req_r
  ) |-> $stable(
      phyupd_type_r
  ))
  else $error("thn_apply_ctrl: o_phyupd_type changed under the request");
`endif

endmodule
