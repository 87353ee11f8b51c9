// Reset of the synthesized netlist from an unknown state, every control output checked for X and Z.
`timescale 1ps / 1ps

module tb_gls_reset;
  import thn_pkg::*;

  // DEFAULT BUILD
  localparam int NUM_RANKS = 2;
  localparam int CORE_PERIOD = 1739;
  localparam int APB_PERIOD = 5000;
  localparam int RESET_CYCLES = 16;  // at least 4 cycles of both clocks
  localparam int EXIT_CYCLES = 3;  // the core leaves reset 2 cycles after i_rst_n rises
  localparam int CHECK_CYCLES = 200;

  // CLOCKS AND RESETS
  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;
  logic aon_rst_n;

  initial begin
    clk = 1'b0;
    forever #(CORE_PERIOD / 2) clk = !clk;
  end

  initial begin
    pclk = 1'b0;
    forever #(APB_PERIOD / 2) pclk = !pclk;
  end

  // PORTS
  logic                                                      pready;
  logic       [            31:0]                             prdata;
  logic                                                      pslverr;
  logic                                                      phyupd_req;
  logic       [             1:0]                             phyupd_type;
  logic                                                      ctrlupd_ack;
  logic                                                      lp_ack;
  logic                                                      trn_req;
  ca_frame_t  [NUM_CHANNELS-1:0]                             trn_ca;
  logic       [NUM_CHANNELS-1:0][   NUM_RANKS-1:0][CS_W-1:0] trn_cs;
  logic       [NUM_CHANNELS-1:0]                             trn_valid;
  lane_data_t [   NUM_LANES-1:0]                             wr_data;
  lane_mask_t                                                wr_en;
  lane_mask_t                                                raw_req;
  code_t      [   NUM_RANKS-1:0][    NUM_PINS-1:0]           rd_code;
  code_t      [   NUM_RANKS-1:0][    NUM_PINS-1:0]           wr_code;
  vref_t      [   NUM_RANKS-1:0][   NUM_LANES-1:0]           rd_vref;
  code_t      [   NUM_RANKS-1:0][   NUM_LANES-1:0]           gate_code;
  rdlat_t     [   NUM_RANKS-1:0][   NUM_LANES-1:0]           rd_lat;
  code_t      [   NUM_RANKS-1:0][   NUM_LANES-1:0]           wck_code;
  code_t      [   NUM_RANKS-1:0][NUM_CHANNELS-1:0]           ca_code;
  logic       [    NUM_INTR-1:0]                             intr;
  logic       [             5:0]                             clk_en;

  // Every input but the clocks and resets is held at zero
  thn_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_pclk       (pclk),
      .i_presetn    (presetn),
      .i_aon_rst_n  (aon_rst_n),
      .i_scan_mode  (1'b0),
      .i_psel       (1'b0),
      .i_penable    (1'b0),
      .i_pwrite     (1'b0),
      .i_paddr      (12'd0),
      .i_pwdata     (32'd0),
      .i_pstrb      (4'd0),
      .i_pprot      (3'd0),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_phyupd_req (phyupd_req),
      .o_phyupd_type(phyupd_type),
      .i_phyupd_ack (1'b0),
      .i_ctrlupd_req(1'b0),
      .i_ctrlupd_fsp('0),
      .o_ctrlupd_ack(ctrlupd_ack),
      .i_lp_req     (1'b0),
      .i_lp_wakeup  (4'd0),
      .o_lp_ack     (lp_ack),
      .o_trn_req    (trn_req),
      .i_trn_gnt    (1'b0),
      .o_trn_ca     (trn_ca),
      .o_trn_cs     (trn_cs),
      .o_trn_valid  (trn_valid),
      .o_wr_data    (wr_data),
      .o_wr_en      (wr_en),
      .o_raw_req    (raw_req),
      .i_rd_data    ('0),
      .i_rd_valid   ('0),
      .i_rd_capture ('0),
      .i_rd_rank    ('0),
      .i_rd_early   ('0),
      .i_rd_late    ('0),
      .i_preamble   ('0),
      .o_rd_code    (rd_code),
      .o_wr_code    (wr_code),
      .o_rd_vref    (rd_vref),
      .o_gate_code  (gate_code),
      .o_rd_lat     (rd_lat),
      .o_wck_code   (wck_code),
      .o_ca_code    (ca_code),
      .o_intr       (intr),
      .o_clk_en     (clk_en)
  );

  // CHECKS
  int errors;
  int checks;
  int data_unknown;

  task automatic check(string name, logic [8191:0] value, int width);
    logic [8191:0] known;
    checks++;
    known = value;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (known[bit_index] !== 1'b0 && known[bit_index] !== 1'b1) begin
        errors++;
        $display("TEST FAILED: %s bit %0d is %b at %0t", name, bit_index, known[bit_index], $time);
        return;
      end
    end
  endtask

  function automatic int unknown_bits(logic [8191:0] value, int width);
    int count;
    count = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) count++;
    end
    return count;
  endfunction

  task automatic check_outputs();
    check("o_pready", pready, 1);
    check("o_pslverr", pslverr, 1);
    check("o_phyupd_req", phyupd_req, 1);
    check("o_phyupd_type", phyupd_type, 2);
    check("o_ctrlupd_ack", ctrlupd_ack, 1);
    check("o_lp_ack", lp_ack, 1);
    check("o_trn_req", trn_req, 1);
    check("o_trn_cs", trn_cs, $bits(trn_cs));
    check("o_trn_valid", trn_valid, $bits(trn_valid));
    check("o_wr_en", wr_en, $bits(wr_en));
    check("o_raw_req", raw_req, $bits(raw_req));
    check("o_intr", intr, $bits(intr));
    check("o_clk_en", clk_en, $bits(clk_en));
    check("o_rd_code", rd_code, $bits(rd_code));
    check("o_wr_code", wr_code, $bits(wr_code));
    check("o_rd_vref", rd_vref, $bits(rd_vref));
    check("o_gate_code", gate_code, $bits(gate_code));
    check("o_rd_lat", rd_lat, $bits(rd_lat));
    check("o_wck_code", wck_code, $bits(wck_code));
    check("o_ca_code", ca_code, $bits(ca_code));
  endtask

  // STIMULUS
  initial begin
    errors    = 0;
    checks    = 0;
    rst_n     = 1'b0;
    presetn   = 1'b0;
    aon_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n     = 1'b1;
    presetn   = 1'b1;
    aon_rst_n = 1'b1;
    repeat (EXIT_CYCLES) @(negedge clk);

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      check_outputs();
      @(negedge clk);
    end

    // The data buses have no reset value, so they are counted but not required
    data_unknown = unknown_bits(wr_data, $bits(wr_data)) + unknown_bits(trn_ca, $bits(trn_ca)) +
        unknown_bits(prdata, $bits(prdata));
    $display("gls_reset: %0d port checks over %0d cycles, %0d errors, %0d unknown data bits",
             checks, CHECK_CYCLES, errors, data_unknown);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
