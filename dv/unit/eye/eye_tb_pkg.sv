// Stimulus, hidden-eye model, reference search and checks of the thn_eye testbench.
package eye_tb_pkg;
  import thn_pkg::*;

  localparam int CODE_TOP = 1023;
  localparam int VREF_TOP = 127;
  localparam int WIN_TOP = 127;
  // A step that never ends fails the run at this many cycles, well before
  // the runner's wall-clock limit, so a hang counts as a failure.
  localparam int STEP_LIMIT = 1_000_000;

  // RANDOM NUMBERS
  // A private xorshift generator keeps every run reproducible from its seed,
  // whatever the simulator does with its own random state.
  class eye_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[31:0];
    endfunction

    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  function automatic int clip(int value, int low, int high);
    if (value < low) return low;
    if (value > high) return high;
    return value;
  endfunction

  function automatic int abs_int(int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int floor_div(int value, int divisor);
    return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  // SEARCH PROFILE
  class eye_profile;
    int dly_start;
    int dly_step;
    int dly_count;
    int vref_start;
    int vref_step;
    int vref_count;
    int min_margin;
    int settle;
    int fine_passes;  // 2**fine_passes fine delay passes

    function new(int dly_start = 0, int dly_step = 4, int dly_count = 16, int vref_start = 40,
                 int vref_step = 0, int vref_count = 1, int min_margin = 0, int fine_passes = 2);
      this.dly_start   = dly_start;
      this.dly_step    = dly_step;
      this.dly_count   = dly_count;
      this.vref_start  = vref_start;
      this.vref_step   = vref_step;
      this.vref_count  = vref_count;
      this.min_margin  = min_margin;
      this.settle      = 8;
      this.fine_passes = fine_passes;
    endfunction

    function profile_t pack();
      profile_t value;
      value              = '0;
      value.dly_start    = code_t'(dly_start);
      value.dly_step     = 6'(dly_step);
      value.dly_count    = 6'(dly_count);
      value.vref_start   = vref_t'(vref_start);
      value.vref_step    = 4'(vref_step);
      value.vref_count   = 6'(vref_count);
      value.min_margin   = margin_t'(min_margin);
      value.settle       = 8'(settle);
      value.vref_set_idx = '0;
      value.fine_passes  = FINE_FIELD_W'(fine_passes);
      return value;
    endfunction

    function bit is_bad();
      if (dly_step == 0 || dly_count == 0 || dly_count > MAX_COARSE_POINTS) return 1;
      if (dly_start + (dly_count - 1) * dly_step > CODE_TOP) return 1;
      if (vref_count == 0) return 1;
      if (vref_start + (vref_count - 1) * vref_step > VREF_TOP) return 1;
      if (vref_step == 0 && vref_count > 1) return 1;
      if (fine_passes > 5) return 1;
      return 0;
    endfunction

    function int delay(int index);
      return dly_start + index * dly_step;
    endfunction

    function string show();
      return $sformatf(
          "dly %0d+%0d*%0d vref %0d+%0d*%0d min %0d passes %0d",
          dly_start,
          dly_step,
          dly_count,
          vref_start,
          vref_step,
          vref_count,
          min_margin,
          1 << fine_passes
      );
    endfunction
  endclass

  // HIDDEN EYE OF ONE PIN
  // The pass region at Vref v is [low, high] narrowed on both sides by the
  // same amount as v moves from the pin's best Vref, so its center never moves.
  class eye_pin_model;
    int low;
    int high;
    int best_vref;
    int reach;
    bit diamond;
    int jitter;
    int jitter_pct;
    int lone_code;
    bit lone_persistent;
    int gap_low;
    int gap_high;
    int hits[int];
    int forced_code;  // its measurements take the results queued in forced first
    bit forced[$];

    function new(int low = 0, int high = -1, int best_vref = 64, int reach = 200);
      this.low         = low;
      this.high        = high;
      this.best_vref   = best_vref;
      this.reach       = reach;
      this.diamond     = 0;
      this.jitter      = 0;
      this.jitter_pct  = 0;
      this.lone_code   = -1;
      this.gap_low     = -1;
      this.gap_high    = -1;
      this.forced_code = -1;
    endfunction

    function int edge_low(int vref);
      int distance;
      distance = abs_int(vref - best_vref);
      if (distance > reach || high < low) return 1;
      if (!diamond) return low;
      return low + ((high - low) / 2) * distance / (reach + 1);
    endfunction

    function int edge_high(int vref);
      int distance;
      distance = abs_int(vref - best_vref);
      if (distance > reach || high < low) return 0;
      if (!diamond) return high;
      return high - ((high - low) / 2) * distance / (reach + 1);
    endfunction

    function bit clean();
      return jitter == 0 && lone_code < 0 && gap_low < 0 && forced_code < 0;
    endfunction

    function bit pass(int code, int vref, eye_rng rng);
      int first;
      int last;
      int key;
      if (code == forced_code && forced.size() > 0) return forced.pop_front();
      first = edge_low(vref);
      last  = edge_high(vref);
      if (code < first || code > last) return 0;
      if (gap_low >= 0 && code >= gap_low && code <= gap_high) return 0;
      if (code == lone_code) begin
        if (lone_persistent) return 0;
        key = code * 256 + vref;
        if (!hits.exists(key)) hits[key] = 0;
        hits[key] = hits[key] + 1;
        if (hits[key] % 2 == 1) return 0;
      end
      if (jitter > 0 && (code - first < jitter || last - code < jitter) && rng.chance(
              jitter_pct
          )) begin
        return 0;
      end
      return 1;
    endfunction
  endclass

  class eye_model;
    eye_pin_model pins[NUM_PINS];

    function new();
      foreach (pins[pin]) pins[pin] = new();
    endfunction

    function void set_all(int low, int high, int best_vref = 64, int reach = 200);
      foreach (pins[pin]) pins[pin] = new(low, high, best_vref, reach);
    endfunction
  endclass

  // ONE MEASURED POINT
  class eye_point;
    int code[NUM_PINS];
    int vref[NUM_LANES];
    int rank;
    int lane_mask;
    bit en;
    int target;
    bit pass[NUM_PINS];
    bit set_before;  // a Vref-set run completed since the previous point
    int set_vref[NUM_LANES];
  endclass

  // OUTCOME OF A STEP
  class eye_outcome;
    bit ok;
    int cause;
    int pin;
    int code[NUM_PINS];
    int vref[NUM_LANES];
    int win_left[NUM_PINS];
    int win_right[NUM_PINS];
    bit two_region[NUM_PINS];
  endclass

  // REFERENCE SEARCH
  // Replays the search over whole arrays, taking the pass bits of each point
  // from the recorded sequence after checking that the point's settings are
  // the ones this search would have asked for.
  class eye_ref;
    eye_profile prof;
    int lane_mask;
    int rank;
    bit per_bit;
    bit write;
    eye_point points[$];
    int used;
    string errors[$];

    int count;
    int delay[MAX_COARSE_POINTS];
    bit taken[NUM_PINS];

    int best_score[NUM_LANES];
    int best_vref[NUM_LANES];
    int best_first[NUM_PINS];
    int best_last[NUM_PINS];
    int best_width[NUM_PINS];
    int best_runs[NUM_PINS];

    int lone_points;
    int skipped_lane_rows;
    int rows;
    int chosen_left[NUM_LANES];  // lane's pin whose edges measure each side
    int chosen_right[NUM_LANES];

    function new(eye_profile prof, int lane_mask, int rank, bit per_bit, eye_point points[$],
                 bit write = 0);
      this.prof      = prof;
      this.lane_mask = lane_mask;
      this.rank      = rank;
      this.per_bit   = per_bit;
      this.points    = points;
      this.write     = write;
      used           = 0;
    endfunction

    function bit lane_on(int lane);
      return lane_mask[lane];
    endfunction

    function bit pin_on(int pin);
      return lane_mask[pin/PINS_PER_LANE];
    endfunction

    function void error(string message);
      if (errors.size() < 12) errors.push_back(message);
    endfunction

    // A write-eye point that opens a row or the fine delay pass must follow
    // a Vref-set run at that row's Vref, and no other point may.
    function void take(string what, int code[NUM_PINS], int vref[NUM_LANES], bit opens = 0);
      eye_point point;
      int target;
      foreach (taken[pin]) taken[pin] = 0;
      if (used >= points.size()) begin
        error($sformatf("missing point %0d (%s)", used, what));
        used++;
        return;
      end
      point  = points[used];
      target = write ? int'(TGT_WR) : int'(TGT_RD);
      if (point.set_before != (write && opens)) begin
        error($sformatf(
              "point %0d (%s): Vref-set run before it %0d, expected %0d",
              used,
              what,
              point.set_before,
              write && opens
              ));
      end else if (point.set_before) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (point.set_vref[lane] != vref[lane]) begin
            error($sformatf(
                  "point %0d (%s): lane %0d write Vref set to %0d, expected %0d",
                  used,
                  what,
                  lane,
                  point.set_vref[lane],
                  vref[lane]
                  ));
            break;
          end
        end
      end
      if (!point.en || point.target != target || point.rank != rank ||
          point.lane_mask != lane_mask) begin
        error($sformatf(
              "point %0d (%s): override en %0d target %0d rank %0d mask %02x",
              used,
              what,
              point.en,
              point.target,
              point.rank,
              point.lane_mask
              ));
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_on(lane) && point.vref[lane] != vref[lane]) begin
          error($sformatf(
                "point %0d (%s): lane %0d Vref %0d, expected %0d",
                used,
                what,
                lane,
                point.vref[lane],
                vref[lane]
                ));
          break;
        end
      end
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (pin_on(pin) && point.code[pin] != code[pin]) begin
          error($sformatf(
                "point %0d (%s): pin %0d code %0d, expected %0d",
                used,
                what,
                pin,
                point.code[pin],
                code[pin]
                ));
          break;
        end
      end
      taken = point.pass;
      used++;
    endfunction

    // One Vref row: coarse points, lone re-measures, runs, scores
    function void row(string what, int vref[NUM_LANES], bit skip[NUM_LANES], bit first_row);
      bit pass[NUM_PINS][MAX_COARSE_POINTS];
      bit lone[NUM_PINS][MAX_COARSE_POINTS];
      bit any_lone[MAX_COARSE_POINTS];
      int code[NUM_PINS];
      int width[NUM_PINS];
      int run_first[NUM_PINS];
      int run_last[NUM_PINS];
      int runs[NUM_PINS];
      int score;

      rows++;
      for (int j = 0; j < count; j++) begin
        foreach (code[pin]) code[pin] = delay[j];
        take($sformatf("%s point %0d", what, j), code, vref, j == 0);
        foreach (code[pin]) pass[pin][j] = taken[pin];
      end

      foreach (any_lone[j]) any_lone[j] = 0;
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        for (int j = 0; j < MAX_COARSE_POINTS; j++) lone[pin][j] = 0;
        if (!pin_on(pin) || skip[pin/PINS_PER_LANE]) continue;
        for (int j = 1; j + 1 < count; j++) begin
          lone[pin][j] = pass[pin][j-1] && !pass[pin][j] && pass[pin][j+1];
          if (lone[pin][j]) any_lone[j] = 1;
        end
      end
      for (int j = 1; j + 1 < count; j++) begin
        if (!any_lone[j]) continue;
        lone_points++;
        foreach (code[pin]) code[pin] = delay[j];
        take($sformatf("%s re-measure %0d", what, j), code, vref);
        foreach (code[pin]) if (lone[pin][j]) pass[pin][j] = taken[pin];
      end

      for (int pin = 0; pin < NUM_PINS; pin++) begin
        int j;
        width[pin] = 0;
        runs[pin]  = 0;
        j          = 0;
        while (j < count) begin
          int start;
          if (!pass[pin][j]) begin
            j++;
            continue;
          end
          start = j;
          while (j < count && pass[pin][j]) j++;
          runs[pin]++;
          if (j - start > width[pin]) begin
            width[pin]     = j - start;
            run_first[pin] = start;
            run_last[pin]  = j - 1;
          end
        end
      end

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (skip[lane]) begin
          if (lane_on(lane)) skipped_lane_rows++;
          continue;
        end
        score = MAX_COARSE_POINTS + 1;
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
          if (width[pin] < score) score = width[pin];
        end
        if (first_row || score > best_score[lane]) begin
          best_score[lane] = score;
          best_vref[lane]  = vref[lane];
          for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
            best_width[pin] = width[pin];
            best_first[pin] = run_first[pin];
            best_last[pin]  = run_last[pin];
            best_runs[pin]  = runs[pin];
          end
        end
      end
    endfunction

    function eye_outcome predict();
      eye_outcome result;
      int vref[NUM_LANES];
      bit skip[NUM_LANES];
      int center_vref[NUM_LANES];
      int code[NUM_PINS];
      int low_index[NUM_PINS];
      int high_index[NUM_PINS];
      int left[NUM_PINS];
      int right[NUM_PINS];
      int left_sum[NUM_PINS];
      int right_sum[NUM_PINS];
      int window_left[NUM_PINS];  // sums the margins are taken from
      int window_right[NUM_PINS];
      int center[NUM_PINS];
      int fine_points;
      int passes;
      int half;
      int span;
      int left_start[NUM_PINS];
      int right_start[NUM_PINS];
      bit found[NUM_PINS];
      int pass_left[1 << FINE_PASSES_W][NUM_PINS];
      int pass_right[1 << FINE_PASSES_W][NUM_PINS];
      bit fail[NUM_PINS];
      int step;
      int last_vref;
      int fine_vref[NUM_LANES];

      result = new();
      result.ok = 0;
      result.cause = int'(CAUSE_NONE);
      result.pin = 0;

      if (prof.is_bad()) begin
        result.cause = int'(CAUSE_PROFILE);
        if (points.size() != 0)
          error($sformatf("%0d points measured on a bad profile", points.size()));
        return result;
      end

      count = prof.dly_count;
      step  = prof.dly_step;
      for (int j = 0; j < count; j++) delay[j] = prof.delay(j);

      // Coarse rows
      for (int i = 0; i < prof.vref_count; i++) begin
        foreach (vref[lane]) begin
          vref[lane] = prof.vref_start + i * prof.vref_step;
          skip[lane] = 0;
        end
        row($sformatf("coarse row %0d", i), vref, skip, i == 0);
      end

      // Fine Vref rows. Lanes outside the mask stay at the last coarse row.
      last_vref = prof.vref_start + (prof.vref_count - 1) * prof.vref_step;
      if (prof.vref_step > 1) begin
        center_vref = best_vref;
        for (int k = 1 - prof.vref_step; k < prof.vref_step; k++) begin
          if (k == 0) continue;
          foreach (vref[lane]) begin
            vref[lane] = center_vref[lane] + k;
            skip[lane] = vref[lane] < 0 || vref[lane] > VREF_TOP;
            if (skip[lane]) vref[lane] = best_vref[lane];
            if (!lane_on(lane)) vref[lane] = last_vref;
          end
          row($sformatf("fine row %0d", k), vref, skip, 0);
        end
      end

      foreach (fine_vref[lane]) fine_vref[lane] = lane_on(lane) ? best_vref[lane] : last_vref;

      // Lanes without a passing point
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (pin_on(pin) && best_width[pin] == 0) begin
          result.cause = int'(CAUSE_NO_WINDOW);
          result.pin   = pin;
          if (used != points.size())
            error($sformatf("%0d points measured, expected %0d", points.size(), used));
          return result;
        end
      end

      // Coarse run ends the fine scans start from. Without deskew a lane
      // scans at one code, below the highest run start and above the lowest
      // run end of its pins.
      foreach (low_index[pin]) begin
        low_index[pin]  = best_first[pin];
        high_index[pin] = best_last[pin];
      end
      if (!per_bit) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int highest_first;
          int lowest_last;
          highest_first = 0;
          lowest_last   = count - 1;
          for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
            if (best_first[pin] > highest_first) highest_first = best_first[pin];
            if (best_last[pin] < lowest_last) lowest_last = best_last[pin];
          end
          for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
            low_index[pin]  = highest_first;
            high_index[pin] = lowest_last;
          end
        end
      end

      // Fine delay passes. Each span holds step + 2w codes around a coarse
      // run end, moved whole into the code range, and every pin gets its own
      // edges of every pass.
      passes      = 1 << prof.fine_passes;
      half        = step / 2;
      span        = step + 2 * half;
      fine_points = (step > 1) ? span : 0;
      foreach (left_start[pin]) begin
        left_start[pin]  = clip(delay[low_index[pin]] - step - half + 1, 0, CODE_TOP + 1 - span);
        right_start[pin] = clip(delay[high_index[pin]] - half, 0, CODE_TOP + 1 - span);
      end
      for (int pass = 0; pass < passes; pass++) begin
        foreach (left[pin]) begin
          left[pin] = (low_index[pin] == 0) ? delay[0] : left_start[pin];
          right[pin] = (high_index[pin] == count - 1) ? delay[count-1] :
              right_start[pin] + span - 1;
          found[pin] = 0;
        end
        for (int k = 0; k < fine_points; k++) begin
          foreach (code[pin]) begin
            code[pin] = (low_index[pin] > 0) ? left_start[pin] + k : delay[low_index[pin]];
          end
          take($sformatf("pass %0d left scan %0d", pass, k), code, fine_vref, pass == 0 && k == 0);
          foreach (code[pin]) begin
            if (low_index[pin] > 0 && !taken[pin] && code[pin] <= delay[high_index[pin]])
              left[pin] = code[pin] + 1;
          end
        end
        for (int k = 0; k < fine_points; k++) begin
          foreach (code[pin]) begin
            code[pin] = (high_index[pin] < count - 1) ? right_start[pin] + k : delay[low_index[pin]];
          end
          take($sformatf("pass %0d right scan %0d", pass, k), code, fine_vref);
          foreach (code[pin]) begin
            if (high_index[pin] < count - 1 && !taken[pin] && !found[pin] &&
                code[pin] >= delay[low_index[pin]]) begin
              right[pin] = code[pin] - 1;
              found[pin] = 1;
            end
          end
        end
        foreach (left[pin]) begin
          pass_left[pass][pin]  = left[pin];
          pass_right[pass][pin] = right[pin];
        end
      end
      if (step <= 1) begin
        // No scan, so every pass has the run ends as its edges.
        for (int pass = 0; pass < passes; pass++) begin
          foreach (left[pin]) begin
            pass_left[pass][pin]  = delay[low_index[pin]];
            pass_right[pass][pin] = delay[high_index[pin]];
          end
        end
      end

      // Edge sums. Without deskew the first half of the passes choose the
      // lane's innermost pin of each side, and the second half measure the
      // lane edges as the chosen pins' edges, counted twice.
      foreach (left_sum[pin]) begin
        left_sum[pin]  = 0;
        right_sum[pin] = 0;
        for (int pass = 0; pass < passes; pass++) begin
          left_sum[pin] += pass_left[pass][pin];
          right_sum[pin] += pass_right[pass][pin];
        end
        window_left[pin]  = left_sum[pin];
        window_right[pin] = right_sum[pin];
      end
      if (!per_bit) begin
        int choose;
        choose = (passes == 1) ? 1 : passes / 2;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int base;
          int left_pin;
          int right_pin;
          int best_left;
          int best_right;
          int lane_left;
          int lane_right;
          base = lane * PINS_PER_LANE;
          left_pin = base;
          right_pin = base;
          for (int pin = base; pin < base + PINS_PER_LANE; pin++) begin
            int pin_left;
            int pin_right;
            pin_left  = 0;
            pin_right = 0;
            for (int pass = 0; pass < choose; pass++) begin
              pin_left += pass_left[pass][pin];
              pin_right += pass_right[pass][pin];
            end
            if (pin == base || pin_left > best_left) begin
              best_left = pin_left;
              left_pin  = pin;
            end
            if (pin == base || pin_right < best_right) begin
              best_right = pin_right;
              right_pin  = pin;
            end
          end
          lane_left  = 0;
          lane_right = 0;
          for (int pass = passes - choose; pass < passes; pass++) begin
            lane_left += pass_left[pass][left_pin];
            lane_right += pass_right[pass][right_pin];
          end
          if (passes > 1) begin
            lane_left  = 2 * lane_left;
            lane_right = 2 * lane_right;
          end
          chosen_left[lane]  = left_pin - base;
          chosen_right[lane] = right_pin - base;
          for (int pin = base; pin < base + PINS_PER_LANE; pin++) begin
            left_sum[pin] = lane_left;
            right_sum[pin] = lane_right;
            // Margins reach no further than the chosen pins' edges of the
            // choosing passes.
            window_left[pin] = lane_left;
            window_right[pin] = lane_right;
            if (passes > 1 && 2 * best_left > lane_left) window_left[pin] = 2 * best_left;
            if (passes > 1 && 2 * best_right < lane_right) window_right[pin] = 2 * best_right;
          end
        end
      end
      if (used != points.size())
        error($sformatf("%0d points measured, expected %0d", points.size(), used));

      // Centers and margins. The center is the mean of the two mean edges
      // rounded to the nearest code, a half going down. A margin is the
      // distance from the center to a mean edge rounded down, and a negative
      // one fails the window.
      foreach (fail[pin]) fail[pin] = 0;
      foreach (center[pin]) begin
        int margin_left;
        int margin_right;
        center[pin] = floor_div(left_sum[pin] + right_sum[pin] + passes - 1, 2 * passes);
        margin_left = floor_div(passes * center[pin] - window_left[pin], passes);
        margin_right = floor_div(window_right[pin] - passes * center[pin], passes);
        result.code[pin] = center[pin];
        result.win_left[pin] = clip(margin_left, 0, WIN_TOP);
        result.win_right[pin] = clip(margin_right, 0, WIN_TOP);
        result.two_region[pin] = best_runs[pin] >= 2;
        if (pin_on(
                pin
            ) && (margin_left < 0 || margin_right < 0 || margin_left < prof.min_margin ||
                  margin_right < prof.min_margin)) begin
          fail[pin] = 1;
        end
        if (!per_bit && pin_on(pin) && low_index[pin] > high_index[pin]) fail[pin] = 1;
      end
      foreach (result.vref[lane]) result.vref[lane] = best_vref[lane];

      for (int pin = NUM_PINS - 1; pin >= 0; pin--) begin
        if (fail[pin]) begin
          result.cause = int'(CAUSE_NO_WINDOW);
          result.pin   = pin;
        end
      end
      result.ok = result.cause == int'(CAUSE_NONE);
      return result;
    endfunction
  endclass

  // REFERENCE RE-MEASURE
  // A left and a right scan of 2 * half + 1 points around the stored edges
  // of each window, at the live Vref. The left scan counts only points at or
  // below the live code, the right scan only points at or above it, and a
  // side whose innermost counted point fails is lost. Without deskew a
  // window is a lane, at the live state of its pin 0, passing a point only
  // when all nine pins do.
  class eye_remeasure_ref;
    int lane_mask;
    int rank;
    bit per_bit;
    int half;
    int code[NUM_PINS];
    int left[NUM_PINS];
    int right[NUM_PINS];
    int vref[NUM_LANES];
    eye_point points[$];
    int used;
    string errors[$];

    function new(int lane_mask, int rank, bit per_bit, int guard, int code[NUM_PINS],
                 int left[NUM_PINS], int right[NUM_PINS], int vref[NUM_LANES], eye_point points[$]);
      this.lane_mask = lane_mask;
      this.rank      = rank;
      this.per_bit   = per_bit;
      this.half      = guard + 3;
      this.code      = code;
      this.left      = left;
      this.right     = right;
      this.vref      = vref;
      this.points    = points;
      used           = 0;
    endfunction

    function void error(string message);
      if (errors.size() < 12) errors.push_back(message);
    endfunction

    function bit pin_on(int pin);
      return lane_mask[pin/PINS_PER_LANE];
    endfunction

    // Pass of each pin's window at one point, after checking its settings
    function void take(string what, int want[NUM_PINS], output bit pass[NUM_PINS]);
      eye_point point;
      foreach (pass[pin]) pass[pin] = 0;
      if (used >= points.size()) begin
        error($sformatf("missing point %0d (%s)", used, what));
        used++;
        return;
      end
      point = points[used];
      if (!point.en || point.target != int'(TGT_RD) || point.rank != rank ||
          point.lane_mask != lane_mask || point.set_before) begin
        error($sformatf(
              "point %0d (%s): override en %0d target %0d rank %0d mask %02x",
              used,
              what,
              point.en,
              point.target,
              point.rank,
              point.lane_mask
              ));
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_mask[lane] && point.vref[lane] != vref[lane]) begin
          error($sformatf(
                "point %0d (%s): lane %0d Vref %0d, expected the live %0d",
                used,
                what,
                lane,
                point.vref[lane],
                vref[lane]
                ));
          break;
        end
      end
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (pin_on(pin) && point.code[pin] != want[pin]) begin
          error($sformatf(
                "point %0d (%s): pin %0d code %0d, expected %0d",
                used,
                what,
                pin,
                point.code[pin],
                want[pin]
                ));
          break;
        end
      end
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (per_bit) begin
          pass[pin] = point.pass[pin];
        end else begin
          int base;
          base      = (pin / PINS_PER_LANE) * PINS_PER_LANE;
          pass[pin] = 1;
          for (int other = base; other < base + PINS_PER_LANE; other++) begin
            if (!point.pass[other]) pass[pin] = 0;
          end
        end
      end
      used++;
    endfunction

    function eye_outcome predict();
      eye_outcome result;
      int live[NUM_PINS];
      int left_start[NUM_PINS];
      int right_start[NUM_PINS];
      int left_edge[NUM_PINS];
      int right_edge[NUM_PINS];
      bit left_fail[NUM_PINS];
      bit right_fail[NUM_PINS];
      bit right_seen[NUM_PINS];
      bit found[NUM_PINS];
      int want[NUM_PINS];
      bit pass[NUM_PINS];
      int top;

      result       = new();
      result.ok    = 0;
      result.cause = int'(CAUSE_NONE);
      result.pin   = 0;
      top          = CODE_TOP - 2 * half;
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        int source;
        source           = per_bit ? pin : (pin / PINS_PER_LANE) * PINS_PER_LANE;
        live[pin]        = code[source];
        left_start[pin]  = clip(code[source] - left[source] - half, 0, top);
        right_start[pin] = clip(code[source] + right[source] - half, 0, top);
        left_edge[pin]   = left_start[pin];
        right_edge[pin]  = right_start[pin] - 1;
        left_fail[pin]   = 0;
        right_fail[pin]  = 0;
        right_seen[pin]  = 0;
        found[pin]       = 0;
      end

      for (int k = 0; k <= 2 * half; k++) begin
        foreach (want[pin]) want[pin] = left_start[pin] + k;
        take($sformatf("left scan %0d", k), want, pass);
        foreach (pass[pin]) begin
          if (want[pin] <= live[pin]) begin
            if (!pass[pin]) left_edge[pin] = want[pin] + 1;
            left_fail[pin] = !pass[pin];
          end
        end
      end
      for (int k = 0; k <= 2 * half; k++) begin
        foreach (want[pin]) want[pin] = right_start[pin] + k;
        take($sformatf("right scan %0d", k), want, pass);
        foreach (pass[pin]) begin
          if (want[pin] >= live[pin]) begin
            if (!right_seen[pin] && !pass[pin]) right_fail[pin] = 1;
            right_seen[pin] = 1;
            if (!found[pin]) right_edge[pin] = pass[pin] ? want[pin] : want[pin] - 1;
            if (!pass[pin]) found[pin] = 1;
          end
        end
      end
      if (used != points.size())
        error($sformatf("%0d points measured, expected %0d", points.size(), used));

      for (int pin = NUM_PINS - 1; pin >= 0; pin--) begin
        result.code[pin]       = live[pin];
        result.win_left[pin]   = clip(live[pin] - left_edge[pin], 0, WIN_TOP);
        result.win_right[pin]  = clip(right_edge[pin] - live[pin], 0, WIN_TOP);
        result.two_region[pin] = 0;
        if (pin_on(pin) && (left_fail[pin] || right_fail[pin])) begin
          result.cause = int'(CAUSE_NO_WINDOW);
          result.pin   = pin;
        end
      end
      result.vref = vref;
      result.ok   = result.cause == int'(CAUSE_NONE);
      return result;
    endfunction
  endclass

  // DRIVER, RESPONDER AND CHECKS
  // Plays the sequencer and the compare unit: answers each point request
  // after a random delay with pass bits from the hidden eyes.
  class eye_env;
    virtual eye_if vif;
    bit per_bit;
    eye_rng rng;
    eye_model model;
    int errors;
    longint cycle;
    int last_tag;
    int delay_min;
    int delay_max;

    eye_point points[$];
    bit step_open;
    bit done_seen;
    bit in_flight;
    bit hold_results;
    bit aborted;
    eye_point pending;
    tag_t pending_tag;
    longint respond_at;
    override_t snapshot;
    eye_outcome dut;
    bit dut_commit;
    commit_t dut_commit_data;

    // Write eye: the DRAM write Vref each lane was last set to
    bit write_step;
    int dram_vref[NUM_LANES];
    bit vset_in_flight;
    longint vset_at;
    vref_t [NUM_LANES-1:0] vset_snapshot;
    bit set_pending;
    int set_vref[NUM_LANES];
    int vref_sets;

    // Codes the override showed since the last point request. Each must be
    // the code of the point requested last or of the next one, and after
    // the last point of a re-measure scan only the next one.
    override_t shown[$];
    override_t last_request;
    bit have_request;
    bit after_scan;
    bit live_due;
    int scan_points;  // points of one re-measure scan, 0 outside a re-measure
    int shown_checks;

    // Live read state seen by a re-measure, per rank
    int live_code[MAX_RANKS][NUM_PINS];
    int live_left[MAX_RANKS][NUM_PINS];
    int live_right[MAX_RANKS][NUM_PINS];
    int live_vref[MAX_RANKS][NUM_LANES];

    function new(virtual eye_if vif, bit per_bit, longint unsigned seed);
      this.vif     = vif;
      this.per_bit = per_bit;
      rng          = new(seed);
      model        = new();
      errors       = 0;
      shown_checks = 0;
      cycle        = 0;
      last_tag     = 0;
      delay_min    = 1;
      delay_max    = 12;
      vref_sets    = 0;
      foreach (dram_vref[lane]) dram_vref[lane] = 64;
      for (int rank = 0; rank < MAX_RANKS; rank++) begin
        foreach (live_code[rank][pin]) begin
          live_code[rank][pin]  = rng.range(0, CODE_TOP);
          live_left[rank][pin]  = rng.range(0, 255);
          live_right[rank][pin] = rng.range(0, 255);
        end
        foreach (live_vref[rank][lane]) live_vref[rank][lane] = rng.range(0, VREF_TOP);
      end
    endfunction

    function void drive_live();
      for (int rank = 0; rank < MAX_RANKS; rank++) begin
        foreach (live_code[rank][pin]) begin
          vif.live_rd_code[rank][pin]  = code_t'(live_code[rank][pin]);
          vif.live_rd_left[rank][pin]  = span_t'(live_left[rank][pin]);
          vif.live_rd_right[rank][pin] = span_t'(live_right[rank][pin]);
        end
        foreach (live_vref[rank][lane])
        vif.live_rd_vref[rank][lane] = vref_t'(live_vref[rank][lane]);
      end
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 40) $display("ERROR at cycle %0d: %s", cycle, message);
    endfunction

    function eye_point capture(override_t value);
      eye_point point;
      point           = new();
      point.en        = value.en;
      point.target    = int'(value.target);
      point.rank      = int'(value.rank);
      point.lane_mask = int'(value.lane_mask);
      foreach (point.code[pin]) point.code[pin] = int'(value.code[pin]);
      foreach (point.vref[lane]) point.vref[lane] = int'(value.vref[lane]);
      // A write point is seen at the DRAM write Vref set last, not at the
      // override's Vref.
      foreach (point.pass[pin]) begin
        point.pass[pin] = value.lane_mask[pin/PINS_PER_LANE] && model.pins[pin].pass(
            point.code[pin],
            write_step ? dram_vref[pin/PINS_PER_LANE] : point.vref[pin/PINS_PER_LANE],
            rng
        );
      end
      point.set_before = set_pending;
      point.set_vref   = set_vref;
      set_pending      = 0;
      return point;
    endfunction

    function point_res_t result(eye_point point, tag_t tag);
      point_res_t value;
      value     = '0;
      value.tag = tag;
      foreach (point.pass[pin]) value.pass[pin] = point.pass[pin];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        value.lane_pass[lane] = point.lane_mask[lane] &&
            (&value.pass[lane*PINS_PER_LANE+:PINS_PER_LANE]);
      end
      return value;
    endfunction

    // Without deskew the PHY takes the trial code of a lane from its pin 0,
    // so every pin of a measured lane must carry that code.
    function void check_lane_codes(override_t value);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!value.lane_mask[lane]) continue;
        for (int pin = 1; pin < PINS_PER_LANE; pin++) begin
          if (value.code[lane*PINS_PER_LANE+pin] != value.code[lane*PINS_PER_LANE]) begin
            fail($sformatf(
                 "lane %0d pin %0d trial code %0d, pin 0 has %0d",
                 lane,
                 pin,
                 value.code[lane*PINS_PER_LANE+pin],
                 value.code[lane*PINS_PER_LANE]
                 ));
            return;
          end
        end
      end
    endfunction

    function bit same_codes(override_t shown_value, override_t request);
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (request.lane_mask[pin/PINS_PER_LANE] && shown_value.code[pin] != request.code[pin]) begin
          return 0;
        end
      end
      return 1;
    endfunction

    // Checks the codes shown before a request, or before the step end when
    // request is null.
    function void check_shown(bit at_request, override_t request);
      foreach (shown[index]) begin
        bit as_next;
        bit as_last;
        shown_checks++;
        as_next = at_request && same_codes(shown[index], request);
        as_last = have_request && !after_scan && same_codes(shown[index], last_request);
        if (!as_next && !as_last) begin
          fail($sformatf(
               "override showed codes of no point of the step (pin 0 code %0d)%s",
               shown[index].code[0],
               after_scan ? " after the last point of a re-measure scan" : ""
               ));
          break;
        end
      end
      shown.delete();
    endfunction

    // Runs once per cycle at the falling edge: checks outputs, then drives inputs.
    task automatic tick();
      @(negedge vif.clk);
      cycle++;
      vif.point_valid   = 1'b0;
      vif.vref_set_done = 1'b0;
      if (!vif.rst_n) return;

      if (live_due && vif.trial_override.en) begin
        fail("override still enabled the cycle after the last point of a re-measure scan");
      end
      live_due = 0;
      if (step_open && vif.trial_override.en && (shown.size() == 0 || shown[$] != vif.trial_override)) begin
        shown.push_back(vif.trial_override);
      end

      if (!write_step && (vif.vref_set_req !== 1'b0 || vif.trial_wvref !== '0)) begin
        fail("write-eye outputs active outside a write-eye step");
      end
      if (!vif.busy && (vif.trial_override !== '0 || vif.commit_data !== '0 ||
                        vif.point_tag !== '0 || vif.step_cause !== '0 ||
                        vif.step_pin !== '0 || vif.trial_wvref !== '0)) begin
        fail("shared output not zero while the unit is idle");
      end

      // Vref-set runs, answered after a random delay
      if (vif.vref_set_req) begin
        if (!vset_in_flight) begin
          if (!step_open) fail("Vref-set request outside a step");
          if (in_flight) fail("Vref-set request while a point is in flight");
          vset_in_flight = 1;
          vset_snapshot  = vif.trial_wvref;
          vset_at        = cycle + longint'(rng.range(1, 30));
        end else if (vif.trial_wvref !== vset_snapshot) begin
          fail("trial write Vref changed during its Vref-set run");
        end
        if (vif.point_req) fail("point request during a Vref-set run");
        if (vset_in_flight && !hold_results && cycle >= vset_at) begin
          vif.vref_set_done = 1'b1;
          if (set_pending) fail("two Vref-set runs without a point between them");
          foreach (dram_vref[lane]) begin
            dram_vref[lane] = int'(vset_snapshot[lane]);
            set_vref[lane]  = int'(vset_snapshot[lane]);
          end
          set_pending    = 1;
          vset_in_flight = 0;
          vref_sets++;
        end
      end else if (vset_in_flight) begin
        if (!aborted) fail("Vref-set request dropped before its done");
        vset_in_flight = 0;
      end
      if (vif.commit && !(vif.step_done && vif.step_ok)) fail("commit without an ok step done");
      if (vif.step_done && vif.step_ok && !vif.commit) fail("ok step done without commit");
      if ((vif.point_req || vif.commit || vif.step_done || vif.trial_override.en) && !vif.busy) begin
        fail("output active while o_busy is low");
      end
      if (step_open && !vif.busy) fail("o_busy low during a step");

      if (vif.point_req) begin
        if (!step_open) fail("point request outside a step");
        if (in_flight) fail("point request while a point is in flight");
        if (vif.point_tag != tag_t'(last_tag + 1)) begin
          fail($sformatf("point tag %0d after %0d", vif.point_tag, last_tag));
        end
        last_tag = int'(vif.point_tag);
        if (!per_bit) check_lane_codes(vif.trial_override);
        check_shown(1, vif.trial_override);
        last_request = vif.trial_override;
        have_request = 1;
        after_scan   = 0;
        snapshot     = vif.trial_override;
        pending      = capture(vif.trial_override);
        pending_tag  = vif.point_tag;
        in_flight    = 1;
        respond_at   = cycle + longint'(rng.range(delay_min, delay_max));
      end else if (in_flight && !aborted && vif.trial_override !== snapshot) begin
        fail("override changed while its point is in flight");
      end

      if (in_flight && !hold_results && cycle >= respond_at) begin
        vif.point_valid = 1'b1;
        vif.point       = result(pending, pending_tag);
        if (!aborted) points.push_back(pending);
        in_flight = 0;
        if (!aborted && scan_points > 0 && points.size() % scan_points == 0) begin
          check_shown(0, '0);
          after_scan = 1;
          live_due   = 1;
        end
      end

      if (vif.step_done) begin
        if (!step_open) fail("step done outside a step");
        check_shown(0, '0);
        step_open       = 0;
        done_seen       = 1;
        dut             = new();
        dut.ok          = vif.step_ok;
        dut.cause       = int'(vif.step_cause);
        dut.pin         = int'(vif.step_pin);
        dut_commit      = vif.commit;
        dut_commit_data = vif.commit_data;
        foreach (dut.code[pin]) begin
          dut.code[pin]       = int'(vif.commit_data.code[pin]);
          dut.win_left[pin]   = int'(vif.commit_data.win_left[pin]);
          dut.win_right[pin]  = int'(vif.commit_data.win_right[pin]);
          dut.two_region[pin] = vif.commit_data.two_region[pin];
        end
        foreach (dut.vref[lane]) dut.vref[lane] = int'(vif.commit_data.vref[lane]);
      end
    endtask

    task automatic reset(int cycles);
      vif.rst_n         = 1'b0;
      vif.step_start    = 1'b0;
      vif.step_abort    = 1'b0;
      vif.point_valid   = 1'b0;
      vif.vref_set_done = 1'b0;
      repeat (cycles) tick();
      in_flight      = 0;
      step_open      = 0;
      last_tag       = 0;
      vset_in_flight = 0;
      set_pending    = 0;
      write_step     = 0;
      vif.rst_n      = 1'b1;
    endtask

    task automatic start(eye_profile prof, int slot, int rank, int lane_mask, int kind,
                         bit remeasure = 0, int guard = 4);
      cfg_t  cfg;
      step_t step;
      cfg               = vif.cfg;
      cfg.profile[slot] = prof.pack();
      cfg.guard         = 6'(guard);
      vif.cfg           = cfg;
      drive_live();
      step           = '0;
      step.remeasure = remeasure;
      step.entry     = tbl_idx_t'(rng.range(0, TBL_DEPTH - 1));
      step.profile   = 2'(slot);
      step.bursts    = 4'(rng.range(0, 15));
      step.pattern   = 4'(rng.range(0, 8));
      step.lane_mask = lane_mask_t'(lane_mask);
      step.rank      = rank_t'(rank);
      step.kind      = 4'(kind);
      vif.step       = step;
      vif.step_start = 1'b1;
      points.delete();
      shown.delete();
      have_request = 0;
      after_scan   = 0;
      live_due     = 0;
      scan_points  = (kind == int'(STEP_RD_EYE) && remeasure) ? 2 * (guard + 3) + 1 : 0;
      done_seen    = 0;
      aborted      = 0;
      hold_results = 0;
      step_open    = kind == int'(STEP_RD_EYE) || kind == int'(STEP_WR_EYE);
      write_step   = kind == int'(STEP_WR_EYE);
      set_pending  = 0;
      tick();
      vif.step_start = 1'b0;
    endtask

    task automatic wait_done(int limit);
      int waited;
      waited = 0;
      while (!done_seen && waited < limit) begin
        tick();
        waited++;
      end
      if (!done_seen) begin
        fail($sformatf("no step done within %0d cycles", limit));
        return;
      end
      tick();
      if (vif.busy) fail("o_busy still high the cycle after step done");
      if (vif.trial_override.en) fail("override still enabled after step done");
    endtask

    task automatic abort_now();
      shown.delete();
      vif.step_abort = 1'b1;
      step_open      = 0;
      aborted        = 1;
      tick();
      vif.step_abort = 1'b0;
      if (vif.trial_override.en) fail("override still enabled after abort");
      if (vif.busy) fail("o_busy high the cycle after abort");
      if (vif.point_req || vif.step_done || vif.commit) fail("pulse after abort");
    endtask
  endclass

  // TEST SEQUENCES
  class eye_test;
    eye_env env;
    bit per_bit;
    int steps;
    int commits;
    int failures;
    int lone_points;
    int two_region_commits;
    int skipped_lane_rows;
    int center_checks;
    int total_points;
    int write_steps;
    int remeasures;

    function new(virtual eye_if vif, bit per_bit);
      longint unsigned seed;
      if (!$value$plusargs("seed=%d", seed) && !$value$plusargs("verilator+seed+%d", seed))
        seed = 1;
      this.per_bit = per_bit;
      env          = new(vif, per_bit, seed + longint'(per_bit) * 1000);
    endfunction

    // Runs a step to its end and compares it with the reference search.
    task automatic check_step(string name, eye_profile prof, int lane_mask,
                              eye_outcome expected_out, bit write = 0);
      eye_ref     search;
      eye_outcome expected;
      int         rank;
      int         slot;

      rank = env.rng.range(0, MAX_RANKS - 1);
      slot = env.rng.range(0, NUM_PROFILES - 1);
      env.start(prof, slot, rank, lane_mask, write ? int'(STEP_WR_EYE) : int'(STEP_RD_EYE));
      env.wait_done(STEP_LIMIT);
      if (!env.done_seen) return;
      if (env.set_pending) env.fail({name, ": Vref-set run without a point after it"});

      steps++;
      if (write) write_steps++;
      total_points += env.points.size();
      search   = new(prof, lane_mask, rank, per_bit, env.points, write);
      expected = search.predict();
      foreach (search.errors[index]) env.fail({name, ": ", search.errors[index]});
      lone_points += search.lone_points;
      skipped_lane_rows += search.skipped_lane_rows;
      compare(name, lane_mask, rank, expected, write);
      if (expected_out != null) compare({name, " (stated)"}, lane_mask, rank, expected_out, write);
      if (env.dut.ok) begin
        commits++;
        for (int pin = 0; pin < NUM_PINS; pin++) begin
          if (lane_mask[pin/PINS_PER_LANE] && env.dut.two_region[pin]) begin
            two_region_commits++;
            break;
          end
        end
        check_centers(name, prof, lane_mask);
      end else begin
        failures++;
      end
      $display("%-26s %s mask %02x: %s cause %0d pin %0d, %0d points", name, prof.show(), lane_mask,
               env.dut.ok ? "commit" : "fail", env.dut.cause, env.dut.pin, env.points.size());
    endtask

    function void compare(string name, int lane_mask, int rank, eye_outcome expected, bit write = 0,
                          bit remeasure = 0);
      eye_outcome dut;
      dut = env.dut;
      if (dut.ok != expected.ok || dut.cause != expected.cause || dut.pin != expected.pin) begin
        env.fail($sformatf(
                 "%s: step ok %0d cause %0d pin %0d, expected ok %0d cause %0d pin %0d",
                 name,
                 dut.ok,
                 dut.cause,
                 dut.pin,
                 expected.ok,
                 expected.cause,
                 expected.pin
                 ));
        return;
      end
      if (!dut.ok) return;
      if (env.dut_commit_data.target != (write ? TGT_WR : TGT_RD) ||
          env.dut_commit_data.rank != rank_t'(rank) ||
          env.dut_commit_data.lane_mask != lane_mask_t'(lane_mask) ||
          env.dut_commit_data.win_only != remeasure) begin
        env.fail($sformatf("%s: commit target, rank, lane mask or window-only flag wrong", name));
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_mask[lane] && dut.vref[lane] != expected.vref[lane]) begin
          env.fail(
              $sformatf(
              "%s: lane %0d Vref %0d, expected %0d", name, lane, dut.vref[lane], expected.vref[lane]
              ));
        end
      end
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (!lane_mask[pin/PINS_PER_LANE]) continue;
        if (dut.code[pin] != expected.code[pin] || dut.win_left[pin] != expected.win_left[pin] ||
            dut.win_right[pin] != expected.win_right[pin] ||
            dut.two_region[pin] != expected.two_region[pin]) begin
          env.fail($sformatf(
                   "%s: pin %0d code %0d margins %0d/%0d two %0d, expected %0d %0d/%0d %0d",
                   name,
                   pin,
                   dut.code[pin],
                   dut.win_left[pin],
                   dut.win_right[pin],
                   dut.two_region[pin],
                   expected.code[pin],
                   expected.win_left[pin],
                   expected.win_right[pin],
                   expected.two_region[pin]
                   ));
          return;
        end
      end
    endfunction

    // Clean eyes lying inside the sweep must be centered within 2 codes of
    // their true center (per pin, or per lane common window without deskew).
    function void check_centers(string name, eye_profile prof, int lane_mask);
      int first;
      int last;
      first = prof.delay(0);
      last  = prof.delay(prof.dly_count - 1);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int vref;
        int common_low;
        int common_high;
        bit usable;
        if (!lane_mask[lane]) continue;
        vref        = env.dut.vref[lane];
        common_low  = 0;
        common_high = CODE_TOP;
        usable      = 1;
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
          eye_pin_model eye;
          int low;
          int high;
          eye  = env.model.pins[pin];
          low  = eye.edge_low(vref);
          high = eye.edge_high(vref);
          if (!eye.clean() || low <= first || high >= last || high < low) begin
            usable = 0;
            continue;
          end
          if (low > common_low) common_low = low;
          if (high < common_high) common_high = high;
          if (per_bit) begin
            center_checks++;
            if (abs_int(2 * env.dut.code[pin] - (low + high)) > 4) begin
              env.fail($sformatf(
                       "%s: pin %0d center %0d, true eye %0d..%0d",
                       name,
                       pin,
                       env.dut.code[pin],
                       low,
                       high
                       ));
            end
          end
        end
        if (!per_bit && usable && common_low <= common_high) begin
          center_checks++;
          if (abs_int(2 * env.dut.code[lane*PINS_PER_LANE] - (common_low + common_high)) > 4) begin
            env.fail($sformatf(
                     "%s: lane %0d center %0d, true common eye %0d..%0d",
                     name,
                     lane,
                     env.dut.code[lane*PINS_PER_LANE],
                     common_low,
                     common_high
                     ));
          end
        end
      end
    endfunction

    function eye_outcome stated(int code, int win_left, int win_right, bit two_region, int vref);
      eye_outcome value;
      value       = new();
      value.ok    = 1;
      value.cause = int'(CAUSE_NONE);
      value.pin   = 0;
      foreach (value.code[pin]) begin
        value.code[pin]       = code;
        value.win_left[pin]   = win_left;
        value.win_right[pin]  = win_right;
        value.two_region[pin] = two_region;
      end
      foreach (value.vref[lane]) value.vref[lane] = vref;
      return value;
    endfunction

    function eye_outcome stated_fail(int cause, int pin);
      eye_outcome value;
      value       = new();
      value.ok    = 0;
      value.cause = cause;
      value.pin   = pin;
      return value;
    endfunction

    // DIRECTED CASES

    // Eye 10..50, coarse step 4, an intermittent failure at 28: the lone
    // point passes when measured again, so the run is bridged.
    task automatic lone_point_bridged();
      eye_profile prof;
      int         earlier;
      prof = new(0, 4, 16, 40, 0, 1, 15);
      env.model.set_all(10, 50);
      foreach (env.model.pins[pin]) env.model.pins[pin].lone_code = 28;
      earlier = lone_points;
      check_step("lone_point_bridged", prof, 'hFF, stated(30, 20, 20, 0, 40));
      if (lone_points != earlier + 1) env.fail("lone_point_bridged: point 28 not measured again");
    endtask

    // The same failure, persistent: the run splits at 28, the wider part
    // 32..48 wins and its fine edges are 29 and 50.
    task automatic lone_point_split();
      eye_profile prof;
      prof = new(0, 4, 16, 40, 0, 1, 8);
      env.model.set_all(10, 50);
      foreach (env.model.pins[pin]) begin
        env.model.pins[pin].lone_code       = 28;
        env.model.pins[pin].lone_persistent = 1;
      end
      check_step("lone_point_split", prof, 'hFF, stated(39, 10, 11, 1, 40));
      prof.min_margin = 11;
      check_step("lone_point_split_margin", prof, 'hFF, stated_fail(int'(CAUSE_NO_WINDOW), 0));
    endtask

    task automatic two_regions();
      eye_profile prof;
      prof = new(64, 8, 32, 30, 4, 3, 10);
      env.model.set_all(100, 300, 38, 5);
      foreach (env.model.pins[pin]) begin
        env.model.pins[pin].gap_low  = 161 + pin % 5;
        env.model.pins[pin].gap_high = 199;
      end
      check_step("two_regions", prof, 'h5A, stated(250, 50, 50, 1, 34));
    endtask

    task automatic range_ends();
      eye_profile prof;
      prof = new(0, 8, 20, 60, 0, 1, 10);
      env.model.set_all(0, 80);
      check_step("window_at_code_zero", prof, 'hFF, stated(40, 40, 40, 0, 60));
      prof = new(16, 8, 20, 60, 0, 1, 10);
      env.model.set_all(5, 90);
      check_step("window_below_start", prof, 'hFF, stated(53, 37, 37, 0, 60));
      prof = new(1023 - 31 * 8, 8, 32, 60, 0, 1, 10);
      env.model.set_all(900, 1023);
      check_step("window_at_code_top", prof, 'hFF, stated(961, 61, 62, 0, 60));
      prof = new(600, 8, 30, 60, 0, 1, 10);
      env.model.set_all(700, 1023);
      check_step("window_above_end", prof, 'hFF, stated(766, 66, 66, 0, 60));
    endtask

    // Edges beyond the code range, with four fine passes. With delay start
    // 0 and step 4 a span holds 8 codes, and code 0 is measured once in the
    // coarse row and then nine times in each fine pass, eight times held
    // during the left scan and once at the start of the right span, which
    // is moved up to 0..7. A right scan that fails at code 0 gives the edge
    // -1. With the last coarse delay at 1023 the left span is moved down to
    // 1016..1023, code 1023 ends each left scan and is held through the
    // right scan, and a left scan that fails there gives the edge 1024.
    function void force_all(int code, bit results[$]);
      foreach (env.model.pins[pin]) begin
        env.model.pins[pin].forced_code = code;
        env.model.pins[pin].forced      = results;
      end
    endfunction

    // Every measurement of code passes up to the failing one, the count-th.
    function void force_fail(int code, int count);
      bit results[$];
      repeat (count - 1) results.push_back(1);
      results.push_back(0);
      force_all(code, results);
    endfunction

    task automatic code_ends();
      eye_profile prof;

      // Every right edge -1: SL = 0, SR = -4, code floor(-1 / 8) = -1, left
      // margin -1.
      prof = new(0, 4, 16, 40, 0, 1, 0);
      env.model.set_all(1, 2);
      force_all(0, '{1});
      check_step("eye_at_code_zero_lost", prof, 'hFF, stated_fail(int'(CAUSE_NO_WINDOW), 0));

      // Right edges 2, 2, 2, -1, the 37th measurement of code 0 starting
      // the right scan of the last pass. Per pin SR = 5, code floor(8 / 8) =
      // 1, margins 1 and floor(1 / 4) = 0. Without deskew every pin's right
      // sum of the choosing passes is 4, so pin 0 measures, SR = 2 * (2 -
      // 1) = 2, and the code is floor(5 / 8) = 0 with margins 0.
      env.model.set_all(0, 2);
      force_fail(0, 37);
      check_step("eye_at_code_zero", prof, 'hFF, per_bit ? stated(1, 1, 0, 0, 40) : stated(
                 0, 0, 0, 0, 40));

      // Every left edge 1024: SL = 4096, SR = 4092, code floor(8191 / 8) =
      // 1023, left margin -1.
      prof = new(1023 - 15 * 4, 4, 16, 40, 0, 1, 0);
      env.model.set_all(1021, 1022);
      force_all(1023, '{1});
      check_step("eye_at_code_top_lost", prof, 'hFF, stated_fail(int'(CAUSE_NO_WINDOW), 0));

      // Left edges 1021, 1021, 1021, 1024, the 29th measurement of code
      // 1023 ending the left scan of the last pass. Per pin SL = 4087, code
      // floor(8182 / 8) = 1022, margins floor(1 / 4) = 0 and 1. Without
      // deskew SL = 2 * (1021 + 1024) = 4090, the code is floor(8185 / 8) =
      // 1023 and both margins are 0.
      env.model.set_all(1021, 1023);
      force_fail(1023, 29);
      check_step("eye_at_code_top", prof, 'hFF, per_bit ? stated(1022, 0, 1, 0, 40) : stated(
                 1023, 0, 0, 0, 40));
    endtask

    // A coarse point one code inside the true edge fails once, so the run
    // ends a whole step inside the eye. Lanes 0 to 3 lose point 16 by the
    // left edge 15 and lanes 4 to 7 point 56 by the right edge 57. Each span
    // reaches w = 4 codes past the coarse points, so every pass still finds
    // both true edges: code 36 and margins 21.
    task automatic coarse_near_edge();
      eye_profile prof;
      prof = new(0, 8, 16, 40, 0, 1, 0);
      env.model.set_all(15, 57);
      foreach (env.model.pins[pin]) begin
        env.model.pins[pin].forced_code = (pin / PINS_PER_LANE < 4) ? 16 : 56;
        env.model.pins[pin].forced      = '{0};
      end
      check_step("coarse_near_edge", prof, 'hFF, stated(36, 21, 21, 0, 40));
    endtask

    // Only the coarse point 40 lies in the eye 37..46, so L = R and each
    // span reaches past the other end of the run. The left scan counts no
    // code above 40 and the right scan none below it, which keeps the
    // failures at 36 out of the right edge: code 41, margins 4 and 5.
    task automatic short_run();
      eye_profile prof;
      prof = new(0, 8, 16, 40, 0, 1, 0);
      env.model.set_all(37, 46);
      check_step("short_run", prof, 'hFF, stated(41, 4, 5, 0, 40));
    endtask

    // One, four and 32 fine passes on a clean eye 22..95 (step 6, so w = 3
    // and 12 codes a span), then on random jittered eyes.
    task automatic pass_counts();
      int fields[3];
      fields = '{0, 2, 5};
      foreach (fields[index]) begin
        eye_profile prof;
        int         passes;
        passes = 1 << fields[index];
        prof   = new(0, 6, 20, 40, 0, 1, 5, fields[index]);
        env.model.set_all(22, 95);
        check_step($sformatf("passes_%0d_clean", passes), prof, 'hFF, stated(58, 36, 37, 0, 40));
        if (env.points.size() != 20 + passes * 2 * 12) begin
          env.fail($sformatf(
                   "passes_%0d_clean: %0d points, expected %0d",
                   passes,
                   env.points.size(),
                   20 + passes * 2 * 12
                   ));
        end
        for (int trial = 0; trial < 3; trial++) begin
          prof = random_profile();
          prof.fine_passes = fields[index];
          random_model(prof, 3);
          check_step($sformatf("passes_%0d_jitter_%0d", passes, trial), prof, random_mask(), null);
        end
      end
    endtask

    // Fine passes fields 6 and 7 stop the eye steps with PROFILE, and a
    // re-measure neither uses nor checks the field.
    task automatic fine_passes_field();
      eye_profile prof;
      prof = new(0, 4, 16, 40, 0, 1, 0, 6);
      env.model.set_all(10, 50);
      check_step("fine_passes_6", prof, 'hFF, stated_fail(int'(CAUSE_PROFILE), 0));
      if (env.points.size() != 0) env.fail("fine_passes_6: points measured");
      check_step("wr_fine_passes_6", prof, 'hFF, stated_fail(int'(CAUSE_PROFILE), 0), 1);
      if (env.points.size() != 0) env.fail("wr_fine_passes_6: points measured");
      prof.fine_passes = 7;
      check_step("fine_passes_7", prof, 'hFF, stated_fail(int'(CAUSE_PROFILE), 0));
      if (env.points.size() != 0) env.fail("fine_passes_7: points measured");
      prof.fine_passes = 5;
      check_step("fine_passes_5", prof, 'hFF, stated(30, 20, 20, 0, 40));
      env.model.set_all(100, 200, 64, 200);
      set_live(0, 150, 56, 56, 64);
      prof.fine_passes = 6;
      check_remeasure("remeasure_fine_passes_6", 0, 'hFF, 4, stated(150, 50, 50, 0, 64), prof);
    endtask

    // Pins of a lane that share their left edge, each with jitter, against
    // one jittered pin whose lane mates have a wider clean eye. Pin 0 alone
    // holds the right edge in both. Over many trials the code, which
    // follows the measured lane edges, must not lie further right with the
    // shared edge than with the lone one. The coarse points stay clear of
    // the jitter, so both runs and spans are the same. The margins are not
    // read, because they reach only to the innermost edges of the choosing
    // passes.
    task automatic lane_edge_bias();
      eye_profile prof;
      real        sums   [2];
      int         samples[2];
      prof = new(0, 8, 24, 40, 0, 1, 0, 3);
      foreach (samples[shared]) samples[shared] = 0;
      foreach (sums[shared]) sums[shared] = 0.0;
      for (int trial = 0; trial < 30; trial++) begin
        for (int shared = 0; shared < 2; shared++) begin
          for (int pin = 0; pin < NUM_PINS; pin++) begin
            if (pin % PINS_PER_LANE == 0) begin
              env.model.pins[pin] = new(60, 140);
            end else begin
              if (shared) env.model.pins[pin] = new(60, 150);
              else env.model.pins[pin] = new(50, 150);
            end
            if (shared || pin % PINS_PER_LANE == 0) begin
              env.model.pins[pin].jitter     = 3;
              env.model.pins[pin].jitter_pct = 30;
            end
          end
          check_step($sformatf("lane_edge_%s_%0d", shared ? "shared" : "lone", trial), prof, 'hFF,
                     null);
          if (!env.done_seen || !env.dut.ok) continue;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            sums[shared] += env.dut.code[lane*PINS_PER_LANE];
            samples[shared]++;
          end
        end
      end
      if (samples[0] < 100 || samples[1] < 100) begin
        env.fail("lane_edge_bias: too few committed steps");
        return;
      end
      begin
        real lone_code;
        real shared_code;
        lone_code   = sums[0] / samples[0];
        shared_code = sums[1] / samples[1];
        $display("lane_edge_bias: mean code %.3f with one jittered pin, %.3f shared", lone_code,
                 shared_code);
        if (shared_code - lone_code > 0.25) begin
          env.fail($sformatf(
                   "lane_edge_bias: shared left edge pulls the code to %.3f from the lone pin's %.3f",
                   shared_code,
                   lone_code
                   ));
        end
      end
    endtask

    // Pins of a lane whose true edges differ by one code, each with jitter,
    // at four passes. The choice can fall on an outer pin, whose edges of
    // the measuring passes may then lie outside the inner pins' eyes. A
    // tracking step can take the code up to the window the margins give, so
    // that window must stay inside the innermost true edges (61 to 139).
    task automatic lane_window_inside();
      eye_profile prof;
      int         checked;
      prof    = new(0, 8, 24, 40, 0, 1, 0, 2);
      checked = 0;
      for (int trial = 0; trial < 40; trial++) begin
        for (int pin = 0; pin < NUM_PINS; pin++) begin
          bit inner;
          inner = pin % 2 == 1;
          if (inner) env.model.pins[pin] = new(61, 139);
          else env.model.pins[pin] = new(60, 140);
          env.model.pins[pin].jitter = 3;
          env.model.pins[pin].jitter_pct = 30;
        end
        check_step($sformatf("lane_window_inside_%0d", trial), prof, 'hFF, null);
        if (!env.done_seen || !env.dut.ok) continue;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int pin;
          int low;
          int high;
          pin  = lane * PINS_PER_LANE;
          low  = env.dut.code[pin] - env.dut.win_left[pin];
          high = env.dut.code[pin] + env.dut.win_right[pin];
          checked++;
          if (low < 61 || high > 139) begin
            env.fail($sformatf(
                     "lane_window_inside_%0d: lane %0d window %0d..%0d reaches past the inner eye 61..139",
                     trial,
                     lane,
                     low,
                     high
                     ));
          end
        end
      end
      if (checked < 100) env.fail("lane_window_inside: too few committed steps");
    endtask

    task automatic no_window();
      eye_profile prof;
      prof = new(100, 6, 24, 20, 5, 6, 5);
      env.model.set_all(150, 210, 37, 30);
      env.model.pins[4*PINS_PER_LANE+6].high = -1;
      env.model.pins[6*PINS_PER_LANE+0].high = -1;
      check_step("no_window", prof, 'hF3, stated_fail(int'(CAUSE_NO_WINDOW), 4 * PINS_PER_LANE + 6
                 ));
    endtask

    task automatic narrow_window();
      eye_profile prof;
      prof = new(100, 6, 24, 20, 5, 6, 10);
      env.model.set_all(150, 210, 37, 30);
      env.model.pins[2*PINS_PER_LANE+3].low  = 170;
      env.model.pins[2*PINS_PER_LANE+3].high = 185;
      env.model.pins[5*PINS_PER_LANE+1].high = 165;
      check_step("narrow_window", prof, 'hFF, stated_fail(
                 int'(CAUSE_NO_WINDOW), 2 * PINS_PER_LANE + (per_bit ? 3 : 0)));
    endtask

    // Pins of a lane skewed against each other. Without deskew the lane
    // window is 124..200 (pin 8 sets the left edge and pin 0 the right), so
    // every pin gets code 162 and margins of 38.
    task automatic skewed_lane();
      eye_profile prof;
      prof = new(0, 8, 32, 50, 0, 1, 4);
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        env.model.pins[pin] = new(100 + 3 * (pin % PINS_PER_LANE), 200 + 2 * (pin % PINS_PER_LANE));
      end
      check_step("skewed_lane", prof, 'hFF, per_bit ? null : stated(162, 38, 38, 0, 50));
    endtask

    // Skewed pins of one lane without a common window: a failure without
    // deskew, a commit with it.
    task automatic disjoint_pins();
      eye_profile prof;
      prof = new(0, 10, 32, 50, 0, 1, 5);
      env.model.set_all(100, 200);
      for (int pin = 3 * PINS_PER_LANE; pin < 4 * PINS_PER_LANE; pin++) begin
        env.model.pins[pin].low  = (pin % 2 != 0) ? 100 : 230;
        env.model.pins[pin].high = (pin % 2 != 0) ? 200 : 330;
      end
      check_step("disjoint_pins", prof, 'hFF, per_bit ? null : stated_fail(
                 int'(CAUSE_NO_WINDOW), 3 * PINS_PER_LANE));
    endtask

    // Best coarse Vref near both ends of the range, so fine rows fall
    // outside 0..127 for some lanes.
    task automatic fine_vref_at_limits();
      eye_profile prof;
      prof = new(200, 8, 16, 1, 7, 18, 4);
      env.model.set_all(240, 300, 2, 12);
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        env.model.pins[pin].diamond   = 1;
        env.model.pins[pin].best_vref = (pin / PINS_PER_LANE < 4) ? 2 : 124;
      end
      check_step("fine_vref_at_limits", prof, 'hFF, null);
    endtask

    task automatic short_profiles();
      eye_profile prof;
      prof = new(300, 1, 32, 64, 0, 1, 3);
      env.model.set_all(305, 322);
      check_step("delay_step_one", prof, 'hFF, stated(313, 8, 9, 0, 64));
      prof = new(310, 5, 1, 64, 0, 1, 0);
      check_step("single_point", prof, 'h81, stated(310, 0, 0, 0, 64));
      prof = new(310, 5, 2, 64, 1, 2, 0);
      check_step("two_points", prof, 'h18, null);
    endtask

    function eye_profile make_profile(int dly_start, int dly_step, int dly_count, int vref_start,
                                      int vref_step, int vref_count, int min_margin);
      eye_profile prof;
      prof = new(dly_start, dly_step, dly_count, vref_start, vref_step, vref_count, min_margin);
      return prof;
    endfunction

    task automatic profile_errors();
      eye_profile bad  [$];
      eye_profile good [$];
      eye_profile prof;
      bad.push_back(make_profile(0, 0, 16, 40, 0, 1, 0));
      bad.push_back(make_profile(0, 4, 0, 40, 0, 1, 0));
      bad.push_back(make_profile(0, 4, 33, 40, 0, 1, 0));
      bad.push_back(make_profile(79, 63, 16, 40, 0, 1, 0));
      bad.push_back(make_profile(1000, 10, 4, 40, 0, 1, 0));
      bad.push_back(make_profile(0, 4, 16, 40, 2, 0, 0));
      bad.push_back(make_profile(0, 4, 16, 8, 15, 9, 0));
      bad.push_back(make_profile(0, 4, 16, 127, 1, 2, 0));
      bad.push_back(make_profile(0, 4, 16, 40, 0, 2, 0));
      bad.push_back(make_profile(0, 4, 63, 40, 0, 1, 0));
      foreach (bad[index]) begin
        if (!bad[index].is_bad()) env.fail("profile_errors: case is not a bad profile");
        check_step($sformatf("profile_error_%0d", index), bad[index], 'hFF, stated_fail(
                   int'(CAUSE_PROFILE), 0));
        if (env.points.size() != 0) env.fail("profile_errors: points measured");
      end
      good.push_back(make_profile(78, 63, 16, 40, 0, 1, 0));
      good.push_back(make_profile(0, 30, 32, 7, 15, 9, 0));
      good.push_back(make_profile(1023, 1, 1, 127, 0, 1, 0));
      env.model.set_all(0, 1023, 64, 200);
      foreach (good[index]) begin
        if (good[index].is_bad()) env.fail("profile_errors: boundary case is a bad profile");
        check_step($sformatf("profile_limit_%0d", index), good[index], 'h0F, null);
      end
    endtask

    task automatic other_kinds();
      eye_profile prof;
      int         kinds[4];
      prof  = new(0, 4, 16, 40, 0, 1, 0);
      kinds = '{int'(STEP_CA_TRAIN), int'(STEP_GATE), int'(STEP_RD_LAT), int'(STEP_CMD)};
      foreach (kinds[index]) begin
        int kind;
        kind = kinds[index];
        env.start(prof, 0, 0, 'hFF, kind, index % 2 == 1);
        repeat (100) begin
          env.tick();
          if (env.vif.point_req || env.vif.step_done || env.vif.busy) begin
            env.fail($sformatf("other_kinds: response to step kind %0d", kind));
            break;
          end
        end
      end
    endtask

    // WRITE EYE
    // The same search on the write codes, each row behind a Vref-set run.
    task automatic wr_lone_point();
      eye_profile prof;
      int         earlier;
      prof = new(0, 4, 16, 40, 0, 1, 15);
      env.model.set_all(10, 50);
      foreach (env.model.pins[pin]) env.model.pins[pin].lone_code = 28;
      earlier = lone_points;
      check_step("wr_lone_point", prof, 'hFF, stated(30, 20, 20, 0, 40), 1);
      if (lone_points != earlier + 1) env.fail("wr_lone_point: point 28 not measured again");
    endtask

    // Two regions whose Vref matters: a diamond eye with its best write Vref
    // at 34, between coarse rows 30 and 38.
    task automatic wr_two_regions();
      eye_profile prof;
      prof = new(64, 8, 32, 30, 4, 3, 10);
      env.model.set_all(100, 300, 34, 5);
      foreach (env.model.pins[pin]) begin
        env.model.pins[pin].diamond  = 1;
        env.model.pins[pin].gap_low  = 161 + pin % 5;
        env.model.pins[pin].gap_high = 199;
      end
      check_step("wr_two_regions", prof, 'h5A, stated(250, 50, 50, 1, 34), 1);
    endtask

    task automatic wr_random(int count);
      for (int index = 0; index < count; index++) begin
        eye_profile prof;
        prof = random_profile();
        random_model(prof, env.rng.chance(30) ? env.rng.range(1, 2) : 0);
        check_step($sformatf("wr_random_%0d", index), prof, random_mask(), null, 1);
      end
    endtask

    // RE-MEASURE
    function void set_live(int rank, int code, int left, int right, int vref);
      foreach (env.live_code[rank][pin]) begin
        env.live_code[rank][pin]  = code;
        env.live_left[rank][pin]  = left;
        env.live_right[rank][pin] = right;
      end
      foreach (env.live_vref[rank][lane]) env.live_vref[rank][lane] = vref;
    endfunction

    function void scramble_live(int rank);
      foreach (env.live_code[rank][pin]) begin
        env.live_code[rank][pin]  = env.rng.range(0, CODE_TOP);
        env.live_left[rank][pin]  = env.rng.range(0, 255);
        env.live_right[rank][pin] = env.rng.range(0, 255);
      end
      foreach (env.live_vref[rank][lane]) env.live_vref[rank][lane] = env.rng.range(0, VREF_TOP);
    endfunction

    task automatic check_remeasure(string name, int rank, int lane_mask, int guard,
                                   eye_outcome expected_out, eye_profile prof = null);
      eye_remeasure_ref search;
      eye_outcome       expected;
      scramble_live(1 - rank);
      if (prof == null) prof = random_profile();
      env.start(prof, env.rng.range(0, NUM_PROFILES - 1), rank, lane_mask, int'(STEP_RD_EYE), 1,
                guard);
      env.wait_done(200_000);
      if (!env.done_seen) return;

      steps++;
      remeasures++;
      total_points += env.points.size();
      search = new(
          lane_mask,
          rank,
          per_bit,
          guard,
          env.live_code[rank],
          env.live_left[rank],
          env.live_right[rank],
          env.live_vref[rank],
          env.points
      );
      expected = search.predict();
      foreach (search.errors[index]) env.fail({name, ": ", search.errors[index]});
      compare(name, lane_mask, rank, expected, 0, 1);
      if (expected_out != null) compare({name, " (stated)"}, lane_mask, rank, expected_out, 0, 1);
      if (env.dut.ok) commits++;
      else failures++;
      $display("%-26s guard %0d mask %02x: %s cause %0d pin %0d, %0d points", name, guard,
               lane_mask, env.dut.ok ? "commit" : "fail", env.dut.cause, env.dut.pin,
               env.points.size());
    endtask

    // True eye 100..200 at Vref 64 and a live code of 150. With a guard of 4
    // each scan covers the stored edge plus and minus 7.
    task automatic remeasure_moved();
      env.model.set_all(100, 200, 64, 200);
      set_live(0, 150, 56, 56, 64);
      check_remeasure("remeasure_inward", 0, 'hFF, 4, stated(150, 50, 50, 0, 64));
      set_live(1, 150, 45, 45, 64);
      check_remeasure("remeasure_outward", 1, 'hFF, 4, stated(150, 50, 50, 0, 64));
      set_live(0, 150, 32, 32, 64);
      check_remeasure("remeasure_no_edge", 0, 'hFF, 4, stated(150, 39, 39, 0, 64));
      env.model.set_all(0, 60, 64, 200);
      set_live(1, 30, 28, 25, 64);
      check_remeasure("remeasure_code_zero", 1, 'hFF, 4, stated(30, 30, 30, 0, 64));
    endtask

    // Pin 40 lost its left side past the span: its scan fails throughout.
    // Every other pin finds no edge and keeps the span end.
    task automatic remeasure_lost();
      env.model.set_all(60, 240, 64, 200);
      env.model.pins[40].low = 120;
      set_live(0, 150, 70, 70, 64);
      check_remeasure("remeasure_lost", 0, 'hF0, 4, stated_fail(
                      int'(CAUSE_NO_WINDOW), per_bit ? 40 : 36));
      env.model.pins[40].low = 60;
      check_remeasure("remeasure_wide", 0, 'hF0, 4, stated(150, 77, 77, 0, 64));
    endtask

    // Outward movement of an edge: mostly inside the span, sometimes past
    // it. Inward it stays 4 steps clear of the span's inner end, so jitter
    // alone cannot fail that point.
    function int edge_shift(int guard);
      if (env.rng.chance(85)) return env.rng.range((guard > 0) ? 1 - guard : 0, guard + 2);
      return env.rng.range(guard + 4, guard + 12);
    endfunction

    task automatic remeasure_random(int count);
      for (int index = 0; index < count; index++) begin
        int rank;
        int guard;
        int lane_mask;
        rank      = env.rng.range(0, MAX_RANKS - 1);
        guard     = env.rng.chance(70) ? env.rng.range(0, 8) : env.rng.range(0, 63);
        lane_mask = random_mask();
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int lane_code;
          int lane_left;
          int lane_right;
          int vref;
          lane_code = env.rng.chance(10) ? env.rng.range(0, 40) : env.rng.range(40, CODE_TOP);
          lane_left = env.rng.range(8, 60);
          lane_right = env.rng.range(8, 60);
          vref = env.rng.range(0, VREF_TOP);
          env.live_vref[rank][lane] = vref;
          for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
            eye_pin_model eye;
            int code;
            code = per_bit ? clip(lane_code + env.rng.range(-6, 6), 0, CODE_TOP) : lane_code;
            env.live_code[rank][pin] = code;
            env.live_left[rank][pin] = per_bit ? lane_left + env.rng.range(-4, 4) : lane_left;
            env.live_right[rank][pin] = per_bit ? lane_right + env.rng.range(-4, 4) : lane_right;
            eye = new(
                clip(
                    code - env.live_left[rank][pin] - edge_shift(guard), 0, CODE_TOP
                ),
                clip(
                    code + env.live_right[rank][pin] + edge_shift(guard), 0, CODE_TOP
                ),
                vref + env.rng.range(
                    -3, 3
                ),
                60
            );
            eye.diamond = env.rng.chance(30);
            if (env.rng.chance(30)) begin
              eye.jitter     = env.rng.range(1, 3);
              eye.jitter_pct = 30;
            end
            env.model.pins[pin] = eye;
          end
        end
        // Now and then one pin loses its left edge past the span.
        if (env.rng.chance(25)) begin
          int pin;
          pin = env.rng.range(0, NUM_PINS - 1);
          env.model.pins[pin].low = clip(
              env.live_code[rank][pin] - env.live_left[rank][pin] + guard + 4 + env.rng.range(
                  0, 8
              ),
              0,
              CODE_TOP
          );
        end
        check_remeasure($sformatf("remeasure_random_%0d", index), rank, lane_mask, guard, null);
      end
    endtask

    // RANDOM CASES
    function eye_profile random_profile();
      eye_profile prof;
      prof           = new();
      prof.dly_step  = env.rng.chance(10) ? 1 : env.rng.range(2, 24);
      prof.dly_count = env.rng.chance(10) ? env.rng.range(1, 4) : env.rng.range(8, 32);
      prof.dly_start = env.rng.range(0, CODE_TOP - (prof.dly_count - 1) * prof.dly_step);
      if (env.rng.chance(15)) prof.dly_start = 0;
      if (env.rng.chance(15)) prof.dly_start = CODE_TOP - (prof.dly_count - 1) * prof.dly_step;
      prof.vref_step  = env.rng.chance(20) ? 1 : env.rng.range(2, 7);
      prof.vref_count = env.rng.chance(20) ? 1 : env.rng.range(2, 8);
      prof.vref_start = env.rng.range(0, VREF_TOP - (prof.vref_count - 1) * prof.vref_step);
      if (env.rng.chance(10)) prof.vref_start = 0;
      prof.min_margin  = env.rng.chance(30) ? 0 : env.rng.range(1, 10);
      prof.fine_passes = env.rng.chance(40) ? 2 : env.rng.range(0, 5);
      if (env.rng.chance(3)) prof.fine_passes = env.rng.range(6, 7);
      return prof;
    endfunction

    function void random_model(eye_profile prof, int jitter);
      int first;
      int last;
      int vref_low;
      int vref_high;
      first     = prof.delay(0);
      last      = prof.delay(prof.dly_count - 1);
      vref_low  = prof.vref_start;
      vref_high = prof.vref_start + (prof.vref_count - 1) * prof.vref_step;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int lane_vref;
        int lane_center;
        int lane_half;
        int skew;
        lane_vref = clip(env.rng.range(vref_low - 4, vref_high + 4), 0, VREF_TOP);
        lane_center = env.rng.chance(80) ? env.rng.range(
            first + prof.dly_step, last - prof.dly_step) : env.rng.range(first - 16, last + 16);
        lane_half = env.rng.range(prof.dly_step / 2 + 2, prof.dly_step * 4 + 30);
        skew = per_bit ? env.rng.range(0, 40) : env.rng.range(0, 6);
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
          eye_pin_model eye;
          int center;
          int half;
          center = lane_center + env.rng.range(-skew, skew);
          half = lane_half + env.rng.range(-lane_half / 4, lane_half / 4);
          eye = new(
              clip(
                  center - half, 0, CODE_TOP
              ),
              clip(
                  center + half + env.rng.range(0, 1), 0, CODE_TOP
              ),
              clip(
                  lane_vref + env.rng.range(-2, 2), 0, VREF_TOP
              ),
              env.rng.range(
                  2, 40
              )
          );
          eye.diamond = env.rng.chance(60);
          if (jitter > 0) begin
            eye.jitter     = jitter;
            eye.jitter_pct = 30;
          end
          if (env.rng.chance(12) && eye.high - eye.low > 3 * prof.dly_step) begin
            int j;
            j                   = env.rng.range(0, prof.dly_count - 1);
            eye.lone_code       = prof.delay(j);
            eye.lone_persistent = env.rng.chance(50);
          end
          if (env.rng.chance(6) && eye.high - eye.low > 6 * prof.dly_step + 10) begin
            eye.gap_low  = eye.low + (eye.high - eye.low) / 3;
            eye.gap_high = eye.gap_low + prof.dly_step + env.rng.range(1, 8);
          end
          env.model.pins[pin] = eye;
        end
      end
      if (env.rng.chance(10)) env.model.pins[env.rng.range(0, NUM_PINS-1)].high = -1;
    endfunction

    function int random_mask();
      if (env.rng.chance(5)) return 0;
      if (env.rng.chance(30)) return 'hFF;
      return env.rng.range(1, 255);
    endfunction

    task automatic random_steps(int count);
      for (int index = 0; index < count; index++) begin
        eye_profile prof;
        prof = random_profile();
        random_model(prof, env.rng.chance(30) ? env.rng.range(1, 2) : 0);
        env.delay_max = env.rng.chance(20) ? 60 : 12;
        check_step($sformatf("random_%0d", index), prof, random_mask(), null);
      end
      env.delay_max = 12;
    endtask

    // ABORT AND RESET
    // Aborts after a random number of answered points, with the last point
    // in flight or not, then sends that point's result late. The next step
    // must run normally.
    task automatic aborts(int count);
      for (int index = 0; index < count; index++) begin
        eye_profile prof;
        int         answered;
        int         linger;
        int         waited;
        prof = random_profile();
        if (prof.is_bad()) continue;
        random_model(prof, 0);
        answered = env.rng.range(0, 40);
        env.start(prof, 1, 0, random_mask(),
                  (index % 2 == 1) ? int'(STEP_WR_EYE) : int'(STEP_RD_EYE), index % 4 == 2);
        waited = 0;
        while (!env.done_seen && env.points.size() < answered && waited < STEP_LIMIT) begin
          env.tick();
          waited++;
        end
        if (waited == STEP_LIMIT) begin
          env.fail($sformatf("no point %0d and no step done within %0d cycles", answered, STEP_LIMIT
                   ));
          return;
        end
        linger = env.rng.range(0, 12);
        while (!env.done_seen && linger > 0) begin
          env.tick();
          linger--;
        end
        if (env.done_seen) continue;
        env.hold_results = env.rng.chance(50);
        env.abort_now();
        repeat (env.rng.range(0, 20)) env.tick();
        env.hold_results = 0;
        repeat (30) begin
          env.tick();
          if (env.vif.busy) env.fail("aborts: o_busy high after abort");
        end
        if (env.done_seen) env.fail("aborts: step done after abort");
        prof = random_profile();
        random_model(prof, 0);
        check_step($sformatf("after_abort_%0d", index), prof, random_mask(), null);
      end
    endtask

    task automatic resets(int count);
      for (int index = 0; index < count; index++) begin
        eye_profile prof;
        prof = new(0, 8, 24, 30, 3, 4, 4);
        random_model(prof, 0);
        env.start(prof, 2, 1, 'hFF, int'(STEP_RD_EYE));
        repeat (env.rng.range(1, 3000)) env.tick();
        env.reset(env.rng.range(1, 3));
        if (env.vif.trial_override.en || env.vif.busy || env.vif.point_req || env.vif.step_done ||
            env.vif.point_tag != '0) begin
          env.fail("resets: outputs not idle after reset");
        end
        check_step($sformatf("after_reset_%0d", index), prof, 'hFF, null);
      end
    endtask

    function void finish();
      if (env.errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED with %0d errors", env.errors);
    endfunction

    task automatic run();
      int    random_count;
      string only;
      if (!$value$plusargs("random=%d", random_count)) random_count = 40;
      env.vif.cfg  = '0;
      env.vif.step = '0;
      env.reset(4);

      // A single directed case runs alone with +case=NAME.
      if ($value$plusargs("case=%s", only)) begin
        case (only)
          "lone_point_bridged": lone_point_bridged();
          "lone_point_split": lone_point_split();
          "two_regions": two_regions();
          "range_ends": range_ends();
          "code_ends": code_ends();
          "no_window": no_window();
          "narrow_window": narrow_window();
          "disjoint_pins": disjoint_pins();
          "skewed_lane": skewed_lane();
          "fine_vref_at_limits": fine_vref_at_limits();
          "short_profiles": short_profiles();
          "profile_errors": profile_errors();
          "coarse_near_edge": coarse_near_edge();
          "short_run": short_run();
          "pass_counts": pass_counts();
          "fine_passes_field": fine_passes_field();
          "lane_edge_bias": lane_edge_bias();
          "lane_window_inside": lane_window_inside();
          "wr_lone_point": wr_lone_point();
          "wr_two_regions": wr_two_regions();
          "wr_eye": begin
            wr_lone_point();
            wr_two_regions();
            wr_random(12);
          end
          "remeasure": begin
            remeasure_moved();
            remeasure_lost();
            remeasure_random(30);
          end
          default: env.fail({"unknown case ", only});
        endcase
        if (steps == 0) env.fail("no step ran");
        finish();
        return;
      end

      lone_point_bridged();
      lone_point_split();
      two_regions();
      range_ends();
      code_ends();
      no_window();
      narrow_window();
      disjoint_pins();
      skewed_lane();
      fine_vref_at_limits();
      short_profiles();
      profile_errors();
      coarse_near_edge();
      short_run();
      pass_counts();
      fine_passes_field();
      other_kinds();
      wr_lone_point();
      wr_two_regions();
      remeasure_moved();
      remeasure_lost();
      aborts(12);
      resets(4);
      random_steps(random_count);
      wr_random(random_count / 4);
      remeasure_random(random_count / 2);

      $display("tb_eye PER_BIT_DESKEW=%0d: %0d steps, %0d commits, %0d failed steps, %0d points",
               per_bit, steps, commits, failures, total_points);
      $display(
          "  %0d lone re-measures, %0d steps with two-region pins, %0d skipped lane rows, %0d center checks",
          lone_points, two_region_commits, skipped_lane_rows, center_checks);
      $display("  %0d write-eye steps, %0d Vref-set runs, %0d re-measures, %0d shown codes checked",
               write_steps, env.vref_sets, remeasures, env.shown_checks);
      if (lone_points == 0 || two_region_commits == 0 || skipped_lane_rows == 0 ||
          center_checks == 0 || write_steps == 0 || env.vref_sets == 0 || remeasures == 0 ||
          env.shown_checks == 0) begin
        env.fail("a required case was not exercised");
      end
      finish();
    endtask
  endclass

endpackage
