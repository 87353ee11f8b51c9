Test plan
=========

We verify Thornbill-PHY at two levels. Units with hard internal rules
(thn_seq, thn_regs, thn_apply, thn_pm, thn_patgen, thn_cmp, thn_eye,
thn_lvl and thn_gate)
have their own self-checking testbenches. The block as a whole is checked
by one class-based environment around ``thn_top``: a PHY model and two DRAM
rank models with hidden skews, Vref offsets and jitter, a controller model,
an APB agent, one transaction-level reference model written from the
interface specification, and a scoreboard. Every test runs on a fixed seed
with assertions on and prints ``TEST PASSED`` only when every check ran and
passed. The test list is ``dv/tests.list`` and ``make test`` runs it.

Testpoints
----------

Each testpoint names its stimulus, what is checked and the tests that
cover it. A test marked "planned" does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - Testpoint
     - Stimulus and checking
     - Tests
   * - smoke
     - Load a table over APB, train the read eye on one lane of one rank.
       The trained codes and Vref must match the reference model within 2
       fine steps, and the frames must follow table order.
     - ``top_smoke``
   * - rd_eye
     - All lanes of both ranks, then random skews, Vref offsets, profiles,
       read latencies, late grants and random initial state. Check every
       code, margin, Vref and the command order. The cycle count is
       reported.
     - ``top_rd_eye_all``, ``top_rd_eye_random``, ``eye_unit``
   * - eye_corners
     - Eyes with two passing regions, a lone failing point (intermittent
       and persistent), windows that touch either end of the sweep, codes
       near 0 and 1023, and no window at all.
     - ``top_two_region``, ``top_lone_fail``, ``top_edge_of_range``, ``top_no_window``,
       ``eye_unit``
   * - wr_eye
     - The eye search on the write codes and the DRAM write Vref, in both
       deskew builds: a Vref-set run before every row and before the fine
       delay pass, at the Vref each lane measures next, a lone failing
       point, a two-region eye whose best Vref lies between coarse rows, and
       random eyes. Aborts during a Vref-set run.
     - ``eye_wr``, ``eye_lane_wr``, ``eye_wr_lone_point``,
       ``eye_lane_wr_lone_point``, ``eye_wr_two_region``,
       ``eye_lane_wr_two_region``, ``eye_unit``, ``eye_lane_unit``,
       ``top_wr_eye``, ``top_wr_eye_two_region``, ``top_wr_eye_split``,
       ``top_wr_eye_lone_fail``
   * - remeasure
     - Read windows measured again around the live codes at the live Vref:
       edges moved inward and outward within the span, no edge inside the
       span, a span moved into the code range at code 0, a pin that lost
       its window, random guard bands and drifted eyes with jitter. The
       commit replaces the windows only.
     - ``eye_remeasure``, ``eye_lane_remeasure``, ``eye_unit``,
       ``eye_lane_unit``
   * - sequencer
     - CMD, MRR and WAIT entries with operand deposit, rank loop, waits,
       dependency and illegal-entry errors, read and MRR time-outs. MRR
       frames back to back with a different latency on each lane, so a
       lane still owes beats of earlier frames when the next entry
       captures from it.
     - ``seq_unit``
   * - abort
     - Firmware abort and set-point switch in the middle of a read-eye
       step. The code ports must return to the last committed set, the exit
       frames must appear before the bus is released, and the switch is
       acknowledged only after that. Resume restarts the step.
     - ``top_abort_fw``, ``top_abort_switch``, ``top_abort_steps``,
       ``top_switch_steps``, ``seq_unit``
   * - update_window
     - Tracking steps reach the PHY only in granted windows, one step per
       code, all in one cycle, saturating and clamped to the window less
       the guard band, batched by age. The window follows the registered
       grant by one cycle, and the applied-step record follows the window.
       A re-measure commit replaces windows and keeps codes, Vref and
       pending steps. In every top-level test the scoreboard checks that
       no code reaching the PHY changes outside a window or by more than
       one fine step, that Vref, gate, latency, WCK and CA codes never
       change in one, and that every applied read code stays inside its
       last measured window.
     - ``apply_unit``, ``apply_unit_min``, formal ``thn_apply``, every
       ``top_`` test
   * - update_rows
     - The row readout matches the live state in row format with windows
       saturated to 127, a row load replaces every live field of its rank
       and lane, and a switch holds its acknowledge until the store's swap
       is done (a store model in the testbench writes back, loads with
       random gaps, answers an untrained target at once and checks the
       200-cycle bound). No acknowledge and no request during a restore.
     - ``apply_unit``, ``apply_unit_min``
   * - handshake_collisions
     - A controller update against a raised PHY-update request (both
       orders), a controller update during an open window, a switch during
       training, a low-power request against training and updates. A
       PHY-update grant held back until an oscillator round or re-measure
       that started after the request has the bus. Its window must step
       the codes that no trial value covers in the second cycle after the
       grant, and the ports must show the stepped codes after the release.
     - ``apply_unit``, ``pm_unit``, ``top_phyupd_ctrlupd_collision``,
       ``top_phyupd_during_borrow``, handshake model
   * - regwen
     - Set a configuration that gives clear activity, lock it, then try to
       change configuration and the table. Writes are refused with PSLVERR
       and training, traffic and the scoreboard continue unaffected until
       reset.
     - ``top_lock_then_write``, ``top_lock_traffic``, ``regs_unit``
   * - lowpower
     - Stop ``i_pclk`` for a long stretch while training and traffic run.
       The block keeps working and results read back correctly after the
       clock restarts.
     - ``top_apb_clock_stop``, ``regs_unit``
   * - reset
     - Reset each domain alone in mid-traffic and mid-access, and make an
       APB access in the first cycle after each reset ends.
     - ``top_reset_core``, ``top_reset_apb``, ``top_reset_aon``,
       ``top_save_core_reset``, ``regs_unit``
   * - patterns
     - Every pattern and DMI mode against an independent generator, for
       the write and the expected stream. Address frames with their burst
       count, step restart and wrap, and the expected beats of raw
       captures in CA-training and WCK-leveling steps.
     - ``patgen_unit``
   * - compare
     - Random bit errors, burst counts, lane orders and stray beats against
       a vote model, counters with saturation. Points of raw captures,
       beats of the wrong kind, and the preamble vote.
     - ``cmp_unit``
   * - leveling_gate
     - CA training, WCK leveling, gate training and read-latency
       calibration against a model of the specification, with a device
       that has hidden edges, jitter near them, split CA windows and stuck
       lanes. Every point's trial codes, the outcome, the failing pin and
       the committed codes are checked, with random profiles (including
       illegal ones), gate offsets that overflow, stale results and aborts.
       Two fixed gate steps with an offset of 906 come first: a lane edge
       at 200 must fail with NO_WINDOW and pin 0, and a preamble seen from
       the first code on must commit 906. The unit that does not own the
       step must keep every output at 0.
     - ``lvl_unit``, ``gate_unit``, ``top_ca_train``, ``top_wck_lvl``,
       ``top_gate``, ``top_rd_lat``
   * - train_target
     - One set point from reset: CA training, WCK leveling, gate, read
       latency, read eye and write eye in one sequence on both ranks and
       all lanes with the default profiles and jitter. Every code is
       checked against the reference model, the frames against the table,
       and the core cycles from START to SEQ_DONE against 1,500,000. Then
       random controller reads and writes, and a read of every written
       address, with every byte checked.
     - ``top_train_all``
   * - clock_gating
     - Gate enables follow their wake-up reasons, scan mode opens every
       gate, and in steady traffic the enables are low at least 97% of
       cycles.
     - ``pm_unit``, ``top_track_drift`` (enables of thn_seq, thn_patgen,
       thn_cmp and thn_eye over the 5 million cycles)
   * - stress_all
     - Chain all sequences above in random order with random resets
       between them. Every sequence finishes and is checked.
     - ``top_stress_all``
   * - set_points
     - Switch to a trained set point within 200 cycles of the grant, with
       every code port compared bit-exact and every window read back.
       Retention save and restore with random locked configuration and the
       lock, an APB access in every cycle of the restore, the oscillator
       baseline checked through the steps it owes after the restore. Each
       reset alone in traffic and in the middle of a save, the APB clock
       stopping during a save. In the store alone, the loaded-row and
       baseline outputs of thn_fsp read zero in a core reset, before the
       first load after it.
     - ``top_fsp_switch``, ``top_fsp_switch_all_codes``, ``top_fsp_collapse``,
       ``top_fsp_collapse_all_codes``, ``top_fsp_collapse_clock_stop``,
       ``top_fsp_resets``, ``fsp_unit``
   * - tracking
     - Drift of one fine step per 20,000 cycles with jitter of 3 steps:
       every applied read center within 2 steps of the true center over 5
       million cycles with no read error, a fine code carried across a UI
       boundary, write-side drift followed by the DQI oscillators, a
       re-measure at the guard band, a retrain past the oscillator
       threshold, and jitter with no drift, where the codes hold.
     - ``top_track_drift``, ``top_track_ui_cross``, ``top_track_write_dqi``,
       ``top_track_remeasure``, ``top_track_retrain``,
       ``top_track_jitter_hold``
   * - set_point_integrity
     - FSP0 and FSP1 trained, a plain core reset, then a switch: the stored
       rows of FSP0 must not be overwritten by reset codes, and a later
       switch back restores the trained codes. A core reset in the middle
       of a save. A retrain of FSP0 aborted after its leveling commit: the
       stored FSP0 codes come back live before the exit sub-sequence and
       are never overwritten by the mix. An APB write during a retention
       restore is refused and the restored lock holds.
     - ``top_fsp_switch_after_reset``, ``top_fsp_resets``,
       ``top_fsp_retrain_abort`` (the retrain there is of the read eye),
       ``top_train_abort_reload`` (an abort after four leveling commits),
       ``top_save_core_reset``, ``top_fsp_collapse``
   * - owed_oscillator_step
     - A step owed by the oscillator is discarded by a switch before its
       window. On return to the set point the step is owed again, so the
       code follows the count.
     - ``top_track_owed_switch``
   * - dvfs_mid_training
     - A set-point switch in the middle of every training step kind.
     - ``top_abort_switch`` for the read eye, ``top_switch_steps`` for CA
       training, WCK leveling, gate, read latency and the write eye

Covergroups
-----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Covergroup
     - Content
   * - profile_cg
     - Delay step, delay count and Vref step of the profiles used, crossed
       with the number of lanes in the mask and the rank mask.
   * - window_edge_cg
     - For every trained pin, the window's left and right edge against the
       sweep start and end, each binned as less than, equal to and greater
       than, crossed with each other.
   * - margin_cg
     - The trained margin against the profile's minimum margin: less than,
       equal, greater than.
   * - eye_shape_cg
     - Run count of the chosen row (1, 2, more), lone failing points
       bridged or kept split.
   * - abort_cg
     - Abort source (firmware, switch, step error) crossed with the entry
       kind running and whether the exit sub-sequence was running.
   * - collision_cg
     - Controller update against PHY-update request state (idle, requested,
       open), and low-power request against training, update and switch.
   * - lock_cg
     - Each locked register and the table written while locked, with and
       without a sequence running.
   * - reset_cg
     - Domain reset (core, APB) crossed with the state of the bridge and
       of the sequencer.
   * - apb_clock_cg
     - APB clock stopped during idle, during training and during traffic,
       and APB to core clock ratios.

Covergroups are collected by Verilator with ``--coverage-user`` and read
from its coverage data file. The coverage target is not part of this
release.
