// Single-port SRAM wrapper.
module thn_ram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_ce,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef THN_ASAP7

  // ASAP7 MACROS
  localparam int HALF_WIDTH = 64;

  if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .rd_out (o_rdata),
        .addr_in(i_addr),
        .we_in  (i_we),
        .wd_in  (i_wdata),
        .clk    (i_clk),
        .ce_in  (i_ce)
    );
  end else if (DEPTH == 128 && WIDTH == 128) begin : g_128x128
    for (genvar half = 0; half < 2; half++) begin : g_half
      fakeram7_128x64 u_macro (
          .rd_out (o_rdata[half*HALF_WIDTH+:HALF_WIDTH]),
          .addr_in(i_addr),
          .we_in  (i_we),
          .wd_in  (i_wdata[half*HALF_WIDTH+:HALF_WIDTH]),
          .clk    (i_clk),
          .ce_in  (i_ce)
      );
    end
  end else begin : g_unsupported
    $error("thn_ram_sp: no ASAP7 macro for DEPTH %0d, WIDTH %0d", DEPTH, WIDTH);
  end

`else

  // BEHAVIORAL MODEL
  // Contents are not reset, so a row read before it is written returns X.
  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ce && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  thn_ram_sp_ce_known :
  assert property (@(posedge i_clk) !$isunknown(i_ce));

  thn_ram_sp_access_known :
  assert property (@(posedge i_clk) i_ce |-> !$isunknown({i_we, i_addr}));

  thn_ram_sp_addr_range :
  assert property (@(posedge i_clk) i_ce |-> int'(i_addr) < DEPTH);
`endif

endmodule
