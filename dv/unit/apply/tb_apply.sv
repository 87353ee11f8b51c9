// Unit testbench of thn_apply against a cycle model of its rules.
module tb_apply;
  import thn_pkg::*;

  parameter int NUM_RANKS = 2;
  parameter bit PER_BIT_DESKEW = 1'b1;

  localparam int KIND_RD = 0;
  localparam int KIND_WR = 1;
  localparam int STEP_NONE = 0;
  localparam int STEP_UP = 1;
  localparam int STEP_DOWN = 2;
  localparam int RES_DELAY = 3;
  localparam int OVR_DELAY = 3;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                        rst_n;
  cfg_t                                        cfg;
  override_t                                   override;
  logic                                        commit;
  commit_t                                     commit_data;
  logic                                        bus_held;
  logic                                        seq_busy;
  logic                                        lp_active;
  logic                                        trk_valid;
  rank_t                                       trk_rank;
  logic                                        trk_wr;
  pin_mask_t                                   trk_up;
  pin_mask_t                                   trk_down;
  logic                                        remeasure_req;
  logic                                        retrain_req;
  logic                                        phyupd_req;
  logic      [          1:0]                   phyupd_type;
  logic                                        phyupd_ack;
  logic                                        ctrlupd_req;
  fsp_t                                        ctrlupd_fsp;
  logic                                        ctrlupd_ack;
  logic                                        switch_abort;
  fsp_t                                        live_fsp;
  logic      [  NUM_FSP-1:0]                   fsp_valid;
  logic                                        upd_busy;
  code_t     [NUM_RANKS-1:0][    NUM_PINS-1:0] rd_code;
  code_t     [NUM_RANKS-1:0][    NUM_PINS-1:0] wr_code;
  vref_t     [NUM_RANKS-1:0][   NUM_LANES-1:0] rd_vref;
  code_t     [NUM_RANKS-1:0][   NUM_LANES-1:0] gate_code;
  rdlat_t    [NUM_RANKS-1:0][   NUM_LANES-1:0] rd_lat;
  code_t     [NUM_RANKS-1:0][   NUM_LANES-1:0] wck_code;
  code_t     [NUM_RANKS-1:0][NUM_CHANNELS-1:0] ca_code;
  vref_t     [NUM_RANKS-1:0][   NUM_LANES-1:0] wr_vref;
  res_sel_t                                    res_sel;
  res_t                                        res;
  logic                                        cfg_error;
  logic                                        fsp_untrained;

  thn_apply #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_override     (override),
      .i_commit       (commit),
      .i_commit_data  (commit_data),
      .i_bus_held     (bus_held),
      .i_seq_busy     (seq_busy),
      .i_lp_active    (lp_active),
      .i_trk_valid    (trk_valid),
      .i_trk_rank     (trk_rank),
      .i_trk_wr       (trk_wr),
      .i_trk_up       (trk_up),
      .i_trk_down     (trk_down),
      .o_remeasure_req(remeasure_req),
      .o_retrain_req  (retrain_req),
      .o_phyupd_req   (phyupd_req),
      .o_phyupd_type  (phyupd_type),
      .i_phyupd_ack   (phyupd_ack),
      .i_ctrlupd_req  (ctrlupd_req),
      .i_ctrlupd_fsp  (ctrlupd_fsp),
      .o_ctrlupd_ack  (ctrlupd_ack),
      .o_switch_abort (switch_abort),
      .o_live_fsp     (live_fsp),
      .o_fsp_valid    (fsp_valid),
      .o_upd_busy     (upd_busy),
      .o_rd_code      (rd_code),
      .o_wr_code      (wr_code),
      .o_rd_vref      (rd_vref),
      .o_gate_code    (gate_code),
      .o_rd_lat       (rd_lat),
      .o_wck_code     (wck_code),
      .o_ca_code      (ca_code),
      .o_wr_vref      (wr_vref),
      .i_res_sel      (res_sel),
      .o_res          (res),
      .o_cfg_error    (cfg_error),
      .o_fsp_untrained(fsp_untrained)
  );

  // INPUTS OF ONE CYCLE
  typedef struct {
    logic      commit;
    commit_t   commit_data;
    logic      bus_held;
    logic      seq_busy;
    logic      lp_active;
    logic      trk_valid;
    int        trk_rank;
    int        trk_wr;
    pin_mask_t trk_up;
    pin_mask_t trk_down;
    logic      phyupd_ack;
    logic      ctrlupd_req;
    int        ctrlupd_fsp;
    int        guard;
    int        upd_age;
    int        upd_bound[4];
    int        upd_type;
  } cycle_in_t;

  // REFERENCE MODEL
  // Windows are kept as absolute edges here, independent of the margin form
  // used by the design.
  class apply_model;
    int code[MAX_RANKS][2][NUM_PINS];  // per pin, or per lane at the lane's index
    int left_edge[MAX_RANKS][2][NUM_PINS];
    int right_edge[MAX_RANKS][2][NUM_PINS];
    bit two_region[MAX_RANKS][NUM_PINS];
    int rd_vref[MAX_RANKS][NUM_LANES];
    int wr_vref[MAX_RANKS][NUM_LANES];
    int gate[MAX_RANKS][NUM_LANES];
    int lat[MAX_RANKS][NUM_LANES];
    int wck[MAX_RANKS][NUM_LANES];
    int ca[MAX_RANKS][NUM_CHANNELS];
    int pending[MAX_RANKS][2][NUM_PINS];

    bit phy_requested;  // request raised, grant not yet seen
    bit phy_showing;  // granted, request held while the new codes show
    bit phy_closing;  // request dropped, acknowledge still high
    bit req;
    int req_type;
    bit ack;  // controller-update acknowledge
    bit ack_granted;  // first acknowledge cycle, the window
    bit ack_closing;
    bit switching;
    int target;
    bit abort;
    bit switch_hold;  // a switch met a held bus and waits for the sequence end
    int live_fsp;
    bit batch;
    int age;
    bit err_sent;
    int err_type;
    int err_bound;
    bit cfg_error;
    bit untrained;
    bit remeasure;
    bit retrain;

    // events of the last cycle, for the directed checks
    int steps_applied;
    int steps_dropped;
    bit last_window;

    function void reset();
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int k = 0; k < 2; k++) begin
          for (int p = 0; p < NUM_PINS; p++) begin
            code[r][k][p] = 0;
            left_edge[r][k][p] = 0;
            right_edge[r][k][p] = 0;
            pending[r][k][p] = STEP_NONE;
          end
        end
        for (int p = 0; p < NUM_PINS; p++) two_region[r][p] = 0;
        for (int l = 0; l < NUM_LANES; l++) begin
          rd_vref[r][l] = 64;
          wr_vref[r][l] = 64;
          gate[r][l] = 0;
          lat[r][l] = 0;
          wck[r][l] = 0;
        end
        for (int c = 0; c < NUM_CHANNELS; c++) ca[r][c] = 0;
      end
      phy_requested = 0;
      phy_showing = 0;
      phy_closing = 0;
      req = 0;
      req_type = 0;
      ack = 0;
      ack_granted = 0;
      ack_closing = 0;
      switching = 0;
      target = 0;
      abort = 0;
      switch_hold = 0;
      live_fsp = 0;
      batch = 0;
      age = 0;
      err_sent = 0;
      err_type = 0;
      err_bound = 0;
      cfg_error = 0;
      untrained = 0;
      remeasure = 0;
      retrain = 0;
      steps_applied = 0;
      steps_dropped = 0;
      last_window = 0;
    endfunction

    function int code_index(int pin);
      return PER_BIT_DESKEW ? pin : pin / PINS_PER_LANE;
    endfunction

    function int live_code(int rank, int kind, int pin);
      return code[rank][kind][code_index(pin)];
    endfunction

    function bit upd_busy();
      return phy_requested || phy_showing || phy_closing || ack || ack_closing || abort;
    endfunction

    function void cycle(cycle_in_t in);
      bit grant = phy_requested && in.phyupd_ack;
      bit ctrl_commit = ack_granted && !switching;
      bit switch_commit = ack_granted && switching;
      bit switch_req = !ack && !ack_closing && in.ctrlupd_req && in.ctrlupd_fsp != live_fsp;
      bit window = grant || ctrl_commit;
      bit do_commit = in.commit && in.bus_held;
      bit trk_step = 0;
      bit drop_rd = 0;
      bit drop_wr = 0;
      bit due;
      bit bound_ok;
      bit raise_ok;
      bit blocked;
      int num_codes = PER_BIT_DESKEW ? NUM_PINS : NUM_LANES;
      int pins_per_code = PER_BIT_DESKEW ? 1 : PINS_PER_LANE;

      steps_applied = 0;
      steps_dropped = 0;
      last_window   = window;

      // Codes, windows and pending steps
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int k = 0; k < 2; k++) begin
          for (int index = 0; index < num_codes; index++) begin
            int lane = PER_BIT_DESKEW ? index / PINS_PER_LANE : index;
            int first = PER_BIT_DESKEW ? index : index * PINS_PER_LANE;
            int wanted = k == KIND_WR ? TGT_WR : TGT_RD;
            bit hit = do_commit && int'(in.commit_data.rank) == r
                && in.commit_data.lane_mask[lane] && int'(in.commit_data.target) == wanted;
            bit trk_hit = in.trk_valid && in.trk_rank == r && in.trk_wr == k;
            bit up = in.trk_up[first];
            bit down = in.trk_down[first];
            if (hit) begin
              int value = int'(in.commit_data.code[first]);
              code[r][k][index] = value;
              for (int p = first; p < first + pins_per_code; p++) begin
                left_edge[r][k][p]  = value - int'(in.commit_data.win_left[p]);
                right_edge[r][k][p] = value + int'(in.commit_data.win_right[p]);
              end
            end else if (window && pending[r][k][index] != STEP_NONE) begin
              int next = code[r][k][index] + (pending[r][k][index] == STEP_UP ? 1 : -1);
              bit ok = next >= 0 && next <= 1023;
              for (int p = first; p < first + pins_per_code; p++) begin
                if (next < left_edge[r][k][p] + in.guard) ok = 0;
                if (next > right_edge[r][k][p] - in.guard) ok = 0;
              end
              if (ok) begin
                code[r][k][index] = next;
                steps_applied++;
              end else begin
                steps_dropped++;
                if (k == KIND_RD) drop_rd = 1;
                else drop_wr = 1;
              end
            end
            if (trk_hit && (up != down)) trk_step = 1;
            if (hit || switch_commit) pending[r][k][index] = STEP_NONE;
            else if (trk_hit && (up || down))
              pending[r][k][index] = (up && down) ? STEP_NONE : (up ? STEP_UP : STEP_DOWN);
            else if (window) pending[r][k][index] = STEP_NONE;
          end
        end

        // Lane and channel fields
        if (do_commit && int'(in.commit_data.rank) == r) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            if (in.commit_data.lane_mask[l]) begin
              case (int'(in.commit_data.target))
                TGT_RD: begin
                  rd_vref[r][l] = int'(in.commit_data.vref[l]);
                  for (int s = 0; s < PINS_PER_LANE; s++)
                  two_region[r][l*PINS_PER_LANE+s] = in.commit_data.two_region[l*PINS_PER_LANE+s];
                end
                TGT_WR:   wr_vref[r][l] = int'(in.commit_data.vref[l]);
                TGT_GATE: gate[r][l] = int'(in.commit_data.code[l*PINS_PER_LANE]);
                TGT_LAT:  lat[r][l] = int'(in.commit_data.code[l*PINS_PER_LANE]) % 64;
                TGT_WCK:  wck[r][l] = int'(in.commit_data.code[l*PINS_PER_LANE]);
                default:  ;
              endcase
            end
          end
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (int'(in.commit_data.target) == TGT_CA
                && (in.commit_data.lane_mask[2*c] || in.commit_data.lane_mask[2*c+1]))
              ca[r][c] = int'(in.commit_data.code[c*2*PINS_PER_LANE]);
          end
        end
      end
      remeasure = drop_rd;
      retrain = drop_wr;

      // Batch and configuration error
      due = batch && age >= in.upd_age;
      bound_ok = in.upd_bound[in.upd_type] >= 4;
      raise_ok = !phy_requested && !phy_showing && !phy_closing && due && !in.phyupd_ack
          && !in.lp_active && !in.seq_busy && !in.bus_held && !ack && !ack_closing
          && !in.ctrlupd_req;
      cfg_error = 0;
      if (window || switch_commit || !batch) begin
        err_sent = 0;
      end else if (err_sent && (err_type != in.upd_type
                 || err_bound != in.upd_bound[in.upd_type])) begin
        err_sent = 0;
      end else if (raise_ok && !bound_ok && !err_sent) begin
        err_sent  = 1;
        err_type  = in.upd_type;
        err_bound = in.upd_bound[in.upd_type];
        cfg_error = 1;
      end
      if (window || switch_commit || !batch) begin
        batch = trk_step;
        age   = 0;
      end else if (age < 65535) begin
        age++;
      end

      // PHY update
      // A waiting bus request (busy, bus not held) does not block a controller update
      blocked = in.phyupd_ack || phy_showing || phy_closing || in.bus_held || in.lp_active
          || (switch_hold && in.seq_busy);
      if (phy_closing) begin
        if (!in.phyupd_ack) phy_closing = 0;
      end else if (phy_showing) begin
        phy_showing = 0;
        phy_closing = 1;
        req = 0;
      end else if (phy_requested) begin
        if (in.phyupd_ack) begin
          phy_requested = 0;
          phy_showing   = 1;
        end
      end else if (raise_ok && bound_ok) begin
        phy_requested = 1;
        req = 1;
        req_type = in.upd_type;
      end

      // Switch abort, a level until the sequencer is idle
      abort = in.seq_busy && (abort || switch_req);
      switch_hold = in.seq_busy && (switch_hold || (switch_req && in.bus_held));

      // Controller update and switch, acknowledge high for two cycles
      untrained = 0;
      if (ack_granted) begin
        ack_granted = 0;
        if (switching) live_fsp = target;
      end else if (ack) begin
        ack = 0;
        ack_closing = 1;
      end else if (ack_closing) begin
        if (!in.ctrlupd_req) ack_closing = 0;
      end else if (in.ctrlupd_req && !blocked) begin
        ack = 1;
        ack_granted = 1;
        switching = in.ctrlupd_fsp != live_fsp;
        target = in.ctrlupd_fsp;
        untrained = switching;
      end
    endfunction

    function res_t result(res_sel_t sel);
      res_t value = '0;
      int   r = int'(sel.rank);
      int   p = int'(sel.pin);
      int   lane;
      if (r >= NUM_RANKS || p >= NUM_PINS) return value;
      lane             = p / PINS_PER_LANE;
      value.rd_code    = code_t'(live_code(r, KIND_RD, p));
      value.wr_code    = code_t'(live_code(r, KIND_WR, p));
      value.rd_left    = margin_t'(clamp(live_code(r, KIND_RD, p) - left_edge[r][KIND_RD][p]));
      value.rd_right   = margin_t'(clamp(right_edge[r][KIND_RD][p] - live_code(r, KIND_RD, p)));
      value.wr_left    = margin_t'(clamp(live_code(r, KIND_WR, p) - left_edge[r][KIND_WR][p]));
      value.wr_right   = margin_t'(clamp(right_edge[r][KIND_WR][p] - live_code(r, KIND_WR, p)));
      value.two_region = two_region[r][p];
      value.rd_vref    = vref_t'(rd_vref[r][lane]);
      value.wr_vref    = vref_t'(wr_vref[r][lane]);
      value.gate_code  = code_t'(gate[r][lane]);
      value.rd_lat     = rdlat_t'(lat[r][lane]);
      value.wck_code   = code_t'(wck[r][lane]);
      value.ca_code    = code_t'(ca[r][lane/2]);
      return value;
    endfunction

    function int clamp(int margin);
      return margin < 0 ? 0 : (margin > 127 ? 127 : margin);
    endfunction
  endclass

  apply_model model = new();

  // CHECK COUNTERS
  int errors = 0;
  int checks = 0;
  int cycle_count = 0;
  int phyupd_raised = 0;
  int phyupd_granted = 0;
  int ctrlupd_acked = 0;
  int switches = 0;
  int aborts_seen = 0;
  int cfg_errors = 0;
  int remeasures = 0;
  int retrains = 0;
  int windows_with_steps = 0;
  int overrides_seen = 0;
  int commits_done = 0;
  bit running = 1'b0;
  bit phyupd_req_seen = 1'b0;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("[%0t] TEST FAILED: %s", $time, what);
  endtask

  // ENVIRONMENT KNOBS
  int phy_ack_delay_max = 6;
  bit phy_ack_auto = 1'b1;
  int ctrl_rate = 0;  // per mille per cycle
  int ctrl_switch_rate = 0;  // per mille of controller updates
  bit ctrl_in_window = 1'b0;  // controller may raise its request under its own PHY acknowledge
  int trk_rate = 0;
  int train_rate = 0;
  int lp_rate = 0;
  int res_random = 1;
  bit train_random_commits = 1'b1;
  int last_trk_cycle = 0;

  // queued directed requests, applied one per cycle ahead of random traffic
  typedef struct {
    int        rank;
    int        wr;
    pin_mask_t up;
    pin_mask_t down;
  } trk_req_t;
  trk_req_t  trk_queue         [        $];
  commit_t   commit_queue      [        $];
  bit        ctrl_kick = 1'b0;
  int        ctrl_kick_fsp = 0;

  // agent state
  int        phy_state = 0;
  int        phy_count = 0;
  int        ctrl_state = 0;
  int        ctrl_count = 0;
  int        train_state = 0;
  int        train_count = 0;
  int        lp_count = 0;

  override_t ovr_hist          [OVR_DELAY];
  res_t      res_queue         [        $];

  // RANDOM DATA
  function automatic commit_t random_commit(int rank, int target, int base, int margin_max);
    commit_t value = '0;
    value.rank      = rank_t'(rank);
    value.target    = 3'(target);
    value.lane_mask = lane_mask_t'($urandom_range(1, 255));
    for (int p = 0; p < NUM_PINS; p++) begin
      int c = base + int'($urandom_range(0, 40)) - 20;
      if (c < 0) c = 0;
      if (c > 1023) c = 1023;
      value.code[p]       = code_t'(c);
      value.win_left[p]   = margin_t'($urandom_range(0, margin_max));
      value.win_right[p]  = margin_t'($urandom_range(0, margin_max));
      value.two_region[p] = 1'($urandom_range(0, 1));
    end
    for (int l = 0; l < NUM_LANES; l++) value.vref[l] = vref_t'($urandom_range(0, 127));
    return value;
  endfunction

  function automatic override_t random_override();
    override_t value = '0;
    value.en        = 1'($urandom_range(0, 3) != 0);
    value.target    = 3'($urandom_range(0, 5));
    value.rank      = rank_t'($urandom_range(0, 1));
    value.lane_mask = lane_mask_t'($urandom());
    for (int p = 0; p < NUM_PINS; p++) value.code[p] = code_t'($urandom_range(0, 1023));
    for (int l = 0; l < NUM_LANES; l++) value.vref[l] = vref_t'($urandom_range(0, 127));
    return value;
  endfunction

  function automatic pin_mask_t sparse_mask(int count);
    pin_mask_t value = '0;
    for (int i = 0; i < count; i++) value[$urandom_range(0, NUM_PINS-1)] = 1'b1;
    return value;
  endfunction

  // Pins whose request counts: every pin, or the first pin of a lane
  function automatic pin_mask_t step_mask(int count);
    pin_mask_t value = '0;
    for (int i = 0; i < count; i++) begin
      int lane = $urandom_range(0, NUM_LANES - 1);
      int slot = PER_BIT_DESKEW ? $urandom_range(0, PINS_PER_LANE - 1) : 0;
      value[lane*PINS_PER_LANE+slot] = 1'b1;
    end
    return value;
  endfunction

  // PORT CHECK
  function automatic bit ovr_hits(override_t ovr, int rank, int target, int lane);
    bit lane_hit = ovr.lane_mask[lane];
    if (target == TGT_CA) lane_hit = ovr.lane_mask[lane&~1] || ovr.lane_mask[lane|1];
    return ovr.en && int'(ovr.rank) == rank && int'(ovr.target) == target && lane_hit;
  endfunction

  task automatic check_ports();
    override_t ovr = ovr_hist[OVR_DELAY-1];
    checks++;
    if (phyupd_req !== model.req)
      fail($sformatf("o_phyupd_req %0b, model %0b", phyupd_req, model.req));
    if (model.req && phyupd_type !== 2'(model.req_type)) fail("o_phyupd_type");
    if (ctrlupd_ack !== model.ack)
      fail($sformatf("o_ctrlupd_ack %0b, model %0b", ctrlupd_ack, model.ack));
    if (switch_abort !== model.abort)
      fail($sformatf("o_switch_abort %0b, model %0b", switch_abort, model.abort));
    if (live_fsp !== fsp_t'(model.live_fsp)) fail("o_live_fsp");
    if (fsp_valid !== '0) fail("o_fsp_valid");
    if (upd_busy !== model.upd_busy())
      fail($sformatf("o_upd_busy %0b, model %0b", upd_busy, model.upd_busy()));
    if (cfg_error !== model.cfg_error)
      fail($sformatf("o_cfg_error %0b, model %0b", cfg_error, model.cfg_error));
    if (fsp_untrained !== model.untrained) fail("o_fsp_untrained");
    if (remeasure_req !== model.remeasure)
      fail($sformatf("o_remeasure_req %0b, model %0b", remeasure_req, model.remeasure));
    if (retrain_req !== model.retrain)
      fail($sformatf("o_retrain_req %0b, model %0b", retrain_req, model.retrain));

    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int lane = p / PINS_PER_LANE;
        int source = PER_BIT_DESKEW ? p : lane * PINS_PER_LANE;
        int want_rd = ovr_hits(
            ovr, r, TGT_RD, lane
        ) ? int'(ovr.code[source]) : model.live_code(
            r, KIND_RD, p
        );
        int want_wr = ovr_hits(
            ovr, r, TGT_WR, lane
        ) ? int'(ovr.code[source]) : model.live_code(
            r, KIND_WR, p
        );
        if (int'(rd_code[r][p]) != want_rd)
          fail($sformatf("o_rd_code[%0d][%0d] %0d, model %0d", r, p, rd_code[r][p], want_rd));
        if (int'(wr_code[r][p]) != want_wr)
          fail($sformatf("o_wr_code[%0d][%0d] %0d, model %0d", r, p, wr_code[r][p], want_wr));
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        int first = l * PINS_PER_LANE;
        int want_vref = ovr_hits(ovr, r, TGT_RD, l) ? int'(ovr.vref[l]) : model.rd_vref[r][l];
        int want_gate = ovr_hits(ovr, r, TGT_GATE, l) ? int'(ovr.code[first]) : model.gate[r][l];
        int want_lat = ovr_hits(ovr, r, TGT_LAT, l) ? int'(ovr.code[first]) % 64 : model.lat[r][l];
        int want_wck = ovr_hits(ovr, r, TGT_WCK, l) ? int'(ovr.code[first]) : model.wck[r][l];
        if (int'(rd_vref[r][l]) != want_vref)
          fail($sformatf("o_rd_vref[%0d][%0d] %0d, model %0d", r, l, rd_vref[r][l], want_vref));
        if (int'(gate_code[r][l]) != want_gate) fail($sformatf("o_gate_code[%0d][%0d]", r, l));
        if (int'(rd_lat[r][l]) != want_lat) fail($sformatf("o_rd_lat[%0d][%0d]", r, l));
        if (int'(wck_code[r][l]) != want_wck) fail($sformatf("o_wck_code[%0d][%0d]", r, l));
        if (int'(wr_vref[r][l]) != model.wr_vref[r][l])
          fail($sformatf("o_wr_vref[%0d][%0d]", r, l));
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        int want_ca = ovr_hits(
            ovr, r, TGT_CA, 2 * c
        ) ? int'(ovr.code[c*2*PINS_PER_LANE]) : model.ca[r][c];
        if (int'(ca_code[r][c]) != want_ca) fail($sformatf("o_ca_code[%0d][%0d]", r, c));
      end
    end

    if (res_queue.size() >= RES_DELAY) begin
      res_t want = res_queue.pop_front();
      if (res !== want) fail($sformatf("o_res %h, model %h", res, want));
    end
  endtask

  // AGENTS
  task automatic drive_phy_ack();
    case (phy_state)
      0:
      if (phyupd_req && !phyupd_ack && phy_ack_auto) begin
        phy_count = $urandom_range(0, phy_ack_delay_max);
        phy_state = 1;
      end
      1: begin
        // A DFI controller does not acknowledge while its own update request is up
        if (!ctrlupd_req) begin
          if (phy_count == 0) begin
            phyupd_ack = 1'b1;
            phy_state  = 2;
          end else begin
            phy_count--;
          end
        end
      end
      2:
      if (!phyupd_req) begin
        phy_count = $urandom_range(0, 2);
        phy_state = 3;
      end
      default: begin
        if (phy_count == 0) begin
          phyupd_ack = 1'b0;
          phy_state  = 0;
        end else begin
          phy_count--;
        end
      end
    endcase
  endtask

  task automatic drive_ctrl();
    case (ctrl_state)
      0: begin
        bit start = ctrl_kick || (int'($urandom_range(0, 999)) < ctrl_rate);
        if (start && !lp_active && (ctrl_in_window || !phyupd_ack)) begin
          ctrlupd_req = 1'b1;
          if (ctrl_kick) ctrlupd_fsp = fsp_t'(ctrl_kick_fsp);
          else if (int'($urandom_range(0, 999)) < ctrl_switch_rate)
            ctrlupd_fsp = fsp_t'($urandom());
          else ctrlupd_fsp = live_fsp;
          ctrl_kick  = 1'b0;
          ctrl_state = 1;
        end
      end
      1: if (ctrlupd_ack) ctrl_state = 2;
      2:
      if (!ctrlupd_ack) begin
        ctrl_count = $urandom_range(0, 3);
        ctrl_state = 3;
      end
      default: begin
        if (ctrl_count == 0) begin
          ctrlupd_req = 1'b0;
          ctrl_state  = 0;
        end else begin
          ctrl_count--;
        end
      end
    endcase
  endtask

  // Training: busy, then the bus, commits and trial overrides, then release
  task automatic drive_training();
    commit = 1'b0;
    case (train_state)
      0:
      if (int'($urandom_range(0, 999)) < train_rate && !lp_active) begin
        seq_busy = 1'b1;
        train_count = $urandom_range(1, 3);
        train_state = 1;
      end
      1: begin
        if (train_count == 0) begin
          bus_held = 1'b1;
          train_count = $urandom_range(5, 60);
          train_state = 2;
        end else begin
          train_count--;
        end
      end
      2: begin
        if ($urandom_range(0, 3) == 0) override = random_override();
        if (commit_queue.size() != 0) begin
          commit = 1'b1;
          commit_data = commit_queue.pop_front();
        end else if (train_random_commits && $urandom_range(0, 7) == 0) begin
          commit = 1'b1;
          commit_data = random_commit($urandom_range(0, 1), $urandom_range(0, 5),
                                      $urandom_range(0, 1023), 127);
        end
        if (switch_abort && train_count > 3) train_count = $urandom_range(0, 3);
        if (train_count == 0 && commit_queue.size() == 0) begin
          override.en = 1'b0;
          train_count = $urandom_range(0, 3);
          train_state = 3;
        end else if (train_count != 0) begin
          train_count--;
        end
      end
      3: begin
        if (train_count == 0) begin
          bus_held = 1'b0;
          train_count = $urandom_range(0, 2);
          train_state = 4;
        end else begin
          train_count--;
        end
      end
      default: begin
        if (train_count == 0) begin
          seq_busy = 1'b0;
          train_state = 0;
        end else begin
          train_count--;
        end
      end
    endcase
  endtask

  task automatic drive_lp();
    if (lp_active) begin
      if (lp_count == 0) lp_active = 1'b0;
      else lp_count--;
    end else if (int'($urandom_range(0, 999)) < lp_rate && ctrl_state == 0) begin
      lp_active = 1'b1;
      lp_count  = $urandom_range(1, 40);
    end
  endtask

  task automatic drive_tracking();
    trk_valid = 1'b0;
    trk_up    = '0;
    trk_down  = '0;
    if (trk_queue.size() != 0) begin
      trk_req_t next = trk_queue.pop_front();
      last_trk_cycle = cycle_count;
      trk_valid = 1'b1;
      trk_rank  = rank_t'(next.rank);
      trk_wr    = 1'(next.wr);
      trk_up    = next.up;
      trk_down  = next.down;
    end else if (int'($urandom_range(0, 999)) < trk_rate) begin
      trk_valid = 1'b1;
      trk_rank  = rank_t'($urandom_range(0, NUM_RANKS - 1));
      trk_wr    = 1'($urandom_range(0, 1));
      trk_up    = sparse_mask($urandom_range(0, 6));
      trk_down  = sparse_mask($urandom_range(0, 6));
    end
  endtask

  function automatic cycle_in_t sample_inputs();
    cycle_in_t in;
    in.commit      = commit;
    in.commit_data = commit_data;
    in.bus_held    = bus_held;
    in.seq_busy    = seq_busy;
    in.lp_active   = lp_active;
    in.trk_valid   = trk_valid;
    in.trk_rank    = int'(trk_rank);
    in.trk_wr      = int'(trk_wr);
    in.trk_up      = trk_up;
    in.trk_down    = trk_down;
    in.phyupd_ack  = phyupd_ack;
    in.ctrlupd_req = ctrlupd_req;
    in.ctrlupd_fsp = int'(ctrlupd_fsp);
    in.guard       = int'(cfg.guard);
    in.upd_age     = int'(cfg.upd_age);
    for (int t = 0; t < 4; t++) in.upd_bound[t] = int'(cfg.upd_bound[t]);
    in.upd_type = int'(cfg.upd_type);
    return in;
  endfunction

  // One cycle: check the outputs, drive the inputs, advance the model
  always @(negedge clk) begin
    if (running) begin
      check_ports();
      if (phyupd_req && !phyupd_req_seen) phyupd_raised++;
      phyupd_req_seen = phyupd_req;

      drive_phy_ack();
      drive_ctrl();
      drive_training();
      drive_lp();
      drive_tracking();
      if (res_random != 0) begin
        res_sel.rank = rank_t'($urandom_range(0, 1));
        res_sel.pin  = pin_t'($urandom_range(0, 79));
      end

      if (phyupd_req && phyupd_ack && model.phy_requested) phyupd_granted++;
      if (ctrlupd_ack && model.ack_granted) ctrlupd_acked++;
      if (ctrlupd_ack && model.ack_granted && model.switching) switches++;
      if (switch_abort) aborts_seen++;
      if (cfg_error) cfg_errors++;
      if (remeasure_req) remeasures++;
      if (retrain_req) retrains++;
      if (commit && bus_held) commits_done++;
      if (ovr_hist[OVR_DELAY-1].en && bus_held) overrides_seen++;

      res_queue.push_back(model.result(res_sel));
      for (int i = OVR_DELAY - 1; i > 0; i--) ovr_hist[i] = ovr_hist[i-1];
      ovr_hist[0] = override;
      model.cycle(sample_inputs());
      if (model.last_window && model.steps_applied != 0) windows_with_steps++;
      cycle_count++;
    end
  end

  // SEQUENCES
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_idle();
    int limit = 2000;
    while ((upd_busy || ctrlupd_req || phyupd_ack || seq_busy || lp_active || model.batch
            || trk_queue.size() != 0 || commit_queue.size() != 0) && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail("block did not go idle");
  endtask

  task automatic quiet();
    trk_rate = 0;
    ctrl_rate = 0;
    train_rate = 0;
    lp_rate = 0;
  endtask

  // Runs one training sequence that commits the given records
  task automatic train_commits(commit_t records[$]);
    foreach (records[i]) commit_queue.push_back(records[i]);
    train_random_commits = 1'b0;
    train_rate = 1000;
    while (train_state == 0) @(negedge clk);
    train_rate = 0;
    wait_idle();
    train_random_commits = 1'b1;
  endtask

  task automatic apply_reset();
    running = 1'b0;
    rst_n = 1'b0;
    commit = 1'b0;
    commit_data = '0;
    bus_held = 1'b0;
    seq_busy = 1'b0;
    lp_active = 1'b0;
    trk_valid = 1'b0;
    trk_rank = '0;
    trk_wr = 1'b0;
    trk_up = '0;
    trk_down = '0;
    phyupd_ack = 1'b0;
    ctrlupd_req = 1'b0;
    ctrlupd_fsp = '0;
    override = '0;
    res_sel = '0;
    phy_state = 0;
    ctrl_state = 0;
    train_state = 0;
    trk_queue.delete();
    commit_queue.delete();
    res_queue.delete();
    repeat (RES_DELAY) res_queue.push_back('0);
    for (int i = 0; i < OVR_DELAY; i++) ovr_hist[i] = '0;
    model.reset();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
  endtask

  // DIRECTED CASES
  task automatic case_override();
    int count_before = overrides_seen;
    $display("case: override latency and selection");
    train_rate = 1000;
    wait_cycles(400);
    train_rate = 0;
    wait_idle();
    if (overrides_seen - count_before < 50) fail("too few override cycles");
  endtask

  task automatic case_batching();
    int raised = phyupd_raised;
    int first_step;
    $display("case: batching by age");
    quiet();
    cfg.upd_age = 16'd300;
    wait_idle();
    for (int i = 0; i < 25; i++) begin
      trk_queue.push_back('{rank: i % NUM_RANKS, wr: i % 2, up: step_mask(2), down: '0});
      if (i == 0) begin
        wait_cycles(2);
        first_step = last_trk_cycle;
      end
      wait_cycles(10);
    end
    while (!phyupd_req && cycle_count - first_step < 1000) @(negedge clk);
    // age counts from the cycle after the first step, the request register adds one
    if (cycle_count - first_step != 300 + 2)
      fail($sformatf("request raised %0d cycles after the first step", cycle_count - first_step));
    wait_idle();
    if (phyupd_raised - raised != 1)
      fail($sformatf("%0d requests for one batch", phyupd_raised - raised));
    cfg.upd_age = 16'd20;
  endtask

  task automatic case_cfg_error();
    int errors_before = cfg_errors;
    int raised = phyupd_raised;
    $display("case: configuration error for a short bound");
    quiet();
    wait_idle();
    cfg.upd_type = 2'd2;
    cfg.upd_bound[2] = 8'd3;
    trk_queue.push_back('{rank: 0, wr: 0, up: step_mask(3), down: '0});
    wait_cycles(200);
    if (cfg_errors - errors_before != 1) fail("expected one configuration error");
    if (phyupd_raised != raised) fail("request raised with a short bound");
    cfg.upd_bound[2] = 8'd2;
    wait_cycles(50);
    if (cfg_errors - errors_before != 2) fail("expected a second error after a bound change");
    cfg.upd_bound[2] = 8'd4;
    wait_cycles(50);
    wait_idle();
    if (phyupd_raised - raised != 1) fail("expected a request once the bound is legal");
    if (phyupd_type != 2'd2 && phyupd_raised == raised) fail("wrong type");
    cfg.upd_type = 2'd1;
  endtask

  task automatic case_ctrl_vs_phy();
    int acked = ctrlupd_acked;
    int granted = phyupd_granted;
    $display("case: controller update against a raised PHY-update request");
    quiet();
    wait_idle();
    // request raised first, then the controller update
    phy_ack_auto = 1'b0;
    trk_queue.push_back('{rank: 0, wr: 0, up: step_mask(4), down: step_mask(4)});
    while (!phyupd_req) @(negedge clk);
    wait_cycles(3);
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = int'(live_fsp);
    while (ctrl_state != 0 || ctrl_kick) @(negedge clk);
    if (ctrlupd_acked - acked != 1)
      fail("controller update not acknowledged under a raised request");
    if (!phyupd_req) fail("PHY-update request dropped without its acknowledge");
    phy_ack_auto = 1'b1;
    wait_idle();
    if (phyupd_granted - granted != 1) fail("PHY update not granted after the controller update");

    // controller update first, steps arriving during it
    acked = ctrlupd_acked;
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = int'(live_fsp);
    wait_cycles(1);
    trk_queue.push_back('{rank: 1 % NUM_RANKS, wr: 1, up: step_mask(4), down: '0});
    wait_idle();
    if (ctrlupd_acked - acked != 1) fail("controller update not acknowledged");
  endtask

  task automatic case_ctrl_in_window();
    int acked = ctrlupd_acked;
    $display("case: controller update during an open PHY-update window");
    quiet();
    wait_idle();
    ctrl_in_window = 1'b1;
    phy_ack_delay_max = 0;
    trk_queue.push_back('{rank: 0, wr: 1, up: step_mask(2), down: '0});
    while (!phyupd_ack) @(negedge clk);
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = int'(live_fsp);
    @(negedge clk);
    while (ctrlupd_req && !ctrlupd_ack) begin
      if (phyupd_ack && ctrlupd_ack) fail("controller update acknowledged in an open window");
      @(negedge clk);
    end
    wait_idle();
    if (ctrlupd_acked - acked != 1) fail("controller update not acknowledged after the window");
    ctrl_in_window = 1'b0;
    phy_ack_delay_max = 6;
  endtask

  task automatic case_switch_during_training();
    int aborts = aborts_seen;
    int sw = switches;
    $display("case: set-point switch during training");
    quiet();
    wait_idle();
    train_rate = 1000;
    while (!bus_held) @(negedge clk);
    train_rate = 0;
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = (int'(live_fsp) + 1) % NUM_FSP;
    while (ctrl_state != 2) begin
      if (ctrlupd_ack && (seq_busy || bus_held)) fail("switch acknowledged during training");
      @(negedge clk);
    end
    wait_idle();
    if (aborts_seen == aborts) fail("no o_switch_abort during training");
    if (switches - sw != 1) fail("switch not acknowledged");
  endtask

  task automatic case_same_code_twice();
    commit_t records[$];
    int rank = NUM_RANKS - 1;
    int pin = PER_BIT_DESKEW ? 13 : 9;  // lane mode steps on the lane's first pin
    int lane = pin / PINS_PER_LANE;
    int count_before;
    $display("case: two steps for one code before a window");
    quiet();
    wait_idle();
    cfg.guard = 6'd2;
    records.push_back(random_commit(rank, TGT_RD, 500, 127));
    records[0].lane_mask = 8'hFF;
    for (int p = lane * PINS_PER_LANE; p < (lane + 1) * PINS_PER_LANE; p++) begin
      records[0].code[p] = 10'd500;
      records[0].win_left[p] = 7'd20;
      records[0].win_right[p] = 7'd20;
    end
    train_commits(records);
    count_before = model.live_code(rank, KIND_RD, pin);
    trk_queue.push_back('{rank: rank, wr: 0, up: pin_mask_t'(1) << pin, down: '0});
    trk_queue.push_back('{rank: rank, wr: 0, up: '0, down: pin_mask_t'(1) << pin});
    wait_cycles(5);
    wait_idle();
    if (model.live_code(rank, KIND_RD, pin) != count_before - 1)
      fail("second step did not replace the first");
    if (int'(rd_code[rank][pin]) != count_before - 1) fail("port code after the replaced step");
  endtask

  task automatic case_saturation_and_guard();
    commit_t records[$];
    commit_t record;
    int re = remeasures;
    int rt = retrains;
    $display("case: saturation at 0 and 1023, guard band");
    quiet();
    wait_idle();
    cfg.guard = 6'd3;

    // read codes at 0 with a wide window, write codes at 1023
    record = random_commit(0, TGT_RD, 0, 0);
    record.lane_mask = 8'hFF;
    for (int p = 0; p < NUM_PINS; p++) begin
      record.code[p] = '0;
      record.win_left[p] = 7'd100;
      record.win_right[p] = 7'd100;
    end
    records.push_back(record);
    record = random_commit(0, TGT_WR, 0, 0);
    record.lane_mask = 8'hFF;
    for (int p = 0; p < NUM_PINS; p++) begin
      record.code[p] = 10'd1023;
      record.win_left[p] = 7'd100;
      record.win_right[p] = 7'd100;
    end
    records.push_back(record);
    train_commits(records);
    trk_queue.push_back('{rank: 0, wr: 0, up: '0, down: '1});
    trk_queue.push_back('{rank: 0, wr: 1, up: '1, down: '0});
    wait_cycles(5);
    wait_idle();
    if (remeasures == re) fail("a read step below 0 was not dropped");
    if (retrains == rt) fail("a write step above 1023 was not dropped");
    for (int p = 0; p < NUM_PINS; p++) begin
      if (rd_code[0][p] != '0 || wr_code[0][p] != 10'd1023) fail("saturated code moved");
    end

    // guard band: window 500 - 5 .. 500 + 4, guard 3, so two steps down and one up fit
    records.delete();
    record = random_commit(0, TGT_RD, 0, 0);
    record.lane_mask = 8'hFF;
    for (int p = 0; p < NUM_PINS; p++) begin
      record.code[p] = 10'd500;
      record.win_left[p] = 7'd5;
      record.win_right[p] = 7'd4;
    end
    records.push_back(record);
    train_commits(records);
    re = remeasures;
    for (int i = 0; i < 3; i++) begin
      trk_queue.push_back('{rank: 0, wr: 0, up: '0, down: '1});
      wait_cycles(2);
      wait_idle();
    end
    if (model.live_code(0, KIND_RD, 0) != 498) fail("guard band: expected code 498");
    if (remeasures - re != 1) fail("guard band: expected one dropped step");
    for (int i = 0; i < 4; i++) begin
      trk_queue.push_back('{rank: 0, wr: 0, up: '1, down: '0});
      wait_cycles(2);
      wait_idle();
    end
    if (model.live_code(0, KIND_RD, 0) != 501) fail("guard band: expected code 501");
  endtask

  task automatic case_write_commit();
    commit_t records[$];
    int count_before = retrains;
    $display("case: write windows and DRAM write Vref from a write commit");
    quiet();
    wait_idle();
    cfg.guard = 6'd1;
    records.push_back(random_commit(NUM_RANKS - 1, TGT_WR, 300, 3));
    train_commits(records);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (records[0].lane_mask[l] && wr_vref[NUM_RANKS-1][l] != records[0].vref[l])
        fail("DRAM write Vref not committed");
    end
    // small windows: many write steps drop and raise the retrain request
    for (int i = 0; i < 6; i++) begin
      trk_queue.push_back('{rank: NUM_RANKS - 1, wr: 1, up: '1, down: '0});
      wait_cycles(2);
      wait_idle();
    end
    if (retrains == count_before) fail("no retrain request from a write step outside its window");
    res_random = 0;
    for (int p = 0; p < NUM_PINS; p += 7) begin
      res_sel.rank = rank_t'(NUM_RANKS - 1);
      res_sel.pin  = pin_t'(p);
      wait_cycles(4);
    end
    res_random = 1;
  endtask

  // Every code of both kinds at one value with a wide window, on every rank
  task automatic train_wide(int value);
    commit_t records[$];
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int k = 0; k < 2; k++) begin
        commit_t record = random_commit(r, k == KIND_WR ? TGT_WR : TGT_RD, 0, 0);
        record.lane_mask = 8'hFF;
        for (int p = 0; p < NUM_PINS; p++) begin
          record.code[p] = code_t'(value);
          record.win_left[p] = 7'd100;
          record.win_right[p] = 7'd100;
        end
        records.push_back(record);
      end
    end
    train_commits(records);
  endtask

  task automatic case_ctrl_during_bus_request();
    int acked = ctrlupd_acked;
    int raised = phyupd_raised;
    int code_before;
    bit acked_waiting = 1'b0;
    $display("case: controller update while the bus request waits for its grant");
    quiet();
    wait_idle();
    cfg.guard = 6'd2;
    train_wide(400);
    code_before = model.live_code(0, KIND_RD, 0);

    // busy, bus not granted, a step pending well past its age
    seq_busy = 1'b1;
    trk_queue.push_back('{rank: 0, wr: 0, up: pin_mask_t'(1), down: '0});
    wait_cycles(int'(cfg.upd_age) + 10);
    if (phyupd_raised != raised) fail("PHY update requested during training");
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = int'(live_fsp);
    for (int i = 0; i < 40 && (ctrl_state != 0 || ctrl_kick); i++) begin
      @(posedge clk);
      if (ctrlupd_ack && seq_busy && !bus_held) acked_waiting = 1'b1;
    end
    if (!acked_waiting) fail("controller update not acknowledged while the bus request waits");
    if (ctrlupd_acked - acked != 1) fail("expected one controller update");
    if (int'(rd_code[0][0]) != code_before + 1)
      fail("pending step not applied by the controller update");
    @(negedge clk);
    seq_busy = 1'b0;
    wait_idle();
  endtask

  task automatic case_switch_before_grant();
    int sw = switches;
    int old_fsp = int'(live_fsp);
    bit acked_waiting = 1'b0;
    bit acked = 1'b0;
    $display("case: set-point switch while the bus request waits for its grant");
    quiet();
    wait_idle();
    seq_busy = 1'b1;
    wait_cycles(3);
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = (old_fsp + 1) % NUM_FSP;
    for (int i = 0; i < 40 && (ctrl_state != 0 || ctrl_kick); i++) begin
      @(posedge clk);
      if (ctrlupd_ack) begin
        acked = 1'b1;
        if (seq_busy && !bus_held) acked_waiting = 1'b1;
      end
      if (acked && !switch_abort) fail("o_switch_abort low after the switch, sequence still busy");
    end
    if (!acked_waiting) fail("switch not acknowledged at once while the bus request waits");
    if (switches - sw != 1) fail("expected one switch");
    if (int'(live_fsp) == old_fsp) fail("live FSP did not change");

    // the abort stays up until the sequencer has gone idle
    for (int i = 0; i < 12; i++) begin
      @(posedge clk);
      if (!switch_abort) fail("o_switch_abort dropped while the sequence is still busy");
    end
    @(negedge clk);
    seq_busy = 1'b0;
    wait_cycles(2);
    if (switch_abort) fail("o_switch_abort still high after the sequence ended");
    wait_idle();
  endtask

  task automatic case_switch_held_until_idle();
    int sw = switches;
    $display("case: switch on a held bus waits for the sequence end");
    quiet();
    wait_idle();
    seq_busy = 1'b1;
    wait_cycles(2);
    bus_held = 1'b1;
    wait_cycles(2);
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = (int'(live_fsp) + 1) % NUM_FSP;
    for (int i = 0; i < 30; i++) begin
      @(posedge clk);
      if (ctrlupd_ack) fail("switch acknowledged before the sequence ended");
      if (i > 2 && !switch_abort) fail("o_switch_abort low while the switch waits");
      // the bus is released first, the sequence stays busy
      @(negedge clk);
      if (i == 10) bus_held = 1'b0;
    end
    seq_busy = 1'b0;
    for (int i = 0; i < 10 && switches == sw; i++) @(negedge clk);
    if (switches - sw != 1) fail("switch not acknowledged after the sequence ended");
    wait_idle();
  endtask

  // The new codes show while the request (or acknowledge) is still high. The
  // loops sample on the rising edge, where inputs and outputs of one cycle are stable.
  task automatic case_codes_in_window();
    code_t [NUM_RANKS-1:0][NUM_PINS-1:0] rd_prev;
    int grant_at;
    int drop_at;
    int shown;
    int ack_cycles;
    $display("case: new codes show inside the window");
    quiet();
    wait_idle();
    cfg.guard = 6'd2;
    train_wide(600);

    // PHY update
    trk_queue.push_back('{rank: 0, wr: 0, up: '0, down: pin_mask_t'(1)});
    grant_at = -1;
    drop_at = -1;
    shown = 0;
    rd_prev = rd_code;
    for (int i = 0; i < 200 && drop_at < 0; i++) begin
      @(posedge clk);
      if (grant_at < 0 && phyupd_req && phyupd_ack) grant_at = i;
      if (grant_at >= 0 && !phyupd_req) drop_at = i;
      if (rd_code != rd_prev) begin
        shown++;
        if (!(phyupd_req && phyupd_ack)) fail("new codes showed after o_phyupd_req dropped");
      end
      rd_prev = rd_code;
    end
    if (shown != 1) fail($sformatf("codes changed in %0d cycles of one window", shown));
    if (drop_at - grant_at != 2)
      fail($sformatf("o_phyupd_req dropped %0d cycles after the grant", drop_at - grant_at));
    wait_idle();

    // Controller update under a waiting PHY-update request
    phy_ack_auto = 1'b0;
    trk_queue.push_back('{rank: 0, wr: 0, up: '0, down: pin_mask_t'(1)});
    while (!phyupd_req) @(negedge clk);
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = int'(live_fsp);
    shown = 0;
    ack_cycles = 0;
    rd_prev = rd_code;
    for (int i = 0; i < 40 && (ctrl_state != 0 || ctrl_kick); i++) begin
      @(posedge clk);
      if (ctrlupd_ack) ack_cycles++;
      if (rd_code != rd_prev) begin
        shown++;
        if (!ctrlupd_ack) fail("new codes showed after o_ctrlupd_ack dropped");
      end
      rd_prev = rd_code;
    end
    if (shown != 1) fail($sformatf("codes changed in %0d cycles of one acknowledge", shown));
    if (ack_cycles != 2) fail($sformatf("o_ctrlupd_ack high for %0d cycles", ack_cycles));
    phy_ack_auto = 1'b1;
    wait_idle();
  endtask

  task automatic case_random(int cycles);
    $display("case: random traffic, %0d cycles", cycles);
    cfg.guard = 6'($urandom_range(0, 6));
    trk_rate = 60;
    ctrl_rate = 4;
    ctrl_switch_rate = 200;
    train_rate = 3;
    lp_rate = 3;
    ctrl_in_window = 1'b1;
    wait_cycles(cycles);
    quiet();
    wait_idle();
    ctrl_in_window = 1'b0;
  endtask

  // MAIN
  initial begin
    cfg = '0;
    cfg.guard = 6'd2;
    cfg.upd_age = 16'd20;
    cfg.upd_type = 2'd1;
    cfg.upd_bound = {8'd8, 8'd16, 8'd4, 8'd200};
    rst_n = 1'b0;
    apply_reset();
    wait_cycles(10);

    case_override();
    case_batching();
    case_cfg_error();
    case_ctrl_vs_phy();
    case_ctrl_in_window();
    case_switch_during_training();
    case_ctrl_during_bus_request();
    case_switch_before_grant();
    case_switch_held_until_idle();
    case_codes_in_window();
    case_same_code_twice();
    case_saturation_and_guard();
    case_write_commit();
    case_random(20000);

    // reset in mid-traffic, then more traffic
    trk_rate   = 60;
    ctrl_rate  = 4;
    train_rate = 3;
    wait_cycles(137);
    apply_reset();
    case_random(10000);

    $display(
        "cycles %0d, checks %0d, PHY updates %0d granted %0d, controller updates %0d, switches %0d",
        cycle_count, checks, phyupd_raised, phyupd_granted, ctrlupd_acked, switches);
    $display("windows with steps %0d, re-measures %0d, retrains %0d, cfg errors %0d, commits %0d",
             windows_with_steps, remeasures, retrains, cfg_errors, commits_done);
    if (phyupd_granted < 20 || ctrlupd_acked < 10 || switches < 3 || windows_with_steps < 20
        || commits_done < 20)
      fail("random traffic did not reach every handshake often enough");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #400000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
