// HANDSHAKES KEPT THROUGH A CORE RESET

// The outputs of one cycle and the inputs that belong to it
typedef struct {
  bit rst_n;
  bit phyupd_req;
  bit phyupd_ack;
  bit ctrlupd_req;
  bit ctrlupd_ack;
  bit lp_req;
  bit lp_ack;
  bit trn_req;
  bit trn_gnt;
  bit frame;
  code_set_t codes;
} keep_sample_t;

// After next_cycle() the test sees the outputs of cycle env.cycle, and
// what it drives is sampled at the end of that cycle, as the controller
// model's drives are. The reset of these tests is timed to the cycle, so
// they drive i_rst_n, i_phyupd_ack and i_trn_gnt themselves.
class keep_tests extends core_reset_tests;
  localparam int UPDATE_AGE = 256;
  localparam int ROUND_INTERVAL = 2048;
  localparam int LP_LIMIT = 64;  // grant fall to o_lp_ack, a bound of the test
  localparam int SWITCH_LIMIT = 200;
  localparam int CHANGE_LANES = 8'h03;
  localparam int FIRST_LANES = 8'h0C;
  localparam int BUS_IDLE = 0;
  localparam int BUS_LP = 1;
  localparam int BUS_CTRLUPD = 2;

  keep_sample_t trace[longint];
  bit recording;
  bit recorder_started;
  longint out_of_reset;  // first cycle out of reset
  int rows;  // live rows, R

  // oscillator counts that make a step from either baseline the block may hold
  int step_counts[2];
  int count_index;

  // cut runs
  int change_start;
  int change_eye;
  int cut_start;
  int first_eye;
  int second_eye;
  logic [15:0] pattern;
  logic [8:0] invert;
  code_set_t live_set;

  // switches without a reset, by target
  int ack_length[2];
  int last_row[2];  // acknowledge cycle in which the last code changed

  function new(tb_env env);
    super.new(env);
    rows = 16 * build.num_ranks;
  endfunction

  static function bit knows(string name);
    return name inside {"keep_phyupd", "keep_bus", "keep_switch"};
  endfunction

  static task run(tb_env env, string name);
    keep_tests tests = new(env);
    env.ctrl.run_through_reset = 1'b1;
    case (name)
      "keep_phyupd": tests.test_keep_phyupd();
      "keep_bus": tests.test_keep_bus();
      "keep_switch": tests.test_keep_switch();
      default: tb_log::error($sformatf("unknown keep test %s", name));
    endcase
  endtask

  // SETUP
  // The small profile and eyes of the reset-in-state tests
  virtual function void default_eyes(int jitter);
    settled_eyes(0, 104, 20, 24, 44, 68, jitter, env.profiles[0], all_ranks, all_lanes);
  endfunction

  task program_small_profile();
    profile_cfg_t profile = default_profile();
    profile.delay_count = 14;
    profile.vref_start  = 40;
    profile.vref_step   = 8;
    profile.vref_count  = 5;
    env.program_profile(0, profile);
  endtask

  task setup_trained();
    setup_tracking_env();
    program_small_profile();
    build_tracking_table();
    train_fsp(0, 0);
  endtask

  // CYCLES AND TRACE
  task next_cycle(int count = 1);
    env.wait_cycles(count);
    #1;
  endtask

  task wait_until(longint cycle);
    while (env.cycle < cycle) next_cycle();
  endtask

  function keep_sample_t sample();
    keep_sample_t item;
    item.rst_n = env.vif.rst_n;
    item.phyupd_req = env.vif.phyupd_req;
    item.phyupd_ack = env.vif.phyupd_ack;
    item.ctrlupd_req = env.vif.ctrlupd_req;
    item.ctrlupd_ack = env.vif.ctrlupd_ack;
    item.lp_req = env.vif.lp_req;
    item.lp_ack = env.vif.lp_ack;
    item.trn_req = env.vif.trn_req;
    item.trn_gnt = env.vif.trn_gnt;
    item.frame = env.vif.trn_valid != '0;
    item.codes = snapshot();
    return item;
  endfunction

  // Samples are taken after the test's own drives of the cycle
  task start_trace();
    trace.delete();
    recording = 1'b1;
    if (recorder_started) return;
    recorder_started = 1'b1;
    fork
      forever begin
        env.wait_cycles(1);
        #2;
        if (recording) trace[env.cycle] = sample();
      end
    join_none
  endtask

  function keep_sample_t at(longint cycle);
    keep_sample_t none;
    if (trace.exists(cycle)) return trace[cycle];
    tb_log::error($sformatf("cycle %0d is not in the trace", cycle));
    return none;
  endfunction

  // First cycle from first to last in which o_trn_req, o_phyupd_req or
  // o_ctrlupd_ack has the given level, -1 when none
  function longint first_level(string port, bit level, longint first, longint last);
    for (longint cycle = first; cycle <= last; cycle++) begin
      keep_sample_t item = at(cycle);
      bit value;
      case (port)
        "o_trn_req": value = item.trn_req;
        "o_phyupd_req": value = item.phyupd_req;
        "o_ctrlupd_ack": value = item.ctrlupd_ack;
        "o_lp_ack": value = item.lp_ack;
        default: value = item.trn_gnt;
      endcase
      if (value == level) return cycle;
    end
    return -1;
  endfunction

  // Elements that differ between two sets, with the largest step
  function int count_moved(code_set_t a, code_set_t b, output int largest, output bit other_kind);
    int moved = 0;
    largest = 0;
    other_kind = 1'b0;
    for (int kind = 0; kind < 7; kind++) begin
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int index = 0; index < port_watch::kind_size(kind); index++) begin
          int step = port_watch::element(b, kind, r, index) - port_watch::element(a, kind, r, index);
          if (step == 0) continue;
          moved++;
          largest = max_int(largest, abs_int(step));
          if (kind != 0) other_kind = 1'b1;
        end
      end
    end
    return moved;
  endfunction

  // Read codes a window moved, by rank and lane. Only the two lanes of the
  // stepped oscillator may move.
  function void report_moved(code_set_t a, code_set_t b, string when);
    string list = "";
    bit stray = 1'b0;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int up = 0;
        int down = 0;
        for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++) begin
          if (b.rd_code[r][p] > a.rd_code[r][p]) up++;
          if (b.rd_code[r][p] < a.rd_code[r][p]) down++;
        end
        if (up + down == 0) continue;
        list = {list, $sformatf(" rank %0d lane %0d: %0d up %0d down,", r, lane, up, down)};
        if (r != 0 || lane > 1) stray = 1'b1;
      end
    end
    tb_log::info($sformatf("%s: read codes moved by the window:%s", when, list));
    tb_log::check(!stray, $sformatf("%s: the window moved read codes outside lanes 0 and 1 of rank 0", when));
  endfunction

  // Every element shows want from cycle first to last
  function void expect_codes(code_set_t want, longint first, longint last, string when);
    for (longint cycle = first; cycle <= last; cycle++) begin
      keep_sample_t item = at(cycle);
      if (same_codes(item.codes, want)) continue;
      tb_log::error($sformatf("%s: code ports differ in cycle %0d (checked from %0d to %0d)", when,
                              cycle, first, last));
      void'(compare_codes_of(item.codes, want, when));
      return;
    end
    tb_log::checks++;
  endfunction

  // First differing element, reported
  function bit compare_codes_of(code_set_t seen, code_set_t want, string when);
    for (int kind = 0; kind < 7; kind++) begin
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int index = 0; index < port_watch::kind_size(kind); index++) begin
          int value = port_watch::element(seen, kind, r, index);
          int expected = port_watch::element(want, kind, r, index);
          if (value == expected) continue;
          tb_log::info($sformatf("%s: %s[%0d][%0d] shows %0d, expected %0d", when,
                                 port_watch::kind_name(kind), r, index, value, expected));
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Every element shows its value of from or of to, changes at most once,
  // from the one to the other, and shows to from cycle settled on
  function void expect_move(code_set_t from, code_set_t to, longint first, longint settled,
                            longint last, string when);
    bit arrived[7][MAX_RANKS][NUM_PINS];
    bit failed = 1'b0;
    foreach (arrived[kind, r, index]) arrived[kind][r][index] = 1'b0;
    for (longint cycle = first; cycle <= last && !failed; cycle++) begin
      code_set_t seen = at(cycle).codes;
      for (int kind = 0; kind < 7 && !failed; kind++) begin
        for (int r = 0; r < build.num_ranks && !failed; r++) begin
          for (int index = 0; index < port_watch::kind_size(kind) && !failed; index++) begin
            int value = port_watch::element(seen, kind, r, index);
            int old_value = port_watch::element(from, kind, r, index);
            int new_value = port_watch::element(to, kind, r, index);
            failed = (value != old_value && value != new_value)
                     || ((arrived[kind][r][index] || cycle >= settled) && value != new_value);
            if (failed)
              tb_log::error($sformatf(
                            "%s: cycle %0d %s[%0d][%0d] shows %0d, moving from %0d to %0d, settled from cycle %0d",
                            when, cycle, port_watch::kind_name(kind), r, index, value, old_value,
                            new_value, settled));
            if (value == new_value) arrived[kind][r][index] = 1'b1;
          end
        end
      end
    end
    if (!failed) tb_log::checks++;
  endfunction

  // RESET
  // The APB clock is stopped by the caller, so the reset may be short.
  // i_rst_n is low from this cycle for hold cycles. The controller keeps
  // its handshakes. Returns in the first cycle with i_rst_n high.
  task keep_reset(int hold);
    reset_hold = hold;
    env.vif.rst_n = 1'b0;
    reset_begin = env.cycle;
    if (env.vif.trn_req) env.kept_release = 1'b1;
    env.ref_.core_reset();
    next_cycle(hold);
    env.vif.rst_n = 1'b1;
    reset_end = env.cycle;
    out_of_reset = reset_end + 2;
    env.sb.core_reset();
    foreach (env.pending_writes[channel]) env.pending_writes[channel].delete();
    foreach (env.phy.feedback[lane]) env.phy.feedback[lane].delete();
    env.ctrl.grant_wait  = -1;
    env.ctrl.phyupd_wait = -1;
    env.rdc_pattern = 16'h5A3C;
    env.rdc_invert = '0;
    foreach (env.profiles[p]) env.profiles[p] = reset_profile();
    tb_log::info($sformatf("core reset of %0d cycles in cycles %0d to %0d", hold, reset_begin,
                           reset_end - 1));
  endtask

  // The first access must start 8 running APB cycles after the reset
  task resume_apb();
    env.apb.start_clock();
    env.apb.wait_cycles(10);
    next_cycle();
  endtask

  task read_status(output logic [31:0] value);
    env.apb.read_ok(REG_STATUS, value);
    next_cycle();
  endtask

  // KEPT PHY-UPDATE REQUEST
  // Set point 0 trained and saved. A DQO count one threshold above the
  // baseline of rank 0 and channel 0 makes a step down of the 18 read
  // codes of lanes 0 and 1, and the controller holds the acknowledge until
  // the test gives it. The grant falls at an offset from the first reset
  // cycle, from 3 cycles before it (a window before the reset), over the
  // first reset cycle, the rise of i_rst_n and the first cycle out of
  // reset, to 40 cycles after the reset. The reset clears the tracking
  // settings, so nothing else can move a code.
  task test_keep_phyupd();
    int offsets[$];
    setup_trained();
    env.ctrl.phyupd_hold = 1'b1;
    osc_interval = ROUND_INTERVAL;
    osc_run = 512;
    upd_age = UPDATE_AGE;
    program_tracking(1'b0, 1'b1, 1'b0);
    wait_osc_rounds(1);
    tb_log::check(env.ref_.osc_known[0][1] && env.ref_.osc_valid[0][1],
                  "DQO baseline of rank 0 channel 0 not known to the reference");
    step_counts[0] = env.ref_.osc_base[0][1] + osc_threshold;
    step_counts[1] = env.ref_.osc_base[0][1];
    count_index = 0;
    start_trace();

    offsets = '{-3, -2, -1, 0, 1, 2};
    foreach (offsets[i]) phyupd_round(offsets[i], (i % 2 == 0) ? 4 : rand_range(5, 20));
    for (int hold = 4; hold <= 20; hold += 16) begin
      offsets = '{hold - 1, hold, hold + 1, hold + 2, hold + 3, hold + 6};
      foreach (offsets[i]) phyupd_round(offsets[i], hold);
    end
    phyupd_round(rand_range(25, 40), rand_range(4, 20));
    recording = 1'b0;
  endtask

  // A step of the DQO oscillator of rank 0 and channel 0 and its request
  task wait_request(string when);
    for (int attempt = 0; attempt < 2 && !env.vif.phyupd_req; attempt++) begin
      longint limit = env.cycle + 2 * osc_interval + upd_age + 1000;
      env.drift.osc_base[0][0][1] = step_counts[count_index];
      while (env.cycle < limit && !env.vif.phyupd_req) next_cycle();
      if (!env.vif.phyupd_req) count_index = 1 - count_index;
    end
    tb_log::check(env.vif.phyupd_req, $sformatf("%s: no PHY-update request from tracking", when));
    next_cycle(rand_range(2, 40));
    tb_log::check(env.vif.phyupd_req && !env.vif.phyupd_ack && !env.vif.trn_req, $sformatf(
                  "%s: o_phyupd_req %0b i_phyupd_ack %0b o_trn_req %0b before the reset", when,
                  env.vif.phyupd_req, env.vif.phyupd_ack, env.vif.trn_req));
  endtask

  // offset: grant cycle minus the first reset cycle
  task phyupd_round(int offset, int hold);
    string when = $sformatf("grant at %0d from a reset of %0d cycles", offset, hold);
    code_set_t prior;
    code_set_t after;
    longint grant;
    longint window;
    longint drop;
    longint earliest;
    longint latest;
    longint last;
    longint limit;
    int moved;
    int largest;
    bit other_kind;

    trace.delete();
    program_tracking(1'b0, 1'b1, 1'b0);
    wait_request(when);
    prior = snapshot();
    env.apb.stop_clock();
    next_cycle();
    reset_begin = env.cycle + 4 + max_int(0, -offset);
    grant = reset_begin + offset;
    window = grant + 1;
    fork
      begin
        wait_until(grant);
        env.vif.phyupd_ack = 1'b1;
      end
      begin
        wait_until(reset_begin);
        keep_reset(hold);
      end
    join
    limit = (grant > out_of_reset ? grant : out_of_reset) + 60;
    while (env.cycle < limit && env.vif.phyupd_req) next_cycle();
    next_cycle(30);
    last = env.cycle - 1;

    // the drop
    drop = first_level("o_phyupd_req", 1'b0, grant, last);
    if (offset <= -3) begin
      earliest = grant + 3;
      latest = grant + 3;
    end else if (offset <= 0) begin
      earliest = reset_begin + 1;
      latest = reset_begin + 1;
    end else if (grant >= out_of_reset) begin
      earliest = grant + 3;
      latest = grant + 3;
    end else begin
      earliest = out_of_reset + 3;
      latest = out_of_reset + 3;
    end
    tb_log::check(first_level("o_phyupd_req", 1'b0, reset_begin - 4, grant) < 0, $sformatf(
                  "%s: o_phyupd_req low before the grant", when));
    tb_log::check(drop >= earliest && drop <= latest, $sformatf(
                  "%s: o_phyupd_req dropped in cycle %0d, expected %0d to %0d (reset in cycles %0d to %0d, grant in %0d)",
                  when, drop, earliest, latest, reset_begin, reset_end - 1, grant));
    tb_log::check(first_level("o_phyupd_req", 1'b1, drop, last) < 0, $sformatf(
                  "%s: o_phyupd_req rose again after its drop", when));
    tb_log::info($sformatf("%s: reset in cycles %0d to %0d, grant in %0d, request dropped in %0d",
                           when, reset_begin, reset_end - 1, grant, drop));

    // the codes: only a window before the reset moves them, in the second
    // cycle after its grant
    after = at(last).codes;
    if (window < reset_begin) begin
      expect_codes(prior, reset_begin - 4, grant + 1, when);
      expect_codes(after, grant + 2, last, when);
      moved = count_moved(prior, after, largest, other_kind);
      tb_log::check(moved > 0 && largest == 1 && !other_kind, $sformatf(
                    "%s: the window before the reset moved %0d elements, the largest by %0d, other kinds %0b",
                    when, moved, largest, other_kind));
      report_moved(prior, after, when);
    end else begin
      expect_codes(prior, reset_begin - 4, last, when);
    end
    for (longint cycle = reset_begin; cycle <= last; cycle++)
      tb_log::check(!at(cycle).frame && !at(cycle).trn_req, $sformatf(
                    "%s: bus requested in cycle %0d", when, cycle));
    resume_apb();
  endtask

  // DRAIN OF A KEPT BUS
  // Set point 0 trained and saved. A read eye of rank 0 and lanes 0 and 1
  // on a changed device makes the live set differ from the saved one. Then
  // a sequence of two read eyes, lanes 2 and 3 first, is cut by a core
  // reset while the bus is granted, in the first eye (no training commit
  // of the cut run) or in the second (after the commit of the first). The
  // kept bus must reload set point 0 in the second case only. Firmware
  // writes START and RESUME while the bus is kept, and the controller
  // raises a low-power request or a controller update for the live FSP.
  task test_keep_bus();
    setup_trained();
    build_cut_table();
    start_trace();
    change_live("first change");
    cut_round(1'b0, 1, 4, BUS_LP);
    cut_round(1'b0, 0, 20, BUS_CTRLUPD);
    cut_round(1'b1, 1, rand_range(5, 19), BUS_LP);
    change_live("second change");
    cut_round(1'b1, rand_range(2, 3), 20, BUS_CTRLUPD);
    cut_round(1'b1, 1, rand_range(4, 8), BUS_IDLE);
    recording = 1'b0;
  endtask

  task build_cut_table();
    pattern = 16'($urandom);
    invert  = 9'($urandom);
    env.program_rdc(pattern, invert);
    env.table_.clear();
    change_start = env.table_.read_eye_flow(1, CHANGE_LANES, 0, 3, pattern, invert, change_eye);
    // its exit also takes channel 1 out of the training mode a cut run left
    for (int index = env.table_.entries[change_eye].exit_idx;
         env.table_.entries[index].kind != STEP_END; index++)
      env.table_.entries[index].lane_mask = CHANGE_LANES | FIRST_LANES;
    cut_start = env.table_.two_step_flow(1, FIRST_LANES, CHANGE_LANES, 0, 3, pattern, invert,
                                         first_eye, second_eye);
    env.table_.load(env.apb);
  endtask

  // New eyes, and a read eye of rank 0 and lanes 0 and 1 without a SAVE
  task change_live(string when);
    eye_result_t expected;
    bit done;
    bit failed;
    bit differ = 1'b0;
    default_eyes(0);
    eye_index = change_eye;
    expected = env.ref_.read_eye(1, CHANGE_LANES, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, change_start);
    env.start_sequence(change_start);
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, 1, CHANGE_LANES, 1'b0);
      env.adopt_codes(expected, CHANGE_LANES);
    end
    live_set = snapshot();
    for (int p = 0; p < 2 * PINS_PER_LANE; p++)
      if (live_set.rd_code[0][p] != fsp_codes[0].rd_code[0][p]) differ = 1'b1;
    tb_log::check(expected.passed && differ, $sformatf(
                  "%s: read eye passed %0b, live read codes differ from set point 0 %0b", when,
                  expected.passed, differ));
  endtask

  // trigger: read frames of the cut eye before the reset, 0 for a point
  // near the end of the first eye
  task cut_round(bit after_commit, int trigger, int hold, int stimulus);
    string side = after_commit ? "after" : "before";
    string when = $sformatf("cut %0s the commit after %0d reads, reset of %0d cycles", side,
                            trigger, hold);
    eye_result_t first;
    code_set_t committed;
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    int cut_eye = after_commit ? second_eye : first_eye;
    int reads;
    longint limit;
    longint grant_seen;
    longint release_first;
    longint release_last;
    longint fall;
    longint gnt_fall;
    longint last;
    logic [31:0] status;
    bit reload;
    bit in_cut_eye = 1'b0;

    // the prediction of the first eye, whose commit the second needs
    env.ref_.save_live();
    first = env.ref_.read_eye(1, FIRST_LANES, env.profiles[0], 3);
    env.ref_.restore_live();
    tb_log::check(first.passed, {when, ": the reference fails the first read eye"});
    committed = live_set;
    for (int lane = 2; lane < 4; lane++) begin
      committed.rd_vref[0][lane] = vref_t'(first.vref[0][lane]);
      for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++)
        committed.rd_code[0][p] = code_t'(first.code[0][p]);
    end
    reads = 0;
    for (int i = 0; i < first.points; i++) reads += 3;
    if (trigger == 0) trigger = max_int(1, reads - rand_range(0, 3));
    eye_ranks[first_eye] = 1;
    eye_ranks[second_eye] = 1;
    stop[first_eye] = 0;
    stop[second_eye] = 0;
    env.plan_sequence(cut_start, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.sb.relax_plan();
    env.dram_check_on_release = 1'b0;

    trace.delete();
    env.start_sequence(cut_start);
    env.apb.stop_clock();
    next_cycle();
    limit = env.cycle + 1_000_000;
    while (env.cycle < limit && !(env.sb.last_entry == cut_eye && env.sb.reads_in_entry >= trigger)
           && !(in_cut_eye && env.sb.last_entry != cut_eye)
           && !env.vif.intr[INTR_SEQ_DONE] && !env.vif.intr[INTR_SEQ_ERROR]) begin
      if (env.sb.last_entry == cut_eye) in_cut_eye = 1'b1;
      next_cycle();
    end
    tb_log::check(env.vif.trn_req && env.vif.trn_gnt && env.sb.last_entry == cut_eye, $sformatf(
                  "%s: the sequence was not in entry %0d with the bus granted", when, cut_eye));
    keep_reset(hold);
    resume_apb();

    // firmware and controller while the bus is kept
    case (stimulus)
      BUS_LP: begin
        env.ctrl.lp_hold_manual = 1'b1;
        env.vif.lp_wakeup = 4'd2;
        env.vif.lp_req = 1'b1;
      end
      BUS_CTRLUPD: env.ctrl.start_ctrlupd(env.ctrl.live_fsp);
      default: ;
    endcase
    read_status(status);
    tb_log::check(status[0] && status[1], $sformatf(
                  "%s: STATUS 0x%08h while the granted bus is kept", when, status));
    env.apb.write_ok(REG_CTRL, 32'h1);
    env.apb.write_ok(REG_CTRL, 32'h4);
    read_status(status);
    tb_log::check(status[0] && status[1], $sformatf(
                  "%s: STATUS 0x%08h after START and RESUME under the kept bus", when, status));

    limit = out_of_reset + READ_TIMEOUT + rows + 200;
    while (env.cycle < limit && env.vif.trn_req) next_cycle();
    while (env.cycle < limit && env.vif.trn_gnt) next_cycle();
    next_cycle(4);
    read_status(status);
    tb_log::check(!status[0] && !status[1], $sformatf(
                  "%s: STATUS 0x%08h after the kept bus was released", when, status));
    case (stimulus)
      BUS_LP: begin
        limit = env.cycle + LP_LIMIT;
        while (env.cycle < limit && !env.vif.lp_ack) next_cycle();
        tb_log::check(env.vif.lp_ack, {when, ": low power not acknowledged after the release"});
        env.vif.lp_req = 1'b0;
        next_cycle(4);
        env.ctrl.lp_hold_manual = 1'b0;
      end
      BUS_CTRLUPD: begin
        limit = env.cycle + 400;
        while (env.cycle < limit && env.vif.ctrlupd_req) next_cycle();
        tb_log::check(!env.vif.ctrlupd_req, {when, ": controller update not finished"});
      end
      default: ;
    endcase
    next_cycle(300);
    last = env.cycle - 1;

    // the kept bus
    fall = first_level("o_trn_req", 1'b0, reset_begin, last);
    gnt_fall = first_level("i_trn_gnt", 1'b0, reset_begin, last);
    grant_seen = first_level("i_trn_gnt", 1'b1, out_of_reset, last);
    release_first = out_of_reset + READ_TIMEOUT + 2;
    release_last = (grant_seen >= 0 && grant_seen + rows + 6 > release_first) ?
        grant_seen + rows + 6 : release_first;
    tb_log::check(at(reset_begin).trn_req && at(reset_begin).trn_gnt, $sformatf(
                  "%s: bus not held in the first reset cycle", when));
    tb_log::check(fall >= release_first && fall <= release_last, $sformatf(
                  "%s: o_trn_req fell in cycle %0d, first cycle out of reset %0d, expected %0d to %0d",
                  when, fall, out_of_reset, release_first, release_last));
    tb_log::check(first_level("o_trn_req", 1'b1, fall, last) < 0, $sformatf(
                  "%s: o_trn_req rose again after the release, START or RESUME was taken", when));
    // The outputs of the first reset cycle are those of a running block
    for (longint cycle = reset_begin + 1; cycle <= last; cycle++) begin
      keep_sample_t item = at(cycle);
      if (item.frame || item.phyupd_req || (cycle < fall && item.lp_ack)
          || (cycle < fall && item.ctrlupd_ack)) begin
        tb_log::error($sformatf(
                      "%s: cycle %0d under the kept bus: frame %0b o_phyupd_req %0b o_lp_ack %0b o_ctrlupd_ack %0b",
                      when, cycle, item.frame, item.phyupd_req, item.lp_ack, item.ctrlupd_ack));
        break;
      end
    end
    if (stimulus == BUS_CTRLUPD)
      tb_log::check(first_level("o_ctrlupd_ack", 1'b1, fall, last) >= fall, $sformatf(
                    "%s: the controller update was not acknowledged after the release", when));
    tb_log::info($sformatf(
                 "%s: reset in cycles %0d to %0d, o_trn_req fell in %0d, i_trn_gnt in %0d",
                 when, reset_begin, reset_end - 1, fall, gnt_fall));

    // The trial codes hold until the block leaves reset. The live codes
    // show from the cycle after, and a reload moves them to set point 0
    // before the release.
    reload = after_commit;
    expect_codes(at(reset_begin).codes, reset_begin, out_of_reset, {when, ", trial codes"});
    if (reload) begin
      expect_move(committed, fsp_codes[0], out_of_reset + 1, fall, last, {when, ", reload"});
      env.ref_.load_fsp(0);
      live_set = fsp_codes[0];
    end else begin
      expect_codes(live_set, out_of_reset + 1, last, {when, ", live codes"});
      env.ref_.restore_live();
    end

    // firmware sets the registers up again
    program_small_profile();
    env.program_rdc(pattern, invert);
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    env.dram_check_on_release = 1'b1;
  endtask

  // SWITCH CUT WITH AN UNGRANTED KEPT BUS
  // Set points 0 and 1 trained and saved. The controller withholds the bus
  // grant, as one busy with its own frequency change would. A sequence is
  // started, so o_trn_req waits, and the controller switches to the other
  // set point, which the block acknowledges at once. A core reset begins in
  // a cycle of the acknowledge: at its start, around the cycle in which the
  // last loaded row shows, and in its last cycles. Then a controller update
  // for the live FSP comes while the kept request waits, and the grant
  // follows, around the cycle in which the R + 6 bound passes the read
  // timeout.
  task test_keep_switch();
    setup_trained();
    switch_to(1);
    train_fsp(1, 0);
    switch_to(0);
    void'(compare_codes(fsp_codes[0], "set point 0 loaded again"));
    tb_log::check(!same_codes(fsp_codes[0], fsp_codes[1]), "set points 0 and 1 hold the same codes");
    env.ctrl.grant_delay_min = 1_000_000;
    env.ctrl.grant_delay_max = 1_000_000;
    env.ctrl.grant_wait = -1;
    start_trace();

    // the acknowledge of a switch each way without a reset, for the positions
    switch_round(-1, 0, 0);
    switch_round(-1, 0, 0);
    for (int i = 0; i < 8; i++) begin
      int target = 1 - env.ctrl.live_fsp;
      int positions[8] = '{
          0,
          1,
          2,
          last_row[target] - 1,
          last_row[target],
          last_row[target] + 1,
          ack_length[target] - 2,
          ack_length[target] - 1
      };
      int delays[8] = '{-3, -1, 0, 1, 3, 400, -200, 0};
      int hold = (i % 3 == 0) ? 4 : ((i % 3 == 1) ? 20 : rand_range(5, 19));
      switch_round(max_int(0, positions[i]), hold, delays[i]);
    end
    switch_to(1 - env.ctrl.live_fsp);
    void'(compare_codes(fsp_codes[env.ctrl.live_fsp], "set point loaded after the last cut switch"));
    recording = 1'b0;
  endtask

  // position: reset from this cycle of the acknowledge, -1 for none.
  // delay: the grant relative to the cycle in which R + 6 passes T + 2.
  // Without a reset, the acknowledge length and the cycle of it in which
  // the last code changed are kept for the target.
  task switch_round(int position, int hold, int delay);
    int live = env.ctrl.live_fsp;
    int target = 1 - live;
    string when = (position < 0) ? $sformatf("switch to %0d without a reset", target) :
        $sformatf("switch to %0d, reset of %0d cycles from cycle %0d of the acknowledge", target,
                  hold, position);
    longint rise;
    longint ack_fall;
    longint limit;
    longint grant;
    longint fall;
    longint release_first;
    longint release_last;
    longint update;
    longint update_ack;
    longint last;
    logic [31:0] value;

    trace.delete();
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(flows.train_start)});
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.apb.write_ok(REG_CTRL, 32'h1);
    env.apb.stop_clock();
    next_cycle(8);
    tb_log::check(env.vif.trn_req && !env.vif.trn_gnt, $sformatf(
                  "%s: o_trn_req %0b i_trn_gnt %0b after START", when, env.vif.trn_req,
                  env.vif.trn_gnt));
    void'(compare_codes(fsp_codes[live], {when, ": codes before the switch"}));

    env.ctrl.start_ctrlupd(target);
    limit = env.cycle + 50;
    while (env.cycle < limit && !env.vif.ctrlupd_ack) next_cycle();
    rise = env.cycle;
    tb_log::check(env.vif.ctrlupd_ack, {when, ": switch not acknowledged"});

    if (position >= 0) begin
      wait_until(rise + position);
      keep_reset(hold);
    end
    limit = env.cycle + 400;
    while (env.cycle < limit && (env.vif.ctrlupd_ack || env.vif.ctrlupd_req)) next_cycle();
    next_cycle(30);
    last = env.cycle - 1;
    ack_fall = first_level("o_ctrlupd_ack", 1'b0, rise, last);

    if (position < 0) begin
      ack_length[target] = int'(ack_fall - rise);
      last_row[target] = 0;
      for (longint cycle = rise; cycle < ack_fall; cycle++)
        if (!same_codes(at(cycle).codes, at(cycle - 1).codes)) last_row[target] = int'(cycle - rise);
      tb_log::info($sformatf("%s: acknowledge of %0d cycles, last code change in cycle %0d of it",
                             when, ack_length[target], last_row[target]));
    end else begin
      if (position == ack_length[target] - 1) begin
        tb_log::check(ack_fall == reset_begin + 1, $sformatf(
                      "%s: reset in the last acknowledge cycle, o_ctrlupd_ack fell in cycle %0d, expected %0d",
                      when, ack_fall, reset_begin + 1));
      end else begin
        tb_log::check(ack_fall >= out_of_reset && ack_fall <= reset_end + SWITCH_LIMIT, $sformatf(
                      "%s: o_ctrlupd_ack fell in cycle %0d, the reset ended in cycle %0d",
                      when, ack_fall, reset_end));
      end
    end
    tb_log::check(first_level("o_ctrlupd_ack", 1'b1, ack_fall, last) < 0, $sformatf(
                  "%s: o_ctrlupd_ack rose again after the controller's request", when));
    tb_log::check(ack_fall > 0 && same_codes(at(ack_fall - 1).codes, fsp_codes[target]), $sformatf(
                  "%s: target codes not shown in the last acknowledge cycle %0d", when,
                  ack_fall - 1));
    expect_move(fsp_codes[live], fsp_codes[target], rise, ack_fall, last, when);
    tb_log::check(env.ctrl.live_fsp == target, $sformatf(
                  "%s: the controller runs set point %0d", when, env.ctrl.live_fsp));
    for (longint cycle = rise; cycle <= last; cycle++)
      tb_log::check(at(cycle).trn_req && !at(cycle).frame, $sformatf(
                    "%s: cycle %0d: o_trn_req %0b frame %0b while the request waits", when, cycle,
                    at(cycle).trn_req, at(cycle).frame));
    if (position >= 0) resume_apb();
    else env.apb.start_clock();
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[1:0] == target && value[7:4] == 4'b0011 && value[9], $sformatf(
                  "%s: FSP_STATUS 0x%08h", when, value));

    // a controller update for the live FSP while the request still waits
    next_cycle();
    update = env.cycle;
    env.ctrl.start_ctrlupd(target);
    limit = env.cycle + 100;
    while (env.cycle < limit && env.vif.ctrlupd_req) next_cycle();
    next_cycle(4);
    update_ack = first_level("o_ctrlupd_ack", 1'b1, update, env.cycle - 1);
    tb_log::check(update_ack > update && update_ack <= update + ACK_LIMIT
                  && first_level("o_ctrlupd_ack", 1'b0, update_ack, env.cycle - 1) == update_ack + 2,
                  $sformatf("%s: controller update while the request waits, raised in cycle %0d, acknowledged in %0d",
                            when, update, update_ack));
    expect_codes(fsp_codes[target], update, env.cycle - 1, {when, ", controller update"});

    // the grant
    if (position < 0) begin
      grant = env.cycle + 1;
    end else begin
      grant = out_of_reset + READ_TIMEOUT + 2 - rows - 6 + delay;
      if (grant <= env.cycle) grant = env.cycle + 1;
    end
    wait_until(grant);
    env.vif.trn_gnt = 1'b1;
    limit = grant + READ_TIMEOUT + 200;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) next_cycle();
    next_cycle(100);
    last = env.cycle - 1;
    fall = first_level("o_trn_req", 1'b0, grant, last);
    tb_log::check(fall > grant, $sformatf("%s: o_trn_req fell in cycle %0d, granted in %0d", when,
                                          fall, grant));
    if (position >= 0) begin
      release_first = out_of_reset + READ_TIMEOUT + 2;
      release_last = (grant + rows + 6 > release_first) ? grant + rows + 6 : release_first;
      tb_log::check(fall >= release_first && fall <= release_last, $sformatf(
                    "%s: o_trn_req fell in cycle %0d, granted in %0d, first cycle out of reset %0d, expected %0d to %0d",
                    when, fall, grant, out_of_reset, release_first, release_last));
    end
    for (longint cycle = grant; cycle <= last; cycle++) begin
      keep_sample_t item = at(cycle);
      if (item.frame || (cycle > fall && item.trn_req)) begin
        tb_log::error($sformatf("%s: cycle %0d after the grant: frame %0b o_trn_req %0b", when,
                                cycle, item.frame, item.trn_req));
        break;
      end
    end
    expect_codes(fsp_codes[target], grant, last, {when, ", kept bus released"});
    tb_log::info($sformatf(
                 "%s: acknowledge from %0d to %0d, reset in cycles %0d to %0d, granted in %0d, o_trn_req fell in %0d",
                 when, rise, ack_fall - 1, reset_begin, reset_end - 1, grant, fall));
    if (position >= 0) begin
      program_small_profile();
      env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    end
  endtask
endclass
