// RESET OF ONE DOMAIN IN EVERY BLOCK STATE

// Each test trains set points 0 and 1 with small profiles and saves them,
// then drives a core, an APB and an always-on reset in turn into its block
// state. After each reset the first APB access starts in the first APB
// cycle, the code ports follow the reset's rule, every valid set point
// loads bit-exact and the block trains again.
class reset_tests extends extra_tests;
  bit fsp_known[NUM_FSP];  // fsp_codes and fsp_windows hold the rows of the set point
  longint train_cycles;  // START to release of the last whole training
  bit retrained;  // the round trained and saved the live set point itself

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"reset_state_training", "reset_state_save", "reset_state_switch",
                        "reset_state_round", "reset_state_remeasure", "reset_state_collapse",
                        "reset_state_restore"};
  endfunction

  // The always-on reset comes last, since it clears the saved set points
  static task run(tb_env env, string name);
    reset_tests tests = new(env);
    reset_domain_e order[3] = '{DOMAIN_CORE, DOMAIN_APB, DOMAIN_AON};
    tests.setup_states();
    foreach (order[i]) tests.run_round(name, order[i]);
    $display("RESET TRAINING CYCLES %0d", tests.train_cycles);
  endtask

  task run_round(string name, reset_domain_e domain);
    string when = $sformatf("%s: %s reset", name, domain.name());
    retrained = 1'b0;
    case (name)
      "reset_state_training": reset_in_training(domain);
      "reset_state_save": reset_in_save(domain);
      "reset_state_switch": reset_in_switch(domain);
      "reset_state_round": reset_in_tracking(domain, 1'b0);
      "reset_state_remeasure": reset_in_tracking(domain, 1'b1);
      "reset_state_collapse": reset_in_collapse_save(domain);
      "reset_state_restore": reset_in_restore(domain);
      default: tb_log::error($sformatf("unknown test %s", name));
    endcase
    check_saved_sets(when);
    if (retrained) return;
    train_live();
    if (domain == DOMAIN_AON) check_saved_sets({when, ", trained again"});
  endtask

  // SETUP
  // Fourteen coarse delays and five Vref rows around eyes drawn inside
  // them. A best Vref lies at most 4 from a row, so a half width of 20
  // keeps a lane window of the minimal build, whose pins sit up to 12
  // apart, above the minimum margin of 8.
  function profile_cfg_t small_profile();
    profile_cfg_t profile = default_profile();
    profile.delay_count = 14;
    profile.vref_start  = 40;
    profile.vref_step   = 8;
    profile.vref_count  = 5;
    return profile;
  endfunction

  virtual function void default_eyes(int jitter);
    settled_eyes(0, 104, 20, 24, 44, 68, jitter, env.profiles[0], all_ranks, all_lanes);
  endfunction

  // Four fine passes (PROFILE word 3 bits 18:16 = 2), as the reference
  // model computes them
  task program_small_profile();
    profile_cfg_t profile = small_profile();
    env.program_profile(0, profile);
    env.apb.write_ok(12'(REG_PROFILE0 + 12), {13'b0, 3'd2, 6'b0, 10'(profile.gate_offset)});
  endtask

  task setup_states();
    setup_tracking_env();
    program_small_profile();
    build_tracking_table();
    train_fsp(0, 0);
    fsp_known[0] = 1'b1;
    train_fsp(1, 0);
    fsp_known[1] = 1'b1;
    train_cycles = env.end_cycle - env.start_cycle;
  endtask

  task train_live();
    train_fsp(env.ctrl.live_fsp, 0);
    train_cycles = env.end_cycle - env.start_cycle;
    fsp_known[env.ctrl.live_fsp] = 1'b1;
  endtask

  function logic [3:0] valid_mask();
    logic [3:0] mask = '0;
    foreach (fsp_known[f]) mask[f] = fsp_known[f];
    return mask;
  endfunction

  // After an always-on reset no set point is valid and FSP 0 is live
  function void forget_sets();
    foreach (fsp_known[f]) fsp_known[f] = 1'b0;
    foreach (env.ref_.fsp_valid[f]) env.ref_.fsp_valid[f] = 1'b0;
    foreach (env.eyes.saved[f]) env.eyes.saved[f] = 1'b0;
    env.ref_.live_fsp = 0;
    env.ref_.stored   = 1'b0;
    env.ctrl.live_fsp = 0;
  endfunction

  // The live set was saved into the live FSP and becomes its known rows
  task keep_saved_live(string when);
    int live = env.ctrl.live_fsp;
    env.eyes.save(live, env.ctrl.trained);
    fsp_codes[live] = snapshot();
    read_windows(fsp_windows[live]);
    fsp_known[live] = 1'b1;
    check_fsp_status(when, 1);
  endtask

  task check_fsp_status(string when, int stored = -1, int retention = 0);
    logic [31:0] value;
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(
        value[1:0] == env.ctrl.live_fsp && value[7:4] == valid_mask()
                  && (stored < 0 || value[9] == stored[0])
                  && (retention < 0 || value[8] == retention[0]),
        $sformatf(
        "%s: FSP_STATUS 0x%08h, expected live %0d, valid bits 0x%0h, stored %0d, retention %0d",
        when,
        value,
        env.ctrl.live_fsp,
        valid_mask(),
        stored,
        retention
        ));
  endtask

  task wait_for_state(block_state_e state, int timeout);
    longint limit = env.cycle + timeout;
    while (env.cycle < limit && env.coverage.state != state) env.wait_cycles(1);
    tb_log::check(env.coverage.state == state, $sformatf(
                  "block state %s not reached within %0d cycles", state.name(), timeout));
  endtask

  // RESET AND FIRST ACCESS
  // Resets one domain alone and starts a write of INTR_ENABLE in the first
  // APB cycle after the reset ends. A core reset in a restore keeps the
  // models, because the restore brings the state back.
  task reset_domain(reset_domain_e domain, block_state_e state, output apb_access_t first);
    int hold = rand_range(14, 40);  // at least 4 APB cycles
    first.write   = 1'b1;
    first.address = REG_INTR_ENABLE;
    first.wdata   = 32'(rand_range(1, 30));
    first.strobe  = 4'hF;
    tb_log::check(env.coverage.state == state, $sformatf(
                  "%s reset meant for state %s came in state %s",
                  domain.name(),
                  state.name(),
                  env.coverage.state.name()
                  ));
    tb_log::info($sformatf(
                 "%s reset in state %s, held %0d cycles", domain.name(), state.name(), hold));
    case (domain)
      DOMAIN_CORE: begin
        fork
          if (state == STATE_RESTORE) begin
            env.vif.rst_n = 1'b0;
            env.wait_cycles(hold);
            env.vif.rst_n = 1'b1;
            env.sb.core_reset();
          end else begin
            env.core_reset(hold);
          end
          begin
            bit trn_req_at_reset;
            bit ack_at_reset;
            env.wait_cycles(1);
            trn_req_at_reset = env.vif.trn_req;
            ack_at_reset = env.vif.ctrlupd_ack;
            env.wait_cycles(3);
            check_quiet_in_reset(trn_req_at_reset, ack_at_reset && state == STATE_SWITCH);
          end
        join
        env.apb.access(first);
      end
      DOMAIN_APB: env.apb.reset_then_access(rand_range(4, 10), first);
      default: begin
        env.vif.aon_rst_n = 1'b0;
        env.wait_cycles(min_int(hold, 24));
        env.vif.aon_rst_n = 1'b1;
        env.apb.access(first);
      end
    endcase
  endtask

  // No port offers or accepts a transfer while the core is in reset. A bus
  // request up in the reset's first cycle stays up, and so may the
  // acknowledge of a switch (Specification, Clocks and resets).
  function void check_quiet_in_reset(bit trn_req_kept, bit ack_may_stay);
    tb_log::check(!env.vif.rst_n, "the core reset ended before its outputs were checked");
    tb_log::check(
        env.vif.trn_req == trn_req_kept && env.vif.trn_valid == '0 && !env.vif.phyupd_req
        && (!env.vif.ctrlupd_ack || ack_may_stay) && !env.vif.lp_ack && env.vif.wr_en == '0
        && env.vif.raw_req == '0 && env.vif.intr == '0,
        $sformatf(
        "outputs during a core reset: o_trn_req %0b o_trn_valid %0h o_phyupd_req %0b o_ctrlupd_ack %0b o_lp_ack %0b o_intr %0h",
        env.vif.trn_req,
        env.vif.trn_valid,
        env.vif.phyupd_req,
        env.vif.ctrlupd_ack,
        env.vif.lp_ack,
        env.vif.intr
        ));
  endfunction

  // A refused first access has no effect and one carried out has its
  // effect. A refusal is allowed after a core reset and while a restore
  // runs. A restore refuses accesses until it ends, so the read-back waits.
  task check_first_access(reset_domain_e domain, block_state_e state, apb_access_t first);
    bit core_side = domain == DOMAIN_CORE || state == STATE_RESTORE;
    logic [31:0] old_value = core_side ? 32'h0 : 32'h1F;
    logic [31:0] value;
    bit error = 1'b1;
    string when = $sformatf("%s reset in state %s", domain.name(), state.name());
    tb_log::check(!first.aborted, {when, ": the first access was cut"});
    tb_log::check(!first.error || core_side, {when, ": the first access got PSLVERR"});
    for (int count = 0; count < 400 && error; count++) env.apb.read(REG_INTR_ENABLE, value, error);
    tb_log::check(!error, {when, ": no access completed after the reset"});
    tb_log::check(value == (first.error ? old_value : first.wdata), $sformatf(
                  "%s: INTR_ENABLE 0x%02h after a first write of 0x%02h with PSLVERR %0b, 0x%02h before",
                  when,
                  value,
                  first.wdata,
                  first.error,
                  old_value
                  ));
    tb_log::info(
        $sformatf(
        "%s: first access PSLVERR %0b after %0d wait states", when, first.error, first.wait_states
        ));
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
  endtask

  // Codes as the core reset left them, the set points and the live FSP
  // kept, and the configuration set up again by firmware
  task after_core_reset(string when, code_set_t expected, int stored);
    longint limit = env.cycle + 3000;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt || env.vif.ctrlupd_req))
      env.wait_cycles(1);
    env.wait_cycles(4);
    void'(compare_codes(expected, when));
    tb_log::check(
        !env.vif.trn_req && !env.vif.phyupd_req && !env.vif.ctrlupd_ack && env.vif.intr == '0,
        $sformatf("%s: control outputs not idle", when));
    check_fsp_status(when, stored);
    env.apb.read_expect(REG_LOCK, 32'h0, {when, ": LOCK"});
    program_small_profile();
    build_tracking_table();
  endtask

  // Every set point the block holds loads its saved codes and windows
  // bit-exact. A switch to one it does not hold keeps the live codes and
  // sets FSP_UNTRAINED. The live set point comes last.
  task check_saved_sets(string when);
    int live = env.ctrl.live_fsp;
    int order[2] = '{(live == 0) ? 1 : 0, live};
    check_fsp_status(when);
    foreach (order[i]) begin
      int fsp = order[i];
      if (fsp_known[fsp]) begin
        switch_to(fsp);
        void'(compare_codes(fsp_codes[fsp], $sformatf("%s: set point %0d loaded", when, fsp)));
        compare_windows(fsp_windows[fsp], $sformatf("%s: set point %0d loaded", when, fsp));
      end else begin
        code_set_t kept = snapshot();
        logic [31:0] value;
        env.apb.write_ok(REG_INTR_STATE, 32'h1F);
        switch_to(fsp);
        env.apb.read_ok(REG_INTR_STATE, value);
        tb_log::check(value[INTR_FSP_UNTRAINED], $sformatf(
                      "%s: switch to invalid set point %0d without FSP_UNTRAINED", when, fsp));
        void'(compare_codes(kept, $sformatf("%s: switch to invalid set point %0d", when, fsp)));
      end
    end
  endtask

  // TRAINING
  task reset_in_training(reset_domain_e domain);
    eye_result_t expected;
    apb_access_t first;
    bit done;
    bit failed;
    default_eyes(0);
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    tb_log::check(expected.passed, "the reference fails the training that the reset meets");
    plan_read_eye(expected, domain == DOMAIN_CORE, flows.train_start);
    if (domain == DOMAIN_CORE) env.sb.relax_plan();
    env.start_sequence(flows.train_start);
    wait_for_state(STATE_TRAINING, 2000);
    env.wait_cycles(rand_range(int'(train_cycles / 8), int'(train_cycles / 2)));
    reset_domain(domain, STATE_TRAINING, first);
    check_first_access(domain, STATE_TRAINING, first);
    // The cut comes before the SAVE of the flow. A commit of the cut run is
    // undone by the reload of the kept bus, so the live set point's rows
    // are in place either way.
    if (domain == DOMAIN_CORE) begin
      after_core_reset("core reset in training", fsp_codes[env.ctrl.live_fsp], 1);
      return;
    end

    // The training goes on and saves. After an always-on reset it saves
    // into FSP 0, which is then the only valid set point.
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (!expected.passed) return;
    env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
    env.adopt_codes(expected, all_lanes);
    if (domain == DOMAIN_AON) forget_sets();
    keep_saved_live($sformatf("training after the %s reset", domain.name()));
    retrained = 1'b1;
  endtask

  // SAVE
  // The live set differs from the saved rows of the live FSP. Without a
  // core reset the SAVE completes. After a core reset the set point holds
  // all of the old or all of the new rows. An always-on reset is driven
  // with FSP 0 live, because the specification does not say which set
  // point a SAVE under way writes once the reset has made FSP 0 live.
  task reset_in_save(reset_domain_e domain);
    eye_result_t expected;
    apb_access_t first;
    code_set_t new_set;
    window_set_t new_windows;
    frame_item_t items[$];
    logic [31:0] value;
    bit done;
    bit failed;
    int live;
    int other;
    if (domain == DOMAIN_AON && env.ctrl.live_fsp != 0) switch_to(0);
    live  = env.ctrl.live_fsp;
    other = (live == 0) ? 1 : 0;
    default_eyes(0);
    run_read_eye(all_ranks, all_lanes, 3, expected);
    tb_log::check(expected.passed, "the reference fails the read eye of the new live set");
    new_set = snapshot();
    read_windows(new_windows);
    tb_log::check(!same_codes(fsp_codes[live], new_set), "the new live set equals the saved one");

    env.table_.place(TBL_DEPTH - 2, env.table_.base(STEP_SAVE, 0, 0));
    env.table_.place(TBL_DEPTH - 1, tbl_entry_t'('0));
    env.table_.load(env.apb);
    env.sb.expect_frames(items);
    env.start_sequence(TBL_DEPTH - 2);
    wait_for_state(STATE_SAVE, 3000);
    env.wait_cycles(rand_range(0, 2 * build.num_ranks * NUM_LANES));
    reset_domain(domain, STATE_SAVE, first);
    check_first_access(domain, STATE_SAVE, first);

    case (domain)
      DOMAIN_CORE: begin
        // The SAVE entry made no commit, so the kept bus reloads nothing and
        // the live set stays the new one. The stored flag tells whether the
        // SAVE ended.
        after_core_reset("core reset in a SAVE", new_set, -1);
        env.apb.read_ok(REG_FSP_STATUS, value);
        switch_to(other);
        switch_to(live);
        tb_log::check(value[9] == same_codes(snapshot(), new_set), $sformatf(
                      "core reset in a SAVE: FSP_STATUS 0x%08h, set point %0d holds the %s rows",
                      value,
                      live,
                      same_codes(
                          snapshot(), new_set
                      ) ? "new" : "old"
                      ));
        if (same_codes(snapshot(), new_set)) begin
          fsp_codes[live]   = new_set;
          fsp_windows[live] = new_windows;
        end
        tb_log::info($sformatf(
                     "core reset in a SAVE: set point %0d holds the %s rows",
                     live,
                     same_codes(
                         snapshot(), new_set
                     ) ? "new" : "old"
                     ));
      end
      DOMAIN_APB: begin
        env.wait_sequence_end(done, failed);
        tb_log::check(done && !failed, "SAVE cut by an APB reset did not end with SEQ_DONE");
        fsp_codes[live]   = new_set;
        fsp_windows[live] = new_windows;
        check_fsp_status("SAVE after an APB reset", 1);
        build_tracking_table();
      end
      default: begin
        env.wait_sequence_end(done, failed);
        tb_log::check(done && !failed, "SAVE met by an always-on reset did not end with SEQ_DONE");
        env.apb.read_ok(REG_FSP_STATUS, value);
        forget_sets();
        // The reset began inside the SAVE, which writes its rows again after
        // the reset and sets the valid bit (Specification, Set points and
        // retention, SAVE).
        tb_log::check(value[4], $sformatf(
                      "always-on reset inside a SAVE of set point 0: FSP_STATUS 0x%08h", value));
        fsp_known[0]   = 1'b1;
        fsp_codes[0]   = new_set;
        fsp_windows[0] = new_windows;
        tb_log::info($sformatf("always-on reset in a SAVE: FSP_STATUS 0x%08h", value));
        check_fsp_status("SAVE after an always-on reset");
        build_tracking_table();
      end
    endcase
  endtask

  // SET-POINT SWITCH
  // A core reset keeps the switch acknowledge, and the switch runs again
  // after it, so the target ends up live either way. The write-back of the
  // old set point writes what it holds already. For an always-on reset the specification gives no order against the
  // swap, so the live codes must be one whole set and no set point valid.
  task reset_in_switch(reset_domain_e domain);
    int live = env.ctrl.live_fsp;
    int target = (live == 0) ? 1 : 0;
    apb_access_t first;
    logic [31:0] value;
    longint limit;
    env.ctrl.force_fsp = target;
    env.ctrl.force_ctrlupd = 1'b1;
    wait_for_state(STATE_SWITCH, 3000);
    env.wait_cycles(rand_range(0, 16));
    reset_domain(domain, STATE_SWITCH, first);
    check_first_access(domain, STATE_SWITCH, first);
    limit = env.cycle + 3000;
    while (env.cycle < limit && env.vif.ctrlupd_req) env.wait_cycles(1);
    env.wait_cycles(4);
    env.apb.read_ok(REG_FSP_STATUS, value);

    case (domain)
      // The acknowledge is kept through the reset, and the switch runs
      // again, so the target's rows are in place
      DOMAIN_CORE: begin
        tb_log::check(value[1:0] == target, $sformatf(
                      "core reset in a switch from %0d to %0d: FSP_STATUS 0x%08h",
                      live,
                      target,
                      value
                      ));
        after_core_reset("core reset in a switch", fsp_codes[target], 1);
        compare_windows(fsp_windows[target], "core reset in a switch");
      end
      DOMAIN_APB: begin
        tb_log::check(value[1:0] == target, $sformatf(
                      "switch to %0d met by an APB reset: FSP_STATUS 0x%08h", target, value));
        void'(compare_codes(fsp_codes[target], "switch met by an APB reset"));
        compare_windows(fsp_windows[target], "switch met by an APB reset");
      end
      default: begin
        bit loaded = same_codes(snapshot(), fsp_codes[target]);
        tb_log::check(value[1:0] == 0 || value[1:0] == target, $sformatf(
                      "switch to %0d met by an always-on reset: FSP_STATUS 0x%08h", target, value));
        tb_log::info(
            $sformatf(
            "always-on reset in a switch: FSP_STATUS 0x%08h, target codes loaded %0b", value, loaded
            ));
        if (!loaded)
          void'(compare_codes(
              fsp_codes[live], "switch met by an always-on reset, neither set in place"
          ));
        forget_sets();
        env.ctrl.live_fsp = value[1:0];
        env.ref_.live_fsp = value[1:0];
      end
    endcase
  endtask

  // OSCILLATOR ROUND AND RE-MEASURE
  // With no drift every count equals its baseline and the nudge distance
  // of 15 covers the centering error, so tracking moves no code. The reset
  // falls in the oscillator read sub-sequence or in the re-measure. Without
  // a core reset the sub-sequence ends normally, and a re-measure replaces
  // the live read windows, which a write-back then saves.
  task reset_in_tracking(reset_domain_e domain, bit remeasure);
    code_set_t prior = snapshot();
    int flow = remeasure ? flows.remeasure : flows.osc_read;
    int unsigned started = env.monitor.plans_started.exists(
        flow
    ) ? env.monitor.plans_started[flow] : 0;
    apb_access_t first;
    longint limit;
    // The run time covers the 256-cycle run that the start sub-sequence
    // asks of the DRAM. A shorter one reads the count registers before the
    // run ends, which still hold 0 in the first round after training, and
    // the due round takes that as the baseline.
    osc_interval = 1024;
    osc_run = 320;
    program_tracking(1'b0, 1'b1, 1'b0);
    if (remeasure) program_nudge(1500, 15);
    limit = env.cycle + 40_000;
    while (env.cycle < limit && !(env.monitor.plans_started.exists(
        flow
    ) && env.monitor.plans_started[flow] > started))
      env.wait_cycles(1);
    tb_log::check(env.cycle < limit, $sformatf("the flow at entry %0d did not start", flow));
    env.wait_cycles(rand_range(0, remeasure ? 120 : 16));
    reset_domain(domain, STATE_TRACKING, first);
    check_first_access(domain, STATE_TRACKING, first);
    // The sub-sequence makes no training commit, so the kept bus reloads
    // nothing. A re-measure commit before the reset has replaced the live
    // read windows, which the next switch writes back.
    if (domain == DOMAIN_CORE) begin
      after_core_reset(remeasure ? "core reset in a re-measure" : "core reset in a round", prior, 1);
      if (remeasure) read_windows(fsp_windows[env.ctrl.live_fsp]);
      return;
    end

    if (remeasure) program_nudge(0, 1);
    program_tracking(1'b0, 1'b0, 1'b0);
    limit = env.cycle + 50_000;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt || env.vif.phyupd_req
                                 || env.vif.phyupd_ack || env.vif.ctrlupd_req))
      env.wait_cycles(1);
    env.wait_cycles(8);
    void'(compare_codes(prior, $sformatf("tracking after the %s reset", domain.name())));
    if (domain == DOMAIN_AON) forget_sets();
    else if (remeasure) read_windows(fsp_windows[env.ctrl.live_fsp]);
  endtask

  // COLLAPSE SAVE
  // A core reset leaves the retention flag clear and restores nothing.
  // Otherwise the save completes, written again after an always-on reset,
  // the retention flag is set at its end, and the collapse restores the
  // live set bit-exact.
  task reset_in_collapse_save(reset_domain_e domain);
    code_set_t prior = snapshot();
    window_set_t windows;
    logic [31:0] seq_cfg;
    logic [31:0] value;
    apb_access_t first;
    longint limit;
    int refused;
    int stored;
    read_windows(windows);
    env.apb.read_ok(REG_SEQ_CFG, seq_cfg);
    request_collapse();
    wait_for_state(STATE_COLLAPSE_SAVE, 3000);
    env.wait_cycles(rand_range(0, 12));
    reset_domain(domain, STATE_COLLAPSE_SAVE, first);
    check_first_access(domain, STATE_COLLAPSE_SAVE, first);
    if (domain == DOMAIN_CORE) begin
      env.ctrl.lp_hold_manual = 1'b0;
      after_core_reset("core reset in a collapse save", prior, 1);
      return;
    end

    limit = env.cycle + 3000;
    while (env.cycle < limit && !env.vif.lp_ack) env.wait_cycles(1);
    tb_log::check(env.vif.lp_ack, $sformatf(
                  "collapse save met by an %s reset never acknowledged", domain.name()));
    // The reset began inside the save, so the save is written again after
    // it and the flag is set at the acknowledge (Specification, Set points
    // and retention, Collapse save).
    if (domain == DOMAIN_AON) forget_sets();
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::info($sformatf("collapse save met by an %s reset: FSP_STATUS 0x%08h at the acknowledge",
                           domain.name(), value));
    // An always-on reset clears the stored flag, and the save keeps it
    // clear for the restore to bring back (Specification, Set points and
    // retention, Live set stored and Restore).
    stored = (domain == DOMAIN_AON) ? 0 : 1;
    check_fsp_status($sformatf("collapse save after the %s reset", domain.name()), stored, 1);
    env.wait_cycles(rand_range(5, 50));
    collapse_reset(rand_range(14, 40));
    restore(1'b1, seq_cfg, prior, refused);
    limit = env.cycle + 2000;
    while (env.cycle < limit && env.vif.ctrlupd_req) env.wait_cycles(1);
    void'(compare_codes(prior, $sformatf("restore after the %s reset in its save", domain.name())));
    env.monitor.restoring = 1'b0;
    compare_windows(windows, $sformatf("restore after the %s reset in its save", domain.name()));
    check_fsp_status("after the restore", stored);
  endtask

  // RESTORE
  // A core reset starts the restore again and an APB reset leaves it
  // running, so both end with the live set restored bit-exact. For an
  // always-on reset the specification does not say whether the restore
  // goes on, so the codes must be all restored or all at reset values.
  task reset_in_restore(reset_domain_e domain);
    window_set_t windows;
    logic [31:0] seq_cfg;
    apb_access_t first;
    longint limit;
    bit acked;
    bit restored;
    env.apb.read_ok(REG_SEQ_CFG, seq_cfg);
    read_windows(windows);
    collapse(1'b0, rand_range(14, 40), acked);
    env.vif.rst_n = 1'b1;
    env.sb.core_reset();
    env.vif.lp_req = 1'b0;
    env.ctrl.lp_hold_manual = 1'b0;
    wait_for_state(STATE_RESTORE, 200);
    env.wait_cycles(rand_range(0, 16));
    reset_domain(domain, STATE_RESTORE, first);
    check_first_access(domain, STATE_RESTORE, first);
    limit = env.cycle + 2000;
    while (env.cycle < limit && env.coverage.state == STATE_RESTORE) env.wait_cycles(1);
    env.wait_cycles(4);
    env.monitor.restoring = 1'b0;

    restored = same_codes(snapshot(), lp_ack_codes);
    if (domain == DOMAIN_AON) begin
      tb_log::info($sformatf("always-on reset in a restore: codes restored %0b", restored));
      forget_sets();
      if (!restored) begin
        check_reset_ports("always-on reset in a restore, nothing restored");
        env.ref_.power_on_reset();
        foreach (env.profiles[p]) env.profiles[p] = default_profile();
        foreach (env.ctrl.trained[r, l]) env.ctrl.trained[r][l] = 1'b0;
        check_fsp_status("always-on reset in a restore", 0);
        program_small_profile();
        build_tracking_table();
        return;
      end
    end
    void'(compare_codes(lp_ack_codes, $sformatf("restore met by an %s reset", domain.name())));
    compare_windows(windows, $sformatf("restore met by an %s reset", domain.name()));
    env.apb.read_expect(REG_SEQ_CFG, seq_cfg, "SEQ_CFG after the restore");
    check_fsp_status($sformatf("restore met by an %s reset", domain.name()),
                     (domain == DOMAIN_AON) ? -1 : 1);
  endtask
endclass
