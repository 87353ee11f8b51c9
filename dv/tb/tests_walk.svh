// NUDGE DEBT WALK TESTS

class walk_tests extends review_tests;
  localparam int WALK_INTERVAL = 20_000;
  localparam int SWEEP_LAST = 30;

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"walk_two_ranks", "walk_switch", "walk_late_window"};
  endfunction

  static task run(tb_env env, string name);
    walk_tests tests = new(env);
    case (name)
      "walk_two_ranks": tests.test_walk_two_ranks();
      "walk_switch": tests.test_walk_switch();
      "walk_late_window": tests.test_walk_late_window();
      default: tb_log::error($sformatf("unknown walk test %s", name));
    endcase
  endtask

  // HELPERS
  function int unsigned started(int entry);
    return env.monitor.plans_started.exists(entry) ? env.monitor.plans_started[entry] : 0;
  endfunction

  function logic [31:0] hold_info_of(int events, int r, int lane);
    return {8'b0, 8'(events), 7'b0, 1'(r), 5'b0, 3'(lane)};
  endfunction

  // Waits for the next re-measure to begin, returns 0 on a time-out
  task wait_remeasure_start(longint timeout, string what, output bit begun);
    longint limit = env.cycle + timeout;
    int unsigned target = started(flows.remeasure) + 1;
    while (env.cycle < limit && started(flows.remeasure) < target) env.wait_cycles(1);
    begun = started(flows.remeasure) >= target;
    tb_log::check(begun, $sformatf("%s: no re-measure began within %0d cycles", what, timeout));
  endtask

  // Waits for the fall of o_trn_req, returns its cycle and the RETRAIN level in it
  task wait_release(longint timeout, string what, output longint released, output bit retrain);
    longint limit = env.cycle + timeout;
    while (env.cycle < limit && !env.vif.trn_req) env.wait_cycles(1);
    while (env.cycle < limit && env.vif.trn_req) env.wait_cycles(1);
    released = env.cycle;
    retrain = env.vif.intr[INTR_RETRAIN];
    tb_log::check(!env.vif.trn_req, $sformatf("%s: the bus was not released", what));
  endtask

  // A re-measure sub-sequence that ends two cycles after its MRW that
  // leaves read training, so its END would follow the last commit closely
  // if it did not wait for the walk
  task short_remeasure();
    flows.remeasure = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_TRAINING, 1), 4);
    void'(env.table_.wait_entry(16));
    flows.remeasure_eye = env.table_.read_eye(all_ranks, all_lanes, 0, 3, 0);
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_TRAINING, 0), 2));
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    env.ref_.remeasure_flow = flows.remeasure;
    env.monitor.autonomous.delete();
    env.monitor.autonomous.push_back(flows.osc_start);
    env.monitor.autonomous.push_back(flows.osc_read);
    env.monitor.autonomous.push_back(flows.remeasure);
    env.monitor.autonomous.push_back(flows.train_start);
  endtask

  // Code of every pin of a lane on a narrow eye of its own, leveled
  function void narrow_lane(int r, int lane, int half_width);
    for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++)
    env.phy.half_width[r][p] = half_width;
    level_lane(r, lane);
  endfunction

  // 1. TWO RANKS IN ONE BORROW
  // One pin of each rank has an eye so narrow that both of its re-measured
  // distances lie within the guard band, and in-band tracking is enabled,
  // so the distances alone decide the holds. One periodic re-measure walks
  // rank 0 and then rank 1, each walk holding its pin. There must be two
  // hold events, HOLD_INFO naming rank 1 and its lane, and RETRAIN set
  // when o_trn_req falls, which must leave the walk of rank 1 time to end.
  // The retrain that the events ask for must start exactly once.
  task test_walk_two_ranks();
    eye_result_t expected;
    int lane[MAX_RANKS];
    int pin[MAX_RANKS];
    int stuck_margin = 0;
    int free_margin = 1023;
    int unsigned retrains;
    int unsigned ends_checked;
    longint released;
    longint limit;
    bit retrain;
    bit begun;
    bit done;
    bit failed;
    logic [31:0] value;
    if (build.num_ranks < 2 || !build.inband_tracking) begin
      tb_log::error("the two-rank walk test needs two ranks and in-band tracking");
      return;
    end
    setup_tracking_env();
    default_eyes(0);
    for (int r = 0; r < MAX_RANKS; r++) begin
      lane[r] = rand_range(0, NUM_LANES - 1);
      pin[r]  = lane[r] * PINS_PER_LANE + rand_range(0, PINS_PER_LANE - 1);
      env.phy.half_width[r][pin[r]] = 10;
    end
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    short_remeasure();
    train_read_eye(expected);
    if (!expected.passed) return;

    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int outer = max_int(env.ref_.win_left[r][p], env.ref_.win_right[r][p]);
        if (p == pin[r]) stuck_margin = max_int(stuck_margin, outer);
        else free_margin = min_int(free_margin, outer);
      end
    end
    guard = stuck_margin + 1;
    tb_log::info($sformatf("held pins %0d (rank 0) and %0d (rank 1), guard band %0d, other codes %0d",
                           pin[0], pin[1], guard, free_margin));
    if (free_margin <= guard + 1) begin
      tb_log::error($sformatf("another code has both distances within %0d, near the guard band %0d",
                              free_margin, guard));
      return;
    end

    env.ctrl.grant_delay_min = 8;
    env.ctrl.traffic_percent = 0;
    program_tracking(1'b1, 1'b1, 1'b1);
    program_nudge(WALK_INTERVAL, 1);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    retrains = started(flows.train_start);
    ends_checked = env.ref_.walk_ends_checked;

    // the re-measure of both ranks
    wait_remeasure_start(3 * WALK_INTERVAL, "two ranks", begun);
    if (!begun) return;
    tb_log::check(!env.vif.intr[INTR_RETRAIN], "RETRAIN set before the re-measure");
    wait_release(50_000, "two ranks", released, retrain);
    program_nudge(0, 1);
    tb_log::check(retrain, $sformatf(
                  "RETRAIN still low when o_trn_req fell in cycle %0d after the two walks", released));
    tb_log::check(env.ref_.walk_ends_checked == ends_checked + 1, $sformatf(
                  "the reference checked %0d walk ends at the release, expected 1",
                  env.ref_.walk_ends_checked - ends_checked));
    tb_log::check(env.ref_.hold_exact && env.ref_.hold_events == 2 && env.ref_.hold_rank == 1
                  && env.ref_.hold_lane == lane[1], $sformatf(
                  "the reference holds %0d event(s), last rank %0d lane %0d (exact %0b), expected 2, rank 1, lane %0d",
                  env.ref_.hold_events, env.ref_.hold_rank, env.ref_.hold_lane,
                  env.ref_.hold_exact, lane[1]));
    env.apb.read_expect(REG_HOLD_INFO, hold_info_of(2, 1, lane[1]), "HOLD_INFO at the release");

    // exactly one retrain
    limit = env.cycle + 5000;
    while (env.cycle < limit && !env.vif.trn_req) env.wait_cycles(1);
    tb_log::check(env.vif.trn_req, "the hold events started no retrain");
    if (!env.vif.trn_req) return;
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    env.wait_sequence_end(done, failed);
    tb_log::check(started(flows.train_start) == retrains + 1, $sformatf(
                  "%0d retrain(s) started for the two walks, expected 1",
                  started(flows.train_start) - retrains));
    check_retrain_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
      env.adopt_codes(expected, all_lanes);
    end
    limit = env.cycle + 8000;
    while (env.cycle < limit && started(flows.train_start) == retrains + 1) env.wait_cycles(1);
    tb_log::check(started(flows.train_start) == retrains + 1, $sformatf(
                  "a second retrain started in cycle %0d after the one of the two walks",
                  env.cycle));
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    env.apb.read_ok(REG_HOLD_INFO, value);
    tb_log::check(value == hold_info_of(2, 1, lane[1]), $sformatf(
                  "HOLD_INFO 0x%08h after the retrain, expected 0x%08h", value,
                  hold_info_of(2, 1, lane[1])));
  endtask

  // 2. SWITCH DURING A WALK
  // Set points 0 and 1 are trained on the same eyes. On set point 0 one
  // lane then moves 3 fine steps, which a re-measure turns into a debt of
  // 2, and a narrow lane moves 2, which leaves both of its distances within
  // the guard band and holds it. A switch to set point 1 is requested once
  // the re-measure has committed its last rank, while its walk runs. The
  // switch must be acknowledged only after the bus is released, and the
  // codes of set point 1 must land on their stored values and stay there.
  // RETRAIN and HOLD_INFO keep what the old walk left, and no retrain
  // starts on set point 1.
  task test_walk_switch();
    eye_result_t expected;
    code_set_t set_zero;
    code_set_t set_one;
    pin_codes_t start;
    int steps[MAX_RANKS][NUM_PINS];
    int shifted = rand_range(0, NUM_LANES - 1);
    int narrow = (shifted + rand_range(1, NUM_LANES - 1)) % NUM_LANES;
    int last_rank = build.num_ranks - 1;
    int unsigned retrains;
    int unsigned debts;
    int unsigned events;
    longint requested;
    longint released;
    longint limit;
    bit retrain;
    bit begun;
    logic [31:0] info;
    logic [31:0] value;
    setup_tracking_env();
    default_eyes(0);
    // level lanes, so no lane window but the narrow one comes near the band
    for (int r = 0; r < build.num_ranks; r++)
    for (int l = 0; l < NUM_LANES; l++) level_lane(r, l);
    narrow_lane(0, narrow, 12);
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    short_remeasure();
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

    // guard band at the narrow lane's outer distance after its move
    guard = 14;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    program_tracking(1'b0, 1'b1, 1'b1);
    program_nudge(nudge_interval, nudge_distance);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    env.phy.shift_lane(0, shifted, 3);
    env.phy.shift_lane(0, narrow, 2);
    env.eyes.save(0, env.ctrl.trained);
    tb_log::info($sformatf("set point 0: rank 0 lane %0d moves 3 fine steps, narrow lane %0d moves 2",
                           shifted, narrow));
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    retrains = started(flows.train_start);
    debts = env.ref_.nudge_debts_set;
    events = env.ref_.hold_events;

    // the switch, once the re-measure has sent the frame after its reads
    wait_remeasure_start(3 * nudge_interval, "switch", begun);
    if (!begun) return;
    limit = env.cycle + 50_000;
    while (env.cycle < limit && env.ref_.remeasure_next_frame[last_rank] < 0 && env.vif.trn_req)
      env.wait_cycles(1);
    tb_log::check(env.ref_.remeasure_next_frame[last_rank] >= 0 && env.vif.trn_req,
                  "the re-measure sent no frame after the reads of its last rank");
    env.ctrl.traffic_percent = 0;
    env.ctrl.force_fsp = 1;
    env.ctrl.force_ctrlupd = 1'b1;
    while (env.cycle < limit && !env.vif.ctrlupd_req) env.wait_cycles(1);
    requested = env.cycle;
    tb_log::info($sformatf("switch requested in cycle %0d, %0d cycles after the frame that followed the reads",
                           requested, requested - env.ref_.remeasure_next_frame[last_rank]));
    wait_release(50_000, "switch", released, retrain);
    while (env.cycle < limit && !(env.ctrl.live_fsp == 1 && !env.vif.ctrlupd_req)) env.wait_cycles(1);
    tb_log::check(env.ctrl.live_fsp == 1 && !env.vif.ctrlupd_req, "switch to set point 1 not completed");
    tb_log::check(env.sb.ctrlupd_ack_cycle > released, $sformatf(
                  "switch acknowledged in cycle %0d, before the release in cycle %0d",
                  env.sb.ctrlupd_ack_cycle, released));
    env.wait_cycles(4);

    // what the old walk left
    tb_log::check(env.ref_.nudge_debts_set > debts && env.ref_.hold_events == events + 1
                  && env.ref_.hold_exact && env.ref_.hold_rank == 0 && env.ref_.hold_lane == narrow,
                  $sformatf(
                  "the reference expects %0d debt(s) and %0d hold event(s), last rank %0d lane %0d (exact %0b), from the old walk",
                  env.ref_.nudge_debts_set - debts, env.ref_.hold_events - events,
                  env.ref_.hold_rank, env.ref_.hold_lane, env.ref_.hold_exact));
    tb_log::check(retrain, $sformatf("RETRAIN low when o_trn_req fell in cycle %0d after the held walk",
                                     released));
    info = hold_info_of(env.ref_.hold_events, env.ref_.hold_rank, env.ref_.hold_lane);
    env.apb.read_expect(REG_HOLD_INFO, info, "HOLD_INFO after the switch");
    void'(compare_codes(set_one, "set point 1 after a switch during the walk"));

    // nothing from the old walk on set point 1
    program_nudge(0, nudge_distance);
    env.apb.write_ok(REG_INTR_STATE, 32'(1 << INTR_RETRAIN));
    start = env.vif.rd_code;
    foreach (steps[r, p]) steps[r][p] = 0;
    start_watch();
    env.ctrl.traffic_percent = 30;
    env.wait_cycles(4 * (upd_age + 400));
    stop_watch();
    check_moves(start, steps, "set point 1 after the switch");
    void'(compare_codes(set_one, "set point 1 at the end"));
    tb_log::check(retrain_rises == 0, $sformatf("RETRAIN rose %0d time(s) on set point 1", retrain_rises));
    tb_log::check(started(flows.train_start) == retrains, $sformatf(
                  "%0d retrain(s) started after the switch", started(flows.train_start) - retrains));
    env.ctrl.traffic_percent = 0;
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    env.apb.read_ok(REG_HOLD_INFO, value);
    tb_log::check(value == info, $sformatf("HOLD_INFO 0x%08h on set point 1, 0x%08h after the switch",
                                           value, info));
  endtask

  // 3. LATE WINDOW
  // One channel's read delay moves one fine step before each periodic
  // re-measure, so its DQO oscillator has a step pending, and one lane of
  // the channel also moves 3 fine steps, which only the re-measure sees.
  // PHY updates are held until the re-measure has ended its scans and the
  // ports show the live codes again, and the grant is then forced a given
  // number of cycles later, 0 to 30 over the sweep. Some windows come before
  // the walk takes a lane and some after, which the reference resolves
  // from the last scan beat and the frame after the reads. Every step of
  // the channel is checked against the reference, which must have known
  // every debt, and each code must end within the nudge distance of its
  // center.
  task test_walk_late_window();
    eye_result_t expected;
    int channel = rand_range(0, NUM_CHANNELS - 1);
    int shifted = 2 * channel + rand_range(0, 1);
    int first = 2 * channel * PINS_PER_LANE;
    int last = first + 2 * PINS_PER_LANE - 1;
    int drift_sum = 0;
    int shift_sum = 0;
    int in_borrow = 0;
    int skipped = 0;
    int unsigned predicted;
    int unsigned open;
    longint limit;
    longint visible;
    longint grant;
    bit begun;
    setup_tracking_env();
    default_eyes(0);
    level_lane(0, 2 * channel);
    level_lane(0, 2 * channel + 1);
    if (build.num_ranks > 1) begin
      level_lane(1, 2 * channel);
      level_lane(1, 2 * channel + 1);
    end
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    osc_interval = 4096;
    upd_age = 64;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    program_tracking(1'b0, 1'b1, 1'b0);
    program_nudge(3000, nudge_distance);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    open = env.ref_.walk_codes_open;

    for (int delay = 0; delay <= SWEEP_LAST; delay++) begin
      int direction = (drift_sum > 0) ? -1 : 1;
      int shift = (shift_sum > 0) ? -3 : 3;
      string what = $sformatf("grant %0d cycles after the scans", delay);

      // a step owed on the channel, then a re-measure with it pending
      env.ctrl.phyupd_hold = 1'b1;
      while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
      drift_sum += direction;
      shift_sum += shift;
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int p = first; p <= last; p++) env.drift.rd_offset[r][p] = drift_sum * DRIFT_FRAC;
        env.phy.shift_lane(r, shifted, shift);
      end
      env.drift.recompute();
      wait_osc_rounds(1);
      limit = env.cycle + 4 * osc_interval;
      while (env.cycle < limit && !env.vif.phyupd_req) env.wait_cycles(1);
      tb_log::check(env.vif.phyupd_req, $sformatf("%s: no PHY-update request", what));
      env.ctrl.traffic_percent = 0;
      wait_remeasure_start(4 * osc_interval, what, begun);
      if (!begun) return;
      if (!env.vif.phyupd_req) begin
        skipped++;
        tb_log::info($sformatf("%s: no PHY-update request up at the re-measure", what));
      end
      predicted = env.ref_.remeasures_predicted;

      // the forced grant
      limit = env.cycle + 50_000;
      while (env.cycle < limit && !env.ref_.window_visible() && env.vif.trn_req) env.wait_cycles(1);
      tb_log::check(env.ref_.window_visible(), $sformatf(
                    "%s: the scans never ended with the live codes at the ports", what));
      visible = env.cycle;
      env.wait_cycles(delay);
      env.ctrl.force_phyupd = 1'b1;
      while (env.cycle < limit && !env.vif.phyupd_ack) env.wait_cycles(1);
      grant = env.cycle;
      if (env.vif.trn_req) in_borrow++;
      tb_log::info($sformatf("%s: live codes shown from cycle %0d, grant in cycle %0d, last scan beat of rank %0d in cycle %0d, frame after the reads in cycle %0d, bus %s",
                             what, visible, grant, build.num_ranks - 1,
                             env.phy.sample_due[build.num_ranks-1],
                             env.ref_.remeasure_next_frame[build.num_ranks-1],
                             env.vif.trn_req ? "held" : "released"));
      while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
      env.wait_cycles(8);
      tb_log::check(env.ref_.remeasures_predicted == predicted + build.num_ranks, $sformatf(
                    "%s: the reference did not predict the re-measure", what));

      // the debts paid, each code within the nudge distance of its center
      env.ctrl.phyupd_hold = 1'b0;
      env.ctrl.traffic_percent = 30;
      limit = env.cycle + 30_000;
      while (env.cycle < limit && !channel_settled(channel)) env.wait_cycles(50);
      env.wait_cycles(200);
      check_debts_paid(what);
      check_channel_centered(first, last, what);
    end
    env.ctrl.traffic_percent = 0;
    tb_log::check(env.ref_.walk_codes_open == open, $sformatf(
                  "%0d code(s) with a debt the reference could not decide",
                  env.ref_.walk_codes_open - open));
    for (int r = 0; r < build.num_ranks; r++)
    tb_log::check(env.ref_.osc_known[r][2*channel+1], $sformatf(
                  "the reference lost the DQO oscillator of rank %0d channel %0d", r, channel));
    tb_log::check(in_borrow > 0 && skipped == 0, $sformatf(
                  "%0d window(s) inside the borrow, %0d re-measure(s) without a pending step",
                  in_borrow, skipped));
    report_nudge(1'b1);
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed around the late windows");
  endtask

  // The reference owes nothing more on the channel's read codes
  function bit channel_settled(int channel);
    for (int r = 0; r < build.num_ranks; r++) begin
      if (env.ref_.osc_flight[r][2*channel+1] != 0) return 1'b0;
      for (int p = 2 * channel * PINS_PER_LANE; p < (2 * channel + 2) * PINS_PER_LANE; p++)
      if (env.ref_.nudge_debt[r][p] != 0 || env.ref_.nudge_out[r][p] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Each code sits within the nudge distance of the middle of its true
  // window, which the re-measures found exactly with jitter 0
  function void check_channel_centered(int first, int last, string what);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = first; p <= last; p++) begin
        int left;
        int right;
        int twice;
        true_window(r, p, left, right);
        twice = 2 * int'(env.vif.rd_code[r][p]) - left - right;
        if (abs_int(twice) <= 2 * nudge_distance + 1) continue;
        tb_log::error($sformatf(
                      "%s: rank %0d pin %0d read code %0d, window %0d to %0d, more than %0d step(s) from its center",
                      what, r, p, env.vif.rd_code[r][p], left, right, nudge_distance));
        return;
      end
    end
    tb_log::checks++;
  endfunction
endclass
