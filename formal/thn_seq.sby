[tasks]
bound
reach

[options]
bound: mode bmc
bound: depth 22
reach: mode cover
reach: depth 22

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS thn_pkg.sv thn_ram_sp_fv.sv thn_seq_table.sv thn_seq_ca.sv thn_seq_issue.sv thn_seq_point.sv thn_seq_mrr.sv thn_seq_stop.sv thn_seq_walk.sv thn_seq_ctrl.sv thn_seq.sv thn_seq_fv.sv --top thn_seq_fv
prep -top thn_seq_fv

[files]
../rtl/thn_pkg.sv
../rtl/thn_seq_table.sv
../rtl/thn_seq_ca.sv
../rtl/thn_seq_issue.sv
../rtl/thn_seq_point.sv
../rtl/thn_seq_mrr.sv
../rtl/thn_seq_stop.sv
../rtl/thn_seq_walk.sv
../rtl/thn_seq_ctrl.sv
../rtl/thn_seq.sv
thn_ram_sp_fv.sv
thn_seq_fv.sv
