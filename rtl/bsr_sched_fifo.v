// Packed RAM FIFO

module bsr_sched_fifo #(
    parameter WIDTH = 16,
    parameter PACK  = 4,
    parameter DEPTH = 1024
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

  localparam WORDS = DEPTH / PACK;
  localparam WORD_W = WIDTH * PACK;
  localparam WADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam WCOUNT_W = $clog2(WORDS + 1);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam BUF_COUNT_W = $clog2(PACK + 1);
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH;
  localparam [BUF_COUNT_W-1:0] PACK_COUNT = PACK;

  // Entries are gathered PACK at a time before a RAM write and spread out
  // again after a RAM read. Order is read buffer, word in flight, RAM words,
  // then the gather buffer, which feeds the output directly while the RAM
  // and the read side are empty.
  reg [WORD_W-1:0] gather_reg;
  reg [WORD_W-1:0] gather_next;
  reg [BUF_COUNT_W-1:0] gather_count_reg;
  reg [BUF_COUNT_W-1:0] gather_count_next;
  reg [WORD_W-1:0] spread_reg;
  reg [WORD_W-1:0] spread_next;
  reg [BUF_COUNT_W-1:0] spread_count_reg;
  reg [BUF_COUNT_W-1:0] spread_count_next;
  reg rd_pending_reg;
  reg rd_pending_next;
  reg [WADDR_W-1:0] wr_ptr_reg;
  reg [WADDR_W-1:0] wr_ptr_next;
  reg [WADDR_W-1:0] rd_ptr_reg;
  reg [WADDR_W-1:0] rd_ptr_next;
  reg [WCOUNT_W-1:0] words_reg;
  reg [WCOUNT_W-1:0] words_next;
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;

  reg [WORD_W-1:0] read_word;
  reg [BUF_COUNT_W-1:0] read_count;
  reg [WORD_W-1:0] gather_left;
  reg [BUF_COUNT_W-1:0] gather_left_count;
  reg out_valid;
  reg [WIDTH-1:0] out_data;
  reg pop_read;
  reg pop_gather;
  reg ram_wr_en;
  reg ram_rd_en;
  integer lane;

  wire [WORD_W-1:0] ram_rd_data;
  wire push = s_valid && s_ready;
  wire pop = out_valid && m_ready;
  wire ram_empty = words_reg == {WCOUNT_W{1'b0}};

  assign s_ready = count_reg != FULL_COUNT;
  assign m_valid = out_valid;
  assign m_data  = out_data;
  assign count   = count_reg;

  bsr_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk(clk),
      .rst(rst),
      .wr_en(ram_wr_en),
      .wr_addr(wr_ptr_reg),
      .wr_data(gather_next),
      .rd_en(ram_rd_en),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // pick the oldest entry
  always @(*) begin
    read_word  = spread_reg;
    read_count = spread_count_reg;
    if (rd_pending_reg) begin
      read_word  = ram_rd_data;
      read_count = PACK_COUNT;
    end

    out_valid  = 1'b0;
    out_data   = read_word[WIDTH-1:0];
    pop_read   = 1'b0;
    pop_gather = 1'b0;
    if (read_count != {BUF_COUNT_W{1'b0}}) begin
      out_valid = 1'b1;
      pop_read  = m_ready;
    end else if (ram_empty && gather_count_reg != {BUF_COUNT_W{1'b0}}) begin
      out_valid  = 1'b1;
      out_data   = gather_reg[WIDTH-1:0];
      pop_gather = m_ready;
    end
  end

  // shift the read side and refill it from the RAM
  always @(*) begin
    spread_next = read_word;
    spread_count_next = read_count;
    if (pop_read) begin
      spread_next = read_word >> WIDTH;
      spread_count_next = read_count - 1'b1;
    end

    ram_rd_en = !ram_empty && spread_count_next == {BUF_COUNT_W{1'b0}};
    rd_pending_next = ram_rd_en;
    rd_ptr_next = rd_ptr_reg + {{(WADDR_W - 1) {1'b0}}, ram_rd_en};
  end

  // gather new entries and write full words
  always @(*) begin
    gather_left = gather_reg;
    gather_left_count = gather_count_reg;
    if (pop_gather) begin
      gather_left = gather_reg >> WIDTH;
      gather_left_count = gather_count_reg - 1'b1;
    end

    gather_next = gather_left;
    gather_count_next = gather_left_count;
    for (lane = 0; lane < PACK; lane = lane + 1) begin
      if (push && gather_left_count == lane[BUF_COUNT_W-1:0]) begin
        gather_next[lane*WIDTH+:WIDTH] = s_data;
      end
    end
    if (push) begin
      gather_count_next = gather_left_count + 1'b1;
    end

    ram_wr_en   = gather_count_next == PACK_COUNT;
    wr_ptr_next = wr_ptr_reg + {{(WADDR_W - 1) {1'b0}}, ram_wr_en};
    if (ram_wr_en) begin
      gather_count_next = {BUF_COUNT_W{1'b0}};
    end

    words_next = words_reg + {{(WCOUNT_W - 1) {1'b0}}, ram_wr_en} -
        {{(WCOUNT_W - 1) {1'b0}}, ram_rd_en};
    count_next = count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
  end

  always @(posedge clk) begin
    gather_reg <= gather_next;
    spread_reg <= spread_next;
    if (rst) begin
      gather_count_reg <= {BUF_COUNT_W{1'b0}};
      spread_count_reg <= {BUF_COUNT_W{1'b0}};
      rd_pending_reg <= 1'b0;
      wr_ptr_reg <= {WADDR_W{1'b0}};
      rd_ptr_reg <= {WADDR_W{1'b0}};
      words_reg <= {WCOUNT_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      gather_count_reg <= gather_count_next;
      spread_count_reg <= spread_count_next;
      rd_pending_reg <= rd_pending_next;
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      words_reg <= words_next;
      count_reg <= count_next;
    end
  end

endmodule
