// Context cache testbench

`timescale 1ns / 1ps
`include "bsr_defs.vh"

module qpc_bench #(
    parameter int SETS = 4,
    parameter int WAYS = 2,
    parameter int WAITS = 4,
    parameter int QPN_W = 8,
    parameter int PARK = 32,
    parameter int XRESERVE = 1
);

  localparam int CI_W = `BSR_CI_W;
  localparam int SLOTS = SETS * WAYS;
  localparam int SET_W = $clog2(SETS);
  localparam int WAY_W = $clog2(WAYS);
  localparam int OWNERS = 5;
  localparam int SOURCES = 6;
  localparam int NET_SOURCE = 5;
  localparam int GRANT_SOURCE = 6;
  localparam logic [63:0] CTX_BASE = 64'h0000_0012_3400_0000;

  // owner slices, in owner order tx, rx, comp, cc, cq
  localparam int SLICE_LO[OWNERS] = '{1024, 1280, 800, 1856, 1664};

  // flushed bits of the transmit and receive slices
  localparam int TX_FLUSHED = 1024 + 190;
  localparam int RX_FLUSHED = 1280 + 323;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = !clk;

  // ports
  logic s_net_valid;
  logic s_net_ready;
  logic [`BSR_ND_W-1:0] s_net_data;
  logic [4:0] s_local_valid;
  logic [4:0] s_local_ready;
  logic [5*`BSR_LI_W-1:0] s_local_data;
  logic s_cmd_valid;
  logic s_cmd_ready;
  logic [`BSR_CMD_W-1:0] s_cmd_op;
  logic [15:0] s_cmd_qpn;
  logic [31:0] s_cmd_arg;
  logic m_cmd_done_valid;
  logic m_cmd_done_err;
  logic s_xwait_open_valid;
  logic s_xwait_open_ready;
  logic [15:0] s_xwait_open_qpn;
  logic [`BSR_SLOT_W-1:0] s_xwait_open_slot;
  logic s_xwait_close_valid;
  logic [15:0] s_xwait_close_qpn;
  logic [OWNERS-1:0] owner_valid;
  logic [OWNERS-1:0] owner_ready;
  logic [CI_W-1:0] owner_data[OWNERS];
  logic m_rel_valid;
  logic m_rel_ready;
  logic [8:0] m_rel_handle;
  logic m_back_valid;
  logic m_back_ready;
  logic [15:0] m_back_qpn;
  logic [5:0] s_pin_valid;
  logic [5:0] s_pin_ready;
  logic [6*`BSR_SLOT_W-1:0] s_pin_slot;
  logic m_fill_valid;
  logic [`BSR_SLOT_W-1:0] m_fill_slot;
  logic [`BSR_CTX_W-1:0] m_fill_data;
  logic [5:0] s_fill_ready;
  logic m_wb_valid;
  logic [`BSR_SLOT_W-1:0] m_wb_slot;
  logic [5:0] s_wb_ready;
  logic [`BSR_CTX_W-1:0] wb_image;
  logic m_rd_req_valid;
  logic m_rd_req_ready;
  logic [63:0] m_rd_req_addr;
  logic [12:0] m_rd_req_len;
  logic [7:0] m_rd_req_tag;
  logic s_rd_valid;
  logic [`BSR_DATA_W-1:0] s_rd_data;
  logic [7:0] s_rd_tag;
  logic s_rd_last;
  logic s_rd_err;
  logic m_wr_req_valid;
  logic m_wr_req_ready;
  logic [63:0] m_wr_req_addr;
  logic [12:0] m_wr_req_len;
  logic m_wr_req_src;
  logic [`BSR_DATA_W-1:0] m_wr_req_data;
  logic [`BSR_BUF_AW-1:0] m_wr_req_ring;
  logic [8:0] m_wr_req_handle;
  logic m_wr_req_release;
  logic [7:0] m_wr_req_tag;
  logic [15:0] wr_next_seq;
  logic [15:0] wr_done_seq;
  logic wr_err_valid;
  logic [15:0] wr_err_seq;
  logic [7:0] wr_err_tag;
  logic wr_err_ready;
  logic m_event_valid;
  logic m_event_ready;
  logic [15:0] m_event_qpn;
  logic stat_miss;
  logic stat_evict;
  logic stat_refused;
  logic stat_drop;

  bsr_qpc #(
      .SETS(SETS),
      .WAYS(WAYS),
      .WAITS(WAITS),
      .QPN_W(QPN_W),
      .PARK(PARK),
      .XRESERVE(XRESERVE)
  ) dut (
      .clk(clk),
      .rst(rst),
      .cfg_ctx_base(CTX_BASE),
      .s_net_valid(s_net_valid),
      .s_net_ready(s_net_ready),
      .s_net_data(s_net_data),
      .s_local_valid(s_local_valid),
      .s_local_ready(s_local_ready),
      .s_local_commit(),
      .s_local_data(s_local_data),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd_op(s_cmd_op),
      .s_cmd_qpn(s_cmd_qpn),
      .s_cmd_arg(s_cmd_arg),
      .m_cmd_done_valid(m_cmd_done_valid),
      .m_cmd_done_err(m_cmd_done_err),
      .s_xwait_open_valid(s_xwait_open_valid),
      .s_xwait_open_ready(s_xwait_open_ready),
      .s_xwait_open_qpn(s_xwait_open_qpn),
      .s_xwait_open_slot(s_xwait_open_slot),
      .s_xwait_close_valid(s_xwait_close_valid),
      .s_xwait_close_qpn(s_xwait_close_qpn),
      .m_txreq_valid(owner_valid[0]),
      .m_txreq_ready(owner_ready[0]),
      .m_txreq_data(owner_data[0]),
      .m_rxreq_valid(owner_valid[1]),
      .m_rxreq_ready(owner_ready[1]),
      .m_rxreq_data(owner_data[1]),
      .m_comp_valid(owner_valid[2]),
      .m_comp_ready(owner_ready[2]),
      .m_comp_data(owner_data[2]),
      .m_cc_valid(owner_valid[3]),
      .m_cc_ready(owner_ready[3]),
      .m_cc_data(owner_data[3]),
      .m_cqreq_valid(owner_valid[4]),
      .m_cqreq_ready(owner_ready[4]),
      .m_cqreq_data(owner_data[4]),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_handle(m_rel_handle),
      .m_back_valid(m_back_valid),
      .m_back_ready(m_back_ready),
      .m_back_qpn(m_back_qpn),
      .s_pin_valid(s_pin_valid),
      .s_pin_ready(s_pin_ready),
      .s_pin_slot(s_pin_slot),
      .m_fill_valid(m_fill_valid),
      .m_fill_slot(m_fill_slot),
      .m_fill_data(m_fill_data),
      .s_fill_ready(s_fill_ready),
      .m_wb_valid(m_wb_valid),
      .m_wb_slot(m_wb_slot),
      .s_wb_ready(s_wb_ready),
      .s_wb_data_tx(wb_image[`BSR_CB_TX_SLICE]),
      .s_wb_data_comp(wb_image[`BSR_CB_COMP_SLICE]),
      .s_wb_data_rx(wb_image[`BSR_CB_RX_SLICE]),
      .s_wb_data_rsp(wb_image[`BSR_CB_RSP_SLICE]),
      .s_wb_data_cc(wb_image[`BSR_CB_CC_SLICE]),
      .m_rd_req_valid(m_rd_req_valid),
      .m_rd_req_ready(m_rd_req_ready),
      .m_rd_req_addr(m_rd_req_addr),
      .m_rd_req_len(m_rd_req_len),
      .m_rd_req_tag(m_rd_req_tag),
      .s_rd_valid(s_rd_valid),
      .s_rd_data(s_rd_data),
      .s_rd_tag(s_rd_tag),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_wr_req_valid(m_wr_req_valid),
      .m_wr_req_ready(m_wr_req_ready),
      .m_wr_req_addr(m_wr_req_addr),
      .m_wr_req_len(m_wr_req_len),
      .m_wr_req_src(m_wr_req_src),
      .m_wr_req_data(m_wr_req_data),
      .m_wr_req_ring(m_wr_req_ring),
      .m_wr_req_handle(m_wr_req_handle),
      .m_wr_req_release(m_wr_req_release),
      .m_wr_req_tag(m_wr_req_tag),
      .s_wr_next_seq(wr_next_seq),
      .s_wr_done_seq(wr_done_seq),
      .s_wr_err_valid(wr_err_valid),
      .s_wr_err_seq(wr_err_seq),
      .s_wr_err_tag(wr_err_tag),
      .s_wr_err_ready(wr_err_ready),
      .m_event_valid(m_event_valid),
      .m_event_ready(m_event_ready),
      .m_event_qpn(m_event_qpn),
      .stat_miss(stat_miss),
      .stat_evict(stat_evict),
      .stat_refused(stat_refused),
      .stat_drop(stat_drop)
  );

  qpc_host_model u_host (
      .clk(clk),
      .rst(rst),
      .base(CTX_BASE),
      .rd_req_valid(m_rd_req_valid),
      .rd_req_ready(m_rd_req_ready),
      .rd_req_addr(m_rd_req_addr),
      .rd_req_len(m_rd_req_len),
      .rd_req_tag(m_rd_req_tag),
      .rd_valid(s_rd_valid),
      .rd_data(s_rd_data),
      .rd_tag(s_rd_tag),
      .rd_last(s_rd_last),
      .rd_err(s_rd_err),
      .wr_req_valid(m_wr_req_valid),
      .wr_req_ready(m_wr_req_ready),
      .wr_req_addr(m_wr_req_addr),
      .wr_req_len(m_wr_req_len),
      .wr_req_data(m_wr_req_data),
      .wr_req_tag(m_wr_req_tag),
      .next_seq(wr_next_seq),
      .done_seq(wr_done_seq),
      .err_valid(wr_err_valid),
      .err_seq(wr_err_seq),
      .err_tag(wr_err_tag),
      .err_ready(wr_err_ready)
  );

  `include "tb_qpc_agents.svh"
  `include "tb_qpc_tests.svh"

endmodule

module tb_qpc;
  qpc_bench #(
      .SETS(4),
      .WAYS(2),
      .WAITS(4),
      .QPN_W(8),
      .PARK(32),
      .XRESERVE(1)
  ) bench ();
endmodule

module tb_qpc_ship;
  qpc_bench #(
      .SETS(128),
      .WAYS(8),
      .WAITS(32),
      .QPN_W(16),
      .PARK(256),
      .XRESERVE(4)
  ) bench ();
endmodule
