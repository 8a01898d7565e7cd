# Peniche-FEC

Peniche-FEC is a packet-layer erasure codec for deep-space store-and-forward
links. It rebuilds lost segments of coded blocks that sit in external memory.
Software posts 64-byte job descriptors to a ring in memory. The engine loads
code profiles, decodes and encodes blocks of binary LDPC and IRA codes, and
writes one completion record per job, in posting order, with an unrecovered
bitmap beside it. The block has an APB4 register slave, a 128-bit AXI4 master
with 40-bit addresses and one level interrupt, all on one 80 MHz clock, and
targets IHP SG13G2 with its SRAM macros.

```
         APB4                                        AXI4 master
          |                                   128-bit data, 40-bit address
    +-----v-----+      +------------+      +--------------------------------+
    | pen_regs  |<---->| pen_jobq   |<---->| pen_axi                        |
    | registers |      | fetch, 8   |      | 16 reads, 8 writes, reorder    |
    | irq, stats|      | contexts,  |      | buffer, 4 KiB split            |
    +-----+-----+      | records    |      +--^-------^---------^--------^--+
          |            +--+------+--+         |       |         |        |
        o_irq             |      |            |loader |bitmap   |data    |
                          |  +---v--------+   |       |         |        |
                          |  | pen_codemem|---+       |         |        |
                          |  | 4 profiles,|           |         |        |
                          |  | edge pools |           |         |        |
                          |  +--+------+--+           |         |        |
                          |     |col   |row           |         |        |
                     +----v-----v-+  +-v----------+   |         |        |
                     | pen_peel   |->| pen_sched  |   |         |        |
                     | structure  |  | symbol op  |   |         |        |
                     | phase      |  | program    |   |         |        |
                     +-----+------+  +-----+------+   |         |        |
                           |               |          |         |        |
                           +---------------+----------+         |        |
                                           |                    |        |
                                     +-----v--------------------+--------+--+
                                     | pen_xeng: four MAC lanes, symbol     |
                                     | buffer, CRC-32, write gather, fence  |
                                     +--------------------------------------+

    Every RAM sits behind the SEC-DED wrappers of pen_edac.
```

## Features

Built and tested at the top level:

* APB4 register map, interrupt, statistics and error counters.
* Submission and completion rings with phase bit, full-ring stall, ring
  wrap, record visibility ordering and ring-error halt and recovery.
* Descriptor checks, in-order dispatch to the coding datapath and to the
  profile loader, profile hazards and the reservation of pool ranges.
* Profile loading with validation (bounds, overlaps, pointers, indices and
  the agreement of the two edge orders) into four slots of a shared
  65,536-edge pool. RS profiles load and validate, but RS decoding is not
  built.
* Binary DECODE and ENCODE by peeling, with segments of 16 bytes to 64 KiB,
  optional CRC-32 trailers (Proximity-1 polynomial), commit copies, restore
  parity and the unrecovered bitmap, including more than 4,096 erasures.
* CRC re-decode: a segment that fails its CRC becomes an erasure and the
  block is decoded again, up to the retry limit.
* AXI4 master with 16 reads and 8 writes outstanding, reordering by ID, a
  response queue for each read requester, 4 KiB splitting, error responses
  and draining.
* SEC-DED on every RAM with corrected and uncorrectable counts, SRAM macro
  mapping for IHP SG13G2, and the address fence of the symbol engine.
* ABORT of a queued job, of a running job or load, and of a completed one.
* Background scrubber of the profile RAMs, paced by `SCRUB_INTERVAL`.

Not yet built: inactivation with dense elimination (so decoding is
iterative only) and RS decoding. [doc/known_issues.rst](doc/known_issues.rst) lists these with the
tests that fail until they are built.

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
| `make mutants` | 30 deliberate one-line RTL faults, each run on a copy against its test | yes |
| `make coverage` | line and branch coverage of the RTL, at least 90% | no |
| `make formal` | SymbiYosys proofs at small sizes | no |
| `make synth` | synthesis of `pen_top` at 80 MHz, slow corner | no |

`.ci/run` installs what it uses that the machine may lack (`g++`, `make` and
`python3-venv` from Debian, and galois and reedsolo from PyPI in a virtual
environment under `build/`), checks that Verilator, slang, Verible, sby and
eqy are present, and runs lint, test, elab and mutants. It gives itself a
fresh home folder when `HOME` is unset or empty. On the shared 8-core
machine, with `NPROC=3` and `TOP_JOBS=2` rather than the defaults, `make
test` took 11 min 46 s, `make lint` about one minute and `make elab` two
seconds. The aim for the three at the default parallelism is ten minutes,
which was not measured. Coverage and formal proofs take longer and run
outside CI, as `make coverage` and `make formal`. Coverage needs `lcov`
(`apt-get install -y lcov`), whose `lcov` and `genhtml` read the report that
`verilator_coverage` writes.

## Measured results

The figures below were measured on the RTL with the 150-cycle memory model,
on the team's (2,048, 1,024) IRA code.

| Measurement | Result | Target | Measured by |
|---|---|---|---|
| IRA decode, ε = 0.40, 1,024-byte segments | 347,317 cycles | under 800,000 | `make top-cycles` |
| IRA encode, 1,024-byte segments | 462,096 cycles | under 500,000 | `make top-cycles` |
| whole-block recovery at ε = 0.44 | 579 of 1,000 | at least 99% | `make top-cycles` (missed, needs inactivation) |
| RS (255, 223), 32 erasures | not built | under 150,000 | `make top-cycles` |
| sustained read rate, 16 reads, 150-cycle latency | 1.000 beat a cycle | at least 0.95 | `make test-axi` |
| data path read rate beside a stalled loader | 0.999 beat a cycle | at least 0.95 | `make test-axi` |
| data path read rate beside a loader taking one beat in eight | 0.888 beat a cycle, loader 0.111 | at least 0.95 of the bus time the loader leaves | `make test-axi` |
| peeling rate, IRA decode at ε = 0.40 | 2.14 cycles an edge | one edge every two cycles | `make test-peel` |
| line and branch coverage (lcov summary) | 98.1% and 98.6% | 90% | `make coverage` |
| formal proofs at small sizes | 27 tasks passed, three of them bounded | every proof passes | `make formal` |
| deliberate one-line RTL faults | 30 of 30 killed, 1 of them by an equivalence proof | none survives | `make mutants` |
| worst estimated setup slack at 12.5 ns | +0.069 ns | no negative slack | `make synth` |
| area of `pen_top` | 48.97 mm² (41.13 mm² SRAM) | none | `make synth` |

The codeword error rate of the IRA code against erasure probability, for
iterative and maximum-likelihood decoding beside the Singleton bound, is
printed by the reference model (`make model-cer`). It is not yet measured on
the RTL, because the RTL decodes iteratively only.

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
