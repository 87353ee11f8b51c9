// Unit testbench of thn_regs with stand-ins for the sequencer and thn_apply.
module tb_regs;
  import thn_pkg::*;
  import tb_regs_pkg::*;

  localparam int CLK_HALF_LO = 869;  // 1.739 ns core period
  localparam int CLK_HALF_HI = 870;
  localparam int CLK_PERIOD = CLK_HALF_LO + CLK_HALF_HI;
  localparam int NUM_RATIOS = 5;
  localparam int PCLK_PERIODS[NUM_RATIOS] = '{5000, 3302, 1306, 12994, 1738};

  localparam bit [11:0] A_SEQ_CFG_ADDR = 12'h020;

  typedef bit [11:0] addr_t;

  typedef enum {
    M_EXACT,
    M_MAYFAIL
  } mode_e;

  // CLOCKS
  logic clk;
  logic pclk;
  int   pclk_half;
  bit   pclk_run;

  initial begin
    clk = 1'b0;
    forever begin
      #(CLK_HALF_LO) clk = 1'b1;
      #(CLK_HALF_HI) clk = 1'b0;
    end
  end

  initial begin
    pclk = 1'b0;
    pclk_half = PCLK_PERIODS[0] / 2;
    pclk_run = 1'b1;
    // verilator lint_off ZERODLY
    forever begin
      if (!pclk_run) wait (pclk_run);
      #(pclk_half) pclk = 1'b1;
      #(pclk_half) pclk = 1'b0;
    end
    // verilator lint_on ZERODLY
  end

  // DUT
  tb_regs_apb_if apb (.pclk(pclk));

  logic                                     rst_n;
  logic                                     core_hold;
  cfg_t                                     cfg;
  logic                                     lock;
  logic                                     start;
  logic                                     abort;
  logic                                     resume;
  seq_status_t                              seq_status;
  logic                                     tbl_req;
  logic                                     tbl_we;
  tbl_idx_t                                 tbl_addr;
  logic        [   TBL_W-1:0]               tbl_wdata;
  logic                                     tbl_ack;
  logic                                     tbl_err;
  logic        [   TBL_W-1:0]               tbl_rdata;
  res_sel_t                                 res_sel;
  res_t                                     res;
  logic        [NUM_PINS-1:0][ERRCNT_W-1:0] err_cnt;
  logic                                     mrr_valid;
  logic        [         7:0]               mrr_data;
  fsp_t                                     live_fsp;
  logic        [ NUM_FSP-1:0]               fsp_valid;
  logic        [NUM_INTR-1:0]               intr_event;
  logic        [NUM_INTR-1:0]               intr;
  logic                                     cfg_restore;
  cfg_t                                     cfg_restore_data;
  logic                                     lock_restore;
  cfg_t                                     cfg_image;
  logic                                     ret_valid;
  logic                                     live_owned;
  hold_info_t                               hold_info;

  thn_regs dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_pclk            (pclk),
      .i_presetn         (apb.presetn),
      .i_psel            (apb.psel),
      .i_penable         (apb.penable),
      .i_pwrite          (apb.pwrite),
      .i_paddr           (apb.paddr),
      .i_pwdata          (apb.pwdata),
      .i_pstrb           (apb.pstrb),
      .i_pprot           (apb.pprot),
      .o_pready          (apb.pready),
      .o_prdata          (apb.prdata),
      .o_pslverr         (apb.pslverr),
      .i_core_hold       (core_hold),
      .i_cfg_restore     (cfg_restore),
      .i_cfg_restore_data(cfg_restore_data),
      .i_lock_restore    (lock_restore),
      .o_cfg_image       (cfg_image),
      .o_cfg             (cfg),
      .o_lock            (lock),
      .o_start           (start),
      .o_abort           (abort),
      .o_resume          (resume),
      .i_seq_status      (seq_status),
      .o_tbl_req         (tbl_req),
      .o_tbl_we          (tbl_we),
      .o_tbl_addr        (tbl_addr),
      .o_tbl_wdata       (tbl_wdata),
      .i_tbl_ack         (tbl_ack),
      .i_tbl_err         (tbl_err),
      .i_tbl_rdata       (tbl_rdata),
      .o_res_sel         (res_sel),
      .i_res             (res),
      .i_err_cnt         (err_cnt),
      .i_mrr_valid       (mrr_valid),
      .i_mrr_data        (mrr_data),
      .i_live_fsp        (live_fsp),
      .i_fsp_valid       (fsp_valid),
      .i_ret_valid       (ret_valid),
      .i_live_owned      (live_owned),
      .i_hold_info       (hold_info),
      .i_intr_event      (intr_event),
      .o_intr            (intr)
  );

  // CHECKING
  string current_test;
  int unsigned checks;
  int unsigned errors;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("[%0t] CHECK FAILED in %s: %s", $time, current_test, what);
    end
  endfunction

  regs_model model;
  apb_driver driver;
  bit [7:0] model_mrr_data;
  bit model_mrr_seen;

  // SEQUENCER STAND-IN: TABLE PORT
  logic [3:0][31:0] table_mem[TBL_DEPTH];
  int unsigned tbl_delay_min;
  int unsigned tbl_delay_max;
  int tbl_wait;
  int unsigned tbl_writes;
  bit tbl_last_write_valid;
  tbl_idx_t tbl_last_write_addr;

  initial begin
    tbl_ack = 1'b0;
    tbl_err = 1'b0;
    tbl_rdata = '0;
    tbl_wait = -1;
    tbl_writes = 0;
    tbl_delay_min = 0;
    tbl_delay_max = 6;
    forever begin
      @(posedge clk);
      tbl_ack <= 1'b0;
      tbl_err <= 1'b0;
      if (!rst_n) begin
        tbl_wait = -1;
      end else if (tbl_req && !tbl_ack) begin
        if (tbl_wait < 0) tbl_wait = int'($urandom_range(tbl_delay_min, tbl_delay_max));
        if (tbl_wait == 0) begin
          tbl_ack   <= 1'b1;
          tbl_err   <= seq_status.busy;
          tbl_rdata <= TBL_W'($urandom);
          if (!seq_status.busy) begin
            if (tbl_we) begin
              table_mem[tbl_addr] = tbl_wdata;
              tbl_writes++;
              tbl_last_write_valid = 1'b1;
              tbl_last_write_addr  = tbl_addr;
            end else begin
              tbl_rdata <= table_mem[tbl_addr];
            end
          end
          tbl_wait = -1;
        end else begin
          tbl_wait--;
        end
      end
    end
  end

  // THN_APPLY STAND-IN: RESULT MUX
  // The record is scrambled while a new select is on its way, so a read
  // sampled too early cannot match.
  res_sel_t    res_sel_d1;
  res_sel_t    res_sel_d2;
  bit   [31:0] res_salt;

  always @(posedge clk) begin
    res_sel_d1 <= res_sel;
    res_sel_d2 <= res_sel_d1;
    if (res_sel_d2 == res_sel_d1 && res_sel_d1 == res_sel) res <= res_of(res_sel_d2, res_salt);
    else res <= res_t'({$urandom, $urandom, $urandom, $urandom});
  end

  // PULSE COUNTERS AND TRAINING CYCLE REFERENCE
  int unsigned        start_seen;
  int unsigned        abort_seen;
  int unsigned        resume_seen;
  bit                 tc_armed;
  bit          [31:0] tc_count;
  bit                 busy_q;

  always @(posedge clk) begin
    busy_q <= seq_status.busy;
    if (!rst_n) begin
      tc_armed <= 1'b0;
      tc_count <= '0;
    end else begin
      start_seen  <= start_seen + 32'(start);
      abort_seen  <= abort_seen + 32'(abort);
      resume_seen <= resume_seen + 32'(resume);
      if (start && !seq_status.busy) begin
        tc_armed <= 1'b1;
        tc_count <= '0;
      end else begin
        if (tc_armed && seq_status.busy && tc_count != '1) tc_count <= tc_count + 1;
        if (busy_q && !seq_status.busy) tc_armed <= 1'b0;
      end
    end
  end

  // SEQUENCER STAND-IN: RUNS
  // With seq_auto set, an accepted START raises busy for run_length cycles.
  bit          seq_auto;
  int unsigned run_length;
  bit          run_active;
  cfg_t        frozen_cfg;

  task automatic set_busy(bit value);
    @(posedge clk);
    if (value && !seq_status.busy) frozen_cfg = model.cfg_expected();
    seq_status.busy <= value;
    #1;
  endtask

  initial begin
    seq_auto   = 1'b0;
    run_active = 1'b0;
    forever begin
      @(posedge clk);
      if (seq_auto && rst_n && start && !seq_status.busy) begin
        run_active = 1'b1;
        repeat ($urandom_range(0, 3)) @(posedge clk);
        set_busy(1'b1);
        repeat (run_length - 1) @(posedge clk);
        set_busy(1'b0);
        run_active = 1'b0;
      end
    end
  end

  // ACCESS WITH PREDICTION
  function automatic ext_t ext_now();
    ext_t ext;
    res_sel_t sel;
    sel.pin = model.sel_pin;
    sel.rank = model.sel_rank;
    ext.status = seq_status;
    ext.live_fsp = live_fsp;
    ext.fsp_valid = fsp_valid;
    ext.res = res_of(sel, res_salt);
    ext.errcnt = err_cnt[model.sel_pin];
    ext.train_cycles = tc_count;
    ext.mrr_data = model_mrr_data;
    ext.mrr_seen = model_mrr_seen;
    ext.core_hold = core_hold;
    ext.ret_valid = ret_valid;
    ext.live_owned = live_owned;
    ext.hold_info = hold_info;
    return ext;
  endfunction

  function automatic void check_outputs(string where);
    cfg_t expected_cfg;
    expected_cfg = seq_status.busy ? frozen_cfg : model.cfg_expected();
    check(cfg === expected_cfg, $sformatf("%s: o_cfg differs from the expected configuration", where
          ));
    check(lock === model.lock, $sformatf("%s: o_lock %0b, expected %0b", where, lock, model.lock));
    check(res_sel.pin === model.sel_pin && res_sel.rank === model.sel_rank, $sformatf(
          "%s: o_res_sel %0d/%0d, expected %0d/%0d",
          where,
          res_sel.rank,
          res_sel.pin,
          model.sel_rank,
          model.sel_pin
          ));
    check(intr === (model.intr_state & model.intr_enable), $sformatf(
          "%s: o_intr %b, expected %b", where, intr, model.intr_state & model.intr_enable));
    check(
        start_seen == model.start_count && abort_seen == model.abort_count
          && resume_seen == model.resume_count,
        $sformatf(
        "%s: pulses start/abort/resume %0d/%0d/%0d, expected %0d/%0d/%0d",
        where,
        start_seen,
        abort_seen,
        resume_seen,
        model.start_count,
        model.abort_count,
        model.resume_count
        ));
  endfunction

  // Runs one access and checks it. In M_MAYFAIL mode a PSLVERR with zero
  // data is also accepted, and then the access must have had no effect.
  bit last_access_err;  // PSLVERR of the last access

  task automatic access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                         input bit [3:0] strb, input mode_e mode, input bit aligned,
                         output bit [31:0] rdata, output bit done);
    bit [31:0] exp_rdata;
    bit exp_err;
    bit err;
    bit [31:0] count_before;
    model.predict(write, addr, wdata, strb, ext_now(), exp_rdata, exp_err);
    count_before = tc_count;
    driver.access(write, addr, wdata, strb, aligned, rdata, err, done);
    last_access_err = err;
    if (!done) return;
    // The count may move during the access while a run is going on.
    if (!write && addr == A_TRAIN_CYCLES && !exp_err && !err && rdata >= count_before
        && rdata <= tc_count) begin
      exp_rdata = rdata;
    end
    if (rdata === exp_rdata && err === exp_err) begin
      if (!err) model.apply(write, addr, wdata, strb);
    end else
    if (mode == M_MAYFAIL && err === 1'b1 && rdata === '0) begin
    end else begin
      check(1'b0, $sformatf(
            "%s 0x%03h data 0x%08h strb %b: got 0x%08h err %0b, expected 0x%08h err %0b",
            write ? "write" : "read",
            addr,
            wdata,
            strb,
            rdata,
            err,
            exp_rdata,
            exp_err
            ));
      return;
    end
    checks++;
  endtask

  task automatic wr(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit done;
    access (1'b1, addr, wdata, strb, M_EXACT, 1'b0, rdata, done);
    check(done, $sformatf("write 0x%03h did not complete", addr));
    check_outputs("after write");
  endtask

  task automatic rd(bit [11:0] addr);
    bit [31:0] rdata;
    bit done;
    access (1'b0, addr, '0, '0, M_EXACT, 1'b0, rdata, done);
    check(done, $sformatf("read 0x%03h did not complete", addr));
  endtask

  // STIMULUS HELPERS
  bit [11:0] cfg_addrs[$];
  bit [11:0] mapped_addrs[$];

  initial begin
    for (int addr = 'h020; addr <= 'h0BC; addr += 4) begin
      if (regs_model::kind_of(12'(addr)) inside {K_RW, K_RSVD}) cfg_addrs.push_back(12'(addr));
    end
    for (int addr = 0; addr < 12'h800; addr += 4) begin
      if (regs_model::kind_of(12'(addr)) != K_UNMAPPED) mapped_addrs.push_back(12'(addr));
    end
  end

  function automatic bit [11:0] pick_addr(bit allow_lock);
    int unsigned dice = $urandom_range(0, 99);
    if (dice < 30) return cfg_addrs[$urandom_range(0, cfg_addrs.size()-1)];
    if (dice < 42) begin
      bit [11:0] addr;
      do
      addr = mapped_addrs[$urandom_range(0, mapped_addrs.size()-1)];
      while (addr == A_LOCK && !allow_lock);
      return addr;
    end
    if (dice < 50) return A_RES_SEL + 12'(4 * $urandom_range(0, 7));
    if (dice < 58) begin
      case ($urandom_range(
          0, 2
      ))
        0: return 12'h050 + 12'(4 * $urandom_range(0, 3));
        1: return 12'h128 + 12'(4 * $urandom_range(0, 13));
        default: return 12'($urandom) | 12'($urandom_range(1, 3));
      endcase
    end
    return A_TABLE | {1'b0, 7'($urandom_range(0, 7) * 17), 2'($urandom), 2'b00};
  endfunction

  function automatic bit [31:0] pick_data(bit [11:0] addr);
    bit [31:0] data = $urandom;
    if (addr == A_RES_SEL) data[6:0] = 7'($urandom_range(0, 80));
    return data;
  endfunction

  task automatic random_access(bit allow_lock, mode_e mode = M_EXACT);
    bit [11:0] addr = pick_addr(allow_lock);
    bit write = 1'($urandom);
    bit [31:0] rdata;
    bit done;
    access (write, addr, pick_data(addr), 4'($urandom), mode, 1'b0, rdata, done);
    check(done, $sformatf("access 0x%03h did not complete", addr));
    check_outputs("random access");
  endtask

  task automatic pulse_events();
    @(posedge clk);
    intr_event <= NUM_INTR'($urandom) & NUM_INTR'($urandom);
    mrr_valid  <= ($urandom_range(0, 2) == 0);
    mrr_data   <= 8'($urandom);
    @(posedge clk);
    model.intr_state |= intr_event;
    if (mrr_valid) begin
      model_mrr_data = mrr_data;
      model_mrr_seen = 1'b1;
    end
    intr_event <= '0;
    mrr_valid  <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  task automatic shuffle_inputs();
    @(posedge clk);
    seq_status.aborted   <= 1'($urandom);
    seq_status.bus_held  <= 1'($urandom);
    seq_status.entry     <= 7'($urandom);
    seq_status.passed    <= 6'($urandom);
    seq_status.err_cause <= 4'($urandom);
    seq_status.err_entry <= 7'($urandom);
    seq_status.err_pin   <= 7'($urandom);
    live_fsp             <= 2'($urandom);
    fsp_valid            <= 4'($urandom);
    ret_valid            <= 1'($urandom);
    live_owned           <= 1'($urandom);
    hold_info            <= hold_info_t'($urandom);
    for (int pin = 0; pin < NUM_PINS; pin++) err_cnt[pin] <= 16'($urandom);
    res_salt <= $urandom;
    @(posedge clk);
  endtask

  // RESETS
  int unsigned core_reset_cycles;

  task automatic core_reset_assert();
    @(posedge clk);
    rst_n <= 1'b0;
  endtask

  // Held at least four cycles of both clocks
  task automatic core_reset_release();
    int unsigned hold = 4 + (4 * pclk_half * 2) / CLK_PERIOD + 1;
    repeat (hold) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    model.reset();
    model_mrr_data = '0;
    model_mrr_seen = 1'b0;
  endtask

  task automatic apb_reset_pulse(int unsigned cycles);
    @(posedge pclk);
    apb.presetn <= 1'b0;
    repeat (cycles - 1) @(posedge pclk);
    // Also four core cycles when i_pclk is the faster clock
    while (cycles * 2 * pclk_half < 4 * CLK_PERIOD) begin
      @(posedge pclk);
      cycles++;
    end
    @(posedge pclk);
    apb.presetn <= 1'b1;
  endtask

  // TESTS
  task automatic test_reset_values();
    foreach (mapped_addrs[index]) rd(mapped_addrs[index]);
    for (int entry = 0; entry < TBL_DEPTH; entry += 9)
      rd(A_TABLE + 12'(16 * entry + 4 * (entry % 4)));
    check_outputs("after reset");
    check(!tbl_req && !start && !abort && !resume && intr == '0,
          "control outputs idle after reset");
  endtask

  task automatic test_rw_fields(int unsigned rounds);
    repeat (rounds) begin
      foreach (cfg_addrs[index]) wr(cfg_addrs[index], $urandom, 4'($urandom));
      wr(A_INTR_ENABLE, $urandom, 4'($urandom));
      wr(A_RES_SEL, {24'($urandom), 1'b0, 7'($urandom_range(0, 71))}, 4'($urandom));
      foreach (cfg_addrs[index]) rd(cfg_addrs[index]);
      rd(A_INTR_ENABLE);
      rd(A_RES_SEL);
    end
  endtask

  task automatic test_ro_wo();
    foreach (mapped_addrs[index]) begin
      if (regs_model::kind_of(mapped_addrs[index]) == K_RO) begin
        wr(mapped_addrs[index], $urandom);
        rd(mapped_addrs[index]);
      end
    end
    wr(A_CTRL, 32'h7);
    wr(A_CTRL, 32'h7, 4'h0);
    wr(A_CTRL, 32'h2);
    rd(A_CTRL);
    rd(A_INTR_TEST);
    for (int pin = 70; pin < 74; pin++) wr(A_RES_SEL, 32'h100 | 32'(pin));
    wr(A_RES_SEL, 32'h7F, 4'h2);
    rd(A_RES_SEL);
    for (int offset = 1; offset < 4; offset++) begin
      wr(A_SEQ_CFG_ADDR + 12'(offset), $urandom);
      rd(12'h800 + 12'(offset));
    end
    wr(12'h050, $urandom);
    rd(12'h7FC);
  endtask

  task automatic test_results();
    for (int round = 0; round < 24; round++) begin
      shuffle_inputs();
      wr(A_RES_SEL, {23'($urandom), 1'($urandom), 1'b0, 7'($urandom_range(0, 71))});
      for (addr_t addr = A_RES_CODE; addr <= A_HOLD_INFO; addr += 4) rd(addr);
      wr(A_HOLD_INFO, $urandom, 4'($urandom));
      rd(A_STATUS);
      rd(A_ERR_INFO);
    end
  endtask

  task automatic test_interrupts();
    wr(A_INTR_ENABLE, 32'h1F);
    for (int round = 0; round < 40; round++) begin
      case ($urandom_range(
          0, 3
      ))
        0: wr(A_INTR_TEST, $urandom, 4'($urandom));
        1: wr(A_INTR_STATE, $urandom, 4'($urandom));
        2: wr(A_INTR_ENABLE, $urandom);
        default: pulse_events();
      endcase
      check_outputs("interrupts");
      rd(A_INTR_STATE);
      rd(A_MRR_DATA);
    end
  endtask

  // An event pulsed in the very cycle of a W1C must survive. The testbench
  // looks at the core state register only to line the pulse up.
  task automatic test_intr_same_cycle();
    bit [31:0] rdata;
    bit done;
    for (int bit_idx = 0; bit_idx < NUM_INTR; bit_idx++) begin
      wr(A_INTR_TEST, 32'(1) << bit_idx);
      fork
        access (1'b1, A_INTR_STATE, 32'(1) << bit_idx, 4'hF, M_EXACT, 1'b0, rdata, done);
        begin
          do @(posedge clk); while (int'(dut.u_core.state_r) != 2);
          intr_event <= NUM_INTR'(1) << bit_idx;
          @(posedge clk);
          intr_event <= '0;
        end
      join
      model.intr_state[bit_idx] = 1'b1;
      check_outputs("event against clear");
      rd(A_INTR_STATE);
    end
  endtask

  task automatic test_table();
    tbl_delay_max = 12;
    for (int round = 0; round < 30; round++) begin
      int entry = $urandom_range(0, TBL_DEPTH - 1);
      for (int word = 0; word < 4; word++) begin
        wr(A_TABLE + 12'(16 * entry + 4 * word), $urandom, (word == 3 || $urandom_range(0, 3
           ) != 0) ? 4'hF : 4'($urandom));
      end
      for (int word = 0; word < 4; word++) rd(A_TABLE + 12'(16 * entry + 4 * word));
      check(table_mem[entry] == model.table_exp[entry], $sformatf("table entry %0d content", entry
            ));
    end
    set_busy(1'b1);
    for (int round = 0; round < 8; round++) begin
      wr(A_TABLE + 12'($urandom_range(0, 2047) & 12'h7FC), $urandom);
      rd(A_TABLE + 12'($urandom_range(0, 2047) & 12'h7FC));
    end
    set_busy(1'b0);
    tbl_delay_max = 6;
  endtask

  // A busy edge between the check in thn_regs and the table port makes the
  // sequencer refuse; the testbench forces it through a long ack delay.
  task automatic test_table_refused_late();
    bit [31:0] rdata;
    bit done;
    int entry = 5;
    tbl_delay_max = 0;
    for (int word = 0; word < 3; word++) wr(A_TABLE + 12'(16 * entry + 4 * word), $urandom);
    fork
      access (1'b1, A_TABLE + 12'(16 * entry + 12), 32'hDEAD_BEEF, 4'hF, M_MAYFAIL, 1'b0, rdata,
              done);
      begin
        wait (tbl_req);
        seq_status.busy <= 1'b1;
        frozen_cfg = model.cfg_expected();
      end
    join
    check(done, "late refused write completes");
    set_busy(1'b0);
    rd(A_TABLE + 12'(16 * entry + 12));
    tbl_delay_max = 6;
  endtask

  task automatic test_shadow();
    foreach (cfg_addrs[index]) wr(cfg_addrs[index], $urandom);
    set_busy(1'b1);
    foreach (cfg_addrs[index]) wr(cfg_addrs[index], $urandom, 4'($urandom));
    repeat (50) @(posedge clk);
    check(cfg === frozen_cfg, "o_cfg held while busy");
    foreach (cfg_addrs[index]) rd(cfg_addrs[index]);
    set_busy(1'b0);
    repeat (3) @(posedge clk);
    check_outputs("shadow released");
  endtask

  task automatic test_lock();
    wr(A_LOCK, 32'h0);
    wr(A_LOCK, 32'h1, 4'h0);
    wr(A_LOCK, 32'h1);
    wr(A_LOCK, 32'h0);
    foreach (cfg_addrs[index]) begin
      wr(cfg_addrs[index], $urandom);
      rd(cfg_addrs[index]);
    end
    for (int word = 0; word < 4; word++) wr(A_TABLE + 12'(16 * 3 + 4 * word), $urandom);
    rd(A_TABLE + 12'(16 * 3 + 12));
    wr(A_INTR_ENABLE, $urandom);
    wr(A_INTR_TEST, $urandom);
    wr(A_INTR_STATE, $urandom);
    wr(A_RES_SEL, 32'h0000_0123);
    wr(A_CTRL, 32'h4);
    rd(A_STATUS);
    repeat (300) random_access(1'b1);
  endtask

  // The long runs carry the counter's low half into its high half, the
  // second one twice, so that the high half counts past 1.
  task automatic test_train_cycles(bit long_run);
    seq_auto = 1'b1;
    for (int round = 0; round < 4; round++) begin
      if (long_run && round == 0) begin
        run_length = $urandom_range(65536, 70000);
      end else if (long_run && round == 1) begin
        run_length = $urandom_range(131072, 135000);
      end else begin
        run_length = $urandom_range(1, 2000);
      end
      wr(A_CTRL, 32'h1);
      wait (!run_active);
      @(posedge clk);
      check(tc_count == run_length, $sformatf(
            "reference count %0d against run %0d", tc_count, run_length));
      rd(A_TRAIN_CYCLES);
    end
    set_busy(1'b1);
    wr(A_CTRL, 32'h1);
    repeat (20) @(posedge clk);
    set_busy(1'b0);
    rd(A_TRAIN_CYCLES);
    seq_auto = 1'b0;
  endtask

  task automatic test_core_hold();
    bit [31:0] rdata;
    bit done;
    @(posedge clk);
    core_hold <= 1'b1;
    repeat (3) @(posedge pclk);
    repeat (20) begin
      addr_t addr = pick_addr(1'b0);
      access (1'($urandom), addr, pick_data(addr), 4'hF, M_EXACT, 1'b0, rdata, done);
    end
    @(posedge clk);
    core_hold <= 1'b0;
    repeat (3) @(posedge pclk);
    repeat (20) random_access(1'b0);
  endtask

  // Restore after a collapse: written copy, shadow copy and lock follow the
  // restored values exactly, while every access during the hold is refused.
  task automatic test_restore(int unsigned rounds);
    bit [31:0] rdata;
    bit done;
    for (int unsigned round = 0; round < rounds; round++) begin
      cfg_t restored;
      bit restored_lock;
      logic [$bits(cfg_t)-1:0] bits;
      for (int b = 0; b < $bits(cfg_t); b++) bits[b] = 1'($urandom);
      restored = cfg_t'(bits);
      restored_lock = 1'($urandom);
      core_reset_assert();
      @(posedge clk);
      core_hold <= 1'b1;
      core_reset_release();
      repeat ($urandom_range(0, 20)) @(posedge clk);
      cfg_restore <= 1'b1;
      cfg_restore_data <= restored;
      lock_restore <= restored_lock;
      @(posedge clk);
      cfg_restore <= 1'b0;
      cfg_restore_data <= '0;
      lock_restore <= 1'b0;
      repeat (2) @(posedge clk);
      check(cfg_image === restored, "restore: written copy differs from the restored value");
      check(cfg === restored, "restore: shadow copy differs from the restored value");
      check(lock === restored_lock, "restore: lock differs from the restored value");
      // Accesses in the hold are refused and change nothing
      repeat (3) @(posedge pclk);
      repeat (5) begin
        addr_t addr = pick_addr(1'b0);
        access (1'($urandom), addr, pick_data(addr), 4'hF, M_EXACT, 1'b0, rdata, done);
      end
      check(cfg_image === restored, "restore: an access in the hold changed the configuration");
      check(lock === restored_lock, "restore: an access in the hold changed the lock");
      @(posedge clk);
      core_hold <= 1'b0;
      // The model knows only reset values, so leave through a plain core reset
      core_reset_assert();
      core_reset_release();
      repeat (3) @(posedge pclk);
      check(lock === 1'b0, "restore: lock survived a plain core reset");
    end
  endtask

  // A core reset at a random point of an access. The access may still finish
  // normally if the core answered first; otherwise it ends with PSLVERR.
  task automatic test_core_reset_mid_access(int unsigned rounds);
    bit [31:0] rdata;
    bit done;
    bit first_finished;
    for (int round = 0; round < rounds; round++) begin
      addr_t addr;
      bit write;
      bit [31:0] wdata;
      bit [3:0] strb;
      bit [3:0][31:0] entry_before;
      bit [3:0][31:0] entry_after;
      do addr = pick_addr(1'b0); while (addr == A_CTRL);
      write = 1'($urandom);
      wdata = pick_data(addr);
      strb = 4'($urandom);
      entry_before = model.table_exp[addr[10:4]];
      entry_after = model.staging;
      entry_after[3] = (entry_after[3] & ~regs_model::strb_mask(strb)) |
          (wdata & regs_model::strb_mask(strb));
      tbl_last_write_valid = 1'b0;
      tbl_delay_max = $urandom_range(0, 40);
      first_finished = 1'b0;
      fork
        begin
          access (write, addr, wdata, strb, M_MAYFAIL, 1'b0, rdata, done);
          first_finished = 1'b1;
        end
        begin
          repeat ($urandom_range(0, 12)) @(posedge pclk);
          core_reset_assert();
          // From the third i_pclk edge on the APB side sees the reset.
          repeat (3) @(posedge pclk);
          if ($urandom_range(0, 1) != 0) begin
            bit [31:0] mid_rdata;
            bit mid_err;
            bit mid_done;
            wait (first_finished);
            driver.access(1'b1, A_SEQ_CFG_ADDR, $urandom, 4'hF, 1'b0, mid_rdata, mid_err, mid_done);
            check(mid_done && mid_err && mid_rdata == '0, $sformatf(
                  "access during core reset gets PSLVERR (done %0b err %0b data %h)",
                  mid_done,
                  mid_err,
                  mid_rdata
                  ));
          end
          core_reset_release();
        end
      join
      check(done, "access cut by core reset completes");
      // A cut table write is either written and acknowledged, or refused
      // and without effect.
      if (done && addr >= A_TABLE && write && addr[3:2] == 2'd3) begin
        if (last_access_err)
          check(!tbl_last_write_valid || table_mem[addr[10:4]] == entry_before,
                "a table write cut by core reset got PSLVERR but changed the entry");
        else
          check(tbl_last_write_valid && table_mem[addr[10:4]] == entry_after,
                "a table write cut by core reset completed but did not write the entry");
        if (tbl_last_write_valid) model.table_exp[addr[10:4]] = table_mem[addr[10:4]];
      end
      start_seen  = model.start_count;
      abort_seen  = model.abort_count;
      resume_seen = model.resume_count;
      first_access_after_core_reset();
      repeat (10) random_access(1'b0);
    end
    tbl_delay_max = 6;
  endtask

  // The first access may see the reset still crossing. From the second
  // i_pclk edge on, every access must be served.
  task automatic first_access_after_core_reset();
    bit [31:0] rdata;
    bit done;
    addr_t addr = cfg_addrs[$urandom_range(0, cfg_addrs.size()-1)];
    @(posedge pclk);
    access (1'b1, addr, $urandom, 4'hF, M_MAYFAIL, 1'b1, rdata, done);
    check(done, "first access after core reset completes");
    access (1'b0, addr, '0, '0, M_EXACT, 1'b0, rdata, done);
    check(done, "second access after core reset completes");
    check_outputs("after core reset");
  endtask

  task automatic test_core_reset_first_edge();
    bit [31:0] rdata;
    bit done;
    for (int round = 0; round < 6; round++) begin
      core_reset_assert();
      core_reset_release();
      start_seen  = model.start_count;
      abort_seen  = model.abort_count;
      resume_seen = model.resume_count;
      @(posedge pclk);
      @(posedge pclk);
      access (1'b0, A_SEQ_CFG_ADDR, '0, '0, M_EXACT, 1'b1, rdata, done);
      check(done, "access two edges after core reset completes");
    end
  endtask

  // An APB reset at a random point of a write. The core finishes what it has
  // seen, so the register holds the old or the new value afterwards.
  task automatic test_apb_reset_mid_access(int unsigned rounds);
    bit [31:0] rdata;
    bit done;
    for (int round = 0; round < rounds; round++) begin
      addr_t addr = cfg_addrs[$urandom_range(0, cfg_addrs.size()-1)];
      bit [31:0] wdata = $urandom;
      bit [3:0] strb = 4'($urandom);
      bit [31:0] old_value = model.image.exists(addr) ? model.image[addr] : '0;
      bit [31:0] new_value;
      bit [31:0] exp_rdata;
      bit exp_err;
      model.predict(1'b1, addr, wdata, strb, ext_now(), exp_rdata, exp_err);
      fork
        access (1'b1, addr, wdata, strb, M_EXACT, 1'b0, rdata, done);
        apb_reset_pulse($urandom_range(4, 10));
      join
      if (!done) begin
        bit [31:0] back;
        bit err;
        bit back_done;
        driver.access(1'b0, addr, '0, '0, 1'b1, back, err, back_done);
        check(back_done && !err, "first access after APB reset completes");
        if (back_done && !err) begin
          model.apply(1'b1, addr, wdata, strb);
          new_value = model.image.exists(addr) ? model.image[addr] : '0;
          check(back == old_value || back == new_value, $sformatf(
                "0x%03h after APB reset: 0x%08h, expected 0x%08h or 0x%08h",
                addr,
                back,
                old_value,
                new_value
                ));
          if (model.image.exists(addr)) model.image[addr] = back;
        end
      end else begin
        rd(addr);
      end
      check_outputs("after APB reset");
      repeat (5) random_access(1'b0);
    end
  endtask

  // A table write held by a slow sequencer is cut by an APB reset. The core
  // had seen it, so the entry must be written and the next read correct.
  task automatic test_apb_reset_slow_table();
    bit [31:0] rdata;
    bit done;
    int entry = 77;
    for (int word = 0; word < 3; word++) wr(A_TABLE + 12'(16 * entry + 4 * word), $urandom);
    tbl_delay_min = 300;
    tbl_delay_max = 300;
    fork
      access (1'b1, A_TABLE + 12'(16 * entry + 12), 32'hC0DE_0077, 4'hF, M_EXACT, 1'b0, rdata,
              done);
      begin
        repeat (20) @(posedge pclk);
        apb_reset_pulse(5);
      end
    join
    check(!done, "slow table write was cut by the APB reset");
    model.apply(1'b1, A_TABLE + 12'(16 * entry + 12), 32'hC0DE_0077, 4'hF);
    tbl_delay_min = 0;
    tbl_delay_max = 4;
    access (1'b0, A_TABLE + 12'(16 * entry + 12), '0, '0, M_EXACT, 1'b1, rdata, done);
    check(done, "read after cut table write completes");
    check(table_mem[entry] == model.table_exp[entry], "cut table write reached the table");
    tbl_delay_max = 6;
  endtask

  task automatic test_apb_reset_first_edge();
    bit [31:0] rdata;
    bit done;
    for (int round = 0; round < 6; round++) begin
      apb_reset_pulse($urandom_range(4, 8));
      access (1'b0, cfg_addrs[round], '0, '0, M_EXACT, 1'b1, rdata, done);
      check(done, "access in the first cycle after APB reset completes");
    end
  endtask

  // The core keeps working while i_pclk is stopped, between accesses and
  // in the middle of one.
  task automatic test_pclk_stop();
    bit [31:0] rdata;
    bit done;
    seq_auto   = 1'b1;
    run_length = 5000;
    wr(A_INTR_ENABLE, 32'h1F);
    wr(A_CTRL, 32'h1);
    @(negedge pclk);
    pclk_run = 1'b0;
    repeat (50) begin
      pulse_events();
      check(intr === (model.intr_state & model.intr_enable), "o_intr with i_pclk stopped");
      repeat ($urandom_range(10, 400)) @(posedge clk);
    end
    wait (!run_active);
    repeat (2000) @(posedge clk);
    check_outputs("i_pclk stopped");
    pclk_run = 1'b1;
    rd(A_INTR_STATE);
    rd(A_MRR_DATA);
    rd(A_TRAIN_CYCLES);
    rd(A_STATUS);
    seq_auto = 1'b0;
    for (int round = 0; round < 6; round++) begin
      addr_t addr = cfg_addrs[$urandom_range(0, cfg_addrs.size()-1)];
      fork
        access (1'($urandom), addr, $urandom, 4'hF, M_EXACT, 1'b0, rdata, done);
        begin
          repeat ($urandom_range(1, 4)) @(posedge pclk);
          pclk_run = 1'b0;
          repeat ($urandom_range(100, 3000)) @(posedge clk);
          pclk_run = 1'b1;
        end
      join
      check(done, "access across a stopped i_pclk completes");
      check_outputs("after i_pclk restart");
    end
  endtask

  task automatic test_random(int unsigned count);
    for (int index = 0; index < count; index++) begin
      case ($urandom_range(
          0, 19
      ))
        0: pulse_events();
        1: shuffle_inputs();
        2: set_busy(1'($urandom));
        default: random_access(1'b0);
      endcase
    end
    set_busy(1'b0);
  endtask

  // MAIN
  initial begin
    model  = new();
    driver = new(apb);
    for (int entry = 0; entry < TBL_DEPTH; entry++) begin
      table_mem[entry] = {$urandom, $urandom, $urandom, $urandom};
      model.table_exp[entry] = table_mem[entry];
    end
    rst_n = 1'b0;
    apb.presetn = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    core_hold = 1'b0;
    cfg_restore = 1'b0;
    cfg_restore_data = '0;
    lock_restore = 1'b0;
    ret_valid = 1'b0;
    live_owned = 1'b0;
    hold_info = '0;
    seq_status = '0;
    live_fsp = '0;
    fsp_valid = '0;
    err_cnt = '0;
    res_salt = 32'h1234_5678;
    intr_event = '0;
    mrr_valid = 1'b0;
    mrr_data = '0;
    start_seen = 0;
    abort_seen = 0;
    resume_seen = 0;
    model_mrr_data = '0;
    model_mrr_seen = 1'b0;
    frozen_cfg = model.cfg_expected();

    for (int ratio = 0; ratio < NUM_RATIOS; ratio++) begin
      automatic int unsigned errors_before = errors;
      pclk_half = PCLK_PERIODS[ratio] / 2;
      $display("[%0t] i_pclk period %0d ps, i_clk period %0d ps", $time, 2 * pclk_half, CLK_PERIOD);
      fork
        begin
          @(posedge pclk);
          apb.presetn <= 1'b0;
          repeat (6) @(posedge pclk);
          apb.presetn <= 1'b1;
        end
        begin
          core_reset_assert();
          core_reset_release();
        end
      join
      start_seen = 0;
      abort_seen = 0;
      resume_seen = 0;
      model.start_count = 0;
      model.abort_count = 0;
      model.resume_count = 0;
      shuffle_inputs();

      current_test = "test_reset_values";
      test_reset_values();
      current_test = "test_rw_fields";
      test_rw_fields((ratio == 0) ? 4 : 1);
      current_test = "test_ro_wo";
      test_ro_wo();
      current_test = "test_results";
      test_results();
      current_test = "test_interrupts";
      test_interrupts();
      current_test = "test_intr_same_cycle";
      test_intr_same_cycle();
      current_test = "test_table";
      test_table();
      current_test = "test_table_refused_late";
      test_table_refused_late();
      current_test = "test_shadow";
      test_shadow();
      current_test = "test_train_cycles";
      test_train_cycles(ratio == 0);
      current_test = "test_core_hold";
      test_core_hold();
      current_test = "test_restore";
      test_restore(4);
      current_test = "test_random";
      test_random((ratio == 0) ? 2000 : 500);
      current_test = "test_pclk_stop";
      test_pclk_stop();
      current_test = "test_apb_reset_mid_access";
      test_apb_reset_mid_access(12);
      current_test = "test_apb_reset_slow_table";
      test_apb_reset_slow_table();
      current_test = "test_apb_reset_first_edge";
      test_apb_reset_first_edge();
      current_test = "test_core_reset_mid_access";
      test_core_reset_mid_access(12);
      current_test = "test_core_reset_first_edge";
      test_core_reset_first_edge();
      current_test = "test_random";
      test_random(300);
      current_test = "test_lock";
      test_lock();
      $display("[%0t] ratio %0d done, %0d new errors, %0d checks so far", $time, ratio,
               errors - errors_before, checks);
    end

    if (driver.timeouts != 0) check(1'b0, $sformatf("%0d APB accesses timed out", driver.timeouts));
    if (errors == 0 && checks > 10000) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("TEST FAILED (watchdog)");
    $finish;
  end

endmodule
