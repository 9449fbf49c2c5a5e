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
   * - RDMA Read and atomic execution at the responder
     - ``bsr_resp_rx`` validates Read and Atomic requests and queues them, but
       ``bsr_resp_rd`` drops the jobs, so a requester waits for responses that
       never come. The per-QP response queue, the response payload buffer and
       the atomic unit with its replay buffer are not built.
       ``top_worked_example`` is marked ``xfail`` for this reason.
   * - Read response and atomic result placement at the requester
     - ``bsr_req_comp`` retires a Read on its last response but places no data;
       the receive handles are released at once.
   * - Flush of unsent WQEs
     - ``bsr_cq`` accepts the flush hand-off from ``bsr_req_comp`` and drops
       it, because its flush engine needs the SQ base, size, send CQN and
       producer index of the QP, which no unit supplies to it yet. Records
       already in flight are flushed by ``bsr_req_comp``. WQEs posted after a
       QP enters ERR get no flush completion (``top_gbn_flush_after_err``,
       marked ``xfail``).
   * - Pacing
     - ``bsr_cc`` computes the rate and the pacing wait, but its query port is
       not connected to ``bsr_req_tx`` and the scheduler has no pacing
       calendar, so a paced session end counts as "more work".
   * - Responder placement error completion
     - A placement write that returns SLVERR turns the requester's ACK into a
       NAK with remote operation error as specified, but the responder's
       receive CQE still reports success and the responder QP stays usable.
       ``top_slverr_200g`` and ``top_slverr_400g`` fail on this part and are
       marked ``xfail``.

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
   * - NAK to first retransmitted packet within 150 cycles plus one host read
       latency (630 cycles at a 480-cycle latency)
     - Measured at 1,075 cycles by ``top_gbn_resend_budget`` and 1,070 cycles
       by ``top_gbn_resend_budget_400g`` (PMTU 256, a NAK-sequence inside a
       six-packet Write), close to two host read latencies. ``bsr_req_tx``
       reads the first resent payload at the REWIND (``req_tx_rewind_prefetch``),
       but only when the REWIND carries the record's local address, key,
       length and opcode, and ``bsr_req_comp`` does not fill them yet. Both
       are marked ``xfail``.
   * - Timing at 480 MHz for the whole top
     - Every unit meets 2,083 ps on its own at the slow corner. The 200G top
       misses by 224 ps after two rounds of path fixes, on the path from
       ``u_req_comp.s2_bypass_reg`` to its output queue (57 cells deep). The
       best whole-top figure measured was −146 ps before the fixes moved the
       worst path. Layout, hold timing and equivalence checks have not been
       run. See ``doc/synthesis.rst``.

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
