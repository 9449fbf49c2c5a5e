Responder receive
=================

``bsr_resp_rx`` takes request packets and RQ doorbells from the context cache, checks each
request PSN, binds receive WQEs, validates and places Send and RDMA Write payload, advances
the MSN and writes receive completions. It hands every acknowledgement, NAK and validated Read
or Atomic to ``bsr_resp_rd`` in PSN order per QP.

The unit is split into six modules.

=========================== ==============================================================
module                      contents
=========================== ==============================================================
``bsr_resp_rx``             top level and wiring
``bsr_resp_rx_pipe``        event arbitration, context and SRQ RAMs, bypasses, fill and
                            writeback
``bsr_resp_rx_exec``        execute stage: PSN check, WQE bind, opcode and length checks
``bsr_resp_rx_park``        receive WQE waits, parked items and their replay
``bsr_resp_rx_fetch``       receive WQE burst reads on host read client 3
``bsr_resp_rx_place``       memory checks, placement writes, completions, releases
=========================== ==============================================================

State pipeline
--------------

One event enters per cycle. Events are, in priority order: a replayed parked item, a receive
WQE arrival, an SRQ table write, an SRQ doorbell and a new item from the cache. A new item is
admitted only while the park buffer has room for every event in flight. No stage after the
first ever stalls, because every event other than an arrival is admitted only when the job
and fetch queues have room for the three events that can be in flight. An arrival makes no job
and no fetch request, so it is admitted without that room and can pass a replay that is held
for it. This must stay so, because the fetch unit frees a read tag only after the read's
arrivals have entered, and a full fetch queue would otherwise wait for tags that never free.

======= ==============================================================================
stage   work
======= ==============================================================================
S0      choose the event, read the context RAM by slot
S1      bypass the last write, read the SRQ RAM by the context's SRQ number, read the
        RQ window RAM by slot and the SRQ window RAM by SRQ number
S2      bypass the window and SRQ writes of the previous cycle, execute, write the RAMs
======= ==============================================================================

The context RAM holds, per slot, the 48-byte responder slice, a 128-bit copy of the
configuration fields taken at fill (RQ base and size, SRQ number and flag, minimum RNR timer,
PD, access, receive CQN, PMTU), the window state and the QPN of the last item. The SRQ RAM
holds the SRQ table entry, its indices and its window state. The WQE bodies sit in two window
RAMs of their own, so that a bind writes only the small context or SRQ word. Every event
reads each RAM once and writes each at most once.

=================== =========== ==================== ==================== =====================
RAM                 key         200G words x bits    400G words x bits    written by
=================== =========== ==================== ==================== =====================
context             slot        1,024 x 540          1,024 x 549          items, arrivals, fill
SRQ                 SRQ number  1,024 x 150          1,024 x 151          binds, arrivals,
                                                                          doorbells, table
                                                                          writes
RQ window           slot        1,024 x 1,544        1,024 x 3,088        arrivals
SRQ window          SRQ number  1,024 x 772          1,024 x 772          arrivals
fetch buffer        read, beat  128 x 384            128 x 768            read data
completion queue    FIFO        64 x 221             64 x 221             post stage
=================== =========== ==================== ==================== =====================

Two items of one slot in consecutive cycles see each other's result through the context
bypass (the write of the previous cycle at S1, the write of the same cycle at the S1 to S2
transfer). Two QPs that share an SRQ and arrive in consecutive cycles see each other's bind
through the SRQ bypass, so one SRQ WQE is never bound twice. The window RAMs are read at S1
and written at S2 like the SRQ RAM, and each has the same one-cycle bypass keyed by slot or
SRQ number.

A fill waits for an empty pipeline and writes the slice, the configuration copy and cleared
window state in one cycle. The cache may offer a fill and a writeback of another slot at the
same time, and each owner may take them in either order. A fill that has been written here
therefore does not hold back the writeback while the cache keeps it offered for the other
owners. The window RAM is not written, because no entry counts as on chip
until an arrival sets its valid bit. A writeback waits for an empty pipeline, reads the slot
and returns the low 384 bits of the word, so only the indices go back to host memory and the
window is fetched again after the next fill.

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

Receive WQEs
------------

A Send First, Send Only, Write Last with Immediate or Write Only with Immediate binds the next
receive WQE of the QP's RQ, or of its SRQ when the SRQ flag is set. The bind takes the WQE at
the consumer index from the on-chip window and advances the consumer index. A retransmitted
packet is a duplicate and binds nothing, so each WQE is consumed exactly once and in order.

Each slot has a window of ``RQ_WINDOW`` WQEs (8 in the 200G build, 16 in the 400G build) and
each SRQ has one of ``SRQ_WINDOW`` WQEs (4). Both sizes are powers of two. WQE ``i`` sits in
entry ``i mod W`` of the window word, which holds ``W`` entries of 193 bits (the 192-bit WQE
and a read-error flag). The context or SRQ word holds the window state.

=========== ========== ===========================================================
field       bits       meaning
=========== ========== ===========================================================
WVALID      W          entry holds its WQE, set by an arrival, cleared by the bind
RCOUNT      log2 W + 1 WQEs from CONS on that are on chip or being read
=========== ========== ===========================================================

The window is topped up to ``min(W, PROD - CONS)`` requested WQEs whenever that is more than
RCOUNT. This is checked at every bind, every RQ or SRQ doorbell and every parked bind. The
missing WQEs, from ``CONS + RCOUNT`` on, are requested as one burst, and RCOUNT is raised at
once, so a burst is never requested twice. After a doorbell the burst covers the whole window.
In a steady stream each bind requests the one WQE it freed, and several of these reads are in
flight at a time.

A QP finds its next WQE on chip as long as it binds no more than ``W`` WQEs per host read
latency. At a read latency of 1 us (480 cycles) this covers one-packet Sends of 4 KB at line
rate in both builds, and smaller one-packet Sends at a proportionally lower rate. Multi-packet
messages bind one WQE per message.

An arrival is accepted when its index lies in ``[CONS, CONS + RCOUNT)`` and, for an RQ, its
QPN matches the slot's. It writes its entry and sets WVALID. Any other arrival is stale (the
slot was refilled or the SRQ was rewritten) and is dropped. Arrivals may come in any order.
An accepted arrival at the consumer index, and every dropped arrival, wakes the waits on its
key.

When the queue is empty the packet draws an RNR NAK with the QP's minimum RNR timer, EPSN does
not move and NAKS is set. When a WQE is posted but not yet on chip, the item is parked, a burst
is requested if the window was not topped up (as after a refill of the slot), and a wait is
opened in the cache (``m_xwait_open_*``).

Receive WQE fetch
-----------------

A burst request names the ring base, its size, the first index and a count of 1 to ``W``. The
fetch unit splits it at the ring's end and at every 4 KB boundary of host memory, one read per
cycle, so a burst becomes one to three reads of whole 32-byte WQEs. Each read takes one of 16
tags and owns eight beat rows of the fetch buffer. The buffer keeps the WQE lanes of each beat
(two lanes in the 200G build, four in the 400G build), so it has room for every read in flight
and never backpressures the read data. Reads may complete in any order, and beats of
different reads may interleave. When the last beat of a read arrives, its WQEs leave one per
cycle as arrival events, each carrying its index, read-error flag and QPN.

Each arrival takes one pipeline slot, behind replays and ahead of new items, so a stream of
Sends costs at most one extra event per bound WQE.

RAM accesses per item
---------------------

============== ========================== ==========================================
RAM            read                       write
============== ========================== ==========================================
context        every event at S0          item or arrival that changes it, fill
SRQ            every event at S1          SRQ bind, arrival, doorbell, table write
RQ window      every event at S1          accepted RQ arrival
SRQ window     every event at S1          accepted SRQ arrival
fetch buffer   one row per arrival        one row per read beat
============== ========================== ==========================================

Park and replay
---------------

The park module holds eight waits of sixteen items each. A wait is keyed by the slot of its
QP and by what it waits for (the QP's window or an SRQ). While a wait is open, every later
item of that slot is parked behind it in lookup order, including items that passed lookup
before the cache opened its own entry. An arrival that fills the head of a window wakes every wait on its key, and the
parked items replay through the replay lane ahead of every other event.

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
one host write latency after the last piece, and it has room for only four. Completions
therefore leave through a RAM queue of ``CR_DEPTH`` (64) entries, and the post stage stalls
only when that queue is full. Together with the engine's four entries it sustains one
completion per seven cycles at a write latency of 1 us (480 cycles), which at 400G line rate
is a stream of one-packet messages of about 650 bytes. A shallower queue stalls placement
behind waiting completions, and the receive parser then drops frames for lack of descriptor
room.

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

When a QP enters ERR, the context cache sends a ``BSR_LK_RQ_FLUSH`` item with the QPN and a zero
body, in order with the QP's other items. It is parked behind an open receive WQE wait like any
other item, so the Sends ahead of it bind their WQEs first. While FLUSHED is clear, the item
becomes a range job and sets FLUSHED, sets CONS to PROD, ends the message in progress and clears
the window state, so that late WQE arrivals are dropped. While FLUSHED is set, it does nothing.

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
SRQ table entry while a fetch for it is pending is not supported. The windows are kept per slot
and per SRQ, which costs 2.4 Mbit of RAM in the 200G build and 4.0 Mbit in the 400G build. A
shared pool of windows allocated to the QPs that are receiving would need far less.
