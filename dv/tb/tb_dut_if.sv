// Core-clock pins of the testbench, always with two ranks.
interface tb_dut_if;
  import thn_pkg::*;

  logic                                                       clk;
  logic                                                       rst_n;
  logic                                                       aon_rst_n;
  logic                                                       scan_mode;

  // PHY UPDATE
  logic                                                       phyupd_req;
  logic       [             1:0]                              phyupd_type;
  logic                                                       phyupd_ack;

  // CONTROLLER UPDATE
  logic                                                       ctrlupd_req;
  fsp_t                                                       ctrlupd_fsp;
  logic                                                       ctrlupd_ack;

  // LOW POWER
  logic                                                       lp_req;
  logic       [             3:0]                              lp_wakeup;
  logic                                                       lp_ack;

  // TRAINING COMMAND
  logic                                                       trn_req;
  logic                                                       trn_gnt;
  ca_frame_t  [NUM_CHANNELS-1:0]                              trn_ca;
  logic       [NUM_CHANNELS-1:0][    MAX_RANKS-1:0][CS_W-1:0] trn_cs;
  logic       [NUM_CHANNELS-1:0]                              trn_valid;

  // WRITE DATA AND RAW CAPTURE
  lane_data_t [   NUM_LANES-1:0]                              wr_data;
  lane_mask_t                                                 wr_en;
  lane_mask_t                                                 raw_req;

  // READ DATA
  lane_data_t [   NUM_LANES-1:0]                              rd_data;
  lane_mask_t                                                 rd_valid;
  lane_mask_t                                                 rd_capture;
  rank_t      [   NUM_LANES-1:0]                              rd_rank;
  logic       [   NUM_LANES-1:0][PINS_PER_LANE-1:0]           rd_early;
  logic       [   NUM_LANES-1:0][PINS_PER_LANE-1:0]           rd_late;
  lane_mask_t                                                 preamble;

  // CODES
  code_t      [   MAX_RANKS-1:0][     NUM_PINS-1:0]           rd_code;
  code_t      [   MAX_RANKS-1:0][     NUM_PINS-1:0]           wr_code;
  vref_t      [   MAX_RANKS-1:0][    NUM_LANES-1:0]           rd_vref;
  code_t      [   MAX_RANKS-1:0][    NUM_LANES-1:0]           gate_code;
  rdlat_t     [   MAX_RANKS-1:0][    NUM_LANES-1:0]           rd_lat;
  code_t      [   MAX_RANKS-1:0][    NUM_LANES-1:0]           wck_code;
  code_t      [   MAX_RANKS-1:0][ NUM_CHANNELS-1:0]           ca_code;

  // STATUS
  logic       [    NUM_INTR-1:0]                              intr;
  logic       [             5:0]                              clk_en;
endinterface
