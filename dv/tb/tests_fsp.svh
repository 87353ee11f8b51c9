// SET-POINT, RETENTION AND RESET TESTS

// Read and write windows of every pin, as RES_RD_WIN and RES_WR_WIN read them
typedef struct {
  logic [31:0] rd_win[MAX_RANKS][NUM_PINS];
  logic [31:0] wr_win[MAX_RANKS][NUM_PINS];
} window_set_t;

class fsp_tests extends track_tests;
  code_set_t fsp_codes[NUM_FSP];
  window_set_t fsp_windows[NUM_FSP];
  code_set_t lp_ack_codes;  // live codes when the collapse request is acknowledged
  int max_switch_cycles;

  function new(tb_env env);
    super.new(env);
  endfunction

  task read_windows(output window_set_t windows);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(p)});
        env.apb.read_ok(REG_RES_RD_WIN, windows.rd_win[r][p]);
        env.apb.read_ok(REG_RES_WR_WIN, windows.wr_win[r][p]);
      end
    end
  endtask

  task compare_windows(window_set_t expected, string when);
    window_set_t seen;
    read_windows(seen);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (seen.rd_win[r][p] !== expected.rd_win[r][p] || seen.wr_win[r][p] !== expected.wr_win[r][p]) begin
          tb_log::error($sformatf(
                        "%s: rank %0d pin %0d windows 0x%08h/0x%08h, saved 0x%08h/0x%08h",
                        when,
                        r,
                        p,
                        seen.rd_win[r][p],
                        seen.wr_win[r][p],
                        expected.rd_win[r][p],
                        expected.wr_win[r][p]
                        ));
          return;
        end
      end
    end
    tb_log::checks++;
  endtask

  // Trains the live set point, whose flow ends with SAVE, and keeps what
  // the ports and RES registers show as its saved state
  task train_fsp(int fsp, int jitter);
    eye_result_t expected;
    logic [31:0] value;
    if (env.ctrl.live_fsp != fsp) switch_to(fsp);
    default_eyes(jitter);
    train_read_eye(expected);
    env.eyes.save(fsp, env.ctrl.trained);
    fsp_codes[fsp] = snapshot();
    read_windows(fsp_windows[fsp]);
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[1:0] == fsp && value[4+fsp], $sformatf(
                  "FSP_STATUS 0x%08h after training and SAVE of set point %0d", value, fsp));
  endtask

  // A switch to a trained set point, timed from the grant to the last code
  // change, with every code and window compared afterwards
  task timed_switch(int fsp);
    code_set_t previous = snapshot();
    longint grant = -1;
    longint last_change = -1;
    longint limit;
    int cycles;
    while (env.vif.ctrlupd_req) env.wait_cycles(1);
    env.ctrl.force_fsp = fsp;
    env.ctrl.force_ctrlupd = 1'b1;
    limit = env.cycle + 3000;
    while (env.cycle < limit) begin
      code_set_t now;
      env.wait_cycles(1);
      now = snapshot();
      if (grant < 0 && env.vif.ctrlupd_ack) grant = env.cycle;
      if (now != previous) last_change = env.cycle;
      previous = now;
      if (grant >= 0 && env.cycle > grant + 400 && !env.vif.ctrlupd_req) break;
    end
    tb_log::check(grant >= 0, $sformatf("switch to set point %0d never acknowledged", fsp));
    cycles = (last_change >= grant) ? int'(last_change - grant) : 0;
    max_switch_cycles = max_int(max_switch_cycles, cycles);
    $display("SWITCH CYCLES %0d (set point %0d)", cycles, fsp);
    tb_log::check(cycles <= 200, $sformatf(
                  "switch to set point %0d took %0d cycles from the grant, limit 200", fsp, cycles
                  ));
    void'(compare_codes(fsp_codes[fsp], $sformatf("after the switch to set point %0d", fsp)));
    compare_windows(fsp_windows[fsp], $sformatf("after the switch to set point %0d", fsp));
  endtask

  // SWITCH TO A TRAINED SET POINT
  task test_fsp_switch();
    logic [31:0] value;
    setup_tracking_env();
    build_tracking_table();
    train_fsp(0, 0);
    switch_to(1);
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_FSP_UNTRAINED],
                  "switch to an untrained set point without FSP_UNTRAINED");
    void'(compare_codes(fsp_codes[0], "after the switch to an untrained set point"));
    train_fsp(1, 0);
    for (int round = 0; round < 4; round++) begin
      timed_switch(round % 2);
      env.ctrl.traffic_percent = 40;
      env.wait_cycles(4000);
      env.ctrl.traffic_percent = 0;
      env.wait_cycles(100);
    end
    $display("SWITCH CYCLES MAX %0d", max_switch_cycles);
    tb_log::check(env.sb.live_beats_checked > 0 && env.sb.live_beats_bad == 0,
                  "live reads after the switches failed");
  endtask

  // POWER COLLAPSE
  // Configuration registers with random legal values, recorded for the
  // compare after the restore
  task program_random_configuration(ref logic [31:0] values[$]);
    values.delete();
    env.apb.write_ok(REG_SEQ_CFG, {16'(rand_range(600, 4000)), 9'b0, 7'(flows.train_start)});
    env.apb.write_ok(REG_UPD_BOUND, {
                     8'(rand_range(4, 255)),
                     8'(rand_range(4, 255)),
                     8'(rand_range(4, 255)),
                     8'(rand_range(4, 255))
                     });
    env.apb.write_ok(REG_PAT_CFG, {16'($urandom), 14'b0, 2'($urandom)});
    env.apb.write_ok(REG_FIXED_CFG, {7'b0, 9'($urandom), 16'($urandom)});
    env.apb.write_ok(REG_LP_CFG, 32'(rand_range(4, 10)));
    for (int lane = 0; lane < NUM_LANES; lane++)
      env.apb.write_ok(12'(REG_PRBS_SEED0 + 4 * lane), 32'($urandom) & 32'h7FFF_FFFF);
    for (int p = 1; p < NUM_PROFILES; p++)
      env.apb.write_ok(12'(REG_PROFILE0 + 16 * p + 8), {
                       9'b0, 7'($urandom), 8'($urandom), 1'b0, 7'($urandom)});
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    foreach (regs[i]) begin
      logic [31:0] value;
      env.apb.read_ok(regs[i].address, value);
      values.push_back(value);
    end
  endtask

  // Collapse: a low-power request at the collapse depth, then a core reset
  // with the always-on reset high while it is acknowledged
  task collapse(bit stop_clock, int reset_cycles, output bit acked);
    longint limit;
    request_collapse();
    if (stop_clock) begin
      env.wait_cycles(rand_range(1, 6));
      env.apb.stop_clock();
    end
    limit = env.cycle + 3000;
    while (env.cycle < limit && !env.vif.lp_ack) env.wait_cycles(1);
    acked = env.vif.lp_ack;
    lp_ack_codes = snapshot();
    tb_log::check(acked, "collapse-level low-power request not acknowledged");
    env.wait_cycles(rand_range(5, 50));
    collapse_reset(reset_cycles);
  endtask

  // A low-power request at the collapse depth, held until the test drops it
  task request_collapse();
    logic [31:0] value;
    // A random low-power period of the controller may be running, and its
    // depth may be below the collapse threshold, so it ends first.
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
    if (env.vif.lp_req)
      tb_log::info($sformatf(
                   "collapse: waiting for a low-power period of depth %0d (o_lp_ack %0b)",
                   env.vif.lp_wakeup,
                   env.vif.lp_ack
                   ));
    while (env.vif.lp_req || env.vif.lp_ack) env.wait_cycles(1);
    env.ctrl.lp_hold_manual = 1'b1;
    env.apb.read_ok(REG_LP_CFG, value);
    env.ctrl.force_wakeup = rand_range(value[3:0], 15);
    env.ctrl.force_lp = 1'b1;
    while (!env.vif.lp_req) env.wait_cycles(1);
    tb_log::info($sformatf(
                 "collapse request: i_lp_wakeup %0d, o_trn_req %0b o_phyupd_req %0b i_phyupd_ack %0b i_ctrlupd_req %0b",
                 env.vif.lp_wakeup,
                 env.vif.trn_req,
                 env.vif.phyupd_req,
                 env.vif.phyupd_ack,
                 env.vif.ctrlupd_req
                 ));
  endtask

  // The core reset of a collapse, with the always-on reset high
  task collapse_reset(int reset_cycles);
    env.monitor.restoring = 1'b1;
    env.vif.rst_n = 1'b0;
    env.ref_.changed = 1'b0;
    env.wait_cycles(reset_cycles);
  endtask

  // Releases the core reset of a collapse. From the first APB cycle after
  // it, accesses run back to back. Every access before the first one that
  // completes must be refused, and every read that completes must see the
  // restored value.
  task restore(bit apb_running, logic [31:0] saved_seq_cfg, code_set_t saved, output int refused);
    bit error;
    logic [31:0] value;
    int completed = 0;
    bit write_taken = 1'b0;
    refused = 0;
    env.vif.rst_n = 1'b1;
    env.sb.core_reset();
    env.wait_cycles(2);
    env.vif.lp_req = 1'b0;
    env.ctrl.lp_hold_manual = 1'b0;
    env.ctrl.force_fsp = env.ctrl.live_fsp;
    env.ctrl.force_ctrlupd = 1'b1;
    fork
      begin
        longint limit = env.cycle + 3000;
        while (env.cycle < limit && !env.vif.ctrlupd_ack) env.wait_cycles(1);
        tb_log::check(env.vif.ctrlupd_ack,
                      "controller update after the restore never acknowledged");
        if (env.vif.ctrlupd_ack)
          void'(compare_codes(
              saved, "when the first controller update after the restore is acknowledged"
          ));
      end
    join_none
    if (!apb_running) begin
      env.wait_cycles(400);
      env.apb.start_clock();
    end
    env.apb.back_to_back = 1'b1;
    for (int count = 0; count < 2000 && completed < 4; count++) begin
      if (count % 2 == 0) begin
        env.apb.write(REG_INTR_ENABLE, 32'h0A, error);
        if (!error) write_taken = 1'b1;
      end else begin
        env.apb.read(REG_SEQ_CFG, value, error);
        if (!error)
          tb_log::check(value == saved_seq_cfg, $sformatf(
                        "SEQ_CFG 0x%08h in the first accesses after the restore, saved 0x%08h",
                        value,
                        saved_seq_cfg
                        ));
      end
      if (error) begin
        refused++;
        tb_log::check(completed == 0, "an access was refused after one had completed");
      end else begin
        if (completed == 0)
          void'(compare_codes(saved, "at the first APB access after the restore"));
        completed++;
      end
    end
    env.apb.end_burst();
    tb_log::check(completed >= 4, "no APB access completed after the restore");
    env.apb.read_ok(REG_INTR_ENABLE, value);
    tb_log::check(
        write_taken ? (value == 32'h0A) : (value != 32'h0A), $sformatf(
        "INTR_ENABLE 0x%08h, a write of 0x0A during the restore taken %0b", value, write_taken));
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
  endtask

  task run_collapse(bit stop_clock);
    logic [31:0] config_values[$];
    code_set_t prior;
    window_set_t windows;
    bit acked;
    int refused;
    bit error;
    longint limit;
    setup_tracking_env();
    build_tracking_table();
    train_fsp(0, 0);
    program_tracking(1'b0, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    env.ctrl.traffic_percent = 0;
    program_random_configuration(config_values);
    env.apb.write_ok(REG_LOCK, 32'h1);
    prior = snapshot();
    read_windows(windows);

    collapse(stop_clock, rand_range(20, 60), acked);
    // the delay grows by two fine steps while the PHY is off
    foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] = 2 * DRIFT_FRAC;
    env.drift.recompute();
    // The core reset lost the counts and steps in flight (Specification, Restore)
    env.ref_.osc_restore();
    restore(!stop_clock, config_values[0], prior, refused);
    $display("RESTORE REFUSED ACCESSES %0d", refused);
    limit = env.cycle + 2000;
    while (env.cycle < limit && env.vif.ctrlupd_req) env.wait_cycles(1);

    void'(compare_codes(prior, "after the collapse"));
    env.monitor.restoring = 1'b0;
    compare_windows(windows, "after the collapse");
    foreach (regs[i]) begin
      if (regs[i].address == REG_INTR_ENABLE || regs[i].address == REG_RES_SEL) continue;
      env.apb.read_expect(regs[i].address, config_values[i], "configuration after the collapse");
    end
    env.apb.read_expect(REG_LOCK, 32'h1, "LOCK after the collapse");
    env.apb.write(REG_OSC_THR, 32'h0, error);
    tb_log::check(error, "locked write accepted after the collapse");

    // baselines: the two steps of drift during the collapse are owed
    foreach (env.ctrl.trained[r, l]) env.ctrl.trained[r][l] = env.eyes.trained[0][r][l];
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(2);
    env.wait_cycles(upd_age + 3 * osc_interval);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        tb_log::check(int'(env.vif.rd_code[r][p]) == int'(prior.rd_code[r][p]) + 2, $sformatf(
                      "rank %0d pin %0d read code %0d, %0d before the collapse and 2 steps of drift",
                      r,
                      p,
                      env.vif.rd_code[r][p],
                      prior.rd_code[r][p]
                      ));
      end
    end
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed after the collapse");
  endtask

  task test_fsp_collapse();
    run_collapse(1'b0);
  endtask

  task test_fsp_collapse_clock_stop();
    run_collapse(1'b1);
  endtask

  // EACH RESET ALONE
  // First APB access right after a reset ends: refused or carried out,
  // never carried out wrongly
  task first_access(string what);
    bit error;
    logic [31:0] value;
    env.apb.read(REG_ID, value, error);
    tb_log::check(error || value == THN_ID_VALUE, $sformatf(
                  "first read after %s returned 0x%08h", what, value));
    env.apb.wait_cycles(8);
    env.apb.read_expect(REG_ID, THN_ID_VALUE, {"ID 8 cycles after ", what});
  endtask

  task test_fsp_resets();
    code_set_t prior;
    logic [31:0] value;
    bit acked;
    longint limit;
    setup_tracking_env();
    build_tracking_table();
    train_fsp(0, 1);
    env.ctrl.traffic_percent = 40;
    env.wait_cycles(2000);

    // always-on reset alone in traffic: codes and traffic go on
    prior = snapshot();
    env.vif.aon_rst_n = 1'b0;
    env.wait_cycles(8);
    env.vif.aon_rst_n = 1'b1;
    first_access("an always-on reset in traffic");
    void'(compare_codes(prior, "after an always-on reset in traffic"));
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::info($sformatf("FSP_STATUS 0x%08h after an always-on reset", value));
    env.wait_cycles(3000);
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(200);
    // the save of the next test needs a valid set point again
    switch_to(0);
    train_fsp(0, 1);

    // APB reset in the middle of a retention save: the save completes,
    // and a low-power period that ends without a core reset makes the
    // retention copy stale, so a later core reset restores nothing
    env.ctrl.lp_hold_manual = 1'b1;
    env.ctrl.force_wakeup = 15;
    env.ctrl.force_lp = 1'b1;
    while (!env.vif.lp_req) env.wait_cycles(1);
    env.wait_cycles(2);
    env.apb.reset(rand_range(4, 8));
    first_access("an APB reset in a retention save");
    limit = env.cycle + 3000;
    while (env.cycle < limit && !env.vif.lp_ack) env.wait_cycles(1);
    tb_log::check(env.vif.lp_ack, "retention save cut by an APB reset never acknowledged");
    env.vif.lp_req = 1'b0;
    env.ctrl.lp_hold_manual = 1'b0;
    env.wait_cycles(50);
    prior = snapshot();
    env.core_reset(30);
    first_access("a core reset after a stale save");
    env.wait_cycles(20);
    void'(compare_codes(prior, "core reset after a low-power period without collapse"));
    env.apb.read_expect(REG_LOCK, 32'h0, "LOCK after a core reset without a retention copy");

    // core reset in the middle of a retention save: nothing is restored
    env.init_block();
    build_tracking_table();
    train_fsp(env.ctrl.live_fsp, 1);
    env.apb.write_ok(REG_LOCK, 32'h1);
    prior = snapshot();
    env.ctrl.lp_hold_manual = 1'b1;
    env.ctrl.force_wakeup = 15;
    env.ctrl.force_lp = 1'b1;
    while (!env.vif.lp_req) env.wait_cycles(1);
    env.wait_cycles(rand_range(1, 8));
    tb_log::check(!env.vif.lp_ack, "retention save finished before the reset could cut it");
    env.vif.rst_n = 1'b0;
    env.wait_cycles(30);
    env.vif.lp_req = 1'b0;
    env.ctrl.lp_hold_manual = 1'b0;
    env.vif.rst_n = 1'b1;
    env.sb.core_reset();
    first_access("a core reset in a retention save");
    env.wait_cycles(20);
    void'(compare_codes(prior, "core reset in a retention save"));
    env.apb.read_expect(REG_LOCK, 32'h0, "LOCK after a cut retention save");

    // always-on reset in the middle of a retention save, then a collapse
    // reset: the retention flag is gone, so nothing is restored
    env.init_block();
    build_tracking_table();
    train_fsp(env.ctrl.live_fsp, 1);
    env.apb.write_ok(REG_LOCK, 32'h1);
    prior = snapshot();
    env.ctrl.lp_hold_manual = 1'b1;
    env.ctrl.force_wakeup = 15;
    env.ctrl.force_lp = 1'b1;
    while (!env.vif.lp_req) env.wait_cycles(1);
    env.wait_cycles(rand_range(1, 8));
    env.vif.aon_rst_n = 1'b0;
    env.wait_cycles(8);
    env.vif.aon_rst_n = 1'b1;
    first_access("an always-on reset in a retention save");
    limit = env.cycle + 3000;
    while (env.cycle < limit && !env.vif.lp_ack) env.wait_cycles(1);
    env.monitor.restoring = 1'b1;
    env.vif.rst_n = 1'b0;
    env.wait_cycles(30);
    env.vif.rst_n = 1'b1;
    env.sb.core_reset();
    env.wait_cycles(40);
    env.monitor.restoring = 1'b0;
    env.vif.lp_req = 1'b0;
    env.ctrl.lp_hold_manual = 1'b0;
    first_access("a collapse after an always-on reset");
    // Either the save went on and its copy is whole, or nothing is restored.
    // The codes are the live set in both cases, restored or kept through the
    // reset, and LOCK tells them apart.
    env.apb.read_ok(REG_LOCK, value);
    tb_log::info($sformatf("always-on reset in a save: %s", value == 1 ? "the copy was restored"
                           : "nothing restored"));
    void'(compare_codes(prior, "collapse after an always-on reset in the save"));
  endtask

  // SWITCH AFTER A PLAIN CORE RESET
  // The core reset keeps the live set and its stored flag, so the switches
  // after it write it back and load each set point as saved.
  task test_fsp_switch_after_reset();
    logic [31:0] value;
    code_set_t prior;
    int live;
    int other;
    setup_tracking_env();
    build_tracking_table();
    train_fsp(0, 0);
    train_fsp(1, 0);
    prior = snapshot();
    env.core_reset(30);
    env.wait_cycles(40);
    void'(compare_codes(prior, "plain core reset with two trained set points"));
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[5:4] == 2'b11 && value[9], $sformatf(
                  "FSP_STATUS 0x%08h after a core reset lost the valid bits or the stored flag",
                  value));
    live = value[1:0];
    other = (live == 0) ? 1 : 0;
    env.ctrl.live_fsp = live;
    timed_switch(other);
    timed_switch(live);
    env.ctrl.traffic_percent = 40;
    env.wait_cycles(4000);
    env.ctrl.traffic_percent = 0;
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed after the switches");
  endtask

  // ABORTED RETRAIN
  // A retrain saves the live set first, so an abort brings back exactly the
  // codes it started from. RESUME runs the whole retrain again.
  task test_fsp_retrain_abort();
    eye_result_t expected;
    code_set_t prior;
    code_set_t at_request;
    bit requested;
    bit done;
    bit failed;
    longint limit;
    logic [31:0] value;
    setup_tracking_env();
    build_tracking_table();
    train_fsp(0, 0);
    program_tracking(1'b0, 1'b1, 1'b1);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    change_read_delay(12);
    limit = env.cycle + 4 * osc_interval;

    // The retrain saves the live set just before it raises its bus request,
    // so the codes of the cycle the request rises are the saved set.
    requested = env.vif.trn_req;
    at_request = snapshot();
    while (env.cycle < limit && !(env.vif.trn_req && env.monitor.plans_started.exists(
        flows.train_start
    ))) begin
      env.wait_cycles(1);
      if (env.vif.trn_req && !requested) at_request = snapshot();
      requested = env.vif.trn_req;
    end
    tb_log::check(env.vif.trn_req, "no retrain started");
    prior = at_request;
    env.ctrl.traffic_percent = 0;
    // with two ranks the abort comes after rank 0 has committed
    while (env.cycle < limit && env.sb.read_frames_in_step < (build.num_ranks > 1 ? 1500 : 600))
      env.wait_cycles(1);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.apb.write_ok(REG_CTRL, 32'h2);

    // Check the codes in the cycle the bus is released. From then on the
    // pending DQO steps may legitimately move them in an update window.
    limit = env.cycle + 100_000;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    tb_log::check(!env.vif.trn_req && !env.vif.trn_gnt, "aborted retrain kept the bus");
    void'(compare_codes(prior, "when the aborted retrain released the bus"));

    env.wait_sequence_end(done, failed);
    tb_log::check(failed && !done, "aborted retrain did not end with SEQ_ERROR");
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == CAUSE_ABORT_FW, $sformatf("ERR_INFO 0x%08h after the abort", value
                  ));

    // The reference commits when it is asked for the outcome, so it is
    // asked only once the block has committed. Until then it follows the
    // DQO steps still owed from before the abort.
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.control(32'h4);
    env.wait_sequence_end(done, failed);
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    check_retrain_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
      env.adopt_codes(expected, all_lanes);
    end
  endtask

  // STRESS ROUND
  // Two set points trained and saved, switches between them, and a
  // collapse with its restore, chained for the stress test
  static task stress_round(tb_env env);
    fsp_tests tests;
    logic [31:0] value;
    logic [31:0] seq_cfg;
    code_set_t prior;
    bit acked;
    int refused;
    int first;
    int second;
    if (env.drift == null) env.attach_drift();
    tests = new(env);
    env.apb.read_ok(REG_FSP_STATUS, value);
    env.ctrl.live_fsp = value[1:0];
    first = value[1:0];
    env.program_profile(0, default_profile());
    tests.build_tracking_table();
    second = (first + rand_range(1, 3)) % NUM_FSP;
    tests.train_fsp(first, rand_range(0, 1));
    tests.train_fsp(second, rand_range(0, 1));
    repeat (rand_range(
        1, 3
    )) begin
      tests.timed_switch((env.ctrl.live_fsp == first) ? second : first);
      env.ctrl.traffic_percent = 30;
      env.wait_cycles(rand_range(500, 3000));
      env.ctrl.traffic_percent = 0;
      env.wait_cycles(100);
    end
    env.apb.read_ok(REG_SEQ_CFG, seq_cfg);
    prior = tests.snapshot();
    tests.collapse(rand_range(0, 1), rand_range(8, 60), acked);
    tests.restore(env.apb_vif.pclk_enable, seq_cfg, prior, refused);
    void'(tests.compare_codes(prior, "stress: after the collapse"));
    env.monitor.restoring = 1'b0;
    env.apb.read_expect(REG_SEQ_CFG, seq_cfg, "stress: SEQ_CFG after the collapse");
  endtask

  static task run(tb_env env, string name);
    fsp_tests tests = new(env);
    case (name)
      "fsp_switch": tests.test_fsp_switch();
      "fsp_collapse": tests.test_fsp_collapse();
      "fsp_collapse_clock_stop": tests.test_fsp_collapse_clock_stop();
      "fsp_resets": tests.test_fsp_resets();
      "fsp_switch_after_reset": tests.test_fsp_switch_after_reset();
      "fsp_retrain_abort": tests.test_fsp_retrain_abort();
      default: tb_log::error($sformatf("unknown set-point test %s", name));
    endcase
  endtask
endclass
