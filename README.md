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
  pin, two-region flags, lone-failure re-measure, center and margin.
- Pattern generator (RDC, PRBS7/15/23/31, address, walking, fixed, DBI and
  data mask) and a pipelined per-pin compare with majority vote, 1,152 bits
  per cycle.
- Drift tracking: in-band early/late loop filters with hysteresis per read
  pin and rank, interval-oscillator rounds through the mode-register path
  with per-set-point baselines, guard-band re-measures of the read windows,
  and the retrain interrupt and sub-sequence.
- Live codes for both ranks with a registered trial override, one-cycle
  commit, pending steps batched into PHY-update windows of one fine step,
  and the PHY-update and controller-update handshakes.
- Four set points in a single-port set-point SRAM with an atomic SAVE
  (spare bank per set point), a switch that writes the old set point back
  and loads the new one within 200 cycles of the grant, and a retention copy
  with configuration and lock for power collapse, restored bit-exact.
- Clock gating of the sequencer, pattern, compare and search units, the
  low-power handshake, and tracking that continues with the APB clock
  stopped.

Three parameters trim the build: `NUM_RANKS`, `PER_BIT_DESKEW` and
`INBAND_TRACKING`. The shipped builds are the default (`rtl/thn.f`, two
ranks, per-bit deskew, in-band tracking) and the minimal build
(`rtl/thn_min.f`, one rank, per-lane codes, oscillator tracking only).

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and minimal builds |
| `make test` | every self-checking unit and top-level test in `dv/tests.list` |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and undriven or multiply driven nets |
| `make formal` | the SymbiYosys proofs of `thn_apply` |
| `make mutants` | each planted test bug of `dv/mutants/mutants.tsv` on a copy of the tree, against its unit test |
| `make mutant-proofs` | the eqy proofs of the planted test bugs marked equivalent (outside CI) |
| `make model` | the Murphi handshake models (needs the `rumur` package, outside CI) |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI), see Synthesis and layout partition |

The test command is `make test`. CI runs `.ci/run`, which checks the tools
and runs `make lint`, `make elab`, `make test`, `make formal` and
`make mutants`. A test listed in `dv/known_issues.list` is run and
reported, and its failure does not fail `make test`.

## Measured results

Figures come from the runs named beside them. Targets are the
specification's.

| Result | Figure | Target | Measured by |
|---|---|---|---|
| Tests | 114 of 120 passed in the last full run (28 unit, 92 top-level on both builds). One of the six failures, `top_fsp_retrain_abort_min`, came from the test's expected codes and passes since its fix, run on its own. The five others are listed under Known issues | every test passes | `make test` |
| Training one set point from reset (CA training, WCK leveling, gate, read latency, read eye, write eye, all lanes, default profiles) | 99,122 core cycles on the default build (both ranks), 49,744 on the minimal build | at most 1,500,000 | `top_train_all`, `top_train_all_min` |
| Switch to a trained set point, grant to last code in place, every code port compared | 69 cycles on the default build, 37 on the minimal build | at most 200 | `top_fsp_switch_all_codes`, `top_fsp_switch_all_codes_min` |
| Applied read center against the true center, 5,000,000 cycles, ramp of one fine step per 20,000 cycles, jitter up to 3 fine steps | maximum error 2.15 fine steps on the default build (9,210,816 checks), 3.50 on the minimal build (4,521,240 checks), no read data error | within 2 fine steps | `top_track_drift`, `top_track_drift_min` |
| Clock enables low in steady traffic with tracking, same run (thn_seq, thn_patgen, thn_cmp, thn_eye) | default build 96.34%, 98.41%, 98.11%, 98.41%. Minimal build 97.60%, 99.11%, 98.83%, 99.11% | at least 97% each | `top_track_drift`, `top_track_drift_min` |
| Lint | clean on both builds, waivers with reasons in `rtl/lint/` | clean | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net on either build | none | `make elab` |
| Update rules of thn_apply | full proof by k-induction (depth 4) at one rank with two tracked pins | proved | `make formal` |
| Handshake models | no error, 749,304 states (message model) and 4,361 states (pipeline model) | no error | `make model` |
| Planted test bugs | 36 rows: 28 killed, 5 proved equivalent by eqy, 2 waived with reasons, 1 surviving (listed under Known issues) | every one killed or proved, at most two waived | `make mutants`, `make mutant-proofs` |
| CI run on a clean clone | 44 minutes (lint 44 s, elab 90 s, test 1,137 s, formal 72 s, mutants 1,310 s), on a machine shared with other jobs | about 30 minutes | `.ci/run` |

## Synthesis and layout partition

Synthesis runs the OpenROAD flow on ASAP7 with the SRAM macros in place.
The top is synthesized with every module above the platform's keep size
left in place, so the report gives cells and area per unit. Setup slack is
taken at the slow corner before placement, with ideal clocks and no wire
load, on data paths only (the reset nets are not yet buffered). The
figures below were taken on the RTL before the last changes to `thn_seq`
(MRR capture and clock gating), `thn_drift` and the split of
`thn_regs_core`, `thn_eye_ctrl` and `thn_patgen`, and have not been rerun
since.

| Unit | Default cells | Default um2 | Minimal cells | Minimal um2 |
|---|---:|---:|---:|---:|
| `thn_apply` | 164,859 | 21,134 | 69,015 | 8,604 |
| `thn_eye` | 126,384 | 16,829 | 100,737 | 13,239 |
| `thn_drift` | 59,641 | 7,266 | 10,844 | 1,421 |
| `thn_patgen` | 54,331 | 6,967 | 55,910 | 7,151 |
| `thn_cmp` | 27,143 | 3,923 | 27,143 | 3,923 |
| `thn_regs` (core half) | 15,363 | 1,997 | 15,466 | 2,012 |
| `thn_fsp` (with the 256x256 SRAM, 2,752 um2) | 13,463 | 4,350 | 13,126 | 4,326 |
| `thn_lvl` | 13,283 | 1,549 | 13,201 | 1,543 |
| `thn_gate` | 13,079 | 1,549 | 13,180 | 1,565 |
| `thn_seq` submodules (with two 128x64 SRAMs, 688 um2) | 6,082 | 1,472 | 5,919 | 1,454 |
| top level with `thn_pm`, `thn_seq`, `thn_regs_apb` | 4,017 | 456 | 4,381 | 501 |
| Total | 497,645 | 67,492 | 328,922 | 45,738 |

Kept modules also stop constants and unused outputs at their ports, so the
counts above are upper bounds. Synthesized flat, `thn_eye` has 111,527
cells (15,496 um2) in the default build and 61,054 cells (8,626 um2) in the
minimal build, and `thn_cmp` has 27,072 cells (3,923 um2). After its split,
`thn_patgen` has 55,482 cells (7,116 um2) flat, one `thn_patgen_lane` on
its own has 7,809 cells (1,009 um2), and `thn_patgen` with its lanes as
black boxes has 689 cells (88 um2).

| Netlist | Worst setup slack, core clock | Worst setup slack, APB clock | Measured by |
|---|---|---|---|
| `thn_top`, default, units kept | -973.5 ps | +3,796.5 ps | `make synth` |
| `thn_top`, minimal, units kept | -1,154.3 ps | +3,764.4 ps | `make synth THN_BUILD=min` |
| `thn_eye` whole, flat | +795.7 ps (+934.8 ps register to register) | no APB clock | `make synth THN_UNIT=thn_eye` |
| `thn_eye` whole, minimal, flat | +855.2 ps | no APB clock | `make synth THN_UNIT=thn_eye THN_BUILD=min` |
| `thn_cmp` partition, flat | +1,030.2 ps (+1,145.1 ps register to register) | no APB clock | `make synth THN_UNIT=thn_cmp` |
| `thn_patgen_lane` partition, flat | +515.8 ps (+789.1 ps register to register) | no APB clock | `make synth THN_UNIT=thn_patgen_lane` |
| `thn_patgen` without its lanes | +1,096.1 ps | no APB clock | `make synth THN_UNIT=thn_patgen SYNTH_BLACKBOXES=thn_patgen_lane`, then `syn/sta_synth.tcl` |
| `thn_patgen`, flat | +314.9 ps (+706.9 ps register to register) | no APB clock | `make synth THN_UNIT=thn_patgen` |
| `thn_drift_filter` partition, flat | +812.1 ps | no APB clock | `make synth THN_UNIT=thn_drift_filter` |

In the figures above, every endpoint of the top under 150 ps of slack
lies in `thn_eye`, on a path through a net that left `thn_eye_ctrl` and
fanned out to the 72 `thn_eye_pin` instances (216 to 578 loads) from a
single gate. A kept module is mapped without the load beyond its ports, so
these nets have no buffers in that netlist. The same logic synthesized
flat as the `thn_eye` partition is buffered and meets timing with 934.8 ps
to spare on 12 logic levels, so the top's negative figure comes from the
netlist and not from the logic depth. The tracker commands of
`thn_eye_ctrl` now leave it from registers and reach the nine pins of each
lane through a register of that lane. The top has not been resynthesized
since. Synthesized alone, `thn_eye_ctrl` drives each of its 84 output bits
toward the pins straight from a flop, with no path from an input, and has
+840.0 ps of slack. `thn_eye_pin` alone has +888.7 ps. The partition
figures are the ones to sign off before placement. Paths that grow after
placement keep at least 300 ps of margin here: the trial-code broadcast
(+1,319.4 ps), the code output registers (+1,293.2 ps) and the
sequence-table SRAM outputs (+1,452.7 ps) on the default top, and the
1,152-bit compare (+1,166.8 ps) in the `thn_cmp` partition.

Layout runs partition by partition from `syn/config.mk` and
`syn/constraint.sdc`, in the default build. `THN_UNIT` names the module.
The constraints create the core clock on `i_clk` and the APB clock on
`i_pclk` wherever the port exists, and give every port minimum and maximum
delays on its clock. We chose partitions by module over reduced sizes
because the minimal build still leaves `thn_eye` (61,054 cells flat) and
`thn_patgen` (55,910) past 40,000 cells, since their lane and pin counts
are package constants.

A module under 40,000 cells is a leaf and is laid out whole, with every
module below it. A larger module is a parent: its own logic and the nets
between its children are laid out around the children, which are laid out
first and placed as macros. A child with several instances is laid out
once and placed at every instance. The tree is two levels deep below
`thn_top`, so that each level can route over the one below it (leaves up
to M7, parents up to M8, `thn_top` up to M9).

| Parent | Children placed as macros | Laid out with the parent |
|---|---|---|
| `thn_top` | `thn_cmp`, `thn_regs`, `thn_fsp`, `thn_lvl`, `thn_gate`, `thn_seq`, `thn_eye`, `thn_apply`, `thn_drift`, `thn_patgen` | `thn_pm`, the two reset synchronizers |
| `thn_eye` | `thn_eye_pin` (72 instances), `thn_eye_span`, `thn_eye_center`, `thn_eye_ctrl` | `thn_eye_first`, the eight `thn_eye_tree` |
| `thn_apply` | `thn_apply_res`, `thn_apply_row`, `thn_apply_ovr`, `thn_apply_lane` (8 instances) | `thn_apply_ctrl`, `thn_apply_store` outside its lanes |
| `thn_drift` | `thn_drift_filter`, `thn_drift_osc`, `thn_drift_queue` | |
| `thn_patgen` | `thn_patgen_lane` (8 instances) | |

The children of each parent are listed in `syn/config.mk`. With
`THN_MACROS=1` the flow builds every child from `syn/block.mk`, which
reads the same config under the child's name, and then the parent. The
synthesis of a parent alone takes its children as black boxes and does not
lay them out, so its cell count is the parent's own logic. Its slack covers
only the paths that do not reach a child, because a black box has no
timing.

| Command | Result |
|---|---|
| `make synth THN_UNIT=<leaf> BUILD_ROOT=<dir>` | flat netlist of a leaf, slack printed, cells in `<dir>/reports/asap7/<leaf>_default/base/synth_stat.txt` |
| `make synth THN_UNIT=<parent> THN_MACROS=1 BUILD_ROOT=<dir>` | netlist of the parent's own logic, children as black boxes |
| `make pnr THN_UNIT=<leaf> BUILD_ROOT=<dir>` | layout of a leaf |
| `make pnr THN_UNIT=<parent> THN_MACROS=1 BUILD_ROOT=<dir>` | layout of every child, then of the parent (`THN_UNIT=thn_top` lays out the whole tree) |

The partitions measure as follows in the default build, at the slow corner
before placement as above. The own logic of `thn_apply` is taken from the
top with the units kept, because its lanes do not exist yet.

| Partition | Cells | um2 | Worst setup slack | Measured by |
|---|---:|---:|---:|---|
| `thn_cmp` | 27,072 | 3,923 | +1,030.2 ps | `make synth THN_UNIT=thn_cmp` |
| `thn_regs` | 15,616 | 2,042 | +993.2 ps | `make synth THN_UNIT=thn_regs` |
| `thn_fsp` (with the 256x256 SRAM) | 13,463 | 4,350 | +1,034.9 ps | `make synth THN_UNIT=thn_fsp` |
| `thn_lvl` | 12,850 | 1,514 | +779.6 ps | `make synth THN_UNIT=thn_lvl` |
| `thn_gate` | 7,124 | 798 | +745.5 ps | `make synth THN_UNIT=thn_gate` |
| `thn_seq` (with two 128x64 SRAMs) | 10,585 | 2,090 | +677.8 ps | `make synth THN_UNIT=thn_seq` |
| `thn_pm` (in `thn_top`) | 103 | 14 | +658.8 ps | `make synth THN_UNIT=thn_pm` |
| `thn_eye`, own logic | 11,342 | 1,151 | +1,341.1 ps | `make synth THN_UNIT=thn_eye THN_MACROS=1` |
| `thn_eye_span` | 19,927 | 3,112 | +889.3 ps | `make synth THN_UNIT=thn_eye_span` |
| `thn_eye_center` | 18,943 | 2,565 | +830.3 ps | `make synth THN_UNIT=thn_eye_center` |
| `thn_eye_ctrl` | 4,708 | | +840.0 ps | `make synth THN_UNIT=thn_eye_ctrl` |
| `thn_eye_pin` (one of 72) | 1,081 | | +888.7 ps | `make synth THN_UNIT=thn_eye_pin` |
| `thn_apply`, own logic | 8,415 and `thn_apply_store` outside its lanes | | | `make synth`, units kept |
| `thn_apply_res` | 14,971 | 1,723 | +788.3 ps | `make synth THN_UNIT=thn_apply_res` |
| `thn_apply_row` | 15,900 | 1,519 | +1,036.1 ps | `make synth THN_UNIT=thn_apply_row` |
| `thn_apply_ovr` | 1,807 | 621 | +1,293.2 ps | `make synth THN_UNIT=thn_apply_ovr` |
| `thn_drift`, own logic | 1,060 | 108 | +966.0 ps | `make synth THN_UNIT=thn_drift THN_MACROS=1` |
| `thn_drift_filter` | 33,847 | | +812.1 ps | `make synth THN_UNIT=thn_drift_filter` |
| `thn_drift_osc` | 17,569 | 2,273 | +786.7 ps | `make synth THN_UNIT=thn_drift_osc` |
| `thn_drift_queue` | 4,954 | 639 | +934.6 ps | `make synth THN_UNIT=thn_drift_queue` |

| `thn_apply_lane` (one of 8) | 16,941 | 2,146 | +793.7 ps | `make synth THN_UNIT=thn_apply_lane` |
| `thn_patgen`, own logic | 689 | 88 | | `make synth THN_UNIT=thn_patgen THN_MACROS=1` |
| `thn_patgen_lane` (one of 8) | 7,809 | 1,009 | +515.8 ps | `make synth THN_UNIT=thn_patgen_lane` |

`thn_apply_store` holds one `thn_apply_lane` per lane with the codes,
windows, tracking steps and code output registers of that lane in both
ranks. Synthesized flat, a lane has 16,941 cells (2,146 um2) and +793.7 ps
of worst slack (`make synth THN_UNIT=thn_apply_lane`), and 5,409 cells
(688 um2) with +685.5 ps in the minimal build (`THN_BUILD=min`). The store
keeps the commit and load decode, the OR of the lane requests, the
applied-step record and the CA codes, 830 cells (132 um2) with the lanes as
black boxes (`make synth THN_UNIT=thn_apply_store SYNTH_BLACKBOXES=thn_apply_lane`,
whose netlist the timing step cannot yet read).

The worst path of `thn_patgen` runs from the pattern field of `i_step`
through the decode in `thn_patgen` and the beat logic of a lane into its
write-data register (+314.9 ps flat, 21 cells). It crosses the lane
boundary, so it is timed whole only in the flat run. The lane partition
times its part behind the usual input delay, and its own worst path starts
at the seed (+515.8 ps). It cannot be registered without moving the
pattern change one cycle later at the ports. With the lanes as black boxes
the flow stops after Yosys, because OpenSTA cannot read the parameter
overrides written on the black-box instances. That figure was taken by
`syn/sta_synth.tcl` on the netlist with the overrides removed.

`thn_drift_filter` is 2,438 cells under the limit. Its worst path runs
combinationally from `i_enable` to `o_busy`, so it spends both port budgets.

A child is laid out on its own with its default parameters. Every parent
passes the defaults in the default build, but in the minimal build `thn_eye`
sizes `thn_eye_span` and `thn_eye_center` by lanes, so the tree holds for
the default build only. `thn_top` can cross a parent on M9 alone, and most
of its nets run in the channels between the macros.


## Known issues

Every failing test and open planted test bug is listed with its reason in
`dv/known_issues.list`. It is run and reported by `make test` and
`make mutants` and does not fail them.

Targets missed:
- Tracking accuracy. `top_track_drift` keeps every applied read center within 2.15 fine steps of the true center and `top_track_drift_min` within 3.50, against 2. In the default build the in-band filters take a step that jitter asked for now and then, and the code then waits up to the batching age for the step back. Holding a filter while its step is pending brought the default build to 2.07 but slowed the loop enough to fail `top_track_ui_cross`, so it was taken out. In the minimal build the trained lane code can start 2 fine steps off the lane center (per-lane codes, jitter of 3 steps), and oscillator tracking follows only the change from that point. `top_track_remeasure` (2.23), `top_track_remeasure_min` (4.77) and `top_track_ui_cross_min` (3.96) fail for the same reasons, on ramps four to five times faster than the specification's.
- Clock enables. The thn_seq clock enable of the default build is low in 96.34% of cycles in `top_track_drift`, against 97%. Oscillator rounds cost about 182 sequencer cycles each (the 36 frames of the test's table with their spacing), and the 29 re-measures of the run about 2,800 each. The minimal build meets the target.

Open planted test bug (beyond the two waived rows):
- M035 in `thn_fsp` survives `fsp_unit`. It changes the reset value of the
  code-row hold register, which reaches the row-load and baseline outputs
  only between loads, where no consumer samples them, because every load
  reads the code row before the window row. It differs at the unit's
  ports, so eqy cannot prove it at the unit, and `fsp_unit` checks those
  outputs only when they are loaded.

Other limits:
- Layout (`make pnr`) has not run to completion. The first partition
  tried, `make pnr THN_UNIT=thn_cmp CORE_UTILIZATION=30`, places (worst
  slack +631 ps in timing-driven placement) but stops in clock-tree
  synthesis: hold repair on the read-data inputs reaches the buffer limit
  after 6,498 buffers with -63 ps left, because the minimum input delay of
  `syn/constraint.sdc` does not cover the clock-tree insertion delay. At
  the default 40% utilization its 4,760 pins do not fit on the die edge.
  `thn_eye_pin`, laid out from `syn/block.mk` as the first child of
  `make pnr THN_UNIT=thn_eye THN_MACROS=1`, completes in 16 minutes with
  +798.1 ps of setup slack, no routing violations and its LEF and two
  timing models written (20.4 um square). Its outputs fail hold at the
  fast corner on 51 endpoints, by up to 9.7 ps, because its own clock tree
  (about 52 ps) is far shorter than the 150 ps assumed for the neighbour.
  No parent of the partition tree has
  been laid out, so the nets that join the children of `thn_eye`,
  `thn_drift`, `thn_apply` and `thn_patgen` are timed only in a flat synthesis of the
  whole unit.
- The whole-block synthesis with the units kept shows negative core slack
  (see Synthesis and layout partition). The commits now reach the in-band
  filters through registers in `thn_drift`, so every filter input is a
  flop, but the whole block has not been synthesized again since. The
  commit decode still reaches `thn_drift_queue` and `thn_drift_osc`
  without a register.
- Coverage collection and the coverage target are not in CI yet.
