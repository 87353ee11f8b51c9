# The fault resets the cap flag of the further-step pipeline to ones. The
# flag is written in every cycle after the reset, and in the first one its
# two readers are gated by the live flag of the same stage, which the reset
# clears, so the proof takes the oscillators inside the view of M072 and
# leaves the cap flag unmatched with the pipeline it feeds. Both designs
# start from their reset state, written back as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_drift_osc.sv thn_drift_osc_further_view.sv --top thn_drift_osc_further_view
prep -top thn_drift_osc_further_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_drift_osc.sv thn_drift_osc_further_view.sv --top thn_drift_osc_further_view
prep -top thn_drift_osc_further_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_drift_osc_further_view]
gold-nomatch further
gold-nomatch further_full
gold-nomatch sample_r
gold-nomatch u_osc.far_live_r
gold-nomatch u_osc.high_full_r
gold-nomatch u_osc.dist_live_r
gold-nomatch u_osc.high_live_r
gold-nomatch u_osc.further_r
gold-nomatch u_osc.further_full_r
gold-nomatch u_osc.o_rd_further*

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
