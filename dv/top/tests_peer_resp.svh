// Responder Read and Atomic tests

  // Response the engine owes the peer
  typedef struct {
    int unsigned qpn;
    pkt_t        pkt;
    bytes_t      data;
    int          order;
    bit          has_alt;
    bytes_t      alt;
  } rd_want_t;

  rd_want_t        rd_want[$];
  int unsigned     rd_engine_qpn[int unsigned];
  bit [23:0]       rd_next_psn[int unsigned];
  bit [23:0]       rd_last_ack[int unsigned];
  bit              rd_acked[int unsigned];
  bit [23:0]       rd_ack_due[int unsigned];
  int unsigned     rd_frames;
  int unsigned     rd_acks;
  int unsigned     rd_alt_seen;
  int unsigned     rd_model_seen;
  longint unsigned rd_watch_addr[$];
  int unsigned     rd_watch_len[$];
  longint unsigned rd_targets[$];
  int unsigned     rd_target_writes[longint unsigned];
  bytes_t          rd_none;

  // Response-ring entries each QP should hold, oldest first
  typedef struct {
    bit [23:0] first_psn;
    bit [23:0] last_psn;
    bit        atomic;
    bit [7:0]  opcode;
    bit [63:0] original;
    bit        has_original;
    bit [63:0] va;
    bit [31:0] rkey;
    bit [31:0] length;
    bit [63:0] swap_add;
    bit [63:0] compare;
  } rd_entry_t;

  rd_entry_t       rd_ring_log[int unsigned][$];

  localparam bit [23:0] RD_PEER_QPN_BASE = 24'h000300;
  localparam bit [7:0]  RD_NAK_ACCESS = 8'h62;
  localparam bit [7:0]  RD_NAK_INVALID = 8'h61;
  localparam bit [7:0]  RD_NAK_OPERATION = 8'h63;
  localparam int unsigned RD_RING_AREA = 2048;
  localparam int unsigned RD_ENTRY_BYTES = 64;

  // QP on the engine answering a peer QP
  task automatic rd_open_qp(input int unsigned qpn, input int unsigned pmtu_code, input bit [3:0] access = 4'b1110,
                            input int unsigned max_ird = 16, input int unsigned rq_log = 4);
    qp_cfg_t cfg;
    cfg = peer_cfg(qpn, RD_PEER_QPN_BASE + qpn);
    cfg.pmtu_code = pmtu_code;
    cfg.access = access;
    cfg.max_ird = max_ird;
    cfg.rq_log = rq_log;
    cfg.sq_psn = $urandom;
    cfg.rq_psn = $urandom;
    u_dut.u_host.create_qp(cfg);
    u_dut.u_host.zero(u_dut.u_host.RESP_BASE + longint'(qpn) * RD_RING_AREA, RD_RING_AREA);
    model.add_qp(0, cfg);
    rd_engine_qpn[RD_PEER_QPN_BASE + qpn] = qpn;
    rd_next_psn[qpn] = cfg.rq_psn;
    note($sformatf("QP %0h: PMTU %0d, rights %b, IRD %0d, first PSN %h", qpn, pmtu_bytes(pmtu_code), access,
                   max_ird, cfg.rq_psn));
  endtask

  // Source data in host memory, returned as a virtual address
  function automatic bit [63:0] rd_buffer(int unsigned length, int unsigned misalign = 0);
    longint unsigned addr;
    bytes_t data;
    addr = u_dut.u_host.alloc_data(length, misalign);
    data = random_bytes(length);
    u_dut.u_host.load(addr, data);
    model.load(0, addr, data);
    return u_dut.u_host.data_va(addr);
  endfunction

  // Atomic target with its initial value, watched by the write checker
  function automatic bit [63:0] rd_target(bit [63:0] value);
    longint unsigned addr;
    bytes_t data;
    addr = u_dut.u_host.alloc_data(8, 0);
    data = model.bytes_of(value);
    u_dut.u_host.load(addr, data);
    model.load(0, addr, data);
    rd_watch_addr.push_back(addr);
    rd_watch_len.push_back(8);
    rd_targets.push_back(addr);
    rd_target_writes[addr] = 0;
    u_dut.u_dut.u_atomic_check.expect_target(addr, 0);
    return u_dut.u_host.data_va(addr);
  endfunction

  function automatic void rd_queue(int unsigned qpn, pkt_t resp[$], bytes_t data[$]);
    int order;
    order = model.resp_injected - 1;
    foreach (resp[i]) begin
      rd_want_t w;
      w.qpn = qpn;
      w.pkt = resp[i];
      w.data = data[i];
      w.order = order;
      w.has_alt = 0;
      rd_want.push_back(w);
    end
  endfunction

  function automatic roce_hdr_t rd_header(int unsigned qpn, bit [7:0] opcode, bit [23:0] psn);
    roce_hdr_t h;
    h = peer_header(qpn, opcode, psn);
    h.ackreq = 1;
    return h;
  endfunction

  // Peer requests
  function automatic void rd_read_at(int unsigned qpn, bit [23:0] psn, bit [63:0] va, bit [31:0] rkey,
                                     bit [31:0] length);
    roce_hdr_t h;
    pkt_t resp[$];
    bytes_t data[$];
    h = rd_header(qpn, OP_READ_REQUEST, psn);
    h.va = va;
    h.rkey = rkey;
    h.dmalen = length;
    model.peer_read(0, qpn, psn, va, rkey, length, resp, data);
    rd_queue(qpn, resp, data);
    if (resp.size() != 0 && resp[0].opcode != OP_ACKNOWLEDGE) begin
      rd_next_psn[qpn] = psn + resp.size();
      rd_ring_log[qpn].push_back('{psn, psn + resp.size() - 1, 0, OP_READ_REQUEST, 64'd0, 0, va, rkey, length,
                                   64'd0, 64'd0});
    end
    u_link.b2a.inject(build_roce(h, rd_none));
  endfunction

  function automatic void rd_read(int unsigned qpn, bit [63:0] va, bit [31:0] length, bit [31:0] rkey = 0);
    rd_read_at(qpn, rd_next_psn[qpn], va, rkey == 0 ? mr_key : rkey, length);
  endfunction

  function automatic bit rd_duplicate_read(int unsigned qpn, bit [23:0] psn, bit [63:0] va, bit [31:0] length);
    roce_hdr_t h;
    pkt_t resp[$];
    bytes_t data[$];
    bit matched;
    h = rd_header(qpn, OP_READ_REQUEST, psn);
    h.va = va;
    h.rkey = mr_key;
    h.dmalen = length;
    matched = model.peer_duplicate_read(0, qpn, psn, va, mr_key, length, resp, data);
    rd_queue(qpn, resp, data);
    u_link.b2a.inject(build_roce(h, rd_none));
    return matched;
  endfunction

  function automatic bytes_t rd_atomic_at(int unsigned qpn, bit [23:0] psn, bit [7:0] opcode, bit [63:0] va,
                                          bit [63:0] swap_add, bit [63:0] compare, bit [31:0] rkey = 0);
    roce_hdr_t h;
    pkt_t resp[$];
    bytes_t data[$];
    longint unsigned addr;
    bytes_t old_value;
    h = rd_header(qpn, opcode, psn);
    h.va = va;
    h.rkey = rkey == 0 ? mr_key : rkey;
    h.swap_add = swap_add;
    h.compare = compare;
    addr = u_dut.u_host.data_addr(va);
    for (int i = 0; i < 8; i++) old_value.push_back(model.src_byte(0, addr + i));
    model.peer_atomic(0, qpn, opcode, psn, va, h.rkey, swap_add, compare, resp, data);
    rd_queue(qpn, resp, data);
    if (resp.size() != 0 && resp[0].opcode == OP_ATOMIC_ACKNOWLEDGE) begin
      bit [63:0] original;
      for (int i = 0; i < 8; i++) original[8 * i +: 8] = data[0][i];
      rd_next_psn[qpn] = psn + 1;
      rd_ring_log[qpn].push_back('{psn, psn, 1, opcode, original, 1, va, h.rkey, 32'd0, swap_add, compare});

      // A Compare-and-Swap that does not match writes nothing
      if (rd_target_writes.exists(addr) && (opcode == OP_FETCH_ADD || old_value == model.bytes_of(compare))) begin
        u_dut.u_dut.u_atomic_check.add_target_write(addr);
        rd_target_writes[addr]++;
      end
    end
    u_link.b2a.inject(build_roce(h, rd_none));
    return resp.size() != 0 ? data[0] : rd_none;
  endfunction

  function automatic bytes_t rd_atomic(int unsigned qpn, bit [7:0] opcode, bit [63:0] va, bit [63:0] swap_add,
                                       bit [63:0] compare = 0);
    return rd_atomic_at(qpn, rd_next_psn[qpn], opcode, va, swap_add, compare);
  endfunction

  function automatic bit rd_duplicate_atomic(int unsigned qpn, bit [23:0] psn, bit [7:0] opcode, bit [63:0] va,
                                             bit [63:0] swap_add, bit [63:0] compare = 0);
    roce_hdr_t h;
    pkt_t resp[$];
    bytes_t data[$];
    bit matched;
    h = rd_header(qpn, opcode, psn);
    h.va = va;
    h.rkey = mr_key;
    h.swap_add = swap_add;
    h.compare = compare;
    matched = model.peer_duplicate_atomic(0, qpn, psn, resp, data);
    rd_queue(qpn, resp, data);
    u_link.b2a.inject(build_roce(h, rd_none));
    return matched;
  endfunction

  // Send Only into a posted receive WQE, and Write Only
  function automatic void rd_post_recv(int unsigned qpn, int unsigned count, int unsigned length);
    for (int unsigned k = 0; k < count; k++) begin
      rq_wqe_t r;
      longint unsigned addr;
      addr = u_dut.u_host.alloc_data(length, 0);
      r = '{wr_id: 64'hE000_0000 + qpn * 256 + k, laddr: u_dut.u_host.data_va(addr), lkey: mr_key, len: length};
      u_dut.u_host.post_recv(qpn, r);
      model.post_recv(0, qpn, r);
      rd_watch_addr.push_back(addr);
      rd_watch_len.push_back(length);
    end
  endfunction

  function automatic void rd_send(int unsigned qpn, int unsigned length);
    roce_hdr_t h;
    pkt_t p;
    bytes_t payload;
    payload = random_bytes(length);
    h = rd_header(qpn, OP_SEND_ONLY, rd_next_psn[qpn]);
    p = '{default: '0};
    p.opcode = OP_SEND_ONLY;
    p.psn = h.psn;
    p.ackreq = 1;
    p.dqpn = qpn;
    model.resp_note_request(0, qpn, h.psn);
    model.peer_request(0, qpn, p, payload);
    rd_ack_due[qpn] = h.psn;
    rd_next_psn[qpn] = h.psn + 1;
    u_link.b2a.inject(build_roce(h, payload));
  endfunction

  function automatic void rd_write(int unsigned qpn, bit [63:0] va, int unsigned length);
    roce_hdr_t h;
    bytes_t payload;
    payload = random_bytes(length);
    h = rd_header(qpn, OP_WRITE_ONLY, rd_next_psn[qpn]);
    h.va = va;
    h.rkey = mr_key;
    h.dmalen = length;
    model.peer_write_only(0, qpn, h.psn, va, mr_key, payload);
    rd_watch_addr.push_back(u_dut.u_host.data_addr(va));
    rd_watch_len.push_back(length);
    rd_ack_due[qpn] = h.psn;
    rd_next_psn[qpn] = h.psn + 1;
    u_link.b2a.inject(build_roce(h, payload));
  endfunction

  function automatic string rd_want_text(rd_want_t w);
    return $sformatf("QP %0h op %02h psn %h syndrome %02h msn %0d, %0d bytes", w.qpn, w.pkt.opcode, w.pkt.psn,
                     w.pkt.syndrome, w.pkt.msn, w.data.size());
  endfunction

  // Check one engine frame against the responses owed and the model's ACK table
  function automatic void rd_check_frame(bsr_tb_frame f);
    roce_hdr_t h;
    bytes_t payload;
    string error;
    int unsigned qpn;
    int index;
    rd_want_t w;
    bit [23:0] msn_now;

    rd_frames++;
    if (!parse_roce(f.data, h, payload, error)) begin
      fail($sformatf("engine frame is not RoCEv2: %s", error));
      return;
    end
    if (roce_icrc(f.data) != h.icrc) fail($sformatf("engine frame has a bad ICRC: %s", roce_summary(f.data)));
    if (h.dst_mac != PEER_MAC || h.src_mac != ENGINE_MAC || h.ip4_dst != PEER_IP || h.ip4_src != ENGINE_IP ||
        h.pkey != `BSR_DEFAULT_PKEY || h.ttl != 64 || h.ip_flags != 3'b010 || h.udp_dport != 4791)
      fail($sformatf("engine frame header differs from the context: %s", roce_summary(f.data)));
    if (!rd_engine_qpn.exists(h.dqpn)) begin
      fail($sformatf("engine frame to unknown QP %h: %s", h.dqpn, roce_summary(f.data)));
      return;
    end
    qpn = rd_engine_qpn[h.dqpn];
    msn_now = model.qps[0][qpn].msn;

    // Check plain ACKs against the model's MSN and the responses still owed
    if (h.opcode == OP_ACKNOWLEDGE && h.syndrome[7:5] == `BSR_SYN_ACK) begin
      longint msn;
      int order;
      rd_acks++;
      msn = model.msn_for_ack(0, qpn, h.psn);
      if (msn < 0) fail($sformatf("QP %0h ACK at PSN %h, where no request ends", qpn, h.psn));
      else if (msn != h.msn) fail($sformatf("QP %0h ACK at PSN %h has MSN %0d, the model has %0d", qpn, h.psn, h.msn, msn));
      if (rd_acked.exists(qpn) && rd_acked[qpn] && !psn_le(rd_last_ack[qpn], h.psn))
        fail($sformatf("QP %0h ACK at PSN %h goes back from %h", qpn, h.psn, rd_last_ack[qpn]));
      order = model.resp_request_order(0, qpn, h.psn);
      foreach (rd_want[i]) begin
        if (rd_want[i].qpn == qpn && order >= 0 && rd_want[i].order < order) begin
          fail($sformatf("QP %0h ACK at PSN %h left before the earlier response %s", qpn, h.psn,
                         rd_want_text(rd_want[i])));
          break;
        end
      end
      rd_acked[qpn] = 1;
      rd_last_ack[qpn] = h.psn;
      return;
    end

    // Match responses and NAKs to the next one owed on the QP
    index = -1;
    foreach (rd_want[i]) begin
      if (rd_want[i].qpn == qpn) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      fail($sformatf("QP %0h: unexpected %s, syndrome %02h", qpn, roce_summary(f.data), h.syndrome));
      return;
    end
    w = rd_want[index];
    rd_want.delete(index);
    if (h.opcode != w.pkt.opcode || h.psn != w.pkt.psn) begin
      fail($sformatf("QP %0h: engine sent op %02h psn %h syndrome %02h, expected %s", qpn, h.opcode, h.psn,
                     h.syndrome, rd_want_text(w)));
      return;
    end
    if (op_has_aeth(h.opcode)) begin
      if (h.opcode == OP_ATOMIC_ACKNOWLEDGE ? h.syndrome[7:5] != `BSR_SYN_ACK : h.syndrome != w.pkt.syndrome)
        fail($sformatf("QP %0h PSN %h: syndrome %02h, expected %02h", qpn, h.psn, h.syndrome, w.pkt.syndrome));
      if (!psn_le(w.pkt.msn, h.msn) || !psn_le(h.msn, msn_now))
        fail($sformatf("QP %0h PSN %h op %02h: MSN %0d, expected %0d to %0d", qpn, h.psn, h.opcode, h.msn,
                       w.pkt.msn, msn_now));
    end
    if (h.opcode == OP_ATOMIC_ACKNOWLEDGE) begin
      bytes_t got;
      got = model.bytes_of(h.orig_data);
      if (payload.size() != 0) fail($sformatf("QP %0h atomic ACK carries %0d payload bytes", qpn, payload.size()));
      if (got == w.data) rd_model_seen++;
      else if (w.has_alt && got == w.alt) begin
        // the ring entry keeps the original of the order the engine took
        rd_alt_seen++;
        for (int k = rd_ring_log[qpn].size() - 1; k >= 0; k--) begin
          if (rd_ring_log[qpn][k].atomic && rd_ring_log[qpn][k].first_psn == h.psn) begin
            rd_ring_log[qpn][k].original = h.orig_data;
            break;
          end
        end
      end else fail($sformatf("QP %0h PSN %h: atomic original %h differs from the model", qpn, h.psn, h.orig_data));
    end else if (payload != w.data) begin
      int at;
      at = -1;
      foreach (payload[i]) if (i < w.data.size() && payload[i] != w.data[i] && at < 0) at = i;
      fail($sformatf("QP %0h PSN %h op %02h: %0d payload bytes, expected %0d, first difference at %0d", qpn, h.psn,
                     h.opcode, payload.size(), w.data.size(), at));
    end
    if (h.opcode inside {OP_READ_RESPONSE_LAST, OP_READ_RESPONSE_ONLY, OP_ATOMIC_ACKNOWLEDGE})
      model.resp_retire(0, qpn, h.psn);
  endfunction

  // Take frames until every owed response has come and the link stays quiet
  task automatic rd_drain(input string step, input int unsigned quiet_cycles = 3000,
                          input int unsigned limit = 60000);
    bsr_tb_frame f;
    int unsigned first_frame;
    first_frame = rd_frames;
    forever begin
      u_link.a2b.take(f, rd_want.size() != 0 ? limit : quiet_cycles);
      if (f == null) break;
      rd_check_frame(f);
      if (errors > 20) break;
    end
    if (rd_want.size() != 0)
      fail($sformatf("%s: %0d responses missing, the first %s", step, rd_want.size(), rd_want_text(rd_want[0])));
    foreach (rd_ack_due[qpn]) begin
      if (!rd_acked.exists(qpn) || !psn_le(rd_ack_due[qpn], rd_last_ack[qpn]))
        fail($sformatf("%s: QP %0h has no ACK for PSN %h", step, qpn, rd_ack_due[qpn]));
    end
    rd_want.delete();
    note($sformatf("%s: %0d frames checked, %0d in all, %0d ACKs", step, rd_frames - first_frame, rd_frames, rd_acks));
  endtask

  // Nothing on the wire for a while
  task automatic rd_quiet(input string step, input int unsigned cycles);
    bsr_tb_frame f;
    u_link.a2b.take(f, cycles);
    if (f != null) fail($sformatf("%s: engine sent %s", step, roce_summary(f.data)));
    else note($sformatf("%s: no frame for %0d cycles", step, cycles));
  endtask

  // Response rings in host memory, the last 16 entries of each QP written in turn from entry 0
  task automatic rd_check_rings();
    int unsigned checked = 0;
    foreach (rd_ring_log[qpn]) begin
      int unsigned total;
      total = rd_ring_log[qpn].size();
      for (int unsigned k = total > 16 ? total - 16 : 0; k < total; k++) begin
        rd_entry_t e;
        bit [511:0] got;
        longint unsigned addr;
        e = rd_ring_log[qpn][k];
        addr = u_dut.u_host.RESP_BASE + longint'(qpn) * RD_RING_AREA + (k % 16) * RD_ENTRY_BYTES;
        for (int i = 0; i < RD_ENTRY_BYTES; i++) got[8 * i +: 8] = u_dut.u_host.u_mem.read_byte(addr + i);
        if (got[23:0] != e.first_psn || got[24] != 1'b1 || got[25] != e.atomic || got[26] != e.has_original ||
            got[27] != 1'b0 || got[28] != (k / 16) % 2 || got[31:29] != 0 || got[55:32] != e.last_psn ||
            got[63:56] != e.opcode || got[127:64] != (e.has_original ? e.original : 64'd0) ||
            got[191:128] != e.va || got[223:192] != e.rkey || got[255:224] != e.length ||
            (e.atomic && (got[319:256] != e.swap_add || got[383:320] != e.compare)) || got[415:408] != 0 ||
            got[511:416] != 0)
          fail($sformatf("QP %0h ring entry %0d is %h, expected first %h last %h atomic %0d op %02h original %h va %h rkey %h length %0d",
                         qpn, k % 16, got, e.first_psn, e.last_psn, e.atomic, e.opcode, e.original, e.va, e.rkey,
                         e.length));
        checked++;
      end
    end
    note($sformatf("%0d response-ring entries checked", checked));
  endtask

  // Host memory against the model, and atomic writes against the executions
  task automatic rd_check_memory();
    int unsigned bad = 0;
    rd_check_rings();
    foreach (rd_watch_addr[k]) begin
      for (longint unsigned a = rd_watch_addr[k]; a < rd_watch_addr[k] + rd_watch_len[k]; a++) begin
        byte unsigned want;
        if (model.expected_byte(0, a, want) && u_dut.u_host.u_mem.read_byte(a) != want) begin
          if (bad < 4) fail($sformatf("host byte %h is %02h, the model has %02h", a, u_dut.u_host.u_mem.read_byte(a), want));
          bad++;
        end
      end
    end
    foreach (rd_targets[k]) begin
      int unsigned writes;
      writes = u_dut.u_dut.u_atomic_check.writes_to(rd_targets[k]);
      if (writes != rd_target_writes[rd_targets[k]])
        fail($sformatf("atomic target %h written %0d times, %0d expected", rd_targets[k], writes,
                       rd_target_writes[rd_targets[k]]));
    end
    note($sformatf("memory image: %0d ranges, %0d bytes differ, %0d atomic targets", rd_watch_addr.size(), bad,
                   rd_targets.size()));
  endtask

  task automatic rd_stats(output stat_vec_t stat);
    for (int k = 0; k < `BSR_STAT_NUM; k++) u_dut.u_host.read_stat(k, stat[k]);
    note($sformatf("counters:%s", stat_line(stat)));
  endtask

  // Reads of 1 byte to several PMTUs, Compare-and-Swap and Fetch-and-Add
  task automatic test_rd_basic();
    localparam int unsigned QP_SMALL = 16'h0100;
    localparam int unsigned QP_LARGE = 16'h0101;
    bit [63:0] src;
    bit [63:0] target[3];
    bytes_t original;
    stat_vec_t stat;
    int unsigned lengths[$];

    setup();
    rd_open_qp(QP_SMALL, `BSR_PMTU_1024);
    rd_open_qp(QP_LARGE, `BSR_PMTU_4096);
    src = rd_buffer(20000, 3);

    // Read on both QPs
    lengths = '{1, 0, 2, 1023, 1024, 1025, 3 * 1024 + 5};
    foreach (lengths[k]) begin
      rd_read(QP_SMALL, src + 17 * k, lengths[k]);
      note($sformatf("QP %0h: Read of %0d bytes", QP_SMALL, lengths[k]));
    end
    rd_drain("Reads at PMTU 1,024");
    lengths = '{1, 4095, 4096, 4097, 2 * 4096 + 900};
    foreach (lengths[k]) begin
      rd_read(QP_LARGE, src + 1000 + k, lengths[k]);
      note($sformatf("QP %0h: Read of %0d bytes", QP_LARGE, lengths[k]));
    end
    rd_read(QP_SMALL, src + 5, 2500);
    rd_drain("Reads at PMTU 4,096 beside PMTU 1,024");

    // Read back bytes just written
    rd_write(QP_SMALL, src + 12000, 1000);
    rd_read(QP_SMALL, src + 11900, 1300);
    note("Write of 1,000 bytes and a Read over it");
    rd_drain("Read behind a Write");

    // Run a matching and a failing compare, then an add
    target[0] = rd_target(64'h0123_4567_89AB_CDEF);
    target[1] = rd_target(64'h1111_2222_3333_4444);
    target[2] = rd_target(64'hFFFF_FFFF_FFFF_FFF0);
    original = rd_atomic(QP_SMALL, OP_COMPARE_SWAP, target[0], 64'hCAFE_F00D_0000_0001, 64'h0123_4567_89AB_CDEF);
    original = rd_atomic(QP_SMALL, OP_COMPARE_SWAP, target[1], 64'h5555_5555_5555_5555, 64'h1111_2222_3333_4445);
    original = rd_atomic(QP_LARGE, OP_FETCH_ADD, target[2], 64'h0000_0000_0000_0021);
    note("Compare-and-Swap that matches, one that does not, and a Fetch-and-Add that wraps");
    rd_drain("atomics");

    // Read the atomic results
    rd_read(QP_LARGE, target[0], 24);
    rd_drain("Read of the atomic targets");
    rd_check_memory();
    rd_stats(stat);
    if (stat[`BSR_STAT_QP_ERR] != 0) fail("a QP went to ERR");
  endtask

  // Duplicate Reads after the responder advanced, and one that matches nothing
  task automatic test_rd_duplicate();
    localparam int unsigned QPN = 16'h0110;
    bit [63:0] src;
    bit [23:0] first;
    bit [23:0] second;
    bit [23:0] send_psn;
    int unsigned pmtu;

    setup();
    rd_open_qp(QPN, `BSR_PMTU_256);
    pmtu = 256;
    rd_post_recv(QPN, 2, 256);
    u_dut.u_host.ring_rq(QPN);
    src = rd_buffer(4096, 1);

    // Move the responder past two Reads
    first = rd_next_psn[QPN];
    rd_read(QPN, src, 1000);
    second = rd_next_psn[QPN];
    rd_read(QPN, src + 2000, 600);
    send_psn = rd_next_psn[QPN];
    rd_send(QPN, 100);
    note($sformatf("Read of 4 packets at %h, Read of 3 at %h, Send at %h", first, second, send_psn));
    rd_drain("first pass");
    expect_completions("Send", 500);

    // Repeat the first Read from its third packet
    if (!rd_duplicate_read(QPN, first + 2, src + 2 * pmtu, 1000 - 2 * pmtu))
      fail("the model has no entry for the partial duplicate");
    note($sformatf("duplicate Read at %h for the last %0d bytes", first + 2, 1000 - 2 * pmtu));
    rd_drain("partial duplicate");

    // Repeat the second Read whole and the first one's middle packet
    if (!rd_duplicate_read(QPN, second, src + 2000, 600)) fail("the model has no entry for the whole duplicate");
    if (!rd_duplicate_read(QPN, first + 1, src + pmtu, pmtu)) fail("the model has no entry for the middle duplicate");
    note("duplicates of the second Read and of the first one's second packet");
    rd_drain("whole duplicates");

    // Repeat at the Send's PSN, which no entry holds
    if (rd_duplicate_read(QPN, send_psn, src, 64)) fail("the model matched a Read at the Send's PSN");
    note($sformatf("duplicate Read at the Send's PSN %h", send_psn));
    rd_quiet("unmatched duplicate", 4000);

    // Read again as new
    rd_read(QPN, src + 3000, 700);
    rd_drain("new Read after the duplicates");
    rd_check_memory();
  endtask

  // Duplicate atomic before the original's value is known (slow host read) or after it left
  task automatic test_atomic_duplicate(input bit early);
    localparam int unsigned QPN = 16'h0120;
    bit [63:0] target[2];
    bit [23:0] psn[2];
    bytes_t original;

    setup();
    rd_open_qp(QPN, `BSR_PMTU_1024);
    target[0] = rd_target(64'h0000_0000_0000_1000);
    target[1] = rd_target(64'hAAAA_0000_BBBB_0000);

    // Warm the context so that only the atomic reads are slow
    rd_read(QPN, target[0], 8);
    rd_drain("warm-up Read");
    if (early) begin
      u_dut.u_host.u_mem.set_latency(6000, 480);
      note("host read latency 6,000 cycles");
    end

    psn[0] = rd_next_psn[QPN];
    original = rd_atomic(QPN, OP_FETCH_ADD, target[0], 64'h0000_0000_0000_0005);
    psn[1] = rd_next_psn[QPN];
    original = rd_atomic(QPN, OP_COMPARE_SWAP, target[1], 64'h1234_5678_1234_5678, 64'hAAAA_0000_BBBB_0000);
    note($sformatf("Fetch-and-Add at %h and Compare-and-Swap at %h", psn[0], psn[1]));
    if (!early) rd_drain("originals");
    else repeat (200) @(posedge clk);

    // Repeat both with their PSNs and AtomicETHs
    if (!rd_duplicate_atomic(QPN, psn[0], OP_FETCH_ADD, target[0], 64'h0000_0000_0000_0005))
      fail("the model has no entry for the duplicate Fetch-and-Add");
    if (!rd_duplicate_atomic(QPN, psn[1], OP_COMPARE_SWAP, target[1], 64'h1234_5678_1234_5678,
                             64'hAAAA_0000_BBBB_0000))
      fail("the model has no entry for the duplicate Compare-and-Swap");
    note($sformatf("duplicates sent %s the originals' responses", early ? "before" : "after"));
    rd_drain(early ? "originals and duplicates" : "duplicates", 3000, 100000);
    u_dut.u_host.u_mem.set_latency(480, 480);

    // Check one execution each
    rd_read(QPN, target[0], 8);
    rd_read(QPN, target[1], 8);
    rd_drain("Read back of the targets");
    rd_check_memory();
    foreach (target[k]) begin
      int unsigned writes;
      writes = u_dut.u_dut.u_atomic_check.writes_to(u_dut.u_host.data_addr(target[k]));
      note($sformatf("target %0d written %0d times", k, writes));
      if (writes > 1) fail($sformatf("target %0d written %0d times for one atomic", k, writes));
    end
  endtask

  // Atomics to one address back to back on one QP and from two QPs
  task automatic test_atomic_order();
    localparam int unsigned QP_A = 16'h0130;
    localparam int unsigned QP_B = 16'h0131;
    bit [63:0] target[3];
    bytes_t original;
    bit [63:0] init;

    setup();
    rd_open_qp(QP_A, `BSR_PMTU_1024);
    rd_open_qp(QP_B, `BSR_PMTU_1024);
    target[0] = rd_target(64'h0000_0000_0000_0100);
    target[1] = rd_target(64'h0000_0000_0000_0007);
    init = 64'h0000_0001_0000_0000;
    target[2] = rd_target(init);

    // Chain atomics on one QP
    original = rd_atomic(QP_A, OP_FETCH_ADD, target[0], 64'h10);
    original = rd_atomic(QP_A, OP_FETCH_ADD, target[0], 64'h20);
    original = rd_atomic(QP_A, OP_COMPARE_SWAP, target[1], 64'h0000_0000_0000_0008, 64'h7);
    original = rd_atomic(QP_A, OP_COMPARE_SWAP, target[1], 64'h0000_0000_0000_0009, 64'h8);
    rd_read(QP_A, target[0], 8);
    note("two Fetch-and-Adds, two chained Compare-and-Swaps and a Read of the sum back to back on one QP");
    rd_drain("one QP");

    // Race two QPs, either serial order being allowed
    for (int round = 0; round < 4; round++) begin
      bit [63:0] add_a;
      bit [63:0] add_b;
      bit [63:0] now;
      add_a = 64'h1 << round;
      add_b = 64'h100 << round;
      for (int i = 0; i < 8; i++) now[8 * i +: 8] = model.src_byte(0, u_dut.u_host.data_addr(target[2]) + i);
      original = rd_atomic(QP_A, OP_FETCH_ADD, target[2], add_a);
      original = rd_atomic(QP_B, OP_FETCH_ADD, target[2], add_b);
      rd_want[rd_want.size() - 2].has_alt = 1;
      rd_want[rd_want.size() - 2].alt = model.bytes_of(now + add_b);
      rd_want[rd_want.size() - 1].has_alt = 1;
      rd_want[rd_want.size() - 1].alt = model.bytes_of(now);
      rd_model_seen = 0;
      rd_alt_seen = 0;
      rd_drain($sformatf("two QPs, round %0d", round));
      note($sformatf("round %0d: %0d originals in the model's order, %0d in the other", round, rd_model_seen,
                     rd_alt_seen));
      if (rd_model_seen != 0 && rd_alt_seen != 0) fail("the two originals fit no single serial order");
    end
    rd_check_memory();
  endtask

  // Sixteen Reads and Atomics held by slow host reads, then one more beyond the IRD
  task automatic test_rd_ird();
    localparam int unsigned QPN = 16'h0140;
    bit [63:0] src;
    bit [63:0] target[4];
    bytes_t original;
    stat_vec_t stat;

    setup();
    rd_open_qp(QPN, `BSR_PMTU_1024);
    src = rd_buffer(20000, 0);
    foreach (target[k]) target[k] = rd_target(64'h100 * k);
    rd_read(QPN, src, 8);
    rd_drain("warm-up Read");

    u_dut.u_host.u_mem.set_latency(20000, 480);
    for (int k = 0; k < 16; k++) begin
      if (k % 4 == 3) original = rd_atomic(QPN, OP_FETCH_ADD, target[k / 4], 64'h1);
      else rd_read(QPN, src + 1000 * k, 100 + 300 * k);
    end
    note("16 Reads and Atomics outstanding");
    repeat (500) @(posedge clk);
    rd_read(QPN, src, 64);
    note($sformatf("seventeenth request at PSN %h", rd_want[rd_want.size() - 1].pkt.psn));
    if (rd_want[rd_want.size() - 1].pkt.opcode != OP_ACKNOWLEDGE) fail("the model accepted the seventeenth request");
    rd_drain("responses and the NAK", 3000, 100000);
    u_dut.u_host.u_mem.set_latency(480, 480);

    // Check that the QP answers nothing more
    rd_read(QPN, src, 64);
    rd_quiet("Read after the NAK", 4000);
    rd_stats(stat);
    if (stat[`BSR_STAT_QP_ERR] != 1) fail($sformatf("QP_ERR %0d, expected 1", stat[`BSR_STAT_QP_ERR]));
    if (stat[`BSR_STAT_NAK_ERR_TX] != 1) fail($sformatf("NAK_ERR_TX %0d, expected 1", stat[`BSR_STAT_NAK_ERR_TX]));
    rd_check_memory();
  endtask

  // Read relaxed ordering: later Sends and Writes complete while the Read waits for host data
  task automatic test_rd_relaxed();
    localparam int unsigned QPN = 16'h0150;
    bit [63:0] src;
    bit [63:0] dst;
    longint unsigned read_at;

    setup();
    rd_open_qp(QPN, `BSR_PMTU_1024);
    rd_post_recv(QPN, 4, 512);
    u_dut.u_host.ring_rq(QPN);
    src = rd_buffer(4096, 0);
    dst = u_dut.u_host.data_va(u_dut.u_host.alloc_data(1024, 0));

    // Load the context and receive WQEs with one Send
    rd_send(QPN, 200);
    rd_drain("warm-up Send");
    expect_completions("warm-up Send", 500);

    // Queue Sends and a Write behind a slow Read
    u_dut.u_host.u_mem.set_latency(5000, 480);
    read_at = cycle;
    rd_read(QPN, src, 2048);
    rd_send(QPN, 300);
    rd_send(QPN, 64);
    rd_write(QPN, dst, 700);
    note("Read of 2 packets, then Send, Send and Write, with a host read latency of 5,000 cycles");

    // Collect receive completions while the Read waits
    expect_completions("Sends behind the Read", 0);
    note($sformatf("receive completions %0d cycles after the Read", cycle - read_at));
    if (cycle - read_at > 4500)
      fail($sformatf("the later Sends completed %0d cycles after the Read, not while it waited", cycle - read_at));
    rd_drain("Read responses before the later ACK", 3000, 100000);
    u_dut.u_host.u_mem.set_latency(480, 480);
    rd_check_memory();
  endtask

  // Error cases, each with its NAK and the QP left in ERR
  task automatic test_rd_error(input string kind);
    localparam int unsigned QPN = 16'h0160;
    bit [63:0] src;
    bit [63:0] target;
    bit [31:0] bad_key;
    bit [3:0] access;
    bit [7:0] syndrome;
    mr_t mr;
    bytes_t original;
    stat_vec_t stat;
    rd_want_t w;
    bit [23:0] psn;

    setup();
    access = kind == "atomic_right" ? 4'b0110 : 4'b1110;
    rd_open_qp(QPN, `BSR_PMTU_1024, access);
    src = rd_buffer(8192, 0);
    target = rd_target(64'h0000_0000_0000_0042);
    rd_read(QPN, src, 100);
    rd_drain("Read before the error");

    // Send the failing request
    psn = rd_next_psn[QPN];
    case (kind)
      "rkey": begin
        bad_key = {12'd0, 12'd9, 8'h3C};
        rd_read(QPN, src, 100, bad_key);
      end
      "pd": begin
        u_dut.u_host.add_mr(2, 8'h5A, 24'd2, 4'b1111, bad_key, mr);
        void'(model.add_mr(0, 2, mr));
        rd_read(QPN, src, 100, bad_key);
      end
      "read_right": begin
        u_dut.u_host.add_mr(3, 8'h77, 24'd1, 4'b1101, bad_key, mr);
        void'(model.add_mr(0, 3, mr));
        rd_read(QPN, src, 100, bad_key);
      end
      "atomic_right": original = rd_atomic(QPN, OP_FETCH_ADD, target, 64'h1);
      "bounds": rd_read(QPN, u_dut.u_host.data_va(u_dut.u_host.DATA_BASE + u_dut.u_host.DATA_BYTES) - 64, 128);
      "misaligned": original = rd_atomic(QPN, OP_FETCH_ADD, target + 4, 64'h1);
      "slverr_read", "slverr_atomic": begin
        longint unsigned lo;
        bit [23:0] failed_psn;

        // Fail the Read's third packet or the atomic's read
        lo = u_dut.u_host.data_addr(kind == "slverr_read" ? src + 4096 + 2048 : target);
        u_dut.u_host.u_mem.add_error_range(0, lo, lo + 1024, `BSR_RESP_SLVERR);
        if (kind == "slverr_read") rd_read(QPN, src + 4096, 3000);
        else original = rd_atomic(QPN, OP_FETCH_ADD, target, 64'h1);
        failed_psn = kind == "slverr_read" ? psn + 2 : psn;

        // Replace that response by a NAK, because unread data must never leave
        while (rd_want.size() != 0 && rd_want[rd_want.size() - 1].pkt.psn != failed_psn) void'(rd_want.pop_back());
        w = rd_want.pop_back();
        w.pkt.opcode = OP_ACKNOWLEDGE;
        w.pkt.syndrome = RD_NAK_OPERATION;
        w.pkt.msn = kind == "slverr_read" ? model.qps[0][QPN].msn : model.qps[0][QPN].msn - 1;
        w.data = {};
        rd_want.push_back(w);
        model.qps[0][QPN].in_error = 1;
        if (kind == "slverr_atomic") begin
          bytes_t init;
          init = model.bytes_of(64'h42);
          model.place(0, u_dut.u_host.data_addr(target), init);
          u_dut.u_dut.u_atomic_check.expect_target(u_dut.u_host.data_addr(target), 0);
          rd_target_writes[u_dut.u_host.data_addr(target)] = 0;
          // the entry written at admission stays, without an original value
          rd_ring_log[QPN][rd_ring_log[QPN].size() - 1].has_original = 0;
        end
      end
      default: fail($sformatf("unknown error case %s", kind));
    endcase
    if (rd_want.size() == 0) begin
      fail("the model owes no NAK");
      return;
    end
    syndrome = rd_want[rd_want.size() - 1].pkt.syndrome;
    note($sformatf("%s: request at PSN %h, expected NAK syndrome %02h", kind, psn, syndrome));
    if (kind != "misaligned" && kind != "slverr_read" && kind != "slverr_atomic" && syndrome != RD_NAK_ACCESS)
      fail($sformatf("the model gives syndrome %02h, expected remote access error", syndrome));
    if (kind == "misaligned" && syndrome != RD_NAK_INVALID)
      fail($sformatf("the model gives syndrome %02h, expected invalid request", syndrome));
    rd_drain("NAK");

    // Check that no completion is written
    poll(SEND_CQN);
    poll(RECV_CQN);

    // Check that the QP answers nothing more
    rd_read(QPN, src, 64);
    rd_quiet("Read after the NAK", 4000);
    rd_stats(stat);
    if (stat[`BSR_STAT_QP_ERR] != 1) fail($sformatf("QP_ERR %0d, expected 1", stat[`BSR_STAT_QP_ERR]));
    if (stat[`BSR_STAT_NAK_ERR_TX] != 1) fail($sformatf("NAK_ERR_TX %0d, expected 1", stat[`BSR_STAT_NAK_ERR_TX]));
    if ((kind == "slverr_read" || kind == "slverr_atomic") && stat[`BSR_STAT_DMA_ERR] == 0)
      fail("DMA_ERR did not count");
    rd_check_memory();
  endtask

  // Reads and Atomics on four QPs with host backpressure and reordered read data
  task automatic test_rd_backpressure();
    localparam int unsigned QP_BASE = 16'h0170;
    bit [63:0] src;
    bit [63:0] target[4];
    bytes_t original;

    setup();
    for (int q = 0; q < 4; q++) rd_open_qp(QP_BASE + q, q % 2 == 0 ? `BSR_PMTU_1024 : `BSR_PMTU_512);
    src = rd_buffer(32768, 0);
    foreach (target[k]) target[k] = rd_target($urandom);
    u_dut.u_host.u_mem.set_backpressure(40, 50);
    u_dut.u_host.u_mem.read_reorder = 1;
    u_dut.u_host.u_mem.read_interleave = 1;
    note("host ready 40%, valid 50%, read data reordered and interleaved");
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < 12; k++) begin
        int unsigned q;
        q = $urandom % 4;
        if (k % 5 == 4) original = rd_atomic(QP_BASE + q, OP_FETCH_ADD, target[q], $urandom);
        else rd_read(QP_BASE + q, src + $urandom % 16384, 1 + $urandom % 6000);
      end
      rd_drain($sformatf("round %0d", round), 3000, 150000);
    end
    u_dut.u_host.u_mem.set_backpressure(100, 100);
    rd_check_memory();
  endtask

  // Reset with Reads in flight, a frame and a register read in the first cycle after it
  task automatic test_rd_reset();
    localparam int unsigned QPN = 16'h0180;
    bit [63:0] src;
    bsr_tb_frame f;
    int unsigned flushed;
    roce_hdr_t h;

    setup();
    rd_open_qp(QPN, `BSR_PMTU_1024);
    src = rd_buffer(16384, 0);
    u_dut.u_host.u_mem.set_latency(1500, 480);
    for (int k = 0; k < 8; k++) rd_read(QPN, src + 1024 * k, 3000);
    repeat (1800) @(posedge clk);
    note($sformatf("reset with %0d responses owed", rd_want.size()));

    // Reset, with a Read request and an ID read waiting for its end
    rst_req <= 1'b1;
    repeat (3) @(posedge clk);
    u_dut.u_host.clear_state();
    rd_want.delete();
    rd_ack_due.delete();
    repeat (10) @(posedge clk);
    u_dut.u_host.u_mem.set_latency(480, 480);
    h = rd_header(QPN, OP_READ_REQUEST, rd_next_psn[QPN]);
    h.va = src;
    h.rkey = mr_key;
    h.dmalen = 64;
    u_dut.u_mac.rx_at_reset_exit = 1;
    u_dut.u_mac.send_frame(build_roce(h, rd_none));
    fork
      begin
        bit [31:0] id;
        u_dut.u_host.reg_read(`BSR_REG_ID, id);
        if (id != `BSR_ID_VALUE) fail($sformatf("ID %h in the first read after reset", id));
      end
      begin
        @(negedge rst);
        @(posedge clk);
        #0;
        if (!u_dut.rx_tvalid) fail("no receive beat in the first cycle after reset");
        if (!u_dut.axil_arvalid) fail("no register read in the first cycle after reset");
        if (!u_dut.rx_tready) fail("receive ready low in the first cycle after reset");
        u_dut.u_mac.rx_at_reset_exit = 0;
      end
      begin
        repeat (3) @(posedge clk);
        rst_req <= 1'b0;
      end
    join

    // Drop frames sent before the reset
    flushed = 0;
    forever begin
      u_link.a2b.take(f, 3000);
      if (f == null) break;
      flushed++;
    end
    note($sformatf("%0d frames from before the reset discarded", flushed));

    // Start again on a new QP
    model = new();
    model.name = {test_name, " model"};
    rd_engine_qpn.delete();
    rd_next_psn.delete();
    rd_acked.delete();
    rd_watch_addr.delete();
    rd_watch_len.delete();
    rd_ring_log.delete();
    setup();
    rd_open_qp(QPN + 1, `BSR_PMTU_1024);
    src = rd_buffer(8192, 0);
    for (int k = 0; k < 6; k++) rd_read(QPN + 1, src + 1000 * k, 1500);
    rd_drain("Reads after the reset");
    rd_check_memory();
  endtask

  // 4 KB Reads over 64 QPs with a 1 us host latency, measured at the wire
  task automatic test_rd_rate();
    localparam int unsigned QP_BASE = 16'h0200;
    localparam int unsigned NQP = 64;
    int unsigned per_qp;
    bit [63:0] src;
    longint unsigned total;
    longint unsigned start_cycle;
    longint unsigned start_wire;
    longint unsigned start_payload;
    longint unsigned end_cycle;
    longint unsigned end_wire;
    longint unsigned end_payload;
    real wire_pct;
    real payload_pct;
    int unsigned window;
    int unsigned sent[NQP];
    stat_vec_t stat;
    bit stopped;

    // Keep one Read per QP outstanding by default, because Read requests hold receive-ring
    // space until answered and four per QP on 64 QPs overflow the ring
    per_qp = 16;
    window = 1;
    void'($value$plusargs("rate_reads=%d", per_qp));
    void'($value$plusargs("rate_window=%d", window));
    foreach (sent[q]) sent[q] = 0;
    setup();
    u_dut.u_host.u_mem.set_latency(480, 480);
    u_dut.shape_gbps = LINE_GBPS;
    for (int q = 0; q < NQP; q++) rd_open_qp(QP_BASE + q, `BSR_PMTU_4096);
    src = rd_buffer(65536, 0);

    // Load the contexts first
    for (int q = 0; q < NQP; q++) begin
      bit error;
      u_dut.u_host.command(QP_BASE + q, `BSR_CMD_LOAD, 0, error);
    end
    repeat (3000) @(posedge clk);

    // Keep a window of Reads per QP, and send the next one as each is answered
    total = longint'(NQP) * per_qp * 4096;
    for (int k = 0; k < window; k++)
      for (int q = 0; q < NQP; q++) begin
        rd_read(QP_BASE + q, src + 4096 * ((q + k) % 16), 4096);
        sent[q]++;
      end
    note($sformatf("%0d Reads of 4 KB on each of %0d QPs, %0d outstanding per QP", per_qp, NQP, window));

    start_cycle = 0;
    end_cycle = 0;
    stopped = 0;
    fork
      begin
        longint unsigned deadline;
        deadline = cycle + 400000;
        while (u_dut.tx_payload_bytes < total * 15 / 100 && cycle < deadline && !stopped) @(posedge clk);
        start_cycle = cycle;
        start_wire = u_dut.tx_wire_bytes;
        start_payload = u_dut.tx_payload_bytes;
        note("measurement window opens");
        while (u_dut.tx_payload_bytes < total * 75 / 100 && cycle < deadline && !stopped) @(posedge clk);
        end_cycle = cycle;
        end_wire = u_dut.tx_wire_bytes;
        end_payload = u_dut.tx_payload_bytes;
        note("measurement window closes");
      end
      begin
        bsr_tb_frame f;
        int unsigned answered;
        answered = 0;
        while (answered < NQP * per_qp && errors < 20) begin
          roce_hdr_t h;
          bytes_t payload;
          string reason;
          int unsigned q;
          u_link.a2b.take(f, 100000);
          if (f == null) break;
          rd_check_frame(f);
          if (!parse_roce(f.data, h, payload, reason) || !rd_engine_qpn.exists(h.dqpn)) continue;
          if (h.opcode != OP_READ_RESPONSE_ONLY && h.opcode != OP_READ_RESPONSE_LAST) continue;
          answered++;
          q = rd_engine_qpn[h.dqpn] - QP_BASE;
          if (sent[q] < per_qp) begin
            rd_read(QP_BASE + q, src + 4096 * ((q + sent[q]) % 16), 4096);
            sent[q]++;
          end
          if (answered % 256 == 0) note($sformatf("%0d Reads answered", answered));
        end
        if (answered < NQP * per_qp)
          fail($sformatf("%0d of %0d Reads answered, the first missing %s", answered, NQP * per_qp,
                         rd_want.size() != 0 ? rd_want_text(rd_want[0]) : "none"));
        rd_want.delete();
        stopped = 1;
      end
    join
    rd_stats(stat);
    if (end_cycle <= start_cycle) begin
      fail("the measurement window never closed");
      return;
    end
    wire_pct = 100.0 * real'(end_wire - start_wire) * 8.0 * 480.0e6 /
               (real'(end_cycle - start_cycle) * real'(LINE_GBPS) * 1.0e9);
    payload_pct = 100.0 * real'(end_payload - start_payload) * 8.0 * 480.0e6 /
                  (real'(end_cycle - start_cycle) * real'(LINE_GBPS) * 1.0e9);
    note($sformatf("RDMA Read responses over %0d cycles: wire %0.2f%% of %0d Gb/s, payload %0.2f%%",
                   end_cycle - start_cycle, wire_pct, LINE_GBPS, payload_pct));
    if (wire_pct < 95.0) note("below the 95% figure that the Write target sets");
  endtask
