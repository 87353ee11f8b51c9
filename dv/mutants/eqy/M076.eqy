# The fault sets the left inner-fail flag instead of clearing it when a
# left scan is set up. thn_eye reads the flag only after a re-measure, and
# there the left scan starts at or below the live code, so its first point
# counts and loads the flag again. The proof takes one pin's edge scans
# inside a view that shows the inner-fail flag only once a counted point of
# the left scan has followed its setup. The flag, the pin's scan flag and
# counting terms, the setup terms that synthesis shares with the view, the
# view's own flags and its shown output are left unmatched. Both designs start from their reset
# state, written back as init values by sim.
[gold]
read_slang -D SYNTHESIS gold/thn_pkg.sv gold/thn_eye_sum.sv gold/thn_eye_edge.sv thn_eye_edge_fail_view.sv --top thn_eye_edge_fail_view
prep -top thn_eye_edge_fail_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -D SYNTHESIS gate/thn_pkg.sv gate/thn_eye_sum.sv gate/thn_eye_edge.sv thn_eye_edge_fail_view.sv --top thn_eye_edge_fail_view
prep -top thn_eye_edge_fail_view
sim -clock i_clk -resetn i_rst_n -rstlen 1 -n 1 -w

[match thn_eye_edge_fail_view]
gold-nomatch inner_fail
gold-nomatch scan_r
gold-nomatch left_seen_r
gold-nomatch counted_left
gold-nomatch u_edge.o_inner_fail
gold-nomatch u_edge.g_pin.*.left_fail_r
gold-nomatch u_edge.g_pin.*.left_fail_nxt
gold-nomatch u_edge.has_scan_r
gold-nomatch u_edge.has_scan_nxt
gold-nomatch u_edge.has_scan
gold-nomatch u_edge.left_counts
gold-nomatch u_edge.advance
gold-nomatch u_edge.i_cmd
gold-nomatch u_edge.i_rst_n
gold-nomatch u_edge.i_live_code
gold-nomatch u_edge.i_run_right
gold-nomatch u_edge.i_has_left
gold-nomatch u_edge.i_has_right
gold-nomatch u_edge.o_code
gold-nomatch u_edge.g_pin.*.u_left_sum.i_setup
gold-nomatch u_edge.g_pin.*.u_right_sum.i_setup

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
