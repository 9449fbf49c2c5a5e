// Parser assertions

`include "bsr_defs.vh"

module bsr_parse_checker (
    input logic clk,
    input logic rst,
    input logic rst_mac,
    input logic s_axis_rx_tready,
    input logic m_net_valid,
    input logic m_net_ready,
    input logic [`BSR_ND_W-1:0] m_net_data,
    input logic verdict,
    input logic crc_q_valid,
    input logic res_q_valid,
    input logic crc_valid,
    input logic crc_q_ready,
    input logic hdr_valid,
    input logic res_q_ready,
    input logic desc_push_reg,
    input logic desc_push_ready,
    input logic fw_push_reg,
    input logic fw_job_push_ready,
    input logic [`BSR_BUF_AW-$clog2(`BSR_DATA_W/8):0] used,
    input logic [`BSR_HANDLE_W:0] handles_used,
    input logic [4:0] s_rel_ready
);

  localparam int RING_BEATS = 1 << (`BSR_BUF_AW - $clog2(`BSR_DATA_W / 8));

  // the MAC is never held off outside its own reset
  a_always_ready : assert property (@(posedge clk) !rst_mac |-> s_axis_rx_tready);
  a_reset_quiet : assert property (@(posedge clk) rst_mac |-> !s_axis_rx_tready);
  a_release_quiet : assert property (@(posedge clk) rst |-> s_rel_ready == 0);

  a_net_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_net_valid && !m_net_ready |=> m_net_valid && $stable(m_net_data));

  // every judged frame has its ICRC and its header result
  a_verdict_inputs :
  assert property (@(posedge clk) disable iff (rst) verdict |-> crc_q_valid && res_q_valid);

  a_crc_room : assert property (@(posedge clk) disable iff (rst) crc_valid |-> crc_q_ready);
  a_res_room : assert property (@(posedge clk) disable iff (rst) hdr_valid |-> res_q_ready);
  a_desc_room : assert property (@(posedge clk) disable iff (rst) desc_push_reg |-> desc_push_ready);
  a_fw_room : assert property (@(posedge clk) disable iff (rst) fw_push_reg |-> fw_job_push_ready);

  // the ring and the handle table never overfill
  a_ring_bound : assert property (@(posedge clk) disable iff (rst) used <= RING_BEATS);
  a_handle_bound :
  assert property (@(posedge clk) disable iff (rst) handles_used < (1 << `BSR_HANDLE_W));

endmodule

bind bsr_rx_parse bsr_parse_checker u_parse_checker (
    .clk(clk),
    .rst(rst),
    .rst_mac(rst_mac),
    .s_axis_rx_tready(s_axis_rx_tready),
    .m_net_valid(m_net_valid),
    .m_net_ready(m_net_ready),
    .m_net_data(m_net_data),
    .verdict(verdict),
    .crc_q_valid(crc_q_valid),
    .res_q_valid(res_q_valid),
    .crc_valid(crc_valid),
    .crc_q_ready(crc_q_ready),
    .hdr_valid(hdr_valid),
    .res_q_ready(res_q_ready),
    .desc_push_reg(desc_push_reg),
    .desc_push_ready(desc_push_ready),
    .fw_push_reg(fw_push_reg),
    .fw_job_push_ready(fw_job_push_ready),
    .used(used),
    .handles_used(handles_used),
    .s_rel_ready(s_rel_ready)
);
