// Requester records under load

  localparam int unsigned REC_POOL = 8192;

  // Request frames side a has handed to the link for connection i, resends included
  function automatic int unsigned rec_frames(int unsigned i);
    int unsigned dqpn;
    dqpn = qpn_of(1, i);
    return u_link.a2b.qp_frames.exists(dqpn) ? u_link.a2b.qp_frames[dqpn] : 0;
  endfunction

  // Request packets of the first wqes WQEs of connection i, from the model
  function automatic int unsigned rec_packets(int unsigned i, int unsigned wqes);
    int unsigned n = 0;
    int unsigned dqpn;
    dqpn = qpn_of(1, i);
    foreach (model.pkts[k])
      if (model.pkts[k].side == 0 && model.pkts[k].dqpn == dqpn && model.pkts[k].ssn <= wqes) n++;
    return n;
  endfunction

  // One-packet Writes from side a to side b
  function automatic traffic_t rec_traffic(int unsigned msgs);
    traffic_t t;
    t = traffic_default();
    t.msgs = msgs;
    t.min_len = 0;
    t.max_len = 200;
    t.ops = 4'b0100;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = `BSR_PMTU_256;
    t.both_dirs = 0;
    t.signal_pct = 25;
    return t;
  endfunction

  task automatic rec_setup(input int unsigned rec_cap, input int unsigned nqp, input traffic_t t);
    int unsigned read_cycles = 64;
    void'($value$plusargs("read_latency=%d", read_cycles));
    ack_timeout_code = 5;
    u_a.u_host.u_mem.set_latency(read_cycles, u_a.u_host.u_mem.write_latency);
    setup_side(0);
    setup_side(1);
    u_a.u_host.reg_write(`BSR_REG_REC_CAP, rec_cap);
    for (int unsigned i = 0; i < nqp; i++) connect(i, t, `BSR_PMTU_256, $urandom, $urandom);
    note($sformatf("%0d QPs on side a, REC_CAP %0d, host read latency %0d cycles", nqp, rec_cap, read_cycles));
  endtask

  // Post the receives that side b needs for the messages made so far
  task automatic rec_post_recvs();
    rq_wqe_t side_recvs[int unsigned][$];
    side_recvs = recv_list[1];
    foreach (side_recvs[qpn]) begin
      rq_wqe_t list[$];
      list = side_recvs[qpn];
      foreach (list[k]) begin
        u_b.u_host.post_recv(qpn, list[k]);
        model.post_recv(1, qpn, list[k]);
      end
      if (list.size() != 0) u_b.u_host.ring_rq(qpn);
    end
    recv_list[1].delete();
  endtask

  // Post side a's sends without acknowledging them in the model
  task automatic rec_post(input int unsigned first_qp, input int unsigned nqp);
    rec_post_recvs();
    for (int unsigned i = first_qp; i < first_qp + nqp; i++) begin
      int unsigned qpn;
      sq_wqe_t list[$];
      qpn = qpn_of(0, i);
      list = send_list[0][qpn];
      foreach (list[k]) begin
        u_a.u_host.post_send(qpn, list[k]);
        model.post_send(0, qpn, list[k]);
      end
      u_a.u_host.ring_sq(qpn);
      send_list[0].delete(qpn);
    end
  endtask

  // Wait for the first new frame, then until side a has sent nothing for quiet cycles
  task automatic rec_settle(input string step, input int unsigned quiet, input int unsigned limit);
    int unsigned last;
    longint unsigned since;
    longint unsigned start;
    bit moved = 0;
    last = u_link.a2b.frames_in;
    since = cycle;
    start = cycle;
    while ((!moved || cycle - since < quiet) && cycle - start < limit) begin
      repeat (64) @(posedge clk);
      poll_side(0);
      poll_side(1);
      if (u_link.a2b.frames_in != last) begin
        last = u_link.a2b.frames_in;
        since = cycle;
        moved = 1;
      end
    end
    if (!moved) fail($sformatf("%s: no request frame within %0d cycles", step, limit));
    note($sformatf("%s: %0d request frames after %0d cycles", step, u_link.a2b.frames_in, cycle - start));
  endtask

  // Every QP must stop at exactly REC_CAP WQEs while no acknowledgement arrives
  function automatic int unsigned rec_check_limit(string step, int unsigned nqp, int unsigned posted,
                                                  int unsigned rec_cap);
    int unsigned total = 0;
    for (int unsigned i = 0; i < nqp; i++) begin
      int unsigned want;
      want = rec_packets(i, posted < rec_cap ? posted : rec_cap);
      total += rec_frames(i);
      if (rec_frames(i) != want)
        fail($sformatf("%s: QP %h sent %0d frames, the first %0d WQEs make %0d", step, qpn_of(0, i),
                       rec_frames(i), posted < rec_cap ? posted : rec_cap, want));
    end
    return total;
  endfunction

  // Counters of a clean run against the link and the completions the model matched
  task automatic rec_check_counters(input int unsigned requests);
    bit [31:0] stat[2][`BSR_STAT_NUM];
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    if (stat[0][`BSR_STAT_TX_REQ] != u_link.a2b.frames_in)
      fail($sformatf("side a TX_REQ %0d, the link took %0d frames", stat[0][`BSR_STAT_TX_REQ], u_link.a2b.frames_in));
    if (stat[1][`BSR_STAT_RX_NO_ROOM] == 0 && stat[0][`BSR_STAT_RX_NO_ROOM] == 0) begin
      if (stat[0][`BSR_STAT_TX_REQ] != requests)
        fail($sformatf("side a TX_REQ %0d, expected %0d", stat[0][`BSR_STAT_TX_REQ], requests));
      if (stat[0][`BSR_STAT_RETRANSMIT] + stat[0][`BSR_STAT_TIMEOUT] + stat[0][`BSR_STAT_NAK_RX] != 0)
        fail("side a resent requests on a clean link");
    end else if (stat[1][`BSR_STAT_RX_NO_ROOM] == 0) begin
      // A lost last ACK of a QP is recovered only by the ACK timeout, and
      // side b, which took every request, sees each resent one as a duplicate.
      note($sformatf("side a dropped %0d responses for lack of room", stat[0][`BSR_STAT_RX_NO_ROOM]));
      if (stat[0][`BSR_STAT_NAK_RX] != 0)
        fail($sformatf("side a NAK_RX %0d, but side b dropped no request", stat[0][`BSR_STAT_NAK_RX]));
      if (stat[0][`BSR_STAT_RETRANSMIT] != stat[0][`BSR_STAT_TIMEOUT])
        fail($sformatf("side a RETRANSMIT %0d, TIMEOUT %0d", stat[0][`BSR_STAT_RETRANSMIT],
                       stat[0][`BSR_STAT_TIMEOUT]));
      if (stat[0][`BSR_STAT_TX_REQ] < requests ||
          stat[1][`BSR_STAT_RX_DUP] != stat[0][`BSR_STAT_TX_REQ] - requests)
        fail($sformatf("side a TX_REQ %0d for %0d requests, side b RX_DUP %0d", stat[0][`BSR_STAT_TX_REQ],
                       requests, stat[1][`BSR_STAT_RX_DUP]));
    end else begin
      note($sformatf("side b dropped %0d frames for lack of room", stat[1][`BSR_STAT_RX_NO_ROOM]));
    end
    for (int side = 0; side < 2; side++) begin
      if (stat[side][`BSR_STAT_CQE] != completions[side])
        fail($sformatf("side %0d CQE %0d, %0d completions matched", side, stat[side][`BSR_STAT_CQE], completions[side]));
      if (stat[side][`BSR_STAT_QP_ERR] != 0) fail($sformatf("side %0d QP_ERR %0d", side, stat[side][`BSR_STAT_QP_ERR]));
    end
  endtask

  // Requests the model holds for side a
  function automatic int unsigned rec_requests();
    int unsigned n = 0;
    foreach (model.pkts[k]) if (model.pkts[k].side == 0) n++;
    return n;
  endfunction

  localparam int unsigned REC_QPS = 16;
  localparam int unsigned REC_CAP_SPLIT = REC_POOL / REC_QPS;

  // Sixteen QPs at REC_CAP 512 take every record, then two QPs post in turn
  task automatic test_rec_fill();
    traffic_t t;
    int unsigned total;
    int unsigned pairs = 128;
    int unsigned posted = REC_CAP_SPLIT + 8;
    int unsigned qpns[$];
    int unsigned start_frames[2];
    int unsigned limit_frames;
    longint unsigned released;

    t = rec_traffic(posted);
    rec_setup(REC_CAP_SPLIT, REC_QPS, t);
    for (int unsigned i = 0; i < REC_QPS; i++) make_messages(0, i, t);
    u_link.b2a.hold = 1;
    rec_post(0, REC_QPS);
    note($sformatf("%0d WQEs on each of %0d QPs, acknowledgements held", posted, REC_QPS));
    rec_settle("records in use", 3000, 200000);
    total = rec_check_limit("held", REC_QPS, posted, REC_CAP_SPLIT);
    note($sformatf("%0d request frames held against %0d records", total, REC_POOL));

    // Freed records are taken at once by the WQEs still waiting
    limit_frames = rec_packets(0, REC_CAP_SPLIT);
    u_link.b2a.release_held();
    released = cycle;
    while (rec_frames(0) <= limit_frames && cycle - released < 20000) @(posedge clk);
    note($sformatf("QP %h sent past its limit %0d cycles after the release", qpn_of(0, 0), cycle - released));
    model.acknowledge_everything();
    drain();

    // Records of two QPs taken in turn, one doorbell pair per WQE pair
    note($sformatf("%0d WQEs posted in turn to QPs %h and %h", 2 * pairs, qpn_of(0, 0), qpn_of(0, 1)));
    for (int unsigned i = 0; i < 2; i++) start_frames[i] = rec_frames(i);
    t.msgs = pairs;
    make_messages(0, 0, t);
    make_messages(0, 1, t);
    u_link.b2a.hold = 1;
    rec_post_recvs();
    qpns = '{qpn_of(0, 0), qpn_of(0, 1)};
    for (int unsigned k = 0; k < pairs; k++) begin
      foreach (qpns[n]) begin
        u_a.u_host.post_send(qpns[n], send_list[0][qpns[n]][k]);
        model.post_send(0, qpns[n], send_list[0][qpns[n]][k]);
      end
      u_a.u_host.ring_sq_many(qpns);
    end
    send_list[0].delete();
    rec_settle("interleaved WQEs sent", 3000, 200000);
    for (int unsigned i = 0; i < 2; i++)
      if (rec_frames(i) - start_frames[i] != pairs)
        fail($sformatf("QP %h sent %0d frames while held, expected %0d", qpn_of(0, i), rec_frames(i) - start_frames[i], pairs));
    u_link.b2a.release_held();
    model.acknowledge_everything();
    drain();
    check_memory();
    rec_check_counters(rec_requests());
  endtask

  // REC_CAP 8,192 on sixteen QPs that ask for 128 records more than the pool holds
  task automatic test_rec_cap_max();
    traffic_t t;
    int unsigned total;
    int unsigned posted = REC_CAP_SPLIT + 8;
    t = rec_traffic(posted);
    rec_setup(REC_POOL, REC_QPS, t);
    for (int unsigned i = 0; i < REC_QPS; i++) make_messages(0, i, t);
    u_link.b2a.hold = 1;
    rec_post(0, REC_QPS);
    note($sformatf("%0d WQEs on each of %0d QPs, acknowledgements held", posted, REC_QPS));
    rec_settle("pool exhausted", 3000, 200000);
    total = 0;
    for (int unsigned i = 0; i < REC_QPS; i++) total += rec_frames(i);
    note($sformatf("%0d WQEs sent of %0d posted, with %0d records", total, posted * REC_QPS, REC_POOL));
    u_link.b2a.release_held();
    model.acknowledge_everything();
    drain();
    check_memory();
    rec_check_counters(rec_requests());
  endtask

  // Go-back-N from inside a Write while every record is in use, then recovery on a lossy link
  task automatic test_rec_gbn_lossy();
    traffic_t t;
    traffic_t one;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned seed = 5;
    int unsigned posted = REC_CAP_SPLIT + 8;
    bit [23:0] target_psn;
    bit found = 0;
    bit forwarding = 1;
    bit dropped = 0;
    int unsigned dqpn;
    int unsigned total;

    void'($value$plusargs("link_seed=%d", seed));
    t = rec_traffic(posted);
    rec_setup(REC_CAP_SPLIT, REC_QPS, t);

    // QP 0 sends a three-packet Write every 32nd message
    for (int unsigned m = 0; m < posted; m++) begin
      one = t;
      one.msgs = 1;
      if (m % 32 == 31) begin
        one.ops = 4'b0100;
        one.min_len = 600;
        one.max_len = 600;
      end
      make_messages(0, 0, one);
    end
    for (int unsigned i = 1; i < REC_QPS; i++) make_messages(0, i, t);
    u_link.a2b.hold = 1;
    u_link.b2a.hold = 1;
    rec_post(0, REC_QPS);

    // Lose the Write Middle of the first three-packet Write from SSN 400 on
    dqpn = qpn_of(1, 0);
    foreach (model.pkts[k]) begin
      if (found || model.pkts[k].side != 0 || model.pkts[k].dqpn != dqpn) continue;
      if (model.pkts[k].opcode == OP_WRITE_MIDDLE && model.pkts[k].ssn >= 400) begin
        target_psn = model.pkts[k].psn;
        found = 1;
      end
    end
    if (!found) fail("no Write Middle from SSN 400 on");
    note($sformatf("%0d WQEs on each of %0d QPs, the Write Middle at PSN %h of QP %h will be lost", posted, REC_QPS,
                   target_psn, qpn_of(0, 0)));

    // Forward all other requests to side b
    fork
      while (forwarding) begin
        bsr_tb_frame f;
        roce_hdr_t h;
        bytes_t payload;
        string reason;
        u_link.a2b.take(f, 64);
        if (f == null) continue;
        if (parse_roce(f.data, h, payload, reason) && h.dqpn == dqpn && h.psn == target_psn && !dropped) begin
          dropped = 1;
          note($sformatf("request lost: %s", roce_summary(f.data)));
          continue;
        end
        u_link.a2b.inject(f.data);
      end
    join_none
    rec_settle("records in use", 3000, 200000);
    forwarding = 0;
    repeat (100) @(posedge clk);
    total = rec_check_limit("held", REC_QPS, posted, REC_CAP_SPLIT);
    note($sformatf("%0d request frames against %0d records", total, REC_POOL));
    if (!dropped) fail("the Write Middle was never sent");

    // Rewind inside the Write, with the link now dropping, duplicating and corrupting
    u_link.a2b.reseed(seed);
    u_link.b2a.reseed(seed * 7 + 3);
    u_link.a2b.set_rates(2000, 2000, 1000, 0);
    u_link.b2a.set_rates(2000, 2000, 1000, 0);
    u_link.a2b.release_held();
    u_link.b2a.release_held();
    note($sformatf("responses released, link seed %0d", seed));
    model.acknowledge_everything();
    drain(4000);
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    note($sformatf("link a>b dropped %0d corrupted %0d duplicated %0d, b>a dropped %0d corrupted %0d duplicated %0d",
                   u_link.a2b.dropped, u_link.a2b.corrupted, u_link.a2b.duplicated, u_link.b2a.dropped,
                   u_link.b2a.corrupted, u_link.b2a.duplicated));
    check_recovery(stat);
    if (stat[1][`BSR_STAT_NAK_SEQ_TX] == 0) fail("side b sent no NAK-sequence");
    if (stat[0][`BSR_STAT_RETRANSMIT] == 0) fail("side a did not rewind");
    for (int side = 0; side < 2; side++)
      if (stat[side][`BSR_STAT_CQE] != completions[side])
        fail($sformatf("side %0d CQE %0d, %0d completions matched", side, stat[side][`BSR_STAT_CQE], completions[side]));
  endtask

  // Firmware moves a QP with 512 records to ERR while the pool is full, and a new QP takes them
  task automatic test_rec_flush();
    traffic_t t;
    int unsigned posted = REC_CAP_SPLIT + 8;
    int unsigned late = 256;
    int unsigned qpn;
    sq_wqe_t flushed[$];
    bit error;
    bit [31:0] v;

    t = rec_traffic(posted);
    t.signal_pct = 50;
    rec_setup(REC_CAP_SPLIT, REC_QPS + 1, t);
    qpn = qpn_of(0, 0);
    for (int unsigned i = 0; i < REC_QPS; i++) make_messages(0, i, t);
    flushed = send_list[0][qpn];
    u_link.b2a.hold = 1;
    rec_post(0, REC_QPS);
    rec_settle("records in use", 3000, 200000);
    void'(rec_check_limit("held", REC_QPS, posted, REC_CAP_SPLIT));

    // Side b may have dropped any request of the QP, so its Write targets hold no defined value
    foreach (flushed[k]) begin
      string key;
      key = $sformatf("0/%0h", flushed[k].wr_id);
      if (!cqe_regions.exists(key)) continue;
      foreach (cqe_regions[key][r])
        model.mark_dont_care(cqe_regions[key][r].side, cqe_regions[key][r].lo,
                             cqe_regions[key][r].hi - cqe_regions[key][r].lo);
      cqe_regions.delete(key);
    end

    // Every WQE of the QP completes flushed, in posting order
    note($sformatf("QP %h moved to ERR with %0d WQEs in flight and %0d not sent", qpn, REC_CAP_SPLIT,
                   posted - REC_CAP_SPLIT));
    u_a.u_host.command(qpn, `BSR_CMD_ERROR, 0, error);
    model.fail_wqe(0, qpn, 1, `BSR_ST_WR_FLUSH_ERR);
    while (model.cqes.exists(model.cq_key(0, qpn, 0)) && model.cqes[model.cq_key(0, qpn, 0)].size() != 0 &&
           errors < 20) begin
      repeat (64) @(posedge clk);
      poll_side(0);
      poll_side(1);
    end
    note($sformatf("flush of QP %h complete", qpn));

    // The flushed QP's records serve a new QP while the other acknowledgements are still held
    t.msgs = late;
    make_messages(0, REC_QPS, t);
    rec_post(REC_QPS, 1);
    rec_settle("new QP after the flush", 3000, 100000);
    if (rec_frames(REC_QPS) != rec_packets(REC_QPS, late))
      fail($sformatf("the new QP sent %0d of %0d requests while %0d records were free", rec_frames(REC_QPS),
                     rec_packets(REC_QPS, late), REC_CAP_SPLIT));

    // Held ACKs for the flushed QP must change nothing
    u_link.b2a.release_held();
    model.acknowledge_everything();
    drain();
    check_memory();
    read_stat(0, `BSR_STAT_QP_ERR, v);
    if (v != 0) fail($sformatf("side a QP_ERR %0d after a firmware ERROR, expected 0", v));
    read_stat(0, `BSR_STAT_CQE, v);
    if (v != completions[0]) fail($sformatf("side a CQE %0d, %0d completions matched", v, completions[0]));
    note_stats("at the end");
  endtask

  // Requester completions pile up in the completion engine while side a's host takes no writes
  task automatic test_rec_cq_hold();
    traffic_t t;
    int unsigned posted = 800;
    longint unsigned start;

    t = rec_traffic(posted);
    t.max_len = 64;
    t.signal_pct = 100;
    rec_setup(REC_POOL, 1, t);
    make_messages(0, 0, t);

    // Stop side a's host writes, so that its completion requests wait in the
    // completion engine's input queue, which holds 516 of them.
    u_a.u_host.u_mem.aw_ready_pct = 0;
    u_a.u_host.u_mem.w_ready_pct = 0;
    rec_post(0, 1);
    note($sformatf("%0d signaled WQEs on QP %h, side a's host writes stopped", posted, qpn_of(0, 0)));
    rec_settle("writes stopped", 3000, 200000);
    note($sformatf("%0d of %0d requests sent while the completions wait", rec_frames(0),
                   rec_packets(0, posted)));

    // Let the completions out and match every one
    start = cycle;
    u_a.u_host.u_mem.aw_ready_pct = 100;
    u_a.u_host.u_mem.w_ready_pct = 100;
    note("side a's host writes released");
    model.acknowledge_everything();
    drain();
    note($sformatf("drained %0d cycles after the release", cycle - start));
    check_memory();
    rec_check_counters(rec_requests());
  endtask
