rtl/thn_pkg.sv
rtl/thn_ram_sp.sv
rtl/thn_fsp.sv
dv/unit/fsp/tb_fsp.sv
