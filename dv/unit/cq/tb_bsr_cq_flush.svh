// Flush engine stimulus and host read model

  localparam longint SQ_AREA = 64'h0000_0040_0000_0000;

  localparam longint RQ_AREA = 64'h0000_0050_0000_0000;

  typedef struct {
    logic [63:0] addr;
    int len;
    longint due;
    logic [7:0] tag;
  } rd_t;

  logic [511:0] sq_mem[longint];
  longint rd_err_addr[$];
  rd_t rd_q[$];
  int rd_beat = 0;
  int rd_lat = 40;
  int rd_count = 0;
  logic [`BSR_FR_W-1:0] range_q[$];

  // flush ranges
  always @(posedge clk) begin
    if (rst) begin
      s_range_valid <= 1'b0;
    end else if (!s_range_valid || s_range_ready) begin
      if (range_q.size() > 0) begin
        s_range_valid <= 1'b1;
        s_range_data  <= range_q.pop_front();
      end else begin
        s_range_valid <= 1'b0;
      end
    end
  end

  // Return each read as address-aligned beats after a fixed latency.
  always @(posedge clk) begin
    if (rst) begin
      m_rd_req_ready <= 1'b0;
      s_rd_valid <= 1'b0;
      s_rd_last <= 1'b0;
      s_rd_err <= 1'b0;
    end else begin
      m_rd_req_ready <= $urandom_range(3) != 0;
      if (m_rd_req_valid && m_rd_req_ready) begin
        rd_t r;
        int align;
        r.addr = m_rd_req_addr;
        r.len  = int'(m_rd_req_len);
        r.due  = cycle + rd_lat;
        r.tag  = m_rd_req_tag;
        rd_q.push_back(r);
        rd_count++;
        // SQ WQEs are 64 bytes and take tag 0, receive WQEs are 32 bytes and take tag 1
        align = (m_rd_req_tag == 8'd1) ? 32 : 64;
        if (m_rd_req_tag > 8'd1 || m_rd_req_addr % align != 0 || m_rd_req_len % align != 0 ||
            m_rd_req_len == 0 ||
            (m_rd_req_addr >> 12) != ((m_rd_req_addr + 64'(m_rd_req_len) - 1) >> 12)) begin
          $display("ERROR: flush read at %h length %0d", m_rd_req_addr, m_rd_req_len);
          errors++;
        end
      end
      s_rd_valid <= 1'b0;
      if (rd_q.size() > 0 && rd_q[0].due <= cycle) begin
        longint first;
        longint beat_addr;
        int beats;
        logic [DATA_W-1:0] data;
        bit err;
        first = longint'(rd_q[0].addr) & ~longint'(KEEP_W - 1);
        beats = int'((longint'(rd_q[0].addr) + rd_q[0].len - first + KEEP_W - 1) / KEEP_W);
        beat_addr = first + longint'(rd_beat) * KEEP_W;
        err = 1'b0;
        for (int b = 0; b < KEEP_W; b++) begin
          longint a;
          a = beat_addr + b;
          data[b*8+:8] = sq_mem.exists(a & ~longint'(63)) ? sq_mem[a & ~longint'(63)][(a%64)*8+:8] : 8'hEE;
        end
        foreach (rd_err_addr[i]) begin
          if (rd_err_addr[i] >= beat_addr && rd_err_addr[i] < beat_addr + KEEP_W) err = 1'b1;
        end
        s_rd_valid <= 1'b1;
        s_rd_tag   <= rd_q[0].tag;
        s_rd_data  <= data;
        s_rd_err   <= err;
        s_rd_last  <= rd_beat == beats - 1;
        if (rd_beat == beats - 1) begin
          rd_beat = 0;
          void'(rd_q.pop_front());
        end else begin
          rd_beat++;
        end
      end
    end
  end

  function automatic logic [7:0] cqe_opcode_of(logic [3:0] op);
    case (op)
      `BSR_WQE_WRITE, `BSR_WQE_WRITE_IMM: return `BSR_CQE_OP_WRITE;
      `BSR_WQE_READ: return `BSR_CQE_OP_READ;
      `BSR_WQE_CMP_SWAP: return `BSR_CQE_OP_CMP_SWAP;
      `BSR_WQE_FETCH_ADD: return `BSR_CQE_OP_FETCH_ADD;
      default: return `BSR_CQE_OP_SEND;
    endcase
  endfunction

  // Fill SQ ring slots and expect one flush CQE for each index of the range.
  task automatic flush_range(int c, int qpn, logic [63:0] base, int log2, logic [15:0] first,
                             logic [15:0] last, bit with_error);
    logic [`BSR_FR_W-1:0] r;
    logic [15:0] i;
    longint err_beat;
    err_beat = (longint'(base) + longint'((first + 16'd1) % (1 << log2)) * 64) / KEEP_W;
    if (with_error) rd_err_addr.push_back(err_beat * KEEP_W);
    i = first;
    while (i != last) begin
      logic [511:0] w;
      cr_t cr;
      longint a;
      a = longint'(base) + longint'(i % (1 << log2)) * 64;
      w = {16{$urandom}};
      w[`BSR_SWQE_OPCODE] = 4'($urandom_range(6));
      w[`BSR_SWQE_FLAGS] = 8'($urandom_range(1));
      w[`BSR_SWQE_WR_ID] = wr_id_next;
      wr_id_next++;
      sq_mem[a] = w;
      cr = '0;
      cr.cqn = 12'(c);
      cr.qpn = 24'(qpn);
      cr.status = `BSR_ST_WR_FLUSH_ERR;
      cr.wqe_idx = i;
      cr.source = 2'd3;
      if (!(with_error && a / KEEP_W == err_beat)) begin
        cr.wr_id = w[`BSR_SWQE_WR_ID];
        cr.byte_len = w[`BSR_SWQE_LEN];
        cr.opcode = cqe_opcode_of(w[`BSR_SWQE_OPCODE]);
      end
      pending[c].push_back(cr);
      i = i + 1'b1;
    end
    r = '0;
    r[`BSR_FR_QPN] = 16'(qpn);
    r[`BSR_FR_CQN] = 12'(c);
    r[`BSR_FR_BASE] = base;
    r[`BSR_FR_LOG] = 5'(log2);
    r[`BSR_FR_FIRST] = first;
    r[`BSR_FR_END] = last;
    range_q.push_back(r);
  endtask

  // Fill RQ ring slots and send a receive flush range in the responder's request stream. The
  // bound WQE, if any, completes first, then each index of the range.
  int range_count = 0;

  task automatic rq_flush_range(int c, int qpn, logic [63:0] base, int log2, logic [15:0] first,
                                logic [15:0] last, bit bound, logic [15:0] bound_idx, bit srq,
                                bit with_error);
    logic [CR_W-1:0] w;
    cr_t marker;
    cr_t cr;
    logic [15:0] i;
    longint err_beat;
    cr = '0;
    err_beat = (longint'(base) + longint'((first + 16'd1) % (1 << log2)) * 32) / KEEP_W;
    if (with_error) rd_err_addr.push_back(err_beat * KEEP_W);
    if (bound) begin
      cr = '0;
      cr.cqn = 12'(c);
      cr.qpn = 24'(qpn);
      cr.opcode = `BSR_CQE_OP_RECV;
      cr.status = `BSR_ST_WR_FLUSH_ERR;
      cr.wqe_idx = bound_idx;
      cr.wr_id = wr_id_next;
      cr.source = 2'd3;
      wr_id_next++;
      pending[c].push_back(cr);
    end
    w = '0;
    w[`BSR_RR_BOUND_WR_ID] = cr.wr_id;
    i = first;
    while (i != last) begin
      longint a;
      a = longint'(base) + longint'(i % (1 << log2)) * 32;
      if (!sq_mem.exists(a & ~longint'(63))) sq_mem[a & ~longint'(63)] = {16{$urandom}};
      sq_mem[a & ~longint'(63)][(a % 64)*8+:64] = wr_id_next;
      cr = '0;
      cr.cqn = 12'(c);
      cr.qpn = 24'(qpn);
      cr.opcode = `BSR_CQE_OP_RECV;
      cr.status = `BSR_ST_WR_FLUSH_ERR;
      cr.wqe_idx = i;
      cr.source = 2'd3;
      if (!(with_error && a / KEEP_W == err_beat)) cr.wr_id = wr_id_next;
      wr_id_next++;
      pending[c].push_back(cr);
      i = i + 1'b1;
    end
    w[`BSR_RR_CQN] = 12'(c);
    w[`BSR_RR_BASE] = base;
    w[`BSR_RR_QPN] = 16'(qpn);
    w[`BSR_RR_BOUND_IDX] = bound_idx;
    w[`BSR_RR_LOG] = 5'(log2);
    w[`BSR_RR_SRQ] = srq;
    w[`BSR_RR_BOUND] = bound;
    w[`BSR_RR_FIRST] = first;
    w[`BSR_RR_END] = last;
    w[`BSR_RR_SLOT] = 10'(qpn);
    w[`BSR_CR_FLAGS] = 8'd1 << `BSR_CR_FLAG_RANGE;
    marker = '0;
    marker.wr_id = 64'hF1A5_0000_0000_0000 + range_count;
    range_count++;
    range_words[marker.wr_id] = w;
    cr_q[1].push_back(marker);
    if (srq) expected_events[0].push_back({8'd3, 24'(qpn)});
  endtask

  // index of a wr_id in the CQE write log, or -1
  function automatic int logged_at(logic [63:0] wr_id);
    foreach (cqe_log[i]) if (cqe_log[i] == wr_id) return i;
    return -1;
  endfunction
