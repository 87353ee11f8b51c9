rtl/thn_pkg.sv
rtl/thn_clkgate.sv
rtl/thn_seq_wake.sv
rtl/thn_pm.sv
dv/unit/pm/tb_pm.sv
