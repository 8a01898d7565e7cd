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
  source, and error counters.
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

This is not a release. The layout sign-off is incomplete (section
"Layout" below), and [doc/known_issues.rst](doc/known_issues.rst) lists what
is open: the sign-off points, the targets, the implementation points and the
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
coverage side by side, then formal and mutants. It gives itself a fresh home
folder when `HOME` is unset or empty. In a clean clone of the final RTL with
an empty `HOME`, on the 8-core machine while other work ran on it, `.ci/run`
passed lint in 1.4 minutes, elab, `make test` in 28 minutes (2,037 passed,
0 failed, no known failure) and `make coverage` in 12.7 minutes side by side,
then `make formal` in 5.3 minutes. Its mutant stage ran an earlier mutant
table and was stopped. `make mutants` on the final table, in a clean clone
beside other work, passed in 14 minutes. The two stages together come to
about 42 minutes on the loaded machine, above the aim of half an hour.

## Measured results

The figures below were measured on the final RTL with the 150-cycle memory
model, on the team's (2,048, 1,024) IRA code and on RS (255, 223), unless the
row says otherwise. `make top-cycles` was built with `TOP_TOOL=verilator`.

| Measurement | Result | Target | Measured by |
|---|---|---|---|
| IRA decode, ε = 0.40, 1,024-byte segments | 329,922 cycles (structure phase 7,579) | under 800,000 | `make top-cycles` |
| IRA encode, 1,024-byte segments | 460,260 cycles | under 500,000 | `make top-cycles` |
| whole-block recovery at ε = 0.44 | 996 of 1,000, on the RTL before the release changes; not measured again | at least 99% | `make top-cycles` |
| RS (255, 223), 32 erased 1,024-byte segments | 127,476 cycles (structure phase 10,349) | under 150,000 | `make top-cycles` |
| peeling rate, team code at ε = 0.40 | 1.81 cycles a peeled edge | one edge every two cycles | `make test-peel` |
| structure phase of the team code, ε = 0.40 and 0.44 | 6,665 and 7,084 cycles, 10,407 for a 0.44 pattern with 4 inactivations | none | `make test-peel` |
| sustained read rate, 16 reads, 150-cycle latency | 1.000 beat a cycle | at least 0.95 | `make test-axi` |
| line and branch coverage of the RTL | 98.9% of lines and 98.3% of branches, every unit at least 95.5% and 91.7%, 71 of 71 cover points hit | at least 90% | `make coverage` |
| formal proofs | 36 of 36 tasks proved | every task | `make formal` |
| mutants | 39 live rows of 45 killed or proved equivalent (15 at full size, 34 at 8 inactive columns), none survived, none waived, 6 with their lines gone | every row killed or proved, at most two waived | `make mutants` |
| netlist for layout, slack at 12.5 ns as written | −0.112 ns | no negative slack | `make synth-layout` |

The decode pattern at ε = 0.40 needs no inactivation, so its dense step and
pass 2 fetch nothing, and its data phase fetched 217,216 beats. The encode is
bound by the symbol engine, which executes one beat of one operation a cycle.
Its data phase took 360,005 of the 460,260 cycles, for 227,392 fetched
beats, 65,472 slot beats and 65,536 stored beats. The beat counts are made in
simulation only, from the FETCH operations that the scheduler issues.

The codeword error rate of the IRA code against erasure probability, for
iterative and ML decoding beside the Singleton bound, is measured on the RTL
by `make top-cer` from the records of DECODE jobs, 30 patterns a point. The
table below was measured on the RTL before the release changes and was not
measured again. The reference model prints the same table with more patterns
(`make model-cer`).

| ε | iterative | ML | Singleton bound | inactivations (mean) |
|---|---|---|---|---|
| 0.30 | 0.0000 | 0.0000 | 3.81e-80 | 0.0 |
| 0.35 | 0.0000 | 0.0000 | 2.34e-44 | 0.0 |
| 0.38 | 0.0000 | 0.0000 | 1.14e-28 | 0.0 |
| 0.40 | 0.0000 | 0.0000 | 2.44e-20 | 0.0 |
| 0.42 | 0.0667 | 0.0000 | 1.33e-13 | 0.8 |
| 0.44 | 0.3333 | 0.0000 | 2.21e-08 | 1.9 |
| 0.46 | 0.8333 | 0.0667 | 1.32e-04 | 13.5 |
| 0.48 | 0.9667 | 0.6000 | 3.34e-02 | 38.5 |
| 0.50 | 1.0000 | 0.9667 | 4.91e-01 | 63.3 |

## Layout

Each unit is laid out at full size by `make pnr` with the stock
OpenROAD-flow-scripts on IHP SG13G2 at 12.5 ns, from one `syn/config.mk` and
one SDC, because a layout of the whole block (about 650,000 cells and 85
macros) did not finish on the 8-core machine. That run stopped after 46
minutes at the clock tree. Every unit routes with no router DRC violation
and meets setup at the slow corner and hold at both corners, and each routed
netlist is proved equal to its RTL. `make pnr` still fails, because the
synthesis builds of `pen_codemem` and `pen_xeng` miss the check of their
netlist as written. The table below gives the worst slacks in ns, measured
by `make pnr` (`make pnr-only-UNIT` and `make pnr-report` for those two);
`syn/README.rst` has the full figures.

| Unit | Cells | Macros | Setup slow | Hold slow | Hold fast | DRC | Unrouted | Routed netlist |
|---|---|---|---|---|---|---|---|---|
| `pen_regs` | 11,158 | 0 | 1.254 | 0.315 | 0.182 | 0 | 0 | equivalent |
| `pen_jobq` | 27,182 | 0 | 2.608 | 0.352 | 0.160 | 0 | 0 | equivalent |
| `pen_axi` | 34,405 | 5 | 2.890 | 0.455 | 0.035 | 0 | 0 | equivalent |
| `pen_codemem` | 29,978 | 20 | 0.162 | 0.144 | 0.037 | 0 | 0 | equivalent |
| `pen_peel` | 30,340 | 16 | 0.515 | 0.705 | 0.147 | 0 | 0 | equivalent |
| `pen_inact` | 7,546 | 9 | 2.287 | 0.329 | 0.157 | 0 | 0 | equivalent |
| `pen_dense` | 420,206 | 0 | 0.540 | 0.730 | 0.167 | 0 | 0 | equivalent |
| `pen_gfinv` | 195,239 | 4 | 2.256 | 0.322 | 0.170 | 0 | 0 | equivalent |
| `pen_sched` | 39,746 | 0 | 2.314 | 0.372 | 0.176 | 0 | 0 | equivalent |
| `pen_xeng` | 177,745 | 31 | 0.701 | 0.328 | 0.031 | 0 | 0 | equivalent |

`pen_inact`, `pen_dense` and `pen_gfinv` were laid out on RTL that has not
changed since, and `pen_dense` with a setup margin of 0 ns instead of 0.3 ns.
`pen_regs` was laid out before its last change, which delays the statistics
clear by one register stage.
The netlist of the whole block was proved equal to its RTL (`make eq-synth`)
and passed the gate-level checks (`make gls`) on the RTL before the release
changes, and these were not run again. The kit's DRC and LVS decks, the GDS
merge and gate-level simulation of routed netlists were not run.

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
