// ORD checker on every engine's MAC streams

`include "bsr_defs.vh"

bind bsr_top bsr_ord_checker #(.DATA_W(`BSR_DATA_W)) u_ord_check (
  .clk(clk),
  .rst(rst),
  .tx_tdata(m_axis_tx_tdata),
  .tx_tkeep(m_axis_tx_tkeep),
  .tx_tlast(m_axis_tx_tlast),
  .tx_tvalid(m_axis_tx_tvalid),
  .tx_tready(m_axis_tx_tready),
  .rx_tdata(s_axis_rx_tdata),
  .rx_tkeep(s_axis_rx_tkeep),
  .rx_tlast(s_axis_rx_tlast),
  .rx_tuser(s_axis_rx_tuser),
  .rx_tvalid(s_axis_rx_tvalid),
  .rx_tready(s_axis_rx_tready)
);
