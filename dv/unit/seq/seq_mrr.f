rtl/thn_pkg.sv
rtl/thn_seq_mrr.sv
dv/unit/seq/tb_seq_mrr.sv
