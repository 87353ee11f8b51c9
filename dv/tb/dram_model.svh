// DRAM RANK MODEL
typedef enum int {
  DRAM_NONE,
  DRAM_READ,   // RD, data from the array or from a write
  DRAM_RDC,    // read DQ calibration pattern
  DRAM_MRR,
  DRAM_WRITE,  // WR, data follows on the write-data port
  DRAM_ECHO,   // command-bus training, the frame comes back on DQ
  DRAM_LEVEL,  // WCK leveling sample
  DRAM_WFF     // write-training FIFO, data follows on the write-data port
} dram_reply_e;

typedef struct {
  dram_reply_e kind;
  lane_data_t  data[2];      // even and odd lane of the channel
  lane_data_t  intended[2];  // what the last writer sent, for live checks
  int          bank;
  int          column;
  ca_frame_t   frame;
} dram_reply_t;

typedef class drift_model;

class dram_rank;
  int rank;
  drift_model oscillators;  // tracking tests: answers the oscillator start
  logic [7:0] mode_reg[NUM_CHANNELS][LP5X_NUM_MR];
  lane_data_t stored[longint];  // as the DRAM sampled it
  lane_data_t intended[longint];  // as the writer sent it
  lane_data_t fifo[NUM_CHANNELS][2][$];  // write-training FIFO, as sampled
  int unsigned fifo_underruns;
  bit fifo_writing[NUM_CHANNELS];  // the last command of the channel was WFF
  int unsigned protocol_errors;
  int unsigned commands_seen;

  function new(int rank);
    this.rank = rank;
    power_up();
  endfunction

  function void power_up();
    foreach (mode_reg[channel, address]) mode_reg[channel][address] = 8'h00;
    foreach (mode_reg[channel]) begin
      mode_reg[channel][LP5X_MR_VENDOR]   = 8'(8'hA0 + 16 * rank + channel);
      mode_reg[channel][LP5X_MR_WVREF_LO] = 8'h50;
      mode_reg[channel][LP5X_MR_WVREF_HI] = 8'h50;
    end
    stored.delete();
    intended.delete();
    foreach (fifo[channel, side]) fifo[channel][side].delete();
  endfunction

  // The write-training FIFO keeps the last LP5X_FIFO_DEPTH bursts of a lane
  function void fifo_push(int channel, int side, lane_data_t sampled);
    fifo[channel][side].push_back(sampled);
    if (fifo[channel][side].size() > LP5X_FIFO_DEPTH) void'(fifo[channel][side].pop_front());
  endfunction

  function bit in_training(int channel);
    return mode_reg[channel][LP5X_MR_TRAINING][0] || in_cbt(channel) || in_leveling(channel);
  endfunction

  function bit in_cbt(int channel);
    return mode_reg[channel][LP5X_MR_CBT][0];
  endfunction

  function bit in_leveling(int channel);
    return mode_reg[channel][LP5X_MR_WCK_LVL][0];
  endfunction

  // DRAM write Vref of the even (side 0) or odd lane of a channel
  function int write_vref(int channel, int side);
    return mode_reg[channel][side?LP5X_MR_WVREF_HI : LP5X_MR_WVREF_LO][VREF_W-1:0];
  endfunction

  static function longint address_key(int channel, int side, int bank, int column);
    return ((longint'(channel) * 2 + side) * 8 + bank) * 65536 + column;
  endfunction

  function void store(int channel, int side, int bank, int column, lane_data_t sampled,
                      lane_data_t sent);
    longint key = address_key(channel, side, bank, column);
    stored[key]   = sampled;
    intended[key] = sent;
  endfunction

  function lane_data_t read_back(int channel, int side, int bank, int column,
                                 output lane_data_t sent);
    longint key = address_key(channel, side, bank, column);
    if (stored.exists(key)) begin
      sent = intended[key];
      return stored[key];
    end
    sent = array_data(rank, channel, 2 * channel + side, bank, column);
    return sent;
  endfunction

  // Array content, a fixed function of the address
  static function lane_data_t array_data(int rank, int channel, int lane, int bank, int column);
    lane_data_t data;
    int unsigned state = 32'h9E37_79B9 ^ (rank << 28) ^ (channel << 24) ^ (lane << 20)
                         ^ (bank << 16) ^ column;
    for (int word = 0; word < 5; word++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      state ^= state >> 13;
      if (word < 4) data[32*word+:32] = state;
      else data[128+:16] = state[15:0];
    end
    return data;
  endfunction

  function lane_data_t rdc_data(int channel);
    lane_data_t data;
    logic [15:0] pattern = {
      mode_reg[channel][LP5X_MR_RDC_PAT_HI], mode_reg[channel][LP5X_MR_RDC_PAT_LO]
    };
    logic [8:0] invert = {
      mode_reg[channel][LP5X_MR_RDC_INV_HI][0], mode_reg[channel][LP5X_MR_RDC_INV_LO]
    };
    for (int ui = 0; ui < UI_PER_CYCLE; ui++) begin
      for (int pin = 0; pin < PINS_PER_LANE; pin++)
      data[ui*PINS_PER_LANE+pin] = pattern[ui] ^ invert[pin];
    end
    return data;
  endfunction

  // One frame with this rank's CS
  function dram_reply_t command(int channel, ca_frame_t frame);
    dram_reply_t reply;
    int address;
    reply.kind = DRAM_NONE;
    reply.data[0] = '0;
    reply.data[1] = '0;
    reply.frame = frame;
    commands_seen++;

    // Command-bus training echoes every frame but the MRW that leaves it
    if (in_cbt(
            channel
        ) && !(lp5x_command(
            frame
        ) == LP5X_MRW && lp5x_address(
            frame
        ) == LP5X_MR_CBT)) begin
      reply.kind = DRAM_ECHO;
      return reply;
    end

    case (lp5x_command(
        frame
    ))
      LP5X_MRW: begin
        address = lp5x_address(frame);
        if (address == LP5X_MR_VENDOR) begin
          protocol_errors++;
          tb_log::error($sformatf(
                        "DRAM rank %0d ch %0d: MRW to read-only MR%0d", rank, channel, address));
        end else begin
          mode_reg[channel][address] = 8'(lp5x_operand(frame));
        end
      end
      LP5X_MRR: begin
        reply.kind = DRAM_MRR;
        address = lp5x_address(frame);
        for (int lane = 0; lane < 2; lane++) begin
          for (int bit_index = 0; bit_index < 8; bit_index++) begin
            reply.data[lane][bit_index] = mode_reg[channel][address][bit_index];  // UI 0 of DQn
          end
        end
      end
      LP5X_RDC: begin
        reply.kind = DRAM_RDC;
        if (!mode_reg[channel][LP5X_MR_TRAINING][0]) begin
          protocol_errors++;
          if (protocol_errors <= 4)
            tb_log::error($sformatf("DRAM rank %0d ch %0d: RDC outside read training", rank, channel
                          ));
          else tb_log::errors++;
        end
        reply.data[0] = rdc_data(channel);
        reply.data[1] = reply.data[0];
      end
      LP5X_RD: begin
        reply.kind = DRAM_READ;
        for (int side = 0; side < 2; side++) begin
          reply.data[side] =
              read_back(channel, side, lp5x_bank(frame), lp5x_column(frame), reply.intended[side]);
        end
      end
      LP5X_WR: begin
        reply.kind   = DRAM_WRITE;
        reply.bank   = lp5x_bank(frame);
        reply.column = lp5x_column(frame);
      end
      LP5X_WFF: begin
        // a new run of WFF starts the FIFO over
        if (!fifo_writing[channel]) foreach (fifo[channel][side]) fifo[channel][side].delete();
        reply.kind = DRAM_WFF;
      end
      LP5X_RFF: begin
        reply.kind = DRAM_RDC;
        for (int side = 0; side < 2; side++) begin
          if (fifo[channel][side].size() == 0) begin
            fifo_underruns++;
            reply.data[side] = '0;
          end else reply.data[side] = fifo[channel][side].pop_front();
        end
      end
      LP5X_WCK_SYNC: begin
        if (!in_leveling(channel)) begin
          protocol_errors++;
          tb_log::error($sformatf("DRAM rank %0d ch %0d: WCK sync outside leveling", rank, channel
                        ));
        end
        reply.kind = DRAM_LEVEL;
      end
      LP5X_MPC_OSC: begin
        if (oscillators != null) oscillators.start_osc(rank, channel);
      end
      LP5X_DES: ;
      default: begin
        protocol_errors++;
        tb_log::error($sformatf("DRAM rank %0d ch %0d: unknown command 0x%07h", rank, channel, frame
                      ));
      end
    endcase
    fifo_writing[channel] = (lp5x_command(frame) == LP5X_WFF);
    return reply;
  endfunction
endclass
