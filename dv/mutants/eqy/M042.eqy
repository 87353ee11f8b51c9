# The fault sets the trial code of every pin but each lane's pin 0 in the
# override. The override of thn_gate always names the gate or the latency
# target, whose codes thn_apply takes from the lane's pin 0 only, so the
# proof takes thn_gate inside a view that clears the other pins. The
# trial pins are left unmatched.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_lvl_search.sv gold/thn_gate.sv thn_gate_code_view.sv --top thn_gate_code_view
prep -top thn_gate_code_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_lvl_search.sv gate/thn_gate.sv thn_gate_code_view.sv --top thn_gate_code_view
prep -top thn_gate_code_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_gate_code_view]
gold-nomatch *trial_pins*
gold-nomatch override
gold-nomatch u_gate.o_override

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
