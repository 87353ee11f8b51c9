Formal proof of thn_apply
=========================

We prove the update rules of thn_apply with SymbiYosys. The harness
(``formal/thn_apply_fv.sv``) instantiates the unit, drives its inputs
freely within the controller's handshake rules, and states every property
as an immediate assertion. ``make formal`` runs the proof and fails when
a property fails, when the induction does not close, or when the run
exceeds 20 minutes.

Setup
-----

* Size: one rank, per-bit deskew on.
* Engine: smtbmc with yices, k-induction of depth 4. Both the base case
  and the induction step pass, so the result is a full proof, not a
  bounded one. The run takes about 2 minutes.
* Reset is applied in the first cycle only. The properties are checked
  from the third cycle, once the harness history registers are filled.

Inputs are free except for the following.

* The trial override is off (``en`` = 0). The override path is covered
  by simulation.
* No row is loaded from the set-point store, so a switch keeps the codes.
  ``i_swap_done`` is free but high only under ``o_swap_req``, and the
  harness makes the target the live FSP when it is. ``i_hold`` and the
  valid bits are free.
* Tracking requests and commit data (code, left and right margin) are
  free on pins 0 and 1 and zero on the other 70 pins. Commit target, lane
  mask, ``i_bus_held``, ``i_seq_busy``, ``i_lp_active`` and the set point
  of a controller update are free.
* The guard band is held constant. The batching age is 0 to 3 cycles and
  the window bounds and update type are free.
* ``i_phyupd_ack`` rises only while ``o_phyupd_req`` is high, is held
  while the request stays up, and is not raised while ``i_ctrlupd_req``
  is high.
* ``i_ctrlupd_req`` is held, with a stable set point, until
  ``o_ctrlupd_ack`` has dropped.
* ``i_commit`` is high only while ``i_bus_held`` is high and was high in
  the cycle before, which the harness gives to ``i_bus_owned``.

Properties
----------

The same rules are checked in simulation by concurrent assertions in the
RTL. The harness keeps its own copy of the absolute window edges of pins
0 and 1, set at each commit, and checks the guard band against it. The
RTL assertion checks the window in the margin form that the store uses.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Property
     - Assertion in the RTL
   * - A read or write code changes only in the cycle after a commit
       while the bus is held, the window that follows a PHY-update grant
       by one cycle, or the first cycle of a controller-update
       acknowledge.
     - ``thn_lane_code_stable``, ``thn_lane_code_rules``,
       ``thn_apply_codes_in_window``
   * - In a window every code moves by at most one, and all of them in the
       same cycle.
     - ``thn_lane_code_rules``, ``thn_lane_copies_agree``,
       ``thn_ctrl_one_commit``
   * - A step never moves a code toward an edge of its pin's window to
       closer than the guard band, and a moved code stays inside its
       window (pins 0 and 1).
     - ``thn_lane_code_rules``
   * - ``o_phyupd_req`` stays high for two cycles after the grant and is
       low three cycles after it. The acknowledge of a controller update
       for the live FSP is high for exactly two cycles. Both are within
       the 4-cycle bound.
     - ``thn_apply_phyupd_drop``, ``thn_apply_ctrlupd_drop``,
       ``thn_ctrl_update_ack_drop``
   * - The acknowledge of a switch stays high until the set-point store
       reports the swap done and drops two cycles after it.
     - ``thn_ctrl_switch_ack_drop``
   * - Every window is followed in the next cycle by the applied-step
       record.
     - ``thn_apply_applied_after_window``
   * - A code moved by a window shows at the ports while ``o_phyupd_req``
       and ``i_phyupd_ack`` are both high, or while ``o_ctrlupd_ack`` is
       high.
     - ``thn_apply_codes_show_in_window``
   * - ``o_phyupd_req`` never drops before its acknowledge.
     - ``thn_apply_phyupd_held``
   * - ``o_ctrlupd_ack`` never rises in a cycle after ``i_phyupd_ack``,
       ``i_bus_held`` or ``i_hold`` was high. ``i_seq_busy`` alone does not hold it off,
       because a bus request that waits for its grant does not hold the
       bus.
     - ``thn_apply_ctrlupd_raise``, ``thn_ctrl_ack_not_on_held_bus``
   * - ``o_phyupd_req`` never rises in a cycle after ``i_phyupd_ack``,
       ``i_lp_active``, ``i_seq_busy`` or ``i_hold`` was high.
     - ``thn_apply_phyupd_raise``, ``thn_ctrl_nothing_on_hold``

Induction invariants
--------------------

Induction closes with a few invariants of the reachable state, which are
proved along with the properties.

* The request and acknowledge registers match their state machines, and
  the grant and acknowledge states agree with the harness counters of
  cycles since the grant.
* The copies of the window and discard decisions in every lane, and the
  store's copy of the window, equal the controller's own registers, which
  match its states.
* The override stages hold no hit while the override is off, so the code
  ports equal the live codes.
* For pins 0 and 1 the harness edges equal the live code less the left
  distance and plus the right distance, and the two distances add up to
  at most 254.

Not covered
-----------

The result readout, the row readout and row loads, the override path,
the minimal build, the second rank and a guard band that changes under
traffic are left to the unit testbench.
