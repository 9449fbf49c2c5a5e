Responder receive
=================

``bsr_resp_rx`` takes request packets and RQ doorbells from the context cache, checks each
request PSN, binds receive WQEs, validates and places Send and RDMA Write payload, advances
the MSN and writes receive completions. It hands every acknowledgement, NAK and validated Read
or Atomic to ``bsr_resp_rd`` in PSN order per QP.

The unit is split into nine modules.

=========================== ==============================================================
module                      contents
=========================== ==============================================================
``bsr_resp_rx``             top level, wiring and the SRQ limit event queue
``bsr_resp_rx_pipe``        event arbitration, context, SRQ and pool RAMs, bypasses, fill
                            and writeback
``bsr_resp_rx_exec``        execute stage: receive WQE window, top-up and pool grants,
                            arrivals, refills, SRQ doorbells, table writes and the SRQ
                            limit
``bsr_resp_rx_item``        execute stage for items: PSN check, opcode and length checks,
                            WQE bind, ACK and NAK decisions, job fields
``bsr_resp_rx_park``        receive WQE waits, parked items and their replay
``bsr_resp_rx_fetch``       receive WQE burst reads on host read client 3, read tags, the
                            beat queue and the pool writes
``bsr_resp_rx_pool``        receive WQE pool credits, free list, starved list, release
                            queue, release list, idle slot walk and fill epochs
``bsr_resp_rx_jobs``        job queue, job index allocation, memory check requests, job
                            table and the post queue
``bsr_resp_rx_place``       placement writes, completions, responses, releases and the
                            post stage error fence
=========================== ==============================================================

The context word and SRQ word layouts, and the width of the job word, are defined in
``rtl/bsr_defs.vh`` (``BSR_RXC_*``, ``BSR_RXQ_*`` and ``BSR_RX_JOB_W``), so that every module
reads the same field offsets.

State pipeline
--------------

One event enters per cycle. Events are, in priority order: a replayed parked item, a receive
WQE arrival, a refill of a starved slot, a window release, an SRQ table write, an SRQ doorbell
and a new item from the cache. A new item is admitted only while the park buffer has room for every event in
flight. No stage after the first ever stalls, because every event other than an arrival is
admitted only when the job, fetch and release queues have room for the three events that can
be in flight. An arrival makes no job and no fetch request, so it is admitted without room in
the job and fetch queues and can pass a replay that is held for it. This must stay so, because
the fetch unit frees a read tag only after the read's arrival has entered, and a full fetch
queue would otherwise wait for tags that never free. An RQ arrival can give pool entries back,
so it does wait for release queue room, which drains on its own.

An item or replay is held at S0 for one cycle while an RQ arrival of its slot is at S1. Its
pool read at S1 would otherwise use the map from before the arrival.

======= ==============================================================================
stage   work
======= ==============================================================================
S0      choose the event, read the context RAM by slot
S1      bypass the last write, read the SRQ RAM by the context's SRQ number, read both
        pool copies through the slot's map and the SRQ window RAM by SRQ number, take the
        item's DMA length less one
S2      bypass the window and SRQ writes of the previous cycle, execute, write the
        RAMs
======= ==============================================================================

The context RAM holds, per slot, the 48-byte responder slice, a 128-bit copy of the
configuration fields taken at fill (RQ base and size, SRQ number and flag, minimum RNR timer,
PD, access, receive CQN, PMTU), the window state with its pool map, and the QPN of the last
item. The SRQ RAM holds the SRQ table entry, its indices and its window state. RQ WQE bodies
sit in the shared pool and SRQ WQE bodies in the SRQ window RAM, so that a bind writes only
the small context or SRQ word. Every event reads each RAM once and writes each at most once.

=================== =========== ==================== ==================== =====================
RAM                 key         200G words x bits    400G words x bits    written by
=================== =========== ==================== ==================== =====================
context             slot        1,024 x 628          1,024 x 725          items, arrivals, fill,
                                                                          writeback
SRQ                 SRQ number  1,024 x 154          1,024 x 155          binds, arrivals,
                                                                          doorbells, table
                                                                          writes
pool, two copies    pool entry  1,536 x 193          1,536 x 193          RQ arrivals
free list           FIFO        1,536 x 11           1,536 x 11           binds, releases
starved list        FIFO        1,024 x 10           1,024 x 10           parked binds
release list        FIFO        1,024 x 10           1,024 x 10           post stage fence,
                                                                          idle slot walk
fill epoch          slot        1,024 x 8            1,024 x 8            writebacks, reclaims
SRQ window          SRQ number  1,024 x 1,544        1,024 x 1,544        arrivals
read table          read tag    256 x 63             256 x 65             read requests
free read tags      FIFO        256 x 8              256 x 8              last beat of a read
beat queue          FIFO        512 x 397            512 x 781            read data
completion queue    FIFO        512 x 231            512 x 231            post stage
=================== =========== ==================== ==================== =====================

Two items of one slot in consecutive cycles see each other's result through the context
bypass (the write of the previous cycle at S1, the write of the same cycle at the S1 to S2
transfer). Two QPs that share an SRQ and arrive in consecutive cycles see each other's bind
through the SRQ bypass, so one SRQ WQE is never bound twice. The SRQ window RAM is read at S1
and written at S2 like the SRQ RAM, with the same one-cycle bypass keyed by SRQ number. The
pool is read and written the same way, and its bypass is described under the pool below.

A fill waits for an empty pipeline and writes the slice, the configuration copy and cleared
window state in one cycle. The fill and writeback handshake is the shared slice port
(``bsr_slice_port``), whose idle input is the empty pipeline with room in the release queue. The cache may offer a fill and a writeback of another slot at the
same time, and each owner may take them in either order. A fill that has been written here
therefore does not hold back the writeback while the cache keeps it offered for the other
owners. A writeback waits for an empty pipeline, reads the slot and returns the low 384 bits
of the word, so only the indices go back to host memory and the window is fetched again after
the next fill. In the cycle after the read it hands the slot's map to the release queue and
writes the word back with its window state cleared.

Slice layout
------------

Every field is zero after the fill except the expected PSN, which firmware sets.

=============== ======== ==========================================================
bits            field    meaning
=============== ======== ==========================================================
23:0            EPSN     expected PSN
47:24           MSN      message sequence number
48              NAKS     a NAK of any kind was sent since EPSN last advanced
50:49           MSG      message in progress: none, Send or Write
66:51           CONS     RQ consumer index
82:67           PROD     RQ producer index
98:83           WIDX     index of the bound WQE
162:99          WRID     wr_id of the bound WQE
226:163         ADDR     WQE address (Send) or RETH VA (Write)
258:227         KEY      WQE L_Key (Send) or R_Key (Write)
290:259         LEN      WQE length (Send) or DMA length (Write)
322:291         OFF      bytes of the message received so far
323             FLUSHED  the receive flush has been sent for the QP in ERR
=============== ======== ==========================================================

PSN check
---------

The difference ``PSN - EPSN`` is taken in 24 bits. Zero is a new request. A difference with
bit 23 set is a duplicate. Anything else is out of sequence. A duplicate Send or Write draws
an ACK at ``EPSN - 1`` and is not placed. An out-of-sequence packet is dropped and draws a
NAK-sequence at EPSN only when NAKS is clear. A duplicate Read or Atomic is queued to the
response side with its RETH.

A new Read advances EPSN by its response count, ``max(1, ceil(L/PMTU))`` for a DMA length
``L``. S1 registers ``L - 1`` (zero when ``L`` is zero) and a flag for a zero length. The
execute stage shifts that value right by ``7 + PMTU code`` and adds it to EPSN with a carry-in,
so only one adder lies between the item and the context RAM write. The carry-in is set for a
zero length and for every PMTU code whose size fits the 13-bit packet length. The codes 6 and 7
are outside the specification. Their size does not fit and counts as zero bytes, which makes
the count ``floor((L - 1) / 2^(7 + code))`` for a nonzero length.

The split was measured with ``make synth-units UNITS=bsr_resp_rx BUILD=400g``. Neither run
lists a path from the item to the EPSN field of the context RAM among its latest paths.

=========================== ============ ===========
400G unit run               before split after split
=========================== ============ ===========
worst slack (ps)            50           65
registers                   23,185       23,211
RAM macros                  354          354
=========================== ============ ===========

Receive WQEs
------------

A Send First, Send Only, Write Last with Immediate or Write Only with Immediate binds the next
receive WQE of the QP's RQ, or of its SRQ when the SRQ flag is set. The bind takes the WQE at
the consumer index and advances the consumer index. A retransmitted packet is a duplicate and
binds nothing, so each WQE is consumed exactly once and in order.

Each slot keeps a window of up to ``RQ_WINDOW`` WQEs (8 in the 200G build, 16 in the 400G
build) and each SRQ one of ``SRQ_WINDOW`` WQEs (8). WQE ``i`` has position ``i mod W`` in the
window. An SRQ window entry holds its 193 bits (the 192-bit WQE and a read-error flag) in the
SRQ window RAM. An RQ window entry holds only the number of a pool entry, and the 193 bits sit
in the shared pool described below. The context or SRQ word holds the window state.

=========== ============== ===========================================================
field       bits           meaning
=========== ============== ===========================================================
WVALID      W              position holds its WQE, set by an arrival, cleared by the bind
RCOUNT      log2 W + 1     WQEs from CONS on that are on chip or being read
MAP         W x log2 P     pool entry of each position (RQ only)
=========== ============== ===========================================================

The window is topped up towards ``min(W, PROD - CONS)`` requested WQEs whenever that is more
than RCOUNT. This is checked at every bind, every RQ or SRQ doorbell, every parked bind and
every refill event. The missing WQEs, from ``CONS + RCOUNT`` on, are requested as one burst and
RCOUNT is raised at once by the count requested, so a burst is never requested twice. For an
RQ the count is cut to the pool credits granted (see below), and may be zero.

Every RQ read costs one arrival event, so a bind of a packet with less than 256 bytes of
payload, on an RQ with at least ``W`` more WQEs posted, requests nothing until ``W / 4`` WQEs
are missing (2 in the 200G build, 4 in the 400G build). A bind of a longer packet and every
other top-up request at once, which covers a QP that takes long packets at line rate, an RQ
with few WQEs posted, a doorbell, a parked bind and a refill.

Both limits come from the read latency. One-packet 4 KB Sends at line rate bind a WQE every 66
cycles in the 200G build and every 33 in the 400G build, so a full window covers 528 cycles,
just over one host read latency of 480 cycles. A quarter-window wait delays a read by up to
one bind at 200G and three at 400G, which leaves the window short of the latency, and
``resp_burst_sends`` then parked 28 of its 64 Sends at 200G. With half a window
as the threshold for short packets, ``top_minrate_send`` parked Sends at the start of its
burst, because a QP that binds one WQE every 103 cycles used up the rest of its window within
one host read latency. A packet of 256 bytes or more takes at least 338 bytes of the link with
its headers, ICRC, FCS, preamble and gap, so a read per bind costs at most 0.31 events a cycle
in the 200G build and 0.62 in the 400G build, counting the items.

=============================== ================================ =========================
row                             quarter-window wait for every    wait for short packets
                                bind (``aaa3efb``)               only (``b5bd0ca``)
=============================== ================================ =========================
``resp_burst_sends``            29 reads, 28 Sends parked        57 reads, no Send parked
``resp_burst_sends_400g``       13 reads, 12 Sends parked        49 reads, no Send parked
=============================== ================================ =========================

The figures count the reads of the 64 WQEs and the Sends parked after the window first
filled. They come from ``make test T='^resp_burst_sends(_400g)?$'`` on ``aaa3efb`` (one row at
a time) and from ``make test T='^resp_'`` on ``b5bd0ca``.

An SRQ arrival carries one WQE. An RQ arrival carries every WQE of one read, which the fetch
unit has already written into pool entries, with the entry numbers by window position. An SRQ
WQE is accepted when its index lies in ``[CONS, CONS + RCOUNT)`` and its position is not
already valid. The WQEs of an RQ read are accepted when the read's first index lies in that
run and its QPN and fill epoch match the slot's, each at a position that lies in the run and
is not already valid, and they set MAP and WVALID in one context write. Any other WQE is stale
(the slot was written back, refilled, fenced or flushed, or the SRQ was rewritten) and is
dropped, and the pool entry of a dropped RQ WQE goes back through the release queue. Arrivals
may come in any order. An arrival that takes the WQE at the consumer index, and every arrival
that drops a WQE, wakes the waits on its key.

When the queue is empty the packet draws an RNR NAK with the QP's minimum RNR timer, EPSN does
not move and NAKS is set. The pool never causes an RNR NAK. When a WQE is posted but not yet
on chip, the item is parked, a burst is requested if nothing is being read for the head, and a
wait is opened in the cache (``m_xwait_open_*``).

SRQ limit
---------

The SRQ word keeps the limit of the table entry (``BSR_RXQ_LIMIT``), and a table write loads
it. The execute stage takes ``PROD - CONS`` of the SRQ word as read, before the bind, and
compares it with the limit. The item stage marks an SRQ bind (``srq_bind``), and a bind with
``PROD - CONS <= LIMIT`` leaves fewer WQEs than the limit. That bind writes the SRQ word with
LIMIT cleared and pushes the SRQN onto a two-entry queue (``u_limit_queue``), whose head is
the ``m_srq_limit_*`` port to ``bsr_cq``. The count before a bind is at least one, so a zero
limit never fires and needs no compare of its own. Because LIMIT is cleared in the same write
as CONS, the SRQ bypass shows the disarmed word to a bind of the same SRQ in the next cycle.

The subtraction and compare run from the SRQ word in parallel with the item checks, and only
the final AND with the bind and the LIMIT select follow the bind decision, which already
selects CONS in the same word. When the queue is full the bind writes LIMIT unchanged and
pushes nothing, so the SRQ stays armed and its next bind tries again. The pipeline is never
held for the queue.

``make synth-units UNITS=bsr_resp_rx`` (200G) gave a worst slack of 46 ps with the limit
against 48 ps without it, with 296 RAM macros in both runs. Neither worst path passes through
the limit logic (``u_place.u_jobs.u_post_queue.rd_ptr_reg`` to ``m_wr_req_ring`` with it,
``u_pipe.s2_slot_reg`` to ``stat_oos`` without), and no path through it is among the ten worst
of the run. The 400G build was not synthesized, because the change does not depend on the
build.

=========================== ====== ==============================================================
port                        dir    meaning
=========================== ====== ==============================================================
``m_srq_limit_valid``       out    an SRQ limit event is waiting
``m_srq_limit_ready``       in     ``bsr_cq`` takes it
``m_srq_limit_srqn``        out    SRQN of the event (``BSR_SRQN_W`` bits)
=========================== ====== ==============================================================

The unit bench checks the limit with the rows below. Each checks the bind number at which the
event is raised, counted from the SRQ's table write.

=============================== ================================================================
test                            case
=============================== ================================================================
``resp_srq_limit``              limit 8 over 12 WQEs: none at 8 left, one at the fifth bind,
                                none after further binds and a doorbell (also ``_400g``)
``resp_srq_limit_zero``         limit 0, the SRQ drained to empty, no event
``resp_srq_limit_rearm``        rearm by table writes, a limit above the WQEs posted fires at
                                the first bind, no event from the table write (also ``_400g``)
``resp_srq_limit_flush``        the crossing bind is a Send First of a QP flushed right after,
                                and the event leaves 14 cycles ahead of the SRQ flush range
``resp_srq_limit_busy``         queue held full, the third SRQ raises its event one bind later
=============================== ================================================================

Receive WQE pool
----------------

The pool holds ``POOL_SIZE`` entries of 193 bits for the RQs of every slot. A credit counter,
a free list of entry numbers, a starved list of slots and a release queue manage it.

Credits. The counter starts at ``POOL_SIZE`` and counts entries that no burst has reserved. A
burst reserves one credit per WQE in the execute stage, and its count is cut to the credits it
is granted. A credit comes back when an entry is pushed onto the free list. Every requested WQE
arrives exactly once and takes an entry, so every reserved credit comes back through the free
list.

Free list. The fetch unit pops one entry number for every RQ WQE it receives. Pops take numbers
from a counter until
it reaches ``POOL_SIZE`` and only then from the free list FIFO, which is empty after reset. A
bind pushes its entry. The release queue pushes in cycles without a bind, so there is at most
one push per cycle.

Release queue. A writeback, a flush and an error fence set in the execute stage each give up
the slot's whole window. They push the valid mask and the map onto the release queue (8
entries) and clear WVALID and RCOUNT in the same write. An RQ arrival pushes the positions and
entries of the WQEs it drops in the same way. The queue frees one entry per cycle
without a bind. Reads still in flight for the slot become stale, because the epoch or the
cleared RCOUNT rejects them. A new item is admitted only while the queue has room for every
event in flight, and a fill or writeback waits for the same room.

Fill epoch. Each slot has an 8-bit epoch (``BSR_RX_EPOCH_W``) that steps by one at every
writeback and every reclaim. Every burst carries the epoch of its slot and every arrival brings
it back. An arrival from before a writeback or a reclaim therefore never takes an entry, even if
the same QP is filled into the same slot again. A separate bit per slot, set by the fill and
cleared by the writeback, tells whether the slot holds a QP.

The epochs sit in a RAM of 1,024 x 8, which is read at S1 for every event and gives its word
at S2. A writeback reads the old epoch in its read cycle and writes the next one in the cycle
after, while the pipeline is still empty. A reclaim writes at S2, and the pool passes the new
epoch to an event of the same slot right behind it. A slot whose epoch was never written reads
as zero, so the RAM needs no reset.

The epoch can wrap. A read is taken as current only if its slot's epoch has stepped 256 times
while it was in flight, which needs 256 writeback and fill pairs of the slot (each fill waits
for a context read from host memory) or 256 reclaims (each at least one walk of 1,024 cycles
apart). ``resp_pool_epoch_wrap`` holds a read over 255 pairs, one short of the wrap, and
checks that it lands as stale inside the run that the refilled QP requested again.

Starved list. A bind that finds its WQE posted but not on chip, with nothing requested and no
credit granted, puts its slot on the starved list (1,024 entries, at most one per slot) and
parks as usual. While the list is not empty, ordinary top-ups are granted nothing. The pool
is short while the list is not empty or fewer than ``POOL_SIZE / 4`` credits are free, and a
doorbell requests nothing while the pool is short. Whenever a credit is free that no refill in
flight holds, the head slot enters the pipeline as a refill event, behind
replays and arrivals and ahead of new items. The refill event re-runs the top-up check of the
slot and takes every credit it can. If it is granted none while nothing is being read for the
head, the slot goes back on the list. A refill event for a slot that holds no QP, is fenced,
flushed or on an SRQ does nothing.

Release events. A fence set by the post stage, and the reclaim of an idle slot, give the
window back through a release event, which enters the pipeline behind refills and ahead of
SRQ events and new items. Its slot waits on the release list (1,024 entries, at most one per
slot). At the execute stage the event clears WVALID and RCOUNT and pushes the valid mask and
the map onto the release queue, exactly like a fence set there. It does this for a fenced
slot, and for a slot that is not fenced only while the starved list waits and no item of the
slot is parked. It does nothing for a slot that holds no QP, is on an SRQ or holds nothing.

Idle slot walk. While the starved list waits, a pointer walks the slots, one per cycle. Two
bits per slot drive it: held, set by every accepted RQ arrival, and seen, set by every item
of the slot at the execute stage. The walk queues a slot that is held and not seen, clears
held when it does, and clears seen on every slot it passes. A slot is therefore reclaimed only
when it has received no item for one full pass of the walk (1,024 cycles or more). A post
stage fence takes the release list in its cycle and holds the walk for that cycle. Because a
reclaimed QP stays in its slot and requests the same WQEs again at its next bind, the reclaim
steps the slot's epoch, so that its reads still in flight come back stale. A starved QP
therefore never waits for the cache to evict the QPs that hold the pool.

============================== =============== =============== ===================================
item                           200G            400G            rule
============================== =============== =============== ===================================
``POOL_SIZE`` (P)              1,536           1,536           one WQE per slot and one read
                                                               latency of binds
pool copies                    2 x 1,536 x 193 2 x 1,536 x 193 both written by the fetch unit
free list                      1,536 x 11      1,536 x 11      one pop, one push per cycle
starved list                   1,024 x 10      1,024 x 10      one entry per slot at most
release list                   1,024 x 10      1,024 x 10      one entry per slot at most
release queue                  8 entries       8 entries       one entry per cycle out
doorbell prefetch cut below    384 credits     384 credits     ``POOL_SIZE / 4``
============================== =============== =============== ===================================

Pool size. The pool holds one WQE ahead for every resident QP plus the WQEs bound during one
host read latency, which arrive again while their reads are in flight. At 480 MHz the 200G
build takes minimum frames at 297.6 Mpps, 0.62 frames per cycle, so a stream of Send Only
frames binds 0.62 x 480 = 298 WQEs in a read latency of 1 us. With 1,024 slots that makes
1,322 entries, rounded up to 1,536 (``BSR_RX_POOL_SIZE``). The 400G build takes at most one
event per cycle, so at most 480 binds in a read latency and 1,504 entries, and it uses the
same 1,536. The same figure of about 300 single-WQE reads per read latency sets the 320 reads
in flight of the fetch unit below.

Bind. At S1 the pool is read through MAP of the context word at ``CONS`` in copy A and at
``CONS + 1`` in copy B. The word at S1 lacks only the write of the event at S2, which can
advance CONS by one, so S2 takes copy B when the event ahead bound a WQE of the same slot and
copy A otherwise. Copy B is read only when the event ahead is of the same slot. The fetch unit
writes an entry at least two cycles before its arrival enters the pipeline, so no pool write is
forwarded. The arrival changes MAP at S2, which is why an item of its slot is held at S0 while
the arrival is at S1.

What you see at the ports. Completions, ACKs and NAKs of a QP come in PSN order as before, and
each posted WQE completes exactly once, in posting order. A Send whose WQE is posted is never
refused for lack of pool entries and never draws an RNR NAK for it. It parks, its QP's later
packets park behind it, and it is replayed when its WQE arrives, which is one host read
latency after a refill event grants the slot a credit. When more QPs receive at once than the
pool serves (P / W of them with full windows), QPs are served from the starved list in the
order they ran short, so a QP that binds many WQEs runs at about one burst per read latency,
and a flood of Sends over many QPs opens more receive WQE waits in the cache. A doorbell that
comes while the pool is short prefetches nothing, so the first Send after it parks for one
host read latency. A QP whose window was reclaimed while it was idle parks its next Send for
one host read latency in the same way, and its WQEs are read from host memory again. An RNR
NAK is still sent only for an empty RQ or SRQ. A QP that moves to ERR gives its entries back
at its error fence, wherever the fault is found, and the flush completes every posted WQE with
a flush error as before.

Pool tests
----------

Each row of the design review's pool section has a directed case in the unit bench
(``dv/unit/resp``), and ``dv/checkers/bsr_resp_pool_checker.sv`` holds the assertions. Every
pool case ends by writing back every slot it used and checks that all ``POOL_SIZE`` credits and
entries are free again. The cases with a pool of 32 entries use ``dv/unit/resp/files_small.f``,
which sets ``BSR_TB_POOL_SIZE``.

=========================== ====== ==========================================================
test                        pool   case
=========================== ====== ==========================================================
``resp_pool_p1``            full   writeback with reads in flight, arrivals before the fill
``resp_pool_p2``            full   same QP filled again, old and new reads of one WQE land
``resp_pool_p3``            full   one-packet Sends of one QP in consecutive cycles
``resp_pool_p4``            full   a Send right behind the arrival of its WQE
``resp_pool_p5``            32     idle and errored QPs hold the pool, capped doorbell
                                   prefetch, starved Send, fence and flush give entries back
``resp_pool_p6``            32     starved QPs beside a QP that binds without pause
``resp_pool_p7``            full   binds give entries back while the fresh counter runs
``resp_pool_p8``            full   writebacks of full windows beside a stream of Sends
``resp_pool_random``        32     random Sends, Writes and doorbells over 16 QPs
``resp_pool_random_s15``    32     the same with seed 15, where a second wait opens while
                                   the cache holds off the first open
``resp_pool_random_rinit``  32     the same with the pool, pipeline, park and fetch
                                   modules started from random register values
``resp_pool_epoch_wrap``    full   a read held over 255 writeback and fill pairs of its slot
                                   lands stale inside the run requested again (also
                                   ``_400g``)
``resp_pool_reclaim``       32     four idle QPs hold the whole pool, a starved QP is served
                                   from their reclaimed windows, then they receive again
``resp_pool_single``        full   twelve single-WQE reads, then a window that starts inside
                                   a beat (also ``_400g``)
``resp_pool_fence_return``  full   a Send into a WQE with a bad key fences the slot at the
                                   post stage, and the pool is free again before any flush or
                                   writeback (also ``_400g``)
=========================== ====== ==========================================================

======================= =====================================================================
assertion               rule
======================= =====================================================================
``a_alloc_free``        an entry is handed out only while it is free
``a_push_held``         only an entry that is handed out is given back
``a_free_count``        the free list and the fresh counter hold ``POOL_SIZE`` minus the
                        entries handed out
``a_alloc_ready``       an accepted arrival always finds an entry
``a_credit_take``       a burst never takes more credits than are free
``a_starved_first``     while the starved list waits, only refill events take credits
``a_arrive_into_valid`` an RQ arrival that matches its slot, epoch and run finds all its
                        positions empty
``a_bind_copy``         a bind takes copy B exactly when the bind ahead moved CONS
``a_starved_room``      a refused slot is queued only while the starved list has room
``a_free_room``         a given-back entry always finds room in the free list
``a_release_room``      a given-up window always finds room in the release queue
``a_release_list_room`` a slot queued for reclaim always finds room in the release list
======================= =====================================================================

Pool RAMs after synthesis
-------------------------

The figures below come from ``make synth-units UNITS=bsr_resp_rx BUILD=200g`` and
``BUILD=400g`` with ``SYNTH_MEMORY_MAX_BITS=65536``, run on the window design and on the pool.
They count 128 x 64 register-file macros. The other macros of the unit (45 of 32 x 46 and 4 of
64 x 64) did not change.

=========================== ============ ========== ============ ==========
RAM instance                200G window  200G pool  400G window  400G pool
=========================== ============ ========== ============ ==========
``u_pipe.u_rq_window_ram``  200          none       392          none
``u_pipe.u_pool_ram_a``     none         16         none         32
``u_pipe.u_pool_ram_b``     none         16         none         32
``u_pool.u_free``           none         4          none         8
``u_pool.u_starved``        none         8          none         8
``u_pipe.u_ctx_ram``        72           80         72           96
all 128 x 64 macros         414          266        612          324
worst slack (ps)            47           3          50           45
=========================== ============ ========== ============ ==========

The worst pool path at 200G runs from ``u_pipe.s2_slot_reg`` to ``stat_oos`` through the PSN
checks, and at 400G from the post queue read pointer of ``u_place`` to ``m_wr_req_release``.
Neither path passes through pool logic. The next 200G path, from ``u_pipe.s2_ctx_reg`` to the
context RAM write, has 14 ps and does pass through the burst grant and the map write. The
slack moves by tens of picoseconds between runs of almost the same RTL, and a run before the
last change to the park module gave 38 ps at 200G and 27 ps at 400G.

The store of 1,536 entries, the fetch unit with read tags and the beat queue, the release list,
the epoch RAM, the SRQ windows of eight and the completion queue of 512 were measured with
``make synth-units UNITS=bsr_resp_rx BUILD=200g`` at the default memory limit. The unit met
2,083 ps with 66 ps of slack, on a path from the SRQ RAM read to the context RAM write. It has
130,993 cells, 27,981 registers and 516 macros. The netlist as written, with ideal clocks and
without the buffers that layout adds, has -942 ps. The 400G build was not synthesized.

With arrivals of a whole read and the run table, the same command gives 49 ps of slack, on a
path from the post queue read pointer to ``m_wr_req_release``, with 135,193 cells, 27,970
registers and 520 macros (the run table adds 4). The worst path through the execute stage,
from the SRQ RAM read to ``u_pipe.s2_ctx_reg``, has 93 ps. The netlist as written has
-1,099 ps. The 400G build was not synthesized.

=============================== ================================
RAM instance                    200G macros
=============================== ================================
``u_pipe.u_srq_window_ram``     200 of 128 x 64
``u_pipe.u_ctx_ram``            80 of 128 x 64
``u_pipe.u_pool_ram_a``         48 of 128 x 64
``u_pipe.u_pool_ram_b``         48 of 128 x 64
``u_fetch.u_beats``             28 of 128 x 64
``u_pipe.u_srq_ram``            24 of 128 x 64
``u_place.u_cr_queue``          16 of 128 x 64
``u_pool.u_free``               12 of 128 x 64
``u_park.u_park_ram``           8 of 128 x 64
``u_pool.u_epoch_ram``          8 of 128 x 64
``u_pool.u_release_list``       8 of 128 x 64
``u_pool.u_starved``            8 of 128 x 64
``u_fetch.u_run_ram``           4 of 128 x 64
``u_fetch.u_meta_ram``          2 of 128 x 64
``u_place.u_jobs.u_job_queue``  15 of 32 x 46
``u_place.u_jobs.u_job_table``  11 of 64 x 64
=============================== ================================

Design notes
------------

The pool follows the reviewed proposal with the fixes of rows P1 to P8 of the design review,
with these departures.

* The two pool copies are kept rather than reading the pool at S2 behind an extra stage,
  because a new stage would move every bypass of the pipeline. The second copy costs 99 kbit
  at 200G and 198 kbit at 400G. The choice of copy B is registered at the S1 to S2 transfer
  from the bind of the event ahead, so no index compare sits in the execute stage.
* The epoch is kept in a RAM by slot, beside a flop per slot that tells whether the slot holds
  a QP. The starved list is cleared of a slot only by its refill event, which checks that bit
  instead of a QPN.
* The SRQ windows stay in their own RAM. An SRQ window is shared by all its QPs, has eight
  entries and is bound across slots through the SRQ bypass. Moving it into the pool would need
  a second map and a second forward keyed by SRQ number. An SRQ serves at most
  ``SRQ_WINDOW`` binds per host read latency, however many QPs share it. With four entries,
  ``top_srq_many_200g`` (about ten QPs per SRQ) parked Sends on every SRQ and filled the park
  contexts, and the cache's network lane then held the parser until it dropped frames. Eight
  entries double the SRQ window RAM to 1.58 Mbit.
* An RQ arrival carries a whole read rather than a beat, as row P9 proposed. The fetch unit
  writes each WQE into the pool as it leaves the beat queue, so the pool keeps one write port
  and the pipeline sees one event per read. Instead of bursts of at least two WQEs, a bind of
  a short packet waits for a quarter window, and every other top-up may still read a single
  WQE, so a short RQ never waits for a second posted WQE and a QP of long packets refills at
  once.

Receive WQE fetch
-----------------

A burst request names the ring base, its size, the first index and a count of 1 to ``W``. The
fetch unit splits it at the ring's end and at every 4 KB boundary of host memory, one read per
cycle, so a burst becomes one to three reads of whole 32-byte WQEs.

Each read takes a tag before it issues, fresh from a counter after reset and then from a free
list, and writes its slot, SRQ number, QPN, epoch, first index and first and last lane into the
read table at that tag. It also takes one place in the beat queue for every beat it will
return. The fetch unit keeps up to ``BSR_RX_FETCH_READS`` (320) reads in flight, limited to
the tags that the host read client carries (256 with the 8-bit ``BSR_DMA_TAG_W``). Returned
beats enter the beat queue in arrival order with their tag and their beat number, which a
counter per tag supplies. Only the WQE lanes of a beat are kept (two lanes in the 200G build,
four in the 400G build). Because places are promised before the read issues, the queue never
backpressures the read data.

Reads may complete in any order, and beats of different reads may interleave. The head beat
reads its read table entry in one cycle, and its WQEs then leave one per cycle. An SRQ WQE
leaves as an arrival event with its index, read-error flag, QPN and fill epoch. An RQ WQE takes
a pool entry and is written into both pool copies with its read-error flag, and its entry
number is kept by window position in the run table, one row per read tag. The last WQE of an
RQ read sends one arrival event with the read's first index, the mask of its window positions
and their entry numbers, the QPN and the fill epoch. A later beat of the same read can read
the run table before the beat ahead has written it, so both that write and a write in the same
cycle as the read are bypassed. A beat leaves the queue as soon as it arrives, not at the end
of its read, and the last beat of a read frees its tag when its last WQE leaves. The read
error input is ``m_rd_beat_err`` of ``bsr_dma``, so an error marks only the WQEs of the beat
that returned it.

============================== =============== =============== ===================================
item                           200G            400G            rule
============================== =============== =============== ===================================
reads in flight                256             256             ``BSR_RX_FETCH_READS`` (320), cut
                                                               to the host read tags
beat queue                     512 x 397       512 x 781       one place per beat in flight
read table                     256 x 63        256 x 65        one entry per read tag
run table                      256 x 96        256 x 192       one entry per read tag
request queue                  8 entries       8 entries       room for the events in flight
============================== =============== =============== ===================================

Each arrival takes one pipeline slot, behind replays and ahead of refill events and new items.
A stream of one-packet Sends shorter than 256 bytes on QPs with full windows costs one arrival
per ``W / 4`` binds, which is 1.5 events per Send in the 200G build (0.93 events a cycle at
297.6 Mpps) and 1.25 in the 400G build. Longer Sends cost two events each.

RAM accesses per item
---------------------

============== ========================== ==========================================
RAM            read                       write
============== ========================== ==========================================
context        every event at S0          item or arrival that changes it, fill,
                                          writeback
SRQ            every event at S1          SRQ bind, arrival, doorbell, table write
pool copies    every event at S1          RQ WQE in the fetch unit
SRQ window     every event at S1          accepted SRQ arrival
beat queue     one row per returned beat  one row per returned beat
read table     one row per returned beat  one row per read
run table      one row per returned beat  one row per RQ beat that does not end its read
============== ========================== ==========================================

Park and replay
---------------

The park module holds eight waits of sixteen items each. A wait is keyed by the slot of its
QP and by what it waits for (the QP's window or an SRQ). While a wait is open, every later
item of that slot is parked behind it in lookup order, including items that passed lookup
before the cache opened its own entry. An arrival that fills the head of a window wakes every wait on its key, and the
parked items replay through the replay lane ahead of every other event. An open request
(``m_xwait_open_*``) stays on its wait until the cache takes it, even when another wait opens
meanwhile.

A replayed item that again finds no WQE on chip puts its wait back to waiting and restarts
replay from itself. Copies of later items that were already in the pipeline carry an old
epoch and are dropped at S2. They are still in the park buffer. The wait is closed
(``m_xwait_close_*``) once every parked item has executed, so the cache replays its own items
only after these.

Checks and placement
--------------------

The execute stage checks the opcode sequence, the packet size against the PMTU (First and
Middle exactly one PMTU, Last and Only at most one), the QP's access flags, the Send length
against the WQE and the Write length against the RETH DMA length. Every item that leaves S2
becomes a job, and every job sends one request to the receive check port of ``bsr_mpt``,
a null check (key 0, length 0) when nothing is to be checked. Results of one QPN return in
request order, so all later work of a QP stays in PSN order while a translation miss holds
only that QP.

=============================== ======================= ======================================
request                         key and access          range checked
=============================== ======================= ======================================
Send with payload               WQE L_Key, local write  bytes of this packet
Write First, Write Only         R_Key, remote write     whole DMA length
Write Middle, Write Last        R_Key, remote write     bytes of this packet
Read                            R_Key, remote read      whole DMA length
Atomic                          R_Key, remote atomic    8 bytes
=============================== ======================= ======================================

A packet that crosses a 4 KB boundary of its address is checked as two chunks. Each chunk is
written as one or two pieces, split where the translation's ``page_left`` or the 4 KB
boundary of the IOVA ends. Pieces are written on host write client 1 from the receive ring,
and the last piece of the packet carries the release flag. A packet with nothing to place
releases its receive handle on ``m_rel_*``.

A receive completion is sent to completion input 1 after the last piece of its message, with
``WAIT_EN`` set and ``WAIT_SEQ`` equal to the number of the last write issued so far. Every
response handed to ``bsr_resp_rd`` carries the same number and the item's pin.

The completion engine holds each of these requests until its write number is done, which is
one host write latency after the last piece. Completions wait for it in a RAM queue of
``CR_DEPTH`` (512) entries, and the post stage stalls only when that queue is full. At the
minimum-frame rate of the 200G build, 0.62 completions per cycle over a write latency of 480
cycles is 298 waiting completions, so the queue holds one write latency of them with room to
spare. How many completions leave it per write latency is set by the completion engine, which
holds four today. A shallower queue stalls placement behind waiting completions, and the
receive parser then drops frames for lack of descriptor room.

Errors
------

=========================================== ================= ===============================
fault                                       NAK               completion
=========================================== ================= ===============================
opcode sequence or packet size              invalid request   error CQE if a Send is bound
Write length differs from the DMA length    invalid request   error CQE if a Write with
                                                              Immediate bound a WQE, else a
                                                              QP error report
Send longer than the WQE                    invalid request   local length error
Send into a WQE whose key check fails       remote operation  local protection error
receive WQE read error                      remote operation  local QP operation error
Write, Read or Atomic key, PD or bounds     remote access     QP error report
QP without the remote right                 remote access     QP error report
misaligned Atomic                           invalid request   QP error report
=========================================== ================= ===============================

Every fatal fault sets an error fence on the slot. Items of the slot after the fault are
dropped with their handle and pin released, in the execute stage and again in the post stage
for items already past it. The fence clears when the slot is filled again. A QP error report
is a completion request with flag bit 7 set and no WQE behind it. The completion engine must
move the QP to ERR on every input 1 request whose status is not success and write no CQE when
flag bit 7 is set.

A failed placement write is seen only by the completion engine, which marks the request that
covers it. An RDMA Write without Immediate has no receive completion, so every such Write that
carries data ends with a request of its own: flag bit 7 set, status success and the write number
of its last piece. The completion engine drops it unless a placement error of the slot matches
it, and then moves the QP to ERR. This costs one completion queue entry per Write message, the
same as a Send.

QP error flush
--------------

When a QP enters ERR other than by a failed context fill, the context cache sends a
``BSR_LK_RQ_FLUSH`` item with the QPN and a zero body, in order with the QP's other items. It is
parked behind an open receive WQE wait like any other item, so the Sends ahead of it bind their
WQEs first. While FLUSHED is clear, the item becomes a range job and sets FLUSHED, sets CONS to
PROD, ends the message in progress and releases the window to the pool, so that late WQE arrivals
are dropped. While FLUSHED is set, it does nothing.

An RQ doorbell of a QP in ERR moves PROD. Once FLUSHED is set, it also becomes a range job from
the old PROD to the new one and moves CONS along, so each WQE is flushed once and in posting
order.

The range job passes the memory check port as a null check, so it reaches the post stage behind
every earlier job of the QP. There it is queued to completion input 1 in place of a completion
request, with ``BSR_CR_FLAG_RANGE`` set, ``WAIT_EN`` clear and the fields below. Every receive
completion of the QP written before the error is therefore ahead of it.

=================== ================================================================
field               contents
=================== ================================================================
``BSR_RR_QPN``      QPN of the item
``BSR_RR_CQN``      receive CQN from the configuration copy
``BSR_RR_BASE``     RQ base
``BSR_RR_LOG``      RQ log size
``BSR_RR_FIRST``    CONS, or the old PROD for a doorbell (PROD for a QP on an SRQ)
``BSR_RR_END``      PROD, or the doorbell's index
``BSR_RR_BOUND``    a Send is in progress and its WQE has not completed
``BSR_RR_BOUND_*``  WRID and WIDX of that WQE, from the slice
``BSR_RR_SRQ``      the QP is on an SRQ, so the completion engine raises the event
``BSR_RR_SLOT``     slot, which ends the slot's waiting placement errors
=================== ================================================================

The bound WQE comes from the slice for an RQ and an SRQ alike, because an SRQ's ring may have
been reposted. The execute stage sets BOUND when a Send is in progress and the slot has no fence.
The post stage clears it if the slot is fenced by then, because a fault of a packet just ahead
has already completed that WQE with its own status.

Not built yet
-------------

Read and Atomic requests are validated, advance EPSN (a Read by its response count) and, for
a Read, the MSN, and are queued to ``bsr_resp_rd``, which does not execute them yet. Send
with Invalidate is treated as a plain Send. The SRQ limit event is not raised. Rewriting an
SRQ table entry while a fetch for it is pending is not supported. The SRQ windows are kept per
SRQ.
