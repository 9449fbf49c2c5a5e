Known issues
============

Every known failure, missed target, missing feature and weakness is listed
here with its reason. A test named here is in ``dv/tests.list`` and is marked
``xfail`` there when it fails, so that it is reported without failing the run.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - RDMA Read and atomic execution at the responder
     - ``bsr_resp_rx`` validates Read and Atomic requests and queues them, but
       ``bsr_resp_rd`` drops the jobs, so a requester waits for responses that
       never come. The per-QP response queue, the response payload buffer and
       the atomic unit with its replay buffer are not built.
   * - Read response and atomic result placement at the requester
     - ``bsr_req_comp`` retires a Read on its last response but places no data;
       the receive handles are released at once.
   * - Timer wheel at the top level
     - ``bsr_timer`` is not yet wired into ``bsr_top``, so no ACK timeout or
       RNR timer fires in a whole engine. Transport retries after a lost
       packet depend on NAKs alone.
   * - Flush of unsent WQEs
     - ``bsr_cq`` accepts no flush request, because its flush engine needs the
       SQ base, size, send CQN and producer index of the QP, which no unit
       supplies to it yet. Records already in flight are flushed by
       ``bsr_req_comp``.
   * - Congestion control
     - CNP generation, the DCQCN rate state and the pacing calendar in
       ``bsr_sched`` are not connected. The scheduler treats a paced session
       end as "more work".
   * - ORD limit
     - ``bsr_req_tx`` does not yet block a QP whose next WQE is a Read or
       Atomic with its ORD count full.
   * - Payload read errors
     - A payload read error marks the transmit descriptor (``m_td_err``), but
       the mark is not passed to ``bsr_req_comp``, so the WQE does not
       complete with a local error.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - One-packet messages reach about 0.45 to 0.49 descriptors per cycle in
       ``bsr_req_tx``
     - Each session holds four WQEs with one fetch outstanding, so sixteen
       sessions keep at most 64 WQEs in flight, and on the 512-bit bus a small
       Send needs one beat for its WQE and one for its payload. Measured by
       ``req_tx_small_rate`` and ``req_tx_zero_rate``.
   * - Timing at 480 MHz is not confirmed by synthesis
     - Several execute stages (``bsr_req_comp_exec``, ``bsr_resp_rx_exec``,
       the items stage of ``bsr_req_tx``) chain an add with compares.
   * - Files past the 600-line guide
     - ``bsr_req_tx_sess.v``, ``bsr_req_comp_exec.v``, ``bsr_qpc_wait.v`` and
       ``bsr_qpc.v`` should be split.
   * - Key invalidation drain
     - The drain covers host writes issued before the last old result was
       taken; host reads through the key have no write number and are not
       covered.
   * - Receive and transmit payload rings use 1R1W macros
     - They are read and written in the same cycle at full rate; a banked
       single-port arrangement is not done.
