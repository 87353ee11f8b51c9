# The fault loads the rank, the lane mask and the CA flag in every cycle
# but the start, so in the cycle after a start they still hold the step
# input of the cycle before it. The sequencer changes its step only while
# the unit is idle and holds it from the start, and it reads the failing
# pin only with the step done, so the proof takes thn_lvl inside a view
# that does the same. In the cycle after a start the search has no
# override, point request, commit or done, so the held fields reach no
# output the view shows. The fields, the step register of the view and
# the search control state are left unmatched, together with the state
# decodes and the ok pulse, because as free cut points those let the step
# change under a running search or the search commit without a start.
# Both designs start from their reset state, written back as init values
# by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_lvl_search.sv gold/thn_lvl.sv thn_lvl_step_view.sv --top thn_lvl_step_view
prep -top thn_lvl_step_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_lvl_search.sv gate/thn_lvl.sv thn_lvl_step_view.sv --top thn_lvl_step_view
prep -top thn_lvl_step_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_lvl_step_view]
gold-nomatch step_r
gold-nomatch step_start_r
gold-nomatch take
gold-nomatch step_pin
gold-nomatch u_lvl.i_step*
gold-nomatch u_lvl.own*
gold-nomatch u_lvl.rank_r
gold-nomatch u_lvl.lane_mask_r
gold-nomatch u_lvl.ca_r
gold-nomatch u_lvl.level
gold-nomatch u_lvl.slot_mask
gold-nomatch u_lvl.start
gold-nomatch u_lvl.search_busy
gold-nomatch u_lvl.en
gold-nomatch u_lvl.commit
gold-nomatch u_lvl.done
gold-nomatch u_lvl.point_req
gold-nomatch u_lvl.ok
gold-nomatch u_lvl.fail_pin
gold-nomatch u_lvl.trial_pins
gold-nomatch u_lvl.code_pins
gold-nomatch u_lvl.o_*
gold-nomatch u_lvl.u_search.i_*
gold-nomatch u_lvl.u_search.o_*
gold-nomatch u_lvl.u_search.accept
gold-nomatch u_lvl.u_search.state_*
gold-nomatch u_lvl.u_search.en_*
gold-nomatch u_lvl.u_search.commit_*
gold-nomatch u_lvl.u_search.done_*
gold-nomatch u_lvl.u_search.point_req_*
gold-nomatch u_lvl.u_search.ok_*
gold-nomatch u_lvl.u_search.slot_clear
gold-nomatch u_lvl.u_search.left_setup
gold-nomatch u_lvl.u_search.right_setup
gold-nomatch u_lvl.u_search.coarse_result
gold-nomatch u_lvl.u_search.left_result
gold-nomatch u_lvl.u_search.right_result

[partition thn_lvl_step_view]
amend o_commit
amend o_busy
amend o_step_done

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
