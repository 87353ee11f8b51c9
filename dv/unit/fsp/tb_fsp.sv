// Unit testbench of thn_fsp with stand-ins for thn_apply, thn_drift, thn_regs and thn_pm.
module tb_fsp #(
    parameter int NUM_RANKS = 2
);
  import thn_pkg::*;

  localparam int SWITCH_BOUND = 196;  // 200 cycles from the grant, less the request and load stages
  localparam int RELOAD_QUICK = 3;
  localparam int SAVE_ROWS = 2 * NUM_RANKS * NUM_LANES;
  localparam int SAVE_BOUND = 4 * NUM_RANKS * 8 + 8;

  typedef lane_state_t [NUM_RANKS-1:0][NUM_LANES-1:0] snap_t;
  typedef osc_t [NUM_RANKS-1:0][NUM_LANES-1:0] base_t;
  typedef logic [NUM_RANKS-1:0][NUM_LANES-1:0] base_valid_t;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                      rst_n;
  logic                      aon_rst_n;
  logic                      live_rst_n;
  logic                      save_req;
  logic                      save_done;
  logic                      reload_req;
  logic                      reload_done;
  logic                      commit;
  logic                      commit_win_only;
  logic                      swap_req;
  fsp_t                      swap_fsp;
  logic                      swap_done;
  row_sel_t                  row_sel;
  lane_state_t               row;
  logic                      row_load;
  row_sel_t                  row_load_sel;
  lane_state_t               row_load_data;
  base_t                     osc_base;
  base_valid_t               osc_valid;
  logic                      base_load;
  row_sel_t                  base_sel;
  osc_t                      base_value;
  logic                      base_valid;
  cfg_t                      cfg_image;
  logic                      lock;
  logic                      cfg_restore;
  cfg_t                      cfg_restore_data;
  logic                      lock_restore;
  logic                      ret_save_req;
  logic                      ret_save_done;
  logic                      lp_req;
  fsp_t                      live_fsp;
  logic        [NUM_FSP-1:0] fsp_valid;
  logic                      fsp_live_valid;
  logic                      live_owned;
  logic                      fsp_untrained;
  logic                      ret_valid;
  logic                      hold;
  logic                      busy;

  thn_fsp #(
      .NUM_RANKS(NUM_RANKS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_aon_rst_n       (aon_rst_n),
      .i_live_rst_n      (live_rst_n),
      .i_save_req        (save_req),
      .o_save_done       (save_done),
      .i_reload_req      (reload_req),
      .o_reload_done     (reload_done),
      .i_commit          (commit),
      .i_commit_win_only (commit_win_only),
      .i_swap_req        (swap_req),
      .i_swap_fsp        (swap_fsp),
      .o_swap_done       (swap_done),
      .o_row_sel         (row_sel),
      .i_row             (row),
      .o_row_load        (row_load),
      .o_row_load_sel    (row_load_sel),
      .o_row_load_data   (row_load_data),
      .i_osc_base        (osc_base),
      .i_osc_valid       (osc_valid),
      .o_base_load       (base_load),
      .o_base_sel        (base_sel),
      .o_base_value      (base_value),
      .o_base_valid      (base_valid),
      .i_cfg_image       (cfg_image),
      .i_lock            (lock),
      .o_cfg_restore     (cfg_restore),
      .o_cfg_restore_data(cfg_restore_data),
      .o_lock_restore    (lock_restore),
      .i_ret_save_req    (ret_save_req),
      .o_ret_save_done   (ret_save_done),
      .i_lp_req          (lp_req),
      .o_live_fsp        (live_fsp),
      .o_fsp_valid       (fsp_valid),
      .o_fsp_live_valid  (fsp_live_valid),
      .o_live_owned      (live_owned),
      .o_fsp_untrained   (fsp_untrained),
      .o_ret_valid       (ret_valid),
      .o_hold            (hold),
      .o_busy            (busy)
  );

  // The live domain of the top level: a power-on reset, or a core reset
  // while the retention flag is set
  assign live_rst_n = rst_n || (aon_rst_n && !ret_valid);

  // The save dones as the top level passes them on, masked with the
  // always-on reset of the same cycle
  logic save_done_seen;
  logic ret_save_done_seen;
  assign save_done_seen = save_done && aon_rst_n;
  assign ret_save_done_seen = ret_save_done && aon_rst_n;

  int errors = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("[%0t] TEST FAILED: %s", $time, what);
  endtask

  // RANDOM DATA
  function automatic lane_state_t random_state();
    logic [$bits(lane_state_t)-1:0] bits;
    for (int word = 0; word < ($bits(lane_state_t) + 31) / 32; word++) begin
      for (int b = 0; b < 32; b++) begin
        if (word * 32 + b < $bits(lane_state_t)) bits[word*32+b] = $urandom_range(0, 1);
      end
    end
    return lane_state_t'(bits);
  endfunction

  function automatic cfg_t random_cfg();
    logic [$bits(cfg_t)-1:0] bits;
    for (int b = 0; b < $bits(cfg_t); b++) bits[b] = $urandom_range(0, 1);
    return cfg_t'(bits);
  endfunction

  // STAND-IN FOR THN_APPLY
  // Live rows per rank and lane. The saved row shows the channel CA code of
  // the even lane and zero oscillator fields, and a load takes the whole row.
  // The live rows and baselines hold in a core reset, as in thn_apply and
  // thn_drift.
  lane_state_t live[NUM_RANKS][NUM_LANES];

  function automatic lane_state_t apply_view(int rank, int lane);
    lane_state_t state;
    state                = live[rank][lane];
    state.code.ca_code   = live[rank][lane&~1].code.ca_code;
    state.code.osc_base  = '0;
    state.code.osc_valid = 1'b0;
    return state;
  endfunction

  always @(posedge clk) begin
    if (int'(row_sel.rank) < NUM_RANKS) row <= apply_view(int'(row_sel.rank), int'(row_sel.lane));
    else row <= 'x;
    if (row_load && rst_n) begin
      if (int'(row_load_sel.rank) >= NUM_RANKS) fail("row loaded for a rank not built");
      else live[row_load_sel.rank][row_load_sel.lane] <= row_load_data;
    end
    if (base_load && rst_n) begin
      if (int'(base_sel.rank) >= NUM_RANKS) fail("baseline loaded for a rank not built");
      else begin
        osc_base[base_sel.rank][base_sel.lane]  <= base_value;
        osc_valid[base_sel.rank][base_sel.lane] <= base_valid;
      end
    end
    if (cfg_restore) begin
      // Outputs are unknown until the first edge of the synchronous reset
      if (!hold && rst_n) fail("configuration restored outside a restore");
      cfg_image <= cfg_restore_data;
      lock      <= lock_restore;
    end
  end

  // Live state as the set-point store should see it
  function automatic snap_t snapshot();
    snap_t snap;
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        snap[r][l]                = apply_view(r, l);
        snap[r][l].code.osc_base  = osc_base[r][l];
        snap[r][l].code.osc_valid = osc_valid[r][l];
      end
    end
    return snap;
  endfunction

  task automatic randomize_live();
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        live[r][l]      = random_state();
        osc_base[r][l]  = osc_t'($urandom());
        osc_valid[r][l] = 1'($urandom_range(0, 1));
      end
    end
  endtask

  // Reset values of the live rows and baselines, taken at a reset of the
  // live domain
  task automatic reset_live();
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        live[r][l] = '0;
        live[r][l].code.rd_vref = 7'd64;
        live[r][l].code.wr_vref = 7'd64;
      end
    end
    osc_base  = '0;
    osc_valid = '0;
  endtask

  // Core reset values of the register stand-in
  task automatic reset_regs();
    cfg_image = '0;
    lock      = 1'b0;
  endtask

  // A row of an operation has been loaded and its done has not come yet, so
  // a core reset now cuts the load
  bit load_cut_armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n || swap_done || reload_done) load_cut_armed <= 1'b0;
    else if (row_load && !hold) load_cut_armed <= 1'b1;
  end

  // REFERENCE MODEL
  class fsp_model;
    snap_t stored[NUM_FSP];
    bit valid[NUM_FSP];
    int live_fsp;
    bit owned;
    bit dirty;
    bit ret_flag;
    snap_t ret_snap;
    cfg_t ret_cfg;
    bit ret_lock;
    bit ret_owned;
    bit ret_dirty;
    bit saved;

    function void aon_reset();
      foreach (valid[f]) valid[f] = 0;
      live_fsp = 0;
      ret_flag = 0;
      owned = 0;
    endfunction

    // A core reset keeps the flags of the live set, unless it resets the
    // live domain or cuts a load of rows
    function void core_reset(bit live_reset, bit cut_load);
      saved = 0;
      if (live_reset) begin
        owned = 0;
        dirty = 0;
      end else if (cut_load) begin
        owned = 0;
        dirty = 1;
      end
    endfunction

    function void training_commit();
      owned = 0;
      dirty = 1;
    endfunction

    function void save(snap_t live_snap);
      stored[live_fsp] = live_snap;
      valid[live_fsp] = 1;
      owned = 1;
      dirty = 0;
    endfunction

    // Returns 1 when the live set is to be loaded from stored[live_fsp]
    function bit reload();
      if (valid[live_fsp] && dirty) begin
        owned = 1;
        dirty = 0;
        return 1;
      end
      return 0;
    endfunction

    // Returns 1 when the target's rows are loaded
    function bit switch_to(int target, snap_t live_snap);
      bit load;
      if (valid[live_fsp] && owned) stored[live_fsp] = live_snap;
      load = valid[target];
      live_fsp = target;
      owned = load;
      dirty = 0;
      return load;
    endfunction

    function void ret_save(snap_t live_snap, cfg_t cfg, bit lock);
      ret_snap = live_snap;
      ret_cfg = cfg;
      ret_lock = lock;
      ret_owned = owned;
      ret_dirty = dirty;
      ret_flag = 1;
      saved = 1;
    endfunction
  endclass

  fsp_model model = new();

  task automatic check_status(string where);
    if (live_fsp !== fsp_t'(model.live_fsp))
      fail($sformatf("%s: live FSP %0d, model %0d", where, live_fsp, model.live_fsp));
    for (int f = 0; f < NUM_FSP; f++) begin
      if (fsp_valid[f] !== model.valid[f])
        fail($sformatf("%s: FSP %0d valid %0b, model %0b", where, f, fsp_valid[f], model.valid[f]));
    end
    if (fsp_live_valid !== model.valid[model.live_fsp]) fail({where, ": live-valid flag"});
    if (live_owned !== model.owned)
      fail($sformatf("%s: owned %0b, model %0b", where, live_owned, model.owned));
    if (ret_valid !== model.ret_flag)
      fail($sformatf("%s: retention flag %0b, model %0b", where, ret_valid, model.ret_flag));
  endtask

  task automatic check_live(snap_t expect_snap, string where);
    snap_t got;
    got = snapshot();
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (got[r][l] !== expect_snap[r][l]) begin
          fail($sformatf("%s: rank %0d lane %0d differs", where, r, l));
          return;
        end
      end
    end
  endtask

  // HANDSHAKES
  localparam int OP_SAVE = 0;
  localparam int OP_RELOAD = 1;
  localparam int OP_SWAP = 2;
  localparam int OP_RET = 3;

  int untrained_events = 0;
  int load_cycles_last = 0;
  int max_switch_cycles = 0;

  always @(posedge clk) begin
    if (fsp_untrained) untrained_events++;
  end

  // Raise one request, wait for its done and drop the request. Returns the cycles
  // from the request to the done, and the cycle of the last row load.
  task automatic run_op(int op, output int cycles, input int limit = 400);
    int last_load;
    last_load = 0;
    case (op)
      OP_SAVE:   save_req = 1'b1;
      OP_RELOAD: reload_req = 1'b1;
      OP_SWAP:   swap_req = 1'b1;
      default:   ret_save_req = 1'b1;
    endcase
    cycles = 0;
    forever begin
      @(negedge clk);
      cycles++;
      if (row_load) last_load = cycles;
      if (op == OP_RET && cycles >= 2 && ret_valid && !ret_save_done_seen)
        fail("retention flag set while the collapse save runs");
      if ((op == OP_SAVE && save_done_seen) || (op == OP_RELOAD && reload_done)
          || (op == OP_SWAP && swap_done) || (op == OP_RET && ret_save_done_seen))
        break;
      if (cycles > limit) begin
        fail($sformatf("operation %0d not done in %0d cycles", op, limit));
        break;
      end
    end
    save_req = 1'b0;
    reload_req = 1'b0;
    swap_req = 1'b0;
    ret_save_req = 1'b0;
    load_cycles_last = last_load;
  endtask

  task automatic pulse_commit(bit win_only);
    commit = 1'b1;
    commit_win_only = win_only;
    @(negedge clk);
    commit = 1'b0;
    commit_win_only = 1'b0;
    if (!win_only) model.training_commit();
  endtask

  task automatic do_save();
    int cycles;
    snap_t snap;
    snap = snapshot();
    run_op(OP_SAVE, cycles);
    model.save(snap);
    @(negedge clk);
    check_status("save");
  endtask

  task automatic do_reload();
    int cycles;
    bit load;
    snap_t prior;
    prior = snapshot();
    run_op(OP_RELOAD, cycles);
    load = model.reload();
    @(negedge clk);
    if (load) check_live(model.stored[model.live_fsp], "reload");
    else begin
      check_live(prior, "reload without a load");
      if (cycles > RELOAD_QUICK) fail($sformatf("reload without a load took %0d cycles", cycles));
    end
    check_status("reload");
  endtask

  task automatic do_switch(int target);
    int cycles;
    int events;
    bit load;
    snap_t prior;
    // A controller update for the live set point is no switch
    if (target == model.live_fsp) return;
    prior = snapshot();
    swap_fsp = fsp_t'(target);
    events = untrained_events;
    run_op(OP_SWAP, cycles);
    load = model.switch_to(target, prior);
    @(negedge clk);
    if (load) begin
      check_live(model.stored[target], "switch load");
      if (untrained_events != events) fail("FSP_UNTRAINED raised for a trained target");
      if (load_cycles_last > max_switch_cycles) max_switch_cycles = load_cycles_last;
      if (load_cycles_last > SWITCH_BOUND)
        fail($sformatf("last row of a switch loaded after %0d cycles", load_cycles_last));
    end else begin
      check_live(prior, "switch to an untrained set point");
      if (untrained_events != events + 1) fail("no single FSP_UNTRAINED for an untrained target");
    end
    if (cycles > SWITCH_BOUND) fail($sformatf("switch done after %0d cycles", cycles));
    swap_fsp = fsp_t'($urandom_range(0, NUM_FSP - 1));
    check_status("switch");
  endtask

  task automatic do_ret_save();
    int cycles;
    snap_t snap;
    snap   = snapshot();
    lp_req = 1'b1;
    run_op(OP_RET, cycles);
    model.ret_save(snap, cfg_image, lock);
    @(negedge clk);
    check_status("collapse save");
  endtask

  function automatic int other_fsp(int fsp);
    return (fsp + int'($urandom_range(1, NUM_FSP - 1))) % NUM_FSP;
  endfunction

  // RESETS
  // The live domain resets with the core when the retention flag is set in
  // the reset's first cycle
  int cut_loads = 0;
  task automatic core_reset(int cycles = 4);
    bit live_reset = ret_valid || !aon_rst_n;
    bit cut = load_cut_armed && !swap_done && !reload_done;
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    if (row_load_data.code != '0 || base_value != '0 || base_valid) begin
      fail("loaded-row outputs not zero in reset");
    end
    reset_regs();
    if (live_reset) reset_live();
    if (cut && !live_reset) cut_loads++;
    save_req = 1'b0;
    reload_req = 1'b0;
    swap_req = 1'b0;
    ret_save_req = 1'b0;
    commit = 1'b0;
    rst_n = 1'b1;
    model.core_reset(live_reset, cut);
  endtask

  // Waits for the hold to fall after a core reset and returns its length
  task automatic wait_hold(output int cycles);
    cycles = 0;
    while (hold) begin
      @(negedge clk);
      cycles++;
      if (cycles > 500) begin
        fail("hold never released");
        return;
      end
    end
  endtask

  // CASES
  task automatic case_save_and_switch();
    int hold_cycles;
    snap_t tracked;
    $display("case: SAVE, switch without and with write-back, untrained target");
    wait_hold(hold_cycles);
    if (hold_cycles > 3)
      fail($sformatf("hold lasted %0d cycles without a retention copy", hold_cycles));
    check_status("power-on");

    randomize_live();
    pulse_commit(1'b0);
    do_save();
    do_switch(1);
    randomize_live();
    pulse_commit(1'b0);
    do_save();

    // Tracking moves the live rows of set point 1, the switch writes them back
    tracked = snapshot();
    for (int l = 0; l < NUM_LANES; l++) begin
      live[0][l].code.rd_code[0] = live[0][l].code.rd_code[0] + 1'b1;
      osc_base[0][l] = osc_base[0][l] + 1'b1;
    end
    if (snapshot() == tracked) fail("tracking stand-in changed nothing");
    do_switch(0);
    do_switch(1);
    do_switch(2);
    do_switch(0);

    // A window-only commit keeps the write-back
    pulse_commit(1'b1);
    for (int l = 0; l < NUM_LANES; l++) live[NUM_RANKS-1][l].win.rd_left[3] = 7'($urandom());
    do_switch(1);
    do_switch(0);
  endtask

  task automatic case_reload();
    $display("case: reload after a commit, and without one");
    do_reload();
    randomize_live();
    pulse_commit(1'b0);
    do_reload();
    randomize_live();
    pulse_commit(1'b1);
    do_reload();
  endtask

  task automatic case_commit_blocks_write_back();
    $display("case: a commit without SAVE keeps the live set from being written back");
    do_switch(1);
    randomize_live();
    pulse_commit(1'b0);
    do_switch(0);
    do_switch(1);
  endtask

  // A plain core reset keeps the live set and its flags, so a switch after
  // it writes the live set back when it is stored
  task automatic case_plain_reset_switch();
    int hold_cycles;
    snap_t prior;
    $display("case: plain core reset, then switches");
    prior = snapshot();
    core_reset();
    wait_hold(hold_cycles);
    if (hold_cycles > 3) fail("hold after a plain core reset");
    check_status("after a plain reset");
    check_live(prior, "live rows after a plain reset");
    do_switch(other_fsp(model.live_fsp));
    do_switch(other_fsp(model.live_fsp));
    do_switch(1);
    do_switch(0);
  endtask

  // The stored flag and the commit record survive a core reset
  task automatic case_core_reset_keeps();
    int hold_cycles;
    int fsp;
    snap_t prior;
    $display("case: core reset keeps the stored flag and the commit record");
    fsp = model.live_fsp;
    randomize_live();
    pulse_commit(1'b0);
    do_save();
    for (int l = 0; l < NUM_LANES; l++) begin
      live[0][l].code.wr_code[1] = live[0][l].code.wr_code[1] + 1'b1;
      osc_base[0][l] = osc_base[0][l] - 1'b1;
    end
    prior = snapshot();
    core_reset($urandom_range(1, 4));
    wait_hold(hold_cycles);
    check_status("stored flag after a core reset");
    check_live(prior, "live rows after a core reset");
    // the switch away writes the tracked set back, and the switch back loads it
    do_switch(other_fsp(fsp));
    do_switch(fsp);
    check_live(prior, "tracked live set written back after a core reset");

    // a training commit that a core reset meets is still undone by a reload
    randomize_live();
    pulse_commit(1'b0);
    core_reset($urandom_range(1, 4));
    wait_hold(hold_cycles);
    check_status("commit record after a core reset");
    do_reload();
    check_live(prior, "reload after a core reset");
  endtask

  // A core reset while the rows of a switch or a reload load leaves a live
  // set that is neither, so it is reloaded by the next reload and is not
  // written back by the next switch
  task automatic case_reset_cuts_load(int rounds);
    int rows = 2 * NUM_RANKS * NUM_LANES;
    $display("case: core reset while rows load");
    for (int i = 0; i < rounds; i++) begin
      int old = model.live_fsp;
      int target = other_fsp(old);
      int hold_cycles;
      int wait_left;
      int limit = 400;
      bit reload = 1'($urandom_range(0, 1));
      bit seen_load = 1'b0;
      bit completed = 1'b0;
      snap_t prior;
      // both set points trained, with rows of their own
      if (!model.valid[target]) begin
        do_switch(target);
        randomize_live();
        pulse_commit(1'b0);
        do_save();
        do_switch(old);
      end
      if (!model.valid[old]) begin
        randomize_live();
        pulse_commit(1'b0);
        do_save();
      end
      randomize_live();
      if (reload) pulse_commit(1'b0);
      prior = snapshot();
      if (reload) reload_req = 1'b1;
      else begin
        swap_fsp = fsp_t'(target);
        swap_req = 1'b1;
      end
      wait_left = $urandom_range(0, rows + 6);
      forever begin
        @(negedge clk);
        if (swap_done || reload_done) begin
          completed = 1'b1;
          break;
        end
        if (seen_load) begin
          if (wait_left == 0) break;
          wait_left--;
        end
        if (row_load) seen_load = 1'b1;
        limit--;
        if (limit == 0) begin
          fail("no row loaded");
          break;
        end
      end
      // The reset begins in this cycle. Only the done cycle lets the
      // operation end.
      if (completed && reload) void'(model.reload());
      else if (completed) void'(model.switch_to(target, prior));
      else if (!reload && model.valid[old] && model.owned) model.stored[old] = prior;
      core_reset($urandom_range(1, 4));
      wait_hold(hold_cycles);
      check_status(completed ? "reset in the done cycle of a load" : "reset in a load");
      if ($urandom_range(0, 1)) begin
        do_reload();
      end else begin
        do_switch(other_fsp(model.live_fsp));
        do_switch(old);
      end
    end
    if (cut_loads == 0) fail("no core reset cut a load");
  endtask

  // A reset at a random cycle of a SAVE leaves the old rows or the new ones
  int mid_old = 0;
  int mid_new = 0;
  task automatic case_reset_mid_save(int rounds);
    $display("case: core reset in the middle of a SAVE");
    for (int i = 0; i < rounds; i++) begin
      int fsp;
      int hold_cycles;
      int back;
      int last;
      int cycles;
      bit old_valid;
      snap_t prior;
      snap_t old_rows;
      snap_t new_rows;
      fsp = model.live_fsp;
      old_valid = model.valid[fsp];
      old_rows = model.stored[fsp];
      randomize_live();
      pulse_commit(1'b0);
      new_rows = snapshot();
      save_req = 1'b1;
      last = 2 * NUM_RANKS * NUM_LANES + 3;
      repeat ($urandom_range(
          0, 1
      ) ? $urandom_range(
          1, last
      ) : $urandom_range(
          last - 3, last
      ))
      @(negedge clk);
      core_reset($urandom_range(1, 3));
      wait_hold(hold_cycles);

      // Read the set point back through a switch away and back
      back = other_fsp(fsp);
      do_switch(back);
      prior = snapshot();
      swap_fsp = fsp_t'(fsp);
      run_op(OP_SWAP, cycles);
      @(negedge clk);
      if (model.valid[back] && model.owned) model.stored[back] = prior;
      if (fsp_valid[fsp] && !old_valid) begin
        check_live(new_rows, "new rows after a reset in mid SAVE");
        model.stored[fsp] = new_rows;
        model.valid[fsp]  = 1;
        mid_new++;
      end else if (fsp_valid[fsp]) begin
        if (snapshot() == new_rows) begin
          model.stored[fsp] = new_rows;
          mid_new++;
        end else begin
          check_live(old_rows, "old rows after a reset in mid SAVE");
          mid_old++;
        end
      end else begin
        check_live(prior, "untrained set point after a reset in mid SAVE");
        mid_old++;
      end
      model.live_fsp = fsp;
      model.owned = model.valid[fsp];
      model.dirty = 0;
      check_status("after a reset in mid SAVE");
    end
  endtask

  // The restore ends and the low-power request drops, so the copy is used
  task automatic end_restore(output int hold_cycles, input string where);
    wait_hold(hold_cycles);
    lp_req = 1'b0;
    model.ret_flag = 0;
    model.owned = model.ret_owned;
    model.dirty = model.ret_dirty;
    check_live(model.ret_snap, where);
  endtask

  task automatic case_collapse(int rounds);
    $display("case: collapse save and bit-exact restore");
    for (int i = 0; i < rounds; i++) begin
      int hold_cycles;
      int reset_at;
      randomize_live();
      cfg_image = random_cfg();
      lock = 1'($urandom_range(0, 1));
      if ($urandom_range(0, 1)) pulse_commit(1'b0);
      do_ret_save();

      // Collapse, and sometimes a second reset in the middle of the restore
      core_reset($urandom_range(1, 4));
      if (!hold) fail("no hold after a reset with the retention flag set");
      if ($urandom_range(0, 2) == 0) begin
        reset_at = $urandom_range(1, 2 * NUM_RANKS * NUM_LANES + 4);
        repeat (reset_at) @(negedge clk);
        if (!hold) fail("hold dropped early in a restore");
        core_reset(2);
      end
      end_restore(hold_cycles, "restored rows");
      if (cfg_image !== model.ret_cfg) fail("restored configuration differs");
      if (lock !== model.ret_lock) fail("restored lock differs");
      if (hold_cycles < 2 * NUM_RANKS * NUM_LANES) fail("hold shorter than the restore");
      @(negedge clk);
      check_status("after the restore");
      // The retention copy is not used twice
      core_reset();
      wait_hold(hold_cycles);
      if (hold_cycles > 3) fail("second restore from a used copy");
      check_status("reset after the restore");
    end
  endtask

  task automatic case_collapse_cancelled();
    int hold_cycles;
    snap_t reset_snap;
    $display("case: low-power request ends without a reset, flag cleared");
    randomize_live();
    do_ret_save();
    repeat ($urandom_range(0, 20)) @(negedge clk);
    lp_req = 1'b0;
    @(negedge clk);
    @(negedge clk);
    model.ret_flag = 0;
    check_status("request ended");
    reset_snap = snapshot();
    core_reset();
    wait_hold(hold_cycles);
    if (hold_cycles > 3) fail("restore from a cancelled save");
    check_live(reset_snap, "live rows after a reset without a copy");

    $display("case: core reset in the middle of a collapse save");
    for (int i = 0; i < 10; i++) begin
      // A complete save first, so the flag is set when the cut one begins
      randomize_live();
      do_ret_save();
      randomize_live();
      ret_save_req = 1'b1;
      repeat ($urandom_range(2, 2 * NUM_RANKS * NUM_LANES + 4)) @(negedge clk);
      if (ret_valid) fail("retention flag set before the save ended");
      reset_snap = snapshot();
      core_reset();
      lp_req = 1'b0;
      model.ret_flag = 0;
      wait_hold(hold_cycles);
      if (hold_cycles > 3) fail("restore after a cut collapse save");
      check_live(reset_snap, "live rows after a cut collapse save");
      check_status("cut collapse save");
    end
  endtask

  task automatic case_aon_reset();
    snap_t prior;
    $display("case: always-on reset alone");
    randomize_live();
    pulse_commit(1'b0);
    do_save();
    prior = snapshot();
    aon_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    aon_rst_n = 1'b1;
    model.aon_reset();
    @(negedge clk);
    check_status("always-on reset");
    check_live(prior, "live rows after an always-on reset");
    do_switch(2);
    do_switch(0);
    randomize_live();
    pulse_commit(1'b0);
    do_save();
    do_switch(3);
    do_switch(0);
  endtask

  // Waits up to 400 cycles for the done of a SAVE or a collapse save, as
  // the store gives it or as the top level passes it on
  task automatic wait_save(bit retention, bit masked, output int cycles);
    logic done;
    cycles = 0;
    forever begin
      if (masked) done = retention ? ret_save_done_seen : save_done_seen;
      else done = retention ? ret_save_done : save_done;
      if (done || cycles >= 400) break;
      @(negedge clk);
      cycles++;
    end
  endtask

  // An always-on reset anywhere in a SAVE or a collapse save, up to its
  // done. The save is written again after the reset, so it ends with the
  // valid bit of FSP 0 or the retention flag set and the rows in place.
  // Every second pair of rounds puts the reset in the cycle of the done
  // itself, where only the mask of the top level holds the done back.
  task automatic case_aon_reset_mid_save(int rounds);
    $display("case: always-on reset in the middle of a SAVE or a collapse save");
    for (int i = 0; i < rounds; i++) begin
      bit    at_done = i % 4 >= 2;
      bit    retention = at_done ? 1'(i % 2) : 1'($urandom_range(0, 1));
      bit    done = 1'b0;
      snap_t snap;
      int    wait_cycles;
      randomize_live();
      cfg_image = random_cfg();
      lock = 1'($urandom_range(0, 1));
      pulse_commit(1'b0);
      snap   = snapshot();
      lp_req = retention;
      if (retention) ret_save_req = 1'b1;
      else save_req = 1'b1;
      if (at_done) begin
        wait_save(retention, 1'b0, wait_cycles);
        if (wait_cycles >= 400) fail("save before an always-on reset never ended");
      end else begin
        repeat ($urandom_range(
            1, SAVE_ROWS + 8
        )) begin
          @(negedge clk);
          done = retention ? ret_save_done_seen : save_done_seen;
          if (done) break;
        end
      end
      if (done) begin
        save_req     = 1'b0;
        ret_save_req = 1'b0;
        if (retention) model.ret_save(snap, cfg_image, lock);
        else model.save(snap);
        @(negedge clk);
      end
      aon_rst_n = 1'b0;
      repeat ($urandom_range(1, 8)) @(negedge clk);
      aon_rst_n = 1'b1;
      model.aon_reset();

      // Every row is written again after the reset, within twice the save time
      if (!done) begin
        wait_save(retention, 1'b1, wait_cycles);
        if (wait_cycles >= 400) fail("save cut by an always-on reset never ended");
        else if (wait_cycles <= SAVE_ROWS)
          fail($sformatf(
               "save ended %0d cycles after an always-on reset, before its rows", wait_cycles));
        else if (wait_cycles > 2 * SAVE_BOUND)
          fail($sformatf(
               "save ended %0d cycles after an always-on reset, past twice its time", wait_cycles));
        save_req     = 1'b0;
        ret_save_req = 1'b0;
        if (retention) model.ret_save(snap, cfg_image, lock);
        else model.save(snap);
      end
      @(negedge clk);
      check_status("always-on reset in a save");
      if (retention && !done) begin
        core_reset($urandom_range(1, 4));
        end_restore(wait_cycles, "restored rows after an always-on reset in the save");
        @(negedge clk);
        check_status("restore after an always-on reset in the save");
      end else if (retention) begin
        lp_req = 1'b0;
        @(negedge clk);
        @(negedge clk);
        model.ret_flag = 0;
      end else if (!done) begin
        randomize_live();
        pulse_commit(1'b0);
        do_reload();
        check_live(snap, "rows of a SAVE cut by an always-on reset");
      end
    end
  endtask

  task automatic case_random(int count);
    $display("case: random operations");
    for (int i = 0; i < count; i++) begin
      case ($urandom_range(
          0, 7
      ))
        0, 1: do_switch(other_fsp(model.live_fsp));
        2: begin
          randomize_live();
          pulse_commit(1'b0);
          do_save();
        end
        3: do_save();
        4: begin
          if ($urandom_range(0, 1)) begin
            randomize_live();
            pulse_commit(1'b0);
          end
          do_reload();
        end
        5: begin
          for (int l = 0; l < NUM_LANES; l++) begin
            live[$urandom_range(0, NUM_RANKS-1)][l].code.wr_code[$urandom_range(0, 8)] ^= 10'h1;
          end
        end
        6: pulse_commit(1'($urandom_range(0, 1)));
        default: repeat ($urandom_range(1, 10)) @(negedge clk);
      endcase
    end
  endtask

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    aon_rst_n = 1'b0;
    save_req = 1'b0;
    reload_req = 1'b0;
    commit = 1'b0;
    commit_win_only = 1'b0;
    swap_req = 1'b0;
    swap_fsp = '0;
    ret_save_req = 1'b0;
    lp_req = 1'b0;
    reset_live();
    reset_regs();
    model.aon_reset();
    model.core_reset(1'b1, 1'b0);
    repeat (4) @(negedge clk);
    aon_rst_n = 1'b1;
    rst_n = 1'b1;

    case_save_and_switch();
    case_reload();
    case_commit_blocks_write_back();
    case_plain_reset_switch();
    case_core_reset_keeps();
    case_reset_cuts_load(40);
    case_reset_mid_save(40);
    case_collapse(12);
    case_collapse_cancelled();
    case_aon_reset();
    case_aon_reset_mid_save(24);
    case_random(400);

    $display(
        "switches: longest load %0d cycles; resets in mid SAVE kept old rows %0d, new rows %0d",
        max_switch_cycles, mid_old, mid_new);
    $display("core resets that cut a load %0d", cut_loads);
    if (mid_old == 0 || mid_new == 0) fail("resets in mid SAVE did not reach both outcomes");
    if (untrained_events == 0) fail("no FSP_UNTRAINED event seen");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
