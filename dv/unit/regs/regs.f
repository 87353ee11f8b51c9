--timescale 1ps/1ps
rtl/thn_pkg.sv
rtl/thn_sync.sv
rtl/thn_rst_sync.sv
rtl/thn_regs_apb.sv
rtl/thn_regs_cfg.sv
rtl/thn_regs_file.sv
rtl/thn_regs_core.sv
rtl/thn_regs.sv
dv/unit/regs/tb_regs_apb_if.sv
dv/unit/regs/tb_regs_pkg.sv
dv/unit/regs/tb_regs.sv
