// DRIFT-TRACKING TESTS

// Every code port at one moment
typedef struct {
  code_t [MAX_RANKS-1:0][NUM_PINS-1:0]     rd_code;
  code_t [MAX_RANKS-1:0][NUM_PINS-1:0]     wr_code;
  vref_t [MAX_RANKS-1:0][NUM_LANES-1:0]    rd_vref;
  code_t [MAX_RANKS-1:0][NUM_LANES-1:0]    gate_code;
  rdlat_t [MAX_RANKS-1:0][NUM_LANES-1:0]   rd_lat;
  code_t [MAX_RANKS-1:0][NUM_LANES-1:0]    wck_code;
  code_t [MAX_RANKS-1:0][NUM_CHANNELS-1:0] ca_code;
} code_set_t;

function automatic code_set_t port_codes(virtual tb_dut_if vif);
  code_set_t set;
  set.rd_code = vif.rd_code;
  set.wr_code = vif.wr_code;
  set.rd_vref = vif.rd_vref;
  set.gate_code = vif.gate_code;
  set.rd_lat = vif.rd_lat;
  set.wck_code = vif.wck_code;
  set.ca_code = vif.ca_code;
  return set;
endfunction

// Table entries of the tracking flows
typedef struct {
  int train_start;
  int train_eye;
  int osc_start;
  int osc_read;
  int remeasure;
  int remeasure_eye;
} track_table_t;

// PHY-UPDATE WINDOWS WHILE THE BUS IS BORROWED
// Keeps its own copy of the live codes. Every code port must show it,
// except the read codes and read Vref during a re-measure, which may carry
// trial values. The copy moves only in the second cycle after the grant,
// by one fine step on read and write codes.
// Inputs are seen here one cycle after the outputs of the cycle they
// belong to, so the grant cycle is the one before i_phyupd_ack is seen
// high, and its o_trn_req is the one seen in the previous call.
class borrow_monitor extends track_monitor;
  bit armed;
  int remeasure_entry;
  code_set_t live;

  bit prev_ack;
  bit prev_req;
  bit prev_trn_req;
  bit prev_trn_gnt;
  longint request_cycle;
  longint borrow_cycle;
  longint bus_grant_cycle;
  bit request_first;  // o_phyupd_req was up before the bus was requested
  int unsigned remeasures_at_borrow;
  bit in_remeasure;
  bit release_due;  // the borrow had a window, ports checked after the release
  int hidden_windows;  // windows whose read steps a re-measure may hide
  longint grant_cycle = -100;
  bit window_moved;
  int window_steps;

  int unsigned windows;
  int unsigned windows_held;
  int unsigned windows_after_request;
  int unsigned windows_remeasure;
  int unsigned windows_stepped;
  int unsigned windows_empty;
  int unsigned steps_applied;
  int unsigned release_checks;
  int unsigned code_errors;

  // windows by the flow that held the bus
  int flow_entries[$];
  int unsigned flow_at_borrow[int];
  int unsigned windows_by_flow[int];
  int borrow_held_windows;

  function new(virtual tb_dut_if vif, build_t build, scoreboard sb, table_builder table_,
               ref_model ref_, drift_model drift);
    super.new(vif, build, sb, table_, ref_, drift);
  endfunction

  function code_set_t ports();
    return port_codes(vif);
  endfunction

  function void arm();
    live  = ports();
    armed = 1'b1;
  endfunction

  function void code_error(string message);
    code_errors++;
    if (code_errors <= 10) tb_log::error(message);
    else tb_log::errors++;
  endfunction

  // A read or write code that differs from the copy. It may move one step
  // in the window cycle and is then taken into the copy.
  function code_t check_step(longint cycle, string what, int r, int index, int seen, int expected);
    bit window_cycle = (cycle == grant_cycle + 2);
    if (seen == expected) return code_t'(expected);
    if (window_cycle && abs_int(seen - expected) == 1 && vif.phyupd_req) begin
      if (!window_moved) windows_stepped++;
      window_moved = 1'b1;
      window_steps++;
      steps_applied++;
      return code_t'(seen);
    end
    code_error($sformatf(
               "cycle %0d: %s rank %0d index %0d shows %0d, live code %0d (last PHY-update grant in cycle %0d, o_trn_req %0b i_trn_gnt %0b)",
               cycle, what, r, index, seen, expected, grant_cycle, vif.trn_req, vif.trn_gnt));
    return code_t'(seen);
  endfunction

  function void check_fixed(longint cycle, string what, int r, int index, int seen, int expected);
    if (seen == expected) return;
    code_error($sformatf(
               "cycle %0d: %s rank %0d index %0d shows %0d, live value %0d (o_trn_req %0b i_trn_gnt %0b)",
               cycle, what, r, index, seen, expected, vif.trn_req, vif.trn_gnt));
  endfunction

  function void check_ports(longint cycle, bit read_hidden);
    code_set_t seen = ports();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        live.wr_code[r][p] = check_step(cycle, "write code", r, p, seen.wr_code[r][p],
                                        live.wr_code[r][p]);
        if (!read_hidden)
          live.rd_code[r][p] = check_step(cycle, "read code", r, p, seen.rd_code[r][p],
                                          live.rd_code[r][p]);
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!read_hidden) check_fixed(cycle, "read Vref", r, l, seen.rd_vref[r][l], live.rd_vref[r][l]);
        check_fixed(cycle, "gate code", r, l, seen.gate_code[r][l], live.gate_code[r][l]);
        check_fixed(cycle, "read latency", r, l, seen.rd_lat[r][l], live.rd_lat[r][l]);
        check_fixed(cycle, "WCK code", r, l, seen.wck_code[r][l], live.wck_code[r][l]);
      end
      for (int c = 0; c < NUM_CHANNELS; c++)
        check_fixed(cycle, "CA code", r, c, seen.ca_code[r][c], live.ca_code[r][c]);
    end
  endfunction

  // After a re-measure the read codes show the live codes again. Each
  // window of the borrow may have stepped them once out of sight.
  function void check_hidden_reads(longint cycle);
    code_set_t seen = ports();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int moved = int'(seen.rd_code[r][p]) - int'(live.rd_code[r][p]);
        if (abs_int(moved) > hidden_windows)
          code_error($sformatf(
                     "cycle %0d: rank %0d pin %0d read code %0d after the re-measure, live code %0d and %0d window(s) in it",
                     cycle, r, p, seen.rd_code[r][p], live.rd_code[r][p], hidden_windows));
        if (moved != 0) steps_applied++;
        live.rd_code[r][p] = seen.rd_code[r][p];
      end
      for (int l = 0; l < NUM_LANES; l++)
        check_fixed(cycle, "read Vref after the re-measure", r, l, seen.rd_vref[r][l], live.rd_vref[r][l]);
    end
  endfunction

  function bit matches_live(code_set_t seen);
    return seen.rd_code == live.rd_code && seen.wr_code == live.wr_code
           && seen.rd_vref == live.rd_vref && seen.gate_code == live.gate_code
           && seen.rd_lat == live.rd_lat && seen.wck_code == live.wck_code
           && seen.ca_code == live.ca_code;
  endfunction

  function int unsigned flow_count(int entry);
    return plans_started.exists(entry) ? plans_started[entry] : 0;
  endfunction

  // Ports after a borrow, once no trial code can show
  function void finish_borrow(longint cycle);
    foreach (flow_entries[i]) begin
      int entry = flow_entries[i];
      if (flow_at_borrow.exists(entry) && flow_count(entry) != flow_at_borrow[entry]) begin
        if (!windows_by_flow.exists(entry)) windows_by_flow[entry] = 0;
        windows_by_flow[entry] += borrow_held_windows;
      end
    end
    borrow_held_windows = 0;
    if (in_remeasure) check_hidden_reads(cycle);
    in_remeasure = 1'b0;
    if (release_due) begin
      release_checks++;
      tb_log::check(matches_live(ports()), $sformatf(
                    "cycle %0d: code ports after the release differ from the codes the windows set",
                    cycle));
      release_due = 1'b0;
    end
  endfunction

  virtual function void step(longint cycle);
    super.step(cycle);

    if (armed && vif.rst_n) begin
      // phyupd request and bus borrow
      if (vif.phyupd_req && !prev_req) request_cycle = cycle;
      if (vif.trn_req && !prev_trn_req) begin
        finish_borrow(cycle);
        borrow_cycle = cycle;
        request_first = prev_req && !prev_ack;
        remeasures_at_borrow = flow_count(remeasure_entry);
        foreach (flow_entries[i]) flow_at_borrow[flow_entries[i]] = flow_count(flow_entries[i]);
        in_remeasure = 1'b0;
        hidden_windows = 0;
      end
      if (vif.trn_gnt && !prev_trn_gnt) bus_grant_cycle = cycle - 1;
      if (vif.trn_req && plans_started.exists(remeasure_entry)
          && plans_started[remeasure_entry] != remeasures_at_borrow)
        in_remeasure = 1'b1;

      // grant
      if (vif.phyupd_ack && !prev_ack && prev_req) begin
        windows++;
        grant_cycle = cycle - 1;
        window_moved = 1'b0;
        window_steps = 0;
        if (prev_trn_req && vif.trn_gnt) begin
          windows_held++;
          borrow_held_windows++;
          release_due = 1'b1;
          if (request_first) windows_after_request++;
          if (in_remeasure) begin
            windows_remeasure++;
            hidden_windows++;
          end
        end
        if (windows <= 4)
          tb_log::info($sformatf(
                       "PHY update requested in cycle %0d, bus requested in %0d and granted in %0d, PHY update granted in %0d (bus held %0b, re-measure %0b)",
                       request_cycle, borrow_cycle, bus_grant_cycle, grant_cycle,
                       prev_trn_req && vif.trn_gnt, in_remeasure));
      end

      check_ports(cycle, in_remeasure);

      if (cycle == grant_cycle + 3) begin
        tb_log::check(!vif.phyupd_req && prev_req, $sformatf(
                      "cycle %0d: o_phyupd_req %0b, expected to drop in the third cycle after the grant",
                      cycle, vif.phyupd_req));
        if (!window_moved) windows_empty++;
        if (windows <= 4)
          tb_log::info($sformatf("window of the grant in cycle %0d moved %0d code(s)", grant_cycle,
                                 window_steps));
      end

      // first cycle after the trial codes may still show
      if (!vif.trn_req && !vif.trn_gnt && cycles_since_held == 4) finish_borrow(cycle);
    end

    prev_ack = vif.phyupd_ack;
    prev_req = vif.phyupd_req;
    prev_trn_req = vif.trn_req;
    prev_trn_gnt = vif.trn_gnt;
  endfunction
endclass

class track_tests extends tb_train_tests;
  localparam logic [11:0] NUDGE_CFG_ADDRESS = 12'h04C;
  track_table_t flows;
  int osc_threshold = 8;
  int retrain_threshold = 64;
  int osc_interval = 8192;
  int osc_run = 512;
  int guard = 4;
  int el_threshold = 16;
  int el_hysteresis = 4;
  int upd_age = 2048;
  longint ramp_start;

  function new(tb_env env);
    super.new(env);
  endfunction

  // SETUP
  task setup_tracking_env();
    env.attach_drift();
    setup_block();
  endtask

  // Read-eye training of every rank and lane with a SAVE before its END,
  // the oscillator start and read sub-sequences and the re-measure.
  task build_tracking_table(bit new_pattern = 1'b1);
    logic [15:0] pattern = new_pattern ? 16'($urandom) : env.rdc_pattern;
    logic [8:0] invert = new_pattern ? 9'($urandom) : env.rdc_invert;
    int exit_index;
    env.program_rdc(pattern, invert);
    env.table_.clear();

    flows.train_start =
        env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_RDC_PAT_LO, pattern[7:0]), 4);
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_RDC_PAT_HI, pattern[15:8]), 4));
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_RDC_INV_LO, invert[7:0]), 4));
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_RDC_INV_HI, invert[8]), 4));
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_TRAINING, 1), 4));
    void'(env.table_.wait_entry(16));
    flows.train_eye = env.table_.read_eye(all_ranks, all_lanes, 0, 3, 0);
    void'(env.table_.add(env.table_.base(STEP_SAVE, 0, 0)));
    void'(env.table_.end_entry());
    exit_index = env.table_.exit_flow(all_ranks, all_lanes);
    env.table_.entries[flows.train_eye].exit_idx = tbl_idx_t'(exit_index);

    // oscillator start, run time of 16 units of 16 cycles
    flows.osc_start = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_OSC_RUN, 16), 2);
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mpc_osc(), 2));
    void'(env.table_.end_entry());

    // oscillator read, DQI from the even lane and DQO from the odd lane
    flows.osc_read = env.table_.next_index;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      void'(env.table_.mode_read(
          all_ranks, 1 << (2 * channel), LP5X_MR_OSC_DQI_LO, 2, MRR_TO_OSC_LO
      ));
      void'(env.table_.mode_read(
          all_ranks, 1 << (2 * channel), LP5X_MR_OSC_DQI_HI, 2, MRR_TO_OSC_HI
      ));
      void'(env.table_.mode_read(
          all_ranks, 2 << (2 * channel), LP5X_MR_OSC_DQO_LO, 2, MRR_TO_OSC_LO
      ));
      void'(env.table_.mode_read(
          all_ranks, 2 << (2 * channel), LP5X_MR_OSC_DQO_HI, 2, MRR_TO_OSC_HI
      ));
    end
    void'(env.table_.end_entry());

    // re-measure with RDC reads at the live Vref
    flows.remeasure = env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_TRAINING, 1), 4);
    void'(env.table_.wait_entry(16));
    flows.remeasure_eye = env.table_.read_eye(all_ranks, all_lanes, 0, 3, 0);
    void'(env.table_.command(all_ranks, all_lanes, lp5x_mrw(LP5X_MR_TRAINING, 0), 4));
    void'(env.table_.wait_entry(8));
    void'(env.table_.end_entry());

    env.table_.load(env.apb);
    eye_index  = flows.train_eye;
    flow_start = flows.train_start;
    env.ref_.remeasure_flow = flows.remeasure;
    env.ref_.remeasure_lanes = all_lanes;

    env.monitor.autonomous.delete();
    env.monitor.autonomous.push_back(flows.osc_start);
    env.monitor.autonomous.push_back(flows.osc_read);
    env.monitor.autonomous.push_back(flows.remeasure);
    env.monitor.autonomous.push_back(flows.train_start);
    env.monitor.full_sequence[flows.train_start] = 1'b1;
  endtask

  // Tracking registers. The enables are written last. The reference follows
  // the oscillators and the nudge with the settings from here on, and PHY
  // updates are granted clear of a bus borrow, whose trial codes would hide
  // the steps of a window from it.
  task program_tracking(bit inband, bit oscillator, bit retrain);
    write_tracking(inband, oscillator, retrain);
    follow_tracking(inband);
  endtask

  task write_tracking(bit inband, bit oscillator, bit retrain);
    env.apb.write_ok(REG_SUBSEQ, {
                     1'b0,
                     7'(flows.train_start),
                     1'b0,
                     7'(flows.remeasure),
                     1'b0,
                     7'(flows.osc_read),
                     1'b0,
                     7'(flows.osc_start)
                     });
    env.apb.write_ok(REG_OSC_CFG, {16'(osc_run), 16'(osc_interval)});
    env.apb.write_ok(REG_OSC_THR, {4'b0, 12'(retrain_threshold), 8'b0, 8'(osc_threshold)});
    env.apb.write_ok(REG_UPD_CFG, {16'(upd_age), 14'b0, 2'd0});
    env.ref_.inband.prepare();
    env.ref_.osc_enable_begin(oscillator);
    env.apb.write_ok(
        REG_TRACK_CFG, {
        8'(el_hysteresis), 8'(el_threshold), 2'b0, 6'(guard), 5'b0, retrain, oscillator, inband});
    env.ref_.osc_enable_reached();
  endtask

  // From the cycle in which the block uses the settings
  function void follow_tracking(bit inband);
    env.ref_.nudge_guard = guard;
    env.ref_.follow_oscillators(inband, osc_threshold);
    env.ref_.inband.follow(inband, el_threshold, el_hysteresis);
    env.ctrl.phyupd_outside_borrow = !env.ctrl.phyupd_in_borrow;
  endfunction

  // Periodic re-measure interval and nudge distance
  task program_nudge(int interval, int distance);
    logic [31:0] value = {4'b0, 4'(distance), 24'(interval)};
    bit error;
    env.apb.write(NUDGE_CFG_ADDRESS, value, error);
    tb_log::check(!error, $sformatf("NUDGE_CFG write of 0x%08h got PSLVERR", value));
    env.apb.read_expect(NUDGE_CFG_ADDRESS, value, "NUDGE_CFG");
    env.ref_.nudge_distance = distance;
  endtask

  // Trains every rank and lane against the reference and makes the result
  // the live set that the monitor checks
  task train_read_eye(output eye_result_t expected);
    bit done;
    bit failed;
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flows.train_start);
    env.start_sequence(flows.train_start);
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
      env.adopt_codes(expected, all_lanes);
    end
    foreach (env.monitor.pin_on[r, p]) env.monitor.pin_on[r][p] = expected.committed[r];
    // the tracking tests need trained codes, so a failing setup fails the test
    tb_log::check(expected.passed, $sformatf(
                  "the reference fails the read-eye training (cause %0d), tracking not reachable",
                  expected.cause));
  endtask

  function code_set_t snapshot();
    return port_codes(env.vif);
  endfunction

  // Bit-exact compare of every code port, first difference reported
  function bit compare_codes(code_set_t expected, string when);
    code_set_t seen = snapshot();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (seen.rd_code[r][p] !== expected.rd_code[r][p] || seen.wr_code[r][p] !== expected.wr_code[r][p]) begin
          tb_log::error($sformatf(
                        "%s: rank %0d pin %0d read/write code %0d/%0d, expected %0d/%0d",
                        when,
                        r,
                        p,
                        seen.rd_code[r][p],
                        seen.wr_code[r][p],
                        expected.rd_code[r][p],
                        expected.wr_code[r][p]
                        ));
          return 1'b0;
        end
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (seen.rd_vref[r][l] !== expected.rd_vref[r][l] || seen.gate_code[r][l] !== expected.gate_code[r][l]
            || seen.rd_lat[r][l] !== expected.rd_lat[r][l] || seen.wck_code[r][l] !== expected.wck_code[r][l]) begin
          tb_log::error($sformatf(
                        "%s: rank %0d lane %0d Vref/gate/latency/WCK %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                        when,
                        r,
                        l,
                        seen.rd_vref[r][l],
                        seen.gate_code[r][l],
                        seen.rd_lat[r][l],
                        seen.wck_code[r][l],
                        expected.rd_vref[r][l],
                        expected.gate_code[r][l],
                        expected.rd_lat[r][l],
                        expected.wck_code[r][l]
                        ));
          return 1'b0;
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (seen.ca_code[r][c] !== expected.ca_code[r][c]) begin
          tb_log::error($sformatf(
                        "%s: rank %0d channel %0d CA code %0d, expected %0d",
                        when,
                        r,
                        c,
                        seen.ca_code[r][c],
                        expected.ca_code[r][c]
                        ));
          return 1'b0;
        end
      end
    end
    tb_log::checks++;
    return 1'b1;
  endfunction

  // Waits for an oscillator round to read its counts, so the baselines exist
  task wait_osc_rounds(int rounds, longint timeout = 200_000);
    longint limit = env.cycle + timeout;
    int unsigned target = env.monitor.plans_started[flows.osc_read] + rounds;
    while (env.cycle < limit && env.monitor.plans_started[flows.osc_read] < target)
      env.wait_cycles(16);
    tb_log::check(env.monitor.plans_started[flows.osc_read] >= target, $sformatf(
                  "%0d oscillator read round(s) did not run within %0d cycles", rounds, timeout));
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
  endtask

  // Runs cycles with the APB clock stopped, which is how tracking runs in
  // the field, and which saves simulation time
  task run_stopped(longint cycles);
    env.apb.stop_clock();
    env.wait_cycles(int'(cycles));
    env.apb.start_clock();
  endtask

  function void report_handshakes(string what);
    tb_log::info($sformatf(
                 "%s: PHY-update requests %0d, controller updates %0d, oscillator rounds %0d, re-measures %0d, retrains %0d",
                 what,
                 env.sb.phyupd_requests,
                 env.sb.ctrlupd_acks,
                 env.monitor.plans_started[flows.osc_read],
                 env.monitor.plans_started[flows.remeasure],
                 env.monitor.plans_started[flows.train_start]
                 ));
  endfunction

  function void report_centers(string what);
    report_handshakes(what);
    $display("TRACK MAX ERROR %0.2f FINE STEPS (%s, rank %0d pin %0d, %0d checks)",
             real'(env.monitor.max_error) / DRIFT_FRAC, what, env.monitor.max_error_rank,
             env.monitor.max_error_pin, env.monitor.center_checks);
  endfunction

  function void report_enables();
    for (int b = 0; b < 4; b++) begin
      real low = env.monitor.enable_low_percent(b);
      $display("CLOCK ENABLE LOW %0d %0.2f", b, low);
      tb_log::check(low >= 97.0, $sformatf(
                    "clock enable %0d low in %0.2f%% of %0d cycles, target at least 97%%",
                    b,
                    low,
                    env.monitor.enable_cycles
                    ));
    end
  endfunction

  // The tracking settings are written while the training runs, so the block
  // takes them up when the training ends (see Configuration shadowing), and
  // the ramp and the center checks start in the release cycle of the training
  task track_from_release(int period, int sign);
    longint released;
    longint limit;
    ramp_start = -1;
    while (!(env.vif.trn_req && env.vif.trn_gnt)) env.wait_cycles(1);
    write_tracking(build.inband_tracking, 1'b1, 1'b0);
    program_nudge(250_000, 1);
    tb_log::check(env.vif.trn_req && env.vif.trn_gnt,
                  "the training ended before the tracking settings were written");
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    ramp_start = env.cycle;
    env.drift.start_ramp(period, sign);
    env.ref_.inband.prepare();
    follow_tracking(build.inband_tracking);
    env.monitor.reset_statistics();
    env.monitor.check_centers = 1'b1;

    // The training's commit makes the first round due at once. With the
    // enable written during the run, its start sub-sequence is taken in
    // cycle r + 3 of the release cycle r and raises o_trn_req two cycles
    // later (see Due round). The grant is seen here one cycle after the
    // cycle it belongs to.
    released = env.sb.trn_gnt_fall_cycle - 1;
    if (released < env.sb.trn_req_fall_cycle) released = env.sb.trn_req_fall_cycle;
    limit = env.cycle + 200;
    while (env.cycle < limit && !env.monitor.plan_first_cycle.exists(flows.osc_start))
      env.wait_cycles(1);
    tb_log::check(env.monitor.plan_first_cycle.exists(flows.osc_start)
                  && env.sb.trn_req_rise_cycle == released + 5
                  && env.monitor.plan_first_cycle[flows.osc_start] > env.sb.trn_req_rise_cycle,
                  $sformatf(
                  "first oscillator round after training: o_trn_req rose in cycle %0d, expected %0d (release cycle %0d), oscillator start frames %0s",
                  env.sb.trn_req_rise_cycle,
                  released + 5,
                  released,
                  env.monitor.plan_first_cycle.exists(flows.osc_start) ? "seen" : "not seen"
                  ));
  endtask

  // TRACKING TARGET
  // A ramp of one fine step per 20,000 cycles and edge jitter of 3 fine
  // steps over 5,000,000 cycles of random reads. The minimal build tracks
  // with the DQO oscillators, the default build in-band. Tracking and the
  // ramp start together at the end of training, so the drift that the first
  // baselines take in counts against the target.
  task test_track_drift();
    eye_result_t expected;
    longint cycles = 5_000_000;
    longint start;
    longint ran;
    int train_jitter = 3;
    void'($value$plusargs("TRACK_CYCLES=%d", cycles));
    void'($value$plusargs("GUARD=%d", guard));
    void'($value$plusargs("TRAIN_JITTER=%d", train_jitter));
    setup_tracking_env();
    default_eyes(train_jitter);
    env.drift.jitter = 3;
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    // recommended settings of the error budget
    el_threshold = 48;
    el_hysteresis = 8;
    if (!build.inband_tracking) osc_interval = 4096;
    fork
      track_from_release(20_000, 1);
    join_none
    train_read_eye(expected);
    if (!expected.passed) return;
    start = ramp_start;
    tb_log::check(start >= 0, "the drift ramp did not start at the end of training");
    env.phy.jitter = 3;
    env.watchdog_limit = start + cycles + 400_000;
    env.ctrl.traffic_percent = 50;

    env.monitor.measure_enables = 1'b1;
    tb_log::info($sformatf("traffic started %0d cycles after the end of training",
                           env.cycle - start));
    run_stopped(start + cycles - env.cycle);
    ran = env.cycle - start;
    env.monitor.measure_enables = 1'b0;
    env.monitor.check_centers   = 1'b0;

    // No window may open once the filter model has closed its steps, and
    // the one in progress is checked six cycles after its grant
    env.ctrl.phyupd_hold = 1'b1;
    while (env.vif.phyupd_ack) env.wait_cycles(1);
    env.wait_cycles(8);

    $display(
        "TRACK CYCLES %0d, guard band %0d, drift %0.2f fine steps, live beats %0d, PHY updates %0d, oscillator rounds %0d, re-measures %0d",
        ran, guard, real'(env.drift.temperature) / DRIFT_FRAC,
        env.sb.live_beats_checked, env.sb.phyupd_requests,
        env.monitor.plans_started[flows.osc_read], env.monitor.plans_started[flows.remeasure]);
    report_centers("drift ramp");
    $display("TRACK MAX ERROR AT CYCLE %0d OF THE RAMP, %0d CHECKS OVER 2 FINE STEPS, FIRST OSCILLATOR READ AT CYCLE %0d",
             env.monitor.max_error_cycle - start, env.monitor.center_errors,
             env.monitor.plan_first_cycle.exists(flows.osc_read) ?
                 env.monitor.plan_first_cycle[flows.osc_read] - start : -1);
    begin
      string starts = "";
      for (int period = 0; period < int'((cycles + 249_999) / 250_000); period++)
      starts = {
        starts,
        $sformatf(
            " %0d",
            env.monitor.excursion_starts.exists(period) ? env.monitor.excursion_starts[period] : 0
        )
      };
      $display("TRACK CODES GOING OVER 2 FINE STEPS BY 250,000 CYCLES OF THE RAMP:%s", starts);
    end
    report_enables();
    tb_log::check(env.monitor.center_errors == 0, $sformatf(
                  "%0d applied read codes more than 2 fine steps from the true center",
                  env.monitor.center_errors
                  ));
    tb_log::check(
        env.sb.live_beats_checked > 100_000 && env.sb.live_beats_bad == 0, $sformatf(
        "live reads: %0d checked, %0d wrong", env.sb.live_beats_checked, env.sb.live_beats_bad));
    tb_log::check(env.drift.temperature >= (cycles / 20_000 - 1) * DRIFT_FRAC,
                  "the drift ramp did not run");
    // the ramp alone owes every read code one step per 20,000 cycles
    if (build.inband_tracking) begin
      int unsigned checked = env.ref_.inband.steps_exact + env.ref_.inband.steps_chosen;
      tb_log::check(checked >= (cycles / 40_000) * build.num_ranks * NUM_PINS
                    && env.ref_.inband.codes_lost == 0,
                    $sformatf(
                    "in-band steps: %0d checked against the filters, %0d codes no longer followed",
                    checked,
                    env.ref_.inband.codes_lost
                    ));
      check_step_fates();
    end
  endtask

  // Every in-band step must end in one class. Nothing here clears a filter
  // or loses a code, and a code can have at most one step pending and one
  // on its way at the end.
  function void check_step_fates();
    inband_model inband = env.ref_.inband;
    int codes = build.num_ranks * NUM_PINS;
    inband.close_all();
    $display("STEP CLASSES exact %0d, band %0d, guard applied %0d, absorbed %0d, cancelled %0d, dropped %0d, guard dropped %0d, undecided %0d, cleared %0d, unfollowed %0d, outstanding %0d, of %0d",
             inband.fate_count[FATE_EXACT], inband.fate_count[FATE_BAND],
             inband.fate_count[FATE_GUARD_APPLIED], inband.fate_count[FATE_ABSORBED],
             inband.fate_count[FATE_CANCELLED], inband.fate_count[FATE_DROPPED],
             inband.fate_count[FATE_GUARD_DROPPED], inband.fate_count[FATE_UNDECIDED],
             inband.fate_count[FATE_DISCARDED], inband.fate_count[FATE_UNFOLLOWED],
             inband.fate_count[FATE_OUTSTANDING], inband.code_steps);
    tb_log::check(inband.fates_total() == inband.code_steps && inband.fates_inconsistent == 0,
                  $sformatf(
                  "in-band steps: %0d made, %0d in a class, %0d counts inconsistent",
                  inband.code_steps,
                  inband.fates_total(),
                  inband.fates_inconsistent
                  ));
    tb_log::check(inband.fate_count[FATE_DISCARDED] == 0 && inband.fate_count[FATE_UNFOLLOWED] == 0,
                  $sformatf(
                  "in-band steps: %0d cleared and %0d not followed without a switch, commit or loss",
                  inband.fate_count[FATE_DISCARDED],
                  inband.fate_count[FATE_UNFOLLOWED]
                  ));
    tb_log::check(inband.fate_count[FATE_OUTSTANDING] <= 2 * codes, $sformatf(
                  "in-band steps: %0d outstanding at the end for %0d codes",
                  inband.fate_count[FATE_OUTSTANDING],
                  codes
                  ));
  endfunction

  // UI BOUNDARY
  // Eyes centered just below code 64 drift up by 10 fine steps, so codes
  // pass from UI 0 fine 63 to UI 1 fine 0 in one window.
  task test_track_ui_cross();
    eye_result_t expected;
    int crossings = 0;
    code_t [MAX_RANKS-1:0][NUM_PINS-1:0] prior;
    setup_tracking_env();
    default_eyes(1);
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        env.phy.center[r][p] = 60 + rand_range(-2, 2);
        env.phy.half_width[r][p] = rand_range(20, 24);
      end
    end
    env.drift.jitter = 1;
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(build.inband_tracking, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 50;
    wait_osc_rounds(1);
    env.drift.start_ramp(5_000, 1);
    env.monitor.reset_statistics();
    env.monitor.check_centers = 1'b1;
    prior = env.vif.rd_code;
    for (int count = 0; count < 10 * 5_000 + 30_000; count++) begin
      env.wait_cycles(1);
      if (count == 10 * 5_000) env.drift.freeze();
      // trial codes of a re-measure are not live codes
      if (env.monitor.cycles_since_held <= 3) begin
        prior = env.vif.rd_code;
        continue;
      end
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int p = 0; p < NUM_PINS; p++) begin
          if (prior[r][p] == 10'd63 && env.vif.rd_code[r][p] == 10'd64) crossings++;
          else if (prior[r][p] != env.vif.rd_code[r][p])
            tb_log::check(
                int'(env.vif.rd_code[r][p]) == int'(prior[r][p]) + 1
                          || int'(env.vif.rd_code[r][p]) == int'(prior[r][p]) - 1,
                $sformatf(
                "rank %0d pin %0d code %0d followed by %0d",
                r,
                p,
                prior[r][p],
                env.vif.rd_code[r][p]
                ));
        end
      end
      prior = env.vif.rd_code;
    end
    env.monitor.check_centers = 1'b0;
    report_centers("UI boundary");
    $display("UI CROSSINGS %0d", crossings);
    tb_log::check(crossings >= build.num_ranks, $sformatf(
                  "only %0d codes went from 63 to 64 in one cycle", crossings));
    tb_log::check(env.sb.live_beats_bad == 0, "live read errors across the UI boundary");
  endtask

  // WRITE-SIDE DRIFT
  // The write delay alone drifts 10 fine steps. The DQI oscillators owe one
  // step per threshold of count, so every write code ends exactly 10 up.
  task test_track_write_dqi();
    step_outcome_t outcome;
    code_set_t trained;
    int steps = 10;
    env.attach_drift();
    setup_training(0);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    run_step(STEP_WR_EYE, all_ranks, all_lanes, outcome);
    if (!outcome.passed) begin
      tb_log::error("write-eye training failed, write tracking not reachable");
      return;
    end
    foreach (env.drift.rd_coef[r, p]) env.drift.rd_coef[r][p] = 0;
    build_tracking_table(1'b0);
    program_tracking(build.inband_tracking, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    trained = snapshot();

    // the drift stays inside every write window less the guard band
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        logic [31:0] window;
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(p)});
        env.apb.read_ok(REG_RES_WR_WIN, window);
        steps = min_int(steps, int'(window[14:8]) - guard);
      end
    end
    tb_log::check(steps >= 3, $sformatf("write windows leave only %0d steps of room", steps));
    $display("DQI STEPS %0d", steps);
    env.drift.start_ramp(5_000, 1);
    env.wait_cycles(steps * 5_000);
    env.drift.freeze();
    wait_osc_rounds(2);
    env.wait_cycles(steps * (upd_age + 200) + 2 * osc_interval);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        tb_log::check(int'(env.vif.wr_code[r][p]) == int'(trained.wr_code[r][p]) + steps, $sformatf(
                      "rank %0d pin %0d write code %0d, trained %0d, the write delay drifted %0d steps",
                      r,
                      p,
                      env.vif.wr_code[r][p],
                      trained.wr_code[r][p],
                      steps
                      ));
      end
    end
    $display("DQI TRACKING write code rank 0 pin 0 from %0d to %0d", trained.wr_code[0][0],
             env.vif.wr_code[0][0]);
    tb_log::check(!env.vif.intr[INTR_RETRAIN], "RETRAIN during write tracking inside the window");
  endtask

  // JITTER WITHOUT DRIFT
  // In-band tracking may pull a trained code that is off toward the center
  // in the first cycles, then the codes dither around it with no net
  // movement. Without
  // in-band tracking the oscillator counts stay inside their noise, so no
  // code moves at all.
  task test_track_jitter_hold();
    eye_result_t expected;
    code_set_t trained;
    code_set_t settled;
    int moved = 0;
    int net = 0;
    int pins = 0;
    setup_tracking_env();
    default_eyes(3);
    env.drift.jitter = 3;
    env.drift.osc_noise = osc_threshold / 2 - 1;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(build.inband_tracking, 1'b1, 1'b1);
    env.ctrl.traffic_percent = 60;
    wait_osc_rounds(1);
    trained = snapshot();
    env.monitor.reset_statistics();
    env.monitor.check_centers = 1'b1;
    run_stopped(100_000);
    settled = snapshot();
    run_stopped(300_000);
    env.monitor.check_centers = 1'b0;
    report_centers("jitter, no drift");
    // a bang-bang loop dithers one step either side of the center
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int change = int'(env.vif.rd_code[r][p]) - int'(settled.rd_code[r][p]);
        net += change;
        pins++;
        if (env.vif.rd_code[r][p] != trained.rd_code[r][p]) moved++;
        tb_log::check(abs_int(change
                      ) <= 2 &&
                          (build.inband_tracking || env.vif.rd_code[r][p] == trained.rd_code[r][p]),
                      $sformatf(
                      "rank %0d pin %0d read code trained %0d, settled %0d, now %0d without drift",
                      r,
                      p,
                      trained.rd_code[r][p],
                      settled.rd_code[r][p],
                      env.vif.rd_code[r][p]
                      ));
      end
    end
    $display("NET CODE CHANGE %0.3f STEPS PER PIN", real'(net) / real'(pins));
    tb_log::check(abs_int(net) * 4 <= pins, $sformatf(
                  "codes drifted %0d steps over %0d pins without drift", net, pins));
    $display("CODES MOVED %0d", moved);
    tb_log::check(env.vif.wr_code == trained.wr_code, "write codes moved without drift");
    tb_log::check(!env.vif.intr[INTR_RETRAIN], "RETRAIN without drift");
    tb_log::check(env.monitor.plans_started[flows.train_start] == 0, "retrain without drift");
    tb_log::check(env.monitor.center_errors == 0 && env.sb.live_beats_bad == 0,
                  "codes left the center or live reads failed without drift");
  endtask

  // RE-MEASURE AT THE GUARD BAND
  // Eyes of 34 to 38 fine steps, a guard band of 8 and a drift of 30 fine
  // steps make read steps leave the measured window less the guard band
  // after about 9 steps, within the 11 steps (guard band + 3) that a
  // re-measure scans around each stored edge. The re-measure replaces the
  // windows, and tracking goes on from them.
  task test_track_remeasure();
    eye_result_t expected;
    logic [31:0] window;
    logic [31:0] code_word;
    logic [31:0] value;
    int left_seen[MAX_RANKS][NUM_PINS];  // true edges when the last re-measure began
    int right_seen[MAX_RANKS][NUM_PINS];
    int unsigned started = 0;
    guard = 8;
    setup_tracking_env();
    default_eyes(1);
    foreach (env.phy.half_width[r, p]) env.phy.half_width[r][p] = rand_range(17, 19);
    foreach (env.phy.vref_slope[r, l]) env.phy.vref_slope[r][l] = 1;
    env.drift.jitter = 1;
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(build.inband_tracking, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 50;
    wait_osc_rounds(1);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.drift.start_ramp(4_000, 1);
    env.monitor.reset_statistics();
    env.monitor.check_centers = 1'b1;
    for (int count = 0; count < 30 * 4_000 + 40_000; count++) begin
      if (count == 30 * 4_000) env.drift.freeze();
      if (env.monitor.plans_started[flows.remeasure] != started) begin
        started = env.monitor.plans_started[flows.remeasure];
        for (int r = 0; r < build.num_ranks; r++) begin
          for (int p = 0; p < NUM_PINS; p++) begin
            int vref = env.vif.rd_vref[r][p/PINS_PER_LANE];
            left_seen[r][p]  = lane_left_edge(r, p, vref);
            right_seen[r][p] = lane_right_edge(r, p, vref);
          end
        end
      end
      env.wait_cycles(1);
    end
    env.monitor.check_centers = 1'b0;
    report_centers("guard band");
    $display("RE-MEASURES %0d", started);
    tb_log::check(started > 0, "no re-measure ran after a read step reached the guard band");
    tb_log::check(env.monitor.center_errors == 0 && env.sb.live_beats_bad == 0,
                  "codes left the center or live reads failed around a re-measure");
    env.apb.read_ok(REG_INTR_STATE, value);
    if (value[INTR_SEQ_ERROR]) begin
      env.apb.read_ok(REG_ERR_INFO, value);
      tb_log::error($sformatf("a re-measure ended with a step error, ERR_INFO 0x%08h", value));
    end
    if (started == 0) return;

    // stored windows against the eye the last re-measure saw
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(200);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int p = lane * PINS_PER_LANE + rand_range(0, PINS_PER_LANE - 1);
        int code;
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(p)});
        env.apb.read_ok(REG_RES_CODE, code_word);
        env.apb.read_ok(REG_RES_RD_WIN, window);
        code = code_word[9:0];
        tb_log::check(abs_int(code - int'(window[6:0]) - left_seen[r][p]) <= 3 && abs_int(
                      code + int'(window[14:8]) - right_seen[r][p]) <= 3, $sformatf(
                      "rank %0d pin %0d stored edges %0d and %0d, the re-measured eye had %0d and %0d",
                      r,
                      p,
                      code - int'(window[6:0]),
                      code + int'(window[14:8]),
                      left_seen[r][p],
                      right_seen[r][p]
                      ));
      end
    end
  endtask

  // Edges of a pin's eye, or of its lane's common window without per-bit deskew
  function int lane_left_edge(int r, int p, int vref);
    int lane = p / PINS_PER_LANE;
    int boundary = env.phy.left_edge(r, p, vref);
    if (build.per_bit_deskew) return boundary;
    for (int q = lane * PINS_PER_LANE; q < (lane + 1) * PINS_PER_LANE; q++)
    boundary = max_int(boundary, env.phy.left_edge(r, q, vref));
    return boundary;
  endfunction

  function int lane_right_edge(int r, int p, int vref);
    int lane = p / PINS_PER_LANE;
    int boundary = env.phy.right_edge(r, p, vref);
    if (build.per_bit_deskew) return boundary;
    for (int q = lane * PINS_PER_LANE; q < (lane + 1) * PINS_PER_LANE; q++)
    boundary = min_int(boundary, env.phy.right_edge(r, q, vref));
    return boundary;
  endfunction

  // RETRAIN EVENT
  // A sudden delay change of 12 fine steps moves the counts by 96, past the
  // retrain threshold of 64. RETRAIN is set and the retrain sequence trains
  // the drifted eyes. In-band tracking is off so the DQO oscillators count.
  task test_track_retrain();
    eye_result_t expected;
    bit done;
    bit failed;
    longint limit;
    logic [31:0] value;
    setup_tracking_env();
    default_eyes(0);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(1'b0, 1'b1, 1'b1);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    change_read_delay(12);
    limit = env.cycle + 3 * osc_interval;
    while (env.cycle < limit && !env.vif.intr[INTR_RETRAIN]) env.wait_cycles(1);
    tb_log::check(env.vif.intr[INTR_RETRAIN], "no RETRAIN after the counts passed the threshold");
    limit = env.cycle + 5000;
    while (env.cycle < limit && !env.vif.trn_req) env.wait_cycles(1);
    tb_log::check(env.vif.trn_req, "the retrain did not borrow the bus");
    env.ctrl.traffic_percent = 0;
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    env.wait_sequence_end(done, failed);
    tb_log::check(env.monitor.plans_started[flows.train_start] > 0,
                  "the retrain did not start at the retrain entry");
    check_retrain_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
      env.adopt_codes(expected, all_lanes);
    end
  endtask

  // STEP CHANGE OF THE READ DELAY
  // Every read eye moves at once, while a live code follows by at most one
  // fine step per update window (Specification, Live codes and updates). A
  // code that the change leaves outside its pin's eye reads wrong data until
  // tracking or a retrain catches up, which no rule can prevent, so live
  // traffic then stops. Without per-bit deskew a lane's margin can be as
  // small as the profile's minimum. The PHY model samples a read when it is
  // issued, so no read in flight sees the new eyes.
  function void change_read_delay(int steps);
    int outside = 0;
    foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] = steps * DRIFT_FRAC;
    env.drift.recompute();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (!env.phy.nominal_pass(r, p, env.vif.rd_code[r][p], env.vif.rd_vref[r][p/PINS_PER_LANE]))
          outside++;
      end
    end
    if (outside == 0) return;
    env.ctrl.traffic_percent = 0;
    tb_log::info($sformatf(
                 "a delay change of %0d fine steps left %0d read codes outside their eyes, live traffic stopped",
                 steps,
                 outside
                 ));
  endfunction

  // Outcome of a retrain. Tracking may start a round as soon as it ends, so
  // STATUS.busy is not looked at.
  task check_retrain_outcome(eye_result_t expected, bit done, bit failed);
    logic [31:0] value;
    tb_log::check(done == expected.passed && failed == !expected.passed, $sformatf(
                  "retrain ended with done %0b error %0b, reference passed %0b cause %0d",
                  done,
                  failed,
                  expected.passed,
                  expected.cause
                  ));
    env.apb.read_ok(REG_ERR_INFO, value);
    if (expected.passed)
      tb_log::check(value[3:0] == CAUSE_NONE, $sformatf("ERR_INFO 0x%08h after a retrain", value));
  endtask

  // OWED STEP ACROSS A SWITCH
  // Set points 0 and 1 are trained on the same eyes. A delay change of one
  // fine step makes the DQO oscillators owe a step up on set point 0. The
  // PHY update is held off, a switch to set point 1 discards the pending
  // steps, and after the switch back the step must still be made.
  task test_track_owed_switch();
    eye_result_t expected;
    code_set_t set_zero;
    code_set_t set_one;
    longint limit;
    setup_tracking_env();
    default_eyes(0);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    env.eyes.save(0, env.ctrl.trained);
    set_zero = snapshot();
    switch_to(1);
    train_read_eye(expected);
    env.eyes.save(1, env.ctrl.trained);
    set_one = snapshot();
    switch_to(0);
    compare_codes(set_zero, "after the switch back to set point 0");

    program_tracking(1'b0, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
    env.ctrl.phyupd_delay_min = 1_000_000;
    env.ctrl.phyupd_delay_max = 1_000_000;
    foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] = DRIFT_FRAC;
    env.drift.recompute();
    limit = env.cycle + 3 * osc_interval;
    while (env.cycle < limit && !env.vif.phyupd_req) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_req, "the owed step raised no PHY-update request");
    switch_to(1);
    compare_codes(set_one, "after the switch with a step pending");
    release_phyupd();
    env.wait_cycles(100);
    switch_to(0);
    compare_codes(set_zero, "set point 0 after a switch discarded its pending step");
    wait_osc_rounds(2);
    env.wait_cycles(upd_age + 500);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        tb_log::check(int'(env.vif.rd_code[r][p]) == int'(set_zero.rd_code[r][p]) + 1, $sformatf(
                      "rank %0d pin %0d read code %0d after the switch back, owed step from %0d lost",
                      r,
                      p,
                      env.vif.rd_code[r][p],
                      set_zero.rd_code[r][p]
                      ));
      end
    end
  endtask

  // The controller grants PHY updates again after a test held them off
  function void release_phyupd();
    env.ctrl.phyupd_delay_min = 2;
    env.ctrl.phyupd_delay_max = 40;
    env.ctrl.phyupd_wait = -1;
  endfunction

  // A switch through a forced controller update, waiting for its end
  task switch_to(int fsp);
    longint limit = env.cycle + 5000;
    int traffic = env.ctrl.traffic_percent;
    while (env.vif.ctrlupd_req && env.cycle < limit) env.wait_cycles(1);
    // The controller model offers an update only with no live read
    // outstanding, which steady traffic may never leave, so it pauses here.
    env.ctrl.traffic_percent = 0;
    env.ctrl.force_fsp = fsp;
    env.ctrl.force_ctrlupd = 1'b1;
    while (env.cycle < limit && !(env.ctrl.live_fsp == fsp && !env.vif.ctrlupd_req))
      env.wait_cycles(1);
    env.ctrl.traffic_percent = traffic;
    tb_log::check(env.ctrl.live_fsp == fsp && !env.vif.ctrlupd_req, $sformatf(
                  "switch to set point %0d not completed", fsp));
    env.wait_cycles(4);
  endtask

  // CONTROLLER UPDATE WHILE A PHY UPDATE WAITS
  // The controller does not acknowledge the PHY update while its own
  // request is up, so the block must acknowledge the controller update,
  // apply the pending steps in it and keep its own request up.
  task test_track_collision();
    eye_result_t expected;
    code_set_t prior;
    bit changed = 1'b0;
    longint limit;
    setup_tracking_env();
    default_eyes(1);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(1'b0, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 40;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    wait_osc_rounds(1);
    env.ctrl.phyupd_delay_min = 1_000_000;
    env.ctrl.phyupd_delay_max = 1_000_000;
    foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] = 2 * DRIFT_FRAC;
    env.drift.recompute();
    limit = env.cycle + 3 * osc_interval + upd_age;
    while (env.cycle < limit && !env.vif.phyupd_req) env.wait_cycles(1);
    if (!env.vif.phyupd_req) begin
      tb_log::error("no PHY-update request from tracking, collision not reachable");
      return;
    end
    env.wait_cycles(rand_range(1, 50));
    prior = snapshot();
    env.ctrl.force_fsp = env.ctrl.live_fsp;
    env.ctrl.force_ctrlupd = 1'b1;
    limit = env.cycle + 2000;
    while (env.cycle < limit && !env.vif.ctrlupd_ack) env.wait_cycles(1);
    tb_log::check(env.vif.ctrlupd_ack,
                  "controller update not acknowledged while o_phyupd_req waits");
    for (int count = 0; count < 4; count++) begin
      if (env.vif.rd_code != prior.rd_code) begin
        changed = 1'b1;
        tb_log::check(env.vif.ctrlupd_ack, "pending steps applied after o_ctrlupd_ack dropped");
      end
      tb_log::check(env.vif.phyupd_req, "o_phyupd_req dropped during the controller update");
      prior = snapshot();
      env.wait_cycles(1);
    end
    tb_log::check(changed, "the controller update applied no pending step");
    release_phyupd();
    limit = env.cycle + 2000;
    while (env.cycle < limit && (env.vif.phyupd_req || env.vif.phyupd_ack)) env.wait_cycles(1);
    tb_log::check(!env.vif.phyupd_req, "o_phyupd_req never completed after the collision");
    env.wait_cycles(2 * osc_interval);
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed around the collision");
  endtask

  // PHY-UPDATE GRANT WHILE A SUB-SEQUENCE HOLDS THE BUS
  // The controller holds i_phyupd_ack back until the block has borrowed the
  // bus for an oscillator round or a re-measure, so every window opens
  // under a later sub-sequence. The window must apply the pending steps,
  // and the ports must keep the stepped codes after the release.
  task test_phyupd_during_borrow();
    eye_result_t expected;
    borrow_monitor watch;
    code_set_t start_codes;
    longint cycles = 160_000;
    longint limit;
    int ramp = 12_000;
    int net = 0;
    int pins = 0;
    int drift;
    void'($value$plusargs("BORROW_CYCLES=%d", cycles));
    env.attach_drift();
    watch = new(env.vif, build, env.sb, env.table_, env.ref_, env.drift);
    watch.ctrl = env.ctrl;
    env.monitor = watch;
    setup_block();
    default_eyes(1);
    env.drift.jitter = 1;
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(build.inband_tracking, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 50;
    wait_osc_rounds(1);

    // Arm with no update or borrow in progress. Every window now opens
    // while the bus is held, where trial codes can hide its steps, so the
    // reference stops following the oscillators at the first one.
    env.ctrl.phyupd_in_borrow = 1'b1;
    env.ctrl.phyupd_outside_borrow = 1'b0;
    env.ctrl.phyupd_delay_min = 0;
    env.ctrl.phyupd_delay_max = 24;
    limit = env.cycle + 20_000;
    while (env.cycle < limit && (env.vif.phyupd_req || env.vif.phyupd_ack || env.vif.trn_req
                                 || env.vif.trn_gnt || env.monitor.cycles_since_held <= 4))
      env.wait_cycles(1);
    watch.remeasure_entry = flows.remeasure;
    watch.flow_entries = '{flows.osc_start, flows.osc_read, flows.remeasure};
    watch.arm();
    start_codes = snapshot();
    env.drift.start_ramp(ramp, 1);
    run_stopped(cycles);
    drift = env.drift.temperature;
    env.drift.freeze();
    while (env.vif.trn_req || env.vif.trn_gnt || env.vif.phyupd_req || env.vif.phyupd_ack
           || env.monitor.cycles_since_held <= 4)
      env.wait_cycles(1);
    watch.armed = 1'b0;
    env.ctrl.phyupd_in_borrow = 1'b0;
    release_phyupd();

    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        net += int'(env.vif.rd_code[r][p]) - int'(start_codes.rd_code[r][p]);
        pins++;
      end
    end
    report_handshakes("PHY update during a borrow");
    $display(
        "BORROW WINDOWS %0d, held %0d, after the request %0d, in a re-measure %0d, stepped %0d, empty %0d, steps %0d, release checks %0d",
        watch.windows, watch.windows_held, watch.windows_after_request, watch.windows_remeasure,
        watch.windows_stepped, watch.windows_empty, watch.steps_applied, watch.release_checks);
    $display("BORROW WINDOWS BY FLOW: oscillator start %0d, oscillator read %0d, re-measure %0d",
             watch.windows_by_flow.exists(flows.osc_start) ? watch.windows_by_flow[flows.osc_start] : 0,
             watch.windows_by_flow.exists(flows.osc_read) ? watch.windows_by_flow[flows.osc_read] : 0,
             watch.windows_by_flow.exists(flows.remeasure) ? watch.windows_by_flow[flows.remeasure] : 0);
    $display("BORROW DRIFT %0.2f FINE STEPS, MEAN READ CODE CHANGE %0.2f, LIVE BEATS %0d",
             real'(drift) / DRIFT_FRAC, real'(net) / real'(pins),
             env.sb.live_beats_checked);

    tb_log::check(watch.windows_after_request > 0,
                  "no PHY-update window opened under a sub-sequence started after the request");
    tb_log::check(watch.windows == watch.windows_held, $sformatf(
                  "%0d of %0d PHY updates were granted without a borrowed bus",
                  watch.windows - watch.windows_held, watch.windows));
    tb_log::check(watch.windows_stepped > 0, "no window under a borrowed bus moved a code");
    // a request is raised only for pending steps, and nothing here clears them
    tb_log::check(watch.windows_empty == 0 || env.monitor.plans_started[flows.remeasure] > 0,
                  $sformatf("%0d window(s) moved no code and no step was dropped",
                            watch.windows_empty));
    tb_log::check(watch.release_checks > 0, "no release after a window was checked");
    tb_log::check(watch.code_errors == 0, $sformatf(
                  "%0d code port value(s) away from the live codes", watch.code_errors));
    tb_log::check(drift >= (cycles / ramp - 1) * DRIFT_FRAC, "the drift ramp did not run");
    tb_log::check(net * DRIFT_FRAC * 2 >= drift * pins, $sformatf(
                  "read codes moved %0.2f steps on average, the eyes drifted %0.2f",
                  real'(net) / real'(pins), real'(drift) / DRIFT_FRAC));
    tb_log::check(
        env.sb.live_beats_checked > 10_000 && env.sb.live_beats_bad == 0, $sformatf(
        "live reads: %0d checked, %0d wrong", env.sb.live_beats_checked, env.sb.live_beats_bad));
  endtask

  static task run(tb_env env, string name);
    track_tests tests = new(env);
    case (name)
      "track_drift": tests.test_track_drift();
      "track_ui_cross": tests.test_track_ui_cross();
      "track_jitter_hold": tests.test_track_jitter_hold();
      "track_remeasure": tests.test_track_remeasure();
      "track_retrain": tests.test_track_retrain();
      "track_owed_switch": tests.test_track_owed_switch();
      "track_write_dqi": tests.test_track_write_dqi();
      "phyupd_ctrlupd_collision": tests.test_track_collision();
      "phyupd_during_borrow": tests.test_phyupd_during_borrow();
      default: tb_log::error($sformatf("unknown tracking test %s", name));
    endcase
  endtask
endclass
