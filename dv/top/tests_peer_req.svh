// Requester Reads, Atomics, ORD and fence against the scripted peer

  localparam int unsigned RD_QPN = 16'h0070;
  localparam int unsigned RD_PEER_QPN = 16'h00B0;
  localparam bit [63:0]   PEER_VA = 64'h0000_0000_8000_0000;
  localparam bit [31:0]   PEER_RKEY = 32'h0000_7E11;

  typedef struct {
    bit [7:0]  opcode;
    bit [23:0] psn;
    bit [23:0] msn;
    bytes_t    data;
    bit [63:0] original;
    bytes_t    frame;
  } peer_rsp_t;

  qp_cfg_t   rd_cfg;
  sq_wqe_t   rd_wqes[$];
  bytes_t    rd_payload[bit [23:0]];
  bit [63:0] peer_word[bit [63:0]];
  bit [63:0] peer_replay[bit [23:0]];
  int        peer_executed[bit [23:0]];

  // Peer memory seen by Reads, a fixed pattern of the address
  function automatic byte unsigned peer_byte(bit [63:0] va);
    return 8'(va[7:0] * 8'h3B + va[15:8] + 8'h11);
  endfunction

  function automatic bit [63:0] peer_atomic_word(bit [63:0] va);
    if (!peer_word.exists(va)) peer_word[va] = {va[31:0] ^ 32'h5A5A_0F0F, va[31:0]};
    return peer_word[va];
  endfunction

  task automatic rd_setup(input int unsigned ord, input int unsigned pmtu_code, input int unsigned ack_timeout,
                          input int unsigned sq_log = 4);
    setup();
    rd_cfg = peer_cfg(RD_QPN, RD_PEER_QPN);
    rd_cfg.pmtu_code = pmtu_code;
    rd_cfg.sq_psn = 24'hFFFFF8 + ($urandom % 8);
    rd_cfg.ack_timeout = ack_timeout;
    rd_cfg.max_ord = ord;
    rd_cfg.sq_log = sq_log;
    u_dut.u_host.create_qp(rd_cfg);
    model.add_qp(0, rd_cfg);
    u_dut.u_dut.u_ord_check.watch_qp(RD_QPN, RD_PEER_QPN, ord, pmtu_bytes(pmtu_code));
    note($sformatf("QP %h, start PSN %h, PMTU %0d, ORD %0d, ACK timeout exponent %0d", RD_QPN, rd_cfg.sq_psn,
                   pmtu_bytes(pmtu_code), ord, ack_timeout));
  endtask

  // Post one signaled WQE and keep the payload of each of its packets
  function automatic int unsigned rd_post(int unsigned op, int unsigned len, bit fence = 0);
    sq_wqe_t w;
    longint unsigned addr;
    bytes_t data;
    int unsigned first;
    int unsigned pmtu;
    w = '{default: '0};
    w.opcode = op;
    w.len = is_read_or_atomic(op) && op != `BSR_WQE_READ ? 8 : len;
    w.wr_id = 64'hAD00_0000 + rd_wqes.size() + 1;
    w.imm = $urandom;
    w.lkey = mr_key;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    w.flags[`BSR_WQE_FLAG_FENCE] = fence;
    pmtu = pmtu_bytes(rd_cfg.pmtu_code);

    // Local buffer: the source of a Send or Write, the target of a Read or Atomic
    if (op == `BSR_WQE_READ) begin
      addr = u_dut.u_host.alloc_data(len, $urandom % 8);
      w.raddr = PEER_VA + $urandom % 4096;
      model.watch(0, addr - 16, addr + len + 16);
    end else if (is_read_or_atomic(op)) begin
      addr = u_dut.u_host.alloc_data(8, 0);
      w.raddr = PEER_VA + 64'h10000 + 8 * ($urandom % 4);
      w.swap = {$urandom, $urandom};
      w.compare = $urandom % 2 ? peer_atomic_word(w.raddr) : {$urandom, $urandom};
      model.watch(0, addr - 16, addr + 24);
    end else begin
      addr = u_dut.u_host.alloc_data(len, $urandom % 16);
      data = random_bytes(len);
      u_dut.u_host.load(addr, data);
      model.load(0, addr, data);
      if (op == `BSR_WQE_WRITE || op == `BSR_WQE_WRITE_IMM) w.raddr = PEER_VA + 64'h20000 + $urandom % 4096;
    end
    w.laddr = u_dut.u_host.data_va(addr);
    if (w.raddr != 0) w.rkey = PEER_RKEY;

    first = model.pkts.size();
    u_dut.u_host.post_send(RD_QPN, w);
    model.post_send(0, RD_QPN, w);
    rd_wqes.push_back(w);
    for (int unsigned k = first; k < model.pkts.size(); k++) begin
      bytes_t slice;
      for (int unsigned i = 0; i < model.pkts[k].payload_len; i++) slice.push_back(data[(k - first) * pmtu + i]);
      rd_payload[model.pkts[k].psn] = slice;
    end
    return rd_wqes.size();
  endfunction

  // Check a frame from the engine against the model's request at this PSN
  task automatic rd_check(input string what, input bit [23:0] psn, input bsr_tb_frame f, output roce_hdr_t h,
                          output bit ok);
    pkt_t want;
    bytes_t payload;
    bytes_t none;
    string reason;
    int errors_before;
    ok = 0;
    if (!parse_roce(f.data, h, payload, reason)) begin
      fail($sformatf("%s: engine frame is not RoCEv2: %s", what, reason));
      return;
    end
    if (!model.request_at(0, RD_QPN, psn, want)) begin
      fail($sformatf("%s: the model has no request at PSN %h", what, psn));
      return;
    end
    errors_before = errors;
    check_request(f, want, rd_payload.exists(psn) ? rd_payload[psn] : none);

    // AtomicETH against the WQE
    if (op_has_atomiceth(h.opcode)) begin
      sq_wqe_t w;
      w = rd_wqes[want.ssn - 1];
      if (h.va != w.raddr || h.rkey != w.rkey || h.swap_add != w.swap ||
          (h.opcode == OP_COMPARE_SWAP && h.compare != w.compare))
        fail($sformatf("%s: AtomicETH %h/%h/%h/%h, expected %h/%h/%h/%h", what, h.va, h.rkey, h.swap_add,
                       h.compare, w.raddr, w.rkey, w.swap, w.compare));
    end
    note($sformatf("%s: %s", what, roce_summary(f.data)));
    ok = errors == errors_before;
  endtask

  task automatic rd_expect(input string what, input bit [23:0] psn, input int unsigned timeout_cycles,
                           output roce_hdr_t h, output bit ok);
    bsr_tb_frame f;
    ok = 0;
    h = '{default: '0};
    u_link.a2b.take(f, timeout_cycles);
    if (f == null) fail($sformatf("%s: no frame within %0d cycles, expected PSN %h", what, timeout_cycles, psn));
    else rd_check(what, psn, f, h, ok);
  endtask

  // Nothing on the wire for a while
  task automatic req_quiet(input string what, input int unsigned cycles);
    bsr_tb_frame f;
    u_link.a2b.take(f, cycles);
    if (f != null) fail($sformatf("%s: engine sent %s", what, roce_summary(f.data)));
    else note($sformatf("%s: no frame for %0d cycles", what, cycles));
  endtask

  // A request that must wait; one sent too early is kept for its own check
  task automatic rd_hold(input string what, input int unsigned cycles, output bsr_tb_frame early);
    u_link.a2b.take(early, cycles);
    if (early != null) fail($sformatf("%s: engine sent %s before it was allowed", what, roce_summary(early.data)));
    else note($sformatf("%s: no frame for %0d cycles", what, cycles));
  endtask

  task automatic rd_release(input string what, input bit [23:0] psn, input bsr_tb_frame early,
                            output roce_hdr_t h, output bit ok);
    if (early != null) rd_check(what, psn, early, h, ok);
    else rd_expect(what, psn, 20000, h, ok);
  endtask

  function automatic peer_rsp_t peer_frame(bit [7:0] opcode, bit [23:0] psn, bit [23:0] msn, bytes_t data,
                                           bit [63:0] original = 0);
    peer_rsp_t r;
    roce_hdr_t h;
    h = peer_header(RD_QPN, opcode, psn);
    h.msn = msn;
    h.orig_data = original;
    r.opcode = opcode;
    r.psn = psn;
    r.msn = msn;
    r.data = data;
    r.original = original;
    r.frame = build_roce(h, data);
    return r;
  endfunction

  // Responses to a Read request from peer memory; the first carries msn_first, the last msn_last
  function automatic void peer_read(roce_hdr_t req, bit [23:0] msn_first, bit [23:0] msn_last,
                                    ref peer_rsp_t rsp[$]);
    int unsigned pmtu;
    int unsigned npkts;
    pmtu = pmtu_bytes(rd_cfg.pmtu_code);
    npkts = req.dmalen == 0 ? 1 : (req.dmalen + pmtu - 1) / pmtu;
    rsp = {};
    for (int unsigned i = 0; i < npkts; i++) begin
      bytes_t data;
      int unsigned len;
      bit [7:0] opcode;
      len = req.dmalen - i * pmtu > pmtu ? pmtu : req.dmalen - i * pmtu;
      for (int unsigned k = 0; k < len; k++) data.push_back(peer_byte(req.va + i * pmtu + k));
      opcode = npkts == 1 ? OP_READ_RESPONSE_ONLY : i == 0 ? OP_READ_RESPONSE_FIRST :
               i == npkts - 1 ? OP_READ_RESPONSE_LAST : OP_READ_RESPONSE_MIDDLE;
      rsp.push_back(peer_frame(opcode, req.psn + i, i == npkts - 1 ? msn_last : msn_first, data));
    end
  endfunction

  // Execute an Atomic once; a request seen again is answered from the replay table
  function automatic peer_rsp_t peer_atomic(roce_hdr_t req, bit [23:0] msn);
    bit [63:0] original;
    bytes_t none;
    if (peer_replay.exists(req.psn)) begin
      original = peer_replay[req.psn];
    end else begin
      original = peer_atomic_word(req.va);
      if (req.opcode == OP_COMPARE_SWAP) peer_word[req.va] = original == req.compare ? req.swap_add : original;
      else peer_word[req.va] = original + req.swap_add;
      peer_replay[req.psn] = original;
      peer_executed[req.psn]++;
    end
    return peer_frame(OP_ATOMIC_ACKNOWLEDGE, req.psn, msn, none, original);
  endfunction

  function automatic peer_rsp_t peer_ack(bit [23:0] psn, bit [23:0] msn);
    bytes_t none;
    return peer_frame(OP_ACKNOWLEDGE, psn, msn, none);
  endfunction

  // Put a response on the link and, unless it is to be discarded, tell the model
  function automatic void peer_deliver(peer_rsp_t r, bit to_model = 1);
    u_link.b2a.inject(r.frame);
    note($sformatf("peer sends %s%s", roce_summary(r.frame), to_model ? "" : ", outside the model"));
    if (!to_model) return;
    if (r.opcode == OP_ACKNOWLEDGE) begin
      void'(model.acknowledge(0, RD_QPN, r.psn, r.msn));
    end else if (r.opcode == OP_ATOMIC_ACKNOWLEDGE) begin
      bytes_t value;
      for (int i = 0; i < 8; i++) value.push_back(r.original[8 * i +: 8]);
      model.atomic_response(0, RD_QPN, r.psn, r.msn, value);
    end else begin
      model.read_response(0, RD_QPN, r.opcode, r.psn, r.msn, r.data);
    end
  endfunction

  // Watched host memory against the model
  function automatic void req_check_memory();
    int unsigned bad = 0;
    int unsigned bytes = 0;
    foreach (model.watch_lo[0][k]) begin
      for (longint unsigned a = model.watch_lo[0][k]; a < model.watch_hi[0][k]; a++) begin
        byte unsigned want;
        if (!model.expected_byte(0, a, want)) continue;
        bytes++;
        if (u_dut.u_host.u_mem.read_byte(a) != want) begin
          if (bad < 4) fail($sformatf("host byte %h is %02h, expected %02h", a, u_dut.u_host.u_mem.read_byte(a), want));
          bad++;
        end
      end
    end
    note($sformatf("memory: %0d ranges, %0d bytes checked, %0d differ", model.watch_lo[0].size(), bytes, bad));
  endfunction

  // A coalesced ACK past an unanswered Read retires only what precedes the Read
  task automatic test_rd_coalesced_skip();
    roce_hdr_t h;
    roce_hdr_t read_req;
    peer_rsp_t rsp[$];
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_READ, 600));
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_WRITE, 300));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Send at PSN +0, Read of 3 responses at +1, Send at +4, Write at +5 and +6");
    rd_expect("Send", s, 20000, h, ok);
    rd_expect("Read", s + 24'd1, 20000, read_req, ok);
    rd_expect("Send after the Read", s + 24'd4, 20000, h, ok);
    rd_expect("Write First", s + 24'd5, 20000, h, ok);
    rd_expect("Write Last", s + 24'd6, 20000, h, ok);
    expect_completions("before any response", 2000);

    // The ACK covers every request, but no read response came
    peer_deliver(peer_ack(s + 24'd6, 24'd4));
    expect_completions("after the coalesced ACK, only SSN 1", 3000);

    // Implied NAK: the whole Read goes again, then the requests behind it
    rd_expect("Read asked again", s + 24'd1, 20000, read_req, ok);
    rd_expect("Send resent", s + 24'd4, 20000, h, ok);
    rd_expect("Write First resent", s + 24'd5, 20000, h, ok);
    rd_expect("Write Last resent", s + 24'd6, 20000, h, ok);
    peer_read(read_req, 24'd4, 24'd4, rsp);
    foreach (rsp[k]) peer_deliver(rsp[k]);
    expect_completions("after the read responses, the Read", 3000);
    peer_deliver(peer_ack(s + 24'd6, 24'd4));
    expect_completions("after the ACK of the duplicates", 2000);
    req_quiet("after the last ACK", 3000);
    req_check_memory();

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("the QP went to ERR");
  endtask

  // The middle response of a Read is lost: a new Read for the rest
  task automatic test_rd_lost_middle();
    roce_hdr_t h;
    roce_hdr_t read_req;
    roce_hdr_t reread;
    peer_rsp_t rsp[$];
    peer_rsp_t rsp2[$];
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_READ, 1000));
    void'(rd_post(`BSR_WQE_SEND, 200));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Read of 4 responses at PSN +0, Send at +4");
    rd_expect("Read", s, 20000, read_req, ok);
    rd_expect("Send", s + 24'd4, 20000, h, ok);

    // First response arrives, the second is lost, the last two are discarded
    peer_read(read_req, 24'd0, 24'd1, rsp);
    peer_deliver(rsp[0]);
    note($sformatf("peer loses the response at PSN %h", rsp[1].psn));
    peer_deliver(rsp[2], 0);
    peer_deliver(rsp[3], 0);

    // The new Read starts 256 bytes in, at the lost response's PSN
    rd_expect("Read of the remaining bytes", s + 24'd1, 20000, reread, ok);
    rd_expect("Send resent", s + 24'd4, 20000, h, ok);
    peer_read(reread, 24'd2, 24'd2, rsp2);
    foreach (rsp2[k]) peer_deliver(rsp2[k]);
    expect_completions("after the new Read's responses", 3000);
    peer_deliver(peer_ack(s + 24'd4, 24'd2));
    expect_completions("after the ACK of the Send", 2000);
    req_quiet("after the last ACK", 3000);
    req_check_memory();

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("the QP went to ERR");
  endtask

  // A Read or Atomic answered at once, behind a WQE whose ACK the peer holds, just after an earlier Read ended
  task automatic test_rd_at_once();
    roce_hdr_t h;
    roce_hdr_t first_req;
    roce_hdr_t read_req;
    roce_hdr_t atomic_req;
    peer_rsp_t rsp[$];
    peer_rsp_t rsp2[$];
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    rd_setup(16, `BSR_PMTU_1024, 4);
    s = rd_cfg.sq_psn;

    // Read, Send with Immediate, Read of 108 bytes
    void'(rd_post(`BSR_WQE_READ, 64));
    void'(rd_post(`BSR_WQE_SEND_IMM, 100));
    void'(rd_post(`BSR_WQE_READ, 108));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Read at PSN +0, Send with Immediate at +1, Read of 108 bytes at +2");
    rd_expect("Read", s, 20000, first_req, ok);
    rd_expect("Send with Immediate", s + 24'd1, 20000, h, ok);
    rd_expect("Read of 108 bytes", s + 24'd2, 20000, read_req, ok);

    // Answer both Reads at once and hold the ACK of the Send, whose MSN the second response covers
    peer_read(first_req, 24'd1, 24'd1, rsp);
    peer_read(read_req, 24'd3, 24'd3, rsp2);
    peer_deliver(rsp[0]);
    peer_deliver(rsp2[0]);
    expect_completions("after the two Read Response Only packets", 2000);

    // Read, Write of two packets, Fetch-and-Add, answered in the same way
    void'(rd_post(`BSR_WQE_READ, 64));
    void'(rd_post(`BSR_WQE_WRITE, 1500));
    void'(rd_post(`BSR_WQE_FETCH_ADD, 8));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Read at PSN +3, Write at +4 and +5, Fetch-and-Add at +6");
    rd_expect("Read", s + 24'd3, 20000, first_req, ok);
    rd_expect("Write First", s + 24'd4, 20000, h, ok);
    rd_expect("Write Last", s + 24'd5, 20000, h, ok);
    rd_expect("Fetch-and-Add", s + 24'd6, 20000, atomic_req, ok);
    peer_read(first_req, 24'd4, 24'd4, rsp);
    peer_deliver(rsp[0]);
    peer_deliver(peer_atomic(atomic_req, 24'd6));
    expect_completions("after the Read Response Only and the Atomic Acknowledge", 2000);

    req_quiet("after the last response", 3000);
    req_check_memory();
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
    if (stat[`BSR_STAT_RETRANSMIT] != 0) fail($sformatf("RETRANSMIT %0d, expected 0", stat[`BSR_STAT_RETRANSMIT]));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("the QP went to ERR");
  endtask

  // Lost Atomic Acknowledges, found once by a later ACK and once by the timer
  task automatic test_rd_atomic_lost();
    roce_hdr_t h;
    roce_hdr_t atomic_req;
    peer_rsp_t lost;
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    longint unsigned sent_at;
    real timeout_cycles;
    rd_setup(16, `BSR_PMTU_256, 4);
    s = rd_cfg.sq_psn;
    timeout_cycles = 4.096 * 16.0 * 480.0;
    void'(rd_post(`BSR_WQE_FETCH_ADD, 8));
    void'(rd_post(`BSR_WQE_SEND, 64));
    u_dut.u_host.ring_sq(RD_QPN);
    rd_expect("Fetch-and-Add", s, 20000, atomic_req, ok);
    rd_expect("Send", s + 24'd1, 20000, h, ok);

    // The peer executes the Fetch-and-Add, its acknowledge is lost, the Send's ACK arrives
    lost = peer_atomic(atomic_req, 24'd1);
    note($sformatf("peer loses the Atomic Acknowledge at PSN %h", lost.psn));
    peer_deliver(peer_ack(s + 24'd1, 24'd2));
    rd_expect("Fetch-and-Add resent", s, 20000, atomic_req, ok);
    rd_expect("Send resent", s + 24'd1, 20000, h, ok);
    peer_deliver(peer_atomic(atomic_req, 24'd2));
    peer_deliver(peer_ack(s + 24'd1, 24'd2));
    expect_completions("after the replayed acknowledge", 2000);

    // A Compare-and-Swap alone: only the ACK timer can find the loss
    void'(rd_post(`BSR_WQE_CMP_SWAP, 8));
    sent_at = cycle;
    u_dut.u_host.ring_sq(RD_QPN);
    rd_expect("Compare-and-Swap", s + 24'd2, 20000, atomic_req, ok);
    lost = peer_atomic(atomic_req, 24'd3);
    note($sformatf("peer loses the Atomic Acknowledge at PSN %h", lost.psn));
    rd_expect("Compare-and-Swap after the timeout", s + 24'd2, 200000, atomic_req, ok);
    note($sformatf("resent %0d cycles after the doorbell, timeout %0.0f cycles", cycle - sent_at, timeout_cycles));
    if (real'(cycle - sent_at) < timeout_cycles) fail("the ACK timeout fired early");
    peer_deliver(peer_atomic(atomic_req, 24'd3));
    expect_completions("after the replayed acknowledge", 2000);
    req_quiet("after the last acknowledge", 3000);
    req_check_memory();

    foreach (peer_executed[psn])
      if (peer_executed[psn] != 1) fail($sformatf("peer executed the Atomic at PSN %h %0d times", psn, peer_executed[psn]));
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_TIMEOUT] != 1) fail($sformatf("TIMEOUT %0d, expected 1", stat[`BSR_STAT_TIMEOUT]));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("the QP went to ERR");
  endtask

  // A fenced WQE waits for every earlier Read and Atomic
  task automatic test_fence();
    bsr_tb_frame early;
    roce_hdr_t h;
    roce_hdr_t req;
    peer_rsp_t rsp[$];
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;

    // Fenced Send behind a Read
    void'(rd_post(`BSR_WQE_READ, 600));
    void'(rd_post(`BSR_WQE_SEND, 100, 1));
    u_dut.u_host.ring_sq(RD_QPN);
    rd_expect("Read", s, 20000, req, ok);
    rd_hold("fenced Send held while the Read is unanswered", 3000, early);
    peer_read(req, 24'd0, 24'd1, rsp);
    foreach (rsp[k]) peer_deliver(rsp[k]);
    rd_release("fenced Send", s + 24'd3, early, h, ok);
    peer_deliver(peer_ack(s + 24'd3, 24'd2));
    expect_completions("after the Read and the fenced Send", 2000);

    // Fenced Write behind an Atomic
    void'(rd_post(`BSR_WQE_FETCH_ADD, 8));
    void'(rd_post(`BSR_WQE_WRITE, 300, 1));
    u_dut.u_host.ring_sq(RD_QPN);
    rd_expect("Fetch-and-Add", s + 24'd4, 20000, req, ok);
    rd_hold("fenced Write held while the Atomic is unanswered", 3000, early);
    peer_deliver(peer_atomic(req, 24'd3));
    rd_release("fenced Write First", s + 24'd5, early, h, ok);
    rd_expect("fenced Write Last", s + 24'd6, 20000, h, ok);
    peer_deliver(peer_ack(s + 24'd6, 24'd4));
    expect_completions("after the Atomic and the fenced Write", 2000);

    // Without the fence a Send goes out ahead of the Read's responses
    void'(rd_post(`BSR_WQE_READ, 300));
    void'(rd_post(`BSR_WQE_SEND, 50));
    u_dut.u_host.ring_sq(RD_QPN);
    rd_expect("Read", s + 24'd7, 20000, req, ok);
    rd_expect("unfenced Send", s + 24'd9, 20000, h, ok);
    peer_read(req, 24'd6, 24'd6, rsp);
    foreach (rsp[k]) peer_deliver(rsp[k]);
    peer_deliver(peer_ack(s + 24'd9, 24'd6));
    expect_completions("after the unfenced pair", 2000);
    req_quiet("after the last ACK", 3000);
    req_check_memory();

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("the QP went to ERR");
  endtask

  // Reads and Atomics against an ORD limit; the peer answers only when the engine stops
  task automatic test_ord();
    int unsigned ord = 4;
    int unsigned total;
    int unsigned taken = 0;
    int unsigned answered = 0;
    bit [23:0] first_psn[$];
    roce_hdr_t pending[$];
    bit [23:0] msn = 0;
    int unsigned violations;
    void'($value$plusargs("ord=%d", ord));
    rd_setup(ord, `BSR_PMTU_256, 20, 6);
    total = 3 * ord + 4;

    // Random mix, one doorbell
    for (int unsigned k = 0; k < total; k++) begin
      int unsigned op;
      int unsigned first;
      case ($urandom % 4)
        0: op = `BSR_WQE_FETCH_ADD;
        1: op = `BSR_WQE_CMP_SWAP;
        default: op = `BSR_WQE_READ;
      endcase
      first = model.pkts.size();
      void'(rd_post(op, rand_range(0, 700)));
      first_psn.push_back(model.pkts[first].psn);
    end
    u_dut.u_host.ring_sq(RD_QPN);
    note($sformatf("%0d Reads and Atomics posted", total));

    // Take requests while they come; when the wire is quiet, answer the oldest
    while (answered < total && errors == 0) begin
      bsr_tb_frame f;
      roce_hdr_t h;
      bit ok;
      f = null;
      if (taken < total) u_link.a2b.take(f, taken == 0 ? 20000 : 4000);
      if (f != null) begin
        rd_check($sformatf("request %0d", taken), first_psn[taken], f, h, ok);
        taken++;
        pending.push_back(h);
        if (pending.size() > ord)
          fail($sformatf("%0d Reads and Atomics outstanding with ORD %0d", pending.size(), ord));
        continue;
      end
      if (pending.size() == 0) begin
        fail("engine stopped with nothing outstanding");
        break;
      end
      if (taken < total && pending.size() < ord)
        fail($sformatf("engine stopped at %0d outstanding, below ORD %0d", pending.size(), ord));
      begin
        roce_hdr_t req;
        peer_rsp_t rsp[$];
        req = pending.pop_front();
        if (req.opcode == OP_READ_REQUEST) begin
          peer_read(req, msn, msn + 24'd1, rsp);
          foreach (rsp[k]) peer_deliver(rsp[k]);
        end else begin
          peer_deliver(peer_atomic(req, msn + 24'd1));
        end
        msn++;
        answered++;
      end
    end
    expect_completions("after every answer", 2000);
    req_quiet("after the last answer", 3000);
    req_check_memory();

    violations = u_dut.u_dut.u_ord_check.violations;
    note($sformatf("ORD %0d: at most %0d outstanding on the wire, %0d checker violations", ord,
                   u_dut.u_dut.u_ord_check.most_outstanding(RD_PEER_QPN), violations));
    if (violations != 0) fail($sformatf("%0d ORD violations on the transmit stream", violations));
    if (u_dut.u_dut.u_ord_check.most_outstanding(RD_PEER_QPN) != ord)
      fail($sformatf("at most %0d outstanding, expected the engine to reach ORD %0d",
                     u_dut.u_dut.u_ord_check.most_outstanding(RD_PEER_QPN), ord));
  endtask

  // Local protection and host write errors on read placement
  task automatic test_rd_local_error();
    string kind = "lkey";
    roce_hdr_t h;
    peer_rsp_t rsp[$];
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    sq_wqe_t w;
    longint unsigned dst;
    bit [31:0] key;
    mr_t mr;
    bit [7:0] status;
    int unsigned ssn;
    bit [23:0] peer_msn = 1;
    void'($value$plusargs("case=%s", kind));
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_SEND, 100));

    // The Read, with its local buffer spoiled one way
    dst = u_dut.u_host.alloc_data(600, 0);
    w = '{default: '0};
    w.opcode = `BSR_WQE_READ;
    w.len = 600;
    w.wr_id = 64'hAD00_0000 + rd_wqes.size() + 1;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    w.laddr = u_dut.u_host.data_va(dst);
    w.lkey = mr_key;
    w.raddr = PEER_VA + 64'h300;
    w.rkey = PEER_RKEY;
    case (kind)
      "lkey": w.lkey = mr_key ^ 32'h1;
      "pd": begin
        u_dut.u_host.add_mr(2, 8'h51, 24'd2, 4'b1111, key, mr);
        void'(model.add_mr(0, 2, mr));
        w.lkey = key;
      end
      "local_write": begin
        u_dut.u_host.add_mr(3, 8'h52, 24'd1, 4'b1110, key, mr);
        void'(model.add_mr(0, 3, mr));
        w.lkey = key;
      end
      "bounds": begin
        bit [255:0] e;
        mr = '{va: w.laddr, len: 256, base: dst, pd: 24'd1, tag: 8'h53, access: 4'b1111, valid: 1};
        e = '0;
        e[`BSR_MRE_VA] = mr.va;
        e[`BSR_MRE_LEN] = mr.len;
        e[`BSR_MRE_BASE] = mr.base;
        e[`BSR_MRE_PD] = mr.pd;
        e[`BSR_MRE_TAG] = mr.tag;
        e[`BSR_MRE_ACCESS] = mr.access;
        e[`BSR_MRE_VALID] = 1'b1;
        u_dut.u_host.table_write(`BSR_TBL_MR, 4, e);
        w.lkey = model.add_mr(0, 4, mr);
      end
      "slverr": u_dut.u_host.u_mem.inject_errors(1, 1, `BSR_RESP_SLVERR, dst, dst + 600);
      default: fail($sformatf("unknown case %s", kind));
    endcase
    status = kind == "slverr" ? `BSR_ST_LOC_QP_OP_ERR : model.placement_status(0, RD_QPN, w);
    if (kind != "slverr" && status != `BSR_ST_LOC_PROT_ERR)
      fail($sformatf("the model accepts the %s case with status %0d", kind, status));
    model.watch(0, dst - 16, dst + 616);

    // Bytes the key allows may be written before the error; nothing outside them
    if (kind == "bounds" || kind == "slverr") model.mark_dont_care(0, dst, kind == "bounds" ? 256 : 600);
    u_dut.u_host.post_send(RD_QPN, w);
    model.post_send(0, RD_QPN, w);
    rd_wqes.push_back(w);
    ssn = rd_wqes.size();
    void'(rd_post(`BSR_WQE_SEND, 100));
    u_dut.u_host.ring_sq(RD_QPN);
    note($sformatf("case %s: Send, Read with a bad local buffer, Send; expected status %0d", kind, status));

    rd_expect("first Send", s, 20000, h, ok);
    peer_deliver(peer_ack(s, 24'd1));
    expect_completions("after the first Send's ACK", 2000);

    // Answer whatever the engine still sends; a failed Read need not be sent at all
    forever begin
      bsr_tb_frame f;
      bytes_t payload;
      string reason;
      u_link.a2b.take(f, 4000);
      if (f == null) break;
      if (!parse_roce(f.data, h, payload, reason)) begin
        fail($sformatf("engine frame is not RoCEv2: %s", reason));
        continue;
      end
      note($sformatf("engine sent %s", roce_summary(f.data)));
      peer_msn++;
      if (h.opcode == OP_READ_REQUEST) begin
        peer_read(h, peer_msn - 24'd1, peer_msn, rsp);
        foreach (rsp[k]) peer_deliver(rsp[k], 0);
      end else begin
        peer_deliver(peer_ack(h.psn, peer_msn), 0);
      end
    end

    // The Read fails, the Send behind it is flushed and the QP is in ERR
    model.fail_wqe(0, RD_QPN, ssn, status);
    expect_completions("after the local error", 3000);
    req_quiet("after the error", 2000);
    req_check_memory();

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_QP_ERR] != 1) fail($sformatf("QP_ERR %0d, expected 1", stat[`BSR_STAT_QP_ERR]));
    if (kind == "slverr" && stat[`BSR_STAT_DMA_ERR] != 1)
      fail($sformatf("DMA_ERR %0d, expected 1", stat[`BSR_STAT_DMA_ERR]));
  endtask
