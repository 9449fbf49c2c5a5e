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
   * - Receive WQE pool, row P9 of the pool review
     - Arrival events still carry one WQE each and a burst may be a single
       WQE, so a stream of one-packet Sends that each bind a WQE read on its
       own costs two pipeline events per Send, 1.24 events a cycle at the
       minimum-frame rate against one. The fetch unit is built for 320 reads
       in flight but keeps 256, because the host read client carries 8-bit
       tags.
   * - Job turns of ``bsr_resp_rd`` through the cache
     - The input, item kind and owner queue are specified in
       ``doc/design/qpc.rst`` (section Job turns of the responder), but
       ``bsr_qpc`` does not have them yet, and ``bsr_top`` has no sixth
       owner queue. ``bsr_resp_rd`` writes every Read and Atomic to its
       64-byte ring entry at admission, but it has no waiting list of QPs,
       no load of a ring entry into the pool and no yield after 4 KB, so
       nothing sends a turn yet. The design page of the unit describes the
       missing part (section Waiting list and yield).

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Minimum-size frames at 297.6 Mpps into resident QPs, 200G build
     - The target is missed. Each ``top_minrate_*`` row offers 8,192 frames
       one every 1.611 cycles (1.613 for zero-length Sends, 1.606 for the
       mix), and the engine drops frames for lack of room in every row but
       ``top_minrate_write``. After the first drop of a QP the scripted peer
       resends nothing, so its later Sends are out of sequence. With 64 QPs:

       - ``top_minrate_ack``, one send CQ: 200 ACKs dropped. AW and W are
         busy 52.1% of the cycles while the frames arrive, and 256 host
         writes are in flight at most, the window of ``bsr_dma`` (see
         above).
       - ``top_minrate_ack_cqs``, a send CQ per QP: 6,325 dropped, AW and W
         52.1% busy, 256 writes in flight at most.
       - ``top_minrate_send``, 2-byte Sends, one receive CQ: 832 dropped,
         AW 0.9% busy while the frames arrive, 36 writes and 16 reads in
         flight at most. The receive WQE fetch keeps 16 reads in flight.
       - ``top_minrate_send_cqs`` and ``top_minrate_send0_cqs``, a receive
         CQ per QP: 832 and 831 dropped, 16 reads in flight at most.
       - ``top_minrate_mix``: 596 dropped, 256 writes and 16 reads in
         flight at most.

       ``top_minrate_send_1k`` does not reach its burst. Its warm-up sends
       one Send to each of 1,024 resident QPs, one every 50 cycles in waves
       of 64. In the second wave the engine drops 13 Sends for lack of room
       and takes 6 more that do not complete within 20,000 cycles, so the
       row stops there. A run that went on after such failures lost 13 of
       each later wave as well (195 of 1,024). ``WAIT_REFUSED`` is 1,144. The
       receive WQE pool has 512 entries, fewer than one WQE ahead for each of
       1,024 QPs (see the pool row above), but the drops were not traced. ``top_minrate_straddle`` is a measured row. Its 2-byte
       payloads cross a 64-byte line, 80,263 frames were dropped and the
       peer's go-back-N resent 95,200 before all 8,192 Sends completed,
       each exactly once, after 470,518 cycles.
       ``top_minrate_write`` passes with its 2,048 Write Only frames one
       every 2.0 cycles, because they take two bus beats.
   * - ``top_rd_ird_many_200g`` and ``_400g``: Read requests dropped
     - 64 QPs hold 16 Reads and Atomics each against the responder while 64
       other QPs take Writes and Sends. The engine drops 1,286 of 1,607
       request frames (200G) and 1,374 of 1,596 (400G) for lack of room and
       answers the next request of each QP with a NAK-sequence, where the
       peer expects the responses. The largest gap from a Write or Send to
       its ACK was 5,690 and 6,643 cycles against the limit of two host write
       latencies (960 cycles). A Read request holds its receive-ring room
       until it is answered in this tree. The jobs are written to the
       response ring at admission, but the pool still holds every admitted
       job, because the waiting list and the job turns are not built (see
       Features not built), so the drops are those of the pool limit as
       before.
   * - ``top_loop_atomic_200g`` and ``_400g``: lost updates on one address
     - 16 QPs send four Fetch-and-Adds each to one address while every host
       write takes 200 to 1,000 cycles to its B response. The first Atomic
       read the initial value, and the next 21 Atomic Acknowledges, from QPs
       0x781 to 0x78A and from 0x780 again, all carried the value that the
       first one left (0x10000010001). The address was written 23 times, so
       each of these Atomics executed, but on a stale value. This fits
       Atomics that waited behind the first one and were released together
       when its write completed. The 400G build gives the same
       values. The engine also dropped 219 (200G) and 216 (400G) of the 320
       request frames for lack of room, and the 16 QPs with addresses of
       their own got no answer.
   * - ``top_loop_evict_200g`` and ``_400g``: record RAM read address out
       of range
     - 20 connections share one cache set on each side, over a link that
       drops 3% and duplicates 1% of the frames, with ACK timeout code 1.
       Every completion and byte is as the model predicts and the capture
       matches, but the RAM checkers of ``u_req_comp.u_pipe.u_rec_ram`` and
       ``u_next_ram`` report a read address outside the RAM
       (``a_rd_addr_range``) in the same cycle, twice on side a (cycles
       18,834 and 20,925) and once on side b (cycle 26,853), while QPs time
       out and rewind. The 400G row reports it four times on side a (cycles
       21,142, 28,708, 29,135 and 39,669).
   * - ``top_rq_many_200g``: last receive completion
     - Neither ``top_rq_many_200g`` nor ``top_srq_many_200g`` drops a frame
       for lack of room any more (44 and 5 with the pool of 512 entries).
       The last receive completion of ``top_srq_many_200g`` comes 9,744
       cycles after the first send doorbell, within the 12,950 of the test
       plan. That of ``top_rq_many_200g`` comes after 17,265 cycles, 78
       cycles later than the 17,187 that the per-slot windows gave, so this
       figure is missed. The same RTL before the changes to the fetch unit,
       with only the pool raised to 1,536 entries, gave the same 17,265
       cycles. In a run with counters bound into ``bsr_top`` (not kept in
       the repository), the cache held an item for ``bsr_resp_rx`` in 776
       cycles of the run, in 647 of them behind another event, and no
       receive WQE wait was opened and no slot starved. The rest of the gap
       lies outside the responder's admission, on a path that was not found.
   * - ``top_rq_many_400g``: requests dropped on side b
     - Side b drops 37 requests for lack of room (333 with the pool of 1,024
       entries, ``make test T=top_rq_many_400g``), which NAK-sequence errors
       recover, and the test passes. In a run with counters bound into
       ``bsr_top`` (not kept in the repository), the cache held an item for
       ``bsr_resp_rx`` that was not taken in 3,017 cycles: in 1,773 another
       event, mostly one of the 1,536 arrivals, took the cycle, in 1,005 the
       park contexts were short and in 339 the job queue was full. 31 receive
       WQE waits were opened, no slot starved, and each QP's window came in
       one read. One arrival event per WQE (row P9) is the larger part.
   * - Receive drops behind a long cache miss under eviction
     - ``top_err_evict_timer_200g`` passes with one transport timeout on side
       a, but side b still drops 10 requests for lack of room
       (``RX_NO_ROOM``), which NAK-sequence errors recover. The 400G row
       drops none. The drops are older than the receive WQE pool. The same
       row dropped 14 frames on the commit before the pool (``8d373df``) and
       on the pool commit (``c5e5516``), and 7 on ``d924475``, and passed on
       each. 33 QPs share one set of 8 ways, victims are chosen round robin
       among the waiting entries, and with 4 writeback rows at most about 4
       ways are freed per host write latency. In a run of the row with
       probes bound into the top (not kept in the repository), made before
       the transmit fix described in ``doc/design/req_tx.rst`` (section
       Resend prefetch), the oldest receive handle waited 8,811 cycles for a
       victim, and the receive ring, which is reclaimed in handle order,
       filled behind it. Choosing victims in the order the entries opened
       was not tried.
   * - ``bsr_cq`` alone at 480 MHz
     - ``make synth-units UNITS=bsr_cq BUILD=200g`` misses 2,083 ps by 40 ps
       on the path from the read pointer of the requester's wait queue
       (``u_in.g_queue[0].u_queue.rd_ptr_reg``) through the head's write
       number check and the QP error queue to the ``s_qperr_ready`` output,
       timed against 600 ps of output delay. The same path missed by 89 ps in
       the run before the wait queues and pairing were added. Registering the
       QP error input, so that ``s_qperr_ready`` depends only on flops, would
       take it off the path, but it was not done. The worst path between
       registers has 84 ps (``doc/synthesis.rst``).
   * - ``top_min_frames``: 60-byte Send Only frames at one per cycle
     - Every Send Only needs a placement write and a CQE write, two host
       writes per frame against one AW per cycle. The test offers frames
       above the rate of the requirement and is kept as it is.
   * - Timing at 480 MHz for the whole top
     - Neither build of the final RTL was synthesized whole. The 400G build
       of commit ``48703e7`` met 2,083 ps at the slow corner with estimated
       wires (36 ps of slack). That commit registers the Atomic data and the
       duplicate ring compare of ``bsr_resp_rd_atomic``, which were taken out
       and are now registered again, with the unit's host requests held
       until taken. Without them the path from ``u_dma.u_rd.out_data_reg``
       to ``u_resp_rd.u_serve.u_atomic.dr_orig_reg`` had −4.1 ps on commit
       ``ff2dc30``. The whole top has not been synthesized with them again.
       The 200G build of commit ``71c6d5e`` misses by 34.4 ps
       in the execute stage of ``bsr_req_comp``, from the bypass select to
       the rewind-pending bit of the new slice, after the placement hold of
       the requester was added. Its best figure, on ``ff2dc30`` before that
       hold, was 28 ps (``doc/synthesis.rst``, section Current result). The
       hold is now decided on the slice as read and on the forwarded slice
       in parallel and picked by the bypass select last. A run of
       ``bsr_req_comp`` alone with that endpoint reported moved it from
       −77 ps to +16 ps before repair, and the equivalence checker found the
       unit's netlists before and after the change equal, but the whole top
       was not synthesized with it.
       These are estimates before layout. Layout, hold timing and
       equivalence checks of the netlist have not been run.
   * - ``top_cc_rate_400g``: throughput of unmarked pairs while the marked
       pairs are paced
     - Four pairs send 16 KB Writes at a 4 KB PMTU, and each pair is limited
       by its own grant loop (a WQE fetch and a payload read per 16 KB
       grant), not by the line. In a run of ``top_cc_rate_400g`` with
       ``cfg_pace_en`` of side a forced low, the unmarked pairs sent 98,304 to
       110,592 payload bytes in each of windows 1 to 5. With ``RP_EN`` set
       they sent 98,304 to 114,688 in windows 1 and 2, but in each of windows
       3 to 6 at least one of them sent only 81,920 or 86,016, below the
       test's floor of 92,160 (0.9 of a quarter of the line). A trace of the
       session ends with ``RP_EN`` set showed grant loops of 718 to 752 cycles
       for the unmarked pairs, against the 583 to 655 that the forced run's
       windows imply. In the trace each unmarked pair closed its bursts within
       35 cycles of a marked pair, and a marked pair that is rate limited but
       owes nothing still waited about 31 cycles for its full result. The
       suspected cause is that the WQE fetches of pairs that close in step
       queue behind each other's payload reads. The read path was not traced.
       An early answer that also covers a query with no deficit would need the
       bucket result well before stage 17 of the rate pipeline.
   * - One-packet messages reach about 0.45 to 0.49 descriptors per cycle in
       ``bsr_req_tx``
     - Each session holds four WQEs with one fetch outstanding, so sixteen
       sessions keep at most 64 WQEs in flight, and on the 512-bit bus a small
       Send needs one beat for its WQE and one for its payload. Measured by
       ``req_tx_small_rate`` and ``req_tx_zero_rate``.
   * - Line and branch coverage
     - ``make ci`` measures the 200G unit rows (``make ci-coverage``) and
       ``make regress`` both builds (``make coverage``), and each build must
       reach 90% of lines and branches. The last runs met it, with 95.4% of
       lines and 93.7% of branches at 200G and 94.8% and 92.4% at 400G, but
       they left out the rows that run to their watchdog under Verilator, and a
       whole ``make coverage`` run was not made (``doc/verification.rst``,
       section Coverage). The top-level benches are not built under Verilator,
       which stopped at 12.5 GB on an earlier attempt, so ``bsr_top.v``,
       ``bsr_cmd_merge.v`` and ``bsr_timer_code.v`` count at 0%. The test
       plan's cover points C1 to C12 are not collected, because no bench holds
       a cover property or covergroup for them.
   * - Rows that fail under Verilator only
     - The 17 200G ``resp_rd_spec`` rows, ``resp_rd_smoke_order`` and
       ``resp_rd_smoke_random`` run to their watchdog under Verilator and pass
       in the simulator. The Verilator model loses a raised valid when a task
       drops and raises it in one time step (``tb_nba_order_selftest``). The
       benches now drop valid above the raise, which cured ``resp_pool_p3``,
       ``resp_pool_p7`` and ``resp_rd_smoke_ird``, but a trace of
       ``resp_rd_spec_read`` still shows a raise lost after a Send's entry, so
       these rows stay listed. ``tb_nba_order_selftest`` keeps the old drive on
       purpose and fails under Verilator. The 400G ``resp_rd_spec`` rows,
       ``resp_pool_p7_400g`` and the 400G smoke ``_ird`` and ``_random`` rows
       were not run under Verilator. The smoke rows ``_pool_full`` and
       ``_atomic_shared``, added with the atomic unit's waiting lists, also
       stop under Verilator and pass in the simulator, with any one of
       ``bsr_resp_rd`` and its submodules started from random values. Their
       cause was not analysed.
   * - ``make ci`` run time
     - ``make ci`` now runs 441 of the 499 test rows beside the checks and the
       200G coverage. Estimated from the rows' CPU time, it takes 1,032 s on an
       idle 8-core machine and 3,493 s on 2 cores, and the lane of the checks
       and coverage sets the length (``doc/verification.rst``, section Run
       time). The shared machine ran rows 2.1 to 2.6 times slower than their
       CPU time, and ``.ci/run`` was not run whole on a clean clone after the
       change.
   * - No proof of the requester's completion order
     - The requirements ask for a proof that WQEs of one QP complete in
       posting order and that every record is completed and freed exactly
       once. ``bsr_req_comp`` keeps its records in a linked list that spans
       the record RAMs, the walk queues and the retire logic, so no
       submodule holds the property alone, and the unit was being changed
       at the same time. In simulation only the top-level tests check the
       order, of the completions written to the host (``bsr_cqe_order_chk``).
   * - Row
     - Reason
   * - m020
     - The requester completer's ready for its completion records is taken
       from the responder's port (``cr_ready[1]`` for ``cr_ready[0]`` in
       ``bsr_top.v``). It was killed by ``top_random_backpressure_200g`` on
       the tree at 310fd1f. Run against the main line at 1fa22e4, after the
       completion queue changes, the same test passes with the mutant, so
       the test no longer holds the two completion ports apart. The row is
       marked survived until a test kills it again.
   * - m009
     - SRQ table write enable forced in one execute branch of the responder.
       The forced write stores the word just read, which the read stage and
       its one-entry bypass keep equal to the stored word, so no port of
       ``bsr_resp_rx`` shows it. The runner proves
       equivalent rows with the mutated file's own module as top, where the
       write enable is an output. A proof with ``bsr_resp_rx`` as top was
       tried with Yosys: both designs with 2 slots, 2 SRQs, 16 pool entries
       and the park, fetch and job tables cut down so that every RAM is built
       from flops, then ``equiv_make`` and ``equiv_induct -seq 2``. The SRQ
       number fields of the fill, doorbell and table-write inputs had to be
       held below 2, because at 2 SRQs a 10-bit number aliases SRQs that are
       distinct at 1,024, and the bypass then misses. The induction had not
       ended after 24 minutes, and a second run that first merged the equal
       logic (``equiv_struct -icells``) was still merging after 16 minutes,
       both on a machine with a load near 80. That is past the runner's
       30-minute limit, so the row stays a survivor.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Capture check of the scripted-peer tests
     - The model now logs Read responses, Atomic Acknowledges and predicted
       NAKs, and the ``top_b2b_*`` tests, the forward-progress tests and the
       ``top_rd_ird_many``, ``top_rd_long_short``, ``top_rd_dup_gbn`` and
       ``top_loop_atomic`` rows match them. The other tests against the
       scripted peer do not run the capture check, because their peers
       inject responses and errors that the model does not log.
   * - Frames offered above 297.6 Mpps
     - A 2-byte payload is padded to 4, so the ``top_minrate_*`` rows run
       the MAC model at 205 Gb/s (204 for the mix) to offer 62-byte frames
       one every 1.611 cycles (1.606 for the mix), slightly above the rate
       of 60-byte frames at 200 Gb/s.
   * - No rule for a WQE that finds every shared record in use
     - The interface specification limits each QP to ``REC_CAP`` WQEs in
       flight (1 to 8,192) and the requirements give 8,192 shared records,
       but neither says what happens to a WQE whose QP is below its
       ``REC_CAP`` when all 8,192 records are taken. Whether it waits, in
       what order waiting QPs get freed records, and whether one QP can
       keep another from sending are not stated. Nor is it stated when the
       records of a QP moved to ERR become free. ``top_rec_cap_max_200g``
       therefore prints the WQEs sent while the pool is full and checks only
       that every WQE completes, and ``top_rec_flush_200g`` expects the
       records back once the flush completions are written.
   * - Record tests with one QP at ``REC_CAP`` 8,192
     - No test fills the pool from one QP. The session of a QP holds four
       WQEs with one fetch outstanding (see the row on one-packet messages
       above), so at the default read latency of 480 cycles 8,192 WQEs of
       one QP would take about a million cycles. The ``top_rec_*`` tests fill
       the pool from 16 QPs and lower the read latency of side a to 64
       cycles, so the records are not stressed at the default latency.
   * - Run time of the ``top_rec_*`` tests
     - While side a fills the records, side b drops Writes for lack of room
       (1,076 frames in a run of ``top_rec_fill_200g``, 4,606 in
       ``top_rec_fill_400g`` and 918 in ``top_rec_flush_200g``), although
       side a sends only 8,192 frames in 35,520 cycles. While a stale kill
       flag of the transmit prefetch still voided some packets, the two 200G
       tests dropped 179 and 358 frames. Why the count rose once every
       packet was sent has not been traced. Each drop makes side a resend
       the rest of that QP's 512 WQEs after the release, and a drop of the
       last request of a QP waits for the ACK timeout. On a loaded machine
       ``top_rec_flush_200g`` took 255 s and ``top_rec_gbn_lossy_200g`` 503 s,
       above the time meant for CI, and with less load
       ``top_rec_cap_max_200g`` took 64 s. Why side b has no room at that
       rate has not been traced.
   * - ``top_rec_gbn_lossy_200g`` does not rewind inside a message
     - The drops for lack of room above also hit the QP whose Write Middle
       the test removes. In the run with seed 5 the capture shows that QP's
       resend starting at the Write Only two PSNs ahead of that Write, so
       the run checks go-back-N with every record in use but not from a PSN
       inside a message. The test does not check where the rewind starts.
   * - Responder job pool limits
     - The pool holds 32 jobs for all QPs, and every admitted Read, Atomic
       and duplicate takes one until its last response is sent. A Read,
       Atomic or duplicate entry waits while fewer than three are free, and
       the entries behind it, ACKs and NAKs of other QPs included, wait with
       it. An ACK or NAK entry at the head does not wait for the pool. Jobs
       are written to the response ring at admission, but none is taken out
       of the pool to wait there, so there is no waiting list of QPs, no
       quantum and no bound on the wait of a QP behind other QPs' jobs. Up
       to four duplicate ring searches run at a time. Duplicates do not
       count toward ``MAX_IRD``, and a QP with 31 jobs queued drops further
       duplicates. A duplicate whose entry was overwritten by the sixteenth
       later Read or Atomic of its QP before its search is dropped, which
       only a requester beyond ``MAX_IRD`` outstanding requests can cause.
       In the atomic unit, an Atomic of
       a new address waits for a free table entry while all eight are in use,
       and the Atomics behind it wait too.
   * - Receive WQE pool limits
     - The fill epoch has 8 bits, so a WQE read that lands after 256
       writeback and fill pairs (or 256 reclaims) of its slot, for the same
       QPN and index range, would be taken as current.
       ``resp_pool_epoch_wrap`` checks the bound one pair short of it. An idle
       slot is reclaimed only after a full walk of 1,024 slots without an
       item, so a starved QP can wait up to two walks for it. The pool tests with a pool of 32 entries
       (``resp_pool_p5``, ``resp_pool_p6``, ``resp_pool_random``) run in the
       200G build only. Synthesis of the unit can warn (FLOW-064) that the
       pool read addresses are unknown after power-up, where the context
       bypass chooses between equal words by an unreset slot number. The read
       enable is low until the first item, but no gate-level run has checked
       it. The last 200G run of ``make synth-units UNITS=bsr_resp_rx`` met
       2,083 ps with 66 ps of slack, with 516 macros. The 400G build of the
       unit has not been synthesized since the pool grew to 1,536 entries.
   * - Limits of the ``bsr_resp_rd`` unit testbench
     - ``tb_resp_rd_spec`` translates through contiguous regions only, so a
       packet chunk never spans two pages of a paged region. It injects one
       error on a ring-entry write (``resp_rd_spec_werr``) and none on the
       rewrite of an Atomic's original value, and it logs ``m_perr_*`` without a check,
       because the design page does not describe that port. The MSN of
       a response is checked as one of the values the specification allows
       when the descriptor is taken, and exactly only in
       ``resp_rd_spec_msn``. The MSN of a NAK is not checked, because the
       design page does not give it. ACK coalescing is checked by order, by
       write numbers and by the ACKs left unsent at the end, not ACK by ACK.
       A Read and a later Atomic of the same QP on the same bytes are not
       sent, because the specification does not say which value the Read
       returns.
   * - ``LOAD`` behind a late packet's context read
     - A ``LOAD`` that meets a late packet's context read, or a copy in
       RESET on a still open entry, is refused until that entry closes
       (``qpc_load_read``). While packets of the QP keep arriving the entry
       can stay open, so the ``LOAD`` is delayed for as long as they do. A
       copy in a state other than RESET that a read issued before firmware's
       write installed is still taken as current.
   * - Flush after a failed context read
     - A QP installed in ERR by a failed read is flushed with the context
       values that the read delivered, so its SQ range and receive flush
       come from data returned with the error. ``qpc_fill_err_flush`` checks
       only that the two items are sent once, not the CQEs that follow.
   * - Responder ring-entry write error
     - A failed write of a response-ring entry at admission moves the QP to
       ERR, but the responses already queued are still sent, the request's
       own included, because the error returns after the job may have
       issued.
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
   * - Error completions wait for the placement of a Read
     - When a QP fails while a Read or Atomic whose responses have all
       arrived is still being placed, its completion and those behind it,
       and the flush hand-off, wait for the B response of its last write. A
       write that never gets one keeps the QP from flushing, as it does after
       a QP error item.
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
     - Eight slots can have failed placement writes waiting at once. A ninth
       slot's error waits in ``bsr_dma``, which holds the done number of
       every host write behind it. If the requests that cover all eight
       waiting errors also wait for a write after the held one, nothing moves
       again. A second error of a slot is merged, so the slot's requests
       that cover writes between its first and its last failed write are all
       marked failed, also those whose own writes succeeded.
   * - Placement error in a message that never ends
     - A failed write in a Send or Write whose last packet never arrives is
       covered by no request. The QP is not moved to ERR by it, and the
       entry stays until a fill or a receive flush of the slot.
   * - Placement check of an RDMA Write without immediate
     - Each such Write with data ends with a completion request of its own,
       so a stream of small Writes takes the completion queue as a stream of
       Sends does. Not measured.
   * - SRQ limit event waits for a later bind when its queue is full
     - The responder holds two SRQ limit events for ``bsr_cq``. A bind that
       crosses the limit of a third SRQ while both are taken leaves that SRQ
       armed, and its event is raised at its next bind
       (``resp_srq_limit_busy``). If no further Send reaches the SRQ, no
       event is raised although fewer WQEs are left than the limit.
   * - SRQ last-WQE event ahead of the last flush CQE
     - The event waits until the flush request of the bound WQE has left the
       wait queue, not until its CQE is written. EQEs take the write register
       ahead of CQEs, so the EQE can reach host memory a few cycles before
       that CQE.
   * - Pin of a coalesced ACK in ERR
     - In ``resp_rqflush_srq``, a Send First without AckReq followed by the
       move to ERR left one of six pins unreturned, which points at the ACK
       snapshot that ``bsr_resp_rd`` holds for a QP that answers nothing
       more. The test sets AckReq to avoid it. Not analysed further.
   * - One flush read at a time
     - Each flush engine reads at most eight WQEs per host read latency and
       takes one range at a time, so one QP with a long SQ or RQ delays the
       flush CQEs of other QPs. The two engines share one read client, and
       the SQ engine wins when both ask. When the four-entry range queue of
       ``bsr_req_tx`` is full, its item pipeline stalls for every QP until a
       range is taken. Four receive ranges can wait for the RQ engine. A
       fifth waits at the head of the responder's requests, and so do the
       receive completions of every QP behind it.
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
   * - Pacing measured in the 200G build only
     - ``top_cc_pacing_200g`` measures one paced QP at a time, and one paced
       QP beside three unpaced ones. There is no 400G pacing test, and many
       paced QPs at once are run only by the calendar's unit test
       (``tb_bsr_sched_cal``).
   * - CE marks are not counted
     - The register map has no counter of received CE marks, and none for
       the marks that ``bsr_cc`` drops when its eight-entry CE queue is full
       (``stat_ce_drop``). The congestion tests therefore compare ``CNP_TX``
       and ``CNP_RX`` with the link and with the CNPs that tshark decoded,
       and only bound the CNPs of a marked pair by its CE marks.
   * - Receive ring reclaimed in handle order
     - A request held by the responder keeps its receive-ring space, and the
       ring is reclaimed in arrival order, so a long hold makes the parser
       drop frames for lack of room. Dropped requests are recovered by NAKs
       or transport timeouts. A peer that keeps 16 Reads outstanding on each
       of 64 QPs loses requests this way.
   * - Repeated logic and literal widths
     - The slice fill and writeback handshake is one shared module
       (``bsr_slice_port``) in ``bsr_resp_rd``, ``bsr_resp_rx``,
       ``bsr_req_tx``, ``bsr_req_comp`` and ``bsr_tx_encap``. ``bsr_cc`` keeps its own,
       because its slice image is complete only two cycles after entry, from
       two pipelines (``doc/design/cc.rst``). The ports of the split units
       have named widths, but many buses inside the older files (the fill
       address arithmetic of ``bsr_qpc``, the pipe and fetch of
       ``bsr_resp_rx``, and ``bsr_cq``, ``bsr_dma`` and ``bsr_mpt``) still
       use literal widths.
   * - Slice port costs
     - With the shared port, ``bsr_req_comp`` takes one more cycle and a
       224-bit register for a writeback, and ``bsr_req_tx`` takes no new
       item while a fill or writeback waits (about two cycles for a fill and
       three for a writeback). Throughput under heavy eviction was not
       measured after the change.
   * - Structural files past the 600-line guide
     - ``bsr_top.v`` (1,519 lines without comments and blank lines) and
       ``bsr_resp_rx.v`` (668) are mostly instance wiring of their units and
       are not split. ``bsr_resp_rx_item.v`` has 645 lines, 559 without
       comments and blank lines.
   * - File splits without a full equivalence proof
     - Each split was checked against the file before it outside the
       repository. The splits of ``bsr_req_comp_exec.v``,
       ``bsr_req_tx_items.v``, ``bsr_qpc_wait.v``, ``bsr_csr.v`` and
       ``bsr_resp_rx_exec.v`` were proved equal. Six splits have no full
       proof: ``bsr_req_comp.v``, ``bsr_qpc.v``, ``bsr_resp_rd.v`` (split
       twice), ``bsr_resp_rd_pay.v``, ``bsr_cq.v`` and
       ``bsr_resp_rx_place.v``. Earlier runs proved ``bsr_resp_rd.v`` and
       ``bsr_resp_rd_pay.v`` with their submodules, RAMs and FIFOs as black
       boxes, ``bsr_cq.v`` with black boxes whose unnamed input expressions
       were not compared, and ``bsr_resp_rx_place.v`` between two
       synthesized netlists only. A later attempt compared the synthesized
       200G netlist after each split with the RTL before it, with the RAM
       wrappers as black boxes and ``rst`` held low. Every run (4 to 10
       minutes each) ended without an answer. Registers that synthesis
       removed or made constant (372 bits in ``bsr_resp_rx_place``, 256 of
       ``u_read.tag_free_reg`` in ``bsr_resp_rd_pay``, 885 in
       ``bsr_req_comp``) found no partner, and the slice port of
       ``bsr_req_comp`` holds state that the old file kept in other
       registers. ``bsr_qpc.v`` changed behaviour in the same commit (the
       ``LOAD`` hold), so it cannot be proved against its parent as it is.
       The removal of resets from data registers is covered by simulation
       only, including the rows that start units from random register
       values.
   * - Event queue of ``bsr_req_comp`` through a refused miss
     - ``bsr_req_comp`` takes no item while its event queue lacks room, and
       that queue drains only into the cache. An item for ``bsr_req_comp``
       no longer stalls the local lane (it waits in its source buffer, and
       replays reserve their place). But a rewind or credit that misses and
       is refused for want of a wait entry or a park place blocks the
       cache's source buffer of ``bsr_req_comp`` until an entry closes, and
       the entries can wait for room in the full owner queue of
       ``bsr_req_comp`` or for a way that its items pin. The model
       ``model/progress.m`` finds this deadlock with two park places
       (``doc/model_check.rst``). ``top_progress_comp_events_200g`` fills
       these queues in the RTL (81 evictions, 10 timeouts and 13 refused
       misses on side a) and passes, so it has not reached the deadlock. A fix needs either an event queue of
       ``bsr_req_comp`` that merges the feedback of each slot, so that it is
       sized for everything the unit can produce, or wait entries and park
       places that only feedback can take.
   * - Statistics counters after reset
     - ``bsr_top`` registers the statistics pulses before the counters of
       ``bsr_csr``, which clear from a registered copy of their reset, so
       events in the first cycles after reset are not counted and the reset
       must be held for at least two cycles.
   * - Resend prefetch behind a refused GRANT
     - The idle drop of a pending resend prefetch is gone, and the
       scheduler's grant limit (255 in ``bsr_top``) no longer stops the
       GRANT of a rewound QP. One path of the loop is still open. When the
       GRANT at the head of the scheduler's source buffer in the cache is
       refused for want of a wait entry, the rewound QP's GRANT waits
       behind it until an entry closes, and the entries can wait for
       victim ways that the descriptors behind the pending prefetch pin.
       No test has shown it, and the model does not hold the descriptor
       queue. ``top_err_evict_timer_200g`` and ``_400g``, which stopped in
       this loop under the limit of 16, pass without the drop.
   * - Key invalidation drain
     - The drain covers host writes issued before the last old result was
       taken. Host reads through the key have no write number and are not
       covered.
   * - Payload rings on register files
     - The payload rings of the parser, ``bsr_req_tx`` and ``bsr_resp_rd``
       (64 register-file macros each at 200G, 128 for the 400G response
       buffer) are still read and written in the same cycle on two-port
       register files. Their readers give an address every cycle with no
       ready and take the data two cycles later, while the receive ring is
       written at line rate from a MAC port that cannot be held. A banked
       arrangement with a shared write queue (four single-port banks, a read
       always served, a write waiting for a cycle in which its bank is not
       read) was built and passed the unit and top-level tests, but it loses
       a write when a reader stays on one bank while writes to that bank
       queue up, and no bound on such runs of the three readers has been
       shown, so it was not taken. The record bodies and link RAM of
       ``bsr_req_comp`` and the configuration copies of ``bsr_req_tx``,
       ``bsr_resp_rd`` and ``bsr_tx_encap`` are on single-port macros.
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
   * - Moves to ERR in the requester completion unit tests
     - ``BSR_LK_QPERR`` is sent only by the directed ``req_comp_qperr_*``
       cases, never by ``req_comp_random``. A move to ERR in the same cycle as
       a NAK-sequence's search walk is not sent, because whether the REWIND
       still leaves is not specified.
   * - Reference of ``req_comp_qperr_atomic_guess``
     - The unit may drop responses while the next Read or Atomic is a guess,
       so this case keeps its own reference instead of the QP model. It
       accepts every REWIND whose PSN lies between the oldest WQE not yet
       completed and the Atomic, and answers it, and it fires the ACK timer
       when nothing else moves. It checks that every WQE completes with
       status 0 in order, that the Atomic completes only after the write of
       its original value has finished, and that no more than ten rounds are
       needed.
   * - Same-QP items in the requester completion random test
     - ``req_comp_random`` keeps the items of one QP at least 40 cycles
       apart, because its reference model has no timing. The forwarding
       between consecutive items of one QP is covered only by the directed
       cases ``req_comp_same_qp`` and ``req_comp_read_pair``.
   * - NAK-sequence right behind an ACK of the same QP
     - When an ACK retires the head record and a NAK-sequence of the same QP
       follows in the next cycle, the NAK reads the old head, finds it stale
       and rewinds through a walk. Items that arrive meanwhile can move the
       rewind to a later PSN than the NAK named. The resend then starts
       later, which is safe, but the reference model of the unit tests does
       not expect it, so ``req_comp_same_qp`` leaves a cycle between the two.
   * - Reset checks at the ports of ``bsr_top``
     - ``bsr_reset_port_checker`` checks every port from the second cycle of
       ``rst`` on, not its first cycle. It checks valid, ready and the
       control fields of a valid transfer for unknown bits, not data buses,
       because register reads can return MSI-X words that reset leaves
       alone. No test resets the engine with a register access in flight,
       because the register bus model cannot drop a request that waits for
       its response. A frame in the first cycle after reset targets a QP in
       RESET only. Whether synthesis kept the 15 reset copies of ``bsr_top``
       apart was not checked.
   * - Cross-unit paths of the whole top
     - The outputs registered at unit boundaries were chosen from unit runs
       (``doc/synthesis.rst``). The depth of each path inside the receiving
       unit was not measured, and the grant of ``bsr_tx_encap`` still runs
       from ``s_rsp_td_data`` to ``s_rsp_td_ready`` through 8 cells.
   * - Single-port configuration copies
     - The configuration copies of ``bsr_req_tx`` and ``bsr_resp_rd`` and the
       address vector of ``bsr_tx_encap`` are on single-port macros, whose
       area per bit is larger than that of the register files. The
       encapsulation unit grows by about 6,500 um\ :sup:`2` for 48 fewer
       macros, and the floor saved is an estimate, because layout was not
       run. The whole top was not synthesized with the change. The run of
       ``bsr_resp_rd`` alone (``make synth-units UNITS=bsr_resp_rd``, 200G)
       misses by 47 ps on the register to output path from
       ``u_serve.u_jobs.valid_reg`` to ``s_rsp_ready``, against 11 ps before
       the change on the same path. With the pool's free count in a register,
       the same run meets 2,083 ps with 65 ps of estimated slack
       (``doc/design/resp_rd.rst``, section Timing). The run of ``bsr_tx_encap`` warns that
       the writeback registers of its slice port are never loaded,
       which is expected, because the address vector is never written back.
       Bound assertions (``dv/checkers/bsr_cfg_ram_checker.sv``) check that
       no read meets a fill write. In ``bsr_resp_rd`` with admission left
       open during a fill, ``resp_rd_spec_fill`` and ``resp_rd_spec_evict``
       still passed, because they never brought an event and a fill write
       into one cycle. ``tb_encap`` fills only before its traffic. With the
       grant hold of ``bsr_tx_encap`` removed, ``top_evict_200g`` failed on
       the assertion, so that test does grant and fill in one cycle.
   * - Receive order check across an SRQ entry write
     - Writing an SRQ entry restarts its indices at 0, so a QP on that SRQ
       can complete a lower ``WQE_IDX`` than before. ``bsr_cqe_order_chk``
       does not know which QPs use which SRQ, so an SRQ entry write restarts
       the receive index order of every QP. A receive WQE of an RQ consumed
       twice across such a write is not caught by the checker.
   * - SRQ limit event timing at the top level
     - The ``top_srq_limit_*`` tests check which events reach EQ 0 after each
       step of Sends, not the cycle of each event against its bind. A
       deferred event, which the specification allows when both places for
       limit events are taken, is not told apart from one raised at its
       bind.
