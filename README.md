# Bharuch-L2

Bharuch-L2 is one coherent L2 cache slice with its ring stop, for a GPU of four compute
chiplets with two slices each. A slice holds 512 KiB in 16 ways of 128-byte lines, keeps 64
misses in flight and stays coherent with the other seven slices by token counting over two
counter-rotating rings. There is no directory. A miss that keeps losing its race becomes a
persistent request, which bounds how long any request can starve. The design is hand-written
SystemVerilog for one 384 MHz clock in ASAP7.

The repository also holds the die-to-die link controller `bhr_d2d_link`, which carries both
rings across one chiplet boundary with a CRC on every flit and go-back-N replay. Each boundary
has two instances, one on each die.

This tree is release 1.0 of the slice (the `ID` register reports version 0x10) with later
correctness fixes and the link controller added. The link has not been released, and the
sign-off gaps of both blocks are listed under Known issues.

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
                             |  queues in register files, credits  |
                             +-------------------------------------+
                                  ^   |               ^    |
                 clockwise ring --+   +--> ...   ...--+    +--> counter-clockwise ring
                                         |
                                  +--------------+      +------------------+
                                  |  home agent  |----->| AXI4 to the HBM  |
                                  |  token filter|      | controller       |
                                  +--------------+      +------------------+
```

The link controller sits between a slice's ring stop and the die-to-die PHY:

```
   slice 2c+1 (die c)                                         slice 2c+2 (die c+1)
   ring out ---> +-------------------+   flits    +-------------------+ ---> ring in
                 | link A            |----------->| link B            |
                 | pair, number, CRC |            | CRC and sequence  |
                 | replay buffer     |            | check, receive    |
                 | (64 pairs, RAM)   |<-----------| queue, bubbles    |
   ring in  <--- | receive queue     |   acks,    | replay buffer     | <--- ring out
                 +-------------------+   NAKs     +-------------------+
                      APB, irq, link_up                APB, irq, link_up
```

## Features

Slice:

- 512 KiB, 16 ways, 128-byte lines, tags with a 4-bit token count, owner, dirty and
  data-valid bits, data in two one-port banks of 512 bits.
- Token counting with 8 tokens a line, migratory sharing, persistent requests after a timeout
  and two retries with random backoff.
- 64 MSHRs, each merging up to 8 loads, with a hold of at most 14 passes when a miss is met.
- 16-entry write-combining buffer with byte masks, load forwarding and device-scope
  acknowledgement on drain.
- Workgroup, chiplet and device scopes, with acquire and release on a side path.
- Ring stop for two rings of request, response and credit classes, credited ejection, slot
  reservation against injection starvation, packet payloads in register-file macros, and link
  bubbles passed untouched.
- Home agent with an AXI4 512-bit master, memory's tokens on the user bits, a memory-token
  filter and 64 takes, whose responses to each cache take its credits in the order they became
  ready.
- APB registers with an error log, an interrupt and 19 saturating performance counters. Far
  atomics and a destination-set predictor can each be removed at build time.

Link controller:

- Moves ring beats in aligned pairs, one pair per flit of 1,361 bits, with a CRC-32C over the
  whole flit.
- Go-back-N replay from a 64-pair buffer on a NAK or an acknowledgement timeout, duplicates
  discarded without a NAK, and a limit of 32 unacknowledged pairs.
- Anonymous link bubbles when no pair is ready, so the number of real pairs on a ring is fixed
  at link-up.
- Adds 3 register stages to a beat with no errors, so a crossing over a 4-cycle channel stays
  at 8 cycles.
- Initialization handshake, a link-up output for the device's memory-ready, link down on the
  retry limit or a peer restart, and an APB block with an error log, an interrupt and counters.

The slice's ports, registers, memory contract and crossbar rules are in `doc/interface.rst`,
its protocol in `doc/protocol.rst`, the test plan in `doc/verification.rst` and the review
findings in `doc/design_review.rst`. The link is specified in `doc/d2d_link.rst`. The register
headers for software are `sw/bhr_l2_regs.h` and `sw/bhr_d2d_regs.h`.

## Using it

You need Verilator, slang, Python 3 and the tools listed in `tools/README.rst`, which also says
which tool runs each step. `make model` also needs rumur, which Debian packages as `rumur`.
The test command is:

```
make test
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build and size of the slice, and on the link |
| `make test` | every self-checking unit and system test, in the simulator |
| `make coverage` | the same tests in Verilator, with 90 % of rtl/ lines and branches and every cover point required |
| `make formal` | the slice's unit token proofs and the link's delivery proof, at small sizes |
| `make mutants` | the planted one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make elab` | synthesis reads the slice and the link and finds no latch, loop, undriven or multiply driven net |
| `make model` | the Murphi protocol, pipeline and link models (not run in CI) |
| `make synth` | synthesis and timing of the full 512 KiB slice |
| `make synth-link` | synthesis and timing of the link |
| `make pnr` | place and route of every block: the 64 KiB, 4-way slice whole (`make pnr-slice`) and the link whole (`make pnr-link`), each with its timing check and proof |
| `make gate` | the 64 KiB netlist from unknown state: a reset check on one slice and a system test on eight (not run in CI) |

`make test TESTS=pattern` runs the tests whose names match. CI (`.ci/run`) runs lint, test,
elab, coverage, mutants and formal on a clean clone.

## Measured results

The cycle figures are printed as `MEASURE` lines by the system tests, which `make test` runs on
the eight-slice testbench with a 150-cycle HBM model. The `sys_*` tests use the testbench's
8-cycle die-to-die crossing, and the `sys_link_*` tests put eight link instances with a 4-cycle
channel in its place. Each figure is the worst over the runs named.

| Figure | Target | Measured | Make target (test) |
| --- | --- | --- | --- |
| Chiplet-scope read hit | 8 cycles, one per cycle | 6 cycles, no stall cycle in a stream of hits | `make test` (`sys_measure_hit`, `sys_link_measure_hit`) |
| Remote-owner read, opposite chiplet | 48 cycles | 47 cycles, every owner and reader pair, both parities, seeds 1 to 4, with the crossing model and with the links | `make test` (`sys_measure_remote_s1` to `_s4`, `sys_link_measure_remote_s1` to `_s4`) |
| Remote-owner read, neighbouring chiplet | 48 cycles | 29 cycles | `make test` (same tests) |
| Remote read, first attempt to a wrong predicted holder | none of its own | 180 cycles | `make test` (`sys_measure_mispredict`) |
| Remote read, opposite chiplet, predictor off | none of its own | 48 cycles | `make test` (`sys_measure_mispredict`) |
| Device release, empty buffer | 4 cycles | 2 cycles | `make test` (`sys_measure_release`, `sys_link_measure_release`) |
| Acquire and workgroup or chiplet release behind requests to a missing line | 4 cycles | 2 cycles, 3 in random traffic, 4 beside streams of side-path requests | `make test` (`sys_side_acquire`, `sys_side_release`, `sys_side_random`, `sys_side_stream*`) |
| Load, store acknowledgement and device release beside a side-path request in every cycle | none of its own (the request bound) | at most 2 cycles over the same request alone, behind streams of 1,000 and 3,000 cycles, and at most 12 over it in random streams | `make test` (`sys_side_stream`, `sys_side_stream_release`, `sys_side_stream_random_s1`, `_s2`) |
| Hammer, every request, every MSHR of every slice busy for the whole run | 2,000 cycles | 1,302 cycles (four hot lines), 1,251 (one hot line), 1,264 with response and AXI backpressure | `make test` (`sys_hammer_busy`, `_one_line`, `_backpressure`) |
| Hammer with a third of the requests on four hot lines and no cap on them | 2,000 cycles | 718 cycles. The port closes while a hot line fills its parking slots, so the MSHRs are not all busy | `make test` (`sys_hammer_uncapped`) |
| Hammer in batches, hot line, hammer under backpressure | 2,000 cycles | 894 cycles with the crossing model, 980 with the links, 877 on one hot line, 891 under backpressure | `make test` (`sys_hammer`, `sys_link_hammer`, `sys_hot_line`, `sys_hammer_backpressure`) |
| Any request, against the protocol specification's bound | 318,768 cycles at reset values on an idle ring, checked as 357,168 | 3,614 cycles worst, in the same-line stress runs | `make test` (every `sys_*` test) |
| Home replies toward one cache, 96 cold loads from one slice to one home in three rounds, and the busy hammer | in the order their data returned, behind the earlier responses to that cache | in order in both, the longest wait of a reply after its data 586 cycles | `make test` (`sys_home_credits`, `sys_home_credits_hammer`) |
| Crossing through two link instances and a 4-cycle channel | 8 cycles | 8 cycles on every link, also when links come up at different times | `make test` (`sys_link_lr1_crossing`, `sys_link_lr6_late_up`) |
| Link beat latency, instance input to peer output | 7 cycles (3 stages and the channel) | 7 cycles, and one DATA flit every cycle with a backlog | `make test` (`d2d_clean`) |
| Link CRC, planted errors of 1 to 3 bits and bursts up to 32 bits | every one detected | 1,096 of 1,096 detected, checked against a C reference | `make test` (`d2d_crc_plant`) |
| System with link errors | every load correct | passed at 2,000 and 10,000 ppm corrupted flits with 1,000 and 5,000 ppm lost | `make test` (`sys_link_errors`, `sys_link_errors_heavy`) |
| Line coverage of rtl/ | 90 % | 98.8 % (1,839 of 1,861), and all 21 cover points of the test plan hit | `make coverage` |
| Branch coverage of rtl/ | 90 % | 99.1 % (1,323 of 1,335) | `make coverage` |
| Token conservation, unique owner, writer holds every token | proved at 3 slices, 2 lines, 3 tokens | not proved. The unit accounts pass bounded checks from reset (ring stop 4 cycles, home agent 11, cache agent 10), and their k-induction steps do not close | `make formal` |
| Every persistent request completes within a stated bound | proved | not proved. The bound is argued in the verification guide and checked in simulation | `make formal`, `make test` |
| Link delivers every pair once and in order, channel free to corrupt | proved | bounded to 24 cycles from reset, which does not reach a sequence wrap. The unbounded tasks did not close | `make formal` |
| Murphi message, pipeline and link models | no error, each run within five minutes | every run passed, the link model in 909,948 states | `make model` |
| Planted faults | 30 per draw, at most 2 waived | 59 faults in two draws (row 20 of the slice's draw left the table when its line was removed): 52 killed, 4 proved equivalent by eqy (24, 25, 49, 57), 3 waived and surviving (13 of the slice's draw, 39 and 51 of the link's) | `make mutants` |
| Clock, full slice, slow corner | 384 MHz (2,604 ps) | met with 110 ps of setup slack by the synthesis estimate, 300,782 cells, 53,100 registers, 64 data and 391 register-file macros | `make synth` |
| Size, 64 KiB slice | about 200,000 cells | 266,940 cells, 48,755 registers, 343 macros, clock met with 136 ps by the synthesis estimate | `make build/small/bhr_l2_slice.v` |
| Clock, link, slow corner | 384 MHz | met with 1 ps of setup slack by the synthesis estimate, 36,866 cells, 5,026 registers | `make synth-link` |
| Layout, 64 KiB slice | routed, no DRC, no negative slack at either corner | routed whole with no DRC, antenna or wiring fault (366,400 cells, 343 macros). Setup +102.6 ps slow, +336.6 ps fast, hold +33.1 ps slow, +16.5 ps fast | `make pnr-slice` (part of `make pnr`) |
| Layout, link | routed, no DRC, no negative slack at either corner | routed whole with no DRC, antenna or wiring fault (60,302 cells, 50 macros). Setup +184.6 ps slow, +406.2 ps fast, hold +26.2 ps slow, +16.9 ps fast | `make pnr-link` (part of `make pnr`) |
| Routed netlists equal to their RTL | proved | the slice (in 279 s) and the link (in 144 s), each against its RTL | `make pnr` |
| 64 KiB netlist from unknown state | every control output known after reset | passed on this RTL (411 cycles, none unknown), and eight copies passed `sys_smoke`. `make gate-fault` failed the check on a copy whose front end lost its resets, as it must | `make gate`, `make gate-fault` |

`make pnr` lays out every block whole, each from one config and SDC: the 64 KiB slice with
`syn/config.mk` and `syn/constraints.sdc`, and the link at full size with `syn/d2d/config.mk` and
`syn/d2d/constraints.sdc`. Every unit of the slice is laid out within the slice. The layout
times each corner in a mode of its own, so that the port clock of the constraints takes each
corner's clock tree latency, and a hook keeps M5 routing off the pins of the RAM macros.
`tools/README.rst` gives the details.

## Known issues

Each line names a missed target, a step not done or a weakness found, with its reason.

Slice:

- The layout times each corner in a mode of its own from clock tree synthesis on. Placement
  before that times the slow corner alone, and the stock per-step reports, which stop where a
  design has two timing scenes, are left out, so the corners are reported only by the final
  check of `make pnr`.
- The M5 routing blockages over the RAM macros' pins lie across supply straps. The router's
  own check of the routed slice lists 75 strap-to-blockage shorts and spacings on M5 and leaves
  them out of its count. A blockage carries no metal and is not written to the layout, so these
  are no faults of the wires, but no separate DRC deck was run on the GDS.
- The 64 KiB slice synthesizes to 266,940 cells, above the 200,000 aimed at. The rest sits
  mainly in the MSHR file, the pipeline and the write-combining buffer. The front end's queues
  were not moved into RAM.
- The P4 write-data select into the data macros is still not registered, because writing the
  data array at P5 needs arbiter and pipeline changes.
- The ring response inputs still reach each queue's read pointer, its macro read address and
  the credit counts through ejection in one cycle. Registering the pop raised the hammer latency
  by about 100 cycles, so it was not kept.
- `make formal` does not prove the token properties. The ring stop, home agent and cache agent
  accounts pass bounded checks from reset to 4, 11 and 10 cycles, which is too short to matter
  for the ring stop. Their k-induction steps (`stop`, `home`, `cache_tokens`, `cache_writer`)
  find states that no run from reset reaches and fail. They run as known failures of the target.
- The progress bound of persistent requests is argued in `doc/verification.rst` and checked in
  simulation only. No formal cover trace reaches a PDEACT, and the whole-system tasks run out
  of memory and are not run.
- These assumptions of the unit proofs are not checked on the unit that drives them: credits per
  source, ring routing, where credit returns come from, sorting of ejected packets by agent, and
  the ranges of snoop and persistent-table inputs.
- The request bound of the protocol specification is 318,768 cycles at reset values on an idle
  ring, dominated by the queue for a slice's one persistent slot, and the worst request measured
  is 4,416 cycles, so the check adds little beyond the watchdog. Three of its terms are taken
  as given, not derived. Admission assumes that P0 takes a new crossbar request at least once
  in every 16 cycles, because a hold pass or a fill can take a freed response slot first. The
  ring stop's wait for a transient request has no figure under traffic, because a flit that a
  stop refuses keeps its reserved slot, and the testbench checks with 51 cycles. A hold is taken as 8 cycles a pass, but it also waits for the replays of its
  parked requests and for response slots. An assertion of that figure failed in the same-line
  stress runs with response backpressure. The figure also leaves out the home's wait to send a
  response in its turn, because that wait assumes that caches pop their responses as they arrive
  and that a stop's cache side does not take every freed credit.
- The home's lookup does not drop a transient request for a line that has a valid persistent
  entry, although the Home agent section of the protocol specification says it does, so memory's
  tokens go to the requester, which passes them on to the persistent winner.
- A home takes no response credit before it issues a read. Its `RSP_MEMWAIT` and reply wait for
  credits toward their cache behind the earlier responses to that cache, so a reply can wait
  hundreds of cycles after its data (586 in `sys_home_credits`), and memory's tokens wait with
  it.
- A request waiting for a free MSHR or a free way is not ordered against newer requests, so the
  request bound does not strictly cover it.
- The MSHR ends a MEMWAIT hold of its timer on any update of its line, not only on memory's
  reply. Retries then come earlier, which costs traffic, not correctness.
- The crossbar port closes to every request while one line has its 4 parking slots taken, as
  the interface's per-line limit requires of a port whose ready cannot depend on the request. A
  hot line parked behind a contended miss therefore stalls the other lines at that port. With a
  third of the traffic on four hot lines and no cap on them, the MSHRs are never all busy
  (`sys_hammer_uncapped`), so the busy hammer tests keep at most 3 requests of a hot line open
  at a slice.
- The crossbar port closes to every request while two side answers wait, so that each side
  answer still leaves within 4 cycles. A stream that mixes read hits and acquires in every
  cycle is therefore not accepted in every cycle. No target is broken.
- An atomic that waits for a response slot under crossbar backpressure holds back every younger
  request of its line, because requests to one line are performed in acceptance order.
- The hammer targets are met with a margin of about 700 cycles. The snoop intake (one snoop a
  cycle per stop) and the one hold sequencer per slice are both near saturation, and snoops
  still go round the ring when a stop's 4-entry snoop queue is full.
- `sys_order_atomic_contended` and `sys_side_random` exposed their faults on about one seed in
  nine and only at 12 streams, so their passing is weak evidence.
- The MSHR testbench takes the send unit's own pick to decide whether a clean miss had to leave
  in its allocation cycle, because its model does not track which entries wait to send.
- The register block's `apb_pready_o` is high during reset, so a transfer completes while the
  logic behind it is in reset (a write has no effect). The link's register block does the same.
- `sys_axi_errors_wcb_parked_small` runs on the 64 KiB build only, because it must hold every
  way of a set.
- The Murphi run in which evictions race persistent activations starts one miss from a shared
  line. A run with two misses did not finish within five minutes.
- `sys_evict_race` sees a persistent activation meet a token return only while the return's
  AXI write is outstanding, never while the return is still on the ring.
- A snoop that finds no free response credit toward its requester is dropped, and with one
  credit left the cache gets it only every other cycle. A first attempt can then cost a full
  timeout, although dropping a transient request is safe.
- The MSHR testbench cannot see when a hold decides on a new attempt, so between the end of a
  hold and the new request it accepts a memory error being taken or not.
- The coverage run leaves out the builds without atomics or the predictor and the 64 KiB size,
  which run in `make test` only, because each would need a system model of its own.
- Mutants 39 and 51 of the link's draw are waived. Without the framing lock the receiver keeps
  following its transmitter's input, which gives the same output whenever that input
  alternates, and only an input that breaks the framing rule could tell them apart.
- Mutant 13 is waived. It changes a reset value that matters only in the cycle after reset,
  which the partitioned equivalence proof cannot see.

Link:

- A delay of a ring's first pairs after link-up adds real pairs for good, because receivers
  create empty pairs until their first pair arrives (review case LR-7). A lost first DATA flit
  and its lost NAK leave every clockwise crossing of link 0 at 74 cycles (`sys_link_lr7_first_lap`,
  `known`), and a lost first DATA flit alone at 22 cycles (`sys_link_lr7_single_error`, `known`).
  A delay of more than about 28 cycles overflows a receive queue.
- `sys_link_side_reset` (`known`): a reset of one side of one link stops the pair heads on that
  die's other ring, so the other link of the die fails its framing assertions before the device
  reset that must follow.
- A NAK for a resend of a lost last pair is ignored under the rule for NAKs already answered, so
  recovery waits for a second acknowledgement timeout (review case LR-9). No directed test.
- The link proof is bounded to 24 cycles from reset and does not reach a sequence wrap. The
  unbounded tasks did not close. The proof covers the pair-level core with a one-flit channel,
  not the top's framing, bubbles or registers, and no liveness.
- The Murphi link model leaves out the handshake, framing, cycle timing, the retry count and
  link down, data in the reverse direction, and more than one link on a ring.
- The link meets the clock by 1 ps by the synthesis estimate. The CRC trees synthesize as
  chains of full-adder cells of about 1.5 ns.
- The link's `link_up_o` has a minimum output delay of 0 and the slice's `mem_ready_i` a minimum
  input delay of 52 ps, and the device's memory-ready logic sits between them, so neither
  sign-off covers those 52 ps if that logic adds no delay.
- The link's counters, `IRQ_STATUS` and `ERR_LOG` update one cycle after their event.
- A pair whose acknowledgement arrived in the last two cycles can be sent once more as a
  duplicate, which the receiver discards.
- The unit testbench compares `CNT_BUBBLES` within one pair and `BUF_HWM` within two, and takes
  `CNT_REPLAYS` as a lower bound once a go-back falls within two cycles of a `CTRL` or
  `ACK_TIMEOUT` write. In `d2d_regs` the RTL counted 25 replays against the reference's 24.
- Verilator counts none of the lines of `bhr_d2d_crc.sv`, whose only lines are constant
  functions, and one branch of `bhr_d2d_ctrl.sv` is never taken.
- The specification's first-lap case of 40 cycles on an 18-slot loop is not run. `d2d_first_lap`
  uses 12 cycles on a 24-slot loop.
- The system runs inject only errors that the CRC detects. An error that escapes the CRC is
  shown only by the proof harness, on a copy of its channel.
- The unacknowledged limit cannot be reached in the eight-slice system (18 real pairs against
  32), so only the unit tests reach it.
- The system tests' token checks do not see tokens inside links or channels, and the crossing
  check times only slots that carry a flit or a reservation.
