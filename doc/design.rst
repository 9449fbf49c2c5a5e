Design description
==================

The engine is a set of units around one context cache. Work enters as
doorbells and received frames, is looked up in the cache by QPN, and reaches
the unit that owns the state it changes. Each unit keeps its share of a QP's
context in its own slot-indexed memory, so two units never write one field.
Everything runs on the 480 MHz core clock, and every unit takes one item per
cycle on cache hits.

.. code-block:: text

                 +--------+   doorbells   +-------+  grants   +-----------+
   AXI4-Lite --->| csr    |-------------->| sched |---------->|           |
                 +--------+               +-------+           |           |
                     | commands, tables                       |  qpc      |
                     v                                        |  context  |
   MAC rx ---> rx_parse ---- receive descriptors ------------>|  cache    |
                 | receive ring                               |           |
                 |                    +-----------+<----------|           |
                 |                    | req_tx    |  items    |           |
                 |                    +-----------+           |           |
                 |                     | append  | packets    |           |
                 |                     v         v            |           |
                 |              +-----------+  +----------+   |           |
                 |              | req_comp  |  | tx_encap |<--|           |
                 |              +-----------+  +----------+   |           |
                 |                     ^            ^  MAC tx |           |
                 |                     |  responses |         |           |
                 |              +-----------+  +----------+   |           |
                 |              | resp_rx   |->| resp_rd  |   |           |
                 |              +-----------+  +----------+   +-----------+
                 v                     |
               dma <---- mpt, cq, every host read and write ----> AXI4

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 50 34

   * - Unit
     - Job
     - Owns
   * - ``bsr_csr``
     - Register port, doorbells, indirect table writes, QP commands, MSI-X
       table, statistics
     - Register file
   * - ``bsr_dma``
     - Host AXI4 master, read and write arbitration, read IDs and routing,
       write numbering and error recording
     - ID table, write window
   * - ``bsr_rx_parse``
     - MAC receive, header parse, ICRC and FCS checks, receive ring, frames
       for firmware
     - Receive ring
   * - ``bsr_tx_encap``
     - Transmit arbitration, Ethernet, IP and UDP headers, ICRC, firmware
       transmit ring
     - Address-vector slice
   * - ``bsr_qpc``
     - Context cache, lookups, wait entries, park and replay, pins, eviction
       and writeback, QP state
     - Tags, QP state, wait entries
   * - ``bsr_sched``
     - Ready set, weighted round-robin grants, blocking and wake-up, pacing
       calendar
     - Per-QP ready state, calendar
   * - ``bsr_req_tx``
     - Transmit sessions, WQE fetch, segmentation, PSNs and opcodes, payload
       reads
     - Transmit slice, transmit payload ring
   * - ``bsr_req_comp``
     - Response processing, WQE records, retirement, go-back-N, retry
       counting
     - Completion slice, record pool
   * - ``bsr_resp_rx``
     - Request PSN check, receive WQEs, placement, MSN
     - Receive slice, SRQ table
   * - ``bsr_resp_rd``
     - Per-QP ordered responses, ACK coalescing, NAKs, reads and atomics
     - Response slice, response queues
   * - ``bsr_mpt``
     - Key table, protection checks, address translation
     - Key table, translation caches
   * - ``bsr_cq``
     - CQEs, EQEs, MSI-X writes, QP error transitions, flush
     - CQ and EQ tables
   * - ``bsr_timer``
     - ACK timeout and RNR timer for every QP
     - Timer banks, expired bitmap
   * - ``bsr_cc``
     - CNP generation from CE marks, per-QP DCQCN rate state, pacing wait
     - Congestion slice

Unit pages: :doc:`design/qpc`, :doc:`design/dma`, :doc:`design/csr`,
:doc:`design/sched`, :doc:`design/req_tx`, :doc:`design/encap`,
:doc:`design/parse`, :doc:`design/resp_rx`, :doc:`design/resp_rd`,
:doc:`design/req_comp`, :doc:`design/mpt`, :doc:`design/cq`,
:doc:`design/timer`, :doc:`design/cc`. What the
protocol model checks found is in :doc:`model_check`.

Context slices
--------------

A fill reads a QP's 256-byte context and broadcasts it in one cycle to every
owner. Each owner keeps the configuration fields it needs and its own slice of
the dynamic state. Configuration shared by several units is copied into each
of them. An eviction gathers the writable slices and writes bytes 96 to 255
back, and the cache adds the state byte, the only byte it writes itself.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Slice
     - Bytes
     - Writer
   * - Address vector and configuration
     - 0 to 95
     - Firmware only
   * - QP state
     - 96
     - ``bsr_qpc``, on commands and error transitions
   * - Requester completion
     - 100 to 127
     - ``bsr_req_comp``
   * - Requester transmit
     - 128 to 159
     - ``bsr_req_tx``
   * - Responder receive
     - 160 to 207
     - ``bsr_resp_rx``
   * - Responder response
     - 208 to 231
     - ``bsr_resp_rd``
   * - Congestion
     - 232 to 255
     - ``bsr_cc``

An owner processes a slot's items as read, execute and write stages. When two
items of one slot are in flight, the later takes the earlier's result through
a bypass, so a stream of items for one QP runs at one per cycle. A table that
is keyed by something other than the slot (SRQs, CQs, EQs, free lists) has its
own same-key bypass for the same reason.

Lookup, wait entries and pins
-----------------------------

The cache has a network port for receive descriptors and a local port that
arbitrates among five sources: scheduler, receive-queue doorbells, requester
completion, timer and completion engine. Each port takes one item per cycle.
A hit routes the item, with its slot and the QP state, to the owning unit.

A miss opens one of 32 shared wait entries and issues the context read. Later
items of that QP from either port join the entry in arrival order, even after
the tag is valid, and the entry replays them ahead of new items once the fill
lands. A miss that finds no free entry is refused and retried at the head of
its source, so a full set of entries never blocks a replay. The responder also
opens an entry when a Send needs a receive WQE that is posted but not yet on
chip.

Every item that leaves the cache holds a pin on its slot, released by the unit
that finishes it. A slot is chosen as a victim only with no pins and no wait
entry. Work on the wire holds no pin, because the timer, the scheduler and the
record pool are indexed by QPN.

Host memory ordering
--------------------

``bsr_dma`` numbers every write it accepts and publishes the number below which
every write has completed. A unit that must not act before its writes are
visible records a write's number and waits for the done number to pass it:

- a CQE waits for the data it reports, an EQE for its CQE, and an MSI-X write
  for its EQE;
- an ACK or NAK waits for the placement writes of the requests below its PSN;
- a context fill waits for the writeback of the same QP.

Writes that share a byte need no wait between them. They lie in one 4 KB page,
and ``bsr_dma`` takes the AWID from the page number, so the host makes them
visible in the order they were accepted.

An error on a write reaches the unit that issued it, and the done number passes
that write only once the unit has taken the error. A waiting ACK then becomes
a NAK (remote operation error) and a waiting CQE an error CQE.

Transmit
--------

A doorbell reaches the scheduler, which forwards the producer index through
the cache and marks the QP ready. One grant per cycle goes to a ready QP by
weighted round-robin. The transmit unit runs many sessions at once, fetches
up to four WQEs per read, segments messages into PMTU packets, and issues one
payload read per packet piece into a tagged place in its payload ring. A
packet is offered to encapsulation only when its data has arrived, so packets
of one QP leave in PSN order. The start of each WQE sends an append message
to the completion unit.

Receive
-------

The parser writes every frame into the receive ring as it checks it, and
commits it at ``tlast`` only if the FCS and ICRC are good. One descriptor per
frame goes to the cache. Requests go to the responder, which checks the PSN,
binds receive WQEs, places data and advances the MSN. Responses go to the
completion unit, which retires WQEs by the MSN rule.

Rules settled during design
---------------------------

The following rules close gaps that the plan left open. Each one has a row in
:doc:`design_review`.

- After a rewind, acknowledgements can retire WQEs that the resend has not yet
  passed. The completion unit then sends the transmit unit an ADVANCE item
  naming the first unretired WQE and its PSN, and holds the retired WQEs'
  CQEs until the cache has taken it, so that a resend never fetches an SQ
  slot that software has reused.
- The record-pool, per-QP cap and ORD blocks apply only at the start of a WQE
  that has no record yet. A message in progress or a retransmission is never
  held by them.
- After a rewind to PSN ``p``, later responses are discarded until the one at
  ``p`` only when ``p`` is an awaited Read or Atomic response. When ``p``
  belongs to a Send or Write, any response at or above ``p`` acknowledges it.
- Invalidating a memory key is a command that blocks new use, purges the
  translation caches and drains translated accesses before it reports done.
  Every packet of an RDMA Write rechecks its key.
- Every NAK, RNR NAKs included, waits for the placement writes of the requests
  below its PSN.
- A new WQE is held until its last PSN, a Read's last response PSN included,
  is less than 2^23 above the oldest unacknowledged PSN, so the responder's
  half-window compare always classifies a retry as a duplicate.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Budget
   * - RDMA Write, 4 KB PMTU, 64 QPs, 1 us host latency
     - 95% of wire rate in both builds, which needs at least 24 KB (200G) or
       48 KB (400G) of payload reads in flight.
   * - Minimum frames, 512-bit build
     - 297.6 Mpps, one every 1.6 cycles; the header path takes one per cycle.
   * - NAK to first retransmitted packet
     - 150 cycles plus one host read latency.
   * - Timer accuracy
     - The timer's expiry is never early and at most one tick late, with
       every QP armed. The timeout takes effect later, as the interface
       specification states (Retransmission).
   * - Receive, transmit and response payload buffers
     - 64 KB each in the 200G build, 128 KB in the 400G build.
   * - Pipeline stage
     - At most one 32-bit add or one 16x16 multiply at the slow corner.
