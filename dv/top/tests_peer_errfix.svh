// QP drain on a move to RESET against the scripted peer

  // MODIFY to RESET from RTS flushes both queues as ERROR does
  task automatic test_errfix_reset_drain();
    qp_cfg_t cfg;
    bit [23:0] psns[$];
    bit error;
    stat_vec_t stat;

    err_setup(7, 7, 4, 2, cfg);
    err_post_recvs(GBN_QPN, 4, 64'hF100);
    peer_send(GBN_QPN, cfg.rq_psn, 100);
    expect_completions("one receive", 1000);
    for (int k = 0; k < 6; k++) gbn_post(`BSR_WQE_SEND, 32 + k, 64'hF001 + k);
    u_dut.u_host.ring_sq(GBN_QPN);
    take_requests("first pass, two records allowed", 20000, 3000, psns);
    if (psns.size() != 2) fail($sformatf("%0d requests sent with REC_CAP 2:%s", psns.size(), psn_list(psns)));

    // Two records in flight, four WQEs unsent, three receive WQEs posted
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_MODIFY, `BSR_QPS_RESET, error);
    if (error) fail("MODIFY to RESET completed with error");
    note("QP moved to RESET by command");
    model.fail_wqe(0, GBN_QPN, 1, `BSR_ST_WR_FLUSH_ERR);
    model_flush_rq(model, 0, GBN_QPN);
    err_completions("send and receive flush in RESET", 40000, 2000);

    // Drop a request for the QP in RESET without an answer
    begin
      roce_hdr_t h;
      bytes_t data;
      h = peer_header(GBN_QPN, OP_SEND_ONLY, cfg.rq_psn + 24'd1);
      h.ackreq = 1;
      data = random_bytes(20);
      u_link.b2a.inject(build_roce(h, data));
    end
    gbn_quiet("after a request in RESET", 3000);

    // Take the QP out of the cache with nothing of it left
    u_dut.u_host.command(GBN_QPN, `BSR_CMD_INVALIDATE, 0, error);
    if (error) fail("INVALIDATE completed with error");
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_RX_DROP_QP] != 1) fail($sformatf("RX_DROP_QP %0d, expected 1", stat[`BSR_STAT_RX_DROP_QP]));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail($sformatf("QP_ERR %0d, expected 0", stat[`BSR_STAT_QP_ERR]));
    note(u_dut.u_dut.u_cqe_order.summary());
  endtask
