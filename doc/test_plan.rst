Test plan
=========

Verification runs at two levels. Unit tests exercise one unit against a small
reference written in the test. Top-level tests run one or two whole engines
with the host memory model, the MAC models and the link model, and check every
completion and the final memory image against the transaction-level RC model.
Expected values come from the reference model, from scapy, or from the test's
own reference, never from the design.

Every test runs in the simulator on a fixed seed with assertions on, prints
its progress, and ends with ``TEST PASSED`` or ``TEST FAILED``. ``make test``
runs the list in ``dv/tests.list`` and ends with a line ``N passed, N failed``.
A test listed with ``xfail`` is a known failure. It is reported, is named in
:doc:`known_issues`, and does not fail the run as long as its first error
matches its ``xfail_match`` pattern (:doc:`verification`, section Running a
test).

Environment
-----------

:doc:`testbench` describes the models. In short:

- an AXI4 host memory with programmable latency, backpressure on every
  channel, out-of-order and interleaved read data, and SLVERR or DECERR by
  address range or count;
- MAC models that pace frames at line rate, joined by a link model that drops,
  duplicates, delays and corrupts the ICRC on fixed seeds, and can hand frames
  to a scripted peer;
- register tasks that load contexts, tables and rings, post WQEs and ring
  doorbells;
- a pcap writer, whose file tshark must decode without a malformed packet;
- bound protocol checkers on every AXI4, AXI4-Lite and AXI4-Stream port.

Features and tests
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Tests
   * - RAMs, FIFOs, arbiter
     - ``lib_*`` unit tests
   * - Memory check ports shared by two units
     - ``chk_mux_200g`` and ``_400g``: two random clients on
       ``bsr_chk_mux`` while the port stalls in runs (50% and 80% of the
       time). Every request must stay unchanged while the port waits, and
       each client's requests must be taken in order, one a cycle
   * - Register port, doorbells, tables, commands
     - ``csr_*`` unit tests, including statistics events in the first cycle
       after reset and the MSI-X mask output and Pending Bit Array
       (``csr_msix_pba_*``); reset and first-cycle access at the top level
   * - Bound checkers
     - ``checkers_cqe_order_*``: completion status orders that the
       specification allows pass and forbidden ones fire.
       ``checkers_csr_port_reset_200g``: a register port valid dropped in
       the first cycle of ``rst`` passes, one dropped outside reset fires
   * - Host AXI master
     - ``dma_*`` unit tests: every client, data and B responses reordered
       across IDs and in order within one, write numbering, error recording,
       an SLVERR inside a run of writes of one AWID
       (``dma_write_error_run_*``), reads sharing ARIDs with 320 and 128
       reads open together (``dma_shared_read_ids_*``), the write window at
       480 and 1,200 cycles of latency (``dma_write_window_*``), read beats
       that fail alone inside a burst, with the beat flag and the flag of the
       whole read checked on every beat (``dma_read_beat_error_*``), writes
       that share bytes landing in issue order while the first one's
       response is held (``dma_overlap_order_*``), full-rate beats, both
       builds
   * - Context cache
     - ``qpc_*`` unit tests: random items over more QPs than entries, wait
       entry exhaustion on both ports, writeback error, replay order, pinned
       sets, commands racing items, reset in mid-traffic. ``qpc_marks*``
       mark 6 to 40 QPs by failed writebacks before any of them fills again,
       and ``qpc_marks_evict*`` fail the writebacks of a new half of the QPs
       in each of six rounds of random evictions. ``qpc_mark_recreate``, ``qpc_mark_reset`` and
       ``qpc_*mark_sweep`` end the marks by the recreate sequence and by
       reset, the last with fills offered in the first cycle after reset
   * - Encapsulation and parsing
     - ``encap_*`` and ``parse_*`` unit tests: headers and ICRC against scapy
       for every opcode, IPv4 and IPv6, VLAN, bad FCS, bad ICRC, runts,
       firmware frames, back-to-back minimum frames. ``top_entropy_200g`` and
       ``_400g``: a QP with ``UDP_SPORT`` zero sends requests, a resend after
       a NAK-sequence, an ACK and a CNP, each from the port that the test
       computes from the specification's hash, and tshark confirms the port
       of every captured frame. A second QP keeps its context's port. The
       congestion counters ``RX_CE`` and ``CNP_TX`` are checked against the
       marks sent
   * - Scheduler and requester transmit
     - ``sched_*`` and ``req_tx_*`` unit tests: segmentation for every PMTU and
       length class, PSN wrap, payload reads, blocking and wake-up
   * - Responder
     - ``resp_*`` unit tests: PSN classes, one NAK per gap, SRQ sharing,
       receive-WQE waits, RNR, ACK snapshots, write errors, and the receive
       WQE pool (``resp_pool_*``): every row of the pool review, the fill
       epoch one step short of its wrap, reclaim of idle slots, single-WQE
       reads and the window returned at a post stage fence
   * - Responder Read and Atomic engine
     - ``resp_rd_spec_*`` unit tests against a model written from the
       specification (below), and the designer's ``resp_rd_smoke_*``
   * - Requester completion
     - ``req_comp_*`` unit tests: the reference chapter's examples, coalesced
       ACKs past a Read, rewinds, fatal NAKs and flush
   * - Whole engine
     - ``top_*`` tests: two engines back to back, lossy link with drops,
       duplicates and corrupted ICRCs, scripted peer for go-back-N, RNR and
       retry exhaustion, reset in traffic, throughput targets, random soak
       on 20 seeds per bench and build, single-QP rates and pacing
   * - Formal proofs
     - ``make formal``: FIFOs, arbiter, command merge, write-completion
       tracker, pin counters, memory key check, responder PSN classes and
       SRQ word, park buffer, victim choice, atomic unit and the
       requester's completion order (:doc:`formal`)
   * - Mutation tests
     - ``make mutants``: 44 one-line faults across the units, drawn in two
       rounds (:doc:`mutants`)

Responder Read and Atomic unit
------------------------------

Every ``resp_rd_spec_*`` test checks each descriptor, ring entry, atomic
write and host access against the reference model described in
:doc:`testbench`, and ends with every job answered and every pin returned.
The tests without a build suffix run the 200G build.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``resp_rd_spec_read``, ``_400g``
     - Reads of 0, 1, PMTU - 1, PMTU, PMTU + 1, 3 PMTU + 17, 5,000 and
       2 PMTU bytes at odd offsets and across 4 KB, on five QPs with every
       PMTU and a PSN wrap, then a 1 MB Read at a 4 KB PMTU beside a
       40,000-byte Read at 256 bytes, whose responses must alternate with at
       most two in a row from one QP. Then Fetch-and-Add with a carry between
       the 32-bit halves, Compare-and-Swap that matches and one that does not,
       and a Read of the Atomic's word.
   * - ``resp_rd_spec_fill``
     - The stimulus of ``resp_rd_spec_read`` with its five fills on
       consecutive cycles.
   * - ``resp_rd_spec_msn``, ``_400g``
     - 40 Reads each followed by a Send, kept within the QP's ``MAX_IRD``, so
       that every job of the QP holds a hand-off, then 40 Reads with nothing
       behind them, which must carry their own MSN. Then a Read held at a full
       payload buffer with a second Read queued behind it and a Send whose
       write completes: the first response carries the Read's MSN, the last
       response and the queued Read carry the Send's. Last, the same with the
       Send's write held until the last response has left, which must carry
       the Read's own MSN. ``_s123`` and ``_s123_400g`` run seed 123.
   * - ``resp_rd_spec_relaxed``, ``_400g``
     - A Read whose data takes 3,000 cycles while four later Sends are placed
       and acknowledged. Every response of the Read leaves before the final
       ACK. Then a slow Read, a Send, a second Read and three more Sends.
   * - ``resp_rd_spec_dup``, ``_400g``
     - Duplicate Reads from the middle and the start of earlier Reads after
       the responder advanced, across a PSN wrap, one that matches nothing,
       one whose ring read fails and one whose ring entry was reused by the
       sixteenth later Read, a duplicate of a Read that is still
       waiting for its data, a duplicate Atomic while the original waits for
       its data and again after its Acknowledge, and an Atomic duplicate at a
       Read's PSN. Each Atomic word is written once.
   * - ``resp_rd_spec_atomic``, ``_400g``
     - Five Atomics back to back on one word of one QP with B responses 200 to
       300 cycles late, a Read of that word, Atomics of three QPs on three
       words that must overlap, and eight Fetch-and-Adds of four QPs on one
       word.
   * - ``resp_rd_spec_ird``, ``_400g``
     - With the encapsulation stalled, 16 Reads and Atomics on a QP with
       ``MAX_IRD`` 16 and a seventeenth, two Reads at ``MAX_IRD`` 0, and four
       Reads plus two duplicates at ``MAX_IRD`` 4. Entries after the NAK are
       dropped, and the QP of ``MAX_IRD`` 4 takes four more later. The stopped
       QP is then written back and filled again, which clears its stop, and
       takes three more Reads.
   * - ``resp_rd_spec_error``, ``_400g``
     - At 40% ready on every port: SLVERR in the third packet of a Read, on an
       Atomic's read and on the write of an Atomic's result, and a refused
       translation in the second packet of a Read and for an Atomic, beside a
       QP with normal traffic. Later entries of the failed QPs are dropped,
       and another QP's Atomic on the failed word runs.
   * - ``resp_rd_spec_reset``, ``_400g``
     - Reset in the middle of Reads, Atomics and Sends on two QPs, a fill
       offered in the first cycle after reset and a Read right behind it,
       then more traffic. Every valid and ready output is checked low during
       reset.
   * - ``resp_rd_spec_evict``, ``_400g``
     - Reads and an Atomic on one QP, then its writeback and a fill into
       another slot with the written-back slice while a second QP keeps its
       traffic going, and a new QP filled into the freed slot. Duplicates of
       the requests from before the eviction, and new requests, follow.
   * - ``resp_rd_spec_werr``
     - Sends on two QPs, then a Send whose last placement write returns
       SLVERR. Its ACK must leave as a NAK with syndrome ``0x63`` at its PSN,
       and the later Sends and Read of that QP are dropped, while the other
       QP is answered as before. Then 16 Reads of a third QP and a seventeenth
       whose ring entry write returns SLVERR. The QP is reported once, the
       seventeenth Read is still answered, and duplicates of the first and
       of the seventeenth Read are dropped (the first lap's entry is left in
       the slot) while a duplicate of the second is answered.
   * - ``resp_rd_spec_werr_late``, ``_400g``
     - A Read whose ring entry write returns SLVERR 4,000 cycles after it was
       issued, and a Read of a second QP once the first Read's response has
       left. The QP error must name the first QP and not the second.
   * - ``resp_rd_spec_werr_reuse``, ``_400g``
     - The same with the second Read on the first QP, so that its job is
       taken again by the QP whose entry write fails. Only the first entry
       fails. The QP is reported exactly once and both Reads are answered.
   * - ``resp_rd_spec_werr_psn``, ``_400g``
     - With ``ACK_COALESCE`` 8, a Write without AckReq whose placement write
       returns SLVERR 1,500 cycles late, followed by a Write with AckReq, and
       the same followed by a NAK-sequence entry for the next PSN. Then a
       Send whose Middle packet fails between a First without AckReq and a
       Last with it, a failure behind a fenced ACK with a Write and a Read
       after it, and two failed Writes whose errors come in reverse order.
       Each QP must send exactly one NAK with syndrome ``0x63`` at the PSN of
       the oldest failed request and the MSN before it, after any ACK of an
       earlier request, and nothing else.
   * - ``resp_rd_spec_pin_err``, ``_400g``
     - With ``ACK_COALESCE`` 4, a Send First without AckReq and nothing after
       it, the same behind a Read, and the same behind an ACK fenced on a
       held write, as when the QP is moved to ERR after the Send First. Each
       slot must hold no pin once the unit is idle and must be written back
       with no fenced snapshot and no pin.
   * - ``resp_rd_spec_quiet_job``, ``_400g``
     - With ``ACK_COALESCE`` 4 and B responses 300 cycles late, a Send without
       AckReq whose placement write is held for 400 cycles and a
       Fetch-and-Add of the same QP behind it, while 60 Sends of a second QP
       keep the host writing. The Atomic Acknowledge must leave within 450
       cycles of the release of the held write, so the Atomic waits only for
       the writes issued before it.
   * - ``resp_rd_spec_fence_full``, ``_400g``
     - With ``ACK_COALESCE`` 4, 640 QPs each get a Write without AckReq and
       then a zero-length Write with AckReq, while the first write of the
       burst is held, so more than half of the slots have a coalesced ACK
       replaced by a requested one with a later write number at once. Nothing
       may leave before the release. Then each QP must send exactly one ACK,
       at the PSN of its AckReq, after its writes are done and with its pin,
       and every pin must be returned.
   * - ``resp_rd_spec_random_s1``, ``_s2``, ``_s3``, ``_400g``,
       ``_s219``, ``_s219_400g``
     - A random mix on four QPs of Reads, Atomics, Sends, sequence and RNR
       NAK entries, duplicates of recent Reads and Atomics and duplicates that
       match nothing, with random coalescing, readiness and latencies, one
       poisoned Read halfway and one failed placement write at three
       quarters. ``_s3`` runs 800 entries with the write numbers wrapping.
       ``_s219`` sends the poisoned Read while a duplicate Atomic waits for
       its search.
   * - ``resp_rd_spec_random_8qp``, ``_8qp_400g``
     - The same with 1,000 entries over eight QPs, more than the job pool
       holds, with an MSN wrap.
   * - ``resp_rd_spec_random_slow``
     - 400 entries over six QPs with every ready at 12%.
   * - ``resp_rd_spec_random_1us``, ``_1us_400g``
     - 600 entries over eight QPs with host read latencies up to 480 cycles.

The mutant ``m034`` (the MSN-wait flag of a job set at allocation) is killed
by ``resp_rd_spec_msn`` and ``_msn_400g``, where a Read with no later request
carries a stale MSN, and by every ``resp_rd_spec_random_*`` test.

The smoke rows (``resp_rd_smoke_*``, listed in :doc:`design/resp_rd`) cover two
cases that the specification tests do not reach. ``resp_rd_smoke_atomic_wait``
sends Atomics of four QPs, three on one address and one on another, and fails
unless the other address is read before the second Atomic of the shared one.
``resp_rd_smoke_atomic_shared`` drives 160 Fetch-and-Adds of four QPs onto two
shared addresses, so most of them wait for their address.
``resp_rd_smoke_pool_full`` fills the job pool with the Reads of two QPs and
fails unless an ACK and a NAK of a third QP leave while the pool is full.

Requester completion at a move to ERR
-------------------------------------

The ``req_comp_qperr_*`` tests send the ``BSR_LK_QPERR`` item that a
firmware ``ERROR`` or ``MODIFY`` to ERR hands to ``bsr_req_comp``, and check
each completion request, flush hand-off, timer request and statistics pulse
against the reference model of the unit testbench. WQEs that meet the
retirement rules must complete with status 0 and the rest with status 5 in
posting order. The hand-off must then carry the next SQ index, no QP error
request may leave for the item, and the QP's timer must be disarmed and
stay so. Each test runs without stalls, with 40% output stalls (``_stall``)
and in the 400G build with 30% stalls (``_400g``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``req_comp_qperr_flush``
     - Six WQEs with a two-packet Read and a Fetch-and-Add, two of them
       acknowledged, then the move to ERR beside a QP that goes on. Then the
       old ACK timer expiry, a late ACK, a second move to ERR and a Send and
       a Read appended after the hand-off.
   * - ``req_comp_qperr_long``
     - 40 WQEs across a PSN wrap, five acknowledged, an eviction and refill,
       a NAK-sequence at SSN 12, then the move to ERR with an ACK right
       behind it. A second QP moves to ERR in its RNR wait and then gets its
       old RNR expiry.
   * - ``req_comp_qperr_empty``
     - A QP with no history and two QPs with every WQE retired, then appends
       after the hand-off and a second move to ERR.
   * - ``req_comp_qperr_after_err``
     - The move to ERR after retry exhaustion, right behind a remote access
       NAK, and twice back to back.
   * - ``req_comp_qperr_behind_ack``
     - An ACK that retires two WQEs, with the move to ERR in the next cycle.
   * - ``req_comp_qperr_placing``
     - A Read response and an ACK of the Send behind it, with the move to ERR
       while the Read is being placed. The Read waits for its placement and
       completes with status 0, and so does the Send.
   * - ``req_comp_qperr_acked``
     - A Read acknowledged by its response, with the move to ERR while its
       write is outstanding. No CQE or hand-off may leave before the write
       ends, and the Read then completes with status 0.
   * - ``req_comp_qperr_place_race``
     - The move to ERR 0 to 39 cycles after two Read responses.
   * - ``req_comp_qperr_place_fault``
     - A key failure (``_slverr``: a write error) of a placement after the
       move to ERR, and an Atomic Acknowledge followed by the move to ERR.
       The failing Read and every WQE behind it complete with status 5.
   * - ``req_comp_fatal_placing``
     - A fatal NAK of the Send behind a Read that is still being placed. The
       Read must complete with status 0 once placed, and the Send with the
       NAK's status.
   * - ``req_comp_fatal_hold``
     - A fatal NAK, retry exhaustion, RNR retry exhaustion and a payload
       failure, each while a Read is placed with its check held. No CQE or
       hand-off may leave before the write ends. A fatal NAK past a Read that
       got no response must still complete that Read with the error status.
       An Atomic is held by a fatal NAK in the same way.
   * - ``req_comp_fatal_hold_fault``
     - A key failure (``_slverr``: a write error) of the held Read's
       placement after a fatal NAK. The Read takes the
       NAK's status and the WQEs behind it complete with status 5. Then a
       write error of the first of three responses while a walk retires
       twenty Sends ahead of the Read, after a fatal NAK and as the only
       error. The later responses place without error and must not let the
       Read complete with status 0.
   * - ``req_comp_fatal_place_race``
     - A fatal NAK 0 to 39 cycles after the responses of two Reads.
   * - ``req_comp_qperr_atomic_guess``
     - A Read, one or two Writes, a Fetch-and-Add and a Send, on 24 QPs. The
       Read response is followed by zero, one or two Atomic Acknowledges and
       an ACK past the Atomic, zero to three idle cycles apart, while a walk
       searches for the Atomic behind the first Write. The test answers every REWIND and
       fires the ACK timer when nothing moves. The Atomic must not complete
       before the write of its original value has finished, and every WQE
       must complete with status 0 within ten rounds. This test sends no
       move to ERR and keeps its own reference (see :doc:`known_issues`).

Receive queues under load
-------------------------

The ``top_rq_*`` and ``top_srq_many_*`` tests run two engines back to back,
with side a sending and side b receiving on many QPs at once. Every receive
completion is checked against the reference model in posting order per RQ,
the final memory image is compared byte for byte, every slot of the receive
CQ must be written exactly once, and the capture is decoded and matched with
the model's packet log. A Send into a QP whose receives were all posted
before the first Send doorbell must not draw an RNR NAK. Each test prints the
receive completions per cycle from its polls of the CQ, which see a CQE up to
64 cycles late, and does not check the figure. Each has a cycle limit of its
own on top of the bench watchdog. The contexts of side a are loaded before
the Sends start, so that only side b meets cold contexts, except in
``top_rq_many_cold_200g`` and in ``top_rq_evict_*``, where side a has more
QPs than its cache holds. The send doorbells are rung in waves of 16
connections (``+wave=N``), each wave once the one two ahead of it has
completed, except in ``top_rq_many_burst_200g`` and
``top_rq_many_cold_200g``, which ring them all at once. Every receive WQE is posted, and so wanted by the
responder, before the first wave, while at most 32 QPs send at a time.

The QP counts are below those of the receive pool review (256 to 1,024), to
keep the runs within a few minutes of simulation. You can raise them with
``+qps=N`` and ``+msgs=N``. The defaults post 768 receive WQEs at once at 200G
and 1,536 at 400G, against a pool of 1,536 entries in both builds, so they
reach the pool's doorbell cut (384 credits free) only at 400G.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus
   * - ``top_rq_many_200g``, ``_400g``
     - 128 QPs with 6 (200G) or 12 (400G) receives each, all posted before
       the Sends. Send and Send with Immediate of 0 to 1,200 bytes at PMTUs
       of 256 to 1,024 bytes, so both one-packet and multi-packet messages.
   * - ``top_rq_many_burst_200g``
     - ``top_rq_many_200g`` with all 128 send doorbells rung at once
       (``+wave=0``).
   * - ``top_rq_many_cold_200g``
     - The same without loading the contexts of side a first, so that its
       send doorbells miss the cache at once.
   * - ``top_rq_many_lossy_200g``
     - The same over 64 QPs on a link that drops and duplicates 0.4% of the
       frames each way and corrupts 0.2%.
   * - ``top_rq_refill_200g``, ``_400g``
     - 32 QPs stream 8 (200G) or 16 (400G) Sends each into posted receives,
       while 8 QPs get four Sends each and no receive. After an RNR NAK per
       late QP one receive each is posted, and after further RNR NAKs the
       rest. RNR retry is unlimited, and no NAK-sequence is allowed.
   * - ``top_rq_evict_200g``, ``_400g``
     - 1,152 QPs, one Send each, more than the 1,024 context slots. The even
       QPs post their receive before the Sends start, the odd QPs once the
       first Send is on the wire, so that slots are evicted while receive
       WQE reads are in flight. Side b must evict contexts.
   * - ``top_srq_many_200g``, ``_400g``
     - 64 QPs, the even ones on their own RQ and the odd ones spread over
       SRQs 5, 6 and 7. The first SRQ has a limit above the count it ends
       with, the second a limit equal to it and the third none. Each SRQ
       must give out exactly its first WQEs, each once, every QP must take
       SRQ WQEs of rising index with ``WQE_IDX`` naming the ring entry, and
       EQ 0 of side b must hold one SRQ limit event for the first SRQ and
       nothing else.
   * - ``top_srq_many_nolimit_200g``
     - The same with every limit zero, over the lossy link. No event is
       allowed.
   * - ``top_rq_flush_busy_200g``, ``_400g``
     - While 32 QPs stream Sends, firmware moves two QPs of side b to ERR with
       ``ERROR``: one with 12 receives and no Send, one that has completed 4
       Sends into 12 receives. Two receives are then posted to the first.
       Every receive not consumed must complete with status 5, ``OPCODE``
       128, ``BYTE_LEN``, ``IMM`` and ``FLAGS`` zero and its own ``WR_ID``
       and ``WQE_IDX``, in posting order, and ``QP_ERR`` must stay zero.

The receive completion rates printed so far are listed below. They count the
receive CQEs that the polls of side b found, over the cycles from the first
send doorbell to the last of them. The rows marked as before the pool were measured on the
RTL with per-slot receive windows. The two rows marked with the pool of 512
entries were measured on the RTL with the shared pool and the scheduler's
grant limit, where side b dropped requests for lack of room. In the rows with
the pool of 1,536 entries side b drops none (see the known issues).

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Receive completions per cycle
     - Measured by
   * - 128 QPs, 768 Sends, 200G build, per-slot receive windows
     - 0.045 (768 in 17,187 cycles), 0.051 from the first CQE to the last
     - ``make test T=top_rq_many_200g``
   * - 64 QPs, 384 Sends, half into three SRQs, 200G build, before the pool
     - 0.030 (384 in 12,950 cycles), 0.036 from the first CQE to the last
     - ``make test T=top_srq_many_200g``
   * - 128 QPs, 768 Sends, 200G build, with the pool of 512 entries
     - 0.015 (768 in 52,692 cycles)
     - ``make test T=top_rq_many_200g``
   * - 64 QPs, 384 Sends, half into three SRQs, 200G build, with the pool of
       512 entries
     - 0.0086 (384 in 44,877 cycles)
     - ``make test T=top_srq_many_200g``
   * - 128 QPs, 768 Sends, 200G build, with the pool of 1,536 entries
     - 0.0445 (768 in 17,265 cycles), 0.0508 from the first CQE to the last
     - ``make test T=top_rq_many_200g``
   * - 64 QPs, 384 Sends, half into three SRQs, 200G build, with the pool of
       1,536 entries and SRQ windows of 8
     - 0.0394 (384 in 9,744 cycles), 0.0506 from the first CQE to the last
     - ``make test T=top_srq_many_200g``
   * - 128 QPs, 768 Sends, 200G build, with one arrival event per receive
       WQE read
     - 0.0436 (768 in 17,626 cycles), 0.0496 from the first CQE to the last
     - ``make test T=top_rq_many_200g``
   * - 64 QPs, 384 Sends, half into three SRQs, 200G build, with one
       arrival event per receive WQE read
     - 0.0401 (384 in 9,580 cycles), 0.0517 from the first CQE to the last
     - ``make test T=top_srq_many_200g``
   * - 128 QPs, 768 Sends, 200G build, with a refill at once for binds of
       packets of 256 bytes or more
     - 0.0450 (768 in 17,055 cycles), 0.0515 from the first CQE to the last
     - ``make test T='^top_(rq|srq)_many_200g$'`` on ``6c0c64d``
   * - 64 QPs, 384 Sends, half into three SRQs, 200G build, with a refill at
       once for binds of packets of 256 bytes or more
     - 0.0402 (384 in 9,563 cycles), 0.0518 from the first CQE to the last
     - ``make test T='^top_(rq|srq)_many_200g$'`` on ``6c0c64d``
   * - 128 QPs, 1,536 Sends, 400G build, with the pool of 1,024 entries
     - 0.0455 (1,536 in 33,763 cycles), 0.0485 from the first CQE to the
       last, 333 requests dropped for lack of room
     - ``make test T=top_rq_many_400g``
   * - 128 QPs, 1,536 Sends, 400G build, with the pool of 1,536 entries
     - 0.0619 (1,536 in 24,804 cycles), 0.0676 from the first CQE to the
       last, 37 requests dropped for lack of room
     - ``make test T=top_rq_many_400g``
   * - 40 QPs, 288 Sends, 8 QPs first refused with RNR NAKs (16 in all),
       200G build, before the pool
     - 0.014 (288 in 20,308 cycles), 0.017 from the first CQE to the last
     - ``make test T=top_rq_refill_200g``
   * - 32 QPs, 260 Sends and 22 flushed receives, 200G build, before the pool
     - 0.035 (282 in 8,128 cycles), 0.047 from the first CQE to the last
     - ``make test T=top_rq_flush_busy_200g``
   * - 1,152 QPs, one Send each, 590 contexts evicted on side b, 200G build, before the pool
     - 0.0068 (1,152 in 170,600 cycles), 0.0078 from the first CQE to the
       last
     - ``make test T=top_rq_evict_200g``
   * - The same, 400G build
     - 0.0069 (1,152 in 168,123 cycles), 0.0080 from the first CQE to the
       last
     - ``make test T=top_rq_evict_400g``

Requester records under load
----------------------------

The ``top_rec_*`` tests fill the 8,192 shared in-flight WQE records of side
a. Side a sends on 16 QPs and side b answers, and the link holds every frame
from side b, so no WQE of side a is acknowledged until the test releases
them. A record is taken at a WQE's first packet and freed when the WQE
completes, so the request frames that reach the link while responses are
held give the records in use. Side a reads host memory with a latency of 64
cycles (``+read_latency=N``), because a QP starts at most four WQEs per host
read latency and at the default 480 cycles the fill would take several times
as long. Messages are RDMA Writes of 0 to 200 bytes at a 256-byte PMTU, so
each is one packet, and a quarter of them are signaled. Sends are left out
because side b binds receive WQEs far more slowly than side a can send them
(see :doc:`known_issues`), so they would throttle the release instead of the
records. The ACK timeout exponent is 5 (131 us), longer than any hold, and the
bench watchdog is 80,000 cycles, so that a request that side b drops as the
last of its QP is resent after a timeout.

Each test checks every completion of both sides against the reference model
in posting order per queue, compares the memory of side b with the model
byte for byte, and checks ``CQE`` of each side against the completions
matched. On a clean link, side a's ``TX_REQ`` must equal the request
packets of the model, and ``RETRANSMIT``, ``TIMEOUT``, ``NAK_RX`` and
``QP_ERR`` must be zero. If side b drops a frame for lack of room, the
resends it causes are allowed and the count is printed. Side a can also drop
responses for lack of room when the held responses arrive together, and a
QP whose last ACK is lost resends after the ACK timeout. When only side a
drops, ``NAK_RX`` must be zero, ``RETRANSMIT`` must equal ``TIMEOUT``, and
side b's ``RX_DUP`` must equal the request packets that side a sent beyond
those of the model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``top_rec_fill_200g``, ``_400g``
     - ``REC_CAP`` 512 and 520 WQEs on each QP. While responses are held,
       each QP must send exactly its first 512 WQEs, so all 8,192 records
       are in use. After the release the last 8 WQEs of each QP go out as
       records free. Then 128 WQEs each are posted to two QPs in turn, one
       doorbell pair per WQE pair, while responses are held again. Both QPs
       must send all of them before the release.
   * - ``top_rec_cap_max_200g``
     - ``REC_CAP`` 8,192 and 520 WQEs on each QP, 128 more than the pool
       holds. The test prints how many WQEs were sent while responses were
       held and checks that every WQE completes once they are released.
   * - ``top_rec_gbn_lossy_200g``
     - ``REC_CAP`` 512 and 520 WQEs on each QP, where every 32nd WQE of the
       first QP is a Write of three packets. The link holds the frames of
       both directions, and the test passes every request on to side b
       except the Write Middle of the first such Write from SSN 400 on. Once
       all 8,192 records are in use, both directions are released, and the
       link drops and duplicates 0.2% and corrupts 0.1% of the frames each
       way, with seed 5 (``+link_seed=N``). The NAK-sequence for the lost
       packet rewinds side a inside the Write, unless side b dropped an
       earlier request of that QP for lack of room, and the test does not
       see which PSN the rewind starts at (see :doc:`known_issues`). Side b
       must send a NAK-sequence, side a must resend, and the recovery rules
       of ``top_lossy`` apply (``QP_ERR`` and ``NAK_ERR_TX`` zero,
       ``RX_BAD_ICRC`` equal to the corrupted frames).
   * - ``top_rec_flush_200g``
     - ``REC_CAP`` 512 and 520 WQEs on each QP, half of them signaled. With
       every record in use, firmware issues ``ERROR`` to the first QP, whose
       512 WQEs in flight and 8 unsent WQEs must all complete with status 5
       in posting order. The memory that its Writes target is not checked,
       because side b may have dropped any of them before the flush. A
       seventeenth QP then posts 256 WQEs and must send all of them while
       the other responses are still held, on the records the flush freed. Last, the held responses are released, including
       those for the QP in ERR, which must change nothing. ``QP_ERR`` stays
       zero.
   * - ``top_rec_cq_hold_200g``
     - One QP posts 800 signaled one-packet Writes while side a's host
       memory takes no writes, so the completion engine cannot write CQEs
       and the requester's completion requests fill its input queue (4
       entries and a spill queue of 512). Every request must still be sent.
       The writes are then released, and all 800 completions must arrive
       in posting order with the counters of a clean run. The test holds
       the requester's and the responder's completion ports of
       ``bsr_cq`` apart, because only the requester's fills.

Forward progress
----------------

The ``top_progress_*`` tests drive the loops of the forward-progress table in
``doc/interface.rst`` to their full queues in the back-to-back bench. Each
holds an input of side a's ``bsr_req_comp`` from the bench for a while by
forcing the unit's admission term for that input low (``room_ap_reg`` for
appends, ``new_item_open`` for items). The port nets are left alone, because
the sending unit shares them and its checkers would see its own valid fall. The bench watchdog (200,000 idle cycles) and the cycle limit stay on,
and every completion and the final memory are checked against the reference
model.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``top_progress_tx_loop_200g``, ``_400g``
     - 24 QPs each send one two-packet Write, and four request frames are
       lost, so NAK-sequences and rewinds follow. Once twelve frames are on
       the link the appends are held for 6,000 cycles (``+hold_cycles=N``)
       and two more Writes per QP are posted, so all 16 sessions wait on
       their appends while the ACKs and NAKs of the first round come back.
       The test checks that all sessions were taken at once and that
       ``bsr_req_tx`` took CREDIT items while the appends were held, and
       prints the REWIND items taken. ``QP_ERR`` must stay zero.
   * - ``top_progress_comp_events_200g``
     - 33 QPs per side at a QPN stride of 128 share one cache set, and each
       sends one Send or Write of 200 to 2,000 bytes. Sixteen request frames
       are lost, and the ACK timeout exponent is 1, so many timers fall due
       together while evictions make responses replay. The items of
       ``bsr_req_comp`` are held three times for 3,000 cycles each, which
       fills its owner queue in the cache. At least one timeout and one
       eviction must occur, and ``QP_ERR`` must stay zero.
   * - ``top_progress_grant_back_200g``, ``_400g``
     - 48 QPs per side at a QPN stride of 128 share one cache set, more than
       it has ways and wait entries, and each sends three Writes of 500 to
       4,000 bytes. The GRANTs of QPs whose contexts were evicted miss
       while the wait entries wait for victim ways that sessions and queued
       items pin, and the items of ``bsr_req_tx`` are also held three times
       for 3,000 cycles each (forcing ``u_items.take_item`` low). At least
       one GRANT must be sent back to the scheduler, at least one eviction
       must occur, and ``QP_ERR`` must stay zero. The rows send 1,208 and
       2,629 GRANTs back (the test prints the count of each hold).
   * - ``top_progress_comp_refused_200g``, ``_400g``
     - 48 QPs per side in one cache set send two Sends or Writes of 200 to
       3,000 bytes each, one request frame in three of the first 72 is
       lost, and the ACK timeout exponent is 1. Four times, the items of
       ``bsr_req_comp`` are held for 4,500 cycles and those of
       ``bsr_req_tx`` for the first 3,000 of them. The test prints the
       refusals of the cache source of ``bsr_req_comp`` and the most slots
       with feedback pending in it, and side a must refuse at least one
       miss for want of a wait entry, evict at least one context and time
       out at least one request. The watchdog is 40,000 idle cycles, and at
       a hang the test prints side a's event queue, the blocked sources and
       the wait entries. Before the feedback of ``bsr_req_comp`` was merged
       per slot, both rows hung (``doc/known_issues.rst``).

The unit case ``req_tx_grant_decline`` (both builds) raises the scheduler's
grant limit to 64 in the unit bench, holds every append, and checks that
GRANTs are declined and that a CREDIT of each of 24 QPs is taken within
2,000 cycles. Run against the three transmit files before the decline, the
case fails, because no CREDIT is taken while the appends are held.

The unit case ``qpc_owner_wait`` (both builds) holds the owner queue of
``bsr_req_comp`` while 28 timer items for it (four of them for a QP that
misses) wait ahead of 20 credits for ``bsr_req_tx`` (four of them replayed
after a miss). Every credit must reach its owner while the queue is held,
at least one item must go back to its source, and after the release every
timer item must arrive in order.

The local lane no longer stalls on a full owner queue, so the unit case
``qpc_stall_match_net`` stalls the network lane instead. With the owners
not ready and a wait open for one QP, 16 ACKs of a resident QP alternate
with 16 ACKs of the waiting QP. Every ACK of the resident QP must reach its
owner in order once the owners are released, so a wait match that leaks
from one lookup stage into the stalled one is caught.

Reset at the ports
------------------

The ``top_reset_port_*`` tests run one engine against the scripted peer and
reset it twice. The first reset comes while the engine is idle. The second
comes while six Sends of 3,000 to 3,500 bytes are on the wire, a 1,500-byte
frame is half way through the receive port and an ACK with two duplicates
waits behind it. Each time the accesses of the test are queued while ``rst``
is held, so that they are on their ports in the first cycle after ``rst``
falls and no other port is used in that cycle. The engine is then
configured, and three Sends of 100, 2,500 and 0 bytes are sent, acknowledged
and completed as the reference model predicts. The reset checker of
:doc:`testbench` is bound throughout. Each test runs in both builds
(``_200g`` and ``_400g``).

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Test
     - Access in the first cycle
     - Checks
   * - ``top_reset_port_write``
     - Write of ``CTX_BASE_LO`` with the address of the context area
     - AW and W taken in the second cycle with OKAY, the value reads back,
       and the configuration after it leaves ``CTX_BASE_LO`` alone, so the
       Sends depend on the write
   * - ``top_reset_port_read``
     - Read of ``ID``
     - Taken in the second cycle with OKAY and ``0x42535201``
   * - ``top_reset_port_frame``
     - A Send Only frame for a QP whose context reads as RESET
     - Beat taken in the first cycle, ``RX_FRAMES`` and ``RX_DROP_QP`` equal
       to 1 after 3,000 cycles
   * - ``top_reset_port_doorbell``
     - SQ doorbell of a QP whose context was written at ``QPN*256``, where
       the reset value of ``CTX_BASE`` points, with one zero-length
       unsignaled Send in its ring
     - OKAY, taken no earlier than the second cycle. Once the tables are
       loaded and the scheduler is enabled the Send leaves as the model's
       packet, and the Sends after it complete. ``CTX_BASE`` stays 0.
   * - ``top_reset_port_all``
     - The read, the frame and the doorbell above, together
     - As for each of them

``top_reset`` already presents register reads and a frame together in the
first cycle after a quiet reset and after a reset in traffic, in both builds.
The tests above add a register write and a doorbell, present each access
alone, and present every kind of port together. The register port is idle
when the reset is asserted, because the register bus model waits for the
response of every request it has issued.

Back-to-back responses at the requester
---------------------------------------

The ``top_req_b2b_*`` tests drive one QP with a 256-byte PMTU against the
scripted peer. The peer hands each group of response frames below to the
MAC model at once with ``back_to_back`` set, and the test checks on the
receive port that every frame of the group starts in the cycle after the one
before it ends. Requests, resent requests, completions and Read data are
checked against the reference model. Each test ends with no frame for 3,000
cycles, and ``TIMEOUT``, ``QP_ERR`` and ``RX_NO_ROOM`` must be zero. Each runs
in both builds.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Test
     - Work requests and frames back to back
     - Checks
   * - ``top_req_b2b_ack_nak``
     - A Send of one packet, a Send of three and a Write of two. The ACK of
       the first Send, then a NAK-sequence at the second packet of the
       second Send.
     - SSN 1 completes, the resend starts at the NAK's PSN, the rest complete
       on a final ACK, ``NAK_RX`` and ``RETRANSMIT`` 1
   * - ``top_req_b2b_two_acks``
     - A Send, a Send of two packets, a Send with Immediate and a Write. ACKs
       with MSN 1 and 2, and later ACKs with MSN 3 and 4.
     - The WQEs of each pair complete, ``RETRANSMIT`` 0
   * - ``top_req_b2b_read_last_ack``
     - A Read of three responses and a Send. Read Response Last, then the
       ACK of the Send. Then a one-packet Read and a Send: Read Response
       Only, then the ACK of the Send.
     - Read data placed, both WQEs of each pair complete, ``RETRANSMIT`` 0
   * - ``top_req_b2b_ack_skip_read``
     - Two Sends, a Read of three responses, a Send and a Write of two. The
       ACK of the first Send, then an ACK with MSN 5 at the Write's last
       PSN, which is an implied NAK. Later the three Read responses and a
       final ACK, all four back to back.
     - SSN 1 and 2 complete, the Read and every request after it are resent
       from the Read's PSN, everything completes after the responses,
       ``RETRANSMIT`` 1
   * - ``top_req_b2b_rnr_ack``
     - Three Sends. An RNR NAK with timer code 1 (10 us) at the second, then
       an ACK of the first, which is below the oldest unacknowledged PSN and
       must be dropped. After the resend, the ACK of the second and an RNR
       NAK at the third.
     - SSN 1 and then SSN 2 complete. Each resend comes no earlier than
       10 us after its group and no later than 10 us rounded up to whole
       ticks, plus two ticks and 2,000 cycles. ``RNR_RX`` 2, ``NAK_RX`` 0.

Responses at once behind a held ACK
-----------------------------------

``top_rd_at_once_200g`` and ``_400g`` drive one QP with a 1,024-byte PMTU
against the scripted peer, which answers each Read and Atomic as soon as the
test has taken the request and holds the ACK of the WQE in front of it. The
peer hands the responses of each group to the MAC model together, so they
reach the requester completion unit a few cycles apart, right behind the last
response of the earlier Read.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Group
     - Work requests and responses
     - Checks
   * - First
     - A Read of 64 bytes, a Send with Immediate and a Read of 108 bytes. A
       Read Response Only for each Read, the second with the MSN of all
       three.
     - All three complete, the 108 bytes are placed
   * - Second
     - A Read of 64 bytes, a Write of two packets and a Fetch-and-Add. A
       Read Response Only, then the Atomic Acknowledge with the MSN of all
       three.
     - All three complete, the original value is written
   * - Both
     -
     - No frame for 3,000 cycles after the last response, ``TIMEOUT``,
       ``RETRANSMIT`` and ``QP_ERR`` zero, memory as the model predicts

SRQ limit event
---------------

The ``top_srq_limit_*`` tests check the SRQ limit event of side b from the
SRQ rules of the interface specification, with side a sending Sends and Sends
with Immediate of up to 1,500 bytes into SRQ WQEs of 1,500 bytes. The test
counts the WQEs left in each SRQ from its doorbells and from the receive
completions, so it knows which bind must raise the event. It sends in steps,
drains every completion after each step and waits 3,000 cycles more, and
then compares the new entries of EQ 0 with the events that the rules allow.
Within a step the events may come in any order. Every step also checks the
``EQE`` and ``MSIX`` counters, and every receive CQE of an SRQ must carry the
``WQE_IDX`` at which its WQE was posted, counted from the last write of the
SRQ entry. The reference model checks every completion and the final memory
image as in the other top-level tests.

A bind that finds both places for limit events taken may leave its event to
the next bind of the SRQ. In ``top_srq_limit_burst_*`` every crossing is
followed by later binds of the same SRQ. In the other tests a step crosses
the limit of at most one SRQ, so both places are free.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and expected result
   * - ``top_srq_limit_200g``, ``_400g``
     - SRQ 9 with limit 8 and 12 WQEs, beside SRQ 10 with limit 0 and 4
       WQEs, four QPs on each. EQ 0 has MSI-X enabled on vector 3 and is
       armed before the steps that expect an event. Four binds raise nothing
       and the fifth raises one EQE of type 4, source 9, in the producer
       slot with the owner bit set, followed by one write of the vector's data
       to its address. Six WQEs posted by a doorbell and six binds raise
       nothing, and emptying SRQ 10 raises nothing. The SRQ 9 entry is then
       written with limit 4 and six WQEs posted, whose completions must
       carry ``WQE_IDX`` 0 upwards. Two binds raise nothing and the third
       raises the event. Last, limit 10 with four WQEs posted raises nothing
       until the first bind. Each EQ 0 slot up to the last event is written
       once, and no other slot is written.
   * - ``top_srq_limit_burst_200g``, ``_400g``
     - SRQs 9 to 12 with 24 WQEs each and limits 16 to 19, four QPs on each,
       and 64 Sends rung at once, 16 per SRQ. EQ 0 must hold exactly one
       event for each SRQ.
   * - ``top_srq_limit_eq_200g``
     - EQ 0 of two entries without MSI-X. An event raised while EQ 0 is not
       valid is dropped, and the SRQ stays disarmed once EQ 0 is valid. Two
       SRQs fill EQ 0, and the event of a third SRQ is dropped and puts EQ 0
       in error. A consumer doorbell and a rearmed SRQ do not bring it out,
       so the next event is dropped too. After EQ 0 is written again, the
       SRQ that met it full raises nothing until its entry is written again,
       and then raises its event in slot 0 of the new ring.
   * - ``top_srq_limit_flush_200g``, ``_400g``
     - SRQ 9 with nine QPs. In each of eight rounds the SRQ is written with
       limit 4 and six WQEs, and one QP binds two. Its third Send crosses the
       limit while firmware moves an idle QP of the SRQ to ERR with
       ``ERROR``, started 0 to 2,000 cycles after the doorbell of that Send,
       so that the command lands before the bind in some rounds and after it
       in others. EQ 0 must receive the limit event (type 4, source 9) and
       the last-WQE event (type 3, source QPN of the idle QP) in either
       order, and nothing else. The test prints the cycles of the two EQE
       writes.
   * - ``top_srq_limit_lossy_200g``
     - SRQ 9 with limit 16 and 40 WQEs, four QPs, over a link that drops 1%
       of the frames each way, duplicates 15% and corrupts 0.5%. Twenty-four
       Sends leave exactly 16 WQEs and must raise nothing, because a
       duplicate must not bind again. Eight more raise one event. The SRQ
       must have given out exactly 32 WQEs, and side b must have seen
       duplicates.
   * - ``top_srq_limit_rnr_200g``
     - SRQ 9 written with limit 4 and no WQE, and two Sends that draw RNR
       NAKs. Nothing may be raised before the WQEs are posted. Three WQEs
       are then posted, the retried Sends bind two, and the first of these
       binds raises the event. A third bind raises nothing.

Minimum-frame rate
------------------

The ``top_minrate_*`` tests offer 8,192 frames from the scripted peer to
resident QPs of the 200G build, round robin over the QPs, one every 1.613
cycles. The contexts are loaded with ``LOAD`` and every receiving QP takes one
Send before the burst, so that its receive WQEs are on chip as well. The
host read and write latencies are 480 cycles (1 us). A frame with a 2-byte
payload is 62 bytes long after its pad, so the MAC model is run slightly
above 200 Gb/s (205) to keep the rate of 60-byte frames. Every completion
and receive buffer is checked against the reference model. Each row prints:

- the frames offered, the cycles they took and the rate;
- the fraction of cycles in which AW and W handshake, while the frames
  arrive and over the burst and its completions;
- the most host writes (AW to B) and reads (AR to the last R) in flight;
- the deepest wait it sees at the ports, as the most frames taken at the
  receive port and not yet matched by a CQE write, and the longest time one
  waited. Frames are matched with CQE writes in arrival order, so the
  figure means something only in a row that drops nothing and writes one
  CQE a frame. A dropped, resent or out-of-sequence frame, and a Write Only
  frame, stays unmatched;
- every statistics counter that is not zero.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Frames and completions
     - Pass rule
   * - ``top_minrate_ack``
     - ACKs of zero-length Sends, 64 QPs, one send CQ. The Sends leave
       first and the link holds them.
     - No frame dropped, every CQE
   * - ``top_minrate_ack_cqs``
     - As ``top_minrate_ack`` with a send CQ per QP
     - As above
   * - ``top_minrate_send``
     - Send Only with a 2-byte payload, 64 QPs, one receive CQ
     - No frame dropped, out of sequence or duplicate, every CQE and byte
   * - ``top_minrate_send_cqs``
     - As ``top_minrate_send`` with a receive CQ per QP
     - As above
   * - ``top_minrate_send0_cqs``
     - Zero-length Send Only, a receive CQ per QP
     - As above
   * - ``top_minrate_send_1k``
     - 2-byte Sends over 1,024 resident QPs, eight each, every QP with its
       own RQ and one receive CQ. The warm-up Sends go in waves of 64 QPs.
     - As above
   * - ``top_minrate_mix``
     - ACKs, 2-byte Sends and zero-length Sends, a third of the 64 QPs each
     - As above
   * - ``top_minrate_straddle``
     - 2-byte Sends whose receive buffers start on the last byte of a
       64-byte line, so every payload takes two write beats. The peer runs
       go-back-N: it resends from each NAK-sequence PSN, and from the oldest
       unacknowledged PSN of every QP when no frame comes for 6,000 cycles.
     - Measured. Every Send completes exactly once and every byte is as the
       model predicts. The row prints the drops and the resends.

``top_minrate_write`` keeps its 2,048 zero-length Write Only frames, which
take two beats each, at the 200G setting of the MAC model.

Reads and Atomics of many QPs
-----------------------------

These tests drive the responder from the scripted peer. A port monitor
assembles every frame at the engine's MAC ports. When a Read Response Last or
Only, or an Atomic Acknowledge, leaves the engine, it frees the request's
place against ``MAX_IRD`` in the reference model, as the specification frees
it when the request is answered in full. The tests keep 16 requests of a QP
in flight by sending the next one only once the model has freed a place, so
the model and the engine agree on every request. Every response frame is
checked against the model in opcode, PSN, MSN bounds, syndrome and payload,
the response rings and the memory image are compared at the end, the atomic
write checker counts the writes to every Atomic target, and the capture is
matched with the model's packet log (see below).

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Stimulus
     - Pass rule
   * - ``top_rd_ird_many_200g``, ``_400g``
     - 64 QPs with 32 requests each, 16 in flight: three Reads of 8 to
       4,096 bytes for every Fetch-and-Add. Beside them 64 other QPs take 16
       Writes of 1 KB and Sends of 200 bytes, one message every 16 cycles.
     - ``RX_NO_ROOM`` zero, every response and receive completion as the
       model predicts, and every Write or Send acknowledged within two host
       write latencies of its arrival at the receive port. The row prints
       the largest gap.
   * - ``top_rd_long_short_200g``
     - Four QPs with one Read of 1 MB each at a 4 KB PMTU, and eight QPs
       with 24 Reads of 8 bytes each, one at a time, started while the long
       Reads run. The transmit port is held to line rate.
     - Every short Read answered within the wire time of one long Read
       (20,132 cycles at 200G). The row prints the mean and largest
       latency from the request to its response at the port.
   * - ``top_rd_dup_gbn_200g``
     - 16 QPs with a 256-byte PMTU, each taking a Read of four packets, a
       Fetch-and-Add, a Read of three packets and a Send. Each QP then goes
       back to the third packet of its first Read and sends everything
       again: a partial re-read with its own RETH, the duplicate Atomic, the
       whole second Read and the Send.
     - The re-read answers exactly the last two packets, the duplicate
       Atomic returns the original value without a second write, the Send
       is acknowledged again and completes once
   * - ``top_loop_atomic_200g``, ``_400g``
     - 32 QPs. 16 of them send 4 Fetch-and-Adds each to one shared address,
       and the other 16 send 16 each to an address of their own, up to 16 in
       flight per QP. Every host write takes 200 to 1,000 cycles to its B
       response. The watchdog is 40,000 cycles.
     - Every Atomic answered. The originals of the shared address chain
       from its initial value, one step per Atomic, so each executed once
       and in some serial order. The QPs on their own addresses finish
       before the shared ones. The row prints both rates.

Forward progress
----------------

These tests run two engines back to back in both builds under a cycle
watchdog of 40,000 cycles without a handshake on any port, so a hang fails
the row. Every completion and watched byte is checked against the model, and
the capture is matched with ``--allow-recovery``.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Stimulus
     - Pass rule
   * - ``top_loop_tx_200g``, ``_400g``
     - 24 connections. Side a posts on each a Write of 16 KB, a Read, a
       Write of 12 KB, a second Read, a Write of 16 KB and a Send, with
       ``MAX_ORD`` 1 so the second Read waits for the credit of the first.
       Side b posts a Write and a Send on each. The link drops 0.5% of the
       frames each way, which draws NAK-sequence errors and rewinds while
       credits are due. ACK timeout code 2.
     - As above, ``RETRANSMIT`` not zero on side a, no Read beyond ORD
   * - ``top_loop_evict_200g``, ``_400g``
     - 20 connections with a QPN stride of 128, so that the QPs of each side
       share one cache set of eight ways. Each side posts two Reads, a Write
       and a Send on each. The link drops 3% and duplicates 1% each way, and
       the ACK timeout code is 1, so timeouts, rewinds and duplicate Reads
       come while contexts are evicted.
     - As above, ``CTX_EVICT`` not zero on either side, ``TIMEOUT`` not
       zero on at least one side

Soak
----

The soak rows run every operation type at random over many connections, with
start PSNs within 16 of 2^24, on fixed seeds. Each bench has 20 seeds in each
build. A row's seed drives the traffic, and in the two-engine bench also the
link faults (``+link_seed``). The rows are marked ``regress``, so only ``make
regress`` runs them. You run the seeds of one bench and build with, for
example:

.. code-block:: shell

   make test T='^top_soak_b2b_s[0-9]+_200g$' JOBS=2

In both benches most messages carry 1 to 200 bytes. One in twenty is empty,
one byte short of the PMTU, exactly one PMTU, one byte over it, or two to
three PMTUs long, so every PMTU sees single and multi-packet messages while
the memory models stay small. 60% of the WQEs are signaled, and each QP has a
``MAX_ORD`` of 1, 2, 4 or 16.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Stimulus
     - Pass rule
   * - ``top_soak_b2b_sN_200g``, ``_400g`` (N = 1 to 20)
     - Two engines over the lossy link, which drops 1% of the frames,
       duplicates 1% and corrupts the ICRC of 0.5% in each direction. 64
       connections, IPv4 and IPv6, PMTU 256 to 4,096, and 200 messages each
       way on each connection, drawn from the seven operations.
     - As ``top_b2b_mix``: every completion and watched byte as the model
       predicts, each receive CQE slot written once per pass of the ring,
       ``RX_BAD_ICRC`` equal to the corrupted frames delivered, no QP in
       ERR, no Read or Atomic beyond ORD, capture check with
       ``--allow-recovery``
   * - ``top_soak_peer_sN_200g``, ``_400g`` (N = 1 to 20)
     - One engine as requester against the scripted responder. 64 QPs, PMTU
       256 to 4,096, ACK timeout code 4, 200 WQEs each drawn from the seven
       operations. The responder answers in PSN order with ACKs (30% of them
       held and merged into the next), Read responses from its memory pattern
       and Atomic Acknowledges executed once per PSN. At the first packet of
       3% of the Sends it sends an RNR NAK with timer code 1 (once per
       message) and drops the requests that follow until the resend. It
       sends 2% of its ACKs and responses twice. A resent request is
       answered again: an ACK, a Read from its own RETH, an Atomic from the
       replay table.
     - Every request equal to the model's packet at its PSN, payload
       included, every completion and watched byte as predicted,
       ``RNR_RX`` equal to the RNR NAKs sent less at most ``RX_NO_ROOM``, no
       ``TIMEOUT`` unless ``RX_NO_ROOM`` is not zero, no QP in ERR, no ORD
       violation, no frame after the last completion, capture check of the
       engine's direction with ``--allow-recovery``

Throughput and pacing measurements
----------------------------------

These rows measure figures that have no target. Each prints its figure and
passes when every completion and byte is as the model predicts. The
single-QP rows hold the host latency at 480 cycles (1 us) each way and the
node that sends the payload to line rate, and they measure at that node from
15% to 75% of the payload. The wire rate counts each frame as its length,
at least 60 bytes, plus 24 bytes, as the MAC model does.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Stimulus
     - Printed
   * - ``top_qp_rate_write_200g``, ``_400g``
     - One connection, 16 RDMA Writes of 64 KB at a 4 KB PMTU from side a
     - Wire rate in percent of the line, payload rate in Gb/s and in
       percent of the line
   * - ``top_qp_rate_read_200g``, ``_400g``
     - One connection, 16 RDMA Reads of 64 KB at a 4 KB PMTU from side a.
       Side b sends the responses and is measured.
     - As above
   * - ``top_cc_pacing_many_400g``
     - 32 QPs of side a, each paced at a fixed rate of 1/128, 1/96, 1/80 or
       1/64 of the line in turn (0.37 of the line together), with 16 KB
       Writes at a 4 KB PMTU, a quantum of 4 KB (one packet a session), a
       bucket of 16 KB, no rate increase, and side a held to line rate.
       Every QP starts with a full bucket, so the window opens 32 ticks of
       1.024 us after the doorbells and lasts 64 ticks. Each QP's rate is
       its payload from the start of its first packet in the window to the
       start of its last, over that time.
     - Each QP's payload rate against its set rate times 4,096/4,160, and
       their range. The row fails when a QP exceeds its set rate by more
       than 1% plus two ticks of the rate over its span.

Capture check
-------------

The reference model logs every packet it predicts, requests and the
responses that are not plain ACKs: Read responses and Atomic Acknowledges in
both benches, and the NAKs it predicts for a scripted peer.
``dv/top/check_capture.py`` matches tshark's decode of the capture with that
log. On a clean link the Read responses and Atomic Acknowledges of each flow
must be the model's, in order. With ``--allow-recovery`` each must be one the
model sent, or a response of a Read restarted inside its range (First or
Middle for a Middle, Last or Only for a Last), every one of the model's must
appear, and a Read request inside a model Read's range must carry the RETH of
a restart at that PSN. The AETH MSN of a response must be at least the MSN
after its request and at most the flow's last. A predicted NAK must appear
with its PSN and syndrome. Against the scripted peer only the engine's
direction is judged (``--direction``). The ``top_b2b_mix_*`` and
``top_soak_*`` rows, the rows above and the ``top_rd_ird_many``,
``top_rd_long_short``, ``top_rd_dup_gbn`` and ``top_loop_atomic`` rows run
it. Any other row of the scripted peer runs it after its test, with
``--allow-recovery``, when the row gives ``+capture_check``.
:doc:`known_issues` lists the rows of both benches that do not run it.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Point
     - Event
     - Where
   * - C1
     - PSN wraps from 0xFFFFFF to 0 inside a message, on transmit and
       receive
     - ``req_tx``, ``resp``, top
   * - C2
     - An ACK retires several WQEs at once (coalesced)
     - ``req_comp``, top
   * - C3
     - A coalesced ACK's MSN passes an outstanding Read
     - ``req_comp``
   * - C4
     - A duplicate request, and an out-of-sequence request with and without a
       NAK already sent
     - ``resp``
   * - C5
     - Every wait entry busy while a further miss arrives on each port
     - ``qpc``
   * - C6
     - A replay and a new item of the same QP in the same cycle
     - ``qpc``
   * - C7
     - Eviction of a slot whose QP has records in flight
     - ``qpc``, top
   * - C8
     - Two QPs bind WQEs of one SRQ in consecutive cycles
     - ``resp``
   * - C9
     - SLVERR on a payload read, a placement write, a CQE write and a
       writeback
     - ``dma``, ``qpc``, ``resp``, top
   * - C10
     - Each PMTU with a message of 0, below, exactly one and several PMTUs
     - ``req_tx``, top
   * - C11
     - Reset asserted in mid-traffic, and an access on every port in the first
       cycle after it
     - every unit test, top
   * - C12
     - Back-to-back minimum frames at one per cycle
     - ``parse``, top
   * - C13
     - Several writes open on one AWID and several reads open on one ARID,
       with an error response among them
     - ``dma``

Completion waits and CQE pairing
--------------------------------

These unit tests run the completion engine testbench with one check selected
by a plusarg. The testbench's host model issues writes of other clients at
one a cycle with a latency of 300 to 340 cycles, which keeps the host write
queue above the pairing threshold of 128 writes. The reference splits every
CQ write into its entries and checks each one for its slot, content and order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and expected result
   * - ``cq_pair_200g``, ``cq_pair_400g``
     - A CQE in the first half of a 64-byte block is held and leaves in one
       64-byte write with the next CQE of its CQ. A held CQE leaves alone
       within 24 cycles once the queue falls below the threshold, after a
       consumer doorbell, after an arming doorbell (the next CQE raises the
       event, the released one does not) and after a table write that moves
       the ring (the held CQE goes to the old ring). A CQE without a partner
       is held between 2,048 and 2,072 cycles with the queue above the
       threshold throughout, and the test prints that longest hold. 400
       CQEs on three CQs under load keep their order and content. The 200G
       row starts ``bsr_cq_pair`` from random register values.
   * - ``cq_wait_fill_200g``
     - One write completes after 4,000 cycles, and 450 receive completions
       wait for it. The responder queue takes all of them in at most 600
       cycles with at least 440 in its RAM queue, none is written early, 40
       requester completions pass meanwhile, and all 450 are written in
       order once the write completes.

MSI-X pending bits
------------------

These rows run the completion engine testbench with ``+check=msix_pending``.
The testbench's MSI-X table model drives the mask inputs, and every message
is checked against the address and data that its entry holds when the
message is written.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and expected result
   * - ``cq_msix_pending_200g``, ``cq_msix_pending_400g``
     - Two messages of masked vector 9 set its pending bit and send nothing,
       while a message of vector 3 is sent. After new address and data are
       written into entry 9 and its mask is cleared, exactly one message
       with them follows within 3,000 cycles and the bit clears. An unmask
       with no pending bit sends nothing, and a pending bit survives an
       unmask of one cycle. The 200G row starts ``bsr_cq_eq`` from random
       register values.

Ordering, flush and recovery at the ports
-----------------------------------------

The ``top_fault_*`` tests run one engine against the scripted peer and drive
only legal inputs at the ports of ``bsr_top``. Each runs in both builds
(``_200g`` and ``_400g``). Two knobs of the host memory model shape them:
``hold_writes`` lands the writes to a range late while the writes of one ID
keep their order, and ``add_read_beat_errors`` fails single beats of a read.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``top_fault_overlap_write``, ``_send_write``, ``_write_send``
     - A Write or Send of 3 bytes at ``x`` and a Write or Send of 252 bytes
       at ``x + 2``, both with AckReq, back to back. The first placement
       lands 800 cycles late. When the ACK of the second PSN leaves, byte
       ``x + 2`` must hold the second message's value, and the memory image
       must match the model at the end.
   * - ``top_fault_overlap_read``
     - Two signaled Reads of 256 bytes into ``y`` and ``y + 128``, answered
       in order, the first placement 800 cycles late. When the second Read's
       CQE appears, its 256 bytes must hold its own data.
   * - ``top_fault_overlap_atomic``
     - Two signaled Fetch-and-Adds on one remote word, both returning their
       original value into the same 8 bytes, answered in order. Only the
       first result write lands 800 cycles late. When the second CQE
       appears, the buffer must hold the second original value.
   * - ``top_fault_err_requests``, ``_late``
     - After a warm-up Send, a Send of 6 packets, a Read, a Write, a
       Fetch-and-Add and a Send are rung with a host read latency of 150,
       and ``ERROR`` follows at once or 110 cycles later. Five CQEs with
       status 5 must arrive, no request may leave more than 40 cycles after
       the command is seen done, and none after the flush CQE of its WQE.
   * - ``top_fault_err_payload``
     - After a warm-up Send, two Sends are rung, the payload read of the
       first failing with SLVERR. They complete with status 2 and 5, and no
       request may leave after the first of these CQEs.
   * - ``top_fault_nak_psn``, ``_lost``
     - A Write at ``p`` is acknowledged. The placement of the Write at
       ``p + 1`` (no AckReq) fails with SLVERR 1,500 cycles late, and a Write
       with AckReq follows at ``p + 2``, or at ``p + 3`` with ``p + 2`` lost.
       The only answer must be one NAK with remote operation error at PSN
       ``p + 1`` and MSN 1.
   * - ``top_fault_msix_pending``
     - A receive completion raises an EQE of type 0 on EQ 2, whose vector 9
       is masked. No MSI-X write may land while it is masked, bit 9 of the
       Pending Bit Array (``0x1400``) must read 1, exactly one write of the
       entry's address and data must land within 1,000 cycles of the
       unmask, and the bit must then read 0.
   * - ``top_fault_invalidate_send_first``
     - A Send First without AckReq binds one of two receive WQEs. After
       ``ERROR``, both flush CQEs and ``MODIFY`` to RESET, ``INVALIDATE``
       must be done within 200,000 cycles.
   * - ``top_fault_resp_search``, ``_six``
     - Six QPs with chains of 6 to 16 one-packet Reads, Atomics, Sends and
       Writes, answered in order at a host write latency of 40. The first
       row answers two QPs at a time with 5 cycles between frames, and the
       second all six at once with 3 cycles between frames and Reads of 8
       bytes, which is less than half the line rate. Every WQE must complete
       as the model predicts, nothing may be sent again, and ``RX_NO_ROOM``,
       ``RETRANSMIT`` and ``TIMEOUT`` must stay 0.
   * - ``top_fault_resend_batch``
     - Six WQEs of 13 packets with a host read latency of 480 and a write
       latency of 40. The peer loses the third packet and NAKs the fourth.
       The first resent packet must leave within 150 cycles plus the read
       latency plus 32 cycles of transit.
   * - ``top_fault_resend_budget``, ``_480``, ``_first``, ``_last``,
       ``_mid``, ``_1k``
     - Six WQEs are rung with one doorbell on a fresh QP, with a write
       latency of 40. The link loses one packet, and the peer NAKs it when
       the next one arrives, held back by a delay that grows by one cycle
       in each round. A row runs 64 rounds on 64 QPs, from a delay of 0.
       The batch is a Send and a Write with Immediate of 4 packets each, a
       Send with Immediate of 7 bytes, a Write of 9 bytes, a Send of 2
       packets and a Send of 1 byte, at a PMTU of 256 and a read latency of
       129. The first row loses the third packet of the Write with
       Immediate, ``_first`` and ``_last`` its first and last packet, and
       ``_1k`` the third at a PMTU of 1,024. ``_480`` loses the third at a
       read latency of 480, in 32 rounds with delays from 376 cycles.
       ``_mid`` loses the third of five packets of the fifth WQE of another
       batch at a read latency of 480, in 32 rounds from a delay of 0. At the
       MAC port, the first beat of the first resent packet must leave within
       150 cycles plus the read latency after the last beat of the NAK
       enters, plus one cycle for each cycle with ``m_axis_tx_tready`` low.
       Every WQE must complete once, in order and with status 0, and the
       peer's memory and receive completions must match the model.
       ``+delay_from`` and ``+delay_to`` set other delays.
   * - ``top_fault_flush_beats``
     - Eight Writes are rung with the scheduler off, then ``ERROR``. The
       beats of SQ slots 2 and 3 return SLVERR. Slots 2 and 3 must complete
       with status 5, ``WR_ID``, ``BYTE_LEN`` and ``OPCODE`` zero, and the
       others with their own fields.
   * - ``top_fault_writeback_flush``
     - A Send completes, ``INVALIDATE`` meets a writeback SLVERR (status 6),
       and a new WQE fills the QP again. One EQE of type 5 must follow, and
       no SQ index may complete twice.
   * - ``top_fault_err_order``
     - A Send, a Read of 3 responses and a Send, where the Send gets no
       answer and the Read's first response is a Middle. The CQEs must have
       status 5, 7 and 5, an EQE of type 1 must follow, and no checker may
       fire.
   * - ``top_fault_reset_wready``
     - Register writes whose responses are never taken fill the write
       channels. Reset is asserted while ``wvalid`` waits for ``wready``,
       and the master drops ``wvalid`` with it. No checker may fire, and
       the register port must answer after the reset.
   * - ``top_fault_marks_five``, ``_six_set``, ``_forty``
     - Five QPs in five cache sets, six QPs in one set, or 40 QPs (32 in
       different sets and 8 in one set) each complete a 10-byte Send.
       ``INVALIDATE`` of each QP then meets SLVERR on every write of its
       context writeback and must end with status 6. A Send at SQ index 1
       is rung on each QP in turn, 2,000, 1,000 or 400 cycles apart. No QP
       may send a request after its failed writeback or write a CQE, each
       must write exactly one EQE of type 5 to EQ 0 after its doorbell and
       none before, the peer may execute no Send twice, and ``DMA_ERR``
       must count every SLVERR.
   * - ``top_fault_marks_recreate``
     - A marked QP is filled into ERR by a doorbell and writes one EQE of
       type 5. It is then destroyed from step 3 (``MODIFY`` to RESET and
       ``INVALIDATE``, both done without error), written again and loaded.
       A Send on it must complete with status 0, with no further EQE and no
       CQE of the old WQEs.
   * - ``top_fault_marks_reset``
     - A QP is marked by a failed writeback, and the engine is reset. The
       QP is created again from a rewritten context, and a Send on it must
       complete with status 0 without an EQE of type 5.
   * - ``top_fault_fence_many``, ``_6k``, ``_1k``
     - 640 QPs from 0x2000 (1,024 in ``_1k``) at a PMTU of 256 and the reset
       ``ACK_COALESCE`` of 4 each take an acknowledged 4-byte Write Only, so
       that every context is cached. Every B response then returns 3,000
       cycles (6,000 in ``_6k``) after its last data beat, and the peer
       sends a 4-byte Write Only without AckReq to each QP in turn and then
       a zero-length Write Only with AckReq to each, back to back at the
       200G line rate in both builds (78-byte frames at 400 Gb/s would
       arrive one a cycle, which the 400G build does not take without
       drops). Each QP must send an ACK covering its zero-length Write
       within two B latencies plus 2 cycles per QP of that Write's last
       beat, only once both Writes are in host memory, with the MSN that the
       model gives. No NAK may be sent, no frame may be dropped, no context
       may miss, and the memory image must match the model. ``INVALIDATE``
       of every sixteenth QP, the 404th and the last must then be done
       within two B latencies plus 2,000 cycles, and each written-back
       context must hold the expected PSN after the zero-length Write.
       ``+fence_qps``, ``+fence_b_latency`` and ``+fence_gbps`` set other
       values.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 45 30 25

   * - Target
     - Requirement
     - Measured by
   * - RDMA Write, 4 KB PMTU, 64 QPs, 1 us host latency
     - at least 95% of wire rate, both builds
     - ``top_write_rate_200g``, ``top_write_rate_400g``
   * - Back-to-back minimum RoCE frames, 512-bit build
     - full 200GbE packet rate with contexts resident
     - ``parse_min_frames`` (unit), ``top_min_frames`` and ``top_minrate_*``
       (top)
   * - PSN sequence NAK to first retransmitted packet
     - 150 cycles plus one host read latency
     - ``top_gbn_resend_budget``
   * - ACK timeout accuracy
     - never early, at most one tick late, every QP armed
     - ``timer_full``, ``timer_full_400g``
