// Clock gates of the search units and the low-power handshake.
module thn_pm
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_scan_mode,
    input cfg_t i_cfg,

    // Wake reasons and busy flags
    input logic       i_seq_wake,
    input logic       i_seq_busy,
    input logic       i_search_active,
    input logic       i_eye_busy,
    input lane_mask_t i_rd_pending,

    // Gated clocks and their enables
    output logic       o_clk_seq,
    output logic       o_clk_pat,
    output logic       o_clk_cmp,
    output logic       o_clk_eye,
    output logic [5:0] o_clk_en,

    // Low power
    input  logic       i_lp_req,
    input  logic [3:0] i_lp_wakeup,
    output logic       o_lp_ack,
    output logic       o_lp_active,
    input  logic       i_upd_busy,
    input  logic       i_bus_held,
    input  logic       i_seq_running
);

  // LOW-POWER STATES
  localparam logic [1:0] LP_WAIT_LOW = 2'd0;  // after reset, until the request is seen low
  localparam logic [1:0] LP_IDLE = 2'd1;
  localparam logic [1:0] LP_HOLD = 2'd2;  // new work held off, waiting for idle
  localparam logic [1:0] LP_ACK = 2'd3;

  localparam int GATE_SEQ = 0;
  localparam int GATE_PAT = 1;
  localparam int GATE_CMP = 2;
  localparam int GATE_EYE = 3;
  localparam int NUM_GATES = 4;

  // CLOCK GATES
  logic [NUM_GATES-1:0] reason;
  logic [NUM_GATES-1:0] reason_r;
  logic [NUM_GATES-1:0] enable;
  logic [NUM_GATES-1:0] gated_clk;

  assign reason[GATE_SEQ] = i_seq_wake || i_seq_busy;
  assign reason[GATE_PAT] = i_search_active;
  // START and RESUME clear the compare counters and read FIFOs, so they wake it too
  assign reason[GATE_CMP] = i_seq_wake || i_search_active || (|i_rd_pending);
  assign reason[GATE_EYE] = i_search_active || i_eye_busy;

  // Held one cycle past the reason, so a pulse raised on the last edge is cleared
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reason_r <= '0;
    end else begin
      reason_r <= reason;
    end
  end

  assign enable = reason | reason_r | {NUM_GATES{!i_rst_n}};

  for (genvar gate = 0; gate < NUM_GATES; gate++) begin : g_gate
    thn_clkgate u_clkgate (
        .i_clk    (i_clk),
        .i_en     (enable[gate]),
        .i_test_en(i_scan_mode),
        .o_clk    (gated_clk[gate])
    );
  end

  assign o_clk_seq = gated_clk[GATE_SEQ];
  assign o_clk_pat = gated_clk[GATE_PAT];
  assign o_clk_cmp = gated_clk[GATE_CMP];
  assign o_clk_eye = gated_clk[GATE_EYE];
  assign o_clk_en  = {2'b00, enable};

  // LOW POWER
  logic [1:0] lp_state_r;
  logic [1:0] lp_state_nxt;
  logic       lp_ack_r;
  logic       lp_ack_nxt;
  logic       lp_active_r;
  logic       lp_active_nxt;
  logic       idle;

  assign idle = !i_seq_running && !i_bus_held && !i_upd_busy;

  // The hold state raises o_lp_active a cycle before the acknowledge, so a
  // PHY update or bus borrow started in the same cycle as the request is
  // seen busy before the acknowledge goes out.
  always_comb begin
    lp_state_nxt  = lp_state_r;
    lp_ack_nxt    = lp_ack_r;
    lp_active_nxt = lp_active_r;
    case (lp_state_r)
      LP_WAIT_LOW: begin
        if (!i_lp_req) begin
          lp_state_nxt = LP_IDLE;
        end
      end
      LP_IDLE: begin
        if (i_lp_req) begin
          lp_state_nxt  = LP_HOLD;
          lp_active_nxt = 1'b1;
        end
      end
      LP_HOLD: begin
        if (!i_lp_req) begin
          lp_state_nxt  = LP_IDLE;
          lp_active_nxt = 1'b0;
        end else if (idle) begin
          lp_state_nxt = LP_ACK;
          lp_ack_nxt   = 1'b1;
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
      lp_state_r  <= LP_WAIT_LOW;
      lp_ack_r    <= 1'b0;
      lp_active_r <= 1'b0;
    end else begin
      lp_state_r  <= lp_state_nxt;
      lp_ack_r    <= lp_ack_nxt;
      lp_active_r <= lp_active_nxt;
    end
  end

  assign o_lp_ack    = lp_ack_r;
  assign o_lp_active = lp_active_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_pm_gate_covers_reason :
  assert property (@(posedge i_clk) (enable & reason) == reason)
  else $error("thn_pm: a gate is closed while its unit has work");

  thn_pm_gate_held :
  assert property (@(posedge i_clk) (enable & reason_r) == reason_r)
  else $error("thn_pm: a gate closed in the cycle after its reason fell");

  thn_pm_lp_ack_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_lp_ack
  ) |-> $past(
      idle
  ) && $past(
      o_lp_active
  ))
  else $error("thn_pm: low power acknowledged while training or an update runs");

  thn_pm_lp_ack_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lp_ack |-> o_lp_active)
  else $error("thn_pm: o_lp_active low under the acknowledge");

  thn_pm_lp_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lp_ack && i_lp_req |=> o_lp_ack)
  else $error("thn_pm: o_lp_ack dropped under the request");
`endif

endmodule
