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
:doc:`known_issues`, and does not fail the run.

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
   * - Register port, doorbells, tables, commands
     - ``csr_*`` unit tests; reset and first-cycle access at the top level
   * - Host AXI master
     - ``dma_*`` unit tests: every client, out-of-order data, write numbering,
       error recording, full-rate beats, both builds
   * - Context cache
     - ``qpc_*`` unit tests: random items over more QPs than entries, wait
       entry exhaustion on both ports, writeback error, replay order, pinned
       sets, commands racing items, reset in mid-traffic
   * - Encapsulation and parsing
     - ``encap_*`` and ``parse_*`` unit tests: headers and ICRC against scapy
       for every opcode, IPv4 and IPv6, VLAN, bad FCS, bad ICRC, runts,
       firmware frames, back-to-back minimum frames
   * - Scheduler and requester transmit
     - ``sched_*`` and ``req_tx_*`` unit tests: segmentation for every PMTU and
       length class, PSN wrap, payload reads, blocking and wake-up
   * - Responder
     - ``resp_*`` unit tests: PSN classes, one NAK per gap, SRQ sharing,
       receive-WQE waits, RNR, ACK snapshots, write errors
   * - Requester completion
     - ``req_comp_*`` unit tests: the reference chapter's examples, coalesced
       ACKs past a Read, rewinds, fatal NAKs and flush
   * - Whole engine
     - ``top_*`` tests: two engines back to back, lossy link with drops,
       duplicates and corrupted ICRCs, scripted peer for go-back-N, RNR and
       retry exhaustion, reset in traffic, throughput targets
   * - Formal proofs
     - ``make formal``: FIFOs, arbiter, command merge, write-completion
       tracker and pin counters (:doc:`formal`)
   * - Mutation tests
     - ``make mutants``: thirty one-line faults across the units
       (:doc:`mutants`)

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
     - ``parse_min_frames`` (unit), ``top_min_frames`` (top)
   * - PSN sequence NAK to first retransmitted packet
     - 150 cycles plus one host read latency
     - ``top_gbn_resend_budget``
   * - ACK timeout accuracy
     - never early, at most one tick late, every QP armed
     - ``timer_full``, ``timer_full_400g``
