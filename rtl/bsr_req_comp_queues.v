// Requester completion output queues

`include "bsr_defs.vh"

module bsr_req_comp_queues #(
    parameter NUM_SLOTS = `BSR_NUM_SLOTS,
    parameter NUM_REC = `BSR_NUM_REC,
    parameter SIDE_DEPTH = 8,
    parameter EV_DEPTH = 8,
    parameter WALK_W = 64
) (
    input wire clk,
    input wire rst,

    input wire op_valid,
    input wire [`BSR_SLOT_W-1:0] op_slot,
    input wire [`BSR_QPN_W-1:0] op_qpn,
    input wire [`BSR_CI_W-1:0] op_payload,
    input wire [`BSR_AP_W-1:0] rec_word,
    input wire [`BSR_RC_SLICE_W-1:0] slice_new,

    input wire walk_in_valid,
    output wire walk_in_ready,
    input wire [WALK_W-1:0] walk_in_data,
    output wire walk_valid,
    input wire walk_take,
    output wire [WALK_W-1:0] walk_data,
    output wire [$clog2(SIDE_DEPTH+1)-1:0] walk_count,

    input wire pin_push,
    output wire pin_in_ready,
    output wire [$clog2(SIDE_DEPTH+1)-1:0] pin_count,
    input wire rel_push,
    output wire rel_in_ready,
    output wire [$clog2(SIDE_DEPTH+1)-1:0] rel_count,
    input wire tmr_push,
    output wire tmr_in_ready,
    output wire [$clog2(SIDE_DEPTH+1)-1:0] tmr_count,
    input wire [`BSR_RC_TMR_KIND_W-1:0] tmr_action,

    input wire free_en,
    output wire free_in_ready,
    input wire [$clog2(NUM_REC)-1:0] free_rec,
    output wire free_valid,
    input wire free_pop,
    output wire [$clog2(NUM_REC)-1:0] free_data,

    input wire adv_valid,
    input wire cqe_valid,
    input wire [`BSR_RC_STATUS_W-1:0] status,
    input wire post_valid,
    input wire rewind_post,
    input wire credit_post,
    input wire [$clog2(NUM_REC)-1:0] rewind_rec,
    input wire [`BSR_SSN_W-1:0] credit_ssn,
    input wire [`BSR_RC_ORD_W-1:0] credit_ord,
    input wire qperr_valid,
    input wire flush_valid,
    input wire flush_from_msn,
    output wire [$clog2(EV_DEPTH+1)-1:0] ev_count,
    input wire [`BSR_SLOT_W-1:0] slice_slot,
    output wire feedback_slice_busy,
    output wire feedback_stage_busy,
    output wire [$clog2(NUM_SLOTS+1)-1:0] feedback_count,

    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    output wire m_rel_valid,
    input wire m_rel_ready,
    output wire [`BSR_HANDLE_W-1:0] m_rel_handle,

    output wire m_cr_valid,
    input wire m_cr_ready,
    output wire [`BSR_CR_W-1:0] m_cr_data,

    output wire m_local_valid,
    input wire m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data,
    input wire m_local_commit,

    output wire m_tmr_valid,
    input wire m_tmr_ready,
    output wire [`BSR_RC_TMR_KIND_W-1:0] m_tmr_kind,
    output wire [`BSR_QPN_W-1:0] m_tmr_qpn,
    output wire [`BSR_RC_TMR_CODE_W-1:0] m_tmr_code,
    output wire [`BSR_RC_TMR_GEN_W-1:0] m_tmr_gen,

    output wire m_flush_valid,
    input wire m_flush_ready,
    output wire [`BSR_QPN_W-1:0] m_flush_qpn,
    output wire [`BSR_IDX_W-1:0] m_flush_sq_idx,

    output wire m_qperr_valid,
    input wire m_qperr_ready,
    output wire [`BSR_QPN_W-1:0] m_qperr_qpn
);

  localparam REC_AW = $clog2(NUM_REC);
  localparam TMR_W = `BSR_RC_TMR_KIND_W + `BSR_QPN_W + `BSR_RC_TMR_CODE_W + `BSR_RC_TMR_GEN_W;
  localparam ADV_BODY_W = 64;
  localparam POST_BODY_W = 244;

  wire [`BSR_RC_TMR_KIND_W-1:0] tmr_kind;
  wire [`BSR_RC_TMR_CODE_W-1:0] tmr_code;
  wire [`BSR_RC_TMR_GEN_W-1:0] tmr_gen;
  wire [`BSR_LI_W-1:0] adv_item;
  wire [`BSR_CR_W-1:0] cqe_data;
  wire [`BSR_LI_W-1:0] post_item;
  wire [`BSR_IDX_W-1:0] flush_sq_idx;
  wire [$clog2(NUM_REC+1)-1:0] free_count;

  // post stage words, from registers only
  bsr_req_comp_post #(
      .REC_AW(REC_AW)
  ) u_post (
      .op_qpn(op_qpn),
      .syndrome(op_payload[`BSR_PH_SYN]),
      .rec_word(rec_word),
      .slice_new(slice_new),
      .status(status),
      .rewind_post(rewind_post),
      .credit_post(credit_post),
      .rewind_rec(rewind_rec),
      .credit_ssn(credit_ssn),
      .credit_ord(credit_ord),
      .tmr_action(tmr_action),
      .flush_from_msn(flush_from_msn),
      .adv_item(adv_item),
      .post_item(post_item),
      .cqe_data(cqe_data),
      .tmr_kind(tmr_kind),
      .tmr_code(tmr_code),
      .tmr_gen(tmr_gen),
      .flush_sq_idx(flush_sq_idx)
  );

  wire [`BSR_LI_BODY_W-1:0] adv_body = adv_item[`BSR_LI_BODY];
  wire pin_keep;
  wire op_pin_valid;
  wire op_pin_ready;
  wire [`BSR_SLOT_W-1:0] op_pin_slot;
  wire [`BSR_LI_BODY_W-1:0] post_body = post_item[`BSR_LI_BODY];

  // walk steps come back to the pipeline ahead of new ops
  bsr_fifo #(
      .WIDTH(WALK_W),
      .DEPTH(SIDE_DEPTH)
  ) u_walk_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(walk_in_valid),
      .s_ready(walk_in_ready),
      .s_data(walk_in_data),
      .m_valid(walk_valid),
      .m_ready(walk_take),
      .m_data(walk_data),
      .count(walk_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W),
      .DEPTH(SIDE_DEPTH)
  ) u_pin_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(op_valid && pin_push && !pin_keep),
      .s_ready(pin_in_ready),
      .s_data(op_slot),
      .m_valid(op_pin_valid),
      .m_ready(op_pin_ready),
      .m_data(op_pin_slot),
      .count(pin_count)
  );

  // Pins of ops and pins that the feedback kept share the port. The choice is
  // held while a pin waits, so that the port keeps its data stable.
  wire return_pin_valid;
  wire return_pin_ready;
  wire [`BSR_SLOT_W-1:0] return_pin_slot;
  reg pin_lock_reg;
  reg pin_sel_reg;
  wire pin_sel = pin_lock_reg ? pin_sel_reg : return_pin_valid;

  assign m_pin_valid = pin_sel ? return_pin_valid : op_pin_valid;
  assign m_pin_slot = pin_sel ? return_pin_slot : op_pin_slot;
  assign op_pin_ready = !pin_sel && m_pin_ready;
  assign return_pin_ready = pin_sel && m_pin_ready;

  always @(posedge clk) begin
    if (rst) begin
      pin_lock_reg <= 1'b0;
      pin_sel_reg  <= 1'b0;
    end else begin
      pin_lock_reg <= m_pin_valid && !m_pin_ready;
      pin_sel_reg  <= pin_sel;
    end
  end

  bsr_fifo #(
      .WIDTH(`BSR_HANDLE_W),
      .DEPTH(SIDE_DEPTH)
  ) u_rel_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(op_valid && rel_push),
      .s_ready(rel_in_ready),
      .s_data(op_payload[`BSR_ND_HANDLE]),
      .m_valid(m_rel_valid),
      .m_ready(m_rel_ready),
      .m_data(m_rel_handle),
      .count(rel_count)
  );

  bsr_fifo #(
      .WIDTH(TMR_W),
      .DEPTH(SIDE_DEPTH)
  ) u_tmr_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(op_valid && tmr_push),
      .s_ready(tmr_in_ready),
      .s_data({tmr_gen, tmr_code, op_qpn, tmr_kind}),
      .m_valid(m_tmr_valid),
      .m_ready(m_tmr_ready),
      .m_data({m_tmr_gen, m_tmr_code, m_tmr_qpn, m_tmr_kind}),
      .count(tmr_count)
  );

  // Free records are handed out again after the never-used ones run out,
  // and four share a RAM word.
  wire free_list_valid;
  wire free_list_ready;
  wire [REC_AW-1:0] free_list_data;

  bsr_fifo_packed #(
      .WIDTH(REC_AW),
      .DEPTH(NUM_REC),
      .PACK (4)
  ) u_free_fifo (
      .clk(clk),
      .rst(rst),
      .s_valid(op_valid && free_en),
      .s_ready(free_in_ready),
      .s_data(free_rec),
      .m_valid(free_list_valid),
      .m_ready(free_list_ready),
      .m_data(free_list_data),
      .count(free_count)
  );

  // Hand free records out from a skid buffer, because the pop of an append
  // is decided late in the cycle and the RAM read enable follows the ready of
  // the list in the same cycle.
  bsr_skid #(
      .WIDTH(REC_AW)
  ) u_free_skid (
      .clk(clk),
      .rst(rst),
      .s_valid(free_list_valid),
      .s_ready(free_list_ready),
      .s_data(free_list_data),
      .m_valid(free_valid),
      .m_ready(free_pop),
      .m_data(free_data)
  );

  // REWIND, CREDIT and ADVANCE items merge per slot, so that no op waits
  // for their room. The bodies of ADVANCE and REWIND items end at bit 63 and
  // bit 243, and only those bits are kept.
  wire order_fresh;
  wire order_wait;
  wire [`BSR_SLOT_W-1:0] order_slot;

  bsr_req_comp_feedback #(
      .NUM_SLOTS (NUM_SLOTS),
      .ADV_BODY_W(ADV_BODY_W),
      .REW_BODY_W(POST_BODY_W)
  ) u_feedback (
      .clk(clk),
      .rst(rst),
      .s_valid(op_valid),
      .s_slot(op_slot),
      .s_qpn(op_qpn),
      .s_adv_valid(adv_valid),
      .s_adv_body(adv_body[ADV_BODY_W-1:0]),
      .s_rew_valid(post_valid && rewind_post),
      .s_rew_body(post_body[POST_BODY_W-1:0]),
      .s_credit_valid(post_valid && credit_post && !rewind_post),
      .s_credit_ssn(post_body[`BSR_LB_CREDIT_SSN]),
      .s_credit_psn(post_body[`BSR_LB_CREDIT_PSN]),
      .s_credit_ord(post_body[`BSR_LB_CREDIT_ORD]),
      .s_pin_offer(pin_push),
      .s_pin_keep(pin_keep),
      .order_slot(order_slot),
      .order_fresh(order_fresh),
      .order_wait(order_wait),
      .slice_slot(slice_slot),
      .slice_busy(feedback_slice_busy),
      .stage_busy(feedback_stage_busy),
      .pending_count(feedback_count),
      .m_local_valid(m_local_valid),
      .m_local_ready(m_local_ready),
      .m_local_data(m_local_data),
      .m_local_commit(m_local_commit),
      .m_pin_valid(return_pin_valid),
      .m_pin_ready(return_pin_ready),
      .m_pin_slot(return_pin_slot)
  );

  bsr_req_comp_out #(
      .DEPTH(EV_DEPTH)
  ) u_out (
      .clk(clk),
      .rst(rst),
      .s_ev_valid(op_valid && (cqe_valid || qperr_valid || flush_valid)),
      .s_ev_slot(op_slot),
      .s_ev_qpn(op_qpn),
      .s_ev_order(adv_valid || (post_valid && rewind_post)),
      .s_ev_cqe_valid(cqe_valid),
      .s_ev_cqe(cqe_valid ? cqe_data : {`BSR_CR_W{1'b0}}),
      .s_ev_qperr_valid(qperr_valid),
      .s_ev_flush_valid(flush_valid),
      .s_ev_flush_sq_idx(flush_sq_idx),
      .ev_count(ev_count),
      .order_slot(order_slot),
      .order_fresh(order_fresh),
      .order_wait(order_wait),
      .m_cr_valid(m_cr_valid),
      .m_cr_ready(m_cr_ready),
      .m_cr_data(m_cr_data),
      .m_flush_valid(m_flush_valid),
      .m_flush_ready(m_flush_ready),
      .m_flush_qpn(m_flush_qpn),
      .m_flush_sq_idx(m_flush_sq_idx),
      .m_qperr_valid(m_qperr_valid),
      .m_qperr_ready(m_qperr_ready),
      .m_qperr_qpn(m_qperr_qpn)
  );

  // Records, slices and items are wide words of which only a few fields are
  // used here, and the free list holds every record.
  wire unused_ok = &{
    1'b0,
    op_payload,
    rec_word,
    free_count,
    adv_item[`BSR_LI_KIND],
    adv_item[`BSR_LI_QPN],
    post_item[`BSR_LI_QPN],
    post_item[`BSR_LI_KIND],
    adv_body[`BSR_LI_BODY_W-1:ADV_BODY_W],
    post_body[`BSR_LI_BODY_W-1:POST_BODY_W],
    1'b0
  };

endmodule
