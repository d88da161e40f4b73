Die-to-die link controller
==========================

``bhr_d2d_link`` carries both rings across one chiplet boundary. The device has four chiplets,
so each ring crosses four boundaries, and each boundary has two instances of the link, one on
each die, joined by a die-to-die PHY. One instance sends the clockwise ring and receives the
counter-clockwise ring. Its peer does the opposite. Every flit on the PHY carries one pair of
ring beats, a sequence number, the acknowledgement for the other direction and a CRC. A flit that
fails its CRC, or goes missing, is sent again by go-back-N replay from a buffer that holds every
pair until the peer acknowledges it. The link runs on the ring clock with the slices' active-low
asynchronous reset. Types and sizes come from the packages ``bhr_pkg`` and ``bhr_d2d_pkg``.

Placement
---------

Boundary c joins die c to die (c+1) mod 4. Instance A sits on die c between slice 2c+1 and the
PHY, and instance B sits on die c+1 between the PHY and slice (2c+2) mod 8.

.. list-table::
   :header-rows: 1
   :widths: 12 12 38 38

   * - Instance
     - ``link_id_i``
     - ``ring_tx_beat_i`` from
     - ``ring_rx_beat_o`` to
   * - A
     - 2c
     - clockwise output of slice 2c+1
     - counter-clockwise input of slice 2c+1
   * - B
     - 2c+1
     - counter-clockwise output of slice (2c+2) mod 8
     - clockwise input of slice (2c+2) mod 8

A's PHY transmit output reaches B's PHY receive input, and B's reaches A's. The eight-slice
testbench joins them through a channel model of 4 register stages in each direction.

Beats, pairs and bubbles
------------------------

A beat is what one ring direction carries in one cycle: the request, response and credit slots
(``ring_beat_t``). The response class uses its slots in pairs, the first marked by
``rsp.pair_head``, and slice 0 stamps that phase on both rings and checks that it comes back in
step. The link therefore moves beats in aligned pairs (``ring_pair_t``) and only ever inserts or
removes whole pairs, so a lap of the ring stays even in length and in phase.

The ring is bufferless and a slice takes a beat every cycle, so the receiver must hand out a beat
every cycle even when it has nothing to give. It then hands out a link bubble: a pair that is
empty in every class and carries the reservation code ``SlotBubble`` in every class
(``bubble_beat()``), which is the reservation's valid bit with a stop of all ones (``rsv`` 0x1F in
the default build). No slice id matches the code, so no stop injects into a bubble, takes it
over or clears it, and every bubble passes the slices unchanged. Every transmitter drops every
bubble pair it receives. A pair is a bubble when its first beat's response class carries the
code (``beat_is_bubble()``). Every other pair, empty or not, is a real pair and is sent.

The PHY takes one flit per cycle and the ring offers at most one pair every two cycles, so the
link runs at twice the ring's rate and a backlog after a replay drains.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 22 48

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk_i``
     - in
     - ``logic``
     - Ring clock
   * - ``rst_ni``
     - in
     - ``logic``
     - Asynchronous reset, active low
   * - ``link_id_i``
     - in
     - ``logic [2:0]``
     - Static link number, reported in ``ID``
   * - ``ring_tx_beat_i``
     - in
     - ``ring_beat_t``
     - Beat from the local slice toward the peer, every cycle
   * - ``ring_rx_beat_o``
     - out
     - ``ring_beat_t``
     - Beat to the local slice on the other ring, every cycle
   * - ``phy_tx_valid_o``
     - out
     - ``logic``
     - A flit is offered to the PHY
   * - ``phy_tx_ready_i``
     - in
     - ``logic``
     - The PHY takes the offered flit in this cycle
   * - ``phy_tx_flit_o``
     - out
     - ``flit_t``
     - Offered flit
   * - ``phy_rx_valid_i``
     - in
     - ``logic``
     - A flit arrives from the PHY. There is no backpressure on receive.
   * - ``phy_rx_flit_i``
     - in
     - ``flit_t``
     - Arriving flit
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - in
     - ``logic``
     - APB control
   * - ``apb_paddr_i``
     - in
     - ``logic [ApbAddrW-1:0]``
     - Byte address, 12 bits
   * - ``apb_pwdata_i``
     - in
     - ``logic [ApbDataW-1:0]``
     - Write data, 32 bits
   * - ``apb_prdata_o``
     - out
     - ``logic [ApbDataW-1:0]``
     - Read data
   * - ``apb_pready_o``
     - out
     - ``logic``
     - Always high (zero wait states)
   * - ``apb_pslverr_o``
     - out
     - ``logic``
     - High in the access phase of a transfer to an unmapped address
   * - ``irq_o``
     - out
     - ``logic``
     - OR of ``IRQ_STATUS & IRQ_ENABLE``
   * - ``link_up_o``
     - out
     - ``logic``
     - High from link-up until the link goes down or is reset

PHY transmit is a valid/ready handshake. A flit offered with ``phy_tx_ready_i`` low stays on
``phy_tx_flit_o`` unchanged, with ``phy_tx_valid_o`` high, until the PHY takes it. This holds in
every state, including the cycle in which the link goes down. Only reset withdraws an offered
flit.

Timing
------

With no errors, an empty transmit buffer and an empty receive queue, a beat passes through three
register stages of the two instances:

* The first beat of a pair waits one cycle in the transmitter. In the cycle the second beat
  arrives, the CRC is generated over both beats and the header, straight into the flit register.
* The receiver checks the CRC in the cycle the flit arrives and writes the first beat straight
  into its output register. The second beat follows one cycle later.

A beat on ``ring_tx_beat_i`` in cycle n therefore leaves the peer's ``ring_rx_beat_o`` in cycle
n + 7 over a channel of 4 register stages, and a crossing, counted from the sending stop's output
register to the next stop's input, takes 8 cycles as without the link. Each instance takes one
beat and hands out one beat every cycle in each direction.

The acknowledgement of a flit that arrives in cycle m is carried by every flit that the local
transmitter places in its flit register from cycle m + 1, so it is on ``phy_tx_flit_o`` from
cycle m + 2 at the latest, unless a flit offered earlier is still held by ``phy_tx_ready_i``. A
NAK decided in cycle m goes out on the same terms. With the 4-cycle channel and a PHY that is
always ready, a pair sent in cycle s is acknowledged at its transmitter by cycle s + 11.

Flit format
-----------

``flit_t`` is a packed struct of header, pair and CRC, 1,361 bits in the default build. Bit
positions below are for the default build. In other builds the fields keep their order and the
widths follow ``LinkSeqW`` and ``BeatW``.

.. list-table::
   :header-rows: 1
   :widths: 20 16 64

   * - Field
     - Bits
     - Content
   * - ``hdr.kind``
     - [1360:1359]
     - ``FLIT_IDLE`` 0, ``FLIT_DATA`` 1, ``FLIT_INIT`` 2, ``FLIT_INIT_ACK`` 3
   * - ``hdr.seq``
     - [1358:1352]
     - Sequence number of the pair (DATA only, else 0)
   * - ``hdr.ack``
     - [1351:1345]
     - Next sequence number the sender expects (IDLE and DATA, else 0)
   * - ``hdr.nak``
     - [1344]
     - Resend from ``ack`` (IDLE and DATA, else 0)
   * - ``pair.first``
     - [1343:688]
     - First beat, with ``rsp.pair_head`` set (DATA only, else 0)
   * - ``pair.second``
     - [687:32]
     - Second beat (DATA only, else 0)
   * - ``crc``
     - [31:0]
     - CRC-32C of bits [1360:32]

CRC
---

The CRC is CRC-32C (Castagnoli), generator polynomial 0x1EDC6F41. The register is preset to all
ones, the 1,329 bits of header and pair are shifted in from bit 1360 down to bit 32 with no
reflection, and the register after the last bit, with no final inversion, is the ``crc`` field. A
flit is good when the receiver's CRC over the same bits equals its ``crc`` field. An IDLE flit
with every other field zero has the CRC 0x29D32A4A, and such an INIT flit 0x7EA3A24D, which you
can use to check a model.

Over a flit of this length the CRC detects every error of up to 3 bits and every burst of up to
32 bits. The link claims nothing stronger. A flit whose errors escape the CRC is taken as good,
and its pair is delivered corrupted.

Link-up
-------

After reset, while ``CTRL.enable`` is set, the transmitter sends INIT flits. It loads INIT_ACK
flits instead from the cycle after its receiver takes a good INIT or INIT_ACK, on the same terms as
an acknowledgement (see Timing). A side is up in the first cycle (the up cycle) in which both of
these have happened, in either order: the PHY has taken one of its INIT_ACK flits, and its
receiver has taken a good INIT_ACK, IDLE or DATA flit. A good IDLE or DATA flit that brings the
side up is handled as a flit received while up. At link-up the transmitter's next sequence number
and the receiver's expected sequence number are both 0, and the transmitter starts sending IDLE
and DATA flits. Pairs are numbered from the cycle after the up cycle, so a pair whose second beat
arrives in the up cycle is dropped. Before link-up a bad flit is counted and dropped without a
NAK, and a good IDLE or DATA flit taken before the side has sent INIT_ACK is dropped.

``link_up_o`` rises in the cycle after the side is up and stays high until the link goes down
or is reset. The device's memory-ready is the AND of every memory controller's ready and every
link's ``link_up_o``, latched from the first cycle in which all are high until the device is
reset, so no slice injects before every side of every boundary is up, and until then every real
pair on the rings is empty. The latch is needed because a slice's memory-ready must not fall
outside reset, and a link that goes down is handled by a device reset in any case.

While ``CTRL.enable`` is clear before link-up, the transmitter offers no new flit and the
handshake waits, and setting the bit again resumes it. Clearing it while up takes the link down.

Framing
~~~~~~~

The receiver hands out beats in pairs with ``pair_head`` on the first beat. Its output pair head
must be asserted exactly in the cycles in which its own transmitter's input
(``ring_tx_beat_i.rsp.pair_head``) shows no pair head.

This follows from slice 0's stamp. Slice 0 stamps the phase P, which is 1 in the first cycle
after reset and alternates, and checks that its inputs show a head exactly in the cycles where P
is 1. Its output register shows the head one cycle later, so its outputs show a head where P is 0.
Every stop adds one register stage, and die 0 holds two stops:

* Instance B of boundary 3 takes slice 0's counter-clockwise output (head where P is 0) and feeds
  slice 0's clockwise input, which needs a head where P is 1.
* Instance A of boundary 0 takes slice 1's clockwise output, one stage after slice 0's output
  (head where P is 1), and feeds slice 1's counter-clockwise input. That input reaches slice 0's
  counter-clockwise input one stage later, so it needs a head where P is 0.

In both cases the receiver's head falls exactly where its transmitter's input has none, and the
two die-0 receivers have opposite parities. On dies 1 to 3 the same rule holds around the die,
because each die adds the same two stages on each ring.

The receiver follows this rule from reset, not only from link-up. While its transmitter's input
has shown a pair head in the last two cycles, its output pair head is a registered copy of
``ring_tx_beat_i.rsp.pair_head`` from the cycle before, which equals the inverse of the
transmitter's input once the ring alternates. Following before link-up is needed because slice 0
checks the phase from the first head it sees, which is long before link-up. On dies 1 to 3 no
stamp reaches the rings before link-up, so the transmitter's input shows no head. The receiver
then runs a phase of its own from reset, with its head in the cycles where slice 0's phase P is 0
on links whose ``link_id_i`` has bit 1 clear and where P is 1 on the others. Because every slice
and link leaves reset in the same cycle (see Reset), this phase meets the pairs that arrive after
link-up without a wait, whichever cycle each link comes up in. At link-up the receiver locks the
phase and from then on alternates on its own, and an assertion checks every cycle after link-up
that its output head is the inverse of its transmitter's input head and alternates.

The transmitter takes the first beat of a pair in the cycle where ``ring_tx_beat_i.rsp.pair_head``
is set and the second beat in the next cycle.

Sending pairs
-------------

Once pairs are numbered (see Link-up), each real pair gets the next sequence number (modulo
2^``LinkSeqW``), is written into the transmit buffer and is sent in order. When nothing waits and
the flit register is free, it goes straight into the flit register. Each cycle in which the flit
register can be loaded, the transmitter loads the next pair to replay, else the oldest pair
waiting, else an IDLE flit. A pair that does not go straight from the ring input into the flit
register is read from the transmit buffer first, so one IDLE flit can be loaded before it when
such a stream starts (after a stall, behind another waiting pair, or at a replay). A new pair is
loaded only while fewer than ``LinkUnackMax`` pairs are unacknowledged, as if the PHY were not
ready, and an IDLE flit goes instead. Every flit carries the receiver's latest expected number in
``ack``.

A pair is waiting from the cycle it gets its sequence number until it is first loaded into the
flit register, and unacknowledged from then until an ``ack`` beyond it arrives. Only
unacknowledged pairs count toward ``LinkUnackMax``, so pairs that wait behind a stalled PHY never
block themselves. The transmit buffer holds ``LinkBufPairs`` pairs, covering the pairs waiting to be sent
and the unacknowledged ones.

The sequence space is twice the buffer (``LinkSeqW`` = log2(``LinkBufPairs``) + 1). With at
most ``LinkUnackMax`` = ``LinkBufPairs`` / 2 pairs unacknowledged, any number that the receiver
can meet lies within a quarter of the space of its expected number.

Before then and after the link goes down, the transmitter drops every pair it receives. These
pairs are empty, because no slice injects before memory-ready, and buffering them would overflow
the buffer when another boundary comes up late.

Receiving pairs
---------------

The receiver reads ``ack`` and ``nak`` from every good IDLE and DATA flit, even when it discards
the pair. A good DATA flit is then handled by its distance d = (``seq`` − expected) modulo
2^``LinkSeqW``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Flit
     - Outcome
   * - Good DATA, d = 0
     - Accepted. Its pair joins the receive queue, or goes straight to the output register when
       the queue is empty and the framing allows. Expected advances by 1. The drop state ends.
   * - Good DATA, d in the upper half (a number behind expected)
     - Duplicate. Discarded without a NAK and counted in ``CNT_DUPLICATES``.
   * - Good DATA, d in 1 to half the space − 1 (a number ahead, leaving a gap)
     - Dropped. A NAK is sent unless the receiver is already dropping, and it then drops.
   * - Bad CRC, any kind
     - Dropped and counted in ``CNT_CRC_ERRORS``. A NAK is sent unless the receiver is already
       dropping, and it then drops.
   * - Good IDLE
     - Only ``ack`` and ``nak`` are used.
   * - Good INIT_ACK
     - Ignored.
   * - Good INIT
     - The peer has restarted, and the link goes down (``PEER_RESTART``).

A NAK is one outgoing flit with ``nak`` set and ``ack`` equal to the expected number. While
dropping, the receiver drops every DATA flit other than the expected one and sends no further
NAK. If the NAK is lost, the peer's acknowledgement timeout recovers. ``STATUS[4]`` shows the drop
state.

The receive queue holds at least ``LinkBufPairs`` / 2 pairs, and its overflow is an assertion
failure.

Replay
------

The transmitter goes back to its oldest unacknowledged pair (go-back-N) on a NAK, or on an
acknowledgement timeout, and resends every unacknowledged pair in order before any new one. The
resent flits carry their original numbers and pairs. A NAK that arrives in cycle m is acted on in
cycle m + 1, and with a ready PHY the first resent flit is offered in cycle m + 3. The NAK is
judged against the pairs unacknowledged in cycle m + 1, so a pair first sent in cycle m is resent
too.

It ignores a NAK that names the number it has already gone back to. The transmitter records the
number of a go-back when it decides the go-back, as the oldest unacknowledged pair at that time,
and forgets it when the acknowledgement moves later, also before the replay starts. A NAK whose
``ack`` equals the recorded number is ignored, because the receiver sends one NAK per drop state
and the replay already answers it. A NAK that arrives while no pair is unacknowledged is ignored
too. Without this rule a timeout during a stall of the acknowledgements can make the receiver NAK
the resent flits, the NAK rewind the transmitter onto duplicates, and the link loop until it goes
down.

The acknowledgement timer counts the cycles in which all of these hold: the receiver gets a flit
(good or bad), the flit does not move the acknowledgement, at least one pair is unacknowledged,
and the transmitter is not holding a flit that the PHY refuses (``phy_tx_valid_o`` high with
``phy_tx_ready_i`` low). When the count reaches ``ACK_TIMEOUT`` (a value of 0 acts as 1), the
transmitter goes back. With a ready PHY and a flit arriving every cycle, a lone pair whose flits
are all lost is first resent ``ACK_TIMEOUT`` + 1 cycles after it was first sent. The timer clears
when the acknowledgement moves, at every go-back and while no pair is unacknowledged. A stall of
the reverse direction delivers no flit and a stall of the local PHY holds the timer, so neither
can time the link out. ``ACK_TIMEOUT`` must exceed the acknowledgement round trip, about 10
received flits with the 4-cycle channel. A shorter value makes the transmitter go back on a busy
link with no error, and with a low ``CTRL.retry_limit`` the link then goes down with
``RETRY_LIMIT``.

Each go-back counts a retry, and the retry count clears when the acknowledgement moves. A go-back
that would make the count exceed ``CTRL.retry_limit`` takes the link down (``RETRY_LIMIT``)
instead of starting a replay. It is not counted in ``CNT_REPLAYS``, and ``ERR_LOG`` shows the
count including it, saturated at 255. Because the count only changes when a flit arrives, it is
held while the reverse direction delivers no flit.

An acknowledgement that arrives during a replay and passes the replay point moves the replay
point to the new oldest unacknowledged pair, and one that falls short of it leaves the replay
point in place. Because the transmitter chooses each flit from flags registered a cycle earlier,
a pair whose acknowledgement arrives in cycle m can still be loaded in cycle m + 1 and is then
sent once more as a duplicate, which the peer discards.

A go-back takes effect at the next load of the flit register. A flit already offered and held by
the PHY is sent first, so it may reach the peer as a flit ahead of the replay.

Bubbles and queue bounds
------------------------

Before link-up and after link down the receiver hands out bubbles. From link-up until the first
pair is accepted, it hands out empty real pairs (all zero but ``pair_head``), which become the
ring's slots. After that it hands out accepted pairs in order and a bubble whenever no pair is
ready.

After every receiver on a ring has accepted its first pair, nothing creates or removes a real
pair: receivers create only bubbles, transmitters remove only bubbles, and the slices neither
create nor remove slots. The number N of real pairs on each ring is then fixed. Every queue is
bounded by it:

* A receive queue holds distinct real pairs, so at most N.
* A transmit buffer holds the pairs waiting to be sent, at most N, and its unacknowledged pairs,
  at most ``LinkUnackMax``, so at most N + ``LinkUnackMax``.

With N ≤ ``LinkBufPairs`` / 2 = 32, neither overflows. A backlog drains as the bubbles that a
replay or a stall created travel round the ring, each one dropped at the next transmitter, and
each gap that a dropped bubble leaves lets the link with the backlog hand out one queued pair.

N is the number of ring slots in one lap (18 pairs in the eight-slice system, whose lap is 36
cycles) plus half of every cycle of delay that the first pairs meet on their first lap, because
the receivers keep creating real pairs until the first one arrives. A replay, a PHY stall or a
framing wait during the first lap therefore adds pairs for good. The extra pairs sit in queues and
lengthen the crossing where they wait, and a first-lap delay of more than 2 × (32 − 18) = 28
cycles overflows a receive queue. Link-up with no errors and no stall gives N = 18.

Link down
---------

The link goes down when any of these happens while it is up:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Cause
     - Event
   * - ``RETRY_LIMIT``
     - A go-back would make the retry count exceed ``CTRL.retry_limit``
   * - ``PEER_RESTART``
     - The receiver takes a good INIT flit
   * - ``DISABLED``
     - Software clears ``CTRL.enable``

From the next cycle the link is down until reset. The transmitter offers no new flit (a flit
already offered stays until the PHY takes it) and drops every pair it receives. The receiver
ignores every flit and hands out bubbles. ``link_up_o`` falls, ``STATUS`` shows the cause,
``ERR_LOG`` captures it and ``IRQ_STATUS[0]`` is set. If two causes occur in the same cycle, the
log shows the first in the table. Pairs in the buffers and on the channel are lost, and the device
must be reset, as for a slice reset alone.

Registers
---------

The registers are 32 bits wide at byte offsets on the APB port. A transfer takes effect in its
access phase, ``apb_pready_o`` is always high, and an access to an unmapped offset returns
``apb_pslverr_o`` and reads zero. Reserved bits read zero. Writes to read-only registers are
ignored without an error. The C header ``sw/bhr_d2d_regs.h`` gives the same map.

.. list-table::
   :header-rows: 1
   :widths: 9 17 8 13 53

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0xD2D11000 + id
     - [31:16] 0xD2D1, [15:8] version 0x10, [2:0] ``link_id_i``
   * - 0x004
     - ``CTRL``
     - RW
     - 0x00000801
     - [0] enable, [15:8] retry limit
   * - 0x008
     - ``ACK_TIMEOUT``
     - RW
     - 64
     - [11:0] timeout in counted cycles. 0 reads back 0 and acts as 1.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] up, [1] down, [3:2] down cause (``link_down_e``), [4] receiver dropping after a
       NAK, [15:8] unacknowledged pairs, [23:16] pairs waiting to be sent
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] link down, [1] CRC error seen, [2] replay started. Reads return the value.
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0x1
     - [2:0] enables for ``IRQ_STATUS``
   * - 0x018
     - ``ERR_LOG``
     - RO
     - 0
     - [31] valid, [3:2] down cause, [15:8] retry count when the link went down, [23:16]
       expected sequence number when it went down
   * - 0x020
     - ``CNT_CTRL``
     - RW
     - 0
     - [0] freeze, [1] clear (write 1, reads 0)
   * - 0x024
     - ``CNT_PAIRS_SENT``
     - RO
     - 0
     - DATA flits taken by the PHY, first sends and replays
   * - 0x028
     - ``CNT_CRC_ERRORS``
     - RO
     - 0
     - Flits received with a bad CRC while not down
   * - 0x02C
     - ``CNT_NAKS``
     - RO
     - 0
     - Flits with ``nak`` set taken by the PHY
   * - 0x030
     - ``CNT_REPLAYS``
     - RO
     - 0
     - Go-backs started
   * - 0x034
     - ``CNT_DUPLICATES``
     - RO
     - 0
     - Good DATA flits discarded as duplicates
   * - 0x038
     - ``CNT_BUBBLES``
     - RO
     - 0
     - Bubble pairs handed to the ring while up, each counted as its second beat goes out. A
       bubble pair whose first beat goes out in the cycle of a down cause is not counted.
   * - 0x03C
     - ``BUF_HWM``
     - RO
     - 0
     - [15:0] most pairs held in the transmit buffer (waiting and unacknowledged). A pair still
       counts as held in the cycle after the one in which its acknowledgement arrives.

The counters are 32 bits and saturate. ``CNT_CTRL.freeze`` holds every counter and ``BUF_HWM``,
and ``CNT_CTRL.clear`` sets them all to zero. ``STATUS[1]`` and the down cause stay until reset.
``ERR_LOG`` is captured once, when the link goes down. An ``IRQ_STATUS`` bit is set by its event
whether or not it is enabled. ``IRQ_STATUS[1]`` is set by each bad CRC counted in
``CNT_CRC_ERRORS`` and ``IRQ_STATUS[2]`` by each go-back started. A change to ``CTRL`` or
``ACK_TIMEOUT`` applies from the next cycle.

Simultaneous events
-------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Events in one cycle
     - Outcome
   * - A NAK and an acknowledgement timeout
     - One go-back and one retry.
   * - A NAK naming the number already gone back to
     - The NAK is ignored. A timeout in the same cycle still goes back.
   * - A flit whose ``ack`` moves and a go-back
     - The acknowledgement is applied first: pairs are freed, the retry count, the timer and the
       recorded go-back number clear. The go-back then starts from the new oldest unacknowledged
       pair and counts as retry 1. A pair freed in that cycle can still be loaded in it and sent
       once more as a duplicate (see Replay).
   * - A NAK whose ``ack`` moves the acknowledgement
     - Applied as above, then honoured, since the new number has not been gone back to.
   * - A go-back that would exceed the retry limit and a moving acknowledgement
     - The acknowledgement clears the count first, so the link stays up.
   * - A drop state ends and another begins before the first NAK has been sent (the PHY holds
       the flit register)
     - A NAK is owed for each drop state. Each goes out in its own flit, with the expected number
       at the time it is loaded. A NAK owed is kept until sent, even when the expected flit
       arrives first.
   * - A good INIT while up
     - The link goes down (``PEER_RESTART``), and the flit's other fields are not used.
   * - An INIT while not yet up
     - Part of the handshake.
   * - A down cause and any other event
     - The link goes down. No replay starts and no pair is accepted in that cycle.
   * - A write to ``IRQ_STATUS`` and an event setting the same bit
     - The bit is set.
   * - ``CNT_CTRL.clear`` and a counter increment or ``BUF_HWM`` update
     - The counter reads 0 afterwards, and the increment is lost.
   * - ``CNT_CTRL.freeze`` and a counter increment
     - The increment in the cycle of the freeze write is still counted. Freeze acts from the next
       cycle.
   * - A write to ``CTRL.retry_limit`` or ``ACK_TIMEOUT`` and a retry or timer step
     - The step uses the old value.

Errors and outcomes
-------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Outcome
   * - CRC error
     - The flit is dropped and counted. If the receiver was not dropping, one NAK goes back and
       the peer replays from the expected number. Every pair arrives once and in order.
   * - Lost flit
     - The next DATA flit leaves a gap and draws a NAK. If no DATA flit follows, the peer's timer
       expires after ``ACK_TIMEOUT`` counted cycles and the peer replays.
   * - Lost acknowledgement
     - A later flit carries the same or a newer ``ack``, so nothing is resent. If the lost flit
       carried the NAK, the peer's timer recovers.
   * - Duplicate
     - Discarded without a NAK and counted. Its ``ack`` and ``nak`` are still used.
   * - PHY not ready on transmit
     - The offered flit is held, pairs wait in the buffer and the local timer holds. The peer
       receives nothing, so its timer and retry count hold, and its receiver hands out bubbles.
       The ring is not stopped, and the link stays up however long the stall lasts.
   * - No flit on receive (the peer's PHY not ready)
     - The local timer and retry count hold. The transmitter keeps sending, up to
       ``LinkUnackMax`` unacknowledged pairs, then sends IDLE flits and lets pairs wait.
   * - Unacknowledged limit reached
     - No new pair is sent until an acknowledgement frees one. IDLE flits still carry the
       acknowledgement for the other direction.
   * - Retry limit exceeded
     - The link goes down (``RETRY_LIMIT``).
   * - A peer that restarts
     - Its INIT flits take this side down (``PEER_RESTART``), after which this side sends
       nothing, so the peer never comes up.
   * - A reset of one side alone
     - As a peer that restarts. Ring traffic is lost and the device must be reset.
   * - A reset of the device
     - Both sides start again from the handshake with every queue empty, every counter zero and
       sequence numbers from 0.

Reset
-----

Both instances of every link and every slice of the device must leave reset in the same clock
cycle, because the framing and the remote-read latency depend on it. While ``rst_ni`` is low no
port accepts a transfer, ``phy_tx_valid_o`` and ``link_up_o`` are low, and ``ring_rx_beat_o`` is
a bubble with ``pair_head`` low. After reset every queue and buffer is empty and every register
holds its reset value.

Protocol model
--------------

A Murphi model of the replay and bubble rules, ``dv/murphi/d2d_link.m``, is checked with rumur
by ``make model``, in the same way as the token protocol models. It holds one direction of pairs
and the reverse direction carrying acknowledgements and NAKs, from link-up on:

* A transmitter with its waiting queue, a window of ``UnackMax`` = 2 unacknowledged pairs, the
  replay point, the number last gone back to and a timeout that may expire whenever a pair is
  unacknowledged.
* A forward channel and a reverse channel of 2 flits each, in order. Either can lose its oldest
  flit or corrupt it at any time. A corrupted flit is always detected.
* A receiver with its expected number in a sequence space of 4, the drop state, a pending NAK and
  its queue, and a reverse transmitter that sends IDLE flits carrying ``ack`` and ``nak`` at any
  time.
* A ring of one pair slot from the receiver's output back to the transmitter's input. The
  receiver creates real pairs until its first pair arrives, at most 3, and then hands out queued
  pairs or bubbles, and the transmitter drops bubbles.

Every flit is handled by the rules above, and any other case (an acknowledgement outside the
window, a queue overflow) stops the run with an error. The model checks that the receiver
accepts and hands out exactly the pairs the transmitter took, in order, with none lost or
repeated, that the unacknowledged limit holds, that the number of real pairs stays as created,
that the transmit buffer holds at most the real pairs plus the window and the receive queue at
most the real pairs. It checks for states with no enabled rule, and four liveness properties,
each in rumur's sense that from every reachable state some path reaches a state where it holds:
every pair gets acknowledged, the receiver leaves the drop state, and a pair leaves the receiver
(checked as both values of a bit that toggles on each pair handed out). Cover statements must
each be reached, or the run fails: a discarded duplicate, a lost acknowledgement that had moved,
a timeout, a NAK for a number already gone back to, a NAK with nothing to resend, a replay across
the sequence wrap and a bubble handed out after the first pair.

Two copies with one rule reverted must fail:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Run
     - Reverted rule
     - Expected error
   * - ``d2d_seq_wrap``
     - Sequence space equal to the window (2)
     - A pair accepted out of order
   * - ``d2d_real_fill``
     - A receiver with no pair ready hands out an empty real pair instead of a bubble
     - The number of real pairs changes

.. list-table::
   :header-rows: 1
   :widths: 20 18 12 50

   * - Run
     - States
     - Time
     - Result
   * - ``d2d_link``
     - 909,948
     - 13 to 17 s
     - No error, every cover reached, liveness proved
   * - ``d2d_seq_wrap``
     - about 1,000 to 2,300
     - under 1 s
     - Pair accepted out of order, as expected
   * - ``d2d_real_fill``
     - 173
     - under 1 s
     - Real pairs not conserved, as expected

Times are wall-clock times of ``make model`` with two threads on a shared machine, and the
state count of a failing run depends on where the threads find the error first.

What the model leaves out: the handshake and framing, cycle timing (the timer's count, the PHY's
ready and the ring's rate against the PHY's), the retry count and link down, pairs in the reverse
direction, more than one link on a ring, and errors that escape the CRC. Because the ring in the
model waits once the receiver has created 3 real pairs, it cannot show the first-lap delay that
adds real pairs.

Findings and decisions
~~~~~~~~~~~~~~~~~~~~~~

* A replay point must follow the acknowledgement. Without that, an acknowledgement arriving
  during a replay leaves the transmitter about to resend pairs it has already freed.
* A NAK can arrive with nothing unacknowledged: a corrupted IDLE flit draws one. It is ignored,
  and the receiver leaves its drop state at the next DATA flit, which has the expected number.
* A sequence space of twice the window is enough, and the model passes with it (4 against a
  window of 2). The package keeps four times the window (twice the buffer). A space equal to the
  window fails: with two pairs accepted and their acknowledgement not yet back, a timeout
  resends the older pair, whose number is the expected one again after the wrap, and it is
  delivered twice.
* With the timeout free to expire and any flit free to be corrupted, a copy that NAKs duplicates
  and honours every NAK (run by hand, not in ``make model``) reaches exactly the same states and
  delivers correctly. These two rules
  bound how often the transmitter goes back, and so the retry count, which the model does not
  count. Their failure (LR-2's loop) ends in ``RETRY_LIMIT`` and is a testbench case below.

Formal proof
------------

SymbiYosys checks delivery for two link cores (``bhr_d2d_core``) at the formal size
(``+define+BHR_CFG_FORMAL``: a buffer of 4 pairs, at most 2 unacknowledged, sequence space 8,
a receive queue of 2 pairs) with a payload of 4 bits in place of a beat pair. The harness in
``dv/d2d_formal`` joins core A's transmit port to core B's receive port and back through one
channel per direction, which holds one flit. In every cycle the channel can refuse the offered
flit, hold its flit, lose it, or deliver it changed by an arbitrary mask over every bit of the
flit. The proof assumes that a changed flit fails the CRC check, computed by the harness's own
CRC function from this specification. This is the model of corruption: the link claims nothing
for errors that escape the CRC, and any other change, in the header, the pair or the CRC field,
is left free, so the receiver is checked against every content of a bad flit.

Each side pushes numbered pairs while it is up, at most one every two cycles and with at most
``LinkBufPairs`` / 2 pushed and not yet taken at the far side, which stands for the real pairs
of one ring. The far side takes pairs at most one every two cycles, whenever it chooses.
``ACK_TIMEOUT`` is any fixed value from 0 to 3 and ``CTRL.retry_limit`` any fixed value. Reset
is asserted in the first cycle.

The properties fall in two groups, each with an unbounded task (``abc pdr``) and a bounded
one (``abc bmc3``), and two cover tasks show what the bounded runs reach:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Task
     - Properties
   * - ``order``, ``order_bounded``
     - In each direction, every pair that leaves the receiving core is the oldest pair pushed and
       not yet taken, unchanged: no pair is lost, repeated, reordered or corrupted.
   * - ``ports``, ``ports_bounded``
     - Every flit offered has a good CRC by the harness's function. A flit refused by the
       channel stays offered and unchanged. Unacknowledged pairs never exceed ``LinkUnackMax``
       and pairs held never exceed ``LinkBufPairs``.
   * - ``cover``
     - A bad CRC counted, a pair delivered after a corrupted flit and a replay, a duplicate
       discarded, and the link down by the retry limit.
   * - ``cover_wrap``
     - The first pair whose sequence number wraps.

``make formal-link`` runs ``order_bounded``, ``ports_bounded`` and ``cover`` with solver memory
capped at 6 GB, and ``LINK_FORMAL_TASKS`` names other tasks. ``LINK_FORMAL_RTL`` points the
proof at another copy of the link RTL. The same properties are also written as concurrent
assertions, which ``make formal-link-sim`` runs in the simulator on a
random test of the same harness (5% of flits lost and 5% corrupted, 20% refused and 20% held,
with a clean tail), and which also checks that both directions deliver pairs and stay up.

The runs below were made against the link RTL as committed on its development branch (commit
``fb4aeeb``), copied into the build folder, on a shared machine under heavy load.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Task
     - Run
     - Result
   * - ``order_bounded``
     - depth 24, 350 s
     - Pass
   * - ``ports_bounded``
     - depth 24, 157 s
     - Pass
   * - ``cover``
     - depth 24, 100 s
     - Every cover reached: a bad CRC at step 4, link down at step 10, a pair after a corrupted
       flit and a replay at step 10, a duplicate at step 12
   * - ``cover_wrap``
     - depth 40
     - Not reached by step 30. Stopped after 35 minutes while checking step 31.
   * - ``order``
     - ``abc pdr``
     - Not closed. Stopped after 35 minutes at frame 22. Earlier runs on an earlier commit
       of the RTL did not close in 19 minutes, nor in 20 minutes with the timeout fixed at 1
       and the retry limit at 255.
   * - ``ports``
     - ``abc pdr``
     - Not closed. It had proved 4 of the 8 properties when stopped after 13 minutes, on an
       earlier commit of the RTL.

A copy of the channel whose corruption escapes the CRC (it flips payload bits and rewrites the
CRC field) makes ``order_bounded`` fail at step 10, and the random simulation within its first thousand
cycles, so the delivery check can fail.

The proof is therefore bounded at 24 cycles from reset, and it does not reach the sequence
wrap. Within 24 cycles a side comes up by cycle 7, and every order of the following events is
covered for the first pairs of each direction: the handshake, loss and corruption of any flit in
either direction (including INIT, INIT_ACK, IDLE and flits carrying a NAK), NAKs, timeouts with
every timeout value from 0 to 3, replays, duplicates, the unacknowledged limit and the retry
limit. The window of 2 pairs and the round trip of about 6 cycles through the one-flit channels
limit a direction to about one pair every 3 cycles, so the first wrap (the ninth pair) needs more
than 24 cycles. The wrap, and long runs with thousands of replays, are covered only by the random
simulation of the same properties and by the protocol model.

What the proof leaves out: liveness (that every pair is eventually delivered, checked by the
simulation only), channels of more than one flit, the link top (framing, bubbles, the ring
ports and the registers), and the default sizes.

Verification notes
------------------

The unit testbench runs two instances joined by a channel model that can corrupt bits, drop
flits and withhold ready in each direction, and closes each ring direction through a loop of
register stages so that bubbles and real pairs circulate as in the system. It checks that the
real pairs leaving each receiver are the pairs that entered the peer transmitter, in order, with
no loss, duplicate or corruption, and it checks every CRC with its own C implementation. Each
case below must be driven from the ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Stimulus and check
   * - Clean crossing
     - No errors and an always-ready PHY. Every beat leaves the peer 7 cycles after it entered,
       and no bubble is handed out after the first lap.
   * - Framing before link-up
     - Both receivers' output heads follow the inverse of their own transmitter's input heads from
       reset, with the two instances' ring inputs in opposite phases, and the framing assertion
       holds after link-up.
   * - Own PHY stall with acknowledgements flowing
     - Withhold one side's ``phy_tx_ready_i`` for 2,000 cycles while a DATA flit is offered and
       the peer keeps sending IDLE flits, with ``ACK_TIMEOUT`` 1 and ``CTRL.retry_limit`` 0 during
       the stall. Restore ``ACK_TIMEOUT`` 64 and ``CTRL.retry_limit`` 8 before ready returns,
       because a timeout shorter than the round trip takes the link down afterwards. The link must
       stay up and deliver every pair afterwards.
   * - Reverse stall
     - Withhold the peer's ``phy_tx_ready_i`` for 200 cycles while this side sends. This side's
       unacknowledged count stops at ``LinkUnackMax``, IDLE flits follow, the link stays up and
       ``BUF_HWM`` stays within ``LinkBufPairs``.
   * - First-lap delay
     - Withhold ``phy_tx_ready_i`` for 40 cycles from link-up, before the first pair reaches the
       peer. The number of real pairs grows by the delay over two and stays so. With a loop of 18
       slots the receive queue assertion fires (a known limit of the bubble rule).
   * - Duplicates across the wrap (model, ``d2d_seq_wrap``)
     - Start the stream so that sequence numbers wrap inside the window. With ``LinkUnackMax``
       pairs accepted by the peer, corrupt every reverse flit until the timer expires. Every
       resent pair must be discarded as a duplicate (``CNT_DUPLICATES`` rises by the window, no
       NAK is sent) and each pair leaves the peer once.
   * - Bubbles during a replay (model, ``d2d_real_fill``)
     - Drop one DATA flit in a steady stream. The peer hands out bubbles until the replay
       arrives, the number of real pairs on the loop stays as it was at link-up, and the backlog
       drains as the bubbles come round.
   * - Acknowledgement during a replay (model finding)
     - With ``ACK_TIMEOUT`` 4, corrupt the reverse flits until the transmitter goes back while
       the peer has accepted everything, then let them through. From two cycles after the first
       good reverse flit, no DATA flit with a number behind its ``ack`` is loaded.
   * - NAK with nothing to resend (model finding)
     - Corrupt one IDLE flit on an idle link. One NAK comes back, ``CNT_REPLAYS`` does not move,
       and the next pair is accepted.
   * - Acknowledgement stall (LR-2)
     - With ``ACK_TIMEOUT`` 4 and eight pairs unacknowledged, corrupt the reverse flits for ten
       cycles. The transmitter goes back once per expiry, the peer discards the resent pairs as
       duplicates without a NAK, the retry count clears once acknowledgements flow, and the link
       stays up.
