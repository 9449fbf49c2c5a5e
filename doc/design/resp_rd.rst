Responder responses
===================

``bsr_resp_rd`` answers every request that ``bsr_resp_rx`` has checked. It coalesces ACKs per
QP, holds every response until the placement writes it covers are complete, executes RDMA Reads
and Atomics, writes the per-QP response ring in host memory and replays duplicate Reads and
Atomics from it. All of a QP's responses leave in PSN order.

The unit is split into the modules below.

======================== ===================================================================
module                   contents
======================== ===================================================================
``bsr_resp_rd``          slice pipeline: event choice, stage registers, slice and
                         configuration RAMs, write errors, fence queue, wiring
``bsr_resp_rd_exec``     execute stage: ACK snapshots, per-QP queue state, IRD check and
                         the job pool requests of an event
``bsr_resp_rd_out``      ACK descriptor, pin and QP error queues, NAK statistics
``bsr_slice_port``       slice fill and writeback handshakes (shared)
``bsr_resp_rd_serve``    wiring of the job pool, the packet queue and the atomic unit
``bsr_resp_rd_jobs``     job pool, per-QP job order, round-robin packet issue, response-ring
                         entries of new Reads and Atomics
``bsr_resp_rd_pay``      packet queue, translation requests, output to ``bsr_tx_encap`` and
                         its done pulses
``bsr_resp_rd_read``     payload read requests, read tags and the response payload buffer
``bsr_resp_rd_atomic``   atomic address table and execution, response-ring writes and the
                         duplicate searches (host clients 4 and 6)
======================== ===================================================================

Ports
-----

Vectors of the host ports are those of one ``bsr_dma`` client. ``BUF_BEAT_W`` is
``BSR_BUF_AW - BSR_BEAT_LOG2``.

=============================== ===== ===================== ===================================
port                            dir   width                 meaning
=============================== ===== ===================== ===================================
``cfg_ack_coalesce``            in    8                     ``ACK_COALESCE`` register
``cfg_resp_base``               in    64                    ``RESP_BASE`` register
``s_rsp_*``                     in    see below             responses and jobs from
                                                            ``bsr_resp_rx``, in PSN order per QP
``s_wnote_*``                   in    1, 16, 10, 24, 24     number, slot, request PSN and the
                                                            MSN before the request of every
                                                            placement write
``s_wr_done_seq``               in    16                    done number of ``bsr_dma``
``s_wr_next_seq``               in    16                    number of the next write
``s_wr_err_*``                  in    1, 16, 8              placement write errors (client 1)
``s_fill_*``, ``s_wb_*``        in    as every slice owner  slice fill and writeback
``m_mchk_*``, ``s_mres_*``      out   as a ``bsr_mpt`` port responder translation requests,
                                                            tag bit 7 set
``m_pay_rd_req_*``              out   64, 13, 8             payload reads (client 5)
``m_ring_rd_req_*``             out   64, 13, 8             response-ring and atomic reads
                                                            (client 6)
``s_pay_rd_valid``,             in    1, 1                  read beats of clients 5 and 6
``s_ring_rd_valid``
``s_rd_data``, ``s_rd_tag``,    in    ``DATA_W``, 8, 1, 1   shared read beat bus
``s_rd_last``, ``s_rd_err``
``m_wr_req_*``                  out   64, 13, ``DATA_W``,   response-ring entries and atomic
                                      8                     results, inline data (client 4)
``s_ring_wr_err_*``             in    1, 16, 8              write errors of client 4
``m_td_*``                      out   ``BSR_TD_W``          descriptors to ``bsr_tx_encap``
``s_txbuf_rd_valid``,           in    1, ``BUF_BEAT_W``     payload buffer read by
``s_txbuf_rd_addr``                                         ``bsr_tx_encap``
``m_txbuf_rd_data``             out   ``DATA_W``            buffer data, two cycles after the
                                                            read
``s_td_done``                   in    1                     one pulse per descriptor sent
``m_pin_*``                     out   1, 10                 pin release
``m_perr_*``                    out   1, 10, 16             slot and write number of a placement
                                                            write error, one pulse when it is
                                                            taken, to ``bsr_cq``
``m_qperr_*``                   out   1, 16                 QP to move to ERR
``stat_*``                      out   1 each                NAK statistics
=============================== ===== ===================== ===================================

``s_rsp_kind`` (``BSR_RK_*``) says what an entry of ``s_rsp_*`` is.

========= ===== ===========================================================================
kind      value fields used
========= ===== ===========================================================================
ACK       0     PSN, MSN, AckReq (``s_rsp_ack_now``), write number
NAK       1     PSN, MSN, syndrome, write number
JOB       2     a new Read or Atomic: opcode, PSN, MSN after the request, RETH or AtomicETH
                fields (VA, R_Key, DMA length or 8, swap or add, compare), write number
DUP       3     a duplicate Read or Atomic with its own RETH or AtomicETH
========= ===== ===========================================================================

Every entry carries the pin of its item, as before.

Slice pipeline
--------------

One event enters per cycle, in this priority: a write error, a fenced snapshot whose writes are
complete, a job end from ``bsr_resp_rd_jobs``, and an entry of ``s_rsp_*``. A quiet fence (see
ACK snapshots) gives way to an entry of ``s_rsp_*`` for up to 15 cycles and then takes its turn,
because it sends nothing and the receive side stalls while its entry waits. Each event reads the
slot's word at S0, takes the bypass of the last write at S1, and executes and writes back at S2.
The word is 256 bits. The low 192 bits are the slice that is filled and written back, and the
top 64 bits hold queue state, which a fill clears and a writeback drops. An event is admitted
only while the descriptor, pin, job and QP error queues have room for every event in flight, and
a job or duplicate only while the job pool has a free entry for every event in flight. An ACK or
NAK entry needs no pool entry, so it is admitted while the pool is full.

ACK snapshots
-------------

Each QP holds two snapshots in its slice.

=============== =========== ==========================================================
bits            field       meaning
=============== =========== ==========================================================
0               F_VALID     fenced snapshot present
1               F_NAK       fenced snapshot is a NAK
9:2             F_SYN       its syndrome
33:10           F_PSN       its PSN
57:34           F_MSN       its MSN
73:58           F_SEQ       last write number it covers
74              L_VALID     latest snapshot present
75              L_ELIG      latest snapshot may be fenced
76              L_NAK       latest snapshot is a NAK
84:77           L_SYN       its syndrome
108:85          L_PSN       its PSN
132:109         L_MSN       its MSN
148:133         L_SEQ       last write number it covers
156:149         L_COUNT     ACKs merged into it
157             PIN_HELD    the slice keeps one pin on the slot
158             ERR         a placement write of this QP failed
174:159         ERR_SEQ     number of the oldest failed write
179:175         RING_IDX    response-ring entry that the next new Read or Atomic writes, with
                            the lap bit on top
180             F_QUIET     the fenced entry only holds the pin and sends nothing
191:181         reserved    zero
=============== =========== ==========================================================

The queue state above the slice:

=============== =========== ==========================================================
bits            field       meaning
=============== =========== ==========================================================
196:192         JOBS        jobs queued and not yet ended, duplicates included
201:197         NEW         new Reads and Atomics among them (the IRD count)
206:202         TAIL        pool index of the newest job
207             STOP        a fatal NAK was queued, later requests are dropped
231:208         ERR_PSN     PSN of the request of the oldest failed write
255:232         ERR_MSN     MSN before that request
=============== =========== ==========================================================

A response replaces the latest snapshot. An ACK becomes eligible when its packet asked for an
acknowledgement (AckReq set or a duplicate) or when ``cfg_ack_coalesce`` ACKs have been merged
(0 and 1 make every ACK eligible). A NAK is always eligible. A duplicate's ACK never replaces a
NAK at a higher PSN. An eligible latest snapshot is fenced at once when no fenced snapshot is
present and JOBS is zero.

The syndrome field of an ACK entry is ignored. An ACK leaves with syndrome ACK and the invalid
credit code (``BSR_CREDIT_INVALID``), and a NAK with the syndrome of its entry. Either carries
the MSN of its entry.

A fenced snapshot enters a queue of slot, write number and a quiet flag. The queue has one place
per slot (``NUM_SLOTS``), and a slot has exactly one entry, in the queue or between its leave and
the execute stage, while ``F_VALID`` is set, so the queue never fills. The head leaves when the
write done number has passed its write number. When its write number equals ``F_SEQ``, the
descriptor is sent from the slice, and the latest snapshot is then fenced, whether it is
eligible or not, if JOBS is zero. A leave with another write number is queued again (see
below). So under a steady stream an ACK leaves about once per write latency, and every NAK, RNR
included, waits for the writes of every request below it.

A latest snapshot that is not eligible, with no fenced snapshot and no job ahead of it, is
fenced quietly. The queue entry takes ``L_SEQ``, ``F_VALID`` and ``F_QUIET`` are set, and the
snapshot itself stays in the latest fields. A quiet leave sends nothing. The latest snapshot is
then fenced if it is eligible, fenced quietly again if it has merged a later write, and
otherwise left alone. So a slot is pinned until the writes of every ACK it holds are done, and a
snapshot that only waits for more ACKs holds no pin. A QP moved to ERR after a Send First without
AckReq therefore leaves no pin behind.

A quiet fence holds back nothing but the pin. A latest snapshot that becomes eligible while one
is present is fenced at once in its place, exactly as if no fence were present, and takes over
the quiet fence's queue entry instead of a new one. When that entry leaves with a write number
other than the new ``F_SEQ``, nothing is sent, and the entry is queued again at the tail with
``F_SEQ`` and without the quiet flag. Every entry ahead of it then covers a write that was issued
before the quiet entry left, so the replacing ACK leaves at most one write latency after the
writes of the quiet fence are done, plus one cycle for each entry ahead of it. A NAK that
replaces a quiet fence waits in the same way, and so do the jobs held behind it. No job is held
behind a quiet fence. Every job already waits for the writes below it by its own wait number (see
Job pool and read execution), so a Read still reads its data after every earlier placement write
of the QP, and an Atomic or a duplicate after every write issued before its release.

Placement write errors
----------------------

The write number table keeps the slot, the request PSN and the MSN before the request of every
placement write, so a write error names the request that failed. The slice keeps the oldest
failed write of the QP by write number (``ERR_SEQ``, ``ERR_PSN`` and ``ERR_MSN``). Unless
``STOP`` is set, the error event also replaces the latest snapshot by a NAK remote operational
error at that PSN and MSN and sets ``STOP``. While the event is at S1, every job of the slot whose
write number at admission is at or past the failed write is killed, including a job queued in
that cycle, because its first response would acknowledge the failed request.

A fenced snapshot that covers the failed write (``ERR`` set and ``ERR_SEQ`` at or below its write
number) leaves as that NAK, with ``ERR_PSN`` and ``ERR_MSN`` in place of its own PSN and MSN. It
drops the latest snapshot, sets ``STOP`` and kills every job of the slot, which all came after
it. So the NAK acknowledges exactly the requests below the failed one, whether the ACK of the
failed request was coalesced with later ones, was followed by a NAK-sequence or a Read, or had
not reached the unit when the error came, and nothing of the QP leaves after it. The move to ERR
is made by ``bsr_cq`` from ``m_perr_*``.

Response queue
--------------

Each QP's Reads, Atomics and duplicates form a queue in PSN order, linked through the job pool.
A job is queued at S2 of its ``s_rsp_*`` entry. It takes a free pool entry, names the QP's
previous newest job (``TAIL``) as its predecessor when ``JOBS`` is not zero, and becomes the new
``TAIL``. At the same time:

- for a new Read or Atomic the latest snapshot is dropped, because the job's first response
  carries an AETH that acknowledges every earlier request of the QP. A duplicate has a lower PSN,
  so the snapshot stays and leaves after the duplicate's responses;
- the job is held behind the fenced snapshot when one is present and not quiet, and is released
  when that snapshot leaves;
- ``JOBS`` rises by one, and ``NEW`` too for a new Read or Atomic.

ACKs and NAKs of later PSNs collect in the latest snapshot while ``JOBS`` is not zero, and they
are not fenced until the last job ahead of them has ended. A job ends when its last response has
been taken by ``bsr_tx_encap`` (or when it is dropped), and the end event lowers ``JOBS`` and
``NEW`` in the pipeline. ACK and NAK descriptors take priority over read responses at the
output, so an ACK fenced before a job was released always leaves ahead of the job's responses.
This is read relaxed ordering: later Sends and Writes are placed, and their MSN advances, while
a Read waits for its data, and the ACK of the later PSN leaves after the Read's last response.

While a snapshot is fenced, quietly or not, or a job is queued, the slice keeps one pin on the
slot. A leave returns it with its descriptor (``BSR_TD_PIN_REL``), and a job end or a quiet
leave that leaves nothing pending returns it on ``m_pin_*``.

IRD check
---------

A new Read or Atomic that finds ``NEW`` at the QP's ``MAX_IRD`` (taken from the context at fill;
0 counts as 1) is not queued. It becomes a NAK invalid request at its PSN, which replaces the
latest snapshot and carries the MSN before the request (the entry's MSN less one). ``STOP`` is
set and the QP is reported on ``m_qperr``. With ``STOP`` set every later entry of the slot is
dropped with its pin returned. A fill clears ``STOP``.

Job pool and read execution
---------------------------

The pool has 32 jobs shared by all QPs. A job holds its slot, QPN, PD, PMTU, opcode, R_Key,
swap and compare data, the MSN it came with and its ring index in a RAM, and its current PSN, VA,
remaining length and MSN in flops. A job may issue when all of these hold:

- a new Read or Atomic has written its ring entry (see Response ring);
- it has no predecessor (the predecessor has issued its last packet and, for an Atomic, its
  original value);
- it is not held behind a fenced snapshot;
- its wait number has passed. A new Read waits for the write number that came with it from
  ``bsr_resp_rx``, so its data reads follow every earlier placement write of the QP. An
  Atomic, a duplicate, and a Read whose predecessor is an Atomic record ``s_wr_next_seq`` when
  they are released and wait for ``s_wr_done_seq`` to pass it, so they also see the earlier
  atomic results and ring entries.

A round-robin arbiter picks one issuing job per cycle, and a job picked in one cycle is not
picked in the next, so jobs of different QPs interleave packet by packet. A Read issues one
response packet per pick. The packet takes ``min(PMTU, remaining)`` bytes, its PSN counts from
the request's PSN, and its opcode is Only, First, Middle or Last. A zero-length Read gives one
Read Response Only without payload. A new Read or Atomic is not picked before its response-ring
entry has gone to ``bsr_dma`` (see Response ring).

Each packet is split at the 4 KB boundary of its VA into one or two chunks, and each chunk is
translated on the transmit-side check port of ``bsr_mpt`` with the job's R_Key, the QP's PD and
the remote read right. The translation splits the chunk again at the end of its page or at the 4
KB boundary of the IOVA, so a packet is read with at most four host reads (pieces), each of
which never crosses 4 KB. Note that a chunk never crosses a page of a paged region, because
pages are at least 4 KB and keep the offset of the VA. The second piece of a chunk is read from
the host address that follows the first piece, so a translation whose page ends inside the chunk
is read as if the memory were contiguous. Results of one QPN return in request order, so the two
chunks of a packet share the packet's tag.

The check port is shared with ``bsr_req_tx`` through a round-robin arbiter in ``bsr_top``.
Results are routed back by tag bit 7 (set for the responder). The port takes one check per cycle
and every response packet needs at most two, which is below one check per two cycles at every
PMTU from 1,024 bytes in either build, so no third port is needed.

Response payload buffer
-----------------------

The buffer is 64 KB in the 200G build and 128 KB in the 400G build, one beat per row in a
``bsr_ram_1r1w`` of 1,024 rows. A packet reserves ``ceil(len / beat) + 1`` beats when it is
issued. Its payload starts in the first reserved beat at the lane of its first IOVA, so read data
is written as whole beats without a shift, and ``BSR_PH_PAYOFF`` is set when the first chunk's
translation returns. Space is freed in order at the packet's ``s_td_done`` pulse. At a 1 us read
latency the 200G build needs about 31 KB in flight and the 400G build about 62 KB, so half of the
buffer covers the read latency and the other half the packets waiting for the MAC.

Piece reads use 128 tags from a bitmap on host read client 5. A tag records the buffer row of the
next beat and the packet. The lowest free tag is offered, and it is held while the request waits
for ready, because a tag freed in the meantime must not change a pending request. The packet queue holds 128 packets in issue order. A packet is offered
to ``bsr_tx_encap`` when all its chunks are translated and all its pieces have their last beat.

Response output
---------------

The output offers the head of the ACK and NAK descriptor queue first, and otherwise the head
packet. The first and last packet of a Read and its only packet carry an AETH with syndrome ACK
and the job's current MSN. A job starts with the MSN that came with it. An ACK that reaches the
pipeline while the QP has jobs queued hands its MSN and write number to those jobs, and each job
takes the MSN once ``s_wr_done_seq`` has passed that number, so the AETH never counts a message
whose data is not yet in host memory. The MSN is read when the packet is issued. Every descriptor taken by ``bsr_tx_encap`` gives one ``s_td_done`` pulse in
order, and the unit keeps a queue of the buffer space of each taken descriptor (zero for ACKs) to
free it at that pulse.

Atomic unit
-----------

An Atomic issues like a one-packet Read without payload. Its 8-byte range is translated with the
remote atomic right, and the result enters the atomic unit, which holds up to eight Atomics in
flight in a table of IOVAs. A table entry holds one address at a time.

1. An Atomic whose IOVA matches a table entry joins that entry's waiting list and takes no entry
   of its own. When the entry is freed, it passes with its address to the head of the list, whose
   facts are read again from the facts RAM by packet number. Atomics of one address therefore
   run in arrival order, and an Atomic that waits for its address never holds an Atomic of
   another address or another QP.
2. An Atomic of a new address takes a free entry and reads the 8 bytes on host read client 6.
   When all eight entries are in use it waits for one to be freed, and later Atomics wait behind
   it. The entries in use are all executing or passing to a waiting Atomic, so the wait is
   bounded by the lists present at that time.
3. It computes the new value. Compare-and-Swap writes the swap data when the original equals the
   compare data, and Fetch-and-Add writes the sum, added in two 32-bit halves over two stages.
   The 8 bytes and the entry's swap data are registered as the data arrives, one cycle ahead of
   the compare and the first half of the sum.
4. It writes the new value (client 4), skipped for a Compare-and-Swap that does not match, and
   then the first 16 bytes of its response-ring entry with the original value.
5. The Atomic Acknowledge (``BSR_PH_ORIG``) is released to the packet queue once the done number
   has passed the ring entry write, which also covers the value write. The table entry is then
   freed, or passed to the first Atomic of its list.

An Atomic of a QP ends its issue when its original value has been written to its ring entry, so a later job of the same
QP, such as a Read of the same address or a duplicate of the Atomic, sees both writes. Two Atomics
of one QP therefore never meet in the unit before the first has written its entry, and their
order is the order of their PSNs.

The waiting lists are linked by job index, which is unique among the Atomics in the unit because
a job stays in the pool until its Atomic Acknowledge is sent. Each table entry keeps the head and
tail of its list, and each job keeps its packet number and the next job of the list.

Host read client 6 and host write client 4 are each offered one request at a time. The request
is chosen once (Atomic reads ahead of ring reads, Atomic writes ahead of entries written at
admission), and
the choice is kept until the port takes it, because an Atomic that becomes ready while another
request waits must not replace that request.

The other way round, the order is free. An Atomic behind a Read of the same QP starts once the
Read has issued its packets, which can be before the Read's payload reads reach host memory, so
a Read of the bytes that the Atomic changes may return the value before or after the Atomic.

Response ring
-------------

Each QP owns a 2 KB area at ``RESP_BASE + QPN * 2048``. Its first 1 KB holds a ring of 16
entries of ``BSR_RESP_ENTRY_BYTES`` (64), and the rest is not written. ``RING_IDX`` names the
entry that the next new Read or Atomic writes, and its bit 4 is the lap bit, so the index counts
modulo 32 and the entry is ``RING_IDX`` modulo 16. Every new Read or Atomic that is queued takes
an index, also one that fails later. A request refused by the IRD check and a duplicate take
none. Because ``NEW`` never exceeds ``MAX_IRD``, an entry is not overwritten while its job is
queued.

A job is written to its entry at admission. The pool queues the index of every new Read or
Atomic as it is allocated, and the entry writer reads the job's fields from the job RAM ahead of
the packet pick, adds the response count of a Read over two stages and queues the 64-byte write
for client 4. A job does not issue its first packet until its entry write has gone to
``bsr_dma``. The PSN, VA and length flops of the job therefore still hold the request when they
are read, and the MSN is the one that came with the request, because it is kept in the job RAM
as well. An Atomic rewrites bytes 0 to 15 after its result write, with the original value and
flag bit 2 set. It takes its wait number only after its own entry write has gone, so the entry
is in host memory before the Atomic reads its address, and the rewrite cannot reach host memory
first. A job that is killed before its first packet still writes its entry.

Every entry written at admission takes a place in a ring of 32 entry writes in flight, which
keeps the QPN and the write number (``s_wr_next_seq``) of the write. The place is the write's
tag, and it is freed when the done number passes the write. Because ``bsr_dma`` counts a failed
write as done only when its error has been taken, the error always finds the QPN of its own
write. The job number cannot serve here, because a Read's job ends when its last response has
been taken, which does not wait for the write's response, and the job can then be given to a
Read of any QP. When all 32 places are in use, the next entry waits for the oldest write to be
done, and its job does not issue meanwhile. The done number advances on the host's write
responses alone, so the wait is at most one write latency and cannot deadlock. With a write
latency longer than the read latency, the places rather than the pool limit new Reads and Atomics
to 32 per write latency. The rewrite of an Atomic is tagged by its table entry and takes no
place.

============ ============= ==================================================================
bytes        field         meaning
============ ============= ==================================================================
0 to 2       FIRST         first PSN of the request
3            FLAGS         bit 0 valid, bit 1 Atomic, bit 2 original value present, bit 3
                           position saved (written as zero), bit 4 lap of ``RING_IDX``
4 to 6       LAST          last PSN (the first PSN plus the response count minus one, for an
                           Atomic equal to FIRST)
7            OPCODE        request opcode
8 to 15      ORIG          original value of an Atomic, zero until it has executed
16 to 23     VA            VA of the request
24 to 27     RKEY          R_Key
28 to 31     LENGTH        DMA length of a Read, zero for an Atomic
32 to 39     SWAP          swap or add data
40 to 47     COMPARE       compare data
48 to 50     MSN           MSN that came with the request
51 to 63     reserved      written as zero (bytes 52 to 54 and 56 to 63 are kept for a saved
                           PSN and VA)
============ ============= ==================================================================

Duplicates
----------

A duplicate is queued behind the QP's earlier jobs like any job. When it may issue, it records
``s_wr_next_seq``, waits for the done number to pass it, and reads the QP's 16 entries (1 KB,
one read on client 6). Every earlier job of the QP has written its entry by then, and an Atomic
its original value, because a job counts as issued only after those writes have gone to
``bsr_dma``. The PSN differences of every entry in a beat are registered as the beat arrives and
compared in the next cycle, so that a subtract and a compare never share a cycle behind the host
read data. The search result is given two cycles after the last beat.

Up to four searches are in flight, in a ring of contexts with separate pointers for the accept,
the read request and the read data. Every ring read takes tag 0, so the reads share one AXI ID
in ``bsr_dma`` and their data returns in issue order, and four is the number of reads that
``bsr_dma`` keeps open on one ID. A search of one QP therefore never waits for a search of
another QP that is still waiting for its host read.

Each duplicate records ``RING_IDX`` at its admission. An entry below that index was written in
the lap of the index and an entry at or above it in the lap before, so an entry whose lap bit
disagrees is left over from a failed write and is skipped.

- A duplicate Read matches a valid Read entry whose PSN range (modulo 2^24) holds its PSN. It is
  then executed as a new Read from its own PSN with its own RETH, so a partial range after a
  go-back-N is served exactly. It writes no ring entry.
- A duplicate Atomic matches a valid Atomic entry with the same first PSN and the original value
  present, and is answered with an Atomic Acknowledge with that value. It is not executed again.
  A duplicate of an Atomic that has not executed yet is queued behind it, so it searches only
  after the original value has been written and is answered from it.
- A duplicate that matches nothing, or whose ring read fails, is dropped without a response.

Because entries are written at admission, a new Read or Atomic admitted after a duplicate can
overwrite the entry that the duplicate looks for before the search reads it. That takes 16 new
requests of the QP after the original, which a requester that keeps at most ``MAX_IRD`` Reads
and Atomics outstanding does not send while it retries the original. The duplicate is then
dropped like one that matches nothing.

Errors
------

=========================================== =========== ================== =================
fault                                       found by    NAK                QP outcome
=========================================== =========== ================== =================
R_Key invalid, PD mismatch, out of bounds   resp_rx     remote access      ERR
QP without the remote read or atomic right  resp_rx     remote access      ERR
misaligned Atomic                           resp_rx     invalid request    ERR
Read or Atomic beyond the IRD               resp_rd     invalid request    ERR
translation of a Read or Atomic refused     resp_rd     remote access      ERR
host read error on payload                  resp_rd     remote operation   ERR
host read error on an Atomic                resp_rd     remote operation   ERR
write error on an Atomic result or entry    resp_rd     remote operation   ERR
write error on a ring entry at admission    resp_rd     none               ERR
=========================================== =========== ================== =================

A payload or translation error replaces the packet that needed the data by a NAK at that
packet's PSN with the MSN that the packet would have carried. Packets of the Read before it have
been sent, and no later packet of the job is sent, so data that was not read never leaves. Every
later job of the QP in the pool is dropped, ``STOP`` is set by the job end, and the QP is
reported on ``m_qperr``. An Atomic error sends the NAK in place of its Atomic Acknowledge,
writes nothing more and frees its table entry. ACKs and NAKs that reach the QP between the error
and the end of the failed job collect in the latest snapshot, and the job end discards them, so
nothing of the QP leaves after the error NAK.

Every admitted job stays in the pool until it ends, so a QP with jobs keeps its pin and is never
evicted, and no job waits in the ring alone when its QP is moved to ERR. The entries are read only
by duplicate searches.

A write error on an entry written at admission reports the QP of that entry on ``m_qperr`` and
nothing more, also when its Read has already ended and its job has been taken by another request
(see Response ring). No NAK is sent and no pin is taken or returned. The responses already queued
are still sent, because the error returns after the job may have issued. The entry keeps what it held before, and its lap bit then disagrees with every later
duplicate search of the QP, so the stale entry is never matched.

RAM accesses per item
---------------------

=================== ============ ===================== ==========================================
RAM                 words x bits read                  write
=================== ============ ===================== ==========================================
slice and queue     1,024 x 256  every event at S0     every event at S2, fill
configuration       1,024 x 32   every event at S0     fill (PD, PMTU, MAX_IRD)
write number table  1,024 x 58   write error           every placement write
job fields          32 x 240     every pick, every     job queued
                                 duplicate search,
                                 every entry write
packet descriptors  128 x 95     head packet           packet issued
translation facts   128 x 37     translation result    packet issued
payload offsets     128 x 16/17  head packet           first translation result
original values     128 x 64     head packet           Atomic result, replay issued
atomic facts        128 x 186    Atomic translation,   Atomic issued
                                 load of a waiting
                                 Atomic
payload buffer      1,024 x      every encap read      every read beat of client 5
                    ``DATA_W``
=================== ============ ===================== ==========================================

The configuration copy is a single-port RAM (``bsr_ram_sp``), because only fills write it.
Its S0 read and its fill write share the one port and never meet, because no event is admitted
while ``s_fill_valid`` is high and the fill waits for an empty pipeline, so S1 has already taken
the word it read. Every other RAM in the table has one read and one write port (``bsr_ram_1r1w``).

The job state that every cycle looks at (waits, counters, current PSN, VA and remaining length),
the atomic table and its waiting lists are flops.

Write errors
------------

Every placement write that ``bsr_resp_rx`` issues is noted with its number and slot in a table
of 1,024 entries indexed by the low ten bits of the number (``BSR_WR_WIN_LOG2``). A write error
looks up the slot and is accepted in the cycle it enters the pipeline, so the done number cannot
pass the failed write before the slice records it. The table needs no more entries, because
``bsr_dma`` keeps at most 1,024 writes outstanding.

Fill and writeback
------------------

A fill waits for an empty pipeline and writes the slice from the context, clears the queue state
and copies the QP's PD, PMTU and MAX_IRD into the configuration RAM. A writeback waits for an
empty pipeline and returns the low 192 bits. Ready is held until valid falls or the slot changes,
because the cache waits for the ready of every owner at once. A fill or writeback of another slot
in the next cycle is a new request, and its ready rises only once it has been written or read. A
slot with jobs pending holds a pin, so it is never evicted.

Entries of ``s_rsp_*`` must name a slot that has been filled since reset. The cache never sends
another, and the unit does not check it, because neither RAM is cleared by reset.

Throughput
----------

The packet queue head takes three cycles per packet (RAM read, register, offer), and each Read
of one QP issues a packet every other cycle at most. A 4,096-byte response takes 64 beats in the
200G build and 32 in the 400G build, so neither limit matters at that PMTU, but a stream of
256-byte responses is held to one packet per three cycles. Every new Read or Atomic also takes the
job RAM port for one cycle to read its ring entry, and no packet is picked in that cycle. The rate and the data in flight at a
1 us read latency have not been measured.

Timing
------

The unit alone was synthesized with ``make synth-units UNITS=bsr_resp_rd BUILD=200g`` (and
``BUILD=400g``) at the slow corner and 2,083 ps. The estimated slack includes the buffering of
synthesis and estimated wires, and the slack before buffering is the worst of the unbuffered
netlist. Layout was not run. Both runs are of the design with ring entries written at admission
and four duplicate searches.

A first 400G run of that design met with 3 ps on the path from ``s_wr_done_seq`` through the
packet pick to the read address of the job RAM, because the entry read added a mux level after the
pick. The pick now selects last, since it is never high with an entry read. In the final runs that
path has 25 ps of slack at 200G, where it is the worst, and 69 ps at 400G. The entry stages
(``u_jobs.e0_job_reg`` to ``u_jobs.e1_packets_reg``) have 82 ps at 200G and 57 ps at 400G.

=============================== ===================== ===================== =====================
figure                          400G, first run       400G                  200G
=============================== ===================== ===================== =====================
estimated slack (ps)            3                     39                    25
slack before buffering (ps)     -691                  -679                  -505
worst path                      ``s_wr_done_seq`` to  ``u_pay.u_xlate_``    ``s_wr_done_seq`` to
                                ``u_jobs.u_static_``  ``queue.rd_ptr_reg``  ``u_jobs.u_static_``
                                ``ram``               to ``m_mchk_len``     ``ram``
cells                           135,759               135,822               130,656
registers                       28,231                28,231                27,475
RAM macros                      189                   189                   125
=============================== ===================== ===================== =====================

The NAK of a failed placement write widened the write number table to 58 bits and the slice word
to 256 bits, which take the same macros as before, and the job pool compares the write number of
every job at admission with a failed write. The 200G run of that design meets 2,083 ps with 63 ps
of estimated slack (-548 ps before buffering), with 133,075 cells, 28,083 registers and 125
macros. Its worst path is ``u_serve.u_jobs.p1_job_reg`` to ``u_serve.u_pay.ring_used_reg``, and
the path from ``s_wr_done_seq`` to the job RAM now has 91 ps. The 400G run meets with 23 ps on
the path from ``u_serve.u_pay.u_xlate_queue.rd_ptr_reg`` to ``m_mchk_len``, which the change does
not touch, with 138,551 cells, 28,839 registers and 189 macros.

The quiet flag of the fence queue, the yield of a quiet fence and the replacement of a quiet
fence were synthesized in the 200G build only (``make synth-units UNITS=bsr_resp_rd
BUILD=200g``). The unit meets 2,083 ps with 35 ps of estimated slack (-626 ps before buffering),
with 134,410 cells, 28,092 registers and 125 macros, and its worst path is ``s_wr_done_seq`` to
the job RAM. The same run of the design before them gave 25 ps (-576 ps before buffering) on
``u_serve.u_pay.u_xlate_queue.rd_ptr_reg`` to ``m_mchk_len``.

Queuing a replaced quiet fence again was synthesized in the same way. The unit meets 2,083 ps with
71 ps of estimated slack (-683 ps before buffering), with 132,440 cells, 28,092 registers and 125
macros, and its worst path is ``u_serve.u_pay.u_read.u_piece_queue.rd_ptr_reg`` to
``m_pay_rd_req_addr``, which the change does not touch. The path from the execute stage
(``s2_psn_reg``) to the write pointer of the fence queue has 94 ps.

The ring of entry writes in flight was synthesized in the 200G build only. The unit meets
2,083 ps with 25 ps of estimated slack (-593 ps before buffering), with 136,009 cells, 28,616
registers and 125 macros. Its worst path is ``u_serve.u_pay.u_xlate_queue.rd_ptr_reg`` to
``m_mchk_len``. No path through the ring's pointers is among the ten worst, so each has more
than 96 ps.

Waiting list and yield (not built)
----------------------------------

The entries written at admission carry every field that a job needs, but the pool still holds
every admitted Read, Atomic and duplicate until its last response is sent. So a Read entry at the
head of ``s_rsp_*`` waits while the pool is full of other QPs' jobs and holds every entry behind
it, and no bound on that wait holds. The rest of this section is the design that removes that
wait. It is not built.

The slice keeps the ring state, so an eviction writes it back and a QP with jobs only in the ring
holds no pin. ``RING_IDX`` becomes ``RING_TAIL``, and the spare slice bits take the rest. The
slice grows by four bytes for ``HEAD_PSN``, which is a change of the context layout of
``bsr_qpc``.

=============== =========================================================================
field           meaning
=============== =========================================================================
RING_TAIL (5)   next entry to write, with the lap bit (today's ``RING_IDX``)
RING_HEAD (5)   next entry to load into the pool, with the lap bit
DUP_WAIT (1)    the duplicate entry at offset 1,024 holds a duplicate that waits
DUP_AT (5)      value of RING_HEAD at which the waiting duplicate runs
HEAD_PSN (24)   first PSN of the oldest job of the QP not yet ended
=============== =========================================================================

A new job enters the pool directly only when the waiting list is empty, its QP has no job in the
ring (RING_HEAD equals RING_TAIL) and the pool has an unreserved free entry for every event in
flight. Otherwise RING_TAIL advances past its entry and, unless the QP is already listed, the
QPN is added to the tail of the waiting list. A later job of a QP never enters the pool ahead of
an earlier job of the QP in the ring. Admission waits only for room in the unit's own output and
ring-write queues, never for a pool entry, so a response entry of one QP never waits for pool
entries held by other QPs.

The waiting list is a FIFO of QPNs (65,536 x 16 in a ``bsr_ram_1r1w``) with a listed bit per
QPN, so a QP is on it at most once and it never overflows. It holds no pin. A pool entry that is
freed while the list is not empty is reserved for the head of the list before anything else can
take it, and the head QPN and the entry index are sent as a turn item into the feedback input of
the cache's local lane that ``doc/design/qpc.rst`` specifies (section Job turns of the
responder). The turn comes back as an event of the slice pipeline with a pin, after a fill when
the QP was evicted. The event gives the reserved entry to the job at RING_HEAD, links it behind
the QP's jobs in the pool, advances RING_HEAD and lists the QP again when its ring still holds
jobs. The job then waits for ``s_wr_done_seq`` to pass the write number taken at the event, which
covers the entry's own write, and loads its 64 bytes on host read client 6. A turn that finds no
job in the ring (the QP was moved to ERR) frees its entry, which is then reserved for the next
head.

A Read that has sent 4,096 bytes since it entered the pool while the list is not empty yields at
its next packet boundary. It writes SAVED_PSN (bytes 52 to 54), SAVED_VA (bytes 56 to 63) and
flag bit 3 into its entry, frees its pool entry, sets RING_HEAD back to its own entry and lists
its QP at the tail. Later jobs of the QP in the pool are freed with it. A new Read or Atomic among
them is loaded again in a later turn, and a duplicate among them is dropped.

The longest wait is this. A QP that is listed behind W others is given a pool entry after the
pool has sent at most (W + 33) x (4,096 + PMTU) bytes of responses, plus one turn latency (a
cache lookup, a context fill and one host read of 64 bytes) and the host latency of its first
data. With 1,000 waiting QPs and a 4 KB PMTU that is about 8.5 MB, or 340 us at 200 Gb/s.

Duplicates count toward ``MAX_IRD`` while they are queued. A duplicate with a PSN at or above
HEAD_PSN duplicates a job that has not ended, so it is dropped without a response and the
original's responses answer it. This also covers a duplicate Atomic of an Atomic that has not
executed, whether that Atomic is in the ring or the pool. Any other duplicate is dropped when
the QP's count has reached ``MAX_IRD`` or DUP_WAIT is set. Otherwise it enters the pool under
the rule for new jobs, or is written to the duplicate entry with DUP_WAIT set and DUP_AT equal to
RING_TAIL. A turn that finds RING_HEAD equal to DUP_AT with DUP_WAIT set loads the duplicate
entry instead, and clears DUP_WAIT.

The outcomes of faults and state changes are these:

- A QP moved to ERR discards its ring jobs (RING_HEAD is set to RING_TAIL and DUP_WAIT is
  cleared). Its listed turn later finds nothing and passes its entry on.
- An evicted QP with jobs in the ring keeps its place on the list, and its turn brings it back
  through the fill path of the feedback input.
- A write error on the ring entry at admission moves the QP to ERR on ``m_qperr_*`` and sends an
  error item for the QP through the same feedback input, which discards its ring jobs at the
  slice. The load of that entry, if it comes first, checks the valid flag and the lap bit, and a
  mismatch is treated as a failed read. A stale entry from an earlier lap is therefore never run
  again, and an entry that the failed write did store is run as written.
- A read error on the load of a waiting entry moves the QP to ERR without a response, frees the
  reserved entry and discards the QP's other ring jobs.

The tests for this design are a Read that arrives between its QP's spill and the reload of the
spilled job, a read error on a load, long Reads on many QPs with short Reads on others checked
against the bound above, and more waiting QPs than ways in a cache set with misses to other QPs
meanwhile. ``make model`` must also carry the turn items as a feedback class of the local lane.

Verification
------------

``tb_resp_rd_smoke`` (``dv/unit/resp_rd``) drives the unit alone against a contiguous
translation model, host memory with fixed latencies and an encapsulation model that reads every
payload byte back from the buffer.

==================================== ==================================================================
test                                 checks
==================================== ==================================================================
``resp_rd_smoke_basic`` (both        a 700-byte Read across a 4 KB boundary at PMTU 256 (opcodes,
builds)                              PSNs, MSN, payload bytes), the ACK of a later Send after its last
                                     response, Fetch-and-Add then Compare-and-Swap on one address,
                                     a duplicate Read from inside the range, a duplicate Atomic
                                     answered without a second write, a duplicate that matches
                                     nothing
``resp_rd_smoke_ird`` (both          four Reads held at the check port and a fifth beyond an IRD of 4
builds)
``resp_rd_smoke_error`` (both        a payload read error on the second packet of a Read: NAK remote
builds)                              operational error at its PSN, nothing after it, one QP error
``resp_rd_smoke_order`` (both        an ACK fenced behind a slow placement write leaves before a later
builds)                              Read, a Read that waits for its writes carries the MSN of a later
                                     Send, and Reads of two QPs keep PSN order per QP with the later
                                     ACK after the last response
``resp_rd_smoke_atomic_wait``        Atomics of four QPs, three on one address and one on another,
(both builds)                        with host write and ring read stalls: the other address is read
                                     before the second Atomic of the shared one, the original values
                                     follow arrival order, and both final words are checked
``resp_rd_smoke_atomic_shared``      160 random Fetch-and-Adds of four QPs on two shared addresses,
(both builds)                        with check, ring read and write stalls. The original values of
                                     each address must chain from its first value by the adds, and
                                     each QP's Acknowledges must keep PSN order
``resp_rd_smoke_pool_full`` (both    32 Reads of two QPs fill the pool while the check port is held,
builds)                              and an ACK and a NAK of a third QP must leave before it opens
``resp_rd_smoke_random`` (both       160 random Reads of 0 to 1,500 bytes, Atomics, duplicates of
builds)                              recent Reads and Atomics and ACKs on four QPs, with random stalls
                                     on every host, check and transmit port. Every response is
                                     compared in PSN order per QP, with its payload, original value
                                     and the final atomic words
==================================== ==================================================================

Every smoke test also asserts that the host read and write requests of the unit stay unchanged
until they are taken. ``bsr_resp_rd_checker``, bound in every bench, asserts that no push is
offered to the fence queue while it is full and that a slot has exactly one fence queue entry
while its fenced snapshot is present. ``bsr_resp_rd_atomic_checker`` asserts the same inside every bench, and that
a waiting Atomic joins only the list of an entry in use. ``resp_rd_smoke_atomic_wait`` starts
``bsr_resp_rd_atomic`` and ``resp_rd_smoke_pool_full`` starts ``bsr_resp_rd_jobs`` from random
register values, so the waiting lists and the free count must be set by reset alone.
