// Flop FIFO
// s_ready does not look at m_ready, so a one-entry FIFO passes a word every
// other cycle.

module bsr_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst,
    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,
    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam LAST = DEPTH - 1;
  localparam [ADDR_WIDTH-1:0] LAST_ADDR = LAST[ADDR_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [ADDR_WIDTH-1:0] wr_ptr_reg;
  reg [ADDR_WIDTH-1:0] wr_ptr_next;
  reg [ADDR_WIDTH-1:0] rd_ptr_reg;
  reg [ADDR_WIDTH-1:0] rd_ptr_next;
  reg [COUNT_WIDTH-1:0] count_reg;
  reg [COUNT_WIDTH-1:0] count_next;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = count_reg != FULL_COUNT;
  assign m_valid = count_reg != {COUNT_WIDTH{1'b0}};
  assign m_data  = mem_reg[rd_ptr_reg];
  assign count   = count_reg;

  // advance pointers and count
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    count_next  = count_reg;

    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} : wr_ptr_reg + 1'b1;
    end

    if (pop) begin
      rd_ptr_next = (rd_ptr_reg == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} : rd_ptr_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {ADDR_WIDTH{1'b0}};
      rd_ptr_reg <= {ADDR_WIDTH{1'b0}};
      count_reg  <= {COUNT_WIDTH{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      count_reg  <= count_next;
    end
  end

  // store pushed word
  always @(posedge clk) begin
    if (push) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

endmodule
