// Forward progress under rewinds, ORD credits, evictions and timeouts

  // One message of connection i from one side, with the buffers and receive WQE it needs
  function automatic void loop_message(int side, int unsigned i, int unsigned op, int unsigned len);
    int other;
    sq_wqe_t w;
    longint unsigned src;
    longint unsigned dst;
    string key;
    other = 1 - side;
    w = '{default: '0};
    w.opcode = op;
    w.len = len;
    w.wr_id = {8'hE0, 8'(side), 16'(i), 32'(wr_seq)};
    wr_seq++;
    w.lkey = mr_key[side];
    w.imm = $urandom;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    key = $sformatf("%0d/%0h", side, w.wr_id);

    if (op == `BSR_WQE_READ) begin
      src = alloc_data(other, len, $urandom % 64);
      load(other, src, random_bytes(len));
      watch_region(other, src, src + len);
      dst = alloc_data(side, len, $urandom % 64);
      watch_region(side, dst - 16, dst + len + 16, key);
      w.laddr = data_va(side, dst);
      w.raddr = data_va(other, src);
      w.rkey = mr_key[other];
    end else begin
      src = alloc_data(side, len, $urandom % 64);
      load(side, src, random_bytes(len));
      w.laddr = data_va(side, src);
      if (op == `BSR_WQE_WRITE) begin
        dst = alloc_data(other, len, $urandom % 64);
        watch_region(other, dst - 16, dst + len + 16, key);
        w.raddr = data_va(other, dst);
        w.rkey = mr_key[other];
      end else begin
        rq_wqe_t rw;
        longint unsigned buffer;
        rw = '{default: '0};
        rw.wr_id = {8'hD0, 8'(other), 16'(i), 32'(wr_seq)};
        wr_seq++;
        buffer = alloc_data(other, len, $urandom % 64);
        rw.laddr = data_va(other, buffer);
        rw.lkey = mr_key[other];
        rw.len = len;
        recv_list[other][qpn_of(other, i)].push_back(rw);
        if (len != 0) watch_region(other, buffer - 16, buffer + len + 16, $sformatf("%0d/%0h", other, rw.wr_id));
      end
    end
    send_list[side][qpn_of(side, i)].push_back(w);
  endfunction

  // Counters of both sides, the link and the checks every loop row shares
  task automatic loop_finish(input string step, input longint unsigned started, output bit [31:0] stat[2][`BSR_STAT_NUM]);
    drain(4000);
    check_memory();
    note_link();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    check_recovery(stat);
    note($sformatf("%s: done in %0d cycles", step, cycle - started));
  endtask

  // Long Writes and one Read at the ORD limit on every QP, with NAKs from a lossy link,
  // so that sessions wait to append while rewinds and ORD credits queue for the same QPs
  task automatic test_loop_tx();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned seed = 5;
    longint unsigned started;
    void'($value$plusargs("link_seed=%d", seed));
    watchdog_limit = 40000;
    ack_timeout_code = 2;
    u_link.a2b.reseed(seed);
    u_link.b2a.reseed(seed * 7 + 3);
    u_link.a2b.set_rates(5000, 0, 0, 0);
    u_link.b2a.set_rates(5000, 0, 0, 0);
    t = traffic_default();
    t.nqp = 24;
    t.msgs = 8;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);

    // ORD of one, so the second Read of a QP waits for the credit of the first
    for (int unsigned i = 0; i < t.nqp; i++) begin
      qp_cfg[0][qpn_of(0, i)].max_ord = 1;
      model.qps[0][qpn_of(0, i)].cfg.max_ord = 1;
      u_a.u_host.create_qp(qp_cfg[0][qpn_of(0, i)]);
      u_a.u_dut.u_ord_check.watch_qp(qpn_of(0, i), qpn_of(1, i), 1, 1024);
    end
    for (int unsigned i = 0; i < t.nqp; i++) begin
      loop_message(0, i, `BSR_WQE_WRITE, 16384);
      loop_message(0, i, `BSR_WQE_READ, 2048 + 64 * i);
      loop_message(0, i, `BSR_WQE_WRITE, 12000);
      loop_message(0, i, `BSR_WQE_READ, 1000);
      loop_message(0, i, `BSR_WQE_WRITE, 16384);
      loop_message(0, i, `BSR_WQE_SEND, 300);
      loop_message(1, i, `BSR_WQE_WRITE, 8192);
      loop_message(1, i, `BSR_WQE_SEND, 100);
    end
    note($sformatf("%0d connections: side a posts Writes of 12 to 16 KB, two Reads at ORD 1 and a Send each",
                   t.nqp));
    started = cycle;
    post_all(0);
    loop_finish("transmit loop", started, stat);
    if (u_link.a2b.dropped + u_link.b2a.dropped == 0) fail("the link dropped nothing");
    if (stat[0][`BSR_STAT_RETRANSMIT] == 0) fail("side a never rewound");
    if (u_a.u_dut.u_ord_check.violations != 0) fail("Reads outstanding beyond ORD");
    loop_capture();
  endtask

  // More QPs than ways in one cache set, with ACK timeouts, rewinds and replayed Read responses
  task automatic test_loop_evict();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned seed = 3;
    longint unsigned started;
    void'($value$plusargs("link_seed=%d", seed));
    watchdog_limit = 40000;
    ack_timeout_code = 1;
    qpn_stride = 128;
    u_link.a2b.reseed(seed);
    u_link.b2a.reseed(seed * 7 + 3);
    u_link.a2b.set_rates(30000, 10000, 0, 0);
    u_link.b2a.set_rates(30000, 10000, 0, 0);
    t = traffic_default();
    t.nqp = 20;
    t.msgs = 8;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, i % 2 ? `BSR_PMTU_256 : `BSR_PMTU_1024, $urandom, $urandom);
    for (int unsigned i = 0; i < t.nqp; i++) begin
      for (int side = 0; side < 2; side++) begin
        loop_message(side, i, `BSR_WQE_READ, 3000);
        loop_message(side, i, `BSR_WQE_WRITE, 2000);
        loop_message(side, i, `BSR_WQE_SEND, 700);
        loop_message(side, i, `BSR_WQE_READ, 600);
      end
    end
    note($sformatf("%0d connections in one cache set on each side, Reads, Writes and Sends both ways, ACK timeout code 1",
                   t.nqp));
    started = cycle;
    post_all(1);
    loop_finish("eviction loop", started, stat);
    for (int side = 0; side < 2; side++) begin
      if (stat[side][`BSR_STAT_CTX_EVICT] == 0) fail($sformatf("side %0d evicted no context", side));
      if (stat[side][`BSR_STAT_TIMEOUT] == 0) note($sformatf("side %0d had no ACK timeout", side));
    end
    if (stat[0][`BSR_STAT_TIMEOUT] + stat[1][`BSR_STAT_TIMEOUT] == 0) fail("no ACK timeout fired on either side");
    loop_capture();
  endtask

  // Decode the capture and match it with the model's packet log, resent frames allowed
  task automatic loop_capture();
    check_capture(1);
  endtask
