Known issues
============

Every known failure, missed target, missing feature and weakness is listed
here with its reason. A failing test is kept in ``dv/tests.list`` and marked
``xfail`` there, so that it is reported without failing the run.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - RQ flush and the SRQ last-WQE event
     - Receive WQEs of a QP in ERR get no flush CQE, and a QP on an SRQ
       raises no EQE of type 3. ``bsr_resp_rx`` owns the RQ indexes and has
       no flush path, and no unit tells it that a QP entered ERR.
   * - Flush after a firmware ``ERROR`` or ``MODIFY``
     - The SQ flush starts only from the hand-off of ``bsr_req_comp``, which
       walks its records after an error that it detects itself. A QP moved to
       ERR by a command, or by a responder fault, gets no SQ flush, and its
       in-flight records never complete, because later responses and timer
       expiries of a QP in ERR are dropped. ``MODIFY`` only sets the state
       held by the cache, and nothing drains the records, timers, pins, wait
       entries or queued packets of the old QP, so the recreate rule of the
       interface document is not met yet.
   * - Congestion between two engines
     - ``top_cc_cnp_interval`` passes against the scripted peer. The two
       tests between two engines that set ``RP_EN`` fail (see the missed
       targets below), and no CNP captured at the top level has been decoded
       by tshark.
   * - ``ENTROPY_SEED``
     - The register is stored but not applied. CNPs carry the QP's own
       ``UDP_SPORT``.
   * - Responder Read and Atomic engine timing and rate
     - ``bsr_resp_rd`` has no unit testbench apart from the smoke tests
       (``resp_rd_smoke_*``). The rate of read responses and the data in
       flight at a 1 us read latency have not been measured, and the packet
       queue head takes three cycles per packet. ``make synth-units
       UNITS=bsr_resp_rd BUILD=200g`` gave a worst slack of -58 ps, on the
       path from the 128-bit free bitmap of the payload read tags to the read
       request tag, and six more paths between -13 and -3 ps. The read tag is
       now held while its request stalls, which adds a 2:1 multiplexer to
       that path, and synthesis has not been run again since.
   * - Responder job pool limits
     - The pool holds 32 jobs. A response entry of any kind waits while
       fewer than three are free, so ACKs of other QPs can wait behind a full
       pool. An Atomic that waits for its address holds the Atomics behind it
       in the atomic unit, whatever their address. One duplicate ring search
       runs at a time. Duplicates do not count toward ``MAX_IRD``, and a QP
       with 31 jobs queued drops further duplicates.
   * - Responder ring-entry write error
     - A failed write of a Read's response-ring entry moves the QP to ERR, but
       the responses already queued are still sent.
   * - Flush of unsent WQEs
     - ``bsr_cq`` accepts the flush hand-off from ``bsr_req_comp`` and drops
       it, because its flush engine needs the SQ base, size, send CQN and
       producer index of the QP, which no unit supplies to it yet. Records
       already in flight are flushed by ``bsr_req_comp``. WQEs posted after a
       QP enters ERR get no flush completion (``top_gbn_flush_after_err``,
       marked ``xfail``).
   * - Read response and atomic result placement at the requester
     - ``bsr_req_comp`` retires a Read on its last response but places no data;
       the receive handles are released at once.
   * - Pacing
     - ``bsr_cc`` computes the rate and the pacing wait, but its query port is
       not connected to ``bsr_req_tx`` and the scheduler has no pacing
       calendar, so a paced session end counts as "more work".
   * - ORD limit
     - ``bsr_req_tx`` does not yet block a QP whose next WQE is a Read or
       Atomic with its ORD count full.
   * - Responder placement error of an RDMA Write without immediate
     - The error NAK is sent, but no receive completion covers the write,
       so the responder QP is not moved to ERR.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``top_min_frames``: back-to-back 60-byte Send Only frames at one per
       cycle into the 200G build drop most frames
     - Every Send Only needs a placement write and a CQE write, which is two
       host writes per frame against one AW per cycle. The test offers frames
       at one per cycle, above the 297.6 Mpps of the requirement (one every
       1.6 cycles). The parser itself takes one frame per cycle
       (``parse_200g_s1``), and zero-byte Write Only frames back to back pass
       at the top level (``top_min_frames_write``). The requirement's figure
       with contexts resident is therefore shown at the parser and for
       frames that need no host write, not for Sends. Marked ``xfail``.
   * - One-packet messages reach about 0.45 to 0.49 descriptors per cycle in
       ``bsr_req_tx``
     - Each session holds four WQEs with one fetch outstanding, so sixteen
       sessions keep at most 64 WQEs in flight, and on the 512-bit bus a small
       Send needs one beat for its WQE and one for its payload. Measured by
       ``req_tx_small_rate`` and ``req_tx_zero_rate``.
   * - Timing at 480 MHz for the whole top
     - Every unit meets 2,083 ps on its own at the slow corner. The 200G top
       misses by 224 ps after two rounds of path fixes, on the path from
       ``u_req_comp.s2_bypass_reg`` to its output queue (57 cells deep). The
       best whole-top figure measured was −146 ps before the fixes moved the
       worst path. Layout, hold timing and equivalence checks have not been
       run. See ``doc/synthesis.rst``.
   * - ``top_flush_fw_error``: the ``ERROR`` command with records in flight,
       unsent WQEs and posted receive WQEs
     - Only the receive completed before the command is written. The two
       records in flight, the four unsent WQEs, the three receive WQEs and
       the WQEs posted in ERR get no flush CQE, because the command sets the
       state held by the cache and reaches neither ``bsr_req_comp`` nor
       ``bsr_resp_rx``. The Send that arrives in ERR is dropped unanswered by
       ``bsr_resp_rx``, which does not count it in ``RX_DROP_QP``. The test
       also expects ``QP_ERR`` 1, but the interface document does not count a
       firmware command there, so that check must change. Marked ``xfail``.
   * - ``top_flush_srq_last``: a QP on an SRQ moved to ERR
     - No EQE of type 3 is written. The SRQ flag is held only in the context
       copies of the owning units, and the ``ERROR`` command reaches none of
       them. Marked ``xfail``.
   * - ``top_err_fw_recreate_200g`` and ``_400g``: a busy QP pair moved to
       ERR, destroyed and recreated on the same QPNs
     - It needs the flush of the ``ERROR`` command that
       ``top_flush_fw_error`` finds missing. The 200G run was stopped while it
       waited for those completions, so the recreated pair has not been run
       here. Marked ``xfail``.
       ``top_flush_fw_error`` finds missing. Both runs were stopped about
       three minutes after the command, while they waited for those
       completions, so the recreated pair has not been run. Marked ``xfail``.
   * - ``top_err_evict_timer_200g`` and ``_400g``: timers of QPs evicted
       from one cache set
     - The traffic, completions and memory check pass, but the write-back
       slice of ``bsr_req_tx`` contains unknown bits when a context is
       evicted, so the known-data assertions on the host write port of
       ``bsr_qpc`` and on the write path of ``bsr_dma`` fail. Marked
       ``xfail``.
   * - NAK and timeout to first resent packet, 150 cycles plus one host read
       latency (662 cycles with the frame's transit)
     - ``top_resend_nak_write_200g`` (NAK-sequence inside a six-packet Write,
       SQ full, records at ``REC_CAP``) measures 1,077 cycles and
       ``top_resend_nak_send_200g`` (NAK-sequence at a Send First) 1,074.
       The 400G runs of both measure 1,071 and 1,070.
       ``top_resend_timeout_200g`` and ``_400g`` measure 1,534 and 1,540
       cycles from the computed timer deadline, against 1,154 with one tick
       of wheel granularity. The implied NAK of ``top_resend_implied_nak_200g``
       and ``_400g`` resends its Read after 582 and 576 cycles and passes. The
       failing ones are marked ``xfail``.
   * - Minimum-size frames at 297.6 Mpps into 64 resident QPs, 200G build
     - ``top_minrate_send`` offers 2,048 Send Only frames one every 1.612
       cycles after one warm-up Send per QP. 831 are dropped for lack of room
       (``RX_NO_ROOM``, with ``WAIT_REFUSED`` at 37), so only 63 complete and
       the rest arrive out of sequence. ``top_minrate_ack`` offers 2,048 ACKs,
       one every 1.73 cycles because they are 62 bytes long. 271 are dropped
       and 1,024 of the 2,048 WQEs retire. ``top_minrate_mix`` (one QP in three
       of each kind, one frame every 1.71 cycles) loses 191. In all three
       ``WAIT_REFUSED`` is nonzero. ``top_minrate_write`` passes, but
       its 74-byte Write Only frames take two bus beats, so they arrive one
       every 2.0 cycles, below the stated rate. The failing ones are marked
       ``xfail``.
   * - ``top_cc_rate_200g``: throughput of unpaced QPs while ``RP_EN`` is set
     - Four pairs send 16 KB Writes at a 4 KB PMTU. In window 1 every pair
       sends 45,056 payload bytes, and the unmarked pairs 2 and 3 fall below
       the test's floor of 46,080 (0.9 of a quarter of the line). A copy of
       the same test with ``RP_EN`` clear, run outside the list, sends 65,536
       bytes per pair in that window, so setting ``RP_EN`` costs about a
       quarter of the throughput even for QPs whose wait is zero. The session
       ends wait in ``bsr_cc_pace`` for their rate result, one at a time and
       ahead of every other end, and this path has not been profiled yet.
       ``top_cc_rate_400g`` shows the same loss. The four pairs send at most
       65,536 bytes each in windows 1 to 4, against a floor of 92,160 for the
       unmarked pairs. That run was stopped after window 6. Both are marked
       ``xfail``.
   * - ``top_cc_pacing_200g``: paced rate at half the line
     - The pair sends 8,192 payload bytes a tick against the test's 12,603
       (65.0%). The test sets ``BUCKET`` to 4,096 bytes, below the 12,800
       bytes that one tick earns at this rate. When each query falls one tick
       after its grant (the session first waits one host read for its WQEs),
       the specification's bucket rule caps the credit at 4,096 and one
       16,640-byte burst goes out every two ticks, which gives exactly 65.0%.
       The test's 95% floor at this setting therefore contradicts the
       specification. The run was stopped after the first rate, so the lower
       rates were not measured. Marked ``xfail``.
   * - Responder Read and Atomic tests against the scripted peer
       (``top_rd_*``, ``top_atomic_*``)
     - They need the responder Read and Atomic engine, which this tree does
       not have, so no read response or Atomic Acknowledge comes back. All
       24 rows are marked ``xfail`` until the engine lands.
   * - ``top_cc_rate_200g`` and ``_400g``, ``top_cc_pacing_200g``: DCQCN rates
       and pacing accuracy
     - Pacing is not applied, so QPs send at line rate whatever their rate.
       Neither test has been run to its end on this tree. Marked ``xfail``.
   * - Read response rate, 4 KB Reads over 64 QPs at a 1 us host latency
     - Not measured yet, because ``top_rd_rate_200g`` and
       ``top_rd_rate_400g`` have not been run to their end on this tree.
       Both are marked ``xfail``. The requirements set no Read target. The
       95% of wire rate is the Write target, and a Read figure below it is
       to be listed here.

   * - ``top_fence_after_read``
     - A fenced WQE is sent without waiting for earlier Reads and Atomics.
       Marked ``xfail``.
   * - ``top_ord_1``, ``top_ord_4`` and ``top_ord_16``
     - The ORD checker on the transmit stream sees more Reads and Atomics
       outstanding than ORD (see "ORD limit" above). Marked ``xfail``.
   * - ``top_b2b_mix_200g``, ``top_b2b_mix_400g``, ``top_b2b_mix_s2_200g``
       and ``top_b2b_mix_s3_400g``
     - None of them has been run to its end on the merged tree. A run of
       ``top_b2b_mix_200g`` was stopped after 10 minutes with 64 completions
       outstanding. In its capture the B side requester resent its requests to
       QP 0x101 from the Compare-and-Swap at PSN 0x0C after every ACK timeout,
       and did not take the Atomic Acknowledges and the Read Response Only that
       the A side sent back each time. The cause has not been found. The test
       checks the capture with tshark and the ICRC only, because the model's
       packet-log match does not know read responses or partial re-reads yet.
       Marked ``xfail``.

Mutants that survive
--------------------

One of the thirty mutants in ``dv/mutants/mutants.tsv`` survives its tests,
and ``make mutants`` reports it as a known survivor.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Row
     - Reason
   * - m009
     - SRQ table write enable forced in one execute branch of the responder.
       The forced write stores the word just read, which the read stage and
       its one-entry bypass keep equal to the stored word, so no port of
       ``bsr_resp_rx`` shows it. The runner proves equivalent rows with the
       mutated file's own module as top, where the write enable is an
       output, so the proof at the unit's top is not wired in yet.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Receive ring reclaimed in handle order
     - A request held by the responder keeps its receive-ring space, and the
       ring is reclaimed in arrival order, so a long hold makes the parser
       drop frames for lack of room. Dropped requests are recovered by NAKs
       or transport timeouts.
   * - Repeated logic
     - Each slice owner repeats the fill and writeback handshake, the parser
       and encapsulation header stages each have their own byte-order
       functions, and ``bsr_csr`` decodes the stored register value twice,
       once for the write address and once for the read address. Each
       belongs in one shared piece.
   * - Files past the 600-line guide
     - ``bsr_req_comp_exec.v``, ``bsr_resp_rx_exec.v``,
       ``bsr_qpc_wait.v`` and ``bsr_qpc.v`` should be split.
   * - Key invalidation drain
     - The drain covers host writes issued before the last old result was
       taken; host reads through the key have no write number and are not
       covered.
   * - Receive and transmit payload rings use 1R1W macros
     - They are read and written in the same cycle at full rate; a banked
       single-port arrangement is not done.
   * - Receive WQE window memory
     - The per-QP window of receive WQEs costs about 2 Mbit of RAM at 200G
       and 3.7 Mbit at 400G. A shared pool for the QPs that are receiving
       would be much smaller.
   * - Placement errors held by the completion engine
     - Four placement errors can wait for their receive completion at once.
       A fifth that arrives while four wait is lost, and its receive
       completes successfully.
   * - One flush read at a time
     - The flush engine reads at most eight WQEs per host read latency and
       takes one range at a time, so one QP with a long SQ delays the flush
       CQEs of other QPs. When the four-entry range queue of ``bsr_req_tx``
       is full, its item pipeline stalls for every QP until a range is taken.
   * - Pacing calendar size
     - At most 4,096 QPs wait in the pacing calendar at a time. A paced
       session end that finds it full returns the QP to the ready FIFO at
       once, so that QP runs above its rate for one burst.
   * - Pacing waits above 32,767 ticks
     - A wait is cut to 32,767 ticks (33.5 ms), because the calendar compares
       ticks over half the 16-bit range. A QP is affected only when its
       deficit in bytes exceeds 128 times its rate value, for example a
       16 KB deficit at a rate below 128 (about 4 Mb/s).
   * - Session end after the last packet record
     - The pacing hook holds a session end that sent packets until the
       session's last packet record has reached the payload stage, also with
       ``RP_EN`` clear, so that each end is matched with its burst.
   * - Pacing calendar timing margin
     - ``bsr_sched`` meets 2,083 ps with 2 ps to spare
       (``make synth-units UNITS=bsr_sched``), on the path from the pool
       RAM read through the walker's bucket choice to the bucket head read.
   * - Dropped CE marks are not counted
     - ``bsr_cc`` pulses ``stat_ce_drop`` when its eight-entry CE queue is
       full, but the register map has no counter for it.
   * - No unit testbench for ``bsr_resp_rd``
     - The Read and Atomic engine is covered only at the top level, against
       the scripted peer. A unit testbench needs the exact port names of the
       request, translation, host read and write, and descriptor groups,
       which its design page gives only as groups.
   * - IRD count in the reference model
     - The model frees a Read or Atomic against the IRD when the test takes
       its last response from the link, which is later than the engine
       frees it. Tests therefore keep at most 16 Reads and Atomics per QP in
       flight, except ``top_rd_ird``, which holds them all on slow host
       reads.
   * - ORD checker on the MAC streams
     - The checker ends a Read at the first frame with its last response PSN
       that the MAC passes, without checking the ICRC. A response that the
       link corrupted is dropped by the engine but still ends the Read in the
       checker, so on a lossy link the checker can miss an excess, never
       report a false one.
   * - Resend prefetch holds the descriptor queue head
     - A prefetched resend descriptor keeps its queue place until the resent
       WQE has been fetched again, so descriptors of other QPs queued behind
       it wait about one host read latency, which is also how long its own
       payload read takes. When the ring or the queue fills meanwhile and
       nothing else can free space, the prefetch is dropped and the payload
       read again.
   * - ``MAX_ORD`` and fence release
     - A QP blocked on ``MAX_ORD`` or a fence is released only by the Read
       and Atomic count of CREDIT items (``BSR_LB_CREDIT_ORD``). Until
       ``bsr_req_comp`` fills that field, a QP stops for good once
       ``MAX_ORD`` Reads and Atomics have been started, and a fenced WQE
       after any Read or Atomic is never sent.
   * - RNR timer codes above 61.44 ms
     - The timer wheel counts at most 65,535 ticks, so longer RNR waits are
       cut to 67 ms, and ACK timeout exponents above 13 to 33.6 ms.
   * - Placement rate at the requester
     - ``bsr_req_comp`` places one read response or Atomic Acknowledge at a
       time, in eight cycles plus the memory check latency, which is below
       line rate for Reads with a PMTU under 4 KB. Not measured yet.
   * - Responses for the next Read at the requester
     - After a Read ends, the record behind it is tracked on trust and moves
       one record per ACK. A response of the next Read that arrives while
       that guess still lags behind a coalesced ACK, or while a walk looks
       for the next Read, is dropped and recovered by an implied NAK or the
       timer.
