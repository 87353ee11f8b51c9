# The run start is read only while a run is open, and the open flag is
# cleared with it, so both are proved as one sequential partition.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_lvl_search.sv --top thn_lvl_search
prep -top thn_lvl_search

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_lvl_search.sv --top thn_lvl_search
prep -top thn_lvl_search

[match thn_lvl_search]
gold-nomatch *run_start_r
gold-nomatch *in_run_r
gold-nomatch *run_start_new

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
