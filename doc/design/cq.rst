Completion engine (bsr_cq)
==========================

``bsr_cq`` turns completion requests into CQEs in host memory, raises
completion events on EQs for armed CQs, and writes MSI-X messages for armed
EQs. It also reports asynchronous events and QP errors on EQ 0. Every write
goes through host write client 3 as a single inline beat. It writes one CQE
per cycle, also when consecutive CQEs go to the same CQ.

The unit is split into the modules below.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bsr_cq``
     - write issue, write errors, events, QP errors and responder errors
   * - ``bsr_cq_in``
     - wait queues of the request sources
   * - ``bsr_cq_perr``
     - placement error entries and the marking of the requests they cover
   * - ``bsr_cq_ring``
     - CQ table and CQE builder
   * - ``bsr_cq_pair``
     - CQEs held for a partner while the host write queue is deep
   * - ``bsr_cq_merge``
     - merged CQE writes
   * - ``bsr_cq_eq``
     - EQ table, EQEs and MSI-X
   * - ``bsr_cq_flushes``
     - SQ flush hand-off, receive range queue, read client 7 shared by the
       two flush engines
   * - ``bsr_cq_flush``
     - flush reads and their completions, one instance for the SQ and one
       for the RQ

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_tw_valid``, ``s_tw_ready``, ``s_tw_data``
     - in, out, in
     - 1, 1, ``BSR_TW_W``
     - CQ (table 1) and EQ (table 2) writes; other tables are taken and
       ignored
   * - ``s_db_valid``, ``s_db_ready``, ``s_db_data``
     - in, out, in
     - 1, 1, ``BSR_DB_W``
     - CQ and EQ doorbells: consumer index in ``BSR_DB_VALUE``; for a CQ,
       ``BSR_DB_ARM`` bit 0 arms for any completion and bit 1 for a
       solicited one; for an EQ, bit 0 arms it
   * - ``s_cr_valid``, ``s_cr_ready``, ``s_cr_data``
     - in, out, in
     - ``BSR_CR_PORTS`` each, ``BSR_CR_PORTS`` x ``BSR_CR_W``
     - completion requests: 0 ``bsr_req_comp``, 1 ``bsr_resp_rx``, 2 spare
       (tied off at the top)
   * - ``s_event_valid``, ``s_event_ready``, ``s_event_type``,
       ``s_event_source``
     - in, out, in, in
     - 1, 1, ``BSR_EVENT_TYPE_W``, ``BSR_EVENT_SOURCE_W``
     - asynchronous events of other units, written to EQ 0
   * - ``s_srq_limit_valid``, ``s_srq_limit_ready``, ``s_srq_limit_srqn``
     - in, out, in
     - 1, 1, ``BSR_SRQN_W``
     - SRQ limit events of ``bsr_resp_rx``, written to EQ 0 as type 4
   * - ``s_qperr_valid``, ``s_qperr_ready``, ``s_qperr_qpn``
     - in, out, in
     - 1, 1, 16
     - a QP has failed
   * - ``m_qperr_valid``, ``m_qperr_ready``, ``m_qperr_qpn``
     - out, in, out
     - 1, 1, 16
     - request to the cache to move the QP to ERR
   * - ``s_flush_valid``, ``s_flush_ready``, ``s_flush_qpn``,
       ``s_flush_sq_idx``
     - in, out, in, in
     - 1, 1, 16, 16
     - SQ flush hand-off from ``bsr_req_comp``: QPN and the first SQ index
       without a record
   * - ``m_local_valid``, ``m_local_ready``, ``m_local_data``
     - out, in, out
     - 1, 1, ``BSR_LI_W``
     - cache local input 4, carrying ``BSR_LK_FLUSH`` items
   * - ``s_range_valid``, ``s_range_ready``, ``s_range_data``
     - in, out, in
     - 1, 1, ``BSR_FR_W``
     - SQ flush ranges from ``bsr_req_tx`` (``BSR_FR_*`` fields)
   * - ``s_perr_valid``, ``s_perr_ready``, ``s_perr_slot``, ``s_perr_seq``
     - in, out, in, in
     - 1, 1, ``BSR_SLOT_W``, 16
     - placement write error of ``bsr_resp_rd``; the top gates that unit's
       write error input with ready, so an error waits rather than being
       lost
   * - ``s_cqreq_*``, ``m_pin_*``
     -
     -
     - items routed back and pin release (not used, tied off)
   * - ``m_rd_req_*``, ``s_rd_*``
     -
     -
     - SQ and RQ flush WQE reads, host read client 7, tag 0 for the SQ
       engine and 1 for the RQ engine. ``s_rd_err`` is ``m_rd_beat_err`` of
       ``bsr_dma``, set only on a beat that returned with an error
   * - ``m_wr_req_*``
     - out
     -
     - host write client 3: inline data, never a receive-ring source
   * - ``s_wr_next_seq``, ``s_wr_done_seq``
     - in
     - 16, 16
     - write numbers of ``bsr_dma``, whose difference is the host write
       queue level
   * - ``s_wr_err_valid``, ``s_wr_err_ready``, ``s_wr_err_seq``,
       ``s_wr_err_tag``
     - in, out, in, in
     - 1, 1, ``BSR_WSEQ_W``, ``BSR_DMA_TAG_W``
     - write errors of client 3
   * - ``m_msix_rd_index``, ``s_msix_rd_data``
     - out, in
     - ``BSR_VEC_W``, ``BSR_MSIX_ENTRY_W``
     - MSI-X table read port of ``bsr_csr``, data one cycle after the index
   * - ``s_msix_mask``, ``m_msix_pending``
     - in, out
     - ``BSR_NUM_VEC`` each
     - mask bits of the MSI-X table, and the pending bits that
       ``bsr_csr`` shows as the Pending Bit Array
   * - ``stat_cqe``, ``stat_eqe``, ``stat_msix``
     - out
     - 1 each
     - one pulse per CQE, EQE and MSI-X write issued
   * - ``stat_cqe_drop``, ``stat_eqe_drop``
     - out
     - 1 each
     - one pulse per CQE or event dropped

The parameter below is the only one of the unit.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``PAIR_LEVEL``
     - 128
     - host write queue level at and above which CQEs are held for a partner

Completion requests
-------------------

Each source has a queue of four flop entries kept in arrival order. The
requester (source 0) and the responder (source 1) send requests that wait for
write numbers, so their queues spill into a ``bsr_fifo_ram`` queue of 512
entries behind the four flops. A full host write window then fills these
queues instead of stalling the two units. A request goes straight to the
flops while the RAM queue is empty, which keeps the latency of a light load,
and into the RAM queue otherwise, which drains into the flops in order.
Besides the three ports there are two sources inside the unit, the SQ flush
engine (source 3) and the RQ flush engine (source 4). Their requests never
wait, and they and the spare port keep only the four flops. The flush hand-off
and the drain tests below look at the queue counts, because the RAM queue
holds entries before the flops see them. A queue's head may go once it
needs no wait, or once ``s_wr_done_seq`` is after
its ``BSR_CR_WAIT_SEQ`` in 16-bit modular order, so the data it reports is in
host memory. A round-robin pick then chooses among the heads that may go, so a
head that waits holds back only its own source. The CQEs of one QP's SQ come
from the requester and then from the flush engine, and they keep their order
because of the hand-off rule under Flush below. The unit registers
``s_wr_done_seq`` at its input, so a head, an interrupt or an EQ write that
waits for a write number goes one cycle after the done number passes it.

A receive flush range at the head of source 1 goes to a queue of four
ranges in front of the RQ flush engine, and it may go only while that queue
has room. The pick holds a head until it is taken, so a range that won it
with the queue full would block the engine's own requests behind it.

CQ table
--------

Each CQ has a configuration word (ring base, log2 size, EQN, valid, EQ
reporting enabled) and a state word (producer index, consumer index, armed for
any completion, armed for a solicited completion, error). Only table writes
change the configuration words, so they are held in a single-port RAM of 4,096
words. Every item reads and may write its CQ's state, so the state words are
held in a 1R1W RAM of 4,096 words. A known bit per CQ records that the CQ was
written since reset, so reset needs no sweep of the RAMs. The known bits are
held 64 to a word in a 1R1W RAM of 64 words, which is read with the CQ's
words. A table write sets its bit by a read-modify-write of the word, and the
last word written replaces the read when the item ahead wrote the same word. A
flop per word marks the words written since reset, and a word without it reads
as zero.

Completion requests, CQ doorbells, CQ table writes and CQ write errors all
pass one pipeline, which is the only writer of both RAMs. The stage after
the read decides and writes the state back in the same cycle. The state RAM
returns the old word when the item ahead writes the same CQ in the read
cycle, so the last written CQ and state are kept in registers and replace
the read on a match. Several QPs that complete to one CQ in consecutive
cycles therefore each get their own entry.

A table write writes its configuration word in the cycle in which the
pipeline takes it, in place of a read. No other item is taken in that cycle,
so the single port never has to choose between a read and a write, and no
item waits. The write is complete before the next item reads, so the
configuration needs no bypass. Items taken before the table write see the
old configuration and items taken after it see the new one, as they did
when the configuration had its own write port.

For a completion request the pipeline does this:

- A CQ that is not valid or is in error drops the CQE and pulses
  ``stat_cqe_drop``.
- A CQ whose producer index less its consumer index equals its size drops
  the CQE, enters error and raises a CQ-error event on its own EQ.
- Otherwise entry ``p`` (the producer index) is written at
  ``BASE + (p mod 2^LOG)*32`` with the owner bit set to the complement of bit
  ``LOG`` of ``p``, and the producer index is incremented. ``LOG`` must be at
  most 15, because the indexes are 16 bits wide.
- When the CQ has EQ reporting enabled and is armed for any completion, or
  for a solicited one and the request's solicited flag is set, both arm bits
  are cleared and a completion event follows the CQE.

A doorbell sets the consumer index and adds its arm bits. Arming takes effect
for the next CQE written, whether or not older entries are still unread. A
table write resets the state of that CQ. A doorbell uses one pipeline slot,
so software that rings once per entry halves the CQE rate of the engine.

Merged CQE writes
-----------------

Built CQEs wait in an eight-entry queue, and ``bsr_cq_merge`` turns them into
host writes. While the merge register is empty, the queue head goes straight
to the write register of ``bsr_cq``, and a CQE that finds the write register
free costs no extra cycle. A head that the write register cannot take is
loaded into the merge register. In each later cycle in which the write
register is still busy, the merge register takes the next queue head as well,
as long as all of these hold:

- the head is for the same CQ,
- its address is the held write's last entry plus 32 bytes, inside the same
  beat,
- no CQE in the held write raised a completion event.

A write thus covers beat positions ``j`` to ``j+n-1`` of one inline beat, with
``j+n`` at most 2 in the 200G build and at most 4 in the 400G build. The test
is on addresses, not on producer indexes. Ring wrap and a one-entry ring never
give adjacent addresses, and when a table write moves the ring between two
CQEs, each entry still goes to the address it was built for. A CQE that raises
an event ends its write. A write therefore carries at most one event, and its
EQE waits for that write. The merge register never holds a CQE that the write
register could take.

Every CQE entered the CQ pipeline only after its write number was done, so a
merged write never holds a CQE whose data is not yet in host memory. The
write register takes the write's length (32 bytes per entry) from the merge
register and records the CQN for the error lookup, and a failed merged write
puts its CQ in error once. ``stat_cqe`` pulses once per CQE as it enters the
queue, and ``CQE`` still counts entries.

Without pairing, pairs form only while the write register is held and
consecutive queue entries belong to one CQ. CQEs of many CQs in turn, such as
one send CQ per QP, are then written one per write. The pairing stage below
covers that case.

CQE pairing
~~~~~~~~~~~

``bsr_cq_pair`` sits between the CQE queue and the merge. It holds a CQE that
starts a 64-byte block until the next CQE of its CQ arrives, while the host
write queue is deep, and the merge takes single CQEs and pairs alike. The unit
registers ``s_wr_next_seq - s_wr_done_seq`` as the queue level and compares it
with ``PAIR_LEVEL`` a cycle later, so ``bsr_dma`` needs no new port. The level
counts every client's writes, because the write numbers are shared.

Every CQ pipeline item that writes no CQE (a doorbell, a table write, a write
error, a dropped CQE) sends a release mark with its CQN down the pipeline
stages and through the CQE queue. The mark therefore reaches the pairing stage
behind every CQE built before the item, and any CQE its CQ holds leaves alone.
The ring stage also marks a CQE in the last slot of its ring as not pairable,
since the next entry wraps to the ring base. A CQE that reaches a held CQE of
its CQ is therefore always its partner, at the held address plus 32, and the
checker bound to ``bsr_cq_pair`` asserts it.

While pairing is off and nothing is held or in flight, the CQE queue head
goes straight to the merge, and a CQE offered that way stays offered until it
is taken, even if pairing turns on meanwhile. Otherwise the stage has three
steps:

1. The take step chooses the oldest hold when it is due, and otherwise the
   CQE queue head. It reads the held bits, 64 CQs to a word in a 1R1W RAM of
   64 words with a valid flop per word, as the CQ known bits are read.
2. The decide step pairs a CQE with its held partner, holds a CQE, passes a
   CQE alone, or lets a release take the held CQE. A hold writes the CQE and
   its half-beat address into the hold table, a pair or release reads it, and
   the held bit is flipped in the word. The last written word replaces the
   read on a word match.
3. The output step builds the write from the hold table word and the item,
   into a four-entry queue towards the merge.

The hold table is a single-port RAM of 4,096 words of 314 bits (the CQE and
address bits 63:6). Every item makes at most one access to it, because the
held bit, not the table, decides what the item does. The take step admits an
item only while the output queue has room for it and the two items in flight,
so the stage never stalls inside.

Holds are also queued in the order they began, CQN and a 16-bit cycle stamp
in a ``bsr_fifo_ram`` of 1,024 entries. The head is due once it is 2,048
cycles old, or at once while the level is below ``PAIR_LEVEL``. A due head
takes a slot of the take step and releases whatever its CQ holds. An entry
whose CQE already left with its partner stays in the queue, and at the head
it releases the CQ's newer hold early, never late, so the table needs no hold
tags. No step searches the table. While the order queue is full, CQEs are not
held.

Events and EQs
--------------

EQ configuration and state (64 EQs) are held in flops and updated in one
cycle, so an EQ needs no bypass. Events come from three places:

.. list-table::
   :header-rows: 1

   * - event
     - EQ
     - when
   * - completion (type 0, source CQN)
     - the CQ's EQ
     - once the CQE's write number is done
   * - CQ error (type 2, source CQN) of a full CQ
     - the CQ's EQ
     - at once
   * - CQ error (type 2, source CQN) of a failed CQE write
     - EQ 0
     - once the error is taken
   * - EQ error (type 6, source EQN) of a failed EQE write
     - EQ 0
     - once the error is taken
   * - QP fatal (type 1, source QPN) from ``s_qperr``
     - EQ 0
     - at once
   * - SRQ last WQE reached (type 3, source QPN) of a flushed QP on an SRQ
     - EQ 0
     - once the flush CQE of its bound WQE has left the wait queue
   * - ``s_event_*`` of other units, such as context write-back errors
     - EQ 0
     - at once
   * - SRQ limit (type 4, source SRQN) from ``s_srq_limit``
     - EQ 0
     - at once

A completion event waits for its CQE's write number in a ``bsr_fifo_ram``
queue of 512 entries,
and a round-robin pick chooses among that queue's head, CQ errors and the
EQ 0 events. The EQ 0 events are offered one at a time in a fixed order: EQ
error, QP fatal, ``s_event``, SRQ last WQE, SRQ limit. While a limit event
waits, the responder holds up to two of them and leaves the SRQ of any
further one armed (see ``doc/design/resp_rx.rst``). The two SRQ events come
from different units, so a last-WQE event and a limit event of one SRQ can
reach EQ 0 in either order.

An event for an EQ that is not valid or is in error is dropped.
An event that finds its EQ full puts the EQ in error and is dropped, with no
further event. Otherwise the EQE is written at ``BASE + (p mod 2^LOG)*16``
with the owner bit rule of CQEs.

When the EQ is armed and MSI-X is enabled, the EQ is disarmed and an MSI-X
message follows the EQE once the EQE's write number is done. The engine
reads the vector from the register block and writes its 32-bit data to its
address. Messages are sent one at a time, and each waits for its EQE write in a
``bsr_fifo_ram`` queue of 512 entries.

The engine holds the 64 pending bits of the MSI-X Pending Bit Array in
flops. A message whose entry is read with the mask bit set is not sent and
sets the vector's pending bit, so several masked messages of one vector
leave one bit. The unit keeps a registered copy of the 64 mask bits of
``bsr_csr``. A pending bit whose copied mask is clear goes ahead of the
message queue for the next entry read, the lowest vector first. The engine
reads the entry again and sends the message with the address and data of
that read, or leaves the bit set if the mask bit is set again by then. The copy lags the table by a cycle, which costs at most one
wasted read. Every message clears the pending bit of its vector when the
write register takes it, and reset clears every bit. A pending bit always
reports an EQE that is already written, so the messages still follow their
EQE writes.

``make synth-units UNITS=bsr_cq BUILD=200g`` gave a worst slack of −40 ps
with 110 RAM macros on the RTL with the wait queues and the pairing stage
(``doc/synthesis.rst``, section Completion waits and CQE pairing). The worst
path runs from a wait queue read pointer of ``u_in`` to the ``s_qperr_ready``
output, timed against 600 ps of port delay, and the worst path between
registers has 84 ps.

Writes and write errors
-----------------------

CQEs, EQEs and MSI-X messages share one write register, and MSI-X goes
first, then EQEs, then CQEs. At each write's handshake the engine records
its kind and CQN or EQN under the write number's low ten bits, in a 1R1W
RAM of 1,024 records, so a window of up to 1,024 outstanding writes in
``bsr_dma`` is covered. A write
error looks the record up. A failed CQE write puts the CQ in error, a failed
EQE write puts the EQ in error, and each raises its event on EQ 0. A failed
MSI-X write is taken and ignored.

A QP error raises its event and sends ``m_qperr`` once, so the cache can move
the QP to ERR through its command path.

Responder errors
----------------

The request that leaves the wait queues is checked before it enters the CQ
pipeline. A request of input 1 whose status is not success writes its CQE as
usual and also queues its QPN as a QP error, which raises the QP fatal event
and sends ``m_qperr``. A request of input 1 with ``BSR_CR_FLAG_NO_CQE`` set
reports the QP error only. The QP error queue holds four QPNs and is shared
with ``s_qperr``, and a responder error that finds it full holds the head of
the wait queues.

A failed placement write does not reach ``bsr_resp_rx``, so ``bsr_resp_rd``
reports the slot and write number of every placement error it takes on
``s_perr``. The engine keeps eight entries, one per slot, each with the
first and the last failed write number of the slot. A second error of a slot
updates the last number. While no entry is free, ``s_perr_ready`` is low and
the error waits in ``bsr_dma``, so no error is lost. The done number passes a
failed write only after its error was taken, so the entry is always in place
before the request that covers it can leave.

A responder request that waits on a write number, carries the slot in
``BSR_CR_SLOT`` and waits for a number at or after the entry's first one is
marked: its status becomes ``BSR_ST_LOC_QP_OP_ERR`` and the QP error follows.
A request with flag bit 7 and status success, which ``bsr_resp_rx`` sends at
the end of every RDMA Write without Immediate that carries data, writes
nothing unless it is marked. The entry is freed when the marked request
also covers the last failed number. Otherwise the first number moves past
the request's own, and the slot's next request that covers a later write is
marked too. A fill of the slot and a receive flush range of the slot free
the entry.

Flush
-----

The SQ ring belongs to ``bsr_req_tx``, so the flush goes through it and
every field the engine uses comes from that unit's copy of the context.

1. ``bsr_req_comp`` flushes its in-flight records and then hands over the QPN
   and the first SQ index without a record on ``s_flush``. The hand-off is
   taken only while the requester wait queue is empty, so every CQE that
   ``bsr_req_comp`` sent ahead of it has already entered the CQ pipeline.
2. The engine sends the index as a ``BSR_LK_FLUSH`` item on cache input 4.
   The cache routes it to ``bsr_req_tx`` with a pin, which that unit releases.
3. ``bsr_req_tx`` sets the flushed bit of its slice (bit 177) and, when the
   index differs from the producer index, sends a range on ``s_range``: QPN,
   send CQN, SQ base, SQ log size, first index and end index (the producer
   index). An SQ doorbell for a QP in ERR whose flushed bit is set sends the
   range from the old producer index to the new one. A doorbell before the
   hand-off only moves the producer index, and the first range covers it.
4. ``bsr_cq_flush`` takes one range at a time. It reads the WQEs from the
   ring in bursts of up to eight, cut at the ring end and at 4 KB, with one
   read outstanding. Each WQE becomes a completion request on the fourth
   source with status ``BSR_ST_WR_FLUSH_ERR``, the WQE's ``WR_ID``, length
   and CQE opcode, and its 16-bit index. A beat that returns with an error
   gives its WQEs a ``WR_ID``, length and opcode of zero. The next range is
   taken once the records of the last one have left.

The engine has eight places for records, one read beat each, and a read is
sized to the free places. With one read at a time the flush rate is at most
eight WQEs per host read latency.

RQ flush
~~~~~~~~

``bsr_resp_rx`` owns the RQ indexes, so it sends each receive flush range in
its own request stream on input 1, marked with ``BSR_CR_FLAG_RANGE`` and laid
out in ``BSR_RR_*`` fields. Every receive completion of the QP that it sent
earlier has left the wait queue before the range does. The range goes
through its queue to a second ``bsr_cq_flush`` built for 32-byte receive
WQEs, and any placement error entry of its slot ends.

1. When the bound flag is set, the engine first sends one request for the
   WQE bound to the message in progress, with the ``WR_ID`` and index that
   the range carries.
2. It then reads the range from the RQ ring as the SQ engine does, in
   bursts of up to eight WQEs cut at the ring end and at 4 KB. Each WQE
   becomes a request with status ``BSR_ST_WR_FLUSH_ERR``, ``OPCODE`` 128,
   ``BYTE_LEN`` zero and the WQE's ``WR_ID`` and index. A WQE of a failed
   read gets a ``WR_ID`` of zero.
3. For a QP on an SRQ the range is empty. Once the engine's requests have
   left the wait queue, it raises the SRQ last-WQE event on EQ 0.

The two engines share read client 7. The SQ engine wins when both ask, and a
request that waits keeps the port until it is taken.

The drain of a QP moved to RESET is not built (see the known issues).

RAM accesses per item
---------------------

.. list-table::
   :header-rows: 1

   * - RAM
     - accesses
   * - CQ configuration (single port)
     - one read per completion request, doorbell and write error; one write,
       in place of the read, per CQ table write
   * - CQ state (1R1W)
     - one read and at most one write per item
   * - CQ known bits (1R1W, flops)
     - one read per item; one write per CQ table write
   * - completion request queues of sources 0 and 1 (``bsr_fifo_ram``,
       512 x 231 bits each)
     - one write and one read per request that finds the flop entries full
   * - completion event and MSI-X queues (``bsr_fifo_ram``, 512 words each)
     - one write per event or message; one read each
   * - held bits (1R1W, flops, 64 x 64 bits)
     - one read per pairing item; one write per hold, pair or release
   * - hold table (single port, 4,096 x 314 bits)
     - one write per hold or one read per pair or release, never both
   * - hold order (``bsr_fifo_ram``, 1,024 x 28 bits)
     - one write per hold; one read per due head
   * - write owner record (1R1W, 1,024 words)
     - one write per host write; one read per write error
   * - flush records (FIFO, flops, one per engine)
     - one write per flush read beat; one read per beat's last CQE
   * - receive flush ranges (FIFO, flops, 4 x 211 bits)
     - one write per range; one read per range taken by the RQ engine

Verification
------------

``dv/unit/cq/tb_bsr_cq.sv`` models the rings, the host write numbers and the
MSI-X table from the interface specification. It checks every CQE and EQE
against its expected bytes and slot, the owner bit over several passes of
four-entry rings, per-source per-QP order, 600 back-to-back CQEs from two
sources and many QPs to one CQ, CQEs that wait for write numbers while other
sources continue, a full CQ with its drops, error and event, the CQE, EQE and
MSI-X chain with each write issued only after the one before it completed,
solicited arming, a masked vector, a failed CQE write with the CQ error and
its event on EQ 0, and events and QP errors on EQ 0. It also checks that
responder requests with an error status write their CQE (or none with the
no-CQE flag) and raise the QP error, that a placement error marks only the
completion of its own slot that covers its write number, the flush ranges
(ring wrap, 16-bit index wrap, a 4 KB crossing, an empty range, a range
longer than one burst) against a host read model, a failed flush read, the
flush hand-off held behind waiting requester completions, and a full EQ
that drops its events and enters error. A table write moves a CQ to a new
ring while 48 completion requests to that CQ stream through the pipeline,
and a table write of another CQ follows it. The test checks that every CQE
taken before the move goes to the old ring, that the rest start at entry 0
of the new ring, and that at least one request was taken in the cycle right
after the write of its own CQ. For SRQ limit events it checks the
type and SRQN on EQ 0, that they wait behind ``s_event``, that a limit
event and a last-WQE event of one SRQ offered close together both arrive
(each kind in its own order, the two kinds in either order), and that a
limit event for EQ 0 in error is dropped and counted. For the RQ engine it checks ranges
with and without a bound WQE, a wrap, a 4 KB crossing, an empty range, SRQ
ranges with their events, a failed read, and that a range leaves after a
responder completion of its QP that waits ahead of it. For placement errors
it checks that ready drops with eight slots taken, that a ninth error waits
and is then taken, and that two errors of one slot mark the two requests that
cover them and not the next. It runs on both builds. The checker bound to
``bsr_cq_flush`` asserts that every read holds until taken, covers whole
WQEs, is at most 512 bytes and stays inside one 4 KB page, that every request
it sends has the flush status and holds until taken, and that the RQ engine
sends only receive completions with a ``BYTE_LEN`` of zero.

The merge checks of the same testbench run on both builds. At light load
every CQE is written alone, 6 cycles after its request is taken, as without
the merge, the RAM wait queues and the pairing stage. With the write port held, a write starts at every beat position and
ends at the beat end (groups of 1 to 4 at 400G), alternating CQs never share a
write, an event CQE ends its write, ring wrap and an odd first position stay
inside the ring and the beat, and a failed merged write of two entries puts its
CQ in error once. The reference splits every CQ write into its entries and
checks each one for its slot, owner bit, content, order and write wait.
``cq_merge_200g`` and ``cq_merge_400g`` run the same checks from random
register values in ``bsr_cq_merge`` and ``bsr_cq_ring``. The checker bound to
``bsr_cq_merge`` asserts that every write is whole entries inside one beat,
that no entry joins a write that raised an event or is leaving, and that a
held write keeps its address.

``cq_msix_pending_200g`` and ``cq_msix_pending_400g`` (``+check=msix_pending``,
the first from random register values in ``bsr_cq_eq``) check the pending
bits. Two masked messages of vector 9 send nothing and leave bit 9 alone
set, and a message of vector 3 passes meanwhile. The test then writes new
address and data into entry 9 and clears its mask. Exactly one message must
follow within 3,000 cycles, with the new address and data, and the bit must
clear. A mask and unmask with no bit set sends nothing, an unmasked vector
sends at once, and a pending bit survives an unmask of one cycle. Every row
checks that reset clears the pending bits.

The testbench runs the pairing checks alone with ``+check=pair``
(``cq_pair_200g`` from random register values in ``bsr_cq_pair``, and
``cq_pair_400g``). Writes of other clients with a latency of 300 to 340
cycles keep the host write queue above ``PAIR_LEVEL``. The checks are that a
CQE in the first half of a block waits and leaves with its partner in one
64-byte write, and that a held CQE leaves alone within 24 cycles of the level
falling below the threshold, of a consumer doorbell, of an arming doorbell and
of a table write that moves the ring (to the old ring, with the next CQE held
again in the new ring). After the arm, the next CQE raises the event and the
released one does not. A CQE without a partner leaves after the longest hold,
which the test prints and checks between 2,048 and 2,072 cycles with the level
above the threshold throughout. Random traffic on three CQs under load then
checks order and content with the reference. The reference applies arms in
the order the CQ pipeline decides its items, because a held CQE is written
after doorbells that were taken behind it.

``cq_wait_fill_200g`` (``+check=wait_fill``) holds one write for 4,000 cycles
and sends 450 receive completions that wait for it. It checks that the
responder queue takes all of them in at most 600 cycles with at least 440 in
its RAM queue and writes none early, that 40 requester completions pass
meanwhile, and that all 450 are written once the write completes. The checker
bound to ``bsr_cq_pair`` asserts that a hold starts only under load, in a first
half and without an event, that a pair's second CQE is at the held address
plus 32, that the output queue is never overrun, and that its writes hold
until taken.
