// Behavioral model of the ASAP7 256x256 SRAM macro for gate-level simulation.
module fakeram7_256x256 (
    output reg [255:0] rd_out,
    input      [  7:0] addr_in,
    input              we_in,
    input      [255:0] wd_in,
    input              clk,
    input              ce_in
);

  reg [255:0] mem[0:255];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
