rtl/thn_pkg.sv
rtl/thn_lvl_search.sv
rtl/thn_lvl.sv
rtl/thn_gate.sv
dv/unit/lvl/tb_lvl.sv
