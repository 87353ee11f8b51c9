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
              APB4 (i_pclk)                    controller (DFI subset)
                   |                      phyupd  ctrlupd  lp   trn req/gnt
            +------+------+                  |       |      |       |
            |  thn_regs   |            +-----+-------+--+   +--+    |
            | bridge, cfg |            |   thn_apply    |   |thn|   |
            | lock, intr  |            | live codes,    |   |_pm|   |
            +--+------+---+            | override,      |   +---+   |
               |      |                | update windows |  clock    |
        start, |      | table          +---+--------+---+  gates    |
        abort  |      |                    ^        |               |
            +--+------+---+  step, points  |commit  | codes per     |
            |   thn_seq   +--------+  +----+---+    | pin and rank  |
            | table SRAM, |        +->|thn_eye |    v               |
            | frames, MRR |           |2D eye  |  analog PHY        |
            +--+------+---+           +----^---+    ^   |           |
      CA frames|      |read issue          |pass    |   | read data |
               v      v                +---+----+   |   |           |
          training    +--------------->|thn_cmp |<--+---+           |
          command     +--------------->|vote    |                   |
          port        |  thn_patgen    +--------+                   |
                      |  write and expected data                    |
```

## Features

- APB4 register file with a four-phase clock-domain bridge, shadowed
  configuration, a lock that holds until reset, and interrupts.
- A 128-entry sequence table in SRAM, loaded by firmware, that holds every
  command frame, operand deposit, mode-register read and wait. The block
  hardcodes no command encoding.
- Training-bus borrowing with abort, exit sub-sequences and resume.
- Read-eye training of all eight lanes and nine pins per lane in parallel:
  a coarse-to-fine search over read delay and read Vref, widest window per
  pin, two-region flags, lone-failure re-measure, center and margin.
- Pattern generator (RDC, PRBS7/15/23/31, walking, fixed, DBI and data
  mask) and a pipelined per-pin compare with majority vote and error
  counters, 1,152 bits per cycle.
- Live codes for both ranks with a registered trial override, one-cycle
  commit, pending tracking steps with batching, and the PHY-update,
  controller-update and set-point-switch handshakes.
- Clock gating of the sequencer, pattern, compare and search units, and the
  low-power handshake.

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default and minimal builds |
| `make test` | every self-checking unit and top-level test in `dv/tests.list` |
| `make elab` | Yosys elaboration of both builds, failing on latches, loops and undriven or multiply driven nets |
| `make model` | the Murphi handshake models (needs the `rumur` package, outside CI) |
| `make formal` | the SymbiYosys proofs of `thn_apply` |
| `make mutants` | each planted test bug of `dv/mutants/mutants.tsv` on a copy of the tree, against its unit test |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI), on `thn_top` or on the partition named by `THN_UNIT` |

The test command is `make test`. CI runs `.ci/run`, which checks the tools
and runs `make lint`, `make elab`, `make test` and `make mutants`. The eqy
proofs of the equivalent test bugs (`make mutant-proofs`, about 11 minutes)
are not rerun in CI.

## Measured results

| Result | Figure | Measured by |
|---|---|---|
| Unit tests | 12 of 12 pass (regs, seq, patgen, cmp, eye in both deskew builds with the lone-point and skewed-lane cases, apply in both builds, pm) | `make test` |
| Top-level tests | 28 of 30 pass on the default and minimal builds. The two that fail are listed below. | `make test` |
| Clock enables low in steady traffic with tracking, 5,000,000 cycles | default build: thn_seq 96.34%, thn_patgen 98.41%, thn_cmp 98.11%, thn_eye 98.41%. Minimal build: 97.60%, 99.11%, 98.83%, 99.11%. Target 97% | `top_track_drift`, `top_track_drift_min` |
| Read-eye training, both ranks, all lanes, default profile | 34,240 core cycles (`top_rd_eye_all`), against 1,500,000 for a whole set point | `make test` |
| Lint | clean on the default and minimal builds, waivers with reasons in `rtl/lint/` | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net on either build | `make elab` |
| Update rules of thn_apply | full proof by k-induction (depth 4) at one rank with two tracked pins | `make formal` |
| Handshake models | no error, 749,304 states (message model) and 4,361 states (pipeline model) | `make model` |
| Planted test bugs | 29 rows: 24 killed, 3 proved equivalent by eqy, 2 waived with reasons | `make mutants`, `make mutant-proofs` |
| Synthesis, default build | 497,645 cells, 67,492 um2 | `make synth` |
| Synthesis, minimal build | 328,922 cells, 45,738 um2 | `make synth THN_BUILD=min` |
| Setup slack before placement, largest partition (`thn_eye`, flat) | +795.7 ps at 575 MHz, no failing path | `make synth THN_UNIT=thn_eye` |

## Synthesis and layout partition

Synthesis runs the OpenROAD flow on ASAP7 with the SRAM macros in place.
The top is synthesized with every module above the platform's keep size
left in place, so the report gives cells and area per unit. Setup slack is
taken at the slow corner before placement, with ideal clocks and no wire
load, on data paths only (the reset nets are not yet buffered).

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
| `thn_drift_filter`, `thn_drift_osc`, `thn_drift_queue` | 37,813, 16,249 and 4,860 |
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

Features not built yet:
- Write-eye training, CA training, WCK leveling, gate and read-latency
  training, and the SAVE step. Their step kinds stop a sequence with the
  cause UNSUPPORTED.
- The set-point store with its retention copy. Every set point is
  untrained, so a switch keeps the live codes and flags FSP_UNTRAINED, and
  a collapse-level low-power request is acknowledged without a save.
- In-band and oscillator drift tracking. No tracking step is produced, so
  no PHY-update request is raised at the top level.

Ports of these features are held at their inactive values: `o_wr_en`,
`o_wr_data` and `o_raw_req` stay low, and `i_rd_early`, `i_rd_late`,
`i_rd_rank`, `i_preamble` and `i_aon_rst_n` are not used yet.

Targets not measured yet, because the features above are missing:
- Training one set point in at most 1.5 million cycles (only the read eye
  exists).
- Restoring a trained set point within 200 cycles of the grant.
- Applied read centers within 2 fine steps over 5 million cycles of drift.

Failing tests:
- `top_phyupd_ctrlupd_collision` and `top_phyupd_ctrlupd_collision_min`:
  no PHY-update request can be raised from the ports until tracking is
  built, so a controller update against a waiting PHY update is covered
  only by `apply_unit`, the formal proof and the handshake model.

Other limits:
- `make pnr` has not been run, so timing is known only before placement.
  `thn_apply_store` and `thn_patgen` have no partition under 40,000 cells
  yet, and the nets that join the submodules of `thn_eye`, `thn_drift` and
  `thn_apply` are timed only in a flat synthesis of the whole unit.
- Coverage collection and the coverage target are not in CI yet.
