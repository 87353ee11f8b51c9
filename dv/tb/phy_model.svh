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
  logic [PINS_PER_LANE-1:0] early;
  logic [PINS_PER_LANE-1:0] late;
} phy_beat_t;

class phy_model;
  build_t build;
  virtual tb_dut_if vif;

  // HIDDEN EYE
  int center[MAX_RANKS][NUM_PINS];  // true eye center, code units
  int half_width[MAX_RANKS][NUM_PINS];  // half width at the lane's best Vref
  int vref_best[MAX_RANKS][NUM_LANES];
  int vref_slope[MAX_RANKS][NUM_LANES];  // half-width loss per Vref unit, quarter codes
  int drift[MAX_RANKS][NUM_PINS];  // temperature and voltage hook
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

  // STATISTICS
  int unsigned bursts_sampled;
  int unsigned pins_corrupted;

  function new(virtual tb_dut_if vif, build_t build);
    this.vif = vif;
    this.build = build;
    jitter = 0;
    foreach (latency[lane]) latency[lane] = rand_range(12, 28);
    foreach (drift[rank, pin]) drift[rank][pin] = 0;
    foreach (hole_mode[rank, pin]) hole_mode[rank][pin] = HOLE_NONE;
    flush();
  endfunction

  function void flush();
    foreach (queue[lane]) queue[lane].delete();
    foreach (last_due[lane]) last_due[lane] = 0;
    live_outstanding = 0;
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
    return center[rank][pin] + drift[rank][pin] - width_at(rank, pin, vref);
  endfunction

  function int right_edge(int rank, int pin, int vref);
    return center[rank][pin] + drift[rank][pin] + width_at(rank, pin, vref);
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
      beat.expected = reply.data[side];
      beat.data = reply.data[side];
      beat.rank = rank_t'(rank);
      beat.live = live;
      for (int pin = 0; pin < PINS_PER_LANE; pin++) begin
        int index = lane * PINS_PER_LANE + pin;
        int code = vif.rd_code[rank][index];
        int vref = vif.rd_vref[rank][lane];
        int offset = code - (center[rank][index] + drift[rank][index]);
        int noise = rand_range(-jitter, jitter);
        if (reply.kind != DRAM_MRR && !sample_pass(cycle, rank, index, code, vref)) begin
          logic [UI_PER_CYCLE-1:0] flips = UI_PER_CYCLE'($urandom);
          if (flips == '0) flips[$urandom_range(0, UI_PER_CYCLE-1)] = 1'b1;
          for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
            beat.data[ui*PINS_PER_LANE+pin] ^= flips[ui];
          end
          pins_corrupted++;
        end
        beat.early[pin] = (offset + noise) < 0;
        beat.late[pin]  = (offset + noise) > 0;
      end
      bursts_sampled++;
      if (drop_next_reads > 0 && !live) begin
        if (side == 1) drop_next_reads--;
        continue;
      end
      beat.due = max_longint(cycle + latency[lane], last_due[lane] + 1);
      last_due[lane] = beat.due;
      if (live) live_outstanding++;
      queue[lane].push_back(beat);
    end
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
      vif.preamble[lane] = 1'b0;
      if (queue[lane].size() != 0 && queue[lane][0].due <= cycle) begin
        phy_beat_t beat = queue[lane].pop_front();
        vif.rd_data[lane] = beat.data;
        vif.rd_valid[lane] = 1'b1;
        vif.rd_rank[lane] = beat.rank;
        vif.rd_early[lane] = beat.early;
        vif.rd_late[lane] = beat.late;
        vif.preamble[lane] = 1'b1;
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
