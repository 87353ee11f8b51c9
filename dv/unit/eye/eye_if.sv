// Signals of one thn_eye instance, shared by the testbench classes.
interface eye_if
  import thn_pkg::*;
(
    input logic clk
);

  logic                                      rst_n;
  cfg_t                                      cfg;
  step_t                                     step;
  logic                                      step_start;
  logic                                      step_abort;
  logic                                      point_req;
  tag_t                                      point_tag;
  logic                                      point_valid;
  point_res_t                                point;
  logic                                      vref_set_req;
  vref_t      [NUM_LANES-1:0]                trial_wvref;
  logic                                      vref_set_done;
  code_t      [MAX_RANKS-1:0][ NUM_PINS-1:0] live_rd_code;
  span_t      [MAX_RANKS-1:0][ NUM_PINS-1:0] live_rd_left;
  span_t      [MAX_RANKS-1:0][ NUM_PINS-1:0] live_rd_right;
  vref_t      [MAX_RANKS-1:0][NUM_LANES-1:0] live_rd_vref;
  override_t                                 trial_override;
  logic                                      commit;
  commit_t                                   commit_data;
  logic                                      step_done;
  logic                                      step_ok;
  logic       [          3:0]                step_cause;
  pin_t                                      step_pin;
  logic                                      busy;

endinterface
