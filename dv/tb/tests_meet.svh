// COMMANDS, ERRORS AND INTERRUPT CLEARS THAT MEET

// One abort against a read timeout
typedef struct {
  int     offset;   // cycles from the lost burst to the ABORT write
  longint written;  // cycles from the lost burst to the end of the write
  int     cause;
  bit     aborted;
} abort_trial_t;

class meet_tests extends error_tests;
  bit watching;
  longint done_rise;
  longint test_fall;

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"start_resume_meet", "abort_error_meet", "intr_clear_meet", "scan_mode_train",
                         "errcnt_saturate"};
  endfunction

  static task run(tb_env env, string name);
    meet_tests tests = new(env);
    case (name)
      "start_resume_meet": tests.test_start_resume_meet();
      "abort_error_meet": tests.test_abort_error_meet();
      "intr_clear_meet": tests.test_intr_clear_meet();
      "scan_mode_train": tests.test_scan_mode_train();
      "errcnt_saturate": tests.test_errcnt_saturate();
      default: tb_log::error($sformatf("unknown meet test %s", name));
    endcase
  endtask

  // START AND RESUME IN ONE WRITE
  // The second of two read eyes is aborted, so RESUME would restart at the
  // entry after the first one. START and RESUME written together must be
  // taken as START: the whole sequence runs from the start entry, the
  // aborted flag and ERR_INFO are cleared, and both steps commit.
  task test_start_resume_meet();
    eye_result_t first;
    eye_result_t second;
    int first_eye;
    int second_eye;
    int eye_ranks[int];
    int stop[int];
    int trigger = rand_range(20, 600);
    frame_item_t items[$];
    logic [15:0] pattern = 16'($urandom);
    logic [8:0] invert = 9'($urandom);
    logic [31:0] value;
    bit done;
    bit failed;
    setup_block();
    quiet_controller();
    default_eyes(0);
    env.program_rdc(pattern, invert);
    env.table_.clear();
    flow_start = env.table_.two_step_flow(all_ranks, 8'h0F, 8'hF0, 0, 3, pattern, invert, first_eye,
                                          second_eye);
    env.table_.load(env.apb);
    first  = env.ref_.read_eye(all_ranks, 8'h0F, env.profiles[0], 3);
    second = env.ref_.read_eye(all_ranks, 8'hF0, env.profiles[0], 3);
    tb_log::check(first.passed && second.passed, "the reference fails one of the two steps");
    eye_ranks[first_eye]  = 0;
    eye_ranks[second_eye] = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      eye_ranks[first_eye][r]  = 1'b1;
      eye_ranks[second_eye][r] = 1'b1;
    end

    // abort the second step
    stop[second_eye] = 1;
    env.plan_sequence(flow_start, eye_ranks, stop, 1'b1, items);
    env.sb.expect_frames(items);
    env.start_sequence(flow_start);
    while (!(env.sb.last_entry == second_eye && env.sb.reads_in_entry >= trigger)
           && !env.vif.intr[INTR_SEQ_DONE] && !env.vif.intr[INTR_SEQ_ERROR])
      env.wait_cycles(1);
    env.apb.write_ok(REG_CTRL, 32'h2);
    expect_error(CAUSE_ABORT_FW, second_eye, "abort of the second step");
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[2], $sformatf("STATUS 0x%08h after the abort lacks the aborted flag", value
                  ));
    env.adopt_codes(first, 8'h0F);

    // START and RESUME together
    stop[second_eye] = 0;
    env.plan_sequence(flow_start, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.control(32'h5);
    env.wait_sequence_end(done, failed);
    tb_log::check(done && !failed, $sformatf(
                  "START and RESUME together ended with done %0b error %0b", done, failed));
    env.apb.read_expect(REG_ERR_INFO, 32'h0, "ERR_INFO after START and RESUME together");
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(!value[2] && value[16+DEP_RD_EYE], $sformatf(
                  "STATUS 0x%08h after START and RESUME together", value));
    env.check_eye_results(first, all_ranks, 8'h0F, 1'b0);
    env.check_eye_results(second, all_ranks, 8'hF0, 1'b0);
    env.adopt_codes(first, 8'h0F);
    env.adopt_codes(second, 8'hF0);
    check_ports_committed("after START and RESUME together");
  endtask

  // ABORT AGAINST A READ TIMEOUT
  // One read burst of a read eye is lost, and ABORT is written offset
  // cycles after it (no ABORT when offset is negative).
  task abort_trial(int offset, int trigger, output abort_trial_t trial);
    longint dropped = -1;
    longint limit;
    logic [31:0] value;
    int rises = 0;
    bit last_error = 1'b0;
    bit done;
    bit failed;
    trial.offset  = offset;
    trial.written = -1;
    env.ref_.reload();
    plan_read_eye(stopped_eye(CAUSE_RD_TIMEOUT, 1), 1'b1, flow_start);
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
    if (offset >= 0) begin
      while (env.cycle < dropped + offset) env.wait_cycles(1);
      env.apb.write_ok(REG_CTRL, 32'h2);
      trial.written = env.cycle - dropped;
    end

    // one end, then nothing more
    env.wait_sequence_end(done, failed);
    tb_log::check(failed && !done, $sformatf(
                  "ABORT %0d cycles after a lost burst: sequence ended with done %0b error %0b",
                  offset,
                  done,
                  failed
                  ));
    env.apb.read_ok(REG_ERR_INFO, value);
    trial.cause = value[3:0];
    tb_log::check(value[14:8] == eye_index, $sformatf(
                  "ABORT %0d cycles after a lost burst: ERR_INFO 0x%08h, expected entry %0d",
                  offset,
                  value,
                  eye_index
                  ));
    env.apb.read_ok(REG_STATUS, value);
    trial.aborted = value[2];
    tb_log::check(value[1:0] == 2'b00, $sformatf(
                  "ABORT %0d cycles after a lost burst: STATUS 0x%08h after the end", offset, value
                  ));
    check_ports_committed($sformatf("after an ABORT %0d cycles after a lost burst", offset));
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    limit = env.cycle + 3000;
    while (env.cycle < limit) begin
      if (env.vif.intr[INTR_SEQ_ERROR] && !last_error) rises++;
      last_error = env.vif.intr[INTR_SEQ_ERROR];
      tb_log::check(!env.vif.trn_req, $sformatf(
                    "o_trn_req rose after the end, ABORT %0d cycles after the lost burst", offset));
      if (env.vif.trn_req) break;
      env.wait_cycles(1);
    end
    tb_log::check(rises == 0 && env.vif.intr == '0, $sformatf(
                  "o_intr %05b after the end was cleared, ABORT %0d cycles after the lost burst",
                  env.vif.intr,
                  offset
                  ));
    tb_log::info($sformatf(
                 "ABORT %0d cycles after the lost burst (written at %0d): cause %0d aborted %0b",
                 offset,
                 trial.written,
                 trial.cause,
                 trial.aborted
                 ));
  endtask

  // The read timeout of the point with the lost burst and an ABORT are
  // brought together by bisection on the ABORT's cycle, then ABORT is
  // written at every cycle around the meeting point. The first of the two
  // decides the cause (Specification, Requests that meet), and in every
  // trial the sequence must end once, with the exit sub-sequence run once
  // (the frame plan), SEQ_ERROR raised once, the search entry in ERR_INFO
  // and the committed codes at the ports. The specification leaves open
  // which cause wins when both fall in the same cycle, so near the meeting
  // point either cause is accepted, but the cause must change only once
  // along the ABORT's cycle.
  task test_abort_error_meet();
    abort_trial_t trial;
    abort_trial_t trials[$];
    int trigger = rand_range(5, 60);
    int early;
    int late;
    int middle;
    int calibration;
    longint latest_abort = -1000;
    longint earliest_timeout = 1 << 30;
    setup_block();
    quiet_controller();
    default_eyes(0);
    build_read_eye(1, all_lanes, 3);

    // no ABORT: the read timeout alone
    abort_trial(-1, trigger, trial);
    tb_log::check(trial.cause == CAUSE_RD_TIMEOUT && !trial.aborted, $sformatf(
                  "lost burst without ABORT: cause %0d aborted %0b", trial.cause, trial.aborted));

    // ABORT long before the timeout, and after the sequence ended
    early = 20;
    abort_trial(early, trigger, trial);
    tb_log::check(trial.cause == CAUSE_ABORT_FW && trial.aborted, $sformatf(
                  "ABORT before the read timeout: cause %0d aborted %0b", trial.cause, trial.aborted
                  ));
    trials.push_back(trial);
    late = 1024 + 2000;
    abort_trial(late, trigger, trial);
    tb_log::check(
        trial.cause == CAUSE_RD_TIMEOUT && !trial.aborted, $sformatf(
        "ABORT after the sequence ended: cause %0d aborted %0b", trial.cause, trial.aborted));

    // bisection
    while (late - early > 1) begin
      middle = (early + late) / 2;
      abort_trial(middle, trigger, trial);
      trials.push_back(trial);
      if (trial.cause == CAUSE_ABORT_FW) early = middle;
      else late = middle;
    end
    tb_log::info($sformatf(
                 "ABORT and the read timeout meet between offsets %0d and %0d", early, late));

    // every cycle around the meeting point, three times, since the APB
    // clock meets each cycle at another phase
    for (int pass = 0; pass < 3; pass++) begin
      for (int offset = early - 6; offset <= late + 6; offset++) begin
        abort_trial(offset, trigger, trial);
        trials.push_back(trial);
      end
    end

    foreach (trials[i]) begin
      tb_log::check(
          trials[i].cause inside {CAUSE_ABORT_FW, CAUSE_RD_TIMEOUT}, $sformatf(
          "ABORT %0d cycles after the lost burst: cause %0d", trials[i].offset, trials[i].cause));
      if (trials[i].cause == CAUSE_ABORT_FW) begin
        tb_log::check(trials[i].aborted, $sformatf(
                      "ABORT %0d cycles after the lost burst: cause ABORT_FW without STATUS.aborted",
                      trials[i].offset
                      ));
        if (trials[i].written > latest_abort) latest_abort = trials[i].written;
      end else if (trials[i].written < earliest_timeout) begin
        earliest_timeout = trials[i].written;
      end
    end
    // The write ends a whole APB cycle after the core may have taken it,
    // so the order is checked to within one APB cycle.
    tb_log::check(latest_abort <= earliest_timeout + 3, $sformatf(
                  "ABORT_FW from an ABORT written %0d cycles after the lost burst, RD_TIMEOUT from one written %0d cycles after it",
                  latest_abort,
                  earliest_timeout
                  ));
    calibration = 0;
    foreach (trials[i]) if (trials[i].cause == CAUSE_RD_TIMEOUT) calibration++;
    tb_log::check(
        calibration > 0 && latest_abort >= 0, $sformatf(
        "the sweep did not cross the meeting point: %0d trials with RD_TIMEOUT", calibration));
  endtask

  // INTERRUPT EVENT AND CLEAR IN ONE CYCLE
  // CFG_ERROR is set through INTR_TEST as a witness. One write clears it
  // and SEQ_DONE, so the fall of o_intr[3] shows the cycle of the clear and
  // the rise of o_intr[0] the cycle of the event.
  task watch_intr();
    while (watching) begin
      env.wait_cycles(1);
      if (done_rise < 0 && env.vif.intr[INTR_SEQ_DONE]) done_rise = env.cycle;
      if (test_fall < 0 && !env.vif.intr[INTR_CFG_ERROR]) test_fall = env.cycle;
    end
  endtask

  task intr_trial(int wait_length, int delay, output longint rise, output longint fall,
                  output logic [31:0] state);
    frame_item_t none[$];
    int index;
    longint limit;
    env.table_.clear();
    index = env.table_.wait_entry(wait_length);
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    env.sb.expect_frames(none);
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(index)});
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.apb.write_ok(REG_INTR_TEST, 32'h1 << INTR_CFG_ERROR);
    env.wait_cycles(4);
    tb_log::check(env.vif.intr == 5'b01000, $sformatf(
                  "o_intr %05b after INTR_TEST set CFG_ERROR", env.vif.intr));
    done_rise = -1;
    test_fall = -1;
    watching  = 1'b1;
    fork
      watch_intr();
    join_none
    env.control(32'h1);
    env.wait_cycles(delay);
    env.apb.write_ok(REG_INTR_STATE, (32'h1 << INTR_SEQ_DONE) | (32'h1 << INTR_CFG_ERROR));
    limit = env.cycle + wait_length + 2000;
    while (env.cycle < limit && (done_rise < 0 || env.vif.trn_req || env.vif.trn_gnt))
      env.wait_cycles(1);
    env.wait_cycles(8);
    watching = 1'b0;
    env.wait_cycles(2);
    rise = done_rise;
    fall = test_fall;
    env.apb.read_ok(REG_INTR_STATE, state);
  endtask

  // The WAIT before the END is moved until SEQ_DONE is set in the cycle of
  // the clear. Every SEQ_DONE must be seen, a clear before or in the cycle
  // of the event must leave the bit set (Specification, Interrupts), and a
  // later one must clear it.
  task test_intr_clear_meet();
    int wait_length = 60;
    int delay = rand_range(20, 40);
    int hits = 0;
    int early_clears = 0;
    int late_clears = 0;
    longint rise;
    longint fall;
    logic [31:0] state;
    setup_block();
    quiet_controller();
    env.ctrl.grant_delay_min = 2;
    env.ctrl.grant_delay_max = 2;
    env.apb.write_ok(REG_INTR_ENABLE, (32'h1 << INTR_SEQ_DONE) | (32'h1 << INTR_CFG_ERROR));
    for (int trial = 0; trial < 60 && hits < 4; trial++) begin
      intr_trial(wait_length, delay, rise, fall, state);
      tb_log::info($sformatf(
                   "WAIT %0d: SEQ_DONE at %0d, clear at %0d, INTR_STATE 0x%02h",
                   wait_length,
                   rise,
                   fall,
                   state[4:0]
                   ));
      tb_log::check(fall >= 0, $sformatf(
                    "WAIT %0d: the clear of CFG_ERROR was not seen", wait_length));
      if (rise < 0) begin
        tb_log::error(
            $sformatf(
            "WAIT %0d: SEQ_DONE never reached o_intr, the clear at %0d took it", wait_length, fall
            ));
        break;
      end
      tb_log::check(!state[INTR_CFG_ERROR], $sformatf(
                    "WAIT %0d: INTR_STATE 0x%02h after the clear", wait_length, state[4:0]));
      if (rise >= fall) begin
        tb_log::check(state[INTR_SEQ_DONE] && env.vif.intr[INTR_SEQ_DONE], $sformatf(
                      "WAIT %0d: SEQ_DONE at %0d lost to the clear at %0d", wait_length, rise, fall
                      ));
        if (rise == fall) hits++;
        else early_clears++;
      end else begin
        tb_log::check(
            !state[INTR_SEQ_DONE], $sformatf(
            "WAIT %0d: SEQ_DONE at %0d kept after the clear at %0d", wait_length, rise, fall));
        late_clears++;
      end
      wait_length = wait_length + int'(fall - rise) + ((trial % 3 == 2) ? rand_range(-1, 1) : 0);
      if (wait_length < 1) wait_length = 1;
    end
    tb_log::info(
        $sformatf(
        "clear before SEQ_DONE %0d, in its cycle %0d, after it %0d", early_clears, hits, late_clears
        ));
    tb_log::check(hits > 0, "SEQ_DONE never fell in the cycle of the clear");
  endtask

  // SCAN MODE
  // i_scan_mode opens every clock gate and sleeping moves nothing by a
  // cycle, so a read eye trained with scan mode high must match the
  // reference frame for frame and commit the same results. o_clk_en must
  // still show the functional enables (Specification, Clock gating). They
  // are not given cycle by cycle for thn_patgen, thn_cmp and thn_eye, nor
  // for thn_seq outside a WAIT, so those bits are checked by the rules that
  // are given: low while nothing runs, each high in a read eye, bit 0 low
  // through a WAIT and woken at both ends of it, bits 4 and 5 by their step
  // kinds. On top of that, scan mode must not change o_clk_en at all, so
  // the trace of a read eye under scan mode must equal that of the same read
  // eye with scan mode low, from the bus grant to the release.
  bit scan_watching;
  logic [5:0] scan_trace[$];
  int scan_grant;  // index of the first granted cycle in scan_trace
  int scan_release;  // index of the first cycle without o_trn_req

  task watch_scan_enables();
    bit prev_gnt = 1'b0;
    bit prev_req = 1'b0;
    scan_trace.delete();
    scan_grant   = -1;
    scan_release = -1;
    while (scan_watching) begin
      @(negedge env.vif.clk);
      scan_trace.push_back(env.vif.clk_en);
      if (scan_grant < 0 && env.vif.trn_gnt && !prev_gnt) scan_grant = scan_trace.size() - 1;
      if (scan_release < 0 && prev_req && !env.vif.trn_req) scan_release = scan_trace.size() - 1;
      prev_gnt = env.vif.trn_gnt;
      prev_req = env.vif.trn_req;
    end
  endtask

  task start_scan_watch();
    scan_watching = 1'b1;
    fork
      watch_scan_enables();
    join_none
    @(negedge env.vif.clk);
  endtask

  task stop_scan_watch();
    scan_watching = 1'b0;
    env.wait_cycles(2);
  endtask

  // Nothing runs and nothing is accessed, so every enable must be low
  task check_enables_idle(string when);
    int high = 0;
    logic [5:0] seen = '0;
    for (int count = 0; count < 64; count++) begin
      if (env.vif.clk_en != '0) high++;
      seen |= env.vif.clk_en;
      env.wait_cycles(1);
    end
    tb_log::check(high == 0, $sformatf(
                  "%s: o_clk_en %06b in %0d of 64 idle cycles with scan mode %0b",
                  when,
                  seen,
                  high,
                  env.vif.scan_mode
                  ));
  endtask

  // Every enable bit that was high in some cycle of the trace
  function logic [5:0] trace_union(int first, int last);
    logic [5:0] seen = '0;
    for (int i = first; i <= last && i < scan_trace.size(); i++) seen |= scan_trace[i];
    return seen;
  endfunction

  // thn_seq, thn_patgen, thn_cmp and thn_eye each have work in a read eye,
  // and thn_lvl and thn_gate have none
  function void check_read_eye_enables(string when);
    logic [5:0] seen = trace_union(0, scan_trace.size() - 1);
    int lvl_gate = 0;
    foreach (scan_trace[i]) if (scan_trace[i][5:4] != 2'b00) lvl_gate++;
    tb_log::check(seen[3:0] == 4'hF, $sformatf(
                  "%s: o_clk_en bits 3:0 seen %04b, each unit has work in a read eye", when, seen[3:0]
                  ));
    tb_log::check(lvl_gate == 0, $sformatf(
                  "%s: o_clk_en bit 4 or 5 high in %0d cycles of a read eye", when, lvl_gate));
    $display("SCAN MODE %s: %0d cycles, enables seen %06b", when, scan_trace.size(), seen);
  endfunction

  // A sequence of one WAIT: bit 0 must stay low while the WAIT counts and
  // rise again at its end, and no other unit has work while it counts
  task wait_sequence_enables(int length);
    frame_item_t none[$];
    bit done;
    bit failed;
    int run = 0;
    int longest = 0;
    int longest_end = -1;
    int others = 0;
    logic [5:0] outside = '0;
    int flow;
    env.table_.clear();
    flow = env.table_.wait_entry(length);
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    env.sb.expect_frames(none);
    env.wait_cycles(8);
    start_scan_watch();
    env.start_sequence(flow);
    env.wait_sequence_end(done, failed, length + 5000);
    stop_scan_watch();
    tb_log::check(done && !failed, $sformatf(
                  "WAIT of %0d cycles under scan mode ended with done %0b error %0b",
                  length,
                  done,
                  failed
                  ));
    foreach (scan_trace[i]) begin
      run = scan_trace[i][0] ? 0 : run + 1;
      if (run > longest) begin
        longest = run;
        longest_end = i;
      end
    end
    foreach (scan_trace[i]) begin
      if (i > longest_end - longest && i <= longest_end) begin
        if (scan_trace[i][5:1] != '0) others++;
      end else begin
        outside |= scan_trace[i];
      end
    end
    $display(
        "SCAN MODE WAIT of %0d cycles: bit 0 low for %0d cycles in a row, %0d cycles traced, enables %06b outside them",
        length, longest, scan_trace.size(), outside);
    tb_log::check(longest >= length - 4, $sformatf(
                  "WAIT of %0d cycles under scan mode: o_clk_en bit 0 low for at most %0d cycles in a row",
                  length,
                  longest
                  ));
    tb_log::check(longest_end >= 0 && trace_union(0, longest_end - longest) != '0
                  && trace_union(longest_end + 1, scan_trace.size() - 1) != '0, $sformatf(
                  "WAIT of %0d cycles under scan mode: o_clk_en bit 0 not high both before and after the WAIT",
                  length
                  ));
    tb_log::check(others == 0, $sformatf(
                  "WAIT of %0d cycles under scan mode: o_clk_en bits 5:1 high in %0d cycles of the count",
                  length,
                  others
                  ));
  endtask

  task test_scan_mode_train();
    eye_result_t expected;
    logic [5:0] scan_eye[$];
    int scan_eye_grant;
    int scan_eye_release;
    int compared = 0;
    int differ = 0;
    setup_block();
    quiet_controller();
    default_eyes(0);
    env.vif.scan_mode = 1'b1;
    env.wait_cycles(8);
    check_enables_idle("after reset");

    // read eye under scan mode
    start_scan_watch();
    run_read_eye(all_ranks, all_lanes, 3, expected);
    stop_scan_watch();
    tb_log::check(expected.passed, "the reference expected the read eye under scan mode to pass");
    check_ports_committed("after the read eye under scan mode");
    check_read_eye_enables("read eye");
    scan_eye = scan_trace;
    scan_eye_grant = scan_grant;
    scan_eye_release = scan_release;
    check_enables_idle("after the read eye");

    // the same read eye with scan mode low
    env.vif.scan_mode = 1'b0;
    env.wait_cycles(8);
    start_scan_watch();
    run_read_eye(all_ranks, all_lanes, 3, expected);
    stop_scan_watch();
    check_ports_committed("after the read eye that follows scan mode");
    tb_log::check(scan_eye_grant >= 0 && scan_eye_release > scan_eye_grant && scan_grant >= 0
                  && scan_release > scan_grant, "read eye: bus grant or release not seen");
    tb_log::check(scan_eye_release - scan_eye_grant == scan_release - scan_grant, $sformatf(
                  "read eye held the bus %0d cycles under scan mode and %0d without",
                  scan_eye_release - scan_eye_grant,
                  scan_release - scan_grant
                  ));
    for (int i = 0; i <= scan_release - scan_grant && scan_eye_grant + i < scan_eye.size(); i++) begin
      if (scan_grant + i >= scan_trace.size()) break;
      compared++;
      if (scan_eye[scan_eye_grant+i] == scan_trace[scan_grant+i]) continue;
      if (differ == 0)
        tb_log::error($sformatf(
                      "read eye: o_clk_en %06b under scan mode and %06b without, %0d cycles after the grant",
                      scan_eye[scan_eye_grant+i],
                      scan_trace[scan_grant+i],
                      i
                      ));
      differ++;
    end
    $display("SCAN MODE read eye traces: %0d cycles compared, %0d differ", compared, differ);
    tb_log::check(compared > 1000, $sformatf("read eye: only %0d cycles of o_clk_en compared", compared
                  ));

    // leveling and gate steps under scan mode, set up as in training
    env.vif.scan_mode = 1'b1;
    env.program_profile(PROFILE_SWEEP, sweep_profile());
    env.program_profile(PROFILE_LATENCY, latency_profile());
    env.apb.write_ok(REG_FIXED_CFG, 32'h0000_FFFF);
    env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
    env.wait_cycles(8);
    enables_of_step(STEP_WCK_LVL);
    enables_of_step(STEP_GATE);
    wait_sequence_enables(2000);
    check_enables_idle("after the WAIT");
    env.vif.scan_mode = 1'b0;
  endtask

  // ERROR COUNTER SATURATION
  // One read eye with 15 bursts per point over 32 coarse delays 32 codes
  // apart, 63 Vref rows and 32 fine passes, so the pins fail more than
  // 65,535 bursts. Every pin's RES_ERRCNT must be the reference's count
  // saturated at 65,535 (Specification, Error counters), and at least one
  // pin must saturate. The step may pass or fail as the reference says,
  // since a failed step counts its bursts all the same. Without per-bit deskew the pins of a lane share one
  // eye, since a coarse step this wide rarely finds a point common to nine
  // different eyes.
  task test_errcnt_saturate();
    eye_result_t expected;
    profile_cfg_t profile = env.profiles[0];
    int saturated = 0;
    logic [15:0] pattern = 16'($urandom);
    logic [8:0] invert = 9'($urandom);
    logic [31:0] value;
    bit done;
    bit failed;
    setup_block();
    quiet_controller();
    profile.delay_start = 0;
    profile.delay_step  = 32;
    profile.delay_count = 32;
    profile.vref_start  = 0;
    profile.vref_step   = 2;
    profile.vref_count  = 63;
    profile.fine_passes = 5;
    env.program_profile(0, profile);
    default_eyes(0);
    if (!build.per_bit_deskew) begin
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int p = 0; p < NUM_PINS; p++) begin
          env.phy.center[r][p] = env.phy.center[r][p-p%PINS_PER_LANE];
          env.phy.half_width[r][p] = env.phy.half_width[r][p-p%PINS_PER_LANE];
        end
      end
    end
    env.program_rdc(pattern, invert);
    env.table_.clear();
    flow_start = env.table_.read_eye_flow(all_ranks, all_lanes, 0, 15, pattern, invert, eye_index);
    env.table_.load(env.apb);
    expected = env.ref_.read_eye(all_ranks, all_lanes, profile, 15);
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    env.wait_sequence_end(done, failed, 2_000_000);
    check_outcome(expected, done, failed);
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      if (expected.error_count[pin] > 65535) saturated++;
      env.apb.write_ok(REG_RES_SEL, {23'b0, 1'b0, 1'b0, 7'(pin)});
      env.apb.read_ok(REG_RES_ERRCNT, value);
      tb_log::check(value == 32'(min_int(expected.error_count[pin], 65535)), $sformatf(
                    "pin %0d RES_ERRCNT 0x%08h, reference %0d failing bursts",
                    pin,
                    value,
                    expected.error_count[pin]
                    ));
    end
    tb_log::info($sformatf("%0d of %0d pins saturated", saturated, NUM_PINS));
    tb_log::check(saturated > 0, "no pin failed more than 65,535 bursts");
  endtask
endclass
