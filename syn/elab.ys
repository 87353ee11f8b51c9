# Run as: script elab.ys cells:read, then read_slang the build, then script elab.ys check:

cells:
read_verilog -lib <<EOT
module ICGx1_ASAP7_75t_R (input CLK, input ENA, input SE, output GCLK);
endmodule
module fakeram7_128x64 (input clk, input ce_in, input we_in, input [6:0] addr_in, input [63:0] wd_in, output [63:0] rd_out);
endmodule
module fakeram7_256x256 (input clk, input ce_in, input we_in, input [7:0] addr_in, input [255:0] wd_in, output [255:0] rd_out);
endmodule
EOT

read:

check:
hierarchy -check -top thn_top
proc
flatten
check -nolatches -force-detailed-loop-check -assert

# The slang frontend drives every undriven bit with x, so the caller fails on
# any top-level connection to an x constant left in this netlist.
opt_clean
