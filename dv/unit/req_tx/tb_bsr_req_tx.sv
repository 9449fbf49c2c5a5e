// Requester transmit unit test

`timescale 1ns / 1ps

`include "bsr_defs.vh"

// grants that the scheduler may keep out
`ifndef REQ_TX_TB_GRANTS
`define REQ_TX_TB_GRANTS 16
`endif

module tb_bsr_req_tx #(
    parameter int SCHED_GRANTS = `REQ_TX_TB_GRANTS
);

  localparam int DATA_W = `BSR_DATA_W;
  localparam int KEEP = DATA_W / 8;
  localparam int BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam int RING_BEATS = 1 << (`BSR_BUF_AW - BEAT_LOG2);
  localparam longint IOVA_OFFSET = 64'h0000_0100_0000_0000;
  localparam logic [31:0] BAD_KEY = 32'h000F_FF00;
  localparam int MAX_QP = 64;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // options
  string mode;
  int num_qp;
  int wqes_per_qp;
  int lat_min;
  int lat_max;
  int td_ready_percent;
  bit td_hold = 1'b0;
  int dma_ready_percent;
  int mchk_ready_percent;
  int ap_ready_percent;
  int rec_cap;
  int quantum;

  // DUT ports
  logic s_txreq_valid = 1'b0;
  logic s_txreq_ready;
  logic [`BSR_CI_W-1:0] s_txreq_data = '0;
  logic s_fill_valid = 1'b0;
  logic s_fill_ready;
  logic [`BSR_SLOT_W-1:0] s_fill_slot = '0;
  logic [`BSR_CTX_W-1:0] s_fill_data = '0;
  logic s_wb_valid = 1'b0;
  logic s_wb_ready;
  logic [`BSR_SLOT_W-1:0] s_wb_slot = '0;
  logic [`BSR_TXS_W-1:0] s_wb_data;
  logic m_pin_valid;
  logic m_pin_ready = 1'b1;
  logic [`BSR_SLOT_W-1:0] m_pin_slot;
  logic m_sess_valid;
  logic m_sess_ready;
  logic [15:0] m_sess_qpn;
  logic [1:0] m_sess_status;
  logic [15:0] m_sess_resume;
  logic m_sess_paced;
  logic m_ap_valid;
  logic m_ap_ready = 1'b0;
  logic [`BSR_AP_W-1:0] m_ap_data;
  logic s_rec_free_valid = 1'b0;
  logic m_wqe_rd_req_valid;
  logic m_wqe_rd_req_ready = 1'b0;
  logic [63:0] m_wqe_rd_req_addr;
  logic [12:0] m_wqe_rd_req_len;
  logic [7:0] m_wqe_rd_req_tag;
  logic m_pay_rd_req_valid;
  logic m_pay_rd_req_ready = 1'b0;
  logic [63:0] m_pay_rd_req_addr;
  logic [12:0] m_pay_rd_req_len;
  logic [7:0] m_pay_rd_req_tag;
  logic s_wqe_rd_valid = 1'b0;
  logic s_pay_rd_valid = 1'b0;
  logic [DATA_W-1:0] s_rd_data = '0;
  logic [7:0] s_rd_tag = '0;
  logic s_rd_last = 1'b0;
  logic s_rd_err = 1'b0;
  logic m_mchk_valid;
  logic m_mchk_ready = 1'b0;
  logic [31:0] m_mchk_key;
  logic [23:0] m_mchk_pd;
  logic [3:0] m_mchk_access;
  logic [63:0] m_mchk_va;
  logic [31:0] m_mchk_len;
  logic [15:0] m_mchk_qpn;
  logic [7:0] m_mchk_tag;
  logic s_mres_valid = 1'b0;
  logic s_mres_ready;
  logic [2:0] s_mres_status = '0;
  logic [63:0] s_mres_iova = '0;
  logic [21:0] s_mres_page_left = '0;
  logic [15:0] s_mres_qpn = '0;
  logic [7:0] s_mres_tag = '0;
  logic m_td_valid;
  logic m_td_ready = 1'b0;
  logic [`BSR_TD_W-1:0] m_td_data;
  logic m_txerr_valid;
  logic m_txerr_ready = 1'b0;
  logic [`BSR_SLOT_W-1:0] m_txerr_slot;
  logic [15:0] m_txerr_qpn;
  logic [23:0] m_txerr_psn;
  logic s_td_done = 1'b0;
  logic s_txbuf_rd_valid = 1'b0;
  logic [`BSR_BUF_AW-BEAT_LOG2-1:0] s_txbuf_rd_addr = '0;
  logic [DATA_W-1:0] s_txbuf_rd_data;
  logic stat_tx_req;

  logic s_db_valid = 1'b0;
  logic s_db_ready;
  logic [`BSR_DB_W-1:0] s_db_data = '0;
  logic m_local_valid;
  logic m_local_ready = 1'b0;
  logic [`BSR_LI_W-1:0] m_local_data;

  bsr_req_tx u_dut (
      .clk(clk),
      .rst(rst),
      .s_txreq_valid(s_txreq_valid),
      .s_txreq_ready(s_txreq_ready),
      .s_txreq_data(s_txreq_data),
      .s_fill_valid(s_fill_valid),
      .s_fill_ready(s_fill_ready),
      .s_fill_slot(s_fill_slot),
      .s_fill_data(s_fill_data),
      .s_wb_valid(s_wb_valid),
      .s_wb_ready(s_wb_ready),
      .s_wb_slot(s_wb_slot),
      .s_wb_data(s_wb_data),
      .m_pin_valid(m_pin_valid),
      .m_pin_ready(m_pin_ready),
      .m_pin_slot(m_pin_slot),
      .m_range_valid(),
      .m_range_ready(1'b1),
      .m_range_data(),
      .m_sess_valid(m_sess_valid),
      .m_sess_ready(m_sess_ready),
      .m_sess_qpn(m_sess_qpn),
      .m_sess_status(m_sess_status),
      .m_sess_resume(m_sess_resume),
      .m_sess_paced(m_sess_paced),
      .cfg_pace_en(1'b0),
      .m_rate_valid(),
      .m_rate_ready(1'b1),
      .m_rate_slot(),
      .m_rate_bytes(),
      .s_rate_valid(1'b0),
      .s_rate_limit_valid(1'b0),
      .s_rate_limited(1'b0),
      .s_rate_wait(16'd0),
      .s_rate_resume(16'd0),
      .m_ap_valid(m_ap_valid),
      .m_ap_ready(m_ap_ready),
      .m_ap_data(m_ap_data),
      .s_rec_free_valid(s_rec_free_valid),
      .cfg_rec_cap(rec_cap[15:0]),
      .m_wqe_rd_req_valid(m_wqe_rd_req_valid),
      .m_wqe_rd_req_ready(m_wqe_rd_req_ready),
      .m_wqe_rd_req_addr(m_wqe_rd_req_addr),
      .m_wqe_rd_req_len(m_wqe_rd_req_len),
      .m_wqe_rd_req_tag(m_wqe_rd_req_tag),
      .m_pay_rd_req_valid(m_pay_rd_req_valid),
      .m_pay_rd_req_ready(m_pay_rd_req_ready),
      .m_pay_rd_req_addr(m_pay_rd_req_addr),
      .m_pay_rd_req_len(m_pay_rd_req_len),
      .m_pay_rd_req_tag(m_pay_rd_req_tag),
      .s_wqe_rd_valid(s_wqe_rd_valid),
      .s_pay_rd_valid(s_pay_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_mchk_valid(m_mchk_valid),
      .m_mchk_ready(m_mchk_ready),
      .m_mchk_key(m_mchk_key),
      .m_mchk_pd(m_mchk_pd),
      .m_mchk_access(m_mchk_access),
      .m_mchk_va(m_mchk_va),
      .m_mchk_len(m_mchk_len),
      .m_mchk_qpn(m_mchk_qpn),
      .m_mchk_tag(m_mchk_tag),
      .s_mres_valid(s_mres_valid),
      .s_mres_ready(s_mres_ready),
      .s_mres_status(s_mres_status),
      .s_mres_iova(s_mres_iova),
      .s_mres_page_left(s_mres_page_left),
      .s_mres_qpn(s_mres_qpn),
      .s_mres_tag(s_mres_tag),
      .m_td_valid(m_td_valid),
      .m_td_ready(m_td_ready),
      .m_td_data(m_td_data),
      .m_txerr_valid(m_txerr_valid),
      .m_txerr_ready(m_txerr_ready),
      .m_txerr_slot(m_txerr_slot),
      .m_txerr_qpn(m_txerr_qpn),
      .m_txerr_psn(m_txerr_psn),
      .s_td_done(s_td_done),
      .s_txbuf_rd_valid(s_txbuf_rd_valid),
      .s_txbuf_rd_addr(s_txbuf_rd_addr),
      .s_txbuf_rd_data(s_txbuf_rd_data),
      .stat_tx_req(stat_tx_req)
  );

  // the scheduler turns doorbells into grants
  bsr_sched #(
      .GRANTS(SCHED_GRANTS)
  ) u_sched (
      .clk(clk),
      .rst(rst),
      .tick_now(16'd0),
      .s_db_valid(s_db_valid),
      .s_db_ready(s_db_ready),
      .s_db_data(s_db_data),
      .s_sess_valid(m_sess_valid),
      .s_sess_ready(m_sess_ready),
      .s_sess_qpn(m_sess_qpn),
      .s_sess_status(m_sess_status),
      .s_sess_resume(m_sess_resume),
      .s_sess_paced(m_sess_paced),
      .s_back_valid(1'b0),
      .s_back_ready(),
      .s_back_qpn(16'd0),
      .cfg_quantum(quantum[23:0]),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data)
  );

  int errors = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // host memory: payload bytes follow from the address, WQEs are stored
  function automatic byte unsigned host_byte(longint unsigned address);
    longint unsigned x = address * 64'h9E37_79B9_7F4A_7C15;
    return x[47:40] ^ address[7:0];
  endfunction

  logic [511:0] wqe_mem[longint unsigned];

  function automatic bit poisoned(longint unsigned iova);
    return iova[19:12] == 8'hEE;
  endfunction

  // queue pairs
  int qp_qpn[MAX_QP];
  int qp_pmtu[MAX_QP];
  int qp_pmtu_code[MAX_QP];
  longint unsigned qp_sq_base[MAX_QP];
  int qp_sq_log[MAX_QP];
  int qp_weight[MAX_QP];
  int qp_max_ord[MAX_QP];
  logic [7:0] post_flags = 8'h01;
  int qp_pd[MAX_QP];
  logic [2:0] qp_state[MAX_QP];
  bit qp_failed[MAX_QP];
  int qp_index_of[int];

  // reference segmenter state
  int ref_psn[MAX_QP];
  int ref_ssn[MAX_QP];
  int posted[MAX_QP];
  int retired[MAX_QP];

  typedef struct {
    logic [7:0] opcode;
    int psn;
    bit ackreq;
    bit se;
    logic [31:0] imm;
    bit has_reth;
    logic [63:0] va;
    logic [31:0] rkey;
    logic [31:0] dmalen;
    bit atomic;
    logic [63:0] swap;
    logic [63:0] cmp;
    int paylen;
    longint unsigned src;
    int ssn;
    bit first_of_wqe;
    bit expect_err;
  } packet_t;

  typedef struct {
    int ssn;
    int first_psn;
    int last_psn;
    logic [3:0] op;
    logic [7:0] flags;
    int sq_index;
    logic [31:0] len;
    logic [63:0] laddr;
    logic [31:0] lkey;
    logic [63:0] wr_id;
  } append_t;

  packet_t expected[MAX_QP][$];
  append_t expected_ap[MAX_QP][$];
  int appended_ssn[MAX_QP];
  int retire_psn[MAX_QP][$];
  int retire_ord[MAX_QP][$];
  int packets_seen = 0;
  int appends_seen = 0;

  // build the expected packets of one WQE
  task automatic reference_wqe(int q, logic [3:0] op, logic [7:0] flags, logic [31:0] imm,
                               logic [31:0] len, logic [63:0] laddr, logic [31:0] lkey,
                               logic [63:0] raddr, logic [31:0] rkey, logic [63:0] swap,
                               logic [63:0] cmp, logic [63:0] wr_id, int sq_index);
    packet_t p;
    append_t a;
    int pmtu = qp_pmtu[q];
    int count;
    int first_psn = ref_psn[q];
    bit is_imm = op == `BSR_WQE_SEND_IMM || op == `BSR_WQE_WRITE_IMM;
    bit is_send = op == `BSR_WQE_SEND || op == `BSR_WQE_SEND_IMM;
    bit bad = 1'b0;

    if (lkey == BAD_KEY) bad = 1'b1;
    if (op == `BSR_WQE_READ || op == `BSR_WQE_CMP_SWAP || op == `BSR_WQE_FETCH_ADD) begin
      p = '{default: 0};
      p.psn = ref_psn[q];
      p.ackreq = 1'b1;
      p.has_reth = 1'b1;
      p.va = raddr;
      p.rkey = rkey;
      p.ssn = ref_ssn[q];
      p.first_of_wqe = 1'b1;
      if (op == `BSR_WQE_READ) begin
        p.opcode = `BSR_OP_READ_REQ;
        p.dmalen = len;
        count = (len == 0) ? 1 : (len + pmtu - 1) / pmtu;
      end else begin
        p.opcode = (op == `BSR_WQE_CMP_SWAP) ? `BSR_OP_CMP_SWAP : `BSR_OP_FETCH_ADD;
        p.atomic = 1'b1;
        p.swap = swap;
        p.cmp = cmp;
        count = 1;
      end
      expected[q].push_back(p);
      ref_psn[q] = (ref_psn[q] + count) & 24'hFF_FFFF;
    end else begin
      count = (len == 0) ? 1 : (len + pmtu - 1) / pmtu;
      for (int i = 0; i < count; i++) begin
        bit first = i == 0;
        bit last = i == count - 1;
        p = '{default: 0};
        p.psn = ref_psn[q];
        p.ackreq = last;
        p.ssn = ref_ssn[q];
        p.first_of_wqe = first;
        p.paylen = last ? len - i * pmtu : pmtu;
        p.src = laddr + i * pmtu;
        if (is_send) begin
          p.opcode = (first && last) ? (is_imm ? `BSR_OP_SEND_ONLY_IMM : `BSR_OP_SEND_ONLY) :
              first ? `BSR_OP_SEND_FIRST :
              last ? (is_imm ? `BSR_OP_SEND_LAST_IMM : `BSR_OP_SEND_LAST) : `BSR_OP_SEND_MIDDLE;
          p.se = last && flags[`BSR_WQE_FLAG_SOLICITED];
        end else begin
          p.opcode = (first && last) ? (is_imm ? `BSR_OP_WRITE_ONLY_IMM : `BSR_OP_WRITE_ONLY) :
              first ? `BSR_OP_WRITE_FIRST :
              last ? (is_imm ? `BSR_OP_WRITE_LAST_IMM : `BSR_OP_WRITE_LAST) : `BSR_OP_WRITE_MIDDLE;
          if (first) begin
            p.has_reth = 1'b1;
            p.va = raddr;
            p.rkey = rkey;
            p.dmalen = len;
          end
        end
        if (is_imm && last) p.imm = imm;
        if (p.paylen != 0) begin
          longint unsigned lo = longint'(p.src) + IOVA_OFFSET;
          longint unsigned hi = lo + p.paylen - 1;
          p.expect_err = bad || poisoned(lo) || poisoned(hi);
        end
        expected[q].push_back(p);
        ref_psn[q] = (ref_psn[q] + 1) & 24'hFF_FFFF;
      end
    end

    a.ssn = ref_ssn[q];
    a.first_psn = first_psn;
    a.last_psn = (first_psn + count - 1) & 24'hFF_FFFF;
    a.op = op;
    a.flags = flags;
    a.sq_index = sq_index;
    a.len = len;
    a.laddr = laddr;
    a.lkey = lkey;
    a.wr_id = wr_id;
    expected_ap[q].push_back(a);
    ref_ssn[q] = (ref_ssn[q] + 1) & 24'hFF_FFFF;
  endtask

  // context for a fill
  function automatic logic [`BSR_CTX_W-1:0] make_context(int q, int psn, int una);
    logic [`BSR_CTX_W-1:0] ctx = '0;
    ctx[`BSR_CB_REMOTE_QPN] = 24'h00_1000 + q;
    ctx[`BSR_CB_PMTU] = qp_pmtu_code[q][2:0];
    ctx[`BSR_CB_PD] = qp_pd[q][23:0];
    ctx[`BSR_CB_SQ_BASE] = qp_sq_base[q];
    ctx[`BSR_CB_SQ_LOG] = qp_sq_log[q][4:0];
    ctx[`BSR_CB_MAX_ORD] = qp_max_ord[q][4:0];
    ctx[`BSR_CB_WEIGHT] = qp_weight[q][7:0];
    // transmit slice in host form: next PSN, last SSN started (zero), and the
    // count of unacknowledged PSNs
    ctx[`BSR_CTX_TX_SLICE*8+:24] = psn[23:0];
    ctx[`BSR_CTX_TX_SLICE*8+152+:24] = 24'(psn - una);
    return ctx;
  endfunction

  // cache stand-in: items from the scheduler and from the completion model
  logic [`BSR_CI_W-1:0] comp_items[$];
  logic [`BSR_CI_W-1:0] sched_items[$];
  int pins[int];

  function automatic logic [`BSR_CI_W-1:0] make_item(int q, logic [3:0] kind,
                                                     logic [`BSR_LI_BODY_W-1:0] body);
    logic [`BSR_CI_W-1:0] item = '0;
    item[`BSR_CI_SLOT] = q[9:0];
    item[`BSR_CI_STATE] = qp_state[q];
    item[`BSR_CI_KIND] = kind;
    item[`BSR_CI_QPN] = qp_qpn[q][15:0];
    item[`BSR_LI_BODY_W-1:0] = body;
    return item;
  endfunction

  always @(posedge clk) begin
    if (!rst && m_local_valid && m_local_ready) begin
      int qpn;
      qpn = int'(m_local_data[`BSR_LI_QPN]);
      if (!qp_index_of.exists(qpn)) begin
        fail($sformatf("scheduler item for unknown QP %0d", qpn));
      end else begin
        sched_items.push_back(make_item(qp_index_of[qpn], m_local_data[`BSR_LI_KIND],
                                        m_local_data[`BSR_LI_BODY]));
      end
    end
    m_local_ready <= sched_items.size() < 8;
  end

  always @(posedge clk) begin
    if (rst) begin
      s_txreq_valid <= 1'b0;
    end else begin
      if (s_txreq_valid && s_txreq_ready) begin
        int slot;
        slot = int'(s_txreq_data[`BSR_CI_SLOT]);
        pins[slot] = (pins.exists(slot) ? pins[slot] : 0) + 1;
      end
      if (!s_txreq_valid || s_txreq_ready) begin
        s_txreq_valid <= 1'b0;
        if (comp_items.size() != 0) begin
          s_txreq_valid <= 1'b1;
          s_txreq_data  <= comp_items.pop_front();
        end else if (sched_items.size() != 0) begin
          s_txreq_valid <= 1'b1;
          s_txreq_data  <= sched_items.pop_front();
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && m_pin_valid && m_pin_ready) begin
      int slot;
      slot = int'(m_pin_slot);
      pins[slot] = (pins.exists(slot) ? pins[slot] : 0) - 1;
      if (pins[slot] < 0) fail($sformatf("pin of slot %0d returned twice", slot));
    end
    m_pin_ready <= td_ready_percent == 100 || $urandom_range(0, 3) != 0;
  end

  // memory check model, identity plus a fixed offset
  typedef struct {
    int due;
    logic [7:0] tag;
    logic [63:0] va;
    logic [31:0] len;
    logic [31:0] key;
    logic [15:0] qpn;
  } check_t;
  check_t checks[$];

  always @(posedge clk) begin
    if (!rst && m_mchk_valid && m_mchk_ready) begin
      check_t c;
      c.due = cycle + $urandom_range(2, 12);
      c.tag = m_mchk_tag;
      c.va = m_mchk_va;
      c.len = m_mchk_len;
      c.key = m_mchk_key;
      c.qpn = m_mchk_qpn;
      if (m_mchk_len == 0 || m_mchk_len > 4096) fail("check length out of range");
      if (m_mchk_va[11:0] + m_mchk_len > 4096) fail("check crosses 4 KB");
      if (m_mchk_access != 0) fail("check asks for an access right");
      if (!qp_index_of.exists(int'(m_mchk_qpn))) fail("check for unknown QP");
      else if (m_mchk_pd != qp_pd[qp_index_of[int'(m_mchk_qpn)]][23:0]) fail("check with wrong PD");
      checks.push_back(c);
    end
    m_mchk_ready <= $urandom_range(0, 99) < mchk_ready_percent;

    if (rst) begin
      s_mres_valid <= 1'b0;
    end else if (!s_mres_valid || s_mres_ready) begin
      s_mres_valid <= 1'b0;
      if (checks.size() != 0 && checks[0].due <= cycle) begin
        check_t c;
        c = checks.pop_front();
        s_mres_valid <= 1'b1;
        s_mres_tag <= c.tag;
        s_mres_qpn <= c.qpn;
        s_mres_iova <= c.va + IOVA_OFFSET;
        s_mres_page_left <= 22'd4096 - c.va[11:0];
        s_mres_status <= (c.key == BAD_KEY) ? `BSR_MCHK_KEY : `BSR_MCHK_OK;
      end
    end
  end

  // host read model: random latency, interleaved and out of order
  typedef struct {
    int client;
    int due;
    longint unsigned address;
    int beats;
    int sent;
    logic [7:0] tag;
    bit err;
  } read_t;
  read_t reads[$];
  int pay_outstanding = 0;
  int pay_outstanding_max = 0;
  int pay_bytes_outstanding = 0;
  int pay_bytes_max = 0;
  bit measure_reads = 1'b0;

  task automatic accept_read(int client, logic [63:0] address, logic [12:0] len, logic [7:0] tag);
    read_t r;
    if (len == 0 || len > 4096) fail($sformatf("read length %0d", len));
    if (address[11:0] + len > 4096) fail("read crosses 4 KB");
    r.client = client;
    r.due = cycle + $urandom_range(lat_min, lat_max);
    r.address = address;
    r.beats = (int'(address[BEAT_LOG2-1:0]) + len + KEEP - 1) / KEEP;
    r.sent = 0;
    r.tag = tag;
    r.err = client == 2 && (poisoned(address) || poisoned(address + len - 1));
    reads.push_back(r);
    if (client == 2) begin
      pay_outstanding++;
      pay_bytes_outstanding += len;
      if (pay_outstanding > pay_outstanding_max) pay_outstanding_max = pay_outstanding;
      if (pay_bytes_outstanding > pay_bytes_max) pay_bytes_max = pay_bytes_outstanding;
    end
  endtask

  int read_len[int];

  always @(posedge clk) begin
    if (!rst && m_wqe_rd_req_valid && m_wqe_rd_req_ready) begin
      accept_read(1, m_wqe_rd_req_addr, m_wqe_rd_req_len, m_wqe_rd_req_tag);
    end
    if (!rst && m_pay_rd_req_valid && m_pay_rd_req_ready) begin
      accept_read(2, m_pay_rd_req_addr, m_pay_rd_req_len, m_pay_rd_req_tag);
      read_len[int'(m_pay_rd_req_tag)] = int'(m_pay_rd_req_len);
    end
    m_wqe_rd_req_ready <= $urandom_range(0, 99) < dma_ready_percent;
    m_pay_rd_req_ready <= $urandom_range(0, 99) < dma_ready_percent;

    // one beat a cycle from a random due read
    s_wqe_rd_valid <= 1'b0;
    s_pay_rd_valid <= 1'b0;
    if (!rst && reads.size() != 0) begin
      int pick;
      int tries;
      pick = -1;
      tries = 0;
      while (pick < 0 && tries < 4) begin
        int k;
        k = $urandom_range(0, reads.size() - 1);
        if (reads[k].due <= cycle) pick = k;
        tries++;
      end
      if (pick < 0 && reads[0].due <= cycle) pick = 0;
      if (pick >= 0) begin
        longint unsigned beat_address;
        logic [DATA_W-1:0] data;
        beat_address = (reads[pick].address & ~longint'(KEEP - 1)) + reads[pick].sent * KEEP;
        for (int b = 0; b < KEEP; b++) begin
          if (reads[pick].client == 1) begin
            longint unsigned entry;
            entry = (beat_address + b) & ~longint'(63);
            data[b*8+:8] = wqe_mem.exists(entry) ? wqe_mem[entry][((beat_address+b)%64)*8+:8] : 8'h00;
          end else begin
            data[b*8+:8] = host_byte(beat_address + b);
          end
        end
        s_rd_data <= data;
        s_rd_tag <= reads[pick].tag;
        s_rd_err <= reads[pick].err;
        s_rd_last <= reads[pick].sent == reads[pick].beats - 1;
        if (reads[pick].client == 1) s_wqe_rd_valid <= 1'b1;
        else s_pay_rd_valid <= 1'b1;
        reads[pick].sent++;
        if (reads[pick].sent == reads[pick].beats) begin
          if (reads[pick].client == 2) begin
            pay_outstanding--;
            pay_bytes_outstanding -= read_len[int'(reads[pick].tag)];
          end
          reads.delete(pick);
        end
      end
    end
  end

  // appends toward requester completion
  always @(posedge clk) begin
    if (!rst && m_ap_valid && m_ap_ready) begin
      int q;
      int qpn;
      append_t a;
      appends_seen++;
      qpn = int'(m_ap_data[`BSR_AP_QPN]);
      if (!qp_index_of.exists(qpn)) begin
        fail("append for unknown QP");
      end else begin
        q = qp_index_of[qpn];
        if (expected_ap[q].size() == 0) begin
          fail($sformatf("unexpected append for QP %0d", qpn));
        end else begin
          a = expected_ap[q].pop_front();
          if (int'(m_ap_data[`BSR_AP_SSN]) != a.ssn ||
              int'(m_ap_data[`BSR_AP_FIRST_PSN]) != a.first_psn ||
              int'(m_ap_data[`BSR_AP_LAST_PSN]) != a.last_psn ||
              m_ap_data[`BSR_AP_OPCODE] != a.op || m_ap_data[`BSR_AP_FLAGS] != a.flags ||
              int'(m_ap_data[`BSR_AP_SQ_IDX]) != (a.sq_index & 16'hFFFF) ||
              m_ap_data[`BSR_AP_LEN] != a.len || m_ap_data[`BSR_AP_LADDR] != a.laddr ||
              m_ap_data[`BSR_AP_LKEY] != a.lkey || m_ap_data[`BSR_AP_WR_ID] != a.wr_id ||
              int'(m_ap_data[`BSR_AP_SLOT]) != q) begin
            fail($sformatf("append QP %0d SSN %0d differs from the reference (SSN %0d)", qpn,
                           m_ap_data[`BSR_AP_SSN], a.ssn));
          end
          appended_ssn[q] = a.ssn;
          retire_psn[q].push_back((a.last_psn + 1) & 24'hFF_FFFF);
          retire_ord[q].push_back(a.op == `BSR_WQE_READ || a.op == `BSR_WQE_CMP_SWAP ||
                                  a.op == `BSR_WQE_FETCH_ADD);
        end
      end
    end
    m_ap_ready <= $urandom_range(0, 99) < ap_ready_percent;
  end

  // After a REWIND, descriptors already past the queue head are still sent. The
  // first descriptor at the rewind PSN that does not continue the old order
  // switches the QP to its resend list.
  packet_t resend[MAX_QP][$];

  // ring beats offered to encapsulation and not yet read
  bit ring_unread[RING_BEATS];
  int ring_claim_psn[RING_BEATS];

  task automatic claim_ring(int payoff, int paylen, int q, int psn);
    int beats;
    int beat;
    beats = (paylen == 0) ? 0 : ((payoff % KEEP) + paylen + KEEP - 1) / KEEP;
    for (int n = 0; n < beats; n++) begin
      beat = ((payoff >> BEAT_LOG2) + n) % RING_BEATS;
      if (ring_unread[beat]) begin
        fail($sformatf("QP %0d PSN %06h: ring beat %0d still holds unread PSN %06h", qp_qpn[q],
                       psn, beat, ring_claim_psn[beat]));
      end
      ring_unread[beat] = 1'b1;
      ring_claim_psn[beat] = psn;
    end
  endtask

  // encapsulation model: checks headers, reads payload, returns done and pins
  typedef struct {
    int q;
    int payoff;
    int paylen;
    longint unsigned src;
    bit err;
    bit pin_rel;
    int slot;
  } read_job_t;
  read_job_t jobs[$];
  int job_beat = 0;
  typedef struct {
    bit valid;
    bit check;
    int lane_lo;
    int lane_hi;
    longint unsigned src;
    bit last;
    bit pin_rel;
    int slot;
  } beat_t;
  beat_t beat_pipe[3];
  int done_pending = 0;
  int ack_queue[$];
  int last_td_cycle = 0;
  int td_count = 0;
  int td_first_cycle = -1;
  int flagged = 0;
  int blocked_ends = 0;
  always @(posedge clk) begin
    if (!rst && m_sess_valid && m_sess_ready && m_sess_status == 2'd2) blocked_ends++;
  end

  always @(posedge clk) begin
    if (!rst && m_td_valid && m_td_ready) begin
      int q;
      packet_t p;
      logic [`BSR_PH_W-1:0] h;
      read_job_t j;
      h = m_td_data[`BSR_PH_W-1:0];
      q = int'(m_td_data[`BSR_TD_SLOT]);
      packets_seen++;
      td_count++;
      if (td_first_cycle < 0) td_first_cycle = cycle;
      last_td_cycle = cycle;
      if (q < num_qp && qp_failed[q])
        fail($sformatf("QP %0d PSN %06h offered after the QP's payload failure", qp_qpn[q],
                       h[`BSR_PH_PSN]));
      if (q < num_qp && resend[q].size() != 0 && int'(h[`BSR_PH_PSN]) == resend[q][0].psn &&
          (expected[q].size() == 0 || int'(h[`BSR_PH_PSN]) != expected[q][0].psn)) begin
        $display("  QP %0d resends from PSN %06h, %0d earlier descriptors never offered",
                 qp_qpn[q], resend[q][0].psn, expected[q].size());
        expected[q] = resend[q];
        resend[q].delete();
      end
      if (q >= num_qp || expected[q].size() == 0) begin
        fail($sformatf("unexpected descriptor for slot %0d", q));
      end else begin
        p = expected[q].pop_front();
        if (h[`BSR_PH_OPCODE] != p.opcode || int'(h[`BSR_PH_PSN]) != p.psn ||
            h[`BSR_PH_ACKREQ] != p.ackreq || h[`BSR_PH_SE] != p.se ||
            int'(h[`BSR_PH_PAYLEN]) != p.paylen) begin
          fail($sformatf("QP %0d PSN %0d: opcode %02x PSN %0d ackreq %0d se %0d len %0d, expected %02x %0d %0d %0d %0d",
                         qp_qpn[q], p.psn, h[`BSR_PH_OPCODE], h[`BSR_PH_PSN], h[`BSR_PH_ACKREQ],
                         h[`BSR_PH_SE], h[`BSR_PH_PAYLEN], p.opcode, p.psn, p.ackreq, p.se,
                         p.paylen));
        end
        if (h[`BSR_PH_IMM] != p.imm) fail($sformatf("QP %0d PSN %0d: immediate", qp_qpn[q], p.psn));
        if (p.has_reth && (h[`BSR_PH_VA] != p.va || h[`BSR_PH_RKEY] != p.rkey ||
            (!p.atomic && h[`BSR_PH_DMALEN] != p.dmalen))) begin
          fail($sformatf("QP %0d PSN %0d: RETH", qp_qpn[q], p.psn));
        end
        if (p.atomic && (h[`BSR_PH_SWAP] != p.swap || h[`BSR_PH_CMP] != p.cmp)) begin
          fail($sformatf("QP %0d PSN %0d: AtomicETH", qp_qpn[q], p.psn));
        end
        if (p.expect_err) begin
          fail($sformatf("QP %0d PSN %0d: sent although its payload read failed", qp_qpn[q],
                         p.psn));
        end
        if (p.first_of_wqe && ((appended_ssn[q] - p.ssn) & 24'h80_0000) != 0) begin
          fail($sformatf("QP %0d PSN %0d offered before its append", qp_qpn[q], p.psn));
        end
        if (p.ackreq) ack_queue.push_back(q);
        j.q = q;
        j.payoff = int'(h[`BSR_PH_PAYOFF]);
        j.paylen = p.paylen;
        claim_ring(j.payoff, p.paylen, q, p.psn);
        j.src = p.src;
        j.err = 1'b0;
        j.pin_rel = m_td_data[`BSR_TD_PIN_REL];
        j.slot = q;
        jobs.push_back(j);
      end
    end
    m_td_ready <= !td_hold && $urandom_range(0, 99) < td_ready_percent;
  end

  // Failed packets come to requester completion instead, after their append.
  // The QP then enters ERR, so nothing of it follows, and its later WQEs are
  // left to the flush.
  always @(posedge clk) begin
    if (!rst && m_txerr_valid && m_txerr_ready) begin
      int q;
      packet_t p;
      q = int'(m_txerr_slot);
      packets_seen++;
      flagged++;
      if (q < num_qp && qp_failed[q]) begin
        fail($sformatf("QP %0d PSN %06h: payload error after the QP's first one", qp_qpn[q],
                       m_txerr_psn));
      end else if (q >= num_qp || expected[q].size() == 0) begin
        fail($sformatf("unexpected payload error for slot %0d", q));
      end else begin
        p = expected[q].pop_front();
        if (!p.expect_err) begin
          fail($sformatf("QP %0d PSN %0d: payload error reported, none expected", qp_qpn[q],
                         p.psn));
        end
        if (int'(m_txerr_psn) != p.psn || m_txerr_qpn != qp_qpn[q][15:0]) begin
          fail($sformatf("QP %0d PSN %0d: payload error for QPN %0d PSN %0d", qp_qpn[q], p.psn,
                         m_txerr_qpn, m_txerr_psn));
        end
        if (((appended_ssn[q] - p.ssn) & 24'h80_0000) != 0) begin
          fail($sformatf("QP %0d PSN %0d: payload error reported before its append", qp_qpn[q],
                         p.psn));
        end
        qp_failed[q] = 1'b1;
      end
    end
    m_txerr_ready <= $urandom_range(0, 99) < td_ready_percent;
  end

  // payload reads from the ring, one beat a cycle unless slowed or held
  int encap_gap = 0;
  bit encap_hold = 1'b0;
  int encap_idle = 0;

  always @(posedge clk) begin
    beat_t b;
    int ring_beat;

    // a ring write may land only in beats that encapsulation has read, and a
    // read in the same cycle still returns the old beat
    if (!rst && u_dut.u_pay.s_rd_valid) begin
      ring_beat = int'(u_dut.u_pay.data_beat);
      if (ring_unread[ring_beat] && !(s_txbuf_rd_valid && int'(s_txbuf_rd_addr) == ring_beat)) begin
        fail($sformatf("ring beat %0d of PSN %06h overwritten before encapsulation read it",
                       ring_beat, ring_claim_psn[ring_beat]));
      end
    end
    if (!rst && s_txbuf_rd_valid) ring_unread[int'(s_txbuf_rd_addr)] = 1'b0;

    b = '{default: 0};
    s_txbuf_rd_valid <= 1'b0;
    s_td_done <= 1'b0;
    if (encap_idle != 0) begin
      encap_idle--;
    end else if (!rst && !encap_hold && jobs.size() != 0) begin
      read_job_t j;
      int first_beat;
      int beats;
      encap_idle = encap_gap;
      j = jobs[0];
      first_beat = j.payoff >> BEAT_LOG2;
      beats = (j.paylen == 0) ? 0 : ((j.payoff % KEEP) + j.paylen + KEEP - 1) / KEEP;
      if (beats == 0) begin
        b.valid = 1'b1;
        b.last = 1'b1;
        b.pin_rel = j.pin_rel;
        b.slot = j.slot;
        void'(jobs.pop_front());
      end else begin
        int lo;
        int hi;
        s_txbuf_rd_valid <= 1'b1;
        s_txbuf_rd_addr <= (first_beat + job_beat) % RING_BEATS;
        lo = (job_beat == 0) ? j.payoff % KEEP : 0;
        hi = ((j.payoff % KEEP) + j.paylen - 1 - job_beat * KEEP);
        if (hi > KEEP - 1) hi = KEEP - 1;
        b.valid = 1'b1;
        b.check = !j.err;
        b.lane_lo = lo;
        b.lane_hi = hi;
        b.src = j.src + job_beat * KEEP - (j.payoff % KEEP);
        b.last = job_beat == beats - 1;
        b.pin_rel = j.pin_rel;
        b.slot = j.slot;
        if (job_beat == beats - 1) begin
          job_beat = 0;
          void'(jobs.pop_front());
        end else begin
          job_beat++;
        end
      end
    end

    // data is valid two cycles after the read
    if (beat_pipe[2].valid) begin
      if (beat_pipe[2].check) begin
        for (int l = beat_pipe[2].lane_lo; l <= beat_pipe[2].lane_hi; l++) begin
          byte unsigned want;
          want = host_byte(beat_pipe[2].src + l + IOVA_OFFSET);
          if (s_txbuf_rd_data[l*8+:8] != want) begin
            fail($sformatf("payload byte at %0h: %02x, expected %02x", beat_pipe[2].src + l,
                           s_txbuf_rd_data[l*8+:8], want));
            break;
          end
        end
      end
      if (beat_pipe[2].last) begin
        s_td_done <= 1'b1;
        if (beat_pipe[2].pin_rel) begin
          pins[beat_pipe[2].slot] = pins[beat_pipe[2].slot] - 1;
          if (pins[beat_pipe[2].slot] < 0) fail("pin released twice through a descriptor");
        end
      end
    end
    beat_pipe[2] = beat_pipe[1];
    beat_pipe[1] = beat_pipe[0];
    beat_pipe[0] = b;
  end

  // completion model: retires WQEs in order, frees records, sends credits
  bit model_completion = 1'b1;
  int retire_due[$];
  int retire_qp[$];
  int free_pending = 0;

  always @(posedge clk) begin
    s_rec_free_valid <= 1'b0;
    if (!rst) begin
      while (model_completion && ack_queue.size() != 0) begin
        retire_qp.push_back(ack_queue.pop_front());
        retire_due.push_back(cycle + $urandom_range(20, 200));
      end
      if (retire_due.size() != 0 && retire_due[0] <= cycle) begin
        int q;
        logic [127:0] body;
        void'(retire_due.pop_front());
        q = retire_qp.pop_front();
        retired[q]++;
        free_pending++;
        body = '0;
        body[`BSR_LB_CREDIT_SSN] = 24'(retired[q]);
        body[`BSR_LB_CREDIT_PSN] = 24'(retire_psn[q].pop_front());
        body[`BSR_LB_CREDIT_ORD] = 5'(retire_ord[q].pop_front());
        comp_items.push_back(make_item(q, `BSR_LK_CREDIT, body));
      end
      if (free_pending != 0) begin
        s_rec_free_valid <= 1'b1;
        free_pending--;
      end
    end
  end

  // post WQEs and ring doorbells
  task automatic post_wqes(int q, int count, int op_mode);
    for (int n = 0; n < count; n++) begin
      logic [511:0] w;
      logic [3:0] op;
      logic [31:0] len;
      logic [63:0] laddr;
      logic [31:0] lkey;
      int pick;
      int idx;
      int pmtu = qp_pmtu[q];
      w = '0;
      pick = $urandom_range(0, 99);
      if (op_mode == 1) op = `BSR_WQE_SEND;
      else if (op_mode == 2) op = `BSR_WQE_WRITE;
      else if (pick < 30) op = `BSR_WQE_SEND;
      else if (pick < 40) op = `BSR_WQE_SEND_IMM;
      else if (pick < 65) op = `BSR_WQE_WRITE;
      else if (pick < 75) op = `BSR_WQE_WRITE_IMM;
      else if (pick < 88) op = `BSR_WQE_READ;
      else if (pick < 94) op = `BSR_WQE_CMP_SWAP;
      else op = `BSR_WQE_FETCH_ADD;
      pick = $urandom_range(0, 9);
      if (mode == "zero") begin
        len = 0;
        if (op == `BSR_WQE_SEND_IMM || op == `BSR_WQE_WRITE_IMM) op = `BSR_WQE_SEND;
      end else if (mode == "small") len = $urandom_range(0, 1) == 0 ? 0 : $urandom_range(1, 32);
      else if (mode == "big") len = 4096 * $urandom_range(1, 4);
      else if (mode == "mid") len = 512 * $urandom_range(1, 8);
      else if (pick == 0) len = 0;
      else if (pick < 4) len = $urandom_range(1, pmtu - 1);
      else if (pick == 4) len = pmtu;
      else if (pick == 5) len = pmtu + 1;
      else if (pick < 9) len = $urandom_range(pmtu + 1, 4 * pmtu);
      else len = $urandom_range(1, 20000);
      laddr = {16'h0000, 8'($urandom_range(1, 200)), 8'($urandom), 32'($urandom)};
      if (mode == "big" || mode == "mid") laddr[6:0] = 7'd0;
      if (mode == "errors" && $urandom_range(0, 9) == 0) laddr[19:12] = 8'hEE;
      else if (laddr[19:12] == 8'hEE) laddr[19:12] = 8'h11;
      if ((laddr + len + 4096) >> 20 != laddr >> 20) laddr[19:16] = 4'h0;
      lkey = 32'h0000_0100 + q;
      if (mode == "errors" && $urandom_range(0, 9) == 0) lkey = BAD_KEY;
      w[`BSR_SWQE_OPCODE] = op;
      w[`BSR_SWQE_FLAGS] = 8'($urandom_range(0, 3));
      w[`BSR_SWQE_IMM] = $urandom;
      w[`BSR_SWQE_WR_ID] = {32'($urandom), 32'(posted[q])};
      w[`BSR_SWQE_LADDR] = laddr;
      w[`BSR_SWQE_LKEY] = lkey;
      w[`BSR_SWQE_LEN] = len;
      w[`BSR_SWQE_RADDR] = {32'($urandom), 32'($urandom)};
      w[`BSR_SWQE_RKEY] = $urandom;
      w[`BSR_SWQE_SWAP] = {32'($urandom), 32'($urandom)};
      w[`BSR_SWQE_CMP] = {32'($urandom), 32'($urandom)};
      idx = posted[q];
      wqe_mem[qp_sq_base[q] + (idx % (1 << qp_sq_log[q])) * 64] = w;
      reference_wqe(q, op, w[`BSR_SWQE_FLAGS], w[`BSR_SWQE_IMM], len, laddr, lkey,
                    w[`BSR_SWQE_RADDR], w[`BSR_SWQE_RKEY], w[`BSR_SWQE_SWAP],
                    w[`BSR_SWQE_CMP], w[`BSR_SWQE_WR_ID], idx);
      posted[q]++;
    end
  endtask

  task automatic ring(int q);
    @(posedge clk);
    s_db_valid <= 1'b1;
    s_db_data <= '0;
    s_db_data[`BSR_DB_KIND] <= `BSR_DB_SQ;
    s_db_data[`BSR_DB_TARGET] <= qp_qpn[q][15:0];
    s_db_data[`BSR_DB_VALUE] <= posted[q][15:0];
    forever begin
      @(negedge clk);
      if (s_db_ready) break;
    end
    @(posedge clk);
    s_db_valid <= 1'b0;
  endtask

  task automatic fill(int q, int una_back);
    @(posedge clk);
    s_fill_valid <= 1'b1;
    s_fill_slot <= q[9:0];
    s_fill_data <= make_context(q, ref_psn[q], (ref_psn[q] - una_back) & 24'hFF_FFFF);
    forever begin
      @(negedge clk);
      if (s_fill_ready) break;
    end
    @(posedge clk);
    s_fill_valid <= 1'b0;
    @(posedge clk);
  endtask

  // read a slice back as the cache does on eviction
  task automatic writeback(int q, output logic [`BSR_TXS_W-1:0] slice);
    int waited = 0;
    @(posedge clk);
    s_wb_valid <= 1'b1;
    s_wb_slot <= q[9:0];
    forever begin
      @(negedge clk);
      if (s_wb_ready) break;
      if (++waited == 1000) begin
        fail($sformatf("QP %0d: no writeback ready in 1,000 cycles", qp_qpn[q]));
        break;
      end
    end
    slice = s_wb_data;
    @(posedge clk);
    s_wb_valid <= 1'b0;
    @(posedge clk);
  endtask

  // check the written-back PSN and last SSN started of every QP
  task automatic check_writebacks(string when);
    logic [`BSR_TXS_W-1:0] slice;
    int checked = 0;
    for (int q = 0; q < num_qp; q++) begin
      if (qp_failed[q]) continue;
      writeback(q, slice);
      if (slice[`BSR_TXS_PSN+:24] != 24'(ref_psn[q]))
        fail($sformatf("QP %0d %s: written-back PSN %06h, expected %06h", qp_qpn[q], when,
                       slice[`BSR_TXS_PSN+:24], 24'(ref_psn[q])));
      else if (slice[`BSR_TXS_SSN+:24] != 24'(ref_ssn[q] - 1))
        fail($sformatf("QP %0d %s: written-back SSN %0d, expected %0d", qp_qpn[q], when,
                       slice[`BSR_TXS_SSN+:24], ref_ssn[q] - 1));
      else checked++;
    end
    $display("%0d slices written back %s", checked, when);
  endtask

  function automatic bit all_done();
    for (int q = 0; q < num_qp; q++) begin
      if (qp_failed[q]) continue;
      if (expected[q].size() != 0 || expected_ap[q].size() != 0) return 1'b0;
      if (retired[q] != posted[q]) return 1'b0;
    end
    return jobs.size() == 0;
  endfunction

  // directed cases, selected with +test=NAME
  string test_name;
  int sess_ends[MAX_QP];
  int sess_blocked[MAX_QP];
  int advances_taken = 0;
  int voided = 0;

  always @(posedge clk) begin : directed_monitor
    int q;
    if (!rst && m_sess_valid && m_sess_ready && qp_index_of.exists(int'(m_sess_qpn))) begin
      q = qp_index_of[int'(m_sess_qpn)];
      sess_ends[q]++;
      if (m_sess_status == 2'd2) sess_blocked[q]++;
    end
    if (!rst && s_txreq_valid && s_txreq_ready && s_txreq_data[`BSR_CI_KIND] == `BSR_LK_ADVANCE)
      advances_taken++;

    // voided descriptors at the queue head
    if (!rst && u_dut.u_pay.h2_valid_reg && u_dut.u_pay.h2_void) voided++;
  end

  // post one WQE with the given opcode and length
  task automatic post_one(int q, logic [3:0] op, logic [31:0] len, logic [63:0] laddr);
    logic [511:0] w;
    int idx;
    idx = posted[q];
    w = '0;
    w[`BSR_SWQE_OPCODE] = op;
    w[`BSR_SWQE_FLAGS] = post_flags;
    w[`BSR_SWQE_IMM] = 32'h5A00_0000 + idx;
    w[`BSR_SWQE_WR_ID] = {16'hD1, 16'(q), 32'(idx)};
    w[`BSR_SWQE_LADDR] = laddr;
    w[`BSR_SWQE_LKEY] = 32'h0000_0100 + q;
    w[`BSR_SWQE_LEN] = len;
    w[`BSR_SWQE_RADDR] = 64'h0000_7700_0000_0000 + 64'(idx) * 64'h1_0000;
    w[`BSR_SWQE_RKEY] = 32'h0000_2200 + q;
    w[`BSR_SWQE_SWAP] = 64'h1111_0000 + idx;
    w[`BSR_SWQE_CMP] = 64'h2222_0000 + idx;
    wqe_mem[qp_sq_base[q] + (idx % (1 << qp_sq_log[q])) * 64] = w;
    reference_wqe(q, op, w[`BSR_SWQE_FLAGS], w[`BSR_SWQE_IMM], len, laddr, w[`BSR_SWQE_LKEY],
                  w[`BSR_SWQE_RADDR], w[`BSR_SWQE_RKEY], w[`BSR_SWQE_SWAP], w[`BSR_SWQE_CMP],
                  w[`BSR_SWQE_WR_ID], idx);
    posted[q]++;
  endtask

  // items as the completion unit sends them through the cache
  task automatic send_local_item(int q, logic [3:0] kind, logic [`BSR_LI_BODY_W-1:0] body);
    @(negedge clk);
    comp_items.push_back(make_item(q, kind, body));
  endtask

  task automatic send_credit(int q, int ssn, int una, int ord = 0);
    logic [127:0] body;
    body = '0;
    body[`BSR_LB_CREDIT_SSN] = 24'(ssn);
    body[`BSR_LB_CREDIT_PSN] = 24'(una);
    body[`BSR_LB_CREDIT_ORD] = 5'(ord);
    $display("  CREDIT QP %0d: retired SSN %0d, oldest PSN %06h, %0d Reads and Atomics",
             qp_qpn[q], ssn, 24'(una), ord);
    send_local_item(q, `BSR_LK_CREDIT, body);
  endtask

  // reset, fill the QPs and let the scheduler sweep its state
  task automatic directed_start(int count);
    num_qp = count;
    $display("reset");
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    for (int q = 0; q < num_qp; q++) fill(q, 0);
    repeat (4200) @(posedge clk);
  endtask

  // wait until a QP has at most the given number of descriptors left
  task automatic wait_left(int q, int packets, int limit, string what);
    int start;
    start = cycle;
    while (expected[q].size() > packets && cycle - start < limit) @(negedge clk);
    if (expected[q].size() > packets)
      fail($sformatf("%s: QP %0d still waits for %0d descriptors after %0d cycles", what, qp_qpn[q],
                     expected[q].size(), limit));
  endtask

  function automatic int pins_held();
    int held = 0;
    foreach (pins[slot]) held += pins[slot];
    return held;
  endfunction

  task automatic directed_finish();
    int start;
    start = cycle;
    while (!all_done() && cycle - start < 400000) @(negedge clk);

    // queued CREDIT items and the grants they cause still hold pins
    while ((comp_items.size() != 0 || sched_items.size() != 0 || pins_held() != 0) &&
           cycle - start < 400000)
      @(negedge clk);
    repeat (200) @(posedge clk);
    $display("%0d descriptors, %0d appends, %0d sessions ended blocked", packets_seen, appends_seen,
             blocked_ends);
    for (int q = 0; q < num_qp; q++) begin
      if (expected[q].size() != 0) fail($sformatf("QP %0d: %0d descriptors missing", qp_qpn[q],
                                                  expected[q].size()));
      if (expected_ap[q].size() != 0) fail($sformatf("QP %0d: %0d appends missing", qp_qpn[q],
                                                     expected_ap[q].size()));
      if (retired[q] != posted[q]) fail($sformatf("QP %0d: %0d of %0d WQEs retired", qp_qpn[q],
                                                  retired[q], posted[q]));
    end
    foreach (pins[slot]) begin
      if (pins[slot] != 0) fail($sformatf("slot %0d holds %0d pins", slot, pins[slot]));
    end
  endtask

  // a resend after REWIND and ADVANCE starts at the ADVANCE, not in reused slots
  task automatic case_advance_resend();
    packet_t resend[$];
    int first_psn[5];
    int lens[4] = '{600, 256, 300, 1000};
    logic [3:0] ops[4] = '{`BSR_WQE_SEND, `BSR_WQE_WRITE, `BSR_WQE_SEND_IMM, `BSR_WQE_WRITE};
    logic [127:0] body;
    int adv_before;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 2;
    ref_psn[0] = 24'hFF_FFFC;
    model_completion = 1'b0;
    directed_start(1);

    // four WQEs fill the ring and are sent
    for (int i = 0; i < 4; i++) begin
      first_psn[i] = ref_psn[0];
      post_one(0, ops[i], lens[i], 64'h0000_0031_0000_0000 + 64'(i) * 64'h2000 + 64'h44);
    end
    first_psn[4] = ref_psn[0];
    for (int i = 0; i < expected[0].size(); i++)
      if (expected[0][i].ssn >= 3) resend.push_back(expected[0][i]);
    ring(0);
    wait_left(0, 0, 20000, "first pass");
    repeat (500) @(posedge clk);
    $display("  first pass sent, %0d descriptors", packets_seen);

    // rewind to SSN 1; the ACK that retired SSNs 1 and 2 moves the resend to SSN 3
    foreach (resend[i]) expected[0].push_back(resend[i]);
    adv_before = advances_taken;
    body = '0;
    body[`BSR_LB_REW_PSN] = 24'(first_psn[0]);
    body[`BSR_LB_REW_OFFSET] = 32'd0;
    body[`BSR_LB_REW_SSN] = 24'd1;
    body[`BSR_LB_REW_SQ_IDX] = 16'd0;
    $display("  REWIND to SSN 1 at PSN %06h, ADVANCE to SSN 3 at PSN %06h", 24'(first_psn[0]),
             24'(first_psn[2]));
    send_local_item(0, `BSR_LK_REWIND, body);
    body = '0;
    body[`BSR_LB_ADV_SSN] = 24'd3;
    body[`BSR_LB_ADV_PSN] = 24'(first_psn[2]);
    body[`BSR_LB_ADV_SQ_IDX] = 16'd2;
    send_local_item(0, `BSR_LK_ADVANCE, body);
    send_credit(0, 2, first_psn[2]);
    retired[0] = 2;
    free_pending += 2;
    while (advances_taken == adv_before) @(posedge clk);

    // software reuses the slots of SSNs 1 and 2 once their CQEs are out
    @(negedge clk);
    $display("  slots 0 and 1 rewritten with SSNs 5 and 6");
    post_one(0, `BSR_WQE_READ, 5000, 64'h0000_0032_0000_0000);
    post_one(0, `BSR_WQE_SEND, 0, 64'h0000_0033_0000_0000);
    ring(0);
    wait_left(0, 0, 20000, "resend");

    // retire the rest
    send_credit(0, 6, ref_psn[0]);
    retired[0] = 6;
    free_pending += 4;
    directed_finish();
  endtask

  // a Read whose last response PSN reaches half the PSN space waits for CREDIT
  task automatic case_half_window();
    int una;
    int blocked_before;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    ref_psn[0] = 24'hFF_FF00;
    una = ref_psn[0];
    model_completion = 1'b0;
    directed_start(1);

    // 2^22 and 2^22 - 2 response PSNs, then a Read ending exactly 2^23 above
    post_one(0, `BSR_WQE_READ, 32'h4000_0000, 64'h0000_0041_0000_0000);
    post_one(0, `BSR_WQE_READ, 32'h4000_0000 - 512, 64'h0000_0042_0000_0000);
    post_one(0, `BSR_WQE_READ, 768, 64'h0000_0043_0000_0000);
    $display("  third Read ends at PSN %06h, oldest unacknowledged PSN %06h", 24'(ref_psn[0] - 1),
             24'(una));
    ring(0);
    wait_left(0, 1, 20000, "first two Reads");
    repeat (3000) @(posedge clk);
    if (expected[0].size() != 1 || expected_ap[0].size() != 1)
      fail("Read at 2^23 above the oldest PSN was sent");
    $display("  third Read held, %0d blocked session ends", sess_blocked[0]);
    if (sess_blocked[0] == 0) fail("QP never ended a session blocked");

    // a CREDIT that keeps the oldest PSN keeps the Read held
    blocked_before = sess_blocked[0];
    send_credit(0, 0, una);
    repeat (3000) @(posedge clk);
    if (expected[0].size() != 1 || expected_ap[0].size() != 1)
      fail("Read sent after a CREDIT that did not move the oldest PSN");
    $display("  still held, %0d more blocked session ends", sess_blocked[0] - blocked_before);

    // one PSN of progress releases it
    send_credit(0, 0, una + 1);
    wait_left(0, 0, 20000, "released Read");
    $display("  third Read sent");

    send_credit(0, 3, ref_psn[0]);
    retired[0] = 3;
    free_pending += 3;
    directed_finish();
  endtask

  // a QP in the middle of a Write keeps sending while the record pool is empty
  task automatic case_pool_mid_message();
    int start;
    int ends_before;
    int count;
    int fillers = 8191;
    for (int q = 1; q <= 8; q++) qp_sq_log[q] = 10;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_weight[0] = 1;
    rec_cap = 8192;
    model_completion = 1'b0;
    directed_start(9);

    // eight QPs take all records but one with zero-length Sends
    for (int q = 1; q <= 8; q++) begin
      count = (q == 8) ? fillers - 7 * 1024 : 1024;
      for (int n = 0; n < count; n++) post_one(q, `BSR_WQE_SEND, 0, 64'h0000_0050_0000_0000);
      ring(q);
    end
    start = cycle;
    while (appends_seen < fillers && cycle - start < 300000) @(negedge clk);
    $display("  %0d records taken in %0d cycles", appends_seen, cycle - start);
    if (appends_seen != fillers) fail($sformatf("only %0d of %0d filler appends", appends_seen, fillers));

    // a 256-packet Write takes the last record, with a Send behind it
    post_one(0, `BSR_WQE_WRITE, 65536, 64'h0000_0021_0000_0000);
    post_one(0, `BSR_WQE_SEND, 100, 64'h0000_0022_0000_0000);
    ring(0);
    start = cycle;
    while (appends_seen < fillers + 1 && cycle - start < 20000) @(negedge clk);
    ends_before = sess_ends[0];
    $display("  pool empty with %0d Write packets left", expected[0].size() - 1);
    if (expected[0].size() < 200) fail("Write nearly done before the pool ran out");

    // a new WQE on another QP finds the pool empty
    post_one(8, `BSR_WQE_SEND, 0, 64'h0000_0050_0000_0000);
    ring(8);

    wait_left(0, 1, 200000, "Write with the pool empty");
    $display("  Write finished over %0d more sessions with no record free", sess_ends[0] - ends_before);
    if (sess_ends[0] == ends_before) fail("Write never needed a new grant while the pool was empty");
    repeat (3000) @(posedge clk);
    if (appends_seen != fillers + 1)
      fail($sformatf("%0d appends with %0d records", appends_seen, fillers + 1));
    if (expected_ap[0].size() != 1 || expected_ap[8].size() != 1)
      fail("a new WQE started while the pool was empty");
    $display("  new WQEs held, %0d sessions ended blocked; freeing records", blocked_ends);

    model_completion = 1'b1;
    directed_finish();
  endtask

  function automatic int reads_in_flight(int q);
    int count = 0;
    foreach (reads[k]) begin
      if (reads[k].client == 2 && reads[k].address >= qp_data_base(q) + IOVA_OFFSET &&
          reads[k].address < qp_data_base(q) + IOVA_OFFSET + 64'h1_0000_0000)
        count++;
    end
    return count;
  endfunction

  function automatic int jobs_waiting(int q);
    int count = 0;
    foreach (jobs[k]) if (jobs[k].q == q) count++;
    return count;
  endfunction

  function automatic longint unsigned qp_data_base(int q);
    return 64'h0000_0060_0000_0000 + 64'(q) * 64'h1_0000_0000;
  endfunction

  // rewind a QP while the ring is full, its packets are partly read by a slow
  // encapsulation and its payload reads are still in flight
  // rewind body as requester completion builds it from the record
  function automatic logic [`BSR_LI_BODY_W-1:0] rewind_body(int psn, int offset, int ssn,
                                                           int sq_index, logic [3:0] op,
                                                           logic [31:0] len, logic [63:0] laddr,
                                                           logic [31:0] lkey);
    logic [`BSR_LI_BODY_W-1:0] body = '0;
    body[`BSR_LB_REW_PSN] = 24'(psn);
    body[`BSR_LB_REW_OFFSET] = 32'(offset);
    body[`BSR_LB_REW_SSN] = 24'(ssn);
    body[`BSR_LB_REW_SQ_IDX] = 16'(sq_index);
    body[`BSR_LB_REW_OPCODE] = op;
    body[`BSR_LB_REW_LEN] = len;
    body[`BSR_LB_REW_LADDR] = laddr;
    body[`BSR_LB_REW_LKEY] = lkey;
    return body;
  endfunction

  task automatic case_ring_rewind();
    logic [`BSR_LI_BODY_W-1:0] body;
    int first_psn;
    int start;
    int in_flight;
    int unread;
    int free_beats;
    int packet_beats = (4096 + 2 * KEEP - 1) / KEEP;
    for (int q = 0; q < 4; q++) begin
      qp_pmtu_code[q] = 5;
      qp_pmtu[q] = 4096;
      qp_sq_log[q] = 4;
    end
    lat_min = 400;
    lat_max = 700;

    // one packet takes encapsulation about two read latencies
    encap_gap = 2 * lat_max / packet_beats;
    model_completion = 1'b0;
    directed_start(4);

    // four-packet Writes that start inside a beat, so every packet spans a
    // 4 KB boundary and takes two reads
    first_psn = ref_psn[0];
    for (int q = 0; q < 4; q++) begin
      for (int n = 0; n < 8; n++)
        post_one(q, `BSR_WQE_WRITE, 16384, qp_data_base(q) + 64'(n) * 64'h1_0000 + 64'h144);
    end
    resend[0] = expected[0];
    for (int q = 0; q < 4; q++) ring(q);

    // wait, between two descriptors, for a full ring with QP 0 both in the
    // ring and on the bus
    start = cycle;
    forever begin
      @(negedge clk);
      free_beats = int'(u_dut.u_pay.ring_free_reg);
      in_flight = reads_in_flight(0);
      unread = jobs_waiting(0);
      if (free_beats < packet_beats && in_flight != 0 && unread != 0 && job_beat == 0 &&
          cycle - start > 3000)
        break;
      if (cycle - start > 100000) begin
        fail("the ring never filled with QP 0 packets unread and its reads in flight");
        break;
      end
    end
    $display("  ring has %0d free beats, QP %0d has %0d reads in flight and %0d descriptors unread",
             free_beats, qp_qpn[0], in_flight, unread);

    // hold encapsulation across the rewind for longer than any read takes
    encap_hold = 1'b1;
    body = '0;
    body[`BSR_LB_REW_PSN] = 24'(first_psn);
    body[`BSR_LB_REW_OFFSET] = 32'd0;
    body[`BSR_LB_REW_SSN] = 24'd1;
    body[`BSR_LB_REW_SQ_IDX] = 16'd0;
    if ($test$plusargs("rewind_fields"))
      body = rewind_body(first_psn, 0, 1, 0, `BSR_WQE_WRITE, 16384, qp_data_base(0) + 64'h144,
                         32'h0000_0100);
    $display("  REWIND QP %0d to SSN 1 at PSN %06h", qp_qpn[0], 24'(first_psn));
    send_local_item(0, `BSR_LK_REWIND, body);
    repeat (3 * lat_max) @(posedge clk);
    $display("  releasing encapsulation, %0d descriptors voided so far", voided);
    encap_hold = 1'b0;

    for (int q = 0; q < 4; q++) wait_left(q, 0, 200000, "ring rewind");
    if (voided == 0) fail("no descriptor was voided by the rewind");
    if (resend[0].size() != 0) fail("QP 0 never resent after the rewind");
    $display("  %0d descriptors voided", voided);

    // retire everything
    for (int q = 0; q < 4; q++) begin
      send_credit(q, posted[q], ref_psn[q]);
      retired[q] = posted[q];
      free_pending += posted[q];
    end
    directed_finish();
  endtask


  // at most MAX_ORD Reads and Atomics outstanding, and a credit wakes the QP
  task automatic case_ord_limit();
    int una;
    int ends_before;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    qp_max_ord[0] = 2;
    ref_psn[0] = 24'h00_1000;
    una = ref_psn[0];
    model_completion = 1'b0;
    directed_start(1);

    // Read of three responses, Compare-and-Swap, Read, Send
    post_one(0, `BSR_WQE_READ, 600, 64'h0000_0061_0000_0000);
    post_one(0, `BSR_WQE_CMP_SWAP, 8, 64'h0000_0062_0000_0000);
    post_one(0, `BSR_WQE_READ, 256, 64'h0000_0063_0000_0000);
    post_one(0, `BSR_WQE_SEND, 100, 64'h0000_0064_0000_0000);
    ring(0);
    wait_left(0, 2, 20000, "first Read and the atomic");
    repeat (3000) @(posedge clk);
    if (expected[0].size() != 2) fail("third Read sent with MAX_ORD outstanding");
    if (sess_blocked[0] == 0) fail("QP never ended a session blocked on MAX_ORD");
    $display("  third Read held, %0d blocked session ends", sess_blocked[0]);

    // a credit that retires no Read or Atomic keeps it held
    ends_before = sess_ends[0];
    send_credit(0, 0, una, 0);
    repeat (3000) @(posedge clk);
    if (expected[0].size() != 2) fail("Read sent after a credit that retired no Read");
    if (sess_ends[0] != ends_before) fail("QP woken by a credit that retired no Read");

    // the first Read completes, so the second Read and the Send follow
    send_credit(0, 1, una + 3, 1);
    wait_left(0, 0, 20000, "after the first Read completed");
    $display("  released by the credit of the first Read");

    send_credit(0, 4, ref_psn[0], 2);
    retired[0] = 4;
    free_pending += 4;
    directed_finish();
  endtask

  // a fenced WQE waits for every earlier Read and Atomic
  task automatic case_fence();
    int una;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    ref_psn[0] = 24'h00_2000;
    una = ref_psn[0];
    model_completion = 1'b0;
    directed_start(1);

    // a fenced Write with no Read ahead of it is not held
    post_flags = 8'h05;
    post_one(0, `BSR_WQE_WRITE, 300, 64'h0000_0071_0000_0000);
    post_flags = 8'h01;
    post_one(0, `BSR_WQE_READ, 512, 64'h0000_0072_0000_0000);
    post_flags = 8'h05;
    post_one(0, `BSR_WQE_SEND, 100, 64'h0000_0073_0000_0000);
    post_flags = 8'h01;
    ring(0);
    wait_left(0, 1, 20000, "Write and Read");
    repeat (3000) @(posedge clk);
    if (expected[0].size() != 1) fail("fenced Send sent while a Read was outstanding");
    if (sess_blocked[0] == 0) fail("QP never ended a session blocked on the fence");
    $display("  fenced Send held");

    // the Write completes; the Read is still outstanding
    send_credit(0, 1, una + 2, 0);
    repeat (3000) @(posedge clk);
    if (expected[0].size() != 1) fail("fenced Send sent before the Read completed");

    send_credit(0, 2, una + 4, 1);
    wait_left(0, 0, 20000, "fenced Send");
    $display("  fenced Send sent after the Read completed");

    send_credit(0, 3, ref_psn[0], 0);
    retired[0] = 3;
    free_pending += 3;
    directed_finish();
  endtask


  // a Read restarted inside its range asks for the remaining bytes
  task automatic case_read_restart();
    packet_t p;
    packet_t send;
    int first;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    ref_psn[0] = 24'hFF_FFFA;
    model_completion = 1'b0;
    directed_start(1);

    first = ref_psn[0];
    post_one(0, `BSR_WQE_READ, 5000, 64'h0000_0081_0000_0000);
    post_one(0, `BSR_WQE_SEND, 40, 64'h0000_0082_0000_0000);
    p = expected[0][0];
    send = expected[0][1];
    ring(0);
    wait_left(0, 0, 20000, "first pass");
    repeat (500) @(posedge clk);

    // restart at the eighth response PSN, across the PSN wrap
    p.psn = (first + 7) & 24'hFF_FFFF;
    p.va = p.va + 64'd1792;
    p.dmalen = 32'd5000 - 32'd1792;
    p.first_of_wqe = 1'b0;
    expected[0].push_back(p);
    expected[0].push_back(send);
    $display("  REWIND to PSN %06h, byte offset 1792", p.psn);
    send_local_item(0, `BSR_LK_REWIND, rewind_body(p.psn, 1792, 1, 0, `BSR_WQE_READ, 5000,
                                                   64'h0000_0081_0000_0000, 32'h0000_0100));
    wait_left(0, 0, 20000, "restarted Read");

    send_credit(0, 2, ref_psn[0], 1);
    retired[0] = 2;
    free_pending += 2;
    directed_finish();
  endtask

  // the payload read of the first resent packet issues at the rewind
  int rewind_cycle = -1;
  int rewind_read_cycle = -1;
  int rewind_td_cycle = -1;
  int rewind_check_cycle = -1;
  int rewind_result_cycle = -1;
  longint unsigned rewind_read_addr;

  always @(posedge clk) begin
    if (!rst && s_txreq_valid && s_txreq_ready && s_txreq_data[`BSR_CI_KIND] == `BSR_LK_REWIND) begin
      rewind_cycle = cycle;
      rewind_read_cycle = -1;
      rewind_td_cycle = -1;
      rewind_check_cycle = -1;
      rewind_result_cycle = -1;
    end
    if (!rst && rewind_cycle >= 0 && rewind_check_cycle < 0 && m_mchk_valid)
      rewind_check_cycle = cycle;
    if (!rst && rewind_check_cycle >= 0 && rewind_result_cycle < 0 && s_mres_valid && s_mres_ready)
      rewind_result_cycle = cycle;
    if (!rst && rewind_cycle >= 0 && rewind_read_cycle < 0 && m_pay_rd_req_valid) begin
      rewind_read_cycle = cycle;
      rewind_read_addr = m_pay_rd_req_addr;
    end
    if (!rst && rewind_cycle >= 0 && rewind_td_cycle < 0 && m_td_valid && m_td_ready)
      rewind_td_cycle = cycle;
  end

  task automatic rewind_once(int resend_from, int offset, logic [31:0] len_sent,
                             packet_t saved[$], int kind);
    int voided_before;
    voided_before = voided;
    foreach (saved[i]) if (saved[i].psn >= resend_from) expected[0].push_back(saved[i]);
    $display("  REWIND to PSN %06h, byte offset %0d, rewind length %0d", resend_from, offset,
             len_sent);
    send_local_item(0, `BSR_LK_REWIND, rewind_body(resend_from, offset, 1, 0, `BSR_WQE_WRITE,
                                                   len_sent, 64'h0000_0091_0000_0040,
                                                   32'h0000_0100));
    if (kind == 1) begin
      // a second rewind before the resend drops the first one's payload
      repeat (3) @(posedge clk);
      send_local_item(0, `BSR_LK_REWIND, rewind_body(resend_from, offset, 1, 0, `BSR_WQE_WRITE,
                                                     len_sent, 64'h0000_0091_0000_0040,
                                                     32'h0000_0100));
    end
    wait_left(0, 0, 20000, "resend");
    repeat (200) @(posedge clk);
    $display("  rewind to payload read request %0d cycles, to first resent descriptor %0d cycles",
             rewind_read_cycle - rewind_cycle, rewind_td_cycle - rewind_cycle);
    $display("  inside the unit: rewind to key check %0d cycles, key result to read request %0d cycles",
             rewind_check_cycle - rewind_cycle, rewind_read_cycle - rewind_result_cycle);
    if (kind == 0) begin
      if (rewind_read_cycle < 0 || rewind_read_addr != 64'h0000_0091_0000_0040 + offset + IOVA_OFFSET)
        fail($sformatf("first read after the rewind is at %h", rewind_read_addr));
      else if (rewind_check_cycle - rewind_cycle + rewind_read_cycle - rewind_result_cycle > 8)
        fail("the unit took more than 8 cycles of its own from the rewind to the payload read");
      if (rewind_td_cycle - rewind_cycle > lat_max + 100)
        fail($sformatf("first resent descriptor %0d cycles after the rewind, read latency %0d",
                       rewind_td_cycle - rewind_cycle, lat_max));
    end else if (voided == voided_before) begin
      fail("the dropped prefetch was not voided");
    end
  endtask

  // Send one 2,000-byte Write on QP 0 and keep its packets for the rewinds
  task automatic start_rewind_write(input logic [23:0] psn, ref packet_t saved[$],
                                    output int first);
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    ref_psn[0] = psn;
    model_completion = 1'b0;
    directed_start(1);

    first = ref_psn[0];
    post_one(0, `BSR_WQE_WRITE, 2000, 64'h0000_0091_0000_0040);
    saved = expected[0];
    ring(0);
    wait_left(0, 0, 20000, "first pass");
    repeat (500) @(posedge clk);
  endtask

  task automatic case_rewind_prefetch();
    packet_t saved[$];
    int first;
    start_rewind_write(24'h00_3000, saved, first);

    // resend from the fourth packet; its payload is read before the WQE returns
    rewind_once(first + 3, 768, 2000, saved, 0);

    // a rewind whose length disagrees with the WQE falls back to a fresh read
    rewind_once(first + 7, 1792, 2100, saved, 2);

    // two rewinds in a row
    rewind_once(first + 1, 256, 2000, saved, 1);

    // the last two packets
    rewind_once(first + 6, 1536, 2000, saved, 0);

    send_credit(0, 1, ref_psn[0], 0);
    retired[0] = 1;
    free_pending += 1;
    directed_finish();
  endtask

  // A dropped prefetch leaves its queue place marked killed. Packets that
  // wrap the queue onto that place later must still be sent.
  task automatic case_prefetch_place_reuse();
    packet_t saved[$];
    int first;
    int voided_before;
    start_rewind_write(24'h00_5000, saved, first);

    // drop the first prefetch with a second rewind
    rewind_once(first + 1, 256, 2000, saved, 1);
    voided_before = voided;

    // wrap the descriptor queue past the dropped place
    for (int batch = 0; batch < 6; batch++) begin
      for (int i = 0; i < 7; i++)
        post_one(0, `BSR_WQE_WRITE, 2000, 64'h0000_00A0_0000_0000 + 64'(batch * 7 + i) * 64'h1000);
      ring(0);
      wait_left(0, 0, 20000, $sformatf("batch %0d", batch));
      $display("  batch %0d sent, %0d descriptors, %0d voided", batch, packets_seen, voided);
    end
    if (voided != voided_before)
      fail($sformatf("%0d descriptors voided after the rewinds", voided - voided_before));

    send_credit(0, posted[0], ref_psn[0], 0);
    retired[0] = posted[0];
    free_pending += posted[0];
    directed_finish();
  endtask

  // GRANTs beyond the sessions while every session waits on its append
  int credits_taken = 0;
  int declines = 0;

  always @(posedge clk) begin : decline_monitor
    if (!rst && s_txreq_valid && s_txreq_ready && s_txreq_data[`BSR_CI_KIND] == `BSR_LK_CREDIT)
      credits_taken++;
    if (!rst && u_dut.u_items.x_valid_reg && u_dut.u_items.x_op_reg == 3'd0 &&
        u_dut.u_items.x_kind == `BSR_LK_GRANT && (&u_dut.u_items.sess_valid_reg))
      declines++;
  end

  task automatic case_grant_decline();
    int start;
    int taken_before;
    int qps;
    int una[24];
    qps = 24;
    for (int q = 0; q < qps; q++) begin
      qp_pmtu_code[q] = 1;
      qp_pmtu[q] = 256;
      qp_sq_log[q] = 3;
    end
    ap_ready_percent = 0;
    directed_start(qps);

    // one 2 KB Write per QP, so every session stops at its first append
    for (int q = 0; q < qps; q++) begin
      una[q] = ref_psn[q];
      post_one(q, `BSR_WQE_WRITE, 2048, 64'h0000_0070_0000_0000 + 64'(q) * 64'h1_0000);
      ring(q);
    end
    start = cycle;
    while (!(&u_dut.u_items.sess_valid_reg) && cycle - start < 20000) @(negedge clk);
    if (!(&u_dut.u_items.sess_valid_reg)) fail("the sessions never all started");
    repeat (2000) @(posedge clk);
    if (!(&u_dut.u_items.sess_valid_reg)) fail("a session ended while its append was held");
    if (declines == 0) fail("no GRANT found every session taken");
    $display("  all 16 sessions wait on appends, %0d GRANTs declined", declines);

    // credits of QPs with and without a session pass the waiting GRANTs
    taken_before = credits_taken;
    for (int q = 0; q < qps; q++) send_credit(q, 0, una[q], 0);
    start = cycle;
    while (credits_taken - taken_before < qps && cycle - start < 2000) @(negedge clk);
    if (credits_taken - taken_before != qps)
      fail($sformatf("%0d of %0d CREDIT items taken while the appends were held",
                     credits_taken - taken_before, qps));
    $display("  %0d CREDIT items taken in %0d cycles", qps, cycle - start);

    ap_ready_percent = 100;
    directed_finish();
  endtask

  // A FLUSH ends the QP's session and voids its queued descriptors. Only
  // descriptors that passed the queue head by the cycle in which the item
  // pipeline advanced the generation may still be offered.
  int flush_taken = -1;
  int flush_passed = 0;
  int flush_offered = 0;
  int flush_late = 0;
  int grants_taken[MAX_QP];
  int stop_offer_start = -1;
  int stop_new_offers = 0;

  always @(posedge clk) begin : flush_monitor
    int q;
    if (!rst && s_txreq_valid && s_txreq_ready) begin
      q = int'(s_txreq_data[`BSR_CI_SLOT]);
      if ((s_txreq_data[`BSR_CI_KIND] == `BSR_LK_FLUSH || s_txreq_data[`BSR_CI_KIND] == `BSR_LK_STOP) &&
          q == 0 && flush_taken < 0)
        flush_taken = cycle;
      if (s_txreq_data[`BSR_CI_KIND] == `BSR_LK_GRANT && q < MAX_QP) grants_taken[q]++;
    end
    if (!rst && u_dut.u_pay.out_push && !u_dut.u_pay.h2_void &&
        u_dut.u_pay.h2_desc_reg[`BSR_PH_W+:`BSR_SLOT_W] == 0 &&
        (flush_taken < 0 || cycle <= flush_taken + 2))
      flush_passed++;
    if (!rst && ((m_td_valid && m_td_ready && m_td_data[`BSR_TD_SLOT] == 0) ||
                 (m_txerr_valid && m_txerr_ready && m_txerr_slot == 0))) begin
      flush_offered++;
      if (flush_taken >= 0 && flush_offered > flush_passed) begin
        flush_late++;
        fail($sformatf("QP %0d PSN %06h offered %0d cycles after its STOP or FLUSH", qp_qpn[0],
                       m_td_data[`BSR_PH_PSN], cycle - flush_taken));
      end
    end
  end

  // The item pipeline takes the STOP or FLUSH in the cycle after its
  // handshake. A descriptor of the QP whose offer begins after that cycle
  // fails, even when it passed the queue head earlier.
  always @(posedge clk) begin : stop_offer_monitor
    if (!rst && m_td_valid && m_td_data[`BSR_TD_SLOT] == 0) begin
      if (stop_offer_start < 0) stop_offer_start = cycle;
      if (flush_taken >= 0 && stop_offer_start > flush_taken + 1) begin
        stop_new_offers++;
        fail($sformatf("QP %0d PSN %06h first offered %0d cycles after its STOP or FLUSH",
                       qp_qpn[0], m_td_data[`BSR_PH_PSN], stop_offer_start - flush_taken));
      end
      if (m_td_ready) stop_offer_start = -1;
    end
  end

  // Hold encapsulation for td_hold cycles before the STOP or FLUSH, so that
  // descriptors of the QP wait past the queue head when it is taken.
  task automatic hold_encap_before_stop();
    int cycles;
    if (!$value$plusargs("td_hold=%d", cycles)) return;
    td_hold = 1'b1;
    repeat (cycles) @(posedge clk);
    $display("  encapsulation held for %0d cycles, %0d descriptors past the head",
             cycles, u_dut.u_pay.out_count);
  endtask

  task automatic release_encap_after_stop();
    if (!td_hold) return;
    repeat (20) @(posedge clk);
    td_hold = 1'b0;
  endtask

  // Post eleven packets in five WQEs, then move the QP to ERR with a FLUSH or
  // STOP item once it has been granted, and wait for the QP to go quiet.
  task automatic stop_batch(input bit [3:0] kind, input string name, input bit [7:0] tag);
    int delay;
    int start;
    if (!$value$plusargs("flush_delay=%d", delay)) delay = 0;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    model_completion = 1'b0;
    directed_start(1);

    // a 6-packet Send, a Read, a 2-packet Write, an atomic and a Send
    post_one(0, `BSR_WQE_SEND, 1536, {24'h0, tag, 32'h0});
    post_one(0, `BSR_WQE_READ, 512, {24'h0, tag + 8'd1, 32'h0});
    post_one(0, `BSR_WQE_WRITE, 400, {24'h0, tag + 8'd2, 32'h0});
    post_one(0, `BSR_WQE_FETCH_ADD, 8, {24'h0, tag + 8'd3, 32'h0});
    post_one(0, `BSR_WQE_SEND, 100, {24'h0, tag + 8'd4, 32'h0});
    ring(0);
    start = cycle;
    while (grants_taken[0] == 0 && cycle - start < 20000) @(negedge clk);
    if (grants_taken[0] == 0) fail("QP never granted");
    repeat (delay) @(posedge clk);

    // the QP enters ERR, and every later item carries that state
    hold_encap_before_stop();
    qp_state[0] = `BSR_QPS_ERR;
    $display("  %s %0d cycles after the GRANT, %0d descriptors offered", name, delay, flush_offered);
    send_local_item(0, kind, '0);
    start = cycle;
    while (flush_taken < 0 && cycle - start < 2000) @(negedge clk);
    release_encap_after_stop();
    repeat (3000) @(posedge clk);

    $display("  %0d descriptors passed the head by the %s, %0d offered, %0d voided", flush_passed,
             name, flush_offered, voided);
    if (flush_late != 0) fail($sformatf("%0d descriptors offered after the %s", flush_late, name));
    if (stop_new_offers != 0)
      fail($sformatf("%0d descriptors first offered after the %s", stop_new_offers, name));
    if (u_dut.u_items.sess_valid_reg != 0) fail($sformatf("a session still runs after the %s", name));
    if (pins_held() != 0) fail($sformatf("%0d pins held after the %s", pins_held(), name));
  endtask

  task automatic case_flush_stop();
    stop_batch(`BSR_LK_FLUSH, "FLUSH", 8'hB1);
    if (reads.size() != 0) fail("host reads still open after the FLUSH");
  endtask

  // A STOP, sent by the cache when the QP enters ERR, stops the session and
  // voids the queued descriptors as a FLUSH does but sends no flush range.
  // The FLUSH that follows still sends its range.
  int ranges_sent = 0;

  always @(posedge clk) begin : range_monitor
    if (!rst && u_dut.u_items.x_valid_reg && u_dut.u_items.range_push) ranges_sent++;
  end

  task automatic case_stop_item();
    int offered_before;
    stop_batch(`BSR_LK_STOP, "STOP", 8'hE1);
    if (ranges_sent != 0) fail("the STOP sent a flush range");

    // post one more WQE, whose GRANT carries ERR and starts nothing
    offered_before = flush_offered;
    post_one(0, `BSR_WQE_SEND, 50, 64'h0000_00E6_0000_0000);
    ring(0);
    repeat (3000) @(posedge clk);
    if (flush_offered != offered_before) fail("a descriptor offered after the STOP and a new doorbell");
    if (u_dut.u_items.sess_valid_reg != 0) fail("a session started after the STOP");

    // send the FLUSH with hand-off index 0, which sends one range
    send_local_item(0, `BSR_LK_FLUSH, '0);
    repeat (200) @(posedge clk);
    $display("  %0d flush ranges after the FLUSH", ranges_sent);
    if (ranges_sent != 1) fail($sformatf("%0d flush ranges after the FLUSH, expected 1", ranges_sent));
    if (pins_held() != 0) fail($sformatf("%0d pins held after the FLUSH", pins_held()));
  endtask

  // A rewind while a WQE burst for later WQEs is still in flight must not
  // wait for that burst before it fetches the rewound WQE.
  function automatic int wqe_read_left();
    int left = 0;
    foreach (reads[k]) if (reads[k].client == 1 && reads[k].due - cycle > left) left = reads[k].due - cycle;
    return left;
  endfunction

  int lost_psn = -1;
  int resent_cycle = -1;

  always @(posedge clk) begin : resend_monitor
    if (!rst && m_td_valid && m_td_ready && lost_psn >= 0 && resent_cycle < 0 &&
        rewind_cycle >= 0 && int'(m_td_data[`BSR_PH_PSN]) == lost_psn)
      resent_cycle = cycle;
  end

  // Post six WQEs of QP 0 and ring them together, and return once the first
  // packets are out and a WQE burst for the later ones has just left. The
  // peer lost the second packet and NAKs the third, so every packet after the
  // first is queued for the resend. The first PSN leaves no room for a wrap,
  // so the PSNs compare as plain numbers.
  task automatic stale_fetch_batch(input int pmtu, output int first, ref packet_t saved[$]);
    int start;
    qp_pmtu_code[0] = (pmtu == 512) ? 2 : 1;
    qp_pmtu[0] = pmtu;
    qp_sq_log[0] = 3;
    ref_psn[0] = 24'h00_6000;
    model_completion = 1'b0;
    directed_start(1);

    // six WQEs: 4-packet Send, 4-packet Write with Immediate, Send Only,
    // Write Only, 2-packet Send, Send Only
    first = ref_psn[0];
    post_one(0, `BSR_WQE_SEND, 4 * pmtu, 64'h0000_00C1_0000_0000);
    post_one(0, `BSR_WQE_WRITE_IMM, 4 * pmtu, 64'h0000_00C2_0000_0000);
    post_one(0, `BSR_WQE_SEND, pmtu / 2, 64'h0000_00C3_0000_0000);
    post_one(0, `BSR_WQE_WRITE, pmtu / 2, 64'h0000_00C4_0000_0000);
    post_one(0, `BSR_WQE_SEND, 2 * pmtu - 10, 64'h0000_00C5_0000_0000);
    post_one(0, `BSR_WQE_SEND, 20, 64'h0000_00C6_0000_0000);
    saved = expected[0];
    ring(0);

    // the first packets are out and a burst for the later WQEs has just left
    start = cycle;
    forever begin
      @(negedge clk);
      if (packets_seen >= 3 && wqe_read_left() > lat_max - 100) break;
      if (cycle - start > 20000) begin
        fail("no WQE read in flight once the first packets were out");
        break;
      end
    end
    foreach (saved[i]) if (saved[i].psn > first) resend[0].push_back(saved[i]);
  endtask

  task automatic case_rewind_stale_fetch();
    packet_t saved[$];
    int first;
    int pmtu;
    int start;
    int stale_left;
    if (!$value$plusargs("pmtu=%d", pmtu)) pmtu = 256;
    stale_fetch_batch(pmtu, first, saved);
    stale_left = wqe_read_left();
    $display("  REWIND to PSN %06h with a WQE read due in %0d cycles", first + 1, stale_left);
    send_local_item(0, `BSR_LK_REWIND, rewind_body(first + 1, pmtu, 1, 0, `BSR_WQE_SEND, 4 * pmtu,
                                                   64'h0000_00C1_0000_0000, 32'h0000_0100));
    lost_psn = first + 1;
    start = cycle;
    while (resent_cycle < 0 && cycle - start < 20000) @(negedge clk);
    $display("  first resent descriptor %0d cycles after the rewind, read latency %0d",
             resent_cycle - rewind_cycle, lat_max);
    if (resent_cycle < 0 || resent_cycle - rewind_cycle > lat_max + 100)
      fail($sformatf("first resent descriptor %0d cycles after the rewind, limit %0d",
                     resent_cycle - rewind_cycle, lat_max + 100));

    wait_left(0, 0, 40000, "resend");
    if (resend[0].size() != 0) fail("QP 0 never resent after the rewind");
    send_credit(0, posted[0], ref_psn[0], 0);
    retired[0] = posted[0];
    free_pending += posted[0];
    directed_finish();
  endtask

  // A rewind that reaches a session whose end is already committed keeps its
  // prefetch. The session ends with the resend still to be sent, and the next
  // grant of the QP sends it with the prefetched payload.
  int ending_rewinds = 0;
  int blocked_rewinds = 0;
  int patches = 0;

  always @(posedge clk) begin : ending_rewind_monitor
    if (!rst && u_dut.u_pay.patch_go) patches++;
    if (!rst && u_dut.u_items.x_valid_reg && u_dut.u_items.x_op_reg == 3'd0 &&
        u_dut.u_items.x_kind == `BSR_LK_REWIND && u_dut.u_items.fwd_pos_valid &&
        u_dut.u_sess.ending_reg[u_dut.u_items.fwd_index]) begin
      ending_rewinds++;
      if (u_dut.u_sess.end_reason_reg[u_dut.u_items.fwd_index] == 3'd1) blocked_rewinds++;
    end
  end

  // With +blocked the cap of two WQEs ends the sessions blocked. A CREDIT that
  // retires nothing wakes the QP once the first two WQEs are out, and the
  // REWIND reaches the session that then ends blocked again.
  task automatic case_rewind_ending_session();
    packet_t saved[$];
    int first;
    int start;
    int lost;
    bit queued;
    bit blocked;
    blocked = $test$plusargs("blocked");
    if (blocked) rec_cap = 2;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    ref_psn[0] = 24'h00_7000;
    model_completion = 1'b0;
    directed_start(1);

    // six WQEs of 13 packets in one doorbell
    first = ref_psn[0];
    post_one(0, `BSR_WQE_SEND, 1024, 64'h0000_00F1_0000_0000);
    post_one(0, `BSR_WQE_WRITE_IMM, 1024, 64'h0000_00F2_0000_0000);
    post_one(0, `BSR_WQE_SEND_IMM, 7, 64'h0000_00F3_0000_0000);
    post_one(0, `BSR_WQE_WRITE, 9, 64'h0000_00F4_0000_0000);
    post_one(0, `BSR_WQE_SEND, 512, 64'h0000_00F5_0000_0000);
    post_one(0, `BSR_WQE_SEND, 1, 64'h0000_00F6_0000_0000);
    saved = expected[0];
    ring(0);

    // send the two WQEs under the cap and wake the QP
    if (blocked) begin
      wait_left(0, 5, 20000, "WQEs under the cap");
      if (sess_blocked[0] == 0) fail("QP never ended a session blocked on the cap");
      repeat (200) @(posedge clk);
      send_credit(0, 0, first, 0);
    end

    // wait for the session to commit its end
    start = cycle;
    forever begin
      @(negedge clk);
      if (u_dut.u_sess.commit && u_dut.u_sess.send_end) break;
      if (cycle - start > 20000) begin
        fail("the session never ended");
        break;
      end
    end

    // The peer lost the third packet of the Write with Immediate. Send the
    // REWIND at once, so that it reaches the session before its end does.
    // The lost packet must have been offered already, so that the next
    // descriptor with its PSN is the resent one.
    lost = first + 6;
    queued = 1'b0;
    for (int i = 0; i < expected[0].size(); i++) if (expected[0][i].psn == lost) queued = 1'b1;
    if (queued) fail($sformatf("PSN %06h not yet offered at the rewind", lost));
    foreach (saved[i]) if (saved[i].psn >= lost) resend[0].push_back(saved[i]);
    $display("  REWIND to PSN %06h as the session ends", lost);
    comp_items.push_back(make_item(0, `BSR_LK_REWIND, rewind_body(lost, 512, 2, 1,
                                                                  `BSR_WQE_WRITE_IMM, 1024,
                                                                  64'h0000_00F2_0000_0000,
                                                                  32'h0000_0100)));
    lost_psn = lost;
    start = cycle;
    while (resent_cycle < 0 && cycle - start < 20000) @(negedge clk);
    $display("  %0d rewinds reached an ending session", ending_rewinds);
    if (ending_rewinds != 1) fail("the rewind did not reach the ending session");
    if (blocked && blocked_rewinds != 1) fail("the rewind did not reach a session ending blocked");
    if (patches != 1)
      fail($sformatf("%0d resent packets took a prefetched payload, expected 1", patches));
    $display("  first resent descriptor %0d cycles after the rewind, read latency %0d",
             resent_cycle - rewind_cycle, lat_max);
    if (resent_cycle < 0 || resent_cycle - rewind_cycle > lat_max + 100)
      fail($sformatf("first resent descriptor %0d cycles after the rewind, limit %0d",
                     resent_cycle - rewind_cycle, lat_max + 100));

    // lift the cap for the WQEs after the resend
    if (blocked) begin
      wait_left(0, 5, 20000, "resend under the cap");
      rec_cap = 1000;
      send_credit(0, 0, first, 0);
    end

    wait_left(0, 0, 40000, "resend");
    send_credit(0, posted[0], ref_psn[0], 0);
    retired[0] = posted[0];
    free_pending += posted[0];
    directed_finish();
  endtask

  // A REWIND forwarded in the cycle that picks its session must not end the
  // session. The pick saw the old buffer and S1 sees the emptied one, so the
  // packet would read as an idle session and the resend would wait for a
  // second grant and a second WQE read. The case times the REWIND onto a pick
  // from the item latency of a CREDIT and the five-cycle pick period of a
  // session that sends without a break.
  int last_pick = -1;
  int credit_fwd_cycle = -1;
  int pick_rewinds = 0;
  int idle_ends = 0;

  always @(posedge clk) begin : pick_rewind_monitor
    if (!rst && u_dut.u_sess.pick_valid && u_dut.u_sess.pick_index == 0) last_pick = cycle;
    if (!rst && u_dut.u_items.fwd_credit_valid && credit_fwd_cycle < 0) credit_fwd_cycle = cycle;
    if (!rst && u_dut.u_items.fwd_pos_valid && u_dut.u_sess.pick_valid &&
        u_dut.u_sess.pick_index == u_dut.u_items.fwd_index)
      pick_rewinds++;
    if (!rst && rewind_cycle >= 0 && resent_cycle < 0 && u_dut.u_sess.commit &&
        u_dut.u_sess.send_end && u_dut.u_sess.s4_idle_reg)
      idle_ends++;
  end

  task automatic case_rewind_at_pick();
    packet_t saved[$];
    int first;
    int lost;
    int start;
    int pushed;
    int item_latency;
    logic [`BSR_LI_BODY_W-1:0] body;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    ref_psn[0] = 24'h00_8000;
    model_completion = 1'b0;
    directed_start(1);

    // one long Send keeps the session picked every five cycles
    first = ref_psn[0];
    post_one(0, `BSR_WQE_SEND, 160 * 256, 64'h0000_00E1_0000_0000);
    post_one(0, `BSR_WQE_SEND, 1, 64'h0000_00E2_0000_0000);
    saved = expected[0];
    ring(0);
    wait_left(0, 156, 20000, "first packets");

    // measure the item latency with a CREDIT that retires nothing
    body = '0;
    body[`BSR_LB_CREDIT_PSN] = 24'(first);
    @(negedge clk);
    if (cycle - last_pick > 5) fail("the session is not picked once the first packets are out");
    credit_fwd_cycle = -1;
    pushed = cycle;
    comp_items.push_back(make_item(0, `BSR_LK_CREDIT, body));
    while (credit_fwd_cycle < 0 && cycle - pushed < 1000) @(negedge clk);
    item_latency = credit_fwd_cycle - pushed;
    $display("  item to forward %0d cycles", item_latency);
    if (credit_fwd_cycle < 0) fail("the CREDIT was never forwarded to the session");

    // place the REWIND's forward on a pick
    @(negedge clk);
    while ((cycle + item_latency - last_pick) % 5 != 0) @(negedge clk);
    lost = first + 2;
    foreach (saved[i]) if (saved[i].psn >= lost) resend[0].push_back(saved[i]);
    $display("  REWIND to PSN %06h, forward due on a pick", lost);
    comp_items.push_back(make_item(0, `BSR_LK_REWIND, rewind_body(lost, 512, 1, 0, `BSR_WQE_SEND,
                                                                  160 * 256,
                                                                  64'h0000_00E1_0000_0000,
                                                                  32'h0000_0100)));
    lost_psn = lost;
    start = cycle;
    while (resent_cycle < 0 && cycle - start < 20000) @(negedge clk);
    $display("  %0d rewinds forwarded on a pick, %0d idle session ends before the resend",
             pick_rewinds, idle_ends);
    if (pick_rewinds != 1) fail("the rewind was not forwarded on a pick of its session");
    if (idle_ends != 0) fail("the session ended idle with its rewound WQE still to fetch");
    $display("  first resent descriptor %0d cycles after the rewind, read latency %0d",
             resent_cycle - rewind_cycle, lat_max);
    if (resent_cycle < 0 || resent_cycle - rewind_cycle > lat_max + 100)
      fail($sformatf("first resent descriptor %0d cycles after the rewind, limit %0d",
                     resent_cycle - rewind_cycle, lat_max + 100));

    wait_left(0, 0, 40000, "resend");
    send_credit(0, posted[0], ref_psn[0], 0);
    retired[0] = posted[0];
    free_pending += posted[0];
    directed_finish();
  endtask

  // A REWIND whose session has a WQE read in flight that the rewind makes
  // stale. With +end=quantum, blocked, pool or ord the REWIND reaches the
  // session as it commits its end for that reason. With +end=two the session
  // keeps running and a second REWIND makes its two bursts stale. The first
  // resent descriptor must follow the last REWIND within 150 cycles plus the
  // read latency.
  int last_wqe_read = -1;
  int ending_rewind_reason = -1;

  always @(posedge clk) begin : stale_wqe_monitor
    if (!rst && m_wqe_rd_req_valid && m_wqe_rd_req_ready) last_wqe_read = cycle;
    if (!rst && u_dut.u_items.x_valid_reg && u_dut.u_items.x_op_reg == 3'd0 &&
        u_dut.u_items.x_kind == `BSR_LK_REWIND && u_dut.u_items.fwd_pos_valid &&
        u_dut.u_sess.ending_reg[u_dut.u_items.fwd_index])
      ending_rewind_reason = int'(u_dut.u_sess.end_reason_reg[u_dut.u_items.fwd_index]);
  end

  function automatic int wqe_reads_open();
    int count = 0;
    foreach (reads[k]) if (reads[k].client == 1) count++;
    return count;
  endfunction

  // a WQE read whose request is taken in this cycle counts as in flight
  function automatic int wqe_read_due();
    if (m_wqe_rd_req_valid && m_wqe_rd_req_ready) return lat_max;
    return wqe_read_left();
  endfunction

  function automatic bit stale_end_seen(string kind);
    if (!u_dut.u_sess.commit || !u_dut.u_sess.send_end) return 1'b0;
    case (kind)
      "quantum": return u_dut.u_sess.session_last && u_dut.u_sess.s4_quantum_spent;
      "blocked": return u_dut.u_sess.end_reason == 3'd1;
      "pool": return u_dut.u_sess.end_reason == 3'd2;
      "ord": return u_dut.u_sess.end_reason == 3'd4;
      default: return 1'b0;
    endcase
  endfunction

  task automatic case_rewind_stale_wqe();
    string kind;
    logic [3:0] ops[16];
    logic [31:0] lens[16];
    logic [63:0] laddrs[16];
    int first;
    int start;
    int first_rewind;
    int limit;
    int fillers = 8187;
    int count;
    if (!$value$plusargs("end=%s", kind)) kind = "quantum";
    for (int q = 1; q <= 8; q++) qp_sq_log[q] = 10;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 5;
    qp_weight[0] = 1;
    ref_psn[0] = 24'h00_9000;
    quantum = (kind == "quantum") ? 1024 : 65536;
    if (kind == "blocked") rec_cap = 5;
    if (kind == "pool") rec_cap = 8192;
    if (kind == "ord") qp_max_ord[0] = 1;
    model_completion = 1'b0;
    directed_start((kind == "pool") ? 9 : 1);

    // take all records but five with zero-length Sends on eight other QPs
    if (kind == "pool") begin
      for (int q = 1; q <= 8; q++) begin
        count = (q == 8) ? fillers - 7 * 1024 : 1024;
        for (int n = 0; n < count; n++) post_one(q, `BSR_WQE_SEND, 0, 64'h0000_0050_0000_0000);
        ring(q);
      end
      start = cycle;
      while (appends_seen < fillers && cycle - start < 300000) @(negedge clk);
      $display("  %0d records taken in %0d cycles", appends_seen, cycle - start);
      if (appends_seen != fillers) fail($sformatf("only %0d of %0d filler appends", appends_seen, fillers));
    end

    // Sixteen one-packet Sends and Writes of 120 to 240 bytes in one doorbell.
    // The sixth WQE is where the quantum runs out, and where the cap, the pool
    // or MAX_ORD (Reads as the fifth and sixth WQEs) blocks, just after the
    // fetch of the ninth WQE has left.
    first = ref_psn[0];
    for (int i = 0; i < 16; i++) begin
      ops[i] = (i % 3 == 1) ? `BSR_WQE_WRITE : `BSR_WQE_SEND;
      if (kind == "ord" && (i == 4 || i == 5)) ops[i] = `BSR_WQE_READ;
      lens[i] = 120 + 8 * i;
      laddrs[i] = 64'h0000_00B1_0000_0000 + 64'(i) * 64'h1000;
      post_one(0, ops[i], lens[i], laddrs[i]);
    end
    resend[0] = expected[0];
    ring(0);

    // wait for the first descriptor and then for the chosen moment
    start = cycle;
    while (packets_seen == 0 && cycle - start < 20000) @(negedge clk);
    forever begin
      @(negedge clk);
      if (kind == "two" && wqe_read_due() > lat_max - 10) break;
      if (kind != "two" && stale_end_seen(kind) && wqe_read_due() > lat_max / 2) break;
      if (cycle - start > 40000) begin
        fail($sformatf("no %s moment with a WQE read in flight", kind));
        break;
      end
    end
    $display("  REWIND to PSN %06h with a WQE read due in %0d cycles, %0d descriptors offered",
             first, wqe_read_due(), packets_seen);
    comp_items.push_back(make_item(0, `BSR_LK_REWIND, rewind_body(first, 0, 1, 0, ops[0], lens[0],
                                                                  laddrs[0], 32'h0000_0100)));

    // the second REWIND follows the fetch of the rewound WQE
    if (kind == "two") begin
      while (rewind_cycle < 0 && cycle - start < 40000) @(negedge clk);
      first_rewind = rewind_cycle;
      while (last_wqe_read <= first_rewind + 1 && cycle - start < 40000) @(negedge clk);
      @(negedge clk);
      $display("  second REWIND to PSN %06h, %0d cycles after the first, with %0d WQE reads in flight",
               first, cycle - first_rewind, wqe_reads_open());
      if (wqe_reads_open() < 2) fail("fewer than two WQE reads in flight at the second REWIND");
      comp_items.push_back(make_item(0, `BSR_LK_REWIND, rewind_body(first, 0, 1, 0, ops[0],
                                                                    lens[0], laddrs[0],
                                                                    32'h0000_0100)));
      while (rewind_cycle == first_rewind && cycle - start < 40000) @(negedge clk);
    end
    lost_psn = first;
    while (resent_cycle < 0 && cycle - start < 40000) @(negedge clk);

    if (kind != "two") begin
      $display("  the REWIND reached a session ending with reason %0d", ending_rewind_reason);
      if (ending_rewind_reason < 0) fail("the REWIND did not reach the ending session");
    end
    limit = 150 + lat_max;
    $display("  first resent descriptor %0d cycles after the REWIND, limit %0d", resent_cycle -
             rewind_cycle, limit);
    if (resent_cycle < 0 || resent_cycle - rewind_cycle > limit)
      fail($sformatf("first resent descriptor %0d cycles after the REWIND, limit %0d",
                     resent_cycle - rewind_cycle, limit));

    // release the blocks, then retire everything
    rec_cap = 8192;
    if (kind == "blocked") send_credit(0, 0, first, 0);
    if (kind == "ord") send_credit(0, 5, first + 5, 1);
    if (kind == "pool") begin
      for (int q = 1; q <= 8; q++) begin
        send_credit(q, posted[q], ref_psn[q], 0);
        retired[q] = posted[q];
        free_pending += posted[q];
      end
    end
    wait_left(0, 0, 40000, "resend");
    if (resend[0].size() != 0) fail("QP 0 never resent after the rewind");
    send_credit(0, posted[0], ref_psn[0], (kind == "ord") ? 1 : 0);
    retired[0] = posted[0];
    free_pending += posted[0];
    directed_finish();
  endtask

  // A payload read error stops the QP at once. Nothing of the WQEs behind the
  // failed packet is offered, and a later GRANT, which the cache still sends
  // in RTS until the QP's error is taken, starts nothing.
  task automatic case_payload_fail_stop();
    int start;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    model_completion = 1'b0;
    directed_start(1);

    // the Write's payload page returns SLVERR
    post_one(0, `BSR_WQE_SEND, 300, 64'h0000_00D1_0000_0000);
    post_one(0, `BSR_WQE_WRITE, 400, 64'h0000_00D2_000E_E000);
    post_one(0, `BSR_WQE_SEND, 100, 64'h0000_00D3_0000_0000);
    post_one(0, `BSR_WQE_READ, 512, 64'h0000_00D4_0000_0000);
    ring(0);
    start = cycle;
    while (!qp_failed[0] && cycle - start < 20000) @(negedge clk);
    if (!qp_failed[0]) fail("no payload error reported");
    $display("  payload error at cycle %0d, %0d descriptors before it", cycle, packets_seen - 1);
    repeat (3000) @(posedge clk);

    // a new WQE and its GRANT
    post_one(0, `BSR_WQE_SEND, 50, 64'h0000_00D5_0000_0000);
    ring(0);
    repeat (3000) @(posedge clk);
    if (u_dut.u_items.sess_valid_reg != 0) fail("a session runs after the payload failure");
    if (pins_held() != 0) fail($sformatf("%0d pins held after the payload failure", pins_held()));
    if (packets_seen != 3) fail($sformatf("%0d descriptors, expected the Send's two and the error",
                                          packets_seen));
  endtask

  // first resent descriptor of each QP after its last REWIND
  int budget_rewind[MAX_QP];
  int budget_psn[MAX_QP];
  int budget_sent[MAX_QP];
  int budget_session[MAX_QP];
  int budget_prefetch[MAX_QP];
  int budget_fetch[MAX_QP];

  initial begin
    for (int q = 0; q < MAX_QP; q++) begin
      budget_rewind[q] = -1;
      budget_psn[q] = -1;
      budget_sent[q] = -1;
    end
  end

  always @(posedge clk) begin : budget_monitor
    int q;
    if (!rst && s_txreq_valid && s_txreq_ready && s_txreq_data[`BSR_CI_KIND] == `BSR_LK_REWIND) begin
      q = int'(s_txreq_data[`BSR_CI_SLOT]);
      if (q < MAX_QP) begin
        budget_rewind[q] = cycle;
        budget_sent[q] = -1;
        budget_session[q] = -1;
        budget_prefetch[q] = 0;
        budget_fetch[q] = -1;
      end
    end
    if (!rst && m_wqe_rd_req_valid && m_wqe_rd_req_ready) begin
      q = int'((m_wqe_rd_req_addr - qp_sq_base[0]) >> 20);
      if (q >= 0 && q < MAX_QP && budget_rewind[q] >= 0 && budget_fetch[q] < 0)
        budget_fetch[q] = cycle;
    end
    if (!rst && u_dut.u_items.create_valid && int'(u_dut.u_items.create_slot) < MAX_QP &&
        budget_session[int'(u_dut.u_items.create_slot)] < 0)
      budget_session[int'(u_dut.u_items.create_slot)] = cycle;
    if (!rst && u_dut.u_items.m_prefetch_valid && int'(u_dut.u_items.x_slot_reg) < MAX_QP)
      budget_prefetch[int'(u_dut.u_items.x_slot_reg)]++;
    if (!rst && m_td_valid && m_td_ready) begin
      q = int'(m_td_data[`BSR_TD_SLOT]);
      if (q < MAX_QP && budget_rewind[q] >= 0 && budget_sent[q] < 0 &&
          int'(m_td_data[`BSR_PH_PSN]) == budget_psn[q])
        budget_sent[q] = cycle;
    end
  end

  // wait for the QP's first resent descriptor and hold it to the budget
  task automatic check_resend_budget(int q);
    int start;
    start = cycle;
    while (budget_sent[q] < 0 && cycle - start < 20000) @(negedge clk);
    if (budget_sent[q] < 0) begin
      fail($sformatf("QP %0d: PSN %06h never resent", qp_qpn[q], budget_psn[q]));
      return;
    end
    $display("  QP %0d: first resent descriptor %0d cycles after its REWIND, read latency %0d",
             qp_qpn[q], budget_sent[q] - budget_rewind[q], lat_max);
    if (budget_session[q] >= 0)
      $display("  QP %0d: session created %0d cycles after the REWIND, %0d prefetches", qp_qpn[q],
               budget_session[q] - budget_rewind[q], budget_prefetch[q]);
    else
      $display("  QP %0d: no session created after the REWIND, %0d prefetches", qp_qpn[q],
               budget_prefetch[q]);
    $display("  QP %0d: first WQE read %0d cycles after the REWIND", qp_qpn[q],
             budget_fetch[q] - budget_rewind[q]);
    if (budget_sent[q] - budget_rewind[q] > lat_max + 100)
      fail($sformatf("QP %0d: first resent descriptor %0d cycles after its REWIND, limit %0d",
                     qp_qpn[q], budget_sent[q] - budget_rewind[q], lat_max + 100));
  endtask

  function automatic int sessions_taken();
    int taken = 0;
    for (int i = 0; i < 16; i++) if (u_dut.u_items.sess_valid_reg[i]) taken++;
    return taken;
  endfunction

  function automatic int wqe_reads_in_flight();
    int count = 0;
    foreach (reads[k]) if (reads[k].client == 1) count++;
    return count;
  endfunction

  // send one 2,000-byte Write on each QP and keep its packets for the resend
  task automatic send_writes(int count, int from, ref packet_t saved[MAX_QP][$]);
    for (int q = from; q < count; q++) begin
      post_one(q, `BSR_WQE_WRITE, 2000, 64'h0000_0091_0000_0040 + 64'(q) * 64'h1_0000_0000);
      saved[q] = expected[q];
      ring(q);
    end
    for (int q = from; q < count; q++) wait_left(q, 0, 20000, "first pass");
  endtask

  task automatic directed_writes_start(int count);
    for (int q = 0; q < count; q++) begin
      qp_pmtu_code[q] = 1;
      qp_pmtu[q] = 256;
      qp_sq_log[q] = 3;
      ref_psn[q] = 24'h01_0000 + q * 24'h100;
    end
    model_completion = 1'b0;
    directed_start(count);
  endtask

  // rewind a QP to the fourth packet of its Write
  task automatic rewind_fourth(int q, int first, ref packet_t saved[MAX_QP][$]);
    foreach (saved[q][i]) if (saved[q][i].psn >= first + 3) resend[q].push_back(saved[q][i]);
    budget_psn[q] = first + 3;
    send_local_item(q, `BSR_LK_REWIND,
                    rewind_body(first + 3, 768, 1, 0, `BSR_WQE_WRITE, 2000,
                                64'h0000_0091_0000_0040 + 64'(q) * 64'h1_0000_0000,
                                32'h0000_0100 + q));
  endtask

  task automatic retire_writes(int count);
    for (int q = 0; q < count; q++) begin
      wait_left(q, 0, 40000, "resend");
      send_credit(q, posted[q], ref_psn[q], 0);
      retired[q] = posted[q];
      free_pending += posted[q];
    end
    directed_finish();
  endtask

  // Five QPs are rewound within one read latency. Each prefetch entry is
  // held until its resent WQE has been fetched again, so every resend needs
  // an entry of its own.
  task automatic case_rewind_many();
    packet_t saved[MAX_QP][$];
    int first[5];
    directed_writes_start(5);
    for (int q = 0; q < 5; q++) first[q] = ref_psn[q];
    send_writes(5, 0, saved);
    repeat (500) @(posedge clk);

    $display("  REWIND of five QPs to the fourth packet of their Write");
    for (int q = 0; q < 5; q++) rewind_fourth(q, first[q], saved);
    for (int q = 0; q < 5; q++) check_resend_budget(q);
    retire_writes(5);
  endtask

  // The rewound QP has no session, and the sixteen sessions are held by
  // other QPs whose first WQE reads are in flight. Its GRANT is declined
  // until one of them ends, and its own WQE read follows.
  task automatic case_rewind_sessions_busy();
    packet_t saved[MAX_QP][$];
    int first;
    int start;
    directed_writes_start(17);
    first = ref_psn[0];
    send_writes(1, 0, saved);
    repeat (500) @(posedge clk);

    // one short Write on each of sixteen other QPs
    for (int q = 1; q < 17; q++)
      post_one(q, `BSR_WQE_WRITE, 200, 64'h0000_0092_0000_0040 + 64'(q) * 64'h1_0000_0000);
    for (int q = 1; q < 17; q++) ring(q);
    start = cycle;
    while (sessions_taken() < 16 && cycle - start < 2000) @(negedge clk);
    $display("  REWIND of QP %0d with %0d sessions taken and %0d WQE reads in flight",
             qp_qpn[0], sessions_taken(), wqe_reads_in_flight());
    if (sessions_taken() < 16) fail("the other QPs never took every session");
    rewind_fourth(0, first, saved);
    check_resend_budget(0);
    retire_writes(17);
  endtask

  // A second REWIND of the same QP follows the first within one read
  // latency. The session then has two stale WQE reads out and uses both of
  // its read tags, so its fetch of the rewound WQE waits for the older one.
  task automatic case_rewind_twice();
    packet_t saved[$];
    int first;
    int start;
    int pmtu;
    pmtu = 256;
    stale_fetch_batch(pmtu, first, saved);
    budget_psn[0] = first + 1;
    $display("  REWIND to PSN %06h with a WQE read due in %0d cycles", first + 1, wqe_read_left());
    send_local_item(0, `BSR_LK_REWIND, rewind_body(first + 1, pmtu, 1, 0, `BSR_WQE_SEND, 4 * pmtu,
                                                   64'h0000_00C1_0000_0000, 32'h0000_0100));

    // the same gap rewinds again once the first rewind's WQE read is out
    start = cycle;
    while (wqe_reads_in_flight() < 2 && cycle - start < 200) @(negedge clk);
    repeat (10) @(posedge clk);
    $display("  second REWIND to PSN %06h with %0d WQE reads in flight", first + 1,
             wqe_reads_in_flight());
    if (wqe_reads_in_flight() < 2) fail("the first rewind's WQE read never left");
    send_local_item(0, `BSR_LK_REWIND, rewind_body(first + 1, pmtu, 1, 0, `BSR_WQE_SEND, 4 * pmtu,
                                                   64'h0000_00C1_0000_0000, 32'h0000_0100));
    check_resend_budget(0);

    wait_left(0, 0, 40000, "resend");
    send_credit(0, posted[0], ref_psn[0], 0);
    retired[0] = posted[0];
    free_pending += posted[0];
    directed_finish();
  endtask

  // A late ACK retires the rewound WQE soon after the REWIND, so an ADVANCE
  // moves the resend to the next WQE. The ADVANCE drops the prefetch and
  // carries no record fields for a new one, so the payload read of the first
  // resent packet waits for its WQE read.
  task automatic case_rewind_advance();
    packet_t saved[MAX_QP][$];
    logic [127:0] body;
    int first;
    int second;
    directed_writes_start(1);
    first = ref_psn[0];
    post_one(0, `BSR_WQE_WRITE, 2000, 64'h0000_0091_0000_0040);
    second = ref_psn[0];
    post_one(0, `BSR_WQE_WRITE, 2000, 64'h0000_0091_0000_1040);
    post_one(0, `BSR_WQE_WRITE, 2000, 64'h0000_0091_0000_2040);
    saved[0] = expected[0];
    ring(0);
    wait_left(0, 0, 20000, "first pass");
    repeat (500) @(posedge clk);

    foreach (saved[0][i]) if (saved[0][i].ssn >= 2) resend[0].push_back(saved[0][i]);
    budget_psn[0] = second;
    $display("  REWIND to PSN %06h, ADVANCE to SSN 2 at PSN %06h 40 cycles later", first + 3,
             second);
    send_local_item(0, `BSR_LK_REWIND, rewind_body(first + 3, 768, 1, 0, `BSR_WQE_WRITE, 2000,
                                                   64'h0000_0091_0000_0040, 32'h0000_0100));
    repeat (40) @(posedge clk);
    body = '0;
    body[`BSR_LB_ADV_SSN] = 24'd2;
    body[`BSR_LB_ADV_PSN] = 24'(second);
    body[`BSR_LB_ADV_SQ_IDX] = 16'd1;
    send_local_item(0, `BSR_LK_ADVANCE, body);
    send_credit(0, 1, second);
    retired[0] = 1;
    free_pending += 1;
    check_resend_budget(0);

    wait_left(0, 0, 40000, "resend");
    send_credit(0, posted[0], ref_psn[0], 0);
    retired[0] = posted[0];
    free_pending += posted[0] - 1;
    directed_finish();
  endtask

  // soonest return of a payload read not yet due, in cycles
  function automatic int pay_read_soonest();
    int soonest = 1 << 30;
    foreach (reads[k])
      if (reads[k].client == 2 && reads[k].due - cycle < soonest) soonest = reads[k].due - cycle;
    return soonest;
  endfunction

  // One QP streams 256-byte Write packets with every payload tag taken and
  // no read due for a while. The REWIND makes those reads stale, and they
  // keep their tags until their data returns, so the prefetch must read on
  // a tag kept for resends.
  task automatic case_rewind_tags_full();
    packet_t saved[$];
    int first;
    int start;
    int lost;
    qp_pmtu_code[0] = 1;
    qp_pmtu[0] = 256;
    qp_sq_log[0] = 3;
    ref_psn[0] = 24'h02_0000;
    model_completion = 1'b0;
    directed_start(1);

    first = ref_psn[0];
    post_one(0, `BSR_WQE_WRITE, 65536, 64'h0000_0093_0000_0000);
    saved = expected[0];
    ring(0);

    // every tag taken and the soonest read still far off
    start = cycle;
    forever begin
      @(negedge clk);
      if (packets_seen >= 8 && u_dut.u_pay.tag_free_reg == '0 &&
          pay_read_soonest() > lat_max / 4)
        break;
      if (cycle - start > 40000) begin
        fail("the payload tags were never all taken with no read due");
        break;
      end
    end

    // the peer lost the packet before the last one offered
    lost = first + packets_seen - 2;
    foreach (saved[i]) if (saved[i].psn >= lost) resend[0].push_back(saved[i]);
    budget_psn[0] = lost;
    $display("  REWIND to PSN %06h with %0d payload reads out, the soonest due in %0d cycles", lost,
             reads_in_flight_all(), pay_read_soonest());
    send_local_item(0, `BSR_LK_REWIND, rewind_body(lost, (lost - first) * 256, 1, 0, `BSR_WQE_WRITE,
                                                   65536, 64'h0000_0093_0000_0000, 32'h0000_0100));
    check_resend_budget(0);

    wait_left(0, 0, 100000, "resend");
    send_credit(0, posted[0], ref_psn[0], 0);
    retired[0] = posted[0];
    free_pending += posted[0];
    directed_finish();
  endtask

  // Four QPs are rewound in turn while a fifth streams 256-byte Writes at a
  // short read latency. The streaming QP keeps freeing and taking the low
  // normal tags, whose key check IDs the kept resend tags share, so a normal
  // tag must be held back while a resend check of its ID is out.
  task automatic case_rewind_check_ids();
    packet_t saved[MAX_QP][$];
    int first[4];
    int held_back;
    int start;
    bit counting;
    directed_writes_start(5);
    for (int q = 0; q < 4; q++) first[q] = ref_psn[q];
    send_writes(4, 0, saved);
    repeat (200) @(posedge clk);

    post_one(4, `BSR_WQE_WRITE, 32768, 64'h0000_0094_0000_0000);
    ring(4);
    start = packets_seen;
    while (packets_seen < start + 16) @(negedge clk);

    held_back = 0;
    counting  = 1'b1;
    fork
      while (counting) begin
        int lowest;
        @(negedge clk);
        lowest = -1;
        for (int t = 127; t >= 0; t--) if (u_dut.u_pay.tag_free_reg[t]) lowest = t;
        if (lowest >= 0 && lowest < 16 && u_dut.u_pay.resend_check_reg[lowest] &&
            u_dut.u_pay.i0_valid && u_dut.u_pay.has_pay && !u_dut.u_pay.resend_piece)
          held_back++;
      end
    join_none
    $display("  REWIND of four QPs, one every 37 cycles, while QP %0d streams", qp_qpn[4]);
    for (int q = 0; q < 4; q++) begin
      rewind_fourth(q, first[q], saved);
      repeat (37) @(posedge clk);
    end
    for (int q = 0; q < 4; q++) check_resend_budget(q);
    counting = 1'b0;
    $display("  %0d cycles with the lowest free normal tag held back by a resend check of its ID",
             held_back);
    if (held_back == 0) fail("no normal tag was held back by a resend check of its ID");
    retire_writes(5);
  endtask

  function automatic int reads_in_flight_all();
    int count = 0;
    foreach (reads[k]) if (reads[k].client == 2) count++;
    return count;
  endfunction

  task automatic run_directed(string name);
    $display("case %s", name);
    case (name)
      "advance_resend": case_advance_resend();
      "half_window": case_half_window();
      "pool_mid_message": case_pool_mid_message();
      "ring_rewind": case_ring_rewind();
      "ord_limit": case_ord_limit();
      "fence": case_fence();
      "read_restart": case_read_restart();
      "rewind_prefetch": case_rewind_prefetch();
      "prefetch_place_reuse": case_prefetch_place_reuse();
      "grant_decline": case_grant_decline();
      "flush_stop": case_flush_stop();
      "stop_item": case_stop_item();
      "rewind_stale_fetch": case_rewind_stale_fetch();
      "payload_fail_stop": case_payload_fail_stop();
      "rewind_ending_session": case_rewind_ending_session();
      "rewind_at_pick": case_rewind_at_pick();
      "rewind_many": case_rewind_many();
      "rewind_sessions_busy": case_rewind_sessions_busy();
      "rewind_twice": case_rewind_twice();
      "rewind_advance": case_rewind_advance();
      "rewind_tags_full": case_rewind_tags_full();
      "rewind_stale_wqe": case_rewind_stale_wqe();
      "rewind_check_ids": case_rewind_check_ids();
      default: fail({"unknown case ", name});
    endcase
    if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
  endtask

  initial begin
    int done_cycle;
    int limit;
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("qps=%d", num_qp)) num_qp = 24;
    if (!$value$plusargs("wqes=%d", wqes_per_qp)) wqes_per_qp = 40;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 20;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 120;
    if (!$value$plusargs("cap=%d", rec_cap)) rec_cap = 1000;
    if (!$value$plusargs("quantum=%d", quantum)) quantum = 4096;
    td_ready_percent = 70;
    dma_ready_percent = 70;
    mchk_ready_percent = 70;
    ap_ready_percent = 60;
    if (mode == "small" || mode == "big" || mode == "zero" || mode == "mid") begin
      td_ready_percent = 100;
      dma_ready_percent = 100;
      mchk_ready_percent = 100;
      ap_ready_percent = 100;
    end
    if (num_qp > MAX_QP) num_qp = MAX_QP;
    $display("mode %s, %0d QPs, %0d WQEs each, data width %0d", mode, num_qp, wqes_per_qp,
             DATA_W);

    for (int q = 0; q < num_qp; q++) begin
      qp_qpn[q] = (q == 0) ? 65535 : (q * 2731) % 65536;
      qp_index_of[qp_qpn[q]] = q;
      qp_pmtu_code[q] = (mode == "big") ? 5 : (mode == "mid") ? 2 : (mode == "small" || mode == "zero") ? 3 : 1 + (q % 5);
      qp_pmtu[q] = 128 << qp_pmtu_code[q];
      qp_sq_base[q] = 64'h0000_0040_0000_0000 + 64'(q) * 64'h10_0000;
      qp_sq_log[q] = (mode == "zero" || mode == "small") ? 7 : 3 + (q % 4);
      qp_weight[q] = 1 + (q % 3);
      qp_max_ord[q] = 16;
      qp_pd[q] = 24'h100 + q;
      qp_state[q] = `BSR_QPS_RTS;
      qp_failed[q] = 1'b0;
      ref_psn[q] = (q % 4 == 1) ? 24'hFF_FFF0 + (q % 7) : $urandom_range(0, 24'hFF_FFFF);
      ref_ssn[q] = 1;
      appended_ssn[q] = 0;  // SSNs start at one
      posted[q] = 0;
      retired[q] = 0;
    end

    if ($value$plusargs("test=%s", test_name)) begin
      run_directed(test_name);
      $finish;
    end

    $display("reset");
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    for (int q = 0; q < num_qp; q++) fill(q, 0);
    check_writebacks("after fill");
    // the scheduler sweeps its state RAM before it takes doorbells
    repeat (4200) @(posedge clk);

    $display("posting");
    fork
      begin
        int rounds = 0;
        while (1) begin
          bit any;
          any = 1'b0;
          for (int q = 0; q < num_qp; q++) begin
            int room;
            int count;
            room = (1 << qp_sq_log[q]) - (posted[q] - retired[q]);
            count = qp_failed[q] ? 0 : wqes_per_qp - posted[q];
            if (count > room) count = room;
            if (count > 4 && mode != "zero" && mode != "small") count = $urandom_range(1, 4);
            if (count > 0) begin
              post_wqes(q, count, 0);
              ring(q);
              any = 1'b1;
            end
          end
          if (!any) begin
            bit finished;
            finished = 1'b1;
            for (int q = 0; q < num_qp; q++)
              if (posted[q] != wqes_per_qp && !qp_failed[q]) finished = 1'b0;
            if (finished) break;
            repeat (50) @(posedge clk);
          end
          rounds++;
        end
      end
    join_none

    limit = 2000000;
    done_cycle = cycle;
    while (cycle - done_cycle < limit) begin
      @(negedge clk);
      if (all_done()) break;
      if (cycle - last_td_cycle > 50000 && cycle - done_cycle > 50000) begin
        fail("no descriptor for 50,000 cycles");
        break;
      end
    end
    repeat (200) @(posedge clk);

    $display("%0d descriptors, %0d appends, %0d cycles", packets_seen, appends_seen,
             cycle - done_cycle);
    $display("%0d descriptors flagged with a payload error", flagged);
    $display("payload reads outstanding at most %0d, %0d bytes", pay_outstanding_max,
             pay_bytes_max);
    if (td_count > 1) begin
      $display("descriptor rate %0.3f a cycle",
               real'(td_count) / real'(last_td_cycle - td_first_cycle + 1));
    end
    if (mode == "errors" && flagged == 0) fail("no descriptor carried an error");
    $display("%0d sessions ended blocked", blocked_ends);
    if (rec_cap < 4 && blocked_ends == 0) fail("the cap never blocked a QP");

    // the voided descriptors of stopped QPs return their pins once their reads are back
    done_cycle = cycle;
    while (pins_held() != 0 && cycle - done_cycle < 20000) @(negedge clk);
    begin
      int stopped = 0;
      foreach (qp_failed[q]) if (qp_failed[q]) stopped++;
      $display("%0d QPs stopped by a payload failure", stopped);
    end
    for (int q = 0; q < num_qp; q++) begin
      if (qp_failed[q]) continue;
      if (expected[q].size() != 0) fail($sformatf("QP %0d: %0d descriptors missing", qp_qpn[q],
                                                  expected[q].size()));
      if (expected_ap[q].size() != 0) fail($sformatf("QP %0d: %0d appends missing", qp_qpn[q],
                                                     expected_ap[q].size()));
    end
    foreach (pins[slot]) begin
      if (pins[slot] != 0) fail($sformatf("slot %0d holds %0d pins", slot, pins[slot]));
    end
    if (mode == "mid" && pay_outstanding_max != `BSR_NUM_PTAG) begin
      fail($sformatf("payload reads reached %0d, not %0d", pay_outstanding_max, `BSR_NUM_PTAG));
    end
    if (mode == "big" && pay_bytes_max < DATA_W * 48) begin
      fail($sformatf("only %0d payload bytes in flight", pay_bytes_max));
    end
    check_writebacks("at the end");

    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
