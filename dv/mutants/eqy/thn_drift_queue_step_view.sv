// thn_drift_queue as thn_apply and thn_drift read it: a step only where it names a code.
module thn_drift_queue_step_view
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  pin_mask_t [NUM_RANKS-1:0][1:0] i_set_up,
    input  pin_mask_t [NUM_RANKS-1:0][1:0] i_set_down,
    input  pin_mask_t [NUM_RANKS-1:0][1:0] i_clear,
    output logic                           o_step,
    output rank_t                          o_step_rank,
    output logic                           o_step_wr,
    output pin_mask_t                      o_step_up,
    output pin_mask_t                      o_step_down
);

  logic      trk_valid;
  rank_t     trk_rank;
  logic      trk_wr;
  pin_mask_t trk_up;
  pin_mask_t trk_down;
  logic      busy;

  thn_drift_queue #(
      .NUM_RANKS(NUM_RANKS)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_set_up   (i_set_up),
      .i_set_down (i_set_down),
      .i_clear    (i_clear),
      .o_trk_valid(trk_valid),
      .o_trk_rank (trk_rank),
      .o_trk_wr   (trk_wr),
      .o_trk_up   (trk_up),
      .o_trk_down (trk_down),
      .o_busy     (busy)
  );

  // A step that names no code changes no pending step, and the busy flag
  // feeds only a simulation monitor, so neither is shown.
  assign o_step      = trk_valid && (|trk_up || |trk_down);
  assign o_step_rank = o_step ? trk_rank : '0;
  assign o_step_wr   = o_step && trk_wr;
  assign o_step_up   = o_step ? trk_up : '0;
  assign o_step_down = o_step ? trk_down : '0;

endmodule
