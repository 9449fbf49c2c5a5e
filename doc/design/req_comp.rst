Requester completion
====================

Requester completion (``bsr_req_comp``) keeps one record for every WQE that
the requester has started and not yet completed. It reads every response to
the QP's requests and every timer expiry, retires WQEs in posting order,
writes their completion requests, and restarts transmission when packets are
lost. It also writes read response data and atomic results to host memory.
It is the only writer of the requester-completion slice and of the record
pool.

The unit is split into ten modules.

=========================  ====================================================
Module                     Contents
=========================  ====================================================
``bsr_req_comp``           Admission, input selection, record allocation, slice
                           fill and writeback (through ``bsr_slice_port``) and
                           placement
``bsr_req_comp_pipe``      Operation entering the pipeline, slice, record and
                           link RAMs, read and execute stage registers, slice
                           forwarding and the post stage registers
``bsr_req_comp_exec``      Execute stage: timer rules, counters, tracked Read,
                           acknowledgement and the error causes
``bsr_req_comp_retire``    Execute stage: error fence, retirement and flush of
                           the head record, walk steps and rewinds
``bsr_req_comp_resp``      Response classes of the execute stage: progress,
                           implied NAKs, rewind requests and fatal NAKs
``bsr_req_comp_queues``    Post stage words, the walk, pin, release and timer
                           queues, the free list, the event queue and the
                           feedback table
``bsr_req_comp_post``      Post stage words: completion request, ADVANCE,
                           CREDIT and REWIND words, timer request and flush
                           index
``bsr_req_comp_out``       Ordered event queue to the completion engine and the
                           QP error and flush ports
``bsr_req_comp_feedback``  REWIND, ADVANCE and CREDIT items merged per slot,
                           their drain to the cache's local input, and the
                           pins they keep
``bsr_req_comp_place``     Read and atomic placement: opcode and length checks,
                           memory checks, host writes and their B responses
=========================  ====================================================

The execute stage is one block of logic split in two. ``bsr_req_comp_exec``
packs its working copy of the slice into ``slice_mid``, and
``bsr_req_comp_retire`` takes the slice from there and returns the final one,
together with the outputs that retirement can change.

Ports
-----

==============================  =========  ===========================================
Port                            Direction  Use
==============================  =========  ===========================================
``s_fill_*``                    in/out     Slice fill, owner 2 (``s_fill_ready`` out)
``s_wb_*``                      in/out     Slice writeback, 224 bits on ``s_wb_data``
``s_ap_*``                      in         Append message from ``bsr_req_tx``
                                           (``BSR_AP_*``), one per WQE, no pin
``s_txerr_*``                   in         Payload read failure from ``bsr_req_tx``:
                                           slot, QPN and PSN, no pin
``s_comp_*``                    in         Cache items (``BSR_CI_*``): responses and
                                           TIMER items, each with a pin
``m_pin_*``                     out        Pin release
``m_rel_*``                     out        Receive handle release (index 3 on
                                           ``bsr_rx_parse``)
``m_cr_*``                      out        Completion requests (``BSR_CR_*``), input 0
                                           of ``bsr_cq``
``m_local_*``                   out        CREDIT, REWIND and ADVANCE items, cache
                                           local input 2
``m_local_commit``              in         One pulse for each item of ``m_local_*``
                                           that the cache has decided, in the order
                                           it took them
``m_rec_free_valid``            out        One freed record per pulse
``m_tmr_*``                     out        Timer requests: kind, QPN, deadline code,
                                           generation
``m_qperr_*``                   out        Request to move the QP to ERR
``m_flush_*``                   out        QPN and first SQ index without a record,
                                           after the last error completion
``m_mchk_*``, ``s_mres_*``      out/in     Memory checks on the receive translation port
                                           (``bsr_mpt`` port 1, shared with
                                           ``bsr_resp_rx``)
``m_wr_req_*``                  out        Host write client 2 (read and atomic
                                           placement)
``s_wr_next_seq``,              in         Write numbers of ``bsr_dma``
``s_wr_done_seq``
``s_wr_err_*``                  in/out     Write errors of client 2
``stat_nak_rx``,                out        One-cycle statistics pulses
``stat_rnr_rx``,
``stat_retransmit``,
``stat_timeout``
==============================  =========  ===========================================

The timer kind on ``m_tmr_kind`` is 0 to disarm, 1 for the ACK timer and 2
for the RNR timer. The deadline code is the context's ``ACK_TIMEOUT`` for the
ACK timer and the timer field of the RNR NAK's syndrome for the RNR timer. The
generation counts up by one on every request, and a TIMER item is acted on
only when its kind and generation match the last request. ``NUM_SLOTS`` and
``NUM_REC`` are parameters, so that tests can run with small tables.

Pipeline
--------

Every operation passes four stages. An operation is an append, a cache item,
a payload failure, a placement event or a walk step. Walk steps are
operations that the execute stage queues for itself, and they go ahead of new
inputs, in the way a replay lane does. A payload failure goes next, then
placement events, then appends and items, which alternate when both wait. A
walk step that the post stage pushes while the walk queue is empty is taken
by the select stage in the same cycle, so a walk retires or searches one
record every three cycles.

=========  ===================================================================
Stage      Work
=========  ===================================================================
Select     Chooses the operation, allocates a record for an append and reads
           the slice RAM
Read       Merges slice writes that are not yet in the RAM, and reads the head
           record (or the tracked Read's record) and its link, or writes the
           body and link of an appended record
Execute    Computes the new slice and every decision of the operation
Post       Writes the slice RAM, forms the completion request, the local items
           and the timer request, and pushes every queue and the placement job
=========  ===================================================================

The unit takes one operation per cycle as long as no walk step waits,
whether or not consecutive operations belong to the same QP. No stage ever
stalls. An
operation is taken only when every queue that the post stage pushes has room
for it and for all operations in flight. The room flags are registered, so
each keeps room for one more operation than it counts. The pin, release,
timer and walk queues hold eight entries each. Only a read response or Atomic
Acknowledge can hand a job to placement, so only such an item waits for job
room, counted over the operations in flight that can do the same. Placement
events pass a skid register before selection.

The event queue holds eight completion requests, QP error requests and flush
hand-offs, counted together with the head register in front of it. A walk
step, an item, a payload failure or a placement event is taken only while the
queue has room for everything in flight. An append never puts an event in this
queue and waits for no event room. The REWIND, ADVANCE and CREDIT items do not
use the queue either. They are merged per slot (see Feedback to the cache), so
no operation ever waits for their room. This is one half of the rule that
breaks the transmit loop (``doc/interface.rst``, section Forward progress).
The other half is that ``bsr_req_tx`` takes every item, so the feedback always
drains.

The slice RAM holds the 224-bit slice and a copy of the configuration that
the unit needs (retry count, RNR retry count, PMTU, ACK timeout, send CQN and
PD). It is read in the select stage and written in the post stage, three
cycles later, so the slices of the three operations ahead are forwarded:

==================  ==================  =====================================
Operation ahead     Merged in           Taken from
==================  ==================  =====================================
One                 Execute stage       Post stage slice register
Two                 Read stage          Post stage slice register
Three               Read stage          Copy of the slice written a cycle ago
==================  ==================  =====================================

Every merge select is a slot compare made one stage earlier and registered,
so that no compare is in series with the execute logic. The read stage reads
the head record with the head pointer it has. If the operation just ahead in
the same slot changed the head, the tail or the empty flag, that record read
is stale. The execute stage then skips the head, and a walk step repeats the
work. The body and link of an appended record are written in the read stage
of the append, so they are in the RAMs when the operation behind reads them.
A read response or Atomic Acknowledge reads the tracked Read's record instead
of the head, so its pass never retires the head and starts a walk when the
MSN it carries may retire more. Admission keeps every response of a QP at
least three cycles behind the last response of a Read or Atomic of that QP
(see Reads and atomics), so the slice merged in the read stage always names
the tracked record. The execute stage compares the record index that was
read with the tracked record, and a response whose record differs is dropped
and never placed. ``req_comp_read_tail`` offers the last response of a Read
tracked on trust at the tail and an ACK in the next cycle, and
``req_comp_read_pair`` offers the last responses of several Reads and
Atomics in consecutive cycles.

To keep the execute stage short, the PSN of the response plus one is formed
in the read stage, and each PSN that the oldest unacknowledged PSN can move
to (the old one, the response PSN plus one, the response PSN and the
expected Read PSN) is compared with the record's last PSN at once. The MSN
is handled the same way, and the result is selected once the response is
classified.

The outputs to the cache, the completion engine, the timer and the receive
parser leave from registers or flop queues. The completion requests, flush
and QP error requests leave from a head register in front of the event queue,
which an event enters directly when the queue is empty. The local items leave
from the drain register of the feedback table. An
operation's outputs, its record free pulse and its statistics pulses appear
two cycles after its execute stage. The input readies are formed from
registers and from the valid signals of the other inputs (and the opcode and
slot of ``s_comp_data``). The placement ports are driven by ``bsr_req_comp_place``.

A fill or a writeback stops new operations and lets queued walk steps run out.
The shared ``bsr_slice_port`` then writes the fill in the first cycle in which
the read, execute and post stages and the walk queue are empty, and raises
``s_fill_ready`` in the next cycle. A writeback waits one cycle after its slot
is first seen, because the unit registers the slot before it looks up the
feedback table. It then reads the slice RAM in such a cycle, registers the
slice in the cycle after, and raises ``s_wb_ready`` one cycle later. A pending
fill goes ahead of a writeback unless it has already been written. The slot
concerned has no pins, so no item of it can be in flight. Walks must finish
first, because a walk started by a read response carries no pin (the
response's pin stays with its placement job). Ready is held until valid falls
or the cache moves to another slot. The port would keep ``s_fill_ready`` for
one cycle after valid falls, so the unit masks it with ``s_fill_valid``.

Only control state is reset: the stage valid bits, the forwarding and bypass
selects, the admission flags, the allocation counter and the output pulses.
The operation fields of the read and execute stages and the post stage
registers are loaded in every cycle and are used only under their stage's
valid bit.

Record pool
-----------

A record is allocated when an append is taken. Records that were never used
are handed out first, from a counter, and freed records are handed out through
a free-list FIFO that holds every record, so no reset sweep is needed. A skid
buffer behind the FIFO hands the records out, so that the pop of an append
does not reach the read enable of the FIFO's RAM. It costs a freed record one
cycle on its way out. The record RAM holds the body of every record
(everything in the append except slot and QPN, 292 bits), and the link RAM
holds the index of the record behind it in the QP's list and a bit that marks
that record as a Read or Atomic. The slice keeps the head, the tail and an
empty flag. Records, links and the free list are indexed by record and survive
an eviction of the slot.

The record and link RAMs are single-port RAMs behind ``bsr_ram_sp``, and
both are used only in the read stage, once per operation. Every operation
except an append reads one record and its link there. An append needs
neither, so it writes its own body into the record RAM and its record index
into the link of the old tail in its read stage cycle. Neither RAM is ever
asked for two accesses in one cycle, so the unit keeps one operation per
cycle and no stall is added.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Operation
     - Record RAM
     - Link RAM
     - Address
   * - Append
     - Write
     - Write, when the list is not empty and not flushed
     - New record (record RAM), old tail (link RAM)
   * - ACK, NAK, RNR NAK
     - Read
     - Read
     - Head, or the tracked Read's record while it is a guess
   * - Read response, Atomic Acknowledge
     - Read
     - Read
     - Tracked Read's record
   * - TIMER item, QP error item, placement event, payload failure
     - Read
     - Read
     - Head
   * - Walk step that retires or flushes
     - Read
     - Read
     - Head
   * - Walk step that searches for the rewind record or the next Read
     - Read
     - Read
     - Record of the step
   * - Fill, writeback
     - None
     - None
     -

The old tail is the tail left by the operation just ahead. When that
operation is an append to the same slot, the old tail is its record (the
execute stage's ``s2_rec_reg``), and otherwise it is the tail of the read
stage's merged slice. The read stage cannot yet see an operation just ahead
that retires the last record of the list, so in that case the link is
written into the record being freed. A link is used only while a record
follows it, and the append that places a record behind it writes the link
again, so that stale value is never read as a link.
``bsr_req_comp_link_checker`` compares every link write with the list that
the execute stage of the append sees, and ``req_comp_ap_burst`` runs appends
in consecutive cycles, between another QP's appends and right behind the ACK
that empties the list, over more appends than the pool has records.

The other RAMs have a read and a write port:

=============  ===============  ===========================================
RAM            Read             Write
=============  ===============  ===========================================
Slice          every operation  every operation, and the fill
Free list      append (FIFO)    retirement and late appends (FIFO)
=============  ===============  ===========================================

Retirement
----------

The slice keeps the oldest unacknowledged PSN (bytes 0 to 2, where firmware
writes the send start PSN) and the newest MSN. A response moves the
unacknowledged PSN to one above its own PSN (an ACK or a read response) or to
its PSN (a NAK), provided the PSN is between the oldest unacknowledged PSN and
the end of the last WQE sent. The MSN is taken when it is newer. The head
record retires when all of these hold:

* its SSN is at most the MSN,
* its last PSN is below the oldest unacknowledged PSN,
* for a Read or Atomic, the count of placed Reads and Atomics in the slice is
  not zero.

A Read's last PSN is the PSN of its last response, so the second rule also
keeps a Read until all of its responses have arrived. Placement finishes in
posting order, so the placed count tells whether the oldest Read or Atomic
has its data in host memory. It rises when the last placement write of a
Read or Atomic has its B response and falls when one retires. All
comparisons are modulo 2^24. Retirement stops at the first record that does
not retire, so WQEs complete in posting order, which is the rule of the
InfiniBand Architecture chapter "SQ Logic Can Use MSN to Complete WQEs". In
its worked example the first read response (PSN 3, MSN 4) retires SSNs 1 and
2, the last one (PSN 5) retires the Read once its last write completes, and
the ACK of PSN 6 retires SSN 4. ``req_comp_worked`` and
``top_worked_example`` run this example.

An item retires at most the head record in its own pass. When the next record
may also retire, it starts a walk, which holds the item's pin and retires one
record per pass until the bounds stop it. Only one walk per QP runs at a time
(``walking`` in the slice), and items that arrive during a walk only update
the bounds. When retirement stops, the walk sends a CREDIT item with the
highest retired SSN, the oldest unacknowledged PSN and the number of Reads
and Atomics it retired or flushed, and returns the pin. The walk carries the
retired SSN and that number from step to step. A Read or Atomic appended
after the flush hand-off is freed at once and gets a CREDIT of its own, so
that ``bsr_req_tx`` sees every Read and Atomic leave.

Each retired record is freed and pulses ``m_rec_free_valid``. A signaled WQE,
and every WQE that completes with an error, gets a completion request with the
send CQN, the WQE's opcode, length, wr_id and SQ index, the QPN and the
status.

Reads and atomics
-----------------

The slice tracks the oldest Read or Atomic that still waits for responses,
with its record and the PSN of its next expected response. A read response
or Atomic Acknowledge reads that record in the read stage. A response at the
expected PSN advances it, and the last response of the Read (or the Atomic
Acknowledge) ends the tracking. Reads appended while one is tracked are
counted. Each link also tells whether the record behind is a Read or
Atomic. When the tracked one ends, the count is not zero and the link marks
the record behind as a Read or Atomic, that record is tracked at once on
trust, and the first response or ACK that reads it settles the matter. If
that record is not a Read or Atomic, or the link may be stale (an append to
the same QP just ahead), a walk finds the next Read instead. The pass that
ends the Read starts that walk at the head at once, unless a walk of the QP
is already running, and the walk retires records from the head once it has
found the Read.

While the next Read or Atomic is not known, an ACK or NAK-sequence could
acknowledge past a Read whose responses have not arrived. That Read would
never be placed or retired, and the timer would already be disarmed. The
responses of such a QP must therefore not reach the execute stage, and
admission holds them instead:

* For two cycles behind the last response of a Read or an Atomic
  Acknowledge, it takes no response of that QP. This covers the cycles until
  the execute stage has decided whether a walk must search.
* While that walk searches, or waits to search behind a running walk of the
  QP, it takes no item of the QP at all.

The searching QPs are kept in a search table of twelve slot entries. An
entry is added by the post stage of an operation that starts, continues or
leaves pending a search of its slot. It is removed by the post stage of the
next operation of the slot that does none of these and either pushes a walk
step or finds no walk running, which is the walk step that leaves the
search. Every slot in the table has a walk step in the walk queue or in a
stage, so the eight walk queue entries and the three stages bound the table
at eleven slots. A held item stays at the input in arrival order, and the
items of other QPs behind it wait with it. The search never waits for an
item, so the wait ends after at most three cycles per record from the head.
``bsr_req_comp_checker`` checks that the table never overflows and that no
response reaches the execute stage while the next Read or Atomic of its QP
is not known.

The execute stage still drops such a response, with two exceptions: a fatal
NAK, and an ACK, RNR NAK or NAK-sequence whose PSN is at or below the last
PSN of the record that it has just shown not to be a Read. The handle and pin
of a dropped response are returned as usual. ``req_comp_read_search`` runs an
ACK right behind the last response of a Read, six QPs whose Reads, Atomics,
Sends and Writes are answered in turn, and two QPs whose searches overlap.

Every accepted response is handed to ``bsr_req_comp_place`` with its pin,
its receive handle and the record's local address, key and length. The
placement unit takes one job at a time:

#. It checks the opcode against the position of the PSN in the Read and the
   payload length against the PMTU or the remaining bytes, and computes the
   local address ``LADDR + (PSN - first PSN) * PMTU`` over four cycles. The
   first response after a gap may also be First (or Only at the last PSN),
   because a Read restarted inside its range is a new request that begins
   there. The job carries the slice's gap bit for this.
#. It sends a memory check with the L_Key, the QP's PD and the local write
   right on the receive translation port.
#. It writes the payload from the receive ring, or the 8-byte original value
   inline, and splits the write in two at a page or 4 KB boundary, with a
   second check for the second part.
#. It queues the job with the number of its last write until that write has
   its B response, and then sends a placement event back into the pipeline
   as an internal item that holds the pin.

An event of a last response raises the placed count and retires from the
head with the newest bounds. A failed check, a refused opcode or length and a
write that gets SLVERR or DECERR send an event with the error instead, which
fences the QP. A write error is taken at once and held until the job that
owns it reaches the head of the queue. The receive handle goes with the last
write, and the event releases it when no write took it. The job queue holds
four jobs in flops, and the queue of jobs waiting for B responses holds
sixteen in a RAM FIFO behind ``bsr_fifo_ram``. Admission reserves job room
only for items, because placement events are what drain a full queue.

The shared translation port is arbitrated in ``bsr_top``, alternating when
both units wait. Placement checks carry tag ``8'h80``, which
``bsr_resp_rx`` never uses, and results are routed back by that tag.

Rewinds
-------

A rewind restarts transmission at the oldest unacknowledged PSN. It is caused
by these events:

* a NAK-sequence, which first acknowledges everything below its PSN,
* an implied NAK, which is a response above the next expected response of the
  tracked Read or Atomic (an ACK at that PSN counts too); the oldest
  unacknowledged PSN moves to the expected PSN first and the MSN of the
  response is taken, so the WQEs ahead of the Read retire in the same pass,
* an ACK timeout,
* the end of an RNR wait.

The REWIND item carries the record, the PSN, the SSN, the SQ index and the
byte offset, which is the PSN less the record's first PSN shifted left by the
PMTU code plus 7. It also carries the record's local address, local key,
length and opcode, so that ``bsr_req_tx`` can issue the first resent payload
read at once. When the head record holds the restart PSN, the pass of the
NAK itself sends the REWIND. Otherwise the records below the PSN are retired
first and a walk searches for the record, and every record retired or
searched adds three cycles.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Case, from the NAK taken to the REWIND leaving the unit
     - Cycles
     - Measured by
   * - Restart PSN in the head record
     - 4
     - ``req_comp_nak_latency``
   * - Five records retired before the search
     - 19
     - ``req_comp_nak_latency``
   * - 63 records retired before the search
     - 193
     - ``req_comp_nak_cap``

Every rewind opens a gap at its PSN. A NAK-sequence at the gap's PSN does not
rewind again. When the gap is at an expected Read or Atomic response,
responses above it are discarded until the response at the gap arrives or the
timer fires. Any progress past the gap closes it.

After a rewind, retiring the rewound WQE or a later one sends an ADVANCE item
(the next WQE's SSN, first PSN and SQ index) ahead of that WQE's completion
request. The event queue keeps the completion request until the cache has
taken that ADVANCE, or the REWIND or ADVANCE that replaced it in the feedback
table. In the first cycle of a head, the table notes whether a REWIND or
ADVANCE of the slot is pending, in its merge stage or in its drain register,
and the request waits for that one only, so the ADVANCE items of a walk that
keeps retiring do not hold it. This continues until the QP's list is empty
or the next rewind.

Feedback to the cache
---------------------

REWIND, ADVANCE and CREDIT items go to the cache's local input 2 through a
table with one entry per slot. Each entry holds at most one item of each
kind, so the table never refuses one and the unit never waits for its room.

=========  ===========================================================
Kind       Merge with the item already pending in the slot
=========  ===========================================================
REWIND     Replaces it, and also drops a pending ADVANCE, because the
           new rewind restarts at or after the ADVANCE's position
ADVANCE    Replaces it, unless the same operation made a REWIND
CREDIT     Takes the newer SSN and PSN, and adds the Read and Atomic
           counts
=========  ===========================================================

The post stage writes the REWIND and ADVANCE bodies (244 and 64 bits), the
QPN and the CREDIT fields into RAMs indexed by slot, one cycle after the
post stage, in which the CREDIT count of the slot is read and added. Pending
bits per slot and kind are flops. A slot that becomes pending enters a FIFO
of slot numbers once (a per-slot queued bit), so the FIFO never fills. The
drain takes the slot at the head, reads its RAM words and clears its bits in
one cycle, and then sends its REWIND, ADVANCE and CREDIT in that order. A
slot that is written in the cycle of its drain waits a cycle. Feedback that
finds the table empty goes straight to the drain register, so a lone REWIND
leaves two cycles after the post stage, as it did before the table.

A slot with pending feedback keeps one pin of its slot in the cache. The
operation that makes the slot pending gives up the pin it would have
returned (an item's pin, or the pin of a walk that ends), and the last item
drained with that entry carries it. The unit returns the pin on
``m_pin_*`` when the cache reports on ``m_local_commit`` that it has decided
that item. Until then the slot is never a victim, so the feedback always
finds its QP cached and is never refused for want of a wait entry. The
unit keeps at most eight items in flight and pins waiting to return.

Operations that hold no pin (a walk that a read response started, the walk
of a payload failure, and an append to a flushed QP) leave their feedback
without one. A writeback of a slot therefore waits until no feedback of the
slot is pending, so that the items of an entry always belong to one QP.

Counters and timers
-------------------

The retry counter counts the retries used since the last progress. Each
timeout, rewinding NAK-sequence and implied NAK uses one, and when the count
already equals the context's retry count the QP fails with a retry-exceeded
error. Progress of the oldest unacknowledged PSN clears the count.

An RNR NAK arms the RNR timer with its timer code and waits. It uses one RNR
retry unless the RNR retry count is 7, which means unlimited, and fails with
an RNR-retry-exceeded error when none is left. While the wait lasts, a
NAK-sequence acknowledges but never rewinds, and one at the RNR NAK's PSN is
ignored. The RNR expiry rewinds and arms the ACK timer.

The ACK timer is armed by the first append to a QP with nothing outstanding,
restarted by every progress and every rewind, and disarmed when everything
sent has been acknowledged.

Errors, fence and flush
-----------------------

A fatal NAK (invalid request, remote access, remote operation), an RNR or
retry exhaustion, a NAK with a reserved syndrome, or a payload failure from
``bsr_req_tx`` sets the error fence in the slice in the execute stage that
decides it. The fence drops every later
response and timer item of the QP (their pins and handles are returned) and
sends ``m_qperr``. A walk then completes the QP's records in order. Records
that satisfy the retirement rules complete successfully, the next one gets
the error status and the rest get the flush status. When the last record is
freed, ``m_flush`` hands ``bsr_cq`` the SQ index after it, and it leaves only
after the last completion request of the QP. An append that arrives after the
hand-off frees its record at once without a completion request, because that
WQE lies past the hand-off index and the flush engine completes it.

A payload failure names the PSN of the packet that was not sent, and a
placement error names the PSN of the response. Because
``bsr_req_tx`` reports it only after the WQE's append was taken, the record
is always in the list. The PSN is kept in the RNR wait field, which a fenced
QP no longer uses. In the walk, records that end below that PSN and do not
satisfy the retirement rules get the flush status, and the first record that
reaches it gets the error status. Once the error status has been given, every
later record gets the flush status, even one that meets the retirement rules
(a Send acknowledged after the failed Read, for example). The error message
holds no pin, so its walk runs in its own mode that returns none at the end.
A payload failure for a QP that is already fenced is dropped.

.. list-table::
   :header-rows: 1
   :widths: 40 30

   * - Cause
     - Status
   * - Retries exhausted
     - ``BSR_ST_RETRY_EXC_ERR``
   * - RNR retries exhausted
     - ``BSR_ST_RNR_RETRY_EXC_ERR``
   * - NAK invalid request or invalid RD request
     - ``BSR_ST_REM_INV_REQ_ERR``
   * - NAK remote access
     - ``BSR_ST_REM_ACCESS_ERR``
   * - NAK remote operational error
     - ``BSR_ST_REM_OP_ERR``
   * - Reserved syndrome or NAK code
     - ``BSR_ST_BAD_RESP_ERR``
   * - Payload read failure in ``bsr_req_tx``
     - ``BSR_ST_LOC_QP_OP_ERR``
   * - Placement check failure, or an Atomic local address that is not a
       multiple of 8
     - ``BSR_ST_LOC_PROT_ERR``
   * - Placement write error
     - ``BSR_ST_LOC_QP_OP_ERR``
   * - Read response of the wrong opcode or length
     - ``BSR_ST_BAD_RESP_ERR``

A Read or Atomic whose responses have all arrived when the error is taken
(its SSN is at most the MSN and its last PSN is below the oldest
unacknowledged PSN) may still be in placement, with the placed count at
zero. The walk holds such a record at the head instead of completing it. The
walk ends there and returns the pin it carries, and the records behind the
held one wait. Until the error status has been given or a placement has
failed, the fence still takes placement events. The event of the last
response raises the placed count, retires the held record with status 0 and
starts a walk that completes the records behind it. The failed WQE therefore
gets its error status after the CQE of the Read, and the flush hand-off
waits as long as the placement does.

The pass that sets the fence decides the hold with the bounds of the slice
as read, before its own progress. A fatal NAK moves the oldest
unacknowledged PSN to its own PSN even past a Read that never got its
responses, so a fatal NAK, an RNR or retry exhaustion and a reserved
syndrome keep the oldest unacknowledged PSN from before the failure in
``RNR_PSN``. A later walk step holds a record only when its last PSN is
below ``RNR_PSN``, which for a payload failure or a placement error is the
failed PSN. A placement event that fails, whether it sets the fence or
comes under it, sets ``RNR_WAIT``, which a fenced QP no longer uses. That
ends every hold, also one at a record that the walk has not reached yet, and
drops the later placement events, so that a later response of the failed
Read cannot raise the placed count. The Read then completes as it would have
without the hold: with the error status, or with the flush status when it
ends below the PSN of a payload failure.

The execute stage takes its slice from a register. When the op ahead
writes the same slot, its new slice is loaded into that register in place of
the slice read, so the forwarding select sits ahead of the register and not
on the execute path. Behind the hold come the retire decision and the walk
that it starts, the longest path of the stage, so every sequence compare
against a record field is built as a prefix compare (``bsr_req_comp_seq.vh``)
and not as a subtraction, and each candidate PSN or MSN gets its own compare
bit that the decision selects late.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Case
   * - ``req_comp_fatal_placing``
     - A Read Response Only and a remote access NAK of the Send behind it in
       the next cycle
   * - ``req_comp_fatal_hold``
     - A fatal NAK, retry exhaustion by the timer, RNR retry exhaustion and a
       payload failure, each with the placement check held, a fatal NAK
       past a Read that got no response, which must not be held, and a fatal
       NAK behind an Atomic
   * - ``req_comp_fatal_hold_fault``
     - A key failure (``_slverr``: a write error) of the held Read's
       placement after a fatal NAK, and a write error of the first of three
       responses while a walk retires twenty Sends ahead of the Read, once
       after a fatal NAK and once as the only error
   * - ``req_comp_fatal_place_race``
     - A fatal NAK 0 to 39 cycles after the responses of two Reads

A ``BSR_LK_QPERR`` item from the context cache fences the QP in the same way,
but sends no ``m_qperr`` and names no failed WQE. It also sets the QP error
flag (bit 218). Under that flag the walk completes every record that
satisfies the retirement rules as usual, with status 0 and a CQE only when
signaled, and every other record with the flush status. Firmware writes the
bit as zero with the rest of a new context.

A QP error item holds a Read or Atomic in placement in the same way. No WQE
has failed, so under the QP error flag a hold can be made at any record that
the walk reaches, and the fence takes every placement event. A Send
acknowledged behind the held Read completes with status 0 after it. The item
makes no progress of its own, so the hold uses the bounds of the slice as
read and adds no compare behind the response classification.
``req_comp_qperr_placing`` and ``req_comp_qperr_acked`` run a single Read,
and ``req_comp_qperr_place_race`` sends the QP error item 0 to 39 cycles
after the responses of two Reads.

A placement that fails after the QP error item (a failed check, a refused
opcode or length, or a write error) clears the QP error flag and sends no
``m_qperr``. The held record and every record behind it then complete with
the flush status, because the data of that Read is incomplete
(``req_comp_qperr_place_fault``).

Slice layout
------------

Bit positions are within the 224-bit slice (context bytes 100 to 127). A slice
of zeros with a start PSN in bits 23:0 is a QP with no history. The layout is
defined in ``rtl/bsr_defs.vh`` as ``BSR_RC_<field>_W`` and
``BSR_RC_<field>_LSB``, where each field starts where the one below it ends,
so you change a width there and the offsets above it follow. The copy of the
configuration (``BSR_RC_CF_*``) is placed above bit 223 in the slice RAM only.

==========  ================  =========================================================
Bits        Name              Field
==========  ================  =========================================================
23:0        ``ACK_PSN``       Oldest unacknowledged PSN
47:24       ``MSN``           Newest MSN
60:48       ``RD_REC``        Record of the tracked Read or Atomic
65:61       ``PLACED``        Reads and Atomics placed and not yet retired
66          ``ERR_AT_PSN``    Error status goes to the record holding the error PSN
67          ``RD_GUESS``      Tracked record taken on trust
71:68       ``RSVD``          Zero
95:72       ``END_PSN``       PSN after the last appended WQE
119:96      ``RNR_PSN``       PSN of the RNR wait, or, once fenced, the bound of a hold
143:120     ``RD_PSN``        Next expected response PSN of the tracked Read or Atomic
156:144     ``HEAD``          Head record
169:157     ``TAIL``          Tail record
182:170     ``REW_REC``       Record of the last rewind
185:183     ``RETRY_USED``    Retries used
188:186     ``RNR_USED``      RNR retries used
196:189     ``GEN``           Timer generation
201:197     ``RD_COUNT``      Reads and atomics appended behind the tracked one
204:202     ``ERR_CODE``      Error code
205         ``NONEMPTY``      Records in the list
206         ``RD_VALID``      Read or Atomic tracked
207         ``GAP``           Gap open after a rewind
208         ``RNR_WAIT``      RNR wait, or, once fenced, a placement failed
209         ``TMR_ARMED``     Timer armed
210         ``FENCE``         Error fence
211         ``ERR_DONE``      Error completion given
212         ``FLUSHED``       Flush handed off
213         ``WALKING``       Walk running
214         ``REW_PEND``      Rewind pending
215         ``FIND_PEND``     Read search pending
216         ``REW_ACTIVE``    Rewind active
217         ``REW_HIT``       Rewound WQE retired
218         ``QPERR``         Fence set by a QP error item
==========  ================  =========================================================

Limitations
-----------

* A completion request that follows an ADVANCE waits until the cache has
  taken the ADVANCE, so completion requests of QPs in a rewind can fill the
  event queue while the cache's local input is held (``doc/known_issues.rst``).
* Items that reach a QP while a walk searches for the rewind record may move
  the rewind PSN to a later oldest unacknowledged PSN than the one that caused
  the rewind. The resend then starts later, which is safe.
* Placement takes one response at a time, in eight cycles plus the memory
  check latency. That keeps up with 4 KB responses but not with a stream of
  256-byte responses at line rate.
* A response held while its QP searches for the next Read or Atomic also
  holds the items of other QPs behind it, for up to three cycles per record
  from the head of the held QP's list.
* The execute stage still holds a 24-bit compare of the response PSN against
  the oldest unacknowledged PSN ahead of the response classification,
  because that PSN of a slot can change in every cycle. Its timing is given
  in ``doc/synthesis.rst``.
* An operation that follows another of its slot in the next cycle reads the
  head record before the one ahead has retired it, so it skips the head and
  starts a walk. A NAK-sequence right behind an ACK that retires the head
  therefore rewinds through a walk search, and may rewind later, as in the
  second item above.
