// Unit testbench of the read compare and vote against a cycle model.
module tb_cmp;
  import thn_pkg::*;

  localparam int NUM_POINTS = 3000;
  localparam int SAT_POINTS = 4400;  // 15 failing bursts each, past 65,535
  localparam int LAT_MIN = 2;
  localparam int LAT_MAX = 30;
  localparam int VOTE_MAX = 15;
  localparam int ERRCNT_MAX = 65535;

  typedef struct packed {
    logic capture;
    logic last;
    tag_t tag;
  } entry_t;

  typedef struct {
    int   cycle;
    tag_t tag;
    logic last;
    logic capture;
  } return_t;

  // REFERENCE MODEL
  // Tracks the read order, votes and counters in issue and beat order, and
  // predicts the cycle in which each output shows the effect.
  class cmp_model;
    entry_t                         fifo           [NUM_LANES] [            $];
    logic                           counting       [NUM_LANES];
    tag_t                           count_tag      [NUM_LANES];
    int                             pass_cnt       [NUM_LANES] [PINS_PER_LANE];
    int                             fail_cnt       [NUM_LANES] [PINS_PER_LANE];
    int                             seen_cnt       [NUM_LANES];
    int                             missed_cnt     [NUM_LANES];
    logic                           lane_pre       [NUM_LANES];
    lane_mask_t                     open;
    lane_mask_t                     done;
    tag_t                           point_tag;
    logic       [PINS_PER_LANE-1:0] lane_bits      [NUM_LANES];
    point_res_t                     results[int];
    int                             err            [ NUM_PINS];
    int                             err_events[int]            [            $];
    int                             last_beat      [NUM_LANES];
    int                             last_stray     [NUM_LANES];
    int                             clear_at;

    function void reset(int cycle);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        fifo[lane].delete();
        counting[lane]   = 1'b0;
        count_tag[lane]  = '0;
        last_beat[lane]  = -100;
        last_stray[lane] = -100;
        lane_bits[lane]  = '0;
        lane_pre[lane]   = 1'b0;
        seen_cnt[lane]   = 0;
        missed_cnt[lane] = 0;
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          pass_cnt[lane][pin] = 0;
          fail_cnt[lane][pin] = 0;
        end
      end
      open = '0;
      done = '0;
      results.delete();
      err_events.delete();
      clear_at = cycle + 1;
    endfunction

    function void seq_start(int cycle);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        fifo[lane].delete();
        counting[lane] = 1'b0;
      end
      open = '0;
      done = '0;
      err_events.delete();
      clear_at = cycle + 1;
    endfunction

    // Counter values visible in the given cycle
    function void advance_counters(int cycle);
      if (cycle == clear_at) begin
        foreach (err[pin]) err[pin] = 0;
      end
      if (err_events.exists(cycle)) begin
        foreach (err_events[cycle][i]) begin
          if (err[err_events[cycle][i]] < ERRCNT_MAX) err[err_events[cycle][i]]++;
        end
        err_events.delete(cycle);
      end
    endfunction

    // Returns 1 if the beat was stray
    function bit beat(int cycle, int lane, lane_data_t rd, lane_data_t exp, lane_data_t mask,
                      bit capture, bit preamble);
      entry_t                     head;
      logic   [PINS_PER_LANE-1:0] fail;
      logic   [PINS_PER_LANE-1:0] pass;
      if (fifo[lane].size() == 0 || fifo[lane][0].capture != capture) begin
        last_stray[lane] = cycle;
        return 1'b1;
      end
      head            = fifo[lane].pop_front();
      last_beat[lane] = cycle;

      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        fail[pin] = 1'b0;
        for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
          if (mask[ui*PINS_PER_LANE+pin] && rd[ui*PINS_PER_LANE+pin] != exp[ui*PINS_PER_LANE+pin])
            fail[pin] = 1'b1;
        end
        if (fail[pin]) err_events[cycle+3].push_back(lane * PINS_PER_LANE + pin);
      end

      if (!counting[lane] || count_tag[lane] != head.tag) begin
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          pass_cnt[lane][pin] = 0;
          fail_cnt[lane][pin] = 0;
        end
        seen_cnt[lane]   = 0;
        missed_cnt[lane] = 0;
      end
      if (preamble) seen_cnt[lane] = (seen_cnt[lane] < VOTE_MAX) ? seen_cnt[lane] + 1 : VOTE_MAX;
      else missed_cnt[lane] = (missed_cnt[lane] < VOTE_MAX) ? missed_cnt[lane] + 1 : VOTE_MAX;
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        if (fail[pin])
          fail_cnt[lane][pin] = (fail_cnt[lane][pin] < VOTE_MAX) ?
            fail_cnt[lane][pin] + 1 : VOTE_MAX;
        else
          pass_cnt[lane][pin] = (pass_cnt[lane][pin] < VOTE_MAX) ?
            pass_cnt[lane][pin] + 1 : VOTE_MAX;
        pass[pin] = pass_cnt[lane][pin] > fail_cnt[lane][pin];
      end
      count_tag[lane] = head.tag;
      counting[lane]  = !head.last;
      if (head.last && open[lane] && head.tag == point_tag) begin
        done[lane]      = 1'b1;
        lane_bits[lane] = pass;
        lane_pre[lane]  = seen_cnt[lane] > missed_cnt[lane];
      end
      return 1'b0;
    endfunction

    // Closes the point once every lane with reads has voted its last burst
    function void end_of_beats(int cycle);
      point_res_t result;
      if (open != '0 && (open & ~done) == '0) begin
        result     = '0;
        result.tag = point_tag;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (open[lane]) begin
            result.pass[lane*PINS_PER_LANE+:PINS_PER_LANE] = lane_bits[lane];
            result.lane_pass[lane] = &lane_bits[lane];
            result.preamble[lane] = lane_pre[lane];
          end
        end
        results[cycle+4] = result;
        open = '0;
        done = '0;
      end
    endfunction

    function void push(lane_mask_t mask, tag_t tag, logic last, logic capture);
      if (open == '0 || tag != point_tag) begin
        open      = mask;
        done      = '0;
        point_tag = tag;
      end else begin
        open |= mask;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (mask[lane]) fifo[lane].push_back('{capture: capture, last: last, tag: tag});
      end
    endfunction

    function lane_mask_t pending(int cycle);
      lane_mask_t bits;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bits[lane] = fifo[lane].size() != 0 || (cycle - last_beat[lane] <= 3) ||
            (cycle - last_stray[lane] == 1);
      end
      return bits;
    endfunction

    function bit stray_pulse(int cycle);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (cycle - last_stray[lane] == 1) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit quiet(int cycle);
      return pending(cycle) == '0 && results.size() == 0;
    endfunction
  endclass

  // DUT
  logic                                     clk;
  logic                                     rst_n;
  logic                                     seq_start;
  logic                                     rd_issue_valid;
  rd_issue_t                                rd_issue;
  lane_data_t [NUM_LANES-1:0]               rd_data;
  lane_mask_t                               rd_valid;
  lane_mask_t                               rd_capture;
  lane_mask_t                               preamble;
  lane_data_t [NUM_LANES-1:0]               exp_data;
  lane_data_t [NUM_LANES-1:0]               exp_mask;
  logic                                     point_valid;
  point_res_t                               point;
  lane_mask_t                               rd_pending;
  logic                                     stray_read;
  logic       [ NUM_PINS-1:0][ERRCNT_W-1:0] err_cnt;

  thn_cmp u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_seq_start     (seq_start),
      .i_rd_issue_valid(rd_issue_valid),
      .i_rd_issue      (rd_issue),
      .i_rd_data       (rd_data),
      .i_rd_valid      (rd_valid),
      .i_rd_capture    (rd_capture),
      .i_preamble      (preamble),
      .i_exp_data      (exp_data),
      .i_exp_mask      (exp_mask),
      .o_point_valid   (point_valid),
      .o_point         (point),
      .o_rd_pending    (rd_pending),
      .o_stray_read    (stray_read),
      .o_err_cnt       (err_cnt)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #5 clk = ~clk;

  // TEST STATE
  cmp_model   model;
  int         cycle_count;
  int         errors;
  int         checks;
  return_t    returns                                               [NUM_LANES] [            $];
  int         last_return                                           [NUM_LANES];
  lane_mask_t exp_pending;
  lane_data_t exp_next                                              [NUM_LANES];
  lane_data_t mask_next                                             [NUM_LANES];

  // Per-point stimulus knobs
  int         fail_rate                                             [NUM_LANES] [PINS_PER_LANE];
  int         preamble_rate                                         [NUM_LANES];
  bit         capture_point;  // the point's issues are raw captures
  int         mask_mode;
  bit         in_reset;
  bit         checking;  // off until the first reset edge

  // Coverage counts
  int         points_seen;
  int         points_aborted;
  int         lane_pass_seen;
  int         lane_fail_seen;
  int         strays_seen;
  int         captures_sent;
  int         saturated_seen;
  int         split_votes;
  int         capture_points;
  int         preamble_seen                                         [        2];

  // ONE CYCLE
  // Checks the outputs of the current cycle at the falling edge, then drives
  // the inputs of the same cycle and tells the model about them.
  task automatic check_outputs();
    bit         want_valid;
    lane_mask_t want_pending;
    model.advance_counters(cycle_count);
    want_valid = model.results.exists(cycle_count);
    checks++;
    if (point_valid !== want_valid) begin
      errors++;
      $display("TEST FAILED: o_point_valid %b, want %b in cycle %0d", point_valid, want_valid,
               cycle_count);
    end else if (want_valid) begin
      if (point !== model.results[cycle_count]) begin
        errors++;
        $display("TEST FAILED: point tag %h pass %h lanes %b, want tag %h pass %h lanes %b",
                 point.tag, point.pass, point.lane_pass, model.results[cycle_count].tag,
                 model.results[cycle_count].pass, model.results[cycle_count].lane_pass);
      end
      points_seen++;
      lane_pass_seen += $countones(point.lane_pass);
      preamble_seen[0] += $countones(~point.preamble & model.results[cycle_count].lane_pass);
      preamble_seen[1] += $countones(point.preamble);
      lane_fail_seen += $countones(~point.lane_pass);
    end
    if (want_valid) model.results.delete(cycle_count);
    want_pending = model.pending(cycle_count);
    if (rd_pending !== want_pending) begin
      errors++;
      $display("TEST FAILED: o_rd_pending %b, want %b in cycle %0d", rd_pending, want_pending,
               cycle_count);
    end
    if (stray_read !== model.stray_pulse(cycle_count)) begin
      errors++;
      $display("TEST FAILED: o_stray_read %b in cycle %0d", stray_read, cycle_count);
    end
    if (stray_read === 1'b1) strays_seen++;
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      if (err_cnt[pin] !== ERRCNT_W'(model.err[pin])) begin
        errors++;
        $display("TEST FAILED: pin %0d error count %0d, want %0d in cycle %0d", pin, err_cnt[pin],
                 model.err[pin], cycle_count);
      end
      if (err_cnt[pin] == ERRCNT_W'(ERRCNT_MAX)) saturated_seen++;
    end
  endtask

  function automatic void make_beat(int lane, output lane_data_t rd, output lane_data_t exp,
                                    output lane_data_t mask);
    logic [UI_PER_CYCLE-1:0] flips;
    for (int word = 0; word < LANE_BITS; word += 32) begin
      exp[word+:32] = $urandom;
    end
    mask = '1;
    case (mask_mode)
      1:
      for (int bit_index = 0; bit_index < LANE_BITS; bit_index++)
      mask[bit_index] = $urandom_range(0, 3) != 0;
      2:
      for (int ui_index = 0; ui_index < UI_PER_CYCLE; ui_index++)
      mask[ui_index*PINS_PER_LANE+PINS_PER_LANE-1] = 1'b0;
      default: ;
    endcase
    rd = exp;
    for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
      if ($urandom_range(0, 99) < fail_rate[lane][pin]) begin
        flips = UI_PER_CYCLE'($urandom_range(0, 3) == 0 ? $urandom : 0);
        flips[$urandom_range(0, UI_PER_CYCLE-1)] = 1'b1;
        for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
          if (flips[ui]) rd[ui*PINS_PER_LANE+pin] = !rd[ui*PINS_PER_LANE+pin];
        end
      end
    end
    // Flips under a zero mask bit must not count
    if ($urandom_range(0, 3) == 0) begin
      for (int bit_index = 0; bit_index < LANE_BITS; bit_index++) begin
        if (!mask[bit_index] && $urandom_range(0, 1) == 0) rd[bit_index] = !rd[bit_index];
      end
    end
  endfunction

  task automatic cycle(bit issue, lane_mask_t issue_mask, tag_t tag, bit last, bit start,
                       int stray_rate, int capture_rate);
    lane_mask_t beats;
    lane_data_t rd;
    lane_data_t exp;
    lane_data_t mask;
    @(negedge clk);
    if (checking) check_outputs();

    if (in_reset) begin
      checking       = 1'b1;
      rst_n          = 1'b0;
      rd_issue_valid = 1'($urandom);
      rd_issue       = rd_issue_t'($urandom);
      rd_valid       = lane_mask_t'($urandom);
      rd_capture     = lane_mask_t'($urandom);
      preamble       = lane_mask_t'($urandom);
      seq_start      = 1'($urandom);
      exp_pending    = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        returns[lane].delete();
        last_return[lane] = -1;
      end
      model.reset(cycle_count);
      cycle_count++;
      return;
    end
    rst_n          = 1'b1;
    rd_issue_valid = issue;
    rd_issue       = rd_issue_t'($urandom);
    seq_start      = start;
    if (issue) begin
      rd_issue.lane_mask = issue_mask;
      rd_issue.tag       = tag;
      rd_issue.last      = last;
      rd_issue.capture   = capture_point;
    end
    rd_valid   = '0;
    rd_capture = '0;
    preamble   = lane_mask_t'($urandom);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int word = 0; word < LANE_BITS; word += 32) begin
        rd_data[lane][word+:32]  = $urandom;
        exp_data[lane][word+:32] = $urandom;
        exp_mask[lane][word+:32] = $urandom;
      end
      if (exp_pending[lane]) begin
        exp_data[lane] = exp_next[lane];
        exp_mask[lane] = mask_next[lane];
      end
    end
    exp_pending = '0;

    // Beats of this cycle
    beats = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bit kind;
      kind = capture_point;
      if (returns[lane].size() != 0 && returns[lane][0].cycle == cycle_count) begin
        kind = returns[lane][0].capture;
        void'(returns[lane].pop_front());
        beats[lane] = 1'b1;
      end else if (model.fifo[lane].size() == 0 && $urandom_range(0, 999) < stray_rate) begin
        kind        = 1'($urandom);
        beats[lane] = 1'b1;
      end else if ($urandom_range(0, 999) < capture_rate) begin
        // A beat of the other kind than the point's is stray
        kind        = !capture_point;
        beats[lane] = 1'b1;
        captures_sent++;
      end
      if (beats[lane]) begin
        make_beat(lane, rd, exp, mask);
        rd_valid[lane]    = 1'b1;
        rd_capture[lane]  = kind;
        preamble[lane]    = $urandom_range(0, 99) < preamble_rate[lane];
        rd_data[lane]     = rd;
        exp_pending[lane] = 1'b1;
        exp_next[lane]    = exp;
        mask_next[lane]   = mask;
        void'(model.beat(cycle_count, lane, rd, exp, mask, kind, preamble[lane]));
      end
    end
    model.end_of_beats(cycle_count);
    if (issue) model.push(issue_mask, tag, last, capture_point);
    if (start) model.seq_start(cycle_count);
    cycle_count++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) cycle(1'b0, '0, '0, 1'b0, 1'b0, 0, 0);
  endtask

  task automatic schedule(int lane, int latency, tag_t tag, bit last);
    return_t item;
    item.cycle = cycle_count + latency;
    if (item.cycle <= last_return[lane]) item.cycle = last_return[lane] + 1;
    item.tag          = tag;
    item.last         = last;
    item.capture      = capture_point;
    last_return[lane] = item.cycle;
    returns[lane].push_back(item);
  endtask

  // ONE POINT
  // Issues the bursts of one point and waits for its result, or for the
  // drain if the point is cut short.
  task automatic run_point(tag_t tag, lane_mask_t lanes, int bursts, int issued, int latency_max,
                           int jitter, bit gaps, int stray_rate, int capture_rate);
    int latency[NUM_LANES];
    int wait_cycles;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      latency[lane] = $urandom_range(LAT_MIN, latency_max);
    end
    for (int burst = 0; burst < issued; burst++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lanes[lane]) begin
          schedule(lane, latency[lane] + $urandom_range(0, jitter), tag, burst == bursts - 1);
        end
      end
      cycle(1'b1, lanes, tag, burst == bursts - 1, 1'b0, stray_rate, capture_rate);
      if (gaps && $urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(1, 2)) cycle(1'b0, '0, '0, 1'b0, 1'b0, stray_rate, capture_rate);
      end
    end
    wait_cycles = 0;
    while (!model.quiet(
        cycle_count
    ) && wait_cycles < 200) begin
      cycle(1'b0, '0, '0, 1'b0, 1'b0, stray_rate, capture_rate);
      wait_cycles++;
    end
    if (wait_cycles >= 200) begin
      errors++;
      $display("TEST FAILED: point %h did not drain", tag);
    end
  endtask

  function automatic lane_mask_t random_lanes();
    logic       [NUM_CHANNELS-1:0] channels;
    lane_mask_t                    lanes;
    if ($urandom_range(0, 4) == 0) begin
      lanes = lane_mask_t'($urandom_range(1, 255));
    end else begin
      channels = NUM_CHANNELS'($urandom_range(1, 15));
      for (int lane = 0; lane < NUM_LANES; lane++) lanes[lane] = channels[lane/2];
    end
    return lanes;
  endfunction

  task automatic reset_dut(int cycles);
    in_reset = 1'b1;
    idle(cycles);
    in_reset = 1'b0;
  endtask

  // STIMULUS
  initial begin
    tag_t tag;
    int   bursts;
    int   issued;
    int   rate_choice;

    model          = new();
    errors         = 0;
    checks         = 0;
    cycle_count    = 0;
    exp_pending    = '0;
    points_seen    = 0;
    points_aborted = 0;
    lane_pass_seen = 0;
    lane_fail_seen = 0;
    strays_seen    = 0;
    captures_sent  = 0;
    saturated_seen = 0;
    split_votes    = 0;
    capture_points = 0;
    preamble_seen  = '{0, 0};
    capture_point  = 1'b0;
    foreach (preamble_rate[lane]) preamble_rate[lane] = 0;
    in_reset = 1'b0;
    checking = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) last_return[lane] = -1;
    tag = tag_t'($urandom);
    model.reset(0);
    reset_dut(4);

    // RANDOM POINTS
    for (int index = 0; index < NUM_POINTS; index++) begin
      tag++;
      bursts = $urandom_range(1, 15);
      issued = bursts;
      if ($urandom_range(0, 19) == 0 && bursts > 1) begin
        issued = $urandom_range(1, bursts - 1);
        points_aborted++;
      end
      mask_mode   = $urandom_range(0, 5) < 4 ? 0 : $urandom_range(1, 2);
      rate_choice = $urandom_range(0, 3);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          case (rate_choice)
            0: fail_rate[lane][pin] = 0;
            1: fail_rate[lane][pin] = $urandom_range(0, 1) * 100;
            default: fail_rate[lane][pin] = 25 * $urandom_range(0, 4);
          endcase
        end
      end
      if (bursts % 2 == 0) split_votes++;
      capture_point = $urandom_range(0, 2) == 0;
      if (capture_point) capture_points++;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        preamble_rate[lane] = 50 * $urandom_range(0, 2);
      end
      run_point(tag, random_lanes(), bursts, issued, $urandom_range(LAT_MIN, LAT_MAX), 3,
                $urandom_range(0, 9) == 0, 20, 30);
      idle($urandom_range(0, 8));

      // Firmware start at a quiet moment, then a reset in mid-point
      if (index == NUM_POINTS / 3) begin
        cycle(1'b0, '0, '0, 1'b0, 1'b1, 0, 0);
        idle(2);
      end
      if (index == 2 * NUM_POINTS / 3) begin
        tag++;
        for (int burst = 0; burst < 6; burst++) begin
          for (int lane = 0; lane < NUM_LANES; lane++) schedule(lane, 3, tag, 1'b0);
          cycle(1'b1, 8'hFF, tag, 1'b0, 1'b0, 0, 0);
        end
        reset_dut(2);
        tag++;
        run_point(tag, 8'h0F, 3, 3, 4, 0, 1'b0, 0, 0);
      end
    end

    // SATURATION
    // Even pins of every lane fail on every burst until their counters stop.
    cycle(1'b0, '0, '0, 1'b0, 1'b1, 0, 0);
    mask_mode = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int pin = 0; pin < PINS_PER_LANE; pin++) fail_rate[lane][pin] = (pin % 2 == 0) ? 100 : 0;
    end
    for (int index = 0; index < SAT_POINTS; index++) begin
      tag++;
      run_point(tag, 8'hFF, 15, 15, LAT_MIN, 0, 1'b0, 0, 0);
    end
    idle(8);
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      if (err_cnt[pin] !== ((pin % PINS_PER_LANE) % 2 == 0 ? 16'hFFFF : 16'h0000)) begin
        errors++;
        $display("TEST FAILED: pin %0d error count %0d after the saturation run", pin,
                 err_cnt[pin]);
      end
    end

    // Counters clear on a firmware start
    cycle(1'b0, '0, '0, 1'b0, 1'b1, 0, 0);
    idle(2);
    if (err_cnt !== '0) begin
      errors++;
      $display("TEST FAILED: error counters not cleared by i_seq_start");
    end

    // Enough happened for the checks to mean something
    if (points_seen < NUM_POINTS / 2 || lane_pass_seen == 0 || lane_fail_seen == 0 ||
        strays_seen == 0 || captures_sent == 0 || saturated_seen == 0 || points_aborted == 0 ||
        capture_points < NUM_POINTS / 5 || preamble_seen[0] == 0 || preamble_seen[1] == 0) begin
      errors++;
      $display("TEST FAILED: thin stimulus, points %0d pass %0d fail %0d strays %0d", points_seen,
               lane_pass_seen, lane_fail_seen, strays_seen);
    end

    $display("cmp: %0d cycles, %0d points, %0d cut short, %0d strays, %0d errors", cycle_count,
             points_seen, points_aborted, strays_seen, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
