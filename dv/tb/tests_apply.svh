// CORE RESET ALONE AND BATCHING TESTS

// Every code port is compared with the set it must show. Ports may move
// only in a free cycle, and then only to that set.
class port_watch;
  virtual tb_dut_if vif;
  build_t build;
  code_set_t expected;
  code_set_t previous;
  bit running;
  bit free_now;  // set by the test in the cycles the rules let the ports move
  bit free_any;  // a kept bus may show any code until its release
  int change_limit;  // changes of one element allowed while free_any is set
  int changes[int];
  bit free_on_ack;  // a switch may load next_expected while o_ctrlupd_ack is high
  code_set_t next_expected;
  bit prev_ack;
  int unsigned cycles;
  int unsigned errors;  // elements that broke the rule
  int unsigned bad_cycles;  // cycles in which one did
  int unsigned moves;  // element changes seen
  string what = "code ports";

  function new(virtual tb_dut_if vif, build_t build);
    this.vif   = vif;
    this.build = build;
  endfunction

  function code_set_t ports();
    return port_codes(vif);
  endfunction

  // Element count of one kind: read code, write code, read Vref, gate,
  // latency, WCK, CA
  static function int kind_size(int kind);
    case (kind)
      0, 1: return NUM_PINS;
      6: return NUM_CHANNELS;
      default: return NUM_LANES;
    endcase
  endfunction

  static function string kind_name(int kind);
    case (kind)
      0: return "o_rd_code";
      1: return "o_wr_code";
      2: return "o_rd_vref";
      3: return "o_gate_code";
      4: return "o_rd_lat";
      5: return "o_wck_code";
      default: return "o_ca_code";
    endcase
  endfunction

  static function int element(code_set_t set, int kind, int r, int index);
    case (kind)
      0: return set.rd_code[r][index];
      1: return set.wr_code[r][index];
      2: return set.rd_vref[r][index];
      3: return set.gate_code[r][index];
      4: return set.rd_lat[r][index];
      5: return set.wck_code[r][index];
      default: return set.ca_code[r][index];
    endcase
  endfunction

  function void report(longint cycle, string message);
    tb_log::error($sformatf("cycle %0d: %s: %s", cycle, what, message));
  endfunction

  // One cycle. Outside a free cycle every element shows the expected set.
  // In a free cycle an element keeps its value or takes the expected one.
  function void step(longint cycle);
    code_set_t now = ports();
    int shown = 0;
    bit free = free_now || (free_on_ack && (vif.ctrlupd_ack || prev_ack));
    if (free_on_ack && vif.ctrlupd_ack) expected = next_expected;
    prev_ack = vif.ctrlupd_ack;
    cycles++;
    for (int kind = 0; kind < 7; kind++) begin
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int index = 0; index < kind_size(kind); index++) begin
          int seen = element(now, kind, r, index);
          int want = element(expected, kind, r, index);
          int last = element(previous, kind, r, index);
          if (seen != last) moves++;
          if (free_any && seen != last) begin
            int key = (kind * MAX_RANKS + r) * 128 + index;
            changes[key] = changes.exists(key) ? changes[key] + 1 : 1;
            if (changes[key] > change_limit && shown < 2 && bad_cycles < 12)
              report(cycle, $sformatf("%s[%0d][%0d] changed %0d times under the kept bus, to %0d",
                                      kind_name(kind), r, index, changes[key], seen));
            if (changes[key] > change_limit) begin
              errors++;
              shown++;
            end
          end
          if (seen == want || free_any) continue;
          if (free && seen == last) continue;
          errors++;
          if (shown < 2 && bad_cycles < 12)
            report(cycle, $sformatf(
                   "%s[%0d][%0d] shows %0d, expected %0d (previous cycle %0d, %s cycle, i_rst_n %0b, o_trn_req %0b i_trn_gnt %0b, i_phyupd_ack %0b o_ctrlupd_ack %0b)",
                   kind_name(kind), r, index, seen, want, last, free ? "free" : "fixed",
                   vif.rst_n, vif.trn_req, vif.trn_gnt, vif.phyupd_ack, vif.ctrlupd_ack));
          shown++;
        end
      end
    end
    if (shown > 0) bad_cycles++;
    previous = now;
  endfunction
endclass

class core_reset_tests extends extra_tests;
  localparam int SETTLE_CYCLES = 200;  // cycles the ports are watched before firmware acts
  localparam int ACK_LIMIT = 8;  // reset end to the acknowledge of an update offered then
  localparam int READ_TIMEOUT = 1024;  // SEQ_CFG after a core reset
  port_watch watch;
  code_set_t saved[NUM_FSP];
  window_set_t saved_windows[NUM_FSP];
  int reset_hold;
  longint reset_begin;  // first cycle with i_rst_n low
  longint reset_end;  // first cycle with i_rst_n high again
  int unsigned beats_at_reset;
  int update_fsp = -1;  // controller update raised in the cycle the reset ends

  function new(tb_env env);
    super.new(env);
    watch = new(env.vif, build);
  endfunction

  static function bit knows(string name);
    return name inside {"reset_core_live", "reset_core_cut_train", "reset_core_first_access"};
  endfunction

  // The controller is not reset with the block, so it keeps its
  // handshakes and its reads through every core reset of these tests
  static task run(tb_env env, string name);
    core_reset_tests tests = new(env);
    env.ctrl.run_through_reset = 1'b1;
    case (name)
      "reset_core_live": tests.test_reset_core_live();
      "reset_core_cut_train": tests.test_reset_core_cut_train();
      "reset_core_first_access": tests.test_reset_core_first_access();
      default: tb_log::error($sformatf("unknown core reset test %s", name));
    endcase
  endtask

  // HELPERS
  function code_set_t reset_set();
    code_set_t set;
    set.rd_code = '0;
    set.wr_code = '0;
    set.gate_code = '0;
    set.rd_lat = '0;
    set.wck_code = '0;
    set.ca_code = '0;
    foreach (set.rd_vref[r, l]) set.rd_vref[r][l] = 7'd64;
    return set;
  endfunction

  // Every step on both ranks and all lanes, then a SAVE into the live set
  // point. Every kind of code port must differ from its reset value
  // somewhere, so a port that falls back to it is seen.
  task train_and_save(int fsp);
    logic [31:0] cycles;
    longint held;
    logic [31:0] value;
    train_all(all_ranks, all_lanes, cycles);
    save_live_set(held);
    saved[fsp] = snapshot();
    read_windows(saved_windows[fsp]);
    save_device(fsp);
    env.eyes.save(fsp, env.ctrl.trained);
    check_sets_differ(saved[fsp], reset_set(), $sformatf("set point %0d and the reset values", fsp));
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::info($sformatf("set point %0d trained and saved, FSP_STATUS 0x%08h", fsp, value));
  endtask

  task start_watch(code_set_t expected, string what);
    watch.expected = expected;
    watch.previous = snapshot();
    watch.what = what;
    watch.free_now = 1'b0;
    watch.free_any = 1'b0;
    watch.free_on_ack = 1'b0;
    if (watch.running) return;
    watch.running = 1'b1;
    fork
      while (watch.running) begin
        env.wait_cycles(1);
        watch.step(env.cycle);
      end
    join_none
  endtask

  task stop_watch();
    watch.running = 1'b0;
    env.wait_cycles(2);
  endtask

  // A core reset with i_aon_rst_n high. The APB clock must see 4 cycles of
  // it while it runs (Clocks and resets), so it is stopped around a reset
  // shorter than that. The DRAM, the controller and the PHY keep running.
  // Returns in the first cycle with i_rst_n high.
  task core_reset_alone(int hold, bit stop_pclk = 1'b1);
    bit stopped = stop_pclk && hold * 2 * 870 < 4 * 2 * 2500 + 2 * 2500;
    reset_hold = hold;
    if (stopped) env.apb.stop_clock();
    env.vif.rst_n = 1'b0;
    reset_begin = env.cycle + 1;
    beats_at_reset = env.sb.live_beats_checked;
    env.wait_cycles(hold);
    env.vif.rst_n = 1'b1;
    if (update_fsp >= 0) env.ctrl.start_ctrlupd(update_fsp);
    reset_end = env.cycle + 1;
    env.sb.core_reset();
    foreach (env.pending_writes[channel]) env.pending_writes[channel].delete();
    foreach (env.phy.feedback[lane]) env.phy.feedback[lane].delete();
    env.ctrl.grant_wait  = -1;
    env.ctrl.phyupd_wait = -1;
    // the register file is back at its reset values
    env.rdc_pattern = 16'h5A3C;
    env.rdc_invert = '0;
    foreach (env.profiles[p]) env.profiles[p] = reset_profile();
    if (stopped) env.apb.start_clock();
    tb_log::info($sformatf("core reset of %0d cycles in cycles %0d to %0d%s", hold, reset_begin,
                           reset_end - 1, stopped ? ", APB clock stopped" : ""));
  endtask

  // The profiles of setup_training, written again after a core reset
  task program_training_profiles();
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    env.program_fine_passes(test_fine_passes);
    env.program_profile(PROFILE_SWEEP, sweep_profile());
    env.program_profile(PROFILE_LATENCY, latency_profile());
    env.program_profile(PROFILE_WR_EYE, default_profile());
    env.program_profile(PROFILE_RD_EYE, default_profile());
    env.apb.write_ok(REG_FIXED_CFG, 32'h0000_FFFF);
  endtask

  // Hidden timing and eyes of a set point, as it was trained
  function void device_of(int fsp);
    load_device(fsp);
    env.phy.center = env.eyes.center[fsp];
    env.phy.half_width = env.eyes.half_width[fsp];
    env.phy.vref_best = env.eyes.vref_best[fsp];
    env.phy.vref_slope = env.eyes.vref_slope[fsp];
    env.phy.wr_center = env.eyes.wr_center[fsp];
    env.phy.wr_half_width = env.eyes.wr_half_width[fsp];
    env.phy.write_trained = env.eyes.write_trained[fsp];
    env.ctrl.trained = env.eyes.trained[fsp];
  endfunction

  function void check_reads_after(string when);
    tb_log::check(env.sb.live_beats_checked > beats_at_reset + 100, $sformatf(
                  "%s: only %0d live read beats checked after the reset", when,
                  env.sb.live_beats_checked - beats_at_reset));
    tb_log::check(env.sb.live_beats_bad == 0, $sformatf(
                  "%s: %0d live read beats wrong", when, env.sb.live_beats_bad));
  endfunction

  // The valid bits and the live FSP are always-on state, and a core reset
  // that cuts no load of rows keeps the stored flag (Set points and
  // retention, Live set stored)
  task check_fsp_kept(string when, logic [3:0] valid);
    logic [31:0] value;
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::info($sformatf("%s: FSP_STATUS 0x%08h", when, value));
    tb_log::check(value[1:0] == env.ctrl.live_fsp && value[7:4] == valid && value[9], $sformatf(
                  "%s: FSP_STATUS 0x%08h, expected live FSP %0d, valid bits 0x%0h and the stored flag",
                  when, value, env.ctrl.live_fsp, valid));
  endtask

  // CORE RESET IN TRAFFIC
  // Both ranks trained with every step and saved. Three core resets of 4 to
  // 20 cycles at random moments of controller reads, with no update window
  // requested or granted. No code port may change through a reset or after
  // it, and the reads after it must be right. A switch to an untrained set
  // point and back then shows that the saved rows are intact.
  task test_reset_core_live();
    logic [31:0] value;
    env.attach_drift();
    setup_training(0);
    train_and_save(0);
    start_watch(saved[0], "core reset in traffic");
    env.ctrl.traffic_percent = 40;
    for (int round = 0; round < 3; round++) begin
      env.wait_cycles(rand_range(300, 3000));
      core_reset_alone(rand_range(4, 20));
      live_traffic(rand_range(3000, 6000));
      env.ctrl.traffic_percent = 40;
      check_reads_after($sformatf("core reset %0d in traffic", round));
      check_fsp_kept($sformatf("after core reset %0d", round), 4'b0001);
    end
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(100);

    // a switch to an untrained set point keeps the live codes, one back to
    // set point 0 loads its rows
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    switch_to(1);
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_FSP_UNTRAINED],
                  "switch to an untrained set point after the resets without FSP_UNTRAINED");
    switch_to(0);
    device_of(0);
    compare_windows(saved_windows[0], "set point 0 loaded after the core resets");
    live_traffic(3000);
    stop_watch();
    tb_log::check(watch.cycles > 10_000 && watch.errors == 0, $sformatf(
                  "code ports compared in %0d cycles with %0d errors", watch.cycles, watch.errors));
    $display("RESET CORE LIVE watched %0d cycles, %0d live beats checked", watch.cycles,
             env.sb.live_beats_checked);
  endtask

  // CORE RESET IN A TRAINING SEQUENCE
  // Set point 0 holds every step of both ranks. A second chain on a changed
  // device is cut by a core reset, in the points of its first CA-training
  // rank before anything is committed, or in a later step once CA training
  // and possibly more have committed. The bus is kept through the reset
  // without a frame (Clocks and resets, Bus kept through a core reset). The
  // code ports hold their values until the block leaves reset, may then
  // drop the trial codes and load the saved rows while the kept bus is
  // held, so each changes at most once for each of the two, and show the
  // saved set from the release on. Firmware then takes
  // the DRAM out of its training modes with the committed write Vref, and
  // the controller reads and writes again.
  task test_reset_core_cut_train();
    bit committed[$] = '{1'b0, 1'b1, 1'b0, 1'b1};
    env.attach_drift();
    setup_training(0);
    train_and_save(0);
    committed.shuffle();
    foreach (committed[cut]) begin
      cut_chain(committed[cut], cut);
      live_traffic(3000);
      check_reads_after($sformatf("cut %0d", cut));
      stop_watch();
    end
    tb_log::check(watch.errors == 0, $sformatf(
                  "code ports compared in %0d cycles with %0d errors", watch.cycles, watch.errors));
    $display("RESET CORE CUT watched %0d cycles", watch.cycles);
  endtask

  task cut_chain(bit after_commit, int cut);
    int kinds[6] = '{STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE, STEP_WR_EYE};
    step_outcome_t outcome;
    step_outcome_t outcomes[$];
    code_set_t at_cut;
    int target;
    int trigger;
    int moved = 0;
    longint limit;
    longint release_first;
    longint release_limit;
    string when;

    // a new device, so that every commit of the chain moves codes
    env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
    default_eyes(0);
    default_write_eyes(env.profiles[PROFILE_WR_EYE]);
    env.table_.clear();
    flow_start = env.table_.train_all_flow(all_ranks, all_lanes, profile_of, bursts, data_latency,
                                           env.rdc_pattern, env.rdc_invert, step_index,
                                           vref_set_entry);
    set_vref_entry(vref_set_entry);
    env.table_.load(env.apb);

    // the prediction only sizes the plan, the committed set stays
    env.ref_.save_live();
    env.ref_.op_wvref = env.ref_.live_wvref;
    foreach (kinds[n]) begin
      predict(kinds[n], all_ranks, all_lanes, step_index[n], outcome);
      outcomes.push_back(outcome);
      if (!outcome.passed) break;
    end
    env.ref_.restore_live();
    env.ref_.op_override = 1'b1;
    tb_log::check(outcomes.size() == 6 && outcomes[5].passed,
                  "the reference fails the chain that the reset cuts");
    plan_flow(flow_start, outcomes, 1'b1);
    env.sb.relax_plan();

    // the cut point: a read frame of rank 0 of CA training, or of a later step
    target = after_commit ? rand_range(1, 5) : 0;
    if (target < 4) trigger = rand_range(2, max_int(3, env.step_points[step_index[target]*MAX_RANKS] * bursts - 2));
    else trigger = rand_range(2, 300);
    when = $sformatf("cut %0d in step kind %0d after %0d of its frames", cut, kinds[target], trigger);
    env.start_sequence(flow_start);
    limit = env.cycle + 1_500_000;
    while (env.cycle < limit && !(env.sb.last_entry == step_index[target] && env.sb.reads_in_entry >= trigger)
           && !env.vif.intr[INTR_SEQ_DONE] && !env.vif.intr[INTR_SEQ_ERROR])
      env.wait_cycles(1);
    tb_log::check(env.vif.trn_req && env.vif.trn_gnt && env.sb.last_entry == step_index[target],
                  $sformatf("%s: the chain was not running at the cut point", when));
    at_cut = snapshot();
    for (int r = 0; r < build.num_ranks; r++)
      for (int c = 0; c < NUM_CHANNELS; c++) if (at_cut.ca_code[r][c] != saved[0].ca_code[r][c]) moved++;
    if (after_commit)
      tb_log::check(moved > 0, $sformatf("%s: CA training committed no new code before the cut", when));
    tb_log::info(when);

    // The reset: every port holds until the block leaves reset, 2 cycles
    // after i_rst_n rises. The bus is kept for the read timeout T of the
    // reset SEQ_CFG, so o_trn_req falls T + 2 cycles after the first cycle
    // out of reset, or R + 6 cycles after the first such cycle with the
    // grant when that is later. The controller keeps the grant, and the
    // DRAM is left in its training mode.
    env.dram_check_on_release = 1'b0;
    start_watch(at_cut, when);
    fork
      core_reset_alone(rand_range(4, 20));
      begin
        env.wait_cycles(2);
        while (!env.vif.rst_n) begin
          check_kept_bus({when, ", in the reset"});
          env.wait_cycles(1);
        end
      end
    join
    env.wait_cycles(2);
    watch.expected = saved[0];
    watch.changes.delete();
    watch.change_limit = after_commit ? 2 : 1;
    watch.free_any = 1'b1;
    release_first = reset_end + 2 + READ_TIMEOUT + 2 - 2;
    release_limit = reset_end + 2 + max_int(READ_TIMEOUT + 2, 16 * build.num_ranks + 6) + 2;
    while (env.vif.trn_req && env.cycle <= release_limit + 200) begin
      check_kept_bus({when, ", after the reset"});
      env.wait_cycles(1);
    end
    tb_log::check(!env.vif.trn_req && env.cycle >= release_first && env.cycle <= release_limit,
                  $sformatf("%s: o_trn_req fell in cycle %0d, the reset ended in cycle %0d, expected %0d to %0d",
                  when, env.cycle, reset_end, release_first, release_limit));
    tb_log::info($sformatf("%s: kept bus released %0d cycles after the reset", when,
                           env.cycle - reset_end));
    while (env.vif.trn_gnt) env.wait_cycles(1);
    repeat (4) begin
      check_bus_quiet({when, ", after the release"});
      env.wait_cycles(1);
    end
    watch.free_any = 1'b0;
    repeat (SETTLE_CYCLES) begin
      check_bus_quiet({when, ", after the release"});
      env.wait_cycles(1);
    end
    void'(compare_codes(saved[0], {when, ": codes after the reset"}));
    check_fsp_kept(when, 4'b0001);
    env.dram_check_on_release = 1'b1;

    // firmware: the saved device again, the DRAM out of every training
    // mode with the committed write Vref of the block
    device_of(0);
    env.ref_.load_fsp(0);
    program_training_profiles();
    compare_windows(saved_windows[0], {when, ": windows after the reset"});
    run_exit_flow(when);
  endtask

  // A kept bus: the request stays up and no frame is issued
  function void check_kept_bus(string when);
    tb_log::check(env.vif.trn_req && env.vif.trn_valid == '0, $sformatf(
                  "%s: o_trn_req %0b o_trn_valid %0h", when, env.vif.trn_req, env.vif.trn_valid));
  endfunction

  // No frame, strobe or bus request until firmware starts a sequence
  function void check_bus_quiet(string when);
    tb_log::check(!env.vif.trn_req && env.vif.trn_valid == '0 && env.vif.wr_en == '0
                  && env.vif.raw_req == '0, $sformatf(
                  "%s: o_trn_req %0b o_trn_valid %0h o_wr_en %0h o_raw_req %0h", when,
                  env.vif.trn_req, env.vif.trn_valid, env.vif.wr_en, env.vif.raw_req));
  endfunction

  // Training-mode exits of every kind, then both DRAM write Vref bytes from
  // the committed values (operand sources 1 and 2)
  task run_exit_flow(string when);
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    bit done;
    bit failed;
    int start;
    env.table_.clear();
    start = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_CBT, 0), 4);
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_WCK_LVL, 0), 4));
    void'(env.table_.exit_flow(all_ranks, all_lanes));
    env.table_.load(env.apb);
    env.ref_.op_override = 1'b0;
    env.plan_sequence(start, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.start_sequence(start);
    env.wait_sequence_end(done, failed);
    tb_log::check(done && !failed, $sformatf("%s: the exit sequence did not end with SEQ_DONE", when));
    for (int r = 0; r < build.num_ranks; r++)
      for (int c = 0; c < NUM_CHANNELS; c++)
        tb_log::check(!env.dram[r].in_training(c), $sformatf(
                      "%s: rank %0d channel %0d still in a training mode", when, r, c));
  endtask

  // FIRST ACCESS AFTER A CORE RESET
  // Set points 0 and 1 trained with every step and saved. Four core resets
  // in traffic, each followed in the first cycle by an APB access and a
  // controller update: for the live FSP, then a switch to the other set
  // point, in turn. The APB access may be refused (First access after a
  // reset), and then has no effect. The update is acknowledged, a live one
  // for exactly two cycles without moving a code, a switch with the other
  // set point's saved codes.
  task test_reset_core_first_access();
    env.attach_drift();
    setup_training(0);
    train_and_save(0);
    switch_to(1);
    env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
    default_eyes(0);
    default_write_eyes(env.profiles[PROFILE_WR_EYE]);
    train_and_save(1);
    check_sets_differ(saved[0], saved[1], "set points 0 and 1");
    switch_to(0);
    device_of(0);
    void'(compare_codes(saved[0], "set point 0 loaded before the resets"));
    for (int round = 0; round < 4; round++) first_access_round(round);
    compare_windows(saved_windows[env.ctrl.live_fsp], "windows after the last round");
    stop_watch();
    tb_log::check(watch.cycles > 10_000 && watch.errors == 0, $sformatf(
                  "code ports compared in %0d cycles with %0d errors", watch.cycles, watch.errors));
  endtask

  task first_access_round(int round);
    int live = env.ctrl.live_fsp;
    int target = (round % 2 == 0) ? live : 1 - live;
    bit switching = target != live;
    string when = $sformatf("round %0d, %s in the first cycle after a core reset", round,
                            switching ? "switch" : "controller update");
    apb_access_t first;
    longint ack_rise = -1;
    longint ack_fall = -1;
    longint limit;
    logic [31:0] value;
    bit error = 1'b1;

    start_watch(saved[live], when);
    env.ctrl.traffic_percent = 40;
    env.wait_cycles(rand_range(1000, 3000));
    env.ctrl.traffic_percent = 0;
    while (env.phy.live_outstanding != 0) env.wait_cycles(1);

    first.write   = round < 2;
    first.address = first.write ? REG_INTR_ENABLE : REG_RES_CODE;
    first.wdata   = 32'(rand_range(1, 30));
    first.strobe  = 4'hF;
    env.monitor.restoring = 1'b1;
    update_fsp = target;
    watch.next_expected = saved[target];
    watch.free_on_ack = switching;
    fork
      core_reset_alone(rand_range(14, 20), 1'b0);
      begin
        @(posedge env.vif.rst_n);
        env.apb.access(first);
      end
      begin
        // the acknowledge, and the ports free while a switch loads
        limit = env.cycle + 400;
        while (env.vif.rst_n) env.wait_cycles(1);
        while (!env.vif.rst_n) env.wait_cycles(1);
        while (env.cycle < limit && ack_fall < 0) begin
          env.wait_cycles(1);
          if (env.vif.ctrlupd_ack && ack_rise < 0) ack_rise = env.cycle;
          if (!env.vif.ctrlupd_ack && ack_rise >= 0 && ack_fall < 0) ack_fall = env.cycle;
        end
        env.wait_cycles(2);
        watch.free_on_ack = 1'b0;
        watch.expected = saved[target];
      end
    join
    update_fsp = -1;
    env.wait_cycles(20);
    env.monitor.restoring = 1'b0;

    tb_log::info($sformatf(
                 "%s: reset ended in cycle %0d, acknowledge from %0d to %0d, first access PSLVERR %0b after %0d wait states",
                 when, reset_end, ack_rise, ack_fall - 1, first.error, first.wait_states));
    tb_log::check(ack_rise > reset_end && ack_rise <= reset_end + ACK_LIMIT, $sformatf(
                  "%s: o_ctrlupd_ack rose in cycle %0d, the reset ended in cycle %0d", when,
                  ack_rise, reset_end));
    if (switching)
      tb_log::check(ack_fall > ack_rise && ack_fall <= ack_rise + 200, $sformatf(
                    "%s: acknowledge of the switch held from %0d to %0d", when, ack_rise, ack_fall));
    else
      tb_log::check(ack_fall == ack_rise + 2, $sformatf(
                    "%s: o_ctrlupd_ack held %0d cycles, expected 2", when, ack_fall - ack_rise));
    tb_log::check(env.ctrl.live_fsp == target && !env.vif.ctrlupd_req, $sformatf(
                  "%s: the controller runs set point %0d, target %0d", when, env.ctrl.live_fsp,
                  target));

    // the first access, then a read once the bridge takes accesses again
    tb_log::check(!first.aborted, {when, ": the first access was cut"});
    if (first.write) begin
      for (int count = 0; count < 400 && error; count++) env.apb.read(REG_INTR_ENABLE, value, error);
      tb_log::check(!error, {when, ": no access completed after the reset"});
      tb_log::check(value == (first.error ? 32'h0 : first.wdata), $sformatf(
                    "%s: INTR_ENABLE 0x%02h after a first write of 0x%02h with PSLVERR %0b",
                    when, value, first.wdata, first.error));
    end else if (first.error) begin
      tb_log::check(first.rdata == 32'h0, $sformatf(
                    "%s: refused first read returned 0x%08h", when, first.rdata));
    end else begin
      // a switch loads the row of pin 0 in one cycle, before or after the read
      logic [31:0] old_codes = {6'b0, 10'(saved[live].wr_code[0][0]), 6'b0, 10'(saved[live].rd_code[0][0])};
      logic [31:0] new_codes = {6'b0, 10'(saved[target].wr_code[0][0]), 6'b0, 10'(saved[target].rd_code[0][0])};
      tb_log::check(first.rdata == old_codes || (switching && first.rdata == new_codes), $sformatf(
                    "%s: first read of RES_CODE 0x%08h, the live codes of pin 0 give 0x%08h",
                    when, first.rdata, old_codes));
    end
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);

    if (switching) device_of(target);
    void'(compare_codes(saved[target], {when, ": codes after the update"}));
    check_fsp_kept(when, 4'b0011);
    live_traffic(2000);
    check_reads_after(when);
  endtask
endclass

// BATCHING OF PENDING STEPS
// The batching age counts from the first step that becomes pending while
// no step is pending, and a PHY update is requested once it has passed
// with a step still pending (Live codes and updates, Batching). In-band
// steps come from controller reads whose edge-sampler bits the test sets
// on one pin, so each step's beat is known to the cycle.
class batch_tests extends extra_tests;
  localparam int LATE_SLACK = 16;  // cycles a request may follow the earliest age
  localparam int GUARD_BAND = 2;
  localparam int EDGE_THRESHOLD = 4;
  longint rises[$];  // cycles in which o_phyupd_req rose
  bit watching;
  int age;

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"batch_cancel", "batch_commit_clear", "batch_cancel_one",
                        "batch_switch_clear", "batch_reload_clear", "batch_osc_commit"};
  endfunction

  static task run(tb_env env, string name);
    batch_tests tests = new(env);
    if (name != "batch_osc_commit" && !env.build.inband_tracking) begin
      tb_log::error($sformatf("%s needs in-band tracking, which this build does not have", name));
      return;
    end
    case (name)
      "batch_cancel": tests.test_batch_cancel();
      "batch_commit_clear": tests.test_batch_commit_clear();
      "batch_cancel_one": tests.test_batch_cancel_one();
      "batch_switch_clear": tests.test_batch_switch_clear();
      "batch_reload_clear": tests.test_batch_reload_clear();
      "batch_osc_commit": tests.test_batch_osc_commit();
      default: tb_log::error($sformatf("unknown batching test %s", name));
    endcase
  endtask

  // REQUESTS
  task watch_requests();
    bit previous = env.vif.phyupd_req;
    watching = 1'b1;
    fork
      while (watching) begin
        env.wait_cycles(1);
        if (env.vif.phyupd_req && !previous) rises.push_back(env.cycle);
        previous = env.vif.phyupd_req;
      end
    join_none
  endtask

  // No request rises from cycle first until cycle last
  task expect_no_request(longint first, longint last, string when);
    int count = 0;
    while (env.cycle < last) env.wait_cycles(1);
    foreach (rises[i]) if (rises[i] >= first && rises[i] <= last) count++;
    tb_log::check(count == 0, $sformatf(
                  "%s: o_phyupd_req rose %0d time(s) from cycle %0d to %0d, first in cycle %0d",
                  when, count, first, last, (count > 0) ? first_rise(first) : -1));
    tb_log::info($sformatf("%s: no request expected from cycle %0d to %0d, %0d seen", when, first,
                           last, count));
  endtask

  function longint first_rise(longint from);
    foreach (rises[i]) if (rises[i] >= from) return rises[i];
    return -1;
  endfunction

  // The request of a step whose beat was in cycle beat. The step is
  // pending from cycle beat + 7 at the earliest and beat + 7 + 2 x
  // NUM_RANKS at the latest (In-band tracking), and the request is seen
  // in the cycle after it rises.
  task expect_request(longint beat, longint from, string when, output longint rise);
    longint earliest = beat + 7 + age;
    longint latest = beat + 7 + 2 * build.num_ranks + age + 1 + LATE_SLACK;
    while (env.cycle < latest + 200 && first_rise(from) < 0) env.wait_cycles(1);
    rise = first_rise(from);
    tb_log::check(rise >= earliest && rise <= latest, $sformatf(
                  "%s: o_phyupd_req rose in cycle %0d, the step of the beat of cycle %0d gives %0d to %0d",
                  when, rise, beat, earliest, latest));
    tb_log::info($sformatf("%s: request in cycle %0d, %0d cycles after the beat of cycle %0d", when,
                           rise, rise - beat, beat));
    // the window, granted by the controller model
    while (env.vif.phyupd_req || env.vif.phyupd_ack) env.wait_cycles(1);
    env.wait_cycles(4);
  endtask

  // SETUP
  task program_batching(int batching_age, bit inband);
    age = batching_age;
    env.apb.write_ok(REG_UPD_CFG, {16'(age), 14'b0, 2'd0});
    env.ref_.inband.prepare();
    env.apb.write_ok(REG_TRACK_CFG, {8'd0, 8'(EDGE_THRESHOLD), 2'b0, 6'(GUARD_BAND), 5'b0, 1'b0,
                                     1'b0, inband});
    env.ref_.nudge_guard = GUARD_BAND;
    env.ref_.inband.follow(inband, EDGE_THRESHOLD, 0);
    env.wait_cycles(100);
  endtask

  // Rank 0 of channel 0 trained, so the controller may read it
  task setup_inband(int batching_age);
    eye_result_t expected;
    setup_block();
    default_eyes(0);
    run_read_eye(1, 8'h03, 3, expected);
    tb_log::check(expected.passed, "the reference fails the read eye of channel 0");
    program_batching(batching_age, 1'b1);
    watch_requests();
  endtask

  // Four controller reads of rank 0 on the channel of the lane, two cycles
  // apart, with the early or late bit set on one pin of the lane and no
  // other edge bit. With threshold 4 and hysteresis 0 they make one step
  // up (early) or down (late) of that pin. Returns the cycle of the last
  // beat on the lane.
  task edge_reads(int lane, int pin, bit early, output longint beat);
    int channel = lane / 2;
    for (int n = 0; n < EDGE_THRESHOLD; n++) begin
      dram_reply_t reply;
      while (!bus_quiet()) env.wait_cycles(1);
      reply = env.dram[0].command(channel, lp5x_rd(rand_range(0, 7), rand_range(0, 1023)));
      env.phy.burst(env.cycle, 0, channel, reply, 1'b1);
      for (int side = 0; side < 2; side++) begin
        int l = 2 * channel + side;
        int last = env.phy.queue[l].size() - 1;
        phy_beat_t item = env.phy.queue[l][last];
        item.early = '0;
        item.late  = '0;
        if (l == lane) begin
          if (early) item.early[pin] = 1'b1;
          else item.late[pin] = 1'b1;
          beat = item.due;
        end
        env.phy.queue[l][last] = item;
      end
      env.wait_cycles(2);
    end
    while (env.cycle <= beat) env.wait_cycles(1);
  endtask

  // A lone step with nothing pending before it: the request follows at the
  // batching age and its window moves exactly that code by one
  task lone_step(int lane, int pin, bit early, string when);
    code_set_t prior = snapshot();
    int p = lane * PINS_PER_LANE + pin;
    longint beat;
    longint rise;
    edge_reads(lane, pin, early, beat);
    expect_request(beat, beat, when, rise);
    prior.rd_code[0][p] = code_t'(int'(prior.rd_code[0][p]) + (early ? 1 : -1));
    void'(compare_codes(prior, {when, ": codes after the window"}));
  endtask

  // CASE A: A STEP CANCELLED BY THE OPPOSITE STEP
  task test_batch_cancel();
    code_set_t prior;
    longint beat_down;
    longint beat_up;
    setup_inband(600);
    lone_step(0, 0, 1'b0, "lone step down of pin 0");

    prior = snapshot();
    edge_reads(0, 0, 1'b0, beat_down);
    while (env.cycle < beat_down + 100) env.wait_cycles(1);
    edge_reads(0, 0, 1'b1, beat_up);
    tb_log::info($sformatf("step down from the beat of cycle %0d, step up from the beat of cycle %0d",
                           beat_down, beat_up));
    expect_no_request(beat_down, beat_up + 10 + 2 * age + 200, "a step and the step that cancels it");
    void'(compare_codes(prior, "after a step and the step that cancels it"));

    // the next lone step counts its own age
    lone_step(0, 0, 1'b1, "lone step up of pin 0 after the cancel");
  endtask

  // CASE C: ONE OF TWO PENDING STEPS CANCELLED
  // The age counts from the first step, which is then cancelled while the
  // second stays pending. The request comes at the first step's age, and
  // its window moves the second code only.
  task test_batch_cancel_one();
    code_set_t prior;
    longint beat_first;
    longint beat_second;
    longint beat_cancel;
    longint rise;
    setup_inband(600);
    lone_step(0, 0, 1'b0, "lone step down of pin 0");

    prior = snapshot();
    edge_reads(0, 0, 1'b0, beat_first);
    while (env.cycle < beat_first + 100) env.wait_cycles(1);
    edge_reads(0, 1, 1'b1, beat_second);
    while (env.cycle < beat_second + 100) env.wait_cycles(1);
    edge_reads(0, 0, 1'b1, beat_cancel);
    tb_log::info($sformatf(
                 "pin 0 down from the beat of cycle %0d, pin 1 up from %0d, pin 0 up from %0d",
                 beat_first, beat_second, beat_cancel));
    expect_request(beat_first, beat_first, "first step cancelled, second pending", rise);
    prior.rd_code[0][1] = code_t'(int'(prior.rd_code[0][1]) + 1);
    void'(compare_codes(prior, "window after one of two steps was cancelled"));
    expect_no_request(rise + 1, rise + 2 * age + 200, "after the window of the second step");
  endtask

  // CASE B: A PENDING STEP CLEARED BY A COMMIT OF ITS CODE
  // The read eye of rank 0 and lane 0 starts while the step waits and
  // commits pin 0, which clears the step.
  task test_batch_commit_clear();
    eye_result_t expected;
    longint beat;
    bit done;
    bit failed;
    setup_inband(300);
    lone_step(0, 0, 1'b1, "lone step up of pin 0");

    build_read_eye(1, 8'h01, 3);
    expected = env.ref_.read_eye(1, 8'h01, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flow_start);
    prepare_start(flow_start);
    edge_reads(0, 0, 1'b1, beat);
    while (env.cycle < beat + 7 + 2 * build.num_ranks + 1) env.wait_cycles(1);
    env.control(32'h1);
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, 1, 8'h01, 1'b0);
      env.adopt_codes(expected, 8'h01);
    end
    tb_log::info($sformatf("step from the beat of cycle %0d, read eye from cycle %0d to %0d", beat,
                           env.start_cycle, env.end_cycle));
    expect_no_request(beat, env.end_cycle + 3 * age + 200, "a step cleared by a read commit");
    lone_step(0, 0, 1'b0, "lone step down of pin 0 after the commit");
  endtask

  // SEQ_CFG and INTR_STATE ahead of a START that must follow at once
  task prepare_start(int start_entry);
    env.phy.eye_samples.delete();
    env.phy.keep_eye_samples = 1'b1;
    env.replay_exact = 1'b0;
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(start_entry)});
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
  endtask

  // A PENDING STEP DISCARDED BY A SET-POINT SWITCH
  task test_batch_switch_clear();
    code_set_t prior;
    longint beat;
    longint acked;
    logic [31:0] value;
    setup_inband(600);
    lone_step(0, 0, 1'b0, "lone step down of pin 0");

    prior = snapshot();
    edge_reads(0, 0, 1'b0, beat);
    while (env.cycle < beat + 7 + 2 * build.num_ranks + 1) env.wait_cycles(1);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    switch_to(1);
    acked = env.sb.ctrlupd_ack_cycle;
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_FSP_UNTRAINED], "switch to an untrained set point without FSP_UNTRAINED");
    tb_log::info($sformatf("step from the beat of cycle %0d, switch acknowledged in cycle %0d", beat,
                           acked));
    expect_no_request(beat, acked + 2 * age + 200, "a step discarded by a switch");
    void'(compare_codes(prior, "after a step discarded by a switch"));
    lone_step(0, 0, 1'b1, "lone step up of pin 0 after the switch");
  endtask

  // A PENDING STEP CLEARED BY A RELOAD
  // Rank 0 of channel 0 is trained and saved. A step of lane 1 waits while
  // a chain commits lane 0 and then fails with PROFILE, so the saved rows
  // are loaded back (Reload), which clears the step.
  task test_batch_reload_clear();
    eye_result_t expected;
    eye_result_t failing;
    profile_cfg_t bad = default_profile();
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    int first_eye;
    int second_eye;
    int exit_index;
    logic [31:0] value;
    longint beat;
    bit done;
    bit failed;
    setup_block();
    default_eyes(0);

    // training of channel 0 with a SAVE
    env.program_rdc(16'($urandom), 9'($urandom));
    env.table_.clear();
    flow_start = env.table_.command(1, 8'h03, lp5x_mrw(LP5X_MR_RDC_PAT_LO, env.rdc_pattern[7:0]), 4);
    void'(env.table_.command(1, 8'h03, lp5x_mrw(LP5X_MR_RDC_PAT_HI, env.rdc_pattern[15:8]), 4));
    void'(env.table_.command(1, 8'h03, lp5x_mrw(LP5X_MR_RDC_INV_LO, env.rdc_invert[7:0]), 4));
    void'(env.table_.command(1, 8'h03, lp5x_mrw(LP5X_MR_RDC_INV_HI, env.rdc_invert[8]), 4));
    void'(env.table_.command(1, 8'h03, lp5x_mrw(LP5X_MR_TRAINING, 1), 4));
    void'(env.table_.wait_entry(16));
    eye_index = env.table_.read_eye(1, 8'h03, 0, 3, 0);
    void'(env.table_.add(env.table_.base(STEP_SAVE, 0, 0)));
    void'(env.table_.end_entry());
    exit_index = env.table_.exit_flow(1, 8'h03);
    env.table_.link_exit(eye_index, exit_index);
    env.table_.load(env.apb);
    expected = env.ref_.read_eye(1, 8'h03, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, 1, 8'h03, 1'b0);
      env.adopt_codes(expected, 8'h03);
    end
    env.ref_.save_fsp(0);
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[4] && value[9], $sformatf("FSP_STATUS 0x%08h after the SAVE", value));
    program_batching(600, 1'b1);
    watch_requests();
    lone_step(1, 0, 1'b0, "lone step down of pin 9");

    // the chain: lane 0 commits, then a read eye on an illegal profile
    bad.delay_count = 40;
    env.program_profile(1, bad);
    env.table_.clear();
    flow_start = env.table_.two_step_flow(1, 8'h01, 8'h01, 0, 3, env.rdc_pattern, env.rdc_invert,
                                          first_eye, second_eye);
    env.table_.entries[second_eye].profile = 2'd1;
    env.table_.load(env.apb);
    expected = env.ref_.read_eye(1, 8'h01, env.profiles[0], 3);
    failing = env.ref_.read_eye(1, 8'h01, env.profiles[1], 3);
    tb_log::check(expected.passed && failing.cause == CAUSE_PROFILE,
                  "the reference does not pass the first read eye and fail the second with PROFILE");
    eye_ranks[first_eye] = 1;
    eye_ranks[second_eye] = 0;
    stop[first_eye] = 0;
    stop[second_eye] = 1;
    env.plan_sequence(flow_start, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    prepare_start(flow_start);
    edge_reads(1, 0, 1'b0, beat);
    while (env.cycle < beat + 7 + 2 * build.num_ranks + 1) env.wait_cycles(1);
    env.control(32'h1);
    env.wait_sequence_end(done, failed);
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(failed && !done && value[3:0] == CAUSE_PROFILE && value[14:8] == second_eye,
                  $sformatf("chain ended with done %0b error %0b ERR_INFO 0x%08h, expected PROFILE at entry %0d",
                            done, failed, value, second_eye));
    check_ports_committed("after the reload");
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[9], $sformatf("FSP_STATUS 0x%08h after the reload lacks the stored flag", value));
    tb_log::info($sformatf("step from the beat of cycle %0d, chain from cycle %0d to %0d", beat,
                           env.start_cycle, env.end_cycle));
    expect_no_request(beat, env.end_cycle + 2 * age + 200, "a step cleared by a reload");
    lone_step(1, 0, 1'b1, "lone step up of pin 9 after the reload");
  endtask

  // OSCILLATOR STEP CLEARED BY A COMMIT
  // With in-band tracking off the DQO oscillators step the read codes, in
  // both builds. The DQO oscillator of rank 0 and channel 0 is given a
  // count one step threshold above its baseline, so a round makes one step
  // down of the 18 read codes of lanes 0 and 1. Once alone it raises its
  // request at the batching age. The second time a read eye of rank 0 and
  // both lanes starts as soon as the round has released the bus, and its
  // commit clears the step.
  task test_batch_osc_commit();
    eye_result_t expected;
    code_set_t prior;
    longint limit;
    longint round_start;
    longint round_end;
    longint rise;
    int start_entry;
    int exit_index;
    int baseline;
    bit done;
    bit failed;
    setup_tracking_env();
    build_tracking_table();
    train_fsp(0, 0);

    // a read eye of channel 0 after the tracking flows
    start_entry = env.table_.next_index;
    void'(env.table_.command(1, 8'h03, lp5x_mrw(LP5X_MR_TRAINING, 1), 4));
    void'(env.table_.wait_entry(16));
    eye_index = env.table_.read_eye(1, 8'h03, 0, 3, 0);
    void'(env.table_.end_entry());
    exit_index = env.table_.exit_flow(1, 8'h03);
    env.table_.link_exit(eye_index, exit_index);
    env.table_.load(env.apb);

    upd_age = 3000;
    program_tracking(1'b0, 1'b1, 1'b0);
    age = upd_age;
    watch_requests();
    wait_osc_rounds(1);
    tb_log::check(env.ref_.osc_known[0][1] && env.ref_.osc_valid[0][1],
                  "DQO baseline of rank 0 channel 0 not known to the reference");
    baseline = env.ref_.osc_base[0][1];

    // alone, the step raises its request at the age
    prior = snapshot();
    osc_round(baseline + osc_threshold, round_start, round_end);
    limit = round_end + age + 400;
    while (env.cycle < limit && first_rise(round_start) < 0) env.wait_cycles(1);
    rise = first_rise(round_start);
    tb_log::check(rise >= round_start + age && rise <= round_end + age + LATE_SLACK, $sformatf(
                  "oscillator step of a round from cycle %0d to %0d: request in cycle %0d",
                  round_start, round_end, rise));
    while (env.vif.phyupd_req || env.vif.phyupd_ack) env.wait_cycles(1);
    env.wait_cycles(4);
    for (int p = 0; p < 2 * PINS_PER_LANE; p++)
      prior.rd_code[0][p] = code_t'(int'(prior.rd_code[0][p]) - 1);
    void'(compare_codes(prior, "window of the oscillator step"));

    // The same step again, cleared by a commit of its codes. Every code of
    // the step moved, so the baseline moved one threshold toward the count.
    baseline += osc_threshold;
    osc_round(baseline + osc_threshold, round_start, round_end);
    expected = env.ref_.read_eye(1, 8'h03, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, start_entry);
    prepare_start(start_entry);
    env.control(32'h1);
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, 1, 8'h03, 1'b0);
      env.adopt_codes(expected, 8'h03);
    end
    tb_log::check(env.start_cycle < round_end + age / 2, $sformatf(
                  "the read eye started in cycle %0d, the round ended in cycle %0d", env.start_cycle,
                  round_end));
    expect_no_request(round_start, env.end_cycle + 2 * age + 200,
                      "an oscillator step cleared by a read commit");
    report_handshakes("oscillator step cleared by a commit");
  endtask

  // The next oscillator round with the given DQO count of rank 0 and
  // channel 0. Returns the first cycle of its read sub-sequence and the
  // cycle its bus is released.
  task osc_round(int count, output longint round_start, output longint round_end);
    int unsigned reads = env.monitor.plans_started[flows.osc_read];
    longint limit = env.cycle + 4 * osc_interval;
    env.drift.osc_base[0][0][1] = count;
    while (env.cycle < limit && env.monitor.plans_started[flows.osc_read] == reads)
      env.wait_cycles(1);
    round_start = env.cycle;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    round_end = env.cycle;
    tb_log::check(env.cycle < limit, "no oscillator read round came");
    tb_log::info($sformatf("oscillator read round from cycle %0d to %0d", round_start, round_end));
  endtask
endclass
