# The fault resets the right hold flag of a lane's pin sums to one. The
# flag is loaded by every right setup, and the search reads a sum only
# after a first-pass setup of its side has restarted it, so the reset value
# is never read. The sums have no reset and may differ before that setup,
# so the proof takes the lane form of the edge scans (nine pins, choosing)
# inside a view that shows each side's sums only from the cycle after such
# a setup, and not after a setup that follows its own side's setup in the
# next cycle, which the search never issues. The flag, the right sums, the view's flags of the right side and
# its outputs of them are left unmatched. Both designs start from their
# reset state, written back as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_eye_sum.sv gold/thn_eye_edge.sv thn_eye_edge_sum_view.sv --top thn_eye_edge_sum_view
prep -top thn_eye_edge_sum_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_eye_sum.sv gate/thn_eye_edge.sv thn_eye_edge_sum_view.sv --top thn_eye_edge_sum_view
prep -top thn_eye_edge_sum_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_eye_edge_sum_view]
gold-nomatch right_sum
gold-nomatch right_start_r
gold-nomatch right_live_r
gold-nomatch right_setup_r
gold-nomatch right_setup
gold-nomatch u_edge.g_hold.right_hold_r
gold-nomatch u_edge.right_hold
gold-nomatch u_edge.o_right_sum
gold-nomatch u_edge.g_pin.*.u_right_sum.*
gold-nomatch u_edge.i_cmd
gold-nomatch u_edge.i_rst_n

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
