// Packed FIFO checker

module bsr_fifo_packed_checker #(
    parameter int PACK = 4,
    parameter int WORDS = 256,
    parameter int LANE_COUNT_WIDTH = 3,
    parameter int WORD_COUNT_WIDTH = 9
) (
    input logic clk,
    input logic rst,
    input logic rd_pending,
    input logic [LANE_COUNT_WIDTH-1:0] spread_count,
    input logic [LANE_COUNT_WIDTH-1:0] gather_count,
    input logic [WORD_COUNT_WIDTH-1:0] words,
    input logic ram_wr_en,
    input logic ram_rd_en
);

  // a fetched word lands on an empty read side
  a_read_into_empty :
  assert property (@(posedge clk) disable iff (rst) rd_pending |-> spread_count == 0);

  a_spread_range :
  assert property (@(posedge clk) disable iff (rst) spread_count <= PACK);

  // a full gather word is written in the cycle it fills
  a_gather_range :
  assert property (@(posedge clk) disable iff (rst) gather_count < PACK);

  a_words_range :
  assert property (@(posedge clk) disable iff (rst) words <= WORDS);

  a_no_write_when_full :
  assert property (@(posedge clk) disable iff (rst) ram_wr_en && !ram_rd_en |-> words < WORDS);

  a_no_read_when_empty :
  assert property (@(posedge clk) disable iff (rst) ram_rd_en |-> words != 0);

endmodule

bind bsr_fifo_packed bsr_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bsr_fifo_checker (
    .clk(clk),
    .rst(rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data),
    .count(count)
);

bind bsr_fifo_packed bsr_fifo_packed_checker #(
    .PACK(PACK),
    .WORDS(WORDS),
    .LANE_COUNT_WIDTH(LANE_COUNT_WIDTH),
    .WORD_COUNT_WIDTH(WORD_COUNT_WIDTH)
) u_bsr_fifo_packed_checker (
    .clk(clk),
    .rst(rst),
    .rd_pending(rd_pending_reg),
    .spread_count(spread_count_reg),
    .gather_count(gather_count_reg),
    .words(words_reg),
    .ram_wr_en(ram_wr_en),
    .ram_rd_en(ram_rd_en)
);
