// ENVIRONMENT

// A write frame waiting for its data
typedef struct {
  int rank;
  int bank;
  int column;
  bit fifo;    // write-training FIFO, not the array
} pending_write_t;

class tb_env;
  localparam int PROGRESS_CYCLES = 10_000;

  build_t build;
  virtual tb_apb_if apb_vif;
  virtual tb_dut_if vif;

  apb_agent apb;
  table_builder table_;
  dram_rank dram[MAX_RANKS];
  phy_model phy;
  ref_model ref_;
  scoreboard sb;
  ctrl_model ctrl;
  drift_model drift;  // tracking and set-point tests, null otherwise
  track_monitor monitor;
  eye_bank eyes;
  tb_coverage coverage;  // set by the testbench top

  longint cycle;
  longint watchdog_limit;
  string phase = "power-up";  // printed with the progress line
  pending_write_t pending_writes[NUM_CHANNELS][$];
  int step_points[int];  // points of a search entry and rank, index * MAX_RANKS + rank
  row_log_t write_rows[MAX_RANKS][$];  // rows of the predicted write eye, when exact
  bit write_rows_known;
  bit wvref_unknown;  // a passed write eye ran with jitter, its committed Vref is not predicted
  bit reset_release_pending;
  int core_reset_age;  // cycles since i_rst_n was last low
  bit kept_release;  // the next release ends a bus kept through a core reset
  bit dram_check_on_release = 1'b1;
  profile_cfg_t profiles[NUM_PROFILES];
  logic [15:0] rdc_pattern;
  logic [8:0] rdc_invert;
  longint start_cycle;
  longint end_cycle;
  bit last_trn_req;
  int unsigned live_writes;
  int last_error_count[NUM_PINS];
  eye_result_t replayed;  // the last read eye replayed on its bursts
  bit replay_exact;
  int unsigned eye_replays;
  int unsigned eye_replays_missed;

  function new(virtual tb_apb_if apb_vif, virtual tb_dut_if vif, build_t build);
    this.apb_vif = apb_vif;
    this.vif = vif;
    this.build = build;
    apb = new(apb_vif);
    table_ = new();
    foreach (dram[r]) dram[r] = new(r);
    phy  = new(vif, build);
    ref_ = new(build, phy);
    ref_.inband = new(vif, build, ref_);
    sb   = new(vif, build);
    sb.ref_ = ref_;
    ctrl = new(vif, build, phy, dram);
    foreach (profiles[p]) profiles[p] = reset_profile();
    rdc_pattern = 16'h5A3C;
    rdc_invert  = '0;
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 3_000_000;
    void'($value$plusargs("FINE_PASSES=%d", test_fine_passes));
    vif.rst_n = 1'b0;
    vif.aon_rst_n = 1'b0;
    vif.scan_mode = 1'b0;
    phy.idle_pins();
  endfunction

  // Drift, oscillators, per-set-point eyes and the tracking monitor
  function void attach_drift();
    drift = new(build, phy, dram);
    monitor = new(vif, build, sb, table_, ref_, drift);
    eyes = new(phy, ref_);
    phy.edges = drift;
    foreach (dram[r]) dram[r].oscillators = drift;
    ctrl.eyes = eyes;
    monitor.ctrl = ctrl;
  endfunction

  // CYCLE LOOP
  task run_cycles();
    phy_beat_t leaving[NUM_LANES];
    bit [NUM_LANES-1:0] valid;
    forever begin
      @(negedge vif.clk);
      cycle++;
      if (!vif.rst_n) core_reset_age = 0;
      else if (core_reset_age < 1000) core_reset_age++;

      if (drift != null) begin
        drift.step(cycle);
        monitor.step(cycle);
      end
      sb.live_fsp = ctrl.live_fsp;
      ref_.inband.cycle_step(cycle);
      sb.check_handshakes(cycle);
      sb.check_codes(cycle);
      if (vif.trn_valid != '0) begin
        sb.check_frame(cycle);
        dispatch_frames();
      end
      sb.check_strobes(cycle);
      data_strobes();
      if (last_trn_req && !vif.trn_req) bus_released();
      last_trn_req = vif.trn_req;
      ctrl.step(cycle);
      phy.drive(cycle, leaving, valid);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (valid[lane] && leaving[lane].live) sb.check_live(leaving[lane], lane);
      end
      // Progress is flushed, because a slow gate-level run would otherwise
      // keep it in the output buffer until the end.
      if (cycle % PROGRESS_CYCLES == 0) begin
        tb_log::info($sformatf("cycle %0d, %s", cycle, phase));
        $fflush;
      end
      if (cycle >= watchdog_limit) begin
        tb_log::error($sformatf("watchdog: %0d cycles, %s", cycle, phase));
        finish();
      end
    end
  endtask

  function void dispatch_frames();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!vif.trn_valid[channel]) continue;
      for (int r = 0; r < build.num_ranks; r++) begin
        if (vif.trn_cs[channel][r] != '0) begin
          dram_reply_t reply = dram[r].command(channel, vif.trn_ca[channel]);
          phy.sample_entry = sb.last_entry;
          ref_.dram_command(r, channel, vif.trn_ca[channel], reply.data[0][7:0]);
          case (reply.kind)
            DRAM_NONE: ;
            DRAM_ECHO: phy.echo_frame(r, channel, reply.frame);
            DRAM_LEVEL: phy.level_sample(r, channel);
            DRAM_WRITE, DRAM_WFF: begin
              pending_write_t item;
              item.rank   = r;
              item.bank   = reply.bank;
              item.column = reply.column;
              item.fifo   = (reply.kind == DRAM_WFF);
              pending_writes[channel].push_back(item);
            end
            default: phy.burst(cycle, r, channel, reply, 1'b0);
          endcase
        end
      end
    end
  endfunction

  // Raw-capture requests and the write data of the block's own writes
  function void data_strobes();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (vif.raw_req[lane] === 1'b1) phy.raw_capture(cycle, lane);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pending_write_t item;
      if (vif.wr_en[2*channel+:2] == '0) continue;
      if (pending_writes[channel].size() == 0) begin
        tb_log::error($sformatf("write data on channel %0d without a write frame", channel));
        continue;
      end
      item = pending_writes[channel].pop_front();
      for (int side = 0; side < 2; side++) begin
        int lane = 2 * channel + side;
        lane_data_t sampled;
        if (!vif.wr_en[lane]) continue;
        sampled = phy.write_sample(cycle, item.rank, lane, vif.wr_data[lane],
                                   dram[item.rank].write_vref(channel, side));
        if (item.fifo) dram[item.rank].fifo_push(channel, side, sampled);
        else dram[item.rank].store(channel, side, item.bank, item.column, sampled, sampled);
      end
    end
  endfunction

  // A controller write of random data at the live write codes. A later
  // controller read of the address expects the data as sent.
  function void live_write(int r, int channel, int bank, int column);
    dram_reply_t reply = dram[r].command(channel, lp5x_wr(bank, column));
    for (int side = 0; side < 2; side++) begin
      int lane = 2 * channel + side;
      lane_data_t sent;
      for (int word = 0; word < 4; word++) sent[32*word+:32] = $urandom;
      sent[LANE_BITS-1:128] = 16'($urandom);
      dram[r].store(channel, side, reply.bank, reply.column, phy.write_sample(
                    cycle, r, lane, sent, dram[r].write_vref(channel, side)), sent);
    end
    live_writes++;
  endfunction

  function void bus_released();
    end_cycle = cycle;
    if (core_reset_age < 4 || kept_release) begin
      sb.plan_active = 1'b0;
      kept_release = 1'b0;
      return;
    end
    sb.finish_plan("sequence end");
    if (dram_check_on_release) begin
      for (int r = 0; r < build.num_ranks; r++) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          tb_log::check(!dram[r].in_training(channel), $sformatf(
                        "bus released with rank %0d channel %0d in read training", r, channel));
        end
      end
    end
  endfunction

  // RESETS
  task power_up();
    vif.aon_rst_n = 1'b0;
    vif.rst_n = 1'b0;
    fork
      run_cycles();
    join_none
    fork
      apb.reset(8);
      repeat (24) @(negedge vif.clk);
    join
    vif.aon_rst_n = 1'b1;
    vif.rst_n = 1'b1;
    sb.core_reset();
    repeat (16) @(negedge vif.clk);
  endtask

  // Core reset alone. Firmware reinitializes the DRAM afterwards. A bus
  // request up in the reset's first cycle is kept through it, and the run
  // it belonged to ends without its plan.
  task core_reset(int cycles = 24);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    if (vif.trn_req) kept_release = 1'b1;
    ctrl.core_reset();
    ref_.core_reset();
    // RDC_CFG and the profiles are back at their reset values
    rdc_pattern = 16'h5A3C;
    rdc_invert  = '0;
    foreach (profiles[p]) profiles[p] = reset_profile();
    foreach (phy.write_trained[r, lane]) phy.write_trained[r][lane] = 1'b0;
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    sb.core_reset();
    foreach (dram[r]) dram[r].power_up();
    foreach (pending_writes[channel]) pending_writes[channel].delete();
    foreach (phy.feedback[lane]) phy.feedback[lane].delete();
  endtask

  task wait_cycles(int cycles);
    repeat (cycles) @(negedge vif.clk);
  endtask

  // CONFIGURATION
  task program_profile(int index, profile_cfg_t profile);
    profiles[index] = profile;
    for (int word = 0; word < 4; word++) begin
      apb.write_ok(12'(REG_PROFILE0 + 16 * index + 4 * word), profile_word(profile, word));
    end
  endtask

  task program_rdc(logic [15:0] pattern, logic [8:0] invert);
    rdc_pattern = pattern;
    rdc_invert  = invert;
    apb.write_ok(REG_RDC_CFG, {7'b0, invert, pattern});
  endtask

  task init_block();
    apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    program_fine_passes(test_fine_passes);
    table_.clear();
    table_.load(apb, 1'b0);
  endtask

  // Fine passes of every profile, the other fields unchanged
  task program_fine_passes(int passes);
    foreach (profiles[index]) begin
      profiles[index].fine_passes = passes;
      apb.write_ok(12'(REG_PROFILE0 + 16 * index + 12), profile_word(profiles[index], 3));
    end
  endtask

  // FRAME PLAN
  // Expected frames of a sequence from its table, given the outcome of
  // every read-eye entry. A read-eye entry may stop early when it can be aborted.
  function void plan_entry_frames(int index, ref frame_item_t items[$], input int only_rank = -1);
    tbl_entry_t entry = table_.entries[index];
    bit [NUM_CHANNELS-1:0] channels = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      channels[channel] = entry.lane_mask[2*channel] || entry.lane_mask[2*channel+1];
    end
    for (int r = 0; r < build.num_ranks; r++) begin
      frame_item_t item;
      if (!entry.rank_mask[r] || (only_rank >= 0 && r != only_rank)) continue;
      item.channels = channels;
      item.rank = r;
      item.cs = entry.cs_ck;
      item.entry = index;
      item.min_count = 1;
      item.max_count = 1;
      item.wait_after = entry.wait_cyc;
      item.strobe = STROBE_NONE;
      item.data_lat = 0;
      item.step_frame = 1'b0;
      item.ignore = '0;
      if (wvref_unknown && entry.op_src inside {OP_WVREF_LO, OP_WVREF_HI}) item.ignore = entry.aux;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        item.frame[channel] = entry.frame;
        if (entry.op_src != OP_NONE)
          item.frame[channel] = ref_model::deposit(
              entry.frame, entry.aux, ref_.operand(entry.op_src, channel, r)
          );
      end
      items.push_back(item);
    end
  endfunction

  function void plan_subsequence(int index, ref frame_item_t items[$]);
    for (int count = 0; count < TBL_DEPTH && index < TBL_DEPTH; count++, index++) begin
      case (table_.entries[index].kind)
        STEP_END: return;
        STEP_CMD, STEP_MRR: plan_entry_frames(index, items);
        default: ;
      endcase
    end
  endfunction

  // Frames of one rank of a search step. The number of points comes from
  // step_points when the reference knows it, otherwise any number of point
  // frames is accepted.
  function void plan_search_frames(int index, int r, bit abortable, ref frame_item_t items[$]);
    tbl_entry_t entry = table_.entries[index];
    int bursts = (entry.bursts == 0) ? 1 : entry.bursts;
    int key = index * MAX_RANKS + r;
    // The counts are kept for the level steps only, so a read eye placed
    // later at the same entry must not pick up a stale one.
    bit counted = entry.kind inside {STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT};
    int points = (counted && step_points.exists(key)) ? step_points[key] : -1;
    frame_item_t reads[$];
    plan_entry_frames(index, reads, r);
    foreach (reads[i]) begin
      frame_item_t item = reads[i];
      item.wait_after = -1;
      item.step_frame = 1'b1;
      item.data_lat = entry.data_lat;
      item.strobe = (entry.kind inside {STEP_CA_TRAIN, STEP_WCK_LVL}) ? STROBE_RAW : STROBE_NONE;
      if (entry.kind == STEP_CA_TRAIN) begin
        // one item per burst, the address pattern restarts at every point
        int count = (points < 0) ? 128 : points;
        for (int point = 0; point < count; point++) begin
          for (int burst = 0; burst < bursts; burst++) begin
            frame_item_t one = item;
            foreach (one.frame[channel]) one.frame[channel] = ref_model::address_frame(burst);
            one.min_count = (abortable || points < 0) ? 0 : 1;
            one.max_count = 1;
            items.push_back(one);
          end
        end
      end else begin
        item.min_count = abortable ? 0 : ((points < 0) ? 1 : points * bursts);
        item.max_count = (points < 0) ? -1 : points * bursts;
        items.push_back(item);
      end
    end
  endfunction

  // Frames of one Vref-set run for rank r. A row Vref below 0 is not known.
  function void plan_vref_set(int r, int vref[NUM_LANES], int optional, ref frame_item_t items[$]);
    int index = profiles[table_.entries[write_entry].profile].vref_set_entry;
    for (int count = 0; count < TBL_DEPTH && index < TBL_DEPTH; count++, index++) begin
      tbl_entry_t  entry = table_.entries[index];
      frame_item_t item;
      if (!(entry.kind inside {STEP_CMD, STEP_MRR})) return;
      item.rank = r;
      item.cs = entry.cs_ck;
      item.entry = index;
      item.min_count = optional ? 0 : 1;
      item.max_count = 1;
      item.wait_after = entry.wait_cyc;
      item.strobe = STROBE_NONE;
      item.data_lat = 0;
      item.step_frame = 1'b0;
      item.ignore = '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        int lane = 2 * channel + ((entry.op_src == OP_TRIAL_WV_HI) ? 1 : 0);
        item.channels[channel] = entry.lane_mask[2*channel] || entry.lane_mask[2*channel+1];
        item.frame[channel] = entry.frame;
        if (entry.op_src inside {OP_TRIAL_WV_LO, OP_TRIAL_WV_HI}) begin
          if (vref[lane] < 0) item.ignore = entry.aux;
          else item.frame[channel] = ref_model::deposit(entry.frame, entry.aux, vref[lane]);
        end else if (entry.op_src != OP_NONE) begin
          item.frame[channel] =
              ref_model::deposit(entry.frame, entry.aux, ref_.operand(entry.op_src, channel, r));
        end
      end
      items.push_back(item);
    end
  endfunction

  // Frames of one rank of a write-eye step: per row a Vref-set run, then per
  // point the write frames and the read frames
  int write_entry;
  function void plan_write_eye(int index, int r, bit abortable, ref frame_item_t items[$]);
    tbl_entry_t entry = table_.entries[index];
    profile_cfg_t profile = profiles[entry.profile];
    int bursts = (entry.bursts == 0) ? 1 : entry.bursts;
    frame_item_t frames[$];
    frame_item_t writes;
    frame_item_t reads;
    row_log_t rows[$];
    bit exact = write_rows_known && !abortable;
    write_entry = index;
    plan_entry_frames(index, frames, r);
    if (frames.size() == 0) return;
    reads = frames[0];
    reads.wait_after = -1;
    reads.step_frame = 1'b1;
    reads.strobe = STROBE_NONE;
    reads.ignore = '0;
    writes = reads;
    foreach (writes.frame[channel]) writes.frame[channel] = entry.aux;
    writes.strobe = STROBE_WRITE;
    writes.data_lat = entry.data_lat;
    writes.wait_after = entry.data_lat + 1 + entry.wait_cyc;
    if (exact) begin
      rows = write_rows[r];
      writes.min_count = bursts;
      reads.min_count = bursts;
      writes.max_count = bursts;
      reads.max_count = bursts;
    end else begin
      int row_count = profile.vref_count + 2 * profile.vref_step + 1;
      int fine_span = profile.delay_step + 2 * (profile.delay_step / 2);
      for (int row = 0; row < row_count; row++) begin
        row_log_t one;
        foreach (one.vref[lane]) one.vref[lane] = -1;
        one.points = 2 * max_int(profile.delay_count, profile.delay_step) + 2;
        // the last row stands for the fine delay passes
        if (row == row_count - 1)
          one.points = max_int(one.points, 2 * (1 << profile.fine_passes) * fine_span + 2);
        rows.push_back(one);
      end
      writes.min_count = 0;
      reads.min_count  = 0;
      writes.max_count = -1;
      reads.max_count  = -1;
    end
    foreach (rows[row]) begin
      if (rows[row].points == 0) continue;
      plan_vref_set(r, rows[row].vref, !exact, items);
      for (int point = 0; point < rows[row].points; point++) begin
        items.push_back(writes);
        items.push_back(reads);
      end
    end
  endfunction

  // eye_ranks: per read-eye entry, the ranks that issue reads
  function void plan_sequence(int start, int eye_ranks[int], int stop_after_eye[int], bit abortable,
                              ref frame_item_t items[$]);
    bit stop = 1'b0;
    items.delete();
    wvref_unknown = 1'b0;
    for (int index = start; index < TBL_DEPTH && !stop; index++) begin
      tbl_entry_t entry = table_.entries[index];
      case (entry.kind)
        STEP_END: stop = 1'b1;
        STEP_CMD, STEP_MRR: plan_entry_frames(index, items);
        STEP_WAIT: ;
        STEP_RD_EYE, STEP_CA_TRAIN, STEP_WCK_LVL, STEP_GATE, STEP_RD_LAT, STEP_WR_EYE: begin
          for (int r = 0; r < build.num_ranks; r++) begin
            if (!eye_ranks[index][r]) continue;
            if (entry.kind == STEP_WR_EYE) plan_write_eye(index, r, abortable, items);
            else plan_search_frames(index, r, abortable, items);
          end
          if (entry.kind == STEP_WR_EYE) begin
            ref_.op_override = 1'b0;
            wvref_unknown = phy.jitter != 0 && !abortable &&
                !(stop_after_eye.exists(index) && stop_after_eye[index]);
          end
          plan_subsequence(entry.exit_idx, items);
          if (stop_after_eye.exists(index) && stop_after_eye[index]) stop = 1'b1;
        end
        default: stop = 1'b1;
      endcase
    end
    wvref_unknown = 1'b0;
    ref_.op_override = 1'b0;
  endfunction

  // SEQUENCES
  task start_sequence(int start_entry);
    phy.eye_samples.delete();
    phy.keep_eye_samples = 1'b1;
    replay_exact = 1'b0;
    apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(start_entry)});
    apb.write_ok(REG_INTR_STATE, 32'h1F);
    control(32'h1);
  endtask

  // START and RESUME are ignored while low power is acknowledged, so the
  // controller holds off its low-power requests around the write.
  task control(logic [31:0] command);
    int lp_interval = ctrl.lp_interval;
    ctrl.lp_interval = 0;
    ctrl.lp_timer = -1;
    while (vif.lp_req || vif.lp_ack || vif.ctrlupd_req) @(negedge vif.clk);
    start_cycle = cycle;
    apb.write_ok(REG_CTRL, command);
    ctrl.lp_interval = lp_interval;
    ctrl.lp_timer = ctrl.next_interval(lp_interval);
  endtask

  // Waits for SEQ_DONE or SEQ_ERROR on o_intr and for the bus to be handed back
  task wait_sequence_end(output bit done, output bit failed, input longint timeout = 500_000);
    longint limit = cycle + timeout;
    done   = 1'b0;
    failed = 1'b0;
    while (cycle < limit && !vif.intr[INTR_SEQ_DONE] && !vif.intr[INTR_SEQ_ERROR])
      @(negedge vif.clk);
    done   = vif.intr[INTR_SEQ_DONE];
    failed = vif.intr[INTR_SEQ_ERROR];
    if (!done && !failed) begin
      tb_log::error($sformatf("sequence did not end within %0d cycles", timeout));
      return;
    end
    while (cycle < limit && (vif.trn_req || vif.trn_gnt)) @(negedge vif.clk);
    tb_log::check(!vif.trn_req && !vif.trn_gnt, "bus still held after the sequence ended");
    wait_cycles(4);
  endtask

  task read_status(output logic [31:0] status);
    apb.read_ok(REG_STATUS, status);
  endtask

  // RESULTS
  // Reads the RES registers of every pin of the lanes and ranks and compares
  // them with the reference result and with the code ports.
  task check_eye_results(eye_result_t predicted, int rank_mask, int lane_mask, bit check_counts);
    logic [31:0] value;
    eye_result_t expected = predicted;
    bit exact = phy.jitter == 0;
    if (!exact) begin
      replay_eye(predicted);
      exact = replay_exact;
      if (exact) expected = replayed;
    end
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!rank_mask[r] || !expected.committed[r]) continue;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int dut_vref;
        if (!lane_mask[lane]) continue;
        apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(lane * PINS_PER_LANE)});
        apb.read_ok(REG_RES_LANE, value);
        dut_vref = value[6:0];
        tb_log::check(dut_vref == vif.rd_vref[r][lane], $sformatf(
                      "RES_LANE read Vref %0d differs from o_rd_vref %0d (rank %0d lane %0d)",
                      dut_vref,
                      vif.rd_vref[r][lane],
                      r,
                      lane
                      ));
        check_vref(expected, r, lane, dut_vref, exact);
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          check_pin(expected, r, lane, pin, dut_vref, check_counts, exact);
        end
      end
    end

    // lanes outside the mask that share an addressed channel, compared at
    // their live codes
    if (!check_counts || !exact) return;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_mask[lane] || !lane_mask[lane^1]) continue;
      for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
        apb.write_ok(REG_RES_SEL, {23'b0, 1'(rand_range(0, build.num_ranks - 1)), 1'b0, 7'(pin)});
        apb.read_ok(REG_RES_ERRCNT, value);
        tb_log::check(value[15:0] == 16'(min_int(expected.error_count[pin], 65535)), $sformatf(
                      "pin %0d outside the lane mask: error count %0d, reference %0d",
                      pin,
                      value[15:0],
                      expected.error_count[pin]
                      ));
      end
    end
  endtask

  task check_vref(eye_result_t expected, int r, int lane, int dut_vref, bit exact);
    if (exact) begin
      tb_log::check(dut_vref == expected.vref[r][lane], $sformatf(
                    "rank %0d lane %0d read Vref %0d, reference %0d",
                    r,
                    lane,
                    dut_vref,
                    expected.vref[r][lane]
                    ));
    end else begin
      int score = ref_.score_at(r, lane, dut_vref);
      // jitter can cost a row one coarse point at each end
      tb_log::check(score >= expected.score[r][lane] - 2, $sformatf(
                    "rank %0d lane %0d read Vref %0d scores %0d, reference Vref %0d scores %0d",
                    r,
                    lane,
                    dut_vref,
                    score,
                    expected.vref[r][lane],
                    expected.score[r][lane]
                    ));
    end
  endtask

  // Without a replay, jitter can move each edge of the jitter-free eye
  task check_pin(eye_result_t expected, int r, int lane, int pin, int dut_vref, bit check_counts,
                 bit exact);
    logic [31:0] code_word;
    logic [31:0] window;
    logic [31:0] count;
    int index = lane * PINS_PER_LANE + pin;
    int code;
    int tolerance = exact ? 0 : 2;
    int margin_tolerance = exact ? 0 : 2 + phy.jitter;
    int left_margin;
    int right_margin;
    int want_left;
    int want_right;
    bit margin_ok;

    apb.write_ok(REG_RES_SEL, {23'b0, 1'(r), 1'b0, 7'(index)});
    apb.read_ok(REG_RES_CODE, code_word);
    apb.read_ok(REG_RES_RD_WIN, window);
    code = code_word[9:0];
    tb_log::check(code == vif.rd_code[r][index], $sformatf(
                  "RES_CODE %0d differs from o_rd_code %0d (rank %0d pin %0d)",
                  code,
                  vif.rd_code[r][index],
                  r,
                  index
                  ));
    tb_log::check(abs_int(code - expected.code[r][index]) <= tolerance, $sformatf(
                  "rank %0d pin %0d read code %0d, reference %0d (true center %0d)",
                  r,
                  index,
                  code,
                  expected.code[r][index],
                  phy.center[r][index]
                  ));
    tb_log::check(window[24] == expected.two_region[r][index], $sformatf(
                  "rank %0d pin %0d two-region flag %0b, reference %0b",
                  r,
                  index,
                  window[24],
                  expected.two_region[r][index]
                  ));
    left_margin  = window[6:0];
    right_margin = window[14:8];
    tb_log::check(window[22:16] == min_int(left_margin, right_margin), $sformatf(
                  "rank %0d pin %0d smaller margin %0d of %0d and %0d",
                  r,
                  index,
                  window[22:16],
                  left_margin,
                  right_margin
                  ));
    if (dut_vref == expected.vref[r][lane]) begin
      want_left = clamp_int(code - expected.left[r][index], 0, 127);
      want_right = clamp_int(expected.right[r][index] - code, 0, 127);
      margin_ok = abs_int(left_margin - want_left) <= margin_tolerance &&
          abs_int(right_margin - want_right) <= margin_tolerance;
      tb_log::check(margin_ok, $sformatf(
                    "rank %0d pin %0d margins %0d/%0d, reference %0d/%0d",
                    r,
                    index,
                    left_margin,
                    right_margin,
                    want_left,
                    want_right
                    ));
    end
    apb.read_ok(REG_RES_ERRCNT, count);
    if (check_counts && exact) begin
      tb_log::check(count[15:0] == 16'(min_int(expected.error_count[index], 65535)), $sformatf(
                    "rank %0d pin %0d error count %0d, reference %0d, previous sequence %0d",
                    r,
                    index,
                    count[15:0],
                    expected.error_count[index],
                    last_error_count[index]
                    ));
    end
    last_error_count[index] = count[15:0];
    if (coverage != null) coverage.sample_edge(expected.left[r][index], expected.right[r][index], ref_.profile);
  endtask

  // REPLAY
  // The read-eye entries of the sequence each replayed on their own bursts.
  // The last one that replays exactly is the step that was checked. Bursts
  // of an aborted and resumed step, or of a step the testbench started some
  // other way, leave no exact replay, and the jitter-free prediction is
  // checked within the jitter instead.
  task replay_eye(eye_result_t predicted);
    int entries[$];
    replay_exact = 1'b0;
    foreach (phy.eye_samples[i]) begin
      int entry = phy.eye_samples[i].entry;
      if (entry < 0 || entry >= TBL_DEPTH || table_.entries[entry].kind != STEP_RD_EYE) continue;
      if (!(entry inside {entries})) entries.push_back(entry);
    end
    foreach (entries[n]) begin
      lane_sample_t samples[$];
      eye_result_t result;
      bit exact;
      string why;
      foreach (phy.eye_samples[i]) begin
        if (phy.eye_samples[i].entry == entries[n]) samples.push_back(phy.eye_samples[i]);
      end
      result = ref_.replay_eye(predicted, samples, exact, why);
      if (!exact) begin
        tb_log::info($sformatf("replay of read-eye entry %0d: %s", entries[n], why));
        continue;
      end
      replay_exact = 1'b1;
      replayed = result;
    end
    if (replay_exact) eye_replays++;
    else eye_replays_missed++;
    tb_log::info($sformatf(
                 "read eye checked %s (%0d replays, %0d checked within the jitter)",
                 replay_exact ? "exactly against its replay" : "within the jitter",
                 eye_replays,
                 eye_replays_missed
                 ));
  endtask

  // After the results were checked, the committed codes at the ports become
  // the reference's live set, and the controller may read those lanes.
  function void adopt_codes(eye_result_t result, int lane_mask);
    for (int r = 0; r < build.num_ranks; r++) begin
      if (!result.committed[r]) continue;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (!lane_mask[lane]) continue;
        ctrl.trained[r][lane]   = 1'b1;
        ref_.live_vref[r][lane] = vif.rd_vref[r][lane];
        for (int pin = 0; pin < PINS_PER_LANE; pin++)
        ref_.live_code[r][lane*PINS_PER_LANE+pin] = vif.rd_code[r][lane*PINS_PER_LANE+pin];

        // A replay gives the windows the block measured
        if (replay_exact && replayed.rank_mask == result.rank_mask
            && replayed.lane_mask == result.lane_mask && replayed.committed[r]) begin
          for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
            sb.set_window(r, pin, replayed.left[r][pin], replayed.right[r][pin], 0);
            ref_.write_window(r, pin, replayed.left_margin[r][pin], replayed.right_margin[r][pin],
                              1'b1);
          end
          continue;
        end

        // The reference edges hold for the lane only at the reference's Vref
        if (vif.rd_vref[r][lane] != result.vref[r][lane]) continue;
        for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++) begin
          sb.set_window(r, pin, result.left[r][pin], result.right[r][pin],
                        (phy.jitter == 0) ? 0 : 2 + phy.jitter);
        end
      end
    end
  endfunction

  // END OF TEST
  function void finish();
    tb_log::info($sformatf(
                 "cycles %0d, checks %0d, errors %0d, frames %0d, live beats %0d, APB accesses %0d, read window checks %0d",
                 cycle,
                 tb_log::checks,
                 tb_log::errors,
                 sb.frames_seen,
                 sb.live_beats_checked,
                 apb.completed,
                 sb.window_checks
                 ));
    if (tb_log::errors == 0 && tb_log::checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endfunction
endclass
