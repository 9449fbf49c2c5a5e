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
============== ============ ============== ============

Both runs report no error. The time includes the liveness pass.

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

Counterexamples
~~~~~~~~~~~~~~~

The first two were found while the model was written. The others were found
by taking one rule out of the final model at a time. Each fix is part of the
final model.

.. list-table::
   :header-rows: 1
   :widths: 25 35 20 20

   * - Failure
     - Trace
     - Fix
     - Directed test
   * - RNR wait restarts inside a retired WQE
     - A Send First is duplicated on the link. The first copy finds the
       receive queue empty and draws an RNR NAK. A receive WQE is posted, the
       duplicate copy is accepted, and the message completes. The ACK retires
       the WQE while the requester is still waiting, and the RNR timer then
       restarts at the PSN of the retired WQE.
     - Decision 11.
     - Duplicate a Send First that finds an empty receive queue, post a
       receive WQE before the copy arrives, and check that the requester
       resumes at the cursor (``req_comp_rnr_retired``).
   * - RNR NAK acknowledges a lost atomic result
     - The atomic response is dropped. The next Send finds the receive queue
       empty and draws an RNR NAK at the next PSN. The requester takes it as
       acknowledging the Atomic, moves the cursor past it, and the Atomic never
       gets its result, so the retry counter runs out.
     - Decision 6 (RNR NAK case).
     - Drop an atomic response ahead of an RNR NAK and check that the Atomic
       is resent and answered from the replay entry. Not yet written, because
       atomics are not built.
   * - Transmitter fetches a reused slot
     - The requester rewinds. ACKs then retire the WQEs that the resend has
       not reached, new WQEs are posted into the freed slots, and the resend
       fetches one of them.
     - Advance the resend position to the first unretired WQE on every
       retirement.
     - Rewind, let a coalesced ACK retire the WQEs ahead of the resend, post
       into the freed slots, and check the first resent WQE
       (``req_comp_advance_order``, ``req_tx_advance_resend``).
   * - One lost Send packet exhausts the retry counter
     - The second packet of a two-packet Send is lost and the timer rewinds
       to the first packet. The coalesced ACK of the resent packets is above
       the gap PSN and is discarded, so the timer fires again and again until
       the counter runs out.
     - A response at or above a Send gap PSN acknowledges it.
     - Drop the second packet of a two-packet Send and check that one timeout
       and one coalesced ACK complete the WQE
       (``req_comp_coalesced_after_rewind``).
   * - One lost read response exhausts the retry counter
     - The first response of the Read is dropped. Every later response of the
       same Read is an implied NAK and counts again.
     - After a rewind to an awaited response PSN, discard responses above it
       without counting until that PSN arrives or the timer fires.
     - Drop the first response of a three-packet Read and check that there is
       exactly one rewind and one retry count (``req_comp_read_gap``).

Taking out decisions 3, 7 and 12, or the rule that ignores a NAK-sequence at
the PSN of an RNR wait, breaks no property at this size. They are kept
because they cost nothing, but the model does not prove that they are needed.

Context cache model (qpc_pipe.m)
--------------------------------

Contents and size
~~~~~~~~~~~~~~~~~

The cache has one set of two ways and serves three QPs. One start state has
one wait entry, and the other has two. The network port and the local port each
offer at most one item per cycle, and every QP gets three items in a run,
spread over both ports in any order. Each item carries a per-QP sequence
number, given when the item is taken. The owning unit's state for a QP is a
counter. An item increments it only if the sequence number matches, and any
mismatch is an error.

A clock rule advances the whole pipeline by one cycle. Within the cycle it
performs these steps in order:

#. The write stage stores its result and releases its pin.
#. The execute stage computes. The read stage takes its operand from the
   execute stage when both hold the same slot, or else from the slot.
#. The issue queue head (depth 2) enters the read stage.
#. At most one writeback response and one fill response arrive. These are
   nondeterministic, which models the host latency.
#. The replay lane issues one parked item. In a cycle where it does, both
   ports stall.
#. The ports look up their items, network first.
#. Wait entries choose victims and issue fills.

Properties
~~~~~~~~~~

=============================================== ==============================
Property                                        Checked as
=============================================== ==============================
Per-QP item order at the owning unit            assertion in execute
No item lost or duplicated                      invariant (items taken equal
                                                items finished plus items in
                                                flight)
No slot evicted while pinned or with an open    assertion at victim choice,
wait entry                                      invariants on tags
At most one wait entry per QP (misses merge)    invariant
A fill after a writeback sees the written-back  assertion at fill
state
Every item finishes                             liveness
No deadlock                                     rumur deadlock check
=============================================== ==============================

What it leaves out
~~~~~~~~~~~~~~~~~~

* More than one set, and context fields other than the counter.
* Host read errors, and more than one writeback of one QP in flight. An
  assertion shows the second case cannot occur.
* Owning units other than one.
* Where a refused item goes at its source. The port simply holds it and
  retries it every cycle.

Decisions
~~~~~~~~~

#. Arrival order is the order in which items are taken. In one cycle the
   network port goes ahead of the local port, so a same-cycle miss on the
   local port finds the entry that the network port has just opened.
#. Hits and replayed items share the issue queue. If a hit finds the queue
   full, the port holds the item. That is a stall, not a refusal.
#. A wait entry reserves its victim slot from the time it chooses the victim
   until its last parked item has replayed. An empty slot is preferred.
   Otherwise the first slot with no pins and no reservation is chosen.
#. Victims are chosen after the cycle's lookups, so a slot hit in the same
   cycle already counts as pinned. In the RTL, a slot that is hit in the
   victim-choice cycle must not be chosen.
#. The tag is cleared when the victim is chosen. The writeback value is taken
   at that time, which is safe because a slot with no pins has no write
   pending.
#. A fill reads host memory when it is issued. It is issued only when no
   writeback of its QP is in flight.
#. At most one fill completes per cycle, and the lowest-numbered entry goes
   first.
#. A pin is released in the write stage.

Counterexamples
~~~~~~~~~~~~~~~

The final model has no counterexample. Taking one rule out at a time gives
the failures below.

.. list-table::
   :header-rows: 1
   :widths: 25 35 20 20

   * - Failure
     - Trace
     - Fix
     - Directed test
   * - Fill returns stale context
     - A QP is evicted and its writeback is still in flight when an item for
       that QP misses again. The fill reads the host copy from before the
       writeback.
     - Issue a fill only after the writeback response for its QP.
     - Evict a QP and send one of its items at once while the writeback
       response is held back. Check that the fill waits
       (``qpc_fill_after_wb``).
   * - Replaying entry finds its slot taken
     - With two wait entries, the second entry chooses the slot that the first
       one reserved. The first entry's fill then lands in a slot that now
       holds another QP.
     - Decision 3.
     - Open two wait entries while one slot is pinned, and check that the
       second entry waits for a victim (``qpc_reserve``).
   * - Items executed out of order (no bypass)
     - Two items of one QP issue in back-to-back cycles. The second reads the
       counter before the first one's result is written.
     - Same-slot bypass from execute to read.
     - Issue back-to-back items of one QP and check the counter
       (``qpc_order``, ``qpc_random``).
   * - Items executed out of order (hit overtakes parked items)
     - An item that arrives after the fill hits the valid tag and issues ahead
       of the items parked on the entry.
     - Park on an open entry even on a valid tag, and let the replay lane go
       ahead of the ports.
     - Complete a fill while more items for that QP arrive on both ports, and
       check the order at the owning unit (``qpc_fill_arrival``).

Either rule of the last fix is enough on its own in this model, because the
replay lane and the ports share the issue queue. Both are kept.
