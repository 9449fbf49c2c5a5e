Known issues
============

Every known failure, missed target, missing feature and weakness is listed
here with its reason. A failing test is kept in ``dv/tests.list`` and marked
``xfail`` there with the pattern of its first error, so that it is reported
without failing the run while it fails in that way.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Receive WQE fetch, row P9 of the pool review
     - The fetch unit is built for 320 reads in flight but keeps 256, because
       the host read client carries 8-bit tags.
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
   * - Read and Atomic results of six QPs at one response every 3 cycles
     - ``top_fault_resp_search_six_200g`` and ``_400g`` fail. Six QPs have
       their chains of WQEs answered together, one frame every 3 cycles,
       and 44 of the 66 responses are Read Responses or Atomic
       Acknowledges. ``bsr_req_comp`` places one such response at a time,
       in about 16 cycles, 9 of them waiting for the memory check of
       ``bsr_mpt``. Its job queue fills, its owner queue in the context
       cache stays full, the cache's network lane stops taking descriptors,
       and the parser drops 5 responses at its full descriptor queue while
       the ring and the handles are nearly empty. Two QPs rewind by implied
       NAKs and resend 8 requests, which the scripted peer does not answer,
       and the QPs' ACK timeout is far beyond the 40,000 cycles that the
       test waits, so 8 completions are reported missing. With a peer that
       answers the resent requests, every WQE completed with correct data
       in both builds (a probe outside the suite). The row with two QPs and
       5 cycles between frames passes.
   * - Minimum-size frames at 297.6 Mpps into resident QPs, 200G build
     - The target is missed. Each ``top_minrate_*`` row offers 8,192 frames
       one every 1.611 cycles (1.613 for zero-length Sends, 1.606 for the
       mix) to 64 QPs. ``top_minrate_ack``, ``top_minrate_ack_cqs``,
       ``top_minrate_write`` and ``top_minrate_mix`` pass. The Send rows
       still drop frames for lack of room, and after the first drop of a QP
       the scripted peer resends nothing, so its later Sends are out of
       sequence. The figures below come from ``make test
       T='^top_minrate_(send|send_cqs|send0_cqs|send_1k|mix)'``, with AW
       busy counted while the frames arrive.

       ==================================== ======= ======= =====================
       row                                  dropped AW busy most writes, reads
                                                            in flight
       ==================================== ======= ======= =====================
       ``top_minrate_send``, one receive CQ 21      77.3%   461, 177
       ``top_minrate_send_cqs``             10      85.1%   486, 172
       ``top_minrate_send0_cqs``            17      32.1%   327, 182
       ``top_minrate_send_1k``, 1,024 QPs   2,737   1.5%    30, 17
       ``top_minrate_mix``                  none    67.1%   361, 116
       ==================================== ======= ======= =====================

       Before receive WQE reads were delivered as one arrival per read, these
       rows dropped 832, 832, 831 and 596 frames and kept 16 reads in flight.
       In ``top_minrate_send`` the responder now takes 1.5 events per Send
       (0.93 a cycle), and what holds the Sends is the host write path. Probes
       bound into the top for one run of the row (not kept in the repository)
       showed that, once the payload write of a Send fitted in one ring beat
       (``doc/design/dma.rst``), the host write issue took a write in 87% to
       92% of the cycles from cycle 12,000 to 13,000, about 0.6 payload
       writes a cycle and the rest completion writes. The post stage of
       ``bsr_resp_rx`` waited for the write issue in about a quarter of those
       cycles and for ``bsr_resp_rd`` to take its responses in up to a sixth.
       The job queue then filled, the cache's network lane waited for room
       and the parser dropped frames at its full descriptor queue. No receive
       WQE wait was opened and no Send parked. The other rows were not
       traced. ``top_minrate_send_1k`` now completes its warm-up of one Send
       to each of 1,024 QPs, but in its burst 1,000 receive WQE waits are
       refused (``WAIT_REFUSED``), because 1,536 pool entries hold about 1.5
       WQEs per QP.

       ``top_minrate_straddle`` is a measured row and was not run again. Its
       2-byte payloads cross a 64-byte line, 80,263 frames were dropped and
       the peer's go-back-N resent 95,200 before all 8,192 Sends completed,
       each exactly once, after 470,518 cycles.
       ``top_minrate_write`` passes with its 2,048 Write Only frames one
       every 2.0 cycles, because they take two bus beats.

       The drop counts above were measured before dual-port arrays of 128
       words were built from two 64-word macros. In ``make ci`` on commit
       ``381ea6b``, ``top_minrate_send``, ``top_minrate_send_cqs`` and
       ``top_minrate_send0_cqs`` end with 1,272, 1,386 and 1,755 completions
       missing after 40,000 cycles, against 2,047, 1,159 and 1,650 before.
       Their drop counts were not measured again.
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
   * - ``top_loop_atomic_200g`` and ``_400g``: requests dropped for lack
       of room
     - 16 QPs send four Fetch-and-Adds each to one address and 16 other QPs
       sixteen each to addresses of their own, while every host write takes
       200 to 1,000 cycles to its B response. The engine drops 218 (200G)
       and 215 (400G) of the 320 request frames for lack of room in the
       responder's job pool, and the scripted peer resends nothing, so the
       row stops at its cycle watchdog. The lost updates once reported here
       were a fault of the testbench's memory model, which landed no write
       after a younger write fell due first. With the model fixed, the rows
       with only the shared address (``top_loop_atomic_shared_*``) pass and
       every Atomic Acknowledge carries a value that an order of the
       Atomics gives.
   * - ``top_soak_b2b_s1_400g``: retries exhausted on the lossy link
     - QP 0x12c of side a completes a Read of 57 bytes with
       ``RETRY_EXC_ERR`` near cycle 721,000, the WQEs behind it are flushed,
       and the row stops at its watchdog after 200,000 idle cycles. No
       assertion fires before it. With a retry count of 7, the QP used up
       seven retries without progress on a link that drops 1% of the frames,
       which the drop rate alone hardly explains. The cause was not traced.
       The 200G row passed in a run on commit ``f996552``.
   * - ``top_rq_many_400g``: requests dropped on side b
     - Side b drops 37 requests for lack of room (333 with the pool of 1,024
       entries, ``make test T=top_rq_many_400g``), which NAK-sequence errors
       recover, and the test passes. In a run with counters bound into
       ``bsr_top`` (not kept in the repository), the cache held an item for
       ``bsr_resp_rx`` that was not taken in 3,017 cycles: in 1,773 another
       event, mostly one of the 1,536 arrivals, took the cycle, in 1,005 the
       park contexts were short and in 339 the job queue was full. 31 receive
       WQE waits were opened, no slot starved, and each QP's window came in
       one read. One arrival event per WQE (row P9) was the larger part.
       Receive WQE reads of an RQ now arrive as one event per read, and the
       row was not run again since.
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
   * - ``top_min_frames``: 60-byte Send Only frames at one per cycle
     - Every Send Only needs a placement write and a CQE write, two host
       writes per frame against one AW per cycle. The test offers frames
       above the rate of the requirement and is kept as it is.
   * - Unit equivalence checks without a proof, 200G build
     - ``make equiv-unit BUILD=200g EQUIV_CHECKS=2 EQUIV_WALL=1200`` on the
       RTL of ``fcb07a9`` fails. ``bsr_qpc`` is undecided because synthesis
       removed the eighth macro column of both park banks, which holds only
       bits of the slot field that the park never sets, and the reference
       keeps it, so the checker cannot pair the macros. ``bsr_req_tx`` and
       ``bsr_mpt`` are undecided after the whole 1,200 s budget on the shared
       machine. ``bsr_req_comp`` is undecided after 923 s, because the checker
       found no relation between the registers of the netlist and the
       reference, and 2,411 registers have no partner. The job names no reset,
       so the checker cannot rule out start states of the netlist that the RTL
       lacks. 13 of 17 checks pass. The 400G build was not checked (Synthesis,
       section Equivalence of the units).
   * - Timing at 480 MHz for the whole top
     - Met only by estimates with small margins. ``make synth`` on commit
       ``0d36c9b`` meets 2,083 ps with 27 ps at 200G, in the execute stage
       of ``bsr_req_comp``, and 5 ps at 400G, from the SRQ write hit of
       ``bsr_resp_rx`` to its context RAM (Synthesis, section Current
       result). Margins of this size are within the error of the estimate.
       ``make synth`` now fails when an estimate misses the clock. Layout
       and hold timing have not been run on the whole-top netlists, and
       ``make netlist-sim`` and ``make equiv-unit`` were not run on the
       current RTL.
   * - Layout of the units at 480 MHz
     - The target is missed. Every unit of ``bsr_top`` is in the layout
       list at full size and routes with no violation and no open net, but
       of the 17 units 8 meet every check on their current RTL,
       ``bsr_req_comp`` (WC setup -316.9 ps, BC hold -3.8 ps),
       ``bsr_req_tx`` (-45.6 ps) and ``bsr_timer`` (-37.3 ps) miss setup,
       the layouts of ``bsr_dma``, ``bsr_mpt``, ``bsr_resp_rd``,
       ``bsr_cq``, ``bsr_resp_rx`` and ``bsr_qpc`` on their current RTL
       were stopped unfinished. Of these, ``bsr_dma`` missed by 9.0 ps and ``bsr_qpc`` by
       176.2 ps on earlier RTL, and ``bsr_resp_rd`` has never finished a
       layout. The misses are paths from input ports whose shared nets
       the hold repair padded by about the clock tree latency (300 to
       810 ps). ``make pnr`` fails for them. The logic of ``bsr_top`` itself
       and the 400G build have not been laid out (Synthesis, section
       Layout).
   * - Netlist simulation covers one row
     - ``make netlist-sim`` runs one short top-level row and the reset bench
       on each netlist. The netlist is flat, so the bound checkers of the
       units do not run on it, and the row exercises the requester and the
       completion path of one QP only.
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
   * - Line and branch coverage and cover points
     - ``make ci`` measures the 200G build (``make ci-coverage``) from every
       unit row and three top-level rows, and ``make regress`` both builds
       (``make coverage``) from every unit row and the first top-level row of
       each group. Each build must reach 90% of lines and branches and hit
       every cover point from C1 to C12. The coverage step of ``make ci``
       on commit ``2f02579`` passed, with 96.8% of lines and 96.9% of branches of the
       200G build and all 12 cover points hit, the sixth local port of C5
       waived (see Cover point C5 on the congestion unit's port, and
       :doc:`verification`, section Coverage).
       ``make coverage`` has not been run whole in either build, and the 400G
       figures are not known. Some cover points are collected in part only:
       C10 does not tell a message of exactly one PMTU apart and counts the
       zero and below-one classes over all PMTUs, C11 is collected at the top
       level only, and C13 has no label.
   * - Cover point C5 on the congestion unit's port
     - The label ``c5_waits_full_local_5`` is waived in
       ``dv/coverage/cover_waivers.tsv`` for both builds. The sixth local port
       of the cache carries the congestion unit's items and exists in
       ``bsr_top`` only, so the label can only be hit by a top-level row that
       keeps all 32 wait entries busy while ``bsr_cc`` offers an item, and no
       CI row does. The other C5 labels are hit by ``qpc_waits_full`` in the
       context cache bench, which has five local ports and four wait entries.
   * - Top-level rows past their time limit under Verilator
     - With coverage on a machine at a load average of 40 to 70,
       ``top_srq_200g`` ran past its limit of 600 s and
       ``top_lossy_directed_200g`` past its limit of 1,200 s, and
       ``top_evict_200g`` took 1,030 s of its 1,200 s. ``make coverage`` runs the first two as
       the first rows of their groups, so on such a machine it fails on them.
   * - Rows that fail under Verilator only
     - Only ``tb_nba_order_selftest`` is listed in ``dv/coverage/xfail.tsv``.
       It keeps, on purpose, the request drive that Verilator 5.052 orders
       differently from the simulator. The ``resp_rd_spec`` and
       ``resp_rd_smoke`` rows of both builds pass under Verilator since their
       benches drop valid at the falling edge, and so do
       ``resp_pool_p3_400g`` and ``resp_pool_p7_400g``. Of the top-level
       rows only those named in :doc:`verification` were run under
       Verilator.
   * - ``make ci`` run time
     - On 2 cores ``make ci`` was estimated at 83 minutes on an earlier and
       smaller set of rows, above the 75 minutes aimed at and inside the
       limit of two hours (:doc:`verification`, section Run time). The lane
       of the checks and coverage sets the length. The 2-core figure was not
       measured. ``.ci/run`` on a clean clone of commit ``893d25e`` with an
       empty HOME ran for about 50 minutes on the 8-core machine beside
       layouts and synthesis: lint, elaboration, 14 proofs, 42 mutants
       killed and 2 waived, and 637 test rows passed with 18 known
       failures, but the coverage lane failed because two files that the
       exclusions took out whole now have points. Those two rows were
       removed, and the coverage report of the same runs then passed
       (96.9% of lines, 97.0% of branches, 12 of 12 cover points). The
       whole ``.ci/run`` was not repeated after that change.
       The test rows have grown by about 150 since the estimate, so the
       2-core figure is likely above it.
   * - Completion-order proof of the requester is bounded
     - The proof ``req_comp`` (``doc/formal.rst``, section Requester
       completion order) covers the whole of ``bsr_req_comp`` with two
       slots and four records, but only to 16 cycles from reset, because
       each further step took about twice as long. It has no writeback or
       second fill of a slot and no reset after the first cycle, and it
       shows that a record is freed at most once, not that every record is
       freed. Longer runs, evictions and the drain of every record are left
       to simulation, where the twin ``bsr_req_comp_order_twin`` and
       ``bsr_cqe_order_chk`` run in every test.
   * - Write-completion proof of the DMA unit is bounded
     - The proof ``dma_wdone`` (``doc/formal.rst``, section Write
       completion) runs to 12 cycles from reset with two IDs and a window of
       4 writes. Neither the PDR engine nor a deeper bound finished, so the
       completed-write number and the write window are not proved beyond
       that bound. The twin ``bsr_dma_wdone_twin`` checks them in every
       test.
   * - RQ consumer index hand-over of the responder is not proved
     - The proofs ``resp_rx_exec`` and ``resp_rx_srq`` show that the
       execute stage binds each RQ and SRQ index once and that it sees the
       SRQ word that the table holds. No proof shows that the context word
       with the RQ consumer index, read through the context RAM and its
       bypasses in ``bsr_resp_rx_pipe``, is the current one, so the rule
       that each RQ index is bound once per pass of its ring rests on
       simulation for that step.
   * - Translation path of the memory table is not proved
     - The proof ``mpt_check`` covers the access rule of ``bsr_mpt_check``
       at the shipped widths. The page-list read and the translation cache
       that turn a granted page index into a host page are checked only by
       the MPT unit tests.
   * - ``req_tx_rewind_check_ids`` under other random streams
     - The row rewinds four QPs 37 cycles apart while a fifth QP streams a
       32 KB Write, at a 40-cycle read latency, and checks each first resent
       descriptor against 140 cycles. It passes in the simulator with its
       own seed, but misses by 6 to 43 cycles with 8 of the seeds 101 to 112
       and under Verilator, where the coverage run expects that failure
       (``dv/coverage/xfail.tsv``). Traced with probes in the bench on seed
       104: the prefetch, its kept tag and its key check take about 23
       cycles, and the resent descriptor then waits at the queue head behind
       12 to 22 descriptors of other QPs, whose payload reads the bench's host
       model, which returns a random due read each cycle, leaves waiting up
       to 159 cycles at a 40-cycle latency. Frames of other QPs queued ahead
       are allowed by the specification, and every figure seen (146 to 184)
       is within its 150 cycles plus one read latency (190). The row's limit
       of the latency plus 100 cycles is tighter than the specification.
   * - ``req_tx_rewind_stale_pool`` under Verilator
     - Under Verilator's random stream the bench never reaches a pool end
       with a WQE read in flight, so the row stops with "no pool moment with
       a WQE read in flight" and tests nothing there. The coverage run expects
       that failure. In the simulator it passes with seeds 101 to 112.
   * - Resend of a fifth QP rewound within one read latency
     - ``req_tx_rewind_many`` and ``_400g`` fail. Five QPs that have each
       sent one 2,000-byte Write are rewound in five consecutive cycles at a
       480-cycle read latency. The resend prefetch has four entries, and each
       is held until its QP has fetched the WQE again, so the fifth REWIND
       starts no prefetch and its first resent payload is read only after
       its WQE. The first four resent descriptors follow their REWIND after
       510 to 519 cycles, and the fifth after 1,002 cycles (1,030 in the
       1,024-bit build), against 580. At the top level five QPs need a
       NAK-sequence or an implied NAK within about one read latency, which a
       lossy link with many active QPs can cause. Sixteen entries met the
       row, but ``top_progress_comp_refused`` then hung with every way of its
       cache set pinned (each entry holds its REWIND's pin), so the count
       was left at four.
   * - Resend of a QP without a session while every session waits for a WQE
     - ``req_tx_rewind_sessions_busy`` and ``_400g`` fail. A QP is rewound
       after its session has ended, just after 16 other QPs were granted a
       session for one new Write each, and those sessions wait for their
       first WQE read. The rewound QP's GRANT is declined until one of them
       ends, 465 cycles later, and its own WQE read then takes another read
       latency, so its first resent descriptor follows the REWIND after 969
       cycles (961 in the 1,024-bit build), against 580. Its payload is
       prefetched at the REWIND, so the bound that remains is the wait for a
       free session (here one read latency, because every session waits for
       its first WQE read) plus one read latency for its own WQE. No frame of
       another QP is queued while the QP waits for a session.
   * - ADVANCE soon after a REWIND
     - ``req_tx_rewind_advance`` and ``_400g`` fail. A REWIND into the first
       of three Writes is followed 40 cycles later by an ADVANCE to the
       second, as when a late ACK retires the rewound WQE. The ADVANCE
       carries no record fields, so the unit cannot start a prefetch for the
       WQE it lands on, and it drops the REWIND's prefetch because that
       packet is no longer resent. The first resent payload is read after
       its WQE, and the first resent descriptor follows the REWIND after
       1,040 cycles (1,030 in the 1,024-bit build), against 580. The bound
       that remains is about two read latencies after the ADVANCE. An ADVANCE that
       does not move the resend position keeps the prefetch. At the top
       level this needs an ACK that retires the rewound WQE within one read
       latency of a timeout.

Waived mutants
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Row
     - Reason
   * - m009 (waived)
     - SRQ table write enable forced in one execute branch of the responder.
       The forced write stores the word that the execute stage read, and the
       proof ``resp_rx_srq`` shows that this word always equals the one the
       table holds at that SRQ number, so the write changes nothing and no
       port of ``bsr_resp_rx`` shows it. The runner proves equivalent rows
       with eqy and the mutated file's own module as top, where the write
       enable is an output, so the row is waived with this reason. An
       equivalence run of Yosys with ``bsr_resp_rx`` as top, at 2 slots and
       2 SRQs, had not ended after 24 minutes.
   * - m039 (waived)
     - Default of the transmit fetch's grant index set to the last session
       instead of session 0. Read from the code, the default applies only
       when no session asks (the arbiter grants whenever one asks), and then
       ``start_valid`` is low and the fetch stages carry no request, so only
       the read request's address, length and tag change while its valid is
       low. eqy compares outputs in every cycle and finds the
       ``grant_index`` partition unequal, so the runner cannot prove the row,
       and no proof of the valid-qualified equivalence was written.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Soak message lengths and peer timing
     - The soak rows keep most messages at 1 to 200 bytes and only one in
       twenty at a PMTU corner or two to three packets, because the host
       memory model and the reference model hold every byte, and a run of
       64 QPs with 200 messages each way then needs about 2 GB. The
       scripted responder of ``top_soak_peer_*`` answers as soon as a
       request arrives, loses no frame and never sends a NAK-sequence.
   * - Capture check of the scripted-peer tests
     - A scripted-peer row runs the capture check when its test calls it or
       when the row gives ``+capture_check``. That plusarg was tried on 28
       rows, one or two of each group, and is kept on the 22 that passed.
       Five failed because the model does not log what their peers inject
       or what the engine then does: ``top_flush_retry_exc`` (WQEs flushed
       before they are sent stay in the log), ``top_rqflush_mid_send`` (the
       engine sends nothing), ``top_resp_write_slverr`` (the NAK for the
       failed write), ``top_err_cq_full`` (ACKs of requests sent outside the
       model) and ``top_reset_port_write_200g`` (requests after the reset).
       ``top_atomic_order_200g`` passed the capture check but fails on the
       atomic write checker with or without it, so it was left without the
       plusarg. The other rows of the scripted peer were not tried and do
       not run the check.
   * - Back-to-back rows without the packet-log match
     - ``top_slverr``, ``top_write_rate``, ``top_err_fw_recreate``,
       ``top_err_evict_timer``, ``top_stats_lossy``, the ``top_rec_*`` rows
       and the ``top_progress_*`` rows do not match their capture with the
       model's packet log. ``top_cc_rate`` and ``top_cc_pacing`` decode it
       with tshark and count its CNPs only, as does
       ``top_cc_pacing_many_400g``. CNPs are left out of the packet-log match
       everywhere, because the model does not log them.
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
     - Before the commit that queues the completion requests of the requester
       and responder in RAM (``4634355``, merged in ``1fa22e4``), side b
       dropped Writes for lack of room while side a filled the records (1,076
       frames in a run of ``top_rec_fill_200g`` on its parent ``310fd1f``,
       4,606 in ``top_rec_fill_400g`` and 918 in ``top_rec_flush_200g`` when
       the rows were written). Each drop made side a resend the rest of that
       QP's 512 WQEs after the release, and ``top_rec_flush_200g`` took 255 s
       and ``top_rec_gbn_lossy_200g`` 503 s on a loaded machine. In the runs of
       ``top_rec_fill_200g`` on that commit and on later ones, side b drops no
       frame, so the four-entry completion queues that it replaced are the
       likely cause, which was not traced further. On ``cb1b2c0`` side b of
       ``top_rec_flush_200g`` drops none either, but side b of
       ``top_rec_fill_400g`` still drops 62. On that commit and a loaded
       machine, ``make test T='^top_rec_(fill|cap_max|flush)_200g$'`` took 652,
       108 and 141 seconds for the three rows, and
       ``make test T='^top_rec_fill_400g$'`` took 366 seconds.
       ``top_rec_gbn_lossy_200g`` was not run again.
   * - Side a drops most of the responses released together
     - Since side b takes every request, the link holds the ACKs of the 16 QPs
       while side a fills the records (1,256 in the fill row). They arrive back
       to back when the test releases them, and side a drops 1,189 of them for
       lack of room in ``top_rec_fill_200g``, 1,171 in ``top_rec_cap_max_200g``
       and 1,206 in ``top_rec_flush_200g`` on ``cb1b2c0``. A QP whose last ACK
       is lost resends after the ACK timeout, 5 times in the fill row and 7 in
       the cap row. The rows accepted resends only when side b dropped frames,
       so they failed from ``4634355`` on, until the tests also accepted
       timeout resends after drops on side a. A probe bound into the top on
       ``b0c0eeb`` (not kept in the repository) showed that in the 4,300 cycles
       after the release the descriptor queue of the receive parser stayed full
       while the ring held about 40 frames, and the context cache took 146
       descriptors, one in about 30 cycles. Every drop was for lack of
       descriptor room. Why the cache held its network input was not traced.
       The walks of ``bsr_req_comp`` that retire the 8,192 records go ahead of
       new items and are a likely reason, but this was not checked.
   * - ``top_rec_gbn_lossy_200g`` does not rewind inside a message
     - Side b's drops for lack of room before ``4634355`` also hit the QP whose
       Write Middle the test removes. In the run with seed 5 the capture shows
       that QP's resend starting at the Write Only two PSNs ahead of that
       Write, so the run checks go-back-N with every record in use but not from
       a PSN inside a message. The test does not check where the rewind starts.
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
   * - Receive WQE refill of short packets
     - A bind of a packet under 256 bytes on an RQ with a full window posted
       waits until a quarter window is missing, and a bind of a longer packet
       refills at once (see the design page of the responder receive unit,
       section Receive WQEs). One QP that takes 4 KB Sends at line rate no
       longer parks (``resp_burst_sends``, ``resp_burst_sends_400g``). By
       reasoning, and not run, a QP that binds short packets at one every
       ``T`` cycles, with ``R / 8 <= T < R / 7`` at 200G or
       ``R / 16 <= T < R / 13`` at 400G for a read round trip of ``R``
       cycles, has a window that covers one round trip without the wait but
       not with it, so it can park. With a read latency of 480 cycles that is
       a Send about every 60 to 68 cycles at 200G and 30 to 36 at 400G. No
       row paces short Sends into one QP at that rate.
   * - Receive WQE pool limits
     - The fill epoch has 8 bits, so a WQE read that lands after 256
       writeback and fill pairs (or 256 reclaims) of its slot, for the same
       QPN and index range, would be taken as current.
       ``resp_pool_epoch_wrap`` checks the bound one pair short of it. An idle
       slot is reclaimed only after a full walk of 1,024 slots without an
       item, so a starved QP can wait up to two walks for it. The pool tests with a pool of 32 entries
       (``resp_pool_p5``, ``resp_pool_p6``, ``resp_pool_random``) run in the
       200G build only. Synthesis of the unit can warn that the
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
       The reference model decides a QP's ``MAX_IRD`` limit when the unit
       takes a request and counts a job until its payload has been read,
       while the specification lets a request that arrives during the last
       response count either way, so the tests hold new Reads and Atomics
       40 cycles clear of that window and only ``resp_rd_spec_ird`` reaches
       the limit. Every path that sends a new request must also hold back
       the sixteenth request after the original of a duplicate not yet
       looked up, because the model answers a duplicate when it arrives.
       No top-level test sends a request in the cycles in which the last
       response of a Read leaves.
   * - ``LOAD`` behind a late packet's context read
     - A ``LOAD`` that meets a late packet's context read, or a copy in
       RESET on a still open entry, is refused until that entry closes
       (``qpc_load_read``). While packets of the QP keep arriving the entry
       can stay open, so the ``LOAD`` is delayed for as long as they do. A
       copy in a state other than RESET that a read issued before firmware's
       write installed is still taken as current.
   * - Records of a QP whose context writeback failed
     - A QP that a failed fill installs in ERR is not flushed, so the
       records that ``bsr_req_comp`` held for it when the writeback failed
       are never freed and stay out of the pool.
   * - Responder ring-entry write error
     - A failed write of a response-ring entry at admission moves the QP to
       ERR, but the responses already queued are still sent, the request's
       own included, because the error returns after the job may have
       issued.
   * - Placement rate at the requester
     - ``bsr_req_comp`` places one read response or Atomic Acknowledge at a
       time, in eight cycles plus the memory check latency, which is below
       line rate for Reads with a PMTU under 4 KB. Not measured.
   * - Responses held during the search for the next Read
     - After a Read ends, the record behind it is tracked on trust only when
       its link marks it as a Read or Atomic. Otherwise a walk searches for
       the next one, and admission holds the QP's items until it is found.
       A held item also holds the items of other QPs behind it for the
       length of the search, three cycles per record from the head.
   * - First response after a gap at the requester
     - The first response after a gap is accepted as a First or Only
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
   * - Resend behind a ring full of the QP's own rewound packets
     - When the payload ring is full of a QP's own packets with reads in
       flight (4 KB PMTU, 16 KB Writes) and a REWIND reaches that QP, its
       resend prefetch waits for ring room, which those stale reads free only
       when their data has returned and the ring drains, and in the 512-bit
       build the prefetch is then dropped and the payload read again after
       the WQE. Found by reading ``bsr_req_tx_pay``. ``req_tx_ring_rewind_prefetch``
       passes, and no row measures the resend time in this state.
   * - Shared WQE read tags held by stale bursts
     - The 32 WQE read tags are shared by the 16 sessions, and a burst made
       stale by a REWIND, a STOP or a session end keeps its tag until its data
       returns. If stale bursts held every tag, a fetch, a resend's among
       them, would wait up to one read latency for one to return. This needs
       about two session ends or rewinds per session within one read
       latency, and was found by reasoning. No test reaches it.
   * - Request packets just after the move to ERR
     - The cache sends ``bsr_req_tx`` a STOP item in the step after it
       writes ERR. While the STOP waits behind earlier items in the owner
       queue of ``bsr_req_tx``, a session of the QP can still commit packets,
       and those whose offer to encapsulation begins before the item pipeline
       takes the STOP are sent.
   * - NAK arrival windows of the resend budget rows
     - The ``top_fault_resend_budget`` rows sweep the NAK's arrival over 32
       or 64 cycles, and the windows in which a race of ``bsr_req_tx`` showed
       were one or two cycles wide. A change of the transmit timing can move
       a window of another race out of the swept range.
   * - Budget of ``top_resend_timeout``
     - The row checks one tick plus 150 cycles, one read latency and 32
       cycles from the deadline to the first resent packet. By the rule of
       the interface specification (Retransmission) the expiry of a cached
       context may reach the cache up to about 270 cycles later than one tick
       after its deadline. The row passes because of the timer row of its QP
       and the phase of its arm, so a change of either can fail it without a
       fault.
   * - ACK that replaces a quiet fence
     - An ACK that becomes due while a quiet fence of its QP (an ACK waiting
       to be coalesced, whose pin is returned when its writes are done) is
       present takes that fence's entry in the fence queue of
       ``bsr_resp_rd``. Quiet entries give way to response entries for up to
       15 cycles, so such an ACK can leave up to 15 cycles late. When it
       covers a later write than the quiet fence, its entry is queued again
       once the quiet fence's writes are done, behind every ACK fenced
       meanwhile, so it can leave up to one write latency after its own
       writes are done.
   * - Small Writes at the 400G line rate
     - 78-byte Write Only frames offered one per cycle to 640 QPs of the
       400G build are not all taken. In a probe of the many-fence row at that
       rate and a 480-cycle write latency, 195 of 1,920 frames were dropped
       for lack of room and 38 NAK-sequences were sent, after which the peer
       must resend. The requirements give a minimum-frame target for the 200G
       build only, so ``top_fault_fence_many`` offers its frames at the 200G
       rate in both builds.
   * - ACK delay bound of ``top_fault_fence_many``
     - The specification gives no bound on how long an ACK may wait after
       its writes are done, so the row allows two write latencies. The ACKs
       seen came one write latency and about 74 cycles after the Write with
       AckReq, so the row would not catch an ACK that is only slow.
   * - Starved list of the receive WQE pool when every slot is on it
     - The starved list has one place per slot (1,024). A slot whose refill
       leaves the head in the cycle in which an event of the same slot is
       refused again is queued again in that cycle. If all 1,024 slots were
       on the list, that push would be lost, because the list's room does
       not count the entry leaving, and the slot would stay marked as queued
       without a refill. This was found by reading the code. No test comes
       near it, and it was not shown whether all slots can be on the list at
       once, which seems unlikely because a slot on the list holds no pool
       entries and refills take admission ahead of new items. The assertion
       ``a_starved_room`` of the pool checker would report it.
   * - Mark RAM of failed writebacks
     - The unit rows check marks set while fills test other words and the
       mutant that lets a set overlap a fill's test. A set taken in the cycle
       in which a fill writes back a cleared mark bit was not forced on its
       own.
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
   * - Pacing of many QPs at fixed rates only
     - ``top_cc_pacing_200g`` measures one paced QP at a time, and one paced
       QP beside three unpaced ones. ``top_cc_pacing_many_400g`` paces 32 QPs
       at once in the 400G build, at fixed rates that together take 0.37 of
       the line and with one packet a session. Many paced QPs that share a
       full line, or change rate while they wait, are run only by the
       calendar's unit test (``tb_bsr_sched_cal``).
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
   * - Feedback of ``bsr_req_comp`` without a pin
     - A slot with REWIND, ADVANCE or CREDIT items pending in
       ``bsr_req_comp`` keeps a pin until the cache has decided them, so
       that feedback always finds its QP cached. Operations that hold no pin
       cannot give one: a walk that a read response started, the walk of a
       payload failure and an append to a flushed QP. Their slot can be
       chosen as a victim while their feedback is pending, and its writeback
       then waits until the feedback has left the table. If the cache's
       source buffer of ``bsr_req_comp`` is held by a refused item of another
       QP whose wait entry needs that eviction, nothing moves again.
       ``model/progress.m`` with ``FEEDBACK_PIN`` off finds this deadlock
       (``doc/model_check.rst``), but no RTL test reaches it. Taking a pin for
       such feedback needs a pin request port on the cache, which was not
       built.
   * - Completion requests behind an ADVANCE
     - A completion request whose operation also made an ADVANCE waits at the
       head of the event queue of ``bsr_req_comp`` until the cache has taken
       that ADVANCE (or the REWIND or ADVANCE that replaced it). Items need
       room in that queue. Pinned feedback is refused only when its QP has an
       open wait entry and the park bank is full, and then it holds the
       cache source of ``bsr_req_comp`` until an entry closes or a park place
       frees. If completion requests of QPs in a rewind fill the queue
       meanwhile, ``bsr_req_comp`` takes no items, and wait entries whose
       replays are bound for it cannot close. This was found by reasoning.
       The model has no completion requests, and no test was written for it.
   * - Resend prefetch behind a refused SQ doorbell
     - The cache sends a GRANT that finds no wait entry or park place back
       to the scheduler, so a GRANT no longer blocks the scheduler's source
       buffer in the cache (``top_progress_grant_back_200g`` and ``_400g``
       send 1,208 and 2,629 GRANTs back and pass). An SQ doorbell is still
       refused and blocks that buffer until an entry closes, because it
       carries the producer index and cannot be sent again. The GRANT of a
       rewound QP behind such a doorbell waits while the entries wait for
       victim ways that the descriptors behind the pending prefetch pin, so
       the path is still open with a doorbell at the head.
       ``top_progress_comp_refused_400g`` hung in this shape before the
       feedback of ``bsr_req_comp`` was merged per slot and kept its pins.
       It passes since, so no test reaches the hang. The model holds neither the descriptor queue
       nor doorbells. One way to close it was tried and not kept: the cache
       sent a refused doorbell back on the queue that carries GRANTs, and
       ``bsr_req_tx`` took a producer index only when it was 1 to 32,768
       ahead of its own. Both ``top_progress_comp_refused`` rows then hung,
       because the scheduler can send a doorbell again only with room in its
       output FIFO, which drains into the same cache source whose decision
       stage waited for room in the return queue. A doorbell therefore needs
       a return path that the scheduler takes without output room, or a
       cache source of its own with the GRANT held until the QP's doorbell
       has been decided. Neither is built.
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
   * - RNR timer codes above 61.44 ms
     - The timer wheel counts at most 65,535 ticks, so longer RNR waits are
       cut to 67 ms, and ACK timeout exponents above 13 to 33.6 ms.
   * - Moves to ERR in the requester completion unit tests
     - ``BSR_LK_QPERR`` is sent only by the directed ``req_comp_qperr_*``
       cases, never by ``req_comp_random``. A move to ERR in the same cycle as
       a NAK-sequence's search walk is not sent, because whether the REWIND
       still leaves is not specified.
   * - Reference of ``req_comp_qperr_atomic_guess``
     - This case keeps its own reference instead of the QP model. It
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
   * - Unit equivalence before the check port mux
     - The unit equivalence run of :doc:`synthesis` (section Equivalence of
       the units) was made on the RTL of ``fcb07a9``, before ``bsr_chk_mux``
       replaced the two arbiters of the memory check ports that it names,
       and before the changes since then to ``bsr_dma``, ``bsr_qpc``,
       ``bsr_req_tx``, ``bsr_req_comp``, ``bsr_resp_rd``, ``bsr_resp_rx``,
       ``bsr_cq`` and ``bsr_csr``. Since then ``bsr_dma`` was proved again,
       on its own, after its write ID change and before its read beat flag,
       and ``bsr_req_tx`` and ``bsr_resp_rd`` were proved on the RTL of
       ``e1a8c6d``. ``bsr_req_comp`` was undecided again on that RTL, after
       1,242 s (section Equivalence of the units of :doc:`synthesis`).
   * - Known-failure marks compare the first error only
     - A marked row is a known failure when its first error line matches its
       ``xfail_match``. Errors after the first are not compared, so a new
       error that a marked row prints after its known first error is not
       reported. The marks of ``top_loop_atomic_200g`` and ``_400g`` match
       the cycle watchdog, which any hang of those rows prints first, and the
       drops for lack of room are printed after it.
