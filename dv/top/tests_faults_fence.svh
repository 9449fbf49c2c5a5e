// ACK fences of many QPs under slow write responses

  localparam int unsigned FENCE_QPN_BASE = 16'h2000;

  longint unsigned fence_buffer[];
  bit [63:0]       fence_va[];
  bit [23:0]       fence_due[];
  longint unsigned fence_acked_at[];
  bit              fence_watch;
  longint unsigned fence_arrivals[$];

  // Cycle of the last beat of each frame the engine takes
  always @(posedge clk)
    if (fence_watch && u_dut.rx_tvalid && u_dut.rx_tready && u_dut.rx_tlast) fence_arrivals.push_back(cycle);

  // Open a QP that answers the peer. Its response ring is not zeroed, because
  // no Write uses it and unwritten host memory reads as zero.
  task automatic fence_open_qp(input int unsigned q);
    qp_cfg_t cfg;
    cfg = peer_cfg(FENCE_QPN_BASE + q, RD_PEER_QPN_BASE + FENCE_QPN_BASE + q);
    cfg.pmtu_code = `BSR_PMTU_256;
    cfg.sq_psn = $urandom;
    cfg.rq_psn = $urandom;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    rd_engine_qpn[cfg.remote_qpn] = cfg.qpn;
    rd_next_psn[cfg.qpn] = cfg.rq_psn;
  endtask

  // Write Only from the peer, with or without AckReq
  function automatic void fence_write(int unsigned q, int unsigned offset, int unsigned length, bit ackreq);
    roce_hdr_t h;
    bytes_t payload;
    int unsigned qpn;
    qpn = FENCE_QPN_BASE + q;
    payload = random_bytes(length);
    h = peer_header(qpn, OP_WRITE_ONLY, rd_next_psn[qpn]);
    h.ackreq = ackreq;
    h.va = fence_va[q] + offset;
    h.rkey = mr_key;
    h.dmalen = length;
    model.peer_write_only(0, qpn, h.psn, h.va, mr_key, payload);
    if (length != 0) begin
      rd_watch_addr.push_back(fence_buffer[q] + offset);
      rd_watch_len.push_back(length);
    end
    if (ackreq) fence_due[q] = h.psn;
    rd_next_psn[qpn] = h.psn + 1;
    u_link.b2a.inject(build_roce(h, payload));
  endfunction

  // Bytes of one QP's buffer that differ from the model
  function automatic int unsigned fence_bad_bytes(int unsigned q);
    int unsigned bad = 0;
    for (longint unsigned a = fence_buffer[q]; a < fence_buffer[q] + 8; a++) begin
      byte unsigned want;
      if (model.expected_byte(0, a, want) && u_dut.u_host.u_mem.read_byte(a) != want) bad++;
    end
    return bad;
  endfunction

  // Take the engine's frames until each QP has an ACK at or past its due PSN.
  // Frame first + q of the phase is the AckReq Write of QP q, and its ACK must
  // leave within bound cycles of that frame's last beat.
  task automatic fence_acks(input string step, input int unsigned nqp, input int unsigned first,
                            input longint unsigned bound);
    int unsigned open;
    int unsigned late;
    int unsigned missing;
    longint unsigned most;
    int unsigned most_q;
    int first_missing;
    int last_missing;
    open = nqp;
    late = 0;
    most = 0;
    most_q = 0;
    foreach (fence_acked_at[q]) fence_acked_at[q] = 0;
    while (open != 0 && errors < 20) begin
      bsr_tb_frame f;
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      int q;
      if (u_link.a2b.held.size() == 0) begin
        @(posedge clk);
        if (fence_arrivals.size() >= first + nqp && cycle > fence_arrivals[first + nqp - 1] + bound) break;
        continue;
      end
      u_link.a2b.take(f, 1);
      rd_check_frame(f);
      if (!parse_roce(f.data, h, payload, reason) || h.opcode != OP_ACKNOWLEDGE || h.syndrome[7:5] != `BSR_SYN_ACK)
        continue;
      q = int'(h.dqpn) - int'(RD_PEER_QPN_BASE + FENCE_QPN_BASE);
      if (q < 0 || q >= nqp || fence_acked_at[q] != 0 || !psn_le(fence_due[q], h.psn)) continue;

      // The ACK covers the AckReq Write, so both Writes of the QP must be in host memory
      fence_acked_at[q] = cycle;
      open--;
      if (fence_bad_bytes(q) != 0)
        fail($sformatf("%s: QP %h ACK at PSN %h leaves before its Writes are in host memory", step,
                       FENCE_QPN_BASE + q, h.psn));
      if (first + q >= fence_arrivals.size()) begin
        fail($sformatf("%s: QP %h ACK at PSN %h leaves before its AckReq Write is taken", step, FENCE_QPN_BASE + q,
                       h.psn));
        continue;
      end
      if (cycle - fence_arrivals[first + q] > most) begin
        most = cycle - fence_arrivals[first + q];
        most_q = q;
      end
      if (cycle - fence_arrivals[first + q] > bound) begin
        if (late < 4)
          fail($sformatf("%s: QP %h ACK at PSN %h leaves %0d cycles after its AckReq Write, beyond %0d", step,
                         FENCE_QPN_BASE + q, h.psn, cycle - fence_arrivals[first + q], bound));
        late++;
      end
    end

    // QPs left without an ACK
    missing = 0;
    first_missing = -1;
    last_missing = -1;
    foreach (fence_acked_at[q]) begin
      if (fence_acked_at[q] != 0) continue;
      if (first_missing < 0) first_missing = q;
      last_missing = q;
      if (missing < 4)
        fail($sformatf("%s: QP %h has no ACK covering PSN %h within %0d cycles of its AckReq Write, taken at cycle %0d",
                       step, FENCE_QPN_BASE + q, fence_due[q], bound,
                       first + q < fence_arrivals.size() ? fence_arrivals[first + q] : 0));
      missing++;
    end
    note($sformatf("%s: %0d of %0d QPs acknowledged, %0d late, %0d missing, the slowest QP %h after %0d cycles",
                   step, nqp - open, nqp, late, missing, FENCE_QPN_BASE + most_q, most));
    if (missing != 0)
      note($sformatf("%s: QPs without an ACK lie from %h to %h", step, FENCE_QPN_BASE + first_missing,
                     FENCE_QPN_BASE + last_missing));
  endtask

  // INVALIDATE one QP, then compare its written-back expected PSN
  task automatic fence_invalidate(input int unsigned q, input int unsigned limit, output bit done);
    bit [31:0] status;
    flt_command(FENCE_QPN_BASE + q, `BSR_CMD_INVALIDATE, 0, limit, status);
    done = status == 32'h2;
    if (!done)
      fail($sformatf("QP %h: CMD_STATUS %h %0d cycles after INVALIDATE, expected done", FENCE_QPN_BASE + q, status,
                     limit));
  endtask

  // Writes without AckReq to every QP, then zero-length Writes with AckReq to every QP, back to back
  task automatic test_fault_fence_many(input int unsigned nqp, input int unsigned b_latency);
    longint unsigned bound;
    int unsigned limit;
    int unsigned picks[$];
    int unsigned bad;
    int unsigned checked;
    stat_vec_t at_start;
    stat_vec_t stat;
    bit done;
    int unsigned gbps;

    void'($value$plusargs("fence_qps=%d", nqp));
    void'($value$plusargs("fence_b_latency=%d", b_latency));
    setup();
    fence_buffer = new[nqp];
    fence_va = new[nqp];
    fence_due = new[nqp];
    fence_acked_at = new[nqp];
    for (int q = 0; q < nqp; q++) begin
      fence_open_qp(q);
      fence_buffer[q] = u_dut.u_host.alloc_data(8, 0);
      fence_va[q] = u_dut.u_host.data_va(fence_buffer[q]);
    end
    note($sformatf("%0d QPs from %h to %h, PMTU 256, ACK_COALESCE %0d", nqp, FENCE_QPN_BASE,
                   FENCE_QPN_BASE + nqp - 1, `BSR_ACK_COALESCE_RESET));

    // Warm up each QP with an acknowledged 4-byte Write, spaced so that the fills do not pile up
    fence_arrivals.delete();
    fence_watch = 1;
    for (int q = 0; q < nqp; q++) begin
      fence_write(q, 0, 4, 1);
      repeat (32) @(posedge clk);
    end
    // Frames are taken only after the last warm-up Write, so the warm-up bound covers the spacing
    fence_acks("warm-up", nqp, 0, 32 * nqp + 20000);
    rd_drain("after the warm-up", 1000);
    if (errors != 0) return;

    // Slow every write response from here on
    u_dut.u_host.u_mem.set_latency(u_dut.u_host.u_mem.read_latency, b_latency);
    rd_stats(at_start);
    note($sformatf("B responses now %0d cycles after the last data beat", b_latency));

    // The burst, back to back at the 200G line rate in both builds. Frames of 78 bytes at 400 Gb/s
    // arrive one a cycle, faster than the engine takes them, and the drops and NAK-sequences would
    // change the case.
    gbps = 200;
    void'($value$plusargs("fence_gbps=%d", gbps));
    u_dut.u_mac.rate_gbps = gbps;
    fence_arrivals.delete();
    for (int q = 0; q < nqp; q++) fence_write(q, 4, 4, 0);
    for (int q = 0; q < nqp; q++) fence_write(q, 0, 0, 1);
    note($sformatf("%0d Writes of 4 bytes without AckReq, then %0d zero-length Writes with AckReq, queued", nqp,
                   nqp));

    // An ACK waits for one B response of its QP, and at most one ACK per QP is ahead of it on the
    // wire, each in 2 cycles or less. Twice the B latency leaves room for the host write issue.
    bound = 2 * longint'(b_latency) + 2 * nqp;
    fence_acks("burst", nqp, nqp, bound);
    note($sformatf("burst frames taken from cycle %0d to %0d", fence_arrivals.size() != 0 ? fence_arrivals[0] : 0,
                   fence_arrivals.size() != 0 ? fence_arrivals[$] : 0));
    fence_watch = 0;
    rd_drain("after the burst", 2000);
    rd_stats(stat);
    if (stat[`BSR_STAT_CTX_MISS] != at_start[`BSR_STAT_CTX_MISS])
      fail($sformatf("%0d context misses in the burst, so not every context stayed cached",
                     stat[`BSR_STAT_CTX_MISS] - at_start[`BSR_STAT_CTX_MISS]));
    if (stat[`BSR_STAT_RX_REQ] != 3 * nqp) fail($sformatf("RX_REQ %0d, expected %0d", stat[`BSR_STAT_RX_REQ], 3 * nqp));
    if (stat[`BSR_STAT_RX_NO_ROOM] != 0) fail("frames dropped for lack of room");
    if (stat[`BSR_STAT_RX_DROP_QP] != 0) fail("frames dropped at the QP");
    if (stat[`BSR_STAT_RX_OOS] != 0 || stat[`BSR_STAT_RX_DUP] != 0) fail("frames out of sequence or duplicate");
    if (stat[`BSR_STAT_NAK_SEQ_TX] != 0 || stat[`BSR_STAT_NAK_ERR_TX] != 0 || stat[`BSR_STAT_RNR_TX] != 0)
      fail("the engine sent NAKs");
    rd_check_memory();

    // INVALIDATE every sixteenth QP, the 404th and the last, and stop at the first that stays busy.
    // A writeback takes one B latency.
    for (int q = 0; q < nqp; q += 16) picks.push_back(q);
    if (nqp > 403) picks.push_back(403);
    picks.push_back(nqp - 1);
    limit = 2 * b_latency + 2000;
    checked = 0;
    foreach (picks[k]) begin
      fence_invalidate(picks[k], limit, done);
      if (!done) break;
      checked++;
    end
    repeat (2 * b_latency) @(posedge clk);

    // Written-back expected PSNs
    bad = 0;
    for (int k = 0; k < checked; k++) begin
      bit [23:0] epsn;
      longint unsigned ctx;
      ctx = u_dut.u_host.CTX_BASE + longint'(FENCE_QPN_BASE + picks[k]) * `BSR_CTX_BYTES + `BSR_CTX_RX_EPSN;
      for (int i = 0; i < 3; i++) epsn[8 * i +: 8] = u_dut.u_host.u_mem.read_byte(ctx + i);
      if (epsn != fence_due[picks[k]] + 24'd1) begin
        if (bad < 4)
          fail($sformatf("QP %h: written-back expected PSN %h, expected %h", FENCE_QPN_BASE + picks[k], epsn,
                         fence_due[picks[k]] + 24'd1));
        bad++;
      end
    end
    note($sformatf("%0d of %0d QPs invalidated, %0d written-back expected PSNs differ", checked, picks.size(), bad));
    rd_quiet("after the INVALIDATEs", 1000);
  endtask
