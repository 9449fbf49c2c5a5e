Timer wheel (bsr_timer)
=======================

``bsr_timer`` holds the ACK and RNR timers of all 65,536 QPs. Each QP has one
entry with a kind (idle, ACK or RNR), the 8-bit generation that
``bsr_req_comp`` gave the timer, and a deadline in ticks. The two timers of one
QP are never armed together, so they share the entry. The wheel advances on
the 1.024 us ``tick`` input, which is a one-cycle pulse every 492 cycles of the
480 MHz clock.

An expired timer is recorded in an expired bitmap at a fixed cycle of the
tick, and the expiries are then delivered as TIMER items on local input 3 of
the context cache. The requester drops any item whose kind and generation no
longer match its last arm.

The unit is split into three modules.

=======================  ======================================================
Module                   Contents
=======================  ======================================================
``bsr_timer``            Tick phase and count, clearing sweep, arm stage,
                         deadline, bank array, debug fire port
``bsr_timer_bank``       One bank: row RAM, arm buffer, take queue,
                         read-modify-write pipeline, result slots
``bsr_timer_deliver``    Expired bitmap, row summary, take offers, item
                         picker and output register
=======================  ======================================================

Ports
-----

=========================  =========  ==============================================
Port                       Direction  Use
=========================  =========  ==============================================
``tick``                   in         One-cycle pulse per 1.024 us tick
``s_arm_valid``,           in, out    Arm, rearm or disarm request from
``s_arm_ready``                       ``bsr_req_comp``
``s_arm_qpn[15:0]``        in         QPN
``s_arm_kind[1:0]``        in         0 disarm, 1 ACK, 2 RNR
``s_arm_gen[7:0]``         in         Generation, returned with the expiry
``s_arm_ticks[15:0]``      in         Duration in ticks, 1 to 65,535 (ignored for
                                      a disarm)
``s_wait_free``            in         The cache has a free wait entry
``m_local_*``              out        TIMER items to cache local input 3
``fire_valid[255:0]``      out        Debug: bit i is set in the cycle that the
                                      timer of QPN ``fire_qpn + i`` is recorded
``fire_qpn[15:0]``         out        Debug: first QPN of the row being recorded
=========================  =========  ==============================================

A TIMER item carries ``BSR_LK_TIMER``, the QPN, and a body with
``BSR_LB_TIMER_KIND`` (1 or 2) and ``BSR_LB_TIMER_GEN``. The other body bits
are zero.

=================  =======  ======================================================
Parameter          Shipped  Meaning
=================  =======  ======================================================
``NUM_QP``         65,536   Entries, a multiple of 512. Rows per bank are
                            ``NUM_QP / 256``.
``COUNT_W``        17       Width of the tick count and of the stored deadline
``BUF_DEPTH``      16       Arm buffer entries per bank, a power of two
``RESULT_SLOTS``   3        Result slots per bank
=================  =======  ======================================================

Durations
---------

The tick count is 17 bits wide, and a timer must fall due within half of its
range, so the longest duration is 65,535 ticks (67.1 ms). ``bsr_req_comp``
converts its deadline code to ticks before it arms the timer:

* The ACK timeout is 4.096 us times 2 to the power of the context's
  ``ACK_TIMEOUT`` field, which is 4 times 2 to that power in ticks. The
  exponent must be capped at 13 (33.6 ms, 32,768 ticks).
* The RNR delay of the NAK's timer code is rounded up to whole ticks. Codes
  up to 61.44 ms fit. Longer codes (81.92 ms to 655.36 ms) must be clamped to
  65,535 ticks, so these RNR waits are shorter than the peer asked for.

A duration of 0 is not allowed.

Banks and scan
--------------

QPN bits 4:0 select one of 32 banks, bits 7:5 the entry within a row, and bits
15:8 the row. Each bank is a ``bsr_ram_sp`` of 256 rows of 8 entries of 27 bits
(kind, generation, deadline), which the wrapper places on one
``fakeram7_256x256`` macro. Two banks cannot share a macro, because the scan
reads row r of every bank in the same cycle and must end well inside the 492
cycles of a tick. The phase counter restarts at 0 in the cycle after each
tick.

==================  ======================================================
Phase               Port use in every bank
==================  ======================================================
0, 1                Last writes of the previous window
2 to 257            Scan: row r is read at phase r + 2
258 to 259          Last scanned rows are compared and recorded
260 to next tick    Window: arm, disarm and take read-modify-writes
==================  ======================================================

In the scan, all 32 banks read row r together, so 256 entries are checked per
cycle. An entry is due when it is armed and the tick count minus its deadline,
taken in 17 bits, has its top bit clear. Two cycles after the read (phase
r + 4), the due entries of row r are written as one 256-bit word to the
expired bitmap, and ``fire_valid`` shows the entries whose deadline equals the
tick count. That cycle is the fire time of every timer in the row.

The scan never writes. An entry stays armed after it fires and is cleared by
the take that delivers it, because one tick can hold 256 fired rows per bank
and the window has room for only about 116 row writes.

Deadline rule
-------------

When an arm is accepted in the cycle with phase c and tick count n, for a QPN
in row r, the stored deadline is::

    deadline = n + ticks + (c > r + 4 ? 1 : 0)      (mod 2^17)

The timer then fires at phase r + 4 of the tick whose count equals the
deadline. With ticks exactly 492 cycles apart, the fire time minus the true
expiry (arm cycle plus ``ticks * 492``) is:

* ``r + 4 - c`` when c is at most r + 4, which lies between 0 and 259 cycles
* ``492 + r + 4 - c`` when c is greater, which lies between ``r + 5`` and 491
  cycles, because c is at most 491

The timer therefore never fires early and fires at most 491 cycles late. The
two edge cases are an arm at phase r + 4, which fires exactly at its expiry,
and an arm at phase r + 5, which fires 491 cycles late.

The rule needs the entry to be in the RAM before the scan that must find it.
An arm with c at most r + 4 has a deadline of at least n + 1 and is accepted
no later than phase 259, before the window of tick n opens. Every arm that is
buffered when a window opens is written in that window (see below), so it is
in the RAM before the scan of tick n + 1. An arm with c greater than r + 4 has
a deadline of at least n + 2 and is written in the window of tick n or n + 1.

An arm accepted before the first tick after reset would have no known phase,
so ``s_arm_ready`` stays low until a tick has been seen.

Arm buffers
-----------

An accepted arm waits in a one-entry stage, where its deadline is computed,
and then moves to its bank's arm buffer of 16 entries. A new arm for a QPN that
is already buffered replaces that entry in place, unless that entry is at the
head, where it may be read out in the same cycle. ``s_arm_ready`` falls only
while the stage holds an arm whose bank buffer is full and has no entry for
that QPN.

In the window a bank alternates between its arm buffer and its take queue
when both have work. Each read-modify-write takes two cycles of the port
(reads in two cycles, then writes in the next two), and a row read right after
a write of the same row takes the new row from the pipeline. A window of 232
cycles holds 116 operations, so the 16 buffered arms and the staged one, with
a take between each, are written within 68 cycles. No read starts in the tick
cycle, and the writes already started finish in phases 0 and 1, so the window
simply ends at the tick.

The worst case is set by the scan, during which no bank writes:

* At one arm per cycle with QPNs spread over the banks, a bank receives about
  8 arms in the 260 cycles of the scan, half of its buffer. In the full-size
  test, 65,536 arms in random QPN order at one per cycle were refused for 167
  cycles in all.
* When every arm goes to one bank and to a different QPN, the bank takes 16
  arms during the scan and at least 58 in each window (116 when no takes
  wait). The input then runs at about a quarter of its rate and is refused
  for most of the 260 cycles of each scan.
* Rearms of up to 16 QPNs per bank merge and are never refused.

A pending arm also hides the entry it will replace. The scan leaves such
entries out of the bitmap and the fire port, and a take drops them, so a timer
never fires after the arm that replaced it was accepted.

Delivery
--------

A bit in the expired bitmap (``bsr_ram_1r1w``, 256 words of 256 bits, one
word per row) means that the entry was due at the last scan. A summary flop
per word tells which rows hold expiries. In the window the deliverer picks the
next row at or after its pointer from the summary, reads the word, and offers
each bank its 8 bits as a take. A bank accepts the take if its take queue
(4 entries) has room, and the word is written back without the accepted
parts, so a bank that was full is offered its part again later. Lanes that
sit in a queued take are left out of the bitmap by the scan, so no expiry is
taken twice.

A take is a read-modify-write of the row in the window. It sets every due
entry in its mask to idle and puts those entries, with their kind and
generation as stored at arm time, into a result slot. A take is started only
while a result slot is free. A round-robin arbiter over the banks picks one
result per cycle, lowest entry first, into a two-entry skid buffer, and the
output register loads an item only while ``s_wait_free`` is high. Once
presented, an item is held until the cache takes it.

A rearm or disarm that is accepted after its old timer fired removes the old
expiry from any queued take and result slot. Only an item already past the
arbiter goes out, and the requester drops it by its generation.

The deliverer moves up to one item per cycle. Takes run only in the window,
so the result slots must cover the scan. With three slots per bank, the
full-size test delivered on 85% of the cycles in which a backlog of 1,024
expiries or more was waiting and the cache was free to take them.

When a QP moves to ERR, ``bsr_req_comp`` sends a disarm for it along with
its error fence, so no expiry of the QP is queued when firmware reuses the
QPN after the flush. A QP moved to RESET without ``ERROR`` keeps its entry
armed. An expiry of that entry before the new QP arms its own timer finds
the new slice unarmed and is dropped, and the first arm of the new QP
replaces the entry.

An expiry must be taken within 65,536 ticks of its deadline. After that the
entry no longer looks due, and the expiry is lost. This can happen only when
the cache refuses TIMER items for 67 ms.

Reset
-----

After reset every bank writes one row of idle entries per cycle, and the
bitmap words are cleared in the same cycles. The sweep takes 256 cycles.
During the sweep ``s_arm_ready`` is low and the scan is off, and the scan
starts with the first tick that comes after the sweep. The arm input opens
in the cycle after the sweep, or in the cycle after the first tick if that is
later. The arm and take queues, result slots and summary flops are reset
directly.

Verification
------------

The unit tests in ``dv/unit/timer`` keep a reference of every armed timer
and its true expiry (arm cycle plus ``ticks * 492`` cycles). Every bit of the
fire port is checked to come no earlier than that expiry and less than 492
cycles after it, each timer must fire within a tick of its expiry, and every
fired timer must be delivered exactly once with the kind and generation it was
armed with. A fired timer that is rearmed before its delivery may be
delivered once or not at all. Items are checked to appear only after a cycle
with ``s_wait_free`` high.

================  ==========================================================
Test              Stimulus
================  ==========================================================
``random``        60 ticks of arms, rearms and disarms on 300 QPNs, most of
                  them in five rows, durations of 1 to 40 ticks, bursts at
                  one arm per cycle
``small random``  The same with 4,096 QPs and a 6-bit tick count, so the count
                  wraps every 64 ticks
``throttle``      2,000 QPNs armed at 60% of cycles, ``s_wait_free`` low for
                  6,000-cycle stretches
``reset``         Reset with timers armed and expiries waiting, an arm
                  waiting when the sweep ends with a tick inside the sweep and
                  with the first tick after it
``full``          All 65,536 QPNs armed in random order at the highest rate
                  the input takes, half of them due in one tick, the rest
                  spread over 40 ticks
================  ==========================================================

Measured in the full-size test (seed 1):

===================================  ===============================
Result                               Value
===================================  ===============================
Timers armed, fired, delivered       65,536 each
Lateness at the fire port            0 to 491 cycles, mean 245
Most timers fired in one tick        24,082
Arm input refused after the sweep    167 cycles
Simulated cycles                     122,000
===================================  ===============================

The checkers in ``bsr_timer_checker.sv`` assert the stream rules on both
interfaces, legal arms, no tick before the scan has ended, one access per
cycle on each bank port, bounded queues, a free result slot for every take,
one writer of the bitmap per cycle, and that every arm buffered when a window
opens has been written when it closes.
