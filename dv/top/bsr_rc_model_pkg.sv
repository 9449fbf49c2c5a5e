// Reliable-connection reference model

`include "bsr_defs.vh"

package bsr_rc_model_pkg;

  import bsr_tb_pkg::bytes_t;

  // Send queue work request
  typedef struct {
    int unsigned opcode;
    bit [7:0]    flags;
    bit [31:0]   imm;
    bit [63:0]   wr_id;
    bit [63:0]   laddr;
    bit [31:0]   lkey;
    bit [31:0]   len;
    bit [63:0]   raddr;
    bit [31:0]   rkey;
    bit [63:0]   swap;
    bit [63:0]   compare;
  } sq_wqe_t;

  // Receive work request
  typedef struct {
    bit [63:0] wr_id;
    bit [63:0] laddr;
    bit [31:0] lkey;
    bit [31:0] len;
  } rq_wqe_t;

  // Completion, with a mask of the fields the specification fixes
  typedef struct {
    bit [63:0] wr_id;
    bit [31:0] byte_len;
    bit [31:0] imm;
    bit [23:0] qpn;
    bit [7:0]  opcode;
    bit [7:0]  status;
    bit [7:0]  flags;
    bit [15:0] wqe_idx;
    bit        owner;
    bit        check_wr_id;
    bit        check_len;
    bit        check_imm;
    bit        check_flags;
    bit        check_opcode;
    bit        any_error;
    int        idx_log;
  } cqe_t;

  // Request or response packet as the model sends it
  typedef struct {
    int          side;
    bit [23:0]   dqpn;
    bit [7:0]    opcode;
    bit [23:0]   psn;
    bit          ackreq;
    bit          se;
    bit [63:0]   va;
    bit [31:0]   rkey;
    bit [31:0]   dmalen;
    bit [31:0]   imm;
    bit [7:0]    syndrome;
    bit [23:0]   msn;
    int unsigned payload_len;
    int unsigned ssn;
  } pkt_t;

  // Both ends of one connection
  typedef struct {
    int unsigned qpn;
    int unsigned remote_qpn;
    bit [47:0]   dmac;
    bit [47:0]   smac;
    bit          ipv6;
    bit          vlan;
    bit [15:0]   vlan_tci;
    bit [127:0]  sip;
    bit [127:0]  dip;
    bit [7:0]    tclass;
    bit [7:0]    hop_limit;
    bit [19:0]   flow_label;
    bit [15:0]   udp_sport;
    int unsigned pmtu_code;
    bit [23:0]   pd;
    bit [3:0]    access;
    int unsigned sq_log;
    int unsigned rq_log;
    int unsigned send_cqn;
    int unsigned recv_cqn;
    bit [23:0]   sq_psn;
    bit [23:0]   rq_psn;
    int unsigned retry;
    int unsigned rnr_retry;
    int unsigned min_rnr;
    int unsigned ack_timeout;
    int unsigned max_ord;
    int unsigned max_ird;
    int unsigned weight;
    int unsigned state;
    bit          srq;
    int unsigned srqn;
  } qp_cfg_t;

  // Memory region
  typedef struct {
    bit [63:0] va;
    bit [63:0] len;
    bit [63:0] base;
    bit [23:0] pd;
    bit [7:0]  tag;
    bit [3:0]  access;
    bit        valid;
  } mr_t;

  function automatic int unsigned pmtu_bytes(int unsigned code);
    return 128 << code;
  endfunction

  // Sequence compare in the 24-bit space, a at or before b
  function automatic bit psn_le(bit [23:0] a, bit [23:0] b);
    bit [23:0] diff;
    diff = b - a;
    return !diff[23];
  endfunction

  // Packets from a to b in the 24-bit space. The difference is taken in 24 bits
  // because a wider context would sign-extend it across the wrap.
  function automatic int unsigned psn_distance(bit [23:0] a, bit [23:0] b);
    bit [23:0] diff;
    diff = b - a;
    return diff;
  endfunction

  function automatic bit is_read_or_atomic(int unsigned op);
    return op == `BSR_WQE_READ || op == `BSR_WQE_CMP_SWAP || op == `BSR_WQE_FETCH_ADD;
  endfunction

  function automatic bit [7:0] cqe_opcode_of(int unsigned op);
    case (op)
      `BSR_WQE_SEND, `BSR_WQE_SEND_IMM: return `BSR_CQE_OP_SEND;
      `BSR_WQE_WRITE, `BSR_WQE_WRITE_IMM: return `BSR_CQE_OP_WRITE;
      `BSR_WQE_READ: return `BSR_CQE_OP_READ;
      `BSR_WQE_CMP_SWAP: return `BSR_CQE_OP_CMP_SWAP;
      default: return `BSR_CQE_OP_FETCH_ADD;
    endcase
  endfunction

  function automatic string cqe_text(cqe_t c);
    return $sformatf("qpn=%0h op=%0d st=%0d wr_id=%0h len=%0d imm=%0h fl=%0h idx=%0d", c.qpn,
                     c.opcode, c.status, c.wr_id, c.byte_len, c.imm, c.flags, c.wqe_idx);
  endfunction

  // One send queue entry in flight
  class send_record;
    int unsigned ssn;
    int unsigned sq_idx;
    sq_wqe_t     wqe;
    bit [23:0]   first_psn;
    bit [23:0]   last_psn;
    bit          data_done;
    bit [7:0]    status;
    int unsigned read_bytes;
  endclass

  // One QP of one side
  class qp_state;
    int          side;
    qp_cfg_t     cfg;
    bit [23:0]   next_psn;
    int unsigned next_ssn;
    int unsigned sq_idx;
    send_record  outstanding[$];

    bit [23:0]   epsn;
    bit [23:0]   msn;
    int unsigned rq_idx;
    rq_wqe_t     rq_posted[$];
    int unsigned rq_posted_idx[$];
    bit          recv_bound;
    rq_wqe_t     recv_wqe;
    int unsigned recv_idx;
    int unsigned recv_offset;
    bit [23:0]   msn_at_psn[int unsigned];
    bit [23:0]   last_req_psn;
    int unsigned requests;
    bit          in_error;
    bytes_t      srq_data;
    bytes_t      srq_done[$];
  endclass

  class bsr_rc_model;
    string       name = "rc_model";
    int          errors;
    bit          verbose;
    bit          quiet;

    // Host memory as the test loaded it, and the bytes the engines must write
    byte unsigned mem_init[2][longint unsigned];
    byte unsigned mem_exp[2][longint unsigned];
    bit           mem_dont_care[2][longint unsigned];
    longint unsigned watch_lo[2][$];
    longint unsigned watch_hi[2][$];

    mr_t          mrs[2][int unsigned];
    qp_state      qps[2][int unsigned];
    rq_wqe_t      srq_wqes[2][int unsigned][bit [63:0]];
    bit           srq_used[2][int unsigned][bit [63:0]];
    pkt_t         pkts[$];
    cqe_t         cqes[string][$];

    // Setup
    function void load(int side, longint unsigned addr, bytes_t data);
      foreach (data[i]) mem_init[side][addr + i] = data[i];
    endfunction

    function void watch(int side, longint unsigned lo, longint unsigned hi);
      watch_lo[side].push_back(lo);
      watch_hi[side].push_back(hi);
    endfunction

    function bit [31:0] add_mr(int side, int unsigned index, mr_t mr);
      mrs[side][index] = mr;
      return {12'd0, index[11:0], mr.tag};
    endfunction

    function void add_qp(int side, qp_cfg_t cfg);
      qp_state q = new();
      q.side = side;
      q.cfg = cfg;
      q.next_psn = cfg.sq_psn;
      q.next_ssn = 1;
      q.epsn = cfg.rq_psn;
      q.last_req_psn = cfg.rq_psn - 1;
      qps[side][cfg.qpn] = q;
    endfunction

    function void fail(string message);
      errors++;
      if (quiet) $display("%s: %s", name, message);
      else $error("%s: %s", name, message);
    endfunction

    // Translate a keyed access; returns 0 when the region refuses it
    function bit translate(int side, bit [31:0] key, bit [23:0] pd, int unsigned right,
                           longint unsigned va, longint unsigned len,
                           output longint unsigned addr);
      mr_t mr;
      int unsigned index;
      addr = 0;
      if (len == 0) return 1;
      index = key[19:8];
      if (key[31:20] != 0 || !mrs[side].exists(index)) return 0;
      mr = mrs[side][index];
      if (!mr.valid || mr.tag != key[7:0] || mr.pd != pd) return 0;
      if (right < 4 && !mr.access[right]) return 0;
      if (va < mr.va || va + len > mr.va + mr.len) return 0;
      addr = mr.base + (va - mr.va);
      return 1;
    endfunction

    function byte unsigned src_byte(int side, longint unsigned addr);
      if (mem_exp[side].exists(addr)) return mem_exp[side][addr];
      if (mem_init[side].exists(addr)) return mem_init[side][addr];
      return 8'h00;
    endfunction

    function void place(int side, longint unsigned addr, bytes_t data);
      foreach (data[i]) mem_exp[side][addr + i] = data[i];
    endfunction

    function void mark_dont_care(int side, longint unsigned addr, longint unsigned len);
      for (longint unsigned i = 0; i < len; i++) mem_dont_care[side][addr + i] = 1;
    endfunction

    // Expected completions, kept per side, QP and queue
    function string cq_key(int side, int unsigned qpn, bit recv);
      return $sformatf("%0d/%0h/%s", side, qpn, recv ? "rq" : "sq");
    endfunction

    function void expect_cqe(int side, int unsigned qpn, bit recv, cqe_t c);
      cqes[cq_key(side, qpn, recv)].push_back(c);
      if (verbose) $display("%s: expect side %0d %s %s", name, side, recv ? "rq" : "sq", cqe_text(c));
    endfunction

    function int unsigned pending_cqes();
      int unsigned n = 0;
      foreach (cqes[k]) n += cqes[k].size();
      return n;
    endfunction

    // Compare one completion read from a CQ with the next one expected for its queue
    function bit check_cqe(int side, cqe_t got);
      string key;
      cqe_t want;
      bit recv;
      bit ok;
      bit [15:0] mask;
      recv = got.opcode >= `BSR_CQE_OP_RECV;
      key = cq_key(side, got.qpn, recv);
      if (!cqes.exists(key) || cqes[key].size() == 0) begin
        fail($sformatf("side %0d unexpected CQE %s", side, cqe_text(got)));
        return 0;
      end
      want = cqes[key].pop_front();
      mask = (want.idx_log >= 16) ? 16'hFFFF : 16'((1 << want.idx_log) - 1);
      ok = (want.any_error ? got.status != `BSR_ST_SUCCESS : got.status == want.status) &&
           got.qpn == want.qpn &&
           (got.wqe_idx & mask) == (want.wqe_idx & mask);
      if (want.check_opcode) ok &= got.opcode == want.opcode;
      if (want.check_wr_id) ok &= got.wr_id == want.wr_id;
      if (want.check_len) ok &= got.byte_len == want.byte_len;
      if (want.check_imm) ok &= got.imm == want.imm && got.flags[`BSR_CQE_FLAG_IMM] == want.flags[`BSR_CQE_FLAG_IMM];
      if (want.check_flags) ok &= got.flags[1:0] == want.flags[1:0];
      if (!ok) fail($sformatf("side %0d CQE %s, expected %s", side, cqe_text(got), cqe_text(want)));
      if (ok && recv && qps[side].exists(got.qpn) && qps[side][got.qpn].cfg.srq)
        ok = take_srq_wqe(side, qps[side][got.qpn], got);
      return ok;
    endfunction

    // Post a send work request; packets go to the peer when it is modelled
    function void post_send(int side, int unsigned qpn, sq_wqe_t w);
      qp_state q;
      send_record r;
      int unsigned pmtu;
      int unsigned npkts;
      int unsigned data_pkts;
      if (!qps[side].exists(qpn)) begin
        fail($sformatf("post_send to unknown QP %0h", qpn));
        return;
      end
      q = qps[side][qpn];
      r = new();
      r.ssn = q.next_ssn;
      r.sq_idx = q.sq_idx;
      r.wqe = w;
      r.status = `BSR_ST_SUCCESS;
      q.next_ssn++;
      q.sq_idx = (q.sq_idx + 1) & 16'hFFFF;

      pmtu = pmtu_bytes(q.cfg.pmtu_code);
      data_pkts = (w.len + pmtu - 1) / pmtu;
      if (data_pkts == 0) data_pkts = 1;
      npkts = (w.opcode == `BSR_WQE_READ) ? data_pkts :
              (w.opcode == `BSR_WQE_CMP_SWAP || w.opcode == `BSR_WQE_FETCH_ADD) ? 1 : data_pkts;
      r.first_psn = q.next_psn;
      r.last_psn = q.next_psn + npkts - 1;
      q.next_psn = q.next_psn + npkts;
      q.outstanding.push_back(r);

      // Segment into packets
      if (w.opcode == `BSR_WQE_READ || w.opcode == `BSR_WQE_CMP_SWAP ||
          w.opcode == `BSR_WQE_FETCH_ADD) begin
        emit_request(q, r, 0, 0, 1, 1);
      end else begin
        for (int unsigned i = 0; i < data_pkts; i++) begin
          int unsigned remaining;
          int unsigned this_len;
          remaining = w.len - i * pmtu;
          this_len = remaining > pmtu ? pmtu : remaining;
          emit_request(q, r, i, this_len, i == 0, i == data_pkts - 1);
        end
      end
    endfunction

    function bit [7:0] request_opcode(int unsigned op, bit first, bit last);
      case (op)
        `BSR_WQE_SEND: return first && last ? `BSR_OP_SEND_ONLY : first ? `BSR_OP_SEND_FIRST :
                              last ? `BSR_OP_SEND_LAST : `BSR_OP_SEND_MIDDLE;
        `BSR_WQE_SEND_IMM: return first && last ? `BSR_OP_SEND_ONLY_IMM : first ? `BSR_OP_SEND_FIRST :
                                  last ? `BSR_OP_SEND_LAST_IMM : `BSR_OP_SEND_MIDDLE;
        `BSR_WQE_WRITE: return first && last ? `BSR_OP_WRITE_ONLY : first ? `BSR_OP_WRITE_FIRST :
                               last ? `BSR_OP_WRITE_LAST : `BSR_OP_WRITE_MIDDLE;
        `BSR_WQE_WRITE_IMM: return first && last ? `BSR_OP_WRITE_ONLY_IMM :
                                   first ? `BSR_OP_WRITE_FIRST :
                                   last ? `BSR_OP_WRITE_LAST_IMM : `BSR_OP_WRITE_MIDDLE;
        `BSR_WQE_READ: return `BSR_OP_READ_REQ;
        `BSR_WQE_CMP_SWAP: return `BSR_OP_CMP_SWAP;
        default: return `BSR_OP_FETCH_ADD;
      endcase
    endfunction

    // Build one request packet, log it and hand it to the responder
    function void emit_request(qp_state q, send_record r, int unsigned index,
                               int unsigned payload_len, bit first, bit last);
      pkt_t p;
      bytes_t payload;
      longint unsigned src;
      int unsigned pmtu;
      p = '{default: '0};
      p.side = q.side;
      p.dqpn = q.cfg.remote_qpn;
      p.opcode = request_opcode(r.wqe.opcode, first, last);
      p.psn = r.first_psn + index;
      p.ackreq = last;
      p.se = last && r.wqe.flags[`BSR_WQE_FLAG_SOLICITED] &&
             (r.wqe.opcode == `BSR_WQE_SEND || r.wqe.opcode == `BSR_WQE_SEND_IMM);
      p.payload_len = payload_len;
      p.ssn = r.ssn;
      if (bsr_tb_pkg::op_has_reth(p.opcode) || bsr_tb_pkg::op_has_atomiceth(p.opcode)) begin
        p.va = r.wqe.raddr;
        p.rkey = r.wqe.rkey;
        p.dmalen = r.wqe.len;
      end
      if (bsr_tb_pkg::op_has_immdt(p.opcode)) p.imm = r.wqe.imm;
      pkts.push_back(p);

      // Read the payload from the requester's memory through its local key
      pmtu = pmtu_bytes(q.cfg.pmtu_code);
      if (payload_len != 0) begin
        if (!translate(q.side, r.wqe.lkey, q.cfg.pd, 4, r.wqe.laddr + index * pmtu, payload_len, src))
          fail($sformatf("side %0d QP %0h SSN %0d: local key %h refuses the payload", q.side,
                         q.cfg.qpn, r.ssn, r.wqe.lkey));
        for (int unsigned i = 0; i < payload_len; i++) payload.push_back(src_byte(q.side, src + i));
      end

      if (qps[1 - q.side].exists(q.cfg.remote_qpn))
        respond(qps[1 - q.side][q.cfg.remote_qpn], p, payload, r);
    endfunction

    // Post a receive work request
    function void post_recv(int side, int unsigned qpn, rq_wqe_t w);
      qp_state q;
      if (!qps[side].exists(qpn)) begin
        fail($sformatf("post_recv to unknown QP %0h", qpn));
        return;
      end
      q = qps[side][qpn];
      q.rq_posted.push_back(w);
      q.rq_posted_idx.push_back(q.rq_idx);
      q.rq_idx = (q.rq_idx + 1) & 16'hFFFF;
    endfunction

    // Shared receive queue: the WQE a Send takes is free, so it is resolved
    // from the WR_ID of the receive completion
    function void post_srq(int side, int unsigned srqn, rq_wqe_t w);
      if (srq_wqes[side][srqn].exists(w.wr_id)) fail($sformatf("SRQ %0d WR_ID %h posted twice", srqn, w.wr_id));
      srq_wqes[side][srqn][w.wr_id] = w;
    endfunction

    function int unsigned srq_consumed(int side, int unsigned srqn);
      return srq_used[side][srqn].size();
    endfunction

    // Bind the next completed Send of an SRQ QP to the WQE its completion names
    function bit take_srq_wqe(int side, qp_state q, cqe_t got);
      rq_wqe_t w;
      bytes_t data;
      longint unsigned dst;
      int unsigned srqn;
      srqn = q.cfg.srqn;
      if (q.srq_done.size() == 0) begin
        fail($sformatf("side %0d QP %0h: SRQ completion with no Send", side, q.cfg.qpn));
        return 0;
      end
      data = q.srq_done.pop_front();
      if (!srq_wqes[side][srqn].exists(got.wr_id)) begin
        fail($sformatf("side %0d QP %0h: WR_ID %h was never posted to SRQ %0d", side, q.cfg.qpn,
                       got.wr_id, srqn));
        return 0;
      end
      if (srq_used[side][srqn].exists(got.wr_id)) begin
        fail($sformatf("side %0d QP %0h: SRQ %0d WQE %h consumed twice", side, q.cfg.qpn, srqn, got.wr_id));
        return 0;
      end
      srq_used[side][srqn][got.wr_id] = 1;
      w = srq_wqes[side][srqn][got.wr_id];
      if (data.size() > w.len) begin
        fail($sformatf("side %0d QP %0h: Send of %0d bytes in SRQ WQE of %0d", side, q.cfg.qpn,
                       data.size(), w.len));
        return 0;
      end
      if (data.size() != 0) begin
        if (!translate(side, w.lkey, q.cfg.pd, `BSR_ACC_LOCAL_WRITE, w.laddr, data.size(), dst)) begin
          fail($sformatf("side %0d QP %0h: SRQ key %h refuses the data", side, q.cfg.qpn, w.lkey));
          return 0;
        end
        place(side, dst, data);
      end
      return 1;
    endfunction

    function bit bind_recv(qp_state q);
      if (q.rq_posted.size() == 0) begin
        fail($sformatf("side %0d QP %0h: a Send found no receive WQE; post receives first",
                       q.side, q.cfg.qpn));
        return 0;
      end
      q.recv_wqe = q.rq_posted.pop_front();
      q.recv_idx = q.rq_posted_idx.pop_front();
      q.recv_bound = 1;
      q.recv_offset = 0;
      return 1;
    endfunction

    // Request from a scripted peer to a modelled responder; Sends and empty Writes only
    function void peer_request(int side, int unsigned qpn, pkt_t p, bytes_t payload);
      if (!qps[side].exists(qpn)) begin
        fail($sformatf("peer request to unknown QP %0h", qpn));
        return;
      end
      if (!(p.opcode <= `BSR_OP_SEND_ONLY_IMM || (p.opcode == `BSR_OP_WRITE_ONLY && payload.size() == 0))) begin
        fail($sformatf("peer request opcode %02h is not modelled", p.opcode));
        return;
      end
      respond(qps[side][qpn], p, payload, null);
    endfunction

    // Responder: one in-order request packet
    function void respond(qp_state q, pkt_t p, bytes_t payload, send_record r);
      longint unsigned dst;
      bit first;
      bit last;
      bit is_send;
      bit is_write;
      cqe_t c;
      int unsigned pmtu;

      if (p.psn != q.epsn)
        fail($sformatf("side %0d QP %0h: request PSN %h, expected %h", q.side, q.cfg.qpn, p.psn, q.epsn));
      pmtu = pmtu_bytes(q.cfg.pmtu_code);
      is_send = p.opcode <= `BSR_OP_SEND_ONLY_IMM;
      is_write = p.opcode >= `BSR_OP_WRITE_FIRST && p.opcode <= `BSR_OP_WRITE_ONLY_IMM;
      first = p.opcode inside {`BSR_OP_SEND_FIRST, `BSR_OP_SEND_ONLY, `BSR_OP_SEND_ONLY_IMM,
                               `BSR_OP_WRITE_FIRST, `BSR_OP_WRITE_ONLY, `BSR_OP_WRITE_ONLY_IMM};
      last = p.ackreq;

      // Sends on an SRQ collect their data until the completion names the WQE
      if (is_send && q.cfg.srq) begin
        if (first) q.srq_data = {};
        foreach (payload[i]) q.srq_data.push_back(payload[i]);
        q.recv_offset = first ? payload.size() : q.recv_offset + payload.size();
      end

      // Sends bind a receive WQE at their first packet and scatter into it
      else if (is_send) begin
        if (first) void'(bind_recv(q));
        if (payload.size() != 0) begin
          if (q.recv_offset + payload.size() > q.recv_wqe.len)
            fail($sformatf("side %0d QP %0h: Send longer than the receive WQE", q.side, q.cfg.qpn));
          else if (!translate(q.side, q.recv_wqe.lkey, q.cfg.pd, `BSR_ACC_LOCAL_WRITE,
                              q.recv_wqe.laddr + q.recv_offset, payload.size(), dst))
            fail($sformatf("side %0d QP %0h: receive key %h refuses the data", q.side, q.cfg.qpn,
                           q.recv_wqe.lkey));
          else place(q.side, dst, payload);
        end
        q.recv_offset += payload.size();
      end

      // Writes place at the RETH address plus the packet's offset in the message
      if (is_write && payload.size() != 0) begin
        longint unsigned va;
        va = r.wqe.raddr + longint'(psn_distance(r.first_psn, p.psn)) * pmtu;
        if (!translate(q.side, r.wqe.rkey, q.cfg.pd, `BSR_ACC_REMOTE_WRITE, va, payload.size(), dst))
          fail($sformatf("side %0d QP %0h: remote key %h refuses the Write", q.side, q.cfg.qpn,
                         r.wqe.rkey));
        else place(q.side, dst, payload);
      end

      // Reads and atomics answer from the responder's memory
      if (p.opcode == `BSR_OP_READ_REQ) serve_read(q, p, r);
      if (p.opcode == `BSR_OP_CMP_SWAP || p.opcode == `BSR_OP_FETCH_ADD) serve_atomic(q, p, r);

      // Completion of the message
      if (last) begin
        q.msn++;
        if (!is_send && q.cfg.srq && (p.opcode == `BSR_OP_WRITE_LAST_IMM || p.opcode == `BSR_OP_WRITE_ONLY_IMM))
          fail($sformatf("side %0d QP %0h: Write with Immediate on an SRQ is not modelled", q.side, q.cfg.qpn));
        if (is_send || p.opcode == `BSR_OP_WRITE_LAST_IMM || p.opcode == `BSR_OP_WRITE_ONLY_IMM) begin
          if (!is_send) void'(bind_recv(q));
          c = '{default: '0};
          c.wr_id = q.recv_wqe.wr_id;
          c.byte_len = is_send ? q.recv_offset : r.wqe.len;
          c.qpn = q.cfg.qpn;
          c.opcode = is_send ? `BSR_CQE_OP_RECV : `BSR_CQE_OP_RECV_WRITE_IMM;
          c.status = `BSR_ST_SUCCESS;
          c.wqe_idx = q.recv_idx;
          c.idx_log = q.cfg.rq_log;
          c.imm = p.imm;
          c.flags[`BSR_CQE_FLAG_IMM] = bsr_tb_pkg::op_has_immdt(p.opcode);
          c.flags[`BSR_CQE_FLAG_SOLICITED] = p.se;
          c.check_wr_id = 1;
          c.check_len = 1;
          c.check_opcode = 1;
          c.check_imm = 1;
          c.check_flags = 1;
          if (q.cfg.srq) begin
            c.wr_id = 0;
            c.check_wr_id = 0;
            c.idx_log = 0;
            q.srq_done.push_back(q.srq_data);
          end
          expect_cqe(q.side, q.cfg.qpn, 1, c);
          q.recv_bound = 0;
        end
      end
      q.msn_at_psn[p.psn] = q.msn;
      if (p.opcode == `BSR_OP_READ_REQ) q.msn_at_psn[r.last_psn] = q.msn;
      if (p.opcode == `BSR_OP_READ_REQ) q.epsn = r.last_psn + 1;
      else q.epsn = p.psn + 1;
      q.last_req_psn = q.epsn - 1;
      q.requests++;
    endfunction

    // Responder read: log the responses and copy the data to the requester
    function void serve_read(qp_state q, pkt_t p, send_record r);
      longint unsigned src;
      int unsigned pmtu;
      int unsigned npkts;
      pmtu = pmtu_bytes(q.cfg.pmtu_code);
      npkts = psn_distance(r.first_psn, r.last_psn) + 1;
      if (!translate(q.side, p.rkey, q.cfg.pd, `BSR_ACC_REMOTE_READ, p.va, p.dmalen, src)) begin
        fail($sformatf("side %0d QP %0h: remote key %h refuses the Read", q.side, q.cfg.qpn, p.rkey));
        return;
      end
      for (int unsigned i = 0; i < npkts; i++) begin
        pkt_t resp;
        bytes_t data;
        int unsigned len;
        len = p.dmalen - i * pmtu > pmtu ? pmtu : p.dmalen - i * pmtu;
        for (int unsigned k = 0; k < len; k++) data.push_back(src_byte(q.side, src + i * pmtu + k));
        resp = '{default: '0};
        resp.side = q.side;
        resp.dqpn = q.cfg.remote_qpn;
        resp.psn = r.first_psn + i;
        resp.opcode = npkts == 1 ? `BSR_OP_READ_RESP_ONLY : i == 0 ? `BSR_OP_READ_RESP_FIRST :
                      i == npkts - 1 ? `BSR_OP_READ_RESP_LAST : `BSR_OP_READ_RESP_MIDDLE;
        resp.msn = q.msn + (i == npkts - 1 ? 1 : 0);
        resp.syndrome = resp.opcode == `BSR_OP_READ_RESP_MIDDLE ? 8'h00 : 8'h1F;
        resp.payload_len = len;
        pkts.push_back(resp);
        read_response(1 - q.side, q.cfg.remote_qpn, resp.opcode, resp.psn, resp.msn, data);
      end
    endfunction

    // Responder atomic: execute once and return the original value
    function void serve_atomic(qp_state q, pkt_t p, send_record r);
      longint unsigned addr;
      bit [63:0] original;
      bit [63:0] result;
      bytes_t data;
      if (!translate(q.side, p.rkey, q.cfg.pd, `BSR_ACC_REMOTE_ATOMIC, p.va, 8, addr)) begin
        fail($sformatf("side %0d QP %0h: remote key %h refuses the atomic", q.side, q.cfg.qpn, p.rkey));
        return;
      end
      for (int i = 0; i < 8; i++) original[8 * i +: 8] = src_byte(q.side, addr + i);
      if (p.opcode == `BSR_OP_CMP_SWAP) result = (original == r.wqe.compare) ? r.wqe.swap : original;
      else result = original + r.wqe.swap;
      for (int i = 0; i < 8; i++) data.push_back(result[8 * i +: 8]);
      place(q.side, addr, data);
      data = {};
      for (int i = 0; i < 8; i++) data.push_back(original[8 * i +: 8]);
      begin
        pkt_t ack;
        ack = '{default: '0};
        ack.side = q.side;
        ack.dqpn = q.cfg.remote_qpn;
        ack.opcode = `BSR_OP_ATOMIC_ACK;
        ack.psn = p.psn;
        ack.msn = q.msn + 1;
        ack.syndrome = 8'h1F;
        pkts.push_back(ack);
      end
      atomic_response(1 - q.side, q.cfg.remote_qpn, p.psn, q.msn + 1, data);
    endfunction

    // Requester: read response data, and its AETH when it carries one
    function void read_response(int side, int unsigned qpn, bit [7:0] opcode, bit [23:0] psn,
                                bit [23:0] msn, bytes_t data);
      qp_state q;
      send_record r;
      longint unsigned dst;
      int unsigned pmtu;
      q = qps[side][qpn];
      pmtu = pmtu_bytes(q.cfg.pmtu_code);
      r = null;
      foreach (q.outstanding[i]) begin
        if (q.outstanding[i].wqe.opcode == `BSR_WQE_READ && psn_le(q.outstanding[i].first_psn, psn) &&
            psn_le(psn, q.outstanding[i].last_psn)) begin
          r = q.outstanding[i];
          break;
        end
      end
      if (r == null) begin
        fail($sformatf("side %0d QP %0h: read response PSN %h matches no Read", side, qpn, psn));
        return;
      end
      if (data.size() != 0) begin
        if (!translate(side, r.wqe.lkey, q.cfg.pd, `BSR_ACC_LOCAL_WRITE,
                       r.wqe.laddr + longint'(psn_distance(r.first_psn, psn)) * pmtu, data.size(), dst))
          fail($sformatf("side %0d QP %0h: local key refuses the read data", side, qpn));
        else place(side, dst, data);
      end
      r.read_bytes += data.size();
      if (opcode == `BSR_OP_READ_RESP_LAST || opcode == `BSR_OP_READ_RESP_ONLY) r.data_done = 1;
      if (opcode != `BSR_OP_READ_RESP_MIDDLE) void'(acknowledge(side, qpn, psn, msn));
    endfunction

    function void atomic_response(int side, int unsigned qpn, bit [23:0] psn, bit [23:0] msn,
                                  bytes_t data);
      qp_state q;
      longint unsigned dst;
      q = qps[side][qpn];
      foreach (q.outstanding[i]) begin
        if (q.outstanding[i].first_psn == psn && is_read_or_atomic(q.outstanding[i].wqe.opcode)) begin
          if (!translate(side, q.outstanding[i].wqe.lkey, q.cfg.pd, `BSR_ACC_LOCAL_WRITE,
                         q.outstanding[i].wqe.laddr, 8, dst))
            fail($sformatf("side %0d QP %0h: local key refuses the atomic result", side, qpn));
          else place(side, dst, data);
          q.outstanding[i].data_done = 1;
        end
      end
      void'(acknowledge(side, qpn, psn, msn));
    endfunction

    // Requester retirement: in order while SSN <= MSN, the last PSN <= the ACK's PSN,
    // and the WQE is not a Read or Atomic still waiting for its response
    function int unsigned acknowledge(int side, int unsigned qpn, bit [23:0] psn, bit [23:0] msn);
      qp_state q;
      int unsigned retired = 0;
      q = qps[side][qpn];
      while (q.outstanding.size() != 0) begin
        send_record r;
        r = q.outstanding[0];
        if (!psn_le(r.ssn[23:0], msn)) break;
        if (!psn_le(r.last_psn, psn)) break;
        if (is_read_or_atomic(r.wqe.opcode) && !r.data_done) break;
        retire(q, r, `BSR_ST_SUCCESS);
        void'(q.outstanding.pop_front());
        retired++;
      end
      return retired;
    endfunction

    function void retire(qp_state q, send_record r, bit [7:0] status);
      cqe_t c;
      if (status == `BSR_ST_SUCCESS && !r.wqe.flags[`BSR_WQE_FLAG_SIGNALED]) return;
      c = '{default: '0};
      c.wr_id = r.wqe.wr_id;
      c.byte_len = r.wqe.len;
      c.qpn = q.cfg.qpn;
      c.opcode = cqe_opcode_of(r.wqe.opcode);
      c.status = status;
      c.wqe_idx = r.sq_idx;
      c.idx_log = q.cfg.sq_log;
      c.check_wr_id = 1;
      c.check_len = status == `BSR_ST_SUCCESS;
      c.check_opcode = status == `BSR_ST_SUCCESS;
      expect_cqe(q.side, q.cfg.qpn, 0, c);
    endfunction

    // Every request acknowledged by the responder's final state
    function void acknowledge_all(int side, int unsigned qpn);
      qp_state q;
      qp_state peer;
      q = qps[side][qpn];
      if (!qps[1 - side].exists(q.cfg.remote_qpn)) return;
      peer = qps[1 - side][q.cfg.remote_qpn];
      void'(acknowledge(side, qpn, peer.last_req_psn, peer.msn));
      if (q.outstanding.size() != 0)
        fail($sformatf("side %0d QP %0h: %0d WQEs left after the final ACK", side, qpn,
                       q.outstanding.size()));
    endfunction

    function void acknowledge_everything();
      for (int side = 0; side < 2; side++) begin
        qp_state side_qps[int unsigned];
        side_qps = qps[side];
        foreach (side_qps[qpn]) acknowledge_all(side, qpn);
      end
    endfunction

    // A fatal error on the WQE with this SSN; the ones after it are flushed
    function void fail_wqe(int side, int unsigned qpn, int unsigned ssn, bit [7:0] status);
      qp_state q;
      q = qps[side][qpn];
      while (q.outstanding.size() != 0 && q.outstanding[0].ssn < ssn) begin
        retire(q, q.outstanding[0], `BSR_ST_SUCCESS);
        void'(q.outstanding.pop_front());
      end
      foreach (q.outstanding[i]) retire(q, q.outstanding[i], i == 0 ? status : `BSR_ST_WR_FLUSH_ERR);
      q.outstanding.delete();
      q.in_error = 1;
    endfunction

    // The MSN a responder reported for an acknowledgement at this PSN, or -1
    function longint msn_for_ack(int side, int unsigned qpn, bit [23:0] psn);
      qp_state q;
      if (!qps[side].exists(qpn)) return -1;
      q = qps[side][qpn];
      if (!q.msn_at_psn.exists(psn)) return -1;
      return q.msn_at_psn[psn];
    endfunction

    // Expected byte at a watched address; returns 0 when any value is allowed
    function bit expected_byte(int side, longint unsigned addr, output byte unsigned value);
      value = src_byte(side, addr);
      return !mem_dont_care[side].exists(addr);
    endfunction

    // Packet log for the capture check: one line per packet the model sent, requests and
    // the responses that are not plain ACKs (read responses, Atomic Acknowledges and NAKs)
    function bit write_log(string file, string labels[2]);
      int fd;
      int unsigned pmtu_of[2][int unsigned];
      pkt_t all[$];
      fd = $fopen(file, "w");
      if (fd == 0) return 0;
      for (int side = 0; side < 2; side++) begin
        qp_state side_qps[int unsigned];
        side_qps = qps[side];
        foreach (side_qps[qpn]) pmtu_of[side][side_qps[qpn].cfg.remote_qpn] = pmtu_bytes(side_qps[qpn].cfg.pmtu_code);
      end
      all = pkts;
      foreach (resp_pkts[i]) all.push_back(resp_pkts[i]);
      $fdisplay(fd, "direction,dqpn,opcode,psn,ackreq,se,reth_va,reth_rkey,reth_dmalen,ssn,syndrome,msn,pmtu");
      foreach (all[i]) begin
        pkt_t p;
        p = all[i];
        $fdisplay(fd, "%s,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d,%0d", labels[p.side], p.dqpn, p.opcode,
                  p.psn, p.ackreq, p.se, p.va, p.rkey, p.dmalen, p.ssn, p.syndrome, p.msn,
                  pmtu_of[p.side].exists(p.dqpn) ? pmtu_of[p.side][p.dqpn] : 0);
      end
      $fclose(fd);
      return 1;
    endfunction

    // Acknowledgement table for the capture check: MSN after each request PSN
    function bit write_ack_table(string file, string labels[2]);
      int fd;
      fd = $fopen(file, "w");
      if (fd == 0) return 0;
      $fdisplay(fd, "direction,dqpn,psn,msn,last");
      for (int side = 0; side < 2; side++) begin
        qp_state side_qps[int unsigned];
        side_qps = qps[side];
        foreach (side_qps[qpn]) begin
          qp_state q;
          q = side_qps[qpn];
          if (q.requests == 0) continue;
          foreach (q.msn_at_psn[psn])
            $fdisplay(fd, "%s,%0d,%0d,%0d,%0d", labels[side], q.cfg.remote_qpn, psn,
                      q.msn_at_psn[psn], psn == q.last_req_psn);
        end
      end
      $fclose(fd);
      return 1;
    endfunction


    // Responder reads and atomics for a scripted requester

    // One entry of a responder QP's response ring
    typedef struct {
      bit [23:0]   first_psn;
      bit [23:0]   last_psn;
      bit          atomic;
      bit [63:0]   original;
      bit [23:0]   msn;
      bit          retired;
    } resp_entry_t;

    resp_entry_t  resp_ring[2][int unsigned][$];
    pkt_t         resp_pkts[$];
    int unsigned  resp_order[2][int unsigned][bit [23:0]];
    int unsigned  resp_injected;

    // The data of an atomic ACK is its original value, least significant byte first
    function bytes_t bytes_of(bit [63:0] value);
      bytes_t b;
      for (int i = 0; i < 8; i++) b.push_back(value[8 * i +: 8]);
      return b;
    endfunction

    // Response AETH syndrome, an ACK with the credit field at 31
    localparam bit [7:0] RESP_AETH_ACK = 8'h1F;

    function bit [7:0] nak_syndrome(bit [4:0] code);
      return {`BSR_SYN_NAK, code};
    endfunction

    // Validate a Read or Atomic as the responder does, returning 0 when accepted
    function bit [7:0] resp_validate(int side, qp_state q, bit atomic, bit [63:0] va, bit [31:0] rkey,
                                     bit [31:0] len);
      longint unsigned addr;
      int unsigned right;
      right = atomic ? `BSR_ACC_REMOTE_ATOMIC : `BSR_ACC_REMOTE_READ;
      if (atomic && va[2:0] != 0) return nak_syndrome(`BSR_NAK_INV_REQ);
      if (!q.cfg.access[right]) return nak_syndrome(`BSR_NAK_REM_ACCESS);
      if (!translate(side, rkey, q.cfg.pd, right, va, atomic ? 8 : len, addr))
        return nak_syndrome(`BSR_NAK_REM_ACCESS);
      return 8'h00;
    endfunction

    // Reads and atomics the responder still holds against its IRD
    function int unsigned resp_active(int side, int unsigned qpn);
      int unsigned n = 0;
      if (!resp_ring[side].exists(qpn)) return 0;
      for (int i = 0; i < resp_ring[side][qpn].size(); i++) if (!resp_ring[side][qpn][i].retired) n++;
      return n;
    endfunction

    // The test saw the last response of the job that ends at this PSN
    function void resp_retire(int side, int unsigned qpn, bit [23:0] psn);
      if (!resp_ring[side].exists(qpn)) return;
      for (int i = 0; i < resp_ring[side][qpn].size(); i++)
        if (resp_ring[side][qpn][i].last_psn == psn) resp_ring[side][qpn][i].retired = 1;
    endfunction

    // Keep the ring IRD deep, dropping the oldest retired entry
    function void resp_push(int side, qp_state q, resp_entry_t e);
      resp_ring[side][q.cfg.qpn].push_back(e);
      if (resp_ring[side][q.cfg.qpn].size() > q.cfg.max_ird) begin
        for (int i = 0; i < resp_ring[side][q.cfg.qpn].size(); i++) begin
          if (resp_ring[side][q.cfg.qpn][i].retired) begin
            resp_ring[side][q.cfg.qpn].delete(i);
            break;
          end
        end
      end
    endfunction

    // Arrival order of each request, for the ACK order check
    function void resp_note_request(int side, int unsigned qpn, bit [23:0] psn);
      resp_order[side][qpn][psn] = resp_injected++;
    endfunction

    function int resp_request_order(int side, int unsigned qpn, bit [23:0] psn);
      if (!resp_order[side].exists(qpn) || !resp_order[side][qpn].exists(psn)) return -1;
      return resp_order[side][qpn][psn];
    endfunction

    // NAK for a refused request, which moves the QP to ERR
    function pkt_t resp_nak(qp_state q, bit [23:0] psn, bit [7:0] syndrome);
      pkt_t n;
      n = '{default: '0};
      n.side = q.side;
      n.dqpn = q.cfg.remote_qpn;
      n.opcode = `BSR_OP_ACK;
      n.psn = psn;
      n.syndrome = syndrome;
      n.msn = q.msn;
      q.in_error = 1;
      return n;
    endfunction

    // Response packets of a Read from psn over len bytes at va, with their data
    function void resp_read_packets(qp_state q, bit [23:0] psn, longint unsigned addr, bit [31:0] len,
                                    bit [23:0] msn, ref pkt_t resp[$], ref bytes_t data[$]);
      int unsigned pmtu;
      int unsigned npkts;
      pmtu = pmtu_bytes(q.cfg.pmtu_code);
      npkts = len == 0 ? 1 : (len + pmtu - 1) / pmtu;
      for (int unsigned i = 0; i < npkts; i++) begin
        pkt_t r;
        bytes_t d;
        int unsigned this_len;
        this_len = len - i * pmtu > pmtu ? pmtu : len - i * pmtu;
        for (int unsigned k = 0; k < this_len; k++) d.push_back(src_byte(q.side, addr + i * pmtu + k));
        r = '{default: '0};
        r.side = q.side;
        r.dqpn = q.cfg.remote_qpn;
        r.psn = psn + i;
        r.opcode = npkts == 1 ? `BSR_OP_READ_RESP_ONLY : i == 0 ? `BSR_OP_READ_RESP_FIRST :
                   i == npkts - 1 ? `BSR_OP_READ_RESP_LAST : `BSR_OP_READ_RESP_MIDDLE;
        r.msn = r.opcode == `BSR_OP_READ_RESP_MIDDLE ? 24'd0 : msn;
        r.syndrome = r.opcode == `BSR_OP_READ_RESP_MIDDLE ? 8'h00 : RESP_AETH_ACK;
        r.payload_len = this_len;
        resp.push_back(r);
        data.push_back(d);
      end
    endfunction

    // New RDMA Read from the peer. Returns the responses, or one NAK when refused.
    // The MSN counts the Read when it is validated.
    function void peer_read(int side, int unsigned qpn, bit [23:0] psn, bit [63:0] va, bit [31:0] rkey,
                            bit [31:0] len, ref pkt_t resp[$], ref bytes_t data[$]);
      qp_state q;
      bit [7:0] syndrome;
      longint unsigned addr;
      resp_entry_t e;
      bytes_t no_bytes;
      resp = {};
      data = {};
      if (!qps[side].exists(qpn)) begin
        fail($sformatf("peer Read to unknown QP %0h", qpn));
        return;
      end
      q = qps[side][qpn];
      resp_note_request(side, qpn, psn);
      if (q.in_error) return;
      if (psn != q.epsn) fail($sformatf("side %0d QP %0h: peer Read at PSN %h, expected %h", side, qpn, psn, q.epsn));
      syndrome = resp_validate(side, q, 0, va, rkey, len);
      if (syndrome == 8'h00 && resp_active(side, qpn) >= q.cfg.max_ird)
        syndrome = nak_syndrome(`BSR_NAK_INV_REQ);
      if (syndrome != 8'h00) begin
        resp.push_back(resp_nak(q, psn, syndrome));
        data.push_back(no_bytes);
        resp_pkts.push_back(resp[0]);
        return;
      end
      void'(translate(side, rkey, q.cfg.pd, `BSR_ACC_REMOTE_READ, va, len, addr));
      q.msn++;
      resp_read_packets(q, psn, addr, len, q.msn, resp, data);
      foreach (resp[i]) resp_pkts.push_back(resp[i]);
      e = '{default: '0};
      e.first_psn = psn;
      e.last_psn = psn + resp.size() - 1;
      e.msn = q.msn;
      resp_push(side, q, e);
      q.epsn = e.last_psn + 1;
      q.msn_at_psn[e.last_psn] = q.msn;
      q.last_req_psn = e.last_psn;
      q.requests++;
    endfunction

    // Value an atomic leaves in memory
    function bit [63:0] atomic_result(bit [7:0] opcode, bit [63:0] original, bit [63:0] swap_add,
                                      bit [63:0] compare);
      if (opcode == `BSR_OP_CMP_SWAP) return original == compare ? swap_add : original;
      return original + swap_add;
    endfunction

    // New Compare-and-Swap or Fetch-and-Add from the peer, executed at once in call order
    function void peer_atomic(int side, int unsigned qpn, bit [7:0] opcode, bit [23:0] psn, bit [63:0] va,
                              bit [31:0] rkey, bit [63:0] swap_add, bit [63:0] compare, ref pkt_t resp[$],
                              ref bytes_t data[$]);
      qp_state q;
      bit [7:0] syndrome;
      longint unsigned addr;
      bit [63:0] original;
      bit [63:0] result;
      bytes_t bytes;
      resp_entry_t e;
      pkt_t a;
      bytes_t no_bytes;
      resp = {};
      data = {};
      if (!qps[side].exists(qpn)) begin
        fail($sformatf("peer atomic to unknown QP %0h", qpn));
        return;
      end
      q = qps[side][qpn];
      resp_note_request(side, qpn, psn);
      if (q.in_error) return;
      if (psn != q.epsn)
        fail($sformatf("side %0d QP %0h: peer atomic at PSN %h, expected %h", side, qpn, psn, q.epsn));
      syndrome = resp_validate(side, q, 1, va, rkey, 8);
      if (syndrome == 8'h00 && resp_active(side, qpn) >= q.cfg.max_ird)
        syndrome = nak_syndrome(`BSR_NAK_INV_REQ);
      if (syndrome != 8'h00) begin
        resp.push_back(resp_nak(q, psn, syndrome));
        data.push_back(no_bytes);
        resp_pkts.push_back(resp[0]);
        return;
      end
      void'(translate(side, rkey, q.cfg.pd, `BSR_ACC_REMOTE_ATOMIC, va, 8, addr));
      for (int i = 0; i < 8; i++) original[8 * i +: 8] = src_byte(side, addr + i);
      result = atomic_result(opcode, original, swap_add, compare);
      for (int i = 0; i < 8; i++) bytes.push_back(result[8 * i +: 8]);
      place(side, addr, bytes);
      q.msn++;
      a = '{default: '0};
      a.side = side;
      a.dqpn = q.cfg.remote_qpn;
      a.opcode = `BSR_OP_ATOMIC_ACK;
      a.psn = psn;
      a.msn = q.msn;
      a.syndrome = RESP_AETH_ACK;
      resp.push_back(a);
      data.push_back(bytes_of(original));
      resp_pkts.push_back(a);
      e = '{default: '0};
      e.first_psn = psn;
      e.last_psn = psn;
      e.atomic = 1;
      e.original = original;
      e.msn = q.msn;
      resp_push(side, q, e);
      q.epsn = psn + 1;
      q.msn_at_psn[psn] = q.msn;
      q.last_req_psn = psn;
      q.requests++;
    endfunction

    // A duplicate Read is executed again from its own PSN with its own RETH when a ring entry
    // holds the PSN, and dropped when none does (the function then returns 0). The original
    // Read's MSN is given as the lower bound of the responses' AETH MSN.
    function bit peer_duplicate_read(int side, int unsigned qpn, bit [23:0] psn, bit [63:0] va,
                                     bit [31:0] rkey, bit [31:0] len, ref pkt_t resp[$], ref bytes_t data[$]);
      qp_state q;
      longint unsigned addr;
      resp = {};
      data = {};
      q = qps[side][qpn];
      resp_note_request(side, qpn, psn);
      if (q.in_error || !resp_ring[side].exists(qpn)) return 0;
      for (int i = 0; i < resp_ring[side][qpn].size(); i++) begin
        resp_entry_t e;
        e = resp_ring[side][qpn][i];
        if (e.atomic || !psn_le(e.first_psn, psn) || !psn_le(psn, e.last_psn)) continue;
        if (!translate(side, rkey, q.cfg.pd, `BSR_ACC_REMOTE_READ, va, len, addr)) begin
          fail($sformatf("side %0d QP %0h: duplicate Read at PSN %h is refused by its key", side, qpn, psn));
          return 0;
        end
        resp_read_packets(q, psn, addr, len, e.msn, resp, data);
        foreach (resp[k]) resp_pkts.push_back(resp[k]);
        return 1;
      end
      return 0;
    endfunction

    // A duplicate atomic is answered from its entry and not executed again
    function bit peer_duplicate_atomic(int side, int unsigned qpn, bit [23:0] psn, ref pkt_t resp[$],
                                       ref bytes_t data[$]);
      qp_state q;
      resp = {};
      data = {};
      q = qps[side][qpn];
      resp_note_request(side, qpn, psn);
      if (q.in_error || !resp_ring[side].exists(qpn)) return 0;
      for (int i = 0; i < resp_ring[side][qpn].size(); i++) begin
        pkt_t a;
        if (!resp_ring[side][qpn][i].atomic || resp_ring[side][qpn][i].first_psn != psn) continue;
        a = '{default: '0};
        a.side = side;
        a.dqpn = q.cfg.remote_qpn;
        a.opcode = `BSR_OP_ATOMIC_ACK;
        a.psn = psn;
        a.msn = resp_ring[side][qpn][i].msn;
        a.syndrome = RESP_AETH_ACK;
        resp.push_back(a);
        data.push_back(bytes_of(resp_ring[side][qpn][i].original));
        resp_pkts.push_back(a);
        return 1;
      end
      return 0;
    endfunction

    // RDMA Write Only with payload from the peer
    function void peer_write_only(int side, int unsigned qpn, bit [23:0] psn, bit [63:0] va, bit [31:0] rkey,
                                  bytes_t payload);
      qp_state q;
      longint unsigned addr;
      q = qps[side][qpn];
      resp_note_request(side, qpn, psn);
      if (q.in_error) return;
      if (psn != q.epsn) fail($sformatf("side %0d QP %0h: peer Write at PSN %h, expected %h", side, qpn, psn, q.epsn));
      if (!translate(side, rkey, q.cfg.pd, `BSR_ACC_REMOTE_WRITE, va, payload.size(), addr))
        fail($sformatf("side %0d QP %0h: peer Write refused by key %h", side, qpn, rkey));
      else place(side, addr, payload);
      q.msn++;
      q.msn_at_psn[psn] = q.msn;
      q.epsn = psn + 1;
      q.last_req_psn = psn;
      q.requests++;
    endfunction

    // Requester Reads and Atomics

    // The request a requester sends when it resumes at this PSN. Inside a Read
    // that is a new Read of the remaining bytes; elsewhere it is the packet first sent.
    function bit request_at(int side, int unsigned qpn, bit [23:0] psn, output pkt_t p);
      qp_state q;
      int unsigned offset;
      p = '{default: '0};
      if (!qps[side].exists(qpn)) return 0;
      q = qps[side][qpn];
      foreach (q.outstanding[i]) begin
        send_record r;
        r = q.outstanding[i];
        if (r.wqe.opcode != `BSR_WQE_READ || !psn_le(r.first_psn, psn) || !psn_le(psn, r.last_psn)) continue;
        offset = psn_distance(r.first_psn, psn) * pmtu_bytes(q.cfg.pmtu_code);
        p.side = side;
        p.dqpn = q.cfg.remote_qpn;
        p.opcode = `BSR_OP_READ_REQ;
        p.psn = psn;
        p.ackreq = 1;
        p.va = r.wqe.raddr + offset;
        p.rkey = r.wqe.rkey;
        p.dmalen = r.wqe.len - offset;
        p.ssn = r.ssn;
        return 1;
      end
      for (int k = pkts.size() - 1; k >= 0; k--) begin
        if (pkts[k].side == side && pkts[k].dqpn == q.cfg.remote_qpn && pkts[k].psn == psn &&
            !(pkts[k].opcode >= `BSR_OP_READ_RESP_FIRST && pkts[k].opcode <= `BSR_OP_ATOMIC_ACK)) begin
          p = pkts[k];
          return 1;
        end
      end
      return 0;
    endfunction

    // Status of placing a Read's data or an Atomic's result through the WQE's local key
    function bit [7:0] placement_status(int side, int unsigned qpn, sq_wqe_t w);
      longint unsigned dst;
      longint unsigned len;
      if (!qps[side].exists(qpn)) return `BSR_ST_GENERAL_ERR;
      len = w.opcode == `BSR_WQE_READ ? w.len : 8;
      if (!translate(side, w.lkey, qps[side][qpn].cfg.pd, `BSR_ACC_LOCAL_WRITE, w.laddr, len, dst))
        return `BSR_ST_LOC_PROT_ERR;
      return `BSR_ST_SUCCESS;
    endfunction

  endclass

  // Flush prediction

  // Every receive WQE posted and not yet bound completes flushed, in posting order
  function automatic void model_flush_rq(bsr_rc_model m, int side, int unsigned qpn);
    qp_state q;
    q = m.qps[side][qpn];
    while (q.rq_posted.size() != 0) begin
      cqe_t c;
      rq_wqe_t w;
      w = q.rq_posted.pop_front();
      c = '{default: '0};
      c.wr_id = w.wr_id;
      c.qpn = qpn;
      c.opcode = `BSR_CQE_OP_RECV;
      c.status = `BSR_ST_WR_FLUSH_ERR;
      c.wqe_idx = q.rq_posted_idx.pop_front();
      c.idx_log = q.cfg.rq_log;
      c.check_wr_id = 1;
      m.expect_cqe(side, qpn, 1, c);
    end
    q.in_error = 1;
  endfunction

  // A send WQE posted to a QP in ERR: no packet, one flushed completion
  function automatic void model_post_send_in_error(bsr_rc_model m, int side, int unsigned qpn, sq_wqe_t w);
    qp_state q;
    cqe_t c;
    q = m.qps[side][qpn];
    c = '{default: '0};
    c.wr_id = w.wr_id;
    c.qpn = qpn;
    c.status = `BSR_ST_WR_FLUSH_ERR;
    c.wqe_idx = q.sq_idx;
    c.idx_log = q.cfg.sq_log;
    c.check_wr_id = 1;
    m.expect_cqe(side, qpn, 0, c);
    q.next_ssn++;
    q.sq_idx = (q.sq_idx + 1) & 16'hFFFF;
  endfunction

  function automatic void model_post_recv_in_error(bsr_rc_model m, int side, int unsigned qpn, rq_wqe_t w);
    m.post_recv(side, qpn, w);
    model_flush_rq(m, side, qpn);
  endfunction

  // Congestion reaction point, from the parameter words

  typedef struct {
    bit          rp_en;
    bit          np_en;
    int unsigned cnp_interval;
    longint      line_rate;
    longint      min_rate;
    int unsigned gain;
    int unsigned alpha_log;
    int unsigned period_log;
    int unsigned byte_log;
    longint      ai;
    longint      hai;
    int unsigned fast_steps;
    longint      bucket;
  } cc_param_t;

  typedef struct {
    bit     active;
    bit     seen;
    longint rc0;
    longint rt0;
    longint alpha;
    int     t_cut;
    longint bytes;
  } cc_rate_t;

  function automatic bit [31:0] cc_param_word(cc_param_t p, int unsigned k);
    case (k)
      0: return {30'd0, p.np_en, p.rp_en};
      1: return p.cnp_interval;
      2: return p.line_rate;
      3: return p.min_rate;
      4: return p.gain;
      5: return p.alpha_log;
      6: return p.period_log;
      7: return p.byte_log;
      8: return p.ai;
      9: return p.hai;
      10: return p.fast_steps;
      11: return p.bucket;
      default: return 0;
    endcase
  endfunction

  // Rate in bytes per tick times 256 at tick t, with B bytes sent since the cut
  function automatic longint cc_rate_at(cc_param_t p, cc_rate_t s, int t, longint sent, output longint alpha);
    int unsigned e;
    longint timer_steps;
    longint byte_steps;
    longint n;
    longint past;
    longint hyper;
    longint target;
    longint rate;
    e = (t - s.t_cut) & 16'hFFFF;
    timer_steps = (e >> p.period_log) > 255 ? 255 : e >> p.period_log;
    byte_steps = ((s.bytes + sent) >> p.byte_log) > 255 ? 255 : (s.bytes + sent) >> p.byte_log;
    n = timer_steps + byte_steps;
    past = n > p.fast_steps ? n - p.fast_steps : 0;
    hyper = (timer_steps < byte_steps ? timer_steps : byte_steps);
    hyper = hyper > p.fast_steps ? hyper - p.fast_steps : 0;
    alpha = s.seen ? s.alpha >> ((e >> p.alpha_log) > 16 ? 16 : e >> p.alpha_log) : 65535;
    if (!s.active) return p.line_rate;
    target = s.rt0 + p.ai * past + p.hai * hyper;
    rate = target - ((s.rt0 - s.rc0) >> (n > 31 ? 31 : n));
    return rate > p.line_rate ? p.line_rate : rate;
  endfunction

  // A CNP accepted at tick t
  function automatic void cc_cut(cc_param_t p, ref cc_rate_t s, input int t, input longint sent);
    longint rate;
    longint alpha;
    longint rc;
    if (!p.rp_en) return;
    rate = cc_rate_at(p, s, t, sent, alpha);
    rc = rate - ((rate * alpha) >> 17);
    if (rc < p.min_rate) rc = p.min_rate;
    if (rc < 1) rc = 1;
    s.rc0 = rc;
    s.rt0 = rate > rc ? rate : rc;
    s.alpha = alpha + ((65535 - alpha) >> p.gain);
    s.t_cut = t & 16'hFFFF;
    s.bytes = 0;
    s.active = 1;
    s.seen = 1;
  endfunction

  // CNP frames that tshark decoded in a capture table of pcap_check.py, by direction, and how many of
  // them the link passed. Returns 0 when the table cannot be read.
  function automatic bit capture_cnps(input string csv_file, input string direction, output int unsigned sent,
                                      output int unsigned passed);
    int fd;
    string line;
    string fields[$];
    sent = 0;
    passed = 0;
    fd = $fopen(csv_file, "r");
    if (fd == 0) return 0;
    if ($fgets(line, fd) == 0) begin
      $fclose(fd);
      return 0;
    end
    while ($fgets(line, fd) != 0) begin
      int from;
      fields.delete();
      from = 0;
      for (int k = 0; k <= line.len(); k++) begin
        if (k == line.len() || line[k] == "," || line[k] == "\n") begin
          fields.push_back(line.substr(from, k - 1));
          from = k + 1;
        end
      end
      if (fields.size() < 6) begin
        $fclose(fd);
        return 0;
      end
      if (fields[2] == direction && fields[5] == "129") begin
        sent++;
        if (fields[3].len() >= 4 && fields[3].substr(0, 3) == "pass") passed++;
      end
    end
    $fclose(fd);
    return 1;
  endfunction

endpackage
