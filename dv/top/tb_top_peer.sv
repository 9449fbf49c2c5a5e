// One engine against a scripted peer

`timescale 1ns/1ps
`include "bsr_defs.vh"

module tb_top_peer;
  import bsr_tb_pkg::*;
  import bsr_rc_model_pkg::*;

  `include "bsr_top_common.svh"

  localparam bit [47:0]   ENGINE_MAC = 48'h02_00_00_00_00_0A;
  localparam bit [47:0]   PEER_MAC = 48'h02_00_00_00_00_0B;
  localparam bit [31:0]   ENGINE_IP = 32'h0A00_0001;
  localparam bit [31:0]   PEER_IP = 32'h0A00_0002;
  localparam int unsigned SEND_CQN = 1;
  localparam int unsigned RECV_CQN = 2;

  bsr_top_node #(.DATA_W(DATA_W), .NAME("dut")) u_dut (
    .clk(clk),
    .rst(rst),
    .tick(tick),
    .progress(progress)
  );

  bsr_tb_link #(.A("dut"), .B("peer"), .SEED(1)) u_link (
    .clk(clk),
    .rst(rst)
  );

  bsr_rc_model model;
  bit [31:0]   mr_key;
  int unsigned completions;
  string       pcap_file;
  bit          capture_checked;

  // Hold the engine's frames for the peer and capture both directions
  initial begin
    u_link.a2b.hold = 1;
    #0;
    if (!$value$plusargs("pcap=%s", pcap_file))
      pcap_file = $sformatf("build/top/%s_%0dg.pcap", test_name, LINE_GBPS);
    void'($system({"mkdir -p $(dirname ", pcap_file, ")"}));
    pcap_sink = new();
    if (!pcap_sink.open(pcap_file, {pcap_file, ".txt"})) $error("cannot open %s", pcap_file);
  end

  function automatic qp_cfg_t peer_cfg(int unsigned qpn, int unsigned remote_qpn);
    qp_cfg_t c;
    c = '{default: '0};
    c.qpn = qpn;
    c.remote_qpn = remote_qpn;
    c.dmac = PEER_MAC;
    c.smac = ENGINE_MAC;
    c.sip = ENGINE_IP;
    c.dip = PEER_IP;
    c.hop_limit = 64;
    c.udp_sport = 16'hC000;
    c.pd = 24'd1;
    c.access = 4'b1110;
    c.send_cqn = SEND_CQN;
    c.recv_cqn = RECV_CQN;
    c.retry = 7;
    c.rnr_retry = 7;
    c.min_rnr = 1;
    c.ack_timeout = 20;
    c.max_ord = 16;
    c.max_ird = 16;
    c.weight = 1;
    c.sq_log = 4;
    c.rq_log = 4;
    c.state = `BSR_QPS_RTS;
    return c;
  endfunction

  task automatic setup(input int unsigned recv_cq_log = 10);
    mr_t mr;
    u_dut.u_mac.rate_gbps = LINE_GBPS;
    u_dut.u_host.init();
    u_dut.u_host.add_mr(1, 8'h3C, 24'd1, 4'b1111, mr_key, mr);
    void'(model.add_mr(0, 1, mr));
    u_dut.u_host.add_cq(SEND_CQN, 10);
    u_dut.u_host.add_cq(RECV_CQN, recv_cq_log);
    u_dut.u_host.enable(1);
  endtask

  // Frame header from the peer to one of the engine's QPs
  function automatic roce_hdr_t peer_header(bit [23:0] dqpn, bit [7:0] opcode, bit [23:0] psn);
    roce_hdr_t h;
    h = roce_hdr_default();
    h.dst_mac = ENGINE_MAC;
    h.src_mac = PEER_MAC;
    h.ip4_src = PEER_IP;
    h.ip4_dst = ENGINE_IP;
    h.udp_sport = 16'hC123;
    h.dqpn = dqpn;
    h.opcode = opcode;
    h.psn = psn;
    return h;
  endfunction

  // State at a hang: counters and the completions still awaited
  task automatic report_hang();
    bit [31:0] stat[`BSR_STAT_NUM];
    if (model != null) note($sformatf("%0d completions awaited", model.pending_cqes()));
    for (int k = 0; k < `BSR_STAT_NUM; k++) u_dut.u_host.read_stat(k, stat[k]);
    note($sformatf("at the hang:%s", stat_line(stat)));
  endtask

  // Completions
  task automatic poll(input int unsigned cqn);
    cqe_t c;
    int unsigned n = 0;
    while (u_dut.u_host.poll_cq(cqn, c)) begin
      completions++;
      void'(model.check_cqe(0, c));
      n++;
    end
    if (n != 0) u_dut.u_host.ring_cq(cqn);
  endtask

  // Poll for the expected completions, then make sure no other one follows
  task automatic expect_completions(input string step, input int unsigned quiet_cycles);
    int unsigned waited = 0;
    while (model.pending_cqes() != 0 && waited < 40000 && errors == 0) begin
      repeat (32) @(posedge clk);
      waited += 32;
      poll(SEND_CQN);
      poll(RECV_CQN);
    end
    if (model.pending_cqes() != 0)
      fail($sformatf("%s: %0d completions missing after %0d cycles", step, model.pending_cqes(), waited));
    repeat (quiet_cycles) @(posedge clk);
    poll(SEND_CQN);
    poll(RECV_CQN);
    note($sformatf("%s: %0d completions so far", step, completions));
  endtask

  // Compare a frame from the engine with the model's packet
  function automatic void check_request(bsr_tb_frame f, pkt_t want, bytes_t want_payload);
    roce_hdr_t h;
    bytes_t payload;
    string error;
    if (!parse_roce(f.data, h, payload, error)) begin
      fail($sformatf("engine frame is not RoCEv2: %s", error));
      return;
    end
    if (roce_icrc(f.data) != h.icrc) fail("engine frame has a bad ICRC");
    if (h.opcode != want.opcode || h.psn != want.psn || h.dqpn != want.dqpn ||
        h.ackreq != want.ackreq || h.se != want.se)
      fail($sformatf("engine sent op %02h psn %h qp %h a %0d se %0d, expected op %02h psn %h qp %h a %0d se %0d",
                     h.opcode, h.psn, h.dqpn, h.ackreq, h.se, want.opcode, want.psn, want.dqpn,
                     want.ackreq, want.se));
    if (op_has_reth(h.opcode) && (h.va != want.va || h.rkey != want.rkey || h.dmalen != want.dmalen))
      fail($sformatf("RETH %h/%h/%0d, expected %h/%h/%0d", h.va, h.rkey, h.dmalen, want.va, want.rkey,
                     want.dmalen));
    if (h.dst_mac != PEER_MAC || h.src_mac != ENGINE_MAC || h.ip4_dst != PEER_IP || h.ip4_src != ENGINE_IP)
      fail("engine frame addresses differ from the context");
    if (h.pkey != `BSR_DEFAULT_PKEY || h.ttl != 64 || h.ip_flags != 3'b010 || h.udp_dport != 4791)
      fail("engine frame header fields differ from the specification");
    if (payload != want_payload) fail($sformatf("engine frame payload of %0d bytes differs", payload.size()));
  endfunction

  function automatic bytes_t read_case(string path, string name);
    int fd;
    string line;
    string tag;
    string hex;
    bytes_t data;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return data;
    end
    while ($fgets(line, fd)) begin
      if (line.len() == 0 || line.getc(0) == "#") continue;
      if ($sscanf(line, "%s %s", tag, hex) == 2 && tag == name) begin
        $fclose(fd);
        if (!hex_to_bytes(hex, data)) fail($sformatf("bad hex for %s", name));
        return data;
      end
    end
    $fclose(fd);
    fail($sformatf("no frame %s in %s", name, path));
    return data;
  endfunction

  // Inject a scapy-built response and tell the model
  task automatic peer_response(input string name);
    bytes_t f;
    roce_hdr_t h;
    bytes_t payload;
    string error;
    f = read_case("dv/tests/cases/top/worked_example.hex", name);
    if (!parse_roce(f, h, payload, error)) begin
      fail($sformatf("%s does not parse: %s", name, error));
      return;
    end
    note($sformatf("peer sends %s (psn %0d msn %0d)", name, h.psn, h.msn));
    u_link.b2a.inject(f);
    if (h.opcode == OP_ACKNOWLEDGE) void'(model.acknowledge(0, h.dqpn, h.psn, h.msn));
    else model.read_response(0, h.dqpn, h.opcode, h.psn, h.msn, payload);
  endtask

  // Two Sends, a three-packet Read and a Send, answered as in the worked example
  task automatic test_worked_example();
    localparam int unsigned QPN = 16'h0020;
    qp_cfg_t cfg;
    sq_wqe_t w[4];
    longint unsigned read_buf;
    longint unsigned src;
    bytes_t payloads[4];
    int unsigned npkts;

    setup();
    cfg = peer_cfg(QPN, 24'h000030);
    cfg.pmtu_code = `BSR_PMTU_256;
    cfg.sq_psn = 24'd1;
    cfg.rq_psn = 24'h001000;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);

    // Work requests
    for (int k = 0; k < 4; k++) begin
      w[k] = '{default: '0};
      w[k].flags[`BSR_WQE_FLAG_SIGNALED] = 1;
      w[k].wr_id = 64'hC0DE_0000 + k + 1;
      w[k].lkey = mr_key;
      if (k == 2) begin
        w[k].opcode = `BSR_WQE_READ;
        w[k].len = 700;
        read_buf = u_dut.u_host.alloc_data(700, 5);
        w[k].laddr = u_dut.u_host.data_va(read_buf);
        w[k].raddr = 64'h0000_0000_0005_0000;
        w[k].rkey = 32'h0000_1234;
        model.watch(0, read_buf - 16, read_buf + 716);
      end else begin
        w[k].opcode = `BSR_WQE_SEND;
        w[k].len = 64;
        src = u_dut.u_host.alloc_data(64, 3);
        payloads[k] = random_bytes(64);
        u_dut.u_host.load(src, payloads[k]);
        model.load(0, src, payloads[k]);
        w[k].laddr = u_dut.u_host.data_va(src);
      end
      u_dut.u_host.post_send(QPN, w[k]);
      model.post_send(0, QPN, w[k]);
    end
    u_dut.u_host.ring_sq(QPN);
    note("posted SSNs 1 to 4");

    // Requests: PSN 1, 2, the Read at 3 (responses 3 to 5) and the Send at 6
    npkts = 0;
    foreach (model.pkts[k]) begin
      bsr_tb_frame f;
      u_link.a2b.take(f, 20000);
      if (f == null) begin
        fail($sformatf("request %0d not sent", k));
        return;
      end
      check_request(f, model.pkts[k], payloads[k]);
      npkts++;
    end
    note($sformatf("%0d requests checked", npkts));
    expect_completions("before any response", 2000);

    peer_response("read_response_first");
    expect_completions("after the first read response", 3000);
    peer_response("read_response_middle");
    peer_response("read_response_last");
    expect_completions("after the last read response", 3000);
    peer_response("ack_ssn4");
    expect_completions("after the ACK for SSN 4", 2000);

    // Read data in memory
    for (longint unsigned a = read_buf - 16; a < read_buf + 716; a++) begin
      byte unsigned want;
      void'(model.expected_byte(0, a, want));
      if (u_dut.u_host.u_mem.read_byte(a) != want) begin
        fail($sformatf("read data at %h is %02h, expected %02h", a, u_dut.u_host.u_mem.read_byte(a), want));
        break;
      end
    end
  endtask

  // Back-to-back minimum frames into resident QPs
  task automatic test_min_frames();
    localparam int unsigned NQP = 8;
    localparam int unsigned QPN_BASE = 16'h0040;
    localparam int unsigned PEER_QPN_BASE = 16'h0080;
    int unsigned frames = 2048;
    string kind = "send";
    bit [23:0] epsn[NQP];
    int unsigned per_qp[NQP];
    bsr_tb_frame f;
    bit [31:0] stat[`BSR_STAT_NUM];
    bit error;
    int unsigned acks;
    bit [23:0] last_ack[NQP];
    bit [23:0] last_msn[NQP];
    bit acked[NQP];
    longint unsigned first_cycle;
    bytes_t no_payload;

    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("frame_kind=%s", kind));
    setup(13);
    for (int q = 0; q < NQP; q++) begin
      qp_cfg_t cfg;
      cfg = peer_cfg(QPN_BASE + q, PEER_QPN_BASE + q);
      cfg.pmtu_code = `BSR_PMTU_1024;
      cfg.rq_log = 12;
      cfg.sq_psn = $urandom;
      cfg.rq_psn = $urandom;
      epsn[q] = cfg.rq_psn;
      per_qp[q] = 0;
      u_dut.u_host.create_qp(cfg);
      model.add_qp(0, cfg);
    end
    for (int k = 0; k < frames; k++) per_qp[k % NQP]++;

    // Receive WQEs for the Sends, then contexts loaded
    if (kind == "send") begin
      for (int q = 0; q < NQP; q++) begin
        for (int k = 0; k < per_qp[q]; k++) begin
          rq_wqe_t r;
          r = '{wr_id: 64'hAB00_0000 + q * 65536 + k, laddr: u_dut.u_host.data_va(u_dut.u_host.alloc_data(64, 0)),
                lkey: mr_key, len: 64};
          u_dut.u_host.post_recv(QPN_BASE + q, r);
          model.post_recv(0, QPN_BASE + q, r);
        end
        u_dut.u_host.ring_rq(QPN_BASE + q);
      end
    end
    for (int q = 0; q < NQP; q++) u_dut.u_host.command(QPN_BASE + q, `BSR_CMD_LOAD, 0, error);
    repeat (5000) @(posedge clk);

    // One frame per cycle
    u_dut.u_mac.back_to_back = 1;
    for (int k = 0; k < frames; k++) begin
      int q;
      roce_hdr_t h;
      pkt_t p;
      bytes_t data;
      q = k % NQP;
      h = peer_header(QPN_BASE + q, kind == "send" ? OP_SEND_ONLY : OP_WRITE_ONLY, epsn[q]);
      h.ackreq = k >= frames - NQP || k % 64 == 63;
      data = build_roce(h, no_payload);
      u_dut.u_mac.send_frame(data);
      p = '{default: '0};
      p.opcode = h.opcode;
      p.psn = h.psn;
      p.ackreq = 1;
      p.dqpn = h.dqpn;
      model.peer_request(0, QPN_BASE + q, p, no_payload);
      epsn[q]++;
    end
    note($sformatf("%0d %s frames of %0d bytes queued", frames, kind,
                   kind == "send" ? `BSR_MIN_FRAME_BYTES : 74));
    first_cycle = cycle;
    u_dut.u_mac.wait_rx_idle();
    note($sformatf("frames sent in %0d cycles", cycle - first_cycle));

    // Completions and acknowledgements
    expect_completions("receive completions", 2000);
    acks = 0;
    foreach (acked[q]) acked[q] = 0;
    forever begin
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      longint msn;
      int q;
      u_link.a2b.take(f, 2000);
      if (f == null) break;
      if (!parse_roce(f.data, h, payload, reason) || h.opcode != OP_ACKNOWLEDGE || h.syndrome[7:5] != 0) begin
        fail($sformatf("engine sent %s, expected only ACKs", roce_summary(f.data)));
        continue;
      end
      q = h.dqpn - PEER_QPN_BASE;
      if (q < 0 || q >= NQP) begin
        fail($sformatf("ACK to QP %h", h.dqpn));
        continue;
      end
      msn = model.msn_for_ack(0, QPN_BASE + q, h.psn);
      if (msn != h.msn) fail($sformatf("ACK psn %h msn %0d, the model has msn %0d there", h.psn, h.msn, msn));
      if (acked[q] && !psn_le(last_ack[q], h.psn)) fail($sformatf("ACK psn %h goes back", h.psn));
      acked[q] = 1;
      last_ack[q] = h.psn;
      last_msn[q] = h.msn;
      acks++;
    end
    for (int q = 0; q < NQP; q++) begin
      if (!acked[q] || last_ack[q] != epsn[q] - 1)
        fail($sformatf("QP %h last ACK psn %h, expected %h", QPN_BASE + q, last_ack[q], epsn[q] - 1));
    end

    // Counters
    for (int k = 0; k < `BSR_STAT_NUM; k++) u_dut.u_host.read_stat(k, stat[k]);
    note($sformatf("frames %0d: received %0d, no room %0d, dropped at QP %0d, out of sequence %0d, ACKs %0d",
                   frames, stat[`BSR_STAT_RX_FRAMES], stat[`BSR_STAT_RX_NO_ROOM],
                   stat[`BSR_STAT_RX_DROP_QP], stat[`BSR_STAT_RX_OOS], acks));
    if (stat[`BSR_STAT_RX_FRAMES] != frames) fail("RX_FRAMES differs from the frames sent");
    if (stat[`BSR_STAT_RX_REQ] != frames) fail("RX_REQ differs from the frames sent");
    if (stat[`BSR_STAT_RX_NO_ROOM] != 0) fail("frames dropped for lack of room");
    if (stat[`BSR_STAT_RX_DROP_QP] != 0) fail("frames dropped at the QP");
    if (stat[`BSR_STAT_RX_OOS] != 0 || stat[`BSR_STAT_RX_DUP] != 0) fail("frames out of sequence or duplicate");
    if (stat[`BSR_STAT_RX_BAD_ICRC] != 0) fail("frames with a bad ICRC");
  endtask

  // Go-back-N cases share one QP with a short ACK timeout
  localparam int unsigned GBN_QPN = 16'h0060;
  localparam int unsigned GBN_PEER_QPN = 16'h00A0;
  localparam real         TICK_CYCLES = 491.52;

  typedef bit [31:0] stat_vec_t[`BSR_STAT_NUM];

  bytes_t      gbn_payload[$];

  task automatic gbn_setup(input int unsigned retry, input int unsigned sq_log, output qp_cfg_t cfg);
    setup();
    cfg = peer_cfg(GBN_QPN, GBN_PEER_QPN);
    cfg.pmtu_code = `BSR_PMTU_256;
    cfg.sq_psn = 24'hFFFFFF - 24'd2 - ($urandom % 4);
    cfg.ack_timeout = 4;
    cfg.retry = retry;
    cfg.rnr_retry = 7;
    cfg.min_rnr = 4;
    cfg.sq_log = sq_log;
    u_dut.u_host.create_qp(cfg);
    model.add_qp(0, cfg);

    note($sformatf("QP %h, start PSN %h, retry %0d, ACK timeout exponent 4", GBN_QPN, cfg.sq_psn, retry));
  endtask

  // Post one signaled WQE; the model gives its packets, the test keeps their payloads
  function automatic void gbn_post(int unsigned op, int unsigned len, bit [63:0] wr_id);
    sq_wqe_t w;
    longint unsigned src;
    bytes_t data;
    int unsigned first;
    int unsigned pmtu;
    w = '{default: '0};
    w.opcode = op;
    w.len = len;
    w.wr_id = wr_id;
    w.imm = $urandom;
    w.flags[`BSR_WQE_FLAG_SIGNALED] = 1;
    src = u_dut.u_host.alloc_data(len, $urandom % 16);
    data = random_bytes(len);
    u_dut.u_host.load(src, data);
    model.load(0, src, data);
    w.laddr = u_dut.u_host.data_va(src);
    w.lkey = mr_key;
    if (op == `BSR_WQE_WRITE || op == `BSR_WQE_WRITE_IMM) begin
      w.raddr = 64'h0000_7A00_0000_0000 + $urandom % 4096;
      w.rkey = 32'h0000_5A11;
    end
    first = model.pkts.size();
    u_dut.u_host.post_send(GBN_QPN, w);
    model.post_send(0, GBN_QPN, w);
    pmtu = pmtu_bytes(`BSR_PMTU_256);
    for (int unsigned k = first; k < model.pkts.size(); k++) begin
      bytes_t slice;
      for (int unsigned i = 0; i < model.pkts[k].payload_len; i++) slice.push_back(data[(k - first) * pmtu + i]);
      gbn_payload.push_back(slice);
    end
  endfunction

  function automatic int gbn_index(bit [23:0] psn);
    foreach (model.pkts[k]) if (model.pkts[k].psn == psn) return k;
    return -1;
  endfunction

  // Take the engine's next frame and check it against the model's packet at this PSN
  task automatic gbn_expect(input string what, input bit [23:0] psn, input int unsigned timeout_cycles,
                            output longint unsigned at_cycle, output bit ok);
    bsr_tb_frame f;
    int k;
    int errors_before;
    ok = 0;
    at_cycle = 0;
    k = gbn_index(psn);
    u_link.a2b.take(f, timeout_cycles);
    if (f == null) begin
      fail($sformatf("%s: no frame within %0d cycles, expected PSN %h", what, timeout_cycles, psn));
      return;
    end
    at_cycle = cycle;
    if (k < 0) begin
      fail($sformatf("%s: PSN %h is not a model packet", what, psn));
      return;
    end
    errors_before = errors;
    check_request(f, model.pkts[k], gbn_payload[k]);
    note($sformatf("%s: %s", what, roce_summary(f.data)));
    ok = errors == errors_before;
  endtask

  // The peer answers with an ACK, NAK-sequence or RNR NAK
  function automatic void gbn_respond(string what, bit [7:0] syndrome, bit [23:0] psn, bit [23:0] msn);
    roce_hdr_t h;
    bytes_t none;
    h = peer_header(GBN_QPN, OP_ACKNOWLEDGE, psn);
    h.syndrome = syndrome;
    h.msn = msn;
    u_link.b2a.inject(build_roce(h, none));
    note($sformatf("peer sends %s: syndrome %02h psn %h msn %0d", what, syndrome, psn, msn));
    if (syndrome[7:5] == 3'b000) void'(model.acknowledge(0, GBN_QPN, psn, msn));
    else void'(model.acknowledge(0, GBN_QPN, psn - 24'd1, msn));
  endfunction

  task automatic gbn_stats(output stat_vec_t stat);
    for (int k = 0; k < `BSR_STAT_NUM; k++) u_dut.u_host.read_stat(k, stat[k]);
  endtask

  // Completions with a limit that allows for timeouts
  task automatic gbn_completions(input string step, input int unsigned limit, input int unsigned quiet_cycles);
    int unsigned waited = 0;
    while (model.pending_cqes() != 0 && waited < limit) begin
      repeat (64) @(posedge clk);
      waited += 64;
      poll(SEND_CQN);
    end
    if (model.pending_cqes() != 0)
      fail($sformatf("%s: %0d completions missing after %0d cycles", step, model.pending_cqes(), waited));
    repeat (quiet_cycles) @(posedge clk);
    poll(SEND_CQN);
    poll(RECV_CQN);
    note($sformatf("%s: %0d completions so far", step, completions));
  endtask

  // Nothing more on the wire for a while
  task automatic gbn_quiet(input string step, input int unsigned cycles);
    bsr_tb_frame f;
    u_link.a2b.take(f, cycles);
    if (f != null) fail($sformatf("%s: engine sent %s", step, roce_summary(f.data)));
    else note($sformatf("%s: no frame for %0d cycles", step, cycles));
  endtask

  // A NAK-sequence inside a Write and at the first PSN of another
  task automatic test_gbn_nak_mid();
    qp_cfg_t cfg;
    longint unsigned at;
    longint unsigned sent_at;
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    gbn_setup(7, 4, cfg);
    s = cfg.sq_psn;
    gbn_post(`BSR_WQE_WRITE, 1500, 64'hAA01);
    gbn_post(`BSR_WQE_WRITE_IMM, 700, 64'hAA02);
    u_dut.u_host.ring_sq(GBN_QPN);
    note($sformatf("Write of 6 packets from PSN %h, Write with Immediate of 3 from %h", s, s + 24'd6));
    for (int k = 0; k < 9; k++) gbn_expect("first pass", s + k, 20000, at, ok);

    // NAK in the middle of the first Write: resend from its fourth packet, a Write Middle
    gbn_respond("NAK-sequence", 8'h60, s + 24'd3, 0);
    sent_at = cycle;
    gbn_expect("first resent packet", s + 24'd3, 20000, at, ok);
    if (ok && model.pkts[gbn_index(s + 24'd3)].opcode != OP_WRITE_MIDDLE) fail("model packet is not a Write Middle");
    note($sformatf("NAK to first resent packet: %0d cycles, budget %0d plus transit", at - sent_at,
                   150 + u_dut.u_host.u_mem.read_latency));
    if ($test$plusargs("check_budget") && at - sent_at > 150 + u_dut.u_host.u_mem.read_latency + 32)
      fail($sformatf("first resent packet %0d cycles after the NAK, budget 150 plus %0d of host read latency",
                     at - sent_at, u_dut.u_host.u_mem.read_latency));
    for (int k = 4; k < 9; k++) gbn_expect("resend", s + k, 20000, at, ok);

    // The first Write completes; NAK at the second's first PSN resends its Write First with the RETH
    gbn_respond("ACK", 8'h00, s + 24'd5, 1);
    gbn_completions("after the ACK of the first Write", 20000, 500);
    gbn_respond("NAK-sequence", 8'h60, s + 24'd6, 1);
    gbn_expect("first resent packet of the second Write", s + 24'd6, 20000, at, ok);
    for (int k = 7; k < 9; k++) gbn_expect("resend", s + k, 20000, at, ok);
    gbn_respond("ACK", 8'h00, s + 24'd8, 2);
    gbn_completions("after the last ACK", 20000, 500);
    gbn_quiet("after the last ACK", 40000);

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_NAK_RX] != 2) fail($sformatf("NAK_RX %0d, expected 2", stat[`BSR_STAT_NAK_RX]));
    if (stat[`BSR_STAT_RETRANSMIT] != 2) fail($sformatf("RETRANSMIT %0d, expected 2", stat[`BSR_STAT_RETRANSMIT]));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
  endtask

  // After a rewind, one coalesced ACK past the NAK PSN retires everything
  task automatic test_gbn_coalesced();
    qp_cfg_t cfg;
    longint unsigned at;
    bit ok;
    bit [23:0] s;
    bit [23:0] last_psn;
    stat_vec_t stat;
    bsr_tb_frame f;
    gbn_setup(7, 1, cfg);
    s = cfg.sq_psn;
    gbn_post(`BSR_WQE_WRITE, 1500, 64'hBB01);
    gbn_post(`BSR_WQE_SEND, 600, 64'hBB02);
    u_dut.u_host.ring_sq(GBN_QPN);
    note($sformatf("Write of 6 packets from PSN %h, Send of 3 from %h, SQ of 2 entries", s, s + 24'd6));
    for (int k = 0; k < 9; k++) gbn_expect("first pass", s + k, 20000, at, ok);

    // Rewind to the third packet, then acknowledge both messages after one resent packet
    gbn_respond("NAK-sequence", 8'h60, s + 24'd2, 0);
    gbn_expect("first resent packet", s + 24'd2, 20000, at, ok);
    gbn_respond("coalesced ACK", 8'h00, s + 24'd8, 2);
    gbn_completions("after the coalesced ACK", 20000, 0);

    // Resends already under way may still arrive, in order and within the old range
    last_psn = s + 24'd2;
    forever begin
      int k;
      roce_hdr_t h;
      bytes_t payload;
      string reason;
      u_link.a2b.take(f, 3000);
      if (f == null) break;
      if (!parse_roce(f.data, h, payload, reason)) begin
        fail($sformatf("engine frame is not RoCEv2: %s", reason));
        continue;
      end
      k = gbn_index(h.psn);
      if (k < 0 || !psn_le(h.psn, s + 24'd8) || h.psn != last_psn + 24'd1) begin
        fail($sformatf("after the coalesced ACK the engine sent %s", roce_summary(f.data)));
        continue;
      end
      check_request(f, model.pkts[k], gbn_payload[k]);
      note($sformatf("late resend: %s", roce_summary(f.data)));
      last_psn = h.psn;
    end

    // A new WQE in a reused slot goes out at the next PSN with its own data
    gbn_post(`BSR_WQE_SEND, 100, 64'hBB03);
    u_dut.u_host.ring_sq(GBN_QPN);
    gbn_expect("new Send in a reused slot", s + 24'd9, 20000, at, ok);
    gbn_respond("ACK", 8'h00, s + 24'd9, 3);
    gbn_completions("after the ACK of the new Send", 20000, 500);
    gbn_quiet("no further retry", 45000);

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_RETRANSMIT] != 1) fail($sformatf("RETRANSMIT %0d, expected 1", stat[`BSR_STAT_RETRANSMIT]));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("the QP went to ERR");
  endtask

  // RNR delay of a timer code in microseconds (InfiniBand RNR NAK timer field)
  function automatic real rnr_delay_us(int unsigned code);
    real table_ms[32] = '{655.36, 0.01, 0.02, 0.03, 0.04, 0.06, 0.08, 0.12, 0.16, 0.24, 0.32, 0.48, 0.64,
                          0.96, 1.28, 1.92, 2.56, 3.84, 5.12, 7.68, 10.24, 15.36, 20.48, 30.72, 40.96,
                          61.44, 81.92, 122.88, 163.84, 245.76, 327.68, 491.52};
    return table_ms[code] * 1000.0;
  endfunction

  // RNR NAKs with two timer codes: the engine waits each out and resends
  task automatic test_gbn_rnr();
    qp_cfg_t cfg;
    longint unsigned at;
    longint unsigned sent_at;
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    int unsigned codes[2] = '{4, 7};
    longint unsigned resend_cycles;
    gbn_setup(7, 4, cfg);
    s = cfg.sq_psn;
    gbn_post(`BSR_WQE_SEND, 200, 64'hCC01);
    u_dut.u_host.ring_sq(GBN_QPN);
    gbn_expect("Send", s, 20000, at, ok);

    // Measure the rewind to resend time with a NAK-sequence, so that the waits below are timer alone
    gbn_respond("NAK-sequence", 8'h60, s, 0);
    sent_at = cycle;
    gbn_expect("resend after the NAK", s, 20000, at, ok);
    resend_cycles = at - sent_at;
    note($sformatf("NAK to resend: %0d cycles", resend_cycles));

    foreach (codes[n]) begin
      real delay_cycles;
      int unsigned ticks;
      real low;
      real high;
      delay_cycles = rnr_delay_us(codes[n]) * 480.0;
      ticks = $ceil(rnr_delay_us(codes[n]) / 1.024);
      low = delay_cycles + resend_cycles - 64;
      high = (ticks + 1) * TICK_CYCLES + resend_cycles + 64;
      gbn_respond($sformatf("RNR NAK with timer code %0d", codes[n]), 8'h20 | codes[n], s, 0);
      sent_at = cycle;
      gbn_expect("resend after the RNR wait", s, 200000, at, ok);
      note($sformatf("RNR code %0d (%0.2f us, %0d ticks): resent after %0d cycles, allowed %0.0f to %0.0f",
                     codes[n], rnr_delay_us(codes[n]), ticks, at - sent_at, low, high));
      if (at != 0 && (real'(at - sent_at) < low || real'(at - sent_at) > high))
        fail($sformatf("RNR wait of %0d cycles for code %0d is outside %0.0f to %0.0f", at - sent_at, codes[n],
                       low, high));
    end
    gbn_respond("ACK", 8'h00, s, 1);
    gbn_completions("after the ACK", 20000, 500);
    gbn_quiet("after the ACK", 40000);

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_RNR_RX] != 2) fail($sformatf("RNR_RX %0d, expected 2", stat[`BSR_STAT_RNR_RX]));
    if (stat[`BSR_STAT_NAK_RX] != 1) fail($sformatf("NAK_RX %0d, expected 1", stat[`BSR_STAT_NAK_RX]));
    if (stat[`BSR_STAT_TIMEOUT] != 0) fail($sformatf("TIMEOUT %0d, expected 0", stat[`BSR_STAT_TIMEOUT]));
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("the QP went to ERR");
  endtask

  // Retry count 1: two WQEs acknowledged, then silence until the retries run out
  task automatic test_gbn_retry_exhausted();
    qp_cfg_t cfg;
    longint unsigned at;
    longint unsigned acked_at;
    bit ok;
    bit [23:0] s;
    stat_vec_t stat;
    bsr_tb_frame f;
    int unsigned resent = 0;
    real timeout_cycles;
    cqe_t c;
    gbn_setup(1, 4, cfg);
    s = cfg.sq_psn;
    timeout_cycles = 4.096 * 16.0 * 480.0;
    gbn_post(`BSR_WQE_SEND, 100, 64'hDD01);
    gbn_post(`BSR_WQE_WRITE, 200, 64'hDD02);
    gbn_post(`BSR_WQE_SEND_IMM, 150, 64'hDD03);
    gbn_post(`BSR_WQE_WRITE_IMM, 50, 64'hDD04);
    gbn_post(`BSR_WQE_SEND, 0, 64'hDD05);
    u_dut.u_host.ring_sq(GBN_QPN);
    for (int k = 0; k < 5; k++) gbn_expect("first pass", s + k, 20000, at, ok);
    gbn_respond("ACK of the first two", 8'h00, s + 24'd1, 2);
    acked_at = cycle;
    gbn_completions("after the ACK", 20000, 0);

    // One timeout resends the rest, the next one exhausts the retry count
    gbn_expect("resend after the timeout", s + 24'd2, 200000, at, ok);
    note($sformatf("first resend %0d cycles after the ACK, timeout %0.0f cycles", at - acked_at, timeout_cycles));
    if (at != 0 && real'(at - acked_at) < timeout_cycles) fail("the ACK timeout fired early");
    for (int k = 3; k < 5; k++) gbn_expect("resend", s + k, 20000, at, ok);
    model.fail_wqe(0, GBN_QPN, 3, `BSR_ST_RETRY_EXC_ERR);
    gbn_completions("after the retries ran out", 200000, 2000);
    u_link.a2b.take(f, 10);
    if (f != null) fail($sformatf("engine sent %s after the error", roce_summary(f.data)));

    // A WQE posted to the QP in ERR is flushed without a packet
    if (!$test$plusargs("flush_after_err")) begin
      gbn_stats(stat);
      note($sformatf("counters:%s", stat_line(stat)));
      if (stat[`BSR_STAT_QP_ERR] != 1) fail($sformatf("QP_ERR %0d, expected 1", stat[`BSR_STAT_QP_ERR]));
      if (stat[`BSR_STAT_RETRANSMIT] != 1) fail($sformatf("RETRANSMIT %0d, expected 1", stat[`BSR_STAT_RETRANSMIT]));
      return;
    end
    gbn_post(`BSR_WQE_SEND, 64, 64'hDD06);
    void'(model.pkts.pop_back());
    c = '{default: '0};
    c.wr_id = 64'hDD06;
    c.qpn = GBN_QPN;
    c.status = `BSR_ST_WR_FLUSH_ERR;
    c.wqe_idx = 5;
    c.idx_log = 4;
    c.check_wr_id = 1;
    model.expect_cqe(0, GBN_QPN, 0, c);
    u_dut.u_host.ring_sq(GBN_QPN);
    gbn_completions("after a doorbell in ERR", 20000, 500);
    gbn_quiet("after the flush", 2000);

    gbn_stats(stat);
    note($sformatf("counters:%s", stat_line(stat)));
    if (stat[`BSR_STAT_QP_ERR] != 1) fail($sformatf("QP_ERR %0d, expected 1", stat[`BSR_STAT_QP_ERR]));
    if (stat[`BSR_STAT_RETRANSMIT] != 1) fail($sformatf("RETRANSMIT %0d, expected 1", stat[`BSR_STAT_RETRANSMIT]));
  endtask

  `include "tests_peer_err.svh"
  `include "tests_peer_resp.svh"
  `include "tests_peer_req.svh"
  `include "tests_peer_rqflush.svh"
  `include "tests_peer_errfix.svh"
  `include "tests_reset_ports.svh"
  `include "tests_peer_b2b.svh"
  `include "tests_peer_entropy.svh"
  `include "tests_minrate.svh"
  `include "tests_ird.svh"
  `include "tests_soak_peer.svh"
  `include "tests_faults.svh"
  `include "tests_faults_marks.svh"
  `include "tests_faults_resend.svh"
  `include "tests_faults_fence.svh"
  `include "tests_faults_turn.svh"

  initial begin
    #0;
    model = new();
    model.name = {test_name, " model"};
    note("reset");
    repeat (20) @(posedge clk);
    rst_req <= 1'b0;
    repeat (5) @(posedge clk);
    case (test_name)
      "top_worked_example": test_worked_example();
      "top_entropy": test_entropy();
      "top_min_frames": test_min_frames();
      "top_gbn_nak_mid": test_gbn_nak_mid();
      "top_gbn_coalesced": test_gbn_coalesced();
      "top_gbn_rnr": test_gbn_rnr();
      "top_gbn_retry_exhausted": test_gbn_retry_exhausted();
      "top_flush_retry_exc": test_flush_retry_exc();
      "top_flush_rnr_exc": test_flush_rnr_exc();
      "top_flush_fw_error": test_flush_fw_error();
      "top_flush_srq_last": test_flush_srq_last();
      "top_rqflush_fw_error": test_rqflush_fw_error();
      "top_rqflush_post_in_error": test_rqflush_post_in_error();
      "top_rqflush_mid_send": test_rqflush_mid_send();
      "top_rqflush_srq_event": test_rqflush_srq_event();
      "top_errfix_reset_drain": test_errfix_reset_drain();
      "top_resp_write_slverr": test_resp_write_fault("slverr");
      "top_resp_write_badlen": test_resp_write_fault("badlen");
      "top_err_cq_full": test_err_cq_full();
      "top_err_cqe_write": test_err_cqe_write();
      "top_err_eq_overflow": test_err_eq_overflow();
      "top_resend_nak_write": test_resend_nak_write();
      "top_resend_nak_send": test_resend_nak_send();
      "top_resend_implied_nak": test_resend_implied_nak();
      "top_resend_timeout": test_resend_timeout();
      "top_minrate": test_minrate();
      "top_cc_cnp_interval": test_cc_cnp_interval();
      "top_rd_basic": test_rd_basic();
      "top_rd_duplicate": test_rd_duplicate();
      "top_atomic_dup_early": test_atomic_duplicate(1);
      "top_atomic_dup_late": test_atomic_duplicate(0);
      "top_atomic_order": test_atomic_order();
      "top_rd_ird": test_rd_ird();
      "top_rd_relaxed": test_rd_relaxed();
      "top_rd_err_rkey": test_rd_error("rkey");
      "top_rd_err_pd": test_rd_error("pd");
      "top_rd_err_read_right": test_rd_error("read_right");
      "top_rd_err_atomic_right": test_rd_error("atomic_right");
      "top_rd_err_bounds": test_rd_error("bounds");
      "top_rd_err_misaligned": test_rd_error("misaligned");
      "top_rd_err_slverr_read": test_rd_error("slverr_read");
      "top_rd_err_slverr_atomic": test_rd_error("slverr_atomic");
      "top_rd_backpressure": test_rd_backpressure();
      "top_rd_reset": test_rd_reset();
      "top_rd_rate": test_rd_rate();
      "top_req_rd_coalesced_skip": test_rd_coalesced_skip();
      "top_req_rd_lost_middle": test_rd_lost_middle();
      "top_req_rd_atomic_lost": test_rd_atomic_lost();
      "top_rd_at_once": test_rd_at_once();
      "top_req_rd_local_error": test_rd_local_error();
      "top_fence_after_read": test_fence();
      "top_ord": test_ord();
      "top_reset_port_write": test_reset_port("write");
      "top_reset_port_read": test_reset_port("read");
      "top_reset_port_frame": test_reset_port("frame");
      "top_reset_port_doorbell": test_reset_port("doorbell");
      "top_reset_port_all": test_reset_port("all");
      "top_req_b2b_ack_nak": test_req_b2b_ack_nak();
      "top_req_b2b_two_acks": test_req_b2b_two_acks();
      "top_req_b2b_read_last_ack": test_req_b2b_read_last_ack();
      "top_req_b2b_ack_skip_read": test_req_b2b_ack_skip_read();
      "top_req_b2b_rnr_ack": test_req_b2b_rnr_ack();
      "top_rd_ird_many": test_rd_ird_many();
      "top_rd_long_short": test_rd_long_short();
      "top_rd_dup_gbn": test_rd_dup_gbn();
      "top_loop_atomic": test_loop_atomic();
      "top_soak_peer": test_soak_peer();
      "top_fault_overlap_write": test_fault_overlap("write_write");
      "top_fault_overlap_send_write": test_fault_overlap("send_write");
      "top_fault_overlap_write_send": test_fault_overlap("write_send");
      "top_fault_overlap_read": test_fault_overlap_read();
      "top_fault_overlap_atomic": test_fault_overlap_atomic();
      "top_fault_err_requests": test_fault_err_requests(0);
      "top_fault_err_requests_late": test_fault_err_requests(110);
      "top_fault_err_payload": test_fault_err_payload();
      "top_fault_nak_psn": test_fault_nak_psn(0);
      "top_fault_nak_psn_lost": test_fault_nak_psn(1);
      "top_fault_msix_pending": test_fault_msix_pending();
      "top_fault_invalidate_send_first": test_fault_invalidate_send_first();
      "top_fault_resp_search": test_fault_resp_search(2, 5, 0);
      "top_fault_resp_search_six": test_fault_resp_search(6, 3, 8);
      "top_fault_resend_batch": test_fault_resend_batch();
      "top_fault_flush_beats": test_fault_flush_beats();
      "top_fault_writeback_flush": test_fault_writeback_flush();
      "top_fault_err_order": test_fault_err_order();
      "top_fault_reset_wready": test_fault_reset_wready();
      "top_fault_marks_five": test_fault_marks("five");
      "top_fault_marks_six_set": test_fault_marks("six_set");
      "top_fault_marks_forty": test_fault_marks("forty");
      "top_fault_marks_recreate": test_fault_marks_recreate();
      "top_fault_marks_reset": test_fault_marks_reset();
      "top_fault_resend_budget": test_fault_resend_budget("report", 2, 3, `BSR_PMTU_256, 129, 0, 63);
      "top_fault_resend_budget_480": test_fault_resend_budget("report", 2, 3, `BSR_PMTU_256, 480, 376, 407);
      "top_fault_resend_budget_first": test_fault_resend_budget("report", 2, 1, `BSR_PMTU_256, 129, 0, 63);
      "top_fault_resend_budget_last": test_fault_resend_budget("report", 2, 4, `BSR_PMTU_256, 129, 0, 63);
      "top_fault_resend_budget_mid": test_fault_resend_budget("tail", 5, 3, `BSR_PMTU_256, 480, 0, 31);
      "top_fault_resend_budget_1k": test_fault_resend_budget("report", 2, 3, `BSR_PMTU_1024, 129, 0, 63);
      "top_fault_fence_many": test_fault_fence_many(640, 3000);
      "top_fault_fence_many_6k": test_fault_fence_many(640, 6000);
      "top_fault_fence_many_1k": test_fault_fence_many(1024, 3000);
      "top_fault_resend_turn_end": test_fault_resend_turn("quantum", 6, 480, "tail", -12, 35, 2);
      "top_fault_resend_turn_end_173": test_fault_resend_turn("quantum", 6, 173, "tail", -12, 35, 2);
      "top_fault_resend_turn_lose2": test_fault_resend_turn("quantum", 2, 480, "tail", -12, 35, 2);
      "top_fault_resend_turn_lose7": test_fault_resend_turn("quantum", 7, 480, "tail", -12, 35, 2);
      "top_fault_resend_turn_wide": test_fault_resend_turn("quantum", 6, 480, "tail", -12, 487, 4);
      "top_fault_resend_turn_last": test_fault_resend_turn("quantum", 6, 480, "turn", -24, 23, 1);
      "top_fault_resend_turn_ord": test_fault_resend_turn("ord", 3, 480, "turn", -24, 23, 1);
      "top_fault_resend_turn_ord_tail": test_fault_resend_turn("ord", 3, 480, "tail", -24, 23, 1);
      "top_fault_resend_turn_short": test_fault_resend_turn("short", 2, 480, "turn", -24, 23, 1);
      "top_fault_resend_turn_short_tail": test_fault_resend_turn("short", 2, 480, "tail", -24, 23, 1);
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (u_dut.u_host.errors != 0) fail($sformatf("%0d register access errors", u_dut.u_host.errors));
    if (model.errors != 0) fail($sformatf("%0d model errors", model.errors));
    if (!capture_checked && $test$plusargs("capture_check")) ird_capture(1);
    pcap_sink.close();
    finish_test();
  end

endmodule
