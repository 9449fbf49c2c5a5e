// Requester completion test

`include "bsr_defs.vh"

module tb_bsr_req_comp;

  import req_comp_model_pkg::*;

  localparam int NUM_SLOTS = 64;
  localparam int NUM_REC = 256;
  localparam int QPN_BASE = 16'h0100;
  localparam int MAX_QP = NUM_SLOTS;

  logic clk = 1'b0;
  logic rst = 1'b1;
  longint cycle = 0;
  int errors = 0;
  string test_name;
  int stall_pct;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic s_fill_valid;
  logic s_fill_ready;
  logic [`BSR_SLOT_W-1:0] s_fill_slot;
  logic [`BSR_CTX_W-1:0] s_fill_data;
  logic s_wb_valid;
  logic s_wb_ready;
  logic [`BSR_SLOT_W-1:0] s_wb_slot;
  logic [`BSR_SLICE_COMP_BYTES*8-1:0] s_wb_data;
  logic s_ap_valid;
  logic s_ap_ready;
  logic [`BSR_AP_W-1:0] s_ap_data;
  logic s_txerr_valid;
  logic s_txerr_ready;
  logic [`BSR_SLOT_W-1:0] s_txerr_slot;
  logic [`BSR_QPN_W-1:0] s_txerr_qpn;
  logic [23:0] s_txerr_psn;
  logic s_comp_valid;
  logic s_comp_ready;
  logic [`BSR_CI_W-1:0] s_comp_data;
  logic m_pin_valid;
  logic m_pin_ready;
  logic [`BSR_SLOT_W-1:0] m_pin_slot;
  logic m_rel_valid;
  logic m_rel_ready;
  logic [`BSR_HANDLE_W-1:0] m_rel_handle;
  logic m_cr_valid;
  logic m_cr_ready;
  logic [`BSR_CR_W-1:0] m_cr_data;
  logic m_local_valid;
  logic m_local_ready;
  logic m_local_commit;
  logic [`BSR_LI_W-1:0] m_local_data;
  logic m_rec_free_valid;
  logic m_tmr_valid;
  logic m_tmr_ready;
  logic [1:0] m_tmr_kind;
  logic [`BSR_QPN_W-1:0] m_tmr_qpn;
  logic [4:0] m_tmr_code;
  logic [7:0] m_tmr_gen;
  logic m_flush_valid;
  logic m_flush_ready;
  logic [`BSR_QPN_W-1:0] m_flush_qpn;
  logic [`BSR_IDX_W-1:0] m_flush_sq_idx;
  logic m_qperr_valid;
  logic m_qperr_ready;
  logic [`BSR_QPN_W-1:0] m_qperr_qpn;
  logic stat_nak_rx;
  logic stat_rnr_rx;
  logic stat_retransmit;
  logic stat_timeout;
  logic m_mchk_valid;
  logic m_mchk_ready;
  logic [`BSR_KEY_W-1:0] m_mchk_key;
  logic [`BSR_PD_W-1:0] m_mchk_pd;
  logic [`BSR_ACC_W-1:0] m_mchk_access;
  logic [`BSR_ADDR_W-1:0] m_mchk_va;
  logic [`BSR_LEN_W-1:0] m_mchk_len;
  logic [`BSR_QPN_W-1:0] m_mchk_qpn;
  logic s_mres_valid;
  logic s_mres_ready;
  logic [`BSR_MCHK_W-1:0] s_mres_status;
  logic [`BSR_ADDR_W-1:0] s_mres_iova;
  logic [21:0] s_mres_page_left;
  logic m_wr_req_valid;
  logic m_wr_req_ready;
  logic [`BSR_ADDR_W-1:0] m_wr_req_addr;
  logic [`BSR_PKTLEN_W-1:0] m_wr_req_len;
  logic m_wr_req_src;
  logic [`BSR_DATA_W-1:0] m_wr_req_data;
  logic [`BSR_BUF_AW-1:0] m_wr_req_ring;
  logic [`BSR_HANDLE_W-1:0] m_wr_req_handle;
  logic m_wr_req_release;
  logic [15:0] s_wr_next_seq;
  logic [15:0] s_wr_done_seq;
  logic s_wr_err_valid = 1'b0;
  logic s_wr_err_ready;
  logic [15:0] s_wr_err_seq;

  bsr_req_comp #(
      .NUM_SLOTS(NUM_SLOTS),
      .NUM_REC  (NUM_REC)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .s_fill_data(s_fill_data),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .s_ap_valid(s_ap_valid),
      .s_ap_ready(s_ap_ready),
      .s_ap_data(s_ap_data),
      .s_txerr_valid(s_txerr_valid),
      .s_txerr_ready(s_txerr_ready),
      .s_txerr_slot(s_txerr_slot),
      .s_txerr_qpn(s_txerr_qpn),
      .s_txerr_psn(s_txerr_psn),
      .s_comp_valid(s_comp_valid),
      .s_comp_ready(s_comp_ready),
      .s_comp_data(s_comp_data),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(m_pin_slot),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_handle(m_rel_handle),
      .m_cr_valid(m_cr_valid),
      .m_cr_ready(m_cr_ready),
      .m_cr_data(m_cr_data),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data),
      .m_local_commit(m_local_commit),
      .m_rec_free_valid(m_rec_free_valid),
      .m_tmr_valid(m_tmr_valid),
      .m_tmr_ready(m_tmr_ready),
      .m_tmr_kind(m_tmr_kind),
      .m_tmr_qpn(m_tmr_qpn),
      .m_tmr_code(m_tmr_code),
      .m_tmr_gen(m_tmr_gen),
      .m_flush_valid(m_flush_valid),
      .m_flush_ready(m_flush_ready),
      .m_flush_qpn(m_flush_qpn),
      .m_flush_sq_idx(m_flush_sq_idx),
      .m_qperr_valid(m_qperr_valid),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(m_qperr_qpn),
      .stat_nak_rx(stat_nak_rx),
      .stat_rnr_rx(stat_rnr_rx),
      .stat_retransmit(stat_retransmit),
      .stat_timeout(stat_timeout),
      .m_mchk_valid(m_mchk_valid),
      .m_mchk_ready(m_mchk_ready),
      .m_mchk_key(m_mchk_key),
      .m_mchk_pd(m_mchk_pd),
      .m_mchk_access(m_mchk_access),
      .m_mchk_va(m_mchk_va),
      .m_mchk_len(m_mchk_len),
      .m_mchk_qpn(m_mchk_qpn),
      .s_mres_valid(s_mres_valid),
      .s_mres_ready(s_mres_ready),
      .s_mres_status(s_mres_status),
      .s_mres_iova(s_mres_iova),
      .s_mres_page_left(s_mres_page_left),
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(m_wr_req_addr),
      .m_wr_req_len(m_wr_req_len),
      .m_wr_req_src(m_wr_req_src),
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_ring(m_wr_req_ring),
      .m_wr_req_handle(m_wr_req_handle),
      .m_wr_req_release(m_wr_req_release),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .s_wr_err_valid(s_wr_err_valid),
      .s_wr_err_ready(s_wr_err_ready),
      .s_wr_err_seq(s_wr_err_seq)
  );


  // reference state
  qp_model qps[MAX_QP];
  bit qp_used[MAX_QP];
  longint unsigned next_wr_id = 64'h1000;
  int appends = 0;
  int frees = 0;
  int pins_out[NUM_SLOTS];
  int handle_out[512];
  int handle_next = 0;
  int tmr_last_kind[MAX_QP];
  int tmr_last_gen[MAX_QP];
  int tmr_last_code[MAX_QP];
  int tmr_ops = 0;
  int adv_ssn[MAX_QP];
  bit adv_seen[MAX_QP];
  int credit_ssn[MAX_QP];
  bit [23:0] credit_psn[MAX_QP];
  bit credit_seen[MAX_QP];
  int cqe_count = 0;
  int local_count = 0;
  int flush_seen[MAX_QP];
  int qperr_seen[MAX_QP];
  int stat_nak_count = 0;
  int stat_rnr_count = 0;
  int stat_rexmit_count = 0;
  int stat_timeout_count = 0;
  int items_sent = 0;
  int ord_credited[MAX_QP];
  longint nak_taken = -1;
  int nak_latency_max = 0;

  // memory check model: identity translation, 4 KB pages, and a key
  // failure for the QP named by place_fault_qp when place_fault is 1
  int mchk_wait = 0;
  int mchk_count = 0;
  int place_fault = 0;
  int place_fault_qp = -1;
  always @(posedge clk) begin
    if (rst) begin
      s_mres_valid <= 1'b0;
      m_mchk_ready <= 1'b0;
      mchk_wait = 0;
    end else begin
      if (s_mres_valid && s_mres_ready) s_mres_valid <= 1'b0;
      if (m_mchk_valid && m_mchk_ready) begin
        mchk_count++;
        if (m_mchk_access != (1 << `BSR_ACC_LOCAL_WRITE) || m_mchk_key != 32'h100)
          fail_check($sformatf("placement check with key %0h access %0b", m_mchk_key,
                               m_mchk_access));
        s_mres_status <= (place_fault == 1 && m_mchk_qpn == QPN_BASE + place_fault_qp) ?
            `BSR_MCHK_KEY : `BSR_MCHK_OK;
        s_mres_iova <= m_mchk_va;
        s_mres_page_left <= 22'd4096 - m_mchk_va[11:0];
        mchk_wait = 3;
      end else if (mchk_wait > 0) begin
        mchk_wait--;
        if (mchk_wait == 0) s_mres_valid <= 1'b1;
      end
      m_mchk_ready <= ($urandom_range(99) >= stall_pct) && mchk_wait == 0 && !s_mres_valid;
    end
  end

  // host write model: every write completes a few cycles after it is taken,
  // and the first write while place_fault is 2 gets SLVERR
  longint write_due[$];
  bit write_bad[$];
  int place_writes = 0;
  longint unsigned inline_addr;
  longint unsigned inline_data;
  int inline_len = 0;
  always @(posedge clk) begin
    if (rst) begin
      s_wr_next_seq <= 16'd0;
      s_wr_done_seq <= 16'd0;
      m_wr_req_ready <= 1'b0;
      s_wr_err_valid <= 1'b0;
      write_due.delete();
      write_bad.delete();
    end else begin
      if (m_wr_req_valid && m_wr_req_ready) begin
        place_writes++;
        s_wr_next_seq <= s_wr_next_seq + 1'b1;
        write_due.push_back(cycle + 6);
        write_bad.push_back(place_fault == 2);
        if (place_fault == 2) place_fault = 0;
        if (!m_wr_req_src) begin
          inline_addr = m_wr_req_addr;
          inline_len = m_wr_req_len;
          inline_data = m_wr_req_data >> (8 * (m_wr_req_addr % (`BSR_DATA_W / 8)));
        end
        if (m_wr_req_release) begin
          if (handle_out[m_wr_req_handle] == 0)
            fail_check($sformatf("handle %0d released twice by a write", m_wr_req_handle));
          else handle_out[m_wr_req_handle]--;
        end
      end
      // an errored write completes only once its error is taken
      if (s_wr_err_valid && s_wr_err_ready) begin
        s_wr_err_valid <= 1'b0;
        void'(write_due.pop_front());
        void'(write_bad.pop_front());
        s_wr_done_seq <= s_wr_done_seq + 1'b1;
      end else if (!s_wr_err_valid && write_due.size() != 0 && write_due[0] <= cycle) begin
        if (write_bad[0]) begin
          s_wr_err_valid <= 1'b1;
          s_wr_err_seq   <= s_wr_done_seq;
        end else begin
          void'(write_due.pop_front());
          void'(write_bad.pop_front());
          s_wr_done_seq <= s_wr_done_seq + 1'b1;
        end
      end
      m_wr_req_ready <= ($urandom_range(99) >= stall_pct);
    end
  end

  function automatic void fail_check(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int qp_of(int unsigned qpn);
    return qpn - QPN_BASE;
  endfunction

  // output readiness, stalled at random when asked
  bit hold_local = 1'b0;
  always @(posedge clk) begin
    m_cr_ready <= ($urandom_range(99) >= stall_pct);
    m_local_ready <= ($urandom_range(99) >= stall_pct) && !hold_local;
    m_pin_ready <= ($urandom_range(99) >= stall_pct);
    m_rel_ready <= ($urandom_range(99) >= stall_pct);
    m_tmr_ready <= ($urandom_range(99) >= stall_pct);
    m_flush_ready <= ($urandom_range(99) >= stall_pct);
    m_qperr_ready <= ($urandom_range(99) >= stall_pct);
  end

  // The cache decides the local items in the order it took them, one a cycle
  // at most, after a stall drawn like the readies.
  int unsigned local_undecided = 0;
  initial m_local_commit = 1'b0;
  always @(posedge clk) begin
    local_undecided = local_undecided + (m_local_valid && m_local_ready) - m_local_commit;
    m_local_commit <= !rst && (local_undecided != 0) && ($urandom_range(99) >= stall_pct);
  end

  // handshake trace with +debug
  bit debug;
  initial debug = $test$plusargs("debug");
  always @(posedge clk) begin
    if (debug && !rst) begin
      if (s_ap_valid || s_comp_valid || s_fill_valid)
        $display("  cycle %0d: fill %b/%b append %b/%b item %b/%b", cycle, s_fill_valid,
                 s_fill_ready, s_ap_valid, s_ap_ready, s_comp_valid, s_comp_ready);
    end
  end

  // output monitors
  always @(posedge clk) begin
    if (!rst) begin
      if (s_comp_valid && s_comp_ready && s_comp_data[`BSR_CI_NET] &&
          s_comp_data[`BSR_PH_OPCODE] == `BSR_OP_ACK && s_comp_data[`BSR_PH_SYN] == 8'h60)
        nak_taken = cycle;
      if (m_cr_valid && m_cr_ready) check_cqe(m_cr_data);
      if (m_local_valid && m_local_ready) check_local(m_local_data);
      if (m_pin_valid && m_pin_ready) begin
        if (pins_out[m_pin_slot] == 0) fail_check($sformatf("pin of slot %0d returned twice",
                                                            m_pin_slot));
        else pins_out[m_pin_slot]--;
      end
      if (m_rel_valid && m_rel_ready) begin
        if (handle_out[m_rel_handle] == 0) fail_check($sformatf("handle %0d released twice",
                                                                m_rel_handle));
        else handle_out[m_rel_handle]--;
      end
      if (m_tmr_valid && m_tmr_ready) begin
        tmr_last_kind[qp_of(m_tmr_qpn)] = m_tmr_kind;
        tmr_last_gen[qp_of(m_tmr_qpn)] = m_tmr_gen;
        tmr_last_code[qp_of(m_tmr_qpn)] = m_tmr_code;
        tmr_ops++;
      end
      if (m_rec_free_valid) frees++;
      if (m_flush_valid && m_flush_ready) check_flush(m_flush_qpn, m_flush_sq_idx);
      if (m_qperr_valid && m_qperr_ready) qperr_seen[qp_of(m_qperr_qpn)]++;
      stat_nak_count += stat_nak_rx;
      stat_rnr_count += stat_rnr_rx;
      stat_rexmit_count += stat_retransmit;
      stat_timeout_count += stat_timeout;
    end
  end

  function automatic void check_cqe(logic [`BSR_CR_W-1:0] data);
    int qp = qp_of(data[`BSR_CR_QPN]);
    cqe_t e;
    cqe_count++;
    if (qp < 0 || qp >= MAX_QP || !qp_used[qp]) begin
      fail_check($sformatf("CQE for unknown QPN %0h", data[`BSR_CR_QPN]));
      return;
    end
    if (qps[qp].exp_cqe.size() == 0) begin
      fail_check($sformatf("QP %0d: unexpected CQE wr_id %0h status %0d", qp, data[`BSR_CR_WR_ID],
                           data[`BSR_CR_STATUS]));
      return;
    end
    e = qps[qp].exp_cqe.pop_front();
    if (data[`BSR_CR_WR_ID] != e.wr_id || data[`BSR_CR_STATUS] != e.status ||
        data[`BSR_CR_BYTE_LEN] != e.len || data[`BSR_CR_WQE_IDX] != e.sq_idx ||
        data[`BSR_CR_CQN] != (qp + 12'h40) || data[`BSR_CR_OPCODE] != cqe_op(e.op)) begin
      fail_check($sformatf(
                 "QP %0d: CQE wr_id %0h status %0d len %0d idx %0d cqn %0h op %0d, expected wr_id %0h status %0d len %0d idx %0d op %0d",
                 qp, data[`BSR_CR_WR_ID], data[`BSR_CR_STATUS], data[`BSR_CR_BYTE_LEN],
                 data[`BSR_CR_WQE_IDX], data[`BSR_CR_CQN], data[`BSR_CR_OPCODE], e.wr_id, e.status,
                 e.len, e.sq_idx, cqe_op(e.op)));
    end
    if (e.needs_advance && (!adv_seen[qp] || adv_ssn[qp] <= e.ssn)) begin
      fail_check($sformatf("QP %0d: CQE of SSN %0d before an ADVANCE past it", qp, e.ssn));
    end
  endfunction

  function automatic int cqe_op(int op);
    case (op)
      2, 3: return 1;
      4: return 2;
      5: return 3;
      6: return 4;
      default: return 0;
    endcase
  endfunction

  function automatic void check_local(logic [`BSR_LI_W-1:0] item);
    int qp = qp_of(item[`BSR_LI_QPN]);
    logic [127:0] body = item[`BSR_LI_BODY];
    local_count++;
    case (item[`BSR_LI_KIND])
      `BSR_LK_CREDIT: begin
        if (credit_seen[qp] && body[`BSR_LB_CREDIT_SSN] < credit_ssn[qp])
          fail_check($sformatf("QP %0d: credit SSN went back", qp));
        credit_seen[qp] = 1;
        credit_ssn[qp]  = body[`BSR_LB_CREDIT_SSN];
        credit_psn[qp]  = body[`BSR_LB_CREDIT_PSN];
        ord_credited[qp] += body[`BSR_LB_CREDIT_ORD];
      end
      `BSR_LK_ADVANCE: begin
        adv_seen[qp] = 1;
        adv_ssn[qp]  = body[`BSR_LB_ADV_SSN];
        $display("  QP %0d ADVANCE SSN %0d PSN %0h SQ %0d", qp, body[`BSR_LB_ADV_SSN],
                 body[`BSR_LB_ADV_PSN], body[`BSR_LB_ADV_SQ_IDX]);
      end
      `BSR_LK_REWIND: begin
        rewind_t r;
        $display("  QP %0d REWIND PSN %0h offset %0d SSN %0d SQ %0d", qp, body[`BSR_LB_REW_PSN],
                 body[`BSR_LB_REW_OFFSET], body[`BSR_LB_REW_SSN], body[`BSR_LB_REW_SQ_IDX]);
        if (nak_taken >= 0) begin
          $display("  NAK taken to REWIND out: %0d cycles", cycle - nak_taken);
          if (cycle - nak_taken > nak_latency_max) nak_latency_max = cycle - nak_taken;
          nak_taken = -1;
        end
        // A REWIND replaces the earlier ones of its QP that were not yet taken.
        while (qps[qp].exp_rewind.size() > 1 &&
               !(body[`BSR_LB_REW_PSN] == qps[qp].exp_rewind[0].psn &&
                 body[`BSR_LB_REW_SSN] == qps[qp].exp_rewind[0].ssn)) begin
          $display("  QP %0d REWIND PSN %0h merged into a later one", qp, qps[qp].exp_rewind[0].psn);
          void'(qps[qp].exp_rewind.pop_front());
        end
        adv_seen[qp] = 1;
        adv_ssn[qp] = body[`BSR_LB_REW_SSN];
        if (qps[qp].exp_rewind.size() == 0) begin
          fail_check($sformatf("QP %0d: unexpected REWIND", qp));
        end else begin
          r = qps[qp].exp_rewind.pop_front();
          if (body[`BSR_LB_REW_PSN] != r.psn || body[`BSR_LB_REW_OFFSET] != r.offset ||
              body[`BSR_LB_REW_SSN] != r.ssn || body[`BSR_LB_REW_SQ_IDX] != r.sq_idx)
            fail_check($sformatf(
                       "QP %0d: REWIND expected PSN %0h offset %0d SSN %0d SQ %0d", qp, r.psn,
                       r.offset, r.ssn, r.sq_idx));
        end
      end
      default: fail_check($sformatf("local item of kind %0d", item[`BSR_LI_KIND]));
    endcase
  endfunction

  function automatic void check_flush(int unsigned qpn, int unsigned sq_idx);
    int qp = qp_of(qpn);
    flush_seen[qp]++;
    if (!qps[qp].exp_flush) fail_check($sformatf("QP %0d: unexpected flush", qp));
    else if (sq_idx != qps[qp].exp_flush_sq)
      fail_check($sformatf("QP %0d: flush SQ index %0d, expected %0d", qp, sq_idx,
                           qps[qp].exp_flush_sq));
    if (qps[qp].exp_cqe.size() != 0)
      fail_check($sformatf("QP %0d: flush before %0d CQEs", qp, qps[qp].exp_cqe.size()));
  endfunction

  // fill one QP's context into its slot
  task automatic open_qp(int qp, bit [23:0] start_psn, int retry_cnt = 3, int rnr_limit = 7,
                         int pmtu = 3);
    logic [`BSR_CTX_W-1:0] ctx = '0;
    qps[qp] = new(QPN_BASE + qp, start_psn, retry_cnt, rnr_limit, pmtu);
    qp_used[qp] = 1;
    ctx[`BSR_CB_PMTU] = pmtu;
    ctx[`BSR_CB_RETRY_CNT] = retry_cnt;
    ctx[`BSR_CB_RNR_RETRY] = rnr_limit;
    ctx[`BSR_CB_ACK_TIMEOUT] = 5'd14;
    ctx[`BSR_CB_SEND_CQN] = qp + 12'h40;
    ctx[`BSR_CB_COMP_PSN] = start_psn;
    drive_fill(qp, ctx);
  endtask

  // Inputs change on the falling edge and are sampled with ready on the
  // rising edge, so two calls in one time step never race.
  task automatic drive_fill(int slot, logic [`BSR_CTX_W-1:0] ctx);
    @(negedge clk);
    s_fill_valid = 1'b1;
    s_fill_slot = slot;
    s_fill_data = ctx;
    @(posedge clk);
    while (!s_fill_ready) @(posedge clk);
    @(negedge clk);
    s_fill_valid = 1'b0;
  endtask

  // append one WQE, as the transmit unit does at its start
  // With hold set, s_ap_valid stays high so that the next post follows in the
  // next cycle.
  task automatic post(int qp, int op, int packets, bit signaled = 1, bit hold = 0);
    logic [`BSR_AP_W-1:0] ap = '0;
    wqe_t w;
    int unsigned len = packets * (128 << qps[qp].pmtu_code);
    w = qps[qp].post(op, packets, signaled, len, next_wr_id);
    next_wr_id++;
    ap[`BSR_AP_SLOT] = qp;
    ap[`BSR_AP_QPN] = QPN_BASE + qp;
    ap[`BSR_AP_SSN] = w.ssn;
    ap[`BSR_AP_FIRST_PSN] = w.first;
    ap[`BSR_AP_LAST_PSN] = w.last;
    ap[`BSR_AP_OPCODE] = op;
    ap[`BSR_AP_FLAGS] = {7'd0, signaled};
    ap[`BSR_AP_SQ_IDX] = w.sq_idx;
    ap[`BSR_AP_LEN] = len;
    ap[`BSR_AP_LADDR] = 64'h8000_0000 + w.wr_id * 4096;
    ap[`BSR_AP_LKEY] = 32'h100;
    ap[`BSR_AP_WR_ID] = w.wr_id;
    @(negedge clk);
    s_ap_valid = 1'b1;
    s_ap_data  = ap;
    @(posedge clk);
    while (!s_ap_ready) @(posedge clk);
    appends++;
    if (!hold) begin
      @(negedge clk);
      s_ap_valid = 1'b0;
    end
  endtask

  function automatic logic [`BSR_CI_W-1:0] net_item(int qp, int opcode, bit [23:0] psn,
                                                     int syndrome, bit [23:0] msn);
    logic [`BSR_CI_W-1:0] item = '0;
    item[`BSR_CI_SLOT] = qp;
    item[`BSR_CI_STATE] = `BSR_QPS_RTS;
    item[`BSR_CI_NET] = 1'b1;
    item[`BSR_CI_QPN] = QPN_BASE + qp;
    item[`BSR_PH_OPCODE] = opcode;
    item[`BSR_PH_PSN] = psn;
    item[`BSR_PH_SYN] = syndrome;
    item[`BSR_PH_MSN] = msn;
    item[`BSR_ND_HANDLE] = handle_next;
    return item;
  endfunction

  // send one item and update the reference when it is taken
  task automatic send_item(logic [`BSR_CI_W-1:0] item, bit wait_taken = 1);
    int qp = item[`BSR_CI_SLOT];
    @(negedge clk);
    s_comp_valid = 1'b1;
    s_comp_data  = item;
    pins_out[qp]++;
    if (item[`BSR_CI_NET]) begin
      handle_out[item[`BSR_ND_HANDLE]]++;
      handle_next = (handle_next + 1) % 512;
    end
    @(posedge clk);
    while (!s_comp_ready) @(posedge clk);
    items_sent++;
    model_item(item);
    if (wait_taken) begin
      @(negedge clk);
      s_comp_valid = 1'b0;
    end
  endtask

  function automatic void model_item(logic [`BSR_CI_W-1:0] item);
    int qp = item[`BSR_CI_SLOT];
    qp_model m = qps[qp];
    int opcode = item[`BSR_PH_OPCODE];
    bit [23:0] psn = item[`BSR_PH_PSN];
    bit [7:0] syn = item[`BSR_PH_SYN];
    bit [23:0] msn = item[`BSR_PH_MSN];
    if (!item[`BSR_CI_NET]) begin
      if (item[`BSR_LB_TIMER_KIND] == 1) m.on_ack_timeout();
      else m.on_rnr_timeout();
      return;
    end
    if (opcode == `BSR_OP_ACK) begin
      case (syn[7:5])
        3'b000: m.on_ack(psn, msn);
        3'b001: m.on_rnr(psn, msn);
        3'b011: begin
          case (syn[4:0])
            0: m.on_nak_seq(psn, msn);
            1, 4: m.on_fatal(psn, msn, ST_REM_INV_REQ);
            2: m.on_fatal(psn, msn, ST_REM_ACCESS);
            3: m.on_fatal(psn, msn, ST_REM_OP);
            default: m.on_fatal(psn, msn, ST_BAD_RESP);
          endcase
        end
        default: m.on_fatal(psn, msn, ST_BAD_RESP);
      endcase
    end else begin
      m.on_data(psn, opcode != `BSR_OP_READ_RESP_MIDDLE, msn);
    end
  endfunction

  // report a failed payload read of the packet at psn, as the transmitter does
  task automatic tx_err(int qp, bit [23:0] psn);
    @(negedge clk);
    s_comp_valid = 1'b0;
    s_txerr_valid = 1'b1;
    s_txerr_slot = qp;
    s_txerr_qpn = QPN_BASE + qp;
    s_txerr_psn = psn;
    @(posedge clk);
    while (!s_txerr_ready) @(posedge clk);
    qps[qp].on_local_err(psn);
    @(negedge clk);
    s_txerr_valid = 1'b0;
  endtask

  task automatic ack(int qp, bit [23:0] psn, bit [23:0] msn);
    send_item(net_item(qp, `BSR_OP_ACK, psn, 8'h1F, msn));
  endtask

  task automatic nak(int qp, bit [23:0] psn, bit [23:0] msn, int code);
    send_item(net_item(qp, `BSR_OP_ACK, psn, {3'b011, code[4:0]}, msn));
  endtask

  task automatic rnr(int qp, bit [23:0] psn, bit [23:0] msn, int timer_code);
    send_item(net_item(qp, `BSR_OP_ACK, psn, {3'b001, timer_code[4:0]}, msn));
  endtask

  // every Read in these cases is a whole number of PMTU packets
  task automatic read_resp(int qp, int opcode, bit [23:0] psn, bit [23:0] msn);
    logic [`BSR_CI_W-1:0] item = net_item(qp, opcode, psn, 8'h1F, msn);
    item[`BSR_PH_PAYLEN] = 128 << qps[qp].pmtu_code;
    send_item(item);
  endtask

  // fire the QP's timer with the generation it was last armed with
  task automatic fire_timer(int qp);
    logic [`BSR_CI_W-1:0] item = '0;
    item[`BSR_CI_SLOT] = qp;
    item[`BSR_CI_STATE] = `BSR_QPS_RTS;
    item[`BSR_CI_QPN] = QPN_BASE + qp;
    item[`BSR_CI_KIND] = `BSR_LK_TIMER;
    item[`BSR_LB_TIMER_KIND] = tmr_last_kind[qp];
    item[`BSR_LB_TIMER_GEN] = tmr_last_gen[qp];
    if (tmr_last_kind[qp] == 0) fail_check($sformatf("QP %0d: timer fired while idle", qp));
    send_item(item);
  endtask

  task automatic settle(int cycles = 40);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic int cqes_left(int qp);
    return qps[qp].exp_cqe.size();
  endfunction

  // every expected output was seen and every resource came back
  task automatic final_checks();
    int occupancy;
    int held = 0;
    settle(100);
    occupancy = appends - frees;
    foreach (qp_used[qp]) begin
      if (!qp_used[qp]) continue;
      held += qps[qp].list.size();
      if (qps[qp].exp_cqe.size() != 0)
        fail_check($sformatf("QP %0d: %0d CQEs missing, first wr_id %0h", qp,
                             qps[qp].exp_cqe.size(), qps[qp].exp_cqe[0].wr_id));
      if (qps[qp].exp_rewind.size() != 0)
        fail_check($sformatf("QP %0d: %0d REWINDs missing", qp, qps[qp].exp_rewind.size()));
      if (qps[qp].retired_ssn != 0 && (!credit_seen[qp] ||
                                       credit_ssn[qp] != qps[qp].retired_ssn))
        fail_check($sformatf("QP %0d: last credit SSN %0d, expected %0d", qp, credit_ssn[qp],
                             qps[qp].retired_ssn));
      if (qps[qp].exp_qperr != (qperr_seen[qp] != 0) || qperr_seen[qp] > 1)
        fail_check($sformatf("QP %0d: %0d QP error requests", qp, qperr_seen[qp]));
      if (qps[qp].exp_flush != (flush_seen[qp] != 0) || flush_seen[qp] > 1)
        fail_check($sformatf("QP %0d: %0d flush hand-offs", qp, flush_seen[qp]));
      if (ord_credited[qp] != qps[qp].rd_freed)
        fail_check($sformatf("QP %0d: credits retire %0d Reads and Atomics, expected %0d", qp,
                             ord_credited[qp], qps[qp].rd_freed));
    end
    if (occupancy != held)
      fail_check($sformatf("record pool holds %0d records, expected %0d", occupancy, held));
    foreach (pins_out[i]) if (pins_out[i] != 0) fail_check($sformatf("slot %0d: %0d pins held", i,
                                                                     pins_out[i]));
    foreach (handle_out[i]) if (handle_out[i] != 0) fail_check($sformatf("handle %0d not released", i));
    begin
      int nak_sum = 0, rnr_sum = 0, rexmit_sum = 0, timeout_sum = 0;
      foreach (qp_used[qp]) begin
        if (!qp_used[qp]) continue;
        nak_sum += qps[qp].stat_nak;
        rnr_sum += qps[qp].stat_rnr;
        rexmit_sum += qps[qp].stat_rexmit;
        timeout_sum += qps[qp].stat_timeout;
      end
      if (nak_sum != stat_nak_count || rnr_sum != stat_rnr_count ||
          rexmit_sum != stat_rexmit_count || timeout_sum != stat_timeout_count)
        fail_check($sformatf(
                   "statistics NAK %0d RNR %0d retransmit %0d timeout %0d, expected %0d %0d %0d %0d",
                   stat_nak_count, stat_rnr_count, stat_rexmit_count, stat_timeout_count, nak_sum,
                   rnr_sum, rexmit_sum, timeout_sum));
    end
    $display("checked: %0d CQEs, %0d local items, %0d timer requests, %0d records appended, %0d freed",
             cqe_count, local_count, tmr_ops, appends, frees);
    $display("placement: %0d checks, %0d host writes", mchk_count, place_writes);
  endtask

  function automatic void expect_cqes(int qp, int left, string step);
    if (cqes_left(qp) != left)
      fail_check($sformatf("QP %0d after %s: %0d CQEs outstanding, expected %0d", qp, step,
                           cqes_left(qp), left));
  endfunction

  function automatic void expect_model(bit condition, string message);
    if (!condition) fail_check({"reference model: ", message});
  endfunction

  `include "req_comp_qperr_cases.svh"
  `include "req_comp_fatal_cases.svh"
  `include "req_comp_cases.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "worked";
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    s_fill_valid = 0;
    s_fill_slot = 0;
    s_fill_data = '0;
    s_wb_valid = 0;
    s_wb_slot = 0;
    s_ap_valid = 0;
    s_ap_data = '0;
    s_comp_valid = 0;
    s_comp_data = '0;
    s_txerr_valid = 0;
    s_txerr_slot = 0;
    s_txerr_qpn = 0;
    s_txerr_psn = 0;
    foreach (tmr_last_kind[i]) tmr_last_kind[i] = 0;
    $display("test %s, output stall %0d%%", test_name, stall_pct);
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (5) @(posedge clk);

    fork
      begin
        run_case(test_name);
        final_checks();
      end
      begin
        repeat (400000) @(posedge clk);
        fail_check("time-out");
      end
    join_any
    disable fork;

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
