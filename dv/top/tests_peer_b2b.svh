// Responses of one QP arriving back to back at the requester

  // Receive frames seen by the engine: first and last beat cycles
  longint unsigned b2b_first_beat[$];
  longint unsigned b2b_last_beat[$];
  bit              b2b_in_frame;

  always @(posedge clk) begin
    if (rst) begin
      b2b_in_frame = 0;
    end else if (u_dut.rx_tvalid && u_dut.rx_tready) begin
      if (!b2b_in_frame) b2b_first_beat.push_back(cycle);
      if (u_dut.rx_tlast) b2b_last_beat.push_back(cycle);
      b2b_in_frame = !u_dut.rx_tlast;
    end
  end

  // An ACK, NAK-sequence or RNR NAK from the peer
  function automatic peer_rsp_t b2b_aeth(bit [7:0] syndrome, bit [23:0] psn, bit [23:0] msn);
    peer_rsp_t r;
    roce_hdr_t h;
    bytes_t none;
    r = peer_ack(psn, msn);
    h = peer_header(RD_QPN, OP_ACKNOWLEDGE, psn);
    h.syndrome = syndrome;
    h.msn = msn;
    r.frame = build_roce(h, none);
    return r;
  endfunction

  // Hand the frames to the MAC together so that no idle cycle separates them
  task automatic b2b_train(input string what, input peer_rsp_t frames[$], input bit [7:0] syndromes[$]);
    int unsigned first;
    first = b2b_first_beat.size();
    u_dut.u_mac.back_to_back = 1;
    foreach (frames[k]) begin
      u_link.b2a.inject(frames[k].frame);
      note($sformatf("%s: peer sends %s", what, roce_summary(frames[k].frame)));
      if (frames[k].opcode == OP_ACKNOWLEDGE && syndromes[k][7:5] != 3'b000)
        void'(model.acknowledge(0, RD_QPN, frames[k].psn - 24'd1, frames[k].msn));
      else if (frames[k].opcode == OP_ACKNOWLEDGE)
        void'(model.acknowledge(0, RD_QPN, frames[k].psn, frames[k].msn));
      else
        model.read_response(0, RD_QPN, frames[k].opcode, frames[k].psn, frames[k].msn, frames[k].data);
    end
    u_dut.u_mac.wait_rx_idle();
    u_dut.u_mac.back_to_back = 0;
    repeat (2) @(posedge clk);

    // Check the spacing on the port itself
    if (b2b_last_beat.size() < first + frames.size()) begin
      fail($sformatf("%s: %0d of %0d frames reached the receive port", what, b2b_last_beat.size() - first,
                     frames.size()));
      return;
    end
    for (int k = first + 1; k < first + frames.size(); k++) begin
      if (b2b_first_beat[k] != b2b_last_beat[k - 1] + 1)
        fail($sformatf("%s: frame %0d starts %0d cycles after the one before ends", what, k - first,
                       b2b_first_beat[k] - b2b_last_beat[k - 1]));
    end
    note($sformatf("%s: %0d frames in cycles %0d to %0d", what, frames.size(), b2b_first_beat[first],
                   b2b_last_beat[first + frames.size() - 1]));
  endtask

  // Counters that every case checks
  task automatic b2b_counters(input int unsigned nak_rx, input int unsigned rnr_rx, input int retransmit);
    stat_vec_t stat;
    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_NAK_RX] != nak_rx) fail($sformatf("NAK_RX %0d, expected %0d", stat[`BSR_STAT_NAK_RX], nak_rx));
    if (stat[`BSR_STAT_RNR_RX] != rnr_rx) fail($sformatf("RNR_RX %0d, expected %0d", stat[`BSR_STAT_RNR_RX], rnr_rx));
    if (retransmit >= 0 && stat[`BSR_STAT_RETRANSMIT] != retransmit)
      fail($sformatf("RETRANSMIT %0d, expected %0d", stat[`BSR_STAT_RETRANSMIT], retransmit));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("the QP went to ERR");
    if (stat[`BSR_STAT_RX_NO_ROOM] != 0) fail("responses dropped for lack of room");
  endtask

  // ACK of a Send, then a NAK-sequence inside the next Send
  task automatic test_req_b2b_ack_nak();
    roce_hdr_t h;
    bit ok;
    bit [23:0] s;
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_SEND, 600));
    void'(rd_post(`BSR_WQE_WRITE, 400));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Send at PSN +0, Send of 3 packets at +1, Write of 2 at +4");
    for (int k = 0; k < 6; k++) rd_expect("first pass", s + k, 20000, h, ok);
    expect_completions("before any response", 1000);

    // Rewind to the second packet of the second Send
    b2b_train("ACK then NAK-sequence", '{peer_ack(s, 24'd1), b2b_aeth(8'h60, s + 24'd2, 24'd1)}, '{8'h00, 8'h60});
    for (int k = 2; k < 6; k++) rd_expect("resend", s + k, 20000, h, ok);
    expect_completions("after the ACK and the NAK, SSN 1", 1000);

    peer_deliver(peer_ack(s + 24'd5, 24'd3));
    expect_completions("after the last ACK", 2000);
    req_quiet("after the last ACK", 3000);
    b2b_counters(1, 0, 1);
  endtask

  // Two pairs of ACKs, each pair with a rising MSN
  task automatic test_req_b2b_two_acks();
    roce_hdr_t h;
    bit ok;
    bit [23:0] s;
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_SEND, 300));
    void'(rd_post(`BSR_WQE_SEND_IMM, 50));
    void'(rd_post(`BSR_WQE_WRITE, 256));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Send at PSN +0, Send of 2 packets at +1, Send with Immediate at +3, Write at +4");
    for (int k = 0; k < 5; k++) rd_expect("first pass", s + k, 20000, h, ok);

    b2b_train("ACKs of SSN 1 and 2", '{peer_ack(s, 24'd1), peer_ack(s + 24'd2, 24'd2)}, '{8'h00, 8'h00});
    expect_completions("after the first pair", 1000);
    b2b_train("ACKs of SSN 3 and 4", '{peer_ack(s + 24'd3, 24'd3), peer_ack(s + 24'd4, 24'd4)}, '{8'h00, 8'h00});
    expect_completions("after the second pair", 2000);
    req_quiet("after the last ACK", 3000);
    b2b_counters(0, 0, 0);
  endtask

  // The last response of a Read, then the ACK of the Send behind it
  task automatic test_req_b2b_read_last_ack();
    roce_hdr_t h;
    roce_hdr_t read_req;
    peer_rsp_t rsp[$];
    bit ok;
    bit [23:0] s;
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_READ, 600));
    void'(rd_post(`BSR_WQE_SEND, 100));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Read of 3 responses at PSN +0, Send at +3");
    rd_expect("Read", s, 20000, read_req, ok);
    rd_expect("Send", s + 24'd3, 20000, h, ok);

    peer_read(read_req, 24'd1, 24'd1, rsp);
    peer_deliver(rsp[0]);
    peer_deliver(rsp[1]);
    repeat (200) @(posedge clk);
    b2b_train("Read Response Last then ACK", '{rsp[2], peer_ack(s + 24'd3, 24'd2)}, '{8'h00, 8'h00});
    expect_completions("after the last response and the ACK", 2000);

    // The same with a one-packet Read
    void'(rd_post(`BSR_WQE_READ, 200));
    void'(rd_post(`BSR_WQE_SEND, 64));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Read of one response at PSN +4, Send at +5");
    rd_expect("Read", s + 24'd4, 20000, read_req, ok);
    rd_expect("Send", s + 24'd5, 20000, h, ok);
    peer_read(read_req, 24'd3, 24'd3, rsp);
    b2b_train("Read Response Only then ACK", '{rsp[0], peer_ack(s + 24'd5, 24'd4)}, '{8'h00, 8'h00});
    expect_completions("after the response and the ACK", 2000);
    req_quiet("after the last ACK", 3000);
    req_check_memory();
    b2b_counters(0, 0, 0);
  endtask

  // ACK of a Send, then a coalesced ACK past a Read whose responses never came
  task automatic test_req_b2b_ack_skip_read();
    roce_hdr_t h;
    roce_hdr_t read_req;
    peer_rsp_t rsp[$];
    peer_rsp_t train[$];
    bit [7:0] syndromes[$];
    bit ok;
    bit [23:0] s;
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_READ, 600));
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_WRITE, 300));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Sends at PSN +0 and +1, Read of 3 responses at +2, Send at +5, Write at +6 and +7");
    rd_expect("Send", s, 20000, h, ok);
    rd_expect("Send", s + 24'd1, 20000, h, ok);
    rd_expect("Read", s + 24'd2, 20000, read_req, ok);
    for (int k = 5; k < 8; k++) rd_expect("first pass", s + k, 20000, h, ok);

    // The implied NAK retires SSN 2 and restarts at the Read
    b2b_train("ACK then coalesced ACK past the Read", '{peer_ack(s, 24'd1), peer_ack(s + 24'd7, 24'd5)},
              '{8'h00, 8'h00});
    expect_completions("after the two ACKs, SSN 1 and 2", 1000);
    rd_expect("Read asked again", s + 24'd2, 20000, read_req, ok);
    for (int k = 5; k < 8; k++) rd_expect("resend", s + k, 20000, h, ok);

    // Every response and the final ACK back to back
    peer_read(read_req, 24'd5, 24'd5, rsp);
    train = rsp;
    train.push_back(peer_ack(s + 24'd7, 24'd5));
    foreach (train[k]) syndromes.push_back(8'h00);
    b2b_train("Read responses then ACK", train, syndromes);
    expect_completions("after the responses and the ACK", 2000);
    req_quiet("after the last ACK", 3000);
    req_check_memory();
    b2b_counters(0, 0, 1);
  endtask

  // An RNR NAK followed by an older ACK, then an ACK followed by an RNR NAK
  task automatic test_req_b2b_rnr_ack();
    roce_hdr_t h;
    bit ok;
    bit [23:0] s;
    longint unsigned sent_at;
    longint unsigned low;
    longint unsigned high;
    rd_setup(16, `BSR_PMTU_256, 20);
    s = rd_cfg.sq_psn;
    void'(rd_post(`BSR_WQE_SEND, 100));
    void'(rd_post(`BSR_WQE_SEND, 200));
    void'(rd_post(`BSR_WQE_SEND, 64));
    u_dut.u_host.ring_sq(RD_QPN);
    note("Sends at PSN +0, +1 and +2");
    for (int k = 0; k < 3; k++) rd_expect("first pass", s + k, 20000, h, ok);

    // Allow the 10 us of timer code 1, rounded up to ticks, two more ticks and a payload read
    low = longint'(rnr_delay_us(1) * 480.0);
    high = longint'(($ceil(rnr_delay_us(1) / 1.024) + 2.0) * TICK_CYCLES) + 2000;

    // The ACK below the RNR NAK's PSN must be dropped without effect
    b2b_train("RNR NAK then older ACK", '{b2b_aeth(8'h21, s + 24'd1, 24'd1), peer_ack(s, 24'd1)}, '{8'h21, 8'h00});
    sent_at = cycle;
    expect_completions("after the RNR NAK, SSN 1", 0);
    rd_expect("resend after the RNR wait", s + 24'd1, 40000, h, ok);
    note($sformatf("resent %0d cycles after the RNR NAK, allowed %0d to %0d", cycle - sent_at, low, high));
    if (ok && (cycle - sent_at < low || cycle - sent_at > high)) fail("resend outside the RNR wait");
    rd_expect("resend", s + 24'd2, 20000, h, ok);

    // Send the usual order next, the ACK of SSN 2 and an RNR NAK at SSN 3
    b2b_train("ACK then RNR NAK", '{peer_ack(s + 24'd1, 24'd2), b2b_aeth(8'h21, s + 24'd2, 24'd2)}, '{8'h00, 8'h21});
    sent_at = cycle;
    expect_completions("after the ACK and the RNR NAK, SSN 2", 0);
    rd_expect("resend after the second RNR wait", s + 24'd2, 40000, h, ok);
    note($sformatf("resent %0d cycles after the RNR NAK, allowed %0d to %0d", cycle - sent_at, low, high));
    if (ok && (cycle - sent_at < low || cycle - sent_at > high)) fail("resend outside the RNR wait");
    peer_deliver(peer_ack(s + 24'd2, 24'd3));
    expect_completions("after the last ACK", 2000);
    req_quiet("after the last ACK", 3000);
    b2b_counters(0, 2, -1);
  endtask
