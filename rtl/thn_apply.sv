// Live PHY codes, trial override, batched updates and set-point switch handshake.
module thn_apply
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_live_rst_n,  // live state and code ports, held through a core reset
    input cfg_t i_cfg,

    // Training
    input override_t i_override,
    input logic      i_commit,
    input commit_t   i_commit_data,
    input logic      i_bus_held,
    input logic      i_seq_busy,
    input logic      i_lp_active,
    input logic      i_hold,         // restore after a power collapse in progress

    // Tracking steps, one request covers a set of pins of one rank
    input logic i_trk_valid,
    input rank_t i_trk_rank,
    input logic i_trk_wr,
    input pin_mask_t i_trk_up,
    input pin_mask_t i_trk_down,
    output logic o_remeasure_req,
    output logic o_retrain_req,
    output trk_applied_t o_trk_applied,
    input pin_mask_t [NUM_RANKS-1:0] i_rd_held,  // their dropped steps ask for no re-measure

    // Live read codes and written windows for the re-measure
    output code_t [NUM_RANKS-1:0][ NUM_PINS-1:0] o_live_rd_code,
    output span_t [NUM_RANKS-1:0][ NUM_PINS-1:0] o_live_rd_left,
    output span_t [NUM_RANKS-1:0][ NUM_PINS-1:0] o_live_rd_right,
    output vref_t [NUM_RANKS-1:0][NUM_LANES-1:0] o_live_rd_vref,
    output logic  [NUM_RANKS-1:0][ NUM_PINS-1:0] o_live_rd_pend_up,
    output logic  [NUM_RANKS-1:0][ NUM_PINS-1:0] o_live_rd_pend_down,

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

    // Set-point store
    input  fsp_t                      i_live_fsp,
    input  logic        [NUM_FSP-1:0] i_fsp_valid,
    output logic                      o_swap_req,
    output fsp_t                      o_swap_fsp,
    input  logic                      i_swap_done,
    input  row_sel_t                  i_row_sel,
    output lane_state_t               o_row,
    input  logic                      i_row_load,
    input  row_sel_t                  i_row_load_sel,
    input  lane_state_t               i_row_load_data,

    // Codes to the PHY
    output code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0] o_rd_code,
    output code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0] o_wr_code,
    output vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_rd_vref,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_gate_code,
    output rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0] o_rd_lat,
    output code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_wck_code,
    output code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0] o_ca_code,
    output vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] o_wr_vref,

    // Result readout and events
    input  res_sel_t i_res_sel,
    output res_t     o_res,
    output logic     o_cfg_error
);

  localparam int KIND_RD = 0;
  localparam int NUM_KINDS = 2;
  localparam int SWITCH_LIMIT = 200;  // cycles from a switch acknowledge to its drop
  localparam int NUM_TARGETS = 6;

  // INTERCONNECT
  logic                                                       commit;
  logic                                                       trk_step;
  logic                                                       window;
  logic                                                       window_nxt;
  logic                                                       discard_nxt;
  logic   [NUM_LANES-1:0][    NUM_RANKS-1:0][NUM_TARGETS-1:0] ovr_hit;
  code_t  [NUM_LANES-1:0][PINS_PER_LANE-1:0]                  ovr_code;
  vref_t  [NUM_LANES-1:0]                                     ovr_vref;
  code_t  [NUM_RANKS-1:0][    NUM_KINDS-1:0][   NUM_PINS-1:0] live_code;
  span_t  [NUM_RANKS-1:0][    NUM_KINDS-1:0][   NUM_PINS-1:0] live_left;
  span_t  [NUM_RANKS-1:0][    NUM_KINDS-1:0][   NUM_PINS-1:0] live_right;
  span_t  [NUM_RANKS-1:0][     NUM_PINS-1:0]                  live_rd_shift;
  logic   [NUM_RANKS-1:0][     NUM_PINS-1:0]                  live_two_region;
  vref_t  [NUM_RANKS-1:0][    NUM_LANES-1:0]                  live_rd_vref;
  code_t  [NUM_RANKS-1:0][    NUM_LANES-1:0]                  live_gate_code;
  rdlat_t [NUM_RANKS-1:0][    NUM_LANES-1:0]                  live_rd_lat;
  code_t  [NUM_RANKS-1:0][    NUM_LANES-1:0]                  live_wck_code;
  code_t  [NUM_RANKS-1:0][ NUM_CHANNELS-1:0]                  live_ca_code;

  // The commit arrives gated by the bus-owned flag of the top level, made of
  // flops only, because it fans out to every code.
  assign commit = i_commit;

  // HANDSHAKES
  thn_apply_ctrl u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_upd_age     (i_cfg.upd_age),
      .i_upd_bound   (i_cfg.upd_bound),
      .i_upd_type    (i_cfg.upd_type),
      .i_trk_step    (trk_step),
      .i_seq_busy    (i_seq_busy),
      .i_bus_held    (i_bus_held),
      .i_lp_active   (i_lp_active),
      .i_hold        (i_hold),
      .o_phyupd_req  (o_phyupd_req),
      .o_phyupd_type (o_phyupd_type),
      .i_phyupd_ack  (i_phyupd_ack),
      .i_ctrlupd_req (i_ctrlupd_req),
      .i_ctrlupd_fsp (i_ctrlupd_fsp),
      .o_ctrlupd_ack (o_ctrlupd_ack),
      .o_switch_abort(o_switch_abort),
      .o_upd_busy    (o_upd_busy),
      .i_live_fsp    (i_live_fsp),
      .o_swap_req    (o_swap_req),
      .o_swap_fsp    (o_swap_fsp),
      .i_swap_done   (i_swap_done),
      .o_window_nxt  (window_nxt),
      .o_discard_nxt (discard_nxt),
      .o_window      (window),
      .o_cfg_error   (o_cfg_error)
  );

  // TRIAL OVERRIDE
  thn_apply_ovr #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_ovr (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_override(i_override),
      .o_hit     (ovr_hit),
      .o_code    (ovr_code),
      .o_vref    (ovr_vref)
  );

  // LIVE STATE
  thn_apply_store #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) u_store (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_live_rst_n       (i_live_rst_n),
      .i_guard            (i_cfg.guard),
      .i_commit           (commit),
      .i_commit_data      (i_commit_data),
      .i_trk_valid        (i_trk_valid),
      .i_trk_rank         (i_trk_rank),
      .i_trk_wr           (i_trk_wr),
      .i_trk_up           (i_trk_up),
      .i_trk_down         (i_trk_down),
      .o_trk_step         (trk_step),
      .i_window_nxt       (window_nxt),
      .i_discard_nxt      (discard_nxt),
      .o_remeasure_req    (o_remeasure_req),
      .i_rd_held          (i_rd_held),
      .o_retrain_req      (o_retrain_req),
      .o_trk_applied      (o_trk_applied),
      .i_row_load         (i_row_load),
      .i_row_load_sel     (i_row_load_sel),
      .i_row_load_data    (i_row_load_data),
      .i_ovr_hit          (ovr_hit),
      .i_ovr_code         (ovr_code),
      .i_ovr_vref         (ovr_vref),
      .o_rd_code          (o_rd_code),
      .o_wr_code          (o_wr_code),
      .o_rd_vref          (o_rd_vref),
      .o_gate_code        (o_gate_code),
      .o_rd_lat           (o_rd_lat),
      .o_wck_code         (o_wck_code),
      .o_ca_code          (o_ca_code),
      .o_wr_vref          (o_wr_vref),
      .o_live_code        (live_code),
      .o_live_left        (live_left),
      .o_live_right       (live_right),
      .o_live_rd_shift    (live_rd_shift),
      .o_live_rd_pend_up  (o_live_rd_pend_up),
      .o_live_rd_pend_down(o_live_rd_pend_down),
      .o_live_two_region  (live_two_region),
      .o_live_rd_vref     (live_rd_vref),
      .o_live_gate_code   (live_gate_code),
      .o_live_rd_lat      (live_rd_lat),
      .o_live_wck_code    (live_wck_code),
      .o_live_ca_code     (live_ca_code)
  );

  // LIVE READ STATE
  // The re-measure scans around the edges as they were written, moved by
  // the steps taken since. So the distances it gets are the written ones,
  // not the live ones, which every step shifts.
  for (genvar rank = 0; rank < NUM_RANKS; rank++) begin : g_live_rd
    assign o_live_rd_code[rank] = live_code[rank][KIND_RD];
    for (genvar pin = 0; pin < NUM_PINS; pin++) begin : g_pin
      assign o_live_rd_left[rank][pin] = live_left[rank][KIND_RD][pin] - live_rd_shift[rank][pin];
      assign o_live_rd_right[rank][pin] = live_right[rank][KIND_RD][pin] + live_rd_shift[rank][pin];
    end
  end

  assign o_live_rd_vref = live_rd_vref;

  // ROW READOUT
  thn_apply_row #(
      .NUM_RANKS(NUM_RANKS)
  ) u_row (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_row_sel   (i_row_sel),
      .i_code      (live_code),
      .i_left      (live_left),
      .i_right     (live_right),
      .i_two_region(live_two_region),
      .i_rd_vref   (live_rd_vref),
      .i_wr_vref   (o_wr_vref),
      .i_gate_code (live_gate_code),
      .i_rd_lat    (live_rd_lat),
      .i_wck_code  (live_wck_code),
      .i_ca_code   (live_ca_code),
      .o_row       (o_row)
  );

  // RESULT READOUT
  thn_apply_res #(
      .NUM_RANKS(NUM_RANKS)
  ) u_res (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_res_sel   (i_res_sel),
      .i_code      (live_code),
      .i_left      (live_left),
      .i_right     (live_right),
      .i_two_region(live_two_region),
      .i_rd_vref   (live_rd_vref),
      .i_wr_vref   (o_wr_vref),
      .i_gate_code (live_gate_code),
      .i_rd_lat    (live_rd_lat),
      .i_wck_code  (live_wck_code),
      .i_ca_code   (live_ca_code),
      .o_res       (o_res)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_apply_commit_needs_bus :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> i_bus_held)
  else $error("thn_apply: commit while the bus is not held, ignored");

  thn_apply_codes_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !commit && !window && !i_row_load |=> $stable(
      live_code
  ) && $stable(
      live_left
  ) && $stable(
      live_right
  ) && $stable(
      o_wr_vref
  ) && $stable(
      live_rd_vref
  ))
  else $error("thn_apply: live state changed outside a commit, window or row load");

  thn_apply_phyupd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_phyupd_req && !i_phyupd_ack |=> o_phyupd_req)
  else $error("thn_apply: o_phyupd_req dropped before its acknowledge");

  thn_apply_phyupd_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_phyupd_req && i_phyupd_ack |-> ##[1:4] !o_phyupd_req)
  else $error("thn_apply: o_phyupd_req held more than 4 cycles after the grant");

  thn_apply_phyupd_raise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_phyupd_req
  ) |-> !$past(
      i_phyupd_ack
  ) && !$past(
      i_lp_active
  ) && !$past(
      i_seq_busy
  ))
  else $error("thn_apply: o_phyupd_req raised under an acknowledge, low power or training");

  thn_apply_ctrlupd_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_ctrlupd_ack
  ) && !o_swap_req |-> ##[1:4] !o_ctrlupd_ack)
  else $error("thn_apply: o_ctrlupd_ack of an update held more than 4 cycles");

  // The swap time is the set-point store's, checked here at the handshake
  thn_apply_switch_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_ctrlupd_ack
  ) && o_swap_req |-> ##[1:SWITCH_LIMIT] !o_ctrlupd_ack)
  else $error("thn_apply: switch acknowledge held more than 200 cycles");

  thn_apply_swap_with_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_ctrlupd_ack
  ) |-> o_swap_req == ($past(
      i_ctrlupd_fsp
  ) != $past(
      i_live_fsp
  )))
  else $error("thn_apply: swap request does not match the set point of the acknowledge");

  thn_apply_untrained_no_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_swap_req && !i_fsp_valid[o_swap_fsp] |-> !i_row_load)
  else $error("thn_apply: row loaded during a switch to an untrained set point");

  thn_apply_no_load_in_traffic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_row_load |-> o_swap_req || i_bus_held || i_hold)
  else $error("thn_apply: row loaded outside a swap, a held bus or a restore");

  thn_apply_ctrlupd_raise :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_ctrlupd_ack
  ) |-> $past(
      i_ctrlupd_req
  ) && !$past(
      i_phyupd_ack
  ) && !$past(
      i_bus_held
  ) && !$past(
      i_hold
  ))
  else $error("thn_apply: o_ctrlupd_ack raised in a window, on a held bus or in a restore");

  // The port registers load one cycle after the window
  thn_apply_applied_after_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window |=> o_trk_applied.valid)
  else $error("thn_apply: window without its applied-step record");

  thn_apply_codes_show_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window |=> o_phyupd_req || o_ctrlupd_ack)
  else $error("thn_apply: new codes reached the ports after the window closed");

  thn_apply_window_in_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window |-> o_phyupd_req || o_ctrlupd_ack)
  else $error("thn_apply: pending steps applied outside a granted window");
`endif

endmodule
