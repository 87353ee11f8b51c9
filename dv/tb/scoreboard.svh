// SCOREBOARD

// One expected group of frames, the same command on a set of channels
typedef struct {
  bit [NUM_CHANNELS-1:0] channels;
  ca_frame_t frame[NUM_CHANNELS];
  int rank;
  logic [CS_W-1:0] cs;
  int min_count;
  int max_count;  // -1 for any number
  int wait_after;  // minimum frame spacing after it, -1 when not checked
  int entry;
  int strobe;  // STROBE_RAW or STROBE_WRITE follows each frame
  int data_lat;
  bit step_frame;  // a frame of a search step's point
  bit [CA_FRAME_W-1:0] ignore;  // frame bits not checked, an operand the plan cannot know
} frame_item_t;

localparam int STROBE_NONE = 0;
localparam int STROBE_RAW = 1;
localparam int STROBE_WRITE = 2;

class scoreboard;
  build_t build;
  virtual tb_dut_if vif;
  ref_model ref_;  // follows the applied tracking steps

  // codes seen at the ports
  code_t [MAX_RANKS-1:0][NUM_PINS-1:0] prev_rd_code;
  code_t [MAX_RANKS-1:0][NUM_PINS-1:0] prev_wr_code;
  vref_t [MAX_RANKS-1:0][NUM_LANES-1:0] prev_rd_vref;
  logic [MAX_RANKS*NUM_LANES*(2*CODE_W+RDLAT_W)+MAX_RANKS*NUM_CHANNELS*CODE_W-1:0] prev_other;
  int cycles_since_held;
  int cycles_since_reset;
  longint window_open_cycle;  // grant of the last update window
  bit codes_free;  // set by the tracking monitor during a switch or a restore
  bit window_changed;
  bit window_seen;  // a window while the bus is held whose steps the reference follows

  // last measured read window of every pin, known from a checked read commit
  bit win_known[MAX_RANKS][NUM_PINS];
  int win_left[MAX_RANKS][NUM_PINS];
  int win_right[MAX_RANKS][NUM_PINS];
  int win_slack[MAX_RANKS][NUM_PINS];  // reference edges are exact only without jitter
  bit win_pending;
  int unsigned window_checks;

  // handshakes
  bit prev_phyupd_req;
  bit prev_phyupd_ack;
  bit prev_ctrlupd_ack;
  bit prev_ctrlupd_req;
  bit prev_lp_req;
  bit prev_lp_ack;
  bit prev_trn_req;
  bit prev_trn_gnt;
  logic [1:0] prev_phyupd_type;
  int phyupd_grant_age;
  bit ctrlupd_seen_ack;  // acknowledge given to the current request
  int lp_low_cycles;
  int ctrlupd_ack_cycles;
  bit ctrlupd_switch;  // the acknowledged request names another FSP
  int live_fsp;  // the controller's live FSP, copied in by the environment each cycle
  int unsigned ctrlupd_acks;
  int unsigned phyupd_requests;
  longint trn_req_fall_cycle;
  longint trn_req_rise_cycle;
  bit retrain_at_release;  // RETRAIN level when o_trn_req last fell
  longint trn_gnt_fall_cycle;
  longint trn_gnt_rise_cycle;
  longint ctrlupd_ack_cycle;
  longint ctrlupd_ack_waiting_cycle;  // last acknowledge while o_trn_req waited for its grant

  // frames
  frame_item_t plan[$];
  int plan_index;
  int plan_count;
  bit plan_active;
  bit plan_subsequence;  // started by the block as a sub-sequence
  longint last_frame_cycle;
  int last_wait;
  int unsigned frames_seen;
  int unsigned frames_matched;
  int read_frames_in_step;
  int last_entry;  // entry of the last matched frame
  int reads_in_entry;  // read frames of that entry

  // write data and raw capture strobes, expected per cycle
  lane_mask_t expected_raw[longint];
  lane_mask_t expected_wr[longint];
  int unsigned raw_strobes_seen;
  int unsigned wr_strobes_seen;

  // live reads
  int unsigned live_beats_checked;
  int unsigned live_beats_bad;

  function new(virtual tb_dut_if vif, build_t build);
    this.vif   = vif;
    this.build = build;
    core_reset();
  endfunction

  function void core_reset();
    prev_rd_code = vif.rd_code;
    prev_wr_code = vif.wr_code;
    prev_rd_vref = vif.rd_vref;
    prev_other = other_codes();
    cycles_since_held = 1000;
    cycles_since_reset = 0;
    window_open_cycle = -100;
    prev_phyupd_req = 1'b0;
    prev_phyupd_ack = 1'b0;
    prev_ctrlupd_ack = 1'b0;
    prev_lp_ack = 1'b0;
    prev_trn_req = 1'b0;
    prev_trn_gnt = 1'b0;
    phyupd_grant_age = -1;
    ctrlupd_seen_ack = 1'b0;
    ctrlupd_ack_cycles = 0;
    ctrlupd_switch = 1'b0;
    live_fsp = 0;
    plan_active = 1'b0;
    last_entry = -1;
    reads_in_entry = 0;
    expected_raw.delete();
    expected_wr.delete();
    forget_windows();
    if (ref_ != null) ref_.inband.core_reset();
  endfunction

  // READ WINDOWS
  function void forget_windows();
    foreach (win_known[r, p]) win_known[r][p] = 1'b0;
  endfunction

  function void set_window(int r, int p, int left, int right, int slack);
    win_known[r][p] = 1'b1;
    win_left[r][p]  = left;
    win_right[r][p] = right;
    win_slack[r][p] = slack;
    win_pending = 1'b1;
  endfunction

  // Every applied read code lies inside the last measured window of its pin
  function void check_read_windows();
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int code = vif.rd_code[r][p];
        if (!win_known[r][p]) continue;
        window_checks++;
        if (code >= win_left[r][p] - win_slack[r][p] && code <= win_right[r][p] + win_slack[r][p])
          continue;
        tb_log::error($sformatf(
                      "rank %0d pin %0d applied read code %0d outside its last measured window %0d to %0d",
                      r,
                      p,
                      code,
                      win_left[r][p],
                      win_right[r][p]
                      ));
        // reported once until the next measurement
        win_known[r][p] = 1'b0;
      end
    end
    tb_log::checks++;
  endfunction

  function logic [MAX_RANKS*NUM_LANES*(2*CODE_W+RDLAT_W)+MAX_RANKS*NUM_CHANNELS*CODE_W-1:0] other_codes();
    return {vif.gate_code, vif.rd_lat, vif.wck_code, vif.ca_code};
  endfunction

  // COMMAND ORDER
  function void expect_frames(frame_item_t items[$], bit subsequence = 1'b0);
    if (plan_active && plan_index < plan.size())
      tb_log::error("a new frame plan replaces one that was not finished");
    plan = items;
    plan_index = 0;
    plan_count = 0;
    plan_active = 1'b1;
    plan_subsequence = subsequence;
    // a search step may measure new windows, known again once its result is checked
    foreach (items[i]) if (items[i].step_frame || items[i].max_count < 0) forget_windows();
    last_frame_cycle = -1000;
    last_wait = -1;
    read_frames_in_step = 0;
    last_entry = -1;
    reads_in_entry = 0;
  endfunction

  // A core reset can cut a sequence anywhere, so every group becomes optional
  function void relax_plan();
    foreach (plan[i]) plan[i].min_count = 0;
  endfunction

  // Called when the block releases the bus. Every item must be complete.
  function void finish_plan(string why);
    if (!plan_active) return;
    if (plan_index < plan.size() && plan_count >= plan[plan_index].min_count) begin
      plan_index++;
      plan_count = 0;
    end
    while (plan_index < plan.size() && plan[plan_index].min_count == 0) plan_index++;
    tb_log::check(plan_index >= plan.size(), $sformatf(
                  "%s: bus released with %0d expected frame group(s) missing, first of entry %0d",
                  why,
                  plan.size() - plan_index,
                  (plan_index < plan.size()) ? plan[plan_index].entry : -1
                  ));
    plan_active = 1'b0;
  endfunction

  function bit frame_matches(frame_item_t item, bit [NUM_CHANNELS-1:0] valid);
    if (valid != item.channels) return 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!item.channels[channel]) continue;
      if ((vif.trn_ca[channel] & ~item.ignore) !== (item.frame[channel] & ~item.ignore))
        return 1'b0;
      for (int r = 0; r < MAX_RANKS; r++) begin
        if (vif.trn_cs[channel][r] !== ((r == item.rank) ? item.cs : 2'b00)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function void check_frame(longint cycle);
    bit [NUM_CHANNELS-1:0] valid = vif.trn_valid;
    frames_seen++;
    tb_log::check(vif.trn_req === 1'b1 && vif.trn_gnt === 1'b1, $sformatf(
                  "frame on channels %b while the bus is not held", valid));
    tb_log::check(vif.ctrlupd_ack !== 1'b1, $sformatf(
                  "frame on channels %b while o_ctrlupd_ack is high", valid));
    if (!plan_active) begin
      tb_log::error($sformatf("unexpected frame 0x%07h on channels %b", vif.trn_ca[0], valid));
      return;
    end
    forever begin
      if (plan_index >= plan.size()) begin
        tb_log::error($sformatf(
                      "frame 0x%07h on channels %b after the expected sequence ended",
                      vif.trn_ca[first_channel(
                          valid
                      )],
                      valid
                      ));
        return;
      end
      if (frame_matches(
              plan[plan_index], valid
          ) && (plan[plan_index].max_count < 0 || plan_count < plan[plan_index].max_count)) begin
        if (plan_count == 0 && last_wait >= 0) begin
          tb_log::check(cycle - last_frame_cycle >= last_wait + 1, $sformatf(
                        "entry %0d frame %0d cycles after the previous one, wait is %0d",
                        plan[plan_index].entry,
                        cycle - last_frame_cycle,
                        last_wait
                        ));
        end
        plan_count++;
        frames_matched++;
        expect_strobes(cycle, plan[plan_index]);
        if (plan[plan_index].entry != last_entry) reads_in_entry = 0;
        last_entry = plan[plan_index].entry;
        if (plan[plan_index].max_count < 0 || plan[plan_index].step_frame) begin
          read_frames_in_step++;
          reads_in_entry++;
        end
        last_frame_cycle = cycle;
        last_wait = plan[plan_index].wait_after;
        return;
      end
      if (plan_count >= plan[plan_index].min_count) begin
        plan_index++;
        plan_count = 0;
        continue;
      end
      tb_log::error($sformatf(
                    "frame 0x%07h cs %b on channels %b, expected entry %0d rank %0d frame 0x%07h on %b (%0d of at least %0d seen)",
                    vif.trn_ca[first_channel(
                        valid
                    )],
                    vif.trn_cs[first_channel(
                        valid
                    )],
                    valid,
                    plan[plan_index].entry,
                    plan[plan_index].rank,
                    plan[plan_index].frame[first_channel(
                        plan[plan_index].channels
                    )],
                    plan[plan_index].channels,
                    plan_count,
                    plan[plan_index].min_count
                    ));
      plan_active = 1'b0;
      return;
    end
  endfunction

  // STROBES
  function void expect_strobes(longint cycle, frame_item_t item);
    lane_mask_t lanes = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (item.channels[channel]) lanes[2*channel+:2] = 2'b11;
    end
    if (item.strobe == STROBE_RAW) begin
      if (!expected_raw.exists(cycle + item.data_lat)) expected_raw[cycle+item.data_lat] = '0;
      expected_raw[cycle+item.data_lat] |= lanes;
    end else if (item.strobe == STROBE_WRITE) begin
      if (!expected_wr.exists(cycle + item.data_lat + 1)) expected_wr[cycle+item.data_lat+1] = '0;
      expected_wr[cycle+item.data_lat+1] |= lanes;
    end
  endfunction

  // o_raw_req and o_wr_en are high exactly in the cycles that frames asked for
  function void check_strobes(longint cycle);
    lane_mask_t want_raw = expected_raw.exists(cycle) ? expected_raw[cycle] : '0;
    lane_mask_t want_wr = expected_wr.exists(cycle) ? expected_wr[cycle] : '0;
    if (!vif.rst_n) begin
      expected_raw.delete();
      expected_wr.delete();
      return;
    end
    if (cycles_since_reset > 4) begin
      tb_log::check(vif.raw_req === want_raw, $sformatf(
                    "o_raw_req %b, expected %b from the frames", vif.raw_req, want_raw));
      tb_log::check(vif.wr_en === want_wr, $sformatf(
                    "o_wr_en %b, expected %b from the frames", vif.wr_en, want_wr));
    end
    if (vif.raw_req != '0) raw_strobes_seen++;
    if (vif.wr_en != '0) wr_strobes_seen++;
    expected_raw.delete(cycle);
    expected_wr.delete(cycle);
  endfunction

  static function int first_channel(bit [NUM_CHANNELS-1:0] channels);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) if (channels[channel]) return channel;
    return 0;
  endfunction

  // CODE CHANGES
  function void check_codes(longint cycle);
    bit held = vif.trn_req && vif.trn_gnt;
    bit rd_changed = (vif.rd_code != prev_rd_code) || (vif.rd_vref != prev_rd_vref);
    bit vref_changed = (vif.rd_vref != prev_rd_vref);
    bit wr_changed = (vif.wr_code != prev_wr_code);
    bit other_changed = (other_codes() != prev_other);
    bit in_window = cycle - window_open_cycle <= 5 && cycle > window_open_cycle;

    if (held) cycles_since_held = 0;
    else if (cycles_since_held < 1000) cycles_since_held++;
    if (!vif.rst_n) cycles_since_reset = 0;
    else if (cycles_since_reset < 1000) cycles_since_reset++;

    if (rd_changed && !build.per_bit_deskew && vif.rst_n && cycles_since_reset > 4)
      check_lane_codes();
    if ((rd_changed || wr_changed || other_changed) && cycles_since_reset > 4) begin
      if (cycles_since_held <= 3 && !(window_seen && in_window)) begin
        // Trial codes and commits while the bus is held. A window here can
        // step a code out of sight, so the reference stops following them.
        if (in_window && ref_ != null) ref_.steps_hidden();
      end else if (codes_free) begin
        // a set-point switch or a restore, checked by the tests that make them
      end else if (in_window) begin
        tb_log::check(!window_changed, "codes changed in two cycles of one update window");
        window_changed = 1'b1;
        check_single_steps();
        follow_steps();
        // tracking keeps pending steps for read and write codes only
        tb_log::check(!vref_changed && !other_changed, $sformatf(
                      "read Vref %0b or gate, latency, WCK or CA code %0b changed in an update window",
                      vref_changed,
                      other_changed
                      ));
      end else begin
        tb_log::error($sformatf(
                      "code port changed outside a window and without the bus (read %0b write %0b other %0b)",
                      rd_changed,
                      wr_changed,
                      other_changed
                      ));
        report_first_change();
      end
    end
    if (codes_free || !vif.rst_n) forget_windows();
    else if ((rd_changed || win_pending) && cycles_since_held > 3 && cycles_since_reset > 4) begin
      check_read_windows();
      win_pending = 1'b0;
    end
    prev_rd_code = vif.rd_code;
    prev_wr_code = vif.wr_code;
    prev_rd_vref = vif.rd_vref;
    prev_other   = other_codes();
  endfunction

  // Without per-bit deskew every pin of a lane shows the lane's code
  function void check_lane_codes();
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        int first = (pin / PINS_PER_LANE) * PINS_PER_LANE;
        if (vif.rd_code[r][pin] != vif.rd_code[r][first] || vif.wr_code[r][pin] != vif.wr_code[r][first]) begin
          tb_log::error($sformatf(
                        "rank %0d pin %0d code differs from pin %0d of its lane without per-bit deskew",
                        r,
                        pin,
                        first
                        ));
          return;
        end
      end
    end
  endfunction

  function void check_single_steps();
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        tb_log::check(abs_int(int'(vif.rd_code[r][pin]) - int'(prev_rd_code[r][pin])) <= 1,
                      $sformatf(
                      "read code rank %0d pin %0d moved %0d to %0d in one window",
                      r,
                      pin,
                      prev_rd_code[r][pin],
                      vif.rd_code[r][pin]
                      ));
        tb_log::check(abs_int(int'(vif.wr_code[r][pin]) - int'(prev_wr_code[r][pin])) <= 1,
                      $sformatf(
                      "write code rank %0d pin %0d moved %0d to %0d in one window",
                      r,
                      pin,
                      prev_wr_code[r][pin],
                      vif.wr_code[r][pin]
                      ));
      end
    end
  endfunction

  // Applied steps against the reference's oscillators, which follow them
  function void follow_steps();
    if (ref_ == null) return;
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        int read_step = int'(vif.rd_code[r][pin]) - int'(prev_rd_code[r][pin]);
        int write_step = int'(vif.wr_code[r][pin]) - int'(prev_wr_code[r][pin]);
        string why;
        if (abs_int(read_step) == 1) begin
          ref_.inband.code_moved(r, pin, read_step);
          why = ref_.tracking_step(1'b0, r, pin, read_step);
          if (why != "") tb_log::error(why);
        end
        if (abs_int(write_step) == 1) begin
          why = ref_.tracking_step(1'b1, r, pin, write_step);
          if (why != "") tb_log::error(why);
        end
      end
    end
    tb_log::checks++;
  endfunction

  function void report_first_change();
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (vif.rd_code[r][pin] != prev_rd_code[r][pin]) begin
          tb_log::info($sformatf(
                       "  first change: read code rank %0d pin %0d %0d -> %0d",
                       r,
                       pin,
                       prev_rd_code[r][pin],
                       vif.rd_code[r][pin]
                       ));
          return;
        end
      end
    end
  endfunction

  // HANDSHAKES
  function void check_handshakes(longint cycle);
    bit in_reset;

    // outputs are not defined until the synchronized reset has taken effect
    if (!vif.rst_n) cycles_since_reset = 0;
    in_reset = !vif.rst_n || cycles_since_reset <= 4;
    if (in_reset) begin
      prev_phyupd_req = vif.phyupd_req;
      prev_phyupd_ack = vif.phyupd_ack;
      prev_phyupd_type = vif.phyupd_type;
      prev_ctrlupd_ack = vif.ctrlupd_ack;
      prev_lp_ack = vif.lp_ack;
      prev_trn_req = vif.trn_req;
      prev_trn_gnt = vif.trn_gnt;
      // A request kept through the reset may be acknowledged in it, and
      // then drops after the block leaves reset
      phyupd_grant_age = (vif.phyupd_req && vif.phyupd_ack) ? 0 : -1;
      ctrlupd_seen_ack = 1'b0;
      ctrlupd_ack_cycles = 0;
      lp_low_cycles = 0;
      return;
    end

    if (ref_ != null) begin
      ref_.osc_cycle(cycle, vif.lp_req, vif.lp_ack, prev_trn_gnt && !vif.trn_gnt);
      if (prev_trn_gnt && !vif.trn_gnt) begin
        string why = ref_.remeasure_end(trn_req_fall_cycle, retrain_at_release);
        if (why != "") tb_log::error(why);
      end
    end

    // PHY update
    if (!in_reset) begin
      if (prev_phyupd_req && !vif.phyupd_req)
        tb_log::check(phyupd_grant_age >= 0, "o_phyupd_req dropped before its acknowledge");
      if (vif.phyupd_req && !prev_phyupd_req) begin
        phyupd_requests++;
        tb_log::check(!vif.phyupd_ack, "o_phyupd_req raised again before i_phyupd_ack dropped");
        tb_log::check(!vif.lp_ack, "o_phyupd_req raised while low power is acknowledged");
      end
      if (vif.phyupd_req && prev_phyupd_req)
        tb_log::check(vif.phyupd_type == prev_phyupd_type, "o_phyupd_type changed while requested");
    end
    if (vif.phyupd_ack && !prev_phyupd_ack) begin
      phyupd_grant_age = 0;
      window_open_cycle = cycle;
      window_changed = 1'b0;
      window_seen = 1'b0;
      if (ref_ != null) ref_.window_cycle = cycle + 1;
      if (ref_ != null) ref_.inband.window_opened(cycle, 1'b0);
      // Trial codes can hide the steps of a window while the bus is held,
      // unless every scan of a followed re-measure is over.
      if (cycles_since_held <= 3 && ref_ != null) begin
        if (ref_.window_visible()) begin
          window_seen = 1'b1;
          ref_.commit_window = cycle + 1;
        end
        else ref_.steps_hidden();
      end
    end else if (phyupd_grant_age >= 0) begin
      phyupd_grant_age++;
    end
    if (phyupd_grant_age > 0 && !in_reset)
      tb_log::check(!vif.phyupd_req || phyupd_grant_age <= 4,
                    "o_phyupd_req held more than 4 cycles after the grant");
    if (!vif.phyupd_req && !vif.phyupd_ack) phyupd_grant_age = -1;

    // controller update
    if (vif.ctrlupd_ack && !prev_ctrlupd_ack) begin
      ctrlupd_acks++;
      ctrlupd_ack_cycle = cycle;
      window_open_cycle = cycle;
      window_changed = 1'b0;
      window_seen = 1'b0;
      if (ref_ != null) ref_.window_cycle = cycle;
      tb_log::check(vif.ctrlupd_req === 1'b1, "o_ctrlupd_ack raised without a request");
      tb_log::check(!ctrlupd_seen_ack, "a second o_ctrlupd_ack for one request");
      // A grant that rises in the same cycle as the acknowledge was not yet
      // seen by the block, so only a grant seen one cycle earlier counts.
      if (vif.trn_gnt && prev_trn_gnt)
        tb_log::error($sformatf(
                      "o_ctrlupd_ack raised while the training bus is granted (o_trn_req %0b i_trn_gnt %0b)",
                      vif.trn_req,
                      vif.trn_gnt
                      ));
      if (vif.trn_req && !vif.trn_gnt) ctrlupd_ack_waiting_cycle = cycle;
      tb_log::check(!vif.phyupd_ack, "o_ctrlupd_ack raised inside a PHY-update window");
      tb_log::check(!vif.lp_ack, "o_ctrlupd_ack raised while low power is acknowledged");
      ctrlupd_seen_ack = 1'b1;
      ctrlupd_switch = int'(vif.ctrlupd_fsp) != live_fsp;
      if (ref_ != null && ctrlupd_switch) ref_.inband.switched();
      else if (ref_ != null) ref_.inband.window_opened(cycle, 1'b1);
    end
    if (vif.ctrlupd_ack) begin
      ctrlupd_ack_cycles++;
      // a switch holds it until the set-point store has finished
      if (ctrlupd_switch) begin
        if (ctrlupd_ack_cycles == 201)
          tb_log::error("o_ctrlupd_ack of a set-point switch held more than 200 cycles");
      end else if (ctrlupd_ack_cycles == 3 && !codes_free) begin
        tb_log::error("o_ctrlupd_ack held more than two cycles");
      end
    end else begin
      if (ctrlupd_ack_cycles > 0 && !codes_free && !ctrlupd_switch)
        tb_log::check(ctrlupd_ack_cycles == 2, $sformatf(
                      "o_ctrlupd_ack held %0d cycles (request %s when it dropped)",
                      ctrlupd_ack_cycles,
                      vif.ctrlupd_req ? "high" : "low"
                      ));
      ctrlupd_ack_cycles = 0;
    end
    if (!vif.ctrlupd_req) ctrlupd_seen_ack = 1'b0;
    if (ref_ != null && cycle == window_open_cycle + 6) begin
      string why = ref_.window_end(window_open_cycle);
      if (why != "") tb_log::error(why);
      ref_.inband.window_closed();
    end

    // low power
    if (vif.lp_ack && !prev_lp_ack && !in_reset) begin
      tb_log::check(vif.lp_req === 1'b1, "o_lp_ack raised without i_lp_req");
      tb_log::check(!vif.trn_req, "o_lp_ack raised while a training sequence holds the bus");
      tb_log::check(!vif.phyupd_req && !vif.phyupd_ack, "o_lp_ack raised during a PHY update");
      tb_log::check(!vif.ctrlupd_ack, "o_lp_ack raised during a controller update");
    end
    if (!vif.lp_req) lp_low_cycles++;
    else lp_low_cycles = 0;
    if (vif.lp_ack) tb_log::check(lp_low_cycles <= 2, "o_lp_ack held after i_lp_req dropped");
    if (vif.lp_ack && vif.trn_req && !prev_trn_req)
      tb_log::error("o_trn_req raised while low power is acknowledged");

    // training bus
    if (prev_trn_req && !vif.trn_req) begin
      trn_req_fall_cycle = cycle;
      retrain_at_release = vif.intr[INTR_RETRAIN];
      tb_log::check(vif.trn_gnt === 1'b1, "o_trn_req dropped before its grant");
    end
    if (!prev_trn_req && vif.trn_req) begin
      trn_req_rise_cycle = cycle;
      tb_log::check(!vif.trn_gnt, "o_trn_req raised while the grant of the last run is still high");
    end
    if (prev_trn_gnt && !vif.trn_gnt) trn_gnt_fall_cycle = cycle;
    if (!prev_trn_gnt && vif.trn_gnt) trn_gnt_rise_cycle = cycle;

    prev_phyupd_req = vif.phyupd_req;
    prev_phyupd_ack = vif.phyupd_ack;
    prev_phyupd_type = vif.phyupd_type;
    prev_ctrlupd_ack = vif.ctrlupd_ack;
    prev_lp_ack = vif.lp_ack;
    prev_trn_req = vif.trn_req;
    prev_trn_gnt = vif.trn_gnt;
  endfunction

  // LIVE READS
  function void check_live(phy_beat_t beat, int lane);
    live_beats_checked++;
    if (beat.data !== beat.expected) begin
      live_beats_bad++;
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
          if (beat.data[ui*PINS_PER_LANE+pin] !== beat.expected[ui*PINS_PER_LANE+pin]) begin
            tb_log::error($sformatf(
                          "live read rank %0d lane %0d pin %0d: wrong data (code %0d)",
                          beat.rank,
                          lane,
                          pin,
                          vif.rd_code[beat.rank][lane*PINS_PER_LANE+pin]
                          ));
            break;
          end
        end
      end
    end else begin
      tb_log::checks++;
    end
  endfunction
endclass
