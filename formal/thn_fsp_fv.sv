// Formal harness of thn_fsp at one rank: atomic SAVE and the switch bound.
module thn_fsp_fv
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 1
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic                                       i_aon_rst_n,
    input logic                                       i_save_req,
    input logic                                       i_reload_req,
    input logic                                       i_commit,
    input logic                                       i_commit_win_only,
    input logic                                       i_swap_req,
    input fsp_t                                       i_swap_fsp,
    input lane_state_t                                i_row,
    input osc_t        [NUM_RANKS-1:0][NUM_LANES-1:0] i_osc_base,
    input logic        [NUM_RANKS-1:0][NUM_LANES-1:0] i_osc_valid,
    input cfg_t                                       i_cfg_image,
    input logic                                       i_lock,
    input logic                                       i_ret_save_req,
    input logic                                       i_lp_req
);

  localparam int NUM_LIVE_ROWS = 2 * NUM_RANKS * NUM_LANES;
  localparam int BANK_W = 3;
  localparam int NUM_BANKS = NUM_FSP + 1;

  typedef logic [BANK_W-1:0] bank_t;

  // Encodings of thn_fsp
  localparam logic [3:0] S_IDLE = 4'd0;
  localparam logic [3:0] S_RET_CLEAR = 4'd1;
  localparam logic [3:0] S_WRITE = 4'd2;
  localparam logic [3:0] S_CFG_CAPTURE = 4'd3;
  localparam logic [3:0] S_CFG_WRITE = 4'd4;
  localparam logic [3:0] S_COMMIT = 4'd5;
  localparam logic [3:0] S_CFG_READ = 4'd6;
  localparam logic [3:0] S_READ = 4'd7;
  localparam logic [3:0] S_DRAIN = 4'd8;
  localparam logic [3:0] S_DONE = 4'd9;
  localparam logic [2:0] OP_SAVE = 3'd0;
  localparam logic [2:0] OP_RELOAD = 3'd1;
  localparam logic [2:0] OP_SWAP = 3'd2;
  localparam logic [2:0] OP_RET_SAVE = 3'd3;
  localparam logic [2:0] OP_RESTORE = 3'd4;
  localparam logic [2:0] RET_BANK = 3'd5;
  localparam logic [5:0] LIVE_ROWS = 6'(NUM_LIVE_ROWS);

  // Request to done of a switch. The worst case is a collapse save that
  // has just begun when the request rises, NUM_LIVE_ROWS + 9 cycles, then
  // the write-back and the load, 2 * NUM_LIVE_ROWS + 6, and one spare. A
  // save written again after an always-on reset starts the count again.
  localparam int SWAP_BOUND = 16 + 3 * NUM_LIVE_ROWS;

  // START IN RESET
  logic init = 1'b1;
  logic init_q = 1'b1;
  always_ff @(posedge i_clk) begin
    init   <= 1'b0;
    init_q <= init;
  end

  // DUT
  logic                      live_rst_n;
  row_sel_t                  row_sel;
  logic                      row_load;
  row_sel_t                  row_load_sel;
  lane_state_t               row_load_data;
  logic                      base_load;
  row_sel_t                  base_sel;
  osc_t                      base_value;
  logic                      base_valid;
  logic                      cfg_restore;
  cfg_t                      cfg_restore_data;
  logic                      lock_restore;
  logic                      save_done;
  logic                      reload_done;
  logic                      swap_done;
  logic                      ret_save_done;
  fsp_t                      live_fsp;
  logic        [NUM_FSP-1:0] fsp_valid;
  logic                      fsp_live_valid;
  logic                      live_owned;
  logic                      fsp_untrained;
  logic                      ret_valid;
  logic                      hold;
  logic                      busy;

  thn_fsp #(
      .NUM_RANKS(NUM_RANKS)
  ) u_fsp (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n && !init),
      .i_aon_rst_n       (i_aon_rst_n && !init),
      .i_live_rst_n      (live_rst_n),
      .i_save_req        (i_save_req),
      .o_save_done       (save_done),
      .i_reload_req      (i_reload_req),
      .o_reload_done     (reload_done),
      .i_commit          (i_commit),
      .i_commit_win_only (i_commit_win_only),
      .i_swap_req        (i_swap_req),
      .i_swap_fsp        (i_swap_fsp),
      .o_swap_done       (swap_done),
      .o_row_sel         (row_sel),
      .i_row             (i_row),
      .o_row_load        (row_load),
      .o_row_load_sel    (row_load_sel),
      .o_row_load_data   (row_load_data),
      .i_osc_base        (i_osc_base),
      .i_osc_valid       (i_osc_valid),
      .o_base_load       (base_load),
      .o_base_sel        (base_sel),
      .o_base_value      (base_value),
      .o_base_valid      (base_valid),
      .i_cfg_image       (i_cfg_image),
      .i_lock            (i_lock),
      .o_cfg_restore     (cfg_restore),
      .o_cfg_restore_data(cfg_restore_data),
      .o_lock_restore    (lock_restore),
      .i_ret_save_req    (i_ret_save_req),
      .o_ret_save_done   (ret_save_done),
      .i_lp_req          (i_lp_req),
      .o_live_fsp        (live_fsp),
      .o_fsp_valid       (fsp_valid),
      .o_fsp_live_valid  (fsp_live_valid),
      .o_live_owned      (live_owned),
      .o_fsp_untrained   (fsp_untrained),
      .o_ret_valid       (ret_valid),
      .o_hold            (hold),
      .o_busy            (busy)
  );

  // SRAM WRITES
  logic              rst_n;
  logic              aon_rst_n;
  logic              ram_write;
  logic [BANK_W-1:0] write_bank;
  logic [       4:0] write_row;
  logic              rename;

  assign rst_n      = i_rst_n && !init;
  assign aon_rst_n  = i_aon_rst_n && !init;
  assign live_rst_n = rst_n || (aon_rst_n && !ret_valid);
  assign ram_write  = u_fsp.ram_ce && u_fsp.ram_we;
  assign write_bank = u_fsp.ram_addr[7:5];
  assign write_row  = u_fsp.ram_addr[4:0];
  assign rename     = u_fsp.rename && rst_n && aon_rst_n;

  // HISTORY
  // Rows of the spare bank written since the operation, or its pass
  // written again after an always-on reset, began
  logic [NUM_LIVE_ROWS-1:0]             written;
  logic [      NUM_FSP-1:0][BANK_W-1:0] bank_q;
  logic [      NUM_FSP-1:0]             valid_q;
  logic                                 rename_q;
  fsp_t                                 live_q;
  logic                                 aon_rst_q;
  logic                                 swap_req_q;
  logic                                 hold_q;
  logic [              7:0]             swap_wait;

  always_ff @(posedge i_clk) begin
    if (!rst_n || !aon_rst_n || u_fsp.state_r == S_IDLE || u_fsp.redo) begin
      written <= '0;
    end else if (ram_write && write_bank == u_fsp.spare_r && int'(write_row) < NUM_LIVE_ROWS) begin
      written[write_row] <= 1'b1;
    end

    for (int fsp = 0; fsp < NUM_FSP; fsp++) begin
      bank_q[fsp] <= u_fsp.bank_r[fsp];
    end
    valid_q    <= u_fsp.valid_r;
    rename_q   <= rename;
    live_q     <= u_fsp.live_fsp_r;
    aon_rst_q  <= aon_rst_n;
    swap_req_q <= i_swap_req;
    hold_q     <= hold;

    if (!rst_n || !i_swap_req || swap_done || u_fsp.redo) begin
      swap_wait <= '0;
    end else if (swap_wait != '1) begin
      swap_wait <= swap_wait + 1'b1;
    end
  end

  logic swap_done_q;
  logic rst_n_q;
  fsp_t swap_fsp_q;
  always_ff @(posedge i_clk) begin
    swap_done_q <= swap_done;
    rst_n_q     <= rst_n;
    swap_fsp_q  <= i_swap_fsp;
  end

  // Flags of the live set across a core reset. A load is open from the
  // cycle after its first row until its done (a restore's done is the fall
  // of the hold), and a core reset that begins while one is open cuts it.
  logic load_open;
  logic load_done;
  logic load_cut;
  logic load_cut_q;
  logic live_rst_q;
  logic owned_q;
  logic dirty_q;

  assign load_done = swap_done || reload_done || (hold_q && !hold);
  assign load_cut  = load_open && !load_done;

  always_ff @(posedge i_clk) begin
    if (!rst_n || load_done) load_open <= 1'b0;
    else if (row_load) load_open <= 1'b1;
    load_cut_q <= load_cut;
    live_rst_q <= live_rst_n;
    owned_q    <= live_owned;
    dirty_q    <= u_fsp.dirty_r;
  end

  // ENVIRONMENT
  // The switch handshake of thn_apply: held with a stable target until its
  // done, dropped after it, and raised neither during a restore nor beside
  // a collapse save request, which the power manager holds back while a
  // switch is in progress.
`ifdef THN_FSP_BOUND
  always_comb begin
    if (!init) begin
      assume (!swap_req_q || swap_done_q || !rst_n_q || i_swap_req);
      assume (!(swap_req_q && i_swap_req) || i_swap_fsp == swap_fsp_q);
      assume (!(swap_done_q && swap_req_q) || !i_swap_req);
      assume (!(i_swap_req && !swap_req_q) || !hold_q);
      assume (!i_swap_req || !i_ret_save_req);
    end
  end
`endif

  // PROPERTIES
  always @(posedge i_clk) begin
    if (!init) begin
      for (int fsp = 0; fsp < NUM_FSP; fsp++) begin
        // Rows of a valid set point are never written
        assert (!(rst_n && ram_write && u_fsp.valid_r[fsp] && write_bank == u_fsp.bank_r[fsp]));

        // A set point changes its bank only by a rename, and its valid bit
        // rises only then
        assert (!aon_rst_q || bank_q[fsp] == u_fsp.bank_r[fsp]
                || (rename_q && live_q == fsp_t'(fsp)));
        assert (!aon_rst_q || valid_q[fsp] <= u_fsp.valid_r[fsp]);
        assert (!aon_rst_q || valid_q[fsp] == u_fsp.valid_r[fsp]
                || (rename_q && live_q == fsp_t'(fsp)));
      end

      // A rename takes a spare whose every live row this operation wrote
      assert (!rename || &written);

      // A save done that the parent passes on, outside an always-on reset,
      // comes with the valid bit or the retention flag set
      assert (!(save_done && aon_rst_n) || fsp_valid[live_fsp]);
      assert (!(ret_save_done && aon_rst_n) || ret_valid);

      // A core reset keeps the stored flag and the commit record, and one
      // that cuts a load leaves the live set marked as changed
      if (!init_q && live_rst_q && !rst_n_q) begin
        if (load_cut_q)
          assert (!live_owned && u_fsp.dirty_r);
          else assert (live_owned == owned_q && u_fsp.dirty_r == dirty_q);
      end

`ifdef THN_FSP_BOUND
      // A switch is done within the bound of its request
      assert (swap_wait <= 8'(SWAP_BOUND));
`endif
    end
  end

  // INDUCTION INVARIANTS
  function automatic logic banks_distinct(bank_t [NUM_FSP-1:0] banks, bank_t spare);
    logic [NUM_BANKS-1:0] seen;
    seen = '0;
    for (int fsp = 0; fsp < NUM_FSP; fsp++) begin
      if (int'(banks[fsp]) < NUM_BANKS) seen[banks[fsp]] = 1'b1;
    end
    if (int'(spare) < NUM_BANKS) seen[spare] = 1'b1;
    return &seen;
  endfunction

  logic writing_spare;
  assign writing_spare = u_fsp.state_r == S_WRITE && u_fsp.op_r != OP_RET_SAVE && u_fsp.aon_ok_r;

  always @(posedge i_clk) begin
    if (!init) begin
      assert (banks_distinct(u_fsp.bank_r, u_fsp.spare_r));
      assert (u_fsp.state_r <= S_DONE);
      assert (u_fsp.op_r <= OP_RESTORE);
      assert (u_fsp.state_r != S_WRITE || u_fsp.cnt_r <= LIVE_ROWS);
      assert (!writing_spare || u_fsp.bank_sel_r == u_fsp.spare_r);
      assert (u_fsp.state_r != S_WRITE || u_fsp.op_r != OP_RET_SAVE
              || u_fsp.bank_sel_r == RET_BANK);
      assert (u_fsp.aon_ok_r || u_fsp.state_r == S_IDLE || u_fsp.valid_r == '0);
      assert (!(u_fsp.state_r inside {S_RET_CLEAR, S_CFG_CAPTURE, S_CFG_WRITE})
              || u_fsp.op_r == OP_RET_SAVE);
      assert (!(u_fsp.state_r inside {S_WRITE, S_COMMIT})
              || u_fsp.op_r inside {OP_SAVE, OP_SWAP, OP_RET_SAVE});
      for (int row = 0; row < NUM_LIVE_ROWS; row++) begin
        assert (!writing_spare || written[row] == (row + 1 < int'(u_fsp.cnt_r)));
      end
      assert (u_fsp.state_r != S_COMMIT || u_fsp.op_r == OP_RET_SAVE
              || !u_fsp.aon_ok_r || &written);
      assert (!init_q || !load_open);
      assert (init_q || load_cut == u_fsp.loads_r);
      assert (!(u_fsp.state_r inside {S_CFG_READ, S_READ, S_DRAIN})
              || u_fsp.op_r inside {OP_RELOAD, OP_SWAP, OP_RESTORE});
      assert (!(u_fsp.ctl1_r.valid || u_fsp.ctl2_r.valid || u_fsp.loads_r)
              || u_fsp.state_r inside {S_CFG_READ, S_READ, S_DRAIN});
      assert (!(u_fsp.op_r == OP_RESTORE && u_fsp.state_r inside {S_CFG_READ, S_READ, S_DRAIN})
              || hold);
      assert (!(u_fsp.op_r == OP_RESTORE && u_fsp.state_r == S_DONE) || (hold_q && !hold));
    end
  end

endmodule
