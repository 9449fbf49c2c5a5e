// Reference model self-test

`timescale 1ns/1ps
`include "bsr_defs.vh"

module tb_rc_model_selftest;
  import bsr_tb_pkg::bytes_t;
  import bsr_rc_model_pkg::*;

  int unsigned errors;
  bsr_rc_model model;

  localparam longint unsigned VA = 64'h7F00_0000_0000;
  localparam longint unsigned BASE = 64'h4000_0000;

  function automatic void check(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("model self-test: %s", what);
    end
  endfunction

  function automatic qp_cfg_t cfg(int unsigned qpn, int unsigned remote, int unsigned pmtu,
                                  bit [23:0] sq_psn, bit [23:0] rq_psn);
    qp_cfg_t c;
    c = '{default: '0};
    c.qpn = qpn;
    c.remote_qpn = remote;
    c.pmtu_code = pmtu;
    c.pd = 1;
    c.sq_log = 6;
    c.rq_log = 6;
    c.sq_psn = sq_psn;
    c.rq_psn = rq_psn;
    return c;
  endfunction

  // A model with one memory region on each side
  function automatic bsr_rc_model fresh(output bit [31:0] key);
    bsr_rc_model m;
    mr_t mr;
    m = new();
    m.name = "model under test";
    mr = '{va: VA, len: 64'h100_0000, base: BASE, pd: 1, tag: 8'h11, access: 4'hF, valid: 1};
    key = m.add_mr(0, 3, mr);
    void'(m.add_mr(1, 3, mr));
    return m;
  endfunction

  function automatic sq_wqe_t wqe(int unsigned op, int unsigned len, longint unsigned laddr,
                                  bit [31:0] key, bit [63:0] wr_id);
    sq_wqe_t w;
    w = '{default: '0};
    w.opcode = op;
    w.len = len;
    w.laddr = laddr;
    w.lkey = key;
    w.wr_id = wr_id;
    w.flags = 8'h01;
    return w;
  endfunction

  function automatic cqe_t send_cqe(int unsigned qpn, bit [63:0] wr_id, bit [7:0] op, int unsigned len,
                                    int unsigned idx);
    cqe_t c;
    c = '{default: '0};
    c.qpn = qpn;
    c.wr_id = wr_id;
    c.opcode = op;
    c.byte_len = len;
    c.wqe_idx = idx;
    return c;
  endfunction

  // Worked example of the MSN chapter
  task automatic worked_example();
    bit [31:0] key;
    sq_wqe_t w;
    bytes_t data;
    int unsigned n;
    $display("model self-test: worked example");
    model = fresh(key);
    model.add_qp(0, cfg(16'h20, 16'h30, `BSR_PMTU_256, 24'd1, 24'd0));
    model.post_send(0, 16'h20, wqe(`BSR_WQE_SEND, 64, VA, key, 1));
    model.post_send(0, 16'h20, wqe(`BSR_WQE_SEND, 64, VA + 64, key, 2));
    w = wqe(`BSR_WQE_READ, 700, VA + 4096, key, 3);
    w.raddr = 64'h5_0000;
    w.rkey = 32'h1234;
    model.post_send(0, 16'h20, w);
    model.post_send(0, 16'h20, wqe(`BSR_WQE_SEND, 64, VA + 128, key, 4));

    // Packets: PSN 1, 2, the Read at 3 and the Send at 6
    check(model.pkts.size() == 4, "worked example sends four requests");
    check(model.pkts[0].opcode == `BSR_OP_SEND_ONLY && model.pkts[0].psn == 1, "SSN 1 at PSN 1");
    check(model.pkts[1].psn == 2, "SSN 2 at PSN 2");
    check(model.pkts[2].opcode == `BSR_OP_READ_REQ && model.pkts[2].psn == 3 &&
          model.pkts[2].dmalen == 700 && model.pkts[2].ackreq, "Read request at PSN 3");
    check(model.pkts[3].psn == 6, "SSN 4 at PSN 6 after the three response PSNs");

    // First response, MSN 4: SSNs 1 and 2 only
    for (int i = 0; i < 256; i++) data.push_back(i);
    model.read_response(0, 16'h20, `BSR_OP_READ_RESP_FIRST, 24'd3, 24'd4, data);
    check(model.pending_cqes() == 2, "first response retires SSNs 1 and 2");
    check(model.check_cqe(0, send_cqe(16'h20, 1, `BSR_CQE_OP_SEND, 64, 0)), "CQE of SSN 1");
    check(model.check_cqe(0, send_cqe(16'h20, 2, `BSR_CQE_OP_SEND, 64, 1)), "CQE of SSN 2");

    // Middle and last: the Read, not yet SSN 4
    model.read_response(0, 16'h20, `BSR_OP_READ_RESP_MIDDLE, 24'd4, 24'd0, data);
    check(model.pending_cqes() == 0, "middle response retires nothing");
    data = {};
    for (int i = 0; i < 188; i++) data.push_back(8'hA5);
    model.read_response(0, 16'h20, `BSR_OP_READ_RESP_LAST, 24'd5, 24'd4, data);
    check(model.pending_cqes() == 1, "last response retires the Read alone");
    check(model.check_cqe(0, send_cqe(16'h20, 3, `BSR_CQE_OP_READ, 700, 2)), "CQE of the Read");

    // ACK for SSN 4
    n = model.acknowledge(0, 16'h20, 24'd6, 24'd4);
    check(n == 1 && model.check_cqe(0, send_cqe(16'h20, 4, `BSR_CQE_OP_SEND, 64, 3)), "CQE of SSN 4");

    // Read data placed at the local address
    begin
      byte unsigned v;
      void'(model.expected_byte(0, BASE + 4096 + 5, v));
      check(v == 5, "first read response placed");
      void'(model.expected_byte(0, BASE + 4096 + 512 + 7, v));
      check(v == 8'hA5, "last read response placed");
    end
    check(model.errors == 0, "no model errors in the worked example");
  endtask

  // A coalesced ACK past an outstanding Read stops at the Read
  task automatic ack_past_read();
    bit [31:0] key;
    sq_wqe_t w;
    int unsigned n;
    $display("model self-test: coalesced ACK past a Read");
    model = fresh(key);
    model.add_qp(0, cfg(16'h21, 16'h31, `BSR_PMTU_1024, 24'hFFFFFE, 24'd0));
    model.post_send(0, 16'h21, wqe(`BSR_WQE_WRITE, 100, VA, key, 10));
    w = wqe(`BSR_WQE_READ, 2000, VA + 4096, key, 11);
    model.post_send(0, 16'h21, w);
    model.post_send(0, 16'h21, wqe(`BSR_WQE_SEND, 10, VA, key, 12));
    check(model.pkts[2].psn == 24'h000001, "PSN wraps across the Read's responses");
    n = model.acknowledge(0, 16'h21, 24'h000001, 24'd3);
    check(n == 1, "ACK with MSN 3 retires only the Write before the Read");
    n = model.acknowledge(0, 16'h21, 24'hFFFFFE, 24'd0);
    check(n == 0, "ACK with MSN 0 retires nothing");
  endtask

  // Two modelled ends: segmentation, placement, receive completions and MSNs
  task automatic back_to_back();
    bit [31:0] key;
    sq_wqe_t w;
    rq_wqe_t r;
    bytes_t data;
    cqe_t c;
    byte unsigned v;
    $display("model self-test: two ends");
    model = fresh(key);
    model.add_qp(0, cfg(16'h100, 16'h200, `BSR_PMTU_1024, 24'h000010, 24'h000500));
    model.add_qp(1, cfg(16'h200, 16'h100, `BSR_PMTU_1024, 24'h000500, 24'h000010));
    for (int i = 0; i < 3000; i++) data.push_back(i * 3);
    model.load(0, BASE + 100, data);
    r = '{wr_id: 64'h77, laddr: VA + 8192 + 7, lkey: key, len: 3100};
    model.post_recv(1, 16'h200, r);
    r = '{wr_id: 64'h78, laddr: 0, lkey: 0, len: 0};
    model.post_recv(1, 16'h200, r);
    r = '{wr_id: 64'h79, laddr: VA + 20000, lkey: key, len: 16};
    model.post_recv(1, 16'h200, r);

    // Send of three packets
    model.post_send(0, 16'h100, wqe(`BSR_WQE_SEND, 3000, VA + 100, key, 21));
    check(model.pkts.size() == 3 && model.pkts[0].opcode == `BSR_OP_SEND_FIRST &&
          model.pkts[1].opcode == `BSR_OP_SEND_MIDDLE && model.pkts[2].opcode == `BSR_OP_SEND_LAST,
          "3,000-byte Send is first, middle, last");
    check(!model.pkts[0].ackreq && !model.pkts[1].ackreq && model.pkts[2].ackreq, "AckReq on the last only");
    check(model.pkts[2].payload_len == 952 && model.pkts[2].psn == 24'h12, "last packet of 952 bytes at PSN 12");
    check(model.msn_for_ack(1, 16'h200, 24'h11) == 0 && model.msn_for_ack(1, 16'h200, 24'h12) == 1,
          "MSN advances at the last packet");
    void'(model.expected_byte(1, BASE + 8192 + 7 + 2999, v));
    check(v == 8'(2999 * 3), "Send data scattered into the receive buffer");
    c = '{default: '0};
    c.qpn = 16'h200;
    c.wr_id = 64'h77;
    c.opcode = `BSR_CQE_OP_RECV;
    c.byte_len = 3000;
    c.wqe_idx = 0;
    check(model.check_cqe(1, c), "receive CQE of the Send");

    // Write with Immediate across two packets binds the next receive WQE
    w = wqe(`BSR_WQE_WRITE_IMM, 1500, VA + 100, key, 22);
    w.raddr = VA + 40000;
    w.rkey = key;
    w.imm = 32'hFEEDBEEF;
    model.post_send(0, 16'h100, w);
    check(model.pkts[3].opcode == `BSR_OP_WRITE_FIRST && model.pkts[3].dmalen == 1500 &&
          model.pkts[4].opcode == `BSR_OP_WRITE_LAST_IMM && model.pkts[4].imm == 32'hFEEDBEEF,
          "Write with Immediate is first, last with immediate");
    void'(model.expected_byte(1, BASE + 40000 + 1499, v));
    check(v == 8'(1499 * 3), "Write data placed at the remote address");
    c.wr_id = 64'h78;
    c.opcode = `BSR_CQE_OP_RECV_WRITE_IMM;
    c.byte_len = 1500;
    c.imm = 32'hFEEDBEEF;
    c.flags = 8'h01;
    c.wqe_idx = 1;
    check(model.check_cqe(1, c), "receive CQE of the Write with Immediate");

    // Empty Send
    model.post_send(0, 16'h100, wqe(`BSR_WQE_SEND, 0, 0, 0, 23));
    check(model.pkts[5].opcode == `BSR_OP_SEND_ONLY && model.pkts[5].payload_len == 0, "empty Send only");
    c = '{default: '0};
    c.qpn = 16'h200;
    c.wr_id = 64'h79;
    c.opcode = `BSR_CQE_OP_RECV;
    c.wqe_idx = 2;
    check(model.check_cqe(1, c), "receive CQE of the empty Send");

    // One coalesced ACK retires all three
    model.acknowledge_everything();
    check(model.pending_cqes() == 3, "final ACK retires the three WQEs");
    check(model.check_cqe(0, send_cqe(16'h100, 21, `BSR_CQE_OP_SEND, 3000, 0)), "send CQE 1");
    check(model.check_cqe(0, send_cqe(16'h100, 22, `BSR_CQE_OP_WRITE, 1500, 1)), "send CQE 2");
    check(model.check_cqe(0, send_cqe(16'h100, 23, `BSR_CQE_OP_SEND, 0, 2)), "send CQE 3");
    check(model.errors == 0, "no model errors with two ends");
  endtask

  // A Write whose packets cross the PSN wrap is placed packet by packet
  task automatic write_across_wrap();
    bit [31:0] key;
    sq_wqe_t w;
    bytes_t data;
    byte unsigned v;
    $display("model self-test: Write across the PSN wrap");
    model = fresh(key);
    model.add_qp(0, cfg(16'h101, 16'h201, `BSR_PMTU_256, 24'hFFFFFE, 24'd0));
    model.add_qp(1, cfg(16'h201, 16'h101, `BSR_PMTU_256, 24'd0, 24'hFFFFFE));
    for (int i = 0; i < 1000; i++) data.push_back(i * 7);
    model.load(0, BASE, data);
    w = wqe(`BSR_WQE_WRITE, 1000, VA, key, 30);
    w.raddr = VA + 65536;
    w.rkey = key;
    model.post_send(0, 16'h101, w);
    check(model.pkts.size() == 4 && model.pkts[2].psn == 24'h000000 && model.pkts[3].psn == 24'h000001,
          "four packets, the last two after the wrap");
    void'(model.expected_byte(1, BASE + 65536 + 999, v));
    check(v == 8'(999 * 7), "last packet placed at its offset after the wrap");
    check(model.errors == 0, "no model errors across the wrap");
  endtask

  // Sends on an SRQ take the WQE that their completion names, once
  task automatic shared_receive_queue();
    bit [31:0] key;
    qp_cfg_t c0;
    qp_cfg_t c1;
    rq_wqe_t r;
    bytes_t data;
    cqe_t c;
    byte unsigned v;
    $display("model self-test: shared receive queue");
    model = fresh(key);
    model.quiet = 1;
    c0 = cfg(16'h102, 16'h202, `BSR_PMTU_1024, 24'd0, 24'd0);
    c1 = cfg(16'h202, 16'h102, `BSR_PMTU_1024, 24'd0, 24'd0);
    c1.srq = 1;
    c1.srqn = 4;
    model.add_qp(0, c0);
    model.add_qp(1, c1);
    for (int i = 0; i < 40; i++) data.push_back(i + 1);
    model.load(0, BASE, data);
    r = '{wr_id: 64'hA1, laddr: VA + 4096, lkey: key, len: 64};
    model.post_srq(1, 4, r);
    r = '{wr_id: 64'hA2, laddr: VA + 8192, lkey: key, len: 64};
    model.post_srq(1, 4, r);
    model.post_send(0, 16'h102, wqe(`BSR_WQE_SEND, 40, VA, key, 40));
    model.post_send(0, 16'h102, wqe(`BSR_WQE_SEND, 40, VA, key, 41));
    c = '{default: '0};
    c.qpn = 16'h202;
    c.wr_id = 64'hA2;
    c.opcode = `BSR_CQE_OP_RECV;
    c.byte_len = 40;
    check(model.check_cqe(1, c), "first Send takes the second SRQ WQE");
    void'(model.expected_byte(1, BASE + 8192 + 39, v));
    check(v == 40, "data placed in the WQE the completion names");
    check(!model.check_cqe(1, c), "the same SRQ WQE refused a second time");
    check(model.srq_consumed(1, 4) == 1 && model.errors == 1, "one WQE consumed, one error counted");
  endtask

  // The model must refuse a wrong completion
  task automatic detects_mismatch();
    bit [31:0] key;
    $display("model self-test: mismatches are caught");
    model = fresh(key);
    model.quiet = 1;
    model.add_qp(0, cfg(16'h22, 16'h32, `BSR_PMTU_512, 24'd0, 24'd0));
    model.post_send(0, 16'h22, wqe(`BSR_WQE_SEND, 10, VA, key, 5));
    model.post_send(0, 16'h22, wqe(`BSR_WQE_SEND, 10, VA, key, 6));
    void'(model.acknowledge(0, 16'h22, 24'd1, 24'd2));
    check(!model.check_cqe(0, send_cqe(16'h22, 6, `BSR_CQE_OP_SEND, 10, 1)), "out-of-order CQE refused");
    check(!model.check_cqe(0, send_cqe(16'h22, 99, `BSR_CQE_OP_SEND, 10, 0)), "CQE with a wrong wr_id refused");
    check(model.errors == 2, "two model errors counted");
  endtask

  initial begin
    worked_example();
    ack_past_read();
    back_to_back();
    write_across_wrap();
    shared_receive_queue();
    detects_mismatch();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d checks failed", errors);
    $finish;
  end

endmodule
