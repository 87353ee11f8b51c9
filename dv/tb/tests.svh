// TOP-LEVEL TESTS
typedef class tb_train_tests;
typedef class track_tests;
typedef class fsp_tests;
typedef class extra_tests;
typedef class review_tests;
typedef class close_tests;
typedef class points_tests;
typedef class cover_tests;
typedef class reset_tests;
typedef class error_tests;
typedef class tracking_rule_tests;
typedef class dmi_tests;
typedef class meet_tests;
typedef class inband_hold_tests;
typedef class walk_tests;
typedef class take_tests;
typedef class core_reset_tests;
typedef class batch_tests;
typedef class keep_tests;
typedef class grant_tests;

// Register description for reset-value and lock checks
typedef struct {
  logic [11:0] address;
  logic [31:0] reset_value;
  logic [31:0] writable;
  bit locked;
} reg_desc_t;

class tb_tests;
  tb_env env;
  build_t build;
  int all_lanes = 8'hFF;
  int all_ranks;
  int eye_index;
  int flow_start;
  reg_desc_t regs[$];

  function new(tb_env env);
    this.env   = env;
    this.build = env.build;
    all_ranks  = (build.num_ranks > 1) ? 3 : 1;
    describe_registers();
  endfunction

  function void add_reg(logic [11:0] address, logic [31:0] reset_value, logic [31:0] writable,
                        bit locked);
    reg_desc_t desc;
    desc.address = address;
    desc.reset_value = reset_value;
    desc.writable = writable;
    desc.locked = locked;
    regs.push_back(desc);
  endfunction

  function void describe_registers();
    add_reg(REG_SEQ_CFG, 32'h0400_0000, 32'hFFFF_007F, 1);
    add_reg(REG_SUBSEQ, 32'h0, 32'h7F7F_7F7F, 1);
    add_reg(REG_UPD_CFG, 32'h0800_0000, 32'hFFFF_0003, 1);
    add_reg(REG_UPD_BOUND, 32'h0808_0808, 32'hFFFF_FFFF, 1);
    add_reg(REG_TRACK_CFG, 32'h0410_0400, 32'hFFFF_3F07, 1);
    add_reg(REG_OSC_CFG, 32'h0200_2000, 32'hFFFF_FFFF, 1);
    add_reg(REG_OSC_THR, 32'h0040_0008, 32'h0FFF_00FF, 1);
    add_reg(REG_LP_CFG, 32'h8, 32'hF, 1);
    add_reg(REG_RDC_CFG, 32'h0000_5A3C, 32'h01FF_FFFF, 1);
    add_reg(REG_PAT_CFG, 32'h0, 32'hFFFF_0003, 1);
    add_reg(REG_FIXED_CFG, 32'h0, 32'h01FF_FFFF, 1);
    add_reg(REG_NUDGE_CFG, 32'h0100_0000, 32'h0FFF_FFFF, 1);
    for (int lane = 0; lane < NUM_LANES; lane++)
    add_reg(12'(REG_PRBS_SEED0 + 4 * lane), 32'h5EED0 + lane, 32'h7FFF_FFFF, 1);
    for (int p = 0; p < NUM_PROFILES; p++) begin
      add_reg(12'(REG_PROFILE0 + 16 * p), 32'h1008_0000, 32'h3F3F_03FF, 1);
      add_reg(12'(REG_PROFILE0 + 16 * p + 4), 32'h0010_0420, 32'h003F_0F7F, 1);
      add_reg(12'(REG_PROFILE0 + 16 * p + 8), 32'h0000_0808, 32'h007F_FF7F, 1);
      add_reg(12'(REG_PROFILE0 + 16 * p + 12), 32'h0005_0000, 32'h0007_03FF, 1);
    end
    add_reg(REG_INTR_ENABLE, 32'h0, 32'h1F, 0);
    add_reg(REG_RES_SEL, 32'h0, 32'h17F, 0);
  endfunction

  // RESET VALUES
  task check_reset_values(string when);
    check_reset_registers(when);
    check_reset_ports(when);
  endtask

  // Registers and status after any reset of the core. A core reset alone
  // keeps the code ports, which check_kept_ports compares.
  task check_reset_registers(string when);
    logic [31:0] value;
    env.apb.read_expect(REG_ID, THN_ID_VALUE, {when, " ID"});
    foreach (regs[i]) begin
      env.apb.read_expect(regs[i].address, regs[i].reset_value, $sformatf("%s reset value", when));
    end
    env.apb.read_expect(REG_LOCK, 32'h0, {when, " LOCK"});
    env.apb.read_expect(REG_INTR_STATE, 32'h0, {when, " INTR_STATE"});
    env.apb.read_expect(REG_ERR_INFO, 32'h0, {when, " ERR_INFO"});
    env.apb.read_expect(REG_STATUS, 32'h0, {when, " STATUS"}, 32'h0000_003F);
    env.apb.read_expect(REG_MRR_DATA, 32'h0, {when, " MRR_DATA"}, 32'h100);
    env.apb.read_expect(REG_FSP_STATUS, 32'(env.ctrl.live_fsp), {when, " FSP_STATUS"}, 32'h3);
  endtask

  // CODES KEPT THROUGH A CORE RESET
  code_t  [MAX_RANKS-1:0][    NUM_PINS-1:0] kept_rd_code;
  code_t  [MAX_RANKS-1:0][    NUM_PINS-1:0] kept_wr_code;
  vref_t  [MAX_RANKS-1:0][   NUM_LANES-1:0] kept_rd_vref;
  code_t  [MAX_RANKS-1:0][   NUM_LANES-1:0] kept_gate_code;
  rdlat_t [MAX_RANKS-1:0][   NUM_LANES-1:0] kept_rd_lat;
  code_t  [MAX_RANKS-1:0][   NUM_LANES-1:0] kept_wck_code;
  code_t  [MAX_RANKS-1:0][NUM_CHANNELS-1:0] kept_ca_code;

  function void keep_ports();
    kept_rd_code   = env.vif.rd_code;
    kept_wr_code   = env.vif.wr_code;
    kept_rd_vref   = env.vif.rd_vref;
    kept_gate_code = env.vif.gate_code;
    kept_rd_lat    = env.vif.rd_lat;
    kept_wck_code  = env.vif.wck_code;
    kept_ca_code   = env.vif.ca_code;
  endfunction

  // Ranks whose code ports differ from the kept ones
  function int changed_ranks();
    int mask = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      if (env.vif.rd_code[r] != kept_rd_code[r] || env.vif.wr_code[r] != kept_wr_code[r]
          || env.vif.rd_vref[r] != kept_rd_vref[r] || env.vif.gate_code[r] != kept_gate_code[r]
          || env.vif.rd_lat[r] != kept_rd_lat[r] || env.vif.wck_code[r] != kept_wck_code[r]
          || env.vif.ca_code[r] != kept_ca_code[r])
        mask |= 1 << r;
    end
    return mask;
  endfunction

  function void check_kept_ports(string when);
    tb_log::check(changed_ranks() == 0, $sformatf(
                  "%s: code ports of rank mask 0x%0h changed by a core reset", when, changed_ranks()));
    tb_log::check(
        !env.vif.trn_req && !env.vif.phyupd_req && !env.vif.ctrlupd_ack && env.vif.intr == '0,
        $sformatf("%s: control outputs not idle", when));
  endfunction

  // Waits for the release of a bus kept through a core reset
  task wait_kept_release(string when);
    longint limit = env.cycle + 2000;
    while (env.cycle < limit && (env.vif.trn_req || env.vif.trn_gnt)) env.wait_cycles(1);
    tb_log::check(!env.vif.trn_req && !env.vif.trn_gnt, $sformatf(
                  "%s: bus kept through the core reset not released", when));
  endtask

  function void check_reset_ports(string when);
    for (int r = 0; r < build.num_ranks; r++) begin
      tb_log::check(env.vif.rd_code[r] == '0 && env.vif.wr_code[r] == '0, $sformatf(
                    "%s: rank %0d codes not at reset value", when, r));
      for (int lane = 0; lane < NUM_LANES; lane++)
      tb_log::check(env.vif.rd_vref[r][lane] == 7'd64, $sformatf(
                    "%s: rank %0d lane %0d read Vref %0d", when, r, lane, env.vif.rd_vref[r][lane]
                    ));
    end
    tb_log::check(
        !env.vif.trn_req && !env.vif.phyupd_req && !env.vif.ctrlupd_ack && env.vif.intr == '0,
        $sformatf("%s: control outputs not idle", when));
  endfunction

  // Register accesses: RW fields, PSTRB, unmapped, misaligned, read-only
  task check_register_access();
    logic [31:0] value;
    logic [31:0] data;
    bit error;
    foreach (regs[i]) begin
      data = $urandom;
      // pins 56 to 71 stay legal when inverted for the strobe write
      if (regs[i].address == REG_RES_SEL) data[6:0] = 7'(rand_range(56, 71));
      env.apb.write_ok(regs[i].address, data);
      env.apb.read_expect(regs[i].address, data & regs[i].writable, "RW field");
      env.apb.write_ok(regs[i].address, ~data, 4'b0101);
      env.apb.read_expect(regs[i].address,
                          {data[31:24], ~data[23:16], data[15:8], ~data[7:0]} & regs[i].writable,
                          "PSTRB write");
      env.apb.write_ok(regs[i].address, regs[i].reset_value);
    end
    env.apb.write(REG_ID, 32'hFFFF_FFFF, error);
    tb_log::check(error, "write to ID without PSLVERR");
    env.apb.read_expect(REG_ID, THN_ID_VALUE, "ID after write");
    env.apb.read(12'h050, value, error);
    tb_log::check(error && value == 0, "unmapped read 0x050 not refused with 0");
    env.apb.read(12'h7F0, value, error);
    tb_log::check(error && value == 0, "unmapped read 0x7F0 not refused with 0");
    env.apb.write(12'h022, 32'h1234, error);
    tb_log::check(error, "misaligned write without PSLVERR");
    env.apb.read_expect(REG_SEQ_CFG, 32'h0400_0000, "misaligned write had an effect");
    env.apb.write(REG_RES_SEL, 32'd72, error);
    tb_log::check(error, "RES_SEL pin 72 not refused");
    env.apb.write_ok(12'(REG_PROFILE0 + 12), 32'hFFFF_FFFF);
    env.apb.read_expect(12'(REG_PROFILE0 + 12), 32'h0007_03FF,
                        "PROFILE word 3, gate offset and fine passes only");

    // the loop above left every profile at its reset value
    foreach (env.profiles[index]) env.profiles[index] = reset_profile();
    env.program_fine_passes(test_fine_passes);
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    env.apb.write_ok(REG_INTR_TEST, 32'h1F);
    env.apb.read_expect(REG_INTR_STATE, 32'h1F, "INTR_TEST");
    env.wait_cycles(4);
    tb_log::check(env.vif.intr == 5'h1F, "o_intr does not follow INTR_TEST");
    env.apb.write_ok(REG_INTR_STATE, 32'h05);
    env.apb.read_expect(REG_INTR_STATE, 32'h1A, "INTR_STATE write-one-to-clear");
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.apb.read_expect(REG_INTR_TEST, 32'h0, "INTR_TEST reads 0");
    env.apb.read_expect(REG_CTRL, 32'h0, "CTRL reads 0");
  endtask

  // TABLE WINDOW
  task check_table_window();
    tbl_entry_t entry = {$urandom, $urandom, $urandom, $urandom};
    logic [127:0] bits = entry;
    int index = rand_range(100, 127);
    env.table_.place(index, entry);
    env.table_.load_entry(env.apb, index);
    for (int word = 0; word < 4; word++)
      env.apb.read_expect(12'(REG_TABLE_BASE + 16 * index + 4 * word), bits[32*word+:32],
                          "table word");
    env.apb.write_ok(12'(REG_TABLE_BASE + 16 * index), ~bits[31:0], 4'b0011);
    env.apb.read_expect(12'(REG_TABLE_BASE + 16 * index), bits[31:0], "table word 0 before word 3");
    env.apb.write_ok(12'(REG_TABLE_BASE + 16 * index + 12), bits[127:96]);
    bits[15:0] = ~bits[15:0];
    env.apb.read_expect(12'(REG_TABLE_BASE + 16 * index), bits[31:0],
                        "table word 0 after a strobed write");
    env.table_.place(index, tbl_entry_t'('0));
    env.table_.load_entry(env.apb, index);
  endtask

  // READ-EYE FLOW
  task setup_block();
    env.power_up();
    env.init_block();
  endtask

  task build_read_eye(int rank_mask, int lane_mask, int bursts);
    logic [15:0] pattern = 16'($urandom);
    logic [ 8:0] invert = 9'($urandom);
    env.program_rdc(pattern, invert);
    env.table_.clear();
    flow_start =
        env.table_.read_eye_flow(rank_mask, lane_mask, 0, bursts, pattern, invert, eye_index);
    env.table_.load(env.apb);
  endtask

  function void plan_read_eye(eye_result_t expected, bit abortable, int start);
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    eye_ranks[eye_index] = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      if (expected.ran_rank[r] && !(expected.cause == CAUSE_PROFILE && expected.failed_rank == r))
        eye_ranks[eye_index][r] = 1'b1;
    end
    stop[eye_index] = !expected.passed;
    env.plan_sequence(start, eye_ranks, stop, abortable, items);
    env.sb.expect_frames(items);
  endfunction

  // Runs one read-eye sequence and checks it against the reference model
  task run_read_eye(int rank_mask, int lane_mask, int bursts, output eye_result_t expected,
                    input bit build_table = 1'b1);
    bit done;
    bit failed;
    if (build_table) build_read_eye(rank_mask, lane_mask, bursts);
    expected = env.ref_.read_eye(rank_mask, lane_mask, env.profiles[0], bursts);
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, rank_mask, lane_mask, 1'b1);
      env.adopt_codes(expected, lane_mask);
    end
  endtask

  task check_outcome(eye_result_t expected, bit done, bit failed);
    logic [31:0] value;
    longint sequence_end = env.end_cycle;
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::info($sformatf(
                 "sequence ended: done %0b error %0b ERR_INFO 0x%08h, reference passed %0b cause %0d pin %0d, %0d points",
                 done,
                 failed,
                 value,
                 expected.passed,
                 expected.cause,
                 expected.error_pin,
                 expected.points
                 ));
    tb_log::check(done == expected.passed && failed == !expected.passed, $sformatf(
                  "sequence ended with done %0b error %0b ERR_INFO 0x%08h, reference passed %0b cause %0d",
                  done,
                  failed,
                  value,
                  expected.passed,
                  expected.cause
                  ));
    if (!expected.passed) begin
      tb_log::check(value[3:0] == expected.cause, $sformatf(
                    "ERR_INFO cause %0d, reference %0d", value[3:0], expected.cause));
      tb_log::check(value[14:8] == eye_index, $sformatf(
                    "ERR_INFO entry %0d, reference %0d", value[14:8], eye_index));
      if (expected.cause == CAUSE_NO_WINDOW)
        tb_log::check(value[22:16] == expected.error_pin, $sformatf(
                      "ERR_INFO pin %0d, reference %0d", value[22:16], expected.error_pin));
    end else begin
      tb_log::check(value[3:0] == CAUSE_NONE, $sformatf(
                    "ERR_INFO cause %0d after a passing sequence", value[3:0]));
    end
    // A round that the sequence's commit made due may already have raised
    // o_trn_req again (see Due round)
    env.apb.read_ok(REG_STATUS, value);
    if (env.sb.trn_req_rise_cycle <= sequence_end)
      tb_log::check(value[1:0] == 2'b00, $sformatf(
                    "STATUS busy/bus held 0x%08h after the end", value));
    if (expected.passed)
      tb_log::check(value[16+DEP_RD_EYE], $sformatf(
                    "STATUS passed steps 0x%02h lacks the read eye", value[21:16]));
  endtask

  // Codes at the ports must equal the reference's committed set
  function void check_ports_committed(string when);
    for (int r = 0; r < build.num_ranks; r++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        if (env.vif.rd_code[r][pin] != env.ref_.live_code[r][pin]) begin
          tb_log::error($sformatf(
                        "%s: rank %0d pin %0d shows code %0d, last committed %0d",
                        when,
                        r,
                        pin,
                        env.vif.rd_code[r][pin],
                        env.ref_.live_code[r][pin]
                        ));
          return;
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        tb_log::check(env.vif.rd_vref[r][lane] == env.ref_.live_vref[r][lane], $sformatf(
                      "%s: rank %0d lane %0d shows Vref %0d, last committed %0d",
                      when,
                      r,
                      lane,
                      env.vif.rd_vref[r][lane],
                      env.ref_.live_vref[r][lane]
                      ));
      end
    end
  endfunction

  // Default sweep: codes 0 to 120, Vref 32 to 92
  virtual function void default_eyes(int jitter);
    settled_eyes(0, 120, 18, 26, 40, 84, jitter, env.profiles[0], all_ranks, all_lanes);
  endfunction

  // Eyes are drawn again until the jitter cannot change the outcome
  function void settled_eyes(int code_low, int code_high, int width_low, int width_high,
                             int vref_low, int vref_high, int jitter, profile_cfg_t profile,
                             int rank_mask, int lane_mask);
    report_settled(draw_eyes(code_low, code_high, width_low, width_high, vref_low, vref_high,
                             jitter, profile, rank_mask, lane_mask), jitter);
  endfunction

  // Number of draws, 0 when some lane did not settle
  function int draw_eyes(int code_low, int code_high, int width_low, int width_high, int vref_low,
                         int vref_high, int jitter, profile_cfg_t profile, int rank_mask,
                         int lane_mask);
    env.phy.jitter = jitter;
    return env.ref_.draw_settled(code_low, code_high, width_low, width_high, vref_low, vref_high,
                                 profile, rank_mask, lane_mask, 1'b0);
  endfunction

  function void report_settled(int draws, int jitter);
    tb_log::check(draws > 0, $sformatf("eyes of some lane not settled under jitter %0d", jitter));
    if (draws > 1) tb_log::info($sformatf("eyes drawn %0d times for jitter %0d", draws, jitter));
    forget_training();
  endfunction

  // Default write eyes, drawn again until a write eye at the present
  // jitter, and at least 1, has an outcome the jitter cannot change
  function void default_write_eyes(profile_cfg_t profile);
    int jitter = env.phy.jitter;
    int draws;
    env.phy.jitter = max_int(jitter, 1);
    draws = env.ref_.draw_settled(0, 120, 18, 26, 40, 84, profile, all_ranks, all_lanes, 1'b1);
    tb_log::check(draws > 0, $sformatf(
                  "write eyes of some lane not settled under jitter %0d", env.phy.jitter));
    if (draws > 1) tb_log::info($sformatf("write eyes drawn %0d times", draws));
    env.phy.jitter = jitter;
  endfunction

  // New hidden eyes make every trained code stale
  function void forget_training();
    env.ref_.clear_visits();
    foreach (env.ctrl.trained[r, l]) env.ctrl.trained[r][l] = 1'b0;
  endfunction

  // TESTS
  task test_smoke();
    eye_result_t expected;
    env.power_up();
    env.phase = "register access";
    check_reset_values("after power-up");
    env.init_block();
    check_register_access();
    check_table_window();
    default_eyes(0);
    env.phase = "read eye of lane 0";
    run_read_eye(1, 8'h01, 3, expected);
    check_ports_committed("after smoke");
    if (build.num_ranks < MAX_RANKS) absent_rank_reads_zero();

    env.phase = "mode register read";
    mode_register_read();

    // START clears the error counters, also of a lane that another step
    // measured at its live code because it shares the channel
    env.phase = "read eyes of lanes 1 and 0";
    run_read_eye(1, 8'h02, 3, expected);
    run_read_eye(1, 8'h01, 3, expected);
    check_ports_committed("after the second lane");
  endtask

  // RES registers of a rank at or above NUM_RANKS read 0. RES_ERRCNT
  // ignores the rank bit and is left out.
  task absent_rank_reads_zero();
    env.apb.write_ok(REG_RES_SEL, {23'b0, 1'b1, 1'b0, 7'(rand_range(0, PINS_PER_LANE - 1))});
    env.apb.read_expect(REG_RES_CODE, 32'h0, "RES_CODE of an absent rank");
    env.apb.read_expect(REG_RES_RD_WIN, 32'h0, "RES_RD_WIN of an absent rank");
    env.apb.read_expect(REG_RES_WR_WIN, 32'h0, "RES_WR_WIN of an absent rank");
    env.apb.read_expect(REG_RES_LANE, 32'h0, "RES_LANE of an absent rank");
    env.apb.read_expect(REG_RES_LANE2, 32'h0, "RES_LANE2 of an absent rank");
    env.apb.write_ok(REG_RES_SEL, 32'h0);
  endtask

  // MRW then MRR on the channel of lanes 2 and 3: the value comes from lane 2,
  // the last rank read is the one left in MRR_DATA
  task mode_register_read();
    bit done;
    bit failed;
    int last_rank = build.num_ranks - 1;
    logic [7:0] value = 8'($urandom);
    frame_item_t items[$];
    int eye_ranks[int];
    int stop[int];
    logic [7:0] untouched = env.dram[0].mode_reg[0][LP5X_MR_RDC_PAT_LO];
    env.table_.clear();
    flow_start = env.table_.command(all_ranks, 8'h0C, lp5x_mrw(LP5X_MR_RDC_PAT_LO, value), 6);
    void'(env.table_.wait_entry(20));
    void'(env.table_.mode_read(all_ranks, 8'h0C, LP5X_MR_RDC_PAT_LO, 30));
    void'(env.table_.mode_read(1 << last_rank, 8'h04, LP5X_MR_VENDOR, 30));
    void'(env.table_.end_entry());
    env.table_.load(env.apb);
    env.plan_sequence(flow_start, eye_ranks, stop, 1'b0, items);
    env.sb.expect_frames(items);
    env.start_sequence(flow_start);
    env.wait_sequence_end(done, failed);
    tb_log::check(done && !failed, "MRR sequence did not end with SEQ_DONE");
    env.apb.read_expect(REG_MRR_DATA, {23'b0, 1'b1, env.dram[last_rank].mode_reg[1][LP5X_MR_VENDOR]
                        }, "MRR_DATA after the vendor read", 32'h1FF);
    tb_log::check(
        env.dram[0].mode_reg[1][LP5X_MR_RDC_PAT_LO] == value
                  && env.dram[last_rank].mode_reg[1][LP5X_MR_RDC_PAT_LO] == value,
        "MRW did not reach both ranks of channel 1");
    tb_log::check(env.dram[0].mode_reg[0][LP5X_MR_RDC_PAT_LO] == untouched,
                  "MRW reached channel 0, which was not addressed");
  endtask

  task test_rd_eye_all();
    eye_result_t expected;
    logic [31:0] cycles;
    bit done;
    bit failed;
    setup_block();
    default_eyes(2);
    run_read_eye(all_ranks, all_lanes, 3, expected);
    env.apb.read_ok(REG_TRAIN_CYCLES, cycles);
    tb_log::check(
        abs_int(int'(cycles) - int'(env.end_cycle - env.start_cycle)) < 200, $sformatf(
        "TRAIN_CYCLES %0d, testbench counted about %0d", cycles, env.end_cycle - env.start_cycle));
    $display("MEASURED train_cycles_rd_eye=%0d", cycles);
    env.ctrl.traffic_percent = 40;
    env.wait_cycles(20000);
    env.ctrl.traffic_percent = 0;
    tb_log::check(env.sb.live_beats_checked > 0, "no live read was checked");
    start_during_low_power();

    // retrain with START and RESUME written while the sequence runs, which
    // must both be ignored
    build_read_eye(all_ranks, all_lanes, 3);
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    // A read eye of one rank takes about 16,000 cycles, so both writes land
    // while it runs. A RESUME after the end would start it again.
    env.wait_cycles(rand_range(2000, 8000));
    tb_log::check(env.vif.trn_req, "the sequence ended before START was written again");
    env.apb.write_ok(REG_CTRL, 32'h1);
    env.wait_cycles(rand_range(100, 2000));
    tb_log::check(env.vif.trn_req, "the sequence ended before RESUME was written");
    env.apb.write_ok(REG_CTRL, 32'h4);
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
    env.adopt_codes(expected, all_lanes);
  endtask

  // START written while low power is acknowledged is ignored, also after
  // the low-power period ends
  task start_during_low_power();
    logic [31:0] value;
    longint limit;
    int hold_min = env.ctrl.lp_hold_min;
    int hold_max = env.ctrl.lp_hold_max;
    env.ctrl.lp_hold_min = 3000;
    env.ctrl.lp_hold_max = 3000;
    env.ctrl.lp_timer = 0;
    limit = env.cycle + 2000;
    while (env.cycle < limit && !env.vif.lp_ack) env.wait_cycles(1);
    tb_log::check(env.vif.lp_ack, "low-power request not acknowledged");
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.apb.write_ok(REG_CTRL, 32'h1);
    while (env.vif.lp_req) begin
      tb_log::check(!env.vif.trn_req, "START taken while low power is acknowledged");
      env.wait_cycles(1);
    end
    repeat (500) begin
      tb_log::check(!env.vif.trn_req, "START during low power taken after it ended");
      env.wait_cycles(1);
    end
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[1:0] == 2'b00, $sformatf("STATUS 0x%08h after an ignored START", value));
    env.ctrl.lp_hold_min = hold_min;
    env.ctrl.lp_hold_max = hold_max;
    env.ctrl.lp_timer = -1;
  endtask

  function profile_cfg_t random_profile(output int code_low, output int code_high);
    profile_cfg_t profile = default_profile();
    profile.delay_step = rand_range(3, 12);
    profile.delay_count = rand_range(12, 32);
    profile.delay_start = rand_range(0, 1023 - (profile.delay_count - 1) * profile.delay_step);
    profile.vref_step = rand_range(1, 6);
    profile.vref_count = rand_range(4, 16);
    profile.vref_start = rand_range(0, 127 - (profile.vref_count - 1) * profile.vref_step);
    profile.min_margin = rand_range(2, 8);
    profile.settle = rand_range(0, 40);
    code_low = profile.delay_start;
    code_high = profile.delay_start + (profile.delay_count - 1) * profile.delay_step;
    return profile;
  endfunction

  task random_read_eye(int jitter);
    eye_result_t expected;
    profile_cfg_t profile;
    int code_low;
    int code_high;
    int width_high;
    int vref_low;
    int vref_high;
    int rank_mask;
    int lane_mask;
    int bursts;
    int draws = 0;
    // A profile whose sweep leaves some lane without eyes that the jitter
    // cannot change is drawn again, so the outcome never rests on the vote.
    for (int attempt = 0; attempt < 20 && draws == 0; attempt++) begin
      // a coarse step at or below the jitter can split a run at its end
      do profile = random_profile(code_low, code_high); while (profile.delay_step <= jitter);
      width_high = min_int(40, (code_high - code_low) / 2 - 8);
      vref_low = profile.vref_start;
      vref_high = profile.vref_start + (profile.vref_count - 1) * profile.vref_step;
      env.program_profile(0, profile);
      rank_mask = rand_range(1, all_ranks);
      lane_mask = rand_range(1, 255);
      draws = draw_eyes(code_low, code_high, max_int(profile.min_margin + 6, width_high - 14),
                        width_high, vref_low, vref_high, jitter, profile, rank_mask, lane_mask);
    end
    report_settled(draws, jitter);
    env.ctrl.grant_delay_min = rand_range(0, 50);
    env.ctrl.grant_delay_max = env.ctrl.grant_delay_min + rand_range(0, 400);
    bursts = rand_range(1, 5);
    tb_log::info($sformatf(
                 "random read eye: ranks %b lanes %b bursts %0d jitter %0d, delay %0d+%0d*%0d, Vref %0d+%0d*%0d, margin %0d, settle %0d",
                 rank_mask,
                 lane_mask,
                 bursts,
                 jitter,
                 profile.delay_start,
                 profile.delay_step,
                 profile.delay_count,
                 profile.vref_start,
                 profile.vref_step,
                 profile.vref_count,
                 profile.min_margin,
                 profile.settle
                 ));
    run_read_eye(rank_mask, lane_mask, bursts, expected);
  endtask

  // Controller updates and low-power periods at random. Switches only
  // while no training runs, since a switch aborts it.
  function void random_controller(bit switches);
    env.ctrl.ctrlupd_interval = rand_range(300, 4000);
    env.ctrl.switch_percent = switches ? rand_range(10, 50) : 0;
    env.ctrl.lp_interval = rand_range(1000, 8000);
    env.ctrl.collapse_percent = rand_range(0, 50);
    env.ctrl.ctrlupd_timer = env.ctrl.next_interval(env.ctrl.ctrlupd_interval);
    env.ctrl.lp_timer = env.ctrl.next_interval(env.ctrl.lp_interval);
  endfunction

  task test_rd_eye_random();
    setup_block();
    for (int round = 0; round < 3; round++) begin
      random_controller(1'b0);
      random_read_eye(rand_range(0, 3));
      random_controller(1'b1);
      env.ctrl.traffic_percent = rand_range(5, 60);
      env.wait_cycles(rand_range(5000, 20000));
      env.ctrl.traffic_percent = 0;
      env.ctrl.switch_percent  = 0;
    end
    tb_log::check(env.sb.ctrlupd_acks > 0 && env.ctrl.lp_periods > 0, $sformatf(
                  "random controller: %0d controller updates, %0d low-power periods",
                  env.sb.ctrlupd_acks,
                  env.ctrl.lp_periods
                  ));
  endtask

  // An eye with a persistent hole on one coarse point splits into two runs
  // Wide eyes over codes 0 to 248, each split off center by a persistent hole
  // on one coarse point, so the wider part still meets the minimum margin
  task test_two_region();
    eye_result_t expected;
    profile_cfg_t profile = default_profile();
    int split = 0;
    setup_block();
    profile.delay_count = 32;
    env.program_profile(0, profile);
    env.phy.randomize_eyes(0, 248, 30, 40, 40, 84);
    env.phy.jitter = 0;
    forget_training();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        int pin = lane * PINS_PER_LANE + rand_range(0, 8);
        int offset = rand_range(10, 20) * (($urandom_range(0, 1) == 0) ? -1 : 1);
        int position = (env.phy.center[r][pin] + offset + 4) / 8;
        env.phy.set_hole(r, pin, HOLE_PERSISTENT, 8 * position - 1, 8 * position + 1);
      end
    end
    env.ref_.clear_visits();
    run_read_eye(all_ranks, all_lanes, 3, expected);
    foreach (expected.two_region[r, pin]) if (expected.two_region[r][pin]) split++;
    tb_log::check(
        expected.passed && split >= build.num_ranks * NUM_LANES / 2, $sformatf(
        "two-region setup: reference passed %0b with %0d split pins", expected.passed, split));
  endtask

  task test_lone_fail();
    eye_result_t expected;
    setup_block();
    default_eyes(0);
    for (int r = 0; r < MAX_RANKS; r++) begin
      int pin = 2;
      int position = env.phy.center[r][pin] / 8;
      env.phy.set_hole(r, pin, HOLE_INTERMITTENT, 8 * position, 8 * position);
      pin = PINS_PER_LANE + 3;
      position = env.phy.center[r][pin] / 8;
      env.phy.set_hole(r, pin, HOLE_PERSISTENT, 8 * position, 8 * position);
    end
    env.ref_.clear_visits();
    run_read_eye(all_ranks, 8'h03, 3, expected);
    for (int r = 0; r < build.num_ranks; r++) begin
      tb_log::check(!expected.two_region[r][2] && expected.two_region[r][PINS_PER_LANE+3],
                    "lone-fail setup did not give one bridged and one split eye in the reference");
    end
  endtask

  task test_edge_of_range();
    eye_result_t  expected;
    profile_cfg_t profile = default_profile();
    setup_block();
    profile.delay_start = 40;
    profile.delay_count = 16;  // codes 40 to 160
    env.program_profile(0, profile);
    default_eyes(0);
    for (int r = 0; r < MAX_RANKS; r++) begin
      for (int pin = 0; pin < NUM_PINS; pin++) begin
        int lane = pin / PINS_PER_LANE;
        env.phy.half_width[r][pin] = 24;
        // even lanes hang off the start, odd lanes off the end
        env.phy.center[r][pin] = (lane % 2 == 0) ? 40 + rand_range(0, 8) : 160 - rand_range(0, 8);
      end
    end
    run_read_eye(all_ranks, all_lanes, 3, expected);
    for (int r = 0; r < build.num_ranks; r++) begin
      tb_log::check(expected.left[r][0] == 40 && expected.right[r][PINS_PER_LANE] == 160, $sformatf(
                    "edge setup: rank %0d reference edges %0d and %0d do not touch the sweep ends",
                    r,
                    expected.left[r][0],
                    expected.right[r][PINS_PER_LANE]
                    ));
    end
  endtask

  task test_no_window();
    eye_result_t expected;
    setup_block();
    // a pin whose eye lies outside the sweep
    default_eyes(0);
    env.phy.center[0][13] = 600;
    env.phy.vref_slope[0][1] = 0;
    run_read_eye(all_ranks, all_lanes, 3, expected);
    tb_log::check(!expected.passed && expected.cause == CAUSE_NO_WINDOW && expected.error_pin == 13,
                  "reference did not predict NO_WINDOW on pin 13");
    check_ports_committed("after NO_WINDOW");
    // a pin with a window below the minimum margin
    default_eyes(0);
    for (int pin = 27; pin < 36; pin++) env.phy.center[0][pin] = env.phy.center[0][30];
    env.phy.half_width[0][30] = 5;
    env.phy.vref_slope[0][3]  = 0;
    run_read_eye(all_ranks, all_lanes, 3, expected);
    // every pin of the lane shares the lane margins without per-bit deskew
    tb_log::check(
        !expected.passed && expected.cause == CAUSE_NO_WINDOW
                  && expected.error_pin == (build.per_bit_deskew ? 30 : 27),
        "reference did not predict NO_WINDOW on the narrow pin or its lane");
    check_ports_committed("after a narrow window");
    // errors found before the step starts issue nothing and run no exit
    step_error_before_start(1 << DEP_RD_EYE, all_lanes, CAUSE_DEP_UNMET);
    step_error_before_start(0, 0, CAUSE_ILLEGAL);
    // an illegal profile
    begin
      profile_cfg_t profile = default_profile();
      profile.delay_count = 40;
      env.program_profile(0, profile);
      default_eyes(0);
      run_read_eye(all_ranks, all_lanes, 3, expected);
      tb_log::check(expected.cause == CAUSE_PROFILE, "reference did not predict PROFILE");
    end
  endtask

  // A read-eye step that fails before it starts, as the first entry
  task step_error_before_start(int dependency, int lane_mask, int cause);
    frame_item_t items[$];
    logic [31:0] value;
    int exit_index;
    bit done;
    bit failed;
    env.table_.clear();
    eye_index = env.table_.read_eye(all_ranks, lane_mask, 0, 3, 0, dependency);
    void'(env.table_.end_entry());
    exit_index = env.table_.exit_flow(all_ranks, all_lanes);
    env.table_.entries[eye_index].exit_idx = tbl_idx_t'(exit_index);
    env.table_.load(env.apb);
    env.sb.expect_frames(items);
    env.start_sequence(eye_index);
    env.wait_sequence_end(done, failed);
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(failed && !done && value[3:0] == cause && value[14:8] == eye_index, $sformatf(
                  "step error before the start: done %0b error %0b ERR_INFO 0x%08h, expected cause %0d",
                  done,
                  failed,
                  value,
                  cause
                  ));
  endtask

  // Aborts in the middle of a read-eye step
  task abort_mid_eye(bit by_switch, output bit aborted_ok);
    eye_result_t expected;
    bit done;
    bit failed;
    logic [31:0] value;
    int trigger = rand_range(20, 900);  // inside rank 0 of the default profile
    int old_fsp = env.ctrl.live_fsp;
    frame_item_t items[$];
    eye_result_t none;
    env.ctrl.ctrlupd_interval = 0;
    env.ctrl.ctrlupd_timer = -1;
    env.ctrl.lp_interval = 0;
    env.ctrl.lp_timer = -1;
    build_read_eye(all_ranks, all_lanes, 3);
    none.passed = 1'b0;
    none.cause  = by_switch ? CAUSE_ABORT_FSP : CAUSE_ABORT_FW;
    foreach (none.ran_rank[r]) none.ran_rank[r] = 1'b1;
    none.failed_rank = 0;
    env.ref_.reload();
    plan_read_eye(none, 1'b1, flow_start);
    env.start_sequence(flow_start);
    while (env.sb.read_frames_in_step < trigger && !env.vif.intr[INTR_SEQ_DONE]) env.wait_cycles(1);
    if (by_switch) begin
      env.ctrl.force_fsp = (old_fsp + 1) % NUM_FSP;
      env.ctrl.force_ctrlupd = 1'b1;
    end else begin
      env.apb.write_ok(REG_CTRL, 32'h2);
    end
    env.wait_sequence_end(done, failed);
    tb_log::check(failed && !done, "abort did not end the sequence with SEQ_ERROR");
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(
        value[3:0] == none.cause && value[14:8] == eye_index, $sformatf(
        "ERR_INFO 0x%08h after an abort, expected cause %0d entry %0d", value, none.cause, eye_index
        ));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[2], "STATUS.aborted not set");
    // A switch to a trained set point loads its rows once the bus is free
    if (!by_switch) check_ports_committed("after the abort");
    if (by_switch) begin
      env.wait_cycles(200);
      check_ports_committed("after the abort and its switch");
      tb_log::check(env.ctrl.live_fsp != old_fsp, "set-point switch not acknowledged");
      tb_log::check(
          env.sb.ctrlupd_ack_cycle > env.sb.trn_req_fall_cycle
                    && env.sb.ctrlupd_ack_cycle >= env.sb.trn_gnt_fall_cycle
                    && env.sb.trn_gnt_fall_cycle >= env.sb.trn_req_fall_cycle,
          $sformatf(
          "o_ctrlupd_ack at cycle %0d, o_trn_req fell at %0d and i_trn_gnt at %0d",
          env.sb.ctrlupd_ack_cycle,
          env.sb.trn_req_fall_cycle,
          env.sb.trn_gnt_fall_cycle
          ));
      env.apb.read_ok(REG_FSP_STATUS, value);
      tb_log::check(value[1:0] == env.ctrl.live_fsp, $sformatf(
                    "FSP_STATUS live %0d, expected %0d", value[1:0], env.ctrl.live_fsp));
      // A switch to a trained set point loads it and leaves FSP_UNTRAINED
      // clear (Specification, Set-point switch).
      env.apb.read_ok(REG_INTR_STATE, value);
      tb_log::check(value[INTR_FSP_UNTRAINED] == !env.ref_.fsp_valid[env.ctrl.live_fsp], $sformatf(
                    "FSP_UNTRAINED %0b after a switch to set point %0d, which is %s",
                    value[INTR_FSP_UNTRAINED], env.ctrl.live_fsp,
                    env.ref_.fsp_valid[env.ctrl.live_fsp] ? "trained" : "untrained"));
    end
    aborted_ok = failed;
  endtask

  task resume_after_abort();
    eye_result_t expected;
    bit done;
    bit failed;
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flow_start);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.control(32'h4);
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
      env.adopt_codes(expected, all_lanes);
    end
  endtask

  task test_abort_fw();
    bit aborted;
    setup_block();
    default_eyes(1);

    // an abort when nothing runs is ignored
    env.apb.write_ok(REG_CTRL, 32'h2);
    env.wait_cycles(50);
    env.apb.read_expect(REG_INTR_STATE, 32'h0, "INTR_STATE after an idle abort");
    env.apb.read_expect(REG_STATUS, 32'h0, "STATUS after an idle abort", 32'h0000_0007);

    abort_mid_eye(1'b0, aborted);
    resume_after_abort();
    abort_second_step();
  endtask

  // The first of two steps passes, the second is aborted. RESUME restarts at
  // the entry after the first step, so the training-mode entry runs again and
  // the dependency of the second step is still met.
  task abort_second_step();
    eye_result_t first;
    eye_result_t second;
    eye_result_t none;
    int first_eye;
    int second_eye;
    int eye_ranks[int];
    int stop[int];
    int trigger = rand_range(20, 900);
    frame_item_t items[$];
    logic [15:0] pattern = 16'($urandom);
    logic [8:0] invert = 9'($urandom);
    logic [31:0] value;
    bit done;
    bit failed;

    default_eyes(1);
    env.program_rdc(pattern, invert);
    env.table_.clear();
    flow_start = env.table_.two_step_flow(all_ranks, 8'h0F, 8'hF0, 0, 3, pattern, invert, first_eye,
                                          second_eye);
    env.table_.load(env.apb);
    first = env.ref_.read_eye(all_ranks, 8'h0F, env.profiles[0], 3);
    tb_log::check(first.passed, "two-step setup: the reference fails the first step");
    eye_ranks[first_eye]  = 0;
    eye_ranks[second_eye] = 0;
    for (int r = 0; r < build.num_ranks; r++) begin
      eye_ranks[first_eye][r]  = 1'b1;
      eye_ranks[second_eye][r] = 1'b1;
    end
    stop[second_eye] = 1;
    env.plan_sequence(flow_start, eye_ranks, stop, 1'b1, items);
    env.sb.expect_frames(items);
    env.start_sequence(flow_start);
    while (!(env.sb.last_entry == second_eye && env.sb.reads_in_entry >= trigger)
           && !env.vif.intr[INTR_SEQ_DONE] && !env.vif.intr[INTR_SEQ_ERROR])
      env.wait_cycles(1);
    env.apb.write_ok(REG_CTRL, 32'h2);
    env.wait_sequence_end(done, failed);
    tb_log::check(failed && !done, "abort of the second step did not end with SEQ_ERROR");
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(
        value[3:0] == CAUSE_ABORT_FW && value[14:8] == second_eye, $sformatf(
        "ERR_INFO 0x%08h after an abort of the second step, expected entry %0d", value, second_eye
        ));
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(
        value[2] && value[16+DEP_RD_EYE], $sformatf(
        "STATUS 0x%08h after the abort lacks the aborted flag or the passed read eye", value));
    env.check_eye_results(first, all_ranks, 8'h0F, 1'b0);
    env.adopt_codes(first, 8'h0F);
    check_ports_committed("after the abort of the second step");

    second = env.ref_.read_eye(all_ranks, 8'hF0, env.profiles[0], 3);
    eye_index = second_eye;
    plan_read_eye(second, 1'b0, first_eye + 1);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.control(32'h4);
    env.wait_sequence_end(done, failed);
    check_outcome(second, done, failed);
    if (second.passed) begin
      env.check_eye_results(second, all_ranks, 8'hF0, 1'b0);
      env.adopt_codes(second, 8'hF0);
    end
  endtask

  task test_abort_switch();
    bit aborted;
    eye_result_t expected;
    setup_block();
    default_eyes(1);
    abort_mid_eye(1'b1, aborted);
    run_read_eye(all_ranks, all_lanes, 3, expected);
    update_while_request_waits(1'b0);
    update_while_request_waits(1'b1);
  endtask

  // A controller update while o_trn_req waits for its grant is acknowledged.
  // A live-FSP update leaves the sequence to run once granted. A switch
  // aborts it with ABORT_FSP, and the request drops after the grant without
  // a frame.
  task update_while_request_waits(bit switch_fsp);
    eye_result_t expected;
    eye_result_t none;
    frame_item_t items[$];
    logic [31:0] value;
    int old_fsp = env.ctrl.live_fsp;
    int grant_min = env.ctrl.grant_delay_min;
    int grant_max = env.ctrl.grant_delay_max;
    longint limit;
    bit done;
    bit failed;

    env.ctrl.grant_delay_min = 600;
    env.ctrl.grant_delay_max = 800;
    build_read_eye(all_ranks, all_lanes, 2);
    if (switch_fsp) begin
      items.delete();
      env.sb.expect_frames(items);
    end else begin
      expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 2);
      plan_read_eye(expected, 1'b0, flow_start);
    end
    env.start_sequence(flow_start);
    env.wait_cycles(rand_range(20, 200));
    tb_log::check(env.vif.trn_req && !env.vif.trn_gnt, "o_trn_req not waiting for its grant");
    env.ctrl.force_fsp = switch_fsp ? (old_fsp + 1) % NUM_FSP : old_fsp;
    env.ctrl.force_ctrlupd = 1'b1;
    limit = env.cycle + 100;
    while (env.cycle < limit && !env.vif.ctrlupd_ack) env.wait_cycles(1);
    tb_log::check(env.vif.ctrlupd_ack && env.vif.trn_req && !env.vif.trn_gnt, $sformatf(
                  "%s while o_trn_req waits: o_ctrlupd_ack %0b o_trn_req %0b i_trn_gnt %0b",
                  switch_fsp ? "switch" : "controller update",
                  env.vif.ctrlupd_ack,
                  env.vif.trn_req,
                  env.vif.trn_gnt
                  ));
    env.wait_sequence_end(done, failed);
    env.ctrl.grant_delay_min = grant_min;
    env.ctrl.grant_delay_max = grant_max;
    if (!switch_fsp) begin
      check_outcome(expected, done, failed);
      if (expected.passed) begin
        env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
        env.adopt_codes(expected, all_lanes);
      end
      return;
    end
    tb_log::check(failed && !done && env.sb.frames_seen == env.sb.frames_matched,
                  "switch while the request waited did not end the sequence with SEQ_ERROR");
    tb_log::check(
        env.sb.trn_req_fall_cycle >= env.sb.trn_gnt_rise_cycle
                  && env.sb.trn_req_fall_cycle <= env.sb.trn_gnt_rise_cycle + 2,
        $sformatf(
        "o_trn_req fell at cycle %0d, the grant rose at %0d",
        env.sb.trn_req_fall_cycle,
        env.sb.trn_gnt_rise_cycle
        ));
    env.apb.read_ok(REG_ERR_INFO, value);
    tb_log::check(value[3:0] == CAUSE_ABORT_FSP, $sformatf(
                  "ERR_INFO 0x%08h after a switch while the request waited", value));
    env.apb.read_ok(REG_FSP_STATUS, value);
    tb_log::check(value[1:0] == env.ctrl.live_fsp && env.ctrl.live_fsp != old_fsp, $sformatf(
                  "FSP_STATUS live %0d, controller runs %0d", value[1:0], env.ctrl.live_fsp));
    check_ports_committed("after a switch while the request waited");
  endtask

  // An access in the first APB cycle after a core reset may be refused. If it
  // is refused it must have had no effect.
  task access_after_core_reset();
    bit error;
    bit read_error;
    logic [31:0] value;
    env.apb.read(REG_ID, value, read_error);
    tb_log::check(read_error || value == THN_ID_VALUE, $sformatf(
                  "first read after a core reset completed normally with 0x%08h", value));
    env.apb.write(REG_LP_CFG, 32'h3, error);
    env.apb.read(REG_LP_CFG, value, read_error);
    env.apb.wait_cycles(8);
    env.apb.read_ok(REG_LP_CFG, value);
    tb_log::check(value == (error ? 32'h8 : 32'h3), $sformatf(
                  "LP_CFG 0x%08h after an early write that returned PSLVERR %0b", value, error));
    env.apb.write_ok(REG_LP_CFG, 32'h8);
    env.apb.read_expect(REG_LP_CFG, 32'h8, "LP_CFG 8 cycles after reset");
  endtask

  // A word-3 table write in flight when a core reset starts. Either outcome
  // is allowed, but a completed write must have written the whole entry and
  // a refused one must have left it unchanged. The table itself is not reset.
  task table_write_cut(int reset_delay);
    int index = rand_range(100, 127);
    logic [127:0] old_bits;
    logic [127:0] new_bits = {$urandom, $urandom, $urandom, $urandom};
    logic [127:0] seen;
    logic [31:0] word;
    apb_access_t item;

    for (int w = 0; w < 4; w++) begin
      env.apb.read_ok(12'(REG_TABLE_BASE + 16 * index + 4 * w), word);
      old_bits[32*w+:32] = word;
    end
    for (int w = 0; w < 3; w++)
      env.apb.write_ok(12'(REG_TABLE_BASE + 16 * index + 4 * w), new_bits[32*w+:32]);
    item.write   = 1'b1;
    item.address = 12'(REG_TABLE_BASE + 16 * index + 12);
    item.wdata   = new_bits[127:96];
    item.strobe  = 4'hF;
    fork
      env.apb.access(item);
      begin
        env.wait_cycles(reset_delay);
        env.core_reset(40);
      end
    join
    tb_log::check(!item.aborted, $sformatf(
                  "table write cut by a core reset %0d cycles in never completed", reset_delay));
    access_after_core_reset();
    for (int w = 0; w < 4; w++) begin
      env.apb.read_ok(12'(REG_TABLE_BASE + 16 * index + 4 * w), word);
      seen[32*w+:32] = word;
    end
    tb_log::info($sformatf(
                 "table write cut %0d cycles in: PSLVERR %0b after %0d wait states",
                 reset_delay,
                 item.error,
                 item.wait_states
                 ));
    tb_log::check(seen === (item.error ? old_bits : new_bits), $sformatf(
                  "table entry %0d is 0x%032h after a cut write with PSLVERR %0b (old 0x%032h, new 0x%032h)",
                  index,
                  seen,
                  item.error,
                  old_bits,
                  new_bits
                  ));
    env.table_.place(index, tbl_entry_t'(seen));
  endtask

  task test_reset_core();
    eye_result_t expected;
    bit error;
    logic [31:0] value;
    longint first_cycles;
    int first_points;
    longint cut_limit;
    setup_block();
    default_eyes(1);
    run_read_eye(all_ranks, all_lanes, 3, expected);
    first_cycles = env.end_cycle - env.start_cycle;
    first_points = expected.points;
    keep_ports();

    // mid-traffic, with a table write in flight, early and late in its crossing
    env.ctrl.traffic_percent = 50;
    env.wait_cycles(3000);
    table_write_cut(rand_range(2, 8));
    env.ctrl.traffic_percent = 50;
    env.wait_cycles(500);
    table_write_cut(rand_range(9, 24));
    env.ctrl.traffic_percent = 50;
    env.wait_cycles(500);
    table_write_cut(rand_range(25, 60));
    env.wait_cycles(50);
    check_reset_registers("after a core reset in traffic");
    check_kept_ports("after a core reset in traffic");

    // an access while the core is in reset
    fork
      env.core_reset(200);
      begin
        env.wait_cycles(20);
        env.apb.write(REG_LP_CFG, 32'h1, error);
        tb_log::check(error, "APB write during a core reset completed without PSLVERR");
      end
    join
    access_after_core_reset();

    // mid-training
    default_eyes(1);
    build_read_eye(all_ranks, all_lanes, 3);
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    plan_read_eye(expected, 1'b1, flow_start);
    env.sb.relax_plan();
    env.start_sequence(flow_start);
    // The cut falls in the first three quarters of this training, whose
    // length is the first training's scaled by the reference point counts
    cut_limit = first_cycles * expected.points / max_int(first_points, 1) * 3 / 4;
    env.wait_cycles(rand_range(int'(cut_limit / 8), int'(cut_limit)));
    tb_log::check(env.vif.trn_req, $sformatf(
                  "sequence not running when the reset came (first training %0d cycles)",
                  first_cycles));
    env.core_reset(30);
    // The bus is kept through the reset. No set point was saved, so nothing
    // is reloaded, and each rank shows its codes from before the training
    // or, when the cut training had committed it, the trained ones.
    tb_log::check(env.vif.trn_req, "o_trn_req dropped in a core reset in training");
    wait_kept_release("core reset in training");
    tb_log::info($sformatf("core reset in training: ranks 0x%0h committed", changed_ranks()));
    if (changed_ranks() != 0) env.check_eye_results(expected, changed_ranks(), all_lanes, 1'b0);
    keep_ports();
    env.wait_cycles(2);
    check_kept_ports("after a core reset in training");
    env.wait_cycles(100);
    env.init_block();
    run_read_eye(all_ranks, all_lanes, 3, expected);
  endtask

  task test_reset_apb();
    eye_result_t expected;
    bit error;
    logic [31:0] value;
    bit done;
    bit failed;
    setup_block();
    default_eyes(1);
    build_read_eye(all_ranks, all_lanes, 3);
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    env.wait_cycles(2000);
    for (int round = 0; round < 4; round++) begin
      logic [31:0] data = 32'(rand_range(0, 7));
      fork
        env.apb.write(REG_LP_CFG, data, error);
        begin
          env.apb.wait_cycles(rand_range(1, 6));
          env.apb.reset(rand_range(4, 10));
        end
      join
      env.apb.read(REG_LP_CFG, value, error);
      tb_log::check(!error, "first access after an APB reset got PSLVERR");
      tb_log::check(value == data || value == 32'h8, $sformatf(
                    "LP_CFG 0x%08h after a cut write of 0x%08h", value, data));
      env.apb.write_ok(REG_LP_CFG, 32'h8);
      env.wait_cycles(rand_range(500, 3000));
    end
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    if (expected.passed) begin
      env.check_eye_results(expected, all_ranks, all_lanes, 1'b1);
      env.adopt_codes(expected, all_lanes);
    end
    env.ctrl.traffic_percent = 40;
    env.wait_cycles(2000);
    fork
      env.apb.read(REG_STATUS, value, error);
      begin
        env.apb.wait_cycles(2);
        env.apb.reset(5);
      end
    join
    env.apb.read_expect(REG_ID, THN_ID_VALUE, "ID after an APB reset in traffic");
    env.wait_cycles(3000);
  endtask

  task test_lock_then_write();
    eye_result_t expected;
    bit error;
    bit done;
    bit failed;
    logic [31:0] value;
    setup_block();
    default_eyes(1);
    build_read_eye(all_ranks, all_lanes, 3);
    env.apb.write_ok(REG_SEQ_CFG, {16'd1024, 9'b0, 7'(flow_start)});
    env.apb.write_ok(REG_LOCK, 32'h1);
    env.apb.read_expect(REG_LOCK, 32'h1, "LOCK");
    env.apb.read_ok(REG_STATUS, value);
    tb_log::check(value[3], "STATUS.lock not set");
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flow_start);
    env.apb.write_ok(REG_INTR_STATE, 32'h1F);
    env.control(32'h1);
    env.ctrl.traffic_percent = 30;
    foreach (regs[i]) begin
      if (!regs[i].locked) continue;
      env.apb.read_ok(regs[i].address, value);
      env.apb.write(regs[i].address, ~value, error);
      tb_log::check(error, $sformatf("locked write to 0x%03h without PSLVERR", regs[i].address));
      env.apb.read_expect(regs[i].address, value, "locked register changed");
    end
    env.apb.write(12'(REG_TABLE_BASE + 16 * 5 + 12), 32'hFFFF_FFFF, error);
    tb_log::check(error, "locked table write without PSLVERR");
    env.apb.write_ok(REG_INTR_ENABLE, 32'h1F);
    env.apb.write_ok(REG_LOCK, 32'h0);
    env.apb.read_expect(REG_LOCK, 32'h1, "LOCK cleared by a write");
    env.wait_sequence_end(done, failed);
    check_outcome(expected, done, failed);
    env.check_eye_results(expected, all_ranks, all_lanes, 1'b1);
    env.adopt_codes(expected, all_lanes);
    env.wait_cycles(5000);
    env.ctrl.traffic_percent = 0;
    env.wait_cycles(100);
    env.core_reset();
    env.wait_cycles(50);
    env.apb.read_expect(REG_LOCK, 32'h0, "LOCK after a core reset");
  endtask

  task test_apb_clock_stop();
    eye_result_t expected;
    bit done;
    bit failed;
    setup_block();
    build_read_eye(all_ranks, all_lanes, 3);

    // wide eyes whose outcome the jitter cannot change
    settled_eyes(0, 120, 28, 36, 40, 84, 2, env.profiles[0], all_ranks, all_lanes);
    expected = env.ref_.read_eye(all_ranks, all_lanes, env.profiles[0], 3);
    plan_read_eye(expected, 1'b0, flow_start);
    env.start_sequence(flow_start);
    env.apb.stop_clock();
    env.wait_sequence_end(done, failed);
    env.adopt_codes(expected, all_lanes);
    env.ctrl.traffic_percent = 40;
    env.wait_cycles(30000);
    env.apb.start_clock();
    check_outcome(expected, done, failed);
    env.check_eye_results(expected, all_ranks, all_lanes, 1'b0);
    env.apb.stop_clock();
    env.wait_cycles(20000);
    env.apb.start_clock();
    env.apb.read_expect(REG_ID, THN_ID_VALUE, "ID after the clock restarts");
  endtask

endclass

task automatic run_test(tb_env env, string name);
  tb_tests tests = new(env);
  tb_log::info($sformatf(
               "test %s, ranks %0d, per-bit deskew %0b, in-band tracking %0b",
               name,
               env.build.num_ranks,
               env.build.per_bit_deskew,
               env.build.inband_tracking
               ));
  case (name)
    "smoke": tests.test_smoke();
    "rd_eye_all": tests.test_rd_eye_all();
    "rd_eye_random": tests.test_rd_eye_random();
    "two_region": tests.test_two_region();
    "lone_fail": tests.test_lone_fail();
    "edge_of_range": tests.test_edge_of_range();
    "no_window": tests.test_no_window();
    "abort_fw": tests.test_abort_fw();
    "abort_switch": tests.test_abort_switch();
    "reset_core": tests.test_reset_core();
    "reset_apb": tests.test_reset_apb();
    "lock_then_write": tests.test_lock_then_write();
    "apb_clock_stop": tests.test_apb_clock_stop();
    // tracking and set-point tests
    "phyupd_ctrlupd_collision", "track_drift", "track_ui_cross", "track_jitter_hold",
        "track_remeasure", "track_retrain", "track_owed_switch", "track_write_dqi",
        "phyupd_during_borrow":
    track_tests::run(env, name);
    "fsp_switch", "fsp_collapse", "fsp_collapse_clock_stop", "fsp_resets", "fsp_switch_after_reset",
        "fsp_retrain_abort":
    fsp_tests::run(env, name);
    default: begin
      if (tb_train_tests::knows(name)) tb_train_tests::run(env, name);
      else if (extra_tests::knows(name)) extra_tests::run(env, name);
      else if (review_tests::knows(name)) review_tests::run(env, name);
      else if (close_tests::knows(name)) close_tests::run(env, name);
      else if (points_tests::knows(name)) points_tests::run(env, name);
      else if (cover_tests::knows(name)) cover_tests::run(env, name);
      else if (reset_tests::knows(name)) reset_tests::run(env, name);
      else if (error_tests::knows(name)) error_tests::run(env, name);
      else if (tracking_rule_tests::knows(name)) tracking_rule_tests::run(env, name);
      else if (dmi_tests::knows(name)) dmi_tests::run(env, name);
      else if (meet_tests::knows(name)) meet_tests::run(env, name);
      else if (inband_hold_tests::knows(name)) inband_hold_tests::run(env, name);
      else if (walk_tests::knows(name)) walk_tests::run(env, name);
      else if (take_tests::knows(name)) take_tests::run(env, name);
      else if (core_reset_tests::knows(name)) core_reset_tests::run(env, name);
      else if (batch_tests::knows(name)) batch_tests::run(env, name);
      else if (keep_tests::knows(name)) keep_tests::run(env, name);
      else if (grant_tests::knows(name)) grant_tests::run(env, name);
      else tb_log::error($sformatf("unknown test %s", name));
    end
  endcase
  if (env.ref_.osc_configured) env.ref_.report_following();
  env.wait_cycles(20);
  env.finish();
endtask
