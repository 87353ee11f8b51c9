# The latency flag reaches the outputs only while the search drives its override or
# commits, or through the level select that the search reads only while it
# runs, and the search leaves its idle state only on the start that loads
# it. The rank, the latency flag, the level select and the search control
# state are left unmatched, together with the state decodes and the ok
# pulse, because as free cut points those let the search leave idle or
# commit without a start. Both designs start from their reset state,
# written back as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_lvl_search.sv gold/thn_gate.sv --top thn_gate
prep -top thn_gate
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_lvl_search.sv gate/thn_gate.sv --top thn_gate
prep -top thn_gate
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_gate]
gold-nomatch rank_r
gold-nomatch latency_r
gold-nomatch level
gold-nomatch start
gold-nomatch search_busy
gold-nomatch en
gold-nomatch commit
gold-nomatch done
gold-nomatch point_req
gold-nomatch ok
gold-nomatch u_search.i_start
gold-nomatch u_search.i_level
gold-nomatch u_search.o_*
gold-nomatch u_search.accept
gold-nomatch u_search.state_*
gold-nomatch u_search.en_*
gold-nomatch u_search.commit_*
gold-nomatch u_search.done_*
gold-nomatch u_search.point_req_*
gold-nomatch u_search.ok_*
gold-nomatch u_search.slot_clear
gold-nomatch u_search.left_setup
gold-nomatch u_search.right_setup
gold-nomatch u_search.coarse_result
gold-nomatch u_search.left_result
gold-nomatch u_search.right_result

[partition thn_gate]
amend o_commit

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
