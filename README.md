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
* Optional CRC-32 trailers (Proximity-1 polynomial), commit copies, restore
  parity and the unrecovered bitmap. CRC re-decode: a segment that fails its
  CRC becomes an erasure and the block is decoded again, up to the retry
  limit, in both modes.
* AXI4 master with 16 reads and 8 writes outstanding, reordering by ID, a
  response queue for each read requester, 4 KiB splitting, error responses
  and draining.
* SEC-DED on every RAM with corrected and uncorrectable counts, SRAM macro
  mapping for IHP SG13G2, a background scrubber of the profile RAMs, and the
  address fence of the symbol engine.
* ABORT of a queued job, of a running job or load in any phase, and of a
  completed one.

[doc/known_issues.rst](doc/known_issues.rst) lists the test that still
fails, the targets and the open implementation points.

## Build and test

The commands of the simulator and the synthesis tool are in
[tools/](tools/README.rst). The test command is:

```
make test
```

The other checks are listed below. `.ci/run` runs the first four of them.

| Target | Check | Run by `.ci/run` |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the full-size and the reduced build | yes |
| `make test` | unit testbenches, reference model with its algebra cross-checks, top-level tests | yes |
| `make elab` | synthesis elaboration: no latch, loop, undriven or multiply driven net | yes |
| `make mutants` | deliberate one-line RTL faults (`dv/mutants/mutants.tsv`), each run on a copy against its test | yes |
| `make coverage` | line and branch coverage of the RTL, at least 90% | no |
| `make formal` | SymbiYosys proofs at small sizes | no |
| `make synth` | synthesis of `pen_top` at 80 MHz, slow corner | no |
| `make top-cycles` | acceptance measurements with the 150-cycle memory model | no |
| `make top-cer` | codeword error rate on the RTL | no |

`.ci/run` installs what it uses that the machine may lack (`g++`, `make` and
`python3-venv` from Debian, and galois and reedsolo from PyPI in a virtual
environment under `build/`), checks that Verilator, slang, Verible, sby and
eqy are present, and runs lint, test, elab and mutants. It gives itself a
fresh home folder when `HOME` is unset or empty. On a clean clone with an
empty `HOME`, on the 8-core machine, lint, test and elab took about nine
minutes together, and the whole `.ci/run` with the mutants 21 minutes.
Coverage and formal proofs take longer and run outside CI, as `make
coverage` and `make formal`. Coverage needs `lcov` (`apt-get install -y
lcov`), whose `lcov` and `genhtml` read the report that `verilator_coverage`
writes.

## Measured results

The figures below were measured on the RTL with the 150-cycle memory model,
on the team's (2,048, 1,024) IRA code and on RS (255, 223). `make top-cycles`
and `make top-cer` were built with `TOP_TOOL=verilator`, because the
1,000-pattern run is long in the simulator.

| Measurement | Result | Target | Measured by |
|---|---|---|---|
| IRA decode, ε = 0.40, 1,024-byte segments | 348,372 cycles | under 800,000 | `make top-cycles` |
| data-phase beats of that decode: pass 1, dense step, pass 2 | 213,888, 0 and 0 | none | `make top-cycles` |
| IRA encode, 1,024-byte segments | 463,224 cycles | under 500,000 | `make top-cycles` |
| whole-block recovery at ε = 0.44 | 996 of 1,000 | at least 99% | `make top-cycles` |
| RS (255, 223), 32 erased 1,024-byte segments | 127,157 cycles (structure phase 10,350) | under 150,000 | `make top-run TEST=accept_rs`, the line of `make top-cycles` |
| sustained read rate, 16 reads, 150-cycle latency | 1.000 beat a cycle | at least 0.95 | `make test-axi` |
| data path read rate beside a stalled loader | 0.999 beat a cycle | at least 0.95 | `make test-axi` |
| peeling rate, IRA decode at ε = 0.40 | 2.90 cycles a peeled edge, 2.00 counting the pivot edge of each resolution | one edge every two cycles | `make test-peel` |
| structure phase of the team code, ε = 0.40 and 0.44 | 10,632 and 11,666 cycles, 15,030 for a 0.44 pattern with 4 inactivations | none | `make test-peel` |
| dense elimination | 2 cycles a row, 1 cycle a determinacy test | bounded per row | `make test-dense` |
| RS inversion, (255, 223) with 32 erasures | 9,718 cycles | none | `make test-gfinv` |
| worst estimated setup slack at 12.5 ns | +0.069 ns | no negative slack | `make synth` |
| area of `pen_top` | 48.97 mm² (41.13 mm² SRAM) | none | `make synth` |

`make mutants` on the integrated RTL killed 40 of the 45 deliberate test
bugs of `dv/mutants/mutants.tsv` (one of them by an equivalence proof). Two
are waived with their reasons and the lines of three are gone
([doc/known_issues.rst](doc/known_issues.rst)). Coverage and formal proofs were
last measured before the final integration (line and branch coverage 98.1%
and 98.6% by `make coverage`, 27 formal tasks by `make formal`) and are not
claimed for the final RTL.

The decode pattern at ε = 0.40 needs no inactivation, so its dense step and
pass 2 fetch nothing. A pattern at ε = 0.44 with 6 inactivations
(`make top-run TEST=accept_decode ARGS="+permille=440 +sched_beats"`) fetched
217,024, 3,456 and 101,568 beats in the three parts and took 561,518 cycles.
The beat counts are made in simulation only, from the FETCH operations that
the scheduler issues.

The encode is bound by the symbol engine, which executes one beat of one
operation a cycle. Its data phase took 363,774 of the 463,224 cycles. In that
phase the engine ran 227,392 fetched beats, 65,472 slot beats (each parity
segment takes its predecessor from the symbol buffer) and 65,536 stored beats,
358,400 beats in all, and the scheduler had no operation ready in only 33
cycles. The memory-bound minimum of the same phase is its 227,392 read beats.
The rest of the job is the structure phase, the bitmap and, because the test
uses trailers, the commit copies of 1,024 segments of 65 beats.

The codeword error rate of the IRA code against erasure probability is
measured on the RTL by `make top-cer`, from the records of DECODE jobs with
RESTORE_PARITY on 16-byte segments. A pattern counts as an iterative failure
when its record reports an inactivation or is not COMPLETE, and as an ML
failure when it is not COMPLETE. Every record is also checked against the
reference model. The run below has 30 patterns a point, with seed 1.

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

The reference model prints the same table with more patterns a point
(`make model-cer`).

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
