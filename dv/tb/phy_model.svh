// BEHAVIOURAL PHY MODEL
typedef enum int {
  HOLE_NONE,
  HOLE_INTERMITTENT,  // fails on the first point at each Vref, passes after
  HOLE_PERSISTENT
} hole_e;

typedef struct {
  longint                   due;
  lane_data_t               data;      // as it reaches the block
  lane_data_t               expected;  // as the DRAM sent it
  rank_t                    rank;
  bit                       live;      // controller traffic
  bit                       capture;   // raw capture, not a read burst
  bit                       preamble;
  logic [PINS_PER_LANE-1:0] early;
  logic [PINS_PER_LANE-1:0] late;
} phy_beat_t;

// DQ feedback that a frame leaves for the next raw capture of a lane
typedef struct {
  rank_t      rank;
  lane_data_t data;
} phy_feedback_t;

// One calibration read of a lane as the block sampled it, kept for the
// reference's re-measure and eye replay
typedef struct {
  int rank;
  int lane;
  int entry;  // table entry of the frame
  int vref;
  int code[PINS_PER_LANE];
  bit pass[PINS_PER_LANE];
} lane_sample_t;

// Kinds of timing, for the one place that gives an effective center
typedef enum int {
  TIMING_RD,
  TIMING_WR
} timing_e;

localparam int GATE_WINDOW = 160;  // gate codes from the preamble edge at which reads are gated right
localparam int LATENCY_SLACK = 10;  // read latencies past the true one that still align
localparam int WCK_HALF_PERIOD = 256;  // leveling feedback toggles every half CK

typedef class drift_model;

class phy_model;
  build_t build;
  virtual tb_dut_if vif;
  drift_model edges;  // tracking tests: edge bits from the exact drift

  // HIDDEN EYE
  int center[MAX_RANKS][NUM_PINS];  // true eye center, code units
  int half_width[MAX_RANKS][NUM_PINS];  // half width at the lane's best Vref
  int vref_best[MAX_RANKS][NUM_LANES];
  int vref_slope[MAX_RANKS][NUM_LANES];  // half-width loss per Vref unit, quarter codes
  int drift[MAX_RANKS][NUM_PINS];  // temperature and voltage hook
  int wr_drift[MAX_RANKS][NUM_PINS];

  // HIDDEN WRITE EYE
  int wr_center[MAX_RANKS][NUM_PINS];
  int wr_half_width[MAX_RANKS][NUM_PINS];
  int wvref_best[MAX_RANKS][NUM_LANES];  // DRAM write Vref offset of each byte
  int wvref_slope[MAX_RANKS][NUM_LANES];
  hole_e wr_hole_mode[MAX_RANKS][NUM_PINS];
  int wr_hole_low[MAX_RANKS][NUM_PINS];
  int wr_hole_high[MAX_RANKS][NUM_PINS];
  longint wr_hole_first[MAX_RANKS][NUM_PINS][int];
  bit write_check;  // writes outside the eye are stored corrupted
  bit write_trained[MAX_RANKS][NUM_LANES];  // write code trained on the present write eye

  // HIDDEN CA, WCK, GATE AND LATENCY
  int ca_center[MAX_RANKS][NUM_CHANNELS];
  int ca_half_width[MAX_RANKS][NUM_CHANNELS];
  int wck_skew[MAX_RANKS][NUM_LANES];  // WCK code of the first rising CK sample
  int preamble_edge[MAX_RANKS][NUM_LANES];  // first gate code that sees the preamble
  int read_latency[MAX_RANKS][NUM_LANES];  // core cycles
  bit gate_check;  // a read outside the gate window is corrupted
  bit latency_check;  // a read at the wrong latency is corrupted
  phy_feedback_t feedback[NUM_LANES][$];
  int capture_latency;
  int unsigned captures_returned;
  int jitter;  // edge jitter, codes
  hole_e hole_mode[MAX_RANKS][NUM_PINS];
  int hole_low[MAX_RANKS][NUM_PINS];
  int hole_high[MAX_RANKS][NUM_PINS];
  longint hole_first[MAX_RANKS][NUM_PINS][int];  // first cycle seen at a Vref

  // RETURN PATH
  int latency[NUM_LANES];
  phy_beat_t queue[NUM_LANES][$];
  longint last_due[NUM_LANES];
  int live_outstanding;
  int drop_next_reads;  // beats swallowed, for timeout cases
  int mrr_skew_low;  // MRR answers leave this many cycles off the lane latency, drawn per beat
  int mrr_skew_high;
  bit keep_samples;
  lane_sample_t samples[$];
  longint sample_due[MAX_RANKS];  // last beat of the kept samples of each rank
  bit keep_eye_samples;
  lane_sample_t eye_samples[$];
  int sample_entry;  // entry of the frame being answered

  // STATISTICS
  int unsigned bursts_sampled;
  int unsigned pins_corrupted;

  function new(virtual tb_dut_if vif, build_t build);
    this.vif = vif;
    this.build = build;
    jitter = 0;
    mrr_skew_low = 0;
    mrr_skew_high = 0;
    foreach (latency[lane]) latency[lane] = rand_range(12, 28);
    foreach (drift[rank, pin]) drift[rank][pin] = 0;
    foreach (wr_drift[rank, pin]) wr_drift[rank][pin] = 0;
    foreach (hole_mode[rank, pin]) hole_mode[rank][pin] = HOLE_NONE;
    foreach (wr_hole_mode[rank, pin]) wr_hole_mode[rank][pin] = HOLE_NONE;
    capture_latency = rand_range(6, 14);
    clear_timing();
    flush();
  endfunction

  function void flush();
    foreach (queue[lane]) queue[lane].delete();
    foreach (feedback[lane]) feedback[lane].delete();
    foreach (last_due[lane]) last_due[lane] = 0;
    live_outstanding = 0;
  endfunction

  // Neutral CA, WCK, gate, latency and write timing. Read-eye tests run
  // on it, so untrained reset codes read and write correctly.
  function void clear_timing();
    write_check = 1'b0;
    gate_check = 1'b0;
    latency_check = 1'b0;
    foreach (ca_center[rank, channel]) begin
      ca_center[rank][channel] = 0;
      ca_half_width[rank][channel] = 1023;
    end
    foreach (wck_skew[rank, lane]) begin
      wck_skew[rank][lane] = 0;
      preamble_edge[rank][lane] = 0;
      read_latency[rank][lane] = 0;
      wvref_best[rank][lane] = 64;
      wvref_slope[rank][lane] = 0;
    end
    foreach (wr_center[rank, pin]) begin
      wr_center[rank][pin] = 0;
      wr_half_width[rank][pin] = 2048;
    end
  endfunction

  // Hidden CA, WCK, gate and latency timing, with every edge inside the
  // given sweeps (low and high codes of each)
  function void randomize_timing(int ca_low, int ca_high, int wck_low, int wck_high, int gate_low,
                                 int gate_high, int latency_low, int latency_high);
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        int half = rand_range(24, 40);
        ca_half_width[rank][channel] = half;
        ca_center[rank][channel] = rand_range(ca_low + half + 8, ca_high - half - 8);
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        wck_skew[rank][lane] = rand_range(wck_low, wck_high);
        preamble_edge[rank][lane] = rand_range(gate_low, gate_high);
        read_latency[rank][lane] = rand_range(latency_low, latency_high);
      end
    end
    gate_check = 1'b1;
    latency_check = 1'b1;
  endfunction

  // Hidden write eye per pin around a lane skew, and a write Vref offset per byte
  function void randomize_write_eyes(int code_low, int code_high, int width_low, int width_high,
                                     int vref_low, int vref_high);
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int lane_center = rand_range(code_low + width_high + 4, code_high - width_high - 4);
        wvref_best[rank][lane]  = rand_range(vref_low, vref_high);
        wvref_slope[rank][lane] = rand_range(1, 3);
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          int index = lane * PINS_PER_LANE + pin;
          wr_half_width[rank][index] = rand_range(width_low, width_high);
          wr_center[rank][index] = clamp_int(
              lane_center + rand_range(
                  -6, 6
              ),
              code_low + wr_half_width[rank][index] + 2,
              code_high - wr_half_width[rank][index] - 2
          );
          wr_hole_mode[rank][index] = HOLE_NONE;
        end
      end
    end
    foreach (wr_hole_first[rank, pin]) wr_hole_first[rank][pin].delete();
    foreach (write_trained[rank, lane]) write_trained[rank][lane] = 1'b0;
    write_check = 1'b1;
  endfunction

  // Controller writes need a trained write code on both lanes of the
  // channel once the write eyes are hidden
  function bit writable(int rank, int channel);
    return !write_check || (write_trained[rank][2*channel] && write_trained[rank][2*channel+1]);
  endfunction

  function void set_write_hole(int rank, int pin, hole_e mode, int low, int high);
    wr_hole_mode[rank][pin] = mode;
    wr_hole_low[rank][pin]  = low;
    wr_hole_high[rank][pin] = high;
    wr_hole_first[rank][pin].delete();
  endfunction

  // EFFECTIVE CENTER
  // The one place where a pin's eye center is found, drift included
  function int center_of(timing_e kind, int rank, int pin);
    if (kind == TIMING_WR) return wr_center[rank][pin] + wr_drift[rank][pin];
    return center[rank][pin] + drift[rank][pin];
  endfunction

  // Random eye per pin around a lane skew, inside [low, high] of the sweep
  function void randomize_eyes(int code_low, int code_high, int width_low, int width_high,
                               int vref_low, int vref_high);
    for (int rank = 0; rank < MAX_RANKS; rank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int lane_center = rand_range(code_low + width_high + 4, code_high - width_high - 4);
        vref_best[rank][lane]  = rand_range(vref_low, vref_high);
        vref_slope[rank][lane] = rand_range(1, 3);
        for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
          int index = lane * PINS_PER_LANE + pin;
          half_width[rank][index] = rand_range(width_low, width_high);
          center[rank][index] = clamp_int(
              lane_center + rand_range(
                  -6, 6
              ),
              code_low + half_width[rank][index] + 2,
              code_high - half_width[rank][index] - 2
          );
          hole_mode[rank][index] = HOLE_NONE;
        end
      end
    end
    foreach (hole_first[rank, pin]) hole_first[rank][pin].delete();
  endfunction

  // A static skew change of one lane, which the oscillators do not see
  function void shift_lane(int rank, int lane, int steps);
    for (int pin = lane * PINS_PER_LANE; pin < (lane + 1) * PINS_PER_LANE; pin++)
    center[rank][pin] += steps;
  endfunction

  function void set_hole(int rank, int pin, hole_e mode, int low, int high);
    hole_mode[rank][pin] = mode;
    hole_low[rank][pin]  = low;
    hole_high[rank][pin] = high;
    hole_first[rank][pin].delete();
  endfunction

  // EYE
  function int width_at(int rank, int pin, int vref);
    int lane = pin / PINS_PER_LANE;
    return half_width[rank][pin] - (abs_int(
        vref - vref_best[rank][lane]
    ) * vref_slope[rank][lane]) / 4;
  endfunction

  function int left_edge(int rank, int pin, int vref);
    return center_of(TIMING_RD, rank, pin) - width_at(rank, pin, vref);
  endfunction

  function int right_edge(int rank, int pin, int vref);
    return center_of(TIMING_RD, rank, pin) + width_at(rank, pin, vref);
  endfunction

  // WRITE EYE
  function int write_width_at(int rank, int pin, int vref);
    int lane = pin / PINS_PER_LANE;
    return wr_half_width[rank][pin] - (abs_int(
        vref - wvref_best[rank][lane]
    ) * wvref_slope[rank][lane]) / 4;
  endfunction

  function bit write_nominal_pass(int rank, int pin, int code, int vref);
    int width = write_width_at(rank, pin, vref);
    int middle = center_of(TIMING_WR, rank, pin);
    if (width < 0 || code < middle - width || code > middle + width) return 1'b0;
    if (wr_hole_mode[rank][pin] == HOLE_PERSISTENT && code >= wr_hole_low[rank][pin]
        && code <= wr_hole_high[rank][pin])
      return 1'b0;
    return 1'b1;
  endfunction

  function bit write_sample_pass(longint cycle, int rank, int pin, int code, int vref);
    int width = write_width_at(rank, pin, vref);
    int middle = center_of(TIMING_WR, rank, pin);
    if (!write_check) return 1'b1;
    if (width < 0) return 1'b0;
    if (code < middle - width + int'($urandom_range(
            0, jitter
        )) || code > middle + width - int'($urandom_range(
            0, jitter
        )))
      return 1'b0;
    if (wr_hole_mode[rank][pin] != HOLE_NONE && code >= wr_hole_low[rank][pin]
        && code <= wr_hole_high[rank][pin]) begin
      if (wr_hole_mode[rank][pin] == HOLE_PERSISTENT) return 1'b0;
      if (!wr_hole_first[rank][pin].exists(vref)) wr_hole_first[rank][pin][vref] = cycle;
      if (cycle - wr_hole_first[rank][pin][vref] < 16) return 1'b0;
    end
    return 1'b1;
  endfunction

  // One written burst of a lane as the DRAM samples it
  function lane_data_t write_sample(longint cycle, int rank, int lane, lane_data_t sent, int vref);
    lane_data_t data = sent;
    for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
      int index = lane * PINS_PER_LANE + pin;
      if (!write_sample_pass(
              cycle, rank, index, vif.wr_code[rank][index], vref
          ) && !static_pin(
              sent, pin
          )) begin
        logic [UI_PER_CYCLE-1:0] flips = UI_PER_CYCLE'($urandom);
        if (flips == '0) flips[$urandom_range(0, UI_PER_CYCLE-1)] = 1'b1;
        for (int ui = 0; ui < UI_PER_CYCLE; ui++) data[ui*PINS_PER_LANE+pin] ^= flips[ui];
      end
    end
    return data;
  endfunction

  // A pin that holds one level for the whole burst is sampled right at any
  // code, so read latency can be found before the read eye is trained.
  static function bit static_pin(lane_data_t data, int pin);
    for (int ui = 1; ui < UI_PER_CYCLE; ui++) begin
      if (data[ui*PINS_PER_LANE+pin] != data[pin]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // CA, WCK, GATE AND LATENCY
  function bit ca_nominal_pass(int rank, int channel, int code);
    return abs_int(code - ca_center[rank][channel]) <= ca_half_width[rank][channel];
  endfunction

  function bit ca_sample_pass(int rank, int channel, int code);
    int offset = abs_int(code - ca_center[rank][channel]);
    return offset <= ca_half_width[rank][channel] - int'($urandom_range(0, jitter));
  endfunction

  // CK level that WCK samples at a code, jitter free
  function bit wck_nominal_level(int rank, int lane, int code);
    int phase = code - wck_skew[rank][lane];
    phase = ((phase % (2 * WCK_HALF_PERIOD)) + 2 * WCK_HALF_PERIOD) % (2 * WCK_HALF_PERIOD);
    return phase < WCK_HALF_PERIOD;
  endfunction

  function bit wck_sample_level(int rank, int lane, int code);
    return wck_nominal_level(rank, lane, code + rand_range(-jitter, jitter));
  endfunction

  function bit preamble_nominal(int rank, int lane, int code);
    return code >= preamble_edge[rank][lane] && code < preamble_edge[rank][lane] + GATE_WINDOW;
  endfunction

  function bit preamble_sample(int rank, int lane, int code);
    return preamble_nominal(rank, lane, code + rand_range(-jitter, jitter));
  endfunction

  function bit latency_aligned(int rank, int lane, int latency);
    return latency >= read_latency[rank][lane]
        && latency < read_latency[rank][lane] + LATENCY_SLACK;
  endfunction

  // RAW CAPTURE
  // A CA-training echo: DQn of UI 4g to 4g+3 carries frame bit 7g + n as
  // the DRAM sampled it, DQ7 and DMI are driven low
  function void echo_frame(int rank, int channel, ca_frame_t frame);
    ca_frame_t sampled = frame;
    if (!ca_sample_pass(rank, channel, vif.ca_code[rank][channel])) begin
      ca_frame_t flips = ca_frame_t'({$urandom, $urandom});
      if (flips == '0) flips[$urandom_range(0, CA_FRAME_W-1)] = 1'b1;
      sampled ^= flips;
    end
    for (int side = 0; side < 2; side++) begin
      phy_feedback_t item;
      item.rank = rank_t'(rank);
      item.data = '0;
      for (int group = 0; group < 4; group++) begin
        for (int ui = 4 * group; ui < 4 * group + 4; ui++) begin
          for (int dq = 0; dq < 7; dq++) item.data[ui*PINS_PER_LANE+dq] = sampled[7*group+dq];
        end
      end
      feedback[2*channel+side].push_back(item);
    end
  endfunction

  // A leveling sample: every pin of the lane shows the sampled CK level in every UI
  function void level_sample(int rank, int channel);
    for (int side = 0; side < 2; side++) begin
      int lane = 2 * channel + side;
      phy_feedback_t item;
      bit level = wck_sample_level(rank, lane, vif.wck_code[rank][lane]);
      item.rank = rank_t'(rank);
      item.data = level ? '1 : '0;
      feedback[lane].push_back(item);
    end
  endfunction

  // One raw-capture request. Without feedback waiting the DQ pins are idle.
  function void raw_capture(longint cycle, int lane);
    phy_beat_t beat;
    if (feedback[lane].size() != 0) begin
      phy_feedback_t item = feedback[lane].pop_front();
      beat.data = item.data;
      beat.rank = item.rank;
    end else begin
      beat.data = '0;
      beat.rank = '0;
    end
    beat.expected = beat.data;
    beat.live = 1'b0;
    beat.capture = 1'b1;
    beat.preamble = 1'b0;
    beat.early = '0;
    beat.late = '0;
    beat.due = max_longint(cycle + capture_latency, last_due[lane] + 1);
    last_due[lane] = beat.due;
    captures_returned++;
    queue[lane].push_back(beat);
  endfunction

  // Jitter-free pass, with an intermittent hole counted as passing
  function bit nominal_pass(int rank, int pin, int code, int vref);
    if (width_at(rank, pin, vref) < 0) return 1'b0;
    if (code < left_edge(rank, pin, vref) || code > right_edge(rank, pin, vref)) return 1'b0;
    if (hole_mode[rank][pin] == HOLE_PERSISTENT && code >= hole_low[rank][pin]
        && code <= hole_high[rank][pin])
      return 1'b0;
    return 1'b1;
  endfunction

  // One sampled burst on one pin
  function bit sample_pass(longint cycle, int rank, int pin, int code, int vref);
    int left = left_edge(rank, pin, vref) + int'($urandom_range(0, jitter));
    int right = right_edge(rank, pin, vref) - int'($urandom_range(0, jitter));
    if (width_at(rank, pin, vref) < 0) return 1'b0;
    if (code < left || code > right) return 1'b0;
    if (hole_mode[rank][pin] != HOLE_NONE && code >= hole_low[rank][pin]
        && code <= hole_high[rank][pin]) begin
      if (hole_mode[rank][pin] == HOLE_PERSISTENT) return 1'b0;
      if (!hole_first[rank][pin].exists(vref)) hole_first[rank][pin][vref] = cycle;
      // bursts of one point are back to back, points are far apart
      if (cycle - hole_first[rank][pin][vref] < 16) return 1'b0;
    end
    return 1'b1;
  endfunction

  // BURSTS
  // A read burst of one rank on one channel, sampled at the codes the
  // block applies in this cycle
  function void burst(longint cycle, int rank, int channel, dram_reply_t reply, bit live);
    for (int side = 0; side < 2; side++) begin
      int lane = 2 * channel + side;
      phy_beat_t beat;
      bit kept;
      int gate = vif.gate_code[rank][lane];
      int read_lat = vif.rd_lat[rank][lane];
      bit gated = !gate_check || (gate >= preamble_edge[rank][lane]
                                  && gate < preamble_edge[rank][lane] + GATE_WINDOW);
      bit aligned = !latency_check || latency_aligned(rank, lane, read_lat);
      beat.expected = (reply.kind == DRAM_READ) ? reply.intended[side] : reply.data[side];
      beat.data = reply.data[side];
      beat.rank = rank_t'(rank);
      beat.live = live;
      beat.capture = 1'b0;
      // The preamble detect follows the gate code even when the read data is not gated
      beat.preamble = preamble_sample(rank, lane, gate);
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        int index = lane * PINS_PER_LANE + pin;
        int code = vif.rd_code[rank][index];
        int vref = vif.rd_vref[rank][lane];
        int offset = code - center_of(TIMING_RD, rank, index);
        int noise = rand_range(-jitter, jitter);
        if (reply.kind != DRAM_MRR && !static_pin(
                reply.data[side], pin
            ) && !sample_pass(
                cycle, rank, index, code, vref
            )) begin
          logic [UI_PER_CYCLE-1:0] flips = UI_PER_CYCLE'($urandom);
          if (flips == '0) flips[$urandom_range(0, UI_PER_CYCLE-1)] = 1'b1;
          for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
            beat.data[ui*PINS_PER_LANE+pin] ^= flips[ui];
          end
          pins_corrupted++;
        end
        if (edges != null) begin
          edges.edge_bits(rank, index, code, beat.early[pin], beat.late[pin]);
        end else begin
          beat.early[pin] = (offset + noise) < 0;
          beat.late[pin]  = (offset + noise) > 0;
        end
      end

      // A read outside the gate or at the wrong latency brings the wrong UI
      if (!gated || !aligned) begin
        beat.data = {
          beat.data[LANE_BITS-PINS_PER_LANE-1:0], ~beat.data[LANE_BITS-1-:PINS_PER_LANE]
        };
        if (beat.data == beat.expected) beat.data = ~beat.expected;
      end
      kept = 1'b0;
      if (!live && reply.kind == DRAM_RDC && (keep_samples || keep_eye_samples)) begin
        lane_sample_t sample = sample_of(rank, lane, beat);
        kept = keep_samples;
        if (keep_samples) samples.push_back(sample);
        if (keep_eye_samples) eye_samples.push_back(sample);
      end
      bursts_sampled++;
      if (drop_next_reads > 0 && !live) begin
        if (side == 1) drop_next_reads--;
        continue;
      end
      // beats of a lane stay in command order whatever the skew
      beat.due = cycle + latency[lane];
      if (reply.kind == DRAM_MRR) beat.due += rand_range(mrr_skew_low, mrr_skew_high);
      beat.due = max_longint(beat.due, last_due[lane] + 1);
      last_due[lane] = beat.due;
      if (kept) sample_due[rank] = max_longint(sample_due[rank], beat.due);
      if (live) live_outstanding++;
      queue[lane].push_back(beat);
    end
  endfunction

  // A pin passes a burst when none of its UI differs from the pattern
  function lane_sample_t sample_of(int rank, int lane, phy_beat_t beat);
    lane_sample_t sample;
    sample.rank = rank;
    sample.lane = lane;
    sample.entry = sample_entry;
    sample.vref = vif.rd_vref[rank][lane];
    for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
      sample.code[pin] = vif.rd_code[rank][lane*PINS_PER_LANE+pin];
      sample.pass[pin] = 1'b1;
      for (int ui = 0; ui < UI_PER_CYCLE; ui++)
      if (beat.data[ui*PINS_PER_LANE+pin] !== beat.expected[ui*PINS_PER_LANE+pin])
        sample.pass[pin] = 1'b0;
    end
    return sample;
  endfunction

  static function longint max_longint(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  // Drive the read-data pins for this cycle. Returns the live beats that
  // leave now so the scoreboard can check them.
  function void drive(longint cycle, ref phy_beat_t leaving[NUM_LANES],
                      ref bit [NUM_LANES-1:0] valid);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      valid[lane] = 1'b0;
      vif.rd_valid[lane] = 1'b0;
      vif.rd_capture[lane] = 1'b0;
      vif.preamble[lane] = 1'b0;
      if (queue[lane].size() != 0 && queue[lane][0].due <= cycle) begin
        phy_beat_t beat = queue[lane].pop_front();
        vif.rd_data[lane] = beat.data;
        vif.rd_valid[lane] = 1'b1;
        vif.rd_rank[lane] = beat.rank;
        vif.rd_early[lane] = beat.early;
        vif.rd_late[lane] = beat.late;
        vif.rd_capture[lane] = beat.capture;
        vif.preamble[lane] = beat.preamble;
        leaving[lane] = beat;
        valid[lane] = 1'b1;
        if (beat.live) live_outstanding--;
      end
    end
  endfunction

  function void idle_pins();
    vif.rd_valid = '0;
    vif.rd_capture = '0;
    vif.preamble = '0;
    vif.rd_rank = '0;
    vif.rd_early = '0;
    vif.rd_late = '0;
    vif.rd_data = '0;
  endfunction
endclass
