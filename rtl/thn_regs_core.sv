// Core half of the register bridge, with the lock and the table window.
module thn_regs_core
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_bridge_rst_n, // APB reset crossed into i_clk

    // Bridge
    input  logic        i_req,
    input  logic        i_cmd_write,
    input  logic [11:0] i_cmd_addr,
    input  logic [31:0] i_cmd_wdata,
    input  logic [ 3:0] i_cmd_strb,
    output logic        o_ack,
    output logic [31:0] o_rsp_rdata,
    output logic        o_rsp_err,

    input logic i_core_hold,

    // Restore after a power collapse
    input  logic i_cfg_restore,
    input  cfg_t i_cfg_restore_data,
    input  logic i_lock_restore,
    output cfg_t o_cfg_image,

    // Configuration and control
    output cfg_t        o_cfg,
    output logic        o_lock,
    output logic        o_start,
    output logic        o_abort,
    output logic        o_resume,
    input  seq_status_t i_seq_status,

    // Sequence table window
    output logic                 o_tbl_req,
    output logic                 o_tbl_we,
    output tbl_idx_t             o_tbl_addr,
    output logic     [TBL_W-1:0] o_tbl_wdata,
    input  logic                 i_tbl_ack,
    input  logic                 i_tbl_err,
    input  logic     [TBL_W-1:0] i_tbl_rdata,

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
  localparam int TBL_WORDS = TBL_W / WORD_W;
  localparam logic [1:0] TBL_LAST_WORD = 2'd3;
  localparam logic [6:0] PIN_LAST = 7'(NUM_PINS - 1);

  typedef logic [WORD_W-1:0] word_t;
  typedef word_t [TBL_WORDS-1:0] tbl_words_t;

  typedef enum logic [2:0] {
    B_IDLE,
    B_DECODE,
    B_EXEC,
    B_TABLE,
    B_RESP,
    B_ACK
  } bridge_state_e;

  // DECLARATIONS
  logic                      req_s;

  bridge_state_e             state_r;
  bridge_state_e             state_nxt;
  logic                      abandon_r;
  logic                      abandon_nxt;
  logic                      ack_r;
  logic                      ack_nxt;
  reg_sel_t                  sel_r;
  reg_sel_t                  sel_nxt;
  logic                      err_r;
  logic                      err_nxt;
  word_t                     read_word_r;
  word_t                     read_word_nxt;

  // Held command and response, without reset. The response in particular
  // must not change under a core reset, because the APB side may still be
  // sampling it in the cycle the reset begins.
  logic                      cmd_write_r;
  logic          [     11:0] cmd_addr_r;
  word_t                     cmd_wdata_r;
  logic          [      3:0] cmd_strb_r;
  word_t                     rsp_rdata_r;
  logic                      rsp_err_r;
  logic                      capture;
  logic                      respond;

  word_t                     strb_mask;
  word_t                     set_bits;
  logic                      settled;
  logic                      is_read_only;
  logic                      is_locked_class;
  logic                      is_result;
  logic                      pin_refused;
  logic                      exec_err;
  logic                      do_write;

  logic                      cfg_hit;
  word_t                     cfg_rdata;
  logic                      cfg_we;
  logic                      lock_r;
  logic                      lock_nxt;

  tbl_words_t                staging_r;
  tbl_words_t                staging_nxt;
  tbl_words_t                staging_merged;
  tbl_words_t                tbl_rdata_words;
  logic                      tbl_req_r;
  logic                      tbl_req_nxt;
  logic                      tbl_we_r;
  tbl_idx_t                  tbl_addr_r;
  logic          [TBL_W-1:0] tbl_wdata_r;
  logic                      tbl_issue;

  // REQUEST SYNCHRONIZER
  // The request and the acknowledge follow the APB reset, not the core
  // reset. An acknowledge given before a core reset then stays visible
  // until the APB side has seen it, so a carried-out access is never
  // reported as refused.
  thn_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_bridge_rst_n),
      .i_d    (i_req),
      .o_q    (req_s)
  );

  // CONFIGURATION WORDS
  assign cfg_we = do_write && (sel_r == SEL_CFG);

  thn_regs_cfg u_cfg (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_addr (cmd_addr_r),
      .o_hit  (cfg_hit),
      .o_rdata(cfg_rdata),
      .i_we   (cfg_we),
      .i_wdata(cmd_wdata_r),
      .i_wmask(strb_mask),
      .i_restore(i_cfg_restore),
      .i_restore_data(i_cfg_restore_data),
      .i_busy (i_seq_status.busy),
      .o_cfg  (o_cfg),
      .o_cfg_image(o_cfg_image)
  );

  // ADDRESS DECODE
  always_comb begin
    sel_nxt = SEL_NONE;
    if (cmd_addr_r[1:0] != 2'b00) begin
      sel_nxt = SEL_NONE;
    end else if (cmd_addr_r[11] == REG_TABLE_BASE[11]) begin
      sel_nxt = SEL_TABLE;
    end else if (cfg_hit) begin
      sel_nxt = SEL_CFG;
    end else begin
      case (cmd_addr_r)
        REG_ID:           sel_nxt = SEL_ID;
        REG_CTRL:         sel_nxt = SEL_CTRL;
        REG_STATUS:       sel_nxt = SEL_STATUS;
        REG_LOCK:         sel_nxt = SEL_LOCK;
        REG_INTR_STATE:   sel_nxt = SEL_INTR_STATE;
        REG_INTR_ENABLE:  sel_nxt = SEL_INTR_ENABLE;
        REG_INTR_TEST:    sel_nxt = SEL_INTR_TEST;
        REG_ERR_INFO:     sel_nxt = SEL_ERR_INFO;
        REG_RES_SEL:      sel_nxt = SEL_RES_SEL;
        REG_RES_CODE:     sel_nxt = SEL_RES_CODE;
        REG_RES_RD_WIN:   sel_nxt = SEL_RES_RD_WIN;
        REG_RES_WR_WIN:   sel_nxt = SEL_RES_WR_WIN;
        REG_RES_LANE:     sel_nxt = SEL_RES_LANE;
        REG_RES_LANE2:    sel_nxt = SEL_RES_LANE2;
        REG_RES_ERRCNT:   sel_nxt = SEL_RES_ERRCNT;
        REG_TRAIN_CYCLES: sel_nxt = SEL_TRAIN_CYCLES;
        REG_MRR_DATA:     sel_nxt = SEL_MRR_DATA;
        REG_FSP_STATUS:   sel_nxt = SEL_FSP_STATUS;
        REG_HOLD_INFO:    sel_nxt = SEL_HOLD_INFO;
        default:          sel_nxt = SEL_NONE;
      endcase
    end
  end

  // ACCESS CLASSES
  always_comb begin
    is_read_only = 1'b0;
    is_locked_class = 1'b0;
    is_result = 1'b0;
    case (sel_r)
      SEL_ID, SEL_STATUS, SEL_ERR_INFO, SEL_TRAIN_CYCLES, SEL_MRR_DATA, SEL_FSP_STATUS, SEL_HOLD_INFO:
      begin
        is_read_only = 1'b1;
      end
      SEL_RES_CODE, SEL_RES_RD_WIN, SEL_RES_WR_WIN, SEL_RES_LANE, SEL_RES_LANE2, SEL_RES_ERRCNT: begin
        is_read_only = 1'b1;
        is_result    = 1'b1;
      end
      SEL_CFG, SEL_TABLE: begin
        is_locked_class = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // Byte lanes of the write
  always_comb begin
    for (int byte_idx = 0; byte_idx < 4; byte_idx++) begin
      strb_mask[byte_idx*8+:8] = {8{cmd_strb_r[byte_idx]}};
    end
  end

  assign set_bits = cmd_wdata_r & strb_mask;

  // A write of a pin past the last one is refused as a whole.
  assign pin_refused = (sel_r == SEL_RES_SEL) && cmd_strb_r[0] && (cmd_wdata_r[6:0] > PIN_LAST);

  assign exec_err = (sel_r == SEL_NONE)
      || i_core_hold
      || (cmd_write_r && is_read_only)
      || (cmd_write_r && is_locked_class && lock_r)
      || (cmd_write_r && pin_refused)
      || ((sel_r == SEL_TABLE) && i_seq_status.busy);

  // BRIDGE CONTROL
  always_comb begin
    state_nxt   = state_r;
    abandon_nxt = abandon_r || !req_s;
    ack_nxt     = ack_r;
    err_nxt     = err_r;
    tbl_req_nxt = tbl_req_r;
    tbl_issue   = 1'b0;
    capture     = 1'b0;
    respond     = 1'b0;
    do_write    = 1'b0;

    case (state_r)
      B_IDLE: begin
        abandon_nxt = 1'b0;
        if (req_s) begin
          capture   = 1'b1;
          state_nxt = B_DECODE;
        end
      end

      B_DECODE: begin
        state_nxt = B_EXEC;
      end

      // A result read waits until i_res has followed the last RES_SEL write.
      B_EXEC: begin
        err_nxt = exec_err;
        if (exec_err) begin
          state_nxt = B_RESP;
        end else if (sel_r == SEL_TABLE) begin
          if (cmd_write_r && (cmd_addr_r[3:2] != TBL_LAST_WORD)) begin
            state_nxt = B_RESP;
          end else begin
            tbl_issue   = 1'b1;
            tbl_req_nxt = 1'b1;
            state_nxt   = B_TABLE;
          end
        end else if (settled || !is_result) begin
          state_nxt = B_RESP;
        end
      end

      // An accepted table write has already reached the SRAM, so it is
      // acknowledged at once, in the same cycle as a core reset too.
      B_TABLE: begin
        if (i_tbl_ack) begin
          tbl_req_nxt = 1'b0;
          err_nxt     = i_tbl_err;
          state_nxt   = B_RESP;
          if (tbl_we_r && !i_tbl_err && !abandon_nxt) begin
            respond   = 1'b1;
            ack_nxt   = 1'b1;
            state_nxt = B_ACK;
          end
        end
      end

      B_RESP: begin
        do_write = cmd_write_r && !err_r && (sel_r != SEL_TABLE);
        if (abandon_nxt) begin
          state_nxt = B_IDLE;
        end else begin
          respond   = 1'b1;
          ack_nxt   = 1'b1;
          state_nxt = B_ACK;
        end
      end

      B_ACK: begin
        if (!req_s) begin
          ack_nxt   = 1'b0;
          state_nxt = B_IDLE;
        end
      end

      default: begin
        state_nxt = B_IDLE;
      end
    endcase
  end

  // After a core reset the request of the cut access must drop before the
  // next one is taken, so the bridge starts in B_ACK.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= B_ACK;
      abandon_r <= 1'b0;
      sel_r     <= SEL_NONE;
      err_r     <= 1'b0;
      tbl_req_r <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      abandon_r <= abandon_nxt;
      sel_r     <= (state_r == B_DECODE) ? sel_nxt : sel_r;
      err_r     <= err_nxt;
      tbl_req_r <= tbl_req_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_bridge_rst_n) begin
      ack_r <= 1'b0;
    end else if (i_rst_n) begin
      ack_r <= ack_nxt;
    end else begin
      ack_r <= req_s && (ack_r || (state_r == B_TABLE && ack_nxt));
    end
  end

  // Read data pipeline, loaded when the register or table word is sampled
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_word_r <= '0;
    end else if (state_r == B_EXEC) begin
      read_word_r <= read_word_nxt;
    end else if (state_r == B_TABLE && i_tbl_ack) begin
      read_word_r <= tbl_rdata_words[cmd_addr_r[3:2]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      cmd_write_r <= i_cmd_write;
      cmd_addr_r  <= i_cmd_addr;
      cmd_wdata_r <= i_cmd_wdata;
      cmd_strb_r  <= i_cmd_strb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (respond) begin
      rsp_rdata_r <= (cmd_write_r || err_r) ? '0 : read_word_r;
      rsp_err_r   <= err_r;
    end
  end

  // LOCK
  always_comb begin
    lock_nxt = lock_r;
    if (i_cfg_restore) begin
      lock_nxt = i_lock_restore;
    end
    if (do_write && sel_r == SEL_LOCK) begin
      lock_nxt = lock_r | set_bits[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
    end else begin
      lock_r <= lock_nxt;
    end
  end

  // REGISTER FILE
  thn_regs_file u_file (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_sel       (sel_r),
      .i_we        (do_write),
      .i_wdata     (cmd_wdata_r),
      .i_wmask     (strb_mask),
      .o_rdata     (read_word_nxt),
      .o_settled   (settled),
      .i_lock      (lock_r),
      .i_cfg_rdata (cfg_rdata),
      .o_start     (o_start),
      .o_abort     (o_abort),
      .o_resume    (o_resume),
      .i_seq_status(i_seq_status),
      .o_res_sel   (o_res_sel),
      .i_res       (i_res),
      .i_err_cnt   (i_err_cnt),
      .i_mrr_valid (i_mrr_valid),
      .i_mrr_data  (i_mrr_data),
      .i_live_fsp  (i_live_fsp),
      .i_fsp_valid (i_fsp_valid),
      .i_ret_valid (i_ret_valid),
      .i_live_owned(i_live_owned),
      .i_hold_info (i_hold_info),
      .i_intr_event(i_intr_event),
      .o_intr      (o_intr)
  );

  // TABLE WINDOW
  assign tbl_rdata_words = tbl_words_t'(i_tbl_rdata);

  // Word 3 joins the staging register only once the sequencer has taken
  // the entry, so a refused write leaves it unchanged.
  always_comb begin
    staging_merged = staging_r;
    staging_merged[cmd_addr_r[3:2]] = (staging_r[cmd_addr_r[3:2]] & ~strb_mask) | set_bits;
  end

  always_comb begin
    staging_nxt = staging_r;
    if (state_r == B_EXEC && sel_r == SEL_TABLE && cmd_write_r && !exec_err && !tbl_issue) begin
      staging_nxt = staging_merged;
    end else if (state_r == B_TABLE && i_tbl_ack && !i_tbl_err && tbl_we_r) begin
      staging_nxt = tbl_words_t'(tbl_wdata_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staging_r <= '0;
    end else begin
      staging_r <= staging_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_we_r    <= 1'b0;
      tbl_addr_r  <= '0;
      tbl_wdata_r <= '0;
    end else if (tbl_issue) begin
      tbl_we_r    <= cmd_write_r;
      tbl_addr_r  <= cmd_addr_r[10:4];
      tbl_wdata_r <= TBL_W'(staging_merged);
    end
  end

  // OUTPUTS
  assign o_ack       = ack_r;
  assign o_rsp_rdata = rsp_rdata_r;
  assign o_rsp_err   = rsp_err_r;
  assign o_lock      = lock_r;
  assign o_tbl_req   = tbl_req_r;
  assign o_tbl_we    = tbl_we_r;
  assign o_tbl_addr  = tbl_addr_r;
  assign o_tbl_wdata = tbl_wdata_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_regs_core_ack_needs_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bridge_rst_n) !o_ack ##1 o_ack |-> $past(
      req_s
  ));

  thn_regs_core_ack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bridge_rst_n) o_ack && req_s |=> o_ack);

  thn_regs_core_rsp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_bridge_rst_n) o_ack && $past(
      o_ack
  ) |-> $stable(
      {o_rsp_rdata, o_rsp_err}
  ));

  thn_regs_core_tbl_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tbl_req && !i_tbl_ack |=> o_tbl_req && $stable(
      {o_tbl_we, o_tbl_addr, o_tbl_wdata}
  ));

  thn_regs_core_tbl_ack_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tbl_ack |-> o_tbl_req);

  thn_regs_core_tbl_req_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_req && i_tbl_ack |=> !o_tbl_req);

  thn_regs_core_lock_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock |=> o_lock);

  thn_regs_core_locked_no_cfg_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lock |-> !cfg_we && !(tbl_issue && cmd_write_r));

  thn_regs_core_res_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == B_EXEC && is_result && state_nxt == B_RESP && !exec_err |-> settled);

  thn_regs_core_pin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_sel.pin <= PIN_LAST);

  thn_regs_core_no_table_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tbl_issue |-> !i_seq_status.busy);
`endif

endmodule
