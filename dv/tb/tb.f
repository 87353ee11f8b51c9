--timescale 1ps/1ps
-f rtl/thn.f
+incdir+dv/tb
+incdir+dv/tests/cases
dv/tb/tb_apb_if.sv
dv/tb/tb_dut_if.sv
dv/tb/tb_cover_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
