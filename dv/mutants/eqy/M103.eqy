# The fault resets the walk's record of newly held lanes to all ones. In
# the first cycle after a reset no lane is in a set or in the path, so the
# record is cleared at the next edge before any walk can end, and no hold
# event can read it. The record and the event logic that reads it are
# left unmatched and proved with the walk's outputs. Both designs start from their reset state, written back
# as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_drift_walk.sv --top thn_drift_walk
prep -top thn_drift_walk
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_drift_walk.sv --top thn_drift_walk
prep -top thn_drift_walk
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_drift_walk]
gold-nomatch hold_lanes_r
gold-nomatch due
gold-nomatch ready
gold-nomatch ready_lane
gold-nomatch raise
gold-nomatch raise_rank
gold-nomatch pending_r
gold-nomatch pending_lane_r
gold-nomatch hold_event_r
gold-nomatch hold_info_r
gold-nomatch progress
gold-nomatch progress_r
gold-nomatch set_r
gold-nomatch stage_valid_r

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
