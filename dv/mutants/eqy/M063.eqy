# The fault resets both LFSR states to ones instead of zeros. Every point
# start loads the start state, and the beat data of each stream is sent or
# compared only for the beats of a point, so the proof takes the lane
# inside a view that shows each stream from its first beat at or after the
# first point start. The states, the beat data registers, the lane
# outputs of the data and the flags of the view are left unmatched and
# proved as one sequential partition. Both designs start from their reset
# state, written back as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_patgen_lane.sv thn_patgen_lane_point_view.sv --top thn_patgen_lane_point_view
prep -top thn_patgen_lane_point_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_patgen_lane.sv thn_patgen_lane_point_view.sv --top thn_patgen_lane_point_view
prep -top thn_patgen_lane_point_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_patgen_lane_point_view]
gold-nomatch started_r
gold-nomatch wr_read_r
gold-nomatch exp_read_r
gold-nomatch in_point
gold-nomatch wr_data
gold-nomatch exp_data
gold-nomatch u_lane.state_r
gold-nomatch u_lane.gen_state
gold-nomatch u_lane.wr_data_r
gold-nomatch u_lane.exp_data_r
gold-nomatch u_lane.o_wr_data
gold-nomatch u_lane.o_exp_data

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
