// BUS GRANT KEPT AFTER THE REQUEST

typedef enum int {
  BUS_RUN_OTHER,
  BUS_RUN_START,
  BUS_RUN_READ,
  BUS_RUN_REMEASURE
} bus_run_kind_t;

// One borrow of the training bus, in cycles of the block
typedef struct {
  bus_run_kind_t kind;
  longint rise;  // o_trn_req rises
  longint fall;  // o_trn_req falls
  longint release_cycle;  // first cycle with i_trn_gnt low after the fall
  int linger;  // cycles with i_trn_gnt high and o_trn_req low
} bus_run_t;

// Every borrow with its kind, told by the flow whose first frame it sent.
// Inputs are seen here one cycle after the outputs of the cycle they
// belong to, so the release cycle is the one before i_trn_gnt is seen low.
class grant_monitor extends track_monitor;
  int start_entry = -1;
  int read_entry = -1;
  int remeasure_entry = -1;
  bus_run_t runs[$];
  bus_run_t current;
  bit prev_trn_req;
  bit releasing;
  int unsigned starts_at_rise;
  int unsigned reads_at_rise;
  int unsigned remeasures_at_rise;
  int unsigned early_rises;  // o_trn_req up again before the release cycle

  function new(virtual tb_dut_if vif, build_t build, scoreboard sb, table_builder table_,
               ref_model ref_, drift_model drift);
    super.new(vif, build, sb, table_, ref_, drift);
  endfunction

  function int unsigned flow_count(int entry);
    return plans_started.exists(entry) ? plans_started[entry] : 0;
  endfunction

  function bus_run_kind_t run_kind();
    if (flow_count(start_entry) != starts_at_rise) return BUS_RUN_START;
    if (flow_count(read_entry) != reads_at_rise) return BUS_RUN_READ;
    if (flow_count(remeasure_entry) != remeasures_at_rise) return BUS_RUN_REMEASURE;
    return BUS_RUN_OTHER;
  endfunction

  function void close_run(longint release_cycle);
    current.release_cycle = release_cycle;
    current.linger = int'(release_cycle - current.fall);
    current.kind = run_kind();
    runs.push_back(current);
    releasing = 1'b0;
    if (runs.size() <= 60)
      tb_log::info($sformatf(
                   "bus run %0d (kind %0d): o_trn_req from cycle %0d to %0d, release cycle %0d",
                   runs.size(),
                   current.kind,
                   current.rise,
                   current.fall,
                   current.release_cycle
                   ));
  endfunction

  virtual function void step(longint cycle);
    super.step(cycle);
    if (vif.rst_n) begin
      // rise
      if (vif.trn_req && !prev_trn_req) begin
        if (releasing) begin
          early_rises++;
          close_run(cycle - 1);
        end
        current.rise = cycle;
        current.fall = -1;
        current.release_cycle = -1;
        starts_at_rise = flow_count(start_entry);
        reads_at_rise = flow_count(read_entry);
        remeasures_at_rise = flow_count(remeasure_entry);
      end

      // fall and release
      if (!vif.trn_req && prev_trn_req) begin
        current.fall = cycle;
        releasing = 1'b1;
      end else if (releasing && !vif.trn_gnt) begin
        close_run(cycle - 1);
      end
    end
    prev_trn_req = vif.trn_req;
  endfunction
endclass

class grant_tests extends track_tests;
  localparam int RUNS_PER_KIND = 2;
  int remeasure_interval = 6000;
  grant_monitor watch;

  // PHASE
  int phase_linger;
  int phase_first;  // first run released under the phase's grant time
  int unsigned phase_remeasures;
  int unsigned phase_beats;

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"grant_linger"};
  endfunction

  static task run(tb_env env, string name);
    grant_tests tests = new(env);
    case (name)
      "grant_linger": tests.test_grant_linger();
      default: tb_log::error($sformatf("unknown grant test %s", name));
    endcase
  endtask

  function string kind_name(bus_run_kind_t kind);
    case (kind)
      BUS_RUN_START: return "oscillator start";
      BUS_RUN_READ: return "oscillator read";
      BUS_RUN_REMEASURE: return "re-measure";
      default: return "sequence";
    endcase
  endfunction

  // Bus free and the last run closed by the monitor, which may see the
  // last release one call after the test does
  task wait_idle();
    do begin
      while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
      env.wait_cycles(1);
    end while (env.vif.trn_req || env.vif.trn_gnt);
  endtask

  // The controller drops the grant exactly `linger` cycles after the
  // request from the next release on. Called with the bus idle.
  function void begin_phase(int linger);
    env.ctrl.grant_linger_min = linger;
    env.ctrl.grant_linger_max = linger;
    phase_linger = linger;
    phase_first = watch.runs.size();
    phase_remeasures = watch.flow_count(flows.remeasure);
    phase_beats = env.sb.live_beats_checked;
    tb_log::info($sformatf(
                 "grant kept %0d cycle(s) after o_trn_req falls from cycle %0d", linger, env.cycle
                 ));
  endfunction

  function int unsigned lingered(int first, bus_run_kind_t kind);
    int unsigned count = 0;
    for (int i = first; i < watch.runs.size(); i++)
    if (watch.runs[i].kind == kind && watch.runs[i].linger > 0) count++;
    return count;
  endfunction

  // The last start since `first` has no read yet
  function bit round_open(int first);
    for (int i = watch.runs.size() - 1; i >= first; i--) begin
      if (watch.runs[i].kind == BUS_RUN_READ) return 1'b0;
      if (watch.runs[i].kind == BUS_RUN_START) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Rounds and periodic re-measures until each kind was released with the
  // grant kept and the last round has read its counts
  task run_phase();
    longint limit = env.cycle + 60_000;
    while (env.cycle < limit && (lingered(
        phase_first, BUS_RUN_START
    ) < RUNS_PER_KIND || lingered(
        phase_first, BUS_RUN_READ
    ) < RUNS_PER_KIND || lingered(
        phase_first, BUS_RUN_REMEASURE
    ) < RUNS_PER_KIND))
      env.wait_cycles(16);
    do wait_idle(); while (env.cycle < limit && round_open(phase_first));
  endtask

  // The tracking settings are written while the training holds the bus, so
  // the block takes them at its end (see Configuration shadowing)
  task track_from_training();
    while (!(env.vif.trn_req && env.vif.trn_gnt)) env.wait_cycles(1);
    write_tracking(1'b0, 1'b1, 1'b0);
    tb_log::check(env.vif.trn_req && env.vif.trn_gnt,
                  "the training ended before the tracking settings were written");
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    follow_tracking(1'b0);
  endtask

  // The commit of the training makes the first round due. With the enable
  // written during the run, its start is taken in cycle r + 3 of the
  // release cycle r and raises o_trn_req in r + 5 (see Due round).
  task check_due_round();
    longint limit = env.cycle + 500;
    int training = -1;
    while (env.cycle < limit && watch.runs.size() < 2) env.wait_cycles(1);
    foreach (watch.runs[i]) begin
      if (watch.runs[i].kind == BUS_RUN_OTHER && training < 0) training = i;
    end
    if (training < 0 || training + 1 >= watch.runs.size()) begin
      tb_log::error("no run after the training was seen");
      return;
    end
    tb_log::check(
        watch.runs[training+1].kind == BUS_RUN_START
                  && watch.runs[training+1].rise == watch.runs[training].release_cycle + 5,
        $sformatf(
        "first run after the training: %s with o_trn_req in cycle %0d, expected the oscillator start in %0d (release cycle %0d, grant kept %0d cycle(s))",
        kind_name(
            watch.runs[training+1].kind
        ),
        watch.runs[training+1].rise,
        watch.runs[training].release_cycle + 5,
        watch.runs[training].release_cycle,
        watch.runs[training].linger
        ));
  endtask

  // A periodic re-measure is taken in cycle r + I + 4 of the release cycle
  // r of the re-measure before it, or in the third cycle after the release
  // of a sub-sequence that holds it back (see Request timing). A run taken
  // or released within a few cycles of that cycle leaves it unpredicted.
  function void check_remeasure_timing(int index, ref int unsigned checked);
    longint expected;
    longint take = watch.runs[index].rise - 2;
    int previous = -1;
    for (int i = index - 1; i >= 0; i--) begin
      if (watch.runs[i].kind == BUS_RUN_REMEASURE) begin
        previous = i;
        break;
      end
    end
    if (previous < 0) return;
    expected = watch.runs[previous].release_cycle + remeasure_interval + 4;
    for (int i = previous + 1; i < index; i++) begin
      longint other_take = watch.runs[i].rise - 2;
      longint other_release = watch.runs[i].release_cycle;
      if (other_take > expected + 2) break;
      if (other_take >= expected - 5) return;
      if (other_release >= expected - 6 && other_release < expected) return;
      if (other_release >= expected) expected = other_release + 3;
    end
    checked++;
    tb_log::check(take == expected, $sformatf(
                  "re-measure taken in cycle %0d, expected %0d (previous re-measure released in cycle %0d, interval %0d)",
                  take,
                  expected,
                  watch.runs[previous].release_cycle,
                  remeasure_interval
                  ));
  endfunction

  // Ends the phase with the bus idle, starts the next one when `next` is
  // not 0, and checks the runs released in the phase
  task end_phase(int next);
    int linger = phase_linger;
    int first = phase_first;
    int last = watch.runs.size();
    int unsigned remeasures = watch.flow_count(flows.remeasure) - phase_remeasures;
    int unsigned beats = env.sb.live_beats_checked - phase_beats;
    int unsigned count[4] = '{default: 0};
    int unsigned held[4] = '{default: 0};
    int unsigned wrong_linger = 0;
    int unsigned reads_missing = 0;
    int unsigned reads_early = 0;
    int unsigned timing_checked = 0;
    longint longest_remeasure = 0;
    bit expect_read = 1'b0;
    longint start_fall = 0;
    logic [31:0] value;
    if (next != 0) begin_phase(next);

    // releases by kind, and the order and timing of the runs
    for (int i = first; i < last; i++) begin
      bus_run_t run = watch.runs[i];
      count[run.kind]++;
      if (run.linger > 0) held[run.kind]++;
      if (run.linger != linger) begin
        wrong_linger++;
        if (wrong_linger <= 4)
          tb_log::error($sformatf(
                        "%s run: o_trn_req fell in cycle %0d and i_trn_gnt stayed high %0d cycle(s), the controller keeps it %0d",
                        kind_name(
                            run.kind
                        ),
                        run.fall,
                        run.linger,
                        linger
                        ));
      end
      if (run.kind == BUS_RUN_START) begin
        if (expect_read) reads_missing++;
        expect_read = 1'b1;
        start_fall  = run.fall;
      end else if (run.kind == BUS_RUN_READ) begin
        if (!expect_read) reads_missing++;
        // the read waits at least the run time after the start has ended
        else if (run.rise - 2 < start_fall + osc_run) reads_early++;
        expect_read = 1'b0;
      end else if (run.kind == BUS_RUN_REMEASURE) begin
        check_remeasure_timing(i, timing_checked);
        if (run.release_cycle - run.rise > longest_remeasure)
          longest_remeasure = run.release_cycle - run.rise;
      end
    end
    if (expect_read) reads_missing++;

    $display(
        "GRANT KEPT %0d: releases with the grant kept / all, oscillator start %0d/%0d, oscillator read %0d/%0d, re-measure %0d/%0d, other %0d/%0d, re-measure timing checks %0d, longest re-measure %0d cycles, live beats %0d",
        linger, held[BUS_RUN_START], count[BUS_RUN_START], held[BUS_RUN_READ], count[BUS_RUN_READ],
        held[BUS_RUN_REMEASURE], count[BUS_RUN_REMEASURE], held[BUS_RUN_OTHER],
        count[BUS_RUN_OTHER], timing_checked, longest_remeasure, beats);
    tb_log::check(
        held[BUS_RUN_START] >= RUNS_PER_KIND && held[BUS_RUN_READ] >= RUNS_PER_KIND
                  && held[BUS_RUN_REMEASURE] >= RUNS_PER_KIND,
        $sformatf(
        "grant kept %0d: too few releases with the grant kept (start %0d, read %0d, re-measure %0d)",
        linger,
        held[BUS_RUN_START],
        held[BUS_RUN_READ],
        held[BUS_RUN_REMEASURE]
        ));
    tb_log::check(wrong_linger == 0, $sformatf(
                  "grant kept %0d: %0d release(s) with another grant time", linger, wrong_linger));
    tb_log::check(watch.early_rises == 0, $sformatf(
                  "grant kept %0d: o_trn_req rose %0d time(s) before the release cycle",
                  linger,
                  watch.early_rises
                  ));
    tb_log::check(reads_missing == 0 && count[BUS_RUN_READ] == count[BUS_RUN_START], $sformatf(
                  "grant kept %0d: %0d start(s) and %0d read(s), %0d out of order",
                  linger,
                  count[BUS_RUN_START],
                  count[BUS_RUN_READ],
                  reads_missing
                  ));
    tb_log::check(reads_early == 0, $sformatf(
                  "grant kept %0d: %0d read(s) taken less than the run time after the start",
                  linger,
                  reads_early
                  ));
    tb_log::check(remeasures == count[BUS_RUN_REMEASURE], $sformatf(
                  "grant kept %0d: %0d re-measure(s) started, %0d released",
                  linger,
                  remeasures,
                  count[BUS_RUN_REMEASURE]
                  ));
    // a re-measure longer than the interval would ask for the next at once
    tb_log::check(longest_remeasure < remeasure_interval, $sformatf(
                  "a re-measure held the bus %0d cycles, the interval %0d is too short",
                  longest_remeasure,
                  remeasure_interval
                  ));

    // sub-sequences raise no interrupt, and no step failed
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(!value[INTR_SEQ_ERROR] && !value[INTR_SEQ_DONE], $sformatf(
                  "grant kept %0d: INTR_STATE 0x%02h after the sub-sequences", linger, value[4:0]));
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == CAUSE_NONE, $sformatf(
                  "grant kept %0d: ERR_INFO 0x%08h after the sub-sequences", linger, value));
    tb_log::check(beats > 0 && env.sb.live_beats_bad == 0, $sformatf(
                  "grant kept %0d: live reads %0d checked in the phase, %0d wrong in all",
                  linger,
                  beats,
                  env.sb.live_beats_bad
                  ));
  endtask

  // GRANT KEPT AFTER THE REQUEST
  // The controller grants every bus request 1 to 8 cycles after it rises
  // and keeps the grant exactly 1, then exactly 2 cycles after the request
  // falls. A read-eye training with a commit is released with the tracking
  // settings written during it, so the due round waits for that release.
  // Oscillator rounds (interval 600, run time 100) and periodic
  // re-measures then run, and the block must raise no request before each
  // release cycle (the scoreboard), follow every start with its read and
  // time the re-measures and the due round from the release cycles.
  task test_grant_linger();
    eye_result_t expected;
    void'($value$plusargs("REMEASURE_INTERVAL=%d", remeasure_interval));
    env.attach_drift();
    watch = new(env.vif, build, env.sb, env.table_, env.ref_, env.drift);
    watch.ctrl = env.ctrl;
    env.monitor = watch;
    setup_block();
    default_eyes(0);
    // the DRAM oscillators run 64 cycles, inside the run time
    env.drift.osc_run_unit = 4;
    osc_interval = 600;
    osc_run = 100;
    env.ctrl.grant_delay_min = 1;
    env.ctrl.grant_delay_max = 8;
    build_tracking_table();
    watch.start_entry = flows.osc_start;
    watch.read_entry = flows.osc_read;
    watch.remeasure_entry = flows.remeasure;

    wait_idle();
    begin_phase(1);
    fork
      track_from_training();
    join_none
    train_read_eye(expected);
    if (!expected.passed) return;
    env.ctrl.traffic_percent = 30;
    check_due_round();
    // the periodic re-measures start once the results have been read
    program_nudge(remeasure_interval, 1);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    run_phase();
    end_phase(2);
    run_phase();
    end_phase(0);
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(200);
    report_handshakes("grant kept after the request");
  endtask
endclass
