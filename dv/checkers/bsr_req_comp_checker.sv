// Requester completion checker

module bsr_req_comp_checker #(
    parameter int NUM_REC = 8192,
    parameter int CR_W = 221,
    parameter int LI_W = 148
) (
    input logic clk,
    input logic rst,

    input logic s_txerr_valid,
    input logic s_txerr_ready,
    input logic [`BSR_SLOT_W-1:0] s_txerr_slot,
    input logic [`BSR_QPN_W-1:0] s_txerr_qpn,
    input logic [`BSR_PSN_W-1:0] s_txerr_psn,
    input logic s_fill_valid,
    input logic s_fill_ready,
    input logic s_wb_valid,
    input logic s_wb_ready,
    input logic s_ap_valid,
    input logic s_ap_ready,
    input logic s_comp_valid,
    input logic s_comp_ready,

    input logic m_pin_valid,
    input logic m_pin_ready,
    input logic [9:0] m_pin_slot,
    input logic m_rel_valid,
    input logic m_rel_ready,
    input logic [8:0] m_rel_handle,
    input logic m_cr_valid,
    input logic m_cr_ready,
    input logic [CR_W-1:0] m_cr_data,
    input logic m_local_valid,
    input logic m_local_ready,
    input logic [LI_W-1:0] m_local_data,
    input logic m_tmr_valid,
    input logic m_tmr_ready,
    input logic [30:0] m_tmr_data,
    input logic m_flush_valid,
    input logic m_flush_ready,
    input logic [31:0] m_flush_data,
    input logic m_qperr_valid,
    input logic m_qperr_ready,
    input logic [15:0] m_qperr_qpn,

    input logic s2_go,
    input logic walk_push,
    input logic walk_in_ready,
    input logic pin_push,
    input logic pin_in_ready,
    input logic rel_push,
    input logic rel_in_ready,
    input logic tmr_push,
    input logic tmr_in_ready,
    input logic free_en,
    input logic free_in_ready,
    input logic ev_push,
    input logic [3:0] ev_count,
    input logic can_alloc,
    input logic [$clog2(NUM_REC)+1-1:0] fresh,
    input logic stale,
    input logic bypass,
    input logic rec_free_pulse,

    input logic find_add,
    input logic find_full,
    input logic post_find_pend,
    input logic post_walking,
    input logic resp_exec,
    input logic resp_unknown,

    input logic order_push,
    input logic order_ready,
    input logic flight_push,
    input logic flight_ready,
    input logic return_push,
    input logic return_ready
);

  // output streams
  bsr_stream_checker #(.WIDTH(`BSR_SLOT_W + `BSR_QPN_W + `BSR_PSN_W)) u_txerr (
      .clk(clk),
      .rst(rst),
      .valid(s_txerr_valid),
      .ready(s_txerr_ready),
      .data({s_txerr_psn, s_txerr_qpn, s_txerr_slot})
  );

  bsr_stream_checker #(.WIDTH(10)) u_pin (
      .clk(clk),
      .rst(rst),
      .valid(m_pin_valid),
      .ready(m_pin_ready),
      .data(m_pin_slot)
  );

  bsr_stream_checker #(.WIDTH(9)) u_rel (
      .clk(clk),
      .rst(rst),
      .valid(m_rel_valid),
      .ready(m_rel_ready),
      .data(m_rel_handle)
  );

  bsr_stream_checker #(.WIDTH(CR_W)) u_cr (
      .clk(clk),
      .rst(rst),
      .valid(m_cr_valid),
      .ready(m_cr_ready),
      .data(m_cr_data)
  );

  bsr_stream_checker #(.WIDTH(31)) u_tmr (
      .clk(clk),
      .rst(rst),
      .valid(m_tmr_valid),
      .ready(m_tmr_ready),
      .data(m_tmr_data)
  );

  bsr_stream_checker #(.WIDTH(32)) u_flush (
      .clk(clk),
      .rst(rst),
      .valid(m_flush_valid),
      .ready(m_flush_ready),
      .data(m_flush_data)
  );

  bsr_stream_checker #(.WIDTH(16)) u_qperr (
      .clk(clk),
      .rst(rst),
      .valid(m_qperr_valid),
      .ready(m_qperr_ready),
      .data(m_qperr_qpn)
  );

  bsr_stream_checker #(.WIDTH(LI_W)) u_local (
      .clk(clk),
      .rst(rst),
      .valid(m_local_valid),
      .ready(m_local_ready),
      .data(m_local_data)
  );

  // quiet from the second reset edge on
  a_reset_quiet :
  assert property (@(posedge clk) rst ##1 rst |-> !(m_pin_valid || m_rel_valid ||
      m_cr_valid || m_local_valid || m_tmr_valid || m_flush_valid || m_qperr_valid ||
      s_ap_ready || s_comp_ready || s_fill_ready || s_wb_ready || rec_free_pulse));

  // fill and writeback answer only what is asked
  a_fill_ready :
  assert property (@(posedge clk) disable iff (rst) s_fill_ready |-> s_fill_valid);

  a_wb_ready :
  assert property (@(posedge clk) disable iff (rst) s_wb_ready |-> s_wb_valid);

  a_one_input :
  assert property (@(posedge clk) disable iff (rst) !(s_ap_ready && s_comp_ready));

  // admission leaves room in every queue the execute stage writes
  a_walk_room :
  assert property (@(posedge clk) disable iff (rst) s2_go && walk_push |-> walk_in_ready);

  a_pin_room :
  assert property (@(posedge clk) disable iff (rst) s2_go && pin_push |-> pin_in_ready);

  a_rel_room :
  assert property (@(posedge clk) disable iff (rst) s2_go && rel_push |-> rel_in_ready);

  a_tmr_room :
  assert property (@(posedge clk) disable iff (rst) s2_go && tmr_push |-> tmr_in_ready);

  a_free_room :
  assert property (@(posedge clk) disable iff (rst) s2_go && free_en |-> free_in_ready);

  a_event_room :
  assert property (@(posedge clk) disable iff (rst) ev_push |-> ev_count < 11);

  // record pool
  a_append_has_record :
  assert property (@(posedge clk) disable iff (rst) s_ap_ready |-> can_alloc);

  a_fresh_range :
  assert property (@(posedge clk) disable iff (rst) fresh <= NUM_REC);

  a_free_pulse :
  assert property (@(posedge clk) disable iff (rst) s2_go && free_en |=> rec_free_pulse);

  // a stale head read comes only from the op just ahead in the same slot
  a_stale_bypass :
  assert property (@(posedge clk) disable iff (rst) stale |-> bypass);

  // every search has room in the table and a walk that ends it
  a_find_room :
  assert property (@(posedge clk) disable iff (rst) find_add |-> !find_full);

  a_find_walking :
  assert property (@(posedge clk) disable iff (rst) post_find_pend |-> post_walking);

  // no response reaches the execute stage before its Read or Atomic is known
  a_resp_known :
  assert property (@(posedge clk) disable iff (rst) resp_exec |-> !resp_unknown);

  // feedback queues without backpressure are pushed only with room
  a_order_room :
  assert property (@(posedge clk) disable iff (rst) order_push |-> order_ready);

  a_flight_room :
  assert property (@(posedge clk) disable iff (rst) flight_push |-> flight_ready);

  a_return_room :
  assert property (@(posedge clk) disable iff (rst) return_push |-> return_ready);

endmodule

bind bsr_req_comp bsr_req_comp_checker #(
    .NUM_REC(NUM_REC)
) u_bsr_req_comp_checker (
    .clk(clk),
    .rst(rst),
    .s_txerr_valid(s_txerr_valid),
    .s_txerr_ready(s_txerr_ready),
    .s_txerr_slot(s_txerr_slot),
    .s_txerr_qpn(s_txerr_qpn),
    .s_txerr_psn(s_txerr_psn),
    .s_fill_valid(s_fill_valid),
    .s_fill_ready(s_fill_ready),
    .s_wb_valid(s_wb_valid),
    .s_wb_ready(s_wb_ready),
    .s_ap_valid(s_ap_valid),
    .s_ap_ready(s_ap_ready),
    .s_comp_valid(s_comp_valid),
    .s_comp_ready(s_comp_ready),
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
    .m_tmr_valid(m_tmr_valid),
    .m_tmr_ready(m_tmr_ready),
    .m_tmr_data({m_tmr_gen, m_tmr_code, m_tmr_qpn, m_tmr_kind}),
    .m_flush_valid(m_flush_valid),
    .m_flush_ready(m_flush_ready),
    .m_flush_data({m_flush_sq_idx, m_flush_qpn}),
    .m_qperr_valid(m_qperr_valid),
    .m_qperr_ready(m_qperr_ready),
    .m_qperr_qpn(m_qperr_qpn),
    .s2_go(s3_go),
    .walk_push(walk_push),
    .walk_in_ready(walk_in_ready),
    .pin_push(pin_push),
    .pin_in_ready(pin_in_ready),
    .rel_push(rel_push),
    .rel_in_ready(rel_in_ready),
    .tmr_push(tmr_push),
    .tmr_in_ready(tmr_in_ready),
    .free_en(free_en),
    .free_in_ready(free_in_ready),
    .ev_push(s3_go && (adv_valid || cqe_valid || post_valid || qperr_valid || flush_valid)),
    .ev_count(ev_count),
    .can_alloc(can_alloc),
    .fresh(fresh_reg),
    .stale(s2_stale),
    .bypass(s2_bypass),
    .rec_free_pulse(m_rec_free_valid),
    .find_add(find_post && !find_post_hit),
    .find_full(find_full),
    .post_find_pend(s3_go && s3_slice_reg[`BSR_RC_FIND_PEND_LSB]),
    .post_walking(s3_slice_reg[`BSR_RC_WALKING_LSB]),
    .resp_exec(s2_valid_reg && u_pipe.u_exec.is_resp),
    .resp_unknown(u_pipe.u_exec.rd_unknown),
    .order_push(u_queues.u_feedback.u_order.s_valid),
    .order_ready(u_queues.u_feedback.u_order.s_ready),
    .flight_push(u_queues.u_feedback.u_flight.s_valid),
    .flight_ready(u_queues.u_feedback.u_flight.s_ready),
    .return_push(u_queues.u_feedback.u_return.s_valid),
    .return_ready(u_queues.u_feedback.u_return.s_ready)
);

// Read and atomic placement checker

module bsr_req_comp_place_checker (
    input logic clk,
    input logic rst,

    input logic m_mchk_valid,
    input logic m_mchk_ready,
    input logic [`BSR_ADDR_W+`BSR_LEN_W+`BSR_KEY_W-1:0] m_mchk_data,
    input logic s_mres_valid,
    input logic s_mres_ready,
    input logic m_wr_req_valid,
    input logic m_wr_req_ready,
    input logic [`BSR_ADDR_W+`BSR_PKTLEN_W+`BSR_BUF_AW+1-1:0] m_wr_req_data,
    input logic m_ev_valid,
    input logic m_ev_ready,
    input logic [`BSR_CI_W-1:0] m_ev_data,

    input logic s_job_valid,
    input logic job_in_ready,
    input logic done_push,
    input logic done_in_ready,
    input logic s_wr_err_valid,
    input logic s_wr_err_ready,
    input logic err_hold
);

  bsr_stream_checker #(.WIDTH(`BSR_ADDR_W + `BSR_LEN_W + `BSR_KEY_W)) u_mchk (
      .clk(clk),
      .rst(rst),
      .valid(m_mchk_valid),
      .ready(m_mchk_ready),
      .data(m_mchk_data)
  );

  bsr_stream_checker #(.WIDTH(`BSR_ADDR_W + `BSR_PKTLEN_W + `BSR_BUF_AW + 1)) u_write (
      .clk(clk),
      .rst(rst),
      .valid(m_wr_req_valid),
      .ready(m_wr_req_ready),
      .data(m_wr_req_data)
  );

  bsr_stream_checker #(.WIDTH(`BSR_CI_W)) u_event (
      .clk(clk),
      .rst(rst),
      .valid(m_ev_valid),
      .ready(m_ev_ready),
      .data(m_ev_data)
  );

  // one check and one write at a time, and room for every job and entry
  a_one_request :
  assert property (@(posedge clk) disable iff (rst) !(m_mchk_valid && m_wr_req_valid));

  a_result_asked :
  assert property (@(posedge clk) disable iff (rst) s_mres_valid && s_mres_ready |-> !m_mchk_valid);

  a_job_room :
  assert property (@(posedge clk) disable iff (rst) s_job_valid |-> job_in_ready);

  a_done_room :
  assert property (@(posedge clk) disable iff (rst) done_push |-> done_in_ready);

  a_error_held :
  assert property (@(posedge clk) disable iff (rst) s_wr_err_valid && s_wr_err_ready |=> err_hold);

endmodule

bind bsr_req_comp_place bsr_req_comp_place_checker u_bsr_req_comp_place_checker (
    .clk(clk),
    .rst(rst),
    .m_mchk_valid(m_mchk_valid),
    .m_mchk_ready(m_mchk_ready),
    .m_mchk_data({m_mchk_key, m_mchk_len, m_mchk_va}),
    .s_mres_valid(s_mres_valid),
    .s_mres_ready(s_mres_ready),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_data({m_wr_req_release, m_wr_req_ring, m_wr_req_len, m_wr_req_addr}),
    .m_ev_valid(m_ev_valid),
    .m_ev_ready(m_ev_ready),
    .m_ev_data(m_ev_data),
    .s_job_valid(s_job_valid),
    .job_in_ready(unused_job_ready),
    .done_push(done_push),
    .done_in_ready(unused_done_ready),
    .s_wr_err_valid(s_wr_err_valid),
    .s_wr_err_ready(s_wr_err_ready),
    .err_hold(err_hold_reg)
);

// Record link writes

module bsr_req_comp_link_checker #(
    parameter int REC_AW = 13
) (
    input logic clk,
    input logic rst,

    input logic link_write,
    input logic [REC_AW-1:0] link_addr,
    input logic s2_append,
    input logic [`BSR_RC_SLICE_W-1:0] s2_slice,
    input logic s3_valid,
    input logic s3_free_en,
    input logic [REC_AW-1:0] s3_free_rec
);

  logic link_write_reg;
  logic [REC_AW-1:0] link_addr_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      link_write_reg <= 1'b0;
    end else begin
      link_write_reg <= link_write;
    end
    link_addr_reg <= link_addr;
  end

  // Compare the read stage link write of an append with the list that its
  // execute stage sees, after the op just ahead of it.
  wire list_open = s2_slice[`BSR_RC_NONEMPTY_LSB] && !s2_slice[`BSR_RC_FLUSHED_LSB];
  wire [REC_AW-1:0] tail = s2_slice[`BSR_RC_TAIL_LSB+:REC_AW];

  a_link_to_tail :
  assert property (@(posedge clk) disable iff (rst)
      s2_append && list_open |-> link_write_reg && (link_addr_reg == tail));

  a_link_only_to_freed :
  assert property (@(posedge clk) disable iff (rst)
      s2_append && link_write_reg && !list_open |->
      !s2_slice[`BSR_RC_NONEMPTY_LSB] && s3_valid && s3_free_en && (s3_free_rec == link_addr_reg));

endmodule

bind bsr_req_comp_pipe bsr_req_comp_link_checker #(
    .REC_AW(REC_AW)
) u_bsr_req_comp_link_checker (
    .clk(clk),
    .rst(rst),
    .link_write(s1_valid_reg && s1_link_en),
    .link_addr(s1_link_addr),
    .s2_append(s2_valid_reg && (s2_kind_reg == OP_APPEND)),
    .s2_slice(s2_slice),
    .s3_valid(s3_valid_reg),
    .s3_free_en(s3_free_en_reg),
    .s3_free_rec(s3_free_rec_reg)
);
