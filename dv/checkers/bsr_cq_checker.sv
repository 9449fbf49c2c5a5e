// Completion engine checkers

`include "bsr_defs.vh"

module bsr_cq_checker (
    input logic clk,
    input logic rst,
    input logic s_tw_ready,
    input logic s_db_ready,
    input logic [2:0] s_cr_ready,
    input logic s_event_ready,
    input logic s_qperr_ready,
    input logic m_qperr_valid,
    input logic m_qperr_ready,
    input logic [`BSR_QPN_W-1:0] m_qperr_qpn,
    input logic s_wr_err_ready,
    input logic m_wr_req_valid,
    input logic m_wr_req_ready,
    input logic [`BSR_ADDR_W-1:0] m_wr_req_addr,
    input logic [`BSR_PKTLEN_W-1:0] m_wr_req_len,
    input logic [`BSR_DATA_W-1:0] m_wr_req_data,
    input logic [7:0] m_wr_req_tag,
    input logic stat_cqe,
    input logic stat_eqe,
    input logic stat_msix
);

  localparam int KEEP_W = `BSR_KEEP_W;

  // nothing moves during reset
  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_tw_ready && !s_db_ready && s_cr_ready == 3'b000 &&
      !s_event_ready && !s_qperr_ready && !m_qperr_valid && !s_wr_err_ready &&
      !m_wr_req_valid);

  // writes hold until taken, fit one beat and are aligned to their size
  a_wr_held :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid && !m_wr_req_ready |=>
      m_wr_req_valid && $stable(
      {m_wr_req_addr, m_wr_req_len, m_wr_req_data, m_wr_req_tag}
  ));

  a_wr_sizes :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |->
      (m_wr_req_len >= `BSR_CQE_BYTES && m_wr_req_len % `BSR_CQE_BYTES == 0 &&
       m_wr_req_addr[4:0] == 5'd0) ||
      (m_wr_req_len == `BSR_EQE_BYTES && m_wr_req_addr[3:0] == 4'd0) ||
      (m_wr_req_len == 13'd4 && m_wr_req_addr[1:0] == 2'd0));

  a_wr_one_beat :
  assert property (@(posedge clk) disable iff (rst) m_wr_req_valid |->
      int'(m_wr_req_addr % KEEP_W) + int'(m_wr_req_len) <= KEEP_W);

  a_qperr_held :
  assert property (@(posedge clk) disable iff (rst) m_qperr_valid && !m_qperr_ready |=>
      m_qperr_valid && $stable(
      m_qperr_qpn
  ));

  // one statistics pulse per EQE or MSI-X write
  a_stat_one :
  assert property (@(posedge clk) disable iff (rst) $onehot0({stat_eqe, stat_msix}));

  a_stat_follows_write :
  assert property (@(posedge clk) disable iff (rst) (stat_eqe || stat_msix) |-> $past(
      m_wr_req_valid && m_wr_req_ready
  ));

endmodule

module bsr_cq_ring_checker (
    input logic clk,
    input logic rst,
    input logic p1_valid_reg,
    input logic p2_valid_reg,
    input logic p3_valid_reg,
    input logic [3:0] cqe_count,
    input logic [2:0] event_count,
    input logic cqe_push_ready,
    input logic event_ready,
    input logic event_1
);

  // items in flight always have room in both output queues
  a_cqe_room :
  assert property (@(posedge clk) disable iff (rst) p3_valid_reg |-> cqe_push_ready);

  a_event_room :
  assert property (@(posedge clk) disable iff (rst) event_1 |-> event_ready);

  a_in_flight :
  assert property (@(posedge clk) disable iff (rst)
      int'(cqe_count) + int'(p1_valid_reg) + int'(p2_valid_reg) + int'(p3_valid_reg) <= 8);

endmodule

module bsr_cq_eq_checker (
    input logic clk,
    input logic rst,
    input logic s_fire_valid,
    input logic s_fire_ready,
    input logic s_irq_valid,
    input logic s_irq_ready,
    input logic [1:0] irq_state_reg,
    input logic m_msix_valid
);

  // events and interrupts started by a write always find room
  a_fire_room :
  assert property (@(posedge clk) disable iff (rst) s_fire_valid |-> s_fire_ready);

  a_irq_room :
  assert property (@(posedge clk) disable iff (rst) s_irq_valid |-> s_irq_ready);

  a_msix_from_send :
  assert property (@(posedge clk) disable iff (rst) m_msix_valid |-> irq_state_reg == 2'd3);

endmodule

bind bsr_cq bsr_cq_checker u_bsr_cq_checker (
    .clk(clk),
    .rst(rst),
    .s_tw_ready(s_tw_ready),
    .s_db_ready(s_db_ready),
    .s_cr_ready(s_cr_ready),
    .s_event_ready(s_event_ready),
    .s_qperr_ready(s_qperr_ready),
    .m_qperr_valid(m_qperr_valid),
    .m_qperr_ready(m_qperr_ready),
    .m_qperr_qpn(m_qperr_qpn),
    .s_wr_err_ready(s_wr_err_ready),
    .m_wr_req_valid(m_wr_req_valid),
    .m_wr_req_ready(m_wr_req_ready),
    .m_wr_req_addr(m_wr_req_addr),
    .m_wr_req_len(m_wr_req_len),
    .m_wr_req_data(m_wr_req_data),
    .m_wr_req_tag(m_wr_req_tag),
    .stat_cqe(stat_cqe),
    .stat_eqe(stat_eqe),
    .stat_msix(stat_msix)
);

bind bsr_cq_ring bsr_cq_ring_checker u_bsr_cq_ring_checker (
    .clk(clk),
    .rst(rst),
    .p1_valid_reg(p1_valid_reg),
    .p2_valid_reg(p2_valid_reg),
    .p3_valid_reg(p3_valid_reg),
    .cqe_count(cqe_count),
    .event_count(event_count),
    .cqe_push_ready(cqe_push_ready),
    .event_ready(event_ready),
    .event_1(event_1)
);

bind bsr_cq_eq bsr_cq_eq_checker u_bsr_cq_eq_checker (
    .clk(clk),
    .rst(rst),
    .s_fire_valid(s_fire_valid),
    .s_fire_ready(s_fire_ready),
    .s_irq_valid(s_irq_valid),
    .s_irq_ready(s_irq_ready),
    .irq_state_reg(irq_state_reg),
    .m_msix_valid(m_msix_valid)
);

module bsr_cq_flush_checker #(
    parameter int RECEIVE = 0
) (
    input logic clk,
    input logic rst,
    input logic s_range_ready,
    input logic m_rd_req_valid,
    input logic m_rd_req_ready,
    input logic [`BSR_ADDR_W-1:0] m_rd_req_addr,
    input logic [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    input logic m_cr_valid,
    input logic m_cr_ready,
    input logic [`BSR_CR_W-1:0] m_cr_data,
    input logic m_event_valid,
    input logic buf_push,
    input logic buf_ready
);

  // SQ WQEs are 64 bytes, receive WQEs 32
  localparam int WQE_MASK = RECEIVE ? 31 : 63;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst |-> !s_range_ready && !m_rd_req_valid && !m_cr_valid &&
      !m_event_valid);

  // reads hold until taken, cover whole WQEs and stay inside one 4 KB page
  a_rd_held :
  assert property (@(posedge clk) disable iff (rst) m_rd_req_valid && !m_rd_req_ready |=>
      m_rd_req_valid && $stable(
      {m_rd_req_addr, m_rd_req_len}
  ));

  a_rd_shape :
  assert property (@(posedge clk) disable iff (rst) m_rd_req_valid |->
      (m_rd_req_addr[5:0] & 6'(WQE_MASK)) == 6'd0 && (m_rd_req_len[5:0] & 6'(WQE_MASK)) == 6'd0 &&
      m_rd_req_len != 0 &&
      m_rd_req_len <= 13'd512 && int'(m_rd_req_addr[11:0]) + int'(m_rd_req_len) <= 4096);

  // a read is sized to the free entries of the record buffer
  a_buf_room :
  assert property (@(posedge clk) disable iff (rst) buf_push |-> buf_ready);

  // every request is a flush completion and holds until taken
  a_cr_held :
  assert property (@(posedge clk) disable iff (rst) m_cr_valid && !m_cr_ready |=>
      m_cr_valid && $stable(
      m_cr_data
  ));

  a_cr_flush :
  assert property (@(posedge clk) disable iff (rst) m_cr_valid |->
      m_cr_data[`BSR_CR_STATUS] == `BSR_ST_WR_FLUSH_ERR && !m_cr_data[`BSR_CR_WAIT_EN]);

  // receive flush CQEs are receive completions, and only the receive engine raises an event
  a_cr_receive :
  assert property (@(posedge clk) disable iff (rst) m_cr_valid && RECEIVE |->
      m_cr_data[`BSR_CR_OPCODE] == `BSR_CQE_OP_RECV && m_cr_data[`BSR_CR_BYTE_LEN] == 32'd0);

  a_event_receive_only :
  assert property (@(posedge clk) disable iff (rst) !RECEIVE |-> !m_event_valid);

endmodule

bind bsr_cq_flush bsr_cq_flush_checker #(
    .RECEIVE(RECEIVE)
) u_bsr_cq_flush_checker (
    .clk(clk),
    .rst(rst),
    .s_range_ready(s_range_ready),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_addr(m_rd_req_addr),
    .m_rd_req_len(m_rd_req_len),
    .m_cr_valid(m_cr_valid),
    .m_cr_ready(m_cr_ready),
    .m_cr_data(m_cr_data),
    .m_event_valid(m_event_valid),
    .buf_push(buf_push),
    .buf_ready(buf_in_ready)
);
