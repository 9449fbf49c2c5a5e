// Resend time after a NAK-sequence inside a batch

  localparam bit [63:0] BUDGET_PEER_VA = 64'h0000_7A00_0000_0000;
  localparam bit [11:0] BUDGET_PEER_MR = 12'h05A;
  localparam bit [7:0] BUDGET_PEER_TAG = 8'h11;
  localparam int unsigned BUDGET_QPN = 16'h0300;
  localparam int unsigned BUDGET_PEER_QPN = 16'h0400;
  localparam bit [31:0] BUDGET_PEER_RKEY = {12'd0, BUDGET_PEER_MR, BUDGET_PEER_TAG};

  typedef struct {
    roce_hdr_t       h;
    longint unsigned at;
    longint unsigned stalls;
  } budget_frame_t;

  typedef struct {
    int unsigned op;
    int unsigned len;
  } budget_wqe_t;

  // MAC port record, filled only while a budget test runs
  bit              budget_monitor;
  budget_frame_t   budget_rx[$];
  budget_frame_t   budget_tx[$];
  bytes_t          budget_rx_bytes;
  bytes_t          budget_tx_bytes;
  longint unsigned budget_tx_first;
  longint unsigned budget_stalls;

  // Scripted responder state
  bytes_t          budget_payload[$];
  byte unsigned    budget_peer_mem[longint unsigned];
  rq_wqe_t         budget_peer_recv[$];
  int unsigned     budget_peer_recv_index;
  int unsigned     budget_peer_qpn;
  bit [23:0]       budget_peer_epsn;
  bit [23:0]       budget_peer_msn;
  rq_wqe_t         budget_peer_wqe;
  int unsigned     budget_peer_wqe_index;
  bit [63:0]       budget_peer_write_va;
  int unsigned     budget_peer_offset;

  function automatic void budget_record(ref budget_frame_t list[$], input bytes_t data, input longint unsigned at);
    roce_hdr_t h;
    bytes_t payload;
    string reason;
    if (parse_roce(data, h, payload, reason)) list.push_back('{h: h, at: at, stalls: budget_stalls});
  endfunction

  // Stamp the last beat of each received frame and the first beat of each sent one.
  // A cycle with tready low is counted, because the budget grows by one for each.
  always @(posedge clk) begin
    if (budget_monitor) begin
      if (!u_dut.tx_tready) budget_stalls++;
      if (u_dut.rx_tvalid && u_dut.rx_tready) begin
        for (int i = 0; i < DATA_W / 8; i++)
          if (u_dut.rx_tkeep[i]) budget_rx_bytes.push_back(u_dut.rx_tdata[8 * i +: 8]);
        if (u_dut.rx_tlast) begin
          budget_record(budget_rx, budget_rx_bytes, cycle);
          budget_rx_bytes.delete();
        end
      end
      if (u_dut.tx_tvalid && u_dut.tx_tready) begin
        if (budget_tx_bytes.size() == 0) budget_tx_first = cycle;
        for (int i = 0; i < DATA_W / 8; i++)
          if (u_dut.tx_tkeep[i]) budget_tx_bytes.push_back(u_dut.tx_tdata[8 * i +: 8]);
        if (u_dut.tx_tlast) begin
          budget_record(budget_tx, budget_tx_bytes, budget_tx_first);
          budget_tx_bytes.delete();
        end
      end
    end
  end

  // Peer region in the model, once for every round
  function automatic void budget_peer_region();
    mr_t mr;
    mr = '{va: BUDGET_PEER_VA, len: 64'h1000_0000, base: BUDGET_PEER_VA, pd: 24'd1, tag: BUDGET_PEER_TAG,
           access: 4'b1111, valid: 1};
    void'(model.add_mr(1, BUDGET_PEER_MR, mr));
  endfunction

  // Fresh engine QP for one round, and its peer QP in the model
  task automatic budget_open(input int unsigned round, input int unsigned pmtu_code, output qp_cfg_t cfg,
                             input int unsigned ack_timeout = 14, input int unsigned max_ord = 16);
    qp_cfg_t peer;
    cfg = peer_cfg(BUDGET_QPN + round, BUDGET_PEER_QPN + round);
    cfg.pmtu_code = pmtu_code;
    cfg.sq_psn = 24'hFFFFFF - 24'd2 - ($urandom % 4);
    cfg.ack_timeout = ack_timeout;
    cfg.max_ord = max_ord;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    peer = peer_cfg(BUDGET_PEER_QPN + round, BUDGET_QPN + round);
    peer.pmtu_code = pmtu_code;
    peer.rq_psn = cfg.sq_psn;
    model.add_qp(1, peer);

    // The model's packet list and the peer's state are per round
    model.pkts.delete();
    budget_payload.delete();
    budget_peer_recv.delete();
    budget_peer_recv_index = 0;
    budget_peer_qpn = peer.qpn;
    budget_peer_epsn = cfg.sq_psn;
    budget_peer_msn = 0;
    budget_rx.delete();
    budget_tx.delete();
  endtask

  // Post one signaled WQE, with a receive WQE at the peer when it needs one
  function automatic void budget_post(qp_cfg_t cfg, int unsigned round, int unsigned op, int unsigned len,
                                      int unsigned index);
    sq_wqe_t w;
    longint unsigned src;
    longint unsigned region;
    bytes_t data;
    int unsigned first;
    int unsigned pmtu;
    pmtu = pmtu_bytes(cfg.pmtu_code);
    region = BUDGET_PEER_VA + 64'h10_0000 * round;
    if (op != `BSR_WQE_WRITE) begin
      rq_wqe_t r;
      r = '{wr_id: {32'hB0D6_E700, 16'(round), 16'(index)}, laddr: region + 64'h8_0000 + 64'h4000 * index,
            lkey: BUDGET_PEER_RKEY, len: 16384};
      model.post_recv(1, cfg.remote_qpn, r);
      budget_peer_recv.push_back(r);
    end
    w = '{default: '0};
    w.opcode = op;
    w.len = len;
    w.wr_id = {32'hB0D6_E000, 16'(round), 16'(index)};
    w.imm = $urandom;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    src = u_dut.u_host.alloc_data(len, $urandom % 16);
    data = random_bytes(len);
    u_dut.u_host.load(src, data);
    model.load(0, src, data);
    w.laddr = u_dut.u_host.data_va(src);
    w.lkey = mr_key;
    if (op == `BSR_WQE_WRITE || op == `BSR_WQE_WRITE_IMM) begin
      w.raddr = region + 64'h1_0000 * index + $urandom % 64;
      w.rkey = BUDGET_PEER_RKEY;
    end
    first = model.pkts.size();
    u_dut.u_host.post_send(cfg.qpn, w);
    model.post_send(0, cfg.qpn, w);
    for (int unsigned k = first; k < model.pkts.size(); k++) begin
      bytes_t slice;
      for (int unsigned i = 0; i < model.pkts[k].payload_len; i++) slice.push_back(data[(k - first) * pmtu + i]);
      budget_payload.push_back(slice);
    end
  endfunction

  // The peer answers with an ACK or a NAK-sequence
  function automatic void budget_respond(qp_cfg_t cfg, string what, bit [7:0] syndrome, bit [23:0] psn,
                                         bit [23:0] msn);
    roce_hdr_t h;
    bytes_t none;
    h = peer_header(cfg.qpn, OP_ACKNOWLEDGE, psn);
    h.syndrome = syndrome;
    h.msn = msn;
    u_link.b2a.inject(build_roce(h, none));
    note($sformatf("peer sends %s: syndrome %02h psn %h msn %0d", what, syndrome, psn, msn));
    void'(model.acknowledge(0, cfg.qpn, syndrome == 8'h00 ? psn : psn - 24'd1, msn));
  endfunction

  // Apply one in-order request at the peer: place its data and complete its message
  function automatic void budget_peer_apply(roce_hdr_t h, bytes_t payload);
    bit is_send;
    bit first;
    bit last;
    is_send = h.opcode <= OP_SEND_ONLY_IMM;
    first = h.opcode inside {OP_SEND_FIRST, OP_SEND_ONLY, OP_SEND_ONLY_IMM, OP_WRITE_FIRST, OP_WRITE_ONLY,
                             OP_WRITE_ONLY_IMM};
    last = !(h.opcode inside {OP_SEND_FIRST, OP_SEND_MIDDLE, OP_WRITE_FIRST, OP_WRITE_MIDDLE});

    // Bind a receive WQE at a Send's first packet, take the Write address from the RETH
    if (first) begin
      budget_peer_offset = 0;
      if (is_send) begin
        budget_peer_wqe = budget_peer_recv.pop_front();
        budget_peer_wqe_index = budget_peer_recv_index++;
      end else begin
        budget_peer_write_va = h.va;
      end
    end

    // Place the payload
    foreach (payload[i])
      budget_peer_mem[(is_send ? budget_peer_wqe.laddr : budget_peer_write_va) + budget_peer_offset + i] =
        payload[i];
    budget_peer_offset += payload.size();

    // Receive completion of a Send or a Write with Immediate, checked against the model's
    if (last) begin
      budget_peer_msn++;
      if (is_send || h.opcode == OP_WRITE_LAST_IMM || h.opcode == OP_WRITE_ONLY_IMM) begin
        cqe_t c;
        if (!is_send) begin
          budget_peer_wqe = budget_peer_recv.pop_front();
          budget_peer_wqe_index = budget_peer_recv_index++;
        end
        c = '{default: '0};
        c.wr_id = budget_peer_wqe.wr_id;
        c.byte_len = budget_peer_offset;
        c.qpn = budget_peer_qpn;
        c.opcode = is_send ? `BSR_CQE_OP_RECV : `BSR_CQE_OP_RECV_WRITE_IMM;
        c.imm = h.imm;
        c.flags[`BSR_CQE_FLAG_IMM] = op_has_immdt(h.opcode);
        c.flags[`BSR_CQE_FLAG_SOLICITED] = h.se;
        c.wqe_idx = budget_peer_wqe_index;
        void'(model.check_cqe(1, c));
      end
    end
    budget_peer_epsn++;
  endfunction

  // Take the engine's next frame, check it against the model and give it to the peer unless lost
  task automatic budget_take(input string what, input bit lose, output roce_hdr_t h, output bit ok);
    bsr_tb_frame f;
    bytes_t payload;
    string reason;
    int k;
    int errors_before;
    ok = 0;
    u_link.a2b.take(f, 20000);
    if (f == null) begin
      fail($sformatf("%s: no frame within 20000 cycles", what));
      return;
    end
    if (!parse_roce(f.data, h, payload, reason)) begin
      fail($sformatf("%s: engine frame is not RoCEv2: %s", what, reason));
      return;
    end
    k = gbn_index(h.psn);
    if (k < 0) begin
      fail($sformatf("%s: engine sent %s, which is no request of the batch", what, roce_summary(f.data)));
      return;
    end
    errors_before = errors;
    check_request(f, model.pkts[k], budget_payload[k]);
    ok = errors == errors_before;
    note($sformatf("%s: %s%s", what, roce_summary(f.data), lose ? ", lost on the link" :
                   h.psn != budget_peer_epsn ? ", out of sequence at the peer" : ""));
    if (ok && !lose && h.psn == budget_peer_epsn) budget_peer_apply(h, payload);
  endtask

  // Peer memory and receive completions against the model's responder
  function automatic void budget_check_peer();
    byte unsigned want[longint unsigned];
    int unsigned bad = 0;
    want = model.mem_exp[1];
    foreach (want[a]) begin
      if (!budget_peer_mem.exists(a) || budget_peer_mem[a] != want[a]) begin
        bad++;
        if (bad <= 4)
          fail($sformatf("peer byte %h is %s, expected %02h", a,
                         budget_peer_mem.exists(a) ? $sformatf("%02h", budget_peer_mem[a]) : "not written",
                         want[a]));
      end
    end
    foreach (budget_peer_mem[a])
      if (!want.exists(a)) begin
        bad++;
        if (bad <= 4) fail($sformatf("peer byte %h is written, the model places nothing there", a));
      end
    note($sformatf("peer memory: %0d bytes placed, %0d differ from the model", budget_peer_mem.size(), bad));
  endfunction

  // One round: six WQEs rung together on a fresh QP, one packet lost, the NAK after a delay
  task automatic budget_round(input int unsigned round, input string batch, input int unsigned lose_wqe,
                              input int unsigned lose_packet, input int unsigned pmtu_code,
                              input int unsigned nak_delay, output longint unsigned took,
                              output longint unsigned budget);
    qp_cfg_t cfg;
    budget_wqe_t wqes[$];
    int unsigned first[$];
    int unsigned pmtu;
    int unsigned lost;
    int unsigned last;
    int nak = -1;
    int resend = -1;
    bit [23:0] s;
    bit [23:0] p;
    bit [23:0] next;
    roce_hdr_t h;
    bit ok;
    bsr_tb_frame next_frame;

    took = 0;
    budget = 0;
    pmtu = pmtu_bytes(pmtu_code);
    budget_open(round, pmtu_code, cfg);
    s = cfg.sq_psn;

    // Batch
    if (batch == "tail")
      wqes = '{'{`BSR_WQE_SEND, 200}, '{`BSR_WQE_WRITE_IMM, pmtu + 10}, '{`BSR_WQE_WRITE, 9},
               '{`BSR_WQE_SEND, 3 * pmtu - 5}, '{`BSR_WQE_WRITE, 5 * pmtu - 100}, '{`BSR_WQE_SEND_IMM, 1}};
    else
      wqes = '{'{`BSR_WQE_SEND, 4 * pmtu}, '{`BSR_WQE_WRITE_IMM, 4 * pmtu}, '{`BSR_WQE_SEND_IMM, 7},
               '{`BSR_WQE_WRITE, 9}, '{`BSR_WQE_SEND, 2 * pmtu}, '{`BSR_WQE_SEND, 1}};
    foreach (wqes[k]) begin
      first.push_back(model.pkts.size());
      budget_post(cfg, round, wqes[k].op, wqes[k].len, k + 1);
    end
    first.push_back(model.pkts.size());
    last = model.pkts.size() - 1;
    lost = first[lose_wqe - 1] + lose_packet - 1;
    if (lose_packet == 0 || lost >= first[lose_wqe] || lost >= last) begin
      fail($sformatf("WQE %0d has no packet %0d with a packet after it", lose_wqe, lose_packet));
      return;
    end
    p = s + lost;

    // Ring once; the link loses one packet and the peer NAKs the next
    u_dut.u_host.ring_sq(cfg.qpn);
    note($sformatf("round %0d: QP %h, %0d packets from PSN %h, packet %0d of WQE %0d (PSN %h) lost, NAK %0d cycles late",
                   round, cfg.qpn, last + 1, s, lose_packet, lose_wqe, p, nak_delay));
    for (int k = 0; k <= lost + 1; k++) begin
      budget_take("first pass", k == lost, h, ok);
      if (!ok) return;
      if (h.psn != 24'(s + k)) begin
        fail($sformatf("first pass sent PSN %h, expected %h", h.psn, 24'(s + k)));
        return;
      end
    end
    repeat (nak_delay) @(posedge clk);
    budget_respond(cfg, "NAK-sequence", 8'h60, p, budget_peer_msn);

    // Packets of the first pass may still leave before the resend
    next = p + 24'd2;
    forever begin
      budget_take("after the NAK", 0, h, ok);
      if (!ok) return;
      if (h.psn == p) break;
      if (h.psn != next) begin
        fail($sformatf("after the NAK the engine sent PSN %h, expected %h or the resend at %h", h.psn, next, p));
        return;
      end
      next++;
    end

    // NAK in, first resent packet out, at the MAC port
    foreach (budget_rx[k])
      if (nak < 0 && budget_rx[k].h.opcode == OP_ACKNOWLEDGE && budget_rx[k].h.syndrome == 8'h60 &&
          budget_rx[k].h.psn == p)
        nak = k;
    if (nak >= 0)
      foreach (budget_tx[k])
        if (resend < 0 && budget_tx[k].h.psn == p && budget_tx[k].at > budget_rx[nak].at) resend = k;
    if (nak < 0 || resend < 0) begin
      fail("the NAK or the resent packet was not seen at the MAC port");
    end else begin
      took = budget_tx[resend].at - budget_rx[nak].at;
      budget = 150 + u_dut.u_host.u_mem.read_latency + budget_tx[resend].stalls - budget_rx[nak].stalls;
      note($sformatf("round %0d: NAK to first resent packet at the MAC port: %0d cycles, budget %0d", round, took,
                     budget));
      if (took > budget)
        fail($sformatf("first resent packet %0d cycles after the NAK at the MAC port, budget %0d", took, budget));
    end

    // Rest of the resend, then one ACK of everything
    for (int k = lost + 1; k <= last; k++) begin
      budget_take("resend", 0, h, ok);
      if (ok && h.psn != 24'(s + k)) fail($sformatf("resend sent PSN %h, expected %h", h.psn, 24'(s + k)));
    end
    if (budget_peer_epsn != 24'(s + last + 1))
      fail($sformatf("peer expects PSN %h after the resend, expected %h", budget_peer_epsn, 24'(s + last + 1)));
    budget_respond(cfg, "ACK", 8'h00, 24'(s + last), budget_peer_msn);
    gbn_completions($sformatf("round %0d acknowledged", round), 20000, 0);
    u_link.a2b.take(next_frame, 300);
    if (next_frame != null) fail($sformatf("round %0d: engine sent %s after the last ACK", round,
                                           roce_summary(next_frame.data)));
  endtask

  // Rounds with the NAK later by one cycle each, so that it meets every step of the first pass
  task automatic test_fault_resend_budget(input string batch, input int unsigned lose_wqe,
                                          input int unsigned lose_packet, input int unsigned pmtu_code,
                                          input int unsigned read_latency, input int unsigned delay_from,
                                          input int unsigned delay_to);
    longint unsigned took;
    longint unsigned budget;
    longint unsigned worst = 0;
    int unsigned worst_delay = 0;
    int unsigned over = 0;
    int unsigned rounds = 0;
    stat_vec_t stat;

    void'($value$plusargs("delay_from=%d", delay_from));
    void'($value$plusargs("delay_to=%d", delay_to));
    setup();
    budget_peer_region();
    u_dut.u_host.u_mem.set_latency(read_latency, 40);
    budget_monitor = 1;
    note($sformatf("host read latency %0d, write latency 40, PMTU %0d, NAK delays %0d to %0d", read_latency,
                   pmtu_bytes(pmtu_code), delay_from, delay_to));
    for (int unsigned delay = delay_from; delay <= delay_to; delay++) begin
      int unsigned errors_before;
      errors_before = errors;
      budget_round(rounds, batch, lose_wqe, lose_packet, pmtu_code, delay, took, budget);
      rounds++;
      if (took > budget) over++;

      // Stop at any failure other than the budget, because later rounds would only repeat it
      if (errors - errors_before > (took > budget ? 1 : 0)) break;
      if (took > worst) begin
        worst = took;
        worst_delay = delay;
      end
    end
    note($sformatf("%0d rounds, %0d over the budget, longest %0d cycles with the NAK %0d cycles late", rounds, over,
                   worst, worst_delay));
    gbn_quiet("after the last round", 3000);
    budget_monitor = 0;
    budget_check_peer();

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_NAK_RX] != rounds) fail($sformatf("NAK_RX %0d, expected %0d", stat[`BSR_STAT_NAK_RX], rounds));
    if (stat[`BSR_STAT_RETRANSMIT] != rounds)
      fail($sformatf("RETRANSMIT %0d, expected %0d", stat[`BSR_STAT_RETRANSMIT], rounds));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
  endtask
