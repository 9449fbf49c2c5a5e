QP scheduler
============

The scheduler (``bsr_sched``) turns send queue doorbells into transmit
grants. It keeps a two-bit state for each of the 65,536 QPs and a FIFO of
ready QPNs, and it hands the QP at the head of that FIFO a grant of
``cfg_quantum`` bytes. Because a QP enters the FIFO only when it has no grant
and is not already queued, each QP holds at most one grant, and so at most
one transmit session runs per QP.

Ports
-----

=====================  =========  ==================================================
Port                   Direction  Use
=====================  =========  ==================================================
``s_db_*``             in         SQ doorbells (``BSR_DB_*``), target is the QPN and
                                  value the producer index
``s_sess_*``           in         Session ends and wakes from ``bsr_req_tx``
``cfg_quantum[23:0]``  in         Grant size in bytes
``m_local_*``          out        SQ_DB and GRANT items to local input 0 of the cache
=====================  =========  ==================================================

Session-end status values are 0 (idle, the SQ is empty), 1 (more work, quantum
spent), 2 (blocked on a record or ORD credit) and 3 (wake).

Operation
---------

Doorbells and session ends share one event pipeline and are taken at one per
cycle, alternating when both wait. An event reads the QP's state word in the
first cycle and writes it back in the second. The state RAM is 4,096 words of
32 bits (16 QPs a word) behind ``bsr_ram_1r1w``, so every event costs one read
and one write. The word written in the previous cycle is kept in a register
and bypasses the RAM read, so events for the same word can follow back to
back.

=================  ===============  =====================  ===================
State              Doorbell         Session end            Wake
=================  ===============  =====================  ===================
idle               active, queued   (not expected)         active, queued
active             active with DB   idle: idle             active with DB
                                    more: active, queued
                                    blocked: blocked
active with DB     active with DB   idle or more: active,  active with DB
                                    queued
                                    blocked: blocked
blocked            blocked          (not expected)         active, queued
=================  ===============  =====================  ===================

"Active" covers both a QP waiting in the ready FIFO and a QP holding a grant.
The scheduler does not tell them apart, because that would need a state write
for every grant. The cost is that a doorbell which arrives while the QP waits
in the FIFO marks it "with DB", and the QP then gets one more grant after its
session ends idle. That session finds the SQ empty and ends at once.

Every doorbell is forwarded as an SQ_DB item in the cycle it leaves the event
pipeline, whatever the QP's state. The enqueue that the doorbell causes happens
in the same cycle, and grants come from the FIFO afterwards through the same
output FIFO, so ``bsr_req_tx`` always sees a producer index before the grant
that it caused. When a doorbell and a grant are both ready, the doorbell goes
first.

The ready FIFO holds 65,536 QPNs in a ``bsr_fifo_ram``. Taking the next QP is
a FIFO pop, so weighted round-robin needs no search. The weight is applied in
``bsr_req_tx``, which reads the QP's weight byte from its context and
multiplies the granted quantum by it (a weight of zero counts as one). Every
ready QP thus gets one turn per round with a byte budget in proportion to its
weight.

Reset
-----

After reset the scheduler writes every state word to idle, one word a cycle,
and takes no doorbell or session end during those 4,096 cycles. The ready
and output FIFOs start empty.

Not built yet
-------------

The pacing calendar is not built. The session-end message already carries
``resume`` and ``paced``. A paced end is treated as "more" and ``resume`` is
ignored. The calendar will hold paced QPs until their tick and then enqueue
them as a wake does. ORD blocking is decided in ``bsr_req_tx`` at WQE starts
and reaches the scheduler as an ordinary blocked end.

Verification
------------

The unit test ``tb_bsr_sched`` keeps a reference model of the states and of
the ready FIFO, fed with the events in the order the scheduler accepts them,
and checks every SQ_DB and GRANT item against it. A stand-in for
``bsr_req_tx`` consumes producer indices a few at a time and ends sessions as
idle, more or blocked, and wakes blocked QPs later.

=========================  ==================================================
Phase                      Checks
=========================  ==================================================
State sweep                No doorbell is taken in the first 4,096 cycles
Fairness                   8 busy QPs: every window of 8 grants holds each
                           QP once
Doorbells while granted    3,000 doorbells on 64 QPs with output
                           backpressure, all work consumed
Blocked and woken          30% of sessions end blocked, all work consumed
All QPs                    One doorbell on each of the 65,536 QPs, granted in
                           QPN order
Corner QPNs                QPs 0 and 65,535 interleaved
=========================  ==================================================

Each grant is also checked to come after the SQ_DB of the doorbell that made
the QP ready, and no QP may hold two grants. The checker
``bsr_sched_checker`` asserts the stream rules on all three interfaces, that
nothing is taken during the sweep, that a session ends only for an active QP,
and that the ready and output FIFOs never overflow.
