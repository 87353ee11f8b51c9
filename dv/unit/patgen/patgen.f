rtl/thn_pkg.sv
rtl/thn_patgen_lane.sv
rtl/thn_patgen.sv
dv/unit/patgen/tb_patgen.sv
