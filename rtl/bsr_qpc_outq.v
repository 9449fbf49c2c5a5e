// Context cache owner queue

module bsr_qpc_outq #(
    parameter WIDTH = 456,
    parameter DEPTH = 3
) (
    input wire clk,
    input wire rst,

    input wire push_a,
    input wire [WIDTH-1:0] push_a_data,
    input wire push_b,
    input wire [WIDTH-1:0] push_b_data,
    input wire [2:0] reserved,
    output wire room_one,
    output wire room_two,
    output wire room_three,
    output wire room_raw,

    output wire m_valid,
    input wire m_ready,
    output wire [WIDTH-1:0] m_data
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
  localparam HELD_W = ((CNT_W > 3) ? CNT_W : 3) + 1;
  localparam [HELD_W-1:0] ONE_LEFT = DEPTH - 1;
  localparam [HELD_W-1:0] TWO_LEFT = DEPTH - 2;
  localparam [HELD_W-1:0] THREE_LEFT = DEPTH - 3;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [CNT_W-1:0] count_reg;

  wire pop = m_valid && m_ready;

  // read the head entry, with a pointer past the end reading zero
  reg [WIDTH-1:0] head_word;
  integer k;
  always @(*) begin
    head_word = {WIDTH{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (rd_ptr_reg == k[PTR_W-1:0]) begin
        head_word = mem_reg[k];
      end
    end
  end
  wire [PTR_W-1:0] wr_ptr_plus = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
  wire [PTR_W-1:0] wr_ptr_plus_two = (wr_ptr_plus == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_plus + 1'b1;
  wire [1:0] pushes = {1'b0, push_a} + {1'b0, push_b};

  // places held for replays in the lane count as taken
  wire [HELD_W-1:0] count_wide = {{(HELD_W - CNT_W) {1'b0}}, count_reg};
  wire [HELD_W-1:0] held = count_wide + {{(HELD_W - 3) {1'b0}}, reserved};

  assign room_one = !rst && (held <= ONE_LEFT);
  assign room_two = !rst && (held <= TWO_LEFT);
  assign room_three = !rst && (held <= THREE_LEFT);
  assign room_raw = !rst && (count_wide <= ONE_LEFT);
  assign m_valid = count_reg != {CNT_W{1'b0}};
  assign m_data = head_word;

  // port a goes ahead of port b
  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {CNT_W{1'b0}};
    end else begin
      if (pushes == 2'd2) begin
        wr_ptr_reg <= wr_ptr_plus_two;
      end else if (pushes == 2'd1) begin
        wr_ptr_reg <= wr_ptr_plus;
      end
      if (pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      count_reg <= count_reg + {{(CNT_W - 2) {1'b0}}, pushes} - {{(CNT_W - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (push_a) begin
      mem_reg[wr_ptr_reg] <= push_a_data;
    end
    if (push_b) begin
      mem_reg[push_a?wr_ptr_plus : wr_ptr_reg] <= push_b_data;
    end
  end

endmodule
