// Sequence table SRAM with its register window and the fetched entry.
module thn_seq_table
  import thn_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Window from the register file
    input  logic                 i_tbl_req,
    input  logic                 i_tbl_we,
    input  tbl_idx_t             i_tbl_addr,
    input  logic     [TBL_W-1:0] i_tbl_wdata,
    output logic                 o_tbl_ack,
    output logic                 o_tbl_err,
    output logic     [TBL_W-1:0] o_tbl_rdata,
    output logic                 o_tbl_pending,

    // Sequencer side
    input  logic       i_busy,
    input  logic       i_fetch,
    input  tbl_idx_t   i_fetch_idx,
    input  logic       i_load,
    input  logic       i_load_next,
    input  logic       i_shift,      // the staged entry becomes the running one
    output tbl_entry_t o_entry,
    output tbl_entry_t o_next
);

  // SRAM PORT
  logic                 take;
  logic                 window;
  logic                 ram_ce;
  logic                 ram_we;
  tbl_idx_t             ram_addr;
  logic     [TBL_W-1:0] ram_rdata;
  logic                 read_pend_r;
  logic                 ack_r;
  logic                 err_r;

  // Nothing is written in the first cycle of a core reset, because the
  // register file can no longer acknowledge the write.
  assign take     = i_tbl_req && !read_pend_r && !ack_r && i_rst_n;
  assign window   = take && !i_busy;
  assign ram_ce   = window || i_fetch;
  assign ram_we   = window && i_tbl_we;
  assign ram_addr = window ? i_tbl_addr : i_fetch_idx;

  thn_ram_sp #(
      .DEPTH(TBL_DEPTH),
      .WIDTH(TBL_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(i_tbl_wdata),
      .o_rdata(ram_rdata)
  );

  // WINDOW HANDSHAKE
  // An access while a sequence runs is refused in the next cycle without touching the SRAM.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pend_r <= 1'b0;
      ack_r       <= 1'b0;
      err_r       <= 1'b0;
    end else begin
      read_pend_r <= window && !i_tbl_we;
      ack_r       <= (take && !(window && !i_tbl_we)) || read_pend_r;
      err_r       <= take && !window;
    end
  end

  // READ DATA
  // The SRAM output is slow, so every user registers it. No register is read
  // before it is loaded, so none is reset.
  logic       [TBL_W-1:0] rdata_r;
  tbl_entry_t             entry_r;
  tbl_entry_t             next_r;

  always_ff @(posedge i_clk) begin
    if (read_pend_r) begin
      rdata_r <= ram_rdata;
    end
    if (i_load) begin
      entry_r <= tbl_entry_t'(ram_rdata);
    end else if (i_shift) begin
      entry_r <= next_r;
    end
    if (i_load_next) begin
      next_r <= tbl_entry_t'(ram_rdata);
    end
  end

  assign o_tbl_ack     = ack_r;
  assign o_tbl_err     = err_r;
  assign o_tbl_rdata   = rdata_r;
  assign o_tbl_pending = read_pend_r;
  assign o_entry       = entry_r;
  assign o_next        = next_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_seq_table_fetch_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch |-> i_busy);

  thn_seq_table_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(window && i_fetch));

  // The SRAM output holds a fetched entry until the next access, so an entry
  // fetched ahead can be staged any number of cycles later.
  logic fetched_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || window) begin
      fetched_r <= 1'b0;
    end else if (i_fetch) begin
      fetched_r <= 1'b1;
    end
  end

  thn_seq_table_load_after_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_load || i_load_next) |-> fetched_r && !read_pend_r);

  thn_seq_table_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_load && i_shift));

  thn_seq_table_ack_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_ack |-> $past(i_tbl_req));

  thn_seq_table_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tbl_ack |=> !o_tbl_ack);

  thn_seq_table_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_tbl_req && !o_tbl_ack) |=> i_tbl_req);
`endif

endmodule
