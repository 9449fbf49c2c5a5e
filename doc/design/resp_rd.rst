Responder responses
===================

``bsr_resp_rd`` turns the responses of ``bsr_resp_rx`` into ACK and NAK descriptors for
``bsr_tx_encap``. It coalesces ACKs per QP, holds every response until the placement writes it
covers are complete, and turns a response that covers a failed write into a NAK remote
operational error.

Pipeline
--------

One event enters per cycle: a write error (highest priority), a fenced snapshot whose writes
are complete, or a response from ``bsr_resp_rx``. Each event reads the 24-byte slice of its
slot at S0, takes the bypass of the last write at S1, and executes and writes back at S2, as in
``bsr_resp_rx``. The slice RAM is a 1R1W array of 1,024 words of 192 bits. An event is admitted
only while the descriptor and pin queues have room for every event in flight.

ACK snapshots
-------------

Each QP holds two snapshots in its slice.

=============== =========== ==========================================================
bits            field       meaning
=============== =========== ==========================================================
0               F_VALID     fenced snapshot present
1               F_NAK       fenced snapshot is a NAK
9:2             F_SYN       its syndrome
33:10           F_PSN       its PSN
57:34           F_MSN       its MSN
73:58           F_SEQ       last write number it covers
74              L_VALID     latest snapshot present
75              L_ELIG      latest snapshot may be fenced
76              L_NAK       latest snapshot is a NAK
84:77           L_SYN       its syndrome
108:85          L_PSN       its PSN
132:109         L_MSN       its MSN
148:133         L_SEQ       last write number it covers
156:149         L_COUNT     ACKs merged into it
157             PIN_HELD    the slice keeps one pin on the slot
158             ERR         a placement write of this QP failed
174:159         ERR_SEQ     number of the first failed write
=============== =========== ==========================================================

A response replaces the latest snapshot. An ACK becomes eligible when its packet asked for an
acknowledgement (AckReq set or a duplicate) or when ``cfg_ack_coalesce`` ACKs have been merged
(0 and 1 make every ACK eligible). A NAK is always eligible. A duplicate's ACK never replaces a
NAK at a higher PSN. An eligible latest snapshot is fenced at once when no fenced snapshot is
present.

A fenced snapshot enters a queue of slot and write number. The head leaves when the write done
number has passed its write number, and the descriptor is sent from the slice. The latest
snapshot is then fenced whether it is eligible or not. So under a steady stream an ACK leaves
about once per write latency, and every NAK, RNR included, waits for the writes of every
request below it.

When the fenced snapshot leaves with ERR set and ``ERR_SEQ`` at or below its write number, its
syndrome is replaced by NAK remote operational error.

Write errors
------------

Every placement write that ``bsr_resp_rx`` issues is noted with its number and slot in a table
of 256 entries indexed by the low byte of the number. A write error looks up the slot and is
accepted in the cycle it enters the pipeline, so the done number cannot pass the failed write
before the slice records it. The table assumes that fewer than 256 placement writes are
outstanding.

Ordering and pins
-----------------

Responses of one QP leave in PSN order because ``bsr_resp_rx`` hands them over in that order and
each QP has at most one fenced snapshot. Across QPs the order is the order in which snapshots
were fenced, and it is free.

Every response arrives with the pin of its item. The slice keeps the first pin while a snapshot
is pending and returns every other pin on ``m_pin_*``. The last descriptor of a QP that leaves
nothing pending carries ``PIN_REL``, so the encapsulation returns the pin after reading the
address vector.

Not built yet
-------------

Read and Atomic jobs and duplicate Reads and Atomics are accepted and dropped. The per-QP
response queue that orders ACKs behind read and atomic responses, the response ring and the
atomic unit are still to come.
