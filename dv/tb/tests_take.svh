// LOW POWER AGAINST THE TAKE CYCLE, AND ABORTS IN THE EXIT OF A PASSED STEP

// One run of the block, from the rise of o_trn_req to its release cycle
typedef struct {
  longint rise;
  longint fall;
  longint release_cycle;
  longint first_frame;
  int     flow;  // table entry of its first frame, -1 when not one of the watched flows
} take_run_t;

// One low-power request placed against a take cycle
typedef struct {
  int     offset;    // first high cycle of i_lp_req less the take cycle
  longint first_cycle;  // first cycle of the trial
  longint take;      // take cycle t
  longint lp_first;
  longint ack_rise;  // first cycle of o_lp_ack, -1 when it never rose
  longint lp_drop;   // first low cycle of i_lp_req
  bit     hung;
} lp_trial_t;

// Cycles of a passed step's end, counted from the rise of i_trn_gnt
typedef struct {
  longint grant;
  longint committed;   // first cycle of the committed codes that last to the exit
  longint exit_first;  // first frame of the exit sub-sequence
  longint exit_last;   // last frame of the exit sub-sequence
  longint release_cycle;
  int     read_frames;
} exit_timing_t;

class take_tests extends track_tests;
  localparam int OFFSET_FIRST = -7;
  localparam int OFFSET_LAST = 4;
  localparam int GRANT_DELAY = 8;
  // After a run has released the bus, the acknowledge may take as long as
  // the low-power rules test allows after a sequence ends
  localparam int ACK_SLACK = 200;
  localparam int END_SLACK = 16;  // END, release and the grant's fall
  localparam int LP_HOLD = 40;
  localparam int AFTER_WATCH = 300;
  localparam int PROMPT = 12;  // a request made once low power has ended

  // i_clk cycle n begins with the n-th rising edge after core_phase
  longint core_period;
  longint core_phase;
  longint apb_period;
  longint apb_phase;
  int writes_in_flight;

  int lp_depth;
  int watched_flows[$];
  take_run_t runs[$];
  bit watching;
  longint open_rise;  // o_trn_req rise of the run in progress
  longint intr_cycle;  // cycle whose o_intr follow_lp keeps
  logic [NUM_INTR-1:0] intr_seen;
  string outcomes[$];

  function new(tb_env env);
    super.new(env);
    intr_cycle = -1;
  endfunction

  static function bit knows(string name);
    return name inside {
        "lp_take_start", "lp_take_resume", "lp_take_retrain", "lp_take_round", "exit_abort_passed"
    };
  endfunction

  static task run(tb_env env, string name);
    take_tests tests = new(env);
    case (name)
      "lp_take_start": tests.test_lp_take_start();
      "lp_take_resume": tests.test_lp_take_resume();
      "lp_take_retrain": tests.test_lp_take_retrain();
      "lp_take_round": tests.test_lp_take_round();
      "exit_abort_passed": tests.test_exit_abort_passed();
      default: tb_log::error($sformatf("unknown take test %s", name));
    endcase
  endtask

  // CLOCKS AND CYCLES
  task measure_clocks();
    longint first;
    @(posedge env.vif.clk);
    first = $time;
    @(posedge env.vif.clk);
    core_period = $time - first;
    core_phase  = first;
    @(posedge env.apb_vif.pclk);
    first = $time;
    @(posedge env.apb_vif.pclk);
    apb_period = $time - first;
    apb_phase  = first;
  endtask

  function longint cycle_at(longint at);
    return (at - core_phase) / core_period;
  endfunction

  function longint cycle_now();
    return cycle_at($time);
  endfunction

  // The testbench drives and samples just after the falling edge of i_clk
  task tick();
    @(negedge env.vif.clk);
    #1;
  endtask

  task ticks(int count);
    repeat (count) tick();
  endtask

  // The n-th rising edge of i_pclk from now that no rising edge of i_clk meets
  function longint apb_edge(int n);
    longint setup_edge = apb_phase + (($time - apb_phase) / apb_period + n) * apb_period;
    while ((setup_edge - core_phase) % core_period == 0) setup_edge += apb_period;
    return setup_edge;
  endfunction

  // Take cycle of a CTRL write whose setup phase ends at this i_pclk edge:
  // the cycle that begins with the sixth i_clk rising edge after it
  function longint take_of(longint setup_edge);
    return cycle_at(setup_edge) + 6;
  endfunction

  task wait_apb_edge(longint setup_edge);
    while ($time < setup_edge) @(posedge env.apb_vif.pclk);
  endtask

  // A CTRL write whose setup phase ends at the given edge. The bridge must
  // be idle then, so no other access may start until it has completed.
  task timed_control(longint setup_edge, logic [31:0] command);
    writes_in_flight++;
    fork
      begin
        wait_apb_edge(setup_edge - apb_period);
        env.apb.write_ok(REG_CTRL, command);
        writes_in_flight--;
      end
      begin
        wait_apb_edge(setup_edge);
        tb_log::check(
            $time == setup_edge && env.apb_vif.psel && !env.apb_vif.penable
                      && env.apb_vif.paddr == REG_CTRL, $sformatf(
            "CTRL write 0x%0h: the setup phase did not end at the planned i_pclk edge", command));
      end
    join_none
  endtask

  task wait_writes();
    while (writes_in_flight > 0) tick();
  endtask

  // RUN WATCHER
  // Records every run of the block. A run is named by its first frame.
  function int flow_of(ca_frame_t frame);
    foreach (watched_flows[i]) begin
      tbl_entry_t entry = env.table_.entries[watched_flows[i]];
      if (lp5x_command(frame) == lp5x_command(entry.frame)
          && lp5x_address(frame) == lp5x_address(entry.frame))
        return watched_flows[i];
    end
    return -1;
  endfunction

  task watch_runs();
    bit last_req = env.vif.trn_req;
    bit open = 1'b0;
    take_run_t run;
    while (watching) begin
      longint now;
      tick();
      now = cycle_now();
      if (env.vif.trn_req && !last_req) begin
        run.rise = now;
        run.fall = -1;
        run.release_cycle = -1;
        run.first_frame = -1;
        run.flow = -1;
        open = 1'b1;
        open_rise = now;
      end
      if (open && run.first_frame < 0 && env.vif.trn_valid != '0) begin
        run.first_frame = now;
        run.flow = flow_of(env.vif.trn_ca[scoreboard::first_channel(env.vif.trn_valid)]);
      end
      if (open && !env.vif.trn_req && last_req) run.fall = now;
      if (open && run.fall >= 0 && !env.vif.trn_gnt) begin
        run.release_cycle = now;
        runs.push_back(run);
        open = 1'b0;
      end
      last_req = env.vif.trn_req;
    end
  endtask

  task start_watch();
    runs.delete();
    watching = 1'b1;
    fork
      watch_runs();
    join_none
  endtask

  // Runs whose o_trn_req rose in [first, last]
  function void runs_between(longint first, longint last, ref take_run_t found[$]);
    found.delete();
    foreach (runs[i]) if (runs[i].rise >= first && runs[i].rise <= last) found.push_back(runs[i]);
  endfunction

  // Waits until a released run rose at or after `first`, returns it
  task next_run(longint first, longint timeout, output take_run_t run, output bit found);
    longint limit = cycle_now() + timeout;
    found = 1'b0;
    while (!found && cycle_now() < limit) begin
      foreach (runs[i]) begin
        if (runs[i].rise >= first) begin
          run   = runs[i];
          found = 1'b1;
          break;
        end
      end
      if (!found) tick();
    end
  endtask

  // HELPERS
  task quiet_controller();
    env.ctrl.traffic_percent = 0;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
    env.ctrl.force_lp = 1'b0;
    env.ctrl.lp_hold_manual = 1'b1;
    env.ctrl.grant_delay_min = GRANT_DELAY;
    env.ctrl.grant_delay_max = GRANT_DELAY;
  endtask

  // Cycles a run holds the bus from its grant: every frame with the wait
  // after it, every WAIT entry, and the END
  function int run_length(int start);
    int length = END_SLACK;
    for (int index = start; index < TBL_DEPTH; index++) begin
      tbl_entry_t entry = env.table_.entries[index];
      int ranks = 0;
      for (int r = 0; r < build.num_ranks; r++) if (entry.rank_mask[r]) ranks++;
      case (entry.kind)
        STEP_END: return length;
        STEP_CMD, STEP_MRR: length += ranks * (entry.wait_cyc + 1);
        STEP_WAIT: length += entry.wait_cyc + 1;
        default: return length;
      endcase
    end
    return length;
  endfunction

  // A low-power request must be acknowledged within this many cycles of its
  // first high cycle: the run that may go first (o_trn_req at most
  // 2 - OFFSET_FIRST cycles later, plus the save before a retrain), its
  // grant, its entries and the acknowledge slack
  function int lp_bound(int start, int lead);
    return lead - OFFSET_FIRST + 1 + GRANT_DELAY + run_length(start) + ACK_SLACK;
  endfunction

  // Raises i_lp_req in trial.lp_first, waits for o_lp_ack, holds the request
  // LP_HOLD cycles and drops it. o_lp_ack must fall in the cycle after the
  // drop (Specification, Ports, Low power). With sleep_check, o_clk_en bit 0
  // must be low while low power is acknowledged, except in the take cycle of
  // an ignored START or RESUME, since the sequencer has no other wake-up
  // reason then (Specification, Take cycle and Sequencer sleep).
  task follow_lp(inout lp_trial_t trial, input int bound, bit sleep_check);
    int awake = 0;
    trial.ack_rise = -1;
    trial.lp_drop = -1;
    trial.hung = 1'b0;
    tb_log::check(cycle_now() < trial.lp_first, $sformatf(
                  "offset %0d: the low-power request was placed in cycle %0d, which has passed",
                  trial.offset,
                  trial.lp_first
                  ));
    forever begin
      longint now;
      tick();
      now = cycle_now();
      if (now == trial.lp_first) begin
        env.vif.lp_wakeup = 4'(lp_depth);
        env.vif.lp_req = 1'b1;
      end
      if (now == intr_cycle) intr_seen = env.vif.intr;
      if (now > trial.lp_first && env.vif.lp_ack) begin
        trial.ack_rise = now;
        break;
      end
      if (now >= trial.lp_first + bound) begin
        trial.hung = 1'b1;
        return;
      end
    end
    for (int count = 0; count < LP_HOLD; count++) begin
      tick();
      tb_log::check(env.vif.lp_ack === 1'b1, $sformatf(
                    "offset %0d: o_lp_ack fell while i_lp_req was held", trial.offset));
      if (sleep_check && count >= 2 && cycle_now() != trial.take && env.vif.clk_en[0]) awake++;
    end
    if (sleep_check)
      tb_log::check(awake == 0, $sformatf(
                    "offset %0d: o_clk_en bit 0 high in %0d cycles of the low-power acknowledge",
                    trial.offset,
                    awake
                    ));
    tick();
    trial.lp_drop = cycle_now();
    env.vif.lp_req = 1'b0;
    tb_log::check(env.vif.lp_ack === 1'b1, $sformatf(
                  "offset %0d: o_lp_ack low in the cycle i_lp_req dropped", trial.offset));
    tick();
    tb_log::check(env.vif.lp_ack === 1'b0, $sformatf(
                  "offset %0d: o_lp_ack still high in the cycle after i_lp_req dropped",
                  trial.offset));
  endtask

  // A hang: the request was never acknowledged. The controller would hold
  // it for ever, so the trial drops it to let the block recover, and a core
  // reset follows if the block does not go idle.
  task report_hang(string what, lp_trial_t trial, int bound, output bit reset_done);
    logic [31:0] status;
    bit req = env.vif.trn_req;
    bit enable = env.vif.clk_en[0];
    longint limit;
    reset_done = 1'b0;
    wait_writes();
    env.apb.read_ok(REG_STATUS, status);
    tb_log::error($sformatf(
                  "%s, i_lp_req first high at %s: o_lp_ack not raised within %0d cycles (hang), o_trn_req %0b, STATUS 0x%08h (busy %0b), o_clk_en bit 0 %0b",
                  what,
                  offset_name(
                      trial.offset
                  ),
                  bound,
                  req,
                  status,
                  status[0],
                  enable
                  ));
    outcomes.push_back({offset_name(trial.offset), " hang"});
    env.vif.lp_req = 1'b0;
    limit = cycle_now() + 5000;
    while (cycle_now() < limit && (env.vif.trn_req || env.vif.trn_gnt || env.vif.lp_ack)) tick();
    ticks(20);
    env.apb.read_ok(REG_STATUS, status);
    if (!env.vif.trn_req && !env.vif.trn_gnt && !status[0]) return;
    tb_log::info($sformatf("%s: the block stays busy, core reset", what));
    env.core_reset();
    ticks(50);
    reset_done = 1'b1;
  endtask

  function string offset_name(int offset);
    if (offset < 0) return $sformatf("t%0d", offset);
    return $sformatf("t+%0d", offset);
  endfunction

  // A low-power request is taken in its first high cycle, no new run is
  // taken from the next cycle on, and a run taken in the request's own
  // cycle goes on (Specification, Low power). So the acknowledge comes first
  // at t - 1 and earlier, and the run goes first from t on.
  function void check_outcome_at(string what, int offset, bit ran);
    if (offset <= -1)
      tb_log::check(!ran, $sformatf(
                    "%s, i_lp_req first high at %s: the run went ahead of the low-power acknowledge",
                    what,
                    offset_name(
                        offset
                    )));
    if (offset >= 0)
      tb_log::check(ran, $sformatf(
                    "%s, i_lp_req first high at %s: the run taken before the request did not go first",
                    what,
                    offset_name(
                        offset
                    )));
  endfunction

  function string outcome_name(int offset, bit ran, string otherwise);
    if (ran) return {offset_name(offset), " ran"};
    return {offset_name(offset), " ", otherwise};
  endfunction

  function void report_outcomes(string what);
    string line = "";
    foreach (outcomes[i]) begin
      if (i > 0) line = {line, ", "};
      line = {line, outcomes[i]};
    end
    $display("LP TAKE %s: %s", what, line);
  endfunction

  // START AND RESUME
  // One CTRL write of START or RESUME, whose take cycle t follows from its
  // setup edge, against a low-power request first high at t + offset. The
  // run restarts at `entry`. No request at all when `offset` is above
  // OFFSET_LAST, which checks the take cycle against o_trn_req.
  task control_trial(string what, logic [31:0] command, int entry, int offset, output bit ran,
                     output bit reset_done);
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    take_run_t found[$];
    lp_trial_t trial;
    longint setup_edge;
    int bound = lp_bound(entry, 2);
    ran = 1'b0;
    reset_done = 1'b0;
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.plan_sequence(entry, eye_ranks, stop, 1'b0, items);
    if (offset <= -1) items.delete();
    env.sb.expect_frames(items);
    setup_edge = apb_edge(12);
    trial.offset = offset;
    trial.first_cycle = cycle_now();
    trial.take = take_of(setup_edge);
    trial.lp_first = trial.take + offset;
    timed_control(setup_edge, command);

    if (offset > OFFSET_LAST) begin
      take_run_t run;
      bit seen;
      next_run(trial.first_cycle, bound, run, seen);
      tb_log::check(seen, $sformatf("%s without low power: no run", what));
      if (!seen) return;
      tb_log::check(run.rise == trial.take + 2, $sformatf(
                    "%s without low power: o_trn_req rose in cycle %0d, the take cycle %0d from the CTRL write gives t + 2 = %0d",
                    what,
                    run.rise,
                    trial.take,
                    trial.take + 2
                    ));
      tb_log::check(run.flow == entry, $sformatf(
                    "%s without low power: the first frame is not that of entry %0d", what, entry));
      ran = 1'b1;
      wait_writes();
      ticks(8);
      return;
    end

    follow_lp(trial, bound, 1'b1);
    if (trial.hung) begin
      report_hang(what, trial, bound, reset_done);
      if (reset_done) env.sb.plan_active = 1'b0;
      else if (env.sb.plan_active) env.sb.finish_plan($sformatf("%s after a hang", what));
      return;
    end
    runs_between(trial.first_cycle, trial.ack_rise, found);
    ran = found.size() > 0;
    tb_log::check(found.size() <= 1, $sformatf(
                  "%s, %s: %0d runs before the acknowledge", what, offset_name(offset), found.size()
                  ));
    if (ran) begin
      tb_log::check(found[0].rise == trial.take + 2, $sformatf(
                    "%s, %s: o_trn_req rose in cycle %0d, the take cycle %0d from the CTRL write gives t + 2 = %0d",
                    what,
                    offset_name(
                        offset
                    ),
                    found[0].rise,
                    trial.take,
                    trial.take + 2
                    ));
      tb_log::check(found[0].flow == entry, $sformatf(
                    "%s, %s: the first frame is not that of entry %0d", what, offset_name(offset),
                    entry));
      tb_log::check(found[0].release_cycle >= 0 && found[0].release_cycle < trial.ack_rise, $sformatf(
                    "%s, %s: o_lp_ack rose in cycle %0d before the release cycle %0d",
                    what,
                    offset_name(
                        offset
                    ),
                    trial.ack_rise,
                    found[0].release_cycle
                    ));
    end
    check_outcome_at(what, offset, ran);
    outcomes.push_back(outcome_name(offset, ran, "ignored"));

    // an ignored command stays ignored once low power has ended
    ticks(AFTER_WATCH);
    runs_between(trial.ack_rise, cycle_now(), found);
    tb_log::check(found.size() == 0, $sformatf(
                  "%s, %s: o_trn_req rose after the low-power period", what, offset_name(offset)));
    wait_writes();
    if (!ran) env.sb.finish_plan($sformatf("%s ignored", what));
  endtask

  // Interrupts and STATUS once the trial has ended
  task check_after(string what, int offset, bit done, bit error, bit aborted, int passed);
    logic [31:0] value;
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_SEQ_DONE] == done && value[INTR_SEQ_ERROR] == error, $sformatf(
                  "%s, %s: INTR_STATE 0x%02h, expected SEQ_DONE %0b SEQ_ERROR %0b",
                  what,
                  offset_name(
                      offset
                  ),
                  value[4:0],
                  done,
                  error
                  ));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[1:0] == 2'b00 && value[2] == aborted && value[21:16] == passed, $sformatf(
                  "%s, %s: STATUS 0x%08h, expected busy 0, bus held 0, aborted %0b, passed steps 0x%02h",
                  what,
                  offset_name(
                      offset
                  ),
                  value,
                  aborted,
                  passed
                  ));
  endtask

  // 1. START
  // The block is trained and idle. Entry 0 is a CMD with a wait of 20 and
  // entry 1 END. START's take cycle t is taken from its CTRL write
  // (Specification, Take cycle), and a light low-power request is first
  // high in t - 7 to t + 4. START is accepted only while no low-power
  // request holds new runs back (Sequence control, Low power), so a request
  // first high at t - 1 or earlier is acknowledged and START ignored, and
  // from t on the sequence runs first and the request is acknowledged after
  // its release. No offset may leave the request unanswered.
  // Before each trial a sequence of one WAIT at entry 2 is aborted, so an
  // ignored START must leave STATUS.aborted and ERR_INFO set, and a START
  // that runs must clear them.
  task test_lp_take_start();
    eye_result_t expected;
    bit ran;
    bit reset_done;
    logic [31:0] value;
    int entry;
    int wait_entry;
    setup_block();
    quiet_controller();
    default_eyes(0);
    run_read_eye(1, 8'h01, 3, expected);
    tb_log::check(expected.passed, "the training before the low-power trials did not pass");
    measure_clocks();
    lp_depth = rand_range(0, 7);
    env.apb.write_ok(REG_LP_CFG, 32'h8);

    env.table_.clear();
    entry = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_TRAINING, 0), 20);
    void'(env.table_.end_entry());
    wait_entry = env.table_.wait_entry(300);
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(entry)});
    watched_flows.delete();
    watched_flows.push_back(entry);
    start_watch();
    tb_log::info($sformatf(
                 "START against low power: depth %0d, acknowledge bound %0d cycles",
                 lp_depth,
                 lp_bound(
                     entry, 2
                 )));

    control_trial("START", 32'h1, entry, OFFSET_LAST + 1, ran, reset_done);
    check_after("START", OFFSET_LAST + 1, 1'b1, 1'b0, 1'b0, 0);
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
      // an aborted flag and an error that a START taken would clear
      abort_in_wait(wait_entry, wait_entry);
      env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(entry)});
      control_trial("START", 32'h1, entry, offset, ran, reset_done);
      if (reset_done) begin
        restore_after_reset(entry);
        continue;
      end
      check_after("START", offset, ran, 1'b0, !ran, 0);
      env.apb.read_ok(REG_ERR_INFO, value);
      if (ran)
        tb_log::check(value == 32'h0, $sformatf(
                      "START, %s: ERR_INFO 0x%08h after the sequence", offset_name(offset), value));
      else
        tb_log::check(value[3:0] == CAUSE_ABORT_FW && value[14:8] == wait_entry, $sformatf(
                      "START, %s: ERR_INFO 0x%08h after an ignored START", offset_name(offset), value
                      ));
    end
    watching = 1'b0;
    report_outcomes("START");
  endtask

  // A core reset keeps the table, but not the registers
  task restore_after_reset(int entry);
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(entry)});
    env.program_fine_passes(test_fine_passes);
    quiet_controller();
  endtask

  // 2. RESUME
  // Entry 0 is a CMD with a wait of 20, entry 1 a WAIT of 300 and entry 2
  // END. A firmware abort in the WAIT ends the sequence with ABORT_FW and
  // the WAIT in ERR_INFO (Aborts and errors), and no step has passed, so
  // RESUME restarts at the start entry. RESUME is placed against the
  // low-power request as START is. An ignored RESUME leaves STATUS.aborted
  // and ERR_INFO as the abort left them.
  int resume_wait_entry;

  // Runs the flow at `entry` and aborts it in its WAIT entry
  task abort_in_wait(int entry, int wait_entry);
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    int matched;
    longint limit;
    logic [31:0] value;
    bit done;
    bit failed;
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(entry)});
    env.plan_sequence(entry, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    matched = env.sb.frames_matched;
    env.control(32'h1);
    limit = cycle_now() + 2000;
    while (cycle_now() < limit && env.sb.frames_matched < matched + items.size()) tick();
    ticks(40);
    tb_log::check(env.vif.trn_req && env.vif.trn_gnt, "the sequence is not in its WAIT");
    env.apb.write_ok(REG_CTRL, 32'h2);
    env.wait_sequence_end(done, failed);
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(failed && !done && value[3:0] == CAUSE_ABORT_FW && value[14:8] == wait_entry,
                  $sformatf(
                  "abort in the WAIT: done %0b error %0b ERR_INFO 0x%08h, expected ABORT_FW in entry %0d",
                  done,
                  failed,
                  value,
                  wait_entry
                  ));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[2], $sformatf("abort in the WAIT: STATUS 0x%08h lacks the aborted flag", value
                  ));
  endtask

  // The specification does not say whether a resumed sequence clears
  // STATUS.aborted, so that bit is not looked at
  task check_resumed(string what);
    logic [31:0] value;
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_SEQ_DONE] && !value[INTR_SEQ_ERROR], $sformatf(
                  "%s: INTR_STATE 0x%02h after the resumed sequence", what, value[4:0]));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[1:0] == 2'b00 && value[21:16] == 0, $sformatf(
                  "%s: STATUS 0x%08h after the resumed sequence", what, value));
  endtask

  task test_lp_take_resume();
    bit ran;
    bit reset_done;
    logic [31:0] value;
    int entry;
    setup_block();
    quiet_controller();
    measure_clocks();
    lp_depth = rand_range(0, 7);
    env.apb.write_ok(REG_LP_CFG, 32'h8);
    env.table_.clear();
    entry = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_TRAINING, 0), 20);
    resume_wait_entry = env.table_.wait_entry(300);
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(entry)});
    watched_flows.delete();
    watched_flows.push_back(entry);
    start_watch();
    tb_log::info($sformatf(
                 "RESUME against low power: depth %0d, acknowledge bound %0d cycles",
                 lp_depth,
                 lp_bound(
                     entry, 2
                 )));

    abort_in_wait(entry, resume_wait_entry);
    control_trial("RESUME", 32'h4, entry, OFFSET_LAST + 1, ran, reset_done);
    check_resumed("RESUME without low power");
    abort_in_wait(entry, resume_wait_entry);
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
      control_trial("RESUME", 32'h4, entry, offset, ran, reset_done);
      if (reset_done) begin
        restore_after_reset(entry);
        abort_in_wait(entry, resume_wait_entry);
        continue;
      end
      if (!ran) begin
        check_after("RESUME", offset, 1'b0, 1'b0, 1'b1, 0);
        env.apb.read_ok(REG_ERR_INFO, value);
        tb_log::check(value[3:0] == CAUSE_ABORT_FW && value[14:8] == resume_wait_entry, $sformatf(
                      "RESUME, %s: ERR_INFO 0x%08h after an ignored RESUME",
                      offset_name(
                          offset
                      ),
                      value
                      ));
        continue;
      end
      check_resumed($sformatf("RESUME, %s", offset_name(offset)));
      if (offset < OFFSET_LAST) abort_in_wait(entry, resume_wait_entry);
    end
    watching = 1'b0;
    report_outcomes("RESUME");
  endtask

  // OSCILLATOR TABLES
  int osc_start_entry;
  int osc_read_entry;
  int retrain_entry;
  int spare_end;
  int save_entry;
  int interval;
  int run_time;

  // Start: run-time MRW and the oscillator start. Read: the count bytes of
  // every oscillator (DQI only when dqi_only), then a WAIT of `tail`.
  task build_osc_table(bit dqi_only, int tail, bit with_retrain);
    env.table_.clear();
    save_entry = env.table_.add(env.table_.base(STEP_SAVE, 0, 0));
    void'(env.table_.end_entry());
    retrain_entry = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_RDC_PAT_LO, 8'hA5), 20);
    void'(env.table_.end_entry());
    osc_start_entry = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_OSC_RUN, 4), 2);
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mpc_osc(), 2));
    void'(env.table_.end_entry());
    osc_read_entry = env.table_.next_index;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      void'(env.table_.mode_read(
          all_ranks, 1 << (2 * channel), LP5X_MR_OSC_DQI_LO, 2, MRR_TO_OSC_LO
      ));
      void'(env.table_.mode_read(
          all_ranks, 1 << (2 * channel), LP5X_MR_OSC_DQI_HI, 2, MRR_TO_OSC_HI
      ));
      if (dqi_only) continue;
      void'(env.table_.mode_read(
          all_ranks, 2 << (2 * channel), LP5X_MR_OSC_DQO_LO, 2, MRR_TO_OSC_LO
      ));
      void'(env.table_.mode_read(
          all_ranks, 2 << (2 * channel), LP5X_MR_OSC_DQO_HI, 2, MRR_TO_OSC_HI
      ));
    end
    if (tail > 0) void'(env.table_.wait_entry(tail));
    void'(env.table_.end_entry());
    spare_end = env.table_.end_entry();
    env.table_.load(env.apb);

    env.monitor.autonomous.delete();
    env.monitor.autonomous.push_back(osc_start_entry);
    env.monitor.autonomous.push_back(osc_read_entry);
    watched_flows.delete();
    watched_flows.push_back(osc_start_entry);
    watched_flows.push_back(osc_read_entry);
    if (with_retrain) begin
      env.monitor.autonomous.push_back(retrain_entry);
      watched_flows.push_back(retrain_entry);
    end
  endtask

  // Oscillator tracking alone, step threshold 0 so that no count makes a
  // step and no PHY update is ever requested
  task program_rounds(int retrain_threshold, bit retrain);
    interval = rand_range(600, 900);
    run_time = rand_range(60, 200);
    write_rounds(retrain_threshold, retrain);
  endtask

  task write_rounds(int retrain_threshold, bit retrain);
    env.apb.write_ok(REG_SUBSEQ, {
                     1'b0,
                     7'(retrain_entry),
                     1'b0,
                     7'(spare_end),
                     1'b0,
                     7'(osc_read_entry),
                     1'b0,
                     7'(osc_start_entry)
                     });
    env.apb.write_ok(REG_OSC_CFG, {16'(run_time), 16'(interval)});
    env.apb.write_ok(REG_OSC_THR, {4'b0, 12'(retrain_threshold), 8'b0, 8'd0});
    env.apb.write_ok(REG_TRACK_CFG, {8'd4, 8'd16, 2'b0, 6'd4, 5'b0, retrain, 1'b1, 1'b0});
    tb_log::info($sformatf(
                 "oscillator rounds: interval %0d, run time %0d, retrain %0b", interval, run_time,
                 retrain));
  endtask

  function string flow_name(int flow);
    if (flow == osc_start_entry) return "start";
    if (flow == osc_read_entry) return "read";
    if (flow == retrain_entry) return "retrain";
    return $sformatf("entry %0d", flow);
  endfunction

  // Waits for the next run of one flow that rose at or after `first`
  task next_flow(int flow, longint first, longint timeout, output take_run_t run, output bit found);
    longint limit = cycle_now() + timeout;
    found = 1'b0;
    while (!found && cycle_now() < limit) begin
      foreach (runs[i]) begin
        if (runs[i].rise >= first && runs[i].flow == flow) begin
          run   = runs[i];
          found = 1'b1;
          break;
        end
      end
      if (!found) tick();
    end
  endtask

  // 3. OSCILLATOR ROUNDS
  // OSC_CFG interval 600 to 900 and run time 60 to 200, step threshold 0,
  // oscillator tracking alone. The take cycle of a round's start
  // sub-sequence lies a fixed distance after the release cycle of the
  // previous round's read, and that of its read a fixed distance after the
  // start's release (Specification, Oscillator tracking, Rounds), which two
  // clean rounds give. A light low-power request is first high in t - 7 to
  // t + 4 around each. A sub-sequence request waits while a low-power
  // request holds new runs back, and one taken in the request's own cycle
  // goes on (Low power), so the sub-sequence goes first from t on and the
  // request waits for its release, and at t - 1 and earlier the
  // acknowledge comes first. What follows the low-power period comes from
  // the Cancel rules:
  // - the start sub-sequence ran first: the round is cancelled, so no read
  //   follows before a new start
  // - the acknowledge came first at the start: the start runs once low
  //   power has ended, either as the sub-sequence asked for or as a new
  //   round whose interval has passed
  // - the read ran first: the round is over, the next run is a start
  // - the acknowledge came first at the read: the round waiting for its run
  //   time ends, unless its read was asked for, which then runs once low
  //   power has ended. So the next run is a start or a prompt read.
  // Sub-sequences raise neither SEQ_DONE nor SEQ_ERROR and leave STATUS
  // alone.
  int d_start;  // start take less the previous read's release cycle
  int d_read;  // read take less the start's release cycle

  task test_lp_take_round();
    setup_tracking_env();
    quiet_controller();
    measure_clocks();
    lp_depth = rand_range(0, 7);
    env.apb.write_ok(REG_LP_CFG, 32'h8);
    build_osc_table(1'b0, 0, 1'b0);
    start_watch();
    program_rounds(4095, 1'b0);

    // two clean rounds after the first
    calibrate_rounds();
    tb_log::info($sformatf(
                 "round timing: start taken %0d cycles after the previous read's release (interval %0d), read taken %0d cycles after the start's release (run time %0d)",
                 d_start,
                 interval,
                 d_read,
                 run_time
                 ));

    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) round_trial(1'b0, offset);
    report_outcomes("round start");
    outcomes.delete();
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) round_trial(1'b1, offset);
    report_outcomes("round read");
    watching = 1'b0;
    check_subsequence_status("after the rounds");
  endtask

  task check_subsequence_status(string when);
    logic [31:0] value;
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(!value[INTR_SEQ_DONE] && !value[INTR_SEQ_ERROR], $sformatf(
                  "%s: INTR_STATE 0x%02h, sub-sequences raise neither SEQ_DONE nor SEQ_ERROR",
                  when,
                  value[4:0]
                  ));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[2] == 1'b0 && value[21:16] == 0, $sformatf(
                  "%s: STATUS 0x%08h, sub-sequences leave the aborted flag and passed steps alone",
                  when,
                  value
                  ));
  endtask

  // A start, its read, and the distances of the next start and read
  task calibrate_rounds();
    take_run_t first_read;
    take_run_t start_run;
    take_run_t read_run;
    bit found;
    int starts[2];
    int reads[2];
    longint timeout = 4 * (interval + run_time) + 4000;
    next_flow(osc_read_entry, 0, timeout, first_read, found);
    tb_log::check(found, "no oscillator round read its counts");
    for (int round = 0; round < 2; round++) begin
      next_flow(osc_start_entry, first_read.release_cycle, timeout, start_run, found);
      tb_log::check(found, "no start sub-sequence after a read");
      next_flow(osc_read_entry, start_run.release_cycle, timeout, read_run, found);
      tb_log::check(found, "no read sub-sequence after a start");
      if (!found) return;
      starts[round] = int'(start_run.rise - 2 - first_read.release_cycle);
      reads[round] = int'(read_run.rise - 2 - start_run.release_cycle);
      first_read = read_run;
    end
    tb_log::check(starts[0] == starts[1] && reads[0] == reads[1], $sformatf(
                  "round timing not fixed: start %0d and %0d cycles after the read, read %0d and %0d cycles after the start",
                  starts[0],
                  starts[1],
                  reads[0],
                  reads[1]
                  ));
    d_start = starts[1];
    d_read  = reads[1];
  endtask

  // A clean round: a start followed by its read. Returns the read.
  task clean_round(output take_run_t read_run, output bit found);
    take_run_t start_run;
    longint timeout = 4 * (interval + run_time) + 4000;
    next_flow(osc_start_entry, cycle_now(), timeout, start_run, found);
    if (!found) return;
    next_flow(osc_read_entry, start_run.release_cycle, timeout, read_run, found);
  endtask

  task round_trial(bit at_read, int offset);
    string what = "round start";
    take_run_t reference;
    take_run_t start_run;
    take_run_t found[$];
    take_run_t after;
    lp_trial_t trial;
    bit seen;
    bit ran;
    bit reset_done;
    int flow = at_read ? osc_read_entry : osc_start_entry;
    int bound = lp_bound(flow, 2);
    longint timeout = 4 * (interval + run_time) + 4000;
    if (at_read) what = "round read";

    clean_round(reference, seen);
    tb_log::check(seen, $sformatf("%s, %s: no clean round before the trial", what, offset_name(offset)));
    if (!seen) return;
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    trial.offset = offset;
    if (at_read) begin
      next_flow(osc_start_entry, reference.release_cycle, timeout, start_run, seen);
      tb_log::check(seen && start_run.rise == reference.release_cycle + d_start + 2, $sformatf(
                    "%s, %s: the start before the trial did not follow the round timing",
                    what,
                    offset_name(
                        offset
                    )));
      if (!seen) return;
      trial.take = start_run.release_cycle + d_read;
    end else begin
      trial.take = reference.release_cycle + d_start;
    end
    trial.first_cycle = cycle_now();
    trial.lp_first = trial.take + offset;
    follow_lp(trial, bound, 1'b0);
    if (trial.hung) begin
      report_hang(what, trial, bound, reset_done);
      if (reset_done) begin
        restore_after_reset(spare_end);
        write_rounds(4095, 1'b0);
      end
      return;
    end

    runs_between(trial.first_cycle, trial.ack_rise, found);
    ran = found.size() > 0;
    tb_log::check(found.size() <= 1, $sformatf(
                  "%s, %s: %0d runs before the acknowledge", what, offset_name(offset), found.size()
                  ));
    if (ran) begin
      tb_log::check(found[0].flow == flow && found[0].rise == trial.take + 2, $sformatf(
                    "%s, %s: %s sub-sequence with o_trn_req in cycle %0d, expected the %s sub-sequence in t + 2 = %0d",
                    what,
                    offset_name(
                        offset
                    ),
                    flow_name(
                        found[0].flow
                    ),
                    found[0].rise,
                    flow_name(
                        flow
                    ),
                    trial.take + 2
                    ));
      tb_log::check(found[0].release_cycle >= 0 && found[0].release_cycle < trial.ack_rise, $sformatf(
                    "%s, %s: o_lp_ack rose before the release", what, offset_name(offset)));
    end
    check_outcome_at(what, offset, ran);
    outcomes.push_back(outcome_name(offset, ran, "acknowledged first"));

    // the first run after the low-power period
    next_run(trial.lp_drop, timeout, after, seen);
    tb_log::check(seen, $sformatf(
                  "%s, %s: no run after the low-power period, tracking stopped", what, offset_name(
                  offset)));
    if (!seen) return;
    if (!at_read && !ran) begin
      tb_log::check(after.flow == osc_start_entry && after.rise <= trial.lp_drop + PROMPT, $sformatf(
                    "%s, %s: the first run after low power is the %s sub-sequence in cycle %0d, expected the start by cycle %0d",
                    what,
                    offset_name(
                        offset
                    ),
                    flow_name(
                        after.flow
                    ),
                    after.rise,
                    trial.lp_drop + PROMPT
                    ));
    end else if (at_read && !ran) begin
      tb_log::check(after.flow == osc_start_entry || (after.flow == osc_read_entry
                    && after.rise <= trial.lp_drop + PROMPT), $sformatf(
                    "%s, %s: the first run after low power is the %s sub-sequence in cycle %0d, low power ended in %0d",
                    what,
                    offset_name(
                        offset
                    ),
                    flow_name(
                        after.flow
                    ),
                    after.rise,
                    trial.lp_drop
                    ));
    end else begin
      tb_log::check(after.flow == osc_start_entry, $sformatf(
                    "%s, %s: the %s sub-sequence followed a round cancelled or ended by low power",
                    what,
                    offset_name(
                        offset
                    ),
                    flow_name(
                        after.flow
                    )));
    end
    outcomes[outcomes.size()-1] = {outcomes[outcomes.size()-1], ", then ", flow_name(after.flow)};
    check_subsequence_status($sformatf("%s, %s", what, offset_name(offset)));
  endtask

  // 4. RETRAIN
  // Oscillator tracking with retrain enabled, step threshold 0 and a
  // retrain threshold of 64. Once the baselines are taken, every DQI count
  // moves 300 away, so the read of every round raises a retrain event and
  // asks for a retrain, which is taken in the third cycle after the read's
  // release cycle (Request timing). The live set point is valid, so the
  // retrain saves first and raises o_trn_req in t + 38 with two ranks and
  // t + 22 with one (Retrain). A light low-power request is first high in
  // t - 7 to t + 4. A retrain is accepted like START and is offered in its
  // take cycle only, so at t - 1 and earlier it does not go first, and from
  // t on it runs first, its save included (Low power).
  // RETRAIN is set before t whatever becomes of the retrain (Requests that
  // arrive together). The read ends with a WAIT of 40, so its counts are in
  // and RETRAIN is set by its release cycle.
  int read_length;  // read sub-sequence, take to release

  task test_lp_take_retrain();
    take_run_t read_run;
    take_run_t retrain_run;
    bit found;
    bit done;
    bit failed;
    frame_item_t none[$];
    logic [31:0] value;
    int lead = (build.num_ranks > 1) ? 38 : 22;
    longint timeout;
    setup_tracking_env();
    quiet_controller();
    measure_clocks();
    lp_depth = rand_range(0, 7);
    env.apb.write_ok(REG_LP_CFG, 32'h8);
    build_osc_table(1'b1, 40, 1'b1);

    // a valid live set point, so every retrain saves first
    env.sb.expect_frames(none);
    env.start_sequence(save_entry);
    env.wait_sequence_end(done, failed);
    tb_log::check(done && !failed, "the SAVE sequence did not end with SEQ_DONE");
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[28], $sformatf("STATUS 0x%08h: set point 0 not valid after SAVE", value));

    start_watch();
    program_rounds(64, 1'b1);
    timeout = 4 * (interval + run_time) + 4000;

    // baselines, then counts past the retrain threshold
    next_flow(osc_read_entry, 0, timeout, read_run, found);
    tb_log::check(found, "no oscillator round read its counts");
    if (!found) return;
    foreach (env.drift.osc_base[r, c, k]) if (k == 0) env.drift.osc_base[r][c][k] += 300;
    next_flow(osc_read_entry, read_run.release_cycle + 1, timeout, read_run, found);
    if (found) next_flow(retrain_entry, read_run.release_cycle, 2000, retrain_run, found);
    tb_log::check(found && retrain_run.rise == read_run.release_cycle + 3 + lead, $sformatf(
                  "the first retrain: o_trn_req in cycle %0d, the read's release cycle %0d gives t + %0d = %0d",
                  found ? retrain_run.rise : -1,
                  read_run.release_cycle,
                  lead,
                  read_run.release_cycle + 3 + lead
                  ));
    if (!found) return;
    read_length = int'(read_run.release_cycle - (read_run.rise - 2));
    tb_log::info($sformatf(
                 "retrain against low power: read sub-sequence %0d cycles from take to release, depth %0d, acknowledge bound %0d cycles",
                 read_length,
                 lp_depth,
                 lp_bound(
                     retrain_entry, lead
                 )));
    wait_idle();
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);

    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) retrain_trial(offset, lead);
    watching = 1'b0;
    report_outcomes("retrain");
  endtask

  // A core reset invalidates the baselines. The first round after it takes
  // them again, then the DQI counts move 300 once more.
  task move_counts();
    take_run_t read_run;
    bit found;
    next_flow(osc_read_entry, cycle_now(), 4 * (interval + run_time) + 4000, read_run, found);
    tb_log::check(found, "no oscillator round after the core reset");
    foreach (env.drift.osc_base[r, c, k]) if (k == 0) env.drift.osc_base[r][c][k] += 300;
    wait_idle();
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
  endtask

  task wait_idle();
    longint limit = cycle_now() + 5000;
    while (cycle_now() < limit && (env.vif.trn_req || env.vif.trn_gnt)) tick();
    ticks(4);
  endtask

  function bit read_on_bus();
    if (env.vif.trn_valid == '0) return 1'b0;
    return flow_of(env.vif.trn_ca[scoreboard::first_channel(env.vif.trn_valid)]) == osc_read_entry;
  endfunction

  task retrain_trial(int offset, int lead);
    take_run_t found[$];
    take_run_t read_run;
    take_run_t after;
    lp_trial_t trial;
    bit seen;
    bit ran;
    bit reset_done;
    bit have_read = 1'b0;
    bit later;
    int bound = lp_bound(retrain_entry, lead);
    longint timeout = 4 * (interval + run_time) + 4000;
    longint limit;
    longint read_rise;
    logic [31:0] value;

    // the read of the next round, from its first frame on
    limit = cycle_now() + timeout;
    while (cycle_now() < limit && !read_on_bus()) tick();
    tb_log::check(read_on_bus(), $sformatf("retrain, %s: no read sub-sequence", offset_name(offset)));
    if (!read_on_bus()) return;
    read_rise = open_rise;
    trial.offset = offset;
    trial.first_cycle = cycle_now();
    trial.take = read_rise - 2 + read_length + 3;
    trial.lp_first = trial.take + offset;
    intr_cycle = trial.take - 3;
    intr_seen = '0;
    follow_lp(trial, bound, 1'b0);
    intr_cycle = -1;
    if (trial.hung) begin
      report_hang("retrain", trial, bound, reset_done);
      if (reset_done) begin
        restore_after_reset(spare_end);
        write_rounds(64, 1'b1);
        move_counts();
      end
      return;
    end

    foreach (runs[i]) begin
      if (runs[i].rise == read_rise) begin
        read_run  = runs[i];
        have_read = 1'b1;
      end
    end
    tb_log::check(have_read && read_run.release_cycle == trial.take - 3, $sformatf(
                  "retrain, %s: the read sub-sequence did not release the bus in cycle %0d",
                  offset_name(
                      offset
                  ),
                  trial.take - 3
                  ));
    tb_log::check(intr_seen[INTR_RETRAIN], $sformatf(
                  "retrain, %s: o_intr bit 2 (RETRAIN) not set in the read's release cycle",
                  offset_name(
                      offset
                  )));
    runs_between(read_rise + 1, trial.ack_rise, found);
    ran = found.size() > 0;
    if (ran) begin
      tb_log::check(found.size() == 1 && found[0].flow == retrain_entry
                    && found[0].rise == trial.take + lead, $sformatf(
                    "retrain, %s: %s run with o_trn_req in cycle %0d, expected the retrain in t + %0d = %0d",
                    offset_name(
                        offset
                    ),
                    flow_name(
                        found[0].flow
                    ),
                    found[0].rise,
                    lead,
                    trial.take + lead
                    ));
      tb_log::check(found[0].release_cycle >= 0 && found[0].release_cycle < trial.ack_rise, $sformatf(
                    "retrain, %s: o_lp_ack rose before the retrain's release", offset_name(offset)));
    end
    check_outcome_at("retrain", offset, ran);
    outcomes.push_back(outcome_name(offset, ran, "ignored"));

    // A retrain that did not go first is either forgotten (Retrain, and
    // Requests that arrive together) or, being started under the same
    // conditions as a sub-sequence request (Re-measure and retrain
    // requests), made once low power has ended. The specification gives
    // both, so both are accepted, the second only promptly.
    next_run(trial.lp_drop, timeout, after, seen);
    later = seen && after.flow == retrain_entry;
    if (ran || !later)
      tb_log::check(seen && after.flow == osc_start_entry, $sformatf(
                    "retrain, %s: the first run after low power is %s, expected the next round's start",
                    offset_name(
                        offset
                    ),
                    seen ? flow_name(
                        after.flow
                    ) : "none"));
    else
      tb_log::check(after.rise <= trial.lp_drop + PROMPT + lead, $sformatf(
                    "retrain, %s: the retrain held through low power rose in cycle %0d, low power ended in %0d",
                    offset_name(
                        offset
                    ),
                    after.rise,
                    trial.lp_drop
                    ));
    if (later) outcomes[outcomes.size()-1] = {outcomes[outcomes.size()-1], ", then ran"};
    wait_idle();
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_SEQ_DONE] == (ran || later) && !value[INTR_SEQ_ERROR], $sformatf(
                  "retrain, %s: INTR_STATE 0x%02h, expected SEQ_DONE %0b",
                  offset_name(
                      offset
                  ),
                  value[4:0],
                  ran || later
                  ));
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
  endtask

  // 5. ABORT IN THE EXIT OF A PASSED STEP
  // Entry 0 is a CMD that sets the read training mode, entry 1 a read eye
  // of one lane and one rank that passes, entry 2 a CMD and entry 3 END.
  // The exit sub-sequence is a CMD with a wait of 400 (leaving read
  // training), a CMD and END. The DRAM's RDC pattern is set by a sequence
  // of its own beforehand. ABORT is taken from the cycle in which the
  // committed codes show at the ports to the last cycle of the wait after
  // the exit's last frame. The abort lets the exit finish (Aborts and
  // errors), and the step passed, so its kind is set in the passed-step
  // record when the exit reaches its END (Exit sub-sequences). The
  // sequence ends with SEQ_ERROR, ABORT_FW and the search entry in ERR_INFO,
  // STATUS.aborted and passed steps 0x10, the committed codes at the ports
  // and nothing of entry 2. RESUME then restarts at entry 2, which the frame
  // plan checks against the table. Two more trials take ABORT just after
  // that wait, where the exit's END or entry 2 may take it, so ERR_INFO
  // may name either and entry 2's frame may go out.
  int exit_rank;
  int exit_lane;
  int exit_eye;
  int exit_first;
  int after_entry;
  int grant_base;  // grant rise less the START take, less the grant delay
  eye_result_t exit_expected;
  exit_timing_t calibration;
  bit first_seen;
  ca_frame_t first_frame;

  task build_exit_table(output int setup);
    int rank_mask = 1 << exit_rank;
    int lane_mask = 1 << exit_lane;
    logic [15:0] pattern = env.rdc_pattern;
    logic [8:0] invert = env.rdc_invert;
    env.table_.clear();
    void'(env.table_.command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_TRAINING, 1), 4));
    exit_eye = env.table_.read_eye(rank_mask, lane_mask, 0, 3, 0);
    after_entry = env.table_.command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_PAT_LO, pattern[7:0]),
                                     4);
    void'(env.table_.end_entry());
    exit_first = env.table_.command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_TRAINING, 0), 400);
    void'(env.table_.command(
        rank_mask, lane_mask, lp5x_mrw(LP5X_MR_WVREF_LO, 0), 4, OP_WVREF_LO, LP5X_MRW_OP_MASK
    ));
    void'(env.table_.end_entry());
    env.table_.link_exit(exit_eye, exit_first);
    setup = env.table_.command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_PAT_LO, pattern[7:0]), 4);
    void'(env.table_.command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_PAT_HI, pattern[15:8]), 4));
    void'(env.table_.command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_INV_LO, invert[7:0]), 4));
    void'(env.table_.command(rank_mask, lane_mask, lp5x_mrw(LP5X_MR_RDC_INV_HI, invert[8]), 4));
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
  endtask

  function bit committed_at_ports();
    int lane = exit_lane;
    if (env.vif.rd_vref[exit_rank][lane] != exit_expected.vref[exit_rank][lane]) return 1'b0;
    for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++)
      if (env.vif.rd_code[exit_rank][pin] != exit_expected.code[exit_rank][pin]) return 1'b0;
    return 1'b1;
  endfunction

  // Cycles of the run from the START write on, until its release
  task follow_exit(longint timeout, output exit_timing_t timing);
    longint limit = cycle_now() + timeout;
    bit last_gnt = env.vif.trn_gnt;
    timing.grant = -1;
    timing.committed = -1;
    timing.exit_first = -1;
    timing.exit_last = -1;
    timing.release_cycle = -1;
    timing.read_frames = 0;
    while (cycle_now() < limit) begin
      longint now;
      tick();
      now = cycle_now();
      if (env.vif.trn_gnt && !last_gnt && timing.grant < 0) timing.grant = now;
      last_gnt = env.vif.trn_gnt;
      if (env.vif.trn_valid != '0) begin
        ca_frame_t frame = env.vif.trn_ca[scoreboard::first_channel(env.vif.trn_valid)];
        if (lp5x_command(frame) == LP5X_RDC) begin
          timing.read_frames++;
          timing.committed = -1;
        end
        if (lp5x_command(frame) == LP5X_MRW && lp5x_address(frame) == LP5X_MR_TRAINING
            && lp5x_operand(frame) == 0 && timing.exit_first < 0)
          timing.exit_first = now;
        if (lp5x_command(frame) == LP5X_MRW && lp5x_address(frame) == LP5X_MR_WVREF_LO)
          timing.exit_last = now;
      end
      if (timing.exit_first < 0 && timing.read_frames > 0) begin
        if (!committed_at_ports()) timing.committed = -1;
        else if (timing.committed < 0) timing.committed = now;
      end
      if (timing.grant >= 0 && !env.vif.trn_req && !env.vif.trn_gnt) begin
        timing.release_cycle = now;
        return;
      end
    end
  endtask

  function void plan_exit_run(int start, bit stop_after_exit, bit entry_after_optional);
    frame_item_t items[$];
    frame_item_t extra[$];
    int eye_ranks[int];
    int stop[int];
    eye_ranks[exit_eye] = 1 << exit_rank;
    if (stop_after_exit) stop[exit_eye] = 1;
    env.plan_sequence(start, eye_ranks, stop, 1'b0, items);
    if (entry_after_optional) begin
      env.plan_entry_frames(after_entry, extra);
      foreach (extra[i]) begin
        extra[i].min_count = 0;
        items.push_back(extra[i]);
      end
    end
    env.sb.expect_frames(items);
  endfunction

  task check_exit_timing(string what, exit_timing_t seen);
    tb_log::check(seen.release_cycle >= 0 && seen.committed >= 0 && seen.exit_first >= 0
                  && seen.exit_last >= 0 && seen.read_frames == calibration.read_frames
                  && seen.committed - seen.grant == calibration.committed - calibration.grant
                  && seen.exit_first - seen.grant == calibration.exit_first - calibration.grant
                  && seen.exit_last - seen.grant == calibration.exit_last - calibration.grant,
                  $sformatf(
                  "%s: run differs from the calibration run (from the grant: codes %0d, exit %0d to %0d, release %0d, %0d reads, calibration %0d, %0d to %0d, %0d reads)",
                  what,
                  seen.committed - seen.grant,
                  seen.exit_first - seen.grant,
                  seen.exit_last - seen.grant,
                  seen.release_cycle - seen.grant,
                  seen.read_frames,
                  calibration.committed - calibration.grant,
                  calibration.exit_first - calibration.grant,
                  calibration.exit_last - calibration.grant,
                  calibration.read_frames
                  ));
  endtask

  // The START setup edge, the ABORT setup edge and the grant delay that put
  // the ABORT's take cycle `target` cycles after the grant's rise
  task place_abort(longint target, output longint start_edge, output longint abort_edge,
                   output int grant);
    longint take;
    int best = -1;
    start_edge = apb_edge(12);
    take = take_of(start_edge);
    abort_edge = -1;
    for (int k = 12; k < 100000 && best != 0; k++) begin
      longint setup_edge = start_edge + k * apb_period;
      longint delay = take_of(setup_edge) - take - grant_base - target;
      if ((setup_edge - core_phase) % core_period == 0) continue;
      if (delay > 60) break;
      if (delay < 2) continue;
      if (best < 0 || abs_int(int'(delay) - 20) < best) begin
        best = abs_int(int'(delay) - 20);
        abort_edge = setup_edge;
        grant = int'(delay);
      end
    end
    tb_log::check(abort_edge >= 0, $sformatf("no ABORT edge reaches %0d cycles after the grant",
                                             target));
  endtask

  task exit_abort_trial(string label, longint target, bit late);
    exit_timing_t seen;
    longint start_edge;
    longint abort_edge;
    longint abort_take;
    int grant;
    string what;
    logic [31:0] value;
    logic [31:0] info;
    bit passed_ok;
    bit done;
    bit failed;
    place_abort(target, start_edge, abort_edge, grant);
    if (abort_edge < 0) return;
    abort_take = take_of(abort_edge);
    what = $sformatf("ABORT %s (%0d cycles after the grant)", label, target);
    env.ctrl.grant_delay_min = grant;
    env.ctrl.grant_delay_max = grant;
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    plan_exit_run(0, 1'b1, late);
    timed_control(start_edge, 32'h1);
    timed_control(abort_edge, 32'h2);
    follow_exit(200_000, seen);
    wait_writes();
    ticks(4);
    tb_log::check(seen.grant == take_of(start_edge) + grant_base + grant, $sformatf(
                  "%s: i_trn_gnt rose in cycle %0d, expected %0d", what, seen.grant,
                  take_of(start_edge) + grant_base + grant));
    check_exit_timing(what, seen);
    tb_log::check(abort_take - seen.grant == target, $sformatf(
                  "%s: the ABORT was taken %0d cycles after the grant", what, abort_take - seen.grant));

    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_SEQ_ERROR] && !value[INTR_SEQ_DONE], $sformatf(
                  "%s: INTR_STATE 0x%02h, expected SEQ_ERROR without SEQ_DONE", what, value[4:0]));
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(
        value[3:0] == CAUSE_ABORT_FW
                  && (value[14:8] == exit_eye || (late && value[14:8] == after_entry)), $sformatf(
        "%s: ERR_INFO 0x%08h, expected cause ABORT_FW and entry %0d%s",
        what,
        value,
        exit_eye,
        late ? $sformatf(" or %0d", after_entry) : ""
        ));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[1:0] == 2'b00 && value[2] && value[21:16] == (1 << DEP_RD_EYE), $sformatf(
                  "%s: STATUS 0x%08h, expected aborted and passed steps 0x%02h",
                  what,
                  value,
                  1 << DEP_RD_EYE
                  ));
    passed_ok = value[21:16] == (1 << DEP_RD_EYE);
    env.apb.read_ok(REG_ERR_INFO, info);
    tb_log::info($sformatf("%s: STATUS 0x%08h, ERR_INFO 0x%08h", what, value, info));
    check_ports_committed(what);

    // RESUME at the entry after the passed read eye. When the record lacks
    // the read eye the RESUME restarts at the start entry, which the plan
    // then follows, and its first frame is checked here.
    env.ctrl.grant_delay_min = GRANT_DELAY;
    env.ctrl.grant_delay_max = GRANT_DELAY;
    plan_exit_run(passed_ok ? after_entry : 0, 1'b0, 1'b0);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    first_seen = 1'b0;
    fork
      begin
        while (!first_seen) begin
          tick();
          if (env.vif.trn_valid != '0) begin
            first_frame = env.vif.trn_ca[scoreboard::first_channel(env.vif.trn_valid)];
            first_seen  = 1'b1;
          end
        end
      end
    join_none
    env.control(32'h4);
    env.wait_sequence_end(done, failed);
    tb_log::check(first_seen && first_frame == env.table_.entries[after_entry].frame, $sformatf(
                  "%s: RESUME restarted with frame 0x%07h, expected entry %0d's frame 0x%07h (entry 0 sends 0x%07h)",
                  what,
                  first_frame,
                  after_entry,
                  env.table_.entries[after_entry].frame,
                  env.table_.entries[0].frame
                  ));
    first_seen = 1'b1;
    tb_log::check(done && !failed, $sformatf(
                  "%s: RESUME ended with done %0b error %0b", what, done, failed));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[1:0] == 2'b00 && value[21:16] == (1 << DEP_RD_EYE), $sformatf(
                  "%s: STATUS 0x%08h after RESUME, expected passed steps 0x%02h kept",
                  what,
                  value,
                  1 << DEP_RD_EYE
                  ));
    check_ports_committed($sformatf("%s, after RESUME", what));
  endtask

  task test_exit_abort_passed();
    int setup;
    longint start_edge;
    longint first;
    longint last;
    bit done;
    bit failed;
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    logic [15:0] pattern = 16'($urandom);
    logic [8:0] invert = 9'($urandom);
    logic [31:0] value;
    setup_block();
    quiet_controller();
    measure_clocks();
    default_eyes(0);
    exit_rank = rand_range(0, build.num_ranks - 1);
    exit_lane = rand_range(0, NUM_LANES - 1);
    env.program_rdc(pattern, invert);
    build_exit_table(setup);
    env.plan_sequence(setup, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.start_sequence(setup);
    env.wait_sequence_end(done, failed);
    tb_log::check(done && !failed, "the RDC pattern sequence did not end with SEQ_DONE");
    exit_expected = env.ref_.read_eye(1 << exit_rank, 1 << exit_lane, env.profiles[0], 3);
    tb_log::check(exit_expected.passed, $sformatf(
                  "the reference fails the read eye of rank %0d lane %0d", exit_rank, exit_lane));
    if (!exit_expected.passed) return;
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'd0});

    // calibration without an abort
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    plan_exit_run(0, 1'b0, 1'b0);
    start_edge = apb_edge(12);
    timed_control(start_edge, 32'h1);
    follow_exit(200_000, calibration);
    wait_writes();
    env.wait_sequence_end(done, failed);
    tb_log::check(done && !failed, "the read eye without an abort did not end with SEQ_DONE");
    tb_log::check(calibration.grant >= 0 && calibration.committed >= 0
                  && calibration.exit_first > calibration.committed
                  && calibration.exit_last > calibration.exit_first + 400, $sformatf(
                  "calibration run: grant %0d, codes %0d, exit frames %0d and %0d",
                  calibration.grant,
                  calibration.committed,
                  calibration.exit_first,
                  calibration.exit_last
                  ));
    grant_base = int'(calibration.grant - take_of(start_edge) - GRANT_DELAY);
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[21:16] == (1 << DEP_RD_EYE) && !value[2], $sformatf(
                  "STATUS 0x%08h after the read eye without an abort", value));
    env.check_eye_results(exit_expected, 1 << exit_rank, 1 << exit_lane, 1'b1);
    env.adopt_codes(exit_expected, 1 << exit_lane);
    check_ports_committed("after the read eye without an abort");
    first = calibration.committed - calibration.grant;
    last = calibration.exit_last - calibration.grant + 4;
    tb_log::info($sformatf(
                 "rank %0d lane %0d: from the grant, committed codes at %0d, exit frames at %0d and %0d, release at %0d",
                 exit_rank,
                 exit_lane,
                 first,
                 calibration.exit_first - calibration.grant,
                 calibration.exit_last - calibration.grant,
                 calibration.release_cycle - calibration.grant
                 ));

    exit_abort_trial("in the first cycle of the committed codes", first, 1'b0);
    exit_abort_trial("one cycle after the commit", first + 1, 1'b0);
    exit_abort_trial("before the exit's first frame", calibration.exit_first - calibration.grant - 1,
                     1'b0);
    exit_abort_trial("with the exit's first frame", calibration.exit_first - calibration.grant, 1'b0);
    exit_abort_trial("100 cycles into the exit's wait",
                     calibration.exit_first - calibration.grant + 100, 1'b0);
    exit_abort_trial("175 cycles into the exit's wait",
                     calibration.exit_first - calibration.grant + 175, 1'b0);
    exit_abort_trial("250 cycles into the exit's wait",
                     calibration.exit_first - calibration.grant + 250, 1'b0);
    exit_abort_trial("in the last cycle of the exit's wait",
                     calibration.exit_first - calibration.grant + 400, 1'b0);
    exit_abort_trial("with the exit's last frame", calibration.exit_last - calibration.grant, 1'b0);
    exit_abort_trial("in the last cycle before the exit's END may be taken", last, 1'b0);
    exit_abort_trial("in the first cycle the exit's END may be taken", last + 1, 1'b1);
    exit_abort_trial("three cycles later", last + 4, 1'b1);
  endtask
endclass
