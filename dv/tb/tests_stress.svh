// COLLISION AND CHAINED STRESS TESTS

class close_tests extends extra_tests;
  window_set_t trained_windows;

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"phyupd_in_remeasure", "phyupd_remeasure_trial", "ctrlupd_retrain_wait",
                        "retrain_jump", "stress_chain"};
  endfunction

  static task run(tb_env env, string name);
    close_tests tests = new(env);
    case (name)
      "phyupd_in_remeasure": tests.test_phyupd_in_remeasure();
      "phyupd_remeasure_trial": tests.test_phyupd_remeasure_trial();
      "ctrlupd_retrain_wait": tests.test_ctrlupd_retrain_wait();
      "retrain_jump": tests.test_retrain_jump();
      "stress_chain": tests.test_stress_chain();
      default: tb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // HELPERS
  function int right_distance(int r, int pin);
    return int'(trained_windows.rd_win[r][pin][14:8]);
  endfunction

  // Read codes at the ports against a set moved by the given steps
  function void expect_read_steps(code_set_t base, int steps[MAX_RANKS][NUM_PINS], string when);
    int bad = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int want = int'(base.rd_code[r][p]) + steps[r][p];
        if (int'(env.vif.rd_code[r][p]) == want) continue;
        if (bad++ < 4)
          tb_log::error($sformatf(
                        "%s: rank %0d pin %0d read code %0d, expected %0d (right distance %0d, guard band %0d)",
                        when, r, p, env.vif.rd_code[r][p], want, right_distance(r, p), guard));
      end
    end
    tb_log::check(bad == 0, $sformatf("%s: %0d read code(s) off the expected steps", when, bad));
  endfunction

  function bit trial_codes_shown(code_set_t live);
    for (int p = 0; p < NUM_PINS; p++) if (env.vif.rd_code[0][p] != live.rd_code[0][p]) return 1'b1;
    return 1'b0;
  endfunction

  task wait_for(string what, longint timeout, ref bit flag);
    longint limit = env.cycle + timeout;
    while (env.cycle < limit && !flag) env.wait_cycles(1);
    tb_log::check(flag, $sformatf("%s within %0d cycles", what, timeout));
  endtask

  // PHY-UPDATE GRANT INSIDE A RE-MEASURE
  // The delay jumps 4 fine steps, so every DQO oscillator owes 4 steps up.
  // The guard band is set to the smallest right distance of channel 0, and
  // channel 1 has wider eyes. PHY updates are held off, so the request
  // stays up while a controller update applies the step to every code with
  // a right distance above the guard band and drops the others, which asks
  // for a re-measure. A channel whose 18 codes all moved owes its next step
  // at once. The controller then grants the waiting PHY update while the
  // re-measure drives trial read codes on rank 0. After the re-measure each
  // read code must show its live code stepped by that window.
  task test_phyupd_in_remeasure();
    eye_result_t expected;
    code_set_t earlier;
    code_set_t live;
    int steps[MAX_RANKS][NUM_PINS];
    bit complete[MAX_RANKS][NUM_CHANNELS];
    int wide_low = 1 << 30;
    int unsigned remeasures;
    bit flag;
    longint limit;
    setup_tracking_env();
    default_eyes(0);
    for (int r = 0; r < MAX_RANKS; r++)
    for (int p = 2 * PINS_PER_LANE; p < 4 * PINS_PER_LANE; p++) env.phy.half_width[r][p] += 16;
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    read_windows(trained_windows);

    guard = 63;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < 2 * PINS_PER_LANE; p++) guard = min_int(guard, right_distance(r, p));
      for (int p = 2 * PINS_PER_LANE; p < 4 * PINS_PER_LANE; p++)
      wide_low = min_int(wide_low, right_distance(r, p));
    end
    tb_log::info($sformatf("guard band %0d, smallest right distance of channel 1 %0d", guard,
                           wide_low));
    tb_log::check(wide_low >= guard + 3, "channel 1 is not clear of the guard band for two steps");
    upd_age = 16;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ref_.follow_oscillators(1'b0, osc_threshold);
    program_tracking(1'b0, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    env.ctrl.traffic_percent = 0;
    env.ctrl.phyupd_hold = 1'b1;

    // first window, a controller update while the PHY update waits
    foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] = 4 * DRIFT_FRAC;
    env.drift.recompute();
    limit = env.cycle + 3 * osc_interval;
    while (env.cycle < limit && !(env.vif.phyupd_req && !env.vif.trn_req && !env.vif.trn_gnt))
      env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_req, "the owed DQO steps raised no PHY-update request");
    env.wait_cycles(40);
    earlier = snapshot();
    remeasures = env.monitor.plans_started.exists(flows.remeasure) ?
        env.monitor.plans_started[flows.remeasure] : 0;
    env.ctrl.force_fsp = env.ctrl.live_fsp;
    env.ctrl.force_ctrlupd = 1'b1;
    limit = env.cycle + 2000;
    while (env.cycle < limit && !env.vif.ctrlupd_ack) env.wait_cycles(1);
    while (env.cycle < limit && env.vif.ctrlupd_ack) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_req, "o_phyupd_req dropped after the controller update");
    live = snapshot();
    foreach (complete[r, c]) complete[r][c] = 1'b1;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        steps[r][p] = (right_distance(r, p) > guard) ? 1 : 0;
        if (steps[r][p] == 0) complete[r][p/(2*PINS_PER_LANE)] = 1'b0;
      end
    end
    expect_read_steps(earlier, steps, "controller update with the PHY update waiting");

    // the re-measure asked for by the drop, with the grant under its trial codes
    limit = env.cycle + 50_000;
    while (env.cycle < limit && !(env.monitor.plans_started.exists(flows.remeasure)
                                  && env.monitor.plans_started[flows.remeasure] > remeasures
                                  && env.vif.trn_gnt && env.vif.phyupd_req
                                  && trial_codes_shown(live)))
      env.wait_cycles(1);
    flag = env.vif.trn_gnt && env.vif.phyupd_req && trial_codes_shown(live);
    tb_log::check(flag, "no re-measure drove trial codes while the PHY update waited");
    if (!flag) return;
    env.ctrl.force_phyupd = 1'b1;
    limit = env.cycle + 100;
    while (env.cycle < limit && !env.vif.phyupd_ack) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_ack && env.vif.trn_gnt && trial_codes_shown(live),
                  "the PHY update was not granted under the re-measure's trial codes");
    env.wait_cycles(2);
    tb_log::check(trial_codes_shown(live), "the window replaced the trial codes of the re-measure");
    limit = env.cycle + 50_000;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    env.wait_cycles(8);

    // Only a channel whose first step moved all 18 codes owed its next one in
    // that window, and a code takes it when it is still clear of the band.
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++)
      steps[r][p] = (complete[r][p/(2*PINS_PER_LANE)] && right_distance(r, p) - 1 > guard) ? 1 : 0;
    end
    expect_read_steps(live, steps, "after the re-measure with a window inside it");
    env.ctrl.phyupd_hold = 1'b0;
  endtask

  // PHY-UPDATE WINDOW UNDER THE SCAN POINTS OF A RE-MEASURE
  // The read delay of every pin drops 2 fine steps, so each DQO oscillator
  // owes a step down on its 18 codes. PHY updates are held off until the
  // periodic re-measure, which starts after the request, drives its scan
  // points on rank 0. The grant is then forced. Every rank must show each
  // point of its scans in order, the live codes step down in the second
  // cycle after the grant, no rank shows its live codes in the middle of
  // its scans, and after the release every read code shows its stepped
  // live code. Codes held for a few cycles between points are not given by
  // the specification, so they are counted and reported, not failed.
  int trial_h;
  int trial_left[MAX_RANKS][NUM_PINS];  // written distances of the trained windows
  int trial_right[MAX_RANKS][NUM_PINS];
  code_set_t trial_before;
  code_set_t trial_after;
  longint trial_ack_cycle;  // first cycle i_phyupd_ack is seen high
  bit trial_watching;
  int trial_point[MAX_RANKS];  // last scan point shown, -1 before the first
  int trial_points_seen[MAX_RANKS];
  int trial_scan_base[MAX_RANKS][2];  // 1 after the step, 0 before, -1 not yet seen
  bit trial_window_in_scan;
  int trial_window_point;
  int unsigned trial_cycles;
  int unsigned trial_errors;
  int unsigned trial_strays;

  function int scan_code(int r, int p, int base, int point);
    int q = build.per_bit_deskew ? p : (p / PINS_PER_LANE) * PINS_PER_LANE;
    int span = 2 * trial_h + 1;
    if (point < span) return clamp_int(base - trial_left[r][q] - trial_h, 0, 1023 - 2 * trial_h) + point;
    return clamp_int(base + trial_right[r][q] - trial_h, 0, 1023 - 2 * trial_h) + point - span;
  endfunction

  // First scan point at or after from that every read code of the rank
  // shows, or -1. Each scan is placed around the live codes at its start
  // (Re-measure, Scans), so a scan that starts after the window's step sits
  // around the stepped codes. The base of a scan is fixed by its first point
  // seen and returned in base.
  function int shown_point(int r, int from, output int base);
    int span = 2 * trial_h + 1;
    for (int point = from; point <= 4 * trial_h + 1; point++) begin
      int scan = point < span ? 0 : 1;
      for (int after = 1; after >= 0; after--) begin
        bit all = 1'b1;
        if (trial_scan_base[r][scan] >= 0 && trial_scan_base[r][scan] != after) continue;
        if (after && trial_ack_cycle < 0) continue;
        for (int p = 0; p < NUM_PINS && all; p++) begin
          int code = after ? trial_after.rd_code[r][p] : trial_before.rd_code[r][p];
          all = int'(env.vif.rd_code[r][p]) == scan_code(r, p, code, point);
        end
        if (all) begin
          base = after;
          return point;
        end
      end
    end
    return -1;
  endfunction

  function void trial_error(string message, int r);
    trial_errors++;
    if (trial_errors <= 8) tb_log::error(message);
    else tb_log::errors++;
    if (trial_errors <= 2) show_lanes(r);
  endfunction

  function void show_lanes(int r);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int p = lane * PINS_PER_LANE;
      tb_log::info($sformatf("  lane %0d pin %0d at %0d, live %0d, scans from %0d and %0d",
                             lane, p, env.vif.rd_code[r][p], trial_before.rd_code[r][p],
                             scan_code(r, p, trial_before.rd_code[r][p], 0),
                             scan_code(r, p, trial_before.rd_code[r][p], 2 * trial_h + 1)));
    end
  endfunction

  // The live codes step in the second cycle after the grant, which this
  // sampling sees within a cycle of the acknowledge or the one after
  function void check_trial_cycle();
    bit granted = trial_ack_cycle >= 0 && env.cycle >= trial_ack_cycle;
    bit stepped = granted && env.cycle > trial_ack_cycle + 2;
    trial_cycles++;
    for (int r = 0; r < build.num_ranks; r++) begin
      bit old_live = env.vif.rd_code[r] == trial_before.rd_code[r];
      bit new_live = env.vif.rd_code[r] == trial_after.rd_code[r];
      bit live = stepped ? new_live : granted ? old_live || new_live : old_live;
      // A re-measure shows the live codes between its left and right scans
      // (Re-measure, Trial codes), so only the points inside a scan count.
      bit scanning = trial_point[r] >= 0 && trial_point[r] < 4 * trial_h + 1
          && trial_point[r] != 2 * trial_h;
      int base;
      int point = shown_point(r, max_int(trial_point[r], 0), base);
      if (point >= 0 && !(live && !scanning)) begin
        if (point != trial_point[r]) trial_points_seen[r]++;
        trial_point[r] = point;
        trial_scan_base[r][point < 2 * trial_h + 1 ? 0 : 1] = base;
      end else if (live && scanning) begin
        trial_error($sformatf(
                    "cycle %0d: rank %0d read codes show the live codes in the middle of the scans, after point %0d of %0d",
                    env.cycle, r, trial_point[r], 4 * trial_h + 2), r);
      end else if (stepped && old_live) begin
        trial_error($sformatf(
                    "cycle %0d: rank %0d read codes still show the unstepped live codes (pin 0 at %0d) after the window",
                    env.cycle, r, env.vif.rd_code[r][0]), r);
      end else if (!live) begin
        trial_strays++;
        if (trial_strays <= 4) begin
          tb_log::info($sformatf(
                       "cycle %0d: rank %0d read codes (pin 0 at %0d) are neither a later point of the scans nor the %s live codes (pin 0 at %0d), last point %0d",
                       env.cycle, r, env.vif.rd_code[r][0],
                       stepped ? "stepped" : granted ? "either" : "unstepped",
                       stepped ? trial_after.rd_code[r][0] : trial_before.rd_code[r][0],
                       trial_point[r]));
          show_lanes(r);
        end
      end
    end
    if (trial_ack_cycle >= 0 && env.cycle == trial_ack_cycle + 1) begin
      trial_window_point = trial_point[0];
      trial_window_in_scan = trial_point[0] >= 0 && trial_point[0] < 4 * trial_h + 1;
    end
    tb_log::check(env.vif.wr_code == trial_before.wr_code && env.vif.rd_vref == trial_before.rd_vref,
                  $sformatf("cycle %0d: write codes or read Vref moved under the re-measure", env.cycle));
  endfunction

  task test_phyupd_remeasure_trial();
    eye_result_t expected;
    int interval = 24_000;
    int unsigned remeasures;
    bit flag;
    longint limit;
    setup_tracking_env();
    default_eyes(0);
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    trial_h = guard + 3;
    foreach (trial_left[r, p]) begin
      trial_left[r][p]  = expected.left_margin[r][p];
      trial_right[r][p] = expected.right_margin[r][p];
    end

    upd_age = 256;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ref_.follow_oscillators(1'b0, osc_threshold);
    program_tracking(1'b0, 1'b1, 1'b0);
    program_nudge(interval, 1);
    wait_osc_rounds(1);
    env.ctrl.phyupd_hold = 1'b1;

    // every DQO oscillator owes two steps down, the first pending at the grant
    foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] = -2 * DRIFT_FRAC;
    env.drift.recompute();
    limit = env.cycle + 3 * osc_interval;
    while (env.cycle < limit && !env.vif.phyupd_req) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_req, "the owed DQO steps raised no PHY-update request");
    remeasures = env.monitor.plans_started.exists(flows.remeasure) ?
        env.monitor.plans_started[flows.remeasure] : 0;
    tb_log::check(remeasures == 0, $sformatf(
                  "%0d re-measure(s) ran before the PHY-update request, so the scans are not known",
                  remeasures));
    if (!env.vif.phyupd_req || remeasures != 0) return;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    trial_before = snapshot();
    trial_after = trial_before;
    foreach (trial_after.rd_code[r, p]) begin
      if (r < build.num_ranks) trial_after.rd_code[r][p] = code_t'(int'(trial_before.rd_code[r][p]) - 1);
    end

    // the periodic re-measure, with the grant forced while rank 0 shows a scan point
    trial_ack_cycle = -1;
    trial_window_in_scan = 1'b0;
    foreach (trial_point[r]) begin
      trial_point[r] = -1;
      trial_points_seen[r] = 0;
      trial_scan_base[r] = '{-1, -1};
    end
    trial_watching = 1'b1;
    fork
      while (trial_watching) begin
        env.wait_cycles(1);
        if (env.vif.phyupd_ack && trial_ack_cycle < 0) trial_ack_cycle = env.cycle;
        if (env.vif.trn_req || env.vif.trn_gnt || env.monitor.cycles_since_held <= 3)
          check_trial_cycle();
      end
    join_none
    limit = env.cycle + interval + 2 * osc_interval;
    while (env.cycle < limit && !(env.monitor.plans_started.exists(flows.remeasure)
                                  && trial_point[0] >= 2 * trial_h - 2))
      env.wait_cycles(1);
    flag = trial_point[0] >= 0 && env.vif.trn_gnt && env.vif.phyupd_req;
    tb_log::check(flag, "no re-measure drove scan points on rank 0 while the PHY update waited");
    if (!flag) begin
      trial_watching = 1'b0;
      return;
    end
    env.ctrl.force_phyupd = 1'b1;
    limit = env.cycle + 100;
    while (env.cycle < limit && !env.vif.phyupd_ack) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_ack && env.vif.trn_gnt, "the PHY update was not granted under the re-measure");
    limit = env.cycle + 50_000;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    env.wait_cycles(8);
    trial_watching = 1'b0;
    env.wait_cycles(2);

    tb_log::check(trial_window_in_scan, "the window did not fall inside the scans of rank 0");
    for (int r = 0; r < build.num_ranks; r++)
      tb_log::check(trial_points_seen[r] == 4 * trial_h + 2, $sformatf(
                    "rank %0d showed %0d of the %0d scan points", r, trial_points_seen[r],
                    4 * trial_h + 2));
    void'(compare_codes(trial_after, "after the re-measure with a window under its scan points"));
    $display(
        "TRIAL CHECK cycles %0d, window under scan point %0d of rank 0, errors %0d, cycles off the scan points and live codes %0d",
        trial_cycles, trial_window_point, trial_errors, trial_strays);
    env.ctrl.phyupd_hold = 1'b0;
  endtask

  // CONTROLLER UPDATE WHILE A RETRAIN'S BUS REQUEST WAITS
  // A delay jump of 12 fine steps moves the DQO counts past the retrain
  // threshold and makes every oscillator owe steps up. PHY updates are held
  // off and the bus grant is delayed, so the retrain saves the live set and
  // then waits for its grant. A controller update for the live FSP must be
  // acknowledged and apply the pending step of every read code, with no
  // frame under the acknowledge, and the retrain then trains the drifted
  // eyes. A second retrain is then met by a switch to an untrained set
  // point, which aborts it with ABORT_FSP before any frame.
  task test_ctrlupd_retrain_wait();
    eye_result_t expected;
    code_set_t earlier;
    int steps[MAX_RANKS][NUM_PINS];
    bit done;
    bit failed;
    bit flag;
    longint limit;
    int unsigned frames;
    logic [31:0] value;
    setup_tracking_env();
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_fsp(0, 0);
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ref_.follow_oscillators(1'b0, osc_threshold);
    program_tracking(1'b0, 1'b1, 1'b1);

    for (int round = 0; round < 2; round++) begin
      env.ctrl.traffic_percent = 30;
      wait_osc_rounds(1);
      env.ctrl.phyupd_hold = 1'b1;
      env.ctrl.grant_delay_min = 3000;
      env.ctrl.grant_delay_max = 3000;
      env.apb.write_ok(REG_INTR_STATE, 32'h1F);
      // a jump of 12 fine steps leaves the eyes, so the controller stops reading
      env.ctrl.traffic_percent = 0;
      foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] += 12 * DRIFT_FRAC;
      env.drift.recompute();
      limit = env.cycle + 4 * osc_interval + 8000;
      while (env.cycle < limit && !env.vif.intr[INTR_RETRAIN]) env.wait_cycles(1);
      tb_log::check(env.vif.intr[INTR_RETRAIN], "no RETRAIN after the counts passed the threshold");

      // the retrain's request, after its save
      while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
      while (env.cycle < limit && !env.vif.trn_req) env.wait_cycles(1);
      flag = env.vif.trn_req && !env.vif.trn_gnt;
      tb_log::check(flag, "the retrain raised no bus request that waits for its grant");
      if (!flag) return;
      env.ref_.retrain_save();
      env.ctrl.traffic_percent = 0;
      env.wait_cycles(rand_range(20, 200));
      earlier = snapshot();
      frames = env.sb.frames_seen;
      env.ctrl.force_fsp = (round == 0) ? env.ctrl.live_fsp : 1;
      env.ctrl.force_ctrlupd = 1'b1;
      limit = env.cycle + 1000;
      while (env.cycle < limit && !env.vif.ctrlupd_ack) env.wait_cycles(1);
      tb_log::check(env.vif.ctrlupd_ack && env.vif.trn_req && !env.vif.trn_gnt, $sformatf(
                    "controller update not acknowledged while the retrain's request waits (o_ctrlupd_ack %0b o_trn_req %0b i_trn_gnt %0b)",
                    env.vif.ctrlupd_ack, env.vif.trn_req, env.vif.trn_gnt));
      while (env.cycle < limit && env.vif.ctrlupd_ack) env.wait_cycles(1);
      tb_log::check(env.sb.frames_seen == frames, "a frame was issued under the acknowledge");
      env.wait_cycles(2);

      if (round == 0) begin
        // every DQO oscillator owes a step up and the guard band is far away
        foreach (steps[r, p]) steps[r][p] = 1;
        expect_read_steps(earlier, steps, "controller update while the retrain waits");
        check_all_ports("after the controller update, against the reference's steps");
        expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
        env.wait_sequence_end(done, failed, 600_000);
        tb_log::check(env.sb.frames_seen > frames, "the retrain issued no frame after the update");
        check_retrain_outcome(expected, done, failed);
        if (expected.passed) begin
          env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
          env.adopt_codes(expected, all_lanes);
          env.eyes.save(env.ctrl.live_fsp, env.ctrl.trained);
        end
      end else begin
        // A switch to an untrained set point keeps the live codes and
        // discards the pending steps. The retrain ends with ABORT_FSP and
        // drops its request when the grant arrives.
        limit = env.cycle + 10_000;
        while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
        tb_log::check(env.sb.frames_seen == frames, "the aborted retrain issued a frame");
        void'(compare_codes(earlier, "after a switch to an untrained set point aborted the retrain"));
        env.wait_sequence_end(done, failed);
        tb_log::check(failed && !done, "the retrain aborted by the switch did not end with SEQ_ERROR");
        env.apb.read_ok(REG_ERR_INFO, value);
        tb_log::check(value[3:0] == CAUSE_ABORT_FSP, $sformatf(
                      "ERR_INFO 0x%08h after the switch, expected cause ABORT_FSP", value));
        env.apb.read_ok(REG_FSP_STATUS, value);
        tb_log::check(value[1:0] == 2'd1, $sformatf("FSP_STATUS 0x%08h after the switch", value));
      end
      env.ctrl.grant_delay_min = 2;
      env.ctrl.grant_delay_max = 20;
      env.ctrl.phyupd_hold = 1'b0;
    end
    $display("OSCILLATOR STEPS CHECKED %0d, counts %0d", env.ref_.osc_steps_checked,
             env.ref_.osc_counts_taken);
  endtask

  // RETRAIN AFTER A DELAY JUMP
  // Every read pin jumps 12 fine steps while reads are stopped, which passes
  // the retrain threshold. PHY and controller updates are held off, so no
  // owed step moves a code. One pin's eye is made too narrow for the
  // minimum margin, the first retrain fails with NO_WINDOW and the codes it
  // started from stay live. With that eye restored the next round retrains
  // on the moved eyes. Its codes must read clean data once reads resume,
  // and stay put over two more rounds, because the commit forgets the
  // steps the oscillators owed for the jump.
  task test_retrain_jump();
    eye_result_t expected;
    code_set_t started;
    code_set_t retrained;
    logic [31:0] value;
    int narrow_pin = rand_range(0, NUM_PINS - 1);
    int narrow_width;
    int unsigned checked;
    int unsigned bad;
    setup_tracking_env();
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_fsp(0, 0);
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ref_.follow_oscillators(1'b0, osc_threshold);
    program_tracking(1'b0, 1'b1, 1'b1);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    env.ctrl.traffic_percent = 0;
    env.ctrl.phyupd_hold = 1'b1;
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);

    // failed retrain
    jump_read_delays((rand_range(0, 1) == 0) ? -12 : 12);
    narrow_width = env.phy.half_width[0][narrow_pin];
    env.phy.half_width[0][narrow_pin] = env.profiles[0].min_margin - 3;
    started = snapshot();
    run_jump_retrain(expected);
    tb_log::check(!expected.passed && expected.cause == CAUSE_NO_WINDOW, $sformatf(
                  "the reference retrain with a narrow eye on rank 0 pin %0d ended with cause %0d",
                  narrow_pin, expected.cause));
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == CAUSE_NO_WINDOW && int'(value[14:8]) == flows.train_eye
                  && int'(value[22:16]) == expected.error_pin, $sformatf(
                  "ERR_INFO 0x%08h after the failed retrain, expected NO_WINDOW at entry %0d pin %0d",
                  value, flows.train_eye, expected.error_pin));
    void'(compare_codes(started, "after the failed retrain"));
    check_all_ports("after the failed retrain");

    // retrain on the moved eyes
    env.phy.half_width[0][narrow_pin] = narrow_width;
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    run_jump_retrain(expected);
    tb_log::check(expected.passed, $sformatf(
                  "the reference fails the retrain after the jump (cause %0d)", expected.cause));
    if (!expected.passed) return;
    retrained = snapshot();
    program_tracking(1'b0, 1'b1, 1'b0);
    env.ctrl.phyupd_hold = 1'b0;

    // reads resume with tracking on
    checked = env.sb.live_beats_checked;
    bad = env.sb.live_beats_bad;
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(2);
    env.ctrl.traffic_percent = 0;
    void'(compare_codes(retrained, "two oscillator rounds after the retrain"));
    checked = env.sb.live_beats_checked - checked;
    bad = env.sb.live_beats_bad - bad;
    tb_log::check(checked > 0 && bad == 0, $sformatf(
                  "%0d of %0d live reads failed after the retrain", bad, checked));
  endtask

  // CHAINED STRESS
  // Every sequence in random order, each followed by a reset of one domain
  // alone (core, APB, always-on) or none, with every code port compared
  // with the reference after each sequence and each reset.
  localparam int SEQ_TRAIN = 0;
  localparam int SEQ_SWITCH = 1;
  localparam int SEQ_TRACK = 2;
  localparam int SEQ_REMEASURE = 3;
  localparam int SEQ_RETRAIN = 4;
  localparam int SEQ_COLLAPSE = 5;
  localparam int SEQ_COUNT = 6;

  bit table_ready;

  // Every read pin of every rank moves by the same number of fine steps.
  // Without per-bit deskew a pin moved against its lane would close the
  // lane's window.
  function void jump_read_delays(int steps);
    foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] += steps * DRIFT_FRAC;
    env.drift.recompute();
  endfunction

  // The retrain that a jump asks for, checked against the reference, which
  // saves the live set at the retrain's bus request as the block does
  task run_jump_retrain(output eye_result_t expected);
    bit done;
    bit failed;
    bit started;
    longint limit = env.cycle + 4 * osc_interval + 8000;
    expected.passed = 1'b0;
    while (env.cycle < limit && !env.vif.intr[INTR_RETRAIN]) env.wait_cycles(1);
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    while (env.cycle < limit && !env.vif.trn_req) env.wait_cycles(1);
    started = env.vif.trn_req && env.vif.intr[INTR_RETRAIN];
    tb_log::check(started, "no retrain started");
    if (!started) return;
    env.ref_.retrain_save();
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    env.wait_sequence_end(done, failed, 600_000);
    check_retrain_outcome(expected, done, failed);
    if (!expected.passed) return;
    env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
    env.adopt_codes(expected, all_lanes);
    // the retrain flow ends with SAVE
    env.eyes.save(env.ctrl.live_fsp, env.ctrl.trained);
  endtask

  // START is ignored while a sub-sequence runs, so tracking is stopped and
  // its last borrow and update let go before a training or a switch
  task stress_quiet();
    longint limit = env.cycle + 50_000;
    if (!table_ready) begin
      build_tracking_table();
      table_ready = 1'b1;
    end
    env.ref_.follow_oscillators(1'b0, osc_threshold);
    program_tracking(1'b0, 1'b0, 1'b0);
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt || env.vif.phyupd_req
                                 || env.vif.phyupd_ack || env.vif.ctrlupd_req))
      env.wait_cycles(1);
    env.wait_cycles(8);
  endtask

  task stress_train(int fsp);
    stress_quiet();
    train_fsp(fsp, rand_range(0, 1));
    program_tracking(1'b0, 1'b1, 1'b0);
  endtask

  // Codes of the live set point are trained and saved
  task stress_trained();
    bit any = 1'b0;
    foreach (env.ctrl.trained[r, l]) any |= env.ctrl.trained[r][l];
    if (any && env.ref_.fsp_valid[env.ctrl.live_fsp]) return;
    stress_train(env.ctrl.live_fsp);
  endtask

  task stress_check(string when);
    longint limit;
    tb_log::info($sformatf(
                 "%s: tracking stopped with o_trn_req %0b i_trn_gnt %0b o_phyupd_req %0b, flows started %0d/%0d/%0d",
                 when, env.vif.trn_req, env.vif.trn_gnt, env.vif.phyupd_req,
                 env.monitor.plans_started.exists(flows.osc_start) ?
                 env.monitor.plans_started[flows.osc_start] : 0,
                 env.monitor.plans_started.exists(flows.osc_read) ?
                 env.monitor.plans_started[flows.osc_read] : 0,
                 env.monitor.plans_started.exists(flows.remeasure) ?
                 env.monitor.plans_started[flows.remeasure] : 0));
    // no tracking step may move a code while it is compared
    program_tracking(1'b0, 1'b0, 1'b0);
    env.ctrl.traffic_percent = 0;
    limit = env.cycle + 50_000;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt || env.vif.phyupd_req
                                 || env.vif.phyupd_ack || env.vif.ctrlupd_req))
      env.wait_cycles(1);
    env.wait_cycles(8);
    check_all_ports(when);
    tb_log::check(env.sb.live_beats_bad == 0, $sformatf("%s: live reads failed", when));
    program_tracking(1'b0, 1'b1, 1'b0);
  endtask

  task stress_sequence(int choice);
    eye_result_t expected;
    longint limit;
    int other;
    stress_trained();
    case (choice)
      SEQ_TRAIN: stress_train(rand_range(0, NUM_FSP - 1));
      SEQ_SWITCH: begin
        other = (env.ctrl.live_fsp + rand_range(1, NUM_FSP - 1)) % NUM_FSP;
        if (!env.ref_.fsp_valid[other]) begin
          int back = env.ctrl.live_fsp;
          stress_train(other);
          other = back;
        end
        env.ctrl.traffic_percent = 30;
        env.wait_cycles(rand_range(500, 3000));
        stress_quiet();
        switch_to(other);
        program_tracking(1'b0, 1'b1, 1'b0);
      end
      SEQ_TRACK: begin
        program_tracking(1'b0, 1'b1, 1'b0);
        env.ctrl.traffic_percent = 30;
        wait_osc_rounds(1);
        env.drift.start_ramp(rand_range(8000, 12000), (rand_range(0, 1) == 0) ? 1 : -1);
        run_stopped(rand_range(20_000, 40_000));
        env.drift.freeze();
        env.wait_cycles(2 * osc_interval);
      end
      SEQ_REMEASURE: begin
        logic [31:0] window;
        int nearest = 63;
        env.ctrl.traffic_percent = 30;
        wait_osc_rounds(1);
        for (int r = 0; r < build.num_ranks; r++) begin
          for (int p = 0; p < NUM_PINS; p++) begin
            env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(p)});
            env.apb.read_ok(REG_RES_RD_WIN, window);
            nearest = min_int(nearest, int'(window[14:8]));
          end
        end
        guard = max_int(nearest, 1);
        program_tracking(1'b0, 1'b1, 1'b0);
        foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] += 2 * DRIFT_FRAC;
        env.drift.recompute();
        limit = env.cycle + 4 * osc_interval + 8000;
        begin
          int unsigned start = env.monitor.plans_started.exists(flows.remeasure) ?
              env.monitor.plans_started[flows.remeasure] : 0;
          while (env.cycle < limit && !(env.monitor.plans_started.exists(flows.remeasure)
                                       && env.monitor.plans_started[flows.remeasure] > start))
            env.wait_cycles(16);
          tb_log::check(env.monitor.plans_started.exists(flows.remeasure)
                        && env.monitor.plans_started[flows.remeasure] > start,
                        "no re-measure after a step was dropped at the guard band");
        end
        while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
        guard = 4;
      end
      SEQ_RETRAIN: begin
        program_tracking(1'b0, 1'b1, 1'b1);
        env.ctrl.traffic_percent = 30;
        wait_osc_rounds(1);
        env.apb.write_ok(REG_INTR_STATE, 32'h1F);
        env.ctrl.traffic_percent = 0;
        // the jump changes sign, so the eyes stay inside the sweep
        jump_read_delays((env.drift.rd_offset[0][0] > 0) ? -12 : 12);
        run_jump_retrain(expected);
        // A failed retrain keeps the codes it started from, which are off
        // the moved eyes, so the live reads that follow could not pass.
        tb_log::check(expected.passed, $sformatf(
                      "the reference fails the retrain after the jump (cause %0d)", expected.cause));
        program_tracking(1'b0, 1'b1, 1'b0);
      end
      default: begin
        logic [31:0] seq_cfg;
        code_set_t prior;
        bit acked;
        int refused;
        env.ctrl.traffic_percent = 0;
        env.wait_cycles(200);
        while (env.vif.trn_req || env.vif.trn_gnt || env.vif.phyupd_req || env.vif.ctrlupd_req)
          env.wait_cycles(1);
        env.apb.read_ok(REG_SEQ_CFG, seq_cfg);
        // Tracking still runs, so a PHY update can move a code until the
        // collapse save. The codes to restore are taken at the acknowledge.
        collapse(rand_range(0, 1), rand_range(8, 60), acked);
        prior = lp_ack_codes;
        // The core reset has lost every count and step in flight, and the
        // restore brings back the baselines only (Specification, Restore).
        // The reference forgets them now, because the controller update
        // that ends the restore opens a window of its own.
        env.ref_.osc_restore();
        restore(env.apb_vif.pclk_enable, seq_cfg, prior, refused);
        limit = env.cycle + 2000;
        while (env.cycle < limit && env.vif.ctrlupd_req) env.wait_cycles(1);
        void'(compare_codes(prior, "stress: after the collapse"));
        env.monitor.restoring = 1'b0;
      end
    endcase
  endtask

  task stress_reset(int kind);
    logic [31:0] value;
    env.ctrl.traffic_percent = 0;
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
    while (env.vif.lp_req || env.vif.lp_ack || env.vif.ctrlupd_req) env.wait_cycles(1);
    case (kind)
      0: begin
        env.core_reset(rand_range(12, 60));
        env.wait_cycles(40);
        check_reset_registers("stress core reset");
        env.init_block();
        table_ready = 1'b0;
        forget_training();
        check_all_ports("after a core reset");
      end
      1: begin
        env.apb.reset(rand_range(4, 12));
        env.apb.read_expect(REG_ID, THN_ID_VALUE, "ID after a stress APB reset");
        check_all_ports("after an APB reset");
      end
      2: begin
        env.vif.aon_rst_n = 1'b0;
        env.wait_cycles(16);
        env.vif.aon_rst_n = 1'b1;
        env.wait_cycles(4);
        foreach (env.ref_.fsp_valid[f]) env.ref_.fsp_valid[f] = 1'b0;
        foreach (env.eyes.saved[f]) env.eyes.saved[f] = 1'b0;
        env.ref_.live_fsp = 0;
        env.ref_.stored = 1'b0;
        env.ctrl.live_fsp = 0;
        env.apb.read_ok(REG_FSP_STATUS, value);
        tb_log::check(value[9:0] == 10'h000, $sformatf(
                      "FSP_STATUS 0x%08h after an always-on reset", value));
        check_all_ports("after an always-on reset");
      end
      default: ;
    endcase
  endtask

  task test_stress_chain();
    int order[$];
    int resets[$];
    int rounds = 2 * SEQ_COUNT;
    void'($value$plusargs("STRESS_ROUNDS=%d", rounds));
    setup_tracking_env();
    default_eyes(0);
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    upd_age = 512;
    env.ctrl.phyupd_outside_borrow = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      int choice;
      int reset_kind;
      if (order.size() == 0) begin
        for (int n = 0; n < SEQ_COUNT; n++) order.push_back(n);
        order.shuffle();
      end
      if (resets.size() == 0) begin
        resets = '{0, 1, 2, 3};
        resets.shuffle();
      end
      choice = order.pop_front();
      reset_kind = resets.pop_front();
      tb_log::info($sformatf("stress chain round %0d: sequence %0d, then reset %0d, live FSP %0d",
                             round, choice, reset_kind, env.ctrl.live_fsp));
      stress_sequence(choice);
      stress_check($sformatf("round %0d after sequence %0d", round, choice));
      stress_reset(reset_kind);
    end
    $display("OSCILLATOR STEPS CHECKED %0d, counts %0d", env.ref_.osc_steps_checked,
             env.ref_.osc_counts_taken);
    tb_log::check(env.ref_.osc_steps_checked > 0, "no oscillator step was checked");
  endtask
endclass
