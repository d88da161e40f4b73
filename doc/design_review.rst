Design review
=============

The slice plan was reviewed before design work by readers who had no part in it and worked
concrete cases through it. A second reading of the plan found six more cases. The die-to-die
link's plan was reviewed in the same way before its specification was written, and the
specification was reviewed again before its RTL was merged. Each row gives
the failing case, its severity, the change made and the test or run that covers it. Test names
refer to ``dv/*/tests.list``, and ``make test TESTS=name`` runs one.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A chiplet store is acknowledged from the write-combining buffer, another slice takes
       the line before the drain, and a later load is answered from the arriving fill without
       the store's bytes.
     - high
     - The fill bypass is used only when the buffer has no entry for the line. Otherwise the
       load is answered through P4 with forwarding.
     - ``sys_dr1``, ``pipe_dr1``
   * - DR-2
     - An atomic parks behind a read miss, the read need is met with one token, the atomic
       parks again, the MSHR retires and nothing reissues the atomic.
     - high
     - Parked requests wake on their blocking condition. When an MSHR retires with requests
       still parked on its line, the oldest is reissued.
     - ``sys_dr2``, ``pipe_dr2``, ``sys_park_retire``
   * - DR-3
     - A chiplet store to an odd-home line goes to slice 1 while the device release goes to
       slice 0 only and completes at once.
     - high
     - Crossbar rules: a line goes to the slice whose parity matches its home, and a release
       goes to both slices.
     - ``sys_dr3``, ``sys_litmus``
   * - DR-4
     - The memory-token filter shows zero while a token return is queued behind an earlier
       write, so a persistent request never collects memory's tokens.
     - high
     - The filter entry is cleared when the home accepts a return or write-back, so the take
       waits for the queued write.
     - ``home_filter_race``, ``sys_evict``, ``sys_evict_race``
   * - DR-5
     - A store parks behind a read miss on a hot line and needs a second full MSHR lifetime
       after the tokens leave.
     - high
     - A parked store or atomic raises the MSHR's need to write, and the hold drains the
       line's buffer entry last, while every token is held.
     - ``sys_dr5``, ``pipe_dr5``
   * - DR-6
     - A take returns a read error, the filter was set at issue, no message carries the error
       and the requester waits forever.
     - high
     - The filter is set only on an OKAY take. Memory's reply carries an error flag that ends
       the wait and the persistent request.
     - ``sys_dr6``, ``sys_dr6_persistent``, ``home_read_error``
   * - DR-7
     - Crossbar backpressure or a full buffer keeps a hold from finishing, and two slices
       deadlock on each other's lines.
     - high
     - The hold lasts at most 14 passes. A target that lacks a resource stays in place, and
       the MSHR starts a new attempt if permission is gone when it is served.
     - ``pipe_dr7``, ``sys_hammer_backpressure``, ``sys_wcb_full``
   * - DR-8
     - After a reset in mid-traffic, memory's metadata still shows tokens held by caches and
       stale AXI responses match new ids.
     - high
     - Memory-ready input. The controller drops outstanding transactions and resets the
       metadata before ready, and the slice accepts nothing until then.
     - ``sys_reset``, ``sys_reset_randinit``, ``home_reset``, ``ring_reset_1``
   * - DR-9
     - A sharer's eviction races an incoming persistent request, costing two HBM round trips
       in a 45-cycle hand-off.
     - medium
     - The home reserves a credit toward the winner per active entry and forwards returned
       tokens to it. Victim choice avoids lines with an active entry.
     - ``sys_evict_race``, ``home_persistent``
   * - DR-10
     - With every MSHR busy, broadcast snoops need about 21 pipeline passes a cycle across
       eight slices, which have 8, and low-priority sources have no bound.
     - high
     - Duplicate tags drop queued snoops with empty replies, hold replays rank high, and
       drains and crossbar requests get a rotating minimum share.
     - ``sys_hammer``, ``sys_hot_line`` (measured)
   * - DR-11
     - The hammer bound assumed too few contenders and left out memory waits and home
       queueing, and exceeded 2,000 cycles.
     - high
     - Routing limits a line to 4 contenders. The timer is held on a memory wait in the
       first attempt only. The recomputed budget is about 1,130 cycles.
     - ``sys_hammer``, ``sys_hot_line``, ``sys_hammer_backpressure`` (measured)
   * - DR-12
     - The opposite-chiplet read came to 49 to 51 cycles.
     - high
     - A clean miss starts its request from the lookup stage and the fill reaches the port in
       2 cycles. The budget is 47 cycles.
     - ``sys_measure_remote_s1`` to ``_s4`` (measured, 47 cycles)
   * - DR-13
     - The lookup stage held the tag compare, the way select, a 64-entry CAM compare and
       select and the decision, about 3 ns in a 2.6 ns cycle.
     - medium
     - Lookup split into P1 (compare, register match vectors) and P2 (decide).
     - ``make synth`` (timing), ``mshr_cam``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A token return is written while a take of the same line is outstanding. The take
       returns OKAY and sets the filter, but memory now holds one token and the filter hides
       it from every later request.
     - high
     - A take that returns does not set the filter when a return or write-back for the line
       was accepted after the take was issued.
     - ``home_filter_race``
   * - R2-2
     - A device release finds the buffer empty while an accepted store is still parked behind
       a miss, and completes before the store is visible.
     - high
     - Stores carry an epoch from acceptance. A device release waits until every store of the
       earlier epoch has merged, then for the buffer entries present at that point.
     - ``sys_release_parked``, ``fe_release``
   * - R2-3
     - A memory read error leaves an acknowledged buffered store that can never drain, so
       every later device release waits forever.
     - high
     - On a read error the line's buffer entry is discarded and logged, its device stores are
       answered with an error, and waiting releases complete with an error. Requests parked
       behind the failing MSHR are marked, so they are answered with the error on any later
       replay.
     - ``sys_axi_errors``, ``sys_axi_errors_device_store``,
       ``sys_axi_errors_parked_backpressure``
   * - R2-4
     - Chiplets become ready at different times, and a persistent request sent to a slice that
       is not yet ready is lost.
     - high
     - The memory-ready input is device-wide. Ring stops and persistent tables accept
       messages from reset release.
     - ``sys_reset``, ``ring_memready_1``
   * - R2-5
     - Upstream broadcasts fill every slot past a stop, so it can never inject its persistent
       messages.
     - high
     - Slot reservation. A stop that has waited past a bound reserves a passing slot, which
       no other stop may use.
     - ``ring_starve_1``, ``ring_starve_2``
   * - R2-6
     - Alternating loads and stores on a hot line park without limit, and the ninth parked
       request is served in the third round, after the 2,000-cycle target.
     - high
     - The port accepts at most 8 waiting loads and 4 parked requests per line, and a parked
       request reissued after its MSHR retired escalates at once.
     - ``sys_hot_line``, ``sys_dr5``, ``fe_park``

Die-to-die link
---------------

LR-1 to LR-5 came from the review of the link's plan and were fixed in the plan before the
specification was written. LR-6 to LR-10 came from the review of the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LR-1
     - Up to 4 link stages and a 4-cycle channel made a crossing 9 cycles, so the
       opposite-chiplet read took 51 cycles against 48.
     - high
     - At most 3 link register stages with no errors. The CRC is generated into the flit
       register in the second beat's cycle and checked in the arrival cycle, with the buffer
       and the receive queue bypassed when empty.
     - ``sys_link_lr1_crossing``, ``sys_link_measure_remote_s1`` to ``_s4``, ``d2d_clean``
   * - LR-2
     - An acknowledgement stall made the transmitter time out, the receiver NAKed the resent
       flits as out of sequence, and the NAKs rewound the transmitter onto duplicates without
       end.
     - high
     - Duplicates are discarded without a NAK, NAKs only for a bad CRC or a gap, ack fields read
       from every good flit, a NAK for a number already gone back to is ignored, and the
       sequence space is twice the buffer.
     - ``d2d_lr2``, ``d2d_lr2_long``, ``sys_link_lr2_ack_loss``, Murphi run ``d2d_seq_wrap``
   * - LR-3
     - The peer's PHY withheld ready for 200 cycles and the replay buffer filled within about
       30 cycles.
     - high
     - No new pair once the unacknowledged pairs reach the limit. The acknowledgement timer and
       the retry count are held while the reverse direction delivers no flit.
     - ``d2d_phy_stall``, ``d2d_timer_hold``, ``d2d_unack_limit``, ``sys_link_lr3_ack_stall``
   * - LR-4
     - Two stalled links on one ring passed each other's named bubbles on, and a bubble naming
       a slice id was filled by that slice.
     - high
     - Bubbles are anonymous, marked with a reservation code that no slice id matches, and
       every transmitter drops every bubble.
     - ``sys_link_lr4_two_stalls``, Murphi run ``d2d_real_fill``
   * - LR-5
     - A misframed receiver let slice 0 inject a response head over a passing pair.
     - high
     - Each receiver takes its framing from its own transmitter's input, and an assertion at
       every receiver output checks it.
     - ``sys_link_lr5_framing``, ``d2d_framing``
   * - LR-6
     - Dies 1 to 3 carry no pair phase before link-up. A receiver that locked its phase at
       link-up could lock either parity, so a crossing took 9 cycles and the opposite-chiplet
       read 51.
     - high
     - Where its transmitter's input shows no head, a receiver runs a phase of its own from
       reset, chosen by bit 1 of its link number, which meets the arriving pairs whichever
       cycle the link comes up in.
     - ``sys_link_lr6_late_up``, ``sys_link_lr1_crossing``
   * - LR-7
     - Receivers create real pairs until their first pair arrives, so a corrupted first DATA
       flit and a lost NAK add about 35 real pairs to a ring of 18, past the 32-pair receive
       queue. One corrupted first flit adds 5 or 6 pairs and lengthens a crossing for good.
     - high
     - Not fixed. The proposed fix is a device-wide all-links-up input after which one
       receiver per ring creates exactly the ring's number of pairs. Listed as a known issue.
     - ``sys_link_lr7_first_lap``, ``sys_link_lr7_single_error``, ``d2d_first_lap``
   * - LR-8
     - The specification's own-PHY-stall case kept an acknowledgement timeout of 1 after the
       stall, which takes the link down on the round trip alone.
     - medium
     - The case restores the timeout before ready returns, and the specification states that
       the timeout must exceed the round trip.
     - ``d2d_own_stall``, ``d2d_timeout_zero``
   * - LR-9
     - A timeout replay of a lost last pair whose resend is corrupted draws a NAK that the
       ignore rule drops, so recovery waits for a second timeout.
     - low
     - Not changed, because the next timeout recovers it at the cost of one retry. No directed
       test yet, listed as a known issue.
     - none
   * - LR-10
     - Counting a pair as unacknowledged from numbering lets waiting pairs fill the window and
       block the ring.
     - low
     - A pair counts as unacknowledged only once it has been sent, as the RTL does.
     - ``d2d_phy_stall``, ``d2d_unack_limit``

Response port sharing
---------------------

The change that makes side answers share the crossbar response register with release answers,
pipeline responses and buffer acknowledgements was reviewed before it was merged. Cases that
hold are listed with severity none.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RP-1
     - An acquire offered in every cycle kept loads, release answers and buffer
       acknowledgements off the response port for as long as the stream lasted. A load of a
       missing line was answered 1,005 cycles after acceptance behind a 1,000-cycle stream.
     - high
     - Side answers take at most every other cycle while another response waits, the other
       three sources take turns in rotation, and the port accepts a side-path request only
       with at most one side answer ahead of it.
     - ``fe_side_stream``, ``fe_side_stream_backpressure``, ``sys_side_stream``,
       ``sys_side_stream_release``, ``sys_side_stream_random_s1`` and ``_s2``, each of which
       fails on the earlier grant
   * - RP-2
     - A side request is accepted while one side answer waits, the last cycle went to a side
       answer and a pipeline response waits. It is answered 4 cycles after acceptance, exactly
       the bound. With two answers ahead it would take 5.
     - none
     - None needed. Ready is registered from the next cycle's count, so the port is closed in
       every cycle in which two side answers wait.
     - ``fe_side_random``, which fails when two answers ahead are allowed
   * - RP-3
     - A device release or a malformed request arrives in the middle of an acquire stream. A
       release with no store open, and a malformed request, are side answers under the same
       bound. A release that waits for stores, in the release queue or at the closed port, is
       answered in its turn of the rotation.
     - none
     - None needed.
     - ``fe_release``, ``fe_side_random``, ``sys_side_stream_release``
   * - RP-4
     - The crossbar holds ``xbar_rsp_ready_i`` low in the middle of a stream. At most two side
       answers wait, and the port stays closed until at most one does, so a request accepted
       after the crossbar takes responses again is answered within 4 cycles.
     - none
     - None needed. The 4-cycle bound holds only while the crossbar takes every response it is
       offered, and the specification must say so.
     - ``fe_side_stream_backpressure``
   * - RP-5
     - A pipeline response reaches empty response slots in a cycle that goes to a side answer.
       It is written to its slot and read back, so the arbiter cannot see it in the next cycle,
       and a second side answer can follow the first while it waits.
     - low
     - A response that becomes the head in the cycle it is written is also kept in a bypass
       register, so it is ready from the cycle after it was produced.
     - ``fe_side_stream``, which failed before the bypass
   * - RP-6
     - A cycle in which the output register loads nothing leaves the side turn as it was. A side
       answer accepted then loses the next cycle to another source, although no side answer
       went before it.
     - low
     - The side turn is cleared in every cycle in which the output register loads nothing.
     - ``fe_side_stream``, which failed before the change
   * - RP-7
     - Nothing checks the rotation of release answers, pipeline responses and buffer
       acknowledgements. With the rotation pointer held, which gives the three a fixed
       priority, every front-end bench test passes and no assertion fires, while device-store
       acknowledgements wait up to 23 cycles at their head against 6. The assertions on the side
       turn restate the grant.
     - medium
     - The stream tests check each source's wait at its head and the rotation. A copy with the
       rotation pointer held fails all four of them.
     - ``fe_side_stream``, ``fe_side_stream_backpressure``
   * - RP-8
     - Read hits and acquires are offered in every cycle. Of 4,000 requests, 3,946 were accepted
       with 20% acquires and 3,578 with 50%, against all 4,000 before the change. The port also
       refuses a side request in the cycle right after another response waited. Read hits
       alone are still accepted one per cycle.
     - low
     - None, because the 4-cycle bound with side answers in every other cycle needs the
       closure, and no target is broken. The slice interface specification lists the closure
       with two side answers waiting.
     - ``sys_measure_hit`` (read hits alone), the mixed stretch of ``fe_side_stream``
   * - RP-9
     - A reset arrives in the middle of a stream. The side count, the side turn and the
       rotation pointer return to reset, the port is closed in the first cycle after reset,
       and the rotation starts again with release answers.
     - none
     - None needed.
     - ``fe_random``, ``sys_reset``
   * - RP-10
     - The replay queue serves a hold round before plain replays, and the release queue lets a
       release with nothing to wait for overtake queued ones. A request stream holds neither,
       because a hold round issues at most 4 replays once per satisfied MSHR, and a release
       answered at once means that every queued release is complete too.
     - none
     - None needed.
     - ``fe_park``, ``fe_park_order``, ``fe_release``

Home response order
-------------------

The change that gives a home's responses toward one cache its credits in the order they became
ready was worked through the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HO-1
     - One slice sends 96 loads to distinct cold lines homed at a slice of the same parity, in
       three rounds, with a 150-cycle memory and 8-cycle crossings. The take table offered its
       waiting responses for a credit in rotation by take, and a credit freed toward the slice
       went to whichever offer was up, so a reply missed every freed credit while others kept
       coming. Replies waited 1,140 to 2,576 cycles after their data, and a load in the hammer
       took 2,438 cycles against the 2,000-cycle target.
     - high
     - Responses waiting toward one cache take its credits in the order they became ready, and
       only the oldest toward each cache is offered.
     - ``sys_home_credits``, ``sys_home_credits_hammer``, ``home_order``
   * - HO-2
     - The home holds both credits of a transient take from admission, as the steps under Home
       agent in the protocol specification said before this change. With four credits per
       source, one requester has at most three takes in flight at one home, and the worst
       request of the busy hammer took 2,557 cycles against 2,000.
     - high
     - Rejected. No credit is held across a take, and the specification's steps describe the
       ordered wait.
     - ``make test TESTS=sys_hammer_busy`` on a build that held the credits
   * - HO-3
     - A reply's data returns before its ``RSP_MEMWAIT`` has a credit. Placed in the order when
       its data arrived, the reply could take a credit ahead of its ``RSP_MEMWAIT``.
     - high
     - The reply takes its place in the order when its ``RSP_MEMWAIT`` takes its credit, and it
       is offered only after the ``RSP_MEMWAIT`` has been sent, so it never passes it.
     - ``home_depth``, which fails a memory reply pushed without a ``MEMWAIT`` before it
   * - HO-4
     - Two responses toward one cache become ready in the same cycle, for example a reply whose
       data arrives and the ``RSP_MEMWAIT`` of a new take. Both could get the same place, or
       one could be skipped and never served.
     - high
     - Places given in one cycle follow a fixed order: a reply whose data arrived, a reply whose
       ``RSP_MEMWAIT`` took its credit, then a new take's ``RSP_MEMWAIT``.
     - ``home_random_2``, ``home_random_3``, with the take table's assertion of one oldest
       response per cache
   * - HO-5
     - A persistent take finds no tokens and sends nothing. A place in the order for it would
       never be served and would stop every later response toward the winner.
     - high
     - A take that finds nothing takes no place in the order and has no reply.
     - ``home_random_1`` to ``_3``, ``home_persistent``
   * - HO-6
     - A transient request for a line that has a valid persistent entry at its home is not
       dropped by the lookup, although step 1 under Home agent in the protocol specification says
       it is. The take's tokens go to the requester, which passes them on to the winner, so no
       token is lost, but the winner can wait for the requester's hold. The message model drops
       such a request, as the specification does, so it does not check this path.
     - medium
     - Not changed. The RTL and the specification disagree, and the case is listed as a known
       issue.
     - none
