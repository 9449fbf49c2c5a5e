// Responder job pool, payload and atomic units

`include "bsr_defs.vh"

module bsr_resp_rd_serve #(
    parameter NUM_JOBS = 32,
    parameter JOB_W = 5
) (
    input wire clk,
    input wire rst,
    input wire [`BSR_ADDR_W-1:0] cfg_resp_base,

    // jobs from the execute stage
    input wire s_alloc_valid,
    input wire [`BSR_RRD_KIND_W-1:0] s_alloc_kind,
    input wire [`BSR_SLOT_W-1:0] s_alloc_slot,
    input wire [`BSR_QPN_W-1:0] s_alloc_qpn,
    input wire [`BSR_PD_W-1:0] s_alloc_pd,
    input wire [`BSR_RRD_PMTU_W-1:0] s_alloc_pmtu,
    input wire [`BSR_RRD_OPCODE_W-1:0] s_alloc_opcode,
    input wire [`BSR_PSN_W-1:0] s_alloc_psn,
    input wire [`BSR_MSN_W-1:0] s_alloc_msn,
    input wire [`BSR_ADDR_W-1:0] s_alloc_va,
    input wire [`BSR_KEY_W-1:0] s_alloc_rkey,
    input wire [`BSR_LEN_W-1:0] s_alloc_len,
    input wire [`BSR_RRD_ATOMIC_W-1:0] s_alloc_swap,
    input wire [`BSR_RRD_ATOMIC_W-1:0] s_alloc_cmp,
    input wire [`BSR_RRD_RING_IDX_W-1:0] s_alloc_ring_index,
    input wire s_alloc_pred_valid,
    input wire [JOB_W-1:0] s_alloc_pred,
    input wire s_alloc_fence_wait,
    input wire [`BSR_WSEQ_W-1:0] s_alloc_wait_seq,
    output wire [JOB_W-1:0] m_free_index,
    output wire [JOB_W:0] m_free_count,
    input wire s_leave_valid,
    input wire s_leave_kill,
    input wire s_werr_valid,
    input wire [`BSR_SLOT_W-1:0] s_werr_slot,
    input wire [`BSR_WSEQ_W-1:0] s_werr_seq,
    input wire s_msn_valid,
    input wire [`BSR_WSEQ_W-1:0] s_wr_next_seq,
    input wire [`BSR_WSEQ_W-1:0] s_wr_done_seq,

    // job ends
    output wire m_jend_valid,
    input wire m_jend_ready,
    output wire [`BSR_SLOT_W-1:0] m_jend_slot,
    output wire [`BSR_QPN_W-1:0] m_jend_qpn,
    output wire m_jend_new,
    output wire m_jend_err,

    // responder translation
    output wire m_mchk_valid,
    input wire m_mchk_ready,
    output wire [`BSR_KEY_W-1:0] m_mchk_key,
    output wire [`BSR_PD_W-1:0] m_mchk_pd,
    output wire [`BSR_ACC_W-1:0] m_mchk_access,
    output wire [`BSR_ADDR_W-1:0] m_mchk_va,
    output wire [`BSR_LEN_W-1:0] m_mchk_len,
    output wire [`BSR_QPN_W-1:0] m_mchk_qpn,
    output wire [`BSR_RRD_TAG_W-1:0] m_mchk_tag,
    input wire s_mres_valid,
    output wire s_mres_ready,
    input wire [`BSR_MCHK_W-1:0] s_mres_status,
    input wire [`BSR_ADDR_W-1:0] s_mres_iova,
    input wire [`BSR_RRD_PAGE_W-1:0] s_mres_page_left,
    input wire [`BSR_RRD_TAG_W-1:0] s_mres_tag,

    // host reads: payload, and ring and atomic
    output wire m_pay_rd_req_valid,
    input wire m_pay_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_pay_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_pay_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_pay_rd_req_tag,
    output wire m_ring_rd_req_valid,
    input wire m_ring_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_ring_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_ring_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_ring_rd_req_tag,
    input wire s_pay_rd_valid,
    input wire s_ring_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire s_rd_last,
    input wire s_rd_err,

    // host writes: ring entries and atomic results
    output wire m_wr_req_valid,
    input wire m_wr_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_wr_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    output wire [`BSR_DATA_W-1:0] m_wr_req_data,
    output wire [`BSR_DMA_TAG_W-1:0] m_wr_req_tag,
    input wire s_ring_wr_err_valid,
    output wire s_ring_wr_err_ready,
    input wire [`BSR_DMA_TAG_W-1:0] s_ring_wr_err_tag,

    // ACK and NAK descriptors, transmit descriptors and payload buffer
    input wire s_ack_valid,
    output wire s_ack_ready,
    input wire [`BSR_TD_W-1:0] s_ack_data,
    output wire m_td_valid,
    input wire m_td_ready,
    output wire [`BSR_TD_W-1:0] m_td_data,
    input wire s_txbuf_rd_valid,
    input wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] s_txbuf_rd_addr,
    output wire [`BSR_DATA_W-1:0] m_txbuf_rd_data,
    input wire s_td_done,

    // QP errors of the response ring
    output wire m_qperr_valid,
    input wire m_qperr_ready,
    output wire [`BSR_QPN_W-1:0] m_qperr_qpn,

    output wire stat_nak_err
);

  localparam SLOT_W = `BSR_SLOT_W;
  localparam PSN_W = `BSR_PSN_W;
  localparam MSN_W = `BSR_MSN_W;
  localparam [`BSR_RRD_KIND_W-1:0] PK_ATOMIC = 2'd1;

  wire pkt_valid;
  wire pkt_room;
  wire [`BSR_RRD_PKT_W-1:0] pkt_index;
  wire [JOB_W-1:0] pkt_job;
  wire [SLOT_W-1:0] pkt_slot;
  wire [`BSR_QPN_W-1:0] pkt_qpn;
  wire [`BSR_RRD_KIND_W-1:0] pkt_kind;
  wire [`BSR_RRD_OPCODE_W-1:0] pkt_opcode;
  wire [PSN_W-1:0] pkt_psn;
  wire [MSN_W-1:0] pkt_msn;
  wire [`BSR_ADDR_W-1:0] pkt_va;
  wire [`BSR_PKTLEN_W-1:0] pkt_len;
  wire [`BSR_KEY_W-1:0] pkt_key;
  wire [`BSR_PD_W-1:0] pkt_pd;
  wire [`BSR_ACC_W-1:0] pkt_access;
  wire pkt_last;
  wire [`BSR_RRD_ATOMIC_W-1:0] pkt_orig;
  wire [`BSR_RRD_RING_IDX_W-1:0] pkt_ring_index;
  wire [`BSR_RRD_OPCODE_W-1:0] pkt_req_opcode;
  wire [`BSR_RRD_ATOMIC_W-1:0] pkt_swap;
  wire [`BSR_RRD_ATOMIC_W-1:0] pkt_cmp;

  wire rw_valid;
  wire rw_ready;
  wire [`BSR_QPN_W-1:0] rw_qpn;
  wire [`BSR_RRD_RING_IDX_W-1:0] rw_index;
  wire [`BSR_RRD_ENTRY_W-1:0] rw_entry;
  wire rw_done_valid;
  wire [JOB_W-1:0] rw_done_job;

  wire dr_valid;
  wire dr_ready;
  wire [JOB_W-1:0] dr_job;
  wire [`BSR_QPN_W-1:0] dr_qpn;
  wire [PSN_W-1:0] dr_psn;
  wire dr_atomic;
  wire [`BSR_RRD_RING_IDX_W-1:0] dr_ring;
  wire dr_res_valid;
  wire [JOB_W-1:0] dr_res_job;
  wire dr_res_match;
  wire [`BSR_RRD_ATOMIC_W-1:0] dr_res_orig;

  wire end_valid;
  wire end_ready;
  wire [JOB_W-1:0] end_job;
  wire end_err;
  wire fail_valid;
  wire [JOB_W-1:0] fail_job;
  wire [NUM_JOBS-1:0] kill_jobs;

  bsr_resp_rd_jobs #(
      .NUM_JOBS(NUM_JOBS),
      .JOB_W(JOB_W)
  ) u_jobs (
      .clk(clk),
      .rst(rst),
      .s_alloc_valid(s_alloc_valid),
      .s_alloc_kind(s_alloc_kind),
      .s_alloc_slot(s_alloc_slot),
      .s_alloc_qpn(s_alloc_qpn),
      .s_alloc_pd(s_alloc_pd),
      .s_alloc_pmtu(s_alloc_pmtu),
      .s_alloc_opcode(s_alloc_opcode),
      .s_alloc_psn(s_alloc_psn),
      .s_alloc_msn(s_alloc_msn),
      .s_alloc_va(s_alloc_va),
      .s_alloc_rkey(s_alloc_rkey),
      .s_alloc_len(s_alloc_len),
      .s_alloc_swap(s_alloc_swap),
      .s_alloc_cmp(s_alloc_cmp),
      .s_alloc_ring_index(s_alloc_ring_index),
      .s_alloc_pred_valid(s_alloc_pred_valid),
      .s_alloc_pred(s_alloc_pred),
      .s_alloc_fence_wait(s_alloc_fence_wait),
      .s_alloc_wait_seq(s_alloc_wait_seq),
      .m_free_index(m_free_index),
      .m_free_count(m_free_count),
      .s_leave_valid(s_leave_valid),
      .s_leave_kill(s_leave_kill),
      .s_werr_valid(s_werr_valid),
      .s_werr_slot(s_werr_slot),
      .s_werr_seq(s_werr_seq),
      .s_leave_slot(s_alloc_slot),
      .s_msn_valid(s_msn_valid),
      .s_msn_slot(s_alloc_slot),
      .s_msn(s_alloc_msn),
      .s_msn_seq(s_alloc_wait_seq),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .m_pkt_valid(pkt_valid),
      .s_pkt_room(pkt_room),
      .m_pkt_job(pkt_job),
      .m_pkt_slot(pkt_slot),
      .m_pkt_qpn(pkt_qpn),
      .m_pkt_kind(pkt_kind),
      .m_pkt_opcode(pkt_opcode),
      .m_pkt_psn(pkt_psn),
      .m_pkt_msn(pkt_msn),
      .m_pkt_va(pkt_va),
      .m_pkt_len(pkt_len),
      .m_pkt_key(pkt_key),
      .m_pkt_pd(pkt_pd),
      .m_pkt_access(pkt_access),
      .m_pkt_last(pkt_last),
      .m_pkt_orig(pkt_orig),
      .m_pkt_ring_index(pkt_ring_index),
      .m_pkt_req_opcode(pkt_req_opcode),
      .m_pkt_swap(pkt_swap),
      .m_pkt_cmp(pkt_cmp),
      .m_rw_valid(rw_valid),
      .m_rw_ready(rw_ready),
      .m_rw_qpn(rw_qpn),
      .m_rw_index(rw_index),
      .m_rw_entry(rw_entry),
      .s_rw_done_valid(rw_done_valid),
      .s_rw_done_job(rw_done_job),
      .m_dr_valid(dr_valid),
      .m_dr_ready(dr_ready),
      .m_dr_job(dr_job),
      .m_dr_qpn(dr_qpn),
      .m_dr_psn(dr_psn),
      .m_dr_atomic(dr_atomic),
      .m_dr_ring(dr_ring),
      .s_dr_res_valid(dr_res_valid),
      .s_dr_res_job(dr_res_job),
      .s_dr_res_match(dr_res_match),
      .s_dr_res_orig(dr_res_orig),
      .s_end_valid(end_valid),
      .s_end_ready(end_ready),
      .s_end_job(end_job),
      .s_end_err(end_err),
      .s_fail_valid(fail_valid),
      .s_fail_job(fail_job),
      .kill_jobs(kill_jobs),
      .m_jend_valid(m_jend_valid),
      .m_jend_ready(m_jend_ready),
      .m_jend_slot(m_jend_slot),
      .m_jend_qpn(m_jend_qpn),
      .m_jend_new(m_jend_new),
      .m_jend_err(m_jend_err)
  );

  // packet queue, payload reads and output
  wire ax_valid;
  wire ax_ready;
  wire [`BSR_RRD_PKT_W-1:0] ax_packet;
  wire ax_ok;
  wire [`BSR_ADDR_W-1:0] ax_iova;
  wire ax_res_valid;
  wire ax_res_ready;
  wire [`BSR_RRD_PKT_W-1:0] ax_res_packet;
  wire [`BSR_RRD_ATOMIC_W-1:0] ax_res_orig;
  wire ax_res_err;

  bsr_resp_rd_pay #(
      .NUM_JOBS(NUM_JOBS),
      .JOB_W(JOB_W)
  ) u_pay (
      .clk(clk),
      .rst(rst),
      .s_pkt_valid(pkt_valid),
      .s_pkt_room(pkt_room),
      .m_pkt_index(pkt_index),
      .s_pkt_job(pkt_job),
      .s_pkt_slot(pkt_slot),
      .s_pkt_qpn(pkt_qpn),
      .s_pkt_kind(pkt_kind),
      .s_pkt_opcode(pkt_opcode),
      .s_pkt_psn(pkt_psn),
      .s_pkt_msn(pkt_msn),
      .s_pkt_va(pkt_va),
      .s_pkt_len(pkt_len),
      .s_pkt_key(pkt_key),
      .s_pkt_pd(pkt_pd),
      .s_pkt_access(pkt_access),
      .s_pkt_last(pkt_last),
      .s_pkt_orig(pkt_orig),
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
      .s_mres_tag(s_mres_tag),
      .m_ax_valid(ax_valid),
      .m_ax_ready(ax_ready),
      .m_ax_packet(ax_packet),
      .m_ax_ok(ax_ok),
      .m_ax_iova(ax_iova),
      .s_ax_res_valid(ax_res_valid),
      .s_ax_res_ready(ax_res_ready),
      .s_ax_res_packet(ax_res_packet),
      .s_ax_res_orig(ax_res_orig),
      .s_ax_res_err(ax_res_err),
      .m_rd_req_valid(m_pay_rd_req_valid),
      .m_rd_req_ready(m_pay_rd_req_ready),
      .m_rd_req_addr(m_pay_rd_req_addr),
      .m_rd_req_len(m_pay_rd_req_len),
      .m_rd_req_tag(m_pay_rd_req_tag),
      .s_rd_valid(s_pay_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .s_txbuf_rd_valid(s_txbuf_rd_valid),
      .s_txbuf_rd_addr(s_txbuf_rd_addr),
      .m_txbuf_rd_data(m_txbuf_rd_data),
      .s_ack_valid(s_ack_valid),
      .s_ack_ready(s_ack_ready),
      .s_ack_data(s_ack_data),
      .m_td_valid(m_td_valid),
      .m_td_ready(m_td_ready),
      .m_td_data(m_td_data),
      .s_td_done(s_td_done),
      .m_end_valid(end_valid),
      .m_end_ready(end_ready),
      .m_end_job(end_job),
      .m_end_err(end_err),
      .m_fail_valid(fail_valid),
      .m_fail_job(fail_job),
      .kill_jobs(kill_jobs),
      .stat_nak_err(stat_nak_err)
  );

  // atomic unit and response ring
  bsr_resp_rd_atomic #(
      .NUM_JOBS(NUM_JOBS),
      .JOB_W(JOB_W)
  ) u_atomic (
      .clk(clk),
      .rst(rst),
      .cfg_resp_base(cfg_resp_base),
      .s_rw_valid(rw_valid),
      .s_rw_ready(rw_ready),
      .s_rw_qpn(rw_qpn),
      .s_rw_index(rw_index),
      .s_rw_entry(rw_entry),
      .m_rw_done_valid(rw_done_valid),
      .m_rw_done_job(rw_done_job),
      .s_dr_valid(dr_valid),
      .s_dr_ready(dr_ready),
      .s_dr_job(dr_job),
      .s_dr_qpn(dr_qpn),
      .s_dr_psn(dr_psn),
      .s_dr_atomic(dr_atomic),
      .s_dr_ring(dr_ring),
      .m_dr_res_valid(dr_res_valid),
      .m_dr_res_job(dr_res_job),
      .m_dr_res_match(dr_res_match),
      .m_dr_res_orig(dr_res_orig),
      .s_ai_valid(pkt_valid && pkt_kind == PK_ATOMIC),
      .s_ai_packet(pkt_index),
      .s_ai_job(pkt_job),
      .s_ai_qpn(pkt_qpn),
      .s_ai_index(pkt_ring_index),
      .s_ai_psn(pkt_psn),
      .s_ai_opcode(pkt_req_opcode),
      .s_ai_swap(pkt_swap),
      .s_ai_cmp(pkt_cmp),
      .s_ax_valid(ax_valid),
      .s_ax_ready(ax_ready),
      .s_ax_packet(ax_packet),
      .s_ax_ok(ax_ok),
      .s_ax_iova(ax_iova),
      .m_ax_res_valid(ax_res_valid),
      .m_ax_res_ready(ax_res_ready),
      .m_ax_res_packet(ax_res_packet),
      .m_ax_res_orig(ax_res_orig),
      .m_ax_res_err(ax_res_err),
      .m_rd_req_valid(m_ring_rd_req_valid),
      .m_rd_req_ready(m_ring_rd_req_ready),
      .m_rd_req_addr(m_ring_rd_req_addr),
      .m_rd_req_len(m_ring_rd_req_len),
      .m_rd_req_tag(m_ring_rd_req_tag),
      .s_rd_valid(s_ring_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(m_wr_req_addr),
      .m_wr_req_len(m_wr_req_len),
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_tag(m_wr_req_tag),
      .s_wr_next_seq(s_wr_next_seq),
      .s_wr_done_seq(s_wr_done_seq),
      .s_wr_err_valid(s_ring_wr_err_valid),
      .s_wr_err_ready(s_ring_wr_err_ready),
      .s_wr_err_tag(s_ring_wr_err_tag),
      .m_qperr_valid(m_qperr_valid),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(m_qperr_qpn)
  );

endmodule
