// Context cache source buffer

module bsr_qpc_srcbuf #(
    parameter WIDTH = 148,
    parameter DEPTH = 5
) (
    input wire clk,
    input wire rst,

    input wire s_valid,
    output wire s_ready,
    input wire [WIDTH-1:0] s_data,

    output wire issue_valid,
    output wire [WIDTH-1:0] issue_data,
    output wire issue_epoch,
    input wire issue_take,

    input  wire commit,
    input  wire refuse,
    input  wire unblock,
    output wire blocked
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST_PTR = DEPTH - 1;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH;

  reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_next;
  reg [PTR_W-1:0] commit_ptr_reg;
  reg [PTR_W-1:0] commit_ptr_next;
  reg [PTR_W-1:0] spec_ptr_reg;
  reg [PTR_W-1:0] spec_ptr_next;
  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_next;
  reg [CNT_W-1:0] pending_reg;
  reg [CNT_W-1:0] pending_next;
  reg epoch_reg;
  reg epoch_next;
  reg blocked_reg;
  reg blocked_next;

  wire push = s_valid && s_ready;

  // read the issue entry, with a pointer past the end reading zero
  reg [WIDTH-1:0] issue_word;
  integer k;
  always @(*) begin
    issue_word = {WIDTH{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      if (spec_ptr_reg == k[PTR_W-1:0]) begin
        issue_word = mem_reg[k];
      end
    end
  end

  assign s_ready = !rst && (count_reg != FULL_COUNT);
  assign issue_valid = (pending_reg != {CNT_W{1'b0}}) && !blocked_reg;
  assign issue_data = issue_word;
  assign issue_epoch = epoch_reg;
  assign blocked = blocked_reg;

  // Items stay in the buffer until the decision stage commits them. A refusal
  // rewinds the issue pointer to the oldest uncommitted item and flips the
  // epoch, so younger items still in the pipeline are ignored there.
  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    commit_ptr_next = commit_ptr_reg;
    spec_ptr_next = spec_ptr_reg;
    count_next = count_reg;
    pending_next = pending_reg;
    epoch_next = epoch_reg;
    blocked_next = blocked_reg;

    if (push) begin
      wr_ptr_next = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
    end

    if (commit) begin
      commit_ptr_next = (commit_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : commit_ptr_reg + 1'b1;
    end

    if (push && !commit) begin
      count_next = count_reg + 1'b1;
    end else if (commit && !push) begin
      count_next = count_reg - 1'b1;
    end

    if (refuse) begin
      spec_ptr_next = commit_ptr_reg;
      pending_next = count_reg + {{(CNT_W - 1) {1'b0}}, push};
      epoch_next = !epoch_reg;
      blocked_next = !unblock;
    end else begin
      if (issue_take) begin
        spec_ptr_next = (spec_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : spec_ptr_reg + 1'b1;
      end
      if (push && !issue_take) begin
        pending_next = pending_reg + 1'b1;
      end else if (issue_take && !push) begin
        pending_next = pending_reg - 1'b1;
      end
      if (unblock) begin
        blocked_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      commit_ptr_reg <= {PTR_W{1'b0}};
      spec_ptr_reg <= {PTR_W{1'b0}};
      count_reg <= {CNT_W{1'b0}};
      pending_reg <= {CNT_W{1'b0}};
      epoch_reg <= 1'b0;
      blocked_reg <= 1'b0;
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      commit_ptr_reg <= commit_ptr_next;
      spec_ptr_reg <= spec_ptr_next;
      count_reg <= count_next;
      pending_reg <= pending_next;
      epoch_reg <= epoch_next;
      blocked_reg <= blocked_next;
    end
  end

  // store the input word in the free entry
  // The entry at the write pointer is free whenever the buffer is not full,
  // so it takes the input word in every such cycle. Its write enable then
  // leaves out the input valid, which arrives late.
  always @(posedge clk) begin
    if (count_reg != FULL_COUNT) begin
      mem_reg[wr_ptr_reg] <= s_data;
    end
  end

endmodule
