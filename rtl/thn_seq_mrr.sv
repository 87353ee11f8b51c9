// Capture of mode-register read values in frame order, from the beats each lane owes.
module thn_seq_mrr
  import thn_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [          15:0] i_rd_timeout,
    input logic [MRR_TIME_W-1:0] i_time,        // ungated time base
    input logic [MRR_TIME_W-1:0] i_time_lag,

    // MRR frames
    input  logic             i_issue,
    input  lane_mask_t       i_lanes,      // lanes that answer the frame
    input  lane_t            i_lane,       // lane the value is taken from
    input  rank_t            i_rank,
    input  logic       [1:0] i_dst,
    input  tbl_idx_t         i_err_entry,
    output logic             o_full,
    output logic             o_idle,
    output logic             o_work,       // a value or pulse needs the clock
    output logic             o_due,        // a deadline is reached
    output lane_mask_t       o_owed,

    // Timeout of the oldest value
    output logic     o_timeout,
    output tbl_idx_t o_timeout_entry,

    // Read beats
    input lane_mask_t                      i_rd_valid,
    input lane_mask_t                      i_rd_capture,
    input logic       [NUM_LANES-1:0][7:0] i_rd_ui0,

    // Values
    output logic        o_mrr_valid,
    output logic  [7:0] o_mrr_data,
    output logic  [1:0] o_mrr_dst,
    output lane_t       o_mrr_lane,
    output rank_t       o_mrr_rank
);

  localparam int DEPTH = MRR_DEPTH;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int SEQ_W = MRR_BEAT_W;
  localparam int TIME_W = MRR_TIME_W;
  localparam logic [SEQ_W-1:0] OWED_MAX = '1;

  // TIME BASE
  // The time base runs on the ungated clock, so deadlines hold while the
  // sequencer sleeps. A value is late once the lagged time reaches or passes
  // its deadline, so a beat in the cycle read timeout after the frame is still
  // taken. The compare takes the sign of the difference, because a value
  // queued behind one with a later deadline (the timeout lowered between
  // frames) reaches the head only after its own deadline. The time base is 4
  // times the largest timeout, so the difference of a value in the queue never
  // wraps.
  // Owed beats are kept up to the latest deadline of any frame, read timeout
  // plus one cycles after it. The flag is dropped once the deadline has
  // passed, so a deadline is never compared after the time base has wrapped.
  logic [TIME_W-1:0] expire_at_r;
  logic [TIME_W-1:0] expire_at_nxt;
  logic              expire_live_r;
  logic              expire_live_nxt;
  logic [TIME_W-1:0] expire_new;
  logic [TIME_W-1:0] expire_since;
  logic [TIME_W-1:0] expire_gain;
  logic              expired;

  assign expire_new   = i_time + TIME_W'(i_rd_timeout) + 1'b1;
  assign expire_since = i_time - expire_at_r;
  assign expire_gain  = expire_new - expire_at_r;
  assign expired      = !expire_live_r || !expire_since[TIME_W-1];

  always_comb begin
    expire_at_nxt   = expire_at_r;
    expire_live_nxt = expire_live_r && !expired;
    if (i_issue) begin
      expire_live_nxt = 1'b1;
      if (expired || !expire_gain[TIME_W-1]) begin
        expire_at_nxt = expire_new;
      end
    end
  end

  // BEATS OWED PER LANE
  logic [NUM_LANES-1:0][SEQ_W-1:0] issued_r;
  logic [NUM_LANES-1:0][SEQ_W-1:0] taken_r;
  logic [NUM_LANES-1:0][SEQ_W-1:0] issued_nxt;
  logic [NUM_LANES-1:0][SEQ_W-1:0] taken_nxt;
  lane_mask_t owed;
  lane_mask_t own_beat;
  logic owed_full;

  always_comb begin
    owed_full = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      owed[lane]     = issued_r[lane] != taken_r[lane];
      own_beat[lane] = i_rd_valid[lane] && !i_rd_capture[lane] && owed[lane];
      if (i_lanes[lane] && (issued_r[lane] - taken_r[lane]) == OWED_MAX) begin
        owed_full = 1'b1;
      end
    end
  end

  always_comb begin
    issued_nxt = issued_r;
    taken_nxt  = taken_r;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (i_issue && i_lanes[lane]) begin
        issued_nxt[lane] = issued_r[lane] + 1'b1;
      end
      if (own_beat[lane]) begin
        taken_nxt[lane] = taken_r[lane] + 1'b1;
      end
    end
    // Beats that never came are no longer expected once every frame timed out.
    if (!i_issue && expired) begin
      taken_nxt = issued_r;
    end
  end

  // VALUES IN FRAME ORDER
  mrr_value_t [DEPTH-1:0] value_r;
  mrr_value_t [DEPTH-1:0] value_nxt;
  logic       [PTR_W-1:0] head_r;
  logic       [PTR_W-1:0] tail_r;
  logic       [  PTR_W:0] count_r;
  logic       [PTR_W-1:0] head_nxt;
  logic       [PTR_W-1:0] tail_nxt;
  logic       [  PTR_W:0] count_nxt;
  logic       [DEPTH-1:0] live;
  logic       [DEPTH-1:0] match;
  mrr_value_t             head;
  logic                   head_late;
  logic                   pop;
  logic                   flush;
  logic                   push;
  logic                   mrr_valid_nxt;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      live[slot] = (PTR_W'(unsigned'(slot)) - head_r) < count_r[PTR_W-1:0] || count_r[PTR_W];
      match[slot] = live[slot] && !value_r[slot].got && own_beat[value_r[slot].lane]
                 && taken_r[value_r[slot].lane] == value_r[slot].beat;
    end
  end

  logic [TIME_W-1:0] head_since;  // lagged time less the head's deadline
  logic              head_ready;  // the head value is in, or its beat is
  logic [       7:0] head_data;

  assign head = value_r[head_r];
  assign head_since = i_time_lag - head.deadline;
  assign head_late = count_r != '0 && !head.got && !match[head_r] && !head_since[TIME_W-1];

  // The head is passed on in the cycle of its beat, so a value that arrives
  // in order keeps the clock open only for its beat and for its pulse.
  assign head_ready = count_r != '0 && (head.got || match[head_r]);
  assign head_data = head.got ? head.data : i_rd_ui0[head.lane];

  always_comb begin
    value_nxt     = value_r;
    mrr_valid_nxt = 1'b0;
    pop           = 1'b0;
    flush         = 1'b0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (match[slot]) begin
        value_nxt[slot].got  = 1'b1;
        value_nxt[slot].data = i_rd_ui0[value_r[slot].lane];
      end
    end
    if (head_ready) begin
      mrr_valid_nxt = 1'b1;
      pop           = 1'b1;
    end else if (head_late) begin
      flush = 1'b1;
    end
    if (push) begin
      value_nxt[tail_r].lane     = i_lane;
      value_nxt[tail_r].rank     = i_rank;
      value_nxt[tail_r].dst      = i_dst;
      value_nxt[tail_r].entry    = i_err_entry;
      value_nxt[tail_r].beat     = issued_r[i_lane];
      value_nxt[tail_r].deadline = i_time + TIME_W'(i_rd_timeout);
      value_nxt[tail_r].got      = 1'b0;
      value_nxt[tail_r].data     = '0;
    end
  end

  // Values behind a late one are dropped, and their beats stay owed. A frame
  // sent in the cycle a value is found late is dropped the same way.
  assign push = i_issue && !flush;

  always_comb begin
    head_nxt  = head_r;
    tail_nxt  = tail_r;
    count_nxt = count_r;
    if (flush) begin
      head_nxt  = tail_r;
      count_nxt = '0;
    end else if (pop) begin
      head_nxt  = head_r + 1'b1;
      count_nxt = count_r - 1'b1;
    end
    if (push) begin
      tail_nxt  = tail_r + 1'b1;
      count_nxt = count_nxt + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expire_at_r <= '0;
      expire_live_r <= 1'b0;
      issued_r <= '0;
      taken_r <= '0;
      value_r <= '0;
      head_r <= '0;
      tail_r <= '0;
      count_r <= '0;
    end else begin
      expire_at_r <= expire_at_nxt;
      expire_live_r <= expire_live_nxt;
      issued_r <= issued_nxt;
      taken_r <= taken_nxt;
      value_r <= value_nxt;
      head_r <= head_nxt;
      tail_r <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // OUTPUTS
  logic           mrr_valid_r;
  logic     [7:0] mrr_data_r;
  logic     [1:0] mrr_dst_r;
  lane_t          mrr_lane_r;
  rank_t          mrr_rank_r;
  logic           timeout_r;
  tbl_idx_t       timeout_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mrr_valid_r     <= 1'b0;
      mrr_data_r      <= '0;
      mrr_dst_r       <= '0;
      mrr_lane_r      <= '0;
      mrr_rank_r      <= '0;
      timeout_r       <= 1'b0;
      timeout_entry_r <= '0;
    end else begin
      mrr_valid_r <= mrr_valid_nxt;
      timeout_r   <= flush;
      if (mrr_valid_nxt) begin
        mrr_data_r <= head_data;
        mrr_dst_r  <= head.dst;
        mrr_lane_r <= head.lane;
        mrr_rank_r <= head.rank;
      end
      if (flush) begin
        timeout_entry_r <= head.entry;
      end
    end
  end

  assign o_full = count_r[PTR_W] || owed_full;
  assign o_idle = count_r == '0 && owed == '0 && !timeout_r;
  assign o_timeout = timeout_r;
  assign o_owed = owed;

  // Work of the clock: a value to pass on, a late head to flush and owed
  // beats that expire. Beats wake the sequencer by themselves. The value
  // pulse is dropped by thn_seq after one cycle, so it needs no edge.
  assign o_work = (count_r != '0 && head.got) || timeout_r;
  // The due flag leaves the beat match out, so no read valid reaches the
  // clock gate through it. A beat in the deadline cycle wakes by itself.
  assign o_due = (count_r != '0 && !head.got && !head_since[TIME_W-1])
              || (expire_live_r && expired);
  assign o_timeout_entry = timeout_entry_r;
  assign o_mrr_valid = mrr_valid_r;
  assign o_mrr_data = mrr_data_r;
  assign o_mrr_dst = mrr_dst_r;
  assign o_mrr_lane = mrr_lane_r;
  assign o_mrr_rank = mrr_rank_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic owed_overflow;

  always_comb begin
    owed_overflow = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (i_issue && i_lanes[lane] && (issued_r[lane] - taken_r[lane]) == OWED_MAX) begin
        owed_overflow = 1'b1;
      end
    end
  end

  thn_seq_mrr_issue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !o_full && !owed_overflow);

  thn_seq_mrr_value_lane_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> i_lanes[i_lane]);

  thn_seq_mrr_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (push && !pop) |-> !live[tail_r]);

  thn_seq_mrr_nothing_after_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_timeout |-> !i_issue);

  thn_seq_mrr_value_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r != '0 && !head.got) |-> owed[head.lane]);

  thn_seq_mrr_taken_behind_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r != '0 && !head.got) |-> (head.beat - taken_r[head.lane]) < (issued_r[head.lane] - taken_r[head.lane]));

  // A deadline is never further ahead than the largest timeout. One that
  // seems to be has wrapped, and the sign compare would miss it.
  logic [DEPTH-1:0] ahead_too_far;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      automatic logic [TIME_W-1:0] since = i_time_lag - value_r[slot].deadline;
      ahead_too_far[slot] = live[slot] && !value_r[slot].got &&
          $signed(since) < -$signed(TIME_W'(2 ** 16));
    end
  end

  thn_seq_mrr_deadline_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ahead_too_far == '0);

  thn_seq_mrr_late_at_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r != '0 && !head.got && !match[head_r] && i_time_lag == head.deadline |-> flush);
`endif

endmodule
