// FUNCTIONAL COVERAGE

typedef enum {
  REL_LT,
  REL_EQ,
  REL_GT
} relation_e;

typedef enum {
  STATE_IDLE,
  STATE_TRAINING,
  STATE_TRACKING,
  STATE_SAVE,
  STATE_SWITCH,
  STATE_COLLAPSE_SAVE,
  STATE_RESTORE
} block_state_e;

typedef enum {
  DOMAIN_CORE,
  DOMAIN_APB,
  DOMAIN_AON
} reset_domain_e;

typedef enum {
  SLVERR_CORE_RESET,
  SLVERR_RESTORE,
  SLVERR_MISALIGNED,
  SLVERR_UNMAPPED,
  SLVERR_READ_ONLY,
  SLVERR_TABLE_BUSY,
  SLVERR_LOCKED,
  SLVERR_PIN_RANGE,
  SLVERR_UNEXPLAINED
} slverr_cause_e;

// Remeasure runs are read-eye entries, given their own kind value here
localparam int COVER_KIND_REMEASURE = 11;

function automatic relation_e relate(int value, int reference);
  if (value < reference) return REL_LT;
  if (value == reference) return REL_EQ;
  return REL_GT;
endfunction

class tb_coverage;
  virtual tb_cover_if probe;
  virtual tb_dut_if vif;
  virtual tb_apb_if apb_vif;
  table_builder table_;
  build_t build;
  bit started;

  // block state
  block_state_e state;
  block_state_e run_kind;
  block_state_e fsp_job;
  bit prev_busy;
  bit prev_fsp_busy;
  bit prev_sub_req;
  bit prev_save_req;
  bit prev_swap_req;
  bit prev_ret_save_req;
  bit remeasure_running;

  // resets and handshakes
  bit prev_rst_n;
  bit prev_presetn;
  bit prev_aon_rst_n;
  bit prev_phyupd_ack;
  bit prev_ctrlupd_req;
  bit prev_ctrlupd_ack;
  bit prev_lp_req;
  bit switch_open;
  bit switch_trained;
  longint switch_rise;
  longint cycle;

  // oscillator count bytes
  logic [7:0] count_low[MAX_RANKS][NUM_LANES];
  bit count_low_valid[MAX_RANKS][NUM_LANES];

  // core-side conditions seen during the current APB access
  bit core_reset_seen;
  bit restore_seen;
  bit busy_seen;
  int pclk_since_core_reset;

  // COVERGROUPS
  covergroup cfg_cg with function sample (
      int kind, int rank_mask, int lanes, int profile, int pattern, bit minimal
  );
    cp_kind: coverpoint kind {
      bins ca_train = {STEP_CA_TRAIN};
      bins wck_lvl = {STEP_WCK_LVL};
      bins gate = {STEP_GATE};
      bins rd_lat = {STEP_RD_LAT};
      bins rd_eye = {STEP_RD_EYE};
      bins wr_eye = {STEP_WR_EYE};
      bins remeasure = {COVER_KIND_REMEASURE};
    }
    cp_rank_mask: coverpoint rank_mask {bins rank0 = {1}; bins rank1 = {2}; bins both = {3};}
    cp_lanes: coverpoint lanes {
      bins one = {1}; bins some = {[2 : NUM_LANES - 1]}; bins all = {NUM_LANES};
    }
    cp_profile: coverpoint profile {bins profile[] = {[0 : NUM_PROFILES - 1]};}
    cp_pattern: coverpoint pattern {
      bins rdc = {PAT_RDC};
      bins prbs7 = {PAT_PRBS7};
      bins prbs15 = {PAT_PRBS15};
      bins prbs23 = {PAT_PRBS23};
      bins prbs31 = {PAT_PRBS31};
      bins walk1 = {PAT_WALK1};
      bins walk0 = {PAT_WALK0};
      bins fixed = {PAT_FIXED};
      bins address = {PAT_ADDRESS};
    }
    cp_build: coverpoint minimal {bins default_build = {0}; bins minimal_build = {1};}
    x_kind_rank: cross cp_kind, cp_rank_mask;
    x_kind_lanes: cross cp_kind, cp_lanes;
    x_kind_profile: cross cp_kind, cp_profile;
    x_kind_pattern: cross cp_kind, cp_pattern;
    x_kind_build: cross cp_kind, cp_build;
  endgroup

  // Trained window edges against the ends of the coarse sweep
  covergroup edge_cg with function sample (relation_e left, relation_e right);
    cp_left: coverpoint left {bins lt = {REL_LT}; bins eq = {REL_EQ}; bins gt = {REL_GT};}
    cp_right: coverpoint right {bins lt = {REL_LT}; bins eq = {REL_EQ}; bins gt = {REL_GT};}
    x_left_right: cross cp_left, cp_right;
  endgroup

  // Live distance toward the step against the guard band, at the step request.
  // A step is applied only from above the band, so lt and eq are the drops.
  covergroup track_cg with function sample (bit up, relation_e guard);
    cp_direction: coverpoint up {bins down = {0}; bins up = {1};}
    cp_guard: coverpoint guard {bins lt = {REL_LT}; bins eq = {REL_EQ}; bins gt = {REL_GT};}
    x_direction_guard: cross cp_direction, cp_guard;
  endgroup

  // The same for write steps
  covergroup track_wr_cg with function sample (bit up, relation_e guard);
    cp_direction: coverpoint up {bins down = {0}; bins up = {1};}
    cp_guard: coverpoint guard {bins lt = {REL_LT}; bins eq = {REL_EQ}; bins gt = {REL_GT};}
    x_direction_guard: cross cp_direction, cp_guard;
  endgroup

  // Distance of a completed count from its baseline against both thresholds
  covergroup osc_cg with function sample (relation_e step, relation_e retrain, bit below);
    cp_step: coverpoint step {bins lt = {REL_LT}; bins eq = {REL_EQ}; bins gt = {REL_GT};}
    cp_retrain: coverpoint retrain {bins lt = {REL_LT}; bins eq = {REL_EQ}; bins gt = {REL_GT};}
    cp_sign: coverpoint below {bins above = {0}; bins below = {1};}
    x_step_retrain: cross cp_step, cp_retrain;
    x_step_sign: cross cp_step, cp_sign;
  endgroup

  // Acknowledge cycles of a switch against the 200-cycle bound
  covergroup switch_cg with function sample (relation_e bound, bit trained);
    cp_bound: coverpoint bound {bins lt = {REL_LT}; bins eq = {REL_EQ}; bins gt = {REL_GT};}
    cp_target: coverpoint trained {bins untrained = {0}; bins trained = {1};}
    x_bound_target: cross cp_bound, cp_target;
  endgroup

  // What else is under way at a PHY-update grant
  covergroup grant_cg with function sample (bit ctrlupd, bit lp, bit borrow, bit remeasure);
    cp_ctrlupd: coverpoint ctrlupd {bins no = {0}; bins yes = {1};}
    cp_lp: coverpoint lp {bins no = {0}; bins yes = {1};}
    cp_borrow: coverpoint borrow {bins no = {0}; bins yes = {1};}
    cp_remeasure: coverpoint remeasure {bins no = {0}; bins yes = {1};}
  endgroup

  // PHY-update state when a controller update is raised
  covergroup ctrlupd_cg with function sample (int phyupd, bit switch_fsp);
    cp_phyupd: coverpoint phyupd {bins idle = {0}; bins requested = {1}; bins open = {2};}
    cp_switch: coverpoint switch_fsp {bins same_fsp = {0}; bins other_fsp = {1};}
    x_phyupd_switch: cross cp_phyupd, cp_switch;
  endgroup

  // Block state when a low-power request is raised
  covergroup lp_cg with function sample (block_state_e state, bit phyupd);
    cp_state: coverpoint state {
      bins idle = {STATE_IDLE};
      bins training = {STATE_TRAINING};
      bins tracking = {STATE_TRACKING};
      bins switch_fsp = {STATE_SWITCH};
    }
    cp_phyupd: coverpoint phyupd {bins no = {0}; bins yes = {1};}
  endgroup

  // A reset of one domain alone against the block state
  covergroup reset_cg with function sample (reset_domain_e domain, block_state_e state);
    cp_domain: coverpoint domain {
      bins core = {DOMAIN_CORE}; bins apb = {DOMAIN_APB}; bins aon = {DOMAIN_AON};
    }
    cp_state: coverpoint state {
      bins idle = {STATE_IDLE};
      bins training = {STATE_TRAINING};
      bins tracking = {STATE_TRACKING};
      bins save = {STATE_SAVE};
      bins switch_fsp = {STATE_SWITCH};
      bins collapse_save = {STATE_COLLAPSE_SAVE};
      bins restore = {STATE_RESTORE};
    }
    x_domain_state: cross cp_domain, cp_state;
  endgroup

  covergroup slverr_cg with function sample (slverr_cause_e cause);
    cp_cause: coverpoint cause {
      bins core_reset = {SLVERR_CORE_RESET};
      bins restore = {SLVERR_RESTORE};
      bins misaligned = {SLVERR_MISALIGNED};
      bins unmapped = {SLVERR_UNMAPPED};
      bins read_only = {SLVERR_READ_ONLY};
      bins table_busy = {SLVERR_TABLE_BUSY};
      bins locked = {SLVERR_LOCKED};
      bins pin_range = {SLVERR_PIN_RANGE};
      bins unexplained = {SLVERR_UNEXPLAINED};
    }
  endgroup

  covergroup intr_cg with function sample (int source);
    cp_source: coverpoint source {
      bins seq_done = {INTR_SEQ_DONE};
      bins seq_error = {INTR_SEQ_ERROR};
      bins retrain = {INTR_RETRAIN};
      bins cfg_error = {INTR_CFG_ERROR};
      bins fsp_untrained = {INTR_FSP_UNTRAINED};
    }
  endgroup

  function new(virtual tb_cover_if probe, virtual tb_dut_if vif, virtual tb_apb_if apb_vif,
               table_builder table_, build_t build);
    this.probe = probe;
    this.vif = vif;
    this.apb_vif = apb_vif;
    this.table_ = table_;
    this.build = build;
    cfg_cg = new;
    edge_cg = new;
    track_cg = new;
    track_wr_cg = new;
    osc_cg = new;
    switch_cg = new;
    grant_cg = new;
    ctrlupd_cg = new;
    lp_cg = new;
    reset_cg = new;
    slverr_cg = new;
    intr_cg = new;
  endfunction

  task start();
    if (started) return;
    started = 1'b1;
    fork
      forever begin
        @(negedge vif.clk);
        cycle++;
        sample_core();
      end
      forever begin
        @(posedge apb_vif.pclk);
        sample_apb();
      end
    join_none
  endtask

  // Called by the result checks with the reference edges of a trained pin
  function void sample_edge(int left, int right, profile_cfg_t profile);
    int sweep_end = profile.delay_start + profile.delay_step * (profile.delay_count - 1);
    edge_cg.sample(relate(left, profile.delay_start), relate(right, sweep_end));
  endfunction

  // CORE CLOCK
  function void sample_core();
    // A reset moves the block out of its state in the cycle it is seen, so
    // it is sampled against the state of the cycle before.
    sample_resets();
    update_state();
    sample_steps();
    sample_handshakes();
    sample_tracking();
    for (int source = 0; source < NUM_INTR; source++) begin
      if (probe.intr_event[source]) intr_cg.sample(source);
    end
    if (!probe.rst_n) core_reset_seen = 1'b1;
    if (probe.hold) restore_seen = 1'b1;
    if (probe.busy) busy_seen = 1'b1;
  endfunction

  function void update_state();
    if (probe.busy && !prev_busy) begin
      run_kind = (prev_sub_req || probe.sub_req) ? STATE_TRACKING : STATE_TRAINING;
    end
    if (probe.fsp_busy && !prev_fsp_busy) begin
      if (probe.ret_save_req || prev_ret_save_req) fsp_job = STATE_COLLAPSE_SAVE;
      else if (probe.swap_req || prev_swap_req) fsp_job = STATE_SWITCH;
      else if (probe.save_req || prev_save_req) fsp_job = STATE_SAVE;
      else fsp_job = STATE_TRAINING;  // reload after an abort
    end
    if (probe.step_start && probe.step.remeasure) remeasure_running = 1'b1;
    if (!probe.busy) remeasure_running = 1'b0;

    state = current_state();
    prev_busy = probe.busy;
    prev_fsp_busy = probe.fsp_busy;
    prev_sub_req = probe.sub_req;
    prev_save_req = probe.save_req;
    prev_swap_req = probe.swap_req;
    prev_ret_save_req = probe.ret_save_req;
  endfunction

  function block_state_e current_state();
    if (probe.hold) return STATE_RESTORE;
    if (probe.fsp_busy && fsp_job != STATE_TRAINING) return fsp_job;
    if (probe.busy) return run_kind;
    return STATE_IDLE;
  endfunction

  function void sample_resets();
    bit core_fall = prev_rst_n && !vif.rst_n;
    bit apb_fall = prev_presetn && !apb_vif.presetn;
    bit aon_fall = prev_aon_rst_n && !vif.aon_rst_n;
    if (core_fall && apb_vif.presetn && vif.aon_rst_n) reset_cg.sample(DOMAIN_CORE, state);
    if (apb_fall && vif.rst_n && vif.aon_rst_n) reset_cg.sample(DOMAIN_APB, state);
    if (aon_fall && vif.rst_n && apb_vif.presetn) reset_cg.sample(DOMAIN_AON, state);
    prev_rst_n = vif.rst_n;
    prev_presetn = apb_vif.presetn;
    prev_aon_rst_n = vif.aon_rst_n;
  endfunction

  function void sample_steps();
    tbl_entry_t entry;
    int kind;
    if (!probe.step_start) return;
    entry = table_.entries[probe.step.entry];
    kind  = probe.step.remeasure ? COVER_KIND_REMEASURE : int'(probe.step.kind);
    cfg_cg.sample(kind, entry.rank_mask, $countones(probe.step.lane_mask), probe.step.profile,
                  probe.step.pattern, build.num_ranks == 1);
  endfunction

  function void sample_handshakes();
    int phyupd;
    if (vif.phyupd_req && vif.phyupd_ack && !prev_phyupd_ack) begin
      grant_cg.sample(vif.ctrlupd_req, vif.lp_req, vif.trn_req && vif.trn_gnt, remeasure_running);
    end
    if (vif.ctrlupd_req && !prev_ctrlupd_req) begin
      phyupd = !vif.phyupd_req ? 0 : (vif.phyupd_ack ? 2 : 1);
      ctrlupd_cg.sample(phyupd, vif.ctrlupd_fsp != probe.live_fsp);
    end
    if (vif.lp_req && !prev_lp_req && state inside {STATE_IDLE, STATE_TRAINING, STATE_TRACKING,
                                                   STATE_SWITCH}) begin
      lp_cg.sample(state, vif.phyupd_req);
    end

    // switch acknowledge length
    if (vif.ctrlupd_ack && !prev_ctrlupd_ack && vif.ctrlupd_fsp != probe.live_fsp) begin
      switch_open = 1'b1;
      switch_rise = cycle;
      switch_trained = probe.fsp_valid[vif.ctrlupd_fsp];
    end
    if (switch_open && !vif.ctrlupd_ack) begin
      switch_open = 1'b0;
      switch_cg.sample(relate(int'(cycle - switch_rise), 200), switch_trained);
    end
    if (!vif.rst_n) switch_open = 1'b0;

    prev_phyupd_ack = vif.phyupd_ack;
    prev_ctrlupd_req = vif.ctrlupd_req;
    prev_ctrlupd_ack = vif.ctrlupd_ack;
    prev_lp_req = vif.lp_req;
  endfunction

  function void sample_tracking();
    int rank;
    int lane;
    if (probe.trk_valid) begin
      int kind = probe.trk_wr;
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        for (int up = 0; up < 2; up++) begin
          relation_e guard;
          if (!(up ? probe.trk_up[pin] : probe.trk_down[pin])) continue;
          guard = relate(up ? probe.live_right[probe.trk_rank][kind][pin] :
                              probe.live_left[probe.trk_rank][kind][pin], probe.cfg.guard);
          if (probe.trk_wr) track_wr_cg.sample(up[0], guard);
          else track_cg.sample(up[0], guard);
        end
      end
    end

    // A count is a low byte and then a high byte of one rank and lane
    if (!probe.rst_n) begin
      foreach (count_low_valid[r, l]) count_low_valid[r][l] = 1'b0;
    end
    if (!probe.mrr_valid) return;
    rank = probe.mrr_rank;
    lane = probe.mrr_lane;
    if (rank >= build.num_ranks) return;
    if (probe.mrr_dst == MRR_TO_OSC_LO) begin
      count_low[rank][lane] = probe.mrr_data;
      count_low_valid[rank][lane] = 1'b1;
    end else if (probe.mrr_dst == MRR_TO_OSC_HI && count_low_valid[rank][lane]) begin
      int count = {probe.mrr_data, count_low[rank][lane]};
      int distance = count - int'(probe.osc_base[rank][lane]);
      count_low_valid[rank][lane] = 1'b0;
      if (probe.cfg.osc_en && probe.osc_valid[rank][lane]) begin
        osc_cg.sample(relate(abs_int(distance), probe.cfg.osc_step_thr), relate(
                      abs_int(distance), probe.cfg.osc_retrain_thr), distance < 0);
      end
    end
  endfunction

  // APB CLOCK
  function void sample_apb();
    if (!probe.rst_n) pclk_since_core_reset = 0;
    else if (pclk_since_core_reset < 100) pclk_since_core_reset++;
    if (!apb_vif.presetn) return;

    // An access within 8 APB cycles of the core reset may still see it
    if (apb_vif.psel && !apb_vif.penable) begin
      core_reset_seen = pclk_since_core_reset < 8;
      restore_seen = probe.hold;
      busy_seen = probe.busy;
    end
    if (apb_vif.psel && apb_vif.penable && apb_vif.pready && apb_vif.pslverr) begin
      slverr_cause_e cause = slverr_cause(apb_vif.pwrite, apb_vif.paddr, apb_vif.pwdata);
      slverr_cg.sample(cause);
      tb_log::check(cause != SLVERR_UNEXPLAINED, $sformatf(
                    "PSLVERR without a listed cause: %s 0x%03x, core cycle %0d",
                    apb_vif.pwrite ? "write" : "read", apb_vif.paddr, cycle));
    end
  endfunction

  // Refusal reasons of the register map, first match wins
  function slverr_cause_e slverr_cause(bit write, logic [11:0] address, logic [31:0] data);
    bit table_word = address >= REG_TABLE_BASE;
    bit read_only = address inside {REG_ID, REG_STATUS, REG_ERR_INFO} ||
        (address >= REG_RES_CODE && address <= REG_FSP_STATUS);
    bit locked = (address >= REG_SEQ_CFG && address <= REG_FIXED_CFG) ||
        (address >= REG_PRBS_SEED0 && address < REG_RES_SEL) || table_word;
    bit mapped = address <= REG_FIXED_CFG || (address >= REG_PRBS_SEED0 && address < REG_RES_SEL) ||
        (address >= REG_RES_SEL && address <= REG_FSP_STATUS) || table_word;
    if (core_reset_seen) return SLVERR_CORE_RESET;
    if (restore_seen) return SLVERR_RESTORE;
    if (address[1:0] != 2'b00) return SLVERR_MISALIGNED;
    if (!mapped) return SLVERR_UNMAPPED;
    if (write && read_only) return SLVERR_READ_ONLY;
    if (table_word && busy_seen) return SLVERR_TABLE_BUSY;
    if (write && locked && probe.lock) return SLVERR_LOCKED;
    if (write && address == REG_RES_SEL && data[6:0] > 7'(NUM_PINS - 1)) return SLVERR_PIN_RANGE;
    return SLVERR_UNEXPLAINED;
  endfunction
endclass
