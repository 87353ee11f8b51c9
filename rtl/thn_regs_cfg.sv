// Configuration words, their written copy and the shadow copy a sequence runs on.
module thn_regs_cfg
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Word lookup and write, from the bridge
    input  logic [11:0] i_addr,
    output logic        o_hit,
    output logic [31:0] o_rdata,
    input  logic        i_we,
    input  logic [31:0] i_wdata,
    input  logic [31:0] i_wmask,

    // Restore after a power collapse
    input logic i_restore,
    input cfg_t i_restore_data,

    // Shadow
    input  logic i_busy,
    output cfg_t o_cfg,
    output cfg_t o_cfg_image
);

  localparam int WORD_W = 32;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [11:2] word_addr_t;

  // RESET CONFIGURATION
  function automatic cfg_t cfg_reset_value();
    cfg_t cfg;
    cfg                 = '0;
    cfg.rd_timeout      = 16'd1024;
    cfg.upd_age         = 16'd2048;
    cfg.guard           = 6'd4;
    cfg.el_thr          = 8'd16;
    cfg.el_hyst         = 8'd4;
    cfg.osc_interval    = 16'd8192;
    cfg.osc_run         = 16'd512;
    cfg.osc_step_thr    = 8'd8;
    cfg.osc_retrain_thr = 12'd64;
    cfg.nudge_dist      = 4'd1;
    cfg.collapse_thr    = 4'd8;
    cfg.rdc_pattern     = 16'h5A3C;
    for (int kind = 0; kind < 4; kind++) begin
      cfg.upd_bound[kind] = 8'd8;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      cfg.prbs_seed[lane] = 31'h5EED0 + 31'(unsigned'(lane));
    end
    for (int prof = 0; prof < NUM_PROFILES; prof++) begin
      cfg.profile[prof].dly_step    = 6'd8;
      cfg.profile[prof].dly_count   = 6'd16;
      cfg.profile[prof].vref_start  = 7'd32;
      cfg.profile[prof].vref_step   = 4'd4;
      cfg.profile[prof].vref_count  = 6'd16;
      cfg.profile[prof].min_margin  = 7'd8;
      cfg.profile[prof].settle      = 8'd8;
      cfg.profile[prof].fine_passes = 3'd5;
    end
    return cfg;
  endfunction

  localparam cfg_t CFG_RESET = cfg_reset_value();

  // CONFIGURATION WORD IMAGES
  function automatic word_t profile_image(profile_t prof, logic [1:0] word);
    word_t image;
    image = '0;
    case (word)
      2'd0: begin
        image[9:0]   = prof.dly_start;
        image[21:16] = prof.dly_step;
        image[29:24] = prof.dly_count;
      end
      2'd1: begin
        image[6:0]   = prof.vref_start;
        image[11:8]  = prof.vref_step;
        image[21:16] = prof.vref_count;
      end
      2'd2: begin
        image[6:0]   = prof.min_margin;
        image[15:8]  = prof.settle;
        image[22:16] = prof.vref_set_idx;
      end
      default: begin
        image[9:0]   = prof.gate_offset;
        image[18:16] = prof.fine_passes;
      end
    endcase
    return image;
  endfunction

  function automatic word_t cfg_image(word_addr_t addr, cfg_t cfg);
    word_t image;
    image = '0;
    if (addr[11:5] == REG_PRBS_SEED0[11:5]) begin
      image[30:0] = cfg.prbs_seed[addr[4:2]];
    end else if (addr[11:6] == REG_PROFILE0[11:6]) begin
      image = profile_image(cfg.profile[addr[5:4]], addr[3:2]);
    end else begin
      case ({
        addr, 2'b00
      })
        REG_SEQ_CFG: begin
          image[6:0]   = cfg.start_idx;
          image[31:16] = cfg.rd_timeout;
        end
        REG_SUBSEQ: begin
          image[6:0]   = cfg.osc_start_idx;
          image[14:8]  = cfg.osc_read_idx;
          image[22:16] = cfg.remeasure_idx;
          image[30:24] = cfg.retrain_idx;
        end
        REG_UPD_CFG: begin
          image[1:0]   = cfg.upd_type;
          image[31:16] = cfg.upd_age;
        end
        REG_UPD_BOUND: begin
          for (int kind = 0; kind < 4; kind++) begin
            image[kind*8+:8] = cfg.upd_bound[kind];
          end
        end
        REG_TRACK_CFG: begin
          image[0]     = cfg.inband_en;
          image[1]     = cfg.osc_en;
          image[2]     = cfg.retrain_en;
          image[13:8]  = cfg.guard;
          image[23:16] = cfg.el_thr;
          image[31:24] = cfg.el_hyst;
        end
        REG_OSC_CFG: begin
          image[15:0]  = cfg.osc_interval;
          image[31:16] = cfg.osc_run;
        end
        REG_OSC_THR: begin
          image[7:0]   = cfg.osc_step_thr;
          image[27:16] = cfg.osc_retrain_thr;
        end
        REG_LP_CFG: image[3:0] = cfg.collapse_thr;
        REG_RDC_CFG: begin
          image[15:0]  = cfg.rdc_pattern;
          image[24:16] = cfg.rdc_invert;
        end
        REG_PAT_CFG: begin
          image[1:0]   = cfg.dmi_mode;
          image[31:16] = cfg.dm_pattern;
        end
        REG_FIXED_CFG: begin
          image[15:0]  = cfg.fixed_pattern;
          image[24:16] = cfg.fixed_invert;
        end
        REG_NUDGE_CFG: begin
          image[23:0]  = cfg.nudge_interval;
          image[27:24] = cfg.nudge_dist;
        end
        default: image = '0;
      endcase
    end
    return image;
  endfunction

  function automatic cfg_t cfg_store(word_addr_t addr, word_t value, cfg_t cfg);
    cfg_t result;
    result = cfg;
    if (addr[11:5] == REG_PRBS_SEED0[11:5]) begin
      result.prbs_seed[addr[4:2]] = value[30:0];
    end else if (addr[11:6] == REG_PROFILE0[11:6]) begin
      case (addr[3:2])
        2'd0: begin
          result.profile[addr[5:4]].dly_start = value[9:0];
          result.profile[addr[5:4]].dly_step  = value[21:16];
          result.profile[addr[5:4]].dly_count = value[29:24];
        end
        2'd1: begin
          result.profile[addr[5:4]].vref_start = value[6:0];
          result.profile[addr[5:4]].vref_step  = value[11:8];
          result.profile[addr[5:4]].vref_count = value[21:16];
        end
        2'd2: begin
          result.profile[addr[5:4]].min_margin   = value[6:0];
          result.profile[addr[5:4]].settle       = value[15:8];
          result.profile[addr[5:4]].vref_set_idx = value[22:16];
        end
        default: begin
          result.profile[addr[5:4]].gate_offset = value[9:0];
          result.profile[addr[5:4]].fine_passes = value[18:16];
        end
      endcase
    end else begin
      case ({
        addr, 2'b00
      })
        REG_SEQ_CFG: begin
          result.start_idx  = value[6:0];
          result.rd_timeout = value[31:16];
        end
        REG_SUBSEQ: begin
          result.osc_start_idx = value[6:0];
          result.osc_read_idx  = value[14:8];
          result.remeasure_idx = value[22:16];
          result.retrain_idx   = value[30:24];
        end
        REG_UPD_CFG: begin
          result.upd_type = value[1:0];
          result.upd_age  = value[31:16];
        end
        REG_UPD_BOUND: begin
          for (int kind = 0; kind < 4; kind++) begin
            result.upd_bound[kind] = value[kind*8+:8];
          end
        end
        REG_TRACK_CFG: begin
          result.inband_en  = value[0];
          result.osc_en     = value[1];
          result.retrain_en = value[2];
          result.guard      = value[13:8];
          result.el_thr     = value[23:16];
          result.el_hyst    = value[31:24];
        end
        REG_OSC_CFG: begin
          result.osc_interval = value[15:0];
          result.osc_run      = value[31:16];
        end
        REG_OSC_THR: begin
          result.osc_step_thr    = value[7:0];
          result.osc_retrain_thr = value[27:16];
        end
        REG_LP_CFG: result.collapse_thr = value[3:0];
        REG_RDC_CFG: begin
          result.rdc_pattern = value[15:0];
          result.rdc_invert  = value[24:16];
        end
        REG_PAT_CFG: begin
          result.dmi_mode   = value[1:0];
          result.dm_pattern = value[31:16];
        end
        REG_FIXED_CFG: begin
          result.fixed_pattern = value[15:0];
          result.fixed_invert  = value[24:16];
        end
        REG_NUDGE_CFG: begin
          result.nudge_interval = value[23:0];
          result.nudge_dist     = value[27:24];
        end
        default:    result = cfg;
      endcase
    end
    return result;
  endfunction

  // DECLARATIONS
  cfg_t  cfg_wr_r;
  cfg_t  cfg_wr_nxt;
  cfg_t  cfg_r;
  word_t word_image;

  // WORD DECODE
  always_comb begin
    o_hit = 1'b0;
    if (i_addr[1:0] == 2'b00) begin
      if (i_addr[11:5] == REG_PRBS_SEED0[11:5] || i_addr[11:6] == REG_PROFILE0[11:6]) begin
        o_hit = 1'b1;
      end else begin
        case (i_addr)
          REG_SEQ_CFG, REG_SUBSEQ, REG_UPD_CFG, REG_UPD_BOUND, REG_TRACK_CFG, REG_OSC_CFG,
              REG_OSC_THR, REG_LP_CFG, REG_RDC_CFG, REG_PAT_CFG, REG_FIXED_CFG,
              REG_NUDGE_CFG:
          o_hit = 1'b1;
          default: o_hit = 1'b0;
        endcase
      end
    end
  end

  assign word_image = cfg_image(i_addr[11:2], cfg_wr_r);
  assign o_rdata = word_image;

  // WRITTEN AND ACTIVE COPIES
  always_comb begin
    cfg_wr_nxt = cfg_wr_r;
    if (i_restore) begin
      cfg_wr_nxt = i_restore_data;
    end else if (i_we) begin
      cfg_wr_nxt = cfg_store(i_addr[11:2], (word_image & ~i_wmask) | (i_wdata & i_wmask), cfg_wr_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_wr_r <= CFG_RESET;
      cfg_r    <= CFG_RESET;
    end else begin
      cfg_wr_r <= cfg_wr_nxt;
      cfg_r    <= i_busy ? cfg_r : cfg_wr_r;
    end
  end

  assign o_cfg = cfg_r;
  assign o_cfg_image = cfg_wr_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_regs_cfg_write_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> o_hit);

  thn_regs_cfg_shadow_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy |=> $stable(o_cfg));
`endif

endmodule
