# Thornbill-PHY

Thornbill-PHY is the training and drift-tracking logic of a four-channel,
64-bit LPDDR5X PHY at up to 9,200 MT/s. It runs on the PHY's 16:1 core
clock (575 MHz) and is configured over APB4 on a separate, stoppable clock.
Every code the analog PHY needs is held in flops inside the block and
driven straight to the PHY, so the block alone decides when a code may
change.

The ports and registers are specified in `doc/interface.rst`. The register
header for software is `sw/thn_regs.h`.

## Block diagram

```
  APB4 (i_pclk, may stop)          controller: phyupd, ctrlupd, lp, trn
          |                                   |
  +-------v--------+  config, lock   +--------v---------+   +-----------+
  |    thn_regs    +---------------->|    thn_apply     |   |  thn_pm   |
  | bridge, regs,  |<--+ restore     | live codes and   |   | clock     |
  | lock, intr     |   |             | windows, steps,  |   | gates,    |
  +-------+--------+   |             | override, update |   | low power |
          | start,     |             | windows, commit  |   +-----------+
          | table      |             +--+-----+-----+---+
  +-------v--------+ +-+----------+     ^     ^     |  codes per pin
  |    thn_seq     | |  thn_fsp   |<--->|     |     |  and rank
  | table SRAM,    | | set-point  | rows|     |     v
  | steps, frames, | | SRAM,      |     |  +--+---------+    analog PHY
  | MRR, sub-seqs  | | retention  |     |  | thn_drift  |<-- early/late
  +--+-----+-------+ +------------+     |  | filters,   |
     |     |  points                    |  | oscillator,|<-- MRR counts
     |  +--v---------------------+      |  | re-measure |
     |  | thn_eye | thn_lvl |    +------+  +------------+
     |  | 2D eye  | thn_gate|    | commits, trial codes
     |  +--^------+---------+----+
     |     | pass per pin
     |  +--+----------------------+
     |  | thn_cmp  compare, vote  |<------ read data, preamble
     |  +--^----------------------+
     |  +--+----------------------+
     +->| thn_patgen  PRBS, addr, |------> write data
        | DBI, DMI, expected data |
        +-------------------------+
  CA frames from thn_seq to the training-command port
```

## Features

- APB4 register file with a four-phase clock-domain bridge, shadowed
  configuration, a lock that holds until reset, and one interrupt line per
  source.
- A 128-entry sequence table in SRAM, loaded by firmware, that holds every
  command frame, operand deposit, mode-register read and wait. The block
  hardcodes no command encoding.
- Every training step of a set point from reset: CA training, WCK-to-CK
  leveling, read gate and preamble, read latency, the 2D read eye and the
  2D write eye with the DRAM write Vref per byte lane. Steps run in table
  order with dependencies, firmware abort and resume, exit sub-sequences,
  training-bus borrowing and a SAVE step.
- Read and write eyes of all eight lanes and nine pins per lane in
  parallel: coarse-to-fine search over delay and Vref, widest window per
  pin, two-region flags, lone-failure re-measure, and center and margin
  from the summed edges of 1 to 32 fine passes (32 by default) over spans
  half a coarse step wider than the step on each side, rounded to the
  nearest code. Without per-bit deskew the first half of the passes
  chooses each lane's innermost pin per side and the second half measures
  its edges, and the margins reach no further than the chosen pins' edges
  of the choosing passes.
- Pattern generator (RDC, PRBS7/15/23/31, address, walking, fixed, DBI and
  data mask) and a pipelined per-pin compare with majority vote, 1,152 bits
  per cycle.
- Drift tracking: in-band early/late loop filters with hysteresis per read
  pin and rank, interval-oscillator rounds through the mode-register path
  with per-set-point baselines, guard-band and periodic re-measures of the
  read windows, a nudge that moves untracked read codes toward their
  re-measured centers with one debt per code shared with the oscillators,
  the new debts and holds of a re-measure formed by one shared path that
  walks the re-measured lanes one per cycle, codes held with a retrain event when their window leaves no room for a
  step (HOLD_INFO), and the retrain interrupt and sub-sequence. An error
  budget with the recommended tracking settings is part of the
  specification.
- Live codes for both ranks with a registered trial override, one-cycle
  commit, pending steps batched into PHY-update windows of one fine step (a
  step against the pending one cancels it), and the PHY-update and
  controller-update handshakes.
- A core reset alone keeps every code, window, Vref and baseline. A bus
  borrow that it cuts keeps the bus until the trial codes are gone and the
  live set point's rows are reloaded where the run had committed, and a
  switch that it cuts keeps its acknowledge and runs again.
- Four set points in a single-port set-point SRAM with an atomic SAVE
  (spare bank per set point), a switch that writes the old set point back
  and loads the new one within 200 cycles of the grant, and a retention copy
  with configuration and lock for power collapse, restored bit-exact.
- Clock gating of the sequencer, pattern, compare and search units, the
  low-power handshake, and tracking that continues with the APB clock
  stopped. The sequencer sleeps through frame spacing, WAIT entries,
  settle times and answer latency, stages the next command or MRR entry
  while the one before it runs, and is woken by a timer on the ungated
  clock, its MRR beats, its search units, the end of a nudge walk or an
  abort.

Three parameters trim the build: `NUM_RANKS`, `PER_BIT_DESKEW` and
`INBAND_TRACKING`. The shipped builds are the default (`rtl/thn.f`, two
ranks, per-bit deskew, in-band tracking) and the minimal build
(`rtl/thn_min.f`, one rank, per-lane codes, oscillator tracking only).

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and minimal builds |
| `make test` | every self-checking unit and top-level test in `dv/tests.list`, with `COVERAGE=1` built with line and covergroup coverage, with `TESTS=a,b` only those, with `SEED=n` every run on seed n instead of the one drawn from its name |
| `make coverage` | merges the coverage data of the last `make test COVERAGE=1`, checks line and branch coverage of the RTL against 90% and names every unhit covergroup bin |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and undriven or multiply driven nets |
| `make formal` | the SymbiYosys proofs of `thn_apply`, `thn_fsp`, `thn_regs`, `thn_seq` and the search units `thn_lvl`, `thn_gate` and `thn_eye` (see `doc/formal.rst`) |
| `make mutants` | each planted test bug of `dv/mutants/mutants.tsv` on a copy of the tree, against the test named in its row. The rows of one testbench share one build and are chosen at run time, and a row inside a function or of another shape gets a build of its own |
| `make mutant-proofs` | the eqy proofs of the planted test bugs marked equivalent (outside CI) |
| `make model` | the Murphi handshake models (needs the `rumur` package, outside CI) |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI), see Synthesis and layout partition |
| `make gls` | the synthesized netlist of the default build (`GLS_NETLIST`), reset from X in Icarus and `top_smoke` in Verilator against the netlist, in which units with the same netlist are merged and each kept unit is verilated alone as a library, children first. With `GLS_UNITS="a b"` each named module is synthesized flat and `top_smoke` runs on the RTL with those netlists in place, and `GLS_PARENTS` does the same with a parent's own logic (see Gate-level simulation, outside CI) |

The test command is `make test`. CI runs `.ci/run`, which checks the tools
and starts `make lint`, `make elab` and `make formal` in the background,
the proofs on a third of the cores. In the foreground it runs
`make test COVERAGE=1`, then `make coverage` and `make mutants`, and it
fails if any of the six fails. Testbench builds go through ccache, kept in
the build folder. A test listed in `dv/known_issues.list` is run and
reported, and its failure does not fail `make test`.

### Coverage

`make test COVERAGE=1` builds every testbench with Verilator's `--coverage-line` and
`--coverage-user`, with line coverage turned off for the testbench files,
and writes one data file per test to `coverage/` in the build folder.
`make coverage` merges them with `verilator_coverage` and reports the
files under `rtl/`, with every instance of a module counted once at its
source location.

- A line is one of Verilator's line points: a block of statements, which
  is the body of a process or continuous assignment, a case item, or an
  arm of an if and else-if chain.
- A branch is one of its branch points: the taken or the not-taken arm
  of an `if`, with or without a written `else`, or one arm of a `?:`.

The target is 90% of lines and 90% of branches, over both builds with the
unit and top-level tests merged. Exclusions are listed with their reasons
in `dv/coverage/exclusions`, and unhit covergroup bins with theirs in
`dv/coverage/unhit_bins`. The target fails on a test without data, an
empty merge, an unreadable line of data, an unused exclusion, an unhit
bin without a reason, or a figure below 90%.

## Measured results

Figures come from the runs named beside them. Targets are the
specification's.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Tests | 262 tests in the last full run (47 unit and 215 top-level on both builds): 257 passed and 5 failed on the known-issues list. `top_stress_all` also passed on seeds 101 to 110 with the sequencer staging, after a testbench fault found on seed 104 was fixed | every test passes | `make test`; the seeds with `make test TESTS=<tests> SEED=n` |
| Training one set point from reset (CA training, WCK leveling, gate, read latency, read eye, write eye, all lanes, default profiles) | 319,563 core cycles on the default build (both ranks), 159,961 on the minimal build, with the read and write eyes at the recommended 32 fine passes | at most 1,500,000 | `top_train_all`, `top_train_all_min` |
| Trained read center against the hidden center, jitter 3 fine steps, read eye at 32 fine passes | worst 0.00 fine step on the default build (mean 0.000, 432 pins over 3 trainings), 0.50 on the minimal build (mean 0.180, 64 lanes over 8 trainings) | within the error budget's 0.5 fine step | `top_train_accuracy`, `top_train_accuracy_min` |
| Switch to a trained set point, grant to last code in place, every code port compared | 69 cycles on the default build, 37 on the minimal build | at most 200 | `top_fsp_switch_all_codes`, `top_fsp_switch_all_codes_min` |
| Applied read center against the true center, 5,000,000 cycles, ramp of one fine step per 20,000 cycles from the release cycle of the training, jitter up to 3 fine steps, recommended settings written during the training | maximum error 1.96 fine steps on the default build (9,195,840 checks), where every one of the 69,959 in-band steps falls in a class that the loop-filter model checks (68,443 applied as predicted, 1,452 merged with a pending step of their direction, 32 dropped as predicted, 10 applied where the arrival band left the window open, the rest still in flight at the end; see the test plan), and 1.90 on the minimal build (4,485,168 checks), with 17,928 oscillator steps checked. The first oscillator round raises its request in the fifth cycle after the release, and its count is read 555 (minimal) and 577 (default) cycles after it. No read data error. Seeds 11, 22, 33, 44 and 55: default 1.99, 2.00, 1.89, 1.84, 1.81, minimal 1.89, 1.87, 1.80, 1.80, 1.79. The in-band loop has little margin. With the earlier timing of the first oscillator round, which shifts the random traffic, the default build reached 2.09 on seed 11 and 2.05 on seed 33, and that loop has not changed since | within 2 fine steps | `top_track_drift`, `top_track_drift_min`; the extra seeds with `make test TESTS=top_track_drift,top_track_drift_min SEED=n` |
| Clock enables low in steady traffic with tracking, same runs (thn_seq, thn_patgen, thn_cmp, thn_eye) | default build 98.60%, 98.33%, 98.05%, 98.33% (557 oscillator rounds, 29 re-measures), minimal build 98.37%, 99.06%, 98.54%, 99.06% (1,047 oscillator rounds, 34 re-measures, at the recommended interval of 4,096 cycles). Lowest figures over the five more seeds: default 98.41%, 98.33%, 98.03%, 98.33%, minimal 98.27%, 98.99%, 98.43%, 98.99% | at least 97% each | `top_track_drift`, `top_track_drift_min`; the extra seeds as above |
| Coverage of the RTL, both builds, unit and top-level tests merged | 98.9% of lines (990 of 1,001), 99.4% of branches (1,236 of 1,244), every exclusion with its reason. Covergroups: 295 of 316 bins hit, every unhit bin with its reason in `dv/coverage/unhit_bins` | 90% of lines and of branches | `make test COVERAGE=1`, `make coverage` |
| Lint | clean on both builds, waivers with reasons in `rtl/lint/` | clean | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net on either build | none | `make elab` |
| Update rules of thn_apply, codes held through a core reset | full proof by k-induction (depth 4) at one rank with two tracked pins, a core reset free in every cycle | proved | `make formal` |
| Atomic SAVE of thn_fsp under any reset or request, flags of the live set through a core reset | full proof by k-induction (depth 4) at one rank | proved | `make formal` |
| Switch of thn_fsp, request to done | at most 64 cycles at one rank (3 * rows + 16, 112 in the default build), bounded proof to 72 cycles | 200 cycles from the grant | `make formal` |
| Register bridge with both clocks free: no access lost, taken twice or taken in reset, PREADY within 14 APB cycles | bounded proof to 50 solver steps, with the core clock at least as fast as the APB clock | proved | `make formal` |
| Sequencer frames only under the grant, exit sub-sequence before the release after an abort | bounded proof to 22 cycles at one rank, release reached within the depth | proved | `make formal` |
| No point request of a search unit in the cycle of its step done or Vref-set request, the rule the sequencer proof assumes | full proof by k-induction (depth 4) for `thn_lvl` and `thn_gate`, bounded proof to 24 cycles for `thn_eye` (one rank, per-lane windows), all inputs free | proved | `make formal` |
| Handshake models | no error, 749,304 states (message model) and 4,361 states (pipeline model) | no error | `make model` |
| Planted test bugs | 100 rows: 80 killed, 18 proved equivalent by eqy, 2 waived with reasons. The last full run planted the 82 rows that are not proved equivalent, and every one but the two waived rows was killed | every one killed or proved, at most two waived | `make mutants`, `make mutant-proofs` |
| CI run on a clean clone with an empty HOME | `make test COVERAGE=1` 2,548 s (every test passed but the 5 known), `make coverage` 13 s, with `make lint` (436 s), `make elab` (776 s) and `make formal` (1,772 s, every proof passed) beside them, on a machine shared with a layout and two whole-block syntheses. `make mutants` then stopped at its start, because two rows of `thn_keep` named lines that an added output had moved. With the rows moved, `make mutants` alone on a clean clone took 1,071 s (82 planted, 80 killed, 0 needing attention), so the whole run would take about 3,630 s. The README changed after these runs | about 30 minutes | `.ci/run` |

## Synthesis and layout partition

Synthesis runs the OpenROAD flow on ASAP7 with the SRAM macros in place.
Setup slack is taken at the slow corner before placement, with ideal
clocks and no wire load, on data paths only (the reset nets are not yet
buffered). The whole block is synthesized with every module above the
platform's keep size left in place, so the report gives cells and area per
unit. Both builds were measured with `make synth` and
`make synth THN_BUILD=min` on the present RTL.

| Unit | Default cells | Default um2 | Minimal cells | Minimal um2 |
|---|---:|---:|---:|---:|
| `thn_apply` | 189,083 | 23,296 | 76,720 | 9,432 |
| `thn_eye` | 182,566 | 24,206 | 151,890 | 20,785 |
| `thn_drift` (with `thn_drift_nudge`, 35,374 and 3,049 cells) | 104,348 | 12,411 | 21,155 | 2,589 |
| `thn_patgen` | 62,647 | 8,129 | 64,007 | 8,225 |
| `thn_cmp` | 27,476 | 3,971 | 27,476 | 3,971 |
| `thn_regs` (core half) | 15,585 | 2,048 | 15,571 | 2,047 |
| `thn_fsp` (with the 256x256 SRAM, 2,752 um2) | 13,476 | 4,359 | 13,294 | 4,335 |
| `thn_lvl` | 13,396 | 1,561 | 13,343 | 1,558 |
| `thn_gate` | 13,195 | 1,550 | 13,142 | 1,547 |
| `thn_seq` (with two 128x64 SRAMs, 688 um2) | 12,809 | 2,312 | 12,304 | 2,268 |
| top level with `thn_pm`, `thn_keep` and `thn_regs_apb` | 3,489 | 367 | 3,512 | 370 |
| Total | 638,070 | 84,209 | 412,414 | 57,128 |

Kept modules also stop constants and unused outputs at their ports, so the
counts above are upper bounds.

| Netlist | Worst setup slack, core clock | Worst setup slack, APB clock | Measured by |
|---|---|---|---|
| `thn_top`, default, units kept, before the nudge change | +35.7 ps | +3,834.5 ps | `make synth` |
| `thn_top`, minimal, units kept, before the nudge change | +244.1 ps | +3,834.5 ps | `make synth THN_BUILD=min` |
| `thn_drift_nudge` alone, default, with the nudge change (123,886 cells, 14,883 um2) | +320.8 ps | | `make synth THN_UNIT=thn_drift_nudge` |
| `thn_drift` flat, default, with the nudge change (183,952 cells, 22,426 um2) | +353.9 ps | | `make synth THN_UNIT=thn_drift` |
| `thn_drift_nudge` with the shared walk, first version (34,347 cells) | +544.7 ps | | `make synth THN_UNIT=thn_drift_nudge` |
| `thn_drift_nudge` with the shared walk, present RTL (31,946 cells) | +523.3 ps | | `make synth THN_UNIT=thn_drift_nudge` |
| `thn_drift` own logic, with the first version of the walk (38,595 cells) | +618.0 ps | | `make synth THN_UNIT=thn_drift THN_MACROS=1` |
| `thn_top`, default, units kept, present constraints and RTL | +268.2 ps | +3,815.7 ps | `make synth` |
| `thn_top`, minimal, units kept, present constraints and RTL | +356.4 ps | +3,815.7 ps | `make synth THN_BUILD=min` |

The default build of the whole block keeps less than the 300 ps margin on
one endpoint. The worst path of both builds runs from the MRR head
register of `thn_seq` to the clock enable output `o_clk_en[0]`
(+268.2 ps default, +356.4 ps minimal). In the kept
netlist the head register reaches its logic through six buffers inside
`thn_seq_mrr` (342 ps). The path lies wholly in the own logic of
`thn_top`, where every path has at least +506.2 ps when it is synthesized
flat, as it is laid out (see Partition). Runs of the default build on
the RTL before the last two changes to `thn_top` gave the same path
+288.8 ps and, before the last one, +318.3 ps, so its margin moves by
about 50 ps from one synthesis to the next. The path does not pass
through the logic that either change touches. The worst register-to-register path of the
default build runs from a lane command register of `thn_eye` into a
`thn_eye_edge` (+343.3 ps).

Before the nudge change, every path under 300 ps in both builds ended
in the debt register of `thn_drift_nudge` and came through the
oscillator steps that `thn_drift` hands over to the nudge. In the
default build the worst paths of 850 debt
bits started at the commit flop of the gate search in `thn_gate` and ran
through the commit OR of `thn_top` and the forget decode of `thn_drift`,
so that the step reached the nudge after 860 ps and crossed three
partitions. In the minimal build five paths started at the owed-step flops
of `thn_drift_osc`. In the default build the nudge then spent 877 ps
adding the step to the debt, saturating the sum and choosing the update.
It now forms each sum for a step up, for no step and for a step down
before the step arrives (for the debt, for the gains that wait while a new
debt is formed, and for the new debt itself), and the step only selects
one of them. In the nudge alone the path from the step inputs
(`report_checks -from`) takes 532 ps, which would leave the default path
about +380 ps. The worst path of the nudge alone now starts at the further
owed steps of `thn_drift_osc`, which the port budget of that run placed
at a fifth of the period. In the whole block they come from a flop, which would leave
about +520 ps.

Paths that grow after placement must keep at least 300 ps of margin.
`make synth THN_CROSS_LIMIT=<ps>` also lists the worst path of every endpoint
below that slack with the partitions it passes through and the time it
spends in each, and the single paths named here were read from that list. Before the nudge change, every
path that ended outside the nudge had at least +469.0 ps in the default
build, from the MRR head register of `thn_seq` to the clock enable
outputs, and +405.3 ps in the minimal build, from the commit flop of
`thn_eye_ctrl` into the read codes of a `thn_apply_lane`. The worst
default path that stayed in one partition of the tree of that time ran
from a lane command register of `thn_eye` into a `thn_eye_edge` (+496.0 ps).

### Partition

Layout runs partition by partition from `syn/config.mk` and
`syn/constraint.sdc`, in the default build, and `THN_UNIT` names the
module. We chose partitions by module over reduced sizes because the
minimal build still leaves `thn_eye` and `thn_patgen` past 40,000 cells,
since their lane and pin counts are package constants.

A module under 40,000 cells is a leaf and is laid out whole, with every
module below it. A larger module is a parent: its own logic and the nets
between its children are laid out around the children, which are laid out
first and placed as macros. A child with several instances is laid out
once and placed at every instance. The tree is two levels deep below
`thn_top`, so that each level can route over the one below it (leaves up
to M7, parents up to M8, `thn_top` up to M9).

| Parent | Children placed as macros | Laid out with the parent |
|---|---|---|
| `thn_top` | `thn_cmp`, `thn_regs`, `thn_fsp`, `thn_eye`, `thn_apply`, `thn_drift`, `thn_patgen` | `thn_seq`, `thn_lvl`, `thn_gate`, `thn_pm`, `thn_keep`, the two reset synchronizers |
| `thn_eye` | `thn_eye_pin` (72 instances), `thn_eye_span` | `thn_eye_ctrl`, `thn_eye_center`, `thn_eye_first`, the eight `thn_eye_tree` |
| `thn_apply` | `thn_apply_ovr`, `thn_apply_lane` (8 instances) | `thn_apply_ctrl`, `thn_apply_row`, `thn_apply_res`, `thn_apply_store` outside its lanes |
| `thn_drift` | `thn_drift_filter`, `thn_drift_nudge` | `thn_drift_osc`, `thn_drift_queue` |
| `thn_patgen` | `thn_patgen_lane` (8 instances) | |

The tree is kept in `syn/partition.mk`, which `syn/config.mk` reads for
the layout and the Makefile passes to `syn/sta_synth.tcl` for the
partition crossings, which it names by instance. With per-bit deskew every `thn_eye_pin` holds the
`thn_eye_edge` of its pin, whose inputs are the pin's best run and the
lane commands the pin already takes. The 72 edge scanners were most of
the own logic of `thn_eye` before.

A module whose ports would need a utilization under 10% is laid out with
its parent, where its nets stay inside. We estimate the utilization a
partition needs from 10.4 ports per um of die edge (the figure that sized
`thn_lvl` and `thn_regs`) on a square die that holds its synthesized area.
The port counts of `thn_eye_center` and `thn_apply_res` below come from
`make synth THN_UNIT=<module>` on each alone.

- `thn_gate` (3,636 ports) goes with `thn_top`, whose own logic ORs its
  override, commit and step outputs with those of `thn_eye` and
  `thn_lvl`, so its outputs no longer cross a partition edge.
- `thn_eye_center` (7,569 ports, 8.7%) goes with `thn_eye`. It takes the
  window sums of every pin and gives the codes and margins of the commit.
- `thn_apply_row` (8,866 ports, 3%) and `thn_apply_res` (8,461 ports,
  4.2%) go with `thn_apply`. Both read the whole live state of
  `thn_apply_store` and give out one row or one result.

A module with combinational paths from its inputs to its outputs is laid
out with its parent too, because such a path can never meet port budgets
that compose (see below). Each of these failed its own synthesis under
them (`make synth THN_UNIT=<module>`, 40% in and 70% out):

- `thn_seq` (-818.4 ps) goes with `thn_top`. Its wait timer value, frame
  and valid outputs and bus state follow the grant, the wake timer and the
  search units in the same cycle.
- `thn_lvl` (-424.9 ps) goes with `thn_top`, as `thn_gate` does. Its
  override, point and step outputs follow the step request.
- `thn_eye_ctrl` (-379.5 ps) goes with `thn_eye`. Its step accept follows
  the step request.
- `thn_drift_osc` (-726.9 ps) and `thn_drift_queue` (-541.7 ps) go with
  `thn_drift`. The owed steps follow the pending steps, and the queued
  steps follow the clears. `thn_drift_nudge` is a child instead, so that
  the own logic of `thn_drift` stays under the leaf size.

With `THN_MACROS=1` the flow builds every child from `syn/block.mk`, which
reads the same config under the child's name, and then the parent. The
synthesis of a parent alone takes its children as black boxes and does not
lay them out, so its cell count is the parent's own logic, and its slack
covers only the paths that do not reach a child. `syn/blackbox.tcl`
removes the parameter overrides from the black-box instances, which the
OpenROAD netlist reader rejects.

| Command | Result |
|---|---|
| `make synth THN_UNIT=<leaf> BUILD_ROOT=<dir>` | flat netlist of a leaf, slack printed, cells in `<dir>/reports/asap7/<leaf>_default/base/synth_stat.txt` |
| `make synth THN_UNIT=<parent> THN_MACROS=1 BUILD_ROOT=<dir>` | netlist of the parent's own logic, children as black boxes |
| `make pnr THN_UNIT=<leaf> BUILD_ROOT=<dir>` | layout of a leaf |
| `make pnr THN_UNIT=<parent> THN_MACROS=1 BUILD_ROOT=<dir>` | layout of every child, then of the parent (`THN_UNIT=thn_top` lays out the whole tree) |

Each row was measured by `make synth THN_UNIT=<partition> BUILD_ROOT=<dir>`,
with `THN_MACROS=1` for a parent's own logic, at the slow corner before
placement, under the present port budget. Ports are counted in the
netlist. The utilization is the estimate above, and for a parent it
counts the area of its children too, since they sit inside its die. The
cell count of a parent's own logic includes one cell for each child
instance. The rows of `thn_apply_lane` and the own logic of `thn_apply`,
`thn_drift` and `thn_top` were measured on the present RTL, and that of
`thn_fsp` on the RTL before the change to its done outputs. After that
change `thn_fsp` alone keeps +320.7 ps (`make synth THN_UNIT=thn_fsp`),
and its layout below is on the present RTL.
The other rows were measured on the RTL before the present rules for a
core reset, PHY-update batching, a run taken under a low-power request
and the first oscillator round, which do not touch those partitions.
Their ports and utilization are from the tree before `thn_seq`,
`thn_lvl`, `thn_eye_ctrl`, `thn_drift_osc` and `thn_drift_queue` joined
their parents, and are left out where that moved them.

Every partition meets its ports. The own logic of `thn_apply` is no
longer under the 40,000 cells of a leaf. It grew from 39,262 to 40,513
cells with these rules (40,504 without its nine child instances). Every
other partition is under that size.

| Partition | Cells | um2 | Worst setup slack | Ports | Utilization needed |
|---|---:|---:|---:|---:|---:|
| `thn_top`, own logic with `thn_seq`, `thn_lvl`, `thn_gate`, `thn_pm` and `thn_keep` | 26,232 | 4,142 | +506.2 ps | 6,237 | over 40% |
| `thn_cmp` | 27,072 | 3,923 | +289.2 ps | 4,760 | 30.0% |
| `thn_regs` | 16,545 | 2,146 | +499.1 ps | 4,164 | 21.4% |
| `thn_fsp` (with the 256x256 SRAM) | 13,460 | 4,358 | +305.7 ps | 2,995 | over 40% |
| `thn_eye`, own logic with `thn_eye_ctrl` and `thn_eye_center` | 39,436 | 5,000 | +70.2 ps | | |
| `thn_eye_pin` (one of 72, with its `thn_eye_edge`) | 1,856 | 237 | +359.2 ps | 243 | over 40% |
| `thn_eye_span` | 19,927 | 3,112 | +488.5 ps | 2,611 | over 40% |
| `thn_apply`, own logic with `thn_apply_row` and `thn_apply_res` | 40,513 | 4,508 | +368.3 ps | 13,255 | 23.1% |
| `thn_apply_ovr` | 1,807 | 621 | +505.6 ps | 1,663 | 38.9% |
| `thn_apply_lane` (one of 8) | 18,669 | 2,293 | +160.0 ps | 2,622 | over 40% |
| `thn_drift`, own logic with `thn_drift_osc` and `thn_drift_queue` | 32,045 | 4,106 | +33.0 ps | 6,664 | over 40% |
| `thn_drift_filter` | 33,847 | 3,960 | +207.4 ps | | |
| `thn_drift_nudge` | 31,946 | 3,750 | +13.6 ps | | |
| `thn_patgen`, own logic | 696 | 91 | +462.5 ps | 4,458 | over 40% |
| `thn_patgen_lane` (one of 8) | 7,809 | 1,009 | +102.3 ps | 926 | over 40% |

Seven partitions keep less than the 300 ps that placement takes: the own
logic of `thn_drift` (from its queued steps to `o_busy`, and from the
queue's kind register and the clear registers through the clear mask to
`o_trk_up` and `o_trk_down`, 145 endpoints under 300 ps), `thn_apply_lane`
(from its pending steps through the OR of `o_trk_pending`, its only
endpoint), the nudge (to its `o_busy` and `o_walk`), the own logic of
`thn_eye` (to `o_commit_data`), `thn_patgen_lane` (from its mode, seed
and point-start inputs into its data registers), `thn_drift_filter` and
`thn_cmp`. Their output paths need a register, and their input paths a
register stage, before they can be signed off one by one.

`thn_lvl`, `thn_regs`, `thn_fsp` and `thn_cmp` keep their lower
utilizations (17%, 20%, 25% and 30%), `thn_apply` is placed at 20% for
its ports, and the other partitions are placed at 40%. The `thn_fsp`
figure leaves room for its SRAM and for the ports kept off the edges
behind it. `thn_apply_ovr`, estimated at 38.9%, was laid out at 40%
without a pin placement error (see the table below).

Ports are timed against budgets that compose. A path between two
partitions is timed in two halves, in the sender up to its output port
against a maximum output delay of 65% of the period, and in the receiver
from its input port against a maximum input delay of 45%. The two add up
to the period and a tenth of it, which the parent keeps for its wires and
buffers between the children, so two leaves that each meet their ports
also meet the path between them. Inputs get the smaller share because the
leaves reach more logic from their inputs than towards their outputs,
most of which leave a register. We timed every partition's netlist at 40%,
45% and 50% for the inputs: at 40% the outputs of `thn_drift_nudge`,
`thn_drift` and `thn_eye` failed by up to 86.2 ps, at 50% the inputs of
`thn_drift_nudge` failed, and at 45% every partition met its ports.
Synthesis has no wire model, so the tenth is an assumption until a parent
is laid out. The minimum input delay is 35 ps and the minimum output
delay -35 ps on both clocks, so a receiver assumes no more hold margin
than its sender guarantees. Every input but the clocks is driven by a
`BUFx2_ASAP7_75t_R`, and every output carries 2 fF, four input pins of
that buffer (0.51 fF each in the slow RVT library). The ports of
`thn_top` face the SoC rather than a partition and keep a fifth of the
period as their external delay both ways, because the grant reaches the
frame outputs and the clock enables through the sequencer in one cycle.

Each port delay is taken from the clock pin of the partition's first
register (`-reference_pin`). After clock tree synthesis a port delay
therefore carries the tree latency measured at that pin, at each corner,
which stands for the tree at the neighbouring partition's flops. Before
the tree exists the real clock and the virtual clocks carry an ideal
latency of 40 ps (`THN_TREE_LATENCY` in `syn/config.mk`), and the virtual
clocks time only the ports of a clock without a register. A single figure
for every corner failed once a tree was later than the minimum input
delay: the inputs of `thn_apply_ovr` and `thn_cmp` failed hold at the slow
corner, and a larger figure would fail the outputs at the fast corner. The
port timing assumes that the parent balances its children's trees, which
no parent layout has checked yet.

In the crossings of the whole block (`make synth THN_CROSS_LIMIT=900`,
default build) no path below +900 ps runs from one leaf through a
parent into another leaf. The own logic of the parents takes up to
780 ps on a path into a leaf, from the wake timer of `thn_pm` through
`thn_top` and `thn_drift` into `thn_drift_nudge` (+672.4 ps), and 344 ps
from the commit of `thn_gate` through `thn_top` and `thn_apply` into the
codes of a `thn_apply_lane` (+659.2 ps). Such a crossing is timed only in
the parent's layout, against its children's timing models, and in the
whole-block synthesis.

The register bridge bounds every path from a register of one clock to a
register of the other to one period of the receiving clock (1,739 ps into
the core, 5,000 ps into the APB half), without clock latency and without
a hold check. These are the 49 command bits and the request into the core
and the 33 response bits and the acknowledge into the APB half, which the
four-phase handshake needs settled within about two receiving periods,
and in `thn_top` the core reset into the APB half's synchronizer. The
clocks are not grouped as asynchronous, because OpenSTA then leaves these
paths unconstrained. A path from a port of one clock into the other is a
reset level taken in by a synchronizer and is not timed. `make synth`
lists every bridge endpoint with its requirement. In `thn_regs` the 84
endpoints keep at least +1,560.7 ps into the core and +4,822.5 ps into
the APB half.

The 256x256 SRAM of `thn_fsp` blocks M1 to M4 and has its 524 pins on
every M4 track of one 84 um edge. The macro placer put it 2 um from the
left die edge, where the ports are on M4 and cannot pass it.
`syn/place_fsp.tcl` places it instead in the lower left corner with its
pins facing the core, so that every cell is on one side of it, and the
ports are kept off the die edges behind it. 6 um on either side of it are
kept free of cells and power stripes for the pin wires.

`syn/report.py` prints one row per laid-out partition from the flow's
final report and router violation report, and takes routed nets, slack
and clock tree latency at each corner from the final database, because the
flow reports slack only at the worst corner. It fails on a missing report,
an unparsed line, an open net, a violation, a negative slack or a macro
without a timing model. A parent is timed with the models that its
children's layouts wrote for each corner. With `--parent <parent>` it
reports the children that the parent's layout built under the parent's
build root, whose folders the flow names after the parent.

| Partition | Cells | um2 | Utilization | Routed nets | DRC | Setup WC | Hold WC | Setup BC | Hold BC | Tree WC | Tree BC |
|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|---:|
| `thn_eye_pin` | 828 | 97.0 | 46% | 777 of 777 | 0 | +988.1 ps | +94.5 ps | +1,211.3 ps | +25.8 ps | 88 to 110 ps | 44 to 52 ps |
| `thn_apply_ovr` | 3,970 | 788.0 | 51% | 4,322 of 4,322 | 0 | +446.8 ps | +19.9 ps | +537.0 ps | +20.9 ps | 139 to 173 ps | 70 to 88 ps |
| `thn_apply_lane` | 20,460 | 2,440.0 | 43% | 20,255 of 20,255 | 0 | +10.3 ps | +50.7 ps | +368.5 ps | +25.5 ps | 166 to 212 ps | 93 to 121 ps |
| `thn_eye_ctrl` | 5,531 | 654.0 | 44% | 5,719 of 5,719 | 0 | +693.1 ps | +85.2 ps | +908.2 ps | +22.0 ps | 128 to 155 ps | 65 to 78 ps |
| `thn_gate` | 8,333 | 780.0 | 9% | 7,257 of 7,257 | 0 | +500.5 ps | +90.1 ps | +798.4 ps | +32.2 ps | 113 to 144 ps | 64 to 78 ps |
| `thn_lvl` | 13,712 | 1,486.0 | 17% | 12,583 of 12,583 | 0 | +445.3 ps | +91.5 ps | +761.9 ps | +31.9 ps | 124 to 160 ps | 71 to 90 ps |
| `thn_fsp` (with the 256x256 SRAM) | 15,910 | 4,565.0 | 26% | 15,782 of 15,782 | 0 | +200.1 ps | +66.6 ps | +408.8 ps | +25.2 ps | 179 to 296 ps | 112 to 178 ps |
| `thn_regs` | 21,145 | 2,499.0 | 23% | 21,809 of 21,809 | 0 | +171.9 ps | +39.3 ps | +459.5 ps | +29.2 ps | 90 to 263 ps | 56 to 150 ps |

Each row was measured with `make pnr THN_UNIT=<partition> BUILD_ROOT=<dir>`
and then `syn/report.py --build-root <dir> <partition>`. The
`thn_eye_pin` row was taken before the pin took over its edge scanner, and
`thn_gate` and `thn_lvl` are now laid out with `thn_top`, and
`thn_eye_ctrl` with `thn_eye`. The rows of `thn_regs`, `thn_fsp`,
`thn_apply_ovr` and `thn_apply_lane` were taken on the present RTL under the present
constraints, the last two as children of `thn_apply`
(`make pnr THN_UNIT=thn_apply THN_MACROS=1`, then `syn/report.py --parent
thn_apply`). `thn_apply_lane` keeps only +10.3 ps of setup slack at the
slow corner, where its synthesis kept +160.0 ps. The other three were
taken on earlier RTL under the former port budget (a fifth of the period
in and out, a minimum input delay of 5%, no driving cell or load) and
with the bridge untimed. In `thn_gate` and `thn_lvl` the search profile has since
gained its fine-pass field, which adds 12 unused input ports to each and
no logic, and they were not laid out again. `thn_eye_ctrl` has changed
since (the fine pass count, the wider spans and the lane choice) and was
not laid out again. Every layout in the table met hold at both corners.

## Gate-level simulation

`make gls` checks the netlist of the whole block from `make synth`: a reset
from X in Icarus and `top_smoke` in Verilator. With `GLS_UNITS` it runs
`top_smoke` on the RTL instead, with the flat netlist of each named module
in place of its RTL at every instance and the RTL below it left out.
`GLS_PARENTS` does the same with the netlist of a parent's own logic
(`THN_MACROS=1`), whose children stay RTL. Each named module is first
synthesized by `make synth` into a build root of its own,
`<BUILD_ROOT>_<module>` or `<BUILD_ROOT>_<parent>_own`, unless its netlist
is already there.

- A netlist keeps no parameters, so only the default build can take it,
  and a module with several instances (`thn_patgen_lane`, `thn_apply_lane`,
  `thn_eye_pin`) takes one netlist at all of them. Every replaced module
  has the default build's values as its own defaults.
- The cell models are the platform's without their specify blocks, and
  the SRAMs are the models in `dv/gls/`. Verilator has no X and starts
  every flop at a random value, so the reset from X is checked only in
  Icarus. Verilator takes the flop primitive of the models as a blocking
  update, which lets a value pass two flops in one edge, so its builds
  replace the primitive with a nonblocking process.
- A net of the coverage probe that lies inside a netlist is tied to zero.
  It feeds only the covergroups, and the testbench has no bind statement.
- `top_smoke` runs on its seed from `make test` with a watchdog of
  300,000 cycles (`GLS_WATCHDOG`), about three times the test's length,
  and a wall-clock limit of four hours (`GLS_TIME_LIMIT` in seconds). The
  testbench prints and flushes the cycle and the test phase every 10,000
  cycles. The `thn_cmp` build of run 4 below, given a watchdog of 15,000
  cycles, stopped there with TEST FAILED.

Every partition below was synthesized flat by `make gls` (cells from its
`synth_stat.txt`), on a machine shared with layouts and other builds, on
the tree before the present rules for a core reset, PHY-update batching
and the done outputs of `thn_fsp`. Of the modules below, `thn_fsp` and
`thn_apply_lane` have changed since and were not run again as netlists.

| Run | Netlists in place | Cells | `top_smoke` | Time | Command |
|---|---|---:|---|---|---|
| 1 | `thn_cmp`, `thn_regs`, `thn_lvl`, `thn_gate`, `thn_patgen_lane` | 71,244 | not run: the build stopped on the parameter overrides of the RTL parents, which the netlists do not have. The script now waives that warning, as the whole-block run does | 9 min to the error | `make gls GLS_UNITS="thn_cmp thn_regs thn_lvl thn_gate thn_patgen_lane"` |
| 2 | the 13 modules whose RTL is not changing: `thn_cmp`, `thn_regs`, `thn_fsp`, `thn_lvl`, `thn_gate`, `thn_patgen_lane`, `thn_apply_res`, `thn_apply_lane`, `thn_apply_ovr`, `thn_eye_span`, `thn_eye_center`, `thn_eye_ctrl`, `thn_pm` | 164,975 | not run: Verilator was killed by the kernel at 6.4 GB of memory, with the machine out of memory, before it wrote any C++ | 19 min | `make gls GLS_UNITS="thn_cmp thn_regs thn_fsp thn_lvl thn_gate thn_patgen_lane thn_apply_res thn_apply_lane thn_apply_ovr thn_eye_span thn_eye_center thn_eye_ctrl thn_pm"` |
| 3 | `thn_cmp` | 27,072 | failed, traced to the flop models: the first read eye ended with RD_TIMEOUT (ERR_INFO 0x601) where the reference passed, and the compare counted 3 errors per pin where the reference counted 873 to 1,062. Verilator ran the flop primitive of the cell models as a blocking update, and a three-flop chain of `DFFHQx4_ASAP7_75t_R` alone passed each new value through in one edge (20 of 35 cycles wrong, none with nonblocking flops). The flops are now nonblocking processes in the Verilator builds | build 7.4 min, run 3.4 min to cycle 31,971 | `make gls GLS_UNITS=thn_cmp` |
| 4 | `thn_cmp`, with the flop models fixed | 27,072 | passed: 91,301 cycles and 194,091 checks with no error, the same counts as the RTL in `make test TESTS=top_smoke` (21 s) | build 4.5 min, run 3.1 min | `make gls GLS_UNITS=thn_cmp` |
| 5 | `thn_regs`, `thn_lvl`, `thn_gate`, `thn_patgen_lane`, `thn_apply_ovr`, `thn_eye_ctrl`, `thn_pm` | 51,347 | passed, same counts | build 6.5 min (2.1 GB), run 3.7 min | `make gls GLS_UNITS="thn_regs thn_lvl thn_gate thn_patgen_lane thn_apply_ovr thn_eye_ctrl thn_pm"` |
| 6 | `thn_fsp`, `thn_apply_res`, `thn_apply_lane`, `thn_eye_span`, `thn_eye_center` | 86,556 | passed, same counts | build 10.9 min (3.5 GB), run 4.0 min | `make gls GLS_UNITS="thn_fsp thn_apply_res thn_apply_lane thn_eye_span thn_eye_center"` |

The netlists by partition, each from `make synth THN_UNIT=<module>`
(`THN_MACROS=1` for the own logic of `thn_patgen`):

| Module | Cells | Run as a netlist |
|---|---:|---|
| `thn_cmp` | 27,072 | run 3 failed on the flop models, run 4 passed |
| `thn_regs` | 16,545 | run 5 passed |
| `thn_fsp` (with the 256x256 SRAM) | 13,465 | run 6 passed |
| `thn_lvl` | 12,760 | run 5 passed |
| `thn_gate` | 7,058 | run 5 passed |
| `thn_patgen_lane` (one for all 8) | 7,809 | run 5 passed |
| `thn_apply_res` | 14,971 | run 6 passed |
| `thn_apply_lane` (one for all 8) | 16,775 | run 6 passed |
| `thn_apply_ovr` | 1,807 | run 5 passed |
| `thn_eye_span` | 19,927 | run 6 passed |
| `thn_eye_center` | 21,418 | run 6 passed |
| `thn_eye_ctrl` | 5,001 | run 5 passed |
| `thn_pm` | 367 | run 5 passed |
| `thn_apply_row` | 15,900 | not run |
| `thn_drift_filter` | 33,847 | not run |
| `thn_drift_osc` | 25,621 | not run |
| `thn_drift_queue` | 6,108 | not run |
| `thn_patgen`, own logic (`THN_MACROS=1`) | 696 | not run |
| `thn_seq`, `thn_eye_pin`, `thn_drift`, `thn_apply`, `thn_eye` and `thn_top` (own logic) | | not synthesized for this, because their RTL is being changed or, for `thn_eye` and `thn_top`, was not reached |

## Known issues

Every failing test is listed with its reason in `dv/known_issues.list`.
It is run and reported by `make test` and does not fail it. A planted
test bug that survives fails `make mutants` unless it is proved
equivalent or is one of the two waived rows.

Targets missed (each after two attempts, with its best figure):
- `.ci/run` takes longer than about 30 minutes on this machine. The
  planted test bugs share one testbench build per testbench and the drift
  rows run on the fastest drift test, but the last full run took about
  3,630 s on a machine loaded by a layout and two whole-block
  syntheses (see Measured results), and no run on an idle machine has
  been timed since (the best full run, 1,520 s, was before the wider eye
  search and the new tests).
- The faster-ramp tests `top_track_remeasure`, `top_track_remeasure_min`
  and `top_track_ui_cross_min` miss (3.04, 3.76 and 3.46 fine steps), on
  ramps four to five times faster than the specification's. A code that
  the loop has left behind gets one step per window at most, and none
  during a re-measure. `top_track_ui_cross` passes (1.89).

- `thn_drift_nudge` synthesizes to 31,946 cells (+523.3 ps) against at
  most 31,000, after two attempts (`make synth THN_UNIT=thn_drift_nudge`).
  The first, which shares one debt-forming path walked over the lanes,
  took it from 123,886 to 34,347 cells. The second formed the placement
  sum once per lane slot in that path, and a Yosys sequential equivalence
  check found it equal to the first at both shipped parameter sets. About
  200 cells per code remain (the debt, the outstanding step and its stage,
  the hold, and the step up, none and down formed ahead of the late
  oscillator gain).
- The layout sign-off (`make pnr`) is missed. Of the leaves of the
  present tree, `thn_regs`, `thn_fsp`, `thn_apply_ovr` and
  `thn_apply_lane` are laid out to the end on the present RTL and
  constraints, `thn_eye_pin` on earlier RTL, and no parent has been laid
  out to the end (see Layout below). The own logic of `thn_apply` has
  40,513 cells in synthesis, over the 40,000 of a leaf.
- `top_smoke` has not run to its end on the whole-block netlist after two
  attempts. Of the partition netlists, 13 modules have been run in place
  of their RTL, and `top_smoke` passed with each of them, but two of
  them (`thn_fsp`, `thn_apply_lane`) have changed since (see Gate-level simulation and the gate-level bullets
  under Other limits).

No release is named, because the layout of every partition and the
gate-level `top_smoke` are release criteria that are not met.

Design limits:
- After a core reset or a restore, a low-power request that is still high
  holds nothing back, so an oscillator round or a START can borrow the
  bus while the DRAM is in self-refresh.
- A retrain whose take cycle is the cycle after a low-power request is
  taken is forgotten, and its held code raises no second retrain event.
  A handshake that keeps the retrain request until it is taken would fix
  this and the START and RESUME case below.
- A core reset that cuts a search step cannot run its exit sub-sequence,
  nor the rest of a cut re-measure sub-sequence, because their place in
  the table is sequencer state. The DRAM is left in its training mode, RDC
  pattern or trial write Vref when the kept bus is released, and STATUS
  and ERR_INFO, reset with the core, do not say which run was cut, so
  firmware must bring the DRAM back from its own knowledge of the table.
  Keeping the exit entry in the live domain and running it on the kept
  bus was judged too large for this change.
- A core reset forgets an oscillator step that a window had applied to
  some of its 18 codes only, while the kept baseline does not move. The
  next count owes the step again, so the codes that had moved end one
  step ahead of the oscillator's account, and every such reset can add
  one more. The nudge does not remove a single step.
- The live flops are held through a core reset and are not on the
  always-on supply, so a power-up of the core supply must come with the
  always-on reset or after a collapse save (see Clocks and resets).
- An abort wakes a sleeping sequencer for one cycle but does not clear a
  wait in progress. The wait after a frame and a WAIT entry carry DRAM
  timing, so the wait runs to its end with the sequencer clock closed, and
  the specification says so under Aborts and errors. A set-point switch
  during a WAIT entry is therefore acknowledged only after the rest of the
  wait (up to 65,535 cycles) and the exit sub-sequence; its 200-cycle
  limit counts from the acknowledge.
- An oscillator round keeps the sequencer clock open for 65 of 161
  cycles in the unit testbench (45 of 111 at one rank), against about 60
  in the plan's budget. The sequencer stages the next CMD or MRR entry
  while the one before it runs and drops the frame and value pulses
  without a clock edge. The staging had been taken out once, when
  `top_stress_all` read wrong data after a firmware abort. That failure
  was traced to the stress test's controller model, which kept reading
  lanes that the abort's reload had moved, and a second such fault, after
  the reload that follows a failed step, was found on seed 104 and fixed
  in the testbench. A re-measure of both ranks keeps the clock open for
  575 of 1,596 cycles in the unit testbench.
- A retrain asked for in the cycle in which a firmware START or RESUME
  reaches the sequencer, or in the cycle after it, is forgotten: the
  sequence runs, no retrain follows, and RETRAIN stays set until firmware
  clears it. A retrain asked for two or more cycles after the START waits
  and runs after the sequence, and a re-measure request is kept in every
  case. The specification gives these outcomes under Requests that arrive
  together. No top-level test lines the two up to the cycle yet; the
  outcomes were seen in simulation with internal probes.
- A lane filter (in-band tracking without per-bit deskew, which no shipped
  build uses) moved a code away from its center in 801 of 52,983 steps of
  the jitter case of `drift_unit_lane`. No code got more than 1.5 fine
  steps from its center.
- A DQO step that a controller-update window drops a second time, while
  the re-measure that its first drop asked for waits for its grant, is
  handed to the nudge as a debt of one. That re-measure's walk then
  replaces the debt with one formed from the re-measured offset, and with
  the nudge distance of 1 an offset of 1.5 steps gives none, so the step
  is lost. The code can then lag by about 2.9 fine steps until a periodic
  re-measure finds it 2 or more steps from its center. This was found by
  review, and no test reaches this order of events.
- A search unit's failing-pin output is meaningful only with its step-done
  output. `thn_lvl` shows the previous failure's slot while a later step
  runs, which the sequencer never reads (found while proving M045
  equivalent).

Layout:
- `thn_lvl` and `thn_eye_ctrl` are laid out to the end on earlier RTL.
  `thn_eye_pin` was laid out before it took over the edge scanner of its
  pin, and `thn_gate` before it joined `thn_top` (see Partition).
- `thn_fsp` is laid out to the end on the present RTL and constraints
  (the table above), with the SRAM in the lower left corner and the ports
  kept off the die edges behind it (`syn/place_fsp.tcl`). Detailed
  routing left 4,170 violations after its first pass and none at its
  end. Earlier runs with the SRAM where the macro placer put it, and in
  the middle of the bottom edge, were stopped with thousands of
  violations, and the second of them failed hold at the fast corner on
  `o_row_load_data` through a clock branch that crossed the SRAM. The run
  before the present one routed every net with no violation but failed
  setup by 374.9 ps at the slow corner on two paths from the port
  `i_aon_rst_n` to `o_save_done` and `o_ret_save_done`. Synthesis does not
  time the reset ports, so it had not shown them. The store now gives
  both dones from its registers, and `thn_top` masks them with its
  always-on reset.
- `thn_regs` is laid out to the end on the present RTL and constraints
  (the table above, with the register bridge timed). A first run under the
  first composing budget (40% in, 70% out, minimum delays 2% of each
  clock's period) routed every net with no violation but failed hold at
  the fast corner by 3.7 ps on its APB read-data outputs, which that
  budget gave a 100 ps hold requirement. The minimum delays are now 35 ps
  on both clocks and hold is repaired with 10 ps to spare.
- The layout of the parent `thn_apply` (`make pnr THN_UNIT=thn_apply
  THN_MACROS=1`) laid out its children (the table above), and its own
  logic (40,520 cells and the nine children on a 526 um square die)
  passed floorplan, power grid and global placement. Detailed placement
  then left 14 port and repeater buffers without a legal site beside the
  children. The same step alone, run again on that placement with a
  maximum displacement of 300 um by 60 um, placed every cell in 45
  minutes, and `syn/config.mk` now gives parents that displacement. A
  whole run from a clean copy of the tree with that setting (the RTL of
  `thn_apply` has not changed since) placed every cell in detailed
  placement (1 h 49 min on a loaded machine) and built the clock tree.
  The timing repair after the tree then started from 5,626 endpoints
  failing setup at the slow corner, the worst at the output
  `o_live_rd_left[45]` (-819.2 ps), and the run was ended before the
  repair finished. Routing of the parent has not run, so no parent has
  been laid out to the end. On every run of a parent the flow writes its
  children's abstracts again (its rule for a `_typ.lib` that is never
  written under `CORNERS`), which makes the parent start again from its
  floorplan. The first runs showed three faults of the flow in the step
  where a parent reads its children, now fixed:
  the flow's synthesis of the parent stopped on the parameters that the
  parent passes to its children, so `make pnr` now synthesizes the own
  logic with the children as black boxes first; the power ring of the
  platform's grid for blocks needs 2 um between core and die; and the
  flow's abstract of a child blocks M7 over the whole child for a few
  short M7 wires, which covered the M6 power pins. A parent now reads a
  view of each child with the real shapes above its power pins
  (`syn/child_view.tcl`) and reaches them from M7 stripes
  (`syn/pdn_parent.tcl`). A child that is itself a parent (under
  `thn_top`) has its power pins on M7 and would need M8 stripes, which
  has not been tried. An earlier layout of the parent `thn_drift` was
  stopped in the first detailed routing pass of its child
  `thn_drift_filter` (4,640 violations at 90% of the pass).
- `thn_eye_span`, `thn_patgen_lane` and `thn_seq`
  have not been laid out, and `thn_cmp` has not been laid out
  under the present port constraints. Its earlier run under a single
  90 ps figure needed 3,224 hold buffers at the read-data inputs.
  `thn_apply_row` (8,866 ports at 3%) spent over two hours in placement in
  its last run as a child and did not finish. It is now laid out with
  `thn_apply`.
- `thn_seq`, `thn_lvl`, `thn_eye_ctrl`, `thn_drift_osc` and
  `thn_drift_queue` have paths from their inputs to their outputs without
  a register and are now laid out with their parents (see Partition), so
  those paths are timed only in a parent's layout and in the whole-block
  synthesis. The own logic of `thn_drift` (+0.8 ps), `thn_drift_nudge`
  (+13.6 ps), the own logic of `thn_eye` (+70.2 ps) and
  `thn_patgen_lane` (+102.3 ps) meet their ports by less than the 300 ps
  that placement takes.
- The partition tree holds for the default build only. A child is laid out
  with its default parameters, and in the minimal build `thn_eye` sizes
  `thn_eye_span` by lanes and its pins have no edge scanner.

Other limits:
- A controller may keep `i_trn_gnt` high for some cycles after
  `o_trn_req` falls. The controller model does so only in
  `top_grant_linger` and `top_stress_all_linger` (and their minimal
  builds); every other test drops the grant with the request. One run of
  every top-level test with the grant kept 0 to 2 cycles at random
  (`+grant_linger_max=2`) found a controller update acknowledged before
  the release cycle, now fixed, and three faults of the tests themselves,
  which are not fixed. `top_track_drift` takes
  the cycle in which the request falls as the release cycle for its
  check of the first oscillator round. `top_lp_take_retrain` measures the
  length of the read sub-sequence once and reuses it, though the grant
  delay changes from run to run. `top_stress_chain` can start a core
  reset while a round that it has just enabled holds the bus request,
  and then expects STATUS to read 0 where the kept bus makes it busy. The
  last one can also show on another seed without a lingering grant.
- No top-level test places an always-on reset in the cycle of a save's
  done, so the mask of the save dones in `thn_top` is checked only by the
  unit testbench of `thn_fsp`, which applies the same mask itself. The
  top-level reset tests pass with the mask removed.
- The reference model takes a TRACK_CFG write as in use once the bus has
  been quiet for 4 cycles after it, and accepts either outcome for an
  oscillator step that would start before that. Its paths for a step
  made or not made in those cycles after a disable have not run in any
  test, and TRACK_CFG writes of `top_lp_take_*`, the batching tests and
  the register test do not inform it (none of them follows the
  oscillators).
- Under a kept bus after a core reset, the rules that a sub-sequence
  request waits, a retrain is ignored and no PHY update is requested
  cannot be reached at the ports, because the core reset clears the
  tracking settings, and settings written later take effect only when
  STATUS.busy falls. `top_keep_bus` checks them only in that trivial form.
- Coverage misses that a test could reach: the `return` arms of
  `thn_patgen_lane` and of the margin clamp of `thn_eye_center`, which
  Verilator 5.052 never counts although tests reach several of them.
  `seq_unit` reaches a read timeout of 0 and a read timeout while
  draining, and `drift_unit` the saturation of the round timer of
  `thn_drift` and of a nudge debt at +31 and -31, each seen in the
  coverage of its own test and not yet in a merged run. Whether the vote
  saturation of `thn_cmp` and one line of `thn_fsp` can be reached has not
  been decided. The unhit covergroup bins are listed with their reasons in
  `dv/coverage/unhit_bins`.
- The proofs of the register bridge, the switch bound and the sequencer
  are bounded, not full (see `doc/formal.rst`). The bridge is proved only
  with the core clock at least as fast as the APB clock, as the
  specification's clocks are. With a faster APB clock a core reset during
  an access can leave its request in the core's synchronizer after the
  APB side has completed it with PSLVERR, and the core then takes an
  access twice. `regs_unit` runs one of its ratios with the APB clock
  faster than the core clock.
- The sequencer's proof assumes that a search unit never raises a point
  request in the cycle in which it reports the step done or asks for a
  Vref set. Each search unit now asserts the rule, and `make formal`
  proves it for `thn_lvl` and `thn_gate` by induction. For `thn_eye` the
  proof is bounded to 24 cycles (421 s alone on this machine), because its
  induction does not close from the ports.
- The default build of the whole block (`make synth`, units kept) has
  +268.2 ps on its worst path, to `o_clk_en[0]`, which is under the
  300 ps margin (see Synthesis and layout partition).
- The lane choice of the eye search without per-bit deskew needs its
  compare trees to settle before the next measuring pass. Every scan has
  at least 4 points, which gives them the time, and a simulation
  assertion checks it, but no proof does.
- A code becomes held six cycles after the nudge walk takes its lane. A
  step of that code dropped in the cycles before still asks for a
  re-measure.
- `top_scan_mode_train` checks the clock enables under scan mode against
  the same read eye run without scan mode, cycle for cycle, and against
  the rules the specification states for idle and WAIT cycles. The
  specification gives no per-cycle rule for the enables of the pattern,
  compare and search units, so those are checked only by that equality.
- A drain after an abort counts the read timeout from its own start, not
  from the last read request, so an abort while a point waits for its
  result can hold the drain for up to about twice the read timeout after
  the last read. The specification allows once. The sequencer unit test
  checks only the lower bound.
- A SAVE or a collapse save that an always-on reset meets is written
  again after the reset, so a switch that waits for such a SAVE can take
  longer than its 200-cycle limit. An always-on reset that meets a
  switch's acknowledge or a restore lets the handshake end and leaves
  FSP 0 live with no valid bit, and the live codes and configuration are
  undefined until the next training.
- An abort or a switch that lands in a CMD, MRR or WAIT entry of a
  firmware sequence ends it without an exit sub-sequence, as the
  specification says, so a training mode set by an entry ahead of the
  search step is left on in the DRAM when the bus is released. RESUME
  runs that entry again. Only the re-measure sub-sequence, which the
  block starts itself, runs on to its END after an abort.
- The reset check from X (`make gls`) passed on the default netlist of
  the RTL before the nudge's sum change (694,875 cells, units kept). Its 4,000
  port checks over 200 cycles found no unknown control output, and 1,152
  bits of the data buses, which have no reset, were unknown. It took
  242 s, 140 s of it for the Icarus compile, which peaked at about 7.3 GB.
- `top_smoke` has not been run to its end on the whole-block netlist.
  `make gls` merges the units whose netlists are the same (559,967 cells
  remain in 45 units), writes each unit to a file of its own and builds
  it alone as a Verilator library, children first and two at a time,
  with the C++ compiled without optimization. On the default netlist of
  the RTL before the nudge's sum change all 45 libraries were built in 63 minutes on a shared
  machine (6,906 s of unit builds). `thn_drift_nudge` (114,385 cells)
  was the longest at 1,244 s and the largest at 3.4 GB, and no other
  unit passed 1.3 GB. The testbench then built in 182 s (0.7 GB) and
  linked against the libraries, but `top_smoke` had printed nothing
  after 453 s of run time (282 s of CPU) and was stopped, so it has
  neither passed nor failed. A second run of the same build was stopped
  after 33 minutes (26 minutes of CPU), again with nothing in its log.
  Those runs predate the progress line, which is now flushed every 10,000
  cycles, and the watchdog and time limit of `make gls`. They also ran
  the flop models with the blocking update that failed the `thn_cmp` run,
  so they could not have passed. The whole-block run has not been
  repeated with the fixed models.
- Of the partition netlists, 13 modules passed `top_smoke` in place of
  their RTL, in three groups, on the RTL of that time (`thn_fsp` and
  `thn_apply_lane` have changed since). `thn_apply_row`,
  `thn_drift_filter`, `thn_drift_osc`, `thn_drift_queue` and the own logic
  of `thn_patgen` are synthesized but have not been run, and
  `thn_seq`, `thn_eye_pin` and the own logic of `thn_drift`, `thn_apply`,
  `thn_eye` and `thn_top` have not been synthesized or run as netlists. A
  build of the 13 unchanging modules together needed 6.4 GB in Verilator
  and was killed, so they were run in smaller groups.
