// CQE pairing checker

`include "bsr_defs.vh"

module bsr_cq_pair_checker (
    input logic clk,
    input logic rst,
    input logic pair_on,
    input logic act_hold,
    input logic act_pair,
    input logic q1_event_reg,
    input logic [`BSR_ADDR_W-1:0] q1_addr_reg,
    input logic hold_push,
    input logic hold_room,
    input logic q2_valid_reg,
    input logic [1:0] q2_kind_reg,
    input logic [`BSR_ADDR_W-1:0] q2_addr_reg,
    input logic [`BSR_ADDR_W-7:0] held_half,
    input logic out_room,
    input logic m_valid,
    input logic m_ready,
    input logic m_pair,
    input logic m_event,
    input logic [`BSR_ADDR_W-1:0] m_addr
);

  // a hold starts only under load, in a first half, without an event
  a_hold_shape :
  assert property (@(posedge clk) disable iff (rst) act_hold |->
      pair_on && !q1_event_reg && !q1_addr_reg[5] && hold_room);

  a_hold_push :
  assert property (@(posedge clk) disable iff (rst) hold_push |-> hold_room);

  // the partner of a held entry is the next entry of its half beat
  a_pair_adjacent :
  assert property (@(posedge clk) disable iff (rst) q2_valid_reg && q2_kind_reg == 2'd1 |->
      q2_addr_reg[5] && q2_addr_reg[`BSR_ADDR_W-1:6] == held_half);

  // the output queue is never overrun
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) q2_valid_reg |-> out_room);

  // a pair starts a half beat and holds until taken
  a_pair_start :
  assert property (@(posedge clk) disable iff (rst) m_valid && m_pair |-> m_addr[5:0] == 6'd0);

  a_out_held :
  assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid && $stable(
      {m_addr, m_pair, m_event}
  ));

endmodule

bind bsr_cq_pair bsr_cq_pair_checker u_bsr_cq_pair_checker (
    .clk(clk),
    .rst(rst),
    .pair_on(pair_on),
    .act_hold(act_hold),
    .act_pair(act_pair),
    .q1_event_reg(q1_event_reg),
    .q1_addr_reg(q1_addr_reg),
    .hold_push(hold_push),
    .hold_room(hold_room),
    .q2_valid_reg(q2_valid_reg),
    .q2_kind_reg(q2_kind_reg),
    .q2_addr_reg(q2_addr_reg),
    .held_half(table_rd[`BSR_ADDR_W-7:0]),
    .out_room(out_room),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_pair(m_pair),
    .m_event(m_event),
    .m_addr(m_addr)
);
