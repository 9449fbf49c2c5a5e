// MSI-X vector table

`include "bsr_defs.vh"

module bsr_csr_msix (
    input wire clk,
    input wire rst,

    input wire wr_word_en,
    input wire [`BSR_VEC_W-1:0] wr_word_vector,
    input wire [`BSR_MSIX_WORD_SEL_W-1:0] wr_word_sel,
    input wire [`BSR_AXIL_DATA_W-1:0] wr_word_data,

    input wire wr_entry_en,
    input wire [`BSR_VEC_W-1:0] wr_entry_vector,
    input wire [`BSR_ADDR_W-1:0] wr_entry_addr,
    input wire [`BSR_AXIL_DATA_W-1:0] wr_entry_data,
    input wire wr_entry_mask,

    input wire rd_en,
    input wire [`BSR_VEC_W-1:0] rd_vector,
    input wire [`BSR_MSIX_WORD_SEL_W-1:0] rd_sel,
    output wire [`BSR_AXIL_DATA_W-1:0] rd_data,

    input wire [`BSR_VEC_W-1:0] s_msix_rd_index,
    output wire [`BSR_MSIX_ENTRY_W-1:0] m_msix_rd_data,
    output wire [`BSR_NUM_VEC-1:0] m_msix_mask
);

  localparam VEC_W = `BSR_VEC_W;
  localparam NUM_VEC = `BSR_NUM_VEC;
  localparam WORDS = 3;
  localparam [1:0] SEL_CTRL = 2'd3;

  // Vector masks reset to masked, as PCIe requires, so they sit in flops.
  reg [NUM_VEC-1:0] mask_reg;
  reg [NUM_VEC-1:0] mask_next;

  always @(*) begin
    mask_next = mask_reg;
    if (wr_word_en && wr_word_sel == SEL_CTRL) begin
      mask_next[wr_word_vector] = wr_word_data[0];
    end
    if (wr_entry_en) begin
      mask_next[wr_entry_vector] = wr_entry_mask;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      mask_reg <= {NUM_VEC{1'b1}};
    end else begin
      mask_reg <= mask_next;
    end
  end

  // address and data words, one copy per read port
  wire [WORDS-1:0] word_wr_en;
  wire [VEC_W-1:0] word_wr_addr = wr_entry_en ? wr_entry_vector : wr_word_vector;
  wire [32*WORDS-1:0] word_wr_data;
  wire [32*WORDS-1:0] host_rd_data;
  wire [32*WORDS-1:0] engine_rd_data;
  wire [32*WORDS-1:0] entry_words = {wr_entry_data, wr_entry_addr};

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      assign word_wr_en[w] = wr_entry_en || (wr_word_en && wr_word_sel == w);
      assign word_wr_data[32*w+:32] = wr_entry_en ? entry_words[32*w+:32] : wr_word_data;

      bsr_ram_1r1w #(
          .DEPTH(NUM_VEC),
          .WIDTH(32)
      ) u_host_copy (
          .clk(clk),
          .rst(rst),
          .wr_en(word_wr_en[w]),
          .wr_addr(word_wr_addr),
          .wr_data(word_wr_data[32*w+:32]),
          .rd_en(rd_en),
          .rd_addr(rd_vector),
          .rd_data(host_rd_data[32*w+:32])
      );

      bsr_ram_1r1w #(
          .DEPTH(NUM_VEC),
          .WIDTH(32)
      ) u_engine_copy (
          .clk(clk),
          .rst(rst),
          .wr_en(word_wr_en[w]),
          .wr_addr(word_wr_addr),
          .wr_data(word_wr_data[32*w+:32]),
          .rd_en(1'b1),
          .rd_addr(s_msix_rd_index),
          .rd_data(engine_rd_data[32*w+:32])
      );
    end
  endgenerate

  // register-port read
  reg [1:0] rd_sel_reg;
  reg rd_mask_reg;

  always @(posedge clk) begin
    if (rd_en) begin
      rd_sel_reg  <= rd_sel;
      rd_mask_reg <= mask_reg[rd_vector];
    end
  end

  // The control word has no RAM column, so select it before indexing.
  reg [31:0] rd_word;

  always @(*) begin
    case (rd_sel_reg)
      2'd0: rd_word = host_rd_data[0+:32];
      2'd1: rd_word = host_rd_data[32+:32];
      2'd2: rd_word = host_rd_data[64+:32];
      default: rd_word = {31'd0, rd_mask_reg};
    endcase
  end

  assign rd_data = rd_word;

  // completion-engine read
  reg engine_mask_reg;

  always @(posedge clk) begin
    engine_mask_reg <= mask_reg[s_msix_rd_index];
  end

  assign m_msix_rd_data = {31'd0, engine_mask_reg, engine_rd_data};
  assign m_msix_mask = mask_reg;

endmodule
