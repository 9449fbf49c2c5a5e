Context cache (bsr_qpc)
=======================

``bsr_qpc`` keeps the QP contexts that are on chip. It looks up every
network and local item by QPN, returns the cache slot and the QP state with
the item, and routes the item to the unit that owns its slice. A miss fetches
the 256-byte context from ``cfg_ctx_base + qpn * 256``, fans it out to the
owning units, and parks the items of that QP until the context is there. An
eviction gathers the writable slices back from the owners and writes bytes 96
to 255 to host memory.

The shipped cache holds 1,024 contexts as 128 sets of 8 ways. The set is the
low seven bits of the QPN and the tag is the rest. The slot number is
``set * WAYS + way``. Tags, valid bits, QP states, pLRU bits and pin counters
are flops. The cache itself writes only the QP state (context byte 96).

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - job
   * - ``bsr_qpc``
     - wiring of the lanes and the engines, owner queues
   * - ``bsr_qpc_lanes``
     - command port, tag store, both lookup lanes, wait entries and park
   * - ``bsr_qpc_srcbuf``
     - per-source input buffer that can rewind after a refusal
   * - ``bsr_qpc_lookup``
     - one lookup lane (source arbitration, set mux, tag compare)
   * - ``bsr_qpc_wait``
     - wait entries, receive-WQE waits, closes and allocation
   * - ``bsr_qpc_decide``
     - decision stage of both lanes, command error steps
   * - ``bsr_qpc_park``
     - park buffer, per-entry lists and the replay read
   * - ``bsr_qpc_tags``
     - tags, valid bits, QP states and pLRU
   * - ``bsr_qpc_pins``
     - pin counters and pin-release arbitration
   * - ``bsr_qpc_victim``
     - victim choice and eviction start
   * - ``bsr_qpc_fill``
     - context read, fill RAM, fill fan-out, mark RAM, events
   * - ``bsr_qpc_wb``
     - slice gather, writeback writes, writeback tracking
   * - ``bsr_qpc_outq``
     - two-input owner queue

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - shipped
     - meaning
   * - ``SETS``, ``WAYS``
     - 128, 8
     - cache shape; both powers of two, ``SETS`` at least 4, ``WAYS`` at least 2
   * - ``WAITS``
     - 32
     - wait entries
   * - ``QPN_W``
     - 16
     - QPN bits that form the set and tag; higher QPN bits must be zero
   * - ``PARK``
     - 256
     - parked items, split into two banks of ``PARK / 2``
   * - ``XRESERVE``
     - 4
     - wait entries that a lookup miss leaves free for receive-WQE waits
   * - ``WB_ROWS``
     - 4
     - writebacks in flight
   * - ``SRC_DEPTH``
     - 5
     - items held per source until their decision
   * - ``OUT_DEPTH``
     - 4
     - owner queue depth, at least 4 (see Owner queues)
   * - ``PIN_W``
     - 8
     - pin counter width

``cfg_ctx_base`` must be 256-byte aligned. Its low eight bits are ignored.
The cache registers it once, so a new value takes effect one cycle after it
appears at the input.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction and use
   * - ``s_net_valid``, ``s_net_ready``, ``s_net_data``
     - 1, 1, ``BSR_ND_W``
     - receive descriptors from ``bsr_rx_parse``
   * - ``s_local_valid``, ``s_local_ready``, ``s_local_data``
     - 5, 5, 5 x ``BSR_LI_W``
     - local items, sources 0 to 4 as in the interface document
   * - ``s_local_commit``
     - 5
     - out, one pulse per local item decided (routed, parked, dropped or sent
       back), per source and in the order the source's items were taken.
       ``bsr_req_comp`` uses it to return the pin that its feedback keeps
   * - ``s_cmd_valid``, ``s_cmd_ready``, ``s_cmd_op``, ``s_cmd_qpn``, ``s_cmd_arg``
     - 1, 1, ``BSR_CMD_W``, 16, 32
     - QP commands from ``bsr_csr``
   * - ``m_cmd_done_valid``, ``m_cmd_done_err``
     - 1, 1
     - command completion pulse
   * - ``s_xwait_open_valid``, ``s_xwait_open_ready``, ``s_xwait_open_qpn``, ``s_xwait_open_slot``
     - 1, 1, 16, ``BSR_SLOT_W``
     - receive-WQE wait open from ``bsr_resp_rx``
   * - ``s_xwait_close_valid``, ``s_xwait_close_qpn``
     - 1, 16
     - receive-WQE wait close, no ready
   * - ``m_txreq_*``, ``m_rxreq_*``, ``m_comp_*``, ``m_cc_*``, ``m_cqreq_*``
     - valid, ready, ``BSR_CI_W``
     - items to the owners
   * - ``m_rel_valid``, ``m_rel_ready``, ``m_rel_handle``
     - 1, 1, 9
     - receive handles of dropped network items
   * - ``m_back_valid``, ``m_back_ready``, ``m_back_qpn``
     - 1, 1, 16
     - QPNs of GRANTs sent back to ``bsr_sched`` (see Refusal)
   * - ``s_pin_valid``, ``s_pin_ready``, ``s_pin_slot``
     - 6, 6, 6 x ``BSR_SLOT_W``
     - pin releases (tx_encap, req_tx, req_comp, resp_rx, resp_rd, cq)
   * - ``m_fill_valid``, ``m_fill_slot``, ``m_fill_qpn``, ``m_fill_data``, ``s_fill_ready``
     - 1, ``BSR_SLOT_W``, ``BSR_QPN_W``, ``BSR_CTX_W``, 6
     - context fan-out
   * - ``m_wb_valid``, ``m_wb_slot``, ``s_wb_ready``, ``s_wb_data_*``
     - 1, ``BSR_SLOT_W``, 6, slice widths
     - slice gather (``s_wb_ready[0]`` is ignored)
   * - ``m_rd_req_*``, ``s_rd_*``
     - as ``bsr_dma`` read client
     - read client 0, tag = wait entry
   * - ``m_wr_req_*``, ``s_wr_next_seq``, ``s_wr_done_seq``, ``s_wr_err_*``
     - as ``bsr_dma`` write client
     - write client 0, tag = writeback row
   * - ``m_event_valid``, ``m_event_ready``, ``m_event_qpn``
     - 1, 1, 16
     - context error events (type ``BSR_EQE_CTX_ERROR``) to ``bsr_cq``
   * - ``stat_miss``, ``stat_evict``, ``stat_refused``, ``stat_drop``
     - 1 each
     - statistics pulses, registered, one cycle after the event

Lookup pipeline
---------------

Each lane takes one item per cycle and decides it four cycles later.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - accept
     - the item is written into its source buffer
   * - S0
     - replay item or round-robin pick among the source buffers, owner decode
   * - S1
     - first-level set mux (16 to 1 on the low set bits) into 8 candidate rows
   * - S2
     - second-level mux (8 to 1), 8 tag compares, wait-entry compare (32 x 16 bits)
   * - S3
     - decision: route, park, open a wait entry, drop, refuse or run a command
   * - queue
     - owner queue, then the owner

The owner decode in S0 sends response packets to ``bsr_req_comp``, CNPs and
``BSR_LK_CE`` to ``bsr_cc``, other packets, ``BSR_LK_RQ_DB`` and
``BSR_LK_RQ_FLUSH`` to ``bsr_resp_rx``, ``BSR_LK_TIMER`` and
``BSR_LK_QPERR`` to ``bsr_req_comp``, ``BSR_LK_CQ`` to
``bsr_cq``, and the SQ kinds (``BSR_LK_SQ_DB``, ``BSR_LK_GRANT``,
``BSR_LK_REWIND``, ``BSR_LK_CREDIT``, ``BSR_LK_ADVANCE`` and the flush
hand-off ``BSR_LK_FLUSH``) to ``bsr_req_tx``. A flush hand-off is an ordinary
local item, so it may miss, wait and refill like any other, and it carries the
QP state like every routed item.

Tag and state writes that happen while an item is in S1 to S3 are folded into
its candidate rows, hit vector and states, so the decision sees the tags of
the current cycle. Wait entries opened or closed while an item is in S2 or
S3 are folded into its match vector in the same way. Network items whose
wire QPN is 65,536 or more, and network items of a QP in RESET, INIT or ERR,
are dropped in S3 and their handle goes to ``m_rel``. Each such drop pulses
``stat_drop``, which counts in ``RX_DROP_QP``.

The local lane carries six sources: the five local inputs and the command
port. The network lane carries only ``s_net``. Parked items of both kinds
replay through the local lane.

Wait entries, park and replay
-----------------------------

A wait entry holds one QPN. An S3 item whose QPN matches an open entry is
parked on it, even when the tag is already valid. A miss with no entry opens
one (the network lane takes the lowest free entry, the local lane the
highest) and parks the item. When both lanes miss on one QPN in the same
cycle, the local item joins the entry that the network item opens. Every
item parked in one cycle is linked behind the items parked before it, the
network item ahead of the local item, so each list is in arrival order
across both ports.

Parked items sit in two 1R1W banks of ``PARK / 2`` items of ``BSR_CI_W -
BSR_SLOT_W`` bits. A parked item comes from the wire or from the park, so its
slot field is always zero and is not stored. The network lane parks into bank 0 and the local lane into bank 1, so
each bank takes one write per cycle. List heads, tails, counts and links are
flops. An entry replays when its context is installed and no receive-WQE wait
is open on it. The replay reads one item per cycle and enters the local lane
at S0 ahead of new items. The entry closes when its list is empty and none of
its replayed items is still before S3.

An entry moves through these phases:

.. list-table::
   :header-rows: 1

   * - phase
     - left when
   * - victim
     - the victim engine reserves a way of the set
   * - evict
     - the pins of its own slot are back (INVALIDATE), then the slot is written back
   * - fetch
     - no writeback of the QPN is still open, and the read request is taken
   * - read
     - the last read beat has arrived
   * - filled
     - the gather of the evicted slot is done and every owner took the fill
   * - ready
     - the list is empty (close), or an INVALIDATE replays (evict)

A receive-WQE wait (``s_xwait_open``) opens an entry in the ready phase on
the slot that ``bsr_resp_rx`` names, or marks an existing entry of that QPN.
``bsr_resp_rx`` must hold a pin on that slot when it opens the wait. The
close clears the mark and the parked items replay.

Refusal
-------

A lookup miss may open an entry only while more than ``XRESERVE`` entries are
free, and any park needs room in its bank. Otherwise the item is refused
(a wait-entry refusal, as opposed to the owner wait of Owner queues). Its
source buffer rewinds to the refused item, flips its epoch so that younger
items of that source still in the lane are ignored at S3, and stops issuing
until an entry closes or a full park bank has room again. The room of a bank
is watched rather than each freed place, because a freed place reaches the
bank's free list three cycles after it is returned. The source sees only its
ready fall once its buffer is full. Other sources of the local lane keep
flowing. The network port stalls. A replayed item is never refused, so a
full set of wait entries never blocks a replay.

A GRANT is never refused. One that would be refused is committed in its
source buffer and its QPN is queued on ``m_back`` instead, and ``bsr_sched``
takes it as a session end with status more, so the QP is queued for another
grant. The source buffer then goes on with the next item, which may be the
GRANT of a rewound QP whose slot is pinned and which therefore hits. The back
queue holds ``OUT_DEPTH`` QPNs. When it lacks room for two, the GRANT holds S3
and the local lane stalls, which is safe because the scheduler takes these
ends whatever the state of the cache. A GRANT sent back pulses
``stat_refused``. SQ doorbells are refused as before, because they carry the
producer index and cannot be sent again.

A LOAD is also refused when its entry has a context read out or filled but
not installed, or when the entry is ready and the QP is cached in RESET. The
LOAD is retried each time an entry closes or a park place is freed, and each
retry pulses ``stat_refused``. Once the entry has closed, the LOAD is decided
as a hit or a miss (see Commands).

Receive-WQE waits may take the reserved entries. ``bsr_resp_rx`` must keep no
more than ``XRESERVE`` waits open, because its open port stalls when no entry
is free, and replays that ``bsr_resp_rx`` must accept could otherwise hold
those entries.

Owner queues
------------

Each owner has its own queue, so an item bound for one owner never waits
behind an item bound for another. Both lanes push into the queues at S3, the
network item first when both push to one queue in the same cycle. A queue's
places are counted as taken when they hold an item or are reserved for a
replay that is in the local lane.

.. list-table::
   :header-rows: 1

   * - item at S3
     - needs
     - when the room is missing
   * - network item
     - one place not taken or reserved
     - the network lane stalls
   * - new local item
     - two places not taken or reserved
     - the item goes back to its source buffer (owner wait)
   * - replayed item
     - one place not taken
     - cannot happen, the place was reserved at S0
   * - command step (QPERR, STOP, RQ_FLUSH)
     - three places not taken or reserved, or one place not taken for a
       replayed command
     - the local lane stalls

A replay enters S0 only while its owner queue has two places that are neither
taken nor reserved, or three when S3 holds a new local item for the same
owner, and it then reserves one place until it is decided. A command step at
S3 is not counted there, so it waits for three places itself. The owner is
decoded from the parked item as it leaves the park bank. While the replay
waits for room, new items of other QPs enter the lane. New items of the
replaying QP still match its wait entry and park behind it, so the order of
the QP's items is kept.

An owner-wait refusal rewinds the source buffer as a wait-entry refusal does
(see Refusal), but the source starts issuing again as soon as the owner queue
it waits for has two free places, and the refusal does not pulse
``stat_refused``. Other sources keep issuing, so a full queue of one owner
holds only the sources whose head item is bound for that owner, and never a
feedback item bound for another unit.

An owner must still not make its ready depend on a cache output other than
its own fill and writeback handshakes. The loops through the owners and the
rules that break them are listed in ``doc/interface.rst`` (section Forward
progress).

Job turns of the responder
--------------------------

``bsr_resp_rd`` gives a QP that waits for a read job its turn through the
cache, so that an evicted QP is filled again before its ring read. The turn
is a local item of its own source class. It is specified here and not built
yet.

.. list-table::
   :header-rows: 1

   * - item
     - value
   * - port
     - ``s_local_valid[6]``, ``s_local_ready[6]`` and ``s_local_data``
       bits ``7 * BSR_LI_W - 1`` to ``6 * BSR_LI_W`` (``LOCALS`` = 7 in
       ``bsr_top``, local source ``LOC_RSP``)
   * - kind
     - ``BSR_LK_RSP_TURN`` (4'd12)
   * - QPN
     - the waiting QP
   * - body bits 15:0
     - ring index of the QP's next job, as kept in its response slice
   * - body bits 23:16
     - pool entry reserved for the job
   * - owner
     - a new owner queue ``m_rspreq_valid``, ``m_rspreq_ready``,
       ``m_rspreq_data`` (owner code 5, ``BSR_CI_W`` bits), with the slot,
       the QP state and a pin like every routed item

``bsr_resp_rd`` must take every turn item whatever the state of its job
pool, because the entry was reserved before the turn was sent. The source
then never waits for its own unit, and the owner-wait rule keeps a full
``m_rspreq`` queue from holding any other source.

Ordering
--------

Items of one QP from one source reach each owner in the order the source sent
them. Items of one QP that are parked reach their owners in the order they
reached S3, across both ports. Items decided in one cycle are ordered network
first. A MODIFY or ERROR command is ordered with the items of its QP in the
same way, so every item decided after it carries the new state.

Pins, victims and eviction
--------------------------

Every routed item adds one pin to its slot in S3. Up to two pin releases are
taken per cycle, round robin over the six inputs, and applied one cycle
later. A victim is chosen by tree pLRU among the ways of the set with no pins
and no wait entry, an empty way first. The victim engine takes one entry at a
time in four cycles and checks again in its last cycle against the pins
added in that cycle. A set with every way pinned or held makes the entry try
again later.

A valid victim is invalidated at once and gets a writeback row. The writeback
engine gathers the five writable slices when every owner raises
``s_wb_ready[5:1]`` in one cycle, and writes bytes 96 to 255 as one-beat
requests (three in the 512-bit build, two in the 1,024-bit build). Bytes 97
to 99 are written as zero. The fill of the new QPN into that slot waits for
the gather, and a fill of the evicted QPN waits until ``s_wr_done_seq`` has
passed the last write of its writeback. The rows compare a copy of
``s_wr_done_seq`` taken one cycle earlier, so a row finishes one cycle after
the write completes.

A writeback row can also be a discard, which the LOAD of a QP cached in RESET
asks for. It gathers the slot like any row, so that the owners let go of it,
but writes nothing and finishes in the next cycle without reporting done.

Errors
------

A write error (``s_wr_err_valid``, matched by tag) marks the writeback row.
When the row completes, the QPN's bit is set in the mark RAM, which holds
one bit for each of the ``2^QPN_W`` QPNs (1,024 words of 64 bits in the
shipped cache). Every fill reads its QPN's bit. The next fill of a marked
QPN clears the bit, installs the QP in ERR and sends an event. A fill whose
read returns an error does the same. Events are sent only at the install of
a fill.

A set and a fill's test each read the word and write it back two cycles
later, one at a time:

.. list-table::
   :header-rows: 1

   * - operation
     - cycles
   * - set
     - accepted, then read, hold, write (``SET_READ``, ``SET_HOLD``,
       ``SET_WRITE``)
   * - test
     - read in the fetch's check step, bit taken in its add step, cleared
       bit written in the first cycle of the read request

A set is accepted only while no set runs and the fetch engine is not in its
check or add step and has no clear to write, and a check step passes only
while no set runs, so two operations never hold one word. Outside the reset
sweep, a set waits at most three cycles and the fetch engine at most three
cycles for a set. The row of a failed writeback stays busy until its set is
accepted, and a fill of its QPN waits for the row, so the fill's test reads
the word after the set has written it.

A QP installed in ERR this way is not flushed, because the context that the
fill read is stale or unknown. No ``BSR_LK_QPERR``, ``BSR_LK_STOP`` or
``BSR_LK_RQ_FLUSH`` is sent, so ``bsr_req_comp`` never walks the record list
that the stale slice names. No STOP is needed either, because every session
and queued descriptor of ``bsr_req_tx`` pins its slot, so the QP had none
while it was not cached. The fan-out also clears the flushed bits of the transmit slice (bit
190) and the receive slice (bit 323), which a context written back in ERR
can hold. ``bsr_req_tx`` and ``bsr_resp_rx`` then take every later doorbell
of the QP as a move of the producer index only and send no flush range
(``qpc_fill_err_flush``, ``qpc_wb_stale``).

Commands
--------

One command is taken at a time. It enters the local lane and is decided in S3
like an item.

.. list-table::
   :header-rows: 1

   * - command
     - effect
   * - LOAD
     - done on a hit in a state other than RESET. A hit in RESET opens an
       evict entry with a discard row and parks the LOAD on it, so the
       context is fetched again and the LOAD replays as a hit. On a miss the
       context is fetched first. A LOAD that matches an entry whose read
       may predate it is refused until the entry closes (see Refusal)
   * - MODIFY
     - QP state = ``arg[2:0]``; a value above ERR completes with error
   * - ERROR
     - QP state = ERR (the same as MODIFY to ERR)
   * - INVALIDATE
     - if cached, wait for pins, write back, drop; done after the writeback's
       B response, with error if the write failed; done at once if not cached
   * - others
     - done with error

A MODIFY or ERROR that finds the QP in a state other than ERR and sets ERR
holds S3 for three cycles, one per error item:

.. list-table::
   :header-rows: 1

   * - step
     - item
     - queue
     - also
   * - 0
     - ``BSR_LK_QPERR``
     - ``bsr_req_comp``
     - writes the state
   * - 1
     - ``BSR_LK_STOP`` (4'd13)
     - ``bsr_req_tx``
     -
   * - 2
     - ``BSR_LK_RQ_FLUSH``
     - ``bsr_resp_rx``
     - reports done

Each item carries the QPN, the slot, state ERR, a zero body and a pin, so it
is ordered behind every item of the QP decided before the command and ahead
of every item decided after it. Each step waits for room in its queue (see
Owner queues). The command source of ``bsr_cmd_merge`` does not matter, so
the errors that ``bsr_cq`` forwards (requester errors found by
``bsr_req_comp``, responder faults) send the same three items. A command that
finds the QP already in ERR only reports done. A MODIFY to RESET that finds
the QP in a state other than ERR and RESET sends the same three items and
writes RESET.

The STOP step holds the local lane while the ``bsr_req_tx`` queue lacks room.
That queue drains without the lane, because ``bsr_req_tx`` takes every item
while its session, pin and range FIFOs have room, and their readers (the
scheduler, the pin release arbiter and the SQ flush engine) do not wait for
the cache's local lane.

Error hand-off and recreate
---------------------------

The items sent on a move to ERR start the flushes in the owners:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - unit
     - on a move to ERR
   * - ``bsr_req_comp``
     - On ``BSR_LK_QPERR``, unless its own error fence is already set, it
       sets the fence without reporting an error, disarms the QP's timer,
       and walks its records in posting order. A record that could retire
       (acknowledged, and placed for a Read or Atomic) completes as usual.
       A Read or Atomic whose responses have all arrived but are still being
       placed holds the walk until its placement ends, and then completes
       as usual. Every other record completes with status 5. After the last
       record it hands the SQ index after it to ``bsr_cq``, which sends
       ``BSR_LK_FLUSH`` to ``bsr_req_tx``. With no record the hand-off goes
       at once with the MSN as the index, because every WQE takes one SSN
       and the first WQE has SSN 1 and SQ index 0.
   * - ``bsr_req_tx``
     - ``BSR_LK_STOP`` advances the generation, which voids the queued
       descriptors of the QP, and stops its session. The later FLUSH item
       sends the range from the hand-off index to the producer index to the
       flush engine, and every later doorbell of the QP in ERR sends its
       own range.
   * - ``bsr_resp_rx``
     - ``BSR_LK_RQ_FLUSH`` starts the RQ flush, or the SRQ last-WQE event.
   * - ``bsr_timer``
     - The disarm removes a queued expiry. An expiry already past the
       timer's arbiter reaches ``bsr_req_comp`` behind the fence and is
       dropped.
   * - ``bsr_qpc``
     - Network items of the QP are dropped in S3 from the cycle the state
       is written.

A QPN is reused when firmware issues ``ERROR``, waits for the last flush
CQEs, then issues MODIFY to RESET and INVALIDATE. By then no record of the
old QP is left in ``bsr_req_comp`` and its timer is disarmed. INVALIDATE is
ordered behind every item of the QP, so parked items have replayed and wait
entries have closed, and it waits until every pin of the slot has been
returned, so no item of the old QP is left in an owner queue or an owner.
The writeback carries the fence and the flush flags to host memory, where the
new context overwrites them. A packet of the old QPN that arrives before
INVALIDATE finds the QP in RESET and is dropped. One that arrives after
INVALIDATE but before firmware has written the new context fetches the
written-back context, which is also in RESET, and is dropped. The LOAD that
ends the sequence finds that copy in RESET and discards it, so the new
context is fetched. If the packet's read is still out when the LOAD
arrives, the read may return the old copy, so the LOAD is refused until the
packet has been dropped and its entry has closed. It then finds the copy in
RESET and discards it in the same way (``qpc_load_read``).

Memory and flop budget
----------------------

.. list-table::
   :header-rows: 1

   * - storage
     - size (shipped)
     - accesses per item
   * - tags, valid, state
     - 1,024 x 13 bit flops, tags as one 128 x 9 bit array per way
     - one set read per lane, a write per fill or eviction
   * - pLRU
     - 128 x 7 bit flops
     - one update per routed item
   * - pin counters
     - 1,024 x 8 bit flops
     - one increment per routed item, one decrement per release
   * - wait entries
     - 32 entries in flops
     - one compare per item
   * - park banks
     - 2 x 128 x 456 bits, 1R1W
     - one write per parked item, one read per replayed item
   * - park links and free lists
     - 256 x 8 bit flops, 2 x 128 x 7 bit FIFOs
     - one link write and one free-list pop per parked item
   * - fill RAM
     - 128 x 512 bits (64 x 1,024), 1R1W
     - one write per read beat, one read per beat at fan-out
   * - mark RAM
     - 1,024 x 64 bits, 1R1W
     - one read and at most one write per fill or failed writeback
   * - source buffers
     - 5 x 422 and 30 x 148 bit flops
     - one write and one read per item
   * - owner queues
     - 5 x 4 x 456 bit flops
     - one write and one read per routed item

Synthesis
---------

Synthesized on its own in the 200G build (``make synth-units UNITS=bsr_qpc
BUILD=200g``), the unit has 268,817 cells, 57,359 registers, an area of
46,277.8 um\ :sup:`2` and 30 fakeregfile_128x64 macros (8 each for the fill
RAM and the mark RAM, and 7 for each park bank). It meets 2,083 ps with 58 ps
of slack with wires, clock tree and port buffers estimated for layout. The
worst path runs from the victim engine's set register (``u_victim.set_reg``)
to ``stat_evict`` (depth 14). With ideal clocks and no buffering the worst
path is −250.6 ps. The 400G build was not synthesized.

Reset
-----

Reset clears every valid bit, pin counter, wait entry, list, writeback row
and pLRU bit. Cached contexts are dropped without writeback. The mark RAM is
cleared by a sweep that writes one word per cycle from the cycle after
``rst`` falls (1,024 cycles in the shipped cache). Until it ends, fills
wait in the fetch engine and failed writebacks in their rows, and items are
looked up as usual. The QP states, the fields captured with a wait entry or
a writeback row (QPN, slot, discard and report flags) and the read error
flags of the fill are not reset. Each is written before its valid bit or
phase lets it be read. While
``rst`` is high every valid and ready output is low. An item offered in the
first cycle after reset is accepted.

Decisions left open by the architecture
---------------------------------------

* Both lanes decide in S3 in the same cycle, network first. Replays of both
  ports run through the local lane only, which keeps one entry's items in one
  lane and so in order at the owners.
* A refused item is held in the cache's own source buffer, not by the source,
  and its source is blocked until a wait entry or a park place is freed. A
  GRANT is sent back to the scheduler instead.
* The receive-WQE wait port carries the slot, and ``XRESERVE`` entries are
  kept for it.
* The park buffer is split by lane, so one lane can fill its half while the
  other half has room.
* The cache does not copy CE-marked packets to ``bsr_cc``. Only CNPs go there.
* Statistics pulses of both lanes in one cycle are merged into one pulse.
