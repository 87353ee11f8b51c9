[tasks]
lvl prove
gate prove
lvl_reach lvl reach
gate_reach gate reach

[options]
prove: mode prove
prove: depth 4
reach: mode cover
reach: depth 8

[engines]
smtbmc yices

[script]
lvl: read_slang -D SYNTHESIS -D THN_SEARCH_UNIT=thn_lvl -f rtl/thn.f thn_search_fv.sv --top thn_search_fv
gate: read_slang -D SYNTHESIS -D THN_SEARCH_UNIT=thn_gate -f rtl/thn.f thn_search_fv.sv --top thn_search_fv
prep -top thn_search_fv

[files]
../rtl
thn_search_fv.sv
