// Clock gates, the sequencer's wake timer and the low-power handshake.
module thn_pm
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_mode,
    input cfg_t i_cfg,

    // Wake reasons and busy flags
    input logic             i_seq_wake,
    input logic             i_seq_busy,
    input logic             i_seq_abort,
    input logic             i_seq_event,
    input logic             i_seq_mrr_due,
    input logic             i_nudge_walk,
    input lane_mask_t       i_seq_mrr_owed,
    input lane_mask_t       i_rd_valid,
    input lane_mask_t       i_rd_capture,
    input logic             i_search_active,
    input logic             i_eye_busy,
    input logic             i_lvl_busy,
    input logic             i_gate_busy,
    input logic       [3:0] i_step_kind,
    input lane_mask_t       i_rd_pending,

    // Sequencer sleep
    input  logic                  i_seq_sleep,
    input  logic                  i_seq_timer_load,
    input  logic [          15:0] i_seq_timer_value,
    output logic [          15:0] o_seq_timer,
    output logic [MRR_TIME_W-1:0] o_seq_time,
    output logic [MRR_TIME_W-1:0] o_seq_time_lag,

    // Gated clocks and their enables
    output logic       o_clk_seq,
    output logic       o_clk_pat,
    output logic       o_clk_cmp,
    output logic       o_clk_eye,
    output logic       o_clk_lvl,
    output logic       o_clk_gate,
    output logic [5:0] o_clk_en,

    // Low power
    input  logic       i_lp_req,
    input  logic [3:0] i_lp_wakeup,
    output logic       o_lp_ack,
    output logic       o_lp_active,
    input  logic       i_upd_busy,
    input  logic       i_bus_held,
    input  logic       i_seq_running,

    // Collapse save and restore, with the set-point store
    input  logic i_fsp_busy,
    input  logic i_hold,
    output logic o_ret_save_req,
    input  logic i_ret_save_done
);

  // LOW-POWER STATES
  typedef logic [2:0] lp_state_t;
  localparam lp_state_t LP_WAIT_LOW = 3'd0;  // after reset, until the request is seen low
  localparam lp_state_t LP_IDLE = 3'd1;
  localparam lp_state_t LP_HOLD = 3'd2;  // new work held off, waiting for idle
  localparam lp_state_t LP_SAVE = 3'd3;  // collapse save running
  localparam lp_state_t LP_ACK = 3'd4;

  localparam int GATE_SEQ = 0;
  localparam int GATE_PAT = 1;
  localparam int GATE_CMP = 2;
  localparam int GATE_EYE = 3;
  localparam int GATE_LVL = 4;
  localparam int GATE_GATE = 5;
  localparam int NUM_GATES = 6;

  // SEQUENCER WAKE
  logic seq_enable;

  thn_seq_wake u_seq_wake (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wake       (i_seq_wake),
      .i_abort      (i_seq_abort),
      .i_busy       (i_seq_busy),
      .i_event      (i_seq_event),
      .i_mrr_due    (i_seq_mrr_due),
      .i_nudge_walk (i_nudge_walk),
      .i_mrr_owed   (i_seq_mrr_owed),
      .i_rd_valid   (i_rd_valid),
      .i_rd_capture (i_rd_capture),
      .o_enable     (seq_enable),
      .i_sleep      (i_seq_sleep),
      .i_timer_load (i_seq_timer_load),
      .i_timer_value(i_seq_timer_value),
      .o_timer      (o_seq_timer),
      .o_time       (o_seq_time),
      .o_time_lag   (o_seq_time_lag)
  );

  // CLOCK GATES
  logic [NUM_GATES-1:0] reason;
  logic [NUM_GATES-1:0] reason_r;
  logic [NUM_GATES-1:0] enable;
  logic [NUM_GATES-1:0] gated_clk;
  logic                 lvl_kind;
  logic                 gate_kind;

  assign lvl_kind = i_step_kind == STEP_CA_TRAIN || i_step_kind == STEP_WCK_LVL;
  assign gate_kind = i_step_kind == STEP_GATE || i_step_kind == STEP_RD_LAT;

  assign reason[GATE_SEQ] = seq_enable;
  assign reason[GATE_PAT] = i_search_active;
  // START and RESUME clear the compare counters and read FIFOs, so they wake it too
  assign reason[GATE_CMP] = i_seq_wake || i_search_active || (|i_rd_pending);
  assign reason[GATE_EYE] = i_search_active || i_eye_busy;
  assign reason[GATE_LVL] = (i_search_active && lvl_kind) || i_lvl_busy;
  assign reason[GATE_GATE] = (i_search_active && gate_kind) || i_gate_busy;

  // Held one cycle past the reason, so a pulse raised on the last edge is cleared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reason_r <= '0;
    end else begin
      reason_r <= reason;
    end
  end

  // Every pulse of thn_seq is part of its busy flag, so its gate is not held
  // the extra cycle and closes as soon as it sleeps.
  localparam logic [NUM_GATES-1:0] HELD = ~(NUM_GATES'(1) << GATE_SEQ);

  assign enable = reason | (reason_r & HELD) | {NUM_GATES{!i_rst_n}};

  for (genvar gate = 0; gate < NUM_GATES; gate++) begin : g_gate
    thn_clkgate u_clkgate (
        .i_clk    (i_clk),
        .i_en     (enable[gate]),
        .i_test_en(i_scan_mode),
        .o_clk    (gated_clk[gate])
    );
  end

  assign o_clk_seq  = gated_clk[GATE_SEQ];
  assign o_clk_pat  = gated_clk[GATE_PAT];
  assign o_clk_cmp  = gated_clk[GATE_CMP];
  assign o_clk_eye  = gated_clk[GATE_EYE];
  assign o_clk_lvl  = gated_clk[GATE_LVL];
  assign o_clk_gate = gated_clk[GATE_GATE];
  assign o_clk_en   = enable;

  // LOW POWER
  lp_state_t lp_state_r;
  lp_state_t lp_state_nxt;
  logic      lp_ack_r;
  logic      lp_ack_nxt;
  logic      lp_active_r;
  logic      lp_active_nxt;
  logic      ret_save_req_r;
  logic      ret_save_req_nxt;
  logic      work_idle;
  logic      idle;
  logic      collapse;

  assign work_idle = !i_seq_running && !i_bus_held && !i_upd_busy;
  assign idle = work_idle && !i_fsp_busy;
  assign collapse = i_lp_wakeup >= i_cfg.collapse_thr;

  // The hold state raises o_lp_active a cycle before the acknowledge, so a
  // PHY update or bus borrow started in the same cycle as the request is
  // seen busy before the acknowledge goes out.
  always_comb begin
    lp_state_nxt     = lp_state_r;
    lp_ack_nxt       = lp_ack_r;
    lp_active_nxt    = lp_active_r;
    ret_save_req_nxt = ret_save_req_r;
    case (lp_state_r)
      LP_WAIT_LOW: begin
        if (!i_lp_req) begin
          lp_state_nxt = LP_IDLE;
        end
      end
      LP_IDLE: begin
        if (i_lp_req && !i_hold) begin
          lp_state_nxt  = LP_HOLD;
          lp_active_nxt = 1'b1;
        end
      end
      LP_HOLD: begin
        if (!i_lp_req) begin
          lp_state_nxt  = LP_IDLE;
          lp_active_nxt = 1'b0;
        end else if (idle && collapse) begin
          lp_state_nxt     = LP_SAVE;
          ret_save_req_nxt = 1'b1;
        end else if (idle) begin
          lp_state_nxt = LP_ACK;
          lp_ack_nxt   = 1'b1;
        end
      end
      // The save runs to its end even when the request drops, and the
      // store then clears the retention flag again.
      LP_SAVE: begin
        if (i_ret_save_done) begin
          ret_save_req_nxt = 1'b0;
          if (i_lp_req) begin
            lp_state_nxt = LP_ACK;
            lp_ack_nxt   = 1'b1;
          end else begin
            lp_state_nxt  = LP_IDLE;
            lp_active_nxt = 1'b0;
          end
        end
      end
      default: begin
        if (!i_lp_req) begin
          lp_state_nxt  = LP_IDLE;
          lp_ack_nxt    = 1'b0;
          lp_active_nxt = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lp_state_r     <= LP_WAIT_LOW;
      lp_ack_r       <= 1'b0;
      lp_active_r    <= 1'b0;
      ret_save_req_r <= 1'b0;
    end else begin
      lp_state_r     <= lp_state_nxt;
      lp_ack_r       <= lp_ack_nxt;
      lp_active_r    <= lp_active_nxt;
      ret_save_req_r <= ret_save_req_nxt;
    end
  end

  assign o_lp_ack       = lp_ack_r;
  assign o_lp_active    = lp_active_r;
  assign o_ret_save_req = ret_save_req_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_pm_gate_covers_reason :
  assert property (@(posedge i_clk) (enable & reason) == reason)
  else $error("thn_pm: a gate is closed while its unit has work");

  thn_pm_gate_held :
  assert property (@(posedge i_clk) (enable & reason_r & HELD) == (reason_r & HELD))
  else $error("thn_pm: a gate closed in the cycle after its reason fell");

  // The store is busy with the collapse save itself until its done
  thn_pm_lp_ack_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_lp_ack
  ) |-> $past(
      work_idle
  ) && $past(
      o_lp_active
  ) && $past(
      idle || i_ret_save_done
  ))
  else $error("thn_pm: low power acknowledged while training or an update runs");

  thn_pm_save_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_save_req |-> work_idle && o_lp_active)
  else $error("thn_pm: training or an update started during the collapse save");

  thn_pm_lp_ack_seq_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lp_ack |-> !i_seq_running)
  else $error("thn_pm: the sequencer runs under the low-power acknowledge");

  thn_pm_lp_ack_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lp_ack |-> o_lp_active)
  else $error("thn_pm: o_lp_active low under the acknowledge");

  thn_pm_collapse_saved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_lp_ack
  ) && $past(
      collapse
  ) |-> $past(
      i_ret_save_done
  ))
  else $error("thn_pm: collapse-level request acknowledged without a save");

  thn_pm_save_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ret_save_req && !i_ret_save_done |=> o_ret_save_req)
  else $error("thn_pm: collapse-save request dropped before its done");

  thn_pm_no_lp_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hold |-> !o_lp_ack && !o_ret_save_req)
  else $error("thn_pm: low-power request taken during a restore");

  thn_pm_lp_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lp_ack && i_lp_req |=> o_lp_ack)
  else $error("thn_pm: o_lp_ack dropped under the request");
`endif

endmodule
