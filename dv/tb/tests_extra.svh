// FURTHER TOP-LEVEL TESTS

// Hidden device state that belongs to one set point besides its eyes
typedef struct {
  int ca_center[MAX_RANKS][NUM_CHANNELS];
  int ca_half_width[MAX_RANKS][NUM_CHANNELS];
  int wck_skew[MAX_RANKS][NUM_LANES];
  int preamble_edge[MAX_RANKS][NUM_LANES];
  int read_latency[MAX_RANKS][NUM_LANES];
  int wvref_best[MAX_RANKS][NUM_LANES];
  int wvref_slope[MAX_RANKS][NUM_LANES];
  logic [7:0] wvref_low[MAX_RANKS][NUM_CHANNELS];
  logic [7:0] wvref_high[MAX_RANKS][NUM_CHANNELS];
} device_state_t;

class extra_tests extends fsp_tests;
  device_state_t devices[NUM_FSP];

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"fsp_switch_all_codes", "wr_eye_split", "train_abort_reload",
                        "save_core_reset", "reset_aon", "lock_traffic", "fsp_collapse_all_codes"};
  endfunction

  static task run(tb_env env, string name);
    extra_tests tests = new(env);
    case (name)
      "fsp_switch_all_codes": tests.test_fsp_switch_all_codes();
      "wr_eye_split": tests.test_wr_eye_split();
      "train_abort_reload": tests.test_train_abort_reload();
      "save_core_reset": tests.test_save_core_reset();
      "reset_aon": tests.test_reset_aon();
      "lock_traffic": tests.test_lock_traffic();
      "fsp_collapse_all_codes": tests.test_fsp_collapse_all_codes();
      default: tb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // HELPERS
  function void save_device(int fsp);
    devices[fsp].ca_center = env.phy.ca_center;
    devices[fsp].ca_half_width = env.phy.ca_half_width;
    devices[fsp].wck_skew = env.phy.wck_skew;
    devices[fsp].preamble_edge = env.phy.preamble_edge;
    devices[fsp].read_latency = env.phy.read_latency;
    devices[fsp].wvref_best = env.phy.wvref_best;
    devices[fsp].wvref_slope = env.phy.wvref_slope;
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        devices[fsp].wvref_low[r][c]  = env.dram[r].mode_reg[c][LP5X_MR_WVREF_LO];
        devices[fsp].wvref_high[r][c] = env.dram[r].mode_reg[c][LP5X_MR_WVREF_HI];
      end
    end
  endfunction

  // The DRAM keeps its own mode registers per set point
  function void load_device(int fsp);
    env.phy.ca_center = devices[fsp].ca_center;
    env.phy.ca_half_width = devices[fsp].ca_half_width;
    env.phy.wck_skew = devices[fsp].wck_skew;
    env.phy.preamble_edge = devices[fsp].preamble_edge;
    env.phy.read_latency = devices[fsp].read_latency;
    env.phy.wvref_best = devices[fsp].wvref_best;
    env.phy.wvref_slope = devices[fsp].wvref_slope;
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        env.dram[r].mode_reg[c][LP5X_MR_WVREF_LO] = devices[fsp].wvref_low[r][c];
        env.dram[r].mode_reg[c][LP5X_MR_WVREF_HI] = devices[fsp].wvref_high[r][c];
      end
    end
  endfunction

  // A sequence of one SAVE entry, placed at the end of the table. Returns
  // the cycles from the grant to the fall of o_trn_req.
  task save_live_set(output longint held_cycles);
    frame_item_t items[$];
    logic [31:0] value;
    int index = TBL_DEPTH - 2;
    bit done;
    bit failed;
    env.table_.place(index, env.table_.base(STEP_SAVE, 0, 0));
    env.table_.place(index + 1, tbl_entry_t'('0));
    env.table_.load(env.apb);
    env.sb.expect_frames(items);
    env.start_sequence(index);
    env.wait_sequence_end(done, failed);
    held_cycles = env.sb.trn_req_fall_cycle - env.sb.trn_gnt_rise_cycle;
    tb_log::check(done && !failed, "SAVE sequence did not end with SEQ_DONE");
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[1:0] == env.ctrl.live_fsp && value[4+env.ctrl.live_fsp] && value[9],
                  $sformatf(
                  "FSP_STATUS 0x%08h after a SAVE of set point %0d", value, env.ctrl.live_fsp));
  endtask

  function bit same_codes(code_set_t a, code_set_t b);
    for (int r = 0; r < build.num_ranks; r++) begin
      if (a.rd_code[r] !== b.rd_code[r] || a.wr_code[r] !== b.wr_code[r]
          || a.rd_vref[r] !== b.rd_vref[r] || a.gate_code[r] !== b.gate_code[r]
          || a.rd_lat[r] !== b.rd_lat[r] || a.wck_code[r] !== b.wck_code[r]
          || a.ca_code[r] !== b.ca_code[r])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every kind of code port must differ somewhere between two sets, or a
  // compare after a switch between them could not see a missed load
  function void check_sets_differ(code_set_t a, code_set_t b, string what);
    int differ[7];
    string names[7] = '{
        "read code",
        "write code",
        "read Vref",
        "gate code",
        "read latency",
        "WCK code",
        "CA code"
    };
    foreach (differ[k]) differ[k] = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (a.rd_code[r][p] != b.rd_code[r][p]) differ[0]++;
        if (a.wr_code[r][p] != b.wr_code[r][p]) differ[1]++;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (a.rd_vref[r][l] != b.rd_vref[r][l]) differ[2]++;
        if (a.gate_code[r][l] != b.gate_code[r][l]) differ[3]++;
        if (a.rd_lat[r][l] != b.rd_lat[r][l]) differ[4]++;
        if (a.wck_code[r][l] != b.wck_code[r][l]) differ[5]++;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) if (a.ca_code[r][c] != b.ca_code[r][c]) differ[6]++;
    end
    foreach (differ[k]) begin
      tb_log::check(differ[k] > 0, $sformatf("%s: every %s is the same in both sets", what, names[k]
                    ));
    end
  endfunction

  // SWITCH WITH EVERY CODE PORT IN USE
  // Both set points are trained with every step on a device of their own
  // and saved, so every code port differs between them. Each switch is
  // timed from the grant to the last code change and compared bit-exact.
  task test_fsp_switch_all_codes();
    logic [31:0] cycles;
    logic [31:0] value;
    longint held;
    env.attach_drift();
    setup_training(0);
    train_all(all_ranks, all_lanes, cycles);
    save_live_set(held);
    fsp_codes[0] = snapshot();
    read_windows(fsp_windows[0]);
    save_device(0);
    env.eyes.save(0, env.ctrl.trained);
    live_traffic(3000);

    switch_to(1);
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_FSP_UNTRAINED],
                  "switch to an untrained set point without FSP_UNTRAINED");
    void'(compare_codes(fsp_codes[0], "after the switch to an untrained set point"));

    env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
    default_eyes(0);
    default_write_eyes(env.profiles[PROFILE_WR_EYE]);
    train_all(all_ranks, all_lanes, cycles);
    save_live_set(held);
    fsp_codes[1] = snapshot();
    read_windows(fsp_windows[1]);
    save_device(1);
    env.eyes.save(1, env.ctrl.trained);
    check_sets_differ(fsp_codes[0], fsp_codes[1], "set points 0 and 1");

    for (int round = 0; round < 4; round++) begin
      int fsp = (round % 2 == 0) ? 0 : 1;
      timed_switch(fsp);
      load_device(fsp);
      live_traffic(3000);
    end
    $display("SWITCH CYCLES MAX %0d", max_switch_cycles);
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed after the switches");
  endtask

  // POWER COLLAPSE WITH EVERY CODE PORT IN USE
  // Every step trained, so no code port sits at its reset value, then a
  // collapse with locked random configuration. Every code, window,
  // configuration register and the lock must come back, and traffic must
  // run on the restored codes.
  task test_fsp_collapse_all_codes();
    logic [31:0] config_values[$];
    logic [31:0] cycles;
    code_set_t prior;
    code_set_t reset_set;
    window_set_t windows;
    longint limit;
    bit acked;
    int refused;
    env.attach_drift();
    setup_training(0);
    train_all(all_ranks, all_lanes, cycles);
    live_traffic(3000);
    program_random_configuration(config_values);
    env.apb.write_ok(REG_LOCK, 32'h1);
    prior = snapshot();
    read_windows(windows);
    reset_set = prior;
    foreach (reset_set.rd_vref[r, l]) reset_set.rd_vref[r][l] = 7'd64;
    foreach (reset_set.rd_code[r, p]) begin
      reset_set.rd_code[r][p] = '0;
      reset_set.wr_code[r][p] = '0;
    end
    foreach (reset_set.gate_code[r, l]) begin
      reset_set.gate_code[r][l] = '0;
      reset_set.rd_lat[r][l] = '0;
      reset_set.wck_code[r][l] = '0;
    end
    foreach (reset_set.ca_code[r, c]) reset_set.ca_code[r][c] = '0;
    check_sets_differ(prior, reset_set, "trained set and reset values");

    collapse(1'b0, rand_range(20, 60), acked);
    restore(1'b1, config_values[0], prior, refused);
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

    live_traffic(5000);
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed on the restored codes");
  endtask

  // TWO-REGION WRITE EYE
  // Wide write eyes over codes 0 to 248, each split off center by a
  // persistent hole on one coarse point. The reference must see two runs
  // on the split pins, the block must center on the wider run, and
  // RES_RD_WIN bit 24 must keep the read eye's flag.
  task test_wr_eye_split();
    step_outcome_t outcome;
    profile_cfg_t profile = default_profile();
    bit read_flag[MAX_RANKS][NUM_PINS];
    int hole_pin[MAX_RANKS][NUM_LANES];
    int split = 0;
    setup_training(0);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.passed, "the reference expected the read eye to pass");
    read_flag = eye.two_region;

    profile.delay_count = 32;
    env.program_profile(PROFILE_WR_EYE, profile);
    env.phy.randomize_write_eyes(0, 248, 30, 40, 40, 84);
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int pin = lane * PINS_PER_LANE + rand_range(0, PINS_PER_LANE - 1);
        int offset = rand_range(10, 20) * (($urandom_range(0, 1) == 0) ? -1 : 1);
        int position = (env.phy.center_of(TIMING_WR, r, pin) + offset + 4) / 8;
        env.phy.set_write_hole(r, pin, HOLE_PERSISTENT, 8 * position - 1, 8 * position + 1);
        hole_pin[r][lane] = pin;
      end
    end
    env.ref_.clear_visits();
    run_step(STEP_WR_EYE, all_ranks, all_lanes, outcome);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int lane = 0; lane < NUM_LANES; lane++)
      if (eye.two_region[r][hole_pin[r][lane]]) split++;
    end
    $display("WRITE EYE SPLIT PINS %0d", split);
    tb_log::check(
        outcome.passed && split >= build.num_ranks * NUM_LANES / 2, $sformatf(
        "two-region write setup: reference passed %0b with %0d split pins", outcome.passed, split));

    for (int r = 0; r < build.num_ranks; r++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [31:0] window;
        int pin = hole_pin[r][lane];
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(pin)});
        env.apb.read_ok(REG_RES_RD_WIN, window);
        tb_log::check(window[24] == read_flag[r][pin], $sformatf(
                      "rank %0d pin %0d RES_RD_WIN two-region flag %0b after the write eye, read eye %0b",
                      r,
                      pin,
                      window[24],
                      read_flag[r][pin]
                      ));
      end
    end
    if (outcome.passed) live_traffic(10000);
  endtask

  // ABORTED CHAIN WITH A RELOAD
  // Set point 0 is trained with every step and saved. A second chain on a
  // changed device commits CA, WCK, gate and latency and is aborted in its
  // read eye. The block must reload the saved set before the exit
  // sub-sequence, and a switch away and back must bring the same set.
  task test_train_abort_reload();
    int kinds[5] = '{STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE};
    step_outcome_t outcome;
    step_outcome_t outcomes[$];
    code_set_t stored;
    code_set_t before_abort;
    window_set_t stored_windows;
    logic [31:0] cycles;
    logic [31:0] value;
    longint held;
    longint limit;
    int trigger = rand_range(20, 600);
    int moved = 0;
    bit done;
    bit failed;
    env.attach_drift();
    setup_training(1);
    train_all(all_ranks, all_lanes, cycles);
    save_live_set(held);
    stored = snapshot();
    read_windows(stored_windows);

    env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
    default_eyes(1);
    default_write_eyes(env.profiles[PROFILE_WR_EYE]);
    env.table_.clear();
    flow_start = env.table_.train_all_flow(
        all_ranks,
        all_lanes,
        profile_of,
        bursts,
        data_latency,
        env.rdc_pattern,
        env.rdc_invert,
        step_index,
        vref_set_entry
    );
    set_vref_entry(vref_set_entry);
    env.table_.load(env.apb);

    // the prediction only sizes the plan, the committed set stays
    env.ref_.save_live();
    env.ref_.op_wvref = env.ref_.live_wvref;
    foreach (kinds[n]) begin
      predict(kinds[n], all_ranks, all_lanes, step_index[n], outcome);
      if (kinds[n] == STEP_RD_EYE) begin
        outcome.passed = 1'b0;
        outcome.cause  = CAUSE_ABORT_FW;
      end
      outcomes.push_back(outcome);
    end
    env.ref_.restore_live();
    env.ref_.op_override = 1'b1;
    plan_flow(flow_start, outcomes, 1'b1);
    env.start_sequence(flow_start);
    limit = env.cycle + 1_500_000;
    while (env.cycle < limit && !(env.sb.last_entry == step_index[4] && env.sb.reads_in_entry >= trigger)
           && !env.vif.intr[INTR_SEQ_DONE] && !env.vif.intr[INTR_SEQ_ERROR])
      env.wait_cycles(1);
    before_abort = snapshot();
    env.apb.write_ok(REG_CTRL, 32'h2);
    env.wait_sequence_end(done, failed);
    tb_log::check(failed && !done, "abort in the read eye did not end the chain with SEQ_ERROR");
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == CAUSE_ABORT_FW && value[14:8] == step_index[4], $sformatf(
                  "ERR_INFO 0x%08h after the abort, expected cause %0d entry %0d",
                  value,
                  CAUSE_ABORT_FW,
                  step_index[4]
                  ));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[2] && value[21:16] == 6'b001111, $sformatf(
                  "STATUS 0x%08h after the abort, expected aborted and four passed steps", value));

    // the four commits of the chain must have reached the ports
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (before_abort.gate_code[r][l] != stored.gate_code[r][l]) moved++;
        if (before_abort.wck_code[r][l] != stored.wck_code[r][l]) moved++;
        if (before_abort.rd_lat[r][l] != stored.rd_lat[r][l]) moved++;
      end
      for (int c = 0; c < NUM_CHANNELS; c++)
      if (before_abort.ca_code[r][c] != stored.ca_code[r][c]) moved++;
    end
    tb_log::check(moved > 0,
                  "the chain committed nothing before the abort, the reload is not seen");

    void'(compare_codes(stored, "after the abort, saved set reloaded"));
    compare_windows(stored_windows, "after the abort, saved set reloaded");
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[9], $sformatf(
                  "FSP_STATUS 0x%08h after the reload lacks the stored flag", value));

    switch_to(1);
    void'(compare_codes(stored, "after a switch to an untrained set point"));
    switch_to(0);
    void'(compare_codes(stored, "saved set point loaded again after the aborted chain"));
    compare_windows(stored_windows, "saved set point loaded again after the aborted chain");
  endtask

  // CORE RESET IN A SAVE
  // Set point 0 holds set A, the live set is B. A core reset cut into a
  // SAVE of B must leave set point 0 valid with all of A or all of B,
  // as a switch away and back shows. The live set B is kept through the
  // reset, since the SAVE run made no commit to reload, and the stored flag
  // tells whether the SAVE ended.
  task test_save_core_reset();
    eye_result_t expected;
    code_set_t old_set;
    code_set_t new_set;
    code_set_t seen;
    window_set_t old_windows;
    window_set_t new_windows;
    window_set_t seen_windows;
    logic [31:0] value;
    longint held;
    int outcome_new = 0;
    setup_tracking_env();
    build_tracking_table();
    train_fsp(0, 0);
    save_live_set(held);
    $display("SAVE CYCLES FROM THE GRANT %0d", held);
    tb_log::check(held > 4, $sformatf("SAVE sequence held the bus %0d cycles", held));
    old_set = fsp_codes[0];
    old_windows = fsp_windows[0];

    // three cuts spread over the SAVE, one at its end, and one reset after
    // it that must find the new set
    for (int attempt = 0; attempt < 5; attempt++) begin
      int delay = (attempt < 3) ? rand_range(
          attempt * held / 3, (attempt + 1) * held / 3
      ) : ((attempt == 3) ? rand_range(
          held - 3, held
      ) : held + 20);
      default_eyes(0);
      run_read_eye(all_ranks, all_lanes, 3, expected);
      tb_log::check(expected.passed, "the reference fails the read eye of the new set");
      new_set = snapshot();
      read_windows(new_windows);
      tb_log::check(!same_codes(old_set, new_set), "the new live set equals the saved one");

      // SAVE of the new set, cut by a core reset
      env.table_.place(TBL_DEPTH - 2, env.table_.base(STEP_SAVE, 0, 0));
      env.table_.place(TBL_DEPTH - 1, tbl_entry_t'('0));
      env.table_.load(env.apb);
      begin
        frame_item_t items[$];
        env.sb.expect_frames(items);
      end
      env.start_sequence(TBL_DEPTH - 2);
      begin
        longint limit = env.cycle + 20_000;
        while (env.cycle < limit && !env.vif.trn_gnt && !env.vif.intr[INTR_SEQ_DONE])
        env.wait_cycles(1);
        tb_log::check(env.vif.trn_gnt, "the SAVE had ended before the reset could cut it");
      end
      env.wait_cycles(delay);
      tb_log::info($sformatf("core reset %0d cycles after the grant of a SAVE of %0d", delay, held
                   ));
      env.core_reset(30);
      first_access("a core reset in a SAVE");
      begin
        longint limit = env.cycle + 2000;
        while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
      end
      env.apb.read_ok(REG_FSP_STATUS, value);
      tb_log::check(value[4], $sformatf(
                    "FSP_STATUS 0x%08h after a core reset in a SAVE of set point 0", value));
      env.ctrl.live_fsp = value[1:0];
      env.init_block();
      void'(compare_codes(new_set, "after a core reset in a SAVE"));

      // a stored live set is the new one, so set point 0 loads as saved
      switch_to(1);
      switch_to(0);
      seen = snapshot();
      read_windows(seen_windows);
      tb_log::check(value[9] == same_codes(seen, new_set), $sformatf(
                    "FSP_STATUS 0x%08h after a core reset in a SAVE, set point 0 new %0b",
                    value,
                    same_codes(
                        seen, new_set
                    )));
      if (attempt == 4)
        tb_log::check(same_codes(seen, new_set), "set point 0 lost a SAVE that had ended");
      if (same_codes(seen, new_set)) begin
        outcome_new++;
        compare_windows(new_windows, "set point 0 holds the new codes");
        old_set = new_set;
        old_windows = new_windows;
      end else begin
        void'(compare_codes(
            old_set, "set point 0 after a core reset in a SAVE, neither old nor new"
        ));
        compare_windows(old_windows, "set point 0 holds the old codes");
      end
    end
    $display("SAVES KEPT NEW %0d OF 5", outcome_new);
  endtask

  // ALWAYS-ON RESET ALONE
  // In traffic on set point 1 with both set points trained: the valid bits,
  // the live FSP and the flags go to their reset values, the codes and the
  // traffic go on, and set point 1 is untrained from then on.
  task test_reset_aon();
    code_set_t prior;
    logic [31:0] value;
    bit error;
    setup_tracking_env();
    build_tracking_table();
    train_fsp(0, 0);
    train_fsp(1, 0);
    env.ctrl.traffic_percent = 40;
    random_controller(1'b0);
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
    env.wait_cycles(3000);

    // no controller update around the reset, since the live FSP changes under it
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    while (env.vif.ctrlupd_req) env.wait_cycles(1);
    prior = snapshot();
    env.vif.aon_rst_n = 1'b0;
    env.wait_cycles(16);
    env.vif.aon_rst_n = 1'b1;

    // the core and the bridge were not reset, so the first access is normal
    env.apb.read(REG_FSP_STATUS, value, error);
    tb_log::check(
        !error && value[9:0] == 10'h000, $sformatf(
        "first access after an always-on reset: PSLVERR %0b FSP_STATUS 0x%08h", error, value));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[25:24] == 2'd0 && value[31:28] == 4'd0, $sformatf(
                  "STATUS 0x%08h after an always-on reset", value));
    void'(compare_codes(prior, "right after an always-on reset in traffic"));
    env.ctrl.live_fsp = 0;
    random_controller(1'b0);
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
    begin
      int unsigned beats = env.sb.live_beats_checked;
      env.wait_cycles(5000);
      tb_log::check(env.sb.live_beats_checked > beats + 100 && env.sb.live_beats_bad == 0,
                    $sformatf(
                    "traffic after an always-on reset: %0d beats checked, %0d wrong",
                    env.sb.live_beats_checked - beats,
                    env.sb.live_beats_bad
                    ));
    end
    env.ctrl.traffic_percent = 0;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.wait_cycles(200);
    void'(compare_codes(prior, "after traffic following an always-on reset"));

    // set point 1 lost its valid bit, so a switch to it keeps the live codes
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    switch_to(1);
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_FSP_UNTRAINED],
                  "switch after an always-on reset without FSP_UNTRAINED");
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[1:0] == 2'd1 && value[7:4] == 4'd0, $sformatf(
                  "FSP_STATUS 0x%08h after the switch", value));
    void'(compare_codes(prior, "after a switch to a set point cleared by the always-on reset"));
  endtask

  // LOCK IN TRAFFIC
  // LOCK set while the controller reads and updates. Locked writes and
  // table writes are refused, and the traffic, its checks and the codes go
  // on as before.
  task test_lock_traffic();
    eye_result_t expected;
    code_set_t prior;
    logic [31:0] value;
    int unsigned beats;
    bit error;
    setup_block();
    default_eyes(1);
    run_read_eye(all_ranks, all_lanes, 3, expected);
    tb_log::check(expected.passed,
                  "the reference fails the read eye, lock in traffic not reachable");
    random_controller(1'b0);
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
    env.ctrl.traffic_percent = 40;
    env.wait_cycles(1000);
    prior = snapshot();
    beats = env.sb.live_beats_checked;
    env.apb.write_ok(REG_LOCK, 32'h1);
    repeat (3) begin
      foreach (regs[i]) begin
        if (!regs[i].locked) continue;
        env.apb.read_ok(regs[i].address, value);
        env.apb.write(regs[i].address, ~value, error);
        tb_log::check(error, $sformatf("locked write to 0x%03h without PSLVERR", regs[i].address));
        env.apb.read_expect(regs[i].address, value, "locked register changed");
      end
      for (int word = 0; word < 4; word++) begin
        int index = rand_range(0, TBL_DEPTH - 1);
        env.apb.write(12'(REG_TABLE_BASE + 16 * index + 4 * word), $urandom, error);
        tb_log::check(error, "locked table write without PSLVERR");
      end
    end
    env.wait_cycles(3000);
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(200);
    tb_log::check(env.sb.live_beats_checked > beats + 100 && env.sb.live_beats_bad == 0, $sformatf(
                  "traffic under LOCK: %0d beats checked, %0d wrong",
                  env.sb.live_beats_checked - beats,
                  env.sb.live_beats_bad
                  ));
    void'(compare_codes(prior, "after locked writes in traffic"));
    for (int index = 0; index < TBL_DEPTH; index++) begin
      if (env.table_.entries[index] == '0 && $urandom_range(0, 7) != 0) continue;
      for (int word = 0; word < 4; word++) begin
        logic [127:0] bits = env.table_.entries[index];
        env.apb.read_expect(12'(REG_TABLE_BASE + 16 * index + 4 * word), bits[32*word+:32],
                            "table word after locked writes");
      end
    end
    env.apb.read_expect(REG_LOCK, 32'h1, "LOCK after the locked writes");
  endtask
endclass
