// Unit testbench of the leveling, CA, gate and latency searches against a model of the specification.
module tb_lvl;
  import thn_pkg::*;

  localparam int NUM_STEPS = 1200;
  localparam int LANES_PER_CHANNEL = 2;
  localparam int TIMEOUT = 4000;

  // DUT
  logic       clk = 1'b0;
  logic       rst_n;
  cfg_t       cfg;
  step_t      step;
  logic       step_start;
  logic       step_abort;
  logic       point_valid;
  point_res_t point;

  logic lvl_point_req, gate_point_req;
  tag_t lvl_point_tag, gate_point_tag;
  override_t lvl_override, gate_override;
  logic lvl_commit, gate_commit;
  commit_t lvl_commit_data, gate_commit_data;
  logic lvl_done, gate_done;
  logic lvl_ok, gate_ok;
  logic [3:0] lvl_cause, gate_cause;
  pin_t lvl_pin, gate_pin;
  logic lvl_busy, gate_busy;

  always #1 clk = ~clk;

  thn_lvl #(
      .NUM_RANKS(MAX_RANKS)
  ) u_lvl (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_step       (step),
      .i_step_start (step_start),
      .i_step_abort (step_abort),
      .o_point_req  (lvl_point_req),
      .o_point_tag  (lvl_point_tag),
      .i_point_valid(point_valid),
      .i_point      (point),
      .o_override   (lvl_override),
      .o_commit     (lvl_commit),
      .o_commit_data(lvl_commit_data),
      .o_step_done  (lvl_done),
      .o_step_ok    (lvl_ok),
      .o_step_cause (lvl_cause),
      .o_step_pin   (lvl_pin),
      .o_busy       (lvl_busy)
  );

  thn_gate #(
      .NUM_RANKS(MAX_RANKS)
  ) u_gate (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_step       (step),
      .i_step_start (step_start),
      .i_step_abort (step_abort),
      .o_point_req  (gate_point_req),
      .o_point_tag  (gate_point_tag),
      .i_point_valid(point_valid),
      .i_point      (point),
      .o_override   (gate_override),
      .o_commit     (gate_commit),
      .o_commit_data(gate_commit_data),
      .o_step_done  (gate_done),
      .o_step_ok    (gate_ok),
      .o_step_cause (gate_cause),
      .o_step_pin   (gate_pin),
      .o_busy       (gate_busy)
  );

  // The top ORs the search units, so each must be quiet outside its own steps
  logic            point_req;
  tag_t            point_tag;
  override_t       trial;
  logic            commit;
  commit_t         commit_data;
  logic            done;
  logic            ok;
  logic      [3:0] cause;
  pin_t            pin;

  assign point_req   = lvl_point_req | gate_point_req;
  assign point_tag   = lvl_point_tag | gate_point_tag;
  assign trial       = lvl_override | gate_override;
  assign commit      = lvl_commit | gate_commit;
  assign commit_data = lvl_commit_data | gate_commit_data;
  assign done        = lvl_done | gate_done;
  assign ok          = lvl_ok | gate_ok;
  assign cause       = lvl_cause | gate_cause;
  assign pin         = lvl_pin | gate_pin;

  // TEST STATE
  int errors = 0;
  int seed;
  int hash_salt;

  // Hidden device of one step, per slot
  int edge_pos[NUM_LANES];
  int width[NUM_LANES];
  int hole_pos[NUM_LANES];
  int hole_len[NUM_LANES];
  int stuck[NUM_LANES];  // 0 none, 1 stuck low, 2 stuck high
  int jitter;
  int directed;  // 0 random, else one of the fixed gate cases below

  // Expected points and outcome
  int exp_codes[$][NUM_LANES];
  bit exp_ok;
  logic [3:0] exp_cause;
  int exp_pin;
  int exp_final[NUM_LANES];
  bit exp_overflow;

  // Coverage
  int cover_ok[16];
  int cover_fail[16];
  int cover_profile;
  int cover_abort;
  int cover_overflow;
  int cover_fine;

  function automatic void fail(string text);
    errors++;
    $display("TEST FAILED: %s at %0t", text, $time);
  endfunction

  // DEVICE
  // A level depends on the code, the slot and the point number only, so the
  // model and the testbench see the same values.
  function automatic bit noise(int slot, int code, int index);
    int unsigned value;
    value = int'(hash_salt) ^ (slot * 40503) ^ (code * 2654435) ^ (index * 97613);
    value = value ^ (value >> 13);
    value = value * 32'h5bd1e995;
    value = value ^ (value >> 15);
    return value[7];
  endfunction

  function automatic bit near(int code, int mark);
    return code >= mark - jitter && code <= mark + jitter;
  endfunction

  // Level of one lane for the step kind
  function automatic bit lane_level(int kind, int lane, int code, int index);
    bit base;
    if (stuck[lane] == 1) return 1'b0;
    if (stuck[lane] == 2) return 1'b1;
    case (kind)
      STEP_WCK_LVL: begin
        base = ((code - edge_pos[lane] + 1024) % 512) < 256;
        if (near(
                code, edge_pos[lane]
            ) || near(
                code, edge_pos[lane] + 256
            ) || near(
                code, edge_pos[lane] - 256
            ) || near(
                code, edge_pos[lane] + 512
            ) || near(
                code, edge_pos[lane] - 512
            ))
          base = noise(lane, code, index);
      end
      STEP_GATE: begin
        base = code >= edge_pos[lane];
        if (near(code, edge_pos[lane])) base = noise(lane, code, index);
      end
      STEP_RD_LAT: begin
        base = code >= edge_pos[lane] && code < edge_pos[lane] + width[lane];
      end
      default: begin
        base = code >= edge_pos[lane] && code <= edge_pos[lane] + width[lane] &&
            !(code >= hole_pos[lane] && code < hole_pos[lane] + hole_len[lane]);
        if (near(code, edge_pos[lane]) || near(code, edge_pos[lane] + width[lane]))
          base = noise(lane, code, index);
      end
    endcase
    return base;
  endfunction

  // Point result for the codes the unit drives
  function automatic point_res_t respond(int kind, lane_mask_t mask, override_t ovr, int index);
    point_res_t res;
    int         code;
    res = '0;
    for (int word = 0; word < NUM_PINS; word += 32) res.pass[word+:32] = $urandom;
    res.lane_pass = lane_mask_t'($urandom);
    res.preamble  = lane_mask_t'($urandom);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (kind == STEP_CA_TRAIN) begin
        if (!mask[lane]) continue;  // the unit must ignore lanes outside the mask
        code = int'(ovr.code[(lane/LANES_PER_CHANNEL)*LANES_PER_CHANNEL*PINS_PER_LANE]);
      end else begin
        if (!mask[lane]) continue;
        code = int'(ovr.code[lane*PINS_PER_LANE]);
      end
      if (kind == STEP_GATE) res.preamble[lane] = lane_level(kind, lane, code, index);
      else res.lane_pass[lane] = lane_level(kind, lane, code, index);
    end
    return res;
  endfunction

  // REFERENCE MODEL
  // Runs the search of the specification against the device and records
  // the codes of every point and the outcome.
  int model_index;

  function automatic void model_point(int kind, lane_mask_t mask, int codes[NUM_LANES],
                                      output bit levels[NUM_LANES]);
    override_t  ovr;
    point_res_t res;
    int         slots;
    exp_codes.push_back(codes);
    ovr = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (kind == STEP_CA_TRAIN) begin
        if (lane < NUM_CHANNELS)
          ovr.code[lane*LANES_PER_CHANNEL*PINS_PER_LANE] = code_t'(codes[lane]);
      end else begin
        ovr.code[lane*PINS_PER_LANE] = code_t'(codes[lane]);
      end
    end
    res = respond(kind, mask, ovr, model_index);
    model_index++;
    slots = (kind == STEP_CA_TRAIN) ? NUM_CHANNELS : NUM_LANES;
    for (int slot = 0; slot < NUM_LANES; slot++) levels[slot] = 1'b0;
    for (int slot = 0; slot < slots; slot++) begin
      if (kind == STEP_CA_TRAIN) begin
        levels[slot] = 1'b1;
        for (int lane = slot * 2; lane < slot * 2 + 2; lane++) begin
          if (mask[lane] && !res.lane_pass[lane]) levels[slot] = 1'b0;
        end
      end else if (kind == STEP_GATE) begin
        levels[slot] = res.preamble[slot];
      end else begin
        levels[slot] = res.lane_pass[slot];
      end
    end
  endfunction

  function automatic void run_model(int kind, lane_mask_t mask, profile_t prof);
    int start;
    int stride;
    int count;
    int last_code;
    int limit;
    bit in_mask     [NUM_LANES];
    int slots;
    int codes       [NUM_LANES];
    bit levels      [NUM_LANES];
    bit coarse      [NUM_LANES] [32];
    int first       [NUM_LANES];
    int run_l       [NUM_LANES];
    int run_r       [NUM_LANES];
    int left        [NUM_LANES];
    int right       [NUM_LANES];
    int center;
    bit found_fine  [NUM_LANES];
    bit failed_right[NUM_LANES];

    exp_codes.delete();
    model_index = 0;
    start = int'(prof.dly_start);
    stride = int'(prof.dly_step);
    count = int'(prof.dly_count);
    limit = (kind == STEP_RD_LAT) ? 63 : 1023;
    exp_ok = 1'b0;
    exp_pin = 0;
    exp_overflow = 1'b0;
    for (int slot = 0; slot < NUM_LANES; slot++) exp_final[slot] = 0;

    slots = (kind == STEP_CA_TRAIN) ? NUM_CHANNELS : NUM_LANES;
    for (int slot = 0; slot < NUM_LANES; slot++) begin
      if (kind == STEP_CA_TRAIN)
        in_mask[slot] = slot < NUM_CHANNELS && (mask[2*slot] || mask[2*slot+1]);
      else in_mask[slot] = mask[slot];
    end

    // Profile
    last_code = start + (count - 1) * stride;
    if (stride < 1 || stride > 63 || count < 1 || count > 32 || last_code > limit) begin
      exp_cause = CAUSE_PROFILE;
      return;
    end

    // Coarse pass
    for (int j = 0; j < count; j++) begin
      for (int slot = 0; slot < NUM_LANES; slot++) codes[slot] = start + j * stride;
      model_point(kind, mask, codes, levels);
      for (int slot = 0; slot < NUM_LANES; slot++) coarse[slot][j] = levels[slot];
    end

    // Coarse edge or widest run
    for (int slot = 0; slot < slots; slot++) begin
      first[slot] = -1;
      run_l[slot] = -1;
      run_r[slot] = -1;
      if (kind == STEP_CA_TRAIN) begin
        int length;
        int best;
        length = 0;
        best   = 0;
        for (int j = 0; j < count; j++) begin
          length = coarse[slot][j] ? length + 1 : 0;
          if (length > best) begin
            best        = length;
            run_l[slot] = j - length + 1;
            run_r[slot] = j;
          end
        end
      end else begin
        for (int j = 0; j < count && first[slot] < 0; j++) begin
          if (kind == STEP_WCK_LVL) begin
            if (j >= 1 && !coarse[slot][j-1] && coarse[slot][j]) first[slot] = j;
          end else if (coarse[slot][j]) begin
            first[slot] = j;
          end
        end
      end
    end
    for (int slot = 0; slot < slots; slot++) begin
      if (in_mask[slot] && ((kind == STEP_CA_TRAIN) ? run_l[slot] < 0 : first[slot] < 0)) begin
        exp_cause = CAUSE_NO_WINDOW;
        exp_pin   = (kind == STEP_CA_TRAIN) ? 18 * slot : 9 * slot;
        return;
      end
    end

    // Fine pass
    if (kind == STEP_CA_TRAIN) begin
      for (int slot = 0; slot < slots; slot++) begin
        if (!in_mask[slot]) continue;
        left[slot] = (run_l[slot] == 0) ? start : start + run_l[slot] * stride - stride + 1;
        right[slot]        = (run_r[slot] == count - 1) ? start + run_r[slot] * stride :
            start + run_r[slot] * stride + stride - 1;
        failed_right[slot] = 1'b0;
      end
      for (int k = 1; k < stride; k++) begin
        for (int slot = 0; slot < NUM_LANES; slot++) begin
          codes[slot] = 0;
          if (slot < slots && in_mask[slot])
            codes[slot] = start + run_l[slot] * stride - (run_l[slot] > 0 ? stride - k : 0);
        end
        model_point(kind, mask, codes, levels);
        for (int slot = 0; slot < slots; slot++) begin
          if (in_mask[slot] && run_l[slot] > 0 && !levels[slot]) left[slot] = codes[slot] + 1;
        end
      end
      for (int k = 1; k < stride; k++) begin
        for (int slot = 0; slot < NUM_LANES; slot++) begin
          codes[slot] = 0;
          if (slot < slots && in_mask[slot])
            codes[slot] = start + run_r[slot] * stride + (run_r[slot] < count - 1 ? k : 0);
        end
        model_point(kind, mask, codes, levels);
        for (int slot = 0; slot < slots; slot++) begin
          if (in_mask[slot] && run_r[slot] < count - 1 && !levels[slot] && !failed_right[slot]) begin
            right[slot]        = codes[slot] - 1;
            failed_right[slot] = 1'b1;
          end
        end
      end
      for (int slot = 0; slot < slots; slot++) begin
        if (!in_mask[slot]) continue;
        center = (left[slot] + right[slot]) / 2;
        exp_final[slot] = center;
        if (center - left[slot] < int'(prof.min_margin) ||
            right[slot] - center < int'(prof.min_margin)) begin
          exp_cause = CAUSE_NO_WINDOW;
          exp_pin   = 18 * slot;
          return;
        end
      end
    end else begin
      for (int slot = 0; slot < slots; slot++) begin
        left[slot]       = start + first[slot] * stride;
        found_fine[slot] = 1'b0;
      end
      for (int k = 1; k < stride; k++) begin
        for (int slot = 0; slot < NUM_LANES; slot++) begin
          codes[slot] = 0;
          if (in_mask[slot])
            codes[slot] = start + first[slot] * stride - (first[slot] > 0 ? stride - k : 0);
        end
        model_point(kind, mask, codes, levels);
        for (int slot = 0; slot < slots; slot++) begin
          if (in_mask[slot] && first[slot] > 0 && levels[slot] && !found_fine[slot]) begin
            left[slot]       = codes[slot];
            found_fine[slot] = 1'b1;
          end
        end
      end
      for (int slot = 0; slot < slots; slot++) begin
        if (!in_mask[slot]) continue;
        exp_final[slot] = left[slot] + ((kind == STEP_GATE) ? int'(prof.gate_offset) : 0);
        if (exp_final[slot] > 1023) begin
          exp_overflow = 1'b1;
          exp_cause = CAUSE_NO_WINDOW;
          exp_pin = 9 * slot;
          return;
        end
      end
    end
    exp_ok    = 1'b1;
    exp_cause = CAUSE_NONE;
  endfunction

  // CHECKS
  function automatic target_e target_of(int kind);
    case (kind)
      STEP_CA_TRAIN: return TGT_CA;
      STEP_WCK_LVL:  return TGT_WCK;
      STEP_GATE:     return TGT_GATE;
      default:       return TGT_LAT;
    endcase
  endfunction

  function automatic int slot_pin(int kind, int slot);
    return (kind == STEP_CA_TRAIN) ? slot * 2 * PINS_PER_LANE : slot * PINS_PER_LANE;
  endfunction

  function automatic bit slot_used(int kind, lane_mask_t mask, int slot);
    if (kind == STEP_CA_TRAIN) return slot < NUM_CHANNELS && (mask[2*slot] || mask[2*slot+1]);
    return mask[slot];
  endfunction

  // Quiet outputs of the unit that does not own the step
  always @(negedge clk) begin
    if (rst_n) begin
      if (step.kind inside {STEP_GATE, STEP_RD_LAT}) begin
        if ({lvl_point_req, lvl_point_tag, lvl_override, lvl_commit, lvl_commit_data, lvl_done,
             lvl_ok, lvl_cause, lvl_pin, lvl_busy} != '0)
          fail("thn_lvl drives an output during a gate or latency step");
      end else begin
        if ({gate_point_req, gate_point_tag, gate_override, gate_commit, gate_commit_data,
             gate_done, gate_ok, gate_cause, gate_pin, gate_busy} != '0)
          fail("thn_gate drives an output during another step");
      end
    end
  end

  // ONE STEP
  task automatic run_step(int kind, bit abort_it);
    lane_mask_t mask;
    profile_t   prof;
    int         index;
    int         abort_at;
    int         wait_cycles;
    tag_t       tag;
    override_t  ovr;
    point_res_t res;
    bit         finished;

    // Step and profile
    mask = lane_mask_t'($urandom_range(1, 255));
    if ($urandom_range(0, 3) == 0) mask = 8'hFF;
    prof = '0;
    prof.dly_step = 6'($urandom_range(1, 12));
    prof.dly_count = 6'($urandom_range(4, 32));
    if (kind == STEP_RD_LAT) begin
      prof.dly_step  = 6'($urandom_range(1, 3));
      prof.dly_count = 6'($urandom_range(4, 20));
    end
    prof.dly_start = code_t'($urandom_range(0, 200));
    if (kind == STEP_RD_LAT) prof.dly_start = code_t'($urandom_range(0, 6));
    if (kind == STEP_WCK_LVL) prof.dly_count = 6'($urandom_range(16, 32));
    if (kind == STEP_WCK_LVL && prof.dly_step < 6) prof.dly_step = 6'($urandom_range(8, 24));
    prof.min_margin  = margin_t'($urandom_range(0, 12));
    prof.gate_offset = code_t'($urandom_range(0, 60));
    if ($urandom_range(0, 15) == 0) prof.gate_offset = code_t'($urandom_range(700, 1023));
    prof.settle     = 8'($urandom);
    prof.vref_start = vref_t'($urandom);
    case ($urandom_range(
        0, 24
    ))
      0: prof.dly_step = '0;
      1: prof.dly_count = '0;
      2: prof.dly_count = 6'($urandom_range(33, 63));
      3:
      prof.dly_start = (kind == STEP_RD_LAT) ? code_t'($urandom_range(40, 63)) :
          code_t'($urandom_range(900, 1023));
      default: ;
    endcase

    // Device
    hash_salt = $urandom;
    jitter    = $urandom_range(0, 2);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int span;
      span = int'(prof.dly_start) + int'(prof.dly_count) * int'(prof.dly_step);
      edge_pos[lane] = $urandom_range(int'(prof.dly_start), span);
      width[lane]    = $urandom_range(20, 300);
      if (kind == STEP_RD_LAT) width[lane] = $urandom_range(2, 8);
      hole_pos[lane] = edge_pos[lane] + $urandom_range(5, 200);
      hole_len[lane] = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 20) : 0;
      stuck[lane]    = ($urandom_range(0, 40) == 0) ? $urandom_range(1, 2) : 0;
    end

    // Fixed gate cases with an offset of 906: lane 0's edge at 200 passes
    // 1023 and must fail with pin 0, while a preamble seen from d_0 on
    // gives an edge of 0 and commits 906 everywhere.
    if (kind == STEP_GATE && directed != 0) begin
      mask             = 8'hFF;
      prof.dly_start   = '0;
      prof.dly_step    = 6'd16;
      prof.dly_count   = 6'd32;
      prof.gate_offset = code_t'(906);
      jitter           = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        edge_pos[lane] = (lane == 0) ? 200 : $urandom_range(24, 117);
        hole_len[lane] = 0;
        stuck[lane]    = (directed == 2) ? 2 : 0;
      end
    end

    cfg                       = cfg_t'({$bits(cfg_t) / 32 + 1{$urandom}});
    step                      = step_t'({$urandom, $urandom});
    step.kind                 = 4'(kind);
    step.lane_mask            = mask;
    step.rank                 = rank_t'($urandom_range(0, MAX_RANKS - 1));
    step.profile              = 2'($urandom_range(0, 3));
    cfg.profile[step.profile] = prof;

    run_model(kind, mask, prof);
    abort_at = abort_it ? $urandom_range(0, exp_codes.size()) : -1;
    if (exp_codes.size() > 1 && prof.dly_step > 1) cover_fine++;

    @(negedge clk);
    step_start = 1'b1;
    @(negedge clk);
    step_start  = 1'b0;

    index       = 0;
    finished    = 1'b0;
    wait_cycles = 0;
    while (!finished) begin
      if (point_req) begin
        tag = point_tag;
        ovr = trial;
        if (!ovr.en || ovr.target != 3'(target_of(
                kind
            )) || ovr.rank != step.rank || ovr.lane_mask != mask)
          fail($sformatf(
               "point %0d override en %b target %0d rank %0d mask %b",
               index,
               ovr.en,
               ovr.target,
               ovr.rank,
               ovr.lane_mask
               ));
        if (index >= exp_codes.size()) begin
          fail($sformatf("extra point %0d, the model expects %0d", index, exp_codes.size()));
          finished = 1'b1;
          break;
        end
        for (int slot = 0; slot < NUM_LANES; slot++) begin
          if (slot_used(
                  kind, mask, slot
              ) && int'(ovr.code[slot_pin(
                  kind, slot
              )]) != exp_codes[index][slot])
            fail($sformatf(
                 "point %0d slot %0d code %0d, want %0d",
                 index,
                 slot,
                 ovr.code[slot_pin(
                     kind, slot
                 )],
                 exp_codes[index][slot]
                 ));
        end
        if (index == abort_at) begin
          repeat ($urandom_range(0, 6)) @(negedge clk);
          step_abort = 1'b1;
          @(negedge clk);
          step_abort = 1'b0;
          repeat (2) @(negedge clk);
          if (trial.en || busy_any() || done) fail("unit still active after an abort");
          cover_abort++;
          finished = 1'b1;
          break;
        end
        res = respond(kind, mask, ovr, index);
        res.tag = tag;
        repeat ($urandom_range(
            1, 12
        )) begin
          @(negedge clk);
          if (trial != ovr) fail($sformatf("override changed during point %0d", index));
          if (point_req) fail("second point request while one is in flight");
        end
        // A stale result with another tag must be ignored
        if ($urandom_range(0, 9) == 0) begin
          point       = res;
          point.tag   = tag - tag_t'(1);
          point_valid = 1'b1;
          @(negedge clk);
          point_valid = 1'b0;
        end
        point       = res;
        point_valid = 1'b1;
        @(negedge clk);
        point_valid = 1'b0;
        point       = point_res_t'({$bits(point_res_t) / 32 + 1{$urandom}});
        index++;
        wait_cycles = 0;
      end else if (done) begin
        check_outcome(kind, mask, index);
        finished = 1'b1;
      end else begin
        if (abort_at >= 0 && index == abort_at && index == exp_codes.size()) begin
          // Abort after the last point, before the outcome
          step_abort = 1'b1;
          @(negedge clk);
          step_abort = 1'b0;
          if (done) begin
            check_outcome(kind, mask, index);
          end
          repeat (2) @(negedge clk);
          if (trial.en || busy_any()) fail("unit still active after a late abort");
          cover_abort++;
          finished = 1'b1;
          break;
        end
        @(negedge clk);
        wait_cycles++;
        if (wait_cycles > TIMEOUT) begin
          fail($sformatf("no point request or done after point %0d", index));
          finished = 1'b1;
        end
      end
    end
    repeat ($urandom_range(1, 4)) @(negedge clk);
    if (trial.en || busy_any()) fail("unit busy after its step");
  endtask

  function automatic bit busy_any();
    return lvl_busy || gate_busy;
  endfunction

  task automatic check_outcome(int kind, lane_mask_t mask, int index);
    if (index != exp_codes.size())
      fail($sformatf("step done after %0d points, the model measured %0d", index, exp_codes.size()
           ));
    if (ok !== exp_ok || cause !== exp_cause || (!exp_ok && int'(pin) != exp_pin))
      fail($sformatf(
           "outcome ok %b cause %0d pin %0d, want ok %b cause %0d pin %0d",
           ok,
           cause,
           pin,
           exp_ok,
           exp_cause,
           exp_pin
           ));
    if (commit !== exp_ok) fail("commit pulse does not match the outcome");
    if (exp_ok) begin
      cover_ok[kind]++;
      if (commit_data.target != 3'(target_of(
              kind
          )) || commit_data.rank != step.rank || commit_data.lane_mask != mask ||
              commit_data.win_only)
        fail("commit header differs");
      for (int slot = 0; slot < NUM_LANES; slot++) begin
        if (slot_used(
                kind, mask, slot
            ) && int'(commit_data.code[slot_pin(
                kind, slot
            )]) != exp_final[slot])
          fail($sformatf(
               "slot %0d committed %0d, want %0d",
               slot,
               commit_data.code[slot_pin(
                   kind, slot
               )],
               exp_final[slot]
               ));
      end
    end else begin
      if (exp_cause == CAUSE_PROFILE) cover_profile++;
      else cover_fail[kind]++;
      if (exp_overflow) cover_overflow++;
    end
    @(negedge clk);
    if (done) fail("step done held for more than one cycle");
    if (trial.en) fail("override still on after done");
  endtask

  // STIMULUS
  initial begin
    string unit_name;
    int    kinds[2];
    if (!$value$plusargs("unit=%s", unit_name)) unit_name = "lvl";
    if (unit_name == "gate") begin
      kinds[0] = STEP_GATE;
      kinds[1] = STEP_RD_LAT;
    end else begin
      kinds[0] = STEP_WCK_LVL;
      kinds[1] = STEP_CA_TRAIN;
    end
    foreach (cover_ok[i]) begin
      cover_ok[i]   = 0;
      cover_fail[i] = 0;
    end
    cover_profile  = 0;
    cover_abort    = 0;
    cover_overflow = 0;
    cover_fine     = 0;

    rst_n          = 1'b0;
    step_start     = 1'b0;
    step_abort     = 1'b0;
    point_valid    = 1'b0;
    point          = '0;
    cfg            = '0;
    step           = '0;
    step.kind      = 4'(kinds[0]);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    directed = 0;
    if (unit_name == "gate") begin
      directed = 1;
      run_step(STEP_GATE, 1'b0);
      if (exp_ok || exp_cause !== CAUSE_NO_WINDOW || exp_pin != 0)
        fail("the model does not fail the gate step with edge 200 and offset 906");
      directed = 2;
      run_step(STEP_GATE, 1'b0);
      if (!exp_ok || exp_final[0] != 906)
        fail("the model does not commit 906 for a preamble seen from d_0");
      directed = 0;
    end

    for (int index = 0; index < NUM_STEPS; index++) begin
      run_step(kinds[index%2], $urandom_range(0, 9) == 0);
      // A step of another unit in between must leave both quiet
      if (index % 50 == 25) begin
        step.kind = (unit_name == "gate") ? 4'(STEP_WCK_LVL) : 4'(STEP_GATE);
        repeat (5) @(negedge clk);
      end
    end

    // Enough happened for the checks to mean something
    for (int i = 0; i < 2; i++) begin
      if (cover_ok[kinds[i]] < 20 || cover_fail[kinds[i]] < 3) begin
        errors++;
        $display("TEST FAILED: thin coverage of kind %0d: %0d passed, %0d failed", kinds[i],
                 cover_ok[kinds[i]], cover_fail[kinds[i]]);
      end
    end
    if (cover_profile == 0 || cover_abort == 0 || cover_fine == 0 ||
        (unit_name == "gate" && cover_overflow == 0)) begin
      errors++;
      $display("TEST FAILED: thin coverage: profile %0d abort %0d fine %0d overflow %0d",
               cover_profile, cover_abort, cover_fine, cover_overflow);
    end

    $display("%s: kinds %0d/%0d passed %0d/%0d failed %0d/%0d, profile %0d, aborts %0d, errors %0d",
             unit_name, kinds[0], kinds[1], cover_ok[kinds[0]], cover_ok[kinds[1]],
             cover_fail[kinds[0]], cover_fail[kinds[1]], cover_profile, cover_abort, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
