Receive parser
==============

``bsr_rx_parse`` takes every frame from the MAC at full rate, writes it into
the receive payload ring, checks it, and hands one receive descriptor per
accepted RoCEv2 frame to the context cache. Frames for firmware are copied to
the firmware receive ring in host memory. ``s_axis_rx_tready`` is high
whenever ``rst_mac`` is low.

The unit has two resets. ``rst_mac`` is the reset input of the top and
resets only the input stage, which takes beats from the first cycle after it
falls. ``rst`` comes from the unit's own reset register in ``bsr_top`` and
falls one cycle later, which is the cycle in which the input stage first holds
a beat, so no beat is lost. The unit tests drive ``rst`` the same way.

Pipeline
--------

A beat is registered on arrival. The next stage finds the layout of the first
beat (VLAN tag, IP version) and the offset where the ICRC region ends, and it
captures the headers (one beat in the 1,024-bit build, two in the 512-bit
build). The third stage masks a copy of the beat for the ICRC engine and picks
out the received ICRC bytes. The header decoder (``bsr_rx_parse_hdr``) runs
five stages on the captured headers and produces the header bundle and the
checks below. The beat itself waits six more stages and reaches the write
stage, where the frame is judged on its last beat. By then the ICRC result and
the header result of the frame are at the head of their four-entry queues, so
every stage runs at one beat a cycle and one frame a cycle.

Checks
------

Frames are judged in this order, and the first failing check names the
counter.

.. list-table::
   :header-rows: 1

   * - Check
     - Outcome
   * - ``tuser`` set on the last beat
     - Dropped, bad FCS
   * - Shorter than 60 bytes, or longer than 4,224 bytes
     - Dropped, runt
   * - EtherType IPv4 with version not 4, or IPv6 with version not 6
     - Dropped, runt
   * - UDP to port 4791 with a bad IPv4 header checksum, a UDP length that
       disagrees with the IP length, a UDP length too short for the BTH,
       extension headers, pad and ICRC, TVer not 0, or an IP length past the
       end of the frame
     - Dropped, runt
   * - ICRC mismatch on a UDP 4791 frame
     - Dropped, bad ICRC
   * - No room (below)
     - Dropped, no room
   * - Not IP, not UDP, IPv4 with options or fragments, or UDP port not 4791
     - Firmware ring
   * - RoCEv2 to QP 0 or 1, or an opcode other than RC and CNP
     - Firmware ring
   * - Otherwise
     - Descriptor

The P_Key is not checked. A descriptor for a QPN of 65,536 or more is passed
on, and the cache drops it.

Descriptors
-----------

The descriptor carries the header bundle with every field that the opcode does
not carry set to zero. ``BSR_PH_PAYLEN`` excludes pad and ICRC.
``BSR_PH_PAYOFF`` is the ring byte offset of the first payload byte. The IETH
of Send with Invalidate goes to ``BSR_PH_RKEY``, the AtomicAckETH to
``BSR_PH_SWAP``. ``BSR_ND_CE`` is set when the IP ECN field is ``11b``.

Ring and handles
----------------

The ring holds 1,024 beats (64 KB or 128 KB). Every frame starts at a beat
boundary. The write stage checks room on the first beat of a frame. It needs
room for a maximum frame (4,224 bytes) and a free handle, and otherwise the
whole frame is dropped. On the last beat the write pointer commits if the
frame is accepted and rolls back if not. An accepted frame also needs a free
descriptor entry, or for firmware frames a free firmware slot.

Each accepted frame, firmware frames included, takes the next of 512 handles in
order. The handle table keeps the ring end of each handle. A release on any of
the five ``s_rel_*`` ports marks its handle, and the oldest handle is retired
one a cycle once it is marked, which moves the reclaim pointer to its end.
Space is therefore reclaimed strictly in handle order. The dma reads the ring
through ``s_ring_rd_*``, with data two cycles after the address.

Firmware receive ring
---------------------

The firmware ring at ``cfg_fwrx_base`` holds ``2^cfg_fwrx_log`` slots of
2,048 bytes, indexed by the free-running producer and consumer counters. The
unit registers ``cfg_fwrx_base``, ``cfg_fwrx_log`` and ``cfg_fwrx_cons``, so
a write to them is seen one cycle later.

.. list-table::
   :header-rows: 1

   * - Slot bytes
     - Content
   * - 0 to 1
     - Frame length in bytes (little-endian)
   * - 2 to 3
     - Flags, bit 0 set for a RoCEv2 frame to QP 0 or 1
   * - 64 to 2,047
     - The frame without FCS, up to 1,984 bytes

A frame is copied from the ring by a dma write that releases its handle, then
the slot header is written. ``fwrx_prod`` advances once the header write is
complete (the dma done number has passed it). A firmware frame longer than
1,984 bytes, or one that finds no free slot, is dropped as no room.

Counters
--------

.. list-table::
   :header-rows: 1

   * - Output
     - Pulses when
   * - ``stat_rx_frames``
     - Any frame ends
   * - ``stat_rx_bad_fcs``
     - A frame is dropped for its FCS
   * - ``stat_rx_runt``
     - A frame is dropped as a runt, oversize or malformed
   * - ``stat_rx_bad_icrc``
     - A frame is dropped for its ICRC
   * - ``stat_rx_no_room``
     - A frame is dropped for lack of room
   * - ``stat_rx_fw``
     - A frame is accepted for firmware

Verification
------------

``gen_frames.py`` also writes ``dv/tests/cases/parse/parse_cases.hex``, with
scapy-built frames and the expected verdict and descriptor fields for every RC
opcode and the CNP over IPv4 and IPv6, with and without VLAN, and for
firmware, runt, malformed and bad-ICRC frames. ``tb_parse`` adds bad-FCS
copies, checks every descriptor, the payload it points at in the ring, every
firmware copy and all counters, fills the ring while holding handles, releases
them out of order, and runs 2,000 back-to-back minimum frames.

.. list-table::
   :header-rows: 1

   * - Build
     - Minimum frames offered
     - Accepted
   * - 512-bit
     - 1.000 a cycle (60 bytes)
     - 2,000 of 2,000
   * - 1,024-bit
     - 1.000 a cycle (60 bytes)
     - 2,000 of 2,000
