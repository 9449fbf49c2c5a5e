// Responder unit testbench

`include "bsr_defs.vh"

module tb_bsr_resp;

  import resp_ref_pkg::*;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
  localparam int RING_BYTES = 1 << `BSR_BUF_AW;
  localparam int RQ_LOG = 6;
  localparam longint unsigned RQ_BASE = 64'h0010_0000;
  localparam longint unsigned SRQ_BASE = 64'h0080_0000;
  localparam int PD = 24'h00_0042;

  logic clk = 0;
  logic rst = 1;
  always #1 clk = ~clk;

  // test settings
  string test_name;
  int rd_latency = 20;
  int wr_latency = 40;
  int ready_percent = 80;
  bit back_to_back = 0;
  int open_ready_percent = 70;
  int errors = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  //--------------------------------------------------------------------------
  // device under test

  logic rxreq_valid;
  logic rxreq_ready;
  logic [`BSR_CI_W-1:0] rxreq_data;
  logic fill_valid;
  logic fill_ready_rx;
  logic fill_ready_rd;
  logic [`BSR_SLOT_W-1:0] fill_slot;
  logic [`BSR_CTX_W-1:0] fill_data;
  logic wb_valid = 0;
  logic wb_ready_rx;
  logic wb_ready_rd;
  logic [`BSR_SLOT_W-1:0] wb_slot = 0;
  logic [383:0] wb_data_rx;
  logic [191:0] wb_data_rd;
  logic db_srq_valid;
  logic db_srq_ready;
  logic [`BSR_DB_W-1:0] db_srq_data;
  logic tw_srq_valid;
  logic tw_srq_ready;
  logic [`BSR_TW_W-1:0] tw_srq_data;
  logic rd_req_valid;
  logic rd_req_ready;
  logic [63:0] rd_req_addr;
  logic [12:0] rd_req_len;
  logic [7:0] rd_req_tag;
  logic rd_valid;
  logic [DATA_W-1:0] rd_data;
  logic [7:0] rd_tag;
  logic rd_last;
  logic rd_err;
  logic wr_req_valid;
  logic wr_req_ready;
  logic [63:0] wr_req_addr;
  logic [12:0] wr_req_len;
  logic wr_req_src;
  logic [DATA_W-1:0] wr_req_data;
  logic [`BSR_BUF_AW-1:0] wr_req_ring;
  logic [8:0] wr_req_handle;
  logic wr_req_release;
  logic [7:0] wr_req_tag;
  logic [15:0] wr_next_seq;
  logic [15:0] wr_done_seq;
  logic wr_err_valid;
  logic wr_err_ready;
  logic [15:0] wr_err_seq;
  logic mchk_valid;
  logic mchk_ready;
  logic [31:0] mchk_key;
  logic [23:0] mchk_pd;
  logic [3:0] mchk_access;
  logic [63:0] mchk_va;
  logic [31:0] mchk_len;
  logic [15:0] mchk_qpn;
  logic [7:0] mchk_tag;
  logic mres_valid;
  logic mres_ready;
  logic [2:0] mres_status;
  logic [63:0] mres_iova;
  logic [21:0] mres_page_left;
  logic [15:0] mres_qpn;
  logic [7:0] mres_tag;
  logic cr_valid;
  logic cr_ready;
  logic [`BSR_CR_W-1:0] cr_data;
  logic rel_valid;
  logic rel_ready;
  logic [8:0] rel_handle;
  logic pin_rx_valid;
  logic pin_rx_ready;
  logic [9:0] pin_rx_slot;
  logic pin_rd_valid;
  logic pin_rd_ready;
  logic [9:0] pin_rd_slot;
  logic xopen_valid;
  logic xopen_ready;
  logic [15:0] xopen_qpn;
  logic xclose_valid;
  logic [15:0] xclose_qpn;
  logic rsp_valid;
  logic rsp_ready;
  logic [1:0] rsp_kind;
  logic [9:0] rsp_slot;
  logic [15:0] rsp_qpn;
  logic rsp_pin;
  logic [23:0] rsp_psn;
  logic [23:0] rsp_msn;
  logic [7:0] rsp_syn;
  logic rsp_ack_now;
  logic [15:0] rsp_wait_seq;
  logic [7:0] rsp_opcode;
  logic [63:0] rsp_va;
  logic [31:0] rsp_rkey;
  logic [31:0] rsp_len;
  logic [63:0] rsp_swap;
  logic [63:0] rsp_cmp;
  logic wnote_valid;
  logic [15:0] wnote_seq;
  logic [9:0] wnote_slot;
  logic [`BSR_PSN_W-1:0] wnote_psn;
  logic [`BSR_MSN_W-1:0] wnote_msn;
  logic limit_valid;
  logic limit_ready;
  logic [`BSR_SRQN_W-1:0] limit_srqn;
  logic td_valid;
  logic td_ready;
  logic [`BSR_TD_W-1:0] td_data;
  logic [7:0] ack_coalesce = 8'd4;
  logic stat_dup;
  logic stat_oos;
  logic stat_nak_seq;
  logic stat_rnr;
  logic stat_nak_err;

`ifndef BSR_TB_POOL_SIZE
`define BSR_TB_POOL_SIZE `BSR_RX_POOL_SIZE
`endif
`ifndef BSR_TB_FETCH_READS
`define BSR_TB_FETCH_READS `BSR_RX_FETCH_READS
`endif

  bsr_resp_rx #(
      .POOL_SIZE  (`BSR_TB_POOL_SIZE),
      .FETCH_READS(`BSR_TB_FETCH_READS)
  ) u_rx (
      .clk(clk),
      .rst(rst),
      .s_rxreq_valid(rxreq_valid),
      .s_rxreq_ready(rxreq_ready),
      .s_rxreq_data(rxreq_data),
      .s_fill_valid(fill_valid),
      .s_fill_ready(fill_ready_rx),
      .s_fill_slot(fill_slot),
      .s_fill_data(fill_data),
      .s_wb_valid(wb_valid),
      .s_wb_ready(wb_ready_rx),
      .s_wb_slot(wb_slot),
      .s_wb_data(wb_data_rx),
      .s_db_srq_valid(db_srq_valid),
      .s_db_srq_ready(db_srq_ready),
      .s_db_srq_data(db_srq_data),
      .s_tw_srq_valid(tw_srq_valid),
      .s_tw_srq_ready(tw_srq_ready),
      .s_tw_srq_data(tw_srq_data),
      .m_rd_req_valid(rd_req_valid),
      .m_rd_req_ready(rd_req_ready),
      .m_rd_req_addr(rd_req_addr),
      .m_rd_req_len(rd_req_len),
      .m_rd_req_tag(rd_req_tag),
      .s_rd_valid(rd_valid),
      .s_rd_data(rd_data),
      .s_rd_tag(rd_tag),
      .s_rd_last(rd_last),
      .s_rd_err(rd_err),
      .m_wr_req_valid(wr_req_valid),
      .m_wr_req_ready(wr_req_ready),
      .m_wr_req_addr(wr_req_addr),
      .m_wr_req_len(wr_req_len),
      .m_wr_req_src(wr_req_src),
      .m_wr_req_data(wr_req_data),
      .m_wr_req_ring(wr_req_ring),
      .m_wr_req_handle(wr_req_handle),
      .m_wr_req_release(wr_req_release),
      .m_wr_req_tag(wr_req_tag),
      .s_wr_next_seq(wr_next_seq),
      .m_mchk_valid(mchk_valid),
      .m_mchk_ready(mchk_ready),
      .m_mchk_key(mchk_key),
      .m_mchk_pd(mchk_pd),
      .m_mchk_access(mchk_access),
      .m_mchk_va(mchk_va),
      .m_mchk_len(mchk_len),
      .m_mchk_qpn(mchk_qpn),
      .m_mchk_tag(mchk_tag),
      .s_mres_valid(mres_valid),
      .s_mres_ready(mres_ready),
      .s_mres_status(mres_status),
      .s_mres_iova(mres_iova),
      .s_mres_page_left(mres_page_left),
      .s_mres_qpn(mres_qpn),
      .s_mres_tag(mres_tag),
      .m_cr_valid(cr_valid),
      .m_cr_ready(cr_ready),
      .m_cr_data(cr_data),
      .m_rel_valid(rel_valid),
      .m_rel_ready(rel_ready),
      .m_rel_handle(rel_handle),
      .m_pin_valid(pin_rx_valid),
      .m_pin_ready(pin_rx_ready),
      .m_pin_slot(pin_rx_slot),
      .m_xwait_open_valid(xopen_valid),
      .m_xwait_open_ready(xopen_ready),
      .m_xwait_open_qpn(xopen_qpn),
      .m_xwait_close_valid(xclose_valid),
      .m_xwait_close_qpn(xclose_qpn),
      .m_rsp_valid(rsp_valid),
      .m_rsp_ready(rsp_ready),
      .m_rsp_kind(rsp_kind),
      .m_rsp_slot(rsp_slot),
      .m_rsp_qpn(rsp_qpn),
      .m_rsp_pin(rsp_pin),
      .m_rsp_psn(rsp_psn),
      .m_rsp_msn(rsp_msn),
      .m_rsp_syn(rsp_syn),
      .m_rsp_ack_now(rsp_ack_now),
      .m_rsp_wait_seq(rsp_wait_seq),
      .m_rsp_opcode(rsp_opcode),
      .m_rsp_va(rsp_va),
      .m_rsp_rkey(rsp_rkey),
      .m_rsp_len(rsp_len),
      .m_rsp_swap(rsp_swap),
      .m_rsp_cmp(rsp_cmp),
      .m_wnote_valid(wnote_valid),
      .m_wnote_seq(wnote_seq),
      .m_wnote_slot(wnote_slot),
      .m_wnote_psn(wnote_psn),
      .m_wnote_msn(wnote_msn),
      .m_srq_limit_valid(limit_valid),
      .m_srq_limit_ready(limit_ready),
      .m_srq_limit_srqn(limit_srqn),
      .stat_dup(stat_dup),
      .stat_oos(stat_oos)
  );

  bsr_resp_rd u_rd (
      .clk(clk),
      .rst(rst),
      .cfg_ack_coalesce(ack_coalesce),
      .s_rsp_valid(rsp_valid),
      .s_rsp_ready(rsp_ready),
      .s_rsp_kind(rsp_kind),
      .s_rsp_slot(rsp_slot),
      .s_rsp_qpn(rsp_qpn),
      .s_rsp_pin(rsp_pin),
      .s_rsp_psn(rsp_psn),
      .s_rsp_msn(rsp_msn),
      .s_rsp_syn(rsp_syn),
      .s_rsp_ack_now(rsp_ack_now),
      .s_rsp_wait_seq(rsp_wait_seq),
      .s_rsp_opcode(rsp_opcode),
      .s_rsp_va(rsp_va),
      .s_rsp_rkey(rsp_rkey),
      .s_rsp_len(rsp_len),
      .s_rsp_swap(rsp_swap),
      .s_rsp_cmp(rsp_cmp),
      .s_wnote_valid(wnote_valid),
      .s_wnote_seq(wnote_seq),
      .s_wnote_slot(wnote_slot),
      .s_wnote_psn(wnote_psn),
      .s_wnote_msn(wnote_msn),
      .s_wr_done_seq(wr_done_seq),
      .s_wr_err_valid(wr_err_valid),
      .s_wr_err_ready(wr_err_ready),
      .s_wr_err_seq(wr_err_seq),
      .s_wr_err_tag(8'd0),
      .s_fill_valid(fill_valid),
      .s_fill_ready(fill_ready_rd),
      .s_fill_slot(fill_slot),
      .s_fill_data(fill_data),
      .s_wb_valid(wb_valid),
      .s_wb_ready(wb_ready_rd),
      .s_wb_slot(wb_slot),
      .s_wb_data(wb_data_rd),
      .m_td_valid(td_valid),
      .m_td_ready(td_ready),
      .m_td_data(td_data),
      .m_pin_valid(pin_rd_valid),
      .m_pin_ready(pin_rd_ready),
      .m_pin_slot(pin_rd_slot),
      .cfg_resp_base(64'd0),
      .s_wr_next_seq(wr_next_seq),
      .m_mchk_valid(),
      .m_mchk_ready(1'b0),
      .m_mchk_key(),
      .m_mchk_pd(),
      .m_mchk_access(),
      .m_mchk_va(),
      .m_mchk_len(),
      .m_mchk_qpn(),
      .m_mchk_tag(),
      .s_mres_valid(1'b0),
      .s_mres_ready(),
      .s_mres_status('0),
      .s_mres_iova('0),
      .s_mres_page_left('0),
      .s_mres_tag('0),
      .m_pay_rd_req_valid(),
      .m_pay_rd_req_ready(1'b0),
      .m_pay_rd_req_addr(),
      .m_pay_rd_req_len(),
      .m_pay_rd_req_tag(),
      .m_ring_rd_req_valid(),
      .m_ring_rd_req_ready(1'b0),
      .m_ring_rd_req_addr(),
      .m_ring_rd_req_len(),
      .m_ring_rd_req_tag(),
      .s_pay_rd_valid(1'b0),
      .s_ring_rd_valid(1'b0),
      .s_rd_data('0),
      .s_rd_tag('0),
      .s_rd_last(1'b0),
      .s_rd_err(1'b0),
      .m_wr_req_valid(),
      .m_wr_req_ready(1'b0),
      .m_wr_req_addr(),
      .m_wr_req_len(),
      .m_wr_req_data(),
      .m_wr_req_tag(),
      .s_ring_wr_err_valid(1'b0),
      .s_ring_wr_err_ready(),
      .s_ring_wr_err_seq('0),
      .s_ring_wr_err_tag('0),
      .s_txbuf_rd_valid(1'b0),
      .s_txbuf_rd_addr('0),
      .m_txbuf_rd_data(),
      .s_td_done(td_valid && td_ready),
      .m_qperr_valid(),
      .m_qperr_ready(1'b1),
      .m_qperr_qpn(),
      .stat_nak_seq(stat_nak_seq),
      .stat_rnr(stat_rnr),
      .stat_nak_err(stat_nak_err)
  );

  //--------------------------------------------------------------------------
  // host memory, receive ring and key table

  byte unsigned host_mem[longint unsigned];
  byte unsigned ring[int];
  bit host_written[longint unsigned];

  qp_model qps[int];
  int recv_key;
  int write_key;

  function automatic void write_rwqe(longint unsigned addr, rwqe_t w);
    for (int i = 0; i < 8; i++) host_mem[addr+i] = w.wr_id[8*i+:8];
    for (int i = 0; i < 8; i++) host_mem[addr+8+i] = w.addr[8*i+:8];
    for (int i = 0; i < 4; i++) host_mem[addr+16+i] = w.lkey[8*i+:8];
    for (int i = 0; i < 4; i++) host_mem[addr+20+i] = w.len[8*i+:8];
    for (int i = 24; i < 32; i++) host_mem[addr+i] = 0;
  endfunction

  function automatic int add_region(int index, longint unsigned va, longint unsigned len,
                                    longint unsigned base, int access, int pd);
    region_t r;
    r.valid = 1;
    r.pd = pd;
    r.access = access;
    r.va = va;
    r.len = len;
    r.base = base;
    r.tag = 8'h5A ^ index[7:0];
    regions[index] = r;
    return (index << 8) | r.tag;
  endfunction

  //--------------------------------------------------------------------------
  // script of items

  typedef enum int {
    A_PACKET,
    A_RQ_DB,
    A_SRQ_DB,
    A_DELAY,
    A_RQ_FLUSH
  } action_kind_t;

  typedef struct {
    action_kind_t kind;
    int qpn;
    packet_t pkt;
    int value;
    bit in_error;
  } action_t;

  // QPs that the script has moved to ERR
  bit qp_in_error[int];

  action_t script[$];
  action_t held[int][$];
  bit qp_held[int];
  int items_sent = 0;
  int pins_back = 0;

  // handles and ring space
  bit handle_busy[int];
  int handle_off[int];
  int handle_len[int];
  int next_handle = 0;
  int ring_head = 0;
  int ring_used = 0;

  typedef struct {
    int first;
    int last;
    bit bound;
    longint unsigned bound_wr_id;
    int bound_idx;
    bit srq;
    int cqn;
    longint unsigned base;
    int log_size;
    int cqes_before;
  } range_t;

  // expected flush ranges
  range_t want_ranges[int][$];
  range_t got_ranges[int][$];

  function automatic void want_range(int qpn, int first, int last, bit bound,
                                     longint unsigned wr_id, int idx, bit srq);
    range_t r;
    r.first = first & 16'hFFFF;
    r.last = last & 16'hFFFF;
    r.bound = bound;
    r.bound_wr_id = bound ? wr_id : 0;
    r.bound_idx = bound ? idx : 0;
    r.srq = srq;
    r.cqes_before = qps[qpn].cqes.size();
    want_ranges[qpn].push_back(r);
  endfunction

  task automatic check_ranges();
    foreach (want_ranges[q]) begin
      range_t want[$] = want_ranges[q];
      range_t got[$];
      if (got_ranges.exists(q)) got = got_ranges[q];
      if (got.size() != want.size()) begin
        fail($sformatf("QP %0d: %0d flush ranges, expected %0d", q, got.size(), want.size()));
        continue;
      end
      foreach (want[i]) begin
        bit bad = got[i].first != want[i].first || got[i].last != want[i].last ||
            got[i].bound != want[i].bound || got[i].srq != want[i].srq ||
            got[i].cqn != q || (!want[i].srq && got[i].base != RQ_BASE + (longint'(q) << 12)) ||
            (!want[i].srq && got[i].log_size != RQ_LOG) ||
            (!want[i].srq && got[i].cqes_before != want[i].cqes_before);
        if (want[i].bound)
          bad |= got[i].bound_wr_id != want[i].bound_wr_id || got[i].bound_idx != want[i].bound_idx;
        if (bad)
          fail($sformatf("QP %0d range %0d: got %0d to %0d bound %0d %h/%0d srq %0d, expected %0d to %0d bound %0d %h/%0d srq %0d",
                         q, i, got[i].first, got[i].last, got[i].bound, got[i].bound_wr_id,
                         got[i].bound_idx, got[i].srq, want[i].first, want[i].last,
                         want[i].bound, want[i].bound_wr_id, want[i].bound_idx, want[i].srq));
      end
    end
    foreach (got_ranges[q])
      if (!want_ranges.exists(q)) fail($sformatf("QP %0d: flush range without a flush", q));
  endtask

  // queue one packet for the model and the script
  task automatic add_packet(int qpn, byte unsigned opcode, int psn, int paylen, bit ack_req,
                            longint unsigned va = 0, int rkey = 0, int dmalen = 0, int imm = 0,
                            bit to_model = 1);
    action_t a;
    a.kind = A_PACKET;
    a.qpn = qpn;
    a.in_error = qp_in_error.exists(qpn);
    a.pkt.qpn = qpn;
    a.pkt.opcode = opcode;
    a.pkt.psn = psn & PSN_MASK;
    a.pkt.ack_req = ack_req;
    a.pkt.paylen = paylen;
    a.pkt.va = va;
    a.pkt.rkey = rkey;
    a.pkt.dmalen = dmalen;
    a.pkt.imm = imm;
    a.pkt.payload = new[paylen];
    foreach (a.pkt.payload[i]) a.pkt.payload[i] = $urandom;
    if (to_model) qps[qpn].take(a.pkt);
    script.push_back(a);
  endtask

  task automatic add_rq_db(int qpn, int count, int len = 4096, int addr_offset = 0);
    action_t a;
    int old_prod = qps[qpn].prod;
    for (int i = 0; i < count; i++) begin
      rwqe_t w;
      int idx = qps[qpn].prod;
      w.wr_id = {16'hC0DE, 16'(qpn), 32'(idx)};
      w.addr = 64'h1000_0000 + (longint'(qpn) << 20) + (longint'(idx % 64) << 13) + addr_offset;
      w.lkey = recv_key;
      w.len = len;
      write_rwqe(RQ_BASE + (longint'(qpn) << 12) + 32 * (idx % (1 << RQ_LOG)), w);
      qps[qpn].post(w);
    end
    a.kind = A_RQ_DB;
    a.qpn = qpn;
    a.value = qps[qpn].prod;
    a.in_error = qp_in_error.exists(qpn);
    if (a.in_error) want_range(qpn, old_prod, qps[qpn].prod, 0, 0, 0, 0);
    script.push_back(a);
  endtask

  // the cache's receive flush item, sent when the QP enters ERR
  task automatic add_rq_flush(int qpn, bit use_srq = 0, bit srq_bound = 0,
                              longint unsigned srq_wr_id = 0, int srq_idx = 0);
    action_t a;
    qp_model m = qps[qpn];
    if (!qp_in_error.exists(qpn)) begin
      if (use_srq) want_range(qpn, 0, 0, srq_bound, srq_wr_id, srq_idx, 1);
      else want_range(qpn, m.cons, m.prod, m.msg == 1 && !m.fenced, m.bound.wr_id, m.bound_idx, 0);
    end
    m.fenced = 1;
    m.cons = m.prod;
    a.kind = A_RQ_FLUSH;
    a.qpn = qpn;
    a.in_error = 1;
    qp_in_error[qpn] = 1;
    script.push_back(a);
  endtask

  task automatic add_delay(int cycles);
    action_t a;
    a.kind = A_DELAY;
    a.qpn = -1;
    a.value = cycles;
    script.push_back(a);
  endtask

  function automatic logic [`BSR_CI_W-1:0] build_item(packet_t p, int off, int handle,
                                                       bit in_error);
    logic [`BSR_CI_W-1:0] ci = '0;
    ci[`BSR_PH_OPCODE] = p.opcode;
    ci[`BSR_PH_PSN] = p.psn;
    ci[`BSR_PH_ACKREQ] = p.ack_req;
    ci[`BSR_PH_QPN] = p.qpn;
    ci[`BSR_PH_IMM] = p.imm;
    ci[`BSR_PH_VA] = p.va;
    ci[`BSR_PH_RKEY] = p.rkey;
    ci[`BSR_PH_DMALEN] = p.dmalen;
    ci[`BSR_PH_PAYLEN] = p.paylen;
    ci[`BSR_PH_PAYOFF] = off;
    ci[`BSR_ND_HANDLE] = handle;
    ci[`BSR_CI_QPN] = p.qpn;
    ci[`BSR_CI_NET] = 1'b1;
    ci[`BSR_CI_STATE] = in_error ? `BSR_QPS_ERR : `BSR_QPS_RTS;
    ci[`BSR_CI_SLOT] = p.qpn;
    return ci;
  endfunction

  function automatic logic [`BSR_CI_W-1:0] build_db(int qpn, int value, bit flush, bit in_error);
    logic [`BSR_CI_W-1:0] ci = '0;
    ci[`BSR_LB_DB_INDEX] = value;
    ci[`BSR_CI_QPN] = qpn;
    ci[`BSR_CI_KIND] = flush ? `BSR_LK_RQ_FLUSH : `BSR_LK_RQ_DB;
    ci[`BSR_CI_NET] = 1'b0;
    ci[`BSR_CI_STATE] = in_error ? `BSR_QPS_ERR : `BSR_QPS_RTS;
    ci[`BSR_CI_SLOT] = qpn;
    return ci;
  endfunction

  // room in the ring for a payload
  function automatic bit ring_room(int len);
    return ring_used + len + 64 <= RING_BYTES && !handle_busy.exists(next_handle);
  endfunction

  // pick the next action, keeping per-QP order behind held QPs
  function automatic int next_action();
    foreach (script[i]) begin
      if (script[i].kind == A_DELAY || script[i].kind == A_SRQ_DB) return (i == 0) ? 0 : -1;
      if (!qp_held.exists(script[i].qpn)) return i;
    end
    return -1;
  endfunction

  // item driver
  task automatic drive_items();
    int index;
    action_t a;
    bit held_over = 0;
    bit taken;
    rxreq_valid <= 0;
    db_srq_valid <= 0;
    forever begin
      if (!held_over) @(posedge clk);
      held_over = 0;
      if (script.size() == 0) continue;
      index = next_action();
      if (index < 0) continue;
      a = script[index];
      if (a.kind == A_DELAY) begin
        script.delete(index);
        repeat (a.value) @(posedge clk);
        continue;
      end
      if (a.kind == A_SRQ_DB) begin
        script.delete(index);
        db_srq_data <= '0;
        db_srq_data[`BSR_DB_KIND] <= `BSR_DB_SRQ;
        db_srq_data[`BSR_DB_TARGET] <= a.qpn;
        db_srq_data[`BSR_DB_VALUE] <= a.value;
        db_srq_valid <= 1;
        do @(posedge clk); while (!db_srq_ready);
        db_srq_valid <= 0;
        continue;
      end
      if (!chance(ready_percent)) continue;
      if (a.kind == A_PACKET) begin
        int off;
        int handle;
        if (!ring_room(a.pkt.paylen)) continue;
        off = ring_head;
        handle = next_handle;
        foreach (a.pkt.payload[i]) ring[(off+i)%RING_BYTES] = a.pkt.payload[i];
        handle_busy[handle] = 1;
        handle_psn[handle] = a.pkt.psn;
        handle_off[handle] = off;
        handle_len[handle] = a.pkt.paylen + 64;
        ring_used += a.pkt.paylen + 64;
        ring_head = (ring_head + a.pkt.paylen + 64) % RING_BYTES;
        next_handle = (next_handle + 1) % 512;
        rxreq_data <= build_item(a.pkt, off, handle, a.in_error);
      end else begin
        rxreq_data <= build_db(a.qpn, a.value, a.kind == A_RQ_FLUSH, a.in_error);
      end
      script.delete(index);

      // Drop valid from a statement placed above the one that raises it.
      // When one process assigns a signal twice in one time step, the
      // compiled model of Verilator keeps the assignments in source order,
      // so a drop written below the raise undid the raise of a back-to-back item
      // (tb_nba_order_selftest).
      taken = 0;
      forever begin
        if (taken) begin
          rxreq_valid <= 0;
          break;
        end
        rxreq_valid <= 1;
        do @(posedge clk); while (!rxreq_ready);
        items_sent++;
        taken = 1;
      end
      held_over = back_to_back;
    end
  endtask

  // receive WQE waits in the cache
  initial begin
    xopen_ready = 0;
    forever begin
      @(posedge clk);
      if (rst) continue;
      if (xopen_valid && xopen_ready) begin
        if (qp_held.exists(xopen_qpn)) fail($sformatf("second wait opened for QP %0d", xopen_qpn));
        qp_held[xopen_qpn] = 1;
      end
      if (xclose_valid) begin
        if (!qp_held.exists(xclose_qpn)) fail($sformatf("close without open on QP %0d", xclose_qpn));
        qp_held.delete(xclose_qpn);
      end
      xopen_ready <= chance(open_ready_percent);
    end
  end

  //--------------------------------------------------------------------------
  // host read model for receive WQEs

  typedef struct {
    longint due;
    longint unsigned addr;
    int len;
    int tag;
    int beat;
    int beats;
  } read_t;

  typedef struct {
    longint unsigned base;
    int bytes;
  } ring_t;

  read_t reads[$];
  ring_t rings[$];
  bit rd_err_next = 0;
  int wqe_reads = 0;
  int wqes_read = 0;
  int read_interleave = 1;
  longint unsigned hold_base = 0;
  longint unsigned hold_bytes = 0;
  localparam longint HELD = 64'h7FFF_FFFF_FFFF_FFFF;

  // let the reads held so far go, from the first one issued
  task automatic release_held(int count = -1);
    foreach (reads[i]) begin
      if (reads[i].due == HELD && count != 0) begin
        reads[i].due = cycle;
        count--;
      end
    end
  endtask

  // every receive WQE read covers whole WQEs inside one ring and one 4 KB page
  task automatic check_read(longint unsigned addr, int len);
    bit in_ring = 0;
    if (len < 32 || len % 32 != 0 || addr % 32 != 0)
      fail($sformatf("receive WQE read at %h of %0d bytes is not whole WQEs", addr, len));
    if ((addr & 64'hFFF) + len > 4096)
      fail($sformatf("receive WQE read at %h of %0d bytes crosses 4 KB", addr, len));
    foreach (rings[i])
      if (addr >= rings[i].base && addr + len <= rings[i].base + rings[i].bytes) in_ring = 1;
    if (!in_ring) fail($sformatf("receive WQE read at %h of %0d bytes leaves its ring", addr, len));
  endtask

  initial begin
    rd_req_ready = 0;
    rd_valid = 0;
    forever begin
      @(posedge clk);
      if (rd_req_valid && rd_req_ready) begin
        read_t r;
        check_read(rd_req_addr, rd_req_len);
        r.due = cycle + rd_latency + ($urandom % 4);
        if (rd_req_addr >= hold_base && rd_req_addr < hold_base + hold_bytes) r.due = HELD;
        r.addr = rd_req_addr;
        r.len = rd_req_len;
        r.tag = rd_req_tag;
        r.beat = 0;
        r.beats = ((rd_req_addr % KEEP_W) + rd_req_len + KEEP_W - 1) / KEEP_W;
        reads.push_back(r);
        wqe_reads++;
        wqes_read += rd_req_len / 32;
      end
      rd_req_ready <= chance(80);
      rd_valid <= 0;
      begin
        int due[$];
        due.delete();
        foreach (reads[i]) if (reads[i].due <= cycle) due.push_back(i);
        if (due.size() != 0) begin
          int i;
          logic [DATA_W-1:0] beat;
          longint unsigned base;
          // beats of different reads interleave, beats of one read stay in order
          i = read_interleave ? due[$urandom % due.size()] : due[0];
          beat = '0;
          base = (reads[i].addr & ~longint'(KEEP_W - 1)) + longint'(reads[i].beat) * KEEP_W;
          for (int b = 0; b < KEEP_W; b++) begin
            if (host_mem.exists(base + b)) beat[8*b+:8] = host_mem[base+b];
          end
          rd_data <= beat;
          rd_tag <= reads[i].tag;
          rd_last <= reads[i].beat == reads[i].beats - 1;
          rd_err <= rd_err_next;
          rd_valid <= 1;
          reads[i].beat++;
          if (reads[i].beat == reads[i].beats) reads.delete(i);
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // host write model with numbering, completion and errors

  typedef struct {
    int seq;
    longint due;
    bit fail;
  } write_t;

  write_t writes[$];
  bit write_done[int];
  int seq_next = 0;
  int seq_done = 0;
  int fail_write_at = -1;
  int qp_last_write[int];
  int psn_last_write[longint];
  int handle_psn[int];
  int err_queue[$];
  int write_count = 0;

  // every port the model drives changes after the clock edge
  initial begin
    wr_req_ready = 0;
    wr_next_seq = 0;
    wr_done_seq = 0;
    wr_err_valid = 0;
    wr_err_seq = 0;
    forever begin
      @(posedge clk);
      if (wr_req_valid && wr_req_ready) begin
        write_t w;
        if (!wr_req_src) fail("placement write with inline data");
        if (wr_req_len == 0 || wr_req_len > 4096) fail($sformatf("bad write length %0d", wr_req_len));
        if ((wr_req_addr & 64'hFFF) + wr_req_len > 4096) fail("write crosses a 4 KB boundary");
        for (int i = 0; i < wr_req_len; i++) begin
          longint unsigned a;
          a = wr_req_addr + i;
          host_mem[a] = ring[(wr_req_ring+i)%RING_BYTES];
          host_written[a] = 1;
        end
        if (!handle_busy.exists(wr_req_handle)) fail($sformatf("write names free handle %0d", wr_req_handle));
        if (wr_req_release) release_handle(wr_req_handle);
        w.seq = seq_next;
        w.due = cycle + wr_latency + ($urandom % 8);
        w.fail = write_count == fail_write_at;
        qp_last_write[wnote_slot] = seq_next;
        psn_last_write[{wnote_slot, handle_psn[wr_req_handle]}] = seq_next;
        writes.push_back(w);
        seq_next = (seq_next + 1) & 16'hFFFF;
        write_count++;
      end
      if (wr_err_valid && wr_err_ready) begin
        write_done[err_queue[0]] = 1;
        void'(err_queue.pop_front());
      end
      foreach (writes[i]) begin
        if (writes[i].due <= cycle) begin
          if (writes[i].fail) err_queue.push_back(writes[i].seq);
          else write_done[writes[i].seq] = 1;
          writes.delete(i);
          break;
        end
      end
      while (write_done.exists(seq_done)) begin
        write_done.delete(seq_done);
        seq_done = (seq_done + 1) & 16'hFFFF;
      end
      wr_req_ready <= chance(85);
      wr_next_seq <= seq_next[15:0];
      wr_done_seq <= seq_done[15:0];
      wr_err_valid <= err_queue.size() != 0;
      wr_err_seq <= err_queue.size() != 0 ? err_queue[0][15:0] : 16'd0;
    end
  end

  task automatic release_handle(int handle);
    if (!handle_busy.exists(handle)) begin
      fail($sformatf("handle %0d released twice", handle));
      return;
    end
    ring_used -= handle_len[handle];
    handle_busy.delete(handle);
  endtask

  initial begin
    rel_ready = 0;
    forever begin
      @(posedge clk);
      if (rel_valid && rel_ready) release_handle(rel_handle);
      rel_ready <= chance(80);
    end
  end

  //--------------------------------------------------------------------------
  // key table model, results in request order

  typedef struct {
    longint due;
    int status;
    longint unsigned iova;
    int page_left;
    int qpn;
    int tag;
  } check_t;

  check_t checks[$];

  initial begin
    mchk_ready = 0;
    mres_valid = 0;
    forever begin
      @(posedge clk);
      if (mres_valid && mres_ready) begin
        void'(checks.pop_front());
        mres_valid <= 0;
      end
      if (mchk_valid && mchk_ready) begin
        check_t c;
        longint unsigned iova;
        bit ok;
        ok = key_check(mchk_key, mchk_pd, mchk_access, mchk_va, mchk_len, iova);
        c.due = cycle + 2 + ($urandom % 3);
        c.status = ok ? 0 : 1;
        c.iova = iova;
        c.page_left = 4096 - (mchk_va & 64'hFFF);
        c.qpn = mchk_qpn;
        c.tag = mchk_tag;
        checks.push_back(c);
      end
      mchk_ready <= chance(85);
      if (checks.size() != 0 && checks[0].due <= cycle && !(mres_valid && !mres_ready)) begin
        mres_valid <= 1;
        mres_status <= checks[0].status;
        mres_iova <= checks[0].iova;
        mres_page_left <= checks[0].page_left;
        mres_qpn <= checks[0].qpn;
        mres_tag <= checks[0].tag;
      end
    end
  end

  //--------------------------------------------------------------------------
  // completion, descriptor and pin sinks

  cqe_t got_cqes[int][$];
  int got_probes[int];
  resp_t got_resps[int][$];
  longint td_cycles[int][$];

  initial begin
    cr_ready = 0;
    forever begin
      @(posedge clk);
      if (cr_valid && cr_ready && cr_data[`BSR_CR_FLAGS] & (1 << `BSR_CR_FLAG_RANGE)) begin
        range_t r;
        int qpn;
        qpn = cr_data[`BSR_RR_QPN];
        r.first = cr_data[`BSR_RR_FIRST];
        r.last = cr_data[`BSR_RR_END];
        r.bound = cr_data[`BSR_RR_BOUND];
        r.bound_wr_id = cr_data[`BSR_RR_BOUND_WR_ID];
        r.bound_idx = cr_data[`BSR_RR_BOUND_IDX];
        r.srq = cr_data[`BSR_RR_SRQ];
        r.cqn = cr_data[`BSR_RR_CQN];
        r.base = cr_data[`BSR_RR_BASE];
        r.log_size = cr_data[`BSR_RR_LOG];
        r.cqes_before = got_cqes.exists(qpn) ? got_cqes[qpn].size() : 0;
        if (cr_data[`BSR_CR_WAIT_EN]) fail("flush range waits for a write number");
        $display("  cycle %0d: QP %0d flush range %0d to %0d bound %0d (wr_id %h idx %0d) srq %0d",
                 cycle, qpn, r.first, r.last, r.bound, r.bound_wr_id, r.bound_idx, r.srq);
        got_ranges[qpn].push_back(r);
      end else if (cr_valid && cr_ready && (cr_data[`BSR_CR_FLAGS] >> 7) &&
                   cr_data[`BSR_CR_STATUS] == ST_SUCCESS) begin
        // a request that only picks up a placement error of its slot
        int qpn;
        qpn = cr_data[`BSR_CR_QPN];
        if (!cr_data[`BSR_CR_WAIT_EN]) fail("placement check does not wait for its writes");
        if (!got_probes.exists(qpn)) got_probes[qpn] = 0;
        got_probes[qpn]++;
      end else if (cr_valid && cr_ready) begin
        cqe_t c;
        int qpn;
        int wait_seq;
        qpn = cr_data[`BSR_CR_QPN];
        wait_seq = cr_data[`BSR_CR_WAIT_SEQ];
        c.qp_error = cr_data[`BSR_CR_FLAGS] >> 7;
        c.wr_id = cr_data[`BSR_CR_WR_ID];
        c.byte_len = cr_data[`BSR_CR_BYTE_LEN];
        c.imm = cr_data[`BSR_CR_IMM];
        c.has_imm = cr_data[`BSR_CR_FLAGS] & 1;
        c.opcode = cr_data[`BSR_CR_OPCODE];
        c.status = cr_data[`BSR_CR_STATUS];
        c.wqe_idx = cr_data[`BSR_CR_WQE_IDX];
        if (!cr_data[`BSR_CR_WAIT_EN]) fail("receive completion does not wait for its writes");
        c.wait_seq = wait_seq;
        got_cqes[qpn].push_back(c);
      end
      cr_ready <= chance(80);
    end
  end

  initial begin
    td_ready = 0;
    pin_rx_ready = 0;
    pin_rd_ready = 0;
    forever begin
      @(posedge clk);
      if (td_valid && td_ready) begin
        resp_t r;
        int qpn;
        qpn = td_data[`BSR_TD_SLOT];
        r.psn = td_data[`BSR_PH_PSN];
        r.msn = td_data[`BSR_PH_MSN];
        r.syn = td_data[`BSR_PH_SYN];
        r.is_nak = r.syn != SYN_ACK;
        if (td_data[`BSR_PH_OPCODE] != `BSR_OP_ACK) fail("response descriptor is not an ACK");
        if (td_data[`BSR_TD_PIN_REL]) pins_back++;
        got_resps[qpn].push_back(r);
        td_cycles[qpn].push_back(cycle);
        if (r.is_nak) $display("  cycle %0d: QP %0d NAK psn %0d syn %02x msn %0d", cycle, qpn,
                               r.psn, r.syn, r.msn);
      end
      if (pin_rx_valid && pin_rx_ready) pins_back++;
      if (pin_rd_valid && pin_rd_ready) pins_back++;
      td_ready <= chance(ready_percent);
      pin_rx_ready <= chance(80);
      pin_rd_ready <= chance(80);
    end
  end

  //--------------------------------------------------------------------------
  // set-up

  task automatic fill_qp(int qpn, int epsn, int access, int pmtu_code, bit use_srq = 0,
                         int srqn = 0);
    logic [`BSR_CTX_W-1:0] d = '0;
    logic [7:0] flags = '0;
    flags[`BSR_QPF_SRQ] = use_srq;
    d[`BSR_CB_RX_EPSN] = epsn;
    d[`BSR_CB_RQ_BASE] = RQ_BASE + (longint'(qpn) << 12);
    d[`BSR_CB_RQ_LOG] = RQ_LOG;
    d[`BSR_CB_SRQN] = srqn;
    d[`BSR_CB_QPFLAGS] = flags;
    d[`BSR_CB_MIN_RNR] = 5'd12;
    d[`BSR_CB_PD] = PD;
    d[`BSR_CB_ACCESS] = access;
    d[`BSR_CB_RECV_CQN] = qpn;
    d[`BSR_CB_PMTU] = pmtu_code;
    qps[qpn] = new(qpn, epsn, PD, access, 128 << pmtu_code, 12);
    begin
      ring_t r;
      r.base = RQ_BASE + (longint'(qpn) << 12);
      r.bytes = 32 << RQ_LOG;
      rings.push_back(r);
    end
    fill_slot <= qpn;
    fill_data <= d;
    fill_valid <= 1;
    do @(posedge clk); while (!(fill_ready_rx && fill_ready_rd));
    fill_valid <= 0;
    @(posedge clk);
  endtask

  //--------------------------------------------------------------------------
  // SRQ limit events

  int limit_ready_percent = 100;
  int srq_binds[int];
  int limit_binds[int][$];
  int limit_events[int];

  // count the binds of each SRQ since its table write, and note the bind that raised the event
  always @(posedge clk) begin
    if (rst) begin
      limit_ready <= 1'b0;
    end else begin
      if (u_rx.ev_valid && u_rx.ev_kind == 3'd0 && u_rx.u_exec.item_srq_bind) begin
        srq_binds[u_rx.ev_srqn] = srq_binds.exists(u_rx.ev_srqn) ? srq_binds[u_rx.ev_srqn] + 1 : 1;
        if (u_rx.limit_fire) limit_binds[u_rx.ev_srqn].push_back(srq_binds[u_rx.ev_srqn]);
      end
      if (limit_valid && limit_ready) begin
        limit_events[limit_srqn] = limit_events.exists(limit_srqn) ? limit_events[limit_srqn] + 1 : 1;
        $display("  cycle %0d: SRQ %0d limit event", cycle, limit_srqn);
      end
      limit_ready <= chance(limit_ready_percent);
    end
  end

  function automatic int limit_count(int srqn);
    return limit_events.exists(srqn) ? limit_events[srqn] : 0;
  endfunction

  // the SRQ raised exactly the given events, each at the bind named
  task automatic check_limit(int srqn, int want_binds[$]);
    int got[$];
    if (limit_binds.exists(srqn)) got = limit_binds[srqn];
    if (limit_count(srqn) != want_binds.size())
      fail($sformatf("SRQ %0d: %0d limit events, expected %0d", srqn, limit_count(srqn),
                     want_binds.size()));
    if (got != want_binds)
      fail($sformatf("SRQ %0d: limit raised at binds %p, expected %p", srqn, got, want_binds));
  endtask

  task automatic srq_table_write(int srqn, longint unsigned base, int log_size, int limit = 0);
    logic [255:0] d = '0;
    ring_t r;
    bit taken = 0;
    r.base = base;
    r.bytes = 32 << log_size;
    rings.push_back(r);
    d[`BSR_SRQE_T_BASE] = base;
    d[`BSR_SRQE_T_LOG] = log_size;
    d[`BSR_SRQE_T_PD] = PD;
    d[`BSR_SRQE_T_LIMIT] = limit;
    d[`BSR_SRQE_T_VALID] = 1'b1;
    tw_srq_data <= '0;
    tw_srq_data[`BSR_TW_TABLE] <= `BSR_TBL_SRQ;
    tw_srq_data[`BSR_TW_INDEX] <= srqn;
    tw_srq_data[`BSR_TW_DATA] <= d;

    // drop valid above the raise, as in drive_items
    forever begin
      if (taken) begin
        tw_srq_valid <= 0;
        break;
      end
      tw_srq_valid <= 1;
      do @(posedge clk); while (!tw_srq_ready);
      taken = 1;
    end
    srq_binds[srqn] = 0;
  endtask

  //--------------------------------------------------------------------------
  // checks

  function automatic bit same_resp(resp_t a, resp_t b);
    return a.is_nak == b.is_nak && a.psn == b.psn && a.msn == b.msn && a.syn == b.syn;
  endfunction

  // every response is a model point in order, NAKs are only skipped when a later ACK or
  // NAK-sequence covers them, and the last response equals the model's last one
  task automatic check_responses(int qpn);
    resp_t want[$] = qps[qpn].resps;
    resp_t got[$];
    int w = 0;
    if (got_resps.exists(qpn)) got = got_resps[qpn];
    foreach (got[g]) begin
      while (w < want.size() && !same_resp(want[w], got[g])) begin
        // a later NAK-sequence covers an earlier one, because it acknowledges every PSN below its own
        if (want[w].is_nak && !(!got[g].is_nak && psn_after_or_equal(got[g].psn, want[w].psn)) &&
            !(want[w].syn == SYN_NAK_SEQ && got[g].syn == SYN_NAK_SEQ &&
              psn_after_or_equal(got[g].psn, want[w].psn + 1))) begin
          fail($sformatf("QP %0d: expected NAK psn %0d syn %02x msn %0d, got psn %0d syn %02x msn %0d",
                         qpn, want[w].psn, want[w].syn, want[w].msn, got[g].psn, got[g].syn,
                         got[g].msn));
          return;
        end
        w++;
      end
      if (w == want.size()) begin
        fail($sformatf("QP %0d: unexpected response psn %0d syn %02x msn %0d", qpn, got[g].psn,
                       got[g].syn, got[g].msn));
        return;
      end
      w++;
    end
    if (want.size() != 0 && want[$].eligible && (got.size() == 0 || !same_resp(got[$], want[$]))) begin
      fail($sformatf("QP %0d: last response psn %0d msn %0d never sent", qpn, want[$].psn,
                     want[$].msn));
      for (int i = (want.size() > 4 ? want.size() - 4 : 0); i < want.size(); i++)
        $display("  expected %s psn %0d msn %0d syn %02x", want[i].is_nak ? "NAK" : "ACK",
                 want[i].psn, want[i].msn, want[i].syn);
      for (int i = (got.size() > 4 ? got.size() - 4 : 0); i < got.size(); i++)
        $display("  sent %s psn %0d msn %0d syn %02x", got[i].is_nak ? "NAK" : "ACK", got[i].psn,
                 got[i].msn, got[i].syn);
    end
  endtask

  task automatic check_cqes(int qpn);
    cqe_t want[$] = qps[qpn].cqes;
    cqe_t got[$];
    if (got_cqes.exists(qpn)) got = got_cqes[qpn];
    if (got.size() != want.size()) begin
      fail($sformatf("QP %0d: %0d completions, expected %0d", qpn, got.size(), want.size()));
      return;
    end
    foreach (want[i]) begin
      bit bad = got[i].qp_error != want[i].qp_error;
      if (!want[i].qp_error) begin
        bad |= got[i].wr_id != want[i].wr_id || got[i].status != want[i].status ||
            got[i].opcode != want[i].opcode || got[i].wqe_idx != want[i].wqe_idx;
        if (want[i].status == ST_SUCCESS)
          bad |= got[i].byte_len != want[i].byte_len || got[i].has_imm != want[i].has_imm ||
              (want[i].has_imm && got[i].imm != want[i].imm);
      end
      if (!want[i].qp_error && want[i].status == ST_SUCCESS &&
          psn_last_write.exists({qpn, want[i].last_psn}) &&
          (((got[i].wait_seq - psn_last_write[{qpn, want[i].last_psn}]) & 16'hFFFF) & 16'h8000))
        fail($sformatf("QP %0d completion %0d waits for write %0d, below its last write %0d", qpn,
                       i, got[i].wait_seq, psn_last_write[{qpn, want[i].last_psn}]));
      if (bad)
        fail($sformatf("QP %0d completion %0d: got wr_id %h len %0d status %0d error %0d, expected wr_id %h len %0d status %0d error %0d",
                       qpn, i, got[i].wr_id, got[i].byte_len, got[i].status, got[i].qp_error,
                       want[i].wr_id, want[i].byte_len, want[i].status, want[i].qp_error));
    end
  endtask

  task automatic check_memory();
    bit expected[longint unsigned];
    foreach (qps[q]) begin
      foreach (qps[q].mem[a]) begin
        expected[a] = 1;
        if (!host_written.exists(a)) begin
          fail($sformatf("QP %0d: byte at %h never written", q, a));
          return;
        end
        if (host_mem[a] != qps[q].mem[a]) begin
          fail($sformatf("QP %0d: byte at %h is %02x, expected %02x", q, a, host_mem[a],
                         qps[q].mem[a]));
          return;
        end
      end
    end
    foreach (host_written[a]) begin
      if (!expected.exists(a)) begin
        fail($sformatf("byte at %h written outside every expected region", a));
        return;
      end
    end
  endtask

  // wait until nothing moves
  task automatic drain(int quiet_cycles = 3000);
    int quiet = 0;
    longint limit = cycle + 400000;
    while (quiet < quiet_cycles && cycle < limit) begin
      @(posedge clk);
      if (script.size() != 0 || rxreq_valid || wr_req_valid || td_valid || cr_valid ||
          mchk_valid || limit_valid || reads.size() != 0 || writes.size() != 0)
        quiet = 0;
      else quiet++;
    end
    if (cycle >= limit) fail("time-out while draining");
  endtask

  task automatic final_checks(bit model = 1);
    check_ranges();
    if (model) begin
      foreach (qps[q]) begin
        check_responses(q);
        check_cqes(q);
      end
      check_memory();
    end
    if (pins_back != items_sent)
      fail($sformatf("%0d pins returned for %0d items", pins_back, items_sent));
    if (handle_busy.size() != 0) fail($sformatf("%0d receive handles never released", handle_busy.size()));
  endtask

  `include "resp_tests.svh"

  initial begin
    rxreq_valid = 0;
    fill_valid = 0;
    db_srq_valid = 0;
    tw_srq_valid = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    $display("responder test %s", test_name);
    rst = 1;
    repeat (10) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    recv_key = add_region(1, 64'h1000_0000, 64'h0400_0000, 64'h1000_0000, ACC_LOCAL_WRITE, PD);
    write_key = add_region(2, 64'h2000_0000, 64'h0010_0000, 64'h3000_0000, ACC_REMOTE_WRITE, PD);
    fork
      drive_items();
    join_none
    run_test();
    $display("checking");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
