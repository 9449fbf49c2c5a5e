// Two engines back to back

`timescale 1ns/1ps
`include "bsr_defs.vh"

`define ON_HOST(side, call) if ((side) == 0) u_a.u_host.call; else u_b.u_host.call
`define ON_NODE(side, call) if ((side) == 0) u_a.call; else u_b.call

module tb_top_b2b;
  import bsr_tb_pkg::*;
  import bsr_rc_model_pkg::*;

  `include "bsr_top_common.svh"

  localparam int unsigned QPN_A = 16'h0100;
  localparam int unsigned QPN_B = 16'h0200;
  localparam bit [47:0]   MAC_A = 48'h02_00_00_00_00_0A;
  localparam bit [47:0]   MAC_B = 48'h02_00_00_00_00_0B;
  localparam int unsigned SEND_CQN = 1;
  localparam int unsigned RECV_CQN = 2;
  localparam int unsigned SPARE_CQN = 3;

  wire progress_a;
  wire progress_b;
  assign progress = progress_a || progress_b;

  bsr_top_node #(.DATA_W(DATA_W), .NAME("a")) u_a (
    .clk(clk),
    .rst(rst),
    .tick(tick),
    .progress(progress_a)
  );

  bsr_top_node #(.DATA_W(DATA_W), .NAME("b")) u_b (
    .clk(clk),
    .rst(rst),
    .tick(tick),
    .progress(progress_b)
  );

  bsr_tb_link #(.A("a"), .B("b"), .SEED(1)) u_link (
    .clk(clk),
    .rst(rst)
  );

  // Test state
  typedef struct {
    int unsigned nqp;
    int unsigned msgs;
    int unsigned min_len;
    int unsigned max_len;
    bit [3:0]    ops;
    int unsigned pmtu_lo;
    int unsigned pmtu_hi;
    bit          psn_near_wrap;
    bit          both_dirs;
    bit          ipv6_mix;
    int unsigned signal_pct;
    bit          unaligned;
    bit          capture;
  } traffic_t;

  typedef struct {
    int              side;
    longint unsigned lo;
    longint unsigned hi;
  } region_t;

  bsr_rc_model model;
  string       labels[2] = '{"a>b", "b>a"};
  string       pcap_file;
  bit [31:0]   mr_key[2];
  qp_cfg_t     qp_cfg[2][int unsigned];
  region_t     cqe_regions[string][$];
  region_t     watched[$];
  bit          ignore_qp[2][int unsigned];
  int unsigned cq_list[2][$];
  sq_wqe_t     send_list[2][int unsigned][$];
  rq_wqe_t     recv_list[2][int unsigned][$];
  int unsigned completions[2];
  longint unsigned wr_seq;

  // Connection i joins QP base[0] + i*stride on side a with base[1] + i*stride
  // on side b; the tests change the stride and the context fields below
  int unsigned qpn_base[2] = '{QPN_A, QPN_B};
  int unsigned qpn_stride = 1;
  int unsigned ack_timeout_code = 4;
  bit          srq_side[2];
  int unsigned srq_number = 5;

  function automatic int unsigned qpn_of(int side, int unsigned i);
    return qpn_base[side] + i * qpn_stride;
  endfunction

  // Capture of both directions
  initial begin
    #0;
    if (!$value$plusargs("pcap=%s", pcap_file))
      pcap_file = $sformatf("build/top/%s_%0dg.pcap", test_name, LINE_GBPS);
    void'($system({"mkdir -p $(dirname ", pcap_file, ")"}));
    pcap_sink = new();
    if (!pcap_sink.open(pcap_file, {pcap_file, ".txt"})) $error("cannot open %s", pcap_file);
  end

  // Host access by side
  function automatic longint unsigned alloc_data(int side, longint unsigned bytes,
                                                 int unsigned misalign);
    if (side == 0) return u_a.u_host.alloc_data(bytes, misalign);
    return u_b.u_host.alloc_data(bytes, misalign);
  endfunction

  function automatic longint unsigned data_va(int side, longint unsigned addr);
    if (side == 0) return u_a.u_host.data_va(addr);
    return u_b.u_host.data_va(addr);
  endfunction

  function automatic byte unsigned mem_byte(int side, longint unsigned addr);
    if (side == 0) return u_a.u_host.u_mem.read_byte(addr);
    return u_b.u_host.u_mem.read_byte(addr);
  endfunction

  function automatic bit poll_cq(int side, int unsigned cqn, output cqe_t c);
    if (side == 0) return u_a.u_host.poll_cq(cqn, c);
    return u_b.u_host.poll_cq(cqn, c);
  endfunction

  task automatic read_stat(input int side, input int unsigned index, output bit [31:0] value);
    `ON_HOST(side, read_stat(index, value));
  endtask

  task automatic read_stats(input int side, output bit [31:0] stat[`BSR_STAT_NUM]);
    for (int k = 0; k < `BSR_STAT_NUM; k++) read_stat(side, k, stat[k]);
  endtask

  task automatic note_stats(input string when);
    bit [31:0] stat[`BSR_STAT_NUM];
    for (int side = 0; side < 2; side++) begin
      read_stats(side, stat);
      note($sformatf("%s, side %0d:%s", when, side, stat_line(stat)));
    end
  endtask

  // State at a hang: counters, link and the completions still awaited
  task automatic report_hang();
    int unsigned shown = 0;
    note($sformatf("link a>b in %0d delivered %0d, b>a in %0d delivered %0d", u_link.a2b.frames_in,
                   u_link.a2b.delivered, u_link.b2a.frames_in, u_link.b2a.delivered));
    if (model != null) begin
      foreach (model.cqes[key]) begin
        if (model.cqes[key].size() == 0 || shown >= 16) continue;
        note($sformatf("queue %s awaits %0d completions, next %s", key, model.cqes[key].size(),
                       cqe_text(model.cqes[key][0])));
        shown++;
      end
    end
    note_stats("at the hang");
  endtask

  function automatic void load(int side, longint unsigned addr, bytes_t data);
    `ON_HOST(side, load(addr, data));
    model.load(side, addr, data);
  endfunction

  // Reset both engines with their hosts, MACs and link
  task automatic reset_all(input int unsigned cycles, input bit release_reset = 1);
    rst_req <= 1'b1;
    repeat (3) @(posedge clk);
    u_a.u_host.clear_state();
    u_b.u_host.clear_state();
    repeat (cycles) @(posedge clk);
    if (release_reset) rst_req <= 1'b0;
  endtask

  function automatic void new_model();
    model = new();
    model.name = {test_name, " model"};
    qp_cfg[0].delete();
    qp_cfg[1].delete();
    cqe_regions.delete();
    watched.delete();
    ignore_qp[0].delete();
    ignore_qp[1].delete();
    cq_list[0].delete();
    cq_list[1].delete();
    send_list[0].delete();
    send_list[1].delete();
    recv_list[0].delete();
    recv_list[1].delete();
    completions = '{0, 0};
  endfunction

  // Registers, the memory region and the CQs of one side
  task automatic setup_side(input int side, input int unsigned ack_coalesce = `BSR_ACK_COALESCE_RESET);
    mr_t mr;
    bit [31:0] key;
    `ON_NODE(side, u_mac.rate_gbps = LINE_GBPS);
    `ON_HOST(side, init(ack_coalesce));
    `ON_HOST(side, add_mr(1, 8'h5A + side, 24'd1, 4'b1111, key, mr));
    mr_key[side] = key;
    void'(model.add_mr(side, 1, mr));
    `ON_HOST(side, add_cq(SEND_CQN, 12));
    `ON_HOST(side, add_cq(RECV_CQN, 12));
    cq_list[side] = '{SEND_CQN, RECV_CQN};
    `ON_HOST(side, enable(1));
  endtask

  function automatic qp_cfg_t base_cfg();
    qp_cfg_t c;
    c = '{default: '0};
    c.hop_limit = 64;
    c.pd = 24'd1;
    c.access = 4'b1110;
    c.send_cqn = SEND_CQN;
    c.recv_cqn = RECV_CQN;
    c.retry = 7;
    c.rnr_retry = 7;
    c.min_rnr = 1;
    c.ack_timeout = 4;
    c.max_ord = 16;
    c.max_ird = 16;
    c.weight = 1;
    c.state = `BSR_QPS_RTS;
    return c;
  endfunction

  function automatic int unsigned ring_log(int unsigned entries);
    int unsigned l = 4;
    while ((1 << l) < entries + 1 && l < 15) l++;
    return l;
  endfunction

  // Both ends of connection i
  task automatic connect(input int unsigned i, input traffic_t t, input int unsigned pmtu,
                         input bit [23:0] psn_a, input bit [23:0] psn_b);
    qp_cfg_t ca;
    qp_cfg_t cb;
    ca = base_cfg();
    ca.qpn = qpn_of(0, i);
    ca.remote_qpn = qpn_of(1, i);
    ca.ack_timeout = ack_timeout_code;
    ca.srq = srq_side[0];
    ca.srqn = srq_number;
    ca.dmac = MAC_B;
    ca.smac = MAC_A;
    ca.ipv6 = t.ipv6_mix && i[0];
    ca.sip = ca.ipv6 ? {16'hFD00, 96'h0A} : 128'h0A00_0001;
    ca.dip = ca.ipv6 ? {16'hFD00, 96'h0B} : 128'h0A00_0002;
    ca.flow_label = ca.ipv6 ? 20'h12345 + i : 20'h0;
    ca.tclass = 8'h68;
    ca.udp_sport = 16'hC000 + i;
    ca.pmtu_code = pmtu;
    ca.sq_psn = psn_a;
    ca.rq_psn = psn_b;
    ca.sq_log = ring_log(t.msgs);
    ca.rq_log = ring_log(t.msgs);

    cb = ca;
    cb.qpn = qpn_of(1, i);
    cb.remote_qpn = qpn_of(0, i);
    cb.srq = srq_side[1];
    cb.dmac = MAC_A;
    cb.smac = MAC_B;
    cb.sip = ca.dip;
    cb.dip = ca.sip;
    cb.udp_sport = 16'hD000 + i;
    cb.sq_psn = psn_b;
    cb.rq_psn = psn_a;

    u_a.u_host.create_qp(ca);
    u_b.u_host.create_qp(cb);
    model.add_qp(0, ca);
    model.add_qp(1, cb);
    qp_cfg[0][ca.qpn] = ca;
    qp_cfg[1][cb.qpn] = cb;
  endtask

  // Message length with the PMTU corners weighted up
  function automatic int unsigned pick_len(int unsigned pmtu, traffic_t t);
    int unsigned len;
    case ($urandom % 10)
      0: len = 0;
      1: len = pmtu - 1;
      2: len = pmtu;
      3: len = pmtu + 1;
      4: len = pmtu * rand_range(2, 4);
      default: len = rand_range(t.min_len, t.max_len);
    endcase
    if (len < t.min_len) len = t.min_len;
    if (len > t.max_len) len = t.max_len;
    return len;
  endfunction

  function automatic int unsigned pick_op(bit [3:0] ops);
    int unsigned op;
    do op = $urandom % 4; while (!ops[op]);
    return op;
  endfunction

  // Build the messages of QP pair i sent by one side, with the receives they need
  function automatic void make_messages(int side, int unsigned i, traffic_t t);
    int other;
    int unsigned sqpn;
    int unsigned rqpn;
    int unsigned pmtu;
    other = 1 - side;
    sqpn = qpn_of(side, i);
    rqpn = qpn_of(other, i);
    pmtu = pmtu_bytes(qp_cfg[side][sqpn].pmtu_code);

    for (int unsigned m = 0; m < t.msgs; m++) begin
      sq_wqe_t w;
      longint unsigned src;
      int unsigned len;
      bytes_t data;

      w = '{default: '0};
      w.opcode = pick_op(t.ops);
      len = pick_len(pmtu, t);
      src = alloc_data(side, len, t.unaligned ? $urandom % 64 : 0);
      data = random_bytes(len);
      load(side, src, data);
      w.len = len;
      w.laddr = data_va(side, src);
      w.lkey = mr_key[side];
      w.wr_id = {8'hE0, 8'(side), 16'(i), 32'(wr_seq)};
      wr_seq++;
      w.imm = $urandom;
      w.flags[`BSR_WQE_FLAG_SIGNALED] = m == t.msgs - 1 || $urandom % 100 < t.signal_pct;
      if (w.opcode == `BSR_WQE_SEND || w.opcode == `BSR_WQE_SEND_IMM)
        w.flags[`BSR_WQE_FLAG_SOLICITED] = $urandom % 4 == 0;

      // Write target on the other side, checked when the requester completes
      if (w.opcode == `BSR_WQE_WRITE || w.opcode == `BSR_WQE_WRITE_IMM) begin
        longint unsigned dst;
        region_t r;
        dst = alloc_data(other, len, t.unaligned ? $urandom % 64 : 0);
        w.raddr = data_va(other, dst);
        w.rkey = mr_key[other];
        r = '{side: other, lo: dst - 16, hi: dst + len + 16};
        watched.push_back(r);
        cqe_regions[$sformatf("%0d/%0h", side, w.wr_id)].push_back(r);
      end

      // Receive WQE sized for this message
      if (w.opcode != `BSR_WQE_WRITE) begin
        rq_wqe_t rw;
        longint unsigned buffer;
        int unsigned buffer_len;
        region_t r;
        rw = '{default: '0};
        rw.wr_id = {8'hD0, 8'(other), 16'(i), 32'(wr_seq)};
        wr_seq++;
        buffer_len = w.opcode == `BSR_WQE_WRITE_IMM ? 0 : len + $urandom % 64;
        buffer = alloc_data(other, buffer_len, t.unaligned ? $urandom % 64 : 0);
        rw.laddr = data_va(other, buffer);
        rw.lkey = mr_key[other];
        rw.len = buffer_len;
        recv_list[other][rqpn].push_back(rw);
        if (buffer_len != 0) begin
          r = '{side: other, lo: buffer - 16, hi: buffer + buffer_len + 16};
          watched.push_back(r);
          cqe_regions[$sformatf("%0d/%0h", other, rw.wr_id)].push_back(r);
        end
      end
      send_list[side][sqpn].push_back(w);
    end
  endfunction

  // Post receives and ring their doorbells, then the sends
  task automatic post_all(input bit ring_in_chunks);
    for (int side = 0; side < 2; side++) begin
      rq_wqe_t side_recvs[int unsigned][$];
      side_recvs = recv_list[side];
      foreach (side_recvs[qpn]) begin
        rq_wqe_t list[$];
        list = side_recvs[qpn];
        foreach (list[k]) begin
          `ON_HOST(side, post_recv(qpn, list[k]));
          model.post_recv(side, qpn, list[k]);
        end
        if (list.size() != 0) `ON_HOST(side, ring_rq(qpn));
      end
    end
    for (int side = 0; side < 2; side++) begin
      sq_wqe_t side_sends[int unsigned][$];
      side_sends = send_list[side];
      foreach (side_sends[qpn]) begin
        sq_wqe_t list[$];
        list = side_sends[qpn];
        foreach (list[k]) begin
          `ON_HOST(side, post_send(qpn, list[k]));
          model.post_send(side, qpn, list[k]);
          if (ring_in_chunks && $urandom % 4 == 0) `ON_HOST(side, ring_sq(qpn));
        end
        if (list.size() != 0) `ON_HOST(side, ring_sq(qpn));
      end
    end
    model.acknowledge_everything();
    note($sformatf("posted, %0d completions expected", model.pending_cqes()));
  endtask

  // Compare a watched range with the model
  function automatic int unsigned check_region(region_t r, string what);
    int unsigned bad = 0;
    for (longint unsigned a = r.lo; a < r.hi; a++) begin
      byte unsigned want;
      byte unsigned got;
      if (!model.expected_byte(r.side, a, want)) continue;
      got = mem_byte(r.side, a);
      if (got != want) begin
        if (bad < 4) fail($sformatf("%s: side %0d byte %h is %02h, expected %02h", what, r.side, a, got, want));
        bad++;
      end
    end
    return bad;
  endfunction

  // Check one completion, then the memory it reports
  function automatic void take_completion(int side, cqe_t c);
    string key;
    completions[side]++;
    if (ignore_qp[side].exists(c.qpn)) begin
      note($sformatf("side %0d completion on a QP with an unspecified outcome: %s", side, cqe_text(c)));
      return;
    end
    if (!model.check_cqe(side, c)) return;
    key = $sformatf("%0d/%0h", side, c.wr_id);
    if (cqe_regions.exists(key)) begin
      region_t list[$];
      list = cqe_regions[key];
      foreach (list[k]) void'(check_region(list[k], "data at completion"));
    end
  endfunction

  task automatic poll_side(input int side);
    int unsigned cqns[$];
    cqns = cq_list[side];
    foreach (cqns[k]) begin
      cqe_t c;
      int unsigned n = 0;
      while (poll_cq(side, cqns[k], c)) begin
        take_completion(side, c);
        n++;
      end
      if (n != 0) `ON_HOST(side, ring_cq(cqns[k]));
    end
  endtask

  // Poll until the model has seen every completion it expects
  task automatic drain(input int unsigned settle = 2000);
    int unsigned last = ~0;
    while (model.pending_cqes() != 0 && errors < 20) begin
      repeat (64) @(posedge clk);
      poll_side(0);
      poll_side(1);
      if (model.pending_cqes() != last && model.pending_cqes() % 64 == 0)
        note($sformatf("%0d completions outstanding", model.pending_cqes()));
      last = model.pending_cqes();
    end
    repeat (settle) @(posedge clk);
    poll_side(0);
    poll_side(1);
    note($sformatf("completions seen: a %0d, b %0d", completions[0], completions[1]));
  endtask

  function automatic void check_memory();
    int unsigned bad = 0;
    foreach (watched[k]) bad += check_region(watched[k], "final memory");
    note($sformatf("memory: %0d ranges checked, %0d bytes differ", watched.size(), bad));
  endfunction

  // Decode the capture with tshark and match it with the model's packet log
  task automatic check_capture(input bit recovery = 0);
    string base;
    string options;
    int rc;
    bit [31:0] no_room[2];
    base = pcap_file;

    // Resent requests and NAKs are legal only after a frame was dropped for lack of room
    read_stat(0, `BSR_STAT_RX_NO_ROOM, no_room[0]);
    read_stat(1, `BSR_STAT_RX_NO_ROOM, no_room[1]);
    options = recovery ? " --allow-recovery" : "";
    if (!recovery && no_room[0] + no_room[1] != 0) begin
      note($sformatf("%0d frames dropped for lack of room, so resent requests and NAKs are accepted",
                     no_room[0] + no_room[1]));
      options = " --allow-recovery";
    end
    if (!model.write_log({base, ".model.csv"}, labels)) fail("cannot write the model log");
    if (!model.write_ack_table({base, ".acks.csv"}, labels)) fail("cannot write the ACK table");
    note($sformatf("checking %0d captured frames with tshark", pcap_sink.count));
    pcap_sink.close();
    rc = $system($sformatf("python3 dv/tb/pcap_check.py %s --check-icrc --expect-frames %0d --csv %s.csv",
                           base, pcap_sink.count, base));
    if (rc != 0) fail($sformatf("pcap_check.py exited %0d", rc));
    rc = $system($sformatf("python3 dv/top/check_capture.py %s.csv %s.model.csv %s.acks.csv%s", base, base,
                           base, options));
    if (rc != 0) fail($sformatf("check_capture.py exited %0d", rc));
  endtask

  function automatic traffic_t traffic_default();
    traffic_t t;
    t.nqp = 1;
    t.msgs = 8;
    t.min_len = 0;
    t.max_len = 6000;
    t.ops = 4'b0001;
    t.pmtu_lo = `BSR_PMTU_1024;
    t.pmtu_hi = `BSR_PMTU_1024;
    t.psn_near_wrap = 0;
    t.both_dirs = 1;
    t.ipv6_mix = 0;
    t.signal_pct = 100;
    t.unaligned = 1;
    t.capture = 0;
    return t;
  endfunction

  // Set up, post, complete and check one traffic pattern
  task automatic run_traffic(input traffic_t t, input bit ring_in_chunks = 0);
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) begin
      bit [23:0] psn_a;
      bit [23:0] psn_b;
      psn_a = t.psn_near_wrap ? 24'hFFFFFF - ($urandom % 24) : $urandom;
      psn_b = t.psn_near_wrap ? 24'hFFFFFF - ($urandom % 24) : $urandom;
      connect(i, t, rand_range(t.pmtu_lo, t.pmtu_hi), psn_a, psn_b);
    end
    for (int unsigned i = 0; i < t.nqp; i++) begin
      make_messages(0, i, t);
      if (t.both_dirs) make_messages(1, i, t);
    end
    post_all(ring_in_chunks);
    drain();
    check_memory();
    note_stats("after the traffic");
    if (t.capture) check_capture();
  endtask

  // Tests

  task automatic test_send_basic();
    traffic_t t;
    int unsigned lengths[$] = '{0, 1, 1000, 1023, 1024, 1025, 3000, 4103};
    t = traffic_default();
    t.msgs = lengths.size();
    setup_side(0);
    setup_side(1);
    connect(0, t, `BSR_PMTU_1024, 24'h000100, 24'h800000);
    for (int side = 0; side < 2; side++) begin
      t.min_len = 0;
      t.max_len = 0;
      for (int unsigned m = 0; m < lengths.size(); m++) begin
        traffic_t one;
        one = t;
        one.msgs = 1;
        one.min_len = lengths[m];
        one.max_len = lengths[m];
        make_messages(side, 0, one);
      end
    end
    post_all(0);
    drain();
    check_memory();
    check_capture();
  endtask

  task automatic test_send_imm_write();
    traffic_t t;
    t = traffic_default();
    t.nqp = 16;
    t.msgs = 12;
    t.max_len = 9000;
    t.ops = 4'b1111;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = `BSR_PMTU_4096;
    t.ipv6_mix = 1;
    t.signal_pct = 60;
    t.capture = 1;
    run_traffic(t, 1);
  endtask

  task automatic test_psn_wrap();
    traffic_t t;
    t = traffic_default();
    t.nqp = 4;
    t.msgs = 10;
    t.min_len = 600;
    t.max_len = 5000;
    t.ops = 4'b1111;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = `BSR_PMTU_1024;
    t.psn_near_wrap = 1;
    t.capture = 1;
    run_traffic(t);
  endtask

  task automatic test_random_backpressure();
    traffic_t t;
    for (int side = 0; side < 2; side++) begin
      int unsigned rd;
      int unsigned wr;
      rd = rand_range(40, 900);
      wr = rand_range(40, 900);
      `ON_HOST(side, u_mem.set_latency(rd, wr));
      `ON_HOST(side, u_mem.set_backpressure(rand_range(40, 90), rand_range(40, 90)));
      `ON_HOST(side, u_mem.read_reorder = 1);
      `ON_HOST(side, u_mem.read_interleave = 1);
      `ON_HOST(side, u_axil.max_valid_delay = 3);
      `ON_HOST(side, u_axil.max_ready_delay = 3);
      `ON_NODE(side, u_mac.set_tx_ready_random(rand_range(30, 90)));
      `ON_NODE(side, u_mac.rx_gap_pct = 10);
      note($sformatf("side %0d host latency read %0d write %0d", side, rd, wr));
    end
    u_link.a2b.wire_delay = rand_range(0, 500);
    u_link.b2a.wire_delay = rand_range(0, 500);
    t = traffic_default();
    t.nqp = 8;
    t.msgs = 10;
    t.ops = 4'b1111;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = `BSR_PMTU_4096;
    t.ipv6_mix = 1;
    t.signal_pct = 50;
    t.capture = 1;
    run_traffic(t, 1);
  endtask

  // Register values straight out of reset, read in the first cycles after it
  task automatic check_reset_values(input int side);
    bit [15:0] addrs[$];
    bit [31:0] want[$];
    bit [31:0] mask[$];
    bit [31:0] got[$];
    bit [1:0] resps[$];
    addrs = '{`BSR_REG_ID, `BSR_REG_VERSION, `BSR_REG_BUILD, `BSR_REG_CONTROL, `BSR_REG_STATUS,
              `BSR_REG_CTX_BASE_LO, `BSR_REG_CTX_BASE_HI, `BSR_REG_RESP_BASE_LO,
              `BSR_REG_RESP_BASE_HI, `BSR_REG_REC_CAP, `BSR_REG_QUANTUM, `BSR_REG_ACK_COALESCE,
              `BSR_REG_ENTROPY_SEED, `BSR_REG_CMD_QPN, `BSR_REG_CMD_ARG, `BSR_REG_CMD_STATUS,
              `BSR_REG_TBL_SELECT, `BSR_REG_TBL_INDEX, `BSR_REG_TBL_STATUS};
    want = '{`BSR_ID_VALUE, `BSR_VERSION, LINE_GBPS, 0, 0, 0, 0, 0, 0, `BSR_REC_CAP_RESET,
             `BSR_QUANTUM_RESET, `BSR_ACK_COALESCE_RESET, 0, 0, 0, 0, 0, 0, 0};
    foreach (addrs[k]) mask.push_back(32'hFFFF_FFFF);
    for (int k = 0; k < `BSR_TBL_WORDS; k++) begin
      addrs.push_back(`BSR_REG_TBL_DATA0 + 4 * k);
      want.push_back(0);
      mask.push_back(32'hFFFF_FFFF);
    end
    for (int k = 0; k < `BSR_CC_PARAMS; k++) begin
      addrs.push_back(`BSR_REG_CC_BASE + 4 * k);
      want.push_back(0);
      mask.push_back(32'hFFFF_FFFF);
    end
    for (int v = 0; v < `BSR_NUM_VEC; v++) begin
      addrs.push_back(`BSR_REG_MSIX_BASE + 16 * v + 12);
      want.push_back(1);
      mask.push_back(32'h1);
    end
    if (side == 0) u_a.u_host.u_axil.read32_pipelined(addrs, got, resps);
    else u_b.u_host.u_axil.read32_pipelined(addrs, got, resps);
    foreach (addrs[k]) begin
      if (resps[k] != `BSR_RESP_OKAY || (got[k] & mask[k]) != (want[k] & mask[k]))
        fail($sformatf("side %0d register %h reads %h resp %0d after reset, expected %h", side,
                       addrs[k], got[k], resps[k], want[k]));
    end
    note($sformatf("side %0d: %0d reset values checked", side, addrs.size()));
  endtask

  // A frame for a QP nobody created; it must be counted and dropped
  function automatic bytes_t stray_frame(bit [47:0] dst);
    roce_hdr_t h;
    h = roce_hdr_default();
    h.dst_mac = dst;
    h.opcode = OP_SEND_ONLY;
    h.dqpn = 24'h000055;
    h.ackreq = 1;
    h.psn = 24'h000010;
    return build_roce(h, random_bytes(32));
  endfunction

  // Accesses queued during reset go out in the first cycle after it
  task automatic first_cycle_accesses();
    u_a.u_mac.rx_at_reset_exit = 1;
    u_b.u_mac.rx_at_reset_exit = 1;
    u_a.u_mac.tx_ready_at_reset_exit = 1;
    u_b.u_mac.tx_ready_at_reset_exit = 1;
    u_a.u_mac.send_frame(stray_frame(MAC_A));
    u_b.u_mac.send_frame(stray_frame(MAC_B));
    fork
      check_reset_values(0);
      check_reset_values(1);

      // Write the seed's reset value, so that the write address channel is
      // busy in the first cycle too while every read still sees reset values
      u_a.u_host.u_axil.write32_expect(`BSR_REG_ENTROPY_SEED, 32'h0);
      u_b.u_host.u_axil.write32_expect(`BSR_REG_ENTROPY_SEED, 32'h0);
      begin
        @(negedge rst);
        @(posedge clk);
        #0;
        if (!u_a.rx_tvalid || !u_b.rx_tvalid) fail("no receive beat in the first cycle after reset");
        if (!u_a.axil_arvalid || !u_b.axil_arvalid) fail("no register read in the first cycle after reset");
        if (!u_a.axil_awvalid || !u_b.axil_awvalid) fail("no register write in the first cycle after reset");
        if (!u_a.tx_tready || !u_b.tx_tready) fail("transmit ready low in the first cycle after reset");
        if (!u_a.rx_tready || !u_b.rx_tready) fail("receive ready low in the first cycle after reset");
        u_a.u_mac.rx_at_reset_exit = 0;
        u_b.u_mac.rx_at_reset_exit = 0;
        u_a.u_mac.tx_ready_at_reset_exit = 0;
        u_b.u_mac.tx_ready_at_reset_exit = 0;
      end
      begin
        repeat (3) @(posedge clk);
        rst_req <= 1'b0;
      end
    join
  endtask

  task automatic check_stats_after_reset(input int side);
    int unsigned zero_stats[$];
    bit [31:0] v;
    zero_stats = '{`BSR_STAT_RX_BAD_FCS, `BSR_STAT_RX_BAD_ICRC, `BSR_STAT_RX_NO_ROOM,
                   `BSR_STAT_RX_RUNT, `BSR_STAT_TX_FRAMES, `BSR_STAT_TX_REQ, `BSR_STAT_TX_RSP,
                   `BSR_STAT_CQE, `BSR_STAT_EQE, `BSR_STAT_MSIX, `BSR_STAT_DMA_ERR, `BSR_STAT_QP_ERR};
    read_stat(side, `BSR_STAT_RX_FRAMES, v);
    if (v != 1) fail($sformatf("side %0d RX_FRAMES %0d after reset and one frame, expected 1", side, v));
    read_stat(side, `BSR_STAT_RX_DROP_QP, v);
    if (v != 1) fail($sformatf("side %0d RX_DROP_QP %0d for a frame to a QP in RESET, expected 1", side, v));
    foreach (zero_stats[k]) begin
      read_stat(side, zero_stats[k], v);
      if (v != 0) fail($sformatf("side %0d statistics counter %0d is %0d, expected 0", side, zero_stats[k], v));
    end
    `ON_HOST(side, reg_write(`BSR_REG_STAT_BASE + 4 * `BSR_STAT_RX_FRAMES, 32'h0));
    read_stat(side, `BSR_STAT_RX_FRAMES, v);
    if (v != 0) fail($sformatf("side %0d RX_FRAMES %0d after a write, expected 0", side, v));
  endtask

  task automatic test_reset();
    traffic_t t;
    bit [31:0] v;

    // Power-on reset, with accesses waiting for its end
    note("first reset");
    rst_req <= 1'b1;
    repeat (20) @(posedge clk);
    first_cycle_accesses();
    repeat (3000) @(posedge clk);
    check_stats_after_reset(0);
    check_stats_after_reset(1);

    // Unmapped and read-only registers
    u_a.u_host.u_axil.read32_expect(16'h0014, 0, `BSR_RESP_SLVERR);
    u_a.u_host.reg_write(`BSR_REG_ID, 32'h0);
    u_a.u_host.reg_read(`BSR_REG_ID, v);
    if (v != `BSR_ID_VALUE) fail($sformatf("ID %h after a write, expected it unchanged", v));

    // Reset in the middle of traffic
    note("traffic before the second reset");
    new_model();
    t = traffic_default();
    t.nqp = 4;
    t.msgs = 8;
    t.min_len = 2000;
    t.max_len = 8000;
    t.ops = 4'b1111;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    for (int unsigned i = 0; i < t.nqp; i++) begin
      make_messages(0, i, t);
      make_messages(1, i, t);
    end
    post_all(0);
    repeat (3000) @(posedge clk);
    poll_side(0);
    poll_side(1);
    note($sformatf("reset with %0d of %0d completions outstanding", model.pending_cqes(),
                   model.pending_cqes() + completions[0] + completions[1]));
    if (u_a.tx_frames + u_b.tx_frames == 0) fail("no frame was sent before the reset");
    reset_all(10, 0);
    first_cycle_accesses();
    repeat (3000) @(posedge clk);
    check_stats_after_reset(0);
    check_stats_after_reset(1);

    // Traffic again on new contexts
    note("traffic after the second reset");
    new_model();
    t.min_len = 0;
    t.max_len = 5000;
    run_traffic(t);
  endtask

  // SLVERR on a payload read, a placement write and a CQE write
  task automatic test_slverr();
    traffic_t t;
    bit [31:0] dma_err[2];
    bit [31:0] v;
    longint unsigned addr;
    cqe_t c;

    t = traffic_default();
    t.nqp = 3;
    t.msgs = 1;
    t.both_dirs = 0;
    setup_side(0);
    setup_side(1);
    u_a.u_host.add_cq(SPARE_CQN, 6);
    cq_list[0].push_back(SPARE_CQN);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);

    // Payload read error on the requester
    note("case 1: SLVERR on a payload read");
    t.min_len = 3000;
    t.max_len = 3000;
    t.ops = 4'b0001;
    make_messages(0, 0, t);
    addr = u_a.u_host.data_addr(send_list[0][QPN_A][0].laddr);
    u_a.u_host.u_mem.inject_errors(0, 1, `BSR_RESP_SLVERR, addr, addr + 3000);
    ignore_qp[1][QPN_B] = 1;
    foreach (watched[k]) model.mark_dont_care(watched[k].side, watched[k].lo, watched[k].hi - watched[k].lo);
    cqe_regions.delete();
    post_all(0);
    model.cqes.delete();
    c = '{default: '0};
    c.wr_id = send_list[0][QPN_A][0].wr_id;
    c.qpn = QPN_A;
    c.check_wr_id = 1;
    c.any_error = 1;
    c.idx_log = 16;
    model.expect_cqe(0, QPN_A, 0, c);
    drain(4000);
    note($sformatf("side a memory returned %0d error responses", u_a.u_host.u_mem.error_responses));
    if (u_a.u_host.u_mem.error_responses != 1) fail("the payload read error was not returned exactly once");
    read_stat(0, `BSR_STAT_DMA_ERR, dma_err[0]);
    if (dma_err[0] != 1) fail($sformatf("side a DMA_ERR %0d after one read error, expected 1", dma_err[0]));

    // Placement write error on the responder
    note("case 2: SLVERR on a placement write");
    send_list[0].delete();
    recv_list[1].delete();
    watched.delete();
    t.min_len = 2000;
    t.max_len = 2000;
    make_messages(0, 1, t);
    addr = u_b.u_host.data_addr(recv_list[1][QPN_B + 1][0].laddr);
    u_b.u_host.u_mem.inject_errors(1, 1, `BSR_RESP_SLVERR, addr, addr + 2000);
    foreach (watched[k]) model.mark_dont_care(watched[k].side, watched[k].lo, watched[k].hi - watched[k].lo);
    cqe_regions.delete();
    post_all(0);
    model.cqes.delete();
    c = '{default: '0};
    c.wr_id = send_list[0][QPN_A + 1][0].wr_id;
    c.qpn = QPN_A + 1;
    c.status = `BSR_ST_REM_OP_ERR;
    c.check_wr_id = 1;
    c.idx_log = 16;
    model.expect_cqe(0, QPN_A + 1, 0, c);
    c = '{default: '0};
    c.wr_id = recv_list[1][QPN_B + 1][0].wr_id;
    c.qpn = QPN_B + 1;
    c.any_error = 1;
    c.check_wr_id = 1;
    c.idx_log = 16;
    model.expect_cqe(1, QPN_B + 1, 1, c);
    drain(4000);
    note($sformatf("side b memory returned %0d error responses", u_b.u_host.u_mem.error_responses));
    if (u_b.u_host.u_mem.error_responses != 1) fail("the placement write error was not returned exactly once");
    read_stat(1, `BSR_STAT_DMA_ERR, dma_err[1]);
    if (dma_err[1] != 1) fail($sformatf("side b DMA_ERR %0d after one write error, expected 1", dma_err[1]));

    // CQE write error; only the counter is specified
    note("case 3: SLVERR on a CQE write");
    send_list[0].delete();
    recv_list[1].delete();
    watched.delete();
    t.min_len = 100;
    t.max_len = 100;
    qp_cfg[0][QPN_A + 2].send_cqn = SPARE_CQN;
    u_a.u_host.create_qp(qp_cfg[0][QPN_A + 2]);
    model.qps[0][QPN_A + 2].cfg.send_cqn = SPARE_CQN;
    make_messages(0, 2, t);
    addr = u_a.u_host.cq_rings[SPARE_CQN].base;
    u_a.u_host.u_mem.inject_errors(1, 1, `BSR_RESP_SLVERR, addr, addr + (`BSR_CQE_BYTES << 6));
    ignore_qp[0][QPN_A + 2] = 1;
    post_all(0);
    model.cqes.delete();
    c = '{default: '0};
    c.wr_id = recv_list[1][QPN_B + 2][0].wr_id;
    c.qpn = QPN_B + 2;
    c.byte_len = 100;
    c.opcode = `BSR_CQE_OP_RECV;
    c.check_wr_id = 1;
    c.check_len = 1;
    c.check_opcode = 1;
    c.idx_log = 16;
    model.expect_cqe(1, QPN_B + 2, 1, c);
    drain(4000);
    note($sformatf("side a memory returned %0d error responses", u_a.u_host.u_mem.error_responses));
    if (u_a.u_host.u_mem.error_responses != 2) fail("the CQE write error was not returned exactly once");
    read_stat(0, `BSR_STAT_DMA_ERR, v);
    if (v != 2) fail($sformatf("side a DMA_ERR %0d after a read and a CQE write error, expected 2", v));
    read_stat(0, `BSR_STAT_CQE, v);
    note($sformatf("side a CQE counter %0d, QP_ERR and EQEs after a CQE write error are not specified", v));
  endtask

  // RDMA Write goodput, 4 KB PMTU, 64 QPs, 1 us host latency
  task automatic test_write_rate();
    traffic_t t;
    int unsigned msgs;
    int unsigned len;
    longint unsigned total;
    longint unsigned start_cycle;
    longint unsigned start_wire;
    longint unsigned start_payload;
    longint unsigned end_cycle;
    real wire_pct;
    real payload_pct;

    msgs = 2;
    len = 16384;
    void'($value$plusargs("rate_msgs=%d", msgs));
    void'($value$plusargs("rate_len=%d", len));
    t = traffic_default();
    t.nqp = 64;
    t.msgs = msgs;
    t.min_len = len;
    t.max_len = len;
    t.ops = 4'b0100;
    t.pmtu_lo = `BSR_PMTU_4096;
    t.pmtu_hi = `BSR_PMTU_4096;
    t.both_dirs = 0;
    t.signal_pct = 0;
    t.unaligned = 0;
    u_a.u_host.u_mem.set_latency(480, 480);
    u_b.u_host.u_mem.set_latency(480, 480);
    u_a.shape_gbps = LINE_GBPS;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_4096, $urandom, $urandom);
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    total = longint'(t.nqp) * msgs * len;
    post_all(0);

    // Steady window from 15% to 75% of the payload
    wait (u_a.tx_payload_bytes >= total * 15 / 100);
    start_cycle = cycle;
    start_wire = u_a.tx_wire_bytes;
    start_payload = u_a.tx_payload_bytes;
    note("measurement window opens");
    wait (u_a.tx_payload_bytes >= total * 75 / 100);
    end_cycle = cycle;
    wire_pct = 100.0 * real'(u_a.tx_wire_bytes - start_wire) * 8.0 * 480.0e6 /
               (real'(end_cycle - start_cycle) * real'(LINE_GBPS) * 1.0e9);
    payload_pct = 100.0 * real'(u_a.tx_payload_bytes - start_payload) * 8.0 * 480.0e6 /
                  (real'(end_cycle - start_cycle) * real'(LINE_GBPS) * 1.0e9);
    note($sformatf("RDMA Write over %0d cycles: wire %0.2f%% of %0d Gb/s, payload %0.2f%%",
                   end_cycle - start_cycle, wire_pct, LINE_GBPS, payload_pct));
    if (wire_pct < 95.0) fail($sformatf("wire rate %0.2f%% is below the 95%% target", wire_pct));
    drain();
    check_memory();
  endtask

  // Post the prepared sends of one side without doorbells, and ring them later
  function automatic void post_sends_quiet(int side);
    sq_wqe_t side_sends[int unsigned][$];
    side_sends = send_list[side];
    foreach (side_sends[qpn]) begin
      sq_wqe_t list[$];
      list = side_sends[qpn];
      foreach (list[k]) begin
        `ON_HOST(side, post_send(qpn, list[k]));
        model.post_send(side, qpn, list[k]);
      end
    end
  endfunction

  task automatic ring_sends(input int side);
    sq_wqe_t side_sends[int unsigned][$];
    int unsigned qpns[$];
    side_sends = send_list[side];
    foreach (side_sends[qpn]) qpns.push_back(qpn);
    `ON_HOST(side, ring_sq_many(qpns));
  endtask

  // Receives go to the model at once, and to the host when the test says
  function automatic void post_recvs_model(int side);
    rq_wqe_t side_recvs[int unsigned][$];
    side_recvs = recv_list[side];
    foreach (side_recvs[qpn]) foreach (side_recvs[qpn][k]) model.post_recv(side, qpn, side_recvs[qpn][k]);
  endfunction

  task automatic post_recvs_host(input int side);
    rq_wqe_t side_recvs[int unsigned][$];
    side_recvs = recv_list[side];
    foreach (side_recvs[qpn]) begin
      foreach (side_recvs[qpn][k]) `ON_HOST(side, post_recv(qpn, side_recvs[qpn][k]));
      `ON_HOST(side, ring_rq(qpn));
    end
  endtask

  task automatic load_contexts(input int side, input int unsigned nqp);
    bit error;
    for (int unsigned i = 0; i < nqp; i++) `ON_HOST(side, command(qpn_of(side, i), `BSR_CMD_LOAD, 0, error));
  endtask

  // Every slot written once per pass of the ring over count entries
  function automatic void check_cqe_slots(int side, int unsigned cqn, int unsigned count);
    longint unsigned base;
    int unsigned log_entries;
    int unsigned bad = 0;
    int unsigned seen;
    int unsigned want;
    if (side == 0) begin
      base = u_a.u_host.cq_rings[cqn].base;
      log_entries = u_a.u_host.cq_rings[cqn].log;
    end else begin
      base = u_b.u_host.cq_rings[cqn].base;
      log_entries = u_b.u_host.cq_rings[cqn].log;
    end
    for (int unsigned slot = 0; slot < (1 << log_entries); slot++) begin
      for (int unsigned k = 0; k < `BSR_CQE_BYTES; k++) begin
        longint unsigned addr;
        addr = base + slot * `BSR_CQE_BYTES + k;
        if (side == 0) seen = u_a.u_host.u_mem.write_count.exists(addr) ? u_a.u_host.u_mem.write_count[addr] : 0;
        else seen = u_b.u_host.u_mem.write_count.exists(addr) ? u_b.u_host.u_mem.write_count[addr] : 0;
        want = (count >> log_entries) + (slot < count % (1 << log_entries) ? 1 : 0);
        if (seen != want) begin
          if (bad < 4) fail($sformatf("side %0d CQ %0d slot %0d byte %0d written %0d times, expected %0d", side,
                                      cqn, slot, k, seen, want));
          bad++;
          break;
        end
      end
    end
    note($sformatf("side %0d CQ %0d: %0d entries written, %0d slots wrong", side, cqn, count, bad));
  endfunction

  function automatic void count_cq_writes(int side, int unsigned cqn);
    longint unsigned base;
    longint unsigned bytes;
    if (side == 0) begin
      base = u_a.u_host.cq_rings[cqn].base;
      bytes = `BSR_CQE_BYTES << u_a.u_host.cq_rings[cqn].log;
      u_a.u_host.u_mem.count_writes(base, base + bytes);
    end else begin
      base = u_b.u_host.cq_rings[cqn].base;
      bytes = `BSR_CQE_BYTES << u_b.u_host.cq_rings[cqn].log;
      u_b.u_host.u_mem.count_writes(base, base + bytes);
    end
  endfunction

  function automatic int unsigned total_sends(int side);
    int unsigned n = 0;
    sq_wqe_t side_sends[int unsigned][$];
    side_sends = send_list[side];
    foreach (side_sends[qpn]) n += side_sends[qpn].size();
    return n;
  endfunction

  // More cold QPs than wait entries: doorbells on side b while side a's
  // Writes reach the same QPs, so both ports of b miss at once
  task automatic test_cold_qps();
    traffic_t t;
    bit [31:0] refused[2];
    t = traffic_default();
    t.nqp = 48;
    t.msgs = 2;
    t.max_len = 3000;
    t.ops = 4'b0100;
    t.capture = 1;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    for (int unsigned i = 0; i < t.nqp; i++) begin
      make_messages(0, i, t);
      make_messages(1, i, t);
    end
    post_sends_quiet(0);
    post_sends_quiet(1);
    model.acknowledge_everything();
    note($sformatf("%0d QPs a side, %0d completions expected", t.nqp, model.pending_cqes()));

    ring_sends(0);
    note("side a rang its doorbells");
    wait (u_link.a2b.delivered != 0);
    ring_sends(1);
    note("first Write reached side b, which rang its doorbells");
    drain();
    check_memory();
    note_stats("after the traffic");
    read_stat(0, `BSR_STAT_WAIT_REFUSED, refused[0]);
    read_stat(1, `BSR_STAT_WAIT_REFUSED, refused[1]);
    if (refused[0] == 0 || refused[1] == 0)
      fail($sformatf("WAIT_REFUSED is %0d and %0d, so the wait entries never ran out", refused[0], refused[1]));
    check_capture();
  endtask

  // ACK spacing from side b while side a's Write stream runs
  bit              gap_armed;
  int unsigned     gap_target;
  int unsigned     gap_requests;
  int unsigned     gap_acks;
  longint unsigned gap_last;
  longint unsigned gap_max;

  always @(posedge clk) begin
    if (gap_armed && gap_requests < gap_target) begin
      if (gap_requests != 0 && u_b.tx_tvalid && u_b.tx_tready && u_b.tx_tlast) begin
        if (cycle - gap_last > gap_max) gap_max = cycle - gap_last;
        gap_last = cycle;
        gap_acks++;
      end
      if (u_b.rx_tvalid && u_b.rx_tready && u_b.rx_tlast) begin
        if (gap_requests == 0) gap_last = cycle;
        gap_requests++;
        if (gap_requests == gap_target && cycle - gap_last > gap_max) gap_max = cycle - gap_last;
      end
    end
  end

  // One QP streams 4 KB Writes; an ACK must leave once per write latency
  task automatic test_ack_gap();
    traffic_t t;
    int unsigned msgs = 200;
    longint unsigned limit;
    bit [31:0] stat[`BSR_STAT_NUM];
    void'($value$plusargs("gap_msgs=%d", msgs));
    t = traffic_default();
    t.nqp = 1;
    t.msgs = msgs;
    t.min_len = 4096;
    t.max_len = 4096;
    t.ops = 4'b0100;
    t.both_dirs = 0;
    t.signal_pct = 0;
    t.unaligned = 0;
    t.capture = 1;
    ack_timeout_code = 2;
    setup_side(0);
    setup_side(1);
    connect(0, t, `BSR_PMTU_4096, $urandom, $urandom);
    make_messages(0, 0, t);
    limit = 2 * u_b.u_host.u_mem.write_latency + 500;
    gap_target = msgs;
    gap_armed = 1;
    post_all(0);
    wait (gap_requests == gap_target);
    note($sformatf("%0d Writes received, %0d ACKs sent meanwhile, largest gap %0d cycles (limit %0d)",
                   gap_requests, gap_acks, gap_max, limit));
    if (gap_max >= limit) fail($sformatf("no ACK for %0d cycles during the stream", gap_max));
    drain();
    check_memory();
    read_stats(0, stat);
    note($sformatf("side a:%s", stat_line(stat)));
    if (stat[`BSR_STAT_TIMEOUT] != 0 || stat[`BSR_STAT_RETRANSMIT] != 0)
      fail($sformatf("side a TIMEOUT %0d RETRANSMIT %0d, expected 0", stat[`BSR_STAT_TIMEOUT],
                     stat[`BSR_STAT_RETRANSMIT]));
    check_capture();
  endtask

  // Several QPs share one SRQ and complete to one CQ
  task automatic test_srq();
    traffic_t t;
    int unsigned spare = 16;
    int unsigned sends;
    int unsigned wqe_len;
    t = traffic_default();
    t.nqp = 8;
    t.msgs = 24;
    t.min_len = 0;
    t.max_len = 1500;
    t.ops = 4'b0011;
    t.both_dirs = 0;
    t.capture = 1;
    wqe_len = t.max_len;
    srq_side[1] = 1;
    setup_side(0);
    setup_side(1);
    u_b.u_host.add_srq(srq_number, 8, 24'd1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);

    // The per-QP receives become SRQ WQEs of one size
    recv_list[1].delete();
    sends = total_sends(0);
    for (int unsigned k = 0; k < sends + spare; k++) begin
      rq_wqe_t w;
      longint unsigned buffer;
      region_t r;
      buffer = alloc_data(1, wqe_len, $urandom % 64);
      w = '{wr_id: 64'h5100_0000_0000 + k, laddr: data_va(1, buffer), lkey: mr_key[1], len: wqe_len};
      u_b.u_host.post_srq(srq_number, w);
      model.post_srq(1, srq_number, w);
      r = '{side: 1, lo: buffer - 16, hi: buffer + wqe_len + 16};
      watched.push_back(r);
      cqe_regions[$sformatf("1/%0h", w.wr_id)].push_back(r);
    end
    u_b.u_host.ring_srq(srq_number);
    load_contexts(1, t.nqp);
    count_cq_writes(0, SEND_CQN);
    count_cq_writes(1, RECV_CQN);
    note($sformatf("%0d Sends from %0d QPs into SRQ %0d with %0d WQEs", sends, t.nqp, srq_number, sends + spare));

    post_all(0);
    drain();
    check_memory();
    note_stats("after the traffic");
    if (model.srq_consumed(1, srq_number) != sends)
      fail($sformatf("%0d SRQ WQEs consumed for %0d Sends", model.srq_consumed(1, srq_number), sends));
    check_cqe_slots(0, SEND_CQN, sends);
    check_cqe_slots(1, RECV_CQN, sends);
    check_capture();
  endtask

  // Sends reach a QP whose receive WQEs are posted but still being fetched
  task automatic test_rq_late();
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    t = traffic_default();
    t.nqp = 2;
    t.msgs = 32;
    t.min_len = 16;
    t.max_len = 900;
    t.ops = 4'b0011;
    t.both_dirs = 0;
    t.capture = 1;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) connect(i, t, `BSR_PMTU_1024, $urandom, $urandom);
    for (int unsigned i = 0; i < t.nqp; i++) make_messages(0, i, t);
    load_contexts(0, t.nqp);
    load_contexts(1, t.nqp);
    u_link.a2b.wire_delay = 300;
    repeat (2000) @(posedge clk);

    post_recvs_model(1);
    post_sends_quiet(0);
    model.acknowledge_everything();
    ring_sends(0);
    wait (u_link.a2b.frames_in != 0);
    post_recvs_host(1);
    note("receive doorbells rung as the first Send went on the wire");
    drain();
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    if (stat[1][`BSR_STAT_NAK_SEQ_TX] + stat[1][`BSR_STAT_RNR_TX] + stat[1][`BSR_STAT_NAK_ERR_TX] != 0)
      fail("side b sent NAKs");
    if (stat[0][`BSR_STAT_RETRANSMIT] + stat[0][`BSR_STAT_TIMEOUT] != 0) fail("side a retried");
    check_capture();
  endtask

  // Sends into an empty RQ draw RNR NAKs until the receives are posted
  task automatic test_rnr();
    traffic_t t;
    bit [31:0] rnr;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned waited = 0;
    t = traffic_default();
    t.nqp = 1;
    t.msgs = 16;
    t.min_len = 16;
    t.max_len = 900;
    t.ops = 4'b0011;
    t.both_dirs = 0;
    t.capture = 1;
    setup_side(0);
    setup_side(1);
    connect(0, t, `BSR_PMTU_1024, $urandom, $urandom);
    make_messages(0, 0, t);
    load_contexts(1, 1);

    post_recvs_model(1);
    post_sends_quiet(0);
    model.acknowledge_everything();
    ring_sends(0);
    do begin
      repeat (500) @(posedge clk);
      waited += 500;
      read_stat(1, `BSR_STAT_RNR_TX, rnr);
    end while (rnr < 2 && waited < 100000);
    note($sformatf("%0d RNR NAKs after %0d cycles, posting the receives", rnr, waited));
    if (rnr < 2) fail("fewer than two RNR NAKs while the RQ was empty");
    post_recvs_host(1);
    drain();
    check_memory();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    if (stat[1][`BSR_STAT_NAK_SEQ_TX] != 0) fail($sformatf("side b sent %0d NAK-sequence", stat[1][`BSR_STAT_NAK_SEQ_TX]));
    if (stat[1][`BSR_STAT_NAK_ERR_TX] != 0) fail("side b sent error NAKs");
    if (stat[0][`BSR_STAT_QP_ERR] + stat[1][`BSR_STAT_QP_ERR] != 0) fail("a QP moved to ERR");
    if (stat[0][`BSR_STAT_RNR_RX] == 0) fail("side a saw no RNR NAK");
    check_capture(1);
  endtask

  // More active QPs than ways in one cache set
  task automatic test_evict();
    traffic_t t;
    bit [31:0] evict[2];
    t = traffic_default();
    t.nqp = 16;
    t.msgs = 6;
    t.max_len = 5000;
    t.ops = 4'b1111;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = `BSR_PMTU_4096;
    t.signal_pct = 70;
    t.capture = 1;
    qpn_stride = 128;
    run_traffic(t, 1);
    read_stat(0, `BSR_STAT_CTX_EVICT, evict[0]);
    read_stat(1, `BSR_STAT_CTX_EVICT, evict[1]);
    if (evict[0] == 0 || evict[1] == 0)
      fail($sformatf("CTX_EVICT is %0d and %0d, so no context was written back", evict[0], evict[1]));
  endtask

  // Corrupted frames that reached the far side, duplicates counted twice
  function automatic int unsigned corrupted_arrivals(int side_from);
    int unsigned n = 0;
    string fates[$];
    if (side_from == 0) fates = u_link.a2b.fate_log;
    else fates = u_link.b2a.fate_log;
    foreach (fates[k]) begin
      if (fates[k].len() < 7 || fates[k].substr(0, 6) != "corrupt") continue;
      n += 1;
      for (int c = 0; c + 4 <= fates[k].len(); c++)
        if (fates[k].substr(c, c + 3) == "+dup") n += 1;
    end
    return n;
  endfunction

  function automatic void note_link();
    note($sformatf("link a>b: %0d frames, %0d dropped, %0d duplicated, %0d corrupted", u_link.a2b.frames_in,
                   u_link.a2b.dropped, u_link.a2b.duplicated, u_link.a2b.corrupted));
    note($sformatf("link b>a: %0d frames, %0d dropped, %0d duplicated, %0d corrupted", u_link.b2a.frames_in,
                   u_link.b2a.dropped, u_link.b2a.duplicated, u_link.b2a.corrupted));
  endfunction

  // Recovery counters, bad ICRC counts against the link and no QP in ERR
  task automatic check_recovery(input bit [31:0] stat[2][`BSR_STAT_NUM]);
    for (int side = 0; side < 2; side++) begin
      int unsigned bad;
      bad = corrupted_arrivals(1 - side);
      note($sformatf("side %0d: RETRANSMIT %0d TIMEOUT %0d NAK_SEQ_TX %0d NAK_RX %0d RNR_RX %0d RX_DUP %0d RX_OOS %0d RX_BAD_ICRC %0d",
                     side, stat[side][`BSR_STAT_RETRANSMIT], stat[side][`BSR_STAT_TIMEOUT],
                     stat[side][`BSR_STAT_NAK_SEQ_TX], stat[side][`BSR_STAT_NAK_RX], stat[side][`BSR_STAT_RNR_RX],
                     stat[side][`BSR_STAT_RX_DUP], stat[side][`BSR_STAT_RX_OOS], stat[side][`BSR_STAT_RX_BAD_ICRC]));
      if (stat[side][`BSR_STAT_RX_BAD_ICRC] != bad)
        fail($sformatf("side %0d RX_BAD_ICRC %0d, the link corrupted %0d frames to it", side,
                       stat[side][`BSR_STAT_RX_BAD_ICRC], bad));
      if (stat[side][`BSR_STAT_QP_ERR] != 0) fail($sformatf("side %0d QP_ERR %0d", side, stat[side][`BSR_STAT_QP_ERR]));
      if (stat[side][`BSR_STAT_NAK_ERR_TX] != 0) fail($sformatf("side %0d sent error NAKs", side));
    end
  endtask

  // Mixed traffic over a link that drops, duplicates and corrupts frames
  task automatic test_lossy(input bit near_wrap);
    traffic_t t;
    bit [31:0] stat[2][`BSR_STAT_NUM];
    int unsigned seed = 1;
    int unsigned sends[2];
    void'($value$plusargs("link_seed=%d", seed));
    u_link.a2b.reseed(seed);
    u_link.b2a.reseed(seed * 7 + 3);
    u_link.a2b.set_rates(10000, 10000, 5000, 0);
    u_link.b2a.set_rates(10000, 10000, 5000, 0);
    t = traffic_default();
    t.nqp = near_wrap ? 4 : 8;
    t.msgs = near_wrap ? 10 : 12;
    t.min_len = near_wrap ? 600 : 0;
    t.max_len = near_wrap ? 5000 : 9000;
    t.ops = 4'b1111;
    t.pmtu_lo = `BSR_PMTU_256;
    t.pmtu_hi = near_wrap ? `BSR_PMTU_1024 : `BSR_PMTU_4096;
    t.psn_near_wrap = near_wrap;
    t.ipv6_mix = 1;
    t.signal_pct = 60;
    setup_side(0);
    setup_side(1);
    for (int unsigned i = 0; i < t.nqp; i++) begin
      bit [23:0] psn_a;
      bit [23:0] psn_b;
      psn_a = near_wrap ? 24'hFFFFFF - ($urandom % 8) : $urandom;
      psn_b = near_wrap ? 24'hFFFFFF - ($urandom % 8) : $urandom;
      connect(i, t, rand_range(t.pmtu_lo, t.pmtu_hi), psn_a, psn_b);
    end
    for (int unsigned i = 0; i < t.nqp; i++) begin
      make_messages(0, i, t);
      make_messages(1, i, t);
    end
    count_cq_writes(0, RECV_CQN);
    count_cq_writes(1, RECV_CQN);
    for (int side = 0; side < 2; side++) begin
      rq_wqe_t side_recvs[int unsigned][$];
      side_recvs = recv_list[side];
      sends[side] = 0;
      foreach (side_recvs[qpn]) sends[side] += side_recvs[qpn].size();
    end
    post_all(1);
    drain(4000);
    check_memory();
    note_link();
    read_stats(0, stat[0]);
    read_stats(1, stat[1]);
    note($sformatf("side a:%s", stat_line(stat[0])));
    note($sformatf("side b:%s", stat_line(stat[1])));
    check_recovery(stat);

    // Every receive WQE consumed once: one CQE slot each, no other slot written
    check_cqe_slots(0, RECV_CQN, sends[0]);
    check_cqe_slots(1, RECV_CQN, sends[1]);
    if (u_link.a2b.dropped + u_link.b2a.dropped == 0) fail("the link dropped nothing");
    check_capture(1);
  endtask

  // One message of one kind and length from a to b, with faults set by the caller
  task automatic directed_message(input string what, input int unsigned op, input int unsigned len,
                                  output bit [31:0] delta[2][`BSR_STAT_NUM]);
    traffic_t one;
    bit [31:0] start[2][`BSR_STAT_NUM];
    bit [31:0] finish[2][`BSR_STAT_NUM];
    read_stats(0, start[0]);
    read_stats(1, start[1]);
    one = traffic_default();
    one.msgs = 1;
    one.min_len = len;
    one.max_len = len;
    one.ops = 4'b0001 << op;
    one.unaligned = 1;
    send_list[0].delete();
    recv_list[1].delete();
    make_messages(0, 0, one);
    post_all(0);
    drain(3000);
    read_stats(0, finish[0]);
    read_stats(1, finish[1]);
    for (int side = 0; side < 2; side++)
      for (int k = 0; k < `BSR_STAT_NUM; k++) delta[side][k] = finish[side][k] - start[side][k];
    note($sformatf("%s: a RETRANSMIT +%0d TIMEOUT +%0d NAK_RX +%0d RX_RSP +%0d, b NAK_SEQ_TX +%0d RX_DUP +%0d RX_OOS +%0d RX_BAD_ICRC +%0d TX_RSP +%0d",
                   what, delta[0][`BSR_STAT_RETRANSMIT], delta[0][`BSR_STAT_TIMEOUT],
                   delta[0][`BSR_STAT_NAK_RX], delta[0][`BSR_STAT_RX_RSP], delta[1][`BSR_STAT_NAK_SEQ_TX],
                   delta[1][`BSR_STAT_RX_DUP], delta[1][`BSR_STAT_RX_OOS], delta[1][`BSR_STAT_RX_BAD_ICRC],
                   delta[1][`BSR_STAT_TX_RSP]));
    if (model.pending_cqes() != 0) fail($sformatf("%s: %0d completions missing", what, model.pending_cqes()));
  endtask

  // Faults placed on chosen frames, one message at a time
  task automatic test_lossy_directed();
    traffic_t t;
    bit [31:0] d[2][`BSR_STAT_NUM];
    int unsigned base_a;
    int unsigned base_b;
    t = traffic_default();
    t.msgs = 16;
    setup_side(0);
    setup_side(1);
    connect(0, t, `BSR_PMTU_1024, $urandom, $urandom);

    // Lose the first packet of a three-packet Send
    base_a = u_link.a2b.frames_in;
    u_link.a2b.drop_frame(base_a);
    directed_message("first packet of a Send dropped", `BSR_WQE_SEND, 3000, d);
    if (d[0][`BSR_STAT_RETRANSMIT] == 0) fail("Send: no rewind after its first packet was lost");

    // Lose the middle packet of a three-packet Write
    base_a = u_link.a2b.frames_in;
    u_link.a2b.drop_frame(base_a + 1);
    directed_message("middle packet of a Write dropped", `BSR_WQE_WRITE, 2500, d);
    if (d[0][`BSR_STAT_RETRANSMIT] == 0) fail("Write: no rewind after its middle packet was lost");
    if (d[1][`BSR_STAT_NAK_SEQ_TX] == 0) fail("Write: no NAK-sequence for the packet after the gap");

    // Lose the only ACK of a one-packet Send
    base_b = u_link.b2a.frames_in;
    u_link.b2a.drop_frame(base_b);
    directed_message("ACK dropped", `BSR_WQE_SEND_IMM, 700, d);
    if (d[1][`BSR_STAT_TX_RSP] != d[0][`BSR_STAT_RX_RSP] + 1 || d[1][`BSR_STAT_NAK_SEQ_TX] != 0)
      fail("ACK case: the dropped frame was not the ACK");
    if (d[0][`BSR_STAT_TIMEOUT] == 0) fail("ACK case: no timeout after the lost ACK");
    if (d[1][`BSR_STAT_RX_DUP] == 0) fail("ACK case: the resent request was not seen as a duplicate");

    // Lose the first request and the NAK-sequence that the second one draws
    base_a = u_link.a2b.frames_in;
    base_b = u_link.b2a.frames_in;
    u_link.a2b.drop_frame(base_a);
    u_link.b2a.drop_frame(base_b);
    directed_message("NAK-sequence dropped", `BSR_WQE_WRITE_IMM, 3000, d);
    if (d[1][`BSR_STAT_NAK_SEQ_TX] == 0 || d[0][`BSR_STAT_NAK_RX] >= d[1][`BSR_STAT_NAK_SEQ_TX])
      fail("NAK case: the dropped response was not a NAK-sequence");
    if (d[0][`BSR_STAT_TIMEOUT] == 0) fail("NAK case: no timeout after the lost NAK");

    // Deliver a request twice
    base_a = u_link.a2b.frames_in;
    u_link.a2b.dup_frame(base_a);
    directed_message("request duplicated", `BSR_WQE_SEND, 500, d);
    if (d[1][`BSR_STAT_RX_DUP] != 1) fail($sformatf("duplicate case: RX_DUP +%0d, expected 1", d[1][`BSR_STAT_RX_DUP]));
    if (d[0][`BSR_STAT_RETRANSMIT] + d[0][`BSR_STAT_TIMEOUT] != 0) fail("duplicate case: the requester retried");

    // Corrupt the ICRC of the first packet of a two-packet Send
    base_a = u_link.a2b.frames_in;
    u_link.a2b.corrupt_frame(base_a);
    directed_message("request ICRC corrupted", `BSR_WQE_SEND_IMM, 1500, d);
    if (d[1][`BSR_STAT_RX_BAD_ICRC] != 1)
      fail($sformatf("ICRC case: RX_BAD_ICRC +%0d, expected 1", d[1][`BSR_STAT_RX_BAD_ICRC]));
    if (d[0][`BSR_STAT_RETRANSMIT] == 0) fail("ICRC case: no rewind after the corrupted packet");

    model.acknowledge_everything();
    check_memory();
    note_link();
    note_stats("after the cases");
    check_capture(1);
  endtask

  `include "tests_b2b_err.svh"
  `include "tests_b2b_mix.svh"
  `include "tests_rq_load.svh"
  `include "tests_srq_limit.svh"
  `include "tests_records.svh"
  `include "tests_loops.svh"
  `include "tests_progress.svh"
  `include "tests_rates.svh"

  // Test sequence
  initial begin
    #0;
    new_model();
    if (test_name != "top_reset") begin
      note("reset");
      reset_all(20);
      repeat (5) @(posedge clk);
    end
    case (test_name)
      "top_reset": test_reset();
      "top_send_basic": test_send_basic();
      "top_send_imm_write": test_send_imm_write();
      "top_psn_wrap": test_psn_wrap();
      "top_random_backpressure": test_random_backpressure();
      "top_slverr": test_slverr();
      "top_write_rate": test_write_rate();
      "top_cold_qps": test_cold_qps();
      "top_ack_gap": test_ack_gap();
      "top_srq": test_srq();
      "top_rq_late": test_rq_late();
      "top_rnr": test_rnr();
      "top_evict": test_evict();
      "top_lossy": test_lossy(0);
      "top_lossy_directed": test_lossy_directed();
      "top_psn_wrap_lossy": test_lossy(1);
      "top_err_fw_recreate": test_err_fw_recreate();
      "top_err_evict_timer": test_err_evict_timer();
      "top_cc_rate": test_cc_rate();
      "top_cc_pacing": test_cc_pacing();
      "top_stats_lossy": test_stats_lossy();
      "top_b2b_mix": test_b2b_mix();
      "top_soak_b2b": test_soak_b2b();
      "top_qp_rate": test_qp_rate();
      "top_cc_pacing_many": test_cc_pacing_many();
      "top_rq_many": test_rq_many();
      "top_rq_refill": test_rq_refill();
      "top_rq_evict": test_rq_evict();
      "top_srq_many": test_srq_many();
      "top_rq_flush_busy": test_rq_flush_busy();
      "top_srq_limit": test_srq_limit();
      "top_srq_limit_burst": test_srq_limit_burst();
      "top_srq_limit_eq": test_srq_limit_eq();
      "top_srq_limit_flush": test_srq_limit_flush();
      "top_srq_limit_lossy": test_srq_limit_lossy();
      "top_srq_limit_rnr": test_srq_limit_rnr();
      "top_rec_fill": test_rec_fill();
      "top_rec_cap_max": test_rec_cap_max();
      "top_rec_gbn_lossy": test_rec_gbn_lossy();
      "top_rec_flush": test_rec_flush();
      "top_rec_cq_hold": test_rec_cq_hold();
      "top_loop_tx": test_loop_tx();
      "top_loop_evict": test_loop_evict();
      "top_progress_tx_loop": test_progress_tx_loop();
      "top_progress_comp_events": test_progress_comp_events();
      "top_progress_grant_back": test_progress_grant_back();
      "top_progress_comp_refused": test_progress_comp_refused();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    if (u_a.u_host.errors + u_b.u_host.errors != 0)
      fail($sformatf("%0d register access errors", u_a.u_host.errors + u_b.u_host.errors));
    if (model.errors != 0) fail($sformatf("%0d model errors", model.errors));
    finish_test();
  end

endmodule
