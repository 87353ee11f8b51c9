// IN-BAND FILTER, RE-MEASURE STOP AND OSCILLATOR DISABLE TESTS

// A read step that the filter model asks for
typedef struct {
  longint cycle;
  int direction;
} filter_request_t;

class tracking_rule_tests extends track_tests;
  // FILTER MODEL
  bit watching;
  longint watch_cycle;
  int filter_sum[MAX_RANKS][NUM_PINS];
  int filter_last[MAX_RANKS][NUM_PINS];  // +1 up, -1 down, 0 no step yet
  filter_request_t requests[MAX_RANKS][NUM_PINS][$];
  code_t [MAX_RANKS-1:0][NUM_PINS-1:0] codes_seen;
  int step_latency_max;
  int unsigned beats_counted;
  int unsigned requests_made;
  int unsigned reversals;
  int unsigned steps_matched;
  int unsigned step_errors;
  int unsigned held_cycles;
  int upd_type;
  int unsigned request_cycles;

  // OSCILLATOR DISABLE
  code_set_t base_codes;
  logic [31:0] base_window[MAX_RANKS][NUM_PINS];
  int net_steps;  // read-code steps the test expects since training

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"inband_filter", "remeasure_stop", "osc_disable"};
  endfunction

  static task run(tb_env env, string name);
    tracking_rule_tests tests = new(env);
    case (name)
      "inband_filter": tests.test_inband_filter();
      "remeasure_stop": tests.test_remeasure_stop();
      "osc_disable": tests.test_osc_disable();
      default: tb_log::error($sformatf("unknown tracking rule test %s", name));
    endcase
  endtask

  function void step_error(string message);
    step_errors++;
    if (step_errors <= 10) tb_log::error(message);
  endfunction

  // One counted beat of one pin, by the rules of In-band tracking
  function void filter_beat(int r, int p, int count);
    int up_limit = (filter_last[r][p] < 0) ? el_threshold + el_hysteresis : el_threshold;
    int down_limit = (filter_last[r][p] > 0) ? el_threshold + el_hysteresis : el_threshold;
    filter_request_t request;
    filter_sum[r][p] = max_int(-511, min_int(511, filter_sum[r][p] + count));
    request.cycle = watch_cycle;
    request.direction = 0;
    if (filter_sum[r][p] >= up_limit) request.direction = 1;
    else if (filter_sum[r][p] <= -down_limit) request.direction = -1;
    if (request.direction == 0) return;
    if (filter_last[r][p] != 0 && filter_last[r][p] != request.direction) reversals++;
    filter_last[r][p] = request.direction;
    filter_sum[r][p]  = 0;
    requests[r][p].push_back(request);
    requests_made++;
  endfunction

  // A read code that moved must match the oldest request of its pin
  function void code_moved(int r, int p, int direction);
    filter_request_t request;
    if (requests[r][p].size() == 0) begin
      step_error($sformatf(
                 "rank %0d pin %0d read code stepped %0d at cycle %0d without a filter request",
                 r,
                 p,
                 direction,
                 watch_cycle
                 ));
      return;
    end
    request = requests[r][p].pop_front();
    if (request.direction != direction || watch_cycle - request.cycle < 9
        || watch_cycle - request.cycle > step_latency_max)
      step_error($sformatf(
                 "rank %0d pin %0d read code stepped %0d at cycle %0d, filter asked %0d at cycle %0d",
                 r,
                 p,
                 direction,
                 watch_cycle,
                 request.direction,
                 request.cycle
                 ));
    else steps_matched++;
  endfunction

  // Counted beats at the rising edge, read codes after it
  task watch_filters();
    codes_seen = env.vif.rd_code;
    while (watching) begin
      @(posedge env.vif.clk);
      watch_cycle++;
      if (env.vif.trn_req || env.vif.trn_gnt) held_cycles++;
      if (env.vif.phyupd_req) begin
        request_cycles++;
        if (env.vif.phyupd_type != upd_type)
          step_error($sformatf("o_phyupd_type %0d, UPD_CFG type %0d", env.vif.phyupd_type, upd_type
                     ));
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!env.vif.rd_valid[lane] || env.vif.rd_capture[lane]) continue;
        if (env.vif.rd_rank[lane] >= build.num_ranks) continue;
        beats_counted++;
        if (!build.inband_tracking) continue;
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          filter_beat(env.vif.rd_rank[lane], lane * PINS_PER_LANE + pin,
                      int'(env.vif.rd_early[lane][pin]) - int'(env.vif.rd_late[lane][pin]));
        end
      end
      @(negedge env.vif.clk);
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int p = 0; p < NUM_PINS; p++) begin
          int change = int'(env.vif.rd_code[r][p]) - int'(codes_seen[r][p]);
          if (change != 0) code_moved(r, p, change);
          if (requests[r][p].size() != 0
              && watch_cycle - requests[r][p][0].cycle > step_latency_max) begin
            step_error($sformatf(
                       "rank %0d pin %0d: filter step %0d asked at cycle %0d not applied",
                       r,
                       p,
                       requests[r][p][0].direction,
                       requests[r][p][0].cycle
                       ));
            void'(requests[r][p].pop_front());
          end
        end
      end
      codes_seen = env.vif.rd_code;
    end
  endtask

  function void shift_lane(int lane, int steps);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int pin = 0; pin < PINS_PER_LANE; pin++)
      env.drift.rd_offset[r][lane*PINS_PER_LANE+pin] = steps * DRIFT_FRAC;
    end
    env.drift.recompute();
  endfunction

  // TEST
  // Without jitter a code off its center sees one edge bit per beat, so the
  // filter model fed with the beats at the input port says when every read
  // step is asked for. One lane is moved 2 fine steps up, then 4 down, so
  // each pin steps the other way once and needs the threshold plus the
  // hysteresis for it. Every read code step must follow a request of its
  // pin, in order, and every request must be applied. The hysteresis is
  // above the beats that arrive within the latency, so a filter without it
  // steps too early. The update type is not 0, and o_phyupd_type must
  // show it. The minimal build has no filters, and no read code may move.
  task test_inband_filter();
    eye_result_t expected;
    code_set_t trained;
    int lane = rand_range(0, NUM_LANES - 1);
    setup_tracking_env();
    default_eyes(0);
    env.drift.jitter = 0;
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    el_threshold = 40;
    el_hysteresis = 24;
    upd_age = 8;
    env.ctrl.phyupd_delay_min = 1;
    env.ctrl.phyupd_delay_max = 3;
    step_latency_max = 6 + 2 * build.num_ranks + upd_age + 60;
    program_tracking(1'b1, 1'b0, 1'b0);
    upd_type = rand_range(1, 3);
    env.apb.write_ok(REG_UPD_CFG, {16'(upd_age), 14'b0, 2'(upd_type)});
    env.wait_cycles(200);
    trained  = snapshot();

    watching = 1'b1;
    fork
      watch_filters();
    join_none
    env.ctrl.traffic_percent = 50;
    shift_lane(lane, 2);
    env.wait_cycles(30_000);
    shift_lane(lane, -2);
    env.wait_cycles(40_000);
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(step_latency_max + 200);
    watching = 1'b0;
    env.wait_cycles(4);

    $display("FILTER lane %0d: %0d beats counted, %0d requests (%0d reversals), %0d steps matched",
             lane, beats_counted, requests_made, reversals, steps_matched);
    tb_log::check(held_cycles == 0, $sformatf("the bus was held in %0d cycles", held_cycles));
    tb_log::check(step_errors == 0, $sformatf("%0d read steps against the filter model", step_errors
                  ));
    tb_log::check(beats_counted > 10_000, $sformatf("only %0d beats counted", beats_counted));
    tb_log::check(env.sb.live_beats_bad == 0, $sformatf(
                  "%0d live reads wrong", env.sb.live_beats_bad));
    if (build.inband_tracking) begin
      tb_log::check(
          requests_made >= 6 * PINS_PER_LANE * build.num_ranks && reversals >= PINS_PER_LANE
                    * build.num_ranks,
          $sformatf(
          "the lane did not step both ways: %0d requests, %0d reversals", requests_made, reversals
          ));
      tb_log::check(request_cycles > 0, "no PHY update was requested");
    end else begin
      tb_log::check(env.vif.rd_code == trained.rd_code,
                    "read codes moved without in-band filters or oscillators");
    end
    tb_log::check(env.vif.wr_code == trained.wr_code, "write codes moved without oscillators");
  endtask
  // RE-MEASURE STOP
  // Waits for the next re-measure sub-sequence to end with SEQ_ERROR. With
  // abort set, firmware aborts it once its reads have begun.
  task stopped_remeasure(bit abort, output logic [31:0] err_info);
    longint limit = env.cycle + 60_000;
    int unsigned started = env.monitor.plans_started.exists(
        flows.remeasure
    ) ? env.monitor.plans_started[flows.remeasure] : 0;
    int trigger = rand_range(3, 20);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    while (env.cycle < limit && !(env.monitor.plans_started.exists(
        flows.remeasure
    ) && env.monitor.plans_started[flows.remeasure] > started))
      env.wait_cycles(1);
    if (abort) begin
      while (env.cycle < limit && env.sb.read_frames_in_step < trigger) env.wait_cycles(1);
      env.apb.write_ok(REG_CTRL, 32'h2);
    end
    while (env.cycle < limit && !env.vif.intr[INTR_SEQ_ERROR] && !env.vif.intr[INTR_SEQ_DONE])
      env.wait_cycles(1);
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    tb_log::check(!env.vif.trn_req && !env.vif.trn_gnt, $sformatf(
                  "re-measure (abort %0b) did not release the bus", abort));
    tb_log::check(env.vif.intr[INTR_SEQ_ERROR] && !env.vif.intr[INTR_SEQ_DONE], $sformatf(
                  "re-measure (abort %0b) ended with o_intr %05b", abort, env.vif.intr));
    env.wait_cycles(4);
    env.apb.read_ok(REG_ERR_INFO, err_info);
  endtask

  // The sub-sequence leaves the passed-step record and STATUS.aborted alone.
  // Busy and bus held are not compared, because a round or re-measure that
  // the stopped re-measure held back is taken right after its release.
  task check_status_kept(logic [31:0] prior, string when);
    logic [31:0] value;
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[2] == prior[2] && value[21:16] == prior[21:16], $sformatf(
                  "%s: STATUS 0x%08h, before it 0x%08h", when, value, prior));
  endtask

  // A firmware abort in the reads of a re-measure, then a re-measure in
  // which one pin's eye has moved 40 fine steps, so a scan loses its side.
  // Both must run the entries after the read eye up to the END, so the
  // DRAM leaves read training before the bus is released (the frame plan
  // and the release check), raise SEQ_ERROR with the cause and the
  // re-measure entry, and keep the passed-step record and STATUS.aborted.
  // The failed rank keeps its windows.
  task test_remeasure_stop();
    eye_result_t expected;
    logic [31:0] status;
    logic [31:0] err_info;
    logic [31:0] window_before;
    logic [31:0] window_after;
    int lane = rand_range(0, NUM_LANES - 1);
    int pin = lane * PINS_PER_LANE + rand_range(0, PINS_PER_LANE - 1);
    int named = build.per_bit_deskew ? pin : lane * PINS_PER_LANE;
    setup_tracking_env();
    default_eyes(0);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(1'b0, 1'b1, 1'b0);
    program_nudge(4000, 1);
    wait_osc_rounds(1);
    env.apb.read_ok(REG_STATUS, status);

    stopped_remeasure(1'b1, err_info);
    tb_log::info($sformatf("aborted re-measure: ERR_INFO 0x%08h", err_info));
    tb_log::check(err_info[3:0] == CAUSE_ABORT_FW && err_info[14:8] == flows.remeasure_eye,
                  $sformatf(
                  "ERR_INFO 0x%08h after an abort in a re-measure, expected cause %0d entry %0d",
                  err_info,
                  CAUSE_ABORT_FW,
                  flows.remeasure_eye
                  ));
    check_status_kept(status, "after an aborted re-measure");

    env.apb.write_ok(REG_RES_SEL, {23'b0, 1'b0, 1'b0, 7'(named)});
    env.apb.read_ok(REG_RES_RD_WIN, window_before);
    env.phy.center[0][pin] += 40;
    stopped_remeasure(1'b0, err_info);
    tb_log::info($sformatf(
                 "re-measure of rank 0 pin %0d moved 40 steps: ERR_INFO 0x%08h", pin, err_info));
    tb_log::check(
        err_info[3:0] == CAUSE_NO_WINDOW && err_info[14:8] == flows.remeasure_eye
                  && err_info[22:16] == named,
        $sformatf(
        "ERR_INFO 0x%08h after a lost window, expected cause %0d entry %0d pin %0d",
        err_info,
        CAUSE_NO_WINDOW,
        flows.remeasure_eye,
        named
        ));
    check_status_kept(status, "after a failed re-measure");
    env.apb.write_ok(REG_RES_SEL, {23'b0, 1'b0, 1'b0, 7'(named)});
    env.apb.read_ok(REG_RES_RD_WIN, window_after);
    tb_log::check(window_after == window_before, $sformatf(
                  "RES_RD_WIN of rank 0 pin %0d 0x%08h after the failed re-measure, before it 0x%08h",
                  named,
                  window_after,
                  window_before
                  ));
    env.phy.center[0][pin] -= 40;
    program_nudge(0, 1);
  endtask

  // OSCILLATOR DISABLE
  // TRACK_CFG with only the oscillator enable changed. Returns once the
  // reference is sure that the block uses the new value.
  task write_oscillator_enable(bit on);
    longint limit;
    env.ref_.osc_enable_begin(on);
    env.apb.write_ok(REG_TRACK_CFG, {
                     8'(el_hysteresis), 8'(el_threshold), 2'b0, 6'(guard), 5'b0, 1'b0, on, 1'b0});
    env.ref_.osc_enable_reached();
    limit = env.cycle + 20_000;
    while (env.cycle < limit && env.ref_.osc_changing) env.wait_cycles(1);
    tb_log::check(!env.ref_.osc_changing, $sformatf(
                  "oscillator enable %0b not in use 20,000 cycles after the write", on));
    tb_log::info($sformatf("oscillator tracking %s from cycle %0d", on ? "enabled" : "disabled",
                           env.cycle));
  endtask

  function int unsigned runs_of(int flow);
    return env.monitor.plans_started.exists(flow) ? env.monitor.plans_started[flow] : 0;
  endfunction

  // Every read code net_steps from where the first round left it, every
  // write code where it was
  function void check_codes(string when);
    int wrong = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int read_expected = int'(base_codes.rd_code[r][p]) + net_steps;
        if (int'(env.vif.rd_code[r][p]) == read_expected
            && env.vif.wr_code[r][p] == base_codes.wr_code[r][p])
          continue;
        wrong++;
        if (wrong <= 4)
          tb_log::error($sformatf(
                        "%s: rank %0d pin %0d read/write code %0d/%0d, expected %0d/%0d (%0d steps since the first round)",
                        when, r, p, env.vif.rd_code[r][p], env.vif.wr_code[r][p], read_expected,
                        base_codes.wr_code[r][p], net_steps));
      end
    end
    tb_log::check(wrong == 0, $sformatf("%s: %0d codes off", when, wrong));
  endfunction

  // The checks of the reference count only while it follows every oscillator
  function void check_followed(string when);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int l = 0; l < NUM_LANES; l++)
      tb_log::check(env.ref_.osc_known[r][l], $sformatf(
                    "%s: the reference no longer follows the oscillator of rank %0d lane %0d",
                    when, r, l));
    end
  endfunction

  // Distances from the live codes to the read windows of the training. An
  // applied step up adds one to the left distance and takes one from the
  // right.
  task check_windows(bit keep, string when);
    int wrong = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        logic [31:0] window;
        int left;
        int right;
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(p)});
        env.apb.read_ok(REG_RES_RD_WIN, window);
        if (keep) base_window[r][p] = window;
        left  = int'(base_window[r][p][6:0]) + net_steps;
        right = int'(base_window[r][p][14:8]) - net_steps;
        if (window[6:0] == left && window[14:8] == right) continue;
        wrong++;
        if (wrong <= 4)
          tb_log::error($sformatf(
                        "%s: rank %0d pin %0d read window distances %0d and %0d, expected %0d and %0d",
                        when, r, p, window[6:0], window[14:8], left, right));
      end
    end
    tb_log::check(wrong == 0, $sformatf("%s: %0d read windows off", when, wrong));
  endtask

  // A controller update for the live set point opens a window that applies
  // whatever is pending. The controller model offers it only with no live
  // read outstanding, so traffic pauses for it.
  task controller_window(string when);
    longint limit = env.cycle + 5000;
    int traffic = env.ctrl.traffic_percent;
    int unsigned acks = env.sb.ctrlupd_acks;
    env.ctrl.traffic_percent = 0;
    env.ctrl.force_fsp = env.ctrl.live_fsp;
    env.ctrl.force_ctrlupd = 1'b1;
    while (env.cycle < limit && !(env.sb.ctrlupd_acks > acks && !env.vif.ctrlupd_req))
      env.wait_cycles(1);
    env.ctrl.traffic_percent = traffic;
    tb_log::check(env.sb.ctrlupd_acks > acks && !env.vif.ctrlupd_req, $sformatf(
                  "%s: the controller update was not acknowledged", when));
    env.wait_cycles(8);
  endtask

  // With tracking disabled, nothing may start a round, a read or a PHY
  // update for the given time. A controller update halfway through shows
  // that no step is pending, to the reference as well.
  task hold_disabled(longint cycles, string when);
    int unsigned starts = runs_of(flows.osc_start);
    int unsigned reads = runs_of(flows.osc_read);
    int unsigned requests = env.sb.phyupd_requests;
    run_stopped(cycles / 2);
    controller_window(when);
    run_stopped(cycles / 2);
    tb_log::check(runs_of(flows.osc_start) == starts && runs_of(flows.osc_read) == reads,
                  $sformatf(
                  "%s: %0d oscillator start and %0d read sub-sequence(s) ran with tracking disabled",
                  when,
                  runs_of(flows.osc_start) - starts,
                  runs_of(flows.osc_read) - reads
                  ));
    tb_log::check(env.sb.phyupd_requests == requests && !env.vif.phyupd_req, $sformatf(
                  "%s: %0d PHY-update request(s) with tracking disabled and nothing in flight",
                  when, env.sb.phyupd_requests - requests));
  endtask

  task wait_phyupd_request(string when);
    longint limit = env.cycle + 4 * osc_interval;
    while (env.cycle < limit && !env.vif.phyupd_req) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_req, $sformatf("%s: no PHY-update request", when));
  endtask

  // One held PHY update granted, its window seen
  task grant_one_window(string when);
    longint limit = env.cycle + 2000;
    env.ctrl.force_phyupd = 1'b1;
    while (env.cycle < limit && !env.vif.phyupd_ack) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_ack, $sformatf("%s: the forced PHY update was not granted", when));
    while (env.cycle < limit && (env.vif.phyupd_ack || env.vif.phyupd_req)) env.wait_cycles(1);
    env.wait_cycles(2);
  endtask

  function void check_traffic(string when);
    tb_log::check(env.ctrl.traffic_percent != 0, $sformatf(
                  "%s: the delay change left read codes outside their eyes", when));
  endfunction

  // DQO counts move with the read delay alone (threshold 8, 8 counts per
  // fine step), so a delay k steps from the baseline owes k steps, made one
  // per window. Three disables with steps owed, then a resume:
  // A. A delay of 4 steps, the first step held pending. It is applied and
  //    the other three are not made.
  // B. Re-enabled, the second step applied in one window and the third
  //    pending. The third is applied and the fourth is not made. The count
  //    is kept through the disable (Oscillator tracking, Owed steps), so
  //    its steps resume before the next round.
  // C. Re-enabled, the fourth step made. A delay of 1 step, then a disable
  //    while the next round waits for its run time. The round ends at
  //    once, no read follows and nothing is stepped.
  // D. Re-enabled, the next round counts against the kept baseline and
  //    makes its three steps down, none before its read.
  // No round and no PHY update may start while tracking is disabled, and
  // the reference checks every oscillator step it sees. The guard band is
  // 2, so 4 steps up stay clear of it.
  task test_osc_disable();
    eye_result_t expected;
    int unsigned reads;
    int unsigned requests;
    longint released;
    longint limit;
    bit requested;
    setup_tracking_env();
    default_eyes(0);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    osc_interval = 3000;
    osc_run = 600;
    upd_age = 300;
    guard = 2;
    env.ctrl.traffic_percent = 30;
    program_tracking(1'b0, 1'b1, 1'b0);
    wait_osc_rounds(1);
    env.wait_cycles(upd_age + 100);
    base_codes = snapshot();
    net_steps = 0;
    check_windows(1'b1, "after the first round");
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++)
      tb_log::check(base_window[r][p][14:8] > guard + 3, $sformatf(
                    "rank %0d pin %0d right distance %0d leaves no room for 4 steps up",
                    r, p, base_window[r][p][14:8]));
    end

    // A. BEFORE THE FIRST WINDOW
    env.ctrl.phyupd_hold = 1'b1;
    change_read_delay(4);
    check_traffic("A");
    wait_osc_rounds(1);
    wait_phyupd_request("A");
    env.wait_cycles(upd_age);
    check_codes("A, first step held");
    write_oscillator_enable(1'b0);
    env.ctrl.phyupd_hold = 1'b0;
    net_steps = 1;
    hold_disabled(2 * osc_interval, "A");
    check_codes("A, disabled with the first of 4 steps pending");
    check_followed("A");

    // B. BETWEEN WINDOWS
    env.ctrl.phyupd_hold = 1'b1;
    reads = runs_of(flows.osc_read);
    write_oscillator_enable(1'b1);
    limit = env.cycle + 2 * osc_interval;
    while (env.cycle < limit && !env.vif.phyupd_req && runs_of(flows.osc_read) == reads)
      env.wait_cycles(1);
    requested = env.vif.phyupd_req && runs_of(flows.osc_read) == reads;
    tb_log::check(requested, $sformatf(
                  "B: no PHY-update request between the enable and the next round's read (%0d cycles), the count kept through the disable still owes 3 steps",
                  osc_interval));
    wait_osc_rounds(1);
    wait_phyupd_request("B");
    env.wait_cycles(upd_age);
    check_codes("B, before its first window");
    grant_one_window("B");
    net_steps = 2;
    check_codes("B, after one window");
    wait_phyupd_request("B, third step");
    env.wait_cycles(upd_age);
    write_oscillator_enable(1'b0);
    env.ctrl.phyupd_hold = 1'b0;
    net_steps = 3;
    hold_disabled(2 * osc_interval, "B");
    check_codes("B, disabled with the third of 4 steps pending");
    check_followed("B");

    // C. WITH A ROUND IN PROGRESS
    write_oscillator_enable(1'b1);
    wait_osc_rounds(1);
    env.wait_cycles(2 * (upd_age + 100));
    net_steps = 4;
    check_codes("C, the fourth step made");
    change_read_delay(1);
    check_traffic("C");
    limit = env.cycle + 2 * osc_interval;
    begin
      int unsigned starts = runs_of(flows.osc_start);
      while (env.cycle < limit && runs_of(flows.osc_start) == starts) env.wait_cycles(1);
    end
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    released = env.cycle;
    reads = runs_of(flows.osc_read);
    write_oscillator_enable(1'b0);
    tb_log::check(released < limit && env.cycle + 20 < released + osc_run
                  && runs_of(flows.osc_read) == reads, $sformatf(
                  "C: the disable was in use from cycle %0d, the round's start released the bus in cycle %0d with a run time of %0d",
                  env.cycle, released, osc_run));
    hold_disabled(2 * osc_interval, "C");
    check_codes("C, disabled while the round waited for its run time");
    check_followed("C");

    // D. RESUMED FROM THE NEXT ROUND
    reads = runs_of(flows.osc_read);
    requests = env.sb.phyupd_requests;
    write_oscillator_enable(1'b1);
    limit = env.cycle + 2 * osc_interval;
    while (env.cycle < limit && runs_of(flows.osc_read) == reads) env.wait_cycles(1);
    tb_log::check(runs_of(flows.osc_read) > reads, "D: no round after the enable");
    check_codes("D, up to the read of the first round");
    tb_log::check(env.sb.phyupd_requests == requests,
                  "D: a PHY update was requested before the first round's read");
    wait_osc_rounds(0);
    env.wait_cycles(4 * (upd_age + 100));
    net_steps = 1;
    check_codes("D, the 3 steps of the round made");
    check_windows(1'b0, "D");
    check_followed("D");

    check_traffic("the end");
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(200);
    $display("OSC DISABLE oscillator steps checked %0d, rounds %0d, PHY updates %0d, controller updates %0d, live beats %0d",
             env.ref_.osc_steps_checked, runs_of(flows.osc_read), env.sb.phyupd_requests, env.sb.ctrlupd_acks,
             env.sb.live_beats_checked);
    tb_log::check(env.sb.live_beats_checked > 1000 && env.sb.live_beats_bad == 0, $sformatf(
                  "live reads: %0d checked, %0d wrong", env.sb.live_beats_checked,
                  env.sb.live_beats_bad));
  endtask
endclass
