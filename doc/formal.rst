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
``dv/checkers/bsr_formal_twins.sv``. The twins are bound to the same modules,
so they run in every simulation at the shipped sizes.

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

An unbounded proof uses the ``abc pdr`` engine. A bounded proof uses
``smtbmc`` with yices and states its depth in cycles from reset. After a
failure, the counterexample is in ``build/formal/NAME/engine_0/trace.vcd``.

Common harness rules
--------------------

Every harness assumes reset in the first cycle. The FIFO, arbiter, command
merge and pin counter harnesses also allow reset at any later cycle, and
their own tracking state is reset with the unit. The write completion harness
holds reset low after the first cycle, because reset abandons writes that the
host interconnect would still answer.

A property stated for "a picked word" or "a picked write" is checked for one
word or write chosen freely by the solver. Because the choice is free, the
property holds for every word or write.

Results
-------

All proofs were run with ``formal/run.sh`` on one core. Times include
elaboration.

===============  ===============================================  =================  ==========  ======
Proof            Size                                             Kind               Time        Result
===============  ===============================================  =================  ==========  ======
``fifo``         ``bsr_fifo``, WIDTH 4, DEPTH 4                   unbounded (pdr)    4 s         pass
``fifo_ram``     ``bsr_fifo_ram``, WIDTH 4, DEPTH 4               unbounded (pdr)    3 to 6 s    pass
``arb_rr``       ``bsr_arb_rr``, N 6                              unbounded (pdr)    2 s         pass
``cmd_merge``    ``bsr_cmd_merge``, shipped widths                unbounded (pdr)    1 s         pass
``dma_wdone``    ``bsr_dma_wdone``, NWR 2, TAG_W 2, ID_W 1,       bounded, depth 16  56 s        pass
                WIN_LOG2 3
``qpc_pins``     ``bsr_qpc_pins``, SLOTS 4, RELEASERS 6, PIN_W 3  unbounded (pdr)    5 to 6 s    pass
``fifo_packed``  ``bsr_fifo_packed``, WIDTH 4, PACK 2, DEPTH 4    unbounded (pdr)    12 s        pass
===============  ===============================================  =================  ==========  ======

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

The harness numbers writes in issue order, as ``bsr_dma_wr`` does, and issues
only while ``win_full`` is low. The B channel answers each open write once,
with any response, in issue order within an ID and in any order across IDs,
and holds ``bvalid``, ``bid`` and ``bresp`` until the handshake. The error
ready inputs are free.

=============================  ================================================
Property                       Check
=============================  ================================================
AWID laps bounded              An issued AWID has fewer writes open than the
                               window has laps (``2**(WIN_LOG2 - ID_W)``)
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

The proof shrinks the tracker to two IDs and a window of 8 writes, which
keeps four laps per ID as in the shipped 1,024-write window on 256 IDs. At
16 cycles the bound reaches a full window and the reuse of an ID after its
fourth lap. The proof is bounded because neither the unbounded engine nor a
deeper bound finished here. At four IDs and 16 writes the PDR engine had not
converged when it was stopped after about a minute, and at the size above a
run to depth 24 was stopped while it checked step 16, because each step
took two to three times as long as the one before. Longer runs are left to simulation, where
the twins run. With the lap counter of a copy of the RTL held instead of
incremented, the proof fails at step 7.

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

Timer deadline rule
-------------------

The deadline rule of ``bsr_timer`` is computed inline with the tick phase, the
32 banks and the scan. The unit has no smaller block that holds the rule, so
it has no proof here. At 512 QPs the timer still holds about 1,500 register
cells, and the check needs several ticks of cycles, which is beyond a
bounded proof of a few minutes. In simulation, the timer unit test measures
the fire time of every timer against its expiry.
