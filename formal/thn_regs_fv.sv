// Formal harness of the thn_regs clock-domain bridge, with both clocks free.
module thn_regs_fv
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_pclk,
    input logic in_rst_n,
    input logic in_presetn,

    input logic        in_psel,
    input logic        in_penable,
    input logic        in_pwrite,
    input logic [11:0] in_paddr,
    input logic [31:0] in_pwdata,
    input logic [ 3:0] in_pstrb,

    input logic                                     in_core_hold,
    input logic                                     in_cfg_restore,
    input cfg_t                                     i_cfg_restore_data,
    input logic                                     i_lock_restore,
    input seq_status_t                              in_seq_status,
    input logic                                     in_tbl_ack,
    input logic                                     in_tbl_err,
    input logic        [   TBL_W-1:0]               i_tbl_rdata,
    input res_t                                     i_res,
    input logic        [NUM_PINS-1:0][ERRCNT_W-1:0] i_err_cnt,
    input logic                                     i_mrr_valid,
    input logic        [         7:0]               i_mrr_data,
    input fsp_t                                     i_live_fsp,
    input logic        [ NUM_FSP-1:0]               i_fsp_valid,
    input logic                                     i_ret_valid,
    input logic                                     i_live_owned,
    input hold_info_t                               i_hold_info,
    input logic        [NUM_INTR-1:0]               i_intr_event
);

  // INPUT REGISTERS
  // Every control input changes only at an edge of its own clock, as it
  // would from a flop of that domain, and starts in reset.
  logic               i_rst_n = 1'b0;
  logic               i_core_hold = 1'b0;
  logic               i_cfg_restore = 1'b0;
  seq_status_t        i_seq_status = '0;
  logic               i_tbl_ack = 1'b0;
  logic               i_tbl_err = 1'b0;
  logic               i_presetn = 1'b0;
  logic               i_psel = 1'b0;
  logic               i_penable = 1'b0;
  logic               i_pwrite;
  logic        [11:0] i_paddr;
  logic        [31:0] i_pwdata;
  logic        [ 3:0] i_pstrb;

  always_ff @(posedge i_clk) begin
    i_rst_n       <= in_rst_n;
    i_core_hold   <= in_core_hold;
    i_cfg_restore <= in_cfg_restore;
    i_seq_status  <= in_seq_status;
    i_tbl_ack     <= in_tbl_ack;
    i_tbl_err     <= in_tbl_err;
  end

  always_ff @(posedge i_pclk) begin
    i_presetn <= in_presetn;
    i_psel    <= in_psel;
    i_penable <= in_penable;
    i_pwrite  <= in_pwrite;
    i_paddr   <= in_paddr;
    i_pwdata  <= in_pwdata;
    i_pstrb   <= in_pstrb;
  end

  // Cycles a reset is held in each clock, and the synchronizer depth
  localparam int RESET_HOLD = 4;
  localparam int SYNC_STAGES = 2;

  // APB cycles from an accepted access to PREADY while neither side is
  // reset, counting only cycles in which the core clock ran and no table
  // access waited for the sequencer
  localparam int DONE_BOUND = 14;

  // Bridge state of the APB half
  localparam logic [2:0] A_BRIDGE = 3'd2;

  // DUT
  logic                    pready;
  logic     [        31:0] prdata;
  logic                    pslverr;
  cfg_t                    cfg_image;
  cfg_t                    cfg;
  logic                    lock;
  logic                    start;
  logic                    abort;
  logic                    resume;
  logic                    tbl_req;
  logic                    tbl_we;
  tbl_idx_t                tbl_addr;
  logic     [   TBL_W-1:0] tbl_wdata;
  res_sel_t                res_sel;
  logic     [NUM_INTR-1:0] intr;

  thn_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_pclk            (i_pclk),
      .i_presetn         (i_presetn),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (3'd0),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .i_core_hold       (i_core_hold),
      .i_cfg_restore     (i_cfg_restore),
      .i_cfg_restore_data(i_cfg_restore_data),
      .i_lock_restore    (i_lock_restore),
      .o_cfg_image       (cfg_image),
      .o_cfg             (cfg),
      .o_lock            (lock),
      .o_start           (start),
      .o_abort           (abort),
      .o_resume          (resume),
      .i_seq_status      (i_seq_status),
      .o_tbl_req         (tbl_req),
      .o_tbl_we          (tbl_we),
      .o_tbl_addr        (tbl_addr),
      .o_tbl_wdata       (tbl_wdata),
      .i_tbl_ack         (i_tbl_ack),
      .i_tbl_err         (i_tbl_err),
      .i_tbl_rdata       (i_tbl_rdata),
      .o_res_sel         (res_sel),
      .i_res             (i_res),
      .i_err_cnt         (i_err_cnt),
      .i_mrr_valid       (i_mrr_valid),
      .i_mrr_data        (i_mrr_data),
      .i_live_fsp        (i_live_fsp),
      .i_fsp_valid       (i_fsp_valid),
      .i_ret_valid       (i_ret_valid),
      .i_live_owned      (i_live_owned),
      .i_hold_info       (i_hold_info),
      .i_intr_event      (i_intr_event),
      .o_intr            (intr)
  );

  // TRANSFERS
  // Every access the APB half accepts gets the next number, and the core
  // half records the number of the access it takes.
  logic       apb_take;
  logic       core_take;
  logic [2:0] apb_num = '0;
  logic [2:0] core_num = '0;

  assign apb_take  = u_regs.u_apb.capture && u_regs.u_apb.prst_n;
  assign core_take = u_regs.u_core.capture && i_rst_n;

  always_ff @(posedge i_pclk) begin
    if (apb_take) apb_num <= apb_num + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (core_take) core_num <= apb_num;
  end

  // RESET HISTORY
  // Edges of each clock while a reset has been low, saturating
  logic [2:0] core_low_c = '0;
  logic [2:0] core_low_p = '0;
  logic [2:0] apb_low_c = '0;
  logic [2:0] apb_low_p = '0;

  always_ff @(posedge i_clk) begin
    core_low_c <= i_rst_n ? '0 : core_low_c + 3'(core_low_c != '1);
    apb_low_c  <= i_presetn ? '0 : apb_low_c + 3'(apb_low_c != '1);
  end

  always_ff @(posedge i_pclk) begin
    core_low_p <= i_rst_n ? '0 : core_low_p + 3'(core_low_p != '1);
    apb_low_p  <= i_presetn ? '0 : apb_low_p + 3'(apb_low_p != '1);
  end

  // CLOCK HISTORY
  // Core edges counted at each APB edge
  logic [3:0] core_edges = '0;
  logic [3:0] core_edges_p = '0;
  logic [3:0] core_edges_pp = '0;
  logic [1:0] apb_edges = '0;

  always_ff @(posedge i_clk) begin
    core_edges <= core_edges + 1'b1;
  end

  always_ff @(posedge i_pclk) begin
    core_edges_p  <= core_edges;
    core_edges_pp <= core_edges_p;
    apb_edges     <= apb_edges + 2'(apb_edges != '1);
  end

  // ENVIRONMENT
  always_comb begin
    // The core clock is at least as fast as the APB clock: a core edge
    // falls between every two APB edges
    assume (apb_edges != '1 || core_edges_p != core_edges_pp);

    // Each reset is held for RESET_HOLD cycles of both clocks
    assume (!in_rst_n || i_rst_n
            || (int'(core_low_c) >= RESET_HOLD && int'(core_low_p) >= RESET_HOLD));
    assume (!in_presetn || i_presetn
            || (int'(apb_low_c) >= RESET_HOLD && int'(apb_low_p) >= RESET_HOLD));

    // APB4 master: a transfer opens with a setup cycle, and its access
    // cycle holds every signal until PREADY
    assume (!in_penable || in_psel);
    assume (i_psel || !in_penable);
    assume (!(i_psel && i_penable && pready) || !in_penable);
    assume (!(i_presetn && i_psel && !(i_penable && pready))
            || (in_psel && in_penable && in_pwrite == i_pwrite && in_paddr == i_paddr
                && in_pwdata == i_pwdata && in_pstrb == i_pstrb));

    // The table answers a request once
    assume (!in_tbl_ack || (tbl_req && !i_tbl_ack));
  end

  // APB cycles in which the core clock ran too, outside the table's own
  // access time, from the accepted access on
  logic [4:0] done_wait = '0;

  always_ff @(posedge i_pclk) begin
    if (u_regs.u_apb.state_r != A_BRIDGE || !i_rst_n || !i_presetn) begin
      done_wait <= '0;
    end else if (core_edges != core_edges_p && !tbl_req) begin
      done_wait <= done_wait + 5'(done_wait != '1);
    end
  end

  // PROPERTIES
  always_comb begin
    // The core takes an access only once, and only one the APB half accepted
    assert (!core_take || core_num != apb_num);

    // An access completed without error was taken by the core, and it was
    // the access just accepted
    assert (!(pready && !pslverr) || core_num == apb_num);

    // Nothing is accepted while either side is in reset, once the reset
    // has crossed the synchronizer
    assert (!apb_take || int'(core_low_p) <= SYNC_STAGES);
    assert (!core_take || int'(apb_low_c) <= SYNC_STAGES);

    // PREADY within the bound
    assert (int'(done_wait) <= DONE_BOUND);
  end

endmodule
