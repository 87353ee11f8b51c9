[tasks]
bound
reach

[options]
bound: mode bmc
bound: depth 24
reach: mode cover
reach: depth 10

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -f rtl/thn.f thn_eye_fv.sv --top thn_eye_fv
prep -top thn_eye_fv

[files]
../rtl
thn_eye_fv.sv
