// Stop reasons of a sequencer run and the error record firmware reads.
module thn_seq_stop
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run boundaries
    input logic i_begin,  // any run is taken
    input logic i_clear,  // START, RESUME or a retrain

    // Reasons
    input logic           i_err,
    input logic     [3:0] i_cause,
    input pin_t           i_pin,
    input tbl_idx_t       i_entry,
    input logic           i_abort,
    input logic           i_switch_abort,
    input logic           i_mrr_timeout,
    input tbl_idx_t       i_mrr_entry,
    input logic           i_in_exit,
    input logic           i_sub_mode,

    // Record
    output logic           o_halt,
    output logic           o_exit_fail,
    output logic     [3:0] o_err_cause,
    output tbl_idx_t       o_err_entry,
    output pin_t           o_err_pin,
    output logic           o_aborted
);

  logic           halt_r;
  logic           exit_fail_r;
  logic     [3:0] err_cause_r;
  tbl_idx_t       err_entry_r;
  pin_t           err_pin_r;
  logic           aborted_r;

  logic           halt_nxt;
  logic           exit_fail_nxt;
  logic     [3:0] err_cause_nxt;
  tbl_idx_t       err_entry_nxt;
  pin_t           err_pin_nxt;
  logic           aborted_nxt;
  logic           err;

  // A late MRR value belongs to an earlier frame, so its own entry is named.
  assign err = i_err || i_mrr_timeout;

  // The first reason of a run is kept. An error inside an exit sub-sequence
  // ends it even when the search step had already failed.
  always_comb begin
    halt_nxt      = halt_r;
    exit_fail_nxt = exit_fail_r;
    err_cause_nxt = err_cause_r;
    err_entry_nxt = err_entry_r;
    err_pin_nxt   = err_pin_r;
    aborted_nxt   = aborted_r;

    if (i_begin) begin
      halt_nxt      = 1'b0;
      exit_fail_nxt = 1'b0;
    end
    if (i_clear) begin
      aborted_nxt   = 1'b0;
      err_cause_nxt = CAUSE_NONE;
      err_entry_nxt = '0;
      err_pin_nxt   = '0;
    end

    if (err && i_in_exit) begin
      exit_fail_nxt = 1'b1;
    end
    if (!halt_r && (err || i_abort)) begin
      halt_nxt      = 1'b1;
      err_entry_nxt = i_mrr_timeout ? i_mrr_entry : i_entry;
      err_pin_nxt   = '0;
      if (i_mrr_timeout) begin
        err_cause_nxt = CAUSE_MRR_TIMEOUT;
      end else if (err) begin
        err_cause_nxt = i_cause;
        err_pin_nxt   = i_pin;
      end else begin
        err_cause_nxt = i_switch_abort ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW;
        // An abort keeps the resume point, so the aborted step's setup entries run again.
        if (!i_sub_mode) begin
          aborted_nxt = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      halt_r      <= 1'b0;
      exit_fail_r <= 1'b0;
      err_cause_r <= CAUSE_NONE;
      err_entry_r <= '0;
      err_pin_r   <= '0;
      aborted_r   <= 1'b0;
    end else begin
      halt_r      <= halt_nxt;
      exit_fail_r <= exit_fail_nxt;
      err_cause_r <= err_cause_nxt;
      err_entry_r <= err_entry_nxt;
      err_pin_r   <= err_pin_nxt;
      aborted_r   <= aborted_nxt;
    end
  end

  assign o_halt      = halt_r;
  assign o_exit_fail = exit_fail_r;
  assign o_err_cause = err_cause_r;
  assign o_err_entry = err_entry_r;
  assign o_err_pin   = err_pin_r;
  assign o_aborted   = aborted_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_seq_stop_no_reason_at_begin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_begin |-> !err && !i_abort);

  thn_seq_stop_clear_at_begin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> i_begin);

  thn_seq_stop_cause_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (halt_r && !i_clear) |=> err_cause_r == $past(
      err_cause_r
  ));
`endif

endmodule
