// Write completion proof harness

`include "bsr_defs.vh"

module bsr_dma_wdone_formal #(
    parameter NWR = 2,
    parameter TAG_W = 2,
    parameter ID_W = 1,
    parameter WIN_LOG2 = 2
) (
    input wire clk,
    input wire rst,
    input wire [15:0] pick_seq,
    input wire issue_try,
    input wire [0:0] issue_client,
    input wire [TAG_W-1:0] issue_tag,
    input wire [ID_W-1:0] issue_id,
    input wire [ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire m_axi_bvalid,
    input wire [NWR-1:0] s_wr_err_ready
);

  localparam SEQ_W = `BSR_WSEQ_W;
  localparam NUM_ID = 1 << ID_W;
  localparam COUNT_W = WIN_LOG2 + 1;

  wire win_full;
  wire m_axi_bready;
  wire [NWR-1:0] m_wr_err_valid;
  wire [SEQ_W-1:0] m_wr_err_seq;
  wire [TAG_W-1:0] m_wr_err_tag;
  wire [SEQ_W-1:0] m_wr_done_seq;

  reg [SEQ_W-1:0] next_seq_reg;
  wire issue = issue_try && !win_full;

  bsr_dma_wdone #(
      .NWR(NWR),
      .TAG_W(TAG_W),
      .ID_W(ID_W),
      .WIN_LOG2(WIN_LOG2)
  ) dut (
      .clk(clk),
      .rst(rst),
      .s_issue_valid(issue),
      .s_issue_slot(next_seq_reg[WIN_LOG2-1:0]),
      .s_issue_client(issue_client),
      .s_issue_tag(issue_tag),
      .s_issue_id(issue_id),
      .win_full(win_full),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_wr_err_valid(m_wr_err_valid),
      .m_wr_err_seq(m_wr_err_seq),
      .m_wr_err_tag(m_wr_err_tag),
      .s_wr_err_ready(s_wr_err_ready),
      .m_wr_done_seq(m_wr_done_seq)
  );

  // Reset only at the start, because reset abandons writes that the
  // interconnect would still answer.
  reg first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;
  always @(*) assume (rst == first_reg);

  // number writes in issue order
  always @(posedge clk) begin
    if (rst) begin
      next_seq_reg <= {SEQ_W{1'b0}};
    end else if (issue) begin
      next_seq_reg <= next_seq_reg + 1'b1;
    end
  end

  // B channel answers each issued write once, in issue order within an ID
  // and in any order across IDs, and holds until taken
  reg [COUNT_W-1:0] open_reg[0:NUM_ID-1];
  reg b_wait_reg;
  reg [ID_W-1:0] b_id_reg;
  reg [1:0] b_resp_reg;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  integer id;

  always @(*) begin
    if (m_axi_bvalid) assume (open_reg[m_axi_bid] != 0);
    if (b_wait_reg) begin
      assume (m_axi_bvalid);
      assume (m_axi_bid == b_id_reg);
      assume (m_axi_bresp == b_resp_reg);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      for (id = 0; id < NUM_ID; id = id + 1) open_reg[id] <= 0;
      b_wait_reg <= 1'b0;
    end else begin
      for (id = 0; id < NUM_ID; id = id + 1) begin
        open_reg[id] <= open_reg[id] + (issue && issue_id == id) - (b_fire && m_axi_bid == id);
      end
      b_wait_reg <= m_axi_bvalid && !m_axi_bready;
      b_id_reg <= m_axi_bid;
      b_resp_reg <= m_axi_bresp;
    end
  end

  // follow one write, picked at reset
  reg [SEQ_W-1:0] seq_reg;
  reg issued_reg;
  reg answered_reg;
  reg failed_reg;
  reg error_taken_reg;
  reg [0:0] client_reg;
  reg [TAG_W-1:0] tag_reg;
  reg [ID_W-1:0] id_reg;
  reg [SEQ_W-1:0] done_seq_reg;
  reg [2:0] ready_age_reg;
  reg [COUNT_W-1:0] ahead_reg;

  // writes of the same ID still open ahead of the picked one
  wire picked_issue = issue && next_seq_reg == seq_reg;
  wire id_b = b_fire && m_axi_bid == id_reg;
  wire picked_b = id_b && issued_reg && !answered_reg && ahead_reg == 0;
  wire picked_error = |m_wr_err_valid && m_wr_err_seq == seq_reg && failed_reg && !error_taken_reg;
  wire error_taken = |(m_wr_err_valid & s_wr_err_ready);
  wire complete = answered_reg && (!failed_reg || error_taken_reg);

  always @(posedge clk) begin
    if (rst) begin
      seq_reg <= pick_seq;
      issued_reg <= 1'b0;
      answered_reg <= 1'b0;
      failed_reg <= 1'b0;
      error_taken_reg <= 1'b0;
      ready_age_reg <= 3'd0;
      ahead_reg <= 0;
      done_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      done_seq_reg <= m_wr_done_seq;
      if (picked_issue) begin
        issued_reg <= 1'b1;
        client_reg <= issue_client;
        tag_reg <= issue_tag;
        id_reg <= issue_id;
        ahead_reg <= open_reg[issue_id] - (b_fire && m_axi_bid == issue_id);
      end else if (issued_reg && id_b && ahead_reg != 0) begin
        ahead_reg <= ahead_reg - 1'b1;
      end
      if (picked_b) begin
        answered_reg <= 1'b1;
        failed_reg <= m_axi_bresp[1];
      end
      if (picked_error && error_taken) error_taken_reg <= 1'b1;
      if (m_wr_done_seq == seq_reg && complete) begin
        ready_age_reg <= ready_age_reg + 1'b1;
      end
    end
  end

  // the done number passes the picked write only once it is complete
  always @(*) begin
    if (!rst && done_seq_reg == seq_reg && m_wr_done_seq != seq_reg) begin
      assert (complete);
    end
  end

  // an error goes to the issuing client with its number and tag
  always @(*) begin
    if (!rst && picked_error) begin
      assert (m_wr_err_valid == ({{(NWR - 1) {1'b0}}, 1'b1} << client_reg));
      assert (m_wr_err_tag == tag_reg);
    end
    if (!rst && |m_wr_err_valid && m_wr_err_seq == seq_reg) assert (answered_reg && failed_reg);
  end

  // the done number moves on soon after the write at it completes
  always @(*) begin
    if (!rst) assert (ready_age_reg < 3'd3);
  end

endmodule
