// Context cache tags, QP state and pLRU

`include "bsr_defs.vh"

module bsr_qpc_tags #(
    parameter SETS = 128,
    parameter WAYS = 8,
    parameter QPN_W = 16,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter TAG_W = QPN_W - SET_W,
    parameter SLOTS = SETS * WAYS,
    parameter SLOT_BITS = SET_W + WAY_W,
    parameter TOUCHES = 3
) (
    input wire clk,
    input wire rst,

    input wire tw_valid,
    input wire [SET_W-1:0] tw_set,
    input wire [WAY_W-1:0] tw_way,
    input wire tw_tag_valid,
    input wire [TAG_W-1:0] tw_tag,
    input wire [`BSR_QPS_W-1:0] tw_state,

    input wire sw_valid,
    input wire [SLOT_BITS-1:0] sw_slot,
    input wire [`BSR_QPS_W-1:0] sw_state,

    input wire [TOUCHES-1:0] touch_valid,
    input wire [TOUCHES*SET_W-1:0] touch_set,
    input wire [TOUCHES*WAY_W-1:0] touch_way,

    output wire [SLOTS-1:0] tag_valid,
    output wire [SLOTS*TAG_W-1:0] tag_value,
    output wire [SLOTS*`BSR_QPS_W-1:0] tag_state,
    output wire [SETS*(WAYS-1)-1:0] plru
);

  localparam NODES = WAYS - 1;
  localparam QPS_W = `BSR_QPS_W;

  reg [SLOTS-1:0] valid_reg;
  reg [SLOTS-1:0] valid_next;
  reg [QPS_W-1:0] state_reg[0:SLOTS-1];
  reg [QPS_W-1:0] state_next[0:SLOTS-1];
  reg [NODES-1:0] plru_reg[0:SETS-1];
  reg [NODES-1:0] plru_next[0:SETS-1];

  wire [SLOT_BITS-1:0] tw_slot = {tw_set, tw_way};

  integer slot;
  integer set;
  integer t;

  // point every node on the way's path away from it
  function [NODES-1:0] plru_touch;
    input [NODES-1:0] bits;
    input [WAY_W-1:0] way;
    integer level;
    integer node;
    reg direction;
    begin
      plru_touch = bits;
      node = 1;
      for (level = 0; level < WAY_W; level = level + 1) begin
        direction = way[WAY_W-1-level];
        plru_touch[node-1] = !direction;
        node = 2 * node + direction;
      end
    end
  endfunction

  // apply tag and state writes
  always @(*) begin
    valid_next = valid_reg;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      state_next[slot] = state_reg[slot];
    end

    if (sw_valid) begin
      state_next[sw_slot] = sw_state;
    end

    // an invalidation keeps the state for the writeback
    if (tw_valid) begin
      valid_next[tw_slot] = tw_tag_valid;
      if (tw_tag_valid) begin
        state_next[tw_slot] = tw_state;
      end
    end
  end

  // apply pLRU touches in order
  always @(*) begin
    for (set = 0; set < SETS; set = set + 1) begin
      plru_next[set] = plru_reg[set];
    end
    for (t = 0; t < TOUCHES; t = t + 1) begin
      if (touch_valid[t]) begin
        plru_next[touch_set[t*SET_W+:SET_W]] =
            plru_touch(plru_next[touch_set[t*SET_W+:SET_W]], touch_way[t*WAY_W+:WAY_W]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {SLOTS{1'b0}};
      for (set = 0; set < SETS; set = set + 1) begin
        plru_reg[set] <= {NODES{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      for (set = 0; set < SETS; set = set + 1) begin
        plru_reg[set] <= plru_next[set];
      end
    end
  end

  always @(posedge clk) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      state_reg[slot] <= state_next[slot];
    end
  end

  genvar g;
  genvar w;
  generate
    // Keep one tag array per way so that no flop array passes the limit of
    // the RAM wrappers. Tags are qualified by the valid bits.
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      reg [TAG_W-1:0] tag_reg[0:SETS-1];

      always @(posedge clk) begin
        if (tw_valid && tw_tag_valid && (tw_way == w)) begin
          tag_reg[tw_set] <= tw_tag;
        end
      end

      for (g = 0; g < SETS; g = g + 1) begin : g_entry
        assign tag_value[(g*WAYS+w)*TAG_W+:TAG_W] = tag_reg[g];
      end
    end

    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot
      assign tag_state[g*QPS_W+:QPS_W] = state_reg[g];
    end
    for (g = 0; g < SETS; g = g + 1) begin : g_set
      assign plru[g*NODES+:NODES] = plru_reg[g];
    end
  endgenerate

  assign tag_valid = valid_reg;

endmodule
