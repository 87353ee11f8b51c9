// Shared sizes, formats and records of the Thornbill-PHY training block.
package thn_pkg;

  // SIZES
  localparam int NUM_CHANNELS = 4;
  localparam int NUM_LANES = 8;
  localparam int PINS_PER_LANE = 9;  // DQ0..DQ7, then DMI
  localparam int NUM_PINS = NUM_LANES * PINS_PER_LANE;
  localparam int UI_PER_CYCLE = 16;
  localparam int LANE_BITS = PINS_PER_LANE * UI_PER_CYCLE;
  localparam int MAX_RANKS = 2;
  localparam int NUM_FSP = 4;
  localparam int NUM_PROFILES = 4;

  localparam int CODE_W = 10;
  localparam int COARSE_W = 4;
  localparam int FINE_W = 6;
  localparam int VREF_W = 7;
  localparam int MARGIN_W = 7;
  localparam int RDLAT_W = 6;
  localparam int CA_FRAME_W = 28;
  localparam int CS_W = 2;  // one CS bit per CK of the frame
  localparam int PRBS_W = 31;  // widest LFSR

  localparam int TBL_DEPTH = 128;
  localparam int TBL_IDX_W = 7;
  localparam int TBL_W = 128;
  localparam int TAG_W = 8;
  localparam int ERRCNT_W = 16;
  localparam int MAX_COARSE_POINTS = 32;
  localparam int FINE_PASSES_W = 5;  // edge sums are sized for 2**FINE_PASSES_W fine delay passes
  localparam int FINE_FIELD_W = 3;  // fine passes field of a profile
  localparam int EDGE_W = CODE_W + 2;  // signed, a fine edge lies one code beyond either end
  localparam int EDGE_SUM_W = EDGE_W + FINE_PASSES_W;

  localparam logic [CODE_W-1:0] CODE_MAX = '1;
  localparam logic [VREF_W-1:0] VREF_MAX = '1;

  // SCALAR TYPES
  typedef logic [CODE_W-1:0] code_t;  // {UI[3:0], fine[5:0]}, one linear number
  typedef logic [VREF_W-1:0] vref_t;
  typedef logic [MARGIN_W-1:0] margin_t;
  typedef logic signed [EDGE_W-1:0] edge_t;
  typedef logic signed [EDGE_SUM_W-1:0] edge_sum_t;  // window edge summed over the fine passes
  typedef logic [RDLAT_W-1:0] rdlat_t;
  typedef logic [$clog2(MAX_RANKS)-1:0] rank_t;
  typedef logic [$clog2(NUM_LANES)-1:0] lane_t;
  typedef logic [$clog2(NUM_PINS)-1:0] pin_t;
  typedef logic [$clog2(NUM_CHANNELS)-1:0] chan_t;
  typedef logic [$clog2(NUM_FSP)-1:0] fsp_t;
  typedef logic [TBL_IDX_W-1:0] tbl_idx_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [CA_FRAME_W-1:0] ca_frame_t;
  typedef logic [LANE_BITS-1:0] lane_data_t;  // bit (ui * 9 + pin)
  typedef logic [NUM_LANES-1:0] lane_mask_t;
  typedef logic [NUM_PINS-1:0] pin_mask_t;

  // STEP KINDS
  typedef enum logic [3:0] {
    STEP_END      = 4'd0,
    STEP_CMD      = 4'd1,
    STEP_MRR      = 4'd2,
    STEP_WAIT     = 4'd3,
    STEP_SAVE     = 4'd4,
    STEP_CA_TRAIN = 4'd5,
    STEP_WCK_LVL  = 4'd6,
    STEP_GATE     = 4'd7,
    STEP_RD_LAT   = 4'd8,
    STEP_RD_EYE   = 4'd9,
    STEP_WR_EYE   = 4'd10
  } step_kind_e;

  // Bit positions of the dependency mask and of the passed-step record
  localparam int DEP_CA_TRAIN = 0;
  localparam int DEP_WCK_LVL = 1;
  localparam int DEP_GATE = 2;
  localparam int DEP_RD_LAT = 3;
  localparam int DEP_RD_EYE = 4;
  localparam int DEP_WR_EYE = 5;
  localparam int DEP_W = 6;

  // Operand sources for the deposit into a CA frame
  typedef enum logic [2:0] {
    OP_NONE        = 3'd0,
    OP_WVREF_LO    = 3'd1,  // committed DRAM write Vref, even lane of the channel
    OP_WVREF_HI    = 3'd2,  // committed DRAM write Vref, odd lane of the channel
    OP_TRIAL_WV_LO = 3'd3,  // trial write Vref of a write-eye row, even lane
    OP_TRIAL_WV_HI = 3'd4   // trial write Vref of a write-eye row, odd lane
  } op_src_e;

  // Destination of a mode-register read result
  typedef enum logic [1:0] {
    MRR_TO_REG    = 2'd0,
    MRR_TO_OSC_LO = 2'd1,
    MRR_TO_OSC_HI = 2'd2,
    MRR_TO_RSVD   = 2'd3
  } mrr_dst_e;

  // Patterns
  typedef enum logic [3:0] {
    PAT_RDC     = 4'd0,
    PAT_PRBS7   = 4'd1,
    PAT_PRBS15  = 4'd2,
    PAT_PRBS23  = 4'd3,
    PAT_PRBS31  = 4'd4,
    PAT_WALK1   = 4'd5,
    PAT_WALK0   = 4'd6,
    PAT_FIXED   = 4'd7,
    PAT_ADDRESS = 4'd8
  } pattern_e;

  // LFSR length of a PRBS pattern
  typedef logic [1:0] prbs_len_t;
  localparam prbs_len_t PRBS_LEN_7 = 2'd0;
  localparam prbs_len_t PRBS_LEN_15 = 2'd1;
  localparam prbs_len_t PRBS_LEN_23 = 2'd2;
  localparam prbs_len_t PRBS_LEN_31 = 2'd3;

  // ADDRESS PATTERN
  localparam int CA_BITS = 7;
  localparam int CA_GROUPS = CA_FRAME_W / CA_BITS;
  localparam int NUM_ADDRESS_FRAMES = 16;

  // Group g of frame k walks a one over CA bit (k + g) mod 7, inverted on odd groups
  function automatic ca_frame_t address_frame(int index);
    ca_frame_t frame;
    for (int group = 0; group < CA_GROUPS; group++) begin
      for (int ca = 0; ca < CA_BITS; ca++) begin
        frame[group*CA_BITS+ca] = (ca == (index + group) % CA_BITS) ^ group[0];
      end
    end
    return frame;
  endfunction

  // Error causes
  typedef enum logic [3:0] {
    CAUSE_NONE        = 4'd0,
    CAUSE_RD_TIMEOUT  = 4'd1,
    CAUSE_MRR_TIMEOUT = 4'd2,
    CAUSE_ILLEGAL     = 4'd3,
    CAUSE_DEP_UNMET   = 4'd4,
    CAUSE_NO_WINDOW   = 4'd5,
    CAUSE_PROFILE     = 4'd6,
    CAUSE_ABORT_FW    = 4'd7,
    CAUSE_ABORT_FSP   = 4'd8,
    CAUSE_UNSUPPORTED = 4'd9,
    CAUSE_STRAY_READ  = 4'd10
  } cause_e;

  // Sequencer states, shared by the run control and the table walk
  typedef enum logic [3:0] {
    SEQ_IDLE    = 4'd0,
    SEQ_SAVE    = 4'd1,   // SAVE entry, or the save before a retrain
    SEQ_REQ     = 4'd2,   // borrowing the command bus
    SEQ_FETCH   = 4'd3,
    SEQ_LOAD    = 4'd4,
    SEQ_DECODE  = 4'd5,
    SEQ_PREP    = 4'd6,   // deposit count, second stage
    SEQ_FRAME   = 4'd7,
    SEQ_GAP     = 4'd8,   // wait after the last frame, next entry fetched
    SEQ_WAIT    = 4'd9,
    SEQ_SEARCH  = 4'd10,
    SEQ_DRAIN   = 4'd11,
    SEQ_RELOAD  = 4'd12,
    SEQ_RELEASE = 4'd13
  } seq_state_e;

  // SEQUENCE TABLE ENTRY, 128 bits, word 0 at the bottom
  typedef struct packed {
    // word 3
    logic             rsvd3;
    logic [1:0]       mrr_dst;
    tbl_idx_t         exit_idx;
    logic [5:0]       data_lat;   // cycles from the frame to write data or raw capture
    logic [15:0]      wait_cyc;   // cycles from the frame to the next entry
    // word 2
    logic [3:0]       rsvd2;
    ca_frame_t        aux;        // deposit mask, or the write frame of a write-eye step
    // word 1
    logic             rsvd1;
    logic [2:0]       op_src;
    ca_frame_t        frame;
    // word 0
    logic [1:0]       cs_ck;
    logic [1:0]       profile;
    logic [3:0]       bursts;
    logic [3:0]       pattern;
    logic [DEP_W-1:0] dep_mask;
    lane_mask_t       lane_mask;
    logic [1:0]       rank_mask;
    logic [3:0]       kind;
  } tbl_entry_t;

  // SEARCH PROFILE
  typedef struct packed {
    logic [FINE_FIELD_W-1:0] fine_passes;   // read and write eye, 2**n fine delay passes
    code_t                   gate_offset;   // gate step only, added to the preamble edge
    tbl_idx_t                vref_set_idx;  // write eye only
    logic [7:0]              settle;
    margin_t                 min_margin;
    logic [5:0]              vref_count;
    logic [3:0]              vref_step;
    vref_t                   vref_start;
    logic [5:0]              dly_count;
    logic [5:0]              dly_step;
    code_t                   dly_start;
  } profile_t;

  // ACTIVE CONFIGURATION (shadow copy held by thn_regs)
  typedef struct packed {
    profile_t [NUM_PROFILES-1:0] profile;
    logic [NUM_LANES-1:0][30:0]  prbs_seed;
    logic [15:0]                 fixed_pattern;
    logic [8:0]                  fixed_invert;
    logic [15:0]                 dm_pattern;
    logic [1:0]                  dmi_mode;         // 0 data, 1 DBI flag, 2 data mask
    logic [15:0]                 rdc_pattern;
    logic [8:0]                  rdc_invert;
    tbl_idx_t                    retrain_idx;
    tbl_idx_t                    remeasure_idx;
    tbl_idx_t                    osc_read_idx;
    tbl_idx_t                    osc_start_idx;
    logic [3:0]                  nudge_dist;       // fine steps left to the re-measured center
    logic [23:0]                 nudge_interval;   // periodic re-measure, 0 is off
    logic [11:0]                 osc_retrain_thr;
    logic [7:0]                  osc_step_thr;
    logic [15:0]                 osc_run;
    logic [15:0]                 osc_interval;
    logic                        retrain_en;
    logic                        osc_en;
    logic                        inband_en;
    logic [7:0]                  el_hyst;
    logic [7:0]                  el_thr;
    logic [5:0]                  guard;
    logic [15:0]                 upd_age;
    logic [3:0][7:0]             upd_bound;        // window bound in cycles, per update type
    logic [1:0]                  upd_type;
    logic [3:0]                  collapse_thr;
    logic [15:0]                 rd_timeout;
    tbl_idx_t                    start_idx;
  } cfg_t;

  // UNIT RECORDS

  // Running step, from thn_seq to the search and data-path units
  typedef struct packed {
    logic       remeasure;  // read-eye entry run as a re-measure inside its sub-sequence
    tbl_idx_t   entry;
    logic [1:0] profile;
    logic [3:0] bursts;
    logic [3:0] pattern;
    lane_mask_t lane_mask;
    rank_t      rank;
    logic [3:0] kind;
  } step_t;

  // Pattern of the running step, decoded once by thn_patgen for its lanes
  typedef struct packed {
    logic      address;    // CA training, address frames on the expected path
    logic      rdc;
    logic      known;      // every pattern but the address pattern
    logic      prbs;
    prbs_len_t prbs_len;
    logic      walk;
    logic      walk_zero;
    logic      dbi;
    logic      data_mask;
  } pat_mode_t;

  // One issued read burst, thn_seq to thn_cmp and thn_patgen
  typedef struct packed {
    logic       capture;    // the beat returns as a raw capture, not a read burst
    logic       last;       // last burst of the point
    tag_t       tag;
    lane_mask_t lane_mask;
  } rd_issue_t;

  // Voted result of one point, thn_cmp to the search units
  typedef struct packed {
    lane_mask_t preamble;   // preamble detect of each lane, voted like the pins
    lane_mask_t lane_pass;
    pin_mask_t  pass;
    tag_t       tag;
  } point_res_t;

  // Eye search state, thn_eye_ctrl to thn_eye_coarse
  typedef enum logic [4:0] {
    EYE_IDLE,
    EYE_CHECK,
    EYE_ROW_START,
    EYE_VSET_ROW,
    EYE_ROW_REQ,
    EYE_ROW_WAIT,
    EYE_SCAN_START,
    EYE_SCAN,
    EYE_LONE_REQ,
    EYE_LONE_WAIT,
    EYE_SCORE,
    EYE_NEXT_ROW,
    EYE_WINDOW,
    EYE_SPAN,
    EYE_LEFT_SETUP,
    EYE_VSET_FINE,
    EYE_LEFT_REQ,
    EYE_LEFT_WAIT,
    EYE_RIGHT_SETUP,
    EYE_RIGHT_REQ,
    EYE_RIGHT_WAIT,
    EYE_CENTER
  } eye_state_e;

  // Tracker commands of the eye search, thn_eye_ctrl to the pins and lanes
  typedef struct packed {
    logic [MAX_COARSE_POINTS-1:0] row_sel;
    logic                         row_write;
    logic                         scan_clear;
    logic                         scan_advance;
    logic                         scan_first;
    logic                         scan_last;
    logic                         lone_write;
    logic                         code_load;
    code_t                        code;
    code_t                        prev_code;
    logic                         remeasure;
    logic                         setup;
    logic                         setup_right;
    logic                         setup_first;    // setup of the first fine pass
    logic                         setup_move;     // points follow, the setup moves the code
    logic                         setup_hold;     // pins stop summing, the lane choice is made
    logic                         setup_measure;  // first pass that measures the lane edges
    logic [2:0]                   pass_shift;     // edge weight of one pass, 2**pass_shift
    code_t                        setup_offset;   // span start less the coarse run end
    code_t                        setup_low;      // run ends below this start the span at 0
    code_t                        setup_high;     // run ends above this start the span at setup_top
    code_t                        setup_top;
    logic                         left_result;
    logic                         right_result;
    logic                         result_last;    // last point of a scan, the code stays
  } eye_cmd_t;

  // Targets of the trial override and of a commit
  typedef enum logic [2:0] {
    TGT_RD   = 3'd0,  // read code per pin and read Vref per lane
    TGT_WR   = 3'd1,  // write code per pin and DRAM write Vref per lane
    TGT_GATE = 3'd2,  // gate code per lane in code[lane * 9]
    TGT_LAT  = 3'd3,  // read latency per lane in code[lane * 9][5:0]
    TGT_WCK  = 3'd4,  // WCK-to-CK code per lane in code[lane * 9]
    TGT_CA   = 3'd5   // CA code per channel in code[channel * 18]
  } target_e;

  typedef struct packed {
    vref_t [NUM_LANES-1:0] vref;
    code_t [NUM_PINS-1:0]  code;
    lane_mask_t            lane_mask;
    rank_t                 rank;
    logic [2:0]            target;
    logic                  en;
  } override_t;

  typedef struct packed {
    logic [NUM_PINS-1:0]    two_region;
    margin_t [NUM_PINS-1:0] win_right;   // right margin around the new code
    margin_t [NUM_PINS-1:0] win_left;    // left margin around the new code
    vref_t [NUM_LANES-1:0]  vref;
    code_t [NUM_PINS-1:0]   code;
    lane_mask_t             lane_mask;
    rank_t                  rank;
    logic                   win_only;    // re-measure: windows replaced, codes kept
    logic [2:0]             target;
  } commit_t;

  // Window distances around a live code, one bit wider than a saved margin
  localparam int SPAN_W = MARGIN_W + 1;
  typedef logic [SPAN_W-1:0] span_t;

  // Tracking steps applied in an update window, thn_apply to thn_drift.
  // Index [rank][kind][pin], kind 0 read and 1 write.
  typedef struct packed {
    logic [MAX_RANKS-1:0][1:0][NUM_PINS-1:0] up;
    logic [MAX_RANKS-1:0][1:0][NUM_PINS-1:0] down;
    logic                                    valid;
  } trk_applied_t;

  // Last hold event of the nudge, with the hold events since reset (HOLD_INFO)
  typedef struct packed {
    logic [7:0] count;  // saturating
    rank_t      rank;
    lane_t      lane;
  } hold_info_t;

  // SET-POINT ROWS
  // Each (set point, rank, lane) owns a code row and a window row of the
  // set-point SRAM. The oscillator baseline is DQI in the even lane of a
  // channel and DQO in the odd lane.
  localparam int OSC_W = 16;
  typedef logic [OSC_W-1:0] osc_t;

  // Steps an oscillator owes beyond the one in flight, up positive
  localparam int FURTHER_W = 5;
  localparam int FURTHER_MAX = 15;
  typedef logic signed [FURTHER_W-1:0] further_t;

  typedef struct packed {
    logic                      osc_valid;
    osc_t                      osc_base;
    logic [PINS_PER_LANE-1:0]  two_region;
    vref_t                     wr_vref;
    code_t                     ca_code;     // of the lane's channel
    code_t                     wck_code;
    rdlat_t                    rd_lat;
    code_t                     gate_code;
    vref_t                     rd_vref;
    code_t [PINS_PER_LANE-1:0] wr_code;
    code_t [PINS_PER_LANE-1:0] rd_code;
  } fsp_code_row_t;

  typedef struct packed {
    margin_t [PINS_PER_LANE-1:0] wr_right;
    margin_t [PINS_PER_LANE-1:0] wr_left;
    margin_t [PINS_PER_LANE-1:0] rd_right;
    margin_t [PINS_PER_LANE-1:0] rd_left;
  } fsp_win_row_t;

  typedef struct packed {
    fsp_win_row_t  win;
    fsp_code_row_t code;
  } lane_state_t;

  typedef struct packed {
    rank_t rank;
    lane_t lane;
  } row_sel_t;

  localparam int FSP_ROW_W = 256;

  // Result readout select and record (registered mux in thn_apply)
  typedef struct packed {
    rank_t rank;
    pin_t  pin;
  } res_sel_t;

  typedef struct packed {
    logic    two_region;
    margin_t wr_right;
    margin_t wr_left;
    margin_t rd_right;
    margin_t rd_left;
    code_t   wr_code;
    code_t   rd_code;
    code_t   ca_code;
    code_t   wck_code;
    rdlat_t  rd_lat;
    code_t   gate_code;
    vref_t   wr_vref;
    vref_t   rd_vref;
  } res_t;

  // Sequencer status, thn_seq to thn_regs
  typedef struct packed {
    logic [DEP_W-1:0] passed;
    pin_t             err_pin;
    tbl_idx_t         err_entry;
    logic [3:0]       err_cause;
    tbl_idx_t         entry;
    logic             aborted;    // stopped by an abort, resume allowed
    logic             bus_held;
    logic             busy;
  } seq_status_t;

  // MRR values in flight, in frame order
  localparam int MRR_DEPTH = 8;
  localparam int MRR_BEAT_W = 4;  // beats owed per lane, up to 15
  localparam int MRR_TIME_W = 18;  // time base of the deadlines, 4 x the largest timeout

  typedef struct packed {
    lane_t                 lane;
    rank_t                 rank;
    logic [1:0]            dst;
    tbl_idx_t              entry;
    logic [MRR_BEAT_W-1:0] beat;      // number of the frame's beat on its lane
    logic [MRR_TIME_W-1:0] deadline;
    logic                  got;
    logic [7:0]            data;
  } mrr_value_t;

  // INTERRUPTS
  localparam int INTR_SEQ_DONE = 0;
  localparam int INTR_SEQ_ERROR = 1;
  localparam int INTR_RETRAIN = 2;
  localparam int INTR_CFG_ERROR = 3;
  localparam int INTR_FSP_UNTRAINED = 4;
  localparam int NUM_INTR = 5;

  // REGISTER MAP (byte offsets)
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_LOCK = 12'h00C;
  localparam logic [11:0] REG_INTR_STATE = 12'h010;
  localparam logic [11:0] REG_INTR_ENABLE = 12'h014;
  localparam logic [11:0] REG_INTR_TEST = 12'h018;
  localparam logic [11:0] REG_ERR_INFO = 12'h01C;
  localparam logic [11:0] REG_SEQ_CFG = 12'h020;
  localparam logic [11:0] REG_SUBSEQ = 12'h024;
  localparam logic [11:0] REG_UPD_CFG = 12'h028;
  localparam logic [11:0] REG_UPD_BOUND = 12'h02C;
  localparam logic [11:0] REG_TRACK_CFG = 12'h030;
  localparam logic [11:0] REG_OSC_CFG = 12'h034;
  localparam logic [11:0] REG_OSC_THR = 12'h038;
  localparam logic [11:0] REG_LP_CFG = 12'h03C;
  localparam logic [11:0] REG_RDC_CFG = 12'h040;
  localparam logic [11:0] REG_PAT_CFG = 12'h044;
  localparam logic [11:0] REG_FIXED_CFG = 12'h048;
  localparam logic [11:0] REG_NUDGE_CFG = 12'h04C;
  localparam logic [11:0] REG_PRBS_SEED0 = 12'h060;  // eight words, one per lane
  localparam logic [11:0] REG_PROFILE0 = 12'h080;  // four profiles of 16 bytes
  localparam logic [11:0] REG_RES_SEL = 12'h100;
  localparam logic [11:0] REG_RES_CODE = 12'h104;
  localparam logic [11:0] REG_RES_RD_WIN = 12'h108;
  localparam logic [11:0] REG_RES_WR_WIN = 12'h10C;
  localparam logic [11:0] REG_RES_LANE = 12'h110;
  localparam logic [11:0] REG_RES_LANE2 = 12'h114;
  localparam logic [11:0] REG_RES_ERRCNT = 12'h118;
  localparam logic [11:0] REG_TRAIN_CYCLES = 12'h11C;
  localparam logic [11:0] REG_MRR_DATA = 12'h120;
  localparam logic [11:0] REG_FSP_STATUS = 12'h124;
  localparam logic [11:0] REG_HOLD_INFO = 12'h128;
  localparam logic [11:0] REG_TABLE_BASE = 12'h800;  // 128 entries of 16 bytes

  localparam logic [31:0] THN_ID_VALUE = 32'h5448_0100;

  // Decoded register of an access, thn_regs_core to thn_regs_file
  typedef logic [4:0] reg_sel_t;
  localparam reg_sel_t SEL_NONE = 5'd0;
  localparam reg_sel_t SEL_ID = 5'd1;
  localparam reg_sel_t SEL_CTRL = 5'd2;
  localparam reg_sel_t SEL_STATUS = 5'd3;
  localparam reg_sel_t SEL_LOCK = 5'd4;
  localparam reg_sel_t SEL_INTR_STATE = 5'd5;
  localparam reg_sel_t SEL_INTR_ENABLE = 5'd6;
  localparam reg_sel_t SEL_INTR_TEST = 5'd7;
  localparam reg_sel_t SEL_ERR_INFO = 5'd8;
  localparam reg_sel_t SEL_CFG = 5'd9;
  localparam reg_sel_t SEL_RES_SEL = 5'd10;
  localparam reg_sel_t SEL_RES_CODE = 5'd11;
  localparam reg_sel_t SEL_RES_RD_WIN = 5'd12;
  localparam reg_sel_t SEL_RES_WR_WIN = 5'd13;
  localparam reg_sel_t SEL_RES_LANE = 5'd14;
  localparam reg_sel_t SEL_RES_LANE2 = 5'd15;
  localparam reg_sel_t SEL_RES_ERRCNT = 5'd16;
  localparam reg_sel_t SEL_TRAIN_CYCLES = 5'd17;
  localparam reg_sel_t SEL_MRR_DATA = 5'd18;
  localparam reg_sel_t SEL_FSP_STATUS = 5'd19;
  localparam reg_sel_t SEL_TABLE = 5'd20;
  localparam reg_sel_t SEL_HOLD_INFO = 5'd21;

endpackage
