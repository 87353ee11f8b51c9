// Unit testbench of thn_pm: clock-gate enables, gated edges and the low-power handshake.
module tb_pm;
  import thn_pkg::*;

  localparam int NUM_GATES = 6;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                        rst_n;
  logic                        scan_mode;
  cfg_t                        cfg;
  logic                        seq_wake;
  logic                        seq_busy;
  logic                        search_active;
  logic                        eye_busy;
  lane_mask_t                  rd_pending;
  logic                        clk_seq;
  logic                        clk_pat;
  logic                        clk_cmp;
  logic                        clk_eye;
  logic                        clk_lvl;
  logic                        clk_gate;
  logic                        lvl_busy;
  logic                        gate_busy;
  logic       [           3:0] step_kind;
  logic                        fsp_busy;
  logic                        hold;
  logic                        ret_save_req;
  logic                        ret_save_done;
  logic       [           5:0] clk_en;
  logic                        lp_req;
  logic       [           3:0] lp_wakeup;
  logic                        lp_ack;
  logic                        lp_active;
  logic                        upd_busy;
  logic                        bus_held;
  logic                        seq_running;
  logic                        seq_abort;
  logic                        seq_event;
  logic                        seq_mrr_due;
  lane_mask_t                  seq_mrr_owed;
  lane_mask_t                  rd_valid;
  lane_mask_t                  rd_capture;
  logic                        seq_sleep;
  logic                        seq_timer_load;
  logic       [          15:0] seq_timer_value;
  logic       [          15:0] seq_timer;
  logic       [MRR_TIME_W-1:0] seq_time;
  logic       [MRR_TIME_W-1:0] seq_time_lag;

  thn_pm dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_scan_mode      (scan_mode),
      .i_cfg            (cfg),
      .i_seq_wake       (seq_wake),
      .i_seq_busy       (seq_busy),
      .i_seq_abort      (seq_abort),
      .i_seq_event      (seq_event),
      .i_seq_mrr_due    (seq_mrr_due),
      .i_seq_mrr_owed   (seq_mrr_owed),
      .i_rd_valid       (rd_valid),
      .i_rd_capture     (rd_capture),
      .i_seq_sleep      (seq_sleep),
      .i_seq_timer_load (seq_timer_load),
      .i_seq_timer_value(seq_timer_value),
      .o_seq_timer      (seq_timer),
      .o_seq_time       (seq_time),
      .o_seq_time_lag   (seq_time_lag),
      .i_search_active  (search_active),
      .i_eye_busy       (eye_busy),
      .i_lvl_busy       (lvl_busy),
      .i_gate_busy      (gate_busy),
      .i_step_kind      (step_kind),
      .i_rd_pending     (rd_pending),
      .o_clk_seq        (clk_seq),
      .o_clk_pat        (clk_pat),
      .o_clk_cmp        (clk_cmp),
      .o_clk_eye        (clk_eye),
      .o_clk_lvl        (clk_lvl),
      .o_clk_gate       (clk_gate),
      .o_clk_en         (clk_en),
      .i_lp_req         (lp_req),
      .i_lp_wakeup      (lp_wakeup),
      .o_lp_ack         (lp_ack),
      .o_lp_active      (lp_active),
      .i_upd_busy       (upd_busy),
      .i_bus_held       (bus_held),
      .i_seq_running    (seq_running),
      .i_fsp_busy       (fsp_busy),
      .i_hold           (hold),
      .o_ret_save_req   (ret_save_req),
      .i_ret_save_done  (ret_save_done)
  );

  // GATED EDGE COUNTERS
  int edges[NUM_GATES];
  always @(posedge clk_seq) edges[0]++;
  always @(posedge clk_pat) edges[1]++;
  always @(posedge clk_cmp) edges[2]++;
  always @(posedge clk_eye) edges[3]++;
  always @(posedge clk_lvl) edges[4]++;
  always @(posedge clk_gate) edges[5]++;

  // REFERENCE MODEL
  localparam int LP_WAIT_LOW = 0;
  localparam int LP_IDLE = 1;
  localparam int LP_HOLD = 2;
  localparam int LP_SAVE = 3;
  localparam int LP_ACK = 4;

  class pm_model;
    bit reason_prev[NUM_GATES];
    int lp_state;
    bit ack;
    bit active;
    bit save_req;
    int timer;  // wait timer of the sequencer
    bit expired;  // the timer reached 0 by counting in the last cycle
    longint time_base;

    function void reset();
      timer = 0;
      expired = 0;
      time_base = 0;
      foreach (reason_prev[g]) reason_prev[g] = 0;
      lp_state = LP_WAIT_LOW;
      ack = 0;
      active = 0;
      save_req = 0;
    endfunction

    // Enable of every gate in this cycle, before the model advances. The
    // sequencer's gate is not held past its reason.
    function bit enable(int gate, bit reason[NUM_GATES], bit in_reset);
      return reason[gate] || (reason_prev[gate] && gate != 0) || in_reset;
    endfunction

    // Wait timer: a load by an awake sequencer sets it, and otherwise it
    // counts down to 0. An abort only wakes the sequencer.
    function void timer_cycle(bit in_reset, bit load, int value, bit seq_enable);
      int next;
      if (in_reset) return;
      if (load && seq_enable) next = value;
      else if (timer != 0) next = timer - 1;
      else next = timer;
      expired = timer == 1 && next == 0;
      timer   = next;
      time_base++;
    endfunction

    function void cycle(bit reason[NUM_GATES], bit in_reset, bit request, bit busy, bit collapse,
                        bit hold, bit save_done);
      if (in_reset) begin
        reset();
        return;
      end
      foreach (reason_prev[g]) reason_prev[g] = reason[g];
      case (lp_state)
        LP_WAIT_LOW: if (!request) lp_state = LP_IDLE;
        LP_IDLE:
        if (request && !hold) begin
          lp_state = LP_HOLD;
          active   = 1;
        end
        LP_HOLD:
        if (!request) begin
          lp_state = LP_IDLE;
          active   = 0;
        end else if (!busy && collapse) begin
          lp_state = LP_SAVE;
          save_req = 1;
        end else if (!busy) begin
          lp_state = LP_ACK;
          ack      = 1;
        end
        LP_SAVE:
        if (save_done) begin
          save_req = 0;
          if (request) begin
            lp_state = LP_ACK;
            ack      = 1;
          end else begin
            lp_state = LP_IDLE;
            active   = 0;
          end
        end
        default:
        if (!request) begin
          lp_state = LP_IDLE;
          ack      = 0;
          active   = 0;
        end
      endcase
    endfunction
  endclass

  pm_model model = new();

  // COUNTERS
  int errors = 0;
  int cycle_count = 0;
  int acks = 0;
  int delayed_acks = 0;
  int gated_cycles[NUM_GATES];
  int open_cycles[NUM_GATES];
  int resets_with_request = 0;
  int scan_cycles = 0;
  bit running = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0t] TEST FAILED: %s", $time, what);
  endtask

  // ENVIRONMENT
  int work_rate = 20;  // per mille per cycle, new work for one unit
  bit wake_pulse = 1'b0;  // a lone i_seq_wake pulse in the next cycle
  int lp_rate = 4;
  int scan_rate = 0;
  int ctrl_state = 0;
  int ctrl_count = 0;
  int seq_count = 0;
  int search_count = 0;
  int pending_count = 0;
  int eye_count = 0;
  int upd_count = 0;
  int bus_count = 0;
  bit lp_active_seen = 1'b0;
  bit expect_edge[NUM_GATES];
  int edges_seen[NUM_GATES];
  bit reason[NUM_GATES];
  bit busy_wait = 1'b0;
  int lvl_count = 0;
  int gate_count = 0;
  int fsp_count = 0;
  int save_count = 0;
  int hold_count = 0;
  int saves = 0;
  int light_acks = 0;
  bit drop_in_save = 1'b0;  // the controller may drop its request during a collapse save
  int dropped_saves = 0;
  bit saving = 1'b0;
  bit collapse = 1'b0;
  localparam logic [3:0] SEARCH_KINDS[6] = '{
      STEP_CA_TRAIN,
      STEP_WCK_LVL,
      STEP_GATE,
      STEP_RD_LAT,
      STEP_RD_EYE,
      STEP_WR_EYE
  };

  function automatic bit start_work();
    return !lp_active_seen && int'($urandom_range(0, 999)) < work_rate;
  endfunction

  // Sequencer sleep: a sleeping sequencer stays asleep until a wake reason
  int sleep_count = 0;
  bit asleep_q = 1'b0;  // asleep with its gate closed in the last cycle
  int sleeps_woken = 0;
  int timer_wakes = 0;
  int answer_wakes = 0;
  int abort_wakes = 0;
  int directed_timer = -1;  // a load value forced by the directed case

  bit abort_q = 1'b0;  // abort input of the last cycle

  function automatic bit seq_reason_now(bit busy);
    return seq_wake || (seq_abort && !abort_q) || busy || seq_event || seq_mrr_due
        || ((rd_valid & ~rd_capture & seq_mrr_owed) != '0) || model.expired;
  endfunction

  bit wake_noise = 1'b1;  // random wake reasons of the sequencer
  bit trace_on = 1'b0;
  bit trace[$];

  task automatic drive_sleep();
    seq_abort    = wake_noise && int'($urandom_range(0, 999)) < 3;
    seq_event    = wake_noise && int'($urandom_range(0, 999)) < 8;
    seq_mrr_due  = wake_noise && int'($urandom_range(0, 999)) < 3;
    seq_mrr_owed = ($urandom_range(0, 3) == 0) ? lane_mask_t'($urandom()) : '0;
    rd_valid     = (wake_noise && $urandom_range(0, 9) == 0) ? lane_mask_t'($urandom()) : '0;
    rd_capture   = lane_mask_t'($urandom());
    // Work of its own ends a sleep only together with a wake reason.
    if (asleep_q && !seq_reason_now(1'b0)) seq_busy = 1'b0;
    seq_sleep = 1'b0;
    if (!seq_busy && seq_running) begin
      if (sleep_count > 0) sleep_count--;
      else if ($urandom_range(0, 3) == 0) sleep_count = $urandom_range(1, 40);
      seq_sleep = sleep_count > 0;
    end
    seq_timer_load  = seq_busy && $urandom_range(0, 3) == 0;
    seq_timer_value = 16'($urandom_range(0, 24));
    if (directed_timer >= 0 && seq_busy) begin
      seq_timer_load  = 1'b1;
      seq_timer_value = 16'(directed_timer);
      directed_timer  = -1;
    end
  endtask

  // Units start new work only when o_lp_active was low in the last cycle
  task automatic drive_units();
    automatic bit started = start_work();
    seq_wake   = wake_pulse || started;
    wake_pulse = 1'b0;
    if (seq_count > 0) seq_count--;
    else if (started && $urandom_range(0, 1) == 0) seq_count = $urandom_range(1, 30);
    seq_busy = seq_count > 0;
    if (seq_busy) seq_running = 1'b1;
    else if (sleep_count == 0 && $urandom_range(0, 15) == 0) seq_running = 1'b0;
    drive_sleep();

    if (bus_count > 0) bus_count--;
    else if (seq_busy && !lp_active_seen && $urandom_range(0, 3) == 0)
      bus_count = $urandom_range(1, 20);
    bus_held = bus_count > 0;

    if (search_count > 0) search_count--;
    else if (bus_held && !lp_active_seen && $urandom_range(0, 3) == 0) begin
      search_count = $urandom_range(1, 25);
      step_kind = SEARCH_KINDS[$urandom_range(0, 5)];
    end else if ($urandom_range(0, 7) == 0) begin
      step_kind = 4'($urandom());
    end
    search_active = search_count > 0;

    if (search_active && $urandom_range(0, 5) == 0) lvl_count = $urandom_range(1, 4);
    else if (lvl_count > 0) lvl_count--;
    lvl_busy = lvl_count > 0;
    if (search_active && $urandom_range(0, 5) == 0) gate_count = $urandom_range(1, 4);
    else if (gate_count > 0) gate_count--;
    gate_busy = gate_count > 0;

    // Set-point store: switches of its own, and the collapse save
    if (fsp_count > 0) fsp_count--;
    else if (start_work() && $urandom_range(0, 3) == 0) fsp_count = $urandom_range(1, 30);
    ret_save_done = 1'b0;
    if (!rst_n) begin
      saving = 1'b0;
    end else if (saving) begin
      if (save_count == 0) begin
        ret_save_done = 1'b1;
        saving = 1'b0;
        saves++;
      end else begin
        save_count--;
      end
    end else if (ret_save_req) begin
      saving = 1'b1;
      save_count = $urandom_range(0, 40);
    end
    // The store is still busy in the cycle of its done
    fsp_busy = fsp_count > 0 || saving || ret_save_done;

    if (hold_count > 0) hold_count--;
    hold = hold_count > 0;

    if (search_active && $urandom_range(0, 3) == 0) pending_count = $urandom_range(1, 8);
    else if (pending_count > 0) pending_count--;
    rd_pending = pending_count > 0 ? lane_mask_t'($urandom_range(1, 255)) : '0;

    if (search_active && $urandom_range(0, 3) == 0) eye_count = $urandom_range(1, 4);
    else if (eye_count > 0) eye_count--;
    eye_busy = eye_count > 0;

    if (upd_count > 0) upd_count--;
    else if (start_work()) upd_count = $urandom_range(1, 12);
    upd_busy = upd_count > 0;

    if (int'($urandom_range(0, 999)) < scan_rate) scan_mode = !scan_mode;
  endtask

  // The controller holds the request until it has seen the acknowledge
  // A request still up when the core is reset is dropped, and none is raised during reset
  task automatic drive_controller();
    if (!rst_n && ctrl_state == 1) begin
      ctrl_count = $urandom_range(0, 30);
      ctrl_state = 2;
    end
    case (ctrl_state)
      0:
      if (rst_n && !lp_ack && int'($urandom_range(0, 999)) < lp_rate) begin
        lp_req = 1'b1;
        lp_wakeup = 4'($urandom());
        busy_wait = seq_running || bus_held || upd_busy || fsp_busy;
        ctrl_state = 1;
      end
      1:
      if (lp_ack) begin
        ctrl_count = $urandom_range(0, 30);
        ctrl_state = 2;
      end else if (drop_in_save && ret_save_req && $urandom_range(0, 7) == 0) begin
        lp_req = 1'b0;
        ctrl_state = 3;
      end
      2: begin
        if (ctrl_count == 0) begin
          lp_req = 1'b0;
          ctrl_state = 3;
        end else begin
          ctrl_count--;
        end
      end
      default: if (!lp_ack) ctrl_state = 0;
    endcase
  endtask

  task automatic check_registers();
    if (lp_ack !== model.ack) fail($sformatf("o_lp_ack %0b, model %0b", lp_ack, model.ack));
    if (ret_save_req !== model.save_req)
      fail($sformatf("o_ret_save_req %0b, model %0b", ret_save_req, model.save_req));
    if (lp_active !== model.active)
      fail($sformatf("o_lp_active %0b, model %0b", lp_active, model.active));
    for (int g = 0; g < NUM_GATES; g++) begin
      int count = edges[g] - edges_seen[g];
      edges_seen[g] = edges[g];
      if (count != int'(expect_edge[g]))
        fail($sformatf("gate %0d gave %0d edges, expected %0b", g, count, expect_edge[g]));
    end
  endtask

  task automatic check_enables();
    for (int g = 0; g < NUM_GATES; g++) begin
      bit want = model.enable(g, reason, !rst_n);
      if (clk_en[g] !== want) fail($sformatf("o_clk_en[%0d] %0b, model %0b", g, clk_en[g], want));
      expect_edge[g] = want || scan_mode;
      if (!want) gated_cycles[g]++;
      else open_cycles[g]++;
    end
  endtask

  always @(negedge clk) begin
    if (running) begin
      automatic bit was_ack = lp_ack;
      check_registers();
      lp_active_seen = lp_active;
      drive_units();
      drive_controller();
      reason[0] = seq_reason_now(seq_busy);
      reason[1] = search_active;
      reason[2] = seq_wake || search_active || (|rd_pending);
      reason[3] = search_active || eye_busy;
      reason[4] = (search_active && (step_kind == STEP_CA_TRAIN || step_kind == STEP_WCK_LVL))
          || lvl_busy;
      reason[5] = (search_active && (step_kind == STEP_GATE || step_kind == STEP_RD_LAT))
          || gate_busy;
      collapse = lp_wakeup >= cfg.collapse_thr;
      #1;
      check_enables();
      if (seq_timer !== 16'(model.timer))
        fail($sformatf("wait timer %0d, model %0d", seq_timer, model.timer));
      if (rst_n && (seq_time !== MRR_TIME_W'(model.time_base)
                    || (model.time_base > 0 && seq_time_lag !== MRR_TIME_W'(model.time_base - 1))))
        fail($sformatf("time base %0d, model %0d", seq_time, model.time_base));
      if (model.expired && !seq_busy && seq_sleep) timer_wakes++;
      if ((rd_valid & ~rd_capture & seq_mrr_owed) != '0 && seq_sleep) answer_wakes++;
      if (seq_abort && !abort_q && seq_sleep && model.timer != 0) abort_wakes++;
      if (asleep_q && clk_en[0]) sleeps_woken++;
      asleep_q = seq_sleep && !clk_en[0];
      if (trace_on) trace.push_back(clk_en[0]);
      model.timer_cycle(!rst_n, seq_timer_load, seq_timer_value, clk_en[0]);
      abort_q = rst_n && seq_abort;
      if (!rst_n) begin
        model.timer = 0;
        model.expired = 0;
        model.time_base = 0;
      end
      if (lp_ack && (seq_running || bus_held || upd_busy))
        fail("low power acknowledged while training or an update runs");
      if (scan_mode) scan_cycles++;
      if (lp_ack && (fsp_busy || hold)) fail("low power acknowledged during a switch or a restore");
      if (rst_n && ret_save_done && !lp_req && model.lp_state == LP_SAVE) dropped_saves++;
      model.cycle(reason, !rst_n, lp_req, seq_running || bus_held || upd_busy || fsp_busy, collapse,
                  hold, ret_save_done);
      if (model.ack && !was_ack) begin
        acks++;
        if (!collapse) light_acks++;
        if (busy_wait) delayed_acks++;
      end
      cycle_count++;
    end
  end

  // SEQUENCES
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    // Restore stand-in after a collapse
    if ($urandom_range(0, 1)) hold_count = $urandom_range(1, 40);
  endtask

  initial begin
    cfg = '0;
    rst_n = 1'b0;
    scan_mode = 1'b0;
    seq_wake = 1'b0;
    seq_busy = 1'b0;
    search_active = 1'b0;
    eye_busy = 1'b0;
    rd_pending = '0;
    lp_req = 1'b0;
    lp_wakeup = '0;
    lvl_busy = 1'b0;
    gate_busy = 1'b0;
    step_kind = '0;
    fsp_busy = 1'b0;
    hold = 1'b0;
    ret_save_done = 1'b0;
    cfg.collapse_thr = 4'd8;
    upd_busy = 1'b0;
    bus_held = 1'b0;
    seq_running = 1'b0;
    seq_abort = 1'b0;
    seq_event = 1'b0;
    seq_mrr_due = 1'b0;
    seq_mrr_owed = '0;
    rd_valid = '0;
    rd_capture = '0;
    seq_sleep = 1'b0;
    seq_timer_load = 1'b0;
    seq_timer_value = '0;
    foreach (edges_seen[g]) begin
      edges_seen[g]   = 0;
      expect_edge[g]  = 1'b1;
      gated_cycles[g] = 0;
      open_cycles[g]  = 0;
    end
    model.reset();
    @(negedge clk);
    running = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    $display("case: random work and low-power requests");
    repeat (20000) @(negedge clk);

    // The save still completes, and no acknowledge follows it
    $display("case: low-power request dropped during a collapse save");
    drop_in_save = 1'b1;
    repeat (20000) @(negedge clk);
    drop_in_save = 1'b0;

    $display("case: core reset with the low-power request held");
    for (int i = 0; i < 20; i++) begin
      for (int wait_count = 0; !lp_ack; wait_count++) begin
        if (wait_count == 20000) begin
          $display("TEST FAILED: no low-power acknowledge to reset under");
          $finish;
        end
        @(negedge clk);
      end
      apply_reset($urandom_range(1, 5));
      resets_with_request++;
      repeat ($urandom_range(0, 40)) @(negedge clk);
    end

    $display("case: reset in mid-traffic");
    for (int i = 0; i < 20; i++) begin
      repeat ($urandom_range(5, 200)) @(negedge clk);
      apply_reset($urandom_range(1, 3));
    end

    $display("case: scan mode");
    scan_rate = 50;
    repeat (5000) @(negedge clk);
    scan_rate = 0;
    scan_mode = 1'b0;

    $display("case: idle gates");
    work_rate  = 0;
    lp_rate    = 0;
    wake_noise = 1'b0;
    repeat (200) @(negedge clk);
    for (int g = 0; g < NUM_GATES; g++) begin
      if (clk_en[g] !== 1'b0) fail($sformatf("gate %0d open with no work", g));
    end

    // A START or RESUME pulse alone opens the compare gate for two cycles
    $display("case: lone wake pulse reaches the compare unit");
    for (int i = 0; i < 4; i++) begin
      int cmp_edges;
      repeat (3) @(negedge clk);
      if (clk_en[2] !== 1'b0) fail("compare gate open before the wake pulse");
      wake_pulse = 1'b1;
      cmp_edges  = edges[2];
      repeat (4) @(negedge clk);
      if (edges[2] - cmp_edges != 2)
        fail($sformatf(
             "compare clock gave %0d edges for a wake pulse, expected 2", edges[2] - cmp_edges));
    end

    // A sequencer that loads n and sleeps has its gate closed for exactly n
    // cycles, and the timer alone opens it again.
    $display("case: wake timer");
    for (int trial = 0; trial < 6; trial++) begin
      int count;
      int closed;
      count = (trial == 0) ? 1 : $urandom_range(2, 300);
      repeat (3) @(negedge clk);
      trace.delete();
      trace_on = 1'b1;
      seq_count = 2;
      directed_timer = count;
      sleep_count = count + 20;
      repeat (count + 8) @(negedge clk);
      trace_on = 1'b0;
      // trace: closed, the busy cycle with the load, closed, the wake
      begin
        int index;
        index  = 0;
        closed = 0;
        while (index < trace.size() && !trace[index]) index++;
        while (index < trace.size() && trace[index]) index++;
        while (index < trace.size() && !trace[index]) begin
          closed++;
          index++;
        end
        if (index >= trace.size()) fail("the timer never woke the sequencer");
      end
      if (closed != count)
        fail($sformatf("gate closed %0d cycles for a timer of %0d", closed, count));
      if (seq_timer !== 16'd0) fail("timer not at 0 after its wake");
      sleep_count = 0;
      seq_running = 1'b0;
    end

    // An abort wakes a sequencer asleep on its timer and leaves the count
    // alone, so the wait it sleeps in runs to its end. An abort held high, as
    // a switch holds it, wakes it in its first cycle only, and the timer
    // wakes it again at the end of the wait.
    $display("case: abort while asleep");
    for (int trial = 0; trial < 6; trial++) begin
      int count_before;
      int held;
      int open;
      held = (trial < 2) ? 1 : $urandom_range(2, 150);
      repeat (3) @(negedge clk);
      seq_count = 2;
      directed_timer = 200;
      sleep_count = 400;
      repeat (40) @(negedge clk);
      if (clk_en[0] !== 1'b0) fail("gate open while the sequencer sleeps on its timer");
      count_before = seq_timer;
      force seq_abort = 1'b1;
      #1;
      if (clk_en[0] !== 1'b1) fail("an abort did not wake the sleeping sequencer");
      open = 0;
      repeat (held) begin
        @(negedge clk);
        #1;
        if (clk_en[0] === 1'b1) open++;
      end
      release seq_abort;
      #1;
      if (seq_timer != 16'(count_before - held)) fail("an abort changed the count of the wait");
      if (open != 0) fail($sformatf("held abort kept the gate open %0d cycles", open));
      // The wake comes in the first cycle with the timer at 0.
      open = 0;
      while (seq_timer != 0) begin
        if (clk_en[0] === 1'b1) open++;
        @(negedge clk);
        #1;
      end
      if (clk_en[0] !== 1'b1) fail("the end of the wait did not wake the sequencer after an abort");
      if (open != 0) fail($sformatf("gate open %0d cycles in the rest of the wait", open));
      sleep_count = 0;
      seq_running = 1'b0;
      repeat (50) @(negedge clk);
    end

    // A core reset clears a wait that is counting, so no wake follows it.
    $display("case: core reset during a wait");
    for (int trial = 0; trial < 3; trial++) begin
      int open;
      repeat (3) @(negedge clk);
      seq_count = 2;
      directed_timer = 300;
      sleep_count = 400;
      repeat ($urandom_range(20, 200)) @(negedge clk);
      if (seq_timer == 16'd0) fail("the wait was not counting before the reset");
      sleep_count = 0;
      seq_running = 1'b0;
      hold_count  = 0;
      apply_reset($urandom_range(1, 3));
      #1;
      if (seq_timer !== 16'd0) fail($sformatf("wait timer %0d after a core reset", seq_timer));
      open = 0;
      repeat (400) begin
        @(negedge clk);
        #1;
        if (clk_en[0] === 1'b1) open++;
      end
      if (open != 0) fail($sformatf("sequencer gate open %0d cycles after a core reset", open));
    end

    $display("sleeps woken %0d (timer %0d, answer %0d, abort %0d)", sleeps_woken, timer_wakes,
             answer_wakes, abort_wakes);
    if (sleeps_woken < 100 || timer_wakes < 20 || answer_wakes < 20 || abort_wakes < 5)
      fail("too few sleeps woken by the timer, an answer or an abort");
    $display("cycles %0d, low-power acks %0d (%0d after waiting for work), resets with request %0d",
             cycle_count, acks, delayed_acks, resets_with_request);
    for (int g = 0; g < NUM_GATES; g++)
    $display("gate %0d closed %0d cycles, open %0d", g, gated_cycles[g], open_cycles[g]);
    $display("collapse saves %0d, light acknowledges %0d", saves, light_acks);
    if (saves < 10 || light_acks < 10) fail("too few collapse saves or light requests");
    $display("collapse saves ended without a request %0d", dropped_saves);
    if (dropped_saves < 5) fail("too few collapse saves whose request dropped");
    if (acks < 50 || delayed_acks < 10 || scan_cycles < 1000)
      fail("too few handshakes or scan cycles");
    for (int g = 0; g < NUM_GATES; g++) begin
      if (gated_cycles[g] < 1000 || open_cycles[g] < 1000)
        fail("a gate was not exercised both ways");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
