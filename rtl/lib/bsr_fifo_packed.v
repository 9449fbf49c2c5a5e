// Packed RAM-backed FIFO

module bsr_fifo_packed #(
    parameter WIDTH = 16,
    parameter DEPTH = 1024,
    parameter PACK  = 4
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

  // A RAM word only ever holds PACK counted entries, so DEPTH / PACK words
  // are enough even when DEPTH is not a multiple of PACK.
  localparam WORDS = (DEPTH / PACK > 1) ? DEPTH / PACK : 1;
  localparam WORD_WIDTH = WIDTH * PACK;
  localparam ADDR_WIDTH = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam WORD_COUNT_WIDTH = $clog2(WORDS + 1);
  localparam COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam LANE_COUNT_WIDTH = $clog2(PACK + 1);
  localparam LAST = WORDS - 1;
  localparam [ADDR_WIDTH-1:0] LAST_ADDR = LAST[ADDR_WIDTH-1:0];
  localparam [COUNT_WIDTH-1:0] FULL_COUNT = DEPTH[COUNT_WIDTH-1:0];
  localparam [LANE_COUNT_WIDTH-1:0] PACK_COUNT = PACK[LANE_COUNT_WIDTH-1:0];

  // Entries leave in the order output register, read word, RAM, gather
  // word. The gather word feeds the output only while the RAM and the read
  // word are empty.
  reg out_valid_reg;
  reg out_valid_next;
  reg [WIDTH-1:0] out_data_reg;
  reg [WIDTH-1:0] out_data_next;
  reg [WORD_WIDTH-1:0] gather_reg;
  reg [WORD_WIDTH-1:0] gather_next;
  reg [LANE_COUNT_WIDTH-1:0] gather_count_reg;
  reg [LANE_COUNT_WIDTH-1:0] gather_count_next;
  reg [WORD_WIDTH-1:0] spread_reg;
  reg [WORD_WIDTH-1:0] spread_next;
  reg [LANE_COUNT_WIDTH-1:0] spread_count_reg;
  reg [LANE_COUNT_WIDTH-1:0] spread_count_next;
  reg rd_pending_reg;
  reg [ADDR_WIDTH-1:0] wr_ptr_reg;
  reg [ADDR_WIDTH-1:0] wr_ptr_next;
  reg [ADDR_WIDTH-1:0] rd_ptr_reg;
  reg [ADDR_WIDTH-1:0] rd_ptr_next;
  reg [WORD_COUNT_WIDTH-1:0] words_reg;
  reg [WORD_COUNT_WIDTH-1:0] words_next;
  reg [COUNT_WIDTH-1:0] count_reg;
  reg [COUNT_WIDTH-1:0] count_next;

  reg [WORD_WIDTH-1:0] read_word;
  reg [LANE_COUNT_WIDTH-1:0] read_count;
  reg [WORD_WIDTH-1:0] gather_left;
  reg [LANE_COUNT_WIDTH-1:0] gather_left_count;
  reg take_read;
  reg take_gather;
  reg ram_wr_en;
  reg ram_rd_en;
  integer lane;

  wire [WORD_WIDTH-1:0] ram_rd_data;
  wire [WORD_WIDTH-1:0] read_word_shifted;
  wire [WORD_WIDTH-1:0] gather_shifted;
  wire push = s_valid && s_ready;
  wire pop = out_valid_reg && m_ready;
  wire out_free = !out_valid_reg || m_ready;
  wire ram_empty = words_reg == {WORD_COUNT_WIDTH{1'b0}};

  assign s_ready = count_reg != FULL_COUNT;
  assign m_valid = out_valid_reg;
  assign m_data  = out_data_reg;
  assign count   = count_reg;

  bsr_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_WIDTH)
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

  // move the next entry of a word to lane 0
  generate
    if (PACK > 1) begin : g_shift
      assign read_word_shifted = {{WIDTH{1'b0}}, read_word[WORD_WIDTH-1:WIDTH]};
      assign gather_shifted = {{WIDTH{1'b0}}, gather_reg[WORD_WIDTH-1:WIDTH]};
    end else begin : g_single
      assign read_word_shifted = {WORD_WIDTH{1'b0}};
      assign gather_shifted = {WORD_WIDTH{1'b0}};
    end
  endgenerate

  // choose the source of the next output entry
  always @(*) begin
    read_word  = spread_reg;
    read_count = spread_count_reg;
    if (rd_pending_reg) begin
      read_word  = ram_rd_data;
      read_count = PACK_COUNT;
    end

    take_read = out_free && (read_count != {LANE_COUNT_WIDTH{1'b0}});
    take_gather = out_free && !take_read && ram_empty &&
        (gather_count_reg != {LANE_COUNT_WIDTH{1'b0}});

    out_valid_next = out_valid_reg && !pop;
    out_data_next = out_data_reg;
    if (take_read) begin
      out_valid_next = 1'b1;
      out_data_next  = read_word[WIDTH-1:0];
    end else if (take_gather) begin
      out_valid_next = 1'b1;
      out_data_next  = gather_reg[WIDTH-1:0];
    end
  end

  // shift the read word and fetch the next one once it is used up
  // The read enable follows m_ready in the same cycle, so the next word
  // arrives just as the last entry of this one leaves.
  always @(*) begin
    spread_next = read_word;
    spread_count_next = read_count;
    if (take_read) begin
      spread_next = read_word_shifted;
      spread_count_next = read_count - 1'b1;
    end

    ram_rd_en   = !ram_empty && (spread_count_next == {LANE_COUNT_WIDTH{1'b0}});
    rd_ptr_next = rd_ptr_reg;
    if (ram_rd_en) begin
      rd_ptr_next = (rd_ptr_reg == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} : rd_ptr_reg + 1'b1;
    end
  end

  // gather pushed entries and write each full word
  always @(*) begin
    gather_left = gather_reg;
    gather_left_count = gather_count_reg;
    if (take_gather) begin
      gather_left = gather_shifted;
      gather_left_count = gather_count_reg - 1'b1;
    end

    gather_next = gather_left;
    gather_count_next = gather_left_count;
    if (push) begin
      for (lane = 0; lane < PACK; lane = lane + 1) begin
        if (gather_left_count == lane[LANE_COUNT_WIDTH-1:0]) begin
          gather_next[lane*WIDTH+:WIDTH] = s_data;
        end
      end
      gather_count_next = gather_left_count + 1'b1;
    end

    ram_wr_en   = gather_count_next == PACK_COUNT;
    wr_ptr_next = wr_ptr_reg;
    if (ram_wr_en) begin
      gather_count_next = {LANE_COUNT_WIDTH{1'b0}};
      wr_ptr_next = (wr_ptr_reg == LAST_ADDR) ? {ADDR_WIDTH{1'b0}} : wr_ptr_reg + 1'b1;
    end
  end

  // count words in the RAM and entries in the FIFO
  always @(*) begin
    words_next = words_reg;
    if (ram_wr_en && !ram_rd_en) begin
      words_next = words_reg + 1'b1;
    end else if (ram_rd_en && !ram_wr_en) begin
      words_next = words_reg - 1'b1;
    end

    count_next = count_reg;
    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      gather_count_reg <= {LANE_COUNT_WIDTH{1'b0}};
      spread_count_reg <= {LANE_COUNT_WIDTH{1'b0}};
      rd_pending_reg <= 1'b0;
      wr_ptr_reg <= {ADDR_WIDTH{1'b0}};
      rd_ptr_reg <= {ADDR_WIDTH{1'b0}};
      words_reg <= {WORD_COUNT_WIDTH{1'b0}};
      count_reg <= {COUNT_WIDTH{1'b0}};
    end else begin
      out_valid_reg <= out_valid_next;
      gather_count_reg <= gather_count_next;
      spread_count_reg <= spread_count_next;
      rd_pending_reg <= ram_rd_en;
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      words_reg <= words_next;
      count_reg <= count_next;
    end
  end

  always @(posedge clk) begin
    out_data_reg <= out_data_next;
    gather_reg   <= gather_next;
    spread_reg   <= spread_next;
  end

endmodule
