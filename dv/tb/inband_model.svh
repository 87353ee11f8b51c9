// IN-BAND TRACKING
// The early/late loop filters of In-band tracking, fed with the beats at the
// block's inputs, and the pending step of every read code they own. A step
// becomes pending in a band of cycles after its beat (Specification,
// In-band tracking), so the reference keeps every pending value a code can
// have at a window and keeps those that agree with what the window applied.

typedef struct {
  int direction;
  longint first;  // earliest cycle in which it can be pending
  longint last;  // cycle by which it is pending
  int unsigned number;
} inband_step_t;

// What became of a step, once for every step of every code
typedef enum int {
  FATE_EXACT,  // applied, every choice predicted the move
  FATE_BAND,  // applied, other choices had it not yet pending
  FATE_GUARD_APPLIED,  // applied where the reference cannot decide the guard band
  FATE_ABSORBED,  // met a pending step of its own direction
  FATE_CANCELLED,  // met a step against it before its window
  FATE_DROPPED,  // dropped at the guard band or the code range as predicted
  FATE_GUARD_DROPPED,  // dropped where the reference cannot decide the guard band
  FATE_UNDECIDED,  // choices that agree on every move differ on its fate
  FATE_DISCARDED,  // cleared by a switch, a read commit, a row load or a core reset
  FATE_UNFOLLOWED,  // made or outstanding for a code the reference does not follow
  FATE_OUTSTANDING,  // in flight or pending at the end
  NUM_FATES
} inband_fate_e;

typedef bit [NUM_FATES-1:0][31:0] inband_fates_t;

// One pending value a code can have: the value and the first step not
// folded into it, with the fates of the steps folded since the last
// count. During a window, allowed holds the moves (bit 0 down, bit 1 none,
// bit 2 up) of the choices that lead to it, and at_window the value the
// window found.
typedef struct {
  int pending;
  int unsigned next;
  bit [2:0] allowed;
  int at_window;
  inband_fates_t fates;
} inband_choice_t;

typedef struct {
  int r;
  int p;
  int unsigned number;
  longint last;
} inband_due_t;

class inband_model;
  build_t build;
  virtual tb_dut_if vif;
  ref_model ref_;

  bit following;
  int threshold;
  int hysteresis;
  bit preparing;  // TRACK_CFG is being written

  // filters, indexed by pin, or by a lane's pin 0 without per-bit deskew
  bit filter_known[MAX_RANKS][NUM_PINS];
  bit touched[MAX_RANKS][NUM_PINS];  // a beat counted while TRACK_CFG was written
  int filter_sum[MAX_RANKS][NUM_PINS];
  int filter_last[MAX_RANKS][NUM_PINS];
  longint filter_step_cycle[MAX_RANKS][NUM_PINS];
  bit clear_due[MAX_RANKS][NUM_PINS];  // a predicted read commit, taken at the release

  // steps of every code
  bit code_known[MAX_RANKS][NUM_PINS];
  inband_step_t flight[MAX_RANKS][NUM_PINS][$];
  inband_choice_t choices[MAX_RANKS][NUM_PINS][$];
  int unsigned made[MAX_RANKS][NUM_PINS];
  int moved[MAX_RANKS][NUM_PINS];
  string window_note[MAX_RANKS][NUM_PINS];  // what the grant found, for an error
  int probe_age[MAX_RANKS][NUM_PINS];  // cycles from the beat of a lone step to the grant
  int probe_direction[MAX_RANKS][NUM_PINS];
  inband_due_t due[$];

  // update window
  bit window_open;
  longint window_grant;
  bit prev_trn_req;
  bit prev_trn_gnt;
  longint now;

  int unsigned steps_made;
  int unsigned windows_followed;
  int unsigned steps_exact;  // applied steps that every choice predicted
  int unsigned steps_chosen;  // applied steps that some choices predicted
  int unsigned codes_lost;
  int unsigned code_steps;  // steps of single codes, nine per lane step without per-bit deskew
  int unsigned fate_count[NUM_FATES];
  int unsigned accounted[MAX_RANKS][NUM_PINS];  // steps of the code in fate_count
  int unsigned fates_inconsistent;
  int unsigned age_applied[16];  // lone steps by their age at the grant
  int unsigned age_kept[16];

  function new(virtual tb_dut_if vif, build_t build, ref_model ref_);
    this.vif   = vif;
    this.build = build;
    this.ref_  = ref_;
    core_reset();
  endfunction

  // Filters cleared and TRACK_CFG back at in-band tracking disabled
  function void core_reset();
    following   = 1'b0;
    preparing   = 1'b0;
    window_open = 1'b0;
    due.delete();
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        clear_filter(r, p);
        clear_code(r, p);
        touched[r][p] = 1'b0;
      end
    end
  endfunction

  function void clear_filter(int r, int f);
    filter_known[r][f] = 1'b1;
    filter_sum[r][f] = 0;
    filter_last[r][f] = 0;
    filter_step_cycle[r][f] = -1000;
    clear_due[r][f] = 1'b0;
  endfunction

  function void clear_code(int r, int p);
    inband_choice_t choice;
    close_fates(r, p, FATE_DISCARDED);
    code_known[r][p] = 1'b1;
    flight[r][p].delete();
    choices[r][p].delete();
    choice = '{pending: 0, next: made[r][p], allowed: 3'b111, at_window: 0, fates: '0};
    choices[r][p].push_back(choice);
  endfunction

  function void lose_code(int r, int p);
    if (code_known[r][p]) codes_lost++;
    close_fates(r, p, FATE_UNFOLLOWED);
    forget_code(r, p);
  endfunction

  function void forget_code(int r, int p);
    close_fates(r, p, FATE_DISCARDED);
    code_known[r][p] = 1'b0;
    flight[r][p].delete();
    choices[r][p].delete();
  endfunction

  // Trial codes or a switch may have hidden what a window applied. The live
  // codes come back with the next read commit.
  function void lose_codes();
    for (int r = 0; r < build.num_ranks; r++) for (int p = 0; p < NUM_PINS; p++) lose_code(r, p);
  endfunction

  function void lose_all();
    lose_codes();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) filter_known[r][p] = 1'b0;
    end
  endfunction

  // SETTINGS
  // Beats counted between prepare and follow may have met either setting
  function void prepare();
    preparing = 1'b1;
    foreach (touched[r, p]) touched[r][p] = 1'b0;
  endfunction

  function void follow(bit enable, int new_threshold, int new_hysteresis);
    bit was_following = following;
    bit changed = !following || new_threshold != threshold || new_hysteresis != hysteresis;
    preparing = 1'b0;
    if (!build.inband_tracking || !enable) begin
      // disabling clears every filter, and the read codes go to other loops
      if (following) lose_codes();
      following = 1'b0;
      for (int r = 0; r < MAX_RANKS; r++) for (int p = 0; p < NUM_PINS; p++) clear_filter(r, p);
      return;
    end
    following  = 1'b1;
    threshold  = new_threshold;
    hysteresis = new_hysteresis;
    if (!changed) return;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (touched[r][p]) filter_known[r][p] = 1'b0;
        if (was_following) continue;
        // read steps of the oscillator or the nudge may still be pending
        if (ref_.nudge_out[r][p] != 0 || !ref_.osc_known[r][2*(p/(2*PINS_PER_LANE))+1]
            || ref_.osc_flight[r][2*(p/(2*PINS_PER_LANE))+1] != 0)
          lose_code(r, p);
        else clear_code(r, p);
      end
    end
  endfunction

  // CLEARS
  // A read commit that is not a re-measure, and a reload, clear the
  // filters, queued and pending steps of their ranks and lanes. Both happen
  // while the bus is held, when no beat counts, so the clear is taken at
  // the release.
  function void commit_due(int rank_mask, int lane_mask);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (!rank_mask[r] || !lane_mask[p/PINS_PER_LANE]) continue;
        clear_due[r][p] = 1'b1;
        forget_code(r, p);
        filter_known[r][p] = 1'b0;
      end
    end
  endfunction

  function void released();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (!clear_due[r][p]) continue;
        clear_filter(r, p);
        clear_code(r, p);
      end
    end
  endfunction

  // A switch clears every filter and empties the queue, and its first
  // acknowledge cycle discards the pending steps. A step of a beat shortly
  // before it may still be on its way to the queue, so a code with a step
  // in flight is lost.
  function void switched();
    window_closed();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        clear_filter(r, p);
        if (!code_known[r][p]) continue;
        if (flight[r][p].size() != 0) lose_code(r, p);
        else clear_code(r, p);
      end
    end
  endfunction

  // BEATS
  // Called once per cycle with the inputs the block sampled in it
  function void cycle_step(longint cycle);
    bit held = prev_trn_req && vif.trn_gnt;
    now = cycle;
    prev_trn_req = vif.trn_req;
    if (prev_trn_gnt && !vif.trn_gnt) released();
    prev_trn_gnt = vif.trn_gnt;
    if (!vif.rst_n) return;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int r = vif.rd_rank[lane];
      if (!vif.rd_valid[lane] || vif.rd_capture[lane] || held || r >= build.num_ranks) continue;
      if (build.per_bit_deskew) begin
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          int f = lane * PINS_PER_LANE + pin;
          filter_beat(r, f, int'(vif.rd_early[lane][pin]) - int'(vif.rd_late[lane][pin]));
        end
      end else begin
        filter_beat(r, lane * PINS_PER_LANE, $countones(vif.rd_early[lane]) - $countones(
                    vif.rd_late[lane]));
      end
    end
    fold_due();
  endfunction

  function void filter_beat(int r, int f, int change);
    int sum;
    int up_limit;
    int down_limit;
    int direction = 0;
    int limit = (threshold == 0) ? 1 : threshold;
    if (preparing) touched[r][f] = 1'b1;
    if (!following || !filter_known[r][f]) return;
    sum = clamp_int(filter_sum[r][f] + change, -511, 511);
    up_limit = (filter_last[r][f] < 0) ? limit + hysteresis : limit;
    down_limit = (filter_last[r][f] > 0) ? limit + hysteresis : limit;
    if (sum >= up_limit) direction = 1;
    else if (sum <= -down_limit) direction = -1;
    if (direction == 0) begin
      filter_sum[r][f] = sum;
      return;
    end
    filter_sum[r][f]  = 0;
    filter_last[r][f] = direction;
    steps_made++;
    for (int p = f; p < f + (build.per_bit_deskew ? 1 : PINS_PER_LANE); p++) begin
      make_step(r, p, direction, now - filter_step_cycle[r][f]);
    end
    filter_step_cycle[r][f] = now;
  endfunction

  // Two steps of one code in the queue at once would meet there, and the
  // outcome would depend on when the queue passes them on. A step can be
  // queued from its beat until 6 + 2 x NUM_RANKS cycles later, so a code
  // whose steps come closer than that is no longer followed.
  function void make_step(int r, int p, int direction, longint since);
    inband_step_t step;
    inband_due_t entry;
    code_steps++;
    if (!code_known[r][p]) begin
      fate_count[FATE_UNFOLLOWED]++;
      return;
    end
    if (since <= 6 + 2 * build.num_ranks) begin
      lose_code(r, p);
      fate_count[FATE_UNFOLLOWED]++;
      return;
    end
    step.direction = direction;
    step.first = now + 7;
    step.last = now + 6 + 2 * build.num_ranks;
    step.number = made[r][p]++;
    flight[r][p].push_back(step);
    entry.r = r;
    entry.p = p;
    entry.number = step.number;
    entry.last = step.last;
    due.push_back(entry);
  endfunction

  // A step becomes pending, meets a pending step of its direction, or
  // cancels one against it
  static function inband_choice_t fold(inband_choice_t choice, int direction);
    inband_choice_t folded = choice;
    if (choice.pending == 0) begin
      folded.pending = direction;
    end else if (choice.pending == direction) begin
      folded.fates[FATE_ABSORBED] += 1;
    end else begin
      folded.pending = 0;
      folded.fates[FATE_CANCELLED] += 2;
    end
    return folded;
  endfunction

  // Steps whose band has passed are pending in every choice
  function void fold_due();
    while (due.size() != 0 && due[0].last <= now) begin
      inband_due_t entry = due.pop_front();
      int r = entry.r;
      int p = entry.p;
      if (flight[r][p].size() == 0 || flight[r][p][0].number != entry.number) continue;
      foreach (choices[r][p][i]) begin
        if (choices[r][p][i].next != entry.number) continue;
        choices[r][p][i] = fold(choices[r][p][i], flight[r][p][0].direction);
        choices[r][p][i].next++;
      end
      void'(flight[r][p].pop_front());
      merge(r, p);
    end
  endfunction

  function void merge(int r, int p);
    inband_choice_t kept[$];
    foreach (choices[r][p][i]) begin
      bit found = 1'b0;
      foreach (kept[k]) begin
        if (kept[k].pending == choices[r][p][i].pending && kept[k].next == choices[r][p][i].next
            && kept[k].at_window == choices[r][p][i].at_window) begin
          kept[k].allowed |= choices[r][p][i].allowed;
          kept[k].fates = common_fates(kept[k].fates, choices[r][p][i].fates);
          found = 1'b1;
        end
      end
      if (!found) kept.push_back(choices[r][p][i]);
    end
    choices[r][p] = kept;
    if (choices[r][p].size() == 1 && choices[r][p][0].at_window == 0) begin
      count_fates(r, p, choices[r][p][0].fates);
      choices[r][p][0].fates = '0;
    end
  endfunction

  // FATES
  // Two choices that lead to one pending value have folded the same steps.
  // What they agree on is kept, and the rest is undecided.
  function inband_fates_t common_fates(inband_fates_t a, inband_fates_t b);
    inband_fates_t common;
    int unsigned total_a = 0;
    int unsigned total_b = 0;
    int unsigned total = 0;
    for (int f = 0; f < NUM_FATES; f++) begin
      common[f] = (a[f] < b[f]) ? a[f] : b[f];
      total_a += a[f];
      total_b += b[f];
      total += common[f];
    end
    if (total_a != total_b) fates_inconsistent++;
    common[FATE_UNDECIDED] += total_a - total;
    return common;
  endfunction

  function void count_fates(int r, int p, inband_fates_t fates);
    for (int f = 0; f < NUM_FATES; f++) begin
      fate_count[f] += fates[f];
      accounted[r][p] += fates[f];
    end
  endfunction

  // Every step of the code not yet counted: what the choices agree on, and
  // the steps still in flight or pending as `rest`
  function void close_fates(int r, int p, inband_fate_e rest);
    inband_fates_t common;
    if (!code_known[r][p] || choices[r][p].size() == 0) begin
      fate_count[rest] += made[r][p] - accounted[r][p];
      accounted[r][p] = made[r][p];
      return;
    end
    foreach (choices[r][p][i]) begin
      inband_fates_t fates = choices[r][p][i].fates;
      fates[FATE_OUTSTANDING] += (made[r][p] - choices[r][p][i].next)
          + ((choices[r][p][i].pending != 0) ? 1 : 0) + ((choices[r][p][i].at_window != 0) ? 1 : 0);
      common = (i == 0) ? fates : common_fates(common, fates);
    end
    if (rest != FATE_OUTSTANDING) begin
      common[rest] += common[FATE_OUTSTANDING];
      common[FATE_OUTSTANDING] = 0;
    end
    count_fates(r, p, common);
    if (accounted[r][p] != made[r][p]) fates_inconsistent++;
    choices[r][p].delete();
    flight[r][p].delete();
  endfunction

  // Steps still in flight or pending at the end of a run
  function void close_all();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) if (code_known[r][p]) close_fates(r, p, FATE_OUTSTANDING);
    end
  endfunction

  function int unsigned fates_total();
    int unsigned total = 0;
    for (int f = 0; f < NUM_FATES; f++) total += fate_count[f];
    return total;
  endfunction

  // WINDOWS
  // At the grant, every choice with every step that may be pending in the
  // window cycle gives the moves the window can make. A step that arrives in
  // the grant cycle is pending from the window cycle and is applied, and one
  // that arrives in the window cycle stays pending (Specification,
  // PHY-update window). A controller-update window is not timed to the cycle
  // there, so a step pending from the cycle after it may go either way.
  function void window_opened(longint grant, bit controller);
    longint reach = controller ? grant + 2 : grant + 1;
    if (window_open) window_closed();
    window_open  = 1'b1;
    window_grant = grant;
    if (!following) return;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        inband_choice_t after[$];
        moved[r][p] = 0;
        if (!code_known[r][p]) continue;
        foreach (choices[r][p][i]) begin
          inband_choice_t choice = choices[r][p][i];
          int first = (flight[r][p].size() == 0) ? choice.next : flight[r][p][0].number;
          int index = choice.next - first;
          forever begin
            inband_choice_t next = choice;
            next.pending = 0;
            next.next = first + index;
            next.allowed = window_moves(r, p, choice.pending);
            next.at_window = choice.pending;
            after.push_back(next);
            if (index >= flight[r][p].size() || flight[r][p][index].first > reach) break;
            choice = fold(choice, flight[r][p][index].direction);
            index++;
          end
        end
        window_note[r][p] = grant_note(r, p);
        probe(r, p, grant);
        choices[r][p] = after;
        merge(r, p);
      end
    end
  endfunction

  // A code with nothing pending and one step on its way, which the window
  // would apply, shows by its move when the step became pending
  function void probe(int r, int p, longint grant);
    longint age;
    probe_age[r][p] = -1;
    if (choices[r][p].size() != 1 || choices[r][p][0].pending != 0 || flight[r][p].size() != 1)
      return;
    age = grant - (flight[r][p][0].first - 7);
    if (age < 1 || age > 15) return;
    if (window_moves(r, p, flight[r][p][0].direction) != ((flight[r][p][0].direction > 0) ?
                                                          3'b100 : 3'b001))
      return;
    probe_age[r][p] = age;
    probe_direction[r][p] = flight[r][p][0].direction;
  endfunction

  function string grant_note(int r, int p);
    string note = "";
    foreach (choices[r][p][i])
    note = {note, $sformatf(" pending %0d from step %0d,", choices[r][p][i].pending,
                            choices[r][p][i].next)};
    foreach (flight[r][p][i])
    note = {note, $sformatf(" step %0d %0d of the beat of cycle %0d,", flight[r][p][i].number,
                            flight[r][p][i].direction, flight[r][p][i].first - 7)};
    return $sformatf("%s code %0d, distances %0d and %0d with %0d steps since (%s)", note,
                     ref_.live_code[r][p], ref_.win_left[r][p], ref_.win_right[r][p],
                     ref_.win_steps[r][p], ref_.win_exact[r][p] ? "exact" : "within the jitter");
  endfunction

  // Moves a window can make of a pending value, with the drop rules
  function bit [2:0] window_moves(int r, int p, int pending);
    ref_model::step_drop_t drop;
    if (pending == 0) return 3'b010;
    drop = ref_.step_drop(r, p, pending);
    case (drop)
      ref_model::DROP_NO:  return (pending > 0) ? 3'b100 : 3'b001;
      ref_model::DROP_YES: return 3'b010;
      default:  return (pending > 0) ? 3'b110 : 3'b011;
    endcase
  endfunction

  function void code_moved(int r, int p, int direction);
    if (window_open) moved[r][p] += direction;
  endfunction

  // After the window, the choices that agree with the moves it made
  function void window_closed();
    if (!window_open) return;
    window_open = 1'b0;
    if (!following) return;
    windows_followed++;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        inband_choice_t kept[$];
        bit [2:0] seen;
        bit [2:0] any = '0;
        if (!code_known[r][p]) continue;
        if (probe_age[r][p] >= 0 && moved[r][p] == probe_direction[r][p])
          age_applied[probe_age[r][p]]++;
        else if (probe_age[r][p] >= 0 && moved[r][p] == 0) age_kept[probe_age[r][p]]++;
        if (abs_int(moved[r][p]) > 1) begin
          lose_code(r, p);
          continue;
        end
        seen = 3'b001 << (moved[r][p] + 1);
        foreach (choices[r][p][i]) any |= choices[r][p][i].allowed;
        foreach (choices[r][p][i]) begin
          inband_choice_t choice = choices[r][p][i];
          if ((choice.allowed & seen) == '0) continue;
          if (choice.at_window != 0) choice.fates[window_fate(choice.allowed, seen, any)] += 1;
          choice.allowed = 3'b111;
          choice.at_window = 0;
          kept.push_back(choice);
        end
        if (kept.size() == 0) begin
          tb_log::error($sformatf(
                        "read code rank %0d pin %0d moved %0d in the window of cycle %0d, its in-band filter allows%s (at the grant:%s)",
                        r, p, moved[r][p], window_grant, moves_text(any), window_note[r][p]));
          lose_code(r, p);
          continue;
        end
        if (moved[r][p] != 0 && any == seen) steps_exact++;
        else if (moved[r][p] != 0) steps_chosen++;
        choices[r][p] = kept;
        merge(r, p);
      end
    end
  endfunction

  // The fate of the step a choice had pending in a window with the moves
  // allowed by that choice, the move seen, and the moves of every choice
  static function inband_fate_e window_fate(bit [2:0] allowed, bit [2:0] seen, bit [2:0] any);
    if (seen == 3'b010) return (allowed == 3'b010) ? FATE_DROPPED : FATE_GUARD_DROPPED;
    if (allowed != seen) return FATE_GUARD_APPLIED;
    return (any == seen) ? FATE_EXACT : FATE_BAND;
  endfunction

  static function string moves_text(bit [2:0] moves);
    string text = "";
    if (moves[0]) text = {text, " down"};
    if (moves[1]) text = {text, " none"};
    if (moves[2]) text = {text, " up"};
    return (text == "") ? " nothing" : text;
  endfunction

  function void report();
    static string fate_text[NUM_FATES] = '{
        "applied as every choice predicted",
        "applied, arrival band undecided at the grant",
        "applied, guard band undecided",
        "met a pending step of its direction",
        "cancelled against a step before its window",
        "dropped at the guard band or code range as predicted",
        "dropped, guard band undecided",
        "fate differs between the choices left",
        "cleared by a switch, read commit, row load or reset",
        "made or outstanding while the code was not followed",
        "in flight or pending at the end"
    };
    int known = 0;
    for (int r = 0; r < build.num_ranks; r++)
    for (int p = 0; p < NUM_PINS; p++) if (code_known[r][p]) known++;
    $display("FOLLOW in-band steps made %0d, windows %0d, applied steps checked %0d exactly and %0d against a choice, codes still known %0d of %0d, codes lost %0d",
             steps_made, windows_followed, steps_exact, steps_chosen, known,
             build.num_ranks * NUM_PINS, codes_lost);
    for (int age = 1; age < 16; age++) begin
      if (age_applied[age] + age_kept[age] == 0) continue;
      $display("FOLLOW in-band lone steps %0d cycles from their beat to the grant: %0d applied, %0d kept pending",
               age, age_applied[age], age_kept[age]);
    end
    $display("FOLLOW in-band code steps %0d, in a class %0d, fates inconsistent %0d", code_steps,
             fates_total(), fates_inconsistent);
    for (int f = 0; f < NUM_FATES; f++)
    $display("FOLLOW in-band steps %-55s %0d", fate_text[f], fate_count[f]);
  endfunction
endclass
