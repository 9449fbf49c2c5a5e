Model checking
==============

The ordering and replay rules of the reliable-connection protocol, and the
lookup rules of the context cache, are checked with the Murphi model checker
rumur before the matching RTL is written. There are two models in ``model/``:

* ``gbn.m`` is a message-level model of one requester, one responder and the
  two links between them.
* ``qpc_pipe.m`` is a cycle-level model of the context cache's two lookup
  ports, its wait entries and the owning unit's read, execute and write
  stages.
* ``progress.m`` is a model of the cache's lanes and owner queues together
  with the units around the transmit loop, which checks that every item is
  eventually taken.

Every rule in both models comes from the InfiniBand chapter "SQ Logic Can Use
MSN to Complete WQEs" and the engine's architecture. Where those left a choice
open, the choice is listed under "Decisions" below, and it belongs in the
design specification.

Running the models
------------------

``make model`` checks every ``model/*.m``. To run one by hand, for example
``gbn.m``, use::

    mkdir -p build/model
    rumur model/gbn.m --output build/model/gbn.c
    gcc -O2 -mcx16 -o build/model/gbn build/model/gbn.c -lpthread
    timeout 300 build/model/gbn

The verifier takes no options. It prints its progress, then ``No error
found`` and exits with status 0, or prints a trace and exits with a non-zero
status. A run that hits the five-minute limit is a failure. Both models pass
with rumur's default stuttering deadlock check. Each model has a ``rest`` rule
that is enabled only once all work has finished, so the finished state is not
reported as a deadlock.

To get more than one trace from a broken model, pass ``--max-errors 5`` to
rumur. Use ``--counterexample-trace full`` to print whole states.

Results
-------

The runs below were made with the commands above on an 8-thread machine,
using rumur v2025.02.02 and the default thread count.

============== ============ ============== ============
Model          States       Rules fired    Time
============== ============ ============== ============
``gbn.m``      3,939,156    17,844,734     34 s
``qpc_pipe.m`` 113,351      852,546        12 s
``progress.m`` 588,956      2,400,320      11 s
============== ============ ============== ============

All three runs report no error. The time includes the liveness pass. The
``progress.m`` row comes from ``make model`` run on two cores after the
firmware ERROR and its STOP step were added to the model. In that run
``gbn.m`` took 56 s and ``qpc_pipe.m`` 14 s, with the same state counts as
above.

Protocol model (gbn.m)
----------------------

Contents and size
~~~~~~~~~~~~~~~~~

The send queue is a ring of two slots, so the four WQEs reuse slots. The
workload is fixed and is posted in this order:

===== ========= ======= ===============================
SSN   Kind      PSNs    Notes
===== ========= ======= ===============================
1     Send      2       first and last packet
2     Read      3       three response packets
3     Atomic    1       answered from the replay entry
4     Send      1       only packet
===== ========= ======= ===============================

PSNs are 3 bits wide (window 8, half window 4). There are two start states for
the PSN (0 and 6), so one run wraps inside the Read, and two RNR settings
(a count of 1, and 7 for unlimited). The retry count is 2.

Each link holds two packets and never reorders. A run may contain two channel
faults, each of which drops or duplicates the packet at the head of either
link. The host posts the two receive WQEs at any time, so a Send can find the
receive queue empty. The retry timer and the RNR timer are nondeterministic
events. The retry timer can fire whenever a started WQE is unretired and no
RNR wait is in progress.

Properties
~~~~~~~~~~

=============================================== ==============================
Property                                        Checked as
=============================================== ==============================
Completions in posting order                    assertion and invariant
Each receive WQE consumed once                  assertion at bind
A WQE that completes successfully was executed  assertion at completion
exactly once (Send, Atomic) or read (Read)
A response is matched to the WQE that asked     assertion (ghost WQE number)
for it, across PSN wrap                         in every packet
The ack cursor never passes missing read or     invariant
atomic data
Outstanding PSNs stay within half the window    invariant
The transmitter never fetches a reused slot     assertion
Faults alone never exhaust the retry counter    invariant
Every posted WQE completes                      liveness
No deadlock                                     rumur deadlock check
Unexpected messages                             ``error`` statements
=============================================== ==============================

The fault invariant holds because the retry count exceeds the fault budget.
An error completion is only legal after the retry timer fired while a packet
was still in flight (a premature timeout), or after the RNR counter ran out.
This property is what catches rules that cost extra retries for one loss.
The liveness property alone cannot, because an exhausted counter also
completes every WQE.

Cover statements confirm that the run reaches a wrap of the outstanding
range, a replayed atomic, a Read retried mid-range, an RNR wait, a run where
everything succeeds and an error completion.

What it leaves out
~~~~~~~~~~~~~~~~~~

* RDMA Write, which behaves as a Send that consumes no receive WQE.
* MSN wrap, 24-bit PSNs and messages longer than three packets. The 3-bit
  space keeps the same half-window arithmetic.
* More than one QP, and more than one Atomic outstanding. One replay entry
  per QP is only enough if the requester never has two atomics outstanding
  (see the decisions).
* Data contents and placement writes. Writes are treated as instantaneous, so
  a NAK never waits for them.
* Timer values. Every timeout is possible at any time.
* NAKs other than sequence error and RNR, such as remote access errors.
* Runs with more than two faults. The fault invariant only holds while the
  fault budget is no larger than the retry count, which is 2.

Decisions
~~~~~~~~~

These are the choices that the rules left open. The model checks them as
stated.

#. A request whose PSN is 1 to 3 above the expected PSN is out of sequence.
   One that is 1 to 4 below it is a duplicate, so the PSN exactly half a
   window away counts as a duplicate.
#. An ACK drawn by a duplicate Send carries the responder's expected PSN
   minus one and its current MSN. It is coalesced with any pending ACK.
#. ACKs and NAKs wait behind any queued read or atomic response data. A
   pending ACK is dropped when a Read or Atomic is accepted, because the first
   response's AETH covers it.
#. The responder stops taking requests while an accepted Atomic waits to
   execute and while a NAK waits to be sent. A duplicate Atomic whose PSN does
   not match the replay entry is an error. The requester must therefore never
   have two atomics outstanding.
#. A Read or Atomic also needs its SSN covered by the MSN before it retires.
#. Any response above the expected response PSN of the oldest awaited Read or
   Atomic is an implied NAK. This includes an ACK at that PSN, a
   NAK-sequence, and an RNR NAK. The requester restarts at the expected PSN.
#. A NAK-sequence at the PSN of the current gap (after a rewind to that PSN)
   only acknowledges the packets below it. It does not rewind again and does
   not count against the retry counter.
#. The retry and RNR counters hold the retries left. An event that finds the
   counter at zero completes the oldest unretired WQE with an error. Both
   counters reload whenever the ack cursor advances. A NAK-sequence that moves
   the cursor reloads first and then counts.
#. Every rewind (NAK, implied NAK, timeout, end of an RNR wait) opens a gap at
   its PSN. A timeout clears any earlier gap first.
#. The retry timer is stopped during an RNR wait.
#. An RNR wait ends with a restart at the later of the RNR PSN and the ack
   cursor.
#. Retiring a WQE on the MSN alone moves the ack cursor past its last PSN.
#. After an error, WQEs posted later complete at once with a flush error.

Forward progress model (progress.m)
-----------------------------------

Contents and size
~~~~~~~~~~~~~~~~~

Two QPs share one cache way. Each has its own wait entry while ``WAITS`` is 2,
and a miss with every entry taken is refused when ``WAITS`` is 1. The model
holds the scheduler, one transmit session, the owner queues of ``bsr_req_tx``
and ``bsr_req_comp`` with the replay reservation, the feedback of
``bsr_req_comp`` as one pending CREDIT and one pending REWIND per QP, the
append queue, a timer expiry per QP and the network responses.
``bsr_req_comp`` takes every item and append, whatever feedback is pending,
and the pending feedback of any QP may leave next, a REWIND ahead of the
CREDIT of its QP. Each rule that breaks a loop is a constant that can be
turned off:

================ ==========================================================
Constant         Rule
================ ==========================================================
``DECLINE``      ``bsr_req_tx`` declines a GRANT that finds no free session
``OWNER_WAIT``   a new local item for a full owner queue goes back to its
                 source buffer
``GRANT_BACK``   a GRANT that finds no wait entry or park place goes back to
                 the scheduler
``FEEDBACK_PIN`` pending feedback of ``bsr_req_comp`` and feedback in the
                 cache's source buffer pin the way of their QP. When it is
                 off, only the writeback of the way waits until no feedback
                 of its QP is pending
``STOP_ITEM``    a move to ERR sends STOP to the owner queue of
                 ``bsr_req_tx`` after QPERR. When it is off, the command
                 ends after QPERR
================ ==========================================================

A firmware ERROR of either QP may arrive once, from a source of its own. It
is decided in the local lane like an item and parks on a miss. Its steps push
QPERR into the owner queue of ``bsr_req_comp`` and then STOP into that of
``bsr_req_tx``, and the lane stalls on each step until the queue has room
(for a replayed command, any place not holding an item). ``bsr_req_tx``
takes a STOP at once, ends the QP's session and starts no later one.
``bsr_req_comp`` takes QPERR at once and counts the QP's WQEs as complete,
which stands for the record walk and the flush.

What it leaves out
~~~~~~~~~~~~~~~~~~

* The descriptor queue of ``bsr_req_tx``, its resend prefetch and the pins
  that the descriptors hold. The loop that ``GRANT_BACK`` breaks therefore
  has no counterexample in the model, and the rule is checked only for
  introducing no new deadlock.
* SQ doorbells, which share the scheduler's source buffer with the GRANTs.
* More than one way, the victim choice among ways, and the writeback.
* The completion requests to ``bsr_cq``, the sources of ``bsr_cq`` and
  ``bsr_cc``, and the responder. A completion request that waits for the
  ADVANCE before it is therefore not modelled, and neither are ADVANCE
  items.
* Operations of ``bsr_req_comp`` that hold no pin. Every item in the model
  carries one, so all of its feedback pins the way.
* Commands other than one ERROR, the RQ_FLUSH step, the FLUSH item and the
  drop of network items of a QP in ERR.

Counterexamples
~~~~~~~~~~~~~~~

These runs were made by hand on copies of the model (commit ``9b8ed77``) with
the constants changed as listed, with ``rumur --threads 1``. Before the
feedback of ``bsr_req_comp`` was merged per slot, the first configuration
deadlocked after 55 s (2,521,029 states): a CREDIT refused for want of a park
place held the cache source of ``bsr_req_comp``, whose event queue held the
next CREDIT, and ``bsr_req_comp`` waited for event room. A copy that kept the
last park place of each entry for feedback deadlocked the same way, because
feedback is what fills such places. With ``OWNER_WAIT`` off, a timer expiry
stalled the local lane in front of the full owner queue, through which alone
the event queue drained.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Change
     - Result
     - Loop
   * - Two WQEs per QP, two park places, one place in the owner queue of
       ``bsr_req_comp``
     - No error (1,966,266 states, 66 s)
     - Feedback through a refusal
   * - As the first row, ``FEEDBACK_PIN`` off
     - Deadlock after 17 s (1,887,923 states). The REWIND of QP 0, whose
       entry waits for the way, is refused for want of a park place and
       holds the cache source of ``bsr_req_comp``. The way holds QP 1,
       whose writeback waits for the CREDIT pending behind that REWIND.
       This is the case that feedback without a pin still has in the RTL
       (``doc/known_issues.rst``)
     - Feedback through a refusal
   * - Two WQEs per QP, ``OWNER_WAIT`` off
     - No error (1,837,856 states, 57 s). ``bsr_req_comp`` takes its items
       whatever feedback waits, so its owner queue drains in front of the
       stalled lane
     - Feedback through a lane stall
   * - ``DECLINE`` off, one and two WQEs per QP
     - No error (48,644 and 2,083,728 states)
     - Transmit loop
   * - ``WAITS`` 1, ``GRANT_BACK`` on and off
     - No error (38,175 and 38,999 states). The model lacks the descriptor
       queue that pins the ways in this loop
     - Resend prefetch behind a refused GRANT
