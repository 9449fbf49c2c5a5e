// Requester completion reference model

package req_comp_model_pkg;

  localparam int ST_SUCCESS = 0;
  localparam int ST_FLUSH = 5;
  localparam int ST_LOC_QP_OP = 2;
  localparam int ST_LOC_PROT = 4;
  localparam int ST_BAD_RESP = 7;
  localparam int ST_REM_INV_REQ = 9;
  localparam int ST_REM_ACCESS = 10;
  localparam int ST_REM_OP = 11;
  localparam int ST_RETRY_EXC = 12;
  localparam int ST_RNR_RETRY_EXC = 13;

  localparam int OP_SEND = 0;
  localparam int OP_WRITE = 2;
  localparam int OP_READ = 4;
  localparam int OP_CMP_SWAP = 5;
  localparam int OP_FETCH_ADD = 6;

  typedef struct {
    int unsigned ssn;
    bit [23:0] first;
    bit [23:0] last;
    int op;
    bit signaled;
    int unsigned sq_idx;
    int unsigned len;
    longint unsigned wr_id;
  } wqe_t;

  typedef struct {
    longint unsigned wr_id;
    int status;
    int op;
    int unsigned len;
    int unsigned sq_idx;
    int unsigned ssn;
    bit needs_advance;
  } cqe_t;

  typedef struct {
    bit [23:0] psn;
    int unsigned offset;
    int unsigned ssn;
    int unsigned sq_idx;
  } rewind_t;

  // a is after b in 24-bit sequence space
  function automatic bit after(bit [23:0] a, bit [23:0] b);
    bit [23:0] diff = a - b;
    return diff != 0 && !diff[23];
  endfunction

  function automatic bit is_rd(int op);
    return op == OP_READ || op == OP_CMP_SWAP || op == OP_FETCH_ADD;
  endfunction

  class qp_model;
    int unsigned qpn;
    int retry_cnt;
    int rnr_limit;
    int pmtu_code;

    wqe_t list[$];
    bit [23:0] ack;
    bit [23:0] msn;
    bit [23:0] next_psn;
    int unsigned next_ssn;
    int unsigned next_sq;
    int unsigned retired_ssn;
    int retry_used;
    int rnr_used;
    bit rnr_wait;
    bit [23:0] rnr_psn;
    bit gap;
    bit fence;
    bit err_done;
    int err_status;
    bit flushed;
    bit rew_active;
    int unsigned rew_ssn;
    bit local_err;
    bit [23:0] local_psn;

    cqe_t exp_cqe[$];
    rewind_t exp_rewind[$];
    bit exp_qperr;
    bit exp_flush;
    int unsigned exp_flush_sq;
    int stat_nak;
    int stat_rnr;
    int stat_rexmit;
    int stat_timeout;
    int freed;
    int rd_freed;

    function new(int unsigned qpn, bit [23:0] start_psn, int retry_cnt, int rnr_limit,
                 int pmtu_code);
      this.qpn = qpn;
      this.retry_cnt = retry_cnt;
      this.rnr_limit = rnr_limit;
      this.pmtu_code = pmtu_code;
      ack = start_psn;
      next_psn = start_psn;
      msn = 0;
      next_ssn = 1;
      next_sq = 0;
      retired_ssn = 0;
    endfunction

    function automatic bit [23:0] end_psn();
      return next_psn;
    endfunction

    function automatic bit [23:0] rel(bit [23:0] p);
      return p - ack;
    endfunction

    function automatic bit live(bit [23:0] p);
      return list.size() != 0 && rel(p) < rel(end_psn());
    endfunction

    // oldest Read or Atomic still waiting for responses
    function automatic int awaited();
      int found = -1;
      foreach (list[i]) begin
        if (found < 0 && is_rd(list[i].op) && !after(ack, list[i].last)) found = i;
      end
      return found;
    endfunction

    function automatic bit [23:0] expected(int i);
      return after(list[i].first, ack) ? list[i].first : ack;
    endfunction

    function automatic wqe_t post(int op, int packets, bit signaled, int unsigned len,
                                  longint unsigned wr_id);
      wqe_t w;
      w.ssn = next_ssn;
      w.first = next_psn;
      w.last = next_psn + packets - 1;
      w.op = op;
      w.signaled = signaled;
      w.sq_idx = next_sq;
      w.len = len;
      w.wr_id = wr_id;
      next_ssn++;
      next_psn = next_psn + packets;
      next_sq = (next_sq + 1) & 16'hFFFF;
      if (flushed) begin
        freed++;
        if (is_rd(op)) rd_freed++;
      end else begin
        list.push_back(w);
        if (fence) retire();
      end
      return w;
    endfunction

    function automatic void progress(bit [23:0] p);
      if (list.size() != 0 && rel(p) != 0 && rel(p) <= rel(end_psn())) begin
        ack = p;
        gap = 0;
        retry_used = 0;
        rnr_used = 0;
      end
    endfunction

    function automatic void take_msn(bit [23:0] m);
      if (after(m, msn)) msn = m;
    endfunction

    function automatic void retire();
      bit more = 1;
      wqe_t w;
      bit ok;
      while (more && list.size() != 0) begin
        w = list[0];
        ok = !after(w.ssn[23:0], msn) && after(ack, w.last);
        more = ok || fence;
        if (more) retire_one(w, ok);
      end
    endfunction

    function automatic void retire_one(wqe_t w, bit ok);
      int status = ST_SUCCESS;
      cqe_t c;
      if (fence && err_done) begin
        status = ST_FLUSH;
      end else if (!ok && local_err && !err_done && after(local_psn, w.last)) begin
        status = ST_FLUSH;
      end else if (!ok) begin
        status = err_done ? ST_FLUSH : err_status;
        err_done = 1;
      end
      void'(list.pop_front());
      freed++;
      if (is_rd(w.op)) rd_freed++;
      retired_ssn = w.ssn;
      if (status != ST_SUCCESS || w.signaled) begin
        c.wr_id = w.wr_id;
        c.status = status;
        c.op = w.op;
        c.len = w.len;
        c.sq_idx = w.sq_idx;
        c.ssn = w.ssn;
        c.needs_advance = !fence && rew_active && w.ssn >= rew_ssn;
        exp_cqe.push_back(c);
      end
      if (list.size() == 0) begin
        rew_active = 0;
        if (fence && !flushed) begin
          flushed = 1;
          exp_flush = 1;
          exp_flush_sq = (w.sq_idx + 1) & 16'hFFFF;
        end
      end
    endfunction

    function automatic void fail(int status);
      fence = 1;
      err_status = status;
      exp_qperr = 1;
      rnr_wait = 0;
      gap = 0;
      retire();
    endfunction

    // the packet at p could not read its payload; its WQE takes the error
    function automatic void on_local_err(bit [23:0] p);
      if (fence) return;
      local_err = 1;
      local_psn = p;
      fail(ST_LOC_QP_OP);
    endfunction

    // the response at p could not be placed; its Read or Atomic takes the error
    function automatic void on_place_err(bit [23:0] p, int status);
      if (fence) return;
      local_err = 1;
      local_psn = p;
      fail(status);
    endfunction

    // go back to the oldest unacknowledged PSN
    function automatic void rewind();
      int a = awaited();
      int target = -1;
      rewind_t r;
      gap = 1;
      foreach (list[i]) begin
        if (target < 0 && !after(ack, list[i].last)) target = i;
      end
      if (target >= 0) begin
        r.psn = ack;
        r.offset = (ack - list[target].first) << (pmtu_code + 7);
        r.ssn = list[target].ssn;
        r.sq_idx = list[target].sq_idx;
        exp_rewind.push_back(r);
        rew_active = 1;
        rew_ssn = list[target].ssn;
        stat_rexmit++;
      end
    endfunction

    function automatic void retry_at();
      if (retry_used == retry_cnt) begin
        fail(ST_RETRY_EXC);
      end else begin
        retry_used++;
        retire();
        rewind();
      end
    endfunction

    function automatic void implied(bit [23:0] e, bit aeth, bit [23:0] m);
      if (gap && ack == e) return;
      progress(e);
      if (aeth) take_msn(m);
      retry_at();
    endfunction

    function automatic void on_ack(bit [23:0] q, bit [23:0] m);
      int a;
      if (fence || !live(q)) return;
      a = awaited();
      if (a >= 0 && rel(q) >= rel(expected(a))) begin
        implied(expected(a), 1'b1, m);
        return;
      end
      progress(q + 1);
      take_msn(m);
      retire();
    endfunction

    function automatic void on_nak_seq(bit [23:0] p, bit [23:0] m);
      int a;
      bit at_gap;
      if (fence) return;
      stat_nak++;
      if (!live(p)) return;
      if (rnr_wait && p == rnr_psn) return;
      a = awaited();
      if (a >= 0 && rel(p) > rel(expected(a))) begin
        implied(expected(a), 1'b1, m);
        return;
      end
      at_gap = gap && p == ack;
      progress(p);
      take_msn(m);
      if (at_gap || rnr_wait) begin
        retire();
        return;
      end
      retry_at();
    endfunction

    function automatic void on_rnr(bit [23:0] p, bit [23:0] m);
      int a;
      if (fence) return;
      stat_rnr++;
      if (!live(p)) return;
      if (rnr_wait && p == rnr_psn) return;
      a = awaited();
      if (a >= 0 && rel(p) > rel(expected(a))) begin
        implied(expected(a), 1'b1, m);
        return;
      end
      progress(p);
      take_msn(m);
      if (rnr_limit != 7 && rnr_used == rnr_limit) begin
        fail(ST_RNR_RETRY_EXC);
        return;
      end
      if (rnr_limit != 7) rnr_used++;
      rnr_wait = 1;
      rnr_psn = p;
      gap = 0;
      retire();
    endfunction

    function automatic void on_fatal(bit [23:0] p, bit [23:0] m, int status);
      if (fence) return;
      stat_nak++;
      if (!live(p)) return;
      progress(p);
      take_msn(m);
      fail(status);
    endfunction

    function automatic void on_data(bit [23:0] q, bit aeth, bit [23:0] m);
      int a;
      if (fence) return;
      a = awaited();
      if (a < 0) return;
      if (q == expected(a)) begin
        progress(q + 1);
        gap = 0;
        if (aeth) take_msn(m);
        retire();
      end else if (live(q) && rel(q) > rel(expected(a))) begin
        implied(expected(a), aeth, m);
      end
    endfunction

    function automatic void on_ack_timeout();
      if (fence) return;
      stat_timeout++;
      if (list.size() == 0 || ack == end_psn()) return;
      gap = 0;
      retry_at();
    endfunction

    function automatic void on_rnr_timeout();
      if (fence) return;
      rnr_wait = 0;
      retire();
      rewind();
    endfunction

    // Move to ERR by firmware

    // Records that meet the retirement rules complete as usual and the rest
    // are flushed. No error is reported, because firmware already knows.
    function automatic void on_qperr();
      if (fence) return;
      fence = 1;
      err_status = ST_FLUSH;
      rnr_wait = 0;
      gap = 0;
      retire();
      if (list.size() == 0 && !flushed) begin
        flushed = 1;
        exp_flush = 1;
        exp_flush_sq = next_sq;
      end
    endfunction
  endclass

endpackage
