// Test plan cover points

`include "bsr_defs.vh"

module bsr_cover_encap (
    input logic clk,
    input logic rst,
    input logic s_req_td_valid,
    input logic s_req_td_ready,
    input logic [`BSR_TD_W-1:0] s_req_td_data,
    input logic s_rsp_td_valid,
    input logic s_rsp_td_ready,
    input logic [`BSR_TD_W-1:0] s_rsp_td_data
);

  logic req_take;
  logic rsp_take;
  logic [7:0] req_opcode;
  logic [7:0] rsp_opcode;
  logic [12:0] req_paylen;
  logic [12:0] rsp_paylen;
  logic req_inside;
  logic rsp_inside;
  logic req_only;
  logic req_first;

  assign req_take = s_req_td_valid && s_req_td_ready;
  assign rsp_take = s_rsp_td_valid && s_rsp_td_ready;
  assign req_opcode = s_req_td_data[`BSR_PH_OPCODE];
  assign rsp_opcode = s_rsp_td_data[`BSR_PH_OPCODE];
  assign req_paylen = s_req_td_data[`BSR_PH_PAYLEN];
  assign rsp_paylen = s_rsp_td_data[`BSR_PH_PAYLEN];

  // classify the opcodes
  assign req_inside = req_opcode inside {`BSR_OP_SEND_MIDDLE, `BSR_OP_SEND_LAST,
      `BSR_OP_SEND_LAST_IMM, `BSR_OP_SEND_LAST_INV, `BSR_OP_WRITE_MIDDLE, `BSR_OP_WRITE_LAST,
      `BSR_OP_WRITE_LAST_IMM};
  assign rsp_inside = rsp_opcode inside {`BSR_OP_READ_RESP_MIDDLE, `BSR_OP_READ_RESP_LAST};
  assign req_only = req_opcode inside {`BSR_OP_SEND_ONLY, `BSR_OP_SEND_ONLY_IMM,
      `BSR_OP_SEND_ONLY_INV, `BSR_OP_WRITE_ONLY, `BSR_OP_WRITE_ONLY_IMM};
  assign req_first = req_opcode inside {`BSR_OP_SEND_FIRST, `BSR_OP_WRITE_FIRST};

  c1_psn_wrap_transmit :
  cover property (@(posedge clk) disable iff (rst)
      (req_take && req_inside && s_req_td_data[`BSR_PH_PSN] == '0) ||
      (rsp_take && rsp_inside && s_rsp_td_data[`BSR_PH_PSN] == '0));

  c10_zero_length :
  cover property (@(posedge clk) disable iff (rst) req_take && req_only && req_paylen == '0);

  c10_below_one_pmtu :
  cover property (@(posedge clk) disable iff (rst)
      req_take && req_only && req_paylen != '0 && req_paylen < 13'd256);

  // A First packet carries exactly one PMTU, so its length names the PMTU
  c10_several_pmtu_256 :
  cover property (@(posedge clk) disable iff (rst) req_take && req_first && req_paylen == 13'd256);
  c10_several_pmtu_512 :
  cover property (@(posedge clk) disable iff (rst) req_take && req_first && req_paylen == 13'd512);
  c10_several_pmtu_1024 :
  cover property (@(posedge clk) disable iff (rst) req_take && req_first && req_paylen == 13'd1024);
  c10_several_pmtu_2048 :
  cover property (@(posedge clk) disable iff (rst) req_take && req_first && req_paylen == 13'd2048);
  c10_several_pmtu_4096 :
  cover property (@(posedge clk) disable iff (rst) req_take && req_first && req_paylen == 13'd4096);

endmodule

module bsr_cover_parse (
    input logic clk,
    input logic rst,
    input logic s_axis_rx_tvalid,
    input logic s_axis_rx_tready,
    input logic s_axis_rx_tlast,
    input logic m_net_valid,
    input logic m_net_ready,
    input logic [`BSR_ND_W-1:0] m_net_data
);

  logic [7:0] opcode;
  logic frame_end;

  assign opcode = m_net_data[`BSR_PH_OPCODE];
  assign frame_end = s_axis_rx_tvalid && s_axis_rx_tready && s_axis_rx_tlast;

  c1_psn_wrap_receive :
  cover property (@(posedge clk) disable iff (rst)
      m_net_valid && m_net_ready && m_net_data[`BSR_PH_PSN] == '0 &&
      opcode inside {`BSR_OP_SEND_MIDDLE, `BSR_OP_SEND_LAST, `BSR_OP_SEND_LAST_IMM,
      `BSR_OP_SEND_LAST_INV, `BSR_OP_WRITE_MIDDLE, `BSR_OP_WRITE_LAST, `BSR_OP_WRITE_LAST_IMM,
      `BSR_OP_READ_RESP_MIDDLE, `BSR_OP_READ_RESP_LAST});

  // Eight frame ends in a row can only be one-beat frames, one per cycle
  c12_min_frames_back_to_back :
  cover property (@(posedge clk) disable iff (rst) frame_end [* 8]);

endmodule

module bsr_cover_resp_rx (
    input logic clk,
    input logic rst,
    input logic stat_dup,
    input logic stat_oos,
    input logic stat_nak_seq,
    input logic srq_bind,
    input logic [`BSR_QPN_W-1:0] bind_qpn,
    input logic [`BSR_SRQN_W-1:0] bind_srqn
);

  logic last_bind_reg;
  logic [`BSR_QPN_W-1:0] last_qpn_reg;
  logic [`BSR_SRQN_W-1:0] last_srqn_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      last_bind_reg <= 1'b0;
    end else begin
      last_bind_reg <= srq_bind;
      last_qpn_reg <= bind_qpn;
      last_srqn_reg <= bind_srqn;
    end
  end

  c4_duplicate : cover property (@(posedge clk) disable iff (rst) stat_dup);

  c4_out_of_sequence_first :
  cover property (@(posedge clk) disable iff (rst) stat_oos && stat_nak_seq);

  c4_out_of_sequence_nak_sent :
  cover property (@(posedge clk) disable iff (rst) stat_oos && !stat_nak_seq);

  c8_srq_binds_back_to_back :
  cover property (@(posedge clk) disable iff (rst)
      srq_bind && last_bind_reg && bind_srqn == last_srqn_reg && bind_qpn != last_qpn_reg);

endmodule

module bsr_cover_qpc #(
    parameter int WAITS = 32,
    parameter int LOCALS = 6
) (
    input logic clk,
    input logic rst,
    input logic [WAITS-1:0] entry_valid,
    input logic s_net_valid,
    input logic s_net_ready,
    input logic [`BSR_ND_W-1:0] s_net_data,
    input logic [LOCALS-1:0] s_local_valid,
    input logic [LOCALS-1:0] s_local_ready,
    input logic [LOCALS*`BSR_LI_W-1:0] s_local_data,
    input logic replay_valid,
    input logic replay_ready,
    input logic [`BSR_CI_W-1:0] replay_item
);

  logic [`BSR_QPN_W-1:0] replay_qpn;
  logic same_qp_item;

  // find a new item of the replayed QP
  always_comb begin
    replay_qpn = replay_item[`BSR_CI_QPN];
    same_qp_item = s_net_valid && s_net_ready &&
        s_net_data[`BSR_PH_QPN] == 24'(replay_qpn);
    for (int port = 0; port < LOCALS; port++) begin
      if (s_local_valid[port] && s_local_ready[port] &&
          s_local_data[port*`BSR_LI_W+4+:`BSR_QPN_W] == replay_qpn)
        same_qp_item = 1'b1;
    end
  end

  c5_waits_full_net :
  cover property (@(posedge clk) disable iff (rst) &entry_valid && s_net_valid);

  // The iterations of a generate loop share one coverage point, so each port
  // has its own line
  c5_waits_full_local_0 :
  cover property (@(posedge clk) disable iff (rst) &entry_valid && s_local_valid[0]);
  c5_waits_full_local_1 :
  cover property (@(posedge clk) disable iff (rst) &entry_valid && s_local_valid[1]);
  c5_waits_full_local_2 :
  cover property (@(posedge clk) disable iff (rst) &entry_valid && s_local_valid[2]);
  c5_waits_full_local_3 :
  cover property (@(posedge clk) disable iff (rst) &entry_valid && s_local_valid[3]);
  c5_waits_full_local_4 :
  cover property (@(posedge clk) disable iff (rst) &entry_valid && s_local_valid[4]);

  if (LOCALS > 5) begin : g_sixth
    c5_waits_full_local_5 :
    cover property (@(posedge clk) disable iff (rst) &entry_valid && s_local_valid[5]);
  end

  c6_replay_with_new_item :
  cover property (@(posedge clk) disable iff (rst) replay_valid && replay_ready && same_qp_item);

endmodule

module bsr_cover_req_comp (
    input logic clk,
    input logic rst,
    input logic op_valid,
    input logic op_item,
    input logic drop,
    input logic walking,
    input logic retired,
    input logic more_retire,
    input logic is_resp,
    input logic is_ack,
    input logic implied,
    input logic s_wb_valid,
    input logic s_wb_ready,
    input logic [`BSR_RC_COMP_W-1:0] s_wb_data
);

  // An ACK that retires its head record and has more to retire walks on
  c2_ack_retires_several :
  cover property (@(posedge clk) disable iff (rst)
      op_valid && op_item && !drop && !walking && retired && more_retire);

  // An ACK above the next expected response of the tracked Read implies a NAK
  c3_ack_passes_read :
  cover property (@(posedge clk) disable iff (rst) op_valid && is_resp && is_ack && implied);

  // The gathered slice of an evicted QP still lists records
  c7_evict_with_records :
  cover property (@(posedge clk) disable iff (rst)
      s_wb_valid && s_wb_ready && s_wb_data[`BSR_RC_NONEMPTY_LSB]);

endmodule

// Client numbers as bsr_top connects them
module bsr_cover_dma #(
    parameter int NRD = 9,
    parameter int NWR = 6
) (
    input logic clk,
    input logic rst,
    input logic [NRD-1:0] m_rd_valid,
    input logic m_rd_err,
    input logic [NWR-1:0] m_wr_err_valid
);

  localparam int RD_PAY = 2;
  localparam int RD_RSP_PAY = 5;
  localparam int WR_WB = 0;
  localparam int WR_PLACE = 1;
  localparam int WR_RDPLACE = 2;
  localparam int WR_CQ = 3;

  c9_slverr_payload_read :
  cover property (@(posedge clk) disable iff (rst)
      m_rd_err && (m_rd_valid[RD_PAY] || m_rd_valid[RD_RSP_PAY]));

  c9_slverr_placement_write :
  cover property (@(posedge clk) disable iff (rst)
      m_wr_err_valid[WR_PLACE] || m_wr_err_valid[WR_RDPLACE]);

  c9_slverr_cqe_write : cover property (@(posedge clk) disable iff (rst) m_wr_err_valid[WR_CQ]);

  c9_slverr_writeback : cover property (@(posedge clk) disable iff (rst) m_wr_err_valid[WR_WB]);

endmodule

module bsr_cover_top (
    input logic clk,
    input logic rst,
    input logic s_axis_rx_tvalid,
    input logic m_axis_tx_tvalid,
    input logic m_axis_tx_tready,
    input logic m_axi_awvalid,
    input logic m_axi_arvalid,
    input logic s_axil_awvalid,
    input logic s_axil_arvalid
);

  c11_reset_in_traffic :
  cover property (@(posedge clk)
      !rst && (s_axis_rx_tvalid || m_axis_tx_tvalid || m_axi_awvalid || m_axi_arvalid) ##1 rst);

  c11_access_after_reset :
  cover property (@(posedge clk)
      rst ##1 !rst && s_axis_rx_tvalid && m_axis_tx_tready && s_axil_awvalid && s_axil_arvalid);

endmodule

bind bsr_tx_encap bsr_cover_encap u_cover_encap (
    .clk(clk),
    .rst(rst),
    .s_req_td_valid(s_req_td_valid),
    .s_req_td_ready(s_req_td_ready),
    .s_req_td_data(s_req_td_data),
    .s_rsp_td_valid(s_rsp_td_valid),
    .s_rsp_td_ready(s_rsp_td_ready),
    .s_rsp_td_data(s_rsp_td_data)
);

bind bsr_rx_parse bsr_cover_parse u_cover_parse (
    .clk(clk),
    .rst(rst),
    .s_axis_rx_tvalid(s_axis_rx_tvalid),
    .s_axis_rx_tready(s_axis_rx_tready),
    .s_axis_rx_tlast(s_axis_rx_tlast),
    .m_net_valid(m_net_valid),
    .m_net_ready(m_net_ready),
    .m_net_data(m_net_data)
);

bind bsr_resp_rx bsr_cover_resp_rx u_cover_resp_rx (
    .clk(clk),
    .rst(rst),
    .stat_dup(u_exec.stat_dup),
    .stat_oos(u_exec.stat_oos),
    .stat_nak_seq(u_exec.stat_nak_seq),
    .srq_bind(u_exec.item_srq_bind),
    .bind_qpn(u_exec.ev_item[`BSR_CI_QPN]),
    .bind_srqn(u_exec.ev_srqn)
);

bind bsr_qpc bsr_cover_qpc #(
    .WAITS (WAITS),
    .LOCALS(LOCALS)
) u_cover_qpc (
    .clk(clk),
    .rst(rst),
    .entry_valid(entry_valid),
    .s_net_valid(s_net_valid),
    .s_net_ready(s_net_ready),
    .s_net_data(s_net_data),
    .s_local_valid(s_local_valid),
    .s_local_ready(s_local_ready),
    .s_local_data(s_local_data),
    .replay_valid(u_lanes.u_park.replay_valid),
    .replay_ready(u_lanes.u_park.replay_ready),
    .replay_item(u_lanes.u_park.replay_item)
);

bind bsr_req_comp bsr_cover_req_comp u_cover_req_comp (
    .clk(clk),
    .rst(rst),
    .op_valid(s3_go),
    .op_item(u_pipe.u_exec.u_retire.op_item),
    .drop(u_pipe.u_exec.u_retire.drop),
    .walking(u_pipe.u_exec.u_retire.walking),
    .retired(u_pipe.u_exec.u_retire.retired),
    .more_retire(u_pipe.u_exec.u_retire.more_retire),
    .is_resp(u_pipe.u_exec.is_resp),
    .is_ack(u_pipe.u_exec.is_ack_pkt),
    .implied(u_pipe.u_exec.implied),
    .s_wb_valid(s_wb_valid),
    .s_wb_ready(s_wb_ready),
    .s_wb_data(s_wb_data)
);

bind bsr_dma bsr_cover_dma #(
    .NRD(NRD),
    .NWR(NWR)
) u_cover_dma (
    .clk(clk),
    .rst(rst),
    .m_rd_valid(m_rd_valid),
    .m_rd_err(m_rd_err),
    .m_wr_err_valid(m_wr_err_valid)
);

bind bsr_top bsr_cover_top u_cover_top (
    .clk(clk),
    .rst(rst),
    .s_axis_rx_tvalid(s_axis_rx_tvalid),
    .m_axis_tx_tvalid(m_axis_tx_tvalid),
    .m_axis_tx_tready(m_axis_tx_tready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_arvalid(s_axil_arvalid)
);
