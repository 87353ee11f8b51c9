// Wait timer, time base and wake reasons of the sequencer, on the ungated clock.
module thn_seq_wake
  import thn_pkg::*;
#(
    parameter int TIMER_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Wake reasons
    input  logic       i_wake,        // start, resume, abort, table access or request
    input  logic       i_abort,       // firmware abort or set-point switch
    input  logic       i_busy,        // the sequencer has work of its own
    input  logic       i_event,       // a search unit or the compare asks for it
    input  logic       i_mrr_due,     // an MRR value or owed beat reached its deadline
    input  logic       i_nudge_walk,  // the nudge debt walk is in progress
    input  lane_mask_t i_mrr_owed,
    input  lane_mask_t i_rd_valid,
    input  lane_mask_t i_rd_capture,
    output logic       o_enable,

    // Timer of the sequencer
    input  logic               i_sleep,        // waiting for a wake reason
    input  logic               i_timer_load,
    input  logic [TIMER_W-1:0] i_timer_value,
    output logic [TIMER_W-1:0] o_timer,

    // Time base of the MRR deadlines
    output logic [MRR_TIME_W-1:0] o_time,
    output logic [MRR_TIME_W-1:0] o_time_lag
);

  // TIMER
  // An abort wakes the sequencer but leaves the count alone. The wait after a
  // frame and a WAIT entry carry DRAM timing, so they run to their end before
  // the bus is released. A search point clears its own count when it stops.
  localparam logic [TIMER_W-1:0] TIMER_LAST = TIMER_W'(unsigned'(1));

  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic               expired_r;
  logic               load;

  assign load = i_timer_load && o_enable;

  always_comb begin
    if (load) begin
      timer_nxt = i_timer_value;
    end else if (timer_r != '0) begin
      timer_nxt = timer_r - 1'b1;
    end else begin
      timer_nxt = timer_r;
    end
  end

  // TIME BASE
  logic [MRR_TIME_W-1:0] time_r;
  logic [MRR_TIME_W-1:0] time_lag_r;
  logic                  abort_q_r;
  logic                  walk_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r    <= '0;
      expired_r  <= 1'b0;
      time_r     <= '0;
      time_lag_r <= '0;
      abort_q_r  <= 1'b0;
      walk_q_r   <= 1'b0;
    end else begin
      timer_r    <= timer_nxt;
      expired_r  <= timer_r == TIMER_LAST && timer_nxt == '0;
      time_r     <= time_r + 1'b1;
      time_lag_r <= time_r;
      abort_q_r  <= i_abort;
      walk_q_r   <= i_nudge_walk;
    end
  end

  // WAKE REASONS
  // Only the first cycle of an abort wakes the sequencer, which keeps the stop
  // from then on. A switch holds its abort until the sequence ends, and its
  // level would otherwise keep the clock open through a wait of up to 65,535
  // cycles.
  logic answer;
  logic abort_rise;
  logic walk_end;  // the re-measure END may now release the bus

  assign answer = (i_rd_valid & ~i_rd_capture & i_mrr_owed) != '0;
  assign abort_rise = i_abort && !abort_q_r;
  assign walk_end = walk_q_r && !i_nudge_walk;
  assign o_enable   = i_wake || abort_rise || walk_end || i_busy || i_event || i_mrr_due || answer
                   || expired_r;

  assign o_timer = timer_r;
  assign o_time = time_r;
  assign o_time_lag = time_lag_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic asleep_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asleep_r <= 1'b0;
    end else begin
      asleep_r <= i_sleep && !o_enable;
    end
  end

  thn_seq_wake_woken_by_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    asleep_r && i_busy |-> expired_r || answer || i_mrr_due || i_event || abort_rise || walk_end
                           || i_wake)
  else $error("thn_seq_wake: the sequencer woke without a wake reason");

  thn_seq_wake_sleep_not_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sleep |-> !i_busy)
  else $error("thn_seq_wake: the sequencer sleeps with work of its own");

  thn_seq_wake_load_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_timer_load |-> o_enable)
  else $error("thn_seq_wake: timer loaded by a sleeping sequencer");

  thn_seq_wake_expiry_wakes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    timer_r == TIMER_LAST && !load |=> o_enable)
  else $error("thn_seq_wake: the timer ran out without waking the sequencer");
`endif

endmodule
