// TRACKING REVIEW TESTS

// Every read and write code at the ports
typedef code_t [MAX_RANKS-1:0][NUM_PINS-1:0] pin_codes_t;

class review_tests extends extra_tests;
  // Trained center against the hidden one, 1/256 fine steps. The error
  // budget holds the trained center within half a step.
  localparam int CENTER_BOUND = DRIFT_FRAC / 2;

  int nudge_interval = 40_000;
  int nudge_distance = 1;

  // live code moves seen by the code watch
  bit watching;
  pin_codes_t watch_rd;
  pin_codes_t watch_wr;
  int rd_up[MAX_RANKS][NUM_PINS];
  int rd_down[MAX_RANKS][NUM_PINS];
  int rd_jumps;
  int wr_moves;
  int unsigned retrain_rises;
  longint retrain_rise;  // first rise
  longint remeasure_starts[$];

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"train_accuracy", "track_nudge", "track_one_debt", "track_sleep_cancel",
                        "track_nudge_clear", "mrr_answer_skew", "track_guard_stuck"};
  endfunction

  static task run(tb_env env, string name);
    review_tests tests = new(env);
    case (name)
      "train_accuracy": tests.test_train_accuracy();
      "track_nudge": tests.test_track_nudge();
      "track_one_debt": tests.test_track_one_debt();
      "track_sleep_cancel": tests.test_track_sleep_cancel();
      "track_nudge_clear": tests.test_track_nudge_clear();
      "mrr_answer_skew": tests.test_mrr_answer_skew();
      "track_guard_stuck": tests.test_track_guard_stuck();
      default: tb_log::error($sformatf("unknown review test %s", name));
    endcase
  endtask

  // SETTINGS
  function void hold_phyupd();
    env.ctrl.phyupd_delay_min = 1_000_000;
    env.ctrl.phyupd_delay_max = 1_000_000;
  endfunction

  // A pending step raises its request once it has waited the batching age
  task wait_phyupd_request(string what);
    longint limit = env.cycle + upd_age + 500;
    while (env.cycle < limit && !env.vif.phyupd_req) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_req, $sformatf("%s raised no PHY-update request", what));
  endtask

  function void report_nudge(bit steps_due);
    $display("NUDGE re-measures predicted %0d, debts %0d, nudge steps checked %0d, oscillator steps checked %0d",
             env.ref_.remeasures_predicted, env.ref_.nudge_debts_set, env.ref_.nudge_steps_checked,
             env.ref_.osc_steps_checked);
    $display("NUDGE drops: nudge steps %0d (%0d detached), DQO codes handed over %0d, debts capped %0d, windows left unknown %0d (nudge) and %0d (oscillator)",
             env.ref_.nudge_steps_dropped, env.ref_.nudge_detached_dropped,
             env.ref_.osc_steps_handed, env.ref_.nudge_debts_capped,
             env.ref_.nudge_windows_unknown, env.ref_.osc_windows_unknown);
    $display("NUDGE unknown: codes lost %0d, re-measured codes without a known debt %0d",
             env.ref_.nudge_codes_lost, env.ref_.nudge_debts_unknown);
    tb_log::check(env.ref_.remeasures_predicted > 0,
                  "the reference predicted no re-measure, so no nudge debt was checked");
    if (steps_due)
      tb_log::check(env.ref_.nudge_steps_checked > 0, "no nudge step was checked against the reference");
  endfunction

  // Every debt the reference predicts has been paid by the end of a test,
  // which waits well past the batching age for the steps
  function void check_debts_paid(string what);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (!env.ref_.nudge_exact[r][p]) continue;
        if (env.ref_.nudge_debt[r][p] == 0 && env.ref_.nudge_out[r][p] == 0) continue;
        tb_log::error($sformatf(
                      "%s: rank %0d pin %0d still owes a nudge debt of %0d (step %0d outstanding) that the block did not step",
                      what, r, p, env.ref_.nudge_debt[r][p], env.ref_.nudge_out[r][p]));
        return;
      end
    end
    tb_log::checks++;
  endfunction

  // HIDDEN CENTERS
  // Edges of the eye that a read code of a pin answers to: the pin's own eye
  // with per-bit deskew, the common window of its lane without
  function void true_window(int r, int p, output int left, output int right);
    int lane = p / PINS_PER_LANE;
    int vref = env.vif.rd_vref[r][lane];
    left  = env.phy.left_edge(r, p, vref);
    right = env.phy.right_edge(r, p, vref);
    if (build.per_bit_deskew) return;
    for (int q = lane * PINS_PER_LANE; q < (lane + 1) * PINS_PER_LANE; q++) begin
      left  = max_int(left, env.phy.left_edge(r, q, vref));
      right = min_int(right, env.phy.right_edge(r, q, vref));
    end
  endfunction

  // Signed distance of the applied code from the hidden center, 1/256 fine steps
  function int center_offset(int r, int p);
    int left;
    int right;
    true_window(r, p, left, right);
    return int'(env.vif.rd_code[r][p]) * DRIFT_FRAC - (left + right) * DRIFT_FRAC / 2;
  endfunction

  // Gives every pin of a lane the eye of its first pin, so the lane window
  // has a whole-step center on both builds
  function void level_lane(int r, int lane);
    int first = lane * PINS_PER_LANE;
    for (int p = first + 1; p < first + PINS_PER_LANE; p++) begin
      env.phy.center[r][p] = env.phy.center[r][first];
      env.phy.half_width[r][p] = env.phy.half_width[r][first];
    end
  endfunction

  // With jitter 0 a trained code sits on its whole-step center
  function void check_centered(int r, int first, int last, string when);
    for (int p = first; p <= last; p++) begin
      int offset = center_offset(r, p);
      if (offset != 0) begin
        tb_log::error($sformatf(
                      "%s: rank %0d pin %0d code %0d is %0.2f fine steps off its center",
                      when,
                      r,
                      p,
                      env.vif.rd_code[r][p],
                      real'(offset) / DRIFT_FRAC
                      ));
        return;
      end
    end
    tb_log::checks++;
  endfunction

  // CODE WATCH
  // Follows the live read and write codes in the background. Trial codes
  // show while the bus is held, so the read codes are compared again only
  // once they have gone, and a step made meanwhile is still counted.
  task start_watch();
    watch_rd = env.vif.rd_code;
    watch_wr = env.vif.wr_code;
    foreach (rd_up[r, p]) begin
      rd_up[r][p]   = 0;
      rd_down[r][p] = 0;
    end
    rd_jumps = 0;
    wr_moves = 0;
    retrain_rises = 0;
    retrain_rise = -1;
    remeasure_starts.delete();
    watching = 1'b1;
    fork
      while (watching) begin
        bit retrain = env.vif.intr[INTR_RETRAIN];
        int unsigned remeasures = env.monitor.plans_started[flows.remeasure];
        env.wait_cycles(1);
        if (env.vif.intr[INTR_RETRAIN] && !retrain) begin
          if (retrain_rises == 0) retrain_rise = env.cycle;
          retrain_rises++;
        end
        if (env.monitor.plans_started[flows.remeasure] != remeasures)
          remeasure_starts.push_back(env.cycle);
        if (env.vif.wr_code != watch_wr) begin
          for (int r = 0; r < build.num_ranks; r++)
          for (int p = 0; p < NUM_PINS; p++)
          if (env.vif.wr_code[r][p] != watch_wr[r][p]) wr_moves++;
          watch_wr = env.vif.wr_code;
        end
        if (env.monitor.cycles_since_held > 3 && env.vif.rd_code != watch_rd) begin
          for (int r = 0; r < build.num_ranks; r++) begin
            for (int p = 0; p < NUM_PINS; p++) begin
              int moved = int'(env.vif.rd_code[r][p]) - int'(watch_rd[r][p]);
              if (moved > 0) rd_up[r][p] += moved;
              if (moved < 0) rd_down[r][p] -= moved;
              if (abs_int(moved) > 1) rd_jumps++;
            end
          end
          watch_rd = env.vif.rd_code;
        end
      end
    join_none
  endtask

  task stop_watch();
    watching = 1'b0;
    env.wait_cycles(2);
  endtask

  // Waits until a re-measure has started and the bus has been released after it
  task wait_remeasures(int count, longint timeout, string what);
    longint limit = env.cycle + timeout;
    int unsigned target = env.monitor.plans_started[flows.remeasure] + count;
    while (env.cycle < limit && env.monitor.plans_started[flows.remeasure] < target)
      env.wait_cycles(16);
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    tb_log::check(env.monitor.plans_started[flows.remeasure] >= target, $sformatf(
                  "%s: %0d re-measure(s) did not run within %0d cycles", what, count, timeout));
    env.wait_cycles(4);
  endtask

  // Read codes that must have moved by the given steps, every other read
  // code and every write code unmoved. Moves are single steps, all toward
  // the expected end.
  function void check_moves(pin_codes_t start, int steps[MAX_RANKS][NUM_PINS], string what);
    int shown = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int expected_up = (steps[r][p] > 0) ? steps[r][p] : 0;
        int expected_down = (steps[r][p] < 0) ? -steps[r][p] : 0;
        int final_code = int'(start[r][p]) + steps[r][p];
        if (int'(env.vif.rd_code[r][p]) == final_code && rd_up[r][p] == expected_up
            && rd_down[r][p] == expected_down)
          continue;
        shown++;
        if (shown <= 6)
          tb_log::error($sformatf(
                        "%s: rank %0d pin %0d read code %0d, expected %0d (from %0d, %0d step(s) up and %0d down, expected %0d and %0d)",
                        what,
                        r,
                        p,
                        env.vif.rd_code[r][p],
                        final_code,
                        start[r][p],
                        rd_up[r][p],
                        rd_down[r][p],
                        expected_up,
                        expected_down
                        ));
        else tb_log::errors++;
      end
    end
    if (shown == 0) tb_log::checks++;
    tb_log::check(rd_jumps == 0, $sformatf(
                  "%s: %0d read code(s) moved by more than one step at once", what, rd_jumps));
    tb_log::check(wr_moves == 0, $sformatf(
                  "%s: %0d write code moves without write drift", what, wr_moves));
  endfunction

  // 1. TRAINED-CENTER ACCURACY
  // The eyes and jitter of the tracking target. Every trained center must lie
  // within the budget's trained-center term of the hidden center.
  task test_train_accuracy();
    eye_result_t expected;
    int rounds = build.per_bit_deskew ? 3 : 8;  // about 400 pins or 64 lanes
    int worst = 0;
    int worst_rank = 0;
    int worst_pin = 0;
    longint total = 0;
    int samples = 0;
    int outside = 0;
    string unit = "lane";
    void'($value$plusargs("ROUNDS=%d", rounds));
    if (build.per_bit_deskew) unit = "pin";
    setup_tracking_env();
    for (int round = 0; round < rounds; round++) begin
      default_eyes(3);
      build_tracking_table();
      train_read_eye(expected);
      if (!expected.passed) return;
      // a failed training left the old codes, and its error is already counted
      if (!env.vif.intr[INTR_SEQ_DONE]) begin
        tb_log::info($sformatf("training %0d did not pass, its codes are not measured", round));
        continue;
      end
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int p = 0; p < NUM_PINS; p++) begin
          int error;
          if (!build.per_bit_deskew && p % PINS_PER_LANE != 0) continue;
          error = abs_int(center_offset(r, p));
          total += error;
          samples++;
          if (error > worst) begin
            worst = error;
            worst_rank = r;
            worst_pin = p;
          end
          if (error > CENTER_BOUND) begin
            outside++;
            if (outside <= 10)
              tb_log::error($sformatf(
                            "training %0d: rank %0d %s %0d trained code %0d is %0.2f fine steps from the hidden center, bound %0.2f",
                            round,
                            r,
                            unit,
                            build.per_bit_deskew ? p : p / PINS_PER_LANE,
                            env.vif.rd_code[r][p],
                            real'(error) / DRIFT_FRAC,
                            real'(CENTER_BOUND) / DRIFT_FRAC
                            ));
            else tb_log::errors++;
          end
        end
      end
    end
    check_recommended_passes("the trained-center accuracy");
    $display(
        "TRAIN CENTER ERROR worst %0.2f mean %0.3f FINE STEPS (rank %0d %s %0d), %0d of %0d %ss outside %0.2f, %0d training(s)",
        real'(worst) / DRIFT_FRAC, real'(total) / DRIFT_FRAC / max_int(samples, 1), worst_rank,
        unit, build.per_bit_deskew ? worst_pin : worst_pin / PINS_PER_LANE, outside, samples, unit,
        real'(CENTER_BOUND) / DRIFT_FRAC, rounds);
  endtask

  // 2. NUDGE
  // One lane's skew moves 3 fine steps at once after training, which the
  // oscillators do not see. The periodic re-measure finds the moved window
  // and the lane's codes step to the nudge distance from its center.
  task test_track_nudge();
    eye_result_t expected;
    pin_codes_t start;
    int steps[MAX_RANKS][NUM_PINS];
    int lane = rand_range(0, NUM_LANES - 1);
    int shift = ($urandom_range(0, 1) == 0) ? -3 : 3;
    int first = lane * PINS_PER_LANE;
    int owed = abs_int(shift) - nudge_distance;
    setup_tracking_env();
    default_eyes(0);
    level_lane(0, lane);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    check_centered(0, first, first + PINS_PER_LANE - 1, "after training");
    program_tracking(1'b0, 1'b1, 1'b0);
    program_nudge(nudge_interval, nudge_distance);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);

    start = env.vif.rd_code;
    foreach (steps[r, p]) steps[r][p] = 0;
    for (int p = first; p < first + PINS_PER_LANE; p++) steps[0][p] = (shift > 0) ? owed : -owed;
    tb_log::info(
        $sformatf(
        "rank 0 lane %0d skew moves %0d fine steps, nudge distance %0d", lane, shift, nudge_distance
        ));
    start_watch();
    // the reference predicts a re-measure only on an eye that holds through it
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    env.phy.shift_lane(0, lane, shift);
    wait_remeasures(1, 2 * nudge_interval, "after the skew change");
    env.wait_cycles((owed + 1) * (upd_age + 400));
    wait_remeasures(1, 2 * nudge_interval, "after the nudge");
    env.wait_cycles(2 * (upd_age + 400));
    stop_watch();
    report_handshakes("nudge");
    check_moves(start, steps, "nudge of one lane");
    check_remeasured_lane(0, lane);
    report_nudge(owed != 0);
    check_debts_paid("nudge of one lane");
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed around the nudge");
  endtask

  // The last re-measure must have found the hidden eye, since it ran with
  // jitter 0 and the eye moved less than the scan reach
  task check_remeasured_lane(int r, int lane);
    logic [31:0] window;
    int p = lane * PINS_PER_LANE + rand_range(0, PINS_PER_LANE - 1);
    int left;
    int right;
    int code = env.vif.rd_code[r][p];
    env.ctrl.traffic_percent = 0;
    true_window(r, p, left, right);
    env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(p)});
    env.apb.read_ok(REG_RES_RD_WIN, window);
    tb_log::check(int'(window[6:0]) == code - left && int'(window[14:8]) == right - code, $sformatf(
                  "rank %0d pin %0d code %0d, re-measured margins %0d and %0d, the hidden eye leaves %0d and %0d",
                  r,
                  p,
                  code,
                  window[6:0],
                  window[14:8],
                  code - left,
                  right - code
                  ));
  endtask

  // 3. T2: ONE DEBT PER CODE
  // A channel's read delay moves 2 fine steps, so its DQO oscillator owes 2
  // steps up. PHY updates are held off until a re-measure has seen the
  // codes 2 low, which the owed steps already cover. The codes must end on
  // the center, and since each baseline moves one threshold per committed
  // step, later rounds owe nothing. OWED=n sets another delay change and
  // GUARD=n the guard band. Past 15 further owed steps the re-measure
  // leaves no debt, and the channel's eyes are widened so the codes stay
  // inside them.
  task test_track_one_debt();
    eye_result_t expected;
    pin_codes_t start;
    int steps[MAX_RANKS][NUM_PINS];
    int channel = rand_range(0, NUM_CHANNELS - 1);
    int first = 2 * channel * PINS_PER_LANE;
    int last = first + 2 * PINS_PER_LANE - 1;
    int owed = 2;
    void'($value$plusargs("OWED=%d", owed));
    void'($value$plusargs("GUARD=%d", guard));
    setup_tracking_env();
    default_eyes(0);
    if (owed > 15) for (int p = first; p <= last; p++) env.phy.half_width[0][p] = owed + 10;
    level_lane(0, 2 * channel);
    level_lane(0, 2 * channel + 1);
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    check_centered(0, first, last, "after training");
    program_tracking(1'b0, 1'b1, 1'b0);
    program_nudge(nudge_interval, nudge_distance);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);

    // a re-measure has just ended, so the next ones come after the round
    wait_remeasures(1, 2 * nudge_interval, "before the delay change");
    start = env.vif.rd_code;
    foreach (steps[r, p]) steps[r][p] = 0;
    for (int p = first; p <= last; p++) steps[0][p] = owed;
    start_watch();
    hold_phyupd();
    for (int p = first; p <= last; p++) env.drift.rd_offset[0][p] = owed * DRIFT_FRAC;
    env.drift.recompute();
    wait_osc_rounds(2);
    wait_phyupd_request("the owed oscillator steps");
    tb_log::check(env.vif.rd_code == start, "read codes moved while PHY updates were held off");
    wait_remeasures(1, 2 * nudge_interval, "with oscillator steps owed");
    tb_log::info($sformatf(
                 "rank 0 channel %0d: %0d oscillator steps owed through a re-measure", channel, owed
                 ));
    release_phyupd();
    env.wait_cycles((owed + 1) * (upd_age + 400));
    wait_osc_rounds(2);
    wait_remeasures(1, 2 * nudge_interval, "after the owed steps");
    env.wait_cycles(2 * (upd_age + 400));
    stop_watch();
    report_handshakes("one debt");
    check_moves(start, steps, "oscillator steps owed through a re-measure");
    check_centered(0, first, last, "after the owed steps");
    report_nudge(1'b0);
    check_debts_paid("oscillator steps owed through a re-measure");
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed around the owed steps");
  endtask

  // 4. T3: CANCEL WHILE THE SEQUENCER SLEEPS
  // The oscillator start sub-sequence carries a WAIT, which the sequencer
  // sleeps through. A low-power request and a switch each arrive once in
  // that WAIT and once in the round's run time. Each must cancel the round
  // without a frame of its read, leave the sequencer idle and the tracking
  // running.
  int sleep_wait = 400;

  // Replaces the oscillator start sub-sequence by one with a WAIT in it
  task add_sleeping_start();
    int start;
    start = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_OSC_RUN, 16), 2);
    void'(env.table_.wait_entry(sleep_wait));
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mpc_osc(), 2));
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    flows.osc_start = start;
    env.monitor.autonomous.delete();
    env.monitor.autonomous.push_back(flows.osc_start);
    env.monitor.autonomous.push_back(flows.osc_read);
    env.monitor.autonomous.push_back(flows.remeasure);
    env.monitor.autonomous.push_back(flows.train_start);
  endtask

  // Waits for the next oscillator start sub-sequence to begin, returns its cycle
  task wait_round_start(output longint begun);
    longint limit = env.cycle + 4 * osc_interval;
    int unsigned target = env.monitor.plans_started[flows.osc_start] + 1;
    while (env.cycle < limit && env.monitor.plans_started[flows.osc_start] < target)
      env.wait_cycles(1);
    begun = env.cycle;
    tb_log::check(env.monitor.plans_started[flows.osc_start] >= target,
                  "no oscillator round started");
  endtask

  // The sequencer has ended and stays idle with its clock closed
  task check_sequencer_idle(string when);
    longint limit = env.cycle + 5000;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    tb_log::check(!env.vif.trn_req && !env.vif.trn_gnt, $sformatf(
                  "%s: the sequencer still holds the bus after 5000 cycles", when));
    env.wait_cycles(4);
    for (int count = 0; count < 64 && !env.vif.trn_req; count++) begin
      if (env.vif.clk_en[0]) begin
        tb_log::error($sformatf("%s: thn_seq clock enable high while no sequence runs", when));
        return;
      end
      env.wait_cycles(1);
    end
    tb_log::checks++;
  endtask

  // A light low-power period that starts `delay` cycles after `begun`
  task low_power_in_round(longint begun, int delay, string when);
    int unsigned reads = env.monitor.plans_started[flows.osc_read];
    int unsigned starts;
    int frames = 0;
    int enable_high = 0;
    longint limit;
    while (env.cycle < begun + delay) env.wait_cycles(1);
    env.ctrl.lp_hold_manual = 1'b1;
    env.ctrl.force_wakeup = rand_range(0, 7);
    env.ctrl.force_lp = 1'b1;
    while (!env.vif.lp_req) env.wait_cycles(1);
    tb_log::info($sformatf(
                 "%s: low-power request in cycle %0d, %0d cycles into the round",
                 when,
                 env.cycle,
                 env.cycle - begun
                 ));
    limit = env.cycle + sleep_wait + osc_run + 2000;
    while (env.cycle < limit && !env.vif.lp_ack) env.wait_cycles(1);
    tb_log::check(env.vif.lp_ack, $sformatf("%s: low-power request not acknowledged", when));
    starts = env.monitor.plans_started[flows.osc_start];
    env.wait_cycles(2);
    repeat (rand_range(
        300, 1500
    )) begin
      if (env.vif.trn_valid != '0 || env.vif.trn_req) frames++;
      if (env.vif.clk_en[0]) enable_high++;
      env.wait_cycles(1);
    end
    tb_log::check(frames == 0, $sformatf(
                  "%s: %0d cycle(s) with a frame or bus request in low power", when, frames));
    tb_log::check(enable_high == 0, $sformatf(
                  "%s: thn_seq clock enable high in %0d cycle(s) of low power", when, enable_high));
    env.vif.lp_req = 1'b0;
    env.ctrl.lp_hold_manual = 1'b0;
    tb_log::check(env.monitor.plans_started[flows.osc_read] == reads, $sformatf(
                  "%s: the cancelled round read its counts", when));
    check_next_round(starts, reads, when);
  endtask

  // After a cancel the next read comes only after a new start
  task check_next_round(int unsigned starts, int unsigned reads, string when);
    longint limit = env.cycle + 4 * osc_interval;
    while (env.cycle < limit && env.monitor.plans_started[flows.osc_read] == reads)
      env.wait_cycles(1);
    tb_log::check(env.monitor.plans_started[flows.osc_read] > reads, $sformatf(
                  "%s: no oscillator round read its counts afterwards", when));
    tb_log::check(env.monitor.plans_started[flows.osc_start] > starts, $sformatf(
                  "%s: the read sub-sequence of the cancelled round ran later", when));
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
  endtask

  // A switch that arrives `delay` cycles after `begun`
  task switch_in_round(longint begun, int delay, bit in_wait, string when);
    int unsigned reads = env.monitor.plans_started[flows.osc_read];
    int unsigned starts = env.monitor.plans_started[flows.osc_start];
    int unsigned frames = env.sb.frames_seen;
    int target = (env.ctrl.live_fsp + 1) % NUM_FSP;
    longint limit;
    logic [31:0] value;
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    while (env.cycle < begun + delay) env.wait_cycles(1);
    if (in_wait) begin
      tb_log::check(env.vif.trn_req && env.vif.trn_gnt, $sformatf(
                    "%s: the start sub-sequence does not hold the bus in its WAIT", when));
      // the aborted sub-sequence leaves frames of its plan unsent
      env.sb.relax_plan();
    end
    frames = env.sb.frames_seen;
    env.ctrl.force_fsp = target;
    env.ctrl.force_ctrlupd = 1'b1;
    while (!env.vif.ctrlupd_req) env.wait_cycles(1);
    tb_log::info($sformatf(
                 "%s: switch to set point %0d in cycle %0d, %0d cycles into the round",
                 when,
                 target,
                 env.cycle,
                 env.cycle - begun
                 ));
    limit = env.cycle + 5000;
    while (env.cycle < limit && !(env.ctrl.live_fsp == target && !env.vif.ctrlupd_req))
      env.wait_cycles(1);
    tb_log::check(env.ctrl.live_fsp == target && !env.vif.ctrlupd_req, $sformatf(
                  "%s: switch to set point %0d not completed within 5000 cycles", when, target));
    tb_log::check(env.sb.frames_seen == frames, $sformatf(
                  "%s: %0d frame(s) after the switch request", when, env.sb.frames_seen - frames));
    if (in_wait) begin
      env.apb.read_ok(REG_ERR_INFO, value);
      tb_log::check(env.vif.intr[INTR_SEQ_ERROR] && value[3:0] == CAUSE_ABORT_FSP, $sformatf(
                    "%s: SEQ_ERROR %0b ERR_INFO 0x%08h after a switch aborted the sub-sequence",
                    when,
                    env.vif.intr[INTR_SEQ_ERROR],
                    value
                    ));
      env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    end
    check_sequencer_idle(when);
    tb_log::check(env.monitor.plans_started[flows.osc_read] == reads, $sformatf(
                  "%s: the cancelled round read its counts", when));
    check_next_round(starts, reads, when);
  endtask

  task test_track_sleep_cancel();
    eye_result_t expected;
    longint begun;
    setup_tracking_env();
    default_eyes(0);
    build_tracking_table();
    add_sleeping_start();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(1'b0, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 0;
    wait_osc_rounds(1);

    // low power in the WAIT of the start sub-sequence, then in the run time
    wait_round_start(begun);
    low_power_in_round(begun, rand_range(50, sleep_wait - 100), "low power in the WAIT");
    check_sequencer_idle("after low power in the WAIT");
    wait_round_start(begun);
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    low_power_in_round(env.cycle, rand_range(20, osc_run - 100), "low power in the run time");
    check_sequencer_idle("after low power in the run time");

    // switches in the WAIT and in the run time
    wait_round_start(begun);
    switch_in_round(begun, rand_range(50, sleep_wait - 100), 1'b1, "switch in the WAIT");
    wait_round_start(begun);
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    switch_in_round(env.cycle, rand_range(20, osc_run - 100), 1'b0, "switch in the run time");
    report_handshakes("cancel while the sequencer sleeps");
    tb_log::check(!env.vif.intr[INTR_SEQ_ERROR], "a step error after the cancels");
  endtask

  // 5. T4: NUDGE DEBT CLEARED BY A SWITCH AND A RETRAIN
  // Set points 0 and 1 are trained on the same eyes, then one lane of set
  // point 0 moves 3 fine steps. PHY updates are held off until a re-measure
  // has made the lane owe nudge steps. After a switch to set point 1 its
  // codes must land bit-exact and stay put. Back on set point 0 the same
  // debt is made again, and a retrain's commit must clear it.
  task test_track_nudge_clear();
    eye_result_t expected;
    code_set_t set_zero;
    code_set_t set_one;
    pin_codes_t start;
    int steps[MAX_RANKS][NUM_PINS];
    int lane = rand_range(0, NUM_LANES - 1);
    int shift = ($urandom_range(0, 1) == 0) ? -3 : 3;
    bit done;
    bit failed;
    setup_tracking_env();
    default_eyes(0);
    level_lane(0, lane);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    env.eyes.save(0, env.ctrl.trained);
    set_zero = snapshot();
    switch_to(1);
    train_read_eye(expected);
    env.eyes.save(1, env.ctrl.trained);
    set_one = snapshot();
    switch_to(0);
    void'(compare_codes(set_zero, "after the switch back to set point 0"));

    program_tracking(1'b0, 1'b1, 1'b0);
    program_nudge(nudge_interval, nudge_distance);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    foreach (steps[r, p]) steps[r][p] = 0;

    // debt on set point 0, then a switch
    hold_phyupd();
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    env.phy.shift_lane(0, lane, shift);
    env.eyes.save(0, env.ctrl.trained);
    tb_log::info($sformatf("rank 0 lane %0d of set point 0 moves %0d fine steps", lane, shift));
    wait_remeasures(1, 2 * nudge_interval, "after the skew change");
    wait_phyupd_request("the nudge debt of the re-measure");
    switch_to(1);
    void'(compare_codes(set_one, "set point 1 after a switch with nudge steps owed"));
    start = env.vif.rd_code;
    start_watch();
    release_phyupd();
    wait_remeasures(2, 3 * nudge_interval, "on set point 1");
    env.wait_cycles(2 * (upd_age + 400));
    stop_watch();
    check_moves(start, steps, "set point 1 after the switch");
    void'(compare_codes(set_one, "set point 1 after two re-measures"));

    // debt on set point 0 again, then a retrain
    hold_phyupd();
    switch_to(0);
    void'(compare_codes(set_zero, "set point 0 after the switch back"));
    wait_remeasures(1, 2 * nudge_interval, "back on set point 0");
    wait_phyupd_request("the nudge debt of the re-measure");
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    start_retrain();
    env.wait_sequence_end(done, failed);
    check_retrain_outcome(expected, done, failed);
    if (!expected.passed) return;
    env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
    env.adopt_codes(expected, all_lanes);
    check_ports_committed("after the retrain");
    start = env.vif.rd_code;
    start_watch();
    release_phyupd();
    wait_remeasures(2, 3 * nudge_interval, "after the retrain");
    env.wait_cycles(2 * (upd_age + 400));
    stop_watch();
    check_moves(start, steps, "set point 0 after the retrain");
    check_ports_committed("two re-measures after the retrain");
    report_handshakes("nudge debt across a switch and a retrain");
    report_nudge(1'b0);
    check_debts_paid("set point 0 after the retrain");
  endtask

  // 6. T6: A READ CODE HELD AT ITS GUARD BAND
  // One pin of a channel, its whole lane without per-bit deskew, has an eye
  // so narrow that both its margins lie inside the guard band. The
  // channel's read delay moves one fine step later, three times, so the DQO
  // oscillator owes a step up each time. The other codes of the channel
  // must follow all three, and the stuck code drops its part of each. Once
  // the eye is 2 steps away a re-measure gives it a debt of 1 with no room
  // above, so the code is held: one retrain event, and HOLD_INFO names it.
  // From then on only the periodic timer and the hand-over of the third
  // step (dropped twice) ask for a re-measure, and those re-measures find
  // the code held already and raise no second event.
  localparam logic [11:0] HOLD_INFO_ADDRESS = 12'h128;

  task test_track_guard_stuck();
    eye_result_t expected;
    pin_codes_t start;
    int steps[MAX_RANKS][NUM_PINS];
    int channel = rand_range(0, NUM_CHANNELS - 1);
    int lane = 2 * channel + rand_range(0, 1);
    int first = 2 * channel * PINS_PER_LANE;
    int last = first + 2 * PINS_PER_LANE - 1;
    int stuck_first = lane * PINS_PER_LANE;
    int stuck_last = stuck_first + PINS_PER_LANE - 1;
    int stuck_margin = 0;
    int free_margin = 1023;
    longint limit;
    logic [31:0] hold_info;
    logic [31:0] expected_info;
    if (build.per_bit_deskew) begin
      stuck_first += rand_range(0, PINS_PER_LANE - 1);
      stuck_last = stuck_first;
    end
    setup_tracking_env();
    default_eyes(0);
    for (int l = 2 * channel; l <= 2 * channel + 1; l++) begin
      env.phy.center[0][l*PINS_PER_LANE] = 50 + rand_range(-4, 4);
      level_lane(0, l);
    end
    for (int p = first; p <= last; p++)
      env.phy.half_width[0][p] = (p >= stuck_first && p <= stuck_last) ? 12 : 28;
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    check_centered(0, first, last, "after training");

    // guard band 3 above the stuck margins, so the eye can move 3 steps
    for (int p = first; p <= last; p++) begin
      int inner = min_int(env.ref_.win_left[0][p], env.ref_.win_right[0][p]);
      int outer = max_int(env.ref_.win_left[0][p], env.ref_.win_right[0][p]);
      if (p >= stuck_first && p <= stuck_last) stuck_margin = max_int(stuck_margin, outer);
      else free_margin = min_int(free_margin, inner);
    end
    guard = stuck_margin + 3;
    if (free_margin <= guard + 4) begin
      tb_log::error($sformatf(
                    "trained margins %0d of the free codes leave no room above a guard band of %0d",
                    free_margin, guard));
      return;
    end
    // A dropped step asks for a re-measure at once. A fast grant would show
    // its trial codes within the cycles of the window, where the scoreboard
    // cannot tell them from the window's steps.
    env.ctrl.grant_delay_min = 8;
    program_tracking(1'b0, 1'b1, 1'b0);
    program_nudge(nudge_interval, 1);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    tb_log::info($sformatf(
                 "rank 0 channel %0d: pins %0d to %0d inside a guard band of %0d, the others have %0d",
                 channel, stuck_first, stuck_last, guard, free_margin));

    start = env.vif.rd_code;
    foreach (steps[r, p]) steps[r][p] = 0;
    for (int p = first; p <= last; p++) if (p < stuck_first || p > stuck_last) steps[0][p] = 3;
    start_watch();
    for (int shift = 1; shift <= 3; shift++) begin
      int unsigned handed = env.ref_.osc_steps_handed;
      for (int p = first; p <= last; p++) env.drift.rd_offset[0][p] = shift * DRIFT_FRAC;
      env.drift.recompute();
      wait_osc_rounds(2);
      wait_step_handed(2 * channel + 1, handed + stuck_last - stuck_first + 1,
                       $sformatf("delay step %0d", shift));
      if (shift != 2) continue;

      // the hold, at the latest after a nudge step dropped at the band
      limit = env.cycle + 3 * nudge_interval;
      while (env.cycle < limit && env.ref_.hold_events == 0) env.wait_cycles(16);
      while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
      env.wait_cycles(40);
      tb_log::check(env.ref_.hold_exact && env.ref_.hold_events == 1 && env.ref_.hold_rank == 0
                    && env.ref_.hold_lane == lane, $sformatf(
                    "the reference holds rank %0d lane %0d with %0d event(s) (exact %0b), expected rank 0 lane %0d once",
                    env.ref_.hold_rank, env.ref_.hold_lane, env.ref_.hold_events,
                    env.ref_.hold_exact, lane));
      tb_log::check(retrain_rises == 1 && retrain_rise >= env.ref_.hold_began
                    && retrain_rise <= env.ref_.hold_cycle + 32, $sformatf(
                    "RETRAIN rose %0d time(s), first in cycle %0d, the holding re-measure ran from cycle %0d to %0d",
                    retrain_rises, retrain_rise, env.ref_.hold_began, env.ref_.hold_cycle));
      expected_info = {8'b0, 8'd1, 7'b0, 1'b0, 5'b0, 3'(lane)};
      env.apb.read_ok(HOLD_INFO_ADDRESS, hold_info);
      tb_log::check(hold_info == expected_info, $sformatf(
                    "HOLD_INFO 0x%08h after the hold, expected 0x%08h", hold_info, expected_info));
      env.apb.write_ok(REG_INTR_STATE, 32'(1 << INTR_RETRAIN));
    end

    // periodic re-measures with the code held and its third step dropped
    wait_remeasures(2, 3 * nudge_interval, "with the code held");
    env.wait_cycles(2 * (upd_age + 400));
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    env.wait_cycles(4);
    stop_watch();
    report_handshakes("read code held at its guard band");
    check_moves(start, steps, "channel with a code held at its guard band");
    report_nudge(1'b0);
    check_remeasure_gaps(env.ref_.hold_began, nudge_interval);
    for (int p = stuck_first; p <= stuck_last; p++)
      tb_log::check(env.ref_.nudge_held[0][p], $sformatf(
                    "the reference no longer holds rank 0 pin %0d after the third step", p));
    tb_log::check(env.ref_.hold_events == 1 && retrain_rises == 1, $sformatf(
                  "%0d hold event(s) predicted and RETRAIN rose %0d time(s) in all, expected one each",
                  env.ref_.hold_events, retrain_rises));
    env.apb.read_ok(HOLD_INFO_ADDRESS, hold_info);
    tb_log::check(hold_info == expected_info, $sformatf(
                  "HOLD_INFO 0x%08h at the end, expected 0x%08h", hold_info, expected_info));
    tb_log::check(!env.vif.intr[INTR_SEQ_ERROR], "a step error while the code was held");
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed around the held code");
  endtask

  // From the given cycle on, a re-measure starts one periodic interval or
  // more after the one before it, or once after each window that handed a
  // DQO step of a held code to the nudge
  function void check_remeasure_gaps(longint from, int interval);
    longint handovers[$] = env.ref_.held_handovers;
    longint last = -1;
    int counted = 0;
    int explained = 0;
    foreach (remeasure_starts[i]) begin
      longint begun = remeasure_starts[i];
      bit handed = 1'b0;
      if (begun < from) continue;
      counted++;
      foreach (handovers[j]) if (handovers[j] > last && handovers[j] < begun) handed = 1'b1;
      while (handovers.size() != 0 && handovers[0] < begun) void'(handovers.pop_front());
      if (last >= 0 && begun - last < interval) begin
        if (handed) explained++;
        else
          tb_log::error($sformatf(
                        "re-measures started in cycles %0d and %0d with a code held, the periodic interval is %0d and no held code was handed to the nudge between them",
                        last, begun, interval));
      end
      last = begun;
    end
    tb_log::info($sformatf(
                 "%0d re-measure(s) from the hold on, %0d of them after a hand-over of the held code",
                 counted, explained));
    tb_log::check(counted >= 3, $sformatf(
                  "%0d re-measure(s) seen from the hold on, expected the holding one and two more",
                  counted));
  endfunction

  // Waits until the reference has handed the given number of DQO codes to
  // the nudge in all and the oscillator's step is done
  task wait_step_handed(int l, int unsigned handed, string what);
    longint limit = env.cycle + 400_000;
    while (env.cycle < limit && env.ref_.osc_known[0][l]
           && (env.ref_.osc_steps_handed < handed || env.ref_.osc_flight[0][l] != 0))
      env.wait_cycles(16);
    tb_log::check(env.ref_.osc_known[0][l], $sformatf(
                  "%s: the reference lost the DQO oscillator of lane %0d", what, l));
    tb_log::check(env.ref_.osc_steps_handed == handed && env.ref_.osc_flight[0][l] == 0,
                  $sformatf(
                  "%s: %0d DQO codes handed to the nudge in all, expected %0d, step in flight %0d",
                  what, env.ref_.osc_steps_handed, handed, env.ref_.osc_flight[0][l]));
  endtask

  // START of the training flow once no sub-sequence runs. START is ignored
  // while one runs, so it is written again until the flow has begun.
  task start_retrain();
    int unsigned started = env.monitor.plans_started.exists(
        flows.train_start
    ) ? env.monitor.plans_started[flows.train_start] : 0;
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(flows.train_start)});
    for (int attempt = 0; attempt < 20; attempt++) begin
      while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
      env.apb.write_ok(REG_INTR_STATE, 32'h1F);
      env.apb.write_ok(REG_CTRL, 32'h1);
      for (int count = 0; count < 400; count++) begin
        if (env.monitor.plans_started.exists(
                flows.train_start
            ) && env.monitor.plans_started[flows.train_start] > started)
          return;
        env.wait_cycles(1);
      end
    end
    tb_log::error("the retrain never started");
  endtask

  // 6. T5: MRR ANSWERS EARLY AND LATE
  // The DRAM answers every MRR some cycles before or after the lane's read
  // latency. Every value must be captured, with no time-out, by firmware
  // reads and by the oscillator rounds.
  task test_mrr_answer_skew();
    eye_result_t expected;
    pin_codes_t start;
    int steps[MAX_RANKS][NUM_PINS];
    int skew_low[2] = '{-8, -10};
    int skew_high[2] = '{8, 40};
    logic [31:0] value;
    setup_tracking_env();
    default_eyes(0);
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;

    for (int phase = 0; phase < 2; phase++) begin
      env.phy.mrr_skew_low  = skew_low[phase];
      env.phy.mrr_skew_high = skew_high[phase];
      repeat (4) firmware_mrr();
    end

    program_tracking(1'b0, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    start = env.vif.rd_code;
    start_watch();
    for (int phase = 0; phase < 2; phase++) begin
      env.phy.mrr_skew_low  = skew_low[phase];
      env.phy.mrr_skew_high = skew_high[phase];
      for (int step = 1; step <= 2; step++) begin
        int moved = 2 * phase + step;
        foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] = moved * DRIFT_FRAC;
        env.drift.recompute();
        // the second round after the change reads counts that show it
        wait_osc_rounds(2);
        env.wait_cycles(upd_age + 400);
        foreach (steps[r, p]) steps[r][p] = moved;
        check_moves(start, steps, $sformatf(
                    "oscillator rounds with MRR skew %0d to %0d", skew_low[phase], skew_high[phase]
                    ));
      end
    end
    stop_watch();
    report_handshakes("MRR answer skew");
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(!value[INTR_SEQ_ERROR] && !value[INTR_RETRAIN], $sformatf(
                  "INTR_STATE 0x%02h after oscillator rounds with skewed MRR answers", value[4:0]));
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == CAUSE_NONE, $sformatf(
                  "ERR_INFO 0x%08h after oscillator rounds with skewed MRR answers", value));
  endtask

  // MRRs of the read-only registers of every channel and rank, in random
  // order, with random contents. MRR_DATA must hold the last value.
  task firmware_mrr();
    int addresses[5] = '{
        LP5X_MR_VENDOR,
        LP5X_MR_OSC_DQI_LO,
        LP5X_MR_OSC_DQI_HI,
        LP5X_MR_OSC_DQO_LO,
        LP5X_MR_OSC_DQO_HI
    };
    int last_rank = build.num_ranks - 1;
    int last_address;
    int last_channel;
    int start;
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    bit done;
    bit failed;
    logic [31:0] value;
    for (int r = 0; r < MAX_RANKS; r++)
      for (int c = 0; c < NUM_CHANNELS; c++)
        foreach (addresses[a]) env.dram[r].mode_reg[c][addresses[a]] = 8'($urandom);
    env.table_.next_index = 100;
    start = env.table_.next_index;
    for (int count = 0; count < 8; count++) begin
      last_channel = rand_range(0, NUM_CHANNELS - 1);
      last_address = addresses[rand_range(0, 4)];
      void'(env.table_.mode_read(
          all_ranks, 1 << (2 * last_channel + rand_range(0, 1)), last_address, rand_range(1, 4)
      ));
    end
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    env.plan_sequence(start, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.start_sequence(start);
    env.wait_sequence_end(done, failed);
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(done && !failed, $sformatf(
                  "MRR sequence with answers skewed %0d to %0d cycles ended with done %0b error %0b ERR_INFO 0x%08h",
                  env.phy.mrr_skew_low,
                  env.phy.mrr_skew_high,
                  done,
                  failed,
                  value
                  ));
    env.apb.read_expect(REG_MRR_DATA, {
                        23'b0, 1'b1, env.dram[last_rank].mode_reg[last_channel][last_address]},
                        "MRR_DATA after MRRs with skewed answers", 32'h1FF);
  endtask
endclass
