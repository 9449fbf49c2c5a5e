// Responder Read and Atomic specification test

`include "bsr_defs.vh"

module tb_resp_rd_spec;

  import resp_rd_spec_pkg::*;

  localparam int DATA_W = `BSR_DATA_W;
  localparam int KEEP_W = DATA_W / 8;
  localparam int BEAT_AW = `BSR_BUF_AW - `BSR_BEAT_LOG2;
  localparam int ROWS = 1 << BEAT_AW;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  string test_name = "random";
  longint cycle = 0;
  longint cycle_limit = 600000;
  int errors = 0;
  rd_model model;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("ERROR: cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Port pacing and latencies
  int mchk_pct = 100;
  int pay_ar_pct = 100;
  int ring_ar_pct = 100;
  int aw_pct = 100;
  int td_pct = 100;
  int pin_pct = 100;
  int qperr_pct = 100;
  int check_latency_min = 4;
  int check_latency_max = 12;
  int read_latency_min = 20;
  int read_latency_max = 60;
  int write_latency_min = 10;
  int write_latency_max = 40;
  bit read_interleave = 1;
  bit td_hold = 0;
  longint unsigned slow_lo = 0;
  longint unsigned slow_hi = 0;
  int slow_latency = 0;

  //--------------------------------------------------------------------------
  // Device under test

  logic [7:0] ack_coalesce = 8'd1;
  logic rsp_valid = 1'b0;
  logic rsp_ready;
  logic [1:0] rsp_kind = '0;
  logic [`BSR_SLOT_W-1:0] rsp_slot = '0;
  logic [`BSR_QPN_W-1:0] rsp_qpn = '0;
  logic rsp_pin = 1'b0;
  logic [`BSR_PSN_W-1:0] rsp_psn = '0;
  logic [`BSR_MSN_W-1:0] rsp_msn = '0;
  logic [7:0] rsp_syn = '0;
  logic rsp_ack_now = 1'b0;
  logic [`BSR_WSEQ_W-1:0] rsp_wait_seq = '0;
  logic [7:0] rsp_opcode = '0;
  logic [`BSR_ADDR_W-1:0] rsp_va = '0;
  logic [`BSR_KEY_W-1:0] rsp_rkey = '0;
  logic [`BSR_LEN_W-1:0] rsp_len = '0;
  logic [63:0] rsp_swap = '0;
  logic [63:0] rsp_cmp = '0;

  logic wnote_valid = 1'b0;
  logic [`BSR_WSEQ_W-1:0] wnote_seq = '0;
  logic [`BSR_SLOT_W-1:0] wnote_slot = '0;
  logic [`BSR_PSN_W-1:0] wnote_psn = '0;
  logic [`BSR_MSN_W-1:0] wnote_msn = '0;
  logic [`BSR_WSEQ_W-1:0] wr_done_seq;
  logic [`BSR_WSEQ_W-1:0] wr_next_seq;
  logic wr_err_valid = 1'b0;
  logic wr_err_ready;
  logic [`BSR_WSEQ_W-1:0] wr_err_seq = '0;
  logic perr_valid;
  logic [`BSR_SLOT_W-1:0] perr_slot;
  logic [`BSR_WSEQ_W-1:0] perr_seq;

  logic fill_valid = 1'b0;
  logic fill_ready;
  logic [`BSR_SLOT_W-1:0] fill_slot = '0;
  logic [`BSR_CTX_W-1:0] fill_data = '0;
  logic wb_valid = 1'b0;
  logic wb_ready;
  logic [`BSR_SLOT_W-1:0] wb_slot = '0;
  logic [8*`BSR_SLICE_RSP_BYTES-1:0] wb_data;

  logic mchk_valid;
  logic mchk_ready = 1'b0;
  logic [`BSR_KEY_W-1:0] mchk_key;
  logic [`BSR_PD_W-1:0] mchk_pd;
  logic [`BSR_ACC_W-1:0] mchk_access;
  logic [`BSR_ADDR_W-1:0] mchk_va;
  logic [`BSR_LEN_W-1:0] mchk_len;
  logic [`BSR_QPN_W-1:0] mchk_qpn;
  logic [7:0] mchk_tag;
  logic mres_valid = 1'b0;
  logic mres_ready;
  logic [`BSR_MCHK_W-1:0] mres_status = '0;
  logic [`BSR_ADDR_W-1:0] mres_iova = '0;
  logic [21:0] mres_page_left = '0;
  logic [7:0] mres_tag = '0;

  logic pay_req_valid;
  logic pay_req_ready = 1'b0;
  logic [`BSR_ADDR_W-1:0] pay_req_addr;
  logic [`BSR_PKTLEN_W-1:0] pay_req_len;
  logic [7:0] pay_req_tag;
  logic ring_req_valid;
  logic ring_req_ready = 1'b0;
  logic [`BSR_ADDR_W-1:0] ring_req_addr;
  logic [`BSR_PKTLEN_W-1:0] ring_req_len;
  logic [7:0] ring_req_tag;
  logic pay_rd_valid = 1'b0;
  logic ring_rd_valid = 1'b0;
  logic [DATA_W-1:0] rd_data = '0;
  logic [7:0] rd_tag = '0;
  logic rd_last = 1'b0;
  logic rd_err = 1'b0;

  logic wr_req_valid;
  logic wr_req_ready = 1'b0;
  logic [`BSR_ADDR_W-1:0] wr_req_addr;
  logic [`BSR_PKTLEN_W-1:0] wr_req_len;
  logic [DATA_W-1:0] wr_req_data;
  logic [7:0] wr_req_tag;
  logic ring_wr_err_valid = 1'b0;
  logic ring_wr_err_ready;
  logic [`BSR_WSEQ_W-1:0] ring_wr_err_seq = '0;
  logic [7:0] ring_wr_err_tag = '0;

  logic td_valid;
  logic td_ready = 1'b0;
  logic [`BSR_TD_W-1:0] td_data;
  logic txbuf_rd_valid = 1'b0;
  logic [BEAT_AW-1:0] txbuf_rd_addr = '0;
  logic [DATA_W-1:0] txbuf_rd_data;
  logic td_done = 1'b0;

  logic pin_valid;
  logic pin_ready = 1'b0;
  logic [`BSR_SLOT_W-1:0] pin_slot;
  logic qperr_valid;
  logic qperr_ready = 1'b0;
  logic [`BSR_QPN_W-1:0] qperr_qpn;
  logic stat_nak_seq;
  logic stat_rnr;
  logic stat_nak_err;

  bsr_resp_rd u_dut (
      .clk(clk),
      .rst(rst),
      .cfg_ack_coalesce(ack_coalesce),
      .cfg_resp_base(RESP_BASE),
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
      .s_wr_next_seq(wr_next_seq),
      .s_wr_err_valid(wr_err_valid),
      .s_wr_err_ready(wr_err_ready),
      .s_wr_err_seq(wr_err_seq),
      .s_wr_err_tag('0),
      .m_perr_valid(perr_valid),
      .m_perr_slot(perr_slot),
      .m_perr_seq(perr_seq),
      .s_fill_valid(fill_valid),
      .s_fill_ready(fill_ready),
      .s_fill_slot(fill_slot),
      .s_fill_data(fill_data),
      .s_wb_valid(wb_valid),
      .s_wb_ready(wb_ready),
      .s_wb_slot(wb_slot),
      .s_wb_data(wb_data),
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
      .s_mres_tag(mres_tag),
      .m_pay_rd_req_valid(pay_req_valid),
      .m_pay_rd_req_ready(pay_req_ready),
      .m_pay_rd_req_addr(pay_req_addr),
      .m_pay_rd_req_len(pay_req_len),
      .m_pay_rd_req_tag(pay_req_tag),
      .m_ring_rd_req_valid(ring_req_valid),
      .m_ring_rd_req_ready(ring_req_ready),
      .m_ring_rd_req_addr(ring_req_addr),
      .m_ring_rd_req_len(ring_req_len),
      .m_ring_rd_req_tag(ring_req_tag),
      .s_pay_rd_valid(pay_rd_valid),
      .s_ring_rd_valid(ring_rd_valid),
      .s_rd_data(rd_data),
      .s_rd_tag(rd_tag),
      .s_rd_last(rd_last),
      .s_rd_err(rd_err),
      .m_wr_req_valid(wr_req_valid),
      .m_wr_req_ready(wr_req_ready),
      .m_wr_req_addr(wr_req_addr),
      .m_wr_req_len(wr_req_len),
      .m_wr_req_data(wr_req_data),
      .m_wr_req_tag(wr_req_tag),
      .s_ring_wr_err_valid(ring_wr_err_valid),
      .s_ring_wr_err_ready(ring_wr_err_ready),
      .s_ring_wr_err_seq(ring_wr_err_seq),
      .s_ring_wr_err_tag(ring_wr_err_tag),
      .m_td_valid(td_valid),
      .m_td_ready(td_ready),
      .m_td_data(td_data),
      .s_txbuf_rd_valid(txbuf_rd_valid),
      .s_txbuf_rd_addr(txbuf_rd_addr),
      .m_txbuf_rd_data(txbuf_rd_data),
      .s_td_done(td_done),
      .m_pin_valid(pin_valid),
      .m_pin_ready(pin_ready),
      .m_pin_slot(pin_slot),
      .m_qperr_valid(qperr_valid),
      .m_qperr_ready(qperr_ready),
      .m_qperr_qpn(qperr_qpn),
      .stat_nak_seq(stat_nak_seq),
      .stat_rnr(stat_rnr),
      .stat_nak_err(stat_nak_err)
  );

  `include "tb_resp_rd_spec_bfm.svh"
  `include "tb_resp_rd_spec_tests.svh"

  // Stop a stalled run
  always @(posedge clk) begin
    if (cycle > cycle_limit) begin
      $display("ERROR: watchdog: test %s still running after %0d cycles", test_name, cycle_limit);
      $display("TEST FAILED");
      $finish;
    end
  end

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cycles=%d", cycle_limit));
    void'($value$plusargs("fill_gap=%d", fill_gap));
    void'($value$plusargs("first_write=%d", first_write));
    model = new();
    $display("resp_rd_spec: test %s, %0d-bit build", test_name, DATA_W);

    repeat (8) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);

    case (test_name)
      "read": test_read();
      "msn": test_msn();
      "relaxed": test_relaxed();
      "dup": test_dup();
      "atomic": test_atomic();
      "ird": test_ird();
      "error": test_error();
      "reset": test_reset();
      "evict": test_evict();
      "werr": test_write_error();
      "werr_psn": test_write_error_psn();
      "werr_late": test_ring_error_late();
      "werr_late_reuse": test_ring_error_late_reuse();
      "pin_err": test_pin_in_error();
      "quiet_job": test_quiet_job();
      "fence_full": test_fence_full();
      "random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    finish_test();
  end

endmodule
