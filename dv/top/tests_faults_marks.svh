// QPs marked by failed context writebacks

  localparam bit [23:0] MARK_REMOTE = 24'h800000;

  bytes_t          mark_posted[int unsigned][$];
  bytes_t          mark_executed[int unsigned][$];
  bit [23:0]       mark_epsn[int unsigned];
  bit [23:0]       mark_msn[int unsigned];
  bit              mark_failed[int unsigned];
  bit              mark_rung[int unsigned];
  int unsigned     mark_events[int unsigned];
  int unsigned     mark_dma_base;
  int unsigned     mark_due;
  int unsigned     mark_seen;

  // Create one QP against the scripted peer and reset the peer's view of it
  task automatic mark_add_qp(input int unsigned qpn);
    qp_cfg_t cfg;
    cfg = peer_cfg(qpn, MARK_REMOTE | qpn);
    cfg.pmtu_code = `BSR_PMTU_256;
    cfg.sq_psn = $urandom;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    mark_posted[qpn].delete();
    mark_executed[qpn].delete();
    mark_epsn[qpn] = cfg.sq_psn;
    mark_msn[qpn] = 0;
    mark_failed[qpn] = 0;
    mark_rung[qpn] = 0;
    mark_events[qpn] = 0;
  endtask

  // Post a signaled 10-byte Send; only a WQE that must complete goes to the model
  function automatic void mark_post(int unsigned qpn, bit completes);
    sq_wqe_t w;
    longint unsigned src;
    bytes_t data;
    data = random_bytes(10);
    src = u_dut.u_host.alloc_data(10, $urandom % 16);
    u_dut.u_host.load(src, data);
    model.load(0, src, data);
    w = '{default: '0};
    w.opcode = `BSR_WQE_SEND;
    w.len = 10;
    w.wr_id = {16'hA5A5, qpn[15:0], 32'(mark_posted[qpn].size())};
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    w.laddr = u_dut.u_host.data_va(src);
    w.lkey = mr_key;
    u_dut.u_host.post_send(qpn, w);
    if (completes) begin
      model.post_send(0, qpn, w);
      mark_due++;
    end
    mark_posted[qpn].push_back(data);
  endfunction

  // Answer one request as a responder would, with an ACK at its PSN or at the last executed one
  function automatic void mark_ack(int unsigned qpn, bit [23:0] psn);
    roce_hdr_t h;
    bytes_t none;
    h = peer_header(qpn, OP_ACKNOWLEDGE, psn);
    h.syndrome = 8'h00;
    h.msn = mark_msn[qpn];
    u_link.b2a.inject(build_roce(h, none));
    void'(model.acknowledge(0, qpn, psn, mark_msn[qpn]));
  endfunction

  // Execute a request frame at the peer, once per PSN
  function automatic void mark_peer(bsr_tb_frame f);
    roce_hdr_t h;
    bytes_t payload;
    string reason;
    int unsigned qpn;
    int unsigned index;
    if (!parse_roce(f.data, h, payload, reason)) begin
      fail($sformatf("engine frame is not RoCEv2: %s", reason));
      return;
    end
    qpn = h.dqpn & 24'h00FFFF;
    if ((h.dqpn & MARK_REMOTE) == 0 || !mark_epsn.exists(qpn)) begin
      fail($sformatf("engine sent %s to no peer QP of the test", roce_summary(f.data)));
      return;
    end
    if (roce_icrc(f.data) != h.icrc) fail($sformatf("QP %h: frame with a bad ICRC", qpn));
    if (mark_failed[qpn])
      fail($sformatf("QP %h sends op %02h psn %h after its context writeback failed", qpn, h.opcode, h.psn));
    else note($sformatf("engine sends %s", roce_summary(f.data)));
    if (h.opcode != OP_SEND_ONLY) begin
      fail($sformatf("QP %h sent op %02h, expected only Send Only", qpn, h.opcode));
      return;
    end

    // Repeat the last ACK for a duplicate and drop what is ahead of the expected PSN
    if (h.psn != mark_epsn[qpn]) begin
      if (psn_le(h.psn, mark_epsn[qpn] - 24'd1)) mark_ack(qpn, mark_epsn[qpn] - 24'd1);
      else fail($sformatf("QP %h: psn %h is ahead of the peer's %h", qpn, h.psn, mark_epsn[qpn]));
      return;
    end

    // Execute a new request
    foreach (mark_executed[qpn][k])
      if (payload == mark_executed[qpn][k])
        fail($sformatf("QP %h: peer executes the Send of SQ index %0d a second time, at psn %h", qpn, k, h.psn));
    index = mark_msn[qpn];
    if (index >= mark_posted[qpn].size() || payload != mark_posted[qpn][index])
      fail($sformatf("QP %h: Send at psn %h is not the WQE of SQ index %0d", qpn, h.psn, index));
    mark_executed[qpn].push_back(payload);
    mark_epsn[qpn]++;
    mark_msn[qpn]++;
    if (h.ackreq) mark_ack(qpn, h.psn);
  endfunction

  // Check one event of EQ 0 against the marks
  function automatic void mark_event(bit [7:0] kind, bit [23:0] source);
    int unsigned qpn;
    qpn = source;
    note($sformatf("EQE type %0d source %0h", kind, source));
    if (kind != `BSR_EQE_CTX_ERROR) fail($sformatf("event of type %0d source %0h on EQ 0", kind, source));
    else if (!mark_failed.exists(qpn) || !mark_failed[qpn])
      fail($sformatf("EQE of type 5 for QP %h, whose writeback did not fail", qpn));
    else if (!mark_rung[qpn])
      fail($sformatf("QP %h writes its EQE of type 5 before any fill, after the failed INVALIDATE", qpn));
    else if (++mark_events[qpn] > 1) fail($sformatf("QP %h writes EQE of type 5 number %0d", qpn, mark_events[qpn]));
  endfunction

  // Take the new completions of one CQ
  task automatic mark_poll(input int unsigned cqn);
    cqe_t c;
    int unsigned n = 0;
    while (u_dut.u_host.poll_cq(cqn, c)) begin
      int unsigned qpn;
      qpn = c.qpn;
      note($sformatf("CQE %s", cqe_text(c)));
      if (mark_failed.exists(qpn) && mark_failed[qpn])
        fail($sformatf("QP %h writes a CQE after its context writeback failed: %s", qpn, cqe_text(c)));
      else begin
        void'(model.check_cqe(0, c));
        mark_seen++;
      end
      completions++;
      n++;
    end
    if (n != 0) u_dut.u_host.ring_cq(cqn);
  endtask

  // Serve the engine's frames and watch the CQs and EQ 0
  task automatic mark_watch(input int unsigned cycles);
    longint unsigned stop_at;
    bit [7:0] kind;
    bit [23:0] source;
    stop_at = cycle + cycles;
    while (cycle < stop_at) begin
      repeat (16) @(posedge clk);
      while (u_link.a2b.held.size() != 0) begin
        bsr_tb_frame f;
        u_link.a2b.take(f, 1);
        mark_peer(f);
      end
      mark_poll(SEND_CQN);
      mark_poll(RECV_CQN);
      while (poll_eq(EVENT_EQN, kind, source)) mark_event(kind, source);
    end
  endtask

  // Serve the peer until every WQE that must complete has its CQE
  task automatic mark_completions(input string step, input int unsigned limit);
    longint unsigned start;
    start = cycle;
    while ((mark_seen < mark_due || model.pending_cqes() != 0) && cycle - start < limit && errors < 20)
      mark_watch(64);
    if (mark_seen < mark_due || model.pending_cqes() != 0)
      fail($sformatf("%s: %0d of %0d completions missing after %0d cycles", step, mark_due - mark_seen, mark_due,
                     cycle - start));
    else note($sformatf("%s: %0d completions so far", step, completions));
  endtask

  // INVALIDATE with every write to the QP's context answered SLVERR
  task automatic mark_invalidate(input int unsigned qpn);
    longint unsigned ctx;
    bit [31:0] status;
    int rule;
    ctx = u_dut.u_host.CTX_BASE + longint'(qpn) * `BSR_CTX_BYTES;
    u_dut.u_host.u_mem.add_error_range(1, ctx, ctx + `BSR_CTX_BYTES, `BSR_RESP_SLVERR);
    flt_command(qpn, `BSR_CMD_INVALIDATE, 0, 100000, status);
    rule = -1;
    foreach (u_dut.u_host.u_mem.error_rules[k]) if (u_dut.u_host.u_mem.error_rules[k].lo == ctx) rule = k;
    if (rule >= 0) u_dut.u_host.u_mem.error_rules.delete(rule);
    if (status != 32'h6) fail($sformatf("QP %h: CMD_STATUS %h after the failed writeback, expected 6", qpn, status));
    mark_failed[qpn] = 1;
    mark_watch(200);
  endtask

  // Issue a command that must end done without error
  task automatic mark_command(input int unsigned qpn, input bit [2:0] op, input bit [31:0] arg);
    bit [31:0] status;
    flt_command(qpn, op, arg, 100000, status);
    if (status != 32'h2) fail($sformatf("QP %h: CMD_STATUS %h after command %0d, expected 2", qpn, status, op));
  endtask

  // Every QP rung after its failure wrote one EQE of type 5, and DMA_ERR counts each SLVERR
  task automatic mark_final_checks();
    bit [31:0] stat[`BSR_STAT_NUM];
    int unsigned marked = 0;
    foreach (mark_failed[qpn]) begin
      if (!mark_failed[qpn] || !mark_rung[qpn]) continue;
      marked++;
      if (mark_events[qpn] == 0) fail($sformatf("QP %h: no EQE of type 5 after its fill", qpn));
    end
    for (int k = 0; k < `BSR_STAT_NUM; k++) u_dut.u_host.read_stat(k, stat[k]);
    note($sformatf("%0d marked QPs rung, counters:%s", marked, stat_line(stat)));
    if (stat[`BSR_STAT_DMA_ERR] != u_dut.u_host.u_mem.error_responses - mark_dma_base)
      fail($sformatf("DMA_ERR %0d, the host memory answered %0d SLVERR", stat[`BSR_STAT_DMA_ERR],
                     u_dut.u_host.u_mem.error_responses - mark_dma_base));
  endtask

  // QPs each complete a Send, fail their writeback at INVALIDATE, and are rung again one by one
  task automatic test_fault_marks(input string kind);
    int unsigned qpns[$];
    int unsigned spacing;

    case (kind)
      "five": begin
        for (int k = 0; k < 5; k++) qpns.push_back(16'h0F50 + k);
        spacing = 2000;
      end
      "six_set": begin
        for (int k = 0; k < 6; k++) qpns.push_back(16'h1230 + 16'h80 * k);
        spacing = 1000;
      end
      default: begin
        for (int k = 0; k < 32; k++) qpns.push_back(16'h2000 + 3 * k);
        for (int k = 0; k < 8; k++) qpns.push_back(16'h2441 + 16'h80 * k);
        spacing = 400;
      end
    endcase
    setup();
    add_eq(EVENT_EQN, 7);
    mark_due = 0;
    mark_seen = 0;
    mark_dma_base = u_dut.u_host.u_mem.error_responses;
    foreach (qpns[k]) mark_add_qp(qpns[k]);
    note($sformatf("%0d QPs from %h to %h", qpns.size(), qpns[0], qpns[$]));

    // Warm up each QP with one acknowledged Send at SQ index 0
    foreach (qpns[k]) mark_post(qpns[k], 1);
    u_dut.u_host.ring_sq_many(qpns);
    mark_completions("warm-up Sends", 40000);

    // Fail the writeback of each QP in turn
    foreach (qpns[k]) mark_invalidate(qpns[k]);
    note("every INVALIDATE ended with a failed writeback");
    mark_watch(2000);

    // Ring a Send at SQ index 1 on each QP, spaced apart
    foreach (qpns[k]) begin
      mark_post(qpns[k], 0);
      mark_rung[qpns[k]] = 1;
      u_dut.u_host.ring_sq(qpns[k]);
      note($sformatf("QP %h rung at SQ index 1", qpns[k]));
      mark_watch(spacing);
    end
    mark_watch(4000);
    mark_final_checks();
  endtask

  // A marked QP is filled into ERR, destroyed and created again, and then completes a Send
  task automatic test_fault_marks_recreate();
    localparam int unsigned QPN = 16'h0F58;

    setup();
    add_eq(EVENT_EQN, 4);
    mark_due = 0;
    mark_seen = 0;
    mark_dma_base = u_dut.u_host.u_mem.error_responses;
    mark_add_qp(QPN);
    mark_post(QPN, 1);
    u_dut.u_host.ring_sq(QPN);
    mark_completions("warm-up Send", 20000);
    mark_invalidate(QPN);

    // Fill the marked QP with a doorbell
    mark_post(QPN, 0);
    mark_rung[QPN] = 1;
    u_dut.u_host.ring_sq(QPN);
    mark_watch(3000);
    if (mark_events[QPN] != 1) fail($sformatf("QP %h: %0d EQEs of type 5 after its fill, expected 1", QPN,
                                              mark_events[QPN]));

    // Destroy from step 3 and create again with a new context
    mark_command(QPN, `BSR_CMD_MODIFY, `BSR_QPS_RESET);
    mark_command(QPN, `BSR_CMD_INVALIDATE, 0);
    mark_watch(1000);
    mark_add_qp(QPN);
    mark_command(QPN, `BSR_CMD_LOAD, 0);
    note("QP created again and loaded");

    // Send on the new QP
    mark_post(QPN, 1);
    u_dut.u_host.ring_sq(QPN);
    mark_completions("Send on the QP created again", 20000);
    mark_watch(3000);
    mark_final_checks();
  endtask

  // A reset drops the mark with the rest of the engine's view, so the QP created after it works
  task automatic test_fault_marks_reset();
    localparam int unsigned QPN = 16'h0F59;

    setup();
    add_eq(EVENT_EQN, 4);
    mark_due = 0;
    mark_seen = 0;
    mark_add_qp(QPN);
    mark_post(QPN, 1);
    u_dut.u_host.ring_sq(QPN);
    mark_completions("warm-up Send", 20000);
    mark_invalidate(QPN);
    mark_watch(500);

    // Reset the engine and the host's view
    rst_req <= 1'b1;
    repeat (3) @(posedge clk);
    u_dut.u_host.clear_state();
    model = new();
    model.name = {test_name, " model"};
    repeat (8) @(posedge clk);
    rst_req <= 1'b0;
    @(negedge rst);
    repeat (5) @(posedge clk);
    note("reset done");

    // Configure again and create the QP from a rewritten context
    setup();
    add_eq(EVENT_EQN, 4);
    mark_due = 0;
    mark_seen = 0;
    mark_dma_base = u_dut.u_host.u_mem.error_responses;
    mark_add_qp(QPN);
    mark_post(QPN, 1);
    u_dut.u_host.ring_sq(QPN);
    mark_completions("Send after the reset", 20000);
    mark_watch(3000);
    mark_final_checks();
  endtask
