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
``bsr_resp_rx_fetch``       receive WQE reads on host read client 3
``bsr_resp_rx_place``       memory checks, placement writes, completions, releases
=========================== ==============================================================

State pipeline
--------------

One event enters per cycle. Events are, in priority order: a replayed parked item, a receive
WQE arrival, an SRQ table write, an SRQ doorbell and a new item from the cache. A new item is
admitted only while the park buffer has room for every event in flight. No stage after the
first ever stalls, because an event is admitted only when the job and fetch queues have room
for the three events that can be in flight.

======= ==============================================================================
stage   work
======= ==============================================================================
S0      choose the event, read the context RAM by slot
S1      bypass the last write, read the SRQ RAM by the context's SRQ number
S2      bypass the SRQ write of the previous cycle, execute, write both RAMs
======= ==============================================================================

The context RAM is a 1R1W array of 1,024 words of 723 bits. Each word holds the 48-byte
responder slice, a 128-bit copy of the configuration fields taken at fill (RQ base and size,
SRQ number and flag, minimum RNR timer, PD, access, receive CQN, PMTU), and a one-entry
receive WQE window with its QPN. The SRQ RAM is a 1R1W array of 1,024 words of 337 bits keyed
by SRQ number. Every event reads each RAM once and writes each at most once.

Two items of one slot in consecutive cycles see each other's result through the context
bypass (the write of the previous cycle at S1, the write of the same cycle at the S1 to S2
transfer). Two QPs that share an SRQ and arrive in consecutive cycles see each other's bind
through the SRQ bypass, so one SRQ WQE is never bound twice.

A fill waits for an empty pipeline and writes the slice, the configuration copy and a cleared
window in one cycle. A writeback waits for an empty pipeline, reads the slot and returns the
low 384 bits of the word.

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
receive WQE of the QP's RQ, or of its SRQ when the SRQ flag is set. The bind takes the WQE from
the on-chip window, advances the consumer index and, when a further WQE is posted, requests
it at once. So a QP that keeps its RQ stocked normally finds its next WQE on chip.

When the queue is empty the packet draws an RNR NAK with the QP's minimum RNR timer, EPSN does
not move and NAKS is set. When a WQE is posted but not yet on chip, the item is parked, the
fetch is requested if none is pending, and a wait is opened in the cache
(``m_xwait_open_*``).

Park and replay
---------------

The park module holds eight waits of sixteen items each. A wait is keyed by the slot of its
QP and by what it waits for (the QP's window or an SRQ). While a wait is open, every later
item of that slot is parked behind it in lookup order, including items that passed lookup
before the cache opened its own entry. A WQE arrival wakes every wait on its key, and the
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

Errors
------

=========================================== ================= ===============================
fault                                       NAK               completion
=========================================== ================= ===============================
opcode sequence or packet size              invalid request   error CQE if a Send is bound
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

Not built yet
-------------

Read and Atomic requests are validated, advance EPSN (a Read by its response count) and, for
a Read, the MSN, and are queued to ``bsr_resp_rd``, which does not execute them yet. Send
with Invalidate is treated as a plain Send. The SRQ limit event is not raised. Rewriting an
SRQ table entry while a fetch for it is pending is not supported.
