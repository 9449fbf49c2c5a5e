QP scheduler
============

The scheduler (``bsr_sched``) turns send queue doorbells into transmit
grants. It keeps a two-bit state for each of the 65,536 QPs and a FIFO of
ready QPNs, and it hands the QP at the head of that FIFO a grant of
``cfg_quantum`` bytes. Because a QP enters the FIFO only when it has no grant
and is not already queued, each QP holds at most one grant, and so at most
one transmit session runs per QP. A QP that congestion control holds back
waits in a pacing calendar until its tick, and then joins the ready FIFO.

The unit is split into ``bsr_sched`` (event pipeline, states, ready and
output FIFOs) and ``bsr_sched_cal`` (pacing calendar). Both use the
library FIFO ``bsr_fifo_packed``, which packs four entries into each RAM word.

Ports
-----

=====================  =========  ==================================================
Port                   Direction  Use
=====================  =========  ==================================================
``s_db_*``             in         SQ doorbells (``BSR_DB_*``), target is the QPN and
                                  value the producer index
``s_sess_*``           in         Session ends and wakes from ``bsr_req_tx``, with
                                  ``s_sess_paced`` and the tick ``s_sess_resume``
``s_back_*``           in         QPNs of GRANTs that the cache sent back
``tick_now[15:0]``     in         Tick counter of ``bsr_cc``
``cfg_quantum[23:0]``  in         Grant size in bytes
``m_local_*``          out        SQ_DB and GRANT items to local input 0 of the cache
=====================  =========  ==================================================

Session-end status values are 0 (idle, the SQ is empty), 1 (more work, quantum
spent), 2 (blocked on a record or ORD credit) and 3 (wake).

Operation
---------

Doorbells, session ends and calendar releases share one event pipeline and
are taken at one per cycle. A release goes first, and doorbells and session
ends alternate when both wait. A GRANT that the cache sent back on ``s_back``
is taken as a session end with status more that is not paced, and it takes
turns with the session ends of ``bsr_req_tx``. The cache sends a GRANT back
when it finds no wait entry or park place for it (``doc/design/qpc.rst``,
section Refusal). An event reads the QP's state word in the
first cycle and writes it back in the second. The state RAM is 2,048 words of
64 bits (32 QPs a word) behind ``bsr_ram_1r1w``, so every event costs one read
and one write. The word written in the previous cycle is kept in a register
and bypasses the RAM read, so events for the same word can follow back to
back.

=================  ===============  =====================  ===================
State              Doorbell         Session end            Wake
=================  ===============  =====================  ===================
idle               active, queued   (not expected)         active, queued
active             active with DB   idle: idle             active with DB
                                    more: active, queued
                                    blocked: blocked
active with DB     active with DB   idle or more: active,  active with DB
                                    queued
                                    blocked: blocked
blocked            blocked          (not expected)         active, queued
=================  ===============  =====================  ===================

"Active" covers both a QP waiting in the ready FIFO and a QP holding a grant.
The scheduler does not tell them apart, because that would need a state write
for every grant. The cost is that a doorbell which arrives while the QP waits
in the FIFO marks it "with DB", and the QP then gets one more grant after its
session ends idle. That session finds the SQ empty and ends at once.

Every doorbell is forwarded as an SQ_DB item in the cycle it leaves the event
pipeline, whatever the QP's state. The enqueue that the doorbell causes happens
in the same cycle, and grants come from the FIFO afterwards through the same
output FIFO, so ``bsr_req_tx`` always sees a producer index before the grant
that it caused. When a doorbell and a grant are both ready, the doorbell goes
first.

The ready FIFO holds 65,536 QPNs in a ``bsr_fifo_packed``, four QPNs to a
64-bit word. Entries are gathered four at a time before a RAM write and
taken apart again after a RAM read. While the RAM holds no word, the output
is served straight from the gather buffer, so a QP that enters an empty FIFO
is granted two cycles later. Taking the next QP is a FIFO pop, so weighted
round-robin needs no search. The weight is applied in
``bsr_req_tx``, which reads the QP's weight byte from its context and
multiplies the granted quantum by it (a weight of zero counts as one). Every
ready QP thus gets one turn per round with a byte budget in proportion to its
weight.

ORD blocking is decided in ``bsr_req_tx`` at WQE starts and reaches the
scheduler as an ordinary blocked end.

Grant limit
-----------

The scheduler keeps at most ``GRANTS`` grants out (255 in ``bsr_top``, 16 by
default and in the unit tests). A grant is counted when it
enters the output FIFO and returned when a session end with status idle, more
or blocked is taken. A wake returns nothing. While the count is at the limit,
the ready FIFO is not popped, and doorbells still pass.

The limit was added to keep a grant from waiting at ``bsr_req_tx`` for a
free session. Since ``bsr_req_tx`` declines a GRANT that finds every session
taken, and the cache sends a local item whose owner queue is full back to its
source, the limit is no longer what breaks this loop. ``bsr_top`` sets it to
255, above the GRANTs that its cache can hold (source buffer, lane, owner
queue and 128 local park places), because GRANTs parked for a victim way
must not hold back the GRANT of a QP whose resend waits at the head of the
transmit descriptor queue (``doc/design/req_tx.rst``, section Resend
prefetch). The following hang was seen in ``top_rq_many_cold_200g`` before
the limit was added:

#. All 16 sessions are busy, and a GRANT reaches S3 of the local lane.
   ``bsr_req_tx`` does not take it, so the local lane stalls.
#. The sessions cannot finish, because their append FIFO toward
   ``bsr_req_comp`` is full.
#. ``bsr_req_comp`` takes no append and no response while its event queue is
   full. That queue drains only into local input 2 of the cache, which is
   stalled behind the GRANT.
#. The network lane then stalls on the next response for ``bsr_req_comp``.
   Received descriptors back up into ``bsr_rx_parse``, which holds their
   frames in the receive ring and drops later frames for lack of room.

An ACK timeout cannot break the loop, because its expiry reaches
``bsr_req_comp`` through the same stalled local lane, and ``bsr_req_comp``
takes no item while its event queue is full.

Pacing calendar
---------------

A session end with ``s_sess_paced`` set that would put the QP in the ready
FIFO (status more, or idle with a doorbell seen) sends it to the calendar
instead, with its tick ``s_sess_resume``. The QP stays "active" in the state
RAM, so doorbells and wakes for it only mark it "with DB". When the tick
counter reaches ``s_sess_resume``, the calendar releases the QP into the
event pipeline, which puts it in the ready FIFO without changing its state.
A paced end whose tick has already come is released at once.

The calendar is an array of buckets, one per tick modulo ``CAL_BUCKETS``
(256), each the head of a linked list of entries. An entry holds the QPN, the
resume tick and the index of the next entry, and the last entry of a list
points to itself.

=================  ==========================  ===============================
Store              Size                        Contents
=================  ==========================  ===============================
Entry pool         ``CAL_ENTRIES`` x 44 bits   QPN, resume tick, next entry
Bucket heads       ``CAL_BUCKETS`` x 13 bits   Valid, first entry (flops)
Free entries       ``CAL_ENTRIES`` x 12 bits   ``bsr_fifo_packed``, four a word
=================  ==========================  ===============================

Inserting a QP pops a free entry, reads the head of its bucket, writes the
entry with the old head as its next entry and makes the entry the new head.
That is one head read and one pool write, so inserts run at one a cycle. A
bucket's head written in the previous cycle bypasses the head RAM read.

A drain pointer follows the tick counter. When the tick counter has reached
it, the pointer's bucket is detached (its head read and cleared) and its list
is walked at one entry a cycle, each pool read taking its address from the
previous read. An entry whose tick has come is released and its index
returns to the free FIFO. Any other entry is inserted again in the bucket
of its tick, or in the farthest bucket when its tick is 255 or more ticks
ahead, so a long wait costs one reinsert every 255 ticks. The pointer then
moves to the next bucket. An empty bucket costs two cycles, so the walk keeps
up with a tick every 492 cycles. A waiting QP costs nothing else. A bucket
with many entries delays the buckets after it by one cycle per entry.

Inserts never land in the bucket being walked, because an entry is inserted
only while its tick is still ahead of the tick counter, and the bucket being
walked is never ahead of it. A release is decided by comparing ticks modulo
2^16 over half the range. For this reason the resume
tick must lie less than 32,768 ticks ahead, which ``bsr_cc`` ensures by
cutting waits to 32,767 ticks.

The pool has ``CAL_ENTRIES`` (4,096) entries. A paced end that finds no free
entry is released at once and pulses ``full_release``, so at most 4,096 QPs
are paced at a time and further QPs run unpaced until entries free up.

RAM macros
----------

``make synth-units BUILD=200g UNITS=bsr_sched`` reports the macros below,
before and after the ready FIFO was packed and the calendar added.

=====================  ==================  ==================
Instance               Before              After
=====================  ==================  ==================
``u_ready_fifo``       512 (16 bits used)  128
``u_state_ram``        32 (32 bits used)   16
``u_cal.u_pool_ram``                       32
``u_cal.u_free_fifo``                      8
Total                  544                 184
=====================  ==================  ==================

Every macro is a ``fakeregfile_128x64``. The area went from 150,796 to
53,851 um\ :sup:`2` and the worst slack from 148 ps to 2 ps, on the path
from the pool RAM read through the walker's bucket choice to the bucket head
read. Moving that choice one cycle later would restore margin at the cost
of one cycle per reinserted entry.

Reset
-----

After reset the scheduler writes every state word to idle, one word a cycle,
while the calendar clears its bucket heads and fills its free FIFO with the
4,096 entry indices. It takes no doorbell, session end or release during
those 4,096 cycles. The ready and output FIFOs start empty.

Verification
------------

The unit test ``tb_bsr_sched`` keeps a reference model of the states and of
the ready FIFO, fed with the events in the order the scheduler accepts them,
and checks every SQ_DB and GRANT item against it. A stand-in for
``bsr_req_tx`` consumes producer indices a few at a time and ends sessions as
idle, more or blocked, and wakes blocked QPs later.

=========================  ==================================================
Phase                      Checks
=========================  ==================================================
State sweep                No doorbell is taken in the first 4,096 cycles
Fairness                   8 busy QPs: every window of 8 grants holds each
                           QP once
Doorbells while granted    3,000 doorbells on 64 QPs with output
                           backpressure, all work consumed
Blocked and woken          30% of sessions end blocked, all work consumed
All QPs                    One doorbell on each of the 65,536 QPs, granted in
                           QPN order
Corner QPNs                QPs 0 and 65,535 interleaved
Sessions held long         48 QPs whose sessions last up to 3,000 cycles: at
                           most 16 grants out, and the limit reached
=========================  ==================================================

Each grant is also checked to come after the SQ_DB of the doorbell that made
the QP ready, and no QP may hold two grants. The checker
``bsr_sched_checker`` asserts the stream rules on all three interfaces, that
nothing is taken during the sweep, that a session ends only for an active QP,
that a release finds its QP active, and that the ready, output and calendar
FIFOs never overflow.

The calendar test ``tb_bsr_sched_cal`` runs the scheduler with 64 entries and
16 buckets and a tick every 100 cycles, and paces a share of the session
ends with random waits. It checks that no QP is released or granted before
its resume tick, that each is released in that tick or the next, that no QP
is granted while it waits or twice, and that all work is consumed.

=========================  ==================================================
Phase                      Checks
=========================  ==================================================
Short waits                60% of ends paced, 1 to 12 ticks
Long waits                 10 to 120 ticks, past the bucket span, with
                           output backpressure
Others go on               40 QPs wait 200 to 300 ticks while 4 unpaced QPs
                           get at least 400 grants in 4,000 cycles
Full calendar              128 QPs paced at once, some find no entry
Counter wrap               waits across tick 65,535 to 0
=========================  ==================================================

``make formal`` proves ``bsr_fifo_packed`` with the two-tag scoreboard of the
other FIFO proofs (order, data and occupancy) at 4-bit entries, two to a
word and a depth of four. ``make test T=sched_cal`` runs the calendar test
with three seeds. Every QP was released in
its own tick, and the unpaced QPs got 1,210 grants in the 4,000 cycles
(seed 1).
