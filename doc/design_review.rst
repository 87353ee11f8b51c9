Design review
=============

The plan was reviewed twice before design work, each time by reviewers who
had only the requirements and the plan. They worked concrete cases through
it and reported faults they could show. The table keeps each finding, the
fix now in the specification and the test or run that covers it. A test
named here that is on the known-issues list of the README is marked so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A collapse-level save sets the retention flag, the controller leaves
       low power without collapsing, and a later plain core reset restores
       stale codes. A save cut by a reset at row 10 restores a mix of new
       and old rows.
     - high
     - The flag is cleared before the first retention row is written, set
       after the last, and cleared when the low-power request ends without
       a core reset.
     - ``fsp_unit`` (flag cleared before the first row and when the
       request ends, reset in mid save), ``top_fsp_collapse``,
       ``top_fsp_resets``
   * - DR-2
     - After a collapse the codes come back but the configuration, the
       table and the lock do not, so tracking stops and the lock is lost.
     - high
     - The retention save also holds the configuration and lock in spare
       rows of the set-point SRAM, and the table SRAM is on the retention
       supply.
     - ``fsp_unit``, ``regs_unit`` (restore path), ``top_fsp_collapse``
   * - DR-3
     - Oscillator baselines lived only in flops, so every DVFS step caused a
       retrain and a collapse lost them. A code at 0 stepped down wrapped
       to 1023.
     - high
     - Baselines are saved per set point. A switch or low-power entry
       cancels an oscillator round. Every step saturates at the code range
       and is checked against the pin's window less the guard band.
     - saturation and window clamp: ``apply_unit``, ``drift_unit``.
       Baselines per set point: ``fsp_unit``, ``drift_unit``,
       ``top_track_owed_switch``.
   * - DR-4
     - An abort during a training step dropped the trial codes but left the
       DRAM in training mode or at a trial write Vref.
     - high
     - Every search entry names an exit sub-sequence that runs after every
       pass, failure and abort, before the bus is released.
     - ``seq_unit``, ``top_abort_fw``, ``top_abort_switch``,
       ``top_abort_steps``, ``top_switch_steps``
   * - DR-5
     - CA training and WCK leveling feedback has no read burst, so every
       run failed on the read timeout.
     - high
     - A raw-capture request per lane returns one beat of ungated samples.
       CA patterns come from the pattern generator, which also supplies
       the expected feedback.
     - ``lvl_unit``, ``cmp_unit``, ``patgen_unit``, ``top_ca_train``,
       ``top_wck_lvl``
   * - DR-6
     - Two lanes of a channel picked different write Vref rows, but the
       Vref-set entry deposited one operand per channel.
     - medium
     - The DRAM write Vref is per byte lane, and the Vref-set entries issue
       one MRW per byte with that lane's own trial Vref (operand sources 3
       and 4).
     - ``seq_unit``, ``eye_wr``, ``top_wr_eye``
   * - DR-7
     - The write-eye commit had no live flops for write windows or the DRAM
       write Vref, so saves wrote zeros over them.
     - medium
     - The live set holds write windows and the DRAM write Vref per lane
       and rank, filled by the commit and read by every save.
     - ``apply_unit`` (write-target commit and readout), ``top_wr_eye``,
       ``top_fsp_switch``
   * - DR-8
     - An eye from 10 to 50 with a coarse step of 4 and an intermittent
       failure at 28 was split, giving center 39.5 and margin 10 instead of
       30 and 20.
     - medium
     - A lone failing point is measured once more at the end of its row. A
       pass bridges the run, a second failure splits it and sets the
       two-region flag.
     - ``eye_lone_point``, ``eye_lane_lone_point``, ``eye_wr_lone_point``,
       ``top_lone_fail``, ``top_wr_eye_lone_fail``
   * - DR-9
     - One oscillator step per 65,536-cycle round left the minimal build 2
       steps behind after about 58,000 cycles.
     - high
     - The default interval is 8,192 cycles and a round owes one step per
       whole threshold crossed.
     - ``drift_unit``, ``top_track_write_dqi``, ``top_track_drift_min``
   * - DR-10
     - Full read-eye re-measures on the worst pin needed every window to be
       at least 29 steps wide to keep the gated enables low 97% of cycles.
     - medium
     - The re-measure scans only the guard band plus 3 steps around each
       stored edge, both ranks in one borrow.
     - ``eye_remeasure``, ``eye_lane_remeasure``, ``top_track_remeasure``,
       ``top_track_drift``
   * - DR-11
     - A PHY-update request whenever any step was pending gave a window
       about every 140 cycles.
     - medium
     - A request is raised once the oldest pending step reaches the
       batching age, or a controller update arriving first is used.
     - ``apply_unit`` (batching by age), ``top_track_drift``
   * - DR-12
     - The in-band filters could count edge bits of the block's own
       re-measure reads at trial codes.
     - medium
     - Edge bits are ignored while the block holds the command bus.
     - ``drift_unit`` (edge bits on a held bus)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-13
     - A switch during a write-eye step swapped the CA codes and the live
       write Vref while the exit sub-sequence still ran against the old
       set point, so its MRW could send the new set point's Vref to the old
       one.
     - high
     - A switch during training first completes the abort and the exit
       sub-sequence with the old codes and releases the bus. Only then is
       the switch acknowledged, and the 200-cycle bound counts from that
       acknowledge.
     - ``top_abort_switch``, ``apply_unit`` (switch during training),
       handshake model
   * - DR-14
     - After a plain core reset the live set holds reset codes while the
       always-on valid bits survive, so the next switch wrote reset codes
       over a trained set point. A reset in the middle of a save left old
       and new rows under a valid bit.
     - high
     - A switch writes the live set back only when it was loaded from, or
       trained and saved into, that set point since the last core reset.
       Saves go to a spare bank and an always-on pointer moves after the
       last row.
     - ``fsp_unit`` (reset in mid save), ``top_fsp_switch_after_reset``
   * - DR-15
     - An aborted retrain left a mix of new WCK and old write codes live,
       and a later switch saved the mix as valid.
     - high
     - A sequence that has committed and then aborts or fails reloads the
       live set point's stored rows before its exit sub-sequence. A live
       set changed by a sequence that did not reach SAVE is never written
       back.
     - ``seq_unit``, ``fsp_unit``, ``top_fsp_retrain_abort``
   * - DR-16
     - A raised PHY-update request and a controller update waited for each
       other, since a DFI controller does not acknowledge a PHY update
       while its own update request is up.
     - high
     - A controller update is acknowledged while the PHY-update request
       waits, and applies the pending steps. The request stays up and its
       later window applies whatever is pending then.
     - ``apply_unit`` (collision cases), handshake model,
       ``top_phyupd_ctrlupd_collision``
   * - DR-17
     - The oscillator baseline moved when a step was issued, so a step
       discarded by a switch was lost for good.
     - medium
     - The baseline moves only when the step has been applied to all of
       the channel's codes. A step that waits for a re-measure keeps the
       channel's step owed.
     - ``drift_unit``, ``top_track_owed_switch``
   * - DR-18
     - During a retention restore, APB writes could reach registers before
       the lock was restored, and the lock then froze the altered value.
     - high
     - The restore counts as reset for the APB port. Every access completes
       with PSLVERR and no effect until configuration, lock and live state
       are all restored.
     - ``regs_unit``, ``fsp_unit``, ``top_fsp_collapse``
   * - DR-19
     - An oscillator step dropped at the guard band was asked for again
       after every window, so a code held at the band raised a PHY update
       and a re-measure or retrain event every batching age.
     - medium
     - Dropped codes are asked for once more, and after a second drop
       only when the oscillator's next count arrives.
     - ``drift_unit`` (parked steps), ``top_track_remeasure_min``

Tracking changes
----------------

The changes to tracking after the first full build (error budget, nudge
with periodic re-measure, filter settings and sequencer sleep) were read
once more against the requirements and the plan before they were built
(T1 to T5). The built nudge, sequencer sleep and four-pass eye search
were then read from the specification alone (T6 to T9, S1, S2 and E1).
T10 came from the unit test of those fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - With the nudge as the only loop of the minimal build, the
       re-measure interval had to be near 18,000 cycles to hold 2 steps,
       and the re-measures then kept the gated clocks running over 4% of
       cycles. The terms of the budget also added to more than 2 steps.
     - high
     - The DQO oscillator follows the ramp and the nudge removes only
       static error, so the re-measure interval is long (250,000 cycles
       recommended). The budget states each term with margin.
     - ``top_track_drift``, ``top_track_drift_min`` (both on the
       known-issues list)
   * - T2
     - An oscillator round owes two steps and a re-measure before they
       commit sees the code two steps low, so the nudge owes two more and
       the code ends two steps past the center.
     - high
     - One debt per code. Nudge and oscillator steps are summed against
       the code, its pending step and every step the oscillator still owes
       it, and a step is charged to its source only when it commits.
     - ``top_track_one_debt``, ``top_track_one_debt_min``,
       ``top_track_one_debt_three``, ``top_track_one_debt_three_min`` and
       ``drift_unit``
   * - T3
     - The sequencer sleeps on the wait timer during an oscillator run,
       a low-power entry or a switch cancels the round, and the timer
       wakes the sequencer to send an MRR to a DRAM in low power.
     - high
     - The run time stays in thn_drift, which cancels a round by never
       asking for its read sub-sequence. The thn_pm timer serves only
       waits inside a sub-sequence. Every abort reason wakes the
       sequencer, and a wait that is already counting runs to its end
       with the clock closed, because it carries DRAM timing.
     - ``top_track_sleep_cancel``, ``top_track_sleep_cancel_min``
   * - T4
     - Nudge debt from set point 0 is applied to the codes of set point 1
       after a switch, and the same after a retrain's commit.
     - medium
     - A switch, a retrain's commit, a collapse restore and a core reset
       clear nudge debt and a queued re-measure.
     - ``drift_unit``, ``top_track_nudge_clear``,
       ``top_track_nudge_clear_min``
   * - T5
     - A timer that predicts the cycle of an MRR answer misses an answer
       that arrives early and keeps the clock open for a late one.
     - medium
     - A read beat (``i_rd_valid`` high with ``i_rd_capture`` low) on a
       lane that owes an MRR beat wakes the sequencer in the cycle of the
       beat. The deadlines on the time base serve only the MRR time-out.
     - ``top_mrr_answer_skew``, ``top_mrr_answer_skew_min``
   * - T6
     - A read code at its guard band drops its part of a DQO step twice.
       The step waits for the next count, the baseline cannot move and
       the nudge may not ask while the step is in flight, so the other 17
       codes of the channel stop tracking until a switch or retrain.
     - high
     - On the second drop the DQO step counts the dropped codes as moved
       and adds its direction to their nudge debt. The nudge makes the
       step or drops it at the band and asks for a re-measure.
     - ``drift_unit`` (stuck code)
   * - T7
     - A nudge step outstanding at a re-measure commit is counted in the
       new debt and then charged against it again, or its drop after the
       commit sets the new debt to 0 and the code stays off center until
       the next periodic re-measure.
     - medium
     - The step is counted once, in p if pending and in o if not, and is
       then detached. Applied it charges nothing, dropped it adds its
       direction to the debt. Additions while the debt is formed are kept
       for it.
     - ``drift_unit`` (detached step, applied and dropped)
   * - T8
     - A window in the cycle of a re-measure commit keeps a nudge step
       pending, but the step stopped being outstanding, so the oscillator
       steps the same code and the two merge or cancel.
     - medium
     - A nudge step is outstanding until a window applies or drops it, or
       a clear ends it. A kept oscillator code is not counted as dropped.
     - ``drift_unit`` (held step)
   * - T9
     - With a guard band of about 14 or more, a re-measure can succeed
       while the oscillator owes more than 15 further steps, and the cap
       makes the debt push the code past the center.
     - low
     - When more than 15 further steps are owed, the new debt is 0 and
       the code waits for the next re-measure.
     - ``drift_unit`` (owed-step cap)
   * - T10
     - Right after a DQO step hands codes to the nudge, the nudge may step
       both lane codes of a channel before the oscillator's next step.
       Without per-bit deskew that covers the same 18 pins in the same
       direction, so the order of the two loops cannot be told from the
       step port and the nudge holds the oscillator back for a window.
     - low
     - The nudge asks for no step while the code's oscillator owes one or
       its difference is being recomputed, so the oscillator always goes
       first.
     - ``drift_unit_min`` (oscillator rounds)
   * - S1
     - A set-point switch holds its abort until the sequence ends, and the
       held level was a wake reason. A switch 100 cycles into a WAIT entry
       of 20,000 cycles kept the sequencer clock open for the other 19,900.
     - low
     - Only the first cycle of an abort wakes the sequencer, so the wait
       runs out with the clock closed after a switch as after CTRL.ABORT.
     - ``seq_unit``, ``seq_unit_min``, ``pm_unit``
   * - S2
     - The specification bounded a switch by 200 cycles only. A switch
       during a WAIT entry or the wait after a frame is acknowledged after
       the rest of that wait (up to 65,535 cycles) and the exit
       sub-sequence, which a testbench built from the 200 cycles would
       flag.
     - low
     - The specification states that the wait runs out before the bus is
       released, and that the 200-cycle limits count from the rise of the
       acknowledge.
     - ``seq_unit``, ``seq_unit_min`` (the bus is released only once a
       WAIT entry of 20,000 cycles has run out)
   * - E1
     - A fine edge one code outside the code range (-1 from a failing
       d_R = 0, 1024 from a failing d_L = 1023) wrapped in the 10-bit edge
       registers. An eye at code 0 whose right scans all failed there was
       committed instead of failing, and one that failed there in one pass
       of four got code 129 instead of 1. The text also said the margins
       were rounded toward the code, which floor does not do for a negative
       distance.
     - low
     - Edges, sums and the center are signed and wide enough for -1 and
       1024, and the margins are taken before the code is cut to 10 bits.
       The specification gives the ranges of the edges and sums and says
       the margins are rounded down.
     - ``eye_code_ends``, ``eye_lane_code_ends``

Held codes and the wider eye search
-----------------------------------

The rule for a read code that cannot move, and the eye search with wider
fine spans, more passes and lane edges chosen and measured on separate
passes, were written into the specification first and read from it and the
requirements alone by one reviewer, who worked the cases below through the
text. The specification was changed before the RTL was built.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - The first text held a code when the step toward its center would be
       dropped at the written distances. With a step down pending and two
       owed (a = 7, b = 4, guard band 4) the debt was +1 and the code was
       held and raised a retrain event, although the owed steps had room
       and a later nudge step up would have had room too.
     - medium
     - A code is held only when both written distances are at or below
       the guard band and its debt is not 0.
     - ``drift_unit`` (held code cases)
   * - H2
     - A held code whose eye drifts dropped every oscillator step and,
       being held, asked for no re-measure. With the periodic re-measure
       off nothing measured it again, and the code fell out of its eye.
     - medium
     - A DQO step that a held code drops a second time, and so hands to
       the nudge, asks for one re-measure, so the code is measured again
       at most once per oscillator step.
     - ``drift_unit`` (hand-over of a held code)
   * - H3
     - A step dropped for rank 0 while the same re-measure still measured
       rank 1 asked for a re-measure that the running one swallowed. The
       code was left neither held nor measured again.
     - medium
     - A request made in or after the cycle of the running re-measure's
       first commit asks for one more re-measure after it ends.
     - ``drift_unit`` (re-measure asked before and after the first
       commit)
   * - H4
     - The text did not say what a detached step dropped in the five
       cycles in which a new debt is formed does to that debt, so it could
       be read as placing the full debt afterwards.
     - medium
     - Such a drop makes the new debt 0, as any dropped nudge step does.
     - ``drift_unit`` (dropped detached step)
   * - H5
     - With in-band tracking enabled the hold did not apply, so a code in
       a window narrower than twice the guard band dropped every filter
       step and asked for a re-measure each time, without end.
     - medium
     - With in-band tracking enabled a re-measure commit that writes both
       distances at or below the guard band holds the code, and a dropped
       filter step of a held code asks for no re-measure.
     - ``drift_unit`` (in-band hold)
   * - E2
     - With the wider spans a one-point coarse run let the right scan
       reach the failing codes left of the eye, so the right edge came out
       left of the run and the step failed with NO_WINDOW.
     - low
     - The left scan counts only codes at or below d_R and the right scan
       only codes at or above d_L (the lane's values without per-bit
       deskew).
     - ``eye_short_run``, ``eye_lane_short_run``
   * - E3
     - With one pass the lane sums were doubled, which gave twice the code.
     - medium
     - With one pass the lane edges of that pass are the sums.
     - ``top_eye_points``, ``top_eye_points_min`` (one pass)
   * - E4
     - The chosen pin's edge is measured without the pull of the choice
       only where the pins share the edge. Where their true edges differ
       by less than the jitter, the choice can fall on an outer pin.
     - low
     - The specification states the residual and recommends at least 8
       passes without per-bit deskew. The recommended setting is 32.
     - ``top_train_accuracy_min`` (32 passes)
   * - E5
     - The lane's margins were taken from the chosen pins' edges of the
       measuring passes. When the choice fell on an outer pin, the stored
       window could reach past another pin's edge, and a tracking step the
       guard band allowed could take the code out of that pin's eye.
     - high
     - The margins are taken from the innermost of the lane edge and the
       chosen pin's edge over the choosing passes. The code is unchanged.
     - ``eye_lane_window_inside``, ``eye_lane_unit``

Handshake model
---------------

The Murphi models of the controller handshakes found further cases before
the arbitration was written. They are kept here in the same form. HM-5
was found later by a top-level test.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HM-1
     - The block raised its training-bus request, and the controller
       withheld the grant while its own controller update waited. The
       block refused the update while its sequence ran, so both waited.
     - high
     - A bus request that has not been granted does not hold the bus.
       Controller updates are acknowledged while it waits, no frame is
       issued during the acknowledge, and a switch then aborts the
       sequence without a frame.
     - ``apply_unit``, ``seq_unit``, ``top_abort_switch``, handshake model
   * - HM-2
     - An aborted sequence dropped its bus request before the grant, which
       the controller could not tell from a request it was about to grant.
     - medium
     - The block never drops its request before the grant. An aborted
       request drops in the cycle after the grant, without a frame.
     - ``seq_unit``, ``top_abort_switch``, handshake model
   * - HM-3
     - A window's new codes reached the ports in the cycle after the
       request or acknowledge had dropped, outside the granted window.
     - high
     - The PHY-update request and the controller-update acknowledge stay
       high through the first cycle in which the new codes show.
     - ``apply_unit``, formal ``thn_apply``, pipeline model
   * - HM-4
     - After a core reset during low power, a request still held high was
       acknowledged at once, although the block had lost its low-power
       state.
     - medium
     - After a core reset no low-power request is acknowledged until
       ``i_lp_req`` has been seen low.
     - ``pm_unit``, handshake model
   * - HM-5
     - A re-measure request and a set-point switch were taken in the same
       cycle. The switch saw no sequence running and raised no abort, so
       the re-measure borrowed the bus and issued frames while the switch
       acknowledge was high and the swap moved the codes.
     - high
     - A sequence or sub-sequence that begins in the cycle of the switch
       grant, or later under the switch acknowledge, is aborted with
       ABORT_FSP before its first frame.
     - ``apply_unit``, ``apply_unit_min``, ``top_cover_handshakes_min``

Resets in every block state
---------------------------

The tests that reset each clock domain in each block state found the
cases below in the built RTL. The specification gave no outcome for them,
so the rule was written into it with the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A set-point switch that aborted the re-measure sub-sequence ended it
       after the running re-measure, so the MRW that leaves read training
       never ran and the controller got the bus back with every channel
       still in read training. A failed re-measure did the same.
     - high
     - After an abort or a failed re-measure, the rest of the re-measure
       sub-sequence runs up to its END with its read-eye entries passed
       over, and only then is the bus released.
     - ``seq_unit`` (re-measure abort, switch and failure, abort in the
       first command), ``top_reset_state_remeasure``
   * - R2
     - An always-on reset inside a SAVE or a collapse save dropped the
       commit, yet the save reported its end. The sequence ended with
       SEQ_DONE and the set point invalid, and a collapse was acknowledged
       with the retention flag clear, so it restored nothing.
     - high
     - A save that an always-on reset met writes its rows again once the
       reset has ended and only then reports its end, so the valid bit or
       the retention flag is set when it does.
     - ``fsp_unit`` (always-on reset in mid save), ``top_reset_state_save``,
       ``top_reset_state_collapse``, ``top_reset_state_collapse_min``

Shared nudge debt former
------------------------

The nudge debts and holds of a re-measure commit are formed by one shared
path that walks the committed lanes one per cycle (see the specification,
Nudge, Walk). A review of that path with concrete cases found the faults
below. The unit cases named here are those of the drift unit testbench.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - A commit writes a = 10 and b = 16 for a code at 150 with a DQO step
       down pending. A window applies the step before the walk reaches the
       code, so p is 0 there. Taken with the written distances, e is 3 and
       the debt +2 instead of +3, and the code ends 2 steps from the
       center 153.
     - medium
     - The walk samples each code in its own cycle s on its live values:
       the distances the commit wrote moved by the steps applied since, and
       the pending and owed steps of cycle s. A step then counts once,
       either in the distances or in p and o.
     - ``drift_walk_late_step``, ``top_walk_late_window`` and
       ``top_walk_late_window_min`` (both on the known-issues list)
   * - N2
     - A switch acknowledged after the re-measure's END zeroed every debt
       and hold. A walk still running then formed debts and holds from the
       old set point's windows on the new set point's codes, which could
       raise RETRAIN and start a retrain of the new set point. A reload in
       the middle of a walk did the same for its lanes.
     - high
     - Every clear ends the walk for its codes and drops the queued
       commits of its ranks and lanes, and a switch empties both sets. The
       re-measure sub-sequence holds its END until no walk is in progress,
       so a switch that waits for the END also waits for the walk.
     - ``drift_walk_switch``, ``drift_walk_reload``, ``top_walk_switch``,
       ``top_walk_switch_min``
   * - N3
     - Both ranks re-measured in one borrow, each with a held code. The
       hold of rank 1 came after the END, when the retrain asked for by
       the hold of rank 0 had already started, so a second full retrain
       was queued behind it.
     - medium
     - The END waits until no walk is in progress and the walks' retrain
       events are raised. Each walk of a rank raises one event, so every
       hold and its event are in place before the bus is released, and
       the one retrain follows the END.
     - ``drift_walk_same_rank``, ``drift_walk_other_rank``,
       ``drift_walk_hold_ranks``, ``seq_unit`` (re-measure END under a
       walk), ``top_walk_two_ranks``

Codes kept through a core reset, the first round and the low-power take
-----------------------------------------------------------------------

Four changes of the interface (codes, bus and switch kept through a core
reset, a PHY-update batch that ends when no step is pending, the first
oscillator round due at once after a baseline commit, and a run taken in
the cycle a low-power request is first seen) were read by a reviewer with
no part in them, from the requirements, the plan and the changed
specification only. The findings and what became of them:

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix, or the reason for none
     - Covered by
   * - R1
     - A core reset cuts a write eye with reads in flight. With no commit
       the kept bus could be released at once, so the block's own read
       beats came back on the controller's bus, and the DRAM was left at
       its trial write Vref or in a training mode, with STATUS and
       ERR_INFO reset so that firmware could not tell which step was cut.
     - high
     - The kept bus is released only after the read timeout's reset value
       (1,024 cycles) has passed under the grant. The exit sub-sequence is
       not run after a reset, because the sequencer's state is gone, and
       the DRAM mode is listed as a design limit in the README.
     - ``thn_keep_released_drained`` (assertion, every top-level reset
       test); no test shows the DRAM mode
   * - R2
     - A switch acknowledged while the block's bus request waited for its
       grant is cut by a core reset. Its rerun waited for the release of
       the kept bus, which a controller that grants only after its own
       frequency change never gives, so both hung.
     - high
     - The rerun starts as soon as the block leaves reset unless a kept
       bus is already granted, and its 200 cycles count from the end of
       the reset.
     - none for the ungranted request. ``top_reset_state_switch`` and its
       ``_min`` row cut a switch with no bus request
   * - R3
     - An oscillator step that moved one code of a channel and not yet
       the other is cut by a core reset. The baseline is kept, the step
       forgotten, and the next count owes it again, so the moved code ends
       one step ahead.
     - medium
     - Not fixed. A cut step would have to complete in the reset or its
       record be kept in the live domain. Listed in the README and in the
       specification (Oscillator tracking).
     - none
   * - R4
     - A core reset dropped ``o_phyupd_req`` before its acknowledge,
       against the port rule that the request stays up until acknowledged.
     - medium
     - The request is kept through the reset until its acknowledge, and
       its window applies nothing.
     - ``thn_keep_phyupd_until_grant`` (assertion)
   * - R5
     - A core reset in the last acknowledge cycle of a switch was counted
       as cutting its load, which cleared the stored flag and lost the
       tracking updates of the next write-back.
     - low
     - The cut range of Live set stored ends with the last row's load.
     - none for the last cycle. ``top_reset_state_switch`` cuts a switch at
       a random point of its first 16 cycles
   * - R6
     - A core reset that begins in the cycle ``i_lp_req`` falls after a
       collapse save had no stated outcome.
     - low
     - The flag is cleared at the end of the first cycle with ``i_lp_req``
       low, and a reset that begins in that cycle or earlier is the end of
       a collapse.
     - specification only
   * - R7
     - The lag term of the minimal build's error budget holds only for an
       undisturbed step. A guard-band drop re-asks the step behind another
       batching age, and a round can wait behind a re-measure.
     - medium
     - See the Error budget of the specification for the terms as now
       stated. The tracking target is measured by ``top_track_drift_min``.
     - ``top_track_drift_min``
   * - R8
     - The trained-center term of 0.5 is not a bound, because rounding to
       the nearest code already takes the whole 0.5.
     - medium
     - See the Error budget of the specification. The worst trained center
       is measured by ``top_train_accuracy_min``.
     - ``top_train_accuracy_min``
   * - R9
     - A switch or low-power entry that cancels the first round after
       training uses up its due state, so a set point can be stored with
       invalid baselines and its drift is never owed after a switch back.
     - medium
     - See Oscillator tracking, First round after a commit.
     - ``drift_unit``
   * - R10
     - A step handed to the nudge by a second drop is overwritten by the
       next re-measure's walk, and the code can lag about 2.9 steps until
       a periodic re-measure.
     - medium
     - Not fixed, listed in the README. The handed direction would need a
       count of its own that the walk adds.
     - none
   * - R11
     - After a core reset or a restore, a low-power request that is still
       high holds nothing back, so a round or a START can borrow the bus
       while the DRAM is in self-refresh.
     - medium
     - Not fixed in this change, because the rule predates it. Listed in
       the README.
     - none
   * - R12
     - A retrain or sub-sequence request that meets a low-power request in
       one take cycle had no stated outcome, and a table row contradicted
       the new rule.
     - medium
     - The Low power section states that a retrain whose take cycle is the
       cycle after the request is taken is forgotten and any other waits,
       and the table row names the wait for ``i_lp_req`` low.
     - ``top_lp_take_retrain``, ``top_lp_take_round`` and their
       ``_min`` rows
