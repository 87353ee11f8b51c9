// TRAINING STEP TESTS

// Profiles of the training flows
localparam int PROFILE_RD_EYE = 0;
localparam int PROFILE_WR_EYE = 1;
localparam int PROFILE_SWEEP = 2;  // CA training, WCK leveling and gate
localparam int PROFILE_LATENCY = 3;

// Outcome of one search entry of a flow
typedef struct {
  int kind;
  int index;
  bit passed;
  int cause;
  int error_pin;
  bit ran_rank[MAX_RANKS];
  bit committed[MAX_RANKS];
} step_outcome_t;

class tb_train_tests extends tb_tests;
  int step_index[6];
  int vref_set_entry;
  int profile_of[int];
  level_result_t level;
  eye_result_t eye;
  int data_latency;
  int bursts;

  function new(tb_env env);
    super.new(env);
    profile_of[STEP_CA_TRAIN] = PROFILE_SWEEP;
    profile_of[STEP_WCK_LVL] = PROFILE_SWEEP;
    profile_of[STEP_GATE] = PROFILE_SWEEP;
    profile_of[STEP_RD_LAT] = PROFILE_LATENCY;
    profile_of[STEP_RD_EYE] = PROFILE_RD_EYE;
    profile_of[STEP_WR_EYE] = PROFILE_WR_EYE;
    data_latency = 6;
    bursts = 3;
  endfunction

  static task run(tb_env env, string name);
    tb_train_tests tests = new(env);
    case (name)
      "ca_train": tests.test_level_step(STEP_CA_TRAIN);
      "wck_lvl": tests.test_level_step(STEP_WCK_LVL);
      "gate": tests.test_level_step(STEP_GATE);
      "rd_lat": tests.test_level_step(STEP_RD_LAT);
      "wr_eye": tests.test_wr_eye();
      "wr_eye_two_region": tests.test_wr_eye_two_region();
      "wr_eye_lone_fail": tests.test_wr_eye_lone_fail();
      "abort_steps": tests.test_abort_steps(1'b0);
      "switch_steps": tests.test_abort_steps(1'b1);
      "train_all": tests.test_train_all();
      "level_errors": tests.test_level_errors();
      "stress_all": tests.test_stress_all();
      default: tb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  static function bit knows(string name);
    return name inside {"ca_train", "wck_lvl", "gate", "rd_lat", "wr_eye", "wr_eye_two_region",
                        "wr_eye_lone_fail", "abort_steps", "switch_steps", "train_all", "level_errors",
                        "stress_all"};
  endfunction

  // SETUP
  function profile_cfg_t sweep_profile();
    profile_cfg_t profile = default_profile();
    profile.delay_start = 0;
    profile.delay_step  = 16;
    profile.delay_count = 32;
    profile.min_margin  = 8;
    profile.gate_offset = rand_range(1, 3) * 16;  // away from the preamble edge
    return profile;
  endfunction

  function profile_cfg_t latency_profile();
    profile_cfg_t profile = default_profile();
    profile.delay_start = 0;
    profile.delay_step  = 4;
    profile.delay_count = 16;
    return profile;
  endfunction

  task setup_training(int jitter);
    profile_cfg_t write_profile = default_profile();
    setup_block();
    env.program_profile(PROFILE_SWEEP, sweep_profile());
    env.program_profile(PROFILE_LATENCY, latency_profile());
    env.program_profile(PROFILE_WR_EYE, write_profile);
    env.apb.write_ok(REG_FIXED_CFG, 32'h0000_FFFF);
    env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
    default_eyes(jitter);
    default_write_eyes(env.profiles[PROFILE_WR_EYE]);
    env.phy.write_check = 1'b1;
  endtask

  // The training targets are specified at the recommended fine passes
  function void check_recommended_passes(string what);
    int read_passes = env.profiles[PROFILE_RD_EYE].fine_passes;
    int write_passes = env.profiles[PROFILE_WR_EYE].fine_passes;
    $display("FINE PASSES read eye %0d, write eye %0d", 1 << read_passes, 1 << write_passes);
    tb_log::check(read_passes == FINE_PASSES_RESET && write_passes == FINE_PASSES_RESET, $sformatf(
                  "%s ran with fine passes %0d and %0d, its target is specified at %0d (+FINE_PASSES=%0d)",
                  what,
                  read_passes,
                  write_passes,
                  FINE_PASSES_RESET,
                  FINE_PASSES_RESET
                  ));
  endfunction

  // The Vref-set entry of the write profile follows the flow in the table
  task set_vref_entry(int entry);
    profile_cfg_t profile = env.profiles[profile_of[STEP_WR_EYE]];
    profile.vref_set_entry = entry;
    env.program_profile(profile_of[STEP_WR_EYE], profile);
  endtask

  // A derived test may change the search entry of a flow before it is loaded
  virtual task patch_step(int kind, int index);
  endtask

  // PREDICTION AND PLAN
  virtual function void predict(int kind, int rank_mask, int lane_mask, int index,
                                output step_outcome_t outcome);
    profile_cfg_t profile = env.profiles[profile_of[kind]];
    outcome.kind  = kind;
    outcome.index = index;
    if (kind inside {STEP_RD_EYE, STEP_WR_EYE}) begin
      eye = (kind == STEP_RD_EYE) ? env.ref_.read_eye(rank_mask, lane_mask, profile, bursts) :
          env.ref_.write_eye(rank_mask, lane_mask, profile, bursts);
      outcome.passed = eye.passed;
      outcome.cause = eye.cause;
      outcome.error_pin = eye.error_pin;
      outcome.ran_rank = eye.ran_rank;
      outcome.committed = eye.committed;
      if (kind == STEP_WR_EYE) begin
        env.write_rows = env.ref_.rows;
        env.write_rows_known = (env.phy.jitter == 0);
      end
    end else begin
      level = (kind == STEP_CA_TRAIN) ? env.ref_.ca_train(rank_mask, lane_mask, profile) :
          env.ref_.level_step(kind, rank_mask, lane_mask, profile);
      outcome.passed = level.passed;
      outcome.cause = level.cause;
      outcome.error_pin = level.error_pin;
      outcome.ran_rank = level.ran_rank;
      outcome.committed = level.committed;
      for (int r = 0; r < MAX_RANKS; r++) env.step_points[index*MAX_RANKS+r] = level.points[r];
    end
  endfunction

  // Expected frames of a flow whose search entries end as predicted. With
  // abortable set, any search entry may stop at any point.
  function void plan_flow(int start, step_outcome_t outcomes[$], bit abortable);
    frame_item_t items[$];
    int ranks[int];
    int stop[int];
    foreach (outcomes[n]) begin
      ranks[outcomes[n].index] = 0;
      for (int r = 0; r < build.num_ranks; r++) begin
        if (outcomes[n].ran_rank[r] && !(outcomes[n].cause == CAUSE_PROFILE))
          ranks[outcomes[n].index][r] = 1'b1;
      end
      stop[outcomes[n].index] = !outcomes[n].passed;
    end
    env.plan_sequence(start, ranks, stop, abortable, items);
    env.sb.expect_frames(items);
  endfunction

  // CHECKS
  task check_end(step_outcome_t outcome, bit done, bit failed);
    logic [31:0] value;
    tb_log::info($sformatf(
                 "kind %0d entry %0d ended: done %0b error %0b, reference passed %0b cause %0d pin %0d",
                 outcome.kind,
                 outcome.index,
                 done,
                 failed,
                 outcome.passed,
                 outcome.cause,
                 outcome.error_pin
                 ));
    tb_log::check(done == outcome.passed && failed == !outcome.passed, $sformatf(
                  "step kind %0d ended with done %0b error %0b, reference passed %0b cause %0d",
                  outcome.kind,
                  done,
                  failed,
                  outcome.passed,
                  outcome.cause
                  ));
    env.apb.read_ok(REG_ERR_INFO, value);
    if (!outcome.passed) begin
      tb_log::check(
          value[3:0] == outcome.cause && value[14:8] == outcome.index, $sformatf(
          "ERR_INFO 0x%08h, reference cause %0d entry %0d", value, outcome.cause, outcome.index));
      if (outcome.cause == CAUSE_NO_WINDOW)
        tb_log::check(value[22:16] == outcome.error_pin, $sformatf(
                      "ERR_INFO pin %0d, reference %0d", value[22:16], outcome.error_pin));
    end else begin
      tb_log::check(value[3:0] == CAUSE_NONE, $sformatf(
                    "ERR_INFO cause %0d after a passing sequence", value[3:0]));
      env.apb.read_ok(REG_STATUS, value);
      tb_log::check(value[16+outcome.kind-STEP_CA_TRAIN], $sformatf(
                    "STATUS passed steps 0x%02h lack kind %0d", value[21:16], outcome.kind));
    end
  endtask

  // Code of a lane or channel as the ports show it
  function int port_code(int kind, int r, int unit);
    case (kind)
      STEP_CA_TRAIN: return env.vif.ca_code[r][unit];
      STEP_WCK_LVL: return env.vif.wck_code[r][unit];
      STEP_GATE: return env.vif.gate_code[r][unit];
      default: return env.vif.rd_lat[r][unit];
    endcase
  endfunction

  function int ref_live(int kind, int r, int unit);
    case (kind)
      STEP_CA_TRAIN: return env.ref_.live_ca[r][unit];
      STEP_WCK_LVL: return env.ref_.live_wck[r][unit];
      STEP_GATE: return env.ref_.live_gate[r][unit];
      default: return env.ref_.live_lat[r][unit];
    endcase
  endfunction

  // Codes of a CA, WCK, gate or latency step against the reference, at the
  // ports and in RES_LANE and RES_LANE2. The ports then become the
  // reference's live codes.
  task check_level(int kind, int rank_mask, int lane_mask, level_result_t expected);
    int tolerance = (kind == STEP_RD_LAT || env.phy.jitter == 0) ? 0 : 2;
    int unit_count = (kind == STEP_CA_TRAIN) ? NUM_CHANNELS : NUM_LANES;
    logic [31:0] lane_word;
    logic [31:0] lane2_word;
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!rank_mask[r] || !expected.committed[r]) continue;
      for (int unit = 0; unit < unit_count; unit++) begin
        int code = port_code(kind, r, unit);
        int lane = (kind == STEP_CA_TRAIN) ? 2 * unit : unit;
        int register_code;
        if (kind == STEP_CA_TRAIN ? !(lane_mask[2*unit] || lane_mask[2*unit+1]) : !lane_mask[unit])
          continue;
        if (kind == STEP_CA_TRAIN && !lane_mask[lane]) lane++;
        tb_log::check(abs_int(code - expected.code[r][unit]) <= tolerance, $sformatf(
                      "kind %0d rank %0d unit %0d code %0d, reference %0d (hidden %0d)",
                      kind,
                      r,
                      unit,
                      code,
                      expected.code[r][unit],
                      expected.true_code[r][unit]
                      ));
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(lane * PINS_PER_LANE)});
        env.apb.read_ok(REG_RES_LANE, lane_word);
        env.apb.read_ok(REG_RES_LANE2, lane2_word);
        case (kind)
          STEP_CA_TRAIN: register_code = lane2_word[29:20];
          STEP_WCK_LVL: register_code = lane2_word[19:10];
          STEP_GATE: register_code = lane2_word[9:0];
          default: register_code = lane_word[21:16];
        endcase
        tb_log::check(register_code == code, $sformatf(
                      "kind %0d rank %0d lane %0d: RES register %0d, port %0d",
                      kind,
                      r,
                      lane,
                      register_code,
                      code
                      ));
        case (kind)
          STEP_CA_TRAIN: env.ref_.live_ca[r][unit] = code;
          STEP_WCK_LVL: env.ref_.live_wck[r][unit] = code;
          STEP_GATE: env.ref_.live_gate[r][unit] = code;
          default: env.ref_.live_lat[r][unit] = code;
        endcase
      end
    end
  endtask

  // Write codes, write windows and DRAM write Vref against the reference
  task check_write_eye(eye_result_t expected, int rank_mask, int lane_mask);
    logic [31:0] value;
    int tolerance = (env.phy.jitter == 0) ? 0 : 2;
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!rank_mask[r] || !expected.committed[r]) continue;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int vref;
        if (!lane_mask[lane]) continue;
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(lane * PINS_PER_LANE)});
        env.apb.read_ok(REG_RES_LANE, value);
        vref = value[14:8];
        if (env.phy.jitter == 0) begin
          tb_log::check(vref == expected.vref[r][lane], $sformatf(
                        "rank %0d lane %0d DRAM write Vref %0d, reference %0d",
                        r,
                        lane,
                        vref,
                        expected.vref[r][lane]
                        ));
        end else begin
          int score = env.ref_.score_at(r, lane, vref, 1'b1);
          tb_log::check(score >= expected.score[r][lane] - 2, $sformatf(
                        "rank %0d lane %0d write Vref %0d scores %0d, reference Vref %0d scores %0d",
                        r,
                        lane,
                        vref,
                        score,
                        expected.vref[r][lane],
                        expected.score[r][lane]
                        ));
        end
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          int index = lane * PINS_PER_LANE + pin;
          int code;
          logic [31:0] window;
          env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(index)});
          env.apb.read_ok(REG_RES_CODE, value);
          env.apb.read_ok(REG_RES_WR_WIN, window);
          code = value[25:16];
          tb_log::check(code == env.vif.wr_code[r][index], $sformatf(
                        "RES_CODE write code %0d differs from o_wr_code %0d (rank %0d pin %0d)",
                        code,
                        env.vif.wr_code[r][index],
                        r,
                        index
                        ));
          if (vref == expected.vref[r][lane] || env.phy.jitter != 0) begin
            tb_log::check(abs_int(code - expected.code[r][index]) <= tolerance, $sformatf(
                          "rank %0d pin %0d write code %0d, reference %0d (hidden center %0d)",
                          r,
                          index,
                          code,
                          expected.code[r][index],
                          env.phy.center_of(
                              TIMING_WR, r, index
                          )
                          ));
          end
          tb_log::check(
              window[22:16] == min_int(window[6:0], window[14:8]), $sformatf(
              "rank %0d pin %0d write window 0x%08h, smaller margin wrong", r, index, window));
          if (vref == expected.vref[r][lane]) begin
            int want_left = clamp_int(code - expected.left[r][index], 0, 127);
            int want_right = clamp_int(expected.right[r][index] - code, 0, 127);
            tb_log::check(abs_int(window[6:0] - want_left) <= tolerance + env.phy.jitter && abs_int(
                          window[14:8] - want_right) <= tolerance + env.phy.jitter, $sformatf(
                          "rank %0d pin %0d write margins %0d/%0d, reference %0d/%0d",
                          r,
                          index,
                          window[6:0],
                          window[14:8],
                          want_left,
                          want_right
                          ));
          end
          env.ref_.live_wr_code[r][index] = code;
        end
        env.ref_.live_wvref[r][lane]   = vref;
        env.phy.write_trained[r][lane] = 1'b1;
      end

      // lanes outside the mask keep their DRAM write Vref
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_mask[lane]) continue;
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(lane * PINS_PER_LANE)});
        env.apb.read_ok(REG_RES_LANE, value);
        tb_log::check(value[14:8] == env.ref_.live_wvref[r][lane], $sformatf(
                      "rank %0d lane %0d outside the mask: DRAM write Vref %0d, committed %0d",
                      r,
                      lane,
                      value[14:8],
                      env.ref_.live_wvref[r][lane]
                      ));
      end
    end
  endtask

  // Every code port equals the reference's committed set
  function void check_all_ports(string when);
    int bad = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (env.vif.rd_code[r][pin] != env.ref_.live_code[r][pin]) bad++;
        if (env.vif.wr_code[r][pin] != env.ref_.live_wr_code[r][pin]) bad++;
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (env.vif.rd_vref[r][lane] != env.ref_.live_vref[r][lane]) bad++;
        if (env.vif.wck_code[r][lane] != env.ref_.live_wck[r][lane]) bad++;
        if (env.vif.gate_code[r][lane] != env.ref_.live_gate[r][lane]) begin
          if (bad == 0)
            tb_log::info($sformatf(
                         "%s: rank %0d lane %0d gate code %0d, committed %0d",
                         when,
                         r,
                         lane,
                         env.vif.gate_code[r][lane],
                         env.ref_.live_gate[r][lane]
                         ));
          bad++;
        end
        if (env.vif.rd_lat[r][lane] != env.ref_.live_lat[r][lane]) bad++;
      end
      for (int c = 0; c < NUM_CHANNELS; c++)
      if (env.vif.ca_code[r][c] != env.ref_.live_ca[r][c]) bad++;
    end
    tb_log::check(bad == 0, $sformatf(
                  "%s: %0d code port(s) differ from the committed set", when, bad));
  endfunction

  // Read codes and Vref become the reference's live set after their check
  function void adopt_read_codes(int rank_mask, int lane_mask);
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!rank_mask[r]) continue;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!lane_mask[lane]) continue;
        env.ref_.live_vref[r][lane] = env.vif.rd_vref[r][lane];
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++)
        env.ref_.live_code[r][pin] = env.vif.rd_code[r][pin];
      end
    end
  endfunction

  // ONE STEP
  // Builds a flow of one step kind, runs it and checks it
  task run_step(int kind, int rank_mask, int lane_mask, output step_outcome_t outcome,
                input bit checks = 1'b1);
    bit done;
    bit failed;
    int index;
    step_outcome_t outcomes[$];
    logic [15:0] pattern = (kind == STEP_RD_EYE) ? env.rdc_pattern : 16'hFFFF;
    logic [8:0] invert = (kind == STEP_RD_EYE) ? env.rdc_invert : 9'h000;
    env.table_.clear();
    flow_start = env.table_.step_flow(kind, rank_mask, lane_mask, profile_of[kind], bursts,
                                      data_latency, pattern, invert, index);
    if (kind == STEP_WR_EYE) begin
      vref_set_entry = env.table_.vref_set_flow(lane_mask);
      set_vref_entry(vref_set_entry);
    end
    patch_step(kind, index);
    env.table_.load(env.apb);
    eye_index = index;
    predict(kind, rank_mask, lane_mask, index, outcome);
    tb_log::info(
        $sformatf(
        "step kind %0d, ranks %b, lanes %b, jitter %0d", kind, rank_mask, lane_mask, env.phy.jitter
        ));
    outcomes.push_back(outcome);
    plan_flow(flow_start, outcomes, 1'b0);
    env.start_sequence(flow_start);
    env.wait_sequence_end(done, failed);
    if (!checks) return;
    check_end(outcome, done, failed);
    case (kind)
      STEP_RD_EYE: begin
        env.check_eye_results(eye, rank_mask, lane_mask, 1'b0);
        env.adopt_codes(eye, lane_mask);
      end
      STEP_WR_EYE: check_write_eye(eye, rank_mask, lane_mask);
      default: begin
        // A failed step reloads the ranks it had committed, and the port
        // check below compares them with the reloaded reference.
        if (outcome.passed) check_level(kind, rank_mask, lane_mask, level);
      end
    endcase
    check_all_ports($sformatf("after step kind %0d", kind));
  endtask

  // CA, WCK, gate or latency on both ranks, every lane, then on a random
  // lane subset with a changed skew
  task test_level_step(int kind);
    step_outcome_t outcome;
    setup_training(1);

    // latency points read with the reset gate code
    if (kind == STEP_RD_LAT) env.phy.gate_check = 1'b0;
    run_step(kind, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.passed, "the reference expected the step to pass");
    env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
    if (kind == STEP_RD_LAT) env.phy.gate_check = 1'b0;
    run_step(kind, all_ranks, rand_range(1, 255), outcome);
    tb_log::check(outcome.passed, "the reference expected the step to pass on the lane subset");
  endtask

  // Read eye first, so the write eye can read its writes back
  task test_wr_eye();
    step_outcome_t outcome;
    setup_training(0);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    run_step(STEP_WR_EYE, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.passed, "the reference expected the write eye to pass");
    live_traffic(20000);
    env.phy.jitter = 1;
    run_step(STEP_WR_EYE, all_ranks, rand_range(1, 255), outcome);
    live_traffic(10000);
  endtask

  // A persistent hole splits one pin's write eye off center
  task test_wr_eye_two_region();
    step_outcome_t outcome;
    int lane = rand_range(0, NUM_LANES - 1);
    int pin = lane * PINS_PER_LANE + rand_range(0, PINS_PER_LANE - 1);
    int r = rand_range(0, build.num_ranks - 1);
    int center;
    setup_training(0);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    center = env.phy.center_of(TIMING_WR, r, pin);
    env.phy.set_write_hole(r, pin, HOLE_PERSISTENT, center - 14, center - 7);
    run_step(STEP_WR_EYE, all_ranks, all_lanes, outcome);
    tb_log::info($sformatf(
                 "write hole on rank %0d pin %0d at %0d to %0d, reference %s",
                 r,
                 pin,
                 center - 14,
                 center - 7,
                 outcome.passed ? "passes" : "fails"
                 ));
    if (outcome.passed) live_traffic(10000);
  endtask

  // An intermittent failure on one coarse point inside one pin's write eye
  task test_wr_eye_lone_fail();
    step_outcome_t outcome;
    int lane = rand_range(0, NUM_LANES - 1);
    int pin = lane * PINS_PER_LANE + rand_range(0, PINS_PER_LANE - 1);
    int r = rand_range(0, build.num_ranks - 1);
    int point;
    setup_training(0);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    point = (env.phy.center_of(TIMING_WR, r, pin) / 8) * 8;
    env.phy.set_write_hole(r, pin, HOLE_INTERMITTENT, point, point);
    run_step(STEP_WR_EYE, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.passed, "the reference expected the write eye to pass");
    live_traffic(10000);
  endtask

  // STEP ERRORS
  // A latency profile past code 63, a gate offset that overflows, a lane
  // without a WCK edge and a channel without a CA window, each on the
  // second rank when there is one
  task test_level_errors();
    step_outcome_t outcome;
    profile_cfg_t profile = latency_profile();
    int r = build.num_ranks - 1;
    int lane = rand_range(0, NUM_LANES - 1);
    int channel = rand_range(0, NUM_CHANNELS - 1);
    setup_training(0);
    env.phy.gate_check  = 1'b0;

    profile.delay_count = 17;
    env.program_profile(PROFILE_LATENCY, profile);
    run_step(STEP_RD_LAT, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.cause == CAUSE_PROFILE, "the reference expected PROFILE");
    env.program_profile(PROFILE_LATENCY, latency_profile());

    profile = sweep_profile();
    profile.gate_offset = 1023 - env.phy.preamble_edge[r][lane] + 1;
    env.program_profile(PROFILE_SWEEP, profile);
    for (int edge_rank = 0; edge_rank < build.num_ranks; edge_rank++) begin
      tb_log::info($sformatf(
                   "gate offset %0d, rank %0d preamble edges %p",
                   profile.gate_offset,
                   edge_rank,
                   env.phy.preamble_edge[edge_rank]
                   ));
    end
    run_step(STEP_GATE, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.cause == CAUSE_NO_WINDOW,
                  "the reference expected NO_WINDOW for the gate");
    env.program_profile(PROFILE_SWEEP, sweep_profile());

    env.phy.wck_skew[r][lane] = 0;
    run_step(STEP_WCK_LVL, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.cause == CAUSE_NO_WINDOW && outcome.error_pin == lane * PINS_PER_LANE,
                  "the reference expected NO_WINDOW for WCK leveling");

    env.phy.ca_center[r][channel] = 900;
    run_step(STEP_CA_TRAIN, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.cause == CAUSE_NO_WINDOW && outcome.error_pin == 18 * channel,
                  "the reference expected NO_WINDOW for CA training");
  endtask

  // ABORTS
  // Each new step kind is aborted in the middle, by firmware or by a
  // set-point switch. The exit sub-sequence is checked frame by frame and the
  // ports return to the committed set.
  task test_abort_steps(bit by_switch);
    int kinds[5] = '{STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_WR_EYE};
    step_outcome_t outcome;
    setup_training(1);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    foreach (kinds[n]) abort_step(kinds[n], by_switch);
  endtask

  // An abort reloads the live set point's rows (Specification, Reload),
  // which may have been trained on eyes drawn before the present ones. The
  // controller stops reading a lane whose read-side codes the reload moved,
  // and stops writing one whose write codes it moved.
  function void reload_forgetting_lanes();
    int code[MAX_RANKS][NUM_PINS] = env.ref_.live_code;
    int write_code[MAX_RANKS][NUM_PINS] = env.ref_.live_wr_code;
    int vref[MAX_RANKS][NUM_LANES] = env.ref_.live_vref;
    int gate[MAX_RANKS][NUM_LANES] = env.ref_.live_gate;
    int latency[MAX_RANKS][NUM_LANES] = env.ref_.live_lat;
    env.ref_.reload();
    forget_moved_lanes(code, write_code, vref, gate, latency);
  endfunction

  // Lanes whose codes differ from the ones given, which a reload has moved
  function void forget_moved_lanes(int code[MAX_RANKS][NUM_PINS],
                                   int write_code[MAX_RANKS][NUM_PINS],
                                   int vref[MAX_RANKS][NUM_LANES], int gate[MAX_RANKS][NUM_LANES],
                                   int latency[MAX_RANKS][NUM_LANES]);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit read_moved = vref[r][lane] != env.ref_.live_vref[r][lane]
            || gate[r][lane] != env.ref_.live_gate[r][lane]
            || latency[r][lane] != env.ref_.live_lat[r][lane];
        bit write_moved = 1'b0;
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
          read_moved |= code[r][pin] != env.ref_.live_code[r][pin];
          write_moved |= write_code[r][pin] != env.ref_.live_wr_code[r][pin];
        end
        if (read_moved && env.ctrl.trained[r][lane])
          tb_log::info($sformatf("rank %0d lane %0d not read after the reload", r, lane));
        if (read_moved) env.ctrl.trained[r][lane] = 1'b0;
        if (write_moved) env.phy.write_trained[r][lane] = 1'b0;
      end
    end
  endfunction

  task abort_step(int kind, bit by_switch);
    bit done;
    bit failed;
    int index;
    int frames;
    int trigger;
    logic [31:0] value;
    int old_fsp = env.ctrl.live_fsp;
    step_outcome_t outcome;
    step_outcome_t outcomes[$];
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
    env.table_.clear();
    flow_start = env.table_.step_flow(kind, all_ranks, all_lanes, profile_of[kind], bursts,
                                      data_latency, 16'hFFFF, 9'h000, index);
    if (kind == STEP_WR_EYE) begin
      vref_set_entry = env.table_.vref_set_flow(all_lanes);
      set_vref_entry(vref_set_entry);
    end
    env.table_.load(env.apb);
    eye_index = index;

    // the prediction only sizes the abort point, the live set stays
    env.ref_.save_live();
    predict(kind, all_ranks, all_lanes, index, outcome);
    env.ref_.restore_live();
    reload_forgetting_lanes();
    frames = (kind == STEP_WR_EYE) ? 200 : env.step_points[index*MAX_RANKS] * bursts;
    trigger = rand_range(2, max_int(3, frames - 2));
    outcome.passed = 1'b0;
    outcome.cause = by_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW;
    outcomes.push_back(outcome);
    plan_flow(flow_start, outcomes, 1'b1);
    env.start_sequence(flow_start);
    while (env.sb.read_frames_in_step < trigger && !env.vif.intr[INTR_SEQ_DONE]
           && !env.vif.intr[INTR_SEQ_ERROR])
      env.wait_cycles(1);
    tb_log::info($sformatf(
                 "abort of kind %0d after %0d step frames, by %s",
                 kind,
                 env.sb.read_frames_in_step,
                 by_switch ? "a switch" : "firmware"
                 ));
    if (by_switch) begin
      env.ctrl.force_fsp = (old_fsp + 1) % NUM_FSP;
      env.ctrl.force_ctrlupd = 1'b1;
    end else begin
      env.apb.write_ok(REG_CTRL, 32'h2);
    end
    env.wait_sequence_end(done, failed);
    tb_log::check(failed && !done, $sformatf(
                  "abort of kind %0d did not end the sequence with SEQ_ERROR", kind));
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == outcome.cause && value[14:8] == index, $sformatf(
                  "ERR_INFO 0x%08h after an abort of kind %0d, expected cause %0d entry %0d",
                  value,
                  kind,
                  outcome.cause,
                  index
                  ));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[2], "STATUS.aborted not set");
    if (!by_switch) check_all_ports($sformatf("after the abort of kind %0d", kind));
    if (by_switch) begin
      env.wait_cycles(200);
      check_all_ports($sformatf("after the abort of kind %0d and its switch", kind));
      env.apb.read_ok(REG_FSP_STATUS, value);
      tb_log::info($sformatf("after the switch: FSP_STATUS 0x%08h", value));
      tb_log::check(env.ctrl.live_fsp != old_fsp, "set-point switch not acknowledged");
      tb_log::check(env.sb.ctrlupd_ack_cycle > env.sb.trn_req_fall_cycle, $sformatf(
                    "o_ctrlupd_ack at cycle %0d before o_trn_req fell at %0d",
                    env.sb.ctrlupd_ack_cycle,
                    env.sb.trn_req_fall_cycle
                    ));
    end
  endtask

  // TRAINING TARGET
  // One set point from reset: every step on both ranks and all lanes with
  // the default profiles, counted from START to SEQ_DONE, then traffic.
  task test_train_all();
    logic [31:0] cycles;
    setup_training(1);
    train_all(all_ranks, all_lanes, cycles);
    $display("TRAINING CYCLES %0d", cycles);
    check_recommended_passes("training of one set point");
    tb_log::check(cycles > 0 && cycles <= 1_500_000, $sformatf(
                  "training took %0d cycles, the limit is 1500000", cycles));
    live_traffic(40000);
    tb_log::check(
        env.live_writes > 1000 && env.sb.live_beats_checked > 1000, $sformatf(
        "traffic: %0d writes, %0d read beats checked", env.live_writes, env.sb.live_beats_checked));
  endtask

  task train_all(int rank_mask, int lane_mask, output logic [31:0] cycles);
    int kinds[6] = '{STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE, STEP_WR_EYE};
    step_outcome_t outcomes[$];
    step_outcome_t outcome;
    eye_result_t read_result;
    eye_result_t write_result;
    level_result_t levels[int];
    bit done;
    bit failed;
    env.table_.clear();
    flow_start = env.table_.train_all_flow(
        rank_mask,
        lane_mask,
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
    env.ref_.op_wvref = env.ref_.live_wvref;
    foreach (kinds[n]) begin
      predict(kinds[n], rank_mask, lane_mask, step_index[n], outcome);
      outcomes.push_back(outcome);
      if (kinds[n] == STEP_RD_EYE) read_result = eye;
      else if (kinds[n] == STEP_WR_EYE) write_result = eye;
      else levels[kinds[n]] = level;
      if (!outcome.passed) break;
    end
    env.ref_.op_override = 1'b1;
    plan_flow(flow_start, outcomes, 1'b0);
    env.start_sequence(flow_start);
    env.wait_sequence_end(done, failed, 1_600_000);
    env.apb.read_ok(REG_TRAIN_CYCLES, cycles);
    tb_log::check(
        abs_int(int'(cycles) - int'(env.end_cycle - env.start_cycle)) < 200, $sformatf(
        "TRAIN_CYCLES %0d, testbench counted about %0d", cycles, env.end_cycle - env.start_cycle));
    eye_index = outcomes[$].index;
    check_end(outcomes[$], done, failed);
    foreach (outcomes[n]) begin
      if (!outcomes[n].passed) break;
      case (outcomes[n].kind)
        STEP_RD_EYE: begin
          env.check_eye_results(read_result, rank_mask, lane_mask, 1'b0);
          env.adopt_codes(read_result, lane_mask);
        end
        STEP_WR_EYE: check_write_eye(write_result, rank_mask, lane_mask);
        default: check_level(outcomes[n].kind, rank_mask, lane_mask, levels[outcomes[n].kind]);
      endcase
    end
    check_all_ports("after training");
  endtask

  // TRAFFIC
  // Controller reads and writes on trained lanes, then a read of every
  // written address. The scoreboard checks every byte of every live read.
  task live_traffic(int cycles);
    int written[$];
    int unsigned beats_before = env.sb.live_beats_checked;
    env.ctrl.traffic_percent = 30;
    repeat (cycles) begin
      env.wait_cycles(1);
      if (bus_quiet() && $urandom_range(0, 99) < 20) begin
        int channel = rand_range(0, NUM_CHANNELS - 1);
        int r = rand_range(0, build.num_ranks - 1);
        int bank = rand_range(0, 7);
        int column = rand_range(0, 63);
        if (env.ctrl.trained[r][2*channel] && env.ctrl.trained[r][2*channel+1] && env.phy.writable(
                r, channel
            ) && !env.dram[r].in_training(
                channel
            )) begin
          env.live_write(r, channel, bank, column);
          written.push_back(((r * NUM_CHANNELS + channel) * 8 + bank) * 64 + column);
        end
      end
    end
    env.ctrl.traffic_percent = 0;
    foreach (written[n]) begin
      int address = written[n];
      int column = address % 64;
      int bank = (address / 64) % 8;
      int channel = (address / 512) % NUM_CHANNELS;
      int r = address / (512 * NUM_CHANNELS);
      while (!bus_quiet()) env.wait_cycles(1);
      begin
        dram_reply_t reply = env.dram[r].command(channel, lp5x_rd(bank, column));
        env.phy.burst(env.cycle, r, channel, reply, 1'b1);
      end
      env.wait_cycles(1);
    end
    env.wait_cycles(100);
    tb_log::check(written.size() == 0 || env.sb.live_beats_checked > beats_before, $sformatf(
                  "%0d writes but no live read was checked", written.size()));
    tb_log::info($sformatf(
                 "traffic: %0d writes read back, %0d live beats checked in all",
                 written.size(),
                 env.sb.live_beats_checked
                 ));
  endtask

  function bit bus_quiet();
    return !(env.vif.trn_req || env.vif.trn_gnt || env.vif.phyupd_req || env.vif.phyupd_ack
             || env.vif.ctrlupd_req || env.vif.lp_req || env.vif.lp_ack);
  endfunction

  // STRESS
  // Read-eye rounds, the new steps one by one and the whole chain, with
  // random controller activity and random resets between them
  task test_stress_all();
    bit aborted;
    eye_result_t expected;
    step_outcome_t outcome;
    logic [31:0] cycles;
    setup_training(1);
    for (int round = 0; round < 8; round++) begin
      int choice = rand_range(0, 8);
      tb_log::info($sformatf("stress round %0d: sequence %0d", round, choice));
      env.ctrl.traffic_percent = 0;
      random_controller(1'b0);
      case (choice)
        0: begin
          env.phy.gate_check = 1'b0;
          env.phy.latency_check = 1'b0;
          random_read_eye(rand_range(0, 3));
        end
        1: begin
          // the eyes settle against the profile that will sweep them
          env.program_profile(0, default_profile());
          default_eyes(1);
          env.phy.gate_check = 1'b0;
          env.phy.latency_check = 1'b0;
          abort_mid_eye(1'b0, aborted);
          resume_after_abort();
        end
        2: begin
          // A failed step reloads the live set point (Specification,
          // Reload), whose rows may have been trained on earlier eyes, so
          // the lanes it moves are no longer read.
          int code[MAX_RANKS][NUM_PINS] = env.ref_.live_code;
          int write_code[MAX_RANKS][NUM_PINS] = env.ref_.live_wr_code;
          int vref[MAX_RANKS][NUM_LANES] = env.ref_.live_vref;
          int gate[MAX_RANKS][NUM_LANES] = env.ref_.live_gate;
          int latency[MAX_RANKS][NUM_LANES] = env.ref_.live_lat;
          env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
          env.phy.jitter = rand_range(0, 2);
          run_step(rand_range(STEP_CA_TRAIN, STEP_RD_LAT), all_ranks, rand_range(1, 255), outcome);
          if (!outcome.passed) forget_moved_lanes(code, write_code, vref, gate, latency);
          // Gate and latency are not trained for the new timing on every lane
          env.phy.gate_check = 1'b0;
          env.phy.latency_check = 1'b0;
        end
        3: begin
          env.program_profile(0, default_profile());
          env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
          default_eyes(1);
          default_write_eyes(env.profiles[PROFILE_WR_EYE]);
          train_all(all_ranks, all_lanes, cycles);
          live_traffic(5000);
        end
        4: begin
          env.program_profile(0, default_profile());
          default_eyes(1);
          env.phy.gate_check = 1'b0;
          env.phy.latency_check = 1'b0;
          run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
          abort_step(rand_range(0, 1) ? STEP_WR_EYE : rand_range(STEP_CA_TRAIN, STEP_RD_LAT),
                     rand_range(0, 1));
        end
        5: begin
          env.program_profile(0, default_profile());
          default_eyes(1);
          env.phy.gate_check = 1'b0;
          env.phy.latency_check = 1'b0;
          run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
          default_write_eyes(env.profiles[PROFILE_WR_EYE]);
          run_step(STEP_WR_EYE, all_ranks, rand_range(1, 255), outcome);
          live_traffic(3000);
        end
        6: begin
          env.program_profile(0, default_profile());
          default_eyes(1);
          env.phy.gate_check = 1'b0;
          env.phy.latency_check = 1'b0;
          abort_mid_eye(1'b1, aborted);
        end
        8: begin
          // set points: SAVE, switches, collapse and restore
          env.phy.gate_check = 1'b0;
          env.phy.latency_check = 1'b0;
          fsp_tests::stress_round(env);
        end
        default: begin
          env.apb.stop_clock();
          env.ctrl.traffic_percent = 50;
          env.wait_cycles(10000);
          env.apb.start_clock();
        end
      endcase
      random_controller(1'b1);
      env.ctrl.traffic_percent = 30;
      env.wait_cycles(rand_range(2000, 8000));
      env.ctrl.traffic_percent = 0;
      env.ctrl.switch_percent  = 0;
      env.wait_cycles(200);
      case (rand_range(
          0, 2
      ))
        0: begin
          // A core reset while a collapse-depth request is acknowledged is a
          // power collapse, which sequence 8 covers. Low power is let go
          // first, so this reset restores nothing.
          tb_log::info($sformatf(
                       "stress round %0d: core reset, i_lp_req %0b o_lp_ack %0b i_lp_wakeup %0d",
                       round,
                       env.vif.lp_req,
                       env.vif.lp_ack,
                       env.vif.lp_wakeup
                       ));
          env.ctrl.lp_interval = 0;
          env.ctrl.lp_timer = -1;
          while (env.vif.lp_req || env.vif.lp_ack) env.wait_cycles(1);
          env.core_reset(rand_range(12, 60));
          env.wait_cycles(40);
          check_reset_registers("stress core reset");
          check_all_ports("after a stress core reset");
          env.init_block();
          env.program_profile(PROFILE_SWEEP, sweep_profile());
          env.program_profile(PROFILE_LATENCY, latency_profile());
          env.program_profile(PROFILE_WR_EYE, default_profile());
          env.program_profile(0, default_profile());
          env.apb.write_ok(REG_FIXED_CFG, 32'h0000_FFFF);
          forget_training();
        end
        1: begin
          env.apb.reset(rand_range(4, 12));
          env.apb.read_expect(REG_ID, THN_ID_VALUE, "ID after a stress APB reset");
        end
        default: ;
      endcase
    end
  endtask
endclass
