// Context cache victim choice

`include "bsr_defs.vh"

module bsr_qpc_victim #(
    parameter SETS = 128,
    parameter WAYS = 8,
    parameter WAITS = 32,
    parameter QPN_W = 16,
    parameter SET_W = $clog2(SETS),
    parameter WAY_W = $clog2(WAYS),
    parameter WAIT_W = $clog2(WAITS),
    parameter TAG_W = QPN_W - SET_W,
    parameter SLOTS = SETS * WAYS,
    parameter SLOT_BITS = SET_W + WAY_W,
    parameter PHASE_W = `BSR_QPC_PHASE_W
) (
    input wire clk,
    input wire rst,

    input wire [WAITS-1:0] entry_valid,
    input wire [WAITS*`BSR_QPN_W-1:0] entry_qpn,
    input wire [WAITS*PHASE_W-1:0] entry_phase,
    input wire [WAITS*SLOT_BITS-1:0] entry_slot,
    input wire [WAITS-1:0] entry_idle,
    input wire [WAITS-1:0] entry_discard,

    input wire [SLOTS-1:0] tag_valid,
    input wire [SLOTS*TAG_W-1:0] tag_value,
    input wire [SETS*(WAYS-1)-1:0] plru,
    input wire [SLOTS-1:0] pinned,

    input wire net_pin,
    input wire [SLOT_BITS-1:0] net_pin_slot,
    input wire local_pin,
    input wire [SLOT_BITS-1:0] local_pin_slot,
    input wire local_alloc_valid,
    input wire open_alloc_valid,
    input wire [SLOT_BITS-1:0] local_alloc_slot,
    input wire [SLOT_BITS-1:0] open_alloc_slot,
    input wire install_busy,
    input wire row_free,

    output reg commit,
    output wire [WAIT_W-1:0] commit_entry,
    output wire [SLOT_BITS-1:0] commit_slot,
    output reg commit_gather,
    output reg commit_report,
    output reg commit_discard,
    output wire [`BSR_QPN_W-1:0] commit_old_qpn,
    output wire [SET_W-1:0] commit_set,
    output wire [WAY_W-1:0] commit_way
);

  localparam NODES = WAYS - 1;
  localparam HI_W = SET_W / 2;
  localparam LO_W = SET_W - HI_W;
  localparam ROWS = 1 << HI_W;
  localparam WAY_ENTRY_W = 2 + TAG_W;
  localparam ROW_W = WAYS * WAY_ENTRY_W + NODES;

  localparam [PHASE_W-1:0] PHASE_VICTIM = 3'd0;
  localparam [PHASE_W-1:0] PHASE_EVICT = 3'd1;

  localparam [1:0] STEP_PICK = 2'd0;
  localparam [1:0] STEP_ROWS = 2'd1;
  localparam [1:0] STEP_CHOOSE = 2'd2;
  localparam [1:0] STEP_COMMIT = 2'd3;

  integer e;
  integer r;
  integer w;

  // walk the tree, turning away from subtrees with nothing eligible
  function [WAY_W-1:0] plru_pick;
    input [NODES-1:0] bits;
    input [WAYS-1:0] allowed;
    integer level;
    integer node;
    integer base;
    integer span;
    integer k;
    reg direction;
    reg any;
    begin
      node = 1;
      base = 0;
      for (level = 0; level < WAY_W; level = level + 1) begin
        span = WAYS >> (level + 1);
        direction = bits[node-1];
        any = 1'b0;
        for (k = 0; k < WAYS; k = k + 1) begin
          if (k >= base + direction * span && k < base + direction * span + span && allowed[k]) begin
            any = 1'b1;
          end
        end
        if (!any) begin
          direction = !direction;
        end
        base = base + direction * span;
        node = 2 * node + direction;
      end
      plru_pick = base[WAY_W-1:0];
    end
  endfunction

  reg [1:0] step_reg;
  reg [WAIT_W-1:0] entry_reg;
  reg evict_reg;
  reg discard_reg;
  reg [SET_W-1:0] set_reg;
  reg [WAY_W-1:0] way_reg;
  reg ok_reg;
  reg old_valid_reg;
  reg [TAG_W-1:0] old_tag_reg;
  reg [ROW_W-1:0] row_reg[0:ROWS-1];
  reg [WAYS-1:0] reserved_reg;

  // pick an entry that needs a slot
  wire [WAITS-1:0] wants;
  wire [WAITS-1:0] pick;
  reg [WAIT_W-1:0] pick_index;

  genvar g;
  generate
    for (g = 0; g < WAITS; g = g + 1) begin : g_wants
      assign wants[g] = entry_valid[g] && ((entry_phase[g*PHASE_W+:PHASE_W] == PHASE_VICTIM) ||
          (entry_phase[g*PHASE_W+:PHASE_W] == PHASE_EVICT && entry_idle[g]));
    end
  endgenerate

  bsr_arb_rr #(
      .N(WAITS)
  ) u_pick (
      .clk(clk),
      .rst(rst),
      .req(wants),
      .accept(step_reg == STEP_PICK),
      .grant(pick)
  );

  always @(*) begin
    pick_index = {WAIT_W{1'b0}};
    for (e = 0; e < WAITS; e = e + 1) begin
      if (pick[e]) begin
        pick_index = e[WAIT_W-1:0];
      end
    end
  end

  wire [SET_W-1:0] pick_set = entry_qpn[pick_index*`BSR_QPN_W+:SET_W];
  wire [PHASE_W-1:0] pick_phase = entry_phase[pick_index*PHASE_W+:PHASE_W];
  wire [WAY_W-1:0] pick_way = entry_slot[pick_index*SLOT_BITS+:WAY_W];

  // first-level set mux and slots held by other entries
  reg [ROW_W-1:0] row_source[0:ROWS-1];
  reg [SET_W-1:0] row_set;
  reg [SLOT_BITS-1:0] row_slot;
  reg [WAYS-1:0] reserved_now;
  reg [SLOT_BITS-1:0] held_slot;

  always @(*) begin
    for (r = 0; r < ROWS; r = r + 1) begin
      row_set = {r[HI_W-1:0], set_reg[LO_W-1:0]};
      for (w = 0; w < WAYS; w = w + 1) begin
        row_slot = {row_set, w[WAY_W-1:0]};
        row_source[r][w*WAY_ENTRY_W+:WAY_ENTRY_W] = {
          tag_valid[row_slot], pinned[row_slot], tag_value[row_slot*TAG_W+:TAG_W]
        };
      end
      row_source[r][WAYS*WAY_ENTRY_W+:NODES] = plru[row_set*NODES+:NODES];
    end

    reserved_now = {WAYS{1'b0}};
    for (e = 0; e < WAITS; e = e + 1) begin
      held_slot = entry_slot[e*SLOT_BITS+:SLOT_BITS];
      if (entry_valid[e] && entry_phase[e*PHASE_W+:PHASE_W] != PHASE_VICTIM &&
          held_slot[SLOT_BITS-1:WAY_W] == set_reg) begin
        reserved_now[held_slot[WAY_W-1:0]] = 1'b1;
      end
    end
  end

  // second-level mux and way choice
  reg [ROW_W-1:0] chosen_row;
  reg [WAYS-1:0] way_valid;
  reg [WAYS-1:0] way_pinned;
  reg [WAYS-1:0] eligible;
  reg [WAYS-1:0] empty_ways;
  reg [WAY_W-1:0] choice;
  reg choice_ok;
  reg [WAY_W-1:0] empty_first;

  always @(*) begin
    chosen_row = row_reg[set_reg[SET_W-1:LO_W]];
    for (w = 0; w < WAYS; w = w + 1) begin
      way_valid[w]  = chosen_row[w*WAY_ENTRY_W+TAG_W+1];
      way_pinned[w] = chosen_row[w*WAY_ENTRY_W+TAG_W];
    end
    eligible = ~way_pinned & ~reserved_reg;
    empty_ways = eligible & ~way_valid;
    empty_first = {WAY_W{1'b0}};
    for (w = WAYS - 1; w >= 0; w = w - 1) begin
      if (empty_ways[w]) begin
        empty_first = w[WAY_W-1:0];
      end
    end

    if (evict_reg) begin
      choice = way_reg;
      choice_ok = !way_pinned[way_reg];
    end else if (|empty_ways) begin
      choice = empty_first;
      choice_ok = 1'b1;
    end else begin
      choice = plru_pick(chosen_row[WAYS*WAY_ENTRY_W+:NODES], eligible);
      choice_ok = |eligible;
    end
  end

  // final checks against this cycle's pins and reservations
  wire [SLOT_BITS-1:0] final_slot = {set_reg, way_reg};
  reg held_elsewhere;
  reg entry_still;
  reg pinned_now;

  always @(*) begin
    held_elsewhere = 1'b0;
    for (e = 0; e < WAITS; e = e + 1) begin
      if (entry_valid[e] && entry_phase[e*PHASE_W+:PHASE_W] != PHASE_VICTIM &&
          entry_slot[e*SLOT_BITS+:SLOT_BITS] == final_slot && e[WAIT_W-1:0] != entry_reg) begin
        held_elsewhere = 1'b1;
      end
    end
    if (local_alloc_valid && local_alloc_slot == final_slot) begin
      held_elsewhere = 1'b1;
    end
    if (open_alloc_valid && open_alloc_slot == final_slot) begin
      held_elsewhere = 1'b1;
    end

    pinned_now = pinned[final_slot] || (net_pin && net_pin_slot == final_slot) ||
        (local_pin && local_pin_slot == final_slot);

    entry_still = entry_valid[entry_reg] &&
        (entry_phase[entry_reg*PHASE_W+:PHASE_W] == (evict_reg ? PHASE_EVICT : PHASE_VICTIM)) &&
        (!evict_reg || entry_idle[entry_reg]);

    commit = (step_reg == STEP_COMMIT) && ok_reg && entry_still && !pinned_now && !held_elsewhere &&
        !install_busy && (row_free || !old_valid_reg);
    commit_gather = old_valid_reg;
    commit_report = evict_reg && !discard_reg;
    commit_discard = evict_reg && discard_reg;
  end

  assign commit_entry = entry_reg;
  assign commit_slot = final_slot;
  assign commit_set = set_reg;
  assign commit_way = way_reg;
  assign commit_old_qpn = {{(`BSR_QPN_W - QPN_W) {1'b0}}, old_tag_reg, set_reg};

  // step through pick, rows, choice and commit
  always @(posedge clk) begin
    if (rst) begin
      step_reg <= STEP_PICK;
    end else begin
      case (step_reg)
        STEP_PICK: begin
          if (|wants) begin
            step_reg <= STEP_ROWS;
          end
        end
        STEP_ROWS: step_reg <= STEP_CHOOSE;
        STEP_CHOOSE: step_reg <= STEP_COMMIT;
        default: step_reg <= STEP_PICK;
      endcase
    end
  end

  always @(posedge clk) begin
    case (step_reg)
      STEP_PICK: begin
        entry_reg <= pick_index;
        evict_reg <= pick_phase == PHASE_EVICT;
        discard_reg <= entry_discard[pick_index];
        set_reg <= pick_set;
        way_reg <= pick_way;
      end
      STEP_ROWS: begin
        for (r = 0; r < ROWS; r = r + 1) begin
          row_reg[r] <= row_source[r];
        end
        reserved_reg <= reserved_now;
      end
      STEP_CHOOSE: begin
        way_reg <= choice;
        ok_reg <= choice_ok;
        old_valid_reg <= way_valid[choice];
        old_tag_reg <= chosen_row[choice*WAY_ENTRY_W+:TAG_W];
      end
      default: begin
      end
    endcase
  end

endmodule
