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
    input wire [ID_W-1:0] s_issue_id,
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

  // Queue the slots of each AWID in issue order, as a list linked through a
  // RAM of next slots. B responses of one ID return in issue order, so the
  // head of its list answers the next response.
  reg push_valid_reg;
  reg [WIN_LOG2-1:0] push_slot_reg;
  reg [ID_W-1:0] push_id_reg;
  reg [NUM_ID-1:0] busy_reg;
  reg [WIN_LOG2-1:0] head_reg[0:NUM_ID-1];
  reg [WIN_LOG2-1:0] tail_reg[0:NUM_ID-1];

  always @(posedge clk) begin
    if (rst) begin
      push_valid_reg <= 1'b0;
    end else begin
      push_valid_reg <= s_issue_valid;
    end
  end

  always @(posedge clk) begin
    push_slot_reg <= s_issue_slot;
    push_id_reg   <= s_issue_id;
  end

  // append behind the tail of a busy ID
  wire [WIN_LOG2-1:0] push_tail = tail_reg[push_id_reg];
  wire link = push_valid_reg && busy_reg[push_id_reg];

  // The RAM word of an answered slot names the new head one cycle after the
  // read. A second response of the same ID in that cycle takes its slot from
  // the RAM output instead of the stale head register, and a slot appended to
  // the one being read is forwarded because the RAM returns the old word.
  reg hold_valid_reg;
  reg [ID_W-1:0] hold_id_reg;
  reg bypass_reg;
  reg [WIN_LOG2-1:0] bypass_slot_reg;
  wire [WIN_LOG2-1:0] next_rd;
  wire [WIN_LOG2-1:0] next_slot = bypass_reg ? bypass_slot_reg : next_rd;
  wire follow = hold_valid_reg && hold_id_reg == b_id_reg;
  wire [WIN_LOG2-1:0] b_slot = follow ? next_slot : head_reg[b_id_reg];
  wire b_same_push = push_valid_reg && push_id_reg == b_id_reg;
  wire b_last = b_slot == tail_reg[b_id_reg] && !b_same_push;

  bsr_ram_1r1w #(
      .DEPTH(WINDOW),
      .WIDTH(WIN_LOG2)
  ) u_next (
      .clk(clk),
      .rst(rst),
      .wr_en(link),
      .wr_addr(push_tail),
      .wr_data(push_slot_reg),
      .rd_en(b_valid_reg),
      .rd_addr(b_slot),
      .rd_data(next_rd)
  );

  always @(posedge clk) begin
    if (rst) begin
      hold_valid_reg <= 1'b0;
    end else begin
      hold_valid_reg <= b_valid_reg && !b_last;
    end
  end

  always @(posedge clk) begin
    hold_id_reg <= b_id_reg;
    bypass_reg <= link && push_tail == b_slot;
    bypass_slot_reg <= push_slot_reg;
  end

  // update the per-ID lists
  always @(posedge clk) begin
    if (rst) begin
      busy_reg <= {NUM_ID{1'b0}};
    end else begin
      if (b_valid_reg && b_last) begin
        busy_reg[b_id_reg] <= 1'b0;
      end
      if (push_valid_reg) begin
        busy_reg[push_id_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hold_valid_reg) begin
      head_reg[hold_id_reg] <= next_slot;
    end
    if (push_valid_reg && !busy_reg[push_id_reg]) begin
      head_reg[push_id_reg] <= push_slot_reg;
    end
    if (push_valid_reg) begin
      tail_reg[push_id_reg] <= push_slot_reg;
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
