// Command frame output stage of the sequencer, with the operand deposit.
module thn_seq_ca
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entry fields, stable from two cycles before the first issue
    input ca_frame_t            i_frame,
    input ca_frame_t            i_mask,
    input logic      [     2:0] i_op_src,
    input logic      [CS_W-1:0] i_cs_ck,

    // Frame source: 0 the entry's frame, 1 its aux field, 2 the address pattern
    input logic      [             1:0] i_frame_sel,
    input ca_frame_t [NUM_CHANNELS-1:0] i_pat_frame,

    // Issue request
    input logic                     i_issue,
    input logic                     i_deposit,
    input rank_t                    i_rank,
    input logic  [NUM_CHANNELS-1:0] i_chan_mask,

    // Operands
    input vref_t [NUM_RANKS-1:0][NUM_LANES-1:0] i_live_wvref,
    input vref_t [NUM_LANES-1:0]                i_trial_wvref,

    // Command bus
    output ca_frame_t [NUM_CHANNELS-1:0]                          o_ca_frame,
    output logic      [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] o_ca_cs,
    output logic      [NUM_CHANNELS-1:0]                          o_ca_valid
);

  localparam int GROUP_W = 4;
  localparam int NUM_GROUPS = CA_FRAME_W / GROUP_W;
  localparam int LOCAL_W = $clog2(GROUP_W);
  localparam int GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam int PREFIX_W = $clog2(CA_FRAME_W + 1);
  localparam logic [PREFIX_W-1:0] OPERAND_W = PREFIX_W'(unsigned'(VREF_W));
  localparam logic [1:0] FRAME_AUX = 2'd1;
  localparam logic [1:0] FRAME_PATTERN = 2'd2;

  // PREFIX COUNT, STAGE 1
  // Set bits per group of four, and set bits below each position inside its group.
  logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_nxt;
  logic [NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] group_count_r;
  logic [CA_FRAME_W-1:0][      LOCAL_W-1:0] local_prefix_nxt;
  logic [CA_FRAME_W-1:0][      LOCAL_W-1:0] local_prefix_r;

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      logic [GROUP_COUNT_W-1:0] count;
      count = '0;
      for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
        local_prefix_nxt[group*GROUP_W+bit_index] = LOCAL_W'(count);
        count = count + GROUP_COUNT_W'(i_mask[group*GROUP_W+bit_index]);
      end
      group_count_nxt[group] = count;
    end
  end

  // PREFIX COUNT, STAGE 2
  logic [CA_FRAME_W-1:0][PREFIX_W-1:0] prefix_nxt;
  logic [CA_FRAME_W-1:0][PREFIX_W-1:0] prefix_r;

  always_comb begin
    logic [PREFIX_W-1:0] offset;
    offset = '0;
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
        prefix_nxt[group*GROUP_W+bit_index] =
            offset + PREFIX_W'(local_prefix_r[group*GROUP_W+bit_index]);
      end
      offset = offset + PREFIX_W'(group_count_r[group]);
    end
  end

  // The mask is a table field that only changes with the entry, so the count
  // stages run freely and carry no reset.
  always_ff @(posedge i_clk) begin
    group_count_r  <= group_count_nxt;
    local_prefix_r <= local_prefix_nxt;
    prefix_r       <= prefix_nxt;
  end

  // OPERAND PER CHANNEL
  vref_t [NUM_CHANNELS-1:0] operand;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      vref_t live_even;
      vref_t live_odd;
      live_even = '0;
      live_odd  = '0;
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        if (i_rank == rank_t'(rank)) begin
          live_even = i_live_wvref[rank][2*channel];
          live_odd  = i_live_wvref[rank][2*channel+1];
        end
      end
      case (op_src_e'(i_op_src))
        OP_NONE:        operand[channel] = '0;
        OP_WVREF_LO:    operand[channel] = live_even;
        OP_WVREF_HI:    operand[channel] = live_odd;
        OP_TRIAL_WV_LO: operand[channel] = i_trial_wvref[2*channel];
        OP_TRIAL_WV_HI: operand[channel] = i_trial_wvref[2*channel+1];
        default:        operand[channel] = '0;
      endcase
    end
  end

  // FRAME SOURCE
  ca_frame_t [NUM_CHANNELS-1:0] base;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      case (i_frame_sel)
        FRAME_AUX:     base[channel] = i_mask;
        FRAME_PATTERN: base[channel] = i_pat_frame[channel];
        default:       base[channel] = i_frame;
      endcase
    end
  end

  // DEPOSIT
  logic                         deposit_en;
  ca_frame_t [NUM_CHANNELS-1:0] frame_nxt;

  assign deposit_en = i_deposit && (i_op_src != OP_NONE);

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int bit_index = 0; bit_index < CA_FRAME_W; bit_index++) begin
        if (deposit_en && i_mask[bit_index]) begin
          if (prefix_r[bit_index] < OPERAND_W) begin
            frame_nxt[channel][bit_index] =
                operand[channel][prefix_r[bit_index][$clog2(VREF_W)-1:0]];
          end else begin
            frame_nxt[channel][bit_index] = 1'b0;
          end
        end else begin
          frame_nxt[channel][bit_index] = base[channel][bit_index];
        end
      end
    end
  end

  // CHIP SELECT
  logic [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] cs_nxt;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int rank = 0; rank < NUM_RANKS; rank++) begin
        if (i_issue && i_chan_mask[channel] && i_rank == rank_t'(rank)) begin
          cs_nxt[channel][rank] = i_cs_ck;
        end else begin
          cs_nxt[channel][rank] = '0;
        end
      end
    end
  end

  // OUTPUT REGISTERS
  ca_frame_t [NUM_CHANNELS-1:0]                          frame_r;
  logic      [NUM_CHANNELS-1:0][NUM_RANKS-1:0][CS_W-1:0] cs_r;
  logic      [NUM_CHANNELS-1:0]                          valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
      cs_r    <= '0;
      valid_r <= '0;
    end else begin
      if (i_issue) begin
        frame_r <= frame_nxt;
      end
      cs_r    <= cs_nxt;
      valid_r <= i_issue ? i_chan_mask : '0;
    end
  end

  assign o_ca_frame = frame_r;
  assign o_ca_cs    = cs_r;
  assign o_ca_valid = valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  ca_frame_t mask_prev_r;
  logic [1:0] mask_age_r;  // cycles the deposit mask has been stable, saturating

  always_ff @(posedge i_clk) begin
    mask_prev_r <= i_mask;
    if (!i_rst_n || i_mask != mask_prev_r) begin
      mask_age_r <= '0;
    end else if (mask_age_r != 2'd3) begin
      mask_age_r <= mask_age_r + 2'd1;
    end
  end

  thn_seq_ca_prefix_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_issue && deposit_en) |-> (mask_age_r >= 2'd1 && i_mask == mask_prev_r));

  thn_seq_ca_deposit_entry_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deposit |-> i_frame_sel == '0);

  thn_seq_ca_cs_only_with_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ca_cs != '0) |-> (o_ca_valid != '0));
`endif

endmodule
