// Memory protection checkers

`include "bsr_defs.vh"

module bsr_mpt_checker (
    input logic clk,
    input logic rst,
    input logic s_tw_valid,
    input logic s_tw_ready,
    input logic [`BSR_TW_W-1:0] s_tw_data,
    input logic [1:0] s_mchk_valid,
    input logic [1:0] s_mchk_ready,
    input logic [1:0] m_mres_valid,
    input logic [1:0] m_mres_ready,
    input logic [2*`BSR_MCHK_W-1:0] m_mres_status,
    input logic [2*`BSR_ADDR_W-1:0] m_mres_iova,
    input logic [43:0] m_mres_page_left,
    input logic [2*`BSR_QPN_W-1:0] m_mres_qpn,
    input logic [15:0] m_mres_tag,
    input logic m_rd_req_valid,
    input logic m_rd_req_ready,
    input logic [`BSR_ADDR_W-1:0] m_rd_req_addr,
    input logic [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    input logic [7:0] m_rd_req_tag,
    input logic s_rd_valid,
    input logic s_rd_last,
    input logic s_keyinv_valid,
    input logic s_keyinv_ready,
    input logic m_keyinv_done,
    input logic [2:0] inv_state_reg
);

  localparam logic [2:0] INV_IDLE = 3'd0;

  // nothing moves during reset
  a_reset_no_check :
  assert property (@(posedge clk) rst |-> s_mchk_ready == 2'b00);

  a_reset_no_result :
  assert property (@(posedge clk) rst |-> m_mres_valid == 2'b00);

  a_reset_no_table_write :
  assert property (@(posedge clk) rst |-> !s_tw_ready);

  a_reset_no_read :
  assert property (@(posedge clk) rst |-> !m_rd_req_valid);

  a_reset_no_invalidation :
  assert property (@(posedge clk) rst |-> !s_keyinv_ready && !m_keyinv_done);

  // results hold until taken
  for (genvar p = 0; p < 2; p++) begin : g_port
    a_result_held :
    assert property (@(posedge clk) disable iff (rst) m_mres_valid[p] && !m_mres_ready[p] |=>
        m_mres_valid[p] && $stable(
        {
          m_mres_status[p*`BSR_MCHK_W+:`BSR_MCHK_W],
          m_mres_iova[p*`BSR_ADDR_W+:`BSR_ADDR_W],
          m_mres_page_left[p*22+:22],
          m_mres_qpn[p*`BSR_QPN_W+:`BSR_QPN_W],
          m_mres_tag[p*8+:8]
        }
    ));

    a_result_status_known :
    assert property (@(posedge clk) disable iff (rst) m_mres_valid[p] |->
        m_mres_status[p*`BSR_MCHK_W+:`BSR_MCHK_W] <= `BSR_MCHK_XLATE);

    // a failed check carries no address
    a_failed_no_address :
    assert property (@(posedge clk) disable iff (rst)
        m_mres_valid[p] && m_mres_status[p*`BSR_MCHK_W+:`BSR_MCHK_W] != `BSR_MCHK_OK |->
        m_mres_iova[p*`BSR_ADDR_W+:`BSR_ADDR_W] == '0 && m_mres_page_left[p*22+:22] == '0);

    a_page_left_range :
    assert property (@(posedge clk) disable iff (rst) m_mres_valid[p] |->
        m_mres_page_left[p*22+:22] <= 22'h20_0000);

    // no check is taken in the cycle of a table write
    a_no_check_in_table_write :
    assert property (@(posedge clk) disable iff (rst) s_tw_valid |-> !s_mchk_ready[p]);
  end

  // page-list reads: one 8-byte entry, held until taken
  a_rd_held :
  assert property (@(posedge clk) disable iff (rst) m_rd_req_valid && !m_rd_req_ready |=>
      m_rd_req_valid && $stable(
      {m_rd_req_addr, m_rd_req_len, m_rd_req_tag}
  ));

  a_rd_one_entry :
  assert property (@(posedge clk) disable iff (rst) m_rd_req_valid |->
      m_rd_req_len == 13'd8 && m_rd_req_addr[2:0] == 3'd0);

  a_rd_single_beat :
  assert property (@(posedge clk) disable iff (rst) s_rd_valid |-> s_rd_last);

  // one invalidation at a time, and done only from the last step
  a_keyinv_one :
  assert property (@(posedge clk) disable iff (rst) s_keyinv_ready |-> inv_state_reg == INV_IDLE);

  a_keyinv_done_pulse :
  assert property (@(posedge clk) disable iff (rst) m_keyinv_done |=> !m_keyinv_done);

  a_keyinv_done_idle :
  assert property (@(posedge clk) disable iff (rst) m_keyinv_done |-> inv_state_reg == INV_IDLE);

endmodule

module bsr_mpt_pool_checker #(
    parameter int SLOTS = 16
) (
    input logic clk,
    input logic rst,
    input logic in_valid,
    input logic [SLOTS-1:0] used_reg,
    input logic [SLOTS-1:0] ready_reg,
    input logic m_fetch_valid,
    input logic [$clog2(SLOTS)-1:0] m_fetch_slot
);

  // every looked-up request finds a free slot
  a_slot_free :
  assert property (@(posedge clk) disable iff (rst) in_valid |-> !(&used_reg));

  // a page-list read belongs to a slot that waits for its page
  a_fetch_waiting :
  assert property (@(posedge clk) disable iff (rst) m_fetch_valid |->
      used_reg[m_fetch_slot] && !ready_reg[m_fetch_slot]);

endmodule

module bsr_mpt_port_checker #(
    parameter int SLOTS = 16
) (
    input logic clk,
    input logic rst,
    input logic s_mchk_valid,
    input logic s_mchk_ready,
    input logic [`BSR_KEY_W-1:0] s_mchk_key,
    input logic [4:0] in_flight
);

  // requests in flight never exceed the result slots
  a_capacity :
  assert property (@(posedge clk) disable iff (rst) in_flight <= SLOTS);

  bsr_stream_checker #(
      .WIDTH(`BSR_KEY_W)
  ) u_request (
      .clk  (clk),
      .rst  (rst),
      .valid(s_mchk_valid),
      .ready(s_mchk_ready),
      .data (s_mchk_key)
  );

endmodule

bind bsr_mpt bsr_mpt_checker u_bsr_mpt_checker (
    .clk(clk),
    .rst(rst),
    .s_tw_valid(s_tw_valid),
    .s_tw_ready(s_tw_ready),
    .s_tw_data(s_tw_data),
    .s_mchk_valid(s_mchk_valid),
    .s_mchk_ready(s_mchk_ready),
    .m_mres_valid(m_mres_valid),
    .m_mres_ready(m_mres_ready),
    .m_mres_status(m_mres_status),
    .m_mres_iova(m_mres_iova),
    .m_mres_page_left(m_mres_page_left),
    .m_mres_qpn(m_mres_qpn),
    .m_mres_tag(m_mres_tag),
    .m_rd_req_valid(m_rd_req_valid),
    .m_rd_req_ready(m_rd_req_ready),
    .m_rd_req_addr(m_rd_req_addr),
    .m_rd_req_len(m_rd_req_len),
    .m_rd_req_tag(m_rd_req_tag),
    .s_rd_valid(s_rd_valid),
    .s_rd_last(s_rd_last),
    .s_keyinv_valid(s_keyinv_valid),
    .s_keyinv_ready(s_keyinv_ready),
    .m_keyinv_done(m_keyinv_done),
    .inv_state_reg(inv_state_reg)
);

bind bsr_mpt_pool bsr_mpt_pool_checker #(
    .SLOTS(SLOTS)
) u_bsr_mpt_pool_checker (
    .clk(clk),
    .rst(rst),
    .in_valid(in_valid),
    .used_reg(used_reg),
    .ready_reg(ready_reg),
    .m_fetch_valid(m_fetch_valid),
    .m_fetch_slot(m_fetch_slot)
);

bind bsr_mpt_port bsr_mpt_port_checker #(
    .SLOTS(SLOTS)
) u_bsr_mpt_port_checker (
    .clk(clk),
    .rst(rst),
    .s_mchk_valid(s_mchk_valid),
    .s_mchk_ready(s_mchk_ready),
    .s_mchk_key(s_mchk_key),
    .in_flight(in_flight)
);
