// APB4 half of the register bridge, clocked by i_pclk.
module thn_regs_apb (
    input logic i_pclk,
    input logic i_presetn,

    // APB4
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    // Core reset, asynchronous here
    input logic i_core_rst_n,

    // Bridge
    output logic        o_req,
    output logic        o_cmd_write,
    output logic [11:0] o_cmd_addr,
    output logic [31:0] o_cmd_wdata,
    output logic [ 3:0] o_cmd_strb,
    input  logic        i_ack,
    input  logic [31:0] i_rsp_rdata,
    input  logic        i_rsp_err
);

  typedef enum logic [2:0] {
    A_WAIT_ACK_LOW,
    A_IDLE,
    A_BRIDGE,
    A_CUT,
    A_DONE
  } apb_state_e;

  // Cycles from a core reset seen here to a settled acknowledge
  localparam int CUT_WAIT = 2;

  typedef logic [1:0] cut_count_t;

  logic              prst_n;
  logic              core_up_s;
  logic              ack_s;

  apb_state_e        state_r;
  apb_state_e        state_nxt;
  logic              req_r;
  logic              req_nxt;
  logic              pready_r;
  logic              pready_nxt;
  logic              pslverr_r;
  logic              pslverr_nxt;
  logic       [31:0] prdata_r;
  logic       [31:0] prdata_nxt;
  logic              capture;
  cut_count_t        cut_count_r;
  cut_count_t        cut_count_nxt;

  // Held command, written only together with a rising request and read by
  // the core only while the request is high, so it carries no reset.
  logic              cmd_write_r;
  logic       [11:0] cmd_addr_r;
  logic       [31:0] cmd_wdata_r;
  logic       [ 3:0] cmd_strb_r;

  // RESET AND SYNCHRONIZERS
  thn_rst_sync u_prst_sync (
      .i_clk  (i_pclk),
      .i_rst_n(i_presetn),
      .o_rst_n(prst_n)
  );

  // The core is taken as in reset until its level has crossed.
  thn_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .i_clk  (i_pclk),
      .i_rst_n(prst_n),
      .i_d    (i_core_rst_n),
      .o_q    (core_up_s)
  );

  // The acknowledge resets high so that, after an APB reset, a real low
  // level must pass both stages before the bridge is used again.
  thn_sync #(
      .WIDTH      (1),
      .STAGES     (2),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .i_clk  (i_pclk),
      .i_rst_n(prst_n),
      .i_d    (i_ack),
      .o_q    (ack_s)
  );

  // ACCESS CONTROL
  always_comb begin
    state_nxt     = state_r;
    req_nxt       = req_r;
    pready_nxt    = 1'b0;
    pslverr_nxt   = 1'b0;
    prdata_nxt    = '0;
    capture       = 1'b0;
    cut_count_nxt = '0;

    case (state_r)
      A_WAIT_ACK_LOW: begin
        if (!ack_s) begin
          state_nxt = A_IDLE;
        end
      end

      // A restore is not checked here but by the core half, in the cycle
      // it carries the access out. A copy of the hold synchronized to
      // i_pclk ends late and would refuse accesses after the restore.
      A_IDLE: begin
        if (i_psel) begin
          if (!core_up_s) begin
            pready_nxt  = 1'b1;
            pslverr_nxt = 1'b1;
            state_nxt   = A_DONE;
          end else begin
            capture   = 1'b1;
            req_nxt   = 1'b1;
            state_nxt = A_BRIDGE;
          end
        end
      end

      A_BRIDGE: begin
        if (ack_s) begin
          pready_nxt  = 1'b1;
          pslverr_nxt = i_rsp_err;
          prdata_nxt  = i_rsp_rdata;
          req_nxt     = 1'b0;
          state_nxt   = A_DONE;
        end else if (!core_up_s) begin
          state_nxt = A_CUT;
        end
      end

      // The core may have acknowledged just before its reset, and that
      // acknowledge survives the reset. It crosses through its own
      // synchronizer, so it is waited for before the access is refused.
      A_CUT: begin
        cut_count_nxt = cut_count_r + cut_count_t'(1);
        if (ack_s || cut_count_r == cut_count_t'(CUT_WAIT)) begin
          pready_nxt  = 1'b1;
          pslverr_nxt = !ack_s || i_rsp_err;
          prdata_nxt  = ack_s ? i_rsp_rdata : '0;
          req_nxt     = 1'b0;
          state_nxt   = A_DONE;
        end
      end

      A_DONE: begin
        state_nxt = A_WAIT_ACK_LOW;
      end

      default: begin
        state_nxt = A_WAIT_ACK_LOW;
      end
    endcase
  end

  always_ff @(posedge i_pclk) begin
    if (!prst_n) begin
      state_r     <= A_WAIT_ACK_LOW;
      cut_count_r <= '0;
      req_r       <= 1'b0;
      pready_r    <= 1'b0;
      pslverr_r   <= 1'b0;
      prdata_r    <= '0;
    end else begin
      state_r     <= state_nxt;
      cut_count_r <= cut_count_nxt;
      req_r       <= req_nxt;
      pready_r    <= pready_nxt;
      pslverr_r   <= pslverr_nxt;
      prdata_r    <= prdata_nxt;
    end
  end

  // HELD COMMAND
  always_ff @(posedge i_pclk) begin
    if (capture) begin
      cmd_write_r <= i_pwrite;
      cmd_addr_r  <= i_paddr;
      cmd_wdata_r <= i_pwdata;
      cmd_strb_r  <= i_pstrb;
    end
  end

  // OUTPUTS
  assign o_pready    = pready_r;
  assign o_pslverr   = pslverr_r;
  assign o_prdata    = prdata_r;
  assign o_req       = req_r;
  assign o_cmd_write = cmd_write_r;
  assign o_cmd_addr  = cmd_addr_r;
  assign o_cmd_wdata = cmd_wdata_r;
  assign o_cmd_strb  = cmd_strb_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_regs_apb_pready_access :
  assert property (@(posedge i_pclk) disable iff (!i_presetn || !prst_n)
    o_pready |-> i_psel && i_penable);

  thn_regs_apb_pready_pulse :
  assert property (@(posedge i_pclk) disable iff (!i_presetn || !prst_n) o_pready |=> !o_pready);

  thn_regs_apb_pslverr_with_pready :
  assert property (@(posedge i_pclk) disable iff (!i_presetn || !prst_n) o_pslverr |-> o_pready);

  thn_regs_apb_req_after_ack_low :
  assert property (@(posedge i_pclk) disable iff (!i_presetn || !prst_n) !o_req ##1 o_req |-> $past(
      !ack_s
  ));

  thn_regs_apb_req_held :
  assert property (@(posedge i_pclk) disable iff (!i_presetn || !prst_n)
    state_r == A_BRIDGE && !ack_s && core_up_s |=> o_req);

  thn_regs_apb_cmd_stable :
  assert property (@(posedge i_pclk) disable iff (!i_presetn || !prst_n) o_req && $past(
      o_req
  ) |-> $stable(
      {o_cmd_write, o_cmd_addr, o_cmd_wdata, o_cmd_strb}
  ));

  thn_regs_apb_no_req_in_core_reset :
  assert property (@(posedge i_pclk) disable iff (!i_presetn || !prst_n) !o_req ##1 o_req |-> $past(
      core_up_s
  ));
`endif

endmodule
