// Unit testbench of thn_drift, with a reference model of the drift tracking rules.
module tb_drift #(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1,
    parameter bit INBAND_TRACKING = 1'b1
);
  import thn_pkg::*;

  localparam int CHAN_PINS = 2 * PINS_PER_LANE;
  localparam int LAT_MIN = 6;  // beat to step request, in cycles
  localparam int LAT_MAX = 5 + 2 * NUM_RANKS;
  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;
  localparam tbl_idx_t START_IDX = 7'd10;
  localparam tbl_idx_t READ_IDX = 7'd20;
  localparam tbl_idx_t REMEASURE_IDX = 7'd30;

  // DUT PORTS
  logic                                            clk = 1'b0;
  logic                                            rst_n = 1'b0;
  cfg_t                                            cfg;
  logic                                            bus_held = 1'b0;
  logic                                            seq_busy = 1'b0;
  logic                                            lp_active = 1'b0;
  logic                                            switch_pulse = 1'b0;
  logic         [NUM_LANES-1:0]                    rd_valid = '0;
  logic         [NUM_LANES-1:0]                    rd_capture = '0;
  rank_t        [NUM_LANES-1:0]                    rd_rank = '0;
  logic         [NUM_LANES-1:0][PINS_PER_LANE-1:0] rd_early = '0;
  logic         [NUM_LANES-1:0][PINS_PER_LANE-1:0] rd_late = '0;
  logic                                            sub_req;
  tbl_idx_t                                        sub_idx;
  logic                                            sub_remeasure;
  logic                                            sub_done = 1'b0;
  logic                                            retrain_start;
  logic                                            retrain_event;
  logic                                            mrr_valid = 1'b0;
  logic         [          7:0]                    mrr_data = '0;
  logic         [          1:0]                    mrr_dst = '0;
  lane_t                                           mrr_lane = '0;
  rank_t                                           mrr_rank = '0;
  logic                                            trk_valid;
  rank_t                                           trk_rank;
  logic                                            trk_wr;
  pin_mask_t                                       trk_up;
  pin_mask_t                                       trk_down;
  trk_applied_t                                    trk_applied;
  logic                                            remeasure_req = 1'b0;
  logic                                            retrain_req = 1'b0;
  logic                                            commit = 1'b0;
  commit_t                                         commit_data;
  commit_t                                         commit_next;  // data of commit_once
  osc_t         [NUM_RANKS-1:0][    NUM_LANES-1:0] osc_base;
  logic         [NUM_RANKS-1:0][    NUM_LANES-1:0] osc_valid;
  logic                                            base_load = 1'b0;
  row_sel_t                                        base_sel = '0;
  osc_t                                            base_value = '0;
  logic                                            base_valid = 1'b0;
  logic                                            busy;
  span_t        [NUM_RANKS-1:0][     NUM_PINS-1:0] live_left = '0;
  span_t        [NUM_RANKS-1:0][     NUM_PINS-1:0] live_right = '0;
  logic         [NUM_RANKS-1:0][     NUM_PINS-1:0] pend_up = '0;
  logic         [NUM_RANKS-1:0][     NUM_PINS-1:0] pend_down = '0;
  pin_mask_t    [NUM_RANKS-1:0]                    rd_held;
  hold_info_t                                      hold_info;
  logic                                            nudge_walk;

  thn_drift #(
      .NUM_RANKS      (NUM_RANKS),
      .PER_BIT_DESKEW (PER_BIT_DESKEW),
      .INBAND_TRACKING(INBAND_TRACKING)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_bus_held     (bus_held),
      .i_seq_busy     (seq_busy),
      .i_lp_active    (lp_active),
      .i_switch       (switch_pulse),
      .i_rd_valid     (rd_valid),
      .i_rd_capture   (rd_capture),
      .i_rd_rank      (rd_rank),
      .i_rd_early     (rd_early),
      .i_rd_late      (rd_late),
      .o_sub_req      (sub_req),
      .o_sub_idx      (sub_idx),
      .o_sub_remeasure(sub_remeasure),
      .i_sub_done     (sub_done),
      .o_retrain_start(retrain_start),
      .o_retrain_event(retrain_event),
      .i_mrr_valid    (mrr_valid),
      .i_mrr_data     (mrr_data),
      .i_mrr_dst      (mrr_dst),
      .i_mrr_lane     (mrr_lane),
      .i_mrr_rank     (mrr_rank),
      .o_trk_valid    (trk_valid),
      .o_trk_rank     (trk_rank),
      .o_trk_wr       (trk_wr),
      .o_trk_up       (trk_up),
      .o_trk_down     (trk_down),
      .i_trk_applied  (trk_applied),
      .i_remeasure_req(remeasure_req),
      .i_retrain_req  (retrain_req),
      .o_rd_held      (rd_held),
      .o_hold_info    (hold_info),
      .i_commit       (commit),
      .i_commit_data  (commit_data),
      .i_live_rd_left (live_left),
      .i_live_rd_right(live_right),
      .i_live_rd_pend_up  (pend_up),
      .i_live_rd_pend_down(pend_down),
      .o_osc_base     (osc_base),
      .o_osc_valid    (osc_valid),
      .i_base_load    (base_load),
      .i_base_sel     (base_sel),
      .i_base_value   (base_value),
      .i_base_valid   (base_valid),
      .o_nudge_walk   (nudge_walk),
      .o_busy         (busy)
  );

  always #5 clk = !clk;

  // CHECKS
  int errors = 0;
  int cycle = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 30) $display("[cycle %0d] TEST FAILED: %s", cycle, what);
  endfunction

  // IN-BAND REFERENCE MODEL
  typedef struct {
    bit up;
    int beat;
  } event_t;

  int     sum              [MAX_RANKS][NUM_PINS];
  int     last_dir         [MAX_RANKS][NUM_PINS];  // 0 none, 1 up, 2 down
  event_t expected         [MAX_RANKS][NUM_PINS]                          [$];
  int     inband_steps = 0;

  function automatic int filter_of(input int pin);
    return PER_BIT_DESKEW ? pin : (pin / PINS_PER_LANE) * PINS_PER_LANE;
  endfunction

  function automatic void model_clear_lane(input int rank, input int lane);
    for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
      sum[rank][pin]      = 0;
      last_dir[rank][pin] = 0;
      expected[rank][pin].delete();
      reset_states(rank, pin);
    end
  endfunction

  // One cycle of beats, as the filters see them
  function automatic void model_beats(input int now);
    int limit;
    limit = (cfg.el_thr == 0) ? 1 : int'(cfg.el_thr);
    if (!INBAND_TRACKING || !cfg.inband_en || bus_held) return;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!rd_valid[lane] || rd_capture[lane] || int'(rd_rank[lane]) >= NUM_RANKS) continue;
      for (int slot = 0; slot < (PER_BIT_DESKEW ? PINS_PER_LANE : 1); slot++) begin
        automatic int rank = int'(rd_rank[lane]);
        automatic int filter = lane * PINS_PER_LANE + slot;
        automatic int delta = 0;
        automatic int up_limit;
        automatic int down_limit;
        if (PER_BIT_DESKEW) begin
          delta = int'(rd_early[lane][slot]) - int'(rd_late[lane][slot]);
        end else begin
          delta = $countones(rd_early[lane]) - $countones(rd_late[lane]);
        end
        sum[rank][filter] += delta;
        if (sum[rank][filter] > 511) sum[rank][filter] = 511;
        if (sum[rank][filter] < -511) sum[rank][filter] = -511;
        up_limit   = limit + ((last_dir[rank][filter] == 2) ? int'(cfg.el_hyst) : 0);
        down_limit = limit + ((last_dir[rank][filter] == 1) ? int'(cfg.el_hyst) : 0);
        if (sum[rank][filter] >= up_limit || sum[rank][filter] <= -down_limit) begin
          automatic bit up = sum[rank][filter] >= up_limit;
          sum[rank][filter] = 0;
          last_dir[rank][filter] = up ? 1 : 2;
          inband_steps++;
          for (int pin = filter; pin < filter + (PER_BIT_DESKEW ? 1 : PINS_PER_LANE); pin++) begin
            expected[rank][pin].push_back('{up: up, beat: now});
          end
        end
      end
    end
  endfunction

  // Filter steps that meet in the queue: the same direction stays one step,
  // the opposite direction removes both. Result 0 none, 1 up, 2 down.
  function automatic int queued_after(input int held, input bit up);
    if (held == 0) return up ? 1 : 2;
    if (held == (up ? 1 : 2)) return held;
    return 0;
  endfunction

  // The queue of each pin is followed as a set of possible states, because a
  // filter step may enter it at any cycle its latency allows. A state holds
  // the number of expected steps that have entered, the queued step and the
  // cycles it has waited. A step seen on the port, or none while the pin's
  // group is sent, removes the states it contradicts.
  typedef struct {
    int entered;
    int held;
    int waited;
  } queue_state_t;

  queue_state_t states[MAX_RANKS][NUM_PINS][$];

  function automatic void reset_states(input int rank, input int pin);
    states[rank][pin].delete();
    states[rank][pin].push_back('{entered: 0, held: 0, waited: 0});
  endfunction

  function automatic void follow_queue(input int rank, input int pin, input int now);
    queue_state_t next[$];
    bit sent = trk_valid && !trk_wr && int'(trk_rank) == rank;
    int seen = !sent ? 0 : (trk_up[pin] ? 1 : (trk_down[pin] ? 2 : 0));
    int arrival = now - 1;  // cycle of the send and of the entries
    int total = expected[rank][pin].size();
    int drop;
    if (!sent && expected[rank][pin].size() == 0 && states[rank][pin].size() == 1
        && states[rank][pin][0].held == 0)
      return;
    foreach (states[rank][pin][index]) begin
      automatic queue_state_t state = states[rank][pin][index];
      automatic int held;
      automatic int entered;
      if (sent) begin
        if (state.held != seen) continue;
        state.held   = 0;
        state.waited = 0;
      end else if (state.held != 0) begin
        state.waited++;
        if (state.waited > 2 * NUM_RANKS + 1) continue;
      end
      held = state.held;
      entered = state.entered;
      // Entries of this cycle, in order, each one optional unless overdue
      forever begin
        automatic bit overdue = entered < total
            && expected[rank][pin][entered].beat + LAT_MAX - 2 <= arrival;
        if (!overdue) begin
          automatic bit known = 1'b0;
          foreach (next[other]) begin
            if (next[other].entered == entered && next[other].held == held
                && next[other].waited == (held == state.held ? state.waited : 0))
              known = 1'b1;
          end
          if (!known) begin
            next.push_back('{entered: entered, held: held,
                             waited: (held == state.held ? state.waited : 0)});
          end
        end
        if (entered >= total || expected[rank][pin][entered].beat + LAT_MIN - 2 > arrival) break;
        held = queued_after(held, expected[rank][pin][entered].up);
        entered++;
      end
    end
    if (next.size() == 0) begin
      fail($sformatf("read steps of rank %0d pin %0d do not follow its filter steps (seen %0d)",
                     rank, pin, seen));
      expected[rank][pin].delete();
      reset_states(rank, pin);
      return;
    end
    // Steps every state has taken in leave the list
    drop = next[0].entered;
    foreach (next[index]) if (next[index].entered < drop) drop = next[index].entered;
    repeat (drop) void'(expected[rank][pin].pop_front());
    foreach (next[index]) next[index].entered -= drop;
    states[rank][pin] = next;
  endfunction

  // OSCILLATOR REFERENCE MODEL
  int base[MAX_RANKS][NUM_LANES];
  bit base_ok[MAX_RANKS][NUM_LANES];
  int count[MAX_RANKS][NUM_LANES];
  bit count_ok[MAX_RANKS][NUM_LANES];
  int low_byte[MAX_RANKS][NUM_LANES];
  bit low_ok[MAX_RANKS][NUM_LANES];
  bit in_flight[MAX_RANKS][NUM_LANES];
  bit flight_up[MAX_RANKS][NUM_LANES];
  bit [CHAN_PINS-1:0] remain[MAX_RANKS][NUM_LANES];
  bit was_pending[MAX_RANKS][NUM_LANES];  // the last window found the step pending
  bit retried_osc[MAX_RANKS][NUM_LANES];
  bit parked[MAX_RANKS][NUM_LANES];  // dropped twice, waits for the next count
  int asked_at[MAX_RANKS][NUM_LANES];
  int osc_parks = 0;
  int osc_handoffs = 0;
  int owed_since[MAX_RANKS][NUM_LANES];
  int owing_since[MAX_RANKS][NUM_LANES];  // first cycle of the present owed step, or -1
  int base_change[MAX_RANKS][NUM_LANES];
  int hidden[MAX_RANKS][NUM_LANES];  // counts the DRAM reports
  int retrain_expected = 0;
  int retrain_requests = 0;  // retrain events asked for at the port
  int retrain_seen = 0;
  int osc_steps = 0;
  int baseline_moves = 0;

  function automatic bit tracked(input int lane);
    if (!cfg.osc_en) return 1'b0;
    if (lane % 2 == 0) return 1'b1;
    return !INBAND_TRACKING || !cfg.inband_en;
  endfunction

  function automatic int owes(input int rank, input int lane);  // 0 no, 1 up, 2 down
    int diff;
    if (!tracked(lane) || cfg.osc_step_thr == 0 || !base_ok[rank][lane]) return 0;
    if (!count_ok[rank][lane] || in_flight[rank][lane]) return 0;
    diff = count[rank][lane] - base[rank][lane];
    if (diff <= -int'(cfg.osc_step_thr)) return 1;
    if (diff >= int'(cfg.osc_step_thr)) return 2;
    return 0;
  endfunction

  // A load or commit does not empty the queue, so a step queued before it
  // still reaches the port
  int forgot_at[MAX_RANKS][NUM_LANES];

  function automatic void forget_osc(input int rank, input int lane);
    forgot_at[rank][lane] = cycle;
    count_ok[rank][lane]   = 1'b0;
    in_flight[rank][lane]  = 1'b0;
    owed_since[rank][lane] = -1;
  endfunction

  function automatic void model_byte(input int rank, input int lane, input bit high,
                                     input int value, input int now);
    if (rank >= NUM_RANKS) return;
    if (!high) begin
      low_byte[rank][lane] = value;
      low_ok[rank][lane]   = 1'b1;
      return;
    end
    if (!low_ok[rank][lane]) return;
    low_ok[rank][lane] = 1'b0;
    if (in_flight[rank][lane] && parked[rank][lane]) begin
      parked[rank][lane]   = 1'b0;
      asked_at[rank][lane] = now;
    end
    count[rank][lane]    = value * 256 + low_byte[rank][lane];
    count_ok[rank][lane] = 1'b1;
    if (!base_ok[rank][lane]) begin
      base[rank][lane]        = count[rank][lane];
      base_ok[rank][lane]     = 1'b1;
      base_change[rank][lane] = now;
    end else if (tracked(lane)) begin
      automatic int diff = count[rank][lane] - base[rank][lane];
      if (diff > int'(cfg.osc_retrain_thr) || diff < -int'(cfg.osc_retrain_thr)) begin
        retrain_expected++;
      end
    end
  endfunction

  // An oscillator step seen on the port
  function automatic void match_osc(input int rank, input int kind, input pin_mask_t pins,
                                    input bit up);
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      automatic int lane = 2 * chan + (kind == KIND_RD ? 1 : 0);
      automatic logic [CHAN_PINS-1:0] part = pins[chan*CHAN_PINS+:CHAN_PINS];
      if (part == '0) continue;
      if (kind == KIND_RD && nudge_held(rank, chan)) begin
        fail($sformatf("oscillator step of rank %0d channel %0d while a nudge step is outstanding",
                       rank, chan));
      end
      if (!in_flight[rank][lane] && cycle - forgot_at[rank][lane] <= 2 * NUM_RANKS + 4) begin
        continue;
      end
      if (!in_flight[rank][lane]) begin
        automatic int due = owes(rank, lane);
        if (due == 0 || (due == 1) != up) begin
          fail($sformatf("oscillator step rank %0d lane %0d up %0d not owed", rank, lane, up));
          continue;
        end
        if (part != '1) fail("first oscillator step does not cover the channel's 18 codes");
        trace($sformatf("in flight rank %0d lane %0d up %0d", rank, lane, up));
        in_flight[rank][lane] = 1'b1;
        flight_up[rank][lane] = up;
        remain[rank][lane]    = '1;
        retried_osc[rank][lane] = 1'b0;
        parked[rank][lane] = 1'b0;
        was_pending[rank][lane] = 1'b0;
        owed_since[rank][lane] = -1;
        osc_steps++;
      end else if (flight_up[rank][lane] != up || (part & ~remain[rank][lane]) != '0) begin
        fail($sformatf("oscillator step rank %0d lane %0d asks codes already stepped", rank, lane));
      end else if (parked[rank][lane]) begin
        fail($sformatf(
             "oscillator step rank %0d lane %0d asked again before its next count", rank, lane));
      end
    end
  endfunction

  function automatic void trace(input string what);
    if ($test$plusargs("trace")) $display("[cycle %0d] %s", cycle, what);
  endfunction

  function automatic void model_applied(input trk_applied_t applied, input int now);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic int kind = (lane % 2 == 0) ? KIND_WR : KIND_RD;
        automatic int chan = lane / 2;
        automatic logic [CHAN_PINS-1:0] moved;
        automatic logic [CHAN_PINS-1:0] held = '0;
        automatic logic [CHAN_PINS-1:0] dropped;
        if (!in_flight[rank][lane]) continue;
        moved = flight_up[rank][lane] ? applied.up[rank][kind][chan*CHAN_PINS+:CHAN_PINS]
            : applied.down[rank][kind][chan*CHAN_PINS+:CHAN_PINS];
        remain[rank][lane] &= ~moved;
        trace($sformatf(
              "applied rank %0d lane %0d moved %h remain %h", rank, lane, moved, remain[rank][lane]
              ));
        for (int bit_index = 0; bit_index < CHAN_PINS; bit_index++) begin
          held[bit_index] = pending[rank][kind][chan*CHAN_PINS+bit_index]
              == (flight_up[rank][lane] ? 1 : 2);
        end
        dropped = remain[rank][lane] & ~held;
        if (dropped != '0 && was_pending[rank][lane]) begin
          // Dropped: asked again once, then a DQO step hands the codes to the
          // nudge and a DQI step waits for the next count
          if (retried_osc[rank][lane] && kind == KIND_RD) begin
            remain[rank][lane] &= ~dropped;
            osc_handoffs++;
            for (int bit_index = 0; bit_index < CHAN_PINS; bit_index++) begin
              automatic int pin = chan * CHAN_PINS + bit_index;
              if (dropped[bit_index] && code_first(pin) == pin) begin
                nudge_gain(rank, pin, flight_up[rank][lane] ? 1 : -1);
              end
            end
          end else if (retried_osc[rank][lane]) begin
            parked[rank][lane] = 1'b1;
            osc_parks++;
          end else begin
            retried_osc[rank][lane] = 1'b1;
            asked_at[rank][lane] = now;
          end
        end
        was_pending[rank][lane] = 1'b0;
        if (remain[rank][lane] == '0) begin
          in_flight[rank][lane] = 1'b0;
          base[rank][lane] += flight_up[rank][lane] ? -int'(cfg.osc_step_thr)
              : int'(cfg.osc_step_thr);
          if (base[rank][lane] < 0) base[rank][lane] = 0;
          if (base[rank][lane] > 65535) base[rank][lane] = 65535;
          base_change[rank][lane] = now;
          baseline_moves++;
        end
      end
    end
  endfunction

  function automatic void check_osc(input int now);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (owes(rank, lane) == 0) owing_since[rank][lane] = -1;
        else if (owing_since[rank][lane] < 0) owing_since[rank][lane] = now;
        if (owes(rank, lane) != 0 && !(lane % 2 == 1 && nudge_held(rank, lane / 2))) begin
          if (owed_since[rank][lane] < 0) owed_since[rank][lane] = now;
          else if (now - owed_since[rank][lane] > 14) begin
            fail($sformatf("owed step of rank %0d lane %0d not made", rank, lane));
            owed_since[rank][lane] = now;
          end
        end else begin
          owed_since[rank][lane] = -1;
        end
        if (now - base_change[rank][lane] > 4) begin
          if (osc_valid[rank][lane] != base_ok[rank][lane]) begin
            fail($sformatf(
                 "baseline valid of rank %0d lane %0d is %0d", rank, lane, osc_valid[rank][lane]));
            base_change[rank][lane] = now;
          end else if (base_ok[rank][lane] && int'(osc_base[rank][lane]) != base[rank][lane]) begin
            fail($sformatf(
                 "baseline of rank %0d lane %0d is %0d, expected %0d",
                 rank,
                 lane,
                 osc_base[rank][lane],
                 base[rank][lane]
                 ));
            base_change[rank][lane] = now;
          end
        end
      end
    end
  endfunction

  // APPLY MODEL
  localparam int STEP_UNITS = 256;  // fractions of a fine step in a position
  int           pending      [MAX_RANKS][2][NUM_PINS];  // 0 none, 1 up, 2 down
  int           position     [MAX_RANKS][NUM_PINS];  // read code minus true center, in units
  int           net_applied  [MAX_RANKS][NUM_PINS];  // read steps applied, up minus down
  int           live_shift   [MAX_RANKS][NUM_PINS];  // read steps of the last window, up positive
  trk_applied_t applied_next;
  int           windows = 0;

  // Written distances of a code, as a commit or a set-point load leaves them
  function automatic void write_window(input int rank, input int pin, input int left,
                                       input int right);
    live_left[rank][pin]  = span_t'(left);
    live_right[rank][pin] = span_t'(right);
    live_shift[rank][pin] = 0;
  endfunction

  // An applied step keeps the window edges, so the live distances move with
  // the code in the cycle the pending step clears
  function automatic void shift_windows();
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        automatic int left = int'(live_left[rank][pin]) + live_shift[rank][pin];
        automatic int right = int'(live_right[rank][pin]) - live_shift[rank][pin];
        if (live_shift[rank][pin] == 0) continue;
        live_shift[rank][pin] = 0;
        live_left[rank][pin]  = span_t'(left < 0 ? 0 : (left > 255 ? 255 : left));
        live_right[rank][pin] = span_t'(right < 0 ? 0 : (right > 255 ? 255 : right));
      end
    end
  endfunction

  function automatic void apply_window(input int drop_percent);
    trace("window");
    applied_next = '0;
    applied_next.valid = 1'b1;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic int kind = (lane % 2 == 0) ? KIND_WR : KIND_RD;
        if (!in_flight[rank][lane]) continue;
        for (int bit_index = 0; bit_index < CHAN_PINS; bit_index++) begin
          automatic int pin = (lane / 2) * CHAN_PINS + bit_index;
          if (remain[rank][lane][bit_index]
              && pending[rank][kind][pin] == (flight_up[rank][lane] ? 1 : 2))
            was_pending[rank][lane] = 1'b1;
        end
      end
    end
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int pin = 0; pin < NUM_PINS; pin++) begin
          automatic bit kept = kind == KIND_RD && commit && commit_data.win_only
              && target_e'(commit_data.target) == TGT_RD && int'(commit_data.rank) == rank
              && commit_data.lane_mask[pin/PINS_PER_LANE];
          automatic bit drop = int'($urandom_range(99)) < drop_percent
              && (kind == KIND_WR || read_drops);
          if (kind == KIND_RD && pending[rank][kind][pin] == 1 && stuck_up[rank][pin]) drop = 1'b1;
          if (kind == KIND_RD && pending[rank][kind][pin] == 2 && stuck_down[rank][pin]) drop = 1'b1;
          if (kept) continue;
          // A nudge step seen in the window cycle is pending only from the next one
          if (kind == KIND_RD && pending[rank][kind][pin] != 0) nudge_out[rank][pin] = 0;
          if (pending[rank][kind][pin] != 0 && !drop) begin
            if (pending[rank][kind][pin] == 1) applied_next.up[rank][kind][pin] = 1'b1;
            else applied_next.down[rank][kind][pin] = 1'b1;
            if (kind == KIND_RD) begin
              position[rank][pin] += (pending[rank][kind][pin] == 1) ? STEP_UNITS : -STEP_UNITS;
              net_applied[rank][pin] += (pending[rank][kind][pin] == 1) ? 1 : -1;
              live_shift[rank][pin] += (pending[rank][kind][pin] == 1) ? 1 : -1;
            end
          end
          pending[rank][kind][pin] = 0;
        end
      end
    end
    windows++;
  endfunction

  // Before a window, every code a step is in flight for must be pending again,
  // or be asked for in the window's own cycle
  function automatic void check_reasked();
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic int kind = (lane % 2 == 0) ? KIND_WR : KIND_RD;
        if (!in_flight[rank][lane] || parked[rank][lane] || cycle - asked_at[rank][lane] < 8)
          continue;
        for (int bit_index = 0; bit_index < CHAN_PINS; bit_index++) begin
          automatic int pin = (lane / 2) * CHAN_PINS + bit_index;
          automatic
          bit
          arriving = trk_valid && int'(trk_rank) == rank && int'(trk_wr) == kind
              && (flight_up[rank][lane] ? trk_up[pin] : trk_down[pin]);
          if (remain[rank][lane][bit_index] && !arriving
              && pending[rank][kind][pin] != (flight_up[rank][lane] ? 1 : 2)) begin
            fail($sformatf(
                 "owed step of rank %0d lane %0d not asked again on pin %0d", rank, lane, pin));
            return;
          end
        end
      end
    end
  endfunction

  // NUDGE MODEL
  // Debts are set only while no nudge step is outstanding in nudge_mode, so
  // a detached step does not enter them here.
  int         debt_model  [MAX_RANKS][NUM_PINS];
  int         debt_base   [MAX_RANKS][NUM_PINS];  // net applied steps when the debt was placed
  int         port_steps  [MAX_RANKS][NUM_PINS];
  int         nudge_steps = 0;
  int         remeasure_ends[$];

  function automatic int code_first(input int pin);
    return PER_BIT_DESKEW ? pin : (pin / PINS_PER_LANE) * PINS_PER_LANE;
  endfunction

  bit   held_model   [MAX_RANKS][NUM_PINS];
  int   hold_events = 0;
  int   hold_count_model = 0;
  int   hold_rank_model = 0;
  int   hold_lane_model = 0;
  int   nudge_out    [MAX_RANKS][NUM_PINS];  // nudge step seen and not applied or dropped
  bit   stuck_up     [MAX_RANKS][NUM_PINS];  // up read steps are dropped
  bit   stuck_down   [MAX_RANKS][NUM_PINS];
  bit   read_drops = 1'b1;
  bit   mixed_mode = 1'b0;  // read steps of the oscillator and the nudge

  // WALK MODEL
  // A lane taken in cycle s has its codes read on the live values of cycle
  // s and places their debts and holds in cycle s+6.
  localparam int NUDGE_LAT = 2 * NUM_RANKS + 4;  // longest wait of an asked step for the port
  localparam int NOT_TAKEN = 32'h7fff_ffff;

  typedef struct {
    int rank;
    int lane;
    int taken;
    bit cancelled;
    int debt[PINS_PER_LANE];  // d - D, d + D or 0, then the additions
    bit hold[PINS_PER_LANE];
    int owed[PINS_PER_LANE];
  } take_t;

  typedef struct {
    int at;
    int rank;
    int lane;
  } hold_event_t;

  take_t       takes         [$];
  hold_event_t hold_raises   [$];
  hold_event_t port_raises   [$];  // raised last cycle, due at the port now
  bit [NUM_LANES-1:0] walk_set[MAX_RANKS];  // lanes still to be walked in this cycle
  bit [NUM_LANES-1:0] walk_held[MAX_RANKS];  // lanes the walk newly held
  bit          walk_busy     [MAX_RANKS];
  int          walk_last_rank = -1;  // rank taken in the cycle before
  bit          walk_expected = 1'b0;  // o_nudge_walk of this cycle
  int          walk_commit_at[MAX_RANKS][NUM_LANES];  // last re-measure commit of the lane, or -1
  int          walk_place_at [MAX_RANKS][NUM_LANES];  // its debt in place, or NOT_TAKEN
  int          placed_at     [MAX_RANKS][NUM_LANES];  // last placement of the lane, or -1
  int          walk_takes = 0;
  int          walk_owed_debts = 0;  // placed debts read with more than one owed step
  int          walk_raised[$];  // cycles of the hold events raised

  // Steps made or owed for a code in this cycle, up positive, or 1000 past the cap
  function automatic int made_or_owed(input int rank, input int pin);
    bit pend = pend_up[rank][pin] || pend_down[rank][pin];
    int owed = osc_owed(rank, pin);
    int made = pend_up[rank][pin] ? 1 : (pend_down[rank][pin] ? -1 : 0);
    if (owed > 100) return 1000;
    if (nudge_out[rank][pin] != 0 && !pend) made += (nudge_out[rank][pin] == 1) ? 1 : -1;
    return made + owed;
  endfunction

  function automatic void walk_take(input int rank, input int lane);
    take_t item;
    int distance = int'(cfg.nudge_dist);
    item.rank = rank;
    item.lane = lane;
    item.taken = cycle;
    item.cancelled = 1'b0;
    for (int slot = 0; slot < PINS_PER_LANE; slot++) begin
      automatic int pin = lane * PINS_PER_LANE + slot;
      automatic int left = int'(live_left[rank][pin]);
      automatic int right = int'(live_right[rank][pin]);
      automatic int center = (right - left) / 2;  // toward zero
      automatic int made = made_or_owed(rank, pin);
      automatic int offset = center - made;
      automatic int debt = 0;
      item.debt[slot] = 0;
      item.hold[slot] = 1'b0;
      item.owed[slot] = 0;
      if (code_first(pin) != pin) continue;
      if (made > 100) debt = 0;
      else if (offset > distance) debt = offset - distance;
      else if (offset < -distance) debt = offset + distance;
      item.debt[slot] = debt;
      item.owed[slot] = made > 100 ? 16 : osc_owed(rank, pin);
      item.hold[slot] = right <= int'(cfg.guard) && left <= int'(cfg.guard)
          && ((INBAND_TRACKING && cfg.inband_en) || debt != 0);
      port_steps[rank][pin] = 0;
    end
    walk_place_at[rank][lane] = cycle + 6;
    walk_takes++;
    trace($sformatf("walk takes rank %0d lane %0d", rank, lane));
    takes.push_back(item);
  endfunction

  // A new debt is saturated when it is in place. A held code gets a debt of 0.
  function automatic void walk_place(input take_t item);
    int rank = item.rank;
    for (int slot = 0; slot < PINS_PER_LANE; slot++) begin
      automatic int pin = item.lane * PINS_PER_LANE + slot;
      automatic int debt = item.debt[slot];
      if (code_first(pin) != pin) continue;
      if (debt > 31) debt = 31;
      if (debt < -31) debt = -31;
      if (item.hold[slot]) begin
        if (!held_model[rank][pin]) walk_held[rank][item.lane] = 1'b1;
        held_model[rank][pin] = 1'b1;
        debt = 0;
      end else begin
        held_model[rank][pin] = 1'b0;
      end
      debt_model[rank][pin] = debt;
      debt_base[rank][pin]  = net_applied[rank][pin];
      if (item.owed[slot] > 1 || item.owed[slot] < -1) walk_owed_debts++;
    end
    placed_at[rank][item.lane] = cycle;
    trace($sformatf("walk places rank %0d lane %0d", rank, item.lane));
  endfunction

  // State of this cycle: placements, walk ends, hold events and o_nudge_walk
  function automatic void walk_top();
    take_t kept[$];

    // The retrain event port is registered, so it follows the hold event
    // of the walk by one cycle, as it follows every other retrain cause
    foreach (port_raises[index]) begin
      if (!retrain_event) begin
        fail($sformatf("no retrain event for the hold of rank %0d lane %0d",
                       port_raises[index].rank, port_raises[index].lane));
      end
    end
    port_raises.delete();
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      automatic bit active = walk_set[rank] != '0;
      foreach (takes[index]) begin
        if (takes[index].rank != rank || takes[index].cancelled) continue;
        if (takes[index].taken + 6 == cycle) walk_place(takes[index]);
        else if (takes[index].taken + 6 > cycle) active = 1'b1;
      end
      if (walk_busy[rank] && !active && walk_held[rank] != '0) begin
        automatic hold_event_t raise;
        raise.at = cycle + 1;
        foreach (hold_raises[index]) begin
          if (hold_raises[index].at >= raise.at) raise.at = hold_raises[index].at + 1;
        end
        raise.rank = rank;
        for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
          if (walk_held[rank][lane]) raise.lane = lane;
        end
        hold_raises.push_back(raise);
      end
      if (!active) walk_held[rank] = '0;
      walk_busy[rank] = active;
    end
    foreach (takes[index]) begin
      if (!takes[index].cancelled && takes[index].taken + 6 > cycle) kept.push_back(takes[index]);
    end
    takes = kept;

    // One event per walk that held a code
    walk_expected = 1'b0;
    for (int rank = 0; rank < NUM_RANKS; rank++) walk_expected |= walk_busy[rank];
    for (int index = hold_raises.size() - 1; index >= 0; index--) begin
      if (hold_raises[index].at > cycle) begin
        walk_expected = 1'b1;
      end else begin
        port_raises.push_back(hold_raises[index]);
        hold_events++;
        retrain_expected++;
        walk_raised.push_back(cycle);
        hold_rank_model = hold_raises[index].rank;
        hold_lane_model = hold_raises[index].lane;
        if (hold_count_model < 255) hold_count_model++;
        hold_raises.delete(index);
      end
    end
    if (nudge_walk !== walk_expected) begin
      fail($sformatf("o_nudge_walk is %0b, expected %0b", nudge_walk, walk_expected));
    end
  endfunction

  // The walk takes one lane per cycle, staying on the rank it took last
  function automatic void walk_step();
    int rank = -1;
    int lane = -1;
    if (walk_last_rank >= 0 && walk_set[walk_last_rank] != '0) rank = walk_last_rank;
    for (int index = 0; index < NUM_RANKS && rank < 0; index++) begin
      if (walk_set[index] != '0) rank = index;
    end
    walk_last_rank = rank;
    if (rank < 0) return;
    for (int index = 0; index < NUM_LANES && lane < 0; index++) begin
      if (walk_set[rank][index]) lane = index;
    end
    walk_take(rank, lane);
    walk_set[rank][lane] = 1'b0;  // from the next cycle, unless a commit adds it again
  endfunction

  // A re-measure commit adds its lanes to the walk from the next cycle
  function automatic void walk_add(input int rank, input lane_mask_t lanes);
    if (rank >= NUM_RANKS) return;
    walk_set[rank] |= lanes;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!lanes[lane]) continue;
      walk_commit_at[rank][lane] = cycle;
      walk_place_at[rank][lane]  = NOT_TAKEN;
    end
  endfunction

  // Clears end the holds of a lane, remove it from the walk and cancel the
  // codes the walk took in the last six cycles
  function automatic void model_clear_holds(input int rank, input int lane);
    for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
      held_model[rank][pin] = 1'b0;
    end
    if (rank >= NUM_RANKS) return;
    foreach (takes[index]) begin
      if (takes[index].rank == rank && takes[index].lane == lane
          && takes[index].taken >= cycle - 5) begin
        takes[index].cancelled = 1'b1;
      end
    end
    walk_set[rank][lane] = 1'b0;
    walk_held[rank][lane] = 1'b0;
    walk_commit_at[rank][lane] = -1;
  endfunction

  function automatic void walk_reset();
    takes.delete();
    hold_raises.delete();
    walk_last_rank = -1;
    walk_expected = 1'b0;
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      walk_set[rank]  = '0;
      walk_held[rank] = '0;
      walk_busy[rank] = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        walk_commit_at[rank][lane] = -1;
        walk_place_at[rank][lane]  = -1;
        placed_at[rank][lane]      = -1;
      end
    end
  endfunction

  // From the cycle after the commit until the new debt is in place the code
  // asks for no nudge step. A step asked for before the commit may still
  // reach the port within NUDGE_LAT cycles.
  function automatic void check_not_forming(input int rank, input int pin);
    int lane = pin / PINS_PER_LANE;
    if (walk_commit_at[rank][lane] < 0) return;
    if (cycle > walk_commit_at[rank][lane] + NUDGE_LAT && cycle <= walk_place_at[rank][lane]) begin
      fail($sformatf("nudge step of rank %0d pin %0d %0d cycles after its commit, before its debt",
                     rank, pin, cycle - walk_commit_at[rank][lane]));
    end
  endfunction

  // A handed-over oscillator step adds its direction to the debt, and to a
  // debt being formed from the cycle after its lane was taken
  function automatic void nudge_gain(input int rank, input int pin, input int direction);
    int left = debt_model[rank][pin] - (net_applied[rank][pin] - debt_base[rank][pin]);
    int raw = left + direction;
    if (held_model[rank][pin]) return;
    foreach (takes[index]) begin
      if (takes[index].rank == rank && takes[index].lane == pin / PINS_PER_LANE
          && !takes[index].cancelled && cycle > takes[index].taken
          && cycle < takes[index].taken + 6) begin
        takes[index].debt[pin%PINS_PER_LANE] += direction;
      end
    end
    if (raw > 31) raw = 31;
    if (raw < -31) raw = -31;
    debt_model[rank][pin] += raw - left;
  endfunction

  function automatic bit nudge_held(input int rank, input int chan);
    for (int pin = chan * CHAN_PINS; pin < (chan + 1) * CHAN_PINS; pin++) begin
      if (nudge_out[rank][pin] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Steps the DQO oscillator of a code's channel still owes it, up positive
  function automatic int osc_owed(input int rank, input int pin);
    int lane = 2 * (pin / CHAN_PINS) + 1;
    int thr = int'(cfg.osc_step_thr);
    int left_base = base[rank][lane];
    int owed = 0;
    int whole;
    if (!tracked(lane)) return 0;
    if (in_flight[rank][lane]) begin
      if (remain[rank][lane][pin%CHAN_PINS] && !pend_up[rank][pin] && !pend_down[rank][pin])
        owed = flight_up[rank][lane] ? 1 : -1;
      left_base += flight_up[rank][lane] ? -thr : thr;
      if (left_base < 0) left_base = 0;
      if (left_base > 65535) left_base = 65535;
    end
    if (thr == 0 || !base_ok[rank][lane] || !count_ok[rank][lane]) return owed;
    whole = (count[rank][lane] < left_base ? left_base - count[rank][lane]
        : count[rank][lane] - left_base) / thr;
    if (whole > 15) return 1000;  // past the cap
    return owed + (count[rank][lane] < left_base ? whole : -whole);
  endfunction

  // Every cycle: the held flags of the walk's placements and clears
  function automatic void check_held_now();
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (rd_held[rank][pin] != held_model[rank][code_first(pin)]) begin
          fail($sformatf("held flag of rank %0d pin %0d is %0d", rank, pin, rd_held[rank][pin]));
          return;
        end
      end
    end
  endfunction

  function automatic void check_held(input string label);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (rd_held[rank][pin] != held_model[rank][code_first(pin)]) begin
          fail($sformatf("%s: held flag of rank %0d pin %0d is %0d", label, rank, pin,
                         rd_held[rank][pin]));
          return;
        end
      end
    end
  endfunction

  function automatic void check_hold_info(input string label);
    if (int'(hold_info.count) != hold_count_model
        || (hold_count_model > 0 && (int'(hold_info.rank) != hold_rank_model
        || int'(hold_info.lane) != hold_lane_model))) begin
      fail($sformatf("%s: HOLD_INFO count %0d rank %0d lane %0d, expected %0d, %0d and %0d",
                     label, hold_info.count, hold_info.rank, hold_info.lane, hold_count_model,
                     hold_rank_model, hold_lane_model));
    end
  endfunction

  // Read steps of both loops. A step of a channel whose oscillator has a step
  // in flight, or the first step of an owed one on all 18 codes, is the
  // oscillator's. Any other is a nudge step, outstanding until a window
  // applies or drops it.
  int mixed_nudge_steps = 0;

  function automatic void match_mixed(input int rank, input pin_mask_t pins, input bit up);
    for (int chan = 0; chan < NUM_CHANNELS; chan++) begin
      automatic int lane = 2 * chan + 1;
      automatic logic [CHAN_PINS-1:0] part = pins[chan*CHAN_PINS+:CHAN_PINS];
      automatic pin_mask_t mask = '0;
      if (part == '0) continue;
      if (in_flight[rank][lane] || (owes(rank, lane) == (up ? 1 : 2) && part == '1)) begin
        mask[chan*CHAN_PINS+:CHAN_PINS] = part;
        match_osc(rank, KIND_RD, mask, up);
        continue;
      end
      // The nudge asks for no step while the oscillator owes one. The step
      // reaches the port three cycles after it is asked for.
      if (owes(rank, lane) != 0 && owing_since[rank][lane] >= 0
          && cycle - owing_since[rank][lane] > 4) begin
        fail($sformatf("nudge step of rank %0d channel %0d while its oscillator owes a step", rank,
                       chan));
      end
      for (int bit_index = 0; bit_index < CHAN_PINS; bit_index++) begin
        automatic int pin = chan * CHAN_PINS + bit_index;
        if (!part[bit_index]) continue;
        if (pending[rank][KIND_RD][pin] != 0 || nudge_out[rank][pin] != 0) begin
          fail($sformatf("nudge step of rank %0d pin %0d while a step is pending or outstanding",
                         rank, pin));
        end
        nudge_out[rank][pin] = up ? 1 : 2;
        if (code_first(pin) == pin) begin
          check_not_forming(rank, pin);
          mixed_nudge_steps++;
        end
      end
    end
  endfunction

  // A nudge step goes toward the center, on every pin of a lane code
  function automatic void match_nudge(input int rank, input pin_mask_t up, input pin_mask_t down);
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      automatic int first = code_first(pin);
      automatic int left;
      if (!(up[pin] || down[pin])) continue;
      if (up[first] != up[pin] || down[first] != down[pin]) begin
        fail($sformatf("nudge step of rank %0d pin %0d differs from its code", rank, pin));
      end
      nudge_out[rank][pin] = up[pin] ? 1 : 2;
      if (pin != first) continue;
      check_not_forming(rank, pin);
      left = debt_model[rank][pin] - (net_applied[rank][pin] - debt_base[rank][pin]);
      if (up[pin] ? left <= 0 : left >= 0) begin
        fail($sformatf("nudge step of rank %0d pin %0d up %0d with %0d owed", rank, pin, up[pin],
                       left));
      end
      if (pending[rank][KIND_RD][pin] != 0) begin
        fail($sformatf("nudge step of rank %0d pin %0d while a step is pending", rank, pin));
      end
      port_steps[rank][pin]++;
      nudge_steps++;
    end
  endfunction

  function automatic void check_nudge_paid(input string label);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin += (PER_BIT_DESKEW ? 1 : PINS_PER_LANE)) begin
        automatic int paid = net_applied[rank][pin] - debt_base[rank][pin];
        if (paid != debt_model[rank][pin]) begin
          fail($sformatf("%s: rank %0d pin %0d paid %0d of a debt of %0d", label, rank, pin, paid,
                         debt_model[rank][pin]));
        end
      end
    end
  endfunction

  // SEQUENCER MODEL
  typedef struct {
    int       cycle;
    tbl_idx_t idx;
    bit       remeasure;
  } request_t;

  request_t requests                                                           [$];
  int       serve_left = 0;
  int       serve_delay = 0;
  int       serve_byte = 0;
  bit       serving = 1'b0;
  tbl_idx_t serve_idx;
  bit       serve_rem;
  int       last_done = -1;
  bit       hold_bus = 1'b0;  // the test keeps the sequencer busy
  int       retrain_starts = 0;
  int       retrain_causes = 0;  // retrain events and requests so far

  // Round bookkeeping from the spec
  int       round_phase = 0;  // 0 idle, 1 start, 2 run, 3 read
  int       round_since = 0;  // end of the previous round, or end of the start
  bit       round_cancelled = 1'b0;
  int       rounds = 0;
  int       blocked_since = -1;
  bit       baseline_due = 1'b0;  // a baseline was forgotten, the next start is due at once
  int       forgot_commit = -100;  // last commit that forgot a baseline
  int       lost_at = -100;  // cycle in which the block sees the last forgotten baseline
  bit       commit_cancel = 1'b0;  // that commit was in the last cycle, the round is cut
  int       due_free = 0;  // cycles in which the due start could have been asked for

  // BEAT DRIVER SETTINGS
  int       beat_percent = 0;
  int       early_percent = 50;
  int       late_percent = 30;
  int       held_percent = 0;
  int       drop_percent = 0;
  int       window_gap = 0;
  int       next_window = 0;
  bit       lp_request = 1'b0;  // low power from the next cycle on
  int       forced_beat = 0;  // 1 early, 2 late on pin 0 of lane 0, rank 0
  int       jitter_units = 0;  // edge bits from the code positions when not 0
  bit       nudge_mode = 1'b0;  // read steps come from the nudge only
  bit       commit_once = 1'b0;  // one-cycle inputs of the next cycle
  bit       load_once = 1'b0;
  bit       remeasure_once = 1'b0;
  bit       retrain_once = 1'b0;

  // Steps of committed lanes seen after their commit
  int         watch_from = -1;
  int         watch_rank = 0;
  bit         watch_wr = 1'b0;
  lane_mask_t watch_lanes = '0;

  // One cycle: outputs of this cycle are checked, then the inputs of this
  // cycle are driven and fed to the model. A single process does the work of
  // every cycle, because Verilator copies a task body into each caller.
  bit       switch_next = 1'b0;
  event     cycle_done;

  task automatic step_cycle(input bit do_switch = 1'b0);
    switch_next = do_switch;
    @(cycle_done);
  endtask

  always @(negedge clk) begin
    cycle_work(switch_next);
    switch_next = 1'b0;
    ->cycle_done;
  end

  function automatic void cycle_work(input bit do_switch);
    cycle++;

    // Pending read steps as thn_apply shows them, one cycle after the port
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        pend_up[rank][pin]   = pending[rank][KIND_RD][pin] == 1;
        pend_down[rank][pin] = pending[rank][KIND_RD][pin] == 2;
      end
    end
    shift_windows();
    if (rst_n) begin
      walk_top();
      check_held_now();
    end

    // Outputs
    if (trk_valid) begin
      trace($sformatf("trk rank %0d wr %0d up %h down %h", trk_rank, trk_wr, trk_up, trk_down));
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (trk_up[pin] && trk_down[pin]) fail("a pin stepped both ways");
      end
      if (!trk_wr && INBAND_TRACKING && cfg.inband_en) begin
        // Followed below with every pin's queue
      end else if (!trk_wr && mixed_mode) begin
        if (trk_up != '0) match_mixed(int'(trk_rank), trk_up, 1'b1);
        if (trk_down != '0) match_mixed(int'(trk_rank), trk_down, 1'b0);
      end else if (!trk_wr && nudge_mode) begin
        match_nudge(int'(trk_rank), trk_up, trk_down);
      end else begin
        if (trk_up != '0) match_osc(int'(trk_rank), trk_wr ? KIND_WR : KIND_RD, trk_up, 1'b1);
        if (trk_down != '0) match_osc(int'(trk_rank), trk_wr ? KIND_WR : KIND_RD, trk_down, 1'b0);
      end
    end
    if (INBAND_TRACKING && cfg.inband_en) begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        for (int pin = 0; pin < NUM_PINS; pin++) follow_queue(rank, pin, cycle);
      end
    end
    if (trk_valid && watch_from >= 0 && cycle > watch_from && int'(trk_rank) == watch_rank
        && trk_wr == watch_wr) begin
      automatic pin_mask_t stepped = trk_up | trk_down;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (watch_lanes[lane] && stepped[lane*PINS_PER_LANE+:PINS_PER_LANE] != '0) begin
          fail($sformatf("step of rank %0d lane %0d %0d cycles after the commit of its codes",
                         watch_rank, lane, cycle - watch_from));
        end
      end
    end
    if (retrain_event) retrain_seen++;
    if (retrain_event || retrain_req) retrain_causes++;
    if (retrain_start) begin
      retrain_starts++;
      if (seq_busy || bus_held) fail("retrain started while the sequencer was busy");
      // A retrain starts only for a retrain event or request
      if (retrain_starts > retrain_causes) fail("retrain started with no retrain event or request");
    end

    // Sub-sequence requests against the round rules
    if (sub_req && !serving) begin
      requests.push_back('{cycle: cycle, idx: sub_idx, remeasure: sub_remeasure});
      if (sub_remeasure) begin
        if (sub_idx != REMEASURE_IDX) fail("re-measure request with the wrong entry");
      end else if (sub_idx == START_IDX) begin
        if (round_phase != 0) fail("oscillator start asked for in the middle of a round");
        if (!baseline_due && cycle < round_since + int'(cfg.osc_interval))
          fail("oscillator start too early");
        if (!baseline_due && blocked_since < 0 && cycle > round_since + int'(cfg.osc_interval) + 2)
          fail("oscillator start late");
        due_free = 0;
        round_phase = 1;
        round_cancelled = 1'b0;
      end else if (sub_idx == READ_IDX) begin
        if (round_phase != 2) fail("oscillator read asked for outside a round");
        if (cycle < round_since + int'(cfg.osc_run)) fail("oscillator read too early");
        if (blocked_since < 0 && cycle > round_since + int'(cfg.osc_run) + 2)
          fail("oscillator read late");
        round_phase = 3;
      end else begin
        fail($sformatf("sub-sequence request for entry %0d", sub_idx));
      end
      serving     = 1'b1;
      serve_idx   = sub_idx;
      serve_rem   = sub_remeasure;
      serve_delay = 2 + $urandom_range(6);
      serve_byte  = 0;
    end
    if (due_free > 2 && !sub_req) begin
      fail("oscillator start after a commit that forgot a baseline waited");
      due_free = 0;
    end

    // Inputs of this cycle
    lp_active = lp_request;
    commit = commit_once;
    if (commit_once) commit_data = commit_next;
    base_load = load_once;
    remeasure_req = remeasure_once;
    retrain_req = retrain_once;
    if (retrain_req) retrain_requests++;
    commit_once = 1'b0;
    load_once = 1'b0;
    remeasure_once = 1'b0;
    retrain_once = 1'b0;
    if (base_load) begin
      automatic int rank = int'(base_sel.rank);
      automatic int lane = int'(base_sel.lane);
      base[rank][lane] = int'(base_value);
      base_ok[rank][lane] = base_valid;
      forget_osc(rank, lane);
      base_change[rank][lane] = cycle;
      if (!base_valid) begin
        baseline_due = 1'b1;
        lost_at = cycle;
      end
    end
    sub_done = 1'b0;
    mrr_valid = 1'b0;
    trk_applied = '0;
    switch_pulse = do_switch;
    if (applied_next.valid) begin
      trk_applied  = applied_next;
      applied_next = '0;
      model_applied(trk_applied, cycle);
    end

    commit_cancel = forgot_commit == cycle - 1;
    if (serving) begin
      if (serve_delay > 0) begin
        serve_delay--;
      end else if (serve_idx == READ_IDX && serve_byte < 2 * NUM_RANKS * NUM_LANES * 2) begin
        // Bytes on every other cycle: low, then high, per rank and lane
        if (serve_byte % 2 == 0) begin
          automatic int item = serve_byte / 4;
          automatic int rank = item / NUM_LANES;
          automatic int lane = item % NUM_LANES;
          automatic bit high = (serve_byte / 2) % 2 == 1;
          mrr_valid = 1'b1;
          mrr_rank  = rank_t'(rank);
          mrr_lane  = lane_t'(lane);
          mrr_dst   = high ? 2'd2 : 2'd1;
          mrr_data  = high ? 8'(hidden[rank][lane] >> 8) : 8'(hidden[rank][lane]);
          if (round_phase == 3 && !round_cancelled && !do_switch && !lp_active && cfg.osc_en
              && !commit_cancel) begin
            model_byte(rank, lane, high, int'(mrr_data), cycle);
          end
        end
        serve_byte++;
      end else begin
        sub_done  = 1'b1;
        serving   = 1'b0;
        last_done = cycle;
        if (serve_rem) remeasure_ends.push_back(cycle);
        if (serve_rem) begin
          // A re-measure leaves the round alone
        end else if (round_phase == 1 && !round_cancelled && !do_switch && !lp_active
            && cfg.osc_en && !commit_cancel) begin
          round_phase = 2;
          round_since = cycle;
        end else begin
          // A round that read its counts ends the due round
          if (round_phase == 3 && !round_cancelled && !do_switch && !lp_active && cfg.osc_en
              && !commit_cancel && lost_at != cycle) begin
            baseline_due = 1'b0;
          end
          round_phase = 0;
          round_since = cycle;
          rounds++;
          for (int rank = 0; rank < MAX_RANKS; rank++) begin
            for (int lane = 0; lane < NUM_LANES; lane++) low_ok[rank][lane] = 1'b0;
          end
        end
      end
    end
    seq_busy = serving || hold_bus;
    bus_held = serving || hold_bus;

    // Round cancel
    if (do_switch || lp_active || !cfg.osc_en || commit_cancel) begin
      if (round_phase == 2) begin
        round_phase = 0;
        round_since = cycle;
      end else if (round_phase != 0) begin
        round_cancelled = 1'b1;
      end
    end
    // Anything that holds a request back
    if (seq_busy || bus_held || lp_active || do_switch || sub_req || serving) begin
      blocked_since = cycle;
    end else if (blocked_since >= 0 && cycle - blocked_since > 3 && !sub_req) begin
      blocked_since = -1;
    end
    if (baseline_due && cycle > lost_at && round_phase == 0 && cfg.osc_en
        && !(seq_busy || bus_held || lp_active || do_switch || sub_req || serving)) begin
      due_free++;
    end else begin
      due_free = 0;
    end

    // Beats
    rd_valid = '0;
    rd_capture = '0;
    rd_early = '0;
    rd_late = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (int'($urandom_range(99)) < beat_percent) begin
        rd_valid[lane]   = 1'b1;
        rd_capture[lane] = $urandom_range(9) == 0;
        rd_rank[lane]    = rank_t'($urandom_range(1));
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          rd_early[lane][pin] = int'($urandom_range(99)) < early_percent;
          rd_late[lane][pin]  = int'($urandom_range(99)) < late_percent;
        end
      end
    end
    if (held_percent > 0 && !serving) begin
      bus_held = int'($urandom_range(99)) < held_percent;
    end
    if (jitter_units > 0) begin
      // Edge bits of a pin whose code sits at its position, with uniform jitter
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        rd_valid[lane]   = int'($urandom_range(99)) < beat_percent;
        rd_capture[lane] = 1'b0;
        rd_rank[lane]    = rank_t'($urandom_range(NUM_RANKS - 1));
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          automatic int index = lane * PINS_PER_LANE + pin;
          automatic int noise = int'($urandom_range(2 * jitter_units)) - jitter_units;
          automatic int offset = position[int'(rd_rank[lane])][index] + noise;
          rd_early[lane][pin] = offset < 0;
          rd_late[lane][pin]  = offset > 0;
        end
      end
    end
    if (forced_beat != 0) begin
      rd_valid[0]    = 1'b1;
      rd_capture[0]  = 1'b0;
      rd_rank[0]     = '0;
      rd_early[0][0] = forced_beat == 1;
      rd_late[0][0]  = forced_beat == 2;
    end
    model_beats(cycle);
    walk_step();

    // Clears after this cycle's beats
    if (do_switch) begin
      for (int rank = 0; rank < MAX_RANKS; rank++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          forget_osc(rank, lane);
          low_ok[rank][lane] = 1'b0;
          model_clear_lane(rank, lane);
        end
        for (int kind = 0; kind < 2; kind++) begin
          for (int pin = 0; pin < NUM_PINS; pin++) pending[rank][kind][pin] = 0;
        end
        for (int pin = 0; pin < NUM_PINS; pin++) nudge_out[rank][pin] = 0;
        for (int lane = 0; lane < NUM_LANES; lane++) model_clear_holds(rank, lane);
      end
    end

    if (base_load && INBAND_TRACKING) model_clear_lane(int'(base_sel.rank), int'(base_sel.lane));
    if (base_load) model_clear_holds(int'(base_sel.rank), int'(base_sel.lane));
    if (commit && !commit_data.win_only) begin
      automatic int rank = int'(commit_data.rank);
      automatic int kind = target_e'(commit_data.target) == TGT_WR ? KIND_WR : KIND_RD;
      automatic bit codes = target_e'(commit_data.target) inside {TGT_RD, TGT_WR};
      automatic bit forgets = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        automatic bit chan_hit = commit_data.lane_mask[lane] || commit_data.lane_mask[lane^1];
        automatic bit loaded = base_load && int'(base_sel.rank) == rank
            && int'(base_sel.lane) == lane;
        // A commit of a code clears its pending step
        if (codes && commit_data.lane_mask[lane]) begin
          for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
            pending[rank][kind][pin] = 0;
          end
        end
        if (target_e'(commit_data.target) == TGT_RD) begin
          if (commit_data.lane_mask[lane]) begin
            model_clear_lane(rank, lane);
            model_clear_holds(rank, lane);
          end
          if (lane % 2 == 1 && chan_hit) begin
            base_ok[rank][lane] = 1'b0;
            forget_osc(rank, lane);
            base_change[rank][lane] = cycle;
            forgets = forgets || !loaded;
          end
        end else if (target_e'(commit_data.target) == TGT_WR) begin
          if (lane % 2 == 0 && chan_hit) begin
            base_ok[rank][lane] = 1'b0;
            forget_osc(rank, lane);
            base_change[rank][lane] = cycle;
            forgets = forgets || !loaded;
          end
        end
      end
      if (forgets && rank < NUM_RANKS) begin
        baseline_due  = 1'b1;
        forgot_commit = cycle;
        lost_at       = cycle + 1;
      end
    end

    if (commit && commit_data.win_only && target_e'(commit_data.target) == TGT_RD) begin
      walk_add(int'(commit_data.rank), commit_data.lane_mask);
    end

    // Windows of the apply model, after the steps of this cycle's port
    if (window_gap > 0 && cycle >= next_window && !do_switch) begin
      check_reasked();
      apply_window(drop_percent);
      next_window = cycle + window_gap + $urandom_range(window_gap);
    end
    if (trk_valid) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (trk_up[pin]) pending[trk_rank][trk_wr][pin] = (pending[trk_rank][trk_wr][pin] == 2) ? 0 : 1;
        if (trk_down[pin]) pending[trk_rank][trk_wr][pin] = (pending[trk_rank][trk_wr][pin] == 1) ? 0 : 2;
      end
    end
    check_osc(cycle);
  endfunction

  task automatic run(input int cycles);
    repeat (cycles) step_cycle();
  endtask

  task automatic wait_idle(input int limit);
    int waited = 0;
    while ((serving || sub_req) && waited < limit) begin
      step_cycle();
      waited++;
    end
  endtask

  task automatic reset_all();
    rst_n = 1'b0;
    cfg = '0;
    cfg.el_thr = 8'd16;
    cfg.el_hyst = 8'd4;
    cfg.osc_interval = 16'd8192;
    cfg.osc_run = 16'd512;
    cfg.osc_step_thr = 8'd8;
    cfg.osc_retrain_thr = 12'd64;
    cfg.osc_start_idx = START_IDX;
    cfg.osc_read_idx = READ_IDX;
    cfg.remeasure_idx = REMEASURE_IDX;
    commit_next = '0;
    commit_data = '0;
    beat_percent = 0;
    held_percent = 0;
    window_gap = 0;
    drop_percent = 0;
    applied_next = '0;
    hold_bus = 1'b0;
    serving = 1'b0;
    requests.delete();
    round_phase = 0;
    round_since = cycle + 2;
    blocked_since = -1;
    baseline_due = 1'b0;
    forgot_commit = -100;
    lost_at = -100;
    due_free = 0;
    last_done = -1;
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        base[rank][lane] = 0;
        base_ok[rank][lane] = 1'b0;
        forget_osc(rank, lane);
        low_ok[rank][lane] = 1'b0;
        base_change[rank][lane] = cycle;
        model_clear_lane(rank, lane);
      end
      for (int kind = 0; kind < 2; kind++) begin
        for (int pin = 0; pin < NUM_PINS; pin++) pending[rank][kind][pin] = 0;
      end
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        position[rank][pin]    = 0;
        net_applied[rank][pin] = 0;
        debt_model[rank][pin]  = 0;
        debt_base[rank][pin]   = 0;
        port_steps[rank][pin]  = 0;
        live_shift[rank][pin]  = 0;
        nudge_out[rank][pin]   = 0;
        stuck_up[rank][pin]    = 1'b0;
        stuck_down[rank][pin]  = 1'b0;
        held_model[rank][pin]  = 1'b0;
      end
    end
    hold_count_model = 0;
    hold_rank_model = 0;
    hold_lane_model = 0;
    watch_from = -1;
    jitter_units = 0;
    nudge_mode = 1'b0;
    mixed_mode = 1'b0;
    read_drops = 1'b1;
    walk_reset();
    remeasure_ends.delete();
    live_left = '0;
    live_right = '0;
    repeat (4) step_cycle();
    rst_n = 1'b1;
    round_since = cycle;
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) base_change[rank][lane] = cycle;
    end
  endtask

  // TEST CASES
  task automatic case_inband_random();
    $display("[cycle %0d] inband_random", cycle);
    reset_all();
    cfg.inband_en = 1'b1;
    beat_percent  = 70;
    early_percent = 40;
    late_percent  = 35;
    next_window   = cycle + 10;
    for (int phase = 0; phase < 6; phase++) begin
      cfg.el_thr   = 8'(phase == 0 ? 0 : 2 + $urandom_range(10));
      cfg.el_hyst  = 8'($urandom_range(6));
      held_percent = (phase % 2 == 1) ? 30 : 0;
      window_gap   = (phase < 3) ? 2 + phase * 6 : 30;
      drop_percent = (phase % 3) * 20;
      step_cycle(1'b1);  // clear the filters under the new limits
      for (int chunk = 0; chunk < 8; chunk++) begin
        run(200);
        if (chunk == 3) step_cycle(1'b1);
        if (chunk == 2) begin
          random_windows();
          remeasure_commit(0, 8'hFF);
        end
        if (chunk == 5) begin
          // Read commit of lanes 1 and 6, rank 0, under a held bus
          commit_once = 1'b1;
          commit_next.target = 3'(TGT_RD);
          commit_next.rank = '0;
          commit_next.lane_mask = 8'b0100_0010;
          commit_next.win_only = 1'b0;
          hold_bus = 1'b1;
          step_cycle();
          hold_bus = 1'b0;
        end
      end
    end
    beat_percent = 0;
    run(80);
    $display("in-band random: %0d filter steps", inband_steps);
    if (inband_steps < 100) fail("in-band random made too few steps to mean anything");
  endtask

  // Threshold 4, hysteresis 2 on pin 0 of lane 0, rank 0
  int hyst_up = 0;
  int hyst_down = 0;
  always @(negedge clk) begin
    if (rst_n && trk_valid && !trk_wr && trk_rank == '0) begin
      if (trk_up[0]) hyst_up++;
      if (trk_down[0]) hyst_down++;
    end
  end

  task automatic case_hysteresis();
    int up_before;
    int down_before;
    $display("[cycle %0d] hysteresis", cycle);
    reset_all();
    cfg.inband_en = 1'b1;
    cfg.el_thr = 8'd4;
    cfg.el_hyst = 8'd2;
    step_cycle(1'b1);
    run(4);
    up_before   = hyst_up;
    down_before = hyst_down;
    // 4 early, 6 late, 6 early, 4 late
    for (int beat = 0; beat < 20; beat++) begin
      forced_beat = (beat < 4 || (beat >= 10 && beat < 16)) ? 1 : 2;
      step_cycle();
    end
    forced_beat = 0;
    run(20);
    if (hyst_up - up_before != 2 || hyst_down - down_before != 1)
      fail($sformatf(
           "hysteresis: %0d up and %0d down steps, expected 2 and 1",
           hyst_up - up_before,
           hyst_down - down_before
           ));
  endtask

  // Pin 0 of lane 0, rank 0, threshold 2: early beats before a clear, in its
  // cycle and after it. Only the beats after the clear may count.
  task automatic clear_edge_run(input bit by_load, input int early_beats, input int beats);
    int up_before;
    up_before   = hyst_up;
    forced_beat = 1;
    repeat (early_beats) step_cycle();
    if (by_load) begin
      load_once  = 1'b1;
      base_sel   = '{rank: '0, lane: '0};
      base_value = '0;
      base_valid = 1'b0;
    end else begin
      commit_once = 1'b1;
      commit_next.target = 3'(TGT_RD);
      commit_next.rank = '0;
      commit_next.lane_mask = 8'b0000_0001;
      commit_next.win_only = 1'b0;
      hold_bus = 1'b1;
    end
    step_cycle();
    hold_bus = 1'b0;
    repeat (beats) step_cycle();
    forced_beat = 0;
    run(20);
    if (hyst_up - up_before != 1)
      fail($sformatf(
           "clear edge (load %0d, %0d and %0d beats): %0d steps up, expected 1",
           by_load,
           early_beats,
           beats,
           hyst_up - up_before
           ));
  endtask

  task automatic case_clear_edge();
    $display("[cycle %0d] clear_edge", cycle);
    reset_all();
    cfg.inband_en = 1'b1;
    cfg.el_thr = 8'd2;
    cfg.el_hyst = 8'd0;
    step_cycle(1'b1);
    run(4);
    for (int by_load = 0; by_load < 2; by_load++) begin
      // A sum of 1 before the clear would make two steps of the three beats.
      // The sum of 1 left over is cleared, and two beats step only if the
      // first beat after the clear counts.
      clear_edge_run(by_load[0], 1, 3);
      clear_edge_run(by_load[0], 0, 2);
      step_cycle(1'b1);
      run(4);
    end
  endtask

  task automatic osc_set_hidden(input int value, input int spread);
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        hidden[rank][lane] = value + int'($urandom_range(2 * spread)) - spread;
      end
    end
  endtask

  task automatic wait_rounds(input int count_rounds, input int limit);
    int start = rounds;
    int waited = 0;
    while (rounds < start + count_rounds && waited < limit) begin
      step_cycle();
      waited++;
    end
    if (rounds < start + count_rounds) fail("oscillator rounds did not complete");
  endtask

  task automatic case_osc(input bit inband);
    $display("[cycle %0d] oscillator rounds, in-band %0d", cycle, inband);
    rounds = 0;
    osc_steps = 0;
    baseline_moves = 0;
    osc_parks = 0;
    reset_all();
    cfg.inband_en = inband;
    mixed_mode = !(INBAND_TRACKING && inband);  // DQO steps dropped twice become nudge steps
    osc_handoffs = 0;
    cfg.osc_en = 1'b1;
    cfg.osc_interval = 16'd300;
    cfg.osc_run = 16'd40;
    cfg.osc_step_thr = 8'd8;
    cfg.osc_retrain_thr = 12'd40;
    window_gap = 40;
    next_window = cycle + 40;
    osc_set_hidden(20000, 30);
    wait_rounds(1, 2000);  // baselines
    for (int round = 0; round < 10; round++) begin
      // Drift of up to 3 thresholds either way, drops at the guard band in half the rounds
      drop_percent = (round % 2 == 1) ? 40 : 0;
      for (int rank = 0; rank < MAX_RANKS; rank++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          hidden[rank][lane] += int'($urandom_range(48)) - 24;
        end
      end
      wait_rounds(1, 2000);
      if (round == 6) begin
        // A switch discards the pending steps; the baselines stay
        step_cycle(1'b1);
      end
    end
    drop_percent = 0;
    run(600);
    $display(
        "oscillator tracking (in-band %0d): %0d rounds, %0d steps, %0d baseline moves, %0d parked, %0d handed to the nudge, %0d nudge steps",
        inband, rounds, osc_steps, baseline_moves, osc_parks, osc_handoffs, mixed_nudge_steps);
    if (osc_steps < 10 || baseline_moves < 10 || osc_parks < 2)
      fail("too few oscillator steps to mean anything");
  endtask

  task automatic wait_phase(input int phase);
    for (int waited = 0; waited < 2000 && round_phase != phase; waited++) step_cycle();
    if (round_phase != phase) fail($sformatf("round phase %0d not reached", phase));
  endtask

  // A switch or low power in each phase of a round
  task automatic case_cancel();
    $display("[cycle %0d] cancel", cycle);
    reset_all();
    cfg.osc_en = 1'b1;
    cfg.osc_interval = 16'd100;
    cfg.osc_run = 16'd60;
    osc_set_hidden(1000, 0);
    wait_rounds(1, 1000);
    // Switch while the oscillators run
    wait_phase(2);
    run(10);
    step_cycle(1'b1);
    if (round_phase != 0) fail("round not ended by a switch during its run time");
    run(50);
    // Low power while the start sub-sequence runs: the read never follows
    wait_phase(1);
    lp_request = 1'b1;
    run(30);
    lp_request = 1'b0;
    if (round_phase == 2 || round_phase == 3) fail("round went on after low power");
    // Low power in the middle of the read: its bytes are ignored
    osc_set_hidden(1200, 0);
    wait_phase(3);
    for (int waited = 0; waited < 1000 && !mrr_valid; waited++) step_cycle();
    if (!mrr_valid) fail("no count byte in the read sub-sequence");
    run(6);
    lp_request = 1'b1;
    run(10);
    lp_request = 1'b0;
    wait_rounds(2, 2000);
    run(50);
  endtask

  // Counts far from the baseline neither wrap nor fail to raise a retrain
  task automatic case_saturation();
    $display("[cycle %0d] saturation", cycle);
    reset_all();
    cfg.osc_en = 1'b1;
    cfg.retrain_en = 1'b1;
    cfg.osc_interval = 16'd100;
    cfg.osc_run = 16'd20;
    cfg.osc_step_thr = 8'd255;
    cfg.osc_retrain_thr = 12'd4095;
    window_gap = 30;
    next_window = cycle + 30;
    osc_set_hidden(65535, 0);
    hidden[0][0] = 0;
    hidden[0][1] = 0;
    wait_rounds(1, 1000);
    // Swap ends: 65535 below or above its baseline
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        hidden[rank][lane] = (hidden[rank][lane] == 0) ? 65535 : 0;
      end
    end
    wait_rounds(1, 1000);
    run(400);
    if (retrain_starts == 0) fail("no retrain started past the retrain threshold");
    // Loads from the set-point store replace a baseline
    load_once  = 1'b1;
    base_sel   = '{rank: '0, lane: lane_t'(2)};
    base_value = 16'h1234;
    base_valid = 1'b1;
    step_cycle();
    run(20);
    // Write-code commit of lane 3: the DQI baseline of channel 1 is taken again
    commit_once = 1'b1;
    commit_next.target = 3'(TGT_WR);
    commit_next.rank = '0;
    commit_next.lane_mask = 8'b0000_1000;
    commit_next.win_only = 1'b0;
    hold_bus = 1'b1;
    step_cycle();
    hold_bus = 1'b0;
    wait_rounds(1, 1000);
    run(100);
  endtask

  task automatic case_remeasure();
    int found = 0;
    $display("[cycle %0d] remeasure", cycle);
    reset_all();
    remeasure_once = 1'b1;
    retrain_once = 1'b1;
    cfg.retrain_en = 1'b1;
    hold_bus = 1'b1;
    step_cycle();
    run(20);
    if (requests.size() != 0) fail("re-measure asked for while the bus was held");
    hold_bus = 1'b0;
    run(40);
    foreach (requests[index]) if (requests[index].remeasure) found++;
    if (found != 1) fail($sformatf("%0d re-measure requests, expected 1", found));
  endtask

  // Commit of one rank and a lane mask, of codes or of read windows only
  task automatic code_commit(input int rank, input lane_mask_t lanes, input bit win_only = 1'b0,
                             input target_e target = TGT_RD, input int held = 1);
    commit_once = 1'b1;
    commit_next = '0;
    commit_next.target = 3'(target);
    commit_next.rank = rank_t'(rank);
    commit_next.lane_mask = lanes;
    commit_next.win_only = win_only;
    hold_bus = 1'b1;
    run(held);
    hold_bus = 1'b0;
  endtask

  task automatic remeasure_commit(input int rank, input lane_mask_t lanes);
    code_commit(rank, lanes, 1'b1);
  endtask

  task automatic random_windows();
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        case ($urandom_range(9))
          0: write_window(rank, pin, 127, $urandom_range(4));
          1: write_window(rank, pin, $urandom_range(4), 127);
          default: write_window(rank, pin, 10 + $urandom_range(20), 10 + $urandom_range(20));
        endcase
      end
    end
  endtask

  // Debts after re-measures, paid in full, then cut by a switch and by drops
  task automatic case_nudge();
    int steps_then;
    int most;
    $display("[cycle %0d] nudge", cycle);
    reset_all();
    nudge_mode  = 1'b1;
    window_gap  = 20;
    next_window = cycle + 20;
    for (int round = 0; round < 4; round++) begin
      cfg.nudge_dist = 4'(round == 0 ? 1 : $urandom_range(3));
      random_windows();
      remeasure_commit(round % NUM_RANKS, round == 0 ? 8'hFF : lane_mask_t'($urandom_range(1, 255)));
      run(2200);
      check_nudge_paid($sformatf("round %0d", round));
    end
    if (nudge_steps < 50) fail("too few nudge steps to mean anything");

    // A switch ends every debt
    random_windows();
    remeasure_commit(0, 8'hFF);
    run(150);
    step_cycle(1'b1);
    run(10);
    steps_then = nudge_steps;
    run(600);
    if (nudge_steps != steps_then) fail("nudge steps after a switch");

    // A read commit of lane 0 before the first step ends the debts of that lane
    random_windows();
    remeasure_commit(0, 8'hFF);
    run(2);
    code_commit(0, 8'h01);
    run(600);
    for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
      if (port_steps[0][pin] != 0)
        fail($sformatf("pin %0d stepped %0d times after the commit of its lane", pin,
                       port_steps[0][pin]));
    end
    run(2000);

    // A dropped step ends the debt of its code
    drop_percent = 100;
    random_windows();
    remeasure_commit(0, 8'hFF);
    run(600);
    most = 0;
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      if (port_steps[0][pin] > most) most = port_steps[0][pin];
    end
    if (most != 1) fail($sformatf("a code asked for %0d nudge steps after a drop", most));
    drop_percent = 0;
    nudge_mode = 1'b0;
    $display("nudge: %0d steps", nudge_steps);
  endtask

  // Debts while the DQO oscillators owe several steps, read in every cycle
  // of the walk of a commit made in the cycle before: the old debt of 0
  // until the lane's debt is in place, then the new one. A switch after the
  // walk clears each debt before most of its steps.
  task automatic check_new_debts(input int rank, input lane_mask_t lanes);
    int commit_cycle = cycle;
    int owed_then = walk_owed_debts;
    while (cycle < commit_cycle + 6 + NUM_LANES) begin
      step_cycle();
      for (int pin = 0; pin < NUM_PINS; pin += (PER_BIT_DESKEW ? 1 : PINS_PER_LANE)) begin
        automatic int code = PER_BIT_DESKEW ? pin : pin / PINS_PER_LANE;
        automatic int lane = pin / PINS_PER_LANE;
        automatic int seen = int'($signed(dut.u_nudge.debt_r[rank][code]));
        automatic bit in_place = placed_at[rank][lane] > commit_cycle;
        automatic int expected = in_place ? debt_model[rank][pin] : 0;
        if (!lanes[lane]) continue;
        if (seen != expected)
          fail($sformatf(
               "debt of rank %0d pin %0d is %0d %0d cycles after the commit, expected %0d",
               rank,
               pin,
               seen,
               cycle - commit_cycle,
               expected
               ));
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lanes[lane] && placed_at[rank][lane] <= commit_cycle)
        fail($sformatf("the model placed no debt in lane %0d", lane));
    end
    owed_debts += walk_owed_debts - owed_then;
  endtask

  int owed_debts = 0;

  task automatic case_nudge_owed();
    $display("[cycle %0d] nudge with oscillator steps owed", cycle);
    rounds = 0;
    reset_all();
    cfg.osc_en = 1'b1;
    cfg.osc_interval = 16'd200;
    cfg.osc_run = 16'd40;
    cfg.osc_step_thr = 8'd8;
    cfg.osc_retrain_thr = 12'd200;
    cfg.nudge_dist = 4'd1;
    read_drops = 1'b0;  // no step handed to the nudge
    mixed_mode = 1'b1;  // the first lanes of a walk may step before the switch
    osc_set_hidden(20000, 0);
    wait_rounds(1, 2000);  // baselines
    for (int round = 0; round < 40; round++) begin
      // Up to five thresholds either way on the DQO oscillators
      for (int rank = 0; rank < MAX_RANKS; rank++) begin
        for (int lane = 1; lane < NUM_LANES; lane += 2) begin
          hidden[rank][lane] = base[rank][lane] + int'($urandom_range(84)) - 42;
        end
      end
      window_gap   = (round % 3 == 0) ? 0 : 8;
      next_window  = cycle + 4;
      drop_percent = (round % 3 == 2) ? 50 : 0;
      wait_rounds(1, 2000);
      run($urandom_range(40));
      window_gap = 0;
      random_windows();
      begin
        automatic lane_mask_t lanes = lane_mask_t'($urandom_range(1, 255));
        remeasure_commit(round % NUM_RANKS, lanes);
        check_new_debts(round % NUM_RANKS, lanes);
      end
      step_cycle(1'b1);
      run(4);
    end
    drop_percent = 0;
    $display("nudge with oscillator steps owed: %0d debts counted more than one owed step",
             owed_debts);
    if (owed_debts < 20) fail("too few debts with several owed steps to mean anything");
  endtask

  // Windows of every read code of a rank, and of the code of pin 0 alone
  task automatic set_windows(input int left, input int right);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        write_window(rank, pin, left, right);
      end
    end
  endtask

  task automatic set_first_code(input int left, input int right, input bit stuck);
    for (int pin = 0; pin < (PER_BIT_DESKEW ? 1 : PINS_PER_LANE); pin++) begin
      write_window(0, pin, left, right);
      stuck_up[0][pin]   = stuck;
    end
  endtask

  // Oscillators with baselines of 20000, steps of 8 and a nudge distance of 1
  task automatic osc_nudge_setup();
    reset_all();
    cfg.osc_en = 1'b1;
    cfg.osc_interval = 16'd200;
    cfg.osc_run = 16'd40;
    cfg.osc_step_thr = 8'd8;
    cfg.osc_retrain_thr = 12'd200;
    cfg.nudge_dist = 4'd1;
    mixed_mode = 1'b1;
    set_windows(20, 20);
    osc_set_hidden(20000, 0);
    wait_rounds(1, 2000);
  endtask

  function automatic void check_moved(input string label, input int start_net[NUM_PINS],
                                      input int first_code, input int others);
    for (int pin = 0; pin < CHAN_PINS; pin++) begin
      automatic int expected = (code_first(pin) == 0) ? first_code : others;
      if (net_applied[0][pin] - start_net[pin] != expected) begin
        fail($sformatf("%s: pin %0d moved %0d, expected %0d", label, pin,
                       net_applied[0][pin] - start_net[pin], expected));
      end
    end
  endfunction

  // A code at its guard band drops its part of three DQO steps up twice
  // each. The steps go to its nudge debt, so the baseline still follows the
  // count, and a re-measure 11 steps below the code is then paid in full.
  task automatic case_nudge_stuck();
    int start_net[NUM_PINS];
    $display("[cycle %0d] nudge with a code stuck at its guard band", cycle);
    osc_nudge_setup();
    foreach (start_net[pin]) start_net[pin] = net_applied[0][pin];
    set_first_code(20, 20, 1'b1);
    hidden[0][1] = base[0][1] - 24;
    window_gap = 8;
    next_window = cycle + 8;
    requests.delete();
    wait_rounds(1, 2000);
    run(800);
    foreach (requests[index])
      if (requests[index].remeasure) fail("a code that is not held asked for a re-measure");
    if (int'(osc_base[0][1]) != 20000 - 24) begin
      fail($sformatf("DQO baseline %0d with a code stuck, expected %0d", osc_base[0][1],
                     20000 - 24));
    end
    check_moved("stuck code", start_net, 0, 3);
    if (osc_handoffs < 3) fail($sformatf("%0d steps handed to the nudge, expected 3", osc_handoffs));
    foreach (start_net[pin]) start_net[pin] = net_applied[0][pin];
    set_windows(20, 20);  // the commit centers the other codes of lane 0
    set_first_code(26, 4, 1'b1);
    remeasure_commit(0, 8'h01);
    run(800);
    check_moved("re-measure of the stuck code", start_net, -10, 0);
    window_gap = 0;
  endtask

  // A nudge step still outstanding at a re-measure commit is counted once
  // and then detached. Applied, the code ends one below the center 154.
  // Dropped at the guard band, before or after the new debt of -13 is in
  // place, it ends that debt, so the code does not move at all.
  task automatic case_nudge_detached(input bit stuck);
    int start_net[NUM_PINS];
    int steps_then;
    $display("[cycle %0d] nudge step across a re-measure, dropped %0d", cycle, stuck);
    for (int delay = 0; delay < 10; delay++) begin
      reset_all();
      mixed_mode = 1'b1;
      cfg.nudge_dist = 4'd1;
      set_windows(20, 20);
      set_first_code(10, 14, 1'b0);
      foreach (start_net[pin]) start_net[pin] = net_applied[0][pin];
      steps_then = mixed_nudge_steps;
      remeasure_commit(0, 8'h01);
      run(6 + delay);
      if (stuck) set_first_code(30, 4, 1'b1);
      else set_first_code(9, 17, 1'b0);
      remeasure_commit(0, 8'h01);
      run($urandom_range(1, 8));
      window_gap  = 8;
      next_window = cycle + 1;
      run(600);
      check_moved($sformatf("detached step %0d cycles after the debt", delay), start_net,
                  stuck ? 0 : 3, 0);
      if (mixed_nudge_steps - steps_then != (stuck ? 1 : 3)) begin
        fail($sformatf("%0d nudge steps with the detached one, expected %0d",
                       mixed_nudge_steps - steps_then, stuck ? 1 : 3));
      end
    end
    window_gap = 0;
  endtask

  // A window in the cycle of a re-measure commit keeps the nudge step
  // pending, so it stays outstanding and holds the oscillator's step down.
  task automatic case_nudge_held();
    int start_net[NUM_PINS];
    $display("[cycle %0d] nudge step kept by a re-measure in the window cycle", cycle);
    osc_nudge_setup();
    foreach (start_net[pin]) start_net[pin] = net_applied[0][pin];
    set_first_code(10, 14, 1'b0);
    remeasure_commit(0, 8'h01);
    run(20);
    if (nudge_out[0][0] == 0) fail("no nudge step before the held window");
    hidden[0][1] = base[0][1] + 8;
    wait_rounds(1, 2000);
    run(10);
    set_first_code(20, 20, 1'b0);
    window_gap  = 100000;
    next_window = cycle + 1;
    remeasure_commit(0, 8'h01);
    run(40);
    if (nudge_out[0][0] == 0) fail("nudge step no longer pending after the held window");
    window_gap  = 8;
    next_window = cycle + 1;
    run(600);
    check_moved("held nudge step", start_net, 0, -1);
    window_gap = 0;
  endtask

  // A read commit of lane 0 forgets the DQO step down in flight on channel 0
  // and clears its pending steps in lane 0 only. Lane 1 keeps its pending
  // step down and a debt of +2 from a re-measure (e = 2, p = -1), so its
  // codes ask for their steps up only after the window has applied the step
  // down, and end at +1.
  task automatic case_nudge_pending_down();
    int start_net[NUM_PINS];
    $display("[cycle %0d] nudge debt of codes with a pending step down", cycle);
    osc_nudge_setup();
    window_gap = 0;
    foreach (start_net[pin]) start_net[pin] = net_applied[0][pin];
    hidden[0][1] = base[0][1] + 8;
    wait_rounds(1, 2000);
    run(20);
    if (!in_flight[0][1] || pending[0][KIND_RD][PINS_PER_LANE] != 2)
      fail("no DQO step down pending before the re-measure");
    for (int pin = PINS_PER_LANE; pin < 2 * PINS_PER_LANE; pin++) begin
      write_window(0, pin, 10, 14);
    end
    remeasure_commit(0, 8'h02);
    run(20);
    code_commit(0, 8'h01);
    run(40);
    window_gap  = 8;
    next_window = cycle + 1;
    run(600);
    for (int pin = 0; pin < 2 * PINS_PER_LANE; pin++) begin
      automatic int expected = pin < PINS_PER_LANE ? 0 : 1;
      if (net_applied[0][pin] - start_net[pin] != expected) begin
        fail($sformatf(
             "pending step down: pin %0d moved %0d, expected %0d",
             pin,
             net_applied[0][pin] - start_net[pin],
             expected
             ));
      end
    end
    window_gap = 0;
  endtask

  // With 18 DQO steps owed, more than 15 beyond the one in flight, the new
  // debt is 0
  task automatic case_nudge_full();
    $display("[cycle %0d] nudge with more owed steps than the cap", cycle);
    osc_nudge_setup();
    window_gap = 0;
    hidden[0][1] = base[0][1] - 18 * 8;
    wait_rounds(1, 2000);
    run(20);
    if (!in_flight[0][1]) fail("no DQO step in flight before the re-measure");
    remeasure_commit(0, 8'h03);
    check_new_debts(0, 8'h03);
    step_cycle(1'b1);
    run(4);
  endtask

  // Periodic re-measure: a request once the interval has passed since the last one ended
  task automatic case_periodic();
    int interval = 300;
    int found = 0;
    $display("[cycle %0d] periodic re-measure", cycle);
    reset_all();
    cfg.osc_en = 1'b1;
    cfg.osc_interval = 16'hFFFF;
    cfg.nudge_interval = 24'(interval);
    run(2500);
    foreach (requests[index]) begin
      if (!requests[index].remeasure) continue;
      if (found > 0) begin
        automatic int gap = requests[index].cycle - remeasure_ends[found-1];
        if (gap < interval || gap > interval + 5)
          fail($sformatf("periodic re-measure %0d cycles after the last one ended", gap));
      end
      found++;
    end
    if (found < 5) fail($sformatf("%0d periodic re-measures in 2,500 cycles", found));
    cfg.nudge_interval = '0;
    requests.delete();
    run(1000);
    foreach (requests[index]) if (requests[index].remeasure) fail("re-measure with the interval off");
  endtask

  // Recommended filter settings against jitter of 3 fine steps, pins starting
  // at the given offset from their true centers
  task automatic track_run(input int start, input int cycles, output int steps, output int wrong,
                           output int worst, output int slowest);
    int reached[MAX_RANKS][NUM_PINS];
    int start_cycle;
    reset_all();
    cfg.inband_en = 1'b1;
    cfg.el_thr    = 8'd48;
    cfg.el_hyst   = 8'd8;
    window_gap    = 30;
    next_window   = cycle + 30;
    beat_percent  = 70;
    jitter_units  = 3 * STEP_UNITS;
    step_cycle(1'b1);
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        position[rank][pin] = start;
        reached[rank][pin]  = -1;
      end
    end
    steps = 0;
    wrong = 0;
    worst = 0;
    slowest = 0;
    start_cycle = cycle;
    for (int index = 0; index < cycles; index++) begin
      int previous[MAX_RANKS][NUM_PINS];
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        for (int pin = 0; pin < NUM_PINS; pin++) previous[rank][pin] = position[rank][pin];
      end
      step_cycle();
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        for (int pin = 0; pin < NUM_PINS; pin++) begin
          automatic int now = position[rank][pin];
          automatic int magnitude = now < 0 ? -now : now;
          automatic int was = previous[rank][pin] < 0 ? -previous[rank][pin] : previous[rank][pin];
          if (now != previous[rank][pin]) begin
            steps++;
            if (magnitude > was) wrong++;
          end
          if (magnitude > worst) worst = magnitude;
          if (reached[rank][pin] < 0 && magnitude <= STEP_UNITS / 2) begin
            reached[rank][pin] = cycle - start_cycle;
            if (reached[rank][pin] > slowest) slowest = reached[rank][pin];
          end
        end
      end
    end
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (reached[rank][pin] < 0) slowest = cycles;
      end
    end
    jitter_units = 0;
    beat_percent = 0;
    run(200);
  endtask

  task automatic case_track_offset();
    int steps;
    int wrong;
    int worst;
    int slowest;
    $display("[cycle %0d] constant offset of one fine step", cycle);
    track_run(STEP_UNITS, 6000, steps, wrong, worst, slowest);
    $display("offset: %0d steps, %0d away from the center, worst error %0d/256, slowest %0d cycles",
             steps, wrong, worst, slowest);
    // Budget of the in-band loop: rounding plus one step of dither
    if (worst > STEP_UNITS) fail("a code went two steps from an integer center");
    if (slowest > 2000) fail($sformatf("a code took %0d cycles to reach its center", slowest));
  endtask

  task automatic case_track_jitter();
    int steps;
    int wrong;
    int worst;
    int slowest;
    $display("[cycle %0d] jitter around a center half a step from the codes", cycle);
    track_run(STEP_UNITS / 2, 60000, steps, wrong, worst, slowest);
    $display("jitter: %0d steps, %0d wrong-way, worst error %0d/256", steps, wrong, worst);
    if (steps < 5000) fail("too few filter steps to judge the wrong-way rate");
    // The rate bound is the one of a pin filter. A lane filter is held to the 1.5-step bound only.
    if (PER_BIT_DESKEW && wrong * 10000 > steps)
      fail($sformatf("%0d wrong-way steps in %0d", wrong, steps));
    if (worst > 3 * STEP_UNITS / 2) fail("a code went past 1.5 fine steps from its center");
  endtask

  // A re-measure asked for while one runs adds nothing before the running
  // one's first commit, and one more re-measure from that commit on
  task automatic case_remeasure_again();
    $display("[cycle %0d] re-measure asked for while one runs", cycle);
    for (int after_commit = 0; after_commit < 2; after_commit++) begin
      int found = 0;
      reset_all();
      remeasure_once = 1'b1;
      step_cycle();
      for (int waited = 0; waited < 20 && !(serving && serve_rem); waited++) step_cycle();
      if (!(serving && serve_rem)) fail("no re-measure runs");
      serve_delay = 30;
      remeasure_once = 1'b1;
      step_cycle();
      remeasure_commit(0, 8'h01);
      if (after_commit) begin
        run(2);
        remeasure_once = 1'b1;
        step_cycle();
      end
      wait_idle(200);
      run(40);
      foreach (requests[index]) if (requests[index].remeasure) found++;
      if (found != 1 + after_commit)
        fail($sformatf("%0d re-measures for a request %s the first commit, expected %0d", found,
                       after_commit ? "after" : "before", 1 + after_commit));
    end
  endtask

  // HELD CODES
  // Lanes 2 and 5 of the last rank under a guard band of 4 and a nudge
  // distance of 1. Distances of 0 and 4 give e = 2, d = 2 and a debt of +1
  // whose step has no room, so their codes are held.
  localparam int HOLD_RANK = NUM_RANKS - 1;
  localparam lane_mask_t HOLD_LANES = 8'b0010_0100;

  task automatic hold_windows(input lane_mask_t lanes, input int left, input int right);
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      if (lanes[pin/PINS_PER_LANE]) begin
        write_window(HOLD_RANK, pin, left, right);
      end
    end
  endtask

  task automatic hold_setup();
    reset_all();
    nudge_mode = 1'b1;
    cfg.guard = 6'd4;
    cfg.nudge_dist = 4'd1;
    window_gap = 20;
    next_window = cycle + 20;
    set_windows(20, 20);
  endtask

  // Holds the codes of the given lanes and checks the event it makes
  task automatic hold_lanes(input string label, input lane_mask_t lanes, input int events,
                            input int left = 0, input int right = 4);
    int seen_then = retrain_seen;
    hold_windows(lanes, left, right);
    remeasure_commit(HOLD_RANK, lanes);
    run(20);
    check_held(label);
    check_hold_info(label);
    if (retrain_seen - seen_then != events) begin
      fail($sformatf("%s: %0d retrain events, expected %0d", label, retrain_seen - seen_then,
                     events));
    end
  endtask

  function automatic int held_codes();
    int total = 0;
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (held_model[rank][pin] && code_first(pin) == pin) total++;
      end
    end
    return total;
  endfunction

  task automatic case_hold();
    int starts_then;
    int steps_then;
    $display("[cycle %0d] held codes", cycle);
    hold_setup();
    cfg.retrain_en = 1'b1;
    check_held("after reset");
    check_hold_info("after reset");

    // The example of the specification: a = 3 and b = 3 hold nothing
    hold_windows(HOLD_LANES, 3, 3);
    remeasure_commit(HOLD_RANK, HOLD_LANES);
    run(20);
    if (held_codes() != 0) fail("the model holds a code with a debt of 0");
    check_held("a = 3, b = 3");

    // Then a = 0 and b = 4: one event and one retrain for both lanes
    starts_then = retrain_starts;
    hold_lanes("entry", HOLD_LANES, 1);
    if (held_codes() != 2 * (PER_BIT_DESKEW ? PINS_PER_LANE : 1))
      fail($sformatf("the model holds %0d codes after the entry", held_codes()));
    if (hold_count_model != 1 || hold_lane_model != 2 || hold_rank_model != HOLD_RANK)
      fail("the model recorded the wrong hold event");
    if (retrain_starts - starts_then != 1)
      fail($sformatf("%0d retrains for one hold event", retrain_starts - starts_then));
    steps_then = nudge_steps;
    run(300);
    if (nudge_steps != steps_then) fail("nudge steps of held codes");

    // A later commit without room keeps the hold and makes no event
    hold_lanes("held again", HOLD_LANES, 0);

    // A commit whose step has room ends the hold, and its debt applies
    hold_windows(HOLD_LANES, 10, 14);
    remeasure_commit(HOLD_RANK, HOLD_LANES);
    run(20);
    if (held_codes() != 0) fail("the model keeps a hold after a commit with room");
    check_held("commit with room");
    run(300);
    check_nudge_paid("after the hold");

    // Lane 5 newly held while lane 2 stays held: HOLD_INFO names lane 5
    hold_lanes("lane 2", 8'b0000_0100, 1);
    hold_lanes("lanes 2 and 5", HOLD_LANES, 1);
    if (hold_lane_model != 5) fail("the model recorded the wrong lowest new lane");
    check_hold_info("lane 5 newly held");
    step_cycle(1'b1);
    run(4);
    check_held("switch");
    if (held_codes() != 0) fail("the model keeps a hold after a switch");

    // Under in-band tracking the distances alone decide: a = 3 and b = 3
    if (INBAND_TRACKING) begin
      cfg.inband_en = 1'b1;
      hold_lanes("in-band tracking", HOLD_LANES, 1, 3, 3);
      if (held_codes() == 0) fail("the model holds nothing under in-band tracking");
      cfg.inband_en = 1'b0;
      step_cycle(1'b1);
      run(4);
    end
  endtask

  // Every clear ends a hold: a switch, a read commit, a load of stored rows
  // and a core reset. In-band tracking keeps it.
  task automatic case_hold_clears();
    $display("[cycle %0d] clears of held codes", cycle);
    hold_setup();
    for (int kind = 0; kind < 5; kind++) begin
      automatic string label;
      if (kind == 3 && !INBAND_TRACKING) continue;
      hold_lanes($sformatf("before clear %0d", kind), HOLD_LANES, 1);
      case (kind)
        0: begin
          label = "switch";
          step_cycle(1'b1);
        end
        1: begin
          label = "read commit of lane 2";
          code_commit(HOLD_RANK, 8'b0000_0100);
        end
        2: begin
          label = "load of lane 5";
          load_once  = 1'b1;
          base_sel   = '{rank: rank_t'(HOLD_RANK), lane: lane_t'(5)};
          base_value = '0;
          base_valid = 1'b0;
          step_cycle();
        end
        3: begin
          label = "in-band tracking, which keeps the hold";
          cfg.inband_en = 1'b1;
          run(3);
          cfg.inband_en = 1'b0;
          if (held_codes() == 0) fail("the model ended a hold for in-band tracking");
        end
        default: begin
          label = "core reset";
          hold_setup();
          check_hold_info(label);
        end
      endcase
      run(4);
      check_held(label);
      step_cycle(1'b1);
      run(4);
    end

    // Hold events since the reset saturate at 255
    for (int event_index = 0; event_index < 258; event_index++) begin
      hold_windows(HOLD_LANES, 0, 4);
      remeasure_commit(HOLD_RANK, event_index % 2 == 0 ? HOLD_LANES : 8'b0010_0000);
      run(10);
      step_cycle(1'b1);
    end
    run(4);
    if (hold_count_model != 255) fail("the model did not saturate the hold count");
    check_hold_info("saturated count");
  endtask

  // A DQO step handed over for a held code adds nothing to its debt: code 0
  // is held, drops its part of three DQO steps up twice each, and no nudge
  // step follows
  task automatic case_hold_handoff();
    int start_net[NUM_PINS];
    int steps_then;
    int handoffs_then;
    $display("[cycle %0d] oscillator steps handed to a held code", cycle);
    osc_nudge_setup();
    cfg.guard = 6'd4;
    set_first_code(0, 4, 1'b1);
    remeasure_commit(0, 8'h01);
    run(20);
    check_held("held before the handoff");
    if (!rd_held[0][0]) fail("code 0 not held before the handoff");
    foreach (start_net[pin]) start_net[pin] = net_applied[0][pin];
    steps_then = mixed_nudge_steps;
    handoffs_then = osc_handoffs;
    requests.delete();
    hidden[0][1] = base[0][1] - 24;
    window_gap = 8;
    next_window = cycle + 8;
    wait_rounds(1, 2000);
    run(800);
    check_moved("held code", start_net, 0, 3);
    if (osc_handoffs - handoffs_then < 3)
      fail($sformatf("%0d steps handed to the nudge, expected 3", osc_handoffs - handoffs_then));
    if (mixed_nudge_steps != steps_then)
      fail($sformatf("%0d nudge steps for a held code", mixed_nudge_steps - steps_then));
    if (dut.u_nudge.debt_r[0][0] != '0) fail("held code with a debt after the handoffs");
    begin
      int asked = 0;
      foreach (requests[index]) if (requests[index].remeasure) asked++;
      if (asked < 1 || asked > osc_handoffs - handoffs_then)
        fail($sformatf("%0d re-measures for %0d steps a held code handed over", asked,
                       osc_handoffs - handoffs_then));
    end
    window_gap = 0;
  endtask

  // DEBT SATURATION
  // Code 0 has a window 63 steps wide on one side and drops its part of a
  // DQO step toward that side. The re-measure gives it a debt of 31 (62
  // saturated) that way while the oscillator step is in flight, and the
  // step handed over keeps it at 31.
  task automatic case_debt_saturation(input bit up);
    int handoffs_then;
    int expected = up ? 31 : -31;
    $display("[cycle %0d] nudge debt saturation, up %0d", cycle, up);
    osc_nudge_setup();
    set_first_code(up ? 0 : 127, up ? 127 : 0, up);
    for (int pin = 0; pin < (PER_BIT_DESKEW ? 1 : PINS_PER_LANE); pin++) stuck_down[0][pin] = !up;
    hidden[0][1] = base[0][1] + (up ? -8 : 8);
    window_gap = 8;
    next_window = cycle + 8;
    for (int waited = 0; waited < 3000 && !in_flight[0][1]; waited++) step_cycle();
    if (!in_flight[0][1]) fail("no DQO step in flight");
    handoffs_then = osc_handoffs;
    remeasure_commit(0, 8'h01);
    run(7);
    if (osc_handoffs != handoffs_then) fail("the step was handed over before the debt was placed");
    if ($signed(dut.u_nudge.debt_r[0][0]) != expected)
      fail($sformatf("placed debt %0d, expected %0d", $signed(dut.u_nudge.debt_r[0][0]), expected));
    for (int waited = 0; waited < 500 && osc_handoffs == handoffs_then; waited++) step_cycle();
    if (osc_handoffs == handoffs_then) fail("no step handed to the nudge");
    step_cycle();
    if ($signed(dut.u_nudge.debt_r[0][0]) != expected)
      fail($sformatf("debt %0d after a step was handed over at %0d", $signed(
               dut.u_nudge.debt_r[0][0]), expected));
    window_gap = 0;
    run(600);
  endtask

  // REGISTERED COMMIT DECODE
  // A read commit of lane 3 in every cycle around the first nudge step of
  // the lane: no step of the lane reaches the port after the commit.
  task automatic case_commit_edge();
    $display("[cycle %0d] commit around a queued step", cycle);
    for (int offset = 0; offset < 10; offset++) begin
      reset_all();
      nudge_mode = 1'b1;
      cfg.nudge_dist = 4'd0;
      set_windows(20, 20);
      for (int pin = 3 * PINS_PER_LANE; pin < 4 * PINS_PER_LANE; pin++) begin
        write_window(0, pin, 10, 20);
      end
      remeasure_commit(0, 8'h08);
      run(3 + offset);
      code_commit(0, 8'h08);
      watch_from  = cycle;
      watch_rank  = 0;
      watch_wr    = 1'b0;
      watch_lanes = 8'h08;
      run(40);
      watch_from = -1;
    end
    nudge_mode = 1'b0;
  endtask

  // A write commit of lane 1 in every cycle around a DQI step of channel 0:
  // no step of lane 1's write codes reaches the port after the commit, and
  // the step is forgotten with the baseline
  task automatic case_commit_edge_osc();
    $display("[cycle %0d] write commit around an oscillator step", cycle);
    for (int offset = 0; offset < 10; offset++) begin
      osc_nudge_setup();
      window_gap = 8;
      next_window = cycle + 8;
      hidden[0][0] = base[0][0] - 16;
      for (int waited = 0; waited < 3000 && count[0][0] != hidden[0][0]; waited++) step_cycle();
      if (count[0][0] != hidden[0][0]) fail("no DQI count");
      run(offset);
      code_commit(0, 8'b0000_0010, 1'b0, TGT_WR);
      watch_from  = cycle;
      watch_rank  = 0;
      watch_wr    = 1'b1;
      watch_lanes = 8'b0000_0010;
      run(60);
      watch_from = -1;
      if (osc_valid[0][0]) fail("DQI baseline still valid after the write commit");
      window_gap = 0;
    end
  endtask

  // COUNTER SATURATION
  // The round timer holds at 65,535 while the bus is held, so the start
  // sub-sequence with an interval of 65,535 and the read sub-sequence with a
  // run time of 65,535 are asked for as soon as the bus is released.
  task automatic wait_request(input string label, input tbl_idx_t idx);
    int released = cycle;
    int found = -1;
    requests.delete();
    for (int waited = 0; waited < 10 && found < 0; waited++) begin
      step_cycle();
      foreach (requests[index]) if (requests[index].idx == idx) found = requests[index].cycle;
    end
    if (found < 0) fail($sformatf("%s: no request within 10 cycles of the release", label));
    else if (found - released > 3)
      fail($sformatf("%s: request %0d cycles after the release", label, found - released));
  endtask

  task automatic case_timer_saturation();
    $display("[cycle %0d] round timer saturation", cycle);
    reset_all();
    cfg.osc_interval = 16'hFFFF;
    cfg.osc_run = 16'hFFFF;
    hold_bus = 1'b1;
    step_cycle();
    cfg.osc_en = 1'b1;
    round_since = cycle;
    run(70000);
    if (requests.size() != 0) fail("sub-sequence asked for while the bus was held");
    hold_bus = 1'b0;
    wait_request("start after 70,000 cycles", START_IDX);
    wait_idle(100);
    hold_bus = 1'b1;
    run(70000);
    hold_bus = 1'b0;
    wait_request("read after 70,000 cycles", READ_IDX);
    wait_idle(2000);
    run(20);
  endtask

  // FIRST ROUND AFTER A BASELINE COMMIT
  // A commit that forgets a baseline makes the next start due at once, also
  // when the oscillators are enabled only after it, and cuts a round whose
  // oscillators ran before it. The interval of 3,000 would hold every one of
  // these requests back.
  task automatic baseline_commit(input target_e target, input lane_mask_t lanes, input int held);
    requests.delete();
    code_commit(0, lanes, 1'b0, target, held);
  endtask

  task automatic case_baseline_round();
    $display("[cycle %0d] first round after a baseline commit", cycle);
    reset_all();
    cfg.osc_en = 1'b1;
    cfg.osc_interval = 16'd3000;
    cfg.osc_run = 16'd40;
    osc_set_hidden(1000, 0);
    wait_rounds(1, 4000);
    run(200);

    // Read commit while the bus is held, start at the release
    baseline_commit(TGT_RD, 8'b0000_0001, 100);
    if (requests.size() != 0) fail("sub-sequence asked for while the bus was held");
    if (osc_valid[0][1]) fail("DQO baseline of channel 0 still valid after the read commit");
    hidden[0][1] = 1100;
    wait_request("start after a read commit", START_IDX);
    wait_rounds(1, 400);
    if (!osc_valid[0][1] || osc_base[0][1] != 16'd1100)
      fail($sformatf("DQO baseline %0d after the round, expected 1100", osc_base[0][1]));

    // Write commit with the oscillators disabled, start at the enable
    run(100);
    cfg.osc_en = 1'b0;
    baseline_commit(TGT_WR, 8'b0000_0100, 50);
    run(500);
    if (requests.size() != 0) fail("round asked for with the oscillators disabled");
    cfg.osc_en = 1'b1;
    round_since = cycle;
    wait_request("start at the enable after a write commit", START_IDX);
    wait_rounds(1, 400);
    if (!osc_valid[0][2]) fail("DQI baseline of channel 1 not taken again");

    // Commit while the oscillators run: the read of that round never follows
    for (int waited = 0; waited < 4000 && round_phase != 2; waited++) step_cycle();
    if (round_phase != 2) fail("no round reached its run time");
    run(10);
    baseline_commit(TGT_RD, 8'b0000_0010, 100);
    wait_request("start after a commit in the run time", START_IDX);
    foreach (requests[index]) begin
      if (requests[index].idx == READ_IDX) fail("read of a round cut by a commit asked for");
    end
    wait_rounds(1, 400);
    if (!osc_valid[0][1]) fail("DQO baseline of channel 0 not taken again");

    // The interval counts from the end of that round
    requests.delete();
    run(2900);
    if (requests.size() != 0) fail("round asked for before the interval had passed");
    wait_rounds(1, 400);

    // A switch cancels the due round before its count, which leaves it due
    baseline_commit(TGT_RD, 8'b0000_0100, 50);
    for (int waited = 0; waited < 400 && round_phase != 2; waited++) step_cycle();
    if (round_phase != 2) fail("the due round did not reach its run time");
    run(5);
    step_cycle(1'b1);
    wait_request("start after a switch cut the due round", START_IDX);
    wait_rounds(1, 400);
    if (!osc_valid[0][3]) fail("DQO baseline of channel 1 not taken after the switch");

    // A load of an invalid baseline makes the next round due
    run(100);
    requests.delete();
    load_once  = 1'b1;
    base_sel   = '{rank: '0, lane: lane_t'(5)};
    base_value = '0;
    base_valid = 1'b0;
    wait_request("start after a load of an invalid baseline", START_IDX);
    wait_rounds(1, 400);
    if (!osc_valid[0][5]) fail("DQO baseline of channel 2 not taken after the load");
    requests.delete();
    run(2800);
    if (requests.size() != 0) fail("round asked for before the interval had passed");
  endtask

  // WALK CASES
  // Walks under a guard band of 4 and a nudge distance of 1. Distances of
  // 0 and 4 hold a code, 10 and 16 give it a debt of +2, 20 and 20 none.
  task automatic walk_setup();
    reset_all();
    nudge_mode = 1'b1;
    cfg.guard = 6'd4;
    cfg.nudge_dist = 4'd1;
    window_gap = 20;
    next_window = cycle + 20;
    set_windows(20, 20);
    walk_raised.delete();
  endtask

  task automatic lane_windows(input int rank, input int lane, input int left, input int right);
    for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
      write_window(rank, pin, left, right);
    end
  endtask

  // The model's o_nudge_walk against the cycles worked out by hand, counted
  // from the first commit
  task automatic walk_cycles(input int start, input int last_high, input int span);
    while (cycle < start + span) begin
      step_cycle();
      if (walk_expected != (cycle > start && cycle <= start + last_high)) begin
        fail($sformatf("model: o_nudge_walk %0b %0d cycles after the commit", walk_expected,
                       cycle - start));
      end
    end
  endtask

  function automatic void expect_placed(input int rank, input int lane, input int at);
    if (placed_at[rank][lane] != at) begin
      fail($sformatf("model: rank %0d lane %0d placed in cycle %0d, expected %0d", rank, lane,
                     placed_at[rank][lane], at));
    end
  endfunction

  function automatic void expect_raised(input int start, input int first, input int second);
    int events = int'(first >= 0) + int'(second >= 0);
    if (walk_raised.size() != events
        || (first >= 0 && walk_raised[0] != start + first)
        || (second >= 0 && walk_raised[1] != start + second)) begin
      fail($sformatf("model: %0d hold events, expected them %0d and %0d cycles after the commit",
                     walk_raised.size(), first, second));
    end
  endfunction

  function automatic void expect_info(input string label, input int count, input int rank,
                                      input int lane);
    if (int'(hold_info.count) != count || int'(hold_info.rank) != rank
        || int'(hold_info.lane) != lane) begin
      fail($sformatf("%s: HOLD_INFO count %0d rank %0d lane %0d, expected %0d, %0d and %0d",
                     label, hold_info.count, hold_info.rank, hold_info.lane, count, rank, lane));
    end
  endfunction

  function automatic void expect_lane_moved(input string label, input int rank, input int lane,
                                            input int start_net[NUM_PINS], input int moved);
    for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
      if (net_applied[rank][pin] - start_net[pin] != moved) begin
        fail($sformatf("%s: rank %0d pin %0d moved %0d, expected %0d", label, rank, pin,
                       net_applied[rank][pin] - start_net[pin], moved));
        return;
      end
    end
  endfunction

  function automatic void expect_lane_quiet(input string label, input int rank, input int lane);
    for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
      if (port_steps[rank][pin] != 0 || held_model[rank][pin]) begin
        fail($sformatf("%s: rank %0d pin %0d has %0d nudge steps, held %0d", label, rank, pin,
                       port_steps[rank][pin], held_model[rank][pin]));
        return;
      end
    end
  endfunction

  // A DQO step up is pending for lanes 6 and 7 at a commit of every lane,
  // and a window applies it before lane 7 is taken. Code 150 with written
  // distances 10 and 16 then has 11 and 15 and no pending step in cycle s,
  // so e = 2, d = 2 and the debt is +1. The code ends at 152, and the codes
  // of lane 6 (21 and 19, e = -1) owe nothing.
  task automatic case_walk_late_step();
    int start_net[NUM_PINS];
    int start;
    int steps_then;
    int pin = 7 * PINS_PER_LANE;
    $display("[cycle %0d] walk_late_step", cycle);
    osc_nudge_setup();
    window_gap = 0;
    hidden[0][7] = base[0][7] - 8;
    wait_rounds(1, 2000);
    run(20);
    if (!in_flight[0][7] || pending[0][KIND_RD][pin] != 1)
      fail("no DQO step up pending before the re-measure");
    foreach (start_net[index]) start_net[index] = net_applied[0][index];
    steps_then = mixed_nudge_steps;
    lane_windows(0, 7, 10, 16);
    remeasure_commit(0, 8'hFF);
    start = cycle;
    window_gap  = 100000;
    next_window = start + 2;
    walk_cycles(start, 13, 8);
    if (int'(live_left[0][pin]) != 11 || int'(live_right[0][pin]) != 15 || pend_up[0][pin])
      fail($sformatf("lane 7 taken with distances %0d and %0d, pending up %0d", live_left[0][pin],
                     live_right[0][pin], pend_up[0][pin]));
    walk_cycles(start, 13, 30);
    expect_placed(0, 7, start + 14);
    window_gap  = 8;
    next_window = cycle + 1;
    run(600);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      expect_lane_moved("late step", 0, lane, start_net, lane == 7 ? 2 : (lane == 6 ? 1 : 0));
    end
    if (mixed_nudge_steps - steps_then != (PER_BIT_DESKEW ? PINS_PER_LANE : 1))
      fail($sformatf("%0d nudge steps after the late DQO step", mixed_nudge_steps - steps_then));
    if (int'(osc_base[0][7]) != 20000 - 8) fail("DQO baseline did not follow the step");
    window_gap = 0;
  endtask

  // A switch eight cycles after a commit of every lane of rank 0: lanes 0
  // and 1 are in place, lanes 2 to 7 taken since cycle t+3 are cancelled
  // and place no debt, no hold and no event
  task automatic case_walk_switch();
    int start;
    int steps_then;
    int seen_then;
    int other = NUM_RANKS - 1;
    $display("[cycle %0d] walk_switch", cycle);
    walk_setup();
    lane_windows(other, 6, 0, 4);
    remeasure_commit(other, 8'b0100_0000);
    run(20);
    step_cycle(1'b1);
    run(4);
    expect_info("earlier hold", 1, other, 6);
    lane_windows(0, 2, 10, 16);
    lane_windows(0, 3, 10, 16);
    for (int lane = 4; lane < NUM_LANES; lane++) lane_windows(0, lane, 0, 4);
    steps_then = nudge_steps;
    seen_then = retrain_seen;
    walk_raised.delete();
    remeasure_commit(0, 8'hFF);
    start = cycle;
    walk_cycles(start, 8, 7);
    step_cycle(1'b1);
    if (!walk_expected) fail("model: no walk in the cycle of the switch");
    walk_cycles(start, 8, 400);
    expect_placed(0, 0, start + 7);
    expect_placed(0, 1, start + 8);
    for (int lane = 2; lane < NUM_LANES; lane++) begin
      expect_placed(0, lane, -1);
      expect_lane_quiet("switch", 0, lane);
    end
    expect_raised(start, -1, -1);
    if (nudge_steps != steps_then) fail("nudge steps of codes the switch cancelled");
    if (retrain_seen != seen_then) fail("retrain event of codes the switch cancelled");
    if (held_codes() != 0) fail("the model holds codes after the switch");
    check_held("switch in the walk");
    expect_info("switch in the walk", 1, other, 6);
    check_hold_info("switch in the walk");
  endtask

  // A load of rank 1 lane 3 in cycle t+7, while lanes 1, 3, 6 and 7 are
  // walked from cycle t+1: lane 3, taken in t+2, places nothing. Lane 1
  // pays its debt of +2, lanes 6 and 7 are held in t+9 and t+10, and the
  // event in t+11 names lane 6.
  task automatic case_walk_reload();
    int start_net[NUM_PINS];
    int start;
    int seen_then;
    int rank = NUM_RANKS - 1;
    $display("[cycle %0d] walk_reload", cycle);
    walk_setup();
    lane_windows(rank, 1, 10, 16);
    lane_windows(rank, 3, 0, 4);
    lane_windows(rank, 6, 0, 4);
    lane_windows(rank, 7, 0, 4);
    foreach (start_net[pin]) start_net[pin] = net_applied[rank][pin];
    seen_then = retrain_seen;
    remeasure_commit(rank, 8'b1100_1010);
    start = cycle;
    walk_cycles(start, 10, 6);
    load_once  = 1'b1;
    base_sel   = '{rank: rank_t'(rank), lane: lane_t'(3)};
    base_value = '0;
    base_valid = 1'b0;
    walk_cycles(start, 10, 13);
    expect_info("after the load", 1, rank, 6);
    walk_cycles(start, 10, 400);
    expect_placed(rank, 1, start + 7);
    expect_placed(rank, 3, -1);
    expect_placed(rank, 6, start + 9);
    expect_placed(rank, 7, start + 10);
    expect_raised(start, 11, -1);
    expect_lane_quiet("reloaded lane", rank, 3);
    expect_lane_moved("lane 1", rank, 1, start_net, 2);
    if (retrain_seen - seen_then != 1)
      fail($sformatf("%0d retrain events for one walk", retrain_seen - seen_then));
    check_held("reload in the walk");
    check_hold_info("reload in the walk");
    check_nudge_paid("reload in the walk");
  endtask

  // Rank 0 lanes 1, 4 and 6 are committed in cycle t, then lanes 1 and 6
  // again in t+2 with new distances. Lane 1, walked in t+1, is walked again
  // in t+3 and lane 6 first in t+4. Only the later distances count: lane 1
  // pays +4, lane 6 pays +2 and is never held, and no event is raised.
  task automatic case_walk_same_rank();
    int start_net[NUM_PINS];
    int start;
    int seen_then;
    $display("[cycle %0d] walk_same_rank", cycle);
    walk_setup();
    lane_windows(0, 1, 10, 16);
    lane_windows(0, 6, 0, 4);
    foreach (start_net[pin]) start_net[pin] = net_applied[0][pin];
    seen_then = retrain_seen;
    remeasure_commit(0, 8'b0101_0010);
    start = cycle;
    walk_cycles(start, 9, 1);
    lane_windows(0, 1, 10, 20);
    lane_windows(0, 6, 10, 16);
    remeasure_commit(0, 8'b0100_0010);
    walk_cycles(start, 9, 400);
    expect_placed(0, 1, start + 9);
    expect_placed(0, 4, start + 8);
    expect_placed(0, 6, start + 10);
    expect_raised(start, -1, -1);
    expect_lane_moved("lane 1", 0, 1, start_net, 4);
    expect_lane_moved("lane 4", 0, 4, start_net, 0);
    expect_lane_moved("lane 6", 0, 6, start_net, 2);
    if (retrain_seen != seen_then) fail("retrain event for a lane walked again with room");
    if (hold_info.count != '0) fail("HOLD_INFO counts a hold of a lane walked again with room");
    check_hold_info("second commit in the walk");
    check_nudge_paid("second commit in the walk");
  endtask

  // Rank 1 lanes 2, 3 and 5 are committed in cycle t and rank 0 lanes 0
  // and 4 in t+1. The walk stays on rank 1 until its set is empty (t+1 to
  // t+3), then takes rank 0 (t+4 and t+5). Rank 1 lane 3 is held in t+8 and
  // rank 0 lane 4 in t+11, and the events follow in t+10 and t+12.
  task automatic case_walk_other_rank();
    int start_net[NUM_PINS];
    int start;
    int seen_then;
    $display("[cycle %0d] walk_other_rank", cycle);
    if (NUM_RANKS < 2) begin
      fail("walk_other_rank needs two ranks");
      return;
    end
    walk_setup();
    lane_windows(1, 3, 0, 4);
    lane_windows(0, 0, 10, 16);
    lane_windows(0, 4, 0, 4);
    foreach (start_net[pin]) start_net[pin] = net_applied[0][pin];
    seen_then = retrain_seen;
    remeasure_commit(1, 8'b0010_1100);
    start = cycle;
    remeasure_commit(0, 8'b0001_0001);
    walk_cycles(start, 11, 11);
    expect_info("event of rank 1", 1, 1, 3);
    walk_cycles(start, 11, 13);
    expect_info("event of rank 0", 2, 0, 4);
    walk_cycles(start, 11, 400);
    expect_placed(1, 2, start + 7);
    expect_placed(1, 3, start + 8);
    expect_placed(1, 5, start + 9);
    expect_placed(0, 0, start + 10);
    expect_placed(0, 4, start + 11);
    expect_raised(start, 10, 12);
    expect_lane_moved("rank 0 lane 0", 0, 0, start_net, 2);
    if (retrain_seen - seen_then != 2)
      fail($sformatf("%0d retrain events for two walks", retrain_seen - seen_then));
    check_held("two ranks");
    check_hold_info("two ranks");
    check_nudge_paid("two ranks");
  endtask

  // Walks of both ranks that end in the same cycle: rank 1 lane 5 (taken in
  // t+1) holds, rank 0 lanes 1 and 2 follow in t+2 and t+3 and lane 1
  // holds, and rank 1 lane 6 of a second commit, taken in t+4, is cancelled
  // by its load in t+8. Both walks end in t+9, the event of rank 0 is raised
  // in t+10 and that of rank 1 in t+11, so HOLD_INFO ends on rank 1 lane 5.
  task automatic case_walk_hold_ranks();
    int start;
    int seen_then;
    $display("[cycle %0d] walk_hold_ranks", cycle);
    if (NUM_RANKS < 2) begin
      fail("walk_hold_ranks needs two ranks");
      return;
    end
    walk_setup();
    lane_windows(1, 5, 0, 4);
    lane_windows(0, 1, 0, 4);
    seen_then = retrain_seen;
    remeasure_commit(1, 8'b0010_0000);
    start = cycle;
    remeasure_commit(0, 8'b0000_0110);
    remeasure_commit(1, 8'b0100_0000);
    walk_cycles(start, 10, 7);
    load_once  = 1'b1;
    base_sel   = '{rank: rank_t'(1), lane: lane_t'(6)};
    base_value = '0;
    base_valid = 1'b0;
    walk_cycles(start, 10, 400);
    expect_placed(1, 5, start + 7);
    expect_placed(0, 1, start + 8);
    expect_placed(0, 2, start + 9);
    expect_placed(1, 6, -1);
    expect_raised(start, 10, 11);
    expect_info("both walks", 2, 1, 5);
    if (retrain_seen - seen_then != 2)
      fail($sformatf("%0d retrain events for two walks", retrain_seen - seen_then));
    check_held("both walks");
    check_hold_info("both walks");
  endtask

  // MAIN
  // Each case call is a statement of its own, so the simulator build can
  // split the initial block into functions small enough to compile.
  string case_name = "";
  bit    every_case;

  initial begin
    $display("thn_drift unit test: ranks %0d, per-bit %0d, in-band %0d", NUM_RANKS, PER_BIT_DESKEW,
             INBAND_TRACKING);
    void'($value$plusargs("case=%s", case_name));
    every_case = case_name == "";
    if (every_case && INBAND_TRACKING) case_inband_random();
    if (every_case && INBAND_TRACKING) case_hysteresis();
    if (every_case && INBAND_TRACKING) case_clear_edge();
    if (every_case && INBAND_TRACKING) case_track_offset();
    if (every_case && INBAND_TRACKING) case_track_jitter();
    if (every_case) case_nudge();
    if (every_case) case_nudge_owed();
    if (every_case) case_nudge_stuck();
    if (every_case) case_nudge_detached(1'b0);
    if (every_case) case_nudge_detached(1'b1);
    if (every_case) case_nudge_held();
    if (every_case) case_nudge_pending_down();
    if (every_case) case_nudge_full();
    if (every_case) case_hold();
    if (every_case) case_hold_clears();
    if (every_case) case_hold_handoff();
    if (every_case) case_debt_saturation(1'b1);
    if (every_case) case_debt_saturation(1'b0);
    if (every_case) case_commit_edge();
    if (every_case) case_commit_edge_osc();
    if (every_case) case_periodic();
    if (every_case) case_osc(1'b1);
    if (every_case && INBAND_TRACKING) case_osc(1'b0);
    if (every_case) case_cancel();
    if (every_case) case_saturation();
    if (every_case) case_remeasure();
    if (every_case) case_remeasure_again();
    if (every_case) case_timer_saturation();
    if (every_case) case_baseline_round();
    if (case_name == "walk_late_step") case_walk_late_step();
    if (case_name == "walk_switch") case_walk_switch();
    if (case_name == "walk_reload") case_walk_reload();
    if (case_name == "walk_same_rank") case_walk_same_rank();
    if (case_name == "walk_other_rank") case_walk_other_rank();
    if (case_name == "walk_hold_ranks") case_walk_hold_ranks();
    if (!every_case && !(case_name inside {"walk_late_step", "walk_switch", "walk_reload",
        "walk_same_rank", "walk_other_rank", "walk_hold_ranks"}))
      fail($sformatf("unknown case %s", case_name));
    if (!every_case) run(20);
    if (retrain_seen != retrain_expected + retrain_requests)
      fail($sformatf("%0d retrain events, expected %0d", retrain_seen,
                     retrain_expected + retrain_requests));
    $display("retrain events %0d, retrain starts %0d, windows %0d, walk takes %0d", retrain_seen,
             retrain_starts, windows, walk_takes);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #50ms;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
