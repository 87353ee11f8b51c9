rtl/thn_pkg.sv
rtl/thn_drift_filter.sv
rtl/thn_drift_osc.sv
rtl/thn_drift_queue.sv
rtl/thn_drift_walk.sv
rtl/thn_drift_nudge.sv
rtl/thn_drift.sv
dv/unit/drift/tb_drift.sv
dv/unit/drift/tb_drift_min.sv
dv/unit/drift/tb_drift_lane.sv
