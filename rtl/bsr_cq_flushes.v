// Flush hand-off, ranges and WQE reads

`include "bsr_defs.vh"

module bsr_cq_flushes (
    input wire clk,
    input wire rst,

    // send-queue flush hand-off and its cache item
    input  wire                  s_flush_valid,
    output wire                  s_flush_ready,
    input  wire [`BSR_QPN_W-1:0] s_flush_qpn,
    input  wire [`BSR_IDX_W-1:0] s_flush_sq_idx,
    input  wire                  sq_requests_empty,

    output wire                 m_local_valid,
    input  wire                 m_local_ready,
    output wire [`BSR_LI_W-1:0] m_local_data,

    // SQ flush ranges of requester transmit
    input  wire                 s_range_valid,
    output wire                 s_range_ready,
    input  wire [`BSR_FR_W-1:0] s_range_data,

    // RQ flush ranges, taken from the head of the wait queues
    input  wire                 s_rq_range_valid,
    output wire                 s_rq_range_ready,
    input  wire [`BSR_CR_W-1:0] s_rq_range_data,

    // WQE reads, host read client 7
    output wire                      m_rd_req_valid,
    input  wire                      m_rd_req_ready,
    output wire [   `BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [ `BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,

    input wire                      s_rd_valid,
    input wire [   `BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire                      s_rd_last,
    input wire                      s_rd_err,

    // flush completion requests, sources 3 and 4 of the wait queues
    output wire                 m_sq_cr_valid,
    input  wire                 m_sq_cr_ready,
    output wire [`BSR_CR_W-1:0] m_sq_cr_data,
    input  wire                 sq_cr_drained,
    output wire                 m_rq_cr_valid,
    input  wire                 m_rq_cr_ready,
    output wire [`BSR_CR_W-1:0] m_rq_cr_data,
    input  wire                 rq_cr_drained,

    // SRQ last-WQE events
    output wire                  m_srq_event_valid,
    input  wire                  m_srq_event_ready,
    output wire [`BSR_QPN_W-1:0] m_srq_event_qpn
);

  localparam ADDR_W = `BSR_ADDR_W;
  localparam QPN_W = `BSR_QPN_W;

  // Hand the flush index to requester transmit, which owns the SQ ring. The
  // hand-off waits until the requester queue is empty, so the flush CQEs
  // cannot pass the error CQEs sent ahead of it.
  reg local_valid_reg;
  reg [QPN_W-1:0] local_qpn_reg;
  reg [`BSR_IDX_W-1:0] local_index_reg;

  assign s_flush_ready = !rst && (!local_valid_reg || m_local_ready) && sq_requests_empty;

  always @(posedge clk) begin
    if (rst) begin
      local_valid_reg <= 1'b0;
    end else if (s_flush_valid && s_flush_ready) begin
      local_valid_reg <= 1'b1;
    end else if (m_local_ready) begin
      local_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_flush_valid && s_flush_ready) begin
      local_qpn_reg   <= s_flush_qpn;
      local_index_reg <= s_flush_sq_idx;
    end
  end

  assign m_local_valid = local_valid_reg && !rst;
  assign m_local_data[`BSR_LI_KIND] = `BSR_LK_FLUSH;
  assign m_local_data[`BSR_LI_QPN] = local_qpn_reg;
  assign m_local_data[`BSR_LI_BODY] = {{(`BSR_LI_BODY_W - `BSR_IDX_W) {1'b0}}, local_index_reg};

  // The two flush engines share read client 7, and the tag routes the data back. A request
  // that waits keeps the port until it is taken.
  localparam [`BSR_DMA_TAG_W-1:0] TAG_SQ = 0;
  localparam [`BSR_DMA_TAG_W-1:0] TAG_RQ = 1;

  wire sq_rd_valid;
  wire sq_rd_ready;
  wire [ADDR_W-1:0] sq_rd_addr;
  wire [`BSR_PKTLEN_W-1:0] sq_rd_len;
  wire [`BSR_DMA_TAG_W-1:0] sq_rd_tag;
  wire rq_rd_valid;
  wire rq_rd_ready;
  wire [ADDR_W-1:0] rq_rd_addr;
  wire [`BSR_PKTLEN_W-1:0] rq_rd_len;
  wire [`BSR_DMA_TAG_W-1:0] rq_rd_tag;
  reg rd_hold_reg;
  reg rd_hold_rq_reg;
  wire rd_pick_rq = rd_hold_reg ? rd_hold_rq_reg : (!sq_rd_valid && rq_rd_valid);

  always @(posedge clk) begin
    if (rst) begin
      rd_hold_reg <= 1'b0;
    end else begin
      rd_hold_reg <= m_rd_req_valid && !m_rd_req_ready;
    end
  end

  always @(posedge clk) begin
    rd_hold_rq_reg <= rd_pick_rq;
  end

  assign m_rd_req_valid = rd_pick_rq ? rq_rd_valid : sq_rd_valid;
  assign m_rd_req_addr = rd_pick_rq ? rq_rd_addr : sq_rd_addr;
  assign m_rd_req_len = rd_pick_rq ? rq_rd_len : sq_rd_len;
  assign m_rd_req_tag = rd_pick_rq ? TAG_RQ : TAG_SQ;
  assign sq_rd_ready = m_rd_req_ready && !rd_pick_rq;
  assign rq_rd_ready = m_rd_req_ready && rd_pick_rq;

  // SQ flush WQE reads and their completions
  wire sq_event_valid;
  wire [QPN_W-1:0] sq_event_qpn;

  bsr_cq_flush #(
      .RECEIVE(0)
  ) u_flush (
      .clk(clk),
      .rst(rst),
      .s_range_valid(s_range_valid),
      .s_range_ready(s_range_ready),
      .s_range_data(s_range_data),
      .s_range_bound(1'b0),
      .s_range_bound_wr_id({`BSR_WR_ID_W{1'b0}}),
      .s_range_bound_idx({`BSR_IDX_W{1'b0}}),
      .s_range_srq(1'b0),
      .m_rd_req_valid(sq_rd_valid),
      .m_rd_req_ready(sq_rd_ready),
      .m_rd_req_addr(sq_rd_addr),
      .m_rd_req_len(sq_rd_len),
      .m_rd_req_tag(sq_rd_tag),
      .s_rd_valid(s_rd_valid && s_rd_tag == TAG_SQ),
      .s_rd_data(s_rd_data),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_cr_valid(m_sq_cr_valid),
      .m_cr_ready(m_sq_cr_ready),
      .m_cr_data(m_sq_cr_data),
      .cr_drained(sq_cr_drained),
      .m_event_valid(sq_event_valid),
      .m_event_ready(1'b0),
      .m_event_qpn(sq_event_qpn)
  );

  // Receive flush ranges leave the responder's request stream into a queue of their own, so
  // the receive completions behind a range wait only while the queue is full.
  localparam RANGE_W = `BSR_FR_W + 1 + `BSR_WR_ID_W + `BSR_IDX_W + 1;

  wire [`BSR_FR_W-1:0] range_in;
  wire rq_range_valid;
  wire rq_range_ready;
  wire [RANGE_W-1:0] rq_range_word;
  wire [`BSR_FR_W-1:0] rq_range;
  wire rq_range_bound;
  wire [`BSR_WR_ID_W-1:0] rq_range_wr_id;
  wire [`BSR_IDX_W-1:0] rq_range_idx;
  wire rq_range_srq;
  wire [2:0] range_count;

  assign range_in[`BSR_FR_QPN]   = s_rq_range_data[`BSR_RR_QPN];
  assign range_in[`BSR_FR_CQN]   = s_rq_range_data[`BSR_RR_CQN];
  assign range_in[`BSR_FR_BASE]  = s_rq_range_data[`BSR_RR_BASE];
  assign range_in[`BSR_FR_LOG]   = s_rq_range_data[`BSR_RR_LOG];
  assign range_in[`BSR_FR_FIRST] = s_rq_range_data[`BSR_RR_FIRST];
  assign range_in[`BSR_FR_END]   = s_rq_range_data[`BSR_RR_END];

  bsr_fifo #(
      .WIDTH(RANGE_W),
      .DEPTH(4)
  ) u_range_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_rq_range_valid),
      .s_ready(s_rq_range_ready),
      .s_data({
        s_rq_range_data[`BSR_RR_SRQ],
        s_rq_range_data[`BSR_RR_BOUND_IDX],
        s_rq_range_data[`BSR_RR_BOUND_WR_ID],
        s_rq_range_data[`BSR_RR_BOUND],
        range_in
      }),
      .m_valid(rq_range_valid),
      .m_ready(rq_range_ready),
      .m_data(rq_range_word),
      .count(range_count)
  );

  assign {rq_range_srq, rq_range_idx, rq_range_wr_id, rq_range_bound, rq_range} = rq_range_word;

  bsr_cq_flush #(
      .RECEIVE(1)
  ) u_rflush (
      .clk(clk),
      .rst(rst),
      .s_range_valid(rq_range_valid),
      .s_range_ready(rq_range_ready),
      .s_range_data(rq_range),
      .s_range_bound(rq_range_bound),
      .s_range_bound_wr_id(rq_range_wr_id),
      .s_range_bound_idx(rq_range_idx),
      .s_range_srq(rq_range_srq),
      .m_rd_req_valid(rq_rd_valid),
      .m_rd_req_ready(rq_rd_ready),
      .m_rd_req_addr(rq_rd_addr),
      .m_rd_req_len(rq_rd_len),
      .m_rd_req_tag(rq_rd_tag),
      .s_rd_valid(s_rd_valid && s_rd_tag == TAG_RQ),
      .s_rd_data(s_rd_data),
      .s_rd_last(s_rd_last),
      .s_rd_err(s_rd_err),
      .m_cr_valid(m_rq_cr_valid),
      .m_cr_ready(m_rq_cr_ready),
      .m_cr_data(m_rq_cr_data),
      .cr_drained(rq_cr_drained),
      .m_event_valid(m_srq_event_valid),
      .m_event_ready(m_srq_event_ready),
      .m_event_qpn(m_srq_event_qpn)
  );

  wire unused_ok = &{1'b0, sq_rd_tag, rq_rd_tag, sq_event_valid, sq_event_qpn, range_count,
      s_rq_range_data, 1'b0};

endmodule
