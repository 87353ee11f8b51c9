Formal proofs
=============

We prove with SymbiYosys the rules that simulation misses most easily:
the update rules of thn_apply, the atomic SAVE and the switch bound of
thn_fsp, the clock-domain bridge of thn_regs, the bus rules of thn_seq
and the point-request rule of the search units that the thn_seq proof
assumes. Each unit has a harness in ``formal/`` that instantiates it at a
small size, drives its inputs freely within the rules of its neighbours,
and states every property as an immediate assertion. Every property is
also written as a concurrent assertion at the end of the unit, so that
Verilator checks it in every simulation.

``make formal`` runs every proof below and fails when a property fails,
when an induction does not close, or when a proof runs longer than 40
minutes (``PROOF_TIMEOUT`` in ``formal/Makefile``). A bounded proof checks every input sequence up to its depth from
reset and no further.

.. list-table::
   :header-rows: 1

   * - Proof
     - Kind
     - Engine
     - Run time
   * - ``thn_apply``, update rules
     - full, k-induction of depth 4
     - smtbmc yices
     - 107 s
   * - ``thn_fsp_atomic``, atomic SAVE
     - full, k-induction of depth 4
     - smtbmc yices
     - 1 s
   * - ``thn_fsp_bound``, switch bound
     - bounded, 72 cycles
     - smtbmc yices
     - 72 s
   * - ``thn_regs``, bridge transfers, resets and completion bound
     - bounded, 50 solver steps
     - smtbmc yices
     - 188 s
   * - ``thn_seq_bound``, frames and exit sub-sequences
     - bounded, 22 cycles
     - smtbmc yices
     - 115 s
   * - ``thn_seq_reach``, release after an abort reached
     - cover, 22 cycles
     - smtbmc yices
     - 8 s
   * - ``thn_lvl``, ``thn_gate``, no point request with step done
     - full, k-induction of depth 4
     - smtbmc yices
     - 51 s, 52 s
   * - ``thn_lvl_reach``, ``thn_gate_reach``, point request and step done
       reached
     - cover, 8 cycles
     - smtbmc yices
     - 50 s, 50 s
   * - ``thn_eye_bound``, no point request with step done or a Vref-set
       request
     - bounded, 24 cycles
     - smtbmc yices
     - 1,268 s
   * - ``thn_eye_reach``, point request, Vref-set request and step done
       reached
     - cover, 10 cycles
     - smtbmc yices
     - 728 s

``make formal`` runs the proofs in parallel, as many at once as ``JOBS``
allows, and starts the longest first. The run times above are from one
run with two jobs on a machine shared with other jobs, under a load of
about 16 on 8 cores, which took 295 s in all. The rows of the search
units are from a later run with two jobs under a load of about 45, which
took 3,257 s in all and in which ``thn_regs`` took 1,011 s. The rows of
``thn_apply`` and ``thn_fsp`` are from a later run of those three proofs
one after another, beside other jobs under a load of about 10. Run alone
under a lighter load, ``thn_eye_bound`` took 268 s and ``thn_eye_reach``
169 s at a depth of 24, most of it the elaboration of thn_eye.

thn_apply
---------

The harness (``formal/thn_apply_fv.sv``) runs the unit at one rank with
two tracked pins.

Setup
~~~~~

* Size: one rank, per-bit deskew on.
* Engine: smtbmc with yices, k-induction of depth 4. Both the base case
  and the induction step pass, so the result is a full proof, not a
  bounded one.
* A power-on reset is applied in the first cycle only. A core reset alone
  (``i_rst_n`` low, the live reset high) is free in every later cycle.
  The properties are checked from the third cycle, once the harness
  history registers are filled, and the harness clears its own records
  of grants, windows and acknowledges with a core reset.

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
~~~~~~~~~~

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
   * - ``o_phyupd_req`` never drops before its acknowledge, except in a core
       reset.
     - ``thn_apply_phyupd_held``
   * - In a core reset no code port, live window, read Vref, DRAM write
       Vref, gate, latency, WCK or CA code changes, also when a commit or a
       window falls in the reset's first cycle.
     - ``thn_apply_code_kept_in_reset``, ``thn_lane_kept_in_reset``,
       ``thn_store_ca_kept_in_reset``
   * - ``o_ctrlupd_ack`` never rises in a cycle after ``i_phyupd_ack``,
       ``i_bus_held`` or ``i_hold`` was high. ``i_seq_busy`` alone does not hold it off,
       because a bus request that waits for its grant does not hold the
       bus.
     - ``thn_apply_ctrlupd_raise``, ``thn_ctrl_ack_not_on_held_bus``
   * - ``o_phyupd_req`` never rises in a cycle after ``i_phyupd_ack``,
       ``i_lp_active``, ``i_seq_busy`` or ``i_hold`` was high.
     - ``thn_apply_phyupd_raise``, ``thn_ctrl_nothing_on_hold``
   * - ``o_phyupd_req`` never rises in a cycle after one in which no step
       was pending. The harness keeps its own copy of the pending steps of
       pins 0 and 1, set and cleared as Pending steps in the interface
       specification (Live codes and updates) states.
     - ``thn_apply_phyupd_pending``, ``thn_ctrl_request_pending``

Induction invariants
~~~~~~~~~~~~~~~~~~~~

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
* The harness copy of the pending steps equals the pending flops of pins
  0 and 1, and no other code has a pending step.

Not covered
~~~~~~~~~~~

The result readout, the row readout and row loads, the override path,
the minimal build, the second rank and a guard band that changes under
traffic are left to the unit testbench.

thn_fsp
-------

The harness (``formal/thn_fsp_fv.sv``) runs the store at one rank, so a
set point has 16 live rows. The SRAM is replaced by a stand-in whose read
data is free in every cycle, so the proofs hold for any content, and the
harness watches the SRAM's enable, write and address.

Atomic SAVE
~~~~~~~~~~~

Every input is free, including ``i_rst_n`` and ``i_aon_rst_n`` in every
cycle after the first, so a switch, a collapse save, a reload, a core
reset or an always-on reset can meet a SAVE or a write-back at any cycle.
The harness keeps a record of the rows of the spare bank written since
the store last left its idle state.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Property
     - Assertion in the RTL
   * - No SRAM write reaches the bank of a valid set point.
     - ``thn_fsp_valid_rows_kept``, ``thn_fsp_no_write_to_live_bank``
   * - The bank of a set point and its valid bit change only in the cycle
       after a rename of that set point, apart from an always-on reset,
       which clears the valid bits.
     - ``thn_fsp_bank_moves_on_rename``
   * - A rename takes a spare bank in which the same operation has written
       every live row.
     - ``thn_fsp_rename_full_spare``
   * - A core reset keeps the stored flag and the commit record. One that
       begins while the rows of a switch, a reload or a restore are loading
       (from the cycle after the first row load to the operation's done)
       clears the flag and sets the record.
     - ``thn_fsp_flags_kept_in_reset``, ``thn_fsp_cut_load_dirty``
   * - A save done outside a cycle of the always-on reset comes with the
       valid bit of the live set point, or the retention flag, set.
     - ``thn_fsp_save_done_valid``, ``thn_fsp_ret_done_flag``

Together these give the rule of the specification: the rows that can be
read for a set point are always either all of its old rows with the old
valid bit or all of the new rows with the valid bit set. Induction
closes with these invariants, proved along with the properties: the four
banks and the spare are a permutation of banks 0 to 4, a SAVE or
write-back writes only the spare and a collapse save only banks 5 and 6,
the write record holds exactly the rows below the count while the spare
is filled, an operation cut by an always-on reset runs with every
valid bit clear, the read pipeline and the load record are busy only in
the read states of a reload, a switch or a restore, and a restore reads
under the hold. The harness drives the live reset as the top level does,
from both resets and the retention flag.

Switch bound
~~~~~~~~~~~~

The switch request follows thn_apply: it is held with a stable target
until ``o_swap_done``, dropped after it, and not raised during a restore.
A collapse save is not requested while a switch waits, which the power
manager ensures, but one already running delays the switch. No reset
falls inside the measured interval.

* ``o_swap_done`` follows the rise of ``i_swap_req`` within 3 * R + 16
  cycles, where R = 2 * ``NUM_RANKS`` * 8 is the number of live rows (64
  cycles here, 112 in the default build). The worst case is a collapse
  save that has just begun when the request rises (R + 9 cycles), then
  the write-back and the load (2 * R + 6). The assertion in the RTL is
  ``thn_fsp_swap_bound``, which leaves a restore out of the count.

Not covered
~~~~~~~~~~~

The data of the rows (the stand-in returns free data), the minimal build,
the second rank and the content of a restore are left to ``fsp_unit`` and
the ``top_fsp_`` tests.

thn_regs
--------

The harness (``formal/thn_regs_fv.sv``) runs the whole register slave,
both halves of the bridge and the register file, with ``i_clk`` and
``i_pclk`` as two free clocks (sby ``multiclock on``). A solver step may
raise either clock, both or neither, so every phase relation of the two
clocks is covered. Every control input passes through a flop of its own
clock in the harness, so it changes only at an edge of that clock, as it
would from a flop of that domain.

Inputs are free except for the following.

* Each reset is held low for at least 4 edges of both clocks, and both
  start in reset.
* A core edge falls between every two APB edges, so the core clock is at
  least as fast as the APB clock. The specification's clocks (575 MHz and
  at most 200 MHz) meet this with room to spare. Without this rule the
  bridge fails, see Findings below.
* The APB master follows APB4: a transfer opens with a setup cycle, and
  its access cycle holds every signal until PREADY.
* The table answers a request once, and only while it is raised.

Every access the APB half accepts gets the next number, and the core half
records the number of the access it takes.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Property
     - Assertion in the RTL
   * - The core takes an access only once, and only one that the APB half
       accepted and the core has not taken before.
     - ``thn_regs_core_takes_once``
   * - An access that completes without PSLVERR was taken by the core, and
       it was the access just accepted.
     - ``thn_regs_okay_was_taken``
   * - The APB half accepts no access once the core reset has been low for
       3 APB edges, and the core takes none once the APB reset has been
       low for 3 core edges (the two synchronizer stages and the edge that
       samples them).
     - ``thn_regs_no_accept_core_reset``, ``thn_regs_no_take_apb_reset``
   * - Without a reset, PREADY follows an accepted access within 14 APB
       cycles, counting only the APB cycles in which the core clock ran
       and no table access waited for the sequencer.
     - ``thn_regs_done_bound``

The proof is bounded at 50 solver steps, which holds at
least one complete access with a reset of either side around it. The
pdr engine did not close a full proof in 15 minutes, and the invariants
for k-induction across the two synchronizer paths were not written.

Findings
~~~~~~~~

With the APB clock faster than the core clock, which the specification
does not allow, the bridge loses its once-only rule. A core reset during
an access lets the APB half give up on it (PSLVERR) after the cut wait,
while its request is still in the core's synchronizer. After the reset
the core takes that request with the command of the next access, and
the same access is then taken a second time. pdr found this trace at
step 80 before the clock rule was added. The ``regs_unit`` testbench
runs the APB clock faster than the core clock at one of its five ratios
(1,306 ps against 1,739 ps), and it passed with the assertions in place.

thn_seq
-------

The harness (``formal/thn_seq_fv.sv``) runs the sequencer at one rank.
The table SRAM is replaced by the same free-data stand-in as in thn_fsp,
so every fetch returns a free entry and every table content is covered.
Inputs are free except for the following.

* The controller grants only a raised request, holds the grant while the
  request stays up, and drops it at any time after the request.
* The set-point store answers only a save or reload request.
* A search unit asks for a point only while the point stage is idle, and
  never in the cycle in which it reports its step done or asks for a Vref
  set. The point stage takes the request in that cycle while the walk
  leaves the search state, and it would then send the point's frames
  after the bus is released. The search units are proved to keep this
  rule on their own (see Search units), thn_lvl and thn_gate fully and
  thn_eye to a bound.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Property
     - Assertion in the RTL
   * - A CA frame, a write burst or a raw capture request leaves only while
       ``o_trn_req`` and ``i_trn_gnt`` are both high.
     - ``thn_seq_frame_granted``, ``thn_seq_data_in_search``
   * - After an abort in a search step that has an exit sub-sequence (any
       step but a re-measure), ``o_trn_req`` falls only after the exit
       sub-sequence has started and the walk has left it.
     - ``thn_seq_ctrl_exit_before_release``
   * - The walk leaves an exit sub-sequence only at its END entry, on an
       exit failure, on an MRR timeout or on an illegal entry.
     - ``thn_seq_ctrl_exit_left_at_end``
   * - A run that has been taken and is not stopped raises ``o_trn_req``
       in the cycle after its first cycle in SEQ_REQ, whatever
       ``i_lp_active`` does.
     - ``thn_seq_ctrl_req_raised``

The proof is bounded at 22 cycles. A cover check (task ``reach``)
reaches a release after an aborted search step and its exit sub-sequence
14 cycles after reset, so the depth holds at least one such run.

Search units
------------

The proof of thn_seq assumes that a search unit never raises
``o_point_req`` in the cycle in which it raises ``o_step_done`` or, for
thn_eye, ``o_vref_set_req``. One harness (``formal/thn_search_fv.sv``)
runs thn_lvl or thn_gate and another (``formal/thn_eye_fv.sv``) runs
thn_eye. Both connect the unit by its ports only, so they hold across
changes of the unit's body, and both read the whole file list of
``rtl/thn.f``.

* Size: one rank. thn_eye is built without per-bit deskew, so it keeps
  one window per lane.
* Every input is free in every cycle, the step, its start and abort, the
  point results and their tags, the Vref-set answer, the live codes and
  the configuration included. Reset is applied in the first cycle only.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Property
     - Assertion in the RTL
   * - ``o_point_req`` is never high together with ``o_step_done``.
     - ``thn_lvl_no_point_at_done``, ``thn_gate_no_point_at_done``,
       ``thn_eye_no_point_at_done``
   * - ``o_point_req`` of thn_eye is never high together with
       ``o_vref_set_req``.
     - ``thn_eye_no_point_at_done``

The thn_lvl and thn_gate proofs are full proofs by k-induction of depth
4. The thn_eye proof is bounded at 24 cycles. Its induction does not close
at any depth from the ports alone, because a state in which the Vref-set
request flag is high while the search asks for points is unreachable but
stable, and ruling it out needs an invariant on the unit's internal state,
which the port-only harness cannot name. The cover tasks reach a point
request, a Vref-set request and a step done within the depth (thn_eye at
cycles 8, 5 and 4).

