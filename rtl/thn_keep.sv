// Training bus, switch acknowledge and PHY-update request held through a core reset.
module thn_keep (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_live_rst_n,
    input logic [15:0] i_rd_timeout,

    // Training bus
    input logic i_trn_req,  // the sequencer's own request
    input logic i_trn_gnt,
    input logic i_commit,  // training commit, re-measure commits left out
    output logic o_trn_req,
    output logic o_bus_held,  // the kept bus is granted
    output logic o_bus_busy,  // kept bus or a grant still up after its request
    output logic o_grant_left,  // grant still up after the request fell
    output logic o_reload_req,
    input logic i_reload_done,

    // Controller update
    input  logic i_swap_req,
    input  logic i_ctrlupd_req,
    input  logic i_ctrlupd_ack,  // of the update handshake
    output logic o_ctrlupd_ack,
    output logic o_ack_kept,

    // PHY update
    input  logic i_phyupd_req,  // of the update handshake
    input  logic i_phyupd_ack,
    output logic o_phyupd_req,
    output logic o_upd_kept
);

  // LIVE DOMAIN
  logic bus_kept_r;
  logic bus_kept_nxt;
  logic committed_r;  // training commit since the request rose
  logic committed_nxt;
  logic ack_kept_r;
  logic ack_kept_nxt;
  logic upd_kept_r;  // a PHY-update request not yet acknowledged
  logic upd_kept_nxt;

  logic kept_held;
  logic release_bus;
  logic reload_req_r;
  logic reloaded_r;
  logic drained_r;
  logic upd_done;

  assign kept_held   = bus_kept_r && i_trn_gnt;
  assign release_bus = kept_held && drained_r && (!committed_r || reloaded_r);

  // The first cycle of a reset still shows the requests of the units, whose
  // flops reset at its end, so the kept flags take them there.
  always_comb begin
    bus_kept_nxt  = bus_kept_r;
    committed_nxt = committed_r;
    ack_kept_nxt  = ack_kept_r;
    upd_kept_nxt  = upd_kept_r;
    if (!i_rst_n) begin
      bus_kept_nxt = bus_kept_r || i_trn_req;
      ack_kept_nxt = ack_kept_r || i_swap_req;
      upd_kept_nxt = upd_kept_r || (i_phyupd_req && !i_phyupd_ack);
    end else begin
      if (bus_kept_r) begin
        if (release_bus) begin
          bus_kept_nxt  = 1'b0;
          committed_nxt = 1'b0;
        end
      end else begin
        committed_nxt = i_trn_req && (committed_r || i_commit);
      end
      if (ack_kept_r && (i_ctrlupd_ack || !i_ctrlupd_req)) begin
        ack_kept_nxt = 1'b0;
      end
      if (upd_done) begin
        upd_kept_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_live_rst_n) begin
      bus_kept_r  <= 1'b0;
      committed_r <= 1'b0;
      ack_kept_r  <= 1'b0;
      upd_kept_r  <= 1'b0;
    end else begin
      bus_kept_r  <= bus_kept_nxt;
      committed_r <= committed_nxt;
      ack_kept_r  <= ack_kept_nxt;
      upd_kept_r  <= upd_kept_nxt;
    end
  end

  // RELOAD AND RELEASE
  // Read beats of the cut run can still come back on the bus, so the kept
  // bus is released only once the read timeout has passed since the reset.
  // A grant still up after its request, as a reset in a release leaves it,
  // holds off new runs until the release cycle, as the sequencer's own
  // release does.
  logic [15:0] drain_r;
  logic        hang;
  logic        hang_r;

  assign hang = i_trn_gnt && !o_trn_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reload_req_r <= 1'b0;
      reloaded_r   <= 1'b0;
      drain_r      <= '0;
      drained_r    <= 1'b0;
      hang_r       <= 1'b0;
    end else begin
      reload_req_r <= kept_held && committed_r && !reloaded_r && !(reload_req_r && i_reload_done);
      reloaded_r   <= bus_kept_r && (reloaded_r || (reload_req_r && i_reload_done));
      if (bus_kept_r && !drained_r) begin
        drain_r   <= drain_r + 1'b1;
        drained_r <= drain_r == i_rd_timeout;
      end
      hang_r <= hang;
    end
  end

  // PHY UPDATE
  // A request that a reset met before its grant waits for the grant. Its
  // window applies nothing, and it drops in the third cycle after the
  // grant, as the request of the update handshake does.
  logic [1:0] upd_age_r;

  assign upd_done = upd_kept_r && upd_age_r == 2'd2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !upd_kept_r) begin
      upd_age_r <= '0;
    end else if (i_phyupd_ack || upd_age_r != '0) begin
      upd_age_r <= upd_age_r + 1'b1;
    end
  end

  // OUTPUTS
  assign o_trn_req     = i_trn_req || bus_kept_r;
  assign o_bus_held    = kept_held;
  assign o_bus_busy    = bus_kept_r || hang || hang_r;
  assign o_grant_left  = hang;
  assign o_reload_req  = reload_req_r;
  assign o_ctrlupd_ack = i_ctrlupd_ack || ack_kept_r;
  assign o_ack_kept    = ack_kept_r;
  assign o_phyupd_req  = i_phyupd_req || upd_kept_r;
  assign o_upd_kept    = upd_kept_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_keep_req_until_grant :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n)
    o_trn_req && !i_trn_gnt |=> o_trn_req)
  else $error("thn_keep: o_trn_req dropped before its grant");

  thn_keep_held_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n) o_trn_req && !i_rst_n |=> o_trn_req)
  else $error("thn_keep: o_trn_req dropped in a core reset");

  thn_keep_ack_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n)
    i_swap_req && !i_rst_n |=> o_ctrlupd_ack)
  else $error("thn_keep: switch acknowledge dropped in a core reset");

  thn_keep_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bus_kept_r |-> !i_trn_req)
  else $error("thn_keep: the sequencer requested the bus while it was kept");

  thn_keep_phyupd_until_grant :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n)
    o_phyupd_req && !i_phyupd_ack |=> o_phyupd_req)
  else $error("thn_keep: o_phyupd_req dropped before its acknowledge");

  thn_keep_released_drained :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n) $fell(
      bus_kept_r
  ) |-> $past(
      drained_r && kept_held
  ))
  else $error("thn_keep: kept bus released before the read timeout or without its grant");

  thn_keep_reload_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reload_req && !i_reload_done && i_trn_gnt |=> o_reload_req)
  else $error("thn_keep: reload request dropped before its done");
`endif

endmodule
