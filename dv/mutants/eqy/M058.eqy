# The fault changes the default of the read clear mask, but the loop below
# it assigns every rank and lane of the mask in the same block, so the
# default is never seen. The fault is in the logic of thn_drift itself, so
# its filters, queues, oscillator rounds and nudge are read as black boxes
# and every net is matched.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_drift_filter.sv gold/thn_drift_osc.sv gold/thn_drift_queue.sv gold/thn_drift_nudge.sv gold/thn_drift.sv --top thn_drift --blackboxed-module thn_drift_filter --blackboxed-module thn_drift_osc --blackboxed-module thn_drift_queue --blackboxed-module thn_drift_nudge
prep -top thn_drift

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_drift_filter.sv gate/thn_drift_osc.sv gate/thn_drift_queue.sv gate/thn_drift_nudge.sv gate/thn_drift.sv --top thn_drift --blackboxed-module thn_drift_filter --blackboxed-module thn_drift_osc --blackboxed-module thn_drift_queue --blackboxed-module thn_drift_nudge
prep -top thn_drift

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
