// TRANSACTION-LEVEL REFERENCE MODEL

// SEARCH PROFILE
typedef struct {
  int delay_start;
  int delay_step;
  int delay_count;
  int vref_start;
  int vref_step;
  int vref_count;
  int min_margin;
  int settle;
  int vref_set_entry;
  int gate_offset;
  int fine_passes;  // n of 2^n fine delay passes
} profile_cfg_t;

localparam int FINE_PASSES_RESET = 5;  // PROFILE word 3 reset value, the recommended setting
localparam int FINE_PASSES_SHORT = 2;

// Fine passes of every profile a test programs, +FINE_PASSES=n. Tests that
// are not about the accuracy of training run the short setting.
int test_fine_passes = FINE_PASSES_SHORT;

// Profile as the registers hold it after a core reset
function automatic profile_cfg_t reset_profile();
  profile_cfg_t profile;
  profile.delay_start = 0;
  profile.delay_step = 8;
  profile.delay_count = 16;
  profile.vref_start = 32;
  profile.vref_step = 4;
  profile.vref_count = 16;
  profile.min_margin = 8;
  profile.settle = 8;
  profile.vref_set_entry = 0;
  profile.gate_offset = 0;
  profile.fine_passes = FINE_PASSES_RESET;
  return profile;
endfunction

// Profile that tests program, the reset values with the test's fine passes
function automatic profile_cfg_t default_profile();
  profile_cfg_t profile = reset_profile();
  profile.fine_passes = test_fine_passes;
  return profile;
endfunction

function automatic logic [31:0] profile_word(profile_cfg_t profile, int word);
  logic [31:0] value = '0;
  case (word)
    0: begin
      value[9:0]   = 10'(profile.delay_start);
      value[21:16] = 6'(profile.delay_step);
      value[29:24] = 6'(profile.delay_count);
    end
    1: begin
      value[6:0]   = 7'(profile.vref_start);
      value[11:8]  = 4'(profile.vref_step);
      value[21:16] = 6'(profile.vref_count);
    end
    2: begin
      value[6:0]   = 7'(profile.min_margin);
      value[15:8]  = 8'(profile.settle);
      value[22:16] = 7'(profile.vref_set_entry);
    end
    3: begin
      value[9:0]   = 10'(profile.gate_offset);
      value[18:16] = 3'(profile.fine_passes);
    end
    default: value = '0;
  endcase
  return value;
endfunction

// RESULT OF ONE READ-EYE ENTRY
localparam int MAX_FINE_PASSES = 32;

typedef struct {
  bit passed;                             // every rank committed
  int cause;                              // CAUSE_NONE when passed
  int error_pin;
  int failed_rank;                        // rank that failed, or -1
  bit ran_rank[MAX_RANKS];
  bit committed[MAX_RANKS];
  int code[MAX_RANKS][NUM_PINS];
  int left[MAX_RANKS][NUM_PINS];          // window edges, codes
  int right[MAX_RANKS][NUM_PINS];
  int left_margin[MAX_RANKS][NUM_PINS];
  int right_margin[MAX_RANKS][NUM_PINS];
  bit two_region[MAX_RANKS][NUM_PINS];
  int vref[MAX_RANKS][NUM_LANES];
  int score[MAX_RANKS][NUM_LANES];        // best narrowest-pin run, coarse points
  int error_count[NUM_PINS];
  int points;
  int rank_mask;                          // the step as predicted, for a replay
  int lane_mask;
  int bursts;
  profile_cfg_t profile;
} eye_result_t;

// RESULT OF ONE CA, WCK, GATE OR READ-LATENCY ENTRY
// Codes are per lane, or per channel for CA training.
typedef struct {
  int kind;
  bit passed;
  int cause;
  int error_pin;
  int failed_rank;
  bit ran_rank[MAX_RANKS];
  bit committed[MAX_RANKS];
  int points[MAX_RANKS];  // measurement points of each rank
  int code[MAX_RANKS][NUM_LANES];
  int true_code[MAX_RANKS][NUM_LANES];  // from the hidden timing
  int left_margin[MAX_RANKS][NUM_CHANNELS];
  int right_margin[MAX_RANKS][NUM_CHANNELS];
} level_result_t;

// One row as the block measures it, for the frame plan of a write eye
typedef struct {
  int vref[NUM_LANES];
  int points;
} row_log_t;

// Trial codes of one measurement point, of the lanes in the mask
typedef struct {
  int rank;
  int code[NUM_PINS];
  int vref[NUM_LANES];
} point_log_t;

// One measured row
typedef struct {
  bit pass[NUM_PINS][MAX_COARSE_POINTS];
  int run_left[NUM_PINS];  // widest run, positions
  int run_right[NUM_PINS];
  int run_count[NUM_PINS];
  int score[NUM_LANES];
} eye_row_t;

typedef class inband_model;

class ref_model;
  inband_model inband;  // the read steps of in-band tracking
  build_t build;
  phy_model phy;

  // committed state that the reference keeps in step with the block
  int live_code[MAX_RANKS][NUM_PINS];
  int live_vref[MAX_RANKS][NUM_LANES];
  int live_ca[MAX_RANKS][NUM_CHANNELS];
  int live_wck[MAX_RANKS][NUM_LANES];
  int live_gate[MAX_RANKS][NUM_LANES];
  int live_lat[MAX_RANKS][NUM_LANES];
  bit visited[MAX_RANKS][NUM_PINS][int];  // intermittent hole, Vref already seen
  int live_wr_code[MAX_RANKS][NUM_PINS];
  int live_wvref[MAX_RANKS][NUM_LANES];
  bit wr_visited[MAX_RANKS][NUM_PINS][int];

  // the search runs on the write eye instead of the read eye
  bit write_mode;
  row_log_t rows[MAX_RANKS][$];
  int off_vref;  // trial Vref of a lane outside the mask in the current row

  // current search
  int certain;  // edges moved in by this much, to find the points every burst passes
  bit logging;  // points are listed while an eye step is predicted
  point_log_t point_list[$];  // points of the last eye step, in order
  int rank;
  int bursts;
  bit lane_on[NUM_LANES];
  profile_cfg_t profile;
  eye_result_t result;

  function new(build_t build, phy_model phy);
    this.build = build;
    this.phy   = phy;
    power_on_reset();
  endfunction

  // A core reset alone keeps the live codes, windows and baselines and the
  // flags of the live set. It forgets the counts, the steps in flight, the
  // nudge debts and the holds. An oscillator with a step in flight may have
  // moved some of its codes, so it is no longer followed.
  function void core_reset();
    foreach (osc_known[r, l]) if (osc_flight[r][l] != 0) osc_lose(r, l);
    osc_restore();
    osc_enable_reset();
    foreach (osc_cut[r, c]) begin
      osc_cut[r][c]  = 1'b0;
      osc_open[r][c] = 1'b0;
    end
    hold_reset();
    remeasure_end_scans();
  endfunction

  function void power_on_reset();
    changed = 1'b0;
    stored = 1'b0;
    osc_reset();
    osc_enable_reset();
    foreach (live_code[r, p]) live_code[r][p] = 0;
    foreach (live_vref[r, l]) live_vref[r][l] = 64;
    foreach (live_wr_code[r, p]) live_wr_code[r][p] = 0;
    foreach (live_wvref[r, l]) live_wvref[r][l] = 64;
    foreach (live_ca[r, c]) live_ca[r][c] = 0;
    foreach (live_wck[r, l]) begin
      live_wck[r][l]  = 0;
      live_gate[r][l] = 0;
      live_lat[r][l]  = 0;
    end
  endfunction

  function void clear_visits();
    foreach (visited[r, p]) visited[r][p].delete();
    foreach (wr_visited[r, p]) wr_visited[r][p].delete();
  endfunction

  // PROFILE CHECK
  static function bit profile_legal(profile_cfg_t profile);
    if (profile.delay_step < 1 || profile.delay_step > 63) return 1'b0;
    if (profile.delay_count < 1 || profile.delay_count > 32) return 1'b0;
    if (profile.vref_step > 15 || profile.vref_count < 1 || profile.vref_count > 63) return 1'b0;
    if (profile.vref_step == 0 && profile.vref_count != 1) return 1'b0;
    if (profile.delay_start + (profile.delay_count - 1) * profile.delay_step > 1023) return 1'b0;
    if (profile.vref_start + (profile.vref_count - 1) * profile.vref_step > 127) return 1'b0;
    if (profile.fine_passes < 0 || profile.fine_passes > 5) return 1'b0;
    return 1'b1;
  endfunction

  // MEASUREMENT
  // One point with per-pin codes and per-lane Vrefs, jitter free, or on the
  // points certain to pass under a jitter of certain. Lanes outside the mask
  // in an addressed channel are compared at their live codes and count
  // errors too.
  function void point(int code[NUM_PINS], int vref[NUM_LANES], output bit pass[NUM_PINS]);
    if (logging) begin
      point_log_t entry;
      entry.rank = rank;
      entry.code = code;
      entry.vref = vref;
      point_list.push_back(entry);
    end
    result.points++;
    if (rows[rank].size() != 0) rows[rank][$].points++;
    if (replaying) begin
      replay_point(code, vref, pass);
      return;
    end
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      int lane = pin / PINS_PER_LANE;
      pass[pin] = 1'b0;
      if (!lane_on[lane]) begin
        if (lane_on[lane^1] && !write_mode && !phy.nominal_pass(
                rank, pin, live_code[rank][pin], live_vref[rank][lane]
            ))
          result.error_count[pin] += bursts;
        continue;
      end
      if (write_mode) begin
        pass[pin] = phy.write_nominal_pass(rank, pin, code[pin], vref[lane]);
        if (pass[pin] && phy.wr_hole_mode[rank][pin] == HOLE_INTERMITTENT
            && code[pin] >= phy.wr_hole_low[rank][pin] && code[pin] <= phy.wr_hole_high[rank][pin]
            && !wr_visited[rank][pin].exists(
                vref[lane]
            )) begin
          wr_visited[rank][pin][vref[lane]] = 1'b1;
          pass[pin] = 1'b0;
        end
      end else begin
        pass[pin] = phy.nominal_pass(rank, pin, code[pin], vref[lane]);
        if (pass[pin] && phy.hole_mode[rank][pin] == HOLE_INTERMITTENT
            && code[pin] >= phy.hole_low[rank][pin] && code[pin] <= phy.hole_high[rank][pin]
            && !visited[rank][pin].exists(
                vref[lane]
            )) begin
          visited[rank][pin][vref[lane]] = 1'b1;
          pass[pin] = 1'b0;
        end
      end
      if (pass[pin] && certain > 0) begin
        int left;
        int right;
        eye_edges(rank, pin, vref[lane], write_mode, left, right);
        pass[pin] = code[pin] >= left + certain && code[pin] <= right - certain;
      end
      if (!pass[pin]) result.error_count[pin] += bursts;
    end
  endfunction

  // Jitter-free edges of a pin at a Vref
  function void eye_edges(int r, int pin, int vref, bit write, output int left, output int right);
    if (write) begin
      int width = phy.write_width_at(r, pin, vref);
      left  = phy.center_of(TIMING_WR, r, pin) - width;
      right = phy.center_of(TIMING_WR, r, pin) + width;
    end else begin
      left  = phy.left_edge(r, pin, vref);
      right = phy.right_edge(r, pin, vref);
    end
  endfunction

  function int delay_at(int position);
    return profile.delay_start + position * profile.delay_step;
  endfunction

  function void measure_row(int vref[NUM_LANES], output eye_row_t row);
    int code[NUM_PINS];
    bit pass[NUM_PINS];
    bit lone[NUM_PINS][MAX_COARSE_POINTS];
    bit any_lone[MAX_COARSE_POINTS];
    int last = profile.delay_count - 1;
    row_log_t entry;

    foreach (entry.vref[lane]) entry.vref[lane] = lane_on[lane] ? vref[lane] : off_vref;
    entry.points = 0;
    rows[rank].push_back(entry);
    for (int position = 0; position <= last; position++) begin
      foreach (code[pin]) code[pin] = delay_at(position);
      point(code, vref, pass);
      foreach (pass[pin]) row.pass[pin][position] = pass[pin];
    end

    // lone failing points, measured again in ascending order
    foreach (any_lone[position]) any_lone[position] = 1'b0;
    for (int position = 1; position < last; position++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        lone[pin][position] = lane_on[pin/PINS_PER_LANE] && row.pass[pin][position-1]
                              && !row.pass[pin][position] && row.pass[pin][position+1];
        if (lone[pin][position]) any_lone[position] = 1'b1;
      end
    end
    for (int position = 1; position < last; position++) begin
      if (!any_lone[position]) continue;
      foreach (code[pin]) code[pin] = delay_at(position);
      point(code, vref, pass);
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (lone[pin][position]) row.pass[pin][position] = pass[pin];
      end
    end

    // widest run per pin, lowest on a tie
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      int start = -1;
      row.run_left[pin]  = -1;
      row.run_right[pin] = -2;
      row.run_count[pin] = 0;
      for (int position = 0; position <= last + 1; position++) begin
        bit pass_here = (position <= last) && row.pass[pin][position];
        if (pass_here && start < 0) begin
          start = position;
          row.run_count[pin]++;
        end
        if (!pass_here && start >= 0) begin
          if (position - start > row.run_right[pin] - row.run_left[pin] + 1) begin
            row.run_left[pin]  = start;
            row.run_right[pin] = position - 1;
          end
          start = -1;
        end
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      row.score[lane] = MAX_COARSE_POINTS + 1;
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        int index = lane * PINS_PER_LANE + pin;
        row.score[lane] = min_int(row.score[lane], row.run_right[index] - row.run_left[index] + 1);
      end
    end
  endfunction

  // READ-EYE STEP
  // Runs the search of the specification on the jitter-free eye and lists
  // its points.
  function eye_result_t read_eye(int rank_mask, int lane_mask, profile_cfg_t profile, int bursts);
    eye_result_t outcome;
    logging = 1'b1;
    outcome = eye_step(rank_mask, lane_mask, profile, bursts);
    logging = 1'b0;
    return outcome;
  endfunction

  function eye_result_t eye_step(int rank_mask, int lane_mask, profile_cfg_t profile, int bursts);
    begin_eye(rank_mask, lane_mask, profile, bursts);
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!rank_mask[r]) continue;
      result.ran_rank[r] = 1'b1;
      if (!profile_legal(profile)) begin
        result.cause = CAUSE_PROFILE;
        result.failed_rank = r;
        reload();
        return result;
      end
      if (!search_rank(r)) begin
        result.failed_rank = r;
        reload();
        return result;
      end
      result.committed[r] = 1'b1;
      changed = 1'b1;
      stored = 1'b0;
      osc_commit(r, lane_mask, write_mode);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!lane_on[lane]) continue;
        if (write_mode) live_wvref[r][lane] = result.vref[r][lane];
        else live_vref[r][lane] = result.vref[r][lane];
      end
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (!lane_on[pin/PINS_PER_LANE]) continue;
        if (write_mode) begin
          live_wr_code[r][pin] = result.code[r][pin];
        end else begin
          live_code[r][pin] = result.code[r][pin];
          write_window(r, pin, result.left_margin[r][pin], result.right_margin[r][pin],
                       phy.jitter == 0);
        end
      end
    end
    result.passed = 1'b1;
    return result;
  endfunction

  function void begin_eye(int rank_mask, int lane_mask, profile_cfg_t profile, int bursts);
    this.profile = profile;
    this.bursts  = (bursts == 0) ? 1 : bursts;
    foreach (lane_on[lane]) lane_on[lane] = lane_mask[lane];
    result.rank_mask = rank_mask;
    result.lane_mask = lane_mask;
    result.bursts = this.bursts;
    result.profile = profile;
    result.passed = 1'b0;
    result.cause = CAUSE_NONE;
    result.error_pin = 0;
    result.failed_rank = -1;
    result.points = 0;
    point_list.delete();
    foreach (result.error_count[pin]) result.error_count[pin] = 0;
    foreach (rows[r]) rows[r].delete();
    foreach (result.code[r, p]) begin
      result.code[r][p] = write_mode ? live_wr_code[r][p] : live_code[r][p];
      result.left[r][p] = 0;
      result.right[r][p] = 0;
      result.left_margin[r][p] = 0;
      result.right_margin[r][p] = 0;
      result.two_region[r][p] = 1'b0;
    end
    foreach (result.vref[r, l]) begin
      result.vref[r][l]  = write_mode ? live_wvref[r][l] : live_vref[r][l];
      result.score[r][l] = 0;
    end
    foreach (result.ran_rank[r]) begin
      result.ran_rank[r]  = 1'b0;
      result.committed[r] = 1'b0;
    end
  endfunction

  // REPLAY
  // The read-eye search run again on the votes of the points the block
  // measured, as the PHY model sampled their bursts. With jitter the votes
  // decide the rows, edges and sums, so only a replay predicts the step
  // exactly. Each point takes the next bursts of both lanes of every
  // addressed channel. The replay is exact when every point was measured
  // at the codes and Vrefs the search asks for and every sample was used.
  bit replaying;
  bit replay_ok;
  string replay_why;
  lane_sample_t replay_samples[NUM_LANES][$];

  function eye_result_t replay_eye(eye_result_t predicted, lane_sample_t samples[$],
                                   output bit exact, output string why);
    eye_result_t kept = result;
    eye_result_t replayed;
    row_log_t kept_rows[MAX_RANKS][$] = rows;
    point_log_t kept_points[$] = point_list;
    bit kept_logging = logging;
    bit kept_write = write_mode;
    bit kept_lanes[NUM_LANES] = lane_on;
    profile_cfg_t kept_profile = profile;
    int kept_bursts = bursts;
    int kept_rank = rank;
    int kept_off_vref = off_vref;
    foreach (replay_samples[lane]) replay_samples[lane].delete();
    foreach (samples[i]) replay_samples[samples[i].lane].push_back(samples[i]);
    replaying  = 1'b1;
    replay_ok  = 1'b1;
    replay_why = "";
    logging    = 1'b0;
    write_mode = 1'b0;
    begin_eye(predicted.rank_mask, predicted.lane_mask, predicted.profile, predicted.bursts);
    for (int r = 0; r < build.num_ranks && replay_ok; r++) begin
      if (!predicted.rank_mask[r]) continue;
      result.ran_rank[r] = 1'b1;
      if (!profile_legal(profile)) begin
        result.cause = CAUSE_PROFILE;
        result.failed_rank = r;
        break;
      end
      if (!search_rank(r)) begin
        result.failed_rank = r;
        break;
      end
      result.committed[r] = 1'b1;
    end
    result.passed = result.failed_rank < 0;
    for (int lane = 0; lane < NUM_LANES && replay_ok; lane++) begin
      if (replay_samples[lane].size() == 0) continue;
      replay_ok  = 1'b0;
      replay_why = $sformatf("%0d bursts of lane %0d were not used", replay_samples[lane].size(),
                             lane);
    end
    exact = replay_ok;
    why = replay_why;
    replayed = result;
    replaying = 1'b0;
    logging = kept_logging;
    write_mode = kept_write;
    lane_on = kept_lanes;
    profile = kept_profile;
    bursts = kept_bursts;
    rank = kept_rank;
    off_vref = kept_off_vref;
    result = kept;
    rows = kept_rows;
    point_list = kept_points;
    return replayed;
  endfunction

  // One point from the sampled bursts. A pin passes when more of its bursts
  // passed than failed.
  function void replay_point(int code[NUM_PINS], int vref[NUM_LANES], output bit pass[NUM_PINS]);
    foreach (pass[pin]) pass[pin] = 1'b0;
    for (int lane = 0; lane < NUM_LANES && replay_ok; lane++) begin
      int passes[PINS_PER_LANE];
      if (!lane_on[lane] && !lane_on[lane^1]) continue;
      foreach (passes[pin]) passes[pin] = 0;
      for (int b = 0; b < bursts; b++) begin
        lane_sample_t sample;
        if (replay_samples[lane].size() == 0) begin
          replay_stop($sformatf("point %0d has no burst %0d on lane %0d", result.points - 1, b,
                                lane));
          return;
        end
        sample = replay_samples[lane].pop_front();
        if (sample.rank != rank || (lane_on[lane] && sample.vref != vref[lane])) begin
          replay_stop($sformatf(
                      "point %0d lane %0d was read on rank %0d at Vref %0d, the search asks for rank %0d Vref %0d",
                      result.points - 1, lane, sample.rank, sample.vref, rank, vref[lane]));
          return;
        end
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          int index = lane * PINS_PER_LANE + pin;
          if (lane_on[lane] && sample.code[pin] != code[index]) begin
            replay_stop($sformatf("point %0d pin %0d was read at code %0d, the search asks for %0d",
                                  result.points - 1, index, sample.code[pin], code[index]));
            return;
          end
          if (sample.pass[pin]) passes[pin]++;
          else result.error_count[index]++;
        end
      end
      if (!lane_on[lane]) continue;
      for (int pin = 0; pin < PINS_PER_LANE; pin++)
      pass[lane*PINS_PER_LANE+pin] = 2 * passes[pin] > bursts;
    end
  endfunction

  function void replay_stop(string why);
    if (!replay_ok) return;
    replay_ok  = 1'b0;
    replay_why = why;
  endfunction

  function bit search_rank(int r);
    eye_row_t row;
    eye_row_t best_row[NUM_LANES];
    int best_score[NUM_LANES];
    int best_vref[NUM_LANES];
    int coarse_vref[NUM_LANES];
    int vref[NUM_LANES];
    bit ignore[NUM_LANES];
    int last = profile.delay_count - 1;
    int step = profile.delay_step;
    int passes = 1 << profile.fine_passes;
    int edge_left[NUM_PINS];
    int edge_right[NUM_PINS];
    int pass_left[MAX_FINE_PASSES][NUM_PINS];  // edges of each fine pass
    int pass_right[MAX_FINE_PASSES][NUM_PINS];
    int sum_left[NUM_PINS];  // SL and SR of each pin
    int sum_right[NUM_PINS];
    int window_left[NUM_PINS];  // edge sums the margins are taken from
    int window_right[NUM_PINS];
    int fail_pin;
    int scan_left[NUM_PINS];  // run positions the fine scans are placed from
    int scan_right[NUM_PINS];

    rank = r;
    foreach (best_score[lane]) best_score[lane] = -1;

    // coarse pass
    for (int row_index = 0; row_index < profile.vref_count; row_index++) begin
      foreach (vref[lane]) vref[lane] = profile.vref_start + row_index * profile.vref_step;
      off_vref = vref[0];
      measure_row(vref, row);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_on[lane] && row.score[lane] > best_score[lane]) begin
          best_score[lane] = row.score[lane];
          best_vref[lane]  = vref[lane];
          best_row[lane]   = row;
        end
      end
    end

    // fine Vref pass, around the coarse choice even after a fine row won
    off_vref = profile.vref_start + (profile.vref_count - 1) * profile.vref_step;
    foreach (coarse_vref[lane]) coarse_vref[lane] = lane_on[lane] ? best_vref[lane] : off_vref;
    if (profile.vref_step > 1) begin
      for (int k = -(profile.vref_step - 1); k < profile.vref_step; k++) begin
        if (k == 0) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          vref[lane]   = coarse_vref[lane] + k;
          ignore[lane] = (vref[lane] < 0 || vref[lane] > 127);
          if (ignore[lane]) vref[lane] = best_vref[lane];
        end
        measure_row(vref, row);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (lane_on[lane] && !ignore[lane] && row.score[lane] > best_score[lane]) begin
            best_score[lane] = row.score[lane];
            best_vref[lane]  = vref[lane];
            best_row[lane]   = row;
          end
        end
      end
    end

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!lane_on[lane]) continue;
      result.vref[r][lane]  = best_vref[lane];
      result.score[r][lane] = best_score[lane];
      if (best_score[lane] <= 0) begin
        result.cause = CAUSE_NO_WINDOW;
        for (int pin = PINS_PER_LANE - 1; pin >= 0; pin--) begin
          int index = lane * PINS_PER_LANE + pin;
          if (best_row[lane].run_count[index] == 0) result.error_pin = index;
        end
        return 1'b0;
      end
    end

    // fine delay passes, logged as one row without a Vref change
    begin
      row_log_t entry;
      foreach (entry.vref[lane]) entry.vref[lane] = lane_on[lane] ? best_vref[lane] : off_vref;
      entry.points = 0;
      rows[rank].push_back(entry);
    end
    // With per-lane deskew the lane scans as one, from the largest d_L and
    // the smallest d_R of its pins.
    foreach (vref[lane]) vref[lane] = lane_on[lane] ? best_vref[lane] : 0;
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      int lane = pin / PINS_PER_LANE;
      scan_left[pin]  = best_row[lane].run_left[pin];
      scan_right[pin] = best_row[lane].run_right[pin];
    end
    if (!build.per_bit_deskew) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int lane_scan_left = 0;
        int lane_scan_right = last;
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
          lane_scan_left  = max_int(lane_scan_left, scan_left[pin]);
          lane_scan_right = min_int(lane_scan_right, scan_right[pin]);
        end
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
          scan_left[pin]  = lane_scan_left;
          scan_right[pin] = lane_scan_right;
        end
      end
    end
    for (int pass_index = 0; pass_index < passes; pass_index++) begin
      if (step > 1) begin
        fine_scan(scan_left, scan_right, vref, 1'b0, edge_left);
        fine_scan(scan_left, scan_right, vref, 1'b1, edge_right);
      end else begin
        foreach (edge_left[pin]) begin
          edge_left[pin]  = delay_at(scan_left[pin]);
          edge_right[pin] = delay_at(scan_right[pin]);
        end
      end
      foreach (edge_left[pin]) begin
        pass_left[pass_index][pin]  = edge_left[pin];
        pass_right[pass_index][pin] = edge_right[pin];
      end
    end
    sum_edges(passes, pass_left, pass_right, sum_left, sum_right, window_left, window_right);

    // codes and margins from the summed edges
    fail_pin = -1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!lane_on[lane]) continue;
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        int index = lane * PINS_PER_LANE + pin;
        int code_here = floor_div(sum_left[index] + sum_right[index] + passes - 1, 2 * passes);
        int left_margin = floor_div(passes * code_here - window_left[index], passes);
        int right_margin = floor_div(window_right[index] - passes * code_here, passes);
        bit lane_empty = !build.per_bit_deskew && scan_left[index] > scan_right[index];
        result.code[r][index] = code_here;
        result.left[r][index] = code_here - left_margin;
        result.right[r][index] = code_here + right_margin;
        result.left_margin[r][index] = clamp_int(left_margin, 0, 127);
        result.right_margin[r][index] = clamp_int(right_margin, 0, 127);
        result.two_region[r][index] = best_row[lane].run_count[index] >= 2;
        if (fail_pin < 0 && (lane_empty || left_margin < 0 || right_margin < 0 || min_int(
                left_margin, right_margin
            ) < profile.min_margin))
          fail_pin = index;
      end
    end

    // commit check
    if (fail_pin >= 0) begin
      result.cause = CAUSE_NO_WINDOW;
      result.error_pin = fail_pin;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // One fine scan of every pin, left or right of its run, in ascending
  // code order. Returns the edge of the pass on that side for every pin.
  // The left scan counts only codes at or below d_R and the right scan
  // only codes at or above d_L, of the lane without per-bit deskew.
  function void fine_scan(int scan_left[NUM_PINS], int scan_right[NUM_PINS], int vref[NUM_LANES],
                          bit right_side, output int found[NUM_PINS]);
    int step = profile.delay_step;
    int span = step + 2 * (step / 2);
    int last = profile.delay_count - 1;
    int first[NUM_PINS];
    int fail[NUM_PINS];  // highest failing code on the left, lowest on the right
    bit scans[NUM_PINS];
    bit failed[NUM_PINS];
    int code[NUM_PINS];
    bit pass[NUM_PINS];
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      scans[pin]  = right_side ? scan_right[pin] < last : scan_left[pin] > 0;
      first[pin]  = fine_span_start(right_side, scan_left[pin], scan_right[pin]);
      failed[pin] = 1'b0;
      fail[pin]   = 0;
    end
    for (int k = 0; k < span; k++) begin
      for (int pin = 0; pin < NUM_PINS; pin++)
      code[pin] = scans[pin] ? first[pin] + k : delay_at(max_int(scan_left[pin], 0));
      point(code, vref, pass);
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        int lowest = delay_at(scan_left[pin]);
        int highest = delay_at(scan_right[pin]);
        bit counted = right_side ? code[pin] >= lowest : code[pin] <= highest;
        if (!scans[pin] || !counted || pass[pin] || (right_side && failed[pin])) continue;
        failed[pin] = 1'b1;
        fail[pin]   = first[pin] + k;
      end
    end
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      if (!scans[pin]) found[pin] = right_side ? delay_at(last) : delay_at(0);
      else if (!failed[pin]) found[pin] = right_side ? first[pin] + span - 1 : first[pin];
      else found[pin] = right_side ? fail[pin] - 1 : fail[pin] + 1;
    end
  endfunction

  // First code of a fine span, moved whole into the code range
  function int fine_span_start(bit right_side, int run_left, int run_right);
    int step = profile.delay_step;
    int half = step / 2;
    int span = step + 2 * half;
    int start = right_side ? delay_at(run_right) - half : delay_at(run_left) - step - half + 1;
    return clamp_int(start, 0, 1024 - span);
  endfunction

  // SL and SR of every pin. Without per-bit deskew the first half of the
  // passes chooses the innermost pin of each side of a lane, and the second
  // half measures its edge.
  function void sum_edges(int passes, int pass_left[MAX_FINE_PASSES][NUM_PINS],
                          int pass_right[MAX_FINE_PASSES][NUM_PINS], output int sum_left[NUM_PINS],
                          output int sum_right[NUM_PINS], output int window_left[NUM_PINS],
                          output int window_right[NUM_PINS]);
    int choose = (passes > 1) ? passes / 2 : 1;
    int measure_from = (passes > 1) ? passes / 2 : 0;
    int scale = (passes > 1) ? 2 : 1;
    for (int pin = 0; pin < NUM_PINS; pin++) begin
      sum_left[pin]  = 0;
      sum_right[pin] = 0;
      for (int pass_index = 0; pass_index < passes; pass_index++) begin
        sum_left[pin] += pass_left[pass_index][pin];
        sum_right[pin] += pass_right[pass_index][pin];
      end
      window_left[pin]  = sum_left[pin];
      window_right[pin] = sum_right[pin];
    end
    if (build.per_bit_deskew) return;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int first = lane * PINS_PER_LANE;
      int left_pin = first;
      int right_pin = first;
      int best_left = 0;
      int best_right = 0;
      int lane_left = 0;
      int lane_right = 0;
      for (int pin = first; pin < first + PINS_PER_LANE; pin++) begin
        int chosen_left = 0;
        int chosen_right = 0;
        for (int pass_index = 0; pass_index < choose; pass_index++) begin
          chosen_left += pass_left[pass_index][pin];
          chosen_right += pass_right[pass_index][pin];
        end
        if (pin == first || chosen_left > best_left) begin
          best_left = chosen_left;
          left_pin  = pin;
        end
        if (pin == first || chosen_right < best_right) begin
          best_right = chosen_right;
          right_pin  = pin;
        end
      end
      for (int pass_index = measure_from; pass_index < passes; pass_index++) begin
        lane_left += pass_left[pass_index][left_pin];
        lane_right += pass_right[pass_index][right_pin];
      end
      for (int pin = first; pin < first + PINS_PER_LANE; pin++) begin
        sum_left[pin]  = scale * lane_left;
        sum_right[pin] = scale * lane_right;
        window_left[pin] = sum_left[pin];
        window_right[pin] = sum_right[pin];
        // the margins take the innermost of the lane edge and the chosen
        // pin's edge over the choosing passes
        if (passes > 1) begin
          window_left[pin]  = max_int(window_left[pin], scale * best_left);
          window_right[pin] = min_int(window_right[pin], scale * best_right);
        end
      end
    end
  endfunction

  // Scan points of a re-measure of rank r from the written windows and the
  // live codes the reference holds. Without per-bit deskew every pin of a
  // lane takes the values of the lane's pin 0.
  function void remeasure_points(int r, int lane_mask, ref point_log_t list[$]);
    int h = nudge_guard + 3;
    point_log_t entry;
    entry.rank = r;
    entry.vref = live_vref[r];
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k <= 2 * h; k++) begin
        for (int p = 0; p < NUM_PINS; p++) begin
          int q = build.per_bit_deskew ? p : (p / PINS_PER_LANE) * PINS_PER_LANE;
          int window_edge = (side == 0) ? live_code[r][q] - win_left[r][q] :
              live_code[r][q] + win_right[r][q];
          entry.code[p] = lane_mask[p/PINS_PER_LANE] ?
              clamp_int(window_edge - h, 0, 1023 - 2 * h) + k : live_code[r][p];
        end
        list.push_back(entry);
      end
    end
  endfunction

  // WRITE-EYE STEP
  // The read-eye search run on the write codes and DRAM write Vref rows
  function eye_result_t write_eye(int rank_mask, int lane_mask, profile_cfg_t profile, int bursts);
    eye_result_t outcome;
    write_mode = 1'b1;
    outcome = read_eye(rank_mask, lane_mask, profile, bursts);
    write_mode = 1'b0;
    return outcome;
  endfunction

  // Jitter-free score of a lane at one Vref, for judging the block's choice
  function int score_at(int r, int lane, int vref_value, bit write = 1'b0, int inset = 0);
    eye_row_t row;
    int vref[NUM_LANES];
    eye_result_t saved = result;
    bit saved_on[NUM_LANES] = lane_on;
    int saved_rank = rank;
    row_log_t saved_rows[$] = rows[r];
    foreach (lane_on[l]) lane_on[l] = (l == lane);
    foreach (vref[l]) vref[l] = vref_value;
    rank = r;
    write_mode = write;
    certain = inset;
    measure_row(vref, row);
    certain = 0;
    write_mode = 1'b0;
    rows[r] = saved_rows;
    result = saved;
    lane_on = saved_on;
    rank = saved_rank;
    return row.score[lane];
  endfunction

  // OUTCOME UNDER JITTER
  // Every burst sees both edges of a pin moved inward by 0 to the jitter,
  // and a pin passes a point when more of its bursts pass than fail. So a
  // point the jitter or more inside both edges passes, a point outside the
  // eye fails, and only a point in between can go either way. A draw is
  // settled when those points cannot change the outcome of an eye step: no
  // hole, a coarse step above the jitter so that at most the end point of a
  // run is uncertain, and every Vref row the block can end on keeps the
  // minimum margin with each edge moved in by the jitter. The block's coarse
  // best scores at least the best coarse row counted on certain points only,
  // so a row that scores less than that without jitter is never taken. Each
  // edge found then lies within the jitter inside the jitter-free edge, and a
  // code within half the jitter, rounded up, of the reference code. An eye
  // that runs past the first or last coarse delay has that edge cut there,
  // so its code moves with the Vref, and every row the block can end on must
  // then give the same jitter-free code.
  function bit settled(int rank_mask, int lane_mask, profile_cfg_t profile, bit write = 1'b0);
    profile_cfg_t saved_profile = this.profile;
    int jitter = phy.jitter;
    int fine = (profile.vref_step > 1) ? profile.vref_step - 1 : 0;
    int vref_last = profile.vref_start + (profile.vref_count - 1) * profile.vref_step;
    bit ok = 1'b1;
    if (jitter == 0) return 1'b1;
    if (!profile_legal(profile) || profile.delay_step <= jitter) return 1'b0;
    this.profile = profile;
    for (int r = 0; r < build.num_ranks && ok; r++) begin
      if (!rank_mask[r]) continue;
      for (int lane = 0; lane < NUM_LANES && ok; lane++) begin
        int floor_score = 0;
        int codes[PINS_PER_LANE];
        bit have_codes = 1'b0;
        if (!lane_mask[lane]) continue;
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
          if ((write ? phy.wr_hole_mode[r][pin] : phy.hole_mode[r][pin]) != HOLE_NONE) ok = 1'b0;
        end
        for (int row = 0; row < profile.vref_count; row++)
        floor_score = max_int(floor_score, score_at(
                              r, lane, profile.vref_start + row * profile.vref_step, write, jitter));
        if (floor_score == 0) ok = 1'b0;
        for (int vref = max_int(profile.vref_start - fine, 0);
             vref <= min_int(vref_last + fine, 127) && ok; vref++) begin
          if (score_at(r, lane, vref, write) < floor_score) continue;
          ok = margin_certain(r, lane, vref, write, jitter);
          for (int pin = 0; pin < PINS_PER_LANE && ok; pin++) begin
            int code = cut_code(r, lane, pin, vref, write);
            if (have_codes && code != codes[pin]) ok = 1'b0;
            codes[pin] = code;
          end
          have_codes = 1'b1;
        end
      end
    end
    this.profile = saved_profile;
    return ok;
  endfunction

  // Draws eyes until every rank and lane of the masks is settled, keeping
  // the lanes that settled in earlier draws. Returns the number of draws,
  // or 0 when some lane did not settle within the limit.
  function int draw_settled(int code_low, int code_high, int width_low, int width_high,
                            int vref_low, int vref_high, profile_cfg_t profile, int rank_mask,
                            int lane_mask, bit write, int limit = 200);
    bit done[MAX_RANKS][NUM_LANES];
    int center[MAX_RANKS][NUM_PINS];
    int half_width[MAX_RANKS][NUM_PINS];
    int vref_best[MAX_RANKS][NUM_LANES];
    int vref_slope[MAX_RANKS][NUM_LANES];
    int missing;
    foreach (done[r, l]) done[r][l] = !(r < build.num_ranks && rank_mask[r] && lane_mask[l]);
    for (int draw = 1; draw <= limit; draw++) begin
      if (write) phy.randomize_write_eyes(code_low, code_high, width_low, width_high, vref_low,
                                          vref_high);
      else phy.randomize_eyes(code_low, code_high, width_low, width_high, vref_low, vref_high);
      missing = 0;
      foreach (done[r, l]) begin
        if (done[r][l] && draw > 1) begin
          for (int p = l * PINS_PER_LANE; p < (l + 1) * PINS_PER_LANE; p++) begin
            if (write) begin
              phy.wr_center[r][p] = center[r][p];
              phy.wr_half_width[r][p] = half_width[r][p];
            end else begin
              phy.center[r][p] = center[r][p];
              phy.half_width[r][p] = half_width[r][p];
            end
          end
          if (write) begin
            phy.wvref_best[r][l]  = vref_best[r][l];
            phy.wvref_slope[r][l] = vref_slope[r][l];
          end else begin
            phy.vref_best[r][l]  = vref_best[r][l];
            phy.vref_slope[r][l] = vref_slope[r][l];
          end
        end
      end
      foreach (done[r, l]) begin
        // lanes outside the masks keep their first draw
        if (done[r][l]) begin
          if (draw == 1) save_lane(r, l, write, center, half_width, vref_best, vref_slope);
          continue;
        end
        if (settled(1 << r, 1 << l, profile, write)) begin
          done[r][l] = 1'b1;
          save_lane(r, l, write, center, half_width, vref_best, vref_slope);
        end else begin
          missing++;
        end
      end
      if (missing == 0) return draw;
    end
    return 0;
  endfunction

  function void save_lane(int r, int l, bit write, ref int center[MAX_RANKS][NUM_PINS],
                          ref int half_width[MAX_RANKS][NUM_PINS],
                          ref int vref_best[MAX_RANKS][NUM_LANES],
                          ref int vref_slope[MAX_RANKS][NUM_LANES]);
    for (int p = l * PINS_PER_LANE; p < (l + 1) * PINS_PER_LANE; p++) begin
      center[r][p] = write ? phy.wr_center[r][p] : phy.center[r][p];
      half_width[r][p] = write ? phy.wr_half_width[r][p] : phy.half_width[r][p];
    end
    vref_best[r][l]  = write ? phy.wvref_best[r][l] : phy.vref_best[r][l];
    vref_slope[r][l] = write ? phy.wvref_slope[r][l] : phy.vref_slope[r][l];
  endfunction

  // The widest edges the block can find at a Vref keep the minimum margin
  // and hold a coarse point, without per-bit deskew for the lane window
  function bit margin_certain(int r, int lane, int vref, bit write, int jitter);
    int first = delay_at(0);
    int last = delay_at(profile.delay_count - 1);
    int lane_left = first;
    int lane_right = last;
    for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
      int left;
      int right;
      eye_edges(r, pin, vref, write, left, right);
      left  = max_int(left + jitter, first);
      right = min_int(right - jitter, last);
      if (build.per_bit_deskew && !window_certain(left, right)) return 1'b0;
      lane_left  = max_int(lane_left, left);
      lane_right = min_int(lane_right, right);
    end
    return build.per_bit_deskew || window_certain(lane_left, lane_right);
  endfunction

  // Jitter-free code of a pin at a Vref, from the edges cut at the first
  // and last coarse delay, and from the lane's edges without per-bit deskew
  function int cut_code(int r, int lane, int pin, int vref, bit write);
    int first = delay_at(0);
    int last = delay_at(profile.delay_count - 1);
    int left;
    int right;
    int lane_left = first;
    int lane_right = last;
    if (build.per_bit_deskew) begin
      eye_edges(r, lane * PINS_PER_LANE + pin, vref, write, left, right);
      return (max_int(left, first) + min_int(right, last)) / 2;
    end
    for (int index = lane * PINS_PER_LANE; index < (lane + 1) * PINS_PER_LANE; index++) begin
      eye_edges(r, index, vref, write, left, right);
      lane_left  = max_int(lane_left, left);
      lane_right = min_int(lane_right, right);
    end
    return (lane_left + lane_right) / 2;
  endfunction

  // A fine span reaches half a coarse step into the eye past the run's end.
  // In a narrower window a counted point near the other edge can fail.
  function bit window_certain(int left, int right);
    bit coarse_inside = 1'b0;
    if (right < left || (right - left) / 2 < profile.min_margin) return 1'b0;
    if (right - left < profile.delay_step + profile.delay_step / 2 - 1) return 1'b0;
    for (int position = 0; position < profile.delay_count; position++)
    if (delay_at(position) >= left && delay_at(position) <= right) coarse_inside = 1'b1;
    return coarse_inside;
  endfunction

  // A prediction of a step that is aborted must not move the live set
  int saved_code[MAX_RANKS][NUM_PINS];
  int saved_vref[MAX_RANKS][NUM_LANES];
  int saved_ca[MAX_RANKS][NUM_CHANNELS];
  int saved_wck[MAX_RANKS][NUM_LANES];
  int saved_gate[MAX_RANKS][NUM_LANES];
  int saved_lat[MAX_RANKS][NUM_LANES];
  int saved_wr_code[MAX_RANKS][NUM_PINS];
  int saved_wvref[MAX_RANKS][NUM_LANES];
  int saved_win_left[MAX_RANKS][NUM_PINS];
  int saved_win_right[MAX_RANKS][NUM_PINS];
  int saved_win_steps[MAX_RANKS][NUM_PINS];
  bit saved_win_exact[MAX_RANKS][NUM_PINS];
  int saved_win_vref[MAX_RANKS][NUM_PINS];
  bit saved_changed;

  function void save_live();
    saved_changed = changed;
    saved_code = live_code;
    saved_vref = live_vref;
    saved_ca = live_ca;
    saved_wck = live_wck;
    saved_gate = live_gate;
    saved_lat = live_lat;
    saved_wr_code = live_wr_code;
    saved_wvref = live_wvref;
    saved_win_left = win_left;
    saved_win_right = win_right;
    saved_win_steps = win_steps;
    saved_win_exact = win_exact;
    saved_win_vref = win_vref;
  endfunction

  function void restore_live();
    changed = saved_changed;
    live_code = saved_code;
    live_vref = saved_vref;
    live_ca = saved_ca;
    live_wck = saved_wck;
    live_gate = saved_gate;
    live_lat = saved_lat;
    live_wr_code = saved_wr_code;
    live_wvref = saved_wvref;
    win_left = saved_win_left;
    win_right = saved_win_right;
    win_steps = saved_win_steps;
    win_exact = saved_win_exact;
    win_vref = saved_win_vref;
  endfunction

  // SET POINTS
  // Rows of each set point as a SAVE wrote them. Tracking is not followed,
  // so the rows only hold while it is off.
  int live_fsp;
  bit fsp_valid[NUM_FSP];
  bit changed;  // a commit changed the live set since its rows were loaded or saved
  bit stored;  // the live set is the live FSP's rows, tracking aside (FSP_STATUS bit 9)
  int fsp_code[NUM_FSP][MAX_RANKS][NUM_PINS];
  int fsp_vref[NUM_FSP][MAX_RANKS][NUM_LANES];
  int fsp_ca[NUM_FSP][MAX_RANKS][NUM_CHANNELS];
  int fsp_wck[NUM_FSP][MAX_RANKS][NUM_LANES];
  int fsp_gate[NUM_FSP][MAX_RANKS][NUM_LANES];
  int fsp_lat[NUM_FSP][MAX_RANKS][NUM_LANES];
  int fsp_wr_code[NUM_FSP][MAX_RANKS][NUM_PINS];
  int fsp_wvref[NUM_FSP][MAX_RANKS][NUM_LANES];
  int fsp_win_left[NUM_FSP][MAX_RANKS][NUM_PINS];  // saved margins, saturated to 127
  int fsp_win_right[NUM_FSP][MAX_RANKS][NUM_PINS];
  bit fsp_win_exact[NUM_FSP][MAX_RANKS][NUM_PINS];
  int fsp_win_vref[NUM_FSP][MAX_RANKS][NUM_PINS];

  function void save_fsp(int fsp);
    live_fsp = fsp;
    fsp_valid[fsp] = 1'b1;
    changed = 1'b0;
    stored = 1'b1;
    osc_save(fsp);
    fsp_code[fsp] = live_code;
    fsp_vref[fsp] = live_vref;
    fsp_ca[fsp] = live_ca;
    fsp_wck[fsp] = live_wck;
    fsp_gate[fsp] = live_gate;
    fsp_lat[fsp] = live_lat;
    fsp_wr_code[fsp] = live_wr_code;
    fsp_wvref[fsp] = live_wvref;
    foreach (win_left[r, p]) begin
      fsp_win_left[fsp][r][p]  = clamp_int(win_left[r][p] + win_steps[r][p], 0, 127);
      fsp_win_right[fsp][r][p] = clamp_int(win_right[r][p] - win_steps[r][p], 0, 127);
      fsp_win_exact[fsp][r][p] = win_exact[r][p];
      fsp_win_vref[fsp][r][p]  = win_vref[r][p];
    end
  endfunction

  // A switch to a trained set point loads its rows into the live set, and
  // a switch to an untrained one keeps the live set
  // The old set point first gets the live set back, tracking steps
  // included, when it is valid and the live set is stored.
  function void switch_fsp(int fsp);
    if (fsp != live_fsp && fsp_valid[live_fsp] && stored) save_fsp(live_fsp);
    osc_switch();
    live_fsp = fsp;
    if (fsp_valid[fsp]) load_fsp(fsp);
    else stored = 1'b0;
  endfunction

  // A retrain saves the live set into a valid live FSP before it borrows
  // the bus, so a failed or aborted retrain reloads the tracked codes
  function void retrain_save();
    if (fsp_valid[live_fsp]) save_fsp(live_fsp);
  endfunction

  // A search step that fails or is aborted reloads the live set point when
  // a commit has changed the live set since its rows were loaded or saved
  function void reload();
    if (!fsp_valid[live_fsp] || !changed) return;
    load_fsp(live_fsp);
    if (inband != null) inband.commit_due((1 << MAX_RANKS) - 1, (1 << NUM_LANES) - 1);
  endfunction

  function void load_fsp(int fsp);
    changed = 1'b0;
    stored = 1'b1;
    osc_load(fsp);
    live_code = fsp_code[fsp];
    live_vref = fsp_vref[fsp];
    live_ca = fsp_ca[fsp];
    live_wck = fsp_wck[fsp];
    live_gate = fsp_gate[fsp];
    live_lat = fsp_lat[fsp];
    live_wr_code = fsp_wr_code[fsp];
    live_wvref = fsp_wvref[fsp];
    foreach (win_left[r, p]) begin
      write_window(r, p, fsp_win_left[fsp][r][p], fsp_win_right[fsp][r][p], fsp_win_exact[fsp][r][p]);
      win_vref[r][p] = fsp_win_vref[fsp][r][p];
    end
    foreach (nudge_debt[r, p]) nudge_clear(r, p);
  endfunction

  // OSCILLATOR TRACKING
  // Each oscillator as the Owed steps rules give it: baseline and valid bit,
  // last count, and the step in flight with the codes it has moved. The
  // reference follows an oscillator only while it knows its state, which
  // starts where its baseline is known to be invalid (core reset, a commit
  // of its codes). A count that a cut round may or may not have delivered,
  // or a count taken before the settings were given, makes it unknown again.
  localparam int OSC_CODES = 2 * PINS_PER_LANE;
  bit osc_configured;
  bit dqo_tracked;  // in-band tracking not built or disabled
  int osc_threshold;
  bit osc_known[MAX_RANKS][NUM_LANES];
  bit osc_valid[MAX_RANKS][NUM_LANES];
  int osc_base[MAX_RANKS][NUM_LANES];
  int osc_count[MAX_RANKS][NUM_LANES];
  int osc_flight[MAX_RANKS][NUM_LANES];  // step in flight, +1 up, -1 down, 0 none
  bit osc_moved[MAX_RANKS][NUM_LANES][OSC_CODES];
  longint osc_moved_cycle[MAX_RANKS][NUM_LANES][OSC_CODES];
  int osc_drops[MAX_RANKS][NUM_LANES][OSC_CODES];  // windows that dropped the code
  longint osc_asked[MAX_RANKS][NUM_LANES];  // no window before it sees the step
  longint osc_pending[MAX_RANKS][NUM_LANES];  // every window from it sees the step
  int osc_low[MAX_RANKS][NUM_CHANNELS][2];  // last low byte of the read sub-sequence
  bit osc_cut[MAX_RANKS][NUM_CHANNELS];  // a cancel since the round started
  bit osc_open[MAX_RANKS][NUM_CHANNELS];  // a cancel may or may not have been taken
  int fsp_osc_base[NUM_FSP][MAX_RANKS][NUM_LANES];
  bit fsp_osc_valid[NUM_FSP][MAX_RANKS][NUM_LANES];
  bit fsp_osc_known[NUM_FSP][MAX_RANKS][NUM_LANES];
  int unsigned osc_steps_checked;
  int unsigned osc_counts_taken;
  int unsigned osc_steps_handed;  // DQO codes dropped twice and handed to the nudge
  int unsigned osc_windows_unknown;  // windows that may or may not have dropped a step
  int unsigned drops_unchecked;  // steps seen dropped where the window was not known
  longint now;
  bit training_due;  // a predicted search step, whose reads are not a re-measure

  // TRACK_CFG bit 1 as the block uses it. A write is in use from the first
  // cycle with STATUS.busy low once it has reached the core. The reference
  // only places that cycle between the start of the write and a quiet bus
  // after its completion, so a step that would start in between may or may
  // not be made (osc_maybe). Such a step counts as made once a code moves
  // for it, and as not made once a window that would have applied it
  // leaves its codes alone.
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;
  bit osc_enabled;
  bit osc_enable_next;
  bit osc_changing;
  bit osc_change_reached;  // the write has completed
  longint osc_change_from;
  int osc_quiet_cycles;
  bit osc_maybe[MAX_RANKS][NUM_LANES];
  longint osc_decided[MAX_RANKS][NUM_LANES];  // last cycle in which the block starts the step
  int unsigned osc_steps_maybe;
  int unsigned osc_maybe_made;
  int unsigned osc_maybe_not_made;
  int unsigned osc_enable_changes;

  function void osc_reset();
    foreach (osc_known[r, l]) begin
      osc_known[r][l] = 1'b1;
      osc_valid[r][l] = 1'b0;
      osc_forget(r, l);
    end
    foreach (osc_cut[r, c]) begin
      osc_cut[r][c]  = 1'b0;
      osc_open[r][c] = 1'b0;
    end
    foreach (win_left[r, p]) write_window(r, p, 0, 0, 1'b0);
    foreach (nudge_debt[r, p]) nudge_clear(r, p);
    hold_reset();
    codes_hidden = 1'b0;
    remeasure_end_scans();
  endfunction

  // The reference no longer knows an oscillator, nor the nudge of its codes
  function void osc_lose(int r, int l);
    osc_known[r][l] = 1'b0;
    if (l % 2 == 0) return;
    for (int p = (l / 2) * OSC_CODES; p < (l / 2 + 1) * OSC_CODES; p++) begin
      if (nudge_exact[r][p]) nudge_codes_lost++;
      nudge_exact[r][p] = 1'b0;
    end
  endfunction

  function void osc_forget(int r, int l);
    osc_count[r][l]  = -1;
    osc_flight[r][l] = 0;
    osc_maybe[r][l]  = 1'b0;
    foreach (osc_moved[r][l][k]) begin
      osc_moved[r][l][k] = 1'b0;
      osc_drops[r][l][k] = 0;
    end
  endfunction

  // Settings of OSC_THR and TRACK_CFG as the test programmed them
  function void follow_oscillators(bit inband_on, int threshold);
    osc_configured = 1'b1;
    dqo_tracked = !(build.inband_tracking && inband_on);
    osc_threshold = threshold;
  endfunction

  // ENABLE
  // A core reset returns TRACK_CFG to its reset value, oscillator off
  function void osc_enable_reset();
    osc_enabled = 1'b0;
    osc_changing = 1'b0;
    osc_change_reached = 1'b0;
  endfunction

  // Called before a TRACK_CFG write starts
  function void osc_enable_begin(bit on);
    if (!osc_changing && on == osc_enabled) return;
    if (!osc_changing) osc_change_from = now;
    osc_enable_next = on;
    osc_changing = 1'b1;
    osc_change_reached = 1'b0;
    osc_quiet_cycles = 0;
    osc_enable_changes++;
    // A step started within its slack before the write may have been
    // decided after it
    if (!on) begin
      foreach (osc_known[r, l])
      if (osc_flight[r][l] != 0 && !osc_any_moved(r, l) && osc_decided[r][l] >= osc_change_from)
        osc_maybe[r][l] = 1'b1;
      foreach (osc_open[r, c]) osc_open[r][c] = 1'b1;
    end else begin
      foreach (osc_known[r, l]) if (osc_known[r][l]) osc_next_step(r, l);
    end
  endfunction

  // Called once the write has completed
  function void osc_enable_reached();
    if (osc_changing) osc_change_reached = 1'b1;
  endfunction

  // The written value is in use. Four quiet cycles of the bus after the
  // write show a cycle with STATUS.busy low, since a run raises o_trn_req
  // two cycles after its take cycle. A retrain that saves first raises it
  // later, and is not allowed for here.
  function void osc_enable_watch(bit bus_quiet);
    if (!osc_changing || !osc_change_reached) return;
    osc_quiet_cycles = bus_quiet ? osc_quiet_cycles + 1 : 0;
    if (osc_quiet_cycles < 4) return;
    osc_changing = 1'b0;
    osc_enabled  = osc_enable_next;
    if (!osc_enabled) begin
      // disabling cancels the round in progress
      foreach (osc_cut[r, c]) osc_cut[r][c] = 1'b1;
      return;
    end
    // every owed step is now in flight
    foreach (osc_known[r, l]) begin
      if (osc_maybe[r][l]) begin
        osc_maybe[r][l] = 1'b0;
        if (osc_pending[r][l] > now + STEP_SLACK) osc_pending[r][l] = now + STEP_SLACK;
      end
      if (osc_known[r][l]) osc_next_step(r, l);
    end
  endfunction

  function bit osc_any_moved(int r, int l);
    foreach (osc_moved[r][l][k]) if (osc_moved[r][l][k]) return 1'b1;
    return 1'b0;
  endfunction

  function bit osc_off();
    return !osc_enabled && !osc_changing;
  endfunction

  // A commit of read codes invalidates the DQO baselines of its rank for
  // every channel with a lane in the mask, of write codes the DQI ones
  function void osc_commit(int r, int lane_mask, bit write);
    training_due = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      int l = 2 * c + (write ? 0 : 1);
      if (!lane_mask[2*c] && !lane_mask[2*c+1]) continue;
      osc_known[r][l] = 1'b1;
      osc_valid[r][l] = 1'b0;
      osc_forget(r, l);
    end
    if (write) return;
    for (int p = 0; p < NUM_PINS; p++) if (lane_mask[p/PINS_PER_LANE]) nudge_clear(r, p);
    if (inband != null) inband.commit_due(1 << r, lane_mask);
  endfunction

  function void osc_save(int fsp);
    fsp_osc_base[fsp]  = osc_base;
    fsp_osc_valid[fsp] = osc_valid;
    fsp_osc_known[fsp] = osc_known;
  endfunction

  function void osc_load(int fsp);
    osc_base  = fsp_osc_base[fsp];
    osc_valid = fsp_osc_valid[fsp];
    osc_known = fsp_osc_known[fsp];
    foreach (osc_known[r, l]) osc_forget(r, l);
  endfunction

  // A switch forgets every count and step in flight, cancels a round and
  // clears every nudge debt
  function void osc_switch();
    foreach (osc_known[r, l]) osc_forget(r, l);
    foreach (osc_cut[r, c]) osc_cut[r][c] = 1'b1;
    foreach (nudge_debt[r, p]) nudge_clear(r, p);
    remeasure_end_scans();
  endfunction

  // A restore brings the baselines back as they were, without counts or
  // steps in flight. The restored windows are not followed here.
  function void osc_restore();
    if (inband != null) inband.lose_all();
    foreach (osc_known[r, l]) osc_forget(r, l);
    foreach (win_left[r, p]) win_exact[r][p] = 1'b0;
    foreach (nudge_debt[r, p]) nudge_clear(r, p);
  endfunction

  function void osc_unknown();
    foreach (osc_known[r, l]) osc_lose(r, l);
  endfunction

  // A window whose steps trial codes may have hidden. The live codes the
  // windows and re-measures are placed around are no longer known.
  function void steps_hidden();
    if (inband != null) inband.lose_codes();
    osc_unknown();
    codes_hidden = 1'b1;
    foreach (win_exact[r, p]) win_exact[r][p] = 1'b0;
    remeasure_end_scans();
  endfunction

  // Low power acknowledged cancels a round. A request that is up but not
  // yet acknowledged may be taken as accepted, so its round is left open.
  // A commit that invalidates a baseline cancels the round in progress, and
  // a read sub-sequence that waited behind the run then takes no counts.
  function void osc_cycle(longint cycle, bit lp_req, bit lp_ack, bit released);
    now = cycle;
    osc_enable_watch(!phy.vif.trn_req && !phy.vif.trn_gnt);
    if (released && training_due) foreach (osc_cut[r, c]) osc_cut[r][c] = 1'b1;
    if (released) training_due = 1'b0;
    foreach (osc_cut[r, c]) begin
      if (lp_ack) osc_cut[r][c] = 1'b1;
      else if (lp_req) osc_open[r][c] = 1'b1;
    end
  endfunction

  // Frames of the oscillator sub-sequences as the DRAM model answers them
  function void dram_command(int r, int c, ca_frame_t frame, logic [7:0] value);
    int address;
    int kind;
    // A start sub-sequence asked for before a disable still runs, and
    // nothing more of its round follows
    if (lp5x_command(frame) == LP5X_MPC_OSC) begin
      if (osc_off()) return;
      osc_cut[r][c]  = 1'b0;
      osc_open[r][c] = osc_changing && !osc_enable_next;
      return;
    end
    // The ranks of a re-measure that the reference follows. A re-measure it
    // was not told of may be followed by nudge steps it cannot predict.
    if (remeasure_running) begin
      bit read = lp5x_command(frame) == LP5X_RDC;
      for (int q = 0; q < build.num_ranks; q++) begin
        if (read && q == r) remeasure_next_frame[q] = -1;
        else if (remeasure_rank[q] && remeasure_next_frame[q] < 0) remeasure_next_frame[q] = now;
      end
    end
    if (lp5x_command(frame) == LP5X_RDC && remeasure_running) begin
      if (r < build.num_ranks) remeasure_rank[r] = 1'b1;
      return;
    end
    if (lp5x_command(frame) == LP5X_RDC && !training_due && dqo_tracked) begin
      for (int l = 1; l < NUM_LANES; l += 2) osc_lose(r, l);
      return;
    end
    if (lp5x_command(frame) != LP5X_MRR) return;
    address = lp5x_address(frame);
    kind = (address inside {LP5X_MR_OSC_DQO_LO, LP5X_MR_OSC_DQO_HI}) ? 1 : 0;
    if (address inside {LP5X_MR_OSC_DQI_LO, LP5X_MR_OSC_DQO_LO}) osc_low[r][c][kind] = value;
    if (address inside {LP5X_MR_OSC_DQI_HI, LP5X_MR_OSC_DQO_HI})
      osc_count_seen(r, 2 * c + kind, {value, 8'(osc_low[r][c][kind])}, osc_cut[r][c],
                     osc_open[r][c]);
  endfunction

  function void osc_count_seen(int r, int l, int count, bit cut, bit open);
    if (r >= build.num_ranks || cut) return;
    if (open || (osc_maybe[r][l] && !osc_changing)) begin
      osc_lose(r, l);
      return;
    end
    osc_counts_taken++;
    if (!osc_valid[r][l]) begin
      osc_valid[r][l] = 1'b1;
      osc_base[r][l]  = count;
      osc_forget(r, l);
      return;
    end
    if (!osc_configured) osc_lose(r, l);
    osc_count[r][l] = count;
    osc_next_step(r, l, COUNT_SLACK);
  endfunction

  function bit osc_tracked(int l);
    return (l % 2 == 0) || dqo_tracked;
  endfunction

  typedef enum {
    DROP_NO,
    DROP_YES,
    DROP_UNKNOWN
  } step_drop_t;

  // A step is sure to be pending within the slack after the model starts
  // it. A count is taken when the MRR answer returns, which the model does
  // not see, so its steps get the longer slack.
  localparam int STEP_SLACK = 16;
  localparam int COUNT_SLACK = 256;

  // No step starts while a nudge step of one of the 18 codes is outstanding
  function void osc_next_step(int r, int l, int slack = STEP_SLACK);
    int d;
    if (osc_flight[r][l] != 0 || osc_count[r][l] < 0 || osc_threshold == 0 || !osc_tracked(l))
      return;
    if (l % 2 == 1 && nudge_blocks(r, l)) return;
    if (osc_off()) return;
    d = osc_count[r][l] - osc_base[r][l];
    if (d <= -osc_threshold) osc_flight[r][l] = 1;
    else if (d >= osc_threshold) osc_flight[r][l] = -1;
    foreach (osc_moved[r][l][k]) begin
      osc_moved[r][l][k] = 1'b0;
      osc_drops[r][l][k] = 0;
    end
    osc_asked[r][l]   = now;
    osc_pending[r][l] = now + slack;
    osc_decided[r][l] = now + slack;
    osc_maybe[r][l]   = osc_changing && osc_flight[r][l] != 0;
    if (osc_maybe[r][l]) osc_steps_maybe++;
    // once enabled, the step is made, but when is not known yet
    if (osc_maybe[r][l] && osc_enable_next) osc_pending[r][l] = NEVER;
  endfunction

  // A step that may not have been made was not: a window that would have
  // applied it left its codes alone
  function void osc_not_made(int r, int l);
    osc_maybe_not_made++;
    osc_flight[r][l] = 0;
    osc_maybe[r][l]  = 1'b0;
    osc_next_step(r, l);
  endfunction

  // Every code of the step moved or was handed to the nudge, so the
  // baseline moves one threshold toward the count
  function void osc_step_done(int r, int l);
    foreach (osc_moved[r][l][k]) if (!osc_moved[r][l][k]) return;
    osc_base[r][l] = clamp_int(osc_base[r][l] - osc_flight[r][l] * osc_threshold, 0, 65535);
    osc_flight[r][l] = 0;
    osc_next_step(r, l);
  endfunction

  // After a window, the codes of a DQO step that it dropped. A code dropped
  // once is asked for again, and dropped twice it goes to the nudge.
  // Returns an error message for a code the window should have moved.
  function string osc_window(int r, int l, longint grant);
    int first = (l / 2) * OSC_CODES;
    bit dropped = 1'b0;
    bit pending = grant >= osc_pending[r][l];
    if (osc_flight[r][l] == 0 || grant < osc_asked[r][l]) return "";

    // Every code of a step becomes pending in the same cycle. A code of it
    // that this window moved shows the step was pending, and a code with
    // room that it left alone shows it was not.
    for (int k = 0; k < OSC_CODES && !pending; k++)
    if (osc_moved[r][l][k] && osc_moved_cycle[r][l][k] > grant) pending = 1'b1;
    for (int k = 0; k < OSC_CODES && !pending; k++)
    if (!osc_moved[r][l][k] && step_drop(r, first + k, osc_flight[r][l]) == DROP_NO) return "";

    for (int k = 0; k < OSC_CODES; k++) begin
      step_drop_t drop;
      if (osc_moved[r][l][k]) continue;
      drop = step_drop(r, first + k, osc_flight[r][l]);
      // A re-measure commit in the window cycle keeps the step pending
      if (drop == DROP_NO && pending && grant + 1 == commit_window) continue;
      if (drop == DROP_NO && pending && osc_maybe[r][l]) begin
        osc_not_made(r, l);
        return "";
      end
      if (drop == DROP_NO && pending) begin
        string why = $sformatf(
            "read code rank %0d pin %0d kept its oscillator step %0d through the window of cycle %0d (count %0d, baseline %0d, step asked in cycle %0d, distances %0d and %0d written %s, %0d steps since)",
            r, first + k, osc_flight[r][l], grant, osc_count[r][l], osc_base[r][l],
            osc_asked[r][l], win_left[r][first+k], win_right[r][first+k],
            win_exact[r][first+k] ? "exactly" : "within the jitter", win_steps[r][first+k]);
        osc_lose(r, l);
        return why;
      end
      // neither moved nor dropped, so not yet pending
      if (drop == DROP_NO) continue;
      if (!pending) begin
        osc_windows_unknown++;
        tb_log::info($sformatf(
                     "reference loses the oscillator of rank %0d lane %0d: window of cycle %0d, step asked in cycle %0d may not have been pending",
                     r, l, grant, osc_asked[r][l]));
        osc_lose(r, l);
        return "";
      end
      // A step that may not have been made cannot be told from a dropped one
      if (osc_maybe[r][l]) begin
        osc_windows_unknown++;
        osc_lose(r, l);
        return "";
      end
      // A pending step that the window left alone near the edge of a
      // window the reference could not measure was dropped, unchecked.
      if (drop == DROP_UNKNOWN) drops_unchecked++;
      osc_drops[r][l][k]++;
      dropped = 1'b1;
      if (osc_drops[r][l][k] < 2) continue;
      osc_moved[r][l][k] = 1'b1;
      osc_steps_handed++;
      nudge_add(r, first + k, osc_flight[r][l]);
      if (remeasure_running && remeasure_visible) walk_unknown[r][first+k] = 1'b1;
      if (nudge_held[r][first+k]) held_handovers.push_back(grant);
    end
    if (!dropped) return "";
    osc_asked[r][l]   = grant + 1;
    osc_pending[r][l] = grant + STEP_SLACK;
    osc_step_done(r, l);
    return "";
  endfunction

  // How much of the tracking the reference predicted and how much it lost
  function void report_following();
    int known = 0;
    foreach (osc_known[r, l]) if (r < build.num_ranks && osc_known[r][l]) known++;
    $display("FOLLOW oscillator steps checked %0d, nudge steps checked %0d, re-measures predicted %0d, hold events %0d (exact %0b)",
             osc_steps_checked, nudge_steps_checked, remeasures_predicted, hold_events, hold_exact);
    $display("FOLLOW drops seen but not checked against an unknown window %0d", drops_unchecked);
    $display("FOLLOW oscillator enable changes %0d, steps started while one took effect %0d (made %0d, not made %0d)",
             osc_enable_changes, osc_steps_maybe, osc_maybe_made, osc_maybe_not_made);
    $display("FOLLOW walk: window steps before the walk %0d, after it %0d, either %0d, codes left open %0d, hold events checked at the release %0d, walk ends checked %0d",
             walk_windows_before, walk_windows_after, walk_windows_open, walk_codes_open,
             walk_events_checked, walk_ends_checked);
    $display("FOLLOW lost: oscillators still known %0d of %0d, windows left unknown %0d (oscillator) and %0d (nudge), nudge codes lost %0d, re-measured codes without a known debt %0d",
             known, build.num_ranks * NUM_LANES, osc_windows_unknown, nudge_windows_unknown,
             nudge_codes_lost, nudge_debts_unknown);
    if (inband != null && build.inband_tracking) inband.report();
  endfunction

  // Steps in flight that the known oscillators still owe
  function int osc_owed();
    int owed = 0;
    for (int r = 0; r < build.num_ranks; r++)
    for (int l = 0; l < NUM_LANES; l++) if (osc_known[r][l] && osc_flight[r][l] != 0) owed++;
    return owed;
  endfunction

  // An applied tracking step of one code. The live set follows it. When the
  // code's oscillator is tracked and known, the step must be the one it has
  // in flight and must not move the code twice, unless it is the outstanding
  // nudge step of a read code. Returns an error message, empty when the step
  // is allowed.
  function string tracking_step(bit write, int r, int pin, int direction);
    int c = pin / (2 * PINS_PER_LANE);
    int l = 2 * c + (write ? 0 : 1);
    int k = pin % OSC_CODES;
    string why = "";
    if (write) begin
      live_wr_code[r][pin] += direction;
    end else begin
      live_code[r][pin] += direction;
      win_steps[r][pin] += direction;
      if (remeasure_running && remeasure_visible)
        walk_steps.push_back('{window_cycle, r, pin, direction});
    end
    if (!osc_configured || !osc_known[r][l] || !osc_tracked(l)) return "";
    if (!write) begin
      if (!nudge_exact[r][pin]) begin
        osc_lose(r, l);
        return "";
      end
      if (nudge_out[r][pin] == direction) return nudge_step(r, pin);
      if (nudge_out[r][pin] != 0) begin
        why = $sformatf(
            "read code rank %0d pin %0d stepped %0d while its nudge step %0d is outstanding (debt %0d)",
            r, pin, direction, nudge_out[r][pin], nudge_debt[r][pin]);
        osc_lose(r, l);
        return why;
      end
    end
    osc_steps_checked++;
    if (osc_flight[r][l] != direction) begin
      why = $sformatf(
          "%s code rank %0d pin %0d stepped %0d, its oscillator (lane %0d) owes %0d (count %0d, baseline %0d)",
          write ? "write" : "read", r, pin, direction, l, osc_flight[r][l], osc_count[r][l],
          osc_base[r][l]);
      if (!write) why = {why, $sformatf(" and its nudge debt is %0d", nudge_debt[r][pin])};
      osc_lose(r, l);
      return why;
    end
    if (osc_moved[r][l][k]) begin
      osc_lose(r, l);
      return $sformatf("%s code rank %0d pin %0d stepped twice for one oscillator step",
                       write ? "write" : "read", r, pin);
    end
    if (osc_maybe[r][l]) osc_maybe_made++;
    osc_maybe[r][l] = 1'b0;
    osc_moved[r][l][k] = 1'b1;
    osc_moved_cycle[r][l][k] = now;
    osc_step_done(r, l);
    return "";
  endfunction

  // NUDGE
  // Written read windows of every code (distances from the code when
  // written, and the net steps since), the re-measures of the sub-sequence
  // the test names, and the nudge debt of each untracked read code. A
  // window is exact when it was written without jitter, and a debt when it
  // came from an exact re-measure of an unchanged eye.
  int nudge_guard = 4;  // TRACK_CFG guard band
  int nudge_distance = 1;  // NUDGE_CFG distance D
  int remeasure_flow = -1;  // first entry of the re-measure sub-sequence
  int remeasure_lanes = (1 << NUM_LANES) - 1;
  bit remeasure_running;
  string remeasure_why;
  bit codes_hidden;  // a window may have stepped codes out of sight
  localparam int MAX_SCAN = 2 * (63 + 3) + 1;
  bit vote_known[NUM_LANES];
  int vote_code[NUM_LANES][2][PINS_PER_LANE][MAX_SCAN];
  bit vote_pass[NUM_LANES][2][PINS_PER_LANE][MAX_SCAN];
  bit remeasure_rank[MAX_RANKS];  // ranks whose scans were seen
  int remeasure_eye[MAX_RANKS][NUM_PINS];  // eye centers when the scans began
  int win_left[MAX_RANKS][NUM_PINS];
  int win_right[MAX_RANKS][NUM_PINS];
  int win_steps[MAX_RANKS][NUM_PINS];
  bit win_exact[MAX_RANKS][NUM_PINS];
  int win_vref[MAX_RANKS][NUM_PINS];  // read Vref of the lane when the window was written
  int nudge_debt[MAX_RANKS][NUM_PINS];
  int nudge_out[MAX_RANKS][NUM_PINS];  // outstanding step, +1 up, -1 down, 0 none
  bit nudge_free[MAX_RANKS][NUM_PINS];  // outstanding step detached from the debt
  bit nudge_exact[MAX_RANKS][NUM_PINS];
  longint nudge_asked[MAX_RANKS][NUM_PINS];
  longint nudge_pending[MAX_RANKS][NUM_PINS];
  int unsigned remeasures_predicted;
  int unsigned nudge_debts_set;
  int unsigned nudge_debts_capped;  // more than 15 further oscillator steps owed
  int unsigned nudge_steps_checked;
  int unsigned nudge_steps_dropped;
  int unsigned nudge_detached_dropped;
  int unsigned nudge_windows_unknown;  // windows that may or may not have dropped a step
  int unsigned nudge_codes_lost;  // codes whose nudge became unknown
  int unsigned nudge_debts_unknown;  // codes a re-measure wrote without a known debt

  // held codes and the HOLD_INFO they leave
  bit nudge_held[MAX_RANKS][NUM_PINS];
  bit hold_known[MAX_RANKS][NUM_PINS];
  longint held_handovers[$];  // windows that handed a DQO step of a held code to the nudge
  int unsigned hold_events;  // saturating at 255 like the register
  int hold_rank;
  int hold_lane;
  bit hold_exact;  // every hold decision was made on a known code
  longint hold_began;  // start of the re-measure whose commit raised the last event
  longint hold_cycle;  // release of the bus after it
  longint remeasure_began;
  int unsigned nudge_codes_held;  // commits that found a code without room

  // THE WALK
  // A commit forms its debts and holds one lane per cycle, each on the
  // values of the cycle s in which the walk takes the lane. The commit cycle
  // t is only known to lie between the last beat of the rank's scans and
  // the first frame after them, so a window in that span may come before
  // or after s. The steps of the windows seen after the scans are kept, and
  // every order they allow is tried. A code whose orders disagree is left
  // unknown, with the debts it may have in walk_debts.
  typedef struct {
    longint cycle;  // window cycle
    int r;
    int p;
    int direction;
  } walk_step_t;
  walk_step_t walk_steps[$];
  longint window_cycle;  // window whose steps are being followed
  int remeasure_bursts = 3;
  int remeasure_ranks = (1 << MAX_RANKS) - 1;
  longint remeasure_next_frame[MAX_RANKS];  // first frame after the rank's reads
  bit remeasure_retrain_low;  // RETRAIN was low when the re-measure began
  bit remeasure_visible;  // a window was seen after the scans
  longint commit_window = -1;  // window after the scans, which a commit may share
  bit remeasure_new_hold;
  int remeasure_last_rank;  // last rank committed by the reference
  bit walk_unknown[MAX_RANKS][NUM_PINS];  // a nudge step or hand-over meets the walk
  int walk_debts[MAX_RANKS][NUM_PINS][$];  // debts the window orders allow
  int unsigned walk_windows_before;
  int unsigned walk_windows_after;
  int unsigned walk_windows_open;
  int unsigned walk_codes_open;
  int unsigned walk_events_checked;
  int unsigned walk_ends_checked;

  function void write_window(int r, int p, int left, int right, bit exact);
    win_left[r][p]  = left;
    win_right[r][p] = right;
    win_steps[r][p] = 0;
    win_exact[r][p] = exact;
    win_vref[r][p]  = live_vref[r][p/PINS_PER_LANE];
  endfunction

  function void nudge_clear(int r, int p);
    nudge_debt[r][p]  = 0;
    nudge_out[r][p]   = 0;
    nudge_free[r][p]  = 1'b0;
    nudge_exact[r][p] = 1'b1;
    nudge_held[r][p]  = 1'b0;
    hold_known[r][p]  = 1'b1;
  endfunction

  // A DQO step handed over adds nothing to a held code
  function void nudge_add(int r, int p, int direction);
    if (nudge_exact[r][p] && !nudge_held[r][p])
      nudge_debt[r][p] = clamp_int(nudge_debt[r][p] + direction, -31, 31);
  endfunction

  function void hold_reset();
    hold_events = 0;
    hold_rank = 0;
    hold_lane = 0;
    hold_exact = 1'b1;
    hold_began = -1;
    hold_cycle = -1;
    held_handovers.delete();
  endfunction

  // A nudge step of one of the oscillator's 18 codes is outstanding
  function bit nudge_blocks(int r, int l);
    for (int p = (l / 2) * OSC_CODES; p < (l / 2 + 1) * OSC_CODES; p++)
    if (nudge_out[r][p] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // THE p AND o OF THE NUDGE DEBT
  // Steps still owed to a code at a re-measure commit, pending or not, since
  // the reference does not follow when a step becomes pending: an
  // outstanding nudge step, the DQO step in flight unless it has moved the
  // code or was handed to the nudge, and the further whole thresholds of
  // the count difference beyond the baseline that step leaves behind.
  // Capped is set when more than 15 further steps are owed, which leaves
  // the new debt at 0.
  function int owed_oscillator_steps(int r, int p, output bit capped);
    int l = 2 * (p / OSC_CODES) + 1;
    int base = osc_base[r][l];
    int further = 0;
    int owed = nudge_out[r][p];
    capped = 1'b0;
    if (!osc_tracked(l) || !osc_valid[r][l] || osc_threshold == 0) return owed;
    if (osc_flight[r][l] != 0) begin
      if (!osc_moved[r][l][p%OSC_CODES]) owed += osc_flight[r][l];
      base = clamp_int(base - osc_flight[r][l] * osc_threshold, 0, 65535);
    end
    if (osc_count[r][l] < 0) return owed;
    for (int step = 0; step < 65536 / osc_threshold + 1; step++) begin
      int d = osc_count[r][l] - base;
      int direction = (d <= -osc_threshold) ? 1 : (d >= osc_threshold) ? -1 : 0;
      int next = clamp_int(base - direction * osc_threshold, 0, 65535);
      if (direction == 0 || next == base) break;
      further += direction;
      base = next;
    end
    capped = abs_int(further) > 15;
    return owed + further;
  endfunction

  // Debt of an offset d from the re-measured center, saturated
  function int nudge_debt_of(int d);
    int debt = 0;
    if (d > nudge_distance) debt = d - nudge_distance;
    else if (d < -nudge_distance) debt = d + nudge_distance;
    return clamp_int(debt, -31, 31);
  endfunction

  // The re-measure sub-sequence has begun. The PHY model keeps the
  // calibration reads it samples from here on.
  function void remeasure_begin();
    if (!osc_configured) return;
    remeasure_running = 1'b1;
    phy.samples.delete();
    phy.keep_samples = 1'b1;
    remeasure_began = now;
    remeasure_retrain_low = !phy.vif.intr[INTR_RETRAIN];
    remeasure_visible = 1'b0;
    walk_steps.delete();
    foreach (walk_unknown[r, p]) walk_unknown[r][p] = 1'b0;
    foreach (remeasure_rank[r]) begin
      remeasure_rank[r] = 1'b0;
      remeasure_next_frame[r] = -1;
      phy.sample_due[r] = -1;
    end
    foreach (remeasure_eye[r, p]) remeasure_eye[r][p] = phy.center_of(TIMING_RD, r, p);
  endfunction

  // The bus was released after a re-measure: the commits of its ranks in
  // order, then the nudge steps they ask for. Every hold and its event must
  // be in place by the fall of o_trn_req, which must also leave the last
  // walk time to end (Specification, Walk). Returns an error message.
  function string remeasure_end(longint released, bit retrain_at_release);
    string why = "";
    bit failed = 1'b0;
    int unsigned predicted = remeasures_predicted;
    if (!remeasure_running) return "";
    remeasure_why = "";
    remeasure_new_hold = 1'b0;
    remeasure_last_rank = -1;
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!remeasure_rank[r]) continue;
      if (failed)
        why = $sformatf(
            "rank %0d was re-measured after a lower rank lost a side in the reference", r);
      else failed = !remeasure_commit(r);
      if (!failed) remeasure_last_rank = r;
    end
    if (remeasure_new_hold && hold_exact && remeasure_retrain_low) begin
      walk_events_checked++;
      if (!retrain_at_release)
        why = $sformatf(
            "re-measure that began in cycle %0d newly held codes (HOLD_INFO rank %0d lane %0d), but RETRAIN was still low when o_trn_req fell in cycle %0d",
            remeasure_began, hold_rank, hold_lane, released);
    end
    if (remeasure_last_rank >= 0 && remeasures_predicted != predicted
        && phy.sample_due[remeasure_last_rank] >= 0) begin
      longint earliest = phy.sample_due[remeasure_last_rank] + walk_lanes() + 6;
      walk_ends_checked++;
      if (released < earliest)
        why = $sformatf(
            "o_trn_req fell in cycle %0d, before the walk of rank %0d (%0d lanes) could end: its last scan beat came in cycle %0d, so no END before cycle %0d",
            released, remeasure_last_rank, walk_lanes(), phy.sample_due[remeasure_last_rank],
            earliest);
    end
    remeasure_end_scans();
    nudge_ask();
    return (why != "") ? why : remeasure_why;
  endfunction

  function int walk_lanes();
    int count = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) if (remeasure_lanes[lane]) count++;
    return count;
  endfunction

  // Scans of every rank done and the live codes back at the ports, so a
  // window's steps can be seen while the re-measure still holds the bus
  function bit window_visible();
    int h = nudge_guard + 3;
    int count[MAX_RANKS][NUM_LANES];
    if (!remeasure_running || codes_hidden) return 1'b0;
    foreach (count[r, l]) count[r][l] = 0;
    foreach (phy.samples[i]) count[phy.samples[i].rank][phy.samples[i].lane]++;
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!remeasure_ranks[r]) continue;
      for (int lane = 0; lane < NUM_LANES; lane++)
      if (remeasure_lanes[lane] && count[r][lane] != 2 * (2 * h + 1) * remeasure_bursts)
        return 1'b0;
      for (int p = 0; p < NUM_PINS; p++) if (phy.vif.rd_code[r][p] != live_code[r][p]) return 1'b0;
    end
    remeasure_visible = 1'b1;
    return 1'b1;
  endfunction

  function int walk_moved(int r, int p);
    int moved = 0;
    foreach (walk_steps[i]) if (walk_steps[i].r == r && walk_steps[i].p == p) moved += walk_steps[i].direction;
    return moved;
  endfunction

  // Window steps of a code that certainly came before the walk took its
  // lane (first) and that may have (last). The lane is the k-th of the walk.
  function void walk_orders(int r, int p, int k, output int first, output int last);
    longint low = phy.sample_due[r];
    longint high = (remeasure_next_frame[r] >= 0) ? remeasure_next_frame[r] : now;
    first = 0;
    last  = 0;
    foreach (walk_steps[i]) begin
      if (walk_steps[i].r != r || walk_steps[i].p != p) continue;
      // one cycle of slack each way for the order of the testbench's sampling
      if (low >= 0 && walk_steps[i].cycle < low + k) begin
        first++;
        last++;
        walk_windows_before++;
      end else if (walk_steps[i].cycle >= high + 2 + k) begin
        walk_windows_after++;
      end else begin
        last++;
        walk_windows_open++;
      end
    end
  endfunction

  // A step applied before the commit is inside the written distances, and
  // one after it moves them, which places the next scans one step apart
  // (Specification, Re-measure). The live distances are the same either
  // way. A code whose steps may fall on either side keeps them as steps
  // since the write, and its next scans are taken from the sampled codes.
  function void written_form(int r, int p, int left, int right, int c);
    longint low = phy.sample_due[r];
    longint high = (remeasure_next_frame[r] >= 0) ? remeasure_next_frame[r] : now;
    int ahead = 0;
    foreach (walk_steps[i]) begin
      if (walk_steps[i].r != r || walk_steps[i].p != p) continue;
      if (low >= 0 && walk_steps[i].cycle < low - 1) ahead += walk_steps[i].direction;
      else if (walk_steps[i].cycle < high + 1) win_exact[r][p] = 1'b0;
    end
    if (ahead == 0) return;
    win_left[r][p]  = clamp_int(c + ahead - left, 0, 127);
    win_right[r][p] = clamp_int(right - c - ahead, 0, 127);
    win_steps[r][p] -= ahead;
  endfunction

  // Debt and hold of a code whose lane the walk took after the first
  // `moved_first` of its window steps: those moved the distances, the others were
  // still pending or owed
  function void walk_sample(int r, int p, int left, int right, int owed, bit capped, int moved_first,
                            output int debt, output bit held);
    int a = left;
    int b = right;
    int o = owed;
    int taken = 0;
    foreach (walk_steps[i]) begin
      if (walk_steps[i].r != r || walk_steps[i].p != p) continue;
      if (taken++ < moved_first) begin
        a += walk_steps[i].direction;
        b -= walk_steps[i].direction;
      end else begin
        o += walk_steps[i].direction;
      end
    end
    debt = 0;
    if (dqo_tracked && !capped) debt = nudge_debt_of((b - a) / 2 - o);
    held = a <= nudge_guard && b <= nudge_guard && (debt != 0 || !dqo_tracked);
    if (held) debt = 0;
  endfunction

  function void remeasure_end_scans();
    remeasure_running = 1'b0;
    walk_steps.delete();
    phy.keep_samples = 1'b0;
    phy.samples.delete();
  endfunction

  // Voted points of the two scans of every lane of one rank, from the
  // calibration reads the PHY model sampled: 2H + 1 points per scan, each of
  // an equal number of bursts at one code per pin. A lane whose reads do not
  // split that way has no votes.
  function void remeasure_tally(int r, int h);
    int index[NUM_LANES][$];
    foreach (phy.samples[i]) if (phy.samples[i].rank == r) index[phy.samples[i].lane].push_back(i);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int points = 2 * (2 * h + 1);
      int bursts = index[lane].size() / points;
      vote_known[lane] = !codes_hidden && bursts > 0 && index[lane].size() == bursts * points
                         && 2 * h + 1 <= MAX_SCAN;
      for (int point = 0; point < points && vote_known[lane]; point++) begin
        int side = point / (2 * h + 1);
        int k = point % (2 * h + 1);
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          int passes = 0;
          vote_code[lane][side][pin][k] = phy.samples[index[lane][point*bursts]].code[pin];
          for (int b = 0; b < bursts; b++) begin
            lane_sample_t sample = phy.samples[index[lane][point*bursts+b]];
            if (sample.code[pin] != vote_code[lane][side][pin][k]) vote_known[lane] = 1'b0;
            if (sample.pass[pin]) passes++;
          end
          vote_pass[lane][side][pin][k] = 2 * passes > bursts;
        end
      end
    end
  endfunction

  // A point of the scans passes, for the lane as a whole without per-bit deskew
  function bit remeasure_pass(int r, int p, int code);
    int lane = p / PINS_PER_LANE;
    if (build.per_bit_deskew) return phy.nominal_pass(r, p, code, live_vref[r][lane]);
    for (int q = lane * PINS_PER_LANE; q < (lane + 1) * PINS_PER_LANE; q++)
    if (!phy.nominal_pass(r, q, code, live_vref[r][lane])) return 1'b0;
    return 1'b1;
  endfunction

  // A voted point, for the lane as a whole without per-bit deskew
  function bit lane_vote(int lane, int side, int p, int k);
    if (build.per_bit_deskew) return vote_pass[lane][side][p%PINS_PER_LANE][k];
    for (int pin = 0; pin < PINS_PER_LANE; pin++) if (!vote_pass[lane][side][pin][k]) return 1'b0;
    return 1'b1;
  endfunction

  // The eye of a lane did not move during the scans, and no burst can vary
  function bit remeasure_exact(int r, int lane);
    if (phy.jitter != 0) return 1'b0;
    for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++) begin
      if (remeasure_eye[r][p] != phy.center_of(TIMING_RD, r, p)) return 1'b0;
      if (phy.hole_mode[r][p] == HOLE_INTERMITTENT) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Re-measure of one rank as the Scans, Edges and Commit rules give it,
  // then the nudge debt and hold of every code it wrote. A lane's points are
  // the voted reads the PHY model sampled, or without them the jitter-free
  // eye. Returns 0 when a pin of the mask certainly lost a side, so nothing
  // is written.
  function bit remeasure_commit(int r);
    int h = nudge_guard + 3;
    int held_lane = -1;
    int left[NUM_PINS];
    int right[NUM_PINS];
    bit lost[NUM_PINS];
    bit exact = 1'b1;
    bit any_lost = 1'b0;
    remeasure_tally(r, h);
    for (int p = 0; p < NUM_PINS; p++) begin
      int lane = p / PINS_PER_LANE;
      int q = build.per_bit_deskew ? p : lane * PINS_PER_LANE;
      int c = live_code[r][q] - walk_moved(r, q);
      int code[2][MAX_SCAN];
      bit pass[2][MAX_SCAN];
      int fail;
      bit counted;
      lost[p] = 1'b0;
      if (!remeasure_lanes[lane]) continue;
      if (!vote_known[lane] && (!win_exact[r][q] || !remeasure_exact(r, lane))) exact = 1'b0;

      // points of both scans, checked against the spans placed from the
      // followed window
      for (int side = 0; side < 2; side++) begin
        int start = (side == 0) ? c - win_left[r][q] - h : c + win_right[r][q] - h;
        start = clamp_int(start, 0, 1023 - 2 * h);
        for (int k = 0; k <= 2 * h; k++) begin
          code[side][k] = start + k;
          if (!vote_known[lane]) begin
            pass[side][k] = remeasure_pass(r, p, start + k);
            continue;
          end
          pass[side][k] = lane_vote(lane, side, p, k);
          code[side][k] = vote_code[lane][side][p%PINS_PER_LANE][k];
          if (win_exact[r][q] && code[side][k] != start + k) begin
            remeasure_why = $sformatf(
                "re-measure of rank %0d pin %0d scanned code %0d at point %0d of the %s scan, expected %0d (code %0d, written distances %0d and %0d)",
                r, p, code[side][k], k, side ? "right" : "left", start + k, c, win_left[r][q],
                win_right[r][q]);
            exact = 1'b0;
          end
        end
      end

      // left scan, points at or below the code
      fail = -1;
      for (int k = 0; k <= 2 * h && code[0][k] <= c; k++) begin
        if (!pass[0][k]) fail = code[0][k];
        lost[p] = !pass[0][k];
      end
      left[p] = (fail >= 0) ? fail + 1 : code[0][0];

      // right scan, points at or above the code
      fail = -1;
      counted = 1'b0;
      for (int k = 0; k <= 2 * h; k++) begin
        if (code[1][k] < c) continue;
        if (!counted && !pass[1][k]) lost[p] = 1'b1;
        counted = 1'b1;
        if (!pass[1][k] && fail < 0) fail = code[1][k];
      end
      right[p] = (fail >= 0) ? fail - 1 : code[1][2*h];
      if (lost[p]) any_lost = 1'b1;
    end
    if (any_lost && exact) return 1'b0;
    if (exact) remeasures_predicted++;

    // New windows, debts and holds, or none known when the outcome was not
    // exact. With in-band tracking the distances alone decide a hold. The
    // window is written around the code of the scans, and the steps of the
    // windows since then move it.
    for (int p = 0; p < NUM_PINS; p++) begin
      int lane = p / PINS_PER_LANE;
      int moved = walk_moved(r, p);
      int c = live_code[r][p] - moved;
      int k = 0;
      int owed = 0;
      int first;
      int last;
      int debt = 0;
      bit held;
      bit capped = 1'b0;
      bit agree = 1'b1;
      bit known = hold_known[r][p];
      int scan_left = clamp_int(c - left[p], 0, 127);
      int scan_right = clamp_int(right[p] - c, 0, 127);
      if (!remeasure_lanes[lane]) continue;
      for (int other = 0; other < lane; other++) if (remeasure_lanes[other]) k++;
      write_window(r, p, clamp_int(c - left[p], 0, 127), clamp_int(right[p] - c, 0, 127), exact);
      win_steps[r][p] = moved;
      written_form(r, p, left[p], right[p], c);
      walk_debts[r][p].delete();
      nudge_exact[r][p] = exact && osc_known[r][2*(p/OSC_CODES)+1] && !walk_unknown[r][p];
      hold_known[r][p]  = dqo_tracked ? nudge_exact[r][p] : exact;
      if (!hold_known[r][p]) begin
        if (dqo_tracked) nudge_debts_unknown++;
        hold_exact = 1'b0;
        continue;
      end
      if (dqo_tracked) begin
        owed = owed_oscillator_steps(r, p, capped);
        nudge_free[r][p] = nudge_out[r][p] != 0;
        if (capped) nudge_debts_capped++;
      end

      // every order of the window steps and the walk that the timing allows
      walk_orders(r, p, k, first, last);
      walk_sample(r, p, scan_left, scan_right, owed, capped, first, debt, held);
      walk_debts[r][p].push_back(debt);
      for (int count = first + 1; count <= last; count++) begin
        int other_debt;
        bit other_held;
        walk_sample(r, p, scan_left, scan_right, owed, capped, count, other_debt,
                    other_held);
        if (other_held != held) agree = 1'b0;
        if (!(other_debt inside {walk_debts[r][p]})) walk_debts[r][p].push_back(other_debt);
      end
      if (!agree || walk_debts[r][p].size() > 1) begin
        walk_codes_open++;
        nudge_exact[r][p] = 1'b0;
        if (!dqo_tracked || !agree) begin
          hold_known[r][p] = 1'b0;
          hold_exact = 1'b0;
        end
        if (dqo_tracked) nudge_debts_unknown++;
        continue;
      end

      // both distances inside the guard band, so no step has room
      if (held) begin
        nudge_codes_held++;
        if (!known) hold_exact = 1'b0;
        if (!nudge_held[r][p] && held_lane < 0) held_lane = lane;
        nudge_held[r][p] = 1'b1;
      end else begin
        nudge_held[r][p] = 1'b0;
      end
      nudge_debt[r][p] = debt;
      if (debt != 0) nudge_debts_set++;
    end

    // one retrain event for the codes this walk newly holds
    if (held_lane >= 0) begin
      remeasure_new_hold = 1'b1;
      if (hold_events < 255) hold_events++;
      hold_rank  = r;
      hold_lane  = held_lane;
      hold_began = remeasure_began;
      hold_cycle = now;
    end
    return 1'b1;
  endfunction

  // Oscillators start the steps they owe first, then every code with a debt
  // whose oscillator has none in flight asks for a nudge step
  function void nudge_ask();
    if (!osc_configured || !dqo_tracked) return;
    for (int r = 0; r < build.num_ranks; r++)
    for (int l = 1; l < NUM_LANES; l += 2) if (osc_known[r][l]) osc_next_step(r, l);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int l = 2 * (p / OSC_CODES) + 1;
        if (!osc_known[r][l] || !nudge_exact[r][p] || nudge_out[r][p] != 0) continue;
        if (nudge_debt[r][p] == 0 || osc_flight[r][l] != 0) continue;
        // Before its commit the code may still ask, and after it not, so
        // the reference does not know whether this step was asked for.
        if (remeasure_running && remeasure_visible && remeasure_ranks[r]
            && remeasure_lanes[p/PINS_PER_LANE]) begin
          walk_unknown[r][p] = 1'b1;
          continue;
        end
        nudge_out[r][p] = (nudge_debt[r][p] > 0) ? 1 : -1;
        nudge_free[r][p] = 1'b0;
        nudge_asked[r][p] = now;
        nudge_pending[r][p] = now + STEP_SLACK;
      end
    end
  endfunction

  // An applied nudge step moves the debt one toward 0, unless it was
  // detached by a re-measure
  function string nudge_step(int r, int p);
    nudge_steps_checked++;
    if (!nudge_free[r][p]) nudge_debt[r][p] -= nudge_out[r][p];
    nudge_out[r][p]  = 0;
    nudge_free[r][p] = 1'b0;
    return "";
  endfunction

  // Whether a window drops a step of a read code at the code range or the
  // guard band. A window the reference did not measure exactly decides only
  // far from the band. It decides nothing when the lane's read Vref is not
  // the one the window was written at. The live Vref follows the block, so a
  // lane that the block trained at another Vref than the reference still has
  // the reference's edges, while the block drops at the guard band of its own
  // last measured window (Specification, Live codes and updates).
  function step_drop_t step_drop(int r, int p, int direction);
    int code = live_code[r][p] + direction;
    int room = (direction > 0) ? win_right[r][p] - win_steps[r][p] : win_left[r][p] + win_steps[r][p];
    if (code < 0 || code > 1023) return DROP_YES;
    if (win_exact[r][p]) return (room <= nudge_guard) ? DROP_YES : DROP_NO;
    if (phy.vif.rd_vref[r][p/PINS_PER_LANE] != win_vref[r][p]) return DROP_UNKNOWN;
    return (room > nudge_guard + phy.jitter + 2) ? DROP_NO : DROP_UNKNOWN;
  endfunction

  // After an update window whose steps were followed. An outstanding step
  // that the window left alone was not yet pending, or was dropped. A
  // dropped step ends the debt, detached or not. Returns an error message.
  function string window_end(longint grant);
    string why = "";
    if (!osc_configured || !dqo_tracked) return "";
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int l = 1; l < NUM_LANES; l += 2) begin
        string missed;
        if (!osc_known[r][l]) continue;
        missed = osc_window(r, l, grant);
        if (missed != "") why = missed;
      end
    end
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int direction = nudge_out[r][p];
        step_drop_t drop;
        if (direction == 0 || !nudge_exact[r][p] || grant < nudge_asked[r][p]) continue;
        drop = step_drop(r, p, direction);
        if (drop == DROP_NO && grant + 1 == commit_window) continue;
        if (drop == DROP_NO && grant >= nudge_pending[r][p]) begin
          why = $sformatf(
              "read code rank %0d pin %0d kept its nudge step %0d through the window of cycle %0d (debt %0d)",
              r, p, direction, grant, nudge_debt[r][p]);
          osc_lose(r, 2 * (p / OSC_CODES) + 1);
          continue;
        end
        if (drop == DROP_NO) continue;
        if (grant < nudge_pending[r][p]) begin
          nudge_windows_unknown++;
          osc_lose(r, 2 * (p / OSC_CODES) + 1);
          continue;
        end
        if (drop == DROP_UNKNOWN) drops_unchecked++;
        nudge_steps_dropped++;
        if (nudge_free[r][p]) nudge_detached_dropped++;
        nudge_out[r][p]   = 0;
        nudge_free[r][p]  = 1'b0;
        nudge_debt[r][p]  = 0;
      end
    end
    nudge_ask();
    return why;
  endfunction

  // CA, WCK, GATE AND READ-LATENCY STEPS
  static function bit level_profile_legal(int kind, profile_cfg_t profile);
    int last_code = profile.delay_start + (profile.delay_count - 1) * profile.delay_step;
    if (profile.delay_step < 1 || profile.delay_step > 63) return 1'b0;
    if (profile.delay_count < 1 || profile.delay_count > 32) return 1'b0;
    if (last_code > 1023) return 1'b0;
    if (kind == STEP_RD_LAT && last_code > 63) return 1'b0;
    return 1'b1;
  endfunction

  // Jitter-free level of a lane at a trial code
  function bit lane_level(int kind, int r, int lane, int code);
    case (kind)
      STEP_WCK_LVL: return phy.wck_nominal_level(r, lane, code);
      STEP_GATE: return phy.preamble_nominal(r, lane, code);
      default: begin
        if (!phy.latency_aligned(r, lane, code)) return 1'b0;
        // latency points read a static pattern, which the read codes cannot spoil
        if (phy.gate_check && !phy.preamble_nominal(r, lane, live_gate[r][lane])) return 1'b0;
        return 1'b1;
      end
    endcase
  endfunction

  // Hidden edge that a step should find, for the report
  function int true_edge(int kind, int r, int lane, profile_cfg_t profile);
    case (kind)
      STEP_WCK_LVL: begin
        for (int code = profile.delay_start + 1; code < 1024; code++)
        if (!phy.wck_nominal_level(r, lane, code - 1) && phy.wck_nominal_level(r, lane, code))
          return code;
        return -1;
      end
      STEP_GATE: return phy.preamble_edge[r][lane] + profile.gate_offset;
      default:   return phy.read_latency[r][lane];
    endcase
  endfunction

  // WCK leveling, gate training and read-latency calibration
  function level_result_t level_step(int kind, int rank_mask, int lane_mask, profile_cfg_t profile);
    level_result_t result;
    int step = profile.delay_step;
    int last = profile.delay_count - 1;
    bit level[NUM_LANES][MAX_COARSE_POINTS];
    int edge_index[NUM_LANES];
    int lane_edge[NUM_LANES];
    bit found_fine[NUM_LANES];

    result = new_level_result(kind);
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!rank_mask[r]) continue;
      result.ran_rank[r] = 1'b1;
      if (!level_profile_legal(kind, profile)) begin
        result.cause = CAUSE_PROFILE;
        result.failed_rank = r;
        reload();
        return result;
      end

      // coarse pass
      for (int j = 0; j <= last; j++) begin
        for (int lane = 0; lane < NUM_LANES; lane++)
        level[lane][j] = lane_mask[lane] &&
            lane_level(kind, r, lane, profile.delay_start + j * step);
      end
      result.points[r] = last + 1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        edge_index[lane] = -1;
        if (!lane_mask[lane]) continue;
        for (int j = (kind == STEP_WCK_LVL) ? 1 : 0; j <= last; j++) begin
          if (level[lane][j] && (kind != STEP_WCK_LVL || !level[lane][j-1])) begin
            edge_index[lane] = j;
            break;
          end
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_mask[lane] && edge_index[lane] < 0) begin
          result.cause = CAUSE_NO_WINDOW;
          result.error_pin = lane * PINS_PER_LANE;
          result.failed_rank = r;
          reload();
          return result;
        end
      end

      // fine pass below each lane's coarse edge
      foreach (lane_edge[lane]) begin
        lane_edge[lane] = (edge_index[lane] < 0) ? 0 : profile.delay_start + edge_index[lane] * step;
        found_fine[lane] = 1'b0;
      end
      if (step > 1) begin
        result.points[r] += step - 1;
        for (int k = 1; k < step; k++) begin
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            int coarse = profile.delay_start + edge_index[lane] * step;
            if (!lane_mask[lane] || edge_index[lane] == 0 || found_fine[lane]) continue;
            if (lane_level(kind, r, lane, coarse - step + k)) begin
              lane_edge[lane]  = coarse - step + k;
              found_fine[lane] = 1'b1;
            end
          end
        end
      end

      // commit
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!lane_mask[lane]) continue;
        result.code[r][lane] = lane_edge[lane] + ((kind == STEP_GATE) ? profile.gate_offset : 0);
        result.true_code[r][lane] = true_edge(kind, r, lane, profile);
        if (result.code[r][lane] > 1023) begin
          result.cause = CAUSE_NO_WINDOW;
          result.error_pin = lane * PINS_PER_LANE;
          result.failed_rank = r;
          reload();
          return result;
        end
      end
      result.committed[r] = 1'b1;
      changed = 1'b1;
      stored = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!lane_mask[lane]) continue;
        case (kind)
          STEP_WCK_LVL: live_wck[r][lane] = result.code[r][lane];
          STEP_GATE: live_gate[r][lane] = result.code[r][lane];
          default: live_lat[r][lane] = result.code[r][lane];
        endcase
      end
    end
    result.passed = 1'b1;
    return result;
  endfunction

  function level_result_t new_level_result(int kind);
    level_result_t result;
    result.kind = kind;
    result.passed = 1'b0;
    result.cause = CAUSE_NONE;
    result.error_pin = 0;
    result.failed_rank = -1;
    foreach (result.ran_rank[r]) begin
      result.ran_rank[r] = 1'b0;
      result.committed[r] = 1'b0;
      result.points[r] = 0;
    end
    foreach (result.code[r, l]) begin
      result.code[r][l] = 0;
      result.true_code[r][l] = 0;
    end
    foreach (result.left_margin[r, c]) begin
      result.left_margin[r][c]  = 0;
      result.right_margin[r][c] = 0;
    end
    return result;
  endfunction

  // CA training. Codes, margins and hidden centers are per channel.
  function level_result_t ca_train(int rank_mask, int lane_mask, profile_cfg_t profile);
    level_result_t result;
    int step = profile.delay_step;
    int last = profile.delay_count - 1;
    bit addressed[NUM_CHANNELS];
    bit pass[NUM_CHANNELS][MAX_COARSE_POINTS];
    int run_left[NUM_CHANNELS];
    int run_right[NUM_CHANNELS];
    int left_fail[NUM_CHANNELS];
    int right_fail[NUM_CHANNELS];
    int left[NUM_CHANNELS];
    int right[NUM_CHANNELS];

    result = new_level_result(STEP_CA_TRAIN);
    foreach (addressed[c]) addressed[c] = lane_mask[2*c] || lane_mask[2*c+1];
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!rank_mask[r]) continue;
      result.ran_rank[r] = 1'b1;
      if (!level_profile_legal(STEP_CA_TRAIN, profile)) begin
        result.cause = CAUSE_PROFILE;
        result.failed_rank = r;
        reload();
        return result;
      end

      // coarse pass and each channel's longest run
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int start = -1;
        run_left[c]  = -1;
        run_right[c] = -2;
        for (int j = 0; j <= last; j++)
        pass[c][j] = addressed[c] && phy.ca_nominal_pass(r, c, profile.delay_start + j * step);
        for (int j = 0; j <= last + 1; j++) begin
          bit here = (j <= last) && pass[c][j];
          if (here && start < 0) start = j;
          if (!here && start >= 0) begin
            if (j - start > run_right[c] - run_left[c] + 1) begin
              run_left[c]  = start;
              run_right[c] = j - 1;
            end
            start = -1;
          end
        end
      end
      result.points[r] = last + 1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (addressed[c] && run_left[c] < 0) begin
          result.cause = CAUSE_NO_WINDOW;
          result.error_pin = 18 * c;
          result.failed_rank = r;
          reload();
          return result;
        end
      end

      // fine scans
      foreach (left_fail[c]) begin
        left_fail[c]  = 0;
        right_fail[c] = step;
      end
      if (step > 1) begin
        result.points[r] += 2 * (step - 1);
        for (int k = 1; k < step; k++) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            int code = profile.delay_start + run_left[c] * step - step + k;
            if (!addressed[c] || run_left[c] == 0) continue;
            if (!phy.ca_nominal_pass(r, c, code)) left_fail[c] = k;
          end
        end
        for (int k = 1; k < step; k++) begin
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            int code = profile.delay_start + run_right[c] * step + k;
            if (!addressed[c] || run_right[c] == last) continue;
            if (!phy.ca_nominal_pass(r, c, code) && right_fail[c] == step) right_fail[c] = k;
          end
        end
      end

      // edges, codes and the margin check
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!addressed[c]) continue;
        left[c] = (run_left[c] == 0) ? profile.delay_start :
            profile.delay_start + run_left[c] * step - step + 1 + left_fail[c];
        right[c] = (run_right[c] == last) ? profile.delay_start + last * step :
            profile.delay_start + run_right[c] * step + right_fail[c] - 1;
        result.code[r][c] = floor_half(left[c] + right[c]);
        result.true_code[r][c] = phy.ca_center[r][c];
        result.left_margin[r][c] = result.code[r][c] - left[c];
        result.right_margin[r][c] = right[c] - result.code[r][c];
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!addressed[c]) continue;
        if (result.left_margin[r][c] < profile.min_margin
            || result.right_margin[r][c] < profile.min_margin) begin
          result.cause = CAUSE_NO_WINDOW;
          result.error_pin = 18 * c;
          result.failed_rank = r;
          reload();
          return result;
        end
      end
      result.committed[r] = 1'b1;
      changed = 1'b1;
      stored = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) if (addressed[c]) live_ca[r][c] = result.code[r][c];
    end
    result.passed = 1'b1;
    return result;
  endfunction

  // Frame of burst k of a CA-training point
  static function ca_frame_t address_frame(int burst);
    ca_frame_t frame = '0;
    for (int group = 0; group < 4; group++) begin
      for (int n = 0; n < 7; n++) begin
        bit value = (n == (burst + group) % 7);
        frame[7*group+n] = (group % 2 == 1) ? !value : value;
      end
    end
    return frame;
  endfunction

  // FRAMES
  // Operand of a channel and rank for a deposit
  // A plan made after several predictions gives the exits before a write eye
  // the DRAM write Vref committed before it
  int op_wvref[MAX_RANKS][NUM_LANES];
  bit op_override;

  function int operand(int source, int channel, int r);
    case (source)
      OP_WVREF_LO: return op_override ? op_wvref[r][2*channel] : live_wvref[r][2*channel];
      OP_WVREF_HI: return op_override ? op_wvref[r][2*channel+1] : live_wvref[r][2*channel+1];
      default: return 0;
    endcase
  endfunction

  static function ca_frame_t deposit(ca_frame_t frame, ca_frame_t mask, int value);
    int bit_index = 0;
    for (int position = 0; position < CA_FRAME_W; position++) begin
      if (mask[position]) begin
        frame[position] = (bit_index < 32) ? value[bit_index] : 1'b0;
        bit_index++;
      end
    end
    return frame;
  endfunction
endclass
