// Error, flush, resend and packet-rate cases against the scripted peer

  localparam int unsigned EVENT_EQN = 0;
  localparam int unsigned CQ_EQN = 1;

  // Event queues kept by the test
  longint unsigned eq_base[int unsigned];
  int unsigned     eq_log[int unsigned];
  int unsigned     eq_cons[int unsigned];

  task automatic add_eq(input int unsigned eqn, input int unsigned log_entries);
    bit [255:0] e;
    eq_base[eqn] = u_dut.u_host.alloc_ring(`BSR_EQE_BYTES << log_entries);
    eq_log[eqn] = log_entries;
    eq_cons[eqn] = 0;
    u_dut.u_host.zero(eq_base[eqn], `BSR_EQE_BYTES << log_entries);
    e = '0;
    e[`BSR_EQE_T_BASE] = eq_base[eqn];
    e[`BSR_EQE_T_LOG] = log_entries;
    e[`BSR_EQE_T_VALID] = 1'b1;
    u_dut.u_host.table_write(`BSR_TBL_EQ, eqn, e);
  endtask

  // Point a CQ at an EQ, which resets the CQ
  task automatic route_cq(input int unsigned cqn, input int unsigned eqn);
    bit [255:0] e;
    e = '0;
    e[`BSR_CQE_T_BASE] = u_dut.u_host.cq_rings[cqn].base;
    e[`BSR_CQE_T_LOG] = u_dut.u_host.cq_rings[cqn].log;
    e[`BSR_CQE_T_EQN] = eqn;
    e[`BSR_CQE_T_VALID] = 1'b1;
    e[`BSR_CQE_T_EQ_EN] = 1'b1;
    u_dut.u_host.table_write(`BSR_TBL_CQ, cqn, e);
  endtask

  // Take the next event if its owner bit says it is new
  function automatic bit poll_eq(int unsigned eqn, output bit [7:0] kind, output bit [23:0] source);
    bit [127:0] e;
    longint unsigned addr;
    int unsigned cons;
    cons = eq_cons[eqn];
    addr = eq_base[eqn] + longint'(cons % (1 << eq_log[eqn])) * `BSR_EQE_BYTES;
    for (int i = 0; i < `BSR_EQE_BYTES; i++) e[8 * i +: 8] = u_dut.u_host.u_mem.read_byte(addr + i);
    kind = e[`BSR_EQE_TYPE];
    source = e[`BSR_EQE_SOURCE];
    if (e[`BSR_EQE_OWNER] != !cons[eq_log[eqn]]) return 0;
    eq_cons[eqn] = cons + 1;
    return 1;
  endfunction

  // Compare the events now in an EQ with a list of type and source pairs
  task automatic expect_events(input string step, input int unsigned eqn, input bit [7:0] kinds[$],
                               input bit [23:0] sources[$]);
    bit [7:0] kind;
    bit [23:0] source;
    int unsigned n = 0;
    while (poll_eq(eqn, kind, source)) begin
      if (n >= kinds.size()) fail($sformatf("%s: unexpected event type %0d source %0h on EQ %0d", step, kind, source, eqn));
      else if (kind != kinds[n] || source != sources[n])
        fail($sformatf("%s: event %0d on EQ %0d is type %0d source %0h, expected type %0d source %0h", step, n, eqn,
                       kind, source, kinds[n], sources[n]));
      n++;
    end
    if (n < kinds.size()) fail($sformatf("%s: %0d of %0d events on EQ %0d", step, n, kinds.size(), eqn));
    note($sformatf("%s: %0d events on EQ %0d", step, n, eqn));
  endtask

  // QP for the error cases, on the go-back-N QPN so that the gbn helpers apply
  task automatic err_setup(input int unsigned retry, input int unsigned rnr_retry, input int unsigned sq_log,
                           input int unsigned rec_cap, output qp_cfg_t cfg);
    setup();
    add_eq(EVENT_EQN, 4);
    u_dut.u_host.reg_write(`BSR_REG_REC_CAP, rec_cap);
    cfg = peer_cfg(GBN_QPN, GBN_PEER_QPN);
    cfg.pmtu_code = `BSR_PMTU_256;
    cfg.sq_psn = 24'hFFFFFF - 24'd1;
    cfg.ack_timeout = 4;
    cfg.retry = retry;
    cfg.rnr_retry = rnr_retry;
    cfg.min_rnr = 1;
    cfg.sq_log = sq_log;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    note($sformatf("QP %h, start PSN %h, retry %0d, RNR retry %0d, REC_CAP %0d", GBN_QPN, cfg.sq_psn, retry,
                   rnr_retry, rec_cap));
  endtask

  // Completions on both CQs, with a limit that allows for timeouts
  task automatic err_completions(input string step, input int unsigned limit, input int unsigned quiet_cycles);
    int unsigned waited = 0;
    while (model.pending_cqes() != 0 && waited < limit && errors < 20) begin
      repeat (64) @(posedge clk);
      waited += 64;
      poll(SEND_CQN);
      poll(RECV_CQN);
    end
    if (model.pending_cqes() != 0)
      fail($sformatf("%s: %0d completions missing after %0d cycles", step, model.pending_cqes(), waited));
    repeat (quiet_cycles) @(posedge clk);
    poll(SEND_CQN);
    poll(RECV_CQN);
    note($sformatf("%s: %0d completions so far", step, completions));
  endtask

  // Take request frames until none comes for a while, each checked against the model's packet at its PSN
  task automatic take_requests(input string what, input int unsigned first_cycles, input int unsigned quiet_cycles,
                               output bit [23:0] psns[$]);
    bsr_tb_frame f;
    psns.delete();
    forever begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      int k;
      u_link.a2b.take(f, psns.size() == 0 ? first_cycles : quiet_cycles);
      if (f == null) break;
      if (!parse_roce(f.data, h, payload, reason)) begin
        fail($sformatf("%s: engine frame is not RoCEv2: %s", what, reason));
        continue;
      end
      if (h.opcode == OP_ACKNOWLEDGE || h.opcode == 8'h81) begin
        note($sformatf("%s: responder frame %s", what, roce_summary(f.data)));
        continue;
      end
      k = gbn_index(h.psn);
      if (k < 0) begin
        fail($sformatf("%s: engine sent %s, which is no model packet", what, roce_summary(f.data)));
        continue;
      end
      check_request(f, model.pkts[k], gbn_payload[k]);
      psns.push_back(h.psn);
    end
    note($sformatf("%s: %0d requests", what, psns.size()));
  endtask

  function automatic string psn_list(bit [23:0] psns[$]);
    string s = "";
    foreach (psns[k]) s = {s, $sformatf(" %h", psns[k])};
    return s;
  endfunction

  task automatic check_stat(input string name, input int unsigned index, input int unsigned want);
    bit [31:0] value;
    u_dut.u_host.read_stat(index, value);
    if (value != want) fail($sformatf("%s %0d, expected %0d", name, value, want));
  endtask

  // Retry exhaustion with two WQEs acknowledged, two more sent and two never sent
  task automatic test_flush_retry_exc();
    qp_cfg_t cfg;
    bit [23:0] s;
    bit [23:0] psns[$];
    stat_vec_t stat;
    sq_wqe_t w;

    err_setup(1, 7, 4, 4, cfg);
    s = cfg.sq_psn;
    for (int k = 0; k < 8; k++) gbn_post(k % 2 ? `BSR_WQE_WRITE : `BSR_WQE_SEND, 40 + 16 * k, 64'hEE01 + k);
    u_dut.u_host.ring_sq(GBN_QPN);
    take_requests("first pass, four records allowed", 20000, 3000, psns);
    if (psns.size() != 4) fail($sformatf("%0d requests sent with REC_CAP 4, expected 4:%s", psns.size(), psn_list(psns)));

    // The ACK of two frees two records, so two more go out
    gbn_respond("ACK of the first two", 8'h00, s + 24'd1, 2);
    err_completions("after the ACK", 20000, 0);
    take_requests("after the ACK", 20000, 3000, psns);
    if (psns.size() != 2 || psns[0] != s + 24'd4) fail($sformatf("after the ACK the engine sent%s, expected %h and %h",
                                                                 psn_list(psns), s + 24'd4, s + 24'd5));

    // One timeout resends the four in flight, the next one exhausts the count
    take_requests("resend after the timeout", 60000, 3000, psns);
    if (psns.size() != 4 || psns[0] != s + 24'd2) fail($sformatf("the timeout resent%s, expected %h to %h",
                                                                 psn_list(psns), s + 24'd2, s + 24'd5));
    model.fail_wqe(0, GBN_QPN, 3, `BSR_ST_RETRY_EXC_ERR);
    err_completions("failed, in-flight and unsent WQEs", 200000, 2000);
    gbn_quiet("after the error", 2000);

    // A WQE posted in ERR is flushed behind the others
    w = '{default: '0};
    w.opcode = `BSR_WQE_SEND;
    w.wr_id = 64'hEE09;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    u_dut.u_host.post_send(GBN_QPN, w);
    model_post_send_in_error(model, 0, GBN_QPN, w);
    u_dut.u_host.ring_sq(GBN_QPN);
    err_completions("WQE posted in ERR", 20000, 1000);
    gbn_quiet("after the flush", 2000);

    expect_events("QP fatal", EVENT_EQN, '{`BSR_EQE_QP_FATAL}, '{GBN_QPN});
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_QP_ERR] != 1) fail($sformatf("QP_ERR %0d, expected 1", stat[`BSR_STAT_QP_ERR]));
    if (stat[`BSR_STAT_TIMEOUT] != 2) fail($sformatf("TIMEOUT %0d, expected 2", stat[`BSR_STAT_TIMEOUT]));
    if (stat[`BSR_STAT_TX_REQ] != 10) fail($sformatf("TX_REQ %0d, expected 10", stat[`BSR_STAT_TX_REQ]));
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // RNR retry exhaustion in the same shape
  task automatic test_flush_rnr_exc();
    qp_cfg_t cfg;
    bit [23:0] s;
    bit [23:0] psns[$];
    stat_vec_t stat;

    err_setup(7, 1, 4, 4, cfg);
    s = cfg.sq_psn;
    for (int k = 0; k < 6; k++) gbn_post(k == 2 ? `BSR_WQE_SEND_IMM : `BSR_WQE_SEND, 64 + 32 * k, 64'hEF01 + k);
    u_dut.u_host.ring_sq(GBN_QPN);
    take_requests("first pass", 20000, 3000, psns);
    if (psns.size() != 4) fail($sformatf("%0d requests sent with REC_CAP 4:%s", psns.size(), psn_list(psns)));
    gbn_respond("ACK of the first", 8'h00, s, 1);
    err_completions("after the ACK", 20000, 0);
    take_requests("after the ACK", 20000, 3000, psns);
    if (psns.size() != 1 || psns[0] != s + 24'd4) fail($sformatf("after the ACK the engine sent%s, expected %h",
                                                                 psn_list(psns), s + 24'd4));

    // First RNR NAK is retried after its timer, the second exhausts the RNR count
    gbn_respond("RNR NAK, 10 us", 8'h21, s + 24'd1, 1);
    take_requests("resend after the RNR wait", 30000, 3000, psns);
    if (psns.size() != 4 || psns[0] != s + 24'd1) fail($sformatf("the RNR wait resent%s, expected %h to %h",
                                                                 psn_list(psns), s + 24'd1, s + 24'd4));
    gbn_respond("second RNR NAK", 8'h21, s + 24'd1, 1);
    model.fail_wqe(0, GBN_QPN, 2, `BSR_ST_RNR_RETRY_EXC_ERR);
    err_completions("failed, in-flight and unsent WQEs", 100000, 2000);
    gbn_quiet("after the error", 40000);

    expect_events("QP fatal", EVENT_EQN, '{`BSR_EQE_QP_FATAL}, '{GBN_QPN});
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_RNR_RX] != 2) fail($sformatf("RNR_RX %0d, expected 2", stat[`BSR_STAT_RNR_RX]));
    if (stat[`BSR_STAT_QP_ERR] != 1) fail($sformatf("QP_ERR %0d, expected 1", stat[`BSR_STAT_QP_ERR]));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // Post receive WQEs for a QP in both the host and the model
  task automatic err_post_recvs(input int unsigned qpn, input int unsigned count, input bit [63:0] wr_base);
    for (int k = 0; k < count; k++) begin
      rq_wqe_t r;
      r = '{wr_id: wr_base + k, laddr: u_dut.u_host.data_va(u_dut.u_host.alloc_data(256, 0)), lkey: mr_key, len: 256};
      u_dut.u_host.post_recv(qpn, r);
      model.post_recv(0, qpn, r);
    end
    u_dut.u_host.ring_rq(qpn);
  endtask

  // The peer sends one Send Only to the engine's QP
  function automatic void peer_send(int unsigned qpn, bit [23:0] psn, int unsigned len, bit ce = 0);
    roce_hdr_t h;
    pkt_t p;
    bytes_t data;
    h = peer_header(qpn, OP_SEND_ONLY, psn);
    h.ackreq = 1;
    if (ce) h.tos[1:0] = 2'b11;
    data = random_bytes(len);
    u_link.b2a.inject(build_roce(h, data));
    p = '{default: '0};
    p.opcode = OP_SEND_ONLY;
    p.psn = psn;
    p.ackreq = 1;
    p.dqpn = qpn;
    p.payload_len = len;
    model.peer_request(0, qpn, p, data);
  endfunction

  // Firmware moves a QP to ERR with records in flight, unsent WQEs and receive WQEs
  task automatic test_flush_fw_error();
    qp_cfg_t cfg;
    bit [23:0] s;
    bit [23:0] psns[$];
    bit error;
    stat_vec_t stat;
    sq_wqe_t w;
    rq_wqe_t r;

    err_setup(7, 7, 4, 2, cfg);
    s = cfg.sq_psn;
    err_post_recvs(GBN_QPN, 4, 64'hF100);
    peer_send(GBN_QPN, cfg.rq_psn, 100);
    expect_completions("one receive", 1000);
    for (int k = 0; k < 6; k++) gbn_post(`BSR_WQE_SEND, 32 + k, 64'hF001 + k);
    u_dut.u_host.ring_sq(GBN_QPN);
    take_requests("first pass, two records allowed", 20000, 3000, psns);
    if (psns.size() != 2) fail($sformatf("%0d requests sent with REC_CAP 2:%s", psns.size(), psn_list(psns)));

    // Two records in flight, four WQEs unsent, three receive WQEs posted
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    note("QP moved to ERR by command");
    model.fail_wqe(0, GBN_QPN, 1, `BSR_ST_WR_FLUSH_ERR);
    model_flush_rq(model, 0, GBN_QPN);
    err_completions("send and receive flush", 40000, 2000);

    // WQEs posted in ERR on both queues
    w = '{default: '0};
    w.opcode = `BSR_WQE_WRITE;
    w.wr_id = 64'hF010;
    u_dut.u_host.post_send(GBN_QPN, w);
    model_post_send_in_error(model, 0, GBN_QPN, w);
    u_dut.u_host.ring_sq(GBN_QPN);
    r = '{wr_id: 64'hF110, laddr: u_dut.u_host.data_va(u_dut.u_host.alloc_data(64, 0)), lkey: mr_key, len: 64};
    u_dut.u_host.post_recv(GBN_QPN, r);
    model_post_recv_in_error(model, 0, GBN_QPN, r);
    u_dut.u_host.ring_rq(GBN_QPN);
    err_completions("WQEs posted in ERR", 20000, 1000);

    // A request for the QP in ERR is dropped without an answer
    begin
      roce_hdr_t h;
      bytes_t data;
      h = peer_header(GBN_QPN, OP_SEND_ONLY, cfg.rq_psn + 24'd1);
      h.ackreq = 1;
      data = random_bytes(20);
      u_link.b2a.inject(build_roce(h, data));
    end
    gbn_quiet("after a request in ERR", 3000);
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_RX_DROP_QP] != 1) fail($sformatf("RX_DROP_QP %0d, expected 1", stat[`BSR_STAT_RX_DROP_QP]));
    // A firmware command moves the QP to ERR without counting it
    if (stat[`BSR_STAT_QP_ERR] != 0) fail($sformatf("QP_ERR %0d, expected 0", stat[`BSR_STAT_QP_ERR]));
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // A QP on an SRQ moved to ERR raises the last-WQE-reached event
  task automatic test_flush_srq_last();
    localparam int unsigned SRQN = 3;
    qp_cfg_t cfg;
    bit error;

    setup();
    add_eq(EVENT_EQN, 4);
    u_dut.u_host.add_srq(SRQN, 4, 24'd1);
    for (int k = 0; k < 4; k++) begin
      rq_wqe_t r;
      r = '{wr_id: 64'hF200 + k, laddr: u_dut.u_host.data_va(u_dut.u_host.alloc_data(128, 0)), lkey: mr_key, len: 128};
      u_dut.u_host.post_srq(SRQN, r);
      model.post_srq(0, SRQN, r);
    end
    u_dut.u_host.ring_srq(SRQN);
    cfg = peer_cfg(GBN_QPN, GBN_PEER_QPN);
    cfg.srq = 1;
    cfg.srqn = SRQN;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    peer_send(GBN_QPN, cfg.rq_psn, 60);
    expect_completions("one receive on the SRQ", 1000);

    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    note("QP on the SRQ moved to ERR by command");
    repeat (4000) @(posedge clk);
    poll(SEND_CQN);
    poll(RECV_CQN);
    begin
      bit [7:0] kind;
      bit [23:0] source;
      int unsigned found = 0;
      while (poll_eq(EVENT_EQN, kind, source)) begin
        note($sformatf("event type %0d source %0h", kind, source));
        if (kind == `BSR_EQE_SRQ_LAST_WQE && source == GBN_QPN) found++;
        else if (kind != `BSR_EQE_QP_FATAL || source != GBN_QPN) fail("unexpected event");
      end
      if (found != 1) fail($sformatf("%0d last-WQE-reached events for QP %h, expected 1", found, GBN_QPN));
    end
    if (u_dut.u_host.srq_rings[SRQN].cons != 4) fail("SRQ producer changed");
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // A full CQ drops the CQE, enters error and raises its event on the CQ's EQ
  task automatic test_err_cq_full();
    qp_cfg_t cfg;
    cqe_t c;
    bit [7:0] kinds[$];
    bit [23:0] sources[$];
    int unsigned taken = 0;

    setup(2);
    add_eq(EVENT_EQN, 4);
    add_eq(CQ_EQN, 4);
    route_cq(RECV_CQN, CQ_EQN);
    cfg = peer_cfg(GBN_QPN, GBN_PEER_QPN);
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    err_post_recvs(GBN_QPN, 6, 64'hF300);

    // Four entries fit and the fifth and sixth find the CQ full, because no entry is returned
    for (int k = 0; k < 6; k++) begin
      if (k < 4) peer_send(GBN_QPN, cfg.rq_psn + k, 32);
      else begin
        roce_hdr_t h;
        h = peer_header(GBN_QPN, OP_SEND_ONLY, cfg.rq_psn + k);
        h.ackreq = 1;
        u_link.b2a.inject(build_roce(h, random_bytes(32)));
      end
      repeat (400) @(posedge clk);
    end
    repeat (4000) @(posedge clk);
    while (u_dut.u_host.poll_cq(RECV_CQN, c)) begin
      taken++;
      void'(model.check_cqe(0, c));
    end
    if (taken != 4 || model.pending_cqes() != 0)
      fail($sformatf("%0d receive CQEs in a CQ of 4, %0d expected ones missing", taken, model.pending_cqes()));
    kinds = '{`BSR_EQE_CQ_ERROR};
    sources = '{RECV_CQN};
    expect_events("CQ overflow", CQ_EQN, kinds, sources);
    kinds.delete();
    sources.delete();
    expect_events("nothing on EQ 0", EVENT_EQN, kinds, sources);
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // SLVERR on a CQE write, then on an EQE write
  task automatic test_err_cqe_write();
    qp_cfg_t cfg;
    cqe_t c;
    longint unsigned addr;
    bit [7:0] kinds[$];
    bit [23:0] sources[$];
    int unsigned taken = 0;
    int unsigned slots_per_beat;

    setup(4);
    add_eq(EVENT_EQN, 4);
    add_eq(CQ_EQN, 4);
    route_cq(SEND_CQN, CQ_EQN);
    cfg = peer_cfg(GBN_QPN, GBN_PEER_QPN);
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    err_post_recvs(GBN_QPN, 6, 64'hF400);

    // The first CQE of the second bus beat fails, because an error response covers the whole burst
    slots_per_beat = DATA_W / 8 / `BSR_CQE_BYTES;
    addr = u_dut.u_host.cq_rings[RECV_CQN].base + slots_per_beat * `BSR_CQE_BYTES;
    u_dut.u_host.u_mem.inject_errors(1, 1, `BSR_RESP_SLVERR, addr, addr + `BSR_CQE_BYTES);
    for (int k = 0; k <= slots_per_beat; k++) begin
      if (k < slots_per_beat) peer_send(GBN_QPN, cfg.rq_psn + k, 32);
      else begin
        roce_hdr_t h;
        h = peer_header(GBN_QPN, OP_SEND_ONLY, cfg.rq_psn + k);
        h.ackreq = 1;
        u_link.b2a.inject(build_roce(h, random_bytes(32)));
      end
      repeat (2000) @(posedge clk);
    end
    repeat (2000) @(posedge clk);
    while (u_dut.u_host.poll_cq(RECV_CQN, c)) begin
      taken++;
      void'(model.check_cqe(0, c));
    end
    if (taken != slots_per_beat || model.pending_cqes() != 0)
      fail($sformatf("%0d receive CQEs before the failed write, expected %0d", taken, slots_per_beat));
    kinds = '{`BSR_EQE_CQ_ERROR};
    sources = '{RECV_CQN};
    expect_events("CQE write error", EVENT_EQN, kinds, sources);
    check_stat("DMA_ERR after a CQE write error", `BSR_STAT_DMA_ERR, 1);

    // Fail the completion event of armed EQ 1, so that EQ 1 enters error and EQ 0 gets an EQ error
    addr = eq_base[CQ_EQN];
    u_dut.u_host.u_mem.inject_errors(1, 1, `BSR_RESP_SLVERR, addr, addr + (`BSR_EQE_BYTES << 4));
    u_dut.u_host.ring_cq(SEND_CQN, `BSR_DB_ARM_NEXT);
    gbn_payload.delete();
    gbn_post(`BSR_WQE_SEND, 16, 64'hF4A0);
    u_dut.u_host.ring_sq(GBN_QPN);
    begin
      bit [23:0] psns[$];
      take_requests("Send for the completion event", 20000, 3000, psns);
    end
    gbn_respond("ACK", 8'h00, cfg.sq_psn, 1);
    repeat (4000) @(posedge clk);
    poll(SEND_CQN);
    if (model.pending_cqes() != 0) fail("the send completion was not written");
    kinds = '{`BSR_EQE_EQ_ERROR};
    sources = '{CQ_EQN};
    expect_events("EQE write error", EVENT_EQN, kinds, sources);
    kinds.delete();
    sources.delete();
    expect_events("EQ 1 in error", CQ_EQN, kinds, sources);
    check_stat("DMA_ERR after a CQE and an EQE write error", `BSR_STAT_DMA_ERR, 2);
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // EQ 0 of two entries takes two QP fatal events, the third overflows it, and nothing follows
  task automatic test_err_eq_overflow();
    localparam int unsigned NQP = 4;
    qp_cfg_t cfg[NQP];
    bit [7:0] kinds[$];
    bit [23:0] sources[$];
    bytes_t none;

    setup();
    add_eq(EVENT_EQN, 1);
    for (int q = 0; q < NQP; q++) begin
      cfg[q] = peer_cfg(GBN_QPN + q, GBN_PEER_QPN + q);
      u_dut.u_host.create_qp(cfg[q]);
      model.add_qp(0, cfg[q]);
    end

    // One Send per QP, each answered with a remote access NAK in turn
    for (int q = 0; q < NQP; q++) begin
      sq_wqe_t w;
      bsr_tb_frame f;
      roce_hdr_t h;
      w = '{default: '0};
      w.opcode = `BSR_WQE_SEND;
      w.wr_id = 64'hF500 + q;
      w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
      u_dut.u_host.post_send(GBN_QPN + q, w);
      model.post_send(0, GBN_QPN + q, w);
      u_dut.u_host.ring_sq(GBN_QPN + q);
      u_link.a2b.take(f, 20000);
      if (f == null) begin
        fail($sformatf("QP %h sent nothing", GBN_QPN + q));
        continue;
      end
      h = peer_header(GBN_QPN + q, OP_ACKNOWLEDGE, cfg[q].sq_psn);
      h.syndrome = 8'h62;
      u_link.b2a.inject(build_roce(h, none));
      note($sformatf("peer sends a remote access NAK to QP %h", GBN_QPN + q));
      model.fail_wqe(0, GBN_QPN + q, 1, `BSR_ST_REM_ACCESS_ERR);
      expect_completions($sformatf("QP %h failed", GBN_QPN + q), 2000);
    end
    kinds = '{`BSR_EQE_QP_FATAL, `BSR_EQE_QP_FATAL};
    sources = '{GBN_QPN, GBN_QPN + 1};
    expect_events("two events fit", EVENT_EQN, kinds, sources);
    check_stat("EQE", `BSR_STAT_EQE, 2);
    check_stat("QP_ERR", `BSR_STAT_QP_ERR, NQP);
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // Check the NAK to resend time against 150 cycles, one host read latency and 32 cycles of transit
  function automatic void resend_budget(string what, longint unsigned at, longint unsigned from,
                                        int unsigned extra = 0);
    longint unsigned took;
    int unsigned budget;
    took = at - from;
    budget = 150 + u_dut.u_host.u_mem.read_latency + 32 + extra;
    note($sformatf("%s: first resent packet after %0d cycles, budget %0d (150 + %0d read latency + 32 transit%s)",
                   what, took, budget, u_dut.u_host.u_mem.read_latency,
                   extra != 0 ? $sformatf(" + %0d", extra) : ""));
    if (at == 0 || took > budget) fail($sformatf("%s: %0d cycles to the first resent packet, budget %0d", what, took, budget));
  endfunction

  // NAK-sequence inside a six-packet Write, SQ full and the records at the cap
  task automatic test_resend_nak_write();
    qp_cfg_t cfg;
    bit [23:0] s;
    bit [23:0] psns[$];
    longint unsigned at;
    longint unsigned sent_at;
    bit ok;

    err_setup(7, 7, 3, 8, cfg);
    s = cfg.sq_psn;
    gbn_post(`BSR_WQE_WRITE, 1500, 64'hAB01);
    for (int k = 1; k < 8; k++) gbn_post(`BSR_WQE_SEND, 100, 64'hAB01 + k);
    u_dut.u_host.ring_sq(GBN_QPN);
    note("SQ of 8 full: a Write of 6 packets and 7 Sends, REC_CAP 8");
    take_requests("first pass", 20000, 3000, psns);
    if (psns.size() != 13) fail($sformatf("%0d requests, expected 13", psns.size()));

    gbn_respond("NAK-sequence inside the Write", 8'h60, s + 24'd3, 0);
    sent_at = cycle;
    gbn_expect("first resent packet", s + 24'd3, 20000, at, ok);
    resend_budget("NAK inside a Write", at, sent_at);
    take_requests("rest of the resend", 20000, 3000, psns);
    gbn_respond("ACK of everything", 8'h00, s + 24'd12, 8);
    err_completions("after the last ACK", 20000, 500);
  endtask

  // NAK-sequence at the first packet of a three-packet Send
  task automatic test_resend_nak_send();
    qp_cfg_t cfg;
    bit [23:0] s;
    bit [23:0] psns[$];
    longint unsigned at;
    longint unsigned sent_at;
    bit ok;

    err_setup(7, 7, 4, 64, cfg);
    s = cfg.sq_psn;
    gbn_post(`BSR_WQE_SEND, 100, 64'hAC01);
    gbn_post(`BSR_WQE_SEND, 700, 64'hAC02);
    u_dut.u_host.ring_sq(GBN_QPN);
    take_requests("first pass", 20000, 3000, psns);
    gbn_respond("NAK-sequence at the Send's first packet", 8'h60, s + 24'd1, 1);
    sent_at = cycle;
    gbn_expect("first resent packet", s + 24'd1, 20000, at, ok);
    resend_budget("NAK at a Send First", at, sent_at);
    take_requests("rest of the resend", 20000, 3000, psns);
    gbn_respond("ACK", 8'h00, s + 24'd3, 2);
    err_completions("after the last ACK", 20000, 500);
  endtask

  // Read responses with a gap, so that the one after the gap is an implied NAK
  task automatic test_resend_implied_nak();
    qp_cfg_t cfg;
    bit [23:0] s;
    sq_wqe_t w;
    longint unsigned buffer;
    longint unsigned at;
    longint unsigned sent_at;
    bsr_tb_frame f;
    roce_hdr_t h;
    bytes_t payload;
    bytes_t data;
    string reason;

    err_setup(7, 7, 4, 64, cfg);
    s = cfg.sq_psn;
    buffer = u_dut.u_host.alloc_data(768, 0);
    w = '{default: '0};
    w.opcode = `BSR_WQE_READ;
    w.len = 768;
    w.wr_id = 64'hAD01;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    w.laddr = u_dut.u_host.data_va(buffer);
    w.lkey = mr_key;
    w.raddr = 64'h0000_0000_0009_0000;
    w.rkey = 32'h0000_4321;
    u_dut.u_host.post_send(GBN_QPN, w);
    model.post_send(0, GBN_QPN, w);
    u_dut.u_host.ring_sq(GBN_QPN);
    u_link.a2b.take(f, 20000);
    if (f == null || !parse_roce(f.data, h, payload, reason) || h.opcode != OP_READ_REQUEST || h.psn != s) begin
      fail("the Read request was not sent");
      return;
    end
    note($sformatf("Read request: %s", roce_summary(f.data)));

    // Send the first response and then the last, whose PSN is one above the expected one
    data = random_bytes(256);
    h = peer_header(GBN_QPN, OP_READ_RESPONSE_FIRST, s);
    h.msn = 0;
    u_link.b2a.inject(build_roce(h, data));
    h = peer_header(GBN_QPN, OP_READ_RESPONSE_LAST, s + 24'd2);
    h.msn = 1;
    u_link.b2a.inject(build_roce(h, random_bytes(256)));
    sent_at = cycle;
    note("peer sends the first and last read responses, the middle one is lost");

    // The restart is a Read of the remaining 512 bytes from PSN s+1
    u_link.a2b.take(f, 20000);
    at = f == null ? 0 : cycle;
    if (f == null || !parse_roce(f.data, h, payload, reason)) begin
      fail("no Read request after the implied NAK");
      return;
    end
    note($sformatf("resent: %s", roce_summary(f.data)));
    if (h.opcode != OP_READ_REQUEST || h.psn != s + 24'd1 || h.va != w.raddr + 256 || h.dmalen != 512 ||
        h.rkey != w.rkey)
      fail($sformatf("restart is op %02h psn %h va %h len %0d, expected a Read at %h va %h len 512", h.opcode,
                     h.psn, h.va, h.dmalen, s + 24'd1, w.raddr + 256));
    resend_budget("implied NAK", at, sent_at);
  endtask

  // Transport timeout, from the computed timer deadline to the first resent packet
  task automatic test_resend_timeout();
    qp_cfg_t cfg;
    bit [23:0] s;
    bit [23:0] psns[$];
    longint unsigned at;
    longint unsigned sent_at;
    longint unsigned deadline;
    bit ok;

    err_setup(7, 7, 4, 64, cfg);
    s = cfg.sq_psn;
    gbn_post(`BSR_WQE_WRITE, 600, 64'hAE01);
    u_dut.u_host.ring_sq(GBN_QPN);
    take_requests("first pass", 20000, 1000, psns);
    gbn_respond("ACK of the first packet", 8'h00, s, 0);
    sent_at = cycle;

    // The ACK restarts the timer for 4.096 us times 2^4, and the wheel may add one tick
    deadline = sent_at + longint'($ceil(4.096 * 16.0 * 480.0));
    gbn_expect("resent after the timeout", s + 24'd1, 100000, at, ok);
    note($sformatf("timeout resend %0d cycles after the ACK, deadline %0d cycles after it", at - sent_at,
                   deadline - sent_at));
    if (at != 0 && at < deadline) fail("the ACK timeout fired early");
    resend_budget("transport timeout", at, deadline, 492);
    take_requests("rest of the resend", 20000, 3000, psns);
    gbn_respond("ACK", 8'h00, s + 24'd2, 1);
    err_completions("after the last ACK", 20000, 500);
  endtask

  // Minimum-size frames at the 200G packet rate into resident QPs
  task automatic test_minrate();
    localparam int unsigned QPN_BASE = 16'h0400;
    localparam int unsigned PEER_QPN_BASE = 16'h0800;
    localparam int unsigned CQN_BASE = 16;
    int unsigned nqp = 64;
    int unsigned per_qp = 32;
    int unsigned send_len = 0;
    bit cq_per_qp = $test$plusargs("cq_per_qp");
    bit recv_cq_per_qp = $test$plusargs("recv_cq_per_qp");
    bit straddle = $test$plusargs("straddle");
    string kind = "send";
    string kinds[];
    int unsigned lengths[];
    bit [23:0] epsn[];
    bit [23:0] first_psn[];
    bit [23:0] sq_first[];
    bytes_t payloads[][$];
    int unsigned cqns[$];
    int unsigned ack_cqes;
    int unsigned recv_cqes;
    bit [31:0] stat[`BSR_STAT_NUM];
    bit error;
    int unsigned frames;
    longint unsigned wire_bytes;
    int unsigned warm = 0;
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    longint unsigned aw_at_start;
    longint unsigned w_at_start;
    bytes_t none;

    void'($value$plusargs("nqp=%d", nqp));
    void'($value$plusargs("per_qp=%d", per_qp));
    void'($value$plusargs("send_len=%d", send_len));
    void'($value$plusargs("frame_kind=%s", kind));
    kinds = new[nqp];
    lengths = new[nqp];
    epsn = new[nqp];
    first_psn = new[nqp];
    sq_first = new[nqp];
    payloads = new[nqp];

    // Each QP gets one kind of frame: the mix takes ACKs, Sends of send_len bytes and empty Sends in turn
    ack_cqes = 0;
    recv_cqes = 0;
    for (int q = 0; q < nqp; q++) begin
      if (kind == "mix") kinds[q] = q % 3 == 0 ? "send" : q % 3 == 1 ? "send0" : "ack";
      else kinds[q] = kind;
      lengths[q] = kinds[q] == "send" ? send_len : 0;
      if (kinds[q] == "send0") kinds[q] = "send";
      if (kinds[q] == "ack") ack_cqes += per_qp;
      if (kinds[q] == "send") recv_cqes += per_qp + 1;
    end

    // The CQs are polled only after the burst, so each holds every CQE of it
    setup(recv_cq_per_qp ? 4 : minrate_log(recv_cqes));
    u_dut.u_host.add_cq(SEND_CQN, cq_per_qp ? 4 : minrate_log(ack_cqes));
    cqns = '{SEND_CQN, RECV_CQN};
    u_dut.u_host.reg_write(`BSR_REG_REC_CAP, per_qp < 128 ? 128 : per_qp);
    for (int q = 0; q < nqp; q++) begin
      qp_cfg_t cfg;
      cfg = peer_cfg(QPN_BASE + q, PEER_QPN_BASE + q);
      cfg.pmtu_code = `BSR_PMTU_1024;
      cfg.sq_log = minrate_log(per_qp);
      cfg.rq_log = minrate_log(per_qp + 1);
      cfg.ack_timeout = 24;
      cfg.sq_psn = $urandom;
      cfg.rq_psn = $urandom;
      // Each QP may complete to CQs of its own
      if (cq_per_qp && kinds[q] == "ack") begin
        u_dut.u_host.add_cq(CQN_BASE + q, minrate_log(per_qp));
        cfg.send_cqn = CQN_BASE + q;
        cqns.push_back(cfg.send_cqn);
      end
      if (recv_cq_per_qp && kinds[q] == "send") begin
        u_dut.u_host.add_cq(CQN_BASE + nqp + q, minrate_log(per_qp + 1));
        cfg.recv_cqn = CQN_BASE + nqp + q;
        cqns.push_back(cfg.recv_cqn);
      end
      epsn[q] = cfg.rq_psn;
      sq_first[q] = cfg.sq_psn;
      u_dut.u_host.create_qp(cfg);
      model.add_qp(0, cfg);
    end

    // Receive WQEs for the Sends, zero-length Sends for the ACKs to retire
    for (int q = 0; q < nqp; q++) begin
      if (kinds[q] == "send") minrate_post_recvs(QPN_BASE + q, per_qp + 1, 64'hA000_0000 + q * 65536, straddle);
      if (kinds[q] == "ack") begin
        for (int k = 0; k < per_qp; k++) begin
          sq_wqe_t w;
          w = '{default: '0};
          w.opcode = `BSR_WQE_SEND;
          w.wr_id = 64'hB000_0000 + q * 65536 + k;
          w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
          u_dut.u_host.post_send(QPN_BASE + q, w);
          model.post_send(0, QPN_BASE + q, w);
        end
        u_dut.u_host.ring_sq(QPN_BASE + q);
      end
    end
    for (int q = 0; q < nqp; q++) u_dut.u_host.command(QPN_BASE + q, `BSR_CMD_LOAD, 0, error);

    // One Send per receiving QP first, so that its receive WQEs are on chip as well as its context.
    // Waves of 64 QPs each complete before the next starts.
    for (int q = 0; q < nqp; q++) begin
      if (kinds[q] == "send") begin
        peer_send(QPN_BASE + q, epsn[q], 0);
        epsn[q]++;
        warm++;
        repeat (50) @(posedge clk);
      end
      if (q % 64 == 63 || q == nqp - 1) begin
        minrate_completions($sformatf("warm-up Sends to QP %0d", q + 1), cqns, q == nqp - 1 ? 1000 : 0, 20000);
        if (model.pending_cqes() != 0) break;
      end
    end
    u_dut.u_host.read_stat(`BSR_STAT_RX_NO_ROOM, stat[`BSR_STAT_RX_NO_ROOM]);
    if (stat[`BSR_STAT_RX_NO_ROOM] != 0)
      note($sformatf("%0d warm-up Sends dropped for lack of room", stat[`BSR_STAT_RX_NO_ROOM]));

    // A burst behind missing warm-up completions would measure nothing
    if (model.pending_cqes() != 0) begin
      for (int k = 0; k < `BSR_STAT_NUM; k++) u_dut.u_host.read_stat(k, stat[k]);
      note($sformatf("counters:%s", stat_line(stat)));
      fail("the warm-up did not complete, so the burst is not sent");
      return;
    end

    // Requests the ACKs will answer leave first, and the link holds them
    if (ack_cqes != 0) begin
      int unsigned got = 0;
      bsr_tb_frame f;
      while (got < ack_cqes) begin
        roce_hdr_t h;
        bytes_t payload;
        string reason;
        u_link.a2b.take(f, 20000);
        if (f == null) break;
        if (parse_roce(f.data, h, payload, reason) && h.opcode != OP_ACKNOWLEDGE) got++;
      end
      if (got != ack_cqes) fail($sformatf("%0d of %0d requests sent before the ACKs", got, ack_cqes));
      note($sformatf("%0d zero-length Sends sent and held", got));
    end
    repeat (3000) @(posedge clk);
    u_link.a2b.held.delete();

    // Frames round-robin over the QPs, one per 1.613 cycles (the 200GbE rate of 60-byte frames)
    u_dut.u_mac.back_to_back = 0;
    frames = 0;
    wire_bytes = 0;
    foreach (first_psn[q]) first_psn[q] = epsn[q];
    for (int k = 0; k < per_qp; k++) begin
      for (int q = 0; q < nqp; q++) begin
        roce_hdr_t h;
        pkt_t p;
        bytes_t data;
        if (kinds[q] == "ack") begin
          h = peer_header(QPN_BASE + q, OP_ACKNOWLEDGE, sq_first[q] + k);
          h.msn = k + 1;
          data = build_roce(h, none);
          u_dut.u_mac.send_frame(data);
          wire_bytes += (data.size() < `BSR_MIN_FRAME_BYTES ? `BSR_MIN_FRAME_BYTES : data.size()) + 24;
          void'(model.acknowledge(0, QPN_BASE + q, sq_first[q] + k, k + 1));
        end else begin
          h = peer_header(QPN_BASE + q, kinds[q] == "send" ? OP_SEND_ONLY : OP_WRITE_ONLY, epsn[q]);
          h.ackreq = k == per_qp - 1;
          data = random_bytes(lengths[q]);
          payloads[q].push_back(data);
          data = build_roce(h, data);
          u_dut.u_mac.send_frame(data);
          wire_bytes += (data.size() < `BSR_MIN_FRAME_BYTES ? `BSR_MIN_FRAME_BYTES : data.size()) + 24;
          // The model ends a message at AckReq, and every frame here is a whole message
          p = '{default: '0};
          p.opcode = h.opcode;
          p.psn = h.psn;
          p.ackreq = 1;
          p.dqpn = h.dqpn;
          p.payload_len = data.size();
          model.peer_request(0, QPN_BASE + q, p, payloads[q][k]);
          epsn[q]++;
        end
        frames++;
      end
    end
    // A 2-byte payload is padded to 4, so its 62-byte frame needs a faster MAC to keep the 60-byte rate.
    // Write Only frames take two beats and keep the 200G setting.
    u_dut.u_mac.rate_gbps = kind == "write" ? 200 : (wire_bytes * 200 + frames * 84 - 1) / (frames * 84);
    note($sformatf("%0d %s frames queued for %0d QPs%s", frames, kind, nqp,
                   send_len != 0 ? $sformatf(", Sends of %0d bytes%s", send_len,
                                             straddle ? " across a 64-byte line" : "") : ""));
    minrate_open(frames);
    aw_at_start = aw_beats;
    w_at_start = w_beats;
    window_open = 1;
    first_cycle = cycle;
    u_dut.u_mac.wait_rx_idle();
    last_cycle = cycle;
    note($sformatf("frames offered in %0d cycles: %0.3f cycles a frame, %0.1f Mpps", last_cycle - first_cycle,
                   real'(last_cycle - first_cycle) / frames, frames * 480.0 / (last_cycle - first_cycle)));
    note($sformatf("while frames arrive: AW %0.1f%%, W %0.1f%% busy",
                   100.0 * (aw_beats - aw_at_start) / (last_cycle - first_cycle),
                   100.0 * (w_beats - w_at_start) / (last_cycle - first_cycle)));

    // Go-back-N from the peer's side, when the row expects drops
    if (straddle) minrate_recover(QPN_BASE, PEER_QPN_BASE, kinds, first_psn, epsn, payloads);

    // Completions, then the host write channels over the whole burst
    minrate_completions("completions", cqns, 3000);
    window_open = 0;
    minrate_close();
    note($sformatf("AW handshakes %0d, W beats %0d over %0d cycles: AW %0.1f%%, W %0.1f%% busy",
                   aw_beats - aw_at_start, w_beats - w_at_start, window_cycles,
                   100.0 * (aw_beats - aw_at_start) / window_cycles, 100.0 * (w_beats - w_at_start) / window_cycles));

    for (int k = 0; k < `BSR_STAT_NUM; k++) u_dut.u_host.read_stat(k, stat[k]);
    note($sformatf("counters:%s", stat_line(stat)));
    minrate_check_memory();
    if (straddle) begin
      note($sformatf("%0d frames dropped for lack of room, recovered by go-back-N", stat[`BSR_STAT_RX_NO_ROOM]));
    end else begin
      if (stat[`BSR_STAT_RX_NO_ROOM] != 0)
        fail($sformatf("%0d frames dropped for lack of room", stat[`BSR_STAT_RX_NO_ROOM]));
      if (stat[`BSR_STAT_RX_OOS] != 0 || stat[`BSR_STAT_RX_DUP] != 0) fail("frames out of sequence or duplicate");
      if (stat[`BSR_STAT_RX_FRAMES] != frames + warm)
        fail($sformatf("RX_FRAMES %0d, sent %0d", stat[`BSR_STAT_RX_FRAMES], frames + warm));
    end
    if (stat[`BSR_STAT_RX_DROP_QP] != 0) fail("frames dropped at the QP");
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // Host write channel use, counted while a window is open
  bit              window_open;
  longint unsigned aw_beats;
  longint unsigned w_beats;
  longint unsigned window_cycles;

  always @(posedge clk) begin
    if (u_dut.axi_awvalid && u_dut.axi_awready) aw_beats++;
    if (u_dut.axi_wvalid && u_dut.axi_wready) w_beats++;
    if (window_open) window_cycles++;
  end

  // Ticks as the engine counts them
  int unsigned ticks_seen;
  int unsigned since_tick;

  always @(posedge clk) begin
    if (tick) begin
      ticks_seen++;
      since_tick <= 0;
    end else begin
      since_tick <= since_tick + 1;
    end
  end

  // CE-marked Sends at a fixed spacing give one CNP per interval
  task automatic test_cc_cnp_interval();
    localparam int unsigned INTERVAL = 4;
    localparam int unsigned MARKS = 40;
    qp_cfg_t cfg;
    cc_param_t p;
    int unsigned tick_count;
    int unsigned start_ticks;
    int unsigned last_cnp_tick;
    bit sent_any;
    int unsigned want = 0;
    int unsigned cnps = 0;
    int unsigned acks = 0;
    int unsigned decoded;
    int unsigned passed;
    int rc;
    bsr_tb_frame f;

    setup();
    p = '{default: 0};
    p.np_en = 1;
    p.cnp_interval = INTERVAL;
    p.line_rate = 24'h64_0000;
    for (int k = 0; k < `BSR_CC_PARAMS; k++) u_dut.u_host.reg_write(`BSR_REG_CC_BASE + 4 * k, cc_param_word(p, k));
    cfg = peer_cfg(GBN_QPN, GBN_PEER_QPN);
    cfg.rq_log = 6;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    err_post_recvs(GBN_QPN, MARKS, 64'hCE00);

    // Marks about 0.75 tick apart, each sent early in its tick so that the engine sees the same tick
    start_ticks = ticks_seen;
    for (int k = 0; k < MARKS; k++) begin
      repeat (369) @(posedge clk);
      if (since_tick > 200) @(posedge clk iff since_tick == 10);
      tick_count = ticks_seen - start_ticks;
      peer_send(GBN_QPN, cfg.rq_psn + k, 16, 1);
      if (!sent_any || tick_count - last_cnp_tick >= INTERVAL) begin
        want++;
        sent_any = 1;
        last_cnp_tick = tick_count;
      end
    end
    expect_completions("receives", 2000);

    forever begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      u_link.a2b.take(f, 2000);
      if (f == null) break;
      if (!parse_roce(f.data, h, payload, reason)) fail($sformatf("engine frame is not RoCEv2: %s", reason));
      else if (h.opcode == 8'h81) begin
        cnps++;
        if (h.dqpn != GBN_PEER_QPN || !h.becn) fail($sformatf("CNP to QP %h BECN %0d", h.dqpn, h.becn));
      end else if (h.opcode == OP_ACKNOWLEDGE) acks++;
      else fail($sformatf("engine sent %s", roce_summary(f.data)));
    end
    note($sformatf("%0d CE-marked Sends over %0d ticks, interval %0d: %0d CNPs, expected %0d, %0d ACKs", MARKS,
                   tick_count, INTERVAL, cnps, want, acks));
    if (cnps != want) fail($sformatf("%0d CNPs, expected %0d", cnps, want));
    check_stat("CNP_TX", `BSR_STAT_CNP_TX, want);
    check_stat("RX_CE", `BSR_STAT_RX_CE, MARKS);
    check_stat("CE_DROP", `BSR_STAT_CE_DROP, 0);

    // Decode the capture with tshark, which must find no malformed frame and the same CNPs
    note($sformatf("checking %0d captured frames with tshark", pcap_sink.count));
    pcap_sink.close();
    rc = $system($sformatf("python3 dv/tb/pcap_check.py %s --check-icrc --expect-frames %0d --csv %s.csv", pcap_file,
                           pcap_sink.count, pcap_file));
    if (rc != 0) fail($sformatf("pcap_check.py exited %0d", rc));
    else if (!capture_cnps({pcap_file, ".csv"}, "dut>peer", decoded, passed))
      fail($sformatf("cannot read %s.csv", pcap_file));
    else if (decoded != want) fail($sformatf("tshark decoded %0d CNPs, expected %0d", decoded, want));
    else note($sformatf("tshark decoded %0d CNPs from the engine", decoded));
  endtask
