Testbench
=========

The testbench is built from SystemVerilog modules that stand in for the parts
of the system around ``bsr_top``: host memory behind the PCIe controller, one
MAC per engine, the link between two engines and the register bus master. The
models talk to the engine through its ports and to your test through tasks and
functions that you call by hierarchical name (``u_mem.write64(...)``). Frames
move between models as ``bsr_tb_frame`` objects held in named queues of the
package, so a MAC, the link and a scripted peer can meet without extra wiring.

Every model takes ``DATA_W`` as a parameter. Pass the macro ``BSR_DATA_W`` from
``rtl/bsr_defs.vh`` so that the same test runs in both builds. The file list
``dv/tb/tb.f`` names the package, the models and the checkers, with the
package first and paths relative to the repository root.

Package
-------

``bsr_tb_pkg`` holds the frame codec and the shared types.

.. list-table::
   :header-rows: 1

   * - Function
     - Use
   * - ``roce_hdr_default()``
     - A ``roce_hdr_t`` with usable MAC, IP and UDP values
   * - ``build_roce(h, payload)``
     - Ethernet, optional VLAN, IPv4 or IPv6, UDP, BTH, extension headers,
       payload, pad, ICRC, and padding to 60 bytes
   * - ``parse_roce(frame, h, payload, error)``
     - The reverse; returns 0 and a reason for a frame that is not RoCEv2
   * - ``roce_icrc(frame)``, ``roce_icrc_field(frame)``
     - The ICRC computed over the frame, and the one it carries
   * - ``corrupt_icrc(frame, bit)``
     - Flips one ICRC bit in place
   * - ``crc32(bytes)``, ``ipv4_checksum(frame, offset)``, ``udp6_checksum(frame, offset)``
     - The checksums on their own
   * - ``rng_next(state)``, ``rng_chance(state, ppm)``
     - A seeded xorshift generator that gives the same sequence on every
       simulator

The builder computes the pad count, the IP and UDP lengths, the IPv4 header
checksum and the ICRC. A UDP checksum of zero is sent as zero over IPv4 and
is computed over IPv6, where zero is not allowed. The extension headers
follow the opcode: RETH, AtomicETH, AETH, AtomicAckETH, ImmDt and IETH.

The ICRC follows the RoCEv2 annex of the InfiniBand Architecture
Specification. It is the Ethernet CRC-32 of eight bytes of ``0xFF`` followed
by the IP header, UDP header, BTH and everything up to the ICRC, with these
fields set to all ones: TOS, TTL and header checksum for IPv4, traffic class,
flow label and hop limit for IPv6, the UDP checksum, and the BTH byte that
holds FECN, BECN and the six reserved bits. The ICRC is carried least
significant byte first.

Host memory
-----------

``bsr_tb_axi_mem`` is an AXI4 slave with a sparse byte memory. Connect its
``s_axi_*`` ports to the engine's ``m_axi_*`` ports. Every read and write
takes its own latency, and the model can return one beat per cycle in each
direction, so many requests in flight reach the full bus rate.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
     - Meaning
   * - ``read_latency``, ``write_latency``
     - 480
     - Cycles from the address (read) or the last data beat (write) to the
       first data beat or the write landing. 480 cycles is 1 us.
   * - ``ar_ready_pct``, ``aw_ready_pct``, ``w_ready_pct``
     - 100
     - Chance in percent that a ready is high in a cycle
   * - ``r_valid_pct``, ``b_valid_pct``
     - 100
     - Chance that a due beat or response is offered in a cycle
   * - ``read_reorder``
     - 0
     - Due reads may start in any order
   * - ``read_interleave``
     - 0
     - Beats of different IDs may interleave
   * - ``fill_byte``
     - 0
     - Value read from bytes never written

.. list-table::
   :header-rows: 1

   * - Task or function
     - Use
   * - ``write_byte``, ``write32``, ``write64``, ``write_block(addr, bytes)``
     - Backdoor writes, little-endian
   * - ``read_byte``, ``read32``, ``read64``, ``read_block(addr, len)``
     - Backdoor reads
   * - ``set_latency(read, write)``, ``set_backpressure(ready_pct, valid_pct)``
     - Knobs in one call
   * - ``add_error_range(is_write, lo, hi, resp)``
     - Every access that overlaps ``[lo, hi)`` gets ``resp`` (2 for SLVERR, 3
       for DECERR)
   * - ``inject_errors(is_write, count, resp, lo, hi)``
     - The next ``count`` matching accesses get ``resp``; counted rules win
       over ranges
   * - ``add_read_beat_errors(lo, hi, resp)``
     - Every read beat whose bytes overlap ``[lo, hi)`` gets ``resp``, and
       the other beats of the burst OKAY
   * - ``hold_writes(lo, hi, cycles)``, ``clear_holds()``
     - A write that stores a byte in ``[lo, hi)`` lands and is answered
       ``cycles`` late. Later writes of its ID wait for it, and writes of
       other IDs do not
   * - ``count_writes(lo, hi)``
     - Count the writes that land on each byte of ``[lo, hi)`` in
       ``write_count``, indexed by address
   * - ``wait_write(lo, hi, timeout, hit)``
     - Returns once a write that overlaps ``[lo, hi)`` has landed, for polling
       a completion queue; a timeout of 0 waits for ever
   * - ``measure_read_bw(cycles, bytes_per_cycle)``
     - Read bytes per cycle over a window

A write lands in memory when its latency has passed, before its response is
offered, and a write with an error response is not stored. The latency is
taken when the last data beat arrives, so a test can change
``write_latency`` from one write to the next. A younger write can then land
ahead of an older one of another ID, as AXI allows, while the writes of one
ID always land in their order. Read data is taken
from memory at the time of each beat. The ``write_log`` queue holds the
address, length, cycle and response of every write, and ``bytes_read``,
``bytes_written``, ``reads_done`` and ``writes_done`` count the traffic.

The model reports with ``$error`` a burst that crosses 4 KB, a size other
than the bus width, a burst type other than INCR, a W burst whose length
does not match AWLEN, and a read ID that is already outstanding.

MAC and link
------------

``bsr_tb_mac`` takes frames from the engine's transmit stream and drives its
receive stream. Its ``NAME`` parameter names its two queues, ``NAME.tx`` and
``NAME.rx``. Transmitted frames are time-stamped at their last beat and put
in ``NAME.tx``. Frames in ``NAME.rx`` are sent to the engine at line rate.

.. list-table::
   :header-rows: 1

   * - Knob or task
     - Use
   * - ``rate_gbps``
     - Line rate for receive pacing (200 or 400). Each frame costs its length
       (60 bytes at least) plus 24 bytes for FCS, preamble and gap, which is
       52.08 bytes per cycle at 200G and 104.17 at 400G.
   * - ``back_to_back``
     - Ignore the line rate and send frames without idle cycles
   * - ``rx_gap_pct``
     - Chance of an idle cycle inside a received frame (0 by default)
   * - ``set_tx_ready_random(pct)``, ``set_tx_ready_pattern(on, off)``
     - Transmit ready pattern; ``tx_ready_mode`` 0 keeps it high
   * - ``mark_bad_fcs(index)``
     - Set ``tuser`` on the last beat of receive frame ``index`` (counted from
       0 after reset)
   * - ``send_frame(bytes, bad_fcs)``
     - Queue a frame for the engine
   * - ``get_tx_frame(frame, timeout)``
     - Take the next transmitted frame; null after the timeout
   * - ``rx_at_reset_exit``
     - Load a frame queued during reset while reset is still asserted, so
       that its first beat is on the port in the first cycle after it
       (0 by default)

The receive valid is masked while ``rst`` is asserted. When reset is asserted,
the MAC drops the frames already in ``NAME.rx`` and any frame in progress.
Frames that you queue while it is still asserted are kept.

``bsr_tb_link`` joins MAC ``A`` to MAC ``B``. It holds two paths, ``a2b`` and
``b2a``, each with its own fault program and its own seed, so the same seed
gives the same faults whatever the engine does. Every frame draws the same
numbers whether or not a fault is enabled.

.. list-table::
   :header-rows: 1

   * - Knob or task (per path)
     - Use
   * - ``set_rates(drop, dup, corrupt, delay)``
     - Probabilities in parts per million
   * - ``delay_min``, ``delay_max``
     - Range of a random delay in cycles
   * - ``drop_frame(i)``, ``dup_frame(i)``, ``corrupt_frame(i)``, ``delay_frame(i, cycles)``
     - Faults on frame ``i`` of the path, counted from 0
   * - ``reorder``
     - Let a delayed frame be passed by later ones; without it, frames behind a
       delayed frame wait
   * - ``wire_delay``
     - Cycles added to every frame
   * - ``reseed(seed)``, ``clear_faults()``
     - Restart the generator, remove every fault
   * - ``hold``
     - Keep frames instead of delivering them
   * - ``take(frame, timeout)``
     - Take the oldest held frame
   * - ``inject(bytes, bad_fcs)``
     - Deliver a frame of your own to the receiving MAC
   * - ``release_held()``
     - Deliver the held frames and stop holding

While ``rst`` is asserted, each path drops its frames in flight, its held
frames and the frames its sending MAC has handed over, and counts them in
``flushed``.

Corruption flips one bit of the ICRC, found from the IP length, so Ethernet
padding is never touched. Frames that are not RoCEv2 are passed unchanged. The
counters ``frames_in``, ``dropped``, ``duplicated``, ``corrupted``,
``delayed`` and ``delivered`` and the ``fate_log`` queue tell what happened.
A scripted peer sets ``hold`` on the path from the engine, takes its frames
and answers with ``inject`` on the other path.

``mark_ce(qpn, ppm)`` sets the CE codepoint on that fraction, in parts per
million, of the ECN-capable RoCE frames addressed to one destination QPN, and
``stop_ce()`` ends the marking. The marks are drawn from a number sequence of
their own, so the drop, duplicate and corruption sequence of a seed does not
change when marking is turned on. The IPv4 header checksum is recomputed, and
the ICRC needs no change because it masks the ECN bits. ``ce_marked[qpn]``
counts the marked frames.

Capture
-------

Place one ``bsr_tb_pcap`` in the testbench to capture every frame that enters
the link, in both directions, to a libpcap file with nanosecond time stamps
taken from the cycle count. The plusarg ``+pcap=PATH`` sets the file. A text
log beside it (``PATH.txt``) gives the direction, the fate and a summary of
each frame. Frames are written after the fault is applied, so a corrupted
frame is captured as delivered.

``dv/tb/pcap_check.py PATH`` decodes the capture with tshark and fails on a
malformed frame, an expert error, or a frame to UDP port 4791 that is not
decoded as RoCEv2. The engine sends a zero UDP checksum over IPv6 as well as
IPv4, which tshark reports as an illegal checksum value. That one expert
error is accepted on a RoCEv2 frame over IPv6 whose checksum is zero, and the
script prints how many such frames it saw. With ``--check-icrc`` it also recomputes each ICRC and
fails on a mismatch that the log does not mark as corrupt. ``--csv FILE``
writes the BTH, AETH and RETH fields of every frame for comparison with the
reference model, and ``--expect-frames N`` checks the count.

tshark decodes UDP port 4791 as RoCEv2 without options and shows the ICRC
but never checks it, which is why the script computes it. Its payload
heuristics read RDMA payloads as RPC over RDMA or similar and report them
as malformed, so the script turns those heuristics off. A source UDP port
that belongs to a known protocol (53, for example) takes precedence over
4791, so test frames use ports from 49152 up.

Register bus
------------

``bsr_tb_axil_master`` drives the engine's ``s_axil_*`` ports. The tasks queue
requests and wait for their responses, so a call made during reset goes out
in the first cycle after it, and calls made one after another go out with no
idle cycle between them.

.. list-table::
   :header-rows: 1

   * - Task
     - Use
   * - ``write32(addr, data, resp, strb)``
     - One write; ``strb`` defaults to all four bytes
   * - ``read32(addr, data, resp)``
     - One read
   * - ``write32_expect(addr, data, resp)``, ``read32_expect(addr, data, resp, mask)``
     - Report a mismatch with ``$error`` and count it in ``errors``
   * - ``write32_pipelined(addrs, data, resps)``, ``read32_pipelined(addrs, data, resps)``
     - Issue every request before the first response

``max_valid_delay`` adds up to that many idle cycles before each valid, and
``max_ready_delay`` holds the response ready low for a random number of
cycles. Both are 0 by default.

Checkers
--------

The checkers are modules of concurrent assertions with only input ports. Bind
them to ``bsr_top`` (their port names match the engine's, so ``.*`` connects
them):

.. code-block:: systemverilog

   bind bsr_top bsr_axi_checker #(.DATA_W(`BSR_DATA_W)) u_axi_check (.*);
   bind bsr_top bsr_axil_checker u_axil_check (.*);

``bsr_axis_checker`` has generic port names, so connect it by name once for
each stream, with ``NO_GAPS`` set on the transmit stream and ``ALWAYS_READY``
on the receive stream.

.. list-table::
   :header-rows: 1

   * - Checker
     - Rules
   * - ``bsr_axi_checker``
     - Valid held until ready, payload stable while stalled, master valid and
       ready low during reset, size equal to the bus width, INCR bursts, no
       4 KB crossing, W burst length equal to AWLEN + 1, read IDs unique
       among outstanding reads, R and B only for outstanding requests
   * - ``bsr_axil_checker``
     - Valid held until ready, payload stable while stalled, every valid and
       ready low during reset, responses only after requests, no EXOKAY
   * - ``bsr_axis_checker``
     - Valid held until ready, payload stable while stalled, valid and ready
       low during reset, ``tkeep`` contiguous from lane 0 and all ones before
       the last beat, with options for no ``tvalid`` gap inside a frame and
       ``tready`` high out of reset

Three checkers watch the engine's traffic for the top-level tests and are
bound in every one of them. They learn what they need from the register
writes and the frames, never from inside the engine.

.. list-table::
   :header-rows: 1

   * - Checker
     - Rules
   * - ``bsr_cqe_order_chk``
     - Decodes every CQE from the host write channel at the CQ ring addresses
       that the register writes set up. Each CQE lands in the producer slot
       with the right owner bit, the SQ and RQ WQE indexes of each QP strictly
       increase, so SQ WQEs complete in posting order and each RQ WQE is
       consumed once. In each queue, successes come first and flush errors
       (status 5) last, with at most one other error status, after which
       only flush errors follow. On an SQ that error may follow flushes when
       it is 2, 4 or 7, because the unacknowledged WQEs ahead of a Read or
       Atomic that failed on its response or placement, or of a WQE whose
       payload read failed, are flushed before it.
   * - ``bsr_ord_checker``
     - Counts the new Read and Atomic requests of each QP on the transmit
       stream against the responses on the receive stream, without counting
       a resend twice, and fails when the count exceeds the QP's ORD.
   * - ``bsr_atomic_write_checker``
     - Counts host writes to each atomic target that a test arms, and fails
       when a target is written more often than the atomics sent to it allow,
       so each atomic executes once.

The checker tests in ``dv/unit/checkers`` drive each rule with sequences
that :doc:`interface` allows and with sequences that it forbids
(``checkers_cqe_order_*``). A forbidden sequence must fire the checker once.
The test announces it in ``bsr_check_pkg::expected_failures``, so that
``bsr_check_pkg::fail`` counts the failure instead of reporting an error.
``checkers_csr_port_reset_200g`` places ``bsr_csr`` behind a registered
reset copy as ``bsr_top`` does, stalls the write address and write data
channels and drops valid in the first cycle of ``rst``, which must pass, and
outside reset, which must fire the skid checker.

The reset rules are checked from the second cycle of reset on, because
registers still hold their power-up values in the first. The assertions
avoid ``or``, ``within`` and ``[->N]`` so that both simulators check them.

Reset checker
~~~~~~~~~~~~~

``bsr_reset_port_checker`` checks the reset rules of :doc:`interface` on
every port of ``bsr_top``. It is bound in ``dv/top/bsr_top_bind.sv``, so
every top-level test runs it. Unlike the protocol checkers above, it also
covers the first cycle after ``rst`` falls, in which the units are still in
reset behind their registered copy of ``rst``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - When
     - Rule
   * - From the second cycle of ``rst``
     - Every valid and ready output is low, ``s_axis_rx_tready`` included.
   * - First cycle after ``rst`` falls
     - Every valid and ready output is low except ``s_axis_rx_tready``.
   * - Whenever ``rst`` is low after a reset
     - ``s_axis_rx_tready`` is high.
   * - From the second cycle after ``rst`` falls
     - ``m_axi_rready`` is high, and ``m_axi_bready`` is high in that cycle.
       Later ``m_axi_bready`` may fall while a write error waits to be
       recorded, as ``doc/interface.rst`` allows.
   * - From the second cycle of the first reset
     - Every valid and ready output is known. While a valid is high, the
       control fields it qualifies are known: ID, address, length, size and
       burst of AW and AR, ``wstrb`` and ``wlast``, the register ``bresp`` and
       ``rresp``, and the transmit ``tkeep`` and ``tlast``.

Data buses are not checked for unknown bits, because a register read can
legitimately return the MSI-X address and data words, which reset leaves
alone. The checker counts the first cycles after reset that it has seen in
``resets_seen``, which the ``top_reset_port_*`` tests print.

Self-tests
----------

The self-tests in ``dv/unit/tb_selftest`` run the models without the
engine. Each prints its progress and ends with ``TEST PASSED`` or
``TEST FAILED:`` and a reason.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``tb_crc_selftest``
     - Parses every frame in ``dv/tests/cases/roce_frames.hex``, recomputes
       the ICRC and the checksums, and rebuilds each frame byte for byte
   * - ``tb_axi_mem_selftest``
     - Writes and reads with backpressure, out-of-order and interleaved read
       data, error injection on whole bursts and on single beats, held
       writes, latency, full read bandwidth and the write hook,
       against the test's own copy of memory
   * - ``tb_link_selftest``
     - Two MACs and the link: a clean path, explicit and random faults, a
       repeat with the same seed, receive pacing at line rate, back-to-back
       minimum frames, a bad FCS, hold and inject, and the capture checked by
       ``pcap_check.py``
   * - ``tb_axil_selftest``
     - Access in the first cycle after reset, random delays, strobes, error
       responses and pipelined accesses against a small register slave

``dv/tests/cases/gen_roce_frames.py`` writes ``roce_frames.hex`` with scapy:
every RC opcode, IPv4 and IPv6, with and without a VLAN tag, and payloads of
several lengths. Run it again only if you change the set of frames.
``tb_link_selftest`` runs ``pcap_check.py`` from the repository root, so run
it from there.

Responder Read and Atomic unit
------------------------------

``tb_resp_rd_spec`` in ``dv/unit/resp_rd_spec`` drives ``bsr_resp_rd`` alone.
Its expected values come from the reference model in ``resp_rd_spec_pkg``,
which is written from the unit's design page and the responder rules of the
interface document. The models around the unit are in
``tb_resp_rd_spec_bfm.svh`` and the tests in ``tb_resp_rd_spec_tests.svh``.
Select a test with ``+test=NAME``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - Behaviour
   * - Receive side
     - Tasks offer ACK, JOB and DUP entries on ``s_rsp_*``, each with a pin
       and with the number of the last write issued so far. A Send or Write
       first issues its placement writes, each noted on ``s_wnote_*`` with
       the PSN of its request and the MSN before it.
   * - Host writes
     - Placement writes and the unit's writes share one numbering, as in the
       host master. Each write completes after a random latency or is held by
       the test, and memory changes only at completion. The done number
       advances in number order. ``+first_write=N`` starts the numbering at
       ``N`` so that it wraps during the test. A failing placement write is
       offered on ``s_wr_err_*``, and a write of the unit into a failing
       range on ``s_ring_wr_err_*``. Either completes when the unit takes
       the error.
   * - Host reads
     - Payload and ring-client reads share the beat bus. Data is copied from
       memory when the request is taken and returned after a random latency,
       out of order and interleaved between requests, except that reads of
       one client and tag return in issue order one after the other, as
       they share an AXI ID in ``bsr_dma``. A read that touches a
       poisoned range returns SLVERR from a random beat to the last, with the
       data of those beats set to ``0xEE``.
   * - Translation
     - Each QP has one contiguous region whose IOVA is the VA plus an offset
       that ends in ``0xA40``, so VA and IOVA 4 KB boundaries differ and a
       packet needs up to four pieces. Results keep request order within a
       QPN and come back in any order between QPNs. A chunk that touches a
       refused range returns ``BSR_MCHK_BOUNDS``.
   * - Encapsulation
     - Takes descriptors with a random ready, reads the payload beats from the
       buffer with the data two cycles behind each read, and gives one
       ``s_td_done`` pulse per descriptor in order.

The ready of every input handshake is random in each cycle, with the
percentages set by the test. Fills are offered with one idle cycle between
them unless you give ``+fill_gap=0``.

The model predicts the outcome of each entry when the unit takes it, and it
checks every descriptor when the encapsulation model has read its payload.

- A Read of ``L`` bytes is answered with ``max(1, ceil(L/PMTU))`` responses
  from the request's PSN, every one but the last of PMTU bytes, with syndrome
  ``0x1F`` on the First, Last and Only responses and the host bytes behind
  each VA.
- The MSN of a First, Last or Only response or an Atomic Acknowledge must be
  the job's own MSN or that of an ACK entry of the same QP that arrived after
  the job and whose write number was done when the descriptor was taken. It
  never falls within a job. ``resp_rd_spec_msn`` also checks exact values
  where the timing leaves one answer.
- The descriptors of one QP follow the order of its entries. An ACK or NAK
  descriptor must equal a later ACK entry (PSN, MSN and syndrome) that waits
  behind no unanswered job, and it must leave after that entry's writes are
  done. Once a new Read or Atomic has started its responses, ACK entries
  before it may no longer appear. After a duplicate they still may.
- The first ACK or NAK of a QP that covers its oldest failed placement write
  must be a NAK with syndrome ``0x63`` at the PSN of the failed request,
  carrying the MSN before that request. Nothing of the QP may follow it, and
  its jobs without a response by then are dropped.
- A new Read or Atomic that finds ``MAX_IRD`` new jobs of its QP without
  their last response taken (0 counts as 1) gets a NAK with syndrome
  ``0x61``, and the QP reports an error. The specification leaves a request
  that meets the end of an earlier job counted either way, so the tests that
  reach the limit hold the transmit port, and the others send a new Read or
  Atomic only while the model counts fewer than ``MAX_IRD`` open jobs, 40
  cycles after a job has ended. A payload read error gives ``0x63``
  and a refused translation ``0x62`` at the packet that needed the data. An
  Atomic whose read or result write fails gets ``0x63`` in place of its
  Atomic Acknowledge. Nothing of the QP may follow such a NAK, and later
  entries are dropped.
- Atomics run in PSN order per QP. Several QPs on one word are accepted in
  any serial order, and the test checks that the original values form one.
- Every new Read or Atomic writes one 64-byte ring entry at
  ``RESP_BASE + QPN*2048``, in order, starting at the ``RING_IDX`` of the
  fill, with every field and the lap bit checked. An Atomic that executes
  then rewrites the first 16 bytes of its entry with its original value. A
  duplicate is resolved against the ring as the earlier entries left it, so
  the random test holds a new request of a QP back while it would overwrite
  the entry of a duplicate that has not been searched. An Atomic
  Acknowledge leaves only after the Atomic's original value write has
  completed.
- Every pin comes back on ``m_pin_*`` or with ``BSR_TD_PIN_REL`` by the end
  of the test, also when the last entries of a slot end in an ACK that waits
  to be coalesced.
- The pulses on ``stat_nak_seq``, ``stat_rnr`` and ``stat_nak_err`` add up to
  the NAK descriptors of each kind.

The host models check every access as it is taken.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Access
     - Check
   * - Payload read
     - 1 to 4,096 bytes, inside one translated chunk, not across a 4 KB
       boundary, and after the write number of its Read is done
   * - Ring read
     - 1,024 bytes at a ring base, after every entry write of the requests
       that arrived before the duplicate has completed
   * - Atomic read
     - 8 aligned bytes, after the earlier write to them, the entry writes of
       the QP's earlier requests and the write number of the Atomic have all
       completed
   * - Write
     - One beat. A 64-byte write in the ring area must be the next ring entry
       of its QP, and a 16-byte write the next original value of its QP. Any
       other write must be the next value of an Atomic word.
   * - Translation
     - The QP's R_Key and PD, the remote read or remote atomic right, tag bit
       7 set, 8 bytes for an Atomic, and no chunk across a 4 KB boundary

A test fails on a cycle watchdog (``+cycles=N``, 600,000 by default), and each
drain fails after ``+drain=N`` cycles (300,000 by default) with a list of the
jobs still open. ``+trace`` prints every descriptor. The random test takes
``+entries=N``, ``+qps=N`` (1 to 8), ``+ready=P`` (the ready percentage of
every port) and ``+read_latency=N`` (the longest host read latency).

The models do not cover paged regions or errors on the original-value write
of an Atomic, and ``m_perr_*`` is logged but not checked. A writeback is checked for
``RING_IDX`` and for clear ``F_VALID``, ``PIN_HELD`` and ``ERR`` bits only.
