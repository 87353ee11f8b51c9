// COVERAGE CLOSURE TESTS

class cover_tests extends close_tests;
  int step_pattern;
  int ca_pattern = PAT_ADDRESS;  // pattern field of CA-training steps
  logic [30:0] seeds[NUM_LANES];
  logic [15:0] fixed_pattern;
  logic [8:0] fixed_invert;

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"cover_steps", "cover_ca_patterns", "cover_handshakes", "cover_track"};
  endfunction

  static task run(tb_env env, string name);
    cover_tests tests = new(env);
    case (name)
      "cover_steps": tests.test_cover_steps();
      "cover_ca_patterns": tests.test_cover_ca_patterns();
      "cover_handshakes": tests.test_cover_handshakes();
      "cover_track": tests.test_cover_track();
      default: tb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // PATTERN DATA
  // First beat of a point for one lane, as the specification's generator
  // gives it with DMI mode 0
  function lane_data_t first_beat(int pattern, int lane);
    lane_data_t data = '0;
    int length;
    int tap;
    logic [30:0] state;
    case (pattern)
      PAT_PRBS7: begin
        length = 7;
        tap = 6;
      end
      PAT_PRBS15: begin
        length = 15;
        tap = 14;
      end
      PAT_PRBS23: begin
        length = 23;
        tap = 18;
      end
      default: begin
        length = 31;
        tap = 28;
      end
    endcase
    state = seeds[lane] & ((31'd1 << length) - 1);
    if (state == 0) state = 1;
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        int index = ui * PINS_PER_LANE + pin;
        case (pattern)
          PAT_WALK1: data[index] = (ui == pin);
          PAT_WALK0: data[index] = (ui != pin);
          PAT_FIXED: data[index] = fixed_pattern[ui] ^ fixed_invert[pin];
          default: begin
            bit out = state[length-1];
            state = ((state << 1) | 31'(out ^ state[tap-1])) & ((31'd1 << length) - 1);
            data[index] = out;
          end
        endcase
      end
    end
    return data;
  endfunction

  // The array word that the read steps of a pattern other than RDC read,
  // as the controller would have written it before training
  function void store_pattern(int pattern);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int side = 0; side < 2; side++) begin
          lane_data_t beat = first_beat(pattern, 2 * channel + side);
          env.dram[r].store(channel, side, 0, 0, beat, beat);
        end
      end
    end
  endfunction

  task program_seeds();
    foreach (seeds[lane]) begin
      seeds[lane] = 31'($urandom);
      env.apb.write_ok(12'(REG_PRBS_SEED0 + 4 * lane), {1'b0, seeds[lane]});
    end
  endtask

  static function logic [15:0] toggling_word();
    logic [15:0] word = 16'($urandom);
    while (word == 16'h0000 || word == 16'hFFFF) word = 16'($urandom);
    return word;
  endfunction

  // STEP HOOKS
  virtual task patch_step(int kind, int index);
    if (kind == STEP_CA_TRAIN) begin
      env.table_.entries[index].pattern = 4'(ca_pattern);
      return;
    end
    env.table_.entries[index].pattern = 4'(step_pattern);
    if (kind inside {STEP_GATE, STEP_RD_LAT, STEP_RD_EYE}) begin
      env.table_.entries[index].frame = (step_pattern == PAT_RDC) ? lp5x_rdc() : lp5x_rd(0, 0);
      if (step_pattern != PAT_RDC) store_pattern(step_pattern);
    end
  endtask

  // A leveling capture shows one level on every pin and UI, so only a
  // pattern whose beat is all ones can raise the level. With PRBS or a
  // walking pattern no coarse edge exists, and the first rank fails with
  // NO_WINDOW on pin 9l of the lowest lane before any fine point.
  virtual function void predict(int kind, int rank_mask, int lane_mask, int index,
                                output step_outcome_t outcome);
    int first_rank = -1;
    int first_lane = 0;
    if (kind != STEP_WCK_LVL || step_pattern inside {PAT_RDC, PAT_FIXED}) begin
      super.predict(kind, rank_mask, lane_mask, index, outcome);
      return;
    end
    // the reference commits what it predicts, which this step must not
    env.ref_.save_live();
    super.predict(kind, rank_mask, lane_mask, index, outcome);
    env.ref_.restore_live();
    for (int r = build.num_ranks - 1; r >= 0; r--) if (rank_mask[r]) first_rank = r;
    while (!lane_mask[first_lane]) first_lane++;
    outcome.passed = 1'b0;
    outcome.cause = CAUSE_NO_WINDOW;
    outcome.error_pin = first_lane * PINS_PER_LANE;
    foreach (outcome.ran_rank[r]) begin
      outcome.ran_rank[r]  = (r == first_rank);
      outcome.committed[r] = 1'b0;
      level.committed[r]   = 1'b0;
    end
    if (first_rank >= 0)
      env.step_points[index*MAX_RANKS+first_rank] = env.profiles[profile_of[kind]].delay_count;
  endfunction

  // PROFILES
  // Four short sweeps per step kind, one row of Vref or three
  function profile_cfg_t cover_profile(int kind, int index);
    profile_cfg_t profile = default_profile();
    int delay_start[4] = '{0, 0, 0, 4};
    int delay_step[4] = '{8, 8, 6, 8};
    int delay_count[4] = '{16, 16, 21, 15};
    int vref_start[4] = '{64, 62, 64, 63};
    int vref_step[4] = '{0, 2, 0, 1};
    int vref_count[4] = '{1, 3, 1, 3};
    case (kind)
      STEP_RD_EYE, STEP_WR_EYE: begin
        profile.delay_start = delay_start[index];
        profile.delay_step  = delay_step[index];
        profile.delay_count = delay_count[index];
        profile.vref_start  = vref_start[index];
        profile.vref_step   = vref_step[index];
        profile.vref_count  = vref_count[index];
      end
      STEP_RD_LAT: begin
        profile = latency_profile();
        if (index[0]) begin
          profile.delay_start = 2;
          profile.delay_step  = 5;
          profile.delay_count = 12;
        end
      end
      default: begin
        profile = sweep_profile();
        if (index[0]) begin
          profile.delay_start = 8;
          profile.delay_step  = 24;
          profile.delay_count = 20;
        end
      end
    endcase
    return profile;
  endfunction

  // Pattern registers of one step. A leveling step expects all ones, so
  // its RDC and fixed patterns are 0xFFFF. The other read steps write the
  // same RDC pattern into the DRAM, and the write eye needs a pattern that
  // toggles, because the PHY model samples a static pin right at any code.
  task program_patterns(int kind, int pattern);
    bit all_ones = (kind inside {STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT});
    if (pattern == PAT_RDC) begin
      if (all_ones) env.program_rdc(16'hFFFF, 9'h000);
      else env.program_rdc(toggling_word(), 9'($urandom));
    end
    fixed_pattern = (kind == STEP_WCK_LVL) ? 16'hFFFF : toggling_word();
    fixed_invert  = (kind == STEP_WCK_LVL) ? 9'h000 : 9'($urandom);
    env.apb.write_ok(REG_FIXED_CFG, {7'b0, fixed_invert, fixed_pattern});
  endtask

  function int lane_choice(int size);
    int mask;
    case (size)
      0: return 1 << rand_range(0, NUM_LANES - 1);
      1: begin
        do mask = rand_range(1, 254); while ($countones(mask) < 2);
        return mask;
      end
      default: return all_lanes;
    endcase
  endfunction

  // STEP CONFIGURATIONS
  // Every search kind with every pattern that is defined for it, each
  // profile index, each rank alone and both, and one, some and all lanes,
  // in a random order. Every step is predicted by the reference model and
  // its codes are checked at the ports and in the RES registers.
  task test_cover_steps();
    typedef struct {
      int kind;
      int pattern;
      int profile;
      int rank_mask;
      int lane_size;
    } cover_step_t;
    int kinds[5] = '{STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_RD_EYE, STEP_WR_EYE};
    int patterns[8] = '{
        PAT_RDC, PAT_PRBS7, PAT_PRBS15, PAT_PRBS23, PAT_PRBS31, PAT_WALK1, PAT_WALK0, PAT_FIXED
    };
    int rank_masks[3] = '{1, 2, 3};
    cover_step_t plan[$];
    step_outcome_t outcome;
    int passed = 0;

    setup_training(0);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    program_seeds();

    // eyes near Vref 64, so one row of Vref finds them
    tb_log::check(env.ref_.draw_settled(0, 120, 22, 30, 62, 66, cover_profile(STEP_RD_EYE, 0),
                                        all_ranks, all_lanes, 1'b0) > 0, "read eyes not settled");
    tb_log::check(env.ref_.draw_settled(0, 120, 22, 30, 62, 66, cover_profile(STEP_WR_EYE, 0),
                                        all_ranks, all_lanes, 1'b1) > 0, "write eyes not settled");
    forget_training();

    // read codes first, for the write eye and the array reads
    step_pattern = PAT_RDC;
    profile_of[STEP_RD_EYE] = 0;
    program_patterns(STEP_RD_EYE, PAT_RDC);
    env.program_profile(0, cover_profile(STEP_RD_EYE, 0));
    bursts = 3;
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    tb_log::check(outcome.passed, "the reference expected the first read eye to pass");

    foreach (kinds[k]) begin
      foreach (patterns[n]) begin
        cover_step_t item;
        item.kind = kinds[k];
        item.pattern = patterns[n];
        item.profile = (n + k) % NUM_PROFILES;
        item.rank_mask = (build.num_ranks > 1) ? rank_masks[(n+k)%3] : 1;
        item.lane_size = (n + 2 * k) % 3;
        plan.push_back(item);
      end
    end
    for (int n = 0; n < NUM_PROFILES; n++) begin
      cover_step_t item;
      item.kind = STEP_CA_TRAIN;
      item.pattern = PAT_ADDRESS;
      item.profile = n;
      item.rank_mask = (build.num_ranks > 1) ? rank_masks[n%3] : 1;
      item.lane_size = n % 3;
      plan.push_back(item);
    end
    plan.shuffle();

    foreach (plan[n]) begin
      int kind = plan[n].kind;
      int lane_mask = lane_choice(plan[n].lane_size);
      bit array_read = kind inside {STEP_GATE, STEP_RD_LAT, STEP_RD_EYE}
          && plan[n].pattern != PAT_RDC;
      tb_log::info($sformatf(
                   "cover step %0d: kind %0d pattern %0d profile %0d ranks %b lanes %b",
                   n,
                   kind,
                   plan[n].pattern,
                   plan[n].profile,
                   plan[n].rank_mask,
                   lane_mask
                   ));
      step_pattern = plan[n].pattern;
      program_patterns(kind, plan[n].pattern);
      profile_of[kind] = plan[n].profile;
      env.program_profile(plan[n].profile, cover_profile(kind, plan[n].profile));
      // one burst of a walking or PRBS pattern matches the one array word
      bursts = (array_read && plan[n].pattern != PAT_FIXED) ? 1 : 3;
      env.phy.latency_check = (kind == STEP_RD_LAT);
      run_step(kind, plan[n].rank_mask, lane_mask, outcome);
      env.phy.latency_check = 1'b0;
      if (outcome.passed) passed++;
    end
    $display("COVER STEPS %0d of %0d passed", passed, plan.size());
    full_sweep_eye();
  endtask

  // CA TRAINING WITH EVERY PATTERN FIELD
  // A CA-training step sends the address pattern whatever its pattern
  // field, so every value trains the codes of the reference model, which
  // ignores the field, without a step error. Each value runs on newly drawn
  // CA timing, so stale codes cannot pass, and an address-pattern step on
  // the same timing must then give exactly the same codes.
  task test_cover_ca_patterns();
    int values[$] = '{
        PAT_RDC, PAT_PRBS7, PAT_PRBS15, PAT_PRBS23, PAT_PRBS31, PAT_WALK1, PAT_WALK0, PAT_FIXED
    };
    int codes[MAX_RANKS][NUM_CHANNELS];
    step_outcome_t outcome;
    int matched = 0;

    setup_training(0);
    program_seeds();
    env.program_rdc(toggling_word(), 9'($urandom));
    env.apb.write_ok(REG_FIXED_CFG, {7'b0, 9'($urandom), toggling_word()});
    for (int value = PAT_ADDRESS + 1; value < 16; value++) values.push_back(value);
    values.shuffle();

    foreach (values[n]) begin
      int lane_mask = n[0] ? lane_choice(1) : all_lanes;
      int bad = 0;
      env.phy.randomize_timing(24, 480, 40, 440, 24, 400, 6, 44);
      bursts = rand_range(1, 4);

      // the pattern under test
      tb_log::info($sformatf("CA training with pattern field %0d, lanes %b, bursts %0d",
                             values[n], lane_mask, bursts));
      ca_pattern = values[n];
      run_step(STEP_CA_TRAIN, all_ranks, lane_mask, outcome);
      tb_log::check(outcome.passed, $sformatf(
                    "the reference expected CA training with pattern field %0d to pass", values[n]));
      foreach (codes[r, c]) codes[r][c] = env.vif.ca_code[r][c];

      // the same timing with the address pattern
      ca_pattern = PAT_ADDRESS;
      run_step(STEP_CA_TRAIN, all_ranks, lane_mask, outcome);
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (env.vif.ca_code[r][c] == codes[r][c]) continue;
          bad++;
          tb_log::error($sformatf(
                        "pattern field %0d: rank %0d channel %0d CA code %0d, address pattern %0d",
                        values[n],
                        r,
                        c,
                        codes[r][c],
                        env.vif.ca_code[r][c]
                        ));
        end
      end
      if (bad == 0) matched++;
    end
    $display("CA PATTERNS %0d of %0d pattern fields trained the address-pattern codes", matched,
             values.size());
  endtask

  // An eye wider than the whole sweep: every pin passes from d_0 to
  // d_last, so both edges are the sweep ends
  task full_sweep_eye();
    step_outcome_t outcome;
    profile_cfg_t profile = default_profile();
    int lane = rand_range(0, NUM_LANES - 1);
    int vref = env.phy.vref_best[0][lane];
    int left = 0;
    int right = 1023;
    int last;
    for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++) begin
      left  = max_int(left, env.phy.left_edge(0, p, vref));
      right = min_int(right, env.phy.right_edge(0, p, vref));
    end
    profile.delay_start = left + 2;
    profile.delay_step = 2;
    profile.delay_count = min_int(32, (right - 2 - profile.delay_start) / 2 + 1);
    profile.vref_start = vref;
    profile.vref_step = 0;
    profile.vref_count = 1;
    profile.min_margin = 4;
    last = profile.delay_start + 2 * (profile.delay_count - 1);
    tb_log::info($sformatf(
                 "full-sweep eye: lane %0d Vref %0d, eye %0d to %0d, sweep %0d to %0d",
                 lane,
                 vref,
                 left,
                 right,
                 profile.delay_start,
                 last
                 ));
    step_pattern = PAT_RDC;
    program_patterns(STEP_RD_EYE, PAT_RDC);
    profile_of[STEP_RD_EYE] = 0;
    env.program_profile(0, profile);
    bursts = 3;
    run_step(STEP_RD_EYE, 1, 1 << lane, outcome);
    tb_log::check(outcome.passed, "the reference expected the full-sweep eye to pass");
    for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++) begin
      tb_log::check(eye.left[0][p] == profile.delay_start && eye.right[0][p] == last, $sformatf(
                    "pin %0d: reference edges %0d and %0d, sweep %0d to %0d",
                    p,
                    eye.left[0][p],
                    eye.right[0][p],
                    profile.delay_start,
                    last
                    ));
    end
  endtask

  // TRACKING SET-UP
  // Oscillator tracking of the read codes on both builds, rounds every
  // 4,096 cycles
  task start_oscillators();
    osc_interval = 4096;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ref_.follow_oscillators(1'b0, osc_threshold);
    program_tracking(1'b0, 1'b1, 1'b0);
    env.ctrl.traffic_percent = 30;
    wait_osc_rounds(1);
  endtask

  // A delay change of every read pin, which the DQO counts see
  function void shift_read_delays(int steps);
    foreach (env.drift.rd_offset[r, p]) env.drift.rd_offset[r][p] += steps * DRIFT_FRAC;
    env.drift.recompute();
  endfunction

  typedef enum {
    PORT_LP_REQ,
    PORT_LP_ACK,
    PORT_PHYUPD_ACK,
    PORT_CTRLUPD_REQ
  } port_e;

  function bit port_high(port_e port);
    case (port)
      PORT_LP_REQ: return env.vif.lp_req === 1'b1;
      PORT_LP_ACK: return env.vif.lp_ack === 1'b1;
      PORT_PHYUPD_ACK: return env.vif.phyupd_ack === 1'b1;
      default: return env.vif.ctrlupd_req === 1'b1;
    endcase
  endfunction

  task wait_until(string what, longint timeout, port_e port);
    longint limit = env.cycle + timeout;
    while (env.cycle < limit && !port_high(port)) env.wait_cycles(1);
    tb_log::check(port_high(port), $sformatf("%s not seen within %0d cycles", what, timeout));
  endtask

  // A PHY-update request held by the controller, raised outside a borrow
  task held_phyupd_request(string what);
    longint limit;
    env.ctrl.phyupd_hold = 1'b1;
    shift_read_delays(2);
    limit = env.cycle + 3 * osc_interval + upd_age;
    while (env.cycle < limit && !(env.vif.phyupd_req && !env.vif.trn_req && !env.vif.trn_gnt))
      env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_req, $sformatf("%s: the owed steps raised no PHY update", what));
    env.ctrl.traffic_percent = 0;
  endtask

  // HANDSHAKES
  task test_cover_handshakes();
    eye_result_t expected;
    longint limit;
    longint ack_fall;
    logic [31:0] value;
    bit requested = 1'b0;
    setup_tracking_env();
    default_eyes(1);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    start_oscillators();

    // A window bound below 4 cycles: CFG_ERROR in place of the request
    env.apb.write_ok(REG_UPD_BOUND, 32'h0808_0803);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    shift_read_delays(2);
    limit = env.cycle + 3 * osc_interval + upd_age;
    while (env.cycle < limit && !env.vif.intr[INTR_CFG_ERROR]) begin
      if (env.vif.phyupd_req) requested = 1'b1;
      env.wait_cycles(1);
    end
    tb_log::check(env.vif.intr[INTR_CFG_ERROR], "no CFG_ERROR with a window bound of 3 cycles");
    tb_log::check(!requested, "PHY update requested with a window bound of 3 cycles");
    env.wait_cycles(2 * upd_age);
    tb_log::check(!env.vif.phyupd_req, "PHY update requested after CFG_ERROR");
    // the bound takes effect once no sub-sequence runs
    env.apb.write_ok(REG_UPD_BOUND, 32'h0808_0808);
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    env.wait_cycles(8);
    env.apb.write_ok(REG_INTR_STATE, 32'(1 << INTR_CFG_ERROR));
    limit = env.cycle + upd_age + 2000;
    while (env.cycle < limit && !env.vif.phyupd_req) env.wait_cycles(1);
    tb_log::check(env.vif.phyupd_req, "no PHY update once the window bound is 8 again");
    env.wait_cycles(200);
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(!value[INTR_CFG_ERROR], $sformatf(
                  "CFG_ERROR set again with a legal bound, INTR_STATE 0x%02h", value));

    // Low-power request while the PHY update waits, then its grant
    held_phyupd_request("low power");
    env.ctrl.force_wakeup = 0;
    env.ctrl.force_lp = 1'b1;
    wait_until("i_lp_req", 2000, PORT_LP_REQ);
    tb_log::check(env.vif.phyupd_req, "o_phyupd_req dropped before the low-power request");
    env.wait_cycles(200);
    tb_log::check(!env.vif.lp_ack, "low power acknowledged while a PHY update is requested");
    env.ctrl.force_phyupd = 1'b1;
    limit = env.cycle + 2000;
    while (env.cycle < limit && (env.vif.phyupd_req || env.vif.phyupd_ack)) env.wait_cycles(1);
    ack_fall = env.cycle;
    tb_log::check(!env.vif.phyupd_req, "PHY update under the low-power request did not end");
    wait_until("o_lp_ack after the PHY update", 3000, PORT_LP_ACK);
    tb_log::info($sformatf(
                 "low power acknowledged %0d cycles after the PHY update", env.cycle - ack_fall));
    limit = env.cycle + 2000;
    while (env.cycle < limit && (env.vif.lp_req || env.vif.lp_ack)) env.wait_cycles(1);
    env.ctrl.phyupd_hold = 1'b0;
    env.ctrl.traffic_percent = 30;
    env.wait_cycles(osc_interval);

    // Controller updates raised inside an open PHY-update window, for the
    // live set point and then as a switch with a low-power request under it
    for (int target = 0; target < 2; target++) begin
      held_phyupd_request("controller update in the window");
      env.ctrl.force_phyupd = 1'b1;
      wait_until("the PHY-update grant", 2000, PORT_PHYUPD_ACK);
      env.ctrl.offer_in_phyupd = 1'b1;
      env.ctrl.force_fsp = (env.ctrl.live_fsp + target) % NUM_FSP;
      env.ctrl.force_ctrlupd = 1'b1;
      wait_until("i_ctrlupd_req", 20, PORT_CTRLUPD_REQ);
      tb_log::check(env.vif.phyupd_ack, "i_phyupd_ack dropped before the controller update");
      limit = env.cycle + 100;
      ack_fall = -1;
      while (env.cycle < limit && !env.vif.ctrlupd_ack) begin
        if (!env.vif.phyupd_ack && ack_fall < 0) ack_fall = env.cycle;
        env.wait_cycles(1);
      end
      if (ack_fall < 0 && !env.vif.phyupd_ack) ack_fall = env.cycle;
      env.ctrl.offer_in_phyupd = 1'b0;
      tb_log::check(env.vif.ctrlupd_ack && ack_fall >= 0, $sformatf(
                    "controller update in the window: o_ctrlupd_ack %0b, i_phyupd_ack fell at %0d",
                    env.vif.ctrlupd_ack,
                    ack_fall
                    ));
      if (target == 1) begin
        env.ctrl.lp_in_ctrlupd = 1'b1;
        env.ctrl.force_wakeup = 0;
        env.ctrl.force_lp = 1'b1;
        wait_until("i_lp_req during the switch", 20, PORT_LP_REQ);
        env.ctrl.lp_in_ctrlupd = 1'b0;
        tb_log::check(env.vif.ctrlupd_ack, "the switch ended before the low-power request");
      end
      limit = env.cycle + 400;
      while (env.cycle < limit && env.vif.ctrlupd_req) env.wait_cycles(1);
      tb_log::check(!env.vif.ctrlupd_req, "controller update in the window did not end");
      if (target == 1) begin
        wait_until("o_lp_ack after the switch", 3000, PORT_LP_ACK);
        env.apb.read_ok(REG_INTR_STATE, value);
        tb_log::check(value[INTR_FSP_UNTRAINED], "switch to an untrained set point without FSP_UNTRAINED");
      end
      env.ctrl.phyupd_hold = 1'b0;
      env.ctrl.traffic_percent = 30;
      env.wait_cycles(osc_interval);
    end
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed around the collisions");
  endtask

  // OSCILLATOR THRESHOLDS AND GUARD BAND
  // Waits until no oscillator step of the reference is in flight
  task wait_steps_done(string what);
    longint limit = env.cycle + 6 * osc_interval;
    bit busy = 1'b1;
    while (env.cycle < limit && busy) begin
      env.wait_cycles(64);
      busy = 1'b0;
      for (int r = 0; r < build.num_ranks; r++)
      for (int l = 0; l < NUM_LANES; l++) if (env.ref_.osc_flight[r][l] != 0) busy = 1'b1;
    end
    tb_log::check(!busy, $sformatf("%s: oscillator steps still in flight", what));
  endtask

  // The next counts of one kind of oscillator (0 DQI, 1 DQO) lie the given
  // distance from the baselines the reference follows
  function void set_counts(int kind, int distance);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int l = 2 * c + kind;
        tb_log::check(env.ref_.osc_known[r][l] && env.ref_.osc_valid[r][l], $sformatf(
                      "rank %0d lane %0d: baseline not known to the reference", r, l));
        env.drift.osc_base[r][c][kind] = env.ref_.osc_base[r][l] + distance;
      end
    end
  endfunction

  // One DQO count per oscillator at a distance from its baseline. RETRAIN
  // is set when the distance is more than the retrain threshold.
  task osc_phase(int step_threshold, int retrain_threshold_value, int distance);
    logic [31:0] value;
    bit event_expected = abs_int(distance) > retrain_threshold_value;
    wait_steps_done("before a threshold change");
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    osc_threshold = step_threshold;
    retrain_threshold = retrain_threshold_value;
    env.apb.write_ok(REG_OSC_THR, {4'b0, 12'(retrain_threshold), 8'b0, 8'(osc_threshold)});
    env.ref_.follow_oscillators(1'b0, osc_threshold);
    set_counts(1, distance);
    env.apb.write_ok(REG_INTR_STATE, 32'(1 << INTR_RETRAIN));
    wait_osc_rounds(2);
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::info($sformatf(
                 "count %0d from the baseline, step threshold %0d, retrain threshold %0d: INTR_STATE 0x%02h",
                 distance,
                 step_threshold,
                 retrain_threshold_value,
                 value
                 ));
    tb_log::check(value[INTR_RETRAIN] == event_expected, $sformatf(
                  "RETRAIN %0b for a count %0d from the baseline, retrain threshold %0d",
                  value[INTR_RETRAIN],
                  distance,
                  retrain_threshold_value
                  ));
  endtask

  // The guard band is set to the median of one kind of distance, so steps
  // meet it below, at and above the band
  task guard_at_median(bit write, bit right);
    int distances[$];
    logic [31:0] window;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(p)});
        env.apb.read_ok(write ? REG_RES_WR_WIN : REG_RES_RD_WIN, window);
        distances.push_back(right ? int'(window[14:8]) : int'(window[6:0]));
      end
    end
    distances.sort();
    guard = min_int(distances[distances.size()/2], 63);
    tb_log::info($sformatf(
                 "guard band %0d, %s %s distances %0d to %0d",
                 guard,
                 write ? "write" : "read",
                 right ? "right" : "left",
                 distances[0],
                 distances[$]
                 ));
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    program_tracking(1'b0, 1'b1, 1'b0);
  endtask

  // A DQI step in one direction: every write code moves one step when its
  // distance toward the step is above the guard band, and stays otherwise.
  // A dropped write step sets RETRAIN.
  task write_guard_phase(int direction);
    int distance[MAX_RANKS][NUM_PINS];
    code_set_t earlier_codes;
    logic [31:0] value;
    bit any_dropped = 1'b0;
    wait_steps_done("before a write step");
    guard_at_median(1'b1, direction > 0);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        logic [31:0] window;
        env.apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(p)});
        env.apb.read_ok(REG_RES_WR_WIN, window);
        distance[r][p] = (direction > 0) ? window[14:8] : window[6:0];
        if (distance[r][p] <= guard) any_dropped = 1'b1;
      end
    end
    earlier_codes = snapshot();
    env.apb.write_ok(REG_INTR_STATE, 32'(1 << INTR_RETRAIN));
    // a count below the baseline owes a step up
    set_counts(0, -direction * osc_threshold);
    wait_osc_rounds(2);
    env.wait_cycles(2 * upd_age + 500);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int moved = int'(env.vif.wr_code[r][p]) - int'(earlier_codes.wr_code[r][p]);
        int want = (distance[r][p] > guard) ? direction : 0;
        tb_log::check(moved == want, $sformatf(
                      "rank %0d pin %0d write code moved %0d, distance %0d, guard band %0d",
                      r,
                      p,
                      moved,
                      distance[r][p],
                      guard
                      ));
      end
    end
    env.apb.read_ok(REG_INTR_STATE, value);
    tb_log::check(value[INTR_RETRAIN] == any_dropped, $sformatf(
                  "RETRAIN %0b after write steps, dropped codes expected %0b",
                  value[INTR_RETRAIN],
                  any_dropped
                  ));

    // a band of 0 lets the dropped codes move, which ends the step
    guard = 0;
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    program_tracking(1'b0, 1'b1, 1'b0);
  endtask

  // A table entry written while the block may start a sub-sequence is
  // refused with PSLVERR, and then written again once the bus is free
  task load_entry_when_idle(int index);
    logic [127:0] bits = env.table_.entries[index];
    bit error = 1'b1;
    longint limit = env.cycle + 50_000;
    while (error && env.cycle < limit) begin
      while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
      error = 1'b0;
      for (int word = 0; word < 4 && !error; word++) begin
        env.apb.write(12'(REG_TABLE_BASE + 16 * index + 4 * word), bits[32*word+:32], error);
      end
    end
    tb_log::check(!error, $sformatf("table entry %0d not written", index));
  endtask

  // Re-measure entries with every pattern but the address pattern, each
  // profile index, each rank mask and one or some lanes, started by the
  // periodic timer. The tracking monitor checks every re-measure commit
  // against the reference.
  task remeasure_configurations();
    int patterns[8] = '{
        PAT_RDC, PAT_PRBS7, PAT_PRBS15, PAT_PRBS23, PAT_PRBS31, PAT_WALK1, PAT_WALK0, PAT_FIXED
    };
    int rank_masks[3] = '{1, 2, 3};
    tbl_entry_t original = env.table_.entries[flows.remeasure_eye];
    foreach (patterns[n]) begin
      tbl_entry_t entry = original;
      int lanes = lane_choice(n % 2);
      int unsigned started = env.monitor.plans_started.exists(flows.remeasure) ?
          env.monitor.plans_started[flows.remeasure] : 0;
      longint limit;
      program_nudge(0, 1);
      step_pattern = patterns[n];
      if (step_pattern == PAT_FIXED) begin
        fixed_pattern = toggling_word();
        fixed_invert  = 9'($urandom);
        env.apb.write_ok(REG_FIXED_CFG, {7'b0, fixed_invert, fixed_pattern});
      end
      if (step_pattern != PAT_RDC) store_pattern(step_pattern);
      entry.pattern = 4'(step_pattern);
      entry.frame = (step_pattern == PAT_RDC) ? lp5x_rdc() : lp5x_rd(0, 0);
      entry.bursts = (step_pattern inside {PAT_RDC, PAT_FIXED}) ? 4'd3 : 4'd1;
      entry.profile = 2'(n % NUM_PROFILES);
      entry.lane_mask = lane_mask_t'(lanes);
      entry.rank_mask = 2'((build.num_ranks > 1) ? rank_masks[n%3] : 1);
      env.table_.place(flows.remeasure_eye, entry);
      load_entry_when_idle(flows.remeasure_eye);
      env.ref_.remeasure_lanes = lanes;
      tb_log::info($sformatf(
                   "re-measure with pattern %0d profile %0d ranks %b lanes %b",
                   step_pattern,
                   entry.profile,
                   entry.rank_mask,
                   lanes
                   ));
      program_nudge(3000, 1);
      limit = env.cycle + 40_000;
      while (env.cycle < limit && env.monitor.plans_started[flows.remeasure] == started)
        env.wait_cycles(16);
      tb_log::check(env.monitor.plans_started[flows.remeasure] > started,
                    "no periodic re-measure started");
      while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    end
    program_nudge(0, 1);
    env.table_.place(flows.remeasure_eye, original);
    load_entry_when_idle(flows.remeasure_eye);
    env.ref_.remeasure_lanes = all_lanes;
  endtask

  task test_cover_track();
    step_outcome_t outcome;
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
    // the write eye left the DRAM's RDC pattern at 0xFFFF, and the
    // re-measures compare against RDC_CFG
    run_step(STEP_RD_EYE, all_ranks, all_lanes, outcome);
    program_seeds();
    foreach (env.drift.rd_coef[r, p]) env.drift.rd_coef[r][p] = 0;
    foreach (env.drift.wr_coef[r, p]) env.drift.wr_coef[r][p] = 0;
    build_tracking_table(1'b0);
    start_oscillators();
    remeasure_configurations();

    // counts against both thresholds, the retrain threshold also at and
    // below the step threshold
    osc_phase(8, 8, 8);
    osc_phase(8, 8, 9);
    osc_phase(8, 4, 4);
    osc_phase(8, 4, 6);
    osc_phase(8, 4, -8);
    osc_phase(8, 12, 12);
    osc_phase(8, 64, 0);

    // read steps down to the band, then write steps down and up to it
    wait_steps_done("before the read steps");
    guard_at_median(1'b0, 1'b0);
    set_counts(1, osc_threshold);
    wait_osc_rounds(2);
    env.wait_cycles(2 * upd_age + 500);
    write_guard_phase(-1);
    write_guard_phase(1);
    wait_osc_rounds(2);
    tb_log::check(env.sb.live_beats_bad == 0, "live reads failed during the threshold changes");
  endtask
endclass
