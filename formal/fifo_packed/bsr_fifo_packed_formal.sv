// Packed FIFO proof harness

module bsr_fifo_packed_formal #(
    parameter WIDTH = 4,
    parameter PACK  = 2,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire m_ready,
    input wire tag_a,
    input wire tag_b
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);

  wire s_ready;
  wire m_valid;
  wire [WIDTH-1:0] m_data;
  wire [COUNT_WIDTH-1:0] count;

  bsr_fifo_packed #(
      .WIDTH(WIDTH),
      .PACK (PACK),
      .DEPTH(DEPTH)
  ) dut (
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

  bsr_fifo_tags #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) tags (
      .clk(clk),
      .rst(rst),
      .push(s_valid && s_ready),
      .pop(m_valid && m_ready),
      .s_data(s_data),
      .m_data(m_data),
      .m_valid(m_valid),
      .s_ready(s_ready),
      .count(count),
      .tag_a(tag_a),
      .tag_b(tag_b)
  );

endmodule
