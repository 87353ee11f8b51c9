rtl/thn_pkg.sv
rtl/thn_eye_tree.sv
rtl/thn_eye_first.sv
rtl/thn_eye_sum.sv
rtl/thn_eye_edge.sv
rtl/thn_eye_span.sv
rtl/thn_eye_coarse.sv
rtl/thn_eye_ctrl.sv
rtl/thn_eye_pin.sv
rtl/thn_eye_center.sv
rtl/thn_eye_lane.sv
rtl/thn_eye.sv
dv/unit/eye/eye_if.sv
dv/unit/eye/eye_tb_pkg.sv
dv/unit/eye/tb_eye.sv
