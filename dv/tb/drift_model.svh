// DRIFT, EDGE JITTER AND INTERVAL OSCILLATORS
// Delays are kept in 1/256 fine steps, so a slow ramp moves smoothly and
// the PHY model sees the nearest whole step.
localparam int DRIFT_FRAC = 256;
localparam int DRIFT_UPDATE_CYCLES = 32;

typedef struct {
  longint start;
  longint stop;
  bit     running;
} osc_run_t;

class drift_model;
  build_t build;
  phy_model phy;
  dram_rank dram[MAX_RANKS];
  longint cycle;

  // KNOBS
  // Temperature ramp in cycles per fine step at a coefficient of 1.0, 0 is off
  int ramp_period;
  int ramp_sign;
  // Voltage term: a triangle of the given amplitude (fine steps) and period
  int volt_amplitude;
  int volt_period;
  // Per-pin coefficients in 1/256, read and write path
  int rd_coef[MAX_RANKS][NUM_PINS];
  int wr_coef[MAX_RANKS][NUM_PINS];
  // Fixed offsets added at once, 1/256 fine steps (a step change of the delay)
  int rd_offset[MAX_RANKS][NUM_PINS];
  int wr_offset[MAX_RANKS][NUM_PINS];
  int jitter;  // edge jitter of the edge-sampler bits, fine steps
  // early set when the sampling code lies below the true center
  bit early_below_center = 1'b1;

  // Oscillators: counts per fine step of mean drift, and the sign of the count
  // change for a positive drift (a longer DQS-to-DQ delay)
  int osc_counts_per_step = 8;
  int osc_sign = -1;
  int osc_noise;  // counts, uniform either way
  int osc_run_unit = 16;  // cycles per unit of the run-time mode register
  int osc_base[MAX_RANKS][NUM_CHANNELS][2];  // index 0 DQI, 1 DQO
  osc_run_t osc[MAX_RANKS][NUM_CHANNELS];
  bit osc_debug;
  int unsigned osc_starts;
  int unsigned osc_results;

  // STATE
  longint ramp_origin;
  int temperature;  // 1/256 fine steps at coefficient 1.0
  int voltage;
  int rd_drift[MAX_RANKS][NUM_PINS];  // 1/256 fine steps
  int wr_drift[MAX_RANKS][NUM_PINS];
  bit changed;  // drift moved since the last look

  function new(build_t build, phy_model phy, dram_rank dram[MAX_RANKS]);
    this.build = build;
    this.phy   = phy;
    this.dram  = dram;
    foreach (rd_coef[r, p]) begin
      rd_coef[r][p]   = DRIFT_FRAC;
      wr_coef[r][p]   = DRIFT_FRAC;
      rd_offset[r][p] = 0;
      wr_offset[r][p] = 0;
    end
    foreach (osc_base[r, c, k]) osc_base[r][c][k] = rand_range(2000, 6000);
    ramp_period = 0;
    ramp_sign = 1;
    volt_amplitude = 0;
    volt_period = 0;
    jitter = 0;
    osc_noise = 0;
    osc_debug = $test$plusargs("OSC_DEBUG");
    stop_all();
  endfunction

  // Starts the ramp from zero drift at this cycle
  function void start_ramp(int period, int sign);
    ramp_origin = cycle;
    ramp_period = period;
    ramp_sign   = sign;
    recompute();
  endfunction

  // Holds the present delays and stops the ramp and the voltage term
  function void freeze();
    rd_offset = rd_drift;
    wr_offset = wr_drift;
    ramp_period = 0;
    volt_amplitude = 0;
    recompute();
  endfunction

  function void stop_all();
    foreach (osc[r, c]) osc[r][c].running = 1'b0;
  endfunction

  // DRIFT
  function void step(longint now);
    cycle = now;
    if (cycle % DRIFT_UPDATE_CYCLES == 0) recompute();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (osc[r][c].running && cycle >= osc[r][c].stop) finish_osc(r, c);
      end
    end
  endfunction

  function void recompute();
    int new_temperature = 0;
    int new_voltage = 0;
    if (ramp_period > 0)
      new_temperature = ramp_sign * int'((cycle - ramp_origin) * DRIFT_FRAC / ramp_period);
    if (volt_period > 0 && volt_amplitude != 0) begin
      longint phase = cycle % volt_period;
      longint half = volt_period / 2;
      longint rise = (phase < half) ? phase : volt_period - phase;
      new_voltage = int'((2 * rise - half) * volt_amplitude * DRIFT_FRAC / half);
    end
    temperature = new_temperature;
    voltage = new_voltage;
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int rd = (rd_coef[r][p] * (temperature + voltage)) / DRIFT_FRAC + rd_offset[r][p];
        int wr = (wr_coef[r][p] * (temperature + voltage)) / DRIFT_FRAC + wr_offset[r][p];
        if (rd != rd_drift[r][p] || wr != wr_drift[r][p]) changed = 1'b1;
        rd_drift[r][p] = rd;
        wr_drift[r][p] = wr;
        phy.drift[r][p] = round_frac(rd);
        phy.wr_drift[r][p] = round_frac(wr);
      end
    end
  endfunction

  static function int round_frac(int value);
    return (value >= 0) ? (value + DRIFT_FRAC / 2) / DRIFT_FRAC :
        -((-value + DRIFT_FRAC / 2) / DRIFT_FRAC);
  endfunction

  // True read center of a pin, 1/256 fine steps
  function int true_center(int r, int p);
    return phy.center[r][p] * DRIFT_FRAC + rd_drift[r][p];
  endfunction

  function int true_wr_center(int r, int p);
    return phy.wr_center[r][p] * DRIFT_FRAC + wr_drift[r][p];
  endfunction

  // EDGE BITS
  // One sample of a pin's edge samplers at the code the PHY applies
  function void edge_bits(int r, int p, int code, output logic early, output logic late);
    int noise = 0;
    int offset;
    if (jitter > 0) noise = int'($urandom_range(0, 2 * jitter * DRIFT_FRAC)) - jitter * DRIFT_FRAC;
    offset = code * DRIFT_FRAC - true_center(r, p) + noise;
    early  = early_below_center ? (offset < 0) : (offset > 0);
    late   = early_below_center ? (offset > 0) : (offset < 0);
  endfunction

  // OSCILLATORS
  // A start command on one channel of one rank runs both oscillators for
  // the time in the run-time mode register.
  function void start_osc(int r, int c);
    int run_units = dram[r].mode_reg[c][LP5X_MR_OSC_RUN];
    if (run_units == 0) run_units = 16;
    osc[r][c].start = cycle;
    osc[r][c].stop = cycle + run_units * osc_run_unit;
    osc[r][c].running = 1'b1;
    osc_starts++;
  endfunction

  function int mean_drift(int r, int c, bit write);
    longint sum = 0;
    for (int p = 2 * c * PINS_PER_LANE; p < (2 * c + 2) * PINS_PER_LANE; p++)
    sum += write ? wr_drift[r][p] : rd_drift[r][p];
    return int'(sum / (2 * PINS_PER_LANE));
  endfunction

  // Count of one oscillator for the present drift, before noise
  function int expected_count(int r, int c, int kind);
    int drift = mean_drift(r, c, kind == 0);
    longint delta = longint'(drift) * osc_counts_per_step * osc_sign;
    return osc_base[r][c][kind] + int'((delta >= 0) ? (delta + DRIFT_FRAC / 2) / DRIFT_FRAC :
                                       -((-delta + DRIFT_FRAC / 2) / DRIFT_FRAC));
  endfunction

  function void finish_osc(int r, int c);
    for (int kind = 0; kind < 2; kind++) begin
      int count = expected_count(r, c, kind);
      if (osc_noise > 0) count += rand_range(-osc_noise, osc_noise);
      count = clamp_int(count, 0, 65535);
      if (osc_debug)
        tb_log::info(
            $sformatf(
            "oscillator rank %0d channel %0d %s count %0d", r, c, kind ? "DQO" : "DQI", count));
      dram[r].mode_reg[c][kind?LP5X_MR_OSC_DQO_LO : LP5X_MR_OSC_DQI_LO] = count[7:0];
      dram[r].mode_reg[c][kind?LP5X_MR_OSC_DQO_HI : LP5X_MR_OSC_DQI_HI] = count[15:8];
    end
    osc[r][c].running = 1'b0;
    osc_results++;
  endfunction
endclass

// HIDDEN EYES PER SET POINT
// Each set point runs at its own frequency, so each has its own eyes. The
// controller model loads a set point's eyes when it is granted a switch.
class eye_bank;
  phy_model phy;
  ref_model ref_;  // follows the rows of each set point
  bit saved[NUM_FSP];
  bit trained[NUM_FSP][MAX_RANKS][NUM_LANES];
  int center[NUM_FSP][MAX_RANKS][NUM_PINS];
  int half_width[NUM_FSP][MAX_RANKS][NUM_PINS];
  int vref_best[NUM_FSP][MAX_RANKS][NUM_LANES];
  int vref_slope[NUM_FSP][MAX_RANKS][NUM_LANES];
  int wr_center[NUM_FSP][MAX_RANKS][NUM_PINS];
  int wr_half_width[NUM_FSP][MAX_RANKS][NUM_PINS];
  bit write_trained[NUM_FSP][MAX_RANKS][NUM_LANES];
  int unsigned loads;

  function new(phy_model phy, ref_model ref_);
    this.phy  = phy;
    this.ref_ = ref_;
    foreach (saved[f]) saved[f] = 1'b0;
  endfunction

  function void save(int fsp, bit lanes_trained[MAX_RANKS][NUM_LANES]);
    saved[fsp] = 1'b1;
    trained[fsp] = lanes_trained;
    center[fsp] = phy.center;
    half_width[fsp] = phy.half_width;
    vref_best[fsp] = phy.vref_best;
    vref_slope[fsp] = phy.vref_slope;
    wr_center[fsp] = phy.wr_center;
    wr_half_width[fsp] = phy.wr_half_width;
    write_trained[fsp] = phy.write_trained;
    ref_.save_fsp(fsp);
  endfunction

  // Returns the trained lanes of the set point, none when it has no eyes
  function void load(int fsp, ref bit lanes_trained[MAX_RANKS][NUM_LANES]);
    loads++;
    ref_.switch_fsp(fsp);
    if (!saved[fsp]) begin
      foreach (lanes_trained[r, l]) lanes_trained[r][l] = 1'b0;
      return;
    end
    lanes_trained = trained[fsp];
    phy.center = center[fsp];
    phy.half_width = half_width[fsp];
    phy.vref_best = vref_best[fsp];
    phy.vref_slope = vref_slope[fsp];
    phy.wr_center = wr_center[fsp];
    phy.wr_half_width = wr_half_width[fsp];
    phy.write_trained = write_trained[fsp];
  endfunction
endclass

typedef class ctrl_model;

// TRACKING MONITOR
// Frame plans for the sub-sequences the block starts on its own, the
// distance of every applied read code from its true center, and the
// clock-enable statistics.
class track_monitor;
  build_t build;
  virtual tb_dut_if vif;
  scoreboard sb;
  table_builder table_;
  ref_model ref_;
  drift_model drift;
  ctrl_model ctrl;

  // codes may move at once during a switch and a restore
  bit restoring;  // set by a test from a collapse reset to the end of its restore
  bit retrain_seen;
  bit free_last;

  // sub-sequences the block may start, by first entry
  int autonomous[$];
  bit full_sequence[int];  // a retrain runs exit sub-sequences
  int unsigned plans_started[int];
  longint plan_first_cycle[int];

  // applied read centers
  bit check_centers;
  bit pin_on[MAX_RANKS][NUM_PINS];
  int limit = 2 * DRIFT_FRAC;
  int max_error;  // 1/256 fine steps
  int max_error_rank;
  int max_error_pin;
  longint max_error_cycle;
  int unsigned center_checks;
  int unsigned center_errors;
  code_t [MAX_RANKS-1:0][NUM_PINS-1:0] last_rd_code;
  int cycles_since_held;
  // stretches of cycles in which a code is beyond the limit
  bit over[MAX_RANKS][NUM_PINS];
  longint over_since[MAX_RANKS][NUM_PINS];
  int over_worst[MAX_RANKS][NUM_PINS];
  int unsigned excursions;
  int unsigned excursions_shown = 40;
  int unsigned excursion_starts[int];  // by period of 250,000 cycles of the ramp

  // clock enables
  bit measure_enables;
  longint enable_cycles;
  longint enable_low[6];

  function new(virtual tb_dut_if vif, build_t build, scoreboard sb, table_builder table_,
               ref_model ref_, drift_model drift);
    this.vif = vif;
    this.build = build;
    this.sb = sb;
    this.table_ = table_;
    this.ref_ = ref_;
    this.drift = drift;
    cycles_since_held = 1000;
    foreach (pin_on[r, p]) pin_on[r][p] = 1'b0;
  endfunction

  // PER CYCLE
  virtual function void step(longint cycle);
    bit held = vif.trn_req && vif.trn_gnt;
    if (held || !vif.rst_n) cycles_since_held = 0;
    else if (cycles_since_held < 1000) cycles_since_held++;

    if (vif.trn_valid != '0 && !sb.plan_active) start_plan(cycle);

    // A switch aborts a sub-sequence after its current frame and runs no
    // exit sub-sequence, so the rest of its plan may go unsent. The
    // re-measure sub-sequence still sends every frame of its other entries
    // (Specification, Stopping the re-measure sub-sequence), and its plan
    // already lets the reads stop anywhere.
    if (sb.plan_active && sb.plan_subsequence && vif.ctrlupd_req
        && vif.ctrlupd_fsp != ctrl.live_fsp && sb.plan[0].entry != ref_.remeasure_flow) begin
      sb.relax_plan();
      sb.plan_subsequence = 1'b0;
      tb_log::info($sformatf(
                   "switch to set point %0d during entry %0d of a sub-sequence",
                   vif.ctrlupd_fsp,
                   (sb.plan_index < sb.plan.size()) ? sb.plan[sb.plan_index].entry : -1
                   ));
    end

    begin
      bit free = restoring || ctrl.switching
                 || (vif.ctrlupd_ack && vif.ctrlupd_req && vif.ctrlupd_fsp != ctrl.live_fsp);
      sb.codes_free = free || free_last;
      free_last = free;
    end

    if (drift.osc_debug && vif.intr[INTR_RETRAIN] && !retrain_seen) tb_log::info("RETRAIN raised");
    retrain_seen = vif.intr[INTR_RETRAIN];

    if (measure_enables) begin
      enable_cycles++;
      for (int b = 0; b < 6; b++) if (!vif.clk_en[b]) enable_low[b]++;
    end

    if (check_centers && cycles_since_held > 3) begin
      if (drift.changed || vif.rd_code != last_rd_code || center_checks == 0)
        check_all_centers(cycle);
    end
    drift.changed = 1'b0;
    last_rd_code  = vif.rd_code;
  endfunction

  // Without per-bit deskew a lane's true center is the middle of the
  // common window of its pins at the live Vref
  function int lane_center(int r, int lane);
    int left = -(1 << 30);
    int right = 1 << 30;
    int vref = vif.rd_vref[r][lane];
    for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++) begin
      int width = drift.phy.width_at(r, p, vref) * DRIFT_FRAC;
      left  = max_int(left, drift.true_center(r, p) - width);
      right = min_int(right, drift.true_center(r, p) + width);
    end
    return floor_half(left + right);
  endfunction

  function void check_all_centers(longint cycle);
    int center[NUM_LANES];
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!build.per_bit_deskew) foreach (center[lane]) center[lane] = lane_center(r, lane);
      for (int p = 0; p < NUM_PINS; p++) begin
        int error;
        int truth;
        if (!pin_on[r][p]) continue;
        truth = build.per_bit_deskew ? drift.true_center(r, p) : center[p/PINS_PER_LANE];
        error = abs_int(int'(vif.rd_code[r][p]) * DRIFT_FRAC - truth);
        center_checks++;
        if (error > max_error) begin
          max_error = error;
          max_error_rank = r;
          max_error_pin = p;
          max_error_cycle = cycle;
        end
        track_excursion(cycle, r, p, error);
        if (error > limit) begin
          center_errors++;
          if (center_errors <= 10)
            tb_log::error($sformatf(
                          "rank %0d pin %0d applied read code %0d is %0.2f fine steps from the true center %0.2f (Vref %0d, eye %0d to %0d)",
                          r,
                          p,
                          vif.rd_code[r][p],
                          real'(error) / DRIFT_FRAC,
                          real'(truth) / DRIFT_FRAC,
                          vif.rd_vref[r][p/PINS_PER_LANE],
                          drift.phy.left_edge(
                              r, p, vif.rd_vref[r][p/PINS_PER_LANE]
                          ),
                          drift.phy.right_edge(
                              r, p, vif.rd_vref[r][p/PINS_PER_LANE]
                          )
                          ));
          else tb_log::errors++;
        end
      end
    end
  endfunction

  // Without per-bit deskew the pins of a lane share the code, and pin 0
  // stands for the lane
  function void track_excursion(longint cycle, int r, int p, int error);
    if (!build.per_bit_deskew && p % PINS_PER_LANE != 0) return;
    if (error > limit) begin
      if (!over[r][p]) over_since[r][p] = cycle;
      if (!over[r][p]) excursion_starts[int'((cycle - drift.ramp_origin) / 250_000)]++;
      over_worst[r][p] = (over[r][p] && over_worst[r][p] > error) ? over_worst[r][p] : error;
      over[r][p] = 1'b1;
      return;
    end
    if (!over[r][p]) return;
    over[r][p] = 1'b0;
    excursions++;
    if (excursions <= excursions_shown)
      tb_log::info($sformatf(
                   "rank %0d pin %0d over %0.2f fine steps from cycle %0d to %0d of the ramp, worst %0.2f",
                   r,
                   p,
                   real'(limit) / DRIFT_FRAC,
                   over_since[r][p] - drift.ramp_origin,
                   cycle - drift.ramp_origin,
                   real'(over_worst[r][p]) / DRIFT_FRAC
                   ));
  endfunction

  function void reset_statistics();
    foreach (over[r, p]) over[r][p] = 1'b0;
    excursions = 0;
    excursion_starts.delete();
    max_error = 0;
    center_checks = 0;
    center_errors = 0;
    enable_cycles = 0;
    foreach (enable_low[b]) enable_low[b] = 0;
  endfunction

  function real enable_low_percent(int b);
    if (enable_cycles == 0) return 0.0;
    return 100.0 * real'(enable_low[b]) / real'(enable_cycles);
  endfunction

  // FRAME PLANS
  function void start_plan(longint cycle);
    foreach (autonomous[i]) begin
      frame_item_t items[$];
      plan_flow(autonomous[i], full_sequence.exists(autonomous[i]), items);
      if (items.size() != 0 && sb.frame_matches(items[0], vif.trn_valid)) begin
        plans_started[autonomous[i]]++;
        if (!plan_first_cycle.exists(autonomous[i])) plan_first_cycle[autonomous[i]] = cycle;
        if (autonomous[i] == ref_.remeasure_flow) ref_.remeasure_begin();
        if (plans_started[autonomous[i]] <= 3 || plans_started[autonomous[i]] % 100 == 0)
          tb_log::info($sformatf(
                       "block started the flow at entry %0d (%0d times)",
                       autonomous[i],
                       plans_started[autonomous[i]]
                       ));
        sb.expect_frames(items, !full_sequence.exists(autonomous[i]));
        return;
      end
    end
  endfunction

  function void plan_entry(int index, ref frame_item_t items[$], input int only_rank, bit reads);
    tbl_entry_t entry = table_.entries[index];
    bit [NUM_CHANNELS-1:0] channels = '0;
    for (int c = 0; c < NUM_CHANNELS; c++)
    channels[c] = entry.lane_mask[2*c] || entry.lane_mask[2*c+1];
    for (int r = 0; r < build.num_ranks; r++) begin
      frame_item_t item;
      if (!entry.rank_mask[r] || (only_rank >= 0 && r != only_rank)) continue;
      item.channels = channels;
      item.rank = r;
      item.cs = entry.cs_ck;
      item.entry = index;
      item.min_count = reads ? 0 : 1;
      item.max_count = reads ? -1 : 1;
      item.wait_after = reads ? -1 : entry.wait_cyc;
      item.strobe = STROBE_NONE;
      item.data_lat = 0;
      item.step_frame = 1'b0;
      item.ignore = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        item.frame[c] = entry.frame;
        if (!reads && entry.op_src != OP_NONE)
          item.frame[c] = ref_model::deposit(
              entry.frame, entry.aux, ref_.operand(entry.op_src, c, r)
          );
      end
      items.push_back(item);
    end
  endfunction

  // Frames of the entries from index to the next END. A full sequence runs
  // the exit sub-sequence of each read-eye entry after its reads.
  function void plan_flow(int index, bit full, ref frame_item_t items[$]);
    items.delete();
    for (int count = 0; count < TBL_DEPTH && index < TBL_DEPTH; count++, index++) begin
      tbl_entry_t entry = table_.entries[index];
      case (entry.kind)
        STEP_END: return;
        STEP_CMD, STEP_MRR: plan_entry(index, items, -1, 1'b0);
        STEP_RD_EYE: begin
          for (int r = 0; r < build.num_ranks; r++) plan_entry(index, items, r, 1'b1);
          if (full) begin
            for (int exit = entry.exit_idx; exit < TBL_DEPTH; exit++) begin
              if (table_.entries[exit].kind == STEP_END) break;
              if (table_.entries[exit].kind inside {STEP_CMD, STEP_MRR})
                plan_entry(exit, items, -1, 1'b0);
            end
          end
        end
        default: ;
      endcase
    end
  endfunction
endclass
