// Requester transmit

`include "bsr_defs.vh"

module bsr_req_tx #(
    parameter NUM_SESS = 16
) (
    input wire clk,
    input wire rst,

    // items from the context cache
    input  wire                 s_txreq_valid,
    output wire                 s_txreq_ready,
    input  wire [`BSR_CI_W-1:0] s_txreq_data,

    // slice fill and writeback
    input  wire                   s_fill_valid,
    output wire                   s_fill_ready,
    input  wire [`BSR_SLOT_W-1:0] s_fill_slot,
    input  wire [ `BSR_CTX_W-1:0] s_fill_data,
    input  wire                   s_wb_valid,
    output wire                   s_wb_ready,
    input  wire [`BSR_SLOT_W-1:0] s_wb_slot,
    output wire [          255:0] s_wb_data,

    output wire                   m_pin_valid,
    input  wire                   m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // SQ flush ranges
    output wire                 m_range_valid,
    input  wire                 m_range_ready,
    output wire [`BSR_FR_W-1:0] m_range_data,

    // session end toward the scheduler
    output wire                   m_sess_valid,
    input  wire                   m_sess_ready,
    output wire [ `BSR_QPN_W-1:0] m_sess_qpn,
    output wire [            1:0] m_sess_status,
    output wire [`BSR_TICK_W-1:0] m_sess_resume,
    output wire                   m_sess_paced,

    // rate query to congestion control at the end of each burst
    input  wire                   cfg_pace_en,
    output wire                   m_rate_valid,
    input  wire                   m_rate_ready,
    output wire [`BSR_SLOT_W-1:0] m_rate_slot,
    output wire [           23:0] m_rate_bytes,
    input  wire                   s_rate_limit_valid,
    input  wire                   s_rate_limited,
    input  wire                   s_rate_valid,
    input  wire [           15:0] s_rate_wait,
    input  wire [`BSR_TICK_W-1:0] s_rate_resume,

    // append and record credits
    output wire                 m_ap_valid,
    input  wire                 m_ap_ready,
    output wire [`BSR_AP_W-1:0] m_ap_data,
    input  wire                 s_rec_free_valid,

    input wire [15:0] cfg_rec_cap,

    // WQE fetch, read client 1
    output wire                     m_wqe_rd_req_valid,
    input  wire                     m_wqe_rd_req_ready,
    output wire [  `BSR_ADDR_W-1:0] m_wqe_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_wqe_rd_req_len,
    output wire [              7:0] m_wqe_rd_req_tag,

    // payload, read client 2
    output wire                     m_pay_rd_req_valid,
    input  wire                     m_pay_rd_req_ready,
    output wire [  `BSR_ADDR_W-1:0] m_pay_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_pay_rd_req_len,
    output wire [              7:0] m_pay_rd_req_tag,

    // shared read data, valid per client
    input wire                   s_wqe_rd_valid,
    input wire                   s_pay_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [            7:0] s_rd_tag,
    input wire                   s_rd_last,
    input wire                   s_rd_err,

    // local key check, transmit port
    output wire                   m_mchk_valid,
    input  wire                   m_mchk_ready,
    output wire [ `BSR_KEY_W-1:0] m_mchk_key,
    output wire [  `BSR_PD_W-1:0] m_mchk_pd,
    output wire [ `BSR_ACC_W-1:0] m_mchk_access,
    output wire [`BSR_ADDR_W-1:0] m_mchk_va,
    output wire [ `BSR_LEN_W-1:0] m_mchk_len,
    output wire [ `BSR_QPN_W-1:0] m_mchk_qpn,
    output wire [            7:0] m_mchk_tag,
    input  wire                   s_mres_valid,
    output wire                   s_mres_ready,
    input  wire [`BSR_MCHK_W-1:0] s_mres_status,
    input  wire [`BSR_ADDR_W-1:0] s_mres_iova,
    input  wire [           21:0] s_mres_page_left,
    input  wire [ `BSR_QPN_W-1:0] s_mres_qpn,
    input  wire [            7:0] s_mres_tag,

    // payload read failures toward requester completion
    output wire                   m_txerr_valid,
    input  wire                   m_txerr_ready,
    output wire [`BSR_SLOT_W-1:0] m_txerr_slot,
    output wire [ `BSR_QPN_W-1:0] m_txerr_qpn,
    output wire [ `BSR_PSN_W-1:0] m_txerr_psn,

    // descriptors and payload toward encapsulation
    output wire                                  m_td_valid,
    input  wire                                  m_td_ready,
    output wire [                 `BSR_TD_W-1:0] m_td_data,
    input  wire                                  s_td_done,
    input  wire                                  s_txbuf_rd_valid,
    input  wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] s_txbuf_rd_addr,
    output wire [               `BSR_DATA_W-1:0] s_txbuf_rd_data,

    output wire stat_tx_req
);

  localparam SESS_W = $clog2(NUM_SESS);
  localparam PKT_W = 566;
  localparam AP_SEQ_W = 10;
  localparam PF_W = 245;

  // item pipeline to sessions
  wire create_valid;
  wire [SESS_W-1:0] create_index;
  wire [`BSR_QPN_W-1:0] create_qpn;
  wire [`BSR_SLOT_W-1:0] create_slot;
  wire [2:0] create_pmtu;
  wire [`BSR_PD_W-1:0] create_pd;
  wire [`BSR_ADDR_W-1:0] create_sq_base;
  wire [4:0] create_sq_log;
  wire [33:0] create_quantum;
  wire [`BSR_IDX_W-1:0] create_prod;
  wire [`BSR_IDX_W-1:0] create_tx;
  wire [`BSR_IDX_W-1:0] create_new;
  wire [`BSR_PSN_W-1:0] create_psn;
  wire [`BSR_SSN_W-1:0] create_ssn;
  wire [`BSR_LEN_W-1:0] create_offset;
  wire [`BSR_SSN_W-1:0] create_retired;
  wire [`BSR_PSN_W-1:0] create_una;
  wire [7:0] create_gen;
  wire [4:0] create_max_ord;
  wire [4:0] create_ord_started;
  wire [4:0] create_ord_done;
  wire create_resend;
  wire fwd_prod_valid;
  wire fwd_credit_valid;
  wire fwd_pos_valid;
  wire fwd_stop_valid;
  wire [SESS_W-1:0] fwd_index;
  wire [`BSR_IDX_W-1:0] fwd_prod;
  wire [`BSR_SSN_W-1:0] fwd_retired;
  wire [`BSR_PSN_W-1:0] fwd_una;
  wire [`BSR_IDX_W-1:0] fwd_tx;
  wire [`BSR_PSN_W-1:0] fwd_psn;
  wire [`BSR_SSN_W-1:0] fwd_ssn;
  wire [`BSR_LEN_W-1:0] fwd_offset;
  wire [7:0] fwd_gen;
  wire [4:0] fwd_ord_done;
  wire fwd_resend;
  wire release_valid;
  wire [SESS_W-1:0] release_index;

  wire [SESS_W-1:0] snap_index;
  wire [`BSR_QPN_W-1:0] snap_qpn;
  wire [`BSR_IDX_W-1:0] snap_prod;
  wire [`BSR_IDX_W-1:0] snap_tx;
  wire [`BSR_IDX_W-1:0] snap_new;
  wire [`BSR_PSN_W-1:0] snap_psn;
  wire [`BSR_SSN_W-1:0] snap_ssn;
  wire [`BSR_LEN_W-1:0] snap_offset;
  wire [7:0] snap_gen;
  wire snap_sent;
  wire snap_credit_seen;
  wire [4:0] snap_ord_started;
  wire snap_fence;
  wire snap_resend;

  wire end_valid;
  wire end_ready;
  wire [SESS_W-1:0] end_index;
  wire [2:0] end_reason;

  wire gen_wr_en;
  wire [`BSR_SLOT_W-1:0] gen_wr_slot;
  wire [7:0] gen_wr_data;
  wire gen_wr_stop;

  wire prefetch_valid;
  wire prefetch_ready;
  wire [PF_W-1:0] prefetch_data;

  wire item_pin_valid;
  wire item_pin_ready;
  wire [`BSR_SLOT_W-1:0] item_pin_slot;
  wire pay_pin_valid;
  wire fail_valid;
  wire fail_ready;
  wire [`BSR_SLOT_W-1:0] fail_slot;
  wire pay_pin_ready;
  wire [`BSR_SLOT_W-1:0] pay_pin_slot;

  // fetch to sessions
  wire [NUM_SESS-1:0] fetch_want;
  wire [NUM_SESS*`BSR_IDX_W-1:0] fetch_tx;
  wire [NUM_SESS*`BSR_IDX_W-1:0] fetch_prod;
  wire [NUM_SESS*`BSR_ADDR_W-1:0] fetch_sq_base;
  wire [NUM_SESS*5-1:0] fetch_sq_log;
  wire [NUM_SESS*3-1:0] fetch_room;
  wire [NUM_SESS-1:0] fetch_kill;
  wire fetch_start_valid;
  wire [SESS_W-1:0] fetch_start_index;
  wire fetch_done_valid;
  wire [SESS_W-1:0] fetch_done_index;
  wire [2:0] fetch_done_count;
  wire fetch_done_err;
  wire wqe_wr_even;
  wire wqe_wr_odd;
  wire [SESS_W:0] wqe_wr_row;
  wire [511:0] wqe_wr_data_even;
  wire [511:0] wqe_wr_data_odd;

  wire pkt_valid;
  wire pkt_ready;
  wire [PKT_W-1:0] pkt_data;

  // pacing hook between the sessions, the payload stage and the scheduler
  wire sess_pkt_valid;
  wire sess_pkt_ready;
  wire item_sess_valid;
  wire item_sess_ready;
  wire [`BSR_QPN_W-1:0] item_sess_qpn;
  wire [1:0] item_sess_status;
  wire item_sess_decline;
  wire item_end_valid;
  wire item_end_ready;
  wire pace_sess_valid;
  wire pace_sess_ready;
  wire [`BSR_QPN_W-1:0] pace_sess_qpn;
  wire [1:0] pace_sess_status;
  wire [`BSR_TICK_W-1:0] pace_sess_resume;
  wire pace_sess_paced;
  wire pay_pin_held_valid;
  wire pay_pin_held_ready;

  bsr_cc_pace #(
      .PKT_W(PKT_W)
  ) u_pace (
      .clk(clk),
      .rst(rst),
      .cfg_pace_en(cfg_pace_en),
      .s_pkt_valid(sess_pkt_valid),
      .s_pkt_ready(sess_pkt_ready),
      .s_pkt_data(pkt_data),
      .m_pkt_valid(pkt_valid),
      .m_pkt_ready(pkt_ready),
      .end_valid(release_valid),
      .end_qpn(snap_qpn),
      .end_sent(snap_sent),
      .s_pin_valid(pay_pin_valid),
      .s_pin_ready(pay_pin_ready),
      .s_pin_slot(pay_pin_slot),
      .m_pin_valid(pay_pin_held_valid),
      .m_pin_ready(pay_pin_held_ready),
      .s_sess_valid(item_end_valid),
      .s_sess_ready(item_end_ready),
      .s_sess_qpn(item_sess_qpn),
      .s_sess_status(item_sess_status),
      .m_sess_valid(pace_sess_valid),
      .m_sess_ready(pace_sess_ready),
      .m_sess_qpn(pace_sess_qpn),
      .m_sess_status(pace_sess_status),
      .m_sess_resume(pace_sess_resume),
      .m_sess_paced(pace_sess_paced),
      .m_rate_valid(m_rate_valid),
      .m_rate_ready(m_rate_ready),
      .m_rate_slot(m_rate_slot),
      .m_rate_bytes(m_rate_bytes),
      .s_rate_limit_valid(s_rate_limit_valid),
      .s_rate_limited(s_rate_limited),
      .s_rate_valid(s_rate_valid),
      .s_rate_wait(s_rate_wait),
      .s_rate_resume(s_rate_resume)
  );

  // A declined GRANT had no session, so its end passes the pacing hook and
  // joins the hook's ends at the scheduler port. An offered decline is held
  // until it is taken.
  reg  decline_shown_reg;
  wire decline_valid = item_sess_valid && item_sess_decline;
  wire show_decline = decline_shown_reg || (decline_valid && !pace_sess_valid);

  assign item_end_valid = item_sess_valid && !item_sess_decline;
  assign item_sess_ready = decline_valid ? (show_decline && m_sess_ready) : item_end_ready;
  assign pace_sess_ready = !show_decline && m_sess_ready;

  assign m_sess_valid = show_decline || pace_sess_valid;
  assign m_sess_qpn = show_decline ? item_sess_qpn : pace_sess_qpn;
  assign m_sess_status = show_decline ? item_sess_status : pace_sess_status;
  assign m_sess_resume = show_decline ? {`BSR_TICK_W{1'b0}} : pace_sess_resume;
  assign m_sess_paced = !show_decline && pace_sess_paced;

  always @(posedge clk) begin
    if (rst) begin
      decline_shown_reg <= 1'b0;
    end else begin
      decline_shown_reg <= show_decline && !m_sess_ready;
    end
  end

  bsr_req_tx_items #(
      .NUM_SESS(NUM_SESS),
      .SESS_W(SESS_W),
      .PF_W(PF_W)
  ) u_items (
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
      .rec_free(s_rec_free_valid),
      .s_fail_valid(fail_valid),
      .s_fail_ready(fail_ready),
      .s_fail_slot(fail_slot),
      .s_end_valid(end_valid),
      .s_end_ready(end_ready),
      .s_end_index(end_index),
      .s_end_reason(end_reason),
      .snap_index(snap_index),
      .snap_qpn(snap_qpn),
      .snap_prod(snap_prod),
      .snap_tx(snap_tx),
      .snap_new(snap_new),
      .snap_psn(snap_psn),
      .snap_ssn(snap_ssn),
      .snap_offset(snap_offset),
      .snap_gen(snap_gen),
      .snap_sent(snap_sent),
      .snap_credit_seen(snap_credit_seen),
      .snap_ord_started(snap_ord_started),
      .snap_fence(snap_fence),
      .snap_resend(snap_resend),
      .create_valid(create_valid),
      .create_index(create_index),
      .create_qpn(create_qpn),
      .create_slot(create_slot),
      .create_pmtu(create_pmtu),
      .create_pd(create_pd),
      .create_sq_base(create_sq_base),
      .create_sq_log(create_sq_log),
      .create_quantum(create_quantum),
      .create_prod(create_prod),
      .create_tx(create_tx),
      .create_new(create_new),
      .create_psn(create_psn),
      .create_ssn(create_ssn),
      .create_offset(create_offset),
      .create_retired(create_retired),
      .create_una(create_una),
      .create_gen(create_gen),
      .create_max_ord(create_max_ord),
      .create_ord_started(create_ord_started),
      .create_ord_done(create_ord_done),
      .create_resend(create_resend),
      .fwd_prod_valid(fwd_prod_valid),
      .fwd_credit_valid(fwd_credit_valid),
      .fwd_pos_valid(fwd_pos_valid),
      .fwd_stop_valid(fwd_stop_valid),
      .fwd_index(fwd_index),
      .fwd_prod(fwd_prod),
      .fwd_retired(fwd_retired),
      .fwd_una(fwd_una),
      .fwd_tx(fwd_tx),
      .fwd_psn(fwd_psn),
      .fwd_ssn(fwd_ssn),
      .fwd_offset(fwd_offset),
      .fwd_gen(fwd_gen),
      .fwd_ord_done(fwd_ord_done),
      .fwd_resend(fwd_resend),
      .release_valid(release_valid),
      .release_index(release_index),
      .gen_wr_en(gen_wr_en),
      .gen_wr_slot(gen_wr_slot),
      .gen_wr_data(gen_wr_data),
      .gen_wr_stop(gen_wr_stop),
      .m_prefetch_valid(prefetch_valid),
      .m_prefetch_ready(prefetch_ready),
      .m_prefetch_data(prefetch_data),
      .m_sess_valid(item_sess_valid),
      .m_sess_ready(item_sess_ready),
      .m_sess_qpn(item_sess_qpn),
      .m_sess_status(item_sess_status),
      .m_sess_decline(item_sess_decline),
      .m_pin_valid(item_pin_valid),
      .m_pin_ready(item_pin_ready),
      .m_pin_slot(item_pin_slot),
      .m_range_valid(m_range_valid),
      .m_range_ready(m_range_ready),
      .m_range_data(m_range_data)
  );

  bsr_req_tx_sess #(
      .NUM_SESS(NUM_SESS),
      .SESS_W(SESS_W),
      .PKT_W(PKT_W),
      .AP_SEQ_W(AP_SEQ_W)
  ) u_sess (
      .clk(clk),
      .rst(rst),
      .cfg_rec_cap(cfg_rec_cap),
      .rec_free(s_rec_free_valid),
      .create_valid(create_valid),
      .create_index(create_index),
      .create_qpn(create_qpn),
      .create_slot(create_slot),
      .create_pmtu(create_pmtu),
      .create_pd(create_pd),
      .create_sq_base(create_sq_base),
      .create_sq_log(create_sq_log),
      .create_quantum(create_quantum),
      .create_prod(create_prod),
      .create_tx(create_tx),
      .create_new(create_new),
      .create_psn(create_psn),
      .create_ssn(create_ssn),
      .create_offset(create_offset),
      .create_retired(create_retired),
      .create_una(create_una),
      .create_gen(create_gen),
      .create_max_ord(create_max_ord),
      .create_ord_started(create_ord_started),
      .create_ord_done(create_ord_done),
      .create_resend(create_resend),
      .fwd_prod_valid(fwd_prod_valid),
      .fwd_credit_valid(fwd_credit_valid),
      .fwd_pos_valid(fwd_pos_valid),
      .fwd_stop_valid(fwd_stop_valid),
      .fwd_index(fwd_index),
      .fwd_prod(fwd_prod),
      .fwd_retired(fwd_retired),
      .fwd_una(fwd_una),
      .fwd_tx(fwd_tx),
      .fwd_psn(fwd_psn),
      .fwd_ssn(fwd_ssn),
      .fwd_offset(fwd_offset),
      .fwd_gen(fwd_gen),
      .fwd_ord_done(fwd_ord_done),
      .fwd_resend(fwd_resend),
      .release_valid(release_valid),
      .release_index(release_index),
      .snap_index(snap_index),
      .snap_qpn(snap_qpn),
      .snap_prod(snap_prod),
      .snap_tx(snap_tx),
      .snap_new(snap_new),
      .snap_psn(snap_psn),
      .snap_ssn(snap_ssn),
      .snap_offset(snap_offset),
      .snap_gen(snap_gen),
      .snap_sent(snap_sent),
      .snap_credit_seen(snap_credit_seen),
      .snap_ord_started(snap_ord_started),
      .snap_fence(snap_fence),
      .snap_resend(snap_resend),
      .m_end_valid(end_valid),
      .m_end_ready(end_ready),
      .m_end_index(end_index),
      .m_end_reason(end_reason),
      .fetch_want(fetch_want),
      .fetch_tx(fetch_tx),
      .fetch_prod(fetch_prod),
      .fetch_sq_base(fetch_sq_base),
      .fetch_sq_log(fetch_sq_log),
      .fetch_room(fetch_room),
      .fetch_kill(fetch_kill),
      .fetch_start_valid(fetch_start_valid),
      .fetch_start_index(fetch_start_index),
      .fetch_done_valid(fetch_done_valid),
      .fetch_done_index(fetch_done_index),
      .fetch_done_count(fetch_done_count),
      .fetch_done_err(fetch_done_err),
      .wqe_wr_even(wqe_wr_even),
      .wqe_wr_odd(wqe_wr_odd),
      .wqe_wr_row(wqe_wr_row),
      .wqe_wr_data_even(wqe_wr_data_even),
      .wqe_wr_data_odd(wqe_wr_data_odd),
      .m_ap_valid(m_ap_valid),
      .m_ap_ready(m_ap_ready),
      .m_ap_data(m_ap_data),
      .m_pkt_valid(sess_pkt_valid),
      .m_pkt_ready(sess_pkt_ready),
      .m_pkt_data(pkt_data)
  );

  bsr_req_tx_fetch #(
      .NUM_SESS(NUM_SESS),
      .SESS_W  (SESS_W)
  ) u_fetch (
      .clk(clk),
      .rst(rst),
      .want(fetch_want),
      .sess_tx(fetch_tx),
      .sess_prod(fetch_prod),
      .sess_sq_base(fetch_sq_base),
      .sess_sq_log(fetch_sq_log),
      .sess_room(fetch_room),
      .kill(fetch_kill),
      .start_valid(fetch_start_valid),
      .start_index(fetch_start_index),
      .done_valid(fetch_done_valid),
      .done_index(fetch_done_index),
      .done_count(fetch_done_count),
      .done_err(fetch_done_err),
      .wqe_wr_even(wqe_wr_even),
      .wqe_wr_odd(wqe_wr_odd),
      .wqe_wr_row(wqe_wr_row),
      .wqe_wr_data_even(wqe_wr_data_even),
      .wqe_wr_data_odd(wqe_wr_data_odd),
      .m_rd_req_valid(m_wqe_rd_req_valid),
      .m_rd_req_ready(m_wqe_rd_req_ready),
      .m_rd_req_addr(m_wqe_rd_req_addr),
      .m_rd_req_len(m_wqe_rd_req_len),
      .m_rd_req_tag(m_wqe_rd_req_tag),
      .s_rd_valid(s_wqe_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err)
  );

  bsr_req_tx_pay #(
      .PKT_W(PKT_W),
      .AP_SEQ_W(AP_SEQ_W),
      .PF_W(PF_W)
  ) u_pay (
      .clk(clk),
      .rst(rst),
      .s_pkt_valid(pkt_valid),
      .s_pkt_ready(pkt_ready),
      .s_pkt_data(pkt_data),
      .s_prefetch_valid(prefetch_valid),
      .s_prefetch_ready(prefetch_ready),
      .s_prefetch_data(prefetch_data),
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
      .gen_wr_en(gen_wr_en),
      .gen_wr_slot(gen_wr_slot),
      .gen_wr_data(gen_wr_data),
      .gen_wr_stop(gen_wr_stop),
      .ap_accepted(m_ap_valid && m_ap_ready),
      .m_td_valid(m_td_valid),
      .m_td_ready(m_td_ready),
      .m_td_data(m_td_data),
      .m_txerr_valid(m_txerr_valid),
      .m_txerr_ready(m_txerr_ready),
      .m_txerr_slot(m_txerr_slot),
      .m_txerr_qpn(m_txerr_qpn),
      .m_txerr_psn(m_txerr_psn),
      .m_fail_valid(fail_valid),
      .m_fail_ready(fail_ready),
      .m_fail_slot(fail_slot),
      .s_td_done(s_td_done),
      .s_txbuf_rd_valid(s_txbuf_rd_valid),
      .s_txbuf_rd_addr(s_txbuf_rd_addr),
      .s_txbuf_rd_data(s_txbuf_rd_data),
      .m_pin_valid(pay_pin_valid),
      .m_pin_ready(pay_pin_ready),
      .m_pin_slot(pay_pin_slot),
      .stat_tx_req(stat_tx_req)
  );

  // merge pin releases, held pins first, keeping a refused offer stable
  wire pin_in_ready;
  reg  pin_keep_item_reg;
  wire pin_take_pay = pay_pin_held_valid && !pin_keep_item_reg;
  wire pin_offer = pay_pin_held_valid || item_pin_valid;

  assign pay_pin_held_ready = pin_in_ready && pin_take_pay;
  assign item_pin_ready = pin_in_ready && !pin_take_pay;

  always @(posedge clk) begin
    if (rst) begin
      pin_keep_item_reg <= 1'b0;
    end else begin
      pin_keep_item_reg <= pin_offer && !pin_in_ready && !pin_take_pay;
    end
  end

  bsr_skid #(
      .WIDTH(`BSR_SLOT_W)
  ) u_pin_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(pin_offer),
      .s_ready(pin_in_ready),
      .s_data(pin_take_pay ? pay_pin_slot : item_pin_slot),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(m_pin_slot)
  );

endmodule
