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

typedef enum int {
  MEET_FREE,   // bus free
  MEET_HELD,   // run holding the granted bus, after `position` frame cycles
  MEET_LINGER  // cycle `position` of the kept grant, counted from the fall
} meet_place_t;

// One controller update placed against a run, and what the ports showed
typedef struct {
  meet_place_t place;
  int kind;  // bus_run_kind_t of the run to meet, -1 for any
  int fsp;
  int position;
  longint raised;  // first cycle of i_ctrlupd_req
  int run;  // index of the met run in the monitor's runs
  bus_run_kind_t run_kind;
  longint ack_rise;
  int ack_cycles;
  int ack_frames;  // frame cycles while o_ctrlupd_ack is high
  int ack_rises;  // o_trn_req rises while o_ctrlupd_ack is high
  int code_changes;  // with the bus free and o_ctrlupd_ack high
  int changes_outside;  // with the bus free and o_ctrlupd_ack low
  bit blocked;  // i_phyupd_ack or i_lp_req seen before the acknowledge
  bit done;
} meet_t;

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
  int run_frames;  // frame cycles since o_trn_req rose

  // CONTROLLER UPDATE AT A RELEASE
  meet_t meet;
  bit meet_armed;
  bit meet_waiting;
  int meet_tail;  // cycles still watched after the acknowledge
  code_set_t last_codes;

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
        run_frames = 0;
      end
      if (vif.trn_valid != '0) run_frames++;

      // fall and release
      if (!vif.trn_req && prev_trn_req) begin
        current.fall = cycle;
        releasing = 1'b1;
      end else if (releasing && !vif.trn_gnt) begin
        close_run(cycle - 1);
      end
      meet_step(cycle);
    end
    prev_trn_req = vif.trn_req;
  endfunction

  function void place_update(meet_place_t place, int kind, int fsp, int position);
    meet = '{default: 0, place: place, run_kind: BUS_RUN_OTHER};
    meet.kind = kind;
    meet.fsp = fsp;
    meet.position = position;
    meet.raised = -1;
    meet.run = -1;
    meet.ack_rise = -1;
    meet_armed = 1'b1;
    meet_waiting = 1'b0;
    meet_tail = 0;
  endfunction

  // The request is driven here, ahead of the controller model in the same
  // cycle, so it is up in exactly the cycle chosen. The model then finishes
  // the handshake.
  function void meet_step(longint cycle);
    code_set_t codes;
    bit bus_free = !vif.trn_req && !vif.trn_gnt && !releasing;
    bit quiet = !vif.ctrlupd_req && !vif.ctrlupd_ack && !vif.phyupd_ack && !vif.lp_req
                && !vif.lp_ack;
    bit kind_ok = meet.kind < 0 || run_kind() == bus_run_kind_t'(meet.kind);
    bit fire = 1'b0;

    if (meet_armed && quiet) begin
      case (meet.place)
        MEET_FREE: fire = bus_free && cycles_since_held > 8;
        MEET_HELD:
        fire = vif.trn_req && vif.trn_gnt && run_frames >= meet.position && run_frames > 0
               && kind_ok;
        default:
        fire = releasing && !vif.trn_req && cycle - current.fall == meet.position && kind_ok;
      endcase
    end
    if (fire) begin
      ctrl.start_ctrlupd(meet.fsp);
      meet.raised = cycle;
      meet.run = (meet.place == MEET_FREE) ? -1 : runs.size();
      meet.run_kind = run_kind();
      meet_armed = 1'b0;
      meet_waiting = 1'b1;
    end

    // acknowledge, frames and code changes
    codes = port_codes(vif);
    if ((meet_waiting || meet_tail > 0) && codes != last_codes && bus_free) begin
      if (vif.ctrlupd_ack) meet.code_changes++;
      else meet.changes_outside++;
    end
    last_codes = codes;
    if (meet_tail > 0) meet_tail--;
    if (!meet_waiting) return;
    if (meet.ack_rise < 0 && (vif.phyupd_ack || vif.lp_req)) meet.blocked = 1'b1;
    if (vif.ctrlupd_ack) begin
      if (meet.ack_rise < 0) meet.ack_rise = cycle;
      meet.ack_cycles++;
      if (vif.trn_valid != '0) meet.ack_frames++;
      if (vif.trn_req && !prev_trn_req) meet.ack_rises++;
    end else if (meet.ack_rise >= 0) begin
      meet_waiting = 1'b0;
      meet.done = 1'b1;
      // a PHY-update window can move codes from the third cycle on
      meet_tail = 2;
    end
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

  // CONTROLLER UPDATES
  int run_kinds[3] = '{BUS_RUN_START, BUS_RUN_READ, BUS_RUN_REMEASURE};
  int unsigned meet_checks;
  int unsigned meet_switches;
  int unsigned meet_lingering;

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

  // CONTROLLER UPDATES AT THE RELEASE
  function int flow_end(int first);
    for (int index = first; index < TBL_DEPTH; index++)
    if (env.table_.entries[index].kind == STEP_END) return index;
    return TBL_DEPTH - 1;
  endfunction

  function string meet_name(meet_t seen, string what);
    case (seen.place)
      MEET_FREE: return $sformatf("grant kept %0d, %s with the bus free", phase_linger, what);
      MEET_HELD:
      return $sformatf(
          "grant kept %0d, %s under the %s run from its frame cycle %0d",
          phase_linger,
          what,
          kind_name(
              seen.run_kind
          ),
          seen.position
      );
      default:
      return $sformatf(
          "grant kept %0d, %s in cycle %0d of the grant kept after the %s run",
          phase_linger,
          what,
          seen.position + 1,
          kind_name(
              seen.run_kind
          )
      );
    endcase
  endfunction

  // Places one update and waits until the controller has dropped its
  // request and the met run is closed
  task place_update(meet_place_t place, int kind, int fsp, int position, output meet_t seen,
                    output bit ok);
    longint limit = env.cycle + 20_000;
    watch.place_update(place, kind, fsp, position);
    while (env.cycle < limit && !watch.meet.done) env.wait_cycles(1);
    while (env.cycle < limit && env.vif.ctrlupd_req) env.wait_cycles(1);
    while (env.cycle < limit && watch.meet.run >= 0 && watch.runs.size() <= watch.meet.run)
      env.wait_cycles(1);
    watch.meet_armed = 1'b0;
    seen = watch.meet;
    ok = seen.done && !env.vif.ctrlupd_req && (seen.run < 0 || seen.run < watch.runs.size());
    tb_log::check(ok, $sformatf(
                  "grant kept %0d: update to set point %0d (place %0d, run kind %0d, position %0d) raised in cycle %0d, acknowledged in cycle %0d, not over within 20,000 cycles",
                  phase_linger,
                  fsp,
                  place,
                  kind,
                  position,
                  seen.raised,
                  seen.ack_rise
                  ));
  endtask

  // A live update is acknowledged in the cycle after the one in which it is
  // first seen with nothing blocking it, which for an update that waited
  // for a run is the release cycle (see Controller update and Bus
  // borrowing). A switch is acknowledged no earlier.
  function void check_meet(meet_t seen, bit switch_fsp, string what);
    string when = meet_name(seen, what);
    longint earliest = seen.raised + 1;
    bus_run_t run;
    if (seen.place != MEET_FREE) begin
      run = watch.runs[seen.run];
      earliest = run.release_cycle + 1;
      if (seen.place == MEET_HELD)
        tb_log::check(seen.raised > run.rise && seen.raised < run.fall, $sformatf(
                      "%s: raised in cycle %0d, outside the run (o_trn_req from %0d to %0d)",
                      when,
                      seen.raised,
                      run.rise,
                      run.fall
                      ));
      else
        tb_log::check(
            seen.raised >= run.fall && seen.raised < run.release_cycle && run.linger == phase_linger,
            $sformatf(
            "%s: raised in cycle %0d, o_trn_req fell in %0d, release cycle %0d",
            when,
            seen.raised,
            run.fall,
            run.release_cycle
            ));
    end
    tb_log::check(
        !seen.blocked, $sformatf(
        "%s: a PHY-update acknowledge or low-power request came before o_ctrlupd_ack", when));
    if (switch_fsp)
      tb_log::check(seen.ack_rise >= earliest, $sformatf(
                    "%s: request in cycle %0d, o_trn_req fell in cycle %0d, release cycle %0d, o_ctrlupd_ack rose in cycle %0d, expected no earlier than %0d",
                    when,
                    seen.raised,
                    run.fall,
                    run.release_cycle,
                    seen.ack_rise,
                    earliest
                    ));
    else
      tb_log::check(seen.ack_rise == earliest, $sformatf(
                    "%s: request in cycle %0d, o_trn_req fell in cycle %0d, release cycle %0d, o_ctrlupd_ack rose in cycle %0d, expected %0d",
                    when,
                    seen.raised,
                    run.fall,
                    run.release_cycle,
                    seen.ack_rise,
                    earliest
                    ));
    if (!switch_fsp)
      tb_log::check(seen.ack_cycles == 2, $sformatf(
                    "%s: o_ctrlupd_ack high %0d cycles", when, seen.ack_cycles));
    tb_log::check(seen.ack_frames == 0, $sformatf(
                  "%s: %0d frame cycle(s) while o_ctrlupd_ack was high", when, seen.ack_frames));
    tb_log::check(seen.changes_outside == 0, $sformatf(
                  "%s: codes changed in %0d cycle(s) with the bus free and o_ctrlupd_ack low",
                  when,
                  seen.changes_outside
                  ));
    tb_log::info($sformatf(
                 "%s: request in cycle %0d, release cycle %0d, o_ctrlupd_ack from cycle %0d for %0d cycle(s), codes changed in %0d",
                 when,
                 seen.raised,
                 (seen.place == MEET_FREE) ? -1 : run.release_cycle,
                 seen.ack_rise,
                 seen.ack_cycles,
                 seen.code_changes
                 ));
    meet_checks++;
  endfunction

  task live_update(meet_place_t place, int kind, int position, output bit ok);
    meet_t seen;
    place_update(place, kind, env.ctrl.live_fsp, position, seen, ok);
    if (!ok) return;
    check_meet(seen, 1'b0, "controller update for the live set point");
    if (place == MEET_LINGER) meet_lingering++;
  endtask

  // A switch under the first frames of a sub-sequence aborts it. The swap
  // keeps the live codes for an untrained target and loads the rows of a
  // trained one, which the reference follows in both cases.
  task switch_update(int kind, int target, output bit ok);
    meet_t seen;
    logic [31:0] value;
    logic [3:0] valid;
    bit trained = env.ref_.fsp_valid[target];
    bit differs = trained && env.ref_.fsp_code[target] != env.ref_.live_code;
    int first = (kind == BUS_RUN_READ) ? flows.osc_read :
        ((kind == BUS_RUN_REMEASURE) ? flows.remeasure : flows.osc_start);
    string what = $sformatf("switch to untrained set point %0d", target);
    string when;
    if (trained) what = $sformatf("switch to trained set point %0d", target);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    place_update(MEET_HELD, kind, target, 1, seen, ok);
    if (!ok) return;
    when = meet_name(seen, what);
    check_meet(seen, 1'b1, what);
    meet_switches++;

    tb_log::check(env.ctrl.live_fsp == target, $sformatf(
                  "%s: the controller runs set point %0d", when, env.ctrl.live_fsp));
    check_all_ports(when);
    if (!trained)
      tb_log::check(seen.code_changes == 0, $sformatf(
                    "%s: codes changed in %0d cycle(s) of the acknowledge", when, seen.code_changes
                    ));
    if (differs)
      tb_log::check(
          seen.code_changes > 0, $sformatf(
          "%s: no code changed while o_ctrlupd_ack was high, the stored read codes differ", when));
    for (int fsp = 0; fsp < NUM_FSP; fsp++) valid[fsp] = env.ref_.fsp_valid[fsp];
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[1:0] == target && value[7:4] == valid && value[9] == trained, $sformatf(
                  "%s: FSP_STATUS 0x%08h, expected live %0d, valid bits %04b, stored %0b",
                  when,
                  value,
                  target,
                  valid,
                  trained
                  ));
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_SEQ_ERROR] && value[INTR_FSP_UNTRAINED] == !trained, $sformatf(
                  "%s: INTR_STATE 0x%02h, expected SEQ_ERROR and FSP_UNTRAINED %0b",
                  when,
                  value[4:0],
                  !trained
                  ));
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == CAUSE_ABORT_FSP, $sformatf(
                  "%s: ERR_INFO 0x%08h, expected the cause ABORT_FSP", when, value));
    // a run taken under the acknowledge is aborted at its own first entry
    if (seen.ack_rises == 0)
      tb_log::check(value[14:8] >= first && value[14:8] <= flow_end(first), $sformatf(
                    "%s: ERR_INFO entry %0d, the aborted sub-sequence has entries %0d to %0d",
                    when,
                    value[14:8],
                    first,
                    flow_end(
                        first
                    )
                    ));
  endtask

  // With the grant kept `linger` cycles: live updates with the bus free,
  // under each kind of run and in every cycle of the kept grant, then
  // switches from set point 0 to untrained set point 2 under an oscillator
  // start, on to set point 1 under an oscillator read and back to set
  // point 0 under a re-measure.
  task meet_phase(int linger, output bit ok);
    int unsigned lingering = meet_lingering;
    int live = env.ctrl.live_fsp;
    logic [31:0] value;
    wait_idle();
    begin_phase(linger);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[1:0] == live && value[9], $sformatf(
                  "grant kept %0d: FSP_STATUS 0x%08h before the updates, expected set point %0d live and stored",
                  linger,
                  value,
                  live
                  ));

    live_update(MEET_FREE, -1, 0, ok);
    if (!ok) return;
    foreach (run_kinds[i]) begin
      live_update(MEET_HELD, run_kinds[i], rand_range(1, 2), ok);
      if (!ok) return;
    end
    for (int position = 0; position < linger; position++) begin
      for (int count = 0; count < 2; count++) begin
        live_update(MEET_LINGER, -1, position, ok);
        if (!ok) return;
      end
    end
    tb_log::check(meet_lingering - lingering == 2 * linger, $sformatf(
                  "grant kept %0d: %0d update(s) raised in a cycle of the kept grant",
                  linger,
                  meet_lingering - lingering
                  ));
    // a live update aborts nothing
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(!value[INTR_SEQ_ERROR], $sformatf(
                  "grant kept %0d: INTR_STATE 0x%02h after the live updates", linger, value[4:0]));

    switch_update(BUS_RUN_START, 2, ok);
    if (ok) switch_update(BUS_RUN_READ, 1, ok);
    if (ok) switch_update(BUS_RUN_REMEASURE, 0, ok);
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
  // Controller updates are then placed under runs and in the cycles of the
  // kept grant, again with the grant kept 1, then 2 cycles, and each must
  // wait for the release cycle.
  task test_grant_linger();
    eye_result_t expected;
    bit ok;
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

    // Set point 1 is trained first on eyes of its own, so the switches
    // below load codes that differ from the live ones
    switch_to(1);
    train_read_eye(expected);
    if (!expected.passed) return;
    env.eyes.save(1, env.ctrl.trained);
    switch_to(0);
    default_eyes(0);
    watch.runs.delete();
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

    // set point 0 holds the training, and its eyes come back with it
    env.eyes.save(0, env.ctrl.trained);
    meet_phase(1, ok);
    if (ok) meet_phase(2, ok);
    $display(
        "CONTROLLER UPDATES AT THE RELEASE: %0d checked, %0d in a cycle of the kept grant, %0d switches",
        meet_checks, meet_lingering, meet_switches);
    tb_log::check(meet_checks == 2 * (1 + $size(run_kinds) + 3) + 2 * (1 + 2), $sformatf(
                  "%0d controller updates checked at a release", meet_checks));
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(200);
    report_handshakes("grant kept after the request");
  endtask
endclass
