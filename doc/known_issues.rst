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
   * - Flush after a firmware ``ERROR`` or ``MODIFY``
     - The SQ flush starts only from the hand-off of ``bsr_req_comp``, which
       walks its records after an error that it detects itself. A QP moved to
       ERR by a command gets no SQ flush, and its in-flight records never
       complete, because later responses and timer expiries of a QP in ERR
       are dropped. ``MODIFY`` only sets the state held by the cache, and
       nothing drains the records, timers, pins, wait entries or queued
       packets of the old QP, so the recreate rule of the interface document
       is not met yet (``top_flush_fw_error``, ``top_err_fw_recreate_200g``
       and ``_400g``).
   * - RQ flush and the SRQ last-WQE event
     - Receive WQEs of a QP in ERR get no flush CQE, and a QP on an SRQ
       raises no EQE of type 3. ``bsr_resp_rx`` owns the RQ indexes and the
       SRQ flag and has no flush path, and no unit tells it that a QP entered
       ERR (``top_flush_fw_error``, ``top_flush_srq_last``).
   * - Responder placement error of an RDMA Write without immediate
     - The error NAK is sent, but no receive completion covers the write, so
       the responder QP is not moved to ERR. The branch of
       ``bsr_resp_rx_exec`` for a Write whose length does not match also
       leaves the completion status at success.
   * - Merged CQE writes
     - CQEs are written one per host write. Merging two 32-byte CQEs of one
       CQ into one beat, which the minimum-frame target needs, is not built,
       and its ordering rule has not been reviewed.
   * - Shared receive WQE pool
     - The per-slot receive WQE window is still in place. The shared pool
       that replaces it has been reviewed (rows P1 to P10 of
       ``doc/design_review.rst``), but not built.
   * - Pipelined execute stage of ``bsr_req_comp``
     - The execute stage still computes retirement, rewinds, timer requests,
       record linking, completion requests and the new slice in one cycle.
       The split into two stages with forwarding has not been designed or
       reviewed.
   * - ``ENTROPY_SEED``
     - The register is stored but not applied. CNPs carry the QP's own
       ``UDP_SPORT``.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Minimum-size frames at 297.6 Mpps into 64 resident QPs, 200G build
     - ``top_minrate_send`` offers 2,048 Send Only frames one every 1.612
       cycles after one warm-up Send per QP. 831 were dropped for lack of
       room (``RX_NO_ROOM``, with ``WAIT_REFUSED`` at 37). ``top_minrate_ack``
       offers 2,048 ACKs one every 1.73 cycles (they are 62 bytes long) and
       lost 271. ``top_minrate_mix`` lost 191. These figures were measured
       before the Read and Atomic engines were merged, and the three tests
       still fail on the merged tree. ``top_minrate_write`` passes, but its
       74-byte Write Only frames take two bus beats, so they arrive one every
       2.0 cycles. The target is missed after two attempts, and the best
       figure is that of ``top_minrate_write``. The CQE merge that the host
       write channel needs is not built.
   * - ``top_min_frames``: 60-byte Send Only frames at one per cycle
     - Every Send Only needs a placement write and a CQE write, two host
       writes per frame against one AW per cycle. The test offers frames
       above the rate of the requirement and is kept as it is.
   * - Timing at 480 MHz for the whole top
     - The top has not been synthesized again after the Read, Atomic, flush
       and pacing work. The last whole-top figure was a miss of 224 ps at
       200G, on the path from ``u_req_comp.s2_bypass_reg`` to its output
       queue (57 cells). ``make synth-units UNITS=bsr_resp_rd BUILD=200g``
       gave -58 ps on the path from the free bitmap of the payload read tags
       to the read request tag, before a hold register added a 2:1
       multiplexer there. ``bsr_sched`` meets 2,083 ps with 2 ps to spare.
       Layout, hold timing and equivalence checks have not been run. See
       ``doc/synthesis.rst``.
   * - ``top_cc_rate_200g`` and ``_400g``: throughput of unpaced QPs while
       ``RP_EN`` is set
     - Four pairs send 16 KB Writes at a 4 KB PMTU. At 200G every pair sends
       45,056 payload bytes in window 1, and the unmarked pairs fall below the
       test's floor of 46,080 (0.9 of a quarter of the line). The same test
       with ``RP_EN`` clear sends 65,536 bytes per pair. Session ends wait in
       ``bsr_cc_pace`` for their rate result one at a time, which is the
       likely cause and has not been profiled. At 400G the pairs send at most
       65,536 bytes each in windows 1 to 4, against a floor of 92,160.
   * - ``top_cc_pacing_200g``: paced rate at half the line
     - The pair sends 8,192 payload bytes a tick against the test's 12,603
       (65.0%). The test sets ``BUCKET`` to 4,096 bytes, below the 12,800
       bytes that one tick earns at this rate, and the specification's bucket
       rule then gives exactly 65.0% when each rate query falls one tick after
       its grant. The test's 95% floor at this setting contradicts the
       specification, and the test must change. The lower rates of the test
       were not measured.
   * - ``top_flush_fw_error``, ``top_flush_srq_last``,
       ``top_err_fw_recreate_200g`` and ``_400g``
     - They need the flush after a firmware ``ERROR``, the RQ flush and the
       SRQ last-WQE event, which are not built. ``top_flush_fw_error`` also
       expects ``QP_ERR`` to count the command, which the interface document
       does not, and ``RX_DROP_QP`` to count a Send that arrives in ERR, which
       the document leaves open.
   * - One-packet messages reach about 0.45 to 0.49 descriptors per cycle in
       ``bsr_req_tx``
     - Each session holds four WQEs with one fetch outstanding, so sixteen
       sessions keep at most 64 WQEs in flight, and on the 512-bit bus a small
       Send needs one beat for its WQE and one for its payload. Measured by
       ``req_tx_small_rate`` and ``req_tx_zero_rate``.
   * - ``make ci`` run time
     - The suite now holds about 320 tests and took well over the ten-minute
       aim on a clean clone on an 8-core machine. Known failures that wait for
       a missing flush (``top_err_fw_recreate_*``, ``top_flush_fw_error``)
       run until their wall-clock limit instead of failing on a cycle
       watchdog, and several top-level tests take two to three minutes each.
   * - Congestion between two engines
     - ``top_cc_cnp_interval`` passes against the scripted peer. No CNP
       captured at the top level has been decoded by tshark, which showed
       opcode 0x81 as unknown on a frame built by scapy in the same format.

Mutants that survive
--------------------

Two of the thirty mutants in ``dv/mutants/mutants.tsv`` survive their tests,
and ``make mutants`` reports them as known survivors.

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
   * - m034
     - The MSN-wait flag of a responder Read job is set at allocation instead
       of cleared. Neither the designer's smoke tests
       (``resp_rd_smoke_random``) nor ``top_rd_relaxed_200g`` tell the two
       apart. A directed test of the MSN hand-off to a queued Read job is
       still to be written.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - No unit testbench for ``bsr_resp_rd``
     - The Read and Atomic engine is covered at the top level against the
       scripted peer and by its designer's smoke tests (``resp_rd_smoke_*``),
       not by a testbench written from its specification.
   * - Responder job pool limits
     - The pool holds 32 jobs. A response entry of any kind waits while fewer
       than three are free, so ACKs of other QPs can wait behind a full pool.
       An Atomic that waits for its address holds the Atomics behind it in
       the atomic unit, whatever their address. One duplicate ring search runs
       at a time. Duplicates do not count toward ``MAX_IRD``, and a QP with 31
       jobs queued drops further duplicates.
   * - Responder ring-entry write error
     - A failed write of a Read's response-ring entry moves the QP to ERR, but
       the responses already queued are still sent.
   * - Placement rate at the requester
     - ``bsr_req_comp`` places one read response or Atomic Acknowledge at a
       time, in eight cycles plus the memory check latency, which is below
       line rate for Reads with a PMTU under 4 KB. Not measured.
   * - Responses for the next Read at the requester
     - After a Read ends, the record behind it is tracked on trust and moves
       one record per response that shows it is not a Read. Until the next
       Read or Atomic is found, responses of the QP that could acknowledge
       past it are dropped and recovered by an implied NAK or the ACK timer.
       When the dropped response was the last one the responder sent, the
       QP waits for its ACK timeout.
       The first response after a gap is accepted as a First or Only
       whether or not it answers a restarted request.
   * - Resend prefetch holds the descriptor queue head
     - A prefetched resend descriptor keeps its queue place until the resent
       WQE has been fetched again, so descriptors of other QPs behind it wait
       about one host read latency. When the ring or the queue fills
       meanwhile, the prefetch is dropped and the payload read again.
   * - Rewind after a long record walk
     - When the NAK's PSN lies far into a QP's record list, each record
       retired or passed before the rewind costs three cycles, which at the
       64-record cap can exceed the 150 cycles of the resend budget.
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
       ticks over half the 16-bit range.
   * - Session end after the last packet record
     - The pacing hook holds a session end that sent packets until the
       session's last packet record has reached the payload stage, also with
       ``RP_EN`` clear, so that each end is matched with its burst.
   * - Dropped CE marks are not counted
     - ``bsr_cc`` pulses ``stat_ce_drop`` when its eight-entry CE queue is
       full, but the register map has no counter for it.
   * - Receive ring reclaimed in handle order
     - A request held by the responder keeps its receive-ring space, and the
       ring is reclaimed in arrival order, so a long hold makes the parser
       drop frames for lack of room. Dropped requests are recovered by NAKs
       or transport timeouts. A peer that keeps 16 Reads outstanding on each
       of 64 QPs loses requests this way.
   * - Repeated logic
     - Each slice owner repeats the fill and writeback handshake, and
       ``bsr_csr`` decodes the stored register value twice, once for the
       write address and once for the read address. Each belongs in one
       shared piece. Some slice ports are declared with literal widths.
   * - Files past the 600-line guide
     - ``bsr_resp_rd.v``, ``bsr_resp_rd_pay.v``, ``bsr_req_comp.v``,
       ``bsr_req_comp_exec.v``, ``bsr_req_tx_items.v``, ``bsr_resp_rx_exec.v``,
       ``bsr_resp_rx_place.v``, ``bsr_qpc_wait.v``, ``bsr_qpc.v`` and
       ``bsr_csr.v`` should be split.
   * - Key invalidation drain
     - The drain covers host writes issued before the last old result was
       taken. Host reads through the key have no write number and are not
       covered.
   * - Receive and transmit payload rings use 1R1W macros
     - They are read and written in the same cycle at full rate, and a
       banked single-port arrangement is not done.
   * - Receive WQE window memory
     - The per-slot window of receive WQEs costs about 1.6 Mbit of RAM at
       200G and 3.2 Mbit at 400G (see the shared pool above).
   * - IRD count in the reference model
     - The model frees a Read or Atomic against the IRD when the test takes
       its last response from the link, later than the engine frees it.
       Tests therefore keep at most 16 Reads and Atomics per QP in flight,
       except ``top_rd_ird``, which holds them all on slow host reads.
   * - ORD checker on the MAC streams
     - The checker ends a Read at the first frame with its last response PSN
       that the MAC passes, without checking the ICRC, so on a lossy link it
       can miss an excess but never reports a false one.
   * - Mixed back-to-back test capture check
     - ``top_b2b_mix_*`` check the capture with tshark and the ICRC only,
       because the model's packet-log match does not know read responses or
       partial re-reads yet.
   * - RNR timer codes above 61.44 ms
     - The timer wheel counts at most 65,535 ticks, so longer RNR waits are
       cut to 67 ms, and ACK timeout exponents above 13 to 33.6 ms.
