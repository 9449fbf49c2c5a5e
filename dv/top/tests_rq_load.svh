// Receive queues of many QPs under load

  localparam int unsigned LOAD_EQN = 0;
  localparam int unsigned SRQ_COUNT = 3;
  localparam int unsigned SRQ_FIRST = 5;

  // Receive completions seen by the polls of side b
  longint unsigned load_start;
  longint unsigned load_first_cqe;
  longint unsigned load_last_cqe;
  int unsigned     load_recv_cqes;

  // SRQ posting order, and the last SRQ index each QP took
  int unsigned     srq_post_index[bit [63:0]];
  int unsigned     srq_post_srqn[bit [63:0]];
  int              srq_last_taken[int unsigned];

  // Event queue of side b
  longint unsigned load_eq_base;
  int unsigned     load_eq_log;
  int unsigned     load_eq_cons;

  function automatic int unsigned load_param(string name, int unsigned value_200g, int unsigned value_400g);
    int unsigned value;
    value = LINE_GBPS == 400 ? value_400g : value_200g;
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  // Send traffic from side a to side b over every connection
  function automatic traffic_t load_traffic(int unsigned nqp, int unsigned msgs);
    traffic_t t;
    t = traffic_default();
    t.nqp = nqp;
    t.msgs = msgs;
    t.min_len = 0;
    t.max_len = 2600;
    t.ops = 4'b0011;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = `BSR_PMTU_1024;
    t.both_dirs = 0;
    t.ipv6_mix = 1;
    t.signal_pct = 50;
    return t;
  endfunction

  // Drop, duplicate and corrupt frames in both directions when the test asks
  function automatic bit load_link();
    int unsigned seed = 1;
    int unsigned drop_ppm = 0;
    void'($value$plusargs("link_seed=%d", seed));
    void'($value$plusargs("drop_ppm=%d", drop_ppm));
    u_link.a2b.reseed(seed);
    u_link.b2a.reseed(seed * 7 + 3);
    u_link.a2b.set_rates(drop_ppm, drop_ppm, drop_ppm / 2, 0);
    u_link.b2a.set_rates(drop_ppm, drop_ppm, drop_ppm / 2, 0);
    if (drop_ppm != 0) note($sformatf("lossy link, %0d ppm dropped and duplicated each way", drop_ppm));
    return drop_ppm != 0;
  endfunction

  // Receive doorbells of many side b QPs, issued back to back
  task automatic ring_rq_many(input int unsigned qpns[$]);
    bit [15:0] addrs[$];
    bit [31:0] data[$];
    bit [1:0] resps[$];
    foreach (qpns[k]) begin
      addrs.push_back(`BSR_REG_DB_RQ);
      data.push_back({u_b.u_host.qp_rings[qpns[k]].rq_prod[15:0], qpns[k][15:0]});
    end
    u_b.u_host.u_axil.write32_pipelined(addrs, data, resps);
    foreach (resps[k])
      if (resps[k] != `BSR_RESP_OKAY) fail($sformatf("receive doorbell of QP %0h answered %0d", qpns[k], resps[k]));
  endtask

  // Receives from index first to last of side b QPs, with their doorbells
  task automatic post_host_recvs(input int unsigned qpns[$], input int unsigned first,
                                 input int unsigned last = 65535);
    foreach (qpns[n]) begin
      rq_wqe_t list[$];
      list = recv_list[1][qpns[n]];
      for (int k = first; k < list.size() && k <= last; k++) u_b.u_host.post_recv(qpns[n], list[k]);
    end
    ring_rq_many(qpns);
  endtask

  function automatic void qpn_range(int side, int unsigned first, int unsigned count, int unsigned step,
                                    output int unsigned qpns[$]);
    qpns = {};
    for (int unsigned i = first; i < first + count; i += step) qpns.push_back(qpn_of(side, i));
  endfunction

  // Every receive of side b
  task automatic post_all_recvs();
    int unsigned qpns[$];
    rq_wqe_t side_recvs[int unsigned][$];
    side_recvs = recv_list[1];
    foreach (side_recvs[qpn]) qpns.push_back(qpn);
    post_host_recvs(qpns, 0);
  endtask

  task automatic load_connect(input traffic_t t, input int unsigned first, input int unsigned count);
    for (int unsigned i = first; i < first + count; i++)
      connect(i, t, rand_range(t.pmtu_lo, t.pmtu_hi), $urandom, $urandom);
  endtask

  // Load the requester contexts of side a unless the test asks for cold ones
  task automatic warm_requester(input int unsigned nqp);
    if ($test$plusargs("cold_requester")) begin
      note("side a contexts left cold");
      return;
    end
    load_contexts(0, nqp);
    note($sformatf("side a loaded %0d contexts", nqp));
  endtask

  function automatic int unsigned recv_count(int side);
    int unsigned n = 0;
    rq_wqe_t side_recvs[int unsigned][$];
    side_recvs = recv_list[side];
    foreach (side_recvs[qpn]) n += side_recvs[qpn].size();
    return n;
  endfunction

  // Take every new CQE of one side, timing the receive completions of side b
  task automatic load_poll(input int side);
    int unsigned cqns[$];
    cqns = cq_list[side];
    foreach (cqns[k]) begin
      cqe_t c;
      int unsigned n = 0;
      while (poll_cq(side, cqns[k], c)) begin
        if (side == 1 && c.opcode >= `BSR_CQE_OP_RECV) begin
          if (load_recv_cqes == 0) load_first_cqe = cycle;
          load_last_cqe = cycle;
          load_recv_cqes++;
          check_srq_order(c);
        end
        take_completion(side, c);
        n++;
      end
      if (n != 0) `ON_HOST(side, ring_cq(cqns[k]));
    end
  endtask

  // Each QP on an SRQ takes WQEs of rising index, and WQE_IDX names the ring entry
  function automatic void check_srq_order(cqe_t c);
    int unsigned index;
    if (!qp_cfg[1].exists(c.qpn) || !qp_cfg[1][c.qpn].srq || c.status != `BSR_ST_SUCCESS) return;
    if (!srq_post_index.exists(c.wr_id)) return;
    index = srq_post_index[c.wr_id];
    if (srq_post_srqn[c.wr_id] != qp_cfg[1][c.qpn].srqn)
      fail($sformatf("QP %0h on SRQ %0d took WQE %h of SRQ %0d", c.qpn, qp_cfg[1][c.qpn].srqn, c.wr_id,
                     srq_post_srqn[c.wr_id]));
    if (c.wqe_idx != 16'(index))
      fail($sformatf("QP %0h: SRQ WQE %h has WQE_IDX %0d, posted at index %0d", c.qpn, c.wr_id, c.wqe_idx, index));
    if (srq_last_taken.exists(c.qpn) && int'(index) <= srq_last_taken[c.qpn])
      fail($sformatf("QP %0h took SRQ index %0d after index %0d", c.qpn, index, srq_last_taken[c.qpn]));
    srq_last_taken[c.qpn] = index;
  endfunction

  // Connection i has nothing left to complete on either side
  function automatic bit connection_done(int unsigned i);
    string sq_key;
    string rq_key;
    sq_key = model.cq_key(0, qpn_of(0, i), 0);
    rq_key = model.cq_key(1, qpn_of(1, i), 1);
    if (model.cqes.exists(sq_key) && model.cqes[sq_key].size() != 0) return 0;
    return !model.cqes.exists(rq_key) || model.cqes[rq_key].size() == 0;
  endfunction

  function automatic bit connections_done(int unsigned first, int unsigned count);
    for (int unsigned i = first; i < first + count; i++)
      if (!connection_done(i)) return 0;
    return 1;
  endfunction

  // Ring the send doorbells of the listed connections in waves of +wave=N, at
  // most two waves at a time; N of 0 rings them all at once. Another thread
  // must poll the CQs meanwhile.
  task automatic ring_waves(input int unsigned connections[$]);
    int unsigned wave;
    int unsigned qpns[$];
    wave = load_param("wave", 16, 16);
    if (wave == 0) wave = connections.size();
    note($sformatf("send doorbells in waves of %0d connections", wave));
    for (int unsigned first = 0; first < connections.size(); first += wave) begin
      qpns = {};
      if (first >= 2 * wave) begin
        bit busy;
        do begin
          repeat (64) @(posedge clk);
          busy = 0;
          for (int unsigned k = first - 2 * wave; k < first - wave; k++)
            if (!connection_done(connections[k])) busy = 1;
        end while (busy);
      end
      for (int unsigned k = first; k < first + wave && k < connections.size(); k++)
        qpns.push_back(qpn_of(0, connections[k]));
      u_a.u_host.ring_sq_many(qpns);
    end
    note("last send doorbells rung");
  endtask

  function automatic void index_range(int unsigned first, int unsigned count, output int unsigned list[$]);
    list = {};
    for (int unsigned i = first; i < first + count; i++) list.push_back(i);
  endfunction

  // Poll until the model has every completion, failing after limit cycles
  task automatic load_drain(input longint unsigned limit, input int unsigned settle = 3000);
    longint unsigned deadline;
    longint unsigned last_note;
    int unsigned last = ~0;
    deadline = cycle + limit;
    last_note = cycle;
    while (model.pending_cqes() != 0 && errors < 20 && cycle < deadline) begin
      repeat (64) @(posedge clk);
      load_poll(0);
      load_poll(1);
      if (model.pending_cqes() / 128 != last / 128 || cycle >= last_note + 4096) begin
        note($sformatf("%0d completions outstanding, %0d receive completions seen", model.pending_cqes(),
                       load_recv_cqes));
        last_note = cycle;
      end
      last = model.pending_cqes();
    end
    if (model.pending_cqes() != 0) begin
      fail($sformatf("%0d completions still missing after %0d cycles", model.pending_cqes(), limit));
      report_hang();
    end
    repeat (settle) @(posedge clk);
    load_poll(0);
    load_poll(1);
    note($sformatf("completions seen: a %0d, b %0d", completions[0], completions[1]));
  endtask

  // Printed, not checked: the polls see CQEs up to 64 cycles late
  function automatic void note_recv_rate();
    real overall;
    real steady;
    if (load_recv_cqes < 2) begin
      note($sformatf("%0d receive completions, too few for a rate", load_recv_cqes));
      return;
    end
    overall = real'(load_recv_cqes) / real'(load_last_cqe - load_start);
    steady = real'(load_recv_cqes - 1) / real'(load_last_cqe - load_first_cqe);
    note($sformatf("receive completions: %0d in %0d cycles from the send doorbells, %0.4f per cycle; %0.4f per cycle from the first to the last",
                   load_recv_cqes, load_last_cqe - load_start, overall, steady));
  endfunction

  // Counters that no test here may see move, and a summary of the rest
  task automatic load_counters(input bit lossy, output bit [31:0] stat[2][`BSR_STAT_NUM]);
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    if (lossy) begin
      note_link();
      check_recovery(stat);
    end else begin
      for (int side = 0; side < 2; side++) begin
        if (stat[side][`BSR_STAT_QP_ERR] != 0) fail($sformatf("side %0d QP_ERR %0d", side, stat[side][`BSR_STAT_QP_ERR]));
        if (stat[side][`BSR_STAT_NAK_ERR_TX] != 0) fail($sformatf("side %0d sent error NAKs", side));
      end
    end
  endtask

  function automatic void load_begin();
    load_start = cycle;
    load_first_cqe = 0;
    load_last_cqe = 0;
    load_recv_cqes = 0;
  endfunction

  // Many QPs, each with a few receives posted, then Sends to all of them at once
  task automatic test_rq_many();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned recvs;
    int unsigned connections[$];
    bit lossy;

    t = load_traffic(load_param("qps", 128, 128), load_param("msgs", 6, 12));
    t.max_len = 1200;
    lossy = load_link();
    setup_side(0);
    setup_side(1);
    load_connect(t, 0, t.nqp);
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    recvs = recv_count(1);
    count_cq_writes(1, RECV_CQN);
    note($sformatf("%0d QPs, %0d receive WQEs posted before %0d Sends", t.nqp, recvs, total_sends(0)));

    // Post every receive, then ring all send doorbells back to back
    post_recvs_model(1);
    post_all_recvs();
    note("receive doorbells rung");
    post_sends_quiet(0);
    model.acknowledge_everything();
    warm_requester(t.nqp);
    note($sformatf("%0d completions expected", model.pending_cqes()));
    index_range(0, t.nqp, connections);
    load_begin();
    fork
      ring_waves(connections);
    join_none
    load_drain(300000);
    note_recv_rate();
    check_memory();
    load_counters(lossy, stat);
    if (!lossy && stat[1][`BSR_STAT_RNR_TX] != 0)
      fail($sformatf("side b sent %0d RNR NAKs although every receive was posted first", stat[1][`BSR_STAT_RNR_TX]));
    check_cqe_slots(1, RECV_CQN, recvs);
    check_capture(lossy);
  endtask

  // Some QPs get their receives only after RNR NAKs, while the rest stream Sends
  task automatic test_rq_refill();
    traffic_t busy;
    traffic_t late;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    bit [31:0] rnr;
    bit [31:0] rnr_first;
    int unsigned nbusy;
    int unsigned nlate;
    int unsigned recvs;
    int unsigned waited;
    int unsigned qpns[$];
    int unsigned connections[$];
    bit lossy;

    nbusy = load_param("qps", 32, 32);
    nlate = load_param("late_qps", 8, 8);
    busy = load_traffic(nbusy, load_param("msgs", 8, 16));
    busy.max_len = 1500;
    late = load_traffic(nlate, 4);
    late.max_len = 1200;
    lossy = load_link();
    setup_side(0);
    setup_side(1);
    load_connect(busy, 0, nbusy);
    load_connect(late, nbusy, nlate);
    load_contexts(1, nbusy + nlate);
    for (int unsigned i = 0; i < nbusy; i++) make_messages(0, i, busy);
    for (int unsigned i = nbusy; i < nbusy + nlate; i++) make_messages(0, i, late);
    recvs = recv_count(1);
    count_cq_writes(1, RECV_CQN);

    // The model binds at once, the host learns of the late receives later
    post_recvs_model(1);
    qpn_range(1, 0, nbusy, 1, qpns);
    post_host_recvs(qpns, 0);
    note($sformatf("%0d busy QPs posted their receives, %0d late QPs have none", nbusy, nlate));
    post_sends_quiet(0);
    model.acknowledge_everything();
    warm_requester(nbusy + nlate);
    index_range(nbusy, nlate, connections);
    for (int unsigned i = 0; i < nbusy; i++) connections.push_back(i);
    load_begin();
    fork
      ring_waves(connections);
    join_none

    // Wait for an RNR NAK per late QP, then post one receive each
    waited = 0;
    do begin
      repeat (500) @(posedge clk);
      waited += 500;
      load_poll(0);
      load_poll(1);
      read_stat(1, `BSR_STAT_RNR_TX, rnr);
    end while (rnr < nlate && waited < 200000);
    note($sformatf("%0d RNR NAKs after %0d cycles, %0d completions outstanding; posting one receive per late QP",
                   rnr, waited, model.pending_cqes()));
    if (rnr < nlate) fail($sformatf("%0d RNR NAKs for %0d QPs without receives", rnr, nlate));
    if (connections_done(0, nbusy)) fail("the busy QPs finished before the late receives were posted");
    qpn_range(1, nbusy, nlate, 1, qpns);
    post_host_recvs(qpns, 0, 0);

    // More RNR NAKs for the second Sends, then the rest of the receives
    rnr_first = rnr;
    waited = 0;
    do begin
      repeat (500) @(posedge clk);
      waited += 500;
      load_poll(0);
      load_poll(1);
      read_stat(1, `BSR_STAT_RNR_TX, rnr);
    end while (rnr < rnr_first + nlate / 2 && waited < 200000);
    note($sformatf("%0d more RNR NAKs after %0d cycles, %0d completions outstanding; posting the rest", rnr - rnr_first,
                   waited, model.pending_cqes()));
    post_host_recvs(qpns, 1);

    load_drain(300000);
    note_recv_rate();
    check_memory();
    load_counters(lossy, stat);
    if (stat[0][`BSR_STAT_RNR_RX] == 0) fail("side a saw no RNR NAK");
    if (!lossy && stat[1][`BSR_STAT_NAK_SEQ_TX] != 0)
      fail($sformatf("side b sent %0d NAK-sequence on a clean link", stat[1][`BSR_STAT_NAK_SEQ_TX]));
    check_cqe_slots(1, RECV_CQN, recvs);
    check_capture(1);
  endtask

  // More receiving QPs than context slots; half the receive doorbells race the Sends.
  // Side a has as many QPs, more than its own cache holds, so its contexts are not loaded first.
  task automatic test_rq_evict();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned recvs;
    int unsigned qpns[$];
    int unsigned connections[$];
    bit lossy;

    t = load_traffic(load_param("qps", 1152, 1152), load_param("msgs", 1, 1));
    t.max_len = 600;
    lossy = load_link();
    setup_side(0);
    setup_side(1);
    load_connect(t, 0, t.nqp);
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    recvs = recv_count(1);
    count_cq_writes(1, RECV_CQN);
    post_recvs_model(1);
    post_sends_quiet(0);
    model.acknowledge_everything();

    // Even QPs post before the Sends start, odd QPs once the first Send is on the wire
    qpn_range(1, 0, t.nqp, 2, qpns);
    post_host_recvs(qpns, 0);
    note($sformatf("%0d QPs, receives of the even ones posted", t.nqp));
    index_range(0, t.nqp, connections);
    load_begin();
    fork
      ring_waves(connections);
    join_none
    wait (u_link.a2b.frames_in != 0);
    qpn_range(1, 1, t.nqp - 1, 2, qpns);
    post_host_recvs(qpns, 0);
    note("receives of the odd QPs posted during the traffic");

    load_drain(300000);
    note_recv_rate();
    check_memory();
    load_counters(lossy, stat);
    if (stat[1][`BSR_STAT_CTX_EVICT] == 0) fail("side b evicted no context");
    check_cqe_slots(1, RECV_CQN, recvs);
    check_capture(1);
  endtask

  // Event queue 0 of side b, for the SRQ events
  task automatic load_add_eq(input int unsigned log_entries);
    bit [255:0] e;
    load_eq_base = u_b.u_host.alloc_ring(`BSR_EQE_BYTES << log_entries);
    load_eq_log = log_entries;
    load_eq_cons = 0;
    u_b.u_host.zero(load_eq_base, `BSR_EQE_BYTES << log_entries);
    e = '0;
    e[`BSR_EQE_T_BASE] = load_eq_base;
    e[`BSR_EQE_T_LOG] = log_entries;
    e[`BSR_EQE_T_VALID] = 1'b1;
    u_b.u_host.table_write(`BSR_TBL_EQ, LOAD_EQN, e);
  endtask

  function automatic bit load_poll_eq(output bit [7:0] kind, output bit [23:0] source);
    bit [127:0] e;
    longint unsigned addr;
    addr = load_eq_base + longint'(load_eq_cons % (1 << load_eq_log)) * `BSR_EQE_BYTES;
    for (int i = 0; i < `BSR_EQE_BYTES; i++) e[8 * i +: 8] = u_b.u_host.u_mem.read_byte(addr + i);
    kind = e[`BSR_EQE_TYPE];
    source = e[`BSR_EQE_SOURCE];
    if (e[`BSR_EQE_OWNER] != !load_eq_cons[load_eq_log]) return 0;
    load_eq_cons++;
    return 1;
  endfunction

  // SRQ with a posted-count limit, written over the entry that add_srq made
  task automatic load_add_srq(input int unsigned srqn, input int unsigned entries, input int unsigned limit);
    bit [255:0] e;
    u_b.u_host.add_srq(srqn, ring_log(entries), 24'd1);
    e = '0;
    e[`BSR_SRQE_T_BASE] = u_b.u_host.srq_rings[srqn].base;
    e[`BSR_SRQE_T_LOG] = u_b.u_host.srq_rings[srqn].log;
    e[`BSR_SRQE_T_PD] = 24'd1;
    e[`BSR_SRQE_T_LIMIT] = limit;
    e[`BSR_SRQE_T_VALID] = 1'b1;
    u_b.u_host.table_write(`BSR_TBL_SRQ, srqn, e);
  endtask

  // Many QPs on a few SRQs beside QPs with their own RQ
  task automatic test_srq_many();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned sends[SRQ_COUNT];
    int unsigned limits[SRQ_COUNT];
    int unsigned events[SRQ_COUNT];
    int unsigned spare = 24;
    int unsigned wqe_len;
    int unsigned own_recvs;
    int unsigned other_events;
    int unsigned connections[$];
    bit use_limit = 1;
    bit lossy;

    t = load_traffic(load_param("qps", 64, 64), load_param("msgs", 6, 12));
    t.max_len = 1200;
    wqe_len = t.max_len;
    if ($test$plusargs("no_srq_limit")) use_limit = 0;
    lossy = load_link();
    setup_side(0);
    setup_side(1);
    load_add_eq(6);

    // Every second QP has its own RQ, the others spread over the SRQs
    for (int unsigned i = 0; i < t.nqp; i++) begin
      srq_side[1] = i % 2;
      srq_number = SRQ_FIRST + (i / 2) % SRQ_COUNT;
      connect(i, t, rand_range(t.pmtu_lo, t.pmtu_hi), $urandom, $urandom);
    end
    srq_side[1] = 0;
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    for (int unsigned s = 0; s < SRQ_COUNT; s++) sends[s] = 0;
    for (int unsigned i = 1; i < t.nqp; i += 2) begin
      int unsigned qpn;
      qpn = qpn_of(1, i);
      sends[(i / 2) % SRQ_COUNT] += recv_list[1][qpn].size();
      recv_list[1].delete(qpn);
    end
    own_recvs = recv_count(1);

    // The first SRQ must cross its limit, the second ends exactly at it, the third has none
    for (int unsigned s = 0; s < SRQ_COUNT; s++) begin
      int unsigned srqn;
      srqn = SRQ_FIRST + s;
      limits[s] = !use_limit ? 0 : s == 0 ? spare + sends[s] / 2 : s == 1 ? spare : 0;
      load_add_srq(srqn, sends[s] + spare, limits[s]);
      for (int unsigned k = 0; k < sends[s] + spare; k++) begin
        rq_wqe_t w;
        longint unsigned buffer;
        region_t r;
        buffer = alloc_data(1, wqe_len, $urandom % 64);
        w = '{wr_id: 64'h5200_0000_0000 + (longint'(srqn) << 24) + k, laddr: data_va(1, buffer), lkey: mr_key[1],
              len: wqe_len};
        u_b.u_host.post_srq(srqn, w);
        model.post_srq(1, srqn, w);
        srq_post_index[w.wr_id] = k;
        srq_post_srqn[w.wr_id] = srqn;
        r = '{side: 1, lo: buffer - 16, hi: buffer + wqe_len + 16};
        watched.push_back(r);
        cqe_regions[$sformatf("1/%0h", w.wr_id)].push_back(r);
      end
      u_b.u_host.ring_srq(srqn);
      note($sformatf("SRQ %0d: %0d WQEs for %0d Sends, limit %0d", srqn, sends[s] + spare, sends[s], limits[s]));
    end
    count_cq_writes(1, RECV_CQN);
    note($sformatf("%0d QPs, %0d receives on their own RQs", t.nqp, own_recvs));

    // The limits were written while the SRQs were empty, which is not a fall below them
    repeat (2000) @(posedge clk);
    begin
      bit [7:0] kind;
      bit [23:0] source;
      while (load_poll_eq(kind, source))
        note($sformatf("event type %0d source %0h before the Sends, not counted", kind, source));
    end

    post_recvs_model(1);
    post_all_recvs();
    post_sends_quiet(0);
    model.acknowledge_everything();
    warm_requester(t.nqp);
    index_range(0, t.nqp, connections);
    load_begin();
    fork
      ring_waves(connections);
    join_none
    load_drain(300000);
    note_recv_rate();
    check_memory();
    load_counters(lossy, stat);
    check_cqe_slots(1, RECV_CQN, own_recvs + sends[0] + sends[1] + sends[2]);

    // Each SRQ gave out its first WQEs, each once, in posting order
    for (int unsigned s = 0; s < SRQ_COUNT; s++) begin
      int unsigned srqn;
      int unsigned out_of_order = 0;
      srqn = SRQ_FIRST + s;
      if (model.srq_consumed(1, srqn) != sends[s])
        fail($sformatf("SRQ %0d: %0d WQEs consumed for %0d Sends", srqn, model.srq_consumed(1, srqn), sends[s]));
      for (int unsigned k = 0; k < sends[s] + spare; k++) begin
        bit [63:0] wr_id;
        wr_id = 64'h5200_0000_0000 + (longint'(srqn) << 24) + k;
        if (model.srq_used[1][srqn].exists(wr_id) != (k < sends[s])) out_of_order++;
      end
      note($sformatf("SRQ %0d: %0d of %0d WQEs consumed, %0d outside the first %0d", srqn,
                     model.srq_consumed(1, srqn), sends[s] + spare, out_of_order, sends[s]));
      if (out_of_order != 0) fail($sformatf("SRQ %0d did not give out its WQEs in posting order", srqn));
    end

    // One limit event for the SRQ whose posted count fell below its limit, and nothing else
    for (int unsigned s = 0; s < SRQ_COUNT; s++) events[s] = 0;
    other_events = 0;
    begin
      bit [7:0] kind;
      bit [23:0] source;
      while (load_poll_eq(kind, source)) begin
        note($sformatf("event type %0d source %0h", kind, source));
        if (kind == `BSR_EQE_SRQ_LIMIT && source >= SRQ_FIRST && source < SRQ_FIRST + SRQ_COUNT)
          events[source - SRQ_FIRST]++;
        else other_events++;
      end
    end
    for (int unsigned s = 0; s < SRQ_COUNT; s++) begin
      int unsigned want;
      want = limits[s] > spare ? 1 : 0;
      note($sformatf("SRQ %0d: %0d limit events, expected %0d", SRQ_FIRST + s, events[s], want));
      if (events[s] != want)
        fail($sformatf("SRQ %0d ended with %0d posted WQEs and limit %0d: %0d SRQ limit events, expected %0d",
                       SRQ_FIRST + s, spare, limits[s], events[s], want));
    end
    if (other_events != 0) fail($sformatf("%0d other events on EQ 0 of side b", other_events));
    check_capture(lossy);
  endtask

  // Flush CQE of one receive WQE
  function automatic void expect_recv_flush(int unsigned qpn, rq_wqe_t w, int unsigned index);
    cqe_t c;
    c = '{default: '0};
    c.wr_id = w.wr_id;
    c.qpn = qpn;
    c.opcode = `BSR_CQE_OP_RECV;
    c.status = `BSR_ST_WR_FLUSH_ERR;
    c.wqe_idx = index;
    c.idx_log = 16;
    c.check_wr_id = 1;
    c.check_len = 1;
    c.check_opcode = 1;
    c.check_imm = 1;
    c.check_flags = 1;
    model.expect_cqe(1, qpn, 1, c);
  endfunction

  function automatic rq_wqe_t spare_recv(int unsigned i, int unsigned len);
    rq_wqe_t w;
    longint unsigned buffer;
    region_t r;
    buffer = alloc_data(1, len, $urandom % 64);
    w = '{wr_id: {8'hDF, 8'd1, 16'(i), 32'(wr_seq)}, laddr: data_va(1, buffer), lkey: mr_key[1], len: len};
    wr_seq++;
    r = '{side: 1, lo: buffer - 16, hi: buffer + len + 16};
    watched.push_back(r);
    return w;
  endfunction

  // Two QPs of side b moved to ERR by firmware while the others receive
  task automatic test_rq_flush_busy();
    traffic_t t;
    traffic_t few;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned nbusy;
    int unsigned idle_qpn;
    int unsigned used_qpn;
    int unsigned recvs;
    int unsigned outstanding;
    int unsigned waited;
    int unsigned connections[$];
    bit error;
    bit lossy;

    nbusy = load_param("qps", 32, 32);
    t = load_traffic(nbusy, load_param("msgs", 8, 16));
    t.max_len = 1500;
    few = load_traffic(1, 16);
    few.max_len = 1000;
    lossy = load_link();
    setup_side(0);
    setup_side(1);
    load_connect(t, 0, nbusy);
    load_connect(few, nbusy, 2);
    idle_qpn = qpn_of(1, nbusy);
    used_qpn = qpn_of(1, nbusy + 1);
    for (int unsigned i = 0; i < nbusy; i++) make_messages(0, i, t);

    // The idle QP gets twelve receives and no Send, the used QP four Sends into twelve
    for (int k = 0; k < 12; k++) recv_list[1][idle_qpn].push_back(spare_recv(nbusy, 1000));
    few.msgs = 4;
    make_messages(0, nbusy + 1, few);
    for (int k = 0; k < 8; k++) recv_list[1][used_qpn].push_back(spare_recv(nbusy + 1, 1000));
    recvs = recv_count(1);
    count_cq_writes(1, RECV_CQN);

    // The idle QP is left out of the model, whose receives only bind to Sends
    begin
      rq_wqe_t side_recvs[int unsigned][$];
      side_recvs = recv_list[1];
      foreach (side_recvs[qpn]) begin
        if (qpn == idle_qpn) continue;
        for (int k = 0; k < side_recvs[qpn].size(); k++) model.post_recv(1, qpn, side_recvs[qpn][k]);
      end
    end
    post_all_recvs();
    post_sends_quiet(0);
    model.acknowledge_everything();
    note($sformatf("%0d busy QPs, QP %0h idle with 12 receives, QP %0h with 4 Sends into 12", nbusy, idle_qpn,
                   used_qpn));
    warm_requester(nbusy + 2);
    connections = '{nbusy + 1};
    for (int unsigned i = 0; i < nbusy; i++) connections.push_back(i);
    load_begin();
    fork
      ring_waves(connections);
    join_none

    // Wait for the used QP's four receive completions
    waited = 0;
    while (model.cqes.exists(model.cq_key(1, used_qpn, 1)) && model.cqes[model.cq_key(1, used_qpn, 1)].size() != 0
           && waited < 200000) begin
      repeat (64) @(posedge clk);
      waited += 64;
      load_poll(0);
      load_poll(1);
    end
    if (waited >= 200000) fail($sformatf("QP %0h did not complete its four Sends", used_qpn));
    outstanding = model.pending_cqes();
    note($sformatf("QP %0h received its Sends, %0d completions outstanding; moving both QPs to ERR", used_qpn,
                   outstanding));
    if (connections_done(0, nbusy)) fail("the busy QPs finished before the move to ERR");

    // Every receive not consumed is flushed in posting order, then two posted in ERR
    for (int k = 0; k < 12; k++) expect_recv_flush(idle_qpn, recv_list[1][idle_qpn][k], k);
    for (int k = 4; k < 12; k++) expect_recv_flush(used_qpn, recv_list[1][used_qpn][k], k);
    u_b.u_host.command(idle_qpn, `BSR_CMD_ERROR, 0, error);
    u_b.u_host.command(used_qpn, `BSR_CMD_ERROR, 0, error);
    for (int k = 0; k < 2; k++) begin
      rq_wqe_t w;
      w = spare_recv(nbusy, 500);
      u_b.u_host.post_recv(idle_qpn, w);
      expect_recv_flush(idle_qpn, w, 12 + k);
      recvs++;
    end
    u_b.u_host.ring_rq(idle_qpn);
    note("two more receives posted to the idle QP in ERR");

    load_drain(300000);
    note_recv_rate();
    check_memory();
    load_counters(lossy, stat);
    check_cqe_slots(1, RECV_CQN, recvs);
    check_capture(1);
  endtask
