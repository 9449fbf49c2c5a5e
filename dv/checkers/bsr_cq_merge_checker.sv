// CQE write merge checker

`include "bsr_defs.vh"

module bsr_cq_merge_checker (
    input logic clk,
    input logic rst,
    input logic m_valid,
    input logic m_ready,
    input logic [`BSR_ADDR_W-1:0] m_addr,
    input logic [`BSR_PKTLEN_W-1:0] m_len,
    input logic group_valid_reg,
    input logic group_event_reg,
    input logic absorb,
    input logic leave
);

  localparam int KEEP_W = `BSR_KEEP_W;

  // a merged write is whole entries inside one beat
  a_write_in_beat :
  assert property (@(posedge clk) disable iff (rst) m_valid |->
      m_addr[4:0] == 5'd0 && m_len != 0 && m_len % `BSR_CQE_BYTES == 0 &&
      int'(m_addr % KEEP_W) + int'(m_len) <= KEEP_W);

  // nothing joins a write that raised an event or is leaving
  a_event_closes :
  assert property (@(posedge clk) disable iff (rst) absorb |-> !group_event_reg && !leave);

  // a held write keeps its address and start while it waits
  a_held_start :
  assert property (@(posedge clk) disable iff (rst) group_valid_reg && !m_ready |=>
      group_valid_reg && $stable(
      m_addr
  ));

endmodule

bind bsr_cq_merge bsr_cq_merge_checker u_bsr_cq_merge_checker (
    .clk(clk),
    .rst(rst),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_addr(m_addr),
    .m_len(m_len),
    .group_valid_reg(group_valid_reg),
    .group_event_reg(group_event_reg),
    .absorb(absorb),
    .leave(leave)
);
