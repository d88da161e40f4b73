Verification
============

The slice is verified at the top level in an eight-slice system: four chiplets of two
``bhr_l2_slice`` instances each, joined by the two rings, with crossbar, die-to-die and HBM
models around them. Loads are checked against a scoped memory model written in C and called over
DPI. The testbench uses only the ports and the package, so it reads no RTL state, and every
expected value comes from the model or from the test's own arithmetic.

The system testbench lives in ``dv/sys`` and the model in ``dv/model``. Unit testbenches of the
harder units sit beside them in ``dv`` (see Unit testbenches).

System testbench
----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - What it does
   * - Rings
     - Slices sit on both rings in id order. An on-die hop is a direct connection. Between slice
       2c+1 and slice 2c+2 (mod 8) both rings pass through 7 register stages in addition to the
       stop's own register, so a crossing costs 8 cycles stop to stop. The stages carry every
       struct unchanged and are cleared by reset. A trip round either ring takes 36 cycles.
   * - Crossbar models
     - One request queue per slice port and any number of request streams per chiplet. A line goes
       to ``cache_slice(c, line)``. A release, and also an acquire, goes to both slices of the
       chiplet and completes when both have answered. Ids are drawn from a free pool per port.
       Response backpressure is random, with the percentage set by ``+rsp_stall=N``. A test can
       also hold one port's response ready low, and can hold a port's next request back while it
       has a set number of requests open.
   * - HBM models
     - One AXI4 slave per chiplet with one port per slice. Both ports share one memory image and
       are served in a fixed order within a cycle, and a transaction keeps its port and id.
       Reads and writes are performed in the order they complete at the controller: a read when
       its address is accepted, a write when its last data beat arrives. Responses follow 150
       cycles later, or after a read latency that the test sets, with many transactions in
       flight. AR, AW and W ready and B valid are held low at random (``+axi_stall=N``), and
       chosen reads or writes return SLVERR, or DECERR for reads where a test asks for it. The
       controller implements the memory contract of the interface specification: metadata
       starts at all T tokens with the owner, a read takes the tokens, a failed read leaves
       them, and a write adds them even when it fails. A failed write leaves the data unchanged,
       and its line is then left out of the model's checks.
   * - Memory-ready
     - Each controller raises its own ready a set number of cycles after reset. Every slice gets
       the AND of the four, gated by reset.
   * - Register driver
     - Two-phase APB transfers on each slice's register port. The interrupt is checked after
       each enable and clear.

Checkers
~~~~~~~~

Every test runs these checks on every cycle, in addition to the RTL's own assertions.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Fails when
   * - Response matching
     - A response carries an id with no outstanding request, or an op other than the request's.
   * - Error responses
     - A malformed request is answered without ``error`` or with nonzero data, or a request is
       answered with ``error`` while no memory error was injected on its line.
   * - Scoped memory model
     - A load returns a byte that the model does not allow (see below).
   * - Memory-ready
     - Before memory-ready, a slice raises ``xbar_req_ready_o`` or ``xbar_rsp_valid_o``, issues an
       AXI request, raises ``rready`` or ``bready``, or drives a valid flit on any ring.
   * - AXI form
     - A burst is not line aligned, not INCR, not 64 bytes a beat, is longer than two beats, or
       reaches the controller of another chiplet than the line's home. WLAST is wrong. A one-beat
       write has a strobe set.
   * - Memory tokens
     - A write brings a line's memory count above T, returns a second owner, or returns the owner
       with a count of 0. A take is issued while a write to the same line is outstanding.
   * - Ring tokens
     - On any cycle, the tokens at memory plus the tokens in TOK packets on every ring link and
       crossing stage exceed T for a line, or more than one owner token is seen there. A TOK
       packet carries the owner without data. Packets are counted once, at their pair head slot.
       Tokens inside the slices cannot be seen, so this bound is one-sided but exact.
   * - Request bound
     - A crossbar request is answered later than the request bound of the token protocol
       specification, computed from the largest ``TIMEOUT`` and ``BACKOFF`` written and the
       longest memory read seen so far, plus every cycle since its acceptance in which some port
       held a response back.
   * - Watchdog
     - The test has not finished within its cycle limit (``+watchdog=N``).

A test prints ``TEST PASSED`` only when it finished before the watchdog and no check failed. It
also prints a summary of model checks, AXI traffic and cover point counts. When the watchdog
fires, the random runs print every accepted request still open as an ``OPEN`` line.

Scoped memory model
-------------------

The model keeps every accepted store with its acceptance time, acknowledgement time and a bound
on when it became visible device-wide. A device store is visible when acknowledged. A chiplet
store is bounded by the answer of its slice to the next device release, or by the acknowledgement
of a later device store of the same slice to the same line.

A load from chiplet c accepted at cycle a and answered at cycle r is checked per byte:

1. The load must see every store of chiplet c to its line accepted before a (requests to a line
   are performed in acceptance order, and one slice per chiplet holds the line), and every store
   whose visibility bound is before a.
2. A store is overwritten when one of those stores follows it: from the same chiplet and accepted
   later, or from another chiplet and accepted after the store's bound.
3. The load may return any store that is not overwritten and was accepted before a (same chiplet)
   or before r (other chiplets). It may return memory's earlier value only if nothing must be
   seen.

Rule 1 is strict enough to catch a stale read after a device-scope release and acquire, because
the reader's data load is accepted after the writer's release was answered. Lines with an
injected memory error, or with an atomic from a directed test, are not checked by the model, and
those tests check their own results.

The random tests issue atomics that the model does check. The old value of an atomic is checked
as a device-scope load of its operand bytes. The testbench computes the new value from the old
value and the operand, and the model records it as a device store accepted with the atomic and
visible from its response. Because a load can return an atomic's new value before the atomic's
own response arrives, the checks of every load and atomic on a line wait until no atomic on that
line is unanswered. The full rules are in ``dv/model/README.rst``.

Running the tests
-----------------

Each line of ``dv/sys/tests.list`` names a test, its top, file list, seed and status, and its
plusargs. ``+test=NAME`` selects the test. The file list ``dv/sys/bhr_sys.f`` includes the shipped
RTL list and then the testbench and the C model. ``dv/sys/bhr_sys_randinit.f`` adds a random
start state for every register of the slices (a simulator option). Runs use fixed seeds, and
random runs are short so that the suite stays within a few minutes on eight cores.

The other builds have file lists of their own, which set a define before the default list. The
testbench passes the options to every slice as ``ATOMICS_EN`` and ``PREDICTOR_EN``.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - File list
     - Build
   * - ``dv/sys/bhr_sys_no_atomics.f``
     - Atomics not built (``BHR_TB_NO_ATOMICS``)
   * - ``dv/sys/bhr_sys_no_predictor.f``
     - Predictor not built (``BHR_TB_NO_PREDICTOR``)
   * - ``dv/sys/bhr_sys_no_options.f``
     - Neither option built
   * - ``dv/sys/bhr_sys_small.f``
     - 64 KiB, 4 ways, 128 sets, both options (``BHR_CFG_SMALL``)

``make test`` prints, after its summary, the worst value of each ``MEASURE`` figure over every
test that reported it.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it covers
   * - ``sys_smoke``
     - Every chiplet stores to and loads lines of all eight homes, then loads them all after
       device releases.
   * - ``sys_random_s1``, ``_s2``
     - Four streams per chiplet of random loads, stores, releases and acquires at every scope on
       24 shared lines, then a sweep of loads from every chiplet.
   * - ``sys_random_randinit``
     - The same from a random start state.
   * - ``sys_random_backpressure``
     - The same with 30% crossbar response and AXI backpressure.
   * - ``sys_random_hard_t1`` to ``_t3``
     - Six or eight streams per chiplet of loads, stores, model-checked atomics, releases and
       acquires. The pool crowds 24 to 32 lines of each home parity into one set, so evictions
       race requests, and adds three lines of every home. The timeout is 4 to 16 cycles and the
       backoff mask 1 to 7, so retries and persistent requests are common.
   * - ``sys_random_hard_reset``, ``_reset_randinit``
     - The same with a device reset in mid-traffic, controllers ready at different cycles, and a
       second round of traffic. The second also starts from a random state.
   * - ``sys_random_hard_backpressure``
     - The same with 30% response and 20% AXI backpressure.
   * - ``sys_random_hard_default_timeout``
     - The same mix at the reset timeout and backoff.
   * - ``sys_random_hard_t4``
     - Eight streams per chiplet with a timeout of 2 cycles, no backoff, 40% atomics and 40
       lines in each crowded set.
   * - ``sys_build_smoke_*``, ``sys_build_random_*``, ``sys_build_persistent_*``
     - In each other build (``no_atomics``, ``no_predictor``, ``no_options``, ``small``): the
       ``ID``, ``CONFIG`` and ``CTRL`` registers of every slice, then ``sys_smoke``, a short hard
       random run and ``sys_two_persistent``. Where atomics are not built, every atomic must get
       an error response with zero data.
   * - ``sys_evict``
     - 28 lines in one set of one slice: dirty write-backs and token-only returns, then reads.
   * - ``sys_mshr_full``
     - 136 loads to distinct lines queued at one slice, more than its 64 MSHRs.
   * - ``sys_wcb_full``
     - Chiplet stores to 28 lines owned on another chiplet, more than the 16 buffer entries,
       with loads forwarding from them, then a device release.
   * - ``sys_targets_full``
     - 20 loads and stores to one missing line, over the per-line limit of 8 loads and 4
       parked requests.
   * - ``sys_axi_errors``
     - A read error on a take (error response, ``ERR_INFO``, ``ERR_ADDR``, interrupt), a read
       error on a line homed at slice 0 with slice 0's interrupt checked, a read error on a line
       with a buffered chiplet store followed by a device release (it completes
       with ``error``), and write errors on write-backs.
   * - ``sys_axi_errors_device_store``
     - The same with a device store to the line accepted while its read is outstanding. The
       device store and the release must both complete with ``error``.
   * - ``sys_axi_errors_parked_backpressure``
     - A device store parked behind a drain whose read fails, while every response slot of the
       slice is held by stalled crossbar responses, so the hold cannot answer it. The store
       must complete with ``error``, and neither a later load nor memory (after the line is
       evicted) may hold its bytes.
   * - ``sys_axi_errors_wcb_parked_small``
     - At 64 KiB, drains whose reads are held take every way of a set, two loads of that set
       wait for a way, four device stores fill the buffer entry of a line of the set and two
       more park on it, and every response slot is held by stalled hits. The line's read then
       fails. All six stores must complete with ``error``, the parked ones only after the
       response path opens, and later loads must return none of their bytes.
   * - ``sys_malformed``
     - Unknown ops, scope 3, misaligned atomics, and an atomic with ``CTRL.atomics`` clear, each
       answered with an error and no effect on the line.
   * - ``sys_reset``, ``sys_reset_randinit``
     - Device reset in mid-traffic, the four controllers ready at different cycles, and a
       request waiting at every port when memory-ready rises.
   * - ``sys_litmus``
     - Message passing between chiplet pairs with data and flag lines of all four home parity
       combinations. The writer stores data, releases at device scope and stores the flag. The
       reader polls the flag with device loads, acquires, and must read the new data.
   * - ``sys_registers``
     - Reset values, read-write fields, unmapped offsets and the interrupt on every slice.
   * - ``sys_hammer``
     - Four streams per chiplet alternate loads and stores at random scopes to four hot lines
       (two per home parity), each stream waiting for every answer. Meanwhile every slice is
       given batches of 80 background load misses, and the next batch is issued only after the
       whole batch has been answered, so the MSHRs fill at the start of each batch and drain
       toward its end (see "Corner cases" below).
   * - ``sys_hot_line``
     - Alternating loads and stores on one hot line from every chiplet.
   * - ``sys_hammer_backpressure``
     - The hammer with 50% response backpressure and AXI backpressure.
   * - ``sys_hammer_busy``
     - For 5,000 cycles every port is offered a request in every cycle while it has fewer than
       72 open. About two thirds are chiplet loads of lines never used before whose cache slice
       is that slice, and the rest are loads at chiplet or device scope, chiplet stores and
       device stores of the two of four hot lines that the slice caches. The busy-MSHR rule
       and the 2,000-cycle limit apply throughout (see "Corner cases" below).
   * - ``sys_hammer_busy_one_line``
     - The same with one hot line, so only the odd slices carry hot-line requests.
   * - ``sys_hammer_busy_backpressure``
     - ``sys_hammer_busy`` with 50% response backpressure and 20% on the AR, AW, W and B
       channels.
   * - ``sys_hammer_uncapped``
     - ``sys_hammer_busy`` without the cap on open hot-line requests, so the hot lines get a
       third of the traffic. Only latency is checked.
   * - ``sys_home_credits``
     - One chiplet offers 96 loads of lines that no slice holds, all homed at slice 2, to its
       slice 0, and then two more rounds on fresh lines, each once the last round is answered.
       Every load is checked in the model. The home order monitor watches every home and cache
       on different slices. Among replies whose ``RSP_MEMWAIT`` left the home before their read
       data's last beat, each must leave in the order of those beats, and every reply must
       reach the cache after its ``RSP_MEMWAIT``. The longest wait of a reply after its data is
       reported, not judged. ``+home_watch`` turns the monitor on in any test.
   * - ``sys_home_credits_hammer``
     - ``sys_hammer_busy`` with the home order monitor on.
   * - ``sys_dr1`` to ``sys_dr6``
     - Directed cases of the design review findings, below.
   * - ``sys_release_parked``
     - A device release right behind a chiplet store parked behind a load miss to the same line.
       Another chiplet then acquires and must read the store.
   * - ``sys_late_tokens``
     - Tokens spread over every chiplet, then a writer. Then a sharer returns its token to
       memory while the owner sits on another chiplet, so that a later reader is answered by the
       owner and the home's take reaches its retired MSHR.
   * - ``sys_evict_race``
     - A shared line is evicted by set conflicts while other chiplets contend for it with short
       timeouts, so evictions meet persistent requests. The line's home is first the evicting
       slice and then a slice on another chiplet.
   * - ``sys_two_persistent``
     - Every chiplet stores to one line with an 8-cycle timeout, so persistent requests for one
       line overlap.
   * - ``sys_release_persistent``
     - A device release after a chiplet store whose miss has escalated to a persistent request.
   * - ``sys_far_atomic``
     - 32 atomic adds from all chiplets on a line owned by another chiplet. Every old value is
       distinct and within the sequence, and the final value is the sum.
   * - ``sys_counters``, ``sys_counters_no_atomics``, ``_no_predictor``, ``_no_options``
     - The performance counters against the traffic the testbench issued, on the default build
       and on each build without an option (see "Performance counters" below).
   * - ``sys_counters_read_error``
     - The load counters when the loads of a line are answered with a read error behind full
       MSHRs and a full buffer (see "Performance counters" below).
   * - ``sys_counters_first_attempt``, ``_s2`` to ``_s4``
     - ``REQ_FIRST``, ``REQ_RETRY`` and ``PRED_UNICAST`` against the transient requests seen
       leaving every slice, under random traffic with crowded sets, short timeouts and the
       predictor on (see "Performance counters" below).
   * - ``sys_park_retire``
     - A load miss on a line shared by two other chiplets, with a store and a load parked behind
       it, so that the read need is met with one token before the store is served.
   * - ``sys_dr6_persistent``
     - ``sys_dr6`` with an 8-cycle timeout, so that read errors also meet persistent requests.
   * - ``sys_two_persistent_backpressure``
     - ``sys_two_persistent`` with 60% response backpressure, so that holds end with targets
       left while other persistent requests wait.
   * - ``sys_order_atomic_store``
     - One chiplet issues nine loads of a missing line and then an atomic add of bytes 16 to 23,
       with a 200-cycle memory read. The slice's responses are held from about cycle 100 to
       cycle 600 after the first load, and a device store to bytes 16 to 23 and a load are
       accepted at about cycles 201 and 202. The line must arrive while responses are held, and
       the atomic must return memory's old value. A later load must read the store's bytes, so
       the store was performed after the atomic.
   * - ``sys_order_atomic_contended``
     - Four lines, each with one stream per chiplet. For 25 rounds a stream issues up to four
       loads, an atomic add to bytes 16 to 23, a store over those bytes at chiplet or device
       scope and a load of its line, with an 8-cycle timeout. The model must check every
       atomic's old value, nothing may get ``error``, and a persistent request must be seen.
   * - ``sys_port_line_limit``
     - With a 300-cycle memory read, one chiplet offers two loads, a chiplet store and 15 more
       loads of one missing line, one a cycle. Before the read returns, the port must take
       exactly the 2 joined loads and 4 parked requests and then hold ready low until the line
       arrives. Every request must then complete without error.
   * - ``sys_port_line_limit_error``
     - The same with every third request from the sixth a chiplet store, and a read that
       fails. Every request taken before the read failed must get ``error``.
   * - ``sys_side_acquire``
     - Two loads and a chiplet store, repeated to 11 requests of one missing line, then a device
       acquire from the same chiplet. The acquire must be taken while a request of the line is
       open and be answered within 4 cycles at both slices.
   * - ``sys_side_release``
     - The same with a chiplet release and then a workgroup release.
   * - ``sys_side_random``
     - Twelve streams per chiplet, each of 100 random loads, stores, atomics (10%), releases
       and acquires on 12 lines, with no backpressure. Every acquire and every workgroup or
       chiplet release must be answered within 4 cycles at both slices, and at least 50 answers
       must be measured.
   * - ``sys_side_stream``
     - A load of a line that no slice holds is measured alone. Then a load of a new line with the
       same home is followed by a chiplet acquire offered to its slice in every cycle, once for
       1,000 and once for 3,000 cycles. The load must be answered within its time alone plus 6
       cycles, every acquire within 4 cycles, and the port must take an acquire at least every
       other cycle while the load is open.
   * - ``sys_side_stream_release``
     - A device store, a device release behind it, a chiplet store and a load miss are run on
       fresh lines first alone and then beside an 800-cycle mix of acquires and narrow releases
       in every cycle. Each of the four must be answered within its time alone plus 6 cycles,
       and every side answer within 4 cycles.
   * - ``sys_side_stream_random_s1``, ``_s2``
     - Side-path streams of random length up to 2,000 cycles on all four chiplets for 6,000
       cycles, beside random misses, hits and chiplet stores. Every side answer must come within
       4 cycles, and no other response more than 48 cycles after its time on an idle system.
   * - Every ``sys_side_stream`` test
     - A side-path request must never be refused in two cycles in a row, nor while nothing else
       is open at its slice, and every request must be answered exactly once.
   * - ``sys_stress_line_*``
     - Loads, stores, atomics, releases and acquires from every chiplet on one to four lines,
       with backpressure, slow memory, evictions and read errors (see "Same-line stress" below).
   * - ``sys_ce1`` to ``sys_ce4``
     - The counterexamples of the protocol models, below.

Same-line stress
~~~~~~~~~~~~~~~~

The ``sys_stress_line_*`` tests press a few lines from every chiplet at once. Each chiplet issues
1,200 requests in bursts of up to 12 to one line (16 in ``_s4``), with at most 40 unanswered
(64 in ``sys_stress_line_backpressure_s2``). The requests are atomics of every kind and size,
loads and stores at every scope, releases and acquires. The lines have different homes, so most
requesters reach them across a crossing. While the traffic runs, the testbench:

* holds responses back in bursts, either at every port or at each port with a chance of one in
  three,
* sets a new memory read latency of 100 to 400 cycles from time to time, and holds read
  addresses back, fully or in part, for stretches of 50 to 400 cycles,
* evicts one of the lines from time to time with loads of more lines of its set than it has
  ways, from every chiplet.

After the traffic, every chiplet issues a device release and then loads every line. A port
monitor records every accepted request and checks these rules over the run:

* Every request is accepted once under its id and answered exactly once.
* At no acceptance can more than 4 requests of one line park at a slice. A request counts as
  able to park while its response is still at least 64 cycles away, not counting held-back
  cycles. The first such request is taken as the miss, the loads behind it as its targets up to
  8, and device stores are left out, so the count never exceeds the real one.
* A port takes a presented request within 32 cycles unless a line of its slice is at the parking
  limit, two device releases are open, or its open line requests could fill the replay queue.
  This is checked only where the port held no response back in the 128 cycles before.
* An acquire or a workgroup or chiplet release is answered within 4 cycles. This is checked
  where its port held no response back in the 128 cycles before it or while it was open.
* A request of a line that was still waiting, and had been accepted at least 32 cycles before,
  when memory's error reply for the line reached its slice is answered with ``error``.
* Every atomic op and size is performed at least once.
* Once every slice is quiet, ``READ_HIT`` + ``READ_MISS`` + ``LOAD_JOIN`` equals the loads
  accepted and ``ATOMIC`` the atomics answered without error on every slice. ``STORE_MERGE``
  equals the stores answered without error, except in the runs with read errors.
* Every request is answered within the request bound after the traffic ends, and the model
  checks every load and atomic.

Each test also requires the counts named in its ``+require=`` list (``COVER`` lines): a
persistent request, an atomic, a parked request, a line at its parking limit, the port held
while a line was at the limit, a checked side-path answer, a backpressure burst, slow memory and
an eviction sweep, and in the error and backpressure runs the read errors and response
backpressure they inject.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Lines, settings and faults
   * - ``sys_stress_line_s1`` to ``_s4``
     - One to four lines, with timeouts of 8, 4, 12 and 2 cycles, backoff masks of 3, 1, 7 and
       0, and 20%, 15%, 25% and 10% atomics.
   * - ``sys_stress_line_error_s1``, ``_s2``
     - Two and three lines. Every read of one line fails for the first 4,000 or 6,000 cycles,
       and the line's home slice must show the read error in ``IRQ_STATUS``. The second run
       holds responses back for longer.
   * - ``sys_stress_line_backpressure_s1``, ``_s2``
     - Two and four lines, with response backpressure bursts of 200 to 900 cycles and shorter
       gaps between them.

Design review cases
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 26 62

   * - Finding
     - Test
     - Stimulus and check
   * - DR-1
     - ``sys_dr1``
     - Load, then a chiplet store of bytes 0 to 7, while another chiplet stores bytes 8 to 15 at
       device scope and takes the line. A later load must return the buffered bytes.
   * - DR-2
     - ``sys_dr2``
     - A load miss, an atomic parked behind it and another load, on eight lines. All complete.
   * - DR-3
     - ``sys_dr3``
     - Message passing with data lines of odd home, which only the releases sent to both slices
       make visible.
   * - DR-4, R2-1
     - ``sys_evict``, ``sys_evict_race``, ``sys_random_*``
     - Token returns and write-backs racing takes, checked by the memory and ring token checks.
   * - DR-5
     - ``sys_dr5``
     - A load and a store from every chiplet on one line, repeated. Measured worst latency.
   * - DR-6
     - ``sys_dr6``
     - Three read errors on one line under loads and device stores from every chiplet. Nothing
       hangs, and later loads succeed.
   * - DR-7
     - ``sys_hammer_backpressure``, ``sys_wcb_full``
     - Holds under response backpressure and a full buffer. Measured worst latency.
   * - DR-8, R2-4
     - ``sys_reset``
     - Reset in mid-traffic and staggered controller ready.
   * - DR-9
     - ``sys_evict_race``
     - Evictions meeting persistent requests.
   * - DR-10, DR-11
     - ``sys_hammer``, ``sys_hot_line``, ``sys_hammer_busy*``
     - Measured worst latency with every MSHR busy, throughout the run in
       ``sys_hammer_busy*``.
   * - DR-12
     - ``sys_measure_remote_s1`` to ``_s4``, ``sys_measure_mispredict``
     - Measured remote reads, and a read after a wrong prediction.
   * - DR-13
     - ``sys_measure_hit``
     - Measured read hit latency at one request per cycle.
   * - R2-2
     - ``sys_release_parked``
     - As above.
   * - R2-3
     - ``sys_axi_errors``
     - The buffered store case above.
   * - R2-5, R2-6
     - ``sys_hammer``, ``sys_hot_line``
     - Measured worst latency.

Protocol model counterexamples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The token protocol specification lists the counterexamples that the message and pipeline models
found. Each is driven from the ports. The exact interleaving of the model cannot be forced from
outside, so each test repeats the stimulus with a different delay in every round.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Case
     - Test
     - Stimulus and check
   * - CE-1
     - ``sys_ce1``
     - Two chiplets miss on a cold line with an 8-cycle timeout, then both evict it by filling its
       set, and a third chiplet loads it. The ring check fails if an owner token reaches a cache
       without data, and the model checks every load.
   * - CE-2
     - ``sys_ce2``
     - A device store to byte 0 misses, a load and then a chiplet store to byte 0 follow at a
       varying distance. The load must return the first store's byte and a later load the
       second's.
   * - CE-3
     - ``sys_ce3``
     - Six lines with six read errors each, missed on four times each from one slice under 90%
       response backpressure. Every request must be answered.
   * - CE-4
     - ``sys_ce4``
     - Memory holds all tokens but one, another chiplet evicts that token while a third misses,
       and a fourth then writes at device scope and must complete. A load then returns its data.
   * - CE-5
     - ``sys_dr1``
     - As DR-1.
   * - Read error on a take
     - ``sys_dr6``, ``sys_dr6_persistent``, ``sys_axi_errors_device_store``
     - Transient and persistent takes that fail, and a buffered chiplet store, a device store
       and a release on a line whose read fails (the device store and the release get
       ``error``).
   * - Store parked, read met with one token
     - ``sys_park_retire``
     - As above.
   * - Backpressure during a hold
     - ``sys_two_persistent_backpressure``
     - As above.

Corner cases
~~~~~~~~~~~~

Each corner case of the requirements has a test that fails unless a monitor saw the case in that
run. The monitors watch only the ring links, the crossbar ports and the AXI ports, and print each
count as ``COVER name count``. These tests also check their loads in the scoped memory model and
fail when any of their requests takes more than 2,000 cycles.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Case
     - Test and monitor
     - Counted when
   * - Tokens for a retired MSHR
     - ``sys_late_tokens``, ``tokens_after_retire``
     - A ``RSP_TOK`` with tokens reaches a slice's cache for a line on which the slice has no open
       request, answered its last one at least 64 cycles earlier and accepted no store or atomic
       in the last 2,000 cycles. In the rounds built for this case the test also reads
       ``STATUS`` and fails unless the reader's slice showed no busy MSHR before the tokens
       came.
   * - Eviction racing a persistent request
     - ``sys_evict_race``, ``evict_meets_pact``
     - A ``REQ_PACT`` reaches a stop while a token return for its line is on the ring, waits at
       the home (from its arrival until the home writes the line or sends the line's tokens on,
       at most 300 cycles) or is written to memory and not yet answered.
   * - Two persistent requests for one line
     - ``sys_two_persistent``, ``persistent_overlap``
     - The spans from ``REQ_PACT`` to ``REQ_PDEACT`` of two slices for one line overlap on the
       rings.
   * - Device release while the buffered store is persistent
     - ``sys_release_persistent``, ``release_during_persistent``
     - A device release is open at a slice while that slice's persistent request is active for
       a line on which the slice acknowledged a store before it accepted the release.
   * - Far atomic with the owner on another chiplet
     - ``sys_far_atomic``, ``atomic_owner_remote``
     - The owner token reaches a slice that has an atomic open on the line, from a cache on
       another chiplet.

The hammer target holds only with every MSHR busy. ``sys_hammer``, ``sys_hot_line`` and
``sys_hammer_backpressure`` read the busy-MSHR field of ``STATUS`` on every slice throughout the
run and fail unless each slice showed all 64 MSHRs busy at least once. At the end they also
require ``CNT_MSHR_PEAK`` to read 64 on every slice. Each batch of background misses queues 80
loads at every slice, and the next batch is issued only when the whole batch has been answered,
so these tests do not keep the MSHRs busy between batches. The 2,000-cycle limit applies to every
request of these tests, background misses included.

``sys_hammer_busy``, ``sys_hammer_busy_one_line`` and ``sys_hammer_busy_backpressure`` keep every
MSHR busy for the whole measurement. Each port is offered a request in every cycle while it has
fewer than 72 requests open, for 5,000 cycles, and the test then waits for every answer. The
crossbar keeps at most 3 requests of one hot line open at a slice, and a hot-line pick that
finds its lines at the cap becomes a cold load. The cap is needed because the port closes to
every request while one line holds its 4 parking slots, so an uncapped hot line would stall the
misses queued behind it and let the MSHRs drain. These tests read ``STATUS`` on every slice while
the traffic is offered and print the busy rule before they judge it:

* every slice must show all 64 MSHRs busy within 1,000 cycles of the first offer, and
* from then until the offers end, no sample may read fewer than 56 busy MSHRs, and their mean
  may not fall below 60.

Every request, cold or hot, must complete within 2,000 cycles. ``sys_hammer_uncapped`` offers
the hot lines a third of the traffic with no cap. It prints each slice's busy figures without
judging them and checks latency only.

Performance counters
~~~~~~~~~~~~~~~~~~~~

``sys_counters`` checks every counter of every slice against counts that the testbench derives
from the traffic it issued, from the monitors and from the protocol's rules. Before it clears,
freezes or reads the counters, it drains every buffer with device releases and waits until the
ports, rings and memory have been idle for 300 cycles and ``STATUS`` shows no busy MSHR and no
buffered store on any slice.

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Phase
     - Traffic
     - Exact values
   * - Reset
     - none
     - Every counter and ``CNT_CTRL`` read 0.
   * - Cold misses
     - 8 loads at every slice, to lines no other chiplet touches, with ``TIMEOUT`` at its
       largest value so that no first attempt is retried
     - ``READ_MISS``, ``REQ_FIRST`` and ``MSHR_PEAK`` 8. ``READ_HIT``, ``LOAD_JOIN``,
       ``LOAD_FORWARD``, ``WCB_DRAIN``, ``REQ_RETRY``, ``PERSIST_FWD`` and ``SNOOP_TOKENS`` 0.
       ``MISS_LAT_MAX`` from 150 to the slowest load's latency.
   * - Warm hits
     - Both sectors of the same lines from the same chiplets
     - ``READ_HIT`` 16. ``READ_MISS``, ``REQ_FIRST`` and both high-water marks unchanged.
   * - Clear
     - ``CLEAR`` written
     - Every counter 0, and ``CNT_CTRL`` reads 0.
   * - Store, join and forward
     - The next chiplet stores 8 bytes of each line at chiplet scope and loads them as soon as
       the store is acknowledged, still with the largest ``TIMEOUT``. Each line starts with
       the rings idle, so that the holder has every credit toward the writer and no snoop is
       dropped
     - At the writer's slice ``STORE_MERGE``, ``LOAD_JOIN``, ``LOAD_FORWARD``, ``WCB_DRAIN``
       and ``REQ_FIRST`` 8, and ``READ_HIT``, ``READ_MISS``, ``REQ_RETRY`` and ``PERSIST_ACT``
       0. At the holder's slice ``SNOOP_TOKENS`` 8.
   * - Evictions
     - 24 device stores to one set of slice 0. Then 16 lines of another set loaded by chiplets
       0 and 2, and 8 more lines of that set loaded by chiplet 2, so that slice 4 evicts copies
       that hold one token
     - ``STORE_MERGE`` and ``WCB_DRAIN`` 24 at slice 0. At least one write-back and one
       token-only return in all.
   * - Contention
     - Device stores and loads to one line from every chiplet with an 8-cycle timeout
     - At least one retry and one persistent activation in all.
   * - Atomics
     - 16 far atomic adds on a line owned on chiplet 1
     - ``ATOMIC`` sums to 16 over the slices, or 0 when atomics are not built.
   * - Frozen
     - ``FREEZE``, then loads and stores
     - Every counter unchanged, and ``CNT_CTRL`` reads 1.
   * - Cleared while frozen
     - ``FREEZE`` and ``CLEAR`` together, then loads
     - Every counter 0 before and after the loads.
   * - After the freeze
     - ``FREEZE`` cleared, loads to cold lines
     - ``READ_MISS`` 4.

After every phase the test also checks these rules on every slice, against the events seen since
the last clear:

* ``READ_HIT`` + ``READ_MISS`` + ``LOAD_JOIN`` equals the loads the slice accepted, and
  ``LOAD_FORWARD`` is at most that number.
* ``STORE_MERGE`` equals the stores answered without error, and ``WCB_DRAIN`` is at most
  ``STORE_MERGE``.
* ``WRITEBACK`` and ``TOKEN_RETURN`` equal the write bursts seen at the slice's AXI port with
  some strobe set and with every strobe low.
* ``ATOMIC`` equals the atomics answered without error, or 0 when atomics are not built.
* ``REQ_FIRST`` + ``REQ_RETRY`` lies between half the transient request flits that the slice
  put on the rings (a broadcast takes one flit on each ring) and all of them. ``REQ_RETRY`` is
  at least half the flits with a nonzero attempt, and ``REQ_FIRST`` is at most ``READ_MISS`` +
  ``STORE_MERGE`` + ``ATOMIC``.
* ``PERSIST_ACT`` equals the activations of the slice seen on the rings.
* ``SNOOP_TOKENS`` + ``PERSIST_FWD`` lies between the token packets that the slice sent to other
  caches without the ``memory`` flag and all token packets that it sent to other caches.
* ``SNOOP_TOKENS`` + ``SNOOP_FILTERED`` is at most the transient requests counted by the other
  slices.
* ``PRED_FALLBACK`` is at most ``PRED_UNICAST``, which is at most ``REQ_FIRST``. Both read 0
  when the predictor is not built.
* ``MSHR_PEAK`` is at most 64.

The test does not reach saturation, which needs 2\ :sup:`32` events, and it does not check the
two cycles after a write of ``CNT_CTRL``, where the specification leaves the count open.

Two more tests check counter rules in traffic that ``sys_counters`` does not make:

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - Traffic
     - Exact values
   * - ``sys_counters_read_error``
     - Every read of one line of slice 2 returns DECERR. The slice first takes 16 chiplet stores
       and 54 loads of other lines, and ``STATUS`` must show 64 busy MSHRs and 16 buffer
       entries. Then 12 requests of the failing line follow (two loads and a chiplet store,
       repeated), and every load of the line must be answered with ``error``.
     - After device releases and an idle period, ``READ_HIT`` + ``READ_MISS`` + ``LOAD_JOIN``
       equals the loads accepted on every slice, and slice 2's port saw every load issued to it.
   * - ``sys_counters_first_attempt``, ``_s2`` to ``_s4``
     - Six streams per chiplet of 150 random requests each, with 10% atomics, on 24 lines in
       one set of each home parity and three lines of every home. The timeout is 8 cycles, the
       backoff mask 3, and the predictor must be built. The testbench sorts every GETS and GETX
       flit leaving its requester into broadcasts (every stop on that ring's side) and
       predicted first attempts (a flit that names the home, or any flit when the requester is
       the home). A flit that names a stop off its ring's side, or a retry that is not a
       broadcast, fails the test.
     - On every slice, broadcasts are equal on the two rings. ``REQ_FIRST`` is at most the
       first attempts seen, and ``REQ_FIRST`` + ``REQ_RETRY`` equals the first attempts and
       retries seen. ``PRED_UNICAST`` equals the predicted first attempts seen. The run must
       hold at least one predicted first attempt and one retry.

``REQ_FIRST`` is only bounded by the first attempts seen, because a later transient phase of an
MSHR can also leave with attempt 0 but is counted as a retry.

Measured targets
~~~~~~~~~~~~~~~~

Each figure is printed as ``MEASURE name value limit`` and fails its test above the limit.
Latency is counted from the cycle the port accepts the request to the cycle it delivers the
response, with the response ready held high unless the test says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 30 24 10 36

   * - Figure
     - Test
     - Limit
     - Stimulus
   * - ``read_hit_latency``
     - ``sys_measure_hit``
     - 8
     - 256 loads to 16 resident lines, one per cycle
   * - ``read_hit_stall_cycles``
     - ``sys_measure_hit``
     - 0
     - Cycles in which that stream was not accepted
   * - ``remote_read_neighbour``
     - ``sys_measure_remote_s1`` to ``_s4``
     - 48
     - Load of a line written and released by a neighbouring chiplet, for every owner and reader
       pair and both home parities, with the home chosen at random
   * - ``remote_read_opposite``
     - ``sys_measure_remote_s1`` to ``_s4``
     - 48
     - The same from the opposite chiplet
   * - ``remote_read_worst``
     - ``sys_measure_remote_s1`` to ``_s4``
     - 48
     - The worst of the two above in one run
   * - ``remote_read_wrong_prediction``
     - ``sys_measure_mispredict``
     - none
     - Load whose first attempt goes to a predicted holder that lost the line (see below)
   * - ``remote_read_predictor_off``
     - ``sys_measure_mispredict``
     - none
     - Load of a line owned on another chiplet with the reader's predictor off in ``CTRL``
   * - ``release_empty_latency``
     - ``sys_measure_release``
     - 4
     - Device and chiplet releases with an empty buffer
   * - ``acquire_behind_miss_latency``
     - ``sys_side_acquire``
     - 4
     - Device acquire behind 11 open requests of one missing line, at both slices
   * - ``release_behind_miss_latency``
     - ``sys_side_release``
     - 4
     - Chiplet and workgroup releases in the same place
   * - ``side_path_random_latency``
     - ``sys_side_random``
     - 4
     - Every acquire and workgroup or chiplet release of random traffic, at both slices
   * - ``side_stream_1000_load_latency``, ``side_stream_3000_load_latency``
     - ``sys_side_stream``
     - 6 above the load alone
     - Load of a missing line behind a stream of acquires in every cycle
   * - ``side_stream_release_*``
     - ``sys_side_stream_release``
     - 6 above each alone, 4 for side answers
     - Device store, device release, chiplet store and load beside a stream of side-path requests
   * - ``hammer_worst_latency``
     - ``sys_hammer``
     - 2,000
     - Every request of the hammer, hot and background
   * - ``hot_line_worst_latency``
     - ``sys_hot_line``
     - 2,000
     - The same on one line
   * - ``hammer_backpressure_worst_latency``
     - ``sys_hammer_backpressure``
     - 2,000
     - The hammer under backpressure
   * - ``hammer_busy_worst_cold``, ``hammer_busy_worst_hot``
     - ``sys_hammer_busy``
     - 2,000
     - Every cold load, and every hot-line request, of the hammer with every MSHR busy
   * - ``hammer_busy_one_line_worst_cold``, ``hammer_busy_one_line_worst_hot``
     - ``sys_hammer_busy_one_line``
     - 2,000
     - The same with one hot line
   * - ``hammer_busy_backpressure_worst_cold``, ``hammer_busy_backpressure_worst_hot``
     - ``sys_hammer_busy_backpressure``
     - 2,000
     - The same under backpressure
   * - ``hammer_uncapped_worst_cold``, ``hammer_uncapped_worst_hot``
     - ``sys_hammer_uncapped``
     - 2,000
     - The same with no cap on open hot-line requests
   * - ``hammer_busy_over_2000``, ``hammer_busy_one_line_over_2000``,
       ``hammer_busy_backpressure_over_2000``, ``hammer_uncapped_over_2000``
     - ``sys_hammer_busy``, ``_one_line``, ``_backpressure``, ``sys_hammer_uncapped``
     - 0
     - Requests of the run, cold or hot, that took more than 2,000 cycles
   * - ``parked_store_worst_latency``
     - ``sys_dr5``
     - 2,000
     - Stores parked behind read misses
   * - ``first_accept_after_ready``
     - ``sys_reset``
     - 0
     - Cycles from memory-ready to the first acceptance, with requests waiting

The remote read runs use a new line for every read, so the reader's first attempt is a broadcast.
``sys_measure_mispredict`` builds the wrong prediction from the ports. The holder writes a line
twice at device scope and the reader loads it in between, so the reader's predictor and that of a
third chiplet (the mover) learn the holder. The mover then writes the line, and its predicted
request does not reach the reader. The reader's next load goes to the old holder and the home,
neither of which answers. The test fails unless that first attempt names at most two slices and
is retried. It runs eight such reads, with the home on the fourth chiplet and both home
parities, and each is followed by a read with the reader's predictor off, which must broadcast.

Cover points
------------

The testbench counts these events and prints them as ``COVER name count``. The ones marked SVA are
also cover properties on slice 0's ports, which Verilator counts with ``--coverage-user``.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover point
     - Event
     - Tests
   * - ``xbar_req_backpressure`` (SVA)
     - Request valid while ready is low
     - ``sys_targets_full``, ``sys_mshr_full``
   * - ``xbar_rsp_backpressure`` (SVA)
     - Response valid while ready is low
     - ``*_backpressure``
   * - ``axi_token_only_write`` (SVA)
     - One-beat write with strobes low
     - ``sys_evict``
   * - ``axi_writeback`` (SVA)
     - Two-beat write
     - ``sys_evict``
   * - ``axi_ar_backpressure``
     - Read address waiting
     - ``*_backpressure``
   * - ``axi_read_error`` (SVA), ``axi_write_error``
     - Error responses delivered
     - ``sys_axi_errors``, ``sys_dr6``
   * - ``irq`` (SVA)
     - Interrupt raised
     - ``sys_axi_errors``
   * - ``more_than_64_outstanding``
     - A slice holds more accepted requests than it has MSHRs
     - ``sys_mshr_full``
   * - ``gets_first_attempt``, ``getx_first_attempt``
     - Transient requests on the rings
     - all
   * - ``gets_retry``, ``getx_retry``
     - Retried transient requests
     - ``sys_hammer``, ``sys_two_persistent``
   * - ``pact``, ``pdeact``
     - Persistent request activated and deactivated
     - ``sys_two_persistent``, ``sys_release_persistent``
   * - ``two_persistent_same_line``
     - Two slices hold persistent requests for one line at once
     - ``sys_two_persistent``
   * - ``memwait``, ``memdone``
     - Home started or finished a memory read without tokens
     - all
   * - ``tok_from_memory``, ``tok_error``, ``tok_owner_dirty``
     - Token packets from memory, with the error flag, and dirty owner hand-offs
     - ``sys_random_*``, ``sys_dr6``

The counts above include every stop that a flit passes. The hard random runs count the
following events once each, where they enter the ring or cross a port. A request is counted as it
leaves its requester's stop, and a repeat of the same requester, line, kind and attempt within 40
cycles is the same message (a broadcast can leave on both rings, and a lap takes 36 cycles).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Count
     - Event
   * - ``ring_first_attempt``, ``ring_retry``
     - First and later transient attempts
   * - ``ring_pact``
     - Persistent activations, once per request
   * - ``ring_memwait``
     - ``MEMWAIT`` sent by a home onto the ring
   * - ``ring_token_return``
     - ``TOK`` from a cache to a home agent on the ring
   * - ``axi_memory_write``
     - AXI write addresses accepted (write-backs and token-only returns)
   * - ``xbar_atomic``, ``xbar_atomic_error``
     - Atomics answered at the crossbar ports, without and with ``error``
   * - ``device_reset``
     - Device resets in mid-traffic

Each hard random run names the counts it needs with ``+require=``, prints them as
``REQUIRE name count`` at the end and fails when one of them is zero. Every run of the default
build requires retries, persistent activations, memory writes, model-checked atomics and
``MEMWAIT``, except that the run at the reset timeout does not require the first two. The reset
runs also require a device reset, and the backpressure run requires response and read address
backpressure. The builds without atomics require ``xbar_atomic_error`` in place of
``xbar_atomic``.

Unit testbenches
----------------

The units that are hardest to reach from the ports have testbenches of their own in ``dv``.
Each drives one unit, stands in for its neighbours with models, and prints ``TEST PASSED`` only
when every check held. Each folder has a
``tests.list`` in the format of the system list, and ``make test`` runs every list.

Front end
~~~~~~~~~

``bhr_fe_tb`` drives the front end (``bhr_frontend`` with its parking and release units) from a
crossbar driver and stands in for P0 to P4 with a pipeline model, which serves, joins or parks
each request against four model MSHRs and a four-entry buffer. In every test it checks each
response against its request (id, op, data and error) and checks these rules:

* A malformed request is answered on the side path with zero data and never reaches the
  pipeline.
* The port takes nothing in reset or before memory-ready, and takes a request in the first cycle
  memory-ready is seen.
* A replay is a woken parked request, and it never overtakes an older parked request of its
  line. At most 4 requests of a line are parked.
* The port takes no request of a line whose parked requests, together with its accepted requests
  that have not passed P2, already number 4.
* A device release is answered only after every store accepted before it is visible, and with
  ``error`` when one of those stores was lost.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``fe_side``
     - An acquire, releases at every scope, an unknown op, scope 3 and misaligned atomics, each
       answered within 4 cycles. Then chiplet stores through an idle pipeline, each answered in
       exactly 6 cycles, and an atomic while atomics are disabled, answered as malformed.
   * - ``fe_random``
     - 3,000 random requests of every kind on six lines with response and pipeline
       backpressure, and a reset in mid-traffic with a request offered in the first cycle after
       it.
   * - ``fe_park``
     - 1,500 requests, mostly stores, on two lines, with longer MSHR lives and a slow drain. Hold
       rounds, hold replays, wakes by retirement, the line limit and replays for each of the
       three park causes must all be seen.
   * - ``fe_park_order``
     - The same, with 30% of the requests of a hold round staying in the hold, as one without a
       response slot would. A replay must see only older requests of its line in the parked-line
       lookup, and at least one replay must meet such a request.
   * - ``fe_release``
     - Stores, loads and releases with frequent discards of buffer entries and 50% response
       backpressure. Releases that wait for a store and for a parked store, and a release
       answered with ``error`` for a lost store, must all be seen.
   * - ``fe_side_blocked``
     - The pipeline takes nothing, four loads fill the queue and a store waits in the input
       register. An acquire, chiplet and workgroup releases and an unknown op must each be
       answered within 4 cycles. A device release must wait for the store, and the same side
       requests behind it must still be answered within 4 cycles. A device release with no store
       to wait for, and an acquire, behind five stalled loads must also be answered within 4.
   * - ``fe_side_random``
     - 3,000 random requests with more releases and malformed requests, the pipeline ready in
       40% of cycles and no response backpressure. Every side answer must come within 4 cycles,
       with at least 200 side answers and one release that waited.
   * - ``fe_line_limit``
     - Two loads, a store and then loads of one line, which misses for 400 cycles. The port
       must take exactly the 2 joined loads and 4 requests behind them and then hold ready low,
       and it must take the rest once the line is served.
   * - ``fe_side_stream``, ``fe_side_stream_seed2``
     - The delay of each response source is first measured on an idle port. Then side-path
       requests (acquires, narrow releases, malformed requests and device releases with no store
       open) are offered in every cycle for 2,000 cycles, while MSHR targets, buffer
       acknowledgements and a waiting release queued beforehand come due. Another 2,000 cycles
       follow with a request in every cycle, 60% of them side-path and the rest loads, stores,
       atomics and device releases. The crossbar takes every response. A side answer must be
       offered within 4 cycles of acceptance and any other response within 6 cycles of reaching
       the head of its source. Two side answers must not follow each other while another
       response waits, side answers must go first otherwise, and no source may be passed over
       twice by another. Order within each source, exactly-once delivery and the side-path ready
       rule (at most one side answer ahead, and acceptance at least every other cycle) are also
       checked.
   * - ``fe_side_stream_backpressure``, ``fe_side_stream_backpressure_seed2``
     - The same with the crossbar's ready low in random stretches of up to 16 cycles. The
       4-cycle and 6-cycle bounds then count only the cycles in which the crossbar took a
       response, and a response must not change while it is held.
   * - ``fe_regs``, ``fe_regs_small``
     - The register block (``bhr_regs_tb``): reset values, field masks, read-only registers,
       ``STATUS``, the error log and interrupt (first error kept, write-one-to-clear, two errors
       in a cycle, an event in the cycle of its clear), unmapped offsets, every counter offset,
       ``MSHR_PEAK``, the miss latency across a wrap of the time base, freeze, clear, clear
       against an event, saturation, and a reset after use. ``fe_regs_small`` runs at 64 KiB.
   * - ``fe_wcb``
     - The write-combining buffer (``bhr_wcb_tb``) against a model: back-to-back merges,
       forwards, a full acknowledgement list and a discard, then 30,000 random cycles and a
       drain. Forwarded bytes, drain picks, acknowledgements in order with their error flag, and
       the lost-store error of a discard are checked.

Pipeline
~~~~~~~~

``bhr_pipe_tb`` runs the pipeline (``bhr_pipe``) at 64 KiB with models of the front end, MSHR
file, buffer, ring and persistent table, on 12 lines, six in each of two sets. A reference of the
chiplet's view checks every answer. At the end of every test the tokens in the duplicate tags
must match those outside, and every token is taken back with GETX, after which memory's data must
equal the chiplet's view. Every test also checks that each accepted load is counted exactly once
as a hit, a miss or a join, that a served replay is never performed ahead of an older parked
request of its line, and that store completions equal merged stores.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``pipe_hits``
     - 16 back-to-back read hits on one set, both sectors. Each takes 4 cycles from handshake
       to response, one accepted per cycle.
   * - ``pipe_dr1``
     - A load of a line with a buffered chiplet store must not take the fill bypass, and a load
       of a clean line must.
   * - ``pipe_dr2``
     - An atomic parked behind a read miss that gets only some tokens is reissued after the
       MSHR retires and must escalate its new MSHR.
   * - ``pipe_dr5``
     - A store parked behind a read miss must raise the MSHR's need, merge inside the hold and
       be drained by it.
   * - ``pipe_dr7``
     - A hold with no response slot free, under 25% snoops. A pass must report the missing
       slot, hold replays may wait at most 8 cycles and snoops 40, and the MSHR may not retire
       with its target unserved.
   * - ``pipe_random_1`` to ``_4``
     - 400 random requests (35% stores, 10% atomics) with snoops, stray tokens and
       backpressure, then a drain. ``_2`` adds persistent requests of another slice, ``_3`` has
       2 MSHRs with 50% stores and 20% atomics, and ``_4`` runs 1,500 requests with 10% snoops
       and 5% stray tokens.
   * - ``pipe_err``
     - A read error on a line with a buffered device store and a load. Both get ``error``, the
       MSHR is told, the entry is discarded, and the line then loads again.
   * - ``pipe_err_parked``
     - A load miss whose read fails, with an atomic and two loads parked behind it. Every
       request gets ``error``, and every load is still counted once.
   * - ``pipe_pers``
     - A persistent forward sends every token to the winner. A forward during the slice's own
       hold is put off with a kick to the table and sent after the hold.
   * - ``pipe_replay_cause``
     - A request parked for want of a free MSHR replays without escalating, and one parked on
       an MSHR that has retired escalates its new MSHR, whatever tokens of the line the slice
       holds.
   * - ``pipe_order_hold``
     - A device atomic and a device store parked behind a load miss. The hold answers the load
       and then finds no response slot, so the atomic stays while its round goes on. The store
       must not merge while the atomic is still parked.

MSHR file, persistent table, snoop responder and predictor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bhr_mshr_tb`` drives the MSHR file (``bhr_mshr_file``) from the pipeline and ring sides and
checks it against a reference model of the entries. The model checks lookups and retirement, the
hold sequence (targets in slot order, parked requests, the drain, then PDEACT), the fields, order
and timing of transient requests against the timer rules, and the persistent slot, oldest
escalated entry first. The ``_formal`` tests run at the formal size (three slices, two MSHRs of
two targets).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``mshr_timing``
     - Exact timer, backoff, retry and escalation timing: plain retries, ``MEMWAIT`` in the first
       attempt and a state update that ends it, random backoff, a clean miss sent at allocation,
       a predicted first attempt, escalation at allocation, and lines homed at this slice.
   * - ``mshr_hold``
     - Eight targets under backpressure, a first target served by the fill, permission lost
       before the last target and after a persistent request, a target joining before the parked
       phase, a need raised to write before and during the hold, read errors, and the persistent
       slot order. The new transient attempt after a persistent start must count as a retry and
       not a first attempt.
   * - ``mshr_cam``, ``mshr_cam_formal``
     - Lookups in the cycles of allocation and retirement, and every entry busy.
   * - ``mshr_random``, ``_s2``, ``mshr_random_formal``, ``_s9`` to ``_s11``, ``_s27``, ``_s60``
     - 60,000 cycles of random traffic on every port over 24 lines, with a timeout of 30 to 80
       cycles, random backoff and backpressure.
   * - ``mshr_yield``, ``mshr_yield_formal``
     - Persistent winners elsewhere: a target stays while a lower slice wins, the winner leaves
       before it takes the line or arrives during the hold, a higher slice wins while this slice
       has no entry, and targets after a stayed one wait for it.
   * - ``mshr_stale``, ``mshr_stale_formal``
     - In four rounds, the ring stop holds an entry's first request while the entry gets its line
       and retires, and the entry is then allocated to a line with a prediction. When the ring
       stop takes requests again, only the new line's predicted first request may leave, and the
       first, retry and predicted send events must match the requests taken.
   * - ``mshr_fair``
     - 6,000 cycles in which the ring stop takes a request in a quarter of the cycles, every
       sent entry is served and retires, and a new line is allocated as soon as the last one is
       taken, every third a clean miss. No entry may wait behind more than 63 requests of others
       for its first send, and at least 256 allocations must be made.
   * - ``ptable_random``, ``ptable_seed2``
     - The persistent table (``bhr_ptable_tb``) against a reference table: the slot grant rule,
       P2 lookups, forwards only to the current winner and never to this slice, own messages in
       order with PACT first, marking on completion, and the activation pulses.
   * - ``snoop_filter``, ``snoop_seed3``
     - The snoop responder (``bhr_snoop_tb``) against reference duplicate tags. Snoops before
       any tag write find every set empty, then random traffic with and without tag writes aimed
       at the queue head. Delivered snoops keep their order, a skipped snoop must have had an
       empty reply, and each filter decision must match the tags as written up to its cycle.
   * - ``predictor_train``
     - The predictor (``bhr_predictor_tb``) against a reference of each line's last holder and
       its confidence, with the enable off for a stretch. A lookup must see every training that
       arrived two or more cycles before it.

Ring stop
~~~~~~~~~

``bhr_ring_tb`` joins eight ring stops on both rings, with 7 register stages at every chiplet
boundary, and drives their agent ports at random. It checks that every request reaches
each snoop and home queue it names exactly once with its fields unchanged, that persistent
messages keep their source's order, that responses arrive in order at the right agent, that no
source holds more credits than ``CreditsPerSource`` toward one agent, and that nothing is
accepted or injected before memory-ready. A model of each stop's 4-entry snoop queue, kept from
the ring ports, fails the test when a snoop for a stop other than the line's home passes the stop
while the queue had room for it. At the end every credit must be back and none owed.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``ring_random_1`` to ``_3``
     - 3,000 cycles of transient and persistent requests and responses, with 85% ready.
   * - ``ring_full_1``, ``_2``
     - The same with 70% ready and stalls. A flit must go round and a source must run out of
       credits.
   * - ``ring_starve_1``, ``_2``
     - Slices 5 to 7 stream broadcasts that fill the clockwise slot from slice 0. Slice 0 must
       reserve a slot, and its persistent messages and responses must inject within 51 cycles
       (the wait bound of 8, plus 7, plus the 36-cycle ring).
   * - ``ring_memready_1``
     - Slices 4 to 7 without memory-ready for half the run.
   * - ``ring_reset_1``
     - Every stop reset in mid-traffic, then traffic again.
   * - ``ring_snoops_1``
     - Broadcasts only, with every queue ready, so that both rings often bring a snoop to one
       stop in the same cycle. At least 1,000 requests must be delivered, and some stop must take
       two snoops in one cycle.

Home agent
~~~~~~~~~~

``bhr_home_tb`` runs the home agent with an AXI memory model and models of the caches and of
the ring stop's reply queue. It checks that tokens are conserved, that replies are pushed only
into reserved slots and with a credit, that nothing moves before memory-ready, that no take is
issued while a write to its line is open, and that every error is logged. At the end every
``MEMWAIT`` must have been answered, every read that found tokens or failed must have had its
reply and every credit must have been released, and after the caches return their tokens,
memory must hold all of them.

In every test the testbench also checks the order of the responses toward each cache. A
``MEMWAIT`` becomes ready when its request is looked up, three cycles after the request is
accepted, a reply at the later of its last R beat and the reservation of its ``MEMWAIT``, and a
persistent take's reply at its last R beat. Within one cycle a reply whose data arrived comes
first, then a reply whose ``MEMWAIT`` was reserved, then a new take's ``MEMWAIT``. Reservations
toward a cache must follow this order, each after its response became ready. The ``MEMWAIT``
messages toward a cache must be pushed in the order of their requests and the replies in the
order they became ready, but a ``MEMWAIT`` may be pushed ahead of a reply reserved before it. A
push is matched to its reservation when only one reservation toward its cache is open.
Otherwise, and while the cache has a persistent entry, whose forward reservation the ports do
not mark, the reservation is only known to lie between the ready and push cycles, until nothing
is reserved toward that cache. A reply is left unchecked when two reads of its line could both
answer it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Stimulus and check
   * - ``home_basic``
     - A GETS takes every token, a GETX for a line known empty is dropped, a token-only return
       is taken again, a GETS after a dirty write-back gets the written data, a second request
       while a take is open is dropped, an evicted filter entry gives ``MEMDONE``, and eight
       takes and eight writes are open at once.
   * - ``home_filter_race``
     - Returns that race takes, before and after them and while a reply waits for a credit.
   * - ``home_depth``
     - A burst of misses fills the take table while one requester has no credits. R must never
       wait, nothing may be pushed toward that requester, and once its credits return its held
       responses must leave in the order they became ready.
   * - ``home_order``
     - One requester sends 48 GETS for distinct lines while memory answers after 150 to 550
       cycles and its credits come back after 100 to 300 cycles. Four other requesters send
       16 GETS and write their lines back, and on four lines a holder returns its tokens one at a
       time while another slice is the persistent winner, so they are forwarded or taken back
       from memory for it. Every GETS must get one ``MEMWAIT`` and one reply with the line,
       all 96 responses must be matched to their reservation, and some replies must become
       ready at their ``MEMWAIT``'s reservation behind data that came later.
   * - ``home_order_blocked``
     - ``home_order`` with the requester's credits blocked for the first 2,000 cycles. Nothing
       may be pushed toward it meanwhile, and every GETS of the other requesters must be
       answered and forwards sent before its credits come back.
   * - ``home_read_error``, ``home_write_error``
     - Read errors on transient and persistent takes give error TOKs and leave memory's tokens,
       and a failed write-back still counts its tokens.
   * - ``home_persistent``
     - A write-back forwarded straight to the winner, a lower slice that wins and gets the
       tokens, an activation while a return waits behind stalled writes, memory's tokens taken
       for the winner, and tokens sent through memory while the forward credit is in use.
   * - ``home_handoff``
     - A winner leaves while its takeback waits for a take slot in a full take table, and the
       home's own slice, next in line, must collect the tokens.
   * - ``home_random_1`` to ``_3``
     - 100,000 cycles of requests, returns, writes and persistent requests, with 20% memory
       stalls and 3% read and write errors. Every persistent request must complete.
   * - ``home_memwait_order``
     - Two ``RSP_MEMWAIT`` toward one cache wait for a credit, the later in a lower take, and
       two forwards to persistent winners hold the push port when the credits come back. The
       earlier ``RSP_MEMWAIT`` must be pushed first.
   * - ``home_reply_order``
     - Two replies toward one cache whose ``RSP_MEMWAIT`` left before their data, the later
       in a lower take, with a reply toward another cache and two forwards holding the push
       port. The replies must be pushed in the order of their data.
   * - ``home_offer_gap``
     - 56 ``RSP_MEMWAIT`` toward seven caches fill the lower takes and one toward the eighth
       cache waits above them. When every credit comes back, the eighth cache's response must
       be offered again within 32 cycles of its last offer.
   * - ``home_reset``
     - A reset with reads and writes open at memory, and a request in the first cycle after it,
       which must wait for memory-ready.
   * - ``amo_alu_random``
     - The atomic ALU (``bhr_amo_alu_tb``) against a reference on integer types, 4,000 vectors
       for every op and size.

Smoke tests
~~~~~~~~~~~

``smoke_reset`` holds one slice in reset for 8 cycles and then without memory-ready for 32, and
the slice must accept nothing, answer nothing and drive no ring flit, credit or AXI request. The
``d2d_smoke_*`` tests join two links through a 4-cycle channel and a ring loop. Every pair must
leave the peer unchanged and in order, both sides must be up at the end, and each direction must
deliver enough pairs. ``d2d_smoke_clean`` requires a 7-cycle crossing, ``d2d_smoke_errors``
flips and drops flits and stalls the PHYs, and ``d2d_smoke_own_stall`` holds a DATA flit for
2,000 cycles with the shortest timeout, where the link must stay up.

The proof harnesses also run as simulation tests (``formal_props_*`` and ``d2d_formal_props_*``),
described under Formal proofs and Die-to-die link. The link's unit tests are described in Link
unit testbench, the guide beside that testbench.

Coverage
--------

``make coverage`` runs the whole suite in Verilator with line and branch coverage, merges the data
of every test and totals it over the files in ``rtl/``. It fails when a test with status ``must``
fails, when fewer than 90 % of the lines or 90 % of the branches are hit, or when a cover point
in the first table under Cover points is never hit. The cover points are read from that table and
counted from the ``COVER`` lines that the tests print, and the run names every one that is missed.
It also lists the cover properties that Verilator counted with ``--coverage-user``, for reference.

A line is hit when a statement block that contains it has run in any instance. A branch is one
arm of an ``if`` or of a conditional operator, as Verilator counts them, or one item of a
``case``. Only code that a build elaborates has points, so a unit that a build option removes is
counted only where a test builds it. Note that Verilator does not count the statements of a
function that is called from a continuous assignment, so they read as missed even when they run
(the ``case`` items of ``wakes`` in ``bhr_fe_park.sv``, for example). They are not excluded, so
the figures understate the coverage slightly.

.. list-table::
   :header-rows: 1
   :widths: 34 14 22 30

   * - Figure
     - Target
     - Measured
     - Make target
   * - Lines of ``rtl/`` hit
     - 90 %
     - 98.8 % (1,839 of 1,861), from 228 tests
     - ``make coverage``
   * - Branches of ``rtl/`` hit
     - 90 %
     - 99.1 % (1,323 of 1,335), from 228 tests
     - ``make coverage``
   * - Cover points hit
     - all 21
     - all 21
     - ``make coverage``

The figures come from the ``make coverage`` run of ``.ci/run`` on a clean clone of this tree,
which took 699 s on eight cores. The link's files in ``rtl/d2d`` count toward them. The tests of the builds without atomics or the
predictor and of the 64 KiB size (``sys_build_*``, ``sys_counters_no_*`` and ``fe_regs_small``) are
left out of the coverage run, because each of those builds would need a system model of its own,
and they run in ``make test`` only. The missed points are the ``case`` items of ``wakes`` noted
above and one other branch of ``bhr_fe_park.sv``, one branch of the LFSR, a reissue case and
three arms of the decision function of the hold in ``bhr_mshr_hold.sv``, the branches of the
error replay in ``bhr_pipe_decide.sv``, one branch of ``bhr_ptable.sv`` and the constant
functions of ``bhr_d2d_crc.sv``, which run only at elaboration. The figures of
each file are printed at the end of the run, and every missed point is listed in
``coverage_missed.txt`` in the build folder.

Coverage builds
~~~~~~~~~~~~~~~

Tests with the same top, file list and defines share one Verilator model. The random start state
that the simulator gives ``bhr_sys_randinit.f`` becomes Verilator's ``+verilator+rand+reset+2`` at
run time, so those tests share the model of ``bhr_sys.f``. Every build starts at once, and each
test runs as soon as its model is built. Verilator, the compiler and the tests share ``JOBS``
cores. The runner's own steps take them first, the largest model's first, and the cores that no
step waits for are lent to the compiler jobs of each build through make's job server.
Verilator's run-time library is compiled once and copied into every model. A model whose sources
and arguments have not changed since the last run is not verilated again, and make then compiles
only what is missing.

These settings keep the builds short. Each was measured on the eight-slice system model unless
the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Setting
     - Reason
   * - ``--output-groups 0``
     - With ``--build-jobs`` alone, Verilator joins the model's files into one file per build
       job. With three jobs the system model became three files of about 90 MB, and the compiler
       had not finished any of them after seven minutes.
   * - ``--unroll-count 8``
     - Loops of more than 8 passes are kept as loops. Full unrolling copied the bodies of the
       loops over the 64 MSHRs, with the address hash of ``home_slice`` inlined in each, into
       every slice, and doubled the generated code (274 MB against 133 MB).
   * - ``OPT_FAST=-O1``, ``OPT_SLOW=-O0``
     - Verilator's default of ``-Os`` took a third longer to compile than ``-O1`` (10 s against
       7.4 s for a 1.3 MB file). The slow-path code runs once, at start-up.
   * - ``-O0`` above 8 MB
     - A generated file above 8 MB is compiled without optimization, and only one such file is
       compiled at a time, because each can take several gigabytes of memory. Only the system
       testbench makes one today (10 MB in each system build).
   * - Assertions on
     - Kept, so that the coverage run checks the same assertions as ``make test``. Toggle coverage
       is not enabled.

Note that Verilator gives each instance of a module its own scheduling code, so the eight slices
of the system model are compiled eight times. This is the main cost of the system build that
remains.

Verilator inlines a task that waits on the clock at every call, together with every task that it
calls. A testbench must therefore not run its checkers from such a task when it is called from
many places. The MSHR file's testbench did, and became one function of 620,000 lines (44 MB).
Its ``step`` task now only waits for the falling edge and wakes an ``always`` block that drives
the inputs and runs the checks. The coverage build of that testbench is 7.7 MB in 30 files, none
above 1.4 MB, and Verilator takes 7 s of processor time and 83 MB over it (``make coverage``).
The block is placed after the test's ``initial`` block, because processes are seeded in source
order, and it draws from the random state of that block, so a seed gives one random stream for
the whole test.

The times below were measured with ``make coverage JOBS=3`` on the shared eight-core machine
while other jobs kept its load between 25 and 48, so each process got about a third of a core.
Processor times are the better guide.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Step
     - Processor time
     - Wall time
     - Make target
   * - Verilator, system model
     - 105 s
     - 224 s
     - ``make coverage``
   * - Compiler, system model, 44 of its 132 files
     - 751 s
     - 19 min
     - ``make coverage``
   * - One system test
     - not read
     - 5 to 40 s
     - ``make coverage``

Exclusions
~~~~~~~~~~

A point is excluded only when it cannot be reached by design, for example the default branch of a
case that decodes every value, or a block that holds nothing but assertions. Each exclusion is a
line of ``dv/coverage_exclusions.txt`` with the file, the kind of point, text that picks the source
lines and the reason. The runner drops the matching points when it totals the figures, prints how
many it dropped, and fails when an exclusion matches no line, so that an exclusion cannot outlive
the code it was written for. The file holds no exclusion today, because both figures reach their
target without one.

Formal proofs
-------------

The token properties are checked at the formal size (``+define+BHR_CFG_FORMAL``): three slices,
T = 3 tokens, one set of two ways, two MSHRs a slice and two response credits per source. A
whole-system check from reset does not reach a hand-off on the project's machines, so each
property is split into local accounts. Each account is checked on its own unit with the unit's
other inputs free, apart from the assumptions listed below, and the accounts are then added up
by hand. Today the accounts are shown from reset up to a stated depth. The induction steps that
would carry them to every depth are written but do not close yet (see Tasks and results).

Accounts
~~~~~~~~

A unit's account for a line L says that the tokens of L it holds equal the tokens of L that
arrived at its ports minus those that left, counted from reset. A harness keeps that difference
in a counter and compares it with the unit's holdings on every cycle. Owner bits are counted the
same way. A packet's tokens count only when its kind is ``TOK``, and a ring packet counts at its
tail flit. The line is a free constant, so the account holds for every line.

.. list-table::
   :header-rows: 1
   :widths: 16 30 30 24

   * - Unit (harness)
     - Arrives
     - Leaves
     - Held
   * - Ring stop (``bhr_formal_stop_top``)
     - Tail flits on both ring inputs, pushes from the cache (``cpush``, ``evq_push``) and the
       home agent (``hpush``)
     - Tail flits on both ring outputs, packets taken by the cache and the home agent
     - The three source queues, the six ejection queues and a tail flit in either output
       register
   * - Home agent (``bhr_formal_home_top``)
     - Returns and write-backs taken from the ring stop, the last read beat of an OKAY read of L
       (``ruser``)
     - Pushes to the ring stop, a write address of L (``awuser``)
     - The return register, takes of L holding memory's reply, writes of L before their address
   * - Cache agent (``bhr_formal_cache_top``)
     - Responses taken from the ring stop
     - Reply and eviction pushes to the ring stop
     - The tag array, responses in P1 to P3 before their tag write, an eviction pushed at P4

The queue accounts follow each queue from its write, commit and pop ports
(``dv/formal/bhr_formal_queue_acct.sv``). The tag array is followed from its write port, and a
further check ties that copy to what the array returns on every read.

How the accounts add up
~~~~~~~~~~~~~~~~~~~~~~~

Every transfer that carries tokens leaves one unit and arrives at another in the same cycle: the
cache and home pushes and the ejection handshakes join a slice's units, a ring output register
feeds the next stop's input, and the AXI read and write channels join a home agent to memory. The
memory contract of the interface specification gives memory's own account: a read of L that
returns OKAY takes L's tokens and owner bit out of the metadata and delivers them with its last
beat, and a write adds ``awuser``. The sum over every unit's holdings, the links and memory
therefore changes by the arrivals minus the departures of all units, which cancel in pairs, so it
stays at its value after reset: T tokens and one owner bit in memory for every line. This gives
the first two properties for the three-slice system on every cycle at which every account holds:

* Tokens are conserved. The sum is T.
* The owner token is unique. The owner-bit sum is 1.

The writer rule is local: the cache writes the data array for a store drain or atomic only while
the way holds T tokens, the owner token and valid data of the line (``cache_writer``). With
conservation, T tokens in one way are every token of the line.

A unit check covers every input sequence up to its depth, so in any run of the system from
reset each unit's account holds up to that depth. Proved by induction, the accounts would hold on
every cycle, and so would the two properties. As bounded checks, they hold for the first 10
cycles of every run, the depth of the shallowest unit task. The sum also needs two facts about
how the units are joined. First, each assumption below is met by the unit that drives the
signal, as the table shows. Second, the rings keep their framing: slice 0 stamps the pair phase,
and the rings of the three-slice harness are four cycles round, so every stop sees pair heads
alternate in step with the stamp. Each stop checks that its outputs keep the framing it assumes
on its inputs, and the even ring length is a property of the harness.

Assumptions
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Assumption
     - Meaning
     - Checked by
   * - Ring framing (``in_*``)
     - A response head arrives on a pair head, its tail follows in the next slot with the same
       header, and pair heads alternate once the first has passed.
     - The same stop's ``out_*`` assertions on its ring outputs.
   * - Ring routing (``in_route``, ``in_dest_known``)
     - A packet ejected here comes from another slice, on the ring its route takes.
     - Not proved formally. The sending stop routes by the destination (``src_cw``,
       ``src_ccw``), and the pushes carry the pushing slice as source (``push_known_dest``).
   * - Credits (``in_within_credit``)
     - At most ``CreditsPerSource`` packets from one slice wait for one agent of this slice.
     - Not proved formally. The credit counters of the sending stop and the credit lanes are
       checked in simulation (``credit_in_range``, ``pkt_fifo_no_overflow``).
   * - Reservations (``push_reserved``, ``push_known_dest``)
     - Every push and cancel uses a slot and a credit that its agent reserved, toward a known
       slice and the right agent, with this slice as source.
     - ``home_push_reserved`` and ``home_push_to_cache`` on the home agent,
       ``cache_push_reserved`` and ``cache_push_known`` on the cache agent.
   * - Credit returns (``credit_from_other``)
     - A credit on the ring never names this slice as the slice that popped.
     - Not proved formally. A stop returns its own credits on the local path.
   * - Ring requests (``req_from_ring``)
     - The home agent sees only GETS and GETX from known slices.
     - Not proved formally. The request class sorts persistent messages out.
   * - Memory (``mem_read_order``, ``mem_read_user``, ``mem_write_order``)
     - Read beats follow their address, two per read with one response, ``ruser`` is zero on an
       error and carries at most T tokens. Write responses follow their address.
     - The memory contract of the interface specification. The home agent checks that it
       never reuses an outstanding id (``home_read_id_free``, ``home_write_id_free``).
   * - Ejected packets (``rsp_from_ring``, ``rsp_for_cache``)
     - The home agent is given only ``TOK`` packets for itself, the cache agent only packets for
       itself, each with at most T tokens and an owner bit only with a token.
     - Not checked formally. The ejection queues sort by agent and destination, and the RTL's
       ``home_rsp_kind`` and ``home_rsp_tokens`` assertions run in simulation.
   * - Other inputs (``inputs_known``, ``table_in_range``, ``cfg_sane``, ``slice_in_range``)
     - Snoops, persistent forwards and table entries name known slices, and the registers hold a
       nonzero timeout.
     - Not checked formally. The request class, the persistent table and the registers drive
       them.
   * - Tokens in the system (``rsp_within_line``)
     - A response brings no more than T minus what the cache already holds of the line, no
       second owner bit, and leaves outside at least as many tokens as owner bits, because the
       owner token is one of the T.
     - Conservation itself. The assumption at cycle t follows from conservation up to cycle t,
       which the accounts give by induction over time. The writer rule is checked on the tracked
       line only, because only its responses are bound this way.

Tasks and results
~~~~~~~~~~~~~~~~~

The accounts are meant to be proved by smtbmc k-induction, whose base case checks every cycle
from reset up to k and whose step shows that k good cycles are followed by a good one. The step
needs invariants that the accounts alone do not give, so each induction task also asserts them:
the queue copies keep the queues' pointers, counts and heads, the reservation counts match the
queues, the credits toward the slice's own agents add up to ``CreditsPerSource``, the packets in
flight from each other slice match its ring queue, and the lanes' tail registers hold the head of
the source they pop. These four tasks do not close yet, so ``make formal`` also runs a bounded
check from reset of each account, and the induction tasks are listed as known issues
(``FORMAL_KNOWN`` in the Makefile).

A bounded task checks every cycle from reset up to its depth, with memory-ready free, so traffic
can start in the first cycle after reset. Each depth was chosen to cover the paths that move
tokens in and out of the unit at least once:

* The home agent at 11 cycles: a request accepted in the second cycle after reset takes three
  lookup stages, its read address and two beats follow, and the reply is reserved, loaded and
  pushed about 10 cycles after reset by a count of the stages (no cover point checks it), so one
  take can complete inside the depth. A return passes the return register into a write entry
  and out on the write address channel within three cycles, so that path completes several times
  over. At 12 cycles the solver gave no answer within five minutes.
* The cache agent at 10 cycles: a response taken in the first cycle after reset passes P0 to P3
  and writes its way by about cycle 5, and a snoop, persistent forward or eviction can hand the
  tokens out through P3 and P4 by about cycle 9, again by a count of the stages. A run made while
  the harness still had an error showed a store's data write at cycle 7, so that path is reached
  within the depth.
* The ring stop at 4 cycles only: a pushed packet leaves on a ring or on the local path within two
  cycles, and an arriving packet is committed and offered within two, so every path is used
  once, but no queue fills and no credit runs out. The solvers gave no answer for cycle 5 within
  five minutes (Yices, Bitwuzla and ABC's ``bmc3`` alike), so this depth is too short to matter
  and is listed as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 14 40 14 8 10 14

   * - Task
     - Checks
     - Engine
     - Depth
     - Run time
     - Result
   * - ``stop_bmc``
     - Ring stop: token and owner accounts, no queue overflow or underflow, output framing.
     - smtbmc, Yices
     - 4
     - 8 s
     - pass (too shallow, known issue)
   * - ``home_bmc``
     - Home agent: token and owner accounts, one outstanding read and write per id, pushes into
       reserved slots toward caches, with this slice as source.
     - smtbmc, Yices
     - 11
     - 43 s
     - pass
   * - ``cache_bmc``
     - Cache agent: token and owner accounts, the copy of the tag array, the writer rule, pushes
       into reserved slots toward known agents.
     - smtbmc, Yices
     - 10
     - 40 s
     - pass
   * - ``stop``
     - Ring stop accounts and their induction invariants.
     - smtbmc, Bitwuzla
     - k = 2
     - 12 s
     - known: the step fails on ``stop_queue_heads`` and ``stop_reserve_count``
   * - ``home``
     - Home agent accounts and their induction invariants.
     - smtbmc, Bitwuzla
     - k = 2
     - 6 s
     - known: the step fails on ``home_read_entries``
   * - ``cache_tokens``
     - Cache agent accounts and the promises to the ring stop.
     - smtbmc, Bitwuzla
     - k = 2
     - 17 s
     - known: the step fails on ``cache_tag_copy``, both accounts and ``cache_push_known``
   * - ``cache_writer``
     - Cache agent writer rule.
     - smtbmc, Bitwuzla
     - k = 2
     - 19 s
     - known: the step fails on ``cache_writer_holds_all``

The results are from the ``make formal`` run of ``.ci/run`` on a clean clone of this tree, on
an 8-core machine. The slice's tasks took 145 s in all. Which assertion a failing step reports
can change from run to run. Each failing induction step
is a state that no run from reset reaches (for example a queue head that its copy does not
match), so it calls for a further invariant rather than showing a fault. The step is kept at
k = 2 so that each of these tasks ends within a minute or two, and every induction task stops
after 120 s and every bounded task after 1,800 s. The base cases of the four induction tasks
pass.

``make formal`` runs the tasks one at a time, because each k-induction task runs two solvers,
and caps every process at 6 GB. It prints each task's summary and run time. A task that ends
without a proof, runs out of memory or times out fails the target, unless it is named in
``FORMAL_KNOWN``, in which case it is reported as a known issue. You can run one task with
``make formal FORMAL_TASKS=home_bmc``, and a whole-system task the same way, for example
``make formal FORMAL_TASKS=sys_cover``.

Progress bound
~~~~~~~~~~~~~~

The stated bound is argued here and checked in simulation, not proved. A persistent request
is served in at most about 150 cycles once it is the winner. Its PACT reaches every table within
17 cycles (an injection wait of at most 8 + 2 + 4 cycles on a four-cycle ring, then two hops).
Each holder finishes a hold of at most 14 passes and forwards its tokens in a PFWD pass, and
waits at most one ring round for a credit and 14 cycles to inject, about 80 cycles in all. The
home agent takes memory's tokens in parallel in about 50 cycles. The winner then holds the line
for at most 14 passes and sends PDEACT within 16 cycles. A slice can wait behind the two
lower-numbered slices, each served once on the line because a completed request marks the
waiting entries, so the bound is 3 x 150 = 450 cycles. The longest persistent request in the
four long simulations below took 196 cycles.

The local form of the bound (a slice that sees a PACT sends every token it holds or later
receives for the line to the winner within about 80 cycles, given a credit within one ring
round) would be a bounded-response proof on the cache agent, with the hold, the PFWD source and
the pipeline's source priority in its induction. It has not been written. The system cover
trace of a persistent request from its first miss to its PDEACT (``sys_cover``) still runs out
of memory before cycle 64, so ``make formal`` does not run it, and the trace is shown only by
``formal_props_focus_5`` in simulation.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

* Unbounded proofs. The k-induction tasks (``stop``, ``home``, ``cache_tokens`` and
  ``cache_writer``) do not close yet: each induction step still finds a state that no run from
  reset reaches, and needs further invariants. They are known issues of ``make formal``. The
  bounded tasks from reset pass, at the depths argued above, so the accounts are shown only up to
  those depths.
* The progress bound, and the system cover trace from a first miss to a PDEACT (see Progress
  bound).
* The credit rule and the ring routing are assumed on the ring stop's inputs and not proved on
  the sending stop, and the even ring length is a property of the harness.
* The home agent's and the cache agent's promises to the ring stop (pushes into reserved slots,
  toward known agents) are checked only in the bounded tasks.
* Memory is not a unit of the proof. Its account is the memory contract of the interface
  specification, which the proofs assume.
* Data. No property reads data, and the data RAMs are cut, so their read data is free. A check
  that data travels with the owner token is left to simulation.
* The RTL's own assertions are compiled out (``BHR_NO_ASSERT``), because the proof flow reads
  only immediate assertions and one-expression ``assert property``. They run in simulation.
* The accounts read unit ports and a few internal registers (the pipeline stages, the home
  agent's return register, take and write entries, the ring stop's lane, copy and credit
  registers, and the queues' pointers and header stores), so they must follow changes to those
  units.
* The whole-system bounded tasks of the earlier flow (``sys_tokens``, ``sys_owner``,
  ``sys_writer``, ``sys_progress`` and ``sys_cover``) are kept in ``dv/formal/bhr_formal.sby``
  but not run, because they run out of memory by cycle 13 on the current RTL.

Simulation of the same properties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/formal/bhr_formal_tb.sv`` runs the three-slice harness under random traffic, with each
property written as a concurrent assertion (``dv/formal/bhr_formal_sva.sv``). Four tests in
``dv/formal/tests.list`` run 20,000 cycles of traffic and then drain, and
``formal_props_focus_5`` runs 2,000 cycles with requests from slice 2 to line ``0x41`` only.
Each prints its longest persistent request and the cycles at which its first one started and
ended. A test fails on any property, on a request left unanswered or a persistent request left
open at the end, or when no crossbar response comes for 4,000 cycles while requests are open.

Netlist simulation
------------------

The 64 KiB netlist that goes into the layout is also simulated, outside CI, with ``make gate``.
It runs from unknown state with the ASAP7 kit's RVT cell models and without timing, and the RAM
macros are replaced by the models in ``dv/gate``. A model reads and writes on the rising edge as
the macro does. It returns unknown data for a read of the row being written and for an access
with an unknown enable or address, and a write with an unknown enable or address makes every row
unknown.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Target
     - Run
     - Passes when
   * - ``gate-reset``
     - One slice (``dv/gate/bhr_tb_gate_reset.sv``) with idle inputs. Reset is asserted before the
       first clock edge and held for 8 cycles, and ``mem_ready_i`` rises 4 cycles after reset ends.
     - At least one control output is unknown before reset, so the run did start from unknown
       state. Every control output is known on each of the 411 clock edges after reset ends, and
       the ID register then reads 0x42481003.
   * - ``gate-sys``
     - The system testbench of ``dv/sys`` on eight copies of the netlist. The test is
       ``sys_smoke`` unless ``GATE_SYS_TEST`` names another.
     - The system test passes with all of its own checks.
   * - ``gate-fault``
     - ``gate-reset`` on a copy of the netlist in which every register of the front end has lost
       its reset.
     - The reset check fails on unknown control outputs.

The control outputs are ``xbar_req_ready_o``, ``xbar_rsp_valid_o``, the ``valid`` and
reservation ``valid`` bits of all six ring outputs, ``pair_head`` and ``last`` of both response
rings, every AXI ``valid`` and ``ready`` output, ``axi_wlast_o``, ``apb_pready_o``,
``apb_pslverr_o`` and ``irq_o``.

The netlist that went into the layout was run with ``make gate`` and then with
``make gate-sys GATE_SYS_TEST="+test=random +ops=40 +watchdog=150000"``, which are the
arguments of ``sys_random_s1``. ``make gate-fault`` was run on the same netlist.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``gate-reset``
     - Passed. 22 control output bits were unknown before reset and none in the 411 cycles after it.
   * - ``gate-sys``, ``sys_smoke``
     - Passed in 4,194 cycles with 96 loads checked by the model, the same cycle count as the RTL
       at 64 KiB.
   * - ``gate-sys``, random traffic (seed 1)
     - Passed in 3,342 cycles with 541 loads checked, persistent requests included, the same
       cycle count as the RTL at 64 KiB.
   * - ``gate-fault``
     - The reset check failed on the faulty copy with unknown control outputs on all 411 cycles,
       as it must.

All four runs were repeated on the netlist of the current RTL (439,173 cells), after the
pipeline, home agent and ring stop were split into more modules, with the same results.

Die-to-die link
---------------

The link has a unit testbench of its own in ``dv/d2d``, described in ``dv/d2d/README.rst``. It
runs two instances over a channel model that corrupts, drops and stalls flits in each direction,
checks every delivered pair against a log of the pairs that entered the peer, and checks every
flit's CRC against a C implementation. The proof harness in ``dv/d2d_formal`` also runs as the
simulation tests ``d2d_formal_props_1`` and ``_2``.

The eight-slice testbench runs with eight link instances when it is built with ``BHR_TB_LINKS``
(``dv/sys/bhr_sys_links.f``). Each boundary then has a 4-cycle channel model in each direction,
and the device's memory-ready waits for every link. Every link run checks that each slot leaves
the peer unchanged and in order, that each crossing takes 8 cycles when the run injects no
error, that every receiver keeps its framing and hands out whole pairs, and that a bubble passes
every slice unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it covers
   * - ``sys_link_smoke``, ``sys_link_measure_hit``, ``sys_link_measure_remote_s1`` to ``_s4``,
       ``sys_link_measure_release``, ``sys_link_hammer``
     - The slice's measured targets with the links in place.
   * - ``sys_link_lr1_crossing``
     - Random traffic with every crossing timed on the ring signals.
   * - ``sys_link_errors``, ``sys_link_errors_heavy``
     - Random traffic with 2,000 and 10,000 ppm of corrupted flits and 1,000 and 5,000 ppm of
       lost flits on every channel. Each receiver's CRC error count must match the channel's.
   * - ``sys_link_lr2_ack_loss``, ``sys_link_lr3_ack_stall``, ``sys_link_lr4_two_stalls``
     - Lost acknowledgements, a 200-cycle stall of one link's reverse direction, and stalls of
       two links of one ring at once.
   * - ``sys_link_lr5_framing``, ``sys_link_lr6_late_up``, ``_late_up_swapped``
     - Framing at slice 0, and two boundaries coming up late after lost INIT_ACK flits.
   * - ``sys_link_lr7_first_lap``, ``sys_link_lr7_single_error``
     - A lost first DATA flit on boundary 0, with and without its NAK lost. Both are known
       failures.
   * - ``sys_link_retry_limit``
     - Every DATA flit of one link corrupted until it goes down. The test checks the cause, the
       error log and the interrupt, then resets the device and runs traffic again.
   * - ``sys_link_side_reset``, ``sys_link_reset_device``
     - A reset of one side of one link in mid-traffic, then the device reset, and a device reset
       in mid-traffic, each with an access in the first cycle a port can accept one.
   * - ``sys_link_registers``
     - Every link's register block, and its state in reset.

Runs in this tree
-----------------

These runs were made on the RTL of this tree unless the row says otherwise. Lint, test, elab,
coverage, mutants and formal are from one run of ``.ci/run`` on a clean clone, which took 21.8
minutes on eight cores. CI repeats them on every landing.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Result
   * - ``make lint``
     - Clean on the four option builds and the 64 KiB and formal sizes of the slice, and on the
       link at full and formal sizes and its core alone, in Verilator and slang.
   * - ``make test``
     - 245 tests passed and the 3 known failures below failed, in 282 s on eight cores.
   * - ``make elab``
     - No latch, loop, undriven or multiply driven net in the slice or the link.
   * - ``make coverage``
     - 98.8 % of lines (1,839 of 1,861) and 99.1 % of branches (1,323 of 1,335), every cover
       point hit, 228 tests passed and the known failures wrote no data, in 699 s.
   * - ``make formal``
     - The slice's bounded unit tasks pass (ring stop 4 cycles, home agent 11, cache agent 10).
       The four k-induction tasks fail and are reported as known issues. The link's bounded
       delivery and port tasks pass to 24 cycles and its cover task reaches every cover point.
       The link's unbounded tasks did not close and run only when named.
   * - ``make mutants``
     - 52 of the 59 planted faults killed by their tests, 24, 25, 49 and 57 proved equivalent by
       eqy, and 13, 39 and 51 waived and surviving, in 97 s. Row 20 left the table when the front
       end's input-register loss bits that it changed were removed.
   * - ``make model``
     - Every message, pipeline and link model run passed, and the reverted-rule runs failed as
       they must. The models do not cover the crossbar response port or the home's response
       order.
   * - ``make synth``
     - Met 384 MHz with 110 ps of setup slack by the synthesis estimate, 300,782 cells. The worst
       path runs from an MSHR's phase register to the hold sequencer's state.
   * - ``make synth-link``
     - Met 384 MHz with 1 ps of setup slack by the synthesis estimate, 36,866 cells. Run before this
       tree's front-end change, which the link does not contain.
   * - ``make pnr``
     - Laid out the 64 KiB slice whole and the link whole on this RTL. The slice routed with no
       DRC, antenna or wiring fault (366,400 cells, 343 macros), setup +102.6 ps slow and +336.6
       ps fast, hold +33.1 ps slow and +16.5 ps fast. The link routed with none (60,302 cells, 50
       macros), setup +184.6 ps slow and +406.2 ps fast, hold +26.2 ps slow and +16.9 ps fast. The
       equivalence check proved both routed netlists equal to their RTL.
   * - ``make gate``
     - The 64 KiB netlist of this RTL (266,940 cells, 343 macros) left reset from unknown state
       with every control output known in 411 cycles. Eight copies passed ``sys_smoke``.
       ``make gate-fault`` made the check fail on a copy whose front end lost its resets.

Known failures
--------------

These tests run in the suite with status ``known`` and do not fail CI. The missed targets and
weaknesses that no failing test shows are listed under "Known issues" in the README.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``sys_link_side_reset``
     - A reset of one side of a link stops the pair heads on that die's other ring, so the other
       link of the die fails its framing assertions before the device reset that must follow.
   * - ``sys_link_lr7_first_lap``
     - A lost first DATA flit and its lost NAK on boundary 0 add real pairs to the clockwise
       ring for good, and every crossing of link 0 then takes 74 cycles.
   * - ``sys_link_lr7_single_error``
     - The same with only the first DATA flit lost, and every crossing of link 0 takes 22 cycles.
