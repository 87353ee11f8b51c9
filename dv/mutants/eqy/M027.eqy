# The extra loop pass writes past the end of o_live_code, which has no
# effect, so every register matches its gold copy by name. Both designs
# start from their reset state, which keeps the two copies of each large
# update path identical for the solver.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_apply_store.sv --top thn_apply_store
prep -top thn_apply_store
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_apply_store.sv --top thn_apply_store
prep -top thn_apply_store
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[collect *]
join *

[strategy sby]
use sby
depth 2
engine abc pdr
