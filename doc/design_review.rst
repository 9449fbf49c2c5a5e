Design review
=============

The plan was reviewed before design by reviewers who had no part in it and
saw only the requirements and the plan. They worked concrete cases through it
and reported faults they could show. A second reading of the plan added the
cases from R15 on. Each row gives the failing case, its severity, the fix now
in the design, and the test or run that covers it. A row whose test does not
exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - 95% of 400 Gb/s of 4 KB Writes needs about 372 Gb/s of host reads, more
       than a 512-bit read channel at 480 MHz carries.
     - high
     - The host data width follows the build: 512 bits at 200G, 1,024 bits at
       400G.
     - ``dma_random_400g_s1`` (one beat per cycle each way at 1,024 bits)
       and ``top_write_rate_400g``
   * - R2
     - 33 QPs miss while all 32 wait entries are busy. The 33rd miss holds its
       port, the replays behind it cannot enter, and the port deadlocks.
     - high
     - A miss with no free wait entry is refused and retried at its source.
       Replays have their own lane ahead of new items.
     - ``qpc_cold``, ``qpc_cold_s2``, ``qpc_ship_cold``
   * - R3
     - One lost response of a 16-packet Read makes each later response an
       implied NAK, each spending a retry, and the QP errs.
     - high
     - One rewind per gap. After a rewind to an awaited Read or Atomic
       response PSN, later responses are discarded until that PSN arrives or
       the timer fires.
     - ``req_comp_read_gap``, ``top_req_rd_lost_middle``; ``model/gbn.m``
   * - R4
     - A placement write or writeback returns SLVERR, yet the ACK or CQE
       waiting on it reports success, or the next fill loads a stale context.
     - high
     - The done write number passes an errored write only after its unit has
       recorded the error. A failed writeback marks the QPN, however many
       are marked already, and its next fill moves the QP to ERR.
     - ``qpc_wb_error`` and ``qpc_marks*`` (writeback), ``resp_slverr`` and
       ``top_slverr_200g`` (placement), ``cq_200g`` and ``top_err_cqe_write`` (CQE write)
   * - R5
     - A duplicate Atomic matches a replay entry whose value is not yet
       written, and is answered with garbage.
     - high
     - A duplicate Atomic is answered only from an entry whose value is
       present, and waits behind the original otherwise.
     - ``top_atomic_dup_early_200g`` (duplicate while the original waits on
       a slow host read) and ``top_atomic_dup_late_200g``, each with the
       atomic write checker
   * - R6
     - An evicted QP has a parked ACK and a parked timer expiry. The expiry is
       processed first, the QP errs, and the ACK then retires a WQE that the
       flush completes again.
     - high
     - Wait entries replay in arrival order across both ports, and the
       completion unit takes both on one ordered stream. The error fence is
       set where the error is decided.
     - ``qpc_order``, ``qpc_fill_arrival``, ``req_comp_fatal``,
       ``top_err_evict_timer_200g`` and ``_400g``; ``model/qpc_pipe.m``
   * - R7
     - A single-QP Write stream moves the pending ACK on every packet, so the
       ACK chases its own write fence and never leaves.
     - medium
     - Two snapshots per QP: a fenced ACK that waits for its writes and the
       latest, promoted when the fenced one leaves.
     - ``resp_stream``
   * - R8
     - Two QPs on one SRQ bind the same WQE in consecutive cycles because the
       slot bypass does not cover the SRQ index.
     - high
     - Every table not keyed by the slot has its own same-key bypass.
     - ``resp_srq``, ``cq_200g``
   * - R9
     - A Send waits for a receive WQE that is not yet on chip, and the next
       request, already past lookup, is dropped as out of sequence.
     - medium
     - While a receive-WQE wait is open, the responder parks every later
       request of that QP in lookup order.
     - ``resp_nowqe``
   * - R10
     - An empty RQ draws an RNR NAK, the next request a NAK-sequence, which
       spends a transport retry every round trip until the QP errs.
     - high
     - Every NAK, RNR included, sets the NAK-sent flag. A NAK-sequence at the
       PSN an RNR wait holds is ignored.
     - ``resp_rnr``, ``req_comp_rnr``
   * - R11
     - A 0-byte Send stream needs more than one slice access per cycle on a
       single-port memory.
     - high
     - Per-item state lives in flops or 1R1W register files. Single-port
       memories hold only state written at fills or every other cycle.
     - ``parse_200g_s1`` (back-to-back minimum frames); macro counts in
       the synthesis results
   * - R12
     - A NAK with 250 one-packet WQEs unacknowledged walks 249 records, and 16
       queued 4 KB packets leave before the retransmission.
     - high
     - A per-QP cap on unacknowledged WQEs. A rewind voids the QP's issued
       but unsent packets.
     - ``req_tx_cap``, ``req_comp_nak_mid``; the NAK-latency figure is
       measured by ``top_gbn_resend_budget``, which misses its budget (see
       the known issues)

   * - R13
     - With every QP armed, expiries of uncached QPs back up behind 32 wait
       entries, and late rows fire up to 1.52 ticks late.
     - high
     - Expiry is recorded in a bitmap at the row's fixed scan slot, and
       delivery follows, paced by free wait entries.
     - ``timer_full``, ``timer_full_400g``, ``timer_throttle``
   * - R14
     - The pacing wait is a divide on signals.
     - medium
     - The wait is the deficit times a reciprocal from a constant table.
     - ``cc_200g_s1``, ``cc_400g_s1``
   * - R15
     - After a rewind, late ACKs retire every WQE and software reuses the SQ
       slots. The resend then fetches a new WQE under an old PSN, which the
       responder discards as a duplicate.
     - high
     - The completion unit sends an ADVANCE to the first unretired WQE and
       holds those CQEs until it is taken.
     - ``req_comp_advance_order``, ``req_tx_advance_resend``;
       ``model/gbn.m``
   * - R16
     - With the record pool empty, every QP in mid-message leaves the ready
       set, and no record can free because no message ends.
     - high
     - Record, cap and ORD blocks apply only at the start of a new WQE.
     - ``req_tx_pool_mid_message``
   * - R17
     - After a rewind into a Write, the peer answers the resent packets with
       one coalesced ACK above the rewind PSN, which is discarded until the
       retries run out.
     - high
     - Discard above the rewind PSN only while it is an awaited Read or
       Atomic response.
     - ``req_comp_coalesced_after_rewind``; ``model/gbn.m``
   * - R18
     - A key is invalidated while a Write to it is in progress, and later
       packets or queued writes land in pages that were handed back.
     - high
     - Key invalidation is a command that blocks, purges and drains before it
       completes. Every Write packet rechecks its key.
     - ``mpt_200g`` (invalidation with drain), ``resp_access`` (key
       checked on every Write packet)
   * - R19
     - A NAK-sequence leaves before an earlier Write's placement completes,
       and that write then fails, after the requester has completed it.
     - high
     - Every NAK waits for the placement writes below its PSN, and turns into
       a remote operation error if one failed.
     - ``resp_nakwait``, ``resp_slverr``
   * - R20
     - Three 1 GiB Reads at a 256-byte PMTU span more than half the PSN space,
       so a retried Read is classified out of sequence and never answered.
     - high
     - A new WQE is held until its last PSN is less than 2^23 above the
       oldest unacknowledged PSN.
     - ``req_tx_half_window``
   * - R21
     - The requester transmit unit's queue in the cache is full with a GRANT
       at its head waiting for a session, every session waits to append to
       the completion unit, and the head of the completion unit's event
       queue is a credit for the transmit unit with no room.
     - high
     - The transmit unit takes every item and declines a GRANT that finds no
       free session. The completion unit merges its feedback per slot, so it
       takes appends and items whatever feedback waits, and a slot with
       feedback on the way keeps a pin. A local item whose owner queue is
       full goes back to its source, and a replay enters the lane only with
       a reserved place.
     - ``top_progress_tx_loop_200g``, ``_400g``, ``req_tx_grant_decline``,
       ``_400g``, ``top_progress_comp_refused_200g``, ``_400g``,
       ``model/progress.m``. Feedback of operations that hold no pin is
       still open (``doc/known_issues.rst``)

Shared receive WQE pool
-----------------------

The per-slot receive WQE window of ``bsr_resp_rx`` is to be replaced by a
pool of receive WQEs shared by the QPs that are receiving. The proposal
(P entries of 193 bits, 512 at 200G and 1,024 at 400G, a per-slot map of pool
indices in the context word, a credit counter reserved at each burst request,
a free list of pool indices, and a starved list for QPs refused a burst) was
reviewed before any RTL was written, by a reviewer who saw only the
requirements and the design description. The pool is built with the fixes
below. Each covering test is a directed case of ``dv/unit/resp``, and the
assertions are in ``dv/checkers/bsr_resp_pool_checker.sv``.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A QP is evicted with WQE reads in flight. Its arrivals come between the
       writeback and the next fill, match the old QPN and index range, take
       pool entries, and are cleared by the fill. Entries and credits leak
       until every Send parks.
     - high
     - Each burst carries a per-slot fill epoch, bumped at writeback. An
       arrival with an old epoch is stale and returns its credit. The
       writeback also clears the window state.
     - ``resp_pool_p1``, ``resp_pool_p1_400g``
   * - P2
     - The same QP is evicted and filled into the same slot, and both the old
       and the new read of one WQE arrive. Each takes an entry, and one entry
       is referenced nowhere.
     - high
     - The epoch of P1. An arrival whose valid bit is already set is stale,
       and an assertion checks that it never happens.
     - ``resp_pool_p2``, ``resp_pool_p2_400g`` and the assertion
       ``a_arrive_into_valid``
   * - P3
     - Two Sends of one QP one cycle apart. The second reads the pool at S1
       before the first one's bind at S2 has advanced the consumer index, and
       binds the same WQE.
     - high
     - Read the pool entries of both CONS and CONS + 1 at S1 (a second pool
       copy), or read the pool at S2 and add a stage with a bypass of the
       bound WQE.
     - ``resp_pool_p3``, ``resp_pool_p3_400g``
   * - P4
     - An arrival of WQE 16 at S2 and a bind of the same slot at S1 in one
       cycle. The bind reads the pool through the old map entry, which now
       belongs to another QP, and the forward keyed by pool index misses.
     - high
     - Key the forward by slot and WQE index, or compare the last pool write
       with the map of the bypassed context word.
     - ``resp_pool_p4``, ``resp_pool_p4_400g``. The fetch unit now writes the
       pool before the arrival enters the pipeline, so the forward is gone,
       and an item is held at S0 for a cycle while an RQ arrival of its slot
       is at S1
   * - P5
     - Idle or errored QPs with posted receives hold every entry. A Send to
       another QP parks for good, and its requester exhausts its retries.
     - high
     - Free a slot's entries when its error fence is set, cap the prefetch of
       a doorbell while the pool is short, and reclaim arrived entries of an
       idle slot while the starved list waits.
     - ``resp_pool_p5`` (fence, flush and capped prefetch). Reclaim of idle
       slots while the starved list waits is built, with a walk over the
       slots and a release event that steps the slot's epoch:
       ``resp_pool_reclaim``. A fence set by the post stage now gives the
       window back at once: ``resp_pool_fence_return``
   * - P6
     - A refill event for a starved QP loses its credit to ordinary top-ups
       and leaves the starved list with nothing requested, so the QP waits
       for good.
     - high
     - The refill event takes its credit when it is offered, goes back on the
       list when its grant is zero, and returned credits go to the starved
       list first.
     - ``resp_pool_p6`` and the assertion ``a_starved_first``
   * - P7
     - The free list is filled by a counter after reset while binds already
       push freed indices, two pushes in one cycle, so one index is lost.
     - high
     - Pops take fresh indices from a counter until it reaches P, and only
       then from the free list, which is never filled at reset.
     - ``resp_pool_p7``, ``resp_pool_p7_400g`` and the assertions
       ``a_alloc_free`` and ``a_push_held``
   * - P8
     - A writeback frees up to W entries one per cycle with no event
       admitted, which at one eviction every 15 cycles stalls the pipeline
       for most cycles.
     - medium
     - The writeback copies the map into a release queue whose entries are
       freed in cycles without a bind.
     - ``resp_pool_p8``, ``resp_pool_p8_400g``
   * - P9
     - The sizing claim fails at the 200G minimum-frame rate. 64 QPs with a
       window of 8 fill P = 512 exactly, each Send costs an item and an
       arrival event (1.24 events per cycle), and 16 fetch tags deliver at
       most 0.27 WQEs per cycle.
     - medium
     - An arrival event carries a whole read beat of WQEs, bursts are at least
       two WQEs, more fetch tags, and P is sized from the occupancy of the
       QPs that receive.
     - P is 1,536, one WQE per slot and one read latency of binds. The
       fetch unit keeps up to 320 reads in flight, limited to the 256 tags of
       the host read client, with a beat queue instead of rows per read
       (``resp_fetch_full``, ``resp_pool_single``). An RQ arrival carries a
       whole read, written into the pool by the fetch unit, and a bind of a
       packet under 256 bytes with a full window posted waits for a quarter
       window (2 WQEs at 200G, 4 at 400G), so a stream of short one-packet
       Sends costs 1.5 events per Send at 200G, 0.93 a cycle. A bind of a
       longer packet refills at once. Other limits keep ``top_minrate_send`` xfail (see
       the known issues)
   * - P10
     - The RAM saving was overstated.
     - low
     - The saving is 1.40 Mbit at 200G and 2.79 Mbit at 400G, or 1.31 and
       2.59 Mbit with the second pool copy of P3.
     - ``make synth-units UNITS=bsr_resp_rx``

Requester completion pipeline
-----------------------------

The split of the ``bsr_req_comp`` execute stage into an execute stage and a
post stage was reviewed before it was built, by a reviewer who saw the
proposal and the design description. The reviewer worked ops of one QP at
distances one, two and three through it and found the slice forwarding
correct. The rows below are the remaining findings. Each covering test is a
directed case of ``dv/unit/req_comp``.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - Two one-packet Reads of one QP are answered in consecutive cycles.
       The second response reads the first Read's record, because the first
       has not yet moved the tracking when the second is in the read stage.
       The review expected the payload in the first Read's buffer. In the
       RTL the execute stage compares the record index read with the tracked
       one, so the response was dropped instead and recovered only by an
       implied NAK or the timer. The RTL before the split did the same.
     - high
     - A last response or Atomic Acknowledge at the expected PSN marks the
       next op of its slot, which then reads the record whose index the link
       RAM returns for the op ahead. That is the record the op ahead moves
       the tracking to. A response whose record still differs is dropped, and
       never placed.
     - ``req_comp_read_pair``, ``req_comp_read_pair_stall``,
       ``req_comp_read_pair_400g`` (three one-packet Reads, a three-packet
       Read before a one-packet Read, and two Atomics, each back to back)
   * - E2
     - The proposal gave 4 and 23 cycles from a NAK to its REWIND, which no
       stage count yields.
     - medium
     - An event that finds the event queue empty is loaded into the head
       register directly, feedback that finds the feedback table empty goes
       straight to its drain register, and a walk step enters the select
       stage from the post stage (E3). The measured figures are 4 and 19
       cycles, and the table of the design description gives them.
     - ``req_comp_nak_latency``
   * - E3
     - A NAK-sequence in the newest of 64 records makes a walk retire 63
       records first. With the walk queue between the post and select stages
       a step costs four cycles, 257 in all, where 192 were needed before.
     - medium
     - A walk step that the post stage pushes into an empty walk queue is
       taken by the select stage in the same cycle, and its slice comes from
       the copy of the write made a cycle earlier. A step costs three cycles,
       and the case takes 193 cycles. That still exceeds 150 cycles, which is
       listed in the known issues (rewind after a long record walk).
     - ``req_comp_nak_cap``

CQE write merge
---------------

CQE write merging was proposed together with a profile of the minimum-frame
tests, and a reviewer who had no part in it worked the cases of the ordering
rules through the proposal. The RTL was drafted while the review was pending.
The merge rule, its wait of zero cycles, the order of the EQE and MSI-X behind
the merged write and the error lookup held. The rows below are the faults the
reviewer showed.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - CQEs of several CQs alternate in the queue, as with one send CQ per
       QP or with requester and receive CQEs on two CQs. No pairs form, so an
       ACK stream still needs 0.606 writes a cycle against the 0.533 that 256
       outstanding writes allow at a 480-cycle write latency, and frames are
       dropped.
     - medium
     - The measured figures name their CQ layout, one send CQ shared by 64
       QPs. With one CQ per QP the target still needs a larger write window
       (two write numbers per AWID, 512 writes), which is not built. Several
       merge registers keyed by CQN were not built either. They would pair
       two alternating CQs, but with 64 CQs the next CQE of a CQ comes about
       64 entries later.
     - ``top_minrate_ack`` (one CQ, passes), ``top_minrate_ack_cqs`` (one CQ
       per QP, known failure), ``cq_200g`` (alternating CQs)
   * - M2
     - A 128-byte write of four CQEs spans two cache lines, and the host may
       expose the later line first. The proposal claimed that a later CQE
       never becomes visible before an earlier one.
     - low
     - The interface states that CQEs written together can become visible
       in any order and that entries must be polled in producer order.
     - Interface text, no test
   * - M3
     - At 400G, writes of three entries, and writes that start at beat
       position 1 to 3, are legal, but the checker accepted only 64 and 128
       bytes and no test made them.
     - low
     - The rule is stated for positions ``j`` to ``j+n-1`` of one beat. The
       checker accepts any multiple of 32 bytes that is 32-byte aligned and
       stays in one beat.
     - ``cq_400g``, ``cq_merge_400g`` (every start position, groups of 1 to
       4), ``cq_200g``, and the checker bound to ``bsr_cq_merge``
   * - M4
     - A CQE that passes through the merge register reaches the write
       register one cycle later than before, unless a bypass exists, which
       the proposal did not describe.
     - low
     - The queue head goes straight to the write register while the merge
       register is empty.
     - ``cq_200g``, ``cq_400g`` (light load, 6 cycles from request to write,
       as before the merge)
