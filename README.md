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
| Training one set point from reset (CA training, WCK leveling, gate, read latency, read eye, write eye, all lanes, default profiles) | 95,738 core cycles on the default build (both ranks), 48,052 on the minimal build | at most 1,500,000 | `top_train_all`, `top_train_all_min` |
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
`thn_regs_core` and `thn_eye_ctrl`, and have not been rerun since.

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
minimal build, and `thn_cmp` has 27,072 cells (3,923 um2).

| Netlist | Worst setup slack, core clock | Worst setup slack, APB clock | Measured by |
|---|---|---|---|
| `thn_top`, default, units kept | -973.5 ps | +3,796.5 ps | `make synth` |
| `thn_top`, minimal, units kept | -1,154.3 ps | +3,764.4 ps | `make synth THN_BUILD=min` |
| `thn_eye` partition, flat | +795.7 ps (+934.8 ps register to register) | no APB clock | `make synth THN_UNIT=thn_eye` |
| `thn_eye` partition, minimal, flat | +855.2 ps | no APB clock | `make synth THN_UNIT=thn_eye THN_BUILD=min` |
| `thn_cmp` partition, flat | +1,030.2 ps (+1,145.1 ps register to register) | no APB clock | `make synth THN_UNIT=thn_cmp` |
| `thn_drift_filter` partition, flat | +812.1 ps | no APB clock | `make synth THN_UNIT=thn_drift_filter` |

Every endpoint of the top under 150 ps of slack lies in `thn_eye`, on a
path through a net that leaves `thn_eye_ctrl` and fans out to the 72
`thn_eye_pin` instances (216 to 578 loads) from a single gate. A
kept module is mapped without the load beyond its ports, so these nets have
no buffers in that netlist. The same logic synthesized flat as the `thn_eye`
partition is buffered and meets timing with 934.8 ps to spare on 12 logic
levels, so the top's negative figure comes from the netlist and not from
the logic depth. The partition figures are the ones to sign off before
placement. Paths that grow after placement keep at least 300 ps of margin
here: the trial-code broadcast (+1,319.4 ps), the code output registers
(+1,293.2 ps) and the sequence-table SRAM outputs (+1,452.7 ps) on the
default top, and the 1,152-bit compare (+1,166.8 ps) in the `thn_cmp`
partition.

Layout runs unit by unit from `syn/config.mk` and `syn/constraint.sdc`, in
the default build. `THN_UNIT` names the module (for example
`make pnr THN_UNIT=thn_cmp BUILD_ROOT=...`). The constraints create the core
clock on `i_clk` and the APB clock on `i_pclk` wherever the port exists, and
give every port minimum and maximum delays on its clock. We chose units over
reduced sizes because the minimal build still leaves `thn_eye` (61,054
cells flat) and `thn_patgen` (55,910) past 40,000 cells, since their lane
and pin counts are package constants. A unit under 40,000
cells is laid out whole, and a larger unit by its submodules:

| Partition | Cells, default build |
|---|---:|
| `thn_cmp` | 27,143 |
| `thn_regs` | 15,363 and the APB half |
| `thn_fsp` | 13,463 |
| `thn_lvl`, `thn_gate` | 13,283 and 13,079 |
| `thn_seq`, `thn_pm` | under 8,000 each |
| `thn_drift_filter`, `thn_drift_osc`, `thn_drift_queue` | 33,847, 16,249 and 4,860 |
| `thn_eye_span`, `thn_eye_center`, `thn_eye_ctrl`, `thn_eye_pin` | 19,868, 17,613, 4,291 and about 1,030 |
| `thn_apply_res`, `thn_apply_row`, `thn_apply_ovr` | 14,696, 14,171 and 1,807 |

`thn_apply_store` (125,770 cells, 46,596 in the minimal build) and
`thn_patgen` (54,331) are single modules past 40,000 cells in both builds.
They must be split in RTL before `make pnr` can take them. The logic of
`thn_eye`, `thn_apply` and `thn_drift` outside their submodules (10,453,
8,415 and 719 cells) and the nets between the submodules are not in any
partition yet. They need the parent laid out with its submodules as
macros.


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
  `thn_apply_store` and
  `thn_patgen` are single modules past 40,000 cells and must be split in
  RTL before they can be laid out, and the nets that join the submodules
  of `thn_eye`, `thn_drift` and `thn_apply` are timed only in a flat
  synthesis of the whole unit.
- The whole-block synthesis with the units kept shows negative core slack
  (see Synthesis and layout partition). The commits now reach the in-band
  filters through registers in `thn_drift`, so every filter input is a
  flop, but the whole block has not been synthesized again since. The
  commit decode still reaches `thn_drift_queue` and `thn_drift_osc`
  without a register.
- `thn_seq_ctrl.sv` (about 790 lines of logic) and `thn_top.sv` (about
  660) are past the house limit of 600 and are still to be split.
- Coverage collection and the coverage target are not in CI yet.
