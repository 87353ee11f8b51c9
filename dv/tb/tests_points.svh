// EYE POINT TESTS

class points_tests extends review_tests;
  // points seen at the code ports, one per group of point frames
  point_log_t seen[$];
  bit points_watching;
  int points_entry;  // entry whose frames mark the points, -1 for eye_index
  bit points_write;  // trial codes on o_wr_code
  int points_lanes;
  int frames_in_point;
  code_set_t points_before;  // live codes when the watch began
  point_log_t points_listed[$];  // a re-measure's points, else the reference's of the step
  int scan_points;  // points of one scan of a re-measure, 0 in an eye step
  int unsigned point_errors;
  int unsigned between_errors;
  int unsigned between_cycles;

  function new(tb_env env);
    super.new(env);
  endfunction

  static function bit knows(string name);
    return name inside {"eye_points"};
  endfunction

  static task run(tb_env env, string name);
    points_tests tests = new(env);
    case (name)
      "eye_points": tests.test_eye_points();
      default: tb_log::error($sformatf("unknown points test %s", name));
    endcase
  endtask

  // WATCH
  task watch_points(int entry, bit write, int lane_mask, int scan = 0);
    scan_points = scan;
    points_entry = entry;
    points_write = write;
    points_lanes = lane_mask;
    frames_in_point = 0;
    seen.delete();
    points_before   = snapshot();
    points_watching = 1'b1;
    fork
      while (points_watching) begin
        env.wait_cycles(1);
        sample_point();
        if (env.vif.trn_req && env.vif.trn_gnt) check_between();
      end
    join_none
  endtask

  task stop_points();
    points_watching = 1'b0;
    env.wait_cycles(2);
  endtask

  function void point_error(string message);
    point_errors++;
    if (point_errors <= 8) tb_log::error(message);
    else tb_log::errors++;
  endfunction

  // A read frame of the watched entry, or its write frame in a write eye,
  // with the rank's CS bits. The first of each group of bursts opens a
  // point, and every frame of the point must show its codes.
  function void sample_point();
    tbl_entry_t entry;
    int index = (points_entry >= 0) ? points_entry : eye_index;
    int channel;
    int r = -1;
    int bursts;
    ca_frame_t frame;
    bit is_write;
    if (env.vif.trn_valid == '0) return;
    entry   = env.table_.entries[index];
    bursts  = (entry.bursts == 0) ? 1 : entry.bursts;
    channel = scoreboard::first_channel(env.vif.trn_valid);
    frame   = env.vif.trn_ca[channel];
    for (int rank = 0; rank < MAX_RANKS; rank++) if (env.vif.trn_cs[channel][rank] != '0) r = rank;
    is_write = points_write && frame == entry.aux;
    if (r < 0 || !(is_write || frame == entry.frame)) return;
    if (!points_write || is_write) begin
      if (frames_in_point == 0) begin
        point_log_t one;
        one.rank = r;
        foreach (one.code[p])
        one.code[p] = points_write ? env.vif.wr_code[r][p] : env.vif.rd_code[r][p];
        foreach (one.vref[l]) one.vref[l] = env.vif.rd_vref[r][l];
        seen.push_back(one);
        check_other_codes(r);
      end
      frames_in_point = (frames_in_point + 1) % bursts;
    end
    if (seen.size() == 0) return;
    for (int p = 0; p < NUM_PINS; p++) begin
      int code = points_write ? env.vif.wr_code[r][p] : env.vif.rd_code[r][p];
      if (code != seen[$].code[p] || r != seen[$].rank) begin
        point_error($sformatf(
                    "cycle %0d: point %0d, rank %0d pin %0d shows %0d in a later frame of the point, %0d at its first",
                    env.cycle,
                    seen.size() - 1,
                    r,
                    p,
                    code,
                    seen[$].code[p]
                    ));
        return;
      end
    end
  endfunction

  function int listed_count();
    return (points_entry >= 0) ? points_listed.size() : env.ref_.point_list.size();
  endfunction

  function point_log_t listed(int index);
    return (points_entry >= 0) ? points_listed[index] : env.ref_.point_list[index];
  endfunction

  // In every cycle a searched pin shows the code of the point just
  // measured or of the next one. Before the first point of a rank, and in
  // a re-measure also between its two scans, it may show its live code
  // instead of the point just measured.
  function void check_between();
    int next = seen.size();
    point_log_t coming;
    point_log_t last_point;
    bit same_rank;
    bit live_allowed;
    int r;
    if (next >= listed_count()) return;
    coming = listed(next);
    r = coming.rank;
    same_rank = next > 0 && listed(next - 1).rank == r;
    if (same_rank) last_point = listed(next - 1);
    live_allowed = !same_rank || (scan_points > 0 && next % scan_points == 0);
    between_cycles++;
    for (int p = 0; p < NUM_PINS; p++) begin
      int code;
      int live;
      if (!points_lanes[p/PINS_PER_LANE]) continue;
      code = points_write ? env.vif.wr_code[r][p] : env.vif.rd_code[r][p];
      live = points_write ? points_before.wr_code[r][p] : points_before.rd_code[r][p];
      if (code == coming.code[p] || (live_allowed && code == live)
          || (same_rank && code == last_point.code[p]))
        continue;
      between_errors++;
      if (between_errors <= 8)
        tb_log::error($sformatf(
                      "cycle %0d: rank %0d pin %0d shows %0d before point %0d, which sets %0d (last point %0d, live %0d)",
                      env.cycle,
                      r,
                      p,
                      code,
                      next,
                      coming.code[p],
                      same_rank ? last_point.code[p] : -1,
                      live
                      ));
      else tb_log::errors++;
      return;
    end
  endfunction

  // Codes that the step does not search keep their live values: lanes
  // outside the mask, ranks not yet reached, the other kind of code and,
  // in a write eye, the read Vref
  function void check_other_codes(int r);
    for (int rank = 0; rank < build.num_ranks; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit reached = points_lanes[lane] && rank <= r;
        bit read_kept = !reached || points_write;
        bit write_kept = !reached || !points_write;
        for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++) begin
          if ((read_kept && env.vif.rd_code[rank][p] != points_before.rd_code[rank][p])
              || (write_kept && env.vif.wr_code[rank][p] != points_before.wr_code[rank][p])) begin
            point_error($sformatf(
                        "cycle %0d: point %0d of rank %0d, rank %0d pin %0d shows read %0d write %0d, live %0d and %0d",
                        env.cycle,
                        seen.size() - 1,
                        r,
                        rank,
                        p,
                        env.vif.rd_code[rank][p],
                        env.vif.wr_code[rank][p],
                        points_before.rd_code[rank][p],
                        points_before.wr_code[rank][p]
                        ));
            return;
          end
        end
        if (read_kept && env.vif.rd_vref[rank][lane] != points_before.rd_vref[rank][lane]) begin
          point_error($sformatf(
                      "cycle %0d: point %0d of rank %0d, rank %0d lane %0d shows read Vref %0d, live %0d",
                      env.cycle,
                      seen.size() - 1,
                      r,
                      rank,
                      lane,
                      env.vif.rd_vref[rank][lane],
                      points_before.rd_vref[rank][lane]
                      ));
          return;
        end
      end
    end
  endfunction

  // Seen points against the reference's list, trial codes of every pin in
  // the mask and, in a read eye, the trial read Vref of every lane in it
  function void compare_points(point_log_t expected[$], string what);
    int differ = 0;
    int count = min_int(seen.size(), expected.size());
    tb_log::check(seen.size() == expected.size(), $sformatf(
                  "%s: %0d points seen at the code ports, the reference lists %0d",
                  what,
                  seen.size(),
                  expected.size()
                  ));
    for (int index = 0; index < count; index++) begin
      string why = "";
      if (seen[index].rank != expected[index].rank)
        why = $sformatf("rank %0d, reference rank %0d", seen[index].rank, expected[index].rank);
      for (int p = 0; p < NUM_PINS && why == ""; p++) begin
        int lane = p / PINS_PER_LANE;
        if (!points_lanes[lane]) continue;
        if (seen[index].code[p] != expected[index].code[p])
          why = $sformatf(
              "rank %0d pin %0d code %0d, reference %0d",
              seen[index].rank,
              p,
              seen[index].code[p],
              expected[index].code[p]
          );
        else if (!points_write && seen[index].vref[lane] != expected[index].vref[lane])
          why = $sformatf(
              "rank %0d lane %0d read Vref %0d, reference %0d",
              seen[index].rank,
              lane,
              seen[index].vref[lane],
              expected[index].vref[lane]
          );
      end
      if (why == "") continue;
      differ++;
      if (differ <= 8) tb_log::error($sformatf("%s: point %0d: %s", what, index, why));
      else tb_log::errors++;
    end
    tb_log::checks++;
    $display("POINTS %s: %0d seen, %0d listed by the reference, %0d differ", what, seen.size(),
             expected.size(), differ);
  endfunction

  // STEPS
  task eye_step_points(int kind, int lane_mask, string what, output step_outcome_t outcome);
    watch_points(-1, kind == STEP_WR_EYE, lane_mask);
    run_step(kind, all_ranks, lane_mask, outcome);
    stop_points();
    compare_points(env.ref_.point_list, what);
  endtask

  task set_fine_passes(int index, int passes);
    profile_cfg_t profile = env.profiles[index];
    profile.fine_passes = passes;
    env.program_profile(index, profile);
  endtask

  // The eyes of even lanes hang off the first coarse delay and those of
  // odd lanes off the last, so no pin of either half needs a scan on that
  // side
  task edge_points(int lane_mask, int passes, string what);
    step_outcome_t outcome;
    profile_cfg_t  profile = env.profiles[PROFILE_RD_EYE];
    profile.delay_start = 40;
    profile.delay_count = 16;
    profile.fine_passes = passes;
    env.program_profile(PROFILE_RD_EYE, profile);
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int lane = p / PINS_PER_LANE;
        if (!lane_mask[lane]) continue;
        env.phy.half_width[r][p] = 24;
        env.phy.center[r][p] = (lane % 2 == 0) ? 40 + rand_range(0, 8) : 160 - rand_range(0, 8);
      end
    end
    forget_training();
    eye_step_points(STEP_RD_EYE, lane_mask, what, outcome);
    tb_log::check(outcome.passed, $sformatf("%s: the reference expected the step to pass", what));
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int lane = p / PINS_PER_LANE;
        if (!lane_mask[lane]) continue;
        tb_log::check(lane % 2 == 0 ? eye.left[r][p] == 40 : eye.right[r][p] == 160, $sformatf(
                      "%s: rank %0d pin %0d reference edges %0d and %0d, not at the sweep end",
                      what,
                      r,
                      p,
                      eye.left[r][p],
                      eye.right[r][p]
                      ));
      end
    end
  endtask

  // A fine passes field of 6 or 7 stops the step with PROFILE, no point
  // measured
  task illegal_passes(int kind, int passes);
    step_outcome_t outcome;
    int index = profile_of[kind];
    int kept = env.profiles[index].fine_passes;
    set_fine_passes(index, passes);
    eye_step_points(kind, all_lanes, $sformatf("kind %0d with fine passes %0d", kind, passes),
                    outcome);
    tb_log::check(
        outcome.cause == CAUSE_PROFILE, $sformatf(
        "fine passes %0d: the reference expected PROFILE, not cause %0d", passes, outcome.cause));
    set_fine_passes(index, kept);
  endtask

  // RE-MEASURE
  // The periodic re-measure after a jitter-free training, with nothing
  // drifting, so the written windows and live codes place every scan
  task remeasure_points();
    eye_result_t expected;
    point_log_t scans[$];
    default_eyes(0);
    build_tracking_table();
    train_read_eye(expected);
    if (!expected.passed) return;
    program_tracking(1'b0, 1'b1, 1'b0);
    for (int r = 0; r < build.num_ranks; r++) env.ref_.remeasure_points(r, all_lanes, scans);
    while (env.vif.trn_req || env.vif.trn_gnt) env.wait_cycles(1);
    points_listed = scans;
    watch_points(flows.remeasure_eye, 1'b0, all_lanes, 2 * (guard + 3) + 1);
    program_nudge(20_000, 1);
    wait_remeasures(1, 100_000, "points of a re-measure");
    stop_points();
    compare_points(scans, "re-measure");
  endtask

  // TEST
  // Trial codes of every point against the reference's list: a read eye, a
  // write eye on some lanes, read eyes on lanes that need no scan on one
  // side, fine passes from 1 to 4, illegal pass counts, and a re-measure
  task test_eye_points();
    step_outcome_t outcome;
    int lanes = rand_range(1, 254);
    env.attach_drift();
    setup_training(0);
    env.phy.gate_check = 1'b0;
    env.phy.latency_check = 1'b0;
    eye_step_points(STEP_RD_EYE, all_lanes, "read eye", outcome);
    tb_log::check(outcome.passed, "the reference expected the read eye to pass");
    set_fine_passes(PROFILE_WR_EYE, 1);
    eye_step_points(STEP_WR_EYE, lanes, $sformatf("write eye on lanes %b", 8'(lanes)), outcome);
    tb_log::check(outcome.passed, "the reference expected the write eye to pass");
    illegal_passes(STEP_RD_EYE, 6);
    illegal_passes(STEP_WR_EYE, 7);
    edge_points(8'h55, 0, "read eye without left scans");
    edge_points(8'hAA, 1, "read eye without right scans");
    env.program_profile(PROFILE_RD_EYE, default_profile());
    remeasure_points();
    tb_log::check(point_errors == 0, $sformatf(
                  "%0d codes wrong outside the listed points", point_errors));
    tb_log::check(
        between_cycles > 0 && between_errors == 0, $sformatf(
        "%0d of %0d cycles between points showed another code", between_errors, between_cycles));
    $display("POINTS between points: %0d cycles checked, %0d wrong", between_cycles,
             between_errors);
  endtask
endclass
