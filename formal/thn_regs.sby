[options]
multiclock on
mode bmc
depth 50

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS thn_pkg.sv thn_sync.sv thn_rst_sync.sv thn_regs_apb.sv thn_regs_cfg.sv thn_regs_file.sv thn_regs_core.sv thn_regs.sv thn_regs_fv.sv --top thn_regs_fv
prep -top thn_regs_fv

[files]
../rtl/thn_pkg.sv
../rtl/thn_sync.sv
../rtl/thn_rst_sync.sv
../rtl/thn_regs_apb.sv
../rtl/thn_regs_cfg.sv
../rtl/thn_regs_file.sv
../rtl/thn_regs_core.sv
../rtl/thn_regs.sv
thn_regs_fv.sv
