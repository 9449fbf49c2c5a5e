Requester transmit
==================

Requester transmit (``bsr_req_tx``) turns send queue WQEs into request packet
descriptors. A grant from the scheduler starts a transmit session for one QP.
The session fetches WQEs from the SQ ring, cuts each message into PMTU
packets, assigns PSNs and opcodes, and issues the payload reads. Descriptors
leave in the order they were issued, each once all of its payload is in the
transmit payload ring, and encapsulation reads the payload from that ring.

The unit is split into the nine modules below.

==========================  ======================================================
Module                      Contents
==========================  ======================================================
``bsr_req_tx``              Top level and pin release merge
``bsr_req_tx_items``        Item pipeline, session create and release, session
                            table and record pool tokens
``bsr_req_tx_items_slice``  Transmit slice and configuration RAMs, fill and
                            writeback through ``bsr_slice_port``, same-slot merge
``bsr_req_tx_items_out``    Output queues of the item pipeline (session status,
                            pins, SQ flush ranges, QPs waiting on the record pool)
``bsr_req_tx_sess``         Session table, WQE buffer, segmenter pick and commit,
                            append and record credits
``bsr_req_tx_seg``          Segmenter datapath from the WQE read to the packet
                            and append records
``bsr_req_tx_fetch``        WQE fetch on read client 1
``bsr_req_tx_pay``          Key checks, payload reads on read client 2, payload
                            ring, descriptor queue
``bsr_req_tx_prefetch``     Resend prefetch entries and the pending flags of the
                            descriptor queue
==========================  ======================================================

Ports
-----

=======================================  =========  ====================================
Port                                     Direction  Use
=======================================  =========  ====================================
``s_txreq_*``                            in         Cache items (SQ_DB, GRANT, REWIND,
                                                    CREDIT, ADVANCE), each with a pin.
                                                    A REWIND carries the record's local
                                                    address, key, length and opcode,
                                                    and a CREDIT the number of Reads
                                                    and Atomics it retires
``s_fill_*``, ``s_wb_*``                 in/out     Slice fill and writeback, owner 1
``m_pin_*``                              out        Pin release
``m_sess_*``                             out        Session end to the scheduler
``cfg_pace_en``                          in         ``RP_EN``, turns the pacing hook on
``m_rate_*``, ``s_rate_*``               out/in     Rate query per burst and its wait
``m_ap_*``                               out        Append message (``BSR_AP_*``)
``s_rec_free_valid``                     in         One freed record per pulse
``cfg_rec_cap[15:0]``                    in         Unacknowledged WQE cap per QP
``m_wqe_rd_req_*``                       out        WQE reads (client 1)
``m_pay_rd_req_*``                       out        Payload reads (client 2)
``s_wqe_rd_valid``, ``s_pay_rd_valid``   in         Read data valid for clients 1 and 2
``s_rd_data``, ``s_rd_tag``, ...         in         Shared read data bus (also ``last``
                                                    and ``err``)
``m_mchk_*``, ``s_mres_*``               out/in     Transmit port of ``bsr_mpt``
``m_td_*``, ``s_td_done``                out/in     Descriptors to ``bsr_tx_encap``
``m_txerr_*``                            out        Payload failures to ``bsr_req_comp``
``s_txbuf_rd_*``                         in/out     Payload ring read, data two cycles
                                                    after the address
``stat_tx_req``                          out        One pulse per descriptor offered
=======================================  =========  ====================================

``m_txerr_*`` reports a packet whose payload could not be read. It carries
the slot, the QPN and the packet's PSN, and no pin.

Transmit slice
--------------

The 32-byte slice at context byte 128 is laid out as below. Firmware writes
the context with the initial PSN in both PSN fields, SSN 1 and every other
field zero.

==========  ======================================================
Bits        Field
==========  ======================================================
23:0        PSN of the next packet to send
47:24       SSN of the WQE at the transmit index
63:48       SQ producer index
79:64       SQ transmit index (the WQE being sent)
95:80       First SQ index without a completion record
127:96      Byte offset reached in the WQE at the transmit index
151:128     Highest retired SSN, from CREDIT items
175:152     Oldest unacknowledged PSN, from CREDIT items
176         Blocked on the cap or the PSN window, waiting for CREDIT
181:177     Reads and Atomics started, modulo 32
186:182     Reads and Atomics retired or flushed, modulo 32, from
            CREDIT items
187         Blocked on ``MAX_ORD`` or a fence, waiting for CREDIT
188         The block at bit 187 is a fence
189         A resend payload was read at the last REWIND and no
            session has taken it yet
190         Flush range sent (set by the FLUSH item)
191         Stopped by a STOP item or a payload failure. A GRANT or
            REWIND treats the QP as out of RTS
==========  ======================================================

The outstanding count is bits 181:177 minus bits 186:182. The session owns
the started count and the item pipeline the retired count, as with the SSN
and the retired SSN, so neither side ever writes the other's field.

The configuration copy (PMTU, PD, SQ base, SQ log size, weight, ``MAX_ORD``, send CQN)
is taken from the same fill into its own RAM, two slots to a word. The SQ base must be
4,096-byte aligned. A ``MAX_ORD`` of 0 is used as 1.

Item pipeline
-------------

Cache items, session ends and pool wakes pass one pipeline at one per cycle.
The first stage reads the slice RAM and the configuration RAM. The second
stage merges the word written in the previous cycle for the same slot,
decides, and writes the slice back. The second stage also compares the slot
with the 16 session slots, and an item for a QP that has a running session is
forwarded to that session as well.

=============  ==========  ==============  =====================  ==================
RAM            Kind        Words x bits    Read                   Write
=============  ==========  ==============  =====================  ==================
slice          one read,   1,024 x 264     every item, writeback  item, fill
               one write
configuration  single      512 x 242       every item, fill       fill
               port
=============  ==========  ==============  =====================  ==================

The configuration word holds the copies of slots 2n (bits 120:0) and 2n + 1
(bits 241:121), so that it fits the large single-port macros. Each item reads
one word and the second stage takes the half that its slot selects.

Fills and writebacks use the shared handshake of ``bsr_slice_port``. While a
fill or writeback waits for its ready, the pipeline takes no new operation,
so the second stage is empty in the next cycle. Because the configuration RAM
has no write mask, a fill first reads the word that it shares with the
neighbouring slot and then writes the whole word with its own half replaced.
The fill is therefore held until the second stage is empty and that read is
done. It then writes both RAMs and clears the slot's rewind generation in the
same cycle, and ``s_fill_ready`` rises in the cycle after. The read overlaps
the last item in the second stage, so it adds a cycle only to a fill that
finds the pipeline already empty. A writeback reads the slice
RAM, forms the written-back SSN and unacknowledged count from the RAM output,
and ``s_wb_ready`` rises two cycles after the read. Both readies are held
until valid falls or the slot changes.

=============  ==================================================================
Item           Effect
=============  ==================================================================
SQ_DB          Stores the producer index, forwards it to the session
GRANT          Creates a session with quantum times weight. It ends idle at once
               when the QP is not in RTS, and with MORE when no session is free
CREDIT         Stores retired SSN and oldest PSN, adds the item's Read and Atomic
               count to the retired count, forwards them, and wakes the QP if it
               has no session and was blocked (see Blocking)
REWIND         Sets PSN, SSN, SQ index and byte offset, advances the slot's
               rewind generation, starts the resend prefetch (see Resend
               prefetch), and wakes the QP if it has no session
ADVANCE        Moves the resend position forward to the item's WQE if that WQE
               lies between the current position and the first WQE without a
               record, and advances the generation
STOP           Sets bit 191, clears bit 189, advances the generation and stops
               a running session of the QP (see Flush). It sends no range and
               leaves the flushed bit clear
FLUSH          Sets the flushed bit, advances the generation, stops a running
               session of the QP (see Flush) and sends the completion engine
               the range from the item's SQ index to the producer index (see
               the completion engine page). An SQ_DB of a QP in ERR with the
               bit set sends the range from the old producer index to the new
               one.
=============  ==================================================================

Every item other than a GRANT, or a REWIND that starts a prefetch, returns its
pin when it leaves the pipeline. A GRANT pin is carried by the session (see
below), and the pin of a prefetching REWIND by the prefetched descriptor.

The pipeline takes every item without regard to free sessions. A GRANT that
finds all sixteen sessions taken is declined: it ends at once with status
MORE, returns its pin and leaves the slice as it was, and the scheduler puts
the QP back in its ready FIFO. A REWIND, CREDIT or ADVANCE is written into the
slice (and forwarded to a running session of its QP) whether or not a session
is free. No item therefore waits in the cache's queue for ``bsr_req_tx``
behind a GRANT, which breaks the transmit loop of ``doc/interface.rst``
(section Forward progress).

Sessions
--------

Sixteen sessions run at once, each in flops. A session holds its QP's
position (transmit index, PSN, SSN, offset), a copy of the producer index and
credit fields, its quantum and a buffer of four WQEs. The WQE buffer is two
``bsr_ram_1r1w`` banks (even and odd SQ indices) of 512-bit rows, so a
1,024-bit read beat that carries two WQEs is written in one cycle.

The fetch stage picks, round-robin, a session that has room in its buffer and
WQEs posted beyond it, and reads up to four WQEs in one burst from ``SQ base +
(index mod SQ size) * 64``. A burst stops at the ring end and at a 4 KB
boundary. A session has at most one live burst, and fetches again only when
it has returned.

The fetch stage takes the lowest free tag of a shared pool of
``2 * NUM_SESS`` tags on client 1, and each tag records the session of its
burst. A tag becomes dead when its session is moved by a REWIND or ADVANCE,
stopped, or handed to the item pipeline at its end. The beats of a dead tag
are not written to the WQE buffer, and its last beat only frees the tag, so
the session sees no done for it. A rewound session therefore fetches the
rewound WQE at once, however many of its older bursts are still in flight,
and a later session on the same index never takes their beats. The dead flag
is set in the cycle after the kill. A beat of that cycle still lands in the
buffer, which is harmless because a moved session empties its buffer in the
kill cycle, an ending one reads it no more, and every row is written again
before a later burst counts it. A new burst waits only
when all 32 tags are busy, which needs at least 17 dead bursts in flight.

The segmenter picks one session per cycle (round-robin) and takes five
cycles to build a packet: pick, WQE read, decode with the first subtractions,
length, address and PSN arithmetic, and commit. A session is not picked again while
its packet is in flight, so one session alone sends at most one packet every
five cycles. The commit stage decides one of these:

* Send the packet. For the first packet of a WQE that has no record, the
  append message is queued in the same cycle and one record credit is spent.
  If that WQE is a Read or Atomic, the session's started count goes up by one.
* End the session: SQ empty, quantum spent (each packet costs its payload plus
  64 bytes), or the WQE fetch failed.
* Block the QP at the start of a new WQE (see Blocking).

The first packet after a REWIND that started a prefetch never ends the
session, even when its quantum is spent or it is the last posted packet. The session is picked once more and
ends with a pin marker instead, so the packet's descriptor stays free to carry
the REWIND's pin.

A commit that finds its output FIFO full is dropped, and the session is
picked again later. A commit whose session was rewound or stopped after the
pick, or in the pick cycle itself, is dropped the same way. A move in the pick
cycle is marked at S1, because S1 already reads the new generation and the
emptied WQE buffer. Without the mark the packet would look like an idle
session and end it, and the resend would wait for the rewound WQE fetch, a
new GRANT and a second fetch.

Opcodes follow the WQE kind and position: First, Middle, Last and Only for
Send, Send with Immediate, Write and Write with Immediate, one packet for Read
and the two atomics. AckReq is set on the last packet of every message, SE on
the last packet of a Send with the solicited flag, ImmDt on the last packet of
an immediate opcode, RETH on Write First and Only and on Read, and AtomicETH
on the atomics. A zero-length Send or Write is one Only packet. A Read
consumes one PSN per response packet.

A Read resumed inside its range by a REWIND with byte offset ``b`` is sent as
a new Read request at the REWIND's PSN with VA ``RADDR + b`` and DMA length
``LEN - b``, and it reserves the PSNs up to the original Read's last response
PSN. It has a record already, so it sends no append, spends no record credit,
is never blocked and does not count against ``MAX_ORD`` again.

Session end and pins
--------------------

The session's GRANT pin must stay until encapsulation has read the address
vector of the session's last packet. When the segmenter knows that a packet is
the session's last (quantum spent, or the last packet of the last posted WQE),
the packet's descriptor carries ``BSR_TD_PIN_REL``. When the session ends
without a packet (blocked at a WQE start, or SQ found empty), a pin marker is
queued in the descriptor queue instead. It is never offered to encapsulation.
It returns the pin on ``m_pin`` once every earlier descriptor has its
``s_td_done``. A session that sent nothing returns the pin from the item
pipeline.

The session end itself goes through the item pipeline, which writes the
session's position back to the slice and sends the end message. Ends pass the
pacing hook, except the end of a declined GRANT, which belongs to no session.
It is merged with the hook's output at ``m_sess`` and held there until taken. An ending
session is passed on at once, whatever WQE bursts it still has in flight,
because handing it on kills them (see Sessions). A resend that the end passes
to the next GRANT therefore never waits for a WQE read that it does not use.

Flush
-----

A QP in ERR must send no request packet. The cache sends a STOP item in the
step after it writes ERR (see ``doc/design/qpc.rst``, Commands), so the STOP
reaches the unit ahead of every item decided in ERR. The STOP advances the
slot's generation, so that the queue head voids every descriptor of the QP
that it has not yet read and the slot's resend prefetches are dropped, as
after a REWIND. A running session of the QP is stopped: the packet in its
segmenter is dropped at commit, it fetches no more WQEs, and it ends idle at
its next pick. Its WQE bursts in flight are dropped. Payload reads already issued
complete, and their data is dropped with the voided descriptor. The STOP also
sets slice bit 191, so a GRANT or REWIND that was queued ahead of the STOP's
command in RTS but reaches the pipeline after it starts no session and no
prefetch. A later GRANT finds the QP out of RTS and ends at once.

The FLUSH item comes later, once requester completion has walked the QP's
records. It stops the QP in the same way, which changes nothing after a
STOP, and sends its flush range. A failed fill installs ERR with no STOP,
because no session or queued descriptor of the QP can exist while the QP is
not cached.

Up to four descriptors can be past the queue head when the generation is
written. Two can sit in the head stages, which read the generation before the
write, and the rest wait in the output queue. The item pipeline therefore also
tells the payload stage which slot a STOP or a FLUSH has stopped, one cycle
after the generation write. The second head stage voids a descriptor of that
slot, and every descriptor of the slot that waits in the output queue is
marked and voided when it reaches the output, with its ring space and pin
released as for any voided descriptor. Only a descriptor that is already
offered on ``m_td`` (or ``m_txerr``) and waits for ready is kept, because an
offer cannot be withdrawn. A descriptor of the QP is therefore offered after
the STOP only if its offer began no later than the cycle in which the item
pipeline took the STOP.

The pin queue holds eight entries, and the head admits a descriptor only while
the pin queue, the head stages and the output queue together hold fewer than
eight. Every descriptor past the head thus has room for its pin if it is
voided at the output.

A payload failure moves the QP to ERR as well, but its STOP comes much
later, after requester completion has handled the failure and ``bsr_cq`` has
sent the ERROR command. The unit therefore stops the QP itself. When the queue head takes a descriptor whose payload
failed, it takes no further descriptor until the failed one has reached the
second head stage. If that descriptor is sent to ``m_txerr`` (it was not
voided), its slot goes to the item pipeline, which advances the generation,
sets slice bit 191 and stops the QP's session as a FLUSH does, and the head
resumes in the cycle after the item pipeline has taken the slot. No later
descriptor of the QP passes the head. The slot takes priority over items and
pool wakes, but not over session ends. Until the cache reports the QP in ERR,
bit 191 makes a GRANT end at once and keeps a REWIND from starting a
prefetch. Like bit 190, it is written back with the slice.

Payload reads and ring
----------------------

Each packet's payload is split at the 4 KB boundary into one or two pieces.
Every piece gets a tag, a key check on the ``bsr_mpt`` transmit port and then
a read on client 2. Tags come from a bitmap, and the result of a key check
finds its piece by tag, so results may return in any order.

Normal packets use tags 0 to 127. Tags 128 to 143 are kept for resends, and
only a prefetch or a resend candidate (see Resend prefetch) may take them. Such
a piece takes a kept tag when one is free and a normal tag otherwise. A REWIND
leaves the QP's earlier reads in flight, and each keeps its tag until its data
returns, so without the kept tags the resend could wait up to a read latency
for a tag. The 16 kept tags cover 16 resend pieces at once (a piece that
crosses a 4 KB boundary takes two). A resend piece that finds them all taken
waits for a normal tag as before.

The transmit port of ``bsr_mpt`` carries a 7-bit tag, so a kept tag ``128 +
k`` sends its key check with ID ``k``, the same ID as normal tag ``k``. A flag
per shared ID (0 to 15) is set at the check request and cleared at its result.
A normal tag ``k`` is not granted while the kept tag ``k`` has a check out,
and the reverse, so no two checks with one ID are ever in flight. The result of
ID ``k`` belongs to the kept tag when its flag is set. A normal piece is held
back this way only for a key check's latency.

=====================  ========  ============  ===================================
Tags                   Count     Read tag      Key check ID
=====================  ========  ============  ===================================
Normal                 128       0 to 127      Same as the read tag
Kept for resends       16        128 to 143    Read tag minus 128
=====================  ========  ============  ===================================

The payload ring is 64 KB in the 512-bit build and 128 KB in the 1,024-bit
build, in a ``bsr_ram_1r1w`` of one beat per row. A packet reserves whole
beats, and its payload sits at the same lane as in host memory
(``BSR_PH_PAYOFF`` mod beat width equals the host address mod beat width),
so read data is written as whole beats with no shift. Ring space is reserved
when the descriptor is queued. It is freed in ring order as the descriptor
leaves the done queue, which happens at its ``s_td_done`` or, for a failed or
voided descriptor, once every earlier descriptor has had its pulse. Read
addresses wrap at the ring size.

A piece fails when the key check is refused, when the translated range is not
inside its page, or when the read returns an error. The descriptor is then
marked failed and its remaining payload is not read.

Descriptor queue
----------------

The descriptor queue holds 256 descriptors in a ``bsr_ram_1r1w``, with a
piece count and error bit per entry in flops. The head is read when its piece
count is zero and there is room after it. It is offered to encapsulation
only after the append of its WQE has been accepted. Packets therefore leave
in issue order, which keeps each QP's packets in PSN order.

A failed descriptor is never offered to encapsulation. When it reaches the
output with its append taken, it leaves on ``m_txerr`` instead, and requester
completion fails the WQE with a local QP operation error and moves the QP to
ERR. Packets of the QP that were queued behind it are still sent until the
QP's state stops the session, and the responder's answers to them are dropped
by the error fence in requester completion.

The failed descriptor keeps its place in the done queue. Its entry is marked
as skipped, so it frees its ring space without a ``s_td_done`` pulse, but
only after every descriptor ahead of it has had its pulse. A pulse that
arrives while a skipped entry is at the head is kept for the next entry. Pins
queued behind the failed descriptor (markers, voided packets, and the failed
descriptor itself when it carries ``BSR_TD_PIN_REL``) are returned once the
done count has passed it.

A rewind advances the slot's generation. A descriptor whose generation no
longer matches the slot's at the head is voided. It is neither offered to
encapsulation nor reported on ``m_txerr``, but it keeps its place in the done
queue as a skipped entry, as a failed descriptor does. Its pin (if it
carries one) is returned once the done count has passed it. The head reads a
descriptor only when all of its pieces have finished, so every read into a
voided packet's ring space has landed and its tags are free before the space
can be reused.

Descriptors that passed the head before the rewind are still sent. Freeing a
voided packet's space at the head would be wrong, because those earlier
packets may not have been read yet and new read data could overwrite them.

Resend prefetch
---------------

A REWIND into a Send or Write reads the payload of the first resent packet at
once, while the session fetches the WQE again for its remote fields. The
packet leaves when both are in. Without the prefetch the payload read would
wait for the WQE, which costs a second host read latency.

The item pipeline starts a prefetch when the REWIND's opcode is a Send or
Write, its length is above its byte offset, the QP is in RTS and one of the
four prefetch entries in ``bsr_req_tx_prefetch`` is free. The entry takes the
slot, the new generation, the PSN, the PD and PMTU from the configuration
copy, and the record's local address and key. Two stages shared by all
entries form the packet's address (local address + offset) and length (the
smaller of the PMTU and length - offset). They take one entry per cycle,
because the item pipeline starts at most one prefetch per cycle, and write
the result into the entry two cycles after it was taken. The entry then enters
the payload stage ahead of the segmenter's packets. There it reserves a
descriptor queue entry and ring space and issues its key check and read like
any packet (on a kept tag when one is free), but its descriptor is held as
pending, so the queue head does not pass it. The REWIND's pin stays with it.

An entry is held until its QP's session has fetched the WQE again and the
resend candidate has taken it, which is about one read latency. A REWIND
that finds all four entries taken starts no prefetch, and its first resent
payload is read after its WQE, one read latency later.

The REWIND also marks the session (or slice bit 189 when the QP has no
session, for the next GRANT) so that the session's first packet is flagged as
the resend candidate. When that packet reaches the payload stage and finds an
entry of the same slot and generation whose address, length, key and PD
match, it writes its header into the pending descriptor instead of taking a
new one. The descriptor then carries ``BSR_TD_PIN_REL`` for the REWIND's pin
and proceeds in its queue place. The session's own pin is returned later by
its last packet or a marker.

A REWIND can reach a session that has already committed its end, for example
at its last packet or at a block, in the few cycles before the item pipeline
takes the end. That session sends
nothing more, so its end passes the resend on instead of dropping it. The item
pipeline writes bit 189 into the slice, keeps the slot's generation, and
reports the end as MORE whatever its reason, because a resend never blocks.
The session of the next GRANT then takes bit 189 and the generation of the
prefetch, and its first packet patches the pending descriptor as above.

The entry is matched by slot and generation, so it must carry the generation
that the REWIND writes. Every later generation write of its slot drops it,
and each of them also voids its descriptor at the head. A prefetch is dropped,
and its descriptor voided at the head like a rewound packet, in these cases:

* Another REWIND, an ADVANCE that moves the resend position, a FLUSH, a STOP,
  a payload failure or a fill writes the slot's generation.
* The candidate does not match the entry (the record and the WQE disagree).
* The session fails before it sends the candidate (a failed WQE fetch), or a
  GRANT finds the QP out of RTS with bit 189 set. Both advance the generation.
  A stopped session clears its resend mark, so its end writes no generation.
* The pending descriptor is at the queue head, the input waits for ring or
  queue room, and nothing after the head is left to free space. Dropping it
  breaks the wait, and the resend reads its payload again.

A pending prefetch at the head is never dropped for waiting. Its resend
needs a GRANT of its QP, and the prefetch holds the REWIND's pin, so that
GRANT hits. ``top_err_evict_timer_400g`` once stopped here with 25
descriptors behind a pending prefetch on side a, every way of the set pinned
by them and 16 GRANTs of other QPs parked in the cache for a victim. Those
16 GRANTs held the scheduler at its limit of 16 grants out, so the rewound QP
was never granted. ``bsr_top`` now sets the limit to 255, more than the cache
can hold, so the rewound QP is granted while other GRANTs wait for victims.

There are four prefetch entries, and each holds its REWIND's pin. With
sixteen entries ``top_progress_comp_refused_200g``, whose 48 QPs share one
cache set, stopped with every way of the set pinned and a cache source waiting
for a victim that never came, so the count stays at four until that hang is
understood.

The pending and kill flags are kept per descriptor queue place. A packet
queued without a prefetch clears the flags of the place it takes, because a
dropped prefetch leaves its kill flag set after the head has voided it, and
that flag would otherwise void the next packet queued in the same place 256
descriptors later.

The unit's own cycles from a REWIND's handshake on ``s_txreq`` to the payload
read request on ``m_pay_rd_req`` are 7 plus the key check's latency: 6 to the
key check request on ``m_mchk`` and 1 from the result to the read request
(measured by ``req_tx_rewind_prefetch``).

Blocking
--------

Blocking is checked only at the first packet of a WQE that has no record yet.
A message in progress and a resend after a rewind never block. The reasons are
tried in the order of the table.

==============  ==========================================  ======================
Reason          Condition                                   Woken by
==============  ==========================================  ======================
Per-QP cap      SSN - retired SSN - 1 >= ``cfg_rec_cap``    CREDIT item
PSN window      The WQE's last PSN (for a Read, its last    CREDIT item
                response PSN) is 2^23 or more above the
                oldest unacknowledged PSN
Length          WQE length above 2^31                       Not woken (held)
``MAX_ORD``     Read or Atomic with ``MAX_ORD`` Reads and   CREDIT item that
                Atomics outstanding                         leaves fewer
                                                            outstanding
Fence           Fence flag with any Read or Atomic          CREDIT item that
                outstanding                                 leaves none
Record pool     No record credit left                       A freed record
==============  ==========================================  ======================

Record credits start at 8,192 and come back one per ``s_rec_free_valid``
pulse. A QP blocked on the pool is placed in a 32-entry FIFO. One QP is woken
for each freed record while that FIFO is not empty, and freed records that
find it empty are counted so that a QP which blocks just after a record was
freed is woken at once. When the FIFO is full the session ends with "more"
instead, so the QP retries on its next turn.

A QP blocked on the cap or the PSN window has the blocked bit set in its
slice. The next CREDIT item clears it and sends a wake. A CREDIT that arrives
while the block is being decided turns the end into "more", so it cannot be
lost.

A QP blocked on ``MAX_ORD`` or a fence ends its session with BLOCKED, and the
scheduler takes it out of the ready set. The item pipeline sets slice bit 187
(and bit 188 for a fence) when it writes the session back. Each later CREDIT
item adds its Read and Atomic count to the retired count and compares the
outstanding count that results with ``MAX_ORD`` (with zero for a fence). When
the QP may start the WQE, the CREDIT clears bit 187 and sends WAKE on
``m_sess``, and the scheduler returns the QP to the ready set. A CREDIT that
retires only Sends and Writes leaves the QP blocked. A CREDIT that arrives
while the block is being decided turns the end into MORE, as above.

Reset
-----

Reset clears every valid bit, state machine, pointer and counter. Registers
that hold data behind a valid bit are not reset: the session positions and
configuration copies, the burst size, session and dead flag of each WQE fetch tag, the
beat count of each descriptor queue entry, the slot and word of the
same-slot merge, and the slots of the session table. Neither RAM of the item
pipeline is cleared, because the cache fills every slot before it routes an
item to it. The tests ``req_tx_mixed_rinit``, ``req_tx_mixed_rinit_400g`` and
``req_tx_ring_rewind_prefetch_rinit`` start the item, session, fetch, payload
and prefetch modules from random register values.

Not built yet
-------------

* A failed WQE fetch ends the session idle. It should move the QP to ERR.
* A WQE longer than 2^31 is held forever. It should complete with a local
  length error through requester completion.
* The unknown WQE opcodes are marked failed, so they end the QP with a local
  QP operation error instead of a dedicated status.

Performance
-----------

Results from the unit test (all with random seeds fixed in the test list).

====================================  ==========================  =========
Case                                  Measured                    Build
====================================  ==========================  =========
Write, 4 KB PMTU, 64 QPs, 480-cycle   64 KB of reads in flight    512-bit
read latency                          (ring full)
Same                                  125 KB of reads in flight   1,024-bit
512-byte packets, 480-cycle latency   128 payload reads           both
                                      outstanding
Zero-length messages, 64 QPs, 20 to   0.49 descriptors a cycle    512-bit
40-cycle latency
Sends of up to 32 bytes, same         0.45 descriptors a cycle    512-bit
REWIND into a Write to its payload    10 to 12 cycles             512-bit
read request, 480-cycle latency
(``req_tx_rewind_prefetch``)
Same                                  11 to 16 cycles             1,024-bit
Same, to the first resent descriptor  504 to 506 cycles           512-bit
Same, to the first resent descriptor  507 to 509 cycles           1,024-bit
Five QPs rewound in five cycles, to   510 to 521 cycles           512-bit
each first resent descriptor
(``req_tx_rewind_many``)
Same                                  509 to 518 cycles           1,024-bit
REWIND with every normal tag held by  985 cycles                  both
stale reads, 960-cycle latency, to
the first resent descriptor
(``req_tx_rewind_tags_full``)
====================================  ==========================  =========

The REWIND figures include the test's key check model, which answers in 2 to
12 cycles, and its random backpressure.

At the top level you can measure the time from the NAK, or from the ACK
timer's deadline, to the first resent packet on the wire (``make test
T=NAME``). The figures below were taken with the GRANT decline and the cache's
owner queue rules. The NAK figures are one to two cycles above those before
them, and the cycles were not traced to a cause. The host read
latency is 480 cycles. The NAK budget is 662 cycles (150 plus the read
latency plus 32 of frame transit), and the timeout budget adds one tick of
timer granularity (1,154 cycles).

==================================  ===============  ===============  ===================================
Case                                512-bit          1,024-bit        Test
==================================  ===============  ===============  ===================================
NAK-sequence inside a Write         578 cycles       572 cycles       ``top_resend_nak_write_200g``,
                                                                      ``top_resend_nak_write_400g``
NAK-sequence at a Send First        581 cycles       577 cycles       ``top_resend_nak_send_200g``,
                                                                      ``top_resend_nak_send_400g``
Implied NAK of a Read               585 cycles       580 cycles       ``top_resend_implied_nak_200g``,
                                                                      ``top_resend_implied_nak_400g``
NAK-sequence, PMTU 256              576 cycles       571 cycles       ``top_gbn_resend_budget``,
                                                                      ``top_gbn_resend_budget_400g``
NAK-sequence early in a batch       567 cycles       563 cycles       ``top_fault_resend_batch_200g``,
                                                                      ``top_fault_resend_batch_400g``
ACK timeout after its deadline      1,028 cycles     1,034 cycles     ``top_resend_timeout_200g``,
                                                                      ``top_resend_timeout_400g``
==================================  ===============  ===============  ===================================

Synthesized on its own (``make synth-units UNITS=bsr_req_tx``, with
``BUILD=400g`` for the 1,024-bit build), the unit meets 2,083 ps with 24 ps
of slack in the 512-bit build and 40 ps in the 1,024-bit build. In the
512-bit build the worst path runs through the segmenter's quantum update
(``s3_pmtu_shift_reg`` to ``s4_quantum_reg``), depth 39, and in the 1,024-bit
build through its length subtraction (``s2_tx_reg`` to ``s3_rem_reg``), depth
33. That subtraction is done for both WQE banks and the bank selected after
it, because with the select ahead of it synthesis built a ripple of 32 full
adders in the 1,024-bit build and missed by 35 ps. In the whole top the kill
of a session's WQE tags (``u_items.x_slot_reg`` to ``u_fetch.dead_reg``) is
the worst path of the 400G build (Synthesis, section Current result). The
worst slack of this unit moves by tens of picoseconds with any small change
to its logic.

One descriptor per cycle is not reached for one-packet messages. Each session
buffers four WQEs and has one fetch outstanding, so 16 sessions keep at most
64 WQEs in flight, and the test shows the segmenter idle about half the time
waiting for WQEs. With a 512-bit bus each small Send also needs a beat for its
WQE and a beat for its payload, which caps it at 0.5 per cycle.

Verification
------------

The unit test ``tb_bsr_req_tx`` runs the unit with the real scheduler and
models of the cache (fill, items with pins), the host reads (random latency,
interleaved and out of order, read errors on marked pages), the key check
(identity translation plus a fixed offset, refusal of one key), encapsulation
(reads every payload byte from the ring and pulses done) and requester
completion (accepts appends, retires WQEs in order, frees records and sends
CREDIT items). A reference segmenter in the test predicts every descriptor and
append: opcode, PSN with wrap at 2^24, AckReq, SE, ImmDt, RETH, AtomicETH,
payload length and bytes, SSN and last PSN. Every packet that the model
marks as failed must arrive on ``m_txerr`` with its slot, QPN and PSN, after
its WQE's append, and never on ``m_td``. The first failed packet of a QP
stops it, so nothing of that QP may arrive after it, and the random runs
post no more WQEs to it and leave its later WQEs unchecked. Pins are counted
per slot and must all come back.

In the random runs (no ``+test``) the cache model writes every slice back
once after the fills and once at the end. The written-back PSN must equal the
model's next PSN, and the written-back SSN the last SSN started.

The encapsulation model also tracks every ring beat of an offered
descriptor until it has read it, and fails if read data is written to such a
beat.

Directed cases are selected with ``+test=NAME``.

==========================  ==============================================================
Case                        Scenario
==========================  ==============================================================
``advance_resend``          REWIND followed by ADVANCE, resend into reused SQ slots
``half_window``             A Read whose last response PSN is 2^23 above the oldest PSN
``pool_mid_message``        A Write keeps sending while the record pool is empty
``ring_rewind``             REWIND of a QP while the ring is full, its packets are
                            partly read by a slow encapsulation (held across the rewind
                            for three read latencies) and its payload reads are in flight
``ord_limit``               ``MAX_ORD`` of 2 with a Read, an atomic, a Read and a Send.
                            The second Read waits, a CREDIT that retires no Read leaves
                            it waiting without a wake, and the first Read's CREDIT
                            releases it
``fence``                   A fenced Write with nothing ahead is sent at once, and a
                            fenced Send waits until the CREDIT of the Read before it
``read_restart``            REWIND into a 5,000-byte Read at its eighth response PSN,
                            across the PSN wrap, then the Send after it
``rewind_prefetch``         REWINDs into a Write at a 480-cycle read latency: a plain
                            one (at most 8 cycles of the unit's own to the payload
                            read, first resent descriptor within the latency plus
                            100), one whose length disagrees with the WQE, and two in
                            a row (the dropped prefetch must be voided)
``prefetch_place_reuse``    Two REWINDs in a row drop a prefetch, then 336 more packets
                            wrap the descriptor queue over its place. None may be voided
``flush_stop``              A FLUSH of a QP with a 6-packet Send, a Read, a Write, an
                            atomic and a Send rung together, at a 150-cycle read latency,
                            right after the GRANT (``+flush_delay`` later in the other
                            rows). No descriptor of the QP may begin its offer after the
                            FLUSH is taken (see below), the session must end, and every
                            pin and read must come back
``stop_item``               As ``flush_stop``, with a STOP in place of the FLUSH. The
                            STOP must send no flush range, a new doorbell and GRANT in
                            ERR must start nothing, and the FLUSH that follows must
                            send one range
``payload_fail_stop``       A Send, a Write whose payload read fails, a Send and a Read.
                            Nothing of the QP may follow the failed packet, and a
                            later doorbell and GRANT in RTS must start nothing
``rewind_stale_fetch``      Six WQEs at a 480-cycle read latency and PMTU 256 or 512
                            (``+pmtu``, with a 65,536-byte quantum so that one session
                            sends them all). Once the first packets are out, a REWIND
                            to the second PSN arrives while a WQE burst for the later
                            WQEs is in flight. The first resent descriptor must follow
                            the REWIND within the latency plus 100 cycles
``rewind_stale_wqe``        Sixteen one-packet Sends and Writes of 120 to 240 bytes at
                            a 480-cycle read latency. With ``+end=quantum`` (quantum
                            1,024), ``blocked`` (cap of five WQEs), ``pool`` (all
                            records but five taken) or ``ord`` (``MAX_ORD`` of one,
                            Reads as the fifth and sixth WQEs) the session ends at the
                            sixth WQE just after the fetch of the ninth has left, and a
                            REWIND to the first PSN reaches it as it commits that end.
                            With ``+end=two`` a REWIND meets a running session with a
                            WQE read in flight, and a second one follows the fetch of
                            the rewound WQE, so that both bursts are stale. The first
                            resent descriptor must follow the last REWIND within 150
                            cycles plus the latency. The ``_173`` rows run at a
                            173-cycle latency
``rewind_ending_session``   Six WQEs of 13 packets at a 129- or 480-cycle read
                            latency. A REWIND to the third packet of the Write with
                            Immediate is sent as the session commits its end, so it
                            reaches the ending session. The resend must take the
                            prefetched payload and follow the REWIND within the
                            latency plus 100 cycles. With ``+blocked`` a cap of two
                            WQEs makes that end a blocked one
``rewind_at_pick``          One 160-packet Send at a 129- or 480-cycle read latency
                            and a large quantum. A REWIND to the third PSN is timed so
                            that its forward meets a pick of the session. The session
                            must not end idle, and the first resent descriptor must
                            follow the REWIND within the latency plus 100 cycles
``rewind_many``             Five QPs with one sent Write each are rewound in five
                            consecutive cycles at a 480-cycle read latency. Each
                            first resent descriptor must follow its REWIND within
                            the latency plus 100 cycles
``rewind_sessions_busy``    As ``rewind_many`` for one QP without a session, rewound
                            while 16 other QPs hold every session and wait for their
                            first WQE read
``rewind_twice``            As ``rewind_stale_fetch``, with a second REWIND to the
                            same PSN once the first rewind's WQE read has left. The
                            budget counts from the second
``rewind_advance``          A REWIND into the first of three sent Writes and, 40
                            cycles later, an ADVANCE to the second. The first
                            descriptor of the second Write must follow the REWIND
                            within the latency plus 100 cycles
``rewind_tags_full``        One 64 KB Write in 256-byte packets at a 960-cycle read
                            latency and a large quantum, rewound while every normal
                            payload tag is taken and no read is due for a quarter of
                            the latency. Same budget
``rewind_check_ids``        Four QPs rewound 37 cycles apart at a 40-cycle read
                            latency while a fifth streams a 32 KB Write. The lowest
                            free normal tag must be held back at least once by a
                            resend check of its ID. Same budget for each
``grant_decline``           24 QPs with one Write each and appends held, with the
                            scheduler's grant limit raised to 64. All 16 sessions wait
                            on their first append, later GRANTs must be declined, and a
                            CREDIT for each of the 24 QPs must be taken within 2,000
                            cycles. The appends are then released and every WQE must
                            complete
==========================  ==============================================================

In ``ring_rewind`` the QP's descriptors must continue in PSN order up to one
jump back to the rewind PSN, after which the whole resend must follow. With
``+rewind_fields`` (``req_tx_ring_rewind_prefetch``) the REWIND carries the
record's fields, so its prefetch waits for ring room behind the full ring. In
the 512-bit build it reaches the queue head while the input waits for room and
is dropped, and in the 1,024-bit build the resend candidate fills it.

In ``flush_stop`` and ``stop_item`` no descriptor of the QP may begin its
offer on ``m_td`` later than the cycle after the STOP's or FLUSH's handshake
on ``s_txreq``. With ``+td_hold=N`` (the ``_held`` rows) encapsulation takes
nothing for ``N`` cycles before the item is sent, so that four descriptors of
the QP wait past the queue head when it is taken.

The test's completion model puts the number of retired Reads and Atomics in
every CREDIT it sends.

The checker ``bsr_req_tx_checker`` asserts the stream rules on every
interface, read sizes and 4 KB boundaries, ring and queue bounds, tag
allocation, room in every internal output FIFO, and that no QP gets a second
session. It also models the held part of the payload ring and asserts that
space is taken right after it and released from its oldest beat, that the
free count matches the model, and that read data and encapsulation reads fall
only inside it. For the WQE fetch it asserts that a tag is granted only while
free and that beats come only for busy tags, that a dead tag never writes the
WQE buffer or reports a done, that each session has at most one live burst,
and that every reported done finds its session waiting for it. For the kept tags it asserts that a granted tag was free, that
a kept tag goes only to a prefetch or a resend candidate, that no two key
checks with one ID are in flight, that every result, read request and read
beat names a granted tag, and that each shared prefetch stage holds at most
one entry.
