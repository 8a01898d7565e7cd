# Peniche-FEC

Peniche-FEC is a packet-layer erasure codec for deep-space store-and-forward
links. It rebuilds lost segments of coded blocks that sit in external memory.
Software posts 64-byte job descriptors to a ring in memory. The engine loads
code profiles, decodes and encodes blocks of binary LDPC and IRA codes and of
Reed-Solomon codes over GF(2^8), and writes one completion record per job, in
posting order, with an unrecovered bitmap beside it. The block has an APB4
register slave, a 128-bit AXI4 master with 40-bit addresses and one level
interrupt, all on one 80 MHz clock, and targets IHP SG13G2 with its SRAM
macros.

```
         APB4                                        AXI4 master
          |                                   128-bit data, 40-bit address
    +-----v-----+      +------------+      +--------------------------------+
    | pen_regs  |<---->| pen_jobq   |<---->| pen_axi                        |
    | registers |      | fetch, 8   |      | 16 reads, 8 writes, reorder    |
    | irq, stats|      | contexts,  |      | buffer, 4 KiB split            |
    +-----+-----+      | records,   |      +--^-------^---------^--------^--+
          |            | abort      |         |       |         |        |
        o_irq          +--+------+--+   loader|bitmap |         |data    |
                          |      |            |       |         |        |
                          |  +---v--------+   |       |         |        |
                          |  | pen_codemem|---+       |         |        |
                          |  | 4 profiles,|  scrubber |         |        |
                          |  | edge pools |           |         |        |
                          |  +--+---+--+--+           |         |        |
                          |     |col|row|table        |         |        |
          +---------------v-----v-+ |  +v-----------+ |         |        |
          | pen_peel: peeling,    | |  | pen_gfinv  | |         |        |
          | inactivation,         |-+  | GF(2^8)    | |         |        |
          | elimination walks     |    | inversion  | |         |        |
          +--+-----------------+--+    +-----+------+ |         |        |
             |                 |             |        |         |        |
       +-----v------+   +------v-----+       |        |         |        |
       | pen_inact  |-->| pen_dense  |       |        |         |        |
       | coefficient|   | GF(2) Gauss|       |        |         |        |
       | vectors    |   | -Jordan    |       |        |         |        |
       +------------+   +------+-----+       |        |         |        |
                               |             |        |         |        |
                         +-----v-------------v----+   |         |        |
                         | pen_sched: two-pass    |---+         |        |
                         | program, RS program    |             |        |
                         +-----------+------------+             |        |
                                     |                          |        |
                               +-----v--------------------------+--------+--+
                               | pen_xeng: four MAC lanes, symbol buffer,   |
                               | CRC-32, write gather, address fence        |
                               +--------------------------------------------+

    Every RAM sits behind the SEC-DED wrappers of pen_edac.
```

## Features

Built and tested at the top level:

* APB4 register map, interrupt, statistics per outcome and per SEC-DED
  source, error counters, and a status register (JOB_STATUS) with the
  sequence number, phase and attempt of the running coding job.
* Submission and completion rings with phase bit, full-ring stall, ring
  wrap, record visibility ordering and ring-error halt and recovery.
* Descriptor checks, in-order dispatch to the coding datapath and to the
  profile loader, profile hazards and the reservation of pool ranges.
* Profile loading with validation (bounds, overlaps, pointers, indices and
  the agreement of the two edge orders) into four slots of a shared
  65,536-edge pool, binary and RS.
* Binary DECODE and ENCODE with segments of 16 bytes to 64 KiB: peeling,
  inactivation of up to 128 variables over up to 4,096 erased ones, dense
  GF(2) Gauss-Jordan elimination, and a data phase of two passes over the
  peeled edges with a dense step between them. Decoding is exactly
  maximum-likelihood within capacity: every determined segment is written,
  including from rank-deficient blocks, and the rest are listed. Beyond
  capacity the job ends with a capacity flag and the iterative result.
* RS DECODE and ENCODE with n up to 255 and n − k up to 32, by GF(2^8)
  inversion of the erased columns and a recovery matrix applied by the four
  MAC lanes, each received segment read once.
* Optional CRC-32 trailers (Proximity-1 polynomial), read once per segment
  and attempt, commit copies, restore parity and the unrecovered bitmap,
  each of whose beats is written once with its final value. CRC re-decode: a
  segment that fails its CRC becomes an erasure and the block is decoded
  again, up to the retry limit, in both modes.
* A DECODE that determines no erased segment, or that lost only parity
  segments and does not restore them, has no data phase, reads no segment
  and needs no scratch.
* AXI4 master with 16 reads and 8 writes outstanding, reordering by ID, a
  response queue for each read requester, 4 KiB splitting, error responses
  and draining.
* SEC-DED on every RAM with corrected and uncorrectable counts, SRAM macro
  mapping for IHP SG13G2, a background scrubber of the profile RAMs, and the
  address fence of the symbol engine.
* ABORT of a queued job, of a running job or load in any phase, and of a
  completed one.
* Errors-and-erasures decoding (DECODE with the CHECK flag) of binary and
  RS codes: every check that the erasures leave over is summed over the
  decoded block and tested, stripe by stripe, before anything is committed.
  A single wrong received segment is located, erased, and the block decoded
  again on the retry limit. Binary codes locate by check labels and a
  transposed replay of the decoding program, RS codes by the residual
  column proportional to the syndrome, with at least three residual checks.
  Errors that cannot be located end ERRORS_DETECTED with nothing written.
  The record reports the residual checks, the located segments and the last
  one, and STAT_LOCATED counts them. The limits of the method are listed in
  [doc/known_issues.rst](doc/known_issues.rst) section 6.
* Type-II hybrid ARQ. A DECODE with the KEEP flag that ends COMPLETE or
  PARTIAL writes a state image (a documented header, the bitmaps of the
  segments without a valid value and of those whose arrival adds
  information, and the reduced elimination state of the open variables) and
  a generation word in its scratch area. A RESUME reads the image back,
  checks its CRC, profile identity, generation and descriptor fields (or
  ends BAD_STATE), takes the newly arrived segments as received, continues
  the elimination with the rows they add, and writes every segment that
  becomes determined, reading no received segment other than the arrivals.
  RESUMEs chain over two state areas, and other jobs may run between them.
  RS profiles and jobs beyond capacity keep ERASURES images, from which a
  RESUME decodes the remaining set in full. The limits are listed in
  [doc/known_issues.rst](doc/known_issues.rst) section 7.

Release 1.0, errors-and-erasures decoding and type-II hybrid ARQ are on this
branch. Every feature of the first release is built and tested, and every
acceptance target of the requirements is met. On the release 1.0 RTL every
sign-off step passed: lint, the tests, elaboration, coverage, formal proofs
and mutants, synthesis, the netlist checks and the layout of each unit. The
final RTL with type-II hybrid ARQ passed the six stages of `.ci/run` in a
clean clone of commit `43c7769` (below), after which only documents changed.
On the same RTL (commit `b0bdc32`) `make synth`, `make synth-layout`,
`make eq-synth`, `make gls` and `make pnr` of every unit, `pen_state` among
them, passed ([syn/README.rst](syn/README.rst) section 5.11). No mutant
rows were drawn over the code of that feature, and the proofs of `pen_state`
are bounded at 14 cycles from reset ([doc/known_issues.rst](doc/known_issues.rst) section
7). [doc/known_issues.rst](doc/known_issues.rst) lists what was not run, the
aims of the project that are not met, the limits of the design and the
limits of verification.

## Build and test

The commands of the simulator, the synthesis tool, the router and the
equivalence checker are in [tools/](tools/README.rst). The test command is:

```
make test
```

The checks are listed below. `.ci/run` runs the first six of them.

| Target | Check | Run by `.ci/run` |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the reduced build | yes |
| `make test` | unit testbenches, reference model with its algebra cross-checks, top-level tests | yes |
| `make elab` | synthesis elaboration: no latch, loop, undriven or multiply driven net | yes |
| `make coverage` | line and branch coverage of every unit, at least 90%, and the cover points of the test plan | yes |
| `make formal` | SymbiYosys proofs at small and full sizes | yes |
| `make mutants` | deliberate one-line RTL faults (`dv/mutants/mutants.tsv`), each run on a copy against its test | yes |
| `make synth`, `make synth-speed` | synthesis of `pen_top` and the units at 80 MHz, slow corner | no |
| `make synth-layout` | netlist for layout, timed as written at 12.5 ns | no |
| `make eq-synth` | equivalence of that netlist with the RTL | no |
| `make gls` | gate-level reset check and one top-level test on that netlist | no |
| `make pnr` | layout of each unit, its report and the equivalence of its routed netlist | no |
| `make top-cycles` | acceptance measurements with the 150-cycle memory model | no |
| `make top-cer` | codeword error rate on the RTL | no |

`.ci/run` installs what it uses that the machine may lack (the Debian
packages of `.ci/debian-packages`, among them `lcov` and `ccache`, and
galois and reedsolo from PyPI in a virtual environment under `build/`),
checks that the open tools are present, and runs lint, elab, test and
coverage side by side, then formal and mutants beside the test stage once
the other three have finished, so the stages' wall minutes overlap. It
sizes every job count from the cores that `nproc` reports, and prints each stage's wall and CPU
minutes (user and system time of the stage's processes). It gives itself a
fresh home folder when `HOME` is unset or empty. Every build of a run shares
one compiler cache under `build/`, from which a mutant copy of the top-level
testbench took all 37 of its harness files. The Verilator builds of the
coverage stage compile at Verilator's own C++ levels, and the simulator's
builds compile the harness at `-O2`. The table below gives the
figures of a whole `.ci/run` in a clean clone of commit `43c7769`, which has
the final RTL and tests, with an empty `HOME` on the 8-core machine with no
other work running. The run passed every stage, but took 39.9 minutes and
260.6 CPU-minutes, against the aims of 30 minutes and 200 CPU-minutes, which
the run before type-II hybrid ARQ met with 24.8 and 185
([doc/known_issues.rst](doc/known_issues.rst) section 5).

| Stage | Result | Wall minutes | CPU minutes | Make target |
|---|---|---|---|---|
| setup | pass | 0.3 | 0.3 | packages, `make check-tools` |
| lint | pass | 1.2 | 0.5 | `make lint` |
| elab | pass | 0.1 | 0.0 | `make elab` |
| test | pass | 30.8 | 131.4 | `make test` |
| coverage | pass | 12.7 | 28.6 | `make coverage` |
| formal | pass | 9.4 | 14.8 | `make formal` |
| mutants | pass | 26.8 | 85.0 | `make mutants` |
| total | | 39.9 | 260.6 | `.ci/run` |

The acceptance measurements run in full only in `make top-cycles`, outside
`.ci/run`, which keeps a two-pattern sample of the recovery measurement
at 16-byte segments. Its runs on the RTL with type-II hybrid ARQ are given
below.

## Measured results

The acceptance figures below were measured with the 150-cycle memory model
on the team's (2,048, 1,024) IRA code and on RS (255, 223), built with
`TOP_TOOL=verilator`. On the RTL with type-II hybrid ARQ the decode, encode
and RS runs of `make top-cycles` (`accept_decode`, `accept_encode` and
`accept_rs`) were run by `make top-run`, and the 1,000 recovery patterns were
not run again, so that row is of the RTL before the feature, whose
structure phase of a DECODE the feature does not change. The other rows are
of the release RTL unless the row says otherwise.

| Measurement | Result | Target | Measured by |
|---|---|---|---|
| IRA decode, ε = 0.40, 1,024-byte segments | 329,920 cycles (structure phase 7,579) | under 800,000 | `make top-cycles` |
| IRA encode, 1,024-byte segments | 460,326 cycles | under 500,000 | `make top-cycles` |
| whole-block recovery at ε = 0.44 | 998 of 1,000 | at least 99% | `make top-cycles` |
| RS (255, 223), 32 erased 1,024-byte segments | 127,477 cycles (structure phase 10,350) | under 150,000 | `make top-cycles` |
| peeling rate, team code at ε = 0.40 | 1.81 cycles a peeled edge | one edge every two cycles | `make test-peel` |
| location phase of CHECK decoding, team code at ε = 0.40, ideal lookup ports | 16,311 and 16,240 cycles (two patterns) | none set | `make test-peel` |
| sustained read rate, 16 reads, 150-cycle latency | 1.000 beat a cycle | at least 0.95 | `make test-axi` |
| tests, RTL with type-II hybrid ARQ | 9,113 passed, 0 failed, no known failure, on commit `43c7769` (3,547 on the RTL with errors-and-erasures decoding, 2,037 on the release RTL) | every test | `make test` |
| line and branch coverage, RTL with type-II hybrid ARQ | 98.7% of lines and 98.1% of branches on commit `43c7769`, every unit at least 96.6% of lines and 93.9% of branches (`pen_jobq`), `pen_state` 99.8% and 100%, 119 of 119 cover points hit ([doc/coverage.rst](doc/coverage.rst) section 4.3 gives every unit, and section 1.1 the count of branches) | at least 90% | `make coverage` |
| formal proofs, RTL with type-II hybrid ARQ | 46 of 46 tasks passed on commit `43c7769`, the three tasks of `pen_state` bounded at 14 cycles ([doc/formal.rst](doc/formal.rst)) | every task | `make formal` |
| mutants, RTL with type-II hybrid ARQ | 57 live rows of 66 killed or proved equivalent on commit `43c7769`, none survived, none waived, 9 with their lines gone ([doc/verification.rst](doc/verification.rst) section 13); no row drawn over the code of the feature | every row killed or proved, at most two waived | `make mutants` |
| netlist of `pen_top` for layout, slack at 12.5 ns as written | 0.038 ns on the release RTL, 0.080 ns on the RTL with errors-and-erasures decoding, 0.383 ns on the RTL with the margin work, 0.680 ns on the RTL with type-II hybrid ARQ (commit `b0bdc32`) | no negative slack | `make synth-layout` |
| netlist of `pen_top` equal to its RTL | equivalent, on each RTL of the row above | proved | `make eq-synth` |
| netlist of `pen_top` from unknown values, and one top-level test on it | control outputs known after reset, `inactivation` passed, on all three RTLs, `rs_15_11` and `rscheck_one` on the second and `ring_base_carry` and `status_phases` on the third by `make gls-test GLS_TEST=NAME`, control outputs known and `inactivation` passed on the RTL with type-II hybrid ARQ | pass | `make gls` |

The figures of CHECK decoding below were measured by
`make top-check-cycles` on the RTL before type-II hybrid ARQ, with the
150-cycle memory model
and 1,024-byte segments. The IRA runs decode the team code at ε = 0.40 with
trailers, and the RS runs decode RS (255, 223) with ten erased segments and
no trailers. Each DECODE with CHECK takes a copy of the block that was first
decoded without it. The requirements give no target for this mode.

| Measurement | IRA (2,048, 1,024), ε = 0.40 | RS (255, 223), 10 erased | Measured by |
|---|---|---|---|
| DECODE without CHECK | 329,920 cycles | 54,063 cycles | `make top-check-cycles` |
| DECODE with CHECK, no wrong segment | 419,503 cycles, 216 residual checks (structure phase 8,607) | 139,348 cycles, 22 residual checks (structure phase 9,545) | `make top-check-cycles` |
| DECODE with CHECK, one wrong received segment | 713,272 cycles, two attempts, one segment located | 182,241 cycles, two attempts, one segment located | `make top-check-cycles` |
| DECODE with CHECK of a block with no erasures | 438,830 cycles, 1,024 residual checks | not measured | `make top-check-cycles` |

The figures of type-II hybrid ARQ below were measured by
`make top-harq-cycles` on the RTL with the feature, built with
`TOP_TOOL=verilator`, with the 150-cycle memory model and 1,024-byte
segments. The team code is decoded at an erasure rate near 0.47 with KEEP,
and the RESUME takes eight parity segments of the image's open bitmap as
arrivals. Every job is checked against the model. The requirements give no
target for this mode.

| Measurement | Result | Measured by |
|---|---|---|
| IRA DECODE with KEEP, 980 erased | 634,215 cycles, PARTIAL, 32 inactivations, rank 24, 641 open, image of 839 beats | `make top-harq-cycles` |
| IRA RESUME with eight parity arrivals, no KEEP | 181,901 cycles, 7 new pivots, 319 newly determined, 150 source segments written | `make top-harq-cycles` |
| IRA DECODE of the same union, 972 erased | 635,369 cycles | `make top-harq-cycles` |
| RS (255, 223) DECODE with KEEP, 34 erased | 2,656 cycles, more than n − k erased so nothing determined, ERASURES image of 8 beats | `make top-harq-cycles` |
| RS (255, 223) RESUME with two arrivals, 32 decoded | 130,102 cycles, every received segment read again | `make top-harq-cycles` |

The 1,000 patterns of the recovery measurement run as eight shards of 125,
which `make top-cycles` sums. 404 of them needed inactivation, with 3,191
inactivations in all, and the two that were not recovered end PARTIAL. The
decode pattern at ε = 0.40 needs no inactivation, so its dense step and
pass 2 fetch nothing, and its data phase fetched 217,216 beats. The encode
is bound by the symbol engine, which executes one beat of one operation a
cycle. Its data phase took 360,101 of the 460,326 cycles, for 227,392
fetched beats, 65,472 slot beats and 65,536 stored beats. The beat counts
are made in simulation only, from the FETCH operations that the scheduler
issues. The synthesis figures of every unit are in
[syn/README.rst](syn/README.rst).

The codeword error rate of the IRA code against erasure probability, for
iterative and ML decoding beside the Singleton bound, was measured by
`make top-cer` on the same build, from the records of DECODE jobs with
16-byte segments, 100 patterns a point in eight shards. The last column gives
ML decoding in the reference model over 300 patterns a point
(`make model-cer`).

| ε | iterative | ML | Singleton bound | inactivations (mean) | ML, model |
|---|---|---|---|---|---|
| 0.30 | 0.0000 | 0.0000 | 3.81e-80 | 0.0 | 0.0000 |
| 0.35 | 0.0000 | 0.0000 | 2.34e-44 | 0.0 | 0.0000 |
| 0.38 | 0.0000 | 0.0000 | 1.14e-28 | 0.0 | 0.0000 |
| 0.40 | 0.0000 | 0.0000 | 2.44e-20 | 0.0 | 0.0000 |
| 0.42 | 0.0300 | 0.0000 | 1.33e-13 | 0.2 | 0.0000 |
| 0.44 | 0.4400 | 0.0000 | 2.21e-08 | 3.5 | 0.0033 |
| 0.46 | 0.9100 | 0.1400 | 1.32e-04 | 16.8 | 0.1567 |
| 0.48 | 1.0000 | 0.6900 | 3.34e-02 | 39.7 | 0.6700 |
| 0.50 | 1.0000 | 0.9800 | 4.91e-01 | 64.8 | 0.9933 |

## Layout

Each unit is laid out at full size by `make pnr` with the stock
OpenROAD-flow-scripts on IHP SG13G2 at 12.5 ns, from one `syn/config.mk` and
one SDC, and the final step merges each layout's GDS with the GDS of its SRAM
macros. The block is laid out unit by unit, as the requirements allow past
40,000 cells, because a layout of the whole block (about 650,000 cells and 85
macros) did not finish on the 8-core machine. That run stopped after 46
minutes at the clock tree, with hold repair at its buffer limit. Unit ports
carry the budget of the block's ports.

`make pnr` passed on the release RTL. Every layout routes every net with no
router DRC violation, has no negative setup slack at the slow corner and no
negative hold slack at either corner, has its GDS merged with every SRAM macro
equal to the kit's, and has its routed netlist proved equal to its RTL. The
table below gives the worst slacks in ns as `make pnr` printed them;
`syn/README.rst` has the full figures.

| Unit | Cells | Macros | Setup slow | Hold slow | Hold fast | DRC | Unrouted | GDS | Routed netlist |
|---|---|---|---|---|---|---|---|---|---|
| `pen_regs` | 11,341 | 0 | 1.656 | 0.283 | 0.179 | 0 | 0 | merged | equivalent |
| `pen_jobq` | 27,182 | 0 | 2.608 | 0.352 | 0.160 | 0 | 0 | merged | equivalent |
| `pen_axi` | 34,524 | 5 | 2.796 | 0.531 | 0.148 | 0 | 0 | merged | equivalent |
| `pen_codemem` | 35,700 | 20 | 0.297 | 1.047 | 0.521 | 0 | 0 | merged | equivalent |
| `pen_peel` | 30,528 | 16 | 0.318 | 0.706 | 0.183 | 0 | 0 | merged | equivalent |
| `pen_inact` | 7,626 | 9 | 1.074 | 0.381 | 0.138 | 0 | 0 | merged | equivalent |
| `pen_dense` | 372,055 | 0 | 0.859 | 0.594 | 0.170 | 0 | 0 | merged | equivalent |
| `pen_gfinv` | 196,112 | 4 | 1.433 | 0.436 | 0.107 | 0 | 0 | merged | equivalent |
| `pen_sched` | 39,810 | 0 | 2.319 | 0.367 | 0.154 | 0 | 0 | merged | equivalent |
| `pen_xeng` | 205,821 | 31 | 0.813 | 0.771 | 0.229 | 0 | 0 | merged | equivalent |

On the RTL with the margin work, before type-II hybrid ARQ, `make pnr` was
run again for every unit whose RTL or ports changed since the release, with
the results in the table below
([syn/README.rst](syn/README.rst) sections 5.8 and 5.9). Every layout routes
every net with no router DRC violation and no negative slack, has its GDS
merged and its routed netlist proved equal to its RTL. `pen_codemem` was
laid out on commit `70da918`, whose RTL of that unit was then the final one.
`pen_peel` needed a macro halo of 30 µm, which `syn/config.mk` now sets,
because its wider job port moved the placement of its RAM tiles, and its
figures are of `make pnr PNR_LAYOUTS=pen_peel` with that setting.

| Unit | Cells | Setup slow | Hold slow | Hold fast |
|---|---|---|---|---|
| `pen_regs` | 11,880 | 1.560 | 0.361 | 0.165 |
| `pen_jobq` | 28,842 | 2.991 | 0.323 | 0.146 |
| `pen_codemem` | 38,530 | 0.295 | 1.550 | 0.582 |
| `pen_peel` | 48,264 | 0.754 | 0.363 | 0.128 |
| `pen_gfinv` | 206,931 | 1.516 | 0.504 | 0.139 |
| `pen_sched` | 42,976 | 2.719 | 0.390 | 0.178 |
| `pen_xeng` | 211,234 | 0.815 | 0.968 | 0.214 |

On the RTL with type-II hybrid ARQ (commit `b0bdc32`), every unit, now
with `pen_state`, was laid out again by `make pnr`, with the results in the
table below ([syn/README.rst](syn/README.rst) section 5.11, which gives the
commit of each run). Every layout routes every net with no router DRC
violation and no negative slack, has its GDS merged and its routed netlist
proved equal to its RTL. `pen_codemem` closes short pin openings in front of
its tile channels, and `pen_peel` places its clock pin nearest its sinks
(`syn/pen_codemem_pins.tcl`, `syn/pen_clock_pin.tcl`).

| Unit | Cells | Setup slow | Hold slow | Hold fast |
|---|---|---|---|---|
| `pen_regs` | 12,639 | 1.600 | 0.270 | 0.168 |
| `pen_jobq` | 42,745 | 2.920 | 0.312 | 0.150 |
| `pen_axi` | 41,261 | 2.251 | 0.505 | 0.116 |
| `pen_codemem` | 40,008 | 0.177 | 0.750 | 0.376 |
| `pen_peel` | 63,178 | 0.794 | 0.004 | 0.115 |
| `pen_inact` | 41,621 | 0.837 | 0.372 | 0.131 |
| `pen_dense` | 408,506 | 1.165 | 0.598 | 0.181 |
| `pen_gfinv` | 206,931 | 1.516 | 0.504 | 0.139 |
| `pen_sched` | 79,585 | 2.151 | 0.396 | 0.174 |
| `pen_xeng` | 215,956 | 0.158 | 0.856 | 0.274 |
| `pen_state` | 51,456 | 3.292 | 0.406 | 0.158 |

The kit's DRC and LVS decks, gate-level simulation of the routed netlists
and a layout of the whole block were not run.

## Documents

| Document | Content |
|---|---|
| [doc/interface.rst](doc/interface.rst) | ports, registers, descriptors, records, memory formats, ordering |
| [doc/units.rst](doc/units.rst) | units, their interfaces, pipelines and RAMs |
| [doc/verification.rst](doc/verification.rst) | test plan, checks and cover points |
| [doc/coverage.rst](doc/coverage.rst) | coverage method and figures |
| [doc/formal.rst](doc/formal.rst) | formal proofs |
| [doc/design_review.rst](doc/design_review.rst) | review findings and the tests that cover them |
| [doc/known_issues.rst](doc/known_issues.rst) | features not built, failing tests, missed targets |
| [syn/README.rst](syn/README.rst) | constraints and synthesis figures |

The register header for software is [sw/pen_regs.h](sw/pen_regs.h).
