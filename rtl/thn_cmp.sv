// Per-pin read compare, burst vote and error counters.
module thn_cmp
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_seq_start,
    input logic      i_rd_issue_valid,
    input rd_issue_t i_rd_issue,

    input lane_data_t [NUM_LANES-1:0] i_rd_data,
    input lane_mask_t                 i_rd_valid,
    input lane_mask_t                 i_rd_capture,
    input lane_mask_t                 i_preamble,
    input lane_data_t [NUM_LANES-1:0] i_exp_data,
    input lane_data_t [NUM_LANES-1:0] i_exp_mask,

    output logic                                    o_point_valid,
    output point_res_t                              o_point,
    output lane_mask_t                              o_rd_pending,
    output logic                                    o_stray_read,
    output logic       [NUM_PINS-1:0][ERRCNT_W-1:0] o_err_cnt
);

  // SIZES
  localparam int FIFO_DEPTH = 16;
  localparam int PTR_W = $clog2(FIFO_DEPTH);
  localparam int COUNT_W = PTR_W + 1;
  localparam int VOTE_W = 4;

  localparam logic [VOTE_W-1:0] VOTE_MAX = '1;
  localparam logic [ERRCNT_W-1:0] ERRCNT_MAX = '1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [VOTE_W-1:0] vote_t;
  typedef logic [ERRCNT_W-1:0] errcnt_t;
  typedef logic [PINS_PER_LANE-1:0] lane_pins_t;

  typedef struct packed {
    logic capture;
    logic last;
    tag_t tag;
  } burst_t;

  // READ ORDER FIFOS
  lane_mask_t                                 push;
  lane_mask_t                                 beat;
  lane_mask_t                                 pop;
  lane_mask_t                                 stray;
  lane_mask_t                                 fifo_full;
  lane_mask_t                                 fifo_empty;
  burst_t     [NUM_LANES-1:0]                 fifo_head;
  burst_t     [NUM_LANES-1:0][FIFO_DEPTH-1:0] fifo_r;
  ptr_t       [NUM_LANES-1:0]                 wr_ptr_r;
  ptr_t       [NUM_LANES-1:0]                 rd_ptr_r;
  count_t     [NUM_LANES-1:0]                 count_r;

  assign push = i_rd_issue_valid ? i_rd_issue.lane_mask : '0;
  assign beat = i_rd_valid;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_fifo
    assign fifo_empty[lane] = count_r[lane] == '0;
    assign fifo_full[lane] = count_r[lane] == count_t'(FIFO_DEPTH);
    assign fifo_head[lane] = fifo_r[lane][rd_ptr_r[lane]];

    // A beat that finds its FIFO empty is stray, even if a push lands in the
    // same cycle, because a read can never return in the cycle it is issued.
    // So is a beat of the other kind than the oldest issue.
    assign pop[lane] = beat[lane] && !fifo_empty[lane] &&
        fifo_head[lane].capture == i_rd_capture[lane];
    assign stray[lane] = beat[lane] && !pop[lane];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r[lane] <= '0;
        rd_ptr_r[lane] <= '0;
        count_r[lane]  <= '0;
      end else if (i_seq_start) begin
        wr_ptr_r[lane] <= '0;
        rd_ptr_r[lane] <= '0;
        count_r[lane]  <= '0;
      end else begin
        if (push[lane] && !fifo_full[lane]) begin
          wr_ptr_r[lane] <= wr_ptr_r[lane] + ptr_t'(1);
        end
        if (pop[lane]) begin
          rd_ptr_r[lane] <= rd_ptr_r[lane] + ptr_t'(1);
        end
        if (push[lane] && !fifo_full[lane] && !pop[lane]) begin
          count_r[lane] <= count_r[lane] + count_t'(1);
        end else if (pop[lane] && !(push[lane] && !fifo_full[lane])) begin
          count_r[lane] <= count_r[lane] - count_t'(1);
        end
      end
    end

    // Entries are written before they are read, so the storage has no reset.
    always_ff @(posedge i_clk) begin
      if (push[lane] && !fifo_full[lane]) begin
        fifo_r[lane][wr_ptr_r[lane]] <= '{
            capture: i_rd_issue.capture,
            last: i_rd_issue.last,
            tag: i_rd_issue.tag
        };
      end
    end
  end : g_fifo

  // STAGE 0, INPUT REGISTER
  // The read beat waits here for the expected beat from the pattern generator.
  lane_mask_t                 s0_valid_r;
  lane_mask_t                 s0_stray_r;
  burst_t     [NUM_LANES-1:0] s0_burst_r;
  lane_data_t [NUM_LANES-1:0] s0_data_r;
  lane_mask_t                 s0_preamble_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= '0;
      s0_stray_r <= '0;
    end else begin
      s0_valid_r <= pop;
      s0_stray_r <= stray;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (pop[lane]) begin
        s0_burst_r[lane]    <= fifo_head[lane];
        s0_data_r[lane]     <= i_rd_data[lane];
        s0_preamble_r[lane] <= i_preamble[lane];
      end
    end
  end

  // STAGE 1, COMPARE
  lane_pins_t [NUM_LANES-1:0] s1_fail_nxt;
  lane_mask_t                 s1_valid_r;
  burst_t     [NUM_LANES-1:0] s1_burst_r;
  lane_pins_t [NUM_LANES-1:0] s1_fail_r;
  lane_mask_t                 s1_preamble_r;

  always_comb begin
    lane_data_t diff;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      diff = (s0_data_r[lane] ^ i_exp_data[lane]) & i_exp_mask[lane];
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        s1_fail_nxt[lane][pin] = 1'b0;
        for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
          s1_fail_nxt[lane][pin] = s1_fail_nxt[lane][pin] | diff[ui*PINS_PER_LANE+pin];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= '0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (s0_valid_r[lane]) begin
        s1_burst_r[lane]    <= s0_burst_r[lane];
        s1_fail_r[lane]     <= s1_fail_nxt[lane];
        s1_preamble_r[lane] <= s0_preamble_r[lane];
      end
    end
  end

  // POINT TRACKING
  // A push whose tag differs from the open point starts a new point and
  // drops the votes of the old one, which is how an aborted point is retired.
  logic       point_fire;
  lane_mask_t open_r;
  lane_mask_t open_nxt;
  lane_mask_t done_r;
  lane_mask_t done_nxt;
  lane_mask_t lane_done;
  tag_t       point_tag_r;
  tag_t       point_tag_nxt;

  assign point_fire = open_r != '0 && (open_r & ~done_r) == '0;

  always_comb begin
    open_nxt      = point_fire ? '0 : open_r;
    done_nxt      = point_fire ? '0 : done_r | lane_done;
    point_tag_nxt = point_tag_r;
    if (i_rd_issue_valid) begin
      if (open_nxt == '0 || i_rd_issue.tag != point_tag_r) begin
        open_nxt      = i_rd_issue.lane_mask;
        done_nxt      = '0;
        point_tag_nxt = i_rd_issue.tag;
      end else begin
        open_nxt = open_nxt | i_rd_issue.lane_mask;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= '0;
      done_r      <= '0;
      point_tag_r <= '0;
    end else if (i_seq_start) begin
      open_r <= '0;
      done_r <= '0;
    end else begin
      open_r      <= open_nxt;
      done_r      <= done_nxt;
      point_tag_r <= point_tag_nxt;
    end
  end

  // STAGE 2, VOTE
  // Votes restart whenever a burst carries a tag other than the counted one.
  vote_t      [NUM_LANES-1:0][PINS_PER_LANE-1:0] pass_cnt_r;
  vote_t      [NUM_LANES-1:0][PINS_PER_LANE-1:0] fail_cnt_r;
  vote_t      [NUM_LANES-1:0][PINS_PER_LANE-1:0] pass_cnt_nxt;
  vote_t      [NUM_LANES-1:0][PINS_PER_LANE-1:0] fail_cnt_nxt;
  lane_mask_t                                    counting_r;
  lane_mask_t                                    counting_nxt;
  tag_t       [NUM_LANES-1:0]                    count_tag_r;
  tag_t       [NUM_LANES-1:0]                    count_tag_nxt;
  lane_pins_t [NUM_LANES-1:0]                    pass_r;
  lane_pins_t [NUM_LANES-1:0]                    pass_nxt;
  vote_t      [NUM_LANES-1:0]                    seen_cnt_r;
  vote_t      [NUM_LANES-1:0]                    missed_cnt_r;
  vote_t      [NUM_LANES-1:0]                    seen_cnt_nxt;
  vote_t      [NUM_LANES-1:0]                    missed_cnt_nxt;
  lane_mask_t                                    preamble_r;
  lane_mask_t                                    preamble_nxt;
  lane_mask_t                                    s2_valid_r;

  always_comb begin
    logic  restart;
    vote_t pass_sum;
    vote_t fail_sum;
    restart        = 1'b0;
    pass_sum       = '0;
    fail_sum       = '0;
    pass_cnt_nxt   = pass_cnt_r;
    fail_cnt_nxt   = fail_cnt_r;
    seen_cnt_nxt   = seen_cnt_r;
    missed_cnt_nxt = missed_cnt_r;
    preamble_nxt   = preamble_r;
    counting_nxt   = counting_r;
    count_tag_nxt  = count_tag_r;
    pass_nxt       = pass_r;
    lane_done      = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      restart = !counting_r[lane] || count_tag_r[lane] != s1_burst_r[lane].tag;
      if (s1_valid_r[lane]) begin
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          pass_sum = restart ? '0 : pass_cnt_r[lane][pin];
          fail_sum = restart ? '0 : fail_cnt_r[lane][pin];
          if (s1_fail_r[lane][pin]) begin
            fail_sum = (fail_sum == VOTE_MAX) ? VOTE_MAX : fail_sum + vote_t'(1);
          end else begin
            pass_sum = (pass_sum == VOTE_MAX) ? VOTE_MAX : pass_sum + vote_t'(1);
          end
          pass_cnt_nxt[lane][pin] = pass_sum;
          fail_cnt_nxt[lane][pin] = fail_sum;
          pass_nxt[lane][pin]     = pass_sum > fail_sum;
        end

        // Preamble detect, voted beside the pins
        pass_sum = restart ? '0 : seen_cnt_r[lane];
        fail_sum = restart ? '0 : missed_cnt_r[lane];
        if (s1_preamble_r[lane]) begin
          pass_sum = (pass_sum == VOTE_MAX) ? VOTE_MAX : pass_sum + vote_t'(1);
        end else begin
          fail_sum = (fail_sum == VOTE_MAX) ? VOTE_MAX : fail_sum + vote_t'(1);
        end
        seen_cnt_nxt[lane] = pass_sum;
        missed_cnt_nxt[lane] = fail_sum;
        preamble_nxt[lane] = pass_sum > fail_sum;

        count_tag_nxt[lane] = s1_burst_r[lane].tag;
        counting_nxt[lane] = !s1_burst_r[lane].last;
        lane_done[lane]     = s1_burst_r[lane].last && open_r[lane] &&
            s1_burst_r[lane].tag == point_tag_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_cnt_r   <= '0;
      fail_cnt_r   <= '0;
      seen_cnt_r   <= '0;
      missed_cnt_r <= '0;
      counting_r   <= '0;
      count_tag_r  <= '0;
      pass_r       <= '0;
      preamble_r   <= '0;
    end else if (i_seq_start) begin
      counting_r <= '0;
    end else begin
      pass_cnt_r   <= pass_cnt_nxt;
      fail_cnt_r   <= fail_cnt_nxt;
      seen_cnt_r   <= seen_cnt_nxt;
      missed_cnt_r <= missed_cnt_nxt;
      counting_r   <= counting_nxt;
      count_tag_r  <= count_tag_nxt;
      pass_r       <= pass_nxt;
      preamble_r   <= preamble_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= '0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  // POINT RESULT
  point_res_t point_nxt;
  point_res_t point_r;
  logic       point_valid_r;
  logic       stray_r;

  always_comb begin
    point_nxt     = '0;
    point_nxt.tag = point_tag_r;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      point_nxt.pass[lane*PINS_PER_LANE+:PINS_PER_LANE] = open_r[lane] ? pass_r[lane] : '0;
      point_nxt.lane_pass[lane] = open_r[lane] && (&pass_r[lane]);
      point_nxt.preamble[lane] = open_r[lane] && preamble_r[lane];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      point_valid_r <= 1'b0;
      point_r       <= '0;
      stray_r       <= 1'b0;
    end else begin
      point_valid_r <= point_fire && !i_seq_start;
      stray_r       <= stray != '0;
      if (point_fire) begin
        point_r <= point_nxt;
      end
    end
  end

  assign o_point_valid = point_valid_r;
  assign o_point       = point_r;
  assign o_stray_read  = stray_r;

  // ERROR COUNTERS
  errcnt_t [NUM_PINS-1:0] err_cnt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_cnt_r <= '0;
    end else if (i_seq_start) begin
      err_cnt_r <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          if (s1_valid_r[lane] && s1_fail_r[lane][pin] &&
              err_cnt_r[lane*PINS_PER_LANE+pin] != ERRCNT_MAX) begin
            err_cnt_r[lane*PINS_PER_LANE+pin] <= err_cnt_r[lane*PINS_PER_LANE+pin] + errcnt_t'(1);
          end
        end
      end
    end
  end

  assign o_err_cnt = err_cnt_r;

  // PENDING READS
  // The stray flag and the last vote stage are included, so the gate stays
  // open long enough to raise and then clear the stray and result pulses.
  assign o_rd_pending = ~fifo_empty | s0_valid_r | s0_stray_r | s1_valid_r | s2_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane_check
    thn_cmp_fifo_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push[lane] && fifo_full[lane] |-> pop[lane])
    else $error("thn_cmp: read-order FIFO of lane %0d overflows", lane);

    thn_cmp_fifo_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r[lane] <= count_t'(FIFO_DEPTH))
    else $error("thn_cmp: FIFO count of lane %0d out of range", lane);

    thn_cmp_lane_tag_agrees :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r[lane] && s1_burst_r[lane].last && open_r[lane]
      |-> s1_burst_r[lane].tag == point_tag_r)
    else $error("thn_cmp: lane %0d ends a point with another tag", lane);
  end

  thn_cmp_result_needs_open_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_valid |-> $past(open_r) != '0)
  else $error("thn_cmp: point result without an open point");

  thn_cmp_result_is_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_point_valid |=> !o_point_valid)
  else $error("thn_cmp: point result held for more than one cycle");

  thn_cmp_result_lanes_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_point_valid |-> (o_point.lane_pass & ~$past(
      open_r
  )) == '0)
  else $error("thn_cmp: lane_pass set for a lane without reads");
`endif

endmodule
