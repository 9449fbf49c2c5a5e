// Placement error table

`include "bsr_defs.vh"

module bsr_cq_perr (
    input wire clk,
    input wire rst,

    // placement write errors of the responder, by slot
    input  wire                   s_perr_valid,
    output wire                   s_perr_ready,
    input  wire [`BSR_SLOT_W-1:0] s_perr_slot,
    input  wire [`BSR_WSEQ_W-1:0] s_perr_seq,

    // context fills, watched for slot reuse
    input wire                   s_fill_valid,
    input wire [`BSR_SLOT_W-1:0] s_fill_slot,

    // head of the completion wait queues
    input wire                   in_responder,
    input wire                   in_wait,
    input wire [`BSR_SLOT_W-1:0] in_slot,
    input wire [`BSR_WSEQ_W-1:0] in_seq,
    input wire                   in_take,
    input wire                   range_take,

    output wire placement_failed
);

  // One entry per slot holds the first and the last failed write number, and ready is low while
  // no entry is free, so an error is held back rather than lost.
  localparam PERR_N = 8;
  localparam SEQ_W = `BSR_WSEQ_W;
  localparam SLOT_W = `BSR_SLOT_W;

  reg [PERR_N-1:0] perr_valid_reg;
  reg [SLOT_W*PERR_N-1:0] perr_slot_reg;
  reg [SEQ_W*PERR_N-1:0] perr_first_reg;
  reg [SEQ_W*PERR_N-1:0] perr_last_reg;
  reg [PERR_N-1:0] perr_hit;
  reg [PERR_N-1:0] perr_done;
  reg [PERR_N-1:0] perr_same;
  reg [PERR_N-1:0] perr_free;
  reg [PERR_N-1:0] perr_later;
  reg [SEQ_W-1:0] perr_gap;
  reg [SEQ_W-1:0] perr_tail_gap;
  reg [SEQ_W-1:0] perr_new_gap;
  integer e;

  // A request of the slot at or after the first failed write is marked. It frees the entry
  // when it also covers the last one, or else moves the first past its own number.
  always @(*) begin
    perr_hit = {PERR_N{1'b0}};
    perr_done = {PERR_N{1'b0}};
    perr_free = {PERR_N{1'b0}};
    perr_gap = {SEQ_W{1'b0}};
    perr_tail_gap = {SEQ_W{1'b0}};
    for (e = 0; e < PERR_N; e = e + 1) begin
      perr_gap = in_seq - perr_first_reg[e*SEQ_W+:SEQ_W];
      perr_tail_gap = in_seq - perr_last_reg[e*SEQ_W+:SEQ_W];
      if (perr_valid_reg[e] && in_responder && in_wait &&
          perr_slot_reg[e*SLOT_W+:SLOT_W] == in_slot && !perr_gap[SEQ_W-1]) begin
        perr_hit[e]  = 1'b1;
        perr_done[e] = !perr_tail_gap[SEQ_W-1];
      end
      perr_new_gap  = s_perr_seq - perr_last_reg[e*SEQ_W+:SEQ_W];
      perr_later[e] = !perr_new_gap[SEQ_W-1];
    end
    for (e = PERR_N - 1; e >= 0; e = e - 1) begin
      if (!perr_valid_reg[e]) begin
        perr_free = {PERR_N{1'b0}};
        perr_free[e] = 1'b1;
      end
    end
  end

  assign placement_failed = |perr_hit;

  // A fill of the slot or its flush ends an entry that no request took, so the next QP in the
  // slot does not inherit it.
  // An error of a slot whose entry ends in the same cycle takes a new entry.
  reg [PERR_N-1:0] perr_end;
  wire perr_take = s_perr_valid && s_perr_ready;
  wire perr_merge = |perr_same;

  always @(*) begin
    for (e = 0; e < PERR_N; e = e + 1) begin
      perr_end[e] = (s_fill_valid && perr_slot_reg[e*SLOT_W+:SLOT_W] == s_fill_slot) ||
          (range_take && perr_slot_reg[e*SLOT_W+:SLOT_W] == in_slot) ||
          (in_take && perr_done[e]);
      perr_same[e] = perr_valid_reg[e] && !perr_end[e] &&
          perr_slot_reg[e*SLOT_W+:SLOT_W] == s_perr_slot;
    end
  end

  assign s_perr_ready = !rst && perr_free != {PERR_N{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      perr_valid_reg <= {PERR_N{1'b0}};
    end else begin
      perr_valid_reg <= (perr_valid_reg & ~perr_end) |
          ((perr_take && !perr_merge) ? perr_free : {PERR_N{1'b0}});
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < PERR_N; e = e + 1) begin
      if (perr_take && !perr_merge && perr_free[e]) begin
        perr_slot_reg[e*SLOT_W+:SLOT_W] <= s_perr_slot;
        perr_first_reg[e*SEQ_W+:SEQ_W]  <= s_perr_seq;
        perr_last_reg[e*SEQ_W+:SEQ_W]   <= s_perr_seq;
      end else begin
        if (in_take && perr_hit[e]) begin
          perr_first_reg[e*SEQ_W+:SEQ_W] <= in_seq + 1'b1;
        end
        if (perr_take && perr_same[e] && perr_later[e]) begin
          perr_last_reg[e*SEQ_W+:SEQ_W] <= s_perr_seq;
        end
      end
    end
  end

  wire unused_ok = &{1'b0, perr_gap, perr_tail_gap, 1'b0};

endmodule
