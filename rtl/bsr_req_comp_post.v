// Requester completion post stage words

`include "bsr_defs.vh"

module bsr_req_comp_post #(
    parameter REC_AW = 13
) (
    input wire [`BSR_QPN_W-1:0] op_qpn,
    input wire [`BSR_RC_SYN_W-1:0] syndrome,
    input wire [`BSR_AP_W-1:0] rec_word,
    input wire [`BSR_RC_SLICE_W-1:0] slice_new,

    input wire [`BSR_RC_STATUS_W-1:0] status,
    input wire rewind_post,
    input wire credit_post,
    input wire [REC_AW-1:0] rewind_rec,
    input wire [`BSR_SSN_W-1:0] credit_ssn,
    input wire [`BSR_RC_ORD_W-1:0] credit_ord,
    input wire [`BSR_RC_TMR_KIND_W-1:0] tmr_action,
    input wire flush_from_msn,

    output reg [`BSR_LI_W-1:0] adv_item,
    output reg [`BSR_LI_W-1:0] post_item,
    output reg [`BSR_CR_W-1:0] cqe_data,
    output wire [`BSR_RC_TMR_KIND_W-1:0] tmr_kind,
    output wire [`BSR_RC_TMR_CODE_W-1:0] tmr_code,
    output wire [`BSR_RC_TMR_GEN_W-1:0] tmr_gen,
    output wire [`BSR_IDX_W-1:0] flush_sq_idx
);

  localparam PSN_W = `BSR_PSN_W;
  localparam [`BSR_RC_TMR_KIND_W-1:0] TMR_RNR = 2'd2;

  function [`BSR_RC_OPCODE_W-1:0] cqe_opcode;
    input [`BSR_WQE_OP_W-1:0] op;
    begin
      case (op)
        `BSR_WQE_WRITE, `BSR_WQE_WRITE_IMM: cqe_opcode = `BSR_CQE_OP_WRITE;
        `BSR_WQE_READ: cqe_opcode = `BSR_CQE_OP_READ;
        `BSR_WQE_CMP_SWAP: cqe_opcode = `BSR_CQE_OP_CMP_SWAP;
        `BSR_WQE_FETCH_ADD: cqe_opcode = `BSR_CQE_OP_FETCH_ADD;
        default: cqe_opcode = `BSR_CQE_OP_SEND;
      endcase
    end
  endfunction

  // bytes before a PSN inside a message, by path MTU code
  function [31:0] pmtu_offset;
    input [PSN_W-1:0] packets;
    input [`BSR_RC_PMTU_W-1:0] pmtu;
    begin
      case (pmtu)
        `BSR_PMTU_256: pmtu_offset = {packets, 8'd0};
        `BSR_PMTU_512: pmtu_offset = {packets[22:0], 9'd0};
        `BSR_PMTU_1024: pmtu_offset = {packets[21:0], 10'd0};
        `BSR_PMTU_2048: pmtu_offset = {packets[20:0], 11'd0};
        default: pmtu_offset = {packets[19:0], 12'd0};
      endcase
    end
  endfunction

  wire [PSN_W-1:0] n_ack = slice_new[`BSR_RC_ACK_PSN_LSB+:PSN_W];
  wire [`BSR_RC_PMTU_W-1:0] cfg_pmtu = slice_new[`BSR_RC_CF_PMTU_LSB+:`BSR_RC_PMTU_W];
  wire [`BSR_RC_TMR_CODE_W-1:0] cfg_ack_timeout =
      slice_new[`BSR_RC_CF_ACK_TIMEOUT_LSB+:`BSR_RC_TMR_CODE_W];
  wire [`BSR_CQN_W-1:0] cfg_send_cqn = slice_new[`BSR_RC_CF_SEND_CQN_LSB+:`BSR_CQN_W];

  wire [PSN_W-1:0] rec_ssn = rec_word[`BSR_AP_SSN];
  wire [PSN_W-1:0] rec_first = rec_word[`BSR_AP_FIRST_PSN];
  wire [PSN_W-1:0] rec_last = rec_word[`BSR_AP_LAST_PSN];
  wire [`BSR_WQE_OP_W-1:0] rec_op = rec_word[`BSR_AP_OPCODE];
  wire [`BSR_IDX_W-1:0] rec_sq_idx = rec_word[`BSR_AP_SQ_IDX];

  // Records and slices are wide words of which only a few fields are used here.
  wire unused_ok = &{1'b0, syndrome, rec_word, slice_new, 1'b0};

  assign tmr_kind = tmr_action;
  assign tmr_code = (tmr_action == TMR_RNR) ? syndrome[`BSR_RC_TMR_CODE_W-1:0] : cfg_ack_timeout;
  assign tmr_gen = slice_new[`BSR_RC_GEN_LSB+:`BSR_RC_TMR_GEN_W];
  assign flush_sq_idx = flush_from_msn ? slice_new[`BSR_RC_MSN_LSB+:`BSR_IDX_W] : rec_sq_idx + 1'b1;

  always @(*) begin
    // rewind item, with the local fields for the first resent payload read
    post_item = {`BSR_LI_W{1'b0}};
    if (rewind_post) begin
      post_item[`BSR_LI_KIND] = `BSR_LK_REWIND;
      post_item[`BSR_LI_QPN] = op_qpn;
      post_item[`BSR_LI_BODY] = {
        {(`BSR_LI_BODY_W - 244) {1'b0}},
        rec_op,
        rec_word[`BSR_AP_LEN],
        rec_word[`BSR_AP_LKEY],
        rec_word[`BSR_AP_LADDR],
        rec_sq_idx,
        rec_ssn,
        pmtu_offset(n_ack - rec_first, cfg_pmtu),
        n_ack,
        {(16 - REC_AW) {1'b0}},
        rewind_rec
      };
    end else if (credit_post) begin
      post_item[`BSR_LI_KIND] = `BSR_LK_CREDIT;
      post_item[`BSR_LI_QPN]  = op_qpn;
      post_item[`BSR_LI_BODY] = {{(`BSR_LI_BODY_W - 53) {1'b0}}, credit_ord, n_ack, credit_ssn};
    end

    // advance the resend position past a retired WQE
    adv_item = {`BSR_LI_W{1'b0}};
    adv_item[`BSR_LI_KIND] = `BSR_LK_ADVANCE;
    adv_item[`BSR_LI_QPN] = op_qpn;
    adv_item[`BSR_LI_BODY] = {
      {(`BSR_LI_BODY_W - 64) {1'b0}}, rec_sq_idx + 1'b1, rec_last + 1'b1, rec_ssn + 1'b1
    };

    // completion request
    cqe_data = {`BSR_CR_W{1'b0}};
    cqe_data[`BSR_CR_CQN] = cfg_send_cqn;
    cqe_data[`BSR_CR_WR_ID] = rec_word[`BSR_AP_WR_ID];
    cqe_data[`BSR_CR_BYTE_LEN] = rec_word[`BSR_AP_LEN];
    cqe_data[`BSR_CR_QPN] = {{(24 - `BSR_QPN_W) {1'b0}}, op_qpn};
    cqe_data[`BSR_CR_OPCODE] = cqe_opcode(rec_op);
    cqe_data[`BSR_CR_STATUS] = status;
    cqe_data[`BSR_CR_WQE_IDX] = rec_sq_idx;
  end

endmodule
