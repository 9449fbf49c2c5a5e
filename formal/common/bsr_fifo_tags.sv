// Two-tag FIFO scoreboard

module bsr_fifo_tags #(
    parameter WIDTH = 4,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst,
    input wire push,
    input wire pop,
    input wire [WIDTH-1:0] s_data,
    input wire [WIDTH-1:0] m_data,
    input wire m_valid,
    input wire s_ready,
    input wire [$clog2(DEPTH+1)-1:0] count,
    input wire tag_a,
    input wire tag_b
);

  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];
  localparam [1:0] WAITING = 2'd0;
  localparam [1:0] INSIDE = 2'd1;
  localparam [1:0] OUT = 2'd2;

  // The first cycle is a reset. The tags are free inputs, so the pair of
  // tagged words is any two pushes in order.
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) if (first_reg) assume (rst);

  reg [1:0] a_state_reg;
  reg [1:0] b_state_reg;
  reg [COUNT_WIDTH-1:0] a_ahead_reg;
  reg [COUNT_WIDTH-1:0] b_ahead_reg;
  reg [WIDTH-1:0] a_data_reg;
  reg [WIDTH-1:0] b_data_reg;
  reg [COUNT_WIDTH:0] held_reg;

  wire take_a = push && tag_a && a_state_reg == WAITING;
  wire take_b = push && tag_b && b_state_reg == WAITING && a_state_reg != WAITING;
  wire pop_a = pop && a_state_reg == INSIDE && a_ahead_reg == 0;
  wire pop_b = pop && b_state_reg == INSIDE && b_ahead_reg == 0;

  // track the tagged words and the words ahead of them
  always @(posedge clk) begin
    if (rst) begin
      a_state_reg <= WAITING;
      b_state_reg <= WAITING;
      held_reg <= 0;
    end else begin
      held_reg <= held_reg + push - pop;

      if (take_a) begin
        a_state_reg <= INSIDE;
        a_ahead_reg <= count - pop;
        a_data_reg <= s_data;
      end else if (pop_a) begin
        a_state_reg <= OUT;
      end else if (pop && a_state_reg == INSIDE) begin
        a_ahead_reg <= a_ahead_reg - 1'b1;
      end

      if (take_b) begin
        b_state_reg <= INSIDE;
        b_ahead_reg <= count - pop;
        b_data_reg <= s_data;
      end else if (pop_b) begin
        b_state_reg <= OUT;
      end else if (pop && b_state_reg == INSIDE) begin
        b_ahead_reg <= b_ahead_reg - 1'b1;
      end
    end
  end

  // occupancy
  always @(*) begin
    if (!rst) begin
      assert (count <= FULL_COUNT);
      assert (count == held_reg);
      assert (!m_valid || count != 0);
      assert (!(count == FULL_COUNT && s_ready));
    end
  end

  // a tagged word leaves once, with its own data, A before B
  always @(*) begin
    if (!rst) begin
      if (pop_a) assert (m_data == a_data_reg);
      if (pop_b) assert (m_data == b_data_reg);
      if (pop_b) assert (a_state_reg == OUT);
      if (a_state_reg == INSIDE) assert (a_ahead_reg < count);
      if (b_state_reg == INSIDE) assert (b_ahead_reg < count);
    end
  end

endmodule
