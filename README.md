# Bharuch-L2

Bharuch-L2 is one coherent L2 cache slice with its ring stop, for a GPU of four compute
chiplets with two slices each. A slice holds 512 KiB in 16 ways of 128-byte lines, keeps 64
misses in flight and stays coherent with the other seven slices by token counting over two
counter-rotating rings. There is no directory. A miss that keeps losing its race becomes a
persistent request, which bounds how long any request can starve. The design is hand-written
SystemVerilog for one 384 MHz clock in ASAP7.

```
                 crossbar (64-byte sectors)             APB     irq
                        |        ^                       |       ^
                        v        |                       v       |
               +----------------------+   +--------------------------+
               |      front end       |   |        registers         |
               | input queue, replay  |   +--------------------------+
               | queue, release path  |
               +----------------------+
                 |            ^      ^
                 v            |      |
  +--------+   +--------------------------------+   +-----------------+
  |  WCB   |<->|  pipeline P0..P4               |<->|   MSHR file     |
  | 16 x   |   |  tag array (1R1W per way)      |   | 64 entries x 8  |
  | 128 B  |   |  data array (2 x 512-bit bank) |   | targets, timers |
  +--------+   |  victim choice, atomic ALU     |   +-----------------+
               +--------------------------------+     |          ^
                 ^         ^          |               v          |
         snoops  |  forwards|          | replies   +-------------------+
  +--------------+  +-------------+    |           | persistent table  |
  | snoop queue, |  |             |    |           | one entry a slice |
  | dup tags     |  |             |    |           +-------------------+
  +--------------+  |             v    v                   ^
          ^         |        +-------------------------------------+
          |         +--------|             ring stop               |
          +------------------|  request, response, credit classes  |
                             |  both rings, credits, reservation   |
                             +-------------------------------------+
                                  ^   |               ^    |
                 clockwise ring --+   +--> ...   ...--+    +--> counter-clockwise ring
                                         |
                                  +--------------+      +------------------+
                                  |  home agent  |----->| AXI4 to the HBM  |
                                  |  token filter|      | controller       |
                                  +--------------+      +------------------+
```

## Features

- 512 KiB, 16 ways, 128-byte lines, tags with a 4-bit token count, owner, dirty and
  data-valid bits, data in two one-port banks of 512 bits.
- Token counting with 8 tokens a line, migratory sharing, persistent requests after a timeout
  and two retries with random backoff.
- 64 MSHRs, each merging up to 8 loads, with a hold of at most 14 passes when a miss is met.
- 16-entry write-combining buffer with byte masks, load forwarding and device-scope
  acknowledgement on drain.
- Workgroup, chiplet and device scopes, with acquire and release on a side path.
- Ring stop for two rings of request, response and credit classes, credited ejection, and slot
  reservation against injection starvation.
- Home agent with an AXI4 512-bit master, memory's tokens on the user bits and a memory-token
  filter.
- APB registers with an error log and interrupt. Far atomics and a destination-set predictor
  can each be removed at build time.

The ports, registers, memory contract and crossbar rules are in `doc/interface.rst`. The
protocol is in `doc/protocol.rst`, the test plan in `doc/verification.rst` and the review
findings in `doc/design_review.rst`. The register header for software is `sw/bhr_l2_regs.h`.

## Using it

You need Verilator, slang, Python 3 and the tools listed in `tools/README.rst`, which also says
which tool runs each step. The test command is:

```
make test
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build and size |
| `make test` | every self-checking unit and system test, in the simulator |
| `make elab` | synthesis reads the design and finds no latch, loop, undriven or multiply driven net |
| `make model` | the Murphi protocol and pipeline models (not run in CI) |
| `make synth` | synthesis and timing of the full 512 KiB slice |
| `make pnr` | place and route of a 64 KiB, 4-way slice from the same config and SDC |

`make test TESTS=pattern` runs the tests whose names match.

## Measured results

Results are filled in as the targets are measured.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Chiplet-scope read hit | 8 cycles, one per cycle | not measured | `make test` |
| Remote-owner read, neighbouring chiplet | 48 cycles | not measured | `make test` |
| Remote-owner read, opposite chiplet | 48 cycles | not measured | `make test` |
| Device release, empty buffer | 4 cycles | not measured | `make test` |
| Hammer, every request | 2,000 cycles | not measured | `make test` |
| Clock, full slice | 384 MHz | not run | `make synth` |
| Layout, 64 KiB slice | routed, no DRC, no negative slack | not run | `make pnr` |

## Known issues

- The design is being built. The list is kept current with each landing.
