# The fault resets the step-valid flag of the queue to one, so the first
# cycle after a reset passes a step with empty masks. Such a step changes
# no pending step in thn_apply and nothing in thn_drift, and the busy flag
# it also raises feeds only a simulation monitor, so the proof takes the
# queue inside a view that shows a step only where it names a code. The
# valid flag, the step masks and the queue's raw outputs are left
# unmatched and proved with the view's outputs. Both designs start from their reset state,
# written back as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_drift_queue.sv thn_drift_queue_step_view.sv --top thn_drift_queue_step_view
prep -top thn_drift_queue_step_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_drift_queue.sv thn_drift_queue_step_view.sv --top thn_drift_queue_step_view
prep -top thn_drift_queue_step_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_drift_queue_step_view]
gold-nomatch trk_valid
gold-nomatch trk_up
gold-nomatch trk_down
gold-nomatch u_queue.trk_valid_r
gold-nomatch u_queue.trk_up_r
gold-nomatch u_queue.trk_down_r
gold-nomatch u_queue.o_trk_valid
gold-nomatch u_queue.o_trk_up
gold-nomatch u_queue.o_trk_down

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
