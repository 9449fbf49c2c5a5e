// Requester soak against the scripted responder

  localparam int unsigned SOAK_QPN = 16'h0400;
  localparam int unsigned SOAK_PEER_QPN = 16'h0600;
  localparam bit [7:0]    SOAK_RNR_SYNDROME = 8'h21;

  typedef struct {
    qp_cfg_t   cfg;
    bit [23:0] expected_psn;
    bit [23:0] msn;
    bit        rnr_wait;
    bit [23:0] rnr_psn;
    bit        rnr_used;
    bit        ack_owed;
    bit [23:0] ack_psn;
    sq_wqe_t   wqes[$];
  } soak_qp_t;

  soak_qp_t    soak_qps[int unsigned];
  int unsigned soak_engine_qpn[int unsigned];
  bytes_t      soak_payload[int unsigned][bit [23:0]];
  bit [63:0]   soak_replay[int unsigned][bit [23:0]];
  int unsigned soak_rnr_pct = 3;
  int unsigned soak_dup_pct = 2;
  int unsigned soak_coalesce_pct = 30;
  int unsigned soak_counts[string];
  bit          soak_done;

  // Post one WQE and keep the payload of each of its packets
  function automatic void soak_post(int unsigned qpn, int unsigned index, int unsigned count, int unsigned signal_pct);
    sq_wqe_t w;
    longint unsigned addr;
    bytes_t data;
    int unsigned first;
    int unsigned pmtu;
    int unsigned len;
    pmtu = pmtu_bytes(soak_qps[qpn].cfg.pmtu_code);
    len = short_len(pmtu);
    w = '{default: '0};
    w.opcode = $urandom % 7;
    w.len = is_read_or_atomic(w.opcode) && w.opcode != `BSR_WQE_READ ? 8 : len;
    w.wr_id = {16'h50AC, 16'(qpn), 32'(index)};
    w.imm = $urandom;
    w.lkey = mr_key;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = index == count - 1 || $urandom % 100 < signal_pct;
    if (w.opcode == `BSR_WQE_SEND || w.opcode == `BSR_WQE_SEND_IMM)
      w.flags[`BSR_WQE_FLAG_SOLICITED] = $urandom % 4 == 0;

    // Local buffer: the source of a Send or Write, the target of a Read or Atomic
    if (w.opcode == `BSR_WQE_READ) begin
      addr = u_dut.u_host.alloc_data(w.len, $urandom % 8);
      w.raddr = PEER_VA + $urandom % 4096;
      model.watch(0, addr - 16, addr + w.len + 16);
    end else if (is_read_or_atomic(w.opcode)) begin
      addr = u_dut.u_host.alloc_data(8, 0);
      w.raddr = PEER_VA + 64'h10000 + 8 * (qpn - SOAK_QPN);
      w.swap = {$urandom, $urandom};
      w.compare = $urandom % 2 ? peer_atomic_word(w.raddr) : {$urandom, $urandom};
      model.watch(0, addr - 16, addr + 24);
    end else begin
      addr = u_dut.u_host.alloc_data(w.len, $urandom % 16);
      data = random_bytes(w.len);
      u_dut.u_host.load(addr, data);
      model.load(0, addr, data);
      if (w.opcode == `BSR_WQE_WRITE || w.opcode == `BSR_WQE_WRITE_IMM) w.raddr = PEER_VA + 64'h20000 + $urandom % 4096;
    end
    w.laddr = u_dut.u_host.data_va(addr);
    if (w.raddr != 0) w.rkey = PEER_RKEY;

    first = model.pkts.size();
    u_dut.u_host.post_send(qpn, w);
    model.post_send(0, qpn, w);
    soak_qps[qpn].wqes.push_back(w);
    for (int unsigned k = first; k < model.pkts.size(); k++) begin
      bytes_t slice;
      for (int unsigned i = 0; i < model.pkts[k].payload_len; i++) slice.push_back(data[(k - first) * pmtu + i]);
      soak_payload[qpn][model.pkts[k].psn] = slice;
    end
  endfunction

  // Put a peer frame on the link, and tell the model unless the engine must drop it
  function automatic void soak_send(int unsigned qpn, bit [7:0] opcode, bit [23:0] psn, bit [7:0] syndrome,
                                    bit [23:0] msn, bytes_t data, bit [63:0] original, bit to_model);
    roce_hdr_t h;
    bytes_t frame;
    h = peer_header(qpn, opcode, psn);
    h.syndrome = syndrome;
    h.msn = msn;
    h.orig_data = original;
    frame = build_roce(h, data);
    u_link.b2a.inject(frame);

    // Send a copy of a response now and then, which the engine must drop as a duplicate. An RNR NAK is
    // never copied, because a second one would start another wait.
    if (syndrome[7:5] == 3'b000 && $urandom % 100 < soak_dup_pct) begin
      u_link.b2a.inject(frame);
      soak_counts["duplicate responses"]++;
    end
    if (!to_model) return;
    if (opcode == OP_ACKNOWLEDGE) begin
      if (syndrome[7:5] == 3'b000) void'(model.acknowledge(0, qpn, psn, msn));
      else void'(model.acknowledge(0, qpn, psn - 24'd1, msn));
    end else if (opcode == OP_ATOMIC_ACKNOWLEDGE) begin
      model.atomic_response(0, qpn, psn, msn, model.bytes_of(original));
    end else begin
      model.read_response(0, qpn, opcode, psn, msn, data);
    end
  endfunction

  function automatic void soak_flush_ack(int unsigned qpn);
    bytes_t none;
    if (!soak_qps[qpn].ack_owed) return;
    soak_qps[qpn].ack_owed = 0;
    soak_send(qpn, OP_ACKNOWLEDGE, soak_qps[qpn].ack_psn, 8'h00, soak_qps[qpn].msn, none, 0, 1);
    soak_counts["ACKs"]++;
  endfunction

  // Read responses from peer memory, from the request's own PSN and RETH
  function automatic void soak_read(int unsigned qpn, roce_hdr_t req, bit [23:0] msn_first, bit [23:0] msn_last,
                                    bit to_model);
    int unsigned pmtu;
    int unsigned packets;
    pmtu = pmtu_bytes(soak_qps[qpn].cfg.pmtu_code);
    packets = req.dmalen == 0 ? 1 : (req.dmalen + pmtu - 1) / pmtu;
    for (int unsigned i = 0; i < packets; i++) begin
      bytes_t data;
      int unsigned len;
      bit [7:0] opcode;
      len = req.dmalen - i * pmtu > pmtu ? pmtu : req.dmalen - i * pmtu;
      for (int unsigned k = 0; k < len; k++) data.push_back(peer_byte(req.va + i * pmtu + k));
      opcode = packets == 1 ? OP_READ_RESPONSE_ONLY : i == 0 ? OP_READ_RESPONSE_FIRST :
               i == packets - 1 ? OP_READ_RESPONSE_LAST : OP_READ_RESPONSE_MIDDLE;
      soak_send(qpn, opcode, req.psn + i, 8'h00, i == packets - 1 ? msn_last : msn_first, data, 0, to_model);
    end
  endfunction

  // Atomic executed once per PSN, a repeat answered from the replay table
  function automatic bit [63:0] soak_atomic(int unsigned qpn, roce_hdr_t req);
    bit [63:0] original;
    if (soak_replay.exists(qpn) && soak_replay[qpn].exists(req.psn)) return soak_replay[qpn][req.psn];
    original = peer_atomic_word(req.va);
    if (req.opcode == OP_COMPARE_SWAP) peer_word[req.va] = original == req.compare ? req.swap_add : original;
    else peer_word[req.va] = original + req.swap_add;
    soak_replay[qpn][req.psn] = original;
    return original;
  endfunction

  // A Read restarted inside the range of one the model has already retired, which the engine sends when
  // it dropped a response for lack of room
  function automatic bit soak_reread(int unsigned qpn, bit [23:0] psn, output pkt_t want);
    int unsigned pmtu;
    pmtu = pmtu_bytes(soak_qps[qpn].cfg.pmtu_code);
    for (int k = model.pkts.size() - 1; k >= 0; k--) begin
      pkt_t p;
      int unsigned packets;
      int unsigned offset;
      p = model.pkts[k];
      if (p.side != 0 || p.dqpn != soak_qps[qpn].cfg.remote_qpn || p.opcode != OP_READ_REQUEST) continue;
      packets = p.dmalen == 0 ? 1 : (p.dmalen + pmtu - 1) / pmtu;
      offset = psn_distance(p.psn, psn);
      if (!psn_le(p.psn, psn) || offset >= packets) continue;
      want = p;
      want.psn = psn;
      want.va = p.va + offset * pmtu;
      want.dmalen = p.dmalen - offset * pmtu;
      return 1;
    end
    return 0;
  endfunction

  // Answer one request as a responder that sometimes has no receive WQE ready
  function automatic void soak_request(bsr_tb_frame f);
    roce_hdr_t h;
    bytes_t payload;
    bytes_t none;
    string reason;
    pkt_t want;
    int unsigned qpn;
    bit first_of_send;
    bit ends_message;

    if (!parse_roce(f.data, h, payload, reason)) begin
      fail($sformatf("engine frame is not RoCEv2: %s", reason));
      return;
    end
    if (!soak_engine_qpn.exists(h.dqpn)) begin
      fail($sformatf("engine frame to unknown QP %h: %s", h.dqpn, roce_summary(f.data)));
      return;
    end
    qpn = soak_engine_qpn[h.dqpn];
    if (!model.request_at(0, qpn, h.psn, want) && !(h.opcode == OP_READ_REQUEST && soak_reread(qpn, h.psn, want))) begin
      fail($sformatf("QP %h: the model has no request at PSN %h", qpn, h.psn));
      return;
    end
    check_request(f, want, soak_payload[qpn].exists(h.psn) ? soak_payload[qpn][h.psn] : none);
    soak_counts["requests"]++;

    first_of_send = h.opcode inside {OP_SEND_FIRST, OP_SEND_ONLY, OP_SEND_ONLY_IMM};
    ends_message = h.opcode inside {OP_SEND_LAST, OP_SEND_LAST_IMM, OP_SEND_ONLY, OP_SEND_ONLY_IMM, OP_WRITE_LAST,
                                    OP_WRITE_LAST_IMM, OP_WRITE_ONLY, OP_WRITE_ONLY_IMM};

    // Ahead of the expected PSN: dropped while an RNR wait holds the QP, else a fault
    if (h.psn != soak_qps[qpn].expected_psn && !psn_le(h.psn, soak_qps[qpn].expected_psn - 24'd1)) begin
      if (!soak_qps[qpn].rnr_wait)
        fail($sformatf("QP %h: request PSN %h ahead of %h with no RNR wait", qpn, h.psn, soak_qps[qpn].expected_psn));
      soak_counts["dropped during RNR waits"]++;
      return;
    end

    // Below the expected PSN: a resent request, acknowledged or answered again
    if (h.psn != soak_qps[qpn].expected_psn) begin
      soak_counts["duplicate requests"]++;
      if (h.opcode == OP_READ_REQUEST) soak_read(qpn, h, soak_qps[qpn].msn, soak_qps[qpn].msn, 0);
      else if (h.opcode inside {OP_COMPARE_SWAP, OP_FETCH_ADD})
        soak_send(qpn, OP_ATOMIC_ACKNOWLEDGE, h.psn, 8'h00, soak_qps[qpn].msn, none, soak_atomic(qpn, h), 0);
      else if (h.ackreq) begin
        soak_qps[qpn].ack_owed = 1;
        soak_qps[qpn].ack_psn = soak_qps[qpn].expected_psn - 24'd1;
        soak_flush_ack(qpn);
      end
      return;
    end

    // At the expected PSN. The first packet of a Send may find no receive WQE, once per message.
    if (first_of_send && (!soak_qps[qpn].rnr_used || soak_qps[qpn].rnr_psn != h.psn) &&
        $urandom % 100 < soak_rnr_pct) begin
      soak_flush_ack(qpn);
      soak_qps[qpn].rnr_wait = 1;
      soak_qps[qpn].rnr_used = 1;
      soak_qps[qpn].rnr_psn = h.psn;
      soak_send(qpn, OP_ACKNOWLEDGE, h.psn, SOAK_RNR_SYNDROME, soak_qps[qpn].msn, none, 0, 1);
      soak_counts["RNR NAKs"]++;
      return;
    end
    soak_qps[qpn].rnr_wait = 0;

    case (h.opcode)
      OP_READ_REQUEST: begin
        int unsigned pmtu;
        pmtu = pmtu_bytes(soak_qps[qpn].cfg.pmtu_code);
        soak_qps[qpn].ack_owed = 0;
        soak_read(qpn, h, soak_qps[qpn].msn, soak_qps[qpn].msn + 24'd1, 1);
        soak_qps[qpn].msn++;
        soak_qps[qpn].expected_psn = h.psn + (h.dmalen == 0 ? 1 : (h.dmalen + pmtu - 1) / pmtu);
        soak_counts["Reads"]++;
      end
      OP_COMPARE_SWAP, OP_FETCH_ADD: begin
        soak_qps[qpn].ack_owed = 0;
        soak_qps[qpn].msn++;
        soak_send(qpn, OP_ATOMIC_ACKNOWLEDGE, h.psn, 8'h00, soak_qps[qpn].msn, none, soak_atomic(qpn, h), 1);
        soak_qps[qpn].expected_psn = h.psn + 24'd1;
        soak_counts["Atomics"]++;
      end
      default: begin
        soak_qps[qpn].expected_psn = h.psn + 24'd1;
        if (ends_message) begin
          soak_qps[qpn].msn++;
          soak_qps[qpn].ack_owed = 1;
          soak_qps[qpn].ack_psn = h.psn;
          if ($urandom % 100 >= soak_coalesce_pct) soak_flush_ack(qpn);
        end
      end
    endcase
  endfunction

  function automatic int unsigned soak_outstanding();
    int unsigned n = 0;
    foreach (soak_qps[qpn]) n += model.qps[0][qpn].outstanding.size();
    return n;
  endfunction

  function automatic int unsigned soak_count(string what);
    return soak_counts.exists(what) ? soak_counts[what] : 0;
  endfunction

  // Take completions while the peer answers
  task automatic soak_poll();
    while (!soak_done) begin
      repeat (64) @(posedge clk);
      poll(SEND_CQN);
    end
  endtask

  task automatic test_soak_peer();
    int unsigned nqp = 64;
    int unsigned msgs = 200;
    int unsigned ops[7];
    longint unsigned started;
    bit [31:0] stat[`BSR_STAT_NUM];
    bsr_tb_frame f;
    void'($value$plusargs("qps=%d", nqp));
    void'($value$plusargs("msgs=%d", msgs));
    void'($value$plusargs("rnr_pct=%d", soak_rnr_pct));
    void'($value$plusargs("dup_pct=%d", soak_dup_pct));
    setup();

    // Connections near the PSN wrap, with every PMTU and ORD
    for (int unsigned i = 0; i < nqp; i++) begin
      qp_cfg_t cfg;
      soak_qp_t entry;
      int unsigned ords[4] = '{1, 2, 4, 16};
      cfg = peer_cfg(SOAK_QPN + i, SOAK_PEER_QPN + i);
      cfg.pmtu_code = rand_range(`BSR_PMTU_256, `BSR_PMTU_4096);
      cfg.sq_psn = 24'hFFFFFF - ($urandom % 16);
      cfg.max_ord = ords[$urandom % 4];
      cfg.sq_log = 8;
      cfg.ack_timeout = 4;
      u_dut.u_host.create_qp(cfg);
      model.add_qp(0, cfg);
      u_dut.u_dut.u_ord_check.watch_qp(cfg.qpn, cfg.remote_qpn, cfg.max_ord, pmtu_bytes(cfg.pmtu_code));

      // Start the peer's view of the QP with an empty WQE list
      entry = '{default: 0, cfg: cfg, expected_psn: cfg.sq_psn, wqes: entry.wqes};
      entry.wqes.delete();
      soak_qps[cfg.qpn] = entry;
      soak_engine_qpn[cfg.remote_qpn] = cfg.qpn;
    end

    // Every operation, doorbells in chunks
    for (int unsigned i = 0; i < nqp; i++) begin
      for (int unsigned m = 0; m < msgs; m++) begin
        soak_post(SOAK_QPN + i, m, msgs, 60);
        if ($urandom % 8 == 0) u_dut.u_host.ring_sq(SOAK_QPN + i);
      end
      u_dut.u_host.ring_sq(SOAK_QPN + i);
    end
    foreach (soak_qps[qpn]) foreach (soak_qps[qpn].wqes[k]) ops[soak_qps[qpn].wqes[k].opcode]++;
    note($sformatf("%0d QPs, %0d WQEs each: %0d Send, %0d Send with Immediate, %0d Write, %0d Write with Immediate, %0d Read, %0d Compare-and-Swap, %0d Fetch-and-Add",
                   nqp, msgs, ops[0], ops[1], ops[2], ops[3], ops[4], ops[5], ops[6]));
    note($sformatf("RNR NAKs at %0d%% of Send starts, %0d%% of responses duplicated", soak_rnr_pct, soak_dup_pct));

    // Answer until every WQE has completed and the wire stays quiet
    started = cycle;
    soak_done = 0;
    fork
      soak_poll();
    join_none
    forever begin
      u_link.a2b.take(f, 400);
      if (f != null) begin
        soak_request(f);
        if (soak_count("requests") % 5000 == 0) note($sformatf("%0d requests answered", soak_counts["requests"]));
        if (errors > 20) break;
        continue;
      end
      foreach (soak_qps[qpn]) soak_flush_ack(qpn);
      if (soak_outstanding() == 0 && model.pending_cqes() == 0) break;
    end
    soak_done = 1;
    note($sformatf("traffic done after %0d cycles", cycle - started));
    foreach (soak_counts[what]) note($sformatf("peer %s: %0d", what, soak_counts[what]));

    expect_completions("after the soak", 2000);
    gbn_quiet("after the soak", 3000);
    req_check_memory();
    for (int k = 0; k < `BSR_STAT_NUM; k++) u_dut.u_host.read_stat(k, stat[k]);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail($sformatf("QP_ERR %0d", stat[`BSR_STAT_QP_ERR]));

    // The peer loses nothing, so a transport timeout needs a frame the engine dropped for lack of room
    if (stat[`BSR_STAT_TIMEOUT] != 0 && stat[`BSR_STAT_RX_NO_ROOM] == 0)
      fail($sformatf("TIMEOUT %0d with no frame dropped for lack of room", stat[`BSR_STAT_TIMEOUT]));

    // The engine may drop an RNR NAK for lack of room, as any other frame
    if (stat[`BSR_STAT_RNR_RX] > soak_count("RNR NAKs") ||
        stat[`BSR_STAT_RNR_RX] + stat[`BSR_STAT_RX_NO_ROOM] < soak_count("RNR NAKs"))
      fail($sformatf("RNR_RX %0d with RX_NO_ROOM %0d, the peer sent %0d RNR NAKs", stat[`BSR_STAT_RNR_RX],
                     stat[`BSR_STAT_RX_NO_ROOM], soak_count("RNR NAKs")));
    if (u_dut.u_dut.u_ord_check.violations != 0)
      fail($sformatf("%0d Reads and Atomics outstanding beyond ORD", u_dut.u_dut.u_ord_check.violations));
    ird_capture(1);
  endtask
