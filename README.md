# Peniche-FEC

Peniche-FEC is a packet-layer erasure codec for deep-space store-and-forward
links. It rebuilds lost segments of coded blocks that sit in external memory.
Software posts job descriptors to a ring in memory, and the engine loads code
profiles, decodes and encodes blocks, and writes one completion record per job
in posting order.

```
            APB4                                   AXI4 (128-bit, 40-bit address)
             |                                                 ^
       +-----v-----+     +-----------+     +-------------------+--------------+
       | pen_regs  |<--->| pen_jobq  |<--->|            pen_axi               |
       +-----------+     +--+-----+--+     | 16 reads, 8 writes, reorder buf  |
         irq   ^            |     |        +--^------^-------^--------^-------+
               |            |     |           |      |       |        |
               |     +------v--+  |   +-------+--+   |       |        |
               |     |pen_peel |<-+-->|pen_codemem|  |       |        |
               |     +----+----+  |   +-----------+  |       |        |
               |          |       |   profiles, pools|       |        |
               |     +----v-----+ |                  |       |        |
               |     |pen_sched |-+                  |       |        |
               |     +----+-----+                    |       |        |
               |          | symbol operations        |       |        |
               |     +----v-----+                    |       |        |
               |     | pen_xeng |--------------------+-------+--------+
               |     +----------+  MAC lanes, symbol buffer, CRC-32, fence
               |
       SEC-DED events from every RAM (pen_edac wrappers)
```

## Features

See [doc/known_issues.rst](doc/known_issues.rst) for what is not yet built.

## Build and test

The tool commands live in [tools/](tools/README.rst). The checks run by
continuous integration are:

```
make lint    # Verilator -Wall and slang on each shipped build
make test    # unit, model and top-level tests
make elab    # synthesis elaboration: no latch, loop, undriven or multiply driven net
```

`.ci/run` installs the Python packages of the checks and runs all three.

## Documents

| Document | Content |
|---|---|
| [doc/interface.rst](doc/interface.rst) | ports, registers, descriptors, records, memory formats |
| [doc/units.rst](doc/units.rst) | units, their interfaces and RAMs |
| [doc/verification.rst](doc/verification.rst) | test plan and cover points |
| [doc/design_review.rst](doc/design_review.rst) | review findings and the tests that cover them |
| [doc/known_issues.rst](doc/known_issues.rst) | failing tests, missed targets, features not yet built |
