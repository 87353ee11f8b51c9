rtl/thn_pkg.sv
rtl/thn_ram_sp.sv
rtl/thn_clkgate.sv
rtl/thn_sync.sv
rtl/thn_rst_sync.sv
rtl/thn_regs_apb.sv
rtl/thn_regs_cfg.sv
rtl/thn_regs_file.sv
rtl/thn_regs_core.sv
rtl/thn_regs.sv
rtl/thn_seq_table.sv
rtl/thn_seq_ca.sv
rtl/thn_seq_issue.sv
rtl/thn_seq_point.sv
rtl/thn_seq_mrr.sv
rtl/thn_seq_stop.sv
rtl/thn_seq_walk.sv
rtl/thn_seq_ctrl.sv
rtl/thn_seq.sv
rtl/thn_seq_wake.sv
rtl/thn_patgen_lane.sv
rtl/thn_patgen.sv
rtl/thn_cmp.sv
rtl/thn_eye_sum.sv
rtl/thn_eye_edge.sv
rtl/thn_eye_span.sv
rtl/thn_eye_coarse.sv
rtl/thn_eye_ctrl.sv
rtl/thn_eye_pin.sv
rtl/thn_eye_tree.sv
rtl/thn_eye_center.sv
rtl/thn_eye_first.sv
rtl/thn_eye_lane.sv
rtl/thn_eye.sv
rtl/thn_lvl_search.sv
rtl/thn_lvl.sv
rtl/thn_gate.sv
rtl/thn_apply_ctrl.sv
rtl/thn_apply_ovr.sv
rtl/thn_apply_code.sv
rtl/thn_apply_lane.sv
rtl/thn_apply_store.sv
rtl/thn_apply_res.sv
rtl/thn_apply_row.sv
rtl/thn_apply.sv
rtl/thn_fsp.sv
rtl/thn_pm.sv
rtl/thn_keep.sv
rtl/thn_drift_filter.sv
rtl/thn_drift_osc.sv
rtl/thn_drift_queue.sv
rtl/thn_drift_walk.sv
rtl/thn_drift_nudge.sv
rtl/thn_drift.sv
rtl/thn_top.sv
