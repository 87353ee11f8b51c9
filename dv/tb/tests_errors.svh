// STEP ERROR, CONFIGURATION SHADOW AND LOW-POWER TESTS

class error_tests extends tb_train_tests;
  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {
        "step_errors", "config_shadow", "lp_rules", "vref_set_errors", "clock_enables"
    };
  endfunction

  static task run(tb_env env, string name);
    error_tests tests = new(env);
    case (name)
      "step_errors": tests.test_step_errors();
      "config_shadow": tests.test_config_shadow();
      "lp_rules": tests.test_lp_rules();
      "vref_set_errors": tests.test_vref_set_errors();
      "clock_enables": tests.test_clock_enables();
      default: tb_log::error($sformatf("unknown error test %s", name));
    endcase
  endtask

  // HELPERS
  task quiet_controller();
    env.ctrl.traffic_percent = 0;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
  endtask

  // Waits for SEQ_DONE or SEQ_ERROR and returns the cycle it rose in
  task wait_interrupt(output longint seen, input longint timeout = 500_000);
    longint limit = env.cycle + timeout;
    while (env.cycle < limit && !env.vif.intr[INTR_SEQ_DONE] && !env.vif.intr[INTR_SEQ_ERROR])
      env.wait_cycles(1);
    seen = env.cycle;
  endtask

  // The sequence must end with SEQ_ERROR, the cause and, when entry is not
  // negative, the entry in ERR_INFO, and the bus released
  task expect_error(int cause, int entry, string what);
    bit done;
    bit failed;
    logic [31:0] value;
    env.wait_sequence_end(done, failed);
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(failed && !done, $sformatf(
                  "%s: sequence ended with done %0b error %0b", what, done, failed));
    tb_log::check(value[3:0] == cause, $sformatf(
                  "%s: ERR_INFO cause %0d, expected %0d", what, value[3:0], cause));
    if (entry >= 0)
      tb_log::check(value[14:8] == entry, $sformatf(
                    "%s: ERR_INFO entry %0d, expected %0d", what, value[14:8], entry));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[1:0] == 2'b00, $sformatf("%s: STATUS 0x%08h after the end", what, value));
  endtask

  // A read-eye outcome that stops the step with the given cause
  function eye_result_t stopped_eye(int cause, int rank_mask);
    eye_result_t none;
    none.passed = 1'b0;
    none.cause  = cause;
    foreach (none.ran_rank[r]) none.ran_rank[r] = rank_mask[r] && r < build.num_ranks;
    none.failed_rank = 0;
    return none;
  endfunction

  // IDLE ABORT AND INTERRUPT ENABLES
  task idle_abort_ignored();
    logic [31:0] value;
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.apb.write_ok(REG_CTRL, 32'h2);
    env.wait_cycles(200);
    tb_log::check(
        env.vif.intr == '0 && !env.vif.trn_req, $sformatf(
        "ABORT while idle raised o_intr 0x%02h o_trn_req %0b", env.vif.intr, env.vif.trn_req));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[2:0] == 3'b000, $sformatf("STATUS 0x%08h after an ABORT while idle", value
                  ));
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == CAUSE_NONE, $sformatf(
                  "ERR_INFO 0x%08h after an ABORT while idle", value));
  endtask

  // o_intr is INTR_STATE masked by INTR_ENABLE, bit by bit
  task interrupt_enables();
    logic [4:0] enable = 5'($urandom_range(1, 30));
    env.apb.write_ok(REG_INTR_ENABLE, {27'b0, enable});
    env.apb.write_ok(REG_INTR_TEST, 32'h1F);
    env.wait_cycles(4);
    tb_log::check(env.vif.intr == enable, $sformatf(
                  "INTR_ENABLE %05b shows o_intr %05b", enable, env.vif.intr));
    env.apb.read_expect(REG_INTR_STATE, 32'h1F, "INTR_STATE under a partial enable");
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    env.wait_cycles(4);
    tb_log::check(env.vif.intr == '0, "o_intr not clear after INTR_STATE was cleared");
  endtask

  // MRR TIMEOUT
  // Every answer of the MRR frames is lost, so the END waits for values that
  // never come. The error must follow the read timeout of the frames, drop
  // the values, and leave nothing owed to the next MRR.
  task mrr_timeout();
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    int mrr_index;
    longint seen;
    longint last_frame;
    logic [31:0] value;
    bit done;
    bit failed;
    int last_rank = build.num_ranks - 1;
    env.table_.clear();
    mrr_index = env.table_.mode_read(all_ranks, 8'h03, LP5X_MR_VENDOR, 30);
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    env.plan_sequence(mrr_index, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.phy.drop_next_reads = 1000;
    env.start_sequence(mrr_index);
    wait_interrupt(seen);
    last_frame = env.sb.last_frame_cycle;
    env.phy.drop_next_reads = 0;
    tb_log::info($sformatf("MRR timeout: last frame at %0d, SEQ_ERROR at %0d", last_frame, seen));
    expect_error(CAUSE_MRR_TIMEOUT, mrr_index, "unanswered MRR");
    // the rank-0 frame leaves some 31 cycles before the last one
    tb_log::check(
        seen - last_frame >= 1024 - 64 && seen - last_frame <= 1024 + 64, $sformatf(
        "MRR_TIMEOUT %0d cycles after the last MRR frame, read timeout 1024", seen - last_frame));
    env.apb.read_expect(REG_MRR_DATA, 32'h0, "MRR_DATA after values that never came", 32'h1FF);

    // the same MRR answered
    env.plan_sequence(mrr_index, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.start_sequence(mrr_index);
    env.wait_sequence_end(done, failed);
    tb_log::check(done && !failed, "MRR after an MRR timeout did not end with SEQ_DONE");
    env.apb.read_expect(REG_MRR_DATA, {23'b0, 1'b1, env.dram[last_rank].mode_reg[0][LP5X_MR_VENDOR]
                        }, "MRR_DATA after the timeout was cleared", 32'h1FF);
  endtask

  // READ TIMEOUT
  // One read burst of a point is lost in the middle of a read eye on every
  // lane. The point must fail no earlier than the read timeout after the
  // burst, the exit sub-sequence must run, and the ports must show the last
  // committed codes.
  task read_timeout();
    int trigger = rand_range(20, 600);
    longint dropped = -1;
    longint seen;
    build_read_eye(all_ranks, all_lanes, 3);
    env.ref_.reload();
    plan_read_eye(stopped_eye(CAUSE_RD_TIMEOUT, all_ranks), 1'b1, flow_start);
    env.start_sequence(flow_start);
    while (env.sb.read_frames_in_step < trigger && !env.vif.intr[INTR_SEQ_ERROR]
           && !env.vif.intr[INTR_SEQ_DONE])
      env.wait_cycles(1);
    env.phy.drop_next_reads = 1;
    while (env.phy.drop_next_reads != 0 && !env.vif.intr[INTR_SEQ_ERROR]
           && !env.vif.intr[INTR_SEQ_DONE])
      env.wait_cycles(1);
    if (env.phy.drop_next_reads == 0) dropped = env.cycle;
    env.phy.drop_next_reads = 0;
    tb_log::check(dropped >= 0, "the step ended before a read burst could be lost");
    wait_interrupt(seen);
    tb_log::info($sformatf(
                 "read timeout: burst lost at %0d after %0d read frames, SEQ_ERROR at %0d",
                 dropped,
                 trigger,
                 seen
                 ));
    expect_error(CAUSE_RD_TIMEOUT, eye_index, "lost read burst");
    tb_log::check(seen - dropped >= 1024 - 2, $sformatf(
                  "RD_TIMEOUT %0d cycles after the lost burst, read timeout 1024", seen - dropped));
    check_ports_committed("after RD_TIMEOUT");
  endtask

  // STRAY READ
  // A read beat on a lane of a channel that the step does not address,
  // which has no training read outstanding, while the block holds the bus.
  task stray_read();
    int trigger = rand_range(5, 200);
    int lane = rand_range(2, NUM_LANES - 1);
    phy_beat_t beat;
    build_read_eye(1, 8'h01, 3);
    env.ref_.reload();
    plan_read_eye(stopped_eye(CAUSE_STRAY_READ, 1), 1'b1, flow_start);
    env.start_sequence(flow_start);
    while (env.sb.read_frames_in_step < trigger && !env.vif.intr[INTR_SEQ_ERROR]
           && !env.vif.intr[INTR_SEQ_DONE])
      env.wait_cycles(1);
    tb_log::check(env.vif.trn_req && env.vif.trn_gnt, "bus not held when the stray beat is sent");
    beat.due = env.cycle + 1;
    beat.rank = '0;
    beat.live = 1'b0;
    beat.capture = 1'b0;
    beat.preamble = 1'b0;
    beat.early = '0;
    beat.late = '0;
    for (int word = 0; word < 4; word++) beat.data[32*word+:32] = $urandom;
    beat.data[LANE_BITS-1:128] = 16'($urandom);
    beat.expected = beat.data;
    env.phy.queue[lane].push_back(beat);
    tb_log::info($sformatf("stray beat on lane %0d after %0d read frames", lane, trigger));
    expect_error(CAUSE_STRAY_READ, eye_index, "stray read beat");
    check_ports_committed("after STRAY_READ");
  endtask

  // ILLEGAL ENTRIES
  task expect_illegal(int start, frame_item_t items[$], int entry, string what);
    env.sb.expect_frames(items);
    env.start_sequence(start);
    expect_error(CAUSE_ILLEGAL, entry, what);
  endtask

  task illegal_entries();
    frame_item_t items[$];
    frame_item_t none[$];
    int eye_ranks[int];
    int stop[int];
    int index;
    int exit_index;
    int kind = rand_range(11, 15);
    int pattern = rand_range(PAT_ADDRESS, 15);
    int source = rand_range(OP_TRIAL_WV_HI + 1, 7);
    eye_result_t expected;
    logic [31:0] value;

    // a reserved step kind as the first entry
    env.table_.clear();
    index = env.table_.add(env.table_.base(kind, all_ranks, all_lanes));
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    expect_illegal(index, none, index, $sformatf("step kind %0d", kind));

    // a read eye with a pattern it cannot use, whose exit must not run
    env.table_.clear();
    index = env.table_.read_eye(all_ranks, all_lanes, 0, 3, 0, 0, pattern);
    void'(env.table_.end_entry());
    exit_index = env.table_.exit_flow(all_ranks, all_lanes);
    env.table_.link_exit(index, exit_index);
    env.table_.load(env.apb);
    expect_illegal(index, none, index, $sformatf("read eye with pattern %0d", pattern));

    // an operand source of 5 to 7. Whether the frame leaves is not
    // specified, so it is optional.
    env.table_.clear();
    index = env.table_.command(all_ranks, 8'h03, lp5x_mrw(LP5X_MR_RDC_PAT_LO, 0), 6, OP_NONE,
                               LP5X_MRW_OP_MASK);
    void'(env.table_.end_entry());
    env.plan_sequence(index, eye_ranks, stop, 1'b0, items);
    foreach (items[i]) begin
      items[i].min_count = 0;
      items[i].ignore = LP5X_MRW_OP_MASK;
    end
    env.table_.entries[index].op_src = 3'(source);
    env.table_.load(env.apb);
    expect_illegal(index, items, index, $sformatf("operand source %0d", source));

    // a sequence that runs past entry 127
    env.table_.clear();
    env.table_.place(TBL_DEPTH - 2, env.table_.base(STEP_WAIT, 0, 0));
    env.table_.place(TBL_DEPTH - 1, env.table_.base(STEP_WAIT, 0, 0));
    env.table_.entries[TBL_DEPTH-2].wait_cyc = 16'd8;
    env.table_.entries[TBL_DEPTH-1].wait_cyc = 16'd8;
    env.table_.load(env.apb);
    expect_illegal(TBL_DEPTH - 2, none, -1, "no END before the table ends");
    env.table_.clear();
    env.table_.load(env.apb);

    // a SAVE in the exit sub-sequence of a read eye that passes: the commit
    // stays, the exit stops at the SAVE, and the step is not recorded as
    // passed. No set point is valid yet, so nothing is reloaded.
    build_read_eye(1, 8'h01, 3);
    exit_index = env.table_.entries[eye_index].exit_idx;
    env.table_.place(exit_index + 3, env.table_.base(STEP_SAVE, 0, 0));
    env.table_.load(env.apb);
    expected = env.ref_.read_eye(1, 8'h01, env.profiles[0], 3);
    tb_log::check(expected.passed, "the reference expected the read eye to pass");
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    expect_error(CAUSE_ILLEGAL, eye_index, "SAVE in an exit sub-sequence");
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(!value[16+DEP_RD_EYE], $sformatf(
                  "STATUS passed steps 0x%02h record a read eye whose exit failed", value[21:16]));
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[7:4] == 4'b0, $sformatf(
                  "FSP_STATUS 0x%08h: the SAVE in the exit sub-sequence marked a set point", value
                  ));
    env.adopt_codes(expected, 8'h01);
    check_ports_committed("after a SAVE in the exit sub-sequence");
  endtask

  // TESTS
  // Step errors that the PHY and the DRAM cause, an abort with nothing
  // running, and the illegal entries, each followed by a read eye that must
  // match the reference
  task test_step_errors();
    eye_result_t expected;
    setup_block();
    quiet_controller();
    default_eyes(0);
    idle_abort_ignored();
    interrupt_enables();
    run_read_eye(all_ranks, all_lanes, 3, expected);
    tb_log::check(expected.passed, "the reference expected the first read eye to pass");

    mrr_timeout();
    read_timeout();
    run_read_eye(all_ranks, all_lanes, 3, expected);
    tb_log::check(expected.passed, "the read eye after RD_TIMEOUT was expected to pass");
    check_ports_committed("after the read eye that follows RD_TIMEOUT");

    stray_read();
    run_read_eye(all_ranks, all_lanes, 3, expected);
    check_ports_committed("after the read eye that follows STRAY_READ");

    illegal_entries();
    run_read_eye(all_ranks, all_lanes, 3, expected);
    check_ports_committed("after the illegal entries");
  endtask

  // Configuration written while a read eye runs: it reads back at once, the
  // running step keeps the configuration it started with, and the next
  // sequence uses the new one. A minimum margin of 127, a new RDC pattern
  // that the DRAM was not given and a read timeout of 1 would each fail the
  // running step if they took effect early.
  task test_config_shadow();
    eye_result_t expected;
    eye_result_t narrow;
    profile_cfg_t changed;
    bit done;
    bit failed;
    setup_block();
    quiet_controller();
    default_eyes(0);
    build_read_eye(all_ranks, all_lanes, 3);
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    tb_log::check(expected.passed, "the reference expected the read eye to pass");
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    while (env.sb.read_frames_in_step < 10) env.wait_cycles(1);

    changed = env.profiles[0];
    changed.min_margin = 127;
    env.apb.write_ok(12'(REG_PROFILE0 + 8), profile_word(changed, 2));
    env.apb.read_expect(12'(REG_PROFILE0 + 8), profile_word(changed, 2),
                        "PROFILE 0 word 2 written while a sequence runs");
    env.apb.write_ok(REG_RDC_CFG, {7'b0, ~env.rdc_invert, ~env.rdc_pattern});
    env.apb.read_expect(REG_RDC_CFG, {7'b0, ~env.rdc_invert, ~env.rdc_pattern},
                        "RDC_CFG written while a sequence runs");
    env.apb.write_ok(REG_SEQ_CFG, {16'd1, 9'b0, 7'(flow_start)});
    env.apb.read_expect(REG_SEQ_CFG, {16'd1, 9'b0, 7'(flow_start)},
                        "SEQ_CFG written while a sequence runs");
    tb_log::check(env.vif.intr == '0 && env.vif.trn_req, "sequence ended before the writes landed");

    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, all_ranks, all_lanes, 1'b1);
      env.adopt_codes(expected, all_lanes);
    end
    check_ports_committed("after the read eye with configuration written during it");

    // the next sequence runs with the minimum margin of 127
    env.profiles[0] = changed;
    run_read_eye(all_ranks, all_lanes, 3, narrow);
    tb_log::check(!narrow.passed && narrow.cause == CAUSE_NO_WINDOW,
                  "the reference expected NO_WINDOW at a minimum margin of 127");
    check_ports_committed("after the read eye at a minimum margin of 127");
  endtask
  // LOW POWER
  // Raises i_lp_req at a depth and waits at most the given cycles for the
  // acknowledge. Returns the cycles it took, or -1.
  task lp_request(int depth, int timeout, output int waited);
    env.vif.lp_wakeup = 4'(depth);
    env.vif.lp_req = 1'b1;
    waited = -1;
    for (int cycle = 0; cycle < timeout; cycle++) begin
      env.wait_cycles(1);
      if (env.vif.lp_ack) begin
        waited = cycle + 1;
        return;
      end
    end
  endtask

  task lp_release();
    env.vif.lp_req = 1'b0;
    env.wait_cycles(8);
    tb_log::check(!env.vif.lp_ack, "o_lp_ack still high after i_lp_req dropped");
  endtask

  task check_retention(bit expected, string when);
    logic [31:0] value;
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[8] == expected, $sformatf(
                  "%s: FSP_STATUS 0x%08h, retention flag expected %0b", when, value, expected));
  endtask

  // A request below the collapse threshold is acknowledged at once and
  // saves nothing. One at the threshold sets the retention flag before its
  // acknowledge, and dropping it without a core reset clears the flag. A
  // request held high through a core reset is not acknowledged until it
  // has been seen low.
  task test_lp_rules();
    int waited;
    int light = rand_range(0, 7);
    setup_block();
    quiet_controller();
    env.ctrl.lp_hold_manual = 1'b1;
    env.wait_cycles(50);

    lp_request(light, 200, waited);
    tb_log::info($sformatf("depth %0d acknowledged after %0d cycles", light, waited));
    tb_log::check(
        waited > 0 && waited <= 8, $sformatf(
        "a request of depth %0d below the collapse threshold took %0d cycles", light, waited));
    check_retention(1'b0, "acknowledged below the collapse threshold");
    lp_release();

    lp_request(rand_range(8, 15), 2000, waited);
    tb_log::info($sformatf("collapse depth acknowledged after %0d cycles", waited));
    tb_log::check(waited > 0, "a request at the collapse threshold was not acknowledged");
    check_retention(1'b1, "acknowledged at the collapse threshold");
    lp_release();
    check_retention(1'b0, "after the collapse request dropped without a core reset");

    // a core reset with the request held high, which the controller model
    // would drop, so it is raised again before the next clock edge
    lp_request(light, 200, waited);
    tb_log::check(waited > 0, "the second light request was not acknowledged");
    fork
      env.core_reset();
      begin
        wait (!env.vif.rst_n);
        env.vif.lp_req = 1'b1;
        env.vif.lp_wakeup = 4'(light);
      end
    join
    tb_log::check(env.vif.lp_req, "i_lp_req did not stay high through the core reset");
    for (int cycle = 0; cycle < 1000; cycle++) begin
      env.wait_cycles(1);
      if (env.vif.lp_ack) begin
        tb_log::error(
            $sformatf(
            "o_lp_ack rose %0d cycles after a core reset before i_lp_req was seen low", cycle + 1));
        break;
      end
    end
    check_retention(1'b0, "after the core reset with the request held");
    lp_release();
    lp_request(light, 200, waited);
    tb_log::check(waited > 0 && waited <= 8, $sformatf(
                  "a light request after the reset and a low i_lp_req took %0d cycles", waited));
    lp_release();
    lp_during_training(light);
  endtask

  // A request raised while a read eye runs is acknowledged only after the
  // sequence has ended and released the bus
  task lp_during_training(int depth);
    eye_result_t expected;
    bit done;
    bit failed;
    longint limit;
    env.init_block();
    quiet_controller();
    build_read_eye(1, 8'h01, 3);
    expected = env.ref_.read_eye(1, 8'h01, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    env.wait_cycles(rand_range(200, 1000));
    tb_log::check(env.vif.trn_req, "the read eye ended before the low-power request");
    env.vif.lp_req = 1'b1;
    env.vif.lp_wakeup = 4'(depth);
    while (env.vif.trn_req || env.vif.trn_gnt) begin
      tb_log::check(!env.vif.lp_ack, "low power acknowledged while a training sequence runs");
      env.wait_cycles(1);
    end
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) env.adopt_codes(expected, 8'h01);
    limit = env.cycle + 200;
    while (env.cycle < limit && !env.vif.lp_ack) env.wait_cycles(1);
    tb_log::check(env.vif.lp_ack, "low power not acknowledged after the read eye ended");
    lp_release();
  endtask
  // VREF-SET RUN ERRORS
  // A write eye on every lane whose Vref-set run meets a step kind that is
  // illegal there, or an MRR whose answer is lost. Either stops the write
  // eye before its first point, with the cause and the write-eye entry in
  // ERR_INFO, the exit sub-sequence run and nothing committed.
  task vref_set_error(int bad_kind, bit lost_mrr);
    bit done;
    bit failed;
    int index;
    step_outcome_t outcome;
    step_outcome_t outcomes[$];
    string what = lost_mrr ? "an unanswered MRR in the Vref-set run" : $sformatf(
        "step kind %0d in the Vref-set run", bad_kind
    );
    env.table_.clear();
    flow_start = env.table_.step_flow(
        STEP_WR_EYE,
        all_ranks,
        all_lanes,
        profile_of[STEP_WR_EYE],
        bursts,
        data_latency,
        16'hFFFF,
        9'h000,
        index
    );
    vref_set_entry = env.table_.vref_set_flow(all_lanes);
    set_vref_entry(vref_set_entry);
    if (lost_mrr) begin
      tbl_entry_t entry = env.table_.base(STEP_MRR, 1, all_lanes);
      entry.frame = lp5x_mrr(LP5X_MR_VENDOR);
      entry.wait_cyc = 16'd4;
      env.table_.place(vref_set_entry + 2, entry);
    end else begin
      env.table_.place(vref_set_entry + 1, env.table_.base(bad_kind, 1, all_lanes));
    end
    env.table_.load(env.apb);
    eye_index = index;
    env.ref_.reload();
    outcome.kind = STEP_WR_EYE;
    outcome.index = index;
    outcome.passed = 1'b0;
    outcome.cause = lost_mrr ? CAUSE_MRR_TIMEOUT : CAUSE_ILLEGAL;
    outcome.error_pin = 0;
    foreach (outcome.ran_rank[r]) begin
      outcome.ran_rank[r]  = (r == 0);
      outcome.committed[r] = 1'b0;
    end
    outcomes.push_back(outcome);
    // the run's frames and the points are optional, the exit is not
    plan_flow(flow_start, outcomes, 1'b1);
    env.phy.drop_next_reads = lost_mrr ? 1000 : 0;
    env.start_sequence(flow_start);
    env.wait_sequence_end(done, failed);
    env.phy.drop_next_reads = 0;
    tb_log::info($sformatf("%s: %0d frames of the write eye", what, env.sb.read_frames_in_step));
    check_end(outcome, done, failed);
    tb_log::check(env.sb.read_frames_in_step == 0, $sformatf(
                  "%s: %0d point frames before the error", what, env.sb.read_frames_in_step));
    check_all_ports($sformatf("after %s", what));
  endtask

  task test_vref_set_errors();
    step_outcome_t outcome;
    int illegal[$] = '{
        STEP_SAVE,
        STEP_CA_TRAIN,
        STEP_WCK_LVL,
        STEP_GATE,
        STEP_RD_LAT,
        STEP_RD_EYE,
        STEP_WR_EYE,
        11,
        12,
        13,
        14,
        15
    };
    illegal.shuffle();
    setup_training(0);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.passed, "the reference expected the read eye to pass");
    vref_set_error(illegal[0], 1'b0);
    vref_set_error(illegal[1], 1'b0);
    vref_set_error(0, 1'b1);
    run_step(STEP_WR_EYE, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.passed, "the reference expected the write eye after the errors to pass");
  endtask
  // CLOCK ENABLES
  bit enables_watching;
  logic [5:0] enables_seen[$];
  int frames_seen[$];

  task watch_enables();
    while (enables_watching) begin
      @(negedge env.vif.clk);
      enables_seen.push_back(env.vif.clk_en);
      frames_seen.push_back(env.sb.read_frames_in_step);
    end
  endtask

  // From the second point frame of a step to its last, thn_lvl (bit 4)
  // must be open exactly in CA training and WCK leveling, and thn_gate
  // (bit 5) exactly in gate training and read latency. Once the sequence
  // has ended every enable must be low.
  task enables_of_step(int kind);
    step_outcome_t outcome;
    int first = -1;
    int last = -1;
    int wrong = 0;
    bit lvl = kind inside {STEP_CA_TRAIN, STEP_WCK_LVL};
    bit gate = kind inside {STEP_GATE, STEP_RD_LAT};
    enables_seen.delete();
    frames_seen.delete();
    enables_watching = 1'b1;
    fork
      watch_enables();
    join_none
    if (kind == STEP_RD_LAT) env.phy.gate_check = 1'b0;
    run_step(kind, all_ranks, all_lanes, outcome);
    env.phy.gate_check = 1'b1;
    tb_log::check(outcome.passed, $sformatf("the reference expected step kind %0d to pass", kind));
    enables_watching = 1'b0;
    env.wait_cycles(2);
    foreach (frames_seen[i]) begin
      if (i == 0 || frames_seen[i] <= frames_seen[i-1]) continue;
      if (first < 0) first = i;
      last = i;
    end
    tb_log::check(first >= 0 && last > first + 1, $sformatf(
                  "step kind %0d: no point frames seen", kind));
    for (int i = first + 1; i < last; i++) begin
      if (enables_seen[i][4] == lvl && enables_seen[i][5] == gate) continue;
      if (wrong == 0)
        tb_log::error($sformatf(
                      "step kind %0d: o_clk_en %06b %0d cycles after its first point frame",
                      kind,
                      enables_seen[i],
                      i - first
                      ));
      wrong++;
    end
    $display("CLOCK ENABLES step kind %0d: %0d cycles checked, %0d wrong", kind, last - first - 1,
             wrong);
    env.wait_cycles(8);
    tb_log::check(env.vif.clk_en == '0, $sformatf(
                  "o_clk_en %06b with nothing running after step kind %0d", env.vif.clk_en, kind));
  endtask

  task test_clock_enables();
    int kinds[5] = '{STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE};
    setup_training(0);
    env.wait_cycles(8);
    tb_log::check(env.vif.clk_en == '0, $sformatf(
                  "o_clk_en %06b with nothing running after reset", env.vif.clk_en));
    foreach (kinds[k]) enables_of_step(kinds[k]);
  endtask
endclass
