Handshake models
================

The block meets the controller on four handshakes that share one set of
live codes and one command bus: the PHY update, the controller update (with
or without a set-point switch), low power, and the training-bus borrow. We
checked their rules in Murphi with rumur before the arbitration in
``thn_apply`` and ``thn_pm`` was written. There are two models. One is at
message level and covers every handshake. The other follows the pending,
batching and commit pipeline of ``thn_apply`` cycle by cycle. Both sit in
``dv/model`` and ``make model`` runs them outside CI.

Message model
-------------

``handshake.m`` holds the block, a DFI controller and the wires between
them. Each side acts on what it last sampled from the other side, so two
requests can cross. A side changes a wire only after the other side has
sampled its previous change, because both sample every cycle. When a
sample shows an edge that the receiving state does not expect, the model
stops with an error.

The block side has the PHY update, the controller update and switch, the
low-power request with and without the collapse save, a training sequence
with firmware abort and exit sub-sequence, an oscillator round (start
borrow, run time with the bus released, read borrow, owed step), one
pending tracking step and the collapse itself as a core reset followed by
the restore. The controller may do anything DFI allows, with these limits:

* it never acknowledges a PHY update while its own controller-update
  request is up
* it raises no controller update during low power or while its PHY-update
  acknowledge is high
* it holds a controller-update request until the acknowledge has dropped,
  and it does not withdraw a low-power or controller-update request that
  has not been acknowledged
* it grants every bus request and drops the grant only after the request
  drops (a strict option makes it withhold the grant while its own update
  waits)

The model checks:

* a code changes only while the PHY-update request and acknowledge are
  both high, while the controller-update request and acknowledge are both
  high, or while training holds a granted bus
* at most one tracking step is applied per code and window
* a switch never swaps codes while training holds the bus, and only inside
  the controller-update grant
* low power is never acknowledged with a PHY update requested or open, and
  while it is acknowledged nothing borrows the bus or requests an update
* the retention copy equals the live codes whenever the retention flag is
  set, and a collapse gives back the codes and FSP it started with
* every controller update, PHY update, low-power request and bus request
  can still be answered from every reachable state (rumur liveness), and
  no state is stuck

Size: one code of two values (a step or a training commit flips it), two
set points (one trained at reset), one pending step, one channel. That is
the smallest size at which all four handshakes collide. A first version
with a four-value code reached 5.1 million states and did not finish
within five minutes on a loaded host. The checks compare codes for
equality and count steps per window separately, so two values lose
nothing.

It leaves out the following:

* timing. The 4-cycle drop bound and the 200-cycle switch bound are not
  checked here. The pipeline model covers the 4-cycle bound.
* the re-measure borrow, which follows the same rules as an oscillator
  borrow
* step errors, which end a sequence the same way as a firmware abort, and
  RESUME
* a plain core reset without collapse, and reset of the APB domain
* withdrawal of an unacknowledged controller update after tctrlupd_max.
  DFI allows it, but a controller that needs a switch cannot withdraw, so
  we check the case without withdrawal.

Rumur's liveness check proves that an answer stays reachable from every
state. It does not prove that every fair run gets one. Cover points show
that the collisions we care about are reached: a controller update
acknowledged while a PHY update waits, a PHY-update window with nothing to
apply, a switch waiting for an exit sub-sequence, a switch acknowledged
before the bus grant, a low-power request still high after a collapse,
and an oscillator round that owes a step. A cover that is not hit is an
error.

Pipeline model
--------------

``apply_pipe.m`` follows ``thn_apply`` one clock cycle per rule firing.
It holds the pending step per code, the age of the oldest pending step,
the request raised at the programmed age, the snapshot and commit in the
grant cycle, the request drop, the controller-update acknowledge and the
switch discard. The controller, the sequencer's bus hold and the
low-power accept are inputs chosen freely each cycle within the interface
rules. It has only the stalls the specification states: no request while
low power is acknowledged, a controller update is open or training holds
the bus, and no controller-update acknowledge while a PHY-update window is open or
training holds the bus.

Size: two codes, batching age 2, drop bound 4 cycles, a switch of one or
more cycles.

Ghost counters follow every step from request to its commit, replacement
or discard, so a lost or duplicated step breaks an invariant. The model
also checks:

* a committed step is the latest one requested for its code
* at most one step per code per window
* on the cycle new codes first show at the ports, the request and its
  acknowledge (or the controller-update request and acknowledge) are both
  high
* the request or acknowledge is low within 4 cycles of the grant
* no request is up while low power is acknowledged
* every pending step can still be committed, and every request answered

Cover points show a step arriving in its own grant cycle, a controller
update acknowledged while a PHY update waits, and steps discarded by a
switch.

It leaves out the code values and their range and window limits, the
200-cycle switch bound, the training commit and trial override, ranks and
lanes, and the window-bound configuration error.

Results
-------

Each model also runs as variants with one rule taken out. A variant passes
only if the checker stops on the error it is expected to find, so every
check is shown to be able to fail. The numbers below come from one run of
``make model`` on an 8-thread host shared with other jobs. The whole run,
compiles included, took 1 minute 38 seconds. A failing variant stops at
the first error it finds, so its state count changes from run to run with
the thread schedule.

.. list-table::
   :header-rows: 1

   * - Run
     - Rule taken out
     - Result
     - States
     - Seconds
   * - ``handshake``
     -
     - no error
     - 749,304
     - 15
   * - ``handshake_strict``
     - none (controller withholds the grant while its update waits)
     - no error
     - 722,040
     - 15
   * - ``handshake_no_ack_in_phyupd``
     - controller update acknowledged while a PHY update waits
     - liveness fails
     - 458,024
     - 10
   * - ``handshake_held_on_request``
     - an ungranted bus request does not hold the bus (strict controller)
     - deadlock
     - 200
     - 0
   * - ``handshake_early_switch``
     - switch waits for training to leave the bus
     - assertion
     - 531
     - 0
   * - ``handshake_lp_after_reset``
     - low-power request seen low after a core reset
     - assertion
     - 3,296
     - 0
   * - ``apply_pipe``
     -
     - no error
     - 4,361
     - 3
   * - ``apply_pipe_clear_wins``
     - a step arriving in the commit cycle stays pending
     - invariant fails
     - 65
     - 0
   * - ``apply_pipe_early_drop``
     - request held for the cycle the codes change
     - assertion
     - 868
     - 0
   * - ``apply_pipe_lp_race``
     - low-power accept stalls a request in the same cycle
     - invariant fails
     - 534
     - 0

Counterexamples
---------------

Each counterexample below is a stimulus at the block's ports that a
top-level test can replay. The expected outcome is the one the rules give.

Update requests waiting for each other
   With a tracking step pending and its age about to be reached, the
   controller raises ``i_ctrlupd_req`` for the live FSP in the same cycle
   as the block raises ``o_phyupd_req``. The controller holds
   ``i_phyupd_ack`` low while its own request is up. If the block refused
   the controller update because ``o_phyupd_req`` waits, neither side
   could move. Expected: ``o_ctrlupd_ack`` rises, the pending step shows at
   the code ports while it is high, it drops, and ``o_phyupd_req`` stays
   high. After ``i_ctrlupd_req`` drops, the controller raises
   ``i_phyupd_ack`` and ``o_phyupd_req`` drops within 4 cycles with no
   further code change. The same stimulus with a different
   ``i_ctrlupd_fsp`` gives the same order with a switch.

Update during a bus request that is not yet granted
   Firmware writes START (or an oscillator round starts), so
   ``o_trn_req`` rises. The controller does not raise ``i_trn_gnt``, and
   raises ``i_ctrlupd_req`` for the live FSP instead, holding the grant
   back until its update is done. If the waiting request counted as
   holding the bus, both sides would wait for ever. Expected:
   ``o_ctrlupd_ack`` rises while ``o_trn_req`` is high and no frame has
   been issued. Once ``i_ctrlupd_req`` has dropped the controller grants
   and the sequence runs. With a different ``i_ctrlupd_fsp`` the switch is
   acknowledged at once, and once ``i_trn_gnt`` rises the block drops
   ``o_trn_req`` without a valid frame and ends the sequence with cause
   ABORT_FSP.

Switch during training
   While a search step issues frames on a granted bus, the controller
   raises ``i_ctrlupd_req`` with another FSP. Expected: ``o_ctrlupd_ack``
   stays low until the exit sub-sequence has run with the old write Vref
   and ``o_trn_req`` has dropped. The new FSP's codes show only after
   ``o_ctrlupd_ack`` has risen.

Low-power request still high after a collapse
   A low-power request at the collapse threshold is acknowledged after the
   save. The controller asserts the core reset with ``i_aon_rst_n`` high
   and releases it while ``i_lp_req`` is still high, then drops
   ``i_lp_req`` some cycles after the port opens. Taken as a new request,
   the high level would start a second save and raise an ``o_lp_ack`` the
   controller never asked for. Expected: ``o_lp_ack`` stays low until
   ``i_lp_req`` has been low, and a later request is acknowledged as
   usual.

Low-power accept in the cycle a request is raised
   With one step pending, the controller raises ``i_lp_req`` so that the
   block sees it in the cycle the step reaches the batching age (the test
   sweeps the arrival over two cycles either side). If ``thn_pm`` accepts
   from registered state while ``thn_apply`` raises in the same cycle, both
   ``o_lp_ack`` and ``o_phyupd_req`` come up. Expected: ``o_lp_ack`` and
   ``o_phyupd_req`` are never high together, and exactly one of them
   rises first.

Step arriving in the grant cycle
   A step for a pin is pending and granted. In the grant cycle a new step
   for the same pin arrives. A clear that wins over the new step loses it.
   Expected: the new step stays pending and is applied in the next window.
   This is a unit test of ``thn_apply``, because the arrival cycle cannot
   be placed from the top-level ports.

Request dropped with the code change
   If ``o_phyupd_req`` drops on the same clock edge as the new codes
   appear, the controller sees the codes change after the window. Expected
   at ``thn_apply``: ``o_phyupd_req`` is high in the first cycle the new
   code shows.

Rules we decided
----------------

These are stated in the interface specification:

* A bus request that has not been granted does not hold the bus. A
  controller update, with or without a switch, is acknowledged while
  ``o_trn_req`` waits for ``i_trn_gnt``. No frame is issued while
  ``o_ctrlupd_ack`` is high.
* The block never drops ``o_trn_req`` before its grant. A borrow aborted
  before its grant drops the request when ``i_trn_gnt`` rises, without
  issuing a frame.
* A switch aborts any borrow in progress, including an oscillator
  sub-sequence, and cancels the oscillator round.
* After a core reset the block acknowledges no low-power request until it
  has seen ``i_lp_req`` low.
* A low-power accept and a PHY-update request are settled in the same
  cycle. In the cycle the low-power request is accepted no request is
  raised.
* A step that arrives in the grant cycle stays pending for the next
  window.
* ``o_phyupd_req`` is high in the first cycle the new codes show, and it
  drops within 4 cycles of the grant.
* The block raises no PHY-update request while its controller-update
  acknowledge is high or the controller-update handshake has not ended.
* A collapse loses the pending steps, because they are held in core
  flops. Tracking requests them again.
