  // UDP source port derived from the entropy seed

  localparam bit [15:0] ENTROPY_SEED_VALUE = 16'h5A3C;
  localparam int unsigned KEPT_QPN = 16'h0061;
  localparam int unsigned KEPT_PEER_QPN = 16'h00A1;
  localparam bit [15:0] KEPT_SPORT = 16'hD321;

  // CRC-16/CCITT-FALSE, one byte at a time
  function automatic bit [15:0] ccitt_crc(bytes_t data);
    bit [15:0] crc = 16'hFFFF;
    foreach (data[i]) begin
      crc ^= {data[i], 8'h00};
      repeat (8) crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return crc;
  endfunction

  // Port that the specification derives for a context with UDP_SPORT zero
  function automatic bit [15:0] entropy_port(bit [15:0] seed, bit [23:0] local_qpn, bit [23:0] remote_qpn);
    bytes_t data;
    data = '{seed[15:8], seed[7:0], local_qpn[23:16], local_qpn[15:8], local_qpn[7:0], remote_qpn[23:16],
             remote_qpn[15:8], remote_qpn[7:0]};
    return 16'hC000 | (ccitt_crc(data) & 16'h3FFF);
  endfunction

  // Take the engine's next request and check it and its source port
  task automatic entropy_expect(input string what, input bit [23:0] psn, input bit [15:0] sport);
    bsr_tb_frame f;
    roce_hdr_t h;
    bytes_t payload;
    string reason;
    int k;
    k = gbn_index(psn);
    u_link.a2b.take(f, 20000);
    if (f == null || k < 0) begin
      fail($sformatf("%s: no request at PSN %h", what, psn));
      return;
    end
    check_request(f, model.pkts[k], gbn_payload[k]);
    void'(parse_roce(f.data, h, payload, reason));
    if (h.udp_sport != sport) fail($sformatf("%s: PSN %h from port %0d, expected %0d", what, psn, h.udp_sport, sport));
    else note($sformatf("%s: %s from port %0d", what, roce_summary(f.data), h.udp_sport));
  endtask

  // Collect the engine's answers to the peer's Sends: ACKs and CNPs, each from its QP's port
  task automatic entropy_answers(input string what, input bit [23:0] peer_qpn, input bit [15:0] sport,
                                 output int unsigned acks, output int unsigned cnps);
    bsr_tb_frame f;
    acks = 0;
    cnps = 0;
    forever begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      u_link.a2b.take(f, 3000);
      if (f == null) break;
      if (!parse_roce(f.data, h, payload, reason)) begin
        fail($sformatf("%s: engine frame is not RoCEv2: %s", what, reason));
        continue;
      end
      if (h.opcode == 8'h81) cnps++;
      else if (h.opcode == OP_ACKNOWLEDGE) acks++;
      else fail($sformatf("%s: engine sent %s", what, roce_summary(f.data)));
      if (h.dqpn != peer_qpn || h.udp_sport != sport)
        fail($sformatf("%s: %s to QP %h from port %0d, expected QP %h port %0d", what, roce_summary(f.data),
                       h.dqpn, h.udp_sport, peer_qpn, sport));
    end
    note($sformatf("%s: %0d ACKs and %0d CNPs from port %0d", what, acks, cnps, sport));
  endtask

  task automatic test_entropy();
    qp_cfg_t cfg;
    qp_cfg_t kept;
    cc_param_t p;
    bit [15:0] want;
    bit [23:0] s;
    int unsigned acks;
    int unsigned cnps;
    int rc;
    string check;

    // Check the hash against the CRC's published check value
    if (ccitt_crc('{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39}) != 16'h29B1)
      fail("CRC-16/CCITT-FALSE of \"123456789\" is not 29B1");

    setup();
    u_dut.u_host.reg_write(`BSR_REG_ENTROPY_SEED, ENTROPY_SEED_VALUE);
    p = '{default: 0};
    p.np_en = 1;
    p.line_rate = 24'h64_0000;
    for (int k = 0; k < `BSR_CC_PARAMS; k++) u_dut.u_host.reg_write(`BSR_REG_CC_BASE + 4 * k, cc_param_word(p, k));

    // One QP with a derived port and one with its own
    cfg = peer_cfg(GBN_QPN, GBN_PEER_QPN);
    cfg.udp_sport = 16'd0;
    cfg.pmtu_code = `BSR_PMTU_256;
    cfg.sq_psn = 24'hFFFFFE;
    cfg.rq_log = 6;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);
    kept = peer_cfg(KEPT_QPN, KEPT_PEER_QPN);
    kept.udp_sport = KEPT_SPORT;
    kept.rq_log = 6;
    u_dut.u_host.create_qp(kept);
    model.add_qp(0, kept);
    want = entropy_port(ENTROPY_SEED_VALUE, GBN_QPN, GBN_PEER_QPN);
    note($sformatf("seed %h, QP %h to %h: port %0d expected", ENTROPY_SEED_VALUE, GBN_QPN, GBN_PEER_QPN, want));

    // Requests and their retransmission after a NAK-sequence
    s = cfg.sq_psn;
    gbn_post(`BSR_WQE_SEND, 700, 64'hE001);
    u_dut.u_host.ring_sq(GBN_QPN);
    for (int k = 0; k < 3; k++) entropy_expect("first pass", s + k, want);
    gbn_respond("NAK-sequence", 8'h60, s + 24'd1, 0);
    for (int k = 1; k < 3; k++) entropy_expect("resend", s + k, want);
    gbn_respond("ACK", 8'h00, s + 24'd2, 1);
    gbn_completions("after the ACK", 20000, 500);

    // Responses and CNPs of both QPs
    err_post_recvs(GBN_QPN, 4, 64'hE100);
    err_post_recvs(KEPT_QPN, 4, 64'hE200);
    peer_send(GBN_QPN, cfg.rq_psn, 32, 1);
    entropy_answers("derived port", GBN_PEER_QPN, want, acks, cnps);
    if (acks != 1 || cnps != 1) fail($sformatf("%0d ACKs and %0d CNPs, expected one each", acks, cnps));
    peer_send(KEPT_QPN, kept.rq_psn, 32, 1);
    entropy_answers("context port", KEPT_PEER_QPN, KEPT_SPORT, acks, cnps);
    if (acks != 1 || cnps != 1) fail($sformatf("%0d ACKs and %0d CNPs, expected one each", acks, cnps));
    expect_completions("receives", 2000);
    check_stat("RX_CE", `BSR_STAT_RX_CE, 2);
    check_stat("CNP_TX", `BSR_STAT_CNP_TX, 2);

    // Decode the capture with tshark and check the port of every frame from the engine
    pcap_sink.close();
    check = $sformatf("python3 dv/tb/pcap_check.py %s --check-icrc --expect-frames %0d --sport %0d:%0d --sport %0d:%0d",
                      pcap_file, pcap_sink.count, GBN_PEER_QPN, want, KEPT_PEER_QPN, KEPT_SPORT);
    note($sformatf("checking %0d captured frames with tshark", pcap_sink.count));
    rc = $system(check);
    if (rc != 0) fail($sformatf("pcap_check.py exited %0d", rc));
  endtask
