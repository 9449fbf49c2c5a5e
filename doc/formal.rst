Formal proofs
=============

Small blocks whose faults simulation finds late are proved with SymbiYosys at
reduced sizes. The proofs cover ordering, exclusive ownership, words or
events that must be neither lost nor duplicated, and progress within a bound.
Each proof has its own folder in ``formal/`` with a ``.sby`` file and a
harness module. The harness instantiates the unit, drives its inputs freely
within stated assumptions, and checks the properties with immediate
assertions, because the Yosys front end takes no implications or sequences.

Every property is also written as concurrent SVA in
``dv/checkers/bsr_formal_twins.sv`` for the library blocks and the pin
counter, and in ``dv/checkers/bsr_unit_twins.sv`` for the units. The twins
are bound to the same modules, so they run in every simulation at the
shipped sizes. The twin of the completion order keys its lists by QPN
rather than by slot, because records survive the eviction of a slot.

Results
-------

The figures below are from three runs of ``/usr/bin/time -v make formal`` on
a machine shared with other jobs, at a load of 40 to 70. Every proof passed
in each run. The run on commit 37274ec took 4 min 53 s of wall time and
194 s of CPU time, and the run on commit 5a82a2c took 4 min 59 s and 187 s.
Both peaked below 500 MB. The run on commit fcb07a9 took 2 min 58 s without
the atomic unit proof, whose time is from a run on commit 72d158a, which
added its read-after-write rule. The time of a proof includes its
elaboration and is the one that ``formal/run.sh`` printed, and a range spans
the three runs. State bits count the flops and the memory bits of the
flattened proof model, harness included.

==================  ====================================================  ==========  =================  ===========  ======
Proof               Size                                                  State bits  Depth              Time         Result
==================  ====================================================  ==========  =================  ===========  ======
``arb_rr``          ``bsr_arb_rr``, N 6                                   31          unbounded (pdr)    1 to 2 s     pass
``cmd_merge``       ``bsr_cmd_merge``, shipped widths                     6           unbounded (pdr)    0 to 2 s     pass
``dma_wdone``       ``bsr_dma_wdone``, NWR 2, TAG_W 2, ID_W 1,            168         bounded, 12        22 s, one    pass
                    WIN_LOG2 2                                                        cycles             run
``fifo``            ``bsr_fifo``, WIDTH 4, DEPTH 4                        46          unbounded (pdr)    3 to 5 s     pass
``fifo_packed``     ``bsr_fifo_packed``, WIDTH 4, PACK 2, DEPTH 4         80          unbounded (pdr)    3 to 5 s     pass
``fifo_ram``        ``bsr_fifo_ram``, WIDTH 4, DEPTH 4                    64          unbounded (pdr)    8 to 10 s    pass
``mpt_check``       ``bsr_mpt_check``, shipped widths                     1,709       unbounded (k 6)    12 to 17 s   pass
``qpc_park``        ``bsr_qpc_park``, WAITS 2, WAYS 2, PARK 4             2,819       unbounded (k 2)    9 to 16 s    pass
``qpc_pins``        ``bsr_qpc_pins``, SLOTS 4, RELEASERS 6, PIN_W 3       55          unbounded (pdr)    9 to 15 s    pass
``qpc_victim``      ``bsr_qpc_victim``, SETS 4, WAYS 4, WAITS 2, QPN_W 4  54          unbounded (pdr)    3 to 4 s     pass
``req_comp``        ``bsr_req_comp``, NUM_SLOTS 2, NUM_REC 4              17,572      bounded, 16        90 to 176 s  pass
                                                                                      cycles (abc bmc3)
``resp_rd_atomic``  ``bsr_resp_rd_atomic``, NUM_ATOMIC 2, NUM_JOBS 4      25,548      unbounded (k 3)    5 to 11 s    pass
``resp_rx_exec``    ``bsr_resp_rx_exec``, shipped widths                  0           unbounded (k 1)    10 to 17 s   pass
``resp_rx_srq``     ``bsr_resp_rx_pipe``, NUM_SRQ 1024, SRQ_W 4,          13,284      unbounded (k 3)    2 to 4 s     pass
                    NUM_SLOTS 2, POOL_SIZE 4
==================  ====================================================  ==========  =================  ===========  ======

The atomic unit's state bits are mostly its 128-entry RAM of atomic facts,
which keeps its macro form. The execute stage of the responder has no state.

Running the proofs
------------------

To run every proof, use::

    formal/run.sh

To run some of them, give their folder names, for example
``formal/run.sh fifo arb_rr``. Each proof runs in ``build/formal/NAME`` and
writes its log to ``build/formal/NAME.log``. The script prints one line per
proof and ends with a count of passed and failed proofs. It exits with a
non-zero status when a proof fails, ends in an error, gives no result, or
runs past ``FORMAL_TIME_LIMIT`` seconds (600 by default). A missing tool is a
failure.

To run one proof by hand, run sby from the repository root, because the file
lists in the ``.sby`` files are relative to it::

    sby -f -d build/formal/fifo formal/fifo/fifo.sby

An unbounded proof uses the ``abc pdr`` engine, or k-induction with
``smtbmc`` and yices, where the table gives k as the induction depth. A
bounded proof uses ``smtbmc`` with yices, or ``abc bmc3`` where the table says
so, and states its depth in cycles from reset. After a failure, the
counterexample is in ``build/formal/NAME/engine_0/trace.vcd``.

Common harness rules
--------------------

Every harness assumes reset in the first cycle. The FIFO, arbiter, command
merge and pin counter harnesses also allow reset at any later cycle, and
their own tracking state is reset with the unit. The responder's execute
stage is combinational, so its checker has no clock or reset and each
proof step stands alone. The unit harnesses added with it (memory check,
park buffer, victim choice and atomic unit) also allow reset at any later
cycle. The write completion harness
holds reset low after the first cycle, because reset abandons writes that the
host interconnect would still answer.

A property stated for "a picked word" or "a picked write" is checked for one
word or write chosen freely by the solver. Because the choice is free, the
property holds for every word or write.

Required properties
-------------------

The table lists the properties that the design must have proved, the proof
that holds each, and its twin in ``dv/checkers``. A property counts as proved
only when its proof is unbounded and passes. A bounded proof shows the
property for its stated number of cycles from reset and no further, so it is
listed as not proved. An unbounded proof that ends undecided fails
``make formal``. The proofs run at the reduced sizes of the results table,
and the twins check the same properties at the shipped sizes in every
simulation, including every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 30 16 18 36

   * - Property
     - Proof
     - Twin assertions
     - Status
   * - ``bsr_req_comp`` completes the WQEs of a QP in posting order
     - ``req_comp``
     - ``a_free_in_order``, ``a_complete_freed``
     - Not proved. Bounded to 16 cycles from reset, with two slots and four
       records.
   * - ``bsr_req_comp`` frees each record once
     - ``req_comp``
     - ``a_record_unowned``, ``a_free_in_order``
     - Not proved. Bounded as above.
   * - ``bsr_resp_rx`` binds each RQ and SRQ WQE index once
     - ``resp_rx_exec``, ``resp_rx_srq``
     - ``a_rq_bind``, ``a_srq_bind``, ``a_rq_cons_moves``,
       ``a_srq_cons_moves``, ``a_srq_word``
     - Proved for the execute stage at the shipped widths, and for the SRQ
       word that the pipeline hands it. The hand-over of the RQ consumer
       index through the context RAM and its bypasses is not proved.
   * - ``bsr_resp_rx`` classifies the 24-bit PSN by the modular half-window
       rule for every pair of PSN and expected PSN
     - ``resp_rx_exec``
     - ``a_psn_one_class``, ``a_psn_class``, ``a_psn_unchecked``,
       ``a_psn_old_holds``, ``a_epsn_moves_on_new``
     - Proved at the full 24 bits, for every pair.
   * - ``bsr_mpt`` grants access only inside the region, with its PD and
       the rights asked for
     - ``mpt_check``
     - ``a_grant_rules``, ``a_grant_exact``, ``a_zero_ok``,
       ``a_refused_blank``
     - Proved for ``bsr_mpt_check`` at the shipped widths. The page-list
       read and the translation cache are not covered.
   * - ``bsr_resp_rd_atomic`` never holds two Atomics on one address
     - ``resp_rd_atomic``
     - ``a_no_overlap``, ``a_alloc_free``
     - Proved with two table entries.
   * - ``bsr_resp_rd_atomic`` executes each Atomic once
     - ``resp_rd_atomic``
     - ``a_load_waiting``, ``a_read_once``, ``a_write_once``,
       ``a_read_after_write``
     - Proved with two table entries.
   * - ``bsr_qpc`` replays each parked item once and in arrival order
     - ``qpc_park``
     - ``a_replay_once``, ``a_replay_order``, ``a_nothing_lost``
     - Proved for ``bsr_qpc_park`` with two wait entries and four park
       places.
   * - ``bsr_qpc`` never chooses a pinned slot as a victim
     - ``qpc_victim``, ``qpc_pins``
     - ``a_victim_unpinned``, ``a_victim_unowned``, and the pin counter
       twin
     - Proved for ``bsr_qpc_victim`` with four sets of four ways, and for
       the pin counters that drive its pin inputs.
   * - ``bsr_dma`` passes the completed-write number only within the write
       window and after each write's response
     - ``dma_wdone``
     - ``t_b_open``, ``t_done_after_complete``, ``t_error_owner``,
       ``t_done_moves``
     - Not proved. Bounded to 12 cycles from reset, with two IDs and a
       window of 4 writes.

FIFOs
-----

The three FIFOs (``bsr_fifo``, ``bsr_fifo_ram`` and the packed
``bsr_fifo_packed``, which keeps several entries in one RAM word) share one
scoreboard, ``formal/common/bsr_fifo_tags.sv``. It
uses the two-tag method. Two free inputs pick a word A and a later word B as
they are pushed. For each tagged word the scoreboard records its data and the
number of words ahead of it, and it counts that number down on every pop. The
pop at which the number is zero is the tagged word's own pop.

=================================  ============================================
Property                           Check
=================================  ============================================
Count within bounds                ``count`` is at most DEPTH and equals pushes
                                   less pops since reset
No push when full                  ``s_ready`` is low while ``count`` is DEPTH
Nothing lost                       A tagged word still inside has fewer words
                                   ahead of it than ``count``
Nothing duplicated, data kept      At the tagged word's own pop, ``m_data``
                                   equals the recorded data
Order kept                         B leaves only after A has left
Valid only with a word             ``m_valid`` implies a non-zero ``count``
=================================  ============================================

For ``bsr_fifo`` the harness also checks that ``m_valid`` equals
``count != 0``. For ``bsr_fifo_ram`` only the implication holds, because a
word is counted while it is still being read from the RAM.

In simulation, tag A takes the next push whenever both tags are free, and tag
B takes the next push while A is inside.

Round-robin arbiter
-------------------

======================  ======================================================
Property                Check
======================  ======================================================
One grant               ``grant`` has at most one bit set
Only to a requester     ``grant & ~req`` is zero
Work conserving         A non-zero ``req`` gives a non-zero ``grant``
Progress within N - 1   A requester that keeps its request is passed over by
                        at most N - 1 accepted grants
======================  ======================================================

With ``accept`` high in every cycle, as in ``bsr_qpc_pins``, a requester is
therefore granted within N cycles. The bound is exact: the same harness with
a limit of N - 2 passes fails.

Command merge
-------------

The harness assumes that the command side answers each accepted command with
exactly one done, and never before the command is taken.

=============================  ================================================
Property                       Check
=============================  ================================================
One command outstanding        ``m_cmd_valid`` stays low while a command waits
                               for its done
Done goes to its owner         ``m_csr_done_valid`` is high exactly when a done
                               arrives for a command taken from the register
                               block, with ``s_cmd_done_err`` passed through
One command per request        A request is taken from at most one source in a
                               cycle, and a taken request is the command
                               issued in that cycle
Error request kept             A taken error request issues an ERROR command
                               for its QPN with the error state as argument
Errors first                   With no command outstanding and
                               ``m_cmd_ready`` high, a waiting error request
                               is taken
=============================  ================================================

Write completion
----------------

The harness numbers writes in issue order, as ``bsr_dma_wr`` does, gives each
write a free AWID, and issues only while ``win_full`` is low. The B channel
answers each open write once,
with any response, in issue order within an ID and in any order across IDs,
and holds ``bvalid``, ``bid`` and ``bresp`` until the handshake. The error
ready inputs are free.

=============================  ================================================
Property                       Check
=============================  ================================================
Done only after completion     ``m_wr_done_seq`` passes the picked write only
                               after its B response (the one that follows the
                               responses of every earlier write of its ID) has
                               arrived and, for SLVERR or DECERR, after its
                               client has taken the error
Error to its owner             The picked write's error is presented only to
                               its issuing client, with its tag, and only
                               after its errored B response
Done advances                  While ``m_wr_done_seq`` equals the picked write
                               and that write is complete, it moves on within
                               2 cycles
=============================  ================================================

The proof shrinks the tracker to two IDs and a window of 4 writes. At 12
cycles the bound reaches a full window, the reuse of every slot, an ID list
that empties and fills again, and two responses of one ID in consecutive
cycles. The proof is bounded because a deeper bound took too long here. With
a window of 8 writes, step 12 took about four minutes and step 13 had not
finished after five, and the ``abc bmc3`` engine took about five times longer
at each step. Longer runs are left to simulation, where the twins run. In a
copy of the RTL that takes every response's slot from the head register,
without the forwarded RAM word, or that drops the forwarding of a write
appended to the slot being read, the proof fails at step 6.

Pin counters
------------

The harness assumes that a releaser asks only for pins that it holds: the
number of valid release requests for a slot never exceeds the pins taken on
that slot less the releases already accepted. It also keeps each count below
the top of its range.

=============================  ================================================
Property                       Check
=============================  ================================================
At most two releases a cycle   Never more than two requests are granted
Every release lands once       Each counter equals the pins held plus the
                               releases accepted in the previous cycle
No underflow                   A counter is never below the releases landing
                               on it
``pinned`` correct             ``pinned`` is set exactly when the count is not
                               zero
=============================  ================================================

The simulation twin has no access to the counters, so it checks ``pinned``
for every slot touched in the previous cycle, together with the release and
underflow rules.

Memory key check
----------------

The protection rule of the memory table is held by ``bsr_mpt_check``, the
four-stage pipeline between the table read and the translation cache. The
harness drives every input freely, including the 256-bit table entry, so
the proof covers every key, PD, access mask, address, length, region bound
and page size at the shipped widths. It recomputes the rule at full width
(a 65-bit offset from the region start and a 66-bit end) and delays the
result by the pipeline latency of four cycles.

==============================  ===============================================
Property                        Check
==============================  ===============================================
Grant within the rules          A granted check of non-zero length has a valid
                                entry with its key tag, the entry's PD, every
                                right asked for, and ``va`` to ``va + len``
                                inside ``[region start, region start +
                                region length]``
Grant exactly when allowed      A check of non-zero length is granted exactly
                                when the rules above hold and, for a paged
                                region, the page shift lies in 12 to 21
Zero length                     A zero-length check is granted and, like every
                                refused check, gives no address and no room
Flat address                    A granted flat check gives the region base
                                plus the offset, with the room left in its
                                4 KB page
Page-list position              A granted paged check gives the page index,
                                the offset in the page, the page mask and the
                                room left in the page, all from the offset
                                plus the region start's own page offset
==============================  ===============================================

The pipeline has no feedback, so induction at depth 6 closes the proof. The
page-list read and the translation cache (``bsr_mpt_xlc``, 512 lines in
RAMs) are not covered. They turn the page index into a host page, which the
MPT unit tests check in simulation.

Responder PSN classes and WQE binds
-----------------------------------

The PSN rule and the receive WQE bind are both decided by
``bsr_resp_rx_exec`` and the item logic inside it (``bsr_resp_rx_item``).
Both are combinational, so the proof is a single step at the shipped
widths over every input, including the full 24-bit PSN and expected PSN.
The checker is bound into ``bsr_resp_rx_exec``, which is the top of the
proof. The receive WQE pool and fetch around it are not part of the proof.

A PSN is new when it equals the expected PSN, a duplicate when the distance
back from the expected PSN, modulo 2^24, lies in 1 to 2^23, and out of
sequence when the distance forward lies in 1 to 2^23 - 1. The reference
computes both distances apart from the RTL's single subtraction.

=============================  ================================================
Property                       Check
=============================  ================================================
One class                      Every PSN pair is in exactly one class
Classes counted                For a network item of a live QP that reaches
                               the check, ``stat_dup`` and ``stat_oos`` follow
                               the rule, and they stay low for every other
                               event
Old PSNs change nothing        A duplicate or out-of-sequence PSN leaves the
                               expected PSN alone and binds no WQE, and an
                               out-of-sequence PSN issues no job
Expected PSN moves on new      The expected PSN changes only for a new PSN
RQ bind                        A bind on a QP without an SRQ happens only for
                               a new PSN with a WQE posted, reports the
                               consumer index as the WQE index and moves the
                               consumer index on by exactly one
SRQ bind                       The same for a valid SRQ, on the SRQ's own
                               consumer index, and never together with an RQ
                               bind
Consumer moves only by a bind  The RQ consumer index changes only at a bind or
                               a flush range, and the SRQ consumer index only
                               at a bind or an SRQ table write
Long packets refill at once    An RQ bind without a fault, of a packet of 256
                               bytes or more, with a full window posted, a
                               window count of 1 to ``RQ_WINDOW`` and credits
                               for every missing WQE, requests them all and
                               leaves the window count at ``RQ_WINDOW``
=============================  ================================================

The simulation twin does not carry the last property. The proof fails on a copy of the RTL
in which long packets wait for a quarter window like short ones.

The execute stage has no clock, so its simulation twin is bound to
``bsr_resp_rx`` and reads the stage's signals through the instance
``u_exec``.

Together these give that each RQ or SRQ index is bound once per pass of its
ring, given that the pipeline hands the execute stage the current context
and SRQ words. That hand-over (the context and SRQ RAMs with their bypasses
in ``bsr_resp_rx_pipe``) is outside the proof.

Park buffer
-----------

``bsr_qpc_park`` keeps the items that wait for a context fill as one linked
list for each wait entry, in two banks with a free-index FIFO each. The
harness numbers the items of each entry in arrival order (the net item of a
cycle ahead of the local item of the same entry) and writes the number into
the low bits of the item. It appends only while the unit shows room.

=============================  ================================================
Property                       Check
=============================  ================================================
Replayed once                  A replay handshake takes an item that its entry
                               still holds
Arrival order                  The replayed item carries the next number of
                               its entry
Nothing lost                   Each entry's list count plus its staged item
                               equals the items appended less the items
                               replayed, and ``list_empty`` is set exactly
                               when the list count is zero
=============================  ================================================

The proof uses k-induction at depth 2 with helper invariants, which are
asserted and proved as well: every park index is in exactly one place
(unused, in its bank's free FIFO, in one list or staged), each list reaches
its tail after count - 1 links, the numbers along a list are consecutive,
and the free FIFOs' own counters agree.

The twin keeps the items of each entry in a queue and checks the list counts
against it (``a_nothing_lost``). With the empty flag of a copy of the RTL
compared against all ones instead of zero, ``qpc_random`` fails on that
assertion.

Victim choice
-------------

``bsr_qpc_victim`` checks the chosen slot again in its commit cycle. The
harness drives the table state, pins and wait entries freely.

=============================  ================================================
Property                       Check
=============================  ================================================
Never pinned                   A committed slot is not pinned and gets no pin
                               in the commit cycle
Never owned                    A committed slot is held by no other wait entry
                               that owns a slot, by neither allocation of the
                               cycle, and is not committed while an install
                               is busy or, when it holds a QP, while the
                               gather row is taken
Still wanted                   The committing entry is still valid and waits
                               for a victim, or for an eviction while idle,
                               and the committed slot is its set and way
=============================  ================================================

Out-of-range selects in the unit's tree walk are left free in the proof
(``setundef -anyseq``), which can only make the proof harder.

Atomic unit
-----------

``bsr_resp_rd_atomic`` holds every Atomic in flight in a small table, from
its read of the host word to its result. An Atomic that finds its word in
use waits in the list of that entry and is loaded into it when the entry's
writes are done. The proof runs with two table entries and the 200G data
width. The harness lets the host answer each atomic read once, in one beat,
and only after the read was issued. A loaded Atomic takes the entry from the
load state rather than by a new allocation, and the harness then starts its
counts afresh, as it does for a new Atomic.

The harness numbers the host writes as the DMA unit does. The next number
moves on by one for each write that the unit issues and by up to three more
in any cycle for the writes of other clients. The done number moves on freely
but never passes the next number, and the two never lie more than 1,024
writes apart. For each entry the harness records the number of its last
value or ring write and sets a flag once the done number has passed it. The
flag is used instead of the raw difference of the numbers, because that
difference wraps after 32,768 further writes while a loaded Atomic waits for
the read port. Every other input is free.

=============================  ================================================
Property                       Check
=============================  ================================================
No overlap                     Two entries in flight never hold the same
                               8-byte word
Entry free when taken          A new Atomic takes only a free entry
Load only a waiting entry      A waiting Atomic is loaded only into an entry
                               in the load state
Read once                      An entry reads the host word once for each
                               Atomic it holds, counted again from each
                               allocation and each load
Write once, after the data     An entry writes the new value at most once for
                               each Atomic it holds, and only after its read
                               data has arrived
Read after the last write      An Atomic loaded from a waiting list reads the
                               host word only after the last write of its
                               entry has had its response
=============================  ================================================

Helper invariants tie each entry's state to the reads, writes and read data
counted by the harness, and to the two compute stages and the held read and
write requests. A further invariant holds every entry whose last write is
still open in the ring-write or wait state, with the RTL's copy of the write
number equal to the harness's and that number between the done and next
numbers. The 128-entry RAM of atomic facts keeps its macro form and is not
mapped to flops. With the sequence check of the wait state removed from a
copy of the RTL, a bounded run of the same harness fails the read-after-write
assertion at step 12. With only the sign test of that check removed from a
copy, ``resp_rd_smoke_atomic_wait`` fails on ``a_read_after_write`` of the
twin.

Requester completion order
--------------------------

The records of a QP form a list that spans the slice, record and link RAMs,
the forwarding of the pipeline, the walk queue and the free list, so the
proof takes the whole of ``bsr_req_comp`` as its top, with two slots and
four records. The harness names each slot's QP after the slot, fills each
slot once with the slice of a new QP (a free start PSN and every other
field zero) and only then lets appends, items and payload failures name it.
Every other input is free, so items cover ACKs, NAKs of every kind, RNR
NAKs, TIMER items, placement results, rewinds and the QP error item, in any
order and with any PSN and MSN. The harness keeps the records of each QP in
the order in which their appends were taken, with the SQ index of each.

=============================  ================================================
Property                       Check
=============================  ================================================
Record not in use              An append takes a record that no WQE holds
Freed in posting order         A freed record is the oldest record of its QP,
                               so no record is freed twice or passed over
Completion of the freed WQE    A completion request is made only together with
                               the free of its record, and carries that
                               record's SQ index
=============================  ================================================

The proof is bounded at 16 cycles from reset. A cover run of the same harness
(``formal/req_comp/req_comp_cover.sby``, run by hand with sby) reaches the
first completion and the first error completion at step 9, a REWIND at
step 10 and a third freed record at step 10, so the bound allows several
appends, retirements, walk steps and a flush. Each step took about twice as
long as the one before. With ``smtbmc`` and yices step 15 alone took 130 s,
and with ``abc bmc3`` step 16 had not finished after two minutes, so the
depth is kept at 16 steps (0 to 15) to keep ``make formal`` short. With the retired
record taken from the tail instead of the head in a copy of the RTL, the
proof fails at step 10.
The proof starts with reset only, has no writeback or second fill of a slot,
and shows that a record is freed at most once. That every record is
eventually freed is left to simulation, where the top-level tests drain
every completion.

Responder SRQ word
------------------

The execute stage of ``bsr_resp_rx`` reads one SRQ word for every event and
writes it back only when it changes it. The proof shows that the word that
the execute stage sees (``ev_srq``) always equals the word that the SRQ
table holds at that SRQ number. Its top is ``bsr_resp_rx_pipe``, whose SRQ
write enable and word come from the execute stage, so they are free inputs
of the proof and every behaviour of the execute stage is covered. The table
keeps its 1,024 entries, so that the SRQ numbers do not alias, and the
words are cut to 4 bits so that the RAM is built from flops. The proof
closes by induction at depth 3. With the one-entry bypass of the read stage
removed from a copy of the RTL, it fails.

Because the word equals the stored one, a write of the unchanged word
leaves the table as it was, which is why mutant m009 survives every test
(see ``doc/mutants.rst``).

Netlist check
-------------

``make equiv-unit`` synthesizes every unit of ``bsr_top`` with the
parameters of its instance and proves each netlist equal to its RTL with the
equivalence checker (``make equiv-unit UNIT=bsr_mpt`` checks one unit). The
script and its settings are described in ``tools/README.rst``, and the
results are in ``doc/synthesis.rst`` (section Equivalence of the units). It
is not part of ``make formal`` or CI, because synthesis and the checks of
all units take more than an hour.

Timer deadline rule
-------------------

The deadline rule of ``bsr_timer`` is computed inline with the tick phase, the
32 banks and the scan. The unit has no smaller block that holds the rule, so
it has no proof here. At 512 QPs the timer still holds about 1,500 register
cells, and the check needs several ticks of cycles, which is beyond a
bounded proof of a few minutes. In simulation, the timer unit test measures
the fire time of every timer against its expiry.
