// APB4 register slave with its bridge into the core clock.
module thn_regs
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_pclk,
    input logic i_presetn,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // Core-side hold: restore in progress, every access fails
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

  logic        req;
  logic        cmd_write;
  logic [11:0] cmd_addr;
  logic [31:0] cmd_wdata;
  logic [ 3:0] cmd_strb;
  logic        ack;
  logic [31:0] rsp_rdata;
  logic        rsp_err;

  // PPROT carries no meaning for this slave.
  // verilator lint_off UNUSEDSIGNAL
  logic [ 2:0] pprot_unused;
  // verilator lint_on UNUSEDSIGNAL
  assign pprot_unused = i_pprot;

  // APB HALF
  thn_regs_apb u_apb (
      .i_pclk      (i_pclk),
      .i_presetn   (i_presetn),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .o_pready    (o_pready),
      .o_prdata    (o_prdata),
      .o_pslverr   (o_pslverr),
      .i_core_rst_n(i_rst_n),
      .o_req       (req),
      .o_cmd_write (cmd_write),
      .o_cmd_addr  (cmd_addr),
      .o_cmd_wdata (cmd_wdata),
      .o_cmd_strb  (cmd_strb),
      .i_ack       (ack),
      .i_rsp_rdata (rsp_rdata),
      .i_rsp_err   (rsp_err)
  );

  // CORE HALF
  // The APB reset is held for at least 4 cycles of i_clk, so two stages
  // without a reset of their own carry it into the core clock.
  logic bridge_rst_n;

  thn_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_bridge_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_d    (i_presetn),
      .o_q    (bridge_rst_n)
  );

  thn_regs_core u_core (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bridge_rst_n    (bridge_rst_n),
      .i_req             (req),
      .i_cmd_write       (cmd_write),
      .i_cmd_addr        (cmd_addr),
      .i_cmd_wdata       (cmd_wdata),
      .i_cmd_strb        (cmd_strb),
      .o_ack             (ack),
      .o_rsp_rdata       (rsp_rdata),
      .o_rsp_err         (rsp_err),
      .i_core_hold       (i_core_hold),
      .i_cfg_restore     (i_cfg_restore),
      .i_cfg_restore_data(i_cfg_restore_data),
      .i_lock_restore    (i_lock_restore),
      .o_cfg_image       (o_cfg_image),
      .o_cfg             (o_cfg),
      .o_lock            (o_lock),
      .o_start           (o_start),
      .o_abort           (o_abort),
      .o_resume          (o_resume),
      .i_seq_status      (i_seq_status),
      .o_tbl_req         (o_tbl_req),
      .o_tbl_we          (o_tbl_we),
      .o_tbl_addr        (o_tbl_addr),
      .o_tbl_wdata       (o_tbl_wdata),
      .i_tbl_ack         (i_tbl_ack),
      .i_tbl_err         (i_tbl_err),
      .i_tbl_rdata       (i_tbl_rdata),
      .o_res_sel         (o_res_sel),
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
      .o_intr            (o_intr)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  // Transfers through the bridge. Every access the APB half accepts gets
  // the next number, and the core half records the number of the access
  // it takes. Edges of each clock are counted while a reset is low.
  localparam int SYNC_STAGES = 2;
  localparam logic [4:0] DONE_BOUND = 5'd14;

  // The two numbers start equal and follow no reset, because neither
  // domain's reset may clear the other's.
  // verilator lint_off PROCASSINIT
  logic [2:0] apb_num_r = '0;
  logic [2:0] core_num_r = '0;
  // verilator lint_on PROCASSINIT
  logic       apb_take;
  logic       core_take;
  logic [2:0] core_low_p_r;
  logic [2:0] apb_low_c_r;
  logic [3:0] core_edges_r;
  logic [3:0] core_edges_p_r;
  logic [4:0] done_wait_r;

  assign apb_take  = u_apb.capture && u_apb.prst_n;
  assign core_take = u_core.capture && i_rst_n;

  always_ff @(posedge i_pclk) begin
    if (apb_take) begin
      apb_num_r <= apb_num_r + 1'b1;
    end
    core_low_p_r   <= i_rst_n ? '0 : core_low_p_r + 3'(core_low_p_r != '1);
    core_edges_p_r <= core_edges_r;
    if (!u_apb.prst_n || !i_rst_n || u_apb.state_r != u_apb.A_BRIDGE) begin
      done_wait_r <= '0;
    end else if (core_edges_r != core_edges_p_r && !o_tbl_req && done_wait_r != '1) begin
      done_wait_r <= done_wait_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (core_take) begin
      core_num_r <= apb_num_r;
    end
    apb_low_c_r  <= i_presetn ? '0 : apb_low_c_r + 3'(apb_low_c_r != '1);
    core_edges_r <= core_edges_r + 1'b1;
  end

  thn_regs_core_takes_once :
  assert property (@(posedge i_clk) core_take |-> core_num_r != apb_num_r)
  else $error("thn_regs: the core took an access twice or one never accepted");

  thn_regs_okay_was_taken :
  assert property (@(posedge i_pclk) o_pready && !o_pslverr |-> core_num_r == apb_num_r)
  else $error("thn_regs: access completed without error but not taken by the core");

  thn_regs_no_accept_core_reset :
  assert property (@(posedge i_pclk) apb_take |-> int'(core_low_p_r) <= SYNC_STAGES)
  else $error("thn_regs: access accepted with the core in reset");

  thn_regs_no_take_apb_reset :
  assert property (@(posedge i_clk) core_take |-> int'(apb_low_c_r) <= SYNC_STAGES)
  else $error("thn_regs: access taken with the APB side in reset");

  // APB cycles in which the core clock ran, outside a table access, from
  // the accepted access to PREADY
  thn_regs_done_bound :
  assert property (@(posedge i_pclk) disable iff (!u_apb.prst_n) done_wait_r <= DONE_BOUND)
  else $error("thn_regs: access not completed within %0d cycles", DONE_BOUND);
`endif

endmodule
