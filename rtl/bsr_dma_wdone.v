// Write completion tracking

`include "bsr_defs.vh"

module bsr_dma_wdone #(
    parameter NWR = 6,
    parameter TAG_W = 8,
    parameter ID_W = `BSR_AXI_ID_W,
    parameter WIN_LOG2 = 10
) (
    input wire clk,
    input wire rst,

    input wire s_issue_valid,
    input wire [WIN_LOG2-1:0] s_issue_slot,
    input wire [((NWR > 1) ? $clog2(NWR) : 1)-1:0] s_issue_client,
    input wire [TAG_W-1:0] s_issue_tag,
    output wire win_full,

    input wire [ID_W-1:0] m_axi_bid,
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
  localparam NUM_ID = 1 << ID_W;
  localparam WINDOW = 1 << WIN_LOG2;
  localparam LAP_W = WIN_LOG2 - ID_W;
  localparam CLIENT_W = (NWR > 1) ? $clog2(NWR) : 1;
  localparam ENTRY_W = CLIENT_W + TAG_W;

  integer i;

  // capture the B response
  wire b_fire = m_axi_bvalid && m_axi_bready;
  reg b_valid_reg;
  reg [ID_W-1:0] b_id_reg;
  reg b_err_reg;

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

  // Write n carries AWID n mod 256, and B responses of one ID return in
  // issue order, so the k-th response of an ID answers lap k of that ID.
  reg [LAP_W-1:0] lap_reg[0:NUM_ID-1];
  wire [LAP_W-1:0] b_lap = lap_reg[b_id_reg];
  wire [WIN_LOG2-1:0] b_slot = {b_lap, b_id_reg};

  always @(posedge clk) begin
    if (rst) begin
      for (i = 0; i < NUM_ID; i = i + 1) begin
        lap_reg[i] <= {LAP_W{1'b0}};
      end
    end else if (b_valid_reg) begin
      lap_reg[b_id_reg] <= b_lap + 1'b1;
    end
  end

  // keep the issuing client and tag by window slot
  wire [ENTRY_W-1:0] entry_rd;
  wire owner_rd = b_valid_reg && b_err_reg;

  bsr_ram_1r1w #(
      .DEPTH(WINDOW),
      .WIDTH(ENTRY_W)
  ) u_owner (
      .clk(clk),
      .rst(rst),
      .wr_en(s_issue_valid),
      .wr_addr(s_issue_slot),
      .wr_data({s_issue_client, s_issue_tag}),
      .rd_en(owner_rd),
      .rd_addr(b_slot),
      .rd_data(entry_rd)
  );

  // hold an error while its owner is read
  reg e_valid_reg;
  reg [WIN_LOG2-1:0] e_slot_reg;
  reg err_hold_reg;
  reg [WIN_LOG2-1:0] err_slot_reg;
  reg [SEQ_W-1:0] err_seq_reg;
  reg [CLIENT_W-1:0] err_client_reg;
  reg [TAG_W-1:0] err_tag_reg;
  reg [SEQ_W-1:0] done_seq_reg;

  // An errored response holds the B channel from its capture until its client
  // takes it, so one error register is enough.
  assign m_axi_bready = !rst && !err_hold_reg && !owner_rd && !e_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= owner_rd;
    end
  end

  always @(posedge clk) begin
    if (owner_rd) begin
      e_slot_reg <= b_slot;
    end
  end

  // rebuild the full write number from the window base
  wire [WIN_LOG2-1:0] done_low = done_seq_reg[WIN_LOG2-1:0];
  wire [SEQ_W-WIN_LOG2-1:0] done_high = done_seq_reg[SEQ_W-1:WIN_LOG2];
  wire [SEQ_W-WIN_LOG2-1:0] e_high = (e_slot_reg < done_low) ? done_high + 1'b1 : done_high;
  wire err_taken = err_hold_reg && (|(s_wr_err_ready & m_wr_err_valid));

  always @(posedge clk) begin
    if (rst) begin
      err_hold_reg <= 1'b0;
    end else if (e_valid_reg) begin
      err_hold_reg <= 1'b1;
    end else if (err_taken) begin
      err_hold_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (e_valid_reg) begin
      err_slot_reg <= e_slot_reg;
      err_seq_reg <= {e_high, e_slot_reg};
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
  reg [WIN_LOG2:0] pending_reg;
  reg [WIN_LOG2:0] pending_next;
  wire advance = complete_reg[done_low];

  always @(*) begin
    complete_next = complete_reg;
    done_seq_next = done_seq_reg;
    pending_next  = pending_reg;

    if (b_valid_reg && !b_err_reg) begin
      complete_next[b_slot] = 1'b1;
    end
    if (err_taken) begin
      complete_next[err_slot_reg] = 1'b1;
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
      pending_reg  <= {(WIN_LOG2 + 1) {1'b0}};
    end else begin
      complete_reg <= complete_next;
      done_seq_reg <= done_seq_next;
      pending_reg  <= pending_next;
    end
  end

  assign win_full = pending_reg[WIN_LOG2];
  assign m_wr_done_seq = done_seq_reg;

endmodule
