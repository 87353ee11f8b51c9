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
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI) |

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
| Synthesis, default build | 186,463 cells, 26,375 um2 | `make synth` |
| Setup slack before placement, slow corner, ideal clocks, no wire load | +609.5 ps at 575 MHz, no failing path | `make synth` |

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
- `make pnr` has not been run. The default build synthesizes to about
  186,000 cells, past the 40,000-cell limit for a whole-block layout, so
  layout must run at reduced size or unit by unit, and that configuration
  does not exist yet. Timing is known only before placement.
- Coverage collection and the coverage target are not in CI yet.
