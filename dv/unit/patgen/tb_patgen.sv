// Unit testbench of the pattern generator against a serial reference model.
module tb_patgen;
  import thn_pkg::*;

  localparam int NUM_TRIALS = 160;
  localparam int DQ_PINS = PINS_PER_LANE - 1;
  localparam int DMI_PIN = PINS_PER_LANE - 1;

  // ADDRESS PATTERN
  // Frame k: bit 7g + n is 1 when n = (k + g) mod 7, inverted on odd groups g.
  function automatic ca_frame_t address_frame(int k);
    ca_frame_t frame;
    for (int g = 0; g < 4; g++) begin
      for (int n = 0; n < 7; n++) frame[7*g+n] = (n == (k + g) % 7) ^ (g % 2 == 1);
    end
    return frame;
  endfunction

  // The DRAM echoes CA bit n of group g on DQn in UI 4g to 4g+3
  function automatic lane_data_t address_echo(ca_frame_t frame);
    lane_data_t data;
    data = '0;
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      for (int n = 0; n < 7; n++) data[ui*PINS_PER_LANE+n] = frame[7*(ui/4)+n];
    end
    return data;
  endfunction

  // SERIAL LFSR
  // Kept as an integer shifted one output at a time, unlike the matrix form
  // of the design.
  class lfsr_model;
    int unsigned length;
    int unsigned tap;
    longint unsigned state;

    function void load(int unsigned length_in, int unsigned tap_in, longint unsigned seed);
      length = length_in;
      tap    = tap_in;
      state  = seed & ((64'd1 << length) - 1);
      if (state == 0) state = 1;
    endfunction

    function bit next_bit();
      bit out;
      bit feedback;
      out      = bit'(state >> (length - 1));
      feedback = out ^ bit'(state >> (tap - 1));
      state    = ((state << 1) | longint'(feedback)) & ((64'd1 << length) - 1);
      return out;
    endfunction
  endclass

  // ONE GENERATOR OF ONE LANE
  class gen_model;
    int              lane;
    lfsr_model       lfsr;
    int              beat;
    logic      [3:0] pattern;
    bit              address;

    function new(int lane_in);
      lane = lane_in;
      lfsr = new();
    endfunction

    function void restart(logic [3:0] pattern_in, bit address_in, cfg_t cfg);
      pattern = pattern_in;
      address = address_in;
      beat    = 0;
      case (pattern)
        PAT_PRBS7:  lfsr.load(7, 6, longint'(cfg.prbs_seed[lane]));
        PAT_PRBS15: lfsr.load(15, 14, longint'(cfg.prbs_seed[lane]));
        PAT_PRBS23: lfsr.load(23, 18, longint'(cfg.prbs_seed[lane]));
        PAT_PRBS31: lfsr.load(31, 28, longint'(cfg.prbs_seed[lane]));
        default:    lfsr.load(31, 28, 1);
      endcase
    endfunction

    // Returns the encoded beat and moves on by one beat
    function lane_data_t next_beat(cfg_t cfg);
      bit         grid [UI_PER_CYCLE][PINS_PER_LANE];
      lane_data_t data;
      int         ones;
      bit         prbs;
      if (address) begin
        data = address_echo(address_frame(beat % 16));
        beat++;
        return data;
      end
      prbs = pattern inside {PAT_PRBS7, PAT_PRBS15, PAT_PRBS23, PAT_PRBS31};

      for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          case (pattern)
            PAT_RDC:   grid[ui][pin] = cfg.rdc_pattern[ui] ^ cfg.rdc_invert[pin];
            PAT_FIXED: grid[ui][pin] = cfg.fixed_pattern[ui] ^ cfg.fixed_invert[pin];
            PAT_WALK1: grid[ui][pin] = (ui == (beat + pin) % 16);
            PAT_WALK0: grid[ui][pin] = (ui != (beat + pin) % 16);
            default:   grid[ui][pin] = 1'b0;
          endcase
        end
      end
      if (prbs) begin
        for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
          for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
            grid[ui][pin] = lfsr.next_bit();
          end
        end
      end

      if (pattern inside {PAT_PRBS7, PAT_PRBS15, PAT_PRBS23, PAT_PRBS31, PAT_WALK1,
                          PAT_WALK0, PAT_FIXED}) begin
        for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
          if (cfg.dmi_mode == 2'd1) begin
            ones = 0;
            for (int pin = 0; pin < DQ_PINS; pin++) ones += int'(grid[ui][pin]);
            grid[ui][DMI_PIN] = ones >= 5;
            if (ones >= 5) begin
              for (int pin = 0; pin < DQ_PINS; pin++) grid[ui][pin] = !grid[ui][pin];
            end
          end else if (cfg.dmi_mode == 2'd2) begin
            grid[ui][DMI_PIN] = cfg.dm_pattern[ui];
          end
        end
      end

      for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          data[ui*PINS_PER_LANE+pin] = grid[ui][pin];
        end
      end
      beat++;
      return data;
    endfunction

    function lane_data_t mask(cfg_t cfg);
      lane_data_t bits;
      for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          if (address) begin
            bits[ui*PINS_PER_LANE+pin] = pin < 7;
          end else if (pattern == PAT_RDC) begin
            bits[ui*PINS_PER_LANE+pin] = 1'b1;
          end else if (pattern > PAT_FIXED) begin
            bits[ui*PINS_PER_LANE+pin] = 1'b0;
          end else if (cfg.dmi_mode == 2'd2) begin
            bits[ui*PINS_PER_LANE+pin] = !cfg.dm_pattern[ui] && pin != DMI_PIN;
          end else begin
            bits[ui*PINS_PER_LANE+pin] = 1'b1;
          end
        end
      end
      return bits;
    endfunction
  endclass

  // DUT
  logic                          clk;
  logic                          rst_n;
  cfg_t                          cfg;
  step_t                         step;
  logic                          step_start;
  logic                          point_start;
  logic                          ca_next;
  ca_frame_t  [NUM_CHANNELS-1:0] ca_frame;
  lane_mask_t                    wr_burst;
  lane_mask_t                    rd_valid;
  lane_mask_t                    rd_capture;
  lane_data_t [   NUM_LANES-1:0] wr_data;
  lane_mask_t                    wr_en;
  lane_data_t [   NUM_LANES-1:0] exp_data;
  lane_data_t [   NUM_LANES-1:0] exp_mask;

  thn_patgen u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_step       (step),
      .i_step_start (step_start),
      .i_point_start(point_start),
      .i_wr_burst   (wr_burst),
      .i_rd_valid   (rd_valid),
      .i_rd_capture (rd_capture),
      .i_ca_next    (ca_next),
      .o_ca_frame   (ca_frame),
      .o_wr_data    (wr_data),
      .o_wr_en      (wr_en),
      .o_exp_data   (exp_data),
      .o_exp_mask   (exp_mask)
  );

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end
  always #5 clk = ~clk;

  // CHECKING STATE
  gen_model                   wr_gen        [NUM_LANES];
  gen_model                   exp_gen       [NUM_LANES];
  lane_mask_t                 want_wr_en;
  lane_mask_t                 want_exp;
  lane_data_t [NUM_LANES-1:0] want_wr_data;
  lane_data_t [NUM_LANES-1:0] want_exp_data;
  lane_data_t [NUM_LANES-1:0] want_exp_mask;
  int                         errors;
  int                         checks;
  int                         beats_seen    [       16] [4];
  int                         frame_index;
  int                         frames_seen   [       16];
  int                         capture_beats [        2];

  function automatic logic [30:0] random_seed(int width);
    logic [30:0] seed;
    seed = 31'($urandom);
    case ($urandom_range(
        0, 5
    ))
      0: seed = '0;
      1: seed = seed & ~31'((64'd1 << width) - 1);  // zero after masking
      2: seed = 31'(1);
      default: ;
    endcase
    return seed;
  endfunction

  task automatic randomize_cfg(int dmi_mode);
    logic [$bits(cfg_t)-1:0] bits;
    for (int i = 0; i < $bits(cfg_t); i++) bits[i] = 1'($urandom);
    cfg = cfg_t'(bits);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cfg.prbs_seed[lane] = random_seed(7 + 8 * $urandom_range(0, 3));
    end
    cfg.dmi_mode = 2'(dmi_mode);
    if ($urandom_range(0, 3) == 0) cfg.fixed_pattern = 16'h00FF;
    if ($urandom_range(0, 3) == 0) cfg.dm_pattern = 16'h0000;
  endtask

  task automatic check_outputs();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      checks++;
      if (ca_frame[channel] !== address_frame(frame_index)) begin
        errors++;
        $display("TEST FAILED: channel %0d CA frame %h, want frame %0d %h at %0t", channel,
                 ca_frame[channel], frame_index, address_frame(frame_index), $time);
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      checks++;
      if (wr_en[lane] !== want_wr_en[lane]) begin
        errors++;
        $display("TEST FAILED: lane %0d o_wr_en %b, want %b at %0t", lane, wr_en[lane],
                 want_wr_en[lane], $time);
      end
      if (want_wr_en[lane] && wr_data[lane] !== want_wr_data[lane]) begin
        errors++;
        $display("TEST FAILED: lane %0d write beat %h, want %h at %0t", lane, wr_data[lane],
                 want_wr_data[lane], $time);
      end
      if (want_exp[lane] && (exp_data[lane] !== want_exp_data[lane] ||
                             exp_mask[lane] !== want_exp_mask[lane])) begin
        errors++;
        $display("TEST FAILED: lane %0d expected beat %h mask %h, want %h mask %h at %0t", lane,
                 exp_data[lane], exp_mask[lane], want_exp_data[lane], want_exp_mask[lane], $time);
      end
    end
  endtask

  // Drives one cycle and predicts what the outputs show after its edge
  task automatic cycle(bit start, lane_mask_t wr, lane_mask_t rd, lane_mask_t capture,
                       bit new_step = 1'b0, bit next_frame = 1'b0);
    bit address;
    bit capture_step;
    int last_burst;
    @(negedge clk);
    check_outputs();
    address      = step.kind == STEP_CA_TRAIN;
    capture_step = address || step.kind == STEP_WCK_LVL;
    point_start  = start;
    step_start   = new_step;
    ca_next      = next_frame;
    wr_burst     = wr;
    rd_valid     = rd;
    rd_capture   = capture;
    if (start) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        wr_gen[lane].restart(step.pattern, 1'b0, cfg);
        exp_gen[lane].restart(step.pattern, address, cfg);
      end
    end

    // Frame count of the next CA burst
    last_burst = (step.bursts == 0) ? 0 : int'(step.bursts) - 1;
    if (address && next_frame && !new_step) frames_seen[frame_index]++;
    if (new_step || !address) frame_index = 0;
    else if (next_frame) frame_index = (frame_index == last_burst) ? 0 : (frame_index + 1) % 16;

    want_wr_en = wr;
    want_exp   = rd & (capture_step ? capture : ~capture);
    if (capture_step) capture_beats[address] += $countones(want_exp);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (wr[lane]) begin
        want_wr_data[lane] = wr_gen[lane].next_beat(cfg);
        if (address) want_wr_data[lane] = '0;
      end
      if (want_exp[lane]) begin
        want_exp_mask[lane] = exp_gen[lane].mask(cfg);
        want_exp_data[lane] = exp_gen[lane].next_beat(cfg);
        if (!address) beats_seen[step.pattern][cfg.dmi_mode]++;
      end
    end
  endtask

  task automatic reset_dut(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) begin
      point_start = 1'($urandom);
      wr_burst    = lane_mask_t'($urandom);
      rd_valid    = lane_mask_t'($urandom);
      rd_capture  = lane_mask_t'($urandom);
      step_start  = 1'($urandom);
      ca_next     = 1'($urandom);
      @(negedge clk);
      if (wr_en !== '0) begin
        errors++;
        $display("TEST FAILED: o_wr_en %b during reset at %0t", wr_en, $time);
      end
    end
    rst_n       = 1'b1;
    frame_index = 0;
    step_start  = 1'b0;
    ca_next     = 1'b0;
    point_start = 1'b0;
    wr_burst    = '0;
    rd_valid    = '0;
    rd_capture  = '0;
    want_wr_en  = '0;
    want_exp    = '0;
  endtask

  // STIMULUS
  initial begin
    logic       [3:0] pattern;
    int               dmi_mode;
    int               length;
    int               wr_density;
    int               rd_density;
    lane_mask_t       wr;
    lane_mask_t       rd;
    lane_mask_t       capture;
    bit               start;
    bit               capture_step;

    errors = 0;
    checks = 0;
    foreach (beats_seen[i, j]) beats_seen[i][j] = 0;
    foreach (frames_seen[i]) frames_seen[i] = 0;
    capture_beats = '{0, 0};
    frame_index   = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      wr_gen[lane]  = new(lane);
      exp_gen[lane] = new(lane);
    end
    step = '0;
    randomize_cfg(0);
    reset_dut(4);

    for (int trial = 0; trial < NUM_TRIALS; trial++) begin
      // Every pattern code, including undefined ones, meets every DMI mode
      pattern  = (trial % 10 == 9) ? 4'($urandom_range(9, 15)) : 4'(trial % 10);
      dmi_mode = (trial / 10) % 4;
      randomize_cfg(dmi_mode);
      step         = step_t'({$urandom, $urandom});
      step.pattern = pattern;
      // Read and write steps, then CA training, then WCK leveling, then reads again
      case (trial / 40)
        1: begin
          step.kind = STEP_CA_TRAIN;
          if (trial % 5 == 0) step.bursts = 4'd15;
        end
        2: step.kind = STEP_WCK_LVL;
        default: step.kind = 4'($urandom_range(0, 1)) ? STEP_RD_EYE : STEP_WR_EYE;
      endcase
      capture_step = step.kind inside {STEP_CA_TRAIN, STEP_WCK_LVL};
      wr_density   = $urandom_range(1, 8);
      rd_density   = $urandom_range(1, 8);
      length       = $urandom_range(40, 160);

      if (trial % 7 == 3) reset_dut($urandom_range(1, 3));

      // The step starts a cycle ahead of its first point, as in thn_seq
      cycle(1'b0, '0, '0, '0, 1'b1);

      // First point, sometimes with beats in the same cycle as the start
      start = 1'b1;
      for (int i = 0; i < length; i++) begin
        wr      = '0;
        rd      = '0;
        capture = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          wr[lane] = $urandom_range(0, 9) < wr_density;
          rd[lane] = $urandom_range(0, 9) < rd_density;
          capture[lane] = rd[lane] &&
              (capture_step ? $urandom_range(0, 9) < 8 : $urandom_range(0, 9) == 0);
        end
        if (i == 0 && $urandom_range(0, 1) == 0) begin
          wr = '0;
          rd = '0;
        end
        cycle(start, wr, rd, capture, (i == 0 && $urandom_range(0, 1) == 0) || $urandom_range(0, 99
              ) == 0, $urandom_range(0, 2) == 0);
        start = $urandom_range(0, 49) == 0;
      end
      cycle(1'b0, '0, '0, '0);
      cycle(1'b0, '0, '0, '0);
    end
    @(negedge clk);
    check_outputs();

    // Coverage of the address frames and capture beats
    for (int k = 0; k < 15; k++) begin
      if (frames_seen[k] == 0) begin
        errors++;
        $display("TEST FAILED: address frame %0d was never sent", k);
      end
    end
    if (capture_beats[0] == 0 || capture_beats[1] == 0) begin
      errors++;
      $display("TEST FAILED: capture beats not checked in both capture steps");
    end

    // Coverage of the pattern and DMI space
    for (int p = 0; p <= PAT_ADDRESS; p++) begin
      for (int mode = 0; mode < 4; mode++) begin
        if (beats_seen[p][mode] == 0) begin
          errors++;
          $display("TEST FAILED: pattern %0d with DMI mode %0d was never checked", p, mode);
        end
      end
    end

    $display("patgen: %0d lane checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
