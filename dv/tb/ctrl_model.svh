// MEMORY CONTROLLER MODEL
class ctrl_model;
  build_t build;
  virtual tb_dut_if vif;
  phy_model phy;
  dram_rank dram[MAX_RANKS];
  eye_bank eyes;  // per-set-point eyes, loaded at each granted switch

  // KNOBS
  int grant_delay_min = 2;
  int grant_delay_max = 20;
  int grant_linger_min = 0;  // cycles the bus grant stays up after the request falls
  int grant_linger_max = 0;
  int phyupd_delay_min = 2;
  int phyupd_delay_max = 40;
  bit phyupd_in_borrow = 1'b0;  // grant PHY updates only while the block holds the bus
  bit phyupd_hold = 1'b0;  // grant no PHY update until a test forces one
  bit force_phyupd;  // test request for one grant, as soon as the request is up
  bit phyupd_outside_borrow = 1'b0;  // grant PHY updates only well clear of a bus borrow
  int traffic_percent = 0;
  int ctrlupd_interval = 0;  // mean cycles between offers, 0 is off
  int switch_percent = 0;  // offers that name another FSP
  int lp_interval = 0;  // mean cycles between low-power periods, 0 is off
  int lp_hold_min = 50;
  int lp_hold_max = 400;
  int collapse_percent = 0;

  // STATE
  bit trained[MAX_RANKS][NUM_LANES];
  int live_fsp;
  int grant_wait;
  int linger_wait;
  int phyupd_wait;
  int cycles_since_borrow;
  int ctrlupd_timer;
  bit ctrlupd_acked;
  int ctrlupd_target;
  int unsigned switches_granted;
  int lp_timer;
  int lp_hold;
  int lp_wait_ack;
  int unsigned reads_issued;
  int unsigned lp_periods;
  bit force_ctrlupd;  // test request for one offer
  int force_fsp;
  bit force_lp;  // test request for one low-power period
  int force_wakeup;
  bit lp_hold_manual;  // the test drops i_lp_req itself
  bit offer_in_phyupd;  // a forced offer may start inside a PHY-update window
  bit lp_in_ctrlupd;  // a forced low-power request may start under a controller update
  bit run_through_reset;  // keep the handshakes and the traffic through a core reset of the block
  longint switch_grant_cycle;
  bit switching;  // a granted switch whose acknowledge is still high

  function new(virtual tb_dut_if vif, build_t build, phy_model phy, dram_rank dram[MAX_RANKS]);
    this.vif   = vif;
    this.build = build;
    this.phy   = phy;
    this.dram  = dram;
    vif.trn_gnt = 1'b0;
    vif.ctrlupd_req = 1'b0;
    vif.ctrlupd_fsp = '0;
    ctrlupd_acked = 1'b0;
    void'($value$plusargs("grant_linger_max=%d", grant_linger_max));
    switching = 1'b0;
    core_reset();
    live_fsp = 0;
  endfunction

  // The controller gives up its own requests at a core reset of the block.
  // The bus grant stays while o_trn_req is up, and a request whose
  // acknowledge is up stays until the acknowledge drops, as the interface
  // requires.
  function void core_reset();
    foreach (trained[r, l]) trained[r][l] = 1'b0;
    if (!vif.trn_req) vif.trn_gnt = 1'b0;
    vif.phyupd_ack = 1'b0;
    if (!vif.ctrlupd_ack) begin
      vif.ctrlupd_req = 1'b0;
      vif.ctrlupd_fsp = '0;
      ctrlupd_acked = 1'b0;
      switching = 1'b0;
    end
    vif.lp_req = 1'b0;
    vif.lp_wakeup = '0;
    grant_wait = -1;
    linger_wait = -1;
    phyupd_wait = -1;
    ctrlupd_timer = next_interval(ctrlupd_interval);
    lp_timer = next_interval(lp_interval);
    lp_hold = -1;
    lp_wait_ack = 0;
    // The live FSP is always-on state, so a core reset keeps it
    force_ctrlupd = 1'b0;
    force_phyupd = 1'b0;
    force_lp = 1'b0;
  endfunction

  function int next_interval(int mean);
    return (mean <= 0) ? -1 : rand_range(mean / 2, mean + mean / 2);
  endfunction

  function void step(longint cycle);
    bit quiet;

    if (!vif.rst_n && !run_through_reset) begin
      if (!vif.trn_req) vif.trn_gnt = 1'b0;
      vif.phyupd_ack = 1'b0;
      return;
    end

    // training bus: drain own reads, then grant after a delay, and drop
    // the grant up to a few cycles after the request
    if (vif.trn_gnt && !vif.trn_req) begin
      if (linger_wait < 0) linger_wait = rand_range(grant_linger_min, grant_linger_max);
      if (linger_wait == 0) begin
        vif.trn_gnt = 1'b0;
        linger_wait = -1;
      end else linger_wait--;
    end else if (vif.trn_req && !vif.trn_gnt) begin
      if (phy.live_outstanding == 0) begin
        if (grant_wait < 0) grant_wait = rand_range(grant_delay_min, grant_delay_max);
        else if (grant_wait == 0) begin
          vif.trn_gnt = 1'b1;
          grant_wait  = -1;
        end else grant_wait--;
      end
    end

    if (vif.trn_req || vif.trn_gnt) cycles_since_borrow = 0;
    else if (cycles_since_borrow < 1000) cycles_since_borrow++;

    // PHY update, never acknowledged while the own controller update waits
    if (vif.phyupd_ack && !vif.phyupd_req) begin
      vif.phyupd_ack = 1'b0;
    end else if (vif.phyupd_req && !vif.phyupd_ack && !vif.ctrlupd_req && force_phyupd) begin
      if (phy.live_outstanding == 0) begin
        vif.phyupd_ack = 1'b1;
        phyupd_wait = -1;
        force_phyupd = 1'b0;
      end
    end else if (vif.phyupd_req && !vif.phyupd_ack
                 && (phyupd_hold || (phyupd_outside_borrow && cycles_since_borrow < 8))) begin
      phyupd_wait = -1;
    end else if (vif.phyupd_req && !vif.phyupd_ack && !vif.ctrlupd_req) begin
      // in borrow mode the delay counts from the bus grant and restarts at the next borrow
      if (phyupd_in_borrow && !(vif.trn_req && vif.trn_gnt)) begin
        phyupd_wait = -1;
      end else if (phy.live_outstanding == 0) begin
        if (phyupd_wait < 0) phyupd_wait = rand_range(phyupd_delay_min, phyupd_delay_max);
        else if (phyupd_wait == 0) begin
          vif.phyupd_ack = 1'b1;
          phyupd_wait = -1;
        end else phyupd_wait--;
      end
    end

    // controller update and set-point switch
    if (switching && !vif.ctrlupd_ack) switching = 1'b0;
    if (vif.ctrlupd_req) begin
      if (vif.ctrlupd_ack && !ctrlupd_acked) begin
        ctrlupd_acked = 1'b1;
        if (ctrlupd_target != live_fsp) begin
          switches_granted++;
          switch_grant_cycle = cycle;
          switching = 1'b1;
          if (eyes != null) eyes.load(ctrlupd_target, trained);
        end
        live_fsp = ctrlupd_target;
      end else if (!vif.ctrlupd_ack && ctrlupd_acked) begin
        vif.ctrlupd_req = 1'b0;
        ctrlupd_acked   = 1'b0;
        ctrlupd_timer   = next_interval(ctrlupd_interval);
      end
    end else if ((!vif.phyupd_ack || (force_ctrlupd && offer_in_phyupd)) && !vif.lp_req
                 && phy.live_outstanding == 0) begin
      if (force_ctrlupd) begin
        start_ctrlupd(force_fsp);
        force_ctrlupd = 1'b0;
      end else if (ctrlupd_timer > 0) begin
        ctrlupd_timer--;
      end else if (ctrlupd_timer == 0) begin
        start_ctrlupd(($urandom_range(0, 99) < switch_percent) ? (live_fsp + rand_range(1, 3
                      )) % NUM_FSP : live_fsp);
      end
    end

    // low power
    if (vif.lp_req) begin
      if (vif.lp_ack && !lp_hold_manual) begin
        if (lp_hold < 0) lp_hold = rand_range(lp_hold_min, lp_hold_max);
        else if (lp_hold == 0) begin
          vif.lp_req = 1'b0;
          lp_hold = -1;
          lp_timer = next_interval(lp_interval);
        end else lp_hold--;
      end
    end else if (force_lp && (!vif.ctrlupd_req || lp_in_ctrlupd) && !vif.phyupd_ack
                 && phy.live_outstanding == 0 && !vif.lp_ack) begin
      vif.lp_req = 1'b1;
      vif.lp_wakeup = 4'(force_wakeup);
      force_lp = 1'b0;
      lp_periods++;
    end else if (lp_timer > 0) begin
      lp_timer--;
    end else if (lp_timer == 0 && !vif.ctrlupd_req && !vif.phyupd_ack && phy.live_outstanding == 0
                 && !vif.lp_ack) begin
      vif.lp_req = 1'b1;
      vif.lp_wakeup = ($urandom_range(0, 99) < collapse_percent) ? 4'(rand_range(8, 15)) :
          4'(rand_range(0, 7));
      lp_periods++;
    end

    // live reads on trained ranks and channels while the bus is free
    quiet = vif.trn_req || vif.trn_gnt || vif.phyupd_req || vif.phyupd_ack || vif.ctrlupd_req
            || vif.lp_req || vif.lp_ack;
    if (!quiet && traffic_percent > 0 && $urandom_range(0, 99) < traffic_percent) begin
      int channel = rand_range(0, NUM_CHANNELS - 1);
      int r = rand_range(0, build.num_ranks - 1);
      if (trained[r][2*channel] && trained[r][2*channel+1] && !dram[r].in_training(channel)) begin
        dram_reply_t reply = dram[r].command(
            channel, lp5x_rd(rand_range(0, 7), rand_range(0, 1023))
        );
        phy.burst(cycle, r, channel, reply, 1'b1);
        reads_issued++;
      end
    end
  endfunction

  function void start_ctrlupd(int fsp);
    vif.ctrlupd_req = 1'b1;
    vif.ctrlupd_fsp = fsp_t'(fsp);
    ctrlupd_target  = fsp;
    ctrlupd_acked   = 1'b0;
  endfunction
endclass
