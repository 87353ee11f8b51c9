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

  logic                                           rst_n;
  logic                                           live_rst_n;
  cfg_t                                           cfg;
  override_t                                      override;
  logic                                           commit;
  commit_t                                        commit_data;
  logic                                           bus_held;
  logic                                           bus_held_prev;
  logic                                           bus_owned;
  logic                                           seq_busy;
  logic                                           lp_active;
  logic                                           trk_valid;
  rank_t                                          trk_rank;
  logic                                           trk_wr;
  pin_mask_t                                      trk_up;
  pin_mask_t                                      trk_down;
  logic                                           remeasure_req;
  logic                                           retrain_req;
  logic                                           phyupd_req;
  logic         [          1:0]                   phyupd_type;
  logic                                           phyupd_ack;
  logic                                           ctrlupd_req;
  fsp_t                                           ctrlupd_fsp;
  logic                                           ctrlupd_ack;
  logic                                           switch_abort;
  logic                                           upd_busy;
  logic                                           hold;
  trk_applied_t                                   trk_applied;
  code_t        [NUM_RANKS-1:0][    NUM_PINS-1:0] live_rd_code;
  span_t        [NUM_RANKS-1:0][    NUM_PINS-1:0] live_rd_left;
  span_t        [NUM_RANKS-1:0][    NUM_PINS-1:0] live_rd_right;
  vref_t        [NUM_RANKS-1:0][   NUM_LANES-1:0] live_rd_vref;
  logic         [NUM_RANKS-1:0][    NUM_PINS-1:0] live_rd_pend_up;
  logic         [NUM_RANKS-1:0][    NUM_PINS-1:0] live_rd_pend_down;
  fsp_t                                           live_fsp;
  logic         [  NUM_FSP-1:0]                   fsp_valid;
  logic                                           swap_req;
  fsp_t                                           swap_fsp;
  logic                                           swap_done;
  row_sel_t                                       row_sel;
  lane_state_t                                    row;
  logic                                           row_load;
  row_sel_t                                       row_load_sel;
  lane_state_t                                    row_load_data;
  code_t        [NUM_RANKS-1:0][    NUM_PINS-1:0] rd_code;
  code_t        [NUM_RANKS-1:0][    NUM_PINS-1:0] wr_code;
  vref_t        [NUM_RANKS-1:0][   NUM_LANES-1:0] rd_vref;
  code_t        [NUM_RANKS-1:0][   NUM_LANES-1:0] gate_code;
  rdlat_t       [NUM_RANKS-1:0][   NUM_LANES-1:0] rd_lat;
  code_t        [NUM_RANKS-1:0][   NUM_LANES-1:0] wck_code;
  code_t        [NUM_RANKS-1:0][NUM_CHANNELS-1:0] ca_code;
  vref_t        [NUM_RANKS-1:0][   NUM_LANES-1:0] wr_vref;
  res_sel_t                                       res_sel;
  res_t                                           res;
  logic                                           cfg_error;

  thn_apply #(
      .NUM_RANKS     (NUM_RANKS),
      .PER_BIT_DESKEW(PER_BIT_DESKEW)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_live_rst_n   (live_rst_n),
      .i_cfg          (cfg),
      .i_override     (override),
      .i_commit       (commit && bus_owned),
      .i_commit_data  (commit_data),
      .i_bus_held     (bus_held),
      .i_seq_busy     (seq_busy),
      .i_lp_active    (lp_active),
      .i_hold         (hold),
      .i_trk_valid    (trk_valid),
      .i_trk_rank     (trk_rank),
      .i_trk_wr       (trk_wr),
      .i_trk_up       (trk_up),
      .i_trk_down     (trk_down),
      .o_remeasure_req(remeasure_req),
      .o_retrain_req  (retrain_req),
      .o_trk_applied  (trk_applied),
      .i_rd_held      ('0),
      .o_live_rd_code (live_rd_code),
      .o_live_rd_left (live_rd_left),
      .o_live_rd_right(live_rd_right),
      .o_live_rd_vref (live_rd_vref),
      .o_live_rd_pend_up  (live_rd_pend_up),
      .o_live_rd_pend_down(live_rd_pend_down),
      .o_phyupd_req   (phyupd_req),
      .o_phyupd_type  (phyupd_type),
      .i_phyupd_ack   (phyupd_ack),
      .i_ctrlupd_req  (ctrlupd_req),
      .i_ctrlupd_fsp  (ctrlupd_fsp),
      .o_ctrlupd_ack  (ctrlupd_ack),
      .o_switch_abort (switch_abort),
      .o_upd_busy     (upd_busy),
      .i_live_fsp     (live_fsp),
      .i_fsp_valid    (fsp_valid),
      .o_swap_req     (swap_req),
      .o_swap_fsp     (swap_fsp),
      .i_swap_done    (swap_done),
      .i_row_sel      (row_sel),
      .o_row          (row),
      .i_row_load     (row_load),
      .i_row_load_sel (row_load_sel),
      .i_row_load_data(row_load_data),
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
      .o_cfg_error    (cfg_error)
  );

  // The top level passes a commit only once the bus has been held for a cycle
  always_ff @(posedge clk) bus_held_prev <= bus_held;
  assign bus_owned = bus_held && bus_held_prev;

  // INPUTS OF ONE CYCLE
  typedef struct {
    logic        commit;
    commit_t     commit_data;
    logic        bus_held;
    logic        bus_owned;
    logic        seq_busy;
    logic        lp_active;
    logic        trk_valid;
    int          trk_rank;
    int          trk_wr;
    pin_mask_t   trk_up;
    pin_mask_t   trk_down;
    logic        phyupd_ack;
    logic        ctrlupd_req;
    int          ctrlupd_fsp;
    int          live_fsp;
    logic        hold;
    logic        swap_done;
    logic        row_load;
    row_sel_t    row_load_sel;
    lane_state_t row_load_data;
    int          guard;
    int          upd_age;
    int          upd_bound[4];
    int          upd_type;
  } cycle_in_t;

  // REFERENCE MODEL
  // Windows are kept as absolute edges here, independent of the margin form
  // used by the design.
  class apply_model;
    int code[MAX_RANKS][2][NUM_PINS];  // per pin, or per lane at the lane's index
    int left_edge[MAX_RANKS][2][NUM_PINS];
    int right_edge[MAX_RANKS][2][NUM_PINS];
    int written_code[MAX_RANKS][2][NUM_PINS];  // code when the pin's window was written
    bit two_region[MAX_RANKS][NUM_PINS];
    int rd_vref[MAX_RANKS][NUM_LANES];
    int wr_vref[MAX_RANKS][NUM_LANES];
    int gate[MAX_RANKS][NUM_LANES];
    int lat[MAX_RANKS][NUM_LANES];
    int wck[MAX_RANKS][NUM_LANES];
    int ca[MAX_RANKS][NUM_CHANNELS];
    int pending[MAX_RANKS][2][NUM_PINS];

    int pu;  // PHY update: 0 idle, 1 requested, 2 window, 3 showing, 4 closing
    int cu;  // controller update: 0 idle, 1 first acknowledge cycle, 2 swap, 3 showing, 4 closing
    bit req;
    int req_type;
    bit ack;
    bit switching;
    int target;
    bit swap_req;
    bit abort;
    bit switch_hold;  // a switch met a held bus and waits for the sequence end
    bit batch;
    int age;
    bit err_sent;
    int err_type;
    int err_bound;
    bit cfg_error;
    bit remeasure;
    bit retrain;
    trk_applied_t applied;

    // events of the last cycle, for the directed checks
    int steps_applied;
    int steps_dropped;
    bit last_window;
    bit last_discard;

    function void reset();
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int k = 0; k < 2; k++) begin
          for (int p = 0; p < NUM_PINS; p++) begin
            code[r][k][p] = 0;
            left_edge[r][k][p] = 0;
            right_edge[r][k][p] = 0;
            written_code[r][k][p] = 0;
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
      core_reset();
    endfunction

    // A core reset keeps the live codes, windows and lane fields and clears
    // every pending step and handshake
    function void core_reset();
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int k = 0; k < 2; k++) begin
          for (int p = 0; p < NUM_PINS; p++) pending[r][k][p] = STEP_NONE;
        end
      end
      pu = 0;
      cu = 0;
      req = 0;
      req_type = 0;
      ack = 0;
      switching = 0;
      target = 0;
      swap_req = 0;
      abort = 0;
      switch_hold = 0;
      batch = 0;
      age = 0;
      err_sent = 0;
      err_type = 0;
      err_bound = 0;
      cfg_error = 0;
      remeasure = 0;
      retrain = 0;
      applied = '0;
      steps_applied = 0;
      steps_dropped = 0;
      last_window = 0;
      last_discard = 0;
    endfunction

    function int code_index(int pin);
      return PER_BIT_DESKEW ? pin : pin / PINS_PER_LANE;
    endfunction

    function int live_code(int rank, int kind, int pin);
      return code[rank][kind][code_index(pin)];
    endfunction

    function int left_span(int rank, int kind, int pin);
      return live_code(rank, kind, pin) - left_edge[rank][kind][pin];
    endfunction

    function int right_span(int rank, int kind, int pin);
      return right_edge[rank][kind][pin] - live_code(rank, kind, pin);
    endfunction

    // Distances as written, which the re-measure scans around
    function int written_left(int rank, int pin);
      return written_code[rank][KIND_RD][pin] - left_edge[rank][KIND_RD][pin];
    endfunction

    function int written_right(int rank, int pin);
      return right_edge[rank][KIND_RD][pin] - written_code[rank][KIND_RD][pin];
    endfunction

    function bit upd_busy();
      return pu != 0 || cu != 0 || abort;
    endfunction

    function void cycle(cycle_in_t in);
      bit window = pu == 2 || (cu == 1 && !switching);
      bit discard = cu == 1 && switching;
      bit switch_req = cu == 0 && in.ctrlupd_req && in.ctrlupd_fsp != in.live_fsp;
      bit switch_ack = ack && switching;
      bit do_commit = in.commit && in.bus_owned;
      bit trk_step = 0;
      bit drop_rd = 0;
      bit drop_wr = 0;
      bit due;
      bit bound_ok;
      bit raise_ok;
      bit blocked;
      int num_codes = PER_BIT_DESKEW ? NUM_PINS : NUM_LANES;
      int pins_per_code = PER_BIT_DESKEW ? 1 : PINS_PER_LANE;
      int load_rank = int'(in.row_load_sel.rank);
      int load_lane = int'(in.row_load_sel.lane);

      steps_applied = 0;
      steps_dropped = 0;
      last_window   = window;
      last_discard  = discard;
      applied       = '0;
      applied.valid = window;

      // Codes, windows and pending steps
      for (int r = 0; r < NUM_RANKS; r++) begin
        for (int k = 0; k < 2; k++) begin
          for (int index = 0; index < num_codes; index++) begin
            int lane = PER_BIT_DESKEW ? index / PINS_PER_LANE : index;
            int slot = PER_BIT_DESKEW ? index % PINS_PER_LANE : 0;
            int first = PER_BIT_DESKEW ? index : index * PINS_PER_LANE;
            int wanted = k == KIND_WR ? TGT_WR : TGT_RD;
            bit load = in.row_load && load_rank == r && load_lane == lane;
            bit target_hit = do_commit && int'(in.commit_data.rank) == r
                && in.commit_data.lane_mask[lane] && int'(in.commit_data.target) == wanted;
            bit hit = target_hit && !in.commit_data.win_only;
            bit win_hit = target_hit && in.commit_data.win_only;
            bit trk_hit = in.trk_valid && in.trk_rank == r && in.trk_wr == k;
            bit up = in.trk_up[first];
            bit down = in.trk_down[first];
            if (load) begin
              int value = k == KIND_WR ? int'(in.row_load_data.code.wr_code[slot])
                  : int'(in.row_load_data.code.rd_code[slot]);
              code[r][k][index] = value;
              for (int p = first; p < first + pins_per_code; p++) begin
                int s = p % PINS_PER_LANE;
                int l = k == KIND_WR ? int'(in.row_load_data.win.wr_left[s])
                    : int'(in.row_load_data.win.rd_left[s]);
                int rr = k == KIND_WR ? int'(in.row_load_data.win.wr_right[s])
                    : int'(in.row_load_data.win.rd_right[s]);
                left_edge[r][k][p]  = value - l;
                right_edge[r][k][p] = value + rr;
                written_code[r][k][p] = value;
              end
            end else if (hit || win_hit) begin
              int value = hit ? int'(in.commit_data.code[first]) : code[r][k][index];
              code[r][k][index] = value;
              for (int p = first; p < first + pins_per_code; p++) begin
                left_edge[r][k][p]  = value - int'(in.commit_data.win_left[p]);
                right_edge[r][k][p] = value + int'(in.commit_data.win_right[p]);
                written_code[r][k][p] = value;
              end
            end else if (window && pending[r][k][index] != STEP_NONE) begin
              int next = code[r][k][index] + (pending[r][k][index] == STEP_UP ? 1 : -1);
              bit ok = next >= 0 && next <= 1023;
              for (int p = first; p < first + pins_per_code; p++) begin
                if (pending[r][k][index] == STEP_DOWN && next < left_edge[r][k][p] + in.guard) ok = 0;
                if (pending[r][k][index] == STEP_UP && next > right_edge[r][k][p] - in.guard) ok = 0;
              end
              if (ok) begin
                code[r][k][index] = next;
                steps_applied++;
                for (int p = first; p < first + pins_per_code; p++) begin
                  if (pending[r][k][index] == STEP_UP) applied.up[r][k][p] = 1'b1;
                  else applied.down[r][k][p] = 1'b1;
                end
              end else begin
                steps_dropped++;
                if (k == KIND_RD) drop_rd = 1;
                else drop_wr = 1;
              end
            end
            if (trk_hit && (up != down)) trk_step = 1;
            // A step against a pending one that this cycle's window does not
            // take cancels it
            if (load || hit || discard) pending[r][k][index] = STEP_NONE;
            else if (trk_hit && (up || down)) begin
              bit kept = !(window && !win_hit);
              if (up && down) pending[r][k][index] = STEP_NONE;
              else if (kept && pending[r][k][index] == (up ? STEP_DOWN : STEP_UP))
                pending[r][k][index] = STEP_NONE;
              else pending[r][k][index] = up ? STEP_UP : STEP_DOWN;
            end else if (window && !win_hit) pending[r][k][index] = STEP_NONE;
          end
        end

        // Lane and channel fields, a row load first
        for (int l = 0; l < NUM_LANES; l++) begin
          bit load = in.row_load && load_rank == r && load_lane == l;
          bit lane_commit = do_commit && int'(in.commit_data.rank) == r
              && in.commit_data.lane_mask[l];
          int t = int'(in.commit_data.target);
          if (load) begin
            rd_vref[r][l] = int'(in.row_load_data.code.rd_vref);
            wr_vref[r][l] = int'(in.row_load_data.code.wr_vref);
            gate[r][l] = int'(in.row_load_data.code.gate_code);
            lat[r][l] = int'(in.row_load_data.code.rd_lat);
            wck[r][l] = int'(in.row_load_data.code.wck_code);
            for (int s = 0; s < PINS_PER_LANE; s++)
            two_region[r][l*PINS_PER_LANE+s] = in.row_load_data.code.two_region[s];
          end else if (lane_commit) begin
            case (t)
              TGT_RD:
              if (!in.commit_data.win_only) begin
                rd_vref[r][l] = int'(in.commit_data.vref[l]);
                for (int s = 0; s < PINS_PER_LANE; s++)
                two_region[r][l*PINS_PER_LANE+s] = in.commit_data.two_region[l*PINS_PER_LANE+s];
              end
              TGT_WR:   if (!in.commit_data.win_only) wr_vref[r][l] = int'(in.commit_data.vref[l]);
              TGT_GATE: gate[r][l] = int'(in.commit_data.code[l*PINS_PER_LANE]);
              TGT_LAT:  lat[r][l] = int'(in.commit_data.code[l*PINS_PER_LANE]) % 64;
              TGT_WCK:  wck[r][l] = int'(in.commit_data.code[l*PINS_PER_LANE]);
              default:  ;
            endcase
          end
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (in.row_load && load_rank == r && load_lane == 2 * c)
            ca[r][c] = int'(in.row_load_data.code.ca_code);
          else if (do_commit && int'(in.commit_data.rank) == r
              && int'(in.commit_data.target) == TGT_CA
              && (in.commit_data.lane_mask[2*c] || in.commit_data.lane_mask[2*c+1]))
            ca[r][c] = int'(in.commit_data.code[c*2*PINS_PER_LANE]);
        end
      end
      remeasure = drop_rd;
      retrain = drop_wr;

      // Batch and configuration error
      due = batch && age >= in.upd_age;
      bound_ok = in.upd_bound[in.upd_type] >= 4;
      raise_ok = pu == 0 && due && !in.phyupd_ack && !in.lp_active && !in.seq_busy
          && !in.bus_held && cu == 0 && !in.ctrlupd_req && !in.hold;
      cfg_error = 0;
      if (window || discard || !batch) begin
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
      if (window || discard || !batch) begin
        batch = trk_step;
        age   = 0;
      end else if (age < 65535) begin
        age++;
      end

      // Controller update, decided before the PHY-update state moves
      // A waiting bus request (busy, bus not held) does not block it
      blocked = in.phyupd_ack || pu >= 2 || in.bus_held || in.lp_active || in.hold
          || (switch_hold && in.seq_busy);
      case (cu)
        0:
        if (in.ctrlupd_req && !blocked) begin
          cu = 1;
          ack = 1;
          switching = in.ctrlupd_fsp != in.live_fsp;
          target = in.ctrlupd_fsp;
          swap_req = switching;
        end
        1, 2: begin
          if (!switching || in.swap_done) begin
            cu = 3;
            swap_req = 0;
          end else begin
            cu = 2;
          end
        end
        3: begin
          cu  = 4;
          ack = 0;
        end
        default: if (!in.ctrlupd_req) cu = 0;
      endcase

      // PHY update, the grant registered before the window
      case (pu)
        0:
        if (raise_ok && bound_ok) begin
          pu = 1;
          req = 1;
          req_type = in.upd_type;
        end
        1: if (in.phyupd_ack) pu = 2;
        2: pu = 3;
        3: begin
          pu  = 4;
          req = 0;
        end
        default: if (!in.phyupd_ack) pu = 0;
      endcase

      // Switch abort, a level until the sequencer is idle. A sequence that
      // begins under the switch acknowledge is aborted too.
      abort = in.seq_busy && (abort || switch_req || switch_ack);
      switch_hold = in.seq_busy && (switch_hold || (switch_req && in.bus_held));
    endfunction

    function lane_state_t row(int rank, int lane);
      lane_state_t value = '0;
      if (rank >= NUM_RANKS) return value;
      for (int s = 0; s < PINS_PER_LANE; s++) begin
        int p = lane * PINS_PER_LANE + s;
        value.code.rd_code[s] = code_t'(live_code(rank, KIND_RD, p));
        value.code.wr_code[s] = code_t'(live_code(rank, KIND_WR, p));
        value.code.two_region[s] = two_region[rank][p];
        value.win.rd_left[s] = margin_t'(clamp(left_span(rank, KIND_RD, p)));
        value.win.rd_right[s] = margin_t'(clamp(right_span(rank, KIND_RD, p)));
        value.win.wr_left[s] = margin_t'(clamp(left_span(rank, KIND_WR, p)));
        value.win.wr_right[s] = margin_t'(clamp(right_span(rank, KIND_WR, p)));
      end
      value.code.rd_vref   = vref_t'(rd_vref[rank][lane]);
      value.code.wr_vref   = vref_t'(wr_vref[rank][lane]);
      value.code.gate_code = code_t'(gate[rank][lane]);
      value.code.rd_lat    = rdlat_t'(lat[rank][lane]);
      value.code.wck_code  = code_t'(wck[rank][lane]);
      value.code.ca_code   = code_t'(ca[rank][lane/2]);
      return value;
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
      value.rd_left    = margin_t'(clamp(left_span(r, KIND_RD, p)));
      value.rd_right   = margin_t'(clamp(right_span(r, KIND_RD, p)));
      value.wr_left    = margin_t'(clamp(left_span(r, KIND_WR, p)));
      value.wr_right   = margin_t'(clamp(right_span(r, KIND_WR, p)));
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

  // SET-POINT STORE
  // A small model of the store side: it owns the live FSP and the valid
  // bits, writes the live rows back to a trained old set point, loads a
  // trained new one row by row with random gaps, and answers a switch to an
  // untrained set point at once.
  lane_state_t stored[NUM_FSP][MAX_RANKS][NUM_LANES];
  int fsp_state = 0;  // 0 idle, 1 write back, 2 load, 3 restore
  int fsp_index = 0;
  int fsp_old = 0;
  int fsp_new = 0;
  bit row_expect_valid = 1'b0;
  lane_state_t row_expect;
  bit capture_valid = 1'b0;
  int capture_fsp = 0;
  int capture_rank = 0;
  int capture_lane = 0;
  bit reload_random = 1'b1;
  bit restore_kick = 1'b0;
  int rows_checked = 0;
  int rows_loaded = 0;
  int trained_swaps = 0;
  int untrained_swaps = 0;
  int swap_start = -1;
  int swap_longest = 0;

  function automatic lane_state_t random_row();
    lane_state_t value;
    for (int s = 0; s < PINS_PER_LANE; s++) begin
      value.code.rd_code[s] = code_t'($urandom_range(200, 800));
      value.code.wr_code[s] = code_t'($urandom_range(200, 800));
      value.win.rd_left[s]  = margin_t'($urandom_range(0, 127));
      value.win.rd_right[s] = margin_t'($urandom_range(0, 127));
      value.win.wr_left[s]  = margin_t'($urandom_range(0, 127));
      value.win.wr_right[s] = margin_t'($urandom_range(0, 127));
    end
    value.code.osc_valid  = 1'($urandom_range(0, 1));
    value.code.osc_base   = osc_t'($urandom());
    value.code.two_region = 9'($urandom());
    value.code.wr_vref    = vref_t'($urandom());
    value.code.ca_code    = code_t'($urandom());
    value.code.wck_code   = code_t'($urandom());
    value.code.rd_lat     = rdlat_t'($urandom());
    value.code.gate_code  = code_t'($urandom());
    value.code.rd_vref    = vref_t'($urandom());
    return value;
  endfunction

  function automatic void fsp_reset();
    for (int f = 0; f < NUM_FSP; f++) begin
      for (int r = 0; r < MAX_RANKS; r++) begin
        for (int l = 0; l < NUM_LANES; l++) stored[f][r][l] = random_row();
      end
    end
    fsp_valid = 4'b0110;
    live_fsp = '0;
    swap_done = 1'b0;
    row_sel = '0;
    row_load = 1'b0;
    row_load_sel = '0;
    row_load_data = '0;
    fsp_state = 0;
    row_expect_valid = 1'b0;
    capture_valid = 1'b0;
    restore_kick = 1'b0;
    swap_start = -1;
  endfunction

  function automatic row_sel_t row_of(int index);
    row_sel_t value;
    value.rank = rank_t'(index / NUM_LANES);
    value.lane = lane_t'(index % NUM_LANES);
    return value;
  endfunction

  // Reads a row. The model state now is the state the row register samples.
  function automatic void read_row(row_sel_t sel);
    row_sel = sel;
    row_expect = model.row(int'(sel.rank), int'(sel.lane));
    row_expect_valid = 1'b1;
  endfunction

  function automatic void load_row(int fsp, row_sel_t sel);
    row_load = 1'b1;
    row_load_sel = sel;
    row_load_data = stored[fsp][sel.rank][sel.lane];
    rows_loaded++;
  endfunction

  task automatic drive_fsp();
    int rows = NUM_RANKS * NUM_LANES;
    swap_done = 1'b0;
    row_load = 1'b0;
    row_load_data = '0;
    row_expect_valid = 1'b0;
    if (capture_valid) stored[capture_fsp][capture_rank][capture_lane] = row;
    capture_valid = 1'b0;

    // Switch time from the acknowledge to its drop
    if (ctrlupd_ack && swap_req && swap_start < 0) swap_start = cycle_count;
    if (!ctrlupd_ack && swap_start >= 0) begin
      if (cycle_count - swap_start > swap_longest) swap_longest = cycle_count - swap_start;
      if (cycle_count - swap_start > 200)
        fail($sformatf("switch acknowledge held %0d cycles", cycle_count - swap_start));
      swap_start = -1;
    end

    case (fsp_state)
      0: begin
        if (swap_req) begin
          fsp_old   = int'(live_fsp);
          fsp_new   = int'(swap_fsp);
          fsp_index = 0;
          if (!fsp_valid[fsp_new]) begin
            swap_done = 1'b1;
            live_fsp  = swap_fsp;
            untrained_swaps++;
          end else begin
            fsp_state = fsp_valid[fsp_old] ? 1 : 2;
            trained_swaps++;
          end
        end else if (restore_kick) begin
          restore_kick = 1'b0;
          fsp_index = 0;
          fsp_new = int'(live_fsp);
          fsp_state = 3;
        end else if (bus_held && reload_random && fsp_valid[live_fsp] && $urandom_range(
                0, 63
            ) == 0) begin
          // reload of one row while training holds the bus
          load_row(int'(live_fsp), row_of($urandom_range(0, rows - 1)));
        end else begin
          read_row(row_sel_t'($urandom()));
        end
      end
      1: begin
        if ($urandom_range(0, 7) != 0) begin
          read_row(row_of(fsp_index));
          capture_valid = 1'b1;
          capture_fsp   = fsp_old;
          capture_rank  = fsp_index / NUM_LANES;
          capture_lane  = fsp_index % NUM_LANES;
          fsp_index++;
          if (fsp_index == rows) begin
            fsp_index = 0;
            fsp_state = 2;
          end
        end
      end
      default: begin
        if ($urandom_range(0, 7) != 0) begin
          load_row(fsp_new, row_of(fsp_index));
          fsp_index++;
          if (fsp_index == rows) begin
            if (fsp_state == 2) begin
              swap_done = 1'b1;
              live_fsp  = fsp_t'(fsp_new);
            end
            fsp_state = 0;
          end
        end
      end
    endcase
  endtask

  // PORT CHECK
  function automatic bit ovr_hits(override_t ovr, int rank, int target, int lane);
    bit lane_hit = ovr.lane_mask[lane];
    if (target == TGT_CA) lane_hit = ovr.lane_mask[lane&~1] || ovr.lane_mask[lane|1];
    return ovr.en && int'(ovr.rank) == rank && int'(ovr.target) == target && lane_hit;
  endfunction

  // Live read state of the re-measure and the pending read steps
  task automatic check_live_read();
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        if (int'(live_rd_code[r][p]) != model.live_code(
                r, KIND_RD, p
            ) || int'(live_rd_left[r][p]) != model.written_left(
                r, p
            ) || int'(live_rd_right[r][p]) != model.written_right(
                r, p
            ))
          fail($sformatf("live read state of pin %0d rank %0d", p, r));
        if (live_rd_pend_up[r][p] !== (model.pending[r][KIND_RD][model.code_index(p)] == STEP_UP)
            || live_rd_pend_down[r][p]
            !== (model.pending[r][KIND_RD][model.code_index(p)] == STEP_DOWN))
          fail($sformatf("pending read step of pin %0d rank %0d", p, r));
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (int'(live_rd_vref[r][l]) != model.rd_vref[r][l]) fail("o_live_rd_vref");
      end
    end
  endtask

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
    if (swap_req !== model.swap_req)
      fail($sformatf("o_swap_req %0b, model %0b", swap_req, model.swap_req));
    if (model.swap_req && swap_fsp !== fsp_t'(model.target)) fail("o_swap_fsp");
    if (trk_applied !== model.applied) fail("o_trk_applied");
    if (upd_busy !== model.upd_busy())
      fail($sformatf("o_upd_busy %0b, model %0b", upd_busy, model.upd_busy()));
    if (cfg_error !== model.cfg_error)
      fail($sformatf("o_cfg_error %0b, model %0b", cfg_error, model.cfg_error));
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

    check_live_read();

    if (row_expect_valid) begin
      if (row !== row_expect) fail($sformatf("o_row %h, model %h", row, row_expect));
      rows_checked++;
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
          commit_data.win_only = 1'($urandom_range(0, 3) == 0);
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
    in.commit        = commit;
    in.commit_data   = commit_data;
    in.bus_held      = bus_held;
    in.bus_owned     = bus_owned;
    in.seq_busy      = seq_busy;
    in.lp_active     = lp_active;
    in.trk_valid     = trk_valid;
    in.trk_rank      = int'(trk_rank);
    in.trk_wr        = int'(trk_wr);
    in.trk_up        = trk_up;
    in.trk_down      = trk_down;
    in.phyupd_ack    = phyupd_ack;
    in.ctrlupd_req   = ctrlupd_req;
    in.ctrlupd_fsp   = int'(ctrlupd_fsp);
    in.live_fsp      = int'(live_fsp);
    in.hold          = hold;
    in.swap_done     = swap_done;
    in.row_load      = row_load;
    in.row_load_sel  = row_load_sel;
    in.row_load_data = row_load_data;
    in.guard         = int'(cfg.guard);
    in.upd_age       = int'(cfg.upd_age);
    for (int t = 0; t < 4; t++) in.upd_bound[t] = int'(cfg.upd_bound[t]);
    in.upd_type = int'(cfg.upd_type);
    return in;
  endfunction

  // CORE RESET
  // A core reset of core_reset_cycles cycles is asked for by setting it. Its
  // first cycle keeps the inputs the agents drove, so a commit, a window or
  // a row load can meet it. The code ports hold their values from that
  // cycle through the first cycle out of reset, and show the model's live
  // codes from the next. The controller agents keep running, and training,
  // tracking, low power and the store start again from idle.
  localparam int ARM_WINDOW = 1;
  localparam int ARM_COMMIT = 2;
  localparam int ARM_LOAD = 4;
  localparam int ARM_TRIAL = 8;
  localparam int ARM_SWITCH = 16;

  int core_reset_cycles = 0;
  int reset_arm = 0;  // events that start the next core reset
  int reset_arm_cycles = 0;
  int reset_left = 0;
  bit ports_held = 1'b0;
  int core_resets = 0;
  int resets_in_window = 0;
  int resets_in_commit = 0;
  int resets_in_load = 0;
  int resets_in_trial = 0;
  int resets_in_switch = 0;
  code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0] held_rd_code;
  code_t  [NUM_RANKS-1:0][    NUM_PINS-1:0] held_wr_code;
  vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] held_rd_vref;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] held_gate_code;
  rdlat_t [NUM_RANKS-1:0][   NUM_LANES-1:0] held_rd_lat;
  code_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] held_wck_code;
  code_t  [NUM_RANKS-1:0][NUM_CHANNELS-1:0] held_ca_code;
  vref_t  [NUM_RANKS-1:0][   NUM_LANES-1:0] held_wr_vref;

  function automatic void hold_ports();
    held_rd_code   = rd_code;
    held_wr_code   = wr_code;
    held_rd_vref   = rd_vref;
    held_gate_code = gate_code;
    held_rd_lat    = rd_lat;
    held_wck_code  = wck_code;
    held_ca_code   = ca_code;
    held_wr_vref   = wr_vref;
  endfunction

  task automatic check_held_ports();
    checks++;
    if (rd_code !== held_rd_code || wr_code !== held_wr_code)
      fail("read or write code port changed in a core reset");
    if (rd_vref !== held_rd_vref || gate_code !== held_gate_code || rd_lat !== held_rd_lat
        || wck_code !== held_wck_code || ca_code !== held_ca_code)
      fail("lane or channel code port changed in a core reset");
    if (wr_vref !== held_wr_vref) fail("DRAM write Vref changed in a core reset");
  endtask

  // Control outputs of the reset state, and the live state it keeps. The
  // model has no pending step in a reset.
  task automatic check_in_reset();
    checks++;
    if (phyupd_req || ctrlupd_ack || swap_req || switch_abort || upd_busy || trk_applied.valid
        || remeasure_req || retrain_req || cfg_error)
      fail("control output high in a core reset");
    check_live_read();
  endtask

  // The agents that stop in a core reset, and the store, which resets
  task automatic idle_agents();
    commit = 1'b0;
    bus_held = 1'b0;
    seq_busy = 1'b0;
    override = '0;
    train_state = 0;
    lp_active = 1'b0;
    trk_valid = 1'b0;
    trk_up = '0;
    trk_down = '0;
    trk_queue.delete();
    commit_queue.delete();
    swap_done = 1'b0;
    row_load = 1'b0;
    row_load_data = '0;
    row_expect_valid = 1'b0;
    capture_valid = 1'b0;
    fsp_state = 0;
    restore_kick = 1'b0;
    swap_start = -1;
  endtask

  // One cycle: check the outputs, drive the inputs, advance the model
  always @(negedge clk) begin
    if (running && reset_left != 0) begin
      // inside a core reset
      check_in_reset();
      check_held_ports();
      drive_phy_ack();
      drive_ctrl();
      idle_agents();
      reset_left--;
      if (reset_left == 0) ports_held = 1'b1;
      void'(res_queue.pop_front());
      res_queue.push_back('0);
      for (int i = OVR_DELAY - 1; i > 0; i--) ovr_hist[i] = ovr_hist[i-1];
      ovr_hist[0] = '0;
      model.core_reset();
      cycle_count++;
    end else if (running) begin
      if (ports_held) begin
        // first cycle out of reset, the ports still hold
        rst_n = 1'b1;
        check_held_ports();
        check_in_reset();
        void'(res_queue.pop_front());
        ports_held = 1'b0;
      end else begin
        check_ports();
      end
      if (phyupd_req && !phyupd_req_seen) phyupd_raised++;
      phyupd_req_seen = phyupd_req;

      drive_phy_ack();
      drive_ctrl();
      drive_training();
      drive_lp();
      drive_tracking();
      drive_fsp();
      if (res_random != 0) begin
        res_sel.rank = rank_t'($urandom_range(0, 1));
        res_sel.pin  = pin_t'($urandom_range(0, 79));
      end

      if (phyupd_req && phyupd_ack && model.pu == 1) phyupd_granted++;
      if (ctrlupd_ack && model.cu == 1) ctrlupd_acked++;
      if (ctrlupd_ack && model.cu == 1 && model.switching) switches++;
      if (switch_abort) aborts_seen++;
      if (cfg_error) cfg_errors++;
      if (remeasure_req) remeasures++;
      if (retrain_req) retrains++;
      if (commit && bus_owned) commits_done++;
      if (ovr_hist[OVR_DELAY-1].en && bus_held) overrides_seen++;

      if (reset_arm != 0 && core_reset_cycles == 0
          && (((reset_arm & ARM_WINDOW) != 0 && (model.pu == 2 || (model.cu == 1 && !model.switching)))
          || ((reset_arm & ARM_COMMIT) != 0 && commit && bus_owned)
          || ((reset_arm & ARM_LOAD) != 0 && row_load)
          || ((reset_arm & ARM_TRIAL) != 0 && ovr_hist[OVR_DELAY-1].en && bus_held)
          || ((reset_arm & ARM_SWITCH) != 0 && model.swap_req))) begin
        core_reset_cycles = reset_arm_cycles;
        reset_arm = 0;
      end
      if (core_reset_cycles != 0) begin
        // The first reset cycle: whatever the agents drove is dropped with it
        core_resets++;
        if (model.pu == 2 || (model.cu == 1 && !model.switching)) resets_in_window++;
        if (commit && bus_owned) resets_in_commit++;
        if (row_load) resets_in_load++;
        if (ovr_hist[OVR_DELAY-1].en) resets_in_trial++;
        if (model.swap_req) resets_in_switch++;
        hold_ports();
        rst_n = 1'b0;
        reset_left = core_reset_cycles - 1;
        core_reset_cycles = 0;
        row_expect_valid = 1'b0;
        capture_valid = 1'b0;
        // the result pipeline empties, so nothing in it is compared
        foreach (res_queue[i]) res_queue[i] = '0;
        res_queue.push_back('0);
        for (int i = OVR_DELAY - 1; i > 0; i--) ovr_hist[i] = ovr_hist[i-1];
        ovr_hist[0] = '0;
        model.core_reset();
      end else begin
        res_queue.push_back(model.result(res_sel));
        for (int i = OVR_DELAY - 1; i > 0; i--) ovr_hist[i] = ovr_hist[i-1];
        ovr_hist[0] = override;
        model.cycle(sample_inputs());
        if (model.last_window && model.steps_applied != 0) windows_with_steps++;
      end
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
            || fsp_state != 0 || restore_kick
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

  // Power-on reset: both resets, so the codes take their reset values
  task automatic apply_reset();
    running = 1'b0;
    rst_n = 1'b0;
    live_rst_n = 1'b0;
    core_reset_cycles = 0;
    reset_left = 0;
    ports_held = 1'b0;
    reset_arm = 0;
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
    hold = 1'b0;
    fsp_reset();
    phy_state   = 0;
    ctrl_state  = 0;
    train_state = 0;
    trk_queue.delete();
    commit_queue.delete();
    res_queue.delete();
    repeat (RES_DELAY) res_queue.push_back('0);
    for (int i = 0; i < OVR_DELAY; i++) ovr_hist[i] = '0;
    model.reset();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n      = 1'b1;
    live_rst_n = 1'b1;
    running    = 1'b1;
  endtask

  // Core reset alone, from the next cycle or from the next cycle that
  // carries one of the armed events
  task automatic core_reset(int cycles, int arm = 0);
    int limit = 20000;
    reset_arm_cycles = cycles;
    if (arm == 0) core_reset_cycles = cycles;
    else reset_arm = arm;
    while ((reset_arm != 0 || core_reset_cycles != 0 || reset_left != 0 || ports_held)
           && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail($sformatf("no core reset met the armed events 0x%0h", arm));
    reset_arm = 0;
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
    if (model.live_code(rank, KIND_RD, pin) != count_before)
      fail("a reversed pending step was not cancelled");
    if (int'(rd_code[rank][pin]) != count_before) fail("port code after the cancelled step");

    // The same direction twice leaves one step
    trk_queue.push_back('{rank: rank, wr: 0, up: '0, down: pin_mask_t'(1) << pin});
    trk_queue.push_back('{rank: rank, wr: 0, up: '0, down: pin_mask_t'(1) << pin});
    wait_cycles(5);
    wait_idle();
    if (model.live_code(rank, KIND_RD, pin) != count_before - 1)
      fail("two steps down before a window did not leave one");
    if (int'(rd_code[rank][pin]) != count_before - 1) fail("port code after the repeated step");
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
    // A random row reload after the commit would replace the checked Vref.
    reload_random = 1'b0;
    train_commits(records);
    reload_random = 1'b1;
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

  // A sequence that begins in the cycle of the switch grant shows busy from
  // the first acknowledge cycle. One that begins later under the acknowledge
  // shows busy while the swap runs. Both are aborted before any grant.
  task automatic case_sequence_under_switch();
    int delays[] = '{0, 3};
    int target;
    $display("case: sequence that begins under a switch acknowledge");
    foreach (delays[i]) begin
      quiet();
      wait_idle();
      target = int'(live_fsp);
      for (int f = 1; f < NUM_FSP && target == int'(live_fsp); f++)
        if (fsp_valid[(int'(live_fsp) + f) % NUM_FSP]) target = (int'(live_fsp) + f) % NUM_FSP;
      if (target == int'(live_fsp)) fail("no trained set point to switch to");
      ctrl_kick = 1'b1;
      ctrl_kick_fsp = target;
      for (int c = 0; c < 20 && !ctrlupd_ack; c++) @(negedge clk);
      if (!ctrlupd_ack) fail("switch not acknowledged");
      wait_cycles(delays[i]);
      if (!ctrlupd_ack) fail("switch acknowledge ended before the sequence began");
      seq_busy = 1'b1;
      for (int c = 0; c < 6; c++) begin
        wait_cycles(1);
        if (!switch_abort)
          fail($sformatf(
               "sequence %0d cycles into the switch acknowledge not aborted", delays[i]));
        if (c == 3) bus_held = 1'b1;
      end
      bus_held = 1'b0;
      seq_busy = 1'b0;
      wait_cycles(2);
      if (switch_abort) fail("o_switch_abort still high after the sequence ended");
      wait_idle();
      if (int'(live_fsp) != target) fail("switch did not complete");
    end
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
    if (drop_at - grant_at != 3)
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

  // A windows-only commit replaces the windows, keeps codes, Vref and a pending step
  task automatic case_win_only();
    commit_t records[$];
    commit_t record;
    int pin = PER_BIT_DESKEW ? 22 : 18;
    int code_before;
    int vref_before;
    int granted = phyupd_granted;
    $display("case: windows-only commit");
    quiet();
    wait_idle();
    cfg.guard = 6'd2;
    train_wide(500);
    code_before = model.live_code(0, KIND_RD, pin);
    vref_before = int'(rd_vref[0][pin/PINS_PER_LANE]);

    // the step waits while training runs, the commit narrows the windows to 30 and 3
    record = random_commit(0, TGT_RD, 900, 0);
    record.lane_mask = 8'hFF;
    record.win_only = 1'b1;
    for (int p = 0; p < NUM_PINS; p++) begin
      record.win_left[p]  = 7'd30;
      record.win_right[p] = 7'd3;
    end
    records.push_back(record);
    // the step arrives while the sequence runs, so no window opens before the commit
    foreach (records[i]) commit_queue.push_back(records[i]);
    train_random_commits = 1'b0;
    train_rate = 1000;
    while (train_state == 0) @(negedge clk);
    train_rate = 0;
    trk_queue.push_back('{rank: 0, wr: 0, up: pin_mask_t'(1) << pin, down: '0});
    while (train_state != 0) @(negedge clk);
    train_random_commits = 1'b1;
    if (int'(rd_code[0][pin]) != code_before) fail("windows-only commit moved a code");
    if (int'(rd_vref[0][pin/PINS_PER_LANE]) != vref_before) fail("windows-only commit moved Vref");
    if (int'(live_rd_left[0][pin]) != 30 || int'(live_rd_right[0][pin]) != 3)
      fail("windows-only commit did not replace the windows");
    wait_idle();
    if (phyupd_granted == granted) fail("no window after the windows-only commit");
    if (int'(rd_code[0][pin]) != code_before + 1)
      fail("the pending step did not survive the windows-only commit");
    // the re-measure distances stay as written
    if (int'(live_rd_left[0][pin]) != 30 || int'(live_rd_right[0][pin]) != 3)
      fail("the written distances moved with a step");
  endtask

  // The applied-step record follows the window by one cycle
  task automatic case_trk_applied();
    int seen = 0;
    int pin = PER_BIT_DESKEW ? 40 : 36;
    $display("case: applied-step record");
    quiet();
    wait_idle();
    cfg.guard = 6'd2;
    train_wide(300);
    trk_queue.push_back('{rank: NUM_RANKS - 1, wr: 1, up: '0, down: pin_mask_t'(1) << pin});
    for (int i = 0; i < 400 && seen == 0; i++) begin
      @(posedge clk);
      if (trk_applied.valid && trk_applied.down[NUM_RANKS-1][1][pin]) seen++;
    end
    if (seen == 0) fail("no applied-step record for a granted step");
    wait_idle();
  endtask

  // Switch to a trained set point: write back, load, acknowledge after the swap
  task automatic case_swap_trained();
    int target = fsp_valid[1] && int'(live_fsp) != 1 ? 1 : 2;
    int loaded = rows_loaded;
    $display("case: switch to a trained set point");
    quiet();
    wait_idle();
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = target;
    while (ctrl_state != 0 || ctrl_kick) @(negedge clk);
    wait_idle();
    if (int'(live_fsp) != target) fail("live set point did not change");
    if (rows_loaded - loaded != NUM_RANKS * NUM_LANES) fail("not every row was loaded");
    for (int r = 0; r < NUM_RANKS; r++) begin
      for (int p = 0; p < NUM_PINS; p++) begin
        int slot = PER_BIT_DESKEW ? p % PINS_PER_LANE : 0;
        if (rd_code[r][p] != stored[target][r][p/PINS_PER_LANE].code.rd_code[slot])
          fail($sformatf("read code of pin %0d rank %0d not loaded", p, r));
      end
    end
  endtask

  // Switch to an untrained set point: answered at once, codes kept
  task automatic case_swap_untrained();
    int ack_cycles = 0;
    code_t [NUM_RANKS-1:0][NUM_PINS-1:0] codes_before = rd_code;
    $display("case: switch to an untrained set point");
    quiet();
    wait_idle();
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = 3;
    for (int i = 0; i < 40 && (ctrl_state != 0 || ctrl_kick); i++) begin
      @(posedge clk);
      if (ctrlupd_ack) ack_cycles++;
    end
    if (ack_cycles != 2)
      fail($sformatf("untrained switch acknowledged for %0d cycles", ack_cycles));
    if (rd_code != codes_before) fail("untrained switch changed the codes");
    if (int'(live_fsp) != 3) fail("live set point did not change");
    wait_idle();
  endtask

  // Restore: no acknowledge and no request while the hold is up
  task automatic case_restore();
    int acked = ctrlupd_acked;
    int raised = phyupd_raised;
    $display("case: hold during a restore");
    quiet();
    wait_idle();
    train_wide(500);
    hold = 1'b1;
    restore_kick = 1'b1;
    trk_queue.push_back('{rank: 0, wr: 0, up: step_mask(3), down: '0});
    ctrl_kick = 1'b1;
    ctrl_kick_fsp = int'(live_fsp);
    wait_cycles(int'(cfg.upd_age) + 60);
    if (ctrlupd_acked != acked) fail("controller update acknowledged during a restore");
    if (phyupd_raised != raised) fail("PHY update requested during a restore");
    if (fsp_state != 0) fail("restore did not finish");
    hold = 1'b0;
    wait_idle();
    if (ctrlupd_acked - acked != 1) fail("controller update not acknowledged after the restore");
  endtask

  // Core reset alone under traffic: the live codes, windows, lane fields and
  // DRAM write Vref are kept, and a commit, a window, a row load, a trial
  // code or a switch in the reset's first cycle leaves them as they were
  task automatic case_core_reset();
    int kinds[5] = '{ARM_WINDOW, ARM_COMMIT, ARM_LOAD, ARM_TRIAL, ARM_SWITCH};
    $display("case: core reset keeps the live codes");
    quiet();
    wait_idle();
    train_wide(500);
    trk_rate = 60;
    ctrl_rate = 4;
    ctrl_switch_rate = 300;
    train_rate = 6;
    for (int round = 0; round < 3; round++) begin
      foreach (kinds[i]) begin
        core_reset($urandom_range(4, 20), kinds[i]);
        wait_cycles($urandom_range(20, 200));
      end
      core_reset($urandom_range(4, 20));
      wait_cycles($urandom_range(20, 200));
    end
    quiet();
    wait_idle();
    ctrl_switch_rate = 0;
    if (resets_in_window < 3 || resets_in_commit < 3 || resets_in_load < 3 || resets_in_trial < 3
        || resets_in_switch < 3)
      fail($sformatf(
           "core resets in a window %0d, a commit %0d, a row load %0d, trial codes %0d, a switch %0d",
           resets_in_window,
           resets_in_commit,
           resets_in_load,
           resets_in_trial,
           resets_in_switch
           ));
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
    live_rst_n = 1'b0;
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
    case_sequence_under_switch();
    case_codes_in_window();
    case_same_code_twice();
    case_saturation_and_guard();
    case_write_commit();
    case_win_only();
    case_trk_applied();
    case_swap_trained();
    case_swap_untrained();
    case_swap_trained();
    case_restore();
    case_core_reset();
    case_random(20000);

    // core resets in mid-traffic, then a power-on reset, then more traffic
    trk_rate   = 60;
    ctrl_rate  = 4;
    train_rate = 3;
    for (int i = 0; i < 4; i++) begin
      wait_cycles($urandom_range(50, 400));
      core_reset($urandom_range(4, 20));
    end
    wait_cycles(137);
    apply_reset();
    case_random(10000);

    $display(
        "cycles %0d, checks %0d, PHY updates %0d granted %0d, controller updates %0d, switches %0d",
        cycle_count, checks, phyupd_raised, phyupd_granted, ctrlupd_acked, switches);
    $display("windows with steps %0d, re-measures %0d, retrains %0d, cfg errors %0d, commits %0d",
             windows_with_steps, remeasures, retrains, cfg_errors, commits_done);
    $display(
        "switches to trained %0d, untrained %0d, longest %0d cycles, rows loaded %0d, read %0d",
        trained_swaps, untrained_swaps, swap_longest, rows_loaded, rows_checked);
    $display(
        "core resets %0d: in a window %0d, commit %0d, row load %0d, trial codes %0d, switch %0d",
        core_resets, resets_in_window, resets_in_commit, resets_in_load, resets_in_trial,
        resets_in_switch);
    if (phyupd_granted < 20 || ctrlupd_acked < 10 || switches < 3 || windows_with_steps < 20
        || commits_done < 20 || trained_swaps < 3 || untrained_swaps < 2 || rows_checked < 1000)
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
