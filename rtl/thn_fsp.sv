// Set-point store: saved rows per set point, switch, reload and the retention copy.
module thn_fsp
  import thn_pkg::*;
#(
    parameter int NUM_RANKS = 2
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_aon_rst_n,
    input logic i_live_rst_n, // flags of the live set, held through a core reset

    // Sequencer
    input  logic i_save_req,
    output logic o_save_done,       // the parent masks it in an always-on reset
    input  logic i_reload_req,
    output logic o_reload_done,
    input  logic i_commit,
    input  logic i_commit_win_only,

    // Switch, from the controller-update handshake
    input  logic i_swap_req,
    input  fsp_t i_swap_fsp,
    output logic o_swap_done,

    // Live rows of thn_apply
    output row_sel_t    o_row_sel,
    input  lane_state_t i_row,
    output logic        o_row_load,
    output row_sel_t    o_row_load_sel,
    output lane_state_t o_row_load_data,

    // Oscillator baselines of thn_drift
    input  osc_t     [NUM_RANKS-1:0][NUM_LANES-1:0] i_osc_base,
    input  logic     [NUM_RANKS-1:0][NUM_LANES-1:0] i_osc_valid,
    output logic                                    o_base_load,
    output row_sel_t                                o_base_sel,
    output osc_t                                    o_base_value,
    output logic                                    o_base_valid,

    // Written configuration and lock of thn_regs
    input  cfg_t i_cfg_image,
    input  logic i_lock,
    output logic o_cfg_restore,
    output cfg_t o_cfg_restore_data,
    output logic o_lock_restore,

    // Collapse save
    input  logic i_ret_save_req,
    output logic o_ret_save_done,  // the parent masks it in an always-on reset
    input  logic i_lp_req,

    // Status
    output fsp_t               o_live_fsp,
    output logic [NUM_FSP-1:0] o_fsp_valid,
    output logic               o_fsp_live_valid,
    output logic               o_live_owned,
    output logic               o_fsp_untrained,
    output logic               o_ret_valid,
    output logic               o_hold,
    output logic               o_busy
);

  // SRAM LAYOUT
  // Rows are {bank[2:0], rank, lane[2:0], kind}, kind 0 the code row and 1 the
  // window row. Banks 0 to 4 hold the four set points and one spare, bank 5 the
  // retention copy of the live rows, bank 6 the retention copy of the
  // configuration in its first four rows.
  localparam int RAM_DEPTH = 256;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int BANK_W = 3;
  localparam int OFFSET_W = RAM_ADDR_W - BANK_W;
  localparam int NUM_BANKS = NUM_FSP + 1;
  localparam logic [BANK_W-1:0] RET_BANK = 3'd5;
  localparam logic [BANK_W-1:0] CFG_BANK = 3'd6;
  localparam int CFG_ROWS = 4;
  localparam int IMAGE_W = CFG_ROWS * FSP_ROW_W;
  localparam int NUM_LIVE_ROWS = 2 * NUM_RANKS * NUM_LANES;
  localparam int CNT_W = OFFSET_W + 1;
  localparam logic [CNT_W-1:0] LIVE_ROWS = CNT_W'(NUM_LIVE_ROWS);
  localparam logic [CNT_W-1:0] LAST_LIVE_ROW = CNT_W'(NUM_LIVE_ROWS - 1);
  localparam logic [CNT_W-1:0] LAST_CFG_ROW = CNT_W'(CFG_ROWS - 1);
  localparam logic [OFFSET_W-1:0] LAST_CFG_OFFSET = OFFSET_W'(CFG_ROWS - 1);
  localparam int WIN_PAD = FSP_ROW_W - $bits(fsp_win_row_t);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [FSP_ROW_W-1:0] row_t;

  // STATES
  typedef logic [3:0] state_t;
  localparam state_t S_IDLE = 4'd0;
  localparam state_t S_RET_CLEAR = 4'd1;  // retention flag cleared before the first row
  localparam state_t S_WRITE = 4'd2;
  localparam state_t S_CFG_CAPTURE = 4'd3;
  localparam state_t S_CFG_WRITE = 4'd4;
  localparam state_t S_COMMIT = 4'd5;
  localparam state_t S_CFG_READ = 4'd6;
  localparam state_t S_READ = 4'd7;
  localparam state_t S_DRAIN = 4'd8;
  localparam state_t S_DONE = 4'd9;

  typedef logic [2:0] op_t;
  localparam op_t OP_SAVE = 3'd0;
  localparam op_t OP_RELOAD = 3'd1;
  localparam op_t OP_SWAP = 3'd2;
  localparam op_t OP_RET_SAVE = 3'd3;
  localparam op_t OP_RESTORE = 3'd4;

  // Saved image of the configuration rows
  typedef struct packed {
    logic [IMAGE_W-$bits(cfg_t)-4:0] pad;
    logic                            dirty;
    logic                            owned;
    logic                            lock;
    cfg_t                            cfg;
  } image_t;

  // Read pipeline control, one stage per SRAM cycle
  typedef struct packed {
    logic                valid;
    logic                cfg;
    logic [OFFSET_W-1:0] offset;
  } read_ctl_t;

  // DECLARATIONS
  state_t                         state_r;
  state_t                         state_nxt;
  op_t                            op_r;
  op_t                            op_nxt;
  logic          [     CNT_W-1:0] cnt_r;
  logic          [     CNT_W-1:0] cnt_nxt;
  bank_t                          bank_sel_r;
  bank_t                          bank_sel_nxt;
  fsp_t                           target_r;
  fsp_t                           target_nxt;
  logic                           loaded_r;
  logic                           loaded_nxt;
  logic                           aon_ok_r;  // no always-on reset since the operation began
  logic                           hold_r;
  logic                           hold_nxt;
  logic                           owned_r;
  logic                           owned_nxt;
  logic                           dirty_r;
  logic                           dirty_nxt;
  logic                           loads_r;  // rows loaded, flags not yet final
  logic                           loads_nxt;
  logic                           saved_r;  // collapse save done since the core reset
  logic                           saved_nxt;

  read_ctl_t                      ctl1_r;
  read_ctl_t                      ctl2_r;
  read_ctl_t                      ctl_issue;
  row_t                           rdata;
  row_t                           rdata_r;
  fsp_code_row_t                  code_hold_r;
  logic          [   IMAGE_W-1:0] image_r;
  logic                           cfg_restore_r;

  logic                           ram_ce;
  logic                           ram_we;
  logic          [RAM_ADDR_W-1:0] ram_addr;
  row_t                           ram_wdata;

  logic          [  OFFSET_W-1:0] write_offset;
  rank_t                          write_rank;
  lane_t                          write_lane;
  fsp_code_row_t                  write_code;
  image_t                         image_capture;
  // The pad bits of the restored image are never read
  // verilator lint_off UNUSEDSIGNAL
  image_t                         image_restored;
  // verilator lint_on UNUSEDSIGNAL

  // Always-on state
  logic          [   NUM_FSP-1:0] valid_r;
  bank_t         [   NUM_FSP-1:0] bank_r;
  bank_t                          spare_r;
  fsp_t                           live_fsp_r;
  logic                           ret_valid_r;

  logic                           rename;
  logic                           set_ret;
  logic                           clear_ret;
  logic                           make_live;
  logic                           redo;  // an always-on reset cut the save

  // SRAM
  thn_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(FSP_ROW_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(rdata)
  );

  // WRITE DATA
  // Row n is written in count n + 1, one cycle after thn_apply has shown the
  // lane selected by count n.
  assign write_offset = OFFSET_W'(cnt_r - 1'b1);
  assign write_lane   = write_offset[3:1];
  assign write_rank   = (NUM_RANKS > 1) ? rank_t'(write_offset[4]) : '0;

  always_comb begin
    write_code           = i_row.code;
    write_code.osc_base  = i_osc_base[write_rank][write_lane];
    write_code.osc_valid = i_osc_valid[write_rank][write_lane];
  end

  always_comb begin
    image_capture       = '0;
    image_capture.cfg   = i_cfg_image;
    image_capture.lock  = i_lock;
    image_capture.owned = owned_r;
    image_capture.dirty = dirty_r;
  end

  // SRAM ACCESS
  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = {bank_sel_r, cnt_r[OFFSET_W-1:0]};
    ram_wdata = '0;
    ctl_issue = '0;
    case (state_r)
      S_WRITE: begin
        ram_ce   = cnt_r != '0;
        ram_we   = 1'b1;
        ram_addr = {bank_sel_r, write_offset};
        if (write_offset[0]) begin
          ram_wdata = {{WIN_PAD{1'b0}}, i_row.win};
        end else begin
          ram_wdata = write_code;
        end
      end
      S_CFG_WRITE: begin
        ram_ce    = 1'b1;
        ram_we    = 1'b1;
        ram_addr  = {CFG_BANK, cnt_r[OFFSET_W-1:0]};
        ram_wdata = image_r[int'(cnt_r[1:0])*FSP_ROW_W+:FSP_ROW_W];
      end
      S_CFG_READ: begin
        ram_ce    = 1'b1;
        ram_addr  = {CFG_BANK, cnt_r[OFFSET_W-1:0]};
        ctl_issue = '{valid: 1'b1, cfg: 1'b1, offset: cnt_r[OFFSET_W-1:0]};
      end
      S_READ: begin
        ram_ce    = 1'b1;
        ctl_issue = '{valid: 1'b1, cfg: 1'b0, offset: cnt_r[OFFSET_W-1:0]};
      end
      default: begin
      end
    endcase
  end

  // CONTROL
  always_comb begin
    state_nxt    = state_r;
    op_nxt       = op_r;
    cnt_nxt      = cnt_r;
    bank_sel_nxt = bank_sel_r;
    target_nxt   = target_r;
    loaded_nxt   = loaded_r;
    hold_nxt     = hold_r;
    owned_nxt    = owned_r;
    dirty_nxt    = dirty_r;
    saved_nxt    = saved_r;
    rename       = 1'b0;
    set_ret      = 1'b0;
    clear_ret    = 1'b0;
    make_live    = 1'b0;

    // A training commit makes the live set differ from the stored rows
    if (i_commit && !i_commit_win_only) begin
      owned_nxt = 1'b0;
      dirty_nxt = 1'b1;
    end

    // The collapse did not happen, so the copy is stale
    if (saved_r && !i_lp_req) begin
      saved_nxt = 1'b0;
      clear_ret = 1'b1;
    end

    if (!aon_ok_r) begin
      owned_nxt = 1'b0;
    end

    case (state_r)
      S_IDLE: begin
        cnt_nxt    = '0;
        loaded_nxt = 1'b0;
        if (hold_r) begin
          if (ret_valid_r) begin
            op_nxt    = OP_RESTORE;
            state_nxt = S_CFG_READ;
          end else begin
            hold_nxt = 1'b0;
          end
        end else if (i_ret_save_req) begin
          op_nxt    = OP_RET_SAVE;
          state_nxt = S_RET_CLEAR;
        end else if (i_swap_req) begin
          op_nxt     = OP_SWAP;
          target_nxt = i_swap_fsp;
          if (valid_r[live_fsp_r] && owned_r) begin
            bank_sel_nxt = spare_r;
            state_nxt    = S_WRITE;
          end else if (valid_r[i_swap_fsp]) begin
            bank_sel_nxt = bank_r[i_swap_fsp];
            state_nxt    = S_READ;
          end else begin
            state_nxt = S_DRAIN;
          end
        end else if (i_reload_req) begin
          op_nxt       = OP_RELOAD;
          bank_sel_nxt = bank_r[live_fsp_r];
          state_nxt    = (valid_r[live_fsp_r] && dirty_r) ? S_READ : S_DRAIN;
        end else if (i_save_req) begin
          op_nxt       = OP_SAVE;
          bank_sel_nxt = spare_r;
          state_nxt    = S_WRITE;
        end
      end

      S_RET_CLEAR: begin
        clear_ret    = 1'b1;
        saved_nxt    = 1'b0;
        bank_sel_nxt = RET_BANK;
        state_nxt    = S_WRITE;
      end

      S_WRITE: begin
        cnt_nxt = cnt_r + 1'b1;
        if (cnt_r == LIVE_ROWS) begin
          cnt_nxt   = '0;
          state_nxt = (op_r == OP_RET_SAVE) ? S_CFG_CAPTURE : S_COMMIT;
        end
      end

      S_CFG_CAPTURE: begin
        state_nxt = S_CFG_WRITE;
      end

      S_CFG_WRITE: begin
        cnt_nxt = cnt_r + 1'b1;
        if (cnt_r == LAST_CFG_ROW) begin
          cnt_nxt   = '0;
          state_nxt = S_COMMIT;
        end
      end

      // The new rows count only from this edge, so a reset before it leaves
      // the old rows and their valid bit as they were.
      S_COMMIT: begin
        state_nxt = S_DONE;
        if (op_r == OP_RET_SAVE) begin
          set_ret   = aon_ok_r;
          saved_nxt = aon_ok_r;
        end else begin
          rename = aon_ok_r;
          if (op_r == OP_SAVE) begin
            owned_nxt = aon_ok_r;
            dirty_nxt = 1'b0;
          end else if (valid_r[target_r]) begin
            bank_sel_nxt = (target_r == live_fsp_r) ? spare_r : bank_r[target_r];
            state_nxt    = S_READ;
          end else begin
            state_nxt = S_DRAIN;
          end
        end
      end

      S_CFG_READ: begin
        cnt_nxt = cnt_r + 1'b1;
        if (cnt_r == LAST_CFG_ROW) begin
          cnt_nxt      = '0;
          bank_sel_nxt = RET_BANK;
          state_nxt    = S_READ;
        end
      end

      S_READ: begin
        cnt_nxt    = cnt_r + 1'b1;
        loaded_nxt = 1'b1;
        if (cnt_r == LAST_LIVE_ROW) begin
          cnt_nxt   = '0;
          state_nxt = S_DRAIN;
        end
      end

      // A SAVE or collapse save that an always-on reset met writes its rows
      // again, because its commit was dropped or cleared. Ending it would
      // report a set point or a retention copy that is not there.
      S_DONE: begin
        state_nxt = S_IDLE;
        if (redo) begin
          cnt_nxt      = '0;
          bank_sel_nxt = spare_r;
          state_nxt    = (op_r == OP_RET_SAVE) ? S_RET_CLEAR : S_WRITE;
        end
      end

      S_DRAIN: begin
        if (!ctl1_r.valid && !ctl2_r.valid && !cfg_restore_r) begin
          state_nxt = S_DONE;
          case (op_r)
            OP_RESTORE: begin
              clear_ret = 1'b1;
              hold_nxt  = 1'b0;
            end
            OP_SWAP: begin
              make_live = 1'b1;
              owned_nxt = loaded_r && aon_ok_r;
              dirty_nxt = 1'b0;
            end
            OP_RELOAD: begin
              if (loaded_r) begin
                owned_nxt = aon_ok_r;
                dirty_nxt = 1'b0;
              end
            end
            default: begin
            end
          endcase
        end
      end

      default: begin
        state_nxt = S_IDLE;
      end
    endcase

    // The restored flags replace the reset ones
    if (cfg_restore_r) begin
      owned_nxt = image_restored.owned;
      dirty_nxt = image_restored.dirty;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= S_IDLE;
      op_r       <= OP_SAVE;
      cnt_r      <= '0;
      bank_sel_r <= '0;
      target_r   <= '0;
      loaded_r   <= 1'b0;
      loads_r    <= 1'b0;
      hold_r     <= 1'b1;
      saved_r    <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      op_r       <= op_nxt;
      cnt_r      <= cnt_nxt;
      bank_sel_r <= bank_sel_nxt;
      target_r   <= target_nxt;
      loaded_r   <= loaded_nxt;
      loads_r    <= loads_nxt;
      hold_r     <= hold_nxt;
      saved_r    <= saved_nxt;
    end
  end

  // FLAGS OF THE LIVE SET
  // They describe the live codes, which a core reset keeps. A core reset
  // that cuts a load leaves a live set made of two sets, so it counts as a
  // change of the live set and the next reload or switch does not take it
  // for stored rows.
  assign loads_nxt = (loads_r || o_row_load) && !(state_r == S_DRAIN && state_nxt == S_DONE);

  always_ff @(posedge i_clk) begin
    if (!i_live_rst_n) begin
      owned_r <= 1'b0;
      dirty_r <= 1'b0;
    end else if (i_rst_n) begin
      owned_r <= owned_nxt;
      dirty_r <= dirty_nxt;
    end else if (loads_r) begin
      owned_r <= 1'b0;
      dirty_r <= 1'b1;
    end
  end

  // An always-on reset during an operation keeps it from touching the
  // always-on state, whose bank pointers may have changed under it. A core
  // reset ends every operation, so the store leaves it with the flag set.
  always_ff @(posedge i_clk) begin
    if (!i_aon_rst_n) begin
      aon_ok_r <= 1'b0;
    end else if (!i_rst_n || state_r == S_IDLE || redo) begin
      aon_ok_r <= 1'b1;
    end
  end

  // READ PIPELINE
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctl1_r        <= '0;
      ctl2_r        <= '0;
      cfg_restore_r <= 1'b0;
    end else begin
      ctl1_r        <= ctl_issue;
      ctl2_r        <= ctl1_r;
      cfg_restore_r <= ctl2_r.valid && ctl2_r.cfg && ctl2_r.offset == LAST_CFG_OFFSET;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctl1_r.valid) begin
      rdata_r <= rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_hold_r <= '0;
      image_r     <= '0;
    end else if (state_r == S_CFG_CAPTURE) begin
      image_r <= image_capture;
    end else if (ctl2_r.valid && ctl2_r.cfg) begin
      image_r[int'(ctl2_r.offset[1:0])*FSP_ROW_W+:FSP_ROW_W] <= rdata_r;
    end else if (ctl2_r.valid && !ctl2_r.offset[0]) begin
      code_hold_r <= fsp_code_row_t'(rdata_r);
    end
  end

  assign image_restored = image_t'(image_r);

  // ALWAYS-ON STATE
  always_ff @(posedge i_clk) begin
    if (!i_aon_rst_n) begin
      valid_r     <= '0;
      spare_r     <= bank_t'(NUM_FSP);
      live_fsp_r  <= '0;
      ret_valid_r <= 1'b0;
      for (int fsp = 0; fsp < NUM_FSP; fsp++) begin
        bank_r[fsp] <= bank_t'(fsp);
      end
    end else if (i_rst_n) begin
      if (rename) begin
        bank_r[live_fsp_r]  <= spare_r;
        spare_r             <= bank_r[live_fsp_r];
        valid_r[live_fsp_r] <= 1'b1;
      end
      if (make_live && aon_ok_r) begin
        live_fsp_r <= target_r;
      end
      if (set_ret) begin
        ret_valid_r <= 1'b1;
      end else if (clear_ret) begin
        ret_valid_r <= 1'b0;
      end
    end
  end

  // OUTPUTS
  assign o_row_sel = row_sel_t'(cnt_r[OFFSET_W-1:1]);
  assign o_row_load = ctl2_r.valid && !ctl2_r.cfg && ctl2_r.offset[0];
  assign o_row_load_sel = row_sel_t'(ctl2_r.offset[OFFSET_W-1:1]);
  assign o_row_load_data = '{
          win: fsp_win_row_t'(rdata_r[$bits(fsp_win_row_t)-1:0]),
          code: code_hold_r
      };
  assign o_base_load = o_row_load;
  assign o_base_sel = o_row_load_sel;
  assign o_base_value = code_hold_r.osc_base;
  assign o_base_valid = code_hold_r.osc_valid;

  assign o_cfg_restore = cfg_restore_r;
  assign o_cfg_restore_data = image_restored.cfg;
  assign o_lock_restore = image_restored.lock;

  assign redo = state_r == S_DONE && (op_r == OP_SAVE || op_r == OP_RET_SAVE)
             && (!aon_ok_r || !i_aon_rst_n);
  // The save dones leave out an always-on reset of their own cycle, which the
  // parent masks, to keep the reset port off every path to an output port.
  assign o_save_done = state_r == S_DONE && op_r == OP_SAVE && aon_ok_r;
  assign o_reload_done = state_r == S_DONE && op_r == OP_RELOAD;
  assign o_swap_done = state_r == S_DONE && op_r == OP_SWAP;
  assign o_ret_save_done = state_r == S_DONE && op_r == OP_RET_SAVE && aon_ok_r;
  assign o_fsp_untrained = o_swap_done && !loaded_r;

  assign o_live_fsp = live_fsp_r;
  assign o_fsp_valid = valid_r;
  assign o_fsp_live_valid = valid_r[live_fsp_r];
  assign o_live_owned = owned_r;
  assign o_ret_valid = ret_valid_r;
  assign o_hold = hold_r;
  assign o_busy = state_r != S_IDLE;

  // ASSERTIONS
`ifndef SYNTHESIS
  if ($bits(image_t) != IMAGE_W || $bits(fsp_code_row_t) != FSP_ROW_W) begin : g_size_check
    $error("thn_fsp: rows do not fit the SRAM width");
  end

  // The four set points and the spare always name five different banks
  function automatic logic banks_distinct(bank_t [NUM_FSP-1:0] banks, bank_t spare);
    logic [NUM_BANKS-1:0] seen;
    seen = '0;
    for (int fsp = 0; fsp < NUM_FSP; fsp++) begin
      if (int'(banks[fsp]) < NUM_BANKS) seen[banks[fsp]] = 1'b1;
    end
    if (int'(spare) < NUM_BANKS) seen[spare] = 1'b1;
    return &seen;
  endfunction

  thn_fsp_banks_permuted :
  assert property (@(posedge i_clk) disable iff (!i_aon_rst_n) banks_distinct(bank_r, spare_r))
  else $error("thn_fsp: two set points share a bank");

  thn_fsp_no_write_to_live_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_aon_rst_n)
    ram_ce && ram_we && aon_ok_r && ram_addr[RAM_ADDR_W-1-:BANK_W] < bank_t'(NUM_BANKS)
      |-> ram_addr[RAM_ADDR_W-1-:BANK_W] == spare_r)
  else $error("thn_fsp: a set-point row written outside the spare bank");

  thn_fsp_ret_cleared_before_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ram_ce && ram_we && ram_addr[RAM_ADDR_W-1-:BANK_W] >= RET_BANK |-> !ret_valid_r)
  else $error("thn_fsp: retention row written under a set flag");

  thn_fsp_save_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_save_done && i_aon_rst_n && i_save_req |=> !i_save_req)
  else $error("thn_fsp: save request held past its done");

  thn_fsp_reload_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reload_done && i_reload_req |=> !i_reload_req)
  else $error("thn_fsp: reload request held past its done");

  thn_fsp_swap_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_swap_done && i_swap_req |=> !i_swap_req)
  else $error("thn_fsp: swap request held past its done");

  thn_fsp_ret_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ret_save_done && i_aon_rst_n && i_ret_save_req |=> !i_ret_save_req)
  else $error("thn_fsp: collapse-save request held past its done");

  thn_fsp_save_done_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_aon_rst_n)
    o_save_done |-> valid_r[live_fsp_r])
  else $error("thn_fsp: SAVE done with the set point invalid");

  thn_fsp_ret_done_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_aon_rst_n)
    o_ret_save_done |-> ret_valid_r)
  else $error("thn_fsp: collapse save done with the retention flag clear");

  thn_fsp_swap_target_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_swap_req && !o_swap_done |=> $stable(
      i_swap_fsp
  ) || !i_swap_req)
  else $error("thn_fsp: switch target changed under the request");

  thn_fsp_no_load_untrained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_row_load && op_r == OP_SWAP |-> valid_r[target_r])
  else $error("thn_fsp: rows of an untrained set point loaded");

  // Atomic SAVE. The rows of a valid set point are never written, its bank
  // and valid bit change only by a rename, and a rename takes a spare bank
  // that the same operation has filled.
  localparam int LIVE_ROW_W = $clog2(NUM_LIVE_ROWS);

  logic [NUM_LIVE_ROWS-1:0] spare_written_r;
  logic [              7:0] swap_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_aon_rst_n || state_r == S_IDLE || redo) begin
      spare_written_r <= '0;
    end else if (ram_ce && ram_we && ram_addr[RAM_ADDR_W-1-:BANK_W] == spare_r
                 && int'(ram_addr[OFFSET_W-1:0]) < NUM_LIVE_ROWS) begin
      spare_written_r[ram_addr[LIVE_ROW_W-1:0]] <= 1'b1;
    end
  end

  for (genvar fsp = 0; fsp < NUM_FSP; fsp++) begin : g_atomic
    thn_fsp_valid_rows_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(ram_ce && ram_we && valid_r[fsp] && ram_addr[RAM_ADDR_W-1-:BANK_W] == bank_r[fsp]))
    else $error("thn_fsp: rows of valid set point %0d written", fsp);

    thn_fsp_bank_moves_on_rename :
    assert property (@(posedge i_clk) disable iff (!i_aon_rst_n) $past(
        i_aon_rst_n
    ) && ($changed(
        bank_r[fsp]
    ) || $rose(
        valid_r[fsp]
    )) |-> $past(
        rename && i_rst_n
    ) && $past(
        live_fsp_r
    ) == fsp_t'(fsp))
    else $error("thn_fsp: bank of set point %0d changed outside a rename", fsp);
  end

  thn_fsp_rename_full_spare :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_aon_rst_n)
    rename |-> &spare_written_r)
  else $error("thn_fsp: spare bank renamed before every row was written");

  // Switch bound, from the request to its done. A restore holds switches
  // off and is not counted, and a SAVE written again after an always-on
  // reset starts the count again.
  localparam logic [7:0] SWAP_BOUND = 8'(16 + 3 * NUM_LIVE_ROWS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_swap_req || o_swap_done || hold_r || redo) begin
      swap_wait_r <= '0;
    end else if (swap_wait_r != '1) begin
      swap_wait_r <= swap_wait_r + 1'b1;
    end
  end

  thn_fsp_swap_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) swap_wait_r <= SWAP_BOUND)
  else $error("thn_fsp: switch not done within %0d cycles of its request", SWAP_BOUND);

  thn_fsp_flags_kept_in_reset :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n) !i_rst_n && !loads_r |=> $stable(
      owned_r
  ) && $stable(
      dirty_r
  ))
  else $error("thn_fsp: flags of the live set changed in a core reset");

  thn_fsp_cut_load_dirty :
  assert property (@(posedge i_clk) disable iff (!i_live_rst_n)
    !i_rst_n && loads_r |=> !owned_r && dirty_r)
  else $error("thn_fsp: a load cut by a core reset left the live set marked as stored");

  thn_fsp_hold_until_restored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      o_hold
  ) |-> !ret_valid_r && state_r != S_CFG_READ && state_r != S_READ)
  else $error("thn_fsp: hold released with the restore unfinished");
`endif

endmodule
