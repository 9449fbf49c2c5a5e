// Responder payload reads and buffer

`include "bsr_defs.vh"

module bsr_resp_rd_read #(
    parameter PIECE_DEPTH = 8
) (
    input wire clk,
    input wire rst,

    // pieces of translated chunks
    input wire s_piece_valid,
    input wire [`BSR_RRD_PKT_W-1:0] s_piece_pkt,
    input wire [`BSR_ADDR_W-1:0] s_piece_iova,
    input wire [`BSR_PKTLEN_W-1:0] s_piece_len0,
    input wire [`BSR_PKTLEN_W-1:0] s_piece_len1,
    input wire [`BSR_RRD_PIECES_W-1:0] s_piece_count,
    input wire [`BSR_BUF_AW-1:0] s_piece_ring,
    output wire [$clog2(PIECE_DEPTH+1)-1:0] piece_queued,

    // payload reads
    output wire m_rd_req_valid,
    input wire m_rd_req_ready,
    output wire [`BSR_ADDR_W-1:0] m_rd_req_addr,
    output wire [`BSR_PKTLEN_W-1:0] m_rd_req_len,
    output wire [`BSR_DMA_TAG_W-1:0] m_rd_req_tag,
    input wire s_rd_valid,
    input wire [`BSR_DATA_W-1:0] s_rd_data,
    input wire [`BSR_DMA_TAG_W-1:0] s_rd_tag,
    input wire s_rd_last,
    output wire data_done,
    output wire [`BSR_RRD_PKT_W-1:0] data_pkt,

    // payload buffer read by the encapsulation
    input wire s_txbuf_rd_valid,
    input wire [`BSR_BUF_AW-`BSR_BEAT_LOG2-1:0] s_txbuf_rd_addr,
    output wire [`BSR_DATA_W-1:0] m_txbuf_rd_data
);

  localparam PKT_W = `BSR_RRD_PKT_W;
  localparam TAG_N = 128;
  localparam TAG_W = 7;
  localparam BEAT_LOG2 = `BSR_BEAT_LOG2;
  localparam ROW_W = `BSR_BUF_AW - BEAT_LOG2;
  localparam ROWS = 1 << ROW_W;
  localparam LEN_W = `BSR_PKTLEN_W;
  localparam BUF_AW = `BSR_BUF_AW;
  localparam PIECES_W = `BSR_RRD_PIECES_W;

  // pieces to read
  localparam PQ_W = PKT_W + `BSR_ADDR_W + LEN_W + LEN_W + PIECES_W + BUF_AW;
  wire pq_in_ready;
  wire pq_valid;
  wire pq_ready;
  wire [PQ_W-1:0] pq_out;

  bsr_fifo #(
      .WIDTH(PQ_W),
      .DEPTH(PIECE_DEPTH)
  ) u_piece_queue (
      .clk(clk),
      .rst(rst),
      .s_valid(s_piece_valid),
      .s_ready(pq_in_ready),
      .s_data({s_piece_pkt, s_piece_iova, s_piece_len0, s_piece_len1, s_piece_count, s_piece_ring}),
      .m_valid(pq_valid),
      .m_ready(pq_ready),
      .m_data(pq_out),
      .count(piece_queued)
  );

  // issue the piece reads
  wire [PKT_W-1:0] pq_pkt;
  wire [`BSR_ADDR_W-1:0] pq_iova;
  wire [LEN_W-1:0] pq_piece0;
  wire [LEN_W-1:0] pq_piece1;
  wire [PIECES_W-1:0] pq_pieces;
  wire [BUF_AW-1:0] pq_ring;

  assign {pq_pkt, pq_iova, pq_piece0, pq_piece1, pq_pieces, pq_ring} = pq_out;

  reg pq_second_reg;
  reg [TAG_N-1:0] tag_free_reg;
  reg [TAG_W-1:0] free_tag_reg;
  reg tag_found_reg;
  reg [TAG_N-1:0] kept_free;
  reg [TAG_W-1:0] pick_all;
  reg pick_all_found;
  reg [TAG_W-1:0] pick_kept;
  reg pick_kept_found;
  integer t;

  // Hold the offered tag while the request stalls, because a completion can
  // free a lower tag in the meantime and the request must stay stable.
  reg stall_reg;
  reg [TAG_W-1:0] stall_tag_reg;
  wire [TAG_W-1:0] issue_tag = stall_reg ? stall_tag_reg : free_tag_reg;
  wire tag_found = tag_found_reg;

  // Pick the next tag a cycle ahead from the registered free mask, so that the
  // request port starts at a register. A tag freed in this cycle is offered
  // from the next pick on.
  always @(*) begin
    kept_free = tag_free_reg;
    kept_free[issue_tag] = 1'b0;
    pick_all = {TAG_W{1'b0}};
    pick_all_found = 1'b0;
    pick_kept = {TAG_W{1'b0}};
    pick_kept_found = 1'b0;
    for (t = TAG_N - 1; t >= 0; t = t - 1) begin
      if (tag_free_reg[t]) begin
        pick_all = t[TAG_W-1:0];
        pick_all_found = 1'b1;
      end
      if (kept_free[t]) begin
        pick_kept = t[TAG_W-1:0];
        pick_kept_found = 1'b1;
      end
    end
  end

  wire [BUF_AW-1:0] piece_ring = pq_second_reg ?
      pq_ring + {{(BUF_AW - LEN_W) {1'b0}}, pq_piece0} : pq_ring;
  wire rd_fire = pq_valid && tag_found && m_rd_req_ready;

  assign pq_ready = rd_fire && (pq_second_reg || pq_pieces == 2'd1);
  assign m_rd_req_valid = pq_valid && tag_found;
  assign m_rd_req_addr = pq_second_reg ? pq_iova + {{(`BSR_ADDR_W - LEN_W) {1'b0}}, pq_piece0} :
      pq_iova;
  assign m_rd_req_len = pq_second_reg ? pq_piece1 : pq_piece0;
  assign m_rd_req_tag = {1'b0, issue_tag};

  always @(posedge clk) begin
    if (rst) begin
      pq_second_reg <= 1'b0;
    end else if (pq_ready) begin
      pq_second_reg <= 1'b0;
    end else if (rd_fire) begin
      pq_second_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      stall_reg <= 1'b0;
    end else begin
      stall_reg <= m_rd_req_valid && !m_rd_req_ready;
    end
  end

  always @(posedge clk) begin
    stall_tag_reg <= issue_tag;
  end

  // tag table
  reg [ROW_W-1:0] tag_row_reg[0:TAG_N-1];
  reg [PKT_W-1:0] tag_pkt_reg[0:TAG_N-1];
  wire [TAG_W-1:0] data_tag = s_rd_tag[TAG_W-1:0];
  wire [ROW_W-1:0] data_row = tag_row_reg[data_tag];
  assign data_pkt  = tag_pkt_reg[data_tag];
  assign data_done = s_rd_valid && s_rd_last;

  always @(posedge clk) begin
    if (rst) begin
      tag_free_reg <= {TAG_N{1'b1}};
    end else begin
      if (rd_fire) begin
        tag_free_reg[issue_tag] <= 1'b0;
      end
      if (data_done) begin
        tag_free_reg[data_tag] <= 1'b1;
      end
    end
  end

  // next offered tag
  always @(posedge clk) begin
    if (rst) begin
      free_tag_reg  <= {TAG_W{1'b0}};
      tag_found_reg <= 1'b0;
    end else if (rd_fire) begin
      free_tag_reg  <= pick_kept;
      tag_found_reg <= pick_kept_found;
    end else begin
      free_tag_reg  <= pick_all;
      tag_found_reg <= pick_all_found;
    end
  end

  always @(posedge clk) begin
    if (s_rd_valid) begin
      tag_row_reg[data_tag] <= data_row + 1'b1;
    end
    if (rd_fire) begin
      tag_row_reg[issue_tag] <= piece_ring[BUF_AW-1:BEAT_LOG2];
      tag_pkt_reg[issue_tag] <= pq_pkt;
    end
  end

  // payload buffer
  wire [`BSR_DATA_W-1:0] buf_rd_data;
  reg  [`BSR_DATA_W-1:0] buf_data_reg;

  bsr_ram_1r1w #(
      .DEPTH(ROWS),
      .WIDTH(`BSR_DATA_W)
  ) u_buffer (
      .clk(clk),
      .rst(rst),
      .wr_en(s_rd_valid),
      .wr_addr(data_row),
      .wr_data(s_rd_data),
      .rd_en(s_txbuf_rd_valid),
      .rd_addr(s_txbuf_rd_addr),
      .rd_data(buf_rd_data)
  );

  always @(posedge clk) begin
    buf_data_reg <= buf_rd_data;
  end

  assign m_txbuf_rd_data = buf_data_reg;

  // The result stage checks the queue count before it takes a result.
  wire unused_ok = &{1'b0, pq_in_ready, s_rd_tag[`BSR_DMA_TAG_W-1], piece_ring[BEAT_LOG2-1:0], 1'b0};

endmodule
