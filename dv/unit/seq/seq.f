rtl/thn_pkg.sv
rtl/thn_ram_sp.sv
rtl/thn_clkgate.sv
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
dv/unit/seq/seq_ref_pkg.sv
dv/unit/seq/tb_seq.sv
