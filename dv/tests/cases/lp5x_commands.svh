// LPDDR5X-like CA encodings shared by the table builder and the DRAM models.
// The block itself knows none of them. A frame is four 7-bit CA slices:
// CK0 rising [6:0], CK0 falling [13:7], CK1 rising [20:14], CK1 falling [27:21].

// FRAME FIELDS
localparam int LP5X_CMD_LSB = 0;  // command code, CK0 rising CA[3:0]
localparam int LP5X_CMD_W = 4;
localparam int LP5X_BANK_LSB = 4;  // bank of RD and WR, CK0 rising CA[6:4]
localparam int LP5X_BANK_W = 3;
localparam int LP5X_MA_LSB = 7;  // mode-register address, CK0 falling
localparam int LP5X_MA_W = 7;
localparam int LP5X_OP_LSB = 14;  // MRW operand, CK1 rising and CA[0] of CK1 falling
localparam int LP5X_OP_W = 8;
localparam int LP5X_COL_LSB = 14;  // column of RD and WR, CK1 both edges
localparam int LP5X_COL_W = 14;

// COMMAND CODES
localparam logic [3:0] LP5X_DES = 4'h0;  // deselect, also NOP
localparam logic [3:0] LP5X_WR = 4'h2;
localparam logic [3:0] LP5X_RD = 4'h3;
localparam logic [3:0] LP5X_WFF = 4'h4;  // write into the write-training FIFO
localparam logic [3:0] LP5X_RFF = 4'h5;  // read from the write-training FIFO
localparam logic [3:0] LP5X_MRW = 4'h6;
localparam logic [3:0] LP5X_MRR = 4'h7;
localparam logic [3:0] LP5X_RDC = 4'hA;  // read DQ calibration
localparam logic [3:0] LP5X_MPC_OSC = 4'h8;  // start the DQS interval oscillators
localparam logic [3:0] LP5X_WCK_SYNC = 4'hC;  // WCK toggle for a leveling sample

// MODE REGISTERS
localparam int LP5X_MR_VENDOR = 5;  // read only, vendor and revision
localparam int LP5X_MR_CBT = 13;  // bit 0 enables command-bus training
localparam int LP5X_MR_WVREF_LO = 14;  // DRAM write Vref, lower byte
localparam int LP5X_MR_WVREF_HI = 15;  // DRAM write Vref, upper byte
localparam int LP5X_MR_RDC_INV_LO = 31;  // RDC invert, DQ0 to DQ7
localparam int LP5X_MR_RDC_INV_HI = 32;  // RDC invert, bit 0 is DMI
localparam int LP5X_MR_RDC_PAT_LO = 33;  // RDC pattern, UI 0 to 7
localparam int LP5X_MR_RDC_PAT_HI = 34;  // RDC pattern, UI 8 to 15
localparam int LP5X_MR_OSC_DQI_LO = 35;  // read only, DQI oscillator count, low byte
localparam int LP5X_MR_OSC_DQI_HI = 36;
localparam int LP5X_MR_OSC_RUN = 37;  // oscillator run time, 16 core cycles per unit
localparam int LP5X_MR_OSC_DQO_LO = 38;  // read only, DQO oscillator count, low byte
localparam int LP5X_MR_OSC_DQO_HI = 39;
localparam int LP5X_MR_WCK_LVL = 18;  // bit 0 enables WCK-to-CK leveling
localparam int LP5X_MR_TRAINING = 46;  // bit 0 enables read training (RDC)
localparam int LP5X_NUM_MR = 128;
localparam int LP5X_FIFO_DEPTH = 16;  // bursts held by the write-training FIFO

// Deposit mask that places an 8-bit operand in the MRW operand field
localparam logic [27:0] LP5X_MRW_OP_MASK = 28'(8'hFF) << LP5X_OP_LSB;

// ENCODERS
function automatic logic [27:0] lp5x_mrw(int unsigned address, int unsigned operand);
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_MRW;
  frame[LP5X_MA_LSB+:LP5X_MA_W] = LP5X_MA_W'(address);
  frame[LP5X_OP_LSB+:LP5X_OP_W] = LP5X_OP_W'(operand);
  return frame;
endfunction

function automatic logic [27:0] lp5x_mrr(int unsigned address);
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_MRR;
  frame[LP5X_MA_LSB+:LP5X_MA_W] = LP5X_MA_W'(address);
  return frame;
endfunction

function automatic logic [27:0] lp5x_rd(int unsigned bank, int unsigned column);
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_RD;
  frame[LP5X_BANK_LSB+:LP5X_BANK_W] = LP5X_BANK_W'(bank);
  frame[LP5X_COL_LSB+:LP5X_COL_W] = LP5X_COL_W'(column);
  return frame;
endfunction

function automatic logic [27:0] lp5x_wr(int unsigned bank, int unsigned column);
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_WR;
  frame[LP5X_BANK_LSB+:LP5X_BANK_W] = LP5X_BANK_W'(bank);
  frame[LP5X_COL_LSB+:LP5X_COL_W] = LP5X_COL_W'(column);
  return frame;
endfunction

function automatic logic [27:0] lp5x_wff();
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_WFF;
  return frame;
endfunction

function automatic logic [27:0] lp5x_rff();
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_RFF;
  return frame;
endfunction

function automatic logic [27:0] lp5x_wck_sync();
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_WCK_SYNC;
  return frame;
endfunction

function automatic logic [27:0] lp5x_mpc_osc();
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_MPC_OSC;
  return frame;
endfunction

function automatic logic [27:0] lp5x_rdc();
  logic [27:0] frame;
  frame = '0;
  frame[LP5X_CMD_LSB+:LP5X_CMD_W] = LP5X_RDC;
  return frame;
endfunction

// DECODERS
function automatic logic [3:0] lp5x_command(logic [27:0] frame);
  return frame[LP5X_CMD_LSB+:LP5X_CMD_W];
endfunction

function automatic int unsigned lp5x_address(logic [27:0] frame);
  return 32'(frame[LP5X_MA_LSB+:LP5X_MA_W]);
endfunction

function automatic int unsigned lp5x_operand(logic [27:0] frame);
  return 32'(frame[LP5X_OP_LSB+:LP5X_OP_W]);
endfunction

function automatic int unsigned lp5x_bank(logic [27:0] frame);
  return 32'(frame[LP5X_BANK_LSB+:LP5X_BANK_W]);
endfunction

function automatic int unsigned lp5x_column(logic [27:0] frame);
  return 32'(frame[LP5X_COL_LSB+:LP5X_COL_W]);
endfunction
