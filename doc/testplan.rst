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
Every top-level test also runs on the minimal build, under its name with
``_min`` added, and the covergroups are collected on both builds.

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
       reported. With jitter, the reference model runs the search again on
       the votes of the bursts the PHY model sampled, so codes, margins,
       Vrefs and two-region flags are compared exactly. A step that was
       aborted and resumed has no such replay and is compared with the
       jitter-free eye, within 2 fine steps for a code and 2 plus the
       jitter for a margin.
     - ``top_rd_eye_all``, ``top_rd_eye_random``, ``eye_unit``,
       ``eye_lane_unit``, ``eye_lane_skewed``
   * - eye_corners
     - Eyes with two passing regions, a lone failing point (intermittent
       and persistent), windows that touch either end of the sweep, codes
       near 0 and 1023, and no window at all.
     - ``top_two_region``, ``top_lone_fail``, ``top_edge_of_range``, ``top_no_window``,
       ``eye_unit``, ``eye_lone_point``, ``eye_lane_lone_point``,
       ``eye_short_run``, ``eye_lane_short_run`` (a run of one coarse
       point, whose scans must keep each other's failures out)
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
   * - code_ends
     - Eyes at code 0 and at code 1023: edges of -1 and 1024 are kept
       signed, a window that is lost at either end fails with NO_WINDOW,
       and a window cut by one pass gives the rounded code and margins of
       the specification.
     - ``eye_code_ends``, ``eye_lane_code_ends``, ``eye_unit``,
       ``eye_lane_unit``
   * - fine_passes
     - One, four and 32 fine passes on a clean eye, with the point count
       checked, and on random jittered eyes. A coarse point one code inside
       the true edge that fails once, so the run ends a whole step inside
       the eye, where the wider spans must still find the true edge on both
       sides. Fine passes fields of 6 and 7 stop read-eye and write-eye
       steps with PROFILE before any point, and a re-measure ignores the
       field. In the minimal build, 30 trials of nine jittered pins that
       share the left lane edge against one jittered pin whose lane mates
       have a wider eye: the shared mean code must lie no more than a
       quarter code further right. In 40 trials of jittered pins whose
       true edges differ by one code, at four passes, the window the
       margins give must stay inside the innermost true edges.
     - ``eye_pass_counts``, ``eye_lane_pass_counts``,
       ``eye_coarse_near_edge``, ``eye_lane_coarse_near_edge``,
       ``eye_fine_passes_field``, ``eye_lane_fine_passes_field``,
       ``eye_lane_edge_bias``, ``eye_lane_window_inside``, ``eye_unit``,
       ``eye_lane_unit``
   * - trial_codes
     - In every unit step, each code the override shows must be that of
       the point requested last or of the next one, so no step shows codes
       left by an earlier one. A re-measure must drop the override in the
       cycle after the last point of each scan returns.
     - ``eye_unit``, ``eye_lane_unit``, ``eye_remeasure``,
       ``eye_lane_remeasure``
   * - sequencer
     - CMD, MRR and WAIT entries with operand deposit, rank loop, waits,
       dependency and illegal-entry errors, read and MRR time-outs. MRR
       frames back to back with a different latency on each lane, so a
       lane still owes beats of earlier frames when the next entry
       captures from it. A search entry that names only ranks the build
       lacks, in a sequence and in a re-measure, and a search at the last
       entry. The address pattern and the unused pattern codes in search
       steps other than CA training, and CA training with a data pattern.
       A read timeout of 0 for an MRR value and a point, and a drain that
       gives up on beats still out after the read timeout.
     - ``seq_unit``, ``seq_unit_min``
   * - abort
     - Firmware abort and set-point switch in the middle of a read-eye
       step. The code ports must return to the last committed set, the exit
       frames must appear before the bus is released, and the switch is
       acknowledged only after that. Resume restarts the step. An abort in
       the cycle of a passing step's result, in its drain or in the first
       wait of its exit sub-sequence must leave the step in the passed-step
       record with no reload, and resume must start after it.
     - ``top_abort_fw``, ``top_abort_switch``, ``top_abort_steps``,
       ``top_switch_steps``, ``seq_unit``
   * - update_window
     - Tracking steps reach the PHY only in granted windows, one step per
       code, all in one cycle, saturating and clamped to the window less
       the guard band, batched by age. A batch ends when no step is
       pending, so a step cancelled or cleared by a commit raises no
       request, and a cancel beside another pending step keeps the age of
       the batch. The window follows the registered grant by one cycle,
       and the applied-step record follows the window.
       A re-measure commit replaces windows and keeps codes, Vref and
       pending steps. In every top-level test the scoreboard checks that
       no code reaching the PHY changes outside a window or by more than
       one fine step, that Vref, gate, latency, WCK and CA codes never
       change in one, and that every applied read code stays inside its
       last measured window.
     - ``apply_unit``, ``apply_unit_min``, formal ``thn_apply``, every
       ``top_`` test
   * - batching
     - Rank 0 of channel 0 trained, in-band tracking with threshold 4,
       hysteresis 0 and guard band 2, and controller reads whose edge bits
       the test sets on one pin, so the beat of each step is known. A lone
       step must raise ``o_phyupd_req`` no earlier than the batching age
       after the first cycle the step can be pending (7 cycles after its
       beat) and no more than 2 x ``NUM_RANKS`` + 17 cycles later, and its
       window must move that code alone by one. No request may rise
       for twice the age and more when the step is cancelled by an
       opposite one, cleared by a read-eye commit of its lane, discarded by
       a switch, or cleared by the reload of a chain that commits and then
       fails with PROFILE. When the first of two pending steps is
       cancelled, the request must still come at the age of the first and
       its window must move only the other code. After each case a new
       lone step must count its own age. The minimal build has no filters,
       so these tests run on the default build only. In both builds a DQO
       oscillator step of rank 0 and channel 0, with in-band tracking off,
       raises its request at the age when alone, and none when a read eye
       of its lanes commits first.
     - ``top_batch_cancel``, ``top_batch_cancel_one``,
       ``top_batch_commit_clear``, ``top_batch_switch_clear``,
       ``top_batch_reload_clear``, ``top_batch_osc_commit``,
       ``top_batch_osc_commit_min``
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
       training, a sequence that begins in the cycle of a switch grant or
       under its acknowledge, a low-power request against training and
       updates, and a low-power request that drops during its collapse
       save. A START, RESUME, retrain (with and without its save) and
       sub-sequence request taken in the cycle before the low-power hold
       rises must still raise its bus request and end. A
       PHY-update grant held back until an oscillator round or re-measure
       that started after the request has the bus. Its window must step
       the codes that no trial value covers in the second cycle after the
       grant, and the ports must show the stepped codes after the release.
       The controller keeps ``i_trn_gnt`` high 1, then 2 cycles after each
       fall of ``o_trn_req``, and oscillator rounds and periodic re-measures
       must keep their order and their timing from the release cycle. A
       controller update raised under such a run or while the grant is kept
       must be acknowledged in the cycle after the release cycle, and a
       set-point switch no earlier. The random stress test runs once more
       with the grant kept 0 to 2 cycles at random.
     - ``apply_unit``, ``pm_unit``, ``seq_unit``, ``top_phyupd_ctrlupd_collision``,
       ``top_phyupd_during_borrow``, ``top_cover_handshakes_min``,
       ``top_grant_linger``, ``top_grant_linger_min``,
       ``top_stress_all_linger``, ``top_stress_all_linger_min``, handshake
       model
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
   * - reset_in_state
     - Set points 0 and 1 trained with small profiles and saved. Then a
       core, an APB and an always-on reset in turn, each inside one block
       state: training, SAVE, set-point switch, oscillator read round,
       re-measure, collapse save and restore. The test checks that the
       reset fell in that state. The first APB access starts in the first
       APB cycle after the reset ends and must complete, or be refused
       without effect where a core reset or a restore allows it. Outputs
       are checked quiet during a core reset. Afterwards the codes follow
       the rule of the reset: reset values after a core reset (the whole
       restored set in a restore), the result of the operation that went
       on after an APB or always-on reset, all old or all new rows after
       a cut SAVE. Every valid set point must then load its codes and
       windows bit-exact, a cleared one must keep the live codes with
       FSP_UNTRAINED, and the block trains and saves again.
     - ``top_reset_state_training``, ``top_reset_state_save``,
       ``top_reset_state_switch``, ``top_reset_state_round``,
       ``top_reset_state_remeasure``, ``top_reset_state_collapse``,
       ``top_reset_state_restore``
   * - core_reset_live
     - Both ranks trained with every step and saved, so every kind of code
       port is away from its reset value. Three core resets of 4 to 20
       cycles at random moments of controller reads, with the APB clock
       stopped around those shorter than 4 of its cycles and the
       controller's handshakes and reads going on through them. Every code
       port is compared with the saved set in every cycle from the SAVE to
       the end of the test. Live reads and writes are checked after each
       reset, FSP_STATUS must keep the live FSP, the valid bit and the
       stored flag, and a switch to an untrained set point and back must
       find the saved codes and windows.
     - ``top_reset_core_live``, ``top_reset_core_live_min``
   * - core_reset_kept_bus
     - Set point 0 trained with every step and saved, then four chains on
       a changed device, each cut by a core reset: two in the first rank of
       CA training before any commit, two in a later step after CA
       training at least has committed. ``o_trn_req`` must stay high
       without a frame through the reset and fall the read timeout (1,024
       cycles) plus 2 after the block leaves reset, within 2 cycles. The code ports must hold through the
       reset and show the saved set from the release on, and the stored
       flag must be set. Firmware then takes the DRAM out of every training
       mode with the committed write Vref, whose deposited operands must be
       the saved ones, and live reads and writes are checked. Between the
       reset and the release a port may change once to drop its trial code
       and, after a commit, once more for the reload, to values the test
       does not predict.
     - ``top_reset_core_cut_train``, ``top_reset_core_cut_train_min``
   * - core_reset_first_access
     - Set points 0 and 1 trained with every step and saved. Four core
       resets in traffic, each followed in the first APB cycle by a write
       of INTR_ENABLE or a read of RES_CODE, and in the first core cycle by
       a controller update, for the live FSP and a switch in turn. A
       refused access must have no effect and read 0, a completed one must
       take effect, and RES_CODE must read the kept codes. The update must
       be acknowledged within 8 cycles of the end of the reset, which is a
       bound of the test, since the specification gives no exact cycle.
       One for the live FSP must hold its acknowledge for exactly 2 cycles
       and move no code, and a switch must show the other set point's
       saved codes within 200 cycles.
     - ``top_reset_core_first_access``, ``top_reset_core_first_access_min``
   * - core_reset_kept_phyupd
     - Set point 0 trained and saved, oscillator tracking on, and a DQO
       count one threshold off its baseline, so a step of 18 read codes
       raises ``o_phyupd_req``. The controller holds back the acknowledge
       and the test gives it at an offset from the first reset cycle: 3 to
       0 cycles before it, in the reset, around the rise of ``i_rst_n`` and
       the first cycle out of reset, and up to 40 cycles later, with resets
       of 4 to 20 cycles. A request granted before the reset must drop in
       the third cycle after its grant or in the second reset cycle, and
       only a window before the reset may move codes, by one step on lanes
       0 and 1 of rank 0 in the second cycle after the grant. A request
       still waiting in the first reset cycle must stay up until its grant
       and drop in the third cycle after it, or within 4 cycles of the
       first cycle out of reset for a grant in the reset (a bound of the
       test), and no code may move. Every cycle is compared.
     - ``top_keep_phyupd``, ``top_keep_phyupd_min``
   * - core_reset_kept_bus_drain
     - Set point 0 trained and saved, and the live set changed by a read
       eye of lanes 0 and 1 without a SAVE. A run of two read eyes, lanes 2
       and 3 first, is cut by a core reset while the bus is granted, in
       the first eye at its first read or near its end, and in the second
       eye 1 to 3 reads after the commit of the first. ``o_trn_req`` must
       fall exactly T + 2 cycles after the first cycle out of reset, with
       no frame after the first reset cycle. The code ports must hold the
       trial codes through the first cycle out of reset and show the live
       codes from the cycle after. With no commit of the cut run they stay
       on the changed live set. After a commit every element may change
       once, from the predicted live set with the first eye's commit to
       set point 0, which all show at the release. STATUS.busy and bus
       held are read high under the kept bus and low after it, START and
       RESUME written under it must not start a run, and a low-power
       request or a controller update for the live FSP raised under it is
       acknowledged only after the release.
     - ``top_keep_bus``, ``top_keep_bus_min``
   * - core_reset_kept_switch
     - Set points 0 and 1 trained and saved on different devices. The
       controller withholds ``i_trn_gnt``, a sequence is started and the
       controller switches set point, which is acknowledged at once. A core
       reset of 4 to 20 cycles begins in the first three acknowledge
       cycles, around the cycle in which the last loaded row shows, or in
       the last two cycles. The acknowledge must stay high through the
       reset and drop within 200 cycles of its end, or on time for a reset
       in its last cycle, with the target's saved codes shown in its last
       cycle and no second acknowledge after the controller drops its
       request. Every element may change once, from the old set point to
       the target. A controller update for the live FSP must then be
       acknowledged for 2 cycles while the kept request waits, and the
       grant comes from 200 cycles before to 400 cycles after the cycle in
       which R + 6 passes T + 2. The release is checked against both
       bounds, with no frame and no code change. A final switch checks that
       no cut switch wrote back into its old set point.
     - ``top_keep_switch``, ``top_keep_switch_min``
   * - patterns
     - Every pattern and DMI mode against an independent generator, for
       the write and the expected stream. Address frames with their burst
       count, step restart and wrap, and the expected beats of raw
       captures in CA-training and WCK-leveling steps.
     - ``patgen_unit``, ``top_cover_steps``, ``top_dmi_modes``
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
       ``top_cover_ca_patterns`` (every pattern field of a CA-training
       step trains the same codes),
       ``top_gate``, ``top_rd_lat``, ``top_level_errors`` (a latency profile
       past code 63, an overflowing gate offset, a lane without a WCK edge
       and a channel without a CA window)
   * - eye_points
     - The trial codes at the code ports at every point of a read eye on
       all lanes, a write eye on a random lane subset, read eyes whose
       lanes need no left scan (eyes that hang off the first coarse delay)
       or no right scan (off the last), and the periodic re-measure after
       a jitter-free training. Each point's codes are taken at its first
       frame and must stay through its other frames, and the list must
       equal the reference's list of points, with the trial read Vref of
       a read eye. In every cycle in which the block holds the bus, a
       searched pin must show the code of the point just measured or of
       the next one, or its live code before a rank's first point and,
       in a re-measure, between the two scans. Lanes outside the mask,
       ranks not yet reached, the other kind of code and, in a write eye,
       the read Vref keep their live values. The read eyes run 1, 2 and 4 fine passes and the
       write eye 2, and a fine passes field of 6 (read eye) or 7 (write
       eye) must stop the step with PROFILE before any point.
     - ``top_eye_points``
   * - train_target
     - One set point from reset: CA training, WCK leveling, gate, read
       latency, read eye and write eye in one sequence on both ranks and
       all lanes with the default profiles, the recommended 32 fine
       passes and jitter. Every code is
       checked against the reference model, the frames against the table,
       and the core cycles from START to SEQ_DONE against 1,500,000. Then
       random controller reads and writes, and a read of every written
       address, with every byte checked.
     - ``top_train_all``
   * - clock_gating
     - Gate enables follow their wake-up reasons, scan mode opens every
       gate, and in steady traffic the enables are low at least 97% of
       cycles. At the top level, from the second point frame to the last
       of a CA-training, WCK-leveling, gate, read-latency and read-eye
       step, ``o_clk_en`` bit 4 must be high exactly in the first two and
       bit 5 exactly in the next two, and every bit must be low once the
       sequence has ended. Under scan mode ``o_clk_en`` must still show
       the functional enables (see scan_mode_train).
     - ``pm_unit``, ``top_track_drift`` (enables of thn_seq, thn_patgen,
       thn_cmp and thn_eye over the 5 million cycles),
       ``top_clock_enables``, ``top_scan_mode_train``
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
       million cycles with no read error. The ramp and the center checks
       start in the release cycle of the training. The tracking settings
       are written while the training runs, so tracking starts with the
       ramp and the drift taken into the first baselines counts, and the
       first oscillator round must raise ``o_trn_req`` in the fifth cycle
       after the release cycle (Due round in the specification). Further
       tests carry a fine code across a UI boundary, follow write-side
       drift with the DQI oscillators,
       re-measure at the guard band, retrain past the oscillator
       threshold, and hold the codes under jitter with no drift. Live reads
       stop at a step change of the delay that leaves a code outside its
       eye, which no tracking can follow. After a
       delay jump of 12 fine steps, a retrain that fails on one narrow eye
       keeps the codes it started from, and the next retrain's codes read
       clean data and do not take the steps owed for the jump. With
       in-band tracking, the reference model runs every loop filter on the
       beats at the block's inputs. A filter step becomes pending within a
       band of cycles, so every read code must move in each update window
       as one of the pending values that its steps allow at the grant,
       after the guard band and the code range, and every step must end
       in one of the In-band step classes below.
     - ``top_track_drift``, ``top_track_ui_cross``, ``top_track_write_dqi``,
       ``top_track_remeasure``, ``top_track_retrain``, ``top_retrain_jump``,
       ``top_track_jitter_hold``, ``drift_unit``, ``drift_unit_lane``
   * - training_accuracy
     - Jitter of 3 fine steps and the eyes of the tracking test, 3
       trainings in a row (8 in the minimal build) with the recommended
       32 fine passes. The worst trained center (per pin, per lane in the
       minimal build) must lie within the error budget's trained-center
       term of half a fine step from the hidden true center. The worst and
       mean distances are reported.
     - ``top_train_accuracy``
   * - nudge
     - In-band tracking off. After training, the skews of one lane move by
       3 fine steps at once, which the oscillators do not see. With the
       periodic re-measure running, the lane's read codes reach the nudge
       distance of the re-measured center one step per window, and no
       other code moves. Nudge debt and a queued re-measure are cleared by
       a switch and by a retrain's commit, and the new set point's codes
       stay bit-exact. The reference model repeats every re-measure on the
       jitter-free eye and gives each code its debt, and the scoreboard
       checks the direction and code of every applied nudge step and that
       none goes beyond the debt.
     - ``top_track_nudge``, ``top_track_nudge_clear``, ``drift_unit``
   * - one_debt
     - A DQO oscillator owes two (or three) steps on a channel while a
       re-measure finds the same offset. The codes end on the center, not
       past it, and each baseline moves only for committed steps. In the
       unit test every new debt is compared with the debt rule in the sixth
       cycle after the commit, while the DQO oscillators owe up to five
       steps either way, part of them pending or already applied.
     - ``top_track_one_debt``, ``top_track_one_debt_three``, ``drift_unit``
   * - one_debt_cap
     - A re-measure meets a DQO oscillator that owes more than 15 further
       steps. The new debt is 0, and the code waits for the next
       re-measure.
     - ``top_track_one_debt_capped``, ``drift_unit``
   * - guard_stuck
     - One code of a channel has a window so narrow that both margins lie
       inside the guard band, and the channel's read delay moves one step
       twice. The other codes of the channel take both oscillator steps,
       the stuck code hands its part over to the nudge after the second
       drop, and the nudge stops asking once the code owes nothing.
     - ``top_track_guard_stuck``, ``drift_unit``
   * - held_code
     - A re-measure writes both distances of a code within the guard band
       while its debt would not be 0. In the unit test the code is held
       with a debt of 0, the codes of one commit raise one retrain event,
       HOLD_INFO names the commit's rank and lowest newly held lane and
       counts to 255, and a DQO step handed over adds nothing and asks for
       a re-measure. A later commit with room, a switch, a read commit, a
       row load and a core reset each end the hold, and in-band tracking
       keeps it. A re-measure asked for while one runs adds one more only
       from the running one's first commit on. The held flags are compared
       at the unit's port. At the top level a nudge step dropped at the
       band holds a code, which must raise RETRAIN once and set HOLD_INFO,
       and later re-measures come only from the periodic timer and the
       hand-over, so the gate in thn_apply that keeps a held code's
       dropped step from asking for a re-measure is checked there.
     - ``drift_unit``, ``regs_unit``, ``top_track_guard_stuck``
   * - sequencer_sleep
     - The sequencer clock runs only for entry reads, frames, deposits and
       answers. A low-power request and a switch arrive while it sleeps in
       an oscillator round, and MRR answers come early and late against
       the table's latency: no frame after the cancel, every count
       captured, no false time-out, no hang. In the unit tests a firmware
       abort and a held switch abort reach WAIT entries of up to 20,000
       cycles and the clock stays closed for the rest of the wait, an MRR
       deadline falls inside a WAIT entry, a point's read timeout is still
       counting when an exit frame with a wait of 200 cycles leaves, and a
       core reset clears a counting wait.
     - ``top_track_sleep_cancel``, ``top_mrr_answer_skew``, ``seq_unit``,
       ``pm_unit``, ``seq_mrr_unit`` (the MRR capture's room when beats
       stay owed after a flush)
   * - borrow_collisions
     - A waiting PHY update granted while a re-measure drives trial read
       codes, and a controller update that arrives while a retrain's bus
       request waits, for the live and for another set point. For the
       trial-code clause the grant is forced in the middle of rank 0's
       scans. Every rank must show each point of its scans in order and
       never its live codes in the middle of them, codes outside the scans
       step in the second cycle after the grant, and after the release
       every read code shows its stepped live code.
     - ``top_phyupd_in_remeasure``, ``top_phyupd_remeasure_trial``,
       ``top_ctrlupd_retrain_wait``, ``top_phyupd_during_borrow``
   * - stress_chain
     - Training with SAVE, switch, tracking, re-measure, retrain and
       collapse with restore in random order, with a reset of one domain
       alone (core, APB or always-on) or none between them, every code
       port compared with the reference after each step.
     - ``top_stress_chain``, ``top_stress_all``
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
   * - step_configurations
     - Every search kind with every pattern defined for it (the address
       pattern in CA training, the other eight elsewhere), each profile
       index, rank 0, rank 1 and both, and one, some or all lanes, in a
       seeded random order with short profiles. Read steps with a PRBS,
       walking or fixed pattern read an array word that holds the
       pattern's first beat, with one burst per point where the pattern
       changes from beat to beat. A leveling step expects an all-ones
       beat, so with PRBS or a walking pattern it must fail with
       NO_WINDOW on its first rank. Every other outcome and code comes
       from the reference model and is checked at the ports and in the RES
       registers. Last, a read eye wider than the whole sweep must put
       both edges on the sweep ends. Re-measure entries with the same eight
       patterns, each profile index, each rank mask and one or some lanes
       are started by the periodic timer, and the tracking monitor checks
       their commits against the reference.
     - ``top_cover_steps``, ``top_cover_track``
   * - handshake_collisions
     - A window bound of 3 cycles sets CFG_ERROR and raises no PHY update
       until the bound is legal again. A low-power request while a PHY
       update waits is not acknowledged until the controller has granted
       the update and it has ended. A controller update raised in an open
       PHY-update window, for the live set point and as a switch, is
       acknowledged only after ``i_phyupd_ack`` drops, and a low-power
       request raised during that switch only after the switch.
     - ``top_cover_handshakes``
   * - oscillator_thresholds
     - DQO counts set at chosen distances from the baselines the reference
       follows, with the retrain threshold above, equal to and below the
       step threshold: RETRAIN must be set exactly when a distance is more
       than the retrain threshold, and the steps are checked by the
       tracking monitor. Then the guard band is set to the median read
       left distance before a DQO step down, and to the median write left
       and right distances before DQI steps down and up. Every write code
       must move exactly when its distance toward the step is above the
       band, and RETRAIN must be set by the dropped write steps.
     - ``top_cover_track``
   * - first_round
     - A read commit while the bus is held, a write commit with oscillator
       tracking disabled and enabled later, a read commit during a round's
       run time, a switch that cancels the due round before its count, and
       a load of an invalid baseline. The unit model checks every start
       request against the interval, or against the round that such a
       commit or load makes due, which must be asked for within 2 cycles of
       the first cycle that allows it. The read of the round cut by the
       commit must not follow, the new baselines must be the counts of the
       round after the commit, and the next round waits for the interval
       from the end of the round that took them.
     - ``drift_unit``, ``drift_unit_min``, ``drift_unit_lane``
   * - step_errors
     - Errors that the DRAM and the PHY cause, at the top level. Every
       answer of an MRR entry is lost, one read burst of a read eye on all
       lanes is lost, and a read beat arrives on a lane of a channel that
       the read eye does not address while the bus is held. Then a reserved
       step kind, a read eye with the address or an unused pattern, an
       operand source of 5 to 7, a table without an END and a SAVE in the
       exit sub-sequence of a passing read eye. Each must end with
       SEQ_ERROR, the cause and entry in ERR_INFO and the bus released, the
       time-outs no earlier than the read timeout. A lost MRR value must
       leave MRR_DATA empty, the search-step errors must run the exit
       sub-sequence and show the committed codes, and the failed exit
       must leave the step out of the passed-step record and save nothing.
       After each error the next MRR or read eye must match the reference.
       An ABORT while nothing runs is ignored, and ``o_intr`` follows a
       partial INTR_ENABLE.
     - ``top_step_errors``
   * - config_shadow
     - PROFILE 0 word 2 (a minimum margin of 127), RDC_CFG (a pattern the
       DRAM was not given) and SEQ_CFG (a read timeout of 1) are written
       while a read eye runs. Each reads back at once, the running eye
       must pass with the reference's codes, and the next read eye must
       fail with NO_WINDOW as the reference predicts with the new margin.
     - ``top_config_shadow``
   * - inband_filter
     - No jitter, in-band tracking on with a threshold of 40 and a
       hysteresis of 24, a batching age of 8 and an update type other than
       0. One lane moves 2 fine steps up, then 4 down. A filter model per
       pin and rank, fed with the counted beats at the input ports, gives
       the cycle and direction of every step request. Every read code step
       must match its pin's oldest request, at least 9 cycles after it and
       within the batching age plus 60 cycles plus the pending latency,
       and every request must be applied. ``o_phyupd_type`` must show the
       programmed type. In the minimal build no read code may move.
     - ``top_inband_filter``
   * - dmi_modes
     - Read eyes on every lane and rank that read the array word the
       controller wrote with data bus inversion (fixed pattern with UIs
       of six and two ones, and a PRBS), with a data mask whose masked UIs
       carry inverted data and a random DMI (fixed and walking patterns),
       and with DMI mode 3 (PRBS). The reference ignores the data, so each
       eye passes with its codes only when the expected stream follows the
       mode.
     - ``top_dmi_modes``
   * - vref_set_errors
     - A write eye on every lane whose Vref-set run holds a step kind that
       is illegal there (two drawn from SAVE, the search kinds and 11 to
       15), then one whose run holds an MRR that the DRAM never answers.
       Each must stop the write eye before its first point with ILLEGAL or
       MRR_TIMEOUT and the write-eye entry in ERR_INFO, run the exit
       sub-sequence and commit nothing. A write eye after them must match
       the reference.
     - ``top_vref_set_errors``
   * - lp_rules
     - A low-power request below the collapse threshold must be
       acknowledged within 8 cycles with the retention flag clear. One at
       the threshold must set the flag before its acknowledge, and the flag
       must clear when the request drops without a core reset. A request
       held high through a core reset must not be acknowledged in the next
       1,000 cycles, and once it has been low it is acknowledged again.
       A request raised while a read eye runs must not be acknowledged
       before the bus is released, and must be acknowledged within 200
       cycles after the sequence ends.
     - ``top_lp_rules``, ``top_lp_rules_min``
   * - remeasure_stop
     - Periodic re-measures after a jitter-free training. Firmware aborts
       one in its reads, and in the next one pin of rank 0 has moved 40
       fine steps, so a scan loses its side. Each must run the entries
       after the read eye up to the END, so the DRAM leaves read training
       before the bus is released, and end with SEQ_ERROR, ABORT_FW or
       NO_WINDOW, the re-measure entry and the lost pin (its lane's pin 0
       in the minimal build) in ERR_INFO. STATUS.aborted and the
       passed-step record stay as they were, and the failed rank keeps its
       windows.
     - ``top_remeasure_stop``
   * - osc_disable
     - In-band tracking off, no jitter, and DQO counts moved by the read
       delay alone, so a delay of k fine steps owes k steps. Oscillator
       tracking is disabled three times: with the first of four owed steps
       pending under a held PHY update, with the third pending after one
       window, and while a round waits for its run time after the delay
       changed. The pending step must be applied and no later one made.
       The cancelled round must run no read, and no round or PHY update may
       start while tracking is disabled, which a controller update halfway
       through confirms. After the first enable the count kept through
       the disable must step again before the next round. After the last
       one nothing may step before the next round's read, and that round
       must make the steps that the new delay owes against the kept
       baselines.
       Every read code must end the given number of steps from its trained
       value, the read window distances must follow, the write codes must
       not move, and no live read may fail.
     - ``top_osc_disable``, ``top_osc_disable_min``
   * - start_resume_meet
     - The second of two read eyes is aborted, then START and RESUME are
       written in one CTRL write. START must be taken: the whole sequence
       runs again from the start entry, as the frame plan expects, both
       steps commit the reference's codes, and ERR_INFO and STATUS.aborted
       are cleared.
     - ``top_start_resume_meet``
   * - abort_error_meet
     - One read burst of a read eye is lost, and ABORT is written at a
       cycle found by bisection to meet the point's read timeout, then at
       every cycle around it. Every trial must end once, with the exit
       sub-sequence run once, one SEQ_ERROR, the read-eye entry in ERR_INFO
       and the committed codes at the ports. An early ABORT gives ABORT_FW
       with STATUS.aborted, a late one RD_TIMEOUT, and the cause changes
       only once along the ABORT's cycle, to within one APB cycle. Which
       cause wins in the same cycle is not specified, so either is
       accepted there.
     - ``top_abort_error_meet``
   * - intr_clear_meet
     - CFG_ERROR is set through INTR_TEST, and one INTR_STATE write clears
       it and SEQ_DONE while a sequence of one WAIT runs. The WAIT is moved
       until SEQ_DONE is set in the cycle in which CFG_ERROR falls. Every
       SEQ_DONE must reach ``o_intr``, a clear in or before its cycle must
       leave the bit set and a later one must clear it.
     - ``top_intr_clear_meet``
   * - inband_hold
     - In-band tracking on, no traffic, and one rank-0 pin with both
       trained distances within the guard band while every other code has
       room. The first periodic re-measure must hold the code, raise
       RETRAIN once and set HOLD_INFO to rank 0, the lane and one event. A
       second re-measure raises nothing. After the eye widens a re-measure
       ends the hold without an event, and after it narrows again one holds
       the code anew with a second event. Default build only.
     - ``top_inband_hold``
   * - subseq_save
     - After training, the oscillator start entry and then the re-measure
       entry of SUBSEQ point at a SAVE of its own. Each sub-sequence must
       end with SEQ_ERROR, ILLEGAL and the SAVE's entry in ERR_INFO,
       release the bus, and keep the passed-step record and
       STATUS.aborted.
     - ``top_subseq_save``
   * - walk_order
     - In the drift unit testbench, re-measure commits of one rank and of
       both ranks, each with a lane mask. The walk must take one lane per
       cycle in the order of the specification, a second commit of the
       same rank joining the walk and one of the other rank following it,
       each debt and hold must be in place six cycles after its lane was
       taken, and each walk of a rank must raise one retrain event. A
       window that applies a pending step between the commit and the walk
       reaching a code, a switch and a reload during the walk are each met
       once. The walk's debts, holds and events are compared at the unit's
       port.
     - ``drift_walk_late_step``, ``drift_walk_switch``,
       ``drift_walk_reload``, ``drift_walk_same_rank``,
       ``drift_walk_other_rank``, ``drift_walk_hold_ranks`` (walks of
       both ranks ending in one cycle, each raising its own event)
   * - walk_late_window
     - In-band tracking off. Before each periodic re-measure one channel's
       read delay moves one step, so its DQO step is pending, and one of
       its lanes moves 3 steps, which only the re-measure sees. The
       PHY-update grant is held, then forced 0 to 30 cycles after the
       re-measure's scans end and the ports show the live codes, one delay
       per re-measure. The reference takes the commit to lie between the
       last scan beat and the frame after the reads, so it knows which
       windows came before and which after the walk took each lane. It
       tries every order in between and must find one outcome for each
       code. Every step is checked against it, every debt must be paid and
       each code must end within the nudge distance of its true center.
     - ``top_walk_late_window``, ``top_walk_late_window_min``
   * - walk_switch
     - On set point 0 a lane moves 3 steps and a narrow lane 2, so the
       re-measure forms a debt and a hold. A switch to set point 1 is
       requested once the re-measure has sent the frame after its reads,
       while its walk runs. The switch must be acknowledged after the bus
       is released, RETRAIN must be set by then and HOLD_INFO must count
       the old walk's event. Set point 1's codes must land on their stored
       values and not move afterwards, RETRAIN must not rise again,
       HOLD_INFO must not change and no retrain must start.
     - ``top_walk_switch``, ``top_walk_switch_min``
   * - walk_two_ranks
     - In-band tracking on and retrain enabled, with one narrow pin in
       each rank. One periodic re-measure walks both ranks and holds both
       pins. RETRAIN must be set when ``o_trn_req`` falls, which must come
       late enough for rank 1's walk to have ended. HOLD_INFO must count
       two events and name rank 1 and its lane, and exactly one retrain
       must start. Default build only.

       In this test and in walk_switch the re-measure sub-sequence ends
       two cycles after its MRW that leaves read training, so an END that
       did not wait for the walk would come before the last debts and
       holds are in place.
     - ``top_walk_two_ranks``
   * - scan_mode_train
     - A read eye on every rank and lane with ``i_scan_mode`` high must
       match the reference frame for frame and commit its codes, and so
       must the same read eye with it low. Under scan mode ``o_clk_en``
       must show the functional enables. Every bit must be low in 64 idle
       cycles after reset and after each sequence. In the read eye bits 0
       to 3 must each be high in some cycle and bits 4 and 5 in none. In a
       sequence of one WAIT of 2,000 cycles bit 0 must be low for at least
       1,996 cycles in a row and high before and after them, with bits 1
       to 5 low in those cycles. A WCK-leveling and a gate step then check bits
       4 and 5 as in clock_gating. Scan mode must not change ``o_clk_en``
       either, so the read eye's enables under scan mode must equal those
       of the read eye with it low, cycle for cycle from the bus grant to
       the release. The specification gives no cycle-exact rule for bits
       1 to 3, nor for bit 0 outside a WAIT, so these are checked only
       through that comparison.
     - ``top_scan_mode_train``
   * - errcnt_saturate
     - One read eye with 15 bursts per point, 32 coarse delays 32 codes
       apart, 63 Vref rows and 32 fine passes, so the pins fail more than
       65,535 bursts. Every pin's RES_ERRCNT must be the reference's count
       saturated at 65,535, and at least one pin must saturate. The step
       passes or fails as the reference predicts, and a failed step counts
       its bursts all the same. In the minimal build the pins of a lane
       share one eye.
     - ``top_errcnt_saturate``
   * - lp_take
     - A light low-power request is first high in each cycle from t - 7 to
       t + 4 around the take cycle t of a START, of a RESUME after a
       firmware abort in a WAIT, of a retrain asked for by an oscillator
       count past the retrain threshold, and of the start and the read
       sub-sequence of an oscillator round (interval 600 to 900, run time
       60 to 200, step threshold 0). The take cycle comes from the setup
       edge of the CTRL write, or from the release cycle of the run before
       it, and wherever the run goes first it is checked against the rise
       of ``o_trn_req`` (t + 2, or t + 38 and t + 22 for a retrain that
       saves first). ``o_lp_ack`` must rise within a bound made of the
       table's waits, the grant delay and 200 cycles, or the trial fails
       as a hang. At t - 1 and earlier the acknowledge must come first, and
       from t on the run must go first and the acknowledge follow its
       release. ``o_lp_ack``
       must fall in the cycle after ``i_lp_req``. The interrupts, STATUS
       and the runs after the low-power period are checked as well. Each
       START trial follows an abort, so an ignored START or RESUME must
       leave STATUS.aborted and ERR_INFO as the abort left them and stay
       ignored, a START that runs must clear them, and the first run after
       a round met by low power must follow the Cancel rules. A retrain
       that did not go first may be forgotten or made after the low-power
       period, because the specification says both.
     - ``top_lp_take_start``, ``top_lp_take_resume``,
       ``top_lp_take_retrain``, ``top_lp_take_round``
   * - exit_abort
     - A read eye of one lane and one rank passes, and its exit
       sub-sequence is a CMD with a wait of 400, a CMD and END. ABORT is
       taken at chosen cycles from the first cycle in which the committed
       codes show at the ports to the last cycle of the wait after the
       exit's last frame. The setup edges of the START and ABORT writes and
       the grant delay place it, and each run must repeat a calibration run
       cycle for cycle. Every trial must end with SEQ_ERROR, ABORT_FW and
       the read-eye entry in ERR_INFO, STATUS.aborted, passed steps 0x10,
       the committed codes at the ports and no frame of the entry after
       the step, and RESUME must restart at that entry. In two trials just
       after that wait either the exit's END or the next entry may take
       the abort, so ERR_INFO may name either.
     - ``top_exit_abort_passed``

In-band step classes
--------------------

In ``top_track_drift`` the reference model follows every step that a
loop filter asks for until its window, and the test prints how many end
in each class below. Every step must fall into exactly one class, or the
test fails. A step can only be predicted to the cycle when every choice
the model keeps for its code agrees, since the specification gives the
cycle in which a step becomes pending as a band (no earlier than 6 and
no later than 5 + 2 x ``NUM_RANKS`` cycles after its beat), and a window
measured by a re-measure under jitter is known to the reference only
within the jitter. The classes that no window predicts exactly are
checked by the rule in the last column.

The counts are from the default build, 5,000,000 cycles, on the test's
own seed and on seed 11.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 46

   * - Class
     - Own seed
     - Seed 11
     - Checked by
   * - Applied as every choice predicted
     - 68,443
     - 68,701
     - the window, exactly
   * - Met a pending step of its own direction
     - 1,452
     - 1,469
     - the window, exactly: the code moves once for both
   * - Cancelled by a step against it before its window
     - 0
     - 0
     - the window, exactly: the code stays
   * - Dropped at the guard band or the code range as predicted
     - 32
     - 34
     - the window, exactly: the code stays
   * - Applied, arrival band undecided at the grant
     - 10
     - 9
     - the move must be that of a choice the band allows
   * - Applied or dropped, guard band undecided
     - 0
     - 0
     - only within the guard band plus the jitter plus 2 codes of the
       window edge the reference knows
   * - Fate differs between the choices left
     - 0
     - 0
     - every move of the code must be that of a choice left
   * - In flight or pending at the end of the run
     - 22
     - 4
     - at most two per code
   * - Cleared by a switch, read commit, row load or reset, or made for a
       code the reference no longer follows
     - 0
     - 0
     - must be 0, since the test has none of these

Fine passes
-----------

The number of fine delay passes dominates the time of a read or write
eye, so every top-level test except the targets programs n = 2 (4 passes)
into the fine passes field of all four profiles when it initializes the
block. The tests of a target run with the recommended n = 5 (32 passes),
set with ``+FINE_PASSES=5`` in ``dv/tests.list``. The training tests
among them fail when they find another setting, and the tracking test
relies on its row:

- ``top_train_all`` and ``top_train_all_min`` (cycles of one set point),
- ``top_train_accuracy`` and ``top_train_accuracy_min`` (trained center),
- ``top_track_drift`` and ``top_track_drift_min`` (tracking accuracy).

A test that trains after a core reset without initializing the block
again runs the reset value, which is also n = 5. ``top_eye_points`` sets
n = 0, 1 and 2 itself.

Covergroups
-----------

The covergroups are in ``dv/tb/coverage.svh``, in one class of the
top-level environment. They sample the ports, a probe interface on the
internal nets of ``thn_top`` (``dv/tb/tb_cover_if.sv``) and the reference
edges of every checked pin. Less-than, equal and greater-than bins are
taken against the rule's own boundary, so a boundary that the design
must never cross still has its bin, and the bin is listed below when no
test reaches it.

.. list-table::
   :header-rows: 1
   :widths: 30 16 54

   * - Cover point
     - Covergroup
     - Bins and sampling
   * - Configuration of every search step
     - ``cfg_cg``
     - At each step start: kind (CA training, WCK leveling, gate, read
       latency, read eye, write eye, re-measure) crossed with the rank mask
       of its table entry, the lane count (one, some, all), the profile,
       the pattern and the build.
   * - Trained window edge against the sweep
     - ``edge_cg``
     - Every checked read-eye pin: the reference left edge against the
       first coarse delay and the right edge against the last, less,
       equal and greater, crossed.
   * - Tracking step against the guard band
     - ``track_cg``, ``track_wr_cg``
     - Every step request, read steps in ``track_cg`` and write steps in
       ``track_wr_cg``: the live distance toward the step (right distance
       for a step up, left for a step down) against the guard band,
       crossed with the direction. Less and equal are the steps the window
       drops.
   * - Oscillator count against its thresholds
     - ``osc_cg``
     - Every completed count with a valid baseline and oscillator tracking
       on: the distance from the baseline against the step threshold and
       against the retrain threshold, crossed, and its sign.
   * - Switch against the 200-cycle bound
     - ``switch_cg``
     - Every switch acknowledge: its length against 200 cycles, crossed
       with a trained or untrained target.
   * - PHY-update grant collisions
     - ``grant_cg``
     - At each grant: controller update raised, low-power request raised,
       bus borrowed, re-measure running.
   * - Controller update against the PHY update
     - ``ctrlupd_cg``
     - At each controller-update request: PHY update idle, requested or
       open, crossed with a request for the live or another FSP.
   * - Low-power request against the block
     - ``lp_cg``
     - At each low-power request: idle, training, tracking or switch, and
       whether a PHY update is requested.
   * - Reset of one domain alone
     - ``reset_cg``
     - Core, APB and always-on reset with the other two high, crossed with
       the block state before it: idle, training, tracking, SAVE, switch,
       collapse save and restore.
   * - PSLVERR causes
     - ``slverr_cg``
     - Each refused access, by its first matching cause: core in reset,
       restore, misaligned, unmapped, write to a read-only register, table
       access during a sequence, locked write, RES_SEL pin above 71. A
       refusal with none of these falls in ``unexplained`` and fails the
       test that sees it.
   * - Interrupt sources
     - ``intr_cg``
     - Each event of SEQ_DONE, SEQ_ERROR, RETRAIN, CFG_ERROR and
       FSP_UNTRAINED.
   * - Trained margin against the minimum margin, eye shapes, abort
       sources, locked writes, APB clock ratios
     - none yet
     - Planned. The tests named in the testpoints above check these cases,
       but no covergroup counts them.

Every covergroup bin that no test hits is listed in
``dv/coverage/unhit_bins`` with its reason, and ``make coverage`` names it
in its report. A bin without a reason fails the target.

Code coverage
-------------

``make test COVERAGE=1`` builds every testbench with Verilator's
``--coverage-line`` and ``--coverage-user`` and writes one data file per
test.
``make coverage`` merges them with ``verilator_coverage`` and counts the
points of the files under ``rtl/``, with every instance of a module
folded onto its source location. Verilator gives each point a type:

- A line point is a block of statements: the body of a process or
  continuous assignment, a case item, or an arm of an if and else-if
  chain.
- A branch point is one outcome of a two-way decision: the taken and the
  not-taken arm of an ``if`` (whether or not an ``else`` is written) and
  the two arms of a ``?:`` expression.

Toggle, expression and FSM points are not collected. The target is 90%
of line points and 90% of branch points over both builds with the unit
and top-level tests merged, and the report also gives the figures of each
build and of the unit tests alone. The behavioural models behind the RAM
and clock-gate wrappers are excluded, and every exclusion is listed with
its reason in ``dv/coverage/exclusions``. The target fails when a test has
no data file or one older than the RTL, when a merge is empty or a line of
the data cannot be read, when an exclusion matches nothing and when either
figure is below 90%.
The annotated sources are written to ``coverage/annotated`` in the build
folder.

Verilator 5.052 never counts an arm whose only statement is a ``return``.
The arms of ``prbs_advance`` and ``prbs_outputs`` and the early returns of
``beat_data`` (``thn_patgen_lane``) and ``clamp`` (``thn_eye_center``)
therefore stay missed, including those the tests reach (PRBS15, RDC and
the address pattern). They are not excluded, since they can be reached.
