// Flow control of the MRR capture when beats stay owed after a flush.
module tb_seq_mrr;
  import thn_pkg::*;

  localparam int OWED_LIMIT = (1 << MRR_BEAT_W) - 1;
  localparam int CYCLE_LIMIT = 2000;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic       [          15:0]      rd_timeout = 16'd12;
  logic       [MRR_TIME_W-1:0]      time_base = '0;
  logic                             issue = 1'b0;
  logic                             full;
  logic                             idle;
  logic                             work;
  logic                             due;
  lane_mask_t                       owed;
  logic                             timeout;
  tbl_idx_t                         timeout_entry;
  logic                             mrr_valid;
  logic       [           7:0]      mrr_data;
  logic       [           1:0]      mrr_dst;
  lane_t                            mrr_lane;
  rank_t                            mrr_rank;
  lane_mask_t                       rd_valid = '0;
  lane_mask_t                       rd_capture = '0;
  logic       [ NUM_LANES-1:0][7:0] rd_ui0 = '0;

  always #1 clk = ~clk;

  thn_seq_mrr u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rd_timeout   (rd_timeout),
      .i_time         (time_base),
      .i_time_lag     (time_base - MRR_TIME_W'(1)),
      .i_issue        (issue),
      .i_lanes        (lane_mask_t'(1)),
      .i_lane         (lane_t'(0)),
      .i_rank         (rank_t'(0)),
      .i_dst          (2'd1),
      .i_err_entry    (tbl_idx_t'(5)),
      .o_full         (full),
      .o_idle         (idle),
      .o_work         (work),
      .o_due          (due),
      .o_owed         (owed),
      .o_timeout      (timeout),
      .o_timeout_entry(timeout_entry),
      .i_rd_valid     (rd_valid),
      .i_rd_capture   (rd_capture),
      .i_rd_ui0       (rd_ui0),
      .o_mrr_valid    (mrr_valid),
      .o_mrr_data     (mrr_data),
      .o_mrr_dst      (mrr_dst),
      .o_mrr_lane     (mrr_lane),
      .o_mrr_rank     (mrr_rank)
  );

  always @(posedge clk) time_base <= time_base + 1'b1;

  // The first eight frames go out before the first deadline, so the flush
  // empties the capture. No beat ever answers, so every frame on lane 0 stays
  // owed until the last deadline has passed. The frames come one per cycle,
  // so that deadline keeps moving and nothing expires.
  int issued = 0;
  int errors = 0;
  int flushes = 0;

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR: %s (issued %0d, full %0b)", what, issued, full);
    end
  endtask

  initial begin
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // FIRST VALUES FOUND LATE
    for (int cycle = 0; cycle < CYCLE_LIMIT && flushes == 0; cycle++) begin
      @(negedge clk);
      issue = !full && !timeout && issued < 8;
      if (timeout) flushes++;
      @(posedge clk);
      if (issue) issued++;
    end
    issue = 1'b0;
    check(flushes == 1, "no timeout for values whose beats never came");

    // MORE FRAMES WHILE THE FLUSHED BEATS ARE OWED
    rd_timeout = 16'd1000;
    for (int cycle = 0; cycle < 40; cycle++) begin
      @(negedge clk);
      check(!(issued >= OWED_LIMIT && !full), "room shown with 15 beats owed on lane 0");
      issue = !full && !timeout;
      @(posedge clk);
      if (issue) issued++;
    end
    issue = 1'b0;
    check(issued == OWED_LIMIT, $sformatf("%0d frames taken, expected %0d", issued, OWED_LIMIT));
    check(owed[0], "lane 0 not shown owing beats");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
