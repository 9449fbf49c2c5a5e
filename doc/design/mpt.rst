Memory protection (bsr_mpt)
===========================

``bsr_mpt`` holds the memory region table that names every L_Key and R_Key,
checks each access that a unit wants to make through a key, and translates
the access's virtual address into a host address. It has two check ports,
port 0 for the transmit side (``bsr_req_tx`` and the responder's Read
payload in ``bsr_resp_rd``) and port 1 for the receive side (``bsr_resp_rx``
and the requester's Read and Atomic placement in ``bsr_req_comp``). The top
level shares each port between its two clients through ``bsr_chk_mux``,
which alternates when both wait and keeps a client whose request waits for
ready until the port takes it, and it returns results by tag. Each port takes one check per
cycle and returns one result per cycle on translation-cache hits and on
contiguous regions.

The unit is split into ``bsr_mpt`` (region table, table writes, key
invalidation and page-list read merging), ``bsr_mpt_port`` (one per port),
and inside each port ``bsr_mpt_check`` (key, PD, rights, bounds and address
arithmetic), ``bsr_mpt_xlc`` (translation cache) and ``bsr_mpt_pool``
(results waiting for their turn or for a page-list read).

Ports
-----

Port vectors are flattened, port ``p`` at ``[p*W +: W]``.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``s_tw_valid``, ``s_tw_ready``, ``s_tw_data``
     - in, out, in
     - 1, 1, ``BSR_TW_W``
     - table writes from ``bsr_csr``; entries of other tables are taken and
       ignored
   * - ``s_mchk_valid``, ``s_mchk_ready``
     - in, out
     - 2
     - check request handshake per port
   * - ``s_mchk_key``, ``s_mchk_pd``, ``s_mchk_access``
     - in
     - 2 x 32, 2 x 24, 2 x 4
     - key, protection domain, one-hot ``BSR_ACC_*`` right (zero for a
       local read)
   * - ``s_mchk_va``, ``s_mchk_len``
     - in
     - 2 x 64, 2 x 32
     - range ``[va, va+len)`` that must lie inside the region
   * - ``s_mchk_qpn``, ``s_mchk_tag``
     - in
     - 2 x 16, 2 x 8
     - returned with the result; results of one QPN keep request order
   * - ``m_mres_valid``, ``m_mres_ready``
     - out, in
     - 2
     - result handshake per port
   * - ``m_mres_status``
     - out
     - 2 x 3
     - ``BSR_MCHK_*``
   * - ``m_mres_iova``, ``m_mres_page_left``
     - out
     - 2 x 64, 2 x 22
     - host address of ``va`` and bytes from it to the end of its page
   * - ``m_mres_qpn``, ``m_mres_tag``
     - out
     - 2 x 16, 2 x 8
     - from the request
   * - ``m_rd_req_*``, ``s_rd_*``
     - out, in
     -
     - page-list reads, host read client 4
   * - ``s_keyinv_valid``, ``s_keyinv_ready``, ``s_keyinv_key``
     - in, out, in
     - 1, 1, 32
     - key invalidation command
   * - ``m_keyinv_done``
     - out
     - 1
     - one-cycle pulse when the invalidation has finished
   * - ``s_wr_next_seq``, ``s_wr_done_seq``
     - in
     - 16, 16
     - write numbers of ``bsr_dma``

Checks
------

A check reads the region entry named by ``key[19:8]`` and applies the access
rule of the interface specification in this order, and the first failure
gives the status:

.. list-table::
   :header-rows: 1

   * - status
     - failing condition
   * - ``BSR_MCHK_KEY``
     - entry not valid, ``key[31:20]`` not zero, or ``key[7:0]`` differs from
       the entry's tag
   * - ``BSR_MCHK_PD``
     - the PD differs from the entry's PD
   * - ``BSR_MCHK_ACCESS``
     - a requested right is not granted
   * - ``BSR_MCHK_BOUNDS``
     - ``va < VA`` or ``va + len > VA + LEN``, computed to 65 bits
   * - ``BSR_MCHK_XLATE``
     - a paged region with a page shift outside 12 to 21, or a page-list read
       that returned an error

A zero-length check always returns ``BSR_MCHK_OK`` whatever its key, and it
never translates. Every result other than a translated OK carries an IOVA and
a page room of zero.

A contiguous region translates as ``BASE + (va - VA)``, and its page room is
the distance to the next 4 KB boundary of the IOVA. A paged region reads its
page address from the page list and replaces the address's low
``PAGE_SHIFT`` bits with the offset of ``va`` in its page, so page addresses
in the list must be aligned to the page size and the list itself must be
8-byte aligned. The page room is then the true distance to the end of the
page, up to 2 MB.

The check pipeline runs from the table read to the result in nine cycles.
The 64-bit offset, end, IOVA and page position are added in 16-bit limbs.
The stage that adds a sum forms each upper limb for both carries in, and the
next stage picks the limbs by the carries, so no stage holds a carry chain
longer than 17 bits. The offset is added in the first check stage, the end,
IOVA and position in the second, and the third picks their limbs and compares
the end with the region length limb by limb.

Translation cache
-----------------

Each port has its own cache of 512 translations, 64 sets of eight ways. The
set is the low six bits of the page index XORed with the low six bits of the
region index, and the tag is the region index with the whole page index. Tags
and page addresses are held in eight 1R1W RAMs, one per way. Eight more
1R1W RAMs of 64 words hold the region index of every line for purges, and
the valid bits are held in flops. A lookup reads all eight ways of
its set in one cycle and compares them in the next, using the valid bits
sampled in the read cycle. A fill picks an empty way first and otherwise a
per-set round-robin victim.

A miss enters the pool with a page-list read of one 8-byte entry. The pool
has 16 slots per port, and a port accepts a check only while the checks in
flight fit the slots, so the pipeline never stalls. A slot may leave once it
has its result and no older slot of the same QPN is still waiting, and a
round-robin pick chooses among the slots that may leave. A miss therefore
holds back only later checks of its own QPN. Held checks still occupy slots,
so when more than about six checks of one QPN wait behind a miss the other
QPNs of the port slow down, and at 16 the port stops taking checks.

Two misses on one page each read the page list. The second read is
redundant but harmless, because both fills write the same translation.

Table writes and reads
----------------------

The table is held twice, one copy per port, in single-port RAMs of 4,096
words of 256 bits, because a check needs one read per cycle on each port and
the table is written rarely. The valid bits are held separately in 4,096
flops, so that reset clears every entry without a sweep of the RAMs.

A table write uses both copies in its cycle, and neither port takes a check
in a cycle in which ``s_tw_valid`` is high. So a check accepted before the
write's cycle reads the old entry and a check accepted after it reads the new
entry, always whole. Changing the translation of a paged region needs a key
invalidation first, because the translation caches are purged only then.

Key invalidation
----------------

Invalidation follows these steps:

#. The command is accepted when no other invalidation runs. Checks accepted
   up to and including that cycle belong to the old epoch.
#. For two cycles no check is accepted while copy 0 is read at
   ``key[19:8]``. When the key names a valid entry with a matching tag, the
   entry is cleared in both copies and its valid bit is cleared. Every check
   accepted afterwards fails with ``BSR_MCHK_KEY``.
#. The unit waits until every result of the old epoch has been taken on both
   ports. Checks of the new epoch keep flowing meanwhile.
#. The unit takes ``s_wr_next_seq``, and both translation caches sweep their
   64 sets, one set per cycle, and drop every line of the region. The sweep
   takes 66 cycles. A fill in the cycle that its line is dropped keeps the
   line, because it holds the new region.
#. The unit waits until ``s_wr_done_seq`` has reached the number it took, so
   every host write issued by then has its B response.
#. ``m_keyinv_done`` pulses.

The drain assumes that a client issues the host write of an access before,
or in the same cycle as, the last result of the old epoch is taken on its
port. A client that keeps a taken result and issues its write later is not
covered, and neither are host reads, which have no write number. This must
hold for ``bsr_req_tx`` (payload reads), ``bsr_resp_rx`` (placement writes)
and read placement.

RAM accesses per check
----------------------

.. list-table::
   :header-rows: 1

   * - RAM
     - accesses
   * - region table copy of the port (single port)
     - one read per check; one write per table write, in both copies
   * - translation ways of the port (1R1W, eight)
     - one read of all eight per paged check; one write per page-list fill
   * - region copies of the port (1R1W, eight, flops)
     - one read of all eight per set of a purge sweep; one write per
       page-list fill

Verification
------------

``dv/unit/mpt/tb_bsr_mpt.sv`` compares every result with a reference check
written from the interface specification, with page lists in a behavioural
host memory that returns reads out of order. It covers every status, the
tag, PD and right checks, the bounds at and one byte past each edge
(including a region ending at the top of the address space), zero length,
contiguous and paged regions with 4 KB, 64 KB and 2 MB pages and a partial
first page, page-list read errors, a miss held for 400 cycles while other
QPNs pass, both ports at full rate (2,000 checks in about 1,010 cycles), an
invalidation under traffic with the drain and write-number rules checked,
re-registration after invalidation (a stale cached translation would fail),
and table rewrites under traffic. It runs on both builds.
