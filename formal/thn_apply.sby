[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS thn_pkg.sv thn_apply_ctrl.sv thn_apply_ovr.sv thn_apply_code.sv thn_apply_lane.sv thn_apply_store.sv thn_apply_res.sv thn_apply_row.sv thn_apply.sv thn_apply_fv.sv --top thn_apply_fv
prep -top thn_apply_fv

[files]
../rtl/thn_pkg.sv
../rtl/thn_apply_ctrl.sv
../rtl/thn_apply_ovr.sv
../rtl/thn_apply_code.sv
../rtl/thn_apply_lane.sv
../rtl/thn_apply_store.sv
../rtl/thn_apply_res.sv
../rtl/thn_apply_row.sv
../rtl/thn_apply.sv
thn_apply_fv.sv
