rtl/thn_pkg.sv
rtl/thn_cmp.sv
dv/unit/cmp/tb_cmp.sv
