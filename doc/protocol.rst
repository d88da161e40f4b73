Token protocol
==============

Bharuch-L2 keeps the eight slices of a device coherent by token counting.
There is no directory. Every line has ``Tokens`` tokens (8 in every shipped
build, 3 in the formal build), and exactly one of them is the owner token.
Tokens move between slices and memory in response messages on the ring, and
their count is never created or destroyed. The home slice of a line, chosen by
``home_slice()`` in ``bhr_pkg``, acts for the memory behind its chiplet. A
miss first broadcasts a transient request. A request that keeps failing
becomes a persistent request, which every slice must serve, so the wait of any
request is bounded.

This document is the reference for the coherence units (MSHR file, snoop
responder, home agent and persistent table) and for the system testbench. Two
Murphi models check it. They are described at the end, together with the
counterexamples they produced and the directed tests that follow from them.

Tokens and permissions
----------------------

A slice can read a line while it holds at least one token and valid data. It
can write the line only while it holds all ``Tokens`` tokens. The owner token
always travels with valid data and with the dirty flag. The one exception is
a clean owner token returned to the home, which needs no data because
memory's copy is current. Memory's data is current whenever memory holds the
owner token. Non-owner tokens travel with or without data.

The tag entry (``tag_entry_t``) records what the slice holds:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``tokens``
     - Number of tokens held, 0 to ``Tokens``. A way with no tokens is free.
   * - ``owner``
     - The slice holds the owner token.
   * - ``dirty``
     - The data differs from memory. Only meaningful with ``owner``.
   * - ``data_valid``
     - The data array holds the current line. Cleared when ``tokens`` drops
       to zero.

The following hold at every instant, and both models check them:

* The tokens in caches, memory metadata, messages on the ring, the home's
  write queue and AXI reads in flight add up to ``Tokens``.
* Exactly one owner token exists in the same places.
* A slice that writes holds every token. A slice that reads holds a token and
  valid data, and the data is the last value written to the line.
* Data that travels with a token, and memory's data while memory holds the
  owner token, is the last value written.

A count above ``Tokens`` or a second owner token at any agent sets the sticky
protocol error (``ERR_TOKEN_OVER``, ``ERR_TWO_OWNERS``).

Messages
--------

Messages use three ring classes and the AXI user bits. Widths below are for
the default build (8 slices, 41-bit line address).

.. list-table:: Message classes
   :header-rows: 1
   :widths: 18 22 60

   * - Class
     - Type
     - Messages
   * - Request
     - ``ring_req_msg_t``
     - ``REQ_GETS``, ``REQ_GETX`` (transient), ``REQ_PACT``, ``REQ_PDEACT``
       (persistent)
   * - Response
     - ``rsp_hdr_t`` in ``ring_rsp_t``
     - ``RSP_TOK``, ``RSP_MEMWAIT``, ``RSP_MEMDONE``
   * - Credit
     - ``ring_crd_t``
     - One response credit returned to its source
   * - Memory
     - ``axi_user_t`` on RUSER and AWUSER
     - Memory's tokens on reads and writes

Each ring slot (``ring_req_t``, ``ring_rsp_t`` and ``ring_crd_t``) carries a
``valid`` bit and the slot reservation ``rsv`` (``slot_rsv_t``). In the default
build ``rsv`` is 5 bits, a valid bit and a 4-bit stop. A stop reserves a slot
by setting the valid bit with its slice id in the stop field. A link bubble
(``SlotBubble``) has the valid bit set and a stop of all ones (``rsv`` 0x1F),
which no slice id matches.

Request class
~~~~~~~~~~~~~

.. list-table:: ``ring_req_msg_t`` (57 bits)
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 2
     - ``REQ_GETS`` read, ``REQ_GETX`` write, ``REQ_PACT`` persistent
       activation, ``REQ_PDEACT`` persistent deactivation.
   * - ``dest``
     - 8
     - One bit per slice still to visit. A stop clears its bit when it
       accepts the request and leaves it set when its snoop or home queue is
       full, so the flit goes round again. The snoop queue holds 4 requests
       and takes one from each ring in a cycle. Persistent messages set every bit
       but the sender's and are always accepted.
   * - ``line``
     - 41
     - Line address. ``REQ_PDEACT`` carries the line of the entry it clears.
   * - ``requester``
     - 3
     - Slice that sent the request. Persistent table entries are indexed by
       it.
   * - ``attempt``
     - 2
     - 0 for the first transient attempt, 1 and 2 for the retries. A new
       transient phase after a hold starts again at attempt 0, always
       broadcasts and counts in ``CNT_REQ_RETRY``. The home and the snoop
       responder ignore the field. It is kept for the predictor and for debug.
   * - ``sector``
     - 1
     - Half of the line wanted first. Responses with data send it first.

Response class
~~~~~~~~~~~~~~

Every response occupies one pair of slots and travels as two flits, the first
with ``last`` clear and the second with ``last`` set. A response with data
sends the ``first_sector`` half in the first flit. A response without data
repeats its header in both flits. One credit returns per response.

.. list-table:: ``rsp_hdr_t`` (60 bits)
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``kind``
     - 2
     - ``RSP_TOK`` tokens and optionally data, ``RSP_MEMWAIT`` the home has
       started a memory read for this requester, ``RSP_MEMDONE`` the read
       finished and memory held no token.
   * - ``dest``
     - 3
     - Destination slice.
   * - ``agent``
     - 1
     - ``AGENT_CACHE`` or ``AGENT_HOME`` at the destination.
   * - ``src``
     - 3
     - Sending slice. The credit goes back to it.
   * - ``line``
     - 41
     - Line address.
   * - ``count``
     - 4
     - Tokens carried, including the owner token. 0 only in an error
       ``RSP_TOK``.
   * - ``owner``
     - 1
     - The owner token is among them. ``has_data`` must then be set, except
       in a clean token-only return to the home.
   * - ``dirty``
     - 1
     - Dirty flag travelling with the owner token. 0 without ``owner``.
   * - ``has_data``
     - 1
     - The two flits carry the line, one half each.
   * - ``memory``
     - 1
     - Set on ``RSP_MEMWAIT`` and on the home's reply to a memory read (a
       take). The reply ends the requester's ``RSP_MEMWAIT``.
   * - ``error``
     - 1
     - The memory read returned an AXI error. Set only with ``memory`` and
       ``count`` 0.
   * - ``first_sector``
     - 1
     - Which half the first data flit carries.

Every ``RSP_TOK`` except an error carries at least one token. A cache sends
``RSP_TOK`` to another cache or to the home. The home sends every response
type to caches only.

Credit class
~~~~~~~~~~~~

.. list-table:: ``ring_crd_t``
   :header-rows: 1
   :widths: 16 10 74

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - A credit is carried.
   * - ``dest``, ``src``
     - 3 each
     - Slice that receives the credit, and the slice whose ejection buffer
       freed it.
   * - ``agent``
     - 1
     - Agent whose buffer freed the entry.
   * - ``rsv``
     - 5
     - Slot reservation of the ring slot, as for every slot type.

Every source holds ``CreditsPerSource`` credits for each destination agent,
4 in the shipped builds and 2 in the formal build. Each ejection buffer holds
that many responses per source (``EjectEntries`` in all), so a response always
sinks.

AXI user bits
~~~~~~~~~~~~~

``axi_user_t`` (5 bits) holds ``owner`` and a 4-bit ``count``. It is RUSER on
every read beat and AWUSER on every write.

Memory contract
---------------

The HBM controller keeps each line's token count and owner bit in metadata
and honours the following contract, which the testbench memory model
implements.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Transfer
     - Effect on the metadata
   * - Read, OKAY
     - Returns the data and the metadata on RUSER, and sets the metadata to
       zero. This is called a take.
   * - Read, SLVERR or DECERR
     - Leaves the metadata unchanged. RUSER is ignored.
   * - Write
     - Adds the tokens on AWUSER to the metadata, even when the response is
       an error, and writes the data under WSTRB.
   * - Token-only return
     - A one-beat write with every WSTRB bit low. Only the metadata changes.
   * - Reset
     - Drops every outstanding transaction, sets every line's metadata to all
       ``Tokens`` tokens with the owner bit, then asserts ``mem_ready_i``.

Writes to one line complete in issue order. A read of a line is issued only
after every earlier write to that line has completed. A write is never held
behind a read.

Transient requests
------------------

A miss allocates an MSHR and sends ``REQ_GETS`` (read) or ``REQ_GETX``
(write or atomic). A slice that holds tokens for the line, has no live MSHR
for it and sees no active persistent entry for it answers at once:

.. list-table:: Transient reply policy
   :header-rows: 1
   :widths: 14 38 48

   * - Request
     - Held by the responder
     - Reply
   * - GETX
     - Any tokens
     - All tokens, with data if it holds the owner
   * - GETS
     - All tokens, owner, dirty
     - All tokens with data (migratory sharing)
   * - GETS
     - Owner and at least 2 tokens
     - Data and one non-owner token
   * - GETS
     - Owner only
     - The owner token with data
   * - GETS
     - Non-owner tokens only
     - Nothing

A slice with a live MSHR for the line never answers a transient request for
it. A slice whose persistent table has a valid entry for the line answers no
transient request either, because its tokens are owed to the persistent
winner. Dropping a transient request is always safe, which is why the
duplicate tags can filter snoops. A snoop pass that finds no free response
credit toward the requester also drops the request instead of waiting, so the
requester gets nothing from that slice until its next attempt. When one credit
is left, the cache side may take it only on every other cycle, because the
home agent has the turn on the cycles between, whether it asks or not.

Home agent
----------

The home agent answers transient requests for memory. It accepts a
``REQ_GETS`` or ``REQ_GETX`` for one of its lines while at least 5 takes of
its take table are free and no persistent take is due. The table has one take
per AXI read id, 64 in the default build. A request that the home does not
accept comes round the ring again, or waits in the ring stop when it comes
from the home's own slice. For an accepted request the home does the
following:

1. If the memory-token filter shows the line at zero, a take of the line is
   already in flight, or its persistent table has a valid entry for the
   line, it drops the request.
2. Otherwise it allocates a take and issues the read at once. The take's
   ``RSP_MEMWAIT`` waits for a credit toward the requester's cache and is
   then sent.
3. When the read returns OKAY with tokens, the reply is one ``RSP_TOK`` with
   ``memory`` set and memory's tokens, with data only if the owner token came
   back. With no tokens it is ``RSP_MEMDONE``. On a read error it is
   ``RSP_TOK`` with ``memory`` and ``error`` set and ``count`` 0. The reply
   waits for a credit toward the requester's cache and is sent after the
   take's ``RSP_MEMWAIT``.

No credit is held across a take. Each response of a take waits for its own
credit, and the responses that wait toward one cache take its credits in the
order in which they became ready:

* An ``RSP_MEMWAIT`` becomes ready when its take is allocated.
* A reply becomes ready when its data is back and its ``RSP_MEMWAIT`` has
  taken its credit, whichever comes later. The reply of a persistent take,
  which has no ``RSP_MEMWAIT``, becomes ready when its data is back.
* Of the responses toward one cache that become ready in the same cycle, a
  reply whose data arrived comes first, then a reply whose ``RSP_MEMWAIT``
  took its credit, then the ``RSP_MEMWAIT`` of a new take.

Only the oldest waiting response toward each cache is offered for a credit,
so a credit freed toward a cache goes to the response that became ready
first. The home has one reservation register. It offers these oldest
responses in rotation by cache, starting after the cache it offered last, and
alternates with the forward reservations for persistent winners while both
wait. An offer stays up for two cycles, one on each turn of a shared last
credit, unless it is granted in the first, and then gives way. A granted offer
takes a credit toward the destination and a slot in the ring stop's home reply
queue, which holds 12 responses. A cache's next response is offered only
after the one before it has entered that queue, so responses toward one cache
also enter the queue in their order, and a reply always follows its
``RSP_MEMWAIT``.

A response toward a cache that has ``k`` responses ahead of it toward that
cache takes its credit within ``(k + 1)(F + D)`` cycles of becoming ready. A
take has at most one waiting response, so ``k`` <= 63 and the wait is at most
``64(F + D)``. After the response ahead of it takes its credit, it waits at
most ``D`` for a free credit and at most ``F`` for an offer, and an offer
covers both turns of a shared last credit. The two terms are as follows:

* ``F`` is the longest time from one offer of a waiting oldest response to
  its next. Each of the 7 other caches is offered at most once in between,
  each offer lasts at most two cycles, and each can follow one forward offer
  of two cycles, so ``F`` = 8 × 2 × 2 = 32.
* ``D`` is the longest time until the response ahead has entered the home
  reply queue, a credit toward the cache is free on an offer and the queue
  has room. The slice holds
  ``CreditsPerSource`` credits toward the cache, and each credit in use comes
  back within one credit loop, which covers the wait in the ring stop, the
  crossing, the pop at the cache and the credit's way back. This assumes that
  the cache pops its responses as they arrive, and that the stop's cache
  side, which takes credits toward the cache only for its own replies, does
  not take every credit freed while a home response waits. Neither is
  derived, so ``D`` has no figure.

The ring keeps the responses of one slice to one cache in the order in which
they enter its ring stop, because a unicast takes a fixed route and a
response always sinks. The MSHR relies on this. ``RSP_MEMWAIT`` always
arrives before the reply to the same take, so a reply that ends the wait can
never be overtaken by the wait it ends.

A write-back or token-only return that reaches the home is accepted into its
write queue and written to memory. With a valid persistent entry for the line
the home can instead send the tokens straight to the winner on the credit it
reserves for that entry. It does so only when the return carries data or no
owner token. A clean token-only return that carries the owner token has no
data, so it is written to memory and taken back for the winner (see CE-1).

Memory-token filter
~~~~~~~~~~~~~~~~~~~

The filter (``FilterEntries`` entries) lists lines whose memory metadata is
known to hold no token. It only saves takes, so losing an entry is always
safe.

* An entry is set when a take returns OKAY, unless the home accepted a
  write-back or token return for the line after that take was issued.
* An entry is cleared when the home accepts a write-back or token return for
  the line.
* An entry can be evicted at any time.

The exception to setting is needed because a write accepted after the take
can reach memory before or after the read. For example, memory holds 7 tokens
including the owner and slice 2 holds 1. Slice 0 sends GETS and the home
issues a take. Slice 2 evicts, and the home accepts and writes its token. If
the read is performed first and the write second, the take returns OKAY with 7
tokens but memory now holds 1. Setting the filter here would hide that token
from every later request and from a persistent request, which would then wait
forever. The message model checks that the filter never shows zero while
memory holds a token (see CE-4).

Persistent takes
~~~~~~~~~~~~~~~~

The home's persistent table is its slice's table. Whenever an entry for one of
its lines is valid and the filter does not show the line at zero, the home
takes memory's tokens for the winner. It starts such a take on a ``REQ_PACT``,
on a ``REQ_PDEACT`` that makes another entry the winner, and after writing a
return that arrived while an entry was valid. A take that still waits for a
take slot when its winner deactivates is dropped, and the new winner's take
collects the same tokens. This also holds when the new winner is the home's
own slice. The take waits only for a free take slot, and while it waits the
home accepts no transient request. The read is then issued at once, and the
reply waits for a credit toward the winner in the same order as every other
response toward that cache. The reply goes to the slice that was the winner
when the take was issued, which passes the tokens on if it is no longer the
winner. A take that finds no tokens sends nothing and takes no place in the
order. A read error sends the error ``RSP_TOK``, which ends the winner's
persistent request.

Timeout, retry and backoff
--------------------------

The MSHR sends its first transient request and starts its timer (register,
default 96 cycles). On timeout it waits a random 0 to 31 cycles from the LFSR,
masked by the backoff register, and retries with a broadcast. After the
second retry times out, the MSHR asks for the slice's persistent slot.

Transient requests leave the MSHR file one at a time through a request
register, which the ring stop empties. Retries, and new attempts of an MSHR
that has already sent a request, are loaded ahead of first requests, except
that a waiting first request takes the load after each retry. Within each
group the register takes the first waiting MSHR above the one of that group it
loaded last, wrapping round. A clean miss goes to the ring stop in its allocation cycle
when the register is empty and no other MSHR waits, and is loaded if the ring
stop does not take it. It is also loaded into a register that the ring stop
empties in that cycle when no other MSHR waits. A loaded request is withdrawn when its MSHR leaves
the send phase before the ring stop takes it, for example because its need was
met. The timer starts when the ring stop takes the request.

``RSP_MEMWAIT`` holds the timer, keeping the time left, while the MSHR waits
out attempt 0. That is the first attempt of the MSHR and of every new
transient phase after a hold. The timer runs on when ``RSP_MEMDONE`` arrives
or a pass changes the tokens that the slice holds for the line, which memory's
``RSP_TOK`` always does. At any other time, and with no MSHR for the line,
``RSP_MEMWAIT`` is dropped. One left over from an earlier MSHR or transient
phase for the same line holds attempt 0 until the reply that follows it, which
is bounded by the home's response order.

The first attempt can go to the predictor's destination set (the predicted
holder and the home) when the predictor has a confident entry. Retries always
broadcast.

Persistent requests
-------------------

Each slice has a persistent table with one entry per slice
(``ptable_entry_t``: ``valid``, ``line``, ``marked``) and can run one
persistent request of its own at a time. The oldest escalated MSHR takes that
slot.

Activation
   The requester sets its own entry and broadcasts ``REQ_PACT``. It may do so
   only when none of its entries for the line is marked.

Winner
   For a line, the winner is the valid entry with the lowest slice id in the
   local table. Tables can differ for a few cycles while messages travel, and
   tokens sent to a slice that is no longer the winner are passed on.

Forwarding
   Every slice that holds tokens for a line whose winner is another slice
   sends all of them to the winner, with data if it holds the owner token,
   in a later pipeline pass. Tokens that arrive later are passed on the same
   way. The only exception is a slice in the hold of a satisfied MSHR, which
   forwards after the hold.

Completion
   A persistent request completes when it holds all ``Tokens`` tokens and
   valid data, for reads as well as writes, or when memory's error reply
   reaches it. After the hold, the requester marks every valid entry for the
   line in its own table, clears its own entry and broadcasts
   ``REQ_PDEACT``.

Deactivation
   A slice that receives ``REQ_PDEACT`` clears the sender's entry and its
   mark.

Ordering
   ``REQ_PACT`` and ``REQ_PDEACT`` from one slice reach each other slice in
   issue order. A ``REQ_PACT`` for a valid entry, or a ``REQ_PDEACT`` for an
   invalid one, is a protocol error.

Marking makes arbitration fair. Once a persistent request's activation has
reached every slice, each other slice completes at most one persistent request
for the line before it does, because the completer's mark blocks its next
activation until the waiting entry is cleared. With 8 slices a persistent
request is therefore passed at most 7 times. Victim choice avoids a way whose
line has a valid entry whenever the set has another candidate.

Satisfied lines and the hold
----------------------------

An MSHR's need is met by a token and valid data for a read, and by all
``Tokens`` tokens and valid data for a write or a persistent request. The
slice then holds the line for at most ``HoldPasses`` (14) pipeline passes and
answers no request for it, persistent ones included. The passes serve, in
order:

1. the MSHR's targets (up to ``TargetsPerMshr``),
2. the requests parked on the line (up to ``HoldParkedMax``), but only once
   no target is left, because every target is older than every parked
   request (see CE-2),
3. the drain of the line's write-combining entry, last, so stores merged
   during the hold drain while every token is still present.

One hold sequencer serves the MSHRs of a slice, one line at a time, and
takes waiting MSHRs in rotation. A persistent request goes first, and after it
an MSHR in a retry attempt or with a write need, unless the hold just ended
was itself taken first. The sequencer takes the next MSHR in the cycle it
decides the last one.

A request that lacks a resource on its pass (response slot, buffer entry)
stays where it is, and so does every request behind it. When the hold ends,
a persistent requester sends ``REQ_PDEACT``. The MSHR retires if no target is
left. Otherwise it stays allocated. If it still has its permission and no
other slice is the persistent winner, it starts another hold. If its
permission is gone, it starts a new transient attempt.

A store or atomic that parks behind a read MSHR raises that MSHR's need to
write, so the hold has every token when it drains the stores.

Parking and the port
--------------------

A load to a line whose MSHR exists joins its targets. The load parks instead
when the MSHR already has ``TargetsPerMshr`` targets or is in its hold, which
counts from the pass that meets its need or reports its read error. A store
or atomic to a line that has an MSHR parks, whether or not the MSHR has
targets. A new request parks behind any parked request of its line, including
one that parked in the pass just ahead of it.

The parked requests of a line leave the park list in the order in which they
parked. A parked request is replayed when its blocking condition clears, and
the oldest ready request of a line is replayed first. A replay stays parked
while any request of its line that parked before it is still parked, so of the
parked requests of a line only the oldest can be performed. When an MSHR
retires with requests still parked on its line, the oldest is replayed. If it
needs an MSHR, the one it allocates goes straight to the persistent slot,
without a new transient phase, and the line's other parked requests wait on
it. Together with the hold, this serves every request accepted for a line
within two rounds.

To keep that bound, a line has at most 8 targets and 4 parked requests. The
count of a line is its parked requests, including one that parks at P2, and
its requests that the port has accepted and that have not reached P2 (in the
input register, the input queue or P1). While the count is 4 for any line,
the port accepts no request at all. Only an accepted request can take its
line to the limit, so the port watches one line at a time.

Request bound
-------------

Every request that the port accepts is answered within the bound ``B`` below,
counted from acceptance to the cycle the response is offered. The bound
assumes that the crossbar takes every response when it is offered, so a
testbench adds the cycles in which any port held a response back. It uses the
following quantities.

.. list-table:: Terms of the request bound
   :header-rows: 1

   * - Symbol
     - Meaning
     - Default build
   * - ``t``
     - ``TIMEOUT`` register, in cycles
     - 96
   * - ``b``
     - ``BACKOFF`` mask, the longest backoff in cycles
     - 31
   * - ``r``
     - retries before escalation (``MaxRetries``)
     - 2
   * - ``H``
     - hold passes (``HoldPasses``)
     - 14
   * - ``G``, ``K``
     - targets of an MSHR (``TargetsPerMshr``) and parked requests of a line
       (``HoldParkedMax``)
     - 8, 4
   * - ``N``
     - MSHRs of a slice (``NumMshrs``)
     - 64
   * - ``C``
     - slices that can request one line, one per chiplet (``NumChiplets``)
     - 4
   * - ``M``
     - memory read latency, from the read address to its last data beat
     - 150 in the testbench
   * - ``L``
     - one lap of a ring, one cycle per on-die hop and 8 per crossing
     - 36
   * - ``a``
     - longest time a transient request waits in the request register for
       the ring stop, which depends on ring traffic
     - 1 on an idle ring, 51 in the testbench's check
   * - ``Q``
     - longest time from a home response becoming ready until its ring stop
       injects it, ``64(F + D) + 1,872`` with ``F`` and ``D`` as under Home
       agent
     - 3,920 + 64 ``D``, left out of the figures

The bound is built from six steps.

1. Admission. At most 6 requests are ahead of a new one in the input
   register and the input queue. P0 gives drains, parked crossbar requests
   and new ones a turn at least once in every 4 cycles while one of them can
   go. Drains take turns with crossbar requests, and parked requests with new
   ones, so a new request that can go is taken within 16 cycles. Every new
   request except a device store can go only while a response slot is free.
   While all 8 slots are full one frees within 6 cycles (step 6), but a hold
   pass or a fill can take it first, so no derivation bounds the wait for a
   slot. The bound therefore takes as an assumption that P0 takes a new
   crossbar request at least once in every 16 cycles while one waits, so a
   request reaches P2 within ``A`` = 8 × 16 = 128 cycles.
2. Transient phase. A waiting first request takes every other load of the
   request register, and each group is loaded in rotation, so a request waits
   for at most ``2N - 1`` other loads and the ring stop takes it within
   ``S = 2N a`` cycles. The first attempt then waits ``t`` cycles, held by
   ``RSP_MEMWAIT`` for at most the ``M + Q + L`` cycles until memory's reply
   arrives. The reply is ready once its data is back, because its
   ``RSP_MEMWAIT`` took its credit before it arrived. Each of the ``r``
   retries waits up to ``b`` cycles of backoff, ``S`` cycles for the ring
   stop and ``t`` cycles of timeout, so
   ``E = (r + 1)(S + t) + r b + M + Q + L``.
3. Hand-off. A winner collects every token within ``2L + M + Q`` (its
   ``REQ_PACT`` reaches each holder within ``L``, their tokens come back
   within ``L``, and memory's come back within ``M + Q + L`` of the home's
   take). Its hold starts after at most two other holds. A hold pass takes
   at least 3 cycles and longer behind a read-merge-write or ring responses,
   and a hold also waits for the replays of its parked requests and for
   response slots, which the port's response arbitration and backpressure
   stretch. No derivation bounds this, so the bound takes a hold of
   ``8(H + 1)`` cycles, 8 a pass, as an assumption. Its ``REQ_PDEACT``
   reaches every slice within ``L``, so ``h = 3L + M + Q + 24(H + 1)``.
4. Persistent request. Because of marking, at most ``C - 1`` other
   persistent requests for the line complete ahead of it, so it completes
   within ``P = C h`` of its activation. A slice runs one persistent request
   at a time, oldest first, so an escalated MSHR waits for at most ``N - 1``
   others and is done within ``N P``.
5. Rounds. An MSHR's round, from allocation to retirement, therefore lasts at
   most ``R = E + N P``. Because ``G + K + 1 <= H``, one hold serves every
   target, the parked requests of the round and the line's drain. A request
   that joins or allocates an MSHR is served in that MSHR's round. A request
   that parks is served in the hold of the MSHR it parks behind or in the
   round of the MSHR it allocates when it is reissued. A device-scope release
   waits for every store that the slice accepted before it, each of which is
   served as above, and each buffered entry drains in the hold of its own
   MSHR's round.
6. Response. Side answers, release answers, pipeline responses and buffer
   acknowledgements share the port's output register, as the slice
   interface specification gives under Response arbitration, and a response
   at the head of its source is offered within 6 cycles. A pipeline response
   waits in at most 8 response slots, so it is offered within 8 × 6 = 48
   cycles of being produced. A device release's answer waits behind at most
   3 older ones in the release queue, so it is offered within 4 × 6 = 24
   cycles once it and every older release have completed. A device store's
   acknowledgement waits behind at most 63 others, because the 16 buffer
   entries send up to 4 each in drain order, so it is offered within
   ``W`` = 64 × 6 = 384 cycles of its entry's drain. ``W`` is the longest of
   these waits.

The bound for any request is then ``B = A + 2R + W``. With the registers at
reset, ``M`` = 150 and ``a`` = 1, ``E`` = 920, ``h`` = 618, ``P`` = 2,472 and
``B`` = 318,768 cycles. These figures leave out ``Q``, the home's wait to send
a response in its turn, because ``D`` has no figure, and each cycle of ``Q``
adds ``2 + 2NC`` = 514 cycles to ``B``. They also leave out the wait of a
persistent take for a take slot, which ends when earlier takes finish. The
term ``N P``, the queue for the slice's persistent slot, dominates. It matters
only when many MSHRs of one slice escalate on lines that other chiplets
contend for. The hammer target of 2,000 cycles is a
separate figure for the hammer traffic, where a slice has at most 2 lines in
its persistent queue.

The ring stop takes a request within 51 cycles while no stop refuses a flit
that it reserved a slot for: it reserves a slot after 8 cycles of waiting, at
most one reservation of each other stop is ahead of it, and the slot comes
round within a lap. A flit that a full snoop queue or a home without free
takes refuses keeps its slot, so no figure for ``a`` is derived under
traffic. The system testbench checks every request against ``B`` with ``a`` =
51 and ``Q`` left out, which gives 357,168 cycles at reset values.

In ``Q``, ``64(F + D)`` is the wait for a credit and a slot in the home reply
queue, as the Home agent section gives it. A response flit always sinks, so
the same reservation rule injects a response within 51 cycles, and its tail
follows in the next cycle. The stop's response lane on each ring serves the
cache side's replies, the home reply queue and the eviction queue in
rotation, so the head of the home reply queue leaves within 3 × 52 = 156
cycles, and a response that holds a slot in the queue leaves within
12 × 156 = 1,872 cycles.

A request that waits for a free MSHR, or for a way of its set that no MSHR
holds, is replayed when any MSHR retires. Such a replay is not ordered
against newer requests that take the freed MSHR or way, so the bound holds for
it only while the freed resources reach it in turn.

Stray tokens
------------

An ``RSP_TOK`` that finds no MSHR is absorbed into the line if it is present,
else into a newly allocated way, else sent to the home as a return. Processing
an incoming ``RSP_TOK`` never waits for a credit toward another cache,
because tokens owed to a persistent winner leave in a later pipeline pass.
Stray ``RSP_MEMWAIT`` and ``RSP_MEMDONE`` are dropped, and so is an error
``RSP_TOK`` that finds no MSHR.

Memory read errors
------------------

An error ``RSP_TOK`` ends the MSHR for the line in whatever attempt it is.
The tokens already in the line stay. The slice then does the following:

* Ends the wait for memory and gives every target an error response.
* Ends a persistent request (hold, mark, ``REQ_PDEACT`` as on completion).
* Discards the line's write-combining entry, logs the lost stores with
  ``ERR_WCB_LOST`` and the line address, and raises the interrupt. Acknowledged
  chiplet stores to those bytes are lost, and software learns it from the log.
* Answers every device store in the discarded entry, which is not yet
  acknowledged, with an error.
* Marks every request parked on the line with the error, whether it waits for
  the MSHR, for a free MSHR or for a free buffer entry. A marked request
  is answered with an error whenever it is replayed, in the hold that ends the
  MSHR or after the retirement, and it never joins or allocates an MSHR or
  merges into the buffer. A parked store is dropped like the buffered ones, and
  a release waiting for it completes with an error.
* Completes every release waiting on the entry with an error.

The read error itself is logged as ``ERR_AXI_READ``. A marked request that
finds no free response slot in the hold stays parked with its mark, because the
hold does not wait for crossbar responses. After the retirement it is replayed
only when a response slot is free, and then answered with the error. An AXI
write error is logged as ``ERR_AXI_WRITE``, and its tokens count as returned.

Reset and memory ready
----------------------

``mem_ready_i`` is a device-wide ready. It is asserted only when every memory
controller has reset its metadata and every slice is out of reset. Until it
is asserted, no port accepts a transfer and no slice injects a request or
response. The ring stops and the persistent tables accept messages from the
release of reset, so nothing in flight is lost when chiplets leave reset at
different times. All slices of a device are reset together, because a slice
reset alone would lose the tokens it holds.

Release and the port
--------------------

A device-scope release waits for every store that the slice accepted before
it, whether the store is in the input queue, in the pipeline, parked or
buffered, as the slice interface specification gives under Operations.

Pipeline rules
--------------

The slice pipeline reads protocol state at P1 and writes it at P3, so the
following rules keep a later operation from acting on a stale view:

* An operation at P2 sees the effect of every older operation. The tag array
  forwards the tag writes of the one to three operations ahead of it. The
  MSHR file, write-combining buffer, persistent table and park list fold the
  P2 updates of older operations into the match vectors they register at P1.
  P0 holds an operation behind a read-merge-write of its line until the write
  is done. The pipeline model checks a simpler form of this rule, in which P0
  holds an operation while one for the same set is in P1, P2 or P3.
* The first target of a read MSHR is answered from the arriving fill at P2
  only when the write-combining buffer has no entry for the line. Otherwise it
  is answered through P4, with the buffered bytes merged (see CE-5).
* Loads merge buffered bytes at P3 and are answered at P4, whether they hit or
  are replayed.
* An operation enters P0 only when it holds every output resource it can
  need, so a hold pass that lacks a response slot leaves its request in place
  instead of stalling the pipeline.

Deadlock freedom
----------------

Dependencies between message classes run one way:

1. A request (transient or persistent) waits only on response credits.
2. The cache agent waits only on home credits, and only to return tokens.
3. The home agent waits on AXI, which always drains, and on response credits
   toward caches. A cache returns those credits as it pops the
   responses, which waits at most on credits toward home agents, and a home
   agent pops its own responses into its write queue or onto a forward
   credit that it already holds.
4. Responses always sink, because credits are reserved before they are sent.
5. Credits always sink.

Persistent messages are always accepted and never circle the ring. Because
no class waits on a class above it, no cycle of waits can form.

Model checking
--------------

Two Murphi models check this protocol with rumur. ``make model`` builds and
runs them outside CI. The generated C is compiled with ``-O2 -mcx16``, every
idle field is undefined so that it does not multiply the states, and each
verifier runs with two threads.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Content
   * - ``dv/murphi/token_protocol.m``
     - Message model: 3 slices, one home with memory (the home agent of slice
       0), 1 line, 3 tokens
   * - ``dv/murphi/slice_pipeline.m``
     - Pipeline model: one slice clock by clock against an abstract rest of
       the system
   * - ``dv/murphi/model.mk``
     - The ``model`` target, included by the top-level ``Makefile``

The pipeline model runs twice. Its safety run checks the invariants at full
size with the liveness properties removed, and its liveness run keeps them at
a smaller size, because rumur's liveness pass is far slower than its search.
The message model runs seven times, each run enabling one group of features on
top of the base protocol. Two more runs check copies with one fixed rule
reverted, and they must fail with the counterexample that the rule fixes.
This shows that the checks can fail.

Message model
~~~~~~~~~~~~~

The message model holds the caches, MSHRs, persistent tables, the home agent
with its filter, take slot and write queue, and memory metadata. Responses
between caches travel unordered. The home's responses to each cache and the
persistent messages between each pair of slices travel in order. Every
message that a state does not expect stops the run with an error.

The unordered network is kept as a sorted multiset. A message is inserted at
its place in key order and removed by closing the gap, so two states that
differ only in the order of messages in flight are one state. The caches are
not a scalarset, because slice 0 holds the home agent's persistent table and
the persistent winner is the lowest slice id. For these two reasons the model
declares no scalarset, and rumur's symmetry reduction has nothing to do.

Constants at the top of ``token_protocol.m`` select the features, and
``model.mk`` sets them for each run and checks that every setting took
effect:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Constant
     - Effect when true
   * - ``Evictions``
     - Up to ``EvictBudget`` (2) evictions, and stray tokens sent on to the
       home
   * - ``ReadErrors``
     - Up to ``ErrorBudget`` (1) memory read errors on a take
   * - ``Persistent``
     - An MSHR escalates after ``MaxAttempt`` retries, and the home serves
       persistent requests
   * - ``MissesEscalate``
     - A miss can also go straight to the persistent slot, as a reissued
       parked request does
   * - ``TransientMisses``
     - A miss can start with a transient request (true by default)
   * - ``FilterWaitsForReturns``
     - The fixed filter rule of CE-4 (true by default)
   * - ``SharedStart``
     - Further start states in which two slices share the line: one holds
       the owner token, data and T - 1 tokens, the other one token and data

Every run starts at most ``MissBudget`` (2) misses and evicts at most
``FilterEvictBudget`` (1) filter entries, and the eviction race run starts
one miss. Write hits are not limited.

.. list-table:: Message model runs
   :header-rows: 1
   :widths: 26 74

   * - Run
     - Content
   * - ``token_protocol_base``
     - Transient requests with one retry, ``RSP_MEMWAIT`` and
       ``RSP_MEMDONE``, the home with the filter and its eviction
   * - ``token_protocol_evictions``
     - Base with evictions, returns that race takes and stray tokens. No
       filter eviction.
   * - ``token_protocol_errors``
     - Base with a memory read error on a take
   * - ``token_protocol_persistent``
     - Two persistent requests for one line, both issued straight to the
       persistent slot, with evictions and a read error. No transient
       requests.
   * - ``token_protocol_mixed``
     - Transient and persistent requests together. A transient miss
       escalates when its first attempt times out, and a miss can also go
       straight to the persistent slot. No filter eviction.
   * - ``token_protocol_evict_race``
     - Evictions racing persistent activations. The line starts at memory or
       shared by two slices, one slice misses with a transient request that
       escalates when its first attempt times out, and up to two slices
       evict, so an owner or a sharer can evict while the ``REQ_PACT`` is on
       its way. No filter eviction.
   * - ``token_protocol_liveness``
     - The persistent run with the liveness properties
   * - ``filter_race``
     - The evictions run with the filter set on every OKAY take

Every run checks the invariants under "Tokens and permissions", that the
filter never shows zero while memory holds a token, and deadlock freedom. A
state in which nothing can happen is a deadlock, unless the run has used its
misses and every MSHR, queue and message has drained. In a run without
persistent requests, an MSHR that has used its retry may also be left
waiting at the end, because escalation is outside that run. The runs with
persistent requests also check that a persistent request is passed by at
most one persistent request of each other slice once its activation has
reached every slice. The liveness run checks that every MSHR can always
retire and that every persistent request can always complete.

Pipeline model
~~~~~~~~~~~~~~

The pipeline model runs one slice clock by clock. P0 picks a source among
those that are ready (ring response, hold pass, persistent forward, snoop,
drain, replay queue head, input queue). An operation decides at P2 and writes
tags and buffers at P3, and loads merge buffered bytes and are answered at P4.
P0 holds while an operation for the same set is in P1, P2 or P3. The fill
bypass is the only other bypass. The model holds the tag entry, one MSHR with
its targets and hold state, the write-combining entry with its mask, the park
list (whose head is the replay queue), the input queue, the persistent table
and port backpressure. The rest of the system holds the other tokens, answers
misses, sends snoops, runs a persistent request of a higher-priority slice
and reports memory read errors.

It checks token conservation, a single owner token, that a drain holds every
token, that a load holds a token and valid data, and that every load returns
the last store accepted before it at the port. The latter is the same-line
order at the port. The liveness run checks that the slice can always return
to idle with every accepted request answered, and that both persistent
requests can always complete.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 16 12 42

   * - Run
     - States
     - Time
     - Result
   * - ``token_protocol_base``
     - 391,471
     - 46 s
     - No error
   * - ``token_protocol_evictions``
     - 801,718
     - 93 s
     - No error
   * - ``token_protocol_errors``
     - 1,495,157
     - 225 s
     - No error
   * - ``token_protocol_persistent``
     - 1,483,188
     - 136 s
     - No error
   * - ``token_protocol_mixed``
     - 2,996,767
     - 272 s
     - No error
   * - ``token_protocol_evict_race``
     - 298,081
     - 19 s
     - No error
   * - ``token_protocol_liveness``
     - 1,483,188
     - 123 s
     - No error
   * - ``slice_pipeline``
     - 16,489,162
     - 158 s
     - No error
   * - ``slice_pipeline_liveness``
     - 677,650
     - 16 s
     - No error
   * - ``filter_race``
     - 236,402
     - 20 s
     - Filter invariant fails, as expected (CE-4)
   * - ``bypass_stale``
     - 1,201,381
     - 16 s
     - Stale load caught, as expected (CE-5)

Times are wall-clock times of one ``make model`` run with two threads on a
shared machine of the project's kind, so they vary with its load. The machine
was heavily loaded during that run, and the mixed run came within 30 s of the
limit. A run that
stops at its first error reports the states explored until then, which varies
from run to run. ``make model`` stops each run
after 300 s (``MODEL_TIME_LIMIT``) and fails if a run is cut off.

Every message model run is exhaustive and fits the limit. The liveness run
repeats the persistent run with the liveness properties, so the persistent
run's invariants are checked twice.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

Both models were cut down as follows to fit the five-minute limit:

* The message model escalates after one retry instead of two. The second
  retry sends the same message from the same state. In the mixed and
  eviction race runs a transient miss escalates after its first attempt.
* The message model's home has one take slot and accepts a transient request
  only when its queue of responses toward the requester is empty, so the
  order in which waiting responses take credits is not in the model. The
  home unit tests (``home_memwait_order``, ``home_reply_order``,
  ``home_offer_gap``) and ``sys_home_credits`` check it in simulation.
* A message model run starts at most 2 misses, makes at most 2 evictions,
  sees at most 1 memory read error and evicts at most 1 filter entry. Write
  hits are not limited.
* Each feature group is checked on its own, so the following combinations
  are in no run: evictions with read errors on a transient request, filter
  eviction together with evictions, and read errors together with transient
  and persistent requests in one run. In the persistent and liveness runs
  every request is persistent, so tokens move only as a whole.
* The eviction race run starts one miss, so its line is shared only when it
  starts shared, and it has no second persistent request, no read error and
  no filter eviction. A run with two misses, in which the sharing itself
  would come from a transient request, did not finish within the limit. The
  run checks safety and deadlock freedom, and its liveness is not checked.
* With two misses per run, no run has a third slice activating while an
  entry is marked.
* The base, evictions and errors runs have no persistent requests, so their
  MSHRs stop after the retry and liveness is not checked there.
* A retry replaces the undelivered copies of the previous attempt's
  broadcast, and a slice escalates only when its earlier persistent messages
  have been delivered. Both are safe because a transient request can be
  dropped and a persistent message crosses the ring far faster than three
  timeouts.
* The home's reserved credit toward the winner is modelled as a free choice
  between forwarding and writing a return, so both paths are covered.
* Data is one bit. A store writes the opposite of the last value, so a stale
  value is always visible. The pipeline model has one byte, so partial masks
  are not covered.
* The pipeline model has 2 tokens, one MSHR target, two parking slots, a
  one-entry input queue and at most 4 accepted requests in a run (2 in its
  liveness run). Events of the rest of the system are taken only when P1 to
  P3 are empty, because the pipeline sees them only at P0. Persistent
  messages can arrive in any cycle.
* Atomics, the predictor, sectors, set conflicts with other lines and
  replacement are not modelled. An atomic takes the store's path for parking
  and needs write permission.
* AXI write errors are not injected. They change no token count.
* The timeout, backoff and hold are untimed. The hold is bounded by its pass
  count, and the liveness runs cover progress.

Counterexamples
---------------

Each counterexample below was found by a model and is a directed test for the
system testbench. Slice numbers refer to the 3-slice formal build. The same
stimulus applies to the 8-slice build with any three slices on a line whose
home is slice 0.

CE-1: clean owner return forwarded without data
   Stimulus: slices 0 and 1 miss on a line with GETS while memory holds every
   token. The home takes for slice 1. Slice 0 times out twice and activates a
   persistent request, and its ``REQ_PACT`` reaches the home before slice 1.
   The take returns every token with data to slice 1, which reads, retires
   and evicts the clean line as a token-only return carrying the owner token.
   Expected: the home writes the return to memory with all strobes low and
   takes it back, and slice 0 receives every token with the current data and
   completes. No slice ever holds the owner token without valid data.
   Resolution: a return with the owner token and no data is never forwarded
   on the winner's credit.

CE-2: parked store passes a later target in the hold
   Stimulus: a device store to byte 0 misses, merges into the write-combining
   buffer and allocates a write MSHR. Tokens arrive and the hold starts, and
   the target phase finds no target. A load to the line is accepted and joins
   the MSHR's targets. A chiplet store to byte 0 with a new value is accepted
   after the load and parks. Expected: the load returns the device store's
   value, then the chiplet store merges and drains. Resolution: the hold
   replays parked requests only when no target is left.

CE-3: home responses overflow the requester's buffer
   Stimulus: slice 0 misses, and the home answers each attempt with
   ``RSP_MEMWAIT`` and an error reply while slice 0 does not eject its
   responses. Expected: the home sends no response toward slice 0 without a
   credit, so none is dropped. The responses waiting toward slice 0 take the
   freed credits in the order they became ready, each reply after its
   ``RSP_MEMWAIT``, and the home goes on accepting slice 0's requests while
   its take table has room. Resolution: each ``RSP_MEMWAIT`` and reply waits
   for its own credit toward the destination cache, and no request is refused
   for lack of credits.

CE-4: filter set while a return races the take
   Stimulus: memory holds every token but one, which slice 2 holds. Slice 0
   sends GETS and the home issues a take. Slice 2 evicts, and the home accepts
   and writes the return, which completes after the read. The take returns
   OKAY. Then slice 1 sends GETX. Expected: the home takes again and slice 1
   collects every token and completes its write. Resolution: the filter is not
   set when a return was accepted after the take was issued. ``make model``
   runs the message model with the old rule and expects the filter invariant
   to fail.

CE-5: fill bypass misses a buffered store
   Stimulus: a chiplet store merges into the write-combining buffer and is
   acknowledged. The rest of the system takes the line with GETX before the
   drain. A load to the line misses, and the fill returns the line without
   the store's bytes. Expected: the load returns the stored bytes.
   Resolution: the fill bypass is used only when the buffer has no entry for
   the line. ``make model`` runs the pipeline model without that condition
   and expects the stale load to be caught.

The following cases from the design review are covered by both models and
need a directed test each, with the same expected outcome as above (every
request completes, no token is lost, and loads return the last store in port
order):

* An eviction of a sharer races an incoming ``REQ_PACT`` (message model).
* Returns queued at the home behind an earlier write while the filter is
  cleared and a ``REQ_PACT`` arrives (message model).
* A read error on a take, for a transient and for a persistent request
  (message model). A read error with a buffered chiplet store, a device
  store and a waiting release (pipeline model): the store is lost and
  logged, the device store and the release get error responses.
* Two persistent requests for one line, and a third slice activating while
  one is marked (message model).
* A load misses, a store parks behind it, the read need is met with one
  token, and the MSHR retires with the store still parked (pipeline model).
* A store parks behind a read miss, and the hold drains it with every token
  present (pipeline model).
* Port backpressure during a hold, so the hold ends with a target left while
  a higher-priority persistent request waits (pipeline model).
