// Response output queues

`include "bsr_defs.vh"

module bsr_resp_rd_out #(
    parameter OUT_DEPTH = 4,
    parameter IN_FLIGHT = 3
) (
    input wire clk,
    input wire rst,

    // event of the execute stage
    input wire [`BSR_SLOT_W-1:0] slot,
    input wire [`BSR_QPN_W-1:0] qpn,
    input wire td_push,
    input wire [7:0] td_syn,
    input wire td_pin_rel,
    input wire [`BSR_PSN_W-1:0] td_psn,
    input wire [`BSR_MSN_W-1:0] td_msn,
    input wire pin_push,
    input wire qperr_push,
    output wire room,

    // ACK descriptors
    output wire m_ack_valid,
    input wire m_ack_ready,
    output wire [`BSR_TD_W-1:0] m_ack_data,

    // pin release
    output wire m_pin_valid,
    input wire m_pin_ready,
    output wire [`BSR_SLOT_W-1:0] m_pin_slot,

    // QP errors, this pipeline ahead of the ring writes
    input wire s_ring_qperr_valid,
    output wire s_ring_qperr_ready,
    input wire [`BSR_QPN_W-1:0] s_ring_qperr_qpn,
    output wire m_qperr_valid,
    input wire m_qperr_ready,
    output wire [`BSR_QPN_W-1:0] m_qperr_qpn,

    // statistics
    input  wire pay_nak_err,
    output wire stat_nak_seq,
    output wire stat_rnr,
    output wire stat_nak_err
);

  localparam COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam [7:0] SYN_NAK_SEQ = {`BSR_SYN_NAK, `BSR_NAK_PSN_SEQ};

  wire [COUNT_W-1:0] td_count;
  wire [COUNT_W-1:0] pin_count;
  wire [COUNT_W-1:0] qperr_count;

  assign room = td_count <= OUT_DEPTH - IN_FLIGHT && pin_count <= OUT_DEPTH - IN_FLIGHT &&
      qperr_count <= OUT_DEPTH - IN_FLIGHT;

  // build the ACK descriptor
  wire [`BSR_TD_W-1:0] td_in;

  assign td_in[`BSR_PH_OPCODE] = `BSR_OP_ACK;
  assign td_in[`BSR_PH_PSN] = td_psn;
  assign td_in[`BSR_PH_ACKREQ] = 1'b0;
  assign td_in[`BSR_PH_SE] = 1'b0;
  assign td_in[`BSR_PH_PADCNT] = 2'd0;
  assign td_in[`BSR_PH_BECN] = 1'b0;
  assign td_in[`BSR_PH_QPN] = {`BSR_WIRE_QPN_W{1'b0}};
  assign td_in[`BSR_PH_IMM] = 32'd0;
  assign td_in[`BSR_PH_SYN] = td_syn;
  assign td_in[`BSR_PH_MSN] = td_msn;
  assign td_in[`BSR_PH_VA] = {`BSR_ADDR_W{1'b0}};
  assign td_in[`BSR_PH_RKEY] = {`BSR_KEY_W{1'b0}};
  assign td_in[`BSR_PH_DMALEN] = {`BSR_LEN_W{1'b0}};
  assign td_in[`BSR_PH_SWAP] = 64'd0;
  assign td_in[`BSR_PH_CMP] = 64'd0;
  assign td_in[`BSR_PH_PAYLEN] = {`BSR_PKTLEN_W{1'b0}};
  assign td_in[`BSR_PH_PAYOFF] = 17'd0;
  assign td_in[`BSR_TD_SLOT] = slot;
  assign td_in[`BSR_TD_PIN_REL] = td_pin_rel;

  bsr_fifo #(
      .WIDTH(`BSR_TD_W),
      .DEPTH(OUT_DEPTH)
  ) u_td_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(td_push),
      .s_ready(),
      .s_data(td_in),
      .m_valid(m_ack_valid),
      .m_ready(m_ack_ready),
      .m_data(m_ack_data),
      .count(td_count)
  );

  bsr_fifo #(
      .WIDTH(`BSR_SLOT_W),
      .DEPTH(OUT_DEPTH)
  ) u_pin_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(pin_push),
      .s_ready(),
      .s_data(slot),
      .m_valid(m_pin_valid),
      .m_ready(m_pin_ready),
      .m_data(m_pin_slot),
      .count(pin_count)
  );

  // queue QP errors
  wire pipe_qperr_valid;
  wire [`BSR_QPN_W-1:0] pipe_qperr_qpn;

  bsr_fifo #(
      .WIDTH(`BSR_QPN_W),
      .DEPTH(OUT_DEPTH)
  ) u_qperr_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(qperr_push),
      .s_ready(),
      .s_data(qpn),
      .m_valid(pipe_qperr_valid),
      .m_ready(m_qperr_ready),
      .m_data(pipe_qperr_qpn),
      .count(qperr_count)
  );

  assign m_qperr_valid = pipe_qperr_valid || s_ring_qperr_valid;
  assign m_qperr_qpn = pipe_qperr_valid ? pipe_qperr_qpn : s_ring_qperr_qpn;
  assign s_ring_qperr_ready = m_qperr_ready && !pipe_qperr_valid;

  // count NAKs
  assign stat_nak_seq = td_push && td_syn == SYN_NAK_SEQ;
  assign stat_rnr = td_push && td_syn[7:5] == `BSR_SYN_RNR;
  assign stat_nak_err = td_push && td_syn[7:5] == `BSR_SYN_NAK && td_syn != SYN_NAK_SEQ ||
      pay_nak_err;

endmodule
