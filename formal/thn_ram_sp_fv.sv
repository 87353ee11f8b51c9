// Free-data stand-in for the SRAM wrapper in the control proofs.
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

  // The read data is left free, so the proofs hold for every content.
  (* anyseq *) logic [WIDTH-1:0] free_data;

  assign o_rdata = free_data;

  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{i_clk, i_ce, i_we, i_addr, i_wdata};
  // verilator lint_on UNUSEDSIGNAL

endmodule
