// Measurement point loop of a search step: settle, frames of the point and its result.
module thn_seq_point
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Running step
    input logic        i_enable,      // a search step runs and may take a point
    input logic        i_stop,        // abort the point at once
    input logic [ 3:0] i_kind,
    input logic [ 7:0] i_settle,
    input logic [ 3:0] i_bursts,
    input logic [15:0] i_wait_cyc,
    input logic [15:0] i_rd_timeout,
    input logic        i_gnt,

    // Wait timer on the ungated clock
    input  logic [15:0] i_timer,
    output logic        o_timer_load,
    output logic [15:0] o_timer_value,

    // Search unit
    input  tag_t i_point_tag,
    input  logic i_point_req,
    input  logic i_point_valid,
    output logic o_point_start,

    // Frame strobes
    output logic o_issue_read,
    output logic o_issue_write,
    output logic o_issue_level,
    output logic o_issue_last,
    output tag_t o_tag,

    // Feedback from the issue stage
    input logic i_wr_last,
    input logic i_last_issued,

    output logic o_idle,
    output logic o_timeout,
    output logic o_wait  // only the timer or the search unit moves it on
);

  // STATES
  localparam int STATE_W = 3;
  localparam logic [STATE_W-1:0] PT_IDLE = 3'd0;
  localparam logic [STATE_W-1:0] PT_SETTLE = 3'd1;
  localparam logic [STATE_W-1:0] PT_WRITE = 3'd2;
  localparam logic [STATE_W-1:0] PT_TURN = 3'd3;  // write data out, then the wait
  localparam logic [STATE_W-1:0] PT_BURST = 3'd4;
  localparam logic [STATE_W-1:0] PT_RESULT = 3'd5;

  localparam int SETTLE_W = 8;
  localparam int BURST_W = 4;
  localparam int COUNT_W = 16;
  localparam logic [SETTLE_W-1:0] SETTLE_MIN = 8'd4;
  localparam logic [SETTLE_W-1:0] SETTLE_LEAD = 8'd2;  // cycles from the request to the count

  // KIND DECODE
  logic                write_kind;
  logic                level_kind;
  logic [SETTLE_W-1:0] settle;
  logic [ BURST_W-1:0] last_burst;
  logic [ COUNT_W-1:0] timeout_load;

  assign write_kind = i_kind == STEP_WR_EYE;
  assign level_kind = i_kind == STEP_CA_TRAIN || i_kind == STEP_WCK_LVL;
  assign settle = (i_settle > SETTLE_MIN) ? i_settle : SETTLE_MIN;
  assign last_burst = (i_bursts == '0) ? '0 : i_bursts - 1'b1;

  // The count starts in the cycle after the last issue, so one less keeps
  // the limit at read timeout cycles from that issue.
  assign timeout_load = (i_rd_timeout == '0) ? '0 : i_rd_timeout - 1'b1;

  // POINT STATE MACHINE
  // The settle time, the turnaround wait and the result limit are counted by
  // the timer, which counts down by itself once loaded.
  logic [STATE_W-1:0] state_r;
  logic [BURST_W-1:0] burst_cnt_r;
  logic               armed_r;  // the wait or the result limit is counting
  tag_t               tag_r;
  logic               point_start_r;

  logic [STATE_W-1:0] state_nxt;
  logic [BURST_W-1:0] burst_cnt_nxt;
  logic               armed_nxt;
  tag_t               tag_nxt;
  logic               point_start_nxt;
  logic               issue;
  logic               timeout;
  logic               timer_load;
  logic [COUNT_W-1:0] timer_value;
  logic               timer_done;

  assign timer_done = i_timer == '0;

  always_comb begin
    state_nxt       = state_r;
    burst_cnt_nxt   = burst_cnt_r;
    armed_nxt       = armed_r;
    tag_nxt         = tag_r;
    point_start_nxt = 1'b0;
    issue           = 1'b0;
    timeout         = 1'b0;
    timer_load      = 1'b0;
    timer_value     = '0;

    case (state_r)

      PT_IDLE: begin
        if (i_enable && i_point_req) begin
          tag_nxt     = i_point_tag;
          timer_load  = 1'b1;
          timer_value = COUNT_W'(settle - SETTLE_LEAD);
          state_nxt   = PT_SETTLE;
        end
      end

      PT_SETTLE: begin
        if (timer_done) begin
          burst_cnt_nxt = '0;
          state_nxt     = write_kind ? PT_WRITE : PT_BURST;
        end
      end

      PT_WRITE, PT_BURST: begin
        if (i_gnt && !i_stop) begin
          issue           = 1'b1;
          point_start_nxt = burst_cnt_r == '0 && (state_r == PT_WRITE || !write_kind);
          burst_cnt_nxt   = burst_cnt_r + 1'b1;
          if (burst_cnt_r == last_burst) begin
            burst_cnt_nxt = '0;
            armed_nxt     = 1'b0;
            state_nxt     = (state_r == PT_WRITE) ? PT_TURN : PT_RESULT;
          end
        end
      end

      PT_TURN: begin
        if (!armed_r) begin
          if (i_wr_last) begin
            timer_load  = 1'b1;
            timer_value = i_wait_cyc;
            armed_nxt   = 1'b1;
          end
        end else if (timer_done) begin
          state_nxt = PT_BURST;
        end
      end

      PT_RESULT: begin
        if (i_point_valid) begin
          state_nxt = PT_IDLE;
        end else if (!armed_r) begin
          if (i_last_issued) begin
            timer_load  = 1'b1;
            timer_value = timeout_load;
            armed_nxt   = 1'b1;
          end
        end else if (timer_done) begin
          timeout   = 1'b1;
          state_nxt = PT_IDLE;
        end
      end

      default: begin
        state_nxt = PT_IDLE;
      end

    endcase

    if (i_stop) begin
      state_nxt = PT_IDLE;
    end

    // A point that ends leaves no count behind for the frames after the step.
    if (state_r != PT_IDLE && state_nxt == PT_IDLE) begin
      timer_load  = 1'b1;
      timer_value = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= PT_IDLE;
      burst_cnt_r   <= '0;
      armed_r       <= 1'b0;
      tag_r         <= '0;
      point_start_r <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      burst_cnt_r   <= burst_cnt_nxt;
      armed_r       <= armed_nxt;
      tag_r         <= tag_nxt;
      point_start_r <= point_start_nxt && !i_stop;
    end
  end

  // STROBES
  assign o_issue_write = issue && state_r == PT_WRITE;
  assign o_issue_level = issue && state_r == PT_BURST && level_kind;
  assign o_issue_read  = issue && state_r == PT_BURST && !level_kind;
  assign o_issue_last  = burst_cnt_r == last_burst;
  assign o_tag         = tag_r;
  assign o_point_start = point_start_r;
  assign o_idle        = state_r == PT_IDLE;
  assign o_timeout     = timeout;
  assign o_timer_load  = timer_load;
  assign o_timer_value = timer_value;

  // Waits that need no clock: a point not yet asked for, the settle time, and
  // the armed turnaround wait and result limit. The request, the result and
  // the end of the count each wake the sequencer.
  always_comb begin
    case (state_r)
      PT_IDLE:   o_wait = !(i_enable && i_point_req);
      PT_SETTLE: o_wait = !timer_done;
      PT_TURN:   o_wait = armed_r && !timer_done;
      PT_RESULT: o_wait = armed_r && !timer_done && !i_point_valid;
      default:   o_wait = 1'b0;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_seq_point_one_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_point_req |-> state_r == PT_IDLE);

  thn_seq_point_issue_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_issue_read || o_issue_write || o_issue_level) |-> i_enable);

  thn_seq_point_no_issue_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !o_wait);

  thn_seq_point_still_asleep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wait && !i_stop |-> state_nxt == state_r && !timer_load && !point_start_nxt);

  thn_seq_point_write_only_wr_eye :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_write |-> write_kind);
`endif

endmodule
