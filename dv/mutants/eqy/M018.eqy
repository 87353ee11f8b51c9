# The lane mask is read only while en_r is set, and both load together
# after reset, so they are proved as one sequential partition.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_apply_ovr.sv --top thn_apply_ovr
prep -top thn_apply_ovr

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_apply_ovr.sv --top thn_apply_ovr
prep -top thn_apply_ovr

[match thn_apply_ovr]
gold-nomatch en_r
gold-nomatch lane_mask_r

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
