// APB driver and register reference model for the register block testbench.
package tb_regs_pkg;
  import thn_pkg::*;

  // MAP CONSTANTS
  localparam bit [11:0] A_ID = 12'h000;
  localparam bit [11:0] A_CTRL = 12'h004;
  localparam bit [11:0] A_STATUS = 12'h008;
  localparam bit [11:0] A_LOCK = 12'h00C;
  localparam bit [11:0] A_INTR_STATE = 12'h010;
  localparam bit [11:0] A_INTR_ENABLE = 12'h014;
  localparam bit [11:0] A_INTR_TEST = 12'h018;
  localparam bit [11:0] A_ERR_INFO = 12'h01C;
  localparam bit [11:0] A_RES_SEL = 12'h100;
  localparam bit [11:0] A_RES_CODE = 12'h104;
  localparam bit [11:0] A_RES_RD_WIN = 12'h108;
  localparam bit [11:0] A_RES_WR_WIN = 12'h10C;
  localparam bit [11:0] A_RES_LANE = 12'h110;
  localparam bit [11:0] A_RES_LANE2 = 12'h114;
  localparam bit [11:0] A_RES_ERRCNT = 12'h118;
  localparam bit [11:0] A_TRAIN_CYCLES = 12'h11C;
  localparam bit [11:0] A_MRR_DATA = 12'h120;
  localparam bit [11:0] A_FSP_STATUS = 12'h124;
  localparam bit [11:0] A_HOLD_INFO = 12'h128;
  localparam bit [11:0] A_TABLE = 12'h800;
  localparam bit [31:0] ID_EXPECTED = 32'h5448_0100;
  localparam int LAST_PIN = 71;

  typedef enum {
    K_UNMAPPED,
    K_RO,
    K_RW,
    K_CTRL,
    K_LOCK,
    K_W1C,
    K_TEST,
    K_RSVD,
    K_RES_SEL,
    K_TABLE
  } kind_e;

  // Values the block reads from its inputs at the time of an access
  typedef struct {
    seq_status_t status;
    bit [1:0]    live_fsp;
    bit [3:0]    fsp_valid;
    res_t        res;
    bit [15:0]   errcnt;
    bit [31:0]   train_cycles;
    bit [7:0]    mrr_data;
    bit          mrr_seen;
    bit          core_hold;
    bit          ret_valid;
    bit          live_owned;
    hold_info_t  hold_info;
  } ext_t;

  // STAND-IN DATA
  function automatic bit [31:0] mix(bit [31:0] value);
    bit [31:0] x;
    x = value ^ 32'h9E37_79B9;
    x = x ^ (x >> 16);
    x = x * 32'h85EB_CA6B;
    x = x ^ (x >> 13);
    x = x * 32'hC2B2_AE35;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // Result record that the thn_apply stand-in returns for one select
  function automatic res_t res_of(res_sel_t sel, bit [31:0] salt);
    res_t res;
    bit [31:0] h0, h1, h2, h3;
    h0             = mix({salt[23:0], sel});
    h1             = mix(h0);
    h2             = mix(h1);
    h3             = mix(h2);
    res.rd_code    = h0[9:0];
    res.wr_code    = h0[25:16];
    res.rd_left    = h1[6:0];
    res.rd_right   = h1[14:8];
    res.wr_left    = h1[22:16];
    res.wr_right   = h1[30:24];
    res.two_region = h1[31];
    res.rd_vref    = h2[6:0];
    res.wr_vref    = h2[14:8];
    res.rd_lat     = h2[21:16];
    res.gate_code  = h3[9:0];
    res.wck_code   = h3[19:10];
    res.ca_code    = h3[29:20];
    return res;
  endfunction

  // APB DRIVER
  class apb_driver;
    virtual tb_regs_apb_if vif;
    int unsigned timeout_cycles;
    int unsigned timeouts;

    function new(virtual tb_regs_apb_if vif);
      this.vif = vif;
      timeout_cycles = 5000;
      timeouts = 0;
    endfunction

    task automatic go_idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'($urandom);
      vif.paddr   <= 12'($urandom);
      vif.pwdata  <= $urandom;
      vif.pstrb   <= 4'($urandom);
    endtask

    // One access. With aligned set the caller is already on a rising edge
    // and the setup phase starts there. done is 0 when an APB reset cut the
    // access, in which case the master drops it like any reset master would.
    task automatic access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                           input bit [3:0] strb, input bit aligned, output bit [31:0] rdata,
                           output bit err, output bit done);
      int unsigned waited;
      rdata = '0;
      err = 1'b0;
      done = 1'b0;
      waited = 0;
      if (!aligned) @(posedge vif.pclk);
      while (!vif.presetn) @(posedge vif.pclk);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= addr;
      vif.pwdata  <= write ? wdata : $urandom;
      vif.pstrb   <= write ? strb : 4'h0;
      vif.pprot   <= 3'($urandom);
      @(posedge vif.pclk);
      if (!vif.presetn) begin
        go_idle();
        return;
      end
      vif.penable <= 1'b1;
      forever begin
        @(posedge vif.pclk);
        if (!vif.presetn) begin
          go_idle();
          return;
        end
        if (vif.pready) break;
        waited++;
        if (waited > timeout_cycles) begin
          timeouts++;
          go_idle();
          return;
        end
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      done  = 1'b1;
      go_idle();
    endtask
  endclass

  // REFERENCE MODEL
  class regs_model;
    bit [31:0] image[bit [11:0]];
    bit lock;
    bit [NUM_INTR-1:0] intr_state;
    bit [NUM_INTR-1:0] intr_enable;
    bit [6:0] sel_pin;
    bit sel_rank;
    bit [3:0][31:0] staging;
    bit [3:0][31:0] table_exp[TBL_DEPTH];
    int unsigned start_count;
    int unsigned abort_count;
    int unsigned resume_count;

    static function automatic bit is_cfg(bit [11:0] addr);
      return (addr >= 12'h020 && addr <= 12'h04C) || (addr >= 12'h060 && addr <= 12'h0BC);
    endfunction

    // Writable bits and reset value of a configuration word
    static function automatic void cfg_info(bit [11:0] addr, output bit [31:0] mask,
                                            output bit [31:0] reset_value);
      mask = '0;
      reset_value = '0;
      if (addr >= 12'h060 && addr <= 12'h07C) begin
        mask = 32'h7FFF_FFFF;
        reset_value = 32'h5EED0 + 32'(addr[4:2]);
      end else if (addr >= 12'h080 && addr <= 12'h0BC) begin
        case (addr[3:2])
          2'd0: begin
            mask = 32'h3F3F_03FF;
            reset_value = 32'h1008_0000;
          end
          2'd1: begin
            mask = 32'h003F_0F7F;
            reset_value = 32'h0010_0420;
          end
          2'd2: begin
            mask = 32'h007F_FF7F;
            reset_value = 32'h0000_0808;
          end
          default: begin
            mask = 32'h0007_03FF;
            reset_value = 32'h0005_0000;
          end
        endcase
      end else begin
        case (addr)
          12'h020: begin
            mask = 32'hFFFF_007F;
            reset_value = 32'h0400_0000;
          end
          12'h024: mask = 32'h7F7F_7F7F;
          12'h028: begin
            mask = 32'hFFFF_0003;
            reset_value = 32'h0800_0000;
          end
          12'h02C: begin
            mask = 32'hFFFF_FFFF;
            reset_value = 32'h0808_0808;
          end
          12'h030: begin
            mask = 32'hFFFF_3F07;
            reset_value = 32'h0410_0400;
          end
          12'h034: begin
            mask = 32'hFFFF_FFFF;
            reset_value = 32'h0200_2000;
          end
          12'h038: begin
            mask = 32'h0FFF_00FF;
            reset_value = 32'h0040_0008;
          end
          12'h03C: begin
            mask = 32'h0000_000F;
            reset_value = 32'h0000_0008;
          end
          12'h040: begin
            mask = 32'h01FF_FFFF;
            reset_value = 32'h0000_5A3C;
          end
          12'h044: mask = 32'hFFFF_0003;
          12'h048: mask = 32'h01FF_FFFF;
          12'h04C: begin
            mask = 32'h0FFF_FFFF;
            reset_value = 32'h0100_0000;
          end
          default: ;
        endcase
      end
    endfunction

    static function automatic kind_e kind_of(bit [11:0] addr);
      if (addr[1:0] != 2'b00) return K_UNMAPPED;
      if (addr >= A_TABLE) return K_TABLE;
      if (is_cfg(addr)) begin
        bit [31:0] mask, reset_value;
        cfg_info(addr, mask, reset_value);
        return (mask != 0) ? K_RW : K_UNMAPPED;
      end
      case (addr)
        A_ID, A_STATUS, A_ERR_INFO, A_RES_CODE, A_RES_RD_WIN, A_RES_WR_WIN, A_RES_LANE,
        A_RES_LANE2, A_RES_ERRCNT, A_TRAIN_CYCLES, A_MRR_DATA, A_FSP_STATUS, A_HOLD_INFO:
        return K_RO;
        A_CTRL: return K_CTRL;
        A_LOCK: return K_LOCK;
        A_INTR_STATE: return K_W1C;
        A_INTR_ENABLE: return K_RW;
        A_INTR_TEST: return K_TEST;
        A_RES_SEL: return K_RES_SEL;
        default: return K_UNMAPPED;
      endcase
    endfunction

    static function automatic bit lockable(bit [11:0] addr);
      kind_e kind = kind_of(addr);
      return (kind == K_TABLE) || (kind == K_RSVD) || (kind == K_RW && addr != A_INTR_ENABLE);
    endfunction

    function new();
      for (int entry = 0; entry < TBL_DEPTH; entry++) table_exp[entry] = '0;
      reset();
    endfunction

    function void reset();
      image.delete();
      for (int addr = 'h020; addr <= 'h0BC; addr += 4) begin
        bit [31:0] mask, reset_value;
        cfg_info(12'(addr), mask, reset_value);
        if (mask != 0) image[12'(addr)] = reset_value;
      end
      image[A_INTR_ENABLE] = '0;
      lock = 1'b0;
      intr_state = '0;
      intr_enable = '0;
      sel_pin = '0;
      sel_rank = 1'b0;
      staging = '0;
    endfunction

    static function automatic bit [31:0] strb_mask(bit [3:0] strb);
      bit [31:0] mask;
      for (int byte_idx = 0; byte_idx < 4; byte_idx++) mask[byte_idx*8+:8] = {8{strb[byte_idx]}};
      return mask;
    endfunction

    function bit [31:0] ro_value(bit [11:0] addr, ext_t ext);
      bit [31:0] value = '0;
      case (addr)
        A_ID:           value = ID_EXPECTED;
        A_STATUS: begin
          value[0]     = ext.status.busy;
          value[1]     = ext.status.bus_held;
          value[2]     = ext.status.aborted;
          value[3]     = lock;
          value[10:4]  = ext.status.entry;
          value[21:16] = ext.status.passed;
          value[25:24] = ext.live_fsp;
          value[31:28] = ext.fsp_valid;
        end
        A_ERR_INFO: begin
          value[3:0]   = ext.status.err_cause;
          value[14:8]  = ext.status.err_entry;
          value[22:16] = ext.status.err_pin;
        end
        A_RES_CODE: begin
          value[9:0]   = ext.res.rd_code;
          value[25:16] = ext.res.wr_code;
        end
        A_RES_RD_WIN: begin
          value[6:0] = ext.res.rd_left;
          value[14:8] = ext.res.rd_right;
          value[22:16] = (ext.res.rd_left <= ext.res.rd_right) ? ext.res.rd_left : ext.res.rd_right;
          value[24] = ext.res.two_region;
        end
        A_RES_WR_WIN: begin
          value[6:0] = ext.res.wr_left;
          value[14:8] = ext.res.wr_right;
          value[22:16] = (ext.res.wr_left <= ext.res.wr_right) ? ext.res.wr_left : ext.res.wr_right;
        end
        A_RES_LANE: begin
          value[6:0]   = ext.res.rd_vref;
          value[14:8]  = ext.res.wr_vref;
          value[21:16] = ext.res.rd_lat;
        end
        A_RES_LANE2: begin
          value[9:0]   = ext.res.gate_code;
          value[19:10] = ext.res.wck_code;
          value[29:20] = ext.res.ca_code;
        end
        A_RES_ERRCNT:   value[15:0] = ext.errcnt;
        A_TRAIN_CYCLES: value = ext.train_cycles;
        A_MRR_DATA: begin
          value[7:0] = ext.mrr_data;
          value[8]   = ext.mrr_seen;
        end
        A_FSP_STATUS: begin
          value[1:0] = ext.live_fsp;
          value[7:4] = ext.fsp_valid;
          value[8]   = ext.ret_valid;
          value[9]   = ext.live_owned;
        end
        A_HOLD_INFO: begin
          value[2:0]   = ext.hold_info.lane;
          value[8]     = ext.hold_info.rank;
          value[23:16] = ext.hold_info.count;
        end
        default:        value = '0;
      endcase
      return value;
    endfunction

    // Expected response of an access, without its effect
    function void predict(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb, ext_t ext,
                          output bit [31:0] rdata, output bit err);
      kind_e kind = kind_of(addr);
      rdata = '0;
      err   = 1'b0;
      if (kind == K_UNMAPPED || ext.core_hold) err = 1'b1;
      else if (write && kind == K_RO) err = 1'b1;
      else if (write && lock && lockable(addr)) err = 1'b1;
      else if (kind == K_TABLE && ext.status.busy) err = 1'b1;
      else if (write && kind == K_RES_SEL && strb[0] && wdata[6:0] > 7'(LAST_PIN)) err = 1'b1;
      if (err || write) return;
      case (kind)
        K_RO: rdata = ro_value(addr, ext);
        K_RW: rdata = image[addr];
        K_LOCK: rdata = {31'b0, lock};
        K_W1C: rdata = 32'(intr_state);
        K_RES_SEL: rdata = {23'b0, sel_rank, 1'b0, sel_pin};
        K_TABLE: rdata = table_exp[addr[10:4]][addr[3:2]];
        default: rdata = '0;
      endcase
    endfunction

    // Effect of an access that completed without error
    function void apply(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb);
      kind_e kind = kind_of(addr);
      bit [31:0] mask = strb_mask(strb);
      bit [31:0] set_bits = wdata & mask;
      bit [31:0] cfg_mask, reset_value;
      if (!write) return;
      case (kind)
        K_RW: begin
          if (addr == A_INTR_ENABLE) cfg_mask = 32'(NUM_INTR'('1));
          else cfg_info(addr, cfg_mask, reset_value);
          image[addr] = ((image[addr] & ~mask) | set_bits) & cfg_mask;
          if (addr == A_INTR_ENABLE) intr_enable = NUM_INTR'(image[addr]);
        end
        K_CTRL: begin
          start_count += set_bits[0];
          abort_count += set_bits[1];
          resume_count += set_bits[2];
        end
        K_LOCK:  lock |= set_bits[0];
        K_W1C:   intr_state &= ~NUM_INTR'(set_bits);
        K_TEST:  intr_state |= NUM_INTR'(set_bits);
        K_RES_SEL: begin
          if (strb[0]) sel_pin = wdata[6:0];
          if (strb[1]) sel_rank = wdata[8];
        end
        K_TABLE: begin
          staging[addr[3:2]] = (staging[addr[3:2]] & ~mask) | set_bits;
          if (addr[3:2] == 2'd3) table_exp[addr[10:4]] = staging;
        end
        default: ;
      endcase
    endfunction

    // Expected configuration record built from the written words
    function cfg_t cfg_expected();
      cfg_t cfg;
      bit [31:0] word;
      cfg = '0;
      word = image[12'h020];
      cfg.start_idx = word[6:0];
      cfg.rd_timeout = word[31:16];
      word = image[12'h024];
      cfg.osc_start_idx = word[6:0];
      cfg.osc_read_idx = word[14:8];
      cfg.remeasure_idx = word[22:16];
      cfg.retrain_idx = word[30:24];
      word = image[12'h028];
      cfg.upd_type = word[1:0];
      cfg.upd_age = word[31:16];
      word = image[12'h02C];
      for (int kind = 0; kind < 4; kind++) cfg.upd_bound[kind] = word[kind*8+:8];
      word = image[12'h030];
      cfg.inband_en = word[0];
      cfg.osc_en = word[1];
      cfg.retrain_en = word[2];
      cfg.guard = word[13:8];
      cfg.el_thr = word[23:16];
      cfg.el_hyst = word[31:24];
      word = image[12'h034];
      cfg.osc_interval = word[15:0];
      cfg.osc_run = word[31:16];
      word = image[12'h038];
      cfg.osc_step_thr = word[7:0];
      cfg.osc_retrain_thr = word[27:16];
      cfg.collapse_thr = image[12'h03C][3:0];
      word = image[12'h040];
      cfg.rdc_pattern = word[15:0];
      cfg.rdc_invert = word[24:16];
      word = image[12'h044];
      cfg.dmi_mode = word[1:0];
      cfg.dm_pattern = word[31:16];
      word = image[12'h048];
      cfg.fixed_pattern = word[15:0];
      cfg.fixed_invert = word[24:16];
      word = image[12'h04C];
      cfg.nudge_interval = word[23:0];
      cfg.nudge_dist = word[27:24];
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        cfg.prbs_seed[lane] = image[12'h060+12'(4*lane)][30:0];
      end
      for (int prof = 0; prof < NUM_PROFILES; prof++) begin
        bit [11:0] base = 12'h080 + 12'(16 * prof);
        word = image[base];
        cfg.profile[prof].dly_start = word[9:0];
        cfg.profile[prof].dly_step = word[21:16];
        cfg.profile[prof].dly_count = word[29:24];
        word = image[base+4];
        cfg.profile[prof].vref_start = word[6:0];
        cfg.profile[prof].vref_step = word[11:8];
        cfg.profile[prof].vref_count = word[21:16];
        word = image[base+8];
        cfg.profile[prof].min_margin = word[6:0];
        cfg.profile[prof].settle = word[15:8];
        cfg.profile[prof].vref_set_idx = word[22:16];
        word = image[base+12];
        cfg.profile[prof].gate_offset = word[9:0];
        cfg.profile[prof].fine_passes = word[18:16];
      end
      return cfg;
    endfunction
  endclass

endpackage
