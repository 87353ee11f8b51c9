// Top-level testbench of thn_top.
module tb_top
  import thn_pkg::*;
  import tb_pkg::*;
#(
    parameter int NUM_RANKS = 2,
    parameter bit PER_BIT_DESKEW = 1'b1,
    parameter bit INBAND_TRACKING = 1'b1
);

  localparam int CORE_HALF_PERIOD_PS = 870;  // 575 MHz
  localparam int APB_HALF_PERIOD_PS = 2500;  // 200 MHz

  tb_apb_if apb ();
  tb_dut_if dif ();
  tb_cover_if cover_if ();

  // CLOCKS
  initial begin
    dif.clk = 1'b0;
    forever #(CORE_HALF_PERIOD_PS) dif.clk = ~dif.clk;
  end

  // The APB clock always finishes its high phase before it stops.
  initial begin
    apb.pclk = 1'b0;
    forever begin
      #(APB_HALF_PERIOD_PS);
      if (apb.pclk_enable || apb.pclk) apb.pclk = ~apb.pclk;
    end
  end

  // DUT
  code_t  [   NUM_RANKS-1:0][    NUM_PINS-1:0]           rd_code;
  code_t  [   NUM_RANKS-1:0][    NUM_PINS-1:0]           wr_code;
  vref_t  [   NUM_RANKS-1:0][   NUM_LANES-1:0]           rd_vref;
  code_t  [   NUM_RANKS-1:0][   NUM_LANES-1:0]           gate_code;
  rdlat_t [   NUM_RANKS-1:0][   NUM_LANES-1:0]           rd_lat;
  code_t  [   NUM_RANKS-1:0][   NUM_LANES-1:0]           wck_code;
  code_t  [   NUM_RANKS-1:0][NUM_CHANNELS-1:0]           ca_code;
  logic   [NUM_CHANNELS-1:0][   NUM_RANKS-1:0][CS_W-1:0] trn_cs;
  rank_t  [   NUM_LANES-1:0]                             rd_rank;

  thn_top #(
      .NUM_RANKS      (NUM_RANKS),
      .PER_BIT_DESKEW (PER_BIT_DESKEW),
      .INBAND_TRACKING(INBAND_TRACKING)
  ) u_dut (
      .i_clk        (dif.clk),
      .i_rst_n      (dif.rst_n),
      .i_pclk       (apb.pclk),
      .i_presetn    (apb.presetn),
      .i_aon_rst_n  (dif.aon_rst_n),
      .i_scan_mode  (dif.scan_mode),
      .i_psel       (apb.psel),
      .i_penable    (apb.penable),
      .i_pwrite     (apb.pwrite),
      .i_paddr      (apb.paddr),
      .i_pwdata     (apb.pwdata),
      .i_pstrb      (apb.pstrb),
      .i_pprot      (apb.pprot),
      .o_pready     (apb.pready),
      .o_prdata     (apb.prdata),
      .o_pslverr    (apb.pslverr),
      .o_phyupd_req (dif.phyupd_req),
      .o_phyupd_type(dif.phyupd_type),
      .i_phyupd_ack (dif.phyupd_ack),
      .i_ctrlupd_req(dif.ctrlupd_req),
      .i_ctrlupd_fsp(dif.ctrlupd_fsp),
      .o_ctrlupd_ack(dif.ctrlupd_ack),
      .i_lp_req     (dif.lp_req),
      .i_lp_wakeup  (dif.lp_wakeup),
      .o_lp_ack     (dif.lp_ack),
      .o_trn_req    (dif.trn_req),
      .i_trn_gnt    (dif.trn_gnt),
      .o_trn_ca     (dif.trn_ca),
      .o_trn_cs     (trn_cs),
      .o_trn_valid  (dif.trn_valid),
      .o_wr_data    (dif.wr_data),
      .o_wr_en      (dif.wr_en),
      .o_raw_req    (dif.raw_req),
      .i_rd_data    (dif.rd_data),
      .i_rd_valid   (dif.rd_valid),
      .i_rd_capture (dif.rd_capture),
      .i_rd_rank    (rd_rank),
      .i_rd_early   (dif.rd_early),
      .i_rd_late    (dif.rd_late),
      .i_preamble   (dif.preamble),
      .o_rd_code    (rd_code),
      .o_wr_code    (wr_code),
      .o_rd_vref    (rd_vref),
      .o_gate_code  (gate_code),
      .o_rd_lat     (rd_lat),
      .o_wck_code   (wck_code),
      .o_ca_code    (ca_code),
      .o_intr       (dif.intr),
      .o_clk_en     (dif.clk_en)
  );

  // RANK DIMENSION
  // The interface always carries two ranks. A one-rank build reads zeros
  // on rank 1, and rank 1 is never addressed.
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_rd_rank
    assign rd_rank[lane] = (NUM_RANKS > 1) ? dif.rd_rank[lane] : '0;
  end

  for (genvar rank = 0; rank < MAX_RANKS; rank++) begin : g_rank
    if (rank < NUM_RANKS) begin : g_built
      assign dif.rd_code[rank]   = rd_code[rank];
      assign dif.wr_code[rank]   = wr_code[rank];
      assign dif.rd_vref[rank]   = rd_vref[rank];
      assign dif.gate_code[rank] = gate_code[rank];
      assign dif.rd_lat[rank]    = rd_lat[rank];
      assign dif.wck_code[rank]  = wck_code[rank];
      assign dif.ca_code[rank]   = ca_code[rank];
      for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_cs
        assign dif.trn_cs[channel][rank] = trn_cs[channel][rank];
      end
    end else begin : g_absent
      assign dif.rd_code[rank]   = '0;
      assign dif.wr_code[rank]   = '0;
      assign dif.rd_vref[rank]   = '0;
      assign dif.gate_code[rank] = '0;
      assign dif.rd_lat[rank]    = '0;
      assign dif.wck_code[rank]  = '0;
      assign dif.ca_code[rank]   = '0;
      for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_cs
        assign dif.trn_cs[channel][rank] = '0;
      end
    end
  end

  // TEST
  initial begin
    tb_env  env;
    build_t build;
    string  name;

    build.num_ranks = NUM_RANKS;
    build.per_bit_deskew = PER_BIT_DESKEW;
    build.inband_tracking = INBAND_TRACKING;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";

    env = new(apb, dif, build);
    env.coverage = new(cover_if, dif, apb, env.table_, build);
    env.coverage.start();
    run_test(env, name);
    $finish;
  end

endmodule
