// Resend time after a NAK-sequence that meets the end of a scheduler turn

  localparam int unsigned TURN_QUANTUM = 1024;
  localparam int unsigned TURN_ACK_TIMEOUT = 8;
  localparam int unsigned TURN_QUIET = 3000;

  // First-pass timing of the calibration round, by PSN offset in the batch
  longint unsigned turn_tx_at[$];
  longint unsigned turn_take_at[$];
  int unsigned     turn_ends[$];
  longint unsigned turn_inject_latency;

  // Read buffers of the current round, checked once the round completes
  longint unsigned turn_read_addr[$];
  int unsigned     turn_read_len[$];
  roce_hdr_t       turn_read_held[$];

  // WQEs of one batch, one packet each at PMTU 256
  function automatic void turn_batch(string batch, ref budget_wqe_t wqes[$]);
    wqes.delete();
    if (batch == "ord")
      wqes = '{'{`BSR_WQE_SEND, 120}, '{`BSR_WQE_WRITE, 128}, '{`BSR_WQE_SEND, 136}, '{`BSR_WQE_READ, 200},
               '{`BSR_WQE_SEND, 152}, '{`BSR_WQE_WRITE, 160}, '{`BSR_WQE_READ, 168}, '{`BSR_WQE_SEND, 176}};
    else
      for (int k = 0; k < (batch == "short" ? 6 : 16); k++)
        wqes.push_back('{k % 3 == 1 ? `BSR_WQE_WRITE : `BSR_WQE_SEND, 120 + 8 * k});
  endfunction

  // Post a Read of peer memory, or any other WQE the way the budget tests do
  function automatic void turn_post(qp_cfg_t cfg, int unsigned round, int unsigned op, int unsigned len,
                                    int unsigned index);
    sq_wqe_t w;
    longint unsigned dst;
    bytes_t data;
    bytes_t none;
    int unsigned first;
    if (op != `BSR_WQE_READ) begin
      budget_post(cfg, round, op, len, index);
      return;
    end

    // Peer data at the remote address, old bytes in the local buffer
    w = '{default: '0};
    w.opcode = op;
    w.len = len;
    w.wr_id = {32'hB0D6_E000, 16'(round), 16'(index)};
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    w.raddr = BUDGET_PEER_VA + 64'h10_0000 * round + 64'h2_0000 + 64'h1000 * index + $urandom % 64;
    w.rkey = BUDGET_PEER_RKEY;
    model.load(1, w.raddr, random_bytes(len));
    dst = u_dut.u_host.alloc_data(len, $urandom % 16);
    data = random_bytes(len);
    u_dut.u_host.load(dst, data);
    model.load(0, dst, data);
    w.laddr = u_dut.u_host.data_va(dst);
    w.lkey = mr_key;
    turn_read_addr.push_back(dst);
    turn_read_len.push_back(len);

    // The model answers the Read at once, so its response packets get empty slices
    first = model.pkts.size();
    u_dut.u_host.post_send(cfg.qpn, w);
    model.post_send(0, cfg.qpn, w);
    for (int unsigned k = first; k < model.pkts.size(); k++) budget_payload.push_back(none);
  endfunction

  // Read response of the peer, with the model's MSN and the peer's bytes
  function automatic void turn_read_respond(qp_cfg_t cfg, roce_hdr_t request);
    roce_hdr_t h;
    bytes_t data;
    int k = -1;
    foreach (model.pkts[i])
      if (k < 0 && model.pkts[i].side == 1 && model.pkts[i].psn == request.psn &&
          model.pkts[i].opcode == OP_READ_RESPONSE_ONLY)
        k = i;
    if (k < 0) begin
      fail($sformatf("the model has no Read response at PSN %h", request.psn));
      return;
    end
    for (int unsigned i = 0; i < request.dmalen; i++) data.push_back(model.src_byte(1, request.va + i));
    h = peer_header(cfg.qpn, OP_READ_RESPONSE_ONLY, request.psn);
    h.syndrome = model.pkts[k].syndrome;
    h.msn = model.pkts[k].msn;
    u_link.b2a.inject(build_roce(h, data));
    note($sformatf("peer sends Read response: psn %h msn %0d len %0d", h.psn, h.msn, data.size()));
  endfunction

  // Take the next frame; a Read that the peer applies is answered now or held for later
  task automatic turn_take(input qp_cfg_t cfg, input string what, input bit lose, input bit hold,
                           output roce_hdr_t h, output bit ok);
    bit [23:0] epsn;
    epsn = budget_peer_epsn;
    budget_take(what, lose, h, ok);
    if (!ok || budget_peer_epsn == epsn || h.opcode != OP_READ_REQUEST) return;
    if (hold) turn_read_held.push_back(h);
    else turn_read_respond(cfg, h);
  endtask

  // First transmission of a PSN at the MAC port in this round, or 0
  function automatic longint unsigned turn_sent_at(bit [23:0] psn);
    foreach (budget_tx[k]) if (budget_tx[k].h.psn == psn) return budget_tx[k].at;
    return 0;
  endfunction

  // Local Read buffers against the model once the round has completed
  function automatic void turn_check_reads();
    foreach (turn_read_addr[n])
      for (int unsigned i = 0; i < turn_read_len[n]; i++) begin
        byte unsigned want;
        longint unsigned a;
        a = turn_read_addr[n] + i;
        void'(model.expected_byte(0, a, want));
        if (u_dut.u_host.u_mem.read_byte(a) != want) begin
          fail($sformatf("Read data at %h is %02h, expected %02h", a, u_dut.u_host.u_mem.read_byte(a), want));
          break;
        end
      end
    turn_read_addr.delete();
    turn_read_len.delete();
  endfunction

  // Every packet of the batch reaches the peer, so that the turns show at the MAC port
  task automatic turn_calibrate(input string batch);
    qp_cfg_t cfg;
    budget_wqe_t wqes[$];
    roce_hdr_t h;
    bit ok;
    bit [23:0] s;
    longint unsigned injected;
    longint unsigned gap;
    string ends;

    budget_open(0, `BSR_PMTU_256, cfg, TURN_ACK_TIMEOUT, batch == "ord" ? 1 : 16);
    s = cfg.sq_psn;
    turn_batch(batch, wqes);
    foreach (wqes[k]) turn_post(cfg, 0, wqes[k].op, wqes[k].len, k + 1);
    u_dut.u_host.ring_sq(cfg.qpn);
    note($sformatf("calibration: QP %h, %0d WQEs from PSN %h, none lost", cfg.qpn, wqes.size(), s));

    // Hold Read responses until the engine stops, so that a turn blocked at the ORD limit ends
    turn_take_at.delete();
    for (int k = 0; k < wqes.size(); k++) begin
      int unsigned waited = 0;
      while (u_link.a2b.held.size() == 0 && waited < TURN_QUIET) begin
        @(posedge clk);
        waited++;
      end
      if (u_link.a2b.held.size() == 0 && turn_read_held.size() != 0) begin
        note($sformatf("calibration: engine quiet for %0d cycles, peer answers the held Reads", waited));
        while (turn_read_held.size() != 0) turn_read_respond(cfg, turn_read_held.pop_front());
      end
      turn_take(cfg, "calibration", 0, 1, h, ok);
      if (!ok) return;
      if (h.psn != 24'(s + k)) begin
        fail($sformatf("calibration sent PSN %h, expected %h", h.psn, 24'(s + k)));
        return;
      end
      turn_take_at.push_back(cycle);
    end
    while (turn_read_held.size() != 0) turn_read_respond(cfg, turn_read_held.pop_front());

    // Turn ends from the gaps between first beats. A new turn waits for its grant, a WQE fetch and a
    // payload read, about two read latencies, while a payload read inside a turn stalls about one.
    gap = u_dut.u_host.u_mem.read_latency * 3 / 2;
    turn_tx_at.delete();
    turn_ends.delete();
    ends = "";
    for (int k = 0; k < wqes.size(); k++) turn_tx_at.push_back(turn_sent_at(24'(s + k)));
    for (int k = 0; k < wqes.size(); k++) begin
      if (k + 1 == wqes.size() || turn_tx_at[k + 1] - turn_tx_at[k] > gap) begin
        turn_ends.push_back(k);
        ends = {ends, $sformatf(" %0d", k + 1)};
      end
      if (k != 0)
        note($sformatf("calibration: packet %0d first beat at %0d, %0d after the one before", k + 1,
                       turn_tx_at[k], turn_tx_at[k] - turn_tx_at[k - 1]));
    end
    note($sformatf("calibration: turns end at packets%s of the batch", ends));

    // ACK of everything; its last beat gives the time from inject to the port
    injected = cycle;
    budget_respond(cfg, "ACK", 8'h00, 24'(s + wqes.size() - 1), budget_peer_msn);
    gbn_completions("calibration acknowledged", 20000, 0);
    turn_inject_latency = 0;
    foreach (budget_rx[k])
      if (budget_rx[k].h.opcode == OP_ACKNOWLEDGE && budget_rx[k].h.psn == 24'(s + wqes.size() - 1))
        turn_inject_latency = budget_rx[k].at - injected;
    note($sformatf("calibration: ACK last beat %0d cycles after it was injected", turn_inject_latency));
    turn_check_reads();
  endtask

  // One round: the batch on a fresh QP, one packet lost, the NAK placed at an offset from the turn's last
  // packet, or from the one before it (tail)
  task automatic turn_round(input int unsigned round, input string batch, input int unsigned lose,
                            input string reference, input int offset, output longint unsigned took,
                            output longint unsigned budget, output int arrived);
    qp_cfg_t cfg;
    budget_wqe_t wqes[$];
    int unsigned last;
    int unsigned turn_end = 0;
    int nak = -1;
    int resend = -1;
    longint lead;
    longint delay;
    longint unsigned end_at;
    bit [23:0] s;
    bit [23:0] p;
    bit [23:0] next;
    roce_hdr_t h;
    bit ok;
    bsr_tb_frame next_frame;

    took = 0;
    budget = 0;
    arrived = 0;
    budget_open(round, `BSR_PMTU_256, cfg, TURN_ACK_TIMEOUT, batch == "ord" ? 1 : 16);
    s = cfg.sq_psn;
    p = s + lose;
    turn_batch(batch, wqes);
    last = wqes.size() - 1;
    foreach (wqes[k]) turn_post(cfg, round, wqes[k].op, wqes[k].len, k + 1);

    // End of the turn that holds the packet the peer answers
    foreach (turn_ends[k])
      if (turn_end == 0 && turn_ends[k] >= lose + 1) turn_end = turn_ends[k];
    if (reference == "tail" && turn_end > lose + 1) turn_end--;
    lead = longint'(turn_tx_at[turn_end]) - longint'(turn_take_at[lose + 1]);
    delay = lead + offset - longint'(turn_inject_latency);
    if (delay < 0) delay = 0;

    // Ring once; the link loses one packet and the peer NAKs the next
    u_dut.u_host.ring_sq(cfg.qpn);
    note($sformatf("round %0d: QP %h, PSN %h lost, NAK due %0d cycles after packet %0d leaves", round, cfg.qpn,
                   p, offset, turn_end + 1));
    for (int k = 0; k <= lose + 1; k++) begin
      turn_take(cfg, "first pass", k == lose, 0, h, ok);
      if (!ok) return;
      if (h.psn != 24'(s + k)) begin
        fail($sformatf("first pass sent PSN %h, expected %h", h.psn, 24'(s + k)));
        return;
      end
    end
    repeat (delay) @(posedge clk);
    budget_respond(cfg, "NAK-sequence", 8'h60, p, budget_peer_msn);

    // Packets of the first pass may still leave before the resend
    next = p + 24'd2;
    forever begin
      turn_take(cfg, "after the NAK", 0, 0, h, ok);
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
      // A turn cut short by the rewind has no last packet, so the offset is taken from the calibration
      end_at = turn_sent_at(24'(s + turn_end));
      if (end_at == 0 || end_at > budget_tx[resend].at)
        end_at = turn_sent_at(24'(s + lose + 1)) + turn_tx_at[turn_end] - turn_tx_at[lose + 1];
      arrived = longint'(budget_rx[nak].at) - longint'(end_at);
      took = budget_tx[resend].at - budget_rx[nak].at;
      budget = 150 + u_dut.u_host.u_mem.read_latency + budget_tx[resend].stalls - budget_rx[nak].stalls;
      note($sformatf("round %0d: NAK %0d cycles after packet %0d, first resent packet %0d cycles later, budget %0d",
                     round, arrived, turn_end + 1, took, budget));
      if (took > budget)
        fail($sformatf({"NAK %0d cycles after packet %0d: first resent packet %0d cycles after the NAK at the MAC ",
                        "port, budget %0d"}, arrived, turn_end + 1, took, budget));
    end

    // Rest of the resend, then one ACK of everything
    for (int k = lose + 1; k <= last; k++) begin
      turn_take(cfg, "resend", 0, 0, h, ok);
      if (ok && h.psn != 24'(s + k)) fail($sformatf("resend sent PSN %h, expected %h", h.psn, 24'(s + k)));
    end
    if (budget_peer_epsn != 24'(s + last + 1))
      fail($sformatf("peer expects PSN %h after the resend, expected %h", budget_peer_epsn, 24'(s + last + 1)));
    budget_respond(cfg, "ACK", 8'h00, 24'(s + last), budget_peer_msn);
    gbn_completions($sformatf("round %0d acknowledged", round), 20000, 0);
    turn_check_reads();
    u_link.a2b.take(next_frame, 300);
    if (next_frame != null) fail($sformatf("round %0d: engine sent %s after the last ACK", round,
                                           roce_summary(next_frame.data)));
  endtask

  // NAK offsets swept over a window around the turn's end, one fresh QP for each
  task automatic test_fault_resend_turn(input string batch, input int unsigned lose_wqe,
                                        input int unsigned read_latency, input string reference,
                                        input int offset_from, input int offset_to,
                                        input int unsigned offset_step);
    longint unsigned took;
    longint unsigned budget;
    longint unsigned worst = 0;
    int worst_offset = 0;
    int arrived;
    int over_from = 0;
    int over_to = 0;
    int unsigned over = 0;
    int unsigned rounds = 0;
    string over_list = "";
    stat_vec_t stat;

    void'($value$plusargs("offset_from=%d", offset_from));
    void'($value$plusargs("offset_to=%d", offset_to));
    void'($value$plusargs("offset_step=%d", offset_step));
    void'($value$plusargs("reference=%s", reference));
    if (offset_step == 0) offset_step = 1;
    setup();
    budget_peer_region();
    u_dut.u_host.u_mem.set_latency(read_latency, 40);
    if (batch == "quantum") u_dut.u_host.reg_write(`BSR_REG_QUANTUM, TURN_QUANTUM);
    budget_monitor = 1;
    note($sformatf("batch %s, QUANTUM %0d, host read latency %0d, write latency 40, WQE %0d lost",
                   batch, batch == "quantum" ? TURN_QUANTUM : `BSR_QUANTUM_RESET, read_latency, lose_wqe));
    note($sformatf("NAK offsets %0d to %0d in steps of %0d from the %s of the turn", offset_from, offset_to,
                   offset_step, reference == "tail" ? "packet before the last" : "last packet"));

    turn_calibrate(batch);
    if (errors != 0) return;
    if (lose_wqe < 1 || lose_wqe > turn_ends[turn_ends.size() - 1]) begin
      fail($sformatf("WQE %0d has no packet after it in the batch", lose_wqe));
      return;
    end

    for (int offset = offset_from; offset <= offset_to; offset += offset_step) begin
      int unsigned errors_before;
      errors_before = errors;
      rounds++;
      turn_round(rounds, batch, lose_wqe - 1, reference, offset, took, budget, arrived);
      if (took > budget) begin
        if (over == 0 || arrived < over_from) over_from = arrived;
        if (over == 0 || arrived > over_to) over_to = arrived;
        over++;
        over_list = {over_list, $sformatf(" %0d:%0d", arrived, took)};
      end

      // Stop at any failure other than the budget, because later rounds would only repeat it
      if (errors - errors_before > (took > budget ? 1 : 0)) break;
      if (took > worst) begin
        worst = took;
        worst_offset = arrived;
      end
    end
    note($sformatf("%0d rounds, %0d over the budget, longest %0d cycles with the NAK %0d cycles after the end",
                   rounds, over, worst, worst_offset));
    if (over != 0)
      note($sformatf("over the budget with the NAK from %0d to %0d cycles after the end (offset:cycles)%s",
                     over_from, over_to, over_list));
    gbn_quiet("after the last round", 3000);
    gbn_completions("after the last round", 0, 0);
    budget_monitor = 0;
    budget_check_peer();

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_NAK_RX] != rounds) fail($sformatf("NAK_RX %0d, expected %0d", stat[`BSR_STAT_NAK_RX], rounds));
    if (stat[`BSR_STAT_RETRANSMIT] != rounds)
      fail($sformatf("RETRANSMIT %0d, expected %0d", stat[`BSR_STAT_RETRANSMIT], rounds));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
  endtask
