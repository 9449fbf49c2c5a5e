Transmit encapsulation
======================

``bsr_tx_encap`` turns transmit descriptors into RoCEv2 frames on the MAC
stream. It takes descriptors from the requester, the responder and the
congestion unit, and raw frames from the firmware transmit ring. It builds the
Ethernet, IP, UDP, BTH and extension headers, appends the payload, pad bytes
and ICRC, and pads every frame to 60 bytes.

Pipeline
--------

A descriptor is granted at a packet boundary and reads its address vector by
slot in the same cycle. Six header stages follow. They decode the extension
headers from the opcode, compute the UDP and IP lengths, assemble the headers
in wire order and fold the IPv4 header checksum over three stages. The result
is a job that waits in a 16-entry queue. Grants stop when the queue has no
free credit, so the header stages never stall.

The beat sequencer takes one job at a time and issues one step a cycle. A
step may read one payload beat from the source buffer and may emit one output
beat. The payload starts at ``BSR_PH_PAYOFF`` in the buffer and at the end of
the headers in the frame, so every output beat is cut from two neighbouring
buffer beats by a rotator. The rotator shifts by whole eight-byte groups in
one stage and by bytes in the next. The last step of a job loads the next job,
so single-beat frames leave at one a cycle and long frames leave at one beat
a cycle.

The datapath behind the sequencer has a fixed latency and never stalls. It
waits two cycles for the buffer data, rotates, merges header, payload and pad
bytes, and delays the beat by five cycles while the ICRC is computed. The ICRC
is then written behind the pad bytes, and the beat enters a 32-entry output
queue. A step is issued only when an output entry is free, and the queue is
deeper than the datapath, so a frame never has a gap in ``tvalid`` once its
first beat has left. ``tvalid`` is held low while ``rst`` is asserted, because
the output queue only empties at the first clock edge of reset.

Headers
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - 802.1Q tag
     - Present when ``BSR_NETF_VLAN`` is set, TCI from the context
   * - IPv4 TOS, IPv6 traffic class
     - Context traffic class bits 7 to 2, then ECT(0) (``10b``)
   * - IPv4 identification, flags
     - 0, DF set
   * - IPv4 addresses
     - Bytes 12 to 15 of the context address fields (IPv4-mapped form)
   * - TTL, hop limit
     - Context hop limit
   * - IPv6 flow label
     - Context flow label
   * - UDP ports
     - Source from the context, destination 4791, checksum 0
   * - BTH
     - M 0, TVer 0, P_Key 0xFFFF, FECN 0, pad count from the payload
       length, destination QP from the context
   * - AtomicAckETH
     - Original data from ``BSR_PH_SWAP``
   * - IETH (Send with Invalidate)
     - ``BSR_PH_RKEY``
   * - CNP (opcode 0x81)
     - BECN set, 16 zero bytes after the BTH

The ``BSR_PH_QPN`` and ``BSR_PH_PADCNT`` fields of a descriptor are ignored.

ICRC
----

The ICRC is the CRC-32 of the masked pseudo header, as in the RoCEv2 annex and
the scapy RoCE layer. Eight bytes of ones stand in for the LRH. The IPv4 TOS,
TTL and header checksum, the IPv6 traffic class, flow label and hop limit, the
UDP checksum, and the BTH byte that holds FECN, BECN and the reserved bits are
all masked to ones.

The CRC engine (``bsr_crc32_stream``) works on whole beats from a zero state.
The all-ones seed is folded into the data as four bytes of ones ahead of the
IP header, and bytes ahead of them are zero, which a zero state ignores. Each
beat passes through per-lane CRC matrices in eight lane groups (first stage)
and a combine step that also advances the running state (second stage). Bytes
past the end of the region are zero, and ``bsr_crc32_rewind`` takes them back
by multiplying with the inverse of the zero-byte step, in two stages of
conditional matrices. The result leaves four cycles after the last beat.

Firmware frames
---------------

The firmware transmit ring holds 16-byte entries at ``cfg_fwtx_base``, indexed
by the free-running 16-bit producer and consumer counters modulo
``2^cfg_fwtx_log``.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 7
     - Host address of the frame (little-endian)
   * - 8 to 9
     - Frame length in bytes without FCS, 1 to 2,048
   * - 10 to 11
     - Flags, none defined, write zero
   * - 12 to 15
     - Reserved

The frame is read whole into a staging buffer, split at a 4 KB boundary when
it crosses one, and the consumer index then advances. The read beats are
registered on arrival, and the ring configuration (``cfg_fwtx_base``,
``cfg_fwtx_log`` and ``cfg_fwtx_prod``) is registered inside the unit, so a
write to it is seen one cycle later. An entry with length 0,
a length above 2,048 or a read error is skipped. Firmware frames are sent as
they are, padded to 60 bytes, without an ICRC, and they have the lowest
priority.

Address vectors
---------------

Every fill writes the slot's address vector (MACs, VLAN, IP addresses, traffic
class, hop limit, flow label, UDP source port and remote QPN, 446 bits) into a
single-port RAM of 1,024 rows, and every grant reads it. The fill takes the
port for one cycle, in which no descriptor is granted, so the RAM never has to
serve a read and a write together. A grant in the previous cycle is not
disturbed, because the header stage takes the vector in the cycle after the
grant. The fill uses ``bsr_slice_fill``, the fill half of the shared
handshake of ``bsr_slice_port``, because the vector is never written back. The
vector is written in the first cycle of ``s_fill_valid`` outside reset, and
``s_fill_ready`` rises in the next cycle and is held until valid falls or the
slot changes. The other RAMs of the unit have one read and one write port.

Where the context's ``UDP_SPORT`` is zero, ``bsr_entropy`` puts the derived
port into the vector as it is written, from ``ENTROPY_SEED``, the fill's QPN
(``s_fill_qpn``) and the context's remote QPN. The CRC over those 64 bits is a
tree of XOR gates of depth six, in the cycle of the fill. Because the port is
stored in the vector, requests, retransmissions, responses, ACKs and CNPs of
the QP all carry it, and a fill after an eviction derives it again.

================  ==========  =================  =================  =================
RAM               Kind        Words              Read               Write
================  ==========  =================  =================  =================
address vector    single      1,024 x 446 bits   every grant        fill
                  port
job queue         one read,   16 jobs            every job taken    every grant,
                  one write                                         after the header
                                                                    stages
output queue      one read,   32 beats           every output       every output
                  one write                      beat               beat
firmware staging  one read,   two frames of      every firmware     every firmware
                  one write   beats              payload step       read beat
================  ==========  =================  =================  =================

Arbitration and release
-----------------------

ACKs and NAKs (responder descriptors with opcode 0x11) and CNPs go first,
alternating between the two. Requester and responder descriptors share the
next level round-robin, and firmware frames go last. Every descriptor gives
exactly one ``m_*_td_done`` pulse to its source, in descriptor order, two
cycles after its last buffer read. A descriptor with ``BSR_TD_PIN_REL`` returns
its slot on ``m_pin_*`` once its address vector is read.

Counters
--------

.. list-table::
   :header-rows: 1

   * - Output
     - Pulses when
   * - ``stat_tx_frames``
     - Any frame leaves
   * - ``stat_tx_req``, ``stat_tx_rsp``
     - A requester or responder frame leaves
   * - ``stat_cnp_tx``
     - A CNP leaves
   * - ``stat_tx_fw``
     - A firmware frame leaves

Verification
------------

``dv/tests/cases/encap/gen_frames.py`` builds the expected frames with scapy
for every RC opcode and the CNP, over IPv4 and IPv6 with and without VLAN,
with payloads up to 4,096 bytes at random buffer offsets, plus six firmware
frames. ``tb_encap`` compares every output byte with random source and MAC
backpressure, checks pins, done pulses and counters, and measures two bursts
with the MAC always ready.

.. list-table::
   :header-rows: 1

   * - Build
     - Single-beat ACK burst
     - 4 KB Write burst
   * - 512-bit
     - 1.000 frames a cycle
     - 1.000 beats a cycle
   * - 1,024-bit
     - 1.000 frames a cycle
     - 1.000 beats a cycle
