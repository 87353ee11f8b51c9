// Read issues, and the delay line that places write data and raw requests after their frames.
module thn_seq_issue
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Frame strobes, one cycle before the frame leaves
    input logic             i_issue_read,
    input logic             i_issue_write,
    input logic             i_issue_level,
    input logic             i_issue_last,
    input tag_t             i_tag,
    input lane_mask_t       i_lanes,
    input logic       [5:0] i_data_lat,

    // To the compare unit and the PHY
    output logic       o_rd_issue_valid,
    output rd_issue_t  o_rd_issue,
    output lane_mask_t o_wr_burst,
    output lane_mask_t o_raw_req,

    // To the point loop
    output logic o_wr_last,  // the last write burst of the point leaves now
    output logic o_last_issued,
    output logic o_line_busy
);

  localparam int LINE_DEPTH = 63;
  localparam logic [1:0] QUIET_MIN = 2'd2;  // cycles from an issue to the compare unit's pending flag

  typedef struct packed {
    logic write;
    logic level;
    logic last;
  } slot_t;

  // DELAY LINE
  // A strobe enters at slot data_lat - 1 and walks down to slot 0, so a
  // slot leaves exactly once even when the entry, and with it the latency,
  // changes behind it. The output is registered, so it appears data_lat
  // cycles after the frame, which itself leaves one cycle after its strobe.
  slot_t [LINE_DEPTH-1:0] line_r;
  slot_t                  slot_in;
  slot_t                  tap;

  assign slot_in.write = i_issue_write;
  assign slot_in.level = i_issue_level;
  assign slot_in.last  = i_issue_last && (i_issue_write || i_issue_level);
  assign tap           = (i_data_lat == '0) ? slot_in : line_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_r <= '0;
    end else begin
      for (int slot = 0; slot < LINE_DEPTH; slot++) begin
        if (i_data_lat == 6'(unsigned'(slot + 1))) begin
          line_r[slot] <= slot_in;
        end else if (slot == LINE_DEPTH - 1) begin
          line_r[slot] <= '0;
        end else begin
          line_r[slot] <= line_r[slot+1];
        end
      end
    end
  end

  // OUTPUT REGISTERS
  logic       [1:0] quiet_r;
  slot_t            out_r;
  lane_mask_t       wr_burst_r;
  lane_mask_t       raw_req_r;
  logic             issue_valid_r;
  rd_issue_t        issue_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r         <= '0;
      wr_burst_r    <= '0;
      raw_req_r     <= '0;
      issue_valid_r <= 1'b0;
      issue_r       <= '0;
      quiet_r       <= '0;
    end else begin
      if (issue_valid_r) begin
        quiet_r <= QUIET_MIN;
      end else if (quiet_r != '0) begin
        quiet_r <= quiet_r - 1'b1;
      end
      out_r         <= tap;
      wr_burst_r    <= tap.write ? i_lanes : '0;
      raw_req_r     <= tap.level ? i_lanes : '0;
      issue_valid_r <= i_issue_read || tap.level;
      if (i_issue_read || tap.level) begin
        issue_r.capture   <= tap.level;
        issue_r.last      <= tap.level ? tap.last : i_issue_last;
        issue_r.tag       <= i_tag;
        issue_r.lane_mask <= i_lanes;
      end
    end
  end

  assign o_rd_issue_valid = issue_valid_r;
  assign o_rd_issue       = issue_r;
  assign o_wr_burst       = wr_burst_r;
  assign o_raw_req        = raw_req_r;
  assign o_wr_last        = out_r.write && out_r.last;
  assign o_last_issued    = issue_valid_r && issue_r.last;
  assign o_line_busy      = line_r != '0 || out_r != '0 || issue_valid_r || quiet_r != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_seq_issue_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_issue_read, i_issue_write, i_issue_level}
  ));

  // Strobes of one step enter at one slot, so an entering strobe finds it free.
  thn_seq_issue_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_data_lat != '0 && slot_in != '0) |-> line_r[i_data_lat] == '0 || i_data_lat == 6'd63);

  // A read strobe and a delayed capture never meet, because a step has one kind.
  thn_seq_issue_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_issue_read && tap.level));

  thn_seq_issue_capture_raw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_raw_req != '0) |-> o_rd_issue_valid && o_rd_issue.capture);
`endif

endmodule
