Top-level verification
======================

The top-level tests run whole engines, built from ``bsr_top``, with the
models of :doc:`testbench` around them. A transaction-level model of the
reliable connection predicts every completion, every byte that the engines
place in host memory and every request packet on the wire. The model and the
tests are written from :doc:`interface` alone, so where the engine and the
model disagree the specification decides which one is wrong.

Reference model
---------------

``bsr_rc_model`` (in ``dv/top/bsr_rc_model_pkg.sv``) holds both ends of every
connection of a test, side 0 and side 1, with the memory regions, the memory
contents that the test loaded and the contents that it predicts. You post work
requests to it in the same order as to the engines.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Function
     - Use
   * - ``add_mr(side, index, mr)``, ``add_qp(side, cfg)``
     - Declare a region and one end of a connection (returns the key)
   * - ``post_srq(side, srqn, wqe)``, ``srq_consumed(side, srqn)``
     - Post to a shared receive queue, and count the WQEs taken from it
   * - ``load(side, addr, data)``, ``watch(side, lo, hi)``
     - Memory as the test wrote it, and ranges to compare at the end
   * - ``post_recv(side, qpn, wqe)``, ``post_send(side, qpn, wqe)``
     - Post work requests. A send is segmented at once and, when the other
       end is modelled, delivered to its responder.
   * - ``acknowledge(side, qpn, psn, msn)``, ``read_response(...)``
     - Apply a response seen on the wire and retire what it allows
   * - ``acknowledge_everything()``
     - Retire every WQE, as the final ACK of each connection will
   * - ``check_cqe(side, cqe)``
     - Compare a completion read from a CQ with the next expected one
   * - ``expected_byte(side, addr, value)``
     - The predicted byte, or 0 where the outcome is left open
   * - ``write_log(file, labels)``, ``write_ack_table(file, labels)``
     - The packets the model predicts (requests, Read responses, Atomic
       Acknowledges and NAKs), and the MSN after every request PSN

The requester assigns SSNs from 1 and PSNs from the context's start PSN,
modulo 2^24. A message takes one PSN per PMTU of payload (at least one), a
Read takes one per response packet and an atomic one. Opcodes follow the first,
middle, last and only pattern, the RETH goes on the first packet of a Write
and on a Read, the immediate on the last packet, AckReq on the last packet of
every message and SE on the last packet of a solicited Send.

The responder checks that each request carries the expected PSN, binds a
receive WQE at the first packet of a Send (and at the last packet of a Write
with Immediate), scatters Send data into it, places Write data at the RETH
address, and advances the MSN at the last packet of each message. It records
the MSN after every request PSN, which is what an ACK at that PSN must carry.

The requester retires WQEs in posting order on a response that carries an AETH
with PSN ``p`` and MSN ``m``, while the WQE's SSN is at most ``m``, its last
PSN is at most ``p``, and it is not an RDMA Read or Atomic whose response has
not arrived in full (InfiniBand Architecture, "SQ Logic Can Use MSN to
Complete WQEs"). A signaled WQE then expects a CQE on its send CQ.

A QP whose ``srq`` field is set receives from a shared receive queue. Which
WQE a Send takes is free, so the model keeps the data of each completed Send
and binds it when the receive completion arrives. The WQE named by that
completion's ``WR_ID`` must have been posted to the QP's SRQ and not taken
before, must be long enough, and then expects the data. The completion's
``WR_ID`` and ``WQE_IDX`` are not compared with a prediction.

Sequence arithmetic is done in 24 bits, so that the offset of a packet in its
message stays right when the PSN wraps.

Completions are kept in one queue per side, QP and queue (SQ or RQ), because
the order between QPs is free. The model never predicts when ACKs are sent,
so any legal coalescing passes. Fields that the specification leaves open are
not compared: the immediate and flags of send completions, and the bits of
``WQE_IDX`` above the ring size.

Host tasks
----------

``bsr_host`` holds one host: the AXI4-Lite master and the AXI4 memory model,
connected to one engine, and the software view of its rings. Its memory holds
contexts at 0x1000_0000, response rings at 0x1800_0000, WQE and CQ rings from
0x2000_0000 and data from 0x4000_0000. One memory region covers the data area
with a virtual base of 0x7F00_0000_0000, so every access is translated.
After a reset ``clear_state`` forgets the rings, but data buffers are never
handed out twice, because memory keeps what the earlier traffic left and the
model assumes that a new buffer holds zeros.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Task or function
     - Use
   * - ``init``, ``enable``
     - Context and response bases, ACK coalescing, scheduler enable
   * - ``table_write``, ``add_mr``, ``add_cq``, ``add_srq``
     - Indirect table entries, after ``TBL_STATUS`` shows the table idle
   * - ``create_qp(cfg)``
     - The 256-byte context of a new QP and its zeroed rings
   * - ``command(qpn, op, arg, error)``
     - A QP command, waiting for done
   * - ``post_send``, ``post_recv``, ``post_srq``
     - Write a WQE at the producer index (no doorbell)
   * - ``ring_sq``, ``ring_rq``, ``ring_srq``, ``ring_cq``
     - Doorbells with the producer or consumer index
   * - ``ring_sq_many(qpns)``
     - Send queue doorbells of many QPs with no idle cycle between them
   * - ``poll_cq(cqn, cqe)``
     - Take the next CQE when its owner bit shows it is new
   * - ``reg_write``, ``reg_read``, ``read_stat``
     - Register access that reports any response other than OKAY

Harnesses
---------

``bsr_top_node`` puts one engine together with its host, its MAC model and
stream checkers. Its transmit shaper can hold the engine to line rate, with
the same per-frame cost as the MAC model (frame length, 60 bytes at least,
plus 24 bytes). It counts the frames, wire bytes and RoCE payload bytes it
sends. The AXI4 and AXI4-Lite checkers are bound to every ``bsr_top``.

``tb_top_b2b`` joins two nodes through the link model. ``tb_top_peer`` holds
one node. The link keeps the engine's frames for a scripted peer, which checks
them and answers with frames built by ``bsr_tb_pkg`` or read from
``dv/tests/cases/top``. Both harnesses capture every frame to a pcap file,
``build/top/TEST_BUILD.pcap`` unless you give ``+pcap=PATH``.

A harness takes the test name as ``+test=NAME``. It fails a test when no
port makes progress for ``+watchdog=N`` cycles (200,000 by default) or when it
is still running after ``+max_cycles=N`` (4,000,000). Before it stops, it
prints the link counters, the completions that each queue still awaits and
every statistics counter that is not zero. Every model shares the engines'
reset. ``top_reset`` sets the MAC option ``rx_at_reset_exit``, so that a frame
queued during reset is on the receive port in the engine's first cycle.

The connections of ``tb_top_b2b`` join QP ``0x100 + i*stride`` on side a with
``0x200 + i*stride`` on side b, with a stride of 1 unless a test changes it.
Their contexts set an ACK timeout exponent of 4 (65.5 us, about 31,500
cycles), short enough that a lost response is retried well inside the
watchdog.

Tests
-----

Every test prints its progress and ends with ``TEST PASSED`` or
``TEST FAILED``. A completion that the model does not expect, a missing
completion, a differing byte and any checker assertion fail it.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Stimulus and checks
     - Pass rule
   * - ``top_reset``
     - Register reads and a frame queued during reset, reset values of every
       register, SLVERR for an unmapped address, a read-only ID, reset of both
       engines in the middle of traffic, the same first-cycle accesses, then
       traffic on new contexts
     - Every value as in the register map, ``RX_FRAMES`` and ``RX_DROP_QP``
       equal to 1 after each reset, traffic after reset fully checked
   * - ``top_send_basic``
     - One connection, Sends of 0, 1, 1,000, 1,023, 1,024, 1,025, 3,000 and
       4,103 bytes at a 1,024-byte PMTU, both directions
     - Model completions, data at each completion, final memory, capture
   * - ``top_send_imm_write``
     - 16 connections, IPv4 and IPv6, PMTU 256 to 4,096, random Send, Send
       with Immediate, Write and Write with Immediate of up to 9,000 bytes at
       unaligned addresses, 60% signaled, default ACK coalescing
     - As above
   * - ``top_psn_wrap``
     - Four connections whose start PSNs are within 24 of 2^24, messages of
       600 to 5,000 bytes, so most messages wrap
     - As above
   * - ``top_random_backpressure``
     - Random host latency (40 to 900 cycles), ready and valid backpressure,
       read reordering and interleaving, register delays, random transmit
       ready, receive gaps and link delay, from a random register state
     - As above
   * - ``top_slverr``
     - SLVERR on a payload read, a placement write and a CQE write, one case
       at a time
     - ``DMA_ERR`` counts each error, the requester of the failed placement
       completes with a remote operation error and its receiver with an error
       CQE, and the payload read error gives an error CQE
   * - ``top_worked_example``
     - The chapter's worked example against the scripted peer
     - SSNs 1 and 2 complete after the first read response, the Read after
       the last, SSN 4 after the ACK, and the read data is placed
   * - ``top_write_rate``
     - RDMA Write, 4 KB PMTU, 64 connections, 1 us host latency, sender
       held to line rate
     - At least 95% of line rate, counting the Ethernet overhead, between
       15% and 75% of the payload, then every completion and byte
   * - ``top_min_frames``
     - Back-to-back 60-byte Send Only frames (``+frame_kind=write`` sends
       zero-byte Write Only frames) to eight loaded QPs, one per cycle
     - No frame dropped, every receive completion, every ACK with the model's
       MSN and the last PSN acknowledged

In the tests with a capture check, ``dv/tb/pcap_check.py`` decodes the file
with tshark and ``dv/top/check_capture.py`` compares the result with the
model. Every request of each flow must match the model's packet, in order, in
opcode, PSN, AckReq, SE and RETH. Every ACK must carry the MSN that the model
recorded at its PSN, ACK PSNs must not go back, and each flow's last ACK, Read
Response Last or Only, or Atomic Acknowledge must acknowledge its last
request. The Read responses, Atomic Acknowledges and NAKs of each flow are
matched with the ones the model logged, as :doc:`test_plan` describes in its
section Capture check. CNPs are left out of this match, because the model
does not log them, and the congestion tests count them instead.

The engine may drop a frame that finds no room in its receive buffer, and then
recovers with NAKs, timeouts and resent requests. When ``RX_NO_ROOM`` is not
zero on either side after the traffic, the harness passes
``--allow-recovery``, and ``top_rnr`` always passes it. In that mode every
request must match the model's packet at its PSN and every model packet must
be sent at least once (a Read restarted inside its range with the RETH of
the restart), a NAK-sequence or RNR NAK must name a requested PSN
and carry the MSN recorded at the PSN before it, ACKs keep their MSN check,
ACK PSNs may go back, and the last ACK must still acknowledge the last
request.

The following tests cover rows of :doc:`design_review` on the Send and Write
path. Each runs in both builds under the watchdog, and every completion and
watched byte is checked against the model as above.

.. list-table::
   :header-rows: 1
   :widths: 16 8 46 30

   * - Test
     - Row
     - Stimulus and checks
     - Pass rule
   * - ``top_cold_qps``
     - R2
     - 48 connections of uncached QPs, two Writes each way on every one.
       Side a rings its 48 doorbells back to back, and side b rings its own
       once the first Write from a reaches it, so b misses on both ports at
       once. The watchdog is 50,000 cycles.
     - ``WAIT_REFUSED`` is not zero on either side, every completion and byte
       as predicted, capture check
   * - ``top_ack_gap``
     - R7
     - One connection, 200 RDMA Writes of 4,096 bytes at a 4,096-byte PMTU,
       ACK timeout exponent 2 (16.4 us). From the first Write that reaches
       side b to the last, the harness measures the largest interval between
       frames that b sends, counting from the first Write and up to the last.
     - Largest interval below twice b's host write latency plus 500 cycles
       (1,460 cycles at the default latency), ``TIMEOUT`` and ``RETRANSMIT``
       zero on side a, capture check
   * - ``top_srq``
     - R8
     - Eight connections, 24 Sends and Sends with Immediate of 0 to 1,500
       bytes each from side a. Side b's QPs are loaded and share SRQ 5, which
       holds 16 WQEs more than the Sends need, all of 1,500 bytes. Every QP
       completes to the same send CQ (a) and receive CQ (b).
     - Each receive completion names an SRQ WQE taken once, which holds its
       Send's data; exactly one WQE consumed per Send; in both CQs every
       byte of the used slots written once and no other slot written;
       capture check
   * - ``top_rq_late``
     - R9
     - Two loaded connections, 32 back-to-back Sends of 16 to 900 bytes each
       from side a, 300 cycles of wire delay. Side b writes its receive WQEs
       and rings its RQ doorbells only when the first Send enters the link,
       so the Sends arrive while the WQEs are still being read.
     - ``NAK_SEQ_TX``, ``RNR_TX`` and ``NAK_ERR_TX`` zero on side b,
       ``RETRANSMIT`` and ``TIMEOUT`` zero on side a, capture check
   * - ``top_rnr``
     - R10
     - One connection with RNR retry 7 and an RNR timer code of 1, 16
       back-to-back Sends from side a into side b's empty RQ. Side b posts
       its receives once it has sent two RNR NAKs.
     - At least two ``RNR_TX`` on b and one ``RNR_RX`` on a, ``NAK_SEQ_TX``
       and ``NAK_ERR_TX`` zero on b, ``QP_ERR`` zero on both, every
       completion, capture check with recovery
   * - ``top_evict``
     - eviction
     - 16 connections with a QPN stride of 128, so that all the QPs of a side
       share one of the 128 cache sets of eight ways. Six messages of every
       kind each way on every connection, PMTU 256 to 4,096, 70% signaled.
     - ``CTX_EVICT`` not zero on either side, every completion and byte as
       predicted, capture check

Lossy link and go-back-N
------------------------

The following tests check recovery from lost, duplicated and corrupted
frames. Each connection has retry count 7 and ACK timeout exponent 4 unless
the row says otherwise. The capture check runs with ``--allow-recovery``, and
every completion and watched byte is checked against the model as above.
Each test prints the ``RETRANSMIT``, ``TIMEOUT``, ``NAK_SEQ_TX``, ``NAK_RX``,
``RX_DUP``, ``RX_OOS`` and ``RX_BAD_ICRC`` counters of both sides.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - Stimulus and checks
     - Pass rule
   * - ``top_lossy``
     - Eight connections, IPv4 and IPv6, PMTU 256 to 4,096, twelve Sends,
       Sends with Immediate, Writes and Writes with Immediate of up to 9,000
       bytes each way on every one. Each link path drops 1% of frames,
       duplicates 1% and corrupts the ICRC of 0.5%, from a fixed seed
       (``+link_seed=N`` changes it).
     - Every completion and byte as predicted, each receive CQE slot written
       exactly once, ``RX_BAD_ICRC`` on each side equal to the corrupted
       frames that the link delivered to it, ``QP_ERR`` and ``NAK_ERR_TX``
       zero, at least one frame dropped, capture check
   * - ``top_psn_wrap_lossy``
     - As ``top_lossy`` with four connections whose start PSNs are within 8
       of 2^24, messages of 600 to 5,000 bytes and PMTU 256 to 1,024
     - As ``top_lossy``
   * - ``top_lossy_directed``
     - One connection, PMTU 1,024, one message from side a at a time with one
       fault placed by frame index: the first packet of a three-packet Send
       dropped, the middle packet of a three-packet Write dropped, the only
       ACK of a Send with Immediate dropped, the first request of a Write
       with Immediate dropped together with the NAK-sequence it draws, a Send
       duplicated, and the ICRC of the first packet of a two-packet Send with
       Immediate corrupted
     - Every completion and byte as predicted after each case. Lost request:
       ``RETRANSMIT`` counts on a (and ``NAK_SEQ_TX`` on b for the Write). Lost
       ACK: a ``TIMEOUT`` and an ``RX_DUP``. Lost NAK: fewer NAKs received
       than sent, and a ``TIMEOUT``. Duplicate: ``RX_DUP`` up by one and no
       retry. Corrupted ICRC: ``RX_BAD_ICRC`` up by one and a rewind.
       Capture check.
   * - ``top_gbn_nak_mid``
     - Scripted peer, PMTU 256, start PSN a few below 2^24. A Write of six
       packets and a Write with Immediate of three. The peer sends a
       NAK-sequence at the fourth packet of the first Write, acknowledges it,
       then a NAK-sequence at the first packet of the second.
     - Each resend starts at the NAK PSN with the model's packet (Write
       Middle without RETH, then Write First with the RETH) and its payload
       bytes, both WQEs complete, no frame for 40,000 cycles after the last
       ACK, ``NAK_RX`` and ``RETRANSMIT`` 2, ``TIMEOUT`` 0
   * - ``top_gbn_coalesced``
     - Scripted peer, an SQ of two entries. A Write of six packets and a Send
       of three. The peer sends a NAK-sequence at the third packet and, after
       the first resent packet, one ACK at the Send's last PSN. A new Send is
       then posted into the reused slot.
     - Both WQEs complete on the ACK, any further resend continues in order
       within the old range, the new Send goes out at the next PSN with its
       own data, no frame for 45,000 cycles after its ACK, ``RETRANSMIT`` 1,
       ``TIMEOUT`` 0
   * - ``top_gbn_rnr``
     - Scripted peer, RNR retry 7. One Send. A NAK-sequence first measures
       the time from a NAK to the resent packet. The peer then sends RNR NAKs
       with timer codes 4 (40 us) and 7 (120 us), and an ACK.
     - Each resend comes no earlier than the code's delay and no later than
       its delay rounded up to ticks of 1.024 us plus one tick, both plus the
       measured resend time (within 64 cycles). ``RNR_RX`` 2, ``TIMEOUT`` 0,
       ``QP_ERR`` 0.
   * - ``top_gbn_retry_exhausted``
     - Scripted peer, retry count 1. Five WQEs, of which the peer
       acknowledges the first two and then answers nothing.
     - The first two complete successfully, the third with status 12 and
       the rest with status 5, in posting order. The resend starts no earlier
       than the ACK timeout after the ACK, exactly one round of resends is
       sent, no frame follows the error, ``QP_ERR`` 1 and ``RETRANSMIT`` 1.

``top_gbn_flush_after_err`` runs ``top_gbn_retry_exhausted`` with
``+flush_after_err``, which then posts one more WQE to the QP in ERR and
expects it to complete with status 5 and no packet.

``top_gbn_resend_budget`` runs ``top_gbn_nak_mid`` with ``+check_budget``,
which also fails when the first resent packet leaves more than 150 cycles plus
one host read latency (and 32 cycles of transit) after the NAK reaches the
engine.

``top_worked_example`` is a known failure until RDMA Read is built.

Soak and measured rates
-----------------------

The soak rows and the rate rows are described in :doc:`test_plan`, sections
Soak and Throughput and pacing measurements. The soak rows run in ``make
regress`` only. The rate rows of the 200G build run in CI. Those of the 400G
build and the pacing row took over two minutes of CPU time each and run in
``make regress``.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Row
     - Printed figure
     - Command
   * - ``top_qp_rate_write_200g``
     - Wire 42.22% of 200 Gb/s, payload 82.8 Gb/s (41.39%), over 29,074
       cycles
     - ``make test T=top_qp_rate_write_200g``
   * - ``top_qp_rate_write_400g``
     - Wire 25.45% of 400 Gb/s, payload 99.8 Gb/s (24.95%), over 24,114
       cycles
     - ``make test T=top_qp_rate_write_400g``
   * - ``top_qp_rate_read_200g``
     - Wire 100.01% of 200 Gb/s, payload 196.1 Gb/s (98.03%), over 12,274
       cycles
     - ``make test T=top_qp_rate_read_200g``
   * - ``top_qp_rate_read_400g``
     - Wire 100.01% of 400 Gb/s, payload 392.1 Gb/s (98.03%), over 6,137
       cycles
     - ``make test T=top_qp_rate_read_400g``
   * - ``top_cc_pacing_many_400g``
     - 32 QPs at 98.61% to 101.00% of their set rates, together 99.89%
     - ``make test T=top_cc_pacing_many_400g``

A single QP moves its 64 KB Reads at the line rate in both builds. Its
Writes reach 82.8 Gb/s in the 200G build and 99.8 Gb/s in the 400G build, so
the Write rate of one QP does not scale with the build. The cause was not
looked into. The 64-QP Write target is measured by ``top_write_rate_200g``
and ``_400g``. The Read rows print a wire rate of 100.01%, slightly above the
line, and the difference was not looked into either. The rows took 95 s
(Write, 200G), 88 s (Read, 200G), 143 s (Write, 400G), 161 s (Read, 400G)
and 277 s (pacing) of CPU time.

Soak results
~~~~~~~~~~~~

The soak rows below were run with ``make test T='^NAME$' JOBS=1``, two jobs
at a time on a machine shared with other work, first on the merged tree
(commit ``2c1cd4a``, which is ``fcb07a9`` with the back-to-back soak rows put
back in the test list) and then with the fixes described below (RTL and
benches of commit ``3d6a542``). A failing run was stopped about 20 s after
its first ``ERROR`` line, so its completions, memory image and capture were
not compared to the end. The seeds that are not in the table were not run.
On the merged tree ``top_soak_peer_small_200g`` was also run through
``tools/sim.sh`` with a monitor of the requester completion unit added to
the file list, which changes no signal of the design, and both runs ended
with the same counters.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Row
     - Merged tree
     - With the fixes
   * - ``top_soak_peer_small_200g``
     - ``TIMEOUT 1`` with no frame dropped for lack of room, traffic done
       after 57,206 cycles
     - Pass, ``TIMEOUT`` 0, traffic done after 22,470 cycles
   * - ``top_soak_peer_s1_200g``
     - Pass
     - Pass
   * - ``top_soak_peer_s1_400g``
     - Pass
     - Pass
   * - ``top_soak_peer_s2_200g``
     - Not run
     - Pass
   * - ``top_soak_peer_s2_400g``
     - Not run
     - Pass
   * - ``top_soak_b2b_s1_200g``
     - ``a_data_held`` of ``u_mpt`` port 1 on side b at cycle 23,302, then
       on both sides
     - A Write of side b QP 0x20f completes with ``RETRY_EXC_ERR`` near cycle
       496,000, with no assertion before it
   * - ``top_soak_b2b_s1_400g``
     - ``a_data_held`` of ``u_mpt`` port 1 on side b at cycle 25,846
     - A Read of side b QP 0x232 completes with ``RETRY_EXC_ERR`` near
       cycle 477,200, with no assertion before it

On commit ``f996552`` the 200G back-to-back row passes, and the 400G row
exhausts the retries of a Read of side a, QP 0x12c, near cycle 721,000
(:doc:`known_issues`). A copy of the tree with the check port mux but
without the requester change (commit ``2e5d5ba`` with the four
``bsr_req_comp`` files of ``fcb07a9``) fails the 200G row the same way on
side a, QP 0x127 near cycle 415,900. Its progress lines show 3,136 of the
25,600 WQEs completed at cycle 302,632, against 8,064 at cycle 317,620 for
the tree with both fixes.

The record RAM read address out of range that the first soak runs reported
was not seen in any of these runs. The runs that reported it were made
before the completion read stage fix of ``top_loop_evict_*`` was merged.

The request data of port 1 of the translation unit changed while valid
waited for ready because of the port's sharing in ``bsr_top``, not because of
either client. Both clients (``bsr_resp_rx`` and the placement of
``bsr_req_comp``) hold their request registers until taken. The round-robin
grant, however, moved to the other client as soon as that one raised valid,
so the port saw the other client's request in the next cycle. Port 0 was
shared the same way. Both ports now go through ``bsr_chk_mux``, which keeps
the grant of a request that waits for ready. The bench of ``chk_mux_200g``
(seed 1, 20,000 cycles) reports changed requests on a copy of the mux
without that hold, which grants as the old arbiter did, and passes on the
mux.

The Read response that was not taken came right behind the last response of
an earlier Read, when the WQE directly behind that Read was not a Read or
Atomic. The unit then tracked that WQE on trust, and the response that
showed it was not a Read was dropped. When it was the last response the
peer sent, only the ACK timer recovered it. In this tree the small row shows
it on QP 0x401, where a Read Response Only at PSN 0x1a ends the tracked Read,
the Write behind it is tracked on trust, and the Atomic Acknowledge at PSN
0x1d with the MSN of all three is dropped. The fix is described in
:doc:`design/req_comp` (section Reads and atomics), and
``top_rd_at_once_200g`` and ``_400g`` fail on the merged tree and pass with it.

Running a test
--------------

You run one test, or every test whose name matches a regular expression, with
the test runner:

.. code-block:: shell

   make test T=top_send_basic_200g
   make test T='^top_'

The log is ``build/tests/NAME/sim.log``. Tests that share a bench and a build
read one file list in ``build/tests/lists``, and the runner starts one of them
first and the others when it has ended, so that they reuse its compiled design.
``dv/top/tb_rc_model_selftest.sv``
checks the model without an engine, against expectations written by hand for
the worked example, a coalesced ACK past a Read and a connection with two
modelled ends.

A row that fails for a known reason keeps its place in ``dv/tests.list`` with
``xfail="reason"`` and ``xfail_match="regex"``. The expression is searched in
the first error line of the row, the line that a ``FAIL`` would show, and it
should name the failure with its counts, for example
``xfail_match="top_minrate: completions: 2047 completions missing after 40000
cycles$"``. A mark without a pattern is an error of the list. Each row gets
one of the verdicts below.

.. list-table::
   :header-rows: 1
   :widths: 12 68 20

   * - Verdict
     - Meaning
     - Fails the run
   * - ``PASS``
     - The test ended with ``TEST PASSED``.
     - no
   * - ``XFAIL``
     - A marked row failed its own checks, and its first error matches
       ``xfail_match``.
     - no
   * - ``FAIL``
     - The row failed its checks, or it is marked and its first error does
       not match the pattern. A runner error is also a ``FAIL``, marked or
       not: the design or bench did not build, the log is missing, the row
       ran past its time limit, or the bench does not know the test.
     - yes
   * - ``XPASS``
     - A marked row passed. Take the mark off.
     - yes

Continuous integration
----------------------

``.ci/run`` checks the packages and then runs ``make ci``. A release also
runs ``make regress``, which runs every row of ``dv/tests.list`` and the
coverage of both builds. Both targets run two lanes at once and fail when a
step in either lane fails.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Lane
     - Steps
     - Jobs
   * - ``ci-tests``
     - Every row of ``dv/tests.list`` that is not marked ``regress``
     - ``CI_TEST_JOBS``, half the cores rounded up
   * - ``ci-side``
     - Lint, elaboration, the formal proofs and the mutation tests, then
       ``ci-coverage``. The coverage step also runs when a check before it
       failed.
     - ``CI_SIDE_JOBS``, half the cores rounded down and at least one
   * - ``regress-tests``
     - Every row of ``dv/tests.list``
     - ``CI_TEST_JOBS``
   * - ``regress-coverage``
     - ``make coverage``, both builds, every unit row
     - ``CI_SIDE_JOBS``

The two lane widths add up to the number of cores, so a 2-core machine runs
one test and one check at a time. Set ``CI_JOBS`` to use fewer cores than
``nproc`` reports. Each coverage model is built with one make job, so the
coverage step keeps to its share as well.

The lanes print as they run, so their lines are interleaved. The lines of a
check start with its name (``lint:``, ``elab:``, ``formal:``, ``mutants:``,
``coverage:``). Each test row prints one ``PASS``, ``FAIL``, ``XFAIL`` or
``XPASS`` line with its wall time and its CPU time. The test list and the
mutation tests each close with an ``N passed, N failed`` line, and the
coverage run with its figures per build.

Rows in CI and in regress
~~~~~~~~~~~~~~~~~~~~~~~~~

A row with the field ``regress`` runs in ``make regress`` only. Every other
row runs in both, so a new row joins CI unless you mark it. CI keeps every
unit row and at least one row of each top-level test group, where the group
is the name up to its second underscore (``top_rd_*``, ``top_rec_*``,
``top_resend_*``, ``top_minrate_*`` and so on), every row of the scripted
peer bench (``tb_top_peer``) with the default time limit, and every row that
measures a target of the test plan. Within the groups of the two-engine bench
the short rows were chosen. The target rows are:

- ``top_write_rate_200g`` and ``top_write_rate_400g`` for the write rate
- ``top_min_frames``, ``top_min_frames_write`` and the five
  ``top_minrate_*`` rows for minimum frames
- ``top_gbn_resend_budget`` and ``top_gbn_resend_budget_400g`` for the
  NAK-sequence to resend time
- ``timer_full`` and ``timer_full_400g`` for the timer accuracy, which are
  unit rows

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 36

   * - Rows
     - Count
     - Serial CPU time
     - Measured
   * - Unit rows, in CI and regress
     - 331
     - 491 s
     - all 331 rows, one job
   * - Top-level rows in CI
     - 110
     - 2,354 s
     - all 110 rows
   * - Top-level rows in regress only
     - 58
     - 6,702 s
     - all 58 rows

The counts above were taken before the soak, rate and pacing rows were
added. These add two rows to CI (``top_qp_rate_write_200g`` and
``top_qp_rate_read_200g``, about 180 s of CPU time together) and 84 rows to
regress. The capture check that 22 scripted-peer rows of CI now run adds a
few seconds to each.

Run time
~~~~~~~~

The row times are the CPU times that the runner prints for each row. They
come from ``make test JOBS=3`` (the top-level rows first, longest limit
first), from runs of the CI top-level rows on one job and from a run of the
unit rows on one job. These ran at once on the shared 8-core machine, whose
load average stayed between 80 and 100, and there the wall time of a row was
2.1 to 2.6 times its CPU time. The simulator runs a row on one thread, so on
an idle core the CPU time is the row's run time. The first row of each bench
and build also pays for the compiled design (about 50 s of CPU time for a
top-level bench), as it does in CI on a clean clone.

``make test JOBS=3`` ran the 498 rows that the list then held in 102 minutes
on that machine, with 492 passed, 6 known failures and none failed, and its
rows print 9,956 s of CPU time.

The checks and the coverage step were timed again on commit ``e16291f``
(``527831f`` for the coverage rows, with the same RTL and benches), on the
same 8-core machine at a load average of 40 to 70. The figures are CPU
times from ``/usr/bin/time`` or from the runner.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Step
     - Wall
     - CPU
   * - ``make lint``
     - 84 s
     - 58 s
   * - ``make elab``
     - 10 s
     - 7 s
   * - ``make formal``, 14 proofs passed
     - 251 s
     - 173 s
   * - ``make mutants``, from the earlier draw (not timed again)
     - not timed
     - 86 s
   * - ``make ci-coverage``, 231 unit rows
     - 4,853 s
     - 3,030 s
   * - ``make ci-coverage``, build of ``tb_top_b2b``
     - 545 to 799 s
     - 406 s (1 test) to 558 s (7 tests)
   * - ``make ci-coverage``, its three top-level rows
     - 1,574 s
     - 994 s
   * - ``make ci-coverage``, point list, runner and report
     - not timed
     - 48 s

The coverage step of CI therefore takes about 4,630 s of CPU time, with the
build of 558 s. Its unit rows take two thirds of it, and most of their time
is the Verilator build of the 34 unit benches. The test lane was not timed
again. Its figure below scales the row times above by the rows that CI now
holds (360 unit rows and 135 top-level rows, against 331 and 112), to 534 s
and 3,054 s.

The proofs and the mutation tests were measured again as CI runs them, one
after the other on the shared machine, with two jobs for the mutants. On
commit 37274ec, ``make formal`` took 4 min 53 s of wall time (194 s of CPU
time) and ``make mutants JOBS=2`` took 18 min 59 s (964 s of CPU time),
23 min 53 s in all, at a load of 60 to 70. An earlier pair, on commits
5a82a2c and 609a6cb, took 23 min 45 s. Both stay within the budget of about
25 minutes for the pair. The length of the mutant run is set by the
top-level row ``top_rec_cq_hold_200g``, whose baseline and mutant m020 run
one after the other (402 s and 607 s on commit 37274ec), so a busier machine
can push the pair past 25 minutes. The table below still uses the older
figures of the checks.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Lane
     - 8 cores (4 and 4 jobs)
     - 2 cores (1 and 1 job)
   * - ``ci-tests``
     - (534 + 3,054) / 4 = 897 s
     - 534 + 3,054 = 3,588 s
   * - ``ci-side``
     - 58 + 7 + 173 + 86 / 4 + 1,221 = 1,481 s
     - 58 + 7 + 173 + 86 + 4,630 = 4,954 s
   * - ``make ci``
     - about 1,481 s (25 minutes)
     - about 4,954 s (83 minutes)

On 8 cores the coverage step takes the build and ``top_evict_200g`` one
after the other on one job (1,173 s, and 1,221 s with the point list and
the report), while the other three jobs run the unit
rows and the two short top-level rows (1,137 s each). Lint, elaboration and
the proofs run one after another on one core, so the 8-core figure takes
their times as they are. The estimate leaves out the package check of
``.ci/run`` and the wait for the last rows of a lane, and it holds for an
idle machine. Where other work shares the cores, scale it by the slowdown of
the rows (1.3 to 2.6 on the machine above). On both machines the lane of the
checks and coverage sets the length. On 2 cores it passes the 75 minutes
aimed at, although CI's coverage keeps only three top-level rows, because
the unit rows alone take 50 minutes under Verilator. ``make regress`` adds
the regress-only rows to the test lane and the 400G coverage to the other
lane. ``make ci`` was not run whole.

``.ci/run`` was checked with ``HOME`` empty and with it unset, with ``make``
replaced by a stub that prints its arguments. The package check passed and
``make ci`` was called. With ``HOME`` empty or naming an empty folder, a
simulator row (``make test T='^lib_arb_rr$'`` and ``T='^lib_skid$'``), a
proof (``formal/run.sh arb_rr``), Python with scapy and
``dv/tb/pcap_check.py`` on a capture written by scapy also passed. Verilator,
lint and the mutation tests were not run with ``HOME`` empty.

Coverage
~~~~~~~~

``make coverage`` runs the tests under Verilator with line, branch and cover
point coverage. It takes every unit row and the first top-level row of each
group (the name up to its second underscore) in each build, merges the data
of each build on its own, and prints the figures of every RTL file of the
build's file list and then every cover point as hit or missed. The step fails
when lines or branches are below 90% in a build, when a cover point of the
test plan is missed, when a model does not build, when a row fails or times
out, or when a row leaves no data. A row listed in ``dv/coverage/xfail.tsv``
with its name, the pattern of its first error and the reason is reported as
``XFAIL`` instead when that pattern matches, and its coverage counts when it
leaves data.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Target
     - Rows
     - Use
   * - ``make ci-coverage``
     - Every 200G unit row that CI runs, and the top-level rows named by
       ``CI_COVERAGE_TOP`` in the Makefile
     - Part of ``make ci``
   * - ``make coverage``
     - Every unit row and the first top-level row of each group, in both
       builds, with the rows marked ``regress``
     - Part of ``make regress``

The top-level rows of ``make ci-coverage`` are ``top_reset_200g`` (C11 and
the reset paths of ``bsr_top``), ``top_psn_wrap_200g`` (C1) and
``top_evict_200g`` (C10 at every PMTU, and eviction). They share one build of
``tb_top_b2b``, and no unit row hits those cover points. ``top_slverr_200g``
and ``top_cold_qps_200g`` were measured as well, but together they added 12
lines and 3 branches and no cover point for 493 s of CPU time, so they were
left out. The first top-level row of every group, as ``make coverage`` takes
them, needs six builds, and some of these rows run for many minutes under
Verilator (:doc:`known_issues`, Top-level rows past their time limit under
Verilator), so they run in ``make regress`` only.

CI therefore measures the 200G build only. The two builds differ only in the
widths of ``rtl/bsr_defs.vh``, so they run the same source lines, but a
branch that depends on the data width is taken in one build only.

A file that no row reached still counts, with every point unhit. Before the
rows run, ``dv/coverage/points.py`` translates ``bsr_top`` of each build with
Verilator, without compiling it, and lists every point that the translation
holds. A file that holds only instances and continuous assignments has no
point at all, so it fails the target unless ``dv/coverage/exclusions.tsv``
names it with a reason. Each row of that file gives a file, a line range (or
``all``) and the reason. The report refuses an ``all`` row for a file that
has line or branch points, so that logic added to a file later is counted.

Top-level benches under Verilator
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Verilator inlines every test task into the process that dispatches the tests.
With the whole dispatch of ``tb_top_peer`` in one build, it passed 12 GB
before it wrote the model (with or without coverage, and also without the
unit checkers), while a copy that dispatches one test took 425 MB. The
runner therefore builds each top-level bench in parts. For each part it
writes a copy of the bench under ``build/coverage/tests/split`` whose
``case (test_name)`` holds only the tests of that part, and a file list that
reads the copy. The other dispatch lines are left out, so each test must keep
its dispatch on one line. The copies are generated for each run and are
never committed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Use
   * - ``COVERAGE_SPLIT`` (8)
     - Tests of one bench in one build (``--split`` of the runner)
   * - ``COVERAGE_MEMORY`` (12,000,000,000)
     - Address space cap of each top-level build in bytes, applied by
       ``prlimit`` (``--split-memory`` and ``VERILATE_MEMORY``)

The parts are built one at a time, and the other jobs run unit rows
meanwhile. A build that passes the cap fails with Verilator's allocation
error, and its rows fail.

Cover points
^^^^^^^^^^^^

The test plan's cover points are cover properties of
``dv/checkers/bsr_cover_points.sv``, bound into the units. Each label starts
with its point (``c4_duplicate`` belongs to C4), and Verilator collects them
with ``--coverage-user``. The report adds up the hits of each label over the
runs of a build, over every engine and unit that holds it, and prints each
label as hit or missed. A point is hit when every one of its labels is hit
or waived, and the step fails when a point from C1 to C12 is missed or has no
label.

A label that no CI row can reach is waived in
``dv/coverage/cover_waivers.tsv``. Each row gives the label, the builds it
applies to (``200g``, ``400g`` or ``all``) and the reason, separated by tabs.
A waived label that is not hit is printed as ``WAIVED <label>: <reason>`` and
does not fail the step, and every other label must still be hit. The step
fails when a row names a label that is not a cover property of a point from
C1 to C12, when a label is waived twice, or when the file is missing, so that
the file cannot go stale. Every waiver is also listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Label
     - Builds
     - Reason
   * - ``c5_waits_full_local_5``
     - all
     - The port of the congestion unit's local items exists in ``bsr_top``
       only, so it can only be hit by a top-level row that keeps all 32 wait
       entries busy while ``bsr_cc`` offers an item, and no CI row does.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Point
     - Bound into
     - Labels and what counts
   * - C1
     - ``bsr_tx_encap``, ``bsr_rx_parse``
     - ``c1_psn_wrap_transmit``: a Middle or Last request, or a Middle or
       Last Read response, with PSN 0 at the encapsulation.
       ``c1_psn_wrap_receive``: the same opcodes with PSN 0 out of the parser.
   * - C2
     - ``bsr_req_comp``
     - ``c2_ack_retires_several``: a response item retires its head record and
       has more to retire, so its walk goes on.
   * - C3
     - ``bsr_req_comp``
     - ``c3_ack_passes_read``: an ACK above the next expected response of the
       tracked Read (an implied NAK).
   * - C4
     - ``bsr_resp_rx``
     - ``c4_duplicate``, ``c4_out_of_sequence_first`` (a NAK-sequence is
       sent) and ``c4_out_of_sequence_nak_sent`` (one was sent before).
   * - C5
     - ``bsr_qpc``
     - ``c5_waits_full_net`` and ``c5_waits_full_local_0`` to ``_5``: an item
       offered on that port while every wait entry is busy. The sixth local
       port exists in ``bsr_top`` only. ``qpc_waits_full`` hits the network
       label and local ports 0 to 4 in the context cache bench.
   * - C6
     - ``bsr_qpc``
     - ``c6_replay_with_new_item``: a park replay taken in the same cycle as a
       new item of the same QP on any port.
   * - C7
     - ``bsr_req_comp``
     - ``c7_evict_with_records``: the writeback gather of a completion slice
       whose record list is not empty.
   * - C8
     - ``bsr_resp_rx``
     - ``c8_srq_binds_back_to_back``: SRQ binds of two QPs to one SRQ in
       consecutive cycles.
   * - C9
     - ``bsr_dma``
     - ``c9_slverr_payload_read``, ``c9_slverr_placement_write``,
       ``c9_slverr_cqe_write`` and ``c9_slverr_writeback``, by the client
       numbers of ``bsr_top``.
   * - C10
     - ``bsr_tx_encap``
     - ``c10_zero_length`` and ``c10_below_one_pmtu`` (an Only request of 1
       to 255 bytes), and ``c10_several_pmtu_256`` to ``_4096`` (a First
       request of that length). A message of exactly one PMTU, and the first
       two classes per PMTU, are not told apart, because the encapsulation
       does not see the QP's PMTU.
   * - C11
     - ``bsr_top``
     - ``c11_reset_in_traffic`` and ``c11_access_after_reset`` (a frame,
       both AXI-Lite address channels and the transmit ready in the first
       cycle after reset). The unit benches have no label for C11.
   * - C12
     - ``bsr_rx_parse``
     - ``c12_min_frames_back_to_back``: eight frame ends in eight
       consecutive cycles.

Verilator merges the points of a generate loop into one, so each port of C5
has a label of its own. C13 of the test plan has no label yet.

Results
^^^^^^^

The figures below come from the coverage step of one ``make ci``, run by
``.ci/run`` on a clean clone of commit ``2f02579`` with an empty home
folder, which passed. ``rtl/bsr_req_comp_queues.v`` is
counted there, with 10 of 10 lines and 14 of 14 branches, because
``dv/coverage/exclusions.tsv`` no longer excludes it. The 400G build was not
measured.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - 200G build
   * - Lines
     - 96.8% (9,418 of 9,729)
   * - Branches
     - 96.9% (11,167 of 11,519)
   * - Files
     - 106 of 113 reached by a row, and the 7 files of
       ``dv/coverage/exclusions.tsv`` excluded
   * - Cover points
     - 12 of 12 hit, with ``c5_waits_full_local_5`` waived
   * - Rows
     - 276, of which 275 passed and ``tb_nba_order_selftest`` is a known
       failure under Verilator

The files below 90% in lines or branches are listed here.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``rtl/lib/bsr_ram_1r1w_macro.v``
     - 11 of 39 (28.2%)
     - 13 of 41 (31.7%)
   * - ``rtl/lib/bsr_ram_sp_macro.v``
     - 11 of 71 (15.5%)
     - 13 of 73 (17.8%)
   * - ``rtl/bsr_crc32_rewind.v``
     - 12 of 31 (38.7%)
     - 14 of 34 (41.2%)
   * - ``rtl/bsr_crc32_stream.v``
     - 24 of 58 (41.4%)
     - 29 of 69 (42.0%)
   * - ``rtl/bsr_resp_rx_item.v``
     - 263 of 306 (85.9%)
     - 301 of 356 (84.6%)
   * - ``rtl/bsr_req_tx_fetch.v``
     - 84 of 94 (89.4%)
     - 97 of 112 (86.6%)
   * - ``rtl/bsr_req_comp_resp.v``
     - 75 of 83 (90.4%)
     - 86 of 97 (88.7%)
   * - ``rtl/bsr_req_comp_place.v``
     - 131 of 145 (90.3%)
     - 163 of 188 (86.7%)
   * - ``rtl/bsr_timer_code.v``
     - 11 of 44 (25.0%)
     - 2 of 2 (100%)
   * - ``rtl/bsr_cmd_merge.v``
     - 14 of 18 (77.8%)
     - 9 of 10 (90.0%)

A run of ``make ci-coverage CI_SIDE_JOBS=2`` alone, on commit ``f15e067``,
took about 29 minutes of wall time on the 8-core machine, at a load
average of 40 to 60 from other work. The times of its parts, as the runner
printed them, are given below.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Part
     - Wall
     - CPU
     - Result
   * - 235 unit rows (sum of the rows)
     - 2,294 s
     - 2,101 s
     - 234 passed, 1 known failure
   * - Build of ``tb_top_b2b`` part 1, 3 tests
     - 422 s
     - 361 s
     - built
   * - ``top_reset_200g``
     - 150 s
     - 142 s
     - pass
   * - ``top_psn_wrap_200g``
     - 101 s
     - 98 s
     - pass
   * - ``top_evict_200g``
     - 376 s
     - 371 s
     - pass

An earlier run of the whole CI set (every group's first row) on commit
``527831f`` was stopped after 20 minutes. In it the build of ``tb_top_b2b`` part 3
(4 tests) took 458 s of wall time and 358 s of CPU time, and
``top_rec_flush_200g`` had used 484 s of CPU time without an end. That set
has 37 top-level rows in six builds.

Rows that fail under Verilator only
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/coverage/xfail.tsv`` lists each row that fails under Verilator only,
with its cause. Such a row still runs in ``make coverage`` and is reported as
``XFAIL``, and its coverage counts when it leaves data. It now holds
``tb_nba_order_selftest`` alone. The causes found were in the benches and in
Verilator, and no difference in the RTL was found.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rows
     - Cause and fix
   * - ``qpc_commands``, ``qpc_qperr_s2``
     - A race in the bench's reference. The bench took the new QP state as
       the expected one from the moment the cache took a MODIFY or ERROR. A
       victim chosen before the command is decided in S3 is written back
       with the old state, and the command then misses and applies to the
       refilled copy, as :doc:`design/qpc` orders it. The simulator showed
       the same failure with ``qpc_qperr`` at seed 4. The bench now accepts
       the old state in that window.
   * - ``resp_rd_smoke_error``
     - The bench took handshakes in the first clock edge of reset, where
       the unit's outputs still hold their start values. The bench now takes
       requests outside reset only.
   * - Every ``resp_rd_spec`` and ``resp_rd_smoke`` row, ``resp_pool_p3``,
       ``resp_pool_p7``
     - Verilator 5.052 orders two nonblocking assignments to one signal in
       one time step by their place in the code, and it inlines a task at
       each call. When a request task dropped valid after its handshake and
       the next call raised it in the same time step, the drop of one
       inlined copy could land after the raise of another. The trace of
       ``resp_rd_spec_read`` showed it after a Send's entry: the next entry's
       fields reached the port with valid low, and the row ran to its
       watchdog. The request and fill tasks of ``tb_resp_rd_spec`` and
       ``tb_resp_rd_smoke`` now only raise valid, and a process on the
       falling edge drops it when no new request followed, so a signal gets
       one assignment per time step and the stimulus keeps its timing.
       ``tb_bsr_resp`` keeps the earlier drive, which places the drop above
       the raise in one loop, and its rows pass.
   * - ``resp_rd_smoke_atomic_wait``, ``resp_rd_smoke_atomic_shared``,
       ``resp_rd_spec_atomic``
     - These failed in both simulators, on the ``a_read_once`` assertion of
       the atomic unit's twin checker. An Atomic that waited in its address
       list is loaded into a freed entry, which goes from ``A_LOAD`` to
       ``A_READ`` without an allocation, and the twin cleared its counts on
       allocation only. The twin now also clears them in ``A_LOAD``.
   * - ``top_rec_flush_200g``, the first top-level row built
     - Stopped at the first clock edge on ``a_gather_range`` of the packed
       FIFO checker in the scheduler of engine B. ``bsr_top`` registers
       ``rst`` once for every unit, and that copy has no reset of its own, so
       at the first edge the bound checkers see the copy and the unit's state
       at their start values. The simulator starts them unknown and checks
       nothing there, and Verilator starts them random. The top-level benches
       now turn the assertions off at time 0 and on after four edges
       (``dv/top/bsr_top_common.svh``), when every copy holds the reset.
   * - ``tb_nba_order_selftest``
     - Keeps the old drive on purpose, to show the Verilator behaviour above.
       The simulator takes four back-to-back requests and Verilator one.

All 45 ``resp_rd_smoke`` and ``resp_rd_spec`` rows of both builds pass under
Verilator with coverage (``python3 dv/run_tests.py --runner verilate
--filter '^resp_rd_(spec|smoke)_'`` with ``COVERAGE=1``), and in the
simulator (``make test T='^resp_rd_(smoke|spec)_'``). The 400G rows
``resp_pool_p3_400g`` and ``resp_pool_p7_400g`` pass under Verilator with
coverage as well (``COVERAGE=1 python3 dv/run_tests.py --runner verilate
--filter '^resp_pool_p[37]_400g$'`` on commit ``f915286``, 127 s and 2 s of
CPU time).

The runner sets three things that the simulator and Verilator do
differently:

- Files without a timescale get 1ns/1ps. Verilator gives them 1ps, so a
  bench with an ``#1`` clock ran delays written in nanoseconds a thousand
  times too long.
- The verdict is the last line before Verilator's ``$finish`` notice, because
  Verilator goes on running the calling process after ``$finish`` until it
  waits.
- Output files that a row names under ``build/tests`` are written to the
  row's own folder under ``build/coverage``.
