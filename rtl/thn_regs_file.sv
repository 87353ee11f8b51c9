// Control, interrupt, status and result registers behind the register bridge.
module thn_regs_file
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Access from the bridge
    input  reg_sel_t        i_sel,
    input  logic            i_we,
    input  logic     [31:0] i_wdata,
    input  logic     [31:0] i_wmask,
    output logic     [31:0] o_rdata,
    output logic            o_settled, // result words follow the last RES_SEL write

    // Registers held by the bridge
    input logic        i_lock,
    input logic [31:0] i_cfg_rdata,

    // Control
    output logic        o_start,
    output logic        o_abort,
    output logic        o_resume,
    input  seq_status_t i_seq_status,

    // Results
    output res_sel_t                                o_res_sel,
    input  res_t                                    i_res,
    input  logic       [NUM_PINS-1:0][ERRCNT_W-1:0] i_err_cnt,
    input  logic                                    i_mrr_valid,
    input  logic       [         7:0]               i_mrr_data,
    input  fsp_t                                    i_live_fsp,
    input  logic       [ NUM_FSP-1:0]               i_fsp_valid,
    input  logic                                    i_ret_valid,
    input  logic                                    i_live_owned,
    input  hold_info_t                              i_hold_info,

    // Interrupts
    input  logic [NUM_INTR-1:0] i_intr_event,
    output logic [NUM_INTR-1:0] o_intr
);

  localparam int WORD_W = 32;
  localparam int ERRCNT_GROUPS = (NUM_PINS + 7) / 8;
  localparam int RES_SETTLE = 4;  // i_res follows o_res_sel after 3 cycles
  localparam int SETTLE_W = $clog2(RES_SETTLE + 1);
  localparam int HALF_W = 16;
  localparam logic [HALF_W-1:0] HALF_ONES = '1;
  localparam logic [HALF_W-1:0] HALF_ONES_LESS_ONE = HALF_ONES - 1'b1;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [NUM_INTR-1:0] intr_t;
  typedef logic [ERRCNT_W-1:0] errcnt_t;
  typedef errcnt_t [ERRCNT_GROUPS-1:0] errcnt_groups_t;
  typedef logic [HALF_W-1:0] half_t;

  function automatic margin_t margin_min(margin_t left, margin_t right);
    return (left < right) ? left : right;
  endfunction

  // DECLARATIONS
  word_t                         set_bits;
  word_t                         read_word;

  logic                          start_r;
  logic                          start_nxt;
  logic                          abort_r;
  logic                          abort_nxt;
  logic                          resume_r;
  logic                          resume_nxt;

  intr_t                         intr_state_r;
  intr_t                         intr_state_nxt;
  intr_t                         intr_enable_r;
  intr_t                         intr_enable_nxt;
  intr_t                         intr_clear;
  intr_t                         intr_test;
  intr_t                         intr_r;

  res_sel_t                      res_sel_r;
  res_sel_t                      res_sel_nxt;
  logic           [SETTLE_W-1:0] settle_r;
  logic           [SETTLE_W-1:0] settle_nxt;
  errcnt_groups_t                errcnt_group_r;
  logic           [         3:0] errcnt_group_sel_r;
  errcnt_t                       errcnt_r;

  logic                          busy_q_r;
  logic                          cycles_armed_r;
  logic                          cycles_armed_nxt;
  logic                          cycles_inc;
  logic                          start_accepted;
  half_t                         cycles_lo_r;
  half_t                         cycles_hi_r;
  logic                          cycles_lo_full_r;
  logic                          cycles_hi_full_r;

  logic           [         7:0] mrr_data_r;
  logic                          mrr_seen_r;

  assign set_bits = i_wdata & i_wmask;

  // Upper write bits reach no register here.
  logic unused_bits;
  assign unused_bits = ^set_bits[WORD_W-1:NUM_INTR];

  // READ MUX
  always_comb begin
    read_word = '0;
    case (i_sel)
      SEL_ID:           read_word = THN_ID_VALUE;
      SEL_STATUS: begin
        read_word[0]     = i_seq_status.busy;
        read_word[1]     = i_seq_status.bus_held;
        read_word[2]     = i_seq_status.aborted;
        read_word[3]     = i_lock;
        read_word[10:4]  = i_seq_status.entry;
        read_word[21:16] = i_seq_status.passed;
        read_word[25:24] = i_live_fsp;
        read_word[31:28] = i_fsp_valid;
      end
      SEL_LOCK:         read_word[0] = i_lock;
      SEL_INTR_STATE:   read_word[NUM_INTR-1:0] = intr_state_r;
      SEL_INTR_ENABLE:  read_word[NUM_INTR-1:0] = intr_enable_r;
      SEL_ERR_INFO: begin
        read_word[3:0]   = i_seq_status.err_cause;
        read_word[14:8]  = i_seq_status.err_entry;
        read_word[22:16] = i_seq_status.err_pin;
      end
      SEL_CFG:          read_word = i_cfg_rdata;
      SEL_RES_SEL: begin
        read_word[6:0] = res_sel_r.pin;
        read_word[8]   = res_sel_r.rank;
      end
      SEL_RES_CODE: begin
        read_word[9:0]   = i_res.rd_code;
        read_word[25:16] = i_res.wr_code;
      end
      SEL_RES_RD_WIN: begin
        read_word[6:0]   = i_res.rd_left;
        read_word[14:8]  = i_res.rd_right;
        read_word[22:16] = margin_min(i_res.rd_left, i_res.rd_right);
        read_word[24]    = i_res.two_region;
      end
      SEL_RES_WR_WIN: begin
        read_word[6:0]   = i_res.wr_left;
        read_word[14:8]  = i_res.wr_right;
        read_word[22:16] = margin_min(i_res.wr_left, i_res.wr_right);
      end
      SEL_RES_LANE: begin
        read_word[6:0]   = i_res.rd_vref;
        read_word[14:8]  = i_res.wr_vref;
        read_word[21:16] = i_res.rd_lat;
      end
      SEL_RES_LANE2: begin
        read_word[9:0]   = i_res.gate_code;
        read_word[19:10] = i_res.wck_code;
        read_word[29:20] = i_res.ca_code;
      end
      SEL_RES_ERRCNT:   read_word[ERRCNT_W-1:0] = errcnt_r;
      SEL_TRAIN_CYCLES: read_word = {cycles_hi_r, cycles_lo_r};
      SEL_MRR_DATA: begin
        read_word[7:0] = mrr_data_r;
        read_word[8]   = mrr_seen_r;
      end
      SEL_FSP_STATUS: begin
        read_word[1:0] = i_live_fsp;
        read_word[7:4] = i_fsp_valid;
        read_word[8]   = i_ret_valid;
        read_word[9]   = i_live_owned;
      end
      SEL_HOLD_INFO: begin
        read_word[2:0]   = i_hold_info.lane;
        read_word[8]     = i_hold_info.rank;
        read_word[23:16] = i_hold_info.count;
      end
      default:          read_word = '0;
    endcase
  end

  // CONTROL, INTERRUPT AND RESULT SELECT WRITES
  always_comb begin
    start_nxt       = 1'b0;
    abort_nxt       = 1'b0;
    resume_nxt      = 1'b0;
    intr_enable_nxt = intr_enable_r;
    intr_clear      = '0;
    intr_test       = '0;
    res_sel_nxt     = res_sel_r;

    if (i_we) begin
      case (i_sel)
        SEL_CTRL: begin
          start_nxt  = set_bits[0];
          abort_nxt  = set_bits[1];
          resume_nxt = set_bits[2];
        end
        SEL_INTR_STATE: intr_clear = set_bits[NUM_INTR-1:0];
        SEL_INTR_ENABLE: begin
          intr_enable_nxt = (intr_enable_r & ~i_wmask[NUM_INTR-1:0]) | set_bits[NUM_INTR-1:0];
        end
        SEL_INTR_TEST:  intr_test = set_bits[NUM_INTR-1:0];
        SEL_RES_SEL: begin
          res_sel_nxt.pin  = i_wmask[0] ? i_wdata[6:0] : res_sel_r.pin;
          res_sel_nxt.rank = i_wmask[8] ? i_wdata[8] : res_sel_r.rank;
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r       <= 1'b0;
      abort_r       <= 1'b0;
      resume_r      <= 1'b0;
      intr_enable_r <= '0;
      res_sel_r     <= '0;
    end else begin
      start_r       <= start_nxt;
      abort_r       <= abort_nxt;
      resume_r      <= resume_nxt;
      intr_enable_r <= intr_enable_nxt;
      res_sel_r     <= res_sel_nxt;
    end
  end

  // INTERRUPTS
  // An event in the cycle of a clear wins, so no event is lost.
  assign intr_state_nxt = (intr_state_r & ~intr_clear) | intr_test | i_intr_event;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      intr_state_r <= '0;
      intr_r       <= '0;
    end else begin
      intr_state_r <= intr_state_nxt;
      intr_r       <= intr_state_nxt & intr_enable_nxt;
    end
  end

  // RESULT SELECT AND ERROR COUNT MUX
  assign settle_nxt = (res_sel_nxt != res_sel_r) ? SETTLE_W'(RES_SETTLE)
      : (settle_r != '0) ? settle_r - 1'b1 : settle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= SETTLE_W'(RES_SETTLE);
    end else begin
      settle_r <= settle_nxt;
    end
  end

  // Eight pins per group first, then across the nine groups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      errcnt_group_r     <= '0;
      errcnt_group_sel_r <= '0;
      errcnt_r           <= '0;
    end else begin
      for (int group = 0; group < ERRCNT_GROUPS; group++) begin
        errcnt_group_r[group] <= i_err_cnt[group*8+int'(res_sel_r.pin[2:0])];
      end
      errcnt_group_sel_r <= res_sel_r.pin[6:3];
      errcnt_r           <= errcnt_group_r[errcnt_group_sel_r];
    end
  end

  // TRAINING CYCLE COUNTER
  // The halves are carried through registered full flags, which keeps each
  // stage to one 16-bit add while the count stays exact in every cycle.
  assign start_accepted = start_r && !i_seq_status.busy;
  assign cycles_armed_nxt = start_accepted ? 1'b1
      : (busy_q_r && !i_seq_status.busy) ? 1'b0 : cycles_armed_r;
  assign cycles_inc = cycles_armed_r && i_seq_status.busy && !(cycles_lo_full_r && cycles_hi_full_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_q_r         <= 1'b0;
      cycles_armed_r   <= 1'b0;
      cycles_lo_r      <= '0;
      cycles_hi_r      <= '0;
      cycles_lo_full_r <= 1'b0;
      cycles_hi_full_r <= 1'b0;
    end else begin
      busy_q_r       <= i_seq_status.busy;
      cycles_armed_r <= cycles_armed_nxt;
      if (start_accepted) begin
        cycles_lo_r      <= '0;
        cycles_hi_r      <= '0;
        cycles_lo_full_r <= 1'b0;
        cycles_hi_full_r <= 1'b0;
      end else if (cycles_inc) begin
        cycles_lo_r      <= cycles_lo_r + 1'b1;
        cycles_lo_full_r <= (cycles_lo_r == HALF_ONES_LESS_ONE);
        if (cycles_lo_full_r) begin
          cycles_hi_r      <= cycles_hi_r + 1'b1;
          cycles_hi_full_r <= (cycles_hi_r == HALF_ONES_LESS_ONE);
        end
      end
    end
  end

  // MODE-REGISTER READ CAPTURE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrr_data_r <= '0;
      mrr_seen_r <= 1'b0;
    end else if (i_mrr_valid) begin
      mrr_data_r <= i_mrr_data;
      mrr_seen_r <= 1'b1;
    end
  end

  // OUTPUTS
  assign o_rdata   = read_word;
  assign o_settled = settle_r == '0;
  assign o_start   = start_r;
  assign o_abort   = abort_r;
  assign o_resume  = resume_r;
  assign o_res_sel = res_sel_r;
  assign o_intr    = intr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_regs_file_ctrl_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_start || o_abort || o_resume) |=> !(o_start || o_abort || o_resume));

  thn_regs_file_intr_event_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_intr_event != '0) |=> ((intr_state_r & $past(
      i_intr_event
  )) == $past(
      i_intr_event
  )));

  thn_regs_file_intr_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_intr == (intr_state_r & intr_enable_r));
`endif

endmodule
