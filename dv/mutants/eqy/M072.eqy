# The fault resets the live flag of the further-step pipeline to ones, so
# the further steps may show a false value in the third cycle after a
# reset. The nudge reads them only in the last stage of its commit
# pipeline, which the reset clears and which is set no earlier than the
# fifth cycle after it, so the proof takes the oscillators inside a view
# that shows the further steps only in that stage of a copy of the
# pipeline without its clears. The live flags, the further steps, the
# view's pipeline and its outputs are left unmatched and proved as one
# sequential partition. Both designs start from their reset state,
# written back as init values by sim.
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
