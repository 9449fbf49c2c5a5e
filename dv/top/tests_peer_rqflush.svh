// Receive flush and responder Write faults against the scripted peer

  // Take engine frames until none comes for a while and count them and the NAKs with a syndrome
  task automatic count_naks(input string step, input bit [7:0] syndrome, input int unsigned quiet_cycles,
                            output int unsigned naks, output int unsigned frames);
    bsr_tb_frame f;
    naks = 0;
    frames = 0;
    forever begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      u_link.a2b.take(f, quiet_cycles);
      if (f == null) break;
      frames++;
      if (!parse_roce(f.data, h, payload, reason)) begin
        fail($sformatf("%s: engine frame is not RoCEv2: %s", step, reason));
        continue;
      end
      note($sformatf("%s: engine frame %s", step, roce_summary(f.data)));
      if (h.opcode == OP_ACKNOWLEDGE && h.syndrome == syndrome) naks++;
    end
    note($sformatf("%s: %0d NAKs with syndrome %02h", step, naks, syndrome));
  endtask

  // Exactly one event of a type and source on EQ 0, and nothing else but QP fatal events of the QP
  task automatic expect_one_event(input string step, input bit [7:0] want_kind, input int unsigned qpn);
    bit [7:0] kind;
    bit [23:0] source;
    int unsigned found = 0;
    while (poll_eq(EVENT_EQN, kind, source)) begin
      note($sformatf("%s: event type %0d source %0h", step, kind, source));
      if (kind == want_kind && source == qpn) found++;
      else if (kind != `BSR_EQE_QP_FATAL || source != qpn) fail($sformatf("%s: unexpected event", step));
    end
    if (found != 1) fail($sformatf("%s: %0d events of type %0d for QP %h, expected 1", step, found, want_kind, qpn));
  endtask

  // Receives posted, one consumed, then firmware moves the QP to ERR
  task automatic test_rqflush_fw_error();
    qp_cfg_t cfg;
    bit error;

    err_setup(7, 7, 4, 4, cfg);
    err_post_recvs(GBN_QPN, 5, 64'hD100);
    peer_send(GBN_QPN, cfg.rq_psn, 80);
    expect_completions("one receive", 1000);
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    note("QP moved to ERR by command");
    model_flush_rq(model, 0, GBN_QPN);
    err_completions("receive flush", 20000, 2000);
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // RQ doorbells after the move to ERR flush their WQEs after the earlier ones
  task automatic test_rqflush_post_in_error();
    qp_cfg_t cfg;
    bit error;

    err_setup(7, 7, 4, 4, cfg);
    err_post_recvs(GBN_QPN, 3, 64'hD200);
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    note("QP moved to ERR by command");
    model_flush_rq(model, 0, GBN_QPN);
    for (int k = 0; k < 3; k++) begin
      rq_wqe_t r;
      r = '{wr_id: 64'hD280 + k, laddr: u_dut.u_host.data_va(u_dut.u_host.alloc_data(64, 0)), lkey: mr_key,
            len: 64};
      u_dut.u_host.post_recv(GBN_QPN, r);
      model_post_recv_in_error(model, 0, GBN_QPN, r);
      u_dut.u_host.ring_rq(GBN_QPN);
      repeat (50) @(posedge clk);
    end
    err_completions("flush, then WQEs posted in ERR", 20000, 2000);
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // A Send cut off after its first packet: its WQE is flushed once, ahead of the later ones
  task automatic test_rqflush_mid_send();
    qp_cfg_t cfg;
    bit error;
    roce_hdr_t h;

    err_setup(7, 7, 4, 4, cfg);
    err_post_recvs(GBN_QPN, 3, 64'hD300);
    h = peer_header(GBN_QPN, OP_SEND_FIRST, cfg.rq_psn);
    u_link.b2a.inject(build_roce(h, random_bytes(256)));
    repeat (2000) @(posedge clk);
    poll(RECV_CQN);
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    note("QP moved to ERR by command with a Send in progress");
    model_flush_rq(model, 0, GBN_QPN);
    err_completions("receive flush with a message in progress", 20000, 2000);
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // A QP on an SRQ with a Send in progress: one flush CQE for its SRQ WQE, then the event
  task automatic test_rqflush_srq_event();
    localparam int unsigned SRQN = 5;
    qp_cfg_t cfg;
    bit error;
    roce_hdr_t h;
    cqe_t c;
    int unsigned n;

    setup();
    add_eq(EVENT_EQN, 4);
    u_dut.u_host.add_srq(SRQN, 4, 24'd1);
    for (int k = 0; k < 4; k++) begin
      rq_wqe_t r;
      r = '{wr_id: 64'hD400 + k, laddr: u_dut.u_host.data_va(u_dut.u_host.alloc_data(1024, 0)), lkey: mr_key,
            len: 1024};
      u_dut.u_host.post_srq(SRQN, r);
      model.post_srq(0, SRQN, r);
    end
    u_dut.u_host.ring_srq(SRQN);
    cfg = peer_cfg(GBN_QPN, GBN_PEER_QPN);
    cfg.srq = 1;
    cfg.srqn = SRQN;
    cfg.pmtu_code = `BSR_PMTU_256;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    h = peer_header(GBN_QPN, OP_SEND_FIRST, cfg.rq_psn);
    u_link.b2a.inject(build_roce(h, random_bytes(256)));
    repeat (2000) @(posedge clk);
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_ERROR, 0, error);
    note("QP on the SRQ moved to ERR by command with a Send in progress");
    // The model binds each SRQ completion to a finished Send, so this flush CQE is checked here.
    repeat (4000) @(posedge clk);
    n = 0;
    while (u_dut.u_host.poll_cq(RECV_CQN, c)) begin
      note($sformatf("receive CQE wr_id %h index %0d status %0d opcode %0d length %0d", c.wr_id, c.wqe_idx,
                     c.status, c.opcode, c.byte_len));
      if (c.wr_id != 64'hD400 || c.wqe_idx != 0 || c.status != `BSR_ST_WR_FLUSH_ERR ||
          c.opcode != `BSR_CQE_OP_RECV || c.byte_len != 0 || c.qpn != GBN_QPN)
        fail("receive CQE is not the flush of the SRQ WQE in progress");
      n++;
    end
    if (n != 0) u_dut.u_host.ring_cq(RECV_CQN);
    if (n != 1) fail($sformatf("%0d receive CQEs, expected the one flush CQE", n));
    poll(SEND_CQN);
    expect_one_event("SRQ last WQE", `BSR_EQE_SRQ_LAST_WQE, GBN_QPN);
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask

  // A Write without immediate whose placement write fails, or whose length is wrong
  task automatic test_resp_write_fault(input string kind);
    qp_cfg_t cfg;
    roce_hdr_t h;
    longint unsigned addr;
    int unsigned naks;
    int unsigned frames;
    int unsigned length;
    bit [7:0] syndrome;
    stat_vec_t stat;

    err_setup(7, 7, 4, 4, cfg);
    length = 200;
    addr = u_dut.u_host.alloc_data(256, 0);
    h = peer_header(GBN_QPN, OP_WRITE_ONLY, cfg.rq_psn);
    h.ackreq = 1;
    h.va = u_dut.u_host.data_va(addr);
    h.rkey = mr_key;
    h.dmalen = length;
    if (kind == "slverr") begin
      u_dut.u_host.u_mem.add_error_range(1, addr, addr + 256, `BSR_RESP_SLVERR);
      syndrome = 8'h63;
    end else begin
      h.dmalen = length + 64;
      syndrome = 8'h61;
    end
    u_link.b2a.inject(build_roce(h, random_bytes(length)));
    count_naks("Write fault", syndrome, 4000, naks, frames);
    if (naks != 1 || frames != 1)
      fail($sformatf("%0d frames and %0d NAKs with syndrome %02h, expected one NAK", frames, naks, syndrome));

    // The QP in ERR answers nothing more
    h.psn = cfg.rq_psn + 24'd1;
    h.dmalen = 64;
    if (kind == "slverr") h.va = u_dut.u_host.data_va(u_dut.u_host.alloc_data(64, 0));
    u_link.b2a.inject(build_roce(h, random_bytes(64)));
    count_naks("Write after the fault", syndrome, 3000, naks, frames);
    if (frames != 0) fail("the QP answered a Write after its fault");
    poll(SEND_CQN);
    poll(RECV_CQN);
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_QP_ERR] != 1) fail($sformatf("QP_ERR %0d, expected 1", stat[`BSR_STAT_QP_ERR]));
    expect_one_event("QP fatal", `BSR_EQE_QP_FATAL, GBN_QPN);
  endtask
