Host memory master (bsr_dma)
============================

``bsr_dma`` is the engine's only AXI4 master toward host memory. It takes
read requests from nine clients and write requests from six, turns each
request into one AXI burst, routes read data back to its client, and numbers
every write so that clients can wait until earlier writes have landed. It
carries one R beat and one W beat per cycle in both builds (512-bit and
1,024-bit data).

The unit is split into four blocks: ``bsr_dma_rd`` (read issue and routing),
``bsr_dma_wr`` (write issue and numbering), ``bsr_dma_wdata`` (write data and
receive-ring realignment) and ``bsr_dma_wdone`` (B responses, errors and the
done number). ``bsr_dma`` only connects them.

Clients
-------

.. list-table::
   :header-rows: 1

   * - index
     - read client
     - write client
   * - 0
     - context fill (``bsr_qpc``)
     - context writeback (``bsr_qpc``)
   * - 1
     - SQ WQE fetch (``bsr_req_tx``)
     - send and write placement (``bsr_resp_rx``)
   * - 2
     - transmit payload (``bsr_req_tx``)
     - read and atomic placement (``bsr_req_comp``)
   * - 3
     - receive WQE fetch (``bsr_resp_rx``)
     - CQE, EQE and MSI-X (``bsr_cq``)
   * - 4
     - page-list fetch (``bsr_mpt``)
     - response-ring entries (``bsr_resp_rd``)
   * - 5
     - response payload (``bsr_resp_rd``)
     - firmware receive ring (``bsr_rx_parse``)
   * - 6
     - response-ring read (``bsr_resp_rd``)
     -
   * - 7
     - flush WQE read (``bsr_cq``)
     -
   * - 8
     - firmware transmit ring (``bsr_tx_encap``)
     -

Ports
-----

Per-client vectors are flattened, client ``i`` at ``[i*W +: W]``.
``DATA_W`` is 512 or 1,024 and ``KEEP_W`` is ``DATA_W/8``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_rd_req_valid``, ``s_rd_req_ready``
     - in, out
     - 9
     - read request handshake per client
   * - ``s_rd_req_addr``
     - in
     - 9 x 64
     - byte address
   * - ``s_rd_req_len``
     - in
     - 9 x 13
     - bytes, 1 to 4,096, never crossing a 4 KB boundary
   * - ``s_rd_req_tag``
     - in
     - 9 x 8
     - the client's own tag, returned with the data; reads with one tag
       return in order
   * - ``m_rd_valid``
     - out
     - 9
     - read beat for that client (at most one bit set)
   * - ``m_rd_data``, ``m_rd_tag``, ``m_rd_last``, ``m_rd_err``
     - out
     - ``DATA_W``, 8, 1, 1
     - shared beat bus
   * - ``m_rd_beat_err``
     - out
     - 1
     - the beat on the bus returned with an error
   * - ``s_wr_req_valid``, ``s_wr_req_ready``
     - in, out
     - 6
     - write request handshake per client
   * - ``s_wr_req_addr``, ``s_wr_req_len``
     - in
     - 6 x 64, 6 x 13
     - as for reads
   * - ``s_wr_req_src``
     - in
     - 6
     - 0 inline data, 1 receive ring
   * - ``s_wr_req_data``
     - in
     - 6 x ``DATA_W``
     - inline data in host lanes, one beat
   * - ``s_wr_req_ring``
     - in
     - 6 x ``BSR_BUF_AW``
     - ring byte offset of the first byte
   * - ``s_wr_req_handle``, ``s_wr_req_release``
     - in
     - 6 x 9, 6
     - receive handle, and whether to release it
   * - ``s_wr_req_tag``
     - in
     - 6 x 8
     - client tag, returned with an error
   * - ``m_wr_next_seq``
     - out
     - 16
     - number that the next accepted write gets
   * - ``m_wr_done_seq``
     - out
     - 16
     - every write numbered below it is complete
   * - ``m_wr_err_valid``, ``s_wr_err_ready``
     - out, in
     - 6
     - write error handshake per client
   * - ``m_wr_err_seq``, ``m_wr_err_tag``
     - out
     - 16, 8
     - number and tag of the failed write
   * - ``m_ring_rd_valid``, ``m_ring_rd_addr``
     - out
     - 1, ``BSR_BUF_AW-BSR_BEAT_LOG2``
     - receive-ring beat read
   * - ``s_ring_rd_data``
     - in
     - ``DATA_W``
     - ring data, two cycles after the read
   * - ``m_rel_valid``, ``m_rel_ready``, ``m_rel_handle``
     - out, in, out
     - 1, 1, 9
     - receive-handle release to ``bsr_rx_parse`` input 0
   * - ``m_axi_*``
     - 
     - 
     - AXI4 master as in the top-level port table

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``WR_WIN_LOG2``
     - ``BSR_WR_WIN_LOG2`` (10)
     - log2 of the writes that may be outstanding, above 8
   * - ``RD_ID_DEPTH``
     - 4
     - reads that may be open on one ARID, a power of two

The tables of ``bsr_cq`` and ``bsr_resp_rd`` that map a failed write's
number to its owner are indexed by the low ``BSR_WR_WIN_LOG2`` bits of the
number, so the define sets all three.

Reads
-----

Each client has a request register, and ``s_rd_req_ready`` is high while
that register is empty or leaves in the same cycle. A request takes the
ARID ``tag + offset`` of its client (modulo 256), with the offsets below, so
reads of one client and one tag always share an ID. Several reads may be
open on one ID, and AXI returns the data of one ID in request order, so the
reads of one client and tag complete in the order they were accepted. A
round-robin arbiter issues one registered request per cycle to AR, and its
burst length is ``(addr mod KEEP_W + len - 1) / KEEP_W``.

.. list-table::
   :header-rows: 1

   * - client
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
   * - ARID offset
     - 192
     - 224
     - 0
     - 128
     - 160
     - 128
     - 64
     - 96
     - 232

Most clients number their tags from zero, so the offsets keep their low tags
on different IDs. The transmit payload reads (client 2) and the response
payload reads (client 5), each with tags 0 to 127, take the lower and the
upper half of the IDs.

At most ``RD_ID_DEPTH`` reads (4) are open on one ID, and 1,024 in all. Per
ID, an issue lap and a return lap count the reads issued and the bursts
finished, and a slot table of 1,024 entries, indexed by ID and lap, holds
the client and tag of each open read. A request whose ID is full waits in
its client's register and holds up only that client, so a client that needs
many reads in flight should spread them over its tags. The unit sets no
other limit per client. Taking tags in turn, the receive WQE fetch can keep
up to 1,024 reads open with 256 tags, and 320 reads need at most two per
tag.

The slave may return bursts of different IDs out of order and interleaved.
Each R beat is looked up by RID and its return lap, and leaves on
``m_rd_*`` three cycles after it was taken, with the bit of its client set
in ``m_rd_valid``. ``m_axi_rready`` is high whenever ``rst`` is low, and the
data bus has no ready, so a client must have room for the data of every
request it has issued. Beats of one request arrive in address order.
Requests of one client with different tags can complete in any order.

The first beat holds the bytes below the start address, and the last beat
the bytes past the end. The client ignores them.

Writes
------

A round-robin arbiter grants one write request per cycle. The accepted write
gets the number on ``m_wr_next_seq``, which then increments (16 bits,
wrapping). Its AWID is bits 19 to 12 of its address, the 4 KB page number
modulo 256. A write never crosses a page, so two writes that share a byte
always share an AWID, and the slave makes them visible and answers them in
issue order. This holds for writes of any clients, so the placement writes of
one QP, a response-ring entry and its rewrite, and a placement and a result
written over the same buffer all land in the order they were accepted. Writes
to different pages are not ordered, and a client that needs such an order
waits for the done number. The accepted write waits
one cycle in a register stage, so that the request valids reach neither
queue, and its AW and data job are then queued in the same cycle. Write data
therefore always follows AW order. Note
that W beats may reach the bus before their AW when the slave holds
``m_axi_awready`` low, which AXI4 allows.

An inline write is one beat, with ``wstrb`` set from the start lane to the
end lane. The request must fit in one beat after alignment.

A ring write reads the receive ring one beat per cycle through the ring
port, whose data returns exactly two cycles after the read. Ring bytes are
moved to host lanes by a rotator over two pipeline stages. It combines the
current and the previous ring beat of the write and shifts them by the
difference of the two start lanes. ``wstrb`` is cut on the first and last
beats only, and lanes without a strobe are driven as zero. When the last
ring beat of a write marked release has been read, its handle is queued for
``m_rel_*``.

A ring write costs as many cycles as it has host beats, with one exception.
When the start lane in the ring is above the start lane in host memory and
the ring span has as many beats as the host span, the write takes one extra
cycle. A write that lies within one ring beat is excepted from this rule: its
one ring beat is rotated on its own and the write takes one cycle, so that the
payload writes of minimum-size Sends can issue in every cycle.

Room in the W queue and the release queue is reserved when a slot is
issued, so the data pipeline never stalls and the fixed ring latency always
holds. The W queue is a RAM FIFO of 16 beats. It counts a beat for four
cycles on its way through, and four more slots can be in flight, so 16
beats keep W at one beat per cycle.

Write completion
----------------

At most 1,024 writes (``WR_WIN_LOG2`` = 10) are outstanding between
``m_wr_done_seq`` and ``m_wr_next_seq``, and any number of them may share
an AWID. AXI returns the B responses of one ID in AW order, so the k-th
response of an ID answers the k-th open write issued on it. Each ID keeps
the window slots of its open writes as a list in issue order: a head and a
tail register per ID, a busy bit per ID, and a 1,024-entry RAM that holds
the slot issued next on the same ID for each slot. A write is appended one
cycle after it is accepted, before its AW can reach the bus.

A B response is registered, and in the next cycle the head of its ID names
its slot. The slot's RAM word, which becomes the new head, is read in the
same cycle and arrives one cycle later. A second response of the same ID in
that cycle takes its slot straight from the RAM output, and a write that is
appended to the slot being read is forwarded, so one response is taken in
every cycle whatever the IDs. The list of an ID empties when its tail is
answered while nothing is appended to it.

The answered slot is marked complete in a 1,024-entry bitmap.
``m_wr_done_seq`` advances by one per cycle over complete writes, so it
passes a write only after every earlier write has its B response. B
responses of different IDs may come back in any order.

A client that must not act before a write is visible records
``m_wr_next_seq`` at its handshake and waits until ``m_wr_done_seq`` is
after it (modular compare). With one write per cycle and a 480-cycle write
latency about 490 writes are in flight, so the window only fills at a
latency above about 1,000 cycles.

Errors
------

A B response of SLVERR or DECERR is presented to the issuing client on
``m_wr_err_*`` with the write's number and tag, two cycles after the
handshake, once the owner RAM has been read at its slot. The write is marked
complete only when the client takes the error, so ``m_wr_done_seq`` never
passes an error that has not been recorded. From the cycle after the errored
handshake until the client takes the error, ``m_axi_bready`` is low, so other
B responses wait behind it.

AXI gives every read beat its own response. A beat that returns SLVERR or
DECERR sets ``m_rd_beat_err`` on that beat only, and it sets ``m_rd_err`` on
that beat and on every later beat of the request, so the last beat carries
the request's outcome. The flush engines of ``bsr_cq`` and the receive WQE
fetch of ``bsr_resp_rx`` take a verdict per WQE from the beat that holds it,
so ``bsr_top`` connects them to ``m_rd_beat_err``. Every other client takes
the verdict of a whole read, or reads a single beat, and uses ``m_rd_err``.

Reset
-----

Reset abandons every outstanding transaction. The host interconnect is
reset with the engine, so no response to an earlier request may arrive
afterwards. While ``rst`` is high every valid and ready output of the unit
is low. A request that is waiting when reset ends is accepted in the first
cycle after it.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - case
     - order
   * - writes of any clients
     - numbered in acceptance order, data in AW order
   * - writes that share a byte
     - visible in acceptance order (one page, so one AWID)
   * - B responses
     - in order within an AWID, free across IDs. The done number follows
       number order
   * - reads of one client and tag
     - in acceptance order
   * - other reads
     - free between requests, in order within a request
   * - a read and a write to one address
     - free; a client that needs the write first waits for the done number
   * - handle releases
     - in write acceptance order

Verification
------------

The unit test (``dv/unit/dma``) runs the unit against a memory model with
random latency, ready patterns, read data interleaved and reordered across
IDs, B responses reordered across IDs, and SLVERR and DECERR on fixed pages.
DECERR comes on the first beat of a read only, and page 13 of every 16
fails only the beats that hold lines 2 and 3 of every eight 64-byte lines,
so both error flags are checked on every beat.
Like an AXI slave, the model answers only the oldest request of each ID, and
a write becomes visible in the model's memory when its B response is sent.
Writes of one ID therefore land in issue order and writes of different IDs
in any order.
All read and write clients run at once with random requests. The test checks every
byte of every read beat, the routing of every beat, every byte written to
host memory (including bytes that must not be written), every ring read
address, every handle release, the write numbers, and that the done number
passes only complete writes. It resets the unit in mid traffic and checks
that requests waiting at the end of reset are accepted in the first cycle.
It then measures the sustained rate without backpressure. Three further
scenarios, chosen with ``+scenario``, run at a fixed latency:

.. list-table::
   :header-rows: 1

   * - scenario
     - stimulus and check
   * - ``write_error_run``
     - 1,500 consecutive one-beat writes at 480 to 780 cycles with B
       responses reordered across IDs, and SLVERR on write 261. A page of
       writes shares one AWID and the latency spread is 300 cycles, so a
       response is often held behind an older one of its ID. The error
       reaches client 3 with number 261 after write 260 of the same ID has
       its response and while write 262 is open. The done number stays at
       or below 261 and ``m_axi_bready`` low for 200 cycles while the error
       waits, and every other write lands.
   * - ``shared_read_ids``
     - client 3 keeps up to 400 short reads open on 256 tags taken in turn,
       client 2 up to 128 with a tag each and client 0 up to 16 on 4 tags,
       at 480 to 520 cycles with data reordered across IDs. Every beat is
       checked against the oldest open read of its tag, and 320 and 128
       reads must be open together.
   * - ``read_beat_error``
     - client 7 reads WQE ranges of page 13 on one ID, as a flush does, beside
       short reads of client 3 on random pages. Each beat of client 7 must
       flag ``m_rd_beat_err`` exactly when it holds line 2 or 3 of eight,
       and ``m_rd_err`` from the first such beat to the end of its read.
   * - ``write_window``
     - one-beat writes at 480 cycles, then at 1,200 cycles. The rate and the
       peak of writes in flight are printed. The first phase must reach
       0.99 writes per cycle with more than 256 in flight, and the second
       must fill the window to exactly 1,024.
   * - ``overlap_order``
     - eight pairs of writes that share bytes, as placed by the responder
       (client 1), the requester (client 2), the response ring (client 4)
       and across clients 1 and 2, inline and from the ring. The memory
       answers the first write of each pair after 1,200 cycles and every
       other write after 40. When the done number passes the second write,
       every byte of the second write must hold its own data.

The rates below were measured by ``make test T=dma_`` (the ``dma_random``
rows for the streams, the ``dma_write_window`` rows for the window).

.. list-table::
   :header-rows: 1

   * - stream
     - 512-bit build
     - 1,024-bit build
   * - 4 KB reads, one client
     - 1.000 beats per cycle
     - 1.000 beats per cycle
   * - 4 KB ring writes, aligned
     - 1.000 beats per cycle
     - 1.000 beats per cycle
   * - one-beat inline writes
     - 1.000 beats per cycle
     - 1.000 beats per cycle
   * - one-beat writes, 480-cycle write latency
     - 1.000 writes per cycle, at most 492 in flight
     - 1.000 writes per cycle, at most 492 in flight
   * - one-beat writes, 1,200-cycle write latency
     - 0.835 writes per cycle, 1,024 in flight
     - 0.835 writes per cycle, 1,024 in flight
