// Host memory AXI master

`include "bsr_defs.vh"

module bsr_dma #(
    parameter NRD = 9,
    parameter NWR = 6,
    parameter WR_WIN_LOG2 = `BSR_WR_WIN_LOG2,
    parameter RD_ID_DEPTH = 4
) (
    input wire clk,
    input wire rst,

    // read clients
    input wire [NRD-1:0] s_rd_req_valid,
    output wire [NRD-1:0] s_rd_req_ready,
    input wire [NRD*`BSR_ADDR_W-1:0] s_rd_req_addr,
    input wire [NRD*`BSR_PKTLEN_W-1:0] s_rd_req_len,
    input wire [NRD*`BSR_DMA_TAG_W-1:0] s_rd_req_tag,
    output wire [NRD-1:0] m_rd_valid,
    output wire [`BSR_DATA_W-1:0] m_rd_data,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_tag,
    output wire m_rd_last,
    output wire m_rd_err,
    output wire m_rd_beat_err,

    // write clients
    input wire [NWR-1:0] s_wr_req_valid,
    output wire [NWR-1:0] s_wr_req_ready,
    input wire [NWR*`BSR_ADDR_W-1:0] s_wr_req_addr,
    input wire [NWR*`BSR_PKTLEN_W-1:0] s_wr_req_len,
    input wire [NWR-1:0] s_wr_req_src,
    input wire [NWR*`BSR_DATA_W-1:0] s_wr_req_data,
    input wire [NWR*`BSR_BUF_AW-1:0] s_wr_req_ring,
    input wire [NWR*`BSR_HANDLE_W-1:0] s_wr_req_handle,
    input wire [NWR-1:0] s_wr_req_release,
    input wire [NWR*`BSR_DMA_TAG_W-1:0] s_wr_req_tag,
    output wire [`BSR_WSEQ_W-1:0] m_wr_next_seq,
    output wire [`BSR_WSEQ_W-1:0] m_wr_done_seq,
    output wire [NWR-1:0] m_wr_err_valid,
    output wire [`BSR_WSEQ_W-1:0] m_wr_err_seq,
    output wire [`BSR_DMA_TAG_W-1:0] m_wr_err_tag,
    input wire [NWR-1:0] s_wr_err_ready,

    // receive ring
    output wire m_ring_rd_valid,
    output wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] m_ring_rd_addr,
    input wire [`BSR_DATA_W-1:0] s_ring_rd_data,
    output wire m_rel_valid,
    input wire m_rel_ready,
    output wire [`BSR_HANDLE_W-1:0] m_rel_handle,

    // host AXI
    output wire [`BSR_AXI_ID_W-1:0] m_axi_awid,
    output wire [`BSR_ADDR_W-1:0] m_axi_awaddr,
    output wire [`BSR_AXI_LEN_W-1:0] m_axi_awlen,
    output wire [`BSR_AXI_SIZE_W-1:0] m_axi_awsize,
    output wire [`BSR_AXI_BURST_W-1:0] m_axi_awburst,
    output wire m_axi_awvalid,
    input wire m_axi_awready,
    output wire [`BSR_DATA_W-1:0] m_axi_wdata,
    output wire [`BSR_KEEP_W-1:0] m_axi_wstrb,
    output wire m_axi_wlast,
    output wire m_axi_wvalid,
    input wire m_axi_wready,
    input wire [`BSR_AXI_ID_W-1:0] m_axi_bid,
    input wire [`BSR_AXI_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,
    output wire [`BSR_AXI_ID_W-1:0] m_axi_arid,
    output wire [`BSR_ADDR_W-1:0] m_axi_araddr,
    output wire [`BSR_AXI_LEN_W-1:0] m_axi_arlen,
    output wire [`BSR_AXI_SIZE_W-1:0] m_axi_arsize,
    output wire [`BSR_AXI_BURST_W-1:0] m_axi_arburst,
    output wire m_axi_arvalid,
    input wire m_axi_arready,
    input wire [`BSR_AXI_ID_W-1:0] m_axi_rid,
    input wire [`BSR_DATA_W-1:0] m_axi_rdata,
    input wire [`BSR_AXI_RESP_W-1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_rvalid,
    output wire m_axi_rready
);

  localparam TAG_W = 8;
  localparam WR_CLIENT_W = (NWR > 1) ? $clog2(NWR) : 1;
  localparam BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam RING_AW = `BSR_BUF_AW - BEAT_LOG2;

  bsr_dma_rd #(
      .DATA_W(`BSR_DATA_W),
      .NRD(NRD),
      .TAG_W(TAG_W),
      .ID_DEPTH(RD_ID_DEPTH)
  ) u_rd (
      .clk(clk),
      .rst(rst),
      .s_rd_req_valid(s_rd_req_valid),
      .s_rd_req_ready(s_rd_req_ready),
      .s_rd_req_addr(s_rd_req_addr),
      .s_rd_req_len(s_rd_req_len),
      .s_rd_req_tag(s_rd_req_tag),
      .m_rd_valid(m_rd_valid),
      .m_rd_data(m_rd_data),
      .m_rd_tag(m_rd_tag),
      .m_rd_last(m_rd_last),
      .m_rd_err(m_rd_err),
      .m_rd_beat_err(m_rd_beat_err),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  // write issue to data path and completion tracker
  wire win_full;
  wire issue_valid;
  wire [WR_WIN_LOG2-1:0] issue_slot;
  wire [WR_CLIENT_W-1:0] issue_client;
  wire [TAG_W-1:0] issue_tag;
  wire [`BSR_AXI_ID_W-1:0] issue_id;
  wire job_valid;
  wire job_ready;
  wire job_ring;
  wire [`BSR_DATA_W-1:0] job_data;
  wire [RING_AW-1:0] job_ring_beat;
  wire [BEAT_LOG2-1:0] job_first_lane;
  wire [BEAT_LOG2-1:0] job_last_lane;
  wire [7:0] job_host_beats;
  wire [7:0] job_ring_beats;
  wire job_skip;
  wire job_flush;
  wire [BEAT_LOG2:0] job_shift;
  wire [`BSR_HANDLE_W-1:0] job_handle;
  wire job_release;

  bsr_dma_wr #(
      .NWR(NWR),
      .TAG_W(TAG_W),
      .WIN_LOG2(WR_WIN_LOG2)
  ) u_wr (
      .clk(clk),
      .rst(rst),
      .s_wr_req_valid(s_wr_req_valid),
      .s_wr_req_ready(s_wr_req_ready),
      .s_wr_req_addr(s_wr_req_addr),
      .s_wr_req_len(s_wr_req_len),
      .s_wr_req_src(s_wr_req_src),
      .s_wr_req_data(s_wr_req_data),
      .s_wr_req_ring(s_wr_req_ring),
      .s_wr_req_handle(s_wr_req_handle),
      .s_wr_req_release(s_wr_req_release),
      .s_wr_req_tag(s_wr_req_tag),
      .m_wr_next_seq(m_wr_next_seq),
      .win_full(win_full),
      .m_issue_valid(issue_valid),
      .m_issue_slot(issue_slot),
      .m_issue_client(issue_client),
      .m_issue_tag(issue_tag),
      .m_issue_id(issue_id),
      .m_job_valid(job_valid),
      .m_job_ready(job_ready),
      .m_job_ring(job_ring),
      .m_job_data(job_data),
      .m_job_ring_beat(job_ring_beat),
      .m_job_first_lane(job_first_lane),
      .m_job_last_lane(job_last_lane),
      .m_job_host_beats(job_host_beats),
      .m_job_ring_beats(job_ring_beats),
      .m_job_skip(job_skip),
      .m_job_flush(job_flush),
      .m_job_shift(job_shift),
      .m_job_handle(job_handle),
      .m_job_release(job_release),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready)
  );

  bsr_dma_wdata u_wdata (
      .clk(clk),
      .rst(rst),
      .s_job_valid(job_valid),
      .s_job_ready(job_ready),
      .s_job_ring(job_ring),
      .s_job_data(job_data),
      .s_job_ring_beat(job_ring_beat),
      .s_job_first_lane(job_first_lane),
      .s_job_last_lane(job_last_lane),
      .s_job_host_beats(job_host_beats),
      .s_job_ring_beats(job_ring_beats),
      .s_job_skip(job_skip),
      .s_job_flush(job_flush),
      .s_job_shift(job_shift),
      .s_job_handle(job_handle),
      .s_job_release(job_release),
      .m_ring_rd_valid(m_ring_rd_valid),
      .m_ring_rd_addr(m_ring_rd_addr),
      .s_ring_rd_data(s_ring_rd_data),
      .m_rel_valid(m_rel_valid),
      .m_rel_ready(m_rel_ready),
      .m_rel_handle(m_rel_handle),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready)
  );

  bsr_dma_wdone #(
      .NWR(NWR),
      .TAG_W(TAG_W),
      .WIN_LOG2(WR_WIN_LOG2)
  ) u_wdone (
      .clk(clk),
      .rst(rst),
      .s_issue_valid(issue_valid),
      .s_issue_slot(issue_slot),
      .s_issue_client(issue_client),
      .s_issue_tag(issue_tag),
      .s_issue_id(issue_id),
      .win_full(win_full),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_wr_err_valid(m_wr_err_valid),
      .m_wr_err_seq(m_wr_err_seq),
      .m_wr_err_tag(m_wr_err_tag),
      .s_wr_err_ready(s_wr_err_ready),
      .m_wr_done_seq(m_wr_done_seq)
  );

endmodule
