Register block (bsr_csr)
========================

``bsr_csr`` is the engine's AXI4-Lite slave. It holds the configuration
registers, turns doorbell writes into doorbell streams, passes indirect table
writes to the units that own the tables, starts QP commands, and holds the
MSI-X table and the statistics counters. The address is 16 bits and every
register is 32 bits wide.

The unit is split into the modules below.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bsr_csr``
     - write channels, write decode, registers and commands
   * - ``bsr_csr_rd``
     - read channels and read multiplexer
   * - ``bsr_csr_stored``
     - value of a storage register at an address, used once for the write
       merge and once for the read data
   * - ``bsr_csr_out``
     - doorbell and table-write streams
   * - ``bsr_csr_msix``
     - MSI-X table
   * - ``bsr_csr_stats``
     - statistics counters

Register port
-------------

Write address and write data are taken by separate two-entry buffers, so AW
and W may arrive in either order. A write is executed when both are present,
and a read when its address is present. With ``bready`` and ``rready`` high,
a new write and a new read are accepted every cycle. Without backpressure,
the write response is valid three cycles after the later of the AW and W
handshakes, and the read data three cycles after the AR handshake.

Address bits 1:0 are ignored. Write strobes apply to storage registers. A
doorbell, command or table commit uses the whole word whatever the strobes.
MSI-X address and data words are written whole. An access to an address
that is not in the table below gets SLVERR, and a read of it returns zero.
A write to a read-only register is ignored and answered OKAY. Reads and
writes in flight at the same time are not ordered with each other.

Registers
---------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - meaning
   * - 0x0000
     - ID
     - RO
     - 0x42535201
     - block identifier
   * - 0x0004
     - VERSION
     - RO
     - 0x00010000
     - version
   * - 0x0008
     - BUILD
     - RO
     - 200 or 400
     - build (host and MAC data width 512 or 1,024 bits)
   * - 0x000C
     - CONTROL
     - RW
     - 0
     - bit 0 enable (``cfg_enable``)
   * - 0x0010
     - STATUS
     - RO
     - 0
     - bit 0 enable, bit 1 command busy, bit 2 table write busy
   * - 0x0020, 0x0024
     - CTX_BASE_LO, _HI
     - RW
     - 0
     - QP context table base (``cfg_ctx_base``)
   * - 0x0028, 0x002C
     - RESP_BASE_LO, _HI
     - RW
     - 0
     - response ring base (``cfg_resp_base``)
   * - 0x0030
     - REC_CAP
     - RW
     - 64
     - bits 15:0, unacknowledged WQE records per QP
   * - 0x0034
     - QUANTUM
     - RW
     - 16,384
     - bits 23:0, scheduler grant in bytes
   * - 0x0038
     - ACK_COALESCE
     - RW
     - 4
     - bits 7:0, ACK coalescing count
   * - 0x003C
     - ENTROPY_SEED
     - RW
     - 0
     - bits 15:0, UDP source-port entropy seed
   * - 0x0080
     - CMD_QPN
     - RW
     - 0
     - bits 15:0, command QPN
   * - 0x0084
     - CMD_ARG
     - RW
     - 0
     - command argument (new state, or the key to invalidate)
   * - 0x0088
     - CMD_OP
     - RW
     - 0
     - bits 2:0, a write starts the command, a read returns the last one
   * - 0x008C
     - CMD_STATUS
     - RO
     - 0
     - bit 0 busy, bit 1 done, bit 2 error
   * - 0x0100
     - DB_SQ
     - WO
     - 
     - bits 31:16 producer index, bits 15:0 QPN
   * - 0x0104
     - DB_RQ
     - WO
     - 
     - bits 31:16 producer index, bits 15:0 QPN
   * - 0x0108
     - DB_SRQ
     - WO
     - 
     - bits 31:16 producer index, bits 9:0 SRQN
   * - 0x010C
     - DB_CQ
     - WO
     - 
     - bits 31:16 consumer index, bits 15:14 arm, bits 11:0 CQN
   * - 0x0110
     - DB_EQ
     - WO
     - 
     - bits 31:16 consumer index, bits 15:14 arm, bits 5:0 EQN
   * - 0x0200
     - TBL_SELECT
     - RW
     - 0
     - bits 2:0, table (0 MR, 1 CQ, 2 EQ, 3 SRQ, 4 MSI-X)
   * - 0x0204
     - TBL_INDEX
     - RW
     - 0
     - bits 15:0, entry index
   * - 0x0208
     - TBL_COMMIT
     - WO
     - 
     - a write of any value sends the table word
   * - 0x020C
     - TBL_STATUS
     - RO
     - 0
     - bit 0 busy (a table word not yet taken by its unit)
   * - 0x0220 to 0x023C
     - TBL_DATA0 to 7
     - RW
     - 0
     - table word, TBL_DATA\ *n* holds bits 32n+31:32n
   * - 0x0300 to 0x033C
     - CC_PARAM0 to 15
     - RW
     - 0
     - congestion parameters (``cfg_cc_param``, word *n* at bits 32n+31:32n)
   * - 0x0400 to 0x047C
     - STAT0 to 31
     - RO, clear on write
     - 0
     - statistics counter *n*, 32 bits, wrapping
   * - 0x0600, 0x0604
     - FWRX_BASE_LO, _HI
     - RW
     - 0
     - firmware receive ring base
   * - 0x0608
     - FWRX_LOG
     - RW
     - 0
     - bits 4:0, log2 of the firmware receive ring entries
   * - 0x060C
     - FWRX_PROD
     - RO
     - 
     - bits 15:0, receive producer index from ``bsr_rx_parse``
   * - 0x0610
     - FWRX_CONS
     - RW
     - 0
     - bits 15:0, receive consumer index written by firmware
   * - 0x0620, 0x0624
     - FWTX_BASE_LO, _HI
     - RW
     - 0
     - firmware transmit ring base
   * - 0x0628
     - FWTX_LOG
     - RW
     - 0
     - bits 4:0, log2 of the firmware transmit ring entries
   * - 0x062C
     - FWTX_PROD
     - RW
     - 0
     - bits 15:0, transmit producer index written by firmware
   * - 0x0630
     - FWTX_CONS
     - RO
     - 
     - bits 15:0, transmit consumer index from ``bsr_tx_encap``
   * - 0x1000 + 16v
     - MSIX_ADDR_LO *v*
     - RW
     - undefined
     - message address bits 31:0 of vector *v* (0 to 63)
   * - 0x1004 + 16v
     - MSIX_ADDR_HI *v*
     - RW
     - undefined
     - message address bits 63:32
   * - 0x1008 + 16v
     - MSIX_DATA *v*
     - RW
     - undefined
     - message data
   * - 0x100C + 16v
     - MSIX_CTRL *v*
     - RW
     - 1
     - bit 0 mask
   * - 0x1400, 0x1404
     - MSIX_PBA_LO, _HI
     - RO
     - 0
     - pending bits of vectors 0 to 31 and 32 to 63 (``msix_pending``)

Bits not listed read as zero and are ignored on write.

Doorbells
---------

A doorbell write leaves on the stream of its destination as one word.

.. list-table::
   :header-rows: 1

   * - register
     - stream
     - word
   * - DB_SQ
     - ``m_db_sq`` to ``bsr_sched``
     - ``BSR_DB_*``, kind SQ, target QPN, value producer index
   * - DB_RQ
     - ``m_db_rq`` to cache local input 1
     - ``BSR_LI_*``, kind ``BSR_LK_RQ_DB``, QPN, body ``BSR_LB_DB_INDEX``
   * - DB_SRQ
     - ``m_db_srq`` to ``bsr_resp_rx``
     - ``BSR_DB_*``, kind SRQ, target SRQN, value producer index
   * - DB_CQ
     - ``m_db_cq`` to ``bsr_cq``
     - ``BSR_DB_*``, kind CQ, target CQN, value consumer index, arm
   * - DB_EQ
     - ``m_db_cq`` to ``bsr_cq``
     - ``BSR_DB_*``, kind EQ, target EQN, value consumer index, arm

The arm field passes to the completion engine unchanged. Software writes 0
for no arm, 1 to arm for the next completion and 2 to arm for a solicited
completion.

Every stream has a two-entry output buffer. A doorbell or table write whose
buffer is full holds the register write, so nothing is dropped, and its
write response comes only once the word is buffered. Doorbells to one
stream leave in write order.

Indirect tables
---------------

To write a table entry, you write TBL_SELECT, TBL_INDEX and the eight
TBL_DATA words, and then write TBL_COMMIT. The commit sends ``BSR_TW_*``
(table, index and the 256-bit word) on ``m_tw_mpt`` for the MR table,
``m_tw_cq`` for CQ and EQ, and ``m_tw_srq`` for SRQ. The word layouts are
``BSR_MRE_*``, ``BSR_CQE_T_*``, ``BSR_EQE_T_*`` and ``BSR_SRQE_T_*``. With
TBL_SELECT 4 the commit writes MSI-X vector TBL_INDEX from the word
(``BSR_MSIX_*``) inside the block. A commit with an index past the table
(4,096 MR, 4,096 CQ, 64 EQ, 1,024 SRQ, 64 MSI-X) or an unknown table gets
SLVERR and sends nothing. The selection and data registers keep their
values, so you can commit several entries that differ in one word.

QP commands
-----------

You write CMD_QPN and CMD_ARG, then the opcode to CMD_OP. LOAD,
INVALIDATE, MODIFY and ERROR go to the context cache on ``m_cmd_*``.
INVALIDATE_KEY goes to ``bsr_mpt`` on ``m_keyinv_*`` with CMD_ARG as the
key. CMD_STATUS shows busy until the unit reports completion
(``s_cmd_done_valid`` with ``s_cmd_done_err``, or ``s_keyinv_done``), and
then done, with error set when the cache reported one. NOP completes at
once. A write to CMD_OP while a command is busy, or with opcode 6 or 7,
gets SLVERR and starts nothing.

MSI-X table
-----------

The table holds 64 vectors. The completion engine reads a vector by
putting its number on ``s_msix_rd_index``, and ``m_msix_rd_data`` holds it
one cycle later (bits 63:0 address, 95:64 data, 96 mask). Every mask bit is
set by reset. The address and data words are not reset, so you write every
vector before you unmask it. The mask flops also leave the block on
``m_msix_mask``, so that the completion engine can send the message of a
pending vector when you unmask it.

The Pending Bit Array is held by the completion engine, which sets a bit
instead of sending the message of a masked vector. The block only reads it,
from ``msix_pending`` into MSIX_PBA_LO and MSIX_PBA_HI, and ignores writes
to them.

The address and data words are held in two copies, one read by the register
port and one by the completion engine, so that neither reader waits for the
other. Each copy is three arrays of 64 words of 32 bits, which are below the
4,096-bit limit of a RAM macro and are built from flops. The table therefore
takes no macro, and a single-port RAM would save none.

.. list-table:: RAM accesses per operation
   :header-rows: 1

   * - Array
     - Accesses
   * - Address and data, register copy (3 x 64 x 32 bits, flops)
     - one word written per MSIX_ADDR_LO, MSIX_ADDR_HI or MSIX_DATA write;
       three words written per TBL_COMMIT with TBL_SELECT 4; one read per
       register read
   * - Address and data, engine copy (3 x 64 x 32 bits, flops)
     - the same writes as the register copy; one read in every cycle at
       ``s_msix_rd_index``
   * - Mask bits (64 flops)
     - one bit written per MSIX_CTRL write and per TBL_COMMIT with
       TBL_SELECT 4; read with either copy

Statistics
----------

Counter *n* counts the cycles in which ``stat_inc[n]`` is high. A write of
any value to it clears it, and an event in the same cycle counts after the
clear. Every event is a one-cycle pulse, and ``bsr_top`` drives each bit of
``stat_inc`` from the unit below.

.. list-table::
   :header-rows: 1
   :widths: 12 38 50

   * - Index
     - Unit
     - Pulse
   * - 0 to 5
     - ``bsr_rx_parse``
     - Frame verdict at the last beat: every frame, bad FCS, bad ICRC, no
       room, firmware ring, runt or malformed
   * - 6 to 9, 26
     - ``bsr_tx_encap``
     - Last beat of a frame on ``m_axis_tx``, and of a request, response,
       firmware frame or CNP
   * - 10, 11
     - ``bsr_top``
     - Network request items taken by ``bsr_resp_rx``, network response
       items taken by ``bsr_req_comp``
   * - 12, 13
     - ``bsr_resp_rx``
     - Duplicate and out-of-sequence requests
   * - 14 to 16
     - ``bsr_resp_rd``
     - NAK-sequence, RNR NAK and other NAK descriptors queued for
       transmission
   * - 17 to 20
     - ``bsr_req_comp``
     - NAKs and RNR NAKs received, rewinds, transport timeouts
   * - 21 to 23
     - ``bsr_cq``
     - CQE, EQE and MSI-X writes issued
   * - 24, 25, 30, 31
     - ``bsr_qpc``
     - Misses, evictions, packets dropped for the QP state, refused misses
   * - 27
     - ``bsr_cc``
     - Network CNP items taken
   * - 28
     - ``bsr_top``
     - Read and write errors from ``bsr_dma``, merged to one pulse a cycle
       with up to 255 owed
   * - 29
     - ``bsr_top``
     - QP error reports from the units, taken by ``bsr_cmd_merge``. An ERROR
       command from the register block is not counted.

Reset
-----

Reset returns every register to its value in the table and empties the
buffers, which drops any access in progress and any doorbell not yet taken.
While ``rst`` is high every valid and ready output is low. An access
presented when reset ends is accepted in the first cycle after it.

The statistics counters are cleared from a registered copy of ``rst``, so
that the reset tree is not in series with their adders. They clear from the
second reset cycle on, and events in the first cycle after reset are not
counted. Reset must therefore be held for at least two cycles.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave as in the top-level port table
   * - ``m_db_sq_valid``, ``_ready``, ``_data``
     - out, in, out
     - 1, 1, ``BSR_DB_W``
     - SQ doorbells
   * - ``m_db_rq_valid``, ``_ready``, ``_data``
     - out, in, out
     - 1, 1, ``BSR_LI_W``
     - RQ doorbells as local items
   * - ``m_db_srq_valid``, ``_ready``, ``_data``
     - out, in, out
     - 1, 1, ``BSR_DB_W``
     - SRQ doorbells
   * - ``m_db_cq_valid``, ``_ready``, ``_data``
     - out, in, out
     - 1, 1, ``BSR_DB_W``
     - CQ and EQ doorbells
   * - ``m_tw_mpt_*``, ``m_tw_cq_*``, ``m_tw_srq_*``
     - out, in, out
     - 1, 1, ``BSR_TW_W``
     - table writes
   * - ``m_cmd_valid``, ``m_cmd_ready``
     - out, in
     - 1
     - QP command handshake
   * - ``m_cmd_op``, ``m_cmd_qpn``, ``m_cmd_arg``
     - out
     - 3, 16, 32
     - QP command
   * - ``s_cmd_done_valid``, ``s_cmd_done_err``
     - in
     - 1
     - command completion from the cache
   * - ``m_keyinv_valid``, ``m_keyinv_ready``, ``m_keyinv_key``
     - out, in, out
     - 1, 1, 32
     - key invalidation
   * - ``s_keyinv_done``
     - in
     - 1
     - key invalidation complete
   * - ``cfg_enable``
     - out
     - 1
     - CONTROL bit 0
   * - ``cfg_ctx_base``, ``cfg_resp_base``
     - out
     - 64
     - base addresses
   * - ``cfg_rec_cap``, ``cfg_quantum``, ``cfg_ack_coalesce``, ``cfg_entropy_seed``
     - out
     - 16, 24, 8, 16
     - engine settings
   * - ``cfg_cc_param``
     - out
     - 16 x 32
     - congestion parameters
   * - ``cfg_fwrx_base``, ``cfg_fwrx_log``, ``cfg_fwrx_cons``
     - out
     - 64, 5, 16
     - firmware receive ring
   * - ``cfg_fwtx_base``, ``cfg_fwtx_log``, ``cfg_fwtx_prod``
     - out
     - 64, 5, 16
     - firmware transmit ring
   * - ``fwrx_prod``, ``fwtx_cons``
     - in
     - 16
     - ring indices shown in FWRX_PROD and FWTX_CONS
   * - ``s_msix_rd_index``, ``m_msix_rd_data``
     - in, out
     - 6, 128
     - MSI-X read port
   * - ``m_msix_mask``, ``msix_pending``
     - out, in
     - 64, 64
     - MSI-X mask bits, and the pending bits shown in MSIX_PBA_LO and _HI
   * - ``stat_inc``
     - in
     - 32
     - statistics events

Verification
------------

The unit test (``dv/unit/csr``) checks against a register model written
from the table above: every reset value, random writes with random strobes
and read-back of every register, read-only and write-only behaviour, the
configuration outputs, SLVERR on unmapped addresses, the word of every
doorbell kind, table writes to every table with out-of-range and unknown
tables refused, the MSI-X table through both read paths and the mask
output, the pending bits read through MSIX_PBA_LO and _HI with writes to
them ignored, the command
handshake with busy refusal and error status, the counters with clear on
write, reset in the middle of accesses, and an access in the first cycle
after reset. AW and W are driven with independent random delays, and
every stream and response channel sees random backpressure.
``csr_msix_pba_200g_s1`` and ``csr_msix_pba_400g_s1`` (``+check=msix_pba``)
run the reset values and the MSI-X and pending bit checks alone.

.. list-table::
   :header-rows: 1

   * - back-to-back accesses, no backpressure
     - result (both builds)
   * - 64 register writes
     - 68 cycles from first AW to last B
   * - 64 register reads
     - 68 cycles from first AR to last R
   * - 32 SQ doorbells
     - 36 cycles from first AW to last B
