// Encapsulation assertions

`include "bsr_defs.vh"

module bsr_encap_checker (
    input logic clk,
    input logic rst,
    input logic m_axis_tx_tvalid,
    input logic m_axis_tx_tready,
    input logic m_axis_tx_tlast,
    input logic [`BSR_DATA_W-1:0] m_axis_tx_tdata,
    input logic s_req_td_valid,
    input logic s_req_td_ready,
    input logic s_rsp_td_valid,
    input logic s_rsp_td_ready,
    input logic s_cnp_td_valid,
    input logic s_cnp_td_ready,
    input logic m_pin_valid,
    input logic m_pin_ready,
    input logic [`BSR_SLOT_W-1:0] m_pin_slot,
    input logic pin_push,
    input logic pin_push_ready,
    input logic hdr_valid,
    input logic job_push_ready,
    input logic s_fill_ready,
    input logic out_push,
    input logic out_ready
);

  logic in_frame;

  always_ff @(posedge clk) begin
    if (rst) in_frame <= 1'b0;
    else if (m_axis_tx_tvalid && m_axis_tx_tready) in_frame <= !m_axis_tx_tlast;
  end

  // a started frame has no gap in tvalid
  a_no_gap :
  assert property (@(posedge clk) disable iff (rst) in_frame |-> m_axis_tx_tvalid);

  a_tx_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid && $stable(m_axis_tx_tdata));

  a_pin_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_pin_valid && !m_pin_ready |=> m_pin_valid && $stable(m_pin_slot));

  // grants go only to a source that offers
  a_req_grant : assert property (@(posedge clk) s_req_td_ready |-> s_req_td_valid);
  a_rsp_grant : assert property (@(posedge clk) s_rsp_td_ready |-> s_rsp_td_valid);
  a_cnp_grant : assert property (@(posedge clk) s_cnp_td_ready |-> s_cnp_td_valid);
  a_one_grant :
  assert property (@(posedge clk) $onehot0({s_req_td_ready, s_rsp_td_ready, s_cnp_td_ready}));

  // credits keep the internal queues from overflowing
  a_pin_room : assert property (@(posedge clk) disable iff (rst) pin_push |-> pin_push_ready);
  a_job_room : assert property (@(posedge clk) disable iff (rst) hdr_valid |-> job_push_ready);
  a_out_room : assert property (@(posedge clk) disable iff (rst) out_push |-> out_ready);

  // nothing is accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) rst |-> !s_fill_ready && !s_req_td_ready && !s_rsp_td_ready &&
                   !s_cnp_td_ready);

endmodule

bind bsr_tx_encap bsr_encap_checker u_encap_checker (
    .clk(clk),
    .rst(rst),
    .m_axis_tx_tvalid(m_axis_tx_tvalid),
    .m_axis_tx_tready(m_axis_tx_tready),
    .m_axis_tx_tlast(m_axis_tx_tlast),
    .m_axis_tx_tdata(m_axis_tx_tdata),
    .s_req_td_valid(s_req_td_valid),
    .s_req_td_ready(s_req_td_ready),
    .s_rsp_td_valid(s_rsp_td_valid),
    .s_rsp_td_ready(s_rsp_td_ready),
    .s_cnp_td_valid(s_cnp_td_valid),
    .s_cnp_td_ready(s_cnp_td_ready),
    .m_pin_valid(m_pin_valid),
    .m_pin_ready(m_pin_ready),
    .m_pin_slot(m_pin_slot),
    .pin_push(pin_push),
    .pin_push_ready(pin_push_ready),
    .hdr_valid(hdr_valid),
    .job_push_ready(job_push_ready),
    .s_fill_ready(s_fill_ready),
    .out_push(u_beat.u_out.s_valid),
    .out_ready(u_beat.u_out.s_ready)
);
