--timescale 1ps/1ps
rtl/thn_pkg.sv
dv/gls/fakeram7_256x256.v
dv/gls/fakeram7_128x64.v
+incdir+dv/tb
+incdir+dv/tests/cases
dv/tb/tb_apb_if.sv
dv/tb/tb_dut_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
