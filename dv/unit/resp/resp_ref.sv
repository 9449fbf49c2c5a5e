// Responder reference model

package resp_ref_pkg;

  localparam int PSN_MASK = 24'hFF_FFFF;

  // BTH opcodes
  localparam byte unsigned OP_SEND_FIRST = 8'h00;
  localparam byte unsigned OP_SEND_MIDDLE = 8'h01;
  localparam byte unsigned OP_SEND_LAST = 8'h02;
  localparam byte unsigned OP_SEND_LAST_IMM = 8'h03;
  localparam byte unsigned OP_SEND_ONLY = 8'h04;
  localparam byte unsigned OP_SEND_ONLY_IMM = 8'h05;
  localparam byte unsigned OP_WRITE_FIRST = 8'h06;
  localparam byte unsigned OP_WRITE_MIDDLE = 8'h07;
  localparam byte unsigned OP_WRITE_LAST = 8'h08;
  localparam byte unsigned OP_WRITE_LAST_IMM = 8'h09;
  localparam byte unsigned OP_WRITE_ONLY = 8'h0A;
  localparam byte unsigned OP_WRITE_ONLY_IMM = 8'h0B;

  // AETH syndromes
  localparam byte unsigned SYN_ACK = 8'h1F;
  localparam byte unsigned SYN_NAK_SEQ = 8'h60;
  localparam byte unsigned SYN_INV_REQ = 8'h61;
  localparam byte unsigned SYN_REM_ACCESS = 8'h62;
  localparam byte unsigned SYN_REM_OP = 8'h63;

  // CQE values
  localparam byte unsigned CQ_RECV = 8'd128;
  localparam byte unsigned CQ_RECV_WRITE_IMM = 8'd129;
  localparam byte unsigned ST_SUCCESS = 8'd0;
  localparam byte unsigned ST_LOC_LEN_ERR = 8'd1;
  localparam byte unsigned ST_LOC_PROT_ERR = 8'd4;
  localparam byte unsigned ST_REM_INV_REQ_ERR = 8'd9;

  // access bits
  localparam int ACC_LOCAL_WRITE = 1;
  localparam int ACC_REMOTE_READ = 2;
  localparam int ACC_REMOTE_WRITE = 4;

  typedef struct {
    bit is_nak;
    int psn;
    int msn;
    byte unsigned syn;
    bit eligible;
  } resp_t;

  typedef struct {
    bit qp_error;
    longint unsigned wr_id;
    int byte_len;
    int imm;
    bit has_imm;
    byte unsigned opcode;
    byte unsigned status;
    int wqe_idx;
    int last_psn;
    int wait_seq;
  } cqe_t;

  typedef struct {
    longint unsigned wr_id;
    longint unsigned addr;
    int lkey;
    int len;
  } rwqe_t;

  typedef struct {
    bit valid;
    int pd;
    int access;
    longint unsigned va;
    longint unsigned len;
    longint unsigned base;
    byte unsigned tag;
  } region_t;

  typedef struct {
    int qpn;
    byte unsigned opcode;
    int psn;
    bit ack_req;
    int paylen;
    longint unsigned va;
    int rkey;
    int dmalen;
    int imm;
    byte unsigned payload[];
  } packet_t;

  // memory regions, indexed by key bits 19:8
  region_t regions[int];

  function automatic bit key_check(int key, int pd, int access, longint unsigned va,
                                   longint unsigned len, output longint unsigned iova);
    region_t r;
    int index = (key >> 8) & 12'hFFF;
    iova = 0;
    if (len == 0 && key == 0) return 1;
    if ((key >>> 20) != 0 || !regions.exists(index)) return 0;
    r = regions[index];
    if (!r.valid || r.tag != (key & 8'hFF) || r.pd != pd) return 0;
    if ((r.access & access) != access) return 0;
    if (va < r.va || va + len > r.va + r.len) return 0;
    iova = r.base + (va - r.va);
    return 1;
  endfunction

  function automatic bit psn_after_or_equal(int a, int b);
    return (((a - b) & PSN_MASK) & 24'h80_0000) == 0;
  endfunction

  // one QP of the responder
  class qp_model;
    int qpn;
    int epsn;
    int msn;
    bit nak_sent;
    int msg;  // 0 none, 1 send, 2 write
    int cons;
    int prod;
    int pd;
    int access;
    int pmtu_bytes;
    int min_rnr;
    bit fenced;
    rwqe_t ring[int];
    rwqe_t bound;
    int bound_idx;
    int offset;
    longint unsigned write_va;
    int write_key;
    int write_total;
    resp_t resps[$];
    cqe_t cqes[$];
    // expected host bytes
    byte unsigned mem[longint unsigned];

    function new(int qpn, int epsn, int pd, int access, int pmtu_bytes, int min_rnr);
      this.qpn = qpn;
      this.epsn = epsn;
      this.pd = pd;
      this.access = access;
      this.pmtu_bytes = pmtu_bytes;
      this.min_rnr = min_rnr;
    endfunction

    function void post(rwqe_t wqe);
      ring[prod] = wqe;
      prod = (prod + 1) & 16'hFFFF;
    endfunction

    function void nak(byte unsigned syn, int msn_value);
      resp_t r;
      r.is_nak = 1;
      r.psn = epsn;
      r.msn = msn_value;
      r.syn = syn;
      r.eligible = 1;
      resps.push_back(r);
      nak_sent = 1;
    endfunction

    function void ack(int psn, bit eligible);
      resp_t r;
      r.is_nak = 0;
      r.psn = psn & PSN_MASK;
      r.msn = msn;
      r.syn = SYN_ACK;
      r.eligible = eligible;
      resps.push_back(r);
    endfunction

    function void error_cqe(byte unsigned status, byte unsigned opcode = CQ_RECV);
      cqe_t c;
      c.qp_error = 0;
      c.wr_id = bound.wr_id;
      c.status = status;
      c.opcode = opcode;
      c.wqe_idx = bound_idx;
      cqes.push_back(c);
    endfunction

    function void qp_error();
      cqe_t c;
      c.qp_error = 1;
      cqes.push_back(c);
    endfunction

    function void place(longint unsigned iova, const ref byte unsigned payload[]);
      foreach (payload[i]) mem[iova+i] = payload[i];
    endfunction

    function void take(packet_t p);
      int diff;
      bit send;
      bit write;
      bit first;
      bit middle;
      bit last;
      bit only;
      bit imm;
      bit binds;
      bit seq_bad;
      bit size_bad;
      int end_off;
      longint unsigned iova;

      if (fenced) return;
      diff = (p.psn - epsn) & PSN_MASK;
      send = p.opcode <= OP_SEND_ONLY_IMM;
      write = p.opcode >= OP_WRITE_FIRST && p.opcode <= OP_WRITE_ONLY_IMM;
      first = p.opcode == OP_SEND_FIRST || p.opcode == OP_WRITE_FIRST;
      middle = p.opcode == OP_SEND_MIDDLE || p.opcode == OP_WRITE_MIDDLE;
      last = p.opcode == OP_SEND_LAST || p.opcode == OP_SEND_LAST_IMM ||
          p.opcode == OP_WRITE_LAST || p.opcode == OP_WRITE_LAST_IMM;
      only = p.opcode == OP_SEND_ONLY || p.opcode == OP_SEND_ONLY_IMM ||
          p.opcode == OP_WRITE_ONLY || p.opcode == OP_WRITE_ONLY_IMM;
      imm = p.opcode == OP_SEND_LAST_IMM || p.opcode == OP_SEND_ONLY_IMM ||
          p.opcode == OP_WRITE_LAST_IMM || p.opcode == OP_WRITE_ONLY_IMM;
      binds = p.opcode == OP_SEND_FIRST || p.opcode == OP_SEND_ONLY ||
          p.opcode == OP_SEND_ONLY_IMM || p.opcode == OP_WRITE_LAST_IMM ||
          p.opcode == OP_WRITE_ONLY_IMM;

      // duplicate and out of sequence
      if (diff != 0 && (diff & 24'h80_0000)) begin
        ack(epsn - 1, 1);
        return;
      end
      if (diff != 0) begin
        if (!nak_sent) nak(SYN_NAK_SEQ, msn);
        return;
      end

      // opcode sequence and packet size
      seq_bad = ((first || only) && msg != 0) ||
          (send && (middle || last) && msg != 1) || (write && (middle || last) && msg != 2);
      size_bad = ((first || middle) && p.paylen != pmtu_bytes) || p.paylen > pmtu_bytes;
      if (seq_bad || size_bad) begin
        nak(SYN_INV_REQ, msn);
        if (msg == 1) error_cqe(ST_REM_INV_REQ_ERR);
        else qp_error();
        fenced = 1;
        return;
      end

      // empty receive queue
      if (binds && cons == prod) begin
        nak({3'b001, 5'(min_rnr)}, msn);
        return;
      end

      if (write && (first || only) && !(access & ACC_REMOTE_WRITE)) begin
        nak(SYN_REM_ACCESS, msn);
        qp_error();
        fenced = 1;
        return;
      end

      if (binds) begin
        bound = ring[cons];
        bound_idx = cons;
        cons = (cons + 1) & 16'hFFFF;
      end

      if (send) begin
        if (first || only) offset = 0;
        end_off = offset + p.paylen;
        if (end_off > bound.len) begin
          nak(SYN_INV_REQ, msn);
          error_cqe(ST_LOC_LEN_ERR);
          fenced = 1;
          return;
        end
        if (p.paylen > 0) begin
          if (!key_check(bound.lkey, pd, ACC_LOCAL_WRITE, bound.addr + offset, p.paylen, iova))
          begin
            nak(SYN_REM_OP, msn);
            error_cqe(ST_LOC_PROT_ERR);
            fenced = 1;
            return;
          end
          place(iova, p.payload);
        end
        offset = end_off;
        msg = (last || only) ? 0 : 1;
        epsn = (epsn + 1) & PSN_MASK;
        nak_sent = 0;
        if (last || only) begin
          cqe_t c;
          msn = (msn + 1) & PSN_MASK;
          c.qp_error = 0;
          c.wr_id = bound.wr_id;
          c.byte_len = offset;
          c.imm = p.imm;
          c.has_imm = imm;
          c.opcode = CQ_RECV;
          c.status = ST_SUCCESS;
          c.wqe_idx = bound_idx;
          c.last_psn = p.psn;
          cqes.push_back(c);
        end
        ack(p.psn, p.ack_req);
        return;
      end

      // RDMA Write
      if (first || only) begin
        offset = 0;
        write_va = p.va;
        write_key = p.rkey;
        write_total = p.dmalen;
      end
      end_off = offset + p.paylen;
      if (end_off > write_total || ((last || only) && end_off != write_total)) begin
        nak(SYN_INV_REQ, msn);
        if (binds) error_cqe(ST_REM_INV_REQ_ERR, CQ_RECV_WRITE_IMM);
        else qp_error();
        fenced = 1;
        return;
      end
      if (p.paylen > 0) begin
        if (!key_check(write_key, pd, ACC_REMOTE_WRITE, write_va + ((first || only) ? 0 : offset),
                       (first || only) ? write_total : p.paylen, iova)) begin
          nak(SYN_REM_ACCESS, msn);
          qp_error();
          fenced = 1;
          return;
        end
        void'(key_check(write_key, pd, ACC_REMOTE_WRITE, write_va + offset, p.paylen, iova));
        place(iova, p.payload);
      end
      offset = end_off;
      msg = (last || only) ? 0 : 2;
      epsn = (epsn + 1) & PSN_MASK;
      nak_sent = 0;
      if (last || only) begin
        msn = (msn + 1) & PSN_MASK;
        if (imm) begin
          cqe_t c;
          c.qp_error = 0;
          c.wr_id = bound.wr_id;
          c.byte_len = write_total;
          c.imm = p.imm;
          c.has_imm = 1;
          c.opcode = CQ_RECV_WRITE_IMM;
          c.status = ST_SUCCESS;
          c.wqe_idx = bound_idx;
          c.last_psn = p.psn;
          cqes.push_back(c);
        end
      end
      ack(p.psn, p.ack_req);
    endfunction
  endclass

endpackage
