Interface specification
=======================

Bassano-RDMA is a RoCEv2 reliable-connection transport engine. It reads work
from rings in host memory, sends and receives RoCEv2 frames through a MAC
stream pair, and writes data and completions back to host memory. This page
specifies everything you can see at its ports: the signals, the registers, the
host-memory structures, the frames on the wire and the outcome of requests
that meet on one resource. The values of every constant named here are in
``rtl/bsr_defs.vh`` and, for software, in ``sw/bsr_regs.h``.

Builds
------

One source produces two builds. The build sets the MAC stream width and the
host data width together.

.. list-table::
   :header-rows: 1

   * - Build
     - File list
     - ``DATA_W``
     - MAC rate at 480 MHz
     - Host rate each way
   * - 200G
     - ``rtl/bsr_200g.f``
     - 512
     - 245.8 Gb/s
     - 245.8 Gb/s
   * - 400G
     - ``rtl/bsr_400g.f`` (defines ``BSR_BUILD_400G``)
     - 1,024
     - 491.5 Gb/s
     - 491.5 Gb/s

The host data bus widens with the MAC in the 400G build because a 512-bit read
channel at 480 MHz carries only 245.8 Gb/s, and 95% of 400 Gb/s of RDMA Write
payload needs about 373 Gb/s of host reads.

Ports
-----

``KEEP_W`` is ``DATA_W/8``. Every port is synchronous to ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 480 MHz.
   * - ``rst``
     - in
     - 1
     - Synchronous reset, active high.
   * - ``tick``
     - in
     - 1
     - One-cycle pulse every 1.024 us. Advances the timers and rate state.
   * - ``m_axi_aw*``
     - out
     - 
     - ``awid`` (8), ``awaddr`` (64), ``awlen`` (8), ``awsize`` (3, always
       log2 of ``KEEP_W``), ``awburst`` (2, INCR), ``awvalid``; ``awready`` in.
   * - ``m_axi_w*``
     - out
     - 
     - ``wdata`` (``DATA_W``), ``wstrb`` (``KEEP_W``), ``wlast``,
       ``wvalid``; ``wready`` in. Write data follows AW order.
   * - ``m_axi_b*``
     - in
     - 
     - ``bid`` (8), ``bresp`` (2), ``bvalid``; ``bready`` out.
   * - ``m_axi_ar*``
     - out
     - 
     - ``arid`` (8), ``araddr`` (64), ``arlen`` (8), ``arsize`` (3),
       ``arburst`` (2, INCR), ``arvalid``; ``arready`` in.
   * - ``m_axi_r*``
     - in
     - 
     - ``rid`` (8), ``rdata`` (``DATA_W``), ``rresp`` (2), ``rlast``,
       ``rvalid``; ``rready`` out.
   * - ``s_axil_aw*``
     - in
     - 
     - ``awaddr`` (16), ``awprot`` (3, ignored), ``awvalid``; ``awready``
       out.
   * - ``s_axil_w*``
     - in
     - 
     - ``wdata`` (32), ``wstrb`` (4), ``wvalid``; ``wready`` out.
   * - ``s_axil_b*``
     - out
     - 
     - ``bresp`` (2), ``bvalid``; ``bready`` in.
   * - ``s_axil_ar*``
     - in
     - 
     - ``araddr`` (16), ``arprot`` (3, ignored), ``arvalid``; ``arready``
       out.
   * - ``s_axil_r*``
     - out
     - 
     - ``rdata`` (32), ``rresp`` (2), ``rvalid``; ``rready`` in.
   * - ``s_axis_rx_*``
     - in
     - 
     - ``tdata`` (``DATA_W``), ``tkeep`` (``KEEP_W``), ``tlast``,
       ``tuser`` (1), ``tvalid``; ``tready`` out.
   * - ``m_axis_tx_*``
     - out
     - 
     - ``tdata`` (``DATA_W``), ``tkeep`` (``KEEP_W``), ``tlast``,
       ``tvalid``; ``tready`` in.

Host memory port
~~~~~~~~~~~~~~~~

The AXI4 master addresses host memory with 64-bit byte addresses. The byte at
address ``A`` travels in lane ``A mod KEEP_W`` of the data bus, and host memory
is little-endian. Every beat is a full bus width (``awsize`` and ``arsize`` are
log2 of ``KEEP_W``), unused lanes of a write have their strobes low, and no
burst crosses a 4 KB boundary. The engine accepts every R and B beat it has
asked for (``rready`` stays high from the second cycle after reset, and so
does ``bready`` until a write error is returned: while that error waits to be
recorded, ``bready`` is low and further B beats wait).
SLVERR and DECERR are both treated as errors of the access that got them.

Reads and writes both share IDs, and the engine relies on the AXI ordering
rule: the interconnect may return read data and write responses of
different IDs in any order, and read data of different IDs interleaved, but
must return the read data of one ID in AR order and the B responses of one
ID in AW order.

.. list-table::
   :header-rows: 1

   * - channel
     - ID use
     - outstanding
   * - write
     - AWID is address bits 19 to 12, the 4 KB page number modulo 256
     - up to 1,024 writes, any number of them on one ID
   * - read
     - ARID is the read's tag plus an offset fixed per read client, modulo 256
     - up to 4 reads per ID and 1,024 in all

An interconnect that keeps fewer IDs apart may return responses in a stricter
order than this, which the engine accepts.

A write is taken to be in host memory when its B response returns, and the
interconnect must make writes of one AWID visible in AW order. Because no
burst crosses a 4 KB boundary, two host writes that share a byte lie in one
page and carry the same AWID. The engine relies on this for every pair of
overlapping writes, for example two placement writes of one QP into the same
buffer, or a response-ring entry and its rewrite. AXI gives no order between
writes of different pages, nor between a read and a write. Where the engine
needs such an order (a CQE after the data it reports, or a responder Read
after an earlier Write of its QP), it waits for the B response of the earlier
write before it issues the later access.

Register port
~~~~~~~~~~~~~

The AXI4-Lite slave has a 16-bit byte address and 32-bit registers. Address
and write data may arrive in either order. The block takes one write and one
read per cycle when you do not backpressure its responses. A doorbell, table
or command write is accepted once the unit it goes to has room for it. An SQ
doorbell passes through the context cache, so a burst of doorbells to QPs
whose contexts are not cached is accepted at the rate the contexts are
fetched. An access to an
unmapped address completes with SLVERR, and a write that is refused (for
example a command while one is busy) completes with SLVERR and has no effect.
Byte strobes apply to storage registers. A doorbell, command or table commit
uses the whole word whatever the strobes, and MSI-X words are written whole.
A write to a read-only register is ignored and answered OKAY. A read of a
``DB_*`` register or of ``TBL_COMMIT`` returns zero with OKAY. Reads and
writes in flight at the same time are not ordered with each other.

MAC stream ports
~~~~~~~~~~~~~~~~

Frame byte 0, the first byte of the destination MAC address, is in
``tdata[7:0]`` of the first beat. ``tkeep`` is all ones on every beat except
the last, where it is contiguous from lane 0. Frames carry no FCS, preamble or
inter-frame gap; the MAC adds them on transmit and checks the FCS on receive.
On receive, ``tuser`` asserted with ``tlast`` marks a frame whose FCS failed,
and the engine drops and counts it. ``s_axis_rx_tready`` is high whenever
``rst`` is low. A frame that finds no room in the receive buffer is dropped and
counted, never backpressured. On transmit, a frame once started is sent with no
gap in ``tvalid``.

Reset
-----

``rst`` resets the whole block, because it has one clock domain. The block
registers ``rst`` once for each unit, so the units leave reset one cycle after
``rst`` falls. While ``rst`` is asserted, and in the first cycle after it
falls, every ``valid`` and ``ready`` output is low, so no port accepts or
offers a transfer. The one exception is ``s_axis_rx_tready``, which is high
from the first cycle after ``rst`` falls because the MAC cannot be held off.
Reset clears every table's valid state, every counter and
register to the reset values given below, drops every cached context without
writing it back, and abandons outstanding AXI transactions. The host
interconnect must be reset with the engine, because responses to abandoned
transactions would otherwise arrive with IDs that the engine reuses. Likewise
the MAC's transmit side must be reset with the engine, or must discard a
frame cut short by ``rst``: ``m_axis_tx_tvalid`` falls in the first cycle of
``rst``, in the middle of a frame if one is being sent, and that frame has no
``tlast``.

After reset, firmware writes the configuration registers, rewrites in host
memory the contexts of the QPs it wants (the engine's view of them was lost),
loads the tables and only then rings doorbells. The first cycle after ``rst``
falls already accepts frames. Register accesses are accepted from the second
cycle, so an access that you present in the first cycle waits one cycle for
its ready. The context cache clears its marks of failed writebacks in the
first 1,024 cycles after reset, and a context fill waits until then, so a
``LOAD`` issued in that time completes later than usual.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x42535201
     - Block identifier.
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - Major version in bits 31:16, minor in 15:0.
   * - 0x0008
     - ``BUILD``
     - RO
     - 200 or 400
     - Build in Gb/s.
   * - 0x000C
     - ``CONTROL``
     - RW
     - 0
     - Bit 0 enables the scheduler. While it is clear, doorbells are recorded
       but no QP is granted transmission. SQ doorbells wait in the
       scheduler, so the flush CQEs of the WQEs that they post to a QP in
       ERR are written only once the scheduler is enabled.
   * - 0x0010
     - ``STATUS``
     - RO
     - 0
     - Bit 0 mirrors the enable bit, bit 1 is set while a QP command is
       busy, bit 2 while a table write has not been taken by its unit.
   * - 0x0020, 0x0024
     - ``CTX_BASE_LO``, ``_HI``
     - RW
     - 0
     - Host address of the QP context table. QP ``n`` sits at base plus
       ``n*256``. Must be 256-byte aligned.
   * - 0x0028, 0x002C
     - ``RESP_BASE_LO``, ``_HI``
     - RW
     - 0
     - Host address of the responder's response rings (2,048 bytes per
       QP). Must be 2,048-byte aligned.
   * - 0x0030
     - ``REC_CAP``
     - RW
     - 64
     - Most unacknowledged WQEs one QP may have in flight (1 to 8,192).
   * - 0x0034
     - ``QUANTUM``
     - RW
     - 16,384
     - Bytes granted to a QP per scheduler turn, times its weight. Sixteen
       QPs send at once, packet by packet in turn. A turn ends when its
       bytes are spent or when every WQE posted so far has been sent, WQEs
       whose doorbell arrives during the turn included. So while sixteen or
       fewer QPs have work, every QP gets an equal share of the line
       whatever its weight, apart from the gaps between its turns.
       With more, a QP whose posted WQEs run out during its turns gets a
       share set by its posting and not by its weight. When every QP has at
       least its grant posted as its turn begins, a higher weight gets a
       larger share.
   * - 0x0038
     - ``ACK_COALESCE``
     - RW
     - 4
     - Requests a responder may accept before an ACK is due without AckReq.
   * - 0x003C
     - ``ENTROPY_SEED``
     - RW
     - 0
     - Seed of the UDP source port of QPs whose context leaves
       ``UDP_SPORT`` zero (section Frames on the wire). It is read when a
       context is filled, so write it before you create such QPs.
   * - 0x0080
     - ``CMD_QPN``
     - RW
     - 0
     - QPN a command acts on.
   * - 0x0084
     - ``CMD_ARG``
     - RW
     - 0
     - Command argument: the new state for MODIFY, the key for
       INVALIDATE_KEY.
   * - 0x0088
     - ``CMD_OP``
     - RW
     - 0
     - Writing an opcode starts the command (table below). A read returns
       the opcode of the last command started.
   * - 0x008C
     - ``CMD_STATUS``
     - RO
     - 0
     - Bit 0 busy, bit 1 done, bit 2 error. Done and error hold the
       outcome of the last command until the next command starts.
   * - 0x0100
     - ``DB_SQ``
     - WO
     - 
     - Send queue doorbell: QPN in bits 15:0, producer index in 31:16.
   * - 0x0104
     - ``DB_RQ``
     - WO
     - 
     - Receive queue doorbell: QPN in bits 15:0, producer index in 31:16.
   * - 0x0108
     - ``DB_SRQ``
     - WO
     - 
     - Shared receive queue doorbell: SRQN in bits 9:0, producer index in
       31:16.
   * - 0x010C
     - ``DB_CQ``
     - WO
     - 
     - CQ doorbell: CQN in bits 11:0, arm in bits 15:14 (0 leave as is,
       1 arm for the next completion, 2 arm for the next solicited
       completion), consumer index in 31:16.
   * - 0x0110
     - ``DB_EQ``
     - WO
     - 
     - EQ doorbell: EQN in bits 5:0, arm in bits 15:14 (1 arms the EQ),
       consumer index in 31:16.
   * - 0x0200
     - ``TBL_SELECT``
     - RW
     - 0
     - Table for the next indirect write: 0 memory regions, 1 CQs, 2 EQs,
       3 SRQs, 4 MSI-X vectors.
   * - 0x0204
     - ``TBL_INDEX``
     - RW
     - 0
     - Entry index.
   * - 0x0208
     - ``TBL_COMMIT``
     - WO
     - 
     - Any write copies the eight data words into the selected entry.
   * - 0x020C
     - ``TBL_STATUS``
     - RO
     - 0
     - Bit 0 busy.
   * - 0x0220 to 0x023C
     - ``TBL_DATA0`` to ``7``
     - RW
     - 0
     - Entry contents, bits 31:0 in ``TBL_DATA0``.
   * - 0x0300 to 0x033C
     - ``CC_PARAM0`` to ``15``
     - RW
     - 0
     - Congestion parameters (see Congestion control).
   * - 0x0400 to 0x0484
     - ``STAT0`` to ``33``
     - RO
     - 0
     - Statistics counters (table below), 32 bits and wrapping. A read
       clears nothing, and any write clears the counter.
   * - 0x0600, 0x0604
     - ``FWRX_BASE_LO``, ``_HI``
     - RW
     - 0
     - Host address of the firmware receive ring (section Firmware frame
       rings).
   * - 0x0608
     - ``FWRX_LOG``
     - RW
     - 0
     - Bits 4:0, log2 of the receive ring's slots, 0 to 15.
   * - 0x060C
     - ``FWRX_PROD``
     - RO
     - 0
     - Bits 15:0, receive producer index, advanced by the engine.
   * - 0x0610
     - ``FWRX_CONS``
     - RW
     - 0
     - Bits 15:0, receive consumer index, written by firmware.
   * - 0x0620, 0x0624
     - ``FWTX_BASE_LO``, ``_HI``
     - RW
     - 0
     - Host address of the firmware transmit ring.
   * - 0x0628
     - ``FWTX_LOG``
     - RW
     - 0
     - Bits 4:0, log2 of the transmit ring's entries, 0 to 15.
   * - 0x062C
     - ``FWTX_PROD``
     - RW
     - 0
     - Bits 15:0, transmit producer index, written by firmware.
   * - 0x0630
     - ``FWTX_CONS``
     - RO
     - 0
     - Bits 15:0, transmit consumer index, advanced by the engine.
   * - 0x1000 to 0x13FF
     - ``MSIX``
     - RW
     - 0
     - 64 MSI-X entries of 16 bytes: address low, address high, data, and
       vector control (bit 0 masks the vector, set by reset). Address and
       data are not reset, so write them before you unmask a vector.
   * - 0x1400, 0x1404
     - ``MSIX_PBA_LO``, ``_HI``
     - RO
     - 0
     - MSI-X Pending Bit Array, one bit per vector: vector ``v`` in bit
       ``v`` of ``_LO`` below 32 and in bit ``v-32`` of ``_HI`` from 32.
       A message that is due while its vector is masked is not sent and
       sets the vector's pending bit instead. When you clear the mask bit
       of a vector whose pending bit is set, the message is sent once, with
       the address and data that the entry holds at that time, and the bit
       clears when the message is issued.

QP commands
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Op
     - Name
     - Effect
   * - 1
     - ``LOAD``
     - Fetch the QP's context into the cache. A QP that is cached in a state
       other than RESET is left as it is. A copy cached in RESET is dropped
       without a writeback and the context is fetched again, so LOAD always
       ends with the context that host memory holds.
   * - 2
     - ``INVALIDATE``
     - Write the QP's context back to host memory if it is cached and drop
       it. Waits until no work of the QP holds the entry.
   * - 3
     - ``MODIFY``
     - Set the QP state to ``CMD_ARG[2:0]``. A move to ERR from another
       state flushes the QP as ``ERROR`` does. So does a move to RESET from
       a state other than ERR and RESET, and the flush CQEs of that QP are
       written while it is in RESET.
   * - 4
     - ``ERROR``
     - Move the QP to ERR and flush its queues (see QP errors and flush).
       Done is reported when the state is set, before the flush CQEs are
       written. A QP already in ERR is left as it is.
   * - 5
     - ``INVALIDATE_KEY``
     - Invalidate the memory key in ``CMD_ARG``. Done is reported only once no
       access through that key is in flight and no translation of it is
       cached, so its pages may then be reused.

To change a QP's configuration fields, invalidate it, write the context in
host memory, and issue LOAD or let the next packet or doorbell fetch it.
Because LOAD drops a copy in RESET without writing it back, you must issue
``INVALIDATE`` after ``MODIFY`` to RESET and before you write the context,
or the engine state of that copy is lost.

Statistics counters
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Index
     - Name
     - Counts
   * - 0
     - ``RX_FRAMES``
     - Frames received from the MAC, good or bad, counted at their last beat.
   * - 1
     - ``RX_BAD_FCS``
     - Frames dropped because ``tuser`` was set on their last beat.
   * - 2
     - ``RX_BAD_ICRC``
     - RoCE frames dropped because the ICRC did not match.
   * - 3
     - ``RX_NO_ROOM``
     - Frames dropped because the receive buffer or firmware ring was full.
   * - 4
     - ``RX_FW``
     - Frames passed to the firmware receive ring.
   * - 5
     - ``RX_RUNT``
     - Frames too short for their headers.
   * - 6
     - ``TX_FRAMES``
     - Frames sent to the MAC, counted at their last beat. Equals the sum of
       ``TX_REQ``, ``TX_RSP``, ``TX_FW`` and ``CNP_TX``.
   * - 7
     - ``TX_REQ``
     - Request packets sent, retransmissions included.
   * - 8
     - ``TX_RSP``
     - Responses (ACK, NAK, read response, atomic ACK) sent.
   * - 9
     - ``TX_FW``
     - Firmware frames sent.
   * - 10
     - ``RX_REQ``
     - Request packets from the network handed to the responder after their
       context lookup.
   * - 11
     - ``RX_RSP``
     - Response packets from the network handed to requester completion
       after their context lookup.
   * - 12
     - ``RX_DUP``
     - Duplicate requests received.
   * - 13
     - ``RX_OOS``
     - Out-of-sequence requests dropped.
   * - 14 to 16
     - ``NAK_SEQ_TX``, ``RNR_TX``, ``NAK_ERR_TX``
     - NAKs sent, by kind.
   * - 17, 18
     - ``NAK_RX``, ``RNR_RX``
     - NAKs received.
   * - 19, 20
     - ``RETRANSMIT``, ``TIMEOUT``
     - Rewinds and transport timeouts.
   * - 21 to 23
     - ``CQE``, ``EQE``, ``MSIX``
     - Completion writes. ``CQE`` counts CQEs, also when several share one
       host write. ``EQE`` and ``MSIX`` count their writes.
   * - 24, 25
     - ``CTX_MISS``, ``CTX_EVICT``
     - Context cache misses and evictions.
   * - 26, 27
     - ``CNP_TX``, ``CNP_RX``
     - CNP frames sent, and CNPs received (see Congestion statistics).
   * - 28
     - ``DMA_ERR``
     - Host accesses that returned SLVERR or DECERR.
   * - 29
     - ``QP_ERR``
     - QPs that the engine moves to ERR. An ``ERROR`` command is not
       counted.
   * - 30
     - ``RX_DROP_QP``
     - Packets dropped because their QP was in RESET, INIT or ERR.
   * - 31
     - ``WAIT_REFUSED``
     - Cache items refused for lack of a wait entry or a park place,
       including GRANTs sent back to the scheduler.
   * - 32
     - ``RX_CE``
     - RC packets received with the ECN field CE, whether or not ``NP_EN``
       is set.
   * - 33
     - ``CE_DROP``
     - CE marks dropped because the eight places in which marks wait for
       the context cache to take them were full.

Indirect tables
---------------

You load memory regions, CQs, EQs and SRQs by writing the eight
``TBL_DATA`` words, then ``TBL_SELECT`` and ``TBL_INDEX``, then
``TBL_COMMIT``. A commit to an index past the table's size completes with
SLVERR and changes nothing. The entry is a 256-bit word, bit ``32*k`` in bit 0 of
``TBL_DATA``\ ``k``. Clearing an entry's valid bit removes it.

Memory region (table 0, 4,096 entries)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Meaning
   * - 63:0
     - ``VA``
     - Start of the region in the owner's virtual address space.
   * - 127:64
     - ``LEN``
     - Length in bytes.
   * - 191:128
     - ``BASE``
     - For a contiguous region, the host address of ``VA``. For a paged
       region, the host address of its page list.
   * - 215:192
     - ``PD``
     - Protection domain.
   * - 223:216
     - ``TAG``
     - Key tag; must equal bits 7:0 of every key that names the region.
   * - 227:224
     - ``ACCESS``
     - Bit 0 local write, 1 remote read, 2 remote write, 3 remote atomic.
       Local read is always allowed.
   * - 228
     - ``VALID``
     - 
   * - 229
     - ``PAGED``
     - The region is described by a page list.
   * - 236:232
     - ``PAGE_SHIFT``
     - log2 of the page size, 12 to 21.

A key is ``{12'b0, index[11:0], tag[7:0]}``. An access with key ``K``,
protection domain ``P``, right ``R`` and range ``[A, A+L)`` is allowed when the
entry ``K[19:8]`` is valid, ``K[31:20]`` is zero, the tag matches, the PD
equals ``P``, ``R`` is granted, and ``VA <= A`` and ``A+L <= VA+LEN``. A
zero-length access needs no key and is always allowed.

A page list is an array of 64-bit host page addresses. Byte ``A`` of a paged
region is at ``list[(A - (VA & ~(page-1))) >> PAGE_SHIFT] + (A & (page-1))``,
so the first page may start part way in. Page addresses must be aligned to
the page size, and the page list to 8 bytes.

Completion queue (table 1, 4,096 entries)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 63:0 ring base (32-byte aligned), 68:64 log2 of the number of entries
(at most 15), 77:72 EQN, 80 valid, 81 EQ reporting enabled.

Event queue (table 2, 64 entries)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 63:0 ring base (16-byte aligned), 68:64 log2 of the number of entries,
77:72 MSI-X vector, 80 valid, 81 MSI-X enabled.

Shared receive queue (table 3, 1,024 entries)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bits 63:0 ring base (32-byte entries), 68:64 log2 of the number of entries,
103:80 PD, 127:112 limit (zero disables the limit event), 128 valid. Writing
the entry sets the SRQ's producer and consumer indices to zero, so you post
its WQEs after the write.

A nonzero limit arms the SRQ limit event. The WQEs left in the SRQ are the
producer index of the latest ``DB_SRQ`` less the WQEs that the responder has
bound. Each time the responder binds a WQE of the SRQ to a message, it
compares the WQEs left after that bind with the limit. When fewer are left
than the limit, an EQE of type 4 (source SRQN) is written to EQ 0 and the
limit is cleared, which disarms the SRQ. For example, with a limit of 8 and
12 WQEs posted, the fifth bind leaves 7 and raises the event. A doorbell or
a table write never raises the event, and a doorbell does not rearm it. You
rearm the SRQ by writing its entry again with a nonzero limit. If that limit
is above the number of WQEs you then post, the first bind raises the event.

The event follows the rules of the other EQ 0 events. If EQ 0 is not valid
or is in error, the event is dropped. If EQ 0 is full, the event is dropped
and EQ 0 enters error. In both cases the SRQ stays disarmed until you write
its entry again. The engine holds at most two limit events on their way to
EQ 0. A bind that finds both places taken leaves the SRQ armed, and the next
bind of the SRQ raises the event instead.

Host memory structures
----------------------

QP context
~~~~~~~~~~

Each QP has a 256-byte context at ``CTX_BASE + QPN*256``. Bytes 0 to 95 hold
configuration that the engine only reads. Bytes 96 to 255 hold state that the
engine writes back when it evicts the QP. Multi-byte integers are
little-endian. MAC and IP addresses are stored in network order, the first
byte on the wire at the lowest address. An IPv4 address is stored in its
IPv4-mapped IPv6 form (``::ffff:a.b.c.d``), so it takes the last four bytes
of its field.

.. list-table::
   :header-rows: 1
   :widths: 10 8 22 60

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0
     - 6
     - ``DMAC``
     - Destination MAC address.
   * - 6
     - 6
     - ``SMAC``
     - Source MAC address.
   * - 12
     - 2
     - ``VLAN``
     - VLAN tag control (PCP, DEI, VID), used when the VLAN flag is set.
   * - 14
     - 1
     - ``NETFLAGS``
     - Bit 0 insert a VLAN tag, bit 1 IPv6.
   * - 15
     - 1
     - ``TCLASS``
     - Traffic class; bits 7:2 become the DSCP. The ECN bits are always sent
       as ECT(0).
   * - 16
     - 1
     - ``HOPLIMIT``
     - IPv4 TTL or IPv6 hop limit.
   * - 17
     - 3
     - ``FLOWLABEL``
     - IPv6 flow label, bits 19:0.
   * - 20
     - 2
     - ``UDP_SPORT``
     - UDP source port (the flow's entropy). Zero asks the engine to derive
       the port (section Frames on the wire).
   * - 24
     - 16
     - ``SIP``
     - Source IP address.
   * - 40
     - 16
     - ``DIP``
     - Destination IP address.
   * - 56
     - 3
     - ``REMOTE_QPN``
     - Peer QPN.
   * - 59
     - 1
     - ``PMTU``
     - Path MTU code: 1 = 256, 2 = 512, 3 = 1,024, 4 = 2,048, 5 = 4,096 bytes.
   * - 60
     - 3
     - ``PD``
     - Protection domain.
   * - 63
     - 1
     - ``ACCESS``
     - Remote rights the QP grants: bit 1 read, 2 write, 3 atomic.
   * - 64
     - 8
     - ``SQ_BASE``
     - Host address of the send queue ring (64-byte entries), 4 KB
       aligned.
   * - 72
     - 1
     - ``SQ_LOG``
     - log2 of the number of SQ entries (1 to 15).
   * - 73
     - 1
     - ``RQ_LOG``
     - log2 of the number of RQ entries (1 to 15).
   * - 74
     - 2
     - ``SRQN``
     - Shared receive queue number, used when the SRQ flag is set.
   * - 76
     - 1
     - ``QPFLAGS``
     - Bit 0 receive from the SRQ instead of the RQ.
   * - 77
     - 1
     - ``RETRY``
     - Bits 2:0 retry count, bits 5:3 RNR retry count (7 means unlimited).
   * - 78
     - 1
     - ``MIN_RNR``
     - RNR timer code sent in this QP's RNR NAKs.
   * - 79
     - 1
     - ``ACK_TIMEOUT``
     - Local ACK timeout exponent: 4.096 us times 2 to this power. 0
       disables the ACK timer.
   * - 80
     - 8
     - ``RQ_BASE``
     - Host address of the receive queue ring (32-byte entries), 4 KB
       aligned.
   * - 88
     - 2
     - ``SEND_CQN``
     - CQ for send completions.
   * - 90
     - 2
     - ``RECV_CQN``
     - CQ for receive completions.
   * - 92
     - 1
     - ``MAX_ORD``
     - Reads and atomics this QP may have outstanding as requester (1 to 16).
   * - 93
     - 1
     - ``MAX_IRD``
     - Reads and atomics it accepts as responder (1 to 16).
   * - 94
     - 1
     - ``WEIGHT``
     - Scheduler weight (0 is treated as 1), which multiplies the QP's
       grant (``QUANTUM``).
   * - 96
     - 1
     - ``STATE``
     - QP state: 0 RESET, 1 INIT, 2 RTR, 3 RTS, 4 SQD, 5 SQE, 6 ERR.
   * - 100
     - 28
     - completion state
     - Bytes 100 to 102 hold the send start PSN. Written back by the engine.
   * - 128
     - 32
     - transmit state
     - Bytes 128 to 130 hold the send start PSN. Written back by the engine.
   * - 160
     - 48
     - receive state
     - Bytes 160 to 162 hold the expected receive PSN. Written back by the
       engine.
   * - 208
     - 24
     - response state
     - Written back by the engine.
   * - 232
     - 24
     - congestion state
     - Written back by the engine.

To create a QP, write the configuration bytes, set ``STATE``, write the send
start PSN at bytes 100 and 128 and the expected receive PSN at byte 160, and
zero every other byte from 96 to 255. The engine treats that as a QP with no
history: SSN and MSN zero, empty rings, no outstanding work. The first WQE
posted has SSN 1 and SQ index 0. A QP in RESET, INIT or ERR drops every
received packet. A QP in RTR receives but does not send. A QP in RTS does
both. Ring no SQ doorbell before the QP is in RTS.

Response ring
~~~~~~~~~~~~~

The responder writes every Read and Atomic of a QP to a ring of 16 entries of
64 bytes at ``RESP_BASE + QPN*2048``. Bytes 1,024 to 2,047 of each QP's area
are reserved for the responder and are not written. You must zero a QP's
ring before the QP receives its first request, and you must not write it
while the QP can receive. The entries are written in turn, one per new Read
or Atomic, starting at the entry that the QP's previous request left (the
response slice's ``RING_IDX``, which also carries the lap bit). A request is
written when it is admitted, before its first response is prepared, and an
Atomic rewrites bytes 0 to 15 with its original value after its result and
before its Atomic Acknowledge is sent. Every entry of an earlier request is
in host memory before a duplicate is looked up. At most 32 entry writes are
outstanding at once, and a further Read or Atomic waits for the oldest of
them to complete, so when write responses come back more slowly than read
data the responder starts at most 32 Reads and Atomics per write latency.

.. list-table::
   :header-rows: 1
   :widths: 10 8 22 60

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0
     - 3
     - ``FIRST_PSN``
     - PSN of the request.
   * - 3
     - 1
     - ``FLAGS``
     - Bit 0 valid, bit 1 Atomic, bit 2 original value present, bit 3
       position saved (zero), bit 4 lap of the ring index, bits 5 to 7 zero.
   * - 4
     - 3
     - ``LAST_PSN``
     - PSN of the last response (``FIRST_PSN`` for an Atomic).
   * - 7
     - 1
     - ``OPCODE``
     - Request opcode.
   * - 8
     - 8
     - ``ORIG``
     - Original value at the Atomic's address, zero until it has executed.
   * - 16
     - 8
     - ``VA``
     - Virtual address of the request.
   * - 24
     - 4
     - ``RKEY``
     - R_Key of the request.
   * - 28
     - 4
     - ``LENGTH``
     - DMA length of a Read, zero for an Atomic.
   * - 32
     - 8
     - ``SWAP``
     - Swap or add data of an Atomic.
   * - 40
     - 8
     - ``COMPARE``
     - Compare data of an Atomic.
   * - 48
     - 3
     - ``MSN``
     - MSN that the request carried at admission.
   * - 51
     - 13
     - reserved
     - Written as zero.

Multi-byte fields are little-endian.

Send queue WQE
~~~~~~~~~~~~~~

64 bytes. The SQ holds ``2^SQ_LOG`` entries and the doorbell's producer index
counts modulo 2^16; entry ``i`` sits at ``SQ_BASE + (i mod 2^SQ_LOG)*64``.

.. list-table::
   :header-rows: 1
   :widths: 10 8 18 64

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0
     - 1
     - ``OPCODE``
     - 0 Send, 1 Send with Immediate, 2 RDMA Write, 3 RDMA Write with
       Immediate, 4 RDMA Read, 5 Compare-and-Swap, 6 Fetch-and-Add.
   * - 1
     - 1
     - ``FLAGS``
     - Bit 0 signaled (a successful completion writes a CQE), bit 1
       solicited event, bit 2 fence (wait for earlier Reads and Atomics).
   * - 4
     - 4
     - ``IMM``
     - Immediate data, sent most significant byte first.
   * - 8
     - 8
     - ``WR_ID``
     - Returned in the CQE.
   * - 16
     - 8
     - ``LADDR``
     - Local virtual address of the data (Read and Atomic: where the result
       is placed).
   * - 24
     - 4
     - ``LKEY``
     - Local key.
   * - 28
     - 4
     - ``LEN``
     - Length in bytes (up to 2^31). Atomics use 8.
   * - 32
     - 8
     - ``RADDR``
     - Remote virtual address (Write, Read, Atomic).
   * - 40
     - 4
     - ``RKEY``
     - Remote key.
   * - 48
     - 8
     - ``SWAP``
     - Swap value (Compare-and-Swap) or addend (Fetch-and-Add).
   * - 56
     - 8
     - ``COMPARE``
     - Compare value.

Receive WQE
~~~~~~~~~~~

32 bytes, in an RQ at ``RQ_BASE`` or an SRQ: ``WR_ID`` (bytes 0 to 7),
``LADDR`` (8 to 15), ``LKEY`` (16 to 19), ``LEN`` (20 to 23). One scatter
entry per WQE.

Completion queue entry
~~~~~~~~~~~~~~~~~~~~~~

32 bytes. CQ ``c`` with ``2^LOG`` entries writes entry ``p`` at
``BASE + (p mod 2^LOG)*32``, where ``p`` is its producer count. The owner bit
is the complement of bit ``LOG`` of ``p``, so it reads 1 on the first pass of
a ring that software zeroed, 0 on the second, and so on. Software polls the
owner bit and returns entries with the CQ doorbell.

The engine may write several CQEs of one CQ in one host write. Such a write
covers consecutive entries that lie in one host data beat, which is 64 bytes
(two entries) in the 200G build and 128 bytes (up to four entries) in the 400G
build. CQEs that are ready at the same time are merged at once. While the host
write queue is deep, the engine also holds a CQE back for the next entry of its
CQ, as described in Completion writes under load. Each CQE is still written
only after the data it reports. A CQE that raises a completion event is the
last entry of its write, and its EQE is written after that write. CQEs written
together can become visible in any order, so you must poll entries in producer
order.

.. list-table::
   :header-rows: 1
   :widths: 10 8 18 64

   * - Byte
     - Size
     - Field
     - Meaning
   * - 0
     - 8
     - ``WR_ID``
     - From the WQE.
   * - 8
     - 4
     - ``BYTE_LEN``
     - Bytes received (receive completions) or the WQE's length.
   * - 12
     - 4
     - ``IMM``
     - Immediate data, valid when flag bit 0 is set.
   * - 16
     - 3
     - ``QPN``
     - Local QP.
   * - 20
     - 1
     - ``OPCODE``
     - 0 Send, 1 RDMA Write, 2 RDMA Read, 3 Compare-and-Swap,
       4 Fetch-and-Add, 128 Receive, 129 Receive of an RDMA Write with
       Immediate.
   * - 21
     - 1
     - ``STATUS``
     - 0 success, 1 local length error, 2 local QP operation error, 4 local
       protection error, 5 flushed, 7 bad response, 8 local access error,
       9 remote invalid request, 10 remote access error, 11 remote operation
       error, 12 retry count exceeded, 13 RNR retry count exceeded, 19 fatal,
       21 general error.
   * - 22
     - 1
     - ``FLAGS``
     - Bit 0 immediate valid, bit 1 solicited.
   * - 24
     - 2
     - ``WQE_IDX``
     - SQ or RQ index of the WQE.
   * - 31
     - 1
     - ``OWNER``
     - Bit 0 is the owner bit.

Event queue entry
~~~~~~~~~~~~~~~~~

16 bytes: type in byte 0 (0 completion, 1 QP fatal error, 2 CQ error, 3 SRQ
last WQE reached, 4 SRQ limit, 5 context write-back error, 6 EQ error), source number
(CQN, QPN or SRQN) in bytes 4 to 6, owner bit in bit 0 of byte 15, following
the same rule as CQEs.

Frames on the wire
------------------

Frames follow the RoCEv2 annex and the InfiniBand base transport headers as
scapy's RoCE layers and tshark's InfiniBand dissector implement them.
Requests and responses use the RC opcodes 0x00 to 0x14, and CNPs opcode 0x81.
The engine sends:

- Ethernet II with the context's MAC addresses, and an 802.1Q tag when the
  VLAN flag is set.
- IPv4 (DF set, TTL from the hop limit, correct header checksum) or IPv6 (flow
  label and hop limit from the context). The DSCP comes from the traffic class
  and the ECN field is ECT(0) (10b) in every RoCE frame, CNPs included.
- UDP to port 4791 from the QP's source port, checksum zero over IPv4
  and IPv6 alike, as the RoCEv2 annex allows because the ICRC covers the
  packet.
- BTH with P_Key 0xFFFF, TVer 0, the pad count that makes the payload a
  multiple of four bytes, AckReq on the last packet of every request message,
  and SE on the last packet of a solicited Send.
- The extension headers that the opcode carries, payload, pad and the ICRC.
- Padding to the 60-byte minimum frame after the ICRC.

The QP's source port is the context's ``UDP_SPORT`` when that field is not
zero. Otherwise the engine derives it when the context is filled, from
``ENTROPY_SEED``, the local QPN and the context's ``REMOTE_QPN``:

1. Form eight bytes, first byte first: ``ENTROPY_SEED`` in two bytes, the
   local QPN in three bytes and ``REMOTE_QPN`` in three bytes, each most
   significant byte first.
2. Compute CRC-16 over them with polynomial 0x1021, initial value 0xFFFF,
   bits taken most significant first, no reflection and no final XOR
   (CRC-16/CCITT-FALSE).
3. The port is 0xC000 OR the low 14 bits of the CRC, a value from 49152 to
   65535.

Every packet of the QP carries that port: requests, retransmissions,
responses, ACKs, NAKs and CNPs. The port stays fixed while the connection
lives, as long as ``ENTROPY_SEED`` does not change, because a fill of an
evicted context derives the same value again.

A received RoCE frame is accepted only when its FCS and ICRC are good and its
IP and UDP headers are consistent with its length. Frames that are not RoCEv2,
and RoCEv2 frames for QP 0 or QP 1, go whole to the firmware receive ring.

Firmware frame rings
~~~~~~~~~~~~~~~~~~~~

Two rings in host memory carry the frames that firmware receives and sends.
Their indices are free-running 16-bit counters, and an index selects the
entry at the index modulo the ring's size.

The receive ring at ``FWRX_BASE`` has ``2^FWRX_LOG`` slots of 2,048 bytes.
The engine writes each frame for firmware into the slot at ``FWRX_PROD``
and then advances ``FWRX_PROD``, once the slot's writes are in host memory.
You read the slots below ``FWRX_PROD`` and then write ``FWRX_CONS`` to
return them. A frame that arrives while ``FWRX_PROD - FWRX_CONS`` equals the
ring's size, or that is longer than 1,984 bytes, is dropped and counted in
``RX_NO_ROOM``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Slot bytes
     - Content
   * - 0 to 1
     - Frame length in bytes, little-endian.
   * - 2 to 3
     - Flags. Bit 0 is set for a RoCEv2 frame to QP 0 or QP 1.
   * - 64 to 2,047
     - The frame without FCS, up to 1,984 bytes.

The transmit ring at ``FWTX_BASE`` has ``2^FWTX_LOG`` entries of 16 bytes.
You write entries and then advance ``FWTX_PROD``. The engine sends the frame
of each entry from ``FWTX_CONS`` up and advances ``FWTX_CONS`` once the frame
has been read from host memory, so you may reuse the entry and the frame's
buffer from then on. An entry with length 0, a length above 2,048 or a read
error is skipped. The engine sends the frame as it is, padded to 60 bytes,
with no ICRC added, so a RoCEv2 frame must carry its own. Firmware frames
have the lowest priority on the transmit port.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Entry bytes
     - Content
   * - 0 to 7
     - Host address of the frame, little-endian.
   * - 8 to 9
     - Frame length in bytes without FCS, 1 to 2,048.
   * - 10 to 11
     - Flags, none defined. Write zero.
   * - 12 to 15
     - Reserved.

Congestion control
------------------

The engine is both ends of DCQCN. As the notification point it answers
CE-marked packets with CNPs to the sending QP. As the reaction point it cuts
a QP's rate when a CNP arrives, lets it recover with elapsed ticks and sent
bytes, and holds the QP back in the scheduler after each burst until the
rate allows the next one. Every figure below is an integer, and every shift
and comparison is exact, so a testbench can compute the expected rates and
waits from the register values.

Ticks and rates
~~~~~~~~~~~~~~~

The tick counter is 16 bits wide, cleared by reset and advanced by every
``tick`` pulse. Tick differences are taken modulo 2^16. A rate is in bytes
per tick as an unsigned 16.8 fixed-point number, so 256 is one byte per tick
(about 2 Mb/s). The line rate is 6,553,600 (``0x0064_0000``, 25,600 bytes
per tick) in the 200G build and 13,107,200 (``0x00C8_0000``) in the 400G
build.

Parameters
~~~~~~~~~~

Word *n* is ``CC_PARAM``\ *n* at 0x0300 + 4\ *n*. All words reset to zero,
which turns both ends off. Change a word only while no CNP arrives and no
QP is sending, because a CNP or a query that is in flight may see the old
and the new value mixed.

.. list-table::
   :header-rows: 1
   :widths: 8 10 18 64

   * - Word
     - Bits
     - Name
     - Meaning
   * - 0
     - 0
     - ``RP_EN``
     - Reaction point on: CNPs cut rates and QPs are paced.
   * - 0
     - 1
     - ``NP_EN``
     - Notification point on: CE marks produce CNPs.
   * - 1
     - 15:0
     - ``CNP_INTERVAL``
     - Least number of ticks between two CNPs to one QP.
   * - 2
     - 23:0
     - ``LINE_RATE``
     - Line rate. Must be nonzero while ``RP_EN`` is set.
   * - 3
     - 23:0
     - ``MIN_RATE``
     - Lowest rate a cut can reach.
   * - 4
     - 3:0
     - ``GAIN``
     - Alpha gain g = 2^-``GAIN``.
   * - 5
     - 3:0
     - ``ALPHA_LOG``
     - Alpha halves every 2^``ALPHA_LOG`` ticks.
   * - 6
     - 3:0
     - ``PERIOD_LOG``
     - One timer step every 2^``PERIOD_LOG`` ticks.
   * - 7
     - 4:0
     - ``BYTE_LOG``
     - One byte step every 2^``BYTE_LOG`` bytes sent.
   * - 8
     - 23:0
     - ``AI``
     - Target increase per step past fast recovery.
   * - 9
     - 23:0
     - ``HAI``
     - Further target increase per hyper-increase step.
   * - 10
     - 7:0
     - ``FAST_STEPS``
     - Number of fast-recovery steps.
   * - 11
     - 23:0
     - ``BUCKET``
     - Token bucket depth in bytes.
   * - 12 to 15
     - 
     - 
     - Reserved, write zero.

The usual DCQCN settings are about 49 for ``CNP_INTERVAL`` (50 us), 6 for
``PERIOD_LOG`` (65 us), 23 for ``BYTE_LOG`` (8 MiB), 164 for ``AI`` (5 Mb/s),
1,638 for ``HAI`` (50 Mb/s) and 5 for ``FAST_STEPS``.

Notification point
~~~~~~~~~~~~~~~~~~

A received RoCE packet is a CE mark when ``NP_EN`` is set, its IP ECN field
is CE (11b), its frame passed the FCS and ICRC checks, its opcode is an RC
request or response (0x00 to 0x14, 0x16, 0x17) and its destination QPN is
below 65,536. The mark takes the tick ``t`` at which the packet's headers
have been parsed, a few cycles after its last beat. Marks wait in eight
places until the context cache takes them, and a mark that arrives while the
eight are full is dropped, because CNPs are advisory. Once taken, a mark of a
QP whose context is not cached waits for the fill in the cache's wait entries
like any other item, so marks of many uncached QPs all send their CNPs.

A mark sends a CNP when the QP is in RTR, RTS, SQD or SQE and either no CNP
has been sent for the QP since its context was created, or
``(t - last) mod 2^16 >= CNP_INTERVAL``, where ``last`` is the mark tick of
the previous CNP. Marks of one QP are decided in the order they arrived.

The CNP is addressed from the QP's context exactly as the QP's own requests
are (MAC and IP addresses, VLAN, traffic class, hop limit, flow label and
the QP's UDP source port). Its BTH has opcode 0x81, SE, M and PadCnt zero,
TVer 0, P_Key 0xFFFF, FECN 0, BECN 1, the destination QP from the context's
remote QPN, AckReq 0 and PSN 0. Sixteen zero bytes follow the BTH, then the
ICRC. scapy decodes the frame as ``BTH / CNPPadding``. tshark 4.4 decodes
the BTH, shows opcode 129 as unknown and BECN as 0x40 in the byte it calls
reserved, shows the sixteen bytes and the ICRC as vendor-specific data, and
reports neither a malformed packet nor an expert error.

Reaction point
~~~~~~~~~~~~~~

Each QP keeps its congestion state in bytes 232 to 255 of its context. A
QP created with those bytes zero is at line rate with alpha one. The state
holds the values right after the last cut: ``rc0`` (rate), ``rt0``
(target), ``alpha_cut``, ``t_cut`` (tick), and the bytes ``B`` sent since.

A CNP and a rate query are each evaluated at the tick ``t`` at which the
engine takes them. Let ``e = (t - t_cut) mod 2^16``, and let ``B`` include
the burst of the query being evaluated (saturating at 2^32 - 1). Then

* timer steps ``T = min(e >> PERIOD_LOG, 255)``,
* byte steps ``C = min(B >> BYTE_LOG, 255)``,
* ``n = T + C``, ``p = max(n - FAST_STEPS, 0)`` and
  ``h = max(min(T, C) - FAST_STEPS, 0)``,
* ``alpha = alpha_cut >> min(e >> ALPHA_LOG, 16)``, or 65,535 (one) before
  the first cut,
* ``target = rt0 + AI*p + HAI*h``,
* ``rate = min(target - ((rt0 - rc0) >> min(n, 31)), LINE_RATE)``, or
  ``LINE_RATE`` while the QP is not rate limited.

The rate thus closes half its gap to the target with every step (fast
recovery), the target grows by ``AI`` per step past ``FAST_STEPS``
(additive increase), and by ``HAI`` more per step once both the timer and
the byte steps are past it (hyper increase). Alpha is 16 bits, 65,535
standing for one.

A CNP for a QP that is not in ERR, with ``RP_EN`` set, cuts the rate with
the ``rate`` and ``alpha`` above:

* ``rc0 = max(rate - ((rate * alpha) >> 17), MIN_RATE, 1)``,
* ``rt0 = max(rate, rc0)``,
* ``alpha_cut = alpha + ((65,535 - alpha) >> GAIN)``,
* ``t_cut = t``, ``B = 0``, the token bucket is emptied to zero, and the QP
  becomes rate limited.

A rate-limited QP whose rate has climbed back to ``LINE_RATE`` stops being
rate limited at its next query, and is not paced until the next cut.

Pacing
~~~~~~

While ``RP_EN`` is set, the requester queries the rate at the end of each
session (one scheduler grant) that sent at least one packet. The burst is
the sum over the session's packets of the payload length plus 64 bytes. The
query is evaluated at tick ``t`` as above, and then

* a QP that is not rate limited, or whose rate is ``LINE_RATE``, gets wait
  0,
* otherwise ``credit = min(tokens + ((t - t_q) mod 2^16) * rate >> 8,
  BUCKET)``, ``tokens = max(credit - burst, -(2^24 - 1))`` and ``t_q = t``,
  where ``tokens`` and ``t_q`` are the bucket and the tick of the previous
  query (``t_cut`` after a cut),
* the deficit is ``D = max(-tokens, 0)`` bytes. Let ``Rp`` be the rate
  with every bit more than eight places below its leading one cleared. The
  wait ``W`` lies between ``ceil(256*D/Rp)`` and that value plus one, is
  never below ``ceil(256*D/rate)``, and is at most 65,535.

The session end of a QP that is not rate limited when its query is taken
goes to the scheduler at once, without waiting for the query's result. A
session end that waits for its result does not hold up the session ends of
other QPs.

A session that ends with work left (its quantum spent, or a doorbell seen
meanwhile) and a nonzero wait is not granted again before tick
``t + min(W, 32,767)``. It is granted at that tick, or later when other QPs
are ahead of it, and it does not hold up any other QP meanwhile. A doorbell
for a QP that waits does not end its wait. Waits longer than 32,767 ticks
(33.5 ms) are shortened to that, because the pacing calendar compares
ticks over half the counter range.

The long-term rate of a busy QP equals its rate only while the credit is not
capped, so ``BUCKET`` must hold a whole burst plus what the QP earns from its
resume tick to its next query (its grant, WQE fetch and payload reads). With
a smaller bucket the QP runs below its rate, because the credit beyond
``BUCKET`` is lost at every query.

A wait of zero returns the QP to the scheduler at once, as without pacing.
So does a session that ends with the send queue empty, which leaves the QP
idle until its next doorbell, and a session that ends blocked, which waits
for its credit as usual. Their deficit stays in the token bucket and
lengthens the next wait. At most 4,096 QPs wait at a time. A QP that is
paced while 4,096 others wait returns to the scheduler at once.

Congestion statistics
~~~~~~~~~~~~~~~~~~~~~

``CNP_TX`` counts CNP frames when their last beat leaves on
``m_axis_tx``. ``CNP_RX`` counts received CNPs (opcode 0x81 that passed the
frame checks and addressed a QP below 65,536) when their context lookup
completes, whether or not they cut the rate. ``RX_CE`` counts every CE mark
that the congestion unit sees, and ``CE_DROP`` the marks that arrived while its
eight places were full and sent no CNP.

Completion and ordering rules
-----------------------------

Requester
~~~~~~~~~

WQEs of one SQ start and complete in posting order. The engine assigns SSNs in
posting order from 1 and retires WQEs exactly as the InfiniBand rules for the
SQ logic's use of the MSN require (InfiniBand Architecture, the chapter "SQ
Logic Can Use MSN to Complete WQEs"). An ACK retires WQEs up to the first
outstanding RDMA Read or Atomic, or up to the SSN matching the MSN, whichever
comes first. The engine applies this as a test of the oldest WQE that has not
completed, repeated until it fails. The oldest WQE completes when all of these
hold:

* its SSN is at most the newest MSN received (modulo 2^24),
* its last request PSN is below the oldest unacknowledged PSN, so every
  response up to that PSN has arrived,
* for a Read or Atomic, every byte of read data, or the original value, has
  been written to host memory and the write has an OKAY response.

The newest MSN comes from the AETH of any ACK, NAK, read response First, Last
or Only, or Atomic Acknowledge that passes the checks below. An ACK with PSN
``p``, and the read response or Atomic Acknowledge with PSN ``p``, move the
oldest unacknowledged PSN to ``p + 1``. A NAK with PSN ``p`` moves it to
``p``. When the last write of a Read or Atomic completes, retirement resumes
past it under the newest MSN and PSN, so an ACK that arrived during the write
still retires the WQEs behind it. In the worked example of that chapter, the
first read response (PSN 3, MSN 4) retires SSNs 1 and 2, the last read
response (PSN 5, MSN 4) retires the Read once its data is written, and the ACK
of PSN 6 retires SSN 4.

A signaled WQE that completes successfully writes a CQE to the QP's send CQ.
Every WQE that completes with an error writes one, signaled or not. A CQE is
written only once the data it reports is in host memory. A Read or Atomic
counts against ``MAX_ORD`` from its first transmission until it completes or
is flushed.

Read responses and Atomic Acknowledges
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take a Read with first request PSN ``f``, length ``L``, local address ``A`` and
local key ``K`` on a QP with path MTU ``P`` bytes. Its response with PSN ``p``
carries the bytes from offset ``(p - f) * P``, which are written to
``A + (p - f) * P``. Before the write, the range is checked with key ``K``,
the QP's PD and the local write right, under the access rule of the memory
region table. An Atomic's Acknowledge writes its 8-byte original value to
``A`` as a little-endian 64-bit integer, under the same check. ``A`` of an
Atomic must be a multiple of 8. A zero-length Read writes nothing.

The engine expects the responses of the oldest Read or Atomic that still waits
for one in PSN order, and it handles every response as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Response
     - Outcome
   * - PSN below the oldest unacknowledged PSN, or at or above the PSN of the
       next request to be sent
     - Dropped without effect. This covers duplicates and PSNs beyond what
       was sent.
   * - Read response or Atomic Acknowledge while no Read or Atomic waits for
       a response, or below the expected response PSN
     - Dropped without effect.
   * - Read response or Atomic Acknowledge at the expected PSN with the
       opcode that fits
     - Placed and acknowledged as above. The opcode fits when it is Only for
       a one-packet Read, First at ``f``, Middle between the first and last
       PSN and Last at the last PSN of a longer Read, and Atomic Acknowledge
       for an Atomic. After a restart inside a Read at ``p``, First (or Only
       when ``p`` is the last PSN) also fits at ``p``, because the new
       request begins there.
   * - Read response or Atomic Acknowledge at the expected PSN with an opcode
       that does not fit
     - The MSN of its AETH, when it has one, is taken first. The Read or
       Atomic completes with status 7 (bad response) and the QP moves to ERR.
   * - Read response whose payload is not ``P`` bytes (First and Middle) or
       not the remaining ``L - (p - f) * P`` bytes (Last and Only)
     - The MSN of its AETH, when it has one, is taken first. The Read
       completes with status 7 and the QP moves to ERR.
   * - ACK at or above the expected response PSN, or any other response
       above it
     - Implied NAK. Transmission restarts at the expected response PSN, as
       for a NAK-sequence there. The MSN of its AETH is taken, so the WQEs
       below the expected response PSN retire at once.
   * - NAK with code 1 or 4 (invalid request), 2 (remote access) or 3
       (remote operation)
     - The NAK acknowledges the requests below its PSN. The oldest WQE that
       then does not meet the retirement rules completes with status 9, 10
       or 11, and the QP moves to ERR.
   * - NAK with a reserved code, or an AETH with a reserved syndrome class
     - As above with status 7. A reserved class acknowledges nothing.

A placement whose check fails (key, PD, right, bounds or translation), or an
Atomic whose ``A`` is not a multiple of 8, completes the Read or Atomic with
status 4 (local protection error), and a
placement write that gets SLVERR or DECERR completes it with status 2 (local
QP operation error). Either moves the QP to ERR, and the data of that
response is not written.

When the QP moves to ERR, the WQEs ahead of the failing one that meet the
retirement rules complete successfully, the failing WQE completes with its
error status, and every later WQE in flight completes with status 5
(flushed), in posting order. For a placement error or a bad read response
the failing WQE is the Read or Atomic of that response, and WQEs ahead of it
that do not meet the retirement rules are flushed. The WQEs not yet sent are flushed from the SQ
ring after them.

A Read or Atomic ahead of the failing WQE that meets the first two retirement
rules when the error is found, with every response received, does not fail for
want of its data. Its CQE, status 0, is written once its data is in host
memory, and the CQEs of the failing WQE and of the later WQEs follow it. A NAK
whose PSN lies past a Read or Atomic does not count as its response. If the
placement of such a Read or Atomic fails after the error, it completes as a
WQE that does not meet the retirement rules, with the error status, or with
status 5 when it lies ahead of a failed payload read.

Retransmission
~~~~~~~~~~~~~~

A NAK-sequence with PSN ``p`` acknowledges every request below ``p`` and
restarts transmission at ``p``. An implied NAK restarts at the expected
response PSN, a transport timeout at the oldest unacknowledged PSN, and the
end of an RNR wait at the RNR NAK's PSN. A restart inside a Send or Write
resends from the packet at ``p``. A restart inside a Read sends a new Read
request with PSN ``p`` for the remaining bytes, with RETH address
``RADDR + (p - f) * P`` and length ``L - (p - f) * P``, and its responses
carry PSNs from ``p``. Every request after the restart point is sent again,
even if it was already acknowledged.

Each gap costs one restart. After a restart at ``p`` where ``p`` is the
expected response PSN of a Read or Atomic, responses above ``p`` are dropped
without counting until a response at ``p`` arrives or the timer fires. After a
restart inside a Send or Write, any response at or above ``p`` acknowledges as
usual. A NAK-sequence at ``p`` does not restart again. A timeout, a
NAK-sequence that restarts and an implied NAK each use one retry, and forward
progress of the oldest unacknowledged PSN restores the QP's retry count. When
none is left, the oldest WQE that does not meet the retirement rules completes
with status 12 (retry count exceeded). An RNR NAK waits for the RNR timer and
uses one RNR retry (7 means unlimited), and when none is left that WQE
completes with status 13.

After a NAK-sequence or an implied NAK, the first resent packet leaves within
150 cycles plus one host read latency. A transport timeout takes effect when
the timer's expiry reaches the QP's context. The timer finds the expiry at
most one tick after the deadline, but it hands expiries to the context cache
only from about 270 cycles after a tick, one per cycle. The expiry therefore
reaches the cache at most one tick plus 270 cycles after the deadline, plus a
cycle for each expiry handed over ahead of it. When the context is cached,
the timeout takes effect a few cycles later. When it is not, the expiry waits
for a fill of the context. A fill takes one host read latency plus 70 cycles
once one of the eight ways of the QP's cache set is free, and up to one host
write response latency more while four evicted contexts are still being
written back. A way stays taken while a fill into it is pending and while any
item of its QP is in the engine. So when a set has more fills pending than
ways, they go in groups of eight, and each further group takes one more fill
plus 250 cycles. Every fill of the set counts in these groups, including
those for the packets and ACKs of its other QPs and for the rewinds and
grants of its QPs that resend. From the moment the timeout takes effect, the
first resent packet leaves within the same 150 cycles plus one host read
latency. Add one fill, counted in the groups, for each of the QP's rewind
and grant that finds its context evicted by another fill of the set. Every
cycle in which the MAC holds ``m_axis_tx_tready`` low adds a cycle to each of
these figures, and so does every frame of another QP that is queued for
transmit ahead of the resent packet.

A QP has at most ``MAX_ORD`` RDMA Reads and Atomics outstanding. One is
outstanding from its request's first transmission until its WQE completes,
with success or with an error, or is flushed. A ``MAX_ORD`` of 0 is treated
as 1. When the next WQE to start is a Read or Atomic and ``MAX_ORD`` of them
are outstanding, the engine sends nothing more for that QP until one
completes. The limit applies only to the start of a new WQE. The remaining
packets of a message already started, and every retransmission, are sent
whatever the count.

A WQE with the fence flag is not started until every earlier Read and Atomic
of its QP has completed. No packet of it is sent before the response that
completes the last of them has been received. The fence does not hold back a
retransmission of earlier WQEs.

A Read that the engine restarts inside its range, after a PSN sequence NAK,
an implied NAK or a timeout that names a PSN inside the Read's response
range, is sent again as a new Read request for the bytes that remain. If the
restart PSN is ``p`` and the original request had PSN ``q``, the new request
has PSN ``p``, a RETH with virtual address ``RADDR + (p - q) * PMTU``, the
same R_Key and DMA length ``LEN - (p - q) * PMTU``, and its responses take
the PSNs from ``p`` to the original Read's last response PSN. A restart at
``q`` resends the original request unchanged. A restarted Read is not counted
again against ``MAX_ORD``.

Responder
~~~~~~~~~

Each receive WQE is consumed exactly once, at the first packet of the Send
that uses it, whatever is retransmitted. A receive completion is written after
the last packet's data is in host memory. The responder may coalesce ACKs: an
ACK is sent when a request carries AckReq or after ``ACK_COALESCE`` requests
without one, unless a later Read or Atomic of the QP is admitted first, in
which case that Read's first response or the Atomic Acknowledge acknowledges
the request and no ACK of its own is sent. An ACK is sent only once the
placement writes of every request it acknowledges are in host memory. NAKs
wait for the same writes. A duplicate request is acknowledged again and never
placed again.

The responder reads posted receive WQEs ahead of the Sends that use them. A
posted WQE can be read from host memory more than once before it is consumed,
for example after the QP's context was written back or after an idle QP gave
its prefetched WQEs back while other QPs waited for room. You must therefore
leave a posted receive WQE unchanged until its completion. A Send whose WQE is
posted is never refused for lack of room on chip: it waits for the read, and
an RNR NAK is sent only when the RQ or SRQ is empty.

Responses of one QP leave in PSN order. A Read or Atomic is answered after
every earlier request of the QP has been answered, and the ACK or NAK of any
later request leaves after the Read's last response or the Atomic
Acknowledge. Later Sends and Writes are still placed, and the MSN still
advances, while a Read waits for its data. Between QPs the order is free,
and Reads of different QPs interleave packet by packet.

An RDMA Read of length ``L`` is answered with ``max(1, ceil(L/PMTU))``
responses whose PSNs count up from the request's PSN: Read Response Only for
one packet, otherwise First, Middle and Last. Every response but the last
carries exactly PMTU bytes. The First, Last and Only responses carry an AETH
with syndrome ACK (credit field 31) and an MSN that is at least the MSN of the
Read itself, which counts the Read as one message, and at most the QP's MSN
when the response is sent. It counts later Sends and Writes only once their
data is in host memory. The data of each response
is read from host memory after every placement write of an earlier request of
the QP has completed.

A Compare-and-Swap or Fetch-and-Add reads the 8 bytes at its address after
every earlier write of the QP has completed, and writes the new value (a
Compare-and-Swap whose compare data differs writes nothing). It is answered
with an Atomic Acknowledge carrying the original value and an AETH with the
MSN that counts the Atomic. Each Atomic executes exactly once.

A QP accepts at most ``MAX_IRD`` Reads and Atomics that have not been
answered in full. Duplicates do not count. A Read or Atomic stops counting
once its last response or its Atomic Acknowledge has been queued for
transmission, so a request that arrives while that response is being sent
may be counted either way, and one that you send after receiving it is never
refused for this limit.

A duplicate Read is answered from its own PSN with its own RETH when an entry
of the QP's response ring holds its PSN, so a retransmitted Read that starts
inside an earlier Read's range gets exactly the responses from that PSN on. A
duplicate Atomic is answered with an Atomic Acknowledge carrying the original
value from the entry whose first PSN equals its PSN, and it is not executed
again. A duplicate that matches no entry is dropped without a response. An
entry can be overwritten by the sixteenth new Read or Atomic after it, so a
duplicate is answered only while fewer than 16 new requests of the QP follow
its original when it is looked up. A requester that keeps at most
``MAX_IRD`` Reads and Atomics outstanding never sends more.

Responder Read and Atomic errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every error below is sent as a NAK at the PSN given, after every response of
an earlier PSN, and moves the responder QP to ERR. Syndromes are the
InfiniBand NAK codes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Fault
     - NAK
     - PSN
   * - R_Key invalid, PD mismatch, or range outside the region
     - remote access
     - the request's
   * - QP without the remote read or remote atomic right
     - remote access
     - the request's
   * - Atomic address not 8-byte aligned
     - invalid request
     - the request's
   * - Read or Atomic beyond ``MAX_IRD``
     - invalid request
     - the request's
   * - host read error on Read data
     - remote operation
     - the response whose data failed; earlier responses have been sent and
       no later one is
   * - host read or write error on an Atomic
     - remote operation
     - the request's; no Atomic Acknowledge is sent

Host access errors
~~~~~~~~~~~~~~~~~~

An AXI response of SLVERR or DECERR counts in ``DMA_ERR`` and has the
following outcome.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Outcome
   * - Requester payload read
     - The WQE completes with status 2 (local QP operation error), the
       packet that needed the data is not sent, and the QP moves to ERR.
   * - Requester read or atomic placement write
     - The Read or Atomic completes with status 2 and the QP moves to ERR.
   * - Responder placement write
     - The ACK or NAK that covers the request becomes a NAK with remote
       operation error, so the requester completes the WQE with status 11
       and moves to ERR. At the responder, the receive WQE bound to the
       message completes with status 2 and the QP moves to ERR. An RDMA
       Write without Immediate has no receive WQE, and its QP moves to ERR
       all the same.
   * - Responder Read data or Atomic read
     - As in the table of responder Read and Atomic errors.
   * - Response-ring entry write of a Read or Atomic
     - The responder QP moves to ERR. Responses already queued are sent. A
       later duplicate never matches the entry that the failed write left.
   * - CQE write
     - The CQ enters error, every CQE of the write is lost, and one EQE of
       type 2 (CQ error) is written to EQ 0. The QPs that the CQEs belonged
       to are not moved to ERR.
   * - EQE write
     - The EQ enters error and an EQE of type 6 (EQ error) is written to
       EQ 0. When EQ 0 itself failed, the event is dropped.
   * - Flush WQE read
     - Each WQE whose data returned with the error completes with status 5
       in its place in the order, with ``WR_ID`` and ``BYTE_LEN`` zero.
       ``OPCODE`` is zero for an SQ WQE and 128 for a receive WQE.
   * - Context fill
     - The QP moves to ERR without a flush and an EQE of type 5 is written
       to EQ 0 (see QP errors and flush).
   * - Context writeback
     - The QP is marked, and its next fill moves it to ERR as a failed fill
       does, with an EQE of type 5. The mark ends with that fill or with a
       reset. Any number of QPs can be marked at once.

QP errors and flush
~~~~~~~~~~~~~~~~~~~

A QP moves to ERR when the requester completes a WQE with an error status,
when the responder meets a fatal fault, when its context fill fails, and when
firmware issues ``ERROR`` or ``MODIFY`` to state 6. Each of these moves
except the failed fill flushes the QP as described below. Each error that the
requester or the responder reports counts in ``QP_ERR`` and writes an EQE of
type 1 (QP fatal error, source QPN) to EQ 0. A failed or marked context fill
is not counted and writes its EQE of type 5 instead, and a firmware command
neither counts nor writes an EQE.

A QP in ERR sends no request packet and answers no received packet. After a
flush, each of its WQEs still completes, as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - WQEs
     - Completion, in this order
   * - SQ WQEs acknowledged before the error
     - As usual: a CQE only for signaled WQEs, status 0.
   * - The SQ WQE that failed
     - A CQE with its error status, signaled or not.
   * - Every later SQ WQE up to the producer index, sent or not
     - A CQE with status 5 (flushed), signaled or not, in posting order.
   * - SQ WQEs posted by doorbells while the QP is in ERR
     - A CQE with status 5, in posting order, after all of the above.
   * - The receive WQE bound to a message in progress, from the RQ or an
       SRQ
     - A CQE with status 5 and ``OPCODE`` 128 on the receive CQ, ahead of
       every other receive flush CQE of the QP. A WQE that a responder fault
       has already completed gets no second CQE.
   * - Receive WQEs of the RQ not yet consumed, and those posted while the
       QP is in ERR
     - A CQE with status 5 and ``OPCODE`` 128 on the receive CQ, in posting
       order, after every receive CQE written before the error.
   * - Receive WQEs of an SRQ not bound to the QP
     - None. The SRQ is left alone, and an EQE of type 3 (SRQ last WQE
       reached, source QPN) is written to EQ 0 once no receive of the QP
       holds an SRQ WQE, that is after the CQE of the bound WQE if there is
       one.

A flush CQE carries ``WR_ID``, ``WQE_IDX`` and ``QPN`` as a normal
completion of the same WQE would. For an SQ WQE, ``OPCODE`` follows the
WQE's opcode and ``BYTE_LEN`` is the WQE's ``LEN``. For a receive WQE,
``BYTE_LEN`` is zero, because no data was received. ``IMM`` and ``FLAGS``
are zero. An RQ doorbell of a QP in ERR flushes the WQEs it posts. The
receive flush of the WQEs posted before the error, and the SRQ event, happen
once, at the first move to ERR after the context was written. Firmware may
rely on the CQE order only within one queue. SQ and RQ flush CQEs of one QP
may interleave when both go to the same CQ.

A fill that fails, or that finds the QP marked by a failed writeback, moves
the QP to ERR without a flush. The context that such a fill reads is stale or
unknown, so the engine cannot tell which WQEs have completed. From that fill
until you create the QP again, no CQE is written for any SQ or receive WQE of
the QP, whether it was posted before the fill or after it, and no EQE of type
3 is written for the QP. The EQE of type 5 tells you that the QP's
outstanding WQEs will not be completed by the engine. To reuse the QPN, start
at step 3 of Destroying and recreating a QP.

When the move to ERR comes from firmware or from a responder fault, a Read or
Atomic counts as acknowledged once all of its responses have arrived. Its
CQE, status 0, is written after its data is in host memory, and the CQEs of
the SQ WQEs behind it follow. If the placement of such a response fails after
the move, that Read or Atomic and every later SQ WQE complete with status 5,
and no EQE is written for the failure.

Responder faults
~~~~~~~~~~~~~~~~

A fatal fault at the responder sends one NAK, completes the receive WQE bound
to the message if there is one, and moves the responder QP to ERR.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Fault
     - NAK (requester status)
     - Receive CQE status
     - Responder QP
   * - Opcode sequence or packet size
     - invalid request (9)
     - 9 if a Send is bound
     - ERR
   * - Send longer than the receive WQE
     - invalid request (9)
     - 1
     - ERR
   * - Send into a WQE whose key check fails
     - remote operation (11)
     - 4
     - ERR
   * - Receive WQE read or placement write fails
     - remote operation (11)
     - 2, none for an RDMA Write without Immediate
     - ERR
   * - RDMA Write whose length differs from its RETH DMA length
     - invalid request (9)
     - 9 if a Write with Immediate has bound a WQE
     - ERR
   * - Write, Read or Atomic key, PD, bounds or right
     - remote access (10)
     - none
     - ERR
   * - Misaligned Atomic
     - invalid request (9)
     - none
     - ERR

Full queues
~~~~~~~~~~~

A CQ is full when its producer index less its consumer index equals its
size. A CQE that finds its CQ full is dropped, the CQ enters error, and an
EQE of type 2 (source CQN) is written to the CQ's own EQ. Every later CQE for
a CQ in error is dropped without a count, and the QPs that complete to it are
not moved to ERR. An EQ is full by the
same rule. The event that finds it full is dropped, the EQ enters error, and
no event reports it, because it could only be reported on an EQ. A CQ or EQ
leaves error only when you write its table entry again.

Completion writes under load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CQE waits for the writes of the data it reports, an EQE waits for the write
of its CQE, and an MSI-X message waits for the write of its EQE. Each of these
waits in a queue of the engine, so a full host write window does not hold back
the units that report completions:

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Waiting item
     - Entries
     - Order
   * - completion requests of the requester
     - 516
     - arrival
   * - completion requests of the responder, with receive flush ranges
     - 516
     - arrival
   * - completion events behind their CQE writes
     - 512
     - arrival
   * - MSI-X messages behind their EQE writes
     - 512
     - arrival

A request waits only behind earlier requests of its own source. The SQ and RQ
flush engines report WQEs that wait for no write, and they keep queues of four.

The engine pairs CQEs of one CQ over time while the host write queue is deep.
It takes the queue level as the number of host writes issued and not yet
completed, which is the next write number less the completed write number of
the host port, counted over all the engine's writes. Pairing is on while the
level is at least 128 writes. The threshold is fixed, and the engine compares
the level two cycles after the write numbers change.

While pairing is on, a CQE whose address has bit 5 clear, so it is the first
entry of a 64-byte block, is held in a table that keeps one CQE per CQ. A CQE
is not held when it raises a completion event, when it is the last entry of
its ring, or when the engine's list of 1,024 holds in the order they began is
full (an entry leaves that list only when it reaches the head). The next CQE
of the CQ is the next entry of the ring, at the held address plus 32, and both
are written in one 64-byte write. A held CQE is written alone as soon as one
of these happens:

* the level falls below 128,
* a CQ doorbell of its CQ is taken, with or without arm bits,
* its CQ's table entry is written,
* a later CQE of its CQ is dropped, or a CQE write of its CQ fails,
* it has been held for 2,048 cycles.

The CQ table cannot be read through the register port, so the doorbell, which
reports the entries that software has read, takes the place of a table read.
The longest hold is therefore 2,048 cycles, and the write follows within a few
cycles of the release unless it waits for the host write port.
``cq_pair_200g`` measured 2,053 cycles from the hold to the write with the
port free.

A held CQE was built when it entered the CQ pipeline, so an arm taken after it
applies to the next CQE and not to the held one, which is written without an
event. Pairing never writes a CQE before an earlier CQE of the same CQ, and it
never writes a CQE before the data it reports, because a CQE is built only
after its writes are done. Which CQEs share a write is not part of this
specification. A model of the engine predicts the CQE images, their slots and
their order in each CQ, and a checker must split each host write into its
32-byte entries.

With pairs, a Send Only with a 2-byte payload that completes to a CQ of its own
costs a placement write and half a CQE write. At the 200G build's minimum
frame rate (297.6 Mpps, one frame every 1.613 cycles) that is 0.93 of the host
write address and data channels. A 2-byte payload that straddles a 64-byte line
takes a second write beat, so a stream of such Sends needs 1.55 beats per
cycle, which the 512-bit host port cannot carry. That stream fills the receive
ring, frames are dropped for lack of room, and the requester's go-back-N
retransmission recovers them.

Destroying and recreating a QP
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

To take a QP out of service and reuse its QPN, follow these steps:

1. Issue ``ERROR`` and wait for command done.
2. Poll the send CQ until the CQE of the last posted SQ WQE has arrived, and
   the receive CQ likewise for the last posted receive WQE (for a QP on an
   SRQ, wait for the EQE of type 3 instead).
3. Issue ``MODIFY`` to state 0 (RESET), then ``INVALIDATE``, each waiting
   for command done.
4. Write the new context in host memory as described for creating a QP, and
   issue ``LOAD``.

After step 3 no record, timer, pin, wait entry or queued packet of the old QP
remains, and a packet or timer expiry of the old QP that arrives later is
dropped. A packet dropped this way counts in ``RX_DROP_QP``. If you skip
step 2, the flush CQEs still outstanding may be written after the move to
RESET.

A QP moved to RESET by ``MODIFY`` from a state other than ERR is flushed
as ``ERROR`` would flush it. You get a CQE with status 0 for each signaled
WQE acknowledged before the move, a CQE with status 5 for every other SQ WQE
up to the producer index, receive flush CQEs with status 5, and the EQE of
type 3 for a QP on an SRQ. No EQE of type 1 is written. Wait for these
completions as in step 2 before step 4.

If a packet of the old QPN arrives between ``INVALIDATE`` and step 4, it
fetches the written-back context, which is in RESET, and is dropped. The
``LOAD`` of step 4 then drops that copy and fetches the new context. If you
let a doorbell or packet fetch the new context instead of issuing ``LOAD``,
such a copy can stay cached, so always end the sequence with ``LOAD``.

Completion fields
~~~~~~~~~~~~~~~~~

``WQE_IDX`` is the WQE's 16-bit index counted as the doorbells count it, so
its low ``SQ_LOG`` or ``RQ_LOG`` bits give the ring slot. ``BYTE_LEN`` of a
receive completion is the message length, and for an RDMA Write with
Immediate the Write's length. The solicited flag of a receive CQE is the SE
bit of the message's last packet. The engine sets SE only on the last packet
of a Send whose WQE has the solicited flag.

Requests that meet on one resource
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two QPs on one SRQ receive Sends in the same or adjacent cycles.
     - The SRQ's WQEs are bound in the order the requests reach the responder
       pipeline; each WQE is bound exactly once. Which QP gets which WQE is
       free.
   * - A bind takes an SRQ below its limit while a QP on the SRQ is
       flushed.
     - EQ 0 receives both the SRQ limit EQE (type 4) and the last-WQE EQE
       (type 3), in either order.
   * - Several QPs complete to one CQ.
     - CQEs are written in the order the completion engine accepts them, each
       to its own entry. Between QPs the order is free; within one QP's SQ, or
       one QP's RQ, it is posting order.
   * - A doorbell arrives for a QP that is being flushed or is in ERR.
     - The WQEs it posts complete with flush errors in posting order, except
       on a QP that a context fill error moved to ERR (see QP errors and
       flush).
   * - A QP command arrives while packets of that QP are in flight.
     - The command takes effect between two items of the QP. Items ahead of it
       see the old state and items after it see the new.
   * - Two Atomics to one 8-byte address, from one QP or from several.
     - They execute one after the other in the order their translations
       return, which is PSN order within a QP. The second reads the first
       one's result. Between QPs the order is free.
   * - A Read or Atomic of a QP follows an Atomic of the same QP to the same
       address.
     - It reads the first Atomic's result.
   * - A memory key is invalidated while a Write to it is in progress.
     - Packets processed after the invalidation takes effect are refused with
       a remote access error. The command completes only after every access
       already translated has completed.

Forward progress
----------------

Items flow from the cache's two lanes to the owning units, and several
owners send items back into the local lane (rewinds, credits and advances
from ``bsr_req_comp``, expiries from ``bsr_timer``, completion-engine items
from ``bsr_cq``). Units also pass items to each other directly, such as the
appends from ``bsr_req_tx`` to ``bsr_req_comp`` and the completion requests
from ``bsr_req_comp`` to ``bsr_cq``. Every closed path of full queues through
these is listed below with the rule that breaks it. No loop is broken by a
time-out.

The cache keeps one owner queue per unit. A network item that finds its
owner queue full stalls the network lane, which carries no feedback. A new
local item that finds its owner queue full goes back to its source buffer,
which waits for room in that queue while the other sources go on. A replay
enters the local lane only with a place reserved in its owner queue (see
``doc/design/qpc.rst``, section Owner queues).

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 24

   * - Loop
     - Queues and direct edges on it
     - Rule that breaks it
     - Test that fills it
   * - Transmit loop
     - Owner queue of ``bsr_req_tx`` (a GRANT at its head), the 16
       sessions, the append edge to ``bsr_req_comp``, the feedback of
       ``bsr_req_comp``, its local source buffer, the local lane
     - ``bsr_req_tx`` takes every item and declines a GRANT that finds no
       free session. ``bsr_req_comp`` merges its REWIND, ADVANCE and CREDIT
       items per slot, so it never waits for their room, and an append
       needs no event room
     - ``top_progress_tx_loop_200g``, ``_400g`` (appends held while
       credits and rewinds queue), ``req_tx_grant_decline``, ``_400g``
   * - Local lane behind an owner queue
     - Any owner queue, the local lane's S3, and a feedback source whose
       items the owner needs (the feedback of ``bsr_req_comp`` behind its
       own full queue)
     - Owner wait for new local items, reserved places for replays
     - ``qpc_owner_wait``, ``_400g``, ``top_progress_comp_events_200g``
   * - Feedback through a refusal
     - The feedback of ``bsr_req_comp``, its local source buffer refused
       for want of a wait entry or a park place, the wait entries, whose
       replays need room in the owner queue of ``bsr_req_comp`` and whose
       fills need a way without pins, and the owner queue of
       ``bsr_req_comp``
     - ``bsr_req_comp`` merges its feedback per slot and takes items
       whatever the feedback waiting. A slot with feedback pending or not
       yet decided by the cache keeps a pin, so the feedback finds its QP
       cached and is not refused for want of a wait entry. Feedback of
       operations that hold no pin is still open (``doc/known_issues.rst``)
     - ``top_progress_comp_events_200g``, ``top_progress_comp_refused_200g``;
       ``model/progress.m`` with two park places (``doc/model_check.rst``)
   * - Resend prefetch and pins
     - The descriptor queue of ``bsr_req_tx`` with a pending prefetch at its
       head, the pins of the descriptors behind it, the victim search, the
       GRANTs parked on wait entries, and the scheduler's grant limit
     - The scheduler's grant limit (255) is above every GRANT the cache can
       hold, so the rewound QP is granted, and its GRANT hits the slot that
       the prefetch pins. The cache never refuses a GRANT. A GRANT that finds
       no wait entry or park place is sent back to the scheduler as a
       session end with status more, so no GRANT blocks the scheduler's
       source buffer. An SQ doorbell refused at the head of that buffer
       still can (``doc/known_issues.rst``)
     - ``top_err_evict_timer_200g``, ``_400g``,
       ``top_progress_grant_back_200g``, ``_400g``, ``qpc_cold``
   * - Command step behind the transmit queue
     - The local lane's S3 holding the STOP step of a move to ERR, the owner
       queue of ``bsr_req_tx``, and the session, pin and range FIFOs of
       ``bsr_req_tx``
     - ``bsr_req_tx`` takes every item while those FIFOs have room. The
       scheduler takes session ends, the cache takes pin releases on their
       own arbiter, and the SQ flush engine takes ranges, all without the
       local lane
     - ``qpc_stop``, ``_400g``; ``model/progress.m`` (rule ``STOP_ITEM``)

The scheduler's grant limit was 16, the number of sessions, and was the rule
for the transmit loop before the decline. It is no longer needed for that
loop, and a limit of 16 closed the resend prefetch loop above, because GRANTs
parked on wait entries held it.

