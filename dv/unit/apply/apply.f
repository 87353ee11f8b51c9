rtl/thn_pkg.sv
rtl/thn_apply_ctrl.sv
rtl/thn_apply_ovr.sv
rtl/thn_apply_code.sv
rtl/thn_apply_lane.sv
rtl/thn_apply_store.sv
rtl/thn_apply_res.sv
rtl/thn_apply_row.sv
rtl/thn_apply.sv
dv/unit/apply/tb_apply.sv
dv/unit/apply/tb_apply_min.sv
