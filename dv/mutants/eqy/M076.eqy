# The fault sets the left inner-fail flag instead of clearing it when a
# left scan is set up. thn_eye reads the flag only after a re-measure, and
# there the left scan starts at or below the live code, so its first point
# counts and loads the flag again. The proof takes the pin inside a view
# that drives the fine scans in thn_eye's orders and shows the edge sums
# and the inner-fail flag only where thn_eye reads them. The fine scan of
# the pin, the order registers of the view and the shown outputs are left
# unmatched and proved as one sequential partition. Both designs start
# from their reset state, written back as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_eye_tree.sv gold/thn_eye_edge.sv gold/thn_eye_pin.sv gold/thn_eye_lane.sv thn_eye_scan_view.sv --top thn_eye_scan_view
prep -top thn_eye_scan_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_eye_tree.sv gate/thn_eye_edge.sv gate/thn_eye_pin.sv gate/thn_eye_lane.sv thn_eye_scan_view.sv --top thn_eye_scan_view
prep -top thn_eye_scan_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_eye_scan_view]
gold-nomatch phase_*
gold-nomatch legal_*
gold-nomatch remeasure_*
gold-nomatch first_*
gold-nomatch live_*
gold-nomatch end_*
gold-nomatch scan_code_*
gold-nomatch left_setup
gold-nomatch right_setup
gold-nomatch command
gold-nomatch one_command
gold-nomatch span_end
gold-nomatch left_seen_*
gold-nomatch setup_r
gold-nomatch setup_right_r
gold-nomatch quiet_*
gold-nomatch read_ok
gold-nomatch left_sum
gold-nomatch right_sum
gold-nomatch inner_fail
gold-nomatch code
gold-nomatch code_r
gold-nomatch o_left_sum
gold-nomatch o_right_sum
gold-nomatch o_inner_fail
gold-nomatch g_pin.u_unit.has_scan
gold-nomatch g_pin.u_unit.setup_code
gold-nomatch g_pin.u_unit.right_init
gold-nomatch g_pin.u_unit.o_code
gold-nomatch g_pin.u_unit.o_left_sum
gold-nomatch g_pin.u_unit.o_right_sum
gold-nomatch g_pin.u_unit.o_inner_fail
gold-nomatch g_pin.u_unit.u_edge.*

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
