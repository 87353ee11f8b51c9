// DRAM RANK MODEL
typedef enum int {
  DRAM_NONE,
  DRAM_READ,  // RD, data from the array
  DRAM_RDC,   // read DQ calibration pattern
  DRAM_MRR
} dram_reply_e;

typedef struct {
  dram_reply_e kind;
  lane_data_t  data[2];  // even and odd lane of the channel
} dram_reply_t;

class dram_rank;
  int rank;
  logic [7:0] mode_reg[NUM_CHANNELS][LP5X_NUM_MR];
  lane_data_t written[string];  // later, for the write eye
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
    written.delete();
  endfunction

  function bit in_training(int channel);
    return mode_reg[channel][LP5X_MR_TRAINING][0];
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
    commands_seen++;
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
        if (!in_training(channel)) begin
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
        for (int lane = 0; lane < 2; lane++) begin
          reply.data[lane] =
              array_data(rank, channel, 2 * channel + lane, lp5x_bank(frame), lp5x_column(frame));
        end
      end
      LP5X_DES, LP5X_WR: ;
      default: begin
        protocol_errors++;
        tb_log::error($sformatf("DRAM rank %0d ch %0d: unknown command 0x%07h", rank, channel, frame
                      ));
      end
    endcase
    return reply;
  endfunction
endclass
