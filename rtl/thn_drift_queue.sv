// Tracking steps held per rank and kind, sent to thn_apply one group per cycle.
module thn_drift_queue
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // New steps and clears, index [rank][kind], kind 0 read and 1 write. A
    // clear comes from a flop and removes the steps queued before it.
    input pin_mask_t [NUM_RANKS-1:0][1:0] i_set_up,
    input pin_mask_t [NUM_RANKS-1:0][1:0] i_set_down,
    input pin_mask_t [NUM_RANKS-1:0][1:0] i_clear,

    // Step port of thn_apply
    output logic      o_trk_valid,
    output rank_t     o_trk_rank,
    output logic      o_trk_wr,
    output pin_mask_t o_trk_up,
    output pin_mask_t o_trk_down,

    output logic o_busy
);

  localparam int NUM_GROUPS = 2 * NUM_RANKS;
  localparam int GROUP_W = $clog2(NUM_GROUPS);

  // QUEUED STEPS
  // The clear arrives one cycle after its event, so it is taken off the
  // queued steps before anything reads them. Steps that entered in the
  // cycle of the event are removed with the older ones.
  pin_mask_t [NUM_GROUPS-1:0] up_r;
  pin_mask_t [NUM_GROUPS-1:0] up_nxt;
  pin_mask_t [NUM_GROUPS-1:0] down_r;
  pin_mask_t [NUM_GROUPS-1:0] down_nxt;
  pin_mask_t [NUM_GROUPS-1:0] up_kept;  // queued steps less the clear
  pin_mask_t [NUM_GROUPS-1:0] down_kept;
  logic      [NUM_GROUPS-1:0] full;  // group holds a step
  logic      [   GROUP_W-1:0] next_r;  // round-robin start
  logic      [   GROUP_W-1:0] next_nxt;
  logic      [   GROUP_W-1:0] pick;
  logic                       send;

  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      up_kept[group]   = up_r[group] & ~i_clear[group/2][group%2];
      down_kept[group] = down_r[group] & ~i_clear[group/2][group%2];
      full[group]      = (|up_kept[group]) || (|down_kept[group]);
    end
  end

  // Round-robin pick among the groups that hold a step
  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(NUM_GROUPS - 1);

  always_comb begin
    automatic logic               found_above = 1'b0;
    automatic logic [GROUP_W-1:0] above = '0;
    automatic logic [GROUP_W-1:0] lowest = '0;
    for (int group = NUM_GROUPS - 1; group >= 0; group--) begin
      automatic logic [GROUP_W-1:0] index = GROUP_W'($unsigned(group));
      if (full[group]) begin
        lowest = index;
        if (index >= next_r) begin
          above       = index;
          found_above = 1'b1;
        end
      end
    end
    send = |full;
    pick = found_above ? above : lowest;
  end

  // A new step against the one queued for the same code removes both, as it
  // cancels a pending step in thn_apply.
  always_comb begin
    up_nxt   = up_kept;
    down_nxt = down_kept;
    next_nxt = next_r;
    if (send) begin
      up_nxt[pick]   = '0;
      down_nxt[pick] = '0;
      next_nxt       = (pick == LAST_GROUP) ? '0 : pick + 1'b1;
    end
    for (int rank = 0; rank < NUM_RANKS; rank++) begin
      for (int kind = 0; kind < 2; kind++) begin
        automatic int group = rank * 2 + kind;
        automatic pin_mask_t both = i_set_up[rank][kind] & i_set_down[rank][kind];
        automatic pin_mask_t new_up = i_set_up[rank][kind] & ~both;
        automatic pin_mask_t new_down = i_set_down[rank][kind] & ~both;
        automatic pin_mask_t queued_up = up_nxt[group];
        automatic pin_mask_t queued_down = down_nxt[group];
        up_nxt[group]   = (queued_up & ~new_down) | (new_up & ~queued_down);
        down_nxt[group] = (queued_down & ~new_up) | (new_down & ~queued_up);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r   <= '0;
      down_r <= '0;
      next_r <= '0;
    end else begin
      up_r   <= up_nxt;
      down_r <= down_nxt;
      next_r <= next_nxt;
    end
  end

  // STEP PORT
  // A clear also masks the step on the port in the cycle after its event,
  // because thn_apply clears its own pending steps in the event's cycle.
  rank_t     pick_rank;
  logic      trk_valid_r;
  rank_t     trk_rank_r;
  logic      trk_wr_r;
  pin_mask_t trk_up_r;
  pin_mask_t trk_down_r;

  assign pick_rank = rank_t'({1'b0, pick} >> 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_valid_r <= 1'b0;
      trk_rank_r  <= '0;
      trk_wr_r    <= 1'b0;
      trk_up_r    <= '0;
      trk_down_r  <= '0;
    end else begin
      trk_valid_r <= send;
      trk_rank_r  <= pick_rank;
      trk_wr_r    <= pick[0];
      trk_up_r    <= send ? up_kept[pick] : '0;
      trk_down_r  <= send ? down_kept[pick] : '0;
    end
  end

  assign o_trk_valid = trk_valid_r;
  assign o_trk_rank  = trk_rank_r;
  assign o_trk_wr    = trk_wr_r;
  assign o_trk_up    = trk_up_r & ~i_clear[trk_rank_r][trk_wr_r];
  assign o_trk_down  = trk_down_r & ~i_clear[trk_rank_r][trk_wr_r];
  assign o_busy      = (|full) || trk_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_drift_queue_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_trk_up & o_trk_down) == '0)
  else $error("thn_drift_queue: a code was sent both ways");

  thn_drift_queue_rank_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_trk_valid |-> int'(o_trk_rank) < NUM_RANKS)
  else $error("thn_drift_queue: a step for a rank that is not built");
`endif

endmodule
