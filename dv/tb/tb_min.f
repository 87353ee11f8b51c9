--timescale 1ps/1ps
-f rtl/thn.f
-GNUM_RANKS=1
-GPER_BIT_DESKEW=0
-GINBAND_TRACKING=0
+incdir+dv/tb
+incdir+dv/tests/cases
dv/tb/tb_apb_if.sv
dv/tb/tb_dut_if.sv
dv/tb/tb_cover_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_top.sv
