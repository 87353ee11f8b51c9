[tasks]
atomic
bound

[options]
atomic: mode prove
atomic: depth 4
bound: mode bmc
bound: depth 72

[engines]
smtbmc yices

[script]
atomic: read_slang -D SYNTHESIS thn_pkg.sv thn_ram_sp_fv.sv thn_fsp.sv thn_fsp_fv.sv --top thn_fsp_fv
bound: read_slang -D SYNTHESIS -D THN_FSP_BOUND thn_pkg.sv thn_ram_sp_fv.sv thn_fsp.sv thn_fsp_fv.sv --top thn_fsp_fv
prep -top thn_fsp_fv
# Drop the row data, which no property reads
bound: flatten
bound: splitcells
bound: opt_clean

[files]
../rtl/thn_pkg.sv
../rtl/thn_fsp.sv
thn_ram_sp_fv.sv
thn_fsp_fv.sv
