// Write completion tracking

`include "bsr_defs.vh"

module bsr_dma_wdone #(
    parameter NWR   = 6,
    parameter TAG_W = 8
) (
    input wire clk,
    input wire rst,

    input wire s_issue_valid,
    input wire [`BSR_AXI_ID_W-1:0] s_issue_id,
    input wire [((NWR > 1) ? $clog2(NWR) : 1)-1:0] s_issue_client,
    input wire [TAG_W-1:0] s_issue_tag,
    output wire win_full,

    input wire [`BSR_AXI_ID_W-1:0] m_axi_bid,
    input wire [`BSR_AXI_RESP_W-1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    output wire m_axi_bready,

    output wire [NWR-1:0] m_wr_err_valid,
    output wire [`BSR_WSEQ_W-1:0] m_wr_err_seq,
    output wire [TAG_W-1:0] m_wr_err_tag,
    input wire [NWR-1:0] s_wr_err_ready,

    output wire [`BSR_WSEQ_W-1:0] m_wr_done_seq
);

  localparam SEQ_W = `BSR_WSEQ_W;
  localparam ID_W = 8;
  localparam WINDOW = 1 << ID_W;
  localparam CLIENT_W = (NWR > 1) ? $clog2(NWR) : 1;
  localparam ENTRY_W = CLIENT_W + TAG_W;

  integer i;

  // issuing client and tag by write number
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire [ENTRY_W-1:0] entry_rd;

  bsr_ram_1r1w #(
      .DEPTH(WINDOW),
      .WIDTH(ENTRY_W)
  ) u_owner (
      .clk(clk),
      .rst(rst),
      .wr_en(s_issue_valid),
      .wr_addr(s_issue_id),
      .wr_data({s_issue_client, s_issue_tag}),
      .rd_en(b_fire),
      .rd_addr(m_axi_bid),
      .rd_data(entry_rd)
  );

  // response stage
  reg b_valid_reg;
  reg [ID_W-1:0] b_id_reg;
  reg b_err_reg;
  reg err_hold_reg;
  reg [ID_W-1:0] err_id_reg;
  reg [SEQ_W-1:0] err_seq_reg;
  reg [CLIENT_W-1:0] err_client_reg;
  reg [TAG_W-1:0] err_tag_reg;
  reg [SEQ_W-1:0] done_seq_reg;

  // An errored response holds the B channel until its client takes it, so
  // one error register is enough.
  assign m_axi_bready = !rst && !err_hold_reg && !(b_valid_reg && b_err_reg);

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= b_fire;
    end
  end

  always @(posedge clk) begin
    if (b_fire) begin
      b_id_reg  <= m_axi_bid;
      b_err_reg <= (m_axi_bresp == `BSR_RESP_SLVERR) || (m_axi_bresp == `BSR_RESP_DECERR);
    end
  end

  // rebuild the full write number from the window base
  wire [ID_W-1:0] done_low = done_seq_reg[ID_W-1:0];
  wire [SEQ_W-ID_W-1:0] done_high = done_seq_reg[SEQ_W-1:ID_W];
  wire [SEQ_W-ID_W-1:0] b_high = (b_id_reg < done_low) ? done_high + 1'b1 : done_high;
  wire err_taken = err_hold_reg && (|(s_wr_err_ready & m_wr_err_valid));
  wire err_load = b_valid_reg && b_err_reg;

  always @(posedge clk) begin
    if (rst) begin
      err_hold_reg <= 1'b0;
    end else if (err_load) begin
      err_hold_reg <= 1'b1;
    end else if (err_taken) begin
      err_hold_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (err_load) begin
      err_id_reg <= b_id_reg;
      err_seq_reg <= {b_high, b_id_reg};
      err_client_reg <= entry_rd[ENTRY_W-1-:CLIENT_W];
      err_tag_reg <= entry_rd[TAG_W-1:0];
    end
  end

  reg [NWR-1:0] err_valid;

  always @(*) begin
    for (i = 0; i < NWR; i = i + 1) begin
      err_valid[i] = err_hold_reg && (err_client_reg == i[CLIENT_W-1:0]);
    end
  end

  assign m_wr_err_valid = rst ? {NWR{1'b0}} : err_valid;
  assign m_wr_err_seq   = err_seq_reg;
  assign m_wr_err_tag   = err_tag_reg;

  // completion bitmap and done number
  reg [WINDOW-1:0] complete_reg;
  reg [WINDOW-1:0] complete_next;
  reg [SEQ_W-1:0] done_seq_next;
  reg [ID_W:0] pending_reg;
  reg [ID_W:0] pending_next;
  wire advance = complete_reg[done_low];

  always @(*) begin
    complete_next = complete_reg;
    done_seq_next = done_seq_reg;
    pending_next  = pending_reg;

    if (b_valid_reg && !b_err_reg) begin
      complete_next[b_id_reg] = 1'b1;
    end
    if (err_taken) begin
      complete_next[err_id_reg] = 1'b1;
    end

    if (advance) begin
      complete_next[done_low] = 1'b0;
      done_seq_next = done_seq_reg + 1'b1;
    end

    if (s_issue_valid && !advance) begin
      pending_next = pending_reg + 1'b1;
    end else if (advance && !s_issue_valid) begin
      pending_next = pending_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      complete_reg <= {WINDOW{1'b0}};
      done_seq_reg <= {SEQ_W{1'b0}};
      pending_reg  <= {(ID_W + 1) {1'b0}};
    end else begin
      complete_reg <= complete_next;
      done_seq_reg <= done_seq_next;
      pending_reg  <= pending_next;
    end
  end

  assign win_full = pending_reg[ID_W];
  assign m_wr_done_seq = done_seq_reg;

endmodule
