# LAYOUT PARTITIONS
# With THN_MACROS=1 a parent is laid out with these children as macros. The
# flow lays out each child first from block.mk, and one layout serves every
# instance of the child. Synthesis alone takes the children as black boxes.
# Every partition, the own logic of a parent included, stays under 40,000
# cells. The Makefile passes this tree to sta_synth.tcl, which finds a child
# as the instance u_ and the module name without its parent's name (u_eye in
# thn_top, u_pin in thn_eye).
#
# A child may sit deeper than one level. thn_apply_store is laid out as part
# of thn_apply, so that the tree stays two levels deep, and thn_pm (about 100
# cells and the clock gates) and thn_keep as part of thn_top.
#
# A module whose ports would need a utilization under 10% for the die edge to
# hold them is laid out with its parent, where its nets stay inside:
# - thn_gate (3,636 ports) goes with thn_top, whose own logic ORs its
#   override, commit and step outputs with those of thn_eye and thn_lvl.
# - thn_eye_center (7,569 ports) goes with thn_eye. It takes the window sums
#   of every pin and gives the commit codes and margins of thn_eye.
# - thn_apply_row (8,866 ports) and thn_apply_res (8,461 ports) go with
#   thn_apply. Both read the whole live state of thn_apply_store.
# thn_drift_nudge goes with thn_drift. As a child it would have about 4,300
# ports, and the worst paths of thn_drift run from its forget decode into the
# nudge's debt.
THN_CHILDREN_thn_top = thn_cmp thn_regs thn_fsp thn_lvl thn_seq thn_eye \
                       thn_apply thn_drift thn_patgen
THN_CHILDREN_thn_eye = thn_eye_pin thn_eye_span thn_eye_ctrl
THN_CHILDREN_thn_apply = thn_apply_ovr thn_apply_lane
THN_CHILDREN_thn_drift = thn_drift_filter thn_drift_osc thn_drift_queue
THN_CHILDREN_thn_patgen = thn_patgen_lane
